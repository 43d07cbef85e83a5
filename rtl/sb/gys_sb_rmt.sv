// gys_sb_rmt: remote register access over the sideband, both roles.
//
// Function:   requester: a window access (i_win_*, address 0x8000 + X) is sent as RD_REQ, or as
//             WR_REQ followed by WR_DATA, with a new 4-bit tag, and completes (o_win_rsp_*) when
//             the far end's RD_RSP or WR_ACK with that tag arrives: its data and err. It fails
//             with err at once while the sideband is not up, when it goes down during the access,
//             or after i_rmt_timeout core cycles (o_timeout); a late answer has a stale tag and is
//             dropped. Responder: requests from the far end are queued (REQ_DEPTH, a full queue
//             drops the request: its requester times out) and given to gys_regs one at a time
//             (o_rmt_req_*); the answer is sent back with the request's tag. The responder never
//             waits for the requester, so both ends may access each other at the same time.
// Latency:    local answer for a failed access: 1 cycle; otherwise the sideband round trip.
// Handshakes: i_win_valid strobe only with no access outstanding, one o_win_rsp_valid strobe per
//             access; o_rmt_req valid/ready, i_rmt_rsp_valid strobe, one outstanding; o_tx
//             valid/ready (an offer may be withdrawn when the access fails).
module gys_sb_rmt #(
    parameter int unsigned REQ_DEPTH = 2
) (
    // Clock and reset (core)
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // Control and state
    input  logic                         i_up,
    input  logic                  [23:0] i_rmt_timeout,
    // Window access from the register bus
    input  logic                         i_win_valid,
    input  gys_reg_pkg::reg_req_t        i_win_req,
    output logic                         o_win_rsp_valid,
    output gys_reg_pkg::reg_rsp_t        o_win_rsp,
    output logic                         o_timeout,
    // Remote master into gys_regs
    output logic                         o_rmt_req_valid,
    input  logic                         i_rmt_req_ready,
    output gys_reg_pkg::reg_req_t        o_rmt_req,
    input  logic                         i_rmt_rsp_valid,
    input  gys_reg_pkg::reg_rsp_t        i_rmt_rsp,
    // Messages to send and received
    output logic                         o_tx_valid,
    input  logic                         i_tx_ready,
    output gys_sb_pkg::msg_t             o_tx_msg,
    input  logic                         i_rx_valid,
    input  gys_sb_pkg::msg_t             i_rx_msg,
    // Events
    output logic                         o_evt_rmt_req
);
  import gys_sb_pkg::*;
  import gys_reg_pkg::reg_req_t;
  import gys_reg_pkg::reg_rsp_t;

  localparam int unsigned ENT_W = TAG_W + $bits(reg_req_t);

  typedef enum logic [1:0] {
    RQ_IDLE,
    RQ_SEND,    // RD_REQ or WR_REQ offered
    RQ_SEND_D,  // WR_DATA offered
    RQ_WAIT
  } rq_state_e;

  typedef struct packed {
    tag_t     tag;
    reg_req_t req;
  } ent_t;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!(REQ_DEPTH >= 1)) begin : g_bad_param
    $error("gys_sb_rmt: REQ_DEPTH must be at least 1");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  rq_state_e                           rq_r;
  rq_state_e                           rq_nxt;
  reg_req_t                            acc_r;
  logic                                acc_en;
  tag_t                                tag_r;
  tag_t                                tag_nxt;
  logic      [                   23:0] rtmr_r;
  logic      [                   23:0] rtmr_nxt;
  logic                                fail_now;  // an access refused at once
  logic                                rq_fail;  // the outstanding access fails
  logic                                rq_done;  // the outstanding access is answered
  logic                                rsp_v_r;
  logic                                rsp_v_nxt;
  reg_rsp_t                            rsp_r;
  reg_rsp_t                            rsp_nxt;
  logic                                tmo_r;
  logic                                tmo_nxt;
  // Responder
  logic                                q_push;
  ent_t                                q_in;
  logic                                q_wr_ready;  // low: a request arriving now is dropped
  logic                                q_valid;
  logic      [$clog2(REQ_DEPTH+1)-1:0] q_level;
  ent_t                                q_head;
  logic      [              ENT_W-1:0] q_head_bits;
  logic                                busy_r;  // a request is at gys_regs or its answer is unsent
  logic                                busy_nxt;
  logic                                ans_v_r;  // answer waiting to be sent
  logic                                ans_v_nxt;
  tag_t                                ans_tag_r;
  logic                                ans_wr_r;
  reg_rsp_t                            ans_r;
  logic                                ans_en;
  logic                                wst_v_r;  // WR_REQ held until its WR_DATA
  logic                                wst_v_nxt;
  tag_t                                wst_tag_r;
  logic      [           P_ADDR_W-1:0] wst_addr_r;
  logic      [                    3:0] wst_strb_r;
  logic                                wst_en;
  logic                                rmt_hs;
  // Transmit choice
  logic                                tx_ans;
  logic                                tx_req;
  msg_t                                req_msg;
  msg_t                                ans_msg;
  // Receive decode
  logic                                rx_rsp;
  logic                                rx_rd_req;
  logic                                rx_wr_req;
  logic                                rx_wr_data;
  tag_t                                rx_tag;

  // ---------------------------------------------------------------------------------------
  // Requester
  // ---------------------------------------------------------------------------------------
  assign rx_tag = i_rx_msg.pay[P_TAG+:TAG_W];
  assign rx_rsp = i_rx_valid && (rq_r == RQ_WAIT) && (rx_tag == tag_r) &&
      ((i_rx_msg.ptype == T_RD_RSP && !acc_r.write) || (i_rx_msg.ptype == T_WR_ACK && acc_r.write));
  assign fail_now = i_win_valid && !i_up;
  assign rq_fail = (rq_r != RQ_IDLE) && !rx_rsp && (!i_up || (rtmr_r >= i_rmt_timeout));
  assign rq_done = rx_rsp;
  assign acc_en = i_win_valid && i_up;

  always_comb begin : c_rq
    rq_nxt  = rq_r;
    tag_nxt = tag_r;
    unique case (rq_r)
      RQ_IDLE: begin
        if (acc_en) begin
          rq_nxt  = RQ_SEND;
          tag_nxt = tag_r + tag_t'(1);
        end
      end
      RQ_SEND:   if (tx_req && i_tx_ready) rq_nxt = acc_r.write ? RQ_SEND_D : RQ_WAIT;
      RQ_SEND_D: if (tx_req && i_tx_ready) rq_nxt = RQ_WAIT;
      RQ_WAIT:   if (rq_done) rq_nxt = RQ_IDLE;
      default:   rq_nxt = RQ_IDLE;
    endcase
    if (rq_fail) rq_nxt = RQ_IDLE;
  end

  always_comb begin : c_rtmr
    rtmr_nxt = (rtmr_r == '1) ? rtmr_r : rtmr_r + 24'd1;
    if (rq_r == RQ_IDLE) rtmr_nxt = '0;
  end

  always_comb begin : c_rsp
    rsp_v_nxt = fail_now || rq_fail || rq_done;
    rsp_nxt   = '0;
    tmo_nxt   = rq_fail && i_up;
    if (fail_now || rq_fail) begin
      rsp_nxt.err = 1'b1;
    end else if (rq_done) begin
      rsp_nxt.err   = i_rx_msg.pay[P_ERR];
      rsp_nxt.rdata = acc_r.write ? '0 : i_rx_msg.pay[P_RDATA+:gys_reg_pkg::REG_DATA_W];
      if (rsp_nxt.err) rsp_nxt.rdata = '0;
    end
  end

  always_comb begin : c_req_msg
    req_msg = '0;
    req_msg.pay[P_TAG+:TAG_W] = tag_r;
    if (rq_r == RQ_SEND_D) begin
      req_msg.ptype = T_WR_DATA;
      req_msg.pay[P_WDATA+:gys_reg_pkg::REG_DATA_W] = acc_r.wdata;
    end else begin
      req_msg.ptype = acc_r.write ? T_WR_REQ : T_RD_REQ;
      req_msg.pay[P_ADDR+:P_ADDR_W] = acc_r.addr[2+:P_ADDR_W];
      if (acc_r.write) req_msg.pay[P_STRB+:4] = acc_r.wstrb;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rq_r    <= RQ_IDLE;
      tag_r   <= '0;
      rtmr_r  <= '0;
      rsp_v_r <= 1'b0;
      rsp_r   <= '0;
      tmo_r   <= 1'b0;
    end else begin
      rq_r    <= rq_nxt;
      tag_r   <= tag_nxt;
      rtmr_r  <= rtmr_nxt;
      rsp_v_r <= rsp_v_nxt;
      rsp_r   <= rsp_nxt;
      tmo_r   <= tmo_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_en) begin
      acc_r <= i_win_req;
    end
  end

  assign o_win_rsp_valid = rsp_v_r;
  assign o_win_rsp = rsp_r;
  assign o_timeout = tmo_r;

  // ---------------------------------------------------------------------------------------
  // Responder: request queue, one access at gys_regs, answer
  // ---------------------------------------------------------------------------------------
  assign rx_rd_req = i_rx_valid && (i_rx_msg.ptype == T_RD_REQ);
  assign rx_wr_req = i_rx_valid && (i_rx_msg.ptype == T_WR_REQ);
  assign rx_wr_data = i_rx_valid && (i_rx_msg.ptype == T_WR_DATA) && wst_v_r &&
      (rx_tag == wst_tag_r);
  assign wst_en = rx_wr_req;

  always_comb begin : c_qin
    q_in = '0;
    q_in.tag = rx_tag;
    q_in.req.write = rx_wr_data;
    if (rx_wr_data) begin
      q_in.req.addr  = gys_reg_pkg::reg_addr_t'({wst_addr_r, 2'b00});
      q_in.req.wstrb = wst_strb_r;
      q_in.req.wdata = i_rx_msg.pay[P_WDATA+:gys_reg_pkg::REG_DATA_W];
    end else begin
      q_in.req.addr = gys_reg_pkg::reg_addr_t'({i_rx_msg.pay[P_ADDR+:P_ADDR_W], 2'b00});
    end
  end
  assign q_push = rx_rd_req || rx_wr_data;

  always_comb begin : c_wst
    wst_v_nxt = wst_v_r;
    if (rx_wr_data) wst_v_nxt = 1'b0;
    if (rx_wr_req) wst_v_nxt = 1'b1;
  end

  gys_fifo #(
      .WIDTH(ENT_W),
      .DEPTH(REQ_DEPTH)
  ) u_reqq (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_flush   (1'b0),
      .i_wr_valid(q_push),
      .o_wr_ready(q_wr_ready),
      .i_wr_data (q_in),
      .o_rd_valid(q_valid),
      .i_rd_ready(rmt_hs),
      .o_rd_data (q_head_bits),
      .o_level   (q_level)
  );
  assign q_head = ent_t'(q_head_bits);

  // A request arriving at a full queue is dropped (its requester times out); the level is
  // only checked by an assertion.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_q;
  assign unused_q = ^{q_wr_ready, q_level};
  /* verilator lint_on UNUSEDSIGNAL */

  assign o_rmt_req_valid = q_valid && !busy_r;
  assign o_rmt_req = q_head.req;
  assign rmt_hs = o_rmt_req_valid && i_rmt_req_ready;
  assign ans_en = rmt_hs || i_rmt_rsp_valid;

  always_comb begin : c_busy
    busy_nxt  = busy_r;
    ans_v_nxt = ans_v_r;
    if (rmt_hs) busy_nxt = 1'b1;
    if (i_rmt_rsp_valid) ans_v_nxt = 1'b1;
    if (tx_ans && i_tx_ready) begin
      ans_v_nxt = 1'b0;
      busy_nxt  = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= 1'b0;
      ans_v_r <= 1'b0;
      wst_v_r <= 1'b0;
    end else begin
      busy_r  <= busy_nxt;
      ans_v_r <= ans_v_nxt;
      wst_v_r <= wst_v_nxt;
    end
  end

  // Datapath: the answer's tag and kind at the handshake, its data at the response.
  always_ff @(posedge i_clk) begin
    if (ans_en) begin
      if (rmt_hs) begin
        ans_tag_r <= q_head.tag;
        ans_wr_r  <= q_head.req.write;
      end
      if (i_rmt_rsp_valid) begin
        ans_r <= i_rmt_rsp;
      end
    end
    if (wst_en) begin
      wst_tag_r  <= rx_tag;
      wst_addr_r <= i_rx_msg.pay[P_ADDR+:P_ADDR_W];
      wst_strb_r <= i_rx_msg.pay[P_STRB+:4];
    end
  end

  always_comb begin : c_ans_msg
    ans_msg = '0;
    ans_msg.ptype = ans_wr_r ? T_WR_ACK : T_RD_RSP;
    ans_msg.pay[P_TAG+:TAG_W] = ans_tag_r;
    ans_msg.pay[P_ERR] = ans_r.err;
    if (!ans_wr_r) ans_msg.pay[P_RDATA+:gys_reg_pkg::REG_DATA_W] = ans_r.rdata;
  end

  // ---------------------------------------------------------------------------------------
  // Transmit: the answer first (the far end's access never waits behind this end's)
  // ---------------------------------------------------------------------------------------
  assign tx_ans = ans_v_r;
  assign tx_req = !ans_v_r && ((rq_r == RQ_SEND) || (rq_r == RQ_SEND_D)) && !rq_fail;
  assign o_tx_valid = tx_ans || tx_req;
  assign o_tx_msg = tx_ans ? ans_msg : req_msg;
  assign o_evt_rmt_req = rmt_hs;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_win_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_win_valid |-> (rq_r == RQ_IDLE))
  else $error("gys_sb_rmt: window access while one is outstanding");

  a_rsp_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rmt_rsp_valid |-> busy_r && !ans_v_r)
  else $error("gys_sb_rmt: remote response without a request outstanding");

  a_q_level :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(q_level) <= REQ_DEPTH)
  else $error("gys_sb_rmt: request queue level out of range");

  a_rmt_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rmt_req_valid && !i_rmt_req_ready |=> o_rmt_req_valid && $stable(
      o_rmt_req
  ))
  else $error("gys_sb_rmt: remote request withdrawn");
`endif

endmodule
