// gys_c2c: Geyser-C2C socket-to-socket link controller, top level.
//
// Function: fabric-side AXI4-Stream ports per VC, the link layer and the lane path per
//           direction, the sideband, the APB4 register slave, the trace AXI4 write master and
//           three level interrupts: every unit of the block, the crossings between their
//           domains through the common cells, and the gathering of their events.
// Latency:  see doc/architecture.rst (latency budget) and each unit's page.
// Handshakes: AXI4-Stream valid/ready on the fabric ports, APB4 on the register port, AXI4 on
//           the trace port. The PHY transmit block has no handshake: one block per lane clock.
// Clocks:   i_clk_core (core), i_clk_lane (transmit lane clock), i_phy_rx_clk (one per lane),
//           i_clk_apb (APB). i_rst_n is synchronized into every domain by gys_rst_sync.
module gys_c2c #(
    parameter int unsigned NUM_LANES = gys_cfg_pkg::NUM_LANES_TAB[gys_cfg_pkg::CFG_SOCKET],
    parameter int unsigned NUM_VCS = gys_cfg_pkg::NUM_VCS_TAB[gys_cfg_pkg::CFG_SOCKET],
    parameter int unsigned REPLAY_DEPTH = gys_cfg_pkg::REPLAY_DEPTH_TAB[gys_cfg_pkg::CFG_SOCKET],
    parameter int unsigned RXBUF_BYTES = gys_cfg_pkg::RXBUF_BYTES_TAB[gys_cfg_pkg::CFG_SOCKET],
    parameter int unsigned TRACE_DEPTH = gys_cfg_pkg::TRACE_DEPTH_TAB[gys_cfg_pkg::CFG_SOCKET],
    parameter int unsigned NUM_COUNTERS = gys_cfg_pkg::NUM_COUNTERS_TAB[gys_cfg_pkg::CFG_SOCKET],
    parameter int unsigned DESKEW_DEPTH = gys_cfg_pkg::DESKEW_DEPTH_TAB[gys_cfg_pkg::CFG_SOCKET],
    // Derived; not to be overridden.
    parameter int unsigned ROW_W = 64 * NUM_LANES,
    parameter int unsigned NUM_PHY = NUM_LANES + 1,
    parameter int unsigned APB_ADDR_W = 16,
    parameter int unsigned AXI_ADDR_W = 48,
    parameter int unsigned AXI_ID_W = 4,
    parameter int unsigned AXI_DATA_W = 128
) (
    // Clocks and reset
    input  logic                                               i_clk_core,
    input  logic                                               i_clk_lane,
    input  logic                                               i_clk_apb,
    input  logic                                               i_rst_n,
    // Fabric ingress: AXI4-Stream slave per VC
    input  logic               [     NUM_VCS-1:0]              i_s_axis_tvalid,
    output logic               [     NUM_VCS-1:0]              o_s_axis_tready,
    input  logic               [     NUM_VCS-1:0][  ROW_W-1:0] i_s_axis_tdata,
    input  logic               [     NUM_VCS-1:0][ROW_W/8-1:0] i_s_axis_tkeep,
    input  logic               [     NUM_VCS-1:0]              i_s_axis_tlast,
    input  logic               [     NUM_VCS-1:0]              i_s_axis_tuser,
    // Fabric egress: AXI4-Stream master per VC
    output logic               [     NUM_VCS-1:0]              o_m_axis_tvalid,
    input  logic               [     NUM_VCS-1:0]              i_m_axis_tready,
    output logic               [     NUM_VCS-1:0][  ROW_W-1:0] o_m_axis_tdata,
    output logic               [     NUM_VCS-1:0][ROW_W/8-1:0] o_m_axis_tkeep,
    output logic               [     NUM_VCS-1:0]              o_m_axis_tlast,
    output logic               [     NUM_VCS-1:0]              o_m_axis_tuser,
    // PHY transmit, per physical lane, in i_clk_lane
    output logic               [     NUM_PHY-1:0][       63:0] o_phy_tx_data,
    output gys_pkg::sync_hdr_t [     NUM_PHY-1:0]              o_phy_tx_hdr,
    input  logic               [     NUM_PHY-1:0]              i_phy_tx_ready,
    // PHY receive, per physical lane, in that lane's recovered clock
    input  logic               [     NUM_PHY-1:0]              i_phy_rx_clk,
    input  logic               [     NUM_PHY-1:0]              i_phy_rx_valid,
    input  logic               [     NUM_PHY-1:0][       63:0] i_phy_rx_data,
    input  logic               [     NUM_PHY-1:0][        1:0] i_phy_rx_hdr,
    input  logic               [     NUM_PHY-1:0]              i_phy_sig_det,
    // Sideband: forwarded clock and data each way
    output logic                                               o_sb_clk,
    output logic                                               o_sb_data,
    input  logic                                               i_sb_clk,
    input  logic                                               i_sb_data,
    // APB4 register slave, in i_clk_apb
    input  logic                                               i_apb_psel,
    input  logic                                               i_apb_penable,
    input  logic                                               i_apb_pwrite,
    input  logic               [  APB_ADDR_W-1:0]              i_apb_paddr,
    input  logic               [            31:0]              i_apb_pwdata,
    input  logic               [             3:0]              i_apb_pstrb,
    input  logic               [             2:0]              i_apb_pprot,
    output logic                                               o_apb_pready,
    output logic               [            31:0]              o_apb_prdata,
    output logic                                               o_apb_pslverr,
    // AXI4 write master for the trace drain, in i_clk_core
    output logic                                               o_axi_awvalid,
    input  logic                                               i_axi_awready,
    output logic               [    AXI_ID_W-1:0]              o_axi_awid,
    output logic               [  AXI_ADDR_W-1:0]              o_axi_awaddr,
    output logic               [             7:0]              o_axi_awlen,
    output logic               [             2:0]              o_axi_awsize,
    output logic               [             1:0]              o_axi_awburst,
    output logic               [             3:0]              o_axi_awcache,
    output logic               [             2:0]              o_axi_awprot,
    output logic                                               o_axi_wvalid,
    input  logic                                               i_axi_wready,
    output logic               [  AXI_DATA_W-1:0]              o_axi_wdata,
    output logic               [AXI_DATA_W/8-1:0]              o_axi_wstrb,
    output logic                                               o_axi_wlast,
    input  logic                                               i_axi_bvalid,
    output logic                                               o_axi_bready,
    input  logic               [    AXI_ID_W-1:0]              i_axi_bid,
    input  logic               [             1:0]              i_axi_bresp,
    // Level interrupts, in i_clk_core
    output logic                                               o_irq_err,
    output logic                                               o_irq_link,
    output logic                                               o_irq_dbg
);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!gys_cfg_pkg::params_ok(
          NUM_LANES,
          NUM_VCS,
          ROW_W,
          REPLAY_DEPTH,
          RXBUF_BYTES,
          TRACE_DEPTH,
          NUM_COUNTERS,
          DESKEW_DEPTH
      )) begin : g_bad_params
    $error("gys_c2c: illegal parameter set");
  end
  if ((ROW_W != 64 * NUM_LANES) || (NUM_PHY != NUM_LANES + 1)) begin : g_bad_derived
    $error("gys_c2c: derived parameters ROW_W and NUM_PHY must not be overridden");
  end
  if (AXI_DATA_W != 128) begin : g_bad_axi
    $error("gys_c2c: the trace master is 128 bits wide");
  end

  // ---------------------------------------------------------------------------------------
  // Resets: the block reset synchronized into each domain
  // ---------------------------------------------------------------------------------------
  logic rst_core_n;
  logic rst_lane_n;
  logic rst_apb_n;

  gys_rst_sync u_rst_sync_core (
      .i_clk  (i_clk_core),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_core_n)
  );

  gys_rst_sync u_rst_sync_lane (
      .i_clk  (i_clk_lane),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_lane_n)
  );

  gys_rst_sync u_rst_sync_apb (
      .i_clk  (i_clk_apb),
      .i_rst_n(i_rst_n),
      .o_rst_n(rst_apb_n)
  );

  // ---------------------------------------------------------------------------------------
  // Derived constants
  // ---------------------------------------------------------------------------------------
  localparam int unsigned SLOTS_PER_ROW = ROW_W / gys_pkg::SLOT_W;
  localparam int unsigned ROWS_PER_FLIT = gys_pkg::FLIT_W / ROW_W;
  localparam int unsigned SLOT_CNT_W = $clog2(SLOTS_PER_ROW + 1);
  localparam logic [7:0] CFG_ID = gys_pkg::cfg_id(NUM_VCS, NUM_LANES);
  // Core-to-lane FIFO: two flits of rows at least, eight entries at least.
  localparam int unsigned C2L_DEPTH = (2 * ROWS_PER_FLIT > 8) ? 2 * ROWS_PER_FLIT : 8;
  localparam int unsigned C2L_W = ROW_W + 1;
  // Lane-to-core FIFO: the core drains one entry per core cycle, faster than the lane clock
  // fills it; the depth covers the pointer crossing latency with margin.
  localparam int unsigned L2C_DEPTH = 16;
  localparam int unsigned L2C_W = SLOTS_PER_ROW * (gys_pkg::SLOT_TAG_W + gys_pkg::SLOT_W);
  localparam int unsigned CREDIT_BUS_W = NUM_VCS * gys_pkg::CREDIT_W;

  // ---------------------------------------------------------------------------------------
  // Tuning values: the applied set of gys_regs (core domain: QoS, packer, credit; lane
  // domain: replay, lanes)
  // ---------------------------------------------------------------------------------------
  gys_pkg::qos_cfg_t qos_cfg;
  gys_pkg::pack_cfg_t pack_cfg;
  gys_pkg::replay_cfg_t replay_cfg;
  gys_pkg::credit_cfg_t credit_cfg;
  gys_pkg::lane_cfg_t lane_cfg;

  // Register unit: status in, controls and injection hooks out, register bus targets
  gys_reg_pkg::lane_status_t lane_status;
  gys_reg_pkg::core_status_t core_status;
  logic [15:0] rtt_last_r;  // last ACK round trip, lane cycles
  logic [NUM_VCS-1:0] frame_err_clr;
  logic sw_retrain;
  logic clear_failed;
  logic [NUM_PHY-1:0] force_fail;
  logic link_disable;
  logic inj_flit_crc;
  logic inj_seq;
  logic inj_ack_drop;
  logic inj_nack_drop;
  logic [NUM_PHY-1:0] inj_bit_flip;
  logic [6:0] inj_bit;
  logic [NUM_PHY-1:0] inj_prbs_err;
  logic [NUM_VCS-1:0] inj_poison;
  logic sb_inj_crc;
  gys_reg_pkg::irq_vec_t irq_raw;
  logic ts_wrap;
  logic dbg_req_valid;
  gys_reg_pkg::reg_req_t dbg_req;
  logic dbg_rsp_valid;
  gys_reg_pkg::reg_rsp_t dbg_rsp;
  logic sb_req_valid;
  gys_reg_pkg::reg_req_t sb_req;
  logic sb_rsp_valid;
  gys_reg_pkg::reg_rsp_t sb_rsp;
  logic win_req_valid;
  gys_reg_pkg::reg_req_t win_req;
  logic win_rsp_valid;
  gys_reg_pkg::reg_rsp_t win_rsp;
  logic rmt_req_valid;
  logic rmt_req_ready;
  gys_reg_pkg::reg_req_t rmt_req;
  logic rmt_rsp_valid;
  gys_reg_pkg::reg_rsp_t rmt_rsp;
  gys_reg_pkg::dbg_irq_t dbg_irq;
  gys_reg_pkg::sb_irq_t sb_irq;
  // Sideband: parameters, repair crossings, events
  gys_reg_pkg::sb_param_t sb_param_lane_r;  // assembled in the lane domain
  gys_reg_pkg::sb_param_t sb_param_lane_nxt;
  gys_reg_pkg::sb_param_t sb_local_param;  // core-domain copy
  gys_reg_pkg::sb_param_t sb_far_param;
  logic sb_far_param_valid;
  logic sb_param_src_ready;
  logic sb_param_dst_valid;
  gys_reg_pkg::irq_vec_t sb_far_irq_raw;
  gys_sb_pkg::sb_evt_t sb_evt;
  logic fail_report_valid;  // lane domain
  logic [gys_pkg::LANE_ID_W-1:0] fail_report_lane;
  logic fail_rep_wr_ready;
  logic [2:0] fail_rep_wr_level;
  logic [2:0] fail_rep_rd_level;
  logic sb_fail_valid;  // core domain
  logic [gys_pkg::LANE_ID_W-1:0] sb_fail_lane;
  logic sb_far_fail_valid;  // core domain
  logic [gys_pkg::LANE_ID_W-1:0] sb_far_fail_lane;
  logic far_fail_wr_ready;
  logic [2:0] far_fail_wr_level;
  logic [2:0] far_fail_rd_level;
  logic far_fail_valid;  // lane domain
  logic [gys_pkg::LANE_ID_W-1:0] far_fail_lane;

  // ---------------------------------------------------------------------------------------
  // Link reset: from gys_train in the lane domain, crossed into the core domain
  // ---------------------------------------------------------------------------------------
  logic train_link_rst_n;  // lane domain, low during the block reset as well
  logic link_rst_lane_n;
  logic link_rst_core_sync_n;
  logic link_rst_core_n;

  assign link_rst_lane_n = train_link_rst_n;

  gys_rst_sync u_rst_sync_link_core (
      .i_clk  (i_clk_core),
      .i_rst_n(link_rst_lane_n),
      .o_rst_n(link_rst_core_sync_n)
  );

  // The block reset reaches the core domain directly so that the link reset holds from the first
  // core cycle of a block reset, before the lane domain's value has crossed.
  assign link_rst_core_n = rst_core_n & link_rst_core_sync_n;

  // ---------------------------------------------------------------------------------------
  // Core domain: ingress, arbiter and packer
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
      .i_rst_n               (rst_core_n),
      .i_s_tvalid            (i_s_axis_tvalid),
      .o_s_tready            (o_s_axis_tready),
      .i_s_tdata             (i_s_axis_tdata),
      .i_s_tkeep             (i_s_axis_tkeep),
      .i_s_tlast             (i_s_axis_tlast),
      .i_s_tuser             (i_s_axis_tuser),
      .i_cfg                 (qos_cfg),
      .i_credit_avail        (credit_avail),
      .o_credit_consume      (credit_consume),
      .o_credit_consume_slots(credit_consume_slots),
      .o_msg_valid           (msg_valid),
      .i_msg_ready           (msg_ready),
      .o_msg_vc              (msg_vc),
      .o_msg_slots           (msg_slots),
      .o_msg_poison          (msg_poison),
      .o_msg_data            (msg_data),
      .i_inj_poison          (inj_poison),
      .o_evt_inj_poison      (evt_qos_inj_poison),
      .i_frame_err_clr       (frame_err_clr),
      .o_frame_err_sticky    (frame_err_sticky),
      .o_evt_msg             (evt_qos_msg),
      .o_evt_msg_slots       (evt_qos_msg_slots),
      .o_evt_credit_stall    (evt_qos_credit_stall),
      .o_evt_token_empty     (evt_qos_token_empty),
      .o_evt_frame_err       (evt_qos_frame_err),
      .o_ts_wrap             (ts_wrap)
  );

  logic             pack_row_valid;
  logic             pack_row_ready;
  logic [ROW_W-1:0] pack_row_data;
  logic             pack_row_last;
  logic             evt_pack_flit;
  logic             evt_pack_flit_timeout;

  gys_flit_pack #(
      .ROW_W  (ROW_W),
      .NUM_VCS(NUM_VCS)
  ) u_flit_pack (
      .i_clk             (i_clk_core),
      .i_rst_n           (link_rst_core_n),
      .i_cfg             (pack_cfg),
      .i_msg_valid       (msg_valid),
      .o_msg_ready       (msg_ready),
      .i_msg_vc          (msg_vc),
      .i_msg_slots       (msg_slots),
      .i_msg_poison      (msg_poison),
      .i_msg_data        (msg_data),
      .o_row_valid       (pack_row_valid),
      .i_row_ready       (pack_row_ready),
      .o_row_data        (pack_row_data),
      .o_row_last        (pack_row_last),
      .o_evt_flit        (evt_pack_flit),
      .o_evt_flit_timeout(evt_pack_flit_timeout)
  );

  // ---------------------------------------------------------------------------------------
  // Core-to-lane FIFO: unsequenced flit-body rows with the last-row mark
  // ---------------------------------------------------------------------------------------
  logic                       body_valid;
  logic                       body_ready;
  logic [          ROW_W-1:0] body_data;
  logic                       body_last;
  logic [          C2L_W-1:0] c2l_rd_data;
  logic [$clog2(C2L_DEPTH):0] c2l_wr_level;
  logic [$clog2(C2L_DEPTH):0] c2l_rd_level;

  gys_async_fifo #(
      .WIDTH(C2L_W),
      .DEPTH(C2L_DEPTH)
  ) u_c2l_fifo (
      .i_wr_clk  (i_clk_core),
      .i_wr_rst_n(link_rst_core_n),
      .i_wr_valid(pack_row_valid),
      .o_wr_ready(pack_row_ready),
      .i_wr_data ({pack_row_last, pack_row_data}),
      .o_wr_level(c2l_wr_level),
      .i_rd_clk  (i_clk_lane),
      .i_rd_rst_n(link_rst_lane_n),
      .o_rd_valid(body_valid),
      .i_rd_ready(body_ready),
      .o_rd_data (c2l_rd_data),
      .o_rd_level(c2l_rd_level)
  );

  assign body_data = c2l_rd_data[ROW_W-1:0];
  assign body_last = c2l_rd_data[ROW_W];

  // ---------------------------------------------------------------------------------------
  // Credit crossings: this end's grants to the framer, far-end grants to the sender side,
  // the credit-flit request and its acknowledge. Counts are cumulative, so a snapshot taken
  // at any time is safe; the snapshots are refreshed on every round trip of the crossing.
  // ---------------------------------------------------------------------------------------
  gys_pkg::credit_t [NUM_VCS-1:0] grant_cum_core;
  gys_pkg::credit_t [NUM_VCS-1:0] grant_cum_lane;
  logic                           grant_src_ready;
  logic                           grant_dst_valid;
  gys_pkg::credit_t [NUM_VCS-1:0] fe_credit_lane;
  gys_pkg::credit_t [NUM_VCS-1:0] fe_credit_core;
  logic                           fe_credit_src_ready;
  logic                           fe_credit_valid;
  logic                           credit_flit_req_core;
  logic                           credit_flit_req_lane;
  logic                           credit_flit_sent_lane;
  logic                           credit_flit_sent_core;
  logic                           credit_sent_ready;
  gys_pkg::credit_t [NUM_VCS-1:0] credit_sent_cum_lane;
  gys_pkg::credit_t [NUM_VCS-1:0] credit_sent_cum_core;

  gys_bus_sync #(
      .WIDTH(CREDIT_BUS_W)
  ) u_grant_sync (
      .i_src_clk  (i_clk_core),
      .i_src_rst_n(link_rst_core_n),
      .i_src_valid(1'b1),
      .o_src_ready(grant_src_ready),
      .i_src_data (grant_cum_core),
      .i_dst_clk  (i_clk_lane),
      .i_dst_rst_n(link_rst_lane_n),
      .o_dst_valid(grant_dst_valid),
      .o_dst_data (grant_cum_lane)
  );

  gys_bus_sync #(
      .WIDTH(CREDIT_BUS_W)
  ) u_fe_credit_sync (
      .i_src_clk  (i_clk_lane),
      .i_src_rst_n(link_rst_lane_n),
      .i_src_valid(1'b1),
      .o_src_ready(fe_credit_src_ready),
      .i_src_data (fe_credit_lane),
      .i_dst_clk  (i_clk_core),
      .i_dst_rst_n(link_rst_core_n),
      .o_dst_valid(fe_credit_valid),
      .o_dst_data (fe_credit_core)
  );

  gys_sync u_credit_req_sync (
      .i_clk  (i_clk_lane),
      .i_rst_n(link_rst_lane_n),
      .i_d    (credit_flit_req_core),
      .o_q    (credit_flit_req_lane)
  );

  // The counts a credit flit carried go back to the core with its report: the credit unit
  // measures unreturned credit against them, not against the grants of the report's arrival.
  // The framer spaces credit flits further apart than this crossing's busy time, so no report
  // is lost; a lost one would only cost one more credit flit.
  gys_bus_sync #(
      .WIDTH(CREDIT_BUS_W)
  ) u_credit_sent_sync (
      .i_src_clk  (i_clk_lane),
      .i_src_rst_n(link_rst_lane_n),
      .i_src_valid(credit_flit_sent_lane),
      .o_src_ready(credit_sent_ready),
      .i_src_data (credit_sent_cum_lane),
      .i_dst_clk  (i_clk_core),
      .i_dst_rst_n(link_rst_core_n),
      .o_dst_valid(credit_flit_sent_core),
      .o_dst_data (credit_sent_cum_core)
  );

  // ---------------------------------------------------------------------------------------
  // Core domain: credits and the receive buffer
  // ---------------------------------------------------------------------------------------
  logic [NUM_VCS-1:0][SLOT_CNT_W-1:0] rcvd_slots;
  logic [NUM_VCS-1:0][SLOT_CNT_W-1:0] freed_slots;
  logic [NUM_VCS-1:0][          10:0] held_slots;
  logic                               evt_credit_flit_req;

  gys_credit #(
      .NUM_VCS    (NUM_VCS),
      .ROW_W      (ROW_W),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_credit (
      .i_clk                (i_clk_core),
      .i_rst_n              (rst_core_n),
      .i_link_rst_n         (link_rst_core_n),
      .i_cfg                (credit_cfg),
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

  logic                                                        slot_valid_core;
  logic                                                        slot_ready_core;
  gys_pkg::slot_tag_t [SLOTS_PER_ROW-1:0]                      slot_tag_core;
  logic               [SLOTS_PER_ROW-1:0][gys_pkg::SLOT_W-1:0] slot_data_core;
  logic               [      NUM_VCS-1:0]                      evt_rxb_msg_out;
  logic               [      NUM_VCS-1:0]                      evt_rxb_overrun;
  logic               [      NUM_VCS-1:0]                      evt_rxb_len_err;

  gys_rx_buf #(
      .NUM_VCS    (NUM_VCS),
      .ROW_W      (ROW_W),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_rx_buf (
      .i_clk        (i_clk_core),
      .i_rst_n      (rst_core_n),
      .i_link_rst_n (link_rst_core_n),
      .i_grant_cum  (grant_cum_core),
      .i_slot_valid (slot_valid_core),
      .o_slot_ready (slot_ready_core),
      .i_slot_tag   (slot_tag_core),
      .i_slot_data  (slot_data_core),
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
      .o_evt_len_err(evt_rxb_len_err)
  );

  // ---------------------------------------------------------------------------------------
  // Lane-to-core FIFO: accepted slot entries
  // ---------------------------------------------------------------------------------------
  logic                                                          slot_valid_lane;
  logic                                                          slot_ready_lane;
  gys_pkg::slot_tag_t [  SLOTS_PER_ROW-1:0]                      slot_tag_lane;
  logic               [  SLOTS_PER_ROW-1:0][gys_pkg::SLOT_W-1:0] slot_data_lane;
  logic               [$clog2(L2C_DEPTH):0]                      l2c_wr_level;
  logic               [$clog2(L2C_DEPTH):0]                      l2c_rd_level;

  gys_async_fifo #(
      .WIDTH(L2C_W),
      .DEPTH(L2C_DEPTH)
  ) u_l2c_fifo (
      .i_wr_clk  (i_clk_lane),
      .i_wr_rst_n(link_rst_lane_n),
      .i_wr_valid(slot_valid_lane),
      .o_wr_ready(slot_ready_lane),
      .i_wr_data ({slot_tag_lane, slot_data_lane}),
      .o_wr_level(l2c_wr_level),
      .i_rd_clk  (i_clk_core),
      .i_rd_rst_n(link_rst_core_n),
      .o_rd_valid(slot_valid_core),
      .i_rd_ready(slot_ready_core),
      .o_rd_data ({slot_tag_core, slot_data_core}),
      .o_rd_level(l2c_rd_level)
  );

  // ---------------------------------------------------------------------------------------
  // Lane domain: replay and framer, receive check
  // ---------------------------------------------------------------------------------------
  logic                                               rx_ack_valid;
  gys_pkg::seq_t                                      rx_ack;
  logic                                               rx_nack;
  logic                                               rx_init_valid;
  gys_pkg::init_fields_t                              rx_init;
  logic                                               rx_other_valid;
  gys_pkg::seq_t                                      local_ack;
  logic                                               local_acc;
  logic                                               nack_req;
  logic                                               lanes_up;
  logic                                               retrain;
  logic                                               retrain_req;
  logic                                               init_done;
  logic                                               far_reset;
  logic                                               tx_row_valid;
  logic                                               tx_row_ready;
  logic                  [                 ROW_W-1:0] tx_row_data;
  logic                                               tx_row_first;
  logic                  [$clog2(REPLAY_DEPTH+1)-1:0] replay_outstanding;
  logic                                               rtt_valid;
  logic                  [                      15:0] rtt;
  logic                  [                       7:0] evt_replay;
  logic                  [                       3:0] evt_replay_inj;


  gys_replay #(
      .ROW_W       (ROW_W),
      .NUM_VCS     (NUM_VCS),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .CFG_ID      (CFG_ID)
  ) u_replay (
      .i_clk              (i_clk_lane),
      .i_rst_n            (link_rst_lane_n),
      .i_cfg              (replay_cfg),
      .i_body_valid       (body_valid),
      .o_body_ready       (body_ready),
      .i_body_data        (body_data),
      .i_body_last        (body_last),
      .i_rx_ack_valid     (rx_ack_valid),
      .i_rx_ack           (rx_ack),
      .i_rx_nack          (rx_nack),
      .i_rx_init_valid    (rx_init_valid),
      .i_rx_init          (rx_init),
      .i_rx_other_valid   (rx_other_valid),
      .i_local_ack        (local_ack),
      .i_local_acc        (local_acc),
      .i_nack_req         (nack_req),
      .i_credit_cum       (grant_cum_lane),
      .i_credit_flit_req  (credit_flit_req_lane),
      .o_credit_flit_sent (credit_flit_sent_lane),
      .o_credit_sent_cum  (credit_sent_cum_lane),
      .i_lanes_up         (lanes_up),
      .i_retrain          (retrain),
      .o_retrain_req      (retrain_req),
      .o_init_done        (init_done),
      .o_far_reset        (far_reset),
      .i_inj_crc          (inj_flit_crc),
      .i_inj_seq          (inj_seq),
      .i_inj_ack_drop     (inj_ack_drop),
      .i_inj_nack_drop    (inj_nack_drop),
      .o_row_valid        (tx_row_valid),
      .i_row_ready        (tx_row_ready),
      .o_row_data         (tx_row_data),
      .o_row_first        (tx_row_first),
      .o_outstanding      (replay_outstanding),
      .o_rtt_valid        (rtt_valid),
      .o_rtt              (rtt),
      .o_evt_tx_data      (evt_replay[0]),
      .o_evt_tx_ctrl      (evt_replay[1]),
      .o_evt_replay       (evt_replay[2]),
      .o_evt_replay_flit  (evt_replay[3]),
      .o_evt_timer_expiry (evt_replay[4]),
      .o_evt_nack_sent    (evt_replay[5]),
      .o_evt_nack_rcvd    (evt_replay[6]),
      .o_evt_ack_sent     (evt_replay[7]),
      .o_evt_inj_crc      (evt_replay_inj[0]),
      .o_evt_inj_seq      (evt_replay_inj[1]),
      .o_evt_inj_ack_drop (evt_replay_inj[2]),
      .o_evt_inj_nack_drop(evt_replay_inj[3])
  );

  logic             rx_row_valid;
  logic [ROW_W-1:0] rx_row_data;
  logic             rx_row_first;
  logic [      8:0] evt_rx_check;

  gys_rx_check #(
      .ROW_W       (ROW_W),
      .NUM_VCS     (NUM_VCS),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .CFG_ID      (CFG_ID)
  ) u_rx_check (
      .i_clk              (i_clk_lane),
      .i_rst_n            (link_rst_lane_n),
      .i_row_valid        (rx_row_valid),
      .i_row_data         (rx_row_data),
      .i_row_first        (rx_row_first),
      .i_lanes_up         (lanes_up),
      .i_init_done        (init_done),
      .o_slot_valid       (slot_valid_lane),
      .i_slot_ready       (slot_ready_lane),
      .o_slot_tag         (slot_tag_lane),
      .o_slot_data        (slot_data_lane),
      .o_rx_ack_valid     (rx_ack_valid),
      .o_rx_ack           (rx_ack),
      .o_rx_nack          (rx_nack),
      .o_rx_init_valid    (rx_init_valid),
      .o_rx_init          (rx_init),
      .o_rx_other_valid   (rx_other_valid),
      .o_local_ack        (local_ack),
      .o_local_acc        (local_acc),
      .o_nack_req         (nack_req),
      .o_fe_credit        (fe_credit_lane),
      .o_evt_rx_data      (evt_rx_check[0]),
      .o_evt_rx_ctrl      (evt_rx_check[1]),
      .o_evt_crc_err      (evt_rx_check[2]),
      .o_evt_seq_gap      (evt_rx_check[3]),
      .o_evt_dup          (evt_rx_check[4]),
      .o_evt_episode      (evt_rx_check[5]),
      .o_evt_bad_ctrl     (evt_rx_check[6]),
      .o_evt_bad_slot     (evt_rx_check[7]),
      .o_evt_slot_overflow(evt_rx_check[8])
  );

  // ---------------------------------------------------------------------------------------
  // Lane domain: training, multi-lane striping and deskew
  // ---------------------------------------------------------------------------------------
  gys_pkg::ltx_mode_e [NUM_LANES:0] tx_mode;
  gys_pkg::width_e tx_width;
  logic [NUM_LANES-1:0][gys_pkg::LANE_ID_W-1:0] tx_map;
  logic [NUM_LANES:0][gys_pkg::LANE_ID_W-1:0] tx_ts_log_lane;
  logic [gys_pkg::MAX_PHY-1:0] tx_ts_rx_good;
  gys_pkg::width_e rx_width;
  logic [NUM_LANES-1:0][gys_pkg::LANE_ID_W-1:0] rx_map;
  logic rx_align_en;
  logic [NUM_LANES:0] rx_invert;
  logic [NUM_LANES:0] rx_locked;
  logic [NUM_LANES:0] prbs_locked;
  logic [NUM_LANES:0] rx_ts_valid;
  gys_pkg::ts_blk_t [NUM_LANES:0] rx_ts;
  logic [NUM_LANES:0] rx_ts_inv;
  logic rx_aligned;
  logic evt_align_lost;
  logic [NUM_LANES:0] align_bad;  // lanes named by an alignment loss
  logic [NUM_LANES:0] align_no_am;  // lanes without an AM at the watchdog
  logic [NUM_LANES-1:0] evt_bip_err;
  logic [NUM_LANES-1:0][3:0] bip_err_bits;
  logic [NUM_LANES-1:0] evt_deskew_ovf;
  logic [NUM_LANES:0] evt_bad_blk;
  logic [3:0] train_state;
  logic [NUM_LANES:0] lane_failed;
  gys_pkg::lane_fail_e [NUM_LANES:0] lane_fail_reason;
  logic tx_ready_drop_sticky;
  logic link_down_sticky;
  logic [2:0] evt_train;
  logic [NUM_LANES:0][63:0] tx_blk_data;
  gys_pkg::sync_hdr_t [NUM_LANES:0] tx_blk_hdr;
  logic [NUM_LANES:0] rx_blk_valid;
  logic [NUM_LANES:0][63:0] rx_blk_data;
  gys_pkg::sync_hdr_t [NUM_LANES:0] rx_blk_hdr;
  logic [NUM_LANES:0][6:0] evt_pcs;
  logic [NUM_LANES:0] evt_lock_lost;
  logic [NUM_LANES:0] evt_inj_bit_flip;
  gys_pkg::retrain_cause_e retrain_cause;

  gys_train #(
      .NUM_LANES(NUM_LANES),
      .CFG_ID   (CFG_ID)
  ) u_train (
      .i_clk                 (i_clk_lane),
      .i_rst_n               (rst_lane_n),
      .i_cfg                 (lane_cfg),
      .i_sw_retrain          (sw_retrain),
      .i_force_fail          (force_fail),
      .i_clear_failed        (clear_failed),
      .i_link_disable        (link_disable),
      .i_far_fail_valid      (far_fail_valid),
      .i_far_fail_lane       (far_fail_lane),
      .i_phy_tx_ready        (i_phy_tx_ready),
      .i_rx_locked           (rx_locked),
      .i_evt_lock_lost       (evt_lock_lost),
      .i_phy_sig_det         (i_phy_sig_det),
      .i_rx_ts_valid         (rx_ts_valid),
      .i_rx_ts               (rx_ts),
      .i_rx_ts_inv           (rx_ts_inv),
      .i_rx_aligned          (rx_aligned),
      .i_evt_align_lost      (evt_align_lost),
      .i_evt_bip_err         (evt_bip_err),
      .i_bip_err_bits        (bip_err_bits),
      .i_align_bad           (align_bad),
      .i_align_no_am         (align_no_am),
      .i_retrain_req         (retrain_req),
      .i_far_reset           (far_reset),
      .i_progress            (rtt_valid),
      .o_tx_mode             (tx_mode),
      .o_tx_width            (tx_width),
      .o_tx_map              (tx_map),
      .o_tx_ts_log_lane      (tx_ts_log_lane),
      .o_tx_ts_rx_good       (tx_ts_rx_good),
      .o_rx_width            (rx_width),
      .o_rx_map              (rx_map),
      .o_rx_align_en         (rx_align_en),
      .o_rx_invert           (rx_invert),
      .o_link_rst_n          (train_link_rst_n),
      .o_lanes_up            (lanes_up),
      .o_retrain             (retrain),
      .o_state               (train_state),
      .o_lane_failed         (lane_failed),
      .o_lane_fail_reason    (lane_fail_reason),
      .o_retrain_cause       (retrain_cause),
      .o_fail_report_valid   (fail_report_valid),
      .o_fail_report_lane    (fail_report_lane),
      .i_fail_report_ready   (fail_rep_wr_ready),
      .o_tx_ready_drop_sticky(tx_ready_drop_sticky),
      .o_link_down_sticky    (link_down_sticky),
      .o_evt_retrain         (evt_train[0]),
      .o_evt_lane_fail       (evt_train[1]),
      .o_evt_link_down       (evt_train[2])
  );

  gys_mlane #(
      .NUM_LANES   (NUM_LANES),
      .DESKEW_DEPTH(DESKEW_DEPTH),
      .CFG_ID      (CFG_ID)
  ) u_mlane (
      .i_clk           (i_clk_lane),
      .i_rst_n         (rst_lane_n),
      .i_cfg           (lane_cfg),
      .i_tx_mode       (tx_mode),
      .i_tx_width      (tx_width),
      .i_tx_map        (tx_map),
      .i_tx_ts_log_lane(tx_ts_log_lane),
      .i_tx_ts_rx_good (tx_ts_rx_good),
      .i_rx_width      (rx_width),
      .i_rx_map        (rx_map),
      .i_rx_align_en   (rx_align_en),
      .i_row_valid     (tx_row_valid),
      .o_row_ready     (tx_row_ready),
      .i_row_data      (tx_row_data),
      .i_row_first     (tx_row_first),
      .o_tx_blk_data   (tx_blk_data),
      .o_tx_blk_hdr    (tx_blk_hdr),
      .i_rx_blk_valid  (rx_blk_valid),
      .i_rx_blk_data   (rx_blk_data),
      .i_rx_blk_hdr    (rx_blk_hdr),
      .o_row_valid     (rx_row_valid),
      .o_row_data      (rx_row_data),
      .o_row_first     (rx_row_first),
      .o_rx_ts_valid   (rx_ts_valid),
      .o_rx_ts         (rx_ts),
      .o_rx_ts_inv     (rx_ts_inv),
      .o_rx_aligned    (rx_aligned),
      .o_evt_align_lost(evt_align_lost),
      .o_evt_bip_err   (evt_bip_err),
      .o_bip_err_bits  (bip_err_bits),
      .o_evt_deskew_ovf(evt_deskew_ovf),
      .o_evt_bad_ctrl  (evt_bad_blk),
      .o_align_bad     (align_bad),
      .o_align_no_am   (align_no_am)
  );

  // ---------------------------------------------------------------------------------------
  // PCS, one per physical lane (data lanes and spare)
  // ---------------------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PHY; p++) begin : g_pcs
    gys_pkg::prbs_mode_e prbs_mode;

    assign prbs_mode = lane_cfg.prbs_lanes[p] ? lane_cfg.prbs_mode : gys_pkg::PRBS_OFF;

    gys_pcs u_pcs (
        .i_clk             (i_clk_lane),
        .i_rst_n           (rst_lane_n),
        .i_tx_invert       (lane_cfg.tx_invert[p]),
        .i_rx_invert       (rx_invert[p]),
        .i_prbs_mode       (prbs_mode),
        .i_prbs_err_inject (inj_prbs_err[p]),
        .i_loopback        (lane_cfg.loopback[p]),
        .i_inj_bit_flip    (inj_bit_flip[p]),
        .i_inj_bit_idx     (inj_bit),
        .i_tx_blk_data     (tx_blk_data[p]),
        .i_tx_blk_hdr      (tx_blk_hdr[p]),
        .o_phy_tx_data     (o_phy_tx_data[p]),
        .o_phy_tx_hdr      (o_phy_tx_hdr[p]),
        .i_phy_rx_clk      (i_phy_rx_clk[p]),
        .i_phy_rx_valid    (i_phy_rx_valid[p]),
        .i_phy_rx_data     (i_phy_rx_data[p]),
        .i_phy_rx_hdr      (i_phy_rx_hdr[p]),
        .i_phy_sig_det     (i_phy_sig_det[p]),
        .o_rx_blk_valid    (rx_blk_valid[p]),
        .o_rx_blk_data     (rx_blk_data[p]),
        .o_rx_blk_hdr      (rx_blk_hdr[p]),
        .o_rx_locked       (rx_locked[p]),
        .o_prbs_locked     (prbs_locked[p]),
        .o_evt_hdr_err     (evt_pcs[p][0]),
        .o_evt_lock_gained (evt_pcs[p][1]),
        .o_evt_lock_lost   (evt_lock_lost[p]),
        .o_evt_skip_ins    (evt_pcs[p][3]),
        .o_evt_skip_del    (evt_pcs[p][4]),
        .o_evt_eb_err      (evt_pcs[p][5]),
        .o_evt_prbs_err    (evt_pcs[p][6]),
        .o_evt_inj_bit_flip(evt_inj_bit_flip[p])
    );

    assign evt_pcs[p][2] = evt_lock_lost[p];
  end

  // ---------------------------------------------------------------------------------------
  // Event gathering: every unit's events into one struct per domain (gys_evt_pkg), and the
  // trace context. Consumers: gys_dbg (counters, trace) and gys_regs (interrupt causes).
  // Fields of absent VCs and lanes stay zero.
  // ---------------------------------------------------------------------------------------
  gys_evt_pkg::evt_core_t       evt_core;
  gys_evt_pkg::evt_lane_t       evt_lane;
  gys_evt_pkg::trace_ctx_lane_t ctx_lane;
  gys_evt_pkg::trace_ctx_core_t ctx_core;
  gys_pkg::seq_t                far_ack_r;  // last cumulative ACK received from the far end

  always_comb begin : c_evt_core
    evt_core = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      evt_core.msg_in[v]       = evt_qos_msg[v];
      evt_core.slots_in[v]     = evt_qos_msg_slots[v];
      evt_core.frame_err[v]    = evt_qos_frame_err[v];
      evt_core.credit_stall[v] = evt_qos_credit_stall[v];
      evt_core.token_empty[v]  = evt_qos_token_empty[v];
      evt_core.msg_out[v]      = evt_rxb_msg_out[v];
      evt_core.rxb_overrun[v]  = evt_rxb_overrun[v];
      evt_core.rxb_len_err[v]  = evt_rxb_len_err[v];
      evt_core.inj_poison[v]   = evt_qos_inj_poison[v];
    end
    evt_core.pack_flit    = evt_pack_flit;
    evt_core.pack_timeout = evt_pack_flit_timeout;
    evt_core.credit_req   = evt_credit_flit_req;
    evt_core.sb_tx_pkt    = sb_evt.tx_pkt;
    evt_core.sb_rx_pkt    = sb_evt.rx_pkt;
    evt_core.sb_crc_err   = sb_evt.crc_err;
    evt_core.sb_retry     = sb_evt.retry;
    evt_core.sb_timeout   = sb_evt.timeout;
    evt_core.sb_down      = sb_evt.down;
    evt_core.sb_dup       = sb_evt.dup;
    evt_core.sb_rmt_req   = sb_evt.rmt_req;
    evt_core.sb_inj_crc   = sb_evt.inj_crc;
    evt_core.sb_repair_tx = sb_evt.repair_tx;
    evt_core.sb_repair_rx = sb_evt.repair_rx;
  end

  always_comb begin : c_evt_lane
    evt_lane               = '0;
    evt_lane.tx_data       = evt_replay[0];
    evt_lane.tx_ctrl       = evt_replay[1];
    evt_lane.replay        = evt_replay[2];
    evt_lane.replay_flit   = evt_replay[3];
    evt_lane.timer_expiry  = evt_replay[4];
    evt_lane.nack_sent     = evt_replay[5];
    evt_lane.nack_rcvd     = evt_replay[6];
    evt_lane.ack_sent      = evt_replay[7];
    evt_lane.inj_crc       = evt_replay_inj[0];
    evt_lane.inj_seq       = evt_replay_inj[1];
    evt_lane.inj_ack_drop  = evt_replay_inj[2];
    evt_lane.inj_nack_drop = evt_replay_inj[3];
    evt_lane.rx_data       = evt_rx_check[0];
    evt_lane.rx_ctrl       = evt_rx_check[1];
    evt_lane.crc_err       = evt_rx_check[2];
    evt_lane.seq_gap       = evt_rx_check[3];
    evt_lane.dup           = evt_rx_check[4];
    evt_lane.episode       = evt_rx_check[5];
    evt_lane.bad_ctrl      = evt_rx_check[6];
    evt_lane.bad_slot      = evt_rx_check[7];
    evt_lane.slot_overflow = evt_rx_check[8];
    evt_lane.align_lost    = evt_align_lost;
    evt_lane.retrain       = evt_train[0];
    evt_lane.lane_fail     = evt_train[1];
    evt_lane.link_down     = evt_train[2];
    for (int p = 0; p < NUM_PHY; p++) begin
      evt_lane.hdr_err[p]      = evt_pcs[p][0];
      evt_lane.lock_gained[p]  = evt_pcs[p][1];
      evt_lane.lock_lost[p]    = evt_pcs[p][2];
      evt_lane.skip_ins[p]     = evt_pcs[p][3];
      evt_lane.skip_del[p]     = evt_pcs[p][4];
      evt_lane.eb_err[p]       = evt_pcs[p][5];
      evt_lane.prbs_err[p]     = evt_pcs[p][6];
      evt_lane.bad_blk[p]      = evt_bad_blk[p];
      evt_lane.inj_bit_flip[p] = evt_inj_bit_flip[p];
    end
    for (int l = 0; l < NUM_LANES; l++) begin
      evt_lane.bip_err[l]    = evt_bip_err[l];
      evt_lane.deskew_ovf[l] = evt_deskew_ovf[l];
    end
  end

  // The far end's cumulative ACK as last received (a context value only: cleared by the link
  // reset like the link layer it describes).
  always_ff @(posedge i_clk_lane) begin
    if (!link_rst_lane_n) begin
      far_ack_r <= gys_pkg::ACK_NONE;
    end else if (rx_ack_valid) begin
      far_ack_r <= rx_ack;
    end
  end

  always_comb begin : c_ctx_lane
    ctx_lane               = '0;
    ctx_lane.local_ack     = local_ack;
    ctx_lane.far_ack       = far_ack_r;
    ctx_lane.outstanding   = 10'(replay_outstanding);
    ctx_lane.train_state   = train_state;
    ctx_lane.retrain_cause = retrain_cause;
    ctx_lane.tx_width      = tx_width;
    ctx_lane.rx_width      = rx_width;
  end

  always_comb begin : c_ctx_core
    ctx_core = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      ctx_core.credit_avail[v] = credit_avail[v];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Register unit
  // ---------------------------------------------------------------------------------------

  always_ff @(posedge i_clk_lane) begin
    if (!rst_lane_n) begin
      rtt_last_r <= '0;
    end else if (rtt_valid) begin
      rtt_last_r <= rtt;
    end
  end

  always_comb begin : c_lane_status
    lane_status                      = '0;
    lane_status.train_state          = train_state;
    lane_status.lanes_up             = lanes_up;
    lane_status.init_done            = init_done;
    lane_status.tx_width             = tx_width;
    lane_status.rx_width             = rx_width;
    lane_status.retrain_cause        = retrain_cause;
    lane_status.tx_ready_drop_sticky = tx_ready_drop_sticky;
    lane_status.link_down_sticky     = link_down_sticky;
    lane_status.replay_outstanding   = 16'(replay_outstanding);
    lane_status.rtt_last             = rtt_last_r;
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_status.tx_map[l] = tx_map[l];
      lane_status.rx_map[l] = rx_map[l];
    end
    for (int p = 0; p < NUM_PHY; p++) begin
      lane_status.lane_failed[p] = lane_failed[p];
      lane_status.fail_reason[p] = lane_fail_reason[p];
      lane_status.rx_locked[p]   = rx_locked[p];
      lane_status.prbs_locked[p] = prbs_locked[p];
    end
  end

  always_comb begin : c_core_status
    core_status = '0;
    for (int v = 0; v < NUM_VCS; v++) begin
      core_status.credit_avail[v]     = credit_avail[v];
      core_status.held_slots[v]       = held_slots[v];
      core_status.frame_err_sticky[v] = frame_err_sticky[v];
    end
  end

  gys_regs #(
      .NUM_LANES   (NUM_LANES),
      .NUM_VCS     (NUM_VCS),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .RXBUF_BYTES (RXBUF_BYTES),
      .TRACE_DEPTH (TRACE_DEPTH),
      .NUM_COUNTERS(NUM_COUNTERS),
      .DESKEW_DEPTH(DESKEW_DEPTH)
  ) u_regs (
      .i_clk_apb        (i_clk_apb),
      .i_rst_apb_n      (rst_apb_n),
      .i_clk_core       (i_clk_core),
      .i_rst_core_n     (rst_core_n),
      .i_link_rst_core_n(link_rst_core_n),
      .i_clk_lane       (i_clk_lane),
      .i_rst_lane_n     (rst_lane_n),
      .i_link_rst_lane_n(link_rst_lane_n),
      .i_apb_psel       (i_apb_psel),
      .i_apb_penable    (i_apb_penable),
      .i_apb_pwrite     (i_apb_pwrite),
      .i_apb_paddr      (i_apb_paddr),
      .i_apb_pwdata     (i_apb_pwdata),
      .i_apb_pstrb      (i_apb_pstrb),
      .i_apb_pprot      (i_apb_pprot),
      .o_apb_pready     (o_apb_pready),
      .o_apb_prdata     (o_apb_prdata),
      .o_apb_pslverr    (o_apb_pslverr),
      .o_dbg_req_valid  (dbg_req_valid),
      .o_dbg_req        (dbg_req),
      .i_dbg_rsp_valid  (dbg_rsp_valid),
      .i_dbg_rsp        (dbg_rsp),
      .o_sb_req_valid   (sb_req_valid),
      .o_sb_req         (sb_req),
      .i_sb_rsp_valid   (sb_rsp_valid),
      .i_sb_rsp         (sb_rsp),
      .o_win_req_valid  (win_req_valid),
      .o_win_req        (win_req),
      .i_win_rsp_valid  (win_rsp_valid),
      .i_win_rsp        (win_rsp),
      .i_rmt_req_valid  (rmt_req_valid),
      .o_rmt_req_ready  (rmt_req_ready),
      .i_rmt_req        (rmt_req),
      .o_rmt_rsp_valid  (rmt_rsp_valid),
      .o_rmt_rsp        (rmt_rsp),
      .o_qos_cfg        (qos_cfg),
      .o_pack_cfg       (pack_cfg),
      .o_credit_cfg     (credit_cfg),
      .i_ts_wrap        (ts_wrap),
      .o_replay_cfg     (replay_cfg),
      .o_lane_cfg       (lane_cfg),
      .i_lane_status    (lane_status),
      .i_core_status    (core_status),
      .o_frame_err_clr  (frame_err_clr),
      .o_sw_retrain     (sw_retrain),
      .o_clear_failed   (clear_failed),
      .o_force_fail     (force_fail),
      .o_link_disable   (link_disable),
      .i_evt_lane       (evt_lane),
      .i_evt_core       (evt_core),
      .i_dbg_irq        (dbg_irq),
      .i_sb_irq         (sb_irq),
      .o_inj_flit_crc   (inj_flit_crc),
      .o_inj_seq        (inj_seq),
      .o_inj_ack_drop   (inj_ack_drop),
      .o_inj_nack_drop  (inj_nack_drop),
      .o_inj_bit_flip   (inj_bit_flip),
      .o_inj_bit        (inj_bit),
      .o_inj_prbs_err   (inj_prbs_err),
      .o_inj_poison     (inj_poison),
      .o_inj_sb_crc     (sb_inj_crc),
      .o_irq_err        (o_irq_err),
      .o_irq_link       (o_irq_link),
      .o_irq_dbg        (o_irq_dbg),
      .o_irq_raw        (irq_raw)
  );

  // ---------------------------------------------------------------------------------------
  // Debug unit: counters, histogram, trace and its AXI4 drain master. Block resets only, so
  // a link reset or retrain leaves the counters, the trace and a drain alone.
  // ---------------------------------------------------------------------------------------
  gys_dbg #(
      .NUM_LANES   (NUM_LANES),
      .NUM_VCS     (NUM_VCS),
      .TRACE_DEPTH (TRACE_DEPTH),
      .NUM_COUNTERS(NUM_COUNTERS),
      .AXI_ADDR_W  (AXI_ADDR_W),
      .AXI_ID_W    (AXI_ID_W)
  ) u_dbg (
      .i_clk       (i_clk_core),
      .i_rst_n     (rst_core_n),
      .i_clk_lane  (i_clk_lane),
      .i_rst_lane_n(rst_lane_n),
      .i_req_valid (dbg_req_valid),
      .i_req       (dbg_req),
      .o_rsp_valid (dbg_rsp_valid),
      .o_rsp       (dbg_rsp),
      .i_evt_core  (evt_core),
      .i_ctx_core  (ctx_core),
      .i_evt_lane  (evt_lane),
      .i_ctx_lane  (ctx_lane),
      .i_rtt_valid (rtt_valid),
      .i_rtt       (rtt),
      .o_awvalid   (o_axi_awvalid),
      .i_awready   (i_axi_awready),
      .o_awid      (o_axi_awid),
      .o_awaddr    (o_axi_awaddr),
      .o_awlen     (o_axi_awlen),
      .o_awsize    (o_axi_awsize),
      .o_awburst   (o_axi_awburst),
      .o_awcache   (o_axi_awcache),
      .o_awprot    (o_axi_awprot),
      .o_wvalid    (o_axi_wvalid),
      .i_wready    (i_axi_wready),
      .o_wdata     (o_axi_wdata),
      .o_wstrb     (o_axi_wstrb),
      .o_wlast     (o_axi_wlast),
      .i_bvalid    (i_axi_bvalid),
      .o_bready    (o_axi_bready),
      .i_bid       (i_axi_bid),
      .i_bresp     (i_axi_bresp),
      .o_irq       (dbg_irq)
  );

  // ---------------------------------------------------------------------------------------
  // Sideband (core domain): training parameters from the lane domain, repair crossings
  // ---------------------------------------------------------------------------------------
  // This end's parameters: good lanes are enabled and not failed; the spare is available when
  // enabled and not failed; ready when the link is allowed up and every enabled lane's PHY
  // transmitter is ready. The AM and SKIP intervals are those of the applied lane_cfg.
  always_comb begin : c_sb_param
    logic [NUM_PHY-1:0] en;
    en = lane_cfg.lane_enable[NUM_PHY-1:0];
    sb_param_lane_nxt = '0;
    sb_param_lane_nxt.good_lanes[NUM_PHY-1:0] = en & ~lane_failed;
    sb_param_lane_nxt.spare_avail = en[NUM_LANES] && !lane_failed[NUM_LANES];
    sb_param_lane_nxt.width = tx_width;
    sb_param_lane_nxt.cfg_id = CFG_ID;
    sb_param_lane_nxt.ready = !link_disable && (en != '0) && ((i_phy_tx_ready | ~en) == '1);
    sb_param_lane_nxt.am_interval = lane_cfg.am_interval;
    sb_param_lane_nxt.skip_interval = lane_cfg.skip_interval;
  end

  always_ff @(posedge i_clk_lane) begin
    if (!rst_lane_n) begin
      sb_param_lane_r <= '0;
    end else begin
      sb_param_lane_r <= sb_param_lane_nxt;
    end
  end

  // A snapshot offered every lane cycle: the core copy follows within a round trip.
  gys_bus_sync #(
      .WIDTH($bits(gys_reg_pkg::sb_param_t))
  ) u_sb_param_sync (
      .i_src_clk  (i_clk_lane),
      .i_src_rst_n(rst_lane_n),
      .i_src_valid(1'b1),
      .o_src_ready(sb_param_src_ready),
      .i_src_data (sb_param_lane_r),
      .i_dst_clk  (i_clk_core),
      .i_dst_rst_n(rst_core_n),
      .o_dst_valid(sb_param_dst_valid),
      .o_dst_data (sb_local_param)
  );

  // Lane numbers of failed lanes, lane to core (this end's receiver) and core to lane (the far
  // end's): small FIFOs, so that two failures close together are both carried. gys_train
  // holds further reports in its pending set while the lane-to-core FIFO is full (its write
  // ready), so lanes failing together are all carried.
  gys_async_fifo #(
      .WIDTH(gys_pkg::LANE_ID_W),
      .DEPTH(4)
  ) u_fail_rep_fifo (
      .i_wr_clk  (i_clk_lane),
      .i_wr_rst_n(rst_lane_n),
      .i_wr_valid(fail_report_valid),
      .o_wr_ready(fail_rep_wr_ready),
      .i_wr_data (fail_report_lane),
      .o_wr_level(fail_rep_wr_level),
      .i_rd_clk  (i_clk_core),
      .i_rd_rst_n(rst_core_n),
      .o_rd_valid(sb_fail_valid),
      .i_rd_ready(1'b1),
      .o_rd_data (sb_fail_lane),
      .o_rd_level(fail_rep_rd_level)
  );

  gys_async_fifo #(
      .WIDTH(gys_pkg::LANE_ID_W),
      .DEPTH(4)
  ) u_far_fail_fifo (
      .i_wr_clk  (i_clk_core),
      .i_wr_rst_n(rst_core_n),
      .i_wr_valid(sb_far_fail_valid),
      .o_wr_ready(far_fail_wr_ready),
      .i_wr_data (sb_far_fail_lane),
      .o_wr_level(far_fail_wr_level),
      .i_rd_clk  (i_clk_lane),
      .i_rd_rst_n(rst_lane_n),
      .o_rd_valid(far_fail_valid),
      .i_rd_ready(1'b1),
      .o_rd_data (far_fail_lane),
      .o_rd_level(far_fail_rd_level)
  );

  gys_sb #(
      .NUM_LANES(NUM_LANES),
      .CFG_ID   (CFG_ID)
  ) u_sb (
      .i_clk              (i_clk_core),
      .i_rst_n            (rst_core_n),
      .o_sb_clk           (o_sb_clk),
      .o_sb_data          (o_sb_data),
      .i_sb_clk           (i_sb_clk),
      .i_sb_data          (i_sb_data),
      .i_req_valid        (sb_req_valid),
      .i_req              (sb_req),
      .o_rsp_valid        (sb_rsp_valid),
      .o_rsp              (sb_rsp),
      .i_win_valid        (win_req_valid),
      .i_win_req          (win_req),
      .o_win_rsp_valid    (win_rsp_valid),
      .o_win_rsp          (win_rsp),
      .o_rmt_req_valid    (rmt_req_valid),
      .i_rmt_req_ready    (rmt_req_ready),
      .o_rmt_req          (rmt_req),
      .i_rmt_rsp_valid    (rmt_rsp_valid),
      .i_rmt_rsp          (rmt_rsp),
      .i_local_param      (sb_local_param),
      .o_far_param        (sb_far_param),
      .o_far_param_valid  (sb_far_param_valid),
      .i_fail_report_valid(sb_fail_valid),
      .i_fail_report_lane (sb_fail_lane),
      .o_far_fail_valid   (sb_far_fail_valid),
      .o_far_fail_lane    (sb_far_fail_lane),
      .i_irq_raw          (irq_raw),
      .o_far_irq_raw      (sb_far_irq_raw),
      .i_inj_crc          (sb_inj_crc),
      .o_irq              (sb_irq),
      .o_evt              (sb_evt)
  );

  logic unused_status;
  logic unused_regs;

  assign unused_status = ^{c2l_wr_level, c2l_rd_level, grant_src_ready, grant_dst_valid,
                           fe_credit_src_ready, credit_sent_ready, l2c_wr_level, l2c_rd_level};
  // Sideband outputs with no user yet (the far end's parameters and raw causes are read in
  // the SB registers only) and the levels and ready of its crossings (checked by assertions).
  assign unused_regs = ^{sb_far_param, sb_far_param_valid, sb_far_irq_raw, sb_param_src_ready,
                         sb_param_dst_valid, fail_rep_wr_level,
                         fail_rep_rd_level, far_fail_wr_ready, far_fail_wr_level,
                         far_fail_rd_level};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_fail_report_kept :
  assert property (@(posedge i_clk_lane) disable iff (!rst_lane_n)
      fail_report_valid |-> fail_rep_wr_ready)
  else $error("gys_c2c: lane failure report lost at the crossing to the sideband");

  a_far_fail_kept :
  assert property (@(posedge i_clk_core) disable iff (!rst_core_n)
      sb_far_fail_valid |-> far_fail_wr_ready)
  else $error("gys_c2c: far-end repair request lost at the crossing to gys_train");

  // The core-to-lane FIFO carries whole flit bodies: a last row every ROWS_PER_FLIT rows.
  int unsigned c2l_row_cnt_r;
  always_ff @(posedge i_clk_core) begin
    if (!link_rst_core_n) begin
      c2l_row_cnt_r <= 0;
    end else if (pack_row_valid && pack_row_ready) begin
      c2l_row_cnt_r <= pack_row_last ? 0 : c2l_row_cnt_r + 1;
    end
  end

  a_c2l_flit_rows :
  assert property (@(posedge i_clk_core) disable iff (!link_rst_core_n)
      (pack_row_valid && pack_row_ready) |->
      (pack_row_last == (c2l_row_cnt_r == ROWS_PER_FLIT - 1)));

  // While the lanes are up, a flit's rows go from the framer to the lanes back to back; only a
  // fall of lanes_up may cut a flit (gys_mlane then sends the rest as zeros).
  int unsigned tx_row_idx_r;
  always_ff @(posedge i_clk_lane) begin
    if (!link_rst_lane_n || !lanes_up) begin
      tx_row_idx_r <= 0;
    end else if (tx_row_valid && tx_row_ready) begin
      tx_row_idx_r <= (!tx_row_first && (tx_row_idx_r == ROWS_PER_FLIT - 1)) ? 0 :
          (tx_row_first ? 1 : tx_row_idx_r + 1);
    end
  end

  a_tx_flit_rows :
  assert property (@(posedge i_clk_lane) disable iff (!link_rst_lane_n || !lanes_up) $past(
      lanes_up
  ) && tx_row_ready && (tx_row_idx_r != 0) |-> tx_row_valid);

  // A credit-flit report never meets a busy crossing: the framer's spacing covers its busy time.
  a_credit_sent_taken :
  assert property (@(posedge i_clk_lane) disable iff (!link_rst_lane_n)
      credit_flit_sent_lane |-> credit_sent_ready);

  // The lane-to-core FIFO is sized never to fill: a full FIFO would drop accepted flits.
  a_l2c_never_full :
  assert property (@(posedge i_clk_lane) disable iff (!link_rst_lane_n)
      slot_valid_lane |-> slot_ready_lane);

`endif

endmodule
