// gys_regs_pkg: internal types and constant functions of the register unit gys_regs.
//
// Function: the decoded form of an address of the APB-domain blocks (GEN, TUNE, TSTAB, INJ),
//           the word indexes of every register inside its block, the write masks and reset
//           values of the TUNE words (derived from gys_pkg's *_cfg_default), the routing
//           classes of the core-domain request path and the injection request that crosses
//           into the lane and core domains. Register addresses are those of gys_reg_pkg.
// Latency:  none (types, constants and constant functions only).
// Handshakes: none.
package gys_regs_pkg;

  import gys_reg_pkg::*;

  localparam int unsigned WORD_W = 6;  // word index inside a 256-byte block
  localparam int unsigned TUNE_WORDS = 50;  // TUNE words 0x100..0x1C4
  localparam int unsigned TS_ENTRIES = gys_pkg::TS_ENTRIES;

  typedef logic [WORD_W-1:0] word_t;

  // Word indexes, GEN block
  localparam word_t GW_ID = 6'd0;
  localparam word_t GW_CONFIG0 = 6'd1;
  localparam word_t GW_CONFIG1 = 6'd2;
  localparam word_t GW_SCRATCH = 6'd3;
  localparam word_t GW_APPLY = 6'd4;
  localparam word_t GW_APPLY_STATUS = 6'd5;
  localparam word_t GW_LAST_ACCESS = 6'd6;
  localparam word_t GW_CONTROL = 6'd8;
  localparam word_t GW_CMD = 6'd9;
  localparam word_t GW_FORCE_FAIL = 6'd10;

  // Word indexes, TUNE block
  localparam int unsigned TW_REPLAY_TIMER = 0;
  localparam int unsigned TW_REPLAY_LIMIT = 1;
  localparam int unsigned TW_ACK_COAL = 2;
  localparam int unsigned TW_CREDIT_TIMER = 3;
  localparam int unsigned TW_PACK_FLUSH = 4;
  localparam int unsigned TW_AM_INTERVAL = 5;
  localparam int unsigned TW_SKIP_INTERVAL = 6;
  localparam int unsigned TW_INIT_TIMEOUT = 7;
  localparam int unsigned TW_JOIN_HOLD = 8;
  localparam int unsigned TW_WATCHDOG = 9;
  localparam int unsigned TW_BIP_THRESH = 10;
  localparam int unsigned TW_LANE_ENABLE = 11;
  localparam int unsigned TW_TX_INVERT = 12;
  localparam int unsigned TW_LOOPBACK = 13;
  localparam int unsigned TW_PRBS = 14;
  localparam int unsigned TW_TS_CTRL = 15;
  localparam int unsigned TW_QOS_PRIO = 16;
  localparam int unsigned TW_QOS_RATE0 = 24;  // + vc
  localparam int unsigned TW_CREDIT_RESERVE0 = 32;  // + vc
  localparam int unsigned TW_CREDIT_CAP0 = 40;  // + vc
  localparam int unsigned TW_FEC_CTRL = 48;
  localparam int unsigned TW_RX_CTRL = 49;

  // FEC_CTRL fields
  localparam int unsigned FEC_REQ_BIT = 0;
  localparam int unsigned FEC_WIN_LSB = 8;
  localparam int unsigned FEC_WIN_W = 5;
  localparam int unsigned FEC_THR_LSB = 16;
  localparam int unsigned FEC_THR_W = 16;

  // RX_CTRL fields
  localparam int unsigned RX_CUT_BIT = 0;  // CUT_THROUGH: receive mode, gys_pkg::rx_mode_e

  // Word indexes, INJ block
  localparam word_t IW_CTRL = 6'd0;
  localparam word_t IW_SPACING = 6'd1;
  localparam word_t IW_CMD = 6'd2;
  localparam word_t IW_COUNT = 6'd3;
  localparam word_t IW_FEC = 6'd4;

  // INJ_CTRL fields
  localparam int unsigned INJ_LANE_LSB = 8;
  localparam int unsigned INJ_BIT_LSB = 16;
  localparam int unsigned INJ_VC_LSB = 24;
  localparam int unsigned INJ_REPEAT = 31;
  localparam logic [31:0] INJ_CTRL_MASK = 32'h877F_0F0F;
  localparam logic [23:0] INJ_SPACING_RST = 24'd1024;
  localparam logic [23:0] INJ_SPACING_MIN = 24'd64;

  // INJ_FEC fields (kind INJ_FEC_SYM): logical lane, first lane byte, byte count, XOR value
  localparam int unsigned FEC_LANE_W = 3;
  localparam int unsigned FEC_POS_LSB = 8;
  localparam int unsigned FEC_POS_W = 8;
  localparam int unsigned FEC_CNT_LSB = 16;
  localparam int unsigned FEC_CNT_W = 5;
  localparam int unsigned FEC_VAL_LSB = 24;
  localparam int unsigned FEC_VAL_W = 8;
  localparam logic [31:0] INJ_FEC_MASK = 32'hFF1F_FF07;
  localparam logic [FEC_CNT_W-1:0] FEC_CNT_MAX = 5'd16;  // bytes per injection, at most

  // Decoded address of the APB-domain blocks: one block flag at most, the word inside it, and
  // whether that word is a register.
  typedef struct packed {
    logic  gen;
    logic  tune;
    logic  tstab;
    logic  inj;
    word_t word;
    logic  mapped;
  } sdec_t;

  // Whether a word of the GEN, TUNE or INJ block is a register.
  function automatic logic gen_mapped(word_t w);
    return (w <= GW_LAST_ACCESS) || ((w >= GW_CONTROL) && (w <= GW_FORCE_FAIL));
  endfunction

  function automatic logic tune_mapped(word_t w);
    return (int'(w) <= TW_QOS_PRIO) || ((int'(w) >= TW_QOS_RATE0) && (int'(w) < TUNE_WORDS));
  endfunction

  function automatic logic inj_mapped(word_t w);
    return w <= IW_FEC;
  endfunction

  function automatic sdec_t sdec(reg_addr_t a);
    sdec_t d;
    d = '0;
    d.word = a[7:2];
    d.gen = (a[15:8] == BLK_GEN[15:8]);
    d.tune = (a[15:8] == BLK_TUNE[15:8]);
    d.tstab = (a[15:8] == BLK_TSTAB[15:8]);
    d.inj = (a[15:8] == BLK_INJ[15:8]);
    d.mapped = (d.gen && gen_mapped(d.word)) || (d.tune && tune_mapped(d.word)) || d.tstab ||
        (d.inj && inj_mapped(d.word));
    return d;
  endfunction

  // Ones in the low n bits.
  function automatic logic [31:0] ones(int unsigned n);
    return (n >= 32) ? '1 : ((32'h1 << n) - 32'h1);
  endfunction

  // Writable bits of TUNE word w; per-VC and per-lane bits above the configuration's count
  // are not writable and read as zero.
  function automatic logic [31:0] tune_mask(int unsigned w, int unsigned num_vcs,
                                            int unsigned num_phy);
    logic [31:0] m;
    case (w)
      TW_REPLAY_TIMER:  m = 32'h0000_FFFF;
      TW_REPLAY_LIMIT:  m = 32'h0000_000F;
      TW_ACK_COAL:      m = 32'hFFFF_003F;
      TW_CREDIT_TIMER:  m = 32'h0000_FFFF;
      TW_PACK_FLUSH:    m = 32'h0000_FFFF;
      TW_AM_INTERVAL:   m = 32'h0000_FFFF;
      TW_SKIP_INTERVAL: m = 32'h0000_FFFF;
      TW_INIT_TIMEOUT:  m = 32'h000F_FFFF;
      TW_JOIN_HOLD:     m = 32'h0000_FFFF;
      TW_WATCHDOG:      m = 32'h000F_FFFF;
      TW_BIP_THRESH:    m = 32'h0000_00FF;
      TW_LANE_ENABLE:   m = ones(num_phy);
      TW_TX_INVERT:     m = ones(num_phy);
      TW_LOOPBACK:      m = ones(num_phy);
      TW_PRBS:          m = (ones(num_phy) << 16) | 32'h3;
      TW_TS_CTRL:       m = 32'h0001_FFFF;
      TW_QOS_PRIO:      m = ones(4 * num_vcs);
      TW_FEC_CTRL: begin
        m = (ones(FEC_THR_W) << FEC_THR_LSB) | (ones(FEC_WIN_W) << FEC_WIN_LSB) |
            (32'h1 << FEC_REQ_BIT);
      end
      TW_RX_CTRL:       m = 32'h1 << RX_CUT_BIT;
      default: begin
        m = '0;
        if ((w >= TW_QOS_RATE0) && (w < TW_QOS_RATE0 + num_vcs)) m = 32'h0FFF_FFFF;
        if ((w >= TW_CREDIT_RESERVE0) && (w < TW_CREDIT_RESERVE0 + num_vcs)) m = 32'h0000_03FF;
        if ((w >= TW_CREDIT_CAP0) && (w < TW_CREDIT_CAP0 + num_vcs)) m = 32'h07FF_07FF;
      end
    endcase
    return m;
  endfunction

  // Reset value of TUNE word w: the specification's reset values of gys_pkg.
  function automatic logic [31:0] tune_reset(int unsigned w, int unsigned num_vcs,
                                             int unsigned num_phy, int unsigned rxbuf_bytes,
                                             int unsigned row_bytes);
    gys_pkg::qos_cfg_t q;
    gys_pkg::pack_cfg_t p;
    gys_pkg::replay_cfg_t r;
    gys_pkg::credit_cfg_t c;
    gys_pkg::lane_cfg_t l;
    logic [31:0] v;
    q = gys_pkg::qos_cfg_default();
    p = gys_pkg::pack_cfg_default();
    r = gys_pkg::replay_cfg_default();
    c = gys_pkg::credit_cfg_default(num_vcs, rxbuf_bytes, row_bytes);
    l = gys_pkg::lane_cfg_default(num_phy);
    v = '0;
    case (w)
      TW_REPLAY_TIMER:  v[15:0] = r.replay_timer;
      TW_REPLAY_LIMIT:  v[3:0] = r.replay_limit;
      TW_ACK_COAL:      v = {r.ack_coal_timer, 10'd0, r.ack_coal_count};
      TW_CREDIT_TIMER:  v[15:0] = c.credit_timer;
      TW_PACK_FLUSH:    v[15:0] = p.flush_timeout;
      TW_AM_INTERVAL:   v[15:0] = l.am_interval;
      TW_SKIP_INTERVAL: v[15:0] = l.skip_interval;
      TW_INIT_TIMEOUT:  v[19:0] = l.init_timeout;
      TW_JOIN_HOLD:     v[15:0] = l.join_hold;
      TW_WATCHDOG:      v[19:0] = l.watchdog;
      TW_BIP_THRESH:    v[7:0] = l.bip_thresh;
      TW_LANE_ENABLE:   v[MAX_PHY-1:0] = l.lane_enable;
      TW_TX_INVERT:     v[MAX_PHY-1:0] = l.tx_invert;
      TW_LOOPBACK:      v[MAX_PHY-1:0] = l.loopback;
      TW_PRBS:          v = {7'd0, l.prbs_lanes, 14'd0, l.prbs_mode};
      TW_TS_CTRL:       v = {15'd0, q.ts_en, q.ts_period};
      TW_QOS_PRIO:      v = q.prio;
      TW_FEC_CTRL: begin
        v[FEC_REQ_BIT] = l.fec_req;
        v[FEC_WIN_LSB+:FEC_WIN_W] = l.fec_unc_win;
        v[FEC_THR_LSB+:FEC_THR_W] = l.fec_unc_thresh;
      end
      TW_RX_CTRL:       v[RX_CUT_BIT] = 1'(gys_pkg::RXM_STORE_FWD);
      default: begin
        for (int unsigned k = 0; k < gys_cfg_pkg::MAX_VCS; k++) begin
          if (w == TW_QOS_RATE0 + k) v = {4'd0, q.tb_depth[k], q.tb_rate[k]};
          if (w == TW_CREDIT_RESERVE0 + k) v[9:0] = c.reserve_pages[k];
          if (w == TW_CREDIT_CAP0 + k) v = {5'd0, c.thresh_slots[k], 5'd0, c.cap_slots[k]};
        end
      end
    endcase
    return v & tune_mask(w, num_vcs, num_phy);
  endfunction

  // Byte enables of a write as a bit mask.
  function automatic reg_data_t strb_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction


  // ---------------------------------------------------------------------------------------
  // Applied sets: what crosses into the core and lane domains on APPLY
  // ---------------------------------------------------------------------------------------
  typedef logic [TS_ENTRIES-1:0][gys_cfg_pkg::MAX_VCS-1:0] ts_table_t;

  // Core domain, apart from the time-slot table (double-buffered on its own).
  typedef struct packed {
    logic [gys_cfg_pkg::MAX_VCS-1:0][3:0]  prio;
    logic [gys_cfg_pkg::MAX_VCS-1:0][15:0] tb_rate;
    logic [gys_cfg_pkg::MAX_VCS-1:0][11:0] tb_depth;
    logic [15:0]                           ts_period;
    logic                                  ts_en;
    gys_pkg::pack_cfg_t                    pack;
    gys_pkg::credit_cfg_t                  credit;
  } core_set_t;

  // Lane domain; the receive mode is a link-reset field, latched here and taken by the core
  // domain from this domain's latched copy (gys_regs_apply).
  typedef struct packed {
    gys_pkg::replay_cfg_t replay;
    gys_pkg::lane_cfg_t   lane;
    gys_pkg::rx_mode_e    rx_mode;
  } lane_set_t;

  typedef reg_data_t [TUNE_WORDS-1:0] tune_words_t;

  function automatic tune_words_t tune_reset_all(int unsigned num_vcs, int unsigned num_phy,
                                                 int unsigned rxbuf_bytes, int unsigned row_bytes);
    tune_words_t t;
    for (int unsigned w = 0; w < TUNE_WORDS; w++) begin
      t[w] = tune_reset(w, num_vcs, num_phy, rxbuf_bytes, row_bytes);
    end
    return t;
  endfunction

  function automatic ts_table_t ts_table_reset(int unsigned num_vcs);
    ts_table_t t;
    for (int unsigned e = 0; e < TS_ENTRIES; e++) begin
      t[e] = (gys_cfg_pkg::MAX_VCS)'(ones(num_vcs));
    end
    return t;
  endfunction

  function automatic core_set_t core_set(tune_words_t t);
    core_set_t c;
    for (int unsigned v = 0; v < gys_cfg_pkg::MAX_VCS; v++) begin
      c.prio[v] = t[TW_QOS_PRIO][4*v+:4];
      c.tb_rate[v] = t[TW_QOS_RATE0+v][15:0];
      c.tb_depth[v] = t[TW_QOS_RATE0+v][27:16];
      c.credit.reserve_pages[v] = t[TW_CREDIT_RESERVE0+v][9:0];
      c.credit.cap_slots[v] = t[TW_CREDIT_CAP0+v][10:0];
      c.credit.thresh_slots[v] = t[TW_CREDIT_CAP0+v][26:16];
    end
    c.ts_period = t[TW_TS_CTRL][15:0];
    c.ts_en = t[TW_TS_CTRL][16];
    c.pack.flush_timeout = t[TW_PACK_FLUSH][15:0];
    c.credit.credit_timer = t[TW_CREDIT_TIMER][15:0];
    return c;
  endfunction

  function automatic lane_set_t lane_set(tune_words_t t);
    lane_set_t l;
    l.replay.replay_timer = t[TW_REPLAY_TIMER][15:0];
    l.replay.replay_limit = t[TW_REPLAY_LIMIT][3:0];
    l.replay.ack_coal_count = t[TW_ACK_COAL][5:0];
    l.replay.ack_coal_timer = t[TW_ACK_COAL][31:16];
    l.lane.am_interval = t[TW_AM_INTERVAL][15:0];
    l.lane.skip_interval = t[TW_SKIP_INTERVAL][15:0];
    l.lane.init_timeout = t[TW_INIT_TIMEOUT][19:0];
    l.lane.join_hold = t[TW_JOIN_HOLD][15:0];
    l.lane.watchdog = t[TW_WATCHDOG][19:0];
    l.lane.bip_thresh = t[TW_BIP_THRESH][7:0];
    l.lane.lane_enable = t[TW_LANE_ENABLE][MAX_PHY-1:0];
    l.lane.tx_invert = t[TW_TX_INVERT][MAX_PHY-1:0];
    l.lane.loopback = t[TW_LOOPBACK][MAX_PHY-1:0];
    // Mode 3 is not a PRBS mode: the lanes stay in normal operation.
    case (t[TW_PRBS][1:0])
      2'd1: l.lane.prbs_mode = gys_pkg::PRBS_7;
      2'd2: l.lane.prbs_mode = gys_pkg::PRBS_31;
      default: l.lane.prbs_mode = gys_pkg::PRBS_OFF;
    endcase
    l.lane.prbs_lanes = t[TW_PRBS][16+:MAX_PHY];
    l.lane.fec_req = t[TW_FEC_CTRL][FEC_REQ_BIT];
    l.lane.fec_unc_win = t[TW_FEC_CTRL][FEC_WIN_LSB+:FEC_WIN_W];
    l.lane.fec_unc_thresh = t[TW_FEC_CTRL][FEC_THR_LSB+:FEC_THR_W];
    l.rx_mode = gys_pkg::rx_mode_e'(t[TW_RX_CTRL][RX_CUT_BIT]);
    return l;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Core-domain request path
  // ---------------------------------------------------------------------------------------
  // Where a request is served.
  typedef enum logic [2:0] {
    RT_ERR   = 3'd0,  // unmapped: answered with an error at once
    RT_STORE = 3'd1,  // GEN, TUNE, TSTAB, INJ: APB-domain storage
    RT_STAT  = 3'd2,  // STATUS, IRQ: core-domain registers of gys_regs
    RT_DBG   = 3'd3,  // DBG block: gys_dbg
    RT_SB    = 3'd4,  // SB block: gys_sb
    RT_WIN   = 3'd5   // REMOTE window: gys_sb, the far end's registers
  } route_e;

  function automatic route_e route(reg_addr_t a);
    route_e r;
    r = RT_ERR;
    if (a[15]) begin
      r = RT_WIN;
    end else if (a[15:12] == BLK_DBG[15:12]) begin
      r = RT_DBG;
    end else begin
      case (a[15:8])
        BLK_GEN[15:8], BLK_TUNE[15:8], BLK_TSTAB[15:8], BLK_INJ[15:8]: r = RT_STORE;
        BLK_STATUS[15:8], BLK_IRQ[15:8]: r = RT_STAT;
        BLK_SB[15:8]: r = RT_SB;
        default: r = RT_ERR;
      endcase
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Injection request (APB domain to the lane or core domain)
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [3:0]            kind;       // gys_reg_pkg::inj_kind_e; codes 9..15 inject nothing
    logic [3:0]            lane;       // physical lane (bit flip, PRBS error)
    logic [6:0]            bit_idx;    // bit of the 66-bit word (bit flip)
    logic [2:0]            vc;         // poison
    logic [FEC_LANE_W-1:0] fec_lane;   // FEC symbols: logical lane
    logic [FEC_POS_W-1:0]  fec_pos;    // first lane byte
    logic [FEC_CNT_W-1:0]  fec_count;  // bytes, 1..16 (mapped)
    logic [FEC_VAL_W-1:0]  fec_val;    // XOR value, nonzero (mapped)
  } inj_req_t;

  function automatic logic inj_is_core(logic [3:0] k);
    return (k == INJ_POISON) || (k == INJ_SB_CRC);
  endfunction

  // Byte count of the INJ_FEC count field: 0 acts as 1, above 16 as 16.
  function automatic logic [FEC_CNT_W-1:0] fec_count_of(logic [FEC_CNT_W-1:0] c);
    logic [FEC_CNT_W-1:0] r;
    r = c;
    if (c == '0) r = FEC_CNT_W'(1);
    else if (c > FEC_CNT_MAX) r = FEC_CNT_MAX;
    return r;
  endfunction

  // XOR value of the INJ_FEC value field: 0 acts as 0x01.
  function automatic logic [FEC_VAL_W-1:0] fec_val_of(logic [FEC_VAL_W-1:0] v);
    return (v == '0) ? FEC_VAL_W'(1) : v;
  endfunction

endpackage
