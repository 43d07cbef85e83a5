/*
 * gys_c2c_regs.h: register map of one Geyser-C2C instance (doc/registers.rst).
 *
 * Byte offsets in the 16-bit APB space; every register is 32 bits wide and word aligned.
 * For each field: GYS_<REG>_<FIELD>_SHIFT (position of bit 0) and GYS_<REG>_<FIELD>_MASK
 * (the field's bits in place). Per-VC, per-lane and per-entry registers are macros of the
 * index. Hand-written from the register page; rtl/pkg/gys_reg_pkg.sv holds the same values
 * for the RTL.
 */
#ifndef GYS_C2C_REGS_H
#define GYS_C2C_REGS_H

#define GYS_FIELD(shift, width) ((((1ul << (width)) - 1ul) << (shift)) & 0xFFFFFFFFul)
#define GYS_GET(val, name) (((val) & name##_MASK) >> name##_SHIFT)
#define GYS_SET(name, fval) ((((unsigned long)(fval)) << name##_SHIFT) & name##_MASK)

/* Blocks */
#define GYS_BLK_GEN 0x0000u
#define GYS_BLK_TUNE 0x0100u
#define GYS_BLK_TSTAB 0x0200u
#define GYS_BLK_STATUS 0x0400u
#define GYS_BLK_IRQ 0x0500u
#define GYS_BLK_INJ 0x0600u
#define GYS_BLK_DBG 0x1000u
#define GYS_BLK_SB 0x2000u
#define GYS_BLK_REMOTE 0x8000u /* offset X reaches the far end's register X (0..0x7FFF) */
#define GYS_REMOTE_SPAN 0x8000u

/* ---------------------------------------------------------------------------------------- */
/* GEN block                                                                                */
/* ---------------------------------------------------------------------------------------- */
#define GYS_ID 0x0000u /* RO */
#define GYS_ID_CFG_SHIFT 0
#define GYS_ID_CFG_MASK GYS_FIELD(0, 8)
#define GYS_ID_VERSION_SHIFT 8
#define GYS_ID_VERSION_MASK GYS_FIELD(8, 8)
#define GYS_ID_MAGIC_SHIFT 16
#define GYS_ID_MAGIC_MASK GYS_FIELD(16, 16)
#define GYS_ID_MAGIC_VALUE 0x6C2Cu
#define GYS_ID_VERSION_VALUE 0x01u

#define GYS_CONFIG0 0x0004u /* RO */
#define GYS_CONFIG0_NUM_LANES_SHIFT 0
#define GYS_CONFIG0_NUM_LANES_MASK GYS_FIELD(0, 8)
#define GYS_CONFIG0_NUM_VCS_SHIFT 8
#define GYS_CONFIG0_NUM_VCS_MASK GYS_FIELD(8, 8)
#define GYS_CONFIG0_LOG2_REPLAY_SHIFT 16
#define GYS_CONFIG0_LOG2_REPLAY_MASK GYS_FIELD(16, 8)
#define GYS_CONFIG0_LOG2_TRACE_SHIFT 24
#define GYS_CONFIG0_LOG2_TRACE_MASK GYS_FIELD(24, 8)

#define GYS_CONFIG1 0x0008u /* RO */
#define GYS_CONFIG1_LOG2_RXBUF_SHIFT 0
#define GYS_CONFIG1_LOG2_RXBUF_MASK GYS_FIELD(0, 8)
#define GYS_CONFIG1_NUM_COUNTERS_SHIFT 8
#define GYS_CONFIG1_NUM_COUNTERS_MASK GYS_FIELD(8, 8)
#define GYS_CONFIG1_DESKEW_DEPTH_SHIFT 16
#define GYS_CONFIG1_DESKEW_DEPTH_MASK GYS_FIELD(16, 8)

#define GYS_SCRATCH 0x000Cu /* RW */

#define GYS_APPLY 0x0010u /* WO */
#define GYS_APPLY_GO_SHIFT 0
#define GYS_APPLY_GO_MASK GYS_FIELD(0, 1)

#define GYS_APPLY_STATUS 0x0014u /* RO */
#define GYS_APPLY_STATUS_BUSY_SHIFT 0
#define GYS_APPLY_STATUS_BUSY_MASK GYS_FIELD(0, 1)
#define GYS_APPLY_STATUS_IGNORED_SHIFT 1
#define GYS_APPLY_STATUS_IGNORED_MASK GYS_FIELD(1, 1)
#define GYS_APPLY_STATUS_COUNT_SHIFT 8
#define GYS_APPLY_STATUS_COUNT_MASK GYS_FIELD(8, 8)

