#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

from run_gls import CELL_DIR, parse_netlist

ROOT = Path(__file__).resolve().parents[3]
TB_DIR = ROOT / "dv" / "tb" / "gls"

MODULE_LINE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(")
PARAMETER_LINE = re.compile(r"^\s*parameter\s+(.*?)\s*\b([A-Z][A-Z0-9_]*)\s*=\s*([^,/]+?)\s*,?\s*(?://.*)?$")
IMPORT_LINE = re.compile(r"^\s*import\s+[\w:*]+\s*[;,]")


def rtl_header(path, unit):
    """Package imports and parameters (type, name, default) of a unit's RTL module."""
    imports, parameters = [], []
    in_header = False
    for line in path.read_text().splitlines():
        if re.match(r"^module\s+" + re.escape(unit) + r"\b", line):
            in_header = True
            continue
        if not in_header:
            continue
        if IMPORT_LINE.match(line):
            imports.append(line.strip().rstrip(",;") + ";")
        match = PARAMETER_LINE.match(line)
        if match:
            parameters.append(match.groups())
        if re.match(r"^\s*\)?\s*\(\s*$", line):
            break
    return imports, parameters


def write_if_changed(path, text):
    """Leaves a file and its time alone when its text is the same, so make rebuilds nothing."""
    if not path.exists() or path.read_text() != text:
        path.write_text(text)


def rename_modules(source, target, unit):
    """Copies a netlist with its top renamed and its other modules prefixed by the unit name.

    Yosys names a submodule after its instance path, so the names cannot clash with each other,
    but they can clash with the RTL modules that stay in the same build.
    """
    names = {}
    with open(source) as netlist:
        for line in netlist:
            match = MODULE_LINE.match(line)
            if match:
                name = match.group(1)
                if name == unit:
                    names[name] = f"{unit}_netlist"
                else:
                    plain = re.sub(r"\W+", "_", name.lstrip("\\")).strip("_")
                    names[name] = f"{unit}_netlist_{len(names)}_{plain}"[:200]
    lines = []
    with open(source) as netlist:
        for line in netlist:
            stripped = line.lstrip()
            first = stripped.split(None, 1)[0] if stripped else ""
            if first == "module":
                name = MODULE_LINE.match(line).group(1)
                line = re.sub(r"^module\s+" + re.escape(name), lambda _: f"module {names[name]}", line)
            elif first in names:
                indent = line[:len(line) - len(stripped)]
                line = indent + names[first] + stripped[len(first):]
            elif line.count(",") > 4096:
                # Verilator stops at 40,000 tokens on a line, and a concatenation of 6,144 port bits
                # passes it.
                line = line.replace(", ", ",\n      ")
            lines.append(line)
    write_if_changed(target, "".join(lines))
    return names


def write_wrapper(path, unit, ports, imports, parameters, expected):
    """Module with the RTL name, parameters and port names around the renamed netlist."""
    lines = [f"// Netlist of {unit} behind the parameters of its RTL.", f"module {unit}"]
    lines += [f"  {line}" for line in imports]
    declared = []
    for kind, name, default in parameters:
        value = expected.get(name, default)
        declared.append((kind, name, value))
    unknown = sorted(set(expected) - {name for _, name, _ in declared})
    if unknown:
        raise ValueError(f"{unit} has no parameter {', '.join(unknown)}")
    if declared:
        lines.append("#(")
        lines.append(",\n".join(f"    parameter {kind} {name} = {value}" for kind, name, value in declared))
        lines.append(") (")
    else:
        lines.append("(")
    port_lines = []
    for name, (kind, width) in ports.items():
        vector = f" [{width - 1}:0]" if width > 1 else ""
        port_lines.append(f"    {kind} wire{vector} {name}")
    lines.append(",\n".join(port_lines))
    lines.append(");")
    lines.append("")

    if declared:
        lines.append("  // PARAMETER CHECK")
        for kind, name, value in declared:
            lines.append(f"  if ({name} != {value}) begin : g_check_{name.lower()}")
            lines.append(f"    $error(\"the {unit} netlist was synthesized with {name} = {value}\");")
            lines.append("  end")
        lines.append("")

    lines.append(f"  {unit}_netlist u_netlist (")
    lines.append(",\n".join(f"      .{name}({name})" for name in ports))
    lines.append("  );")
    lines.append("")
    lines.append("endmodule")
    write_if_changed(path, "\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, help="synthesis work folder")
    parser.add_argument("--out", required=True, help="build folder of the netlist top")
    parser.add_argument("--file-list", required=True, help="RTL file list of the build")
    parser.add_argument("--units", required=True, help="units that run as netlists")
    parser.add_argument("--params", action="append", default=[],
                        help="parameters a unit was synthesized with (unit=NAME VALUE ...)")
    args = parser.parse_args()

    work = Path(args.work)
    out = Path(args.out)
    netlist_dir = out / "netlist"
    netlist_dir.mkdir(parents=True, exist_ok=True)
    units = args.units.split()
    expected = {unit: {} for unit in units}
    for entry in args.params:
        unit, _, values = entry.partition("=")
        words = values.split()
        if unit in expected:
            expected[unit] = dict(zip(words[0::2], words[1::2]))

    rtl_files = [line.strip() for line in (ROOT / args.file_list).read_text().splitlines() if line.strip()]
    kept = list(rtl_files)
    netlist_files = []
    summary = []
    failed = False
    for unit in units:
        source = work / unit / "netlist.v"
        rtl = f"rtl/{unit}.sv"
        if not source.exists():
            summary.append(f"FAIL {unit} no netlist in {work}")
            failed = True
            continue
        if rtl not in kept:
            summary.append(f"FAIL {unit} {rtl} is not in {args.file_list}")
            failed = True
            continue
        kept.remove(rtl)
        ports, cells, _ = parse_netlist(source, unit, [])
        imports, parameters = rtl_header(ROOT / rtl, unit)
        renamed = netlist_dir / f"{unit}_netlist.v"
        rename_modules(source, renamed, unit)
        wrapper = netlist_dir / f"{unit}.sv"
        write_wrapper(wrapper, unit, ports, imports, parameters, expected[unit])
        netlist_files += [renamed, wrapper]
        summary.append(f"NETLIST {unit} cells={cells}")

    # Verilator reads the flop models of the platform, but their timing-check tables give 2.5 times
    # the C++ of a Liberty-function flop, so the flops come from msn_gls_cells.v.
    cell_files = [f for f in sorted(CELL_DIR.glob("*RVT*.v")) if "_SEQ_" not in f.name]
    cell_files += [CELL_DIR / "empty.v", TB_DIR / "msn_gls_cells.v", TB_DIR / "fakeregfile_128x64.v"]
    write_if_changed(out / "cells.f", "\n".join(str(f) for f in cell_files) + "\n")

    # Verilator takes about 20 kB per cell, and a hierarchical build still elaborates every block
    # in its first pass, so each netlist is verilated on its own into a library (lib/<unit>) that
    # the top-level build links through the wrapper Verilator writes for it.
    library_dir = (out / "lib").resolve()
    file_list = kept + [str(f.resolve()) for f in netlist_files if f.suffix == ".sv"]
    for unit in units:
        file_list.append(str(library_dir / unit / f"{unit}_netlist.sv"))
        file_list.append(str(library_dir / unit / f"lib{unit}_netlist.a"))
    write_if_changed(out / "gls.f", "\n".join(file_list) + "\n")
    write_if_changed(out / "units.txt", "\n".join(units) + "\n")
    write_if_changed(out / "netlists.txt", "\n".join(summary) + "\n")
    print("\n".join(summary))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
