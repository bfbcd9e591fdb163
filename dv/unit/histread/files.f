+incdir+../../../rtl
../../../rtl/lrp_pkg.sv
../../../rtl/lrp_ram_1r1w.sv
../../../rtl/lrp_ram_1r1w_bytes.sv
../../../rtl/lrp_hist_ram.sv
../../common/tb_lrp_stream_if.sv
../../common/tb_lrp_pkg.sv
tb_lrp_hist_ram.sv
