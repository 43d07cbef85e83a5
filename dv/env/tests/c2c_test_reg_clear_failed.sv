// c2c_test_reg_clear_failed: the repair test carried on by CMD.CLEAR_FAILED under full load:
// after the forced lane failure the failed-lane set empties (LANE_FAILED zero), the link
// retrains at the widest width, both ends at equal widths, and no message is lost or
// duplicated.
class c2c_test_reg_clear_failed extends c2c_test_reg_repair;
  function new(c2c_env env);
    super.new(env, "reg_clear_failed");
    do_clear = 1;
  endfunction
endclass
