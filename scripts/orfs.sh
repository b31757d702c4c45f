#!/usr/bin/env bash
# ASAP7 synthesis and layout with ORFS
set -euo pipefail

mode=$1
design=$2
build=$3
work=$(mkdir -p "$4" && cd "$4" && pwd)
root=$(pwd)
flow_home=${FLOW_HOME:-/opt/orfs/flow}
file_list=rtl/kw_top.f
export TMPDIR=/tmp
cores=${NUM_CORES:-$(nproc)}
start=$(date +%s)
time_format="Elapsed time: %E[h:]min:sec. CPU time: user %U sys %S (%P). Peak memory: %MKB."

say() {
  echo "$mode: [$(($(date +%s) - start)) s] $*"
}

# Fingerprint of the sources of the unit, kept with its fan-out figures
rtl_hash=$(python3 scripts/fanout_table.py hash "$design") || {
  say "FAILED to fingerprint the sources of $design"
  exit 1
}

# Sources: the RTL for kw_top, the elaborated instance for a unit
if [[ $design == kw_top ]]; then
  sources=$(grep -v -e '^\s*+' -e '^\s*#' "$file_list" | sed "s|^|$root/|" | tr '\n' ' ')
else
  say "extracting $design from kw_top at $build"
  KW_UNIT=$design KW_BUILD=$build KW_OUTPUT="$work/$design.new.v" KW_FILE_LIST=$file_list \
    FLOW_HOME=$flow_home /usr/bin/time -o "$work/extract.time" -f "$time_format" \
    yosys -q -l "$work/extract.log" -c scripts/extract_unit.tcl || {
    tail -5 "$work/extract.log"
    say "FAILED in extraction"
    exit 1
  }

  # Keep the old netlist when nothing changed, so ORFS finds its synthesis up to date
  if cmp -s "$work/$design.new.v" "$work/$design.v"; then
    rm "$work/$design.new.v"
  else
    mv "$work/$design.new.v" "$work/$design.v"
  fi
  sources="$work/$design.v"
fi

# Synthesize hierarchically when the extracted unit kept blocks of its own
hierarchical=0
if [[ $design != kw_top ]]; then
  modules=$(grep -c '^module ' "$sources" || true)
  hierarchical=$((modules > 1 ? 1 : 0))
fi

# Run ORFS
orfs() {
  make --no-print-directory -C "$work" -f "$flow_home/Makefile" \
    DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" FLOW_HOME="$flow_home" NUM_CORES="$cores" \
    KW_ROOT="$root" KW_UNIT="$design" KW_BUILD="$build" KW_SOURCES="$sources" \
    KW_HIERARCHICAL="$hierarchical" "$@"
}
kept=""
if ((hierarchical)); then
  kept=", keeping $(grep '^module ' "$sources" | awk '{sub(/\(.*/, "", $2); print $2}' | grep -vx "$design" | tr '\n' ' ')"
fi
say "ORFS synthesis of $design at $build${kept% }, log in $work/orfs_synth.log"

# Stop at the netlist, since only layout reads the database that the synth target writes
netlist="$work/results/asap7/$design/base/1_2_yosys.v"
orfs "$netlist" >"$work/orfs_synth.log" 2>&1 || {
  tail -20 "$work/orfs_synth.log"
  say "FAILED in ORFS synthesis"
  exit 1
}
say "netlist $netlist"

# Flatten a hierarchical netlist for timing, so that endpoints keep their flattened names
flat="$work/${design}_flat.v"
rm -f "$flat" "$work/flatten.time"
if ((hierarchical)); then
  say "flattening the netlist for timing, log in $work/flatten.log"
  /usr/bin/time -o "$work/flatten.time" -f "$time_format" yosys -q -l "$work/flatten.log" \
    -p "read_verilog $netlist; hierarchy -top $design; setattr -mod -unset keep_hierarchy; flatten; write_verilog -noattr $flat" || {
    tail -5 "$work/flatten.log"
    say "FAILED in flattening"
    exit 1
  }
  netlist=$flat
