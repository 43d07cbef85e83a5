// dbg_lane_if: lane-domain inputs of gys_dbg driven by the bench: lane events, lane trace
// context and ACK round-trip samples.
//
// Function: plain signals driven at the falling edge of clk.
// Latency:  none.
// Handshakes: none (pulses).
interface dbg_lane_if (
    input logic clk
);
  logic                                rst_n;
  logic                                clk_stop;  // the bench's lane clock holds while high
  gys_evt_pkg::evt_lane_t              evt;
  gys_evt_pkg::trace_ctx_lane_t        ctx;
  logic                                rtt_valid;
  logic                         [15:0] rtt;
endinterface
