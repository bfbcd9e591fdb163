+incdir+../../rtl
../../rtl/lrp_pkg.sv
../../rtl/lrp_adapt.sv
lrp_adapt_formal.sv
tb_lrp_adapt_formal.sv
