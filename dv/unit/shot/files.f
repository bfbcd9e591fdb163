+incdir+../../../rtl
../../../rtl/lrp_pkg.sv
../../../rtl/lrp_ram_1r1w.sv
../../../rtl/lrp_safety.sv
../../../rtl/lrp_shot.sv
tb_lrp_shot.sv
