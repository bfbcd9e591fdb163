+incdir+../../rtl
../../rtl/lrp_pkg.sv
../../rtl/lrp_ecc_enc.sv
../../rtl/lrp_ecc_dec.sv
lrp_ecc_formal.sv
tb_lrp_ecc_formal.sv
