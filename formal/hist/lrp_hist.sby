[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 32

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top lrp_hist_formal -I . lrp_pkg.sv lrp_ram_1r1w.sv lrp_hist_ctrl.sv lrp_hist_combine.sv lrp_hist_queue.sv lrp_hist_xbar.sv lrp_hist_bank.sv lrp_hist_readout.sv lrp_hist.sv lrp_hist_formal.sv
prep -top lrp_hist_formal
async2sync
memory_map
opt -fast

[files]
../../rtl/lrp_pkg.sv
../../rtl/lrp_assert.svh
../../rtl/lrp_ram_1r1w.sv
../../rtl/lrp_hist_ctrl.sv
../../rtl/lrp_hist_combine.sv
../../rtl/lrp_hist_queue.sv
../../rtl/lrp_hist_xbar.sv
../../rtl/lrp_hist_bank.sv
../../rtl/lrp_hist_readout.sv
../../rtl/lrp_hist.sv
lrp_hist_formal.sv
