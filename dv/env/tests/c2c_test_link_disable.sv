// c2c_test_link_disable: a link reset under traffic. Both ways on every VC, messages of 1 to 5
// slots; end A writes CONTROL.LINK_DISABLE = 1 and DOWN_CYCLES lane cycles later 0, which takes
// A and then B (seeing A's handshake) through a link reset; the traffic goes on. A link reset
// loses the flits in the packer, the FIFOs and the replay buffer (Protocol page, Link
// initialization), so a message accepted before the relink may be lost whole, or ended by the
// receiving end; every delivered message must be exactly one message sent on its VC, whole and
// in order (two messages delivered as one fail), none twice, and every message accepted after
// the relink arrives (the model's lossy mode). Sent, delivered and lost counts are reported.
// Credit: at the first quiet point after the relink the slots each sender consumed in the new
// link (the far end's grant less the sender's available credit) lie between the slots of the
// messages accepted since the relink and those of the messages not delivered before the
// disable; from there the balance of the base test holds exactly. EPOCH: each end's handshakes
// (the first after the block reset, the one after each link reset of that end) carry EPOCHs
// that differ from the one before; the figures are printed once both ends are initialized again
// and checked at the end, after the traffic.
class c2c_test_link_disable extends c2c_test_lr_base;
  localparam longint unsigned WARM = 1500;
  localparam longint unsigned DOWN_CYCLES = 1500;
  localparam longint unsigned SETTLE = 500;
  localparam longint unsigned AFTER = 2000;
  localparam int unsigned MORE_MSGS = 40;
  localparam longint unsigned DRAIN_MAX = 30_000;  // a lost message of the new link: fails

  function new(c2c_env env);
    super.new(env, "link_disable");
  endfunction

  // Slots consumed in the new link per direction and VC, against the bounds; the model's
  // credit reference moves to the new link.
  function void check_new_credit(longint unsigned at_relink[2][gys_cfg_pkg::MAX_VCS],
                                 longint unsigned done_at_dis[2][gys_cfg_pkg::MAX_VCS]);
    for (int d = 0; d < 2; d++) begin
      for (int v = 0; v < int'(env.num_vcs); v++) begin
        logic [gys_pkg::CREDIT_W-1:0] c;
        longint unsigned lo, hi;
        c  = env.probe[1-d].grant_cum[v] - env.probe[d].credit_avail[v];
        lo = env.model.sent_slots[d][v] - at_relink[d][v];
        hi = env.model.sent_slots[d][v] - done_at_dis[d][v];
        $display("%s: dir %0d vc %0d: %0d slots consumed in the new link (grant %0d, %s %0d), %s",
                 name, d, v, c, env.probe[1-d].grant_cum[v], "available",
                 env.probe[d].credit_avail[v], $sformatf("bounds %0d to %0d", lo, hi));
        if ((longint'(c) < lo) || (longint'(c) > hi)) begin
          $fatal(1, "%s: dir %0d vc %0d: credit balance after the relink: %0d slots %s %0d to %0d",
                 name, d, v, c, "consumed in the new link, the traffic allows", lo, hi);
        end
        env.model.slots_at_link_reset[d][v] = env.model.sent_slots[d][v] - c;
      end
    end
  endfunction

  virtual task body();
    longint unsigned at_relink[2][gys_cfg_pkg::MAX_VCS];
    longint unsigned done_at_dis[2][gys_cfg_pkg::MAX_VCS];
    longint unsigned t;
    string epochs;
    env.lane_cycles(1);
    ck_on();
    bring_up(1);
    // What the receivers make of the flits cut at the disable is not predicted
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    fork
      env.keep_fed(4, 1, 5, '1, 5);
    join_none
    env.lane_cycles(WARM);
    env.model.lossy = 1;
    env.model.loss_until = $realtime + 1.0e12;  // until the relink below
    for (int d = 0; d < 2; d++) begin
      for (int v = 0; v < int'(env.num_vcs); v++)
      done_at_dis[d][v] = env.model.delivered_slots[d][v];
    end
    disable_pulse(0, DOWN_CYCLES);
    env.wait_link_up(200_000, t);
    // Both ends initialized: both handshakes of the new link have begun
    epochs = epoch_verdict(2);
    env.lane_cycles(SETTLE);
    env.wait_link_up(200_000, t);
    env.model.loss_until = $realtime;
    for (int d = 0; d < 2; d++) begin
      for (int v = 0; v < int'(env.num_vcs); v++) at_relink[d][v] = env.model.sent_slots[d][v];
    end
    env.lane_cycles(AFTER);
    env.stop_feeding();
    env.wait_drained(DRAIN_MAX);
    env.lane_cycles(c2c_env::QUIET_CYCLES);
    check_new_credit(at_relink, done_at_dis);
    for (int d = 0; d < 2; d++) env.send_random(d, MORE_MSGS, 1, 5, '1, 5);
    env.wait_drained(DRAIN_MAX);
    for (int d = 0; d < 2; d++) begin
      longint unsigned n_lost, n_abort, n_poison, n_sent;
      n_sent = 0;
      for (int v = 0; v < int'(env.num_vcs); v++) n_sent += env.model.sent_msgs[d][v];
      env.model.loss_counts(d, n_lost, n_abort, n_poison);
      $display("MEASURED %s dir%0d_messages sent %0d delivered %0d lost %0d %s", name, d, n_sent,
               env.model.total_delivered(d), n_lost,
               $sformatf("(abort-ended %0d) poison-ended %0d", n_abort, n_poison));
    end
    if (epochs != "") $fatal(1, "%s: EPOCH of the link-init handshakes:%s", name, epochs);
    report_regs();
  endtask
endclass
