// lane_test_reset: the block reset of both ends from power-up (random initial state). While
// the reset is applied (from its third cycle, once it has reached the flops and the outputs)
// neither end shows lanes up or a retrain, and after it neither end shows a retrain before its
// lanes are up: the first training after a reset is not a retrain (Unit interfaces, gys_train:
// o_retrain). Then the link comes up on the trained map and carries random traffic both ways.
class lane_test_reset extends lane_test;

  function new(lane_env e, virtual lane_clk_if v, string n);
    super.new(e, v, n);
  endfunction

  function void check_quiet(string what);
    for (int e = 0; e < 2; e++) begin
      if (env.out[e].lanes_up || env.out[e].retrain) begin
        lane_log::fail($sformatf(
                       "end %0d %s: lanes up %0d, retrain %0d in the block reset",
                       e,
                       what,
                       env.out[e].lanes_up,
                       env.out[e].retrain
                       ));
      end
    end
  endfunction

  // The block reset of both ends (reset_ends), checked at every cycle of A from its third.
  task reset_checked(string what);
    fork
      reset_ends();
      begin
        cycles(3);
        repeat (12) begin
          check_quiet(what);
          cycles(1);
        end
      end
    join
  endtask

  // Up again after a reset, with no retrain shown by an end before its lanes are up.
  task wait_up_first(string what);
    int unsigned n;
    bit [1:0] up;
    n = 0;
    up = '0;
    lane_log::phase = {"training after the reset ", what};
    while (up != 2'b11) begin
      cycles(1);
      n++;
      for (int e = 0; e < 2; e++) begin
        if (env.out[e].lanes_up) up[e] = 1'b1;
        if (!up[e] && env.out[e].retrain) begin
          lane_log::fail($sformatf("end %0d: retrain shown before the first link up", e));
        end
      end
      if (n > up_timeout) lane_log::fail($sformatf("link not up after %0d cycles", up_timeout));
    end
    lane_log::note($sformatf("lanes up at both ends after %0d cycles", n));
  endtask

  virtual task run();
    bit [MAXP-1:0] en;
    en = '0;
    for (int q = 0; q < int'(env.nphy); q++) en[q] = 1;
    set_lanes(en, 256, 300);
    set_skew(1);
    reset_checked("from power-up");
    wait_up_first("from power-up");
    check_trained(en);
    traffic(lane_flit_src::SRC_RANDOM, 2000);
    drain();
    check_clean("reset");
    pass();
  endtask

endclass
