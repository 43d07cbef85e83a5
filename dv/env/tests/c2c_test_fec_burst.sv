// c2c_test_fec_burst: FEC mode (+fec=1), full load both ways, wire bursts on one lane that the
// lane model places in a data flit, both blocks the burst's descrambled copies reach (its own
// and the lane's next) in that flit, each far enough from the last that the receiver has
// closed the previous error episode. Kinds, in a random order per direction:
// * LONG: 41 to 64 bits, all wrong, from a random bit where the burst fits its block;
// * EDGE: 16 bits from bit 7 of payload byte a of its block, a = 0 to 5 (the specification's
//   row r = 7: bytes a, a+2, a+6, a+8, a+10 of one codeword wrong, all in the flit): not
//   corrected;
// * SHORT: 1 to 15 bits from a random bit: always corrected (a subset of a corrected row).
// The wrong bytes a burst of L all-wrong bits leaves after the descrambler (the three copies
// e(x)(1 + x^39 + x^58), where copies that overlap cancel) were counted for every start bit of
// a block: L from 22 to 64 always leaves more than 4 wrong bytes in a codeword, L up to 15
// never. The lane model follows each burst into the flit's bytes and the reference decoder
// gives its verdict; the test requires the outcome its kind stands for (LONG and EDGE not
// restored: uncorrectable, or corrected to another codeword that CRC-32 rejects; SHORT
// corrected), so a burst that missed its purpose fails the test rather than weakening it.
// Expected: one NACK and one replay run per burst not restored (one error episode each, as in
// crc_error), none for the others, nothing lost or duplicated; the far end's EVT_FEC_UNCORR at
// least 1 and equal to the decoder's uncorrectable verdicts, EVT_FEC_CORR, the histogram and
// the corrected symbols per physical lane as it counts them, CRC_ERR, NACK_SENT and REPLAY as
// the receiver model and the wires give them.
// Bursts flip many BIP-8 bits of their lane, which would fail the lane and retrain the link:
// BIP_THRESH is set to its largest value at both ends after the bring-up, so that the bursts
// reach the FEC decoder and the link layer alone (the BIP check is the lane bench's and the
// ber test's).
class c2c_test_fec_burst extends c2c_test_fec_base;
  typedef enum int {
    K_LONG,
    K_EDGE,
    K_SHORT
  } kind_e;

  localparam int unsigned N_LONG = 3;  // per direction
  localparam int unsigned N_EDGE = 2;
  localparam int unsigned N_SHORT = 2;
  localparam int unsigned LONG_MIN = 41;
  localparam int unsigned LONG_MAX = 64;
  localparam int unsigned EDGE_LEN = 16;
  localparam int unsigned EDGE_BIT = 7;  // the burst's first bit in its payload byte
  localparam int unsigned EDGE_BYTES = 6;  // a = 0 to 5: the eleven bytes fit two blocks
  localparam int unsigned SHORT_MAX = 15;
  localparam int unsigned BLK_BITS = 64;
  // Lane cycles between bursts: an episode (NACK, replay) closes within a few hundred lane
  // cycles, also at TESTCHIP's two lanes.
  localparam int unsigned SPACING = 2500;
  localparam logic [15:0] R_BIP_THRESH = 16'h0128;
  localparam logic [31:0] BIP_THRESH_MAX = 32'hFF;

  int unsigned n_beyond[2];

  function new(c2c_env env);
    super.new(env, "fec_burst", 1);
  endfunction

  task automatic bursts(int d);
    kind_e order[$];
    int unsigned lanes;
    lanes = 1 << env.probe[d].tx_width;
    repeat (N_LONG) order.push_back(K_LONG);
    repeat (N_EDGE) order.push_back(K_EDGE);
    repeat (N_SHORT) order.push_back(K_SHORT);
    // A random order from the thread's generator
    for (int i = order.size() - 1; i > 0; i--) begin
      int j;
      kind_e x;
      j = env.pick(i + 1);
      x = order[i];
      order[i] = order[j];
      order[j] = x;
    end
    foreach (order[i]) begin
      int unsigned p;
      int unsigned len;
      int b0;
      longint unsigned placed0;
      longint unsigned hit0;
      longint unsigned beyond0;
      longint unsigned corr0;
      string from;
      p = env.used_lane(d, env.pick(lanes));
      case (order[i])
        K_LONG: begin
          len = LONG_MIN + env.pick(LONG_MAX - LONG_MIN + 1);
          b0  = -1;
        end
        K_EDGE: begin
          len = EDGE_LEN;
          b0  = 8 * env.pick(EDGE_BYTES) + EDGE_BIT;
        end
        default: begin
          len = 1 + env.pick(SHORT_MAX);
          b0  = -1;
        end
      endcase
      placed0 = env.lane[d].fec_err_placed[p];
      hit0 = env.lane[d].fec_flits_hit;
      beyond0 = env.lane[d].fec_beyond;
      corr0 = env.lane[d].fec_corr;
      env.lane[d].fec_err_len[p] = len;
      env.lane[d].fec_err_bit[p] = b0;
      env.lane[d].fec_err_req[p]++;
      wait_placed(d, p, placed0, hit0);
      from = (b0 < 0) ? "a random bit" : $sformatf("bit %0d", b0);
      $display("%s: dir %0d burst %0d: %s, %0d bits on lane %0d from %s: %0d flits hit, %s", name,
               d, i, order[i].name(), len, p, from, env.lane[d].fec_flits_hit - hit0,
               $sformatf("%0d corrected, %0d not restored", env.lane[d].fec_corr - corr0,
                         env.lane[d].fec_beyond - beyond0));
      if (env.lane[d].fec_flits_hit != hit0 + 1) begin
        $fatal(1, "%s: dir %0d: a burst kept in one flit hit %0d flits", name, d,
               env.lane[d].fec_flits_hit - hit0);
      end
      if (order[i] == K_SHORT) begin
        if ((env.lane[d].fec_corr != corr0 + 1) || (env.lane[d].fec_beyond != beyond0)) begin
          $fatal(1, "%s: dir %0d: a %0d-bit burst is not corrected by the reference decoder", name,
                 d, len);
        end
      end else begin
        if (env.lane[d].fec_beyond != beyond0 + 1) begin
          $fatal(1, "%s: dir %0d: a %0d-bit burst from %s is restored by the %s", name, d, len,
                 from, "reference decoder: the bench's burst analysis is wrong");
        end
        env.model.episodes[d]++;
        n_beyond[d]++;
      end
      env.lane_cycles(SPACING);
    end
  endtask

  virtual task body();
    need_fec();
    // A word of channel delay for the placement, after the interfaces' initial values
    env.lane_cycles(1);
    for (int d = 0; d < 2; d++) begin
      env.lane[d].delay_words = 1;
      n_beyond[d] = 0;
    end
    bring_up(1);
    env.check_fec_status();
    tune(R_BIP_THRESH, BIP_THRESH_MAX);
    plan(C_FEC_UNCORR);
    plan(C_FEC_CORR);
    plan(C_CRC_ERR);
    plan(C_NACK_SENT);
    plan(C_REPLAY);
    plan(C_FEC_UNC_IRQ);
    plan_groups();
    program_counters();
    for (int d = 0; d < 2; d++) begin
      env.lane[d].fec_err_same_flit = 1;
      env.lane[d].fec_err_data_only = 1;
    end
    fork
      begin
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(2000);
    fork
      bursts(0);
      bursts(1);
    join
    env.stop_feeding();
  endtask

  virtual task post_checks();
    for (int d = 0; d < 2; d++) begin
      $display("MEASURED %s dir%0d_bursts_not_restored %0d uncorrectable %0d miscorrected %0d",
               name, d, n_beyond[d], env.lane[d].fec_uncorr, env.lane[d].fec_miscorr);
      if (env.lane[d].fec_uncorr == 0) begin
        $fatal(1, "%s: dir %0d: no uncorrectable verdict predicted for %0d bursts", name, d,
               n_beyond[d]);
      end
    end
  endtask
endclass