#define GYS_LAST_ACCESS 0x0018u /* RO */
#define GYS_LAST_ACCESS_PPROT_SHIFT 0
#define GYS_LAST_ACCESS_PPROT_MASK GYS_FIELD(0, 3)
#define GYS_LAST_ACCESS_WRITE_SHIFT 8
#define GYS_LAST_ACCESS_WRITE_MASK GYS_FIELD(8, 1)
#define GYS_LAST_ACCESS_ERR_SHIFT 9
#define GYS_LAST_ACCESS_ERR_MASK GYS_FIELD(9, 1)

#define GYS_CONTROL 0x0020u /* RW */
#define GYS_CONTROL_LINK_DISABLE_SHIFT 0
#define GYS_CONTROL_LINK_DISABLE_MASK GYS_FIELD(0, 1)

#define GYS_CMD 0x0024u /* WO */
#define GYS_CMD_SW_RETRAIN_SHIFT 0
#define GYS_CMD_SW_RETRAIN_MASK GYS_FIELD(0, 1)
#define GYS_CMD_CLEAR_FAILED_SHIFT 1
#define GYS_CMD_CLEAR_FAILED_MASK GYS_FIELD(1, 1)

#define GYS_FORCE_FAIL 0x0028u /* WO: bit p fails physical lane p */
#define GYS_FORCE_FAIL_LANES_SHIFT 0
#define GYS_FORCE_FAIL_LANES_MASK GYS_FIELD(0, 9)

/* ---------------------------------------------------------------------------------------- */
/* TUNE block (shadows; APPLY copies them to the units)                                     */
/* ---------------------------------------------------------------------------------------- */
#define GYS_REPLAY_TIMER 0x0100u /* apply */
#define GYS_REPLAY_TIMER_CYCLES_SHIFT 0
#define GYS_REPLAY_TIMER_CYCLES_MASK GYS_FIELD(0, 16)

#define GYS_REPLAY_LIMIT 0x0104u /* apply */
#define GYS_REPLAY_LIMIT_COUNT_SHIFT 0
#define GYS_REPLAY_LIMIT_COUNT_MASK GYS_FIELD(0, 4)

#define GYS_ACK_COAL 0x0108u /* apply */
#define GYS_ACK_COAL_COUNT_SHIFT 0
#define GYS_ACK_COAL_COUNT_MASK GYS_FIELD(0, 6)
#define GYS_ACK_COAL_TIMER_SHIFT 16
#define GYS_ACK_COAL_TIMER_MASK GYS_FIELD(16, 16)

#define GYS_CREDIT_TIMER 0x010Cu /* apply */
#define GYS_CREDIT_TIMER_CYCLES_SHIFT 0
#define GYS_CREDIT_TIMER_CYCLES_MASK GYS_FIELD(0, 16)

#define GYS_PACK_FLUSH 0x0110u /* apply */
#define GYS_PACK_FLUSH_CYCLES_SHIFT 0
#define GYS_PACK_FLUSH_CYCLES_MASK GYS_FIELD(0, 16)

#define GYS_AM_INTERVAL 0x0114u /* link reset */
/* data blocks per lane, multiple of 32 (bits 4:0 ignored); the far end may use another value */
#define GYS_AM_INTERVAL_BLOCKS_SHIFT 0
#define GYS_AM_INTERVAL_BLOCKS_MASK GYS_FIELD(0, 16)

#define GYS_SKIP_INTERVAL 0x0118u /* apply */
#define GYS_SKIP_INTERVAL_BLOCKS_SHIFT 0
#define GYS_SKIP_INTERVAL_BLOCKS_MASK GYS_FIELD(0, 16)

#define GYS_INIT_TIMEOUT 0x011Cu /* apply */
#define GYS_INIT_TIMEOUT_CYCLES_SHIFT 0
#define GYS_INIT_TIMEOUT_CYCLES_MASK GYS_FIELD(0, 20)

#define GYS_JOIN_HOLD 0x0120u /* apply */
#define GYS_JOIN_HOLD_CYCLES_SHIFT 0
#define GYS_JOIN_HOLD_CYCLES_MASK GYS_FIELD(0, 16)

#define GYS_WATCHDOG 0x0124u /* apply */
#define GYS_WATCHDOG_CYCLES_SHIFT 0
#define GYS_WATCHDOG_CYCLES_MASK GYS_FIELD(0, 20)

#define GYS_BIP_THRESH 0x0128u /* apply */
#define GYS_BIP_THRESH_BITS_SHIFT 0
#define GYS_BIP_THRESH_BITS_MASK GYS_FIELD(0, 8)

#define GYS_LANE_ENABLE 0x012Cu /* link reset: bit p enables physical lane p */
#define GYS_LANE_ENABLE_LANES_SHIFT 0
#define GYS_LANE_ENABLE_LANES_MASK GYS_FIELD(0, 9)

#define GYS_TX_INVERT 0x0130u /* apply */
#define GYS_TX_INVERT_LANES_SHIFT 0
#define GYS_TX_INVERT_LANES_MASK GYS_FIELD(0, 9)

