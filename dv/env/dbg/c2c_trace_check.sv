// c2c_trace_check: drained trace entries of one end against the events the bench observed
// itself, one by one. The lane events the probes show (c2c_evt_watch) are compared in order:
// same code, lane flag set, index and count per the entry format, and the counts equal. Order:
// the expected events are in lane-cycle order and code order within a cycle, which is the
// order the entry format gives (timestamp order, by code within a timestamp; the events of
// one lane cycle cross together). Timestamps: events of one lane cycle share one, later
// cycles have later ones, and each lies LAT_LO to LAT_HI core cycles after the end's
// core-cycle count at the probe's lane edge. The crossing is about 4 lane cycles plus 3 core
// cycles on the debug unit's page, and the count starts at the block reset's release, some
// cycles before the timestamp starts after the core reset synchronizer: 2 to 3 measured at
// both configurations, the window one cycle wider below and two above.
// The codes the bench gives with a time only (check_timed: the lane models' flits and
// receiver model, and the reference model's messages) are compared per code in order: the
// counts equal, count and index fields per the format, and each timestamp within its class's
// window of the end's core-cycle count at the observed time (the window constants below).
class c2c_trace_check;
  localparam int LAT_LO = 1;
  localparam int LAT_HI = 5;
  // Windows of the timed codes, timestamp minus the core-cycle count at the observation, by
  // class. Transmit (TX_CTRL, ACK_SENT): the event comes one lane cycle after the flit's last
  // row is taken by the striper, so after the flit's first block enters the channel by up to a
  // flit time (32 lane cycles at x1, 41 core cycles) less the striper, lane coder and scrambler
  // pipeline; packer (PACK_FLIT) also by
  // the core-to-lane row FIFO and the wait for the framer's next flit boundary (a flit time:
  // up to 32 lane cycles at x1). Receive (RX_DATA, RX_CTRL, SEQ_GAP, EPISODE): after the
  // channel by the lane skew (random per run, within the deskew FIFO), the elastic buffer,
  // deskew, destripe and the two CRC stages. Ingress (MSG_IN, SLOTS_IN): after the last beat's
  // handshake; egress (MSG_OUT): around the last beat's handshake. The bench models none of
  // these pipelines cycle by cycle, so each class has a window wide enough for its spread
  // (the figures of the MEASURED line), and the order and count within a code are exact.
  localparam int TX_LO = -64;
  localparam int TX_HI = 48;
  localparam int PACK_LO = -96;
  localparam int PACK_HI = 0;
  localparam int RX_LO = 0;
  localparam int RX_HI = 96;
  localparam int IN_LO = -4;
  localparam int IN_HI = 16;
  localparam int OUT_LO = -16;
  localparam int OUT_HI = 16;
  localparam int NUM_CLS = 5;

  typedef struct {
    logic [8:0] code;
    int unsigned count;
    longint core;  // the end's core-cycle count at the observation
  } tev_t;

  // Codes the bench gives with a time only.
  function bit timed(logic [8:0] c);
    return (c == 9'h001) || (c == 9'h021) || (c == 9'h027) || (c == 9'h02C) || (c == 9'h02D) ||
        (c == 9'h02F) || (c == 9'h031) || ((c >= 9'h040) && (c < 9'h050)) ||
        ((c >= 9'h070) && (c < 9'h078));
  endfunction

  // 0 transmit, 1 receive, 2 ingress, 3 egress, 4 packer.
  function int cls_of(logic [8:0] c);
    if (c == 9'h001) return 4;
    if ((c == 9'h021) || (c == 9'h027)) return 0;
    if ((c >= 9'h02C) && (c < 9'h040)) return 1;
    if ((c >= 9'h040) && (c < 9'h050)) return 2;
    return 3;
  endfunction

  function void window(int k, output int lo, output int hi);
    case (k)
      0: begin
        lo = TX_LO;
        hi = TX_HI;
      end
      1: begin
        lo = RX_LO;
        hi = RX_HI;
      end
      2: begin
        lo = IN_LO;
        hi = IN_HI;
      end
      4: begin
        lo = PACK_LO;
        hi = PACK_HI;
      end
      default: begin
        lo = OUT_LO;
        hi = OUT_HI;
      end
    endcase
  endfunction

  // Codes the test predicts one by one: the watcher's, and codes of the captured groups that
  // the test's scenario never causes (no register injection, no bad control flit, slot code or
  // credit overrun, no link taken down, no framing error or injected poison, no receive-buffer
  // overrun or long message).
  function bit compared(logic [8:0] c);
    case (c)
      9'h020, 9'h022, 9'h023, 9'h024, 9'h025, 9'h026, 9'h02E, 9'h030, 9'h036, 9'h037: return 1;
      9'h028, 9'h029, 9'h02A, 9'h02B, 9'h032, 9'h033, 9'h034, 9'h038: return 1;
      // FRAME_ERR, INJ_POISON, RXB_OVERRUN, RXB_LEN_ERR: the traffic never causes them
      default:
      return ((c >= 9'h050) && (c < 9'h058)) || ((c >= 9'h068) && (c < 9'h070)) ||
          ((c >= 9'h078) && (c < 9'h088));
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

  // lanes_quiet: no retrain and no lane fault in the capture, so ALIGN_LOST must be absent.
  function void check(logic [127:0] entries[$], c2c_evt_watch::evt_t events[$], string name,
                      string what, bit lanes_quiet);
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
      if (e[33] || timed(code)) continue;
      if (!compared(code) && !(lanes_quiet && (code == 9'h035))) begin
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

  function bit has(logic [8:0] q[$], logic [8:0] c);
    foreach (q[i]) if (q[i] == c) return 1;
    return 0;
  endfunction

  // The timed codes of one end's entries against the expected events exp (in time order).
  // rx_ok: the receiver model was valid for the whole capture; else the receive-class codes
  // are set aside and counted.
  function void check_timed(logic [127:0] entries[$], tev_t exp[$], bit rx_ok, string name,
                            string what);
    int lat_min[NUM_CLS];
    int lat_max[NUM_CLS];
    int unsigned n_cmp;
    int unsigned n_aside;
    logic [8:0] seen[$];
    string line;
    foreach (lat_min[k]) begin
      lat_min[k] = 1 << 30;
      lat_max[k] = -(1 << 30);
    end
    n_cmp   = 0;
    n_aside = 0;
    // Every code that appears in either list
    foreach (entries[i]) begin
      if (!entries[i][33] && timed(entries[i][44:36]) && !has(seen, entries[i][44:36]))
        seen.push_back(entries[i][44:36]);
    end
    foreach (exp[i]) if (!has(seen, exp[i].code)) seen.push_back(exp[i].code);
    foreach (seen[s]) begin
      logic [8:0] c;
      int unsigned k;
      int cls;
      int lo;
      int hi;
      tev_t want[$];
      c   = seen[s];
      cls = cls_of(c);
      window(cls, lo, hi);
      foreach (exp[i]) if (exp[i].code == c) want.push_back(exp[i]);
      if ((cls == 1) && !rx_ok) begin
        n_aside += count_code(entries, c);
        continue;
      end
      k = 0;
      foreach (entries[i]) begin
        logic [127:0] e;
        int lat;
        bit lane_code;
        logic [3:0] idx;
        e = entries[i];
        if (e[33] || (e[44:36] != c)) continue;
        if (k >= want.size()) begin
          $fatal(1, "%s: %s: entry %0d code 0x%03h ts %0d: the bench expects %0d of the code",
                 name, what, i, c, e[31:0], want.size());
        end
        lane_code = (c >= 9'h020) && (c < 9'h040);
        idx = ((c >= 9'h040) && (c < 9'h088)) ? 4'(c[2:0]) : 4'd0;
        if ((e[34] != lane_code) || (e[47:45] != 3'(want[k].count)) || (e[51:48] != idx)) begin
          $fatal(1, "%s: %s: entry %0d code 0x%03h: lane %b count %0d index %0d, %s %0d, %0d",
                 name, what, i, c, e[34], e[47:45], e[51:48], "the bench expects count and index",
                 want[k].count, idx);
        end
        lat = int'(longint'(e[31:0]) - want[k].core);
        if (lat < lat_min[cls]) lat_min[cls] = lat;
        if (lat > lat_max[cls]) lat_max[cls] = lat;
        if ((lat < lo) || (lat > hi)) begin
          $fatal(1, "%s: %s: entry %0d code 0x%03h ts %0d, %0d core cycles after the %s", name,
                 what, i, c, e[31:0], lat,
                 $sformatf("bench's observation %0d of the code (core cycle %0d): outside %0d..%0d",
                           k, want[k].core, lo, hi));
        end
        k++;
        n_cmp++;
      end
      if (k != want.size()) begin
        $fatal(1, "%s: %s: %0d entries of code 0x%03h, the bench expects %0d", name, what, k, c,
               want.size());
      end
    end
    line = "";
    for (int k = 0; k < NUM_CLS; k++) begin
      if (lat_min[k] <= lat_max[k]) line = {line, $sformatf(" %0d..%0d", lat_min[k], lat_max[k])};
      else line = {line, " none"};
    end
    $display("MEASURED %s %s timed_entries %0d set_aside_rx %0d %s%s", name, what, n_cmp, n_aside,
             "windows tx rx in out pack:", line);
  endfunction
endclass
