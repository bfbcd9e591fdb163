+incdir+../../../rtl
+define+LRP_HIST_ROOT=tb_lrp_hist_readout
../../../rtl/lrp_pkg.sv
../../../rtl/lrp_ram_1r1w.sv
../../../rtl/lrp_ram_1r1w_bytes.sv
../../../rtl/lrp_ecc_dec.sv
../../../rtl/lrp_hist_ram.sv
../../../rtl/lrp_hist_readout.sv
../../common/tb_lrp_stream_if.sv
../../common/tb_lrp_pkg.sv
../../top/tb_lrp_hist_backdoor.sv
tb_lrp_hist_readout.sv
