+define+LRP_ASAP7_MACROS
-F files.f
../../../rtl/asap7/lrp_ram_1r1w_asap7.sv
../../../rtl/asap7/lrp_ram_1r1w_bytes_asap7.sv
../../../syn/models/fakeregfile_128x64.sv
