+incdir+../../../rtl
../../../rtl/lrp_pkg.sv
../../../rtl/lrp_adapt.sv
../../common/tb_lrp_stream_if.sv
../../common/tb_lrp_pkg.sv
tb_lrp_adapt.sv
