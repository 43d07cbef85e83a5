// c2c_test_ber: both directions under load with random bit errors on every active lane at a
// programmed rate. Errors hit data and control blocks alike (sync headers, AMs, SKIPs, TS),
// so the number of error episodes is not predicted: the checks are that every message is
// delivered exactly once and in order, that the credit balances, and that each end replayed at
// least once and no more often than the far end's receiver had errors to answer.
class c2c_test_ber extends c2c_test_base;
  localparam int unsigned BER_PPM = 2;  // bit errors per million bits on each lane
  localparam int unsigned ERROR_CYCLES = 8000;
  localparam longint unsigned MIN_FLIPS = 4;  // per direction
  localparam int unsigned MAX_EXTRA = 40;  // extra windows of ERROR_CYCLES / 4 at most

  function new(c2c_env env);
    super.new(env, "ber");
  endfunction

  function bit enough_flips(int unsigned num_lanes);
    for (int d = 0; d < 2; d++) begin
      longint unsigned flipped;
      flipped = 0;
      for (int p = 0; p < int'(num_lanes); p++) flipped += env.lane[d].bits_flipped[p];
      if (flipped < MIN_FLIPS) return 0;
    end
    return 1;
  endfunction

  virtual task body();
    int unsigned num_lanes;
    num_lanes = env.num_phy - 1;
    bring_up(1);
    env.model.unpredicted_errors = 1;
    fork
      begin
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(1000);
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < int'(num_lanes); p++) env.lane[d].ber_ppm[p] = BER_PPM;
    end
    env.lane_cycles(ERROR_CYCLES);
    // At this rate a direction may see no flip at all in the window (TESTCHIP: about two
    // expected); the errors stay on, a window at a time, until each direction has had
    // MIN_FLIPS, so that the replay check has errors to answer.
    for (int w = 0; (w < int'(MAX_EXTRA)) && !enough_flips(num_lanes); w++) begin
      env.lane_cycles(ERROR_CYCLES / 4);
    end
    for (int d = 0; d < 2; d++) begin
      for (int p = 0; p < int'(num_lanes); p++) env.lane[d].ber_ppm[p] = 0;
    end
    env.stop_feeding();
    for (int d = 0; d < 2; d++) begin
      longint unsigned flipped;
      flipped = 0;
      for (int p = 0; p < int'(num_lanes); p++) flipped += env.lane[d].bits_flipped[p];
      $display("MEASURED c2c_ber dir%0d_bits_flipped %0d", d, flipped);
    end
  endtask
endclass
