// link_test_flush: retrains while data and control flits are in the transmit pipeline
// (+test=retrain_flush). Both ends send, in turns at full load and at a lighter load, and both
// ends' grants are bumped past the credit-flit threshold before each retrain, so new and
// replayed data flits, ACK and credit flits are decided and on their way to the lanes when it
// starts. Each retrain starts k lane
// cycles after a first row of A on the wire (k over the flit time) and keeps the lanes up for
// a drain of 0 to a flit time + 2 before they go down, so the flush meets the pipeline at every
// depth: flits decided and not yet issued, rows in the send stage and the output FIFO, a flit
// part-way taken. Checks, from the events page: each flit event counts a flit the lanes
// carried (its last row taken by the channel), flit by flit (link_env) and in total per end
// against the channel's count by kind (data, replayed, control, NACK, ACK) and the model's
// replays; a replay start only with a resent flit on the lanes. The run must show flushed
// flits: new data flits that hold a SEQ and never reached the wire, and control flits
// reported to the credit unit (at their start) that never reached it.
class link_test_flush;

  link_env     env;
  link_test    t;
  link_test_rt rt;

  function new(link_env env_i, link_test t_i);
    env = env_i;
    t   = t_i;
    rt  = new(env, t);
  endfunction

  function void expect_eq(string what, int unsigned got, int unsigned exp);
    if (got != exp) link_log::fail($sformatf("%s: %0d, expected %0d", what, got, exp));
  endfunction

  task automatic run();
    int unsigned fl;
    int unsigned n_rt;
    int unsigned lost_data;
    int unsigned lost_ctrl;
    int unsigned reps;
    t.begin_phase("retrain_flush");
    t.set_delay(link_log::range(4, 24), link_log::range(4, 24));
    t.set_tuning(4000, 4, 1, 8);
    t.fresh_link();
    fl = env.g.rows;
    rt.fl = fl;
    rt.bodies_min = 1;
    rt.phase_hit.delete();
    for (int i = 0; i < 2 * fl + 4; i++) rt.phase_hit.push_back(1'b0);
    for (int x = 0; x < 2; x++) begin
      env.gen[x].full_load = 1'b1;
      env.gen[x].budget = 1_000_000;
    end
    while (env.m[0].s_new < 20 || env.m[1].s_new < 20) @(env.tick_ev);
    n_rt = 0;
    lost_data = 0;
    reps = (fl == 4) ? 6 : 2;
    for (int r = 0; r < reps; r++) begin
      // Rounds at full load (data flits in the pipeline) and at a light load (a body about
      // every 70 lane cycles), where data stops and standalone ACK and credit flits go.
      for (int x = 0; x < 2; x++) begin
        env.gen[x].full_load = (r % 2 == 0);
        env.gen[x].p_start   = 15;
      end
      rt.bodies_min = (r % 2 == 0) ? 1 : 0;
      for (int unsigned k = 0; k < fl; k++) begin
        rt.one_retrain(k, link_log::range(0, fl + 2), link_log::range(20, 60));
        n_rt++;
        lost_data += env.rt_lost[0] + env.rt_lost[1] + env.rt_cut_data[0] + env.rt_cut_data[1];
      end
    end
    env.train_time = 200;
    for (int x = 0; x < 2; x++) env.gen[x].budget = 0;
    t.end_phase();
    // The lanes carried what the events count, per end and kind.
    lost_ctrl = 0;
    for (int x = 0; x < 2; x++) begin
      string       who;
      int unsigned n_ctrl;
      who = (x == 0) ? "A" : "B";
      n_ctrl = env.kinds[x][FK_ACK] + env.kinds[x][FK_NACK] + env.kinds[x][FK_CREDIT] +
          env.kinds[x][FK_INIT] + env.kinds[x][FK_RESYNC];
      expect_eq({who, " EVT_TX_DATA against data flits on the lanes"}, env.c[x].tx_data,
                env.kinds[x][FK_DATA]);
      expect_eq({who, " EVT_REPLAY_FLIT against replayed flits on the lanes"}, env.c[x].replay_flit,
                env.m[x].s_replayed);
      expect_eq({who, " EVT_TX_CTRL against control flits on the lanes"}, env.c[x].tx_ctrl, n_ctrl);
      expect_eq({who, " EVT_NACK_SENT against NACK flits on the lanes"}, env.c[x].nack_sent,
                env.kinds[x][FK_NACK]);
      expect_eq({who, " EVT_ACK_SENT against ACK flits on the lanes"}, env.c[x].ack_sent,
                env.kinds[x][FK_ACK]);
      if (env.c[x].replay < env.m[x].s_runs ||
          env.c[x].replay > env.m[x].s_runs + env.m[x].s_runs_amb)
        link_log::fail(
            $sformatf(
            "%s EVT_REPLAY %0d, replays on the lanes %0d", who, env.c[x].replay, env.m[x].s_runs));
      expect_eq({who, " retrain requests"}, env.c[x].retrain_req, 0);
      if (env.cr[x].n_pulses > n_ctrl) lost_ctrl += env.cr[x].n_pulses - n_ctrl;
      link_log::measured($sformatf("retrain_flush_%s_tx_data", who), env.c[x].tx_data, "flits",
                         $sformatf("= %0d data flits on the lanes", env.kinds[x][FK_DATA]));
      link_log::measured($sformatf("retrain_flush_%s_tx_ctrl", who), env.c[x].tx_ctrl, "flits",
                         $sformatf("= %0d control flits on the lanes", n_ctrl));
      link_log::measured($sformatf("retrain_flush_%s_replay", who), env.c[x].replay, "replays",
                         $sformatf("= %0d replays on the lanes", env.m[x].s_runs));
    end
    expect_eq("retrains", env.n_retrains, n_rt);
    if (lost_data == 0) link_log::fail("no retrain flushed a new data flit before the wire");
    if (lost_ctrl == 0) link_log::fail("no retrain flushed a control flit before the wire");
    link_log::measured("retrain_flush_flushed", lost_data + lost_ctrl, "flits", $sformatf(
                       "%0d retrains flushed %0d data and %0d control flits (not counted)",
                       n_rt,
                       lost_data,
                       lost_ctrl
                       ));
    env.ch[0].pace = 1;
    env.ch[1].pace = 1;
    t.set_tuning(1024, 4, 4, 32);
  endtask

endclass
