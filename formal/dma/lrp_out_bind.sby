[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 20
cover: mode cover
cover: depth 20

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top lrp_out_bind_formal -I . lrp_pkg.sv lrp_out_fifo.sv lrp_out_table.sv lrp_out_modseq.sv lrp_out_agu.sv lrp_out_bind_formal.sv
prep -top lrp_out_bind_formal
async2sync
memory_map
opt -fast

[files]
../../rtl/lrp_pkg.sv
../../rtl/lrp_assert.svh
../../rtl/lrp_ecc_matrix.svh
../../rtl/lrp_out_fifo.sv
../../rtl/lrp_out_table.sv
../../rtl/lrp_out_modseq.sv
../../rtl/lrp_out_agu.sv
lrp_out_bind_formal.sv
