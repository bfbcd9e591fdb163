lrp_ram_1r1w_asap7.sv
lrp_ram_1r1w_bytes_asap7.sv
../../syn/models/fakeregfile_128x64.sv
