+incdir+../../../rtl
../../../rtl/lrp_pkg.sv
../../../rtl/lrp_ingress_lane.sv
../../../rtl/lrp_ingress.sv
tb_lrp_ingress.sv
