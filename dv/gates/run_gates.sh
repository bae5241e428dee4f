#!/usr/bin/env bash
# Gate-level checks of the synthesized Single-25G Compact netlist (make gates).
# Usage: dv/gates/run_gates.sh BUILD NETLIST [test|xcheck|shadow|all]
#   test    the top-level testbench (Verilator) with the netlist in place of the RTL of
#           ebt_nic (dv/gates/ebt_nic.sv, built with EBT_GATE_LEVEL and EBT_NO_BINDS: no bind);
#           or, with GATES_UNITS naming units (e.g. "regs axi"), the RTL top level with those
#           units' netlists of make synth SYN_CFG=compact SYN_UNIT=<unit> in place of their
#           RTL, each inside a shell with the RTL's ports (dv/gates/gen_unit_gates.py shell;
#           the rest RTL, no checker binds at all); running GATES_TEST (default
#           tx_basic) on Compact, seed GATES_SEED (default 1),
#           checked against the reference model as the RTL run is, then the scapy recheck of
#           the frames captured on the TX port (PYTHON with scapy; default a venv in
#           BUILD/venv, made with scapy 2.8.0 as dv/tests/run_test.sh does). With
#           GATES_SHADOW=1 the named units' RTL stays and each netlist runs beside it in lock
#           step (as in shadow below), every difference of its outputs failing the test.
#   xcheck  the netlist from X in Icarus Verilog (dv/gates/tb_gates_x.sv); or, with
#           GATES_UNITS, each named unit's netlist alone from X (a testbench generated from
#           its port list by dv/gates/gen_unit_gates.py xtb: block inputs idle and known,
#           inputs from other units valid 0, ready 1, the rest X; the block outputs and the
#           unit's valid and ready outputs checked known after the reset release).
#   shadow  with GATES_UNITS, each named unit's own Compact unit test (dv/unit/<unit>_compact)
#           on its RTL with the unit's netlist in lock step beside it (dv/gates/gen_unit_gates.py
#           shadow, bound into the RTL module: the netlist takes the RTL instance's inputs and
#           its outputs are compared at every falling core clock edge out of reset: valids
#           always, the rest of a valid's interface while the RTL's valid is high, outputs of
#           no interface always). A unit passes when its test passes with no mismatch; a unit
#           without a Compact unit test of its module (rxdma) fails. Not part of all.
# Cell models: the kit's ASAP7 RVT standard-cell models and empty.v, read where the flow
# keeps them (FLOW_HOME), and the project's RAM macro models (syn/ram_asap7_models.f). The
# Verilator build (test) reads, in place of the kit's sequential cell file, models of those
# cells written from the kit's SEQ Liberty by dv/gates/gen_seq_models.py (Verilator races on
# the kit's UDP flop models), once they have matched the kit's models in Icarus and shifted
# correctly in chains in Verilator; Icarus (xcheck) reads the kit's file.
# Each check writes one line, PASS or FAIL with the reason, to BUILD/gates/<check>_result.txt
# and exits non-zero on FAIL; a missing netlist, model, tool or result line is a FAIL.
# GATES_JOBS (default 2) sets the Verilator build's parallel jobs; the C++ of the whole
# netlist is compiled with -O0 (GATES_OPT), since its compile time, not its run time, rules.
set -uo pipefail
build=${1:?usage: dv/gates/run_gates.sh BUILD NETLIST [test|xcheck|shadow|all]}
netlist=${2:?usage: dv/gates/run_gates.sh BUILD NETLIST [test|xcheck|shadow|all]}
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

