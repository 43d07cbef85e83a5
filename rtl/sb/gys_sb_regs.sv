// gys_sb_regs: the SB register block (0x2000-0x20FF), a register-bus target.
//
// Function:   answers each register-bus request for the SB block; an address outside it is
//             answered err (the REMOTE window has its own port, on gys_sb_rmt). Holds SB_CTRL,
//             SB_TIMEOUT, SB_RMT_TIMEOUT (RW, byte enables),
//             SB_STICKY (W1C: a bit set by its cause in the same cycle stays set), the 32-bit
//             packet counters and the repair counts, and reads the status, parameter and far
//             interrupt registers. err: unmapped SB offset, write with byte enables to a RO
//             register. A write with no byte enable does nothing and completes without error.
// Latency:    the answer comes the cycle after the request.
// Handshakes: i_req_valid strobe with no request outstanding; exactly one o_rsp_valid strobe.
module gys_sb_regs (
    // Clock and reset (core)
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // Register bus target
    input  logic                          i_req_valid,
    input  gys_reg_pkg::reg_req_t         i_req,
    output logic                          o_rsp_valid,
    output gys_reg_pkg::reg_rsp_t         o_rsp,
    // Controls
    output logic                          o_enable,
    output logic                   [ 7:0] o_half,
    output logic                   [ 7:0] o_retry_limit,
    output logic                   [23:0] o_timeout,
    output logic                   [23:0] o_rmt_timeout,
    // Status
    input  logic                          i_up,
    input  logic                          i_mismatch,
    input  logic                          i_far_valid,
    input  logic                   [ 3:0] i_outstanding,
    input  gys_reg_pkg::sb_param_t        i_local_param,
    input  gys_reg_pkg::sb_param_t        i_far_param,
    input  gys_reg_pkg::irq_vec_t         i_far_irq,
    // Sticky causes and counted events (pulses)
    input  logic                          i_set_down,
    input  logic                          i_set_crc,
    input  logic                          i_set_rmt_tmo,
    input  logic                          i_cnt_tx,
    input  logic                          i_cnt_rx,
    input  logic                          i_cnt_crc,
    input  logic                          i_cnt_retry,
    input  logic                          i_cnt_rep_tx,
    input  logic                          i_cnt_rep_rx
);
  import gys_reg_pkg::*;

  localparam logic [7:0] SB_BLOCK = BLK_SB[15:8];
  localparam logic [7:0] CTRL_RESET_HALF = 8'd8;
  localparam logic [7:0] CTRL_RESET_LIMIT = 8'd8;
  localparam logic [23:0] TIMEOUT_RESET = 24'd4096;
  localparam logic [23:0] RMT_TIMEOUT_RESET = 24'd65535;
  localparam int unsigned STICKY_W = 3;
  localparam int unsigned SK_DOWN = 0;
  localparam int unsigned SK_CRC = 1;
  localparam int unsigned SK_RMT_TMO = 2;

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic                    is_blk;
  logic                    wr;  // a write with at least one byte enabled
  logic     [        23:0] bmask;  // byte-enable mask of the bytes the registers use
  logic     [        16:0] ctrl_r;
  logic     [        23:0] tmo_r;
  logic     [        23:0] rtmo_r;
  logic     [STICKY_W-1:0] sticky_r;
  logic     [STICKY_W-1:0] sticky_nxt;
  logic     [        31:0] c_tx_r;
  logic     [        31:0] c_rx_r;
  logic     [        31:0] c_crc_r;
  logic     [        31:0] c_retry_r;
  logic     [        15:0] c_rtx_r;
  logic     [        15:0] c_rrx_r;
  logic                    hit_ctrl;
  logic                    hit_tmo;
  logic                    hit_sticky;
  logic                    hit_rtmo;
  logic                    rsp_v_r;
  reg_rsp_t                rsp_r;
  reg_rsp_t                rsp_nxt;

  // ---------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------
  assign is_blk = (i_req.addr[15:8] == SB_BLOCK);
  assign wr = i_req.write && (i_req.wstrb != '0);
  assign bmask = {{8{i_req.wstrb[2]}}, {8{i_req.wstrb[1]}}, {8{i_req.wstrb[0]}}};

  assign hit_ctrl = i_req_valid && is_blk && wr && (i_req.addr[7:2] == R_SB_CTRL[7:2]);
  assign hit_tmo = i_req_valid && is_blk && wr && (i_req.addr[7:2] == R_SB_TIMEOUT[7:2]);
  assign hit_sticky = i_req_valid && is_blk && wr && (i_req.addr[7:2] == R_SB_STICKY[7:2]);
  assign hit_rtmo = i_req_valid && is_blk && wr && (i_req.addr[7:2] == R_SB_RMT_TIMEOUT[7:2]);

  // The intervals have their own register.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] param_word(sb_param_t p);
    logic [31:0] w;
    w = '0;
    w[8:0] = p.good_lanes;
    w[9] = p.spare_avail;
    w[11:10] = p.width;
    w[19:12] = p.cfg_id;
    w[20] = p.ready;
    return w;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------------------
  // Read data and error of an SB-block access
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_read
    logic ro;
    rsp_nxt = '0;
    ro = 1'b1;
    unique case ({
      i_req.addr[7:2], 2'b00
    })
      R_SB_CTRL[7:0]: begin
        rsp_nxt.rdata = 32'(ctrl_r);
        ro = 1'b0;
      end
      R_SB_TIMEOUT[7:0]: begin
        rsp_nxt.rdata = 32'(tmo_r);
        ro = 1'b0;
      end
      R_SB_STATUS[7:0]: begin
        rsp_nxt.rdata[0] = i_up;
        rsp_nxt.rdata[1] = i_mismatch;
        rsp_nxt.rdata[2] = i_far_valid;
        rsp_nxt.rdata[11:8] = i_outstanding;
      end
      R_SB_STICKY[7:0]: begin
        rsp_nxt.rdata = 32'(sticky_r);
        ro = 1'b0;
      end
      R_SB_TX_PKTS[7:0]: rsp_nxt.rdata = c_tx_r;
      R_SB_RX_PKTS[7:0]: rsp_nxt.rdata = c_rx_r;
      R_SB_CRC_ERRS[7:0]: rsp_nxt.rdata = c_crc_r;
      R_SB_RETRIES[7:0]: rsp_nxt.rdata = c_retry_r;
      R_SB_LOCAL_PARAM[7:0]: rsp_nxt.rdata = param_word(i_local_param);
      R_SB_FAR_PARAM[7:0]: rsp_nxt.rdata = param_word(i_far_param);
      R_SB_FAR_INTERVALS[7:0]: rsp_nxt.rdata = {i_far_param.skip_interval, i_far_param.am_interval};
      R_SB_FAR_IRQ_ERR[7:0]: rsp_nxt.rdata = 32'(i_far_irq.err);
      R_SB_FAR_IRQ_LINK[7:0]: rsp_nxt.rdata = 32'(i_far_irq.link);
      R_SB_FAR_IRQ_DBG[7:0]: rsp_nxt.rdata = 32'(i_far_irq.dbg);
      R_SB_REPAIR_CNT[7:0]: rsp_nxt.rdata = {c_rrx_r, c_rtx_r};
      R_SB_RMT_TIMEOUT[7:0]: begin
        rsp_nxt.rdata = 32'(rtmo_r);
        ro = 1'b0;
      end
      default: rsp_nxt.err = 1'b1;
    endcase
    if (!is_blk) rsp_nxt.err = 1'b1;
    if (wr && ro) rsp_nxt.err = 1'b1;
    if (i_req.write || rsp_nxt.err) rsp_nxt.rdata = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_v_r <= 1'b0;
      rsp_r   <= '0;
    end else begin
      rsp_v_r <= i_req_valid;
      if (i_req_valid) rsp_r <= rsp_nxt;
    end
  end

  assign o_rsp_valid = rsp_v_r;
  assign o_rsp = rsp_r;

  // ---------------------------------------------------------------------------------------
  // Control registers, sticky flags, counters
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_sticky
    sticky_nxt = sticky_r;
    if (hit_sticky) sticky_nxt = sticky_r & ~(i_req.wdata[STICKY_W-1:0] & bmask[STICKY_W-1:0]);
    if (i_set_down) sticky_nxt[SK_DOWN] = 1'b1;
    if (i_set_crc) sticky_nxt[SK_CRC] = 1'b1;
    if (i_set_rmt_tmo) sticky_nxt[SK_RMT_TMO] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r    <= {1'b1, CTRL_RESET_LIMIT, CTRL_RESET_HALF};
      tmo_r     <= TIMEOUT_RESET;
      rtmo_r    <= RMT_TIMEOUT_RESET;
      sticky_r  <= '0;
      c_tx_r    <= '0;
      c_rx_r    <= '0;
      c_crc_r   <= '0;
      c_retry_r <= '0;
      c_rtx_r   <= '0;
      c_rrx_r   <= '0;
    end else begin
      if (hit_ctrl) ctrl_r <= (ctrl_r & ~bmask[16:0]) | (i_req.wdata[16:0] & bmask[16:0]);
      if (hit_tmo) tmo_r <= (tmo_r & ~bmask[23:0]) | (i_req.wdata[23:0] & bmask[23:0]);
      if (hit_rtmo) rtmo_r <= (rtmo_r & ~bmask[23:0]) | (i_req.wdata[23:0] & bmask[23:0]);
      sticky_r <= sticky_nxt;
      if (i_cnt_tx) c_tx_r <= c_tx_r + 32'd1;
      if (i_cnt_rx) c_rx_r <= c_rx_r + 32'd1;
      if (i_cnt_crc) c_crc_r <= c_crc_r + 32'd1;
      if (i_cnt_retry) c_retry_r <= c_retry_r + 32'd1;
      if (i_cnt_rep_tx) c_rtx_r <= c_rtx_r + 16'd1;
      if (i_cnt_rep_rx) c_rrx_r <= c_rrx_r + 16'd1;
    end
  end

  assign o_half = ctrl_r[7:0];
  assign o_retry_limit = ctrl_r[15:8];
  assign o_enable = ctrl_r[16];
  assign o_timeout = tmo_r;
  assign o_rmt_timeout = rtmo_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_rsp_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |=> o_rsp_valid)
  else $error("gys_sb_regs: request not answered the next cycle");

  a_rsp_req :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> $past(i_req_valid))
  else $error("gys_sb_regs: answer without a request");
`endif

endmodule
