// lane_test_reset: the block reset of both ends, first from power-up (random initial state),
// then a second time with the lanes up and random traffic flowing both ways. While each reset
// is applied (from its third cycle, once it has reached the flops and the outputs) neither end
// shows lanes up or a retrain, and after it neither end shows a retrain before its lanes are
// up: the first training after a reset is not a retrain (Unit interfaces, gys_train:
// o_retrain). After each reset the link comes up on the trained map and carries random traffic
// both ways, with every check of the bench on (the transmit tap's scrambler reference among
// them, restarted by the reset).
class lane_test_reset extends lane_test;

  // Reset cycles of end A in reset_ends (cycles(16)) from the tap's RST_SEED_CYC-th on; end
  // B's reset is as long in its own cycles or longer.
  localparam int unsigned RST_WORDS = 16 - lane_tx_tap::RST_SEED_CYC + 1;

  function new(lane_env e, virtual lane_clk_if v, string n);
    super.new(e, v, n);
  endfunction

  function void check_quiet(string what);
    for (int e = 0; e < 2; e++) begin
      if (env.out[e].lanes_up || env.out[e].retrain) begin
        lane_log::fail($sformatf(
                       "end %0d %s: lanes up %0d, retrain %0d in the block reset",
                       e,
                       what,
                       env.out[e].lanes_up,
                       env.out[e].retrain
                       ));
      end
    end
  endfunction

  // The block reset of both ends (reset_ends), checked at every cycle of A from its third.
  task reset_checked(string what);
    fork
      reset_ends();
      begin
        cycles(3);
        repeat (12) begin
          check_quiet(what);
          cycles(1);
        end
      end
    join
  endtask

  // Counts of the transmit tap's scrambler checks, taken before a reset.
  longint unsigned seed0[2][MAXP];
  longint unsigned scr0 [2][MAXP];

  function void mark_words();
    for (int e = 0; e < 2; e++) begin
      for (int p = 0; p < int'(env.nphy); p++) begin
        seed0[e][p] = env.tap[e].seed_words[p];
        scr0[e][p]  = env.tap[e].scr_words[p];
      end
    end
  endfunction

  // Since mark_words, every lane of both ends had PHY words of the reset checked against the
  // scrambler's reset state (one per reset cycle from the tap's RST_SEED_CYC-th), and at
  // least n words after it checked by the self-synchronizing reference.
  function void check_words(string what, longint unsigned n);
    longint unsigned ns;
    longint unsigned nw;
    for (int e = 0; e < 2; e++) begin
      for (int p = 0; p < int'(env.nphy); p++) begin
        ns = env.tap[e].seed_words[p] - seed0[e][p];
        nw = env.tap[e].scr_words[p] - scr0[e][p];
        if (ns < RST_WORDS || nw < n) begin
          lane_log::fail($sformatf(
                         {
                           "%s: end %0d lane %0d: %0d PHY words checked from the reset state ",
                           "(at least %0d), %0d after the reset (at least %0d)"
                         },
                         what,
                         e,
                         p,
                         ns,
                         RST_WORDS,
                         nw,
                         n
                         ));
        end
      end
    end
  endfunction

  // Up again after a reset, with no retrain shown by an end before its lanes are up.
  task wait_up_first(string what);
    int unsigned n;
    bit [1:0] up;
    n = 0;
    up = '0;
    lane_log::phase = {"training after the reset ", what};
    while (up != 2'b11) begin
      cycles(1);
      n++;
      for (int e = 0; e < 2; e++) begin
        if (env.out[e].lanes_up) up[e] = 1'b1;
        if (!up[e] && env.out[e].retrain) begin
          lane_log::fail($sformatf("end %0d: retrain shown before the first link up", e));
        end
      end
      if (n > up_timeout) lane_log::fail($sformatf("link not up after %0d cycles", up_timeout));
    end
    lane_log::note($sformatf("lanes up at both ends after %0d cycles", n));
  endtask

  virtual task run();
    bit [MAXP-1:0] en;
    en = '0;
    for (int q = 0; q < int'(env.nphy); q++) en[q] = 1;
    set_lanes(en, 256, 300);
    set_skew(1);
    mark_words();
    reset_checked("from power-up");
    wait_up_first("from power-up");
    check_trained(en);
    traffic(lane_flit_src::SRC_RANDOM, 2000);
    check_clean("before the second reset");
    check_words("from power-up", 2000);
    mark_words();
    // The sources are still offering: the second reset cuts the traffic and the lanes in
    // data mode at once (the flits in flight are lost with the reset).
    reset_checked("with the lanes up");
    wait_up_first("with the lanes up");
    check_trained(en);
    traffic(lane_flit_src::SRC_RANDOM, 2000);
    drain();
    check_clean("after the second reset");
    check_words("with the lanes up", 2000);
    pass();
  endtask

endclass
