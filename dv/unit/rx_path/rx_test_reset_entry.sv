// rx_test_reset_entry: link resets that land while an entry is in the receive buffer's router, with
// every VC held to an entitlement that the bench knows. The reserves fill the usable pages (credit
// unit page: USABLE = NUM_PAGES - 2 * min(SPR, NUM_VCS) - 2 * NUM_VCS), so the pool lends nothing
// and each VC's entitlement E is its reserve; the cap (1023) never limits. The rule of the unit
// page, ceil(c / SPR) + 1 <= E for the VC's granted and held slots c, is checked at every cycle by
// rx_credit_check (ent_bound = (E - 1) * SPR), beside the page sum of all VCs within the buffer.
// Each round runs traffic as fast as the buffer takes it, waits for an entry in the input register
// (in a third of the rounds the link reset starts in the cycle of a pipeline stall, sought after a
// release of every egress at once, at SOCKET up to three times), may stop every egress port so that
// no free hides an excess, and applies a link reset of 1 to 3 cycles or of 16 and more; the first
// grants after it are then checked against the slots the buffer still holds. The sender's model of
// the input register predicts which entries are kept and which are dropped (unit page of
// gys_rx_buf, Link reset), so the scoreboard and the counts hold.
class rx_test_reset_entry extends rx_test;
  localparam int unsigned ROUNDS = 120;
  localparam int unsigned HUNT_MAX = 3000;  // cycles to wait for the round's reset condition
  localparam int unsigned STALL_MIN = 5;  // link resets in a stall required at SOCKET
  // Releases of every egress per round to find a stall (SOCKET; at TESTCHIP none comes)
  localparam int unsigned STALL_TRIES = 3;

  function new(rx_env env_);
    super.new(env_);
  endfunction

  virtual task t_other();
    if (name == "reset_entry") t_reset_entry();
    else super.t_other();
  endtask

  task t_reset_entry();
    gys_pkg::credit_cfg_t c;
    int unsigned max_cmt;
    int unsigned usable;
    int unsigned n_short;
    int unsigned n_hunt_miss;
    int unsigned tries;
    max_cmt = (spr < num_vcs) ? spr : num_vcs;
    usable = env.num_pages - 2 * max_cmt - 2 * num_vcs;
    c = gys_pkg::credit_cfg_default(num_vcs, gys_cfg_pkg::RXBUF_BYTES_TAB[cfg_num], 16 * spr);
    for (int unsigned v = 0; v < num_vcs; v++) begin
      c.reserve_pages[v] = 10'(usable / num_vcs + ((v < usable % num_vcs) ? 1 : 0));
      c.cap_slots[v] = 11'd1023;
    end
    env.set_ccfg(c);
    env.block_reset(20);
    for (int unsigned v = 0; v < num_vcs; v++)
      env.cc.ent_bound[v] = (longint'(c.reserve_pages[v]) - 1) * longint'(spr);
    $display("rx_path: reset_entry: %0d usable pages, entitlement %0d slots per VC", usable,
             env.cc.ent_bound[0]);
    n_short = 0;
    n_hunt_miss = 0;
    tries = (cfg_num == gys_cfg_pkg::CFG_SOCKET) ? STALL_TRIES : 1;
    for (int r = 0; r < ROUNDS; r++) begin
      bit want_stall;
      bit stop_all;
      bit found;
      int unsigned len;
      int unsigned n_pre;
      int unsigned n_post;
      random_sender();
      env.snd.pace_line   = 1'b0;
      env.snd.grant_delay = urand(12);
      env.snd.data_delay  = urand(12);
      random_tready(70);
      for (int v = 0; v < NV; v++) env.freeze[v] = 1'b0;
      n_pre  = 150 + urand(400);
      n_post = 60 + urand(200);
      for (int unsigned i = 0; i < n_pre; i++) begin
        env.run(1);
        top_up(6, all_vcs());
      end
      // The reset condition: an entry in the input register, which the router then holds at
      // the reset; in a third of the rounds also a pipeline stall in the reset's first cycle.
      // For a stall every egress is stopped until the VCs hold their entitlements and then
      // released with TREADY high: the fetchers read the banks while entries arrive at one per
      // cycle, so the bank writer falls behind and a VC that fills a page finds its pending
      // queue full. At SOCKET a release that brings no stall is tried again, up to STALL_TRIES
      // times in the round.
      want_stall = (urand(3) == 0);
      found = 1'b0;
      stop_all = (urand(4) != 0);
      len = (urand(4) == 0) ? 16 + urand(8) : 1 + urand(3);
      if (want_stall) begin
        // The environment starts the link reset in the cycle of the stall itself.
        longint n0;
        n0 = env.n_stall_rst;
        env.stall_rst_len = len;
        for (int a = 0; a < tries && env.n_stall_rst == n0; a++) begin
          for (int v = 0; v < NV; v++) env.freeze[v] = 1'b1;
          for (int unsigned i = 0; i < 300 + n_pre / 2; i++) begin
            env.run(1);
            top_up(6, all_vcs());
          end
          for (int v = 0; v < NV; v++) begin
            env.freeze[v] = 1'b0;
            env.tready_pct[v] = 100;
          end
          env.stall_rst_arm = 1'b1;
          for (int i = 0; i < HUNT_MAX && env.n_stall_rst == n0; i++) begin
            env.run(1);
            top_up(6, all_vcs());
          end
          env.stall_rst_arm = 1'b0;
        end
        found = (env.n_stall_rst != n0);
        if (found && len <= 3) n_short++;
        if (found && stop_all) for (int v = 0; v < NV; v++) env.freeze[v] = 1'b1;
        while (!env.link_rst_n) env.run(1);
      end else begin
        for (int i = 0; i < HUNT_MAX; i++) begin
          if (env.snd.in_valid) begin
            found = 1'b1;
            break;
          end
          env.run(1);
          top_up(6, all_vcs());
        end
      end
      if (!found) n_hunt_miss++;
      if (!want_stall) begin
        if (len <= 3) n_short++;
        if (stop_all) for (int v = 0; v < NV; v++) env.freeze[v] = 1'b1;
        env.link_reset(len);
      end
      for (int unsigned i = 0; i < n_post; i++) begin
        env.run(1);
        top_up(6, all_vcs());
      end
    end
    for (int v = 0; v < NV; v++) env.freeze[v] = 1'b0;
    env.drain(200000);
    $display("rx_path: reset_entry: %0d link resets in %0d rounds, %0d with an entry %s",
             env.n_link_resets, ROUNDS, env.snd.n_in_reset, "in the router");
    $display("rx_path: reset_entry: %0d of them in a stall; %0d %s, %0d %s", env.snd.n_in_stall,
             env.snd.n_old_kept, "waited and were taken in the reset", env.snd.n_old_drop,
             "waited through it and were dropped");
    for (int unsigned v = 0; v < num_vcs; v++) begin
      $display("rx_path: reset_entry: VC %0d at its entitlement of %0d slots in %0d cycles", v,
               env.cc.ent_bound[v], env.cc.n_ent_top[v]);
      if (env.cc.n_ent_top[v] == 0)
        env.fail($sformatf("VC %0d never reached its entitlement: the bound was not tested", v));
    end
    if (env.n_link_resets < ROUNDS / 2 || 2 * env.snd.n_in_reset < env.n_link_resets)
      env.fail($sformatf(
               "only %0d of %0d link resets found an entry in the router",
               env.snd.n_in_reset,
               env.n_link_resets
               ));
    if (2 * n_short < env.n_link_resets)
      env.fail($sformatf("only %0d short link resets of %0d", n_short, env.n_link_resets));
    // A stall in the cycle of a link reset needs the bank writer to fall behind, which the four
    // banks allow only with more VCs reading than TESTCHIP has: required at SOCKET.
    if (cfg_num == gys_cfg_pkg::CFG_SOCKET &&
        (env.n_stall_rst < STALL_MIN || env.snd.n_old_drop == 0 || env.snd.n_old_kept == 0))
      env.fail($sformatf(
               "%0d link resets in a stall, %0d old entries taken, %0d dropped: a case not reached",
               env.n_stall_rst,
               env.snd.n_old_kept,
               env.snd.n_old_drop
               ));
    $display("rx_path: reset_entry: %0d rounds found no entry (or no stall) to reset on",
             n_hunt_miss);
  endtask
endclass
