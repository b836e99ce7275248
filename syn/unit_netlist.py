#!/usr/bin/env python3
"""One unit's module out of the aeg_top netlist, standing alone.

usage: unit_netlist.py NETLIST UNIT OUT [REFERENCE]

Synthesis may give a kept unit ports that the rtl lacks (_port0_ ..). An added
input that the top ties to a constant becomes that constant inside the module,
and an added output becomes a plain wire. Any other added input carries logic
of another unit, so the unit cannot be checked alone and the script fails.
Input bits of the reference that synthesis dropped are added back unread, and
output bits that it dropped are listed in OUT.removed.
"""
import re
import sys

TIE = {"TIEHIx1_ASAP7_75t_R": "1'b1", "TIELOx1_ASAP7_75t_R": "1'b0"}


def module_text(text, name):
    match = re.search(r"^module " + re.escape(name) + r"\s*\(.*?^endmodule\b", text, re.S | re.M)
    if not match:
        sys.exit(f"no module {name}")
    return match.group(0)


def port_bits(text):
    bits = {}
    for kind, width, name in re.findall(r"^\s*(input|output)\s+(?:wire\s+)?(\[[^\]]+\])?\s*(\\\S+|\w+)\s*[;,]",
                                        text, re.M):
        name = name.lstrip("\\")
        if width:
            high, low = map(int, width[1:-1].split(":"))
            for index in range(min(high, low), max(high, low) + 1):
                bits[f"{name}[{index}]"] = (kind, name, True)
        else:
            bits[name] = (kind, name, False)
    return bits


def main():
    if len(sys.argv) not in (4, 5):
        sys.exit(__doc__)
    path, unit, out = sys.argv[1:4]
    text = open(path).read()
    body = module_text(text, unit)
    top = module_text(text, "aeg_top") if unit != "aeg_top" and re.search(r"^module aeg_top\s*\(", text, re.M) else ""

    # constants of the top
    constants = {}
    for cell, value in TIE.items():
        for net in re.findall(r"^  " + cell + r" \S+ \(\s*\.\w+\((\S+?)\)\s*\);", top, re.M):
            constants[net] = value

    added = {}
    if top:
        instance = re.search(r"^  " + unit + r" \S+ \((.*?)\n  \);", top, re.S | re.M)
        if not instance:
            sys.exit(f"no instance of {unit} in aeg_top")
        added = dict(re.findall(r"\.(_port\d+_)\((\S+?)\)", instance.group(1)))

    directions = dict((name, kind) for kind, name in
                      re.findall(r"^  (input|output)\s+(_port\d+_);", body, re.M))
    head, rest = body.split(");\n", 1)
    unresolved = []
    for port, kind in sorted(directions.items()):
        net = added.get(port)
        if kind == "input" and net not in constants:
            unresolved.append(f"{port} ({net})")
            continue
        head = re.sub(r"\b" + port + r"\b,?", "", head)
        rest = re.sub(r"^  (input|output)\s+" + port + ";\n", "", rest, flags=re.M)
        rest = re.sub(r"^  wire " + port + ";\n", "", rest, flags=re.M)
        if kind == "input":
            rest = f"  wire {port} = {constants[net]};\n" + rest
            print(f"{unit}: input {port} tied to {constants[net]} by the top")
        else:
            rest = f"  wire {port};\n" + rest
            print(f"{unit}: output {port} dropped")
    head = re.sub(r",\s*$", "", head.rstrip())
    body = head + ");\n" + rest
    if unresolved:
        print(f"{unit}: {len(unresolved)} added inputs carry logic of other units: " + " ".join(unresolved[:20]),
              file=sys.stderr)
        sys.exit(1)

    removed = []
    if len(sys.argv) == 5:
        golden = port_bits(module_text(open(sys.argv[4]).read(), unit))
        candidate = port_bits(body)
        head, rest = body.split(");\n", 1)
        for bit, (kind, name, _) in golden.items():
            if bit in candidate or (name in candidate and candidate[name][0] == kind):
                continue
            if kind == "input":
                escaped = "\\" + bit + " " if "[" in bit else bit
                head += ", " + escaped
                rest = f"  input {escaped};\n" + rest
            else:
                removed.append(bit)
        body = head + ");\n" + rest
        print(f"{unit}: {len(removed)} output bits of the rtl are not in the netlist")
    with open(out + ".removed", "w") as handle:
        handle.write("".join(bit + "\n" for bit in removed))
    with open(out, "w") as handle:
        handle.write(body + "\n")


if __name__ == "__main__":
    main()
