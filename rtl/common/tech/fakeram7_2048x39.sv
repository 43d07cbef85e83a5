// fakeram7_2048x39: simulation model of the ASAP7 one-port fake RAM, 2048 words x 39 bits.
//
// Function:   behaviour from the macro's Liberty and LEF pin list (clk, ce_in, we_in, addr_in,
//             wd_in, rd_out); no write mask. At a clk edge with ce_in high, we_in high writes
//             wd_in at addr_in and we_in low reads the word at addr_in onto rd_out. rd_out is
//             undefined (X) after a write or a cycle without ce_in: the model does not promise an
//             output hold, so the wrapper (gys_ram_sp) keeps its own. An unknown we_in or addr_in
//             with ce_in high corrupts the array.
//             Not for synthesis: the flow takes the macro from its Liberty and LEF. The names
//             are the macro's, not the project's.
// Latency:    read data one clk cycle after the read.
// Handshakes: none.
module fakeram7_2048x39 (
    // Clock
    input  logic        clk,
    // Access port
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  localparam int unsigned WORDS = 2048;

  logic [38:0] mem_r[WORDS];

  always_ff @(posedge clk) begin
    if (ce_in && $isunknown({we_in, addr_in})) begin
      for (int unsigned i = 0; i < WORDS; i++) begin
        mem_r[i] <= 'x;
      end
    end else if (ce_in && we_in) begin
      mem_r[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in && (we_in === 1'b0) && !$isunknown(addr_in)) begin
      rd_out <= mem_r[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
