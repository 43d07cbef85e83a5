// gys_reg_pkg: register map of Geyser-C2C: address blocks, register offsets, interrupt cause
//              bits, the internal register bus and the status structs given to gys_regs.
//
// Function: the constants of the register map in doc/registers.rst (offsets are byte
//           addresses in the 16-bit APB space, every register 32 bits wide and word aligned),
//           the request/response types of the core-domain register bus between gys_regs,
//           gys_dbg and gys_sb, the remote-access types of the sideband, and the status
//           and interrupt-cause structs.
// Latency:  none (types and constants only).
// Handshakes: register bus: a request is a single-cycle strobe (req_valid) to a target with
//           no request outstanding; the target answers with exactly one single-cycle rsp_valid
//           one or more cycles later. Remote master: valid/ready request, rsp_valid strobe.
package gys_reg_pkg;

  import gys_cfg_pkg::MAX_VCS;
  import gys_cfg_pkg::MAX_LANES;

  localparam int unsigned MAX_PHY = MAX_LANES + 1;
  localparam int unsigned REG_ADDR_W = 16;
  localparam int unsigned REG_DATA_W = 32;

  typedef logic [REG_ADDR_W-1:0] reg_addr_t;
  typedef logic [REG_DATA_W-1:0] reg_data_t;

  // ---------------------------------------------------------------------------------------
  // Register bus (core domain) and remote accesses
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic       write;
    reg_addr_t  addr;   // byte address; bits 1:0 ignored
    reg_data_t  wdata;
    logic [3:0] wstrb;  // byte enables of a write
  } reg_req_t;

  typedef struct packed {
    reg_data_t rdata;  // zero for writes and errors
    logic      err;    // unmapped, write to read-only, or remote access failed
  } reg_rsp_t;

  // ---------------------------------------------------------------------------------------
  // Address blocks
  // ---------------------------------------------------------------------------------------
  localparam reg_addr_t BLK_GEN = 16'h0000;  // identity, apply, controls (APB domain)
  localparam reg_addr_t BLK_TUNE = 16'h0100;  // shadowed tuning values (APB domain)
  localparam reg_addr_t BLK_TSTAB = 16'h0200;  // QoS time-slot table, shadowed (APB domain)
  localparam reg_addr_t BLK_STATUS = 16'h0400;  // live status (core domain, wait states)
  localparam reg_addr_t BLK_IRQ = 16'h0500;  // interrupts (core domain)
  localparam reg_addr_t BLK_INJ = 16'h0600;  // error injection (APB domain)
  localparam reg_addr_t BLK_DBG = 16'h1000;  // gys_dbg, 0x1000..0x1FFF (core domain)
  localparam reg_addr_t BLK_SB = 16'h2000;  // gys_sb, 0x2000..0x20FF (core domain)
  localparam reg_addr_t BLK_REMOTE = 16'h8000;  // window onto the far end's 0x0000..0x7FFF

  // ---------------------------------------------------------------------------------------
  // GEN block
  // ---------------------------------------------------------------------------------------
  localparam reg_addr_t R_ID = 16'h0000;  // RO
  localparam reg_addr_t R_CONFIG0 = 16'h0004;  // RO
  localparam reg_addr_t R_CONFIG1 = 16'h0008;  // RO
  localparam reg_addr_t R_SCRATCH = 16'h000C;  // RW
  localparam reg_addr_t R_APPLY = 16'h0010;  // WO
  localparam reg_addr_t R_APPLY_STATUS = 16'h0014;  // RO
  localparam reg_addr_t R_LAST_ACCESS = 16'h0018;  // RO
  localparam reg_addr_t R_CONTROL = 16'h0020;  // RW
  localparam reg_addr_t R_CMD = 16'h0024;  // WO
  localparam reg_addr_t R_FORCE_FAIL = 16'h0028;  // WO

  localparam logic [15:0] ID_MAGIC = 16'h6C2C;
  localparam logic [7:0] ID_VERSION = 8'h01;

  // R_CMD bits
  localparam int unsigned CMD_SW_RETRAIN = 0;
  localparam int unsigned CMD_CLEAR_FAILED = 1;

  // ---------------------------------------------------------------------------------------
  // TUNE block (shadowed)
  // ---------------------------------------------------------------------------------------
  localparam reg_addr_t R_REPLAY_TIMER = 16'h0100;
  localparam reg_addr_t R_REPLAY_LIMIT = 16'h0104;
  localparam reg_addr_t R_ACK_COAL = 16'h0108;
  localparam reg_addr_t R_CREDIT_TIMER = 16'h010C;
  localparam reg_addr_t R_PACK_FLUSH = 16'h0110;
  localparam reg_addr_t R_AM_INTERVAL = 16'h0114;
  localparam reg_addr_t R_SKIP_INTERVAL = 16'h0118;
  localparam reg_addr_t R_INIT_TIMEOUT = 16'h011C;
  localparam reg_addr_t R_JOIN_HOLD = 16'h0120;
  localparam reg_addr_t R_WATCHDOG = 16'h0124;
  localparam reg_addr_t R_BIP_THRESH = 16'h0128;
  localparam reg_addr_t R_LANE_ENABLE = 16'h012C;
  localparam reg_addr_t R_TX_INVERT = 16'h0130;
  localparam reg_addr_t R_LOOPBACK = 16'h0134;
  localparam reg_addr_t R_PRBS = 16'h0138;
  localparam reg_addr_t R_TS_CTRL = 16'h013C;
  localparam reg_addr_t R_QOS_PRIO = 16'h0140;
  localparam reg_addr_t R_QOS_RATE0 = 16'h0160;  // + 4 * vc
  localparam reg_addr_t R_CREDIT_RESERVE0 = 16'h0180;  // + 4 * vc
  localparam reg_addr_t R_CREDIT_CAP0 = 16'h01A0;  // + 4 * vc
  localparam reg_addr_t R_FEC_CTRL = 16'h01C0;
  localparam reg_addr_t R_RX_CTRL = 16'h01C4;  // [0] CUT_THROUGH, link reset
  localparam reg_addr_t R_TS_TABLE0 = 16'h0200;  // + 4 * entry, 64 entries

  // ---------------------------------------------------------------------------------------
  // STATUS block (live, read through the core domain)
  // ---------------------------------------------------------------------------------------
  localparam reg_addr_t R_LINK_STATUS = 16'h0400;
  localparam reg_addr_t R_LANE_STATUS = 16'h0404;
  localparam reg_addr_t R_LANE_FAILED = 16'h0408;
  localparam reg_addr_t R_LINK_STICKY = 16'h040C;
  localparam reg_addr_t R_TX_MAP = 16'h0410;
  localparam reg_addr_t R_RX_MAP = 16'h0414;
  localparam reg_addr_t R_FAIL_REASON0 = 16'h0418;
  localparam reg_addr_t R_FAIL_REASON1 = 16'h041C;
  localparam reg_addr_t R_REPLAY_STATUS = 16'h0420;
  localparam reg_addr_t R_FRAME_ERR = 16'h0424;  // W1C
  localparam reg_addr_t R_FEC_STATUS = 16'h0428;
  localparam reg_addr_t R_CREDIT_STATUS0 = 16'h0440;  // + 4 * vc
  localparam reg_addr_t R_PRBS_ERR_CNT0 = 16'h0480;  // + 4 * physical lane; write clears

  // ---------------------------------------------------------------------------------------
  // IRQ block: per line, raw (W1C), enable (RW), status (RO, raw & enable), set (W1S)
  // ---------------------------------------------------------------------------------------
  localparam reg_addr_t R_IRQ_ERR_RAW = 16'h0500;
  localparam reg_addr_t R_IRQ_ERR_EN = 16'h0504;
  localparam reg_addr_t R_IRQ_ERR_STATUS = 16'h0508;
  localparam reg_addr_t R_IRQ_ERR_SET = 16'h050C;
  localparam reg_addr_t R_IRQ_LINK_RAW = 16'h0510;
  localparam reg_addr_t R_IRQ_LINK_EN = 16'h0514;
  localparam reg_addr_t R_IRQ_LINK_STATUS = 16'h0518;
  localparam reg_addr_t R_IRQ_LINK_SET = 16'h051C;
  localparam reg_addr_t R_IRQ_DBG_RAW = 16'h0520;
  localparam reg_addr_t R_IRQ_DBG_EN = 16'h0524;
  localparam reg_addr_t R_IRQ_DBG_STATUS = 16'h0528;
  localparam reg_addr_t R_IRQ_DBG_SET = 16'h052C;

  // Error interrupt causes
  localparam int unsigned IRQ_ERR_W = 19;
  localparam int unsigned IE_CRC_ERR = 0;
  localparam int unsigned IE_SEQ_GAP = 1;
  localparam int unsigned IE_BAD_CTRL = 2;
  localparam int unsigned IE_BAD_SLOT = 3;
  localparam int unsigned IE_SLOT_OVERFLOW = 4;
  localparam int unsigned IE_RXB_OVERRUN = 5;
  localparam int unsigned IE_FRAME_ERR = 6;
  localparam int unsigned IE_RXB_LEN_ERR = 7;
  localparam int unsigned IE_EB_ERR = 8;
  localparam int unsigned IE_DESKEW_OVF = 9;
  localparam int unsigned IE_BIP_ERR = 10;
  localparam int unsigned IE_TRACE_AXI = 11;
  localparam int unsigned IE_SB_CRC = 12;
  localparam int unsigned IE_SB_DOWN = 13;
  localparam int unsigned IE_RMT_ERR = 14;
  localparam int unsigned IE_TIMER_EXPIRY = 15;
  localparam int unsigned IE_LINK_DEAD = 16;
  localparam int unsigned IE_FAR_ERR = 17;
  localparam int unsigned IE_FEC_UNC = 18;

  // Link interrupt causes
  localparam int unsigned IRQ_LINK_W = 8;
  localparam int unsigned IL_LINK_UP = 0;
  localparam int unsigned IL_LINK_DOWN = 1;
  localparam int unsigned IL_RETRAIN = 2;
  localparam int unsigned IL_LANE_FAIL = 3;
  localparam int unsigned IL_TX_READY_DROP = 4;
  localparam int unsigned IL_LINK_DEAD = 5;
  localparam int unsigned IL_PARAM_MISMATCH = 6;
  localparam int unsigned IL_FAR_LINK = 7;

  // Debug interrupt causes
  localparam int unsigned IRQ_DBG_W = 5;
  localparam int unsigned ID_TRACE_TRIGGER = 0;
  localparam int unsigned ID_TRACE_DONE = 1;
  localparam int unsigned ID_DRAIN_DONE = 2;
  localparam int unsigned ID_CNT_OVF = 3;
  localparam int unsigned ID_FAR_DBG = 4;

  typedef struct packed {
    logic [IRQ_DBG_W-1:0]  dbg;
    logic [IRQ_LINK_W-1:0] link;
    logic [IRQ_ERR_W-1:0]  err;
  } irq_vec_t;

  // ---------------------------------------------------------------------------------------
  // INJ block
  // ---------------------------------------------------------------------------------------
  localparam reg_addr_t R_INJ_CTRL = 16'h0600;
  localparam reg_addr_t R_INJ_SPACING = 16'h0604;
  localparam reg_addr_t R_INJ_CMD = 16'h0608;
  localparam reg_addr_t R_INJ_COUNT = 16'h060C;
  localparam reg_addr_t R_INJ_FEC = 16'h0610;

  typedef enum logic [3:0] {
    INJ_FLIT_CRC  = 4'd0,
    INJ_SEQ       = 4'd1,
    INJ_ACK_DROP  = 4'd2,
    INJ_NACK_DROP = 4'd3,
    INJ_BIT_FLIP  = 4'd4,
    INJ_POISON    = 4'd5,
    INJ_SB_CRC    = 4'd6,
    INJ_PRBS_ERR  = 4'd7,
    INJ_FEC_SYM   = 4'd8
  } inj_kind_e;

  // ---------------------------------------------------------------------------------------
  // DBG block (gys_dbg)
  // ---------------------------------------------------------------------------------------
  localparam reg_addr_t R_DBG_CTRL = 16'h1000;
  localparam reg_addr_t R_DBG_CMD = 16'h1004;
  localparam reg_addr_t R_CNT_OVF0 = 16'h1008;  // W1C, counters 0..31
  localparam reg_addr_t R_CNT_OVF1 = 16'h100C;  // W1C, counters 32..63
  localparam reg_addr_t R_CNT_SEL0 = 16'h1100;  // + 4 * counter
  localparam reg_addr_t R_CNT_VAL0 = 16'h1200;  // + 8 * counter: low word, high word
  localparam reg_addr_t R_HIST_CFG = 16'h1400;
  localparam reg_addr_t R_HIST_COUNT = 16'h1404;
  localparam reg_addr_t R_HIST_MIN = 16'h1408;
  localparam reg_addr_t R_HIST_MAX = 16'h140C;
  localparam reg_addr_t R_HIST_LAST = 16'h1410;
  localparam reg_addr_t R_HIST_SUM_LO = 16'h1414;
  localparam reg_addr_t R_HIST_SUM_HI = 16'h1418;
  localparam reg_addr_t R_HIST_BIN0 = 16'h1440;  // + 4 * bin, 16 bins
  localparam reg_addr_t R_HIST_THRESH0 = 16'h1480;  // + 4 * i, 15 thresholds
  localparam reg_addr_t R_TRACE_PRE = 16'h1600;
  localparam reg_addr_t R_TRACE_POST = 16'h1604;
  localparam reg_addr_t R_TRACE_MASK = 16'h1608;
  localparam reg_addr_t R_TRACE_TRIG = 16'h160C;
  localparam reg_addr_t R_TRACE_TRIG_CNT = 16'h1610;
  localparam reg_addr_t R_TRACE_TRIG_THR_LO = 16'h1614;
  localparam reg_addr_t R_TRACE_TRIG_THR_HI = 16'h1618;
  localparam reg_addr_t R_TRACE_STATUS = 16'h161C;
  localparam reg_addr_t R_TRACE_DROPPED = 16'h1620;
  localparam reg_addr_t R_TRACE_TRIG_IDX = 16'h1624;
  localparam reg_addr_t R_TRACE_START_IDX = 16'h1628;
  localparam reg_addr_t R_DRAIN_BASE_LO = 16'h1700;
  localparam reg_addr_t R_DRAIN_BASE_HI = 16'h1704;
  localparam reg_addr_t R_DRAIN_SIZE = 16'h1708;
  localparam reg_addr_t R_DRAIN_CTRL = 16'h170C;
  localparam reg_addr_t R_DRAIN_WPTR = 16'h1710;
  localparam reg_addr_t R_DRAIN_STATUS = 16'h1714;
  localparam reg_addr_t R_DRAIN_ERR_ADDR_LO = 16'h1718;
  localparam reg_addr_t R_DRAIN_ERR_ADDR_HI = 16'h171C;
  localparam reg_addr_t R_DRAIN_ERR_RESP = 16'h1720;
  localparam reg_addr_t R_DRAIN_SLVERR_CNT = 16'h1724;
  localparam reg_addr_t R_DRAIN_DECERR_CNT = 16'h1728;
  localparam reg_addr_t R_DRAIN_BEATS = 16'h172C;

  // R_DBG_CMD bits (write 1 to act)
  localparam int unsigned DC_CNT_CLEAR = 0;
  localparam int unsigned DC_CNT_SNAPSHOT = 1;
  localparam int unsigned DC_HIST_CLEAR = 2;
  localparam int unsigned DC_TRACE_ARM = 3;
  localparam int unsigned DC_TRACE_TRIGGER = 4;
  localparam int unsigned DC_TRACE_STOP = 5;
  localparam int unsigned DC_DRAIN_START = 6;
  localparam int unsigned DC_DRAIN_RESUME = 7;
  localparam int unsigned DC_DRAIN_ABORT = 8;

  // Trace states (R_TRACE_STATUS[1:0])
  typedef enum logic [1:0] {
    TRACE_IDLE      = 2'd0,
    TRACE_ARMED     = 2'd1,
    TRACE_TRIGGERED = 2'd2,
    TRACE_DONE      = 2'd3
  } trace_state_e;

  // ---------------------------------------------------------------------------------------
  // SB block (gys_sb)
  // ---------------------------------------------------------------------------------------
  localparam reg_addr_t R_SB_CTRL = 16'h2000;
  localparam reg_addr_t R_SB_TIMEOUT = 16'h2004;
  localparam reg_addr_t R_SB_STATUS = 16'h2008;
  localparam reg_addr_t R_SB_STICKY = 16'h200C;  // W1C
  localparam reg_addr_t R_SB_TX_PKTS = 16'h2010;
  localparam reg_addr_t R_SB_RX_PKTS = 16'h2014;
  localparam reg_addr_t R_SB_CRC_ERRS = 16'h2018;
  localparam reg_addr_t R_SB_RETRIES = 16'h201C;
  localparam reg_addr_t R_SB_LOCAL_PARAM = 16'h2020;
  localparam reg_addr_t R_SB_FAR_PARAM = 16'h2024;
  localparam reg_addr_t R_SB_FAR_INTERVALS = 16'h2028;
  localparam reg_addr_t R_SB_FAR_IRQ_ERR = 16'h202C;
  localparam reg_addr_t R_SB_FAR_IRQ_LINK = 16'h2030;
  localparam reg_addr_t R_SB_FAR_IRQ_DBG = 16'h2034;
  localparam reg_addr_t R_SB_REPAIR_CNT = 16'h2038;
  localparam reg_addr_t R_SB_RMT_TIMEOUT = 16'h203C;

  // Training parameters exchanged over the sideband (R_SB_LOCAL_PARAM, R_SB_FAR_PARAM).
  typedef struct packed {
    logic [15:0]        skip_interval;
    logic [15:0]        am_interval;
    logic               ready;          // this end is ready to train (transmit ready, enabled)
    logic [7:0]         cfg_id;         // gys_pkg::cfg_id
    logic [1:0]         width;          // gys_pkg::width_e this end transmits at
    logic               spare_avail;    // a spare lane is enabled and not failed
    logic [MAX_PHY-1:0] good_lanes;     // enabled physical lanes not failed
  } sb_param_t;

  // ---------------------------------------------------------------------------------------
  // Status given to gys_regs
  // ---------------------------------------------------------------------------------------
  // Lane domain (crossed by gys_regs as a snapshot).
  typedef struct packed {
    logic [3:0]                train_state;
    logic                      lanes_up;
    logic                      init_done;
    logic [1:0]                tx_width;
    logic [1:0]                rx_width;
    logic [3:0]                retrain_cause;         // gys_pkg::retrain_cause_e
    logic [MAX_LANES-1:0][3:0] tx_map;                // physical lane per logical lane
    logic [MAX_LANES-1:0][3:0] rx_map;
    logic [MAX_PHY-1:0]        lane_failed;
    logic [MAX_PHY-1:0][3:0]   fail_reason;           // gys_pkg::lane_fail_e
    logic [MAX_PHY-1:0]        rx_locked;
    logic [MAX_PHY-1:0]        prbs_locked;
    logic                      tx_ready_drop_sticky;
    logic                      link_down_sticky;
    logic [15:0]               replay_outstanding;
    logic [15:0]               rtt_last;
    logic                      fec_active;            // FEC on in the current link
    logic                      fec_offer;             // this end's offer, latched at link reset
    logic                      fec_far_offer;         // the far end's offer, from its TS
  } lane_status_t;

  // Core domain.
  typedef struct packed {
    logic [MAX_VCS-1:0][10:0] credit_avail;      // transmit credit available, slots
    logic [MAX_VCS-1:0][10:0] held_slots;        // receive slots held per VC
    logic [MAX_VCS-1:0]       frame_err_sticky;  // gys_tx_qos framing-error sticky
  } core_status_t;

  // Debug and sideband interrupt causes (core domain, single-cycle pulses).
  typedef struct packed {
    logic trace_trigger;
    logic trace_done;
    logic drain_done;
    logic cnt_ovf;
    logic axi_err;  // SLVERR or DECERR on the trace master
  } dbg_irq_t;

  typedef struct packed {
    logic crc_err;
    logic down;            // retry limit reached
    logic rmt_err;         // a remote access completed with an error
    logic param_mismatch;  // far-end training parameters do not match this end's
    logic far_err;         // the far end's error interrupt cause set rose
    logic far_link;
    logic far_dbg;
  } sb_irq_t;

endpackage
