#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "sw" / "msn_fec_regs.h"
PKG = ROOT / "rtl" / "msn_pkg.sv"
REGS = ROOT / "rtl" / "msn_regs.sv"
TOPS = {"HD": ROOT / "rtl" / "msn_fec_hd.sv", "SD": ROOT / "rtl" / "msn_fec_sd.sv"}
SD_PKG = ROOT / "rtl" / "msn_sd_pkg.sv"
SPEC = ROOT / "doc" / "interface.rst"

DATA_W = 32

# Header prefixes whose fields serve more than one register
SHARED_FIELDS = {
    "TX_CFG": ["TX_CFG", "TX_ACTIVE"],
    "RX_CFG": ["RX_CFG", "RX_ACTIVE"],
    "RX_PASSES": ["RX_PASSES", "RX_PASSES_ACTIVE"],
    "COMMIT": ["TX_COMMIT", "RX_COMMIT"],
}

errors = []


def fail(message):
    errors.append(message)


def compare(what, expected, actual, expected_name, actual_name):
    if expected == actual:
        return
    if isinstance(expected, dict) and isinstance(actual, dict):
        for key in sorted(set(expected) | set(actual), key=str):
            if key not in actual:
                fail(f"{what} {key}: in {expected_name}, missing in {actual_name}")
            elif key not in expected:
                fail(f"{what} {key}: in {actual_name}, missing in {expected_name}")
            elif expected[key] != actual[key]:
                fail(f"{what} {key}: {expected_name} {expected[key]}, {actual_name} {actual[key]}")
    else:
        fail(f"{what}: {expected_name} {expected}, {actual_name} {actual}")


def bits_of(fields):
    mask = 0
    for lsb, width in fields.values():
        mask |= ((1 << width) - 1) << lsb
    return mask


# HEADER
# The header is compiled with the system C compiler, which prints every macro's value.
def read_header(build, m_selects):
    text = HEADER.read_text()
    objects = []
    functions = {}
    for match in re.finditer(r"^#define[ \t]+(\w+)(\(([^)]*)\))?[ \t]*(.*)$", text, re.M):
        name, has_args, args, body = match.group(1), match.group(2), match.group(3), match.group(4)
        if not body.strip():
            continue
        if has_args:
            functions[name] = [arg.strip() for arg in args.split(",")]
        else:
            objects.append(name)

    calls = {
        "MSN_REG_CNT_LO": [(i,) for i in range(64)],
        "MSN_REG_CNT_HI": [(i,) for i in range(64)],
        "MSN_RX_PASSES_SHIFT": [(i,) for i in range(m_selects)],
        "MSN_RX_PASSES_MASK": [(i,) for i in range(m_selects)],
        "MSN_MODE_HD": [(m, t) for m in range(8) for t in range(4)],
    }
    lines = ["#include <stdio.h>", '#include "msn_fec_regs.h"', "int main(void) {"]
    for name in objects:
        lines.append(f'  printf("{name} %lu\\n", (unsigned long)({name}));')
    for name, args in functions.items():
        if name not in calls or len(calls[name][0]) != len(args):
            fail(f"header macro {name}({', '.join(args)}) is not in the register map")
            continue
        for values in calls[name]:
            key = f"{name}({','.join(str(v) for v in values)})"
            call = f"{name}({', '.join(f'{v}u' for v in values)})"
            lines.append(f'  printf("{key} %lu\\n", (unsigned long)({call}));')
    lines += ["  return 0;", "}"]

    build.mkdir(parents=True, exist_ok=True)
    source = build / "regs_header.c"
    binary = build / "regs_header"
    source.write_text("\n".join(lines) + "\n")
    subprocess.run([os.environ.get("CC", "cc"), "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic", "-I", str(HEADER.parent),
                    "-o", str(binary), str(source)], check=True)
    output = subprocess.run([str(binary)], check=True, capture_output=True, text=True).stdout
    return dict((key, int(value)) for key, value in (line.split() for line in output.splitlines()))


