+incdir+../../../rtl
../../../rtl/lrp_pkg.sv
../../../rtl/lrp_out_fifo.sv
../../../rtl/lrp_out_compress.sv
../../common/tb_lrp_stream_if.sv
../../common/tb_lrp_pkg.sv
tb_lrp_out_compress.sv
tb_lrp_out_compress_small.sv
tb_lrp_out_compress_pairs.sv
