// gys_regs_irq: the three level interrupts of gys_regs (errors, link, debug).
//
// Function:   per line a RAW register (a cause sets its bit; W1C), EN (RW), STATUS = RAW & EN
//             and SET (W1S into RAW). Core-domain causes (receive buffer, framing, debug,
//             sideband) set RAW directly. Lane-domain causes are gathered in a lane-side
//             pending set (events, and edges of lanes-up and of the transmit-ready-drop flag)
//             that crosses through a gys_bus_sync whenever it is not empty; the pending bits
//             handed to the crossing are cleared in the same cycle while new causes are kept,
//             so a cause at any rate, even every lane cycle, always sets its RAW bit (merged
//             causes of one bit are one interrupt anyway). A cause in the cycle of a W1C write
//             stays set. Outputs are registered: high while STATUS is not zero.
// Latency:    core cause to RAW one cycle, to the output two cycles; lane cause to RAW
//             STAGES+2 core cycles plus sampling uncertainty, plus one round trip when the
//             crossing is busy.
// Handshakes: i_wr is a single-cycle write strobe with the line, the word (0 RAW, 1 EN, 3 SET)
//             and the data; i_wmask gives the enabled bytes.
module gys_regs_irq (
    // Lane domain: clock, reset, events and status
    input  logic                         i_clk_lane,
    input  logic                         i_rst_lane_n,
    input  gys_evt_pkg::evt_lane_t       i_evt_lane,
    input  logic                         i_lanes_up,
    input  logic                         i_tx_ready_drop_sticky,
    // Core domain: clock, reset, events and causes
    input  logic                         i_clk_core,
    input  logic                         i_rst_core_n,
    input  gys_evt_pkg::evt_core_t       i_evt_core,
    input  gys_reg_pkg::dbg_irq_t        i_dbg_irq,
    input  gys_reg_pkg::sb_irq_t         i_sb_irq,
    // Register writes (core domain)
    input  logic                         i_wr,
    input  logic                   [1:0] i_wr_line,
    input  logic                   [1:0] i_wr_word,
    input  gys_reg_pkg::reg_data_t       i_wdata,
    input  gys_reg_pkg::reg_data_t       i_wmask,
    // Register values and interrupt outputs (core domain)
    output gys_reg_pkg::irq_vec_t        o_raw,
    output gys_reg_pkg::irq_vec_t        o_en,
    output logic                         o_irq_err,
    output logic                         o_irq_link,
    output logic                         o_irq_dbg
);

  import gys_reg_pkg::*;

  localparam logic [1:0] LINE_ERR = 2'd0;
  localparam logic [1:0] LINE_LINK = 2'd1;
  localparam logic [1:0] LINE_DBG = 2'd2;
  localparam logic [1:0] WORD_RAW = 2'd0;
  localparam logic [1:0] WORD_EN = 2'd1;
  localparam logic [1:0] WORD_SET = 2'd3;
  localparam int unsigned VEC_W = $bits(irq_vec_t);

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  irq_vec_t lane_cause;
  irq_vec_t lane_pend_r;
  logic     lanes_up_r;
  logic     txrd_r;
  logic     lx_ready;
  logic     lx_valid;
  irq_vec_t lx_data;

  irq_vec_t core_cause;
  irq_vec_t w1c;
  irq_vec_t w1s;
  irq_vec_t en_wmask;
  irq_vec_t en_wdata;
  irq_vec_t raw_r;
  irq_vec_t raw_nxt;
  irq_vec_t en_r;
  irq_vec_t en_nxt;
  irq_vec_t stat_nxt;
  logic     irq_err_r;
  logic     irq_link_r;
  logic     irq_dbg_r;

  // ---------------------------------------------------------------------------------------
  // Lane domain: causes and the pending set
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_lane_cause
    lane_cause                        = '0;
    lane_cause.err[IE_CRC_ERR]        = i_evt_lane.crc_err;
    lane_cause.err[IE_SEQ_GAP]        = i_evt_lane.seq_gap;
    lane_cause.err[IE_BAD_CTRL]       = i_evt_lane.bad_ctrl;
    lane_cause.err[IE_BAD_SLOT]       = i_evt_lane.bad_slot;
    lane_cause.err[IE_SLOT_OVERFLOW]  = i_evt_lane.slot_overflow;
    lane_cause.err[IE_EB_ERR]         = |i_evt_lane.eb_err;
    lane_cause.err[IE_DESKEW_OVF]     = |i_evt_lane.deskew_ovf;
    lane_cause.err[IE_BIP_ERR]        = |i_evt_lane.bip_err;
    lane_cause.err[IE_TIMER_EXPIRY]   = i_evt_lane.timer_expiry;
    lane_cause.err[IE_LINK_DEAD]      = i_evt_lane.link_down;
    lane_cause.err[IE_FEC_UNC]        = i_evt_lane.fec_unc_irq;
    lane_cause.link[IL_LINK_UP]       = i_lanes_up && !lanes_up_r;
    lane_cause.link[IL_LINK_DOWN]     = !i_lanes_up && lanes_up_r;
    lane_cause.link[IL_RETRAIN]       = i_evt_lane.retrain;
    lane_cause.link[IL_LANE_FAIL]     = i_evt_lane.lane_fail;
    lane_cause.link[IL_TX_READY_DROP] = i_tx_ready_drop_sticky && !txrd_r;
    lane_cause.link[IL_LINK_DEAD]     = i_evt_lane.link_down;
  end

  always_ff @(posedge i_clk_lane) begin
    if (!i_rst_lane_n) begin
      lanes_up_r  <= 1'b0;
      txrd_r      <= 1'b0;
      lane_pend_r <= '0;
    end else begin
      lanes_up_r  <= i_lanes_up;
      txrd_r      <= i_tx_ready_drop_sticky;
      // Bits handed over this cycle (the crossing loads lane_pend_r) leave the set.
      lane_pend_r <= lane_cause | ((lx_ready && (lane_pend_r != '0)) ? '0 : lane_pend_r);
    end
  end

  gys_bus_sync #(
      .WIDTH(VEC_W)
  ) u_lane_sync (
      .i_src_clk  (i_clk_lane),
      .i_src_rst_n(i_rst_lane_n),
      .i_src_valid(lane_pend_r != '0),
      .o_src_ready(lx_ready),
      .i_src_data (lane_pend_r),
      .i_dst_clk  (i_clk_core),
      .i_dst_rst_n(i_rst_core_n),
      .o_dst_valid(lx_valid),
      .o_dst_data (lx_data)
  );

  // ---------------------------------------------------------------------------------------
  // Core domain: causes, RAW, EN
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_core_cause
    core_cause                         = lx_valid ? lx_data : '0;
    core_cause.err[IE_FRAME_ERR]       = |i_evt_core.frame_err;
    core_cause.err[IE_RXB_OVERRUN]     = |i_evt_core.rxb_overrun;
    core_cause.err[IE_RXB_LEN_ERR]     = |i_evt_core.rxb_len_err;
    core_cause.err[IE_TRACE_AXI]       = i_dbg_irq.axi_err;
    core_cause.err[IE_SB_CRC]          = i_sb_irq.crc_err;
    core_cause.err[IE_SB_DOWN]         = i_sb_irq.down;
    core_cause.err[IE_RMT_ERR]         = i_sb_irq.rmt_err;
    core_cause.err[IE_FAR_ERR]         = i_sb_irq.far_err;
    core_cause.link[IL_PARAM_MISMATCH] = i_sb_irq.param_mismatch;
    core_cause.link[IL_FAR_LINK]       = i_sb_irq.far_link;
    core_cause.dbg[ID_TRACE_TRIGGER]   = i_dbg_irq.trace_trigger;
    core_cause.dbg[ID_TRACE_DONE]      = i_dbg_irq.trace_done;
    core_cause.dbg[ID_DRAIN_DONE]      = i_dbg_irq.drain_done;
    core_cause.dbg[ID_CNT_OVF]         = i_dbg_irq.cnt_ovf;
    core_cause.dbg[ID_FAR_DBG]         = i_sb_irq.far_dbg;
  end

  // Write data of one line placed at that line's position of the vector.
  function automatic irq_vec_t at_line(logic [1:0] line, logic [IRQ_ERR_W-1:0] d);
    irq_vec_t v;
    v = '0;
    case (line)
      LINE_ERR:  v.err = d[IRQ_ERR_W-1:0];
      LINE_LINK: v.link = d[IRQ_LINK_W-1:0];
      LINE_DBG:  v.dbg = d[IRQ_DBG_W-1:0];
      default:   v = '0;
    endcase
    return v;
  endfunction

  always_comb begin : c_wr
    w1c = (i_wr && (i_wr_word == WORD_RAW)) ? at_line(i_wr_line, IRQ_ERR_W'(i_wdata & i_wmask)) :
        '0;
    w1s = (i_wr && (i_wr_word == WORD_SET)) ? at_line(i_wr_line, IRQ_ERR_W'(i_wdata & i_wmask)) :
        '0;
    en_wmask = (i_wr && (i_wr_word == WORD_EN)) ? at_line(i_wr_line, IRQ_ERR_W'(i_wmask)) : '0;
    en_wdata = at_line(i_wr_line, IRQ_ERR_W'(i_wdata));
  end

  always_comb begin : c_raw
    raw_nxt  = (raw_r & ~w1c) | core_cause | w1s;
    en_nxt   = (en_r & ~en_wmask) | (en_wdata & en_wmask);
    stat_nxt = raw_nxt & en_nxt;
  end

  always_ff @(posedge i_clk_core) begin
    if (!i_rst_core_n) begin
      raw_r      <= '0;
      en_r       <= '0;
      irq_err_r  <= 1'b0;
      irq_link_r <= 1'b0;
      irq_dbg_r  <= 1'b0;
    end else begin
      raw_r      <= raw_nxt;
      en_r       <= en_nxt;
      irq_err_r  <= |stat_nxt.err;
      irq_link_r <= |stat_nxt.link;
      irq_dbg_r  <= |stat_nxt.dbg;
    end
  end

  // Events that are no interrupt cause (counted by gys_dbg only), and data bits above the
  // widest line.
  logic unused_evt;
  assign unused_evt = ^{i_evt_lane, i_evt_core, i_wdata, i_wmask};

  assign o_raw      = raw_r;
  assign o_en       = en_r;
  assign o_irq_err  = irq_err_r;
  assign o_irq_link = irq_link_r;
  assign o_irq_dbg  = irq_dbg_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A core cause is in RAW in the next cycle.
  a_core_cause :
  assert property (@(posedge i_clk_core) disable iff (!i_rst_core_n)
      (core_cause != '0) |=> ((raw_r & $past(
      core_cause
  )) == $past(
      core_cause
  )));

  // Every pending lane cause is either handed over or kept.
  a_lane_kept :
  assert property (@(posedge i_clk_lane) disable iff (!i_rst_lane_n)
      ((lane_pend_r != '0) && !lx_ready) |=> ((lane_pend_r & $past(
      lane_pend_r
  )) == $past(
      lane_pend_r
  )));

  // The outputs follow STATUS.
  a_irq_level :
  assert property (@(posedge i_clk_core) disable iff (!i_rst_core_n)
      o_irq_err == |(raw_r.err & en_r.err));
`endif

endmodule