def header_map(macros):
    registers = {}
    fields = {}
    irqs = {}
    counters = {}
    resets = {}
    values = {"RX_STATE": {}, "RX_ROTATION": {}, "BUILD": {}}
    mode = {}
    counter_regs = {}
    used = set()

    for name, value in macros.items():
        if name.startswith("MSN_REG_") and "(" not in name:
            registers[name[len("MSN_REG_"):]] = value
            used.add(name)
        elif re.fullmatch(r"MSN_CNT_(?!SNAPSHOT)\w+", name) and name != "MSN_CNT_NUM":
            counters[name[len("MSN_CNT_"):]] = value
            used.add(name)
        elif name.startswith("MSN_IRQ_") and name != "MSN_IRQ_ALL":
            if value & (value - 1) or not value:
                fail(f"header {name} = {value:#x} is not one bit")
            irqs[name[len("MSN_IRQ_"):]] = value.bit_length() - 1
            used.add(name)
        elif name.startswith("MSN_RX_STATE_") and not name.endswith(("_SHIFT", "_MASK")):
            values["RX_STATE"][name[len("MSN_RX_STATE_"):]] = value
            used.add(name)
        elif name.startswith("MSN_RX_ROTATION_") and not name.endswith(("_SHIFT", "_MASK")):
            values["RX_ROTATION"][name[len("MSN_RX_ROTATION_"):]] = value
            used.add(name)
        elif name in ("MSN_BUILD_HD", "MSN_BUILD_SD"):
            values["BUILD"][name[-2:]] = value
            used.add(name)
        elif name.startswith(("MSN_MODE_", "MSN_M_SEL_", "MSN_T_SEL_")):
            mode[name] = value
            used.add(name)

    for name, value in macros.items():
        if name.startswith("MSN_REG_CNT_") and "(" in name:
            match = re.fullmatch(r"MSN_REG_CNT_(LO|HI)\((\d+)\)", name)
            counter_regs[(match.group(1), int(match.group(2)))] = value
            used.add(name)
    for counter, index in counters.items():
        for half in ("LO", "HI"):
            registers[f"CNT_{counter}_{half}"] = counter_regs[(half, index)]

    # Fields are <register>_<field>_SHIFT and _MASK, or a register's own _SHIFT and _MASK.
    prefixes = sorted(set(registers) | set(SHARED_FIELDS), key=len, reverse=True)
    for name, value in macros.items():
        match = re.fullmatch(r"MSN_(\w+)_SHIFT(\((\d+)\))?", name)
        if not match or name in used:
            continue
        stem, index = match.group(1), match.group(3)
        mask_name = f"MSN_{stem}_MASK" + (f"({index})" if index is not None else "")
        if mask_name not in macros:
            fail(f"header {name} has no {mask_name}")
            continue
        mask = macros[mask_name]
        used |= {name, mask_name}
        width = bin(mask).count("1")
        if mask != ((1 << width) - 1) << value:
            fail(f"header {mask_name} = {mask:#x} does not match {name} = {value}")
        prefix = next((p for p in prefixes if stem == p or stem.startswith(p + "_")), None)
        if prefix is None:
            fail(f"header {name} belongs to no register")
            continue
        field = stem[len(prefix) + 1:] or prefix
        if index is not None:
            if mask == 0 or value >= DATA_W:
                continue
            field = f"{field}{index}"
        for register in SHARED_FIELDS.get(prefix, [prefix]):
            fields.setdefault(register, {})[field] = (value, width)

    for name, value in macros.items():
        if name in used or name == "MSN_IRQ_ALL" or name == "MSN_CNT_NUM":
            continue
        match = re.fullmatch(r"MSN_(\w+?)_RESET(_HD|_SD)?", name)
        if match and match.group(1) in registers:
            builds = [match.group(2)[1:]] if match.group(2) else ["HD", "SD"]
            for register in SHARED_FIELDS.get(match.group(1), [match.group(1)]):
                for build in builds:
                    resets[(register, build)] = value
            used.add(name)
        elif re.fullmatch(r"MSN_ID_(HD|SD)", name):
            resets[("ID", name[-2:])] = value
            used.add(name)
        elif name == "MSN_CNT_SNAPSHOT_TAKE":
            fields.setdefault("CNT_SNAPSHOT", {})["TAKE"] = (value.bit_length() - 1, 1)
            used.add(name)
        else:
            fail(f"header macro {name} is not in the register map")

    irq_all = macros.get("MSN_IRQ_ALL")
    if irq_all != sum(1 << bit for bit in irqs.values()):
        fail(f"header MSN_IRQ_ALL = {irq_all} is not the OR of the interrupt bits")
    if macros.get("MSN_CNT_NUM") != len(counters):
        fail(f"header MSN_CNT_NUM = {macros.get('MSN_CNT_NUM')}, {len(counters)} counters")
    return dict(registers=registers, fields=fields, irqs=irqs, counters=counters, resets=resets,
                values=values, mode=mode)


