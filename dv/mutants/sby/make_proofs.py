#!/usr/bin/env python3
import argparse
import json
import subprocess
import sys
import tempfile
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]

PACKAGES = ("rtl/msn_pkg.sv", "rtl/msn_sd_pkg.sv")

BOTH_BUILDS = {"hd": "BUILD_SD=0", "sd": "BUILD_SD=1"}

# ROWS PROVED FROM RESET
# params: one proof task per build, for modules that both builds instantiate
# qualified: outputs, or bit ranges of them, compared only while a condition on the original
#   outputs holds
# assume: rules of the interface on the inputs, in terms of the original outputs
# cut: internal signals whose driver is replaced by one free value shared by both copies
# observe: internal signals compared in every cycle, the reset cycle included
# lemmas: every register of the two copies is compared in every cycle, and a register named here
#   may differ only while the condition holds, in terms of gold_ and gate_ registers. The lemmas
#   are asserted, not assumed, and make the property inductive, so k-induction proves it.
#   A key can name a bit range of a register.
# depth, solver: k-induction depth and SMT solver of a row with lemmas
PROOFS = {
    "M08": {
        "qualified": {
            "o_head_data[1023:0]": "gold_o_head_valid[0]",
            "o_head_data[2047:1024]": "gold_o_head_valid[1]",
        },
        "assume": ["{30'b0, i_pop} <= {31'b0, gold_o_head_valid[0]} + {31'b0, gold_o_head_valid[1]}"],
        "cut": ["bank_rd_data"],
        "observe": ["bank_wr_en", "bank_wr_addr", "in_data_r", "bank_rd_en", "bank_rd_addr"],
        # Entry 0 of the queue is its top word.
        "lemmas": {
            "fetch_first_r": "gold_fetch_count_r == 2'd0",
            **{f"queue_r[{8191 - 1024 * entry}:{7168 - 1024 * entry}]": f"gold_queue_count_r <= 4'd{entry}"
               for entry in range(8)},
        },
        # z3 proves this row in about 20 s of processor time, where bitwuzla took 150 s and yices
        # more than ten minutes.
        "depth": 3,
        "solver": "z3",
    },
    "M20": {
        "params": BOTH_BUILDS,
        "lemmas": {f"check_en_r{stage}": f"!gold_valid_r{stage}" for stage in (2, 3, 4)},
        # Run side by side, bitwuzla took 290 s of processor time and yices 320 s, most of both in
        # Yosys.
        "solver": "bitwuzla",
    },
    "M21": {"params": BOTH_BUILDS, "qualified": {"o_info_tag": "gold_o_info_valid"}},
    "M22": {
        "params": BOTH_BUILDS,
        "qualified": {"o_info_hdr_err": "gold_o_info_valid && gold_o_info_emit"},
    },
    "M31": {},
    "M52": {"lemmas": {"old_valid_r": "gold_phase_r == '1"}},
}

# k-induction depth and solver of the rows with lemmas, unless a row gives its own
INDUCTION_DEPTH = 2
SOLVER = "yices"

# A proof that does not finish in this time fails.
TIMEOUT = 3600


def load_rows(table):
    lines = Path(table).read_text().splitlines()
    keys = lines[1].split("\t")
    rows = [dict(zip(keys, line.split("\t"))) for line in lines[2:] if line.strip()]
    return {row["id"]: row for row in rows}


def elaborate(tree, top, param, proof, registers=True, copy="gold"):
    """Yosys commands that read one copy of the module and open its cut and observed signals."""
    sources = " ".join(f"{tree}/{name}" for name in PACKAGES + (f"rtl/{top}.sv",))
    setting = f" -G {param}" if param else ""
    commands = [f"read_slang -D SYNTHESIS{setting} {sources} -y {tree}/rtl -y {tree}/rtl/ram --libext .sv"
                f" --top {top}", f"hierarchy -top {top}", "proc"]
    if proof.get("cut"):
        commands.append("expose -cut " + " ".join(f"w:{name}" for name in proof["cut"]))
    if proof.get("observe"):
        commands.append("expose " + " ".join(f"w:{name}" for name in proof["observe"]))
    if registers and "lemmas" in proof:
        # The logic behind a cut drives nothing once its output is dropped, so its registers
        # (the read register of a RAM) leave the design rather than join the lemmas.
        if proof.get("cut"):
            commands.append("delete -output " + " ".join(f"w:{name}" for name in proof["cut"]))
        commands += ["flatten", "opt_clean"]
        if copy == "gate":
            # The mutant reads the original's value of every register asserted equal, other than
            # the ports and the registers of the lemmas. This is sound because the equality is
            # asserted in every cycle from the first, and it spares the solver from proving the
            # two copies of the logic equal.
            kept = " ".join(f"w:{name} %d" for name in sorted({key.split("[")[0] for key in proof["lemmas"]}))
            commands.append(f"expose -dff -cut w:* x:* %d {kept}")
        commands.append("expose -dff")
    return commands


