// c2c_sb_inject_model: predictions for sideband CRC injections, from the frames of the
// sender's direction as the far end received them (c2c_sb_frame_log). An injection inverts a
// CRC bit of one whole packet: each failed frame is one injection. A failed sequenced packet
// (TYPE 4 and up) is resent by the retransmit timer: the next frames hold one with the same
// TYPE, SEQ and payload (its ACK field may have moved on) and a good CRC; a failed bare ACK
// (TYPE 0) needs no resend. The counts the test compares: failed frames, and resends, one per
// failed sequenced frame. Failures are collected and reported together at the end.
class c2c_sb_inject_model;
  localparam int unsigned RESEND_WINDOW = 16;  // frames searched for the resend
  localparam int unsigned T_KEEPALIVE = 4;
  localparam int unsigned T_RD_REQ = 10;
  localparam int unsigned T_WR_DATA = 12;
  string name;
  longint unsigned n_bad;
  longint unsigned n_seq;
  string hits;
  string errors[$];
  int unsigned n_checks;

  function new(string name);
    this.name = name;
    n_checks  = 0;
  endfunction

  function void fail(string s);
    $display("%s: PREDICTION BROKEN: %s", name, s);
    errors.push_back(s);
  endfunction

  static function string type_name(int unsigned t);
    string n[16] = '{
        "ACK",
        "SYNC",
        "SYNC_ACK",
        "RSVD3",
        "KEEPALIVE",
        "PARAM0",
        "PARAM1",
        "REPAIR",
        "REPAIR_ACK",
        "EVENT",
        "RD_REQ",
        "WR_REQ",
        "WR_DATA",
        "RD_RSP",
        "WR_ACK",
        "RSVD15"
    };
    return n[t];
  endfunction

  // The frames of log from index first on. Requires at least one failed frame that carried a
  // remote access (request or answer) when want_access is set.
  function void analyse(string part, c2c_sb_frame_log log, int unsigned first, bit want_access = 1);
    int unsigned n_access;
    n_bad = 0;
    n_seq = 0;
    n_access = 0;
    hits = "";
    for (int i = int'(first); i < int'(log.size()); i++) begin
      int unsigned t;
      if (log.good[i]) continue;
      n_bad++;
      t = log.bits[i][63:60];
      hits = {hits, (hits == "") ? "" : ",", type_name(t)};
      if (log.aborted[i]) begin
        fail($sformatf("%s: frame %0d aborted: an injected CRC error keeps the frame whole", part, i
             ));
        continue;
      end
      if (t >= T_RD_REQ) n_access++;
      if (t >= T_KEEPALIVE) begin
        bit found;
        n_seq++;
        found = 0;
        n_checks++;
        for (int j = i + 1; (j < int'(log.size())) && (j <= i + int'(RESEND_WINDOW)); j++) begin
          if (log.good[j] && (log.bits[j][63:57] == log.bits[i][63:57]) &&
              (log.bits[j][53:16] == log.bits[i][53:16])) begin
            found = 1;
            break;
          end
        end
        if (!found) begin
          fail($sformatf(
               "%s: %s packet 0x%016h lost to a CRC error, never resent",
               part,
               type_name(
                   t
               ),
               log.bits[i]
               ));
        end
      end
    end
    if (want_access && (n_bad != 0) && (n_access == 0)) begin
      fail($sformatf("%s: no injection met a remote-access packet (hit: %s)", part, hits));
    end
  endfunction

  function void check_count(string part, string what, longint unsigned got, longint unsigned want);
    n_checks++;
    if (got != want) fail($sformatf("%s: %s: %0d, the model predicts %0d", part, what, got, want));
  endfunction

  function void check_range(string part, string what, longint unsigned got, longint unsigned lo,
                            longint unsigned hi);
    n_checks++;
    if ((got < lo) || (got > hi)) begin
      fail($sformatf("%s: %s: %0d, the model predicts %0d to %0d", part, what, got, lo, hi));
    end
  endfunction

  function void report();
    $display("%s: %0d injection predictions checked, %0d broken", name, n_checks, errors.size());
    if (errors.size() != 0) begin
      $fatal(1, "%s: %0d injection predictions broken, the first: %s", name, errors.size(),
             errors[0]);
    end
  endfunction
endclass
