+incdir+../../../rtl
../../../rtl/lrp_pkg.sv
../../../rtl/lrp_mf.sv
tb_lrp_mf.sv
