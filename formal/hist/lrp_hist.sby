[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 22
cover: vcd off

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --top lrp_hist_formal -I . lrp_pkg.sv lrp_ecc_enc.sv lrp_ecc_dec.sv lrp_hist_ram.sv lrp_hist_ctrl.sv lrp_hist_combine.sv lrp_hist_queue.sv lrp_hist_xbar.sv lrp_hist_bank.sv lrp_hist_readout.sv lrp_hist.sv lrp_hist_formal.sv
hierarchy -top lrp_hist_formal
# The harness's RAM model takes the place of the wrappers' arrays, so that it can store flips
cutpoint lrp_hist_formal/u_hist.ram_read_data
# The row decoders' outputs come from the contract that the codec proof shows
cutpoint lrp_hist_formal/*u_dec.data_o lrp_hist_formal/*u_dec.class_o
cutpoint lrp_hist_formal/*u_decoder.data_o lrp_hist_formal/*u_decoder.class_o
prep -top lrp_hist_formal
async2sync
opt -fast

[files]
../../rtl/lrp_pkg.sv
../../rtl/lrp_assert.svh
../../rtl/lrp_ecc_matrix.svh
../../rtl/lrp_ecc_enc.sv
../../rtl/lrp_ecc_dec.sv
../../rtl/lrp_hist_ram.sv
../../rtl/lrp_hist_ctrl.sv
../../rtl/lrp_hist_combine.sv
../../rtl/lrp_hist_queue.sv
../../rtl/lrp_hist_xbar.sv
../../rtl/lrp_hist_bank.sv
../../rtl/lrp_hist_readout.sv
../../rtl/lrp_hist.sv
lrp_hist_formal.sv
