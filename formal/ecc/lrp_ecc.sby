[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 1
cover: vcd off

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top lrp_ecc_formal -I . lrp_pkg.sv lrp_ecc_enc.sv lrp_ecc_dec.sv lrp_ecc_formal.sv
prep -top lrp_ecc_formal
opt -fast

[files]
../../rtl/lrp_pkg.sv
../../rtl/lrp_assert.svh
../../rtl/lrp_ecc_matrix.svh
../../rtl/lrp_ecc_enc.sv
../../rtl/lrp_ecc_dec.sv
lrp_ecc_formal.sv
