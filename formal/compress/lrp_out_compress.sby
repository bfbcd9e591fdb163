[tasks]
bmc_walk default
bmc_wide
cover default

[options]
bmc_walk: mode bmc
bmc_walk: depth 21
bmc_wide: mode bmc
bmc_wide: depth 18
cover: mode cover
cover: depth 21

[engines]
smtbmc bitwuzla

[script]
bmc_walk: read_slang -DSYNTHESIS -DFORMAL -DFORMAL_NO_ELEMENTS --top lrp_out_compress_formal -G BeatWidth=16 -I . lrp_pkg.sv lrp_out_fifo.sv lrp_out_compress.sv lrp_out_compress_formal.sv
bmc_wide: read_slang -DSYNTHESIS -DFORMAL --top lrp_out_compress_formal -G BeatWidth=128 -I . lrp_pkg.sv lrp_out_fifo.sv lrp_out_compress.sv lrp_out_compress_formal.sv
cover: read_slang -DSYNTHESIS -DFORMAL --top lrp_out_compress_formal -G BeatWidth=16 -I . lrp_pkg.sv lrp_out_fifo.sv lrp_out_compress.sv lrp_out_compress_formal.sv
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
