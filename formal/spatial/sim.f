+incdir+../../rtl
../../rtl/lrp_pkg.sv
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
tb_lrp_spatial_formal.sv