#define GYS_LOOPBACK 0x0134u /* link reset */
#define GYS_LOOPBACK_LANES_SHIFT 0
#define GYS_LOOPBACK_LANES_MASK GYS_FIELD(0, 9)

#define GYS_PRBS 0x0138u /* apply */
#define GYS_PRBS_MODE_SHIFT 0
#define GYS_PRBS_MODE_MASK GYS_FIELD(0, 2)
#define GYS_PRBS_MODE_OFF 0u
#define GYS_PRBS_MODE_PRBS7 1u
#define GYS_PRBS_MODE_PRBS31 2u
#define GYS_PRBS_LANES_SHIFT 16
#define GYS_PRBS_LANES_MASK GYS_FIELD(16, 9)

#define GYS_TS_CTRL 0x013Cu /* apply */
#define GYS_TS_CTRL_PERIOD_SHIFT 0
#define GYS_TS_CTRL_PERIOD_MASK GYS_FIELD(0, 16)
#define GYS_TS_CTRL_EN_SHIFT 16
#define GYS_TS_CTRL_EN_MASK GYS_FIELD(16, 1)

#define GYS_QOS_PRIO 0x0140u /* apply: 4 bits per VC, 15 highest */
#define GYS_QOS_PRIO_VC_SHIFT(v) (4u * (v))
#define GYS_QOS_PRIO_VC_MASK(v) (0xFul << (4u * (v)))

#define GYS_QOS_RATE(v) (0x0160u + 4u * (v)) /* refill */
#define GYS_QOS_RATE_RATE_SHIFT 0
#define GYS_QOS_RATE_RATE_MASK GYS_FIELD(0, 16)
#define GYS_QOS_RATE_DEPTH_SHIFT 16
#define GYS_QOS_RATE_DEPTH_MASK GYS_FIELD(16, 12)

#define GYS_CREDIT_RESERVE(v) (0x0180u + 4u * (v)) /* link reset */
#define GYS_CREDIT_RESERVE_PAGES_SHIFT 0
#define GYS_CREDIT_RESERVE_PAGES_MASK GYS_FIELD(0, 10)

#define GYS_CREDIT_CAP(v) (0x01A0u + 4u * (v))
#define GYS_CREDIT_CAP_CAP_SHIFT 0 /* link reset */
#define GYS_CREDIT_CAP_CAP_MASK GYS_FIELD(0, 11)
#define GYS_CREDIT_CAP_THRESH_SHIFT 16 /* apply */
#define GYS_CREDIT_CAP_THRESH_MASK GYS_FIELD(16, 11)

#define GYS_FEC_CTRL 0x01C0u
#define GYS_FEC_CTRL_REQ_SHIFT 0 /* link reset: offer FEC in training */
#define GYS_FEC_CTRL_REQ_MASK GYS_FIELD(0, 1)
#define GYS_FEC_CTRL_UNC_WIN_SHIFT 8 /* apply: window of 2^UNC_WIN lane cycles */
#define GYS_FEC_CTRL_UNC_WIN_MASK GYS_FIELD(8, 5)
#define GYS_FEC_CTRL_UNC_THRESH_SHIFT 16 /* apply: uncorrectable flits per window, 0 off */
#define GYS_FEC_CTRL_UNC_THRESH_MASK GYS_FIELD(16, 16)
#define GYS_FEC_CTRL_UNC_WIN_RESET 20u

#define GYS_RX_CTRL 0x01C4u /* link reset */
#define GYS_RX_CTRL_CUT_THROUGH_SHIFT 0 /* receive mode: 0 store-and-forward, 1 cut-through */
#define GYS_RX_CTRL_CUT_THROUGH_MASK GYS_FIELD(0, 1)

/* TSTAB block: TS_TABLE[t], t = 0..63, bit v allows VC v in time slot t (wrap) */
#define GYS_TS_ENTRIES 64u
#define GYS_TS_TABLE(t) (0x0200u + 4u * (t))
#define GYS_TS_TABLE_VCS_SHIFT 0
#define GYS_TS_TABLE_VCS_MASK GYS_FIELD(0, 8)

