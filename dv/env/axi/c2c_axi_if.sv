// c2c_axi_if: the AXI4 write-master port of one gys_c2c (trace drain) in that end's core
// clock, with the end's block reset. Clocking block cb samples one step before the clock edge;
// the slave model drives its READY and B signals with nonblocking assignments right after the
// edge.
`timescale 1ps / 1fs
interface c2c_axi_if (
    input logic clk
);
  logic         awvalid;
  logic         awready;
  logic [  3:0] awid;
  logic [ 47:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         wvalid;
  logic         wready;
  logic [127:0] wdata;
  logic [ 15:0] wstrb;
  logic         wlast;
  logic         bvalid;
  logic         bready;
  logic [  3:0] bid;
  logic [  1:0] bresp;
  logic         rst_n;  // the end's block reset: the slave ignores the port while it is low

  clocking cb @(posedge clk);
    default input #1step;
    input awvalid, awready, awid, awaddr, awlen, awsize, awburst, awcache, awprot;
    input wvalid, wready, wdata, wstrb, wlast, bvalid, bready, bid, bresp;
  endclocking

  initial begin
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
  end
endinterface
