[tasks]
bmc
balance
cover

[options]
bmc: mode bmc
bmc: depth 12
balance: mode bmc
balance: depth 9
cover: mode cover
cover: depth 12

[engines]
smtbmc bitwuzla

[script]
bmc: read_slang -DSYNTHESIS -DFORMAL -DHEADLINE_ONLY --top lrp_hist_formal -I . lrp_pkg.sv lrp_hist_combine.sv lrp_hist_queue.sv lrp_hist_xbar.sv lrp_hist_bank.sv lrp_hist_formal.sv
balance: read_slang -DSYNTHESIS -DFORMAL --top lrp_hist_formal -I . lrp_pkg.sv lrp_hist_combine.sv lrp_hist_queue.sv lrp_hist_xbar.sv lrp_hist_bank.sv lrp_hist_formal.sv
cover: read_slang -DSYNTHESIS -DFORMAL -DHEADLINE_ONLY --top lrp_hist_formal -I . lrp_pkg.sv lrp_hist_combine.sv lrp_hist_queue.sv lrp_hist_xbar.sv lrp_hist_bank.sv lrp_hist_formal.sv
prep -top lrp_hist_formal
async2sync

[files]
../../rtl/lrp_pkg.sv
../../rtl/lrp_assert.svh
../../rtl/lrp_hist_combine.sv
../../rtl/lrp_hist_queue.sv
../../rtl/lrp_hist_xbar.sv
../../rtl/lrp_hist_bank.sv
lrp_hist_formal.sv
