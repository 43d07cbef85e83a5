// gys_ram_pkg: the macro choice of the RAM technology wrappers (gys_ram_sp, gys_ram_1r1w).
//
// Function:   macro_pick gives the macro of least total area for a WIDTH x DEPTH array from a
//             wrapper's macro table (words, bits and area of each macro; rows at and above the
//             wrapper's count unused): each macro is tiled in width and depth, and on a tie of
//             area (within 0.1 %, the table's areas being rounded) the fewer macros win.
// Latency:    none (constant functions only).
// Handshakes: none.
package gys_ram_pkg;

  localparam int unsigned MAX_MACROS = 8;  // rows of a macro table

  // One value per macro: words, bits, or area in thousandths of a square micron. Unpacked,
  // filled in order from entry 0 (an index-keyed pattern on a packed array is read in opposite
  // orders by the tools).
  typedef int unsigned macro_tab_t[MAX_MACROS];

  function automatic int unsigned macro_pick(int unsigned num, macro_tab_t words, macro_tab_t bits,
                                             macro_tab_t area, int unsigned width,
                                             int unsigned depth);
    longint unsigned best_area;
    int unsigned     best_cnt;
    int unsigned     best;
    best_area = 0;
    best_cnt  = 0;  // none yet
    best      = num;  // none found
    for (int unsigned m = 0; m < num; m++) begin
      int unsigned     cnt;
      longint unsigned tot;
      cnt = ((width + bits[m] - 1) / bits[m]) * ((depth + words[m] - 1) / words[m]);
      tot = longint'(cnt) * longint'(area[m]);
      if ((best_cnt == 0) || (tot * 1000 < best_area * 999) ||
          ((tot * 1000 <= best_area * 1001) && (cnt < best_cnt))) begin
        best_area = tot;
        best_cnt  = cnt;
        best      = m;
      end
    end
    return best;
  endfunction

endpackage
