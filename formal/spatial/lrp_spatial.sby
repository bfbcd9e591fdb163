[tasks]
prove_cols2 default
prove_cols4 default
cover
bmc

[options]
prove_cols2: mode prove
prove_cols2: depth 3
prove_cols4: mode prove
prove_cols4: depth 3
cover: mode cover
cover: depth 34
cover: vcd off
bmc: mode bmc
bmc: depth 36

[engines]
smtbmc bitwuzla

[script]
cover: read_slang -DSYNTHESIS -DFORMAL --top lrp_spatial_formal -G Channels=8 -G Groups=2 -G ColsLimit=2 -I . lrp_pkg.sv lrp_ram_1r1w.sv lrp_isqrt.sv lrp_spatial_grid.sv lrp_spatial_ring.sv lrp_spatial_sum.sv lrp_spatial_gate.sv lrp_spatial_level.sv lrp_spatial_info.sv lrp_spatial.sv lrp_spatial_formal.sv
bmc: read_slang -DSYNTHESIS -DFORMAL --top lrp_spatial_formal -G Channels=8 -G Groups=2 -G ColsLimit=2 -I . lrp_pkg.sv lrp_ram_1r1w.sv lrp_isqrt.sv lrp_spatial_grid.sv lrp_spatial_ring.sv lrp_spatial_sum.sv lrp_spatial_gate.sv lrp_spatial_level.sv lrp_spatial_info.sv lrp_spatial.sv lrp_spatial_formal.sv
prove_cols2: read_slang -DSYNTHESIS -DFORMAL --top lrp_spatial_formal -G ColsLimit=2 -I . lrp_pkg.sv lrp_ram_1r1w.sv lrp_isqrt.sv lrp_spatial_grid.sv lrp_spatial_ring.sv lrp_spatial_sum.sv lrp_spatial_gate.sv lrp_spatial_level.sv lrp_spatial_info.sv lrp_spatial.sv lrp_spatial_formal.sv
prove_cols4: read_slang -DSYNTHESIS -DFORMAL --top lrp_spatial_formal -G ColsLimit=4 -I . lrp_pkg.sv lrp_ram_1r1w.sv lrp_isqrt.sv lrp_spatial_grid.sv lrp_spatial_ring.sv lrp_spatial_sum.sv lrp_spatial_gate.sv lrp_spatial_level.sv lrp_spatial_info.sv lrp_spatial.sv lrp_spatial_formal.sv
hierarchy -top lrp_spatial_formal
# Cut before prep, whose optimization would otherwise fold the info contract into the uncut logic
cutpoint lrp_spatial_formal/u_dut.u_info.*_o
prep -top lrp_spatial_formal
async2sync
memory_map
opt -fast

[files]
../../rtl/lrp_pkg.sv
../../rtl/lrp_assert.svh
../../rtl/lrp_ecc_matrix.svh
../../rtl/lrp_ram_1r1w.sv
../../rtl/lrp_isqrt.sv
../../rtl/lrp_spatial_grid.sv
../../rtl/lrp_spatial_ring.sv
../../rtl/lrp_spatial_sum.sv
../../rtl/lrp_spatial_gate.sv
../../rtl/lrp_spatial_level.sv
../../rtl/lrp_spatial_info.sv
../../rtl/lrp_spatial.sv
lrp_spatial_formal.sv