fi

# Time it at the slow corner
rm -f "$work/fanout.txt"
KW_UNIT=$design KW_BUILD=$build KW_RTL_HASH=$rtl_hash KW_NETLIST=$netlist KW_ROOT=$root \
  FLOW_HOME=$flow_home KW_REPORT="$work/timing.rpt" KW_STAGES="$work/stages.txt" \
  KW_FANOUT="$work/fanout.txt" sta -no_init -no_splash -exit syn/sta.tcl >"$work/sta.log" 2>&1 ||
  sta_failed=1
grep -E "^synth:" "$work/sta.log" | sed "s/^synth:/$mode:/" || true
if [[ -n ${sta_failed:-} ]]; then
  grep -E "^Error" "$work/sta.log" | head -5 || true
  say "FAILED in OpenSTA, log in $work/sta.log"
  exit 1
fi
stat="$work/reports/asap7/$design/base/synth_stat.txt"
if [[ -f $stat ]]; then
  # The last count and area of the report cover the whole hierarchy
  cells=$(awk '$NF == "cells" {count = $1} END {print count}' "$stat")
  area=$(awk -F: '/Chip area/ {gsub(/ /, "", $2); area = $2} END {print area}' "$stat")
  say "$design: $cells cells, $area um2 of cells and macros"
fi
say "synthesized in $(($(date +%s) - start)) s, timing report in $work/timing.rpt"

# Lay out
if [[ $mode == pnr ]]; then
  layout_start=$(date +%s)

  # Start from the floorplan, because ORFS does not see a changed layout setting. A resumed run
  # keeps the stages that ORFS finished, which is only sound when no layout setting has changed.
  if [[ ${KW_PNR_RESUME:-0} == 1 ]]; then
    say "resuming the layout of $design after its last finished stage"
  else
    orfs clean_floorplan clean_place clean_cts clean_route clean_finish \
      >"$work/orfs_clean.log" 2>&1 || {
      say "FAILED to clear the last layout, log in $work/orfs_clean.log"
      exit 1
    }
    : >"$work/orfs_pnr.log"
  fi
  say "ORFS layout of $design with $cores threads, log in $work/orfs_pnr.log"
  orfs finish >>"$work/orfs_pnr.log" 2>&1 || {
    tail -20 "$work/orfs_pnr.log"
    say "FAILED in ORFS layout"
    exit 1
  }
  say "laid out in $(($(date +%s) - layout_start)) s"

  # Sum the stage times and take the largest peak memory of the stage logs
  logs="$work/logs/asap7/$design/base"
  grep -h "Peak memory" "$logs"/[2-6]_*.log | awk '
    {
      elapsed = $3
      sub(/\[.*/, "", elapsed)
      split(elapsed, parts, ":")
      seconds = 0
      for (i = 1; i in parts; i++) seconds = seconds * 60 + parts[i]
      total += seconds
      memory = $0
      sub(/.*Peak memory: /, "", memory)
      sub(/KB.*/, "", memory)
      if (memory + 0 > peak) peak = memory + 0
      stages++
    }
    END {
      if (stages == 0) exit 1
      printf "pnr: %d stage logs, %.0f s of layout, peak memory %.1f GB\n", stages, total,
        peak / 1048576
    }' || {
    say "FAILED, no stage times in $logs"
    exit 1
  }

  # Check the routed design at both corners
  say "sign-off checks, log in $work/report.log"
  KW_SUMMARY="$work/summary.txt" orfs run RUN_SCRIPT="$root/syn/pnr/report.tcl" \
    >"$work/report.log" 2>&1 || report_failed=1
  grep -E "^pnr:" "$work/report.log" || true
  if [[ -n ${report_failed:-} ]]; then
    grep -E "^\[ERROR|^Error" "$work/report.log" | head -5 || true
    say "FAILED sign-off, log in $work/report.log"
    exit 1
  fi
  say "passed, reports in $work/reports"
fi
