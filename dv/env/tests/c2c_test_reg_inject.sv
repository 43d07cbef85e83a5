// c2c_test_reg_inject: every link-layer injection kind of the INJ block, at each end in turn,
// under full load both ways, spaced so that each error episode closes before the next. The
// model predicts per direction: flit CRC, SEQ and a lane bit flip in a data block's payload
// each one error episode (one NACK, one replay); a NACK drop at the receiver followed by a
// flit CRC error at the sender an episode whose NACK is suppressed and answered by one
// replay-timer expiry; a poison one message of the VC delivered poisoned although sent clean.
// INJ_COUNT counts the requests; the receivers' IRQ_ERR_RAW shows CRC error and sequence gap,
// the senders' the timer expiry. Counters: INJ_POISON of VC 0 and INJ_BIT_FLIP of each lane,
// the injections this test made at each end.
class c2c_test_reg_inject extends c2c_test_reg_base;
  // Lane cycles between injections: the longest episode, a suppressed NACK, closes after the
  // replay timer (1024 core cycles, 800 lane cycles) and the replay.
  localparam int unsigned SPACING = 2500;

  function new(c2c_env env);
    super.new(env, "reg_inject");
  endfunction

  virtual task body();
    int unsigned flip_lane[2];
    bring_up(1);
    // After the bring-up: the block reset clears the model.
    env.model.inj_predicted = 1;
    for (int d = 0; d < 2; d++) begin
      env.regs[d].check_wr(16'h0500, '1);  // clear the bring-up's causes
    end
    fork
      begin : feed
        // No poison from the driver: the injected one must be the only poisoned message.
        env.keep_fed(4, 1, 5, '1, 0);
      end
    join_none
    env.lane_cycles(2000);
    for (int d = 0; d < 2; d++) begin
      inject(d, gys_reg_pkg::INJ_FLIT_CRC);
      env.model.episodes[d]++;
      env.lane_cycles(SPACING);
      inject(d, gys_reg_pkg::INJ_SEQ);
      env.model.episodes[d]++;
      env.lane_cycles(SPACING);
      // The far end suppresses its next NACK; this end's next data flit is corrupted.
      inject(1 - d, gys_reg_pkg::INJ_NACK_DROP);
      inject(d, gys_reg_pkg::INJ_FLIT_CRC);
      env.model.episodes[d]++;
      env.model.nack_drops[d]++;
      env.model.pred_timer[d]++;
      env.lane_cycles(SPACING);
      // Bit 40 of the 66-bit word: payload, in a data block under this load.
      flip_lane[d] = env.pick(env.num_phy - 1);
      inject(d, gys_reg_pkg::INJ_BIT_FLIP, flip_lane[d], 40);
      env.model.episodes[d]++;
      env.lane_cycles(SPACING);
      inject(d, gys_reg_pkg::INJ_POISON, 0, 0, 0);
      env.model.poison_allow[d][0]++;
      env.lane_cycles(SPACING);
    end
    env.stop_feeding();
    env.wait_drained(200_000);
    for (int d = 0; d < 2; d++) begin
      logic [31:0] v;
      rd(d, 16'h060C, v);  // INJ_COUNT: the model's count
      // Each end received errors (CRC, gap) and had a NACK suppressed (timer expiry).
      expect_irq(d, 16'h0500, 32'h8003, "CRC error, sequence gap and replay timer expiry");
    end
    report_regs();
    // One poison injection on VC 0 and one bit flip on flip_lane at each end, each applied
    // once (under full load the poisoned VC has messages, the lane words flow).
    if (env.cnt != null) begin
      for (int d = 0; d < 2; d++) begin
        env.cnt.xp.exact(d, P_INJ_POISON, 0, 1, "one poison injected on VC 0");
        env.cnt.xp.range_all(d, P_INJ_BIT_FLIP, 0, 0, "no bit flip injected on the lane");
        env.cnt.xp.exact(d, P_INJ_BIT_FLIP, flip_lane[d], 1, "one bit flip injected on the lane");
      end
    end
  endtask
endclass
