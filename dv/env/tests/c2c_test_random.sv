// c2c_test_random: constrained-random traffic both ways over random lane skew. Each round
// queues, per direction, constrained-random message streams (c2c_msg_stream: length, size
// range, VC mix, poison rate and ingress gaps drawn per stream) until 150 messages are queued;
// the egress backpressure is random per end.
class c2c_test_random extends c2c_test_base;
  localparam int unsigned MSGS_PER_ROUND = 150;
  localparam int unsigned MAX_GAP_PCT = 40;

  function new(c2c_env env);
    super.new(env, "random");
  endfunction

  virtual task body();
    bring_up(1);
    for (int d = 0; d < 2; d++) begin
      env.mon[d].stall_pct = $urandom_range(60, 0);
    end
    for (int round = 0; round < 4; round++) begin
      for (int d = 0; d < 2; d++) begin
        int unsigned queued;
        queued = env.drv[d].backlog();
        while (env.drv[d].backlog() < queued + MSGS_PER_ROUND) env.send_stream(d, MAX_GAP_PCT);
      end
      env.lane_cycles($urandom_range(3000, 500));
    end
  endtask
endclass
