// c2c_test_fec_neg: one end offers FEC and the other does not (+fec=1 with +fec_a=0 or
// +fec_b=0). Forward error correction, "FEC mode in the block": the mode is on only when
// both ends offer it, FEC_STATUS gives ACTIVE (the mode), OFFER (the end's own offer, latched
// at the link reset) and FAR_OFFER (the far end's offer seen on the lanes in use), and each
// end's TS blocks carry its own offer in their block type.
// Phase 1: after the bring-up both ends run without FEC: FEC_STATUS ACTIVE 0 at both, OFFER
// and FAR_OFFER as the offers give; full load of 80-byte messages both ways, checked by the
// model as in any test, with data flits of the plain packing limit, 15 slots, in both
// directions (and none above it).
// Phase 2: the end that did not offer sets FEC_CTRL.REQ through its register and applies it,
// and both links go through a link reset with nothing in flight (CONTROL.LINK_DISABLE set and
// cleared at both ends, as am_far does), which latches the offers: FEC on, FEC_STATUS ACTIVE,
// OFFER and FAR_OFFER at both ends; full load again, every flit in line form and at most 14
// slots a flit, flits of 14 slots seen in both directions.
class c2c_test_fec_neg extends c2c_test_fec_base;
  localparam int unsigned LOAD_CYCLES = 4000;
  localparam int unsigned MSG_SLOTS = 5;
  localparam logic [15:0] R_CONTROL = 16'h0020;
  localparam logic [15:0] R_FEC_CTRL = 16'h01C0;
  localparam logic [31:0] FEC_CTRL_REQ = 32'h0000_1401;  // REQ, UNC_WIN at its reset value
  localparam longint unsigned DOWN_MAX = 1000;
  localparam longint unsigned UP_MAX = 200_000;

  function new(c2c_env env);
    super.new(env, "fec_neg", 0);
  endfunction

  // Full load of five-slot messages both ways, then drained; the packer must fill flits to
  // the model's limit in each direction.
  task automatic load(string phase);
    for (int d = 0; d < 2; d++) env.lane[d].type_seen[env.model.slots_per_flit] = 0;
    fork
      begin
        env.keep_fed(8, MSG_SLOTS, MSG_SLOTS, '1, 0);
      end
    join_none
    env.lane_cycles(LOAD_CYCLES);
    env.stop_feeding();
    env.wait_drained(200_000);
    for (int d = 0; d < 2; d++) begin
      $display("MEASURED %s %s_dir%0d_flits_of_%0d_slots %0d", name, phase, d,
               env.model.slots_per_flit, env.lane[d].type_seen[env.model.slots_per_flit]);
      if (env.lane[d].type_seen[env.model.slots_per_flit] == 0) begin
        $fatal(1, "%s: %s: direction %0d: no data flit with %0d slots under full load", name,
               phase, d, env.model.slots_per_flit);
      end
      env.model.check_flit_types(d, env.lane[d].type_seen);
    end
  endtask

  virtual task body();
    int off;
    longint unsigned t;
    if (env.fec_req[0] == env.fec_req[1]) begin
      $fatal(1, "%s: run with one end offering FEC (+fec=1 with +fec_a=0 or +fec_b=0)", name);
    end
    off = env.fec_req[0] ? 1 : 0;
    bring_up(1);
    env.check_fec_status();
    load("plain");
    env.lane_cycles(c2c_env::QUIET_CYCLES);
    // Phase 2: the offer through the register of the end without one, then a link reset
    tune(R_FEC_CTRL, FEC_CTRL_REQ, off);
    for (int e = 0; e < 2; e++) env.regs[e].check_wr(R_CONTROL, 32'h1);
    t = 0;
    while (env.probe[0].lanes_up || env.probe[1].lanes_up) begin
      env.lane_cycles(1);
      t++;
      if (t > DOWN_MAX) $fatal(1, "%s: lanes still up %0d cycles after LINK_DISABLE", name, t);
    end
    env.lane_cycles(100);
    env.fec_req[off] = 1;
    env.fec_expect(1);
    env.model.link_reset();
    for (int e = 0; e < 2; e++) env.regs[e].check_wr(R_CONTROL, 32'h0);
    env.wait_link_up(UP_MAX, t);
    $display("MEASURED %s relink_lane_cycles %0d", name, t);
    env.check_fec_status();
    for (int e = 0; e < 2; e++) begin
      logic [31:0] v;
      rd(e, R_FEC_CTRL, v);  // the register as written at both ends
    end
    load("fec");
  endtask
endclass
