+incdir+../../rtl
../../rtl/lrp_pkg.sv
../../rtl/lrp_ram_1r1w.sv
../../rtl/lrp_out_fifo.sv
../../rtl/lrp_out_burst.sv
../../rtl/lrp_out_axi.sv
lrp_out_dma_formal.sv
tb_lrp_out_dma_formal.sv
