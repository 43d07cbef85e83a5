// gys_c2c_link: lane-domain link layer of gys_c2c.
//
// Function: the replay buffer and framer (gys_replay) and the receive check (gys_rx_check):
//           sequence numbers, CRC, ACK/NACK and go-back-N replay, the whole error-recovery
//           loop in one clock domain. Holds the far end's last cumulative ACK for the trace
//           context and gathers the link layer's lane events.
// Latency:  that of the two units (their pages); this block adds no register on a data path.
// Handshakes: valid/ready on the flit-body rows (from the core-to-lane FIFO), on the slot
//           entries (to the lane-to-core FIFO) and on the transmit rows to gys_mlane; the
//           receive rows from gys_mlane have valid only (one row per lane cycle at most).
// Clocks:   i_clk (the transmit lane clock); i_rst_n is the link reset.
module gys_c2c_link #(
    parameter int unsigned ROW_W = 512,
    parameter int unsigned NUM_VCS = 8,
    parameter int unsigned REPLAY_DEPTH = 64,
    parameter logic [7:0] CFG_ID = 8'h77
) (
    // Clock and reset (lane clock, link reset)
    input logic i_clk,
    input logic i_rst_n,
    // Tuning values (applied set of gys_regs, lane domain)
    input gys_pkg::replay_cfg_t i_replay_cfg,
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
    // Link control with gys_train
    input logic i_lanes_up,
    input logic i_retrain,
    output logic o_retrain_req,
    output logic o_init_done,
    output logic o_far_reset,
    // Error injection from the register unit (single-cycle pulses)
    input logic i_inj_crc,
    input logic i_inj_seq,
    input logic i_inj_ack_drop,
    input logic i_inj_nack_drop,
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

  // ---------------------------------------------------------------------------------------
  // Replay buffer and framer
  // ---------------------------------------------------------------------------------------
  logic                        rx_ack_valid;
  gys_pkg::seq_t               rx_ack;
  logic                        rx_nack;
  logic                        rx_init_valid;
  gys_pkg::init_fields_t       rx_init;
  logic                        rx_other_valid;
  logic                        local_acc;
  logic                        nack_req;
  logic                  [7:0] evt_replay;
  logic                  [3:0] evt_replay_inj;

  gys_replay #(
      .ROW_W       (ROW_W),
      .NUM_VCS     (NUM_VCS),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .CFG_ID      (CFG_ID)
  ) u_replay (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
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
      .i_lanes_up         (i_lanes_up),
      .i_retrain          (i_retrain),
      .o_retrain_req      (o_retrain_req),
      .o_init_done        (o_init_done),
      .o_far_reset        (o_far_reset),
      .i_inj_crc          (i_inj_crc),
      .i_inj_seq          (i_inj_seq),
      .i_inj_ack_drop     (i_inj_ack_drop),
      .i_inj_nack_drop    (i_inj_nack_drop),
      .o_row_valid        (o_tx_row_valid),
      .i_row_ready        (i_tx_row_ready),
      .o_row_data         (o_tx_row_data),
      .o_row_first        (o_tx_row_first),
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
      .i_row_valid        (i_rx_row_valid),
      .i_row_data         (i_rx_row_data),
      .i_row_first        (i_rx_row_first),
      .i_lanes_up         (i_lanes_up),
      .i_init_done        (o_init_done),
      .o_slot_valid       (o_slot_valid),
      .i_slot_ready       (i_slot_ready),
      .o_slot_tag         (o_slot_tag),
      .o_slot_data        (o_slot_data),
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
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // While the lanes are up, a flit's rows go from the framer to the lanes back to back; only a
  // fall of lanes_up may cut a flit (gys_mlane then sends the rest as zeros).
  int unsigned tx_row_idx_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_lanes_up) begin
      tx_row_idx_r <= 0;
    end else if (o_tx_row_valid && i_tx_row_ready) begin
      tx_row_idx_r <= (!o_tx_row_first && (tx_row_idx_r == ROWS_PER_FLIT - 1)) ? 0 :
          (o_tx_row_first ? 1 : tx_row_idx_r + 1);
    end
  end

  a_tx_flit_rows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_lanes_up) $past(
      i_lanes_up
  ) && i_tx_row_ready && (tx_row_idx_r != 0) |-> o_tx_row_valid);

`endif

endmodule
