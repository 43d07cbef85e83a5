// c2c_test_ct_two_bad: cut-through at both ends, full load; per direction ROUNDS times two new
// flits in a row hit (the first one straddled into by a message with a whole beat of slots in
// the flit before, both in the last row's first block). The second fails inside the episode
// the first opened: one NACK and one replay run for the pair.
// Expected: the messages of both flits whose egress began are aborted and come again whole and
// in order after the one replay; at least one abort per direction.
class c2c_test_ct_two_bad extends c2c_test_ct_base;
  localparam int unsigned ROUNDS = 4;

  function new(c2c_env env);
    super.new(env, "ct_two_bad");
  endfunction

  virtual task body();
    bring_up(1);
    fork
      begin
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(2000);
    for (int i = 0; i < int'(ROUNDS); i++) begin
      fork
        place(0, 2, last_row_block(), 1, 1, -1, 1, beat_slots());
        place(1, 2, last_row_block(), 1, 1, -1, 1, beat_slots());
      join
      env.lane_cycles(SPACING);
    end
    env.stop_feeding();
    for (int d = 0; d < 2; d++) begin
      for (int i = 0; i + 1 < env.lane[d].ct_placed_ord.size(); i += 2) begin
        if (env.lane[d].ct_placed_ord[i+1] != env.lane[d].ct_placed_ord[i] + 1) begin
          $fatal(1, "%s: dir %0d: flits %0d and %0d hit: not in a row", name, d,
                 env.lane[d].ct_placed_ord[i], env.lane[d].ct_placed_ord[i+1]);
        end
      end
    end
  endtask

  virtual task run();
    super.run();
    for (int d = 0; d < 2; d++) need_aborts(d, 1);
  endtask
endclass
