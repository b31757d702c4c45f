#!/usr/bin/env bash
# Gate-level check of kw_top
set -euo pipefail

build=$1
work=$(mkdir -p "$2" && cd "$2" && pwd)
jobs=${3:-2}
design=${4:-netlist}
tests=${GLS_TESTS:-smoke:1 random:1 ab_reset:1 ab_swap:1}
flow_home=${FLOW_HOME:-/opt/orfs/flow}
cell_dir=$flow_home/platforms/asap7/verilog/stdcell
lib_dir=$flow_home/platforms/asap7/lib/NLDM
macro_model=rtl/kw_fakeregfile_128x64_model.sv
tb_list=dv/tb/tb.f
export TMPDIR=/tmp
start=$(date +%s)

say() {
  echo "gls: [$(($(date +%s) - start)) s] $*"
}

fail() {
  say "FAILED, $*"
  exit 1
}

# Print the elapsed time and peak memory that /usr/bin/time wrote
usage() {
  awk 'NF == 2 {printf "%d s, peak memory %.1f GB", $1, $2 / 1048576; found = 1} END {exit !found}' "$1"
}

[[ $design == netlist || $design == rtl ]] || fail "design must be netlist or rtl, not $design"

# Check the tools and files
tools=(verilator yosys iverilog vvp python3 timeout)
[[ $design == netlist ]] && tools+=(sta)
for tool in "${tools[@]}"; do
  command -v "$tool" >/dev/null || fail "$tool is not on PATH"
done
[[ -x /usr/bin/time ]] || fail "/usr/bin/time is missing"
for file in "$macro_model" "$tb_list" dv/gen/kw_gen.py dv/gls/kw_top.sv dv/gls/tb_gls_reset.sv rtl/kw_top.f; do
  [[ -f $file ]] || fail "$file is missing"
done

