// c2c_test_crc_loss: one corrupted flit at full load with a 100-lane-cycle round trip, through
// the whole block (Targets page: throughput loss of at most the round trip plus 40 lane
// cycles). The channel delays every lane DELAY_WORDS lane cycles each way between the PHY pins,
// no lane skew; 80-byte messages on every VC from end A to end B at full load, end B sending
// none. Three windows of WINDOW lane cycles: clean, one data flit hit in the second (its header
// block on logical lane 0, the lane model's SEQ corruption, armed at the window's start), clean
// again. The loss in lane cycles is the shortfall of messages delivered in the error window
// against the mean of the clean ones, over the clean rate (the link-layer bench's figure,
// measured here with the lane path of both ends). Also measured: the lane cycles from the
// corrupted flit's first sending to its replay at A's transmit pins. One NACK and one replay
// run, every message once and in order. The target is checked at SOCKET only.
// Printed, not checked: the error loop as lane cycles from that first sending (B's CRC error
// and NACK events, the NACK at B's pins, A's NACK and replay events, the replay at A's pins);
// the far grid phase, the NACK's start at B's pins modulo the flit time (where the error fell
// in B's flit grid); the AMs and SKIPs of both directions in the loop, and A's per window.
// The seed does not move the error in B's flit grid (the run is the same but for the VC draws):
// +crc_loss_wait=N (0 by default) adds N lane cycles before the first window; the lane clocks
// are 200 ppm apart, so the far grid moves one lane cycle against A's per 5,000 lane cycles
// (N from 0 to 20,000 covers the flit grid at x8).
class c2c_test_crc_loss extends c2c_test_base;
  localparam int unsigned DELAY_WORDS = 50;
  localparam int unsigned RT = 2 * DELAY_WORDS;
  localparam int unsigned LOSS_MARGIN = 40;
  localparam int unsigned WARMUP = 2000;
  localparam int unsigned WINDOW = 2500;
  localparam int unsigned MSG_SLOTS = 5;
  localparam int unsigned SEQ_AHEAD = 16;  // the flit hit: this many new flits after the arming
  // Counts of the bench whose steps are timed (watch): the corrupted flit's copies entering A's
  // channel; B's CRC errors and NACKs sent (probe events); NACK flits entering B's channel; A's
  // NACKs received and replays (probe events); the lane cycle of the last AM and SKIP leaving
  // each channel on physical lane 0.
  localparam int unsigned W_SENT = 0;
  localparam int unsigned W_CRC_B = 1;
  localparam int unsigned W_NACK_SENT = 2;
  localparam int unsigned W_NACK_PINS = 3;
  localparam int unsigned W_NACK_RCVD = 4;
  localparam int unsigned W_REPLAY = 5;
  localparam int unsigned W_AM_A = 6;
  localparam int unsigned W_SKIP_A = 7;
  localparam int unsigned W_AM_B = 8;
  localparam int unsigned W_SKIP_B = 9;
  localparam int unsigned W_NUM = 10;

  bit watching;
  realtime stamp[W_NUM][$];  // times of the rising lane-clock edges at which a count stepped
  realtime win_t[4];  // window edges

  function new(c2c_env env);
    super.new(env, "crc_loss");
  endfunction

  // Keeps end A's backlog at per_vc messages per VC, 80 bytes each, until stop_feeding().
  task automatic feed_a(int unsigned per_vc);
    int unsigned epoch;
    epoch = env.feed_epoch;
    while (epoch == env.feed_epoch) begin
      while (env.drv[0].backlog() < per_vc * env.num_vcs)
      env.send_random(0, 1, MSG_SLOTS, MSG_SLOTS, '1, 0);
      env.lane_cycles(1);
    end
  endtask

  task automatic window(output longint unsigned n);
    longint unsigned s;
    s = env.model.total_delivered(0);
    env.lane_cycles(WINDOW);
    n = env.model.total_delivered(0) - s;
  endtask

  function automatic longint unsigned count(int unsigned w);
    case (w)
      W_SENT: return env.lane[0].seq_watch_cycle.size();
      W_CRC_B: return env.probe[1].n_crc_err;
      W_NACK_SENT: return env.probe[1].n_nack_sent;
      W_NACK_PINS: return env.lane[1].ctrl_seen[gys_pkg::CK_NACK];
      W_NACK_RCVD: return env.probe[0].n_nack_rcvd;
      W_REPLAY: return env.probe[0].n_replay;
      W_AM_A: return env.lane[0].last_am[0];
      W_SKIP_A: return env.lane[0].last_skip[0];
      W_AM_B: return env.lane[1].last_am[0];
      default: return env.lane[1].last_skip[0];
    endcase
  endfunction

  // The lane models and the probes count at the rising edges of the sending end's lane clock
  // (B's for B's events and B's channel): the count is read at the falling edge after each
  // rise, so the read never races the count, and a step is timed at that rise.
  task automatic watch(int unsigned w);
    int unsigned d;
    longint unsigned last;
    realtime rise;
    d = ((w == W_CRC_B) || (w == W_NACK_SENT) || (w == W_NACK_PINS) || (w >= W_AM_B)) ? 1 : 0;
    last = count(w);
    while (watching) begin
      @(posedge env.probe[d].clk_lane);
      rise = $realtime;
      @(negedge env.probe[d].clk_lane);
      if (count(w) != last) begin
        last = count(w);
        stamp[w].push_back(rise);
      end
    end
  endtask

  // Steps of count w from t0 to t1
  function automatic int unsigned steps_in(int unsigned w, realtime t0, realtime t1);
    int unsigned n;
    n = 0;
    foreach (stamp[w][i]) begin
      if ((stamp[w][i] >= t0) && (stamp[w][i] < t1)) n++;
    end
    return n;
  endfunction

  // The AMs and SKIPs that left either channel from the first sending t0 to the replay's
  // arrival at B's pins, in lane cycles from t0, on one line.
  function automatic string marks_in_loop(realtime t0, realtime t1, real per);
    string s;
    string names[4];
    names = '{"A_AM", "A_SKIP", "B_AM", "B_SKIP"};
    s = "";
    for (int k = 0; k < 4; k++) begin
      foreach (stamp[W_AM_A+k][i]) begin
        if ((stamp[W_AM_A+k][i] >= t0) && (stamp[W_AM_A+k][i] <= t1)) begin
          s = {s, $sformatf(" %s %0.2f", names[k], (stamp[W_AM_A+k][i] - t0) / per)};
        end
      end
    end
    return (s == "") ? " none" : s;
  endfunction

  // The error loop, printed: every step in lane cycles of A from the corrupted flit's first
  // sending at A's pins, and the far grid phase.
  task automatic print_loop();
    realtime t0;
    realtime per;
    real rel[W_NUM];
    int unsigned flit_t;
    real phase;
    int unsigned am_n[3];
    int unsigned skip_n[3];
    @(posedge env.probe[0].clk_lane);
    per = $realtime;
    @(posedge env.probe[0].clk_lane);
    per = $realtime - per;
    for (int w = W_SENT; w <= W_REPLAY; w++) begin
      if (stamp[w].size() == 0) $fatal(1, "%s: no step of count %0d in the loop", name, w);
    end
    if (stamp[W_SENT].size() < 2) $fatal(1, "%s: no replay of the corrupted flit", name);
    t0 = stamp[W_SENT][0];
    for (int w = W_SENT; w <= W_REPLAY; w++) rel[w] = (stamp[w][0] - t0) / per;
    rel[W_SENT] = (stamp[W_SENT][1] - t0) / per;
    flit_t = gys_pkg::FLIT_BYTES / env.row_bytes;
    phase = rel[W_NACK_PINS] - real'(flit_t) * $floor(rel[W_NACK_PINS] / real'(flit_t));
    $display("MEASURED %s far_grid_phase_lane_cycles %0.2f (flit time %0d, first sending %0.2f)",
             name, phase, flit_t, t0 / per);
    $display("MEASURED %s loop_lane_cycles far_crc_err %0.2f far_nack_sent %0.2f %s %0.2f %s",
             name, rel[W_CRC_B], rel[W_NACK_SENT], "far_nack_at_pins", rel[W_NACK_PINS],
             $sformatf("nack_rcvd %0.2f replay %0.2f replay_at_pins %0.2f", rel[W_NACK_RCVD],
                       rel[W_REPLAY], rel[W_SENT]));
    $display("MEASURED %s am_skip_in_loop%s", name, marks_in_loop(
             t0, stamp[W_SENT][1] + real'(DELAY_WORDS) * per, per));
    for (int k = 0; k < 3; k++) begin
      am_n[k]   = steps_in(W_AM_A, win_t[k], win_t[k+1]);
      skip_n[k] = steps_in(W_SKIP_A, win_t[k], win_t[k+1]);
    end
    $display("MEASURED %s a_am_skip_per_window AM %0d %0d %0d SKIP %0d %0d %0d", name, am_n[0],
             am_n[1], am_n[2], skip_n[0], skip_n[1], skip_n[2]);
  endtask

  virtual task body();
    longint unsigned n_a, n_b, n_c;
    int seq;
    real clean, rate, loss;
    longint unsigned pins;
    int unsigned wait_more;
    // The lane interfaces clear their knobs at time 0: set the delay after the first cycle.
    env.lane_cycles(1);
    for (int d = 0; d < 2; d++) env.lane[d].delay_words = DELAY_WORDS;
    if (!$value$plusargs("crc_loss_wait=%d", wait_more)) wait_more = 0;
    bring_up(0);
    fork
      feed_a(8);
    join_none
    env.lane_cycles(WARMUP + wait_more);
    watching = 1'b1;
    fork
      watch(W_SENT);
      watch(W_CRC_B);
      watch(W_NACK_SENT);
      watch(W_NACK_PINS);
      watch(W_NACK_RCVD);
      watch(W_REPLAY);
      watch(W_AM_A);
      watch(W_SKIP_A);
      watch(W_AM_B);
      watch(W_SKIP_B);
    join_none
    win_t[0] = $realtime;
    window(n_a);
    win_t[1] = $realtime;
    seq = (env.lane[0].tx_high + SEQ_AHEAD) % 1024;
    env.lane[0].seq_watch = seq;
    env.lane[0].corrupt_seq = seq;
    env.lane[0].corrupt_seq_cnt = 1;
    env.model.episodes[0]++;
    window(n_b);
    win_t[2] = $realtime;
    window(n_c);
    win_t[3] = $realtime;
    watching = 1'b0;
    env.stop_feeding();
    if (env.lane[0].flits_corrupted != 1) begin
      $fatal(1, "%s: the flit with SEQ %0d was not corrupted", name, seq);
    end
    if (env.lane[0].seq_watch_cycle.size() < 2) begin
      $fatal(1, "%s: the corrupted flit (SEQ %0d) entered the channel %0d times, no replay", name,
             seq, env.lane[0].seq_watch_cycle.size());
    end
    pins  = env.lane[0].seq_watch_cycle[1] - env.lane[0].seq_watch_cycle[0];
    clean = real'(n_a + n_c) / 2.0;
    rate  = clean / real'(WINDOW);
    loss  = (clean - real'(n_b)) / rate;
    $display("MEASURED %s clean_msgs_per_lane_cycle %0.3f", name, rate);
    $display("MEASURED %s loss_lane_cycles %0.1f (windows %0d %0d %0d of %0d, round trip %0d)",
             name, loss, n_a, n_b, n_c, WINDOW, RT);
    $display("MEASURED %s first_sending_to_replay_at_pins_lane_cycles %0d (SEQ %0d)", name, pins,
             seq);
    print_loop();
    if ((env.cfg == gys_cfg_pkg::CFG_SOCKET) && (loss > real'(RT + LOSS_MARGIN))) begin
      $fatal(1, "%s: one corrupted flit lost %0.1f lane cycles of traffic, target at most %0d %s",
             name, loss, RT + LOSS_MARGIN, "(the round trip plus 40)");
    end
  endtask
endclass
