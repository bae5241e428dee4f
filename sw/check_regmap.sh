#!/usr/bin/env bash
# Regenerate the register-map outputs into a temporary folder and compare them with the
# committed rtl/pkg/ebt_regmap_pkg.sv, sw/ebt_regs.h and doc/registers.rst; fail on a
# difference. Run from any folder.
set -euo pipefail
cd "$(dirname "$0")/.."
python3 sw/gen_regmap.py --check
