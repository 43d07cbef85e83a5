// c2c_cov_if: the covergroups of the top-level cover points, sampled through the functions
// below by the environment's c2c_coverage. Their bins are counted into the run's coverage file
// (a build with --coverage-user); dv/bin/cover_report lists them.
`timescale 1ps / 1fs
interface c2c_cov_if;
  import c2c_cov_pkg::*;

  int unsigned msg_dir;
  int unsigned msg_vc;
  int unsigned msg_slots;
  bit msg_poison;
  int unsigned flit_type;  // 1..15 data flit slots used; 16 + kind for a control flit
  int unsigned cause;
  int unsigned lane_evt;
  int unsigned lane_width;  // width code after a lane event
  int unsigned race;
  int unsigned ab_pos;  // ct_pos_e
  bit ab_stalled;
  int unsigned ab_span;

  covergroup cg_msg;
    cp_dir: coverpoint msg_dir {bins dir[] = {[0 : 1]};}
    cp_vc: coverpoint msg_vc {bins vc[] = {[0 : gys_cfg_pkg::MAX_VCS - 1]};}
    cp_size: coverpoint msg_slots {
      bins slots[] = {[gys_pkg::MSG_MIN_SLOTS : gys_pkg::MSG_MAX_SLOTS]};
    }
    cp_poison: coverpoint msg_poison {bins clean = {0}; bins poisoned = {1};}
    x_vc_size_poison: cross cp_vc, cp_size, cp_poison;
  endgroup
  covergroup cg_flit;
    cp_type: coverpoint flit_type {
      bins data_slots[] = {[1 : 15]};
      bins ctrl_null = {16};
      bins ctrl_ack = {17};
      bins ctrl_nack = {18};
      bins ctrl_credit = {19};
      bins ctrl_init = {20};
      bins ctrl_resync = {21};
    }
  endgroup
  covergroup cg_replay;
    cp_cause: coverpoint cause {
      bins nack = {CAUSE_NACK}; bins timer = {CAUSE_TIMER}; bins retrain = {CAUSE_RETRAIN};
    }
  endgroup
  covergroup cg_lane;
    cp_evt: coverpoint lane_evt {
      bins death = {LANE_DEATH};
      bins spare_in_use = {LANE_SPARE_IN_USE};
      bins degrade = {LANE_DEGRADE};
      bins return_full = {LANE_RETURN};
      bins late_join = {LANE_LATE_JOIN};
      bins late_missed = {LANE_LATE_MISSED};
      bins watchdog = {LANE_WATCHDOG};
    }
    cp_width: coverpoint lane_width {bins width[] = {[0 : 3]};}
  endgroup
  covergroup cg_race;
    cp_race: coverpoint race {
      bins nack_in_replay = {RACE_NACK_IN_REPLAY};
      bins replay_across_wrap = {RACE_REPLAY_ACROSS_WRAP};
      bins death_in_replay = {RACE_DEATH_IN_REPLAY};
      bins skip_at_am = {RACE_SKIP_AT_AM};
      bins retrain_in_drain = {RACE_RETRAIN_IN_DRAIN};
    }
  endgroup

  // Cut-through aborts: the beat replaced by the abort beat, with and without backpressure on
  // the VC master during the message, and the flits the aborted message spans: one or two (a
  // message of at most five slots cannot span three flits of 14 or 15 slots).
  covergroup cg_abort;
    cp_pos: coverpoint ab_pos {
      bins first = {CT_POS_FIRST}; bins middle = {CT_POS_MIDDLE}; bins last = {CT_POS_LAST};
    }
    cp_bp: coverpoint ab_stalled {bins none = {0}; bins stalled = {1};}
    cp_span: coverpoint ab_span {bins one = {1}; bins two = {2};}
    x_pos_bp: cross cp_pos, cp_bp;
    x_span_bp: cross cp_span, cp_bp;
  endgroup

  cg_msg cg_msg_i = new();
  cg_flit cg_flit_i = new();
  cg_replay cg_replay_i = new();
  cg_lane cg_lane_i = new();
  cg_race cg_race_i = new();
  cg_abort cg_abort_i = new();

  function automatic void sample_msg(int unsigned dir, int unsigned vc, int unsigned slots,
                                     bit poison);
    msg_dir = dir;
    msg_vc = vc;
    msg_slots = slots;
    msg_poison = poison;
    cg_msg_i.sample();
  endfunction

  function automatic void sample_flit(int unsigned t);
    flit_type = t;
    cg_flit_i.sample();
  endfunction

  function automatic void sample_cause(int unsigned c);
    cause = c;
    cg_replay_i.sample();
  endfunction

  function automatic void sample_lane(int unsigned e, int unsigned width);
    lane_evt   = e;
    lane_width = width;
    cg_lane_i.sample();
  endfunction

  function automatic void sample_race(int unsigned r);
    race = r;
    cg_race_i.sample();
  endfunction

  function automatic void sample_abort(int pos, bit stalled, int span);
    ab_pos = pos;
    ab_stalled = stalled;
    ab_span = span;
    cg_abort_i.sample();
  endfunction
endinterface
