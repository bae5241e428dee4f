#!/usr/bin/env bash
# Gate-level checks of the synthesized Single-25G Compact netlist (make gates).
# Usage: dv/gates/run_gates.sh BUILD NETLIST [test|xcheck|all]
#   test    the top-level testbench (Verilator) with the netlist in place of the RTL of
#           ebt_nic (dv/gates/ebt_nic.sv, built with EBT_GATE_LEVEL; no RTL checker binds);
#           or, with GATES_UNITS naming units (e.g. "regs axi"), the RTL top level with those
#           units' netlists of make synth SYN_CFG=compact SYN_UNIT=<unit> in place of their
#           RTL (the rest RTL, no checker binds at all); running GATES_TEST (default
#           tx_basic) on Compact, seed GATES_SEED (default 1),
#           checked against the reference model as the RTL run is, then the scapy recheck of
#           the frames captured on the TX port (PYTHON with scapy; default a venv in
#           BUILD/venv, made with scapy 2.8.0 as dv/tests/run_test.sh does).
#   xcheck  the netlist from X in Icarus Verilog (dv/gates/tb_gates_x.sv).
# Cell models: the kit's ASAP7 RVT standard-cell models and empty.v, read where the flow
# keeps them (FLOW_HOME), and the project's RAM macro models (syn/ram_asap7_models.f).
# Each check writes one line, PASS or FAIL with the reason, to BUILD/gates/<check>_result.txt
# and exits non-zero on FAIL; a missing netlist, model, tool or result line is a FAIL.
# GATES_JOBS (default 2) sets the Verilator build's parallel jobs; the C++ of the whole
# netlist is compiled with -O0 (GATES_OPT), since its compile time, not its run time, rules.
set -uo pipefail
build=${1:?usage: dv/gates/run_gates.sh BUILD NETLIST [test|xcheck|all]}
netlist=${2:?usage: dv/gates/run_gates.sh BUILD NETLIST [test|xcheck|all]}
what=${3:-all}
out=$build/gates
mkdir -p "$out"
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell
test_name=${GATES_TEST:-tx_basic}
seed=${GATES_SEED:-1}

# Result line of one check, printed and written; returns 1 on FAIL.
verdict() {
  local check=$1
  shift
  echo "$*" | tee "$out/${check}_result.txt"
  case "$*" in PASS*) return 0 ;; *) return 1 ;; esac
}

# The kit's cell models (in models); fails, the reason in why, when one is missing.
prepare_models() {
  local f n
  models=()
  why=""
  for f in AO INVBUF OA SEQ SIMPLE; do
    n=$(ls "$cells"/asap7sc7p5t_"$f"_RVT_*.v 2> /dev/null | head -1)
    if [ -z "$n" ]; then
      why="no $f RVT cell model under $cells (FLOW_HOME)"
      return 1
    fi
    models+=("$n")
  done
  if [ ! -s "$cells/empty.v" ]; then
    why="no empty.v under $cells (FLOW_HOME)"
    return 1
  fi
  models+=("$cells/empty.v")
  return 0
}

# The whole-block netlist with its top module renamed ebt_nic_gl (the gate-level shell takes
# the name ebt_nic); fails, the reason in why, when it is missing.
prepare_netlist() {
  local n
  why=""
  if [ ! -s "$netlist" ]; then
    why="no netlist: $netlist (run make synth SYN_CFG=compact first)"
    return 1
  fi
  n=$(grep -c '^module ebt_nic(' "$netlist")
  if [ "$n" != 1 ]; then
    why="the netlist $netlist has no module ebt_nic"
    return 1
  fi
  if ! sed 's/^module ebt_nic(/module ebt_nic_gl(/' "$netlist" > "$out/ebt_nic_gl.v"; then
    why="cannot write $out/ebt_nic_gl.v"
    return 1
  fi
  return 0
}

