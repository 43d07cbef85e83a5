// c2c_test_reg_timer: a shorter replay timer (TUNE REPLAY_TIMER, effect next start) with the
// standalone ACKs of end B suppressed (INJ ACK_DROP, REPEAT) while end A sends in bursts and
// end B sends no data, so every ACK of B is standalone. End B's standalone credit flits would
// carry the ACK too (every flit but the null idle carries it): its credit timer and credit-flit
// thresholds are set out of reach. A burst whose last ACK is dropped leaves flits outstanding
// at A until its timer expires: the model asks for timer expiries at A, replays only with a
// cause (a retrain included), and every message delivered once and in order. A block reset
// ends the test with traffic both ways.
class c2c_test_reg_timer extends c2c_test_reg_base;
  localparam int unsigned TIMER = 256;  // lane cycles

  function new(c2c_env env);
    super.new(env, "reg_timer");
  endfunction

  virtual task body();
    longint unsigned expiries;
    bring_up(1);
    env.regs[1].check_wr(16'h010C, 32'hFFFF);
    for (int v = 0; v < int'(env.num_vcs); v++) begin
      logic [15:0] a;
      a = 16'(16'h01A0 + 4 * v);
      env.regs[1].check_wr(a, {5'd0, 11'h7FF, env.regs[1].model.find(a).mirror[15:0]});
    end
    tune(16'h0100, TIMER);
    // Replays by the timer resend flits the receiver already has: duplicates, no NACK.
    env.model.unpredicted_errors = 1;
    env.model.lane_loss = 1;
    inject(1, gys_reg_pkg::INJ_ACK_DROP, 0, 0, 0, 1);
    for (int i = 0; i < 12; i++) begin
      env.send_random(0, 4, 1, 5, '1, 0);
      env.wait_drained(50_000);
      env.lane_cycles(3 * TIMER);
    end
    inject_stop(1);
    expiries = env.probe[0].n_timer;
    $display("MEASURED %s timer_expiries %0d", name, expiries);
    if (expiries == 0) $fatal(1, "%s: no replay-timer expiry with ACKs suppressed", name);
    expect_irq(0, 16'h0500, 32'h8000, "replay timer expiry");
    bring_up(0);
    env.send_random(0, 40, 1, 5, '1, 10);
    env.send_random(1, 40, 1, 5, '1, 10);
    report_regs();
  endtask
endclass
