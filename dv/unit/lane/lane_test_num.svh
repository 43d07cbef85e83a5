// lane_test_num: numbering timeout (gys_train failure reason NUM_TIMEOUT; unit page train,
// Link states, S_TS2). All lanes enabled at both ends, join hold 1024. From reset the model of
// one lane p from A to B (a lane of A's first map) re-encodes its blocks and alters every
// second TS2 (logical lane number), so B's numbering of p never reaches 16 identical TS2 while
// every other lane's does. B's numbering wait (the join hold) expires with p ready but not
// consistent: B fails p with reason NUM_TIMEOUT and restarts; A, which sees no more TS on p
// (B sends lane-off blocks), fails it as not trained; the link comes up without p (the spare
// replaces it, full width) and carries traffic without loss; no other lane fails.
class lane_test_num extends lane_test;

  function new(lane_env e, virtual lane_clk_if v, string n);
    super.new(e, v, n);
  endfunction

  virtual task run();
    bit [MAXP-1:0] en;
    bit [MAXP-1:0] left;
    int unsigned p;
    lane_ts2_edit edit;
    longint unsigned t0;
    en = '0;
    for (int q = 0; q < int'(env.nphy); q++) en[q] = 1;
    set_lanes(en, 256, 1024);
    set_skew((env.deskew >= 8) ? env.deskew - 4 : 1);
    for (int e = 0; e < 2; e++) env.inp[e].cfg.join_hold = 16'd1024;
    // A's first map puts logical lane i on physical lane i: p carries a logical lane.
    p = lane_log::rnd(env.nlanes);
    left = en & ~(MAXP'(1) << p);
    edit = new();
    edit.on = 1;
    env.chan[0][p].ts2_edit = edit;
    // B's check of the received TS2 numbering is off on p: the channel alters it on purpose.
    env.ts_check_phy[1][p] = 0;
    lane_log::note($sformatf("TS2 on lane %0d from A to B altered from reset", p));
    reset_ends();
    t0 = lane_log::cyc;
    lane_log::phase = "numbering";
    wait_failed(1, p, 40_000);
    if (env.out[1].lane_fail_reason[p] != R_NUM_TIMEOUT) begin
      lane_log::fail($sformatf(
                     "end 1 lane %0d failed with reason %0d, expected NUM_TIMEOUT (%0d)",
                     p,
                     env.out[1].lane_fail_reason[p],
                     R_NUM_TIMEOUT
                     ));
    end
    lane_log::measured("reset_to_num_timeout", longint'(lane_log::cyc - t0), "cycles",
                       "over the 1024-cycle numbering wait");
    if (lane_log::cyc - t0 < 1024) begin
      lane_log::fail("the numbering timeout came before the numbering wait");
    end
    if (edit.edits == 0) lane_log::fail("no TS2 was altered");
    // B restarts without entering data mode: its TS2 of the first attempt may still be on the
    // longest lane; its next TS2 follow the hold (128 cycles) at the earliest.
    cycles(96);
    follow_map(left);
    wait_up(up_timeout);
    check_trained(left);
    check_failed(1, p, R_NUM_TIMEOUT);
    check_failed(0, p, R_NO_TRAIN);
    lane_log::phase = "random traffic";
    traffic(lane_flit_src::SRC_RANDOM, 3000);
    drain();
    check_failed(1, p, R_NUM_TIMEOUT);
    check_failed(0, p, R_NO_TRAIN);
    pass();
  endtask

endclass
