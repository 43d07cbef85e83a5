// dbg_evt_driver: random events in both domains, recorded in the model as they are driven.
//
// Function: each falling edge of a domain's clock drives the next cycle's events. Dense mode:
//           every enabled code fires with probability 2^-density each cycle (several per
//           cycle, every cycle at density 0). Burst: core_burst cycles in a row with every
//           enabled core code firing, whatever the mode. Sparse mode: with probability
//           sparse_pct a cycle gets one enabled code, sometimes two or three. SLOTS_IN comes
//           with MSG_IN of its VC (1..5 slots). A corrected FEC flit (FEC_CORR) brings its
//           histogram bin (k - 1 for k = 1..8 corrected symbols) and the k symbols spread over
//           the physical lanes
//           (FEC_SYM counts, sum k; all on one lane with sym_one_pct, so a lane gets up to 8
//           in one cycle). The core context (credit per VC) is random each cycle; the lane
//           context carries the lane cycle number in its top 30 bits (a tag that ties a trace
//           entry to its lane cycle). ACK round-trip samples are random with rtt_pct per lane
//           cycle, in [rtt_lo, rtt_hi].
// Latency:  values driven at a falling edge are taken at the next rising edge.
// Handshakes: none.
class dbg_evt_driver;

  virtual dbg_core_if cvif;
  virtual dbg_lane_if lvif;
  dbg_model           model;

  bit                 core_on;
  bit                 lane_on;
  bit                 dense;
  int unsigned        density;
  int unsigned        sparse_pct;
  int unsigned        core_burst;  // coming core cycles in which every code of the set fires
  codes_t             core_set;
  codes_t             lane_set;
  int unsigned        core_list                                                              [$];
  int unsigned        lane_list                                                              [$];
  int unsigned        sym_one_pct;  // corrected flits with all symbols on one lane
  int unsigned        sym_k_min;  // fewest corrected symbols of a corrected flit (1..8)
  int unsigned        rtt_pct;
  int unsigned        rtt_lo;
  int unsigned        rtt_hi;
  longint unsigned    ccyc;  // core cycle number of the values driven
  longint unsigned    lcyc;  // lane cycle number of the values driven
  longint unsigned    n_core_events;
  longint unsigned    n_lane_events;  // events of trace groups (the FEC groups are not)
  codes_t             traceable;

  function new(virtual dbg_core_if cvif, virtual dbg_lane_if lvif, dbg_model model);
    this.cvif   = cvif;
    this.lvif   = lvif;
    this.model  = model;
    dense       = 1;
    density     = 1;
    sparse_pct  = 20;
    sym_one_pct = 30;
    sym_k_min   = 1;
    rtt_pct     = 0;
    rtt_lo      = 0;
    rtt_hi      = 65535;
    for (int c = 0; c < NCODES; c++) traceable[c] = (group_of(c) < NGROUPS);
  endfunction

  // The codes the drivers may fire, split by domain (SLOTS_IN follows MSG_IN, the FEC groups
  // follow FEC_CORR).
  function void set_codes(codes_t set);
    codes_t v;
    v = set & valid_codes(model.vcs, model.lanes);
    core_set = '0;
    lane_set = '0;
    core_list.delete();
    lane_list.delete();
    for (int c = 1; c < NCODES; c++) begin
      if (!v[c] || is_slots(c) || is_hist(c) || is_sym(c)) continue;
      if (is_lane(c)) begin
        lane_set[c] = 1;
        lane_list.push_back(c);
      end else begin
        core_set[c] = 1;
        core_list.push_back(c);
      end
    end
  endfunction

  function codes_t rand_bits(codes_t set, ref int unsigned list[$]);
    codes_t b;
    if (dense) begin
      for (int w = 0; w < NCODES / 32; w++) begin
        bit [31:0] r;
        if (set[32*w+:32] == 0) continue;
        r = '1;
        for (int k = 0; k < density; k++) r &= $urandom;
        b[32*w+:32] = r & set[32*w+:32];
      end
    end else if (list.size() != 0 && $urandom_range(99) < sparse_pct) begin
      int unsigned n;
      n = ($urandom_range(3) == 0) ? $urandom_range(3, 2) : 1;
      for (int i = 0; i < n; i++) b[list[$urandom_range(list.size()-1)]] = 1;
    end
    return b;
  endfunction

  // Core struct from the code vector (specification, event table).
  function gys_evt_pkg::evt_core_t to_core(codes_t b, bit [MAXV-1:0][2:0] slots);
    gys_evt_pkg::evt_core_t e;
    e = '0;
    e.pack_flit = b['h001];
    e.pack_timeout = b['h002];
    e.credit_req = b['h003];
    e.sb_tx_pkt = b['h008];
    e.sb_rx_pkt = b['h009];
    e.sb_crc_err = b['h00A];
    e.sb_retry = b['h00B];
    e.sb_timeout = b['h00C];
    e.sb_down = b['h00D];
    e.sb_dup = b['h00E];
    e.sb_rmt_req = b['h00F];
    e.sb_inj_crc = b['h010];
    e.sb_repair_tx = b['h011];
    e.sb_repair_rx = b['h012];
    for (int v = 0; v < MAXV; v++) begin
      e.msg_in[v] = b[vc_code(0, v)];
      e.slots_in[v] = slots[v];
      e.frame_err[v] = b[vc_code(2, v)];
      e.credit_stall[v] = b[vc_code(3, v)];
      e.token_empty[v] = b[vc_code(4, v)];
      e.inj_poison[v] = b[vc_code(5, v)];
      e.msg_out[v] = b[vc_code(6, v)];
      e.rxb_overrun[v] = b[vc_code(7, v)];
      e.rxb_len_err[v] = b[vc_code(8, v)];
    end
    return e;
  endfunction

  function gys_evt_pkg::evt_lane_t to_lane(codes_t b, sym_t sym);
    gys_evt_pkg::evt_lane_t e;
    bit [28:0] s;
    for (int i = 0; i < 29; i++) s[i] = b['h020+i];
    e = '0;
    {e.fec_unc_irq, e.inj_fec, e.fec_uncorr, e.fec_corr, e.link_down, e.lane_fail, e.retrain,
     e.align_lost, e.slot_overflow, e.bad_slot, e.bad_ctrl, e.episode, e.dup, e.seq_gap,
     e.crc_err, e.rx_ctrl, e.rx_data, e.inj_nack_drop, e.inj_ack_drop, e.inj_seq, e.inj_crc,
     e.ack_sent, e.nack_rcvd, e.nack_sent, e.timer_expiry, e.replay_flit, e.replay, e.tx_ctrl,
     e.tx_data} = s;
    for (int k = 0; k < NBINS; k++) e.fec_hist[k] = b[lane_code(11, k)];
    for (int l = 0; l < MAXL + 1; l++) e.fec_sym[l] = sym[l];
    for (int l = 0; l < MAXL + 1; l++) begin
      e.hdr_err[l] = b[lane_code(0, l)];
      e.lock_gained[l] = b[lane_code(1, l)];
      e.lock_lost[l] = b[lane_code(2, l)];
      e.skip_ins[l] = b[lane_code(3, l)];
      e.skip_del[l] = b[lane_code(4, l)];
      e.eb_err[l] = b[lane_code(5, l)];
      e.prbs_err[l] = b[lane_code(6, l)];
      e.bad_blk[l] = b[lane_code(7, l)];
      e.inj_bit_flip[l] = b[lane_code(8, l)];
    end
    for (int l = 0; l < MAXL; l++) begin
      e.bip_err[l] = b[lane_code(9, l)];
      e.deskew_ovf[l] = b[lane_code(10, l)];
    end
    return e;
  endfunction

  task run_core();
    forever begin
      codes_t b;
      bit [MAXV-1:0][2:0] slots;
      bit [MAXV-1:0][10:0] credit;
      @(negedge cvif.clk);
      ccyc++;
      b = '0;
      slots = '0;
      if (core_on) b = rand_bits(core_set, core_list);
      if (core_burst != 0) begin
        b = core_set;
        core_burst--;
      end
      for (int v = 0; v < model.vcs; v++) begin
        credit[v] = 11'($urandom);
        if (b[vc_code(0, v)]) begin
          slots[v] = 3'($urandom_range(5, 1));
          b[vc_code(1, v)] = 1;
        end
      end
      cvif.evt <= to_core(b, slots);
      cvif.ctx <= credit;
      model.core_cycle(ccyc, b, slots, credit);
      n_core_events += $countones(b);
    end
  endtask

  // A corrected flit's histogram bin and symbols per physical lane (FEC page, events).
  function void fec_corr(ref codes_t b, ref sym_t sym);
    int unsigned k;
    sym = '0;
    if (!b['h039]) return;
    k = $urandom_range(8, sym_k_min);
    b[lane_code(11, k-1)] = 1;
    if ($urandom_range(99) < sym_one_pct) begin
      sym[$urandom_range(model.lanes)] = 4'(k);
    end else begin
      for (int i = 0; i < k; i++) sym[$urandom_range(model.lanes)]++;
    end
    for (int l = 0; l <= model.lanes; l++) if (sym[l] != 0) b[lane_code(12, l)] = 1;
  endfunction

  task run_lane();
    forever begin
      codes_t b;
      bit [41:0] ctx;
      sym_t sym;
      @(negedge lvif.clk);
      lcyc++;
      b = '0;
      if (lane_on) b = rand_bits(lane_set, lane_list);
      fec_corr(b, sym);
      ctx = {30'(lcyc), 12'($urandom)};
      lvif.evt <= to_lane(b, sym);
      lvif.ctx <= ctx;
      model.lane_cycle(lcyc, b, ctx, sym);
      n_lane_events += $countones(b & traceable);
      if (lane_on && $urandom_range(99) < rtt_pct) begin
        int unsigned r;
        r = $urandom_range(rtt_hi, rtt_lo);
        lvif.rtt_valid <= 1'b1;
        lvif.rtt <= 16'(r);
        model.sample(r);
      end else begin
        lvif.rtt_valid <= 1'b0;
        lvif.rtt <= 16'($urandom);
      end
    end
  endtask

  task start();
    fork
      run_core();
      run_lane();
    join_none
  endtask

  // Stop both domains and wait until every event has left the design's pipelines.
  task quiesce();
    core_on = 0;
    lane_on = 0;
    repeat (80) @(negedge cvif.clk);
  endtask

endclass
