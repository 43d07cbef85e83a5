#!/usr/bin/env bash
# Summary of `make synth`: worst setup slack overall and per clock with the worst paths, cell,
# flop and macro counts. Reads the STA log of syn/sta.tcl and the flow's synthesis statistics;
# fails on a missing tool, report or section. Usage: syn/report.sh <sta log> <synth stat report>
set -euo pipefail
sta_log=${1:?sta log}
stat=${2:?synthesis statistics}
for t in awk grep; do command -v "$t" >/dev/null || { echo "report: $t missing"; exit 1; }; done
for f in "$sta_log" "$stat"; do [ -s "$f" ] || { echo "report: $f missing or empty"; exit 1; }; done
for s in summary clocks paths worst_path unconstrained end; do
  grep -q "^GYS_SECTION $s\$" "$sta_log" || { echo "report: section $s missing in $sta_log"; exit 1; }
done
grep -q 'Chip area' "$stat" || { echo "report: no area in $stat"; exit 1; }
val() { awk -v k="$1" '$1 == k {print $2; exit}' "$sta_log"; }
echo "make synth: SOCKET on ASAP7, slow corner (WC), before placement (ideal clocks, no placement parasitics)"
echo "  cells $(val GYS_CELLS) ($(val GYS_CELLS_BUFFERED) with fanout buffers)  flops $(val GYS_FLOPS)" \
  " RAM macros $(val GYS_MACROS)  $(grep -m1 'Chip area' "$stat" | sed 's/^ *//')"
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
