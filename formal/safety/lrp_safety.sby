[tasks]
prove pdr
prove_registered pdr
bmc

[options]
pdr: mode prove
bmc: mode bmc
bmc: depth 48

[engines]
pdr: abc pdr
bmc: smtbmc yices

[script]
prove_registered: read_slang -DSYNTHESIS -DFORMAL -G WindowCycles=6 -G RingDepth=4 -G TimeBits=7 -G CapBits=3 -G RegisteredFire=1 lrp_pkg.sv lrp_ram_1r1w.sv lrp_safety.sv lrp_safety_check.sv lrp_safety_formal.sv --top lrp_safety_formal
prove: read_slang -DSYNTHESIS -DFORMAL -G WindowCycles=6 -G RingDepth=4 -G TimeBits=7 -G CapBits=3 lrp_pkg.sv lrp_ram_1r1w.sv lrp_safety.sv lrp_safety_check.sv lrp_safety_formal.sv --top lrp_safety_formal
bmc: read_slang -DSYNTHESIS -DFORMAL lrp_pkg.sv lrp_ram_1r1w.sv lrp_safety.sv lrp_safety_check.sv lrp_safety_formal.sv --top lrp_safety_formal
prep -top lrp_safety_formal
async2sync
memory_map
opt -fast

[files]
../../rtl/lrp_pkg.sv
../../rtl/lrp_ram_1r1w.sv
../../rtl/lrp_safety.sv
../../rtl/lrp_assert.svh
../../rtl/lrp_ecc_matrix.svh
lrp_safety_check.sv
lrp_safety_formal.sv