/* ---------------------------------------------------------------------------------------- */
/* STATUS block (core domain: wait states)                                                  */
/* ---------------------------------------------------------------------------------------- */
#define GYS_LINK_STATUS 0x0400u /* RO */
#define GYS_LINK_STATUS_TRAIN_STATE_SHIFT 0
#define GYS_LINK_STATUS_TRAIN_STATE_MASK GYS_FIELD(0, 4)
#define GYS_LINK_STATUS_LANES_UP_SHIFT 4
#define GYS_LINK_STATUS_LANES_UP_MASK GYS_FIELD(4, 1)
#define GYS_LINK_STATUS_INIT_DONE_SHIFT 5
#define GYS_LINK_STATUS_INIT_DONE_MASK GYS_FIELD(5, 1)
#define GYS_LINK_STATUS_TX_WIDTH_SHIFT 6
#define GYS_LINK_STATUS_TX_WIDTH_MASK GYS_FIELD(6, 2)
#define GYS_LINK_STATUS_RX_WIDTH_SHIFT 8
#define GYS_LINK_STATUS_RX_WIDTH_MASK GYS_FIELD(8, 2)
#define GYS_LINK_STATUS_RETRAIN_CAUSE_SHIFT 12
#define GYS_LINK_STATUS_RETRAIN_CAUSE_MASK GYS_FIELD(12, 4)
#define GYS_LINK_STATUS_CUT_THROUGH_SHIFT 16 /* receive mode in effect since the last link reset */
#define GYS_LINK_STATUS_CUT_THROUGH_MASK GYS_FIELD(16, 1)

#define GYS_LANE_STATUS 0x0404u /* RO */
#define GYS_LANE_STATUS_BLOCK_LOCK_SHIFT 0
#define GYS_LANE_STATUS_BLOCK_LOCK_MASK GYS_FIELD(0, 9)
#define GYS_LANE_STATUS_PRBS_LOCK_SHIFT 16
#define GYS_LANE_STATUS_PRBS_LOCK_MASK GYS_FIELD(16, 9)

#define GYS_LANE_FAILED 0x0408u /* RO */
#define GYS_LANE_FAILED_LANES_SHIFT 0
#define GYS_LANE_FAILED_LANES_MASK GYS_FIELD(0, 9)

#define GYS_LINK_STICKY 0x040Cu /* RO */
#define GYS_LINK_STICKY_TX_READY_DROP_SHIFT 0
#define GYS_LINK_STICKY_TX_READY_DROP_MASK GYS_FIELD(0, 1)
#define GYS_LINK_STICKY_LINK_DOWN_SHIFT 1
#define GYS_LINK_STICKY_LINK_DOWN_MASK GYS_FIELD(1, 1)

#define GYS_TX_MAP 0x0410u /* RO: physical lane of logical lane l */
#define GYS_RX_MAP 0x0414u /* RO */
#define GYS_MAP_LANE_SHIFT(l) (4u * (l))
#define GYS_MAP_LANE_MASK(l) (0xFul << (4u * (l)))

#define GYS_FAIL_REASON0 0x0418u /* RO: lanes 0..7 */
#define GYS_FAIL_REASON1 0x041Cu /* RO: lane 8 */
#define GYS_FAIL_REASON(p) (((p) < 8u) ? GYS_FAIL_REASON0 : GYS_FAIL_REASON1)
#define GYS_FAIL_REASON_SHIFT(p) (4u * ((p) & 7u))
#define GYS_FAIL_REASON_MASK(p) (0xFul << (4u * ((p) & 7u)))

#define GYS_REPLAY_STATUS 0x0420u /* RO */
#define GYS_REPLAY_STATUS_OUTSTANDING_SHIFT 0
#define GYS_REPLAY_STATUS_OUTSTANDING_MASK GYS_FIELD(0, 16)
#define GYS_REPLAY_STATUS_RTT_SHIFT 16
#define GYS_REPLAY_STATUS_RTT_MASK GYS_FIELD(16, 16)

#define GYS_FRAME_ERR 0x0424u /* W1C: bit v per VC */
#define GYS_FRAME_ERR_VCS_SHIFT 0
#define GYS_FRAME_ERR_VCS_MASK GYS_FIELD(0, 8)

#define GYS_FEC_STATUS 0x0428u /* RO */
#define GYS_FEC_STATUS_ACTIVE_SHIFT 0 /* FEC on in the current link */
#define GYS_FEC_STATUS_ACTIVE_MASK GYS_FIELD(0, 1)
#define GYS_FEC_STATUS_OFFER_SHIFT 1 /* this end's offer, latched at the last link reset */
#define GYS_FEC_STATUS_OFFER_MASK GYS_FIELD(1, 1)
#define GYS_FEC_STATUS_FAR_OFFER_SHIFT 2 /* the far end's offer on the lanes in use */
#define GYS_FEC_STATUS_FAR_OFFER_MASK GYS_FIELD(2, 1)

#define GYS_CREDIT_STATUS(v) (0x0440u + 4u * (v)) /* RO */
#define GYS_CREDIT_STATUS_AVAIL_SHIFT 0
#define GYS_CREDIT_STATUS_AVAIL_MASK GYS_FIELD(0, 11)
#define GYS_CREDIT_STATUS_HELD_SHIFT 16
#define GYS_CREDIT_STATUS_HELD_MASK GYS_FIELD(16, 11)

#define GYS_PRBS_ERR_CNT(p) (0x0480u + 4u * (p)) /* WC */
#define GYS_PRBS_ERR_CNT_COUNT_SHIFT 0
#define GYS_PRBS_ERR_CNT_COUNT_MASK GYS_FIELD(0, 16)

