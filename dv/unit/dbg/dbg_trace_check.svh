// dbg_trace_check: checks drained trace entries against the model's event lists.
//
// Function: every entry must be a recorded event of a captured group: a core entry matches the
//           model's core cycle (its timestamp less a fixed offset, found once) by code, slot
//           count and VC credit context; a lane entry matches the lane cycle named by the tag
//           in its context, by code and full context. Entries are in (timestamp, code) order,
//           the marker first in its cycle. Contiguous mode: the core entries are exactly the
//           model's captured core events between the first and the last, the same for lane
//           entries (nothing missing, nothing doubled). Subsequence mode (dropped entries
//           allowed): order and membership only.
// Latency:  none.
// Handshakes: none.
class dbg_trace_check;

  dbg_model model;
  longint   ts_off;  // core cycle = timestamp - ts_off
  bit       ts_found;

  function new(dbg_model model);
    this.model = model;
    ts_found   = 0;
  endfunction

  function bit core_has(longint unsigned cyc, int unsigned code);
    if (!model.core_at.exists(cyc)) return 0;
    return model.core_q[model.core_at[cyc]].bits[code];
  endfunction

  // Finds the timestamp offset that places every core entry on a recorded event.
  function void find_offset(entry_t e[$]);
    if (ts_found) return;
    for (longint k = -64; k < 16; k++) begin
      bit ok;
      int n;
      ok = 1;
      n  = 0;
      foreach (e[i]) begin
        if (e_marker(e[i]) || e_lane(e[i])) continue;
        n++;
        if (!core_has(longint'(e_ts(e[i])) - k, e_code(e[i]))) begin
          ok = 0;
          break;
        end
      end
      if (ok && n != 0) begin
        ts_off   = k;
        ts_found = 1;
        return;
      end
    end
  endfunction

  // Returns the number of errors found.
  function int check(entry_t e[$], gmask_t mask, bit contiguous, string what);
    int errs;
    int unsigned first_core, last_core, first_lane, last_lane;
    longint unsigned c0, c1, l0, l1;
    int unsigned fc0, fc1, fl0, fl1;
    int unsigned core_seen[$];
    int unsigned lane_seen[$];
    errs = 0;
    find_offset(e);
    c0 = '1;
    l0 = '1;
    foreach (e[i]) begin
      int unsigned code;
      code = e_code(e[i]);
      if (i > 0) begin
        if ({e_ts(e[i]), 9'(code)} <= {e_ts(e[i-1]), 9'(e_code(e[i-1]))}) begin
          errs++;
          fail($sformatf(
               "%s: entry %0d (ts %0d code 0x%03x) not after entry %0d (ts %0d code 0x%03x)",
               what,
               i,
               e_ts(
                   e[i]
               ),
               code,
               i - 1,
               e_ts(
                   e[i-1]
               ),
               e_code(
                   e[i-1]
               )
               ));
        end
      end
      if (e_marker(e[i])) begin
        if (code != 0 || e_lane(e[i])) begin
          errs++;
          fail($sformatf("%s: marker entry %0d with code 0x%03x", what, i, code));
        end
        continue;
      end
      if (!traced(mask, code)) begin
        errs++;
        fail($sformatf("%s: entry %0d code 0x%03x of a masked or untraced group", what, i, code));
      end
      if (e_lane(e[i]) != is_lane(code)) begin
        errs++;
        fail($sformatf("%s: entry %0d code 0x%03x with the wrong domain bit", what, i, code));
      end
      if (e_lane(e[i])) begin
        bit [41:0] ctx;
        longint unsigned tag;
        ctx = e_lane_ctx(e[i]);
        tag = ctx[41:12];
        if (!model.lane_at.exists(
                tag
            ) || !model.lane_q[model.lane_at[tag]].bits[code] ||
                model.lane_q[model.lane_at[tag]].ctx != ctx || e_index(
                e[i]
            ) != ((code >= 'h100) ? (code % 16) : 0) || e_count(
                e[i]
            ) != 1) begin
          errs++;
          fail($sformatf(
               "%s: lane entry %0d code 0x%03x tag %0d not a recorded event", what, i, code, tag));
          continue;
        end
        if (l0 == '1) begin
          l0  = tag;
          fl0 = code;
        end
        l1  = tag;
        fl1 = code;
        lane_seen.push_back(i);
      end else begin
        longint unsigned cyc;
        dbg_model::core_rec_t r;
        cyc = longint'(e_ts(e[i])) - ts_off;
        if (!ts_found || !core_has(cyc, code)) begin
          errs++;
          fail($sformatf(
               "%s: core entry %0d code 0x%03x ts %0d not a recorded event",
               what,
               i,
               code,
               e_ts(
                   e[i]
               )
               ));
          continue;
        end
        r = model.core_q[model.core_at[cyc]];
        if (e_count(e[i]) != (is_slots(code) ? r.slots[code-'h048] : 1)) begin
          errs++;
          fail($sformatf("%s: entry %0d code 0x%03x count %0d", what, i, code, e_count(e[i])));
        end
        if (code >= 'h040 && (e_index(
                e[i]
            ) != code % 8 || e_credit(
                e[i]
            ) != r.credit[code%8])) begin
          errs++;
          fail($sformatf("%s: entry %0d code 0x%03x VC or credit context wrong", what, i, code));
        end
        if (c0 == '1) begin
          c0  = cyc;
          fc0 = code;
        end
        c1  = cyc;
        fc1 = code;
        core_seen.push_back(i);
      end
    end
    if (!contiguous || errs != 0) return errs;
    // Core: every captured event between the first and the last entry, once, in order.
    if (c0 != '1) begin
      int unsigned k;
      k = 0;
      for (
          int j = model.core_at[c0]; j < model.core_q.size() && model.core_q[j].cyc <= c1; j++
      ) begin
        for (int c = 1; c < NCODES; c++) begin
          if (!model.core_q[j].bits[c] || !traced(mask, c)) continue;
          if (model.core_q[j].cyc == c0 && c < fc0) continue;
          if (model.core_q[j].cyc == c1 && c > fc1) continue;
          if (k >= core_seen.size() || e_code(
                  e[core_seen[k]]
              ) != c || longint'(e_ts(
                  e[core_seen[k]]
              )) - ts_off != longint'(model.core_q[j].cyc)) begin
            errs++;
            fail($sformatf(
                 "%s: core event cycle %0d code 0x%03x missing from the trace",
                 what,
                 model.core_q[j].cyc,
                 c
                 ));
            if (k < core_seen.size())
              $display(
                  "  core entry %0d in its place: code 0x%03x cycle %0d",
                  core_seen[k],
                  e_code(
                      e[core_seen[k]]
                  ),
                  longint'(e_ts(
                      e[core_seen[k]]
                  )) - ts_off
              );
            return errs;
          end
          k++;
        end
      end
      if (k != core_seen.size()) begin
        errs++;
        fail($sformatf("%s: %0d core entries, %0d expected", what, core_seen.size(), k));
      end
    end
    if (l0 != '1) begin
      int unsigned k;
      k = 0;
      for (
          int j = model.lane_at[l0]; j < model.lane_q.size() && model.lane_q[j].cyc <= l1; j++
      ) begin
        for (int c = 1; c < NCODES; c++) begin
          if (!model.lane_q[j].bits[c] || !traced(mask, c)) continue;
          if (model.lane_q[j].cyc == l0 && c < fl0) continue;
          if (model.lane_q[j].cyc == l1 && c > fl1) continue;
          if (k >= lane_seen.size() || e_code(e[lane_seen[k]]) != c) begin
            errs++;
            fail($sformatf(
                 "%s: lane event cycle %0d code 0x%03x missing from the trace",
                 what,
                 model.lane_q[j].cyc,
                 c
                 ));
            return errs;
          end
          k++;
        end
      end
      if (k != lane_seen.size()) begin
        errs++;
        fail($sformatf("%s: %0d lane entries, %0d expected", what, lane_seen.size(), k));
      end
    end
    return errs;
  endfunction

endclass
