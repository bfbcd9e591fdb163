+incdir+../../rtl
+incdir+../common
../../rtl/lrp_pkg.sv
../../rtl/lrp_regs_pkg.sv
../../rtl/lrp_regs_validate.sv
../../rtl/lrp_regs_bank.sv
../../rtl/lrp_regs_counters.sv
../../rtl/lrp_regs_dma.sv
../../rtl/lrp_regs.sv
../../rtl/lrp_ram_1r1w.sv
../../rtl/lrp_safety.sv
../../rtl/lrp_shot.sv
../../rtl/lrp_ingress_lane.sv
../../rtl/lrp_ingress.sv
lrp_cfgchain_check.sv
tb_lrp_cfgchain.sv
