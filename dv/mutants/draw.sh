#!/usr/bin/env bash
# Draw the lines of the mutation table (dv/mutants/mutants.tsv): the candidate logic lines of
# the RTL (dv/mutants/candidates.py) shuffled by shuf with a fixed random source; the first
# 400 are printed with their draw order. To repeat the recorded draw, give the revision
# named in the table's header (GNU coreutils shuf): the candidate count and the list's
# SHA-256 printed first must match the header's.
# Usage: dv/mutants/draw.sh [REV]
set -euo pipefail
rev=${1:-}
list=$(mktemp)
trap 'rm -f "$list"' EXIT
python3 dv/mutants/candidates.py ${rev:+--rev "$rev"} > "$list"
echo "# candidates: $(wc -l < "$list"), sha256 $(sha256sum "$list" | cut -d' ' -f1)"
shuf -n 400 --random-source=<(yes ebbtide-nic-mutants) "$list" | nl -w3 -s' '