/* ---------------------------------------------------------------------------------------- */
/* IRQ block: per line RAW (W1C), EN (RW), STATUS (RO), SET (W1S)                           */
/* ---------------------------------------------------------------------------------------- */
#define GYS_IRQ_ERR_RAW 0x0500u
#define GYS_IRQ_ERR_EN 0x0504u
#define GYS_IRQ_ERR_STATUS 0x0508u
#define GYS_IRQ_ERR_SET 0x050Cu
#define GYS_IRQ_LINK_RAW 0x0510u
#define GYS_IRQ_LINK_EN 0x0514u
#define GYS_IRQ_LINK_STATUS 0x0518u
#define GYS_IRQ_LINK_SET 0x051Cu
#define GYS_IRQ_DBG_RAW 0x0520u
#define GYS_IRQ_DBG_EN 0x0524u
#define GYS_IRQ_DBG_STATUS 0x0528u
#define GYS_IRQ_DBG_SET 0x052Cu

#define GYS_IRQ_ERR_ALL GYS_FIELD(0, 19)
#define GYS_IE_CRC_ERR (1ul << 0)
#define GYS_IE_SEQ_GAP (1ul << 1)
#define GYS_IE_BAD_CTRL (1ul << 2)
#define GYS_IE_BAD_SLOT (1ul << 3)
#define GYS_IE_SLOT_OVERFLOW (1ul << 4)
#define GYS_IE_RXB_OVERRUN (1ul << 5)
#define GYS_IE_FRAME_ERR (1ul << 6)
#define GYS_IE_RXB_LEN_ERR (1ul << 7)
#define GYS_IE_EB_ERR (1ul << 8)
#define GYS_IE_DESKEW_OVF (1ul << 9)
#define GYS_IE_BIP_ERR (1ul << 10)
#define GYS_IE_TRACE_AXI (1ul << 11)
#define GYS_IE_SB_CRC (1ul << 12)
#define GYS_IE_SB_DOWN (1ul << 13)
#define GYS_IE_RMT_ERR (1ul << 14)
#define GYS_IE_TIMER_EXPIRY (1ul << 15)
#define GYS_IE_LINK_DEAD (1ul << 16)
#define GYS_IE_FAR_ERR (1ul << 17)
#define GYS_IE_FEC_UNC (1ul << 18)

#define GYS_IRQ_LINK_ALL GYS_FIELD(0, 8)
#define GYS_IL_LINK_UP (1ul << 0)
#define GYS_IL_LINK_DOWN (1ul << 1)
#define GYS_IL_RETRAIN (1ul << 2)
#define GYS_IL_LANE_FAIL (1ul << 3)
#define GYS_IL_TX_READY_DROP (1ul << 4)
#define GYS_IL_LINK_DEAD (1ul << 5)
#define GYS_IL_PARAM_MISMATCH (1ul << 6)
#define GYS_IL_FAR_LINK (1ul << 7)

#define GYS_IRQ_DBG_ALL GYS_FIELD(0, 5)
#define GYS_ID_TRACE_TRIGGER (1ul << 0)
#define GYS_ID_TRACE_DONE (1ul << 1)
#define GYS_ID_DRAIN_DONE (1ul << 2)
#define GYS_ID_CNT_OVF (1ul << 3)
#define GYS_ID_FAR_DBG (1ul << 4)

/* ---------------------------------------------------------------------------------------- */
/* INJ block                                                                                */
/* ---------------------------------------------------------------------------------------- */
#define GYS_INJ_CTRL 0x0600u /* RW */
#define GYS_INJ_CTRL_KIND_SHIFT 0
#define GYS_INJ_CTRL_KIND_MASK GYS_FIELD(0, 4)
#define GYS_INJ_CTRL_LANE_SHIFT 8
#define GYS_INJ_CTRL_LANE_MASK GYS_FIELD(8, 4)
#define GYS_INJ_CTRL_BIT_SHIFT 16
#define GYS_INJ_CTRL_BIT_MASK GYS_FIELD(16, 7)
#define GYS_INJ_CTRL_VC_SHIFT 24
#define GYS_INJ_CTRL_VC_MASK GYS_FIELD(24, 3)
#define GYS_INJ_CTRL_REPEAT_SHIFT 31
#define GYS_INJ_CTRL_REPEAT_MASK GYS_FIELD(31, 1)
#define GYS_INJ_KIND_FLIT_CRC 0u
#define GYS_INJ_KIND_SEQ 1u
#define GYS_INJ_KIND_ACK_DROP 2u
#define GYS_INJ_KIND_NACK_DROP 3u
#define GYS_INJ_KIND_BIT_FLIP 4u
#define GYS_INJ_KIND_POISON 5u
#define GYS_INJ_KIND_SB_CRC 6u
#define GYS_INJ_KIND_PRBS_ERR 7u
#define GYS_INJ_KIND_FEC_SYM 8u

