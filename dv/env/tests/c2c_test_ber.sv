// c2c_test_ber: both directions under load with random bit errors on every active lane at a
// programmed rate. Errors hit data and control blocks alike (sync headers, AMs, SKIPs, TS),
// so the number of error episodes is not predicted: the checks are that every message is
// delivered exactly once and in order, that the credit balances, and that each end replayed at
// least once and no more often than the far end's receiver had errors to answer.
class c2c_test_ber extends c2c_test_base;
  localparam int unsigned BER_PPM = 2;  // bit errors per million bits on each lane
  localparam int unsigned ERROR_CYCLES = 8000;
  localparam int unsigned MAX_EXTRA_WINDOWS = 16;

  function new(c2c_env env);
    super.new(env, "ber");
  endfunction

  virtual task body();
    int unsigned num_lanes;
    int unsigned extra;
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
    // The window holds a few bit errors per direction on average, fewer with two lanes: a
    // seed may flip no bit in a direction, or only bits of blocks that carry no flit. The
    // errors go on until the receiver of each direction has seen a CRC error, so that the
    // replay checks always have an error to answer.
    extra = 0;
    while ((extra < MAX_EXTRA_WINDOWS) && ((env.probe[0].n_crc_err == 0) ||
                                          (env.probe[1].n_crc_err == 0))) begin
      env.lane_cycles(ERROR_CYCLES / 4);
      extra++;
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
