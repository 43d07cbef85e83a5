rtl/pkg/gys_cfg_pkg.sv
rtl/pkg/gys_pkg.sv
rtl/common/gys_crc32_row.sv
rtl/common/gys_fifo.sv
rtl/common/gys_ram_pkg.sv
rtl/common/gys_ram_sp.sv
rtl/replay/gys_replay_prep.sv
rtl/replay/gys_replay_inj.sv
rtl/replay/gys_replay_patch.sv
rtl/replay/gys_replay_ack.sv
rtl/replay/gys_replay_timer.sv
rtl/replay/gys_replay_rtt.sv
rtl/replay/gys_replay_tx.sv
rtl/replay/gys_replay.sv
rtl/rx_check/gys_rx_check_hdr.sv
rtl/rx_check/gys_rx_check_hold.sv
rtl/rx_check/gys_rx_check.sv
+incdir+dv/unit/link
dv/unit/link/link_tb_pkg.sv
dv/unit/link/tb_link.sv
