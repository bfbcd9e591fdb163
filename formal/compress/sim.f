+incdir+../../rtl
../../rtl/lrp_pkg.sv
../../rtl/lrp_out_fifo.sv
../../rtl/lrp_out_compress.sv
lrp_out_compress_formal.sv
tb_lrp_out_compress_formal.sv
