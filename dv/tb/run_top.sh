#!/usr/bin/env bash
# =============================================================================
# run_top.sh : build the full-size testbench once and run its tests
# =============================================================================
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
build=${TB_BUILD:-$root/build/tb}
rtl_list=${TB_RTL:-rtl/eru.f}
read -r -a defines <<<"${TB_DEFINES:-}"
seed=${TB_SEED:-1}
jobs=${TB_JOBS:-$(nproc)}
binary=$build/obj/tb_top

# Rebuilds after a testbench change reuse the unchanged objects.
if [ -z "${OBJCACHE+set}" ] && command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
  export CCACHE_SLOPPINESS=${CCACHE_SLOPPINESS:-pch_defines,time_macros,include_file_mtime,include_file_ctime}
fi

usage() {
  cat <<USAGE
usage: $0 build
       $0 regs|ops|reset [seed]
       $0 replay DIR [seed]
       $0 all [seed]
USAGE
  exit 2
}

# -----------------------------------------------------------------------------
# Build
# -----------------------------------------------------------------------------

# The tests run for seconds, so the C++ is compiled at -O1, which takes a
# quarter less time than -O2 and runs as fast. Loops of more than eight
# passes stay rolled, which saves a further tenth of the build at the same
# run time. TB_COVERAGE=1 adds line and branch coverage to this same model,
# so that one full-size build serves the tests and the coverage report.
build() {
  mkdir -p "$build"
  local start end coverage=()
  [ "${TB_COVERAGE:-0}" = 1 ] && coverage=(--coverage-line --coverage-user)
  start=$(date +%s.%N)
  (cd "$root" && verilator --binary --timing --assert \
    --x-assign unique --x-initial unique --timescale 1ps/1ps \
    -j "$jobs" --output-split 20000 --output-split-cfuncs 2000 --output-groups 0 \
    --unroll-count 8 -Wno-fatal --top-module tb_top "${coverage[@]}" "${defines[@]}" \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" \
    -f "$rtl_list" -f dv/tb/tb.f \
    --Mdir "$build/obj" -o tb_top) >"$build/build.log" 2>&1 || {
    tail -n 40 "$build/build.log"
    echo "FAIL build, see $build/build.log"
    return 1
  }
  end=$(date +%s.%N)
  awk -v s="$start" -v e="$end" 'BEGIN { printf "build seconds=%.0f\n", e - s }' | tee "$build/build_time.txt"
}

# -----------------------------------------------------------------------------
# Run one test
# -----------------------------------------------------------------------------

# run NAME SEED [PLUSARGS...]; the log goes to build/tb/logs/NAME.log
run() {
  local name=$1 run_seed=$2
  shift 2
  local log=$build/logs/$name.log start end status=0
  [ -x "$binary" ] || { echo "FAIL $name: no testbench binary, run '$0 build'"; return 1; }
  mkdir -p "$build/logs"
  start=$(date +%s.%N)
  "$binary" "$@" +seed="$run_seed" +verilator+seed+"$run_seed" +verilator+rand+reset+2 \
    >"$log" 2>&1 || status=$?
  end=$(date +%s.%N)
  local pass cycles seconds
  pass=$(grep -m1 '^PASS ' "$log" || true)
  cycles=$(grep -m1 -oE '^(PASS|.*FAIL) .* cycles=[0-9]+' "$log" | sed 's/.*cycles=//' || true)
  if [ -n "$cycles" ]; then
    awk -v n="$name" -v c="$cycles" -v s="$start" -v e="$end" \
      'BEGIN { printf "rate %s cycles=%d seconds=%.1f cycles_per_second=%.0f\n", n, c, e - s, c / (e - s) }'
  fi
  if [ "$status" -ne 0 ] || [ -z "$pass" ]; then
    grep -m 12 -E 'ERROR|FAIL|Assertion|fatal|%Error' "$log" || tail -n 12 "$log"
    echo "FAIL $name (exit $status), see $log"
    return 1
  fi
  echo "$pass"
}

replay() {
  local dir=$1 run_seed=$2 failed=0 total=0 name
  [ -f "$dir/tests.txt" ] || { echo "FAIL replay: $dir/tests.txt not found"; return 1; }
  while read -r name; do
    [ -n "$name" ] || continue
    total=$((total + 1))
    run "$name" "$run_seed" +test=replay +stim="$dir/$name.stim" +exp="$dir/$name.exp" ||
      failed=$((failed + 1))
  done <"$dir/tests.txt"
  [ "$total" -gt 0 ] || { echo "FAIL replay: no tests listed in $dir/tests.txt"; return 1; }
  echo "replay: $((total - failed)) of $total passed"
  [ "$failed" -eq 0 ]
}

# -----------------------------------------------------------------------------
# Commands
# -----------------------------------------------------------------------------

[ $# -ge 1 ] || usage
case $1 in
  build) build ;;
  regs | ops | reset) run "$1" "${2:-$seed}" +test="$1" ;;
  replay)
    [ $# -ge 2 ] || usage
    replay "$2" "${3:-$seed}"
    ;;
  all)
    run_seed=${2:-$seed}
    status=0
    build
    run regs "$run_seed" +test=regs || status=1
    run ops "$run_seed" +test=ops || status=1
    run reset "$run_seed" +test=reset || status=1
    rm -rf "$build/cases"
    if python3 "$root/dv/model/gen_cases.py" "$build/cases" >"$build/gen_cases.log" 2>&1; then
      replay "$build/cases" "$run_seed" || status=1
    else
      tail -n 12 "$build/gen_cases.log"
      echo "FAIL case generation, see $build/gen_cases.log"
      status=1
    fi
    exit $status
    ;;
  *) usage ;;
esac
