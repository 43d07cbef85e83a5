// fakeram7_2048x39: simulation model of an ASAP7 one-port fake RAM, 2048 words x 39 bits.
// The macro's name and pins around gys_fakeram_model, which has the behaviour.
//
// Function:   synthesis binds the platform macro of this name (Liberty and LEF); this model is
//             for simulation only and is not in the synthesis file list.
// Latency:    read data one clk cycle after the read.
// Handshakes: none.
module fakeram7_2048x39 (
    // Clock
    input logic clk,
    // Access port
    input logic ce_in,
    input logic we_in,
    input logic [10:0] addr_in,
    input logic [38:0] wd_in,
    output logic [38:0] rd_out
);

  gys_fakeram_model #(
      .WORDS(2048),
      .BITS (39)
  ) u_model (
      .i_clk (clk),
      .i_ce  (ce_in),
      .i_we  (we_in),
      .i_addr(addr_in),
      .i_wd  (wd_in),
      .o_rd  (rd_out)
  );

endmodule
