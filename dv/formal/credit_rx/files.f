gys_cfg_pkg.sv
gys_pkg.sv
gys_rr_arb.sv
gys_credit_rx.sv
fv_credit_rx.sv
