// c2c_test_far_reset_stagger: the block reset of end A of far_reset, with A's transmit lanes
// going down before it one after another, STAGGER_CYCLES lane cycles apart in a random order
// (a PHY whose lanes drop at different times as its reset reaches them), and A's block reset
// LOST_WAIT lane cycles after the last, time enough for the sideband to carry a request. B's
// receive lanes lose signal and lock a few lane cycles apart, so each of B's lane failures but
// the last comes while other lanes still have lock. It is a lost link all the same: B must
// send no repair request for any of these lanes (its reports wait until no lane has failed
// for 64 lane cycles, and by then no lane has lock), and the checks of far_reset follow: no
// far-end failure at A, no failed lane and full width at both ends, the traffic after the
// relink delivered exactly. The lanes come back while A is still in reset.
class c2c_test_far_reset_stagger extends c2c_test_far_reset;
  localparam int unsigned STAGGER_CYCLES = 6;
  localparam int unsigned LOST_WAIT = 4000;

  function new(c2c_env env);
    super.new(env, "far_reset_stagger");
  endfunction

  virtual task automatic lanes_down();
    int unsigned order[gys_pkg::MAX_PHY];
    for (int unsigned p = 0; p < env.num_phy; p++) order[p] = p;
    // A random order of the lanes (Fisher-Yates over the environment's draws).
    for (int unsigned i = env.num_phy - 1; i > 0; i--) begin
      int unsigned j;
      int unsigned x;
      j = env.pick(i + 1);
      x = order[i];
      order[i] = order[j];
      order[j] = x;
    end
    for (int unsigned i = 0; i < env.num_phy; i++) begin
      env.lane[0].dead[order[i]] = 1'b1;
      $display("%s: A's transmit lane %0d down", name, order[i]);
      env.lane_cycles(STAGGER_CYCLES);
    end
    env.lane_cycles(LOST_WAIT);
  endtask

  virtual task automatic lanes_back();
    for (int unsigned p = 0; p < env.num_phy; p++) env.lane[0].dead[p] = 1'b0;
  endtask
endclass
