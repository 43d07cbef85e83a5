// gys_credit: per-VC credit unit, sender side and receiver side.
//
// Function:   sender side (gys_credit_tx): R from the far end's cumulative grants (forward
//             moves only), C from the arbiter's consumption, o_avail = (R - C) mod 2048 kept
//             in a register.
//             Receiver side (gys_credit_rx): this end's cumulative grants G, kept so that the
//             receive buffer holds every slot granted (page rounding counted), within each VC's
//             reserve, the shared pool and the cap. Credit-flit request (gys_credit_req): a level
//             raised by the unreturned-credit threshold or the credit timer, dropped by
//             i_credit_flit_sent. The link reset clears R, C, G, the outstanding counts and the
//             request; resident slots keep their space across it.
// Latency:    o_avail (a register) one cycle after a consumption or a far-end value; a freed
//             slot is granted again 4 to 8 cycles later; the request rises two cycles after
//             its cause.
// Handshakes: o_credit_flit_req level until i_credit_flit_sent, which comes with the counts the
//             sent flit carried (i_credit_sent_cum); o_evt_credit_flit_req pulses once per rise.
module gys_credit #(
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned ROW_W = 512,
    parameter int unsigned RXBUF_BYTES = 32768
) (
    // Clock, block reset and link reset (both synchronous, core clock)
    input  logic                                                         i_clk,
    input  logic                                                         i_rst_n,
    input  logic                                                         i_link_rst_n,
    // Tuning values
    input  gys_pkg::credit_cfg_t                                         i_cfg,
    // Sender side: far-end grants (snapshot) and consumption by the arbiter
    input  logic                                                         i_fe_credit_valid,
    input  gys_pkg::credit_t     [NUM_VCS-1:0]                           i_fe_credit,
    input  logic                 [NUM_VCS-1:0]                           i_consume,
    input  logic                 [NUM_VCS-1:0][gys_pkg::MSG_SLOTS_W-1:0] i_consume_slots,
    output gys_pkg::credit_t     [NUM_VCS-1:0]                           o_avail,
    // Receiver side: slots written and freed in the receive buffer
    input  logic                 [NUM_VCS-1:0][   gys_pkg::RX_CNT_W-1:0] i_rcvd_slots,
    input  logic                 [NUM_VCS-1:0][   gys_pkg::RX_CNT_W-1:0] i_freed_slots,
    // This end's grants to the framer (snapshot) and credit-flit request
    output gys_pkg::credit_t     [NUM_VCS-1:0]                           o_grant_cum,
    output logic                                                         o_credit_flit_req,
    input  logic                                                         i_credit_flit_sent,
    input  gys_pkg::credit_t     [NUM_VCS-1:0]                           i_credit_sent_cum,
    // Status
    output logic                 [NUM_VCS-1:0][                    10:0] o_held_slots,
    output logic                                                         o_evt_credit_flit_req
);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  // Lanes, replay, trace, counter and deskew values are not parameters of this unit: legal
  // stand-ins are passed for them.
  localparam bit CFG_OK = gys_cfg_pkg::params_ok(
      ROW_W / 64, NUM_VCS, ROW_W, 64, RXBUF_BYTES, 64, 8, 16
  );
  localparam bit PARAMS_OK = CFG_OK;

  if (!PARAMS_OK) begin : g_bad_param
    $error("gys_credit: NUM_VCS, ROW_W or RXBUF_BYTES out of range");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  gys_pkg::credit_t [NUM_VCS-1:0] grant_cum;

  // ---------------------------------------------------------------------------------------
  // Sender side
  // ---------------------------------------------------------------------------------------
  gys_credit_tx #(
      .NUM_VCS(NUM_VCS)
  ) u_tx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_link_rst_n     (i_link_rst_n),
      .i_fe_credit_valid(i_fe_credit_valid),
      .i_fe_credit      (i_fe_credit),
      .i_consume        (i_consume),
      .i_consume_slots  (i_consume_slots),
      .o_avail          (o_avail)
  );

  // ---------------------------------------------------------------------------------------
  // Receiver side
  // ---------------------------------------------------------------------------------------
  gys_credit_rx #(
      .NUM_VCS    (NUM_VCS),
      .ROW_W      (ROW_W),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_rx (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_link_rst_n   (i_link_rst_n),
      .i_reserve_pages(i_cfg.reserve_pages),
      .i_cap_slots    (i_cfg.cap_slots),
      .i_rcvd_slots   (i_rcvd_slots),
      .i_freed_slots  (i_freed_slots),
      .o_grant_cum    (grant_cum),
      .o_held_slots   (o_held_slots)
  );

  assign o_grant_cum = grant_cum;

  // ---------------------------------------------------------------------------------------
  // Credit-flit request
  // ---------------------------------------------------------------------------------------
  gys_credit_req #(
      .NUM_VCS(NUM_VCS)
  ) u_req (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_link_rst_n  (i_link_rst_n),
      .i_thresh_slots(i_cfg.thresh_slots),
      .i_credit_timer(i_cfg.credit_timer),
      .i_grant_cum   (grant_cum),
      .i_sent        (i_credit_flit_sent),
      .i_sent_cum    (i_credit_sent_cum),
      .o_req         (o_credit_flit_req),
      .o_evt         (o_evt_credit_flit_req)
  );

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_grant_zero_at_link_rst :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_link_rst_n |=> (o_grant_cum == '0))
  else $error("gys_credit: grants not cleared by the link reset");

  a_req_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_credit_flit_req))
  else $error("gys_credit: credit-flit request unknown");
`endif

endmodule
