+incdir+../../../rtl
../../../rtl/lrp_pkg.sv
../../../rtl/lrp_ingress_lane.sv
../../../rtl/lrp_ingress.sv
../../common/tb_lrp_stream_if.sv
../../common/tb_lrp_pkg.sv
tb_lrp_ingress.sv
