+incdir+../../../rtl
../../../rtl/lrp_pkg.sv
../../../rtl/lrp_log2_table.sv
../../../rtl/lrp_log2.sv
tb_lrp_log2.sv
