# The APB response and interrupt pins must each be the output of one flop
read_slang -DSYNTHESIS -I rtl rtl/lrp_pkg.sv rtl/lrp_regs_pkg.sv rtl/lrp_regs_validate.sv rtl/lrp_regs_bank.sv rtl/lrp_regs_counters.sv rtl/lrp_regs_dma.sv rtl/lrp_regs.sv --top lrp_regs
prep -top lrp_regs
flatten
opt_clean
select -assert-none o:pready_o %ci2 w:* %d t:$adff %d t:$aldff %d t:$dff %d
select -assert-none o:prdata_o %ci2 w:* %d t:$adff %d t:$aldff %d t:$dff %d
select -assert-none o:pslverr_o %ci2 w:* %d t:$adff %d t:$aldff %d t:$dff %d
select -assert-none o:irq_o %ci2 w:* %d t:$adff %d t:$aldff %d t:$dff %d
select -assert-count 1 o:pready_o %ci2 t:$adff t:$aldff t:$dff %u %u %i
select -assert-count 1 o:prdata_o %ci2 t:$adff t:$aldff t:$dff %u %u %i
select -assert-count 1 o:pslverr_o %ci2 t:$adff t:$aldff t:$dff %u %u %i
select -assert-count 1 o:irq_o %ci2 t:$adff t:$aldff t:$dff %u %u %i
# lrp_adapt turns adapt_next_o into auto_shifts_i within the cycle, so adapt_next_o must come from
# flops alone, and next_snapshot_o may depend on no input but the two AUTO tables
select -assert-none o:adapt_next_o %ci*:-$adff,$adffe,$aldff,$dff,$dffe i:* %i
select -assert-none o:next_snapshot_o %ci*:-$adff,$adffe,$aldff,$dff,$dffe i:* %i i:auto_shifts_i i:auto_windows_i %u %d
select -assert-count 2 o:next_snapshot_o %ci*:-$adff,$adffe,$aldff,$dff,$dffe i:* %i
