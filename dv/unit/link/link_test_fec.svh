// link_test_fec: gys_rx_check in FEC mode (FEC page, "Receive in FEC mode" and "Stream and
// verdicts"), run by +test=fec after the link init. Between each channel and its receiving end
// a decoder stand-in (link_fec_dec) gives every copy a verdict by the page's stream rules; the
// reference model sees what a decoder delivers (drop copies not at all, uncorrectable copies as
// CRC failures) and the end-of-phase count checks compare every receive count with it. The mode
// changes only in a link reset of both ends with the lanes down, as at the top level.
// * directed: A to B, light load. Three data flits are not good on their first sending, each
//   sent first as a drop copy: two then corrected (one drop copy as sent, CRC-good, one with a
//   wrong bit), one then uncorrectable (both its copies CRC-good); one body of A uses all 15
//   slots. Expected at B: one CRC
//   failure, one error episode with one NACK, one replay at A, no duplicate, no timer expiry,
//   one bad slot code (the TYPE 15 flit, sequenced, its slots dropped).
// * random: both ways, random results (drop copies with or without a wrong bit, corrected and
//   uncorrectable copies in both modes of the decoder), TYPE 15 bodies both ways; every count
//   against the model, and each kind of verdict seen.
// * noise: the mode off with random values on the verdict inputs, TYPE 15 bodies: the verdicts
//   are ignored (every flit accepted once) and TYPE 15 is legal (no bad slot code).
// * lanes_down (+test=fec_lanes_down, run alone): A to B under load, retrains the bench starts
//   so that the lanes go down in the cycle in which a data flit's last row reaches B's receive
//   check (the row is dropped there, its verdict still comes one cycle later) or in the cycle
//   after it (the verdict comes with the lanes down): no assertion of the receive check, no
//   flit delivered from a copy whose last row came with the lanes down (the model does not
//   see it, so every receive count, the accepted flits and the scoreboard check that), and
//   every body delivered once after the replays.
class link_test_fec;

  link_env env;
  link_test t;
  bit socket;

  function new(link_env env_i, link_test t_i);
    env = env_i;
    t = t_i;
    socket = (env.g.rows == 4);
  endfunction

  function void expect_eq(string what, int unsigned got, int unsigned exp);
    if (got != exp) link_log::fail($sformatf("%s: %0d, expected %0d", what, got, exp));
  endfunction

  function void expect_ge(string what, int unsigned got, int unsigned lo);
    if (got < lo) link_log::fail($sformatf("%s: %0d, expected at least %0d", what, got, lo));
  endfunction

  // Mode change: both ends in a link reset with the lanes down, then the link init again.
  task automatic set_mode(bit on, bit noise);
    env.link_reset(2'b11, 1'b1, 40);
    for (int d = 0; d < 2; d++) begin
      env.fec[d].en = on;
      env.fec[d].noise = noise;
      env.fec[d].flush();
      env.fec[d].rules.delete();
      env.fec[d].p_bad = 0;
      env.m[d].fec = on;
      env.gen[d].max_slots = on ? 14 : 15;
    end
    t.wait_cycles(2);
    t.wait_init();
  endtask

  // Decoder counts at the start of a phase
  int unsigned d0[2][8];

  function void snap();
    for (int d = 0; d < 2; d++) begin
      d0[d][0] = env.fec[d].n_drop;
      d0[d][1] = env.fec[d].n_drop_crc_ok;
      d0[d][2] = env.fec[d].n_unc;
      d0[d][3] = env.fec[d].n_unc_crc_ok;
      d0[d][4] = env.fec[d].n_corr;
      d0[d][5] = env.fec[d].n_held;
      d0[d][6] = env.fec[d].n_removed;
      d0[d][7] = env.fec[d].n_good;
    end
  endfunction

  function void report(string ph);
    for (int d = 0; d < 2; d++) begin
      $write("  %s FEC copies: good %0d corrected %0d uncorrectable %0d (%0d CRC-good)",
             d ? "B>A" : "A>B", env.fec[d].n_good - d0[d][7], env.fec[d].n_corr - d0[d][4],
             env.fec[d].n_unc - d0[d][2], env.fec[d].n_unc_crc_ok - d0[d][3]);
      $display(" drop %0d (%0d CRC-good) held %0d removed nulls %0d", env.fec[d].n_drop - d0[d][0],
               env.fec[d].n_drop_crc_ok - d0[d][1], env.fec[d].n_held - d0[d][5],
               env.fec[d].n_removed - d0[d][6]);
    end
  endfunction

  task automatic t_directed();
    int unsigned s0;
    t.begin_phase("fec_directed");
    t.set_delay(8, 8);
    t.set_tuning(1024, 4, 4, 32);
    set_mode(1'b1, 1'b0);
    snap();
    s0 = env.m[0].next_new;
    // Spaced so that the decoder is back in the pass mode at each of them (light load: null
    // idle flits between the data flits, removed in the held mode).
    env.fec[0].add_rule(FK_DATA, seq_add(s0, 6), 1, 1'b0, 1'b0);
    env.fec[0].add_rule(FK_DATA, seq_add(s0, 18), 1, 1'b0, 1'b1);
    env.fec[0].add_rule(FK_DATA, seq_add(s0, 30), 1, 1'b1, 1'b0);
    env.gen[0].budget  = socket ? 120 : 60;
    env.gen[0].p_start = 150;
    env.gen[0].force15 = 1;
    t.end_phase();
    report("fec_directed");
    if (!env.fec[0].rules_done()) link_log::fail("fec_directed: a decoder rule found no flit");
    // Each of the three gives a drop copy first (pass mode); two of them are as sent.
    expect_eq("A>B drop copies", env.fec[0].n_drop - d0[0][0], 3);
    expect_eq("A>B drop copies as sent (CRC-good)", env.fec[0].n_drop_crc_ok - d0[0][1], 2);
    expect_eq("A>B uncorrectable copies", env.fec[0].n_unc - d0[0][2], 1);
    expect_eq("A>B uncorrectable copies CRC-good", env.fec[0].n_unc_crc_ok - d0[0][3], 1);
    expect_eq("B CRC errors (model)", env.m[0].r_crc, 1);
    expect_eq("B CRC error events", env.c[1].crc, 1);
    expect_eq("B duplicates", env.c[1].dup, 0);
    expect_eq("B error episodes (model)", env.m[0].r_episode, 1);
    expect_eq("B NACK requests", env.c[1].nack_req, 1);
    expect_eq("A NACKs received", env.c[0].nack_rcvd, 1);
    expect_eq("A replays", env.c[0].replay, 1);
    expect_eq("A timer expiries", env.c[0].timer, 0);
    expect_eq("B bad slot codes (TYPE 15)", env.c[1].bad_slot, 1);
    expect_eq("B bad slot codes (model)", env.m[0].r_bad_slot, 1);
  endtask

  task automatic t_random();
    t.begin_phase("fec_random");
    t.set_delay(link_log::range(1, 60), link_log::range(1, 60));
    t.set_tuning(1024, 4, link_log::range(1, 16), link_log::range(8, 64));
    set_mode(1'b1, 1'b0);
    snap();
    for (int d = 0; d < 2; d++) begin
      env.fec[d].p_bad = 40;
      env.fec[d].p_unc = 250;
      env.fec[d].p_bad_copy = 500;
      env.fec[d].p_corr = 100;
      env.gen[d].p_start = link_log::range(300, 900);
      env.gen[d].p_bubble = 30;
      env.cr[d].grow_en = 1'b1;
    end
    env.gen[0].budget  = socket ? 600 : 200;
    env.gen[1].budget  = socket ? 300 : 100;
    env.gen[0].force15 = 2;
    env.gen[1].force15 = 1;
    t.end_phase();
    report("fec_random");
    for (int d = 0; d < 2; d++) begin
      string nm;
      nm = d ? "B>A" : "A>B";
      expect_ge({nm, " drop copies"}, env.fec[d].n_drop - d0[d][0], 1);
      expect_ge({nm, " uncorrectable copies"}, env.fec[d].n_unc - d0[d][2], 1);
      expect_ge({nm, " corrected copies"}, env.fec[d].n_corr - d0[d][4], 1);
      expect_ge({nm, " flits sent from the held mode"}, env.fec[d].n_held - d0[d][5], 1);
    end
    expect_eq("B bad slot codes (TYPE 15)", env.c[1].bad_slot, 2);
    expect_eq("A bad slot codes (TYPE 15)", env.c[0].bad_slot, 1);
    expect_ge("B error episodes (model)", env.m[0].r_episode, 1);
    expect_ge("A replays", env.c[0].replay, 1);
    for (int d = 0; d < 2; d++) env.fec[d].p_bad = 0;
  endtask

  task automatic t_noise();
    t.begin_phase("fec_noise");
    t.set_delay(link_log::range(1, 40), link_log::range(1, 40));
    set_mode(1'b0, 1'b1);
    for (int d = 0; d < 2; d++) begin
      env.gen[d].budget  = socket ? 200 : 80;
      env.gen[d].p_start = 500;
      env.gen[d].force15 = 2;
      env.cr[d].grow_en  = 1'b1;
    end
    t.end_phase();
    for (int x = 0; x < 2; x++) begin
      expect_eq("bad slot codes with the mode off", env.c[x].bad_slot, 0);
      expect_eq("NACK requests with the mode off", env.c[x].nack_req, 0);
      expect_eq("replays with the mode off", env.c[x].replay, 0);
    end
    for (int d = 0; d < 2; d++) env.fec[d].noise = 1'b0;
  endtask

  // Waits (after the replays of the last retrain) until B's decoder stand-in holds a data
  // flit's last row that reaches B's receive check two cycles on (its pass-mode row register,
  // loaded in this cycle), then starts a retrain with the lanes going down in that cycle (late
  // 0) or in the one after (late 1).
  task automatic down_at_last_row(int unsigned late);
    longint unsigned t0;
    t0 = env.t;
    forever begin
      @(env.tick_ev);
      if (env.t > t0 + t.phase_limit) link_log::fail("fec_lanes_down: no data flit arrived");
      if (env.rt_state != link_env::RT_IDLE || !env.lanes_up || env.retrain) continue;
      // The replays of the last retrain done first (both directions).
      if (env.t < env.rt_end_t + 300) continue;
      if (env.m[0].in_run || env.m[0].pend_resync || env.m[1].in_run || env.m[1].pend_resync)
        continue;
      if (env.fec[0].held || !env.fec[0].p_v || !env.fec[0].p_last) continue;
      if (link_channel::classify(env.fec[0].in_f) != FK_DATA) continue;
      break;
    end
    env.train_time = 40 + link_log::range(0, 60);
    env.start_retrain(1'b1, int'(late));
    while (env.rt_state != link_env::RT_IDLE) @(env.tick_ev);
  endtask

  task automatic t_lanes_down();
    int unsigned n0;
    int unsigned n_rep;
    t.begin_phase("fec_lanes_down");
    t.set_delay(link_log::range(4, 20), link_log::range(4, 20));
    t.set_tuning(1024, 4, 4, 32);
    set_mode(1'b1, 1'b0);
    snap();
    n0 = env.fec[0].n_last_down;
    n_rep = 3;
    // Traffic until the last retrain, then a few more bodies each way.
    for (int d = 0; d < 2; d++) begin
      env.gen[d].budget  = 1000000;
      env.gen[d].p_start = 700;
      env.cr[d].grow_en  = 1'b1;
    end
    for (int i = 0; i < 2 * n_rep; i++) down_at_last_row(i % 2);
    for (int d = 0; d < 2; d++) env.gen[d].budget = 20;
    t.end_phase();
    env.train_time = 200;
    report("fec_lanes_down");
    expect_eq("retrains", env.n_retrains, 2 * n_rep);
    expect_eq("A>B copies whose last row came with the lanes down", env.fec[0].n_last_down - n0,
              n_rep);
  endtask

  task automatic run_lanes_down();
    t_lanes_down();
    t.set_tuning(1024, 4, 4, 32);
  endtask

  task automatic run();
    t_directed();
    t_random();
    t_noise();
    t.set_tuning(1024, 4, 4, 32);
  endtask

endclass
