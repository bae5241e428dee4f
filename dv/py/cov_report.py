#!/usr/bin/env python3
"""Summarise the test plan's cover points from Verilator coverage databases.

Usage: python3 dv/py/cov_report.py coverage1.dat [coverage2.dat ...]
Reads the covergroup bins (--coverage-user) of dv/model/ebt_cov.sv, merges the files, prints
every bin with its hit count and the covered fraction per covergroup, and lists the bins never
hit. Exits non-zero when a file holds no covergroup data.
"""
import re
import sys
from collections import defaultdict


def fields(key):
    """Split a Verilator coverage key into its \\x01name\\x02value fields."""
    out = {}
    for part in key.split("\x01"):
        if "\x02" in part:
            k, v = part.split("\x02", 1)
            out[k] = v
    return out


def main():
    if len(sys.argv) < 2:
        sys.exit(__doc__)
    bins = defaultdict(int)
    for path in sys.argv[1:]:
        with open(path, encoding="latin-1") as f:
            for line in f:
                m = re.match(r"C '(.*)' (\d+)\s*$", line)
                if not m:
                    continue
                fl = fields(m.group(1))
                if fl.get("t") != "covergroup" or "h" not in fl:
                    continue
                bins[fl["h"].replace("__vlAnonCG_", "")] += int(m.group(2))
    if not bins:
        sys.exit("no covergroup data (build with --coverage-user)")
    groups = defaultdict(list)
    for name, n in sorted(bins.items()):
        groups[name.split(".")[0]].append((name, n))
    for g, lst in groups.items():
        hit = sum(1 for _, n in lst if n)
        print(f"{g}: {hit}/{len(lst)} bins hit ({100.0 * hit / len(lst):.0f}%)")
        for name, n in lst:
            if n == 0:
                print(f"  never hit: {name}")


if __name__ == "__main__":
    main()
