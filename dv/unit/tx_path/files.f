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
rtl/tx_qos/gys_tx_qos_ingress.sv
rtl/tx_qos/gys_tx_qos_vc.sv
rtl/tx_qos/gys_tx_qos_pick.sv
rtl/tx_qos/gys_tx_qos.sv
rtl/flit_pack/gys_flit_pack_place.sv
rtl/flit_pack/gys_flit_pack.sv
rtl/top/gys_c2c_port_chk.sv
dv/unit/tx_path/tx_path_if.sv
dv/unit/tx_path/tx_log.sv
dv/unit/tx_path/tx_msg.sv
dv/unit/tx_path/tx_vc_driver.sv
dv/unit/tx_path/tx_credit_model.sv
dv/unit/tx_path/tx_pack_model.sv
dv/unit/tx_path/tx_scoreboard.sv
dv/unit/tx_path/tx_qos_model.sv
dv/unit/tx_path/tx_row_monitor.sv
dv/unit/tx_path/tx_env.sv
dv/unit/tx_path/tx_test_base.sv
dv/unit/tx_path/tx_rate_test.sv
dv/unit/tx_path/tx_event_test.sv
dv/unit/tx_path/tx_qos_test.sv
dv/unit/tx_path/tx_fec_test.sv
dv/unit/tx_path/tx_test.sv
dv/unit/tx_path/tb_tx_path.sv
