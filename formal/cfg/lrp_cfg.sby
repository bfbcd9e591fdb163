[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16
cover: vcd off

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top lrp_cfg_formal -I . lrp_pkg.sv lrp_regs_pkg.sv lrp_regs_validate.sv lrp_regs_bank.sv lrp_regs_counters.sv lrp_regs_dma.sv lrp_regs.sv lrp_cfg_formal.sv
prep -top lrp_cfg_formal
async2sync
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
lrp_cfg_formal.sv
