#!/usr/bin/env python3
"""Flatten a Verilog file list (nested -f lines) into one path per line.

Usage: flist.py LIST [--no-sva]. With --no-sva, checker modules (*_chk.sv) and bind files
(*_bind.sv) are left out, for synthesis and elaboration.
"""
import os
import sys


def expand(path, no_sva, seen):
    out = []
    with open(path, encoding="utf-8") as handle:
        for raw in handle:
            line = raw.split("//")[0].strip()
            if not line:
                continue
            if line.startswith("-f ") or line.startswith("-F "):
                out += expand(line[3:].strip(), no_sva, seen)
                continue
            if line.startswith("-") or line.startswith("+"):
                out.append(line)
                continue
            if no_sva and (line.endswith("_chk.sv") or line.endswith("_bind.sv")):
                continue
            if line not in seen:
                seen.add(line)
                out.append(line)
    return out


def main():
    args = [a for a in sys.argv[1:] if not a.startswith("--")]
    if len(args) != 1 or not os.path.exists(args[0]):
        sys.exit("usage: flist.py LIST [--no-sva]")
    for line in expand(args[0], "--no-sva" in sys.argv, set()):
        print(line)


if __name__ == "__main__":
    main()