# The unit netlists of GATES_UNITS, each with its top module's parameter Cfg declared (the
# RTL top level sets it; the netlist is Compact only), and the RTL list without those units'
# top modules and without checkers and binds (in rtl_list); fails, the reason in why.
prepare_units() {
  local u n nl
  why=""
  rtl_list=$out/tb_units/rtl.f
  mkdir -p "$out/tb_units"
  if ! python3 syn/flist.py rtl/ebt_nic.f --no-sva > "$rtl_list.all"; then
    why="cannot list the RTL files"
    return 1
  fi
  cp "$rtl_list.all" "$rtl_list"
  unit_files=()
  for u in $GATES_UNITS; do
    nl=$build/syn/compact_$u/results/asap7/ebt_${u}_compact/base/1_2_yosys.v
    if [ ! -s "$nl" ]; then
      why="no netlist of unit $u: $nl (run make synth SYN_CFG=compact SYN_UNIT=$u first)"
      return 1
    fi
    n=$(grep -c "^module ebt_$u(" "$nl")
    if [ "$n" != 1 ] || ! grep -qx "rtl/$u/ebt_$u.sv" "$rtl_list"; then
      why="unit $u: no module ebt_$u in $nl or no rtl/$u/ebt_$u.sv in the RTL list"
      return 1
    fi
    grep -vx "rtl/$u/ebt_$u.sv" "$rtl_list" > "$rtl_list.tmp" && mv "$rtl_list.tmp" "$rtl_list"
    awk -v m="ebt_$u" '
      { print }
      !done && $0 ~ "^module " m "\\(" { inhdr = 1 }
      !done && inhdr && /\);[ \t]*$/ {
        print "  parameter ebt_cfg_pkg::ebt_cfg_t Cfg = ebt_cfg_pkg::CFG_COMPACT;"
        print "  if (Cfg != ebt_cfg_pkg::CFG_COMPACT) begin : g_bad_cfg"
        print "    $error(\"" m " (gate level): the netlist is Single-25G Compact\");"
        print "  end"
        done = 1
      }' "$nl" > "$out/tb_units/ebt_${u}_gl.v" || { why="cannot copy $nl"; return 1; }
    unit_files+=("$out/tb_units/ebt_${u}_gl.v")
  done
  return 0
}

