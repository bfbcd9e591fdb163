# The trigger, frame sync and gate pins must each be the output of one flop
read_slang -DSYNTHESIS -I rtl rtl/lrp_pkg.sv rtl/lrp_ram_1r1w.sv rtl/lrp_safety.sv rtl/lrp_shot.sv --top lrp_shot
prep -top lrp_shot
flatten
opt_clean
select -assert-none o:laser_trig_o %ci2 w:* %d t:$adff %d t:$aldff %d t:$dff %d
select -assert-none o:frame_sync_o %ci2 w:* %d t:$adff %d t:$aldff %d t:$dff %d
select -assert-none o:spad_gate_o %ci2 w:* %d t:$adff %d t:$aldff %d t:$dff %d
select -assert-count 1 o:laser_trig_o %ci2 t:$adff t:$aldff t:$dff %u %u %i
select -assert-count 1 o:frame_sync_o %ci2 t:$adff t:$aldff t:$dff %u %u %i
select -assert-count 1 o:spad_gate_o %ci2 t:$adff t:$aldff t:$dff %u %u %i
