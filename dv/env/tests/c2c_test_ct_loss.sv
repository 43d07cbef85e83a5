// c2c_test_ct_loss: one corrupted flit at full load with a 100-lane-cycle round trip (channel
// delay 50 words each way, as the link-layer bench's perf runs), both ends in cut-through, the
// throughput test's load (all VCs, 80-byte messages) and measurement (messages delivered per
// lane cycle over a window). Three windows of WINDOW lane cycles each way: clean, one flit of
// each direction hit at the start of the second (the last row's first block), clean again.
// The loss in lane cycles is the shortfall of the error window against the mean of the clean
// ones, over the clean rate. Target at SOCKET: at most the round trip plus 40 lane cycles.
// Also: one NACK and one replay run per direction, every message once and in order.
class c2c_test_ct_loss extends c2c_test_ct_base;
  localparam int unsigned DELAY_WORDS = 50;
  localparam int unsigned RT = 2 * DELAY_WORDS;
  localparam int unsigned LOSS_MARGIN = 40;
  localparam int unsigned WARMUP = 2000;
  localparam int unsigned WINDOW = 3000;
  localparam int unsigned MSG_SLOTS = 5;

  function new(c2c_env env);
    super.new(env, "ct_loss");
  endfunction

  task automatic window(output longint unsigned n[2]);
    longint unsigned s[2];
    for (int d = 0; d < 2; d++) s[d] = env.model.total_delivered(d);
    env.lane_cycles(WINDOW);
    for (int d = 0; d < 2; d++) n[d] = env.model.total_delivered(d) - s[d];
  endtask

  virtual task body();
    longint unsigned n_a[2];
    longint unsigned n_b[2];
    longint unsigned n_c[2];
    longint unsigned s  [2];
    // The lane interfaces clear their knobs at time 0: set the delay after the first cycle.
    env.lane_cycles(1);
    for (int d = 0; d < 2; d++) env.lane[d].delay_words = DELAY_WORDS;
    bring_up(0);
    fork
      begin
        env.keep_fed(8, MSG_SLOTS, MSG_SLOTS, '1, 0);
      end
    join_none
    env.lane_cycles(WARMUP);
    window(n_a);
    for (int d = 0; d < 2; d++) s[d] = env.model.total_delivered(d);
    fork
      place(0, 1, last_row_block(), 0);
      place(1, 1, last_row_block(), 0);
    join
    env.lane_cycles(WINDOW);
    for (int d = 0; d < 2; d++) n_b[d] = env.model.total_delivered(d) - s[d];
    window(n_c);
    env.stop_feeding();
    for (int d = 0; d < 2; d++) begin
      real clean;
      real rate;
      real loss;
      clean = real'(n_a[d] + n_c[d]) / 2.0;
      rate  = clean / real'(WINDOW);
      loss  = (clean - real'(n_b[d])) / rate;
      $display("MEASURED %s dir%0d_clean_msgs_per_lane_cycle %0.3f", name, d, rate);
      $display("MEASURED %s dir%0d_loss_lane_cycles %0.1f (windows %0d %0d %0d, round trip %0d)",
               name, d, loss, n_a[d], n_b[d], n_c[d], RT);
      if ((env.cfg == gys_cfg_pkg::CFG_SOCKET) && (loss > real'(RT + LOSS_MARGIN))) begin
        $fatal(1, "%s: direction %0d: one bad flit lost %0.1f lane cycles, target at most %0d",
               name, d, loss, RT + LOSS_MARGIN);
      end
    end
  endtask
endclass
