// c2c_test_ct_mixed: end A in cut-through, end B in store-and-forward (the ends may differ):
// direction 1 (B to A) is received in cut-through, direction 0 (A to B) in store-and-forward.
// Full load both ways with straddled flit errors in each direction. Expected: LINK_STATUS
// shows each end's own mode; aborts in direction 1 only (at least one), none in direction 0
// (an abort beat there fails at once); every message once and in order both ways.
class c2c_test_ct_mixed extends c2c_test_ct_base;
  localparam int unsigned FLITS = 6;

  function new(c2c_env env);
    super.new(env, "ct_mixed", 1, 0);
  endfunction

  virtual task body();
    bring_up(1);
    env.check_ct_status();
    load_with_errors(FLITS, last_row_block());
  endtask

  virtual task run();
    super.run();
    need_aborts(1, 1);
    if (env.ct.total(0) != 0) $fatal(1, "%s: aborts in the store-and-forward direction", name);
  endtask
endclass
