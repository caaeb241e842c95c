#!/usr/bin/env python3
"""Bit ranges of the fields of a top module's packed-struct ports, from the elaborated design, for
the port budgets of syn/wk_unit_budget.tcl. slang elaborates the flow's sources (the
configuration's file list) with the unit as top; each port whose type is a packed struct is
walked field by field (nested structs too), and a second elaboration of a probe module gives
$bits of the struct and of every field as slang computes them. Offsets follow the language's
rule for packed structs (the first field at the most significant end, the fields adjacent); a
struct whose fields do not add up to its $bits fails. Prints one line per port and field:
  <port> <field, dotted; "-" for the whole port> <msb> <lsb>

  wk_port_fields.py --top MODULE FILE...
"""
import argparse
import json
import os
import re
import subprocess
import sys
import tempfile

ALIAS_REF = re.compile(r"^(\d+) (\w+::\w+)$")


class FieldError(Exception):
    pass


def elaborate(files, top, out):
    cmd = ["slang", "--top", top, "--ast-json", out, "--quiet"] + files
    r = subprocess.run(cmd, capture_output=True, text=True)
    if r.returncode != 0:
        raise FieldError(f"slang failed on {top}:\n{r.stdout}{r.stderr}")
    with open(out) as f:
        return json.load(f)


def walk(node, visit):
    if isinstance(node, dict):
        visit(node)
        for v in node.values():
            walk(v, visit)
    elif isinstance(node, list):
        for v in node:
            walk(v, visit)


def top_body(design, top):
    for m in design["design"]["members"]:
        if m.get("kind") == "Instance" and m.get("name") == top:
            return m["body"]["members"]
    raise FieldError(f"no top instance {top}")


def struct_members(target):
    """Members of 'struct packed{<type> <name>;...}<name>' as (type, name), or None."""
    if not target.startswith("struct packed{"):
        return None
    depth, body = 0, None
    for i, c in enumerate(target):
        if c == "{":
            depth += 1
        elif c == "}":
            depth -= 1
            if depth == 0:
                body = target[len("struct packed{"):i]
                break
    members, depth, start = [], 0, 0
    for i, c in enumerate(body):
        depth += {"{": 1, "}": -1}.get(c, 0)
        if c == ";" and depth == 0:
            typ, _, name = body[start:i].rpartition(" ")
            members.append((typ, name))
            start = i + 1
    return members


def fields(typ, aliases, prefix):
    """Dotted field paths of a struct type, depth first, with each member's own list."""
    m = ALIAS_REF.match(typ)
    if not m or m.group(1) not in aliases:
        return None
    members = struct_members(aliases[m.group(1)])
    if members is None:
        return None
    return [(prefix + name, fields(t, aliases, prefix + name + ".")) for t, name in members]


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--top", required=True)
    ap.add_argument("files", nargs="+")
    args = ap.parse_args()
    with tempfile.TemporaryDirectory() as tmp:
        design = elaborate(args.files, args.top, os.path.join(tmp, "top.json"))
        aliases = {}
        walk(design, lambda n: aliases.__setitem__(str(n["addr"]), n["target"])
             if n.get("kind") == "TypeAlias" else None)
        ports = {}
        for m in top_body(design, args.top):
            if m.get("kind") == "Port":
                tree = fields(m["type"], aliases, "")
                if tree is not None:
                    ports[m["name"]] = (ALIAS_REF.match(m["type"]).group(2), tree)
        if not ports:
            return 0
        # Probe: $bits of every struct port's type and of each field of a zero constant.
        lines, names = ["module wk_field_probe;"], []

        def probe(port, tree):
            for path, sub in tree:
                names.append((port, path))
                lines.append(f"  localparam int unsigned W{len(names)} = $bits(Z_{port}.{path});")
                if sub:
                    probe(port, sub)

        for port, (typ, tree) in ports.items():
            lines.append(f"  localparam {typ} Z_{port} = '0;")
            names.append((port, "-"))
            lines.append(f"  localparam int unsigned W{len(names)} = $bits({typ});")
            probe(port, tree)
        lines.append("endmodule")
        probe_sv = os.path.join(tmp, "wk_field_probe.sv")
        with open(probe_sv, "w") as f:
            f.write("\n".join(lines) + "\n")
        widths = {}
        for m in top_body(elaborate(args.files + [probe_sv], "wk_field_probe",
                                    os.path.join(tmp, "probe.json")), "wk_field_probe"):
            if m.get("kind") == "Parameter" and m["name"].startswith("W"):
                widths[names[int(m["name"][1:]) - 1]] = int(m["value"].split("'d")[1])

    def place(port, tree, msb):
        for path, sub in tree:
            w = widths[(port, path)]
            print(f"{port} {path} {msb} {msb - w + 1}")
            if sub:
                if sum(widths[(port, p)] for p, _ in sub) != w:
                    raise FieldError(f"{port}.{path}: fields do not add up to {w} bits")
                place(port, sub, msb)
            msb -= w

    for port, (_, tree) in ports.items():
        w = widths[(port, "-")]
        if sum(widths[(port, p)] for p, _ in tree) != w:
            raise FieldError(f"{port}: fields do not add up to {w} bits")
        print(f"{port} - {w - 1} 0")
        place(port, tree, w - 1)
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except FieldError as e:
        print(f"wk_port_fields.py: {e}", file=sys.stderr)
        sys.exit(1)
