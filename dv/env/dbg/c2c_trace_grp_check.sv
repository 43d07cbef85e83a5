// c2c_trace_grp_check: drained trace entries of one end in the sideband group (trace group 1)
// and the per-lane groups (7: errors and injections, 8: block lock, 9: SKIP corrections)
// against the bench's record of those events in the capture: per code, the number of entries
// (exact where the stimulus fixes it, a range where it does not, with the reason), the entry
// format (lane flag for the lane codes, count 1, index the lane of a per-lane code), and for a
// code the test timed (an injection, a lane's death) each timestamp within the window of the
// end's core-cycle counts the test gives. A code of these groups that the record does not
// name must be absent. The entries of the other groups are left to c2c_trace_check. Works on
// the entries after the drain; no per-cycle work.
class c2c_trace_grp_check;
  typedef struct {
    logic [8:0] code;
    int unsigned lo;
    int unsigned hi;
    longint t_lo;  // core cycles of the end, the window of every entry's timestamp
    longint t_hi;
    string why;
  } want_t;

  localparam longint T_ANY_LO = -(longint'(1) << 40);
  localparam longint T_ANY_HI = longint'(1) << 40;

  want_t want[$];

  function void clear();
    want.delete();
  endfunction

  // Whether the code is in trace group 1, 7, 8 or 9 (event list, trace groups).
  static function bit in_groups(logic [8:0] c);
    if ((c >= 9'h008) && (c <= 9'h012)) return 1;
    if (c < 9'h100) return 0;
    case (c[8:4])
      5'h10, 5'h11, 5'h12, 5'h13, 5'h14, 5'h15, 5'h16, 5'h17, 5'h18, 5'h19, 5'h1A, 5'h1D: return 1;
      default: return 0;
    endcase
  endfunction

  // n_lo to n_hi entries of code, each stamped within t_lo..t_hi core cycles of the end.
  function void expect_code(logic [8:0] code, int unsigned n_lo, int unsigned n_hi, string why,
                            longint t_lo = T_ANY_LO, longint t_hi = T_ANY_HI);
    want_t w;
    if (!in_groups(code))
      $fatal(1, "trace group check: code 0x%03h is in none of its groups", code);
    foreach (want[i]) if (want[i].code == code) $fatal(1, "code 0x%03h expected twice", code);
    w.code = code;
    w.lo   = n_lo;
    w.hi   = n_hi;
    w.t_lo = t_lo;
    w.t_hi = t_hi;
    w.why  = why;
    want.push_back(w);
  endfunction

  function int find(logic [8:0] code);
    foreach (want[i]) if (want[i].code == code) return i;
    return -1;
  endfunction

  function void check(logic [127:0] entries[$], string name, string what);
    int unsigned n[$];
    int unsigned total;
    string line;
    foreach (want[i]) n.push_back(0);
    total = 0;
    foreach (entries[i]) begin
      logic [127:0] e;
      logic [8:0] code;
      int k;
      bit lane_code;
      e = entries[i];
      code = e[44:36];
      if (e[33] || !in_groups(code)) continue;
      k = find(code);
      if (k < 0) begin
        $fatal(1, "%s: %s: entry %0d code 0x%03h ts %0d: an event the bench did not cause", name,
               what, i, code, e[31:0]);
      end
      lane_code = code >= 9'h100;
      if ((e[34] != lane_code) || (e[47:45] != 1) ||
          (e[51:48] != (lane_code ? code[3:0] : 4'd0))) begin
        $fatal(1, "%s: %s: entry %0d code 0x%03h: lane %b count %0d index %0d %s", name, what, i,
               code, e[34], e[47:45], e[51:48], "against the entry format");
      end
      if ((longint'(e[31:0]) < want[k].t_lo) || (longint'(e[31:0]) > want[k].t_hi)) begin
        $fatal(1, "%s: %s: entry %0d code 0x%03h ts %0d outside %0d..%0d (%s)", name, what, i,
               code, e[31:0], want[k].t_lo, want[k].t_hi, want[k].why);
      end
      n[k]++;
      total++;
    end
    line = "";
    foreach (want[k]) begin
      if ((n[k] < want[k].lo) || (n[k] > want[k].hi)) begin
        $fatal(1, "%s: %s: %0d entries of code 0x%03h, the bench predicts %0d%s (%s)", name, what,
               n[k], want[k].code, want[k].lo, (want[k].lo == want[k].hi) ? "" : $sformatf
               (" to %0d", want[k].hi), want[k].why);
      end
      if (n[k] != 0) line = {line, $sformatf(" 0x%03h:%0d", want[k].code, n[k])};
    end
    $display("MEASURED %s %s trace_group_entries %0d (groups 1, 7, 8, 9) as predicted:%s", name,
             what, total, line);
  endfunction
endclass
