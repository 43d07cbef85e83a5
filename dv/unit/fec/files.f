+incdir+dv/unit/fec
dv/unit/fec/fec_ref_pkg.sv
dv/unit/fec/fec_tb_pkg.sv
dv/unit/fec/tb_fec.sv
