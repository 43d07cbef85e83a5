rtl/pkg/gys_cfg_pkg.sv
rtl/pkg/gys_pkg.sv
rtl/common/gys_sync.sv
rtl/common/gys_rst_sync.sv
rtl/common/gys_pulse_sync.sv
rtl/common/gys_bus_sync.sv
rtl/common/gys_async_fifo.sv
rtl/common/gys_fifo.sv
rtl/common/gys_ram_pkg.sv
rtl/common/gys_ram_sp.sv
rtl/common/gys_ram_1r1w.sv
rtl/common/gys_clk_mux.sv
rtl/common/gys_clk_gate.sv
rtl/common/gys_crc32_row.sv
rtl/common/gys_rr_arb.sv
rtl/rx_buf/gys_rx_buf_route.sv
rtl/rx_buf/gys_rx_buf_stage.sv
rtl/rx_buf/gys_rx_buf_free.sv
rtl/rx_buf/gys_rx_buf_bank.sv
rtl/rx_buf/gys_rx_buf_plist.sv
rtl/rx_buf/gys_rx_buf_rb.sv
rtl/rx_buf/gys_rx_buf_cut.sv
rtl/rx_buf/gys_rx_buf_egress.sv
rtl/rx_buf/gys_rx_buf.sv
rtl/credit/gys_credit_tx.sv
rtl/credit/gys_credit_rx.sv
rtl/credit/gys_credit_req.sv
rtl/credit/gys_credit.sv
dv/unit/rx_path/rx_path_if.sv
dv/unit/rx_path/rx_msg.sv
dv/unit/rx_path/rx_ref_model.sv
dv/unit/rx_path/rx_sender.sv
dv/unit/rx_path/rx_scoreboard.sv
dv/unit/rx_path/rx_credit_check.sv
dv/unit/rx_path/rx_cflit.sv
dv/unit/rx_path/rx_avail_model.sv
dv/unit/rx_path/rx_env.sv
dv/unit/rx_path/rx_test.sv
dv/unit/rx_path/rx_test_reset_entry.sv
dv/unit/rx_path/rx_test_ct.sv
dv/unit/rx_path/tb_rx_path.sv
