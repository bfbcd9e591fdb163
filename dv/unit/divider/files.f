+incdir+../../../rtl
../../../rtl/lrp_pkg.sv
../../../rtl/lrp_divider.sv
../../common/tb_lrp_stream_if.sv
../../common/tb_lrp_pkg.sv
divider_harness.sv
tb_lrp_divider.sv
