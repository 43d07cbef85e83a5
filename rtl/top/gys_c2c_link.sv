// gys_c2c_link: lane-domain link layer of gys_c2c.
//
// Function: the replay buffer and framer (gys_replay), the FEC encoder and decoder (gys_fec)
//           and the receive check (gys_rx_check): sequence numbers, CRC, ACK/NACK and go-back-N
//           replay, the whole error-recovery loop in one clock domain. Holds the far end's last
//           cumulative ACK for the trace context and gathers the link layer's lane events.
// Latency:  that of the units (their pages; gys_fec passes rows with no register while FEC is
//           off); this block adds no register on a data path.
// Handshakes: valid/ready on the flit-body rows (from the core-to-lane FIFO), on the slot
//           entries (to the lane-to-core FIFO) and on the transmit rows to gys_mlane; the
//           receive rows from gys_mlane have valid only (one row per lane cycle at most).
// Clocks:   i_clk (the transmit lane clock); i_rst_n is the link reset, i_blk_rst_n the lane
//           domain's block reset (the EPOCH count of gys_replay, which outlives link resets).
module gys_c2c_link #(
    parameter int unsigned ROW_W = 512,
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned REPLAY_DEPTH = 64,
    parameter logic [7:0] CFG_ID = 8'h77
) (
    // Clock and resets (lane clock: link reset, block reset)
    input logic i_clk,
    input logic i_rst_n,
    input logic i_blk_rst_n,
    // Tuning values (applied set of gys_regs, lane domain) and the receive mode (latched at the
    // link reset)
    input gys_pkg::replay_cfg_t i_replay_cfg,
    input gys_pkg::rx_mode_e i_rx_mode,
    input logic [15:0] i_fec_unc_thresh,
    input logic [4:0] i_fec_unc_win,
    // Flit-body rows from the core-to-lane FIFO
    input logic i_body_valid,
    output logic o_body_ready,
    input logic [ROW_W-1:0] i_body_data,
    input logic i_body_last,
    // Accepted slot entries to the lane-to-core FIFO
    output logic o_slot_valid,
    input logic i_slot_ready,
    output gys_pkg::slot_tag_t [ROW_W/gys_pkg::SLOT_W-1:0] o_slot_tag,
    output logic [ROW_W/gys_pkg::SLOT_W-1:0][gys_pkg::SLOT_W-1:0] o_slot_data,
    output gys_pkg::entry_ctl_t o_slot_ctl,
    // Credit crossings, lane side: this end's grants and the credit-flit request in, the
    // credit-flit report and the far end's grants out
    input gys_pkg::credit_t [NUM_VCS-1:0] i_grant_cum,
    input logic i_credit_flit_req,
    output logic o_credit_flit_sent,
    output gys_pkg::credit_t [NUM_VCS-1:0] o_credit_sent_cum,
    output gys_pkg::credit_t [NUM_VCS-1:0] o_fe_credit,
    // Transmit rows to gys_mlane
    output logic o_tx_row_valid,
    input logic i_tx_row_ready,
    output logic [ROW_W-1:0] o_tx_row_data,
    output logic o_tx_row_first,
    // Receive rows from gys_mlane
    input logic i_rx_row_valid,
    input logic [ROW_W-1:0] i_rx_row_data,
    input logic i_rx_row_first,
    // Link control with gys_train: lanes, widths, receive lane map, FEC mode of the link
    input logic i_lanes_up,
    input logic i_tx_up,  // transmit lanes carry flits (up or draining): low cuts the flit
    input gys_pkg::width_e i_tx_width,
    input gys_pkg::width_e i_rx_width,
    input logic [ROW_W/64-1:0][gys_pkg::LANE_ID_W-1:0] i_rx_map,
    input logic i_fec_mode,
    input logic i_retrain,
    output logic o_retrain_req,
    output logic o_init_done,
    output logic o_far_reset,
    // Error injection from the register unit (single-cycle pulses)
    input logic i_inj_crc,
    input logic i_inj_seq,
    input logic i_inj_ack_drop,
    input logic i_inj_nack_drop,
    // FEC symbol-error injection from the register unit (pulse, fields stable with it)
    input logic i_inj_fec,
    input logic [2:0] i_inj_fec_lane,
    input logic [7:0] i_inj_fec_pos,
    input logic [4:0] i_inj_fec_count,
    input logic [7:0] i_inj_fec_val,
    // Status and trace context: outstanding flits, ACK round trip, ACKs of both ends
    output logic [$clog2(REPLAY_DEPTH+1)-1:0] o_outstanding,
    output logic o_rtt_valid,
    output logic [15:0] o_rtt,
    output gys_pkg::seq_t o_local_ack,
    output gys_pkg::seq_t o_far_ack,
    // Lane events of the link layer; the physical side's fields stay zero
    output gys_evt_pkg::evt_lane_t o_evt_lane
);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  // Receive buffer, trace, counter and deskew values are not parameters of this block: legal
  // stand-ins are passed for them.
  localparam bit PARAMS_OK = gys_cfg_pkg::params_ok(
      ROW_W / 64, NUM_VCS, ROW_W, REPLAY_DEPTH, 32768, 64, 8, 16
  );

  if (!PARAMS_OK) begin : g_bad_param
    $error("gys_c2c_link: ROW_W, NUM_VCS or REPLAY_DEPTH out of range");
  end

  localparam int unsigned ROWS_PER_FLIT = gys_pkg::FLIT_W / ROW_W;
  localparam int unsigned NUM_LANES = ROW_W / 64;
  localparam int unsigned ROW_IDX_W = (ROWS_PER_FLIT > 1) ? $clog2(ROWS_PER_FLIT) : 1;
  localparam logic [ROW_IDX_W-1:0] LAST_ROW = ROW_IDX_W'(ROWS_PER_FLIT - 1);

  // ---------------------------------------------------------------------------------------
  // Replay buffer and framer
  // ---------------------------------------------------------------------------------------
  logic                              rx_ack_valid;
  gys_pkg::seq_t                     rx_ack;
  logic                              rx_nack;
  logic                              rx_init_valid;
  gys_pkg::init_fields_t             rx_init;
  logic                              rx_other_valid;
  logic                              local_acc;
  logic                              nack_req;
  logic                  [      7:0] evt_replay;
  logic                  [      3:0] evt_replay_inj;
  logic                              frm_row_valid;  // framer rows (framer form) to the encoder
  logic                              frm_row_ready;
  logic                  [ROW_W-1:0] frm_row_data;
  logic                              frm_row_first;

  gys_replay #(
      .ROW_W       (ROW_W),
      .NUM_VCS     (NUM_VCS),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .CFG_ID      (CFG_ID)
  ) u_replay (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_blk_rst_n        (i_blk_rst_n),
      .i_cfg              (i_replay_cfg),
      .i_body_valid       (i_body_valid),
      .o_body_ready       (o_body_ready),
      .i_body_data        (i_body_data),
      .i_body_last        (i_body_last),
      .i_rx_ack_valid     (rx_ack_valid),
      .i_rx_ack           (rx_ack),
      .i_rx_nack          (rx_nack),
      .i_rx_init_valid    (rx_init_valid),
      .i_rx_init          (rx_init),
      .i_rx_other_valid   (rx_other_valid),
      .i_local_ack        (o_local_ack),
      .i_local_acc        (local_acc),
      .i_nack_req         (nack_req),
      .i_credit_cum       (i_grant_cum),
      .i_credit_flit_req  (i_credit_flit_req),
      .o_credit_flit_sent (o_credit_flit_sent),
      .o_credit_sent_cum  (o_credit_sent_cum),
      .i_lanes_up         (i_tx_up),
      .i_retrain          (i_retrain),
      .o_retrain_req      (o_retrain_req),
      .o_init_done        (o_init_done),
      .o_far_reset        (o_far_reset),
      .i_inj_crc          (i_inj_crc),
      .i_inj_seq          (i_inj_seq),
      .i_inj_ack_drop     (i_inj_ack_drop),
      .i_inj_nack_drop    (i_inj_nack_drop),
      .o_row_valid        (frm_row_valid),
      .i_row_ready        (frm_row_ready),
      .o_row_data         (frm_row_data),
      .o_row_first        (frm_row_first),
      .o_outstanding      (o_outstanding),
      .o_rtt_valid        (o_rtt_valid),
      .o_rtt              (o_rtt),
      .o_evt_tx_data      (evt_replay[0]),
      .o_evt_tx_ctrl      (evt_replay[1]),
      .o_evt_replay       (evt_replay[2]),
      .o_evt_replay_flit  (evt_replay[3]),
      .o_evt_timer_expiry (evt_replay[4]),
      .o_evt_nack_sent    (evt_replay[5]),
      .o_evt_nack_rcvd    (evt_replay[6]),
      .o_evt_ack_sent     (evt_replay[7]),
      .o_evt_inj_crc      (evt_replay_inj[0]),
      .o_evt_inj_seq      (evt_replay_inj[1]),
      .o_evt_inj_ack_drop (evt_replay_inj[2]),
      .o_evt_inj_nack_drop(evt_replay_inj[3])
  );

  // ---------------------------------------------------------------------------------------
  // FEC: encoder between the framer and the striper, decoder between the destriper and the
  // receive check. The last-row flags the unit needs come from row counts here: a flit's rows
  // are back to back on both paths (the framer's, by the assertion below; the destriper's,
  // one flit per ROWS_PER_FLIT rows from a first row), and a first row restarts the count.
  // ---------------------------------------------------------------------------------------
  logic [ROW_IDX_W-1:0] tx_idx_r;
  logic [ROW_IDX_W-1:0] tx_idx_nxt;
  logic [ROW_IDX_W-1:0] rx_idx_r;
  logic [ROW_IDX_W-1:0] rx_idx_nxt;
  logic frm_row_last;
  logic rx_row_last;
  logic chk_row_valid;
  logic [ROW_W-1:0] chk_row_data;
  logic chk_row_first;
  logic chk_row_last;
  logic enc_row_last;
  logic vrd_valid;
  logic vrd_drop;
  logic vrd_corr;
  logic vrd_uncorr;
  logic [3:0] vrd_nsym;
  logic [gys_cfg_pkg::MAX_LANES-1:0][3:0] vrd_lane_sym;
  logic inj_fec_pend;
  logic evt_fec_corr;
  logic evt_fec_uncorr;
  logic evt_fec_inj;
  logic evt_fec_unc_irq;
  logic [gys_evt_pkg::FEC_HIST_BINS-1:0] evt_fec_hist;
  logic [gys_cfg_pkg::MAX_LANES-1:0][3:0] evt_fec_lane_sym;
  logic unused_fec;

  assign frm_row_last = frm_row_first ? (ROWS_PER_FLIT == 1) : (tx_idx_r == LAST_ROW);
  assign rx_row_last  = i_rx_row_first ? (ROWS_PER_FLIT == 1) : (rx_idx_r == LAST_ROW);

  always_comb begin : c_row_idx
    tx_idx_nxt = tx_idx_r;
    rx_idx_nxt = rx_idx_r;
    if (frm_row_valid && frm_row_ready) begin
      tx_idx_nxt = frm_row_last ? '0 : (frm_row_first ? ROW_IDX_W'(1) : tx_idx_r + 1'b1);
    end
    if (i_rx_row_valid) begin
      rx_idx_nxt = rx_row_last ? '0 : (i_rx_row_first ? ROW_IDX_W'(1) : rx_idx_r + 1'b1);
    end
    if (!i_tx_up) begin
      tx_idx_nxt = '0;
    end
    if (!i_lanes_up) begin
      rx_idx_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tx_idx_r <= '0;
      rx_idx_r <= '0;
    end else begin
      tx_idx_r <= tx_idx_nxt;
      rx_idx_r <= rx_idx_nxt;
    end
  end

  gys_fec #(
      .ROW_W(ROW_W)
  ) u_fec (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_mode        (i_fec_mode),
      .i_tx_up       (i_tx_up),
      .i_tx_width    (i_tx_width),
      .i_rx_width    (i_rx_width),
      .i_tx_valid    (frm_row_valid),
      .o_tx_ready    (frm_row_ready),
      .i_tx_row      (frm_row_data),
      .i_tx_first    (frm_row_first),
      .i_tx_last     (frm_row_last),
      .o_tx_valid    (o_tx_row_valid),
      .i_tx_ready    (i_tx_row_ready),
      .o_tx_row      (o_tx_row_data),
      .o_tx_first    (o_tx_row_first),
      .o_tx_last     (enc_row_last),
      .i_rx_lanes_up (i_lanes_up),
      .i_rx_valid    (i_rx_row_valid),
      .i_rx_row      (i_rx_row_data),
      .i_rx_first    (i_rx_row_first),
      .i_rx_last     (rx_row_last),
      .o_rx_valid    (chk_row_valid),
      .o_rx_row      (chk_row_data),
      .o_rx_first    (chk_row_first),
      .o_rx_last     (chk_row_last),
      .o_vrd_valid   (vrd_valid),
      .o_vrd_drop    (vrd_drop),
      .o_vrd_corr    (vrd_corr),
      .o_vrd_uncorr  (vrd_uncorr),
      .o_vrd_nsym    (vrd_nsym),
      .o_vrd_lane_sym(vrd_lane_sym),
      .i_inj_req     (i_inj_fec),
      .i_inj_lane    (i_inj_fec_lane),
      .i_inj_pos     (i_inj_fec_pos),
      .i_inj_count   (i_inj_fec_count),
      .i_inj_val     (i_inj_fec_val),
      .o_inj_pend    (inj_fec_pend),
      .o_inj_done    (evt_fec_inj),
      .i_unc_thresh  (i_fec_unc_thresh),
      .i_unc_win     (i_fec_unc_win),
      .o_irq_unc     (evt_fec_unc_irq),
      .o_evt_corr    (evt_fec_corr),
      .o_evt_uncorr  (evt_fec_uncorr),
      .o_evt_hist    (evt_fec_hist),
      .o_evt_lane_sym(evt_fec_lane_sym)
  );

  // The verdict's counts reach the events through o_evt_*; the pending flag and the last-row
  // marks (gys_mlane and the receive check count rows from the first row) have no user here.
  assign unused_fec = ^{vrd_corr, vrd_nsym, vrd_lane_sym, inj_fec_pend, chk_row_last, enc_row_last};

  // Corrected symbols per logical lane, moved to the physical lane that carried them: the
  // receive map gives the physical lane of each logical lane in use; lanes beyond the width
  // report zero.
  logic [gys_evt_pkg::MAX_PHY-1:0][gys_evt_pkg::FEC_SYM_W-1:0] evt_fec_phy_sym;

  always_comb begin : c_fec_phy_sym
    evt_fec_phy_sym = '0;
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      for (int unsigned p = 0; p <= NUM_LANES; p++) begin
        if (i_rx_map[l] == gys_pkg::LANE_ID_W'(p)) begin
          evt_fec_phy_sym[p] = evt_fec_phy_sym[p] | evt_fec_lane_sym[l];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Receive check
  // ---------------------------------------------------------------------------------------
  logic [8:0] evt_rx_check;

  gys_rx_check #(
      .ROW_W       (ROW_W),
      .NUM_VCS     (NUM_VCS),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .CFG_ID      (CFG_ID)
  ) u_rx_check (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_row_valid        (chk_row_valid),
      .i_row_data         (chk_row_data),
      .i_row_first        (chk_row_first),
      .i_fec_mode         (i_fec_mode),
      .i_vrd_valid        (vrd_valid),
      .i_vrd_drop         (vrd_drop),
      .i_vrd_uncorr       (vrd_uncorr),
      .i_rx_mode          (i_rx_mode),
      .i_lanes_up         (i_lanes_up),
      .i_init_done        (o_init_done),
      .o_slot_valid       (o_slot_valid),
      .i_slot_ready       (i_slot_ready),
      .o_slot_tag         (o_slot_tag),
      .o_slot_data        (o_slot_data),
      .o_slot_ctl         (o_slot_ctl),
      .o_rx_ack_valid     (rx_ack_valid),
      .o_rx_ack           (rx_ack),
      .o_rx_nack          (rx_nack),
      .o_rx_init_valid    (rx_init_valid),
      .o_rx_init          (rx_init),
      .o_rx_other_valid   (rx_other_valid),
      .o_local_ack        (o_local_ack),
      .o_local_acc        (local_acc),
      .o_nack_req         (nack_req),
      .o_fe_credit        (o_fe_credit),
      .o_evt_rx_data      (evt_rx_check[0]),
      .o_evt_rx_ctrl      (evt_rx_check[1]),
      .o_evt_crc_err      (evt_rx_check[2]),
      .o_evt_seq_gap      (evt_rx_check[3]),
      .o_evt_dup          (evt_rx_check[4]),
      .o_evt_episode      (evt_rx_check[5]),
      .o_evt_bad_ctrl     (evt_rx_check[6]),
      .o_evt_bad_slot     (evt_rx_check[7]),
      .o_evt_slot_overflow(evt_rx_check[8])
  );

  // ---------------------------------------------------------------------------------------
  // Trace context and events
  // ---------------------------------------------------------------------------------------
  gys_pkg::seq_t far_ack_r;  // last cumulative ACK received from the far end

  // The far end's cumulative ACK as last received (a context value only: cleared by the link
  // reset like the link layer it describes).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      far_ack_r <= gys_pkg::ACK_NONE;
    end else if (rx_ack_valid) begin
      far_ack_r <= rx_ack;
    end
  end

  assign o_far_ack = far_ack_r;

  always_comb begin : c_evt_lane
    o_evt_lane               = '0;
    o_evt_lane.tx_data       = evt_replay[0];
    o_evt_lane.tx_ctrl       = evt_replay[1];
    o_evt_lane.replay        = evt_replay[2];
    o_evt_lane.replay_flit   = evt_replay[3];
    o_evt_lane.timer_expiry  = evt_replay[4];
    o_evt_lane.nack_sent     = evt_replay[5];
    o_evt_lane.nack_rcvd     = evt_replay[6];
    o_evt_lane.ack_sent      = evt_replay[7];
    o_evt_lane.inj_crc       = evt_replay_inj[0];
    o_evt_lane.inj_seq       = evt_replay_inj[1];
    o_evt_lane.inj_ack_drop  = evt_replay_inj[2];
    o_evt_lane.inj_nack_drop = evt_replay_inj[3];
    o_evt_lane.rx_data       = evt_rx_check[0];
    o_evt_lane.rx_ctrl       = evt_rx_check[1];
    o_evt_lane.crc_err       = evt_rx_check[2];
    o_evt_lane.seq_gap       = evt_rx_check[3];
    o_evt_lane.dup           = evt_rx_check[4];
    o_evt_lane.episode       = evt_rx_check[5];
    o_evt_lane.bad_ctrl      = evt_rx_check[6];
    o_evt_lane.bad_slot      = evt_rx_check[7];
    o_evt_lane.slot_overflow = evt_rx_check[8];
    o_evt_lane.fec_corr      = evt_fec_corr;
    o_evt_lane.fec_uncorr    = evt_fec_uncorr;
    o_evt_lane.inj_fec       = evt_fec_inj;
    o_evt_lane.fec_unc_irq   = evt_fec_unc_irq;
    o_evt_lane.fec_hist      = evt_fec_hist;
    o_evt_lane.fec_sym       = evt_fec_phy_sym;
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // While the transmit lanes are up, a flit's rows go from the framer to the lanes back to
  // back; only a fall of tx_up (the lanes leaving data mode) may cut a flit (gys_mlane then
  // sends the rest as zeros).
  int unsigned tx_row_idx_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_tx_up) begin
      tx_row_idx_r <= 0;
    end else if (frm_row_valid && frm_row_ready) begin
      tx_row_idx_r <= (!frm_row_first && (tx_row_idx_r == ROWS_PER_FLIT - 1)) ? 0 :
          (frm_row_first ? 1 : tx_row_idx_r + 1);
    end
  end

  a_tx_flit_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_tx_up) $past(
      i_tx_up
  ) && frm_row_ready && (tx_row_idx_r != 0) |-> frm_row_valid);

  // The row counts that give the FEC unit its last-row flags agree with the first rows.
  a_tx_first_at_boundary :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_tx_up)
      frm_row_valid && frm_row_ready && (tx_idx_r == '0) |-> frm_row_first);

`endif

endmodule
