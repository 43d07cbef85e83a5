// c2c_test_sb_repair: an active lane of direction A to B dies under full load both ways; the
// receiver asks for the repair over the sideband (SB_REPAIR_CNT: sent at end B, received at
// end A, within REPAIR_WAIT lane cycles of the resume: the sideband is slower than the
// in-band retrain), the spare substitutes and the link resumes with nothing lost or
// duplicated. Then the same with the sideband stuck both ways: the repair falls back to the
// in-band path. Each resume time, from the death to the link up again, is printed and held to
// the 8192-lane-cycle target. A block reset between the two gives the second death a fresh
// link and spare. Counters: SB_REPAIR_TX and SB_REPAIR_RX of both ends, for the first part
// before the block reset (own events only) and for the second at the end.
class c2c_test_sb_repair extends c2c_test_reg_base;
  localparam int unsigned TARGET = 8192;
  localparam int unsigned REPAIR_WAIT = 8192;  // lane cycles for the request's delivery

  function new(c2c_env env);
    super.new(env, "sb_repair");
  endfunction

  task automatic kill_and_wait(string what);
    longint unsigned t;
    int unsigned p;
    p = env.pick(env.num_phy - 1);
    env.lane[0].dead[p] = 1'b1;
    t = 0;
    while (env.link_up() && (t < 20_000)) begin
      env.lane_cycles(1);
      t++;
    end
    begin
      longint unsigned t2;
      env.wait_link_up(200_000, t2);
      t += t2;
    end
    $display("MEASURED %s %s_resume_lane_cycles %0d target %0d", name, what, t, TARGET);
    if (t > TARGET)
      $fatal(1, "%s: %s: resumed after %0d lane cycles, target %0d", name, what, t, TARGET);
  endtask

  virtual task body();
    logic [31:0] v0, v1;
    bring_up(1);
    wait_sb_up();
    // After the bring-up: the block reset clears the model.
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    fork
      begin : feed
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(2000);
    kill_and_wait("sideband");
    // The in-band retrain resumes within about 400 lane cycles, before the sideband can carry
    // one packet (at the reset divider H = 8 a packet is about 85 periods of 16 core cycles,
    // 2.7 us), and the request waits for a window slot behind up to WIN = 4 packets. So the
    // counts are polled for REPAIR_WAIT lane cycles (about 21 us: the window, the packet on
    // the line and the request itself, with margin), not read once at the resume.
    for (int unsigned i = 0; i <= REPAIR_WAIT / 100; i++) begin
      rd(1, 16'h2038, v1);
      rd(0, 16'h2038, v0);
      if ((v1[15:0] != 0) && (v0[31:16] == v1[15:0])) break;
      env.lane_cycles(100);
    end
    if ((v1[15:0] == 0) || (v0[31:16] != v1[15:0])) begin
      logic [31:0] f0, f1;
      rd(0, 16'h0408, f0);
      rd(1, 16'h0408, f1);
      $fatal(1, "%s: SB_REPAIR_CNT end B 0x%08h, end A 0x%08h (LANE_FAILED A 0x%0h, B 0x%0h): %s",
             name, v1, v0, f0, f1, "end B's receiver failed a lane, its request must reach A");
    end
    env.lane_cycles(3000);
    env.stop_feeding();
    // Everything of the first part delivered, then a fresh link for the second death.
    env.wait_drained(200_000);
    env.model.check_counts();
    // One lane of direction A to B died: end B's receiver failed it and sent one repair
    // request, delivered at A (polled above). A fails the same wire in-band when B takes it
    // out (a silent lane: B sends LIDLE on it, no TS), and reports it unless B's request came
    // first (a far-end request gives no report; train page, fail reports): the in-band
    // retrain is faster than a sideband packet, so A may send one request too, delivered at B
    // or still on its way.
    if (env.cnt != null) begin
      env.cnt.xp.exact(1, P_SB_REPAIR_TX, 0, 1, "one lane failed at B's receiver");
      env.cnt.xp.exact(0, P_SB_REPAIR_RX, 0, 1, "B's request");
      env.cnt.xp.range(0, P_SB_REPAIR_TX, 0, 0, 1, "the wire failed at A in-band, or by request");
      env.cnt.xp.range(1, P_SB_REPAIR_RX, 0, 0, 1, "A's request, if any");
      env.cnt_own_check({name, " (sideband up)"});
    end
    env.lane[0].dead = '0;
    bring_up(0);
    wait_sb_up();
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    env.sb[0].stuck = 3;
    env.sb[1].stuck = 3;
    fork
      begin : feed2
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(2000);
    kill_and_wait("inband");
    env.lane_cycles(3000);
    env.stop_feeding();
    env.sb[0].stuck = 0;
    env.sb[1].stuck = 0;
    report_regs();
    // Both lines stuck: nothing is received. Each end may send its request (its sideband is
    // not yet down: that takes nine of its timer periods, longer than this part), at most once.
    if (env.cnt != null) begin
      env.cnt.xp.range(1, P_SB_REPAIR_TX, 0, 0, 1, "the request of the lane failed at B");
      env.cnt.xp.range(0, P_SB_REPAIR_TX, 0, 0, 1, "the wire failed at A in-band");
      env.cnt.xp.exact(0, P_SB_REPAIR_RX, 0, 0, "lines stuck");
      env.cnt.xp.exact(1, P_SB_REPAIR_RX, 0, 0, "lines stuck");
    end
  endtask
endclass
