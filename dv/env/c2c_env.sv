// c2c_env: two gys_c2c instances back to back. Holds the VC agents of both ends, the lane
// model controls of both directions, the reference model, and the common steps of the tests.
// Direction 0 is traffic into end A delivered by end B; direction 1 the reverse.
class c2c_env;
  virtual c2c_vc_if vif[2];
  virtual c2c_lane_if lane[2];  // lane[0]: A transmits, B receives; lane[1]: the reverse
  virtual c2c_probe_if probe[2];
  virtual c2c_ctrl_if ctrl;
  c2c_ref_model model;
  c2c_vc_driver drv[2];
  c2c_vc_monitor mon[2];
  int unsigned cfg;
  int unsigned num_vcs;
  int unsigned num_phy;
  int unsigned row_bytes;
  int unsigned deskew_depth;
  longint unsigned next_id;
  // --- register ports: APB agents with the register models (register verification) ---
  virtual c2c_apb_if apb[2];
  c2c_reg_agent regs[2];
  c2c_cnt_check cnt;  // the debug unit's counters checked at the end of every test (wanted())
  virtual c2c_sb_if sb[2];  // sb[0]: the sideband from A to B; sb[1]: the reverse
  c2c_axi_mem_slave axi[2];  // trace memory of each end
  c2c_sb_monitor sbmon_tx[2];  // sideband packets of direction d as end d sends them
  c2c_sb_monitor sbmon_rx[2];  // and as end 1-d receives them
  // --- end register ports ---
  // ---- Lane repair and link-layer races ----
  virtual c2c_tune_if tune;  // set by the bench after construction
  c2c_coverage cov;
  localparam longint unsigned RESUME_TARGET = 8192;  // lane cycles, lane death to link up
  // ---- end ----
  // ---- FEC mode ----
  // Each end's FEC offer (FEC_CTRL.REQ) from the plusargs: +fec=<0|1> for both ends, then
  // +fec_a=<0|1> and +fec_b=<0|1> for one end each; none of them: FEC off, the reset value.
  // The link runs in FEC mode when both ends offer it. A test that changes an offer through
  // the register sets fec_req too. fec_checked: a plusarg was given, so the checks of the TS
  // offers and of the FEC flits run in every final check.
  bit fec_req[2];
  bit fec_link;
  bit fec_checked;
  localparam int unsigned FEC_SELF_TEST_FLITS = 4;  // flits of the reference codec's self-test
  localparam logic [31:0] FEC_CTRL_REQ = 32'h0000_1401;  // REQ, UNC_WIN at its reset value 20
  // ---- end FEC mode ----
  // ---- Cut-through receive ----
  // Each end's receive mode (RX_CTRL.CUT_THROUGH, a link-reset field): +ct=<0|1> for both
  // ends, then +ct_a=<0|1> and +ct_b=<0|1> for one end each, or a test's set_ct() before its
  // bring-up; none: store-and-forward, the reset value. End e's mode is the mode of direction
  // 1-e (received by e). ct_checked: a mode was asked for, so LINK_STATUS.CUT_THROUGH of both
  // ends is checked in every final check.
  bit ct_req[2];
  bit ct_checked;
  c2c_ct_check ct;
  localparam logic [31:0] RX_CTRL_CT = 32'h0000_0001;
  localparam int unsigned LINK_STATUS_CT_BIT = 16;
  // ---- end cut-through receive ----
  // Each end's LANE_ENABLE (a link-reset field) for the bring-up: a test sets lane_enable[e]
  // before reset_both, which writes and applies it while the PHYs' transmit ready holds the
  // link reset, as the FEC offers; every lane (the reset value, the default) is not written.
  logic [31:0] lane_enable[2];
  localparam int unsigned RST_SKEW_PS = 700;
  localparam int unsigned RST_REACH_CYCLES = 8;  // the reset synchronizers' latency, with margin

  function new(int unsigned cfg, virtual c2c_vc_if vif_a, virtual c2c_vc_if vif_b,
               virtual c2c_lane_if lane_ab, virtual c2c_lane_if lane_ba,
               virtual c2c_probe_if probe_a, virtual c2c_probe_if probe_b,
               virtual c2c_ctrl_if ctrl);
    this.cfg = cfg;
    num_vcs = gys_cfg_pkg::NUM_VCS_TAB[cfg];
    num_phy = gys_cfg_pkg::NUM_LANES_TAB[cfg] + 1;
    row_bytes = 8 * gys_cfg_pkg::NUM_LANES_TAB[cfg];
    deskew_depth = gys_cfg_pkg::DESKEW_DEPTH_TAB[cfg];
    vif[0] = vif_a;
    vif[1] = vif_b;
    lane[0] = lane_ab;
    lane[1] = lane_ba;
    probe[0] = probe_a;
    probe[1] = probe_b;
    this.ctrl = ctrl;
    model = new(num_vcs);
    // Driver d feeds end d; its messages come out of the other end's monitor.
    for (int d = 0; d < 2; d++) begin
      drv[d] = new(vif[d], model, d, num_vcs, row_bytes);
      mon[d] = new(vif[1-d], model, d, num_vcs, row_bytes);
    end
    next_id = 1;
    feed_epoch = 0;
    fec_plusargs();
    ct = new(num_vcs, row_bytes, model, lane_ab, lane_ba);
    for (int d = 0; d < 2; d++) mon[d].ct = ct;
    ct_plusargs();
    for (int e = 0; e < 2; e++) lane_enable[e] = (32'd1 << num_phy) - 1;
    // ---- Lane repair and link-layer races ----
    model.credit_limit = gys_cfg_pkg::RXBUF_BYTES_TAB[cfg] / 16;
    if (model.credit_limit > 1023) model.credit_limit = 1023;
    // ---- end ----
  endfunction

  task automatic lane_cycles(longint unsigned n);
    repeat (n) @(posedge probe[0].clk_lane);
  endtask

  task automatic start();
    for (int d = 0; d < 2; d++) begin
      drv[d].run();
      mon[d].run();
    end
    fork
      watch_cover();
      ct.watch(probe[0]);
    join_none
  endtask

  // Block reset of both ends, with the PHYs' transmit ready raised after it. The monitors
  // stop at once; the drivers keep their handshakes until the reset has reached the design
  // (a source drops TVALID only in reset), then drop what they hold. With valid_low, every
  // TVALID falls at the instant i_rst_n falls instead (AXI4-Stream: TVALID low during reset).
  task automatic reset_both(int unsigned cycles = 32, bit valid_low = 0);
    for (int d = 0; d < 2; d++) mon[d].abort();
    // Away from the lane clock's edge: the reset is asynchronous to every clock of the block.
    #(RST_SKEW_PS);
    ctrl.rst_n_a = 1'b0;
    ctrl.rst_n_b = 1'b0;
    if (valid_low) begin
      for (int d = 0; d < 2; d++) begin
        drv[d].abort();
        vif[d].s_tvalid = '0;
      end
    end
    lane[0].tx_ready = 1'b0;
    lane[1].tx_ready = 1'b0;
    lane_cycles(RST_REACH_CYCLES);
    for (int d = 0; d < 2; d++) drv[d].abort();
    // The lane models' FEC, TS and packing counts start here, after what the flops' power-up
    // values sent before the reset reached them.
    fec_setup();
    lane_cycles(cycles);
    model.clear();
    ct.clear();
    clear_probes();
    for (int d = 0; d < 2; d++) lane[d].link_restart();
    regs_reset();  // register models back to their reset values
    #(RST_SKEW_PS);
    ctrl.rst_n_a = 1'b1;
    ctrl.rst_n_b = 1'b1;
    for (int d = 0; d < 2; d++) mon[d].resume();
    lane_cycles(16);
    cnt_start();  // counters programmed and cleared before the first flit
    fec_write();  // the FEC offers, latched at the link reset the transmit ready holds
    ct_write();  // the receive modes, the same way
    lane_enable_write();  // the enabled lanes, the same way
    lane[0].tx_ready = 1'b1;
    lane[1].tx_ready = 1'b1;
  endtask

  // A number below n from the thread's generator. Under Verilator 5.052 the low bits of this
  // bench's main-thread draws repeated across seeds ($urandom_range over a small range gave
  // one value for every seed), so small choices come from higher bits of a full draw.
  function int unsigned pick(int unsigned n);
    return ($urandom() >> 13) % n;
  endfunction

  // Random skew per lane within the deskew FIFO, and one inverted pair per direction.
  function void random_lanes();
    for (int d = 0; d < 2; d++) begin
      int unsigned inv;
      for (int p = 0; p < int'(num_phy); p++) begin
        lane[d].skew_bits[p] = $urandom_range(66 * (deskew_depth - 2), 0);
      end
      inv = pick(num_phy);
      lane[d].invert = '0;
      lane[d].invert[inv] = 1'b1;
      $write("direction %0d: skew bits", d);
      for (int p = 0; p < int'(num_phy); p++) $write(" %0d", lane[d].skew_bits[p]);
      $display(", inverted pair %0d", $clog2(lane[d].invert));
    end
  endfunction

  function bit link_up();
    return probe[0].lanes_up && probe[1].lanes_up && probe[0].init_done && probe[1].init_done;
  endfunction

  task automatic wait_link_up(longint unsigned max_cycles, output longint unsigned took);
    took = 0;
    while (!link_up()) begin
      lane_cycles(1);
      took++;
      if (took > max_cycles) $fatal(1, "link not up after %0d lane cycles", max_cycles);
    end
  endtask

  function c2c_msg make_msg(int unsigned vc, int unsigned nbytes, bit poison);
    c2c_msg m;
    m = new(vc, nbytes, poison);
    m.fill(next_id);
    next_id++;
    return m;
  endfunction

  function void send_random(int unsigned dir, int unsigned n, int unsigned min_slots,
                            int unsigned max_slots, int unsigned vc_mask, int unsigned poison_pct);
    for (int i = 0; i < int'(n); i++) begin
      int unsigned vc;
      do vc = $urandom_range(num_vcs - 1, 0); while (!vc_mask[vc]);
      drv[dir].push(
          make_msg(vc, 16 * $urandom_range(max_slots, min_slots), $urandom_range(99, 0) < poison_pct
          ));
    end
  endfunction

  // Feeders run until stop_feeding(): each keeps the epoch it started in. (A flag and not
  // "disable" of the feeding block: the simulator cannot build a disable of a fork block in a
  // package that also has randomize() or covergroups.)
  int unsigned feed_epoch;

  function void stop_feeding();
    feed_epoch++;
  endfunction

  // Keeps every driver's backlog at per_vc messages per VC or more, with random sizes from
  // min_slots to max_slots on the VCs of vc_mask; runs until stop_feeding().
  task automatic keep_fed(int unsigned per_vc, int unsigned min_slots, int unsigned max_slots,
                          int unsigned vc_mask, int unsigned poison_pct);
    int unsigned epoch;
    epoch = feed_epoch;
    while (epoch == feed_epoch) begin
      for (int d = 0; d < 2; d++) begin
        while (drv[d].backlog() < per_vc * num_vcs) begin
          send_random(d, 1, min_slots, max_slots, vc_mask, poison_pct);
        end
      end
      lane_cycles(1);
    end
  endtask

  task automatic wait_drained(longint unsigned max_cycles);
    longint unsigned t;
    t = 0;
    while ((drv[0].backlog() != 0) || (drv[1].backlog() != 0) || (model.outstanding(
        0
    ) != 0) || (model.outstanding(
        1
    ) != 0)) begin
      lane_cycles(1);
      t++;
      if (t > max_cycles) begin
        $fatal(1, "traffic not drained after %0d lane cycles: backlog %0d/%0d, in flight %0d/%0d",
               max_cycles, drv[0].backlog(), drv[1].backlog(), model.outstanding(0),
               model.outstanding(1));
      end
    end
  endtask

  // Lane cycles in which a link without traffic settles: longer than the replay timer
  // (replay_timer, 1024 core cycles: 800 lane cycles) by half, so that an expiry the last
  // flit's ACK should have prevented shows in the counts, and far longer than the credit
  // timer (64 core cycles) and the ACK coalescing timer (32), so that every credit and ACK is
  // back.
  localparam int unsigned QUIET_CYCLES = 1200;

  // After the traffic has drained and the link is quiet: counts, credit balance, and the
  // NACK, replay and duplicate counts the model predicts from the errors the test injected.
  // Direction d is sent by end d and received by end 1-d.
  task automatic final_checks();
    logic [gys_pkg::CREDIT_W-1:0] avail[];
    logic [gys_pkg::CREDIT_W-1:0] grant[];
    lane_cycles(QUIET_CYCLES);
    model.check_counts();
    for (int d = 0; d < 2; d++) model.check_flit_types(d, lane[d].type_seen);
    fec_checks();
    ct_final();
    avail = new[num_vcs];
    grant = new[num_vcs];
    for (int d = 0; d < 2; d++) begin
      for (int v = 0; v < int'(num_vcs); v++) begin
        avail[v] = probe[d].credit_avail[v];
        grant[v] = probe[1-d].grant_cum[v];
      end
      model.check_credit(d, avail, grant);
      // The counts first: a failing replay check below is read against them
      $display(
          "dir %0d: %0d NACKs, %0d replays, %0d timer expiries, %0d retrains, %0d CRC errors, %s",
          d, probe[1-d].n_nack_sent, probe[d].n_replay, probe[d].n_timer, probe[d].n_retrain,
          probe[1-d].n_crc_err, $sformatf("%0d duplicates", probe[1-d].n_dup));
      model.check_replays(d, probe[1-d].n_nack_sent, probe[d].n_replay, probe[1-d].n_dup,
                          probe[1-d].n_crc_err, probe[d].n_timer, probe[d].n_retrain);
    end
  endtask

  // ---- FEC mode ----
  function void fec_plusargs();
    int v;
    fec_req[0]  = 0;
    fec_req[1]  = 0;
    fec_checked = 0;
    if ($value$plusargs("fec=%d", v)) begin
      fec_req[0]  = (v != 0);
      fec_req[1]  = (v != 0);
      fec_checked = 1;
    end
    if ($value$plusargs("fec_a=%d", v)) begin
      fec_req[0]  = (v != 0);
      fec_checked = 1;
    end
    if ($value$plusargs("fec_b=%d", v)) begin
      fec_req[1]  = (v != 0);
      fec_checked = 1;
    end
    fec_link = fec_req[0] && fec_req[1];
  endfunction

  // Before a block reset: the link's mode given to the lane models and the model (the offers
  // themselves are written after the reset, fec_write).
  function void fec_setup();
    if (fec_checked) begin
      string err;
      err = fec_ref_pkg::self_test(FEC_SELF_TEST_FLITS, $urandom());
      if (err != "") $fatal(1, "the reference FEC codec fails its self-test:%s", err);
    end
    fec_expect(fec_req[0] && fec_req[1]);
    $display("FEC offers: A %0d, B %0d: link in %s mode", fec_req[0], fec_req[1],
             fec_link ? "FEC" : "plain");
  endfunction

  // The mode the next link comes up in (set while the lanes are down): the lane models take
  // the flits whole in FEC mode and the packing limit follows; their packing, TS and FEC
  // counts start again.
  function void fec_expect(bit on);
    fec_link = on;
    model.set_fec(on);
    for (int d = 0; d < 2; d++) begin
      lane[d].fec_on = on;
      lane[d].fec_clear();
    end
  endfunction

  // FEC_CTRL.REQ of the ends that offer FEC (UNC_WIN at its reset value, UNC_THRESH 0),
  // written and applied while the PHYs' transmit ready holds the link reset, which latches the
  // offer (a link-reset field); both ends at once.
  task automatic fec_write();
    fork
      fec_write_end(0);
      fec_write_end(1);
    join
  endtask

  task automatic fec_write_end(int e);
    int unsigned busy;
    if (!fec_req[e] || (regs[e] == null)) return;
    regs[e].check_wr(gys_reg_pkg::R_FEC_CTRL, FEC_CTRL_REQ);
    regs[e].apply(busy);
  endtask

  // FEC_STATUS of both ends (Forward error correction, registers): ACTIVE the link's mode,
  // OFFER the end's own offer, FAR_OFFER the far end's (seen on the lanes in use, so once the
  // link has been up).
  task automatic check_fec_status();
    for (int e = 0; e < 2; e++) begin
      logic [31:0] v;
      logic [ 2:0] want;
      regs[e].check_rd(16'h0428, v);
      want = {fec_req[1-e], fec_req[e], fec_link};
      $display("end %0d FEC_STATUS 0x%08h", e, v);
      if (v[2:0] !== want) begin
        $fatal(1, "end %0d FEC_STATUS 0x%08h: FAR_OFFER, OFFER, ACTIVE %b, the offers give %b", e,
               v, v[2:0], want);
      end
    end
  endtask

  // Where a test asks for FEC with a plusarg: each end's TS blocks say its offer (TS1F and
  // TS2F from an end that offers, TS1 and TS2 otherwise), and in FEC mode flits were taken
  // whole and checked in both directions, no injection expected is still missing and no
  // placed error is still waiting for its block.
  function void fec_checks();
    if (!fec_checked) return;
    for (int d = 0; d < 2; d++) begin
      bit offer;
      offer = fec_req[d];
      if (offer && ((lane[d].ts_plain_seen != 0) || (lane[d].ts_fec_seen == 0))) begin
        $fatal(1, "end %0d offers FEC: %0d TS blocks without the offer, %0d with it", d,
               lane[d].ts_plain_seen, lane[d].ts_fec_seen);
      end
      if (!offer && ((lane[d].ts_fec_seen != 0) || (lane[d].ts_plain_seen == 0))) begin
        $fatal(1, "end %0d does not offer FEC: %0d TS blocks with the offer, %0d without it", d,
               lane[d].ts_fec_seen, lane[d].ts_plain_seen);
      end
      if (!fec_link) continue;
      if (lane[d].fec_flits == 0) $fatal(1, "dir %0d: FEC mode, but no flit was checked", d);
      if (lane[d].fec_inj_pend != 0) begin
        $fatal(1, "dir %0d: %0d FEC injections requested never reached the wire", d,
               lane[d].fec_inj_pend);
      end
      for (int p = 0; p < int'(num_phy); p++) begin
        if (lane[d].fec_err_req[p] != 0) begin
          $fatal(1, "dir %0d lane %0d: %0d FEC wire errors never placed", d, p,
                 lane[d].fec_err_req[p]);
        end
      end
      $display("dir %0d FEC: %0d flits checked, %0d hit, %0d corrected, %0d uncorrectable, %s", d,
               lane[d].fec_flits, lane[d].fec_flits_hit, lane[d].fec_corr, lane[d].fec_uncorr,
               $sformatf("%0d not restored, %0d cut", lane[d].fec_beyond, lane[d].fec_flits_cut));
    end
  endfunction
  // ---- end FEC mode ----

  // LANE_ENABLE of the ends whose lane_enable is not every lane, written and applied; both
  // ends at once.
  task automatic lane_enable_write();
    fork
      lane_enable_write_end(0);
      lane_enable_write_end(1);
    join
  endtask

  task automatic lane_enable_write_end(int e);
    int unsigned busy;
    if ((lane_enable[e] == (32'd1 << num_phy) - 1) || (regs[e] == null)) return;
    regs[e].check_wr(gys_reg_pkg::R_LANE_ENABLE, lane_enable[e]);
    regs[e].apply(busy);
  endtask

  // ---- Cut-through receive ----
  function void ct_plusargs();
    int v;
    ct_req[0]  = 0;
    ct_req[1]  = 0;
    ct_checked = 0;
    if ($value$plusargs("ct=%d", v)) begin
      ct_req[0]  = (v != 0);
      ct_req[1]  = (v != 0);
      ct_checked = 1;
    end
    if ($value$plusargs("ct_a=%d", v)) begin
      ct_req[0]  = (v != 0);
      ct_checked = 1;
    end
    if ($value$plusargs("ct_b=%d", v)) begin
      ct_req[1]  = (v != 0);
      ct_checked = 1;
    end
    ct_expect();
  endfunction

  // A test's receive modes for the next link reset (before bring_up, or while the link is
  // down for a link reset that takes them: set_ct, then ct_write_end and the reset).
  function void set_ct(bit a, bit b);
    ct_req[0]  = a;
    ct_req[1]  = b;
    ct_checked = 1;
  endfunction

  // The modes the abort check expects: direction d is received by end 1-d.
  function void ct_expect();
    for (int d = 0; d < 2; d++) ct.ct_rx[d] = ct_req[1-d];
  endfunction

  // RX_CTRL of the ends in cut-through, written and applied while the PHYs' transmit ready
  // holds the link reset (a link-reset field, as FEC_CTRL); both ends at once.
  task automatic ct_write();
    ct_expect();
    fork
      ct_write_end(0, 0);
      ct_write_end(1, 0);
    join
  endtask

  // End e's RX_CTRL from ct_req[e], applied; always: also when store-and-forward (0, the
  // reset value) with even_off, as a test that changes the mode does.
  task automatic ct_write_end(int e, bit even_off);
    int unsigned busy;
    if ((!ct_req[e] && !even_off) || (regs[e] == null)) return;
    regs[e].check_wr(gys_reg_pkg::R_RX_CTRL, ct_req[e] ? RX_CTRL_CT : 32'h0);
    regs[e].apply(busy);
  endtask

  // LINK_STATUS.CUT_THROUGH of both ends: the mode in effect since the last link reset.
  task automatic check_ct_status();
    for (int e = 0; e < 2; e++) begin
      logic [31:0] v;
      regs[e].check_rd(16'h0400, v);
      if (v[LINK_STATUS_CT_BIT] !== ct_req[e]) begin
        $fatal(1, "end %0d LINK_STATUS 0x%08h: CUT_THROUGH %b, the end was set to %s", e, v,
               v[LINK_STATUS_CT_BIT], ct_req[e] ? "cut-through" : "store-and-forward");
      end
    end
  endtask

  // In every final check of a run with a mode asked for: the status of both ends, and the
  // aborts of each direction.
  task automatic ct_final();
    if (!ct_checked) return;
    check_ct_status();
    for (int d = 0; d < 2; d++) begin
      $display("dir %0d (%s at end %0d): %s", d, ct_req[1-d] ? "cut-through" : "store-and-forward",
               1 - d, ct.summary(d));
    end
  endtask
  // ---- end cut-through receive ----

  // Probe counts restart with the link (a block reset of both ends).
  function void clear_probes();
    for (int d = 0; d < 2; d++) begin
      probe[d].n_replay = 0;
      probe[d].n_timer = 0;
      probe[d].n_nack_sent = 0;
      probe[d].n_crc_err = 0;
      probe[d].n_dup = 0;
      probe[d].n_retrain = 0;
      probe[d].n_nack_rcvd = 0;
      probe[d].n_nack_in_replay = 0;
      probe[d].n_replay_wrap = 0;
      probe[d].n_tx_data = 0;
    end
  endfunction

  // --- register ports (register verification) ---
  // Connects each end's APB port to its agent; agent d's remote window reaches end 1-d.
  task automatic connect_regs(virtual c2c_apb_if apb_a, virtual c2c_apb_if apb_b);
    apb[0] = apb_a;
    apb[1] = apb_b;
    regs[0] = new(apb_a, "end A", cfg);
    regs[1] = new(apb_b, "end B", cfg);
    regs[0].far_end = regs[1];
    regs[1].far_end = regs[0];
    regs[0].run();
    regs[1].run();
    if (c2c_cnt_check::wanted()) cnt = new(cfg);
  endtask

  task automatic connect_debug(virtual c2c_axi_if axi_a, virtual c2c_axi_if axi_b,
                               virtual c2c_sb_if sb_ab, virtual c2c_sb_if sb_ba);
    axi[0] = new(axi_a, "trace memory A");
    axi[1] = new(axi_b, "trace memory B");
    axi[0].run();
    axi[1].run();
    sb[0] = sb_ab;
    sb[1] = sb_ba;
    for (int d = 0; d < 2; d++) begin
      sbmon_tx[d] = new(sb[d], $sformatf("sideband %0d sent", d), 0);
      sbmon_rx[d] = new(sb[d], $sformatf("sideband %0d received", d), 1);
      sbmon_tx[d].run();
      sbmon_rx[d].run();
    end
  endtask

  // Programs and clears the counters of both ends at once while the PHYs' transmit ready is
  // low, so that the counters, the model and the lane models all start before the first flit
  // (this holds the link in reset for the writes: SOCKET's 64 counters take about 1.3 us).
  task automatic cnt_start();
    if (cnt == null) return;
    fork
      cnt.setup(regs[0], 0);
      cnt.setup(regs[1], 1);
    join
    cnt.xp.sb_connect(sbmon_tx, sbmon_rx);
    cnt.take_base(lane);
  endtask

  // Traffic must not start before the counters count: waits for both ends' programming.
  task automatic cnt_wait();
    if (cnt == null) return;
    while (!cnt.programmed[0] || !cnt.programmed[1]) lane_cycles(1);
  endtask

  task automatic cnt_end_check(string name);
    if (cnt == null) return;
    cnt.check(regs, model, lane, name);
  endtask

  // The tests' own counter events only (c2c_cnt_expect), at the end of a part of a test that a
  // block reset ends (its counters are cleared again after it).
  task automatic cnt_own_check(string name);
    if (cnt == null) return;
    cnt.check(regs, model, lane, name, 1);
  endtask

  function void regs_reset();
    for (int d = 0; d < 2; d++) begin
      if (regs[d] != null) regs[d].reset();
      if (sbmon_tx[d] != null) sbmon_tx[d].clear();
      if (sbmon_rx[d] != null) sbmon_rx[d].clear();
    end
  endfunction
  // --- end register ports ---
  // ---- Lane repair and link-layer races ----

  // Connects the covergroups (an interface of the bench) to the environment and the model.
  function void connect_cover(virtual c2c_cov_if cov_vif);
    cov = new(cov_vif);
    model.cov = cov;
    ct.cov = cov;
  endfunction

  // Every lane cycle while the link is up: no sender holds more credit for a VC than the far
  // buffer holds (the model's bound).
  function void check_credit_bound();
    if (!link_up()) return;
    for (int d = 0; d < 2; d++) begin
      for (int v = 0; v < int'(num_vcs); v++) begin
        model.check_credit_bound(d, v, longint'(probe[d].credit_avail[v]));
      end
    end
  endfunction

  // Samples the flit, replay-cause and race cover points from the lane model's and the
  // probes' counts, once per lane cycle (a flit header comes at most every four), and checks
  // the credit bound.
  task automatic watch_cover();
    longint unsigned flits[2];
    longint unsigned nacks[2];
    longint unsigned timers[2];
    longint unsigned retrains[2];
    longint unsigned in_replay[2];
    longint unsigned wraps[2];
    longint unsigned skip_am;
    for (int d = 0; d < 2; d++) begin
      flits[d] = lane[d].flits_seen;
      nacks[d] = 0;
      timers[d] = 0;
      retrains[d] = 0;
      in_replay[d] = 0;
      wraps[d] = 0;
    end
    skip_am = 0;
    forever begin
      longint unsigned n;
      lane_cycles(1);
      check_credit_bound();
      for (int d = 0; d < 2; d++) begin
        if (lane[d].flits_seen != flits[d]) begin
          flits[d] = lane[d].flits_seen;
          cov.sample_flit(lane[d].last_flit_type);
        end
        // Probe counts restart at a block reset: a count below the last one starts over.
        if (probe[d].n_nack_rcvd < nacks[d]) nacks[d] = 0;
        if (probe[d].n_timer < timers[d]) timers[d] = 0;
        if (probe[d].n_retrain < retrains[d]) retrains[d] = 0;
        while (probe[d].n_nack_rcvd > nacks[d]) begin
          nacks[d]++;
          cov.sample_cause(CAUSE_NACK);
        end
        while (probe[d].n_timer > timers[d]) begin
          timers[d]++;
          cov.sample_cause(CAUSE_TIMER);
        end
        while (probe[d].n_retrain > retrains[d]) begin
          retrains[d]++;
          cov.sample_cause(CAUSE_RETRAIN);
        end
        while (probe[d].n_nack_in_replay > in_replay[d]) begin
          in_replay[d]++;
          cov.sample_race(RACE_NACK_IN_REPLAY);
        end
        while (probe[d].n_replay_wrap > wraps[d]) begin
          wraps[d]++;
          cov.sample_race(RACE_REPLAY_ACROSS_WRAP);
        end
      end
      n = skip_at_am_deleted(0) + skip_at_am_deleted(1);
      while (n > skip_am) begin
        skip_am++;
        cov.sample_race(RACE_SKIP_AT_AM);
      end
    end
  endtask

  // SKIP blocks of direction dir that left in another lane's AM block time and that the
  // receiving elastic buffer deleted.
  function longint unsigned skip_at_am_deleted(int unsigned dir);
    longint unsigned n;
    n = 0;
    for (int p = 0; p < int'(num_phy); p++) n += lane[dir].skip_del_at_am[p];
    return n;
  endfunction

  // The width code both ends send at (the failed set is common to both directions).
  function bit width_is(int unsigned code);
    return (probe[0].tx_width == 2'(code)) && (probe[1].tx_width == 2'(code));
  endfunction

  // Lanes of direction dir that the lane model keeps alive.
  function int unsigned good_lanes(int unsigned dir);
    int unsigned n;
    n = 0;
    for (int p = 0; p < int'(num_phy); p++) if (!lane[dir].dead[p]) n++;
    return n;
  endfunction

  // The i-th lane of direction dir that is not dead, in physical order: logical lane i sits
  // there after a retrain (the spare being the last physical lane).
  function int unsigned used_lane(int unsigned dir, int unsigned i);
    int unsigned n;
    n = 0;
    for (int p = 0; p < int'(num_phy); p++) begin
      if (!lane[dir].dead[p]) begin
        if (n == i) return p;
        n++;
      end
    end
    $fatal(1, "direction %0d has no %0d-th live lane", dir, i);
    return 0;
  endfunction

  // The widest width code the live lanes allow: the largest power of two not above their
  // number, at most the configuration's lanes.
  function int unsigned expected_width(int unsigned n);
    int unsigned w;
    w = 0;
    while (((2 << w) <= n) && ((2 << w) <= int'(num_phy - 1))) w++;
    return w;
  endfunction

  // From a lane event at the current time: waits for the link to go down (within down_max
  // cycles; it may stay up when the event needs no retrain) and up again. took counts from the
  // call.
  task automatic wait_relink(longint unsigned down_max, longint unsigned up_max,
                             output longint unsigned took, output bit went_down);
    longint unsigned t;
    t = 0;
    went_down = 0;
    while (t < down_max) begin
      lane_cycles(1);
      t++;
      if (!link_up()) begin
        went_down = 1;
        break;
      end
    end
    wait_link_up(up_max, took);
    took += t;
  endtask

  // Queues one constrained-random stream at the driver of direction dir (one randomize()).
  function void send_stream(int unsigned dir, int unsigned max_gap_pct);
    c2c_msg_stream st;
    st = new(num_vcs, max_gap_pct);
    if (!st.draw()) $fatal(1, "message stream: randomize() failed");
    $display("direction %0d stream: %s", dir, st.sprint());
    drv[dir].gap_pct = st.gap_pct;
    for (int i = 0; i < int'(st.n_msgs); i++) begin
      drv[dir].push(make_msg(st.msg_vc[i], 16 * st.msg_slots[i], st.msg_poison[i]));
    end
  endfunction

  // Traffic resumes: the delivered count of both directions grows within max_cycles.
  task automatic check_traffic_resumes(string what, longint unsigned max_cycles);
    longint unsigned n0;
    longint unsigned n1;
    longint unsigned t;
    n0 = model.total_delivered(0);
    n1 = model.total_delivered(1);
    t  = 0;
    while ((model.total_delivered(
        0
    ) == n0) || (model.total_delivered(
        1
    ) == n1)) begin
      lane_cycles(1);
      t++;
      if (t > max_cycles)
        $fatal(1, "%s: no traffic delivered %0d lane cycles after link up", what, max_cycles);
    end
  endtask
  // ---- end ----
endclass
