+incdir+.
lrp_pkg.sv
lrp_regs_pkg.sv
lrp_reset_sync.sv
lrp_ram_1r1w.sv
lrp_ram_1r1w_bytes.sv
lrp_ecc_enc.sv
lrp_ecc_dec.sv
lrp_adapt.sv
lrp_bgest.sv
lrp_bgest_prewin.sv
lrp_bgest_ambient.sv
lrp_bgest_coates.sv
lrp_divider.sv
lrp_hist.sv
lrp_hist_ram.sv
lrp_hist_bank.sv
lrp_hist_combine.sv
lrp_hist_ctrl.sv
lrp_hist_queue.sv
lrp_hist_readout.sv
lrp_hist_xbar.sv
lrp_ingress.sv
lrp_ingress_lane.sv
lrp_isqrt.sv
lrp_log2.sv
lrp_log2_table.sv
lrp_mf.sv
lrp_out_compress.sv
lrp_out.sv
lrp_out_agu.sv
lrp_out_axi.sv
lrp_out_burst.sv
lrp_out_dma.sv
lrp_out_fifo.sv
lrp_out_modseq.sv
lrp_out_pack.sv
lrp_out_path.sv
lrp_out_slots.sv
lrp_out_stream.sv
lrp_out_table.sv
lrp_out_wide.sv
lrp_peak.sv
lrp_peak_detect.sv
lrp_peak_list.sv
lrp_peak_threshold.sv
lrp_range.sv
lrp_range_divide.sv
lrp_regs.sv
lrp_regs_bank.sv
lrp_regs_counters.sv
lrp_regs_dma.sv
lrp_regs_validate.sv
lrp_safety.sv
lrp_shot.sv
lrp_spatial.sv
lrp_spatial_gate.sv
lrp_spatial_grid.sv
lrp_spatial_info.sv
lrp_spatial_level.sv
lrp_spatial_ring.sv
lrp_spatial_sum.sv
lrp_zoom.sv
lrp_top.sv
