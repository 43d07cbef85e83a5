// c2c_test_fec_inj: FEC mode (+fec=1), full load both ways, the INJ_FEC_SYM injection
// (INJ_CTRL kind 8 with the fields of INJ_FEC) at both ends at once, each end's cases one
// after the other: the sending end's encoder XORs a value into consecutive bytes of one
// logical lane's part of its next flit, after the parity (Forward error correction, Encoder;
// registers: count 0 acts as 1, above 16 as 16, value 0 as 0x01; bytes past the lane's last
// byte of the flit are not injected). Consecutive bytes of a lane alternate between the two
// codewords, so n bytes are n/2 wrong symbols in each. Cases, on a random lane in use, each far
// enough from the last that an error episode closes:
// * two bytes: one symbol in each codeword: corrected, 2 symbols;
// * eight bytes: four in each codeword, the most the code corrects: corrected, 8 symbols;
// * count 0 and value 0: one byte XOR 0x01: corrected, 1 symbol;
// * four bytes from the lane's last byte of the flit: that byte alone: corrected, 1 symbol;
// * sixteen bytes: eight in each codeword: uncorrectable, one NACK and one replay run;
// * count 31 (acts as 16): uncorrectable, one NACK and one replay run.
// The lane model takes the injected flit on the wire: it must be the encoder's line form with
// exactly that pattern added (so lane, position, count and value are checked), and the
// reference decoder gives the far end's verdict, which must be the case's. Expected: per end
// EVT_INJ_FEC equal to its injections and INJ_COUNT to its requests; at the far end
// EVT_FEC_CORR and EVT_FEC_UNCORR, the histogram and the per-lane symbol counts as the decoder
// counts them, CRC_ERR, NACK_SENT and REPLAY as the receiver model and the wires give them;
// one episode (NACK, replay run) per uncorrectable case and none for the others; nothing lost
// or duplicated.
class c2c_test_fec_inj extends c2c_test_fec_base;
  typedef struct {
    string what;
    int unsigned count;  // INJ_FEC count field as written
    bit last;  // from the lane's last byte of the flit
    bit zero_val;  // value field 0
    bit corr;  // corrected (else uncorrectable)
    int unsigned nsym;  // symbols corrected
  } case_t;

  localparam logic [15:0] R_INJ_FEC = 16'h0610;
  localparam logic [15:0] R_INJ_COUNT = 16'h060C;
  localparam int unsigned MAX_COUNT = 16;
  localparam int unsigned SPACING = 2500;  // lane cycles: an episode closes within it
  localparam longint unsigned SEEN_MAX = 5000;  // lane cycles until the injected flit passes

  case_t cases[$];
  int unsigned n_inj[2];

  function new(c2c_env env);
    super.new(env, "fec_inj", 1);
    add_case("two bytes", 2, 0, 0, 1, 2);
    add_case("eight bytes", 8, 0, 0, 1, 8);
    add_case("count 0, value 0", 0, 0, 1, 1, 1);
    add_case("four from the last byte", 4, 1, 0, 1, 1);
    add_case("sixteen bytes", 16, 0, 0, 0, 0);
    add_case("count 31", 31, 0, 0, 0, 0);
  endfunction

  function void add_case(string what, int unsigned count, bit last, bit zero_val, bit corr,
                         int unsigned nsym);
    case_t c;
    c.what = what;
    c.count = count;
    c.last = last;
    c.zero_val = zero_val;
    c.corr = corr;
    c.nsym = nsym;
    cases.push_back(c);
  endfunction

  // One case at end d: the lane model is told the effective pattern, then INJ_FEC and the
  // request are written; returns once the injected flit has passed and its verdict is known.
  task automatic inject_case(int d, case_t c);
    int unsigned lanes;
    int unsigned lane;
    int unsigned eff;
    int unsigned pos;
    logic [7:0] val;
    logic [7:0] val_eff;
    longint unsigned seen0;
    longint unsigned corr0;
    longint unsigned uncorr0;
    longint unsigned beyond0;
    longint unsigned hist0;
    longint unsigned t;
    lanes = 1 << env.probe[d].tx_width;
    lane  = env.pick(lanes);
    eff   = (c.count == 0) ? 1 : ((c.count > MAX_COUNT) ? MAX_COUNT : c.count);
    if (c.last) pos = fec_ref_pkg::lane_bytes(lanes) - 1;
    else pos = env.pick(fec_ref_pkg::lane_bytes(lanes) - eff + 1);
    val = c.zero_val ? 8'h00 : 8'(1 + env.pick(255));
    val_eff = (val == 8'h00) ? 8'h01 : val;
    seen0 = env.lane[d].fec_inj_seen;
    corr0 = env.lane[d].fec_corr;
    uncorr0 = env.lane[d].fec_uncorr;
    beyond0 = env.lane[d].fec_beyond;
    hist0 = c.corr ? env.lane[d].fec_hist[c.nsym-1] : 0;
    env.lane[d].fec_inj_lane = lane;
    env.lane[d].fec_inj_pos = pos;
    env.lane[d].fec_inj_count = eff;
    env.lane[d].fec_inj_val = val_eff;
    env.lane[d].fec_inj_pend++;
    env.regs[d].check_wr(R_INJ_FEC, {val, 3'd0, 5'(c.count), 8'(pos), 5'd0, 3'(lane)});
    inject(d, gys_reg_pkg::INJ_FEC_SYM);
    n_inj[d]++;
    t = 0;
    while (env.lane[d].fec_inj_seen == seen0) begin
      env.lane_cycles(1);
      t++;
      if (t > SEEN_MAX) $fatal(1, "%s: end %0d: %s: no injected flit on the wire", name, d, c.what);
    end
    $display("%s: end %0d: %s on lane %0d from byte %0d, value 0x%02h: %0d corrected, %s", name, d,
             c.what, lane, pos, val, env.lane[d].fec_corr - corr0,
             $sformatf("%0d uncorrectable, %0d not restored", env.lane[d].fec_uncorr - uncorr0,
                       env.lane[d].fec_beyond - beyond0));
    if (c.corr) begin
      if ((env.lane[d].fec_corr != corr0 + 1) || (env.lane[d].fec_beyond != beyond0) ||
          (env.lane[d].fec_hist[c.nsym-1] != hist0 + 1)) begin
        $fatal(1, "%s: end %0d: %s: not one flit corrected with %0d symbols", name, d, c.what,
               c.nsym);
      end
    end else begin
      if ((env.lane[d].fec_uncorr != uncorr0 + 1) || (env.lane[d].fec_beyond != beyond0 + 1)) begin
        $fatal(1, "%s: end %0d: %s: not one flit uncorrectable", name, d, c.what);
      end
      env.model.episodes[d]++;
    end
  endtask

  virtual task body();
    need_fec();
    bring_up(1);
    env.check_fec_status();
    plan(C_INJ_FEC);
    plan(C_FEC_CORR);
    plan(C_FEC_UNCORR);
    plan(C_CRC_ERR);
    plan(C_NACK_SENT);
    plan(C_REPLAY);
    plan(C_FEC_HIST, 0);
    plan(C_FEC_HIST, 7);
    plan(C_FEC_UNC_IRQ);
    plan_groups();
    program_counters();
    fork
      begin
        env.keep_fed(4, 1, 5, '1, 5);
      end
    join_none
    env.lane_cycles(2000);
    n_inj[0] = 0;
    n_inj[1] = 0;
    fork
      all_cases(0);
      all_cases(1);
    join
    env.stop_feeding();
  endtask

  // Every case at end d, in the order of the list.
  task automatic all_cases(int d);
    foreach (cases[i]) begin
      inject_case(d, cases[i]);
      env.lane_cycles(SPACING);
    end
  endtask

  virtual task post_checks();
    for (int d = 0; d < 2; d++) begin
      logic [31:0] v;
      rd(d, R_INJ_COUNT, v);  // the model's count of requests
      if (env.lane[d].fec_inj_seen != n_inj[d]) begin
        $fatal(1, "%s: end %0d: %0d injections, %0d injected flits on the wire", name, d, n_inj[d],
               env.lane[d].fec_inj_seen);
      end
    end
  endtask
endclass
