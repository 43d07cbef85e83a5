// lane_test_rejoin_full: lanes failed at both ends that come back without software when the link
// is at full width on the spare or the wire into A is inverted (unit page train, Return to full
// width, Far-end return, Enabled lanes; protocol page, Training: an inverted TS sets the lane's
// receive inversion). Expected: no clean enabled lane stays failed, whatever its polarity.
// * W_ENABLE_INV (enable_far_inv): enable_far_reset with the wire from B into A of the highest
//   lane B leaves out inverted from the start (TESTCHIP lane 2, the spare; SOCKET lane 5): after
//   B's change both ends at full width with no lane failed within ENABLE_MAX, A's receive
//   inversion set on that lane, no retrain for QUIET_CYCLES.
// * W_SPARE (both_wait_spare): both_wait's first part with the spare enabled: with the TS of a
//   used lane p unreadable both ways (lock kept) A's software retrains, both ends fail p
//   (NO_TRAIN or FAR_REQ) and come up at full width on the spare. Healed, without a clear: one
//   retrain at each end, the first with cause RETURN at least RETURN_CYCLES after it came up,
//   the other RETURN or FAR_TS1; full width with no lane failed within HEAL_FULL_MAX of the
//   heal, no retrain for QUIET_CYCLES.
// * W_SPARE_INV (both_wait_inv): W_SPARE with the wire of p from B into A inverted and the TS of
//   p spoiled both ways from the block reset: the first training fails p at both ends, A has
//   decoded no TS on p (so no receive inversion learnt) and gets B's wait LIDLE only inverted.
//   Healed: as W_SPARE, and A's receive inversion set on p.
class lane_test_rejoin_full extends lane_test_rejoin;

  typedef enum int {
    W_ENABLE_INV,
    W_SPARE,
    W_SPARE_INV
  } full_e;

  // Heal to full width with the spare enabled: the count runs from the lanes up before the
  // heal, so at most RETURN_CYCLES of it (the first return since the block reset: no hold-off),
  // the lock allowance and one retrain at each end with its training (ENABLE_MAX). Below a
  // second round, which needs 2 x RETURN_CYCLES more cycles of count.
  localparam int unsigned HEAL_FULL_MAX = RETURN_CYCLES + LOCK_ALLOW + ENABLE_MAX;

  full_e w;

  function new(lane_env e, virtual lane_clk_if v, string n, full_e mode);
    super.new(e, v, n, J_ENABLE);
    w = mode;
  endfunction

  task enable_far_inv();
    bit [MAXP-1:0] en_b;
    int hi;
    en_b = b_enabled();
    hi   = -1;
    for (int q = 0; q < int'(env.nphy); q++) if (!en_b[q]) hi = q;
    if (hi < 0) lane_log::fail("enable_far_inv: B leaves out no lane");
    // The lane model keeps its inversion through set_skew and the block reset.
    env.chan[1][hi].invert = 1;
    lane_log::note($sformatf("wire of lane %0d from B into A inverted", hi));
    enable_far_reset();
  endtask

  // W_SPARE (inv clear) and W_SPARE_INV (inv set).
  task spare_wait(bit inv);
    int unsigned p;
    int unsigned k0;
    int unsigned k1;
    longint unsigned t0;
    bit [MAXP-1:0] left;
    bit [3:0] none[MAXP];
    for (int q = 0; q < MAXP; q++) none[q] = R_NONE;
    // The spare enabled: with p failed both ends run at full width on the spare.
    en = '0;
    for (int q = 0; q < int'(env.nphy); q++) en[q] = 1;
    // A lane the full-width map uses (the first NUM_LANES physical lanes).
    p = lane_log::rnd(env.nlanes);
    left = en & ~(MAXP'(1) << p);
    set_lanes(en, 256, 1024);
    set_skew((env.deskew >= 8) ? env.deskew - 4 : 1);
    for (int e = 0; e < 2; e++) env.chan[e][p].ts2_edit = new();
    if (inv) begin
      lane_log::note($sformatf("wire of lane %0d from B into A inverted, its TS spoiled", p));
      env.chan[1][p].invert = 1;
      for (int e = 0; e < 2; e++) env.chan[e][p].ts2_edit.spoil = 1;
      env.expect_map(left);
      // Transmit ready low first, as in enable_far_reset: both ends lock p on the far end's
      // LIDLE before training, so the first training fails it as not trained (NO_TRAIN), not
      // as without lock (an own-wire reason).
      env.inp[0].phy_tx_ready = '0;
      env.inp[1].phy_tx_ready = '0;
    end
    reset_ends();
    if (inv) begin
      lane_log::phase = "transmit ready low";
      cycles(TXR_LOW);
      for (int e = 0; e < 2; e++) begin
        if (env.out[e].lanes_up || env.out[e].link_rst_n) begin
          lane_log::fail($sformatf("end %0d out of link reset with transmit ready low", e));
        end
        env.inp[e].phy_tx_ready = '1;
      end
      wait_up(up_timeout);
      check_trained(left);
      check_waiting(p, "TS spoiled from the reset");
      // The stimulus: no TS of p decoded at A, so A cannot have learnt p's polarity from one.
      if (env.ts_seen[0][p] != 0 || env.ts_inv_seen[0][p] != 0) begin
        lane_log::fail($sformatf(
                       "stimulus: A decoded %0d TS (%0d inverted) on the spoiled lane %0d",
                       env.ts_seen[0][p],
                       env.ts_inv_seen[0][p],
                       p
                       ));
      end
      lane_log::note(
          $sformatf(
          "A's receive inversion on lane %0d: %0d (wire inverted)", p, env.out[0].rx_invert[p]));
    end else begin
      wait_up(up_timeout);
      check_trained(en);
      check_failed(0, -1, R_NONE);
      check_failed(1, -1, R_NONE);
    end
    env.sb[0].lossy = 1;
    env.sb[1].lossy = 1;
    env.src[0].mode = lane_flit_src::SRC_RANDOM;
    env.src[1].mode = lane_flit_src::SRC_RANDOM;
    if (!inv) begin
      cycles(500);
      spoil_retrain(p, "TS spoiled");
    end
    // At full width on the spare: no lane left to fail without losing width.
    for (int e = 0; e < 2; e++) begin
      if (!env.out[e].lanes_up || env.out[e].tx_width != 2'(log2w(
              env.nlanes
          )) || env.out[e].rx_width != 2'(log2w(
              env.nlanes
          ))) begin
        lane_log::fail($sformatf("not at full width on the spare: %s", end_str(e)));
      end
    end
    lane_log::phase = "healed";
    lane_log::note($sformatf("lane %0d healed", p));
    for (int e = 0; e < 2; e++) env.chan[e][p].ts2_edit.spoil = 0;
    k0 = drain_t[0].size();
    k1 = drain_t[1].size();
    t0 = lane_log::cyc;
    wait_full(HEAL_FULL_MAX, k0, k1, "the heal");
    lane_log::measured("heal_to_full_width", longint'(lane_log::cyc - t0), "cycles", $sformatf(
                       "at most %0d", HEAL_FULL_MAX));
    check_return(k0, k1, "up_to_return");
    // check_trained: A's receive inversion on p now follows the wire.
    check_trained(en);
    quiet(QUIET_CYCLES, none, none, "full width after the heal");
    traffic_check("full width after the heal", 1000);
  endtask

  virtual task run();
    mon_on = 1;
    fork
      monitor();
    join_none
    case (w)
      W_ENABLE_INV: enable_far_inv();
      W_SPARE: spare_wait(0);
      W_SPARE_INV: spare_wait(1);
      default: lane_log::fail("unknown mode");
    endcase
    drain();
    mon_on = 0;
    pass();
  endtask

endclass
