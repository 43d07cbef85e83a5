#!/usr/bin/env bash
# Summary of `make synth`: worst setup slack overall and per clock with the worst paths, cell,
# flop and macro counts, and a table per unit. Reads the STA log of syn/sta.tcl, the flow's
# synthesis statistics and netlist, and the statistics of syn/hier_stat.tcl (the second Yosys
# pass that keeps the units' hierarchy); fails on a missing tool, report or section.
# Usage: syn/report.sh <sta log> <synth stat report> <netlist> <hier_stat.txt> [<config>]
set -euo pipefail
sta_log=${1:?sta log}
stat=${2:?synthesis statistics}
netlist=${3:?netlist}
hier=${4:?hierarchical statistics}
config=${5:-SOCKET}
for t in awk grep sort; do
  command -v "$t" >/dev/null || { echo "report: $t missing"; exit 1; }
done
for f in "$sta_log" "$stat" "$netlist" "$hier"; do
  [ -s "$f" ] || { echo "report: $f missing or empty"; exit 1; }
done
grep -q '^=== design hierarchy ===' "$hier" || { echo "report: no hierarchy in $hier"; exit 1; }
for s in summary clocks paths worst_path unconstrained end; do
  grep -q "^GYS_SECTION $s\$" "$sta_log" ||
    { echo "report: section $s missing in $sta_log"; exit 1; }
done
grep -q 'Chip area' "$stat" || { echo "report: no area in $stat"; exit 1; }
val() { awk -v k="$1" '$1 == k {print $2; exit}' "$sta_log"; }
echo "make synth: $config on ASAP7, slow corner (WC), before placement" \
  "(ideal clocks, no placement parasitics)"
area=$(grep -m1 'Chip area' "$stat" | sed 's/^ *//')
echo "  cells $(val GYS_CELLS) ($(val GYS_CELLS_BUFFERED) with fanout buffers)" \
  " flops $(val GYS_FLOPS)  RAM macros $(val GYS_MACROS)  $area"
echo "  worst setup slack $(val GYS_WORST_SETUP) ps, total negative slack $(val GYS_TNS) ps" \
  "($(val GYS_WORST_SETUP_UNBUFFERED) ps before fanout buffering)"
echo "  per clock (worst slack ps, worst path):"
awk '$1 == "GYS_CLOCK" {printf "    %-10s %8s  %s %s %s\n", $2, $3, $4, $5, $6}' "$sta_log"
echo "  worst endpoints per clock:"
awk '/^GYS_PATHS/ {c = $2; n = 0; next}
     /^GYS_SECTION/ {c = ""}
     c != "" && ($NF == "(MET)" || $NF == "(VIOLATED)") && n < 5 {
       printf "    %-10s %8s  %s\n", c, $(NF - 1), $1; n++}' \
  "$sta_log"
[ -n "$(val GYS_WORST_SETUP)" ] || { echo "report: no worst slack"; exit 1; }

# Per unit. Cells and flops of the hierarchical pass: Yosys generic gates, one per gate or flop
# bit, before abc (not ASAP7 cells); a unit's instances (module "<unit>$<instance path>") are
# summed, everything outside the units is the top level. Flops of the flow's netlist: its flop
# instances by name, each under the unit instance whose path begins its name (the netlist's
# flops keep their register names; those with none count at the top level).
echo "  per unit: hierarchical pass (syn/hier_stat.tcl; generic gates before abc) and the flops"
echo "  of the flow's netlist by instance name:"
awk -v netlist="$netlist" '
  FNR == NR {
    if ($1 == "===" && $2 != "design") { mod = $2; next }
    if ($1 == "===") { mod = ""; next }
    if (mod != "" && $2 == "cells") cells[mod] = $1
    if (mod != "" && $2 ~ /^\$_(S|AL)?DFF/) flops[mod] += $1
    next
  }
  END {
    top = "(top level)"
    # The module of a unit is "<unit>$gys_c2c.<instance path>"; a kept module inside another unit
    # (the gys_async_fifo of gys_dbg) counts with that unit.
    for (m in cells) {
      if (m == "gys_c2c") continue
      path = m; sub(/^[^$]*\$gys_c2c\./, "", path); mpath[m] = path
      u = m; sub(/\$.*/, "", u); inst[path] = u
    }
    for (m in cells) {
      u = top
      if (m != "gys_c2c") {
        u = inst[mpath[m]]; best = ""
        for (p in inst) {
          if (index(mpath[m], p ".") == 1 && length(p) > length(best)) { best = p; u = inst[p] }
        }
        if (best == "") n[u]++
      }
      c[u] += cells[m]; f[u] += flops[m]; tc += cells[m]; tf += flops[m]
    }
    while ((getline line < netlist) > 0) {
      if (line !~ /^ *(DFF|SDF|ASYNC_DFF)[A-Za-z0-9_]* [^ ]+ +\($/) continue
      split(line, w, " "); name = w[2]; sub(/^\\/, "", name)
      u = top; best = ""
      for (p in inst) {
        if (index(name, p ".") == 1 && (best == "" || length(p) < length(best))) {
          best = p; u = inst[p]
        }
      }
      nf[u]++; tnf++
    }
    printf "    %-16s %9s %12s %12s %14s\n", "unit", "instances", "cells", "flops", "netlist flops"
    for (u in c) {
      if (u != top) printf "    %-16s %9d %12d %12d %14d\n", u, n[u], c[u], f[u], nf[u] | "sort"
    }
    close("sort")
    printf "    %-16s %9s %12d %12d %14d\n", top, "-", c[top], f[top], nf[top]
    printf "    %-16s %9s %12d %12d %14d\n", "total", "-", tc, tf, tnf
    if (tf == 0 || tnf == 0) { print "report: no flops in the per-unit table"; exit 1 }
  }
' "$hier"
