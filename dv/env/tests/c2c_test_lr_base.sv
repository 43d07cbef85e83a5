// c2c_test_lr_base: frame of the tests of link resets taken by software or a block reset of one
// end: CONTROL.LINK_DISABLE pulses, a block reset of end A alone, the wait for LINK_STATUS
// lanes up and link-init done at both ends, and the link-init handshakes each end sent, decoded
// from the control flits entering its channel (c2c_lane_if ck_*: KIND, ACK, the credit counts,
// SEEN and EPOCH of the flit format). A handshake of an end starts at its first CK_INIT, at a
// CK_INIT with SEEN 0 after one with SEEN 1 (SEEN clears only at a link reset: a new link of
// that end), and at a CK_INIT whose EPOCH differs from the one before.
class c2c_test_lr_base extends c2c_test_reg_base;
  localparam logic [15:0] R_CONTROL = 16'h0020;
  localparam logic [15:0] R_LINK_STATUS = 16'h0400;
  localparam longint unsigned STATUS_MAX = 200_000;  // lane cycles to LINK_STATUS up and done

  function new(c2c_env env, string name);
    super.new(env, name);
  endfunction

  // The control-flit record of both channels on (after the first lane cycle: the lane
  // interfaces set their knobs at time 0).
  function void ck_on();
    for (int d = 0; d < 2; d++) env.lane[d].ck_log_on = 1'b1;
  endfunction

  // CONTROL.LINK_DISABLE of end e set, cycles lane cycles later cleared.
  task automatic disable_pulse(int e, longint unsigned cycles);
    env.regs[e].check_wr(R_CONTROL, 32'h1);
    env.lane_cycles(cycles);
    env.regs[e].check_wr(R_CONTROL, 32'h0);
  endtask

  // Both ends' LINK_DISABLE set together, both lanes down, then cleared together: a fresh
  // handshake at both ends with nothing of the old link in flight.
  task automatic disable_both();
    longint unsigned t;
    fork
      env.regs[0].check_wr(R_CONTROL, 32'h1);
      env.regs[1].check_wr(R_CONTROL, 32'h1);
    join
    t = 0;
    while (env.probe[0].lanes_up || env.probe[1].lanes_up) begin
      env.lane_cycles(1);
      t++;
      if (t > 2000) $fatal(1, "%s: lanes still up %0d cycles after LINK_DISABLE", name, t);
    end
    env.lane_cycles(100);
    fork
      env.regs[0].check_wr(R_CONTROL, 32'h0);
      env.regs[1].check_wr(R_CONTROL, 32'h0);
    join
    env.wait_link_up(STATUS_MAX, t);
  endtask

  // Block reset of end A alone, held for cycles lane cycles, with its PHY's transmit ready low
  // during it (as the environment's reset of both ends does it for one end). Nothing may be in
  // flight: the monitors forget what they hold.
  task automatic block_reset_a(longint unsigned cycles);
    for (int d = 0; d < 2; d++) env.mon[d].abort();
    #(c2c_env::RST_SKEW_PS);
    env.ctrl.rst_n_a = 1'b0;
    env.lane[0].tx_ready = 1'b0;
    env.lane_cycles(c2c_env::RST_REACH_CYCLES);
    env.drv[0].abort();
    env.lane_cycles(cycles);
    env.regs[0].reset();
    #(c2c_env::RST_SKEW_PS);
    env.ctrl.rst_n_a = 1'b1;
    for (int d = 0; d < 2; d++) env.mon[d].resume();
    env.lane_cycles(16);
    env.lane[0].tx_ready = 1'b1;
  endtask

  // Polls LINK_STATUS of both ends until both read [4] lanes up and [5] link-init done in one
  // round of reads; took: lane cycles from the call.
  task automatic wait_status_done(output longint unsigned took);
    longint unsigned t0;
    t0 = env.probe[0].lane_cycles;
    forever begin
      logic [31:0] v[2];
      for (int e = 0; e < 2; e++) env.regs[e].check_rd(R_LINK_STATUS, v[e]);
      if (v[0][4] && v[0][5] && v[1][4] && v[1][5]) break;
      if (env.probe[0].lane_cycles - t0 > STATUS_MAX) begin
        $fatal(1, "%s: LINK_STATUS 0x%08h and 0x%08h %0d lane cycles on: %s", name, v[0], v[1],
               STATUS_MAX, "not both lanes up and link-init done");
      end
    end
    took = env.probe[0].lane_cycles - t0;
  endtask

  // The handshakes of the end that sends into channel d: the index of each one's first CK_INIT
  // in the record, its EPOCH, and whether SEEN told it from the one before (SEEN 0 after SEEN 1:
  // SEEN clears only at a link reset) rather than its EPOCH alone.
  function void handshakes(int unsigned d, output int first[$], output int unsigned epoch[$],
                           output bit by_seen[$]);
    int last;
    first.delete();
    epoch.delete();
    by_seen.delete();
    last = -1;
    foreach (env.lane[d].ck_kind[i]) begin
      bit s0;
      if (env.lane[d].ck_kind[i] != gys_pkg::CK_INIT) continue;
      s0 = (last >= 0) && !env.lane[d].ck_seen[i] && env.lane[d].ck_seen[last];
      if ((last < 0) || s0 || (env.lane[d].ck_epoch[i] != env.lane[d].ck_epoch[last])) begin
        first.push_back(i);
        epoch.push_back(env.lane[d].ck_epoch[i]);
        by_seen.push_back(s0);
      end
      last = i;
    end
  endfunction

  // The EPOCH of every handshake of each end, printed; "" when each differs from the one
  // before it and each end had at least min_hs handshakes, else what failed.
  function string epoch_verdict(int unsigned min_hs);
    string bad;
    bad = "";
    for (int d = 0; d < 2; d++) begin
      int first[$];
      int unsigned epoch[$];
      bit by_seen[$];
      string l;
      handshakes(d, first, epoch, by_seen);
      l = "";
      foreach (epoch[k]) l = {l, $sformatf(" %0d", epoch[k])};
      $display("MEASURED %s end%0d_handshakes %0d epochs%s", name, d, epoch.size(), l);
      if (epoch.size() < min_hs) begin
        bad = {
          bad,
          $sformatf(" end %0d sent %0d handshakes, at least %0d expected;", d, epoch.size(), min_hs)
        };
      end
      for (int k = 1; k < epoch.size(); k++) begin
        if (by_seen[k] && (epoch[k] == epoch[k-1])) begin
          bad = {
            bad,
            $sformatf(
                " end %0d: EPOCH %0d in handshakes %0d and %0d (%s);",
                d,
                epoch[k],
                k - 1,
                k,
                "a link reset between them"
            )
          };
        end
      end
    end
    return bad;
  endfunction
endclass
