// gys_fakeram_model: simulation model of the ASAP7 one-port fake RAMs, WORDS words x BITS bits;
// the body of the macro-named models (fakeram*), which bind it to each macro's size and pins.
//
// Function:   behaviour from the macros' Liberty and LEF pin lists (clk, ce_in, we_in, addr_in,
//             wd_in, rd_out); no write mask. At a clock edge with i_ce high, i_we high writes
//             i_wd at i_addr and i_we low reads the word at i_addr onto o_rd. o_rd is undefined
//             (X) after a write or a cycle without i_ce: the model does not promise an output
//             hold, so the wrapper (gys_ram_sp) keeps its own. An unknown i_we or i_addr with
//             i_ce high corrupts the array.
//             Not for synthesis: the flow takes the macros from their Liberty and LEF.
// Latency:    read data one clock cycle after the read.
// Handshakes: none.
module gys_fakeram_model #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned BITS  = 64
) (
    // Clock
    input  logic                     i_clk,
    // Access port
    input  logic                     i_ce,
    input  logic                     i_we,
    input  logic [$clog2(WORDS)-1:0] i_addr,
    input  logic [         BITS-1:0] i_wd,
    output logic [         BITS-1:0] o_rd
);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((WORDS >= 2) && ((WORDS & (WORDS - 1)) == 0) && (BITS >= 1))) begin : g_bad_param
    $error("gys_fakeram_model: WORDS must be a power of two of at least 2, BITS at least 1");
  end

  logic [BITS-1:0] mem_r[WORDS];

  always_ff @(posedge i_clk) begin
    if (i_ce && $isunknown({i_we, i_addr})) begin
      for (int unsigned i = 0; i < WORDS; i++) begin
        mem_r[i] <= 'x;
      end
    end else if (i_ce && i_we) begin
      mem_r[i_addr] <= i_wd;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ce && (i_we === 1'b0) && !$isunknown(i_addr)) begin
      o_rd <= mem_r[i_addr];
    end else begin
      o_rd <= 'x;
    end
  end

endmodule
