// gys_c2c: Geyser-C2C socket-to-socket link controller, top level.
//
// Function: fabric-side AXI4-Stream ports per VC, the link layer and the lane path per
//           direction, the sideband, the APB4 register slave, the trace AXI4 write master and
//           three level interrupts. Four sub-blocks: the core-domain fabric side with the
//           credit crossings (gys_c2c_fabric), the lane-domain link layer (gys_c2c_link), the
//           lane-domain physical side (gys_c2c_phy) and the management side (gys_c2c_mgmt).
//           Here: the reset synchronizers, the link reset's crossing and the two row FIFOs
//           between the core and lane domains.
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
  localparam logic [7:0] CFG_ID = gys_pkg::cfg_id(NUM_VCS, NUM_LANES);
  // Core-to-lane FIFO: two flits of rows at least, eight entries at least.
  localparam int unsigned C2L_DEPTH = (2 * ROWS_PER_FLIT > 8) ? 2 * ROWS_PER_FLIT : 8;
  localparam int unsigned C2L_W = ROW_W + 1;
  // Lane-to-core FIFO: the core drains one entry per core cycle, faster than the lane clock
  // fills it; the depth covers the pointer crossing latency with margin.
  localparam int unsigned L2C_DEPTH = 16;
  localparam int unsigned L2C_W = SLOTS_PER_ROW * (gys_pkg::SLOT_TAG_W + gys_pkg::SLOT_W) +
      gys_pkg::ENTRY_CTL_W;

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
  // Nets between the sub-blocks
  // ---------------------------------------------------------------------------------------
  // Applied tuning values and controls from the management side
  gys_pkg::qos_cfg_t qos_cfg;
  gys_pkg::pack_cfg_t pack_cfg;
  gys_pkg::credit_cfg_t credit_cfg;
  gys_pkg::replay_cfg_t replay_cfg;
  gys_pkg::lane_cfg_t lane_cfg;
  gys_pkg::rx_mode_e rx_mode;  // lane domain
  logic cut_thru;  // core domain
  logic [NUM_VCS-1:0] frame_err_clr;
  logic [NUM_VCS-1:0] inj_poison;
  logic ts_wrap;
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
  logic inj_fec;
  logic [2:0] inj_fec_lane;
  logic [7:0] inj_fec_pos;
  logic [4:0] inj_fec_count;
  logic [7:0] inj_fec_val;
  // Core-domain status, trace context and events of the fabric side
  gys_reg_pkg::core_status_t core_status;
  gys_evt_pkg::trace_ctx_core_t ctx_core;
  gys_evt_pkg::evt_core_t evt_core_fabric;
  // Credit crossings, lane side
  gys_pkg::credit_t [NUM_VCS-1:0] grant_cum_lane;
  gys_pkg::credit_t [NUM_VCS-1:0] fe_credit_lane;
  logic credit_flit_req_lane;
  logic credit_flit_sent_lane;
  gys_pkg::credit_t [NUM_VCS-1:0] credit_sent_cum_lane;
  // Link layer to and from the physical side, status and events of the link layer
  logic tx_row_valid;
  logic tx_row_ready;
  logic [ROW_W-1:0] tx_row_data;
  logic tx_row_first;
  logic rx_row_valid;
  logic [ROW_W-1:0] rx_row_data;
  logic rx_row_first;
  logic lanes_up;
  logic tx_up;
  logic retrain;
  logic retrain_req;
  logic init_done;
  logic far_reset;
  logic [$clog2(REPLAY_DEPTH+1)-1:0] replay_outstanding;
  logic rtt_valid;
  logic [15:0] rtt;
  gys_pkg::seq_t local_ack;
  gys_pkg::seq_t far_ack;
  gys_evt_pkg::evt_lane_t evt_lane_link;
  // Status, lane repair and events of the physical side
  logic [3:0] train_state;
  gys_pkg::width_e tx_width;
  gys_pkg::width_e rx_width;
  logic [NUM_LANES-1:0][gys_pkg::LANE_ID_W-1:0] tx_map;
  logic [NUM_LANES-1:0][gys_pkg::LANE_ID_W-1:0] rx_map;
  logic [NUM_PHY-1:0] lane_failed;
  gys_pkg::lane_fail_e [NUM_PHY-1:0] lane_fail_reason;
  logic [NUM_PHY-1:0] rx_locked;
  logic [NUM_PHY-1:0] prbs_locked;
  gys_pkg::retrain_cause_e retrain_cause;
  logic tx_ready_drop_sticky;
  logic link_down_sticky;
  logic fec_mode;
  logic fec_offer;
  logic fec_far_offer;
  logic fail_report_valid;
  logic [gys_pkg::LANE_ID_W-1:0] fail_report_lane;
  gys_pkg::lsg_t fail_report_lsg;
  logic fail_report_ready;
  logic far_fail_valid;
  logic [gys_pkg::LANE_ID_W-1:0] far_fail_lane;
  gys_pkg::lsg_t far_fail_lsg;
  gys_evt_pkg::evt_lane_t evt_lane_phy;
  logic [NUM_PHY-1:0] prbs_cnt_clr;
  logic [NUM_PHY-1:0] prbs_cnt_busy;
  logic [NUM_PHY-1:0][15:0] prbs_cnt;

  // ---------------------------------------------------------------------------------------
  // Core domain: fabric side (transaction layer) and the credit crossings
  // ---------------------------------------------------------------------------------------
  logic pack_row_valid;
  logic pack_row_ready;
  logic [ROW_W-1:0] pack_row_data;
  logic pack_row_last;
  logic slot_valid_core;
  logic slot_ready_core;
  gys_pkg::slot_tag_t [SLOTS_PER_ROW-1:0] slot_tag_core;
  logic [SLOTS_PER_ROW-1:0][gys_pkg::SLOT_W-1:0] slot_data_core;
  gys_pkg::entry_ctl_t slot_ctl_core;

  gys_c2c_fabric #(
      .NUM_VCS    (NUM_VCS),
      .ROW_W      (ROW_W),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_fabric (
      .i_clk_core             (i_clk_core),
      .i_rst_core_n           (rst_core_n),
      .i_link_rst_core_n      (link_rst_core_n),
      .i_clk_lane             (i_clk_lane),
      .i_link_rst_lane_n      (link_rst_lane_n),
      .i_fec_mode_lane        (fec_mode),
      .i_s_axis_tvalid        (i_s_axis_tvalid),
      .o_s_axis_tready        (o_s_axis_tready),
      .i_s_axis_tdata         (i_s_axis_tdata),
      .i_s_axis_tkeep         (i_s_axis_tkeep),
      .i_s_axis_tlast         (i_s_axis_tlast),
      .i_s_axis_tuser         (i_s_axis_tuser),
      .o_m_axis_tvalid        (o_m_axis_tvalid),
      .i_m_axis_tready        (i_m_axis_tready),
      .o_m_axis_tdata         (o_m_axis_tdata),
      .o_m_axis_tkeep         (o_m_axis_tkeep),
      .o_m_axis_tlast         (o_m_axis_tlast),
      .o_m_axis_tuser         (o_m_axis_tuser),
      .i_qos_cfg              (qos_cfg),
      .i_pack_cfg             (pack_cfg),
      .i_credit_cfg           (credit_cfg),
      .i_cut_thru             (cut_thru),
      .i_frame_err_clr        (frame_err_clr),
      .i_inj_poison           (inj_poison),
      .o_row_valid            (pack_row_valid),
      .i_row_ready            (pack_row_ready),
      .o_row_data             (pack_row_data),
      .o_row_last             (pack_row_last),
      .i_slot_valid           (slot_valid_core),
      .o_slot_ready           (slot_ready_core),
      .i_slot_tag             (slot_tag_core),
      .i_slot_data            (slot_data_core),
      .i_slot_ctl             (slot_ctl_core),
      .o_grant_cum_lane       (grant_cum_lane),
      .i_fe_credit_lane       (fe_credit_lane),
      .o_credit_flit_req_lane (credit_flit_req_lane),
      .i_credit_flit_sent_lane(credit_flit_sent_lane),
      .i_credit_sent_cum_lane (credit_sent_cum_lane),
      .o_core_status          (core_status),
      .o_ctx_core             (ctx_core),
      .o_evt_core             (evt_core_fabric),
      .o_ts_wrap              (ts_wrap)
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
  // Lane-to-core FIFO: slot entries with their entry control (all zero in store-and-forward;
  // tentative entries and the flit's verdict in cut-through)
  // ---------------------------------------------------------------------------------------
  logic                                                           slot_valid_lane;
  logic                                                           slot_ready_lane;
  gys_pkg::slot_tag_t  [  SLOTS_PER_ROW-1:0]                      slot_tag_lane;
  logic                [  SLOTS_PER_ROW-1:0][gys_pkg::SLOT_W-1:0] slot_data_lane;
  gys_pkg::entry_ctl_t                                            slot_ctl_lane;
  logic                [$clog2(L2C_DEPTH):0]                      l2c_wr_level;
  logic                [$clog2(L2C_DEPTH):0]                      l2c_rd_level;

  gys_async_fifo #(
      .WIDTH(L2C_W),
      .DEPTH(L2C_DEPTH)
  ) u_l2c_fifo (
      .i_wr_clk  (i_clk_lane),
      .i_wr_rst_n(link_rst_lane_n),
      .i_wr_valid(slot_valid_lane),
      .o_wr_ready(slot_ready_lane),
      .i_wr_data ({slot_ctl_lane, slot_tag_lane, slot_data_lane}),
      .o_wr_level(l2c_wr_level),
      .i_rd_clk  (i_clk_core),
      .i_rd_rst_n(link_rst_core_n),
      .o_rd_valid(slot_valid_core),
      .i_rd_ready(slot_ready_core),
      .o_rd_data ({slot_ctl_core, slot_tag_core, slot_data_core}),
      .o_rd_level(l2c_rd_level)
  );

  // ---------------------------------------------------------------------------------------
  // Lane domain: link layer (replay and framer, receive check)
  // ---------------------------------------------------------------------------------------
  gys_c2c_link #(
      .ROW_W       (ROW_W),
      .NUM_VCS     (NUM_VCS),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .CFG_ID      (CFG_ID)
  ) u_link (
      .i_clk             (i_clk_lane),
      .i_rst_n           (link_rst_lane_n),
      .i_blk_rst_n       (rst_lane_n),
      .i_replay_cfg      (replay_cfg),
      .i_rx_mode         (rx_mode),
      .i_fec_unc_thresh  (lane_cfg.fec_unc_thresh),
      .i_fec_unc_win     (lane_cfg.fec_unc_win),
      .i_body_valid      (body_valid),
      .o_body_ready      (body_ready),
      .i_body_data       (body_data),
      .i_body_last       (body_last),
      .o_slot_valid      (slot_valid_lane),
      .i_slot_ready      (slot_ready_lane),
      .o_slot_tag        (slot_tag_lane),
      .o_slot_data       (slot_data_lane),
      .o_slot_ctl        (slot_ctl_lane),
      .i_grant_cum       (grant_cum_lane),
      .i_credit_flit_req (credit_flit_req_lane),
      .o_credit_flit_sent(credit_flit_sent_lane),
      .o_credit_sent_cum (credit_sent_cum_lane),
      .o_fe_credit       (fe_credit_lane),
      .o_tx_row_valid    (tx_row_valid),
      .i_tx_row_ready    (tx_row_ready),
      .o_tx_row_data     (tx_row_data),
      .o_tx_row_first    (tx_row_first),
      .i_rx_row_valid    (rx_row_valid),
      .i_rx_row_data     (rx_row_data),
      .i_rx_row_first    (rx_row_first),
      .i_lanes_up        (lanes_up),
      .i_tx_up           (tx_up),
      .i_tx_width        (tx_width),
      .i_rx_width        (rx_width),
      .i_rx_map          (rx_map),
      .i_fec_mode        (fec_mode),
      .i_retrain         (retrain),
      .o_retrain_req     (retrain_req),
      .o_init_done       (init_done),
      .o_far_reset       (far_reset),
      .i_inj_crc         (inj_flit_crc),
      .i_inj_seq         (inj_seq),
      .i_inj_ack_drop    (inj_ack_drop),
      .i_inj_nack_drop   (inj_nack_drop),
      .i_inj_fec         (inj_fec),
      .i_inj_fec_lane    (inj_fec_lane),
      .i_inj_fec_pos     (inj_fec_pos),
      .i_inj_fec_count   (inj_fec_count),
      .i_inj_fec_val     (inj_fec_val),
      .o_outstanding     (replay_outstanding),
      .o_rtt_valid       (rtt_valid),
      .o_rtt             (rtt),
      .o_local_ack       (local_ack),
      .o_far_ack         (far_ack),
      .o_evt_lane        (evt_lane_link)
  );

  // ---------------------------------------------------------------------------------------
  // Lane domain: physical side (training, striping and deskew, PCS per physical lane)
  // ---------------------------------------------------------------------------------------
  gys_c2c_phy #(
      .NUM_LANES   (NUM_LANES),
      .DESKEW_DEPTH(DESKEW_DEPTH),
      .CFG_ID      (CFG_ID)
  ) u_phy (
      .i_clk                 (i_clk_lane),
      .i_rst_n               (rst_lane_n),
      .i_lane_cfg            (lane_cfg),
      .i_sw_retrain          (sw_retrain),
      .i_force_fail          (force_fail),
      .i_clear_failed        (clear_failed),
      .i_link_disable        (link_disable),
      .i_inj_bit_flip        (inj_bit_flip),
      .i_inj_bit             (inj_bit),
      .i_inj_prbs_err        (inj_prbs_err),
      .i_far_fail_valid      (far_fail_valid),
      .i_far_fail_lane       (far_fail_lane),
      .i_far_fail_lsg        (far_fail_lsg),
      .o_fail_report_valid   (fail_report_valid),
      .o_fail_report_lane    (fail_report_lane),
      .o_fail_report_lsg     (fail_report_lsg),
      .i_fail_report_ready   (fail_report_ready),
      .o_link_rst_n          (train_link_rst_n),
      .o_lanes_up            (lanes_up),
      .o_tx_up               (tx_up),
      .o_retrain             (retrain),
      .i_retrain_req         (retrain_req),
      .i_far_reset           (far_reset),
      .i_progress            (rtt_valid),
      .i_tx_row_valid        (tx_row_valid),
      .o_tx_row_ready        (tx_row_ready),
      .i_tx_row_data         (tx_row_data),
      .i_tx_row_first        (tx_row_first),
      .o_rx_row_valid        (rx_row_valid),
      .o_rx_row_data         (rx_row_data),
      .o_rx_row_first        (rx_row_first),
      .o_phy_tx_data         (o_phy_tx_data),
      .o_phy_tx_hdr          (o_phy_tx_hdr),
      .i_phy_tx_ready        (i_phy_tx_ready),
      .i_phy_rx_clk          (i_phy_rx_clk),
      .i_phy_rx_valid        (i_phy_rx_valid),
      .i_phy_rx_data         (i_phy_rx_data),
      .i_phy_rx_hdr          (i_phy_rx_hdr),
      .i_phy_sig_det         (i_phy_sig_det),
      .o_train_state         (train_state),
      .o_tx_width            (tx_width),
      .o_rx_width            (rx_width),
      .o_tx_map              (tx_map),
      .o_rx_map              (rx_map),
      .o_lane_failed         (lane_failed),
      .o_lane_fail_reason    (lane_fail_reason),
      .o_rx_locked           (rx_locked),
      .o_prbs_locked         (prbs_locked),
      .o_retrain_cause       (retrain_cause),
      .o_tx_ready_drop_sticky(tx_ready_drop_sticky),
      .o_link_down_sticky    (link_down_sticky),
      .o_fec_mode            (fec_mode),
      .o_fec_offer           (fec_offer),
      .o_fec_far_offer       (fec_far_offer),
      .i_prbs_cnt_clr        (prbs_cnt_clr),
      .o_prbs_cnt_busy       (prbs_cnt_busy),
      .o_prbs_cnt            (prbs_cnt),
      .o_evt_lane            (evt_lane_phy)
  );

  // ---------------------------------------------------------------------------------------
  // Management side: registers, debug unit, sideband, status and event gathering
  // ---------------------------------------------------------------------------------------
  gys_c2c_mgmt #(
      .NUM_LANES   (NUM_LANES),
      .NUM_VCS     (NUM_VCS),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .RXBUF_BYTES (RXBUF_BYTES),
      .TRACE_DEPTH (TRACE_DEPTH),
      .NUM_COUNTERS(NUM_COUNTERS),
      .DESKEW_DEPTH(DESKEW_DEPTH),
      .APB_ADDR_W  (APB_ADDR_W),
      .AXI_ADDR_W  (AXI_ADDR_W),
      .AXI_ID_W    (AXI_ID_W),
      .AXI_DATA_W  (AXI_DATA_W),
      .CFG_ID      (CFG_ID)
  ) u_mgmt (
      .i_clk_apb             (i_clk_apb),
      .i_rst_apb_n           (rst_apb_n),
      .i_clk_core            (i_clk_core),
      .i_rst_core_n          (rst_core_n),
      .i_link_rst_core_n     (link_rst_core_n),
      .i_clk_lane            (i_clk_lane),
      .i_rst_lane_n          (rst_lane_n),
      .i_link_rst_lane_n     (link_rst_lane_n),
      .i_apb_psel            (i_apb_psel),
      .i_apb_penable         (i_apb_penable),
      .i_apb_pwrite          (i_apb_pwrite),
      .i_apb_paddr           (i_apb_paddr),
      .i_apb_pwdata          (i_apb_pwdata),
      .i_apb_pstrb           (i_apb_pstrb),
      .i_apb_pprot           (i_apb_pprot),
      .o_apb_pready          (o_apb_pready),
      .o_apb_prdata          (o_apb_prdata),
      .o_apb_pslverr         (o_apb_pslverr),
      .o_axi_awvalid         (o_axi_awvalid),
      .i_axi_awready         (i_axi_awready),
      .o_axi_awid            (o_axi_awid),
      .o_axi_awaddr          (o_axi_awaddr),
      .o_axi_awlen           (o_axi_awlen),
      .o_axi_awsize          (o_axi_awsize),
      .o_axi_awburst         (o_axi_awburst),
      .o_axi_awcache         (o_axi_awcache),
      .o_axi_awprot          (o_axi_awprot),
      .o_axi_wvalid          (o_axi_wvalid),
      .i_axi_wready          (i_axi_wready),
      .o_axi_wdata           (o_axi_wdata),
      .o_axi_wstrb           (o_axi_wstrb),
      .o_axi_wlast           (o_axi_wlast),
      .i_axi_bvalid          (i_axi_bvalid),
      .o_axi_bready          (o_axi_bready),
      .i_axi_bid             (i_axi_bid),
      .i_axi_bresp           (i_axi_bresp),
      .o_irq_err             (o_irq_err),
      .o_irq_link            (o_irq_link),
      .o_irq_dbg             (o_irq_dbg),
      .o_sb_clk              (o_sb_clk),
      .o_sb_data             (o_sb_data),
      .i_sb_clk              (i_sb_clk),
      .i_sb_data             (i_sb_data),
      .o_qos_cfg             (qos_cfg),
      .o_pack_cfg            (pack_cfg),
      .o_credit_cfg          (credit_cfg),
      .o_replay_cfg          (replay_cfg),
      .o_lane_cfg            (lane_cfg),
      .o_rx_mode             (rx_mode),
      .o_cut_thru            (cut_thru),
      .o_frame_err_clr       (frame_err_clr),
      .o_inj_poison          (inj_poison),
      .i_ts_wrap             (ts_wrap),
      .o_sw_retrain          (sw_retrain),
      .o_clear_failed        (clear_failed),
      .o_force_fail          (force_fail),
      .o_link_disable        (link_disable),
      .o_inj_flit_crc        (inj_flit_crc),
      .o_inj_seq             (inj_seq),
      .o_inj_ack_drop        (inj_ack_drop),
      .o_inj_nack_drop       (inj_nack_drop),
      .o_inj_bit_flip        (inj_bit_flip),
      .o_inj_bit             (inj_bit),
      .o_inj_prbs_err        (inj_prbs_err),
      .o_inj_fec             (inj_fec),
      .o_inj_fec_lane        (inj_fec_lane),
      .o_inj_fec_pos         (inj_fec_pos),
      .o_inj_fec_count       (inj_fec_count),
      .o_inj_fec_val         (inj_fec_val),
      .i_fail_report_valid   (fail_report_valid),
      .i_fail_report_lane    (fail_report_lane),
      .i_fail_report_lsg     (fail_report_lsg),
      .o_fail_report_ready   (fail_report_ready),
      .o_far_fail_valid      (far_fail_valid),
      .o_far_fail_lane       (far_fail_lane),
      .o_far_fail_lsg        (far_fail_lsg),
      .i_phy_tx_ready        (i_phy_tx_ready),
      .i_core_status         (core_status),
      .i_ctx_core            (ctx_core),
      .i_evt_core_fabric     (evt_core_fabric),
      .i_init_done           (init_done),
      .i_outstanding         (replay_outstanding),
      .i_rtt_valid           (rtt_valid),
      .i_rtt                 (rtt),
      .i_local_ack           (local_ack),
      .i_far_ack             (far_ack),
      .i_evt_lane_link       (evt_lane_link),
      .i_train_state         (train_state),
      .i_lanes_up            (lanes_up),
      .i_tx_width            (tx_width),
      .i_rx_width            (rx_width),
      .i_tx_map              (tx_map),
      .i_rx_map              (rx_map),
      .i_lane_failed         (lane_failed),
      .i_lane_fail_reason    (lane_fail_reason),
      .i_rx_locked           (rx_locked),
      .i_prbs_locked         (prbs_locked),
      .i_retrain_cause       (retrain_cause),
      .i_tx_ready_drop_sticky(tx_ready_drop_sticky),
      .i_link_down_sticky    (link_down_sticky),
      .i_fec_mode            (fec_mode),
      .i_fec_offer           (fec_offer),
      .i_fec_far_offer       (fec_far_offer),
      .o_prbs_cnt_clr        (prbs_cnt_clr),
      .i_prbs_cnt_busy       (prbs_cnt_busy),
      .i_prbs_cnt            (prbs_cnt),
      .i_evt_lane_phy        (evt_lane_phy)
  );

  // ---------------------------------------------------------------------------------------
  // Input-protocol checks of the fabric ingress ports (assertions only)
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar v = 0; v < NUM_VCS; v++) begin : g_port_chk
    gys_c2c_port_chk #(
        .DATA_W(ROW_W)
    ) u_port_chk (
        .i_clk      (i_clk_core),
        .i_rst_n    (i_rst_n),
        .i_rst_dom_n(rst_core_n),
        .i_tvalid   (i_s_axis_tvalid[v]),
        .i_tready   (o_s_axis_tready[v]),
        .i_tdata    (i_s_axis_tdata[v]),
        .i_tkeep    (i_s_axis_tkeep[v]),
        .i_tlast    (i_s_axis_tlast[v]),
        .i_tuser    (i_s_axis_tuser[v])
    );
  end
