#!/usr/bin/env bash
# Summary of make pnr: per unit cells, macros, area, utilisation, setup and hold WNS and TNS at
# the slow (WC) and fast (BC) corners after detailed route (syn/pnr_sta.tcl), router DRC
# violations (the last count of the flow's detailed route log) and unrouted nets. Fails on a
# missing log, section or figure, an unparsed line, or a unit that does not pass: every net
# routed, no DRC violation, no negative setup or hold slack at either corner.
# Usage: syn/pnr_report.sh <flow work folder> <unit>...
set -euo pipefail
work=${1:?flow work folder}
shift
[ $# -gt 0 ] || { echo "pnr report: no unit"; exit 1; }
for t in awk grep sed; do
  command -v "$t" >/dev/null || { echo "pnr report: $t missing"; exit 1; }
done
rc=0
printf '%-14s %7s %3s %9s %5s | %-23s | %-23s | %-23s | %-23s | %4s %4s %s\n' unit cells mac \
  'area um2' 'util%' 'WC setup WNS/TNS ps' 'WC hold WNS/TNS ps' 'BC setup WNS/TNS ps' \
  'BC hold WNS/TNS ps' DRC open result
for unit in "$@"; do
  logdir=$work/logs/asap7/gys_c2c/$unit
  sta=$logdir/gys_sta.log
  route=$logdir/5_2_route.log
  bad=""
  for f in "$sta" "$route"; do
    [ -s "$f" ] || bad="$bad missing $f;"
  done
  if [ -n "$bad" ]; then
    echo "$unit: FAILED:$bad"
    rc=1
    continue
  fi
  for s in counts timing latency paths worst unconstrained end; do
    grep -q "^GYS_PNR_SECTION $s\$" "$sta" || bad="$bad section $s missing;"
  done
  # Every GYS_PNR line must be one of the known forms.
  unparsed=$(awk '$1 == "GYS_PNR" && !(($2 ~ /^(cells|macros|nets|unrouted)$/ &&
      $3 ~ /^[0-9]+$/ && NF == 3) || ($2 ~ /^(area|core_area|util)$/ && $3 ~ /^[0-9.]+$/ &&
      NF == 3) || ($2 == "timing" && $3 ~ /^(WC|BC)$/ && $4 ~ /^(setup|hold)$/ &&
      $5 ~ /^-?[0-9.]+$/ && $6 ~ /^-?[0-9.]+$/ && NF == 6))' "$sta")
  [ -z "$unparsed" ] || bad="$bad unparsed: $unparsed;"
  val() { awk -v k="$1" '$1 == "GYS_PNR" && $2 == k {print $3; exit}' "$sta"; }
  tim() { awk -v c="$1" -v k="$2" '$1 == "GYS_PNR" && $2 == "timing" && $3 == c && $4 == k {
      print $5 "/" $6; exit}' "$sta"; }
  cells=$(val cells)
  macros=$(val macros)
  area=$(val area)
  util=$(val util)
  open=$(val unrouted)
  drc=$(sed -n 's/.*Number of violations = \([0-9]*\).*/\1/p' "$route" | tail -n 1)
  figs=""
  for c in WC BC; do
    for k in setup hold; do
      t=$(tim $c $k)
      [ -n "$t" ] || bad="$bad no $c $k timing;"
      figs="$figs$(printf '| %-23s ' "$t")"
      case "${t%%/*}" in
        -*) bad="$bad negative $c $k slack;" ;;
      esac
      case "${t#*/}" in
        -*) bad="$bad negative $c $k TNS;" ;;
      esac
    done
  done
  for v in cells macros area util open drc; do
    [ -n "${!v}" ] || bad="$bad no $v;"
  done
  [ "${drc:-1}" = 0 ] || bad="$bad DRC violations;"
  [ "${open:-1}" = 0 ] || bad="$bad unrouted nets;"
  res=pass
  [ -z "$bad" ] || { res="FAILED:$bad"; rc=1; }
  printf '%-14s %7s %3s %9s %5s %s| %4s %4s %s\n' "$unit" "$cells" "$macros" "$area" "$util" \
    "$figs" "$drc" "$open" "$res"
done
echo "make pnr: $([ $rc -eq 0 ] && echo passed || echo FAILED) (ASAP7, TESTCHIP units, after" \
  "detailed route, extracted parasitics, propagated clocks)"
exit $rc
