#!/usr/bin/env python3
"""List the RTL lines from which the planted faults of dv/mutants/mutants.tsv are drawn.

One line per candidate: "<path>:<line><TAB><text>", sorted by path, then line number.
A candidate is a logic line of rtl/**/*.sv: a line of a module or function body that holds an
assignment, a condition (if, case, ?:) or an operand of a continued expression. Left out:
  - checker modules (*_chk.sv) and bind files (*_bind.sv);
  - the configuration and register-map packages (rtl/pkg/) and the ASAP7 macro selection
    package and macro simulation models (rtl/common/asap7/*_pkg.sv, rtl/common/asap7/models/);
  - comments and blank lines;
  - module headers (parameter and port lists), instance parameter and port connections;
  - declarations (logic, localparam, typedef, enum and struct bodies, function headers, ...);
  - loop headers (they declare the loop variable over elaboration constants) and generate
    conditions (a labelled "begin : g_..." block);
  - lint sinks (assignments to unused_*);
  - elaboration-time parameter checks (the condition in front of an $error or $fatal);
  - preprocessor lines.
With --rev REV the files are read from that git revision instead of the working tree, so the
draw recorded in mutants.tsv can be repeated on the revision it was taken from.
"""
import argparse
import re
import subprocess
import sys

DECL_KW = re.compile(
    r"^(logic|wire|reg|bit|byte|int|integer|longint|shortint|genvar|localparam|parameter|"
    r"typedef|input|output|inout|import|export|module|endmodule|package|endpackage|"
    r"function|endfunction|task|endtask|interface|endinterface|modport|struct|union|enum|"
    r"automatic|static|const|var|string|real|time|initial|final)\b")
# A declaration of a user type: "type_t [a:b] name [c:d], name2;" with no operator.
USER_DECL = re.compile(r"^[A-Za-z_]\w*(::\w+)?(\s*#\(.*\))?(\s*\[[^\]]*\])*\s+"
                       r"[A-Za-z_]\w*(\s*\[[^\]]*\])*(\s*,\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*)*"
                       r"\s*[;,]?$")
LOGIC_TOKEN = re.compile(r"(<=|(?<![=!<>])=(?!=)|\bif\s*\(|\bcase[zx]?\s*\(|\?|&&|\|\||==|"
                         r"!=|[-+^~!&|]|<<|>>|\breturn\b)")
LOOP_HDR = re.compile(r"^(end\s+)?(else\s+)?for\s*\(")


def list_files(rev):
    if rev:
        out = subprocess.run(["git", "ls-tree", "-r", "--name-only", rev, "rtl"],
                             check=True, capture_output=True, text=True).stdout
    else:
        out = subprocess.run(["git", "ls-files", "rtl"], check=True, capture_output=True,
                             text=True).stdout
    files = []
    for p in out.split():
        if not p.endswith(".sv"):
            continue
        if p.endswith("_chk.sv") or p.endswith("_bind.sv"):
            continue
        if p.startswith("rtl/pkg/") or p.startswith("rtl/common/asap7/models/"):
            continue
        if p.startswith("rtl/common/asap7/") and p.endswith("_pkg.sv"):
            continue
        files.append(p)
    return sorted(files)


def read_text(path, rev):
    if rev:
        return subprocess.run(["git", "show", f"{rev}:{path}"], check=True,
                              capture_output=True, text=True).stdout
    with open(path, encoding="utf-8") as f:
        return f.read()


def strip_comments(lines):
    """Code part of each line, block and line comments removed (strings kept)."""
    out = []
    in_block = False
    for raw in lines:
        code = ""
        i = 0
        in_str = False
        while i < len(raw):
            if in_block:
                j = raw.find("*/", i)
                if j < 0:
                    i = len(raw)
                else:
                    in_block = False
                    i = j + 2
                continue
            c = raw[i]
            if in_str:
                code += c
                if c == '"' and raw[i - 1] != "\\":
                    in_str = False
                i += 1
                continue
            if c == '"':
                in_str = True
                code += c
                i += 1
                continue
            if raw.startswith("//", i):
                break
            if raw.startswith("/*", i):
                in_block = True
                i += 2
                continue
            code += c
            i += 1
        out.append(code.rstrip())
    return out


def candidates(path, text):
    raw = text.split("\n")
    code = strip_comments(raw)
    result = []
    in_header = False      # module parameter and port list
    in_inst = False        # instance parameter and port connections
    in_decl_body = 0       # depth of typedef enum/struct braces
    in_func_hdr = False    # function header spanning lines
    for n, line in enumerate(code):
        s = line.strip()
        if not s:
            continue
        if in_header:
            if re.search(r"\)\s*;\s*$", s):
                in_header = False
            continue
        if re.match(r"^module\b", s):
            in_header = not re.search(r"\)\s*;\s*$", s)
            continue
        if in_decl_body:
            in_decl_body += s.count("{") - s.count("}")
            continue
        if re.match(r"^typedef\b", s) and "{" in s:
            in_decl_body = s.count("{") - s.count("}")
            continue
        if in_func_hdr:
            if s.endswith(";"):
                in_func_hdr = False
            continue
        if re.match(r"^function\b", s):
            in_func_hdr = not s.endswith(";")
            continue
        if in_inst:
            if re.search(r"\)\s*;\s*$", s):
                in_inst = False
            continue
        # instance: "name #(" or "name u_x (" or ") u_x ("
        if re.match(r"^[A-Za-z_]\w*\s*#\s*\($", s) or \
           re.match(r"^[A-Za-z_]\w*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])?\s*\($", s) or \
           re.match(r"^\)\s*[A-Za-z_]\w*(\s*\[[^\]]*\])?\s*\($", s):
            in_inst = True
            continue
        if s.startswith("`") or s.startswith("."):
            continue
        if DECL_KW.match(s) or USER_DECL.match(s):
            continue
        if LOOP_HDR.match(s):
            continue
        if re.search(r"\bbegin\s*:\s*g_\w*$", s):
            continue
        if re.match(r"^(assign\s+)?unused\w*\s*=", s):
            continue
        if "$error" in s or "$fatal" in s or "$warning" in s or "$info" in s:
            continue
        if re.search(r"\bif\s*\(", s):
            nxt = next((c.strip() for c in code[n + 1:] if c.strip()), "")
            if "$error" in nxt or "$fatal" in nxt:
                continue
        if not LOGIC_TOKEN.search(s):
            continue
        result.append((n + 1, raw[n].rstrip()))
    return result


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    ap.add_argument("--rev", help="git revision to read the RTL from (default: working tree)")
    args = ap.parse_args()
    for path in list_files(args.rev):
        for n, text in candidates(path, read_text(path, args.rev)):
            sys.stdout.write(f"{path}:{n}\t{text}\n")


if __name__ == "__main__":
    main()
