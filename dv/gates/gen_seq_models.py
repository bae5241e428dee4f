#!/usr/bin/env python3
"""Flop and latch models of the kit's sequential cells for the Verilator gate-level build.

  gen_seq_models.py models LIBERTY OUT [SUFFIX]
      One Verilog module per flop or latch cell of the Liberty file (the SEQ library), written
      from the cell's pin directions, its output pin functions and its ff or latch group
      (clocked_on, next_state, clear, preset, clear_preset_var1; data_in, enable): an
      edge-triggered process with non-blocking assignments (asynchronous clear and preset as
      edges of the process, clear_preset_var1 when both are active), or a level-sensitive
      latch. SUFFIX, when given, is appended to each module name (for the comparison below).
      A cell whose functions use an operator other than ! & * | + ^ and parentheses, or
      that has a statetable, no ff or latch group, a latch with clear or preset, or a
      second state variable on an output, is left out; a netlist that uses it does not build.

  gen_seq_models.py tb LIBERTY OUT SUFFIX
      An Icarus Verilog testbench (module tb_seq_models) that drives each modelled cell of
      the kit (its Verilog model) and its model (SUFFIX) with the same random inputs, one
      input changing at a time, clear and preset never active together, and compares the
      outputs after every change wherever the kit's output is known. It prints one line per
      cell (changes, samples compared, mismatches) and SEQ MODELS PASSED or FAILED.

  gen_seq_models.py chain LIBERTY OUT
      A testbench (module tb_seq_chain, for Verilator and Icarus) with, per modelled flop
      cell, three instances in a chain, each output to the next D through the kit's BUFx2 or
      INVx1 (whichever keeps the value), the other inputs tied from registers so that the
      cell loads D (clear and preset inactive, scan enable off; the first asynchronous input
      pulsed once at the start): random data at the first D, each stage's
      value compared after every active clock edge with a shift register one stage a cycle.
      Read with the cell models under test and the kit's INVBUF models; it prints one line
      per cell and SEQ CHAIN PASSED or FAILED.

Why: Verilator 5.052 simulates the kit's edge-sensitive UDP tables with a race: a flop whose
D is driven, through gates only, by another flop of the asynchronous set/reset kind
(DFFASRHQNx1) can take that flop's new value at the same clock edge.
"""
import random
import re
import sys

NAME = re.compile(r"[A-Za-z0-9_.\[\]]+")
EXPR_TOKEN = re.compile(r"\s*([A-Za-z_][A-Za-z0-9_]*|[!&*|+^()])")


def skip_ws(text, pos):
    while pos < len(text):
        if text.startswith("/*", pos):
            end = text.find("*/", pos + 2)
            pos = len(text) if end < 0 else end + 2
        elif text[pos] == "\\" or text[pos].isspace():
            pos += 1
        else:
            break
    return pos


def read_until(text, pos, close):
    """The text up to the close character outside quotes, and the position after it."""
    out = []
    quoted = False
    while pos < len(text):
        c = text[pos]
        if c == '"':
            quoted = not quoted
        elif c == close and not quoted:
            return "".join(out), pos + 1
        out.append(c)
        pos += 1
    sys.exit("gen_seq_models.py: unterminated Liberty statement")


def parse_body(text, pos):
    """Statements of a group body up to its closing brace: [(kind, name, args, value)]."""
    items = []
    while True:
        pos = skip_ws(text, pos)
        if pos >= len(text) or text[pos] == "}":
            return items, pos + 1
        m = NAME.match(text, pos)
        if not m:
            pos += 1
            continue
        name = m.group(0)
        pos = skip_ws(text, m.end())
        if pos < len(text) and text[pos] == ":":
            value, pos = read_until(text, pos + 1, ";")
            items.append(("attr", name, None, value.strip().strip('"')))
        elif pos < len(text) and text[pos] == "(":
            args, pos = read_until(text, pos + 1, ")")
            pos = skip_ws(text, pos)
            if pos < len(text) and text[pos] == "{":
                body, pos = parse_body(text, pos + 1)
                items.append(("group", name, args.strip(), body))
            else:
                if pos < len(text) and text[pos] == ";":
                    pos += 1
                items.append(("cattr", name, args.strip(), None))
        else:
            pos += 1


def attrs(body):
    return {n: v for k, n, _, v in body if k == "attr"}


