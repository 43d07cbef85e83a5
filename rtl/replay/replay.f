rtl/replay/gys_replay_prep.sv
rtl/replay/gys_replay_inj.sv
rtl/replay/gys_replay_patch.sv
rtl/replay/gys_replay_ack.sv
rtl/replay/gys_replay_timer.sv
rtl/replay/gys_replay_rtt.sv
rtl/replay/gys_replay_tx.sv
rtl/replay/gys_replay.sv
