// c2c_cnt_wire: the lane models' link-layer view of both channels as the counter check uses
// it (c2c_lane_if counts: flits by kind, new and resent data flits, replay runs, trainings,
// link resets, the receiver model of the protocol page), the flit grid of a direction, and
// the bound on the flits that can be between a channel's entry and the receiving end's
// counters at one moment. Read twice per check (before and after the snapshot); no per-cycle
// work.
class c2c_cnt_wire;
  // Latency from a flit's header block entering the channel (where the lane model counts the
  // flit) to its receive event in the counter value a snapshot latches, by stage, from the
  // specification: the rest of the flit (the flit time less one lane cycle: 32 blocks striped
  // over the width) and one SKIP inside it (lane format page); the channel model's delay of
  // the latest lane and its word register (the PHY's); the receive front end through deskew,
  // 14 core cycles: its budget of 12 core cycles (architecture page) is exceeded by the
  // receive classification register of the AM check (one lane cycle; about 13.7 core cycles
  // at the worst phase in the latency test's stage figures, a known issue), and no stage page
  // bounds the elastic buffer's phase; the receive check from
  // the last row to its events (3 lane cycles); the lane events' crossing into the debug unit
  // (4 lane and 3 core cycles) and an event to the counter's low half (4 core cycles: debug
  // unit page); gys_replay's NACK_RCVD one lane cycle after the receive check's report (replay
  // page). Lane cycles at 390.625 MHz and core cycles at 500 MHz, CLK_TOL above the bench's
  // ppm offsets, so that the bound holds.
  localparam int unsigned FLIT_BLKS = gys_pkg::FLIT_W / gys_pkg::BLOCK_W;  // blocks of a flit
  localparam int unsigned WORD_W = 66;  // bits of a lane word
  localparam int unsigned RX_SKIP_IN_FLIT = 1;  // lane cycles
  localparam int unsigned RX_CHAN_REG = 1;  // lane cycles
  localparam int unsigned RX_FRONT_CORE = 14;  // core cycles
  localparam int unsigned RX_CHECK_LANE = 3;  // lane cycles
  localparam int unsigned DBG_XING_LANE = 4;  // lane cycles
  localparam int unsigned DBG_XING_CORE = 3;  // core cycles
  localparam int unsigned DBG_CNT_CORE = 4;  // core cycles
  localparam int NACK_RCVD_LANE = 1;  // lane cycles after the receive check's events
  localparam real LANE_PERIOD_NS = 2.56;
  localparam real CORE_PERIOD_NS = 2.0;
  localparam real CLK_TOL = 0.0005;
  // The width a direction runs at, from the lane model's flit headers during the snapshot:
  // at least GRID_MIN_FLITS headers, their mean spacing below GRID_TOL flit times (AM and
  // SKIP blocks add under 7 % at the bench's intervals, counting adds one flit at most).
  localparam longint unsigned GRID_MIN_FLITS = 8;
  localparam real GRID_TOL = 1.25;


  int unsigned num_lanes;

  function new(int unsigned cfg);
    num_lanes = gys_cfg_pkg::NUM_LANES_TAB[cfg];
  endfunction

  static function void wire_now(virtual c2c_lane_if l, output longint unsigned w[W_NUM]);
    w[W_DATA] = l.data_flits_seen;
    w[W_NEW] = l.new_data_seen;
    w[W_REPLAY_RUNS] = l.replay_runs_seen;
    w[W_CTRL] = 0;
    for (int k = 1; k < 16; k++) w[W_CTRL] += l.ctrl_seen[k];
    w[W_ACK] = l.ctrl_seen[gys_pkg::CK_ACK];
    w[W_NACK] = l.ctrl_seen[gys_pkg::CK_NACK];
    w[W_TRAININGS] = l.trainings_seen;
    w[W_TRAININGS_IDLE] = l.trainings_idle;
    w[W_LINK_INITS] = l.link_inits_seen;
    w[W_UNTRACKED] = l.faults_untracked;
    w[W_BLOCK_HITS] = l.data_block_hits;
    w[W_NACK_HITS] = l.nacks_corrupted;
    w[W_RX_ACC] = l.rx_accepted;
    w[W_RX_CTRL] = l.rx_ctrl_good;
    w[W_RX_CRC] = l.rx_crc_err;
    w[W_RX_GAP] = l.rx_seq_gap;
    w[W_RX_DUP] = l.rx_dup;
    w[W_RX_EPISODES] = l.rx_episodes;
    w[W_REPLAY_STARTS] = l.replay_starts_seen;
  endfunction

  static function cnt_grid_t grid_now(virtual c2c_lane_if l);
    cnt_grid_t g;
    g.cycle = l.cycle;
    g.flits = l.flits_seen;
    g.data_mode = l.data_mode;
    return g;
  endfunction

  // Flit time of one direction in lane cycles (32 blocks over the width): that of the width
  // the lane model saw the direction stream at from g0 to g1, with no training in between;
  // the configuration's full width (the shortest flit time) when the headers do not show one.
  // The flits in flight at g0 left the transmitter at that width too: a training lasts
  // hundreds of lane cycles, far longer than the receive latency, and sends no flit.
  function int unsigned flit_time(cnt_grid_t g0, cnt_grid_t g1, longint unsigned trainings0,
                                  longint unsigned trainings1);
    int unsigned full;
    int unsigned t;
    real mean;
    full = FLIT_BLKS / num_lanes;
    if (!g0.data_mode || !g1.data_mode || (trainings1 != trainings0) ||
        ((g1.flits - g0.flits) < GRID_MIN_FLITS))
      return full;
    mean = real'(g1.cycle - g0.cycle) / real'(g1.flits - g0.flits);
    t = full;
    while (((2 * t) <= FLIT_BLKS) && (mean >= real'(2 * t))) t = 2 * t;
    if ((mean < real'(t)) || (mean >= (GRID_TOL * real'(t)))) return full;
    return t;
  endfunction

  // The most flits of the channel l that can be between its entry and the receiving end's
  // counters at one moment, for an event counted extra lane cycles after the receive check's:
  // headers enter at least one flit time apart, so at most ceil(latency / flit time) of them
  // entered within the latency before that moment.
  function int unsigned in_flight(virtual c2c_lane_if l, int unsigned t_flit, int extra);
    int unsigned chan;
    real lane_cyc;
    real lat_ns;
    chan = 0;
    for (int p = 0; p < int'(gys_pkg::MAX_PHY); p++) begin
      int unsigned k;
      k = (l.skew_bits[p] + WORD_W * l.delay_words + WORD_W - 1) / WORD_W;
      if (k > chan) chan = k;
    end
    lane_cyc = real'(t_flit - 1 + RX_SKIP_IN_FLIT + chan + RX_CHAN_REG + RX_CHECK_LANE +
                     DBG_XING_LANE) + real'(extra);
    lat_ns = (lane_cyc * LANE_PERIOD_NS + real'(RX_FRONT_CORE + DBG_XING_CORE + DBG_CNT_CORE) *
              CORE_PERIOD_NS) * (1.0 + CLK_TOL);
    return int'($ceil(lat_ns / (real'(t_flit) * LANE_PERIOD_NS * (1.0 - CLK_TOL))));
  endfunction

  // Flits of an end's own channel that the lane model has counted (at the header block entering
  // the channel) and a snapshot of that end's transmit counters may not hold yet: the events
  // pulse one lane cycle after the flit's last row is taken by the lanes (events page), which
  // at the latest is a flit time after the header's entry (the transmit lane path before the
  // channel only shortens it), then the crossing and the counter.
  function int unsigned tx_in_flight(int unsigned t_flit);
    real lat_ns;
    lat_ns = (real'(t_flit + 1 + DBG_XING_LANE) * LANE_PERIOD_NS +
              real'(DBG_XING_CORE + DBG_CNT_CORE) * CORE_PERIOD_NS) * (1.0 + CLK_TOL);
    return int'($ceil(lat_ns / (real'(t_flit) * LANE_PERIOD_NS * (1.0 - CLK_TOL))));
  endfunction
endclass
