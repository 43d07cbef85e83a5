// fv_sb_link: formal harness of gys_sb_link, the transmit window (SymbiYosys, sb_link.sby).
//
// A reference window from the unit page: base (oldest unacknowledged), send (next to send for
// the first time) and next (next free), modulo 8, emptied whenever the link is not up (resync
// or disabled). A message enters on o_tx_ready with i_tx_valid, or as the unit's own
// KEEPALIVE (the one internal event the harness takes from the block: its keepalive timer);
// a packet sent for the first time carries the send number; an acknowledge received while up
// (an ACK or sequenced packet whose cumulative field is 1 to the number sent ahead of base)
// moves base to it.
// Properties: never more than WIN packets outstanding, and o_outstanding equals the reference
// count; o_tx_ready never with a full window; every sequenced packet sent is the oldest one
// (a resend) or the next new one, inside the window, so an acknowledged packet is never sent
// again; a tracked message, chosen by the solver, is sent with its type and payload unchanged
// whenever its number goes out, until it is acknowledged.
// Assumptions (interface rules): the reset is asserted in the first cycle; a message offered
// on i_tx_* is of a sequenced type. The far end's packets, the transmitter's pulls and
// completions, the controls and the timeout values are free.
module fv_sb_link (
    // Clock and reset
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    // Free inputs of the link layer
    input logic                                      i_enable,
    input logic             [                  23:0] i_timeout,
    input logic             [                   7:0] i_retry_limit,
    input logic                                      i_inj_crc,
    input logic                                      i_pull,
    input logic                                      i_done,
    input logic                                      i_rx_pkt_valid,
    input logic             [gys_sb_pkg::BODY_W-1:0] i_rx_pkt_body,
    input logic                                      i_tx_valid,
    input gys_sb_pkg::msg_t                          i_tx_msg,
    // Choice of the tracked message
    input logic                                      i_track
);

  import gys_sb_pkg::*;

  localparam int unsigned SLOT_W = $clog2(WIN);

  logic                pkt_valid;
  logic   [BODY_W-1:0] pkt_body;
  logic                tx_ready;
  logic                up;
  logic   [ WIN_W-1:0] outstanding;
  logic                init_r = 1'b1;  // first cycle of the proof (formal initial value)
  seq_t                base_r;
  seq_t                snd_r;
  seq_t                next_r;
  seq_t                count;
  seq_t                sent;
  logic                accept;
  msg_t                amsg;
  ptype_e              r_type;
  seq_t                r_ack;
  seq_t                ack_d;
  logic                ack;
  ptype_e              p_type;
  seq_t                p_seq;
  pay_t                p_pay;
  logic                p_seqd;  // a sequenced packet is sent
  logic                p_new;
  logic                trk_r;  // the tracked message is in the window
  seq_t                trk_seq_r;
  msg_t                trk_msg_r;  // datapath register, written at the tracked accept
  logic                trk_live;

  gys_sb_link u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (i_enable),
      .i_timeout     (i_timeout),
      .i_retry_limit (i_retry_limit),
      .i_inj_crc     (i_inj_crc),
      .i_pull        (i_pull),
      .o_pkt_valid   (pkt_valid),
      .o_pkt_body    (pkt_body),
      .o_pkt_inj     (),
      .i_done        (i_done),
      .i_rx_pkt_valid(i_rx_pkt_valid),
      .i_rx_pkt_body (i_rx_pkt_body),
      .i_tx_valid    (i_tx_valid),
      .o_tx_ready    (tx_ready),
      .i_tx_msg      (i_tx_msg),
      .o_rx_valid    (),
      .o_rx_msg      (),
      .o_up          (up),
      .o_run_start   (),
      .o_outstanding (outstanding),
      .o_evt_tx_pkt  (),
      .o_evt_retry   (),
      .o_evt_timeout (),
      .o_evt_down    (),
      .o_evt_dup     (),
      .o_evt_inj_crc ()
  );

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  // ---------------------------------------------------------------------------------------
  // Reference window
  // ---------------------------------------------------------------------------------------
  assign count  = next_r - base_r;
  assign sent   = snd_r - base_r;
  assign accept = tx_ready && (i_tx_valid || u_dut.ka_due);
  always_comb begin : c_amsg
    amsg = i_tx_msg;
    if (!i_tx_valid) begin
      amsg.ptype = T_KEEPALIVE;
      amsg.pay   = '0;
    end
  end

  assign r_type = ptype_e'(i_rx_pkt_body[BODY_W-1-:TYPE_W]);
  assign r_ack = i_rx_pkt_body[BODY_W-1-TYPE_W-SEQ_W-:SEQ_W];
  assign ack_d = r_ack - base_r;
  assign ack = i_rx_pkt_valid && ((r_type == T_ACK) || is_seq(
      r_type
  )) && (ack_d != '0) && (ack_d <= sent);

  assign p_type = ptype_e'(pkt_body[BODY_W-1-:TYPE_W]);
  assign p_seq = pkt_body[BODY_W-1-TYPE_W-:SEQ_W];
  assign p_pay = pkt_body[PAY_W-1:0];
  assign p_seqd = pkt_valid && is_seq(p_type);
  assign p_new = p_seqd && (p_seq == snd_r) && !((p_seq == base_r) && (sent != '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !up) begin
      base_r <= '0;
      snd_r  <= '0;
      next_r <= '0;
    end else begin
      if (ack) base_r <= r_ack;
      if (p_new) snd_r <= snd_r + seq_t'(1);
      if (accept) next_r <= next_r + seq_t'(1);
    end
  end

  // Tracked message: live from its accept until base passes it or the link goes down.
  assign trk_live = trk_r && (seq_t'(trk_seq_r - base_r) < count);
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !up) begin
      trk_r     <= 1'b0;
      trk_seq_r <= '0;
    end else if (!trk_live && accept && i_track) begin
      trk_r     <= 1'b1;
      trk_seq_r <= next_r;
    end else if (!trk_live) begin
      trk_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!trk_live && accept && i_track) begin
      trk_msg_r <= amsg;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assumptions
  // ---------------------------------------------------------------------------------------
  m_reset_first :
  assume property (@(posedge i_clk) !init_r || !i_rst_n);

  m_tx_sequenced :
  assume property (@(posedge i_clk) !i_tx_valid || is_seq(i_tx_msg.ptype));

  // ---------------------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------------------
  a_window_max :
  assert property (@(posedge i_clk) !i_rst_n || (outstanding <= WIN_W'(WIN)));

  a_outstanding :
  assert property (@(posedge i_clk) !i_rst_n || (outstanding == (up ? WIN_W'(count) : '0)));

  a_ready_room :
  assert property (@(posedge i_clk) !i_rst_n || !tx_ready || (outstanding < WIN_W'(WIN)));

  // A sequenced packet is the oldest one or the next new one, inside the window: an
  // acknowledged packet (below base) is never sent again.
  a_send_in_window :
  assert property (@(posedge i_clk) !i_rst_n || !p_seqd ||
                   (up && ((p_seq == base_r) || (p_seq == snd_r)) &&
                    (seq_t'(p_seq - base_r) < count)));

  a_send_tracked :
  assert property (@(posedge i_clk) !i_rst_n || !p_seqd || !up || !trk_live ||
                   (p_seq != trk_seq_r) ||
                   ((p_type == trk_msg_r.ptype) && (p_pay == trk_msg_r.pay)));

  // Invariants over the internal state, for the induction step (proved as well): the unit's
  // pointers are those of the reference window; the resend flag only with a packet sent;
  // the tracked message is in its window slot.
  a_h_pointers :
  assert property (@(posedge i_clk) !i_rst_n || !up || ((u_dut.base_r == base_r) &&
                   (u_dut.snd_r == snd_r) && (u_dut.next_r == next_r)));

  a_h_sync :
  assert property (@(posedge i_clk) !i_rst_n || up || ((u_dut.base_r == '0) &&
                   (u_dut.snd_r == '0) && (u_dut.next_r == '0) && !u_dut.resend_r));

  a_h_order :
  assert property (@(posedge i_clk) !i_rst_n || !up || ((count <= seq_t'(WIN)) && (sent <= count)));

  a_h_resend :
  assert property (@(posedge i_clk) !i_rst_n || !u_dut.resend_r || (sent != '0));

  a_h_slot :
  assert property (@(posedge i_clk) !i_rst_n || !up || !trk_live ||
                   (u_dut.win_r[trk_seq_r[SLOT_W-1:0]] == trk_msg_r));

  // Every slot inside the window holds a sequenced message.
  for (genvar k = 0; k < WIN; k++) begin : g_slot
    a_h_slot_seq :
    assert property (@(posedge i_clk) !i_rst_n || !up ||
                     (seq_t'(SLOT_W'(k - base_r[SLOT_W-1:0])) >= count) ||
                     is_seq(
        u_dut.win_r[k].ptype
    ));
  end

  // ---------------------------------------------------------------------------------------
  // Covers
  // ---------------------------------------------------------------------------------------
  c_window_full :
  cover property (@(posedge i_clk) i_rst_n && (outstanding == WIN_W'(WIN)) && i_tx_valid);

  c_ack_several :
  cover property (@(posedge i_clk) i_rst_n && ack && (ack_d >= seq_t'(3)));

  c_resend_tracked :
  cover property (@(posedge i_clk) i_rst_n && p_seqd && !p_new && trk_live &&
                  (p_seq == trk_seq_r) && (trk_msg_r.ptype != T_KEEPALIVE));

  c_keepalive :
  cover property (@(posedge i_clk) i_rst_n && p_seqd && (p_type == T_KEEPALIVE));

  c_wrap :
  cover property (@(posedge i_clk) i_rst_n && ack && (r_ack < base_r));

endmodule
