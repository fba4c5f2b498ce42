#!/usr/bin/env python3
"""ib_nl_xtrace.py: where an unknown of the netlist simulation comes from, and whether the
netlist's logic needs it (analysis of make netlist-test; doc/implementation.rst, Netlist tests).

  ib_nl_xtrace.py <netlist.v> <snapshot.vcd> <net> [<out.v>]

<snapshot.vcd> holds the value of every net of the flat netlist at one instant (ib_nl_tb with
+DUMP_CYCLE). From <net> (a net of the netlist, e.g. a RAM macro's address bit, unknown in the
snapshot) the script walks back through the cells whose outputs are unknown (functions from the
ASAP7 liberty files of $FLOW_HOME) to the unknown registers, inputs and RAM outputs it depends
on, prints them, and evaluates the cone on 4,096 random assignments of those sources with every
known net at its snapshot value; with <out.v> it writes the cone as a Verilog module (sources as
inputs, knowns as constants) for a proof with Yosys' sat -prove. The first cells, in topological
order, whose output is unknown in the simulation but constant in every assignment are printed:
where the gates lose the known value that their function has.
"""
import glob
import gzip
import os
import random
import re
import sys

LIB_GLOBS = ["asap7sc7p5t_*_RVT_TT_nldm_2*.lib*"]


def liberty_functions():
    """cell -> {output pin: function string} of the ASAP7 RVT cells."""
    home = os.environ.get("FLOW_HOME")
    if not home:
        sys.exit("ib_nl_xtrace: FLOW_HOME is not set")
    funcs = {}
    files = []
    for g in LIB_GLOBS:
        files += glob.glob(os.path.join(home, "platforms/asap7/lib/NLDM", g))
    if not files:
        sys.exit("ib_nl_xtrace: no liberty files under FLOW_HOME")
    for f in files:
        opener = gzip.open if f.endswith(".gz") else open
        cell = pin = None
        with opener(f, "rt") as fh:
            for line in fh:
                m = re.match(r"\s*cell\s*\((\S+)\)", line)
                if m:
                    cell, pin = m.group(1), None
                    funcs.setdefault(cell, {})
                    continue
                m = re.match(r"\s*pin\s*\((\S+)\)", line)
                if m:
                    pin = m.group(1)
                    continue
                m = re.match(r'\s*function\s*:\s*"(.*)"', line)
                if m and cell and pin:
                    funcs[cell][pin] = m.group(1)
    return funcs


def py_expr(func):
    """Liberty function to a Python expression on ints (bit-parallel); m is the all-ones mask."""
    e = func.replace("!", "~").replace("*", "&").replace("+", "|")
    return re.sub(r"\b([A-Za-z_][A-Za-z0-9_]*)\b", r"v['\1']", e)


def v_expr(func, pins):
    e = func.replace("!", "~").replace("*", "&").replace("+", "|")
    return re.sub(r"\b([A-Za-z_][A-Za-z0-9_]*)\b", lambda m: pins[m.group(1)], e)


TOKEN = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*(?:\s*\[\d+\])?|\d+'[hbd][0-9a-fA-FxXzZ]+")


def net_key(tok):
    tok = tok.strip()
    if tok.startswith("\\"):
        return tok[1:]
    return re.sub(r"\s+", "", tok)


def parse_netlist(path):
    """(cells, drivers, assigns): cells[name] = (type, {pin: net expr}); drivers[net] = (cell,
    pin); assigns[lhs] = rhs (bit-level)."""
    text = open(path).read()
    text = re.sub(r"\(\*.*?\*\)", "", text)
    cells = {}
    assigns = {}
    for m in re.finditer(r"^\s*assign\s+(.+?)\s*=\s*(.+?)\s*;", text, re.M):
        assigns[net_key(m.group(1))] = net_key(m.group(2))
    inst = re.compile(r"^\s*([A-Za-z0-9_]+)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\((.*?)\);",
                      re.M | re.S)
    for m in inst.finditer(text):
        typ, name, body = m.group(1), net_key(m.group(2)), m.group(3)
        if typ in ("module", "wire", "input", "output", "assign", "reg"):
            continue
        pins = {}
        for pm in re.finditer(r"\.(\w+)\s*\((.*?)\)\s*(?:,|$)", body, re.S):
            pins[pm.group(1)] = pm.group(2).strip()
        cells[name] = (typ, pins)
    return cells, assigns


def parse_vcd(path):
    """net name -> value char ('0', '1', 'x', 'z') of the first value section."""
    ids = {}
    vals = {}
    with open(path) as fh:
        for line in fh:
            if line.startswith("$var"):
                parts = line.split()
                width, code, name = int(parts[2]), parts[3], parts[4]
                rng = parts[5] if len(parts) > 6 and parts[5].startswith("[") else None
                ids.setdefault(code, []).append((name, width, rng))
            elif line.startswith("$enddefinitions"):
                break
        for line in fh:
            line = line.strip()
            if not line or line.startswith("$") or line.startswith("#"):
                if line.startswith("#") and vals:
                    break
                continue
            if line[0] in "01xzXZ":
                val, code = line[0].lower(), line[1:]
                bits = [val]
            elif line[0] == "b":
                bv, code = line[1:].split()
                bits = list(bv.lower())
            else:
                continue
            for name, width, rng in ids.get(code, []):
                name = net_key(name)
                if width == 1 and rng is None:
                    vals[name] = bits[-1]
                    continue
                pad = bits[0] if bits[0] in "xz" else "0"
                full = [pad] * (width - len(bits)) + bits
                hi, lo = [int(x) for x in rng.strip("[]").split(":")]
                for i in range(width):
                    idx = hi - i if hi >= lo else hi + i
                    vals[f"{name}[{idx}]"] = full[i]
    return vals


