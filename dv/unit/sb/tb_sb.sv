// tb_sb: sideband unit bench: two gys_sb (ends A and B) on core clocks with a frequency offset
// and a random phase, joined by a channel model per direction.
//
// Function: the core clock of B runs PPM parts per million slower than A's and starts at a
//           random phase; each end has its own reset. The classes of sb_tb_pkg drive and check
//           everything; the test is chosen by +test=NAME. Prints TEST PASSED when the reference
//           model saw no error.
// Latency:  none.
// Handshakes: none.
module tb_sb #(
    parameter int unsigned CONFIG = 0
);
  import sb_tb_pkg::*;

  localparam int unsigned NUM_LANES = gys_cfg_pkg::NUM_LANES_TAB[CONFIG];
  localparam int unsigned NUM_VCS = gys_cfg_pkg::NUM_VCS_TAB[CONFIG];
  localparam logic [7:0] CFG_ID = gys_pkg::cfg_id(NUM_VCS, NUM_LANES);
  localparam real PERIOD_A_PS = 2000.0;
  localparam real PPM = 300.0;
  localparam real PERIOD_B_PS = PERIOD_A_PS * (1.0 + PPM / 1.0e6);

  if (!(CONFIG < gys_cfg_pkg::NUM_CFGS)) begin : g_bad_param
    $error("tb_sb: CONFIG out of range");
  end

  logic clk_a = 1'b0;
  logic clk_b = 1'b0;
  int unsigned phase_ps;

  initial begin
    phase_ps = $urandom_range(1999);
    fork
      forever #(PERIOD_A_PS / 2.0 * 1ps) clk_a = ~clk_a;
      begin
        #(phase_ps * 1ps);
        forever #(PERIOD_B_PS / 2.0 * 1ps) clk_b = ~clk_b;
      end
    join_none
  end

  sb_end_if ea (.clk(clk_a));
  sb_end_if eb (.clk(clk_b));
  sb_wire_if w_ab ();
  sb_wire_if w_ba ();

  gys_sb #(
      .NUM_LANES(NUM_LANES),
      .CFG_ID   (CFG_ID)
  ) u_a (
      .i_clk              (clk_a),
      .i_rst_n            (ea.rst_n),
      .o_sb_clk           (w_ab.tx_clk),
      .o_sb_data          (w_ab.tx_data),
      .i_sb_clk           (w_ba.rx_clk),
      .i_sb_data          (w_ba.rx_data),
      .i_req_valid        (ea.req_valid),
      .i_req              (ea.req),
      .o_rsp_valid        (ea.rsp_valid),
      .o_rsp              (ea.rsp),
      .i_win_valid        (ea.win_valid),
      .i_win_req          (ea.win_req),
      .o_win_rsp_valid    (ea.win_rsp_valid),
      .o_win_rsp          (ea.win_rsp),
      .o_rmt_req_valid    (ea.rmt_req_valid),
      .i_rmt_req_ready    (ea.rmt_req_ready),
      .o_rmt_req          (ea.rmt_req),
      .i_rmt_rsp_valid    (ea.rmt_rsp_valid),
      .i_rmt_rsp          (ea.rmt_rsp),
      .i_local_param      (ea.local_param),
      .o_far_param        (ea.far_param),
      .o_far_param_valid  (ea.far_param_valid),
      .i_fail_report_valid(ea.fail_valid),
      .i_fail_report_lane (ea.fail_lane),
      .i_fail_report_lsg  (ea.fail_lsg),
      .o_far_fail_valid   (ea.far_fail_valid),
      .o_far_fail_lane    (ea.far_fail_lane),
      .o_far_fail_lsg     (ea.far_fail_lsg),
      .i_irq_raw          (ea.irq_raw),
      .o_far_irq_raw      (ea.far_irq_raw),
      .i_inj_crc          (ea.inj_crc),
      .o_irq              (ea.irq),
      .o_evt              (ea.evt)
  );

  gys_sb #(
      .NUM_LANES(NUM_LANES),
      .CFG_ID   (CFG_ID)
  ) u_b (
      .i_clk              (clk_b),
      .i_rst_n            (eb.rst_n),
      .o_sb_clk           (w_ba.tx_clk),
      .o_sb_data          (w_ba.tx_data),
      .i_sb_clk           (w_ab.rx_clk),
      .i_sb_data          (w_ab.rx_data),
      .i_req_valid        (eb.req_valid),
      .i_req              (eb.req),
      .o_rsp_valid        (eb.rsp_valid),
      .o_rsp              (eb.rsp),
      .i_win_valid        (eb.win_valid),
      .i_win_req          (eb.win_req),
      .o_win_rsp_valid    (eb.win_rsp_valid),
      .o_win_rsp          (eb.win_rsp),
      .o_rmt_req_valid    (eb.rmt_req_valid),
      .i_rmt_req_ready    (eb.rmt_req_ready),
      .o_rmt_req          (eb.rmt_req),
      .i_rmt_rsp_valid    (eb.rmt_rsp_valid),
      .i_rmt_rsp          (eb.rmt_rsp),
      .i_local_param      (eb.local_param),
      .o_far_param        (eb.far_param),
      .o_far_param_valid  (eb.far_param_valid),
      .i_fail_report_valid(eb.fail_valid),
      .i_fail_report_lane (eb.fail_lane),
      .i_fail_report_lsg  (eb.fail_lsg),
      .o_far_fail_valid   (eb.far_fail_valid),
      .o_far_fail_lane    (eb.far_fail_lane),
      .o_far_fail_lsg     (eb.far_fail_lsg),
      .i_irq_raw          (eb.irq_raw),
      .o_far_irq_raw      (eb.far_irq_raw),
      .i_inj_crc          (eb.inj_crc),
      .o_irq              (eb.irq),
      .o_evt              (eb.evt)
  );

  initial begin
    sb_env  env;
    sb_test t;
    string  name;
    if (!$value$plusargs("test=%s", name)) name = "rmt";
    if (!sb_pkt::self_check()) $fatal(1, "tb_sb: CRC-16 of the bench disagrees with the unit page");
    ea.rst_n = 1'b0;
    eb.rst_n = 1'b0;
    env = new(ea, eb, w_ab, w_ba, NUM_LANES);
    // A receiver in reset misses frames: its monitor too.
    env.mon_rx[0].armed = 1'b0;
    env.mon_rx[1].armed = 1'b0;
    env.run();
    if ($test$plusargs("trace")) begin
      env.mon_rx[0].trace = 1'b1;
      env.mon_rx[1].trace = 1'b1;
      env.mon_tx[1].trace = 1'b1;
    end
    // Resets released apart, each on its own clock.
    repeat (8) @(posedge clk_a);
    ea.rst_n <= 1'b1;
    env.mon_rx[1].armed = 1'b1;
    repeat ($urandom_range(300)) @(posedge clk_b);
    eb.rst_n <= 1'b1;
    env.mon_rx[0].armed = 1'b1;
    repeat (4) @(posedge clk_a);
    $display("tb_sb: CONFIG=%0d test %s, B slower by %0.0f ppm, phase %0d ps", CONFIG, name, PPM,
             phase_ps);
    t = new(env, name);
    t.run();
    if (env.model.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", env.model.errors);
    $finish;
  end


  // Watchdog: a run that hangs fails.
  initial begin
    #(200ms);
    $display("TEST FAILED: watchdog");
    $finish;
  end
endmodule
