+incdir+.
lrp_pkg.sv
lrp_reset_sync.sv
lrp_ram_1r1w.sv
lrp_top.sv
