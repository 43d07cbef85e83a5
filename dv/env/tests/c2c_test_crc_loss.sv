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
class c2c_test_crc_loss extends c2c_test_base;
  localparam int unsigned DELAY_WORDS = 50;
  localparam int unsigned RT = 2 * DELAY_WORDS;
  localparam int unsigned LOSS_MARGIN = 40;
  localparam int unsigned WARMUP = 2000;
  localparam int unsigned WINDOW = 2500;
  localparam int unsigned MSG_SLOTS = 5;
  localparam int unsigned SEQ_AHEAD = 16;  // the flit hit: this many new flits after the arming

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

  virtual task body();
    longint unsigned n_a, n_b, n_c;
    int seq;
    real clean, rate, loss;
    longint unsigned pins;
    // The lane interfaces clear their knobs at time 0: set the delay after the first cycle.
    env.lane_cycles(1);
    for (int d = 0; d < 2; d++) env.lane[d].delay_words = DELAY_WORDS;
    bring_up(0);
    fork
      feed_a(8);
    join_none
    env.lane_cycles(WARMUP);
    window(n_a);
    seq = (env.lane[0].tx_high + SEQ_AHEAD) % 1024;
    env.lane[0].seq_watch = seq;
    env.lane[0].corrupt_seq = seq;
    env.lane[0].corrupt_seq_cnt = 1;
    env.model.episodes[0]++;
    window(n_b);
    window(n_c);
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
    if ((env.cfg == gys_cfg_pkg::CFG_SOCKET) && (loss > real'(RT + LOSS_MARGIN))) begin
      $fatal(1, "%s: one corrupted flit lost %0.1f lane cycles of traffic, target at most %0d %s",
             name, loss, RT + LOSS_MARGIN, "(the round trip plus 40)");
    end
  endtask
endclass
