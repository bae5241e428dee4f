#!/usr/bin/env bash
# Build the top-level testbench for one configuration (once) and run one test on it, then
# recheck the frames captured on the TX ports, and the segments of every large send, with
# scapy (dv/py/recheck_tx.py).
# Usage: dv/tests/run_test.sh TEST [CFGSEL 0|1] [SEED] [extra plusargs ...]
# JOBS (default 2) sets the build's parallel jobs. The C driver and its DPI-C layer are in
# dv/tb/tb_nic.f.
# Build folder: build/tb_nic/cfg<CFGSEL>; Python venv with scapy: build/venv. As in
# dv/run_top.sh, the run starts from a random initial state (seeded by SEED).
set -euo pipefail
test_name=${1:?usage: dv/tests/run_test.sh TEST [CFGSEL] [SEED] [plusargs]}
cfg=${2:-0}
seed=${3:-1}
shift $(( $# < 3 ? $# : 3 ))
bdir=build/tb_nic/cfg${cfg}
if [ ! -x "${bdir}/sim" ]; then
  mkdir -p "${bdir}"
  verilator --binary --timing --assert -Wno-fatal -j "${JOBS:-2}" --x-assign unique \
    --x-initial unique \
    -GCfgSel="${cfg}" --top-module tb_nic -f rtl/ebt_nic.f -f dv/tb/tb_nic.f -Mdir "${bdir}" -o sim
fi
cap="${bdir}/${test_name}.seed${seed}.txcap"
sends="${bdir}/${test_name}.seed${seed}.txsends"
"${bdir}/sim" +test="${test_name}" +seed="${seed}" +tx_capture="${cap}" +tx_sends="${sends}" \
  +verilator+rand+reset+2 +verilator+seed+"${seed}" "$@"
if [ -s "${cap}" ]; then
  if [ ! -x build/venv/bin/python ]; then
    python3 -m venv build/venv
    build/venv/bin/pip install --quiet scapy==2.8.0
  fi
  build/venv/bin/python dv/py/recheck_tx.py "${cap}" --sends "${sends}"
fi
