// dbg_reg_driver: register-bus master of the bench (internal register bus rules).
//
// Function: one request at a time: a single-cycle req_valid strobe, then waits for exactly one
//           rsp_valid strobe (checks none comes without a request, and none is missing within
//           a timeout). rd/wr check err against the expectation given.
// Latency:  as the design answers (one or more cycles).
// Handshakes: register bus: strobe request, strobe response.
class dbg_reg_driver;

  virtual dbg_core_if vif;
  bit                 busy;
  int unsigned        n_access;

  function new(virtual dbg_core_if vif);
    this.vif = vif;
  endfunction

  // Checks that no response arrives without a request outstanding.
  task monitor();
    forever begin
      @(negedge vif.clk);
      if (vif.rst_n && vif.rsp_valid && !busy) fail("register response without a request");
    end
  endtask

  task access (bit write, int unsigned addr, bit [31:0] wdata, bit [3:0] wstrb,
               output bit [31:0] rdata, output bit err);
    int unsigned t;
    @(negedge vif.clk);
    busy = 1;
    vif.req_valid <= 1'b1;
    vif.req.write <= write;
    vif.req.addr  <= 16'(addr);
    vif.req.wdata <= wdata;
    vif.req.wstrb <= wstrb;
    @(negedge vif.clk);
    vif.req_valid <= 1'b0;
    t = 0;
    while (!vif.rsp_valid) begin
      @(negedge vif.clk);
      if (++t > 100) begin
        fail($sformatf("no register response at 0x%04x", addr));
        break;
      end
    end
    rdata = vif.rsp.rdata;
    err   = vif.rsp.err;
    n_access++;
    @(negedge vif.clk);
    busy = 0;
  endtask

  task wr(int unsigned addr, bit [31:0] data, bit exp_err = 0, bit [3:0] strb = 4'hF);
    bit [31:0] r;
    bit e;
    access (1, addr, data, strb, r, e);
    if (e != exp_err) fail($sformatf("write 0x%04x: err %0d, expected %0d", addr, e, exp_err));
  endtask

  task rd(int unsigned addr, output bit [31:0] data, input bit exp_err = 0);
    bit e;
    access (0, addr, 0, 0, data, e);
    if (e != exp_err) fail($sformatf("read 0x%04x: err %0d, expected %0d", addr, e, exp_err));
  endtask

  task rd_check(int unsigned addr, bit [31:0] exp, string what);
    bit [31:0] d;
    rd(addr, d);
    if (d != exp) fail($sformatf("%s (0x%04x): read 0x%08x, expected 0x%08x", what, addr, d, exp));
  endtask

  task rd48(int unsigned addr, output longint unsigned v);
    bit [31:0] lo, hi;
    rd(addr, lo);
    rd(addr + 4, hi);
    v = {hi[15:0], lo};
  endtask

  task cmd(int unsigned bitnum);
    wr(R_DBG_CMD, 32'(1) << bitnum);
  endtask

endclass
