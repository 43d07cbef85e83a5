// c2c_apb_monitor: watches one APB4 register port and checks the protocol at every APB clock
// edge: PENABLE only with PSEL; a setup phase (PSEL, PENABLE low) is followed by an access
// phase with the same address, direction, protection, and for writes data and strobes; those
// stay stable while PREADY is low; PENABLE falls after the completing cycle; PSLVERR is high
// only together with PREADY; PREADY, PSLVERR and read data are known when a transfer
// completes. It also checks that the APB-domain blocks (GEN, TUNE, TSTAB, INJ) answer
// without a wait state, and keeps every completed transfer for the scoreboards, which compare
// its count with the driver's.
class c2c_apb_monitor;
  virtual c2c_apb_if vif;
  string name;
  c2c_apb_xfer seen[$];
  longint unsigned n_xfers;
  longint unsigned n_errors;  // PSLVERR responses
  longint unsigned n_waits;  // wait states in all
  bit keep;  // keep the transfers in seen[]

  function new(virtual c2c_apb_if vif, string name);
    this.vif = vif;
    this.name = name;
    n_xfers = 0;
    n_errors = 0;
    n_waits = 0;
    keep = 1;
  endfunction

  // The blocks whose storage is in the APB domain: PREADY in the first access cycle.
  static function bit no_wait_block(logic [15:0] a);
    return (a < 16'h0300) || ((a >= 16'h0600) && (a < 16'h0700));
  endfunction

  task automatic run();
    fork
      watch();
    join_none
  endtask

  task automatic watch();
    bit p_sel, p_en, p_rdy, p_wr;
    logic [15:0] p_addr;
    logic [31:0] p_wdata;
    logic [3:0] p_strb;
    logic [2:0] p_prot;
    int unsigned waits;
    p_sel = 0;
    p_en  = 0;
    p_rdy = 0;
    waits = 0;
    forever begin
      bit sel, en, rdy, wr;
      logic [15:0] addr;
      logic [31:0] wdata;
      logic [ 3:0] strb;
      logic [ 2:0] prot;
      @(vif.cb);
      if ($isunknown({vif.cb.psel, vif.cb.penable})) $fatal(1, "%s: PSEL or PENABLE unknown", name);
      sel = vif.cb.psel;
      en = vif.cb.penable;
      wr = vif.cb.pwrite;
      addr = vif.cb.paddr;
      wdata = vif.cb.pwdata;
      strb = vif.cb.pstrb;
      prot = vif.cb.pprot;
      rdy = 0;
      if (en && !sel) $fatal(1, "%s: PENABLE without PSEL", name);
      if (sel && en && (!p_sel || (p_en && p_rdy))) begin
        $fatal(1, "%s: access phase without a setup phase (address 0x%04h)", name, addr);
      end
      if (p_sel && !p_en && !(sel && en)) begin
        $fatal(1, "%s: setup phase of 0x%04h not followed by an access phase", name, p_addr);
      end
      if (p_sel && p_en && !p_rdy && !(sel && en)) begin
        $fatal(1, "%s: transfer to 0x%04h abandoned before PREADY", name, p_addr);
      end
      if (sel && p_sel && !(p_en && p_rdy)) begin
        if ((wr !== p_wr) || (addr !== p_addr) || (prot !== p_prot) ||
            (wr && ((wdata !== p_wdata) || (strb !== p_strb)))) begin
          $fatal(1, "%s: transfer to 0x%04h changed its controls or data before PREADY", name,
                 p_addr);
        end
      end
      if (sel && en) begin
        if ($isunknown(vif.cb.pready)) $fatal(1, "%s: PREADY unknown at 0x%04h", name, addr);
        rdy = vif.cb.pready;
        if (!rdy && (vif.cb.pslverr === 1'b1)) begin
          $fatal(1, "%s: PSLVERR without PREADY at 0x%04h", name, addr);
        end
        if (!rdy) begin
          waits++;
        end else begin
          c2c_apb_xfer x;
          if ($isunknown(vif.cb.pslverr)) $fatal(1, "%s: PSLVERR unknown at 0x%04h", name, addr);
          if (!wr && !vif.cb.pslverr && $isunknown(vif.cb.prdata)) begin
            $fatal(1, "%s: read data unknown at 0x%04h: %h", name, addr, vif.cb.prdata);
          end
          if (no_wait_block(addr) && (waits != 0)) begin
            $fatal(1, "%s: %0d wait states at 0x%04h, an APB-domain block", name, waits, addr);
          end
          x = new();
          x.write = wr;
          x.addr = addr;
          x.wdata = wdata;
          x.strb = strb;
          x.prot = prot;
          x.rdata = vif.cb.prdata;
          x.slverr = vif.cb.pslverr;
          x.waits = waits;
          x.t_end = $realtime;
          if (keep) seen.push_back(x);
          n_xfers++;
          n_waits += waits;
          if (x.slverr) n_errors++;
          waits = 0;
        end
      end
      p_sel = sel;
      p_en = en;
      p_rdy = rdy;
      p_wr = wr;
      p_addr = addr;
      p_wdata = wdata;
      p_strb = strb;
      p_prot = prot;
    end
  endtask
endclass
