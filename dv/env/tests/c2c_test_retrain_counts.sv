// c2c_test_retrain_counts: the transmit events across retrains under load. Traffic on every VC
// both ways; end 0 writes CMD.SW_RETRAIN N_RETRAINS times, each at a random phase of the
// traffic, and waits for the link to go down and come up again. After the traffic has drained
// and the link is quiet, the counters of both ends (the counter check of every test, with this
// test's events planned first) must equal what the lanes carried, counted by the lane models
// at each channel's entry (Events page: EVT_TX_DATA a data flit sent, first sending or replay;
// EVT_REPLAY_FLIT a data flit resent, a data flit without the next new SEQ; EVT_REPLAY a replay
// run on the wire, started by a resend after a new flit or by a resend that goes back;
// EVT_TX_CTRL and EVT_NACK_SENT the control and NACK flits): exact values, not the lower bounds
// the check otherwise allows after a retrain.
class c2c_test_retrain_counts extends c2c_test_reg_base;
  // A flit the framer starts just before a retrain stops it is dropped in the transmit pipeline:
  // the retrains fall at random phases of the flit grid, enough of them that some do (at
  // TESTCHIP the 16-lane-cycle flit leaves that window in a few of them only).
  localparam int unsigned N_RETRAINS = 6;
  localparam int unsigned GAP_MIN = 600;
  localparam int unsigned GAP_RANGE = 800;
  localparam int unsigned SW_RETRAIN_BIT = 0;

  function new(c2c_env env);
    super.new(env, "retrain_counts");
  endfunction

  virtual task body();
    if (env.cnt == null) $fatal(1, "%s: the counter check is off: the test checks nothing", name);
    env.cnt.pred.tx_wire_exact = 1;
    bring_up(1);
    // A retrain cuts the flits on the lanes: the receivers' replies are not predicted
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    fork
      env.keep_fed(4, 1, 5, '1, 5);
    join_none
    for (int i = 0; i < int'(N_RETRAINS); i++) begin
      env.lane_cycles(GAP_MIN + env.pick(GAP_RANGE));
      cmd(0, SW_RETRAIN_BIT);
      wait_up_again($sformatf("sw_retrain%0d", i));
    end
    env.lane_cycles(GAP_MIN);
    env.stop_feeding();
    for (int d = 0; d < 2; d++) begin
      $display("MEASURED %s dir%0d_wire data %0d new %0d replay_runs %0d ctrl %0d nacks %0d %s",
               name, d, env.lane[d].data_flits_seen, env.lane[d].new_data_seen,
               env.lane[d].replay_runs_seen, c2c_cnt_ctrl(d),
               env.lane[d].ctrl_seen[gys_pkg::CK_NACK], $sformatf("trainings %0d",
                                                                  env.lane[d].trainings_seen));
    end
    report_regs();
  endtask

  // Non-null control flits that entered channel d.
  function longint unsigned c2c_cnt_ctrl(int unsigned d);
    longint unsigned n;
    n = 0;
    for (int k = 1; k < 16; k++) n += env.lane[d].ctrl_seen[k];
    return n;
  endfunction
endclass
