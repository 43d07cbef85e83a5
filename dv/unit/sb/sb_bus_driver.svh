// sb_bus_driver: register-bus master of one end, as gys_regs: the SB-block port and the
// REMOTE-window port (address bit 15), one access outstanding on each.
class sb_bus_driver;
  virtual sb_end_if vif;
  string            name;

  function new(virtual sb_end_if vif_i, string name_i);
    vif  = vif_i;
    name = name_i;
  endfunction

  function void idle();
    vif.req_valid = 1'b0;
    vif.req = '0;
    vif.win_valid = 1'b0;
    vif.win_req = '0;
  endfunction

  // One access; returns the response and the cycles from request to response.
  task automatic access (input bit write, input bit [15:0] addr, input bit [31:0] wdata,
                         input bit [3:0] wstrb, output gys_reg_pkg::reg_rsp_t rsp,
                         output int unsigned cycles);
    gys_reg_pkg::reg_req_t r;
    r.write = write;
    r.addr  = addr;
    r.wdata = wdata;
    r.wstrb = wstrb;
    @(posedge vif.clk);
    if (addr[15]) begin
      vif.win_valid <= 1'b1;
      vif.win_req   <= r;
    end else begin
      vif.req_valid <= 1'b1;
      vif.req       <= r;
    end
    @(posedge vif.clk);
    vif.req_valid <= 1'b0;
    vif.win_valid <= 1'b0;
    cycles = 1;
    while (!(addr[15] ? vif.win_rsp_valid : vif.rsp_valid)) begin
      @(posedge vif.clk);
      cycles++;
    end
    rsp = addr[15] ? vif.win_rsp : vif.rsp;
  endtask

  task automatic read(input bit [15:0] addr, output bit [31:0] data, output bit err);
    gys_reg_pkg::reg_rsp_t rsp;
    int unsigned           c;
    access (1'b0, addr, '0, '0, rsp, c);
    data = rsp.rdata;
    err  = rsp.err;
  endtask

  task automatic write(input bit [15:0] addr, input bit [31:0] data, output bit err);
    gys_reg_pkg::reg_rsp_t rsp;
    int unsigned           c;
    access (1'b1, addr, data, 4'hF, rsp, c);
    err = rsp.err;
  endtask
endclass
