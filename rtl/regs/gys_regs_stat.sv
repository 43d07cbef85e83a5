// gys_regs_stat: core-domain registers of gys_regs: the STATUS and IRQ blocks.
//
// Function:   serves one request at a time from the core-domain request path. The address is
//             decoded and registered in the request cycle; the next cycle reads the word
//             (lane-status snapshot, the core domain's receive mode, PRBS error counters, core
//             status, interrupt registers) and performs the write: FRAME_ERR W1C gives gys_tx_qos
//             clear pulses, a write to PRBS_ERR_CNT[p] with any byte enabled clears that counter,
//             IRQ RAW is W1C, EN is RW, SET is W1S. Unmapped words and writes to RO words answer
//             with an error; a write with no byte enabled does nothing and is no error. The answer
//             to a clearing PRBS_ERR_CNT write waits until the count is cleared in gys_pcs and
//             the cleared count is back (i_prbs_clr_busy low), so the write is done when it is.
// Latency:    o_rsp_valid two cycles after i_req_valid; a clearing PRBS_ERR_CNT write until
//             the clear's round trip through the lane's receive clock (about 30 more cycles).
// Handshakes: register bus: i_req_valid strobe with no request outstanding; one o_rsp_valid
//             strobe per request.
module gys_regs_stat #(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned NUM_VCS   = 8,
    // Derived; not to be overridden.
    parameter int unsigned NUM_PHY   = NUM_LANES + 1
) (
    // Clock and reset (core domain)
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    // Register bus
    input  logic                                                       i_req_valid,
    input  gys_reg_pkg::reg_req_t                                      i_req,
    output logic                                                       o_rsp_valid,
    output gys_reg_pkg::reg_rsp_t                                      o_rsp,
    // Status
    input  gys_reg_pkg::lane_status_t                                  i_lane_status,
    input  logic                      [gys_reg_pkg::MAX_PHY-1:0][15:0] i_prbs_cnt,
    input  gys_reg_pkg::core_status_t                                  i_core_status,
    input  logic                                                       i_cut_thru,
    // Clear pulses
    output logic                      [             NUM_VCS-1:0]       o_frame_err_clr,
    output logic                      [             NUM_PHY-1:0]       o_prbs_clr,
    input  logic                                                       i_prbs_clr_busy,
    // Interrupt block
    output logic                                                       o_irq_wr,
    output logic                      [                     1:0]       o_irq_wr_line,
    output logic                      [                     1:0]       o_irq_wr_word,
    output gys_reg_pkg::reg_data_t                                     o_irq_wdata,
    output gys_reg_pkg::reg_data_t                                     o_irq_wmask,
    input  gys_reg_pkg::irq_vec_t                                      i_irq_raw,
    input  gys_reg_pkg::irq_vec_t                                      i_irq_en
);

  import gys_reg_pkg::*;
  import gys_regs_pkg::*;

  if ((NUM_VCS > gys_cfg_pkg::MAX_VCS) || (NUM_LANES > gys_cfg_pkg::MAX_LANES) ||
      (NUM_PHY != NUM_LANES + 1)) begin : g_bad_params
    $error("gys_regs_stat: NUM_VCS, NUM_LANES out of range or NUM_PHY overridden");
  end

  // STATUS words
  localparam word_t SW_LINK_STATUS = 6'd0;
  localparam word_t SW_LANE_STATUS = 6'd1;
  localparam word_t SW_LANE_FAILED = 6'd2;
  localparam word_t SW_LINK_STICKY = 6'd3;
  localparam word_t SW_TX_MAP = 6'd4;
  localparam word_t SW_RX_MAP = 6'd5;
  localparam word_t SW_FAIL_REASON0 = 6'd6;
  localparam word_t SW_FAIL_REASON1 = 6'd7;
  localparam word_t SW_REPLAY_STATUS = 6'd8;
  localparam word_t SW_FRAME_ERR = 6'd9;
  localparam word_t SW_FEC_STATUS = 6'd10;
  // LINK_STATUS fields beyond the lane status snapshot
  localparam int unsigned LS_CUT_THROUGH = 16;
  // FEC_STATUS fields
  localparam int unsigned FS_ACTIVE = 0;
  localparam int unsigned FS_OFFER = 1;
  localparam int unsigned FS_FAR_OFFER = 2;
  localparam int unsigned SW_CREDIT0 = 16;
  localparam int unsigned SW_PRBS0 = 32;
  // IRQ words: 4 * line + kind
  localparam logic [1:0] IK_RAW = 2'd0;
  localparam logic [1:0] IK_EN = 2'd1;
  localparam logic [1:0] IK_STATUS = 2'd2;
  localparam logic [1:0] IK_SET = 2'd3;

  localparam logic [MAX_PHY-1:0] PHY_MASK = MAX_PHY'(ones(NUM_PHY));
  localparam logic [gys_cfg_pkg::MAX_VCS-1:0] VC_MASK = (gys_cfg_pkg::MAX_VCS)'(ones(NUM_VCS));

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic      s1_v_r;  // decoded request
  logic      s1_irq_r;  // IRQ block (else STATUS)
  word_t     s1_word_r;
  logic      s1_write_r;
  logic      s1_strb_r;  // a byte enabled
  reg_data_t s1_wdata_r;
  reg_data_t s1_wmask_r;

  logic      mapped;
  logic      ro;
  reg_data_t rd_status;
  reg_data_t rd_irq;
  irq_vec_t  irq_stat;
  logic      wr;
  logic      prbs_wr;  // a write that clears a PRBS error counter
  logic      hold_r;  // its answer waits for the clear to be applied
  logic      hold_nxt;
  logic      rsp_v_nxt;
  logic      rsp_v_r;
  reg_rsp_t  rsp_r;

  // ---------------------------------------------------------------------------------------
  // Decode stage
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_v_r <= 1'b0;
    end else begin
      s1_v_r <= i_req_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_req_valid) begin
      s1_irq_r   <= (i_req.addr[15:8] == BLK_IRQ[15:8]);
      s1_word_r  <= i_req.addr[7:2];
      s1_write_r <= i_req.write;
      s1_strb_r  <= (i_req.wstrb != '0);
      s1_wdata_r <= i_req.wdata;
      s1_wmask_r <= strb_mask(i_req.wstrb);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Access stage: map and read
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_map
    if (s1_irq_r) begin
      mapped = (s1_word_r < 6'd12);
      ro     = (s1_word_r[1:0] == IK_STATUS);
    end else begin
      mapped = (s1_word_r <= SW_FEC_STATUS) ||
          ((int'(s1_word_r) >= SW_CREDIT0) && (int'(s1_word_r) < SW_CREDIT0 + 8)) ||
          ((int'(s1_word_r) >= SW_PRBS0) && (int'(s1_word_r) < SW_PRBS0 + int'(MAX_PHY)));
      ro = (s1_word_r != SW_FRAME_ERR) && (int'(s1_word_r) < SW_PRBS0);
    end
  end

  always_comb begin : c_rd_status
    rd_status = '0;
    case (s1_word_r)
      SW_LINK_STATUS: begin
        rd_status[3:0]            = i_lane_status.train_state;
        rd_status[4]              = i_lane_status.lanes_up;
        rd_status[5]              = i_lane_status.init_done;
        rd_status[7:6]            = i_lane_status.tx_width;
        rd_status[9:8]            = i_lane_status.rx_width;
        rd_status[15:12]          = i_lane_status.retrain_cause;
        // The receive mode the core domain took at the last link reset (gys_rx_buf's).
        rd_status[LS_CUT_THROUGH] = i_cut_thru;
      end
      SW_LANE_STATUS: begin
        rd_status[MAX_PHY-1:0] = i_lane_status.rx_locked & PHY_MASK;
        rd_status[16+:MAX_PHY] = i_lane_status.prbs_locked & PHY_MASK;
      end
      SW_LANE_FAILED: rd_status[MAX_PHY-1:0] = i_lane_status.lane_failed & PHY_MASK;
      SW_LINK_STICKY: begin
        rd_status[0] = i_lane_status.tx_ready_drop_sticky;
        rd_status[1] = i_lane_status.link_down_sticky;
      end
      SW_TX_MAP: begin
        for (int l = 0; l < NUM_LANES; l++) rd_status[4*l+:4] = i_lane_status.tx_map[l];
      end
      SW_RX_MAP: begin
        for (int l = 0; l < NUM_LANES; l++) rd_status[4*l+:4] = i_lane_status.rx_map[l];
      end
      SW_FAIL_REASON0: begin
        for (int p = 0; (p < 8) && (p < NUM_PHY); p++) begin
          rd_status[4*p+:4] = i_lane_status.fail_reason[p];
        end
      end
      SW_FAIL_REASON1: begin
        if (NUM_PHY > 8) rd_status[3:0] = i_lane_status.fail_reason[MAX_PHY-1];
      end
      SW_REPLAY_STATUS: rd_status = {i_lane_status.rtt_last, i_lane_status.replay_outstanding};
      SW_FRAME_ERR: rd_status[gys_cfg_pkg::MAX_VCS-1:0] = i_core_status.frame_err_sticky & VC_MASK;
      SW_FEC_STATUS: begin
        rd_status[FS_ACTIVE]    = i_lane_status.fec_active;
        rd_status[FS_OFFER]     = i_lane_status.fec_offer;
        rd_status[FS_FAR_OFFER] = i_lane_status.fec_far_offer;
      end
      default: begin
        for (int v = 0; v < NUM_VCS; v++) begin
          if (int'(s1_word_r) == SW_CREDIT0 + v) begin
            rd_status = {5'd0, i_core_status.held_slots[v], 5'd0, i_core_status.credit_avail[v]};
          end
        end
        for (int p = 0; p < NUM_PHY; p++) begin
          if (int'(s1_word_r) == SW_PRBS0 + p) rd_status = {16'd0, i_prbs_cnt[p]};
        end
      end
    endcase
  end

  assign irq_stat = i_irq_raw & i_irq_en;

  always_comb begin : c_rd_irq
    irq_vec_t v;
    case (s1_word_r[1:0])
      IK_RAW:    v = i_irq_raw;
      IK_EN:     v = i_irq_en;
      IK_STATUS: v = irq_stat;
      IK_SET:    v = '0;  // W1S reads zero
      default:   v = '0;
    endcase
    rd_irq = '0;
    case (s1_word_r[3:2])
      2'd0:    rd_irq[IRQ_ERR_W-1:0] = v.err;
      2'd1:    rd_irq[IRQ_LINK_W-1:0] = v.link;
      2'd2:    rd_irq[IRQ_DBG_W-1:0] = v.dbg;
      default: rd_irq = '0;
    endcase
  end

  // ---------------------------------------------------------------------------------------
  // Writes and the answer
  // ---------------------------------------------------------------------------------------
  assign wr = s1_v_r && s1_write_r && s1_strb_r && mapped && !ro;

  always_comb begin : c_clr
    o_frame_err_clr = '0;
    o_prbs_clr      = '0;
    if (wr && !s1_irq_r) begin
      if (s1_word_r == SW_FRAME_ERR) begin
        o_frame_err_clr = NUM_VCS'(s1_wdata_r & s1_wmask_r);
      end
      for (int p = 0; p < NUM_PHY; p++) begin
        if (int'(s1_word_r) == SW_PRBS0 + p) o_prbs_clr[p] = 1'b1;
      end
    end
  end

  assign o_irq_wr      = wr && s1_irq_r;
  assign o_irq_wr_line = s1_word_r[3:2];
  assign o_irq_wr_word = s1_word_r[1:0];
  assign o_irq_wdata   = s1_wdata_r;
  assign o_irq_wmask   = s1_wmask_r;

  assign prbs_wr       = (o_prbs_clr != '0);

  // The clear is pending from the cycle after o_prbs_clr, so busy is high from then until the
  // lane domain has applied it; the held answer leaves in the cycle after busy falls.
  always_comb begin : c_rsp_v
    hold_nxt  = (s1_v_r && prbs_wr) || (hold_r && i_prbs_clr_busy);
    rsp_v_nxt = (s1_v_r && !prbs_wr) || (hold_r && !i_prbs_clr_busy);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r  <= 1'b0;
      rsp_v_r <= 1'b0;
    end else begin
      hold_r  <= hold_nxt;
      rsp_v_r <= rsp_v_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_v_r) begin
      rsp_r.err   <= !mapped || (s1_write_r && s1_strb_r && ro);
      rsp_r.rdata <= (!mapped || s1_write_r) ? '0 : (s1_irq_r ? rd_irq : rd_status);
    end
  end

  assign o_rsp_valid = rsp_v_r;
  assign o_rsp       = rsp_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // One request at a time: none arrives while one is being served.
  a_one_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid |-> !s1_v_r && !hold_r && !rsp_v_r);

  // A clearing write is pending in the lane snapshot block from the next cycle, so its answer
  // cannot leave before the clear has been handed over and acknowledged.
  a_clr_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) prbs_wr |=> i_prbs_clr_busy);

  // No answer while a clearing write waits.
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_r |-> !rsp_v_r);

  // Only a STATUS or IRQ address reaches this block.
  a_addr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid |-> (i_req.addr[15:8] == BLK_STATUS[15:8]) ||
      (i_req.addr[15:8] == BLK_IRQ[15:8]));
`endif

endmodule
