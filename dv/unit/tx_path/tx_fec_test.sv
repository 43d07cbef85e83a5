// tx_fec_test: the packer in FEC mode (FEC page, "FEC mode in the block": a data flit holds at
// most 14 slots, TYPE 1 to 14, slot 14 and its code zero). The mode is switched on in a link
// reset, as at the top level, and the packing model takes the 14-slot limit from it; every
// flit is checked by that model (TYPE, slot codes, slot 14 zero, data, order, close rules),
// and every phase ends with the count checks (each message out exactly once, per-VC order,
// flit and timeout events).
// * random: all VCs, random sizes, gaps (long ones in every third phase), poison, framing
//   errors, credit, flush timeouts and row backpressure; full 14-slot flits, poisoned and
//   timed-out closes must all occur.
// * rates: two VCs and all VCs, 32 to 80 bytes and a mix, rows always taken: slots per core
//   cycle from the end of one flit to the end of another (whole flits), at least 14 slots per
//   16 row positions (3.5 at SOCKET, 0.875 at TESTCHIP); printed as MEASURED lines.
// * back: the mode switched off again in a link reset; 15-slot flits return.
class tx_fec_test extends tx_test_base;
  localparam int unsigned FEC_SLOTS = 14;
  localparam int unsigned RATE_WIN = 2000;

  real fec_rate;  // the row bound in FEC mode: 14 slots per flit of 16 slot positions

  function new(tx_env env_);
    super.new(env_);
    fec_rate = real'(spr) * real'(FEC_SLOTS) / 16.0;
  endfunction

  // Mode change: only in a link reset, with the path drained (the packer holds nothing).
  task set_mode(bit on);
    quiet_drivers();
    env.drain(on ? "fec_on" : "fec_off");
    env.phase_end(on ? "fec_on" : "fec_off", 1'b0);
    env.fec_mode = on;
    env.link_reset(3);
    env.run(2);
    if (env.pm.fec != on) tx_log::fail("fec: the packing model did not take the mode");
    env.phase_begin();
  endtask

  // sparse: long gaps on every VC, so that partial flits wait for the flush timeout.
  function void rand_vc(int v, bit sparse);
    int unsigned lo;
    int unsigned hi;
    env.drv[v].enabled = 1'b1;
    lo = 1 + urand(5);
    hi = lo + urand(6 - lo);
    env.drv[v].set_sizes(lo, hi);
    if (urand(3) == 0) env.drv[v].set_sizes(1, 5);
    env.drv[v].p_gap_pct = sparse ? 80 + urand(20) : (urand(2) ? 0 : urand(50));
    env.drv[v].max_gap = sparse ? 10 + urand(30) : 1 + urand(6);
    env.drv[v].p_err_pct = urand(2) ? 0 : 4;
    env.drv[v].p_poison_pct = urand(15);
    case (urand(
        5
    ))
      0: env.cm.mode[v] = tx_credit_model::CM_TRICKLE;
      1: env.cm.mode[v] = tx_credit_model::CM_BURST;
      default: env.cm.mode[v] = tx_credit_model::CM_PLENTY;
    endcase
    env.cm.trickle_pct[v] = 20 + urand(60);
  endfunction

  task t_random(int unsigned phases);
    longint full;
    longint pois;
    longint tmo;
    int unsigned ftc[4];
    ftc  = '{0, 1, 3, 12};
    full = 0;
    pois = 0;
    tmo  = 0;
    for (int ph = 0; ph < phases; ph++) begin
      string name;
      name = $sformatf("fec_random%0d", ph);
      quiet_drivers();
      env.set_qos(gys_pkg::qos_cfg_default());
      env.pcfg.flush_timeout = 16'(ftc[urand(4)]);
      env.row_ready_pct = 40 + urand(61);
      for (int v = 0; v < num_vcs; v++) rand_vc(v, ph % 3 == 2);
      for (int seg = 0; seg < 3; seg++) begin
        env.run(1500 + urand(1000));
        env.row_ready_pct = 40 + urand(61);
      end
      env.drain(name);
      full += env.pm.n_full_flits;
      pois += env.pm.n_poison_flits;
      tmo += env.pm.n_timeout_flits;
      env.phase_end(name, 1'b0);
      env.phase_begin();
    end
    $display("INFO fec random: full flits %0d, poisoned %0d, timed out %0d", full, pois, tmo);
    if (full == 0 || pois == 0 || tmo == 0)
      tx_log::fail($sformatf(
                   "fec: random traffic without every close (full %0d poison %0d timeout %0d)",
                   full,
                   pois,
                   tmo
                   ));
    env.pcfg = gys_pkg::pack_cfg_default();
  endtask

  // Runs until the last row of a flit is taken; returns that cycle and the slots out then.
  task to_flit_end(output longint t, output longint s);
    longint f0;
    longint t0;
    f0 = env.flits_out;
    t0 = env.cyc;
    while (env.flits_out == f0) begin
      env.run(1);
      if (env.cyc > t0 + 200) tx_log::fail("fec rates: no flit for 200 cycles");
    end
    t = env.cyc;
    s = env.slots_out;
  endtask

  // n VCs (chosen at random) with messages of lo..hi slots, rows always taken.
  task rate(int unsigned n, int unsigned lo, int unsigned hi);
    bit [NV-1:0] used;
    longint t0;
    longint s0;
    longint t1;
    longint s1;
    longint f0;
    real r;
    string name;
    quiet_drivers();
    env.set_qos(flat_qos(96, 64));
    env.pcfg = gys_pkg::pack_cfg_default();
    used = '0;
    while ($countones(used) < n) used[urand(num_vcs)] = 1'b1;
    for (int v = 0; v < num_vcs; v++) begin
      env.cm.mode[v] = tx_credit_model::CM_PLENTY;
      if (!used[v]) continue;
      env.drv[v].set_sizes(lo, hi);
      env.drv[v].enabled = 1'b1;
    end
    env.run(200);
    to_flit_end(t0, s0);
    f0 = env.flits_out;
    env.run(RATE_WIN);
    to_flit_end(t1, s1);
    r = real'(s1 - s0) / real'(t1 - t0);
    if (lo == hi) name = $sformatf("fec_slot_rate_%0dvcs_%0dB", n, 16 * lo);
    else name = $sformatf("fec_slot_rate_%0dvcs_%0dB_to_%0dB", n, 16 * lo, 16 * hi);
    measured(name, r, "slots/cycle", $sformatf(
             ">= %0.4f, %0d flits in %0d cycles", fec_rate, env.flits_out - f0, t1 - t0));
    if (r < fec_rate)
      tx_log::fail($sformatf(
                   "fec rates: %0d VCs, %0d..%0d slots: %0.4f slots/cycle, at least %0.4f",
                   n,
                   lo,
                   hi,
                   r,
                   fec_rate
                   ));
    env.drain(name);
    no_stall(name);
    if (env.pm.n_full_flits == 0) tx_log::fail($sformatf("%s: no full 14-slot flit", name));
    env.phase_end(name, 1'b0);
    env.phase_begin();
  endtask

  task t_rates();
    int unsigned counts[$];
    counts = '{2};
    if (num_vcs > 2) counts.push_back(num_vcs);
    foreach (counts[i]) begin
      for (int unsigned sz = 2; sz <= gys_pkg::MSG_MAX_SLOTS; sz++) rate(counts[i], sz, sz);
      rate(counts[i], 2, gys_pkg::MSG_MAX_SLOTS);
    end
  endtask

  // Back in normal mode: full flits hold 15 slots again.
  task t_back();
    quiet_drivers();
    env.set_qos(gys_pkg::qos_cfg_default());
    for (int v = 0; v < num_vcs; v++) begin
      env.cm.mode[v] = tx_credit_model::CM_PLENTY;
      env.drv[v].enabled = 1'b1;
      env.drv[v].set_sizes(1, 5);
    end
    env.run(2000);
    env.drain("fec_back");
    if (env.pm.n_full_flits == 0) tx_log::fail("fec: no 15-slot flit after the mode went off");
    env.phase_end("fec_back", 1'b0);
    env.phase_begin();
  endtask

  task run();
    set_mode(1'b1);
    t_random(6);
    t_rates();
    set_mode(1'b0);
    t_back();
  endtask
endclass
