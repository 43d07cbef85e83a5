gys_cfg_pkg.sv
gys_pkg.sv
gys_tx_qos_pick.sv
fv_tx_qos_pick.sv
