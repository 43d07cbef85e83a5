// gys_fec: Reed-Solomon FEC of one end: transmit encoder and receive decoder, lane domain.
//
// Function:   the code and behaviour of the FEC page (doc/spec/fec.rst). Transmit: between
//             gys_replay and gys_mlane, framer form to line form (gys_fec_enc), with the test
//             injection. Receive: between gys_mlane and gys_rx_check, line form to framer
//             form with correction (gys_fec_dec), one verdict per flit sent. Also the events
//             for gys_dbg and the uncorrectable-rate interrupt: o_irq_unc pulses when the
//             uncorrectable verdicts of the current window of 2^i_unc_win lane cycles reach
//             i_unc_thresh (0: never), once per window. FEC off: both paths pass unchanged
//             with no register and no verdict.
// Latency:    see gys_fec_enc and gys_fec_dec; events with the verdict, o_irq_unc one cycle
//             after the verdict that reaches the threshold.
// Handshakes: transmit valid/ready on both sides; receive without backpressure.
module gys_fec #(
    parameter int unsigned ROW_W = 512
) (
    // Clock and reset (lane clock, link reset)
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    // Mode (agreed in training, stable while the link is up), transmit lanes up (low: the
    // framer dropped its flit, the encoder is emptied) and widths
    input  logic                                              i_mode,
    input  logic                                              i_tx_up,
    input  gys_pkg::width_e                                   i_tx_width,
    input  gys_pkg::width_e                                   i_rx_width,
    // Transmit rows in (framer form, from gys_replay)
    input  logic                                              i_tx_valid,
    output logic                                              o_tx_ready,
    input  logic            [                 ROW_W-1:0]      i_tx_row,
    input  logic                                              i_tx_first,
    input  logic                                              i_tx_last,
    // Transmit rows out (line form, to gys_mlane)
    output logic                                              o_tx_valid,
    input  logic                                              i_tx_ready,
    output logic            [                 ROW_W-1:0]      o_tx_row,
    output logic                                              o_tx_first,
    output logic                                              o_tx_last,
    // Receive rows in (line form, from gys_mlane)
    input  logic                                              i_rx_lanes_up,
    input  logic                                              i_rx_valid,
    input  logic            [                 ROW_W-1:0]      i_rx_row,
    input  logic                                              i_rx_first,
    input  logic                                              i_rx_last,
    // Receive rows out (framer form, to gys_rx_check)
    output logic                                              o_rx_valid,
    output logic            [                 ROW_W-1:0]      o_rx_row,
    output logic                                              o_rx_first,
    output logic                                              o_rx_last,
    // Verdict of the flit whose last row left at the previous cycle
    output logic                                              o_vrd_valid,
    output logic                                              o_vrd_drop,
    output logic                                              o_vrd_corr,
    output logic                                              o_vrd_uncorr,
    output logic            [                       3:0]      o_vrd_nsym,
    output logic            [gys_cfg_pkg::MAX_LANES-1:0][3:0] o_vrd_lane_sym,
    // Injection (from the register unit, lane domain)
    input  logic                                              i_inj_req,
    input  logic            [                       2:0]      i_inj_lane,
    input  logic            [                       7:0]      i_inj_pos,
    input  logic            [                       4:0]      i_inj_count,
    input  logic            [                       7:0]      i_inj_val,
    output logic                                              o_inj_pend,
    output logic                                              o_inj_done,
    // Uncorrectable-rate interrupt
    input  logic            [                      15:0]      i_unc_thresh,
    input  logic            [                       4:0]      i_unc_win,
    output logic                                              o_irq_unc,
    // Events for gys_dbg
    output logic                                              o_evt_corr,
    output logic                                              o_evt_uncorr,
    output logic            [  2*gys_fec_pkg::FEC_T-1:0]      o_evt_hist,
    output logic            [gys_cfg_pkg::MAX_LANES-1:0][3:0] o_evt_lane_sym
);

  import gys_fec_pkg::*;

  localparam int unsigned WIN_W = 32;
  localparam int unsigned HIST_BINS = NUM_CW * FEC_T;

  typedef logic [WIN_W-1:0] win_t;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((ROW_W == 128) || (ROW_W == 512) || (ROW_W == 1024))) begin : g_bad_row_w
    $error("gys_fec: ROW_W must be 128, 512 or 1024");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  win_t win_cnt_r;  // free-running lane-cycle count
  win_t win_cnt_nxt;
  logic win_start;  // a new window starts this cycle
  logic [15:0] unc_cnt_r;  // uncorrectable verdicts in the window
  logic [15:0] unc_cnt_nxt;
  logic irq_r;
  logic irq_nxt;

  // ---------------------------------------------------------------------------------------
  // Encoder and decoder
  // ---------------------------------------------------------------------------------------
  gys_fec_enc #(
      .ROW_W(ROW_W)
  ) u_enc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_mode     (i_mode),
      .i_flush    (!i_tx_up),
      .i_width    (i_tx_width),
      .i_valid    (i_tx_valid),
      .o_ready    (o_tx_ready),
      .i_row      (i_tx_row),
      .i_first    (i_tx_first),
      .i_last     (i_tx_last),
      .o_valid    (o_tx_valid),
      .i_ready    (i_tx_ready),
      .o_row      (o_tx_row),
      .o_first    (o_tx_first),
      .o_last     (o_tx_last),
      .i_inj_req  (i_inj_req),
      .i_inj_lane (i_inj_lane),
      .i_inj_pos  (i_inj_pos),
      .i_inj_count(i_inj_count),
      .i_inj_val  (i_inj_val),
      .o_inj_pend (o_inj_pend),
      .o_inj_done (o_inj_done)
  );

  gys_fec_dec #(
      .ROW_W(ROW_W)
  ) u_dec (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_mode        (i_mode),
      .i_width       (i_rx_width),
      .i_lanes_up    (i_rx_lanes_up),
      .i_valid       (i_rx_valid),
      .i_row         (i_rx_row),
      .i_first       (i_rx_first),
      .i_last        (i_rx_last),
      .o_valid       (o_rx_valid),
      .o_row         (o_rx_row),
      .o_first       (o_rx_first),
      .o_last        (o_rx_last),
      .o_vrd_valid   (o_vrd_valid),
      .o_vrd_drop    (o_vrd_drop),
      .o_vrd_corr    (o_vrd_corr),
      .o_vrd_uncorr  (o_vrd_uncorr),
      .o_vrd_nsym    (o_vrd_nsym),
      .o_vrd_lane_sym(o_vrd_lane_sym)
  );

  // ---------------------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------------------
  assign o_evt_corr = o_vrd_corr;
  assign o_evt_uncorr = o_vrd_uncorr;
  assign o_evt_lane_sym = o_vrd_lane_sym;

  always_comb begin
    for (int unsigned k = 0; k < HIST_BINS; k++) begin
      o_evt_hist[k] = o_vrd_corr && (o_vrd_nsym == 4'(k + 1));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Uncorrectable-rate interrupt
  // ---------------------------------------------------------------------------------------
  assign win_cnt_nxt = win_cnt_r + win_t'(1);
  assign win_start   = ((win_cnt_r & ((win_t'(1) << i_unc_win) - win_t'(1))) == '0);

  always_comb begin
    unc_cnt_nxt = win_start ? '0 : unc_cnt_r;
    irq_nxt = 1'b0;
    if (o_vrd_uncorr && (unc_cnt_nxt != '1)) begin
      unc_cnt_nxt = unc_cnt_nxt + 16'd1;
      irq_nxt = (i_unc_thresh != '0) && (unc_cnt_nxt == i_unc_thresh);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_cnt_r <= '0;
      unc_cnt_r <= '0;
      irq_r <= 1'b0;
    end else begin
      win_cnt_r <= win_cnt_nxt;
      unc_cnt_r <= unc_cnt_nxt;
      irq_r <= irq_nxt;
    end
  end

  assign o_irq_unc = irq_r;

`ifndef SYNTHESIS
  // One verdict per flit: events only with a verdict, histogram one-hot.
  a_evt_verdict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_evt_corr || o_evt_uncorr) |-> o_vrd_valid)
  else $error("gys_fec: event without a verdict");

  a_hist_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_evt_corr |-> $onehot(o_evt_hist))
  else $error("gys_fec: histogram event not one-hot");

  // Lane counts add up to the flit's count.
  a_lane_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_vrd_corr |-> (o_vrd_lane_sym[0] + o_vrd_lane_sym[1] + o_vrd_lane_sym[2]
      + o_vrd_lane_sym[3] + o_vrd_lane_sym[4] + o_vrd_lane_sym[5] + o_vrd_lane_sym[6]
      + o_vrd_lane_sym[7]) == o_vrd_nsym)
  else $error("gys_fec: lane counts do not add up");
`endif

endmodule
