// regs_env: drivers of the register-unit bench: an APB4 master (one transfer at a time, with
// the number of wait states measured and the APB4 rules checked), the far end's remote
// master on the remote port, cycle waits per domain, and the link-reset pulses. Signals are
// driven 1 ps after the rising edge and sampled at the falling edge.
class regs_env;
  virtual regs_if vif;
  regs_model m;
  int unsigned last_waits;  // wait states of the last APB transfer

  function new(virtual regs_if vif_, regs_model m_);
    vif = vif_;
    m   = m_;
  endfunction

  task apb_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk_apb);
  endtask

  task core_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk_core);
  endtask

  task lane_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk_lane);
  endtask

  // One APB4 transfer.
  task apb(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb, bit [2:0] prot,
           output bit [31:0] rdata, output bit err);
    int unsigned waits;
    @(posedge vif.clk_apb);
    #1;
    vif.psel = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite = write;
    vif.paddr = addr;
    vif.pwdata = wdata;
    vif.pstrb = write ? strb : 4'h0;
    vif.pprot = prot;
    @(posedge vif.clk_apb);
    #1;
    vif.penable = 1'b1;
    waits = 0;
    forever begin
      @(negedge vif.clk_apb);
      if (vif.pready) break;
      waits++;
      if (waits > 20000) regs_log::fail($sformatf("APB transfer at 0x%04h never completes", addr));
    end
    rdata = vif.prdata;
    err   = vif.pslverr;
    @(posedge vif.clk_apb);
    #1;
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    last_waits = waits;
    regs_log::cyc += 2 + waits;
  endtask

  task rd(bit [15:0] addr, output bit [31:0] data, output bit err);
    apb(1'b0, addr, '0, '0, 3'd0, data, err);
  endtask

  task wr(bit [15:0] addr, bit [31:0] data, output bit err, input bit [3:0] strb = 4'hF);
    bit [31:0] unused;
    apb(1'b1, addr, data, strb, 3'd0, unused, err);
  endtask

  // Read that must succeed; returns the data.
  task rd_ok(bit [15:0] addr, output bit [31:0] data);
    bit err;
    rd(addr, data, err);
    regs_log::check(!err, $sformatf("read of 0x%04h answered PSLVERR", addr));
  endtask

  task wr_ok(bit [15:0] addr, bit [31:0] data, input bit [3:0] strb = 4'hF);
    bit err;
    wr(addr, data, err, strb);
    regs_log::check(!err, $sformatf("write of 0x%04h answered PSLVERR", addr));
  endtask

  task rd_expect(bit [15:0] addr, bit [31:0] exp, string what);
    bit [31:0] d;
    rd_ok(addr, d);
    regs_log::check(d == exp, $sformatf(
                    "%s: 0x%04h read 0x%08h, expected 0x%08h", what, addr, d, exp));
  endtask

  // One remote access from the far end on the remote port (core domain).
  task rmt(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb, output bit [31:0] rdata,
           output bit err);
    int unsigned n;
    @(posedge vif.clk_core);
    #1;
    vif.rmt_req_valid = 1'b1;
    vif.rmt_req.write = write;
    vif.rmt_req.addr = addr;
    vif.rmt_req.wdata = wdata;
    vif.rmt_req.wstrb = strb;
    n = 0;
    forever begin
      @(negedge vif.clk_core);
      if (vif.rmt_req_ready) break;
      if (++n > 100000) regs_log::fail("remote request never accepted");
    end
    @(posedge vif.clk_core);
    #1;
    vif.rmt_req_valid = 1'b0;
    n = 0;
    forever begin
      @(negedge vif.clk_core);
      if (vif.rmt_rsp_valid) break;
      if (++n > 100000) regs_log::fail($sformatf("remote access to 0x%04h never answered", addr));
    end
    rdata = vif.rmt_rsp.rdata;
    err   = vif.rmt_rsp.err;
  endtask

  // Link reset of one domain for n of its cycles.
  task link_reset_core(int unsigned n);
    @(posedge vif.clk_core);
    #1 vif.link_rst_core_n = 1'b0;
    core_cycles(n);
    #1 vif.link_rst_core_n = 1'b1;
  endtask

  task link_reset_lane(int unsigned n);
    @(posedge vif.clk_lane);
    #1 vif.link_rst_lane_n = 1'b0;
    lane_cycles(n);
    #1 vif.link_rst_lane_n = 1'b1;
  endtask

  // Polls APPLY_STATUS until BUSY is low.
  task wait_apply();
    bit [31:0] d;
    int unsigned n;
    n = 0;
    do begin
      rd_ok(gys_reg_pkg::R_APPLY_STATUS, d);
      if (++n > 100) regs_log::fail("APPLY_STATUS.BUSY never falls");
    end while (d[0]);
  endtask
endclass
