+incdir+../../../rtl
../../../rtl/lrp_divider.sv
divider_harness.sv
tb_lrp_divider.sv
