// gys_c2c_fabric: core-domain fabric side of gys_c2c, the transaction layer.
//
// Function: the ingress queues, QoS arbiter and slot packer (gys_tx_qos, gys_flit_pack) on
//           the transmit side, the receive buffer (gys_rx_buf) and the credit counts
//           (gys_credit) on the receive side, and the four credit crossings between the credit
//           unit and the link layer (three gys_bus_sync snapshots and one gys_sync level, and
//           a gys_bus_sync for the control-flit credit reports behind gys_credit_sent_hold).
//           Gathers the core status, the core trace context and the fabric's core events.
// Latency:  that of the units (their pages); no register of its own. Credit snapshots
//           reach the other domain within one round trip of their gys_bus_sync; a report
//           that finds its crossing busy waits at most one round trip.
// Handshakes: AXI4-Stream valid/ready on the fabric ports; valid/ready on the flit-body rows
//           (to the core-to-lane FIFO) and on the slot entries (from the lane-to-core FIFO).
//           The credit snapshots are offered every cycle; the control-flit report is a
//           single-cycle pulse, held while its crossing is busy and merged with newer ones.
// Clocks:   i_clk_core; i_clk_lane for the lane side of the credit crossings only.
module gys_c2c_fabric #(
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned ROW_W = 512,
    parameter int unsigned RXBUF_BYTES = 32768
) (
    // Clocks and resets: core (block and link reset), lane (link reset, credit crossings)
    input logic i_clk_core,
    input logic i_rst_core_n,
    input logic i_link_rst_core_n,
    input logic i_clk_lane,
    input logic i_link_rst_lane_n,
    // FEC mode of the link (lane domain level, changes only while the lanes are down)
    input logic i_fec_mode_lane,
    // Fabric ingress: AXI4-Stream slave per VC
    input logic [NUM_VCS-1:0] i_s_axis_tvalid,
    output logic [NUM_VCS-1:0] o_s_axis_tready,
    input logic [NUM_VCS-1:0][ROW_W-1:0] i_s_axis_tdata,
    input logic [NUM_VCS-1:0][ROW_W/8-1:0] i_s_axis_tkeep,
    input logic [NUM_VCS-1:0] i_s_axis_tlast,
    input logic [NUM_VCS-1:0] i_s_axis_tuser,
    // Fabric egress: AXI4-Stream master per VC
    output logic [NUM_VCS-1:0] o_m_axis_tvalid,
    input logic [NUM_VCS-1:0] i_m_axis_tready,
    output logic [NUM_VCS-1:0][ROW_W-1:0] o_m_axis_tdata,
    output logic [NUM_VCS-1:0][ROW_W/8-1:0] o_m_axis_tkeep,
    output logic [NUM_VCS-1:0] o_m_axis_tlast,
    output logic [NUM_VCS-1:0] o_m_axis_tuser,
    // Tuning values (applied set of gys_regs, core domain) and the receive mode (cut-through
    // when set; latched at the link reset, stable while the link is up)
    input gys_pkg::qos_cfg_t i_qos_cfg,
    input gys_pkg::pack_cfg_t i_pack_cfg,
    input gys_pkg::credit_cfg_t i_credit_cfg,
    input logic i_cut_thru,
    // Register controls and poison injection (core domain)
    input logic [NUM_VCS-1:0] i_frame_err_clr,
    input logic [NUM_VCS-1:0] i_inj_poison,
    // Flit-body rows to the core-to-lane FIFO
    output logic o_row_valid,
    input logic i_row_ready,
    output logic [ROW_W-1:0] o_row_data,
    output logic o_row_last,
    // Slot entries from the lane-to-core FIFO
    input logic i_slot_valid,
    output logic o_slot_ready,
    input gys_pkg::slot_tag_t [ROW_W/gys_pkg::SLOT_W-1:0] i_slot_tag,
    input logic [ROW_W/gys_pkg::SLOT_W-1:0][gys_pkg::SLOT_W-1:0] i_slot_data,
    input gys_pkg::entry_ctl_t i_slot_ctl,
    // Credit crossings, lane side (i_clk_lane): with the framer and the receive check
    output gys_pkg::credit_t [NUM_VCS-1:0] o_grant_cum_lane,
    input gys_pkg::credit_t [NUM_VCS-1:0] i_fe_credit_lane,
    output logic o_credit_flit_req_lane,
    input logic i_credit_flit_sent_lane,
    input gys_pkg::credit_t [NUM_VCS-1:0] i_credit_sent_cum_lane,
    // Status, trace context and events to the management side (core domain)
    output gys_reg_pkg::core_status_t o_core_status,
    output gys_evt_pkg::trace_ctx_core_t o_ctx_core,
    output gys_evt_pkg::evt_core_t o_evt_core,
    output logic o_ts_wrap
);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  // Lanes, replay, trace, counter and deskew values are not parameters of this block: legal
  // stand-ins are passed for them.
  localparam bit PARAMS_OK = gys_cfg_pkg::params_ok(
      ROW_W / 64, NUM_VCS, ROW_W, 64, RXBUF_BYTES, 64, 8, 16
  );

  if (!PARAMS_OK) begin : g_bad_param
    $error("gys_c2c_fabric: NUM_VCS, ROW_W or RXBUF_BYTES out of range");
  end

  localparam int unsigned CREDIT_BUS_W = NUM_VCS * gys_pkg::CREDIT_W;

  // ---------------------------------------------------------------------------------------
  // Transmit: ingress queues, arbiter and packer
  // ---------------------------------------------------------------------------------------
  gys_pkg::credit_t [NUM_VCS-1:0]                                             credit_avail;
  logic             [NUM_VCS-1:0]                                             credit_consume;
  logic             [NUM_VCS-1:0][                  gys_pkg::MSG_SLOTS_W-1:0] credit_consume_slots;
  logic             [        1:0]                                             msg_valid;
  logic                                                                       msg_ready;
  gys_pkg::vc_t     [        1:0]                                             msg_vc;
  logic             [        1:0][                  gys_pkg::MSG_SLOTS_W-1:0] msg_slots;
  logic             [        1:0]                                             msg_poison;
  logic             [        1:0][gys_pkg::MSG_MAX_SLOTS*gys_pkg::SLOT_W-1:0] msg_data;
  logic             [NUM_VCS-1:0]                                             frame_err_sticky;
  logic             [NUM_VCS-1:0]                                             evt_qos_msg;
  logic             [NUM_VCS-1:0][                  gys_pkg::MSG_SLOTS_W-1:0] evt_qos_msg_slots;
  logic             [NUM_VCS-1:0]                                             evt_qos_credit_stall;
  logic             [NUM_VCS-1:0]                                             evt_qos_token_empty;
  logic             [NUM_VCS-1:0]                                             evt_qos_frame_err;
  logic             [NUM_VCS-1:0]                                             evt_qos_inj_poison;

  gys_tx_qos #(
      .NUM_VCS(NUM_VCS),
      .ROW_W  (ROW_W)
  ) u_tx_qos (
      .i_clk                 (i_clk_core),
      .i_rst_n               (i_rst_core_n),
      .i_link_rst_n          (i_link_rst_core_n),
      .i_s_tvalid            (i_s_axis_tvalid),
      .o_s_tready            (o_s_axis_tready),
      .i_s_tdata             (i_s_axis_tdata),
      .i_s_tkeep             (i_s_axis_tkeep),
      .i_s_tlast             (i_s_axis_tlast),
      .i_s_tuser             (i_s_axis_tuser),
      .i_cfg                 (i_qos_cfg),
      .i_credit_avail        (credit_avail),
      .o_credit_consume      (credit_consume),
      .o_credit_consume_slots(credit_consume_slots),
      .o_msg_valid           (msg_valid),
      .i_msg_ready           (msg_ready),
      .o_msg_vc              (msg_vc),
      .o_msg_slots           (msg_slots),
      .o_msg_poison          (msg_poison),
      .o_msg_data            (msg_data),
      .i_inj_poison          (i_inj_poison),
      .o_evt_inj_poison      (evt_qos_inj_poison),
      .i_frame_err_clr       (i_frame_err_clr),
      .o_frame_err_sticky    (frame_err_sticky),
      .o_evt_msg             (evt_qos_msg),
      .o_evt_msg_slots       (evt_qos_msg_slots),
      .o_evt_credit_stall    (evt_qos_credit_stall),
      .o_evt_token_empty     (evt_qos_token_empty),
      .o_evt_frame_err       (evt_qos_frame_err),
      .o_ts_wrap             (o_ts_wrap)
  );

  logic evt_pack_flit;
  logic evt_pack_flit_timeout;
  logic fec_mode_core;

  // The mode changes only while the lanes are down after a link reset, before the link-init
  // handshake lets any credit in: the packer holds no message when its slot limit changes.
  gys_sync u_fec_mode_sync (
      .i_clk  (i_clk_core),
      .i_rst_n(i_link_rst_core_n),
      .i_d    (i_fec_mode_lane),
      .o_q    (fec_mode_core)
  );

  gys_flit_pack #(
      .ROW_W  (ROW_W),
      .NUM_VCS(NUM_VCS)
  ) u_flit_pack (
      .i_clk             (i_clk_core),
      .i_rst_n           (i_link_rst_core_n),
      .i_cfg             (i_pack_cfg),
      .i_fec_mode        (fec_mode_core),
      .i_msg_valid       (msg_valid),
      .o_msg_ready       (msg_ready),
      .i_msg_vc          (msg_vc),
      .i_msg_slots       (msg_slots),
      .i_msg_poison      (msg_poison),
      .i_msg_data        (msg_data),
      .o_row_valid       (o_row_valid),
      .i_row_ready       (i_row_ready),
      .o_row_data        (o_row_data),
      .o_row_last        (o_row_last),
      .o_evt_flit        (evt_pack_flit),
      .o_evt_flit_timeout(evt_pack_flit_timeout)
  );

  // ---------------------------------------------------------------------------------------
  // Credit crossings: this end's grants to the framer, far-end grants to the sender side,
  // the credit-flit request and its acknowledge. Counts are cumulative, so a snapshot taken
  // at any time is safe; the snapshots are refreshed on every round trip of the crossing.
  // ---------------------------------------------------------------------------------------
  gys_pkg::credit_t [NUM_VCS-1:0] grant_cum_core;
  logic                           grant_src_ready;
  logic                           grant_dst_valid;
  gys_pkg::credit_t [NUM_VCS-1:0] fe_credit_core;
  logic                           fe_credit_src_ready;
  logic                           fe_credit_valid;
  logic                           credit_flit_req_core;
  logic                           credit_flit_sent_core;
  logic                           credit_sent_valid;
  logic                           credit_sent_ready;
  gys_pkg::credit_t [NUM_VCS-1:0] credit_sent_cum_lane;
  gys_pkg::credit_t [NUM_VCS-1:0] credit_sent_cum_core;

  gys_bus_sync #(
      .WIDTH(CREDIT_BUS_W)
  ) u_grant_sync (
      .i_src_clk  (i_clk_core),
      .i_src_rst_n(i_link_rst_core_n),
      .i_src_valid(1'b1),
      .o_src_ready(grant_src_ready),
      .i_src_data (grant_cum_core),
      .i_dst_clk  (i_clk_lane),
      .i_dst_rst_n(i_link_rst_lane_n),
      .o_dst_valid(grant_dst_valid),
      .o_dst_data (o_grant_cum_lane)
  );

  gys_bus_sync #(
      .WIDTH(CREDIT_BUS_W)
  ) u_fe_credit_sync (
      .i_src_clk  (i_clk_lane),
      .i_src_rst_n(i_link_rst_lane_n),
      .i_src_valid(1'b1),
      .o_src_ready(fe_credit_src_ready),
      .i_src_data (i_fe_credit_lane),
      .i_dst_clk  (i_clk_core),
      .i_dst_rst_n(i_link_rst_core_n),
      .o_dst_valid(fe_credit_valid),
      .o_dst_data (fe_credit_core)
  );

  gys_sync u_credit_req_sync (
      .i_clk  (i_clk_lane),
      .i_rst_n(i_link_rst_lane_n),
      .i_d    (credit_flit_req_core),
      .o_q    (o_credit_flit_req_lane)
  );

  // The counts every non-null control flit carried go back to the core with its report: the
  // credit unit measures unreturned credit against them, not against the grants of the
  // report's arrival. Control flits may start at consecutive flit boundaries, closer than this
  // crossing's busy time: a report that finds it busy waits in gys_credit_sent_hold and newer
  // ones merge into it. The counts are cumulative, so the report that crosses covers them all.
  gys_credit_sent_hold #(
      .NUM_VCS(NUM_VCS)
  ) u_credit_sent_hold (
      .i_clk     (i_clk_lane),
      .i_rst_n   (i_link_rst_lane_n),
      .i_sent    (i_credit_flit_sent_lane),
      .i_sent_cum(i_credit_sent_cum_lane),
      .o_valid   (credit_sent_valid),
      .i_ready   (credit_sent_ready),
      .o_data    (credit_sent_cum_lane)
  );

  gys_bus_sync #(
      .WIDTH(CREDIT_BUS_W)
  ) u_credit_sent_sync (
      .i_src_clk  (i_clk_lane),
      .i_src_rst_n(i_link_rst_lane_n),
      .i_src_valid(credit_sent_valid),
      .o_src_ready(credit_sent_ready),
      .i_src_data (credit_sent_cum_lane),
      .i_dst_clk  (i_clk_core),
      .i_dst_rst_n(i_link_rst_core_n),
      .o_dst_valid(credit_flit_sent_core),
      .o_dst_data (credit_sent_cum_core)
  );

  // ---------------------------------------------------------------------------------------
  // Receive: credits and the receive buffer
  // ---------------------------------------------------------------------------------------
  logic [NUM_VCS-1:0][gys_pkg::RX_CNT_W-1:0] rcvd_slots;
  logic [NUM_VCS-1:0][gys_pkg::RX_CNT_W-1:0] freed_slots;
  logic [NUM_VCS-1:0][                 10:0] held_slots;
  logic                                      evt_credit_flit_req;

  gys_credit #(
      .NUM_VCS    (NUM_VCS),
      .ROW_W      (ROW_W),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_credit (
      .i_clk                (i_clk_core),
      .i_rst_n              (i_rst_core_n),
      .i_link_rst_n         (i_link_rst_core_n),
      .i_cfg                (i_credit_cfg),
      .i_fe_credit_valid    (fe_credit_valid),
      .i_fe_credit          (fe_credit_core),
      .i_consume            (credit_consume),
      .i_consume_slots      (credit_consume_slots),
      .o_avail              (credit_avail),
      .i_rcvd_slots         (rcvd_slots),
      .i_freed_slots        (freed_slots),
      .o_grant_cum          (grant_cum_core),
      .o_credit_flit_req    (credit_flit_req_core),
      .i_credit_flit_sent   (credit_flit_sent_core),
      .i_credit_sent_cum    (credit_sent_cum_core),
      .o_held_slots         (held_slots),
      .o_evt_credit_flit_req(evt_credit_flit_req)
  );

  logic [NUM_VCS-1:0] evt_rxb_msg_out;
  logic [NUM_VCS-1:0] evt_rxb_overrun;
  logic [NUM_VCS-1:0] evt_rxb_len_err;
  logic [NUM_VCS-1:0] evt_rxb_abort;

  gys_rx_buf #(
      .NUM_VCS    (NUM_VCS),
      .ROW_W      (ROW_W),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_rx_buf (
      .i_clk        (i_clk_core),
      .i_rst_n      (i_rst_core_n),
      .i_link_rst_n (i_link_rst_core_n),
      .i_grant_cum  (grant_cum_core),
      .i_slot_valid (i_slot_valid),
      .o_slot_ready (o_slot_ready),
      .i_slot_tag   (i_slot_tag),
      .i_slot_data  (i_slot_data),
      .i_slot_ctl   (i_slot_ctl),
      .i_cut_thru   (i_cut_thru),
      .o_m_tvalid   (o_m_axis_tvalid),
      .i_m_tready   (i_m_axis_tready),
      .o_m_tdata    (o_m_axis_tdata),
      .o_m_tkeep    (o_m_axis_tkeep),
      .o_m_tlast    (o_m_axis_tlast),
      .o_m_tuser    (o_m_axis_tuser),
      .o_rcvd_slots (rcvd_slots),
      .o_freed_slots(freed_slots),
      .o_evt_msg_out(evt_rxb_msg_out),
      .o_evt_overrun(evt_rxb_overrun),
      .o_evt_len_err(evt_rxb_len_err),
      .o_evt_abort  (evt_rxb_abort)
  );

  // ---------------------------------------------------------------------------------------
  // Status, trace context and events. Fields of absent VCs stay zero; the sideband's event
  // fields stay zero here and are filled by the management side.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_core_status
    o_core_status = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      o_core_status.credit_avail[v]     = credit_avail[v];
      o_core_status.held_slots[v]       = held_slots[v];
      o_core_status.frame_err_sticky[v] = frame_err_sticky[v];
    end
  end

  always_comb begin : c_ctx_core
    o_ctx_core = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      o_ctx_core.credit_avail[v] = credit_avail[v];
    end
  end

  always_comb begin : c_evt_core
    o_evt_core = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      o_evt_core.msg_in[v]       = evt_qos_msg[v];
      o_evt_core.slots_in[v]     = evt_qos_msg_slots[v];
      o_evt_core.frame_err[v]    = evt_qos_frame_err[v];
      o_evt_core.credit_stall[v] = evt_qos_credit_stall[v];
      o_evt_core.token_empty[v]  = evt_qos_token_empty[v];
      o_evt_core.msg_out[v]      = evt_rxb_msg_out[v];
      o_evt_core.rxb_overrun[v]  = evt_rxb_overrun[v];
      o_evt_core.rxb_len_err[v]  = evt_rxb_len_err[v];
      o_evt_core.rxb_abort[v]    = evt_rxb_abort[v];
      o_evt_core.inj_poison[v]   = evt_qos_inj_poison[v];
    end
    o_evt_core.pack_flit    = evt_pack_flit;
    o_evt_core.pack_timeout = evt_pack_flit_timeout;
    o_evt_core.credit_req   = evt_credit_flit_req;
  end

  // The ready and valid of the snapshot crossings (offered every cycle) have no user.
  logic unused_xing;

  assign unused_xing = ^{grant_src_ready, grant_dst_valid, fe_credit_src_ready};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The report crossing is busy for 3 core plus 2 lane cycles, plus one of each for sampling
  // (about 6 lane cycles at 500 MHz core, 390.625 MHz lane): a waiting report crosses within
  // SENT_WAIT_MAX lane cycles, which the framer's credit-flit spacing (16 lane cycles) counts on.
  localparam int unsigned SENT_WAIT_MAX = 8;

  a_credit_sent_wait :
  assert property (@(posedge i_clk_lane) disable iff (!i_link_rst_lane_n || !i_link_rst_core_n)
      credit_sent_valid && !credit_sent_ready |-> ##[1:SENT_WAIT_MAX] credit_sent_ready)
  else $error("gys_c2c_fabric: control-flit report kept from the credit unit too long");

`endif

endmodule
