+incdir+../../../rtl
../../../rtl/lrp_pkg.sv
../../../rtl/lrp_isqrt.sv
../../../rtl/lrp_peak_detect.sv
../../../rtl/lrp_peak_list.sv
../../../rtl/lrp_peak_threshold.sv
../../../rtl/lrp_peak.sv
../../common/tb_lrp_stream_if.sv
../../common/tb_lrp_pkg.sv
tb_lrp_peak.sv