#define GYS_INJ_SPACING 0x0604u /* RW: APB cycles, below 64 acts as 64 */
#define GYS_INJ_SPACING_CYCLES_SHIFT 0
#define GYS_INJ_SPACING_CYCLES_MASK GYS_FIELD(0, 24)

#define GYS_INJ_CMD 0x0608u /* WO */
#define GYS_INJ_CMD_GO_SHIFT 0
#define GYS_INJ_CMD_GO_MASK GYS_FIELD(0, 1)
#define GYS_INJ_CMD_STOP_SHIFT 1
#define GYS_INJ_CMD_STOP_MASK GYS_FIELD(1, 1)

#define GYS_INJ_COUNT 0x060Cu /* RO */

#define GYS_INJ_FEC 0x0610u /* RW: fields of kind GYS_INJ_KIND_FEC_SYM */
#define GYS_INJ_FEC_LANE_SHIFT 0 /* logical lane */
#define GYS_INJ_FEC_LANE_MASK GYS_FIELD(0, 3)
#define GYS_INJ_FEC_POS_SHIFT 8 /* first lane byte */
#define GYS_INJ_FEC_POS_MASK GYS_FIELD(8, 8)
#define GYS_INJ_FEC_COUNT_SHIFT 16 /* bytes: 0 acts as 1, above 16 as 16 */
#define GYS_INJ_FEC_COUNT_MASK GYS_FIELD(16, 5)
#define GYS_INJ_FEC_COUNT_MAX 16u
#define GYS_INJ_FEC_VAL_SHIFT 24 /* XOR value: 0 acts as 0x01 */
#define GYS_INJ_FEC_VAL_MASK GYS_FIELD(24, 8)

/* ---------------------------------------------------------------------------------------- */
/* DBG block (gys_dbg)                                                                      */
/* ---------------------------------------------------------------------------------------- */
#define GYS_DBG_CTRL 0x1000u /* RW */
#define GYS_DBG_CTRL_EN_SHIFT 0
#define GYS_DBG_CTRL_EN_MASK GYS_FIELD(0, 1)
#define GYS_DBG_CTRL_FREEZE_SHIFT 1
#define GYS_DBG_CTRL_FREEZE_MASK GYS_FIELD(1, 1)

#define GYS_DBG_CMD 0x1004u /* WO */
#define GYS_DBG_CMD_CNT_CLEAR (1ul << 0)
#define GYS_DBG_CMD_CNT_SNAPSHOT (1ul << 1)
#define GYS_DBG_CMD_HIST_CLEAR (1ul << 2)
#define GYS_DBG_CMD_TRACE_ARM (1ul << 3)
#define GYS_DBG_CMD_TRACE_TRIGGER (1ul << 4)
#define GYS_DBG_CMD_TRACE_STOP (1ul << 5)
#define GYS_DBG_CMD_DRAIN_START (1ul << 6)
#define GYS_DBG_CMD_DRAIN_RESUME (1ul << 7)
#define GYS_DBG_CMD_DRAIN_ABORT (1ul << 8)

#define GYS_CNT_OVF0 0x1008u /* W1C: counters 0..31 */
#define GYS_CNT_OVF1 0x100Cu /* W1C: counters 32..63 */

#define GYS_CNT_SEL(c) (0x1100u + 4u * (c)) /* RW */
#define GYS_CNT_SEL_EVENT_SHIFT 0
#define GYS_CNT_SEL_EVENT_MASK GYS_FIELD(0, 9)
#define GYS_CNT_SEL_EN_SHIFT 16
#define GYS_CNT_SEL_EN_MASK GYS_FIELD(16, 1)

#define GYS_CNT_VAL_LO(c) (0x1200u + 8u * (c)) /* RO: snapshot bits 31:0 */
#define GYS_CNT_VAL_HI(c) (0x1204u + 8u * (c)) /* RO: snapshot bits 47:32 in 15:0 */

#define GYS_HIST_CFG 0x1400u /* RW */
#define GYS_HIST_CFG_BASE_SHIFT 0
#define GYS_HIST_CFG_BASE_MASK GYS_FIELD(0, 16)
#define GYS_HIST_CFG_LOG2_WIDTH_SHIFT 16
#define GYS_HIST_CFG_LOG2_WIDTH_MASK GYS_FIELD(16, 4)
#define GYS_HIST_CFG_USE_THRESH_SHIFT 24
#define GYS_HIST_CFG_USE_THRESH_MASK GYS_FIELD(24, 1)
#define GYS_HIST_COUNT 0x1404u
#define GYS_HIST_MIN 0x1408u
#define GYS_HIST_MAX 0x140Cu
#define GYS_HIST_LAST 0x1410u
#define GYS_HIST_SUM_LO 0x1414u
#define GYS_HIST_SUM_HI 0x1418u
#define GYS_HIST_BINS 16u
#define GYS_HIST_BIN(i) (0x1440u + 4u * (i))
#define GYS_HIST_THRESH(i) (0x1480u + 4u * (i))