# SPECIFICATION
def list_tables(text):
    """Rows of every list-table, as lists of cell texts."""
    tables = []
    for block in re.split(r"\n\.\. list-table::", text)[1:]:
        body = re.split(r"\n\S", block, maxsplit=1)[0]
        rows = []
        for row in re.split(r"\n   \* - ", body)[1:]:
            cells = re.split(r"\n     - ", row)
            rows.append([" ".join(cell.split()) for cell in cells])
        tables.append(rows)
    return tables


def spec_fields(text):
    fields = {}
    for match in re.finditer(r"(?:^|,)\s*(?:(\d+):)?(\d+) (``(\w+)``|[a-z][^,`]*)", text):
        msb = int(match.group(1)) if match.group(1) else int(match.group(2))
        lsb = int(match.group(2))
        name = match.group(4).upper() if match.group(4) else f"bits {msb}:{lsb}"
        fields[name] = (lsb, msb - lsb + 1)
    return fields


def spec_map():
    text = SPEC.read_text()
    tables = list_tables(text)
    register_table = next(t for t in tables if t[0][:2] == ["Address", "Name"])
    counter_table = next(t for t in tables if t[0] == ["i", "Name", "Counts"])

    counters = {}
    for index, name, _ in counter_table[1:]:
        counters[name.strip("`")] = int(index)

    registers = {}
    fields = {}
    resets = {}
    irqs = {}
    values = {"RX_STATE": {}, "RX_ROTATION": {}, "BUILD": {}}
    for address, name, _access, reset, text_fields in register_table[1:]:
        name = name.replace("`", "")
        if name == "CNT_<name> low" or name == "CNT_<name> high":
            base = int(address.split("+")[0], 16)
            if address.replace(" ", "").split("+")[1] != "8i":
                fail(f"specification counter address {address}")
            half = "LO" if name.endswith("low") else "HI"
            for counter, index in counters.items():
                registers[f"CNT_{counter}_{half}"] = base + 8 * index
            continue
        registers[name] = int(address, 16)

        resets_here = re.findall(r"(0x[0-9A-Fa-f_]+|\b0\b)(?: (HD|SD))?", reset)
        for value, build in resets_here:
            for each in [build] if build else ["HD", "SD"]:
                resets[(name, each)] = int(value.replace("_", ""), 16 if value.startswith("0x") else 10)

        same = re.fullmatch(r"(?:same bits as|active) ``(\w+)``", text_fields)
        if same:
            fields[name] = dict(fields[same.group(1)])
            continue
        if name == "CNT_SNAPSHOT":
            bit = int(re.search(r"bit (\d+)", text_fields).group(1))
            fields[name] = {f"bits {bit}:{bit}": (bit, 1)}
            continue
        found = spec_fields(re.sub(r"\([^)]*\)", "", text_fields))
        if name == "IRQ_STATUS":
            irqs = {field: lsb for field, (lsb, _) in found.items()}
        if found:
            fields[name] = found

    status = next(row[4] for row in register_table if row[1] == "``STATUS``")
    match = re.search(r"``RX_STATE`` \(([^)]*)\)", status)
    for item in match.group(1).split(","):
        value, label = item.split()
        values["RX_STATE"][label.upper()] = int(value)
    match = re.search(r"``RX_ROTATION`` \(([^)]*)\)", status)
    for index, item in enumerate(match.group(1).replace("degrees", "").split(",")):
        values["RX_ROTATION"][item.strip()] = index
    build_id = next(row[4] for row in register_table if row[1] == "``BUILD_ID``")
    match = re.search(r"``BUILD`` \(([^)]*)\)", build_id)
    for item in match.group(1).split(","):
        value, label = item.split()
        values["BUILD"][label] = int(value)
    return dict(registers=registers, fields=fields, irqs=irqs, counters=counters, resets=resets,
                values=values)


