#!/usr/bin/env python3
import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = "rtl/"
CHECKER = "dv/coverage/msn_tb_cover_points.sv"
# Verilator's wrapper of a hierarchical block, V<module>/<module>.sv in its build folder
WRAPPER = re.compile(r"(^|/)V(\w+)/\2\.sv$")


def parse_dat(path):
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            sys.exit(f"coverage: {path}:{number}: line not understood: {line[:80]}")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def source_path(name):
    path = Path(name)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(ROOT))
        except ValueError:
            return str(path)
    return str(Path(name)).removeprefix("./")


def expand_lines(spec, fallback):
    lines = set()
    for part in (spec or str(fallback)).split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def ifndef_regions(text, macro):
    lines = set()
    depth = 0
    inside = 0
    for number, line in enumerate(text.splitlines(), 1):
        word = line.strip()
        if re.match(r"`(ifdef|ifndef)\b", word):
            depth += 1
            if not inside and re.fullmatch(rf"`ifndef\s+{macro}\b.*", word):
                inside = depth
        elif re.match(r"`else\b|`elsif\b", word) and inside == depth:
            inside = 0
        elif re.match(r"`endif\b", word):
            if inside == depth:
                inside = 0
                lines.add(number)
            depth -= 1
        if inside:
            lines.add(number)
    return lines


def function_lines(text, function):
    lines = set()
    inside = False
    for number, line in enumerate(text.splitlines(), 1):
        if re.search(rf"\bfunction\b.*\b{function}\s*\(", line):
            inside = True
        if inside:
            lines.add(number)
            if re.match(r"\s*endfunction\b", line):
                inside = False
    return lines


