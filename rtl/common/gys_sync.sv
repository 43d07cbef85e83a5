// gys_sync: multi-flop level synchronizer (technology wrapper).
//
// Function:   brings each bit of i_d into the i_clk domain through STAGES flops. The bits are
//             independent of each other, so use it only for levels that stay stable for several
//             i_clk cycles or for gray-coded values in which one bit changes at a time.
//             This body is a behavioural model: a chip build replaces it with the library
//             synchronizer cell (one cell per bit, STAGES flops each).
// Latency:    STAGES i_clk cycles from a stable i_d to o_q, plus up to one cycle of sampling
//             uncertainty when i_d changes close to an i_clk edge.
// Handshakes: none. i_d may come from any clock domain; o_q is synchronous to i_clk.
// Reset:      synchronous, active low: every stage loads RESET_VAL. The reset input may be tied
//             high when the chain must not be reset (reset synchronizer, gys_rst_sync).
module gys_sync #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VAL = '0
) (
    // Clock and reset, i_clk domain
    input  logic             i_clk,
    input  logic             i_rst_n,
    // Input from another clock domain
    input  logic [WIDTH-1:0] i_d,
    // Synchronized output, i_clk domain
    output logic [WIDTH-1:0] o_q
);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!(STAGES >= 2)) begin : g_bad_param
    $error("gys_sync: STAGES must be at least 2");
  end
  if (!(WIDTH >= 1)) begin : g_bad_width
    $error("gys_sync: WIDTH must be at least 1");
  end

  // ---------------------------------------------------------------------------------------
  // Synchronizer chain: stage 0 samples the asynchronous input and may go metastable; the
  // following stages give it STAGES-1 cycles to resolve before o_q is used.
  // ---------------------------------------------------------------------------------------
  // meta_r is the stage that samples the other domain: the block's timing constraints find the
  // crossing by that name.
  logic [ WIDTH-1:0]            meta_r;
  logic [STAGES-2:0][WIDTH-1:0] sync_r;  // stages 1 to STAGES-1
  logic [STAGES-2:0][WIDTH-1:0] sync_nxt;

  always_comb begin : c_shift
    sync_nxt[0] = meta_r;
    for (int unsigned s = 1; s < STAGES - 1; s++) begin
      sync_nxt[s] = sync_r[s-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meta_r <= RESET_VAL;
      sync_r <= {(STAGES - 1) {RESET_VAL}};
    end else begin
      meta_r <= i_d;
      sync_r <= sync_nxt;
    end
  end

  assign o_q = sync_r[STAGES-2];

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The output is a known level once out of reset (catches an undriven chain in a four-state
  // simulation). Shift-history checks are left out on purpose: the chain may run with its
  // reset tied high, and sampled history before the first edge is the power-up value.
  a_known_out :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_q))
  else $error("gys_sync: output unknown out of reset");
`endif

endmodule