# RTL
def sv_number(text, constants):
    text = text.strip()
    match = re.fullmatch(r"(\d*)'([hdb])([0-9a-fA-F_]+)", text)
    if match:
        return int(match.group(3).replace("_", ""), {"h": 16, "d": 10, "b": 2}[match.group(2)])
    if re.fullmatch(r"\d+", text):
        return int(text)
    expression = re.sub(r"\b[A-Za-z_]\w*\b", lambda m: str(constants[m.group(0)]), text)
    return eval(expression, {"__builtins__": {}})  # constant arithmetic of the RTL only


def rtl_map():
    pkg = PKG.read_text()
    regs = REGS.read_text()
    constants = {}
    for match in re.finditer(r"localparam\s+int\s+(\w+)\s*=\s*([^;]+);", pkg + regs):
        try:
            constants[match.group(1)] = sv_number(match.group(2), constants)
        except (KeyError, SyntaxError):
            pass

    def enum(type_name):
        body = re.search(r"typedef enum[^{]*\{([^}]*)\}\s*" + type_name + ";", pkg).group(1)
        return {m.group(1): sv_number(m.group(2), constants)
                for m in re.finditer(r"(\w+)\s*=\s*([^,\s]+)", body)}

    # Mode layout from the packed struct, last member at bit 0
    members = re.search(r"typedef struct packed \{([^}]*)\}\s*mode_t;", pkg).group(1)
    widths = {"code_e": 1, "m_sel_e": 3, "t_sel_e": 2}
    layout = {}
    lsb = 0
    for type_name, member in reversed(re.findall(r"(\w+)\s+(\w+);", members)):
        layout[member] = (lsb, widths[type_name])
        lsb += widths[type_name]
    constants["MODE_W"] = lsb
    mode_values = {"code": enum("code_e"), "m_sel": enum("m_sel_e"), "t_sel": enum("t_sel_e")}

    def mode_value(literal):
        value = 0
        for member, item in re.findall(r"(\w+):\s*(\w+)", literal):
            value |= mode_values[member][item] << layout[member][0]
        return value

    modes = {m.group(1): mode_value(m.group(2))
             for m in re.finditer(r"localparam mode_t (\w+) = '\{([^}]*)\};", pkg)}

    registers = {}
    for match in re.finditer(r"localparam logic \[APB_ADDR_W-1:0\] ADDR_(\w+) = ([^;]+);", regs):
        registers[match.group(1)] = sv_number(match.group(2), constants)
    counter_base = registers.pop("CNT_BASE")

    irqs = {name[len("IRQ_"):]: value for name, value in enum("irq_index_e").items()}
    counters = {name[len("CNT_"):]: value for name, value in enum("cnt_index_e").items()}
    if len(irqs) != constants["IRQ_NUM"] or len(counters) != constants["CNT_NUM"]:
        fail("RTL IRQ_NUM or CNT_NUM differs from its enum")
    for counter, index in counters.items():
        registers[f"CNT_{counter}_LO"] = counter_base + 8 * index
        registers[f"CNT_{counter}_HI"] = counter_base + 8 * index + 4

    # Bits each address reads back, from the read multiplexer
    read_mux = re.search(r"case \(i_paddr\)(.*?)endcase", regs, re.S).group(1)
    read_bits = {}
    for match in re.finditer(r"ADDR_(\w+):\s*(begin(.*?)\bend\b|[^;]*;)", read_mux, re.S):
        mask = 0
        for slice_match in re.finditer(r"read_data(\[([^\]]+)\])?\s*=\s*([^;]+);", match.group(2)):
            select, value = slice_match.group(2), slice_match.group(3).strip()
            if select is None:
                mask |= 0 if value == "'0" else (1 << DATA_W) - 1
            elif "+:" in select:
                low, width = (sv_number(part, constants) for part in select.split("+:"))
                mask |= ((1 << width) - 1) << low
            elif ":" in select:
                high, low = (sv_number(part, constants) for part in select.split(":"))
                mask |= ((1 << (high - low + 1)) - 1) << low
            else:
                mask |= 1 << sv_number(select, constants)
        read_bits[match.group(1)] = mask

    # Named field positions, with the width they are read back with
    fields = {}
    for name, value in constants.items():
        match = re.fullmatch(r"(CTRL|TX_CFG|RX_CFG)_(\w+?)(_LSB)?", name)
        if not match or name not in regs:
            continue
        width_match = re.search(re.escape(name) + r"\+:(\w+)\]", regs)
        width = sv_number(width_match.group(1), constants) if width_match else 1
        register, field = match.group(1), match.group(2)
        for each in SHARED_FIELDS.get(register, [register]):
            fields.setdefault(each, {})[field] = (value, width)

    def struct_value(name):
        literal = re.search(r"localparam \w+ " + name + r" = '\{(.*?)\};", regs, re.S).group(1)
        return dict(re.findall(r"(\w+):\s*([^,]+?)\s*(?:,|$)", literal.strip()))

    resets = {}
    rx = struct_value("RX_CFG_RESET")
    rx_value = ((sv_number(rx["window"], constants) << fields["RX_CFG"]["WINDOW"][0])
                | (sv_number(rx["prbs_check_en"], constants) << fields["RX_CFG"]["PRBS_CHK_EN"][0])
                | (sv_number(rx["tol"], constants) << fields["RX_CFG"]["TOL"][0]))
    tx = struct_value("TX_CFG_RESET")
    tx_mode = re.fullmatch(r"\(BUILD_SD != 0\) \? (\w+) : (\w+)", tx["mode"])
    for build, mode_name in (("SD", tx_mode.group(1)), ("HD", tx_mode.group(2))):
        tx_value = ((modes[mode_name] << fields["TX_CFG"]["MODE"][0])
                    | (sv_number(tx["prbs_en"], constants) << fields["TX_CFG"]["PRBS_EN"][0]))
        for register in ("TX_CFG", "TX_ACTIVE"):
            resets[(register, build)] = tx_value
        for register in ("RX_CFG", "RX_ACTIVE"):
            resets[(register, build)] = rx_value
        for register in ("RX_PASSES", "RX_PASSES_ACTIVE"):
            resets[(register, build)] = sv_number(rx["passes"], constants)
        resets[("ID", build)] = sv_number(re.search(r"ID_" + build + r" = ([^;]+);", regs).group(1),
                                          constants)

    # BUILD_ID from the package layout, the version constants and the parameters of each top
    builds = {name[len("ID_BUILD_"):]: value for name, value in enum("id_build_e").items()}
    build_width = constants[re.search(r"typedef enum logic \[(\w+)-1:0\]\s*\{[^}]*\}\s*id_build_e;",
                                      pkg).group(1)]
    members = re.search(r"typedef struct packed \{([^}]*)\}\s*build_id_t;", pkg).group(1)
    lsb = 0
    for declaration in reversed(re.findall(r"([^;]+);", members)):
        member = declaration.split()[-1]
        width_match = re.search(r"\[(\w+)-1:0\]", declaration)
        width = constants[width_match.group(1)] if width_match else build_width
        fields.setdefault("BUILD_ID", {})[member.upper()] = (lsb, width)
        lsb += width
    version = {m.group(1): sv_number(m.group(2), constants)
               for m in re.finditer(r"localparam logic \[\w+-1:0\] VERSION_(MAJOR|MINOR) = ([^;]+);", pkg)}
    build_choice = re.search(r"build: \(BUILD_SD != 0\) \? ID_BUILD_(\w+) : ID_BUILD_(\w+)", regs)
    sd_constants = {m.group(1): int(m.group(2))
                    for m in re.finditer(r"localparam\s+int\s+(\w+)\s*=\s*(\d+);", SD_PKG.read_text())}
    for build, top_path in TOPS.items():
        top = top_path.read_text()
        instance = re.search(r"msn_regs #\((.*?)\) u_regs", top, re.S).group(1)
        build_sd = int(re.search(r"\.BUILD_SD\s*\((\d+)\)", instance).group(1))
        engines = re.search(r"\.ENGINES\s*\(([^)]+)\)", instance).group(1).strip()
        if engines == "ENGINES":
            engines = int(re.search(r"parameter int ENGINES = (\d+)", top).group(1))
        else:
            engines = sd_constants[engines.split("::")[-1]]
        code = builds[build_choice.group(1) if build_sd else build_choice.group(2)]
        value = {"MAJOR": version["MAJOR"], "MINOR": version["MINOR"], "ENGINES": engines, "BUILD": code}
        resets[("BUILD_ID", build)] = sum(value[name] << field[0]
                                          for name, field in fields["BUILD_ID"].items())

    states = {name[len("ALIGN_"):]: value for name, value in enum("align_state_e").items()}
    return dict(registers=registers, fields=fields, irqs=irqs, counters=counters, resets=resets,
                constants=constants, read_bits=read_bits, states=states, layout=layout, mode_values=mode_values,
                modes=modes, builds=builds)


