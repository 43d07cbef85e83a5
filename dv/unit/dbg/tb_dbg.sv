// tb_dbg: debug-unit testbench: gys_dbg for configuration CONFIG (gys_cfg_pkg tables) with
// the class-based environment of dbg_tb_pkg.
//
// Function: core clock 500 MHz; lane clock near 390.625 MHz with a per-seed period offset and
//           phase, asynchronous to the core, and a stop input for the retrain test. CONFIG 1
//           runs the counters at a short width (16 bits) so the overflow test can wrap them.
//           Runs the test named by +test= (all when absent), prints TEST PASSED when no check
//           failed.
// Latency:  none.
// Handshakes: those of gys_dbg.
module tb_dbg #(
    parameter int unsigned CONFIG = 0
);
  import dbg_tb_pkg::*;

  localparam int unsigned NUM_LANES = gys_cfg_pkg::NUM_LANES_TAB[CONFIG];
  localparam int unsigned NUM_VCS = gys_cfg_pkg::NUM_VCS_TAB[CONFIG];
  localparam int unsigned TRACE_DEPTH = gys_cfg_pkg::TRACE_DEPTH_TAB[CONFIG];
  localparam int unsigned NUM_COUNTERS = gys_cfg_pkg::NUM_COUNTERS_TAB[CONFIG];
  localparam int unsigned CNT_W = (CONFIG == gys_cfg_pkg::CFG_TESTCHIP) ? 16 : 48;
  localparam int unsigned CORE_HALF = 1000;  // ps
  localparam longint unsigned WATCHDOG = 64'd3_000_000;  // core cycles

  if (!(CONFIG < gys_cfg_pkg::NUM_CFGS)) begin : g_bad_param
    $error("tb_dbg: CONFIG out of range");
  end

  logic            clk_core = 1'b0;
  logic            clk_lane = 1'b0;
  int unsigned     seed;
  int unsigned     lane_half;
  longint unsigned ncyc;

  dbg_core_if cif (.clk(clk_core));
  dbg_lane_if lif (.clk(clk_lane));

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    lane_half = 1280 + $urandom_range(14) - 7;
    $display("tb_dbg: CONFIG %0d seed %0d lane half period %0d ps", CONFIG, seed, lane_half);
    fork
      forever #(CORE_HALF) clk_core = ~clk_core;
      begin
        #($urandom_range(2 * lane_half));
        forever begin
          #(lane_half);
          if (!lif.clk_stop || clk_lane) clk_lane = ~clk_lane;
        end
      end
    join_none
  end

  always @(posedge clk_core) begin
    ncyc++;
    if (ncyc > WATCHDOG) $fatal(1, "tb_dbg: watchdog expired");
  end

  gys_dbg #(
      .NUM_LANES   (NUM_LANES),
      .NUM_VCS     (NUM_VCS),
      .TRACE_DEPTH (TRACE_DEPTH),
      .NUM_COUNTERS(NUM_COUNTERS),
      .AXI_ADDR_W  (48),
      .AXI_ID_W    (4),
      .CNT_W       (CNT_W)
  ) u_dut (
      .i_clk       (clk_core),
      .i_rst_n     (cif.rst_n),
      .i_clk_lane  (clk_lane),
      .i_rst_lane_n(lif.rst_n),
      .i_req_valid (cif.req_valid),
      .i_req       (cif.req),
      .o_rsp_valid (cif.rsp_valid),
      .o_rsp       (cif.rsp),
      .i_evt_core  (cif.evt),
      .i_ctx_core  (cif.ctx),
      .i_evt_lane  (lif.evt),
      .i_ctx_lane  (lif.ctx),
      .i_rtt_valid (lif.rtt_valid),
      .i_rtt       (lif.rtt),
      .o_awvalid   (cif.awvalid),
      .i_awready   (cif.awready),
      .o_awid      (cif.awid),
      .o_awaddr    (cif.awaddr),
      .o_awlen     (cif.awlen),
      .o_awsize    (cif.awsize),
      .o_awburst   (cif.awburst),
      .o_awcache   (cif.awcache),
      .o_awprot    (cif.awprot),
      .o_wvalid    (cif.wvalid),
      .i_wready    (cif.wready),
      .o_wdata     (cif.wdata),
      .o_wstrb     (cif.wstrb),
      .o_wlast     (cif.wlast),
      .i_bvalid    (cif.bvalid),
      .o_bready    (cif.bready),
      .i_bid       (cif.bid),
      .i_bresp     (cif.bresp),
      .o_irq       (cif.irq)
  );

  initial begin
    dbg_env  env;
    dbg_test test;
    string   name;
    cif.rst_n = 1'b0;
    lif.rst_n = 1'b0;
    env = new(cif, lif, NUM_VCS, NUM_LANES, TRACE_DEPTH, NUM_COUNTERS, CNT_W);
    test = new(env);
    env.start();
    repeat (20) @(negedge clk_core);
    cif.rst_n = 1'b1;
    @(negedge clk_lane);
    lif.rst_n = 1'b1;
    repeat (20) @(negedge clk_core);
    if (!$value$plusargs("test=%s", name)) name = "";
    test.run(name);
    env.wait_core(50);
    $display("tb_dbg: %0d register accesses, %0d core and %0d lane events", env.regs.n_access,
             env.evt.n_core_events, env.evt.n_lane_events);
    if (n_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", n_errors);
    $finish;
  end

endmodule
