gys_cfg_pkg.sv
gys_pkg.sv
gys_credit_tx.sv
fv_credit_tx.sv
