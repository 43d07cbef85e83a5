// c2c_test_latency: one message at a time on an idle link over a zero-delay channel, first
// beat accepted at the slave to first beat valid at the far master (the bench's driver and
// monitor), in core cycles, swept over the message's arrival phase, end A to end B and at
// SOCKET also end B to end A. Target at SOCKET: at most 60 core cycles for the worst message.
// Grid sweep: end A's clocks are exact, 25 lane cycles are 32 core cycles, and at x8 a flit is
// 4 lane cycles, so the flit grid and the two clocks repeat every 100 lane cycles, 128 core
// cycles. From a reference lane edge where a flit starts on the wire and the lane cycle count
// is a multiple of 25, the message is accepted k core cycles later, k = 0 .. 127: every core
// edge against the flit grid and the lane clock once. An AM or SKIP between the reference and
// the delivery shifts the grid: that offset is taken again (the message still counts). At
// TESTCHIP (x2, 16 lane cycles a flit; no target) the reference is the lane cycle count alone
// and no offset is retaken: the offsets cover the clock phase and six flit times.
// AM and SKIP: the message is accepted so that its flit would start on the wire from about
// 3 lane cycles before to 3 after the next AM, one core cycle apart, and the same around the
// next SKIP (the event times predicted from the last two, the offsets reported against the
// event seen).
// The far end's clocks drift against the sender's (200 ppm lane, 100 ppm core), so the receive
// side's crossings take changing phases over the run. The model checks every message.
class c2c_test_latency extends c2c_test_base;
  localparam real CORE_PERIOD_PS = 2000.0;
  localparam real LANE_PERIOD_PS = 2560.0;
  localparam int unsigned GRID_OFFSETS = 128;  // core cycles: the 100-lane-cycle period
  localparam int unsigned PHASE_LANE_CYCLES = 25;  // 32 core cycles
  localparam int unsigned GRID_RETRIES = 4;  // per offset, when an AM or SKIP shifted the grid
  localparam int EVENT_SPAN = 4;  // core cycles either side of the event
  localparam int unsigned MSG_BYTES = 80;  // the longest message: two beats at SOCKET
  localparam longint unsigned SETTLE_CYCLES = 64;  // lane cycles after a delivery
  localparam longint unsigned DELIVER_MAX = 2000;  // lane cycles
  localparam longint unsigned REF_WAIT_MAX = 4096;  // lane cycles, for a reference or an event
  localparam longint unsigned EVENT_LEAD_CYCLES = 40;  // lane cycles before an event, at least

  typedef enum int {
    EV_AM   = 0,
    EV_SKIP = 1
  } ev_e;

  // Latency statistics over every message, in ps.
  real lat_min;
  real lat_max;
  real lat_sum;
  int unsigned n_msgs;
  // Accept to the first block of the message's flit entering the channel, in ps, over the grid
  // sweep: places the AM and SKIP messages.
  real wire_sum;
  int unsigned wire_n;
  // Watchers of the lane stream of direction 0 (end A's lane clock).
  bit hdr_armed;
  realtime hdr_time;  // the first data flit start after the arming
  realtime ev_time[2][2];  // the last two AM / SKIP exits on physical lane 0: [type][0: last]
  longint unsigned ev_count[2];
  // The AM and SKIP messages' offsets against the event, in lane cycles (flit start minus event)
  int ev_before[2];
  int ev_after[2];
  int ev_at[2];
  bit exact_grid;  // SOCKET: offsets against the flit grid, retaken when the grid shifted
  int unsigned dir;  // the direction swept: 0 end A to end B, 1 end B to end A
  real target_cycles;  // SOCKET: the worst message of each sweep at most this

  function string ev_name(int e);
    return (e == EV_AM) ? "AM" : "SKIP";
  endfunction

  function new(c2c_env env, string name = "latency", real target_cycles = 60.0);
    super.new(env, name);
    this.target_cycles = target_cycles;
  endfunction

  // Records the first data flit start after arming, and every AM and SKIP leaving lane 0, in
  // the lane stream of the direction swept (it follows a change of direction).
  task automatic watch_wire();
    longint unsigned f;
    longint unsigned am;
    longint unsigned sk;
    int unsigned cur;
    cur = dir;
    f   = env.lane[cur].data_flits_seen;
    am  = env.lane[cur].last_am[0];
    sk  = env.lane[cur].last_skip[0];
    forever begin
      @(posedge env.probe[cur].clk_lane);
      if (dir != cur) begin
        cur = dir;
        f   = env.lane[cur].data_flits_seen;
        am  = env.lane[cur].last_am[0];
        sk  = env.lane[cur].last_skip[0];
        continue;
      end
      if (env.lane[cur].data_flits_seen != f) begin
        f = env.lane[cur].data_flits_seen;
        if (hdr_armed) begin
          hdr_armed = 0;
          hdr_time  = $realtime;
        end
      end
      if (env.lane[cur].last_am[0] != am) begin
        am = env.lane[cur].last_am[0];
        ev_time[EV_AM][1] = ev_time[EV_AM][0];
        ev_time[EV_AM][0] = $realtime;
        ev_count[EV_AM]++;
      end
      if (env.lane[cur].last_skip[0] != sk) begin
        sk = env.lane[cur].last_skip[0];
        ev_time[EV_SKIP][1] = ev_time[EV_SKIP][0];
        ev_time[EV_SKIP][0] = $realtime;
        ev_count[EV_SKIP]++;
      end
    end
  endtask

  // One message in the direction swept, pushed to the driver now; returns once delivered (the
  // model has checked it) with its latency and the time its flit started on the wire.
  task automatic send_one(int unsigned i, int unsigned nbytes, output real lat, output c2c_msg m,
                          output realtime t_hdr);
    m = env.make_msg(i % env.num_vcs, nbytes, 0);
    env.model.latency_max_ps = 0.0;
    hdr_armed = 1;
    env.drv[dir].push(m);
    env.wait_drained(DELIVER_MAX);
    if (hdr_armed) $fatal(1, "latency: message %0d delivered without a data flit seen", i);
    t_hdr = hdr_time;
    lat   = env.model.latency_max_ps;
    if (lat <= 0.0) $fatal(1, "latency: message %0d delivered without a latency sample", i);
    if (lat < lat_min) lat_min = lat;
    if (lat > lat_max) lat_max = lat;
    lat_sum += lat;
    n_msgs++;
  endtask

  // A lane edge of the sending end where its lane cycle count is a multiple of
  // PHASE_LANE_CYCLES and, at SOCKET, a flit starts on the wire.
  task automatic wait_grid_ref();
    longint unsigned f;
    longint unsigned t;
    f = env.lane[dir].flits_seen;
    t = 0;
    forever begin
      @(posedge env.probe[dir].clk_lane);
      t++;
      if (t > REF_WAIT_MAX) $fatal(1, "latency: no flit start on the reference phase");
      if ((env.lane[dir].flits_seen != f) || !exact_grid) begin
        f = env.lane[dir].flits_seen;
        if (env.probe[dir].lane_cycles % PHASE_LANE_CYCLES == 0) break;
      end
    end
  endtask

  task automatic grid_sweep();
    for (int unsigned k = 0; k < GRID_OFFSETS; k++) begin
      for (int unsigned r = 0; r <= GRID_RETRIES; r++) begin
        realtime t_ref;
        realtime t_hdr;
        real lat;
        c2c_msg m;
        longint unsigned ev0;
        bit shifted;
        wait_grid_ref();
        t_ref = $realtime;
        ev0   = ev_count[EV_AM] + ev_count[EV_SKIP];
        repeat (k) @(env.vif[dir].cb);
        send_one(n_msgs, MSG_BYTES, lat, m, t_hdr);
        $display("latency grid k %0d try %0d: accept +%0.0f ps, flit on the wire +%0.0f ps, %s", k,
                 r, m.t_accept - t_ref, t_hdr - m.t_accept, $sformatf("%0.1f core cycles",
                                                                      lat / CORE_PERIOD_PS));
        shifted = (ev_count[EV_AM] + ev_count[EV_SKIP] != ev0);
        env.lane_cycles(SETTLE_CYCLES);
        if (!shifted || !exact_grid) begin
          wire_sum += t_hdr - m.t_accept;
          wire_n++;
          break;
        end
        if (r == GRID_RETRIES) $fatal(1, "latency: offset %0d always met an AM or SKIP", k);
      end
    end
  endtask

  // Waits for the next event of type e that leaves at least EVENT_LEAD_CYCLES from now and
  // accepts a message so that its flit would start on the wire j core cycles after the event.
  task automatic event_msg(ev_e e, int j);
    realtime period;
    realtime t_ev;
    realtime t_want;
    realtime t_hdr;
    real lat;
    real to_wire;
    c2c_msg m;
    longint unsigned c0;
    longint unsigned t;
    int rel;
    t = 0;
    while (ev_count[e] < 2) begin
      env.lane_cycles(1);
      t++;
      if (t > REF_WAIT_MAX) $fatal(1, "latency: fewer than two %s seen", ev_name(e));
    end
    to_wire = wire_sum / real'(wire_n);
    period = ev_time[e][0] - ev_time[e][1];
    t_ev = ev_time[e][0] + period;
    while (t_ev < $realtime + EVENT_LEAD_CYCLES * LANE_PERIOD_PS) t_ev += period;
    t_want = t_ev - to_wire + j * CORE_PERIOD_PS;
    // The driver drives the message after the next core edge and it is accepted at the one
    // after that.
    while ($realtime + 2 * CORE_PERIOD_PS < t_want) @(env.vif[dir].cb);
    c0 = ev_count[e];
    send_one(n_msgs, MSG_BYTES, lat, m, t_hdr);
    if (ev_count[e] == c0) $fatal(1, "latency: the %s awaited did not come", ev_name(e));
    env.lane_cycles(SETTLE_CYCLES);
    // The event seen closest to the message's nominal flit start.
    begin
      realtime nominal;
      realtime seen;
      nominal = m.t_accept + to_wire;
      seen = ev_time[e][0];
      if ((ev_count[e] > c0 + 1) && (ev_time[e][1] - nominal < nominal - ev_time[e][0])) begin
        seen = ev_time[e][1];
      end
      rel = int'((nominal - seen) / LANE_PERIOD_PS);
    end
    if (rel < 0) ev_before[e]++;
    else if (rel > 0) ev_after[e]++;
    else ev_at[e]++;
    $display("latency %s offset %0d: nominal flit start %0d lane cycles from the event, %s",
             ev_name(e), j, rel, $sformatf("flit on the wire +%0.0f ps, %0.1f core cycles",
                                           t_hdr - m.t_accept, lat / CORE_PERIOD_PS));
  endtask

  // The sweep of direction d: the grid offsets, then the messages around an AM and a SKIP;
  // the figures are printed with the suffix sfx. From end B the grid is B's: its lane and core
  // clocks are 200 and 100 ppm off end A's, 25 lane cycles are 32.01 core cycles, so the
  // offsets drift by about one core cycle per hundred messages (the sweep still takes every
  // phase); latencies are counted in cycles of 2000 ps.
  task automatic sweep(int unsigned d, string sfx);
    dir      = d;
    lat_min  = 1.0e30;
    lat_max  = 0.0;
    lat_sum  = 0.0;
    n_msgs   = 0;
    wire_sum = 0.0;
    wire_n   = 0;
    for (int e = 0; e < 2; e++) begin
      ev_count[e]  = 0;
      ev_before[e] = 0;
      ev_after[e]  = 0;
      ev_at[e]     = 0;
    end
    hdr_armed = 0;
    // The watcher takes the new direction at its next edge
    env.lane_cycles(2);
    grid_sweep();
    for (int j = -EVENT_SPAN; j <= EVENT_SPAN; j++) begin
      event_msg(EV_AM, j);
      event_msg(EV_SKIP, j);
    end
    for (int e = 0; e < 2; e++) begin
      if ((ev_before[e] == 0) || (ev_after[e] == 0)) begin
        $fatal(1, "latency%s: no message just before and just after a %s (%0d before, %0d after)",
               sfx, ev_name(e), ev_before[e], ev_after[e]);
      end
    end
    $display("MEASURED %s sweep_messages%s %0d", name, sfx, n_msgs);
    $display("MEASURED %s idle_message_core_cycles_min%s %0.1f", name, sfx,
             lat_min / CORE_PERIOD_PS);
    $display("MEASURED %s idle_message_core_cycles_mean%s %0.1f", name, sfx,
             lat_sum / real'(n_msgs) / CORE_PERIOD_PS);
    $display("MEASURED %s idle_message_core_cycles_max%s %0.1f", name, sfx,
             lat_max / CORE_PERIOD_PS);
  endtask

  virtual task body();
    real worst[2];
    bring_up(0);
    env.lane_cycles(3000);
    exact_grid = (env.cfg == gys_cfg_pkg::CFG_SOCKET);
    dir = 0;
    fork
      watch_wire();
    join_none
    sweep(0, "");
    worst[0] = lat_max;
    worst[1] = 0.0;
    // End B to end A: the target holds for both directions (SOCKET)
    if (env.cfg == gys_cfg_pkg::CFG_SOCKET) begin
      env.lane_cycles(SETTLE_CYCLES);
      sweep(1, "_b_to_a");
      worst[1] = lat_max;
    end
    if (env.cfg == gys_cfg_pkg::CFG_SOCKET) begin
      for (int d = 0; d < 2; d++) begin
        if (worst[d] / CORE_PERIOD_PS > target_cycles) begin
          $fatal(1, "%s %s: %0.1f core cycles, target at most %0.0f", name,
                 (d == 0) ? "A to B" : "B to A", worst[d] / CORE_PERIOD_PS, target_cycles);
        end
      end
    end
  endtask
endclass