run_test() {
  local sim rc python start dir what_ran opt
  prepare_models || { verdict test FAIL gates test: "$why"; return 1; }
  command -v verilator > /dev/null || { verdict test "FAIL gates test: verilator not found"; \
    return 1; }
  if [ -n "${GATES_UNITS:-}" ]; then
    prepare_units || { verdict test FAIL gates test: "$why"; return 1; }
    dir=$out/tb_units
    what_ran="the RTL top level with the netlists of ${GATES_UNITS}"
    opt=${GATES_OPT:-}
    dut=(-f "$rtl_list" -f syn/ram_asap7_models.f "${unit_files[@]}" -f dv/tb/tb_nic.f)
  else
    prepare_netlist || { verdict test FAIL gates test: "$why"; return 1; }
    dir=$out/tb
    what_ran="the whole-block netlist"
    opt=${GATES_OPT:--O0}
    dut=(-DEBT_GATE_LEVEL -f dv/gates/tb_gates.f "$out/ebt_nic_gl.v")
  fi
  mkdir -p "$dir"
  rm -f "$dir/sim"
  start=$(date +%s)
  nice -n 10 verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --timescale 1ns/1ps -j "${GATES_JOBS:-2}" \
    ${opt:+-MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=$opt OPT_GLOBAL=$opt"} \
    -GCfgSel=1 --top-module tb_nic "${models[@]}" "${dut[@]}" -Mdir "$dir/obj" -o ../sim \
    > "$dir/build.log" 2>&1
  rc=$?
  echo "build: $(( $(date +%s) - start )) s, exit $rc" > "$dir/times.txt"
  sim=$dir/sim
  if [ $rc -ne 0 ] || [ ! -x "$sim" ]; then
    verdict test "FAIL gates test: Verilator build of $what_ran failed (see $dir/build.log)"
    return 1
  fi
  start=$(date +%s)
  nice -n 10 "$sim" +test="$test_name" +seed="$seed" +tx_capture="$dir/tx.cap" \
    +tx_sends="$dir/tx.sends" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    > "$dir/run.log" 2>&1
  rc=$?
  echo "run: $(( $(date +%s) - start )) s, exit $rc" >> "$dir/times.txt"
  if [ $rc -ne 0 ] || ! grep -q '^TEST PASSED' "$dir/run.log"; then
    verdict test "FAIL gates test: $test_name compact seed $seed on $what_ran" \
      "(exit $rc, see $dir/run.log)"
    return 1
  fi
  if [ -s "$dir/tx.cap" ]; then
    python=${PYTHON:-}
    if [ -z "$python" ]; then
      if [ ! -x "$build/venv/bin/python" ]; then
        python3 -m venv "$build/venv" && "$build/venv/bin/pip" install --quiet scapy==2.8.0
      fi
      python=$build/venv/bin/python
    fi
    if ! "$python" dv/py/recheck_tx.py "$dir/tx.cap" --sends "$dir/tx.sends" \
      > "$dir/recheck.log" 2>&1; then
      verdict test "FAIL gates test: scapy recheck of the TX capture (see $dir/recheck.log)"
      return 1
    fi
  elif [ "$test_name" = tx_basic ]; then
    verdict test "FAIL gates test: tx_basic captured no TX frame"
    return 1
  fi
  verdict test "PASS gates test: $test_name compact seed $seed on $what_ran" \
    "($(tr '\n' ' ' < "$dir/times.txt" | sed 's/ $//'))"
}

run_xcheck() {
  local rc start
  prepare_models && prepare_netlist || { verdict xcheck FAIL gates X check: "$why"; return 1; }
  command -v iverilog > /dev/null && command -v vvp > /dev/null \
    || { verdict xcheck "FAIL gates X check: iverilog or vvp not found"; return 1; }
  mkdir -p "$out/x"
  rm -f "$out/x/sim.vvp"
  start=$(date +%s)
  # shellcheck disable=SC2046
  nice -n 10 iverilog -g2012 -o "$out/x/sim.vvp" -s tb_gates_x rtl/pkg/ebt_cfg_pkg.sv \
    rtl/pkg/ebt_pkg.sv $(grep -v '^ *$' syn/ram_asap7_models.f) "${models[@]}" \
    "$out/ebt_nic_gl.v" dv/gates/tb_gates_x.sv > "$out/x/build.log" 2>&1
  rc=$?
  echo "build: $(( $(date +%s) - start )) s, exit $rc" > "$out/x/times.txt"
  if [ $rc -ne 0 ] || [ ! -s "$out/x/sim.vvp" ]; then
    verdict xcheck "FAIL gates X check: Icarus compile failed (see $out/x/build.log)"
    return 1
  fi
  # A port of the netlist whose width differs from the testbench's is an error here.
  if grep -qiE 'warning: port .* expects|port .* width|padding .* bits' "$out/x/build.log"; then
    verdict xcheck "FAIL gates X check: port width mismatch (see $out/x/build.log)"
    return 1
  fi
  start=$(date +%s)
  nice -n 10 vvp -n "$out/x/sim.vvp" > "$out/x/run.log" 2>&1
  rc=$?
  echo "run: $(( $(date +%s) - start )) s, exit $rc" >> "$out/x/times.txt"
  if [ $rc -ne 0 ] || ! grep -q '^GATES X CHECK PASSED' "$out/x/run.log"; then
    verdict xcheck "FAIL gates X check: $(grep -c '^UNKNOWN' "$out/x/run.log") of" \
      "$(grep -c '^checked output' "$out/x/run.log") outputs unknown, handshake outputs" \
      "$(sed -n 's/^tb_gates_x: handshake outputs (valid, ready): //p' "$out/x/run.log")," \
      "or no verdict (exit $rc, see $out/x/run.log)"
    return 1
  fi
  verdict xcheck "PASS gates X check: $(grep -c '^checked output' "$out/x/run.log") outputs" \
    "known over $(sed -n 's/.*check \([0-9]*\)$/\1/p' "$out/x/run.log" | head -1) core cycles" \
    "after the reset release ($(tr '\n' ' ' < "$out/x/times.txt"))"
}

fail=0
case $what in
  test) run_test || fail=1 ;;
  xcheck) run_xcheck || fail=1 ;;
  all)
    run_xcheck || fail=1
    run_test || fail=1
    ;;
  *)
    echo "run_gates.sh: unknown check $what" >&2
    exit 2
    ;;
esac
exit $fail
