// tb_fec: unit bench of gys_fec, the Reed-Solomon FEC unit (Forward error correction page).
//
// Function: instantiates gys_fec for the bench configuration CONFIG (0: SOCKET, 512-bit rows,
//           8 lanes; 1: TESTCHIP, 128-bit rows, 2 lanes; 2: 1024-bit rows, 8 lanes, the
//           high-rate word), drives the lane clock, samples every output at each rising edge
//           into fec_env and applies the inputs it leaves for the next cycle (nonblocking, so
//           the unit sees them after the edge). The reference codec checks itself before any
//           test. Handshake and verdict assertions at the end.
// Latency:  the bench adds no stage: inputs change after an edge, outputs are sampled at it.
// Handshakes: transmit rows under valid/ready on both sides; receive rows under valid only.
// Plusargs: +test=<name> (enc, inj, dec, lane, off, reset, perf), +seed=<n>, +verbose=<n>.
module tb_fec #(
    parameter int unsigned CONFIG = 0
);
  import fec_ref_pkg::*;
  import fec_tb_pkg::*;

  localparam int unsigned NUM_BENCH_CFGS = 3;
  localparam int unsigned ROW_W_TAB[NUM_BENCH_CFGS] = '{512, 128, 1024};
  localparam int unsigned LANES_TAB[NUM_BENCH_CFGS] = '{8, 2, 8};
  localparam int unsigned ROW_W = ROW_W_TAB[CONFIG];
  localparam int unsigned NUM_LANES = LANES_TAB[CONFIG];
  localparam int unsigned ROWS = FLIT_W / ROW_W;
  localparam int unsigned DEC_MAX_LAT = ROWS + 16;  // the specification's bound
  localparam longint unsigned WATCHDOG = 64'd2_000_000;  // lane cycles for the whole run
  localparam int unsigned SELF_TEST_FLITS = 24;

  if (CONFIG >= NUM_BENCH_CFGS) begin : g_bad_param
    $error("tb_fec: CONFIG out of range");
  end

  logic clk = 1'b0;
  always #1 clk = ~clk;  // lane clock; the bench counts in lane cycles only

  fec_in_t                       in_r;
  fec_out_t                      out_s;

  // Unit ports
  logic                          tx_ready_o;
  logic                          tx_valid_o;
  logic     [    ROW_W-1:0]      tx_row_o;
  logic                          tx_first_o;
  logic                          tx_last_o;
  logic                          rx_valid_o;
  logic     [    ROW_W-1:0]      rx_row_o;
  logic                          rx_first_o;
  logic                          rx_last_o;
  logic                          vrd_valid;
  logic                          vrd_drop;
  logic                          vrd_corr;
  logic                          vrd_uncorr;
  logic     [          3:0]      vrd_nsym;
  logic     [MAX_LANES-1:0][3:0] vrd_lane_sym;
  logic                          inj_pend;
  logic                          inj_done;
  logic                          irq_unc;
  logic                          evt_corr;
  logic                          evt_uncorr;
  logic     [          7:0]      evt_hist;
  logic     [MAX_LANES-1:0][3:0] evt_lane_sym;

  gys_fec #(
      .ROW_W(ROW_W)
  ) u_dut (
      // clock and reset
      .i_clk         (clk),
      .i_rst_n       (in_r.rst_n),
      // mode and widths
      .i_mode        (in_r.mode),
      .i_tx_up       (1'b1),
      .i_tx_width    (gys_pkg::width_e'(in_r.tx_width)),
      .i_rx_width    (gys_pkg::width_e'(in_r.rx_width)),
      // transmit rows from gys_replay (framer form)
      .i_tx_valid    (in_r.tx_valid),
      .o_tx_ready    (tx_ready_o),
      .i_tx_row      (in_r.tx_row[ROW_W-1:0]),
      .i_tx_first    (in_r.tx_first),
      .i_tx_last     (in_r.tx_last),
      // transmit rows to gys_mlane (line form)
      .o_tx_valid    (tx_valid_o),
      .i_tx_ready    (in_r.tx_ready),
      .o_tx_row      (tx_row_o),
      .o_tx_first    (tx_first_o),
      .o_tx_last     (tx_last_o),
      // receive rows from gys_mlane (line form)
      .i_rx_lanes_up (in_r.rx_lanes_up),
      .i_rx_valid    (in_r.rx_valid),
      .i_rx_row      (in_r.rx_row[ROW_W-1:0]),
      .i_rx_first    (in_r.rx_first),
      .i_rx_last     (in_r.rx_last),
      // receive rows to gys_rx_check (framer form) and verdicts
      .o_rx_valid    (rx_valid_o),
      .o_rx_row      (rx_row_o),
      .o_rx_first    (rx_first_o),
      .o_rx_last     (rx_last_o),
      .o_vrd_valid   (vrd_valid),
      .o_vrd_drop    (vrd_drop),
      .o_vrd_corr    (vrd_corr),
      .o_vrd_uncorr  (vrd_uncorr),
      .o_vrd_nsym    (vrd_nsym),
      .o_vrd_lane_sym(vrd_lane_sym),
      // error injection
      .i_inj_req     (in_r.inj_req),
      .i_inj_lane    (in_r.inj_lane),
      .i_inj_pos     (in_r.inj_pos),
      .i_inj_count   (in_r.inj_count),
      .i_inj_val     (in_r.inj_val),
      .o_inj_pend    (inj_pend),
      .o_inj_done    (inj_done),
      // uncorrectable-rate interrupt
      .i_unc_thresh  (in_r.unc_thresh),
      .i_unc_win     (in_r.unc_win),
      .o_irq_unc     (irq_unc),
      // events
      .o_evt_corr    (evt_corr),
      .o_evt_uncorr  (evt_uncorr),
      .o_evt_hist    (evt_hist),
      .o_evt_lane_sym(evt_lane_sym)
  );

  // Sampled outputs, packed for the bench classes
  always_comb begin
    out_s = '0;
    out_s.tx_ready = tx_ready_o;
    out_s.tx_valid = tx_valid_o;
    out_s.tx_row[ROW_W-1:0] = tx_row_o;
    out_s.tx_first = tx_first_o;
    out_s.tx_last = tx_last_o;
    out_s.rx_valid = rx_valid_o;
    out_s.rx_row[ROW_W-1:0] = rx_row_o;
    out_s.rx_first = rx_first_o;
    out_s.rx_last = rx_last_o;
    out_s.vrd_valid = vrd_valid;
    out_s.vrd_drop = vrd_drop;
    out_s.vrd_corr = vrd_corr;
    out_s.vrd_uncorr = vrd_uncorr;
    out_s.vrd_nsym = vrd_nsym;
    out_s.vrd_lane_sym = vrd_lane_sym;
    out_s.inj_pend = inj_pend;
    out_s.inj_done = inj_done;
    out_s.irq_unc = irq_unc;
    out_s.evt_corr = evt_corr;
    out_s.evt_uncorr = evt_uncorr;
    out_s.evt_hist = evt_hist;
    out_s.evt_lane_sym = evt_lane_sym;
  end

  // ---------------------------------------------------------------------------------------
  // Bench
  // ---------------------------------------------------------------------------------------
  fec_env       env;
  fec_test_base test;
  geom_t        geom;
  bit           started = 1'b0;

  initial begin
    int unsigned seed;
    string       err;
    string       name;
    in_r = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    fec_log::seed(seed);
    if (!$value$plusargs("verbose=%d", fec_log::verbose)) fec_log::verbose = 0;
    if (!$value$plusargs("test=%s", name)) name = "dec";
    err = self_test(SELF_TEST_FLITS, seed);
    if (err != "") $fatal(1, "FAIL reference codec self-test:%s", err);
    $display("tb_fec: reference codec self-test passed (%0d flits)", SELF_TEST_FLITS);
    geom.row_w = ROW_W;
    geom.rows = ROWS;
    geom.lanes = NUM_LANES;
    geom.max_lat = DEC_MAX_LAT;
    $display("tb_fec: CONFIG %0d ROW_W %0d NUM_LANES %0d test %s seed %0d", CONFIG, ROW_W,
             NUM_LANES, name, seed);
    env = new(geom);
    case (name)
      "enc": begin
        fec_test_enc tt;
        tt   = new(env);
        test = tt;
      end
      "inj": begin
        fec_test_inj tt;
        tt   = new(env);
        test = tt;
      end
      "dec": begin
        fec_test_dec tt;
        tt   = new(env);
        test = tt;
      end
      "lane": begin
        fec_test_lane tt;
        tt   = new(env);
        test = tt;
      end
      "off": begin
        fec_test_off tt;
        tt   = new(env);
        test = tt;
      end
      "reset": begin
        fec_test_reset tt;
        tt   = new(env);
        test = tt;
      end
      "perf": begin
        fec_test_perf tt;
        tt   = new(env);
        test = tt;
      end
      default: $fatal(1, "FAIL unknown test %s", name);
    endcase
    started = 1'b1;
    test.run();
    fec_log::measured("total_cycles", $sformatf("%0d", fec_log::cyc), "lane_cycles", $sformatf(
                      "<= %0d, watchdog", WATCHDOG));
    $display("TEST PASSED");
    $finish;
  end

  always @(posedge clk) begin
    if (started) begin
      env.tick(out_s, in_r);
      in_r <= env.in;
      if (fec_log::verbose >= 2)
        $display(
            "[%0d] rst_n %0d lanes_up %0d rx in v%0d f%0d l%0d out v%0d f%0d l%0d vrd %0d%0d%0d%0d",
            fec_log::cyc,
            in_r.rst_n,
            in_r.rx_lanes_up,
            in_r.rx_valid,
            in_r.rx_first,
            in_r.rx_last,
            rx_valid_o,
            rx_first_o,
            rx_last_o,
            vrd_valid,
            vrd_drop,
            vrd_corr,
            vrd_uncorr
        );
      fec_log::cyc++;
      if (fec_log::cyc > WATCHDOG) $fatal(1, "FAIL watchdog: %0d lane cycles", WATCHDOG);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions on the unit's outputs
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Transmit output: an offered row not taken stays offered with the same data (AXI rules).
  a_tx_hold :
  assert property (@(posedge clk) disable iff (!in_r.rst_n || !in_r.mode)
      tx_valid_o && !in_r.tx_ready |=> tx_valid_o && $stable(
      tx_row_o
  ) && $stable(
      tx_first_o
  ) && $stable(
      tx_last_o
  ))
  else $fatal(1, "FAIL o_tx_valid or o_tx_row changed before i_tx_ready");
  // A verdict one cycle after a copy's last row, and only then; a reset in the cycle of the
  // last row clears the verdict due in the next cycle (FEC page, Order and bounds).
  a_vrd_after_last :
  assert property (@(posedge clk) disable iff (!in_r.rst_n || !in_r.mode) vrd_valid == $past(
      rx_valid_o && rx_last_o && in_r.rst_n
  ))
  else $fatal(1, "FAIL o_vrd_valid not exactly one cycle after a copy's last row");
  // At most one verdict kind; the counts only with a corrected copy.
  a_vrd_onehot :
  assert property (@(posedge clk) disable iff (!in_r.rst_n) $onehot0(
      {vrd_drop, vrd_corr, vrd_uncorr}
  ) && (vrd_corr || (vrd_nsym == 0 && vrd_lane_sym == '0)))
  else $fatal(1, "FAIL verdict kinds not one-hot, or counts without o_vrd_corr");
  // Events only with a final verdict.
  a_evt_corr :
  assert property (@(posedge clk) disable iff (!in_r.rst_n) evt_corr |-> vrd_valid && vrd_corr)
  else $fatal(1, "FAIL o_evt_corr without a corrected verdict");
  a_evt_uncorr :
  assert property (@(posedge clk) disable iff (!in_r.rst_n) evt_uncorr |-> vrd_valid && vrd_uncorr)
  else $fatal(1, "FAIL o_evt_uncorr without an uncorrectable verdict");
  a_evt_hist :
  assert property (@(posedge clk) disable iff (!in_r.rst_n) $onehot0(evt_hist))
  else $fatal(1, "FAIL o_evt_hist not one-hot");
`endif

endmodule
