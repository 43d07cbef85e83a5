// c2c_trace_check: drained trace entries of one end against the events the bench observed
// itself (c2c_evt_watch), one by one. Of the entries held, the marker and the codes the bench
// cannot observe are set aside (counted and reported); every other entry must be the next
// expected event: same code, lane flag set, index and count per the entry format, and the
// counts equal. Order: the expected events are in lane-cycle order and code order within a
// cycle, which is the order the entry format gives (timestamp order, by code within a
// timestamp; the events of one lane cycle cross together). Timestamps: events of one lane cycle
// share one, later cycles have later ones, and each lies LAT_LO to LAT_HI core cycles after
// the end's core-cycle count at the probe's lane edge. The crossing is about 4 lane cycles plus
// 3 core cycles on the debug unit's page, and the count starts at the block reset's release,
// some cycles before the timestamp starts after the core reset synchronizer: 2 to 3 measured
// at both configurations, the window one cycle wider below and two above.
class c2c_trace_check;
  localparam int LAT_LO = 1;
  localparam int LAT_HI = 5;

  // Codes the test predicts: the watcher's, and codes of the captured groups that the test's
  // scenario never causes (no register injection, no bad control flit, slot code or credit
  // overrun, no link taken down).
  function bit compared(logic [8:0] c);
    case (c)
      9'h020, 9'h022, 9'h023, 9'h024, 9'h025, 9'h026, 9'h02E, 9'h030, 9'h036, 9'h037: return 1;
      9'h028, 9'h029, 9'h02A, 9'h02B, 9'h032, 9'h033, 9'h034, 9'h038: return 1;
      default: return 0;
    endcase
  endfunction

  // The entries held by end d's trace, read from its memory in ring order from the first
  // burst.
  function void read_entries(c2c_axi_mem_slave s, logic [47:0] base, int unsigned size,
                             int unsigned held, output logic [127:0] entries[$]);
    longint unsigned off;
    entries.delete();
    off = (s.bursts[0].addr - base) % size;
    for (int i = 0; i < int'(held); i++)
    entries.push_back(s.entry(base + 48'((off + 16 * i) % size)));
  endfunction

  // Entries of one code.
  function int unsigned count_code(logic [127:0] entries[$], logic [8:0] code);
    int unsigned n;
    n = 0;
    foreach (entries[i]) if (!entries[i][33] && (entries[i][44:36] == code)) n++;
    return n;
  endfunction

  // The codes of the entries and their counts, for a diagnosis.
  function void list_codes(logic [127:0] entries[$], string name, string what);
    int unsigned n[logic [8:0]];
    string line;
    foreach (entries[i]) begin
      if (n.exists(entries[i][44:36])) n[entries[i][44:36]]++;
      else n[entries[i][44:36]] = 1;
    end
    line = "";
    foreach (n[c]) line = {line, $sformatf(" 0x%03h:%0d", c, n[c])};
    $display("%s: %s: %0d entries, codes%s", name, what, entries.size(), line);
  endfunction

  function void check(logic [127:0] entries[$], c2c_evt_watch::evt_t events[$], string name,
                      string what);
    int unsigned k;
    int unsigned n_other[logic [8:0]];
    int lat_min;
    int lat_max;
    longint unsigned ts_r;
    longint unsigned cyc_r;
    string other;
    k = 0;
    lat_min = 1 << 30;
    lat_max = -(1 << 30);
    foreach (entries[i]) begin
      logic [127:0] e;
      logic [8:0] code;
      c2c_evt_watch::evt_t x;
      int lat;
      e = entries[i];
      code = e[44:36];
      if (e[33]) continue;
      if (!compared(code)) begin
        if (n_other.exists(code)) n_other[code]++;
        else n_other[code] = 1;
        continue;
      end
      if (k >= events.size()) begin
        $fatal(1, "%s: %s: entry %0d code 0x%03h ts %0d: the bench saw only %0d events", name,
               what, i, code, e[31:0], events.size());
      end
      x = events[k];
      if ((code != x.code) || !e[34] || (e[47:45] != 1) || (e[51:48] != 0)) begin
        $fatal(1,
               "%s: %s: entry %0d (code 0x%03h lane %b count %0d index %0d ts %0d) is %s %0d: %s",
               name, what, i, code, e[34], e[47:45], e[51:48], e[31:0], "not the bench's event", k,
               $sformatf("code 0x%03h at lane cycle %0d, core cycle %0d", x.code, x.lane_cycle,
                         x.core_cycle));
      end
      lat = int'(longint'(e[31:0]) - longint'(x.core_cycle));
      if (lat < lat_min) lat_min = lat;
      if (lat > lat_max) lat_max = lat;
      if ((lat < LAT_LO) || (lat > LAT_HI)) begin
        $fatal(1, "%s: %s: entry %0d code 0x%03h ts %0d, %0d core cycles after the event %s", name,
               what, i, code, e[31:0], lat, $sformatf("(core cycle %0d): outside %0d..%0d",
                                                      x.core_cycle, LAT_LO, LAT_HI));
      end
      if (k > 0) begin
        if ((x.lane_cycle == cyc_r) && (e[31:0] != ts_r)) begin
          $fatal(1, "%s: %s: entry %0d ts %0d, an event of the same lane cycle has %0d", name,
                 what, i, e[31:0], ts_r);
        end
        if ((x.lane_cycle != cyc_r) && (e[31:0] <= ts_r)) begin
          $fatal(1, "%s: %s: entry %0d ts %0d not after the previous lane cycle's %0d", name, what,
                 i, e[31:0], ts_r);
        end
      end
      ts_r  = e[31:0];
      cyc_r = x.lane_cycle;
      k++;
    end
    if (k != events.size()) begin
      $fatal(1, "%s: %s: %0d entries of the compared codes, the bench saw %0d events; %s", name,
             what, k, events.size(), $sformatf("the first missing is code 0x%03h at lane cycle %0d",
                                               events[k].code, events[k].lane_cycle));
    end
    other = "";
    foreach (n_other[c]) other = {other, $sformatf(" 0x%03h:%0d", c, n_other[c])};
    $display("MEASURED %s %s trace_entries %0d compared %0d latency %0d..%0d core cycles, %s%s",
             name, what, entries.size(), k, lat_min, lat_max, "not compared", other);
  endfunction
endclass