def load_exclusions(path, sources):
    rules = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = line.split(None, 2)
        if len(parts) < 3:
            sys.exit(f"coverage: {path}:{number}: an exclusion needs a file, a selector and a reason")
        pattern, selector, reason = parts
        files = [name for name in sources if fnmatch.fnmatch(name, pattern)]
        if not files:
            sys.exit(f"coverage: {path}:{number}: no RTL file matches {pattern}")
        lines = {}
        for name in files:
            text = (ROOT / name).read_text(errors="replace")
            kind, _, value = selector.partition("=")
            if kind == "lines":
                lines[name] = expand_lines(value, 0)
            elif kind == "ifndef":
                lines[name] = ifndef_regions(text, value)
            elif kind == "function":
                lines[name] = function_lines(text, value)
            elif kind == "match":
                lines[name] = {index for index, source in enumerate(text.splitlines(), 1)
                               if re.search(value, source)}
            else:
                sys.exit(f"coverage: {path}:{number}: unknown selector {selector}")
        if not any(lines.values()):
            sys.exit(f"coverage: {path}:{number}: {selector} selects no line of {pattern}")
        rules.append({"line": number, "text": f"{pattern} {selector}", "reason": reason,
                      "lines": lines, "points": 0})
    return rules


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("dats", nargs="+")
    parser.add_argument("--out", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-points", required=True)
    parser.add_argument("--known", help="tests listed as known issues, whose failed runs write no database")
    parser.add_argument("--known-missed", help="cover points listed as known issues, with their reasons")
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    known = set()
    if args.known:
        known = {line.split()[0] for line in Path(args.known).read_text().splitlines()
                 if line.strip() and not line.startswith("#")}
    missing = [dat for dat in args.dats if not Path(dat).is_file()]
    not_counted = [dat for dat in missing if Path(dat).parent.name in known]
    missing = [dat for dat in missing if dat not in not_counted]
    if missing:
        for dat in missing:
            print(f"coverage: missing {dat}")
        sys.exit(f"coverage: {len(missing)} of {len(args.dats)} runs wrote no coverage database")
    dats = [dat for dat in args.dats if dat not in not_counted]

    # MERGE
    merged = out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *dats], check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), "--annotate-min",
                    "1", str(merged)], check=True, stdout=subprocess.DEVNULL)
    points = parse_dat(merged)

    # RTL POINTS, ONE PER SOURCE POSITION OVER EVERY INSTANCE
    line_counts = defaultdict(int)
    branch_counts = defaultdict(int)
    user_counts = defaultdict(int)
    sources = set()
    testbench = set()
    wrappers = defaultdict(int)
    for fields, count in points:
        name = source_path(fields.get("f", ""))
        kind = fields.get("t", "")
        if kind == "user" and name == CHECKER:
            user_counts[fields.get("o", "")] += count
            continue
        if WRAPPER.search(name):
            wrappers[name] += 1
            continue
        if not name.startswith(RTL):
            testbench.add(name)
            continue
        sources.add(name)
        if kind == "line":
            for line in expand_lines(fields.get("S"), fields["l"]):
                line_counts[(name, line)] = max(line_counts[(name, line)], count)
        if kind == "branch" or (kind == "line" and fields.get("o") == "case"):
            key = (name, int(fields["l"]), fields.get("n"), fields.get("o"))
            branch_counts[key] += count
    rtl_files = sorted(str(path.relative_to(ROOT)) for path in (ROOT / RTL).rglob("*.sv"))
    # a package has no statement of its own that runs
    unseen = [name for name in rtl_files if name not in sources
              and re.search(r"^\s*module\b", (ROOT / name).read_text(errors="replace"), re.M)]

    # EXCLUSIONS
    rules = load_exclusions(args.exclusions, rtl_files)

    def excluded(name, line):
        for rule in rules:
            if line in rule["lines"].get(name, ()):
                rule["points"] += 1
                return True
        return False

    per_file = defaultdict(lambda: [0, 0, 0, 0])
    missed_lines = defaultdict(list)
    for (name, line), count in sorted(line_counts.items()):
        if excluded(name, line):
            continue
        per_file[name][1] += 1
        per_file[name][0] += count > 0
        if not count:
            missed_lines[name].append(line)
    for (name, line, _, _), count in sorted(branch_counts.items()):
        if excluded(name, line):
            continue
        per_file[name][3] += 1
        per_file[name][2] += count > 0

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    # REPORT
    report = []
    report.append(f"{'file':40s} {'lines':>13s} {'%':>6s} {'branches':>13s} {'%':>6s}")
    for name in sorted(per_file):
        line_hit, line_total, branch_hit, branch_total = per_file[name]
        report.append(f"{name:40s} {line_hit:6d}/{line_total:<6d} {percent(line_hit, line_total):6.1f} "
                      f"{branch_hit:6d}/{branch_total:<6d} {percent(branch_hit, branch_total):6.1f}")
    totals = [sum(values[index] for values in per_file.values()) for index in range(4)]
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    report.append(f"{'total':40s} {totals[0]:6d}/{totals[1]:<6d} {line_percent:6.1f} "
                  f"{totals[2]:6d}/{totals[3]:<6d} {branch_percent:6.1f}")
    report.append("")

    report.append("weakest files (lines and branches together)")
    ranked = sorted(per_file, key=lambda name: percent(per_file[name][0] + per_file[name][2],
                                                        per_file[name][1] + per_file[name][3]))
    for name in ranked[:10]:
        values = per_file[name]
        missed = ",".join(str(line) for line in missed_lines[name][:12])
        report.append(f"  {name:40s} {percent(values[0] + values[2], values[1] + values[3]):6.1f}  "
                      f"missed lines {missed}{' ...' if len(missed_lines[name]) > 12 else ''}")
    report.append("")

    report.append("exclusions (points excluded)")
    for rule in rules:
        report.append(f"  {rule['text']:64s} {rule['points']:5d}  {rule['reason']}")
    report.append("")

    report.append("hierarchical block wrappers written by Verilator (points left out)")
    for name, number in sorted(wrappers.items()):
        report.append(f"  {name:64s} {number:5d}")
    report.append("")

    report.append("cover points")
    listed = []
    for line in Path(args.cover_points).read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            label, _, item = line.partition(" ")
            listed.append((label, item.strip()))
    known_missed = {}
    if args.known_missed:
        for line in Path(args.known_missed).read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                label, _, reason = line.partition(" ")
                known_missed[label] = reason.strip()
    cover_missed = []
    for label, item in listed:
        if label not in user_counts:
            verdict = "NOT BUILT"
            cover_missed.append(label)
        elif user_counts[label] == 0 and label in known_missed:
            verdict = "KNOWN MISS"
        elif user_counts[label] == 0:
            verdict = "MISSED"
            cover_missed.append(label)
        else:
            verdict = f"hit {user_counts[label]}"
        report.append(f"  {label:26s} {verdict:12s} {item}")
    unlisted = sorted(set(user_counts) - {label for label, _ in listed})
    for label in unlisted:
        report.append(f"  {label:26s} {'NOT LISTED':12s}")
    report.append("")

    failures = []
    if line_percent < args.target:
        failures.append(f"line coverage {line_percent:.1f}% is below {args.target:g}%")
    if branch_percent < args.target:
        failures.append(f"branch coverage {branch_percent:.1f}% is below {args.target:g}%")
    for rule in rules:
        if not rule["points"]:
            failures.append(f"exclusion on line {rule['line']} ({rule['text']}) excludes nothing")
    if cover_missed:
        failures.append(f"{len(cover_missed)} of {len(listed)} cover points not hit: {' '.join(cover_missed)}")
    if unlisted:
        failures.append(f"cover points missing from {args.cover_points}: {' '.join(unlisted)}")
    if unseen:
        failures.append(f"RTL modules without a coverage point: {' '.join(unseen)}")
    if testbench:
        failures.append(f"coverage points outside {RTL}: {' '.join(sorted(testbench))}")
    report.append(f"{len(dats)} runs merged")
    for dat in not_counted:
        report.append(f"not counted, its test is listed as a known issue: {dat}")
    for label, reason in known_missed.items():
        if user_counts.get(label, 0) == 0:
            report.append(f"not hit, listed as a known issue: {label} ({reason})")
        else:
            report.append(f"hit although listed as a known miss, remove it from the list: {label}")
    report.extend(f"FAIL {failure}" for failure in failures)
    report.append("COVERAGE FAILED" if failures else "COVERAGE PASSED")

    (out / "coverage.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
