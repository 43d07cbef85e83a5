// c2c_test_clear_twice: the same lane forced and cleared twice, with the sideband off (train
// unit page: a clear at one end restores the lanes at both ends without the sideband, however
// often it was cleared). Twice: end A fails one of its receive lanes in use (FORCE_FAIL, the
// same lane both times); once the link is back on the spare, 600 to 1,200 lane cycles later,
// A writes CMD.CLEAR_FAILED; CHECK_AT lane cycles after the clear both ends read LANE_FAILED 0
// and are up at the full width in both directions. Traffic both ways, every message
// delivered exactly once.
class c2c_test_clear_twice extends c2c_test_repair_base;
  localparam longint unsigned CHECK_AT = 6000;

  function new(c2c_env env);
    super.new(env, "clear_twice");
  endfunction

  virtual task body();
    logic [31:0] none[2];
    int unsigned lane;
    int unsigned full;
    full = full_width();
    none[0] = 0;
    none[1] = 0;
    bring_up(1);
    sb_off();
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    fork
      begin
        env.keep_fed(2, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(1500);
    lane = env.pick(env.num_phy - 1);
    for (int i = 0; i < 2; i++) begin
      force_fail(0, lane);
      wait_up_again($sformatf("force_fail_%0d", i));
      env.lane_cycles(600 + env.pick(601));
      cmd(0, gys_reg_pkg::CMD_CLEAR_FAILED);
      $display("[%0t] %s: end 0 CLEAR_FAILED (%0d)", $time, name, i);
      env.lane_cycles(CHECK_AT);
      wait_settled($sformatf("clear_%0d", i), none, full, 0);
    end
    env.stop_feeding();
    report_regs();
  endtask
endclass