# The unit netlists of GATES_UNITS, each with its top module renamed ebt_<unit>_gl and a
# shell ebt_<unit> with the RTL module's parameters and ports around it (generated by
# dv/gates/gen_unit_gates.py shell: unpacked array ports packed into the netlist's flat
# vectors), and the RTL list without those units' top modules and without checkers and binds
# (in rtl_list); fails, the reason in why.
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
    sed "s/^module ebt_$u(/module ebt_${u}_gl(/" "$nl" > "$out/tb_units/ebt_${u}_gl.v" \
      || { why="cannot copy $nl"; return 1; }
    if [ "${GATES_SHADOW:-0}" = 1 ]; then
      # the RTL stays; the netlist runs beside it in lock step
      if ! python3 dv/gates/gen_unit_gates.py shell "rtl/$u/ebt_$u.sv" "$nl" "$u" \
        "$out/tb_units/ebt_${u}_gls.sv" "ebt_${u}_gls" > "$out/tb_units/shell_$u.log" 2>&1 \
        || ! python3 dv/gates/gen_unit_gates.py shadow "rtl/$u/ebt_$u.sv" "$u" \
          "$out/tb_units/ebt_${u}_shadow.sv" >> "$out/tb_units/shell_$u.log" 2>&1; then
        why="unit $u: no shell or shadow generated (see $out/tb_units/shell_$u.log)"
        return 1
      fi
      unit_files+=("$out/tb_units/ebt_${u}_gl.v" "$out/tb_units/ebt_${u}_gls.sv"
        "$out/tb_units/ebt_${u}_shadow.sv")
      continue
    fi
    grep -vx "rtl/$u/ebt_$u.sv" "$rtl_list" > "$rtl_list.tmp" && mv "$rtl_list.tmp" "$rtl_list"
    if ! python3 dv/gates/gen_unit_gates.py shell "rtl/$u/ebt_$u.sv" "$nl" "$u" \
      "$out/tb_units/ebt_${u}_shell.sv" > "$out/tb_units/shell_$u.log" 2>&1; then
      why="unit $u: no shell generated (see $out/tb_units/shell_$u.log)"
      return 1
    fi
    unit_files+=("$out/tb_units/ebt_${u}_gl.v" "$out/tb_units/ebt_${u}_shell.sv")
    # the testbench leaves out its probes into a unit whose netlist replaces its RTL
    unit_files+=("-DEBT_GL_${u^^}")
  done
  return 0
}

# The cell models of the Verilator build (in vl_models: the kit's combinational cell models,
# and models of its sequential cells written from the kit's SEQ Liberty by
# dv/gates/gen_seq_models.py, since Verilator simulates the kit's UDP flop models with a race),
# after the generated models have matched the kit's own models in Icarus and each generated
# flop, three in a chain, has shifted one stage a cycle in Verilator; fails, the reason in why.
prepare_vl_models() {
  local lib dir=$out/seq_models m kit_seq=""
  why=""
  vl_models=()
  for m in "${models[@]}"; do
    case $m in *_SEQ_*) kit_seq=$m ;; *) vl_models+=("$m") ;; esac
  done
  lib=$(ls "${FLOW_HOME:-}"/platforms/asap7/lib/NLDM/asap7sc7p5t_SEQ_RVT_TT_nldm_*.lib \
    2> /dev/null | head -1)
  if [ -z "$lib" ]; then
    why="no SEQ RVT TT Liberty under ${FLOW_HOME:-}/platforms/asap7/lib/NLDM (FLOW_HOME)"
    return 1
  fi
  command -v iverilog > /dev/null && command -v vvp > /dev/null \
    || { why="iverilog or vvp not found (the sequential models are checked in Icarus)"; \
    return 1; }
  mkdir -p "$dir"
  rm -f "$dir/seq_models.v" "$dir/cmp.vvp"
  if ! python3 dv/gates/gen_seq_models.py models "$lib" "$dir/seq_models.v" > "$dir/gen.log" \
    2>&1 || ! python3 dv/gates/gen_seq_models.py models "$lib" "$dir/seq_cmp.v" _ebt \
    >> "$dir/gen.log" 2>&1 || ! python3 dv/gates/gen_seq_models.py tb "$lib" "$dir/tb_cmp.v" \
    _ebt >> "$dir/gen.log" 2>&1; then
    why="sequential cell models not generated (see $dir/gen.log)"
    return 1
  fi
  nice -n 10 iverilog -g2012 -o "$dir/cmp.vvp" -s tb_seq_models "$kit_seq" \
    "$dir/seq_cmp.v" "$dir/tb_cmp.v" > "$dir/cmp_build.log" 2>&1
  if [ ! -s "$dir/cmp.vvp" ]; then
    why="Icarus compile of the sequential model comparison failed (see $dir/cmp_build.log)"
    return 1
  fi
  nice -n 10 vvp -n "$dir/cmp.vvp" > "$dir/cmp.log" 2>&1
  if ! grep -q '^SEQ MODELS PASSED' "$dir/cmp.log"; then
    why="the sequential cell models differ from the kit's in Icarus (see $dir/cmp.log)"
    return 1
  fi
  vl_models+=("$dir/seq_models.v")
  # The generated flops in chains, in Verilator with the build's cell models.
  rm -f "$dir/chain_sim"
  if ! python3 dv/gates/gen_seq_models.py chain "$lib" "$dir/tb_chain.v" >> "$dir/gen.log" \
    2>&1; then
    why="flop chain testbench not generated (see $dir/gen.log)"
    return 1
  fi
  nice -n 10 verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
    --top-module tb_seq_chain "${vl_models[@]}" "$dir/tb_chain.v" -Mdir "$dir/chain_obj" \
    -o ../chain_sim > "$dir/chain_build.log" 2>&1
  if [ ! -x "$dir/chain_sim" ]; then
    why="Verilator build of the flop chain test failed (see $dir/chain_build.log)"
    return 1
  fi
  "$dir/chain_sim" > "$dir/chain.log" 2>&1
  if ! grep -q '^SEQ CHAIN PASSED' "$dir/chain.log"; then
    why="the generated flops do not shift one stage a cycle in Verilator (see $dir/chain.log)"
    return 1
  fi
  return 0
}