#define GYS_TRACE_PRE 0x1600u
#define GYS_TRACE_POST 0x1604u
#define GYS_TRACE_MASK 0x1608u /* bit g captures trace group g */
#define GYS_TRACE_MASK_ALL GYS_FIELD(0, 11)
#define GYS_TRG_CORE (1ul << 0)
#define GYS_TRG_SB (1ul << 1)
#define GYS_TRG_LINK_TX (1ul << 2)
#define GYS_TRG_LINK_RX (1ul << 3)
#define GYS_TRG_TRAIN (1ul << 4)
#define GYS_TRG_VC_TX (1ul << 5)
#define GYS_TRG_VC_RX (1ul << 6)
#define GYS_TRG_LANE_ERR (1ul << 7)
#define GYS_TRG_LANE_LOCK (1ul << 8)
#define GYS_TRG_LANE_SKIP (1ul << 9)
#define GYS_TRG_FEC (1ul << 10)
#define GYS_TRACE_TRIG 0x160Cu
#define GYS_TRACE_TRIG_CODE_SHIFT 0
#define GYS_TRACE_TRIG_CODE_MASK GYS_FIELD(0, 9)
#define GYS_TRACE_TRIG_CODE_CMP_SHIFT 16
#define GYS_TRACE_TRIG_CODE_CMP_MASK GYS_FIELD(16, 9)
#define GYS_TRACE_TRIG_ON_CODE_SHIFT 28
#define GYS_TRACE_TRIG_ON_CODE_MASK GYS_FIELD(28, 1)
#define GYS_TRACE_TRIG_ON_CNT_SHIFT 29
#define GYS_TRACE_TRIG_ON_CNT_MASK GYS_FIELD(29, 1)
#define GYS_TRACE_TRIG_CNT 0x1610u
#define GYS_TRACE_TRIG_THR_LO 0x1614u
#define GYS_TRACE_TRIG_THR_HI 0x1618u
#define GYS_TRACE_STATUS 0x161Cu
#define GYS_TRACE_STATUS_STATE_SHIFT 0
#define GYS_TRACE_STATUS_STATE_MASK GYS_FIELD(0, 2)
#define GYS_TRACE_STATE_IDLE 0u
#define GYS_TRACE_STATE_ARMED 1u
#define GYS_TRACE_STATE_TRIGGERED 2u
#define GYS_TRACE_STATE_DONE 3u
#define GYS_TRACE_STATUS_HELD_SHIFT 16
#define GYS_TRACE_STATUS_HELD_MASK GYS_FIELD(16, 12)
#define GYS_TRACE_STATUS_WRAPPED_SHIFT 31
#define GYS_TRACE_STATUS_WRAPPED_MASK GYS_FIELD(31, 1)
#define GYS_TRACE_DROPPED 0x1620u
#define GYS_TRACE_TRIG_IDX 0x1624u
#define GYS_TRACE_START_IDX 0x1628u

#define GYS_DRAIN_BASE_LO 0x1700u /* bits 31:4 of the byte address */
#define GYS_DRAIN_BASE_HI 0x1704u /* bits 47:32 in 15:0 */
#define GYS_DRAIN_SIZE 0x1708u
#define GYS_DRAIN_SIZE_BYTES_MASK GYS_FIELD(4, 20)
#define GYS_DRAIN_CTRL 0x170Cu
#define GYS_DRAIN_CTRL_BURST_SHIFT 0
#define GYS_DRAIN_CTRL_BURST_MASK GYS_FIELD(0, 5)
#define GYS_DRAIN_WPTR 0x1710u
#define GYS_DRAIN_STATUS 0x1714u
#define GYS_DRAIN_STATUS_BUSY_SHIFT 0
#define GYS_DRAIN_STATUS_BUSY_MASK GYS_FIELD(0, 1)
#define GYS_DRAIN_STATUS_ERROR_SHIFT 1
#define GYS_DRAIN_STATUS_ERROR_MASK GYS_FIELD(1, 1)
#define GYS_DRAIN_STATUS_DONE_SHIFT 2
#define GYS_DRAIN_STATUS_DONE_MASK GYS_FIELD(2, 1)
#define GYS_DRAIN_STATUS_OUTSTANDING_SHIFT 8
#define GYS_DRAIN_STATUS_OUTSTANDING_MASK GYS_FIELD(8, 4)
#define GYS_DRAIN_ERR_ADDR_LO 0x1718u
#define GYS_DRAIN_ERR_ADDR_HI 0x171Cu
#define GYS_DRAIN_ERR_RESP 0x1720u
#define GYS_DRAIN_ERR_RESP_BRESP_SHIFT 0
#define GYS_DRAIN_ERR_RESP_BRESP_MASK GYS_FIELD(0, 2)
#define GYS_DRAIN_ERR_RESP_VALID_SHIFT 31
#define GYS_DRAIN_ERR_RESP_VALID_MASK GYS_FIELD(31, 1)
#define GYS_DRAIN_SLVERR_CNT 0x1724u
#define GYS_DRAIN_DECERR_CNT 0x1728u
#define GYS_DRAIN_BEATS 0x172Cu

