+incdir+../../../rtl
../../../rtl/lrp_pkg.sv
../../../rtl/lrp_mf.sv
../../common/tb_lrp_stream_if.sv
../../common/tb_lrp_pkg.sv
tb_lrp_mf.sv
