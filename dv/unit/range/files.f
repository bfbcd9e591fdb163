+incdir+../../../rtl
../../../rtl/lrp_pkg.sv
../../../rtl/lrp_divider.sv
../../../rtl/lrp_range.sv
tb_lrp_range.sv
