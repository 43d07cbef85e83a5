// c2c_test_ct_seq_wrap: cut-through at both ends, long full load both ways (two wraps of the
// 10-bit SEQ per direction); on the first wrap a flit up to SEQ 1022 is hit, on the second one
// up to SEQ 1023 (the last row's first block), so that each replay run holds SEQ 1023 and 0
// and the rolled-back messages come again across the wrap. Where a beat holds more than one
// slot (SOCKET), a message's first beat leaves before the verdict of a flit that holds its end
// only when its slots all came in an earlier flit, and a flit that such a message straddles
// into is rare (a five-slot message with four slots in the flit before: about one new flit in
// twenty); there the channel delays each way by DELAY_WORDS, so that the NACK round trip spans
// about 59 flits at x8, more than WRAP_WIN, and the hit flit is the first of the WRAP_WIN flits
// up to that SEQ into which such a message straddles (else the flit of that SEQ). Elsewhere the
// flit of that SEQ, no delay. Expected: one NACK and one replay run per bad flit, two replay
// runs across the wrap per direction, every message once and in order, and at least one abort
// per direction.
class c2c_test_ct_seq_wrap extends c2c_test_ct_base;
  localparam int unsigned DELAY_WORDS = 100;
  localparam int unsigned WRAP_WIN = 48;

  function new(c2c_env env);
    super.new(env, "ct_seq_wrap");
  endfunction

  // Waits until the next new SEQ of direction d is in [lo, lo + 64).
  task automatic wait_seq(int unsigned d, int unsigned lo);
    longint unsigned t;
    t = 0;
    while (!((env.probe[d].next_seq >= lo) && (env.probe[d].next_seq < lo + 64))) begin
      env.lane_cycles(1);
      t++;
      if (t > 100_000) $fatal(1, "%s: dir %0d: SEQ %0d not reached", name, d, lo);
    end
  endtask

  task automatic run_dir(int unsigned d);
    for (int w = 0; w < 2; w++) begin
      wait_seq(d, 900);
      place(d, 1, last_row_block(), 1, 0, 1022 + w, 1, beat_slots(),
            (beat_slots() > 1) ? WRAP_WIN : 0);
      $display("MEASURED %s dir%0d_wrap%0d_hit_seq %0d", name, d, w,
               env.lane[d].ct_placed_seq[env.lane[d].ct_placed_seq.size()-1]);
      wait_seq(d, 100);
    end
  endtask

  virtual task body();
    if (beat_slots() > 1) begin
      // The lane interfaces clear their knobs at time 0: set the delay after the first cycle.
      env.lane_cycles(1);
      for (int d = 0; d < 2; d++) env.lane[d].delay_words = DELAY_WORDS;
    end
    bring_up(1);
    fork
      begin
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    fork
      run_dir(0);
      run_dir(1);
    join
    env.stop_feeding();
    for (int d = 0; d < 2; d++) begin
      $display("MEASURED %s dir%0d_straddle_flits_by_lead %0d %0d %0d %0d %0d of %0d new", name, d,
               env.lane[d].ct_lead_hist[1], env.lane[d].ct_lead_hist[2],
               env.lane[d].ct_lead_hist[3], env.lane[d].ct_lead_hist[4],
               env.lane[d].ct_lead_hist[5], env.lane[d].ct_n_new);
      $display("MEASURED %s dir%0d_replays_across_wrap %0d", name, d, env.probe[d].n_replay_wrap);
      if (env.probe[d].n_replay_wrap < 2) begin
        $fatal(1, "%s: dir %0d: %0d replay runs across the SEQ wrap, at least 2 wanted", name, d,
               env.probe[d].n_replay_wrap);
      end
    end
  endtask

  virtual task run();
    super.run();
    for (int d = 0; d < 2; d++) need_aborts(d, 1);
  endtask
endclass
