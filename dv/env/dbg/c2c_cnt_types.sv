// c2c_cnt_types: the types the counter check's classes share (c2c_cnt_plan, c2c_cnt_wire,
// c2c_cnt_predict, c2c_cnt_expect, c2c_cnt_check): the events with a prediction, the plans,
// the lane models' counts and the flit grid of a direction. Included in the environment's
// package ahead of those classes.

// Events with a prediction. P_MSG_IN to P_LINK_DOWN: the reference model's and the lane
// models' link-layer view (c2c_cnt_predict); the others: a test's own prediction or the
// sideband monitors (c2c_cnt_expect). Index: the VC of a per-VC group, the physical lane of
// a per-lane group.
typedef enum int {
  P_MSG_IN,
  P_SLOTS_IN,
  P_MSG_OUT,
  P_FRAME_ERR,
  P_RXB_OVERRUN,
  P_RXB_ABORT,  // cut-through only: planned by the cut-through tests (PLAN_CT)
  P_PACK_FLIT,
  P_TX_DATA,
  P_TX_CTRL,
  P_REPLAY,
  P_REPLAY_FLIT,
  P_TIMER,
  P_NACK_SENT,
  P_NACK_RCVD,
  P_ACK_SENT,
  P_INJ_CRC,
  P_INJ_SEQ,
  P_INJ_ACK_DROP,
  P_INJ_NACK_DROP,
  P_RX_DATA,
  P_RX_CTRL,
  P_CRC_ERR,
  P_SEQ_GAP,
  P_DUP,
  P_EPISODE,
  P_BAD_CTRL,
  P_BAD_SLOT,
  P_SLOT_OVERFLOW,
  P_ALIGN_LOST,
  P_RETRAIN,
  P_LANE_FAIL,
  P_LINK_DOWN,
  P_PACK_TIMEOUT,
  P_SB_TX_PKT,
  P_SB_RX_PKT,
  P_SB_CRC_ERR,
  P_SB_RETRY,
  P_SB_TIMEOUT,
  P_SB_DOWN,
  P_SB_DUP,
  P_SB_RMT_REQ,
  P_SB_REPAIR_TX,
  P_SB_REPAIR_RX,
  P_CREDIT_STALL,
  P_TOKEN_EMPTY,
  P_INJ_POISON,
  P_RXB_LEN_ERR,
  P_HDR_ERR,
  P_LOCK_GAINED,
  P_LOCK_LOST,
  P_SKIP_INS,
  P_SKIP_DEL,
  P_EB_ERR,
  P_PRBS_ERR,
  P_BAD_BLK,
  P_INJ_BIT_FLIP,
  P_AM_BAD,
  P_BIP_ERR,
  P_DESKEW_OVF
} pred_e;

// The last event of the link-layer view, and the first of the tests' own.
localparam pred_e CNT_LINK_LAST = P_LINK_DOWN;
localparam pred_e CNT_OWN_FIRST = P_PACK_TIMEOUT;

// Plans: which link-layer events come first, for the configurations with few counters.
typedef enum int {
  PLAN_TRAFFIC,
  PLAN_CONTROL,
  PLAN_LINK,
  PLAN_INJECT,
  PLAN_LANES,
  PLAN_CT
} plan_e;

// Lane-model counts of one direction (c2c_lane_if), at the clear and at the check.
typedef enum int {
  W_DATA,
  W_NEW,
  W_REPLAY_RUNS,
  W_CTRL,
  W_ACK,
  W_NACK,
  W_TRAININGS,
  W_TRAININGS_IDLE,
  W_LINK_INITS,
  W_UNTRACKED,
  W_BLOCK_HITS,
  W_NACK_HITS,
  W_RX_ACC,
  W_RX_CTRL,
  W_RX_CRC,
  W_RX_GAP,
  W_RX_DUP,
  W_RX_EPISODES,
  W_REPLAY_STARTS,
  W_NUM
} wire_e;

// The lane model's flit grid of one direction at one view.
typedef struct {
  longint unsigned cycle;  // lane cycles of the transmitting end's clock
  longint unsigned flits;  // flit headers seen on logical lane 0
  bit data_mode;  // not training
} cnt_grid_t;
