// sb_regfile: stands in for gys_regs on one end's remote port: a word memory of this end's
// 0x0000-0x7FFF with random ready and response delays. Offsets 0x7F00 and above answer err and
// change nothing. Every access served is logged, in order, for the reference model.
class sb_regfile;
  typedef struct {
    bit              write;
    bit [15:0]       addr;
    bit [31:0]       wdata;
    bit [3:0]        wstrb;
    bit [31:0]       rdata;
    bit              err;
    longint unsigned t;
  } exec_t;

  virtual sb_end_if vif;
  string name;
  bit [31:0] mem[int unsigned];
  exec_t log[$];
  int unsigned max_ready = 6;
  int unsigned max_rsp = 20;
  int unsigned p_slow = 2;  // percent of responses taking up to 400 cycles

  function new(virtual sb_end_if vif_i, string name_i);
    vif  = vif_i;
    name = name_i;
  endfunction

  static function bit [31:0] init_val(bit [15:0] addr);
    return {addr, ~addr} ^ 32'h5A3C_96E1;
  endfunction

  static function bit is_err(bit [15:0] addr);
    return addr >= 16'h7F00;
  endfunction

  function bit [31:0] peek(bit [15:0] addr);
    int unsigned a;
    a = int'(addr[14:2]);
    return mem.exists(a) ? mem[a] : init_val({addr[15:2], 2'b00});
  endfunction

  task automatic run();
    vif.rmt_req_ready = 1'b0;
    vif.rmt_rsp_valid = 1'b0;
    vif.rmt_rsp = '0;
    fork
      forever begin
        gys_reg_pkg::reg_req_t r;
        exec_t e;
        int unsigned d;
        @(posedge vif.clk);
        if (!vif.rst_n || !vif.rmt_req_valid) continue;
        d = $urandom_range(max_ready);
        repeat (d) @(posedge vif.clk);
        vif.rmt_req_ready <= 1'b1;
        @(posedge vif.clk);
        vif.rmt_req_ready <= 1'b0;
        r = vif.rmt_req;
        if (!vif.rmt_req_valid) $fatal(1, "%s: remote request withdrawn", name);
        e.write = r.write;
        e.addr  = r.addr;
        e.wdata = r.wdata;
        e.wstrb = r.wstrb;
        e.err   = is_err(r.addr);
        e.rdata = (r.write || e.err) ? '0 : peek(r.addr);
        if (r.write && !e.err) begin
          bit [31:0] v;
          v = peek(r.addr);
          for (int k = 0; k < 4; k++) if (r.wstrb[k]) v[8*k+:8] = r.wdata[8*k+:8];
          mem[int'(r.addr[14:2])] = v;
        end
        e.t = $time;
        log.push_back(e);
        d = ($urandom_range(99) < p_slow) ? $urandom_range(400) : $urandom_range(max_rsp);
        repeat (d) @(posedge vif.clk);
        vif.rmt_rsp_valid <= 1'b1;
        vif.rmt_rsp <= '{rdata: e.rdata, err: e.err};
        @(posedge vif.clk);
        vif.rmt_rsp_valid <= 1'b0;
      end
    join_none
  endtask
endclass
