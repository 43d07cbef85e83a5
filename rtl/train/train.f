rtl/train/gys_train_pkg.sv
rtl/train/gys_train_lane.sv
rtl/train/gys_train_txmap.sv
rtl/train/gys_train_rxmap.sv
rtl/train/gys_train_bip.sv
rtl/train/gys_train_tmr.sv
rtl/train/gys_train_fail.sv
rtl/train/gys_train_fsm.sv
rtl/train/gys_train_ctl.sv
rtl/train/gys_train_fec.sv
rtl/train/gys_train.sv
