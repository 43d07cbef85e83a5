// link_test_inj: the error-injection hooks of gys_replay (Unit interfaces, gys_replay, error
// injection), each in its own phase after a fresh link, A sending at full load. The bench
// tells its checks which flit the injection alters; the reference model then predicts the far
// end's reaction from the flits on the channel, as for a fault of the channel itself.
// * crc: the next data flit of A goes out with CRC bit 0 inverted: one CRC error and one
//   error episode at B, one NACK, one replay at A, no timer expiry.
// * seq: the next new data flit of A carries SEQ + 1 (CRC over that header): sequence gaps
//   at B (the altered flit and those behind it, as the model counts them), one episode, one
//   NACK, one replay at A (with the right SEQ: the replay buffer kept it), no timer expiry.
// * nack_drop: B's next NACK is suppressed, then a data flit is corrupted on the channel: one
//   episode and one NACK request at B, no NACK flit, A's replay timer expires once and its
//   replay (one) recovers.
// * ack_drop: B sends no data; its next standalone ACK flit after the request is suppressed:
//   the following one covers it (the ACK advances by at least two coalescing counts in one
//   step), no timer expiry, no replay, no NACK.
// Each injection gives exactly one done event, and a request while armed merges (two requests
// in a row give one injection).
class link_test_inj;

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

  task automatic start(string name, int unsigned timer, int unsigned b_budget,
                       int unsigned coal_timer = 32);
    t.begin_phase(name);
    t.set_delay(8, 8);
    t.set_tuning(timer, 4, 4, coal_timer);
    t.fresh_link();
    env.gen[0].full_load = 1'b1;
    env.gen[0].budget = socket ? 200 : 60;
    env.gen[1].budget = b_budget;
    while (env.m[0].s_new < 20) @(env.tick_ev);
  endtask

  // Two requests in consecutive cycles: merged into one injection.
  task automatic request(int x, int unsigned k);
    for (int i = 0; i < 2; i++) begin
      case (k)
        0: env.in[x].inj_crc = 1'b1;
        1: env.in[x].inj_seq = 1'b1;
        2: env.in[x].inj_ack_drop = 1'b1;
        default: env.in[x].inj_nack_drop = 1'b1;
      endcase
      @(env.tick_ev);
    end
  endtask

  task automatic t_crc();
    start("inj_crc", 1024, 0);
    env.inj_crc_pend[0] = 1;
    request(0, 0);
    t.end_phase();
    expect_eq("A flits sent with the injected CRC error", env.inj_crc_seen[0], 1);
    expect_eq("A o_evt_inj_crc", env.c[0].inj_crc, 1);
    expect_eq("B CRC errors (model)", env.m[0].r_crc, 1);
    expect_eq("B error episodes (model)", env.m[0].r_episode, 1);
    expect_eq("B NACK requests", env.c[1].nack_req, 1);
    expect_eq("A NACKs received", env.c[0].nack_rcvd, 1);
    expect_eq("A replays", env.c[0].replay, 1);
    expect_eq("A timer expiries", env.c[0].timer, 0);
  endtask

  task automatic t_seq();
    start("inj_seq", 1024, 0);
    env.inj_seq_pend[0] = 1;
    request(0, 1);
    t.end_phase();
    expect_eq("A flits sent with the injected SEQ", env.inj_seq_seen[0], 1);
    expect_eq("A o_evt_inj_seq", env.c[0].inj_seq, 1);
    // Every flit behind the altered one arrives out of order until the replay: the model
    // counts those gaps and the design's count must equal it (end-of-phase count check).
    if (env.m[0].r_gap == 0) link_log::fail("no sequence gap at B (model)");
    expect_eq("B CRC errors (model)", env.m[0].r_crc, 0);
    expect_eq("B error episodes (model)", env.m[0].r_episode, 1);
    expect_eq("B NACK requests", env.c[1].nack_req, 1);
    expect_eq("A NACKs received", env.c[0].nack_rcvd, 1);
    expect_eq("A replays", env.c[0].replay, 1);
    expect_eq("A timer expiries", env.c[0].timer, 0);
  endtask

  task automatic t_nack_drop();
    start("inj_nack_drop", 400, 0);
    request(1, 3);
    env.ch[0].add_rule(link_channel::FATE_CORRUPT, FK_DATA, seq_add(env.m[0].next_new, 5), 1);
    t.end_phase();
    expect_eq("B o_evt_inj_nack_drop", env.c[1].inj_nack_drop, 1);
    expect_eq("B error episodes (model)", env.m[0].r_episode, 1);
    expect_eq("B NACK requests", env.c[1].nack_req, 1);
    expect_eq("B NACK flits sent", env.kinds[1][FK_NACK], 0);
    expect_eq("A NACKs received", env.c[0].nack_rcvd, 0);
    expect_eq("A timer expiries", env.c[0].timer, 1);
    expect_eq("A replays", env.c[0].replay, 1);
    expect_eq("A replays started by the timer (model)", env.m[0].s_runs_timer, 1);
  endtask

  task automatic t_ack_drop();
    int unsigned n0;
    int unsigned step_max;
    // ACKs by count only (the coalescing timer far above the time of four flits), so that
    // each standalone ACK advances by the coalescing count and the one after the dropped flit
    // by twice that.
    start("inj_ack_drop", 4000, 0, 1000);
    n0 = env.ack_flits[1].size();
    request(1, 2);
    t.end_phase();
    expect_eq("B o_evt_inj_ack_drop", env.c[1].inj_ack_drop, 1);
    expect_eq("A timer expiries", env.c[0].timer, 0);
    expect_eq("A replays", env.c[0].replay, 0);
    expect_eq("B NACK requests", env.c[1].nack_req, 0);
    step_max = 0;
    for (int i = (n0 > 0) ? n0 : 1; i < env.ack_flits[1].size(); i++) begin
      int unsigned d;
      d = (env.ack_flits[1][i] - env.ack_flits[1][i-1]) % SEQ_MOD;
      if (d > step_max) step_max = d;
    end
    link_log::measured("ack_drop_largest_ack_step", step_max, "flits", $sformatf(
                       ">= %0d, two coalescing counts", 2 * env.ack_coal_count));
    if (step_max < 2 * env.ack_coal_count)
      link_log::fail($sformatf("no ACK step of two coalescing counts (largest %0d)", step_max));
  endtask

  task automatic run();
    t_crc();
    t_seq();
    t_nack_drop();
    t_ack_drop();
    t.set_tuning(1024, 4, 4, 32);
  endtask

endclass
