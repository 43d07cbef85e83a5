// c2c_test_reg_qos: the token-bucket rates (TUNE QOS_RATE[v], effect refill) with two VCs of
// end A kept full with four-slot messages and rates low enough that the tokens, not the link,
// limit them: RATE0 and RATE1 in 1/256 slot per core cycle. The model predicts the delivered
// slots per core cycle of each VC over a window (rate / 256, within a tenth) and so their
// shares; then the rates are swapped and the shares follow.
class c2c_test_reg_qos extends c2c_test_reg_base;
  localparam int unsigned RATE_HI = 24;
  localparam int unsigned RATE_LO = 8;
  localparam int unsigned WINDOW = 40_000;  // lane cycles
  localparam real LANE_PS = 2560.0;
  localparam real CORE_PS = 2000.0;

  function new(c2c_env env);
    super.new(env, "reg_qos");
  endfunction

  task automatic measure(int unsigned r0, int unsigned r1, string what);
    longint unsigned d0, d1;
    real cycles, s0, s1;
    tune(16'h0160, {4'd0, 12'd64, 16'(r0)}, 0);
    tune(16'h0164, {4'd0, 12'd64, 16'(r1)}, 0);
    env.lane_cycles(5000);  // the buckets settle
    d0 = env.model.delivered[0][0];
    d1 = env.model.delivered[0][1];
    env.lane_cycles(WINDOW);
    cycles = WINDOW * LANE_PS / CORE_PS;
    s0 = 4.0 * (env.model.delivered[0][0] - d0) / cycles;
    s1 = 4.0 * (env.model.delivered[0][1] - d1) / cycles;
    $display("MEASURED %s %s_slots_per_core_cycle %0.4f %0.4f for %0.4f %0.4f", name, what, s0, s1,
             r0 / 256.0, r1 / 256.0);
    if ((s0 < 0.9 * r0 / 256.0) || (s0 > 1.1 * r0 / 256.0) || (s1 < 0.9 * r1 / 256.0) ||
        (s1 > 1.1 * r1 / 256.0)) begin
      $fatal(1, "%s: %s: VC0 %0.4f and VC1 %0.4f slots per core cycle, rates %0d and %0d /256",
             name, what, s0, s1, r0, r1);
    end
  endtask

  virtual task body();
    bring_up(1);
    fork
      begin : feed
        forever begin
          for (int v = 0; v < 2; v++) begin
            while (env.drv[0].pending[v].size() < 4) env.drv[0].push(env.make_msg(v, 64, 0));
          end
          env.lane_cycles(1);
        end
      end
    join_none
    measure(RATE_HI, RATE_LO, "hi_lo");
    measure(RATE_LO, RATE_HI, "lo_hi");
    disable feed;
    tune(16'h0160, {4'd0, 12'd64, 16'd96}, 0);
    tune(16'h0164, {4'd0, 12'd64, 16'd96}, 0);
    report_regs();
  endtask
endclass
