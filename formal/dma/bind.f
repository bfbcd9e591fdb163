+incdir+../../rtl
../../rtl/lrp_pkg.sv
../../rtl/lrp_out_fifo.sv
../../rtl/lrp_out_table.sv
../../rtl/lrp_out_modseq.sv
../../rtl/lrp_out_agu.sv
lrp_out_bind_formal.sv
tb_lrp_out_bind_formal.sv
