// c2c_test_reg_loopback: near-end loopback of end A (TUNE LOOPBACK, effect apply) with traffic.
// Software takes A's link down (CONTROL.LINK_DISABLE), sets LOOPBACK on every enabled lane of
// A and applies it, and releases the link: A trains against its own transmit lanes and its
// fabric messages come back to its own masters, per VC in order, each exactly once. B loses
// its lanes (IRQ_LINK "lanes up fell"). Then the same steps with LOOPBACK clear: A and B train
// together and traffic both ways resumes. The specification keeps the ingress queues across a
// link reset and loses what the packer, the row FIFOs and the replay buffer hold; the test
// therefore drains the link before each switch and queues new messages at A while its link is
// disabled: those must all arrive at the new destination. B sends nothing while A is in
// loopback, and delivers nothing then (A's PHY words are all zeros: B's lanes lose lock).
class c2c_test_reg_loopback extends c2c_test_reg_base;
  localparam int unsigned N_MSGS = 40;
  localparam int unsigned N_QUEUED = 12;
  localparam longint unsigned UP_MAX = 200_000;  // lane cycles to link up
  // Credit counts restart at a link reset: the slots each sender had consumed before it.
  longint unsigned   slot_base[2][gys_cfg_pkg::MAX_VCS];
  c2c_loopback_model lbm;

  // The environment's model is replaced by the loopback model before anything runs.
  function new(c2c_env env);
    super.new(env, "reg_loopback");
    lbm = new(env.num_vcs);
    lbm.credit_limit = env.model.credit_limit;
    lbm.cov = env.model.cov;
    env.model = lbm;
    for (int d = 0; d < 2; d++) begin
      env.drv[d].model = lbm;
      env.mon[d].model = lbm;
    end
  endfunction

  function void credit_restart();
    for (int d = 0; d < 2; d++) begin
      for (int v = 0; v < gys_cfg_pkg::MAX_VCS; v++) slot_base[d][v] = env.model.sent_slots[d][v];
    end
  endfunction

  function bit a_up();
    return env.probe[0].lanes_up && env.probe[0].init_done;
  endfunction

  task automatic wait_a_down();
    int unsigned t;
    t = 0;
    while (env.probe[0].lanes_up) begin
      env.lane_cycles(1);
      t++;
      if (t > 1000) $fatal(1, "%s: end A's lanes still up %0d cycles after LINK_DISABLE", name, t);
    end
  endtask

  task automatic wait_a_up(string what, output longint unsigned took);
    took = 0;
    while (!a_up()) begin
      env.lane_cycles(1);
      took++;
      if (took > UP_MAX) $fatal(1, "%s: %s: end A not up after %0d lane cycles", name, what, took);
    end
  endtask

  // Only A's messages are in flight: A to itself (direction key 1 in loopback) or to B.
  task automatic wait_a_drained(int unsigned key);
    longint unsigned t;
    t = 0;
    while ((env.drv[0].backlog() != 0) || (env.model.outstanding(
        key
    ) != 0)) begin
      env.lane_cycles(1);
      t++;
      if (t > 200_000) begin
        $fatal(1, "%s: end A's traffic not delivered: backlog %0d, in flight %0d", name,
               env.drv[0].backlog(), env.model.outstanding(key));
      end
    end
  endtask

  // The link-status fields of end A: lanes up, link-init done, both widths the full width.
  task automatic check_a_status(string what);
    logic [31:0] st;
    rd(0, 16'h0400, st);
    $display("%s: %s: end A LINK_STATUS 0x%08h", name, what, st);
    if (!st[4] || !st[5] || (st[7:6] != 2'(env.expected_width(
            env.num_phy - 1
        ))) || (st[9:8] != st[7:6])) begin
      $fatal(1, "%s: %s: end A LINK_STATUS 0x%08h: lanes up, init done, full width expected", name,
             what, st);
    end
  endtask

  // Takes A's link down, writes LOOPBACK, queues messages at A and releases the link.
  task automatic switch(bit on, output longint unsigned took);
    logic [31:0] lb;
    lb = on ? env.regs[0].model.phy_bits : 32'd0;
    env.regs[0].check_wr(16'h0020, 32'h1);
    wait_a_down();
    // The link reset has emptied A's link layer; what A accepts from now on waits at its
    // ingress for the credit of the new partner.
    env.model.dest[0] = on ? 1 : 0;
    if (on) lbm.stray_window = 1;
    credit_restart();
    env.send_random(0, N_QUEUED, 1, 5, '1, 10);
    tune(16'h0134, lb, 0);
    // The receive reset sequence of each lane runs at the change (32 lane cycles).
    env.lane_cycles(100);
    env.regs[0].check_wr(16'h0020, 32'h0);
    wait_a_up(on ? "loopback on" : "loopback off", took);
  endtask

  virtual task body();
    longint unsigned took;
    logic [31:0] v;
    bring_up(1);
    for (int d = 0; d < 2; d++) begin
      env.regs[d].check_wr(16'h0500, '1);
      env.regs[d].check_wr(16'h0510, '1);
    end
    // Traffic both ways, drained, before the switch.
    env.send_random(0, N_MSGS, 1, 5, '1, 10);
    env.send_random(1, N_MSGS, 1, 5, '1, 10);
    env.wait_drained(200_000);
    env.lane_cycles(c2c_env::QUIET_CYCLES);
    switch(1, took);
    $display("MEASURED %s loopback_link_up_lane_cycles %0d", name, took);
    check_a_status("in loopback");
    // A's traffic to itself: the queued messages and more while the loopback link runs.
    env.send_random(0, N_MSGS, 1, 5, '1, 10);
    wait_a_drained(1);
    if (env.model.total_delivered(0) != N_MSGS) begin
      $fatal(1, "%s: end B delivered %0d messages, all before the loopback: %0d", name,
             env.model.total_delivered(0), N_MSGS);
    end
    // B lost its lanes when A's link went down; what B made of A's looped stream is logged.
    rd(1, 16'h0400, v);
    $display("%s: end B LINK_STATUS 0x%08h in A's loopback: %0d NACKs sent, %0d duplicates, %s",
             name, v, env.probe[1].n_nack_sent, env.probe[1].n_dup,
             $sformatf("%0d retrains, %0d strays", env.probe[1].n_retrain,
                       lbm.copies() + lbm.fragments()));
    rd(1, 16'h0510, v);
    $display("%s: end B IRQ_LINK_RAW 0x%08h in A's loopback", name, v);
    if (!v[1]) $fatal(1, "%s: end B's IRQ_LINK_RAW 0x%08h: lanes up never fell", name, v);
    env.regs[1].check_wr(16'h0510, v);
    env.lane_cycles(c2c_env::QUIET_CYCLES);
    switch(0, took);
    env.wait_link_up(UP_MAX, took);
    lbm.stray_window = 0;
    $display("MEASURED %s relink_lane_cycles %0d", name, took);
    check_a_status("loopback off");
    env.send_random(0, N_MSGS, 1, 5, '1, 10);
    env.send_random(1, N_MSGS, 1, 5, '1, 10);
    env.check_traffic_resumes("loopback off", 20_000);
    report_regs();
  endtask

  // The frame of the base test but for the credit balance, which counts from the last link
  // reset, and the replay counts: B's receiver sees A's own stream in A's loopback (no
  // prediction), so only the data and counts are exact.
  virtual task run();
    env.start();
    body();
    env.wait_drained(200_000);
    env.lane_cycles(c2c_env::QUIET_CYCLES);
    env.model.check_counts();
    for (int d = 0; d < 2; d++) begin
      for (int vc = 0; vc < int'(env.num_vcs); vc++) begin
        logic [gys_pkg::CREDIT_W-1:0] want;
        logic [gys_pkg::CREDIT_W-1:0] have;
        want = env.probe[1-d].grant_cum[vc] -
            gys_pkg::CREDIT_W'(env.model.sent_slots[d][vc] - slot_base[d][vc]);
        have = env.probe[d].credit_avail[vc];
        if (have != want) begin
          $fatal(1, "%s: dir %0d vc %0d: credit balance: %0d available, %0d predicted", name, d,
                 vc, have, want);
        end
      end
    end
    $display("%s: %0d and %0d messages delivered to B and A, model balanced", name,
             env.model.total_delivered(0), env.model.total_delivered(1));
    // Checked last, so that a run shows every other check first.
    $display("MEASURED %s delivered_at_B_in_loopback copies %0d fragments %0d", name, lbm.copies(),
             lbm.fragments());
    if ((lbm.copies() + lbm.fragments()) != 0) begin
      $fatal(1, "%s: end B delivered %0d copies of A's looped messages and %0d fragments %s", name,
             lbm.copies(), lbm.fragments(), "while A was in loopback");
    end
  endtask
endclass
