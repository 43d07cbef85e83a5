// c2c_coverage: the environment's handle on the top-level covergroups. They sit in c2c_cov_if:
// the simulator builds covergroups in an interface, not in a class of this bench. Their bins
// are counted into the coverage file of the run (a build with --coverage-user); get_coverage()
// is not usable there, so dv/bin/cover_report reads the bins from that file. The model keeps
// its own counts of the delivered traffic as a cross-check.
class c2c_coverage;
  virtual c2c_cov_if vif;

  function new(virtual c2c_cov_if vif);
    this.vif = vif;
  endfunction

  function void sample_msg(int unsigned dir, int unsigned vc, int unsigned slots, bit poison);
    vif.sample_msg(dir, vc, slots, poison);
  endfunction

  function void sample_flit(int unsigned t);
    vif.sample_flit(t);
  endfunction

  function void sample_cause(cause_e c);
    vif.sample_cause(int'(c));
  endfunction

  function void sample_lane(lane_evt_e e, int unsigned width);
    vif.sample_lane(int'(e), width);
  endfunction

  function void sample_race(race_e r);
    vif.sample_race(int'(r));
  endfunction

  // A cut-through abort: the beat it replaces (ct_pos_e), backpressure during the message, the
  // flits the message spans (0: not known, the aborted data not the expected message's).
  function void sample_abort(int pos, bit stalled, int span);
    vif.sample_abort(pos, stalled, span);
  endfunction
endclass