/* ---------------------------------------------------------------------------------------- */
/* SB block (gys_sb)                                                                        */
/* ---------------------------------------------------------------------------------------- */
#define GYS_SB_CTRL 0x2000u
#define GYS_SB_CTRL_HALF_PERIOD_SHIFT 0
#define GYS_SB_CTRL_HALF_PERIOD_MASK GYS_FIELD(0, 8)
#define GYS_SB_CTRL_RETRY_LIMIT_SHIFT 8
#define GYS_SB_CTRL_RETRY_LIMIT_MASK GYS_FIELD(8, 8)
#define GYS_SB_CTRL_EN_SHIFT 16
#define GYS_SB_CTRL_EN_MASK GYS_FIELD(16, 1)
#define GYS_SB_TIMEOUT 0x2004u
#define GYS_SB_STATUS 0x2008u
#define GYS_SB_STATUS_UP_SHIFT 0
#define GYS_SB_STATUS_UP_MASK GYS_FIELD(0, 1)
#define GYS_SB_STATUS_MISMATCH_SHIFT 1
#define GYS_SB_STATUS_MISMATCH_MASK GYS_FIELD(1, 1)
#define GYS_SB_STATUS_FAR_VALID_SHIFT 2
#define GYS_SB_STATUS_FAR_VALID_MASK GYS_FIELD(2, 1)
#define GYS_SB_STATUS_OUTSTANDING_SHIFT 8
#define GYS_SB_STATUS_OUTSTANDING_MASK GYS_FIELD(8, 4)
#define GYS_SB_STICKY 0x200Cu /* W1C */
#define GYS_SB_STICKY_DOWN (1ul << 0)
#define GYS_SB_STICKY_CRC_ERR (1ul << 1)
#define GYS_SB_STICKY_RMT_TIMEOUT (1ul << 2)
#define GYS_SB_TX_PKTS 0x2010u
#define GYS_SB_RX_PKTS 0x2014u
#define GYS_SB_CRC_ERRS 0x2018u
#define GYS_SB_RETRIES 0x201Cu
#define GYS_SB_LOCAL_PARAM 0x2020u
#define GYS_SB_FAR_PARAM 0x2024u
#define GYS_SB_PARAM_GOOD_LANES_SHIFT 0
#define GYS_SB_PARAM_GOOD_LANES_MASK GYS_FIELD(0, 9)
#define GYS_SB_PARAM_SPARE_SHIFT 9
#define GYS_SB_PARAM_SPARE_MASK GYS_FIELD(9, 1)
#define GYS_SB_PARAM_WIDTH_SHIFT 10
#define GYS_SB_PARAM_WIDTH_MASK GYS_FIELD(10, 2)
#define GYS_SB_PARAM_CFG_ID_SHIFT 12
#define GYS_SB_PARAM_CFG_ID_MASK GYS_FIELD(12, 8)
#define GYS_SB_PARAM_READY_SHIFT 20
#define GYS_SB_PARAM_READY_MASK GYS_FIELD(20, 1)
#define GYS_SB_FAR_INTERVALS 0x2028u
#define GYS_SB_FAR_INTERVALS_AM_SHIFT 0
#define GYS_SB_FAR_INTERVALS_AM_MASK GYS_FIELD(0, 16)
#define GYS_SB_FAR_INTERVALS_SKIP_SHIFT 16
#define GYS_SB_FAR_INTERVALS_SKIP_MASK GYS_FIELD(16, 16)
#define GYS_SB_FAR_IRQ_ERR 0x202Cu
#define GYS_SB_FAR_IRQ_LINK 0x2030u
#define GYS_SB_FAR_IRQ_DBG 0x2034u
#define GYS_SB_REPAIR_CNT 0x2038u
#define GYS_SB_REPAIR_CNT_SENT_SHIFT 0
#define GYS_SB_REPAIR_CNT_SENT_MASK GYS_FIELD(0, 16)
#define GYS_SB_REPAIR_CNT_RCVD_SHIFT 16
#define GYS_SB_REPAIR_CNT_RCVD_MASK GYS_FIELD(16, 16)
#define GYS_SB_RMT_TIMEOUT 0x203Cu
#define GYS_SB_RMT_TIMEOUT_CYCLES_MASK GYS_FIELD(0, 24)

#endif /* GYS_C2C_REGS_H */
