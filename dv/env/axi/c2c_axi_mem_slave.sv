// c2c_axi_mem_slave: AXI4 write slave with a byte memory on one end's trace master. READY of
// AW and W and the B response come after random delays (backpressure in percent per cycle);
// the response of a burst is chosen by its start address: SLVERR inside [slverr_lo, slverr_hi),
// DECERR inside [decerr_lo, decerr_hi), OKAY elsewhere, and only an OKAY burst writes memory
// (byte lanes by WSTRB). Write data may come before or after its address: beats wait in a
// queue and are matched to addresses in order. Protocol checks at every edge: VALID held
// until READY with the payload stable; AWSIZE of the 128-bit bus (4), AWBURST INCR; the burst
// within one 4 KB page and its address on a 16-byte boundary; WLAST on the AWLEN-th beat and
// no other; WSTRB of whole beats (all ones: the drain writes whole entries); BREADY answered
// in order. Every burst is logged for the scoreboard, which compares counts as well as data.
// While the end's block reset is low (and for a few cycles after it, until the design's reset
// synchronizer lets go) the port is ignored and every burst in progress is forgotten: VALIDs
// of the master hold power-up values until the reset reaches them.
class c2c_axi_mem_slave;
  virtual c2c_axi_if vif;
  string name;
  logic [7:0] mem[logic [47:0]];
  int unsigned aw_stall_pct;
  int unsigned w_stall_pct;
  int unsigned b_delay_max;
  logic [47:0] slverr_lo, slverr_hi, decerr_lo, decerr_hi;
  c2c_axi_burst bursts[$];  // completed (response accepted), in order
  c2c_axi_burst aw_q[$];  // address accepted, data not complete
  logic [127:0] w_data_q[$];  // beats accepted before their address
  logic [15:0] w_strb_q[$];
  bit w_last_q[$];
  c2c_axi_burst b_q[$];  // data complete, response pending
  longint unsigned n_okay, n_slverr, n_decerr, n_beats_okay;
  bit stop_on_error;

  function new(virtual c2c_axi_if vif, string name);
    this.vif = vif;
    this.name = name;
    aw_stall_pct = 30;
    w_stall_pct = 30;
    b_delay_max = 8;
    slverr_lo = '1;
    slverr_hi = '1;
    decerr_lo = '1;
    decerr_hi = '1;
    n_okay = 0;
    n_slverr = 0;
    n_decerr = 0;
    n_beats_okay = 0;
    quiet = RESET_CYCLES;
  endfunction

  localparam int unsigned RESET_CYCLES = 8;
  int unsigned quiet;  // cycles left to ignore after a reset

  // True while the port is to be ignored; forgets the bursts in progress.
  function bit in_reset();
    if (vif.rst_n !== 1'b1) begin
      quiet = RESET_CYCLES;
      aw_q.delete();
      w_data_q.delete();
      w_strb_q.delete();
      w_last_q.delete();
      b_q.delete();
      return 1;
    end
    if (quiet != 0) begin
      quiet--;
      return 1;
    end
    return 0;
  endfunction

  function void clear();
    mem.delete();
    bursts.delete();
    aw_q.delete();
    w_data_q.delete();
    w_strb_q.delete();
    w_last_q.delete();
    b_q.delete();
    n_okay = 0;
    n_slverr = 0;
    n_decerr = 0;
    n_beats_okay = 0;
  endfunction

  function logic [1:0] resp_for(logic [47:0] a);
    if ((a >= slverr_lo) && (a < slverr_hi)) return 2'b10;
    if ((a >= decerr_lo) && (a < decerr_hi)) return 2'b11;
    return 2'b00;
  endfunction

  task automatic run();
    fork
      aw_channel();
      w_channel();
      b_channel();
    join_none
  endtask

  task automatic aw_channel();
    bit held;
    logic [47:0] h_addr;
    logic [7:0] h_len;
    held = 0;
    vif.awready <= 1'b0;
    forever begin
      @(vif.cb);
      if (in_reset()) begin
        held = 0;
        vif.awready <= 1'b0;
        continue;
      end
      if (vif.cb.awvalid === 1'b1) begin
        if (held && ((vif.cb.awaddr !== h_addr) || (vif.cb.awlen !== h_len))) begin
          $fatal(1, "%s: AW changed while waiting for AWREADY: 0x%012h len %0d, was 0x%012h", name,
                 vif.cb.awaddr, vif.cb.awlen, h_addr);
        end
        if (vif.cb.awready === 1'b1) begin
          c2c_axi_burst b;
          b = new();
          b.addr = vif.cb.awaddr;
          b.len = vif.cb.awlen;
          b.id = vif.cb.awid;
          b.t_aw = $realtime;
          if (vif.cb.awsize !== 3'd4)
            $fatal(1, "%s: AWSIZE %0d, not 16 bytes", name, vif.cb.awsize);
          if (vif.cb.awburst !== 2'b01)
            $fatal(1, "%s: AWBURST %0d, not INCR", name, vif.cb.awburst);
          if (b.addr[3:0] != 0) $fatal(1, "%s: AWADDR 0x%012h not 16-byte aligned", name, b.addr);
          if ((b.addr[11:0] + 16 * (b.len + 1)) > 4096) begin
            $fatal(1, "%s: burst at 0x%012h of %0d beats crosses a 4 KB boundary", name, b.addr,
                   b.len + 1);
          end
          aw_q.push_back(b);
          held = 0;
          match_w();
        end else begin
          held   = 1;
          h_addr = vif.cb.awaddr;
          h_len  = vif.cb.awlen;
        end
      end else if (held) begin
        $fatal(1, "%s: AWVALID dropped before AWREADY (0x%012h)", name, h_addr);
      end
      vif.awready <= (($urandom() % 100) >= aw_stall_pct);
    end
  endtask

  task automatic w_channel();
    bit held;
    logic [127:0] h_data;
    logic [15:0] h_strb;
    logic h_last;
    held = 0;
    vif.wready <= 1'b0;
    forever begin
      @(vif.cb);
      if (quiet != 0 || vif.rst_n !== 1'b1) begin
        held = 0;
        vif.wready <= 1'b0;
        continue;
      end
      if (vif.cb.wvalid === 1'b1) begin
        if (held && ((vif.cb.wdata !== h_data) || (vif.cb.wstrb !== h_strb) ||
                     (vif.cb.wlast !== h_last))) begin
          $fatal(1, "%s: W changed while waiting for WREADY", name);
        end
        if (vif.cb.wready === 1'b1) begin
          if (vif.cb.wstrb !== 16'hFFFF)
            $fatal(1, "%s: WSTRB 0x%04h, not a whole beat", name, vif.cb.wstrb);
          w_data_q.push_back(vif.cb.wdata);
          w_strb_q.push_back(vif.cb.wstrb);
          w_last_q.push_back(vif.cb.wlast);
          held = 0;
          match_w();
        end else begin
          held   = 1;
          h_data = vif.cb.wdata;
          h_strb = vif.cb.wstrb;
          h_last = vif.cb.wlast;
        end
      end else if (held) begin
        $fatal(1, "%s: WVALID dropped before WREADY", name);
      end
      vif.wready <= (($urandom() % 100) >= w_stall_pct);
    end
  endtask

  // Gives waiting beats to the oldest address phase; a burst with all its beats moves to the
  // response queue. WLAST must mark exactly the AWLEN-th beat.
  function void match_w();
    while ((aw_q.size() != 0) && (w_data_q.size() != 0)) begin
      c2c_axi_burst b;
      bit last;
      b = aw_q[0];
      b.data.push_back(w_data_q.pop_front());
      b.strb.push_back(w_strb_q.pop_front());
      last = w_last_q.pop_front();
      if (last != (b.data.size() == b.len + 1)) begin
        $fatal(1, "%s: WLAST %0d on beat %0d of a %0d-beat burst at 0x%012h", name, last,
               b.data.size(), b.len + 1, b.addr);
      end
      if (last) begin
        b.resp = resp_for(b.addr);
        if (b.resp == 2'b00) begin
          for (int i = 0; i < b.data.size(); i++) begin
            for (int k = 0; k < 16; k++) begin
              if (b.strb[i][k]) mem[b.addr+48'(16*i+k)] = b.data[i][8*k+:8];
            end
          end
        end
        b_q.push_back(aw_q.pop_front());
      end
    end
  endfunction

  task automatic b_channel();
    vif.bvalid <= 1'b0;
    forever begin
      c2c_axi_burst b;
      @(vif.cb);
      if ((b_q.size() == 0) || (quiet != 0) || (vif.rst_n !== 1'b1)) continue;
      repeat ($urandom() % (b_delay_max + 1)) @(vif.cb);
      b = b_q.pop_front();
      vif.bvalid <= 1'b1;
      vif.bid <= b.id;
      vif.bresp <= b.resp;
      do @(vif.cb); while ((vif.cb.bready !== 1'b1) && (vif.rst_n === 1'b1));
      if (vif.rst_n !== 1'b1) begin
        vif.bvalid <= 1'b0;
        continue;
      end
      vif.bvalid <= 1'b0;
      b.t_b = $realtime;
      case (b.resp)
        2'b00: begin
          n_okay++;
          n_beats_okay += b.len + 1;
        end
        2'b10:   n_slverr++;
        default: n_decerr++;
      endcase
      bursts.push_back(b);
    end
  endtask

  // The 16 bytes of memory at a, unknown where nothing was written.
  function logic [127:0] entry(logic [47:0] a);
    logic [127:0] v;
    for (int k = 0; k < 16; k++) v[8*k+:8] = mem.exists(a + 48'(k)) ? mem[a+48'(k)] : 8'hxx;
    return v;
  endfunction

  function void dump();
    foreach (bursts[i]) $display("%s: %0d: %s", name, i, bursts[i].sprint());
  endfunction

  // Every burst fully answered: nothing waits for data or a response.
  function void check_idle();
    if ((aw_q.size() != 0) || (b_q.size() != 0) || (w_data_q.size() != 0)) begin
      $fatal(1, "%s: not idle: %0d addresses without data, %0d beats without address, %s", name,
             aw_q.size(), w_data_q.size(), $sformatf("%0d responses pending", b_q.size()));
    end
  endfunction
endclass
