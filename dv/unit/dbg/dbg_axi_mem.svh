// dbg_axi_mem: AXI4 write slave memory of the bench with random back-pressure and checks.
//
// Function: AWREADY and WREADY are random (ready_pct); W beats may come before or after their
//           AW and are matched to AWs in order. Checks each AW (AWSIZE 16 bytes, INCR,
//           aligned, at most 16 beats, within one 4 KB page, the ID) and each beat (WSTRB all
//           ones, WLAST exactly on the AWLEN-th beat). A complete burst is written into the
//           memory and answered after a random delay, in order: DECERR if any of its beats is
//           in [dec_lo, dec_hi), else SLVERR if in [slv_lo, slv_hi), else OKAY. Logs every AW,
//           the most writes outstanding, the beats and the cycles with a beat.
// Latency:  B at least one cycle after the last beat and the AW.
// Handshakes: AXI4 AW, W, B; the design's BREADY is honoured.
class dbg_axi_mem;

  typedef struct packed {
    longint unsigned addr;
    int unsigned     len;
  } aw_t;

  virtual dbg_core_if vif;
  bit [127:0] mem[longint unsigned];
  aw_t aw_q[$];
  bit [128:0] w_q[$];  // {last, data}
  bit [1:0] b_q[$];
  longint unsigned b_due[$];
  aw_t aw_log[$];
  int unsigned ready_pct;
  int unsigned b_delay_max;
  longint unsigned slv_lo, slv_hi, dec_lo, dec_hi;
  int unsigned n_slverr, n_decerr;
  int unsigned outstanding, max_outstanding;
  longint unsigned beats;
  longint unsigned cyc;
  longint unsigned first_beat_cyc, last_beat_cyc;

  function new(virtual dbg_core_if vif);
    this.vif    = vif;
    ready_pct   = 100;
    b_delay_max = 0;
    clear_errors();
  endfunction

  function void clear_errors();
    slv_lo = 0;
    slv_hi = 0;
    dec_lo = 0;
    dec_hi = 0;
  endfunction

  function bit [1:0] resp_of(aw_t a);
    bit [1:0] r;
    r = 2'b00;
    for (int i = 0; i <= a.len; i++) begin
      longint unsigned x;
      x = a.addr + 16 * i;
      if (x >= dec_lo && x < dec_hi) return 2'b11;
      if (x >= slv_lo && x < slv_hi) r = 2'b10;
    end
    return r;
  endfunction

  // Matches the head AW with its beats once all have arrived.
  function void match();
    while (aw_q.size() != 0 && w_q.size() > aw_q[0].len) begin
      aw_t a;
      bit [1:0] r;
      a = aw_q.pop_front();
      for (int i = 0; i <= a.len; i++) begin
        bit [128:0] w;
        w = w_q.pop_front();
        if (w[128] != (i == a.len))
          fail($sformatf("WLAST on beat %0d of a %0d-beat burst at 0x%0h", i, a.len + 1, a.addr));
        mem[a.addr+16*i] = w[127:0];
      end
      r = resp_of(a);
      if (r == 2'b10) n_slverr++;
      if (r == 2'b11) n_decerr++;
      b_q.push_back(r);
      b_due.push_back(cyc + 1 + $urandom_range(b_delay_max));
    end
  endfunction

  task run();
    vif.awready = 0;
    vif.wready  = 0;
    vif.bvalid  = 0;
    vif.bresp   = 0;
    vif.bid     = 0;
    forever begin
      @(negedge vif.clk);
      cyc++;
      if (!vif.rst_n) continue;
      // B: the handshake of the previous cycle, then the next response.
      if (vif.bvalid && vif.bready) begin
        void'(b_q.pop_front());
        void'(b_due.pop_front());
        outstanding--;
      end
      vif.bvalid  = (b_q.size() != 0) && (b_due[0] <= cyc) && ($urandom_range(99) < ready_pct);
      vif.bresp   = (b_q.size() != 0) ? b_q[0] : 2'b00;
      // AW and W: ready for the coming edge, then the handshakes at that edge.
      vif.awready = ($urandom_range(99) < ready_pct);
      vif.wready  = ($urandom_range(99) < ready_pct);
      if (vif.awvalid && vif.awready) begin
        aw_t a;
        a.addr = vif.awaddr;
        a.len  = vif.awlen;
        if (vif.awsize != 3'd4) fail("AWSIZE is not 16 bytes");
        if (vif.awburst != 2'b01) fail("AWBURST is not INCR");
        if (vif.awlen > 15) fail("AWLEN above 15");
        if (vif.awaddr[3:0] != 0) fail("AWADDR not 16-byte aligned");
        if ((a.addr % 4096) + 16 * (a.len + 1) > 4096)
          fail($sformatf("burst at 0x%0h of %0d beats crosses 4 KB", a.addr, a.len + 1));
        aw_q.push_back(a);
        aw_log.push_back(a);
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end
      if (vif.wvalid && vif.wready) begin
        if (vif.wstrb != '1) fail("WSTRB not all ones");
        w_q.push_back({vif.wlast, vif.wdata});
        if (beats == 0) first_beat_cyc = cyc;
        last_beat_cyc = cyc;
        beats++;
      end
      match();
    end
  endtask

endclass
