// gys_c2c_mgmt: management side of gys_c2c.
//
// Function: the register unit (gys_regs: APB4 slave, tuning values, controls, injection,
//           interrupts), the debug unit (gys_dbg: counters, histogram, trace and its AXI4
//           drain master) and the sideband (gys_sb) with its crossings: this end's training
//           parameters assembled in the lane domain and crossed to the core (gys_bus_sync),
//           and the lane numbers of failed lanes each way (two small gys_async_fifo). Gathers
//           the lane status, the lane trace context and the event structs of both domains
//           from the other sub-blocks for gys_regs and gys_dbg.
// Latency:  that of the units (their pages). This end's sideband parameters: one lane
//           register, then the gys_bus_sync round trip. The last ACK round trip (RTT_LAST
//           status) one lane register.
// Handshakes: APB4 slave; AXI4 write master; the repair reports are valid pulses into their
//           FIFOs (write ready checked by assertions). Events are single-cycle pulses in their
//           domain's clock.
// Clocks:   i_clk_apb, i_clk_core, i_clk_lane, each with its synchronized block reset, and the
//           link resets of the core and lane domains for gys_regs.
module gys_c2c_mgmt #(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned REPLAY_DEPTH = 64,
    parameter int unsigned RXBUF_BYTES = 32768,
    parameter int unsigned TRACE_DEPTH = 2048,
    parameter int unsigned NUM_COUNTERS = 64,
    parameter int unsigned DESKEW_DEPTH = 16,
    parameter int unsigned APB_ADDR_W = 16,
    parameter int unsigned AXI_ADDR_W = 48,
    parameter int unsigned AXI_ID_W = 4,
    parameter int unsigned AXI_DATA_W = 128,
    parameter logic [7:0] CFG_ID = 8'h77
) (
    // Clocks and resets: block resets per domain, link resets of the core and lane domains
    input logic i_clk_apb,
    input logic i_rst_apb_n,
    input logic i_clk_core,
    input logic i_rst_core_n,
    input logic i_link_rst_core_n,
    input logic i_clk_lane,
    input logic i_rst_lane_n,
    input logic i_link_rst_lane_n,
    // APB4 register slave, in i_clk_apb
    input logic i_apb_psel,
    input logic i_apb_penable,
    input logic i_apb_pwrite,
    input logic [APB_ADDR_W-1:0] i_apb_paddr,
    input logic [31:0] i_apb_pwdata,
    input logic [3:0] i_apb_pstrb,
    input logic [2:0] i_apb_pprot,
    output logic o_apb_pready,
    output logic [31:0] o_apb_prdata,
    output logic o_apb_pslverr,
    // AXI4 write master for the trace drain, in i_clk_core
    output logic o_axi_awvalid,
    input logic i_axi_awready,
    output logic [AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [7:0] o_axi_awlen,
    output logic [2:0] o_axi_awsize,
    output logic [1:0] o_axi_awburst,
    output logic [3:0] o_axi_awcache,
    output logic [2:0] o_axi_awprot,
    output logic o_axi_wvalid,
    input logic i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_DATA_W/8-1:0] o_axi_wstrb,
    output logic o_axi_wlast,
    input logic i_axi_bvalid,
    output logic o_axi_bready,
    input logic [AXI_ID_W-1:0] i_axi_bid,
    input logic [1:0] i_axi_bresp,
    // Level interrupts, in i_clk_core
    output logic o_irq_err,
    output logic o_irq_link,
    output logic o_irq_dbg,
    // Sideband pins: forwarded clock and data each way
    output logic o_sb_clk,
    output logic o_sb_data,
    input logic i_sb_clk,
    input logic i_sb_data,
    // Applied tuning values: core domain (fabric side), lane domain (link layer, lanes)
    output gys_pkg::qos_cfg_t o_qos_cfg,
    output gys_pkg::pack_cfg_t o_pack_cfg,
    output gys_pkg::credit_cfg_t o_credit_cfg,
    output gys_pkg::replay_cfg_t o_replay_cfg,
    output gys_pkg::lane_cfg_t o_lane_cfg,
    // Receive mode, latched at the link reset: lane domain (link layer), core domain (fabric)
    output gys_pkg::rx_mode_e o_rx_mode,
    output logic o_cut_thru,
    // Controls and injection, core domain (fabric side)
    output logic [NUM_VCS-1:0] o_frame_err_clr,
    output logic [NUM_VCS-1:0] o_inj_poison,
    input logic i_ts_wrap,
    // Link controls and injection, lane domain (link layer and physical side)
    output logic o_sw_retrain,
    output logic o_clear_failed,
    output logic [NUM_LANES:0] o_force_fail,
    output logic o_link_disable,
    output logic o_inj_flit_crc,
    output logic o_inj_seq,
    output logic o_inj_ack_drop,
    output logic o_inj_nack_drop,
    output logic [NUM_LANES:0] o_inj_bit_flip,
    output logic [6:0] o_inj_bit,
    output logic [NUM_LANES:0] o_inj_prbs_err,
    output logic o_inj_fec,
    output logic [2:0] o_inj_fec_lane,
    output logic [7:0] o_inj_fec_pos,
    output logic [4:0] o_inj_fec_count,
    output logic [7:0] o_inj_fec_val,
    // Lane repair, lane side of the sideband's crossings (gys_train)
    input logic i_fail_report_valid,
    input logic [gys_pkg::LANE_ID_W-1:0] i_fail_report_lane,
    input gys_pkg::lsg_t i_fail_report_lsg,
    output logic o_fail_report_ready,
    output logic o_far_fail_valid,
    output logic [gys_pkg::LANE_ID_W-1:0] o_far_fail_lane,
    output gys_pkg::lsg_t o_far_fail_lsg,
    // PHY transmit ready per physical lane (lane domain), for this end's parameters
    input logic [NUM_LANES:0] i_phy_tx_ready,
    // Core-domain status, trace context and events of the fabric side
    input gys_reg_pkg::core_status_t i_core_status,
    input gys_evt_pkg::trace_ctx_core_t i_ctx_core,
    input gys_evt_pkg::evt_core_t i_evt_core_fabric,
    // Lane-domain status, trace context and events of the link layer
    input logic i_init_done,
    input logic [$clog2(REPLAY_DEPTH+1)-1:0] i_outstanding,
    input logic i_rtt_valid,
    input logic [15:0] i_rtt,
    input gys_pkg::seq_t i_local_ack,
    input gys_pkg::seq_t i_far_ack,
    input gys_evt_pkg::evt_lane_t i_evt_lane_link,
    // Lane-domain status and events of the physical side
    input logic [3:0] i_train_state,
    input logic i_lanes_up,
    input gys_pkg::width_e i_tx_width,
    input gys_pkg::width_e i_rx_width,
    input logic [NUM_LANES-1:0][gys_pkg::LANE_ID_W-1:0] i_tx_map,
    input logic [NUM_LANES-1:0][gys_pkg::LANE_ID_W-1:0] i_rx_map,
    input logic [NUM_LANES:0] i_lane_failed,
    input gys_pkg::lane_fail_e [NUM_LANES:0] i_lane_fail_reason,
    input logic [NUM_LANES:0] i_rx_locked,
    input logic [NUM_LANES:0] i_prbs_locked,
    input gys_pkg::retrain_cause_e i_retrain_cause,
    input logic i_tx_ready_drop_sticky,
    input logic i_link_down_sticky,
    input logic i_fec_mode,
    input logic i_fec_offer,
    input logic i_fec_far_offer,
    // PRBS wrong-bit counts of the lanes and their clear (lane domain, gys_c2c_phy)
    output logic [NUM_LANES:0] o_prbs_cnt_clr,
    input logic [NUM_LANES:0] i_prbs_cnt_busy,
    input logic [NUM_LANES:0][15:0] i_prbs_cnt,
    input gys_evt_pkg::evt_lane_t i_evt_lane_phy
);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!gys_cfg_pkg::params_ok(
          NUM_LANES,
          NUM_VCS,
          64 * NUM_LANES,
          REPLAY_DEPTH,
          RXBUF_BYTES,
          TRACE_DEPTH,
          NUM_COUNTERS,
          DESKEW_DEPTH
      )) begin : g_bad_params
    $error("gys_c2c_mgmt: illegal parameter set");
  end
  if (AXI_DATA_W != 128) begin : g_bad_axi
    $error("gys_c2c_mgmt: the trace master is 128 bits wide");
  end
  if (CFG_ID != gys_pkg::cfg_id(NUM_VCS, NUM_LANES)) begin : g_bad_cfg_id
    $error("gys_c2c_mgmt: CFG_ID does not match NUM_VCS and NUM_LANES");
  end

  localparam int unsigned NUM_PHY = NUM_LANES + 1;

  // ---------------------------------------------------------------------------------------
  // Status, trace context and events gathered from the other sub-blocks
  // ---------------------------------------------------------------------------------------
  gys_reg_pkg::lane_status_t           lane_status;
  gys_evt_pkg::evt_core_t              evt_core;
  gys_evt_pkg::evt_lane_t              evt_lane;
  gys_evt_pkg::trace_ctx_lane_t        ctx_lane;
  gys_sb_pkg::sb_evt_t                 sb_evt;
  logic                         [15:0] rtt_last_r;  // last ACK round trip, lane cycles

  always_ff @(posedge i_clk_lane) begin
    if (!i_rst_lane_n) begin
      rtt_last_r <= '0;
    end else if (i_rtt_valid) begin
      rtt_last_r <= i_rtt;
    end
  end

  always_comb begin : c_lane_status
    lane_status                      = '0;
    lane_status.train_state          = i_train_state;
    lane_status.lanes_up             = i_lanes_up;
    lane_status.init_done            = i_init_done;
    lane_status.tx_width             = i_tx_width;
    lane_status.rx_width             = i_rx_width;
    lane_status.retrain_cause        = i_retrain_cause;
    lane_status.tx_ready_drop_sticky = i_tx_ready_drop_sticky;
    lane_status.link_down_sticky     = i_link_down_sticky;
    lane_status.replay_outstanding   = 16'(i_outstanding);
    lane_status.rtt_last             = rtt_last_r;
    lane_status.fec_active           = i_fec_mode;
    lane_status.fec_offer            = i_fec_offer;
    lane_status.fec_far_offer        = i_fec_far_offer;
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_status.tx_map[l] = i_tx_map[l];
      lane_status.rx_map[l] = i_rx_map[l];
    end
    for (int p = 0; p < NUM_PHY; p++) begin
      lane_status.lane_failed[p] = i_lane_failed[p];
      lane_status.fail_reason[p] = i_lane_fail_reason[p];
      lane_status.rx_locked[p]   = i_rx_locked[p];
      lane_status.prbs_locked[p] = i_prbs_locked[p];
    end
  end

  always_comb begin : c_ctx_lane
    ctx_lane               = '0;
    ctx_lane.local_ack     = i_local_ack;
    ctx_lane.far_ack       = i_far_ack;
    ctx_lane.outstanding   = 10'(i_outstanding);
    ctx_lane.train_state   = i_train_state;
    ctx_lane.retrain_cause = i_retrain_cause;
    ctx_lane.tx_width      = i_tx_width;
    ctx_lane.rx_width      = i_rx_width;
  end

  // The link layer and the physical side each fill their own fields of the lane struct and
  // leave the others zero (checked below); the fabric side leaves the sideband's fields zero.
  assign evt_lane = i_evt_lane_link | i_evt_lane_phy;

  always_comb begin : c_evt_core
    evt_core              = i_evt_core_fabric;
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

  // ---------------------------------------------------------------------------------------
  // Register unit
  // ---------------------------------------------------------------------------------------
  gys_pkg::lane_cfg_t    lane_cfg;  // applied lane tuning values, also read by the sideband
  logic                  sb_inj_crc;
  gys_reg_pkg::irq_vec_t irq_raw;
  logic                  dbg_req_valid;
  gys_reg_pkg::reg_req_t dbg_req;
  logic                  dbg_rsp_valid;
  gys_reg_pkg::reg_rsp_t dbg_rsp;
  logic                  sb_req_valid;
  gys_reg_pkg::reg_req_t sb_req;
  logic                  sb_rsp_valid;
  gys_reg_pkg::reg_rsp_t sb_rsp;
  logic                  win_req_valid;
  gys_reg_pkg::reg_req_t win_req;
  logic                  win_rsp_valid;
  gys_reg_pkg::reg_rsp_t win_rsp;
  logic                  rmt_req_valid;
  logic                  rmt_req_ready;
  gys_reg_pkg::reg_req_t rmt_req;
  logic                  rmt_rsp_valid;
  gys_reg_pkg::reg_rsp_t rmt_rsp;
  gys_reg_pkg::dbg_irq_t dbg_irq;
  gys_reg_pkg::sb_irq_t  sb_irq;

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
      .i_rst_apb_n      (i_rst_apb_n),
      .i_clk_core       (i_clk_core),
      .i_rst_core_n     (i_rst_core_n),
      .i_link_rst_core_n(i_link_rst_core_n),
      .i_clk_lane       (i_clk_lane),
      .i_rst_lane_n     (i_rst_lane_n),
      .i_link_rst_lane_n(i_link_rst_lane_n),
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
      .o_qos_cfg        (o_qos_cfg),
      .o_pack_cfg       (o_pack_cfg),
      .o_credit_cfg     (o_credit_cfg),
      .i_ts_wrap        (i_ts_wrap),
      .o_replay_cfg     (o_replay_cfg),
      .o_lane_cfg       (lane_cfg),
      .o_rx_mode        (o_rx_mode),
      .o_cut_thru       (o_cut_thru),
      .i_lane_status    (lane_status),
      .i_core_status    (i_core_status),
      .o_frame_err_clr  (o_frame_err_clr),
      .o_sw_retrain     (o_sw_retrain),
      .o_clear_failed   (o_clear_failed),
      .o_force_fail     (o_force_fail),
      .o_link_disable   (o_link_disable),
      .i_evt_lane       (evt_lane),
      .o_prbs_cnt_clr   (o_prbs_cnt_clr),
      .i_prbs_cnt_busy  (i_prbs_cnt_busy),
      .i_prbs_cnt       (i_prbs_cnt),
      .i_evt_core       (evt_core),
      .i_dbg_irq        (dbg_irq),
      .i_sb_irq         (sb_irq),
      .o_inj_flit_crc   (o_inj_flit_crc),
      .o_inj_seq        (o_inj_seq),
      .o_inj_ack_drop   (o_inj_ack_drop),
      .o_inj_nack_drop  (o_inj_nack_drop),
      .o_inj_bit_flip   (o_inj_bit_flip),
      .o_inj_bit        (o_inj_bit),
      .o_inj_prbs_err   (o_inj_prbs_err),
      .o_inj_fec        (o_inj_fec),
      .o_inj_fec_lane   (o_inj_fec_lane),
      .o_inj_fec_pos    (o_inj_fec_pos),
      .o_inj_fec_count  (o_inj_fec_count),
      .o_inj_fec_val    (o_inj_fec_val),
      .o_inj_poison     (o_inj_poison),
      .o_inj_sb_crc     (sb_inj_crc),
      .o_irq_err        (o_irq_err),
      .o_irq_link       (o_irq_link),
      .o_irq_dbg        (o_irq_dbg),
      .o_irq_raw        (irq_raw)
  );

  assign o_lane_cfg = lane_cfg;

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
      .i_rst_n     (i_rst_core_n),
      .i_clk_lane  (i_clk_lane),
      .i_rst_lane_n(i_rst_lane_n),
      .i_req_valid (dbg_req_valid),
      .i_req       (dbg_req),
      .o_rsp_valid (dbg_rsp_valid),
      .o_rsp       (dbg_rsp),
      .i_evt_core  (evt_core),
      .i_ctx_core  (i_ctx_core),
      .i_evt_lane  (evt_lane),
      .i_ctx_lane  (ctx_lane),
      .i_rtt_valid (i_rtt_valid),
      .i_rtt       (i_rtt),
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
  gys_reg_pkg::sb_param_t                          sb_param_lane_r;  // assembled in the lane domain
  gys_reg_pkg::sb_param_t                          sb_param_lane_nxt;
  gys_reg_pkg::sb_param_t                          sb_local_param;  // core-domain copy
  gys_reg_pkg::sb_param_t                          sb_far_param;
  logic                                            sb_far_param_valid;
  logic                                            sb_param_src_ready;
  logic                                            sb_param_dst_valid;
  gys_reg_pkg::irq_vec_t                           sb_far_irq_raw;
  logic                   [                   2:0] fail_rep_wr_level;
  logic                   [                   2:0] fail_rep_rd_level;
  logic                                            sb_fail_valid;  // core domain
  logic                   [gys_pkg::LANE_ID_W-1:0] sb_fail_lane;
  gys_pkg::lsg_t                                   sb_fail_lsg;
  logic                                            sb_far_fail_valid;  // core domain
  logic                   [gys_pkg::LANE_ID_W-1:0] sb_far_fail_lane;
  gys_pkg::lsg_t                                   sb_far_fail_lsg;
  logic                                            far_fail_wr_ready;
  logic                   [                   2:0] far_fail_wr_level;
  logic                   [                   2:0] far_fail_rd_level;

  // This end's parameters: good lanes are enabled and not failed; the spare is available when
  // enabled and not failed; ready when the link is allowed up and every enabled lane's PHY
  // transmitter is ready. The AM and SKIP intervals are those of the applied lane_cfg.
  always_comb begin : c_sb_param
    logic [NUM_PHY-1:0] en;
    en = lane_cfg.lane_enable[NUM_PHY-1:0];
    sb_param_lane_nxt = '0;
    sb_param_lane_nxt.good_lanes[NUM_PHY-1:0] = en & ~i_lane_failed;
    sb_param_lane_nxt.spare_avail = en[NUM_LANES] && !i_lane_failed[NUM_LANES];
    sb_param_lane_nxt.width = i_tx_width;
    sb_param_lane_nxt.cfg_id = CFG_ID;
    sb_param_lane_nxt.ready = !o_link_disable && (en != '0) && ((i_phy_tx_ready | ~en) == '1);
    sb_param_lane_nxt.am_interval = lane_cfg.am_interval;
    sb_param_lane_nxt.skip_interval = lane_cfg.skip_interval;
  end

  always_ff @(posedge i_clk_lane) begin
    if (!i_rst_lane_n) begin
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
      .i_src_rst_n(i_rst_lane_n),
      .i_src_valid(1'b1),
      .o_src_ready(sb_param_src_ready),
      .i_src_data (sb_param_lane_r),
      .i_dst_clk  (i_clk_core),
      .i_dst_rst_n(i_rst_core_n),
      .o_dst_valid(sb_param_dst_valid),
      .o_dst_data (sb_local_param)
  );

  // Lane numbers of failed lanes with the generation of the requester, lane to core (this
  // end's receiver) and core to lane (the far end's): small FIFOs, so that two failures close
  // together are both carried. gys_train holds further reports in its pending set while the
  // lane-to-core FIFO is full (its write ready), so lanes failing together are all carried.
  gys_async_fifo #(
      .WIDTH(gys_pkg::LSG_W + gys_pkg::LANE_ID_W),
      .DEPTH(4)
  ) u_fail_rep_fifo (
      .i_wr_clk  (i_clk_lane),
      .i_wr_rst_n(i_rst_lane_n),
      .i_wr_valid(i_fail_report_valid),
      .o_wr_ready(o_fail_report_ready),
      .i_wr_data ({i_fail_report_lsg, i_fail_report_lane}),
      .o_wr_level(fail_rep_wr_level),
      .i_rd_clk  (i_clk_core),
      .i_rd_rst_n(i_rst_core_n),
      .o_rd_valid(sb_fail_valid),
      .i_rd_ready(1'b1),
      .o_rd_data ({sb_fail_lsg, sb_fail_lane}),
      .o_rd_level(fail_rep_rd_level)
  );

  gys_async_fifo #(
      .WIDTH(gys_pkg::LSG_W + gys_pkg::LANE_ID_W),
      .DEPTH(4)
  ) u_far_fail_fifo (
      .i_wr_clk  (i_clk_core),
      .i_wr_rst_n(i_rst_core_n),
      .i_wr_valid(sb_far_fail_valid),
      .o_wr_ready(far_fail_wr_ready),
      .i_wr_data ({sb_far_fail_lsg, sb_far_fail_lane}),
      .o_wr_level(far_fail_wr_level),
      .i_rd_clk  (i_clk_lane),
      .i_rd_rst_n(i_rst_lane_n),
      .o_rd_valid(o_far_fail_valid),
      .i_rd_ready(1'b1),
      .o_rd_data ({o_far_fail_lsg, o_far_fail_lane}),
      .o_rd_level(far_fail_rd_level)
  );

  gys_sb #(
      .NUM_LANES(NUM_LANES),
      .CFG_ID   (CFG_ID)
  ) u_sb (
      .i_clk              (i_clk_core),
      .i_rst_n            (i_rst_core_n),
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
      .i_fail_report_lsg  (sb_fail_lsg),
      .o_far_fail_valid   (sb_far_fail_valid),
      .o_far_fail_lane    (sb_far_fail_lane),
      .o_far_fail_lsg     (sb_far_fail_lsg),
      .i_irq_raw          (irq_raw),
      .o_far_irq_raw      (sb_far_irq_raw),
      .i_inj_crc          (sb_inj_crc),
      .o_irq              (sb_irq),
      .o_evt              (sb_evt)
  );

  // Sideband outputs with no user yet (the far end's parameters and raw causes are read in
  // the SB registers only) and the levels and ready of its crossings (checked by assertions).
  logic unused_sb;

  assign unused_sb = ^{sb_far_param, sb_far_param_valid, sb_far_irq_raw, sb_param_src_ready,
                       sb_param_dst_valid, fail_rep_wr_level, fail_rep_rd_level,
                       far_fail_wr_ready, far_fail_wr_level, far_fail_rd_level};

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_fail_report_kept :
  assert property (@(posedge i_clk_lane) disable iff (!i_rst_lane_n)
      i_fail_report_valid |-> o_fail_report_ready)
  else $error("gys_c2c_mgmt: lane failure report lost at the crossing to the sideband");

  a_far_fail_kept :
  assert property (@(posedge i_clk_core) disable iff (!i_rst_core_n)
      sb_far_fail_valid |-> far_fail_wr_ready)
  else $error("gys_c2c_mgmt: far-end repair request lost at the crossing to gys_train");

  // Each lane event comes from one sub-block: the two halves of the lane struct never overlap.
  a_evt_lane_disjoint :
  assert property (@(posedge i_clk_lane) disable iff (!i_rst_lane_n)
      (i_evt_lane_link & i_evt_lane_phy) == '0)
  else $error("gys_c2c_mgmt: a lane event field driven by both the link layer and the lanes");
`endif

endmodule
