// lane_test_prbs_cnt: the PRBS wrong-bit count of gys_pcs and its clear (Lane format, PRBS:
// one error per wrong bit while locked; registers page, PRBS_ERR_CNT, WC: a read after the
// clear returns the cleared value). PRBS-7 on every lane both ways; on one lane of A towards
// B, bursts that keep the PRBS lock (every twelfth 66-bit word wholly inverted on the wire: 66
// wrong bits a word). Checked at B: the count reaches the wrong bits sent within a few lane
// cycles of the burst (no lag of one bit per cycle); a clear made 40 lane cycles after a
// burst is done (busy low) with a count of zero, which stays zero on a clean line; a burst
// after the clear is counted exactly; a clear in the middle of a burst leaves no more than
// the bits sent since the clear pulse and no fewer than those sent after busy fell.
class lane_test_prbs_cnt extends lane_test;

  localparam int unsigned BURST_WORDS = 20;  // inverted words per burst
  // Lane cycles between inverted words: the wire's bit offset spreads an inverted word over
  // two received words, so one in twelve keeps the errored words of a 64-word window below
  // the checker's lock-loss count (16).
  localparam int unsigned SPACING = 12;
  localparam int unsigned SETTLE = 24;  // lane cycles for the count to reach the wire
  localparam int unsigned BUSY_MAX = 64;  // lane cycles a clear may be busy

  int unsigned lane;
  int unsigned sent;  // wrong bits sent on the lane so far

  function new(lane_env e, virtual lane_clk_if v, string n);
    super.new(e, v, n);
  endfunction

  function int unsigned count();
    return int'(env.out[1].prbs_cnt[lane]);
  endfunction

  // One word of the lane wholly inverted on the wire (the next word A sends).
  task invert_word();
    env.chan[0][lane].invert = 1;
    cycles(1);
    env.chan[0][lane].invert = 0;
    sent += WORD_BITS;
  endtask

  task burst(int unsigned words);
    for (int w = 0; w < int'(words); w++) begin
      invert_word();
      cycles(SPACING - 1);
    end
  endtask

  // Pulses the clear at B and waits until it is done; returns the bits sent up to the pulse
  // and up to the cycle busy fell.
  task clear(output int unsigned at_pulse, output int unsigned at_done);
    int unsigned t;
    // The bench gives the pulse in B's next cycle; busy is seen in the sample after the next.
    env.inp[1].prbs_cnt_clr[lane] = 1;
    at_pulse = sent;
    t = 0;
    while (!env.out[1].prbs_cnt_busy[lane]) begin
      cycles_b(1);
      if (++t > 4) begin
        lane_log::fail("clear: not busy after the pulse");
        break;
      end
    end
    while (env.out[1].prbs_cnt_busy[lane]) begin
      cycles_b(1);
      if (++t > BUSY_MAX) begin
        lane_log::fail($sformatf("clear: busy for more than %0d lane cycles", BUSY_MAX));
        break;
      end
    end
    at_done = sent;
    lane_log::measured("prbs_clear_busy", longint'(t), "lane cycles", $sformatf("<= %0d", BUSY_MAX
                       ));
  endtask

  virtual task run();
    bit [MAXP-1:0] en;
    int unsigned base;
    int unsigned at_pulse;
    int unsigned at_done;
    int unsigned k;
    en = '0;
    for (int q = 0; q < int'(env.nphy); q++) en[q] = 1;
    set_lanes(en, 1024, 1024);
    set_skew(2);
    lane = lane_log::rnd(env.nphy);
    reset_ends();
    cycles(200);
    lane_log::phase = "PRBS-7";
    for (int e = 0; e < 2; e++) begin
      env.inp[e].cfg.prbs_mode  = PRBS_7;
      env.inp[e].cfg.prbs_lanes = '0;
      for (int p = 0; p < int'(env.nphy); p++) env.inp[e].cfg.prbs_lanes[p] = 1;
    end
    cycles(600);
    if (!env.out[1].prbs_locked[lane]) lane_log::fail($sformatf("B lane %0d: no PRBS lock", lane));
    // Start from a cleared count: what the checker counted while it locked is not predicted.
    sent = 0;
    clear(at_pulse, at_done);
    cycles(100);
    if (count() != 0) lane_log::fail($sformatf("count %0d on a clean line after a clear", count()));

    // A burst, then the count follows the wire within a few lane cycles.
    lane_log::phase = "burst";
    burst(BURST_WORDS);
    cycles(SETTLE);
    lane_log::measured("prbs_burst_bits", longint'(count()), "bits", $sformatf("%0d", sent));
    if (count() != sent) begin
      lane_log::fail(
          $sformatf(
          "%0d wrong bits counted %0d lane cycles after a burst of %0d", count(), SETTLE, sent));
    end
    // The clear 40 lane cycles after the last inverted word: zero, and zero it stays.
    lane_log::phase = "clear after burst";
    cycles(40 - SETTLE);
    clear(at_pulse, at_done);
    if (count() != 0) lane_log::fail($sformatf("count %0d right after the clear", count()));
    cycles(2000);
    lane_log::measured("prbs_after_clear_bits", longint'(count()), "bits", "0");
    if (count() != 0) begin
      lane_log::fail($sformatf("count %0d 2000 lane cycles after the clear, clean line", count()));
    end
    // A burst after the clear is counted exactly.
    lane_log::phase = "burst after clear";
    base = sent;
    burst(BURST_WORDS / 2);
    cycles(SETTLE);
    if (count() != sent - base) begin
      lane_log::fail($sformatf("%0d counted after the clear, %0d sent", count(), sent - base));
    end
    // A clear in the middle of a burst: only bits sent after the clear pulse count.
    lane_log::phase = "clear in a burst";
    fork
      burst(BURST_WORDS);
      begin
        cycles(SPACING * BURST_WORDS / 2);
        clear(at_pulse, at_done);
      end
    join
    cycles(SETTLE);
    k = count();
    if ((k > sent - at_pulse) || (k < sent - at_done)) begin
      lane_log::fail($sformatf(
                     "count %0d after a clear in a burst: %0d sent after the pulse, %0d after busy",
                     k,
                     sent - at_pulse,
                     sent - at_done
                     ));
    end
    if (!env.out[1].prbs_locked[lane]) lane_log::fail("B lost the PRBS lock in the bursts");
    lane_log::note($sformatf("lane %0d: %0d wrong bits sent in all", lane, sent));
    pass();
  endtask

endclass
