// gys_regs: register unit of Geyser-C2C: APB4 slave, shadowed tuning values with APPLY,
// status, three level interrupts, error injection, link controls and remote accesses.
//
// Function:   the register map of doc/registers.rst. APB domain: the slave and the GEN,
//             TUNE, TSTAB and INJ storage (gys_regs_apb, gys_regs_store), the injection
//             generator (gys_regs_inj) and the link controls (gys_regs_ctrl). APPLY crosses
//             the whole applied set into the core and lane domains (gys_regs_apply). Core
//             domain: the request path for STATUS, IRQ, DBG, SB and the REMOTE window and for
//             the far end's accesses (gys_regs_core), the STATUS and IRQ registers
//             (gys_regs_stat, gys_regs_irq). Lane domain: the PRBS error counts of gys_pcs and
//             their clear, the lane status snapshot (gys_regs_lsnap), lane interrupt causes.
// Latency:    GEN, TUNE, TSTAB, INJ: no wait state. STATUS, IRQ: about 8 to 12 APB cycles.
//             DBG, SB: that plus the target's latency; REMOTE: until the far end answers.
// Handshakes: APB4 slave. Register bus ports (o_dbg_*, o_sb_*, o_win_*): single-cycle request
//             strobe, one request outstanding per port, one single-cycle answer each. Remote
//             port (i_rmt_*): valid/ready request, single-cycle answer strobe, in order.
// Clocks:     i_clk_apb, i_clk_core, i_clk_lane, each with its synchronized block reset;
//             every crossing is a common cell.
module gys_regs #(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned REPLAY_DEPTH = 64,
    parameter int unsigned RXBUF_BYTES = 32768,
    parameter int unsigned TRACE_DEPTH = 2048,
    parameter int unsigned NUM_COUNTERS = 64,
    parameter int unsigned DESKEW_DEPTH = 16,
    // Derived; not to be overridden.
    parameter int unsigned NUM_PHY = NUM_LANES + 1
) (
    // Clocks and resets (block reset synchronized per domain; link resets)
    input  logic                                          i_clk_apb,
    input  logic                                          i_rst_apb_n,
    input  logic                                          i_clk_core,
    input  logic                                          i_rst_core_n,
    input  logic                                          i_link_rst_core_n,
    input  logic                                          i_clk_lane,
    input  logic                                          i_rst_lane_n,
    input  logic                                          i_link_rst_lane_n,
    // APB4 slave (APB domain)
    input  logic                                          i_apb_psel,
    input  logic                                          i_apb_penable,
    input  logic                                          i_apb_pwrite,
    input  gys_reg_pkg::reg_addr_t                        i_apb_paddr,
    input  gys_reg_pkg::reg_data_t                        i_apb_pwdata,
    input  logic                      [        3:0]       i_apb_pstrb,
    input  logic                      [        2:0]       i_apb_pprot,
    output logic                                          o_apb_pready,
    output gys_reg_pkg::reg_data_t                        o_apb_prdata,
    output logic                                          o_apb_pslverr,
    // Register bus to gys_dbg, DBG block (core domain)
    output logic                                          o_dbg_req_valid,
    output gys_reg_pkg::reg_req_t                         o_dbg_req,
    input  logic                                          i_dbg_rsp_valid,
    input  gys_reg_pkg::reg_rsp_t                         i_dbg_rsp,
    // Register bus to gys_sb, SB block (core domain)
    output logic                                          o_sb_req_valid,
    output gys_reg_pkg::reg_req_t                         o_sb_req,
    input  logic                                          i_sb_rsp_valid,
    input  gys_reg_pkg::reg_rsp_t                         i_sb_rsp,
    // Register bus to gys_sb, REMOTE window: address with bit 15 set (core domain)
    output logic                                          o_win_req_valid,
    output gys_reg_pkg::reg_req_t                         o_win_req,
    input  logic                                          i_win_rsp_valid,
    input  gys_reg_pkg::reg_rsp_t                         i_win_rsp,
    // Remote accesses from the far end, from gys_sb (core domain)
    input  logic                                          i_rmt_req_valid,
    output logic                                          o_rmt_req_ready,
    input  gys_reg_pkg::reg_req_t                         i_rmt_req,
    output logic                                          o_rmt_rsp_valid,
    output gys_reg_pkg::reg_rsp_t                         o_rmt_rsp,
    // Applied tuning values: core domain, then lane domain
    output gys_pkg::qos_cfg_t                             o_qos_cfg,
    output gys_pkg::pack_cfg_t                            o_pack_cfg,
    output gys_pkg::credit_cfg_t                          o_credit_cfg,
    input  logic                                          i_ts_wrap,
    output gys_pkg::replay_cfg_t                          o_replay_cfg,
    output gys_pkg::lane_cfg_t                            o_lane_cfg,
    // Receive mode (RX_CTRL.CUT_THROUGH, link reset): lane domain, then core domain
    output gys_pkg::rx_mode_e                             o_rx_mode,
    output logic                                          o_cut_thru,
    // Status: lane domain, then core domain
    input  gys_reg_pkg::lane_status_t                     i_lane_status,
    input  gys_reg_pkg::core_status_t                     i_core_status,
    output logic                      [NUM_VCS-1:0]       o_frame_err_clr,
    // Link controls (lane domain)
    output logic                                          o_sw_retrain,
    output logic                                          o_clear_failed,
    output logic                      [NUM_PHY-1:0]       o_force_fail,
    output logic                                          o_link_disable,
    // Events and interrupt causes: lane domain, then core domain
    input  gys_evt_pkg::evt_lane_t                        i_evt_lane,
    // PRBS wrong-bit counts per physical lane and their clear (lane domain, gys_pcs)
    output logic                      [NUM_PHY-1:0]       o_prbs_cnt_clr,
    input  logic                      [NUM_PHY-1:0]       i_prbs_cnt_busy,
    input  logic                      [NUM_PHY-1:0][15:0] i_prbs_cnt,
    input  gys_evt_pkg::evt_core_t                        i_evt_core,
    input  gys_reg_pkg::dbg_irq_t                         i_dbg_irq,
    input  gys_reg_pkg::sb_irq_t                          i_sb_irq,
    // Injection hooks: lane domain
    output logic                                          o_inj_flit_crc,
    output logic                                          o_inj_seq,
    output logic                                          o_inj_ack_drop,
    output logic                                          o_inj_nack_drop,
    output logic                      [NUM_PHY-1:0]       o_inj_bit_flip,
    output logic                      [        6:0]       o_inj_bit,
    output logic                      [NUM_PHY-1:0]       o_inj_prbs_err,
    // FEC symbol injection, lane domain: pulse, and its fields held until the next pulse
    output logic                                          o_inj_fec,
    output logic                      [        2:0]       o_inj_fec_lane,
    output logic                      [        7:0]       o_inj_fec_pos,
    output logic                      [        4:0]       o_inj_fec_count,
    output logic                      [        7:0]       o_inj_fec_val,
    // Injection hooks: core domain
    output logic                      [NUM_VCS-1:0]       o_inj_poison,
    output logic                                          o_inj_sb_crc,
    // Interrupts (core domain) and this end's raw causes (reported to the far end)
    output logic                                          o_irq_err,
    output logic                                          o_irq_link,
    output logic                                          o_irq_dbg,
    output gys_reg_pkg::irq_vec_t                         o_irq_raw
);

  import gys_reg_pkg::*;
  import gys_regs_pkg::*;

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
    $error("gys_regs: illegal parameter set");
  end
  if (NUM_PHY != NUM_LANES + 1) begin : g_bad_derived
    $error("gys_regs: NUM_PHY must not be overridden");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic                             acc_valid;
  logic                             acc_write;
  sdec_t                            acc_dec;
  reg_data_t                        acc_wdata;
  logic         [        3:0]       acc_wstrb;
  reg_data_t                        acc_rdata;
  logic                             acc_err;
  reg_data_t                        last_access;
  reg_data_t                        apply_status;
  reg_data_t                        inj_count;
  tune_words_t                      tune;
  ts_table_t                        tstab;
  logic                             link_disable_apb;
  reg_data_t                        inj_ctrl;
  logic         [       23:0]       inj_spacing;
  reg_data_t                        inj_fec_word;
  logic                             apply_go;
  logic                             sw_retrain_apb;
  logic                             clear_failed_apb;
  logic         [NUM_PHY-1:0]       force_fail_apb;
  logic                             inj_go;
  logic                             inj_stop;

  logic                             loc_req_valid;
  logic                             loc_req_ready;
  reg_req_t                         loc_req;
  logic                             loc_rsp_valid;
  reg_rsp_t                         loc_rsp;
  logic                             sto_req_valid;
  reg_req_t                         sto_req;
  logic                             sto_rsp_valid;
  logic                             sto_rsp_ready;
  reg_rsp_t                         sto_rsp;

  logic                             stat_req_valid;
  reg_req_t                         stat_req;
  logic                             stat_rsp_valid;
  reg_rsp_t                         stat_rsp;
  lane_status_t                     lane_status_core;
  logic         [MAX_PHY-1:0][15:0] prbs_cnt;
  logic         [NUM_PHY-1:0]       prbs_clr;
  logic                             prbs_clr_busy;
  logic                             irq_wr;
  logic         [        1:0]       irq_wr_line;
  logic         [        1:0]       irq_wr_word;
  reg_data_t                        irq_wdata;
  reg_data_t                        irq_wmask;
  irq_vec_t                         irq_raw;
  irq_vec_t                         irq_en;
  logic                             cut_thru;

  // ---------------------------------------------------------------------------------------
  // APB domain: slave, register file, injection generator, link controls
  // ---------------------------------------------------------------------------------------
  gys_regs_apb u_apb (
      .i_clk          (i_clk_apb),
      .i_rst_n        (i_rst_apb_n),
      .i_psel         (i_apb_psel),
      .i_penable      (i_apb_penable),
      .i_pwrite       (i_apb_pwrite),
      .i_paddr        (i_apb_paddr),
      .i_pwdata       (i_apb_pwdata),
      .i_pstrb        (i_apb_pstrb),
      .i_pprot        (i_apb_pprot),
      .o_pready       (o_apb_pready),
      .o_prdata       (o_apb_prdata),
      .o_pslverr      (o_apb_pslverr),
      .o_acc_valid    (acc_valid),
      .o_acc_write    (acc_write),
      .o_acc_dec      (acc_dec),
      .o_acc_wdata    (acc_wdata),
      .o_acc_wstrb    (acc_wstrb),
      .i_acc_rdata    (acc_rdata),
      .i_acc_err      (acc_err),
      .o_last_access  (last_access),
      .o_loc_req_valid(loc_req_valid),
      .i_loc_req_ready(loc_req_ready),
      .o_loc_req      (loc_req),
      .i_loc_rsp_valid(loc_rsp_valid),
      .i_loc_rsp      (loc_rsp),
      .i_sto_req_valid(sto_req_valid),
      .i_sto_req      (sto_req),
      .o_sto_rsp_valid(sto_rsp_valid),
      .i_sto_rsp_ready(sto_rsp_ready),
      .o_sto_rsp      (sto_rsp)
  );

  gys_regs_store #(
      .NUM_LANES   (NUM_LANES),
      .NUM_VCS     (NUM_VCS),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .RXBUF_BYTES (RXBUF_BYTES),
      .TRACE_DEPTH (TRACE_DEPTH),
      .NUM_COUNTERS(NUM_COUNTERS),
      .DESKEW_DEPTH(DESKEW_DEPTH)
  ) u_store (
      .i_clk         (i_clk_apb),
      .i_rst_n       (i_rst_apb_n),
      .i_acc_valid   (acc_valid),
      .i_acc_write   (acc_write),
      .i_acc_dec     (acc_dec),
      .i_acc_wdata   (acc_wdata),
      .i_acc_wstrb   (acc_wstrb),
      .o_acc_rdata   (acc_rdata),
      .o_acc_err     (acc_err),
      .i_apply_status(apply_status),
      .i_last_access (last_access),
      .i_inj_count   (inj_count),
      .o_tune        (tune),
      .o_tstab       (tstab),
      .o_link_disable(link_disable_apb),
      .o_inj_ctrl    (inj_ctrl),
      .o_inj_spacing (inj_spacing),
      .o_inj_fec_word(inj_fec_word),
      .o_apply_go    (apply_go),
      .o_sw_retrain  (sw_retrain_apb),
      .o_clear_failed(clear_failed_apb),
      .o_force_fail  (force_fail_apb),
      .o_inj_go      (inj_go),
      .o_inj_stop    (inj_stop)
  );

  gys_regs_inj #(
      .NUM_LANES(NUM_LANES),
      .NUM_VCS  (NUM_VCS)
  ) u_inj (
      .i_clk_apb      (i_clk_apb),
      .i_rst_apb_n    (i_rst_apb_n),
      .i_ctrl         (inj_ctrl),
      .i_spacing      (inj_spacing),
      .i_fec          (inj_fec_word),
      .i_go           (inj_go),
      .i_stop         (inj_stop),
      .o_count        (inj_count),
      .i_clk_core     (i_clk_core),
      .i_rst_core_n   (i_rst_core_n),
      .o_inj_poison   (o_inj_poison),
      .o_inj_sb_crc   (o_inj_sb_crc),
      .i_clk_lane     (i_clk_lane),
      .i_rst_lane_n   (i_rst_lane_n),
      .o_inj_flit_crc (o_inj_flit_crc),
      .o_inj_seq      (o_inj_seq),
      .o_inj_ack_drop (o_inj_ack_drop),
      .o_inj_nack_drop(o_inj_nack_drop),
      .o_inj_bit_flip (o_inj_bit_flip),
      .o_inj_bit      (o_inj_bit),
      .o_inj_prbs_err (o_inj_prbs_err),
      .o_inj_fec      (o_inj_fec),
      .o_inj_fec_lane (o_inj_fec_lane),
      .o_inj_fec_pos  (o_inj_fec_pos),
      .o_inj_fec_count(o_inj_fec_count),
      .o_inj_fec_val  (o_inj_fec_val)
  );

  gys_regs_ctrl #(
      .NUM_PHY(NUM_PHY)
  ) u_ctrl (
      .i_clk_apb     (i_clk_apb),
      .i_rst_apb_n   (i_rst_apb_n),
      .i_sw_retrain  (sw_retrain_apb),
      .i_clear_failed(clear_failed_apb),
      .i_force_fail  (force_fail_apb),
      .i_link_disable(link_disable_apb),
      .i_clk_lane    (i_clk_lane),
      .i_rst_lane_n  (i_rst_lane_n),
      .o_sw_retrain  (o_sw_retrain),
      .o_clear_failed(o_clear_failed),
      .o_force_fail  (o_force_fail),
      .o_link_disable(o_link_disable)
  );

  // ---------------------------------------------------------------------------------------
  // APPLY: the applied set into the core and lane domains
  // ---------------------------------------------------------------------------------------
  gys_regs_apply #(
      .NUM_LANES  (NUM_LANES),
      .NUM_VCS    (NUM_VCS),
      .RXBUF_BYTES(RXBUF_BYTES)
  ) u_apply (
      .i_clk_apb        (i_clk_apb),
      .i_rst_apb_n      (i_rst_apb_n),
      .i_tune           (tune),
      .i_tstab          (tstab),
      .i_go             (apply_go),
      .o_apply_status   (apply_status),
      .i_clk_core       (i_clk_core),
      .i_rst_core_n     (i_rst_core_n),
      .i_link_rst_core_n(i_link_rst_core_n),
      .i_ts_wrap        (i_ts_wrap),
      .o_qos_cfg        (o_qos_cfg),
      .o_pack_cfg       (o_pack_cfg),
      .o_credit_cfg     (o_credit_cfg),
      .o_cut_thru       (cut_thru),
      .i_clk_lane       (i_clk_lane),
      .i_rst_lane_n     (i_rst_lane_n),
      .i_link_rst_lane_n(i_link_rst_lane_n),
      .o_replay_cfg     (o_replay_cfg),
      .o_lane_cfg       (o_lane_cfg),
      .o_rx_mode        (o_rx_mode)
  );

  assign o_cut_thru = cut_thru;

  // ---------------------------------------------------------------------------------------
  // Core domain: request path, STATUS and IRQ registers
  // ---------------------------------------------------------------------------------------
  gys_regs_core u_core (
      .i_clk_apb       (i_clk_apb),
      .i_rst_apb_n     (i_rst_apb_n),
      .i_loc_req_valid (loc_req_valid),
      .o_loc_req_ready (loc_req_ready),
      .i_loc_req       (loc_req),
      .o_loc_rsp_valid (loc_rsp_valid),
      .o_loc_rsp       (loc_rsp),
      .o_sto_req_valid (sto_req_valid),
      .o_sto_req       (sto_req),
      .i_sto_rsp_valid (sto_rsp_valid),
      .o_sto_rsp_ready (sto_rsp_ready),
      .i_sto_rsp       (sto_rsp),
      .i_clk_core      (i_clk_core),
      .i_rst_core_n    (i_rst_core_n),
      .o_stat_req_valid(stat_req_valid),
      .o_stat_req      (stat_req),
      .i_stat_rsp_valid(stat_rsp_valid),
      .i_stat_rsp      (stat_rsp),
      .o_dbg_req_valid (o_dbg_req_valid),
      .o_dbg_req       (o_dbg_req),
      .i_dbg_rsp_valid (i_dbg_rsp_valid),
      .i_dbg_rsp       (i_dbg_rsp),
      .o_sb_req_valid  (o_sb_req_valid),
      .o_sb_req        (o_sb_req),
      .i_sb_rsp_valid  (i_sb_rsp_valid),
      .i_sb_rsp        (i_sb_rsp),
      .o_win_req_valid (o_win_req_valid),
      .o_win_req       (o_win_req),
      .i_win_rsp_valid (i_win_rsp_valid),
      .i_win_rsp       (i_win_rsp),
      .i_rmt_req_valid (i_rmt_req_valid),
      .o_rmt_req_ready (o_rmt_req_ready),
      .i_rmt_req       (i_rmt_req),
      .o_rmt_rsp_valid (o_rmt_rsp_valid),
      .o_rmt_rsp       (o_rmt_rsp)
  );

  gys_regs_stat #(
      .NUM_LANES(NUM_LANES),
      .NUM_VCS  (NUM_VCS)
  ) u_stat (
      .i_clk          (i_clk_core),
      .i_rst_n        (i_rst_core_n),
      .i_req_valid    (stat_req_valid),
      .i_req          (stat_req),
      .o_rsp_valid    (stat_rsp_valid),
      .o_rsp          (stat_rsp),
      .i_lane_status  (lane_status_core),
      .i_prbs_cnt     (prbs_cnt),
      .i_core_status  (i_core_status),
      .i_cut_thru     (cut_thru),
      .o_frame_err_clr(o_frame_err_clr),
      .o_prbs_clr     (prbs_clr),
      .i_prbs_clr_busy(prbs_clr_busy),
      .o_irq_wr       (irq_wr),
      .o_irq_wr_line  (irq_wr_line),
      .o_irq_wr_word  (irq_wr_word),
      .o_irq_wdata    (irq_wdata),
      .o_irq_wmask    (irq_wmask),
      .i_irq_raw      (irq_raw),
      .i_irq_en       (irq_en)
  );

  gys_regs_irq u_irq (
      .i_clk_lane            (i_clk_lane),
      .i_rst_lane_n          (i_rst_lane_n),
      .i_evt_lane            (i_evt_lane),
      .i_lanes_up            (i_lane_status.lanes_up),
      .i_tx_ready_drop_sticky(i_lane_status.tx_ready_drop_sticky),
      .i_clk_core            (i_clk_core),
      .i_rst_core_n          (i_rst_core_n),
      .i_evt_core            (i_evt_core),
      .i_dbg_irq             (i_dbg_irq),
      .i_sb_irq              (i_sb_irq),
      .i_wr                  (irq_wr),
      .i_wr_line             (irq_wr_line),
      .i_wr_word             (irq_wr_word),
      .i_wdata               (irq_wdata),
      .i_wmask               (irq_wmask),
      .o_raw                 (irq_raw),
      .o_en                  (irq_en),
      .o_irq_err             (o_irq_err),
      .o_irq_link            (o_irq_link),
      .o_irq_dbg             (o_irq_dbg)
  );

  assign o_irq_raw = irq_raw;

  // ---------------------------------------------------------------------------------------
  // Lane domain: PRBS error counters and the status snapshot
  // ---------------------------------------------------------------------------------------
  gys_regs_lsnap #(
      .NUM_PHY(NUM_PHY)
  ) u_lsnap (
      .i_clk_lane     (i_clk_lane),
      .i_rst_lane_n   (i_rst_lane_n),
      .i_lane_status  (i_lane_status),
      .i_prbs_cnt     (i_prbs_cnt),
      .i_prbs_busy    (i_prbs_cnt_busy),
      .o_prbs_clr_lane(o_prbs_cnt_clr),
      .i_clk_core     (i_clk_core),
      .i_rst_core_n   (i_rst_core_n),
      .o_lane_status  (lane_status_core),
      .o_prbs_cnt     (prbs_cnt),
      .i_prbs_clr     (prbs_clr),
      .o_prbs_clr_busy(prbs_clr_busy)
  );

endmodule