def expr(text, names):
    """The Liberty function as a Verilog expression over the given names, or None."""
    out = []
    pos = 0
    text = text.strip()
    while pos < len(text):
        m = EXPR_TOKEN.match(text, pos)
        if not m:
            return None
        tok = m.group(1)
        pos = m.end()
        if tok[0].isalpha() or tok[0] == "_":
            if tok not in names:
                return None
            out.append(tok)
        else:
            out.append({"*": "&", "+": "|"}.get(tok, tok))
    return " ".join(out) if out else None


def cells(lib):
    with open(lib) as f:
        text = f.read()
    top, _ = parse_body(text, 0)
    library = [i for i in top if i[0] == "group" and i[1] == "library"]
    if not library:
        sys.exit(f"gen_seq_models.py: no library group in {lib}")
    for kind, name, args, body in library[0][3]:
        if kind == "group" and name == "cell":
            yield args.strip('"'), body


def model(cell, body, suffix):
    """The Verilog text of one cell's model, or None when it cannot be modelled."""
    pins = []
    funcs = {}
    state = [i for i in body if i[0] == "group" and i[1] in ("ff", "latch")]
    if len(state) != 1 or any(i[1] == "statetable" for i in body if i[0] == "group"):
        return None
    for kind, name, args, sub in body:
        if kind == "group" and name == "pin":
            a = attrs(sub)
            pins.append((args.strip('"'), a.get("direction")))
            if a.get("direction") == "output":
                funcs[args.strip('"')] = a.get("function")
    inputs = [p for p, d in pins if d == "input"]
    outputs = [p for p, d in pins if d == "output"]
    _, kind, args, sub = state[0]
    var = [v.strip() for v in args.split(",")]
    a = attrs(sub)
    lines = [f"module {cell}{suffix} ({', '.join(p for p, _ in pins)});"]
    lines += [f"  input {p};" for p in inputs]
    lines += [f"  output {p};" for p in outputs]
    lines.append(f"  reg {var[0]};")
    for p in outputs:
        f = expr(funcs.get(p) or "", inputs + var[:1])
        if f is None:
            return None
        lines.append(f"  assign {p} = {f};")
    if kind == "ff":
        ck = expr(a.get("clocked_on", ""), inputs)
        nxt = expr(a.get("next_state", ""), inputs + var[:1])
        if ck is None or nxt is None:
            return None
        lines.append(f"  wire ebt_ck = {ck};")
        events = ["posedge ebt_ck"]
        branches = []
        clr = expr(a["clear"], inputs) if "clear" in a else ""
        pre = expr(a["preset"], inputs) if "preset" in a else ""
        if clr is None or pre is None:
            return None
        if clr:
            lines.append(f"  wire ebt_clr = {clr};")
            events.append("posedge ebt_clr")
        if pre:
            lines.append(f"  wire ebt_pre = {pre};")
            events.append("posedge ebt_pre")
        if clr and pre:
            both = {"L": "1'b0", "H": "1'b1", "N": var[0], "T": f"!{var[0]}", "X": "1'bx"}
            v = both.get(a.get("clear_preset_var1", "X"), "1'bx")
            branches.append(f"if (ebt_clr && ebt_pre) {var[0]} <= {v};")
        if clr:
            branches.append(f"if (ebt_clr) {var[0]} <= 1'b0;")
        if pre:
            branches.append(f"if (ebt_pre) {var[0]} <= 1'b1;")
        branches.append(f"{var[0]} <= {nxt};")
        lines.append(f"  always @({' or '.join(events)})")
        lines.append("    " + "\n    else ".join(branches))
    else:
        if "clear" in a or "preset" in a:
            return None
        en = expr(a.get("enable", ""), inputs)
        d = expr(a.get("data_in", ""), inputs)
        if en is None or d is None:
            return None
        lines.append(f"  always_latch if ({en}) {var[0]} <= {d};")
    lines.append("endmodule")
    return "\n".join(lines), inputs, outputs, a, kind


def header(lib, what):
    return [f"// Generated by dv/gates/gen_seq_models.py ({what}) from {lib.split('/')[-1]};",
            "// do not edit.", "`timescale 1ns / 1ps"]


def write_models(lib, out, suffix):
    text = header(lib, "models")
    n = 0
    for cell, body in cells(lib):
        m = model(cell, body, suffix)
        if m:
            text.append(m[0])
            n += 1
    if n == 0:
        sys.exit(f"gen_seq_models.py: no flop or latch cell modelled from {lib}")
    with open(out, "w") as f:
        f.write("\n".join(text) + "\n")
    print(f"gen_seq_models.py: {n} cells modelled")


