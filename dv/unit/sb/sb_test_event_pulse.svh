// sb_test_event_pulse: one-cycle pulses of end A's interrupt causes reach end B, with bit errors
// on both wires causing retries (unit page: Parameters, events, repair; the EVENT packet).
//
// Phase 1: single pulses of random causes a few hundred to a few thousand cycles apart, so
// several rise while one EVENT is on its way; a cause is pulsed again only once B has shown it
// back at zero. Phase 2, the race: a cause pulses, and pulses again as soon as an EVENT
// carrying it has left A's pins, before that EVENT can be acknowledged. Checks, from the
// bench's record of the pulses and the packets seen on the wires: every pulse is carried by an
// EVENT whose first sending starts after the pulse and that B receives intact; B's far value
// rises exactly once per phase-1 pulse and per phase-2 pair, and ends at zero; B's far
// interrupts match the rises of its far value; retries happened (else the test cannot show
// anything and fails).
class sb_test_event_pulse;
  localparam int unsigned NBITS = $bits(gys_reg_pkg::irq_vec_t);
  localparam int unsigned EVENT = 9;  // packet type
  localparam int unsigned HALF = 4;  // forwarded-clock half period, core cycles
  localparam longint unsigned BIT_PS = 2 * HALF * 2000;  // one bit at A's 2 ns clock
  localparam longint unsigned MAX_BITS_PS = 84 * BIT_PS;  // a frame at most
  localparam int unsigned N_SINGLE = 24;
  localparam int unsigned N_PAIR = 6;

  typedef struct {
    longint unsigned t;  // ps
    int unsigned     b;  // flat bit of irq_vec_t
  } pulse_t;

  sb_env env;
  pulse_t pulses[$];
  int unsigned exp_rises[NBITS];
  int unsigned rises[NBITS];  // B's far value: rises per bit
  bit pend[NBITS];  // pulsed, not yet shown back at zero by B
  bit seen_hi[NBITS];
  int unsigned rise_err;  // B's far-value changes with an err bit rising
  int unsigned rise_link;  // with a link bit rising
  int unsigned rise_dbg;  // with a dbg bit rising

  function new(sb_env env_i);
    env = env_i;
  endfunction

  // A cause the far end reports: every bit but each group's far-end bit.
  static function bit eligible(int unsigned b);
    return !(b inside {gys_reg_pkg::IE_FAR_ERR, gys_reg_pkg::IRQ_ERR_W + gys_reg_pkg::IL_FAR_LINK,
                       gys_reg_pkg::IRQ_ERR_W + gys_reg_pkg::IRQ_LINK_W + gys_reg_pkg::ID_FAR_DBG});
  endfunction

  // B's far value, sampled every B cycle.
  task automatic watch_b();
    gys_reg_pkg::irq_vec_t prev;
    prev = '0;
    forever begin
      gys_reg_pkg::irq_vec_t v;
      gys_reg_pkg::irq_vec_t up;
      @(posedge env.ev[1].clk);
      v = env.ev[1].far_irq_raw;
      up = v & ~prev;
      up.err[gys_reg_pkg::IE_FAR_ERR] = 1'b0;
      up.link[gys_reg_pkg::IL_FAR_LINK] = 1'b0;
      up.dbg[gys_reg_pkg::ID_FAR_DBG] = 1'b0;
      if (up.err != '0) rise_err++;
      if (up.link != '0) rise_link++;
      if (up.dbg != '0) rise_dbg++;
      for (int b = 0; b < NBITS; b++) begin
        if (v[b] && !prev[b]) rises[b]++;
        if (v[b]) seen_hi[b] = 1'b1;
        if (!v[b] && seen_hi[b]) begin
          seen_hi[b] = 1'b0;
          pend[b] = 1'b0;
        end
      end
      prev = v;
    end
  endtask

  task automatic pulse(int unsigned b);
    pulse_t p;
    @(posedge env.ev[0].clk);
    env.ev[0].irq_raw <= gys_reg_pkg::irq_vec_t'(1 << b);
    p.t = $time;
    p.b = b;
    pulses.push_back(p);
    pend[b] = 1'b1;
    @(posedge env.ev[0].clk);
    env.ev[0].irq_raw <= '0;
  endtask

  task automatic wait_low(int unsigned b);
    int unsigned n;
    n = 0;
    while (pend[b]) begin
      @(posedge env.ev[0].clk);
      if (++n > 200000) begin
        env.model.fail($sformatf("cause %0d never shown at B and back at zero", b));
        return;
      end
    end
  endtask

  function automatic int unsigned pick_ready();
    int unsigned c[$];
    for (int b = 0; b < NBITS; b++) if (eligible(b) && !pend[b]) c.push_back(b);
    if (c.size() == 0) return NBITS;
    return c[$urandom_range(c.size()-1)];
  endfunction

  task automatic phase_single();
    for (int i = 0; i < N_SINGLE; i++) begin
      int unsigned b;
      b = pick_ready();
      while (b == NBITS) begin
        @(posedge env.ev[0].clk);
        b = pick_ready();
      end
      pulse(b);
      exp_rises[b]++;
      repeat (200 + $urandom_range(2800)) @(posedge env.ev[0].clk);
    end
  endtask

  // The second pulse follows the end of the first EVENT carrying the cause on A's pins.
  task automatic phase_pair();
    for (int i = 0; i < N_PAIR; i++) begin
      int unsigned b;
      int unsigned k;
      int unsigned n;
      bit found;
      do b = $urandom_range(NBITS - 1); while (!eligible(b));
      wait_low(b);
      k = env.mon_tx[0].frames.size();
      pulse(b);
      exp_rises[b]++;
      found = 1'b0;
      n = 0;
      while (!found && n < 100000) begin
        @(posedge env.ev[0].clk);
        n++;
        while (!found && k < env.mon_tx[0].frames.size()) begin
          bit [47:0] f;
          bit [37:0] pay;
          f = env.mon_tx[0].frames[k].body;
          pay = sb_pkt::pay(f);
          found = (sb_pkt::ptype(f) == EVENT) && pay[b];
          k++;
        end
      end
      if (!found) begin
        env.model.fail($sformatf("pair %0d: no EVENT with cause %0d left A", i, b));
        return;
      end
      pulse(b);
      wait_low(b);
    end
  endtask

  // Every pulse: an EVENT with its bit, first sent (its first bit) after the pulse, received
  // intact by B.
  function automatic void check_carried();
    typedef struct {
      longint unsigned start;
      longint unsigned t_end;
      bit [47:0]       key;
    } first_t;
    first_t        firsts    [$];
    bit            have_last;
    bit     [47:0] last;
    have_last = 1'b0;
    foreach (env.mon_tx[0].frames[i]) begin
      first_t x;
      bit [47:0] f;
      f = env.mon_tx[0].frames[i].body;
      if (sb_pkt::ptype(f) != EVENT) continue;
      if (have_last && (sb_pkt::key(f) == last)) continue;  // a resend
      have_last = 1'b1;
      last = sb_pkt::key(f);
      // The flag's first bit went out seven bits before its last one was sampled, and the
      // line changes H cycles before each sample.
      x.t_end = env.mon_tx[0].frames[i].t;
      x.start = env.mon_tx[0].frames[i].t_flag - 7 * BIT_PS - HALF * 2000;
      x.key = last;
      firsts.push_back(x);
    end
    foreach (pulses[k]) begin
      bit ok;
      ok = 1'b0;
      foreach (firsts[i]) begin
        if (ok) break;
        if ((firsts[i].start <= pulses[k].t) || !firsts[i].key[pulses[k].b]) continue;
        foreach (env.mon_rx[0].frames[j]) begin
          if (env.mon_rx[0].frames[j].ok && (env.mon_rx[0].frames[j].t >= firsts[i].t_end) &&
              (sb_pkt::key(
                  env.mon_rx[0].frames[j].body
              ) == firsts[i].key)) begin
            ok = 1'b1;
            break;
          end
        end
      end
      if (!ok) begin
        string near;
        near = "";
        foreach (firsts[i]) begin
          if ((firsts[i].t_end + 20 * MAX_BITS_PS > pulses[k].t) &&
              (firsts[i].start < pulses[k].t + 20 * MAX_BITS_PS))
            near = {
              near,
              $sformatf(
                  " [%0d-%0d ps %h]", firsts[i].start, firsts[i].t_end, sb_pkt::pay(firsts[i].key)
              )
            };
        end
        env.model.fail($sformatf(
                       "pulse %0d of cause %0d at %0d ps: no EVENT sent after it reached B;%s",
                       k,
                       pulses[k].b,
                       pulses[k].t,
                       near
                       ));
      end
    end
  endfunction

  task automatic run();
    for (int b = 0; b < NBITS; b++) begin
      exp_rises[b] = 0;
      rises[b] = 0;
      pend[b] = 1'b0;
      seen_hi[b] = 1'b0;
    end
    rise_err  = 0;
    rise_link = 0;
    rise_dbg  = 0;
    env.set_half(HALF);
    env.wait_up(0, 20000);
    env.wait_up(1, 20000);
    env.wait_quiet(100000);
    fork
      watch_b();
    join_none
    env.ch[0].p_bit_err = 2000;
    env.ch[1].p_bit_err = 2000;
    phase_single();
    for (int b = 0; b < NBITS; b++) if (pend[b]) wait_low(b);
    phase_pair();
    env.ch[0].p_bit_err = 0;
    env.ch[1].p_bit_err = 0;
    env.wait_quiet(400000);
    check_carried();
    for (int b = 0; b < NBITS; b++) begin
      if (rises[b] != exp_rises[b])
        env.model.fail(
            $sformatf(
            "cause %0d: B's far value rose %0d times, %0d expected", b, rises[b], exp_rises[b]));
    end
    if (env.ev[1].far_irq_raw != '0)
      env.model.fail($sformatf(
                     "B's far value ends at %h, A's causes are zero", env.ev[1].far_irq_raw));
    if ((env.cnt[1].irq_far_err != rise_err) || (env.cnt[1].irq_far_link != rise_link) ||
        (env.cnt[1].irq_far_dbg != rise_dbg))
      env.model.fail($sformatf(
                     "B's far interrupts %0d/%0d/%0d, its far value rose %0d/%0d/%0d",
                     env.cnt[1].irq_far_err,
                     env.cnt[1].irq_far_link,
                     env.cnt[1].irq_far_dbg,
                     rise_err,
                     rise_link,
                     rise_dbg
                     ));
    if (env.cnt[0].retry + env.cnt[1].retry == 0) env.model.fail("no retry happened");
    $display("MEASURED sb_event_pulse %0d pulses, %0d EVENT frames from A, %0d retries at A",
             pulses.size(), env.mon_tx[0].n_type[EVENT], env.cnt[0].retry);
  endtask
endclass
