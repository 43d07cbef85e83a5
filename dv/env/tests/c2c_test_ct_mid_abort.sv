// c2c_test_ct_mid_abort: cut-through at both ends, full load both ways on every VC but the last
// (sizes 1 to 4 slots), and on the last VC one five-slot message at a time after a random gap,
// so that a flit often holds a single message of that VC. Per direction FLITS flits hit in the
// first block of the last row, each the next new flit whose last slot holds a message of the
// last VC that began in it with three or four of its slots there (the rest in the next flit)
// and is the flit's only message of that VC. The flit streams and its verdict is 0; the next
// flit's SEQ is not E then, so it streams nothing. At the rollback the message's first beats
// have left (a beat without the message's end leaves tentatively, and no earlier end of its VC
// waits for the verdict) and in practice at least two have not: its slots in the next flit and
// the flit's last slot, whose entry reaches the receive buffer a lane cycle before the verdict
// entry. So the abort beat replaces a middle beat with no backpressure on the VC master.
// Expected:
// each bad flit one NACK and one replay run; every message once and in order; at TESTCHIP (a
// beat is one slot) at least one such message per direction aborted at a middle beat with no
// backpressure (one whose first beat was not presented at the rollback is rolled back
// silently, which the specification allows). At SOCKET a beat is four slots: the five-slot
// message has two beats and no middle one, so that demand is skipped (said in the log) and the
// other checks stand.
class c2c_test_ct_mid_abort extends c2c_test_ct_base;
  localparam int unsigned FLITS = 6;
  localparam int unsigned OUT_MIN = 3;  // the message's slots in the bad flit
  localparam int unsigned OUT_MAX = 4;
  localparam int unsigned LONG_SLOTS = 5;
  localparam int unsigned DENSE_PER_VC = 4;  // backlog of each fully loaded VC
  localparam int unsigned GAP_MIN = 8;  // lane cycles between messages of the last VC
  localparam int unsigned GAP_SPAN = 24;

  function new(c2c_env env);
    super.new(env, "ct_mid_abort");
  endfunction

  // Until stop_feeding(): the backlog of every VC but the last kept at DENSE_PER_VC messages per
  // VC (sizes 1 to 4 slots, 5 % poisoned); on the last VC one LONG_SLOTS message whenever none
  // waits, after GAP_MIN to GAP_MIN + GAP_SPAN - 1 lane cycles.
  task automatic feed();
    int unsigned epoch;
    int unsigned lv;
    int unsigned dense_mask;
    int unsigned gap[2];
    epoch = env.feed_epoch;
    lv = env.num_vcs - 1;
    dense_mask = ((1 << env.num_vcs) - 1) & ~(1 << lv);
    gap[0] = 0;
    gap[1] = 0;
    while (epoch == env.feed_epoch) begin
      for (int d = 0; d < 2; d++) begin
        while (env.drv[d].backlog() - env.drv[d].pending[lv].size() < DENSE_PER_VC * lv) begin
          env.send_random(d, 1, 1, LONG_SLOTS - 1, dense_mask, 5);
        end
        if (env.drv[d].pending[lv].size() != 0) continue;
        if (gap[d] != 0) begin
          gap[d]--;
        end else begin
          env.drv[d].push(env.make_msg(lv, 16 * LONG_SLOTS, 0));
          gap[d] = GAP_MIN + env.pick(GAP_SPAN);
        end
      end
      env.lane_cycles(1);
    end
  endtask

  virtual task body();
    int lv;
    if (env.num_vcs < 2) $fatal(1, "%s: needs two VCs or more", name);
    lv = int'(env.num_vcs) - 1;
    bring_up(1);
    fork
      begin
        feed();
      end
    join_none
    env.lane_cycles(2000);
    for (int i = 0; i < int'(FLITS); i++) begin
      fork
        place(0, 1, last_row_block(), 0, 0, -1, 1, 0, 0, OUT_MIN, OUT_MAX, lv);
        place(1, 1, last_row_block(), 0, 0, -1, 1, 0, 0, OUT_MIN, OUT_MAX, lv);
      join
      env.lane_cycles(SPACING);
    end
    env.stop_feeding();
  endtask

  virtual task run();
    super.run();
    for (int d = 0; d < 2; d++) begin
      $display("MEASURED %s dir%0d_out_aborts %0d of %0d placed, %0d at a middle beat %s", name, d,
               env.ct.out_aborted[d], env.lane[d].ct_placed_ord.size(), env.ct.out_mid_free[d],
               "with no backpressure");
      if (beat_slots() > 1) begin
        $display("%s: dir %0d: middle-beat demand skipped: a beat is %0d slots here, so %s", name,
                 d, beat_slots(), "a message of at most five slots has no middle beat");
        continue;
      end
      if (env.ct.out_mid_free[d] == 0) begin
        $fatal(1, "%s: dir %0d: no abort at a middle beat without backpressure of a %s", name, d,
               "message straddling out of a placed flit");
      end
    end
  endtask
endclass
