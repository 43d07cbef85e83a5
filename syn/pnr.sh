#!/usr/bin/env bash
# make pnr: layout of TESTCHIP on ASAP7 with the OpenROAD flow, unit by unit (syn/pnr.mk,
# syn/pnr_unit.sdc), at most two layouts at a time; then the timing of each routed unit at the
# slow and fast corners (syn/pnr_sta.tcl) and the summary (syn/pnr_report.sh). PNR_UNITS picks
# units (default: all), PNR_JOBS the layouts at a time (1 or 2, default 2), PNR_CORES the flow's
# NUM_CORES per layout (default 2); PNR_STEP=report only reads the results of earlier runs.
# Results: build/pnr/{results,reports,logs}/asap7/gys_c2c/<unit>, flow logs build/pnr/logs_gys.
# The body is one block, read whole before it runs, so that editing this file does not
# disturb a run in progress.
{
  set -euo pipefail
  root=$(cd "$(dirname "$0")/.." && pwd)
  units=${PNR_UNITS:-gys_tx_qos gys_flit_pack gys_replay gys_fec gys_credit gys_rx_check gys_rx_buf
    gys_mlane gys_pcs gys_train gys_sb gys_dbg gys_regs}
  work=$root/build/pnr
  logs=$work/logs_gys
  jobs=${PNR_JOBS:-2}
  cores=${PNR_CORES:-2}
  [ "$jobs" -ge 1 ] && [ "$jobs" -le 2 ] || { echo "pnr: PNR_JOBS is 1 or 2"; exit 1; }
  [ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] ||
    { echo "pnr: FLOW_HOME does not point to the OpenROAD flow scripts"; exit 1; }
  for t in yosys openroad klayout make xargs; do
    command -v "$t" >/dev/null || { echo "pnr: $t missing"; exit 1; }
  done
  mkdir -p "$logs"
  flow() {
    local unit=$1
    shift
    TMPDIR=/tmp make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/pnr.mk" GYS_UNIT="$unit" \
      WORK_HOME="$work" FLOW_VARIANT="$unit" NUM_CORES="$cores" "$@"
  }
  # One unit: the flow to its final step, then the timing at both corners.
  layout() {
    local unit=$1
    echo "pnr: $unit started $(date -u +%H:%M)"
    if flow "$unit" finish >"$logs/$unit.log" 2>&1 &&
      flow "$unit" run RUN_SCRIPT="$root/syn/pnr_sta.tcl" RUN_LOG_NAME_STEM=gys_sta \
        >"$logs/${unit}_sta.log" 2>&1; then
      echo "pnr: $unit done $(date -u +%H:%M)"
    else
      echo "pnr: $unit FAILED (log $logs/$unit.log)"
      return 1
    fi
  }
  export -f flow layout
  export root work logs cores
  rc=0
  if [ "${PNR_STEP:-all}" != report ]; then
    printf '%s\n' $units | xargs -P "$jobs" -I{} bash -c 'layout {}' || rc=1
  fi
  "$root/syn/pnr_report.sh" "$work" $units || rc=1
  exit $rc
}
