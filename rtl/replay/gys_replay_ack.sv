// gys_replay_ack: ACK coalescing, credit-flit spacing and credit report of gys_replay.
//
// Function:   counts the far end's flits accepted here (i_local_acc) and the lane cycles since
//             the first of them not yet acknowledged; the standalone ACK is due (o_ack_due) at
//             ack_coal_count acceptances (0 acts as 1) or ack_coal_timer lane cycles. Any flit
//             started, and an ACK flit an injection suppresses, restarts both (i_restart): every
//             flit carries the ACK. A standalone credit flit is due (o_cred_due) on the credit
//             request once CRED_GAP lane cycles have passed since the last control flit started
//             while the request was high (i_cred_ans). Every non-null control flit started
//             (i_cred_sent) is reported to the credit unit with the counts it carried.
// Latency:    o_ack_due and o_cred_due are combinational from the registers, the tuning values
//             and i_credit_flit_req (framer decision terms). o_credit_flit_sent pulses one cycle
//             after the start; o_credit_sent_cum holds that start's i_credit_cum until the next.
// Handshakes: none; i_local_acc, i_restart, i_cred_ans, i_cred_sent and o_credit_flit_sent are
//             single-cycle pulses, i_credit_flit_req a level.
module gys_replay_ack #(
    parameter int unsigned NUM_VCS = 8
) (
    // Clock and reset (link reset)
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Tuning values (replay_cfg_t)
    input  logic             [        5:0] i_ack_coal_count,
    input  logic             [       15:0] i_ack_coal_timer,
    // Acceptances of this end's receive check; flit starts of the framer
    input  logic                           i_local_acc,
    input  logic                           i_restart,           // flit started or ACK dropped
    // Credit-flit request from the credit unit; a control flit started under it
    input  logic                           i_credit_flit_req,
    input  logic                           i_cred_ans,
    // Framer decision terms
    output logic                           o_ack_due,
    output logic                           o_cred_due,
    // Credit report: a non-null control flit started and the counts it carried
    input  logic                           i_cred_sent,
    input  gys_pkg::credit_t [NUM_VCS-1:0] i_credit_cum,
    output logic                           o_credit_flit_sent,
    output gys_pkg::credit_t [NUM_VCS-1:0] o_credit_sent_cum
);

  import gys_pkg::*;

  localparam int unsigned ACC_W = 6;
  localparam int unsigned TMR_W = 16;
  // Lane cycles from a control flit started while a credit flit is requested to the next
  // standalone credit flit. That flit's report may wait for the busy crossing to the core
  // (gys_credit_sent_hold, gys_bus_sync), then crosses, drops the request and the drop
  // crosses back: at most 14 lane cycles at 500 MHz core and 390.625 MHz lane. Until then the
  // request level seen here is stale and would answer the same request twice.
  localparam int unsigned CRED_GAP = 16;
  localparam int unsigned CRED_GAP_W = $clog2(CRED_GAP + 1);

  typedef logic [ACC_W-1:0] acc_cnt_t;
  typedef logic [TMR_W-1:0] tmr_t;
  typedef logic [CRED_GAP_W-1:0] gap_t;

  localparam acc_cnt_t ACC_MAX = '1;
  localparam tmr_t TMR_MAX = '1;

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((NUM_VCS >= 1) && (NUM_VCS <= gys_cfg_pkg::MAX_VCS))) begin : g_bad_param
    $error("gys_replay_ack: NUM_VCS must lie in 1..MAX_VCS");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  acc_cnt_t acc_cnt_r;  // acceptances not yet acknowledged to the far end
  acc_cnt_t acc_cnt_nxt;
  tmr_t acc_tmr_r;  // lane cycles since the first of them
  tmr_t acc_tmr_nxt;
  acc_cnt_t acc_lim;
  gap_t cred_gap_r;
  gap_t cred_gap_nxt;
  logic cred_sent_r;
  credit_t [NUM_VCS-1:0] cred_cum_r;  // counts carried by the last control flit started

  // ---------------------------------------------------------------------------------------
  // Standalone ACK and credit flits due
  // ---------------------------------------------------------------------------------------
  assign acc_lim = (i_ack_coal_count == '0) ? acc_cnt_t'(1) : i_ack_coal_count;
  assign o_ack_due   = (acc_cnt_r != '0) &&
      ((acc_cnt_r >= acc_lim) || (acc_tmr_r >= i_ack_coal_timer));
  assign o_cred_due = i_credit_flit_req && (cred_gap_r == '0);

  // Every flit started carries ACK = i_local_ack of that cycle, which already includes an
  // acceptance signalled in the same cycle.
  always_comb begin : c_ack_coal
    acc_cnt_nxt = acc_cnt_r;
    acc_tmr_nxt = acc_tmr_r;
    if (i_restart) begin
      acc_cnt_nxt = '0;
      acc_tmr_nxt = '0;
    end else begin
      if (i_local_acc && (acc_cnt_r != ACC_MAX)) acc_cnt_nxt = acc_cnt_r + acc_cnt_t'(1);
      if ((acc_cnt_r != '0) && (acc_tmr_r != TMR_MAX)) acc_tmr_nxt = acc_tmr_r + tmr_t'(1);
    end
  end

  always_comb begin : c_cred_gap
    cred_gap_nxt = cred_gap_r;
    if (i_cred_ans) begin
      cred_gap_nxt = gap_t'(CRED_GAP);
    end else if (cred_gap_r != '0) begin
      cred_gap_nxt = cred_gap_r - gap_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_cnt_r   <= '0;
      acc_tmr_r   <= '0;
      cred_gap_r  <= '0;
      cred_sent_r <= 1'b0;
    end else begin
      acc_cnt_r   <= acc_cnt_nxt;
      acc_tmr_r   <= acc_tmr_nxt;
      cred_gap_r  <= cred_gap_nxt;
      cred_sent_r <= i_cred_sent;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Credit report
  // ---------------------------------------------------------------------------------------
  // The counts a control flit carries are i_credit_cum of its start cycle (the send-time
  // bits); they go back with o_credit_flit_sent, so the credit unit measures unreturned credit
  // against what went on the wire, not against grants made while the counts and the report
  // crossed. The register holds until the next report: a report waiting for its crossing is
  // sent with the newest counts.
  always_ff @(posedge i_clk) begin
    if (i_cred_sent) begin
      cred_cum_r <= i_credit_cum;
    end
  end

  assign o_credit_flit_sent = cred_sent_r;
  assign o_credit_sent_cum  = cred_cum_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Every control flit started is reported, with the counts it carried.
  a_cred_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cred_sent |=> o_credit_flit_sent && (o_credit_sent_cum == $past(
      i_credit_cum
  )))
  else $error("gys_replay_ack: control flit not reported with its credit counts");
`endif

endmodule