run_test() {
  local sim rc python start dir what_ran opt u
  prepare_models || { verdict test FAIL gates test: "$why"; return 1; }
  command -v verilator > /dev/null || { verdict test "FAIL gates test: verilator not found"; \
    return 1; }
  prepare_vl_models || { verdict test FAIL gates test: "$why"; return 1; }
  if [ -n "${GATES_UNITS:-}" ]; then
    prepare_units || { verdict test FAIL gates test: "$why"; return 1; }
    dir=$out/tb_units
    what_ran="the RTL top level with the netlists of ${GATES_UNITS}"
    [ "${GATES_SHADOW:-0}" = 1 ] && what_ran+=" beside their RTL in lock step"
    opt=${GATES_OPT:-}
    dut=(-DEBT_NO_BINDS -f "$rtl_list" -f syn/ram_asap7_models.f "${unit_files[@]}"
      -f dv/tb/tb_nic.f)
  else
    prepare_netlist || { verdict test FAIL gates test: "$why"; return 1; }
    dir=$out/tb
    what_ran="the whole-block netlist"
    opt=${GATES_OPT:--O0}
    dut=(-DEBT_GATE_LEVEL -DEBT_NO_BINDS -f dv/gates/tb_gates.f "$out/ebt_nic_gl.v")
  fi
  mkdir -p "$dir"
  rm -f "$dir/sim"
  start=$(date +%s)
  nice -n 10 verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --timescale 1ns/1ps -j "${GATES_JOBS:-2}" \
    ${opt:+-MAKEFLAGS "OPT_FAST=$opt OPT_SLOW=$opt OPT_GLOBAL=$opt"} \
    -GCfgSel=1 --top-module tb_nic "${vl_models[@]}" "${dut[@]}" -Mdir "$dir/obj" -o ../sim \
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
  if [ -n "${GATES_UNITS:-}" ] && [ "${GATES_SHADOW:-0}" = 1 ]; then
    for u in $GATES_UNITS; do
      if ! grep -q "^SHADOW $u: [0-9]* outputs compared, 0 mismatches$" "$dir/run.log"; then
        verdict test "FAIL gates test: $test_name compact seed $seed on $what_ran: $u's" \
          "netlist differs, the first: $(grep -m1 "^SHADOW MISMATCH $u " "$dir/run.log" \
          | cut -c17-160) (see $dir/run.log)"
        return 1
      fi
    done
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

# One unit netlist from X (GATES_UNITS); fails, the reason in why.
xcheck_unit() {
  local u=$1 nl dir rc start
  why=""
  nl=$build/syn/compact_$u/results/asap7/ebt_${u}_compact/base/1_2_yosys.v
  dir=$out/x_$u
  if [ ! -s "$nl" ]; then
    why="no netlist of unit $u: $nl (run make synth SYN_CFG=compact SYN_UNIT=$u first)"
    return 1
  fi
  mkdir -p "$dir"
  rm -f "$dir/sim.vvp"
  if ! python3 dv/gates/gen_unit_gates.py xtb "$nl" "$u" "$dir/tb.v" > "$dir/gen.log" 2>&1; then
    why="unit $u: testbench not generated (see $dir/gen.log)"
    return 1
  fi
  start=$(date +%s)
  # shellcheck disable=SC2046
  nice -n 10 iverilog -g2012 -o "$dir/sim.vvp" -s tb_gates_x_unit \
    $(grep -v '^ *$' syn/ram_asap7_models.f) "${models[@]}" "$nl" "$dir/tb.v" \
    > "$dir/build.log" 2>&1
  rc=$?
  if [ $rc -ne 0 ] || [ ! -s "$dir/sim.vvp" ]; then
    why="unit $u: Icarus compile failed (see $dir/build.log)"
    return 1
  fi
  if grep -qiE 'warning: port .* expects|port .* width|padding .* bits' "$dir/build.log"; then
    why="unit $u: port width mismatch (see $dir/build.log)"
    return 1
  fi
  nice -n 10 vvp -n "$dir/sim.vvp" > "$dir/run.log" 2>&1
  rc=$?
  unit_times+="$u $(( $(date +%s) - start )) s; "
  if [ $rc -ne 0 ] || ! grep -q '^GATES X CHECK PASSED' "$dir/run.log"; then
    why="unit $u: $(grep -c '^UNKNOWN' "$dir/run.log") of $(grep -c '^checked output' \
      "$dir/run.log") checked outputs unknown, or no verdict (exit $rc, see $dir/run.log)"
    return 1
  fi
  unit_summary+="$u $(grep -c '^checked output' "$dir/run.log") checked known"
  unit_summary+=" ($(grep -c '^unknown (information)' "$dir/run.log") of"
  unit_summary+=" $(grep -c '^listed output' "$dir/run.log") listed unknown); "
  return 0
}

run_xcheck_units() {
  local u fail=0 reasons=""
  prepare_models || { verdict xcheck FAIL gates X check: "$why"; return 1; }
  command -v iverilog > /dev/null && command -v vvp > /dev/null \
    || { verdict xcheck "FAIL gates X check: iverilog or vvp not found"; return 1; }
  unit_summary=""
  unit_times=""
  for u in $GATES_UNITS; do
    xcheck_unit "$u" || { fail=1; reasons+="$why; "; }
  done
  if [ $fail -ne 0 ]; then
    verdict xcheck "FAIL gates X check of the unit netlists: ${reasons%; }"
    return 1
  fi
  verdict xcheck "PASS gates X check of the unit netlists of $GATES_UNITS:" \
    "${unit_summary%; } (${unit_times%; })"
}

run_xcheck() {
  local rc start
  if [ -n "${GATES_UNITS:-}" ]; then
    run_xcheck_units
    return
  fi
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

# One unit's Compact unit test with its netlist in lock step (GATES_UNITS); fails, the reason
# in why. Needs vl_models (prepare_vl_models).
shadow_unit() {
  local u=$1 t nl dir rc start n
  why=""
  # the Compact unit test of the unit's module (fm, txoff_sav, rxclass_hash and rxem are in
  # the regs_fm, sav and rxclass benches)
  case $u in
    fm) t=regs_fm_compact ;;
    txoff_sav) t=sav_compact ;;
    rxclass_hash | rxem) t=rxclass_compact ;;
    *) t=${u}_compact ;;
  esac
  nl=$build/syn/compact_$u/results/asap7/ebt_${u}_compact/base/1_2_yosys.v
  dir=$out/shadow_$u
  if [ ! -s "dv/unit/$t/tb.f" ] || [ ! -s "dv/unit/$t/top" ]; then
    why="unit $u: no Compact unit test (dv/unit/$t)"
    return 1
  fi
  if [ ! -s "$nl" ]; then
    why="no netlist of unit $u: $nl (run make synth SYN_CFG=compact SYN_UNIT=$u first)"
    return 1
  fi
  mkdir -p "$dir"
  rm -f "$dir/sim"
  if ! sed "s/^module ebt_$u(/module ebt_${u}_gl(/" "$nl" > "$dir/ebt_${u}_gl.v" \
    || ! python3 dv/gates/gen_unit_gates.py shell "rtl/$u/ebt_$u.sv" "$nl" "$u" \
      "$dir/ebt_${u}_gls.sv" "ebt_${u}_gls" > "$dir/gen.log" 2>&1 \
    || ! python3 dv/gates/gen_unit_gates.py shadow "rtl/$u/ebt_$u.sv" "$u" \
      "$dir/ebt_${u}_shadow.sv" >> "$dir/gen.log" 2>&1; then
    why="unit $u: shell or shadow not generated (see $dir/gen.log)"
    return 1
  fi
  start=$(date +%s)
  # shellcheck disable=SC2046
  nice -n 10 verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique --timescale 1ns/1ps -j "${GATES_JOBS:-2}" \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    --top-module "$(cat "dv/unit/$t/top")" $(cat "dv/unit/$t/args" 2> /dev/null) \
    "${vl_models[@]}" -f syn/ram_asap7_models.f -f "dv/unit/$t/tb.f" "$dir/ebt_${u}_gl.v" \
    "$dir/ebt_${u}_gls.sv" "$dir/ebt_${u}_shadow.sv" -Mdir "$dir/obj" -o ../sim \
    > "$dir/build.log" 2>&1
  rc=$?
  if [ $rc -ne 0 ] || [ ! -x "$dir/sim" ]; then
    why="unit $u: Verilator build of $t with the shadow failed (see $dir/build.log)"
    return 1
  fi
  # shellcheck disable=SC2046
  nice -n 10 "$dir/sim" +seed=1 $(cat "dv/unit/$t/plusargs" 2> /dev/null) \
    +verilator+rand+reset+2 +verilator+seed+1 > "$dir/run.log" 2>&1
  rc=$?
  unit_times+="$u $(( $(date +%s) - start )) s; "
  n=$(sed -n "s/^SHADOW $u: \([0-9]*\) outputs compared, 0 mismatches$/\1/p" "$dir/run.log")
  if grep -q '^SHADOW MISMATCH' "$dir/run.log"; then
    why="unit $u: $t, $(sed -n "s/^SHADOW $u: .*, \([0-9]*\) mismatches$/\1/p" "$dir/run.log")"
    why+=" mismatches, the first: $(grep -m1 '^SHADOW MISMATCH' "$dir/run.log" | cut -c17-160)"
    why+=" (see $dir/run.log)"
    return 1
  fi
  if [ $rc -ne 0 ] || ! grep -q '^TEST PASSED' "$dir/run.log" || [ -z "$n" ]; then
    why="unit $u: $t failed or printed no shadow summary (exit $rc, see $dir/run.log)"
    return 1
  fi
  unit_summary+="$u $n outputs in $t; "
  return 0
}

run_shadow() {
  local u fail=0 reasons=""
  if [ -z "${GATES_UNITS:-}" ]; then
    verdict shadow "FAIL gates shadow check: GATES_UNITS names no unit"
    return 1
  fi
  prepare_models || { verdict shadow FAIL gates shadow check: "$why"; return 1; }
  command -v verilator > /dev/null || { verdict shadow "FAIL gates shadow check: verilator not" \
    "found"; return 1; }
  prepare_vl_models || { verdict shadow FAIL gates shadow check: "$why"; return 1; }
  unit_summary=""
  unit_times=""
  for u in $GATES_UNITS; do
    shadow_unit "$u" || { fail=1; reasons+="$why; "; }
  done
  if [ $fail -ne 0 ]; then
    verdict shadow "FAIL gates shadow check: ${reasons%; }"
    return 1
  fi
  verdict shadow "PASS gates shadow check of $GATES_UNITS: every output equal to the RTL's," \
    "${unit_summary%; } (${unit_times%; })"
}

fail=0
case $what in
  test) run_test || fail=1 ;;
  xcheck) run_xcheck || fail=1 ;;
  shadow) run_shadow || fail=1 ;;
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
