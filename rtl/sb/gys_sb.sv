// gys_sb: sideband: forwarded-clock serial link with 64-bit CRC-16 packets and their own retry,
//         carrying training parameters, repair requests, events and remote register accesses.
//
// Function:   one data bit and a forwarded clock each way. The forwarded clock is a divided core
//             clock sent as data, and the receiver oversamples clock and data through
//             synchronizers (gys_sb_phy_rx), so the sideband adds no clock domain. gys_sb_link
//             sequences, acknowledges and resends packets in a window of four; gys_sb_rmt serves
//             the REMOTE window in both directions; gys_sb_msg exchanges parameters, events and
//             repair requests; gys_sb_regs is the SB register block. The unit page gives the
//             packet format, framing and timing.
// Latency:    a packet takes about 75 sideband periods (2 * SB_CTRL[7:0] core cycles each); a
//             remote read about two packets plus the far end's register access.
// Handshakes: register bus targets, SB block and REMOTE window, each with one request
//             outstanding (request strobe, one answer strobe; the two independent); remote
//             master
//             valid/ready with one i_rmt_rsp_valid strobe per request; all other i_/o_ pulses
//             single-cycle without back-pressure. Core clock and the core block reset only.
module gys_sb #(
    parameter int unsigned NUM_LANES = 8,
    parameter logic [7:0] CFG_ID = 8'h00
) (
    // Clock and reset (core)
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    // Sideband pins: forwarded clock and data out; in (asynchronous)
    output logic                                            o_sb_clk,
    output logic                                            o_sb_data,
    input  logic                                            i_sb_clk,
    input  logic                                            i_sb_data,
    // Register bus target: SB block
    input  logic                                            i_req_valid,
    input  gys_reg_pkg::reg_req_t                           i_req,
    output logic                                            o_rsp_valid,
    output gys_reg_pkg::reg_rsp_t                           o_rsp,
    // Register bus target: REMOTE window (address bit 15 set), served by the far end
    input  logic                                            i_win_valid,
    input  gys_reg_pkg::reg_req_t                           i_win_req,
    output logic                                            o_win_rsp_valid,
    output gys_reg_pkg::reg_rsp_t                           o_win_rsp,
    // Remote master into gys_regs: the far end's accesses
    output logic                                            o_rmt_req_valid,
    input  logic                                            i_rmt_req_ready,
    output gys_reg_pkg::reg_req_t                           o_rmt_req,
    input  logic                                            i_rmt_rsp_valid,
    input  gys_reg_pkg::reg_rsp_t                           i_rmt_rsp,
    // Training parameters: this end's (core-domain copy) and the far end's
    input  gys_reg_pkg::sb_param_t                          i_local_param,
    output gys_reg_pkg::sb_param_t                          o_far_param,
    output logic                                            o_far_param_valid,
    // Repair: this end's receiver failed a lane; the far end's did
    input  logic                                            i_fail_report_valid,
    input  logic                   [gys_sb_pkg::LANE_W-1:0] i_fail_report_lane,
    input  gys_pkg::lsg_t                                   i_fail_report_lsg,
    output logic                                            o_far_fail_valid,
    output logic                   [gys_sb_pkg::LANE_W-1:0] o_far_fail_lane,
    output gys_pkg::lsg_t                                   o_far_fail_lsg,
    // Raw interrupt causes: this end's, the far end's
    input  gys_reg_pkg::irq_vec_t                           i_irq_raw,
    output gys_reg_pkg::irq_vec_t                           o_far_irq_raw,
    // Injection: corrupt the CRC of the next packet sent
    input  logic                                            i_inj_crc,
    // Interrupt cause pulses and events
    output gys_reg_pkg::sb_irq_t                            o_irq,
    output gys_sb_pkg::sb_evt_t                             o_evt
);
  import gys_sb_pkg::*;
  import gys_reg_pkg::reg_req_t;
  import gys_reg_pkg::reg_rsp_t;
  import gys_reg_pkg::sb_param_t;

  localparam int unsigned NUM_PHY = NUM_LANES + 1;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((NUM_LANES >= 2) && (NUM_LANES <= gys_cfg_pkg::MAX_LANES))) begin : g_bad_param
    $error("gys_sb: NUM_LANES out of range");
  end
  if (!(NUM_PHY <= (1 << LANE_W))) begin : g_bad_lane_w
    $error("gys_sb: lane numbers do not fit the repair packet");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic                   enable;
  logic      [       7:0] half;
  logic      [       7:0] retry_limit;
  logic      [      23:0] timeout;
  logic      [      23:0] rmt_timeout;
  logic                   pull;
  logic                   pkt_valid;
  logic      [BODY_W-1:0] pkt_body;
  logic                   pkt_inj;
  logic                   pkt_done;
  logic                   rx_pkt_valid;
  logic      [BODY_W-1:0] rx_pkt_body;
  logic                   frame_err;
  logic                   tx_valid;
  logic                   tx_ready;
  msg_t                   tx_msg;
  logic                   rx_valid;
  msg_t                   rx_msg;
  logic                   up;
  logic                   run_start;
  logic      [ WIN_W-1:0] outstanding;
  seq_t                   base;
  logic                   rmt_tx_valid;
  logic                   rmt_tx_ready;
  msg_t                   rmt_tx_msg;
  logic                   msg_tx_valid;
  logic                   msg_tx_ready;
  msg_t                   msg_tx_msg;
  logic                   rmt_tmo;
  sb_param_t              local_param;
  logic                   far_valid;
  logic                   mismatch;
  logic                   irq_mismatch;
  logic                   irq_far_err;
  logic                   irq_far_link;
  logic                   irq_far_dbg;
  logic                   evt_tx_pkt;
  logic                   evt_retry;
  logic                   evt_timeout;
  logic                   evt_down;
  logic                   evt_dup;
  logic                   evt_inj;
  logic                   evt_rmt_req;
  logic                   evt_rep_tx;
  logic                   evt_rep_rx;
  logic                   rmt_err_r;

  // The identity is a constant of this build; lanes above the configuration do not exist.
  always_comb begin : c_local_param
    local_param = i_local_param;
    local_param.cfg_id = CFG_ID;
    local_param.good_lanes = i_local_param.good_lanes & gys_reg_pkg::MAX_PHY'((1 << NUM_PHY) - 1);
  end

  // ---------------------------------------------------------------------------------------
  // Physical layer
  // ---------------------------------------------------------------------------------------
  gys_sb_phy_tx u_tx (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_enable   (enable),
      .i_half     (half),
      .o_pull     (pull),
      .i_pkt_valid(pkt_valid),
      .i_pkt_body (pkt_body),
      .i_pkt_inj  (pkt_inj),
      .o_done     (pkt_done),
      .o_sb_clk   (o_sb_clk),
      .o_sb_data  (o_sb_data)
  );

  gys_sb_phy_rx u_rx (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_enable   (enable),
      .i_sb_clk   (i_sb_clk),
      .i_sb_data  (i_sb_data),
      .o_pkt_valid(rx_pkt_valid),
      .o_pkt_body (rx_pkt_body),
      .o_frame_err(frame_err)
  );

  // ---------------------------------------------------------------------------------------
  // Packet protocol
  // ---------------------------------------------------------------------------------------
  gys_sb_link u_link (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (enable),
      .i_timeout     (timeout),
      .i_retry_limit (retry_limit),
      .i_inj_crc     (i_inj_crc),
      .i_pull        (pull),
      .o_pkt_valid   (pkt_valid),
      .o_pkt_body    (pkt_body),
      .o_pkt_inj     (pkt_inj),
      .i_done        (pkt_done),
      .i_rx_pkt_valid(rx_pkt_valid),
      .i_rx_pkt_body (rx_pkt_body),
      .i_tx_valid    (tx_valid),
      .o_tx_ready    (tx_ready),
      .i_tx_msg      (tx_msg),
      .o_rx_valid    (rx_valid),
      .o_rx_msg      (rx_msg),
      .o_up          (up),
      .o_run_start   (run_start),
      .o_outstanding (outstanding),
      .o_base        (base),
      .o_evt_tx_pkt  (evt_tx_pkt),
      .o_evt_retry   (evt_retry),
      .o_evt_timeout (evt_timeout),
      .o_evt_down    (evt_down),
      .o_evt_dup     (evt_dup),
      .o_evt_inj_crc (evt_inj)
  );

  // Remote accesses before the other messages: they are few (one each way at a time) and
  // someone waits on them.
  assign tx_valid = rmt_tx_valid || msg_tx_valid;
  assign tx_msg = rmt_tx_valid ? rmt_tx_msg : msg_tx_msg;
  assign rmt_tx_ready = tx_ready;
  assign msg_tx_ready = tx_ready && !rmt_tx_valid;

  // ---------------------------------------------------------------------------------------
  // Remote register access, parameters, events, repair
  // ---------------------------------------------------------------------------------------
  gys_sb_rmt u_rmt (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_up           (up),
      .i_rmt_timeout  (rmt_timeout),
      .i_win_valid    (i_win_valid),
      .i_win_req      (i_win_req),
      .o_win_rsp_valid(o_win_rsp_valid),
      .o_win_rsp      (o_win_rsp),
      .o_timeout      (rmt_tmo),
      .o_rmt_req_valid(o_rmt_req_valid),
      .i_rmt_req_ready(i_rmt_req_ready),
      .o_rmt_req      (o_rmt_req),
      .i_rmt_rsp_valid(i_rmt_rsp_valid),
      .i_rmt_rsp      (i_rmt_rsp),
      .o_tx_valid     (rmt_tx_valid),
      .i_tx_ready     (rmt_tx_ready),
      .o_tx_msg       (rmt_tx_msg),
      .i_rx_valid     (rx_valid),
      .i_rx_msg       (rx_msg),
      .o_evt_rmt_req  (evt_rmt_req)
  );

  gys_sb_msg u_msg (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_up               (up),
      .i_run_start        (run_start),
      .i_base             (base),
      .i_outstanding      (outstanding),
      .i_local_param      (local_param),
      .o_far_param        (o_far_param),
      .o_far_param_valid  (o_far_param_valid),
      .o_far_valid        (far_valid),
      .o_mismatch         (mismatch),
      .i_fail_report_valid(i_fail_report_valid),
      .i_fail_report_lane (i_fail_report_lane),
      .i_fail_report_lsg  (i_fail_report_lsg),
      .o_far_fail_valid   (o_far_fail_valid),
      .o_far_fail_lane    (o_far_fail_lane),
      .o_far_fail_lsg     (o_far_fail_lsg),
      .i_irq_raw          (i_irq_raw),
      .o_far_irq_raw      (o_far_irq_raw),
      .o_irq_mismatch     (irq_mismatch),
      .o_irq_far_err      (irq_far_err),
      .o_irq_far_link     (irq_far_link),
      .o_irq_far_dbg      (irq_far_dbg),
      .o_tx_valid         (msg_tx_valid),
      .i_tx_ready         (msg_tx_ready),
      .o_tx_msg           (msg_tx_msg),
      .i_rx_valid         (rx_valid),
      .i_rx_msg           (rx_msg),
      .o_evt_repair_tx    (evt_rep_tx),
      .o_evt_repair_rx    (evt_rep_rx)
  );

  // ---------------------------------------------------------------------------------------
  // Register block
  // ---------------------------------------------------------------------------------------
  gys_sb_regs u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (i_req_valid),
      .i_req        (i_req),
      .o_rsp_valid  (o_rsp_valid),
      .o_rsp        (o_rsp),
      .o_enable     (enable),
      .o_half       (half),
      .o_retry_limit(retry_limit),
      .o_timeout    (timeout),
      .o_rmt_timeout(rmt_timeout),
      .i_up         (up),
      .i_mismatch   (mismatch),
      .i_far_valid  (far_valid),
      .i_outstanding(4'(outstanding)),
      .i_local_param(local_param),
      .i_far_param  (o_far_param),
      .i_far_irq    (o_far_irq_raw),
      .i_set_down   (evt_down),
      .i_set_crc    (frame_err),
      .i_set_rmt_tmo(rmt_tmo),
      .i_cnt_tx     (evt_tx_pkt),
      .i_cnt_rx     (rx_pkt_valid),
      .i_cnt_crc    (frame_err),
      .i_cnt_retry  (evt_retry),
      .i_cnt_rep_tx (evt_rep_tx),
      .i_cnt_rep_rx (evt_rep_rx)
  );

  // ---------------------------------------------------------------------------------------
  // Interrupt causes and events
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rmt_err_r <= 1'b0;
    end else begin
      rmt_err_r <= o_win_rsp_valid && o_win_rsp.err;
    end
  end

  assign o_irq.crc_err = frame_err;
  assign o_irq.down = evt_down;
  assign o_irq.rmt_err = rmt_err_r;
  assign o_irq.param_mismatch = irq_mismatch;
  assign o_irq.far_err = irq_far_err;
  assign o_irq.far_link = irq_far_link;
  assign o_irq.far_dbg = irq_far_dbg;

  assign o_evt.tx_pkt = evt_tx_pkt;
  assign o_evt.rx_pkt = rx_pkt_valid;
  assign o_evt.crc_err = frame_err;
  assign o_evt.retry = evt_retry;
  assign o_evt.timeout = evt_timeout;
  assign o_evt.down = evt_down;
  assign o_evt.dup = evt_dup;
  assign o_evt.rmt_req = evt_rmt_req;
  assign o_evt.inj_crc = evt_inj;
  assign o_evt.repair_tx = evt_rep_tx;
  assign o_evt.repair_rx = evt_rep_rx;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Requests outstanding on the two targets, kept for the checks only.
  logic req_out_r;
  logic win_out_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_out_r <= 1'b0;
      win_out_r <= 1'b0;
    end else begin
      req_out_r <= (req_out_r && !o_rsp_valid) || i_req_valid;
      win_out_r <= (win_out_r && !o_win_rsp_valid) || i_win_valid;
    end
  end

  a_one_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid |-> !req_out_r || o_rsp_valid)
  else $error("gys_sb: register request while one is outstanding");

  a_req_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> req_out_r)
  else $error("gys_sb: register answer without a request");

  a_one_win :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_win_valid |-> !win_out_r || o_win_rsp_valid)
  else $error("gys_sb: window request while one is outstanding");

  a_win_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_win_rsp_valid |-> win_out_r)
  else $error("gys_sb: window answer without a request");

  a_repair_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fail_report_valid |-> (32'(i_fail_report_lane) < NUM_PHY))
  else $error("gys_sb: repair report names a lane that does not exist");

  a_tx_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {tx_ready && rmt_tx_valid, msg_tx_ready && msg_tx_valid}
  ))
  else $error("gys_sb: two message sources taken in one cycle");
`endif

endmodule
