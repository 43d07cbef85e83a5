// c2c_apb_if: the APB4 register port of one gys_c2c and its three level interrupt outputs.
// Clocking block cb samples one step before the APB clock edge, so the classes see what the
// design saw at that edge; the driver updates its signals with nonblocking assignments right
// after the edge. The interrupt outputs are in the core clock and are read as levels.
`timescale 1ps / 1fs
interface c2c_apb_if (
    input logic clk
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  logic        irq_err;
  logic        irq_link;
  logic        irq_dbg;

  clocking cb @(posedge clk);
    default input #1step;
    input psel, penable, pwrite, paddr, pwdata, pstrb, pprot, pready, prdata, pslverr;
  endclocking

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end
endinterface
