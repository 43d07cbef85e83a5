// gys_sb_msg: training parameters, events and repair requests carried by the sideband.
//
// Function:   parameters: i_local_param is sent as PARAM0 (lanes, width, identity, ready and a
//             request bit) then PARAM1 (AM and SKIP intervals) at every start of the protocol
//             (o_run_start of gys_sb_link, with the request bit set), whenever it differs from
//             the set last sent, and when the far end's PARAM0 asks. The far end's set is
//             applied whole at its PARAM1 (o_far_param_valid); a mismatch of identity, AM or
//             SKIP interval is a level (o_mismatch) and a pulse on its rise. Events: EVENT
//             carries i_irq_raw with every rise latched until an EVENT built after it is
//             acknowledged (i_base passes its number), sent at every start, on a change, and for
//             a rise still latched; one in the window at a time. The far end's value
//             (o_far_irq_raw) pulses far_err / far_link / far_dbg when one of its bits rises
//             (its own far-end bits excluded, so the ends do not echo each other). Repair:
//             i_fail_report_* while the sideband is up queues a REPAIR
//             (the far end's transmit physical lane); a REPAIR received gives o_far_fail_* and
//             is answered by REPAIR_ACK (answers close together may merge into one). With the
//             sideband down a report is not queued: the in-band retrain repairs.
// Latency:    the sideband round trip; o_far_* one cycle after the packet is delivered.
// Handshakes: o_tx valid/ready; pulses without back-pressure.
module gys_sb_msg #(
    parameter int unsigned REPAIR_DEPTH = 4
) (
    // Clock and reset (core)
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    // State of the protocol
    input  logic                                            i_up,
    input  logic                                            i_run_start,
    input  gys_sb_pkg::seq_t                                i_base,
    input  logic                   [ gys_sb_pkg::WIN_W-1:0] i_outstanding,
    // Training parameters
    input  gys_reg_pkg::sb_param_t                          i_local_param,
    output gys_reg_pkg::sb_param_t                          o_far_param,
    output logic                                            o_far_param_valid,
    output logic                                            o_far_valid,
    output logic                                            o_mismatch,
    // Repair
    input  logic                                            i_fail_report_valid,
    input  logic                   [gys_sb_pkg::LANE_W-1:0] i_fail_report_lane,
    input  gys_pkg::lsg_t                                   i_fail_report_lsg,
    output logic                                            o_far_fail_valid,
    output logic                   [gys_sb_pkg::LANE_W-1:0] o_far_fail_lane,
    output gys_pkg::lsg_t                                   o_far_fail_lsg,
    // Events
    input  gys_reg_pkg::irq_vec_t                           i_irq_raw,
    output gys_reg_pkg::irq_vec_t                           o_far_irq_raw,
    // Interrupt cause pulses
    output logic                                            o_irq_mismatch,
    output logic                                            o_irq_far_err,
    output logic                                            o_irq_far_link,
    output logic                                            o_irq_far_dbg,
    // Messages to send and received
    output logic                                            o_tx_valid,
    input  logic                                            i_tx_ready,
    output gys_sb_pkg::msg_t                                o_tx_msg,
    input  logic                                            i_rx_valid,
    input  gys_sb_pkg::msg_t                                i_rx_msg,
    // Events
    output logic                                            o_evt_repair_tx,
    output logic                                            o_evt_repair_rx
);
  import gys_sb_pkg::*;
  import gys_reg_pkg::sb_param_t;
  import gys_reg_pkg::irq_vec_t;

  localparam int unsigned PHY_W = gys_reg_pkg::MAX_PHY;
  localparam int unsigned IRQ_W = $bits(irq_vec_t);
  // Payload positions of PARAM0
  localparam int unsigned PP_LANES = 0;
  localparam int unsigned PP_SPARE = PHY_W;
  localparam int unsigned PP_WIDTH = PHY_W + 1;
  localparam int unsigned PP_CFG = PHY_W + 3;
  localparam int unsigned PP_READY = PHY_W + 11;

  typedef enum logic [2:0] {
    TX_NONE,
    TX_REPAIR,
    TX_RACK,
    TX_EVENT,
    TX_PARAM1,
    TX_PARAM0
  } tx_e;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!(REPAIR_DEPTH >= 1)) begin : g_bad_param
    $error("gys_sb_msg: REPAIR_DEPTH must be at least 1");
  end
  if (!(PP_READY < P_PARAM_REQ && IRQ_W <= PAY_W)) begin : g_bad_layout
    $error("gys_sb_msg: payload layout does not fit");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  tx_e pick;
  logic take;
  sb_param_t sent_param_r;  // set carried by the last PARAM0 / PARAM1
  logic sent_param_en;
  logic p0_pend_r;
  logic p0_pend_nxt;
  logic p1_pend_r;
  logic p1_pend_nxt;
  logic preq_r;  // next PARAM0 asks for the far end's set
  logic preq_nxt;
  irq_vec_t sent_irq_r;
  logic sent_irq_en;
  logic ev_pend_r;
  logic ev_pend_nxt;
  logic ev_take;
  irq_vec_t ev_val;  // what an EVENT carries: the causes and the latched rises
  irq_vec_t ev_raw_r;  // i_irq_raw of the previous cycle
  irq_vec_t ev_rise;
  irq_vec_t ev_lat_r;  // rises not carried by the EVENT in the window
  irq_vec_t ev_lat_nxt;
  irq_vec_t ev_fly_r;  // rises carried by the EVENT in the window
  irq_vec_t ev_fly_nxt;
  logic ev_out_r;  // an EVENT is in the window, not yet acknowledged
  logic ev_out_nxt;
  seq_t ev_seq_r;  // its sequence number
  logic ev_acked;
  logic rack_pend_r;
  logic rack_pend_nxt;
  logic [LANE_W-1:0] rack_lane_r;
  logic rq_valid;
  logic [LANE_W-1:0] rq_lane;
  gys_pkg::lsg_t rq_lsg;
  logic rq_push;
  logic rq_wr_ready;
  logic [$clog2(REPAIR_DEPTH+1)-1:0] rq_level;
  // Receive side
  logic rx_p0;
  logic rx_p1;
  logic rx_ev;
  logic rx_rep;
  sb_param_t stage_r;  // PARAM0 fields until PARAM1
  sb_param_t far_r;
  logic far_v_r;
  logic far_v_nxt;
  logic far_pv_r;
  irq_vec_t far_irq_r;
  irq_vec_t far_irq_new;
  irq_vec_t rise;
  logic mism;
  logic mism_r;
  logic mism_nxt;
  logic irq_mism_r;
  logic irq_err_r;
  logic irq_link_r;
  logic irq_dbg_r;
  logic ff_v_r;
  logic [LANE_W-1:0] ff_lane_r;
  gys_pkg::lsg_t ff_lsg_r;
  logic evt_rtx_r;
  logic evt_rrx_r;

  // ---------------------------------------------------------------------------------------
  // Transmit choice: repair, repair answer, event, parameters
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_pick
    pick = TX_NONE;
    if (rq_valid) pick = TX_REPAIR;
    else if (rack_pend_r) pick = TX_RACK;
    else if (ev_pend_r && !ev_out_r) pick = TX_EVENT;
    else if (p1_pend_r) pick = TX_PARAM1;
    else if (p0_pend_r) pick = TX_PARAM0;
  end
  assign take = i_tx_ready && (pick != TX_NONE);
  assign o_tx_valid = (pick != TX_NONE);

  always_comb begin : c_tx_msg
    o_tx_msg = '0;
    unique case (pick)
      TX_REPAIR: begin
        o_tx_msg.ptype = T_REPAIR;
        o_tx_msg.pay[P_LANE+:LANE_W] = rq_lane;
        o_tx_msg.pay[P_LSG+:gys_pkg::LSG_W] = rq_lsg;
      end
      TX_RACK: begin
        o_tx_msg.ptype = T_REPAIR_ACK;
        o_tx_msg.pay[P_LANE+:LANE_W] = rack_lane_r;
      end
      TX_EVENT: begin
        o_tx_msg.ptype = T_EVENT;
        o_tx_msg.pay[IRQ_W-1:0] = ev_val;
      end
      TX_PARAM1: begin
        o_tx_msg.ptype = T_PARAM1;
        o_tx_msg.pay[15:0] = sent_param_r.am_interval;
        o_tx_msg.pay[31:16] = sent_param_r.skip_interval;
      end
      TX_PARAM0: begin
        o_tx_msg.ptype = T_PARAM0;
        o_tx_msg.pay[PP_LANES+:PHY_W] = i_local_param.good_lanes;
        o_tx_msg.pay[PP_SPARE] = i_local_param.spare_avail;
        o_tx_msg.pay[PP_WIDTH+:2] = i_local_param.width;
        o_tx_msg.pay[PP_CFG+:8] = i_local_param.cfg_id;
        o_tx_msg.pay[PP_READY] = i_local_param.ready;
        o_tx_msg.pay[P_PARAM_REQ] = preq_r;
      end
      default: o_tx_msg = '0;
    endcase
  end

  // The set is captured when PARAM0 leaves, so PARAM1 carries the same snapshot.
  assign sent_param_en = take && (pick == TX_PARAM0);
  assign sent_irq_en   = take && (pick == TX_EVENT);
  assign ev_take       = sent_irq_en;

  always_comb begin : c_pend
    p0_pend_nxt = p0_pend_r;
    p1_pend_nxt = p1_pend_r;
    preq_nxt = preq_r;
    ev_pend_nxt = ev_pend_r;
    rack_pend_nxt = rack_pend_r;
    if (sent_param_en) begin
      p0_pend_nxt = 1'b0;
      p1_pend_nxt = 1'b1;
      preq_nxt = 1'b0;
    end
    if (take && pick == TX_PARAM1) p1_pend_nxt = 1'b0;
    if (!p0_pend_r && !p1_pend_r && (i_local_param != sent_param_r)) p0_pend_nxt = 1'b1;
    if (rx_p0 && i_rx_msg.pay[P_PARAM_REQ] && !p1_pend_nxt) p0_pend_nxt = 1'b1;
    if (sent_irq_en) ev_pend_nxt = 1'b0;
    if (!ev_pend_r && ((ev_val != sent_irq_r) || (ev_lat_r != '0))) ev_pend_nxt = 1'b1;
    if (take && pick == TX_RACK) rack_pend_nxt = 1'b0;
    if (rx_rep) rack_pend_nxt = 1'b1;
    if (i_run_start) begin
      // A new protocol start: the far end may have lost everything; resend all.
      p0_pend_nxt = 1'b1;
      p1_pend_nxt = 1'b0;
      preq_nxt = 1'b1;
      ev_pend_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p0_pend_r    <= 1'b0;
      p1_pend_r    <= 1'b0;
      preq_r       <= 1'b1;
      ev_pend_r    <= 1'b0;
      rack_pend_r  <= 1'b0;
      sent_param_r <= '0;
      sent_irq_r   <= '0;
    end else begin
      p0_pend_r   <= p0_pend_nxt;
      p1_pend_r   <= p1_pend_nxt;
      preq_r      <= preq_nxt;
      ev_pend_r   <= ev_pend_nxt;
      rack_pend_r <= rack_pend_nxt;
      if (sent_param_en) sent_param_r <= i_local_param;
      if (sent_irq_en) sent_irq_r <= ev_val;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Event latches. A cause that rises and falls between two EVENTs is kept as a latched rise
  // until an EVENT built in or after its rise cycle is acknowledged. Race: a rise after the
  // EVENT in the window was built stays latched through its acknowledge (ev_lat_r, not
  // ev_fly_r) and forces the next EVENT. An EVENT lost with the window (down, resync) returns
  // its rises to the latch; the protocol start resends. Acknowledge: the window is
  // [i_base, i_base + i_outstanding); the EVENT's number leaves it when i_base passes it,
  // checked every cycle, at least four accepts before the number can be given again.
  // ---------------------------------------------------------------------------------------
  assign ev_rise  = i_irq_raw & ~ev_raw_r;
  assign ev_val   = i_irq_raw | ev_lat_r;
  assign ev_acked = ev_out_r && i_up && ((ev_seq_r - i_base) >= seq_t'(i_outstanding));

  always_comb begin : c_ev_lat
    ev_lat_nxt = ev_lat_r | ev_rise;
    ev_fly_nxt = ev_fly_r;
    ev_out_nxt = ev_out_r;
    if (ev_take) begin
      // ev_val carries this cycle's rises through i_irq_raw.
      ev_lat_nxt = '0;
      ev_fly_nxt = ev_lat_r | ev_rise;
      ev_out_nxt = 1'b1;
    end
    if (ev_acked) begin
      ev_fly_nxt = '0;
      ev_out_nxt = 1'b0;
    end
    if (!i_up) begin
      ev_lat_nxt = ev_lat_r | ev_fly_r | ev_rise;
      ev_fly_nxt = '0;
      ev_out_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_raw_r <= '0;
      ev_lat_r <= '0;
      ev_fly_r <= '0;
      ev_out_r <= 1'b0;
    end else begin
      ev_raw_r <= i_irq_raw;
      ev_lat_r <= ev_lat_nxt;
      ev_fly_r <= ev_fly_nxt;
      ev_out_r <= ev_out_nxt;
    end
  end

  // Datapath: the number the link gives the EVENT it accepts in this cycle.
  always_ff @(posedge i_clk) begin
    if (ev_take) ev_seq_r <= i_base + seq_t'(i_outstanding);
  end

  // ---------------------------------------------------------------------------------------
  // Repair requests: queued while up
  // ---------------------------------------------------------------------------------------
  assign rq_push = i_fail_report_valid && i_up;

  gys_fifo #(
      .WIDTH(gys_pkg::LSG_W + LANE_W),
      .DEPTH(REPAIR_DEPTH)
  ) u_repq (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (!i_up),
      .i_wr_valid(rq_push),
      .o_wr_ready(rq_wr_ready),
      .i_wr_data ({i_fail_report_lsg, i_fail_report_lane}),
      .o_rd_valid(rq_valid),
      .i_rd_ready(take && (pick == TX_REPAIR)),
      .o_rd_data ({rq_lsg, rq_lane}),
      .o_level   (rq_level)
  );

  // A report arriving at a full queue is dropped: the in-band retrain still repairs.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_rq;
  assign unused_rq = ^{rq_wr_ready, rq_level};
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------
  // Receive: far parameters, events, repair
  // ---------------------------------------------------------------------------------------
  assign rx_p0 = i_rx_valid && (i_rx_msg.ptype == T_PARAM0);
  assign rx_p1 = i_rx_valid && (i_rx_msg.ptype == T_PARAM1);
  assign rx_ev = i_rx_valid && (i_rx_msg.ptype == T_EVENT);
  assign rx_rep = i_rx_valid && (i_rx_msg.ptype == T_REPAIR);

  assign far_irq_new = irq_vec_t'(i_rx_msg.pay[IRQ_W-1:0]);
  always_comb begin : c_rise
    rise = far_irq_new & ~far_irq_r;
    rise.err[gys_reg_pkg::IE_FAR_ERR] = 1'b0;
    rise.link[gys_reg_pkg::IL_FAR_LINK] = 1'b0;
    rise.dbg[gys_reg_pkg::ID_FAR_DBG] = 1'b0;
  end

  assign mism = far_v_r && ((far_r.cfg_id != i_local_param.cfg_id) ||
      (far_r.am_interval != i_local_param.am_interval) ||
      (far_r.skip_interval != i_local_param.skip_interval));
  assign mism_nxt = mism;
  assign far_v_nxt = far_v_r || rx_p1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      far_v_r    <= 1'b0;
      far_pv_r   <= 1'b0;
      far_r      <= '0;
      far_irq_r  <= '0;
      mism_r     <= 1'b0;
      irq_mism_r <= 1'b0;
      irq_err_r  <= 1'b0;
      irq_link_r <= 1'b0;
      irq_dbg_r  <= 1'b0;
      ff_v_r     <= 1'b0;
      evt_rtx_r  <= 1'b0;
      evt_rrx_r  <= 1'b0;
    end else begin
      far_v_r    <= far_v_nxt;
      far_pv_r   <= rx_p1;
      mism_r     <= mism_nxt;
      irq_mism_r <= mism && !mism_r;
      irq_err_r  <= rx_ev && (rise.err != '0);
      irq_link_r <= rx_ev && (rise.link != '0);
      irq_dbg_r  <= rx_ev && (rise.dbg != '0);
      ff_v_r     <= rx_rep;
      evt_rtx_r  <= take && (pick == TX_REPAIR);
      evt_rrx_r  <= rx_rep;
      if (rx_p1) begin
        far_r <= stage_r;
        far_r.am_interval <= i_rx_msg.pay[15:0];
        far_r.skip_interval <= i_rx_msg.pay[31:16];
      end
      if (rx_ev) far_irq_r <= far_irq_new;
    end
  end

  // Datapath: PARAM0 staging, repair lanes.
  always_ff @(posedge i_clk) begin
    if (rx_p0) begin
      stage_r             <= '0;
      stage_r.good_lanes  <= i_rx_msg.pay[PP_LANES+:PHY_W];
      stage_r.spare_avail <= i_rx_msg.pay[PP_SPARE];
      stage_r.width       <= i_rx_msg.pay[PP_WIDTH+:2];
      stage_r.cfg_id      <= i_rx_msg.pay[PP_CFG+:8];
      stage_r.ready       <= i_rx_msg.pay[PP_READY];
    end
    if (rx_rep) begin
      ff_lane_r   <= i_rx_msg.pay[P_LANE+:LANE_W];
      ff_lsg_r    <= i_rx_msg.pay[P_LSG+:gys_pkg::LSG_W];
      rack_lane_r <= i_rx_msg.pay[P_LANE+:LANE_W];
    end
  end

  assign o_far_param = far_r;
  assign o_far_param_valid = far_pv_r;
  assign o_far_valid = far_v_r;
  assign o_mismatch = mism_r;
  assign o_far_irq_raw = far_irq_r;
  assign o_irq_mismatch = irq_mism_r;
  assign o_irq_far_err = irq_err_r;
  assign o_irq_far_link = irq_link_r;
  assign o_irq_far_dbg = irq_dbg_r;
  assign o_far_fail_valid = ff_v_r;
  assign o_far_fail_lane = ff_lane_r;
  assign o_far_fail_lsg = ff_lsg_r;
  assign o_evt_repair_tx = evt_rtx_r;
  assign o_evt_repair_rx = evt_rrx_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_param_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(p0_pend_r && p1_pend_r))
  else $error("gys_sb_msg: PARAM0 pending while its PARAM1 is");

  a_ev_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ev_take |-> !ev_out_r)
  else $error("gys_sb_msg: EVENT sent while another is unacknowledged");

  a_ev_fly :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ev_out_r |-> (ev_fly_r == '0))
  else $error("gys_sb_msg: latched rises held for an EVENT not in the window");

  a_tx_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_valid |-> i_up || !i_tx_ready)
  else $error("gys_sb_msg: message taken while the sideband is not up");
`endif

endmodule