# CHECKS
def check(header, spec, rtl):
    compare("register", spec["registers"], header["registers"], "specification", "header")
    compare("register", rtl["registers"], header["registers"], "RTL", "header")
    compare("interrupt bit", spec["irqs"], header["irqs"], "specification", "header")
    compare("interrupt bit", rtl["irqs"], header["irqs"], "RTL", "header")
    compare("counter", spec["counters"], header["counters"], "specification", "header")
    compare("counter", rtl["counters"], header["counters"], "RTL", "header")
    compare("RX_STATE value", spec["values"]["RX_STATE"], header["values"]["RX_STATE"],
            "specification", "header")
    compare("RX_STATE value", rtl["states"], header["values"]["RX_STATE"], "RTL", "header")
    compare("RX_ROTATION value", spec["values"]["RX_ROTATION"], header["values"]["RX_ROTATION"],
            "specification", "header")
    compare("BUILD value", spec["values"]["BUILD"], header["values"]["BUILD"], "specification", "header")
    compare("BUILD value", rtl["builds"], header["values"]["BUILD"], "RTL", "header")

    # Reset values that the header names
    def hex_value(value):
        return None if value is None else f"{value:#010x}"

    for key, value in header["resets"].items():
        compare(f"reset of {key[0]} ({key[1]})", hex_value(spec["resets"].get(key)), hex_value(value),
                "specification", "header")
        compare(f"reset of {key[0]} ({key[1]})", hex_value(rtl["resets"].get(key)), hex_value(value),
                "RTL", "header")
    for key in rtl["resets"]:
        if key not in header["resets"] and key[0] not in ("TX_ACTIVE", "RX_ACTIVE", "RX_PASSES_ACTIVE"):
            fail(f"reset of {key[0]} ({key[1]}) missing in header")

    # Fields, by name where the specification names them and by position otherwise
    for register in sorted(set(spec["fields"]) | set(header["fields"])):
        wanted = spec["fields"].get(register, {})
        given = dict(header["fields"].get(register, {}))
        if register in ("IRQ_STATUS", "IRQ_ENABLE"):
            continue
        for name, position in wanted.items():
            if not name.startswith("bits "):
                if given.pop(name, None) != position:
                    fail(f"field {register}.{name} {position}: wrong or missing in header")
                continue
            match = next((n for n, p in given.items() if p == position), None)
            if match is not None:
                given.pop(match)
            elif position != (0, DATA_W):
                fail(f"field {register} {name}: missing in header")
        for name, position in given.items():
            fail(f"field {register}.{name} {position}: in header, missing in specification")

    # Fields the RTL names, and the bits every register reads back
    for register, named in rtl["fields"].items():
        for name, position in named.items():
            compare(f"field {register}.{name}", position, header["fields"].get(register, {}).get(name),
                    "RTL", "header")
    for register, mask in rtl["read_bits"].items():
        if register == "CNT_SNAPSHOT":
            continue
        specified = spec["fields"].get(register)
        if register in ("IRQ_STATUS", "IRQ_ENABLE"):
            specified_mask = sum(1 << bit for bit in spec["irqs"].values())
        elif specified is None:
            specified_mask = (1 << DATA_W) - 1
        else:
            specified_mask = bits_of(specified)
        if mask != specified_mask:
            fail(f"register {register} reads bits {mask:#010x} in the RTL, specified {specified_mask:#010x}")

    # Mode encoding
    mode = header["mode"]
    layout = rtl["layout"]
    expected = {
        "MSN_MODE_CODE_MASK": ((1 << layout["code"][1]) - 1) << layout["code"][0],
        "MSN_MODE_CODE_HD": rtl["mode_values"]["code"]["CODE_HD"] << layout["code"][0],
        "MSN_MODE_CODE_SD": rtl["mode_values"]["code"]["CODE_SD"] << layout["code"][0],
        "MSN_MODE_M_SEL_SHIFT": layout["m_sel"][0],
        "MSN_MODE_M_SEL_MASK": ((1 << layout["m_sel"][1]) - 1) << layout["m_sel"][0],
        "MSN_MODE_T_SEL_SHIFT": layout["t_sel"][0],
        "MSN_MODE_T_SEL_MASK": ((1 << layout["t_sel"][1]) - 1) << layout["t_sel"][0],
        "MSN_MODE_SD": rtl["modes"]["MODE_RESET_SD"],
    }
    for name, value in rtl["mode_values"]["m_sel"].items():
        expected[f"MSN_M_SEL_{name[2:]}"] = value
    for name, value in rtl["mode_values"]["t_sel"].items():
        expected[f"MSN_T_SEL_{name[2:]}"] = value
    for m_sel in range(8):
        for t_sel in range(4):
            expected[f"MSN_MODE_HD({m_sel},{t_sel})"] = (
                ((m_sel << layout["m_sel"][0]) & expected["MSN_MODE_M_SEL_MASK"])
                | ((t_sel << layout["t_sel"][0]) & expected["MSN_MODE_T_SEL_MASK"]))
    compare("mode macro", expected, mode, "RTL", "header")


def main():
    parser = argparse.ArgumentParser(
        description="Check the C register header against the RTL and the interface specification.")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "regs_header")
    args = parser.parse_args()
    rtl = rtl_map()
    header = header_map(read_header(args.build, rtl["constants"]["NUM_M"]))
    check(header, spec_map(), rtl)
    for message in errors:
        print(message)
    if errors:
        print(f"TEST FAILED: {len(errors)} differences")
        return 1
    print(f"{len(header['registers'])} registers, {sum(len(f) for f in header['fields'].values())} fields, "
          f"{len(header['irqs'])} interrupt bits, {len(header['counters'])} counters checked")
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
