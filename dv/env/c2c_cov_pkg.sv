// c2c_cov_pkg: codes of the top-level cover points that are not plain numbers: replay
// causes, lane events, link-layer races and the place of a cut-through abort.
`timescale 1ps / 1fs
package c2c_cov_pkg;
  typedef enum int {
    CAUSE_NACK,
    CAUSE_TIMER,
    CAUSE_RETRAIN
  } cause_e;
  typedef enum int {
    LANE_DEATH,
    LANE_SPARE_IN_USE,
    LANE_DEGRADE,
    LANE_RETURN,
    LANE_LATE_JOIN,
    LANE_LATE_MISSED,
    LANE_WATCHDOG
  } lane_evt_e;
  typedef enum int {
    RACE_NACK_IN_REPLAY,
    RACE_REPLAY_ACROSS_WRAP,
    RACE_DEATH_IN_REPLAY,
    RACE_SKIP_AT_AM,
    RACE_RETRAIN_IN_DRAIN
  } race_e;
  // Cut-through aborts: the beat the abort beat replaces
  typedef enum int {
    CT_POS_FIRST,
    CT_POS_MIDDLE,
    CT_POS_LAST
  } ct_pos_e;
endpackage
