// fakeram_256x128: simulation model of an ASAP7 one-port fake RAM, 256 words x 128 bits.
// The macro's name and pins around gys_fakeram_model, which has the behaviour.
//
// Function:   synthesis binds the platform macro of this name (Liberty and LEF); this model is
//             for simulation only and is not in the synthesis file list.
// Latency:    read data one clk cycle after the read.
// Handshakes: none.
module fakeram_256x128 (
    // Clock
    input logic clk,
    // Access port
    input logic ce_in,
    input logic we_in,
    input logic [7:0] addr_in,
    input logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  gys_fakeram_model #(
      .WORDS(256),
      .BITS (128)
  ) u_model (
      .i_clk (clk),
      .i_ce  (ce_in),
      .i_we  (we_in),
      .i_addr(addr_in),
      .i_wd  (wd_in),
      .o_rd  (rd_out)
  );

endmodule
