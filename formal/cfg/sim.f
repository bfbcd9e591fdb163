+incdir+../../rtl
+incdir+../common
../../rtl/lrp_pkg.sv
../../rtl/lrp_regs_pkg.sv
../../rtl/lrp_regs_validate.sv
../../rtl/lrp_regs_bank.sv
../../rtl/lrp_regs_counters.sv
../../rtl/lrp_regs_dma.sv
../../rtl/lrp_regs.sv
tb_lrp_cfg_formal.sv
