[tasks]
prove default
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 44
cover: vcd off

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -DSYNTHESIS -DFORMAL --top lrp_cfgchain_formal -I . lrp_pkg.sv lrp_regs_pkg.sv lrp_regs_validate.sv lrp_regs_bank.sv lrp_regs_counters.sv lrp_regs_dma.sv lrp_regs.sv lrp_ram_1r1w.sv lrp_safety.sv lrp_shot.sv lrp_ingress_lane.sv lrp_ingress.sv lrp_cfgchain_check.sv lrp_cfgchain_formal.sv
cover: read_slang -DSYNTHESIS -DFORMAL --top lrp_cfgchain_formal -G GuideApb=1 -I . lrp_pkg.sv lrp_regs_pkg.sv lrp_regs_validate.sv lrp_regs_bank.sv lrp_regs_counters.sv lrp_regs_dma.sv lrp_regs.sv lrp_ram_1r1w.sv lrp_safety.sv lrp_shot.sv lrp_ingress_lane.sv lrp_ingress.sv lrp_cfgchain_check.sv lrp_cfgchain_formal.sv
prep -top lrp_cfgchain_formal
async2sync
memory_map
opt -fast

[files]
../../rtl/lrp_pkg.sv
../../rtl/lrp_regs_pkg.sv
../../rtl/lrp_assert.svh
../../rtl/lrp_ecc_matrix.svh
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
lrp_cfgchain_formal.sv