# Check the cell models and synthesize the netlist
if [[ $design == netlist ]]; then
  shopt -s nullglob
  cell_models=("$cell_dir"/*RVT*.v)
  libs=()
  for group in AO INVBUF OA SEQ SIMPLE; do
    libs+=("$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*)
  done
  shopt -u nullglob
  ((${#cell_models[@]} == 5)) || fail "expected the 5 RVT cell models in $cell_dir, found ${#cell_models[@]}"
  ((${#libs[@]} == 5)) || fail "expected the 5 RVT slow-corner Liberty files in $lib_dir, found ${#libs[@]}"
  for file in "$cell_dir/empty.v" "$lib_dir/fakeregfile_128x64.lib"; do
    [[ -f $file ]] || fail "$file is missing"
  done

  # Synthesize the whole block
  say "synthesizing kw_top at $build"
  scripts/orfs.sh synth kw_top "$build" "$work/syn" || fail "synthesis of kw_top at $build"
  netlist=$work/syn/results/asap7/kw_top/base/1_2_yosys.v
  stat=$work/syn/reports/asap7/kw_top/base/synth_stat.txt
  [[ -f $netlist ]] || fail "no netlist at $netlist"
  cells=$(awk '$NF == "cells" {print $1; exit}' "$stat" 2>/dev/null || true)
  [[ -n $cells ]] || fail "no cell count in $stat"
  tiles=$(grep -c '^\s*fakeregfile_128x64 ' "$netlist" || true)
  flops=$(grep -cE '^\s*(ASYNC_DFF|DFF|SDF)[A-Za-z0-9_]* ' "$netlist" || true)
  ((flops > 0)) || fail "no flip-flop found in $netlist"
  ((tiles > 0)) || fail "no RAM tile in $netlist"
  say "netlist of $cells cells, $flops flip-flops, $tiles RAM tiles"

  # Sum the synthesis steps from the ORFS logs, which keep their figures when make finds the
  # netlist up to date
  synth_logs=$work/syn/logs/asap7/kw_top/base
  synth_usage=$(grep -h "Peak memory" "$synth_logs"/1_*.log 2>/dev/null | awk '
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
      steps++
    }
    END {
      if (steps == 0) exit 1
      printf "%d steps, %.0f s, peak memory %.1f GB", steps, total, peak / 1048576
    }') || fail "no synthesis time in $synth_logs"
  say "synthesis took $synth_usage"
  reset_sources=("$macro_model" "$netlist" "${cell_models[@]}" "$cell_dir/empty.v")
else
  # Elaborate the RTL into one flat Verilog module for Icarus, which cannot read kw_pkg
  netlist=$work/kw_top_rtl.v
  say "reset: writing the RTL of kw_top at $build as flat Verilog with Yosys, log in $work/rtl_flat.log"
  {
    echo "read_slang -f rtl/kw_top.f $macro_model --top kw_top -D KW_BUILD=$build -D KW_RAM_MACRO --ignore-assertions --unroll-limit 100000"
    echo "hierarchy -check -top kw_top"
    echo "proc"
    echo "flatten"
    echo "opt_clean -purge"
    echo "check -assert"
    echo "write_verilog -noattr $netlist.new"
  } >"$work/rtl_flat.ys"
  /usr/bin/time -o "$work/rtl_flat.time" -f "%e %M" timeout 1800 yosys -q -l "$work/rtl_flat.log" \
    -s "$work/rtl_flat.ys" >/dev/null || fail "reset: Yosys elaboration of the RTL, see $work/rtl_flat.log"

  # Keep the old file when nothing changed, so that the Icarus build stays up to date
  if cmp -s "$netlist.new" "$netlist"; then
    rm "$netlist.new"
  else
    mv "$netlist.new" "$netlist"
  fi
  say "reset: flat RTL written in $(usage "$work/rtl_flat.time")"
  reset_sources=("$netlist")
fi

# Check the reset of the netlist, with the cell models, or of the flat RTL from unknown state in
# Icarus
reset_check() {
  local mode log plusarg summary source status stale=0 result=0

  # Keep the Icarus build when it is newer than its sources and the testbench
  for source in "${reset_sources[@]}" dv/gls/tb_gls_reset.sv; do
    [[ $work/reset.vvp -nt $source ]] || stale=1
  done
  if ((stale)); then
    say "reset: building the check with Icarus, log in $work/reset.build.log"
    rm -f "$work/reset.vvp"
    /usr/bin/time -o "$work/reset.build.time" -f "%e %M" timeout 1800 iverilog -g2012 \
      -D KW_RAM_MACRO -s tb_gls_reset -o "$work/reset.vvp" dv/gls/tb_gls_reset.sv "${reset_sources[@]}" \
      >"$work/reset.build.log" 2>&1 || {
      head -20 "$work/reset.build.log"
      fail "reset: Icarus build, see $work/reset.build.log"
    }
    say "reset: built in $(usage "$work/reset.build.time")"
  else
    say "reset: Icarus build up to date, built in $(usage "$work/reset.build.time")"
  fi
  if grep -E 'expects [0-9]+ bits|[Pp]adding|[Pp]ort .* not found|[Uu]nknown module' \
    "$work/reset.build.log"; then
    fail "reset: the Icarus testbench does not match the netlist's ports"
  fi

  # Run it with the data inputs at zero, then unknown
  for mode in zero unknown; do
    log=$work/reset_$mode.log
    plusarg=$([[ $mode == unknown ]] && echo +X_DATA || true)
    status=0
    # shellcheck disable=SC2086
    /usr/bin/time -o "$work/reset_$mode.time" -f "%e %M" timeout 3600 \
      vvp -n "$work/reset.vvp" $plusarg >"$log" 2>&1 || status=$?
    grep -E '^gls: ' "$log" | head -24 | sed 's/^gls: /gls:   reset: /' || true
    if ((status == 0)) && grep -q '^GLS RESET PASSED' "$log"; then
      summary=$(grep '^GLS RESET PASSED' "$log" | sed 's/^GLS RESET PASSED, //')
      say "reset: data inputs $mode passed in $(usage "$work/reset_$mode.time"), $summary"
    else
      grep -E '^GLS RESET FAILED' "$log" || tail -5 "$log"
      say "reset: data inputs $mode FAILED with exit status $status, log in $log"
      result=1
    fi
  done
  return $result
}

# Stop a process and everything under it
stop_tree() {
  local child
  for child in $(pgrep -P "$1" || true); do
    stop_tree "$child"
  done
  kill "$1" 2>/dev/null || true
}

reset_pid=""
trap '[[ -n ${reset_pid:-} ]] && stop_tree "$reset_pid"' EXIT
failed=()

# Run the reset check alongside the flattening and the Verilator build to shorten the run. Note
# that at KW_CFG_SMALL the Icarus build of the netlist peaks at about 6 GB and the flattening at
# about 7 GB.
reset_check &
reset_pid=$!

if [[ $design == netlist ]]; then
  # Map the cells to their Liberty functions for Verilator, which cannot read the cell models
  say "flattening the netlist into Liberty functions, log in $work/flatten.log"
  {
    for lib in "${libs[@]}"; do
      echo "read_liberty -ignore_miss_func $lib"
    done
    echo "read_liberty -lib $lib_dir/fakeregfile_128x64.lib"
    echo "read_verilog $netlist"
    echo "hierarchy -check -top kw_top"
    echo "flatten"
    echo "opt_clean -purge"
    echo "check -assert"
    echo "rename kw_top kw_top_gate"
    echo "write_verilog -noattr $work/kw_top_gate.v.new"
  } >"$work/flatten.ys.new"

  # Keep the flat netlist when the script and the netlist have not changed
  if cmp -s "$work/flatten.ys.new" "$work/flatten.ys" && [[ $work/kw_top_gate.v -nt $netlist ]]; then
    rm "$work/flatten.ys.new"
    say "flat netlist up to date"
  else
    mv "$work/flatten.ys.new" "$work/flatten.ys"
    rm -f "$work/kw_top_gate.v"
    /usr/bin/time -o "$work/flatten.time" -f "%e %M" timeout 1800 yosys -q -l "$work/flatten.log" \
      -s "$work/flatten.ys" >/dev/null || fail "flattening, see $work/flatten.log"
    mv "$work/kw_top_gate.v.new" "$work/kw_top_gate.v"
    say "flattened in $(usage "$work/flatten.time")"
  fi

  sources=(rtl/kw_pkg.sv "$macro_model" dv/gls/kw_top.sv "$work/kw_top_gate.v")
  subject="the netlist of $cells cells at $build"
else
  # Rename the RTL of kw_top to the module name of the flat netlist, so that it sits behind the same
  # wrapper. The RAM wrapper maps to the macro model as in the netlist, and the RTL keeps its own
  # assertions, which the netlist lacks.
  sed 's/^module kw_top$/module kw_top_gate/' rtl/kw_top.sv >"$work/kw_top_gate.v"
  grep -q '^module kw_top_gate$' "$work/kw_top_gate.v" || fail "no module kw_top found in rtl/kw_top.sv"
  mapfile -t rtl_sources < <(grep -v -e '^\s*+' -e '^\s*#' -e '^\s*$' -e 'rtl/kw_pkg.sv' -e 'rtl/kw_top.sv' rtl/kw_top.f)
  ((${#rtl_sources[@]} > 0)) || fail "no RTL source in rtl/kw_top.f"
  sources=(rtl/kw_pkg.sv "$macro_model" dv/gls/kw_top.sv "${rtl_sources[@]}" "$work/kw_top_gate.v")
  subject="the RTL at $build"
fi

# Build the testbench around the netlist or the RTL. The property modules are left out in both,
# because they bind to nets inside the RTL that the netlist does not keep.
grep -v -e 'dv/formal/kw_props.sv' -e 'dv/formal/kw_props_arbiter.sv' "$tb_list" >"$work/tb_gate.f"
say "building tb_top around $subject with Verilator, log in $work/sim/build.log"
mkdir -p "$work/sim"
/usr/bin/time -o "$work/sim/build.time" -f "%e %M" timeout 7200 verilator --binary --timing --assert \
  -Wno-fatal -Wno-lint -Wno-style -j "$jobs" --x-assign unique --x-initial unique --output-split 20000 --output-groups 0 \
  -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O1 \
  +define+KW_BUILD="$build" +define+KW_RAM_MACRO +define+KW_NETLIST +incdir+rtl --top-module tb_top \
  -Mdir "$work/sim" -o Vtb_top "${sources[@]}" -f "$work/tb_gate.f" >"$work/sim/build.log" 2>&1 || {
  grep -E '^%Error|error:' "$work/sim/build.log" | head -20 || true
  fail "Verilator build, see $work/sim/build.log"
}
say "built in $(usage "$work/sim/build.time")"

# Run the top-level tests
for entry in $tests; do
  name=${entry%%:*}
  seed=${entry#*:}
  out=$work/tests/${name}_$seed
  mkdir -p "$out"
  plusargs=$(awk -v name="$name" -v seed="$seed" \
    '$1 == name && $2 == seed {for (i = 4; i <= NF && $i !~ /^#/; i++) printf "%s ", $i}' dv/tests/tests.txt)
  say "running $name seed $seed $plusargs, log in $out/sim.log"
  # shellcheck disable=SC2086
  python3 dv/gen/kw_gen.py --test "$name" --seed "$seed" --out "$out" $plusargs >"$out/gen.log" 2>&1 || {
    tail -3 "$out/gen.log"
    failed+=("$name:$seed")
    continue
  }
  test_start=$(date +%s)
  status=0
  # shellcheck disable=SC2086
  timeout 14400 "$work/sim/Vtb_top" "+TEST=$name" "+SEED=$seed" "+FEED=$out/feed.txt" \
    "+FRAMES=$out/frames.txt" +verilator+rand+reset+2 "+verilator+seed+$seed" $plusargs \
    >"$out/sim.log" 2>&1 || status=$?
  grep -E '^\[tb\] .*(latency L|records checked|: line [AB]: |: delayed frames)' "$out/sim.log" | sed 's/^/gls:   /' || true

  # Require both the exit status and the pass line, because a crash or time-out can follow the line
  if ((status == 0)) && grep -qE "^\s*TEST PASSED $name\s*$" "$out/sim.log"; then
    say "$name seed $seed passed in $(($(date +%s) - test_start)) s"
  else
    grep -E 'TEST FAILED|%Error|%Fatal|Assertion' "$out/sim.log" | head -5 || true
    say "$name seed $seed FAILED with exit status $status"
    failed+=("$name:$seed")
  fi
done

# Collect the reset check
say "waiting for the reset check"
wait "$reset_pid" || failed+=("reset")
reset_pid=""

if ((${#failed[@]})); then
  fail "${failed[*]} on $subject"
fi
say "passed on $subject"
