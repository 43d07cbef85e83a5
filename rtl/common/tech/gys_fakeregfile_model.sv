// gys_fakeregfile_model: simulation model of the ASAP7 1R1W fake register files, WORDS words x
// BITS bits; the body of the macro-named models (fakeregfile*), which bind it to each macro's
// size and pins.
//
// Function:   behaviour from the macros' Liberty and LEF pin lists (wclk, wen_in, waddr_in,
//             wdata_in, wmask_in, rclk, ren_in, raddr_in, rdata_out). At an i_wclk edge with
//             i_wen high the bits of i_wdata under i_wmask are written at i_waddr. At an i_rclk
//             edge with i_ren high the word at i_raddr goes to o_rdata; a read of the address
//             written at the same edge (one clock for both ports) is undefined (X), and so is
//             o_rdata after an edge without i_ren: the wrapper (gys_ram_1r1w) holds its own
//             output. An unknown enable or address corrupts the array or the read.
//             Not for synthesis: the flow takes the macros from their Liberty and LEF.
// Latency:    read data one i_rclk cycle after the read.
// Handshakes: none.
module gys_fakeregfile_model #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned BITS  = 64
) (
    // Write port
    input  logic                     i_wclk,
    input  logic                     i_wen,
    input  logic [$clog2(WORDS)-1:0] i_waddr,
    input  logic [         BITS-1:0] i_wdata,
    input  logic [         BITS-1:0] i_wmask,
    // Read port
    input  logic                     i_rclk,
    input  logic                     i_ren,
    input  logic [$clog2(WORDS)-1:0] i_raddr,
    output logic [         BITS-1:0] o_rdata
);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if (!((WORDS >= 2) && ((WORDS & (WORDS - 1)) == 0) && (BITS >= 1))) begin : g_bad_param
    $error("gys_fakeregfile_model: WORDS must be a power of two of at least 2, BITS at least 1");
  end

  logic [BITS-1:0] mem_r[WORDS];

  always_ff @(posedge i_wclk) begin
    if ($isunknown({i_wen, i_waddr})) begin
      for (int unsigned i = 0; i < WORDS; i++) begin
        mem_r[i] <= 'x;
      end
    end else if (i_wen) begin
      mem_r[i_waddr] <= (i_wdata & i_wmask) | (mem_r[i_waddr] & ~i_wmask);
    end
  end

  // The collision test compares the write address of this edge: both ports run on one clock in
  // this project.
  always_ff @(posedge i_rclk) begin
    if ((i_ren === 1'b1) && !$isunknown(
            i_raddr
        ) && !((i_wen !== 1'b0) && (i_waddr === i_raddr))) begin
      o_rdata <= mem_r[i_raddr];
    end else begin
      o_rdata <= 'x;
    end
  end

endmodule
