#!/usr/bin/env python3
"""Benches for gate-level runs of the aeg_top netlist.

usage: bench.py shadow ROOT OUT    top bench with the netlist and an rtl shadow
       bench.py xreset ROOT OUT    reset of the netlist from unknown values
"""
import re
import sys
from pathlib import Path

PORT = re.compile(r"^\s*(input|output)\s+wire\s*(\[[^\]]+\])?\s*(\w+)")

# control outputs that must be known once reset is released
CONTROL = re.compile(r"(_valid|_ready)$|^(irq|pready|pslverr)$")
REQUIRED = ["llc_req_ready", "llc_wb_ready", "llc_rsp_valid", "llc_snp_valid", "llc_snp_rsp_ready",
            "mem_req_valid", "mem_rsp_ready", "lnk_tx_valid", "lnk_rx_ready", "pready", "pslverr", "irq"]


def read_ports(root):
    text = (root / "rtl/top/aeg_top.v").read_text().splitlines()
    start = next(i for i, line in enumerate(text) if re.match(r"\s*module\s+aeg_top\b", line))
    header, ports = [], []
    for line in text[start:]:
        header.append(line)
        match = PORT.match(line)
        if match:
            ports.append((match.group(1), match.group(2) or "", match.group(3)))
        if line.strip().startswith(");"):
            break
    return header, ports


def control_outputs(ports):
    names = [name for kind, _, name in ports if kind == "output" and CONTROL.search(name)]
    missing = [name for name in REQUIRED if name not in names]
    if missing:
        sys.exit("control outputs missing from aeg_top: " + " ".join(missing))
    return names


def list_files(root, name):
    files = []
    for line in (root / name).read_text().splitlines():
        line = line.strip()
        if line and not line.startswith(("#", "//")):
            files.append(line)
    return files


def shadow(root, out):
    header, ports = read_ports(root)
    controls = control_outputs(ports)
    rtl_dir = out / "rtl"
    rtl_dir.mkdir(parents=True, exist_ok=True)

    # rtl copy with every module renamed, so the netlist keeps the rtl names
    sources = list_files(root, "rtl/aeg.f")
    modules = set()
    for source in sources:
        modules.update(re.findall(r"^\s*module\s+(\w+)", (root / source).read_text(), re.M))
    pattern = re.compile(r"\b(" + "|".join(sorted(modules, key=len, reverse=True)) + r")\b")
    copies = []
    for source in sources:
        text = pattern.sub(lambda m: "shadow_" + m.group(1), (root / source).read_text())
        copy = rtl_dir / Path(source).name
        copy.write_text(text)
        copies.append(str(copy))
    (out / "shadow.f").write_text("\n".join(copies) + "\n")

    # aeg_top holds the netlist, which drives the ports, and the rtl shadow, which the
    # bound monitors and the filter reads of the bench look into
    lines = header[:]
    for kind, width, name in ports:
        if kind == "output":
            lines.append(f"  wire {width} shadow_{name};")
    lines.append("")
    lines.append("  aeg_gate_top u_gate (.*);")
    lines.append("")
    connections = [f"      .{name}(shadow_{name})" for kind, _, name in ports if kind == "output"]
    lines.append("  shadow_aeg_top u_rtl (")
    lines.append(",\n".join(connections + ["      .*"]))
    lines.append("  );")
    lines.append("")
    lines.append("  // the shadow must hand over exactly when the netlist does")
    lines.append("  always @(posedge clk) begin")
    lines.append("    if (rst_n === 1'b1) begin")
    for name in controls:
        lines.append(f"      if ({name} !== shadow_{name})")
        lines.append(f"        $error(\"gate: %0t socket %0d {name} is %b, rtl %b\", $time, socket_id, "
                     f"{name}, shadow_{name});")
    lines.append("    end")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    (out / "aeg_top_gate.sv").write_text("\n".join(lines) + "\n")

    # bench copies: monitors bind to the shadow, filter and slot reads go through it
    tb_files = ["+incdir+" + str(out)]
    for header_file in sorted((root / "dv/tb").glob("*.svh")):
        (out / header_file.name).write_text(header_file.read_text().replace(".u_bridge.", ".u_bridge.u_rtl."))
    for entry in list_files(root, "dv/tb/tb.f"):
        if entry.startswith("+incdir+"):
            tb_files.append("+incdir+" + str(root / entry[len("+incdir+"):]))
            continue
        name = Path(entry).name
        text = (root / entry).read_text()
        if name == "aeg_tb_bind.sv":
            text = re.sub(r"^bind aeg_(hom|rqt)\b", r"bind shadow_aeg_\1", text, flags=re.M)
        elif name == "tb_top.sv":
            text = text.replace(".u_bridge.", ".u_bridge.u_rtl.")
        else:
            tb_files.append(str(root / entry))
            continue
        copy = out / name
        copy.write_text(text)
        tb_files.append(str(copy))
    (out / "tb.f").write_text("\n".join(tb_files) + "\n")
    print("gate: shadow compares " + " ".join(controls))


