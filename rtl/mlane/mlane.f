rtl/mlane/gys_mlane_tx.sv
rtl/mlane/gys_mlane_rx_class.sv
rtl/mlane/gys_mlane_deskew.sv
rtl/mlane/gys_mlane_destripe.sv
rtl/mlane/gys_mlane.sv
