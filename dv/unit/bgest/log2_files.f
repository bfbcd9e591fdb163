+incdir+../../../rtl
../../../rtl/lrp_pkg.sv
../../../rtl/lrp_log2_table.sv
../../../rtl/lrp_log2.sv
../../common/tb_lrp_stream_if.sv
../../common/tb_lrp_pkg.sv
tb_lrp_log2.sv
