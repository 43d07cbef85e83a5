// rx_env: the receive-path bench around gys_rx_buf and gys_credit. Owns the far-end sender,
// the reference model, the scoreboard, the credit balance check, the credit-flit framer and
// the sender-side credit model, and runs them once per core cycle: inputs are driven 1 time
// unit after the rising edge and everything is sampled 2 time units before the next one. Also
// drives TREADY per VC (random, or held low), the tuning values and the two resets, runs the
// end-of-test checks and enforces the cycle watchdog. Any failed check ends the run with
// "TEST FAILED". With ct the buffer runs in cut-through (i_cut_thru, set only under the block
// reset here): the slots freed never exceed the slots of the messages delivered (freed at the
// good TLAST beat) and of the open messages a link reset cut (freed by the cut), and
// o_evt_abort counts the abort beats.
class rx_env;
  localparam int unsigned NV = gys_cfg_pkg::MAX_VCS;

  virtual rx_path_if vif;
  int unsigned cfg_num;
  int unsigned num_vcs;
  int unsigned row_w;
  int unsigned spr;
  int unsigned num_pages;
  rx_ref_model ref_m;
  rx_sender snd;
  rx_scoreboard sb;
  rx_credit_check cc;
  rx_cflit cf;
  rx_avail_model am;
  string test_name;
  bit ct;  // cut-through: i_cut_thru and the models' mode
  int unsigned ready_low_run;  // consecutive cycles of o_slot_ready low, link up
  int unsigned ready_low_max;

  longint cyc;
  longint max_cycles;
  bit rst_n;
  bit link_rst_n;
  gys_pkg::credit_cfg_t ccfg;
  int unsigned tready_pct[NV];
  bit freeze[NV];
  int unsigned stall_pct;  // chance per cycle and VC that a TREADY stall starts
  int unsigned stall_max;
  int unsigned stall_left[NV];
  bit failed;
  longint n_link_resets;
  longint n_block_resets;
  // Link reset on a stall: when armed, a link reset of stall_rst_len cycles starts in the first
  // cycle in which the pipeline holds (o_slot_ready low, seen at the drive point) with an entry
  // in the buffer's input register, so the router holds that entry in the reset's first cycle.
  bit stall_rst_arm;
  int unsigned stall_rst_len;
  int unsigned stall_rst_left;
  longint n_stall_rst;
  // Bench self-test: +bench_mutate=NAME corrupts one model so that the run must fail (data,
  // poison, drop, credit, window, thresh, held, carried).
  string mutate;

  function new(virtual rx_path_if vif_, int unsigned cfg_num_);
    vif = vif_;
    cfg_num = cfg_num_;
    num_vcs = gys_cfg_pkg::NUM_VCS_TAB[cfg_num];
    row_w = 64 * gys_cfg_pkg::NUM_LANES_TAB[cfg_num];
    spr = row_w / gys_pkg::SLOT_W;
    num_pages = gys_cfg_pkg::RXBUF_BYTES_TAB[cfg_num] / (row_w / 8);
    ref_m = new(num_vcs, spr);
    snd = new(vif, ref_m, num_vcs, spr);
    sb = new(vif, ref_m, num_vcs, spr);
    cc = new(vif, snd, num_vcs, spr, num_pages);
    cf = new(vif, num_vcs);
    am = new(vif, num_vcs);
    cyc = 0;
    ct = 1'b0;
    ready_low_run = 0;
    ready_low_max = 0;
    max_cycles = 1500000;
    rst_n = 1'b0;
    link_rst_n = 1'b0;
    set_ccfg(gys_pkg::credit_cfg_default(num_vcs, gys_cfg_pkg::RXBUF_BYTES_TAB[cfg_num], row_w / 8
             ));
    for (int v = 0; v < NV; v++) begin
      tready_pct[v] = 100;
      freeze[v] = 1'b0;
      stall_left[v] = 0;
    end
    stall_pct = 0;
    stall_max = 1;
    failed = 1'b0;
    n_link_resets = 0;
    n_block_resets = 0;
    stall_rst_arm = 1'b0;
    stall_rst_len = 1;
    stall_rst_left = 0;
    n_stall_rst = 0;
    if (!$value$plusargs("bench_mutate=%s", mutate)) mutate = "";
    ref_m.mutate = mutate;
    snd.mutate = mutate;
    am.mutate = mutate;
    cf.mutate = mutate;
    cc.mutate = mutate;
    drive();
  endfunction

  function void set_ccfg(gys_pkg::credit_cfg_t c);
    ccfg = c;
    cc.set_cfg(c);
    cf.cfg = c;
  endfunction

  // Reports a failed check and ends the run. $finish takes effect when the calling process next
  // waits, so the code after a failed end-of-test check still runs: the verdict line of the top
  // level therefore reads the failed flag.
  function void fail(string s);
    bit has_cyc;
    has_cyc = 1'b0;
    for (int i = 0; i + 6 <= s.len(); i++) if (s.substr(i, i + 5) == "(cycle") has_cyc = 1'b1;
    if (has_cyc) $display("TEST FAILED %s: %s", test_name, s);
    else $display("TEST FAILED %s: %s (cycle %0d)", test_name, s, cyc);
    failed = 1'b1;
    $finish;
  endfunction

  function bit active();
    return rst_n && link_rst_n;
  endfunction

  function void drive();
    if (stall_rst_left != 0) begin
      stall_rst_left--;
      if (stall_rst_left == 0) link_rst_n = 1'b1;
    end else if (stall_rst_arm && active() && snd.in_valid && vif.slot_ready === 1'b0) begin
      stall_rst_arm = 1'b0;
      link_rst_n = 1'b0;
      stall_rst_left = stall_rst_len;
      snd.n_in_reset++;
      snd.n_in_stall++;
      snd.link_reset();
      n_link_resets++;
      n_stall_rst++;
    end
    vif.rst_n = rst_n;
    vif.link_rst_n = link_rst_n;
    vif.credit_cfg = ccfg;
    vif.cut_thru = ct;
    for (int v = 0; v < NV; v++) begin
      bit r;
      if (stall_left[v] != 0) stall_left[v]--;
      else if (stall_pct != 0 && ($urandom % 1000) < stall_pct)
        stall_left[v] = 1 + $urandom % stall_max;
      r = (($urandom % 100) < tready_pct[v]) && !freeze[v] && stall_left[v] == 0;
      vif.m_tready[v] = r;
    end
    if (active()) snd.tick(cyc);
    if (active()) snd.drive(cyc);
    else begin
      vif.slot_valid = 1'b0;
      vif.slot_tag   = '0;
      vif.slot_data  = '0;
      vif.slot_ctl   = '0;
    end
    cf.drive();
    am.drive(active());
  endfunction

  function void sample ();
    snd.sample(cyc, active());
    if (rst_n) sb.sample(cyc);
    cc.sample(cyc, rst_n, link_rst_n);
    cf.sample(cyc, active());
    am.sample(cyc, !active());
    if (sb.err != "") fail(sb.err);
    if (cc.err != "") fail(cc.err);
    if (cf.err != "") fail(cf.err);
    if (am.err != "") fail(am.err);
    if (rst_n && $isunknown(vif.slot_ready)) fail("o_slot_ready unknown");
    if (active() && vif.slot_ready === 1'b0) begin
      ready_low_run++;
      if (ready_low_run > ready_low_max) ready_low_max = ready_low_run;
    end else ready_low_run = 0;
    if (ct && rst_n) begin
      for (int unsigned v = 0; v < num_vcs; v++) begin
        if (cc.freed_all[v] > sb.slots_out[v] + ref_m.n_cut_slots[v])
          fail($sformatf(
               "VC %0d: %0d slots freed, delivered messages hold %0d, cut ones %0d %s",
               v,
               cc.freed_all[v],
               sb.slots_out[v],
               ref_m.n_cut_slots[v],
               "(cut-through frees at TLAST)"
               ));
      end
    end
  endfunction

  // Sets the receive mode of the buffer and of the models (the buffer takes it under reset).
  function void set_ct(bit on);
    ct = on;
    snd.ct = on;
    sb.ct = on;
    sb.snd = snd;
  endfunction

  task run(longint n);
    for (longint i = 0; i < n; i++) begin
      @(posedge vif.clk);
      #1;
      drive();
      #7;
      sample ();
      cyc++;
      if (cyc > max_cycles) fail($sformatf("watchdog: %0d cycles", max_cycles));
    end
  endtask

  task block_reset(int unsigned n);
    rst_n = 1'b0;
    link_rst_n = 1'b0;
    snd.link_reset();
    snd.clear_input();
    ref_m.clear();
    sb.clear();
    n_block_resets++;
    run(n);
    rst_n = 1'b1;
    link_rst_n = 1'b1;
  endtask

  // The link reset starts with the next cycle; an entry in the buffer's input register then is
  // in the router at the link reset.
  task link_reset(int unsigned n);
    link_rst_n = 1'b0;
    if (snd.in_valid) begin
      snd.n_in_reset++;
      if (!vif.slot_ready) snd.n_in_stall++;
    end
    snd.link_reset();
    n_link_resets++;
    run(n);
    link_rst_n = 1'b1;
  endtask

  function bit all_delivered();
    for (int unsigned v = 0; v < num_vcs; v++) begin
      if (!sb.loose[v] && ref_m.exp_q[v].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Runs until every queued message has been sent and delivered, then a few more cycles.
  task drain(longint timeout);
    longint t0;
    t0 = cyc;
    while (!(snd.queued_all() == 0 && snd.idle() && all_delivered())) begin
      run(1);
      if (cyc - t0 > timeout)
        fail($sformatf(
             "drain: %0d messages queued, %0d entries on the way after %0d cycles",
             snd.queued_all(),
             snd.ch_cyc.size(),
             timeout
             ));
    end
    run(60);
  endtask

  // Counts after a drain: every slot taken was received and freed, every message counted.
  function void final_checks();
    for (int unsigned v = 0; v < num_vcs; v++) begin
      if (sb.loose[v]) continue;
      if (ref_m.cur[v] != null)
        fail($sformatf(
             "VC %0d: a message of %0d slots left open in the stimulus", v, ref_m.cur[v].nslots()));
      if (cc.rcvd_all[v] != cc.acc_all[v])
        fail($sformatf(
             "VC %0d: %0d slots taken, %0d reported received", v, cc.acc_all[v], cc.rcvd_all[v]));
      if (cc.freed_all[v] != cc.rcvd_all[v])
        fail($sformatf(
             "VC %0d: %0d slots received, %0d freed after the drain",
             v,
             cc.rcvd_all[v],
             cc.freed_all[v]
             ));
      if (cc.n_msg_out[v] != sb.n_out[v])
        fail($sformatf(
             "VC %0d: o_evt_msg_out counted %0d, %0d messages delivered",
             v,
             cc.n_msg_out[v],
             sb.n_out[v]
             ));
      if (sb.n_out[v] != ref_m.n_exp[v])
        fail($sformatf(
             "VC %0d: %0d messages delivered, %0d expected", v, sb.n_out[v], ref_m.n_exp[v]));
      // In cut-through only committed slots count (events page, RXB_LEN_ERR: a received
      // message; a rollback removes its slots' length errors with them).
      if (cc.n_len_err[v] != ref_m.n_len_err[v])
        fail($sformatf(
             "VC %0d: o_evt_len_err counted %0d, expected %0d",
             v,
             cc.n_len_err[v],
             ref_m.n_len_err[v]
             ));
      if (vif.m_tvalid[v]) fail($sformatf("VC %0d: TVALID high after the drain", v));
      if (cc.n_abort_evt[v] != sb.n_abort[v])
        fail($sformatf(
             "VC %0d: o_evt_abort counted %0d, %0d abort beats", v, cc.n_abort_evt[v], sb.n_abort[v]
             ));
    end
    if (cf.n_evt != cf.n_rise)
      fail($sformatf(
           "o_evt_credit_flit_req pulsed %0d times for %0d request rises", cf.n_evt, cf.n_rise));
  endfunction
endclass
