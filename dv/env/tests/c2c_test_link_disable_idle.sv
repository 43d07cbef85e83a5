// c2c_test_link_disable_idle: a link reset of one end on an idle link, swept over N_DELAYS
// delays. Each round starts from a fresh link on which both ends still send CK_INIT with SEEN 1
// in place of null flits (after the bring-up, or a LINK_DISABLE pulse of both ends together);
// then end A writes CONTROL.LINK_DISABLE = 1 and, a delay of 100 to 700 lane cycles later, 0
// (block_reset_idle: end A's block reset held for that delay instead). Once both ends read
// LINK_STATUS [4] lanes up and [5] link-init done, each end sends four messages. Checked
// (Protocol page, link-init handshake): every message is delivered, and after both ends reported
// done no CK_INIT with SEEN 0 enters either channel and neither end's lanes or link-init drop
// (no further link reset), within the delivery and LINGER lane cycles after it.
class c2c_test_link_disable_idle extends c2c_test_lr_base;
  localparam int unsigned N_DELAYS = 6;
  localparam int unsigned DELAY_MIN = 100;
  localparam int unsigned DELAY_STEP = 116;  // the last delay below DELAY_MIN + 6 * DELAY_STEP
  localparam int unsigned MSGS = 4;
  localparam longint unsigned IDLE_SETTLE = 300;
  localparam longint unsigned DELIVER_MAX = 4000;
  localparam longint unsigned LINGER = 600;
  bit block;
  bit watching;
  longint unsigned drops;

  static function string variant_name(bit block);
    if (block) return "block_reset_idle";
    return "link_disable_idle";
  endfunction

  function new(c2c_env env, bit block = 0);
    super.new(env, variant_name(block));
    this.block = block;
  endfunction

  // Lane cycles in which either end's lanes or link-init are down, while watching.
  task automatic watch_up();
    drops = 0;
    while (watching) begin
      env.lane_cycles(1);
      if (!env.link_up()) drops++;
    end
  endtask

  // CK_INIT flits with SEEN 0 that entered channel d from lane cycle c on.
  function int unsigned seen0_after(int unsigned d, longint unsigned c);
    int unsigned n;
    n = 0;
    foreach (env.lane[d].ck_kind[i]) begin
      if ((env.lane[d].ck_cycle[i] >= c) && (env.lane[d].ck_kind[i] == gys_pkg::CK_INIT) &&
          !env.lane[d].ck_seen[i])
        n++;
    end
    return n;
  endfunction

  // Messages queued at the drivers or not yet delivered, both directions.
  function longint unsigned in_flight();
    return env.drv[0].backlog() + env.drv[1].backlog() + env.model.outstanding(0) +
        env.model.outstanding(1);
  endfunction

  task automatic round(int unsigned r, int unsigned delay);
    longint unsigned took;
    longint unsigned c_done[2];
    longint unsigned t;
    int unsigned hs[2];
    longint unsigned left;
    string cause;
    cause = "A's LINK_DISABLE";
    if (block) cause = "A's block reset";
    if (r != 0) begin
      env.model.link_reset();
      disable_both();
    end
    env.lane_cycles(IDLE_SETTLE);
    env.model.link_reset();
    if (block) block_reset_a(delay);
    else disable_pulse(0, delay);
    wait_status_done(took);
    for (int d = 0; d < 2; d++) c_done[d] = env.lane[d].cycle;
    watching = 1;
    fork
      watch_up();
    join_none
    for (int d = 0; d < 2; d++) env.send_random(d, MSGS, 1, 5, '1, 0);
    t = 0;
    while ((t < DELIVER_MAX) && (in_flight() != 0)) begin
      env.lane_cycles(1);
      t++;
    end
    env.lane_cycles(LINGER);
    watching = 0;
    env.lane_cycles(1);
    left = in_flight();
    for (int d = 0; d < 2; d++) hs[d] = seen0_after(d, c_done[d]);
    $display("MEASURED %s round %0d delay %0d done_after %0d %s", name, r, delay, took,
             $sformatf("seen0_after_done %0d %0d down_cycles %0d undelivered %0d", hs[0], hs[1],
                       drops, left));
    if ((hs[0] != 0) || (hs[1] != 0) || (drops != 0)) begin
      $fatal(
          1, "%s: round %0d (%s %0d lane cycles): after both ends read LINK_STATUS %s %s", name, r,
          cause, delay, "lanes up and link-init done,",
          $sformatf(
              "CK_INIT SEEN 0 from A %0d and from B %0d times, link down %0d lane cycles (%0d %s)",
              hs[0], hs[1], drops, left, "of the messages sent then never delivered"));
    end
    if (left != 0) begin
      $fatal(1, "%s: round %0d: %0d of the %0d messages sent after link-init done never %s", name,
             r, left, 2 * MSGS, "delivered");
    end
  endtask

  virtual task body();
    env.lane_cycles(1);
    ck_on();
    bring_up(1);
    // Flits cut by the link resets: what the receivers make of them is not predicted
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    for (int r = 0; r < int'(N_DELAYS); r++) round(r, DELAY_MIN + DELAY_STEP * r + env.pick(16));
    void'(epoch_verdict(0));
    report_regs();
  endtask
endclass