`endif

  // The FIFO levels have no user (the FIFOs' own assertions and the checks below cover them).
  logic unused_levels;

  assign unused_levels = ^{c2l_wr_level, c2l_rd_level, l2c_wr_level, l2c_rd_level};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // APB4 at the pins: an access phase follows a setup phase, and the transfer holds until
  // PREADY. Checked while both the reset input and the APB domain's synchronized reset are
  // released: the master may end a transfer in the cycle i_rst_n asserts, some cycles before
  // the APB domain's reset arrives.
  a_apb_hold :
  assert property (@(posedge i_clk_apb) disable iff (!i_rst_n || !rst_apb_n)
      (i_apb_psel && !o_apb_pready) |=> i_apb_psel && i_apb_penable && $stable(
      i_apb_paddr
  ) && $stable(
      i_apb_pwrite
  ))
  else $error("gys_c2c: APB transfer changed before PREADY");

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

  // The lane-to-core FIFO is sized not to fill with one fault per round trip (a full FIFO
  // would drop accepted flits); at TESTCHIP in cut-through a second fault within a round trip
  // can fill it (cut-through page, sizing of the lane-to-core FIFO), and this assertion fires.
  a_l2c_never_full :
  assert property (@(posedge i_clk_lane) disable iff (!link_rst_lane_n)
      slot_valid_lane |-> slot_ready_lane);

  // The receive check and the receive buffer run the same receive mode whenever an entry
  // reaches the buffer (both levels are stable while the link is up, so the compare across
  // the domains is exact in simulation).
  a_rx_mode_agree :
  assert property (@(posedge i_clk_core) disable iff (!link_rst_core_n)
      slot_valid_core |-> (cut_thru == (rx_mode == gys_pkg::RXM_CUT_THRU)));

  // Store-and-forward entries carry no entry control.
  a_l2c_sf_ctl :
  assert property (@(posedge i_clk_lane) disable iff (!link_rst_lane_n)
      slot_valid_lane && (rx_mode == gys_pkg::RXM_STORE_FWD) |-> (slot_ctl_lane == '0));

`endif

endmodule
