#!/usr/bin/env bash
# Build the top-level testbench for both configurations and run the top-level test list.
# Usage: dv/run_top.sh BUILD JOBS [--long]
# Each line of dv/tests/tests.txt is "<test> <CfgSel> <seed> [plusargs]"; lines marked
# "# long" run only with --long. A run passes when the simulation exits 0 and prints
# TEST PASSED, and the scapy recheck of the frames captured on the TX ports passes.
# Verdicts go to BUILD/top/<test>_c<cfg>_s<seed>/result for dv/summarize.py.
# Order: the Compact runs start as soon as the Compact testbench is built, while the larger
# Dual build goes on; then the Dual runs. Within a configuration, lines marked "# slow" start
# first, so that the longest runs do not start last. Runs of Compact run at a lower priority
# (nice) than the Dual build and runs, which are the critical path.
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
  touch "$dir/build.done"
}

run_one() {
  local line=$1 name cfg seed extra dir sim cap sends rc verdict start prio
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
    prio=0
    [ "$cfg" = 1 ] && prio=5
    start=$(date +%s)
    # shellcheck disable=SC2086
    nice -n "$prio" timeout "$limit" "$sim" +test="$name" +seed="$seed" +tx_capture="$cap" +tx_sends="$sends" \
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
    echo $(( $(date +%s) - start )) > "$dir/seconds"
  fi
  cat "$dir/result"
}
export -f run_one
export build limit python

# The test list of one configuration, "# slow" lines first; long lines only with --long.
list_cfg() {
  local cfg=$1 pass line body
  for pass in slow rest; do
    grep -v '^\s*#' dv/tests/tests.txt | grep -v '^\s*$' | while read -r line; do
      case "$line" in
        *"# long"*) [ "$long" = "--long" ] || continue ;;
      esac
      body=${line%%#*}
      read -r _ c _ <<< "$body"
      [ "$c" = "$cfg" ] || continue
      case "$line" in
        *"# slow"*) [ "$pass" = slow ] || continue ;;
        *) [ "$pass" = rest ] || continue ;;
      esac
      echo "$body"
    done
  done
}

rm -f "$build"/top/cfg0/build.done "$build"/top/cfg1/build.done
build_cfg 0 &
build_cfg 1 &

# Each configuration's runs are fed to the common job pool once its build is done.
{
  for cfg in 1 0; do
    while [ ! -e "$build/top/cfg$cfg/build.done" ]; do
      sleep 2
    done
    list_cfg "$cfg"
  done
} | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {}
wait
