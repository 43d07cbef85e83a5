// gys_pkg: shared types, field positions, encodings and constant functions of Geyser-C2C.
//
// Function: the flit format (data and control headers, slot codes, CRC-32), the lane format
//           (sync headers, control block types and fields), the tuning-value structs that the
//           register unit drives and their reset values, and constant functions for the
//           parallel CRC-32 XOR matrix and the null idle flit. Bit positions follow the
//           specification (doc/spec), flit and lane format sections.
// Latency:  none (constants, types and constant functions only).
// Handshakes: none.
package gys_pkg;

  import gys_cfg_pkg::MAX_VCS;
  import gys_cfg_pkg::MAX_LANES;

  // ---------------------------------------------------------------------------------------
  // Flit geometry
  // ---------------------------------------------------------------------------------------
  localparam int unsigned FLIT_BYTES = 256;
  localparam int unsigned FLIT_W = 8 * FLIT_BYTES;
  localparam int unsigned HDR_BYTES = 12;
  localparam int unsigned HDR_W = 8 * HDR_BYTES;
  localparam int unsigned SLOT_BYTES = 16;
  localparam int unsigned SLOT_W = 8 * SLOT_BYTES;
  localparam int unsigned SLOTS_PER_FLIT = 15;
  // In FEC mode the parity takes the room of the last slot: a data flit holds at most 14 slots
  // (TYPE 1..14) and the code of slot 14 is zero.
  localparam int unsigned SLOTS_PER_FLIT_FEC = 14;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned CRC_BYTE = 252;  // CRC at bytes 252..255, covers bytes 0..251
  localparam int unsigned CRC_LSB = 8 * CRC_BYTE;
  localparam int unsigned MAX_ROW_W = 64 * MAX_LANES;
  localparam int unsigned BLOCK_W = 64;
  localparam int unsigned MSG_MIN_SLOTS = 1;  // 16-byte message
  localparam int unsigned MSG_MAX_SLOTS = 5;  // 80-byte message
  localparam int unsigned MSG_SLOTS_W = 3;

  // Bit position of slot k inside the flit.
  function automatic int unsigned slot_lsb(int unsigned k);
    return HDR_W + SLOT_W * k;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Header fields, data and control flits (bits 0..95 of the flit)
  // ---------------------------------------------------------------------------------------
  localparam int unsigned TYPE_W = 4;
  localparam int unsigned SEQ_W = 10;
  localparam int unsigned ACK_W = 10;
  localparam int unsigned CREDIT_W = 11;
  localparam int unsigned VC_W = 3;
  localparam int unsigned SLOT_CODE_W = 4;
  localparam int unsigned CKIND_W = 4;

  localparam int unsigned TYPE_LSB = 0;
  localparam int unsigned POISON_LSB = 4;
  localparam int unsigned SEQ_LSB = 5;
  localparam int unsigned ACK_LSB = 15;
  localparam int unsigned CREDIT_LSB = 25;
  localparam int unsigned SLOT_CODE_LSB = 36;
  localparam int unsigned CKIND_LSB = 4;

  typedef logic [SEQ_W-1:0] seq_t;
  typedef logic [CREDIT_W-1:0] credit_t;
  typedef logic [VC_W-1:0] vc_t;
  typedef logic [TYPE_W-1:0] ftype_t;

  // TYPE: 0 control flit, 1..15 data flit using slots 0..TYPE-1.
  localparam ftype_t FTYPE_CTRL = 4'd0;

  // ACK value meaning "no data flit accepted yet"; the first SEQ after link init is 0.
  localparam seq_t ACK_NONE = '1;

  // Per-slot code in the data-flit header: EOM marks the last slot of a message.
  typedef struct packed {
    logic eom;
    vc_t  vc;
  } slot_code_t;

  // Data-flit header. The last member is bit 0 of the flit.
  typedef struct packed {
    slot_code_t [SLOTS_PER_FLIT-1:0] slot_code;  // bits 36..95, slot k at 36+4k
    credit_t                         credit;     // bits 25..35, VC = SEQ mod NUM_VCS
    seq_t                            ack;        // bits 15..24
    seq_t                            seq;        // bits 5..14
    logic                            poison;     // bit 4
    ftype_t                          ftype;      // bits 0..3
  } dhdr_t;

  // Control-flit kinds (header bits 4..7 when TYPE = 0). Other codes are bad control flits.
  typedef enum logic [CKIND_W-1:0] {
    CK_NULL   = 4'd0,  // null idle: a constant flit, carries nothing
    CK_ACK    = 4'd1,  // standalone ACK
    CK_NACK   = 4'd2,  // NACK: resend from ACK+1
    CK_CREDIT = 4'd3,  // standalone credit flit
    CK_INIT   = 4'd4,  // link-init handshake
    CK_RESYNC = 4'd5   // first control flit after a retrain
  } ckind_e;

  // Control-flit header. ACK at the same position as in data flits.
  typedef struct packed {
    logic [HDR_W-1:25] rsvd_hi;  // zero
    seq_t              ack;      // bits 15..24 (zero in the null idle flit)
    logic [14:8]       rsvd_lo;  // zero
    ckind_e            kind;     // bits 4..7
    ftype_t            ftype;    // bits 0..3, FTYPE_CTRL
  } chdr_t;

  // Control-flit body: every non-null control flit carries every VC's cumulative credit count
  // in slot 0 (16 bits per VC, count in the low 11 bits) and the link-init fields in slot 1.
  localparam int unsigned CTL_CREDIT_LSB = HDR_W;  // bit 96: VC v at 96+16v
  localparam int unsigned CTL_CREDIT_STRIDE = 16;
  localparam int unsigned CTL_INIT_LSB = HDR_W + SLOT_W;  // bit 224

  // Link-init fields (flit bits 224 to 249; protocol page, link-init handshake).
  typedef struct packed {
    logic [SLOT_W-1:26] rsvd;        // zero
    logic [7:0]         echo;        // EPOCH of the last CK_INIT received (with echo_valid)
    logic               echo_valid;  // a CK_INIT received since the link reset or since the
                                     // lanes last left data mode
    logic [7:0]         cfg_id;      // configuration identity, must match the far end
    logic [7:0]         epoch;       // link resets of this end since its block reset, mod 256
    logic               seen;        // a current CK_INIT received since the link reset
  } init_fields_t;

  function automatic int unsigned ctl_credit_lsb(int unsigned vc);
    return CTL_CREDIT_LSB + CTL_CREDIT_STRIDE * vc;
  endfunction

  // Configuration identity carried in link-init flits: number of VCs and lanes.
  function automatic logic [7:0] cfg_id(int unsigned num_vcs, int unsigned num_lanes);
    return {4'(num_vcs - 1), 4'(num_lanes - 1)};
  endfunction

  // ---------------------------------------------------------------------------------------
  // Slot stream between gys_rx_check and gys_rx_buf (lane-to-core FIFO entries)
  // ---------------------------------------------------------------------------------------
  // Each entry carries SLOTS_PER_ROW = ROW_W / SLOT_W slot positions; a flit is 16 positions
  // (15 slots and one empty position at the end).
  typedef struct packed {
    logic valid;   // the position holds a slot of an accepted data flit
    logic eom;     // last slot of its message
    logic poison;  // with eom: the message is poisoned
    vc_t  vc;
  } slot_tag_t;

  localparam int unsigned SLOT_TAG_W = $bits(slot_tag_t);

  // Receive mode of the slot stream, set at the link reset (RX_CTRL.CUT_THROUGH).
  typedef enum logic {
    RXM_STORE_FWD = 1'b0,  // a flit's entries leave gys_rx_check after its CRC and sequence check
    RXM_CUT_THRU  = 1'b1   // entries leave as rows arrive, tentative until the flit's verdict
  } rx_mode_e;

  // Per-entry control of the slot stream. Store-and-forward entries are all zero (committed).
  // In cut-through every entry of a data flit is tentative; the flit's last entry (entry
  // ROWS_PER_FLIT-1, sent even with no valid slot) carries the verdict of the whole flit: good
  // commits every tentative slot since the previous verdict, bad rolls them back. flit_tgl
  // alternates per flit, so that the receive buffer rolls back a flit whose verdict was lost.
  typedef struct packed {
    logic tentative;  // the entry's slots wait for a verdict
    logic verdict;    // this entry closes its flit (with tentative)
    logic good;       // with verdict: commit (1) or roll back (0) the flit
    logic flit_tgl;   // with tentative: flit index modulo 2
  } entry_ctl_t;

  localparam int unsigned ENTRY_CTL_W = $bits(entry_ctl_t);

  // Width of the per-VC slot counts from gys_rx_buf to gys_credit (received, freed): a good
  // verdict in cut-through reports up to SLOTS_PER_FLIT slots of one VC in one cycle.
  localparam int unsigned RX_CNT_W = $clog2(SLOTS_PER_FLIT + 1);

  // ---------------------------------------------------------------------------------------
  // Lane format
  // ---------------------------------------------------------------------------------------
  typedef logic [1:0] sync_hdr_t;  // bit 0 is sent first
  localparam sync_hdr_t SH_DATA = 2'b01;
  localparam sync_hdr_t SH_CTRL = 2'b10;

  // Control block type, payload bits 7:0.
  typedef enum logic [7:0] {
    BT_LIDLE = 8'h1E,  // lane idle during training
    BT_SKIP  = 8'h2D,  // clock compensation, dropped before deskew
    BT_AM    = 8'h4B,  // alignment marker
    BT_TS1   = 8'h55,  // training sequence 1
    BT_TS2   = 8'h66,  // training sequence 2
    // The same sequences from an end that offers FEC. Every code is at least four bits from
    // every other code and from every other code's complement (an inverted lane).
    BT_TS1F  = 8'h33,  // training sequence 1, FEC offered
    BT_TS2F  = 8'h78   // training sequence 2, FEC offered
  } btype_e;

  // Lane-off code of a LIDLE block, payload bits 15:8 (bits 63:16 zero). LOFF_WAIT: the
  // sender has the lane failed for a reason that waits on this end (not trained, or this
  // end's repair request); every other LIDLE carries LOFF_NONE.
  localparam int unsigned LOFF_LSB = 8;
  localparam logic [7:0] LOFF_NONE = 8'h00;
  localparam logic [7:0] LOFF_WAIT = 8'hA5;
  localparam logic [63:0] WAIT_LIDLE_BLK = 64'({LOFF_WAIT, BT_LIDLE});  // the wait LIDLE payload

  // Width code, the log2 of the number of active logical lanes.
  typedef enum logic [1:0] {
    WIDTH_X1 = 2'd0,
    WIDTH_X2 = 2'd1,
    WIDTH_X4 = 2'd2,
    WIDTH_X8 = 2'd3
  } width_e;

  localparam int unsigned LANE_ID_W = 4;  // logical or physical lane number
  localparam logic [LANE_ID_W-1:0] LANE_UNUSED = 4'hF;
  localparam int unsigned MAX_PHY = MAX_LANES + 1;

  // Alignment marker payload. The last member is payload bit 0.
  localparam logic [31:0] AM_PATTERN = 32'hC3A5_0F96;
  typedef struct packed {
    logic [31:0]          pattern;  // AM_PATTERN
    logic [7:0]           bip_inv;  // complement of bip
    logic [7:0]           bip;      // BIP-8 of the lane's blocks since the previous AM
    width_e               width;
    logic [1:0]           rsvd_w;   // zero
    logic [LANE_ID_W-1:0] lane;     // logical lane number
    btype_e               btype;    // BT_AM
  } am_blk_t;

  // AM candidates. A good AM has the control header and the exact type and pattern; a damaged
  // AM is any other block whose header is not SH_DATA and whose type and pattern (the 40 bits
  // AM_CMP_W) differ from BT_AM and AM_PATTERN in at most AM_TOL_BITS. Aligned, a lane loses
  // the alignment at its AM_LOSS_CHECKS-th failed AM check in a row.
  localparam int unsigned AM_TOL_BITS = 6;
  localparam int unsigned AM_LOSS_CHECKS = 4;
  localparam int unsigned AM_CMP_W = 40;  // type (payload bits 7:0) and pattern (63:32)
  localparam int unsigned AM_GRP_W = 8;  // mismatches are counted per byte, then summed
  localparam int unsigned AM_GRP_CNT_W = 4;  // mismatches of one byte, 0 to 8
  localparam int unsigned AM_MIS_W = 6;  // mismatches of the 40 bits, 0 to 40

  // AM kind of a received block, the flag of a deskew FIFO entry.
  typedef enum logic [1:0] {
    AMK_DATA    = 2'd0,  // not an AM: a data block (or an invalid header kept as data)
    AMK_GOOD    = 2'd1,  // good AM
    AMK_DAMAGED = 2'd2   // damaged AM
  } am_kind_e;

  // Mismatches of one byte against a constant: a tree of two-input adds (2, 3, 4 bits).
  function automatic logic [AM_GRP_CNT_W-1:0] am_grp_mis(logic [AM_GRP_W-1:0] x);
    logic [3:0][1:0] p2;
    logic [1:0][2:0] p4;
    for (int unsigned i = 0; i < 4; i++) begin
      p2[i] = {1'b0, x[2*i]} + {1'b0, x[2*i+1]};
    end
    for (int unsigned i = 0; i < 2; i++) begin
      p4[i] = {1'b0, p2[2*i]} + {1'b0, p2[2*i+1]};
    end
    return {1'b0, p4[0]} + {1'b0, p4[1]};
  endfunction

  // Mismatches of a block's type and pattern against BT_AM and AM_PATTERN: five byte counts
  // summed in a tree ((t + p0) + (p1 + p2)) + p3, no carry chain across the 40 bits.
  function automatic logic [AM_MIS_W-1:0] am_mismatch(logic [63:0] blk);
    logic [AM_CMP_W-1:0] x;
    logic [4:0][AM_GRP_CNT_W-1:0] g;
    logic [1:0][AM_GRP_CNT_W:0] s2;
    x = {blk[63:32] ^ AM_PATTERN, blk[7:0] ^ 8'(BT_AM)};
    for (int unsigned i = 0; i < 5; i++) begin
      g[i] = am_grp_mis(x[AM_GRP_W*i+:AM_GRP_W]);
    end
    for (int unsigned i = 0; i < 2; i++) begin
      s2[i] = {1'b0, g[2*i]} + {1'b0, g[2*i+1]};
    end
    return AM_MIS_W'(s2[0]) + AM_MIS_W'(s2[1]) + AM_MIS_W'(g[4]);
  endfunction

  // AM kind of one 64-bit block and its header (applied per block at any lane word width).
  function automatic am_kind_e am_kind(logic [63:0] blk, sync_hdr_t hdr);
    am_kind_e k;
    k = AMK_DATA;
    if ((hdr == SH_CTRL) && (blk[7:0] == 8'(BT_AM)) && (blk[63:32] == AM_PATTERN)) begin
      k = AMK_GOOD;
    end else if ((hdr != SH_DATA) && (am_mismatch(blk) <= AM_MIS_W'(AM_TOL_BITS))) begin
      k = AMK_DAMAGED;
    end
    return k;
  endfunction

  // Training sequence payload (TS1 and TS2). The last member is payload bit 0.
  localparam int unsigned TS_PATTERN_W = 10;
  localparam logic [TS_PATTERN_W-1:0] TS_PATTERN = 10'h25B;
  // AM interval field of a TS: the sender's am_interval in units of 32 data blocks.
  localparam int unsigned TS_AM_W = 11;
  localparam int unsigned TS_AM_LSB = 5;  // am_interval bits below this are not carried
  // Lane-state generation of an end: steps at its software clears, link resets and returns to
  // full width, at most once between two of its TS or repair requests (modulo 256). Carried in
  // its TS and in its repair requests, so that the far end knows when this end trains its
  // lanes again and can ignore a request older than that.
  localparam int unsigned LSG_W = 8;
  typedef logic [LSG_W-1:0] lsg_t;
  typedef struct packed {
    logic [TS_PATTERN_W-1:0] pattern;   // TS_PATTERN
    logic [7:0]              cfg_id;    // configuration identity
    logic [MAX_PHY-1:0]      rx_good;   // far-end physical lanes this end receives well
    logic [TS_AM_W-1:0]      am_int;    // am_interval / 32 of the sender's transmit side
    lsg_t                    lsg;       // the sender's lane-state generation
    width_e                  width;     // TS2: the width this end transmits at
    logic [LANE_ID_W-1:0]    phy_lane;  // physical transmit lane number
    logic [LANE_ID_W-1:0]    log_lane;  // TS2: logical lane number, LANE_UNUSED if not used
    btype_e                  btype;     // BT_TS1 or BT_TS2 (BT_TS1F, BT_TS2F: FEC offered)
  } ts_blk_t;

  // A TS block type of either kind, and whether it offers FEC.
  function automatic logic is_ts1(btype_e t);
    return (t == BT_TS1) || (t == BT_TS1F);
  endfunction

  function automatic logic is_ts2(btype_e t);
    return (t == BT_TS2) || (t == BT_TS2F);
  endfunction

  function automatic logic ts_fec_offer(btype_e t);
    return (t == BT_TS1F) || (t == BT_TS2F);
  endfunction

  // Lane transmit mode chosen by gys_train for each physical lane.
  typedef enum logic [2:0] {
    LTX_IDLE = 3'd0,  // BT_LIDLE blocks
    LTX_TS1  = 3'd1,
    LTX_TS2  = 3'd2,
    LTX_DATA = 3'd3,  // striped flits with AM and SKIP
    LTX_OFF  = 3'd4,  // lane not driven: constant BT_LIDLE, scrambled
    LTX_WAIT = 3'd6   // failed, waiting for the far end: constant wait LIDLE, scrambled
  } ltx_mode_e;

  // Reason a physical lane failed (gys_train o_lane_fail_reason), kept while it stays failed.
  localparam int unsigned LANE_FAIL_W = 4;
  typedef enum logic [LANE_FAIL_W-1:0] {
    LANE_FAIL_NONE        = 4'd0,  // lane not failed
    LANE_FAIL_NO_LOCK     = 4'd1,  // no block lock in time
    LANE_FAIL_NO_TRAIN    = 4'd2,  // lock, no TS exchange in time
    LANE_FAIL_BIP         = 4'd3,  // BIP errors over threshold
    LANE_FAIL_LOCK_LOST   = 4'd4,  // lock lost when ready or in use
    LANE_FAIL_SIG_LOST    = 4'd5,  // no lock or lock lost, no signal
    LANE_FAIL_ALIGN       = 4'd6,  // named by two alignment losses in a row or the watchdog
    LANE_FAIL_NUM_TIMEOUT = 4'd7,  // far-end numbering inconsistent at the numbering timeout
    LANE_FAIL_SW_FORCE    = 4'd8,  // failed by software
    LANE_FAIL_FAR_REQ     = 4'd9   // the far end's receiver failed it (sideband request)
  } lane_fail_e;

  // A lane failed for one of these reasons waits on the far end to train it again (it is sent
  // as the wait LIDLE, and counted for a return when the far end waits as well).
  function automatic logic fail_waits_far(lane_fail_e r);
    return (r == LANE_FAIL_NO_TRAIN) || (r == LANE_FAIL_FAR_REQ);
  endfunction

  // Cause of the last retrain or link restart (gys_train o_retrain_cause).
  localparam int unsigned RETRAIN_CAUSE_W = 4;
  typedef enum logic [RETRAIN_CAUSE_W-1:0] {
    RC_NONE         = 4'd0,   // no retrain since the block reset
    RC_REPLAY       = 4'd1,   // replay count reached
    RC_LOCK_LOST    = 4'd2,   // block lock lost on a lane in use
    RC_BIP          = 4'd3,   // BIP errors over threshold on a lane in use
    RC_ALIGN_LOST   = 4'd4,   // alignment lost
    RC_WATCHDOG     = 4'd5,   // alignment watchdog
    RC_FAR_TS1      = 4'd6,   // the far end sent TS1 (it restarted)
    RC_SW           = 4'd7,   // software retrain
    RC_FORCE_FAIL   = 4'd8,   // software failed a lane in use
    RC_FAR_REQ      = 4'd9,   // the far end asked to fail a lane in use
    RC_LINK_DISABLE = 4'd10,  // link disabled by software
    RC_CLEAR_FAILED = 4'd11,  // software cleared the failed lanes
    RC_RETURN       = 4'd12,  // a failed lane came back: return to full width
    RC_FAR_FEC      = 4'd13,  // the far end changed its FEC offer (link reset here)
    RC_LANE_ENABLE  = 4'd15   // the enabled lanes changed with the lanes up
  } retrain_cause_e;

  // PRBS test mode of a lane.
  typedef enum logic [1:0] {
    PRBS_OFF = 2'd0,
    PRBS_7   = 2'd1,
    PRBS_31  = 2'd2
  } prbs_mode_e;

  // ---------------------------------------------------------------------------------------
  // Tuning values (shadowed registers, applied together) and their reset values
  // ---------------------------------------------------------------------------------------
  localparam int unsigned TS_ENTRIES = 64;  // QoS time-slot table

  typedef struct packed {
    logic [MAX_VCS-1:0][3:0]            prio;       // 15 is the highest priority
    logic [MAX_VCS-1:0][15:0]           tb_rate;    // tokens per core cycle, 1/256 slot
    logic [MAX_VCS-1:0][11:0]           tb_depth;   // bucket depth, slots
    logic [TS_ENTRIES-1:0][MAX_VCS-1:0] ts_table;   // VCs allowed in each time slot
    logic [15:0]                        ts_period;  // core cycles per time slot
    logic                               ts_en;      // 0: every VC allowed at all times
  } qos_cfg_t;

  typedef struct packed {
    logic [15:0] flush_timeout;  // core cycles without a new message before a partial flit
                                 // closes; 0 closes as soon as nothing is pending
  } pack_cfg_t;

  typedef struct packed {
    logic [15:0] replay_timer;    // lane cycles without ACK progress before go-back-N
    logic [3:0]  replay_limit;    // consecutive replays without progress before a retrain
    logic [5:0]  ack_coal_count;  // accepted flits before a standalone ACK
    logic [15:0] ack_coal_timer;  // lane cycles before a pending ACK is sent standalone
  } replay_cfg_t;

  typedef struct packed {
    logic [MAX_VCS-1:0][9:0]  reserve_pages;  // pages reserved for each VC
    logic [MAX_VCS-1:0][10:0] cap_slots;      // most credit outstanding per VC, <= 1023
    logic [MAX_VCS-1:0][10:0] thresh_slots;   // unreturned credit that asks for a credit flit
    logic [15:0]              credit_timer;   // core cycles before pending credit is sent
  } credit_cfg_t;

  typedef struct packed {
    logic [15:0]        am_interval;     // data blocks per lane between AMs, multiple of 32
    logic [15:0]        skip_interval;   // blocks per lane between SKIPs
    logic [19:0]        init_timeout;    // lane cycles for a lane to initialize
    logic [15:0]        join_hold;       // lane cycles the link waits for a late lane
    logic [19:0]        watchdog;        // alignment watchdog, lane cycles
    logic [7:0]         bip_thresh;      // BIP errors per AM interval marking a lane failing
    logic [MAX_PHY-1:0] lane_enable;     // physical lanes allowed to train
    logic [MAX_PHY-1:0] tx_invert;       // transmit polarity inversion per physical lane
    logic [MAX_PHY-1:0] loopback;        // near-end loopback per physical lane
    prbs_mode_e         prbs_mode;       // PRBS test mode for the lanes in prbs_lanes
    logic [MAX_PHY-1:0] prbs_lanes;      // lanes in PRBS test mode
    logic               fec_req;         // offer FEC in training (latched at the link reset)
    logic [15:0]        fec_unc_thresh;  // uncorrectable flits per window for the interrupt
    logic [4:0]         fec_unc_win;     // window of 2^fec_unc_win lane cycles
  } lane_cfg_t;

  function automatic qos_cfg_t qos_cfg_default();
    qos_cfg_t c;
    c = '0;
    for (int v = 0; v < MAX_VCS; v++) begin
      c.prio[v] = 4'd8;
      c.tb_rate[v] = 16'd96;  // 0.375 slot per core cycle
      c.tb_depth[v] = 12'd64;
    end
    for (int t = 0; t < TS_ENTRIES; t++) begin
      c.ts_table[t] = '1;
    end
    c.ts_period = 16'd64;
    c.ts_en = 1'b0;
    return c;
  endfunction

  function automatic pack_cfg_t pack_cfg_default();
    pack_cfg_t c;
    c.flush_timeout = 16'd0;  // a partial flit closes as soon as nothing is pending
    return c;
  endfunction

  function automatic replay_cfg_t replay_cfg_default();
    replay_cfg_t c;
    c.replay_timer   = 16'd1024;
    c.replay_limit   = 4'd4;
    c.ack_coal_count = 6'd4;
    c.ack_coal_timer = 16'd32;
    return c;
  endfunction

  // Reserve and cap depend on the buffer size: pages of one row (ROW_W bits).
  function automatic credit_cfg_t credit_cfg_default(int unsigned num_vcs, int unsigned rxbuf_bytes,
                                                     int unsigned row_bytes);
    credit_cfg_t c;
    int unsigned pages;
    int unsigned slots_per_page;
    int unsigned cap;
    c = '0;
    pages = rxbuf_bytes / row_bytes;
    slots_per_page = row_bytes / SLOT_BYTES;
    // One sixteenth of the pages reserved per VC at most; the rest is the shared pool.
    cap = (pages * slots_per_page) / 2;
    if (cap > 1023) cap = 1023;
    for (int v = 0; v < MAX_VCS; v++) begin
      if (v < num_vcs) begin
        c.reserve_pages[v] = 10'(pages / (2 * num_vcs * 2));
        c.cap_slots[v] = 11'(cap);
        c.thresh_slots[v] = 11'(4 * slots_per_page);
      end
    end
    c.credit_timer = 16'd64;
    return c;
  endfunction

  function automatic lane_cfg_t lane_cfg_default(int unsigned num_phy);
    lane_cfg_t c;
    c = '0;
    c.am_interval = 16'd1024;
    c.skip_interval = 16'd1024;
    c.init_timeout = 20'd200000;
    c.join_hold = 16'd4096;
    c.watchdog = 20'd65536;
    c.bip_thresh = 8'd4;
    for (int p = 0; p < MAX_PHY; p++) begin
      c.lane_enable[p] = (p < num_phy);
    end
    c.prbs_mode = PRBS_OFF;
    c.fec_req = 1'b0;
    c.fec_unc_thresh = 16'd0;
    c.fec_unc_win = 5'd20;
    return c;
  endfunction

  // ---------------------------------------------------------------------------------------
  // CRC-32: polynomial 0x04C11DB7 in reflected form, register preset to all ones, bits taken
  // in index order (bit 0 of byte 0 first), result complemented, stored at bytes 252..255 with
  // CRC bit 0 in bit 0 of byte 252. Over "123456789" it gives 0xCBF43926.
  // ---------------------------------------------------------------------------------------
  localparam logic [31:0] CRC32_POLY_REFL = 32'hEDB8_8320;
  localparam logic [31:0] CRC32_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC32_XOROUT = 32'hFFFF_FFFF;

  // One bit of the reflected CRC-32 register.
  function automatic logic [31:0] crc32_bit(logic [31:0] crc, logic d);
    logic fb;
    fb  = crc[0] ^ d;
    crc = crc >> 1;
    if (fb) crc = crc ^ CRC32_POLY_REFL;
    return crc;
  endfunction

  // After n_bits data bits taken from register state s, the register is S(s) ^ D(d), both
  // linear. crc32_smask(n, j) has bit k set when state bit k reaches register bit j;
  // crc32_dmask(n, j) has bit i set when data bit i (i < n) reaches register bit j.
  function automatic logic [31:0] crc32_smask(int unsigned n_bits, int unsigned out_bit);
    logic [31:0] y;
    // Row out_bit of the n-step state map, walked with the transposed step: a zero data bit
    // maps r to (r >> 1) ^ (r[0] ? POLY : 0), whose transpose maps a row y to
    // {y[30:0], ^(y & POLY)} (linear time instead of one walk per state bit).
    y = 32'h1 << out_bit;
    for (int i = 0; i < int'(n_bits); i++) y = {y[30:0], ^(y & CRC32_POLY_REFL)};
    return y;
  endfunction

  function automatic logic [MAX_ROW_W-1:0] crc32_dmask(int unsigned n_bits, int unsigned out_bit);
    logic [MAX_ROW_W-1:0] m;
    logic [31:0] r;
    m = '0;
    // Data bit k followed by n_bits-1-k zero bits, from a zero register: walking k down from
    // the last bit, each step adds one zero bit to the previous bit's register (linear time).
    r = crc32_bit(32'h0, 1'b1);
    for (int k = int'(n_bits) - 1; k >= 0; k--) begin
      m[k] = r[out_bit];
      r = crc32_bit(r, 1'b0);
    end
    return m;
  endfunction

  // The null idle flit is all zeros but its CRC (CK_NULL = 0, ACK and credit fields zero).
  function automatic logic [31:0] null_flit_crc();
    logic [31:0] r;
    r = CRC32_INIT;
    for (int i = 0; i < 8 * CRC_BYTE; i++) r = crc32_bit(r, 1'b0);
    return r ^ CRC32_XOROUT;
  endfunction

  localparam logic [31:0] NULL_FLIT_CRC = 32'hA663_59F1;  // null_flit_crc(), spec example

  // ---------------------------------------------------------------------------------------
  // Gray code of the clock-crossing counters (pointers and event counts), up to GRAY_MAX_W
  // bits: callers pass their counter zero-extended and keep the low bits of the result
  // (leading zeros stay zeros both ways, so the width does not change the code).
  // ---------------------------------------------------------------------------------------
  localparam int unsigned GRAY_MAX_W = 16;
  typedef logic [GRAY_MAX_W-1:0] gray_t;

  function automatic gray_t bin2gray(gray_t b);
    return b ^ (b >> 1);
  endfunction

  function automatic gray_t gray2bin(gray_t g);
    gray_t b;
    b[GRAY_MAX_W-1] = g[GRAY_MAX_W-1];
    for (int i = GRAY_MAX_W - 2; i >= 0; i--) begin
      b[i] = b[i+1] ^ g[i];
    end
    return b;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Sequence and credit windows
  // ---------------------------------------------------------------------------------------
  // A cumulative value v is a forward move from cur when (v - cur) mod 2^W lies in 1..limit.
  function automatic bit seq_fwd(seq_t cur, seq_t v, seq_t limit);
    seq_t d;
    d = v - cur;
    return (d != '0) && (d <= limit);
  endfunction

  localparam credit_t CREDIT_WINDOW = 11'd1023;  // largest legal credit step

  function automatic bit credit_fwd(credit_t cur, credit_t v);
    credit_t d;
    d = v - cur;
    return (d != '0) && (d <= CREDIT_WINDOW);
  endfunction

endpackage
