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
start=$(date +%s)
time_format="Elapsed time: %E[h:]min:sec. CPU time: user %U sys %S (%P). Peak memory: %MKB."

say() {
  echo "$mode: [$(($(date +%s) - start)) s] $*"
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
    DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" FLOW_HOME="$flow_home" NUM_CORES="$(nproc)" \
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
KW_UNIT=$design KW_NETLIST=$netlist KW_ROOT=$root FLOW_HOME=$flow_home KW_REPORT="$work/timing.rpt" \
  KW_STAGES="$work/stages.txt" sta -no_init -no_splash -exit syn/sta.tcl >"$work/sta.log" 2>&1 ||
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
  say "ORFS layout of $design, log in $work/orfs_pnr.log"
  orfs finish >"$work/orfs_pnr.log" 2>&1 || {
    tail -20 "$work/orfs_pnr.log"
    say "FAILED in ORFS layout"
    exit 1
  }
  report="$work/reports/asap7/$design/base/6_finish.rpt"
  grep -m4 -i -E 'design area|^tns|^wns|worst slack' "$report" | sed "s/^/$mode: /" || true
  say "laid out in $(($(date +%s) - start)) s, reports in $work/reports"
fi
