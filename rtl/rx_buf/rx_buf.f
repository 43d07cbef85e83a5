rtl/rx_buf/gys_rx_buf_route.sv
rtl/rx_buf/gys_rx_buf_stage.sv
rtl/rx_buf/gys_rx_buf_free.sv
rtl/rx_buf/gys_rx_buf_bank.sv
rtl/rx_buf/gys_rx_buf_plist.sv
rtl/rx_buf/gys_rx_buf_rb.sv
rtl/rx_buf/gys_rx_buf_cut.sv
rtl/rx_buf/gys_rx_buf_egress.sv
rtl/rx_buf/gys_rx_buf.sv