def write_tb(lib, out, suffix):
    rng = random.Random(1)
    lines = header(lib, "tb") + ["module tb_seq_models;", "  integer errors = 0;"]
    body = []
    for i, (cell, cbody) in enumerate(cells(lib)):
        m = model(cell, cbody, suffix)
        if not m:
            continue
        _, inputs, outputs, a, kind = m
        clr = a.get("clear", "").replace("!", "")
        pre = a.get("preset", "").replace("!", "")
        lines += [f"  reg c{i}_{p} = 1'b{'1' if p in (clr, pre) else '0'};" for p in inputs]
        lines += [f"  wire c{i}_kit_{p};" for p in outputs]
        lines += [f"  wire c{i}_mod_{p};" for p in outputs]
        lines += [f"  integer c{i}_cmp = 0;", f"  integer c{i}_bad = 0;"]
        for tag, name in (("kit", cell), ("mod", cell + suffix)):
            conns = [f".{p}(c{i}_{p})" for p in inputs] + [f".{p}(c{i}_{tag}_{p})" for p in outputs]
            lines.append(f"  {name} u_{tag}_{i} ({', '.join(conns)});")
        steps = []
        for _ in range(3000):
            p = rng.choice(inputs)
            v = rng.randint(0, 1)
            cond = ""
            # Asynchronous inputs are active low here; keep clear and preset apart.
            if clr and pre and p in (clr, pre):
                other = pre if p == clr else clr
                cond = f"if ({v} || c{i}_{other}) "
            steps.append(f"    #1 {cond}c{i}_{p} = 1'b{v};")
            checks = " ".join(
                f"if (c{i}_kit_{o} !== 1'bx) begin c{i}_cmp = c{i}_cmp + 1; "
                f"if (c{i}_kit_{o} !== c{i}_mod_{o}) c{i}_bad = c{i}_bad + 1; end"
                for o in outputs)
            steps.append(f"    #0.5 {checks}")
        body.append((i, cell, steps))
    if not body:
        sys.exit(f"gen_seq_models.py: no flop or latch cell modelled from {lib}")
    lines.append("  initial begin")
    lines.append("    fork")
    for i, cell, steps in body:
        lines.append("      begin")
        lines += ["  " + s for s in steps]
        lines.append(f"        $display(\"{cell}: 3000 changes, %0d samples compared, %0d "
                     f"mismatches\", c{i}_cmp, c{i}_bad);")
        lines.append(f"        if (c{i}_bad != 0 || c{i}_cmp < 1000) errors = errors + 1;")
        lines.append("      end")
    lines.append("    join")
    lines.append("    if (errors == 0) $display(\"SEQ MODELS PASSED\");")
    lines.append("    else $display(\"SEQ MODELS FAILED\");")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("endmodule")
    with open(out, "w") as f:
        f.write("\n".join(lines) + "\n")


def py_eval(text, env):
    """The Liberty function's value (0 or 1) for the pin values in env."""
    e = expr(text, list(env))
    e = e.replace("!", " not ").replace("&", " and ").replace("|", " or ").replace("^", " != ")
    return int(bool(eval(e, {}, dict(env))))


def chain_cell(cell, body):
    """(clock pin, active edge, tied inputs, output, keeps value, asynchronous inputs) or
    None."""
    m = model(cell, body, "")
    if not m or m[4] != "ff":
        return None
    _, inputs, outputs, a, _ = m
    ck = a["clocked_on"].replace("!", "").strip()
    if ck not in inputs or "D" not in inputs or len(outputs) != 1:
        return None
    edge = "negedge" if a["clocked_on"].strip().startswith("!") else "posedge"
    state = [i for i in body if i[0] == "group" and i[1] == "ff"][0][2].split(",")[0].strip()
    func = [attrs(b) for k, n, _, b in body if k == "group" and n == "pin"
            and attrs(b).get("direction") == "output"][0]["function"]
    others = [p for p in inputs if p not in (ck, "D")]
    for bits in range(1 << len(others)):
        tie = {p: (bits >> j) & 1 for j, p in enumerate(others)}
        ok = True
        outs = []
        for d in (0, 1):
            env = dict(tie, D=d, **{ck: 0})
            if any(py_eval(a[x], env) for x in ("clear", "preset") if x in a):
                ok = False
            ns = py_eval(a["next_state"], dict(env, **{state: 0}))
            outs.append(py_eval(func, {state: ns}))
        if ok and outs in ([0, 1], [1, 0]):
            asyn = [p for p in others
                    if any(re.search(r"\b" + p + r"\b", a.get(x, "")) for x in ("clear", "preset"))]
            return ck, edge, tie, outputs[0], outs == [0, 1], asyn
    return None


