+incdir+../../../rtl
../../../rtl/lrp_pkg.sv
../../../rtl/lrp_ram_1r1w.sv
../../../rtl/lrp_out_fifo.sv
../../../rtl/lrp_out_table.sv
../../../rtl/lrp_out_modseq.sv
../../../rtl/lrp_out_agu.sv
../../../rtl/lrp_out_pack.sv
../../../rtl/lrp_out_wide.sv
../../../rtl/lrp_out_compress.sv
../../../rtl/lrp_out_burst.sv
../../../rtl/lrp_out_axi.sv
../../../rtl/lrp_out_path.sv
../../../rtl/lrp_out_dma.sv
../../../rtl/lrp_out_slots.sv
../../../rtl/lrp_out_stream.sv
../../../rtl/lrp_out.sv
../../common/tb_lrp_stream_if.sv
../../common/tb_lrp_pkg.sv
tb_lrp_out.sv
