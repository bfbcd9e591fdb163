+incdir+../../../rtl
../../../rtl/lrp_pkg.sv
../../../rtl/lrp_ram_1r1w.sv
../../../rtl/lrp_divider.sv
../../../rtl/lrp_log2_table.sv
../../../rtl/lrp_log2.sv
../../../rtl/lrp_bgest_coates.sv
../../../rtl/lrp_bgest_prewin.sv
../../../rtl/lrp_bgest_ambient.sv
../../../rtl/lrp_bgest.sv
../../common/tb_lrp_stream_if.sv
../../common/tb_lrp_pkg.sv
tb_lrp_bgest.sv
