rtl/fec/gys_fec_pkg.sv
rtl/fec/gys_fec_enc.sv
rtl/fec/gys_fec_syn.sv
rtl/fec/gys_fec_bm.sv
rtl/fec/gys_fec_chien.sv
rtl/fec/gys_fec_dec.sv
rtl/fec/gys_fec.sv
