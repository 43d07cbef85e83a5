// c2c_test_ct_base: frame of the top-level tests of the cut-through receive mode (Cut-through
// receive with late poison). The constructor sets each end's RX_CTRL.CUT_THROUGH for the
// bring-up (written and applied while the link reset holds; +ct plusargs, when given, take its
// place: a test run in another mode as a check of the bench); the final checks read
// LINK_STATUS.CUT_THROUGH of both ends. The flit errors are placed by the lane model in a new
// data flit (the header block, or a block of a later block time of the flit, one scrambled
// payload bit of 0 to 5 so that the descrambler's copies stay in that block); with straddle,
// in the next new flit whose slot 0 continues a message that began in the flit before it, so
// that a message whose first beats may already have left has part of it in the bad flit
// (load_with_errors: a message with at least a whole beat of slots in the flit before, so that
// its first beat can leave before the bad flit's verdict: at SOCKET's 64-byte rows an entry
// reaches the receive buffer only a few core cycles before its flit's verdict).
// Each placed flit far enough from the last is one error episode of the model (one NACK, one
// replay run); the abort check (c2c_ct_check) allows each abort from the bench's record.
class c2c_test_ct_base extends c2c_test_reg_base;
  localparam int unsigned FLIT_BLKS = 32;
  localparam longint unsigned PLACE_MAX = 20_000;  // lane cycles until a flit fits the request
  // Lane cycles between flit errors of one direction: the episode (NACK, replay) closes within
  // a few hundred lane cycles, also at TESTCHIP's two lanes.
  localparam int unsigned SPACING = 1500;

  function new(c2c_env env, string name, bit ct_a = 1, bit ct_b = 1);
    super.new(env, name);
    // +ct, +ct_a, +ct_b given: the plusargs' modes (a bench check in another mode)
    if (!env.ct_checked) env.set_ct(ct_a, ct_b);
  endfunction

  // Blocks of a row (ROW_W / 64: the fabric row width)
  function int unsigned row_blocks();
    return env.row_bytes / 8;
  endfunction

  // The first block of the flit's last row, and the block whose upper half is the CRC field
  function int unsigned last_row_block();
    return FLIT_BLKS - row_blocks();
  endfunction

  function int unsigned crc_block();
    return FLIT_BLKS - 1;
  endfunction

  // Slots of one egress beat (ROW_W / 128)
  function int unsigned beat_slots();
    return env.row_bytes / 16;
  endfunction

  // Places n flit errors in direction d (one flit each, chain: n new flits in a row) at block
  // blk, and waits until all of them entered the channel; episodes: the model's error
  // episodes they open. With straddle, lead: the straddling message's least slots in the flit
  // before; with want_seq, win: the flits before it that may be taken when a message
  // straddles into them; with out_max above 0 (in place of straddle, want_seq and chain): a
  // flit whose last slot holds a message of VC out_vc (any: -1) that began in it with out_min
  // to out_max slots, continues into the next flit and is its only message of that VC
  // (c2c_lane_if, placement).
  task automatic place(int unsigned d, int unsigned n, int unsigned blk, bit straddle,
                       bit chain = 0, int want_seq = -1, int unsigned episodes = 1,
                       int unsigned lead = 0, int unsigned win = 0, int unsigned out_min = 0,
                       int unsigned out_max = 0, int out_vc = -1);
    longint unsigned t;
    int unsigned n_before;
    if ((blk != 0) && (blk < (1 << env.probe[d].tx_width))) begin
      $fatal(1, "%s: block %0d is in the header's block time at this width", name, blk);
    end
    // Chosen with the header's second block (block time 1 at x1, else 0): the error must lie
    // in a later block time
    if ((out_max != 0) && ((blk < 2) || (blk < (1 << env.probe[d].tx_width)))) begin
      $fatal(1, "%s: block %0d is too early for a placement straddling out", name, blk);
    end
    if ((out_max != 0) && (straddle || chain || (want_seq >= 0))) begin
      $fatal(1, "%s: a placement straddling out takes no straddle, chain or SEQ", name);
    end
    n_before = env.lane[d].ct_placed_ord.size();
    env.lane[d].ct_place_blk = blk;
    env.lane[d].ct_place_bit = env.pick(6);
    env.lane[d].ct_place_straddle = straddle;
    env.lane[d].ct_place_lead = lead;
    env.lane[d].ct_place_want_win = win;
    env.lane[d].ct_place_chain = chain;
    env.lane[d].ct_place_copies = 1;
    env.lane[d].ct_place_want_seq = want_seq;
    env.lane[d].ct_place_out_min = out_min;
    env.lane[d].ct_place_out_max = out_max;
    env.lane[d].ct_place_out_vc = out_vc;
    env.lane[d].ct_place_req = n;
    t = 0;
    while (env.lane[d].ct_place_req != 0) begin
      env.lane_cycles(1);
      t++;
      if (t > PLACE_MAX) begin
        $fatal(1, "%s: dir %0d: %0d of %0d flit errors not placed after %0d lane cycles", name, d,
               env.lane[d].ct_place_req, n, PLACE_MAX);
      end
    end
    env.lane[d].ct_place_out_max = 0;
    env.model.episodes[d] += episodes;
    for (int i = n_before; i < env.lane[d].ct_placed_ord.size(); i++) begin
      $display("[%0t] %s: dir %0d: flit %0d (SEQ %0d) hit in block %0d%s%s", $time, name, d,
               env.lane[d].ct_placed_ord[i], env.lane[d].ct_placed_seq[i], blk,
               (env.lane[d].ct_placed_vc[i] >= 0) ? $sformatf
               (", VC %0d message %0d straddles into it (%0d slots before it)",
                env.lane[d].ct_placed_vc[i], env.lane[d].ct_placed_msg[i],
                env.lane[d].ct_placed_lead[i]) : "",
               (env.lane[d].ct_placed_out_vc[i] >= 0) ? $sformatf
               (", VC %0d message %0d straddles out of it (%0d slots in it)",
                env.lane[d].ct_placed_out_vc[i], env.lane[d].ct_placed_out_msg[i],
                env.lane[d].ct_placed_out_n[i]) : "");
    end
  endtask

  // Full load both ways with random sizes (aborts need messages of two beats or more), n
  // straddled flit errors per direction at block blk, SPACING apart, each straddled by a
  // message with a whole beat in the flit before; both directions at once.
  task automatic load_with_errors(int unsigned n, int unsigned blk, int unsigned poison_pct = 5);
    fork
      begin
        env.keep_fed(4, 1, 5, '1, poison_pct);
      end
    join_none
    env.lane_cycles(2000);
    for (int i = 0; i < int'(n); i++) begin
      fork
        place(0, 1, blk, 1, 0, -1, 1, beat_slots());
        place(1, 1, blk, 1, 0, -1, 1, beat_slots());
      join
      env.lane_cycles(SPACING);
    end
    env.stop_feeding();
  endtask

  // The scenario of the test was reached in direction d: at least n aborts of a message that
  // straddles into a placed flit (its first beats had left before the flit's verdict).
  function void need_straddle_aborts(int unsigned d, int unsigned n);
    $display("MEASURED %s dir%0d_straddle_aborts %0d of %0d placed", name, d,
             env.ct.straddle_aborted[d], env.lane[d].ct_placed_ord.size());
    if (env.ct.straddle_aborted[d] < n) begin
      $fatal(1, "%s: dir %0d: %0d aborts of a message straddling into a bad flit, %s %0d", name, d,
             env.ct.straddle_aborted[d], "the scenario needs at least", n);
    end
  endfunction

  // A placed flit that streams nothing (its SEQ damaged: no tentative entry, no rollback): in
  // direction d no abort at all, each message straddling into a placed flit delivered whole,
  // and at least n of them begun (first beat presented) before the placed flit's resend.
  function void need_straddle_waits(int unsigned d, int unsigned n);
    int unsigned straddlers;
    straddlers = 0;
    foreach (env.lane[d].ct_placed_vc[i]) if (env.lane[d].ct_placed_vc[i] >= 0) straddlers++;
    $display("MEASURED %s dir%0d_straddle_waits %0d of %0d delivered, %0d placed", name, d,
             env.ct.straddle_waited[d], env.ct.straddle_done[d], straddlers);
    if (env.ct.total(d) != 0) begin
      $fatal(1, "%s: dir %0d: %0d aborts, none expected (a flit whose SEQ is not E %s)", name, d,
             env.ct.total(d), "streams no entry");
    end
    if (env.ct.straddle_done[d] != straddlers) begin
      $fatal(1, "%s: dir %0d: %0d of %0d messages straddling into a placed flit delivered", name,
             d, env.ct.straddle_done[d], straddlers);
    end
    if (env.ct.straddle_waited[d] < n) begin
      $fatal(1, "%s: dir %0d: %0d straddling messages begun before the replay, %s %0d", name, d,
             env.ct.straddle_waited[d], "the scenario needs at least", n);
    end
  endfunction

  function void need_aborts(int unsigned d, int unsigned n);
    $display("MEASURED %s dir%0d_aborts %0d", name, d, env.ct.total(d));
    if (env.ct.total(d) < n) begin
      $fatal(1, "%s: dir %0d: %0d aborts, the scenario needs at least %0d", name, d, env.ct.total(d
             ), n);
    end
  endfunction

  // After the final checks: the aborts of each direction, and that each one came back.
  virtual task run();
    super.run();
    for (int d = 0; d < 2; d++) $display("%s: dir %0d: %s", name, d, env.ct.summary(d));
  endtask
endclass
