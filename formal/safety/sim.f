+incdir+../../rtl
../../rtl/lrp_pkg.sv
../../rtl/lrp_ram_1r1w.sv
../../rtl/lrp_safety.sv
lrp_safety_check.sv
lrp_safety_bind.sv
tb_lrp_safety.sv
