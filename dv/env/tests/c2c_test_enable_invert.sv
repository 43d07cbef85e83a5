// c2c_test_enable_invert: the sequence and checks of enable_return on a clean channel (no skew,
// no bit error) with one wire inverted: the wire into end A (end 0) of the highest lane that B
// (end 1) leaves out of LANE_ENABLE at the block reset, B's transmit to A's receive (TESTCHIP
// lane 2, the spare; SOCKET lane 5); every other wire of both directions is plain. That lane is
// one A never trained: failed at A from the first link on (no TS on it), so A holds no receive
// inversion for it and learns its polarity from inverted TS (protocol page, Training) only in
// the retrain in which B adds the lane and A takes it back (train unit page, Far-end return).
// The highest of the lanes left out is the last one the return takes into use: at TESTCHIP a
// spare left failed costs no width, so only LANE_FAILED and FAIL_REASON show it. Checked as
// enable_return: the first link narrow with the lanes left out failed at A and none at B;
// within RETURN_MAX lane cycles of A's LINK_DISABLE release both ends at full width both ways
// with LANE_FAILED, FAIL_REASON0 and FAIL_REASON1 0, and so to RETURN_MAX; the same after A's
// SW_RETRAIN; every message delivered exactly once, in order and whole. No counters compared
// (c2c_cnt_plan).
class c2c_test_enable_invert extends c2c_test_enable_return;
  function new(c2c_env env);
    super.new(env, "enable_invert");
  endfunction

  virtual task automatic set_channel();
    int unsigned inv;
    // c2c_lane_if clears its controls in an initial block at time 0, the instant this test
    // starts: the wire is set a lane cycle later, so that the clear cannot undo it.
    env.lane_cycles(1);
    inv = 0;
    for (int unsigned p = 0; p < env.num_phy; p++) begin
      if (!b_enable[p]) inv = p;
    end
    // lane[1] carries B's transmit into A's receive
    env.lane[0].invert = '0;
    env.lane[1].invert = '0;
    env.lane[1].invert[inv] = 1'b1;
    $display("%s: clean channel, only the wire of lane %0d into A inverted", name, inv);
  endtask
endclass
