// fakeregfile_32x46: simulation model of the ASAP7 1R1W fake register file, 32 words x 46 bits.
//
// Function:   behaviour from the macro's Liberty and LEF pin list (wclk, wen_in, waddr_in,
//             wdata_in, wmask_in, rclk, ren_in, raddr_in, rdata_out). At a wclk edge with wen_in
//             high the bits of wdata_in under wmask_in are written at waddr_in. At an rclk edge
//             with ren_in high the word at raddr_in goes to rdata_out; a read of the address
//             written at the same edge (one clock for both ports) is undefined (X), and so is
//             rdata_out after an edge without ren_in: the wrapper (gys_ram_1r1w) holds its own
//             output. An unknown enable or address corrupts the array or the read.
//             Not for synthesis: the flow takes the macro from its Liberty and LEF. The names
//             are the macro's, not the project's.
// Latency:    read data one rclk cycle after the read.
// Handshakes: none.
module fakeregfile_32x46 (
    // Write port
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in,
    // Read port
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out
);

  localparam int unsigned WORDS = 32;

  logic [45:0] mem_r[WORDS];

  always_ff @(posedge wclk) begin
    if ($isunknown({wen_in, waddr_in})) begin
      for (int unsigned i = 0; i < WORDS; i++) begin
        mem_r[i] <= 'x;
      end
    end else if (wen_in) begin
      mem_r[waddr_in] <= (wdata_in & wmask_in) | (mem_r[waddr_in] & ~wmask_in);
    end
  end

  // The collision test compares the write address of this edge: both ports run on one clock in
  // this project.
  always_ff @(posedge rclk) begin
    if ((ren_in === 1'b1) && !$isunknown(
            raddr_in
        ) && !((wen_in !== 1'b0) && (waddr_in === raddr_in))) begin
      rdata_out <= mem_r[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
