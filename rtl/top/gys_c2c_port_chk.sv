// gys_c2c_port_chk: input-protocol checks of one AXI4-Stream slave port of the block.
//
// Function: assertions only (no logic): a beat offered and not taken (TVALID high, TREADY
//           low) holds TVALID, TDATA, TKEEP, TLAST and TUSER into the next cycle. Checked only
//           while both the block's reset input i_rst_n (asynchronous, the reset the source
//           sees) and the port's domain reset i_rst_dom_n (the synchronized one, some cycles
//           later) are released: AXI4-Stream lets the source drop TVALID in the cycle the
//           reset asserts, before the domain's reset has arrived.
// Latency:  none.
// Handshakes: AXI4-Stream valid/ready, observed only.
module gys_c2c_port_chk #(
    parameter int unsigned DATA_W = 512
) (
    // Clock and the two resets of the port's domain
    input logic                i_clk,
    input logic                i_rst_n,
    input logic                i_rst_dom_n,
    // AXI4-Stream slave port, as seen at the block's pins
    input logic                i_tvalid,
    input logic                i_tready,
    input logic [  DATA_W-1:0] i_tdata,
    input logic [DATA_W/8-1:0] i_tkeep,
    input logic                i_tlast,
    input logic                i_tuser
);

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The AXI4-Stream source holds a beat until it is taken.
  a_src_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_rst_dom_n)
      i_tvalid && !i_tready |=> i_tvalid && $stable(
      i_tlast
  ) && $stable(
      i_tdata
  ) && $stable(
      i_tkeep
  ) && $stable(
      i_tuser
  ))
  else $error("gys_c2c_port_chk: ingress beat changed before it was taken");
`else
  // Synthesis: nothing to build.
  logic unused_port;
  assign unused_port = ^{i_clk, i_rst_n, i_rst_dom_n, i_tvalid, i_tready, i_tdata, i_tkeep,
                         i_tlast, i_tuser};
`endif

endmodule