def xreset(root, out):
    header, ports = read_ports(root)
    controls = control_outputs(ports)
    out.mkdir(parents=True, exist_ok=True)
    lines = ["module tb_xreset;", "", "  logic clk = 1'b0;", "  logic rst_n = 1'b1;"]
    for kind, width, name in ports:
        if name in ("clk", "rst_n"):
            continue
        lines.append(f"  {'logic' if kind == 'input' else 'wire'} {width} {name};")
    lines.append("")
    lines.append("  aeg_top u_bridge (.*);")
    lines.append("")
    lines.append("  always #5 clk = ~clk;")
    lines.append("")
    lines.append("  // straps and valids known, every payload unknown")
    lines.append("  initial begin")
    for kind, width, name in ports:
        if kind != "input" or name in ("clk", "rst_n"):
            continue
        if name == "socket_id":
            value = "'0"
        elif name == "socket_present":
            value = "4'b0011"
        elif name.endswith("_valid") or name in ("psel", "penable"):
            value = "'0"
        elif name.endswith("_ready"):
            value = "'1"
        else:
            value = "'x"
        lines.append(f"    {name} = {value};")
    lines.append("  end")
    lines.append("")
    lines.append("  int unknown = 0;")
    lines.append("  int unknown_before = 0;")
    lines.append("  int cycles = 0;")
    lines.append("")
    lines.append("  initial begin")
    lines.append(f"    $display(\"xreset: checking {len(controls)} outputs: {' '.join(controls)}\");")
    lines.append("    // outputs that are already known ahead of reset mean the run did not start from x")
    lines.append("    @(negedge clk);")
    for name in controls:
        lines.append(f"    if ($isunknown({name})) unknown_before++;")
    lines.append("    $display(\"xreset: %0d outputs unknown ahead of reset\", unknown_before);")
    lines.append("    rst_n = 1'b0;")
    lines.append("    repeat (8) @(posedge clk);")
    lines.append("    #1 rst_n = 1'b1;")
    lines.append("    repeat (400) begin")
    lines.append("      @(negedge clk);")
    lines.append("      cycles++;")
    for name in controls:
        lines.append(f"      if ($isunknown({name})) begin")
        lines.append("        unknown++;")
        lines.append(f"        if (unknown <= 20) $display(\"xreset: {name} is %b %0d cycles after reset\", "
                     f"{name}, cycles);")
        lines.append("      end")
    lines.append("    end")
    lines.append("    if (unknown_before == 0) $error(\"FAIL xreset every output known ahead of reset\");")
    lines.append("    else if (unknown == 0) $display(\"PASS xreset outputs=%0d cycles=%0d\", "
                 f"{len(controls)}, cycles);")
    lines.append("    else $error(\"FAIL xreset unknown=%0d cycles=%0d\", unknown, cycles);")
    lines.append("    $finish;")
    lines.append("  end")
    lines.append("")
    lines.append("endmodule")
    (out / "tb_xreset.sv").write_text("\n".join(lines) + "\n")


def main():
    if len(sys.argv) != 4 or sys.argv[1] not in ("shadow", "xreset"):
        sys.exit(__doc__)
    root, out = Path(sys.argv[2]).resolve(), Path(sys.argv[3]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    if sys.argv[1] == "shadow":
        shadow(root, out)
    else:
        xreset(root, out)


if __name__ == "__main__":
    main()
