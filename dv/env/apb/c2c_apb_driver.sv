// c2c_apb_driver: APB4 requester on one gys_c2c's register port. Between transfers it waits a
// random number of idle cycles (zero gives back-to-back transfers: PSEL stays high and the
// next setup phase follows the access phase at once) and drives random values on the address
// and data while PSEL is low, so that a slave that samples them unselected is caught. Calls
// are serialized: several test processes may share one driver.
class c2c_apb_driver;
  virtual c2c_apb_if vif;
  string name;
  int unsigned idle_max;  // idle cycles between transfers: 0 .. idle_max
  int unsigned back_to_back_pct;  // chance of no idle cycle at all
  int unsigned max_waits;  // an access that waits longer fails the test
  longint unsigned n_xfers;
  bit busy;  // a transfer is in progress (callers take turns at the clock edge)

  function new(virtual c2c_apb_if vif, string name);
    this.vif = vif;
    this.name = name;
    idle_max = 3;
    back_to_back_pct = 30;
    // The remote window waits for the far end or the remote timeout (65535 core cycles at
    // reset, about 13,000 APB cycles); twice that is a hung slave.
    max_waits = 30_000;
    n_xfers = 0;
    busy = 1'b0;
  endfunction

  task automatic idle_signals();
    vif.psel    <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite  <= 1'($urandom());
    vif.paddr   <= 16'($urandom());
    vif.pwdata  <= $urandom();
    vif.pstrb   <= 4'($urandom());
    vif.pprot   <= 3'($urandom());
  endtask

  // One transfer. With no idle cycle the setup phase is driven at once: right after the last
  // edge of the previous transfer that is a back-to-back transfer (the nonblocking updates of
  // the same time step replace the return to idle); at any other time the bus is idle and the
  // setup phase lasts until the next edge. Nonblocking updates keep a call made at an APB edge
  // (from another clock's process) away from what the design samples at that edge.
  task automatic xfer(c2c_apb_xfer x);
    int unsigned idle;
    // Processes run one at a time, so the first to find the bus free takes it before another
    // checks; the others look again at the next edge.
    while (busy) @(vif.cb);
    busy = 1'b1;
    idle = 0;
    if (($urandom() % 100) >= back_to_back_pct) idle = 1 + ($urandom() % (idle_max + 1));
    if (idle != 0) begin
      idle_signals();
      repeat (idle) @(vif.cb);
    end
    // Setup phase
    vif.psel    <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite  <= x.write;
    vif.paddr   <= x.addr;
    vif.pwdata  <= x.write ? x.wdata : 32'($urandom());
    vif.pstrb   <= x.write ? x.strb : 4'h0;
    vif.pprot   <= x.prot;
    @(vif.cb);
    // Access phase: held until PREADY
    vif.penable <= 1'b1;
    x.waits = 0;
    forever begin
      @(vif.cb);
      if (vif.cb.pready === 1'b1) break;
      x.waits++;
      if (x.waits > max_waits) begin
        $fatal(1, "%s: no PREADY after %0d wait states: %s", name, x.waits, x.sprint());
      end
    end
    x.rdata  = vif.cb.prdata;
    x.slverr = vif.cb.pslverr;
    x.t_end  = $realtime;
    // The bus stays selected only when the next transfer follows at once; otherwise it goes
    // idle here (the next call decides; a caller that stops leaves it idle).
    vif.penable <= 1'b0;
    vif.psel    <= 1'b0;
    n_xfers++;
    busy = 1'b0;
  endtask

  task automatic write(logic [15:0] addr, logic [31:0] data, output logic slverr,
                       input logic [3:0] strb = 4'hF, input logic [2:0] prot = 3'd0);
    c2c_apb_xfer x;
    x = new();
    x.write = 1;
    x.addr = addr;
    x.wdata = data;
    x.strb = strb;
    x.prot = prot;
    xfer(x);
    slverr = x.slverr;
  endtask

  task automatic read(logic [15:0] addr, output logic [31:0] data, output logic slverr,
                      input logic [2:0] prot = 3'd0);
    c2c_apb_xfer x;
    x = new();
    x.write = 0;
    x.addr = addr;
    x.strb = 4'h0;
    x.prot = prot;
    xfer(x);
    data   = x.rdata;
    slverr = x.slverr;
  endtask
endclass