def main():
    if len(sys.argv) < 4:
        sys.exit(__doc__)
    netlist, vcd, target = sys.argv[1], sys.argv[2], sys.argv[3]
    out_v = sys.argv[4] if len(sys.argv) > 4 else None
    funcs = liberty_functions()
    cells, assigns = parse_netlist(netlist)
    # Combinational outputs only: a function naming no pin of the cell (a register's state, a
    # clock gate's latch) makes its net a source.
    drivers = {}
    for name, (typ, pins) in cells.items():
        outs = funcs.get(typ, {})
        for pin, net in pins.items():
            if pin in outs and all(p in pins for p in re.findall(r"[A-Za-z_]\w*", outs[pin])):
                drivers[net_key(net)] = (name, pin)
    vals = parse_vcd(vcd)

    def value(net):
        net = net_key(net)
        m = re.fullmatch(r"\d+'([hbd])([0-9a-fA-F]+)", net)
        if m:
            return str(int(m.group(2), 16 if m.group(1) == "h" else 2 if m.group(1) == "b" else 10) & 1)
        return vals.get(net, "?")

    # Walk back over unknown nets.
    sources = []
    order = []
    seen = set()

    def visit(net):
        net = net_key(net)
        if net in seen:
            return
        seen.add(net)
        v = value(net)
        if v in "01":
            return
        if net in assigns:
            visit(assigns[net])
            order.append(("assign", net))
            return
        drv = drivers.get(net)
        if drv is None:
            sources.append((net, v, "no combinational driver (register, input or RAM output)"))
            return
        cname, pin = drv
        typ, pins = cells[cname]
        for ipin, inet in pins.items():
            if ipin != pin and ipin in re.findall(r"[A-Za-z_]\w*", funcs[typ][pin]):
                visit(inet)
        order.append(("cell", net))

    if value(target) in "01":
        print(f"{target}: known ({value(target)}) in the snapshot")
        return
    visit(target)
    print(f"{target}: {value(target)}; {len(order)} unknown nets in its cone, "
          f"{len(sources)} unknown sources:")
    for net, v, why in sources:
        print(f"  source {net} = {v} ({why})")

    # Bit-parallel evaluation on random assignments of the sources.
    width = 4096
    mask = (1 << width) - 1
    rnd = random.Random(1)
    word = {}
    for net, _, _ in sources:
        word[net] = rnd.getrandbits(width)

    def wval(net):
        net = net_key(net)
        if net in word:
            return word[net]
        v = value(net)
        if v == "1":
            return mask
        if v == "0":
            return 0
        raise KeyError(net)

    first_const = []
    for kind, net in order:
        if kind == "assign":
            word[net] = wval(assigns[net])
            continue
        cname, pin = drivers[net]
        typ, pins = cells[cname]
        env = {}
        for p in re.findall(r"[A-Za-z_]\w*", funcs[typ][pin]):
            env[p] = wval(pins[p])
        word[net] = eval(py_expr(funcs[typ][pin]), {}, {"v": env}) & mask
        if word[net] in (0, mask):
            xin = [p for p in env if value(pins[p]) not in "01"]
            if not any(value(pins[p]) not in "01" and word[net_key(pins[p])] in (0, mask)
                       for p in xin):
                first_const.append((cname, typ, pin, net, xin, word[net] == mask))
    res = word[net_key(target)]
    if res in (0, mask):
        print(f"{target}: {1 if res == mask else 0} in all {width} assignments of the sources")
    else:
        print(f"{target}: 0 in {width - bin(res).count('1')} and 1 in {bin(res).count('1')} of "
              f"{width} assignments: the unknown is a real dependence")
    for cname, typ, pin, net, xin, one in first_const[:10]:
        ins = ", ".join(f"{p}={value(cells[cname][1][p])}" for p in cells[cname][1]
                        if p in re.findall(r"[A-Za-z_]\w*", funcs[typ][pin]))
        print(f"  constant {int(one)} behind unknown inputs: {typ} {cname} ({ins}) -> {net}")

    if out_v:
        ids = {net: f"s[{i}]" for i, (net, _, _) in enumerate(sources)}
        lines = [f"module ib_nl_cone (input logic [{max(len(sources), 1) - 1}:0] s, "
                 "output logic y);"]
        wires = {}
        for i, (kind, net) in enumerate(order):
            wires[net] = f"w{i}"
            lines.append(f"  logic w{i};")

        def vref(n):
            n = net_key(n)
            if n in ids:
                return ids[n]
            if n in wires:
                return wires[n]
            return "1'b1" if value(n) == "1" else "1'b0"

        for kind, net in order:
            if kind == "assign":
                lines.append(f"  assign {wires[net]} = {vref(assigns[net])};")
                continue
            cname, pin = drivers[net]
            typ, pins = cells[cname]
            lines.append(f"  assign {wires[net]} = {v_expr(funcs[typ][pin], {p: vref(n) for p, n in pins.items()})};  // {typ} {cname}")
        lines.append(f"  assign y = {wires[net_key(target)]};")
        lines.append("endmodule")
        with open(out_v, "w") as fh:
            fh.write("\n".join(lines) + "\n")
        print(f"cone written to {out_v} (y expected {1 if res == mask else 0})")


if __name__ == "__main__":
    main()
