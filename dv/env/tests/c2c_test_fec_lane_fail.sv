// c2c_test_fec_lane_fail: FEC mode (+fec=1) with the lanes going down under full load both
// ways. FEC page: the verdict of a copy whose last row has already left still comes out one
// lane cycle after that row, whatever the lanes do in that cycle; the block's assertions hold
// for legal input. ROUNDS rounds, each ended by CMD.CLEAR_FAILED at A (the next round starts at
// full width). Test fec_lane_fail: per round, single wire bit errors GAP lane cycles apart per
// direction on random lanes in use, at the reset BIP_THRESH (4), until a lane has failed: FEC
// corrects every flit, and a lane that takes two errors in one AM interval (six errored BIP
// bits) fails by BIP and the link retrains on the spare. Test fec_lane_death: no bit error;
// per round a lane in use of direction A to B dies (random blocks, no signal) and the link
// retrains without it; the lane is alive again before the clear. Expected: no assertion
// fires, every message is delivered exactly once, the flits the lane models took whole in FEC
// mode are the encoder's.
class c2c_test_fec_lane_fail extends c2c_test_fec_base;
  bit death;
  localparam longint unsigned GAP = 150;
  localparam int unsigned ERRORS = 40;  // per direction and round at most
  localparam int unsigned ROUNDS = 6;
  localparam longint unsigned PLACE_WAIT = 200;  // lane cycles before an error is given up

  static function string variant_name(bit death);
    if (death) return "fec_lane_death";
    return "fec_lane_fail";
  endfunction

  function new(c2c_env env, bit death);
    super.new(env, variant_name(death), 0);
    this.death = death;
  endfunction

  // The most lanes failed at either end.
  function int unsigned failed_max();
    int unsigned n;
    n = 0;
    for (int e = 0; e < 2; e++)
    if ($countones(env.probe[e].lane_failed) > n) n = $countones(env.probe[e].lane_failed);
    return n;
  endfunction

  // Single wire bit errors of direction d, GAP lane cycles apart, on random lanes (a lane not
  // in use never takes one: the request is withdrawn after PLACE_WAIT lane cycles), until a
  // lane has failed at either end.
  task automatic place_errors(int d, inout int unsigned placed);
    for (int unsigned i = 0; i < ERRORS; i++) begin
      int unsigned p;
      longint unsigned placed0;
      longint unsigned t;
      if (failed_max() != 0) break;
      p = env.pick(env.num_phy);
      placed0 = env.lane[d].fec_err_placed[p];
      env.lane[d].fec_err_len[p] = 1;
      env.lane[d].fec_err_bit[p] = -1;
      env.lane[d].fec_err_req[p]++;
      t = 0;
      while ((env.lane[d].fec_err_placed[p] == placed0) && (t < PLACE_WAIT)) begin
        env.lane_cycles(1);
        t++;
      end
      if (env.lane[d].fec_err_placed[p] == placed0) env.lane[d].fec_err_req[p] = 0;
      else placed++;
      env.lane_cycles(GAP);
    end
  endtask

  virtual task body();
    int unsigned placed[2];
    need_fec();
    env.lane_cycles(1);
    for (int d = 0; d < 2; d++) env.lane[d].delay_words = 1;
    bring_up(1);
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    fork
      begin
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(1000);
    placed[0] = 0;
    placed[1] = 0;
    for (int r = 0; r < int'(ROUNDS); r++) begin
      if (!death) begin
        fork
          place_errors(0, placed[0]);
          place_errors(1, placed[1]);
        join
        if (failed_max() == 0) $fatal(1, "%s: round %0d: no lane failed by BIP", name, r);
        // The lane fails at an AM and the link retrains
        env.lane_cycles(3000);
      end else begin
        int unsigned p;
        longint unsigned took;
        bit down;
        p = env.used_lane(0, env.pick(1 << env.probe[0].tx_width));
        env.lane_cycles(env.pick(300));
        env.lane[0].dead[p] = 1'b1;
        $display("[%0t] %s: lane %0d of direction 0 dies", $time, name, p);
        env.wait_relink(2000, 20_000, took, down);
        $display("MEASURED %s death_%0d_relink_lane_cycles %0d", name, r, took);
        env.lane_cycles(500);
        env.lane[0].dead[p] = 1'b0;
      end
      $display("[%0t] %s: round %0d: LANE_FAILED %b / %b, retrains %0d / %0d", $time, name, r,
               env.probe[0].lane_failed, env.probe[1].lane_failed, env.probe[0].n_retrain,
               env.probe[1].n_retrain);
      // Back to every lane: the next round starts at full width
      cmd(0, gys_reg_pkg::CMD_CLEAR_FAILED);
      wait_up_again($sformatf("clear_%0d", r));
      env.lane_cycles(500);
    end
    $display("MEASURED %s errors_placed %0d %0d retrains %0d %0d", name, placed[0], placed[1],
             env.probe[0].n_retrain, env.probe[1].n_retrain);
    env.lane_cycles(1000);
    env.stop_feeding();
  endtask
endclass
