// c2c_test_crc_error: both directions under full load, with one payload bit of a data block
// flipped on a random active lane several times per direction, each far enough from the last
// that the receiver has closed the previous error episode. The model predicts one NACK and one
// replay run per flip, and every message delivered exactly once and in order.
class c2c_test_crc_error extends c2c_test_base;
  localparam int unsigned FLIPS = 4;
  // Lane cycles between flips of one direction: an episode (NACK, replay) closes within a few
  // hundred lane cycles, also at TESTCHIP's two lanes.
  localparam int unsigned SPACING = 1500;

  function new(c2c_env env);
    super.new(env, "crc_error");
  endfunction

  virtual task body();
    int unsigned num_lanes;
    num_lanes = env.num_phy - 1;
    bring_up(1);
    fork
      begin
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(2000);
    for (int i = 0; i < int'(FLIPS); i++) begin
      for (int d = 0; d < 2; d++) begin
        // Logical lanes map to the lowest physical lanes after a clean initialization.
        env.lane[d].flip_data_req[env.pick(num_lanes)] = 1;
        env.model.episodes[d]++;
      end
      env.lane_cycles(SPACING);
    end
    env.stop_feeding();
  endtask
endclass
