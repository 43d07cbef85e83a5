// gys_credit_sent_hold: coalesces the framer's control-flit credit reports ahead of their crossing.
//
// Function:   the framer reports every non-null control flit (i_sent) and holds the counts it
//             carried (i_sent_cum) until its next report. A report that finds the crossing busy
//             (i_ready low) waits here until it frees; newer reports meanwhile merge into it, and
//             since i_sent_cum already holds the newest counts, the word that crosses is the
//             latest. The counts are cumulative, so the merged reports lose nothing: the newest
//             covers every older one. Lane clock domain, cleared by the link reset.
// Latency:    none when the crossing is free (o_valid follows i_sent); a waiting report is
//             offered until the crossing's round trip ends.
// Handshakes: i_sent a single-cycle pulse with i_sent_cum stable from it to the next; o_valid
//             and o_data to a valid/ready source port (gys_bus_sync), held until taken.
module gys_credit_sent_hold #(
    parameter int unsigned NUM_VCS = 8
) (
    // Clock and link reset (lane domain)
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // Framer's report
    input  logic                           i_sent,
    input  gys_pkg::credit_t [NUM_VCS-1:0] i_sent_cum,
    // To the crossing
    output logic                           o_valid,
    input  logic                           i_ready,
    output gys_pkg::credit_t [NUM_VCS-1:0] o_data
);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((NUM_VCS >= 1) && (NUM_VCS <= gys_cfg_pkg::MAX_VCS))) begin : g_bad_param
    $error("gys_credit_sent_hold: NUM_VCS out of range");
  end

  // ---------------------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------------------
  logic wait_r;  // a report found the crossing busy and has not crossed yet
  logic wait_nxt;

  // ---------------------------------------------------------------------------------------
  // Waiting report
  // ---------------------------------------------------------------------------------------
  assign o_valid = i_sent || wait_r;
  assign o_data  = i_sent_cum;

  always_comb begin : c_wait
    wait_nxt = o_valid && !i_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= 1'b0;
    end else begin
      wait_r <= wait_nxt;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // A report offered and not taken stays offered (valid/ready source rules).
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && !i_ready |=> o_valid)
  else $error("gys_credit_sent_hold: report withdrawn before the crossing took it");

  // The counts offered change only with a new report, which supersedes the waiting one.
  a_data_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready ##1 !i_sent |-> $stable(
      o_data
  ))
  else $error("gys_credit_sent_hold: counts changed without a report");

  a_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid))
  else $error("gys_credit_sent_hold: report valid unknown");
`endif

endmodule
