#!/usr/bin/env python3
import argparse
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SIM = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "--x-assign", "unique",
       "--x-initial", "unique", "-j", "2"]


def load(table):
    rows = []
    lines = Path(table).read_text().splitlines()
    keys = lines[1].split("\t")
    for line in lines[2:]:
        if line.strip():
            rows.append(dict(zip(keys, line.split("\t"))))
    return rows


def run_one(row, build, filelist):
    work = build / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row["id"], "gone", "line no longer matches the table"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    flist = work / "design.f"
    flist.write_text((ROOT / filelist).read_text().replace("rtl/", f"{work}/rtl/"))
    kind, name = row["test"].split(":", 1)
    if kind == "unit":
        cmd = SIM + ["-f", str(flist), str(ROOT / f"dv/tb/unit/{name}.sv"), "--top-module", name,
                     "-Mdir", str(work / "obj")]
        run = [str(work / "obj" / f"V{name}"), "+verilator+rand+reset+2", "+seed=1"]
    else:
        cmd = SIM + ["-f", str(flist), "-f", str(ROOT / "dv/tb/tb.f"), "--top-module", "tb_msn_fec_hd",
                     "-GENGINES=16", "-Mdir", str(work / "obj")]
        run = [sys.executable, str(ROOT / "dv/run_tests.py"), "--sim", str(work / "obj/Vtb_msn_fec_hd"),
               "--build", str(work / "tests"), "--only", name, str(ROOT / "dv/tests/tests.txt")]
    built = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    if built.returncode != 0:
        return row["id"], "build-error", built.stderr.strip().splitlines()[-1:]
    try:
        result = subprocess.run(run, cwd=ROOT, capture_output=True, text=True, timeout=1800)
    except subprocess.TimeoutExpired:
        return row["id"], "timeout", "wall-clock limit"
    passed = result.returncode == 0 and ("TEST PASSED" in result.stdout or kind == "top")
    return row["id"], "survived" if passed else "killed", ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--filelist", default="rtl/msn_fec_hd.f")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()

    rows = [row for row in load(args.table) if not args.only or row["id"] in args.only]
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    with ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        results = list(pool.map(lambda row: run_one(row, build, args.filelist), rows))

    resolution = {row["id"]: (row.get("resolution") or "").strip() for row in rows}
    waived = {ident for ident, text in resolution.items() if text.startswith("waived:")}
    known = {ident for ident, text in resolution.items() if text.startswith("known issue:")}
    failures = 0
    if len(waived) > 2:
        print(f"{len(waived)} waivers, at most two are allowed")
        failures += 1
    for (ident, verdict, detail), row in zip(results, rows):
        note = resolution[ident] if verdict != "killed" else ""
        print(f"{ident}\t{row['unit']}\t{row['test']}\t{verdict}\t{detail}{note}")
        if verdict != "killed" and ident not in waived | known:
            failures += 1
    killed = sum(1 for _, verdict, _ in results if verdict == "killed")
    survived_known = sum(1 for ident, verdict, _ in results if verdict != "killed" and ident in known)
    survived_waived = sum(1 for ident, verdict, _ in results if verdict != "killed" and ident in waived)
    print(f"mutants: {killed} killed, {survived_waived} waived, {survived_known} listed as known issues, "
          f"{len(results) - killed - survived_waived - survived_known} unresolved")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
