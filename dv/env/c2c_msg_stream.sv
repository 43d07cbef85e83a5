// c2c_msg_stream: a constrained-random stream of messages for one direction: its length, the
// size range, the VC mix, the poison rate and the driver's valid gaps are drawn by randomize();
// the messages themselves are drawn in post_randomize with $urandom (Verilator's randomize()
// is slow and does not size arrays under constraints), one randomize() per stream.
class c2c_msg_stream;
  rand int unsigned n_msgs;
  rand int unsigned min_slots;
  rand int unsigned max_slots;
  rand int unsigned poison_pct;
  rand int unsigned gap_pct;
  rand bit [gys_cfg_pkg::MAX_VCS-1:0] vc_mask;
  int unsigned num_vcs;
  bit [gys_cfg_pkg::MAX_VCS-1:0] vc_all;  // the configuration's VCs
  int unsigned max_gap_pct;  // the test's bound on gaps (0 for full load)
  // Drawn in post_randomize: VC, slots and poison of each message.
  int unsigned msg_vc[];
  int unsigned msg_slots[];
  bit msg_poison[];

  constraint c_len {n_msgs inside {[20 : 60]};}
  constraint c_size {
    min_slots inside {[gys_pkg::MSG_MIN_SLOTS : gys_pkg::MSG_MAX_SLOTS]};
    max_slots inside {[gys_pkg::MSG_MIN_SLOTS : gys_pkg::MSG_MAX_SLOTS]};
    min_slots <= max_slots;
    // Mostly the whole range, sometimes one size only or small or large messages.
    (max_slots - min_slots) dist {
      4 := 6,
      [1 : 3] := 1,
      0 := 1
    };
  }
  constraint c_poison {
    poison_pct dist {
      0 := 8,
      [1 : 10] := 1,
      [11 : 50] := 1
    };
  }
  constraint c_gap {gap_pct <= max_gap_pct;}
  constraint c_vc {
    vc_mask != '0;
    vc_mask <= vc_all;  // no VC beyond the configuration's
  }

  function new(int unsigned num_vcs, int unsigned max_gap_pct = 0);
    this.num_vcs = num_vcs;
    vc_all = '0;
    for (int v = 0; v < int'(num_vcs); v++) vc_all[v] = 1'b1;
    this.max_gap_pct = max_gap_pct;
  endfunction

  // One randomize() of the stream's parameters (and its messages, in post_randomize).
  function bit draw();
    return this.randomize();
  endfunction

  function void post_randomize();
    msg_vc = new[n_msgs];
    msg_slots = new[n_msgs];
    msg_poison = new[n_msgs];
    for (int i = 0; i < int'(n_msgs); i++) begin
      int unsigned vc;
      do vc = ($urandom() >> 7) % num_vcs; while (!vc_mask[vc]);
      msg_vc[i] = vc;
      msg_slots[i] = min_slots + ($urandom() >> 7) % (max_slots - min_slots + 1);
      msg_poison[i] = (($urandom() >> 7) % 100) < poison_pct;
    end
  endfunction

  function string sprint();
    return $sformatf(
        "%0d msgs, %0d..%0d slots, VC mask %b, poison %0d%%, gaps %0d%%",
        n_msgs,
        min_slots,
        max_slots,
        vc_mask,
        poison_pct,
        gap_pct
    );
  endfunction
endclass
