// c2c_test_one_vc: one VC alone over a channel with a 160-lane-cycle round trip. With 64-byte
// messages the target at SOCKET is at least 0.68 messages per lane cycle; 80-byte messages take
// two beats at one beat per core cycle, a port bound of 0.64, and are reported against it.
class c2c_test_one_vc extends c2c_test_base;
  localparam real TARGET_64B = 0.68;
  localparam real BOUND_80B = 0.64;
  localparam int unsigned WARMUP = 2000;
  localparam int unsigned WINDOW = 6000;

  function new(c2c_env env);
    super.new(env, "one_vc");
  endfunction

  task automatic measure(int unsigned slots, output real rate);
    longint unsigned start;
    fork
      begin
        int unsigned epoch;
        epoch = env.feed_epoch;
        while (epoch == env.feed_epoch) begin
          while (env.drv[0].backlog() < 16) env.send_random(0, 1, slots, slots, 1, 0);
          env.lane_cycles(1);
        end
      end
    join_none
    env.lane_cycles(WARMUP);
    start = env.model.total_delivered(0);
    env.lane_cycles(WINDOW);
    env.stop_feeding();
    rate = real'(env.model.total_delivered(0) - start) / real'(WINDOW);
    env.wait_drained(50_000);
  endtask

  virtual task body();
    real rate;
    // The lane interfaces clear their knobs at time 0: set the delay after the first cycle.
    env.lane_cycles(1);
    env.lane[0].delay_words = 80;
    env.lane[1].delay_words = 80;
    bring_up(0);
    measure(4, rate);
    $display("MEASURED c2c_one_vc rt160_64B_msgs_per_lane_cycle %0.3f", rate);
    if ((env.cfg == gys_cfg_pkg::CFG_SOCKET) && (rate < TARGET_64B)) begin
      $fatal(1, "one VC, 64-byte messages: %0.3f per lane cycle, target at least %0.2f", rate,
             TARGET_64B);
    end
    measure(5, rate);
    $display("MEASURED c2c_one_vc rt160_80B_msgs_per_lane_cycle %0.3f (port bound %0.2f)", rate,
             BOUND_80B);
  endtask
endclass
