#!/usr/bin/env bash
# Lint of every build
set -euo pipefail

file_list=${FILE_LIST:-rtl/kw_top.f}
waivers=${WAIVERS:-rtl/kw_lint.vlt}
macro_model=${MACRO_MODEL:-rtl/kw_fakeregfile_128x64_model.sv}
out=${1:-build/lint}
mkdir -p "$out"

# Check the file list against rtl/
missing=0
for file in $(grep -v -e '^\s*+' -e '^\s*#' -e '^\s*//' "$file_list"); do
  if [[ ! -f $file ]]; then
    echo "lint: $file is listed in $file_list but does not exist"
    missing=1
  fi
done
for file in rtl/*.sv; do
  if [[ $file != "$macro_model" ]] && ! grep -qx "$file" "$file_list"; then
    echo "lint: $file is not listed in $file_list"
    missing=1
  fi
done
if ((missing)); then
  echo "lint: FAILED, fix $file_list first"
  exit 1
fi
echo "lint: $file_list lists $(grep -c '\.sv$' "$file_list") files, all present"

# Start Verilator and slang on every build
declare -A defines=(
  [shipped]=""
  [layout]="+define+KW_BUILD=KW_CFG_PNR +define+KW_RAM_MACRO $macro_model"
  [reduced]="+define+KW_BUILD=KW_CFG_PNR_REDUCED +define+KW_RAM_MACRO $macro_model"
  [state]="+define+KW_BUILD=KW_CFG_PNR_STATE +define+KW_RAM_MACRO $macro_model"
  [arbiter]="+define+KW_BUILD=KW_CFG_PNR_ARBITER +define+KW_RAM_MACRO $macro_model"
  [proof]="+define+KW_BUILD=KW_CFG_FORMAL"
)
builds=(shipped layout reduced state arbiter proof)
pids=()
for build in "${builds[@]}"; do
  # shellcheck disable=SC2086
  verilator --lint-only -Wall --top-module kw_top "$waivers" -f "$file_list" ${defines[$build]} \
    >"$out/$build.verilator.log" 2>&1 &
  pids+=("$!:$build verilator")
  # shellcheck disable=SC2086
  slang --top kw_top --error-limit=0 -Werror -f "$file_list" \
    $(echo "${defines[$build]}" | sed 's/+define+/-D /g') \
    >"$out/$build.slang.log" 2>&1 &
  pids+=("$!:$build slang")
done
echo "lint: running Verilator -Wall and slang on the shipped, layout, reduced layout, kw_state layout, kw_arbiter layout and proof builds"

# Collect the results
failed=0
for entry in "${pids[@]}"; do
  pid=${entry%%:*}
  name=${entry#*:}
  log="$out/${name// /.}.log"
  if wait "$pid"; then
    echo "lint: $name clean"
  else
    echo "lint: $name FAILED ($(grep -c -i -E '^%(Warning|Error)|(warning|error):' "$log" || true) messages, $log)"
    grep -E '^%(Warning|Error)|(warning|error):' "$log" | head -20 | sed 's/^/    /'
    failed=1
  fi
done

if ((failed)); then
  echo "lint: FAILED"
  exit 1
fi
echo "lint: PASSED"
