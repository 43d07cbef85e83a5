// c2c_reg_model: every register of one instance's map (doc/registers.rst), with reset value,
// access type and masks for the configuration, written from the map's tables. Registers of
// absent VCs, lanes and counters beyond the configuration's count are mapped (their fields
// read as zero and ignore writes), except CNT_SEL and CNT_VAL, which the map gives only for
// c = 0 .. NUM_COUNTERS-1. The model also predicts LAST_ACCESS, APPLY_STATUS and INJ_COUNT
// from the accesses the agent makes, and answers whether an address is mapped.
class c2c_reg_model;
  c2c_reg regs[logic [15:0]];
  int unsigned cfg;
  int unsigned num_lanes;
  int unsigned num_phy;
  int unsigned num_vcs;
  int unsigned num_counters;
  int unsigned trace_depth;
  logic [31:0] vc_bits;  // one bit per configured VC
  logic [31:0] phy_bits;  // one bit per physical lane

  function new(int unsigned cfg);
    this.cfg = cfg;
    num_lanes = gys_cfg_pkg::NUM_LANES_TAB[cfg];
    num_phy = num_lanes + 1;
    num_vcs = gys_cfg_pkg::NUM_VCS_TAB[cfg];
    num_counters = gys_cfg_pkg::NUM_COUNTERS_TAB[cfg];
    trace_depth = gys_cfg_pkg::TRACE_DEPTH_TAB[cfg];
    vc_bits = (32'd1 << num_vcs) - 1;
    phy_bits = (32'd1 << num_phy) - 1;
    build();
  endfunction

  function void add(string name, logic [15:0] addr, c2c_reg_access_e access, logic [31:0] reset,
                    logic [31:0] mask, bit live, string block);
    c2c_reg r;
    logic [31:0] wmask;
    wmask = ((access == REG_RW) || (access == REG_W1C) || (access == REG_WC)) ? mask : '0;
    if (regs.exists(addr)) $fatal(1, "register model: 0x%04h defined twice", addr);
    r = new(
        name,
        addr,
        access,
        reset,
        wmask,
        (access == REG_WO || access == REG_W1S) ? '0 : mask,
        live,
        block
    );
    regs[addr] = r;
  endfunction

  function int unsigned log2(int unsigned v);
    return $clog2(v);
  endfunction

  function void build();
    gys_pkg::credit_cfg_t cc;
    logic [31:0] prio_mask;
    cc = gys_pkg::credit_cfg_default(num_vcs, gys_cfg_pkg::RXBUF_BYTES_TAB[cfg], 8 * num_lanes);
    // GEN
    add("ID", 16'h0000, REG_RO, {16'h6C2C, 8'h01, gys_pkg::cfg_id(num_vcs, num_lanes)}, '1, 0,
        "GEN");
    add("CONFIG0", 16'h0004, REG_RO, {
        8'(log2(trace_depth)),
        8'(log2(gys_cfg_pkg::REPLAY_DEPTH_TAB[cfg])),
        8'(num_vcs),
        8'(num_lanes)
        }, '1, 0, "GEN");
    add("CONFIG1", 16'h0008, REG_RO, {
        8'd0,
        8'(gys_cfg_pkg::DESKEW_DEPTH_TAB[cfg]),
        8'(num_counters),
        8'(log2(gys_cfg_pkg::RXBUF_BYTES_TAB[cfg]))
        }, 32'h00FF_FFFF, 0, "GEN");
    add("SCRATCH", 16'h000C, REG_RW, 0, '1, 0, "GEN");
    add("APPLY", 16'h0010, REG_WO, 0, 32'h1, 0, "GEN");
    add("APPLY_STATUS", 16'h0014, REG_RO, 0, 32'h0000_FF03, 0, "GEN");
    add("LAST_ACCESS", 16'h0018, REG_RO, 0, 32'h0000_0307, 0, "GEN");
    add("CONTROL", 16'h0020, REG_RW, 0, 32'h1, 0, "GEN");
    add("CMD", 16'h0024, REG_WO, 0, 32'h3, 0, "GEN");
    add("FORCE_FAIL", 16'h0028, REG_WO, 0, phy_bits, 0, "GEN");
    // TUNE: shadows; reads return the shadow, so they are predictable
    add("REPLAY_TIMER", 16'h0100, REG_RW, 1024, 32'hFFFF, 0, "TUNE");
    add("REPLAY_LIMIT", 16'h0104, REG_RW, 4, 32'hF, 0, "TUNE");
    add("ACK_COAL", 16'h0108, REG_RW, {16'd32, 16'd4}, 32'hFFFF_003F, 0, "TUNE");
    add("CREDIT_TIMER", 16'h010C, REG_RW, 64, 32'hFFFF, 0, "TUNE");
    add("PACK_FLUSH", 16'h0110, REG_RW, 0, 32'hFFFF, 0, "TUNE");
    add("AM_INTERVAL", 16'h0114, REG_RW, 1024, 32'hFFFF, 0, "TUNE");
    add("SKIP_INTERVAL", 16'h0118, REG_RW, 1024, 32'hFFFF, 0, "TUNE");
    add("INIT_TIMEOUT", 16'h011C, REG_RW, 200000, 32'hF_FFFF, 0, "TUNE");
    add("JOIN_HOLD", 16'h0120, REG_RW, 4096, 32'hFFFF, 0, "TUNE");
    add("WATCHDOG", 16'h0124, REG_RW, 65536, 32'hF_FFFF, 0, "TUNE");
    add("BIP_THRESH", 16'h0128, REG_RW, 4, 32'hFF, 0, "TUNE");
    add("LANE_ENABLE", 16'h012C, REG_RW, phy_bits, phy_bits, 0, "TUNE");
    add("TX_INVERT", 16'h0130, REG_RW, 0, phy_bits, 0, "TUNE");
    add("LOOPBACK", 16'h0134, REG_RW, 0, phy_bits, 0, "TUNE");
    add("PRBS", 16'h0138, REG_RW, 0, (phy_bits << 16) | 32'h3, 0, "TUNE");
    add("TS_CTRL", 16'h013C, REG_RW, 64, 32'h1_FFFF, 0, "TUNE");
    add("FEC_CTRL", 16'h01C0, REG_RW, 32'h0000_1400, 32'hFFFF_1F01, 0, "TUNE");
    add("RX_CTRL", 16'h01C4, REG_RW, 0, 32'h1, 0, "TUNE");
    prio_mask = 0;
    for (int v = 0; v < int'(num_vcs); v++) prio_mask[4*v+:4] = 4'hF;
    add("QOS_PRIO", 16'h0140, REG_RW, 32'h8888_8888, prio_mask, 0, "TUNE");
    for (int v = 0; v < gys_cfg_pkg::MAX_VCS; v++) begin
      bit on;
      on = v < int'(num_vcs);
      add($sformatf("QOS_RATE[%0d]", v), 16'(16'h0160 + 4 * v), REG_RW, {4'd0, 12'd64, 16'd96},
          on ? 32'h0FFF_FFFF : 32'h0, 0, "TUNE");
      add($sformatf("CREDIT_RESERVE[%0d]", v), 16'(16'h0180 + 4 * v), REG_RW,
          32'(cc.reserve_pages[v]), on ? 32'h3FF : 32'h0, 0, "TUNE");
      add($sformatf("CREDIT_CAP[%0d]", v), 16'(16'h01A0 + 4 * v), REG_RW, {
          5'd0, cc.thresh_slots[v], 5'd0, cc.cap_slots[v]}, on ? 32'h07FF_07FF : 32'h0, 0, "TUNE");
    end
    // TSTAB
    for (int t = 0; t < gys_pkg::TS_ENTRIES; t++) begin
      add($sformatf("TS_TABLE[%0d]", t), 16'(16'h0200 + 4 * t), REG_RW, 32'hFF, vc_bits, 0,
          "TSTAB");
    end
    // STATUS: live, but for the W1C and WC registers whose causes the reg tests do not raise
    add("LINK_STATUS", 16'h0400, REG_RO, 0, 32'h1_F3FF, 1, "STATUS");
    add("LANE_STATUS", 16'h0404, REG_RO, 0, (phy_bits << 16) | phy_bits, 1, "STATUS");
    add("LANE_FAILED", 16'h0408, REG_RO, 0, phy_bits, 1, "STATUS");
    add("LINK_STICKY", 16'h040C, REG_RO, 0, 32'h3, 1, "STATUS");
    add("TX_MAP", 16'h0410, REG_RO, 0, (num_lanes >= 8) ? '1 : (32'd1 << (4 * num_lanes)) - 1, 1,
        "STATUS");
    add("RX_MAP", 16'h0414, REG_RO, 0, (num_lanes >= 8) ? '1 : (32'd1 << (4 * num_lanes)) - 1, 1,
        "STATUS");
    add("FAIL_REASON0", 16'h0418, REG_RO, 0, (num_phy >= 8) ? '1 : (32'd1 << (4 * num_phy)) - 1, 1,
        "STATUS");
    add("FAIL_REASON1", 16'h041C, REG_RO, 0, (num_phy > 8) ? 32'hF : 32'h0, 1, "STATUS");
    add("REPLAY_STATUS", 16'h0420, REG_RO, 0, '1, 1, "STATUS");
    add("FRAME_ERR", 16'h0424, REG_W1C, 0, vc_bits, 0, "STATUS");
    add("FEC_STATUS", 16'h0428, REG_RO, 0, 32'h7, 1, "STATUS");
    for (int v = 0; v < gys_cfg_pkg::MAX_VCS; v++) begin
      add($sformatf("CREDIT_STATUS[%0d]", v), 16'(16'h0440 + 4 * v), REG_RO, 0,
          (v < int'(num_vcs)) ? 32'h07FF_07FF : 32'h0, 1, "STATUS");
    end
    for (int p = 0; p < gys_pkg::MAX_PHY; p++) begin
      add($sformatf("PRBS_ERR_CNT[%0d]", p), 16'(16'h0480 + 4 * p), REG_WC, 0,
          (p < int'(num_phy)) ? 32'hFFFF : 32'h0, 0, "STATUS");
    end
    // IRQ: RAW is set by link events (link up at once): live
    add_irq("ERR", 16'h0500, (32'd1 << 19) - 1);
    add_irq("LINK", 16'h0510, (32'd1 << 8) - 1);
    add_irq("DBG", 16'h0520, (32'd1 << 5) - 1);
    // INJ
    add("INJ_CTRL", 16'h0600, REG_RW, 0, 32'h877F_0F0F, 0, "INJ");
    add("INJ_SPACING", 16'h0604, REG_RW, 1024, 32'hFF_FFFF, 0, "INJ");
    add("INJ_CMD", 16'h0608, REG_WO, 0, 32'h3, 0, "INJ");
    add("INJ_COUNT", 16'h060C, REG_RO, 0, '1, 0, "INJ");
    add("INJ_FEC", 16'h0610, REG_RW, 0, 32'hFF1F_FF07, 0, "INJ");
    build_dbg();
    build_sb();
  endfunction

  function void add_irq(string n, logic [15:0] base, logic [31:0] mask);
    add({"IRQ_", n, "_RAW"}, base, REG_W1C, 0, mask, 1, "IRQ");
    add({"IRQ_", n, "_EN"}, base + 4, REG_RW, 0, mask, 0, "IRQ");
    add({"IRQ_", n, "_STATUS"}, base + 8, REG_RO, 0, mask, 1, "IRQ");
    add({"IRQ_", n, "_SET"}, base + 12, REG_W1S, 0, mask, 0, "IRQ");
  endfunction

  function void build_dbg();
    logic [31:0] ovf0, ovf1;
    ovf0 = (num_counters >= 32) ? '1 : (32'd1 << num_counters) - 1;
    ovf1 = (num_counters >= 64) ? '1 : (num_counters > 32) ? (32'd1 << (num_counters - 32)) - 1 : 0;
    add("DBG_CTRL", 16'h1000, REG_RW, 1, 32'h3, 0, "DBG");
    add("DBG_CMD", 16'h1004, REG_WO, 0, 32'h1FF, 0, "DBG");
    add("CNT_OVF0", 16'h1008, REG_W1C, 0, ovf0, 1, "DBG");
    add("CNT_OVF1", 16'h100C, REG_W1C, 0, ovf1, 1, "DBG");
    for (int c = 0; c < int'(num_counters); c++) begin
      add($sformatf("CNT_SEL[%0d]", c), 16'(16'h1100 + 4 * c), REG_RW, 0, 32'h1_01FF, 0, "DBG");
      // The snapshot is zero until a snapshot command: predictable in the reg tests.
      add($sformatf("CNT_VAL_LO[%0d]", c), 16'(16'h1200 + 8 * c), REG_RO, 0, '1, 0, "DBG");
      add($sformatf("CNT_VAL_HI[%0d]", c), 16'(16'h1204 + 8 * c), REG_RO, 0, 32'hFFFF, 0, "DBG");
    end
    // The histogram samples the ACK round trips of a running link: live.
    add("HIST_CFG", 16'h1400, REG_RW, {7'd0, 1'b0, 4'd0, 4'd2, 16'd0}, 32'h010F_FFFF, 0, "DBG");
    add("HIST_COUNT", 16'h1404, REG_RO, 0, '1, 1, "DBG");
    add("HIST_MIN", 16'h1408, REG_RO, 32'hFFFF, 32'hFFFF, 1, "DBG");
    add("HIST_MAX", 16'h140C, REG_RO, 0, 32'hFFFF, 1, "DBG");
    add("HIST_LAST", 16'h1410, REG_RO, 0, 32'hFFFF, 1, "DBG");
    add("HIST_SUM_LO", 16'h1414, REG_RO, 0, '1, 1, "DBG");
    add("HIST_SUM_HI", 16'h1418, REG_RO, 0, 32'hFFFF, 1, "DBG");
    for (int i = 0; i < 16; i++) begin
      add($sformatf("HIST_BIN[%0d]", i), 16'(16'h1440 + 4 * i), REG_RO, 0, '1, 1, "DBG");
    end
    for (int i = 0; i < 15; i++) begin
      add($sformatf("HIST_THRESH[%0d]", i), 16'(16'h1480 + 4 * i), REG_RW, 16 * (i + 1), 32'hFFFF,
          0, "DBG");
    end
    add("TRACE_PRE", 16'h1600, REG_RW, trace_depth / 2, 32'hFFFF, 0, "DBG");
    add("TRACE_POST", 16'h1604, REG_RW, trace_depth / 2, 32'hFFFF, 0, "DBG");
    add("TRACE_MASK", 16'h1608, REG_RW, 32'h7FF, 32'h7FF, 0, "DBG");
    add("TRACE_TRIG", 16'h160C, REG_RW, 0, 32'h31FF_01FF, 0, "DBG");
    add("TRACE_TRIG_CNT", 16'h1610, REG_RW, 0, 32'h3F, 0, "DBG");
    add("TRACE_TRIG_THR_LO", 16'h1614, REG_RW, 0, '1, 0, "DBG");
    add("TRACE_TRIG_THR_HI", 16'h1618, REG_RW, 0, 32'hFFFF, 0, "DBG");
    add("TRACE_STATUS", 16'h161C, REG_RO, 0, 32'h8FFF_0003, 0, "DBG");
    add("TRACE_DROPPED", 16'h1620, REG_RO, 0, '1, 0, "DBG");
    add("TRACE_TRIG_IDX", 16'h1624, REG_RO, 0, '1, 0, "DBG");
    add("TRACE_START_IDX", 16'h1628, REG_RO, 0, '1, 0, "DBG");
    add("DRAIN_BASE_LO", 16'h1700, REG_RW, 0, 32'hFFFF_FFF0, 0, "DBG");
    add("DRAIN_BASE_HI", 16'h1704, REG_RW, 0, 32'hFFFF, 0, "DBG");
    add("DRAIN_SIZE", 16'h1708, REG_RW, 32'h1000, 32'hFF_FFF0, 0, "DBG");
    add("DRAIN_CTRL", 16'h170C, REG_RW, 16, 32'h1F, 0, "DBG");
    add("DRAIN_WPTR", 16'h1710, REG_RO, 0, 32'hFF_FFFF, 0, "DBG");
    add("DRAIN_STATUS", 16'h1714, REG_RO, 0, 32'h0F07, 0, "DBG");
    add("DRAIN_ERR_ADDR_LO", 16'h1718, REG_RO, 0, '1, 0, "DBG");
    add("DRAIN_ERR_ADDR_HI", 16'h171C, REG_RO, 0, 32'hFFFF, 0, "DBG");
    add("DRAIN_ERR_RESP", 16'h1720, REG_RO, 0, 32'h8000_0003, 0, "DBG");
    add("DRAIN_SLVERR_CNT", 16'h1724, REG_RO, 0, '1, 0, "DBG");
    add("DRAIN_DECERR_CNT", 16'h1728, REG_RO, 0, '1, 0, "DBG");
    add("DRAIN_BEATS", 16'h172C, REG_RO, 0, '1, 0, "DBG");
  endfunction

  function void build_sb();
    add("SB_CTRL", 16'h2000, REG_RW, {15'd0, 1'b1, 8'd8, 8'd8}, 32'h1_FFFF, 0, "SB");
    add("SB_TIMEOUT", 16'h2004, REG_RW, 4096, 32'hFF_FFFF, 0, "SB");
    add("SB_STATUS", 16'h2008, REG_RO, 0, 32'h0F07, 1, "SB");
    add("SB_STICKY", 16'h200C, REG_W1C, 0, 32'h7, 1, "SB");
    add("SB_TX_PKTS", 16'h2010, REG_RO, 0, '1, 1, "SB");
    add("SB_RX_PKTS", 16'h2014, REG_RO, 0, '1, 1, "SB");
    add("SB_CRC_ERRS", 16'h2018, REG_RO, 0, '1, 1, "SB");
    add("SB_RETRIES", 16'h201C, REG_RO, 0, '1, 1, "SB");
    add("SB_LOCAL_PARAM", 16'h2020, REG_RO, 0, 32'h1F_FFFF, 1, "SB");
    add("SB_FAR_PARAM", 16'h2024, REG_RO, 0, 32'h1F_FFFF, 1, "SB");
    add("SB_FAR_INTERVALS", 16'h2028, REG_RO, 0, '1, 1, "SB");
    add("SB_FAR_IRQ_ERR", 16'h202C, REG_RO, 0, (32'd1 << 19) - 1, 1, "SB");
    add("SB_FAR_IRQ_LINK", 16'h2030, REG_RO, 0, 32'hFF, 1, "SB");
    add("SB_FAR_IRQ_DBG", 16'h2034, REG_RO, 0, 32'h1F, 1, "SB");
    add("SB_REPAIR_CNT", 16'h2038, REG_RO, 0, '1, 1, "SB");
    add("SB_RMT_TIMEOUT", 16'h203C, REG_RW, 65535, 32'hFF_FFFF, 0, "SB");
  endfunction

  // The register at a local address, or null for an unmapped address (the remote window is
  // not local).
  function c2c_reg find(logic [15:0] addr);
    logic [15:0] a;
    a = {addr[15:2], 2'b00};
    if (regs.exists(a)) return regs[a];
    return null;
  endfunction

  // The block an address falls in, "" for the spaces between blocks.
  static function string block_of(logic [15:0] a);
    if (a < 16'h0100) return "GEN";
    if (a < 16'h0200) return "TUNE";
    if (a < 16'h0300) return "TSTAB";
    if (a < 16'h0400) return "";
    if (a < 16'h0500) return "STATUS";
    if (a < 16'h0600) return "IRQ";
    if (a < 16'h0700) return "INJ";
    if (a < 16'h1000) return "";
    if (a < 16'h2000) return "DBG";
    if (a < 16'h2100) return "SB";
    if (a < 16'h8000) return "";
    return "REMOTE";
  endfunction

  // Addresses whose decoding the map leaves open: CNT_SEL and CNT_VAL of counters beyond the
  // configuration's count (the map lists c = 0 .. NUM_COUNTERS-1 and no more). Not sampled.
  function bit undecided(logic [15:0] a);
    if ((a >= 16'h1100) && (a < 16'h1200)) return ((a - 16'h1100) / 4) >= num_counters;
    if ((a >= 16'h1200) && (a < 16'h1400)) return ((a - 16'h1200) / 8) >= num_counters;
    return 0;
  endfunction

  // Every unmapped word address of a block (or of the spaces between blocks: "").
  function void holes(string block, ref logic [15:0] q[$]);
    q.delete();
    for (int a = 0; a < 16'h8000; a += 4) begin
      if ((block_of(16'(a)) == block) && (find(16'(a)) == null) && !undecided(16'(a))) begin
        q.push_back(16'(a));
      end
    end
  endfunction

  function void reset_all();
    foreach (regs[a]) regs[a].predict_reset();
  endfunction
endclass
