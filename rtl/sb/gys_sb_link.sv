// gys_sb_link: sideband packet protocol: sequencing, acknowledge, retry window, resync.
//
// Function:   messages from the units (i_tx_*) enter a window of WIN packets (sequence numbers
//             modulo 8) and are sent in order, each with the cumulative acknowledge. One timer
//             (i_timeout) restarts on acknowledge progress and after each sequenced packet
//             sent; on expiry the oldest packet is resent (selective repeat). After
//             i_retry_limit resends without progress the sideband is down: window emptied,
//             resync. Resync (reset, enable, down, far-end request): SYNC every i_timeout
//             cycles until SYNC_ACK, then sequence 0 (o_up, o_run_start). A SYNC received
//             resets the receive side and is answered; its R bit asks for a resync here too.
//             An empty window for i_timeout cycles sends a KEEPALIVE; a lone acknowledge waits
//             i_timeout/16 cycles for a packet to carry it, then goes as ACK. Receive: a
//             CRC-good packet inside the window is kept in a reorder slot (one held or already
//             delivered is a duplicate); slots leave in sequence order on o_rx_*. The window
//             is [o_base, o_base + o_outstanding): a message accepted gets the number at its
//             end, and is acknowledged once o_base has moved past it.
// Latency:    a packet is chosen when the transmitter pulls; delivery one cycle after arrival.
// Handshakes: i_tx_valid/o_tx_ready (o_tx_ready depends only on state; a source may withdraw
//             an offer not yet taken); i_pull offers a slot, answered in the same cycle.
module gys_sb_link (
    // Clock and reset (core)
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // Control (SB_CTRL, SB_TIMEOUT) and injection
    input  logic                                      i_enable,
    input  logic             [                  23:0] i_timeout,
    input  logic             [                   7:0] i_retry_limit,
    input  logic                                      i_inj_crc,
    // Transmitter
    input  logic                                      i_pull,
    output logic                                      o_pkt_valid,
    output logic             [gys_sb_pkg::BODY_W-1:0] o_pkt_body,
    output logic                                      o_pkt_inj,
    input  logic                                      i_done,
    // Receiver
    input  logic                                      i_rx_pkt_valid,
    input  logic             [gys_sb_pkg::BODY_W-1:0] i_rx_pkt_body,
    // Sequenced messages to send
    input  logic                                      i_tx_valid,
    output logic                                      o_tx_ready,
    input  gys_sb_pkg::msg_t                          i_tx_msg,
    // Sequenced messages received, in order
    output logic                                      o_rx_valid,
    output gys_sb_pkg::msg_t                          o_rx_msg,
    // State
    output logic                                      o_up,
    output logic                                      o_run_start,
    output logic             [ gys_sb_pkg::WIN_W-1:0] o_outstanding,
    output gys_sb_pkg::seq_t                          o_base,
    // Events
    output logic                                      o_evt_tx_pkt,
    output logic                                      o_evt_retry,
    output logic                                      o_evt_timeout,
    output logic                                      o_evt_down,
    output logic                                      o_evt_dup,
    output logic                                      o_evt_inj_crc
);
  import gys_sb_pkg::*;

  localparam seq_t SEQ_WIN = seq_t'(WIN);
  localparam int unsigned SLOT_W = $clog2(WIN);

  typedef enum logic {
    ST_SYNC,
    ST_RUN
  } state_e;

  typedef enum logic [2:0] {
    PK_NONE,
    PK_SYNC,
    PK_SACK,
    PK_RESEND,
    PK_NEW,
    PK_ACK
  } pick_e;

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  state_e           state_r;
  state_e           state_nxt;
  logic             sync_r_r;  // R bit of the SYNCs of this episode
  logic             sync_r_nxt;
  logic             sync_pend_r;
  logic             sync_pend_nxt;
  logic             sync_sent_r;  // a SYNC went out in this episode
  logic             sync_sent_nxt;
  logic             sack_pend_r;
  logic             sack_pend_nxt;
  seq_t             base_r;  // oldest unacknowledged
  seq_t             base_nxt;
  seq_t             snd_r;  // next to send for the first time
  seq_t             snd_nxt;
  seq_t             next_r;  // next free
  seq_t             next_nxt;
  seq_t             count;  // in the window
  seq_t             sent;  // sent and not acknowledged
  msg_t   [WIN-1:0] win_r;
  logic             resend_r;
  logic             resend_nxt;
  logic   [   23:0] tmr_r;
  logic   [   23:0] tmr_nxt;
  logic   [   23:0] ka_r;  // cycles with an empty window
  logic   [   23:0] ka_nxt;
  logic   [    7:0] retry_r;  // resends without progress
  logic   [    7:0] retry_nxt;
  logic             inj_r;
  logic             inj_nxt;
  logic             ack_dirty_r;
  logic             ack_dirty_nxt;
  logic   [   23:0] ack_age_r;  // cycles an acknowledge has waited
  logic   [   23:0] ack_age_nxt;
  logic             ack_due;
  seq_t             exp_r;  // next sequence number expected
  seq_t             exp_nxt;
  msg_t   [WIN-1:0] rbuf_r;
  logic   [WIN-1:0] rbuf_v_r;
  logic   [WIN-1:0] rbuf_v_nxt;
  logic             cur_seq_r;  // the packet on the line is sequenced
  logic             cur_seq_nxt;
  // Pick
  pick_e            pick;
  logic             send;
  msg_t             pmsg;
  seq_t             pseq;
  logic             ka_due;
  logic             accept;
  msg_t             amsg;
  // Receive decode
  ptype_e           r_type;
  seq_t             r_seq;
  seq_t             r_ack;
  pay_t             r_pay;
  logic             r_sync;
  logic             r_sack;
  logic             r_seqd;  // a sequenced packet arrived, this receiver synchronized
  logic             rx_sync_r;  // a SYNC arrived since the reset or the last disable
  logic             rx_sync_nxt;
  seq_t             r_d;  // r_seq - exp
  logic             r_keep;
  logic             r_dup;
  seq_t             ack_d;
  logic             ack_ok;  // the acknowledge moves the window
  logic             expire;
  logic             down;
  logic             deliver;
  logic             go_run;
  logic             go_sync;
  logic             sync_reset;  // restart this end's transmit sequence
  logic             evt_tx_r;
  logic             evt_retry_r;
  logic             evt_timeout_r;
  logic             evt_down_r;
  logic             evt_dup_r;
  logic             evt_inj_r;
  logic             run_start_r;

  assign count = next_r - base_r;
  assign sent = snd_r - base_r;

  // ---------------------------------------------------------------------------------------
  // Receive decode and acknowledge
  // ---------------------------------------------------------------------------------------
  assign r_type = ptype_e'(i_rx_pkt_body[BODY_W-1-:TYPE_W]);
  assign r_seq = i_rx_pkt_body[BODY_W-1-TYPE_W-:SEQ_W];
  assign r_ack = i_rx_pkt_body[BODY_W-1-TYPE_W-SEQ_W-:SEQ_W];
  assign r_pay = i_rx_pkt_body[PAY_W-1:0];
  assign r_sync = i_rx_pkt_valid && (r_type == T_SYNC);
  assign r_sack = i_rx_pkt_valid && (r_type == T_SYNC_ACK);
  // Until the far end's SYNC, its numbering is unknown (this end, or the far end, has just
  // reset): sequenced packets are dropped unseen, so that nothing from before a reset is
  // delivered. They are not acknowledged; the far end resends them after its resync.
  assign r_seqd = i_rx_pkt_valid && is_seq(r_type) && rx_sync_r;
  assign r_d = r_seq - exp_r;
  assign r_keep = r_seqd && (r_d < SEQ_WIN) && !rbuf_v_r[r_seq[SLOT_W-1:0]];
  assign r_dup = r_seqd && !r_keep;
  // The acknowledge field is valid in every type but SYNC and SYNC_ACK.
  assign ack_d = r_ack - base_r;
  assign ack_ok = i_rx_pkt_valid && (state_r == ST_RUN) && (r_type == T_ACK || is_seq(
      r_type
  )) && (ack_d != '0) && (ack_d <= sent);
  assign deliver = !i_rx_pkt_valid && rbuf_v_r[exp_r[SLOT_W-1:0]];

  // ---------------------------------------------------------------------------------------
  // Timer, retry count and down
  // ---------------------------------------------------------------------------------------
  assign expire = (tmr_r >= i_timeout) &&
      (((state_r == ST_RUN) && (sent != '0) && !resend_r) ||
       ((state_r == ST_SYNC) && !sync_pend_r));
  assign down = expire && (state_r == ST_RUN) && (retry_r >= i_retry_limit) && !ack_ok;
  assign go_run = r_sack && (state_r == ST_SYNC) && sync_sent_r;
  assign sync_reset = r_sync && r_pay[P_SYNC_R] && (state_r == ST_RUN);
  assign go_sync = down || sync_reset;

  always_comb begin : c_timer
    tmr_nxt = (tmr_r == '1) ? tmr_r : tmr_r + 24'd1;
    if (ack_ok || (i_done && cur_seq_r) || expire || go_sync || go_run) begin
      tmr_nxt = '0;
    end else if (state_r == ST_RUN && (sent == '0 || resend_r)) begin
      tmr_nxt = '0;
    end else if (state_r == ST_SYNC && (sync_pend_r || i_done)) begin
      tmr_nxt = '0;
    end
  end

  always_comb begin : c_retry
    retry_nxt = retry_r;
    if (ack_ok || go_sync || go_run) begin
      retry_nxt = '0;
    end else if (expire && state_r == ST_RUN && retry_r != '1) begin
      retry_nxt = retry_r + 8'd1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Keepalive: an empty window for i_timeout cycles sends one
  // ---------------------------------------------------------------------------------------
  assign ka_due = (state_r == ST_RUN) && (count == '0) && (ka_r >= i_timeout);
  always_comb begin : c_ka
    ka_nxt = (ka_r == '1) ? ka_r : ka_r + 24'd1;
    if (state_r != ST_RUN || count != '0 || accept) begin
      ka_nxt = '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Window input
  // ---------------------------------------------------------------------------------------
  assign o_tx_ready = (state_r == ST_RUN) && (count < SEQ_WIN);
  assign accept = o_tx_ready && (i_tx_valid || ka_due) && !go_sync;
  always_comb begin : c_amsg
    amsg = i_tx_msg;
    if (!i_tx_valid) begin
      amsg.ptype = T_KEEPALIVE;
      amsg.pay   = '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Acknowledge only: held for i_timeout/16 cycles so that an answer (a remote response)
  // made meanwhile carries it; the hold is far below the far end's retransmit timer.
  // ---------------------------------------------------------------------------------------
  assign ack_due = ack_dirty_r && (ack_age_r >= {4'd0, i_timeout[23:4]});
  always_comb begin : c_ack_age
    ack_age_nxt = (ack_age_r == '1) ? ack_age_r : ack_age_r + 24'd1;
    if (!ack_dirty_r) ack_age_nxt = '0;
  end

  // ---------------------------------------------------------------------------------------
  // Transmit pick: SYNC_ACK, SYNC, resend, new, acknowledge only
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_pick
    pick = PK_NONE;
    if (sack_pend_r) begin
      pick = PK_SACK;
    end else if (state_r == ST_SYNC) begin
      if (sync_pend_r) pick = PK_SYNC;
    end else if (resend_r) begin
      pick = PK_RESEND;
    end else if (snd_r != next_r) begin
      pick = PK_NEW;
    end else if (ack_due) begin
      pick = PK_ACK;
    end
  end

  always_comb begin : c_pmsg
    pmsg = '0;
    pseq = '0;
    unique case (pick)
      PK_SYNC: begin
        pmsg.ptype = T_SYNC;
        pmsg.pay[P_SYNC_R] = sync_r_r;
      end
      PK_SACK: pmsg.ptype = T_SYNC_ACK;
      PK_RESEND: begin
        pmsg = win_r[base_r[SLOT_W-1:0]];
        pseq = base_r;
      end
      PK_NEW: begin
        pmsg = win_r[snd_r[SLOT_W-1:0]];
        pseq = snd_r;
      end
      PK_ACK:  pmsg.ptype = T_ACK;
      default: pmsg = '0;
    endcase
  end

  assign send = i_pull && (pick != PK_NONE);
  assign o_pkt_valid = i_pull && (pick != PK_NONE);
  assign o_pkt_body = {pmsg.ptype, pseq, exp_r, pmsg.pay};
  assign o_pkt_inj = inj_r;

  // ---------------------------------------------------------------------------------------
  // State, window pointers and flags
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_state
    state_nxt = state_r;
    sync_r_nxt = sync_r_r;
    sync_pend_nxt = sync_pend_r;
    sync_sent_nxt = sync_sent_r;
    base_nxt = ack_ok ? r_ack : base_r;
    snd_nxt = snd_r + seq_t'(send && pick == PK_NEW);
    next_nxt = next_r + seq_t'(accept);
    resend_nxt = resend_r;
    if (send && pick == PK_RESEND) resend_nxt = 1'b0;
    if (expire && state_r == ST_RUN && !down) resend_nxt = 1'b1;
    if (ack_ok) resend_nxt = 1'b0;
    if (send && pick == PK_SYNC) begin
      sync_pend_nxt = 1'b0;
      sync_sent_nxt = 1'b1;
    end
    if (expire && state_r == ST_SYNC) sync_pend_nxt = 1'b1;
    if (go_run) begin
      state_nxt = ST_RUN;
      base_nxt = '0;
      snd_nxt = '0;
      next_nxt = '0;
      resend_nxt = 1'b0;
    end
    if (go_sync) begin
      state_nxt = ST_SYNC;
      sync_r_nxt = 1'b0;
      sync_pend_nxt = 1'b1;
      sync_sent_nxt = 1'b0;
      base_nxt = '0;
      snd_nxt = '0;
      next_nxt = '0;
      resend_nxt = 1'b0;
    end
    if (!i_enable) begin
      // Disabled: held in resync; the far end must restart its sequence too.
      state_nxt = ST_SYNC;
      sync_r_nxt = 1'b1;
      sync_pend_nxt = 1'b1;
      sync_sent_nxt = 1'b0;
      base_nxt = '0;
      snd_nxt = '0;
      next_nxt = '0;
      resend_nxt = 1'b0;
    end
  end

  always_comb begin : c_flags
    sack_pend_nxt = sack_pend_r;
    if (send && pick == PK_SACK) sack_pend_nxt = 1'b0;
    if (r_sync) sack_pend_nxt = 1'b1;
    ack_dirty_nxt = ack_dirty_r;
    if (send && (pick == PK_RESEND || pick == PK_NEW || pick == PK_ACK)) ack_dirty_nxt = 1'b0;
    if (r_seqd) ack_dirty_nxt = 1'b1;
    if (r_sync) ack_dirty_nxt = 1'b0;
    inj_nxt = inj_r;
    if (send) inj_nxt = 1'b0;
    if (i_inj_crc) inj_nxt = 1'b1;
    cur_seq_nxt = cur_seq_r;
    if (send) cur_seq_nxt = (pick == PK_RESEND || pick == PK_NEW);
  end

  // ---------------------------------------------------------------------------------------
  // Receive: reorder slots and in-order delivery
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_rx
    exp_nxt = exp_r + seq_t'(deliver);
    rbuf_v_nxt = rbuf_v_r;
    if (deliver) rbuf_v_nxt[exp_r[SLOT_W-1:0]] = 1'b0;
    if (r_keep) rbuf_v_nxt[r_seq[SLOT_W-1:0]] = 1'b1;
    rx_sync_nxt = rx_sync_r || r_sync;
    if (r_sync) begin
      exp_nxt = '0;
      rbuf_v_nxt = '0;
    end
    if (!i_enable) begin
      rx_sync_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= ST_SYNC;
      sync_r_r      <= 1'b1;
      sync_pend_r   <= 1'b1;
      sync_sent_r   <= 1'b0;
      sack_pend_r   <= 1'b0;
      base_r        <= '0;
      snd_r         <= '0;
      next_r        <= '0;
      resend_r      <= 1'b0;
      tmr_r         <= '0;
      ka_r          <= '0;
      retry_r       <= '0;
      inj_r         <= 1'b0;
      ack_dirty_r   <= 1'b0;
      ack_age_r     <= '0;
      exp_r         <= '0;
      rbuf_v_r      <= '0;
      rx_sync_r     <= 1'b0;
      cur_seq_r     <= 1'b0;
      evt_tx_r      <= 1'b0;
      evt_retry_r   <= 1'b0;
      evt_timeout_r <= 1'b0;
      evt_down_r    <= 1'b0;
      evt_dup_r     <= 1'b0;
      evt_inj_r     <= 1'b0;
      run_start_r   <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      sync_r_r      <= sync_r_nxt;
      sync_pend_r   <= sync_pend_nxt;
      sync_sent_r   <= sync_sent_nxt;
      sack_pend_r   <= sack_pend_nxt;
      base_r        <= base_nxt;
      snd_r         <= snd_nxt;
      next_r        <= next_nxt;
      resend_r      <= resend_nxt;
      tmr_r         <= tmr_nxt;
      ka_r          <= ka_nxt;
      retry_r       <= retry_nxt;
      inj_r         <= inj_nxt;
      ack_dirty_r   <= ack_dirty_nxt;
      ack_age_r     <= ack_age_nxt;
      exp_r         <= exp_nxt;
      rbuf_v_r      <= rbuf_v_nxt;
      rx_sync_r     <= rx_sync_nxt;
      cur_seq_r     <= cur_seq_nxt;
      evt_tx_r      <= send;
      evt_retry_r   <= send && (pick == PK_RESEND);
      evt_timeout_r <= expire && (state_r == ST_RUN);
      evt_down_r    <= down;
      evt_dup_r     <= r_dup;
      evt_inj_r     <= send && inj_r;
      run_start_r   <= go_run;
    end
  end

  // Datapath: window and reorder slots, written when a message enters or arrives.
  always_ff @(posedge i_clk) begin
    if (accept) begin
      win_r[next_r[SLOT_W-1:0]] <= amsg;
    end
    if (r_keep) begin
      rbuf_r[r_seq[SLOT_W-1:0]] <= msg_t'({r_type, r_pay});
    end
  end

  assign o_rx_valid = deliver;
  assign o_rx_msg = rbuf_r[exp_r[SLOT_W-1:0]];
  assign o_up = (state_r == ST_RUN);
  assign o_run_start = run_start_r;
  assign o_outstanding = WIN_W'(count);
  assign o_base = base_r;
  assign o_evt_tx_pkt = evt_tx_r;
  assign o_evt_retry = evt_retry_r;
  assign o_evt_timeout = evt_timeout_r;
  assign o_evt_down = evt_down_r;
  assign o_evt_dup = evt_dup_r;
  assign o_evt_inj_crc = evt_inj_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count <= SEQ_WIN) && (sent <= count))
  else $error("gys_sb_link: window pointers out of order");

  a_tx_sequenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tx_valid && o_tx_ready |-> is_seq(
      i_tx_msg.ptype
  ))
  else $error("gys_sb_link: unsequenced message type given to the window");

  a_pkt_on_pull :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pkt_valid |-> i_pull)
  else $error("gys_sb_link: packet offered outside a pull");

  a_run_sequenced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_SYNC) |-> (count == '0))
  else $error("gys_sb_link: window not empty during resync");

  a_ready_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tx_ready |-> (count < SEQ_WIN))
  else $error("gys_sb_link: window input ready with the window full");

  // Reference window from the ports (the keepalive decision excepted): base moves on an
  // acknowledge of 1 to the number sent ahead of it, send on a first sending, next on an entry;
  // emptied while the link is not up. The next message entered while none is tracked becomes
  // the tracked one, until it is acknowledged.
  seq_t   chk_base_r;
  seq_t   chk_snd_r;
  seq_t   chk_next_r;
  seq_t   chk_count;
  seq_t   chk_sent;
  logic   chk_ack;
  ptype_e chk_ptype;
  seq_t   chk_pseq;
  logic   chk_seqd;
  logic   chk_new;
  logic   chk_trk_r;
  seq_t   chk_trk_seq_r;
  msg_t   chk_trk_msg_r;
  logic   chk_trk_live;

  assign chk_count = chk_next_r - chk_base_r;
  assign chk_sent = chk_snd_r - chk_base_r;
  assign chk_ack = i_rx_pkt_valid && ((r_type == T_ACK) || is_seq(
      r_type
  )) && ((r_ack - chk_base_r) != '0) && ((r_ack - chk_base_r) <= chk_sent);
  assign chk_ptype = ptype_e'(o_pkt_body[BODY_W-1-:TYPE_W]);
  assign chk_pseq = o_pkt_body[BODY_W-1-TYPE_W-:SEQ_W];
  assign chk_seqd = o_pkt_valid && is_seq(chk_ptype);
  assign chk_new = chk_seqd && (chk_pseq == chk_snd_r) &&
      !((chk_pseq == chk_base_r) && (chk_sent != '0));
  assign chk_trk_live = chk_trk_r && ((chk_trk_seq_r - chk_base_r) < chk_count);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !o_up) begin
      chk_base_r <= '0;
      chk_snd_r  <= '0;
      chk_next_r <= '0;
      chk_trk_r  <= 1'b0;
    end else begin
      if (chk_ack) chk_base_r <= r_ack;
      if (chk_new) chk_snd_r <= chk_snd_r + seq_t'(1);
      if (o_tx_ready && (i_tx_valid || ka_due)) chk_next_r <= chk_next_r + seq_t'(1);
      if (!chk_trk_live && o_tx_ready && (i_tx_valid || ka_due)) begin
        chk_trk_r     <= 1'b1;
        chk_trk_seq_r <= chk_next_r;
        chk_trk_msg_r <= amsg;
      end else if (!chk_trk_live) begin
        chk_trk_r <= 1'b0;
      end
    end
  end

  a_ref_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_up |-> (o_outstanding == WIN_W'(chk_count)) && (chk_count <= SEQ_WIN))
  else $error("gys_sb_link: outstanding packets differ from the reference window");

  // An acknowledged packet (below base) is never sent again.
  a_send_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chk_seqd |-> o_up && ((chk_pseq == chk_base_r) || (chk_pseq == chk_snd_r)) &&
      ((chk_pseq - chk_base_r) < chk_count))
  else $error("gys_sb_link: sequenced packet sent outside the window");

  a_send_tracked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      chk_seqd && o_up && chk_trk_live && (chk_pseq == chk_trk_seq_r) |->
      (chk_ptype == chk_trk_msg_r.ptype) && (o_pkt_body[PAY_W-1:0] == chk_trk_msg_r.pay))
  else $error("gys_sb_link: packet sent with a changed message");
`endif

endmodule
