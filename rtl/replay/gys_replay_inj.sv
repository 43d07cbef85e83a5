// gys_replay_inj: one-shot error-injection arms of gys_replay (lane clock, link reset).
//
// Function:   NUM one-shots. A pulse on i_inj[k] arms one-shot k; while armed, o_armed[k] is
//             high and the owner alters the next eligible item; i_act[k] (the owner's eligible
//             item in this cycle, only looked at while armed) disarms it and gives one
//             o_evt[k] pulse. A pulse while armed, or in the cycle the one-shot acts, merges
//             with the armed injection: one alteration, one event. The link reset disarms.
// Latency:    armed the cycle after the pulse; o_evt one cycle after the act.
// Handshakes: none; i_inj and o_evt are single-cycle pulses.
module gys_replay_inj #(
    parameter int unsigned NUM = 4
) (
    // Clock and reset (link reset)
    input  logic           i_clk,
    input  logic           i_rst_n,
    // Requests and the owner's eligible items
    input  logic [NUM-1:0] i_inj,
    input  logic [NUM-1:0] i_act,
    // Armed one-shots and done events
    output logic [NUM-1:0] o_armed,
    output logic [NUM-1:0] o_evt
);

  logic [NUM-1:0] armed_r;
  logic [NUM-1:0] armed_nxt;
  logic [NUM-1:0] done;
  logic [NUM-1:0] evt_r;

  assign done = armed_r & i_act;

  always_comb begin : c_arm
    // A request in the act cycle merges with the injection being done.
    armed_nxt = (armed_r & ~done) | (i_inj & ~done);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= '0;
      evt_r   <= '0;
    end else begin
      armed_r <= armed_nxt;
      evt_r   <= done;
    end
  end

  assign o_armed = armed_r;
  assign o_evt   = evt_r;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // An event only for an armed one-shot, and the one-shot is clear after it.
  a_evt_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((o_evt & ~$past(armed_r)) == '0))
  else $error("gys_replay_inj: event without an armed injection");
  a_disarm :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((o_evt & armed_r) == '0))
  else $error("gys_replay_inj: one-shot still armed after its event");
`endif

endmodule