def ports(top, param, proof, registers=True, copy="gold"):
    """Port directions and widths of the elaborated original module."""
    key = (top, param, json.dumps(proof, sort_keys=True))
    if key not in LISTINGS:
        LISTINGS[key] = listings(top, param, proof)
    return LISTINGS[key][registers, copy]


LISTINGS = {}


def listings(top, param, proof):
    """Port listings of every form of the module that its miter needs, from one run of Yosys. The
    forms share the reading and flattening of the module, which take most of the time, so each
    shared step runs once and the forms branch from saved copies of the design."""
    forms = [(True, "gold")] + ([(False, "gold"), (True, "gate")] if "lemmas" in proof else [])
    with tempfile.TemporaryDirectory() as folder:
        outputs = {form: Path(folder) / f"ports_{index}.json" for index, form in enumerate(forms)}
        # Only the ports are written, because the whole netlist takes seconds to write.
        scripts = [elaborate(ROOT, top, param, proof, *form)
                   + ["delete t:*", f"write_json -noscopeinfo {outputs[form]}"] for form in forms]
        subprocess.run(["yosys", "-q", "-p", "; ".join(branches(scripts))], check=True, capture_output=True,
                       text=True)
        found = {}
        for form, path in outputs.items():
            listed = json.loads(path.read_text())["modules"][top]["ports"]
            found[form] = [(name, port["direction"], len(port["bits"])) for name, port in listed.items()]
    return found


def branches(scripts, depth=0):
    """One script that runs each of the given scripts, running their common steps once."""
    common = 0
    while all(len(script) > common and script[common] == scripts[0][common] for script in scripts):
        common += 1
    commands = scripts[0][:common]
    groups = {}
    for script in scripts:
        if len(script) > common:
            groups.setdefault(script[common], []).append(script[common:])
    if len(groups) > 1:
        commands.append(f"design -save branch{depth}")
    for index, group in enumerate(groups.values()):
        if index > 0:
            commands.append(f"design -load branch{depth}")
        commands += branches(group, depth + 1)
    return commands


def width(bits):
    return f"[{bits - 1}:0] " if bits > 1 else ""


def escaped(name):
    return name if name.replace("_", "a").isalnum() else f"\\{name} "


def local(name):
    """Miter wire name of a port, registers of submodules included."""
    return "".join(letter if letter.isalnum() else "_" for letter in name)


def miter(top, param, proof):
    listing = ports(top, param, proof)
    cut = set(proof.get("cut", []))
    observe = set(proof.get("observe", []))
    lemmas = proof.get("lemmas")
    if lemmas is not None:
        # Registers opened by expose -dff, apart from the module's own ports
        own = {name for name, _, _ in ports(top, param, proof, registers=False)}
        observe |= {name for name, direction, _ in listing if direction == "output" and name not in own}
    inputs = [(name, bits) for name, direction, bits in listing if direction == "input"]
    outputs = [(name, bits) for name, direction, bits in listing if direction == "output" and name not in cut]
    if ("i_clk", 1) not in inputs or ("i_rst_n", 1) not in inputs:
        sys.exit(f"{top} has no i_clk and i_rst_n")
    qualified = proof.get("qualified", {})
    missing = {name.split("[")[0] for name in qualified} - {name for name, _ in outputs}
    missing |= {f"{name}.i" for name in cut} - {name for name, _ in inputs}
    missing |= observe - {name for name, _ in outputs}
    missing |= {key.split("[")[0] for key in lemmas or {}} - observe

    # Cut inputs become free inputs of the miter, named after the signal they replace.
    free = {name: name for name, _ in inputs}
    free.update({f"{name}.i": f"cut_{name}" for name in cut})
    text = ["module msn_seq_miter ("]
    text += [f"    input wire {width(bits)}{free[name]}," for name, bits in inputs[:-1]]
    text += [f"    input wire {width(inputs[-1][1])}{free[inputs[-1][0]]}", ");", ""]
    for copy in ("gold", "gate"):
        text += [f"  wire {width(bits)}{copy}_{local(name)};" for name, bits in outputs]
    text.append("")
    shared = []
    if lemmas is not None:
        shared = [name for name, direction, _ in ports(top, param, proof, copy="gate")
                  if direction == "input" and name not in free]
        missing |= {name[:-2] for name in shared} - observe
    if missing:
        sys.exit(f"{top} has no signal {' '.join(sorted(missing))}")
    for copy in ("gold", "gate"):
        connections = [f"      .{escaped(name)}({free[name]})" for name, _ in inputs]
        if copy == "gate":
            connections += [f"      .{escaped(name)}(gold_{local(name[:-2])})" for name in shared]
        connections += [f"      .{escaped(name)}({copy}_{local(name)})" for name, _ in outputs]
        text += [f"  {copy} u_{copy} ("] + [line + "," for line in connections[:-1]]
        text += [connections[-1], "  );", ""]

    text += ["  reg started;", "", "  initial started = 1'b0;", "",
             "  always @(posedge i_clk) started <= 1'b1;", "", "  always @* begin",
             "    if (!started) assume (!i_rst_n);"]
    text += [f"    assume ({condition});" for condition in proof.get("assume", [])]
    for name, _ in outputs:
        if name not in observe:
            continue
        picks = [(key[len(name):], condition) for key, condition in (lemmas or {}).items()
                 if key.split("[")[0] == name]
        for index, condition in picks or [("", "")]:
            check = f"gold_{local(name)}{index} == gate_{local(name)}{index}"
            text.append(f"    assert ({check} || {condition});" if condition else f"    assert ({check});")
    text.append("    if (started) begin")
    for name, _ in outputs:
        if name in observe:
            continue
        picks = [(key[len(name):], condition) for key, condition in qualified.items()
                 if key.split("[")[0] == name]
        for index, condition in picks or [("", "")]:
            check = f"assert (gold_{name}{index} == gate_{name}{index});"
            text.append(f"      if ({condition}) {check}" if condition else f"      {check}")
    text += ["    end", "  end", "", "endmodule"]
    return "\n".join(text) + "\n"


