[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 14
cover: mode cover
cover: depth 16

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top lrp_out_dma_formal -I . lrp_pkg.sv lrp_ram_1r1w.sv lrp_out_fifo.sv lrp_out_burst.sv lrp_out_axi.sv lrp_out_dma_formal.sv
prep -top lrp_out_dma_formal
async2sync
memory_map
opt -fast

[files]
../../rtl/lrp_pkg.sv
../../rtl/lrp_assert.svh
../../rtl/lrp_ecc_matrix.svh
../../rtl/lrp_ram_1r1w.sv
../../rtl/lrp_out_fifo.sv
../../rtl/lrp_out_burst.sv
../../rtl/lrp_out_axi.sv
lrp_out_dma_formal.sv
