// gys_replay: transmit link layer: SEQ, replay buffer, go-back-N, framer, link-init handshake.
//
// Function:   new flit bodies get a SEQ and their body CRC in gys_replay_prep; at every flit
//             boundary the framer here picks, in order, CK_RESYNC (first after a retrain), a
//             NACK, a replayed flit (go-back-N from the oldest unacknowledged), a new data flit,
//             CK_INIT (handshake), a standalone ACK or credit flit, or nothing (gys_mlane then
//             sends the null idle flit); gys_replay_tx sends it with ACK, CREDIT and CRC written
//             at send time. ACKs from the far end release entries as forward moves within the
//             outstanding window; NACK and replay-timer expiry start go-back-N; replays without
//             ACK progress are counted up to replay_limit, which requests a retrain. Link-init
//             handshake with EPOCH (this end's link resets, kept through them) and ECHO.
// Latency:    i_nack_req, i_rx_nack (with its ACK) and a timer expiry act in the cycle they
//             arrive when it is a framer boundary (else at the next one); the chosen flit's
//             first row is at o_row_* 2 cycles later. Body row in to the stage head: 4 cycles.
//             Events are registered: one cycle after their cause; the flit events one cycle
//             after the flit's last row is taken (a flit that a flush discards is not counted).
// Handshakes: body and row ports valid/ready (AXI rules); o_row_valid stays high through a flit
//             once its first row is taken. Inputs from gys_rx_check are single-cycle pulses.
//             o_credit_flit_sent pulses for every non-null control flit started (each carries
//             every credit count); o_credit_sent_cum holds its counts from that pulse on.
module gys_replay #(
    parameter int unsigned ROW_W = 512,
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned REPLAY_DEPTH = 64,
    parameter logic [7:0] CFG_ID = 8'h77
) (
    // Clock and resets: the link reset, and the block reset of the lane domain (EPOCH and its
    // edge flag only)
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic                                               i_blk_rst_n,
    // Tuning values
    input  gys_pkg::replay_cfg_t                               i_cfg,
    // New flit bodies from the core-to-lane FIFO
    input  logic                                               i_body_valid,
    output logic                                               o_body_ready,
    input  logic                  [                 ROW_W-1:0] i_body_data,
    input  logic                                               i_body_last,
    // From this end's receive check
    input  logic                                               i_rx_ack_valid,
    input  gys_pkg::seq_t                                      i_rx_ack,
    input  logic                                               i_rx_nack,
    input  logic                                               i_rx_init_valid,
    input  gys_pkg::init_fields_t                              i_rx_init,
    input  logic                                               i_rx_other_valid,
    input  gys_pkg::seq_t                                      i_local_ack,
    input  logic                                               i_local_acc,
    input  logic                                               i_nack_req,
    // This end's receiver credit counts (snapshot from the core) and credit-flit request
    input  gys_pkg::credit_t      [               NUM_VCS-1:0] i_credit_cum,
    input  logic                                               i_credit_flit_req,
    output logic                                               o_credit_flit_sent,
    output gys_pkg::credit_t      [               NUM_VCS-1:0] o_credit_sent_cum,
    // Link control (gys_train)
    input  logic                                               i_lanes_up,
    input  logic                                               i_retrain,
    output logic                                               o_retrain_req,
    output logic                                               o_init_done,
    output logic                                               o_far_reset,
    // Error injection (single-cycle pulses, one-shot each)
    input  logic                                               i_inj_crc,
    input  logic                                               i_inj_seq,
    input  logic                                               i_inj_ack_drop,
    input  logic                                               i_inj_nack_drop,
    // Rows to gys_mlane
    output logic                                               o_row_valid,
    input  logic                                               i_row_ready,
    output logic                  [                 ROW_W-1:0] o_row_data,
    output logic                                               o_row_first,
    // Status and events
    output logic                  [$clog2(REPLAY_DEPTH+1)-1:0] o_outstanding,
    output logic                                               o_rtt_valid,
    output logic                  [                      15:0] o_rtt,
    output logic                                               o_evt_tx_data,
    output logic                                               o_evt_tx_ctrl,
    output logic                                               o_evt_replay,
    output logic                                               o_evt_replay_flit,
    output logic                                               o_evt_timer_expiry,
    output logic                                               o_evt_nack_sent,
    output logic                                               o_evt_nack_rcvd,
    output logic                                               o_evt_ack_sent,
    output logic                                               o_evt_inj_crc,
    output logic                                               o_evt_inj_seq,
    output logic                                               o_evt_inj_ack_drop,
    output logic                                               o_evt_inj_nack_drop
);

  import gys_pkg::*;

  localparam int unsigned NUM_LANES = ROW_W / BLOCK_W;
  localparam int unsigned ENTRY_W = $clog2(REPLAY_DEPTH);
  localparam int unsigned OUT_W = $clog2(REPLAY_DEPTH + 1);
  localparam int unsigned PATCH_W = CTL_INIT_LSB + SLOT_W;  // header, slot 0 and slot 1

  typedef logic [OUT_W-1:0] out_cnt_t;
  typedef logic [PATCH_W-1:0] patch_t;
  typedef logic [7:0] epoch_t;

  // What a flit started counts as once it is on the lanes (gys_replay_tx tag bits), and the
  // SEQ of a data flit.
  localparam int unsigned TAG_DATA = 0;  // data flit, new or replayed
  localparam int unsigned TAG_GBN = 1;  // first flit of a go-back-N replay
  localparam int unsigned TAG_CTRL = 2;  // non-null control flit
  localparam int unsigned TAG_NACK = 3;  // CK_NACK
  localparam int unsigned TAG_ACK = 4;  // CK_ACK
  localparam int unsigned TAG_INJ_CRC = 5;  // data flit with the injected CRC error
  localparam int unsigned TAG_INJ_SEQ = 6;  // new flit with the injected SEQ error
  localparam int unsigned TAG_SEQ = 7;  // SEQ_W bits from here: the data flit's SEQ
  localparam int unsigned TAG_W = TAG_SEQ + SEQ_W;
  typedef logic [TAG_W-1:0] tag_t;

  // Error-injection one-shots (gys_replay_inj bit order).
  localparam int unsigned INJ_CRC = 0;
  localparam int unsigned INJ_SEQ = 1;
  localparam int unsigned INJ_ACK = 2;
  localparam int unsigned INJ_NACK = 3;
  localparam int unsigned INJ_NUM = 4;

  localparam out_cnt_t OUT_FULL = out_cnt_t'(REPLAY_DEPTH);

  // Framer choice at a flit boundary, in priority order.
  typedef enum logic [2:0] {
    SEL_NONE   = 3'd0,
    SEL_RESYNC = 3'd1,
    SEL_NACK   = 3'd2,
    SEL_REPLAY = 3'd3,
    SEL_NEW    = 3'd4,
    SEL_INIT   = 3'd5,
    SEL_ACKCR  = 3'd6
  } sel_e;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!gys_cfg_pkg::params_ok(
          NUM_LANES, NUM_VCS, ROW_W, REPLAY_DEPTH, 1024, 16, 1, 4
      ) || (ROW_W < 128)) begin : g_bad_param
    $error("gys_replay: illegal ROW_W, NUM_VCS or REPLAY_DEPTH");
  end
  if (!(REPLAY_DEPTH <= (1 << (SEQ_W - 1)))) begin : g_bad_window
    $error("gys_replay: REPLAY_DEPTH exceeds half the SEQ space");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic stop;  // lanes down or retraining: no new flit starts
  logic drop;  // lanes down: discard the flit in progress
  logic resume;  // retrain over
  logic retrain_r;
  logic init_done;

  // Window
  seq_t ack_r;  // A: last acknowledged SEQ
  seq_t ack_nxt;
  seq_t sent_r;  // SEQ of the next new flit to send
  seq_t sent_nxt;
  out_cnt_t out_cnt_r;  // flits sent and not acknowledged
  out_cnt_t out_cnt_nxt;
  logic ack_fwd;  // received ACK is a forward move
  out_cnt_t ack_delta;
  logic unused_rx_init;
  logic unused_inj_evt;

  // Go-back-N
  logic replay_req_r;  // go-back-N wanted at the next boundary
  logic replay_req_nxt;
  logic replay_nocnt_r;  // the pending request resumes after a retrain
  logic replay_nocnt_nxt;
  logic replay_active_r;  // replay in progress
  logic replay_active_nxt;
  seq_t replay_ptr_r;  // next SEQ to replay
  seq_t replay_ptr_nxt;
  logic gbn_start;  // a go-back-N starts
  logic gbn_count;  // a go-back-N caused by a NACK or the timer starts: counted
  logic rtmr_expire;  // replay timer expiry

  // Control-flit requests
  logic nack_pend_r;
  logic nack_pend_nxt;
  logic resync_pend_r;
  logic resync_pend_nxt;
  logic ack_due;  // a standalone ACK flit is due
  logic cred_due;  // a standalone credit flit is due
  logic cred_ans;  // a control flit started while a credit flit is requested

  // Link-init handshake
  epoch_t epoch_r;  // EPOCH: link resets since the block reset (block reset only)
  logic link_run_r;  // the link reset was released in the previous cycle (block reset only)
  logic echo_valid_r;  // a CK_INIT received since the link reset or the lanes left data mode
  epoch_t echo_r;  // EPOCH of the last such CK_INIT
  epoch_t far_epoch_r;  // the far end's EPOCH recorded at initialization
  logic seen_r;  // a current CK_INIT received since the link reset
  logic rcvd_seen1_r;  // a current CK_INIT with SEEN = 1 received
  logic sent_seen1_r;  // a CK_INIT with SEEN = 1 sent
  logic other_rcvd_r;  // since initialized, a CRC-good non-null flit not CK_INIT or CK_RESYNC
  logic rx_current;  // the CK_INIT received belongs to this end's present link
  logic rx_seen1;  // a current CK_INIT with SEEN = 1 received now
  logic rx_far_reset;  // a CK_INIT received now tells of a link reset of the far end

  // Framer decision
  logic tx_boundary;
  sel_e sel;
  logic replay_cont;
  logic replay_go;
  logic replay_want;  // go-back-N wanted now
  logic replay_free;  // the wanted replay is not counted
  logic nack_now;
  logic rx_nack_now;
  seq_t ack_base;
  out_cnt_t out_ack;
  logic ptr_in_win;
  seq_t replay_seq;
  seq_t start_seq;
  ckind_e start_kind;
  patch_t start_patch;
  logic start_new;
  logic start_replay;
  logic start_ctrl;
  logic cred_sent;  // a non-null control flit started: report its credit counts
  logic ack_drop;  // a standalone ACK flit suppressed by injection
  logic nack_drop;  // a NACK flit suppressed by injection
  logic [INJ_NUM-1:0] inj_req;
  logic [INJ_NUM-1:0] inj_act;
  logic [INJ_NUM-1:0] inj_armed;
  logic [INJ_NUM-1:0] inj_evt;
  logic inj_seq_now;  // the new flit started now carries SEQ + 1 (injection)

  // Prep and stage
  logic prep_enable;
  logic stage_avail;
  logic stage_pop;
  logic stage_pop_first;
  logic [ROW_W-1:0] stage_data;
  seq_t prep_seq;

  // Flits on the lanes (gys_replay_tx)
  tag_t start_tag;
  logic tx_sent;
  tag_t tx_sent_tag;
  seq_t sent_seq;  // SEQ of the data flit on the lanes now
  logic sent_data;  // a data flit reached the lanes
  logic sent_resend;  // ... and the lanes carried its SEQ before
  seq_t lanes_next_r;  // SEQ after the last one the lanes carried (first sendings in order)

  // Events
  logic evt_inj_crc_r;
  logic evt_inj_seq_r;
  logic evt_tx_data_r;
  logic evt_tx_ctrl_r;
  logic evt_replay_r;
  logic evt_replay_flit_r;
  logic evt_timer_r;
  logic evt_nack_sent_r;
  logic evt_nack_rcvd_r;
  logic evt_ack_sent_r;
  logic far_reset_r;

  // ---------------------------------------------------------------------------------------
  // Link state
  // ---------------------------------------------------------------------------------------
  assign stop           = i_retrain || !i_lanes_up;
  assign drop           = !i_lanes_up;
  assign resume         = retrain_r && !i_retrain;
  assign init_done      = rcvd_seen1_r && sent_seen1_r;
  // CFG_ID of received CK_INIT flits is not used here (gys_rx_check checks it).
  assign unused_rx_init = ^{i_rx_init.rsvd, i_rx_init.cfg_id};

  // ---------------------------------------------------------------------------------------
  // ACK from the far end: forward move within the flits outstanding
  // ---------------------------------------------------------------------------------------
  assign ack_delta      = out_cnt_t'(i_rx_ack - ack_r);
  assign ack_fwd        = i_rx_ack_valid && seq_fwd(ack_r, i_rx_ack, seq_t'(out_cnt_r));

  // A and the outstanding count after this cycle's ACK: a NACK replays from the ACK it carries
  // in the same cycle, without waiting for the registers.
  assign ack_base       = ack_fwd ? i_rx_ack : ack_r;
  assign out_ack        = ack_fwd ? (out_cnt_r - ack_delta) : out_cnt_r;

  always_comb begin : c_window
    ack_nxt     = ack_base;
    sent_nxt    = sent_r;
    out_cnt_nxt = out_ack;
    if (start_new) begin
      sent_nxt    = sent_r + seq_t'(1);
      out_cnt_nxt = out_ack + out_cnt_t'(1);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Framer decision, at a boundary of gys_replay_tx (which is low while stopped). A NACK
  // request from the receive check and a NACK received are used in the cycle they arrive.
  // ---------------------------------------------------------------------------------------
  assign nack_now = nack_pend_r || i_nack_req;
  assign rx_nack_now = i_rx_nack && i_rx_ack_valid;
  assign replay_want = replay_req_r || rx_nack_now || rtmr_expire;
  assign replay_free = replay_nocnt_r && !rx_nack_now && !rtmr_expire;
  assign ptr_in_win = ((replay_ptr_r - ack_base - seq_t'(1)) < seq_t'(out_ack));
  assign replay_go = replay_want && (out_ack != '0);
  assign replay_cont = replay_active_r && (replay_ptr_r != sent_r) && (out_ack != '0);
  // A replay pointer behind the window (ACKs arrived meanwhile) goes on from the oldest.
  assign replay_seq = (replay_go || !ptr_in_win) ? (ack_base + seq_t'(1)) : replay_ptr_r;

  always_comb begin : c_sel
    sel = SEL_NONE;
    if (tx_boundary) begin
      if (resync_pend_r) begin
        sel = SEL_RESYNC;
      end else if (nack_now) begin
        sel = SEL_NACK;
      end else if (replay_go || replay_cont) begin
        sel = SEL_REPLAY;
      end else if (stage_avail && init_done) begin
        sel = SEL_NEW;
      end else if (!other_rcvd_r) begin
        sel = SEL_INIT;
      end else if (ack_due || cred_due) begin
        sel = SEL_ACKCR;
      end
    end
  end

  // Injection: the next standalone ACK flit, or the next NACK flit, is not started; the
  // framer state moves on as if it had been sent (ACK coalescing restarts, the NACK is no
  // longer pending), so the boundary stays empty and the far end's timer has to recover.
  assign ack_drop = inj_armed[INJ_ACK] && (sel == SEL_ACKCR) && ack_due;
  assign nack_drop = inj_armed[INJ_NACK] && (sel == SEL_NACK);

  assign start_new = (sel == SEL_NEW);
  assign start_replay = (sel == SEL_REPLAY);
  assign start_ctrl   = (sel == SEL_RESYNC) || ((sel == SEL_NACK) && !nack_drop) ||
      (sel == SEL_INIT) || ((sel == SEL_ACKCR) && !ack_drop);
  // Every non-null control flit carries all counts: each is reported, so that the credit unit
  // counts unreturned credit from it, and any of them answers a credit request. Only one
  // started while the request is seen restarts the credit-flit spacing; the spacing holds
  // standalone credit flits only (cred_due), never ACK, NACK, CK_INIT or CK_RESYNC flits.
  assign cred_sent = start_ctrl;
  assign cred_ans = start_ctrl && i_credit_flit_req;
  assign start_seq = start_replay ? replay_seq : sent_r;

  always_comb begin : c_kind
    case (sel)
      SEL_RESYNC: start_kind = CK_RESYNC;
      SEL_NACK:   start_kind = CK_NACK;
      SEL_INIT:   start_kind = CK_INIT;
      SEL_ACKCR:  start_kind = ack_due ? CK_ACK : CK_CREDIT;
      default:    start_kind = CK_NULL;
    endcase
  end

  // Send-time bits: ACK and CREDIT for data flits, the whole content for control flits.
  assign inj_seq_now = start_new && inj_armed[INJ_SEQ];

  gys_replay_patch #(
      .NUM_VCS(NUM_VCS),
      .CFG_ID (CFG_ID),
      .PATCH_W(PATCH_W)
  ) u_patch (
      .i_ctrl      (start_ctrl),
      .i_init      (sel == SEL_INIT),
      .i_kind      (start_kind),
      .i_seq       (start_seq),
      .i_inj_seq   (inj_seq_now),
      .i_local_ack (i_local_ack),
      .i_credit_cum(i_credit_cum),
      .i_seen      (seen_r),
      .i_epoch     (epoch_r),
      .i_echo_valid(echo_valid_r),
      .i_echo      (echo_r),
      .o_patch     (start_patch)
  );

  // Eligible items of the injections: any data flit started (CRC), a new flit (SEQ), a
  // standalone ACK flit, a NACK flit.
  assign inj_req = {i_inj_nack_drop, i_inj_ack_drop, i_inj_seq, i_inj_crc};
  assign inj_act = {nack_drop, ack_drop, start_new, start_new || start_replay};

  gys_replay_inj #(
      .NUM(INJ_NUM)
  ) u_inj (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_inj  (inj_req),
      .i_act  (inj_act),
      .o_armed(inj_armed),
      .o_evt  (inj_evt)
  );

  // ---------------------------------------------------------------------------------------
  // Go-back-N state, replay count, retrain request
  // ---------------------------------------------------------------------------------------
  // A go-back-N start; one caused by a NACK or the timer is counted (gys_replay_timer).
  assign gbn_start = start_replay && replay_go;
  assign gbn_count = gbn_start && !replay_free;

  always_comb begin : c_replay
    replay_req_nxt    = replay_want;
    replay_nocnt_nxt  = replay_free;
    replay_active_nxt = replay_active_r;
    replay_ptr_nxt    = replay_ptr_r;
    if (start_replay) begin
      replay_ptr_nxt    = replay_seq + seq_t'(1);
      replay_active_nxt = (replay_seq + seq_t'(1)) != sent_r;
      if (replay_go) begin
        replay_req_nxt   = 1'b0;
        replay_nocnt_nxt = 1'b0;
      end
    end else if (replay_active_r && !replay_cont) begin
      replay_active_nxt = 1'b0;
    end
    // Nothing outstanding: nothing to replay.
    if (replay_want && (out_ack == '0)) begin
      replay_req_nxt   = 1'b0;
      replay_nocnt_nxt = 1'b0;
    end
    // Retrain: stop the replay; it restarts from the oldest flit when the lanes are back.
    if (i_retrain) begin
      replay_req_nxt    = 1'b0;
      replay_nocnt_nxt  = 1'b0;
      replay_active_nxt = 1'b0;
    end else if (resume) begin
      replay_req_nxt   = 1'b1;
      replay_nocnt_nxt = !replay_want || replay_free;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ack_r           <= ACK_NONE;
      sent_r          <= '0;
      out_cnt_r       <= '0;
      replay_req_r    <= 1'b0;
      replay_nocnt_r  <= 1'b0;
      replay_active_r <= 1'b0;
      replay_ptr_r    <= '0;
      retrain_r       <= 1'b0;
    end else begin
      ack_r           <= ack_nxt;
      sent_r          <= sent_nxt;
      out_cnt_r       <= out_cnt_nxt;
      replay_req_r    <= replay_req_nxt;
      replay_nocnt_r  <= replay_nocnt_nxt;
      replay_active_r <= replay_active_nxt;
      replay_ptr_r    <= replay_ptr_nxt;
      retrain_r       <= i_retrain;
    end
  end

  // Replay timer (expiry into the decision above), replay count, retrain request.
  gys_replay_timer u_timer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_replay_timer(i_cfg.replay_timer),
      .i_replay_limit(i_cfg.replay_limit),
      .i_outstanding (out_cnt_r != '0),
      .i_stop        (stop),
      .i_ack_fwd     (ack_fwd),
      .i_replay_start(gbn_start),
      .i_replay_count(gbn_count),
      .o_expire      (rtmr_expire),
      .o_retrain_req (o_retrain_req)
  );

  // ---------------------------------------------------------------------------------------
  // NACK and CK_RESYNC requests; ACK coalescing, credit-flit spacing and report
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_ctl_req
    nack_pend_nxt   = nack_pend_r;
    resync_pend_nxt = resync_pend_r;
    if (i_nack_req) nack_pend_nxt = 1'b1;
    if (sel == SEL_NACK) nack_pend_nxt = 1'b0;
    // A NACK held across a retrain would only start a second replay (the far end replays all
    // anyway). CK_RESYNC is pending from the retrain on: the cycle of its fall may be a boundary.
    if (i_retrain) nack_pend_nxt = 1'b0;
    if (sel == SEL_RESYNC) resync_pend_nxt = 1'b0;
    if (i_retrain) resync_pend_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nack_pend_r   <= 1'b0;
      resync_pend_r <= 1'b0;
    end else begin
      nack_pend_r   <= nack_pend_nxt;
      resync_pend_r <= resync_pend_nxt;
    end
  end

  // Standalone ACK and credit flits due; every flit started (or an ACK flit dropped) restarts
  // the ACK coalescing, every non-null control flit started is reported with its counts.
  gys_replay_ack #(
      .NUM_VCS(NUM_VCS)
  ) u_ack (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_ack_coal_count  (i_cfg.ack_coal_count),
      .i_ack_coal_timer  (i_cfg.ack_coal_timer),
      .i_local_acc       (i_local_acc),
      .i_restart         (start_new || start_replay || start_ctrl || ack_drop),
      .i_credit_flit_req (i_credit_flit_req),
      .i_cred_ans        (cred_ans),
      .o_ack_due         (ack_due),
      .o_cred_due        (cred_due),
      .i_cred_sent       (cred_sent),
      .i_credit_cum      (i_credit_cum),
      .o_credit_flit_sent(o_credit_flit_sent),
      .o_credit_sent_cum (o_credit_sent_cum)
  );

  // ---------------------------------------------------------------------------------------
  // Link-init handshake
  // ---------------------------------------------------------------------------------------
  // EPOCH counts this end's link resets: 0 after the block reset (which holds the link reset
  // too), one more at every later assertion of the link reset. EPOCH and link_run_r (the link
  // reset released in the cycle before, which finds each assertion) are the registers here
  // under the block reset; far_epoch_r has no reset (it is read only once initialized, and the
  // CK_INIT that initializes this end loads it); the link reset clears every other register.
  always_ff @(posedge i_clk) begin
    if (!i_blk_rst_n) begin
      epoch_r    <= '0;
      link_run_r <= 1'b0;
    end else begin
      link_run_r <= i_rst_n;
      if (!i_rst_n && link_run_r) epoch_r <= epoch_r + epoch_t'(1);
    end
  end

  // A CK_INIT is current when the far end had not yet received one from this end's present
  // link (SEEN = 0) or echoes this end's EPOCH. One that the far end sent before it learned of
  // this end's link reset carries SEEN = 1 with the old EPOCH as its echo, or no echo after
  // the lanes left data mode (a block reset here restarts EPOCH at 0, which the old echo may
  // equal, and takes the far end's lanes out of data mode), so it never completes the
  // handshake. After initialization, SEEN = 0 or another EPOCH than the recorded one is a link
  // reset of the far end.
  assign rx_current = !i_rx_init.seen || (i_rx_init.echo_valid && (i_rx_init.echo == epoch_r));
  assign rx_seen1 = i_rx_init_valid && rx_current && i_rx_init.seen;
  assign rx_far_reset = i_rx_init_valid && init_done &&
      (!i_rx_init.seen || (i_rx_init.epoch != far_epoch_r));

  // ECHO: the EPOCH of the last CK_INIT received since the link reset or since the lanes last
  // left data mode (cleared while they are out of it). A CK_INIT that tells of a far-end link
  // reset is not echoed: this end's link reset follows a few cycles later, and a CK_INIT sent
  // meanwhile with SEEN = 1 and that echo would be current at the far end and initialize it
  // on this end's old link.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      echo_valid_r <= 1'b0;
      echo_r       <= '0;
    end else if (stop) begin
      echo_valid_r <= 1'b0;
      echo_r       <= '0;
    end else if (i_rx_init_valid && !rx_far_reset) begin
      echo_valid_r <= 1'b1;
      echo_r       <= i_rx_init.epoch;
    end
  end

  // The far end's EPOCH from the current CK_INIT with SEEN = 1 that initializes this end.
  always_ff @(posedge i_clk) begin
    if (rx_seen1 && !rcvd_seen1_r) begin
      far_epoch_r <= i_rx_init.epoch;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seen_r       <= 1'b0;
      rcvd_seen1_r <= 1'b0;
      sent_seen1_r <= 1'b0;
      other_rcvd_r <= 1'b0;
      far_reset_r  <= 1'b0;
    end else begin
      seen_r       <= seen_r || (i_rx_init_valid && rx_current);
      rcvd_seen1_r <= rcvd_seen1_r || rx_seen1;
      sent_seen1_r <= sent_seen1_r || ((sel == SEL_INIT) && seen_r);
      other_rcvd_r <= other_rcvd_r || (i_rx_other_valid && init_done);
      far_reset_r  <= rx_far_reset;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Round-trip samples
  // ---------------------------------------------------------------------------------------
  gys_replay_rtt #(
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_rtt (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start_new  (start_new),
      .i_start_entry(sent_r[ENTRY_W-1:0]),
      .i_ack_fwd    (ack_fwd),
      .i_ack_entry  (i_rx_ack[ENTRY_W-1:0]),
      .o_rtt_valid  (o_rtt_valid),
      .o_rtt        (o_rtt)
  );

  // ---------------------------------------------------------------------------------------
  // Events. The flit events count what the lanes carry: each start leaves its tag with
  // gys_replay_tx, which returns it when the flit's last row is taken by the lane side (from
  // then on no flush can discard the flit); the tags of flits that a retrain's flush or lanes
  // going down discard are dropped there. A data flit is a resend when the lanes carried its
  // SEQ before: first sendings reach the lanes in SEQ order (a flush discards the newest
  // flits, and the replay after it sends the oldest first), so that is a SEQ other than the
  // one after the last first sending. A flit that a flush discarded and a replay then sends is
  // a first sending on the lanes. A go-back-N replay is counted with its first flit when that
  // flit is a resend: the flits the lanes never carried are the newest outstanding ones, so a
  // replay resends some flit exactly when it resends its first, and a flush ends the replay.
  // The other events count at their cause.
  // ---------------------------------------------------------------------------------------
  always_comb begin : c_start_tag
    start_tag                 = '0;
    start_tag[TAG_DATA]       = start_new || start_replay;
    start_tag[TAG_GBN]        = gbn_start;
    start_tag[TAG_CTRL]       = start_ctrl;
    start_tag[TAG_NACK]       = start_ctrl && (start_kind == CK_NACK);
    start_tag[TAG_ACK]        = start_ctrl && (start_kind == CK_ACK);
    start_tag[TAG_INJ_CRC]    = inj_armed[INJ_CRC] && (start_new || start_replay);
    start_tag[TAG_INJ_SEQ]    = inj_seq_now;
    start_tag[TAG_SEQ+:SEQ_W] = start_seq;
  end

  assign sent_seq    = tx_sent_tag[TAG_SEQ+:SEQ_W];
  assign sent_data   = tx_sent && tx_sent_tag[TAG_DATA];
  assign sent_resend = sent_data && (sent_seq != lanes_next_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lanes_next_r <= '0;
    end else if (sent_data && !sent_resend) begin
      lanes_next_r <= sent_seq + seq_t'(1);
    end
  end

  // The injections' own events (one cycle after they act) are replaced by the flit's: only
  // the suppressions, which start no flit, count at the decision.
  assign unused_inj_evt = ^{inj_evt[INJ_CRC], inj_evt[INJ_SEQ]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_tx_data_r     <= 1'b0;
      evt_tx_ctrl_r     <= 1'b0;
      evt_replay_r      <= 1'b0;
      evt_replay_flit_r <= 1'b0;
      evt_timer_r       <= 1'b0;
      evt_nack_sent_r   <= 1'b0;
      evt_nack_rcvd_r   <= 1'b0;
      evt_ack_sent_r    <= 1'b0;
      evt_inj_crc_r     <= 1'b0;
      evt_inj_seq_r     <= 1'b0;
    end else begin
      evt_tx_data_r     <= sent_data;
      evt_tx_ctrl_r     <= tx_sent && tx_sent_tag[TAG_CTRL];
      evt_replay_r      <= sent_resend && tx_sent_tag[TAG_GBN];
      evt_replay_flit_r <= sent_resend;
      evt_timer_r       <= rtmr_expire;
      evt_nack_sent_r   <= tx_sent && tx_sent_tag[TAG_NACK];
      evt_nack_rcvd_r   <= rx_nack_now;
      evt_ack_sent_r    <= tx_sent && tx_sent_tag[TAG_ACK];
      evt_inj_crc_r     <= tx_sent && tx_sent_tag[TAG_INJ_CRC];
      evt_inj_seq_r     <= tx_sent && tx_sent_tag[TAG_INJ_SEQ];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Submodules: body prep (SEQ, body CRC, stage) and framer datapath
  // ---------------------------------------------------------------------------------------
  assign prep_enable = i_lanes_up && !i_retrain && init_done;

  gys_replay_prep #(
      .ROW_W       (ROW_W),
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_prep (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (prep_enable),
      .i_ack_seq   (ack_r),
      .i_body_valid(i_body_valid),
      .o_body_ready(o_body_ready),
      .i_body_data (i_body_data),
      .i_body_last (i_body_last),
      .o_flit_avail(stage_avail),
      .i_pop       (stage_pop),
      .i_pop_first (stage_pop_first),
      .o_stage_data(stage_data),
      .o_seq_next  (prep_seq)
  );

  gys_replay_tx #(
      .ROW_W       (ROW_W),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .PATCH_W     (PATCH_W),
      .TAG_W       (TAG_W)
  ) u_tx (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_boundary       (tx_boundary),
      .i_start_new      (start_new),
      .i_start_replay   (start_replay),
      .i_start_ctrl     (start_ctrl),
      .i_start_entry    (start_seq[ENTRY_W-1:0]),
      .i_start_patch    (start_patch),
      .i_start_inj_crc  (inj_armed[INJ_CRC] && (start_new || start_replay)),
      .i_start_tag      (start_tag),
      .o_stage_pop      (stage_pop),
      .o_stage_pop_first(stage_pop_first),
      .i_stage_data     (stage_data),
      .i_stop           (stop),
      .i_drop           (drop),
      .o_row_valid      (o_row_valid),
      .i_row_ready      (i_row_ready),
      .o_row_data       (o_row_data),
      .o_row_first      (o_row_first),
      .o_sent           (tx_sent),
      .o_sent_tag       (tx_sent_tag)
  );

  // ---------------------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------------------
  assign o_init_done         = init_done;
  assign o_far_reset         = far_reset_r;
  assign o_outstanding       = out_cnt_r;
  assign o_evt_tx_data       = evt_tx_data_r;
  assign o_evt_tx_ctrl       = evt_tx_ctrl_r;
  assign o_evt_replay        = evt_replay_r;
  assign o_evt_replay_flit   = evt_replay_flit_r;
  assign o_evt_timer_expiry  = evt_timer_r;
  assign o_evt_nack_sent     = evt_nack_sent_r;
  assign o_evt_nack_rcvd     = evt_nack_rcvd_r;
  assign o_evt_ack_sent      = evt_ack_sent_r;
  assign o_evt_inj_crc       = evt_inj_crc_r;
  assign o_evt_inj_seq       = evt_inj_seq_r;
  assign o_evt_inj_ack_drop  = inj_evt[INJ_ACK];
  assign o_evt_inj_nack_drop = inj_evt[INJ_NACK];

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Replay window: the count matches the pointers and never exceeds the buffer.
  a_window_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      seq_t'(out_cnt_r) == (sent_r - ack_r - seq_t'(1)))
  else $error("gys_replay: outstanding count differs from the SEQ pointers");

  a_window_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_cnt_r <= OUT_FULL)
  else $error("gys_replay: more flits outstanding than REPLAY_DEPTH");

  a_new_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_new |-> (out_cnt_r < OUT_FULL))
  else $error("gys_replay: new flit sent with the replay buffer full");

  // A new flit's SEQ is the one the prep wrote into its row 0.
  a_new_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_new |-> (stage_data[SEQ_LSB+:SEQ_W] == start_seq))
  else $error("gys_replay: staged flit SEQ differs from the next SEQ to send");

  a_prep_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (prep_seq - ack_r - seq_t'(1)) <= seq_t'(REPLAY_DEPTH))
  else $error("gys_replay: SEQ assigned beyond the replay window");

  // A replayed flit is an outstanding one.
  a_replay_in_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_replay |-> ((replay_seq - ack_base - seq_t'(1)) < seq_t'(out_ack)))
  else $error("gys_replay: replayed SEQ outside the outstanding window");

  a_sel_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {start_new, start_replay, start_ctrl}
  ))
  else $error("gys_replay: more than one flit start");

  a_no_start_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      stop |-> !(start_new || start_replay || start_ctrl))
  else $error("gys_replay: flit started while the lanes are down or retraining");

  a_data_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_new |-> init_done)
  else $error("gys_replay: data flit before the link-init handshake completed");

  // After a retrain the first flit of any kind is CK_RESYNC, from the cycle i_retrain falls
  // on: after the flush of the retrain nothing is owed, so that cycle is a flit boundary unless
  // a cut new flit is still draining, and a request seen there (credit, ACK, NACK, a staged new
  // flit, a timer expiry) must not take it.
  a_resync_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (resync_pend_r || resume) && (start_new || start_replay || start_ctrl) |->
      start_ctrl && (start_kind == CK_RESYNC))
  else $error("gys_replay: flit other than CK_RESYNC first after a retrain");

  // The go-back-N of the retrain is wanted from the cycle after its fall, before the boundary
  // after CK_RESYNC (a flit later), so no new flit passes the flits outstanding.
  a_resume_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) resume |=> replay_req_r)
  else $error("gys_replay: no go-back-N wanted after a retrain");

  // A standalone credit flit only when due: on request, CRED_GAP after the last answer to a
  // request (gys_replay_ack).
  a_cred_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_ctrl && (start_kind == CK_CREDIT) |-> cred_due)
  else $error("gys_replay: credit flit without a request or closer than the spacing");

  a_body_stop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stop |-> !o_body_ready)
  else $error("gys_replay: body taken while the lanes are down");

  // The replay pointer stays inside the SEQs sent: never past the next new SEQ, never more
  // than REPLAY_DEPTH behind it (it may fall behind A when ACKs release flits under it).
  a_replay_ptr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      replay_active_r |-> (replay_ptr_r != sent_r) &&
      ((sent_r - replay_ptr_r) <= seq_t'(REPLAY_DEPTH)))
  else $error("gys_replay: replay pointer outside the SEQs sent");

  // Go-back-N: no new flit while a replay is wanted or under way.
  a_new_after_replay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start_new |-> !replay_go && !replay_cont)
  else $error("gys_replay: new flit sent ahead of a replay");

  // Framer order: a pending NACK goes first at a boundary (after CK_RESYNC only).
  a_nack_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tx_boundary && nack_now && !resync_pend_r |-> (sel == SEL_NACK))
  else $error("gys_replay: NACK not sent first at a flit boundary");

  a_far_reset_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) far_reset_r |-> init_done)
  else $error("gys_replay: far-end reset reported before initialization");

  // Initialized only by a current CK_INIT, and the recorded far EPOCH is the one it carried.
  a_init_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rcvd_seen1_r ##1 rcvd_seen1_r |-> $past(
      rx_seen1
  ) && (far_epoch_r == $past(
      i_rx_init.epoch
  )))
  else $error("gys_replay: initialized without a current CK_INIT with SEEN = 1");

  // A data flit on the lanes is the next first sending or a resend within the window.
  a_lanes_seq :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sent_data |-> (sent_seq == lanes_next_r) ||
      ((lanes_next_r - sent_seq - seq_t'(1)) < seq_t'(REPLAY_DEPTH)))
  else $error("gys_replay: data flit on the lanes out of SEQ order");

  // EPOCH steps by one at each assertion of the link reset after its first release.
  a_epoch_step :
  assert property (@(posedge i_clk) disable iff (!i_blk_rst_n) (epoch_r != $past(
      epoch_r
  )) |-> $past(
      !i_rst_n && link_run_r
  ) && (epoch_r == $past(
      epoch_r
  ) + epoch_t'(1)))
  else $error("gys_replay: EPOCH changed other than at a link reset");

  // Receive-check pulses: a NACK comes with its ACK; CK_INIT and other flits are exclusive.
  a_rx_pulses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!i_rx_nack || i_rx_ack_valid) && !(i_rx_init_valid && i_rx_other_valid))
  else $error("gys_replay: NACK without its ACK, or CK_INIT reported as another flit");

  a_rx_ack_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rx_ack_valid |-> !$isunknown(i_rx_ack))
  else $error("gys_replay: ACK value unknown");
`endif

endmodule
