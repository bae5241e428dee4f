#!/usr/bin/env bash
# Build the top-level testbench for both configurations and run the top-level test list.
# Usage: dv/run_top.sh BUILD JOBS [--long]
# Each line of dv/tests/tests.txt is "<test> <CfgSel> <seed> [plusargs]"; lines marked
# "# long" run only with --long. A run passes when the simulation exits 0 and prints
# TEST PASSED, and the scapy recheck of the frames captured on the TX ports passes.
# Verdicts go to BUILD/top/<test>_c<cfg>_s<seed>/result for dv/summarize.py.
# Every run starts from a random initial state of every flop and RAM: the testbench is built
# with --x-assign unique --x-initial unique and run with +verilator+rand+reset+2 and
# +verilator+seed+<seed>, so a design that relies on an initial value fails.
set -uo pipefail
build=${1:?usage: dv/run_top.sh BUILD JOBS [--long]}
jobs=${2:-4}
long=${3:-}
python=${PYTHON:-python3}
limit=${TEST_TIME_LIMIT:-1800}

build_cfg() {
  local cfg=$1 dir=$build/top/cfg$1
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "$jobs" \
      --x-assign unique --x-initial unique lint/verilator.vlt -GCfgSel="$cfg" \
      --top-module tb_nic -f rtl/ebt_nic.f -f dv/tb/tb_nic.f -Mdir "$dir/obj" -o ../sim \
      > "$dir/build.log" 2>&1; then
    echo "build failed: top-level testbench, CfgSel=$cfg (see $dir/build.log)"
    rm -f "$dir/sim"
  fi
}

run_one() {
  local line=$1 name cfg seed extra dir sim cap sends rc verdict
  read -r name cfg seed extra <<< "$line"
  dir=$build/top/${name}_c${cfg}_s${seed}$(echo "$extra" | tr -c 'a-zA-Z0-9\n' '_' \
    | sed 's/^_*/_/;s/_*$//;s/^_$//')
  mkdir -p "$dir"
  sim=$build/top/cfg$cfg/sim
  cap=$dir/tx.cap
  sends=$dir/tx.sends
  rm -f "$cap" "$sends"
  if [ ! -x "$sim" ]; then
    echo "FAIL $(basename "$dir") (no simulation binary: build failed)" > "$dir/result"
  else
    # shellcheck disable=SC2086
    timeout "$limit" "$sim" +test="$name" +seed="$seed" +tx_capture="$cap" +tx_sends="$sends" \
      +verilator+rand+reset+2 +verilator+seed+"$seed" $extra > "$dir/run.log" 2>&1
    rc=$?
    if [ $rc -eq 0 ] && grep -q "^TEST PASSED" "$dir/run.log"; then
      verdict="PASS $(basename "$dir")"
      if [ -s "$cap" ]; then
        if ! "$python" dv/py/recheck_tx.py "$cap" --sends "$sends" > "$dir/recheck.log" 2>&1; then
          verdict="FAIL $(basename "$dir") (scapy recheck of the TX capture failed)"
        fi
      fi
    elif [ $rc -eq 124 ]; then
      verdict="FAIL $(basename "$dir") (time-out after ${limit} s)"
    else
      verdict="FAIL $(basename "$dir") (exit $rc)"
    fi
    echo "$verdict" > "$dir/result"
  fi
  cat "$dir/result"
}
export -f run_one
export build limit python

build_cfg 0 &
build_cfg 1 &
wait

grep -v '^\s*#' dv/tests/tests.txt | grep -v '^\s*$' | while read -r line; do
  case "$line" in
    *"# long"*) [ "$long" = "--long" ] || continue ;;
  esac
  echo "${line%%#*}"
done | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}
