// fakeregfile_64x64: simulation model of an ASAP7 1R1W fake register file, 64 words x
// 64 bits. The macro's name and pins around gys_fakeregfile_model, which has the
// behaviour.
//
// Function:   synthesis binds the platform macro of this name (Liberty and LEF); this model is
//             for simulation only and is not in the synthesis file list.
// Latency:    read data one rclk cycle after the read.
// Handshakes: none.
module fakeregfile_64x64 (
    // Write port
    input logic wclk,
    input logic wen_in,
    input logic [5:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in,
    // Read port
    input logic rclk,
    input logic ren_in,
    input logic [5:0] raddr_in,
    output logic [63:0] rdata_out
);

  gys_fakeregfile_model #(
      .WORDS(64),
      .BITS (64)
  ) u_model (
      .i_wclk (wclk),
      .i_wen  (wen_in),
      .i_waddr(waddr_in),
      .i_wdata(wdata_in),
      .i_wmask(wmask_in),
      .i_rclk (rclk),
      .i_ren  (ren_in),
      .i_raddr(raddr_in),
      .o_rdata(rdata_out)
  );

endmodule
