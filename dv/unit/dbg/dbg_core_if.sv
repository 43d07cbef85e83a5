// dbg_core_if: core-domain signals of gys_dbg seen by the bench: register bus, core events and
// context, the AXI4 write master and the interrupt causes.
//
// Function: plain signals; the bench drives and samples them at the falling edge of clk, so
//           every value is stable around the rising edge where the design takes it.
// Latency:  none.
// Handshakes: those of the design's ports (register bus, AXI4).
interface dbg_core_if (
    input logic clk
);
  logic                                 rst_n;
  logic                                 req_valid;
  gys_reg_pkg::reg_req_t                req;
  logic                                 rsp_valid;
  gys_reg_pkg::reg_rsp_t                rsp;
  gys_evt_pkg::evt_core_t               evt;
  gys_evt_pkg::trace_ctx_core_t         ctx;
  logic                                 awvalid;
  logic                                 awready;
  logic                         [  3:0] awid;
  logic                         [ 47:0] awaddr;
  logic                         [  7:0] awlen;
  logic                         [  2:0] awsize;
  logic                         [  1:0] awburst;
  logic                         [  3:0] awcache;
  logic                         [  2:0] awprot;
  logic                                 wvalid;
  logic                                 wready;
  logic                         [127:0] wdata;
  logic                         [ 15:0] wstrb;
  logic                                 wlast;
  logic                                 bvalid;
  logic                                 bready;
  logic                         [  3:0] bid;
  logic                         [  1:0] bresp;
  gys_reg_pkg::dbg_irq_t                irq;
endinterface
