rtl/replay/gys_replay_prep.sv
rtl/replay/gys_replay_inj.sv
rtl/replay/gys_replay_tx.sv
rtl/replay/gys_replay.sv
