+incdir+../../../rtl
../../../rtl/lrp_pkg.sv
../../../rtl/lrp_zoom.sv
tb_lrp_zoom.sv
