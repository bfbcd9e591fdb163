+incdir+../../../rtl
../../../rtl/lrp_pkg.sv
../../../rtl/lrp_divider.sv
../../../rtl/lrp_range.sv
../../../rtl/lrp_range_divide.sv
../../common/tb_lrp_stream_if.sv
../../common/tb_lrp_pkg.sv
tb_lrp_range.sv
