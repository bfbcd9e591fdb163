+incdir+../../../rtl
../../../rtl/lrp_pkg.sv
../../../rtl/lrp_regs_pkg.sv
../../../rtl/lrp_regs_validate.sv
../../../rtl/lrp_regs_bank.sv
../../../rtl/lrp_regs_counters.sv
../../../rtl/lrp_regs_dma.sv
../../../rtl/lrp_regs.sv
../../common/tb_lrp_stream_if.sv
../../common/tb_lrp_pkg.sv
tb_lrp_regs.sv
