// c2c_evt_watch: the lane-domain events of one end that the bench observes on its own, as
// expected trace entries. Every lane cycle of the end's lane clock, while enabled, it reads the
// probes (the event pulses of the replay, receive-check and training units, the next SEQ and
// the failed-lane set) and records one event per code that fired, in code order within the
// cycle, with the lane cycle and the core cycle of the end at that edge (core cycles counted
// from the release of the end's block reset, as the trace timestamp is). Codes (the event
// table): TX_DATA, REPLAY, REPLAY_FLIT, TIMER_EXPIRY, NACK_SENT, NACK_RCVD, CRC_ERR, DUP,
// RETRAIN, LANE_FAIL (a lane newly in the failed set). It also counts the new SEQs sent, which
// the far end must accept in order once each (RX_DATA there).
class c2c_evt_watch;
  typedef struct {
    logic [8:0] code;
    longint unsigned lane_cycle;
    longint unsigned core_cycle;
    realtime t;
  } evt_t;

  localparam logic [8:0] EVT_TX_DATA = 9'h020;
  localparam logic [8:0] EVT_REPLAY = 9'h022;
  localparam logic [8:0] EVT_REPLAY_FLIT = 9'h023;
  localparam logic [8:0] EVT_TIMER_EXPIRY = 9'h024;
  localparam logic [8:0] EVT_NACK_SENT = 9'h025;
  localparam logic [8:0] EVT_NACK_RCVD = 9'h026;
  localparam logic [8:0] EVT_CRC_ERR = 9'h02E;
  localparam logic [8:0] EVT_DUP = 9'h030;
  localparam logic [8:0] EVT_RETRAIN = 9'h036;
  localparam logic [8:0] EVT_LANE_FAIL = 9'h037;

  virtual c2c_probe_if probe;
  virtual c2c_vc_if core;  // its clock is the end's core clock
  virtual c2c_ctrl_if ctrl;
  int unsigned end_idx;
  bit enabled;
  evt_t events[$];
  longint unsigned n_new;  // data flits sent for the first time while enabled (new SEQs)
  longint unsigned lane_cycle;
  longint unsigned core_cycle;
  realtime t_core_first;  // time of core cycle 1 and of the latest, for core_at()
  realtime t_core_last;

  function new(virtual c2c_probe_if probe, virtual c2c_vc_if core, virtual c2c_ctrl_if ctrl,
               int unsigned end_idx);
    this.probe = probe;
    this.core = core;
    this.ctrl = ctrl;
    this.end_idx = end_idx;
    enabled = 0;
    lane_cycle = 0;
    core_cycle = 0;
  endfunction

  // Starts recording from an empty list.
  function void start();
    events.delete();
    n_new   = 0;
    enabled = 1;
  endfunction

  function void stop();
    enabled = 0;
  endfunction

  task automatic run();
    fork
      count_core();
      watch();
    join_none
  endtask

  function bit in_reset();
    return (end_idx == 0) ? (ctrl.rst_n_a !== 1'b1) : (ctrl.rst_n_b !== 1'b1);
  endfunction

  task automatic count_core();
    forever begin
      @(posedge core.clk);
      if (in_reset()) core_cycle = 0;
      else core_cycle++;
      if (core_cycle == 1) t_core_first = $realtime;
      t_core_last = $realtime;
    end
  endtask

  // The end's core-cycle count at time t (not after the latest edge): the edges since the
  // reset's release up to t, from the measured period of the end's core clock.
  function longint core_at(realtime t);
    realtime period;
    if (core_cycle < 2) return 0;
    period = (t_core_last - t_core_first) / real'(core_cycle - 1);
    if (t < t_core_first) return 0;
    return longint'($floor((t - t_core_first) / period)) + 1;
  endfunction

  function void add(logic [8:0] code);
    evt_t e;
    e.code = code;
    e.lane_cycle = lane_cycle;
    e.core_cycle = core_cycle;
    e.t = $realtime;
    events.push_back(e);
  endfunction

  task automatic watch();
    logic [  gys_pkg::SEQ_W-1:0] nxt_r;
    logic [gys_pkg::MAX_PHY-1:0] failed_r;
    nxt_r = '0;
    failed_r = '0;
    forever begin
      logic [  gys_pkg::SEQ_W-1:0] nxt;
      logic [gys_pkg::MAX_PHY-1:0] failed;
      @(posedge probe.clk_lane);
      lane_cycle++;
      nxt = probe.next_seq;
      failed = probe.lane_failed;
      if (enabled) begin
        if (probe.evt_tx_data === 1'b1) add(EVT_TX_DATA);
        if (probe.evt_replay === 1'b1) add(EVT_REPLAY);
        if (probe.evt_replay_flit === 1'b1) add(EVT_REPLAY_FLIT);
        if (probe.evt_timer === 1'b1) add(EVT_TIMER_EXPIRY);
        if (probe.evt_nack_sent === 1'b1) add(EVT_NACK_SENT);
        if (probe.evt_nack_rcvd === 1'b1) add(EVT_NACK_RCVD);
        if (probe.evt_crc_err === 1'b1) add(EVT_CRC_ERR);
        if (probe.evt_dup === 1'b1) add(EVT_DUP);
        if (probe.evt_retrain === 1'b1) add(EVT_RETRAIN);
        if ((failed & ~failed_r) != '0) add(EVT_LANE_FAIL);
        if (probe.init_done === 1'b1) n_new += longint'(gys_pkg::SEQ_W'(nxt - nxt_r));
      end
      nxt_r = nxt;
      failed_r = failed;
    end
  endtask
endclass
