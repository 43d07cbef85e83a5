// link_test_init: the link-init handshake after a link reset on an idle link (+test=init_race).
// The link comes up fresh with the channel delays of the case and stays idle, so both ends send
// CK_INIT with SEEN = 1 in place of null idle flits and the channels are full of them; after a
// random idle time one of four resets: one end's link reset with the lanes up, one end's link
// reset with the lanes down for 100 to 700 lane cycles (LINK_DISABLE, a PHY transmit-ready
// drop), one end's block reset (EPOCH back to 0, the lanes of both ends down), both ends' link
// resets at once with the lanes up. Checks, from the protocol page: the far end takes one
// link reset for a reset of one end (it was initialized) and none for both at once; once both
// ends report o_init_done there is no further link reset while each end sends four bodies and
// every one is delivered (scoreboards); the EPOCH of every CK_INIT is its end's count of link
// resets since the block reset, and of the resetting end one more than before the reset (0
// after its block reset); ECHO and SEEN follow their definitions (link_env checks every
// CK_INIT sent). The delays are swept over a range per case, the resetting end alternates.
// +test=init_lost_seen1 (run_lost_seen1): every CK_INIT with SEEN = 1 from A fails its CRC on
// the way to B, so A is initialized and B is not, B having sent SEEN = 1; then a retrain of
// both ends, the channel clean from the lanes going down on. B sends CK_RESYNC first and then
// CK_INIT (it is not initialized), which must not end A's CK_INIT in place of null flits
// (protocol page): both ends initialized within the bench's bound after the lanes come up,
// then bodies both ways, each delivered once and in order, one retrain, no link reset.
class link_test_init;

  typedef enum int {
    K_ONE_UP,
    K_ONE_DOWN,
    K_BLOCK,
    K_BOTH
  } kind_e;

  link_env env;
  link_test t;
  int unsigned n_cases;
  int unsigned n_far;  // far-end resets before both ends were initialized again

  function new(link_env env_i, link_test t_i);
    env = env_i;
    t   = t_i;
  endfunction

  function string kind_name(kind_e k);
    case (k)
      K_ONE_UP: return "one end, lanes up";
      K_ONE_DOWN: return "one end, lanes down";
      K_BLOCK: return "block reset of one end";
      default: return "both ends at once";
    endcase
  endfunction

  function bit both_init();
    for (int x = 0; x < 2; x++) begin
      if (env.init_t[x] == env.NEVER || env.rst_cnt[x] != 0 || !env.in[x].rst_n) return 1'b0;
    end
    return env.lanes_up;
  endfunction

  task automatic one_case(kind_e k, int unsigned r, int unsigned d0, int unsigned d1);
    int unsigned     ep0     [2];
    int unsigned     far0;
    int unsigned     resets0;
    int unsigned     down;
    int unsigned     exp_far;
    longint unsigned t0;
    t.begin_phase($sformatf("init_race_%0d", n_cases));
    // Fresh link: the channels are empty after the lanes went down, so the delays may change.
    env.link_reset(2'b11, 1'b1, 40);
    t.set_delay(d0, d1);
    t.wait_cycles(2);
    t.wait_init();
    // Idle: CK_INIT with SEEN = 1 both ways, in flight on both channels.
    t.wait_cycles(d0 + d1 + link_log::range(0, 4 * env.g.rows + 60));
    if (env.kinds[1-r][FK_INIT] == 0) link_log::fail("no CK_INIT in flight before the reset");
    for (int x = 0; x < 2; x++) ep0[x] = env.ep_exp[x];
    down = link_log::range(100, 700);
    link_log::note($sformatf("%s (end %0d), delays %0d %0d, down %0d", kind_name(k), r, d0, d1, down
                   ));
    case (k)
      K_ONE_UP: env.link_reset(2'(1 << r), 1'b0, 0);
      K_ONE_DOWN: env.link_reset(2'(1 << r), 1'b1, down);
      K_BLOCK: env.block_reset(2'(1 << r), down);
      default: env.link_reset(2'b11, 1'b0, 0);
    endcase
    exp_far = (k == K_BOTH) ? 0 : 1;
    // The resetting end's EPOCH: one more, or 0 after its block reset.
    if (env.ep_exp[r] != ((k == K_BLOCK) ? 0 : (ep0[r] + 1) % 256))
      link_log::fail($sformatf(
                     "end %0d: EPOCH %0d after the reset, was %0d", r, env.ep_exp[r], ep0[r]));
    // Both ends initialized again.
    t0 = env.t;
    t.wait_cycles(2);
    while (!both_init()) begin
      @(env.tick_ev);
      if (env.t > t0 + 2 * env.init_bound + down)
        link_log::fail("the ends were not both initialized after the reset");
    end
    far0    = env.c[0].far_reset + env.c[1].far_reset;
    resets0 = env.n_link_resets;
    n_far += far0;
    if (far0 != exp_far)
      link_log::fail(
          $sformatf(
          "%0d far-end resets before both ends were initialized, expected %0d", far0, exp_far));
    // The CK_INIT flits sent since carry the EPOCH of the new link (checked flit by flit);
    // the resetting end sent at least one.
    if (env.epoch[r] != env.ep_exp[r])
      link_log::fail($sformatf(
                     "end %0d: last CK_INIT EPOCH %0d, expected %0d", r, env.epoch[r], env.ep_exp[r]
                     ));
    // Traffic once both report the link up: four bodies each way, all delivered, and no
    // link reset from here on.
    for (int x = 0; x < 2; x++) begin
      env.gen[x].budget  = 4;
      env.gen[x].p_start = 500;
    end
    t.end_phase();
    if (env.n_link_resets != resets0 || env.c[0].far_reset + env.c[1].far_reset != far0)
      link_log::fail($sformatf(
                     "%0d link resets after both ends were initialized", env.n_link_resets - resets0
                     ));
    for (int x = 0; x < 2; x++)
      if (env.sb[x].n_accepted != env.sb[x].n_new || env.sb[x].n_new < 4)
        link_log::fail(
            $sformatf(
            "end %0d: %0d new flits sent, %0d accepted", x, env.sb[x].n_new, env.sb[x].n_accepted));
    n_cases++;
  endtask

  task automatic run();
    int unsigned delays[$];
    n_cases = 0;
    n_far   = 0;
    // Short and long channels, and one drawn per run.
    delays  = '{1, 6, 17, 40, 80};
    delays.push_back(link_log::range(2, 79));
    for (int k = 0; k < 4; k++) begin
      foreach (delays[i]) begin
        int unsigned d1;
        d1 = (i % 2 == 0) ? delays[i] : delays[delays.size()-1-i];
        one_case(kind_e'(k), (i + k) % 2, delays[i], d1);
      end
    end
    link_log::measured("init_race_cases", n_cases, "resets", $sformatf(
                       "no link reset once both initialized; %0d far-end resets, %0d expected",
                       n_far,
                       3 * delays.size()
                       ));
  endtask

  task automatic run_lost_seen1();
    int unsigned     d0;
    int unsigned     d1;
    int unsigned     n_bodies;
    int unsigned     resets0;
    longint unsigned t0;
    longint unsigned t_up;
    t.begin_phase("init_lost_seen1");
    d0 = link_log::range(4, 40);
    d1 = link_log::range(4, 40);
    link_log::note($sformatf("delays %0d %0d", d0, d1));
    // Fresh link; from A's first CK_INIT with SEEN = 1 on, none reaches B whole.
    env.link_reset(2'b11, 1'b1, 40);
    t.set_delay(d0, d1);
    env.ch[0].corrupt_seen1 = 1'b1;
    resets0 = env.n_link_resets;
    t0 = env.t;
    t.wait_cycles(2);
    while (env.init_t[0] == env.NEVER) begin
      @(env.tick_ev);
      if (env.t > t0 + 40 + env.init_bound) link_log::fail("A was not initialized");
    end
    // B is kept from its handshake here: its bound runs from the lanes up after the retrain.
    env.init_wait[1] = 1'b0;
    // A little longer: A sends more CK_INIT with SEEN = 1, all lost.
    t.wait_cycles(d0 + d1 + 8 * env.g.rows);
    if (env.init_t[1] != env.NEVER)
      link_log::fail("B initialized, every CK_INIT with SEEN = 1 from A lost");
    if (env.sent1_t[1] == env.NEVER) link_log::fail("B sent no CK_INIT with SEEN = 1");
    if (env.ch[0].n_seen1_corrupt < 2)
      link_log::fail(
          $sformatf(
          "%0d CK_INIT with SEEN = 1 from A lost, expected 2 or more", env.ch[0].n_seen1_corrupt));
    // Retrain of both ends; A's CK_INIT flits stay lost until the lanes go down.
    env.start_retrain(1'b1);
    while (env.rt_state != link_env::RT_DOWN) @(env.tick_ev);
    env.ch[0].corrupt_seen1 = 1'b0;
    link_log::note($sformatf("%0d CK_INIT with SEEN = 1 from A lost", env.ch[0].n_seen1_corrupt));
    while (env.rt_state != link_env::RT_IDLE) @(env.tick_ev);
    t_up = env.t;
    while (env.init_t[1] == env.NEVER) begin
      @(env.tick_ev);
      if (env.t > t_up + env.init_bound)
        link_log::fail($sformatf(
                       "B not initialized %0d cycles after the retrain (A initialized: %0d)",
                       env.init_bound,
                       env.init_t[0] != env.NEVER
                       ));
    end
    link_log::measured("init_lost_seen1_cycles", env.init_t[1] - t_up, "lane_cycles", $sformatf(
                       "<= %0d from lanes up after the retrain", env.init_bound));
    // Bodies both ways, each delivered once and in order (scoreboards, counts at the end).
    n_bodies = (env.g.rows == 4) ? 20 : 8;
    for (int x = 0; x < 2; x++) begin
      env.gen[x].budget  = n_bodies;
      env.gen[x].p_start = 500;
    end
    t.end_phase();
    if (env.n_link_resets != resets0 || env.c[0].far_reset + env.c[1].far_reset != 0)
      link_log::fail($sformatf(
                     "%0d link resets, %0d far-end resets",
                     env.n_link_resets - resets0,
                     env.c[0].far_reset + env.c[1].far_reset
                     ));
    if (env.n_retrains != 1) link_log::fail($sformatf("%0d retrains, expected 1", env.n_retrains));
    for (int x = 0; x < 2; x++) begin
      if (env.kinds[x][FK_RESYNC] != 1)
        link_log::fail($sformatf(
                       "end %0d: %0d CK_RESYNC sent, expected 1", x, env.kinds[x][FK_RESYNC]));
      if (env.sb[x].n_accepted != env.sb[x].n_new || env.sb[x].n_new < n_bodies)
        link_log::fail(
            $sformatf(
            "end %0d: %0d new flits sent, %0d accepted", x, env.sb[x].n_new, env.sb[x].n_accepted));
    end
  endtask

endclass
