[tasks]
prove_ch2 default
prove_ch64 default
cover default
bmc

[options]
prove_ch2: mode prove
prove_ch2: depth 2
prove_ch64: mode prove
prove_ch64: depth 2
cover: mode cover
cover: depth 24
bmc: mode bmc
bmc: depth 16

[engines]
smtbmc bitwuzla

[script]
prove_ch2: read_slang -DSYNTHESIS -DFORMAL --top lrp_adapt_formal -G Channels=2 -I . lrp_pkg.sv lrp_adapt.sv lrp_adapt_formal.sv
prove_ch64: read_slang -DSYNTHESIS -DFORMAL --top lrp_adapt_formal -G Channels=64 -I . lrp_pkg.sv lrp_adapt.sv lrp_adapt_formal.sv
bmc: read_slang -DSYNTHESIS -DFORMAL --top lrp_adapt_formal -G Channels=2 -I . lrp_pkg.sv lrp_adapt.sv lrp_adapt_formal.sv
cover: read_slang -DSYNTHESIS -DFORMAL --top lrp_adapt_formal -G Channels=2 -I . lrp_pkg.sv lrp_adapt.sv lrp_adapt_formal.sv
prep -top lrp_adapt_formal
async2sync
opt -fast

[files]
../../rtl/lrp_pkg.sv
../../rtl/lrp_assert.svh
../../rtl/lrp_ecc_matrix.svh
../../rtl/lrp_adapt.sv
lrp_adapt_formal.sv