def miter_file(task):
    return f"miter_{task}.sv" if task else "miter.sv"


def sby(row, proof):
    top = Path(row["file"]).stem
    params = proof.get("params", {"": ""})
    tasks = [task for task in params if task]
    prefix = {task: f"{task}: " if task else "" for task in params}

    text = []
    if tasks:
        text += ["[tasks]"] + tasks + [""]
    if "lemmas" in proof:
        depth = proof.get("depth", INDUCTION_DEPTH)
        text += ["[options]", "mode prove", f"depth {depth}", f"timeout {TIMEOUT}", "", "[engines]",
                 f"smtbmc {proof.get('solver', SOLVER)}", "", "[script]"]
    else:
        # Signal correspondence first merges the registers that the two copies provably hold equal,
        # by induction from the initial state, which leaves PDR only the fan-out of the changed line.
        # The newer &scorr is fast on wide data paths but misses the correspondences of the PRBS31
        # checker, which the older scorr then finds.
        text += ["[options]", "mode prove", f"timeout {TIMEOUT}", "", "[engines]",
                 "abc &get -n; &scorr; &put; scorr; pdr", "", "[script]"]
    for copy, tree in (("gold", "@GOLD@"), ("gate", "@GATE@")):
        for task, param in params.items():
            text += [prefix[task] + command for command in elaborate(tree, top, param, proof, copy=copy)]
        text += [f"rename {top} {copy}", f"design -save {copy}", "design -reset"]
    text += ["design -copy-from gold gold", "design -copy-from gate gate"]
    text += [f"{prefix[task]}read_verilog -sv -formal {miter_file(task)}" for task in params]
    # Registers and RAM words without a reset start at zero in both copies, as do undefined
    # constants. Equal logic of the two copies is then merged, so only the fan-out of the changed
    # register is left twice.
    text += ["hierarchy -top msn_seq_miter", "proc", "flatten", "opt_clean", "opt_mem", "memory_map",
             "setundef -init -zero", "opt -full", "prep -top msn_seq_miter", ""]
    for task, param in params.items():
        text += [f"[file {miter_file(task)}]", miter(top, param, proof)]
    return "\n".join(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(HERE.parent / "mutants.tsv"))
    parser.add_argument("--check", action="store_true", help="fail if a committed proof differs")
    parser.add_argument("rows", nargs="*")
    args = parser.parse_args()

    table = load_rows(args.table)
    stale = []
    for ident in args.rows or sorted(PROOFS):
        if ident not in PROOFS:
            sys.exit(f"no sequential proof for {ident}")
        text = sby(table[ident], PROOFS[ident])
        path = HERE / f"{ident}.sby"
        if args.check:
            if not path.exists() or path.read_text() != text:
                stale.append(ident)
        else:
            path.write_text(text)
    if stale:
        sys.exit("proofs out of date with the RTL, rerun dv/mutants/sby/make_proofs.py: " + " ".join(stale))


if __name__ == "__main__":
    main()
