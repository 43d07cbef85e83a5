// c2c_test_ct_mode: the receive mode changed across link resets. Up in store-and-forward at
// both ends: load with straddled flit errors, no abort allowed. RX_CTRL.CUT_THROUGH written 1
// and applied at both ends with the link up: LINK_STATUS.CUT_THROUGH stays 0 (a link-reset
// field). A link reset (CONTROL.LINK_DISABLE set, then cleared) on a drained link: both ends
// now report cut-through, and load with flit errors gives aborts (at least one per
// direction). RX_CTRL written 0 and another link reset: store-and-forward again, and load with
// flit errors gives no abort. Every message once and in order throughout; the credit counts
// restart at each link reset.
class c2c_test_ct_mode extends c2c_test_ct_base;
  localparam int unsigned FLITS = 4;
  localparam longint unsigned DOWN_MAX = 1000;
  localparam longint unsigned UP_MAX = 200_000;
  localparam logic [15:0] R_CONTROL = 16'h0020;

  function new(c2c_env env);
    super.new(env, "ct_mode", 0, 0);
  endfunction

  // A phase of load with flit errors, drained and quiet at its end.
  task automatic phase(string what);
    longint unsigned a0;
    longint unsigned a1;
    a0 = env.ct.total(0);
    a1 = env.ct.total(1);
    load_with_errors(FLITS, last_row_block());
    env.wait_drained(200_000);
    env.lane_cycles(c2c_env::QUIET_CYCLES);
    $display("MEASURED %s %s_aborts %0d %0d", name, what, env.ct.total(0) - a0, env.ct.total(1
             ) - a1);
    if (env.ct_req[0] && env.ct_req[1] && ((env.ct.total(
            0
        ) == a0) || (env.ct.total(
            1
        ) == a1))) begin
      $fatal(1, "%s: %s: cut-through at both ends, but %0d and %0d aborts", name, what,
             env.ct.total(0) - a0, env.ct.total(1) - a1);
    end
  endtask

  // Both ends' RX_CTRL to the mode, applied with the link up: the status keeps the old mode
  // until the link reset that follows.
  task automatic change(bit ct);
    longint unsigned t;
    bit old[2];
    for (int e = 0; e < 2; e++) old[e] = env.ct_req[e];
    env.set_ct(ct, ct);
    for (int e = 0; e < 2; e++) env.ct_write_end(e, 1);
    // Not in effect yet
    env.set_ct(old[0], old[1]);
    env.check_ct_status();
    env.set_ct(ct, ct);
    for (int e = 0; e < 2; e++) env.regs[e].check_wr(R_CONTROL, 32'h1);
    t = 0;
    while (env.probe[0].lanes_up || env.probe[1].lanes_up) begin
      env.lane_cycles(1);
      t++;
      if (t > DOWN_MAX) $fatal(1, "%s: lanes still up %0d cycles after LINK_DISABLE", name, t);
    end
    env.lane_cycles(100);
    env.ct_expect();
    env.model.link_reset();
    for (int e = 0; e < 2; e++) env.regs[e].check_wr(R_CONTROL, 32'h0);
    env.wait_link_up(UP_MAX, t);
    $display("MEASURED %s relink_to_%s_lane_cycles %0d", name, ct ? "ct" : "saf", t);
    env.check_ct_status();
  endtask

  virtual task body();
    bring_up(1);
    env.check_ct_status();
    phase("saf");
    change(1);
    phase("ct");
    change(0);
    phase("saf_again");
  endtask
endclass
