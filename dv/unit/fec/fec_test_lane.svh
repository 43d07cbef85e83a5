// fec_test_lane: the correctable and uncorrectable pattern classes of the specification's
// analysis (Forward error correction, "Which errors are corrected") at every width of the
// configuration. Each case takes two consecutive flits on one logical lane, optionally with
// SKIP or AM blocks between blocks or between the flits, puts a wire error on the lane and the
// descrambler's two echoes (+39, +58 payload bits) into the line forms, and sends both flits
// to the decoder. Classes: one wire bit; a full 16-bit burst starting at bit 0 to 6 of a byte;
// the full 16-bit burst starting at bit 7 (five wrong bytes in one codeword: not corrected when
// all five lie in the flit, corrected otherwise); bursts of 2 to 15 bits with both ends wrong.
// Positions: anywhere, across a block boundary of the lane (a row boundary at full width), and
// in the lane's last bits of the first flit so the echoes fall into the next flit. The
// reference's result is first checked against the analysis, then the design against the
// reference.
class fec_test_lane extends fec_test_base;

  typedef enum int {
    C_BIT,
    C_B16,
    C_B16R7,
    C_B15
  } pclass_e;

  int unsigned n_case = 24;
  fec_lane_err err;
  int unsigned n_r7_unc = 0;
  int unsigned n_r7_corr = 0;

  function new(fec_env env_i);
    super.new(env_i);
    err = new();
  endfunction

  // A corrected class leaves each flit good or corrected to its original.
  function bit restored(flit_t line, flit_t framer, int unsigned w);
    dec_res_t r;
    r = decode(line, w);
    return r.verdict != V_UNCORR && r.framer == framer;
  endfunction

  task automatic one_case(int unsigned w, pclass_e pc);
    flit_t              fr       [2];
    flit_t              ln       [$];
    int unsigned        lane;
    int unsigned        bits;
    int unsigned        b;
    int unsigned        q;
    int unsigned        r;
    int unsigned        len;
    int unsigned        mode;
    bit          [31:0] pat;
    bit                 pred_unc;
    string              what;
    fr[0] = env.gen.data_flit();
    fr[1] = env.gen.data_flit();
    ln.delete();
    ln.push_back(encode(fr[0]));
    ln.push_back(encode(fr[1]));
    lane = fec_log::rnd(w);
    err.build(w, lane, 2, fec_log::chance(500) ? 200 : 0);
    bits = 8 * lane_bytes(w);  // lane payload bits of a flit
    mode = fec_log::rnd(3);
    case (mode)
      0: b = fec_log::rnd(bits);
      1: b = 64 * fec_log::range(1, bits / 64) - fec_log::range(1, 16);  // across a block end
      default: b = bits - fec_log::range(1, 80);  // echoes into the next flit
    endcase
    case (pc)
      C_BIT: begin
        pat = 32'h1;
        len = 1;
        r   = b % 8;
      end
      C_B16: begin
        pat = 32'hFFFF;
        len = 16;
        r   = fec_log::rnd(7);
      end
      C_B16R7: begin
        pat = 32'hFFFF;
        len = 16;
        r   = 7;
      end
      default: begin
        len = fec_log::range(2, 15);
        pat = 32'(fec_log::next()) & ((32'h1 << len) - 1);
        pat[0] = 1'b1;
        pat[len-1] = 1'b1;
        r = b % 8;
      end
    endcase
    b = b - b % 8 + r;
    if (b >= bits) b -= 8;
    q = err.stream_pos(0, b);
    err.apply(q, pat, len, ln);
    pred_unc = (pc == C_B16R7) && err.r7_all_in_flit(q);
    what = $sformatf(
        "%s at x%0d lane %0d payload bit %0d (stream %0d, r %0d), pattern %h/%0d",
        pc.name(),
        w,
        lane,
        b,
        q,
        r,
        pat,
        len
    );
    if (pred_unc) begin
      n_r7_unc++;
      if (restored(ln[0], fr[0], w))
        fec_log::fail({"reference corrects the uncorrectable case ", what});
      if (!restored(ln[1], fr[1], w)) fec_log::fail({"reference: next flit not restored, ", what});
    end else begin
      if (pc == C_B16R7) n_r7_corr++;
      for (int unsigned f = 0; f < 2; f++)
      if (!restored(ln[f], fr[f], w))
        fec_log::fail($sformatf("reference does not restore flit %0d of %s", f, what));
    end
    if (fec_log::verbose > 0) fec_log::note(what);
    env.dec_drv.push(ln[0], fec_log::chance(200) ? fec_log::range(1, 8) : 0, 0, 0);
    env.dec_drv.push(ln[1], 0, 0, 0);
  endtask

  task automatic run();
    foreach (widths[i]) begin
      reset(1'b1, widths[i], widths[i], 4);
      for (int pc = C_BIT; pc <= C_B15; pc++) begin
        begin_phase($sformatf("lane_%s_x%0d", pclass_e'(pc), widths[i]));
        for (int unsigned k = 0; k < n_case; k++) begin
          one_case(widths[i], pclass_e'(pc));
          while (env.dec_drv.q.size() > 4) @(env.tick_ev);
        end
        end_phase();
      end
    end
    if (n_r7_unc == 0 || n_r7_corr == 0)
      fec_log::fail(
          $sformatf(
          "bit-7 bursts: %0d in one flit, %0d split: both cases needed", n_r7_unc, n_r7_corr));
    fec_log::note($sformatf(
                  "bit-7 bursts: %0d with five bytes in one flit, %0d split", n_r7_unc, n_r7_corr));
  endtask

endclass
