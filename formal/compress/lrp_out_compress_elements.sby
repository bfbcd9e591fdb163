[tasks]
bmc_elements

[options]
mode bmc
depth 22

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -DFORMAL_NO_WALK --top lrp_out_compress_formal -G BeatWidth=16 -I . lrp_pkg.sv lrp_out_fifo.sv lrp_out_compress.sv lrp_out_compress_formal.sv
prep -top lrp_out_compress_formal
async2sync
memory_map
opt -fast

[files]
../../rtl/lrp_pkg.sv
../../rtl/lrp_assert.svh
../../rtl/lrp_ecc_matrix.svh
../../rtl/lrp_out_fifo.sv
../../rtl/lrp_out_compress.sv
lrp_out_compress_formal.sv
