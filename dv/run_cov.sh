#!/usr/bin/env bash
# Coverage run: every unit test and every top-level run of dv/tests/tests.txt (not the long
# ones), built with Verilator line, branch and covergroup coverage, one database per run.
# Usage: dv/run_cov.sh BUILD JOBS [all|top|unit]
# At most JOBS processes at a time: the top-level builds side by side, JOBS split between
# them (Verilator groups its output into as many C++ files as it has jobs, so one job means
# one very large compile), then the top-level runs, then each unit test's build and run.
# Every run writes BUILD/cov/<unit|top>/<name>/coverage.dat and a verdict line in
# .../result; a run that fails still counts for coverage if it wrote its database, and is
# listed as failed.
# The top-level runs start from a random initial state seeded by their seed, as in
# dv/run_top.sh. The end time of each phase goes to BUILD/cov/times_<part>.txt (epoch
# seconds). "top" or "unit" runs one part alone, so that the two can share the job budget.
# Subsets (for measuring part of the target; the coverage target itself runs everything):
#   COV_CFGS="1"          configurations of the top-level part (default "0 1")
#   COV_TESTS="a b"       top-level tests by name, every line of the list naming one of them
#                         (default: every line that is not marked long)
#   COV_UNITS="csum fm"   unit tests by folder name under dv/unit (default: every one)
#   COV_KEEP_BUILD=1      reuse an existing top-level build of a configuration
# A subset name that matches nothing stops the script with an error.
set -uo pipefail
build=${1:?usage: dv/run_cov.sh BUILD JOBS [all|top|unit]}
jobs=${2:-2}
part=${3:-all}
limit=${TEST_TIME_LIMIT:-1800}
python=${PYTHON:-python3}
cov=$build/cov
covflags="--coverage-line --coverage-user"
cfgs=${COV_CFGS:-0 1}
ncfg=$(wc -w <<< "$cfgs")
top_build_jobs=$(( jobs / ncfg > 0 ? jobs / ncfg : 1 ))
mkdir -p "$cov/unit" "$cov/top"

# The selected lines of the test list, and the selected unit tests; an unknown name fails.
top_lines() {
  local lines t
  lines=$(grep -v '^\s*#' dv/tests/tests.txt | grep -v '^\s*$' | grep -v '# long')
  lines=$(awk -v cfgs=" $cfgs " 'index(cfgs, " " $2 " ")' <<< "$lines")
  if [ -n "${COV_TESTS:-}" ]; then
    for t in $COV_TESTS; do
      awk -v t="$t" '$1 == t' <<< "$lines" | grep -q . \
        || { echo "run_cov.sh: no line of the test list for $t in CfgSel $cfgs" >&2; exit 2; }
    done
    lines=$(awk -v ts=" $COV_TESTS " 'index(ts, " " $1 " ")' <<< "$lines")
  fi
  echo "$lines"
}
unit_names() {
  local t
  if [ -n "${COV_UNITS:-}" ]; then
    for t in $COV_UNITS; do
      [ -f "dv/unit/$t/tb.f" ] || { echo "run_cov.sh: no unit test $t" >&2; exit 2; }
      echo "$t"
    done
  else
    for tf in dv/unit/*/tb.f; do basename "$(dirname "$tf")"; done
  fi
}
for c in $cfgs; do
  case $c in 0|1) ;; *) echo "run_cov.sh: CfgSel must be 0 or 1: $c" >&2; exit 2 ;; esac
done
sel_top=$(top_lines) || exit 2
sel_unit=$(unit_names) || exit 2

stamp() {
  echo "$1 $(date +%s)" >> "$cov/times_$part.txt"
}

: > "$cov/times_$part.txt"
stamp start
# ---------------------------------------------------------------------------- top level
# Both configurations build side by side, one Verilator job each.
build_top() {
  local cfg=$1 dir=$cov/top/cfg$1
  if [ "${COV_KEEP_BUILD:-0}" = 1 ] && [ -x "$dir/sim" ]; then
    return
  fi
  rm -rf "$dir"
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j "$top_build_jobs" \
      $covflags --x-assign unique --x-initial unique lint/verilator.vlt \
      -GCfgSel="$cfg" --top-module tb_nic -f rtl/ebt_nic.f -f dv/tb/tb_nic.f \
      -Mdir "$dir/obj" -o ../sim > "$dir/build.log" 2>&1; then
    echo "build failed: top-level testbench, CfgSel=$cfg (see $dir/build.log)"
  fi
  rm -rf "$dir/obj"
}

run_top() {
  local line=$1 name cfg seed extra dir sim rc verdict
  read -r name cfg seed extra <<< "$line"
  dir=$cov/top/${name}_c${cfg}_s${seed}$(echo "$extra" | tr -c 'a-zA-Z0-9\n' '_' \
    | sed 's/^_*/_/;s/_*$//;s/^_$//')
  mkdir -p "$dir"
  sim=$cov/top/cfg$cfg/sim
  if [ ! -x "$sim" ]; then
    verdict="FAIL $(basename "$dir") (no simulation binary: build failed)"
  else
    # shellcheck disable=SC2086
    timeout "$limit" "$sim" +test="$name" +seed="$seed" +tx_capture="$dir/tx.cap" \
      +tx_sends="$dir/tx.sends" +verilator+rand+reset+2 +verilator+seed+"$seed" \
      +verilator+coverage+file+"$dir/coverage.dat" $extra > "$dir/run.log" 2>&1
    rc=$?
    if [ $rc -eq 0 ] && grep -q "^TEST PASSED" "$dir/run.log"; then
      verdict="PASS $(basename "$dir")"
    elif [ $rc -eq 124 ]; then
      verdict="FAIL $(basename "$dir") (time-out after ${limit} s)"
    else
      verdict="FAIL $(basename "$dir") (exit $rc)"
    fi
  fi
  rm -f "$dir/tx.cap" "$dir/tx.sends"
  echo "$verdict" > "$dir/result"
  cat "$dir/result"
}

# ---------------------------------------------------------------------------- unit tests
# Each unit test builds with one Verilator job and runs at once; JOBS of them side by side.
unit_one() {
  local t=$1 dir=$cov/unit/$1
  rm -rf "$dir"
  mkdir -p "$dir"
  # shellcheck disable=SC2046,SC2086
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 1 \
      $covflags lint/verilator.vlt --top-module "$(cat "dv/unit/$t/top")" \
      -f "dv/unit/$t/tb.f" $(cat "dv/unit/$t/args" 2>/dev/null) -Mdir "$dir/obj" -o ../sim \
      > "$dir/build.log" 2>&1; then
    echo "build failed: unit $t (see $dir/build.log)"
  fi
  rm -rf "$dir/obj"
  # shellcheck disable=SC2046,SC2086
  dv/run_one.sh "$t" "$dir/sim" "$dir/run.log" "$dir/result" \
    +verilator+coverage+file+"$dir/coverage.dat" $(cat "dv/unit/$t/plusargs" 2>/dev/null)
}

export -f build_top run_top unit_one
export cov covflags limit python top_build_jobs COV_KEEP_BUILD

if [ "$part" != unit ]; then
  printf '%s\n' $cfgs | xargs -P "$jobs" -I{} bash -c 'build_top "$@"' _ {}
  stamp top_built
  echo "$sel_top" | xargs -P "$jobs" -I{} bash -c 'run_top "$@"' _ {}
  stamp top_run
fi
if [ "$part" != top ]; then
  echo "$sel_unit" | xargs -P "$jobs" -I{} bash -c 'unit_one "$@"' _ {}
  stamp unit_run
fi
