// lane_tx_tap: transmit-side reference checks of one end, on its gys_mlane transmit blocks and
// its gys_pcs PHY words.
//
// * Scrambler: every PHY word, polarity undone, is descrambled by the bit-serial reference and
//   must equal the block given to gys_pcs one lane cycle earlier (fixed transmit latency).
// * Near-end loopback: the PHY word of a looped lane is all zeros (the unit page of gys_pcs:
//   the PHY word switches 18 lane cycles after a loopback change, at the clock switch of the
//   receive reset sequence). The tap allows LB_SWITCH_CYC cycles after each change (and after
//   the block reset) for the switch, then checks every word: zeros in loopback, the scrambler
//   or PRBS reference (restarted at the switch) out of it.
// * PRBS generator: lanes in PRBS mode are checked by the bit-serial PRBS reference; the wrong
//   bits found must equal the bits the test inverted with i_prbs_err_inject.
// * Data mode on the expected lane map (logical lane l on physical lane em[l]): AM, SKIP and
//   data in the same block time on every active lane; AM fields (logical lane, width, BIP-8 of
//   the data blocks since the previous AM, its complement, pattern), AM spacing of exactly
//   am_interval data blocks, AM only at flit boundaries, SKIP spacing. The flit grid starts at
//   the first data block after an AM; block j of a flit is taken from logical lane j mod W at
//   block time j / W (Lane format, Striping and the flit grid). Each flit rebuilt so must be the
//   next flit the source handed over, or the null idle flit; the sequence goes into log for the
//   far end's receive scoreboard. The null idle flit is the framer form of the flit format page,
//   or in FEC mode the line form of the FEC page: the form is set by the test (fec_exp, from
//   the two ends' requests as the FEC page decides the mode) and taken at each entry into data
//   mode; a null flit of the other form is a flit that was never offered.
// * TS blocks: on a lane in TS1 or TS2 mode (as gys_train set it for the block time) every
//   block but SKIP must be a TS of that number with the TS pattern, plain or the FEC kind
//   (TS1F, TS2F); each kind is counted (n_ts), so a test can tell which ones went on the wire.
// * Block reset: the environment samples an end only from a few cycles after its block reset,
//   so it calls block_reset in every cycle of the reset instead: the references restart, the
//   settling counts start again and the data-mode state is dropped. The scrambler check then
//   starts on the stream after the reset, whatever the state of the stream before it. In the
//   reset (from its RST_SEED_CYC-th cycle, once it has reached the scrambler state and the word
//   register) the scrambler state is the reset state of the unit page of gys_pcs, all ones, so
//   every PHY word of a lane that is neither in PRBS mode nor looped must descramble, from a
//   history of all ones, to the block given one lane cycle earlier.
class lane_tx_tap;

  // Cycle of the block reset from which the reset state is in the PHY word: the reset level
  // is registered by the bench, resets the scrambler state, and the word register then takes
  // a word scrambled from it.
  localparam int unsigned RST_SEED_CYC = 4;

  int unsigned nphy;
  int unsigned width;  // active logical lanes W
  int unsigned em[MAXL];  // expected logical-to-physical map
  lane_flit_src src;
  lane_scr_ref scr[MAXP];
  lane_prbs_ref prbs[MAXP];
  bit [63:0] prev_data[MAXP];
  bit [1:0] prev_hdr[MAXP];
  int unsigned quiet[MAXP];  // cycles since reset or a PRBS mode change
  int unsigned lb_quiet[MAXP];  // cycles since reset or a loopback change
  bit prev_lb[MAXP];
  longint unsigned mute_words[MAXP];  // all-zero PHY words checked in loopback
  bit [1:0] prev_mode[MAXP];
  longint unsigned prbs_tx_err[MAXP];
  longint unsigned scr_words[MAXP];
  lane_scr_ref seed_ref;  // descrambler from the reset state, for the words of the reset
  bit [63:0] rst_prev_data[MAXP];
  bit [1:0] rst_prev_hdr[MAXP];
  longint unsigned seed_words[MAXP];  // PHY words of the reset checked from the reset state
  // Data-mode state
  bit in_data;
  bit [7:0] acc[MAXL];
  int unsigned data_since_am;
  int unsigned since_skip;
  bit skip_seen;
  int unsigned k;
  bit [63:0] blk[MAXL][FLIT_BLOCKS];
  bit no_null;  // set by a test while the source offers without a gap
  bit fec_exp;  // set by a test: the link's expected FEC mode for the next data sessions
  flit_t nullf;  // the null idle flit of the current data session
  bit [2:0] prev_txm[MAXP];  // each lane's transmit mode of the previous cycle
  // TS blocks sent, by type: 0 TS1, 1 TS2, 2 TS1F, 3 TS2F
  longint unsigned n_ts[4];
  // Flit log for the far end
  flit_t log[$];
  realtime log_t[$];
  realtime log_in_t[$];
  longint unsigned n_am;
  longint unsigned n_skip;
  longint unsigned n_data;
  longint unsigned n_null;
  longint unsigned n_sessions;
  longint unsigned n_partial;
  int unsigned am_int;
  int unsigned skip_int;
  int unsigned inj_idx;  // bit index of the last bit-flip injection requested

  function new(int unsigned np, lane_flit_src s);
    nphy  = np;
    src   = s;
    width = np - 1;
    for (int l = 0; l < MAXL; l++) em[l] = l;
    for (int p = 0; p < MAXP; p++) begin
      scr[p] = new();
      prbs[p] = null;
      quiet[p] = 0;
      lb_quiet[p] = 0;
      prev_lb[p] = 0;
      mute_words[p] = 0;
      prev_mode[p] = 0;
      prbs_tx_err[p] = 0;
      scr_words[p] = 0;
      seed_words[p] = 0;
    end
    seed_ref = new();
    in_data = 0;
    no_null = 0;
    fec_exp = 0;
    nullf = null_flit();
    for (int p = 0; p < MAXP; p++) prev_txm[p] = M_IDLE;
    for (int i = 0; i < 4; i++) n_ts[i] = 0;
    n_am = 0;
    n_skip = 0;
    n_data = 0;
    n_null = 0;
    n_sessions = 0;
    n_partial = 0;
  endfunction

  function void set_map(int unsigned w, int unsigned m[MAXL]);
    width = w;
    em = m;
  endfunction

  // Cycle n (1 in its first cycle) of the block reset of this end: the scrambler and PRBS
  // references restart on the stream after the reset, the settling counts start again, and the
  // lanes are out of data mode. The history of the words before the reset is of no use: the
  // words of the cycles just after the reset are not sampled, and the transmit scrambler leaves
  // the reset in its reset state, not in the state the last words left. The PHY words of the
  // reset are checked against that reset state.
  function void block_reset(end_out_t s, end_in_t in, int unsigned n);
    bit [ 1:0] h;
    bit [63:0] d;
    bit [63:0] dd;
    in_data = 0;
    for (int p = 0; p < MAXP; p++) begin
      prev_txm[p] = M_IDLE;
      quiet[p] = 0;
      lb_quiet[p] = 0;
      prbs[p] = null;
      scr[p].restart();
    end
    for (int p = 0; p < int'(nphy); p++) begin
      if (n >= RST_SEED_CYC && !in.cfg.prbs_lanes[p] && !in.cfg.loopback[p] &&
          !s.evt_inj_bit_flip[p]) begin
        h = s.phy_tx_hdr[p] ^ {2{in.cfg.tx_invert[p]}};
        d = s.phy_tx_data[p] ^ {64{in.cfg.tx_invert[p]}};
        seed_ref.seed_ones();
        dd = seed_ref.descramble(d);
        seed_words[p]++;
        if (h != rst_prev_hdr[p] || dd != rst_prev_data[p]) begin
          lane_log::fail($sformatf(
                         {
                           "scrambler in the block reset: lane %0d PHY word descrambles from ",
                           "the reset state to hdr %b data %h, block was %b %h"
                         },
                         p,
                         h,
                         dd,
                         rst_prev_hdr[p],
                         rst_prev_data[p]
                         ));
        end
      end
      rst_prev_hdr[p]  = s.tx_blk_hdr[p];
      rst_prev_data[p] = s.tx_blk_data[p];
    end
  endfunction

  function void sample (end_out_t s, end_in_t in, realtime t);
    check_phy(s, in);
    check_ts_tx(s);
    check_data(s, in, t);
  endfunction

  // TS blocks of the lanes in a TS mode: the block of this cycle was built from the mode of
  // the previous one (gys_mlane registers the block).
  function void check_ts_tx(end_out_t s);
    bit [7:0] ty;
    int kind;
    for (int p = 0; p < int'(nphy); p++) begin
      if (prev_txm[p] == M_TS1 || prev_txm[p] == M_TS2) begin
        ty = btype(s.tx_blk_hdr[p], s.tx_blk_data[p]);
        if (ty != T_SKIP) begin
          if (ty == T_TS1) kind = 0;
          else if (ty == T_TS2) kind = 1;
          else if (ty == T_TS1F) kind = 2;
          else if (ty == T_TS2F) kind = 3;
          else kind = -1;
          if (kind < 0 || s.tx_blk_data[p][63:54] != P_TS ||
              (kind % 2) != ((prev_txm[p] == M_TS2) ? 1 : 0)) begin
            lane_log::fail($sformatf(
                           "lane %0d in TS%0d mode sent hdr %b block %h",
                           p,
                           prev_txm[p],
                           s.tx_blk_hdr[p],
                           s.tx_blk_data[p]
                           ));
          end else begin
            n_ts[kind]++;
          end
        end
      end
      prev_txm[p] = s.tx_mode[p];
    end
  endfunction

  // Scrambler and PRBS generator against the bit-serial references; the mute word in loopback.
  function void check_phy(end_out_t s, end_in_t in);
    bit        inv;
    bit        lb;
    bit [ 1:0] mode;
    bit [ 1:0] h;
    bit [63:0] d;
    bit [63:0] dd;
    bit        sync_ok;
    for (int p = 0; p < int'(nphy); p++) begin
      inv  = in.cfg.tx_invert[p];
      mode = in.cfg.prbs_lanes[p] ? 2'(in.cfg.prbs_mode) : 2'd0;
      if (mode != prev_mode[p]) begin
        quiet[p] = 0;
        prbs[p]  = null;
        scr[p].restart();
      end else if (quiet[p] < 1000) begin
        quiet[p]++;
      end
      prev_mode[p] = mode;
      lb = in.cfg.loopback[p];
      if (lb != prev_lb[p]) lb_quiet[p] = 0;
      else if (lb_quiet[p] < LB_SWITCH_CYC) lb_quiet[p]++;
      prev_lb[p] = lb;
      if (lb || lb_quiet[p] < LB_SWITCH_CYC) begin
        // Looped, or switching: the references restart on the stream that follows.
        prbs[p] = null;
        scr[p].restart();
        if (lb && lb_quiet[p] >= LB_SWITCH_CYC) begin
          mute_words[p]++;
          if (s.phy_tx_hdr[p] != 2'b00 || s.phy_tx_data[p] != '0) begin
            lane_log::fail($sformatf(
                           "loopback: lane %0d PHY word hdr %b data %h, not all zeros",
                           p,
                           s.phy_tx_hdr[p],
                           s.phy_tx_data[p]
                           ));
          end
        end
        prev_hdr[p]  = s.tx_blk_hdr[p];
        prev_data[p] = s.tx_blk_data[p];
        continue;
      end
      h = s.phy_tx_hdr[p] ^ {2{inv}};
      d = s.phy_tx_data[p] ^ {64{inv}};
      // A bit inverted by the transmit injection (given with its done event) is put back
      // before the reference check, so the check still sees the block as sent.
      if (s.evt_inj_bit_flip[p]) begin
        if (inj_idx < 2) h[inj_idx] = ~h[inj_idx];
        else if (inj_idx < 66) d[inj_idx-2] = ~d[inj_idx-2];
      end
      if (mode != 0) begin
        if (quiet[p] >= 3) begin
          if (prbs[p] == null) prbs[p] = new((mode == 2'd1) ? 7 : 31);
          prbs_tx_err[p] += prbs[p].check(h, d);
        end
      end else if (quiet[p] >= 3) begin
        // The history must hold the 58 bits sent before this word.
        sync_ok = scr[p].synced();
        dd = scr[p].descramble(d);
        if (sync_ok) begin
          scr_words[p]++;
          if (h != prev_hdr[p] || dd != prev_data[p]) begin
            lane_log::fail($sformatf(
                           {
                             "scrambler: lane %0d PHY word descrambles to hdr %b data %h, ",
                             "block was %b %h"
                           },
                           p,
                           h,
                           dd,
                           prev_hdr[p],
                           prev_data[p]
                           ));
          end
        end
      end
      prev_hdr[p]  = s.tx_blk_hdr[p];
      prev_data[p] = s.tx_blk_data[p];
    end
  endfunction

  function bit [7:0] btype(bit [1:0] h, bit [63:0] d);
    return (h == H_CTRL) ? d[7:0] : 8'h00;
  endfunction

  function void check_am(int unsigned l, bit [63:0] d, bit first_am);
    if (d[11:8] != 4'(l) || d[13:12] != 2'b00 || d[15:14] != 2'(log2w(
            width
        )) || d[63:32] != P_AM || d[31:24] != ~d[23:16]) begin
      lane_log::fail($sformatf("AM fields wrong on logical lane %0d: %h (width x%0d)", l, d, width
                     ));
    end
    if (!first_am && d[23:16] != acc[l]) begin
      lane_log::fail($sformatf(
                     "AM BIP-8 on logical lane %0d is %h, reference %h", l, d[23:16], acc[l]));
    end
  endfunction

  function void check_data(end_out_t s, end_in_t in, realtime t);
    int unsigned p;
    bit [7:0] ty;
    int kind;  // 0 data, 1 AM, 2 SKIP, 3 other
    int k0;
    bit all_am;
    am_int = int'(in.cfg.am_interval);
    skip_int = int'(in.cfg.skip_interval);
    all_am = 1;
    k0 = -1;
    for (int l = 0; l < int'(width); l++) begin
      p  = em[l];
      ty = btype(s.tx_blk_hdr[p], s.tx_blk_data[p]);
      if (s.tx_blk_hdr[p] == H_DATA) kind = 0;
      else if (ty == T_AM) kind = 1;
      else if (ty == T_SKIP) kind = 2;
      else kind = 3;
      if (kind != 1) all_am = 0;
      if (l == 0) k0 = kind;
      else if (in_data && kind != k0 && kind != 3 && k0 != 3) begin
        lane_log::fail(
            $sformatf(
            "block time with mixed kinds: logical lane 0 kind %0d, lane %0d kind %0d", k0, l, kind
            ));
      end
      if (kind == 3) k0 = 3;
    end
    if (!in_data) begin
      if (all_am) begin
        in_data = 1;
        n_sessions++;
        nullf = fec_exp ? fec_null_flit() : null_flit();
        for (int l = 0; l < int'(width); l++) begin
          if (s.tx_map[l] != 4'(em[l])) begin
            lane_log::fail($sformatf(
                           "transmit map: logical lane %0d on physical %0d, expected %0d",
                           l,
                           s.tx_map[l],
                           em[l]
                           ));
          end
          check_am(l, s.tx_blk_data[em[l]], 1);
          acc[l] = '0;
        end
        if (s.tx_width != 2'(log2w(width))) begin
          lane_log::fail($sformatf("transmit width code %0d, expected x%0d", s.tx_width, width));
        end
        data_since_am = 0;
        since_skip = 0;
        skip_seen = 0;
        k = 0;
        n_am++;
      end
      return;
    end
    case (k0)
      3: begin
        // The lanes left data mode (retrain or link reset): the partial flit is lost.
        in_data = 0;
        // The source hands over a flit with its first row and the flit leaves the queue when
        // its last block time is checked, so what is still queued is the flit cut short, also
        // one whose first row was taken just before the lanes left data mode (k = 0).
        if (k != 0 || src.sent.size() != 0) n_partial++;
        while (src.sent.size() != 0) begin
          void'(src.sent.pop_front());
          void'(src.sent_time.pop_front());
        end
      end
      1: begin
        if (k != 0) lane_log::fail($sformatf("AM inside a flit (block time %0d)", k));
        if (am_int != 0 && data_since_am != am_int) begin
          lane_log::fail($sformatf(
                         "AM after %0d data blocks per lane, am_interval %0d", data_since_am, am_int
                         ));
        end
        for (int l = 0; l < int'(width); l++) begin
          check_am(l, s.tx_blk_data[em[l]], 0);
          acc[l] = '0;
        end
        data_since_am = 0;
        n_am++;
        since_skip++;
      end
      2: begin
        if (skip_seen && skip_int != 0 && (since_skip < skip_int || since_skip > skip_int + 2))
        begin
          lane_log::fail($sformatf(
                         "SKIP after %0d block times, skip_interval %0d", since_skip, skip_int));
        end
        skip_seen  = 1;
        since_skip = 0;
        n_skip++;
      end
      default: begin
        for (int l = 0; l < int'(width); l++) begin
          acc[l] ^= bip_fold(s.tx_blk_data[em[l]]);
          blk[l][k] = s.tx_blk_data[em[l]];
        end
        data_since_am++;
        since_skip++;
        k++;
        if (k == FLIT_BLOCKS / width) begin
          k = 0;
          assemble(t);
        end
      end
    endcase
  endfunction

  function void assemble(realtime t);
    flit_t   f;
    flit_t   e;
    realtime ti;
    for (int j = 0; j < int'(FLIT_BLOCKS); j++) f[64*j+:64] = blk[j%width][j/width];
    ti = t;
    if (f == nullf) begin
      n_null++;
      if (no_null) lane_log::fail("null idle flit sent while the source offered a flit");
    end else if (f == null_flit() || f == fec_null_flit()) begin
      lane_log::fail($sformatf(
                     "null idle flit in the %s form with FEC mode %0d expected",
                     (f == null_flit()) ? "framer" : "FEC line",
                     fec_exp
                     ));
    end else begin
      if (src.sent.size() == 0) begin
        lane_log::fail($sformatf("data flit on the lanes that was never offered: %h", f[127:0]));
      end
      e  = src.sent.pop_front();
      ti = src.sent_time.pop_front();
      if (e != f) begin
        lane_log::fail($sformatf(
                       {
                         "striping at x%0d: flit rebuilt from the lanes differs from ",
                         "the next flit ",
                         "offered in %0d bits"
                       },
                       width,
                       popc(
                           e ^ f
                       )
                       ));
      end
      n_data++;
    end
    log.push_back(f);
    log_t.push_back(t);
    log_in_t.push_back(ti);
    if (log.size() > 8192) begin
      void'(log.pop_front());
      void'(log_t.pop_front());
      void'(log_in_t.pop_front());
    end
  endfunction

  function int unsigned log_data();
    int unsigned n;
    n = 0;
    foreach (log[i]) if (log[i] != null_flit() && log[i] != fec_null_flit()) n++;
    return n;
  endfunction

endclass
