+incdir+../../rtl
../../rtl/lrp_pkg.sv
../../rtl/lrp_ecc_enc.sv
../../rtl/lrp_ecc_dec.sv
../../rtl/lrp_hist_ram.sv
../../rtl/lrp_hist_ctrl.sv
../../rtl/lrp_hist_combine.sv
../../rtl/lrp_hist_queue.sv
../../rtl/lrp_hist_xbar.sv
../../rtl/lrp_hist_bank.sv
../../rtl/lrp_hist_readout.sv
../../rtl/lrp_hist.sv
lrp_hist_formal.sv
tb_lrp_hist_formal.sv
