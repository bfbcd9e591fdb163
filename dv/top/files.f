-F ../../rtl/lrp.f
tb_lrp_top_pkg.sv
tb_lrp_clock_reset.sv
tb_lrp_apb_driver.sv
tb_lrp_hist_preload.sv
tb_lrp_hist_backdoor.sv
tb_lrp_hist_faults.sv
tb_lrp_tdc_model.sv
tb_lrp_laser_monitor.sv
tb_lrp_safety_monitor.sv
tb_lrp_axis_sink.sv
tb_lrp_axi_memory.sv
tb_lrp_port_monitor.sv
tb_lrp_coverage.sv
tb_lrp_top.sv
