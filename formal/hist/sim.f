+incdir+../../rtl
../../rtl/lrp_pkg.sv
../../rtl/lrp_hist_combine.sv
../../rtl/lrp_hist_queue.sv
../../rtl/lrp_hist_xbar.sv
../../rtl/lrp_hist_bank.sv
lrp_hist_formal.sv
tb_lrp_hist_formal.sv
