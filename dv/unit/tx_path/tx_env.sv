// tx_env: the transmit-path bench around gys_tx_qos and gys_flit_pack. Owns the VC drivers,
// the credit model, the scoreboard, the packer and QoS reference models and the row monitor,
// and runs them once per core cycle: inputs are driven 1 time unit after the rising edge and
// everything is sampled 2 time units before the next one, so the sampled values are the ones
// the units take at that edge. Also drives row backpressure, the sticky-flag clears, the
// tuning values and the two resets, keeps the counters the tests measure with, and enforces
// the cycle watchdog.
class tx_env;
  localparam int unsigned NV = gys_cfg_pkg::MAX_VCS;

  virtual tx_path_if vif;
  int unsigned cfg_num;
  int unsigned num_vcs;
  int unsigned row_w;
  int unsigned row_bytes;
  tx_vc_driver drv[NV];
  tx_credit_model cm;
  tx_pack_model pm;
  tx_scoreboard sb;
  tx_qos_model qm;
  tx_row_monitor rm;

  longint cyc;
  longint max_cycles;
  // Knobs
  int unsigned row_ready_pct;
  bit row_ready_alt;  // ready every other cycle
  int unsigned clr_pct;
  bit rst_n;
  bit link_rst_n;
  // One message at a time per VC: a VC's next message starts only once the previous one was
  // handed over, so the credit-stall events can be predicted exactly (exp_cstall).
  bit serial;
  gys_pkg::qos_cfg_t qcfg;
  bit [NV-1:0] inj_poison_q;  // poison injection pulses for the next cycle
  gys_pkg::pack_cfg_t pcfg;
  bit fec_mode;  // packer FEC mode; the tests change it only together with a link reset
  // Bench self-test: +bench_mutate=NAME gives the units a deliberately wrong view of one input
  // so that the run must fail in the matching check (prio, tokens, ts, credit, ft, rr, data,
  // block).
  string mutate;
  string test_name;
  longint dbg_from;  // +dbg_from/+dbg_to: print the message and row ports in that cycle range
  longint dbg_to;
  // Counters
  longint n_evt_flit;
  longint n_evt_flit_to;
  longint slots_out;  // TYPE summed over flits whose last row was taken
  longint flits_out;
  longint ready_cycles;  // cycles with i_msg_ready high
  // TREADY low with a beat offered: cycles seen over the run, and the fewest whole good
  // messages of that VC accepted and not yet handed over in such a cycle
  longint n_tready_low;
  int unsigned tready_low_min_q;
  longint n_link_resets;
  longint n_block_resets;
  longint n_clr;
  longint hand_msgs_vc[NV];
  longint hand_slots_vc[NV];
  longint exp_cstall[NV];  // serial mode: cycles with the VC's message waiting for credit

  function new(virtual tx_path_if vif_, int unsigned cfg_num_);
    vif = vif_;
    cfg_num = cfg_num_;
    num_vcs = gys_cfg_pkg::NUM_VCS_TAB[cfg_num];
    row_w = 64 * gys_cfg_pkg::NUM_LANES_TAB[cfg_num];
    row_bytes = row_w / 8;
    cm = new(vif, num_vcs);
    pm = new(num_vcs);
    sb = new(vif, num_vcs, cm, pm);
    qm = new(num_vcs);
    rm = new(vif, row_w);
    for (int v = 0; v < NV; v++) drv[v] = new(vif, v, row_bytes);
    cyc = 0;
    max_cycles = 4000000;
    n_tready_low = 0;
    tready_low_min_q = 32'hFFFF_FFFF;
    row_ready_pct = 100;
    row_ready_alt = 1'b0;
    clr_pct = 0;
    rst_n = 1'b0;
    link_rst_n = 1'b0;
    serial = 1'b0;
    qcfg = gys_pkg::qos_cfg_default();
    pcfg = gys_pkg::pack_cfg_default();
    fec_mode = 1'b0;
    n_link_resets = 0;
    n_block_resets = 0;
    if (!$value$plusargs("bench_mutate=%s", mutate)) mutate = "";
    if (!$value$plusargs("dbg_from=%d", dbg_from)) dbg_from = -1;
    if (!$value$plusargs("dbg_to=%d", dbg_to)) dbg_to = -1;
    clear_counts();
    drive();
  endfunction

  function void clear_counts();
    n_evt_flit = 0;
    n_evt_flit_to = 0;
    slots_out = 0;
    flits_out = 0;
    ready_cycles = 0;
    n_clr = 0;
    for (int v = 0; v < NV; v++) begin
      hand_msgs_vc[v]  = 0;
      hand_slots_vc[v] = 0;
      exp_cstall[v]    = 0;
    end
  endfunction

  // Serial mode, once per cycle after the handovers and before the credit model takes this
  // cycle's consumption. A VC's complete message waits for credit in every cycle after its
  // TLAST beat in which the available credit (as driven) is below its slot count; nothing of
  // the VC is in flight, since its previous message was handed over before this one began.
  function void serial_step();
    for (int v = 0; v < num_vcs; v++) begin
      if (sb.inq[v].size() > 1)
        tx_log::fail($sformatf("cycle %0d: serial mode with two messages of VC %0d queued", cyc, v
                     ));
      if (sb.inq[v].size() == 1 && sb.inq[v][0].t_last < cyc && cm.avail(
              v
          ) < longint'(sb.inq[v][0].nslots))
        exp_cstall[v]++;
      if (drv[v].enabled && !drv[v].busy() && sb.inq[v].size() == 0 && drv[v].burst_left == 0)
        drv[v].burst_left = 1;
    end
  endfunction

  function void set_qos(gys_pkg::qos_cfg_t c);
    qcfg = c;
    qm.set_cfg(c, cyc);
  endfunction

  function void drive();
    vif.rst_n = rst_n;
    vif.link_rst_n = link_rst_n;
    vif.qos_cfg = qcfg;
    vif.pack_cfg = pcfg;
    vif.fec_mode = fec_mode;
    vif.inj_poison = inj_poison_q;
    inj_poison_q = '0;
    if (row_ready_alt) vif.row_ready = cyc[0];
    else vif.row_ready = ($urandom % 100) < row_ready_pct;
    for (int v = 0; v < NV; v++) begin
      bit clr;
      clr = 1'b0;
      if (v < num_vcs && rst_n && ($urandom % 1000) < clr_pct &&
          cyc - sb.sticky_chg[v] >= 4 && sb.n_evt_ferr[v] == sb.n_err_started[v] &&
          !(drv[v].cur != null && drv[v].cur.kind != tx_msg::MK_GOOD))
        clr = 1'b1;
      vif.frame_err_clr[v] = clr;
      if (clr) n_clr++;
      if (v < num_vcs && rst_n) drv[v].drive();
      else vif.s_tvalid[v] = 1'b0;
    end
    cm.drive(!link_rst_n);
    if (mutate != "") apply_mutation();
  endfunction

  function void apply_mutation();
    case (mutate)
      "prio": for (int v = 0; v < NV; v++) vif.qos_cfg.prio[v] = ~qcfg.prio[v];
      "tokens": for (int v = 0; v < NV; v++) vif.qos_cfg.tb_rate[v] = qcfg.tb_rate[NV-1-v];
      "ts": vif.qos_cfg.ts_en = 1'b0;
      "credit": for (int v = 0; v < NV; v++) vif.credit_avail[v] = vif.credit_avail[v] + 2;
      "ft": vif.pack_cfg.flush_timeout = pcfg.flush_timeout + 4;
      "rr": vif.qos_cfg.prio[0] = qcfg.prio[0] + 1;
      "data": vif.s_tdata[0][7] = ~vif.s_tdata[0][7];
      "block": if (cyc > 5000) vif.credit_avail[1] = '0;
      default: ;
    endcase
  endfunction

  // TREADY falls only when the VC's queue of whole messages cannot take the beat: a VC with no
  // whole good message accepted and not yet handed over has an empty queue.
  function void check_tready();
    for (int v = 0; v < num_vcs; v++) begin
      if (vif.s_tvalid[v] === 1'b1 && vif.s_tready[v] !== 1'b1) begin
        n_tready_low++;
        if (sb.inq[v].size() < tready_low_min_q) tready_low_min_q = sb.inq[v].size();
        if (sb.inq[v].size() == 0)
          tx_log::fail($sformatf("VC %0d: TREADY low with no whole message of the VC queued", v));
      end
    end
  endfunction

  function void sample ();
    tx_log::cyc = cyc;
    if (cyc > max_cycles)
      tx_log::fail($sformatf(
                   "watchdog: %0d cycles in %s (queued %0d, in packer %0d)",
                   cyc,
                   test_name,
                   sb.queued(),
                   pm.pending()
                   ));
    if (dbg_from >= 0 && cyc >= dbg_from && cyc <= dbg_to)
      $display(
          "DBG %0d: rst %0b%0b msg %b %0b vc %0d/%0d n %0d/%0d p %b row %0b%0b%0b t %0d e %0b%0b%s",
          cyc,
          vif.rst_n,
          vif.link_rst_n,
          vif.msg_valid,
          vif.msg_ready,
          vif.msg_vc[0],
          vif.msg_vc[1],
          vif.msg_slots[0],
          vif.msg_slots[1],
          vif.msg_poison,
          vif.row_valid,
          vif.row_ready,
          vif.row_last,
          vif.row_data[3:0],
          vif.evt_flit,
          vif.evt_flit_timeout,
          $sformatf(
              " avail0 %0d stall %b s_tvalid %b",
              vif.credit_avail[0],
              vif.evt_credit_stall,
              vif.s_tvalid
          )
      );
    if (vif.rst_n !== 1'b1) begin
      // Block reset: every unit and model starts again.
      for (int v = 0; v < NV; v++) drv[v].abort();
      sb.block_reset(cyc);
      pm.link_reset();
      pm.set_fec(vif.fec_mode === 1'b1);
      rm.reset();
      cm.clear();
      qm.block_reset(cyc);
      cyc++;
      return;
    end
    for (int v = 0; v < num_vcs; v++) begin
      drv[v].sample(cyc);
      while (drv[v].first_q.size() > 0) sb.first_beat(drv[v].first_q.pop_front());
      while (drv[v].done_q.size() > 0) begin
        tx_msg m;
        m = drv[v].done_q.pop_front();
        sb.ingress_done(m);
        if (m.kind == tx_msg::MK_GOOD) qm.msg_complete(v, cyc, m.nslots);
      end
    end
    check_tready();
    sb.sample_ports(cyc, pcfg.flush_timeout);
    for (int v = 0; v < num_vcs; v++) begin
      if (sb.hand_mask[v]) begin
        hand_msgs_vc[v]++;
        hand_slots_vc[v] += sb.hand_slots[v];
      end
    end
    if (vif.msg_ready === 1'b1) ready_cycles++;
    if (serial) serial_step();
    if (vif.link_rst_n !== 1'b1) pm.link_reset();
    // The packing model takes the flit size from the mode at the link reset, when it may change.
    if (vif.link_rst_n !== 1'b1) pm.set_fec(vif.fec_mode === 1'b1);
    else if (vif.fec_mode !== pm.fec)
      tx_log::fail($sformatf("cycle %0d: FEC mode changed outside a link reset", cyc));
    pm.tick(vif.msg_ready === 1'b1, sb.hand_cnt > 0, vif.row_valid !== 1'b1);
    rm.sample(cyc);
    while (rm.flit_q.size() > 0) begin
      logic [gys_pkg::FLIT_W-1:0] f;
      f = rm.flit_q.pop_front();
      pm.check_flit(f, rm.flit_t_q.pop_front(), cyc);
      slots_out += f[gys_pkg::TYPE_LSB+:gys_pkg::TYPE_W];
      flits_out++;
    end
    if (vif.link_rst_n === 1'b1) begin
      if (vif.evt_flit === 1'b1) n_evt_flit++;
      if (vif.evt_flit_timeout === 1'b1) n_evt_flit_to++;
    end
    qm.record(cyc, cm, sb, vif.msg_ready === 1'b1, vif.evt_credit_stall[NV-1:0],
              vif.evt_token_empty[NV-1:0]);
    cm.sample();
    sb.sample_events(cyc);
    cyc++;
  endfunction

  task run(longint n);
    repeat (n) begin
      @(posedge vif.clk);
      #1;
      drive();
      #7;
      sample ();
    end
  endtask

  task block_reset(int unsigned ncyc);
    rst_n = 1'b0;
    link_rst_n = 1'b0;
    n_block_resets++;
    run(ncyc);
    rst_n = 1'b1;
    link_rst_n = 1'b1;
  endtask

  task link_reset(int unsigned ncyc);
    $display("INFO link reset at cycle %0d for %0d cycles", cyc, ncyc);
    link_rst_n = 1'b0;
    n_link_resets++;
    qm.hold_off(cyc);
    run(ncyc);
    link_rst_n = 1'b1;
    qm.hold_off(cyc);
  endtask

  function void stop_traffic();
    for (int v = 0; v < NV; v++) drv[v].enabled = 1'b0;
  endfunction

  function bit idle();
    for (int v = 0; v < num_vcs; v++) if (drv[v].busy()) return 1'b0;
    return sb.queued() == 0 && pm.pending() == 0 && rm.nrows == 0;
  endfunction

  // Stops the drivers, opens credit and backpressure and waits until everything is out.
  task drain(string name);
    longint t0;
    longint lim;
    stop_traffic();
    for (int v = 0; v < NV; v++) cm.mode[v] = tx_credit_model::CM_PLENTY;
    row_ready_alt = 1'b0;
    row_ready_pct = 100;
    test_name = name;
    t0 = cyc;
    lim = 20000 + (qcfg.ts_en ? 2 * gys_pkg::TS_ENTRIES * longint'(qcfg.ts_period) : 0) +
        8 * longint'(pcfg.flush_timeout);
    while (!idle()) begin
      run(1);
      if (cyc - t0 > lim)
        tx_log::fail($sformatf(
                     "%s: drain did not finish in %0d cycles (queued %0d in packer %0d)",
                     name,
                     lim,
                     sb.queued(),
                     pm.pending()
                     ));
    end
    // Events may trail the last row by a few cycles.
    run(8 + 2 * qm.lw);
  endtask

  // Clears every count at a quiet point.
  function void phase_begin();
    clear_counts();
    sb.clear_counts();
    pm.clear_counts();
  endfunction

  // Count checks over a phase that ended with drain(): messages in = out + framing drops +
  // lost at link reset, per VC; events equal to what was handed over and packed.
  function void phase_end(string name, bit had_link_reset);
    for (int v = 0; v < num_vcs; v++) begin
      longint out;
      out = pm.n_out[v] + pm.n_lost[v] + sb.n_hand_lost[v];
      if (sb.n_hand[v] != sb.n_in_good[v] || out != sb.n_in_good[v])
        tx_log::fail($sformatf(
                     "%s: VC %0d: %0d good messages in, %0d handed over, %0d out, %0d lost",
                     name,
                     v,
                     sb.n_in_good[v],
                     sb.n_hand[v],
                     pm.n_out[v],
                     pm.n_lost[v] + sb.n_hand_lost[v]
                     ));
      if (!had_link_reset && (pm.n_lost[v] != 0 || sb.n_hand_lost[v] != 0))
        tx_log::fail($sformatf("%s: VC %0d lost messages without a link reset", name, v));
      if (sb.n_evt_ferr[v] != sb.n_in_err[v])
        tx_log::fail($sformatf(
                     "%s: VC %0d: %0d framing errors sent, %0d framing-error events",
                     name,
                     v,
                     sb.n_in_err[v],
                     sb.n_evt_ferr[v]
                     ));
      if (sb.n_evt_msg[v] != sb.n_hand[v] || sb.n_evt_msg_slots[v] != sb.n_hand_slots[v])
        tx_log::fail($sformatf(
                     "%s: VC %0d: %0d messages (%0d slots) handed over, o_evt_msg %0d (%0d slots)",
                     name,
                     v,
                     sb.n_hand[v],
                     sb.n_hand_slots[v],
                     sb.n_evt_msg[v],
                     sb.n_evt_msg_slots[v]
                     ));
    end
    if (!had_link_reset) begin
      if (n_evt_flit != pm.n_flits)
        tx_log::fail($sformatf("%s: %0d flits out, o_evt_flit %0d", name, pm.n_flits, n_evt_flit));
      if (n_evt_flit_to != pm.n_timeout_flits)
        tx_log::fail($sformatf(
                     "%s: %0d flits closed by the timeout, o_evt_flit_timeout %0d",
                     name,
                     pm.n_timeout_flits,
                     n_evt_flit_to
                     ));
    end
    $display("INFO %s: cycles %0d flits %0d (full %0d poison %0d timeout %0d) split %0d lost %0d",
             name, cyc, pm.n_flits, pm.n_full_flits, pm.n_poison_flits, pm.n_timeout_flits,
             pm.n_split_msgs, total_lost());
  endfunction

  function longint total_lost();
    longint n;
    n = 0;
    for (int v = 0; v < num_vcs; v++) n += pm.n_lost[v] + sb.n_hand_lost[v];
    return n;
  endfunction
endclass