def write_chain(lib, out):
    lines = header(lib, "chain") + [
        "module tb_seq_chain;",
        "  reg clk = 1'b0;",
        "  reg d = 1'b0;",
        "  integer errors = 0;",
        "  integer edges = 0;",
        "  always #1 clk = ~clk;",
    ]
    tail = []
    n = 0
    for i, (cell, body) in enumerate(cells(lib)):
        c = chain_cell(cell, body)
        if not c:
            continue
        ck, edge, tie, o, keeps, asyn = c
        n += 1
        lines += [f"  wire [3:0] c{i}_v;", f"  wire [2:0] c{i}_o;", f"  reg [3:1] c{i}_exp;",
                  f"  integer c{i}_bad = 0;", f"  integer c{i}_cmp = 0;",
                  f"  assign c{i}_v[0] = d;"]
        # Tied inputs come from registers, not constants, as in a netlist (a constant lets
        # the simulator fold the asynchronous path away); the first asynchronous input is
        # pulsed once at the start.
        lines += [f"  reg c{i}_t_{p} = 1'b{v};" for p, v in tie.items()]
        if asyn:
            p = asyn[0]
            lines.append(f"  initial begin #2.5 c{i}_t_{p} = 1'b{1 - tie[p]}; "
                         f"#2 c{i}_t_{p} = 1'b{tie[p]}; end")
        for k in range(3):
            conns = [f".{ck}(clk)", f".D(c{i}_v[{k}])", f".{o}(c{i}_o[{k}])"]
            conns += [f".{p}(c{i}_t_{p})" for p in tie]
            lines.append(f"  {cell} u{i}_{k} ({', '.join(conns)});")
            gate = "BUFx2_ASAP7_75t_R" if keeps else "INVx1_ASAP7_75t_R"
            lines.append(f"  {gate} u{i}_g{k} (.A(c{i}_o[{k}]), .Y(c{i}_v[{k + 1}]));")
        lines.append(f"  always @({edge} clk) c{i}_exp <= {{c{i}_exp[2:1], c{i}_v[0]}};")
        lines.append(f"  always @({edge} clk) begin")
        lines.append("    #0.25;")
        lines.append("    if (edges > 4) begin")
        lines.append(f"      c{i}_cmp = c{i}_cmp + 1;")
        lines.append(f"      if (c{i}_v[3:1] !== c{i}_exp) c{i}_bad = c{i}_bad + 1;")
        lines.append("    end")
        lines.append("  end")
        tail.append(f"    $display(\"{cell}: %0d edges compared, %0d mismatches\", c{i}_cmp, "
                    f"c{i}_bad);")
        tail.append(f"    if (c{i}_bad != 0 || c{i}_cmp < 100) errors = errors + 1;")
    if n == 0:
        sys.exit(f"gen_seq_models.py: no flop cell to chain from {lib}")
    lines += [
        "  always @(posedge clk) edges <= edges + 1;",
        "  initial begin",
        "    repeat (200) begin",
        "      #0.5 d = $random;",
        "      #1.5;",
        "    end",
        "    #2;",
    ]
    lines += tail
    lines += [
        "    if (errors == 0) $display(\"SEQ CHAIN PASSED\");",
        "    else $display(\"SEQ CHAIN FAILED\");",
        "    $finish;",
        "  end",
        "endmodule",
    ]
    with open(out, "w") as f:
        f.write("\n".join(lines) + "\n")


def main(argv):
    if len(argv) in (4, 5) and argv[1] == "models":
        write_models(argv[2], argv[3], argv[4] if len(argv) == 5 else "")
    elif len(argv) == 5 and argv[1] == "tb":
        write_tb(argv[2], argv[3], argv[4])
    elif len(argv) == 4 and argv[1] == "chain":
        write_chain(argv[2], argv[3])
    else:
        sys.exit(__doc__)


if __name__ == "__main__":
    main(sys.argv)
