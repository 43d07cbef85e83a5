// regs_model: the register map of doc/registers.rst as a table, written from that page: per
// register the address, the access type, the reset value and the bits that exist in the
// configuration (writable bits for RW, the bits a W1C or W1S write acts on). Reset values of
// the TUNE block are the page's numbers; the credit reserves and caps ("per config") are the
// specification's reset values of gys_pkg::credit_cfg_default. The model keeps the value
// software should read back from the APB-domain blocks (shadows, SCRATCH, CONTROL, INJ).
typedef enum {
  AT_RW,
  AT_RO,
  AT_W1C,
  AT_W1S,
  AT_WO,
  AT_WC
} regs_acc_e;

class regs_reg;
  string name;
  int unsigned addr;
  regs_acc_e acc;
  bit [31:0] rst;
  bit [31:0] mask;
  bit [31:0] val;  // model value (APB-domain blocks)
  bit volatile;  // value depends on the unit's state (status, counters): reset check only
  bit apb_dom;  // storage in the APB domain: no wait state

  function new(string name_, int unsigned addr_, regs_acc_e acc_, bit [31:0] rst_,
               bit [31:0] mask_);
    name = name_;
    addr = addr_;
    acc = acc_;
    rst = rst_;
    mask = mask_;
    val = rst_;
    volatile = 0;
    apb_dom = (addr_ < 'h400) || ((addr_ >= 'h600) && (addr_ < 'h700));
  endfunction
endclass

class regs_model;
  int unsigned num_vcs;
  int unsigned num_lanes;
  int unsigned num_phy;
  regs_reg regs[$];
  regs_reg by_addr[int unsigned];

  static function bit [31:0] ones(int unsigned n);
    return (n >= 32) ? 32'hFFFF_FFFF : ((32'h1 << n) - 1);
  endfunction

  function void add(string name, int unsigned addr, regs_acc_e acc, bit [31:0] rst,
                    bit [31:0] mask);
    regs_reg r;
    r = new(name, addr, acc, rst & mask, mask);
    regs.push_back(r);
    by_addr[addr] = r;
  endfunction

  function new(int unsigned cfg);
    bit [31:0] phy;
    bit [31:0] vcm;
    int unsigned lanes;
    gys_pkg::credit_cfg_t cc;
    num_vcs = gys_cfg_pkg::NUM_VCS_TAB[cfg];
    num_lanes = gys_cfg_pkg::NUM_LANES_TAB[cfg];
    num_phy = num_lanes + 1;
    lanes = num_lanes;
    phy = ones(num_phy);
    vcm = ones(num_vcs);
    cc = gys_pkg::credit_cfg_default(num_vcs, gys_cfg_pkg::RXBUF_BYTES_TAB[cfg], 8 * lanes);
    // GEN
    add("ID", 'h000, AT_RO, {16'h6C2C, 8'h01, 4'(num_vcs - 1), 4'(num_lanes - 1)}, '1);
    add("CONFIG0", 'h004, AT_RO, {
        8'($clog2(gys_cfg_pkg::TRACE_DEPTH_TAB[cfg])),
        8'($clog2(gys_cfg_pkg::REPLAY_DEPTH_TAB[cfg])),
        8'(num_vcs),
        8'(num_lanes)
        }, '1);
    add("CONFIG1", 'h008, AT_RO, {
        8'd0,
        8'(gys_cfg_pkg::DESKEW_DEPTH_TAB[cfg]),
        8'(gys_cfg_pkg::NUM_COUNTERS_TAB[cfg]),
        8'($clog2(gys_cfg_pkg::RXBUF_BYTES_TAB[cfg]))
        }, '1);
    add("SCRATCH", 'h00C, AT_RW, 0, '1);
    add("APPLY", 'h010, AT_WO, 0, 32'h1);
    add("APPLY_STATUS", 'h014, AT_RO, 0, 32'h0000_FF03);
    add("LAST_ACCESS", 'h018, AT_RO, 0, 32'h0000_0307);
    add("CONTROL", 'h020, AT_RW, 0, 32'h1);
    add("CMD", 'h024, AT_WO, 0, 32'h3);
    add("FORCE_FAIL", 'h028, AT_WO, 0, phy);
    // TUNE
    add("REPLAY_TIMER", 'h100, AT_RW, 1024, 32'hFFFF);
    add("REPLAY_LIMIT", 'h104, AT_RW, 4, 32'hF);
    add("ACK_COAL", 'h108, AT_RW, (32 << 16) | 4, 32'hFFFF_003F);
    add("CREDIT_TIMER", 'h10C, AT_RW, 64, 32'hFFFF);
    add("PACK_FLUSH", 'h110, AT_RW, 0, 32'hFFFF);
    add("AM_INTERVAL", 'h114, AT_RW, 1024, 32'hFFFF);
    add("SKIP_INTERVAL", 'h118, AT_RW, 1024, 32'hFFFF);
    add("INIT_TIMEOUT", 'h11C, AT_RW, 200000, 32'hF_FFFF);
    add("JOIN_HOLD", 'h120, AT_RW, 4096, 32'hFFFF);
    add("WATCHDOG", 'h124, AT_RW, 65536, 32'hF_FFFF);
    add("BIP_THRESH", 'h128, AT_RW, 4, 32'hFF);
    add("LANE_ENABLE", 'h12C, AT_RW, phy, phy);
    add("TX_INVERT", 'h130, AT_RW, 0, phy);
    add("LOOPBACK", 'h134, AT_RW, 0, phy);
    add("PRBS", 'h138, AT_RW, 0, (phy << 16) | 32'h3);
    add("TS_CTRL", 'h13C, AT_RW, 64, 32'h1_FFFF);
    add("QOS_PRIO", 'h140, AT_RW, 32'h8888_8888, ones(4 * num_vcs));
    for (int v = 0; v < 8; v++) begin
      bit [31:0] m;
      m = (v < num_vcs) ? 32'h0FFF_FFFF : 0;
      add($sformatf("QOS_RATE[%0d]", v), 'h160 + 4 * v, AT_RW, (64 << 16) | 96, m);
      m = (v < num_vcs) ? 32'h3FF : 0;
      add($sformatf("CREDIT_RESERVE[%0d]", v), 'h180 + 4 * v, AT_RW, 32'(cc.reserve_pages[v]), m);
      m = (v < num_vcs) ? 32'h07FF_07FF : 0;
      add($sformatf("CREDIT_CAP[%0d]", v), 'h1A0 + 4 * v, AT_RW, {
          5'd0, cc.thresh_slots[v], 5'd0, cc.cap_slots[v]}, m);
    end
    // FEC page, registers: [0] REQ reset 0, [12:8] UNC_WIN reset 20, [31:16] UNC_THRESH reset 0.
    add("FEC_CTRL", 'h1C0, AT_RW, 20 << 8, 32'hFFFF_1F01);
    // Cut-through page, registers: [0] CUT_THROUGH, reset 0 (store-and-forward), link reset.
    add("RX_CTRL", 'h1C4, AT_RW, 0, 32'h1);
    for (int t = 0; t < 64; t++) begin
      add($sformatf("TS_TABLE[%0d]", t), 'h200 + 4 * t, AT_RW, 32'hFF, vcm);
    end
    // STATUS (the bench drives the status inputs to zero for the reset check)
    // [16] CUT_THROUGH: the receive mode in effect since the last link reset.
    add("LINK_STATUS", 'h400, AT_RO, 0, 32'h0001_F3FF);
    add("LANE_STATUS", 'h404, AT_RO, 0, (phy << 16) | phy);
    add("LANE_FAILED", 'h408, AT_RO, 0, phy);
    add("LINK_STICKY", 'h40C, AT_RO, 0, 32'h3);
    add("TX_MAP", 'h410, AT_RO, 0, ones(4 * num_lanes));
    add("RX_MAP", 'h414, AT_RO, 0, ones(4 * num_lanes));
    add("FAIL_REASON0", 'h418, AT_RO, 0, ones(4 * ((num_phy > 8) ? 8 : num_phy)));
    add("FAIL_REASON1", 'h41C, AT_RO, 0, (num_phy > 8) ? 32'hF : 0);
    add("REPLAY_STATUS", 'h420, AT_RO, 0, '1);
    add("FRAME_ERR", 'h424, AT_W1C, 0, vcm);
    add("FEC_STATUS", 'h428, AT_RO, 0, 32'h7);
    for (int v = 0; v < 8; v++) begin
      add($sformatf("CREDIT_STATUS[%0d]", v), 'h440 + 4 * v, AT_RO, 0,
          (v < num_vcs) ? 32'h07FF_07FF : 0);
    end
    for (int p = 0; p < 9; p++) begin
      add($sformatf("PRBS_ERR_CNT[%0d]", p), 'h480 + 4 * p, AT_WC, 0, (p < num_phy) ? 32'hFFFF : 0);
    end
    // IRQ
    begin
      string ln[3] = '{"ERR", "LINK", "DBG"};
      bit [31:0] lm[3] = '{ones(19), ones(8), ones(5)};
      for (int l = 0; l < 3; l++) begin
        add({"IRQ_", ln[l], "_RAW"}, 'h500 + 16 * l, AT_W1C, 0, lm[l]);
        add({"IRQ_", ln[l], "_EN"}, 'h504 + 16 * l, AT_RW, 0, lm[l]);
        add({"IRQ_", ln[l], "_STATUS"}, 'h508 + 16 * l, AT_RO, 0, lm[l]);
        add({"IRQ_", ln[l], "_SET"}, 'h50C + 16 * l, AT_W1S, 0, lm[l]);
      end
    end
    // INJ
    add("INJ_CTRL", 'h600, AT_RW, 0, 32'h877F_0F0F);
    add("INJ_SPACING", 'h604, AT_RW, 1024, 32'hFF_FFFF);
    add("INJ_CMD", 'h608, AT_WO, 0, 32'h3);
    add("INJ_COUNT", 'h60C, AT_RO, 0, '1);
    // [2:0] lane, [15:8] first byte, [20:16] byte count, [31:24] XOR value.
    add("INJ_FEC", 'h610, AT_RW, 0, 32'hFF1F_FF07);
    foreach (regs[i]) begin
      if (regs[i].name inside {"APPLY_STATUS", "LAST_ACCESS", "INJ_COUNT"}) regs[i].volatile = 1;
      if ((regs[i].addr >= 'h400) && (regs[i].addr < 'h600)) regs[i].volatile = 1;
    end
  endfunction

  // Model of a write to an APB-domain RW word: the enabled bytes change, within the mask.
  function void write(int unsigned addr, bit [31:0] data, bit [3:0] strb);
    regs_reg r;
    bit [31:0] m;
    if (!by_addr.exists(addr)) return;
    r = by_addr[addr];
    if (r.acc != AT_RW) return;
    m = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
    r.val = ((r.val & ~m) | (data & m)) & r.mask;
  endfunction

  function bit mapped(int unsigned addr);
    return by_addr.exists(addr);
  endfunction

  // The word of a TUNE register as the model holds it.
  function bit [31:0] v(int unsigned addr);
    return by_addr[addr].val;
  endfunction
endclass
