gys_cfg_pkg.sv
gys_fifo.sv
gys_rx_buf_free.sv
fv_rx_buf_free.sv
