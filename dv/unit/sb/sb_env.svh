// sb_env: the sideband bench environment: two ends (A = 0, B = 1), a channel and two monitors
// per direction, a register-bus driver and a register-file model per end, the reference model,
// and event and interrupt counts sampled from each end.
class sb_env;
  typedef struct {
    int unsigned tx_pkt;
    int unsigned rx_pkt;
    int unsigned crc_err;
    int unsigned retry;
    int unsigned timeout;
    int unsigned down;
    int unsigned dup;
    int unsigned rmt_req;
    int unsigned inj_crc;
    int unsigned repair_tx;
    int unsigned repair_rx;
    int unsigned irq_crc;
    int unsigned irq_down;
    int unsigned irq_rmt;
    int unsigned irq_mism;
    int unsigned irq_far_err;
    int unsigned irq_far_link;
    int unsigned irq_far_dbg;
    int unsigned far_param_valid;
    int unsigned far_fail;
  } cnt_t;

  virtual sb_end_if  ev            [2];
  virtual sb_wire_if wv            [2];  // direction d: end d sends, end 1-d receives
  sb_channel         ch            [2];
  sb_monitor         mon_tx        [2];
  sb_monitor         mon_rx        [2];
  sb_bus_driver      drv           [2];
  sb_regfile         rf            [2];
  sb_ref_model       model;
  cnt_t              cnt           [2];
  int unsigned       far_fail_lanes[2]                                                [$];
  int unsigned       num_lanes;
  longint unsigned   cyc           [2];
  int unsigned       lat_min,                                                              lat_max;
  longint unsigned   lat_sum;
  int unsigned       lat_n;
  int unsigned       seq_no        [2];

  function new(virtual sb_end_if a, virtual sb_end_if b, virtual sb_wire_if ab,
               virtual sb_wire_if ba, int unsigned num_lanes_i);
    ev[0] = a;
    ev[1] = b;
    wv[0] = ab;
    wv[1] = ba;
    num_lanes = num_lanes_i;
    model = new();
    for (int e = 0; e < 2; e++) begin
      string n;
      n = e ? "B" : "A";
      ch[e] = new(wv[e], $sformatf("ch%s", n));
      mon_tx[e] = new(wv[e], $sformatf("tx%s", n), 1'b0);
      mon_rx[e] = new(wv[e], $sformatf("rx%s", n), 1'b1);
      drv[e] = new(ev[e], n);
      rf[e] = new(ev[e], n);
      cnt[e] = '{default: 0};
      cyc[e] = 0;
      seq_no[e] = 0;
    end
    lat_min = '1;
    lat_max = 0;
    lat_sum = 0;
    lat_n   = 0;
  endfunction

  task automatic sample (int e);
    forever begin
      @(posedge ev[e].clk);
      cyc[e]++;
      if (!ev[e].rst_n) continue;
      if (ev[e].evt.tx_pkt) cnt[e].tx_pkt++;
      if (ev[e].evt.rx_pkt) cnt[e].rx_pkt++;
      if (ev[e].evt.crc_err) begin
        cnt[e].crc_err++;
        if (mon_rx[0].trace) $display("%0t end %0d: CRC error event", $time, e);
      end
      if (ev[e].evt.retry) cnt[e].retry++;
      if (ev[e].evt.timeout) cnt[e].timeout++;
      if (ev[e].evt.down) cnt[e].down++;
      if (ev[e].evt.dup) cnt[e].dup++;
      if (ev[e].evt.rmt_req) cnt[e].rmt_req++;
      if (ev[e].evt.inj_crc) cnt[e].inj_crc++;
      if (ev[e].evt.repair_tx) cnt[e].repair_tx++;
      if (ev[e].evt.repair_rx) cnt[e].repair_rx++;
      if (ev[e].irq.crc_err) cnt[e].irq_crc++;
      if (ev[e].irq.down) cnt[e].irq_down++;
      if (ev[e].irq.rmt_err) cnt[e].irq_rmt++;
      if (ev[e].irq.param_mismatch) cnt[e].irq_mism++;
      if (ev[e].irq.far_err) cnt[e].irq_far_err++;
      if (ev[e].irq.far_link) cnt[e].irq_far_link++;
      if (ev[e].irq.far_dbg) cnt[e].irq_far_dbg++;
      if (ev[e].far_param_valid) cnt[e].far_param_valid++;
      if (ev[e].far_fail_valid) begin
        cnt[e].far_fail++;
        // The lane number, and the generation checked against the one the bench sent with it
        // (the lane's low bits inverted).
        if (ev[e].far_fail_lsg != ~ev[e].far_fail_lane[1:0]) begin
          model.fail($sformatf(
                     "end %0d: repair of lane %0d with generation %0d, sent %0d",
                     e,
                     ev[e].far_fail_lane,
                     ev[e].far_fail_lsg,
                     ~ev[e].far_fail_lane[1:0]
                     ));
        end
        far_fail_lanes[e].push_back(int'(ev[e].far_fail_lane));
      end
    end
  endtask

  task automatic run();
    for (int e = 0; e < 2; e++) begin
      drv[e].idle();
      ev[e].local_param = '0;
      ev[e].fail_valid = 1'b0;
      ev[e].fail_lane = '0;
      ev[e].fail_lsg = '0;
      ev[e].irq_raw = '0;
      ev[e].inj_crc = 1'b0;
      ch[e].run();
      mon_tx[e].run();
      mon_rx[e].run();
      rf[e].run();
    end
    fork
      sample (0);
      sample (1);
    join_none
  endtask

  // ---------------------------------------------------------------------------------------
  // Register access helpers
  // ---------------------------------------------------------------------------------------
  task automatic rd(int e, bit [15:0] addr, output bit [31:0] data);
    bit err;
    drv[e].read(addr, data, err);
    if (err) model.fail($sformatf("end %0d: read of 0x%h answered err", e, addr));
  endtask

  task automatic wr(int e, bit [15:0] addr, bit [31:0] data);
    bit err;
    drv[e].write(addr, data, err);
    if (err) model.fail($sformatf("end %0d: write of 0x%h answered err", e, addr));
  endtask

  task automatic set_half(int unsigned h);
    for (int e = 0; e < 2; e++) wr(e, gys_reg_pkg::R_SB_CTRL, {15'd0, 1'b1, 8'd8, 8'(h)});
  endtask

  task automatic wait_up(int e, int unsigned limit);
    bit [31:0] s;
    for (int unsigned i = 0; i < limit; i += 64) begin
      rd(e, gys_reg_pkg::R_SB_STATUS, s);
      if (s[0]) return;
      repeat (64) @(posedge ev[e].clk);
    end
    model.fail($sformatf("end %0d: sideband not up after %0d cycles", e, limit));
  endtask

  // Both ends up, nothing outstanding, nothing on the wire.
  task automatic wait_quiet(int unsigned limit);
    bit [31:0] s0, s1;
    int unsigned n;
    n = 0;
    for (int unsigned i = 0; i < limit; i += 32) begin
      rd(0, gys_reg_pkg::R_SB_STATUS, s0);
      rd(1, gys_reg_pkg::R_SB_STATUS, s1);
      if (s0[0] && s1[0] && s0[11:8] == 0 && s1[11:8] == 0) n++;
      else n = 0;
      if (n == 4) begin
        repeat (3000) @(posedge ev[0].clk);
        return;
      end
      repeat (32) @(posedge ev[0].clk);
    end
    model.fail("sideband not quiet");
  endtask

  // ---------------------------------------------------------------------------------------
  // Remote traffic from end e into the far end's window
  // ---------------------------------------------------------------------------------------
  task automatic traffic(int e, int unsigned n, int unsigned p_err_addr, bit count_latency);
    for (int unsigned i = 0; i < n; i++) begin
      sb_ref_model::acc_t a;
      int unsigned c;
      a.write = $urandom_range(1);
      if ($urandom_range(99) < p_err_addr) a.addr = 16'h7F00 | 16'(4 * $urandom_range(63));
      else a.addr = 16'(4 * ((seq_no[e] * 37 + e * 1000) % 8000));
      seq_no[e]++;
      a.wdata = {8'(e), 24'(seq_no[e])} ^ 32'($urandom);
      a.wstrb = 4'($urandom_range(15));
      a.done  = 1'b0;
      drv[e].access(a.write, 16'h8000 | a.addr, a.wdata, a.wstrb, a.rsp, c);
      a.done   = 1'b1;
      a.cycles = c;
      model.add(e, a);
      if (count_latency) begin
        lat_n++;
        lat_sum += c;
        if (c < lat_min) lat_min = c;
        if (c > lat_max) lat_max = c;
      end
      repeat ($urandom_range(3)) @(posedge ev[e].clk);
    end
  endtask

  task automatic reads(int e, int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      sb_ref_model::acc_t a;
      int unsigned c;
      a.write = 1'b0;
      a.addr  = 16'(4 * ((seq_no[e] * 37) % 8000));
      seq_no[e]++;
      a.wdata = '0;
      a.wstrb = '0;
      drv[e].access(1'b0, 16'h8000 | a.addr, '0, '0, a.rsp, c);
      a.done   = 1'b1;
      a.cycles = c;
      model.add(e, a);
      lat_n++;
      lat_sum += c;
      if (c < lat_min) lat_min = c;
      if (c > lat_max) lat_max = c;
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------
  task automatic check_accesses(bit expect_ok);
    model.check_accesses(0, rf[1].log, expect_ok);
    model.check_accesses(1, rf[0].log, expect_ok);
  endtask

  // Counters of each end against its events, and the wire accounting against the counters.
  task automatic check_counts(bit exact_wire);
    // Keepalives stop (a long timer) so that nothing is in flight while the wire is counted.
    for (int e = 0; e < 2; e++) wr(e, gys_reg_pkg::R_SB_TIMEOUT, 32'hFF_FFFF);
    repeat (4000) @(posedge ev[0].clk);
    for (int e = 0; e < 2; e++) begin
      bit [31:0] v;
      int f;
      f = 1 - e;
      rd(e, gys_reg_pkg::R_SB_RETRIES, v);
      if (v != cnt[e].retry)
        model.fail($sformatf("end %0d: SB_RETRIES %0d, events %0d", e, v, cnt[e].retry));
      rd(e, gys_reg_pkg::R_SB_CRC_ERRS, v);
      if (v != cnt[e].crc_err)
        model.fail($sformatf("end %0d: SB_CRC_ERRS %0d, events %0d", e, v, cnt[e].crc_err));
    end
    for (int d = 0; d < 2; d++) begin
      int r;
      r = 1 - d;
      model.account(d, mon_tx[d], mon_rx[d]);
      $display("direction %s: sent %0d (resends %0d), lost %0d (sequenced %0d), dup %0d",
               d ? "B->A" : "A->B", model.wc[d].sent, model.wc[d].resends, model.wc[d].lost_any,
               model.wc[d].lost_seq, model.wc[d].dup);
      $display("  %0d bit errors, %0d glitches; DUT retries %0d, CRC errors %0d, dups %0d",
               ch[d].bit_errs, ch[d].glitches, cnt[d].retry, cnt[r].crc_err, cnt[r].dup);
      if (!exact_wire) continue;
      if (cnt[d].retry != model.wc[d].resends)
        model.fail($sformatf(
                   "direction %0d: %0d resends on the wire, %0d retry events",
                   d,
                   model.wc[d].resends,
                   cnt[d].retry
                   ));
      if (cnt[d].retry != model.wc[d].lost_seq + model.wc[d].dup)
        model.fail($sformatf(
                   "direction %0d: retries %0d, predicted %0d lost + %0d duplicates",
                   d,
                   cnt[d].retry,
                   model.wc[d].lost_seq,
                   model.wc[d].dup
                   ));
      if (cnt[r].crc_err != mon_rx[d].n_err)
        model.fail($sformatf(
                   "direction %0d: receiver CRC errors %0d, predicted %0d",
                   d,
                   cnt[r].crc_err,
                   mon_rx[d].n_err
                   ));
      if (cnt[r].rx_pkt != mon_rx[d].n_good)
        model.fail($sformatf(
                   "direction %0d: receiver good packets %0d, predicted %0d",
                   d,
                   cnt[r].rx_pkt,
                   mon_rx[d].n_good
                   ));
      if (cnt[r].dup != model.wc[d].dup)
        model.fail(
            $sformatf(
            "direction %0d: receiver duplicates %0d, predicted %0d", d, cnt[r].dup, model.wc[d].dup
            ));
      if (cnt[d].tx_pkt != mon_tx[d].frames.size())
        model.fail($sformatf(
                   "direction %0d: sender counted %0d packets, %0d on the wire",
                   d,
                   cnt[d].tx_pkt,
                   mon_tx[d].frames.size()
                   ));
    end
  endtask
endclass
