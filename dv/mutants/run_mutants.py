#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# A row runs the make target that make test runs for its test, in a copy of the tree with the fault
# applied, so the recipe (file list, model vectors, seeds, hierarchical blocks, coverage) follows the
# Makefile. Its compiles then hit the entries that make test left in the compile cache, and only the
# C++ that the fault changes is compiled again. A test column can add make variables to the target
# (unit:tb_msn_sd_decoder SD_DECODER_SEEDS=1).
TOP_LISTS = {"top": ("top", "dv/tests/tests.txt"), "top-sd": ("top-sd", "dv/tests/tests_sd.txt")}

# Unit targets whose simulator is named after another testbench
SIMULATORS = {"tb_msn_hd_window_e16": "Vtb_msn_hd_window"}

# Seconds that a row of each test took after make test, proof aside, so that the longest rows start
# first and the short ones fill in beside them. A fault that changes a class of the generated C++
# misses the cache for the whole testbench, and its row is listed by itself.
ROW_SECONDS = {
    "M40": 1100,
    "tb_msn_hd_engine_array": 200,
    "tb_msn_sd_decoder": 150,
    "tb_msn_hd_syndrome_store": 150,
    "tb_msn_hd_window": 120,
    "tb_msn_hd_encoder": 60,
}
PROOF_SECONDS = {"M20": 230, "M47": 150, "M08": 20, "M31": 30}

# Peak memory in GB and compile jobs of a row. A row starts only while the rows running with it stay
# within the memory given to the runner.
ROW_MEMORY = {"tb_msn_hd_engine_array": 4, "tb_msn_hd_syndrome_store": 1.5}
MEMORY_DEFAULT = 1
ROW_JOBS = {"tb_msn_hd_engine_array": 4}
JOBS_DEFAULT = 2

# Lines by which a testbench reports a failed check, assertion or its cycle watchdog
FAILURE = re.compile(r"%Fatal|%Error|^TEST FAILED|^\S+\s+[\d.]+ s\s+FAIL", re.M)
NOT_A_CHECK = re.compile(r"did not converge|Segmentation fault|core dumped", re.I)

# Binaries of the smtbmc solvers, and the wall-clock limit of a sequential proof beyond the one
# that the proof file sets for sby itself
SOLVERS = {"yices": "yices-smt2", "boolector": "boolector", "bitwuzla": "bitwuzla", "z3": "z3"}
SBY_LIMIT = 4200


def load(table):
    rows = []
    lines = Path(table).read_text().splitlines()
    keys = lines[1].split("\t")
    for line in lines[2:]:
        if line.strip():
            rows.append(dict(zip(keys, line.split("\t"))))
    return rows


def copy_tree(work):
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", ".pytest_cache")
    for name in ("rtl", "dv"):
        shutil.copytree(ROOT / name, work / name, ignore=ignore)
    shutil.copy2(ROOT / "Makefile", work / "Makefile")


def plant(row, work):
    target = work / row["file"]
    if not target.exists():
        return False
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def recipe(row, work):
    """Make target, simulator and run logs of the row's test inside the copy."""
    kind, name = test_name(row, kind=True)
    if kind == "unit":
        folder = Path("build/unit") / name
        return (f"{folder}/run.ok", folder / SIMULATORS.get(name, f"V{name}"), [folder / "run*.log"],
                test_variables(row))
    target, tests = TOP_LISTS[kind]
    test_list = work / tests
    kept = [line for line in test_list.read_text().splitlines() if line.split()[:1] == [name]]
    if not kept:
        return None
    test_list.write_text(kept[0] + "\n")
    folder = Path("build/top" if kind == "top" else "build/top_sd")
    return (target, folder / f"Vtb_msn_fec_{'hd' if kind == 'top' else 'sd'}", [folder / name / "*.log"],
            test_variables(row))


def stop(process):
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass
    process.wait()


def tidy(work):
    """Keeps a row's top-level logs and removes its copy, builds and proof folders, so that the
    table's rows together take no more disk than the rows running at once."""
    for path in work.iterdir():
        if path.is_dir():
            shutil.rmtree(path, ignore_errors=True)
        elif path.suffix != ".log":
            path.unlink()


def test_name(row, kind=False):
    """Testbench or top-level test of a row, with its kind if asked."""
    parts = row["test"].split()[0].split(":", 1)
    return tuple(parts) if kind else parts[-1]


def test_variables(row):
    return row["test"].split()[1:]


def estimate(row):
    proof = re.search(r"dv/mutants/(eqy|sby)/", row.get("resolution") or "")
    seconds = ROW_SECONDS.get(row["id"], ROW_SECONDS.get(test_name(row), 30))
    return seconds + (PROOF_SECONDS.get(row["id"], 30) if proof else 0)


def memory(row):
    return ROW_MEMORY.get(test_name(row), MEMORY_DEFAULT)


def run_all(rows, workers, budget, task):
    """Runs the rows longest first on the given number of workers, holding a row back while the
    rows running would pass the memory budget with it. A row always starts on an idle runner."""
    pending = sorted(rows, key=estimate, reverse=True)
    running = {"rows": 0, "memory": 0.0}
    results = {}
    errors = []
    ready = threading.Condition()

    def next_row():
        while pending:
            row = next((row for row in pending
                        if running["rows"] == 0 or running["memory"] + memory(row) <= budget), None)
            if row is not None:
                pending.remove(row)
                running["rows"] += 1
                running["memory"] += memory(row)
                return row
            ready.wait()
        return None

    def worker():
        while True:
            with ready:
                row = next_row()
            if row is None:
                return
            try:
                results[row["id"]] = task(row)
            except Exception as error:
                errors.append(error)
            finally:
                with ready:
                    running["rows"] -= 1
                    running["memory"] -= memory(row)
                    ready.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(workers)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    if errors:
        raise errors[0]
    return results


def run_one(row, build, settings):
    work = build / row["id"]
    try:
        return run_row(row, work, settings)
    finally:
        if work.exists():
            tidy(work)


def run_row(row, work, settings):
    copy_tree(work)
    if not plant(row, work):
        return report(row, work, "gone", "line no longer matches the table", 0.0)
    made = recipe(row, work)
    if made is None:
        return report(row, work, "gone", f"no test {row['test']} in the test list", 0.0)
    verdict, detail, seconds = run_make(row, work, made, settings)
    # A failed build is tried once more from scratch, because the link of the hierarchical SD
    # decoder testbench can fail on an engine library archived before all its objects were built.
    if verdict == "build-error":
        shutil.rmtree(work / "build", ignore_errors=True)
        verdict, detail, seconds = run_make(row, work, made, settings)
    if verdict == "survived":
        start = time.time()
        proof = prove(row, work)
        if proof is not None:
            verdict = "proved equivalent" if proof[0] else "survived, proof failed"
            detail = f"proof {time.time() - start:.0f} s" + (f", {proof[1]}" if proof[1] else "")
            seconds += time.time() - start
    return report(row, work, verdict, detail, seconds)


def report(row, work, verdict, detail, seconds):
    hits, compiles = cache_counts(work)
    print(f"{row['id']}\t{verdict}\t{seconds:.0f} s\tcache {hits}/{compiles}", flush=True)
    return row["id"], verdict, detail, seconds


def run_make(row, work, made, settings):
    target, sim, logs, variables = made
    start = time.time()
    jobs = min(settings.jobs, ROW_JOBS.get(test_name(row), JOBS_DEFAULT))
    command = ["make", "BUILD=build", f"JOBS={jobs}", "SIM_JOBS=1", f"COVERAGE={settings.coverage}", target] + variables
    environment = dict(os.environ, CCACHE_STATSLOG=str(work / "ccache.log"))
    with open(work / "make.log", "w") as log:
        process = subprocess.Popen(command, cwd=work, stdout=log, stderr=subprocess.STDOUT, env=environment,
                                   start_new_session=True)
        built_at = None
        while process.poll() is None:
            time.sleep(2)
            now = time.time()
            if built_at is None and (work / sim).exists():
                built_at = now
            if built_at is None and now - start > settings.build_limit:
                stop(process)
                return "timeout", f"build past {settings.build_limit} s", now - start
            if built_at is not None and now - built_at > settings.run_limit:
                stop(process)
                return "timeout", f"test past {settings.run_limit} s", now - start
    verdict, detail = judge(work, sim, logs, process.returncode)
    return verdict, detail, time.time() - start


def cache_counts(work):
    """Compiles of a row that hit the compile cache, and all its compiles."""
    path = work / "ccache.log"
    if not path.exists():
        return 0, 0
    results = path.read_text(errors="replace").split("# ")[1:]
    hits = sum(1 for result in results if re.search(r"^(direct|preprocessed)_cache_hit$", result, re.M))
    return hits, len(results)


def judge(work, sim, logs, returncode):
    if returncode == 0:
        return "survived", ""

    # A failure counts as a kill only once the simulator has run and a check has reported it
    output = [work / "make.log"] + [path for pattern in logs for path in work.glob(str(pattern))]
    if not (work / sim).exists() or len(output) == 1:
        text = (work / "make.log").read_text(errors="replace").strip().splitlines()
        errors = [line for line in text if line.startswith("%Error") or "rror:" in line]
        return "build-error", (errors[:1] or text[-1:] or ["no output"])[0][:100]
    text = "\n".join(path.read_text(errors="replace") for path in output)
    failures = [line for line in text.splitlines() if FAILURE.search(line) and not NOT_A_CHECK.search(line)]
    if not failures:
        return "no-verdict", "the test failed without a check reporting it"
    return "killed", failures[0].strip()[:100]


def prove(row, work):
    """Runs the proof named by a resolution of "proved equivalent", original against mutant."""
    resolution = row.get("resolution") or ""
    match = re.search(r"dv/mutants/((eqy|sby)/\S+\.(?:eqy|sby))", resolution)
    if not resolution.startswith("proved equivalent") or not match:
        return None
    committed = Path(__file__).parent / match.group(1)
    if not committed.exists():
        return False, f"no proof {match.group(1)}"
    script = committed.read_text().replace("@GOLD@", str(ROOT)).replace("@GATE@", str(work))
    if match.group(2) == "eqy":
        (work / "proof.eqy").write_text(script)
        result = subprocess.run(["eqy", "-f", "-j", "2", "-d", str(work / "eqy"), str(work / "proof.eqy")],
                                cwd=work, capture_output=True, text=True)
        (work / "eqy.log").write_text(result.stdout + result.stderr)
        passed = result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout
        return passed, "" if passed else "eqy proof failed"
    return prove_sby(row, work, script)


def sections(script):
    found = {}
    name = None
    for line in script.splitlines():
        if line.startswith("[") and line.rstrip().endswith("]"):
            name = line.strip()[1:-1]
            found[name] = []
        elif name is not None and line.strip() and not line.startswith("#"):
            found[name].append(line.strip())
    return found


def prove_sby(row, work, script):
    """A sequential proof from reset passes only if sby reports PASS for every task."""
    parts = sections(script)
    tools = ["sby", "yosys"]
    for engine in parts.get("engines", []):
        words = engine.split()
        if words[0] == "abc":
            tools.append("yosys-abc")
        elif words[0] == "smtbmc":
            solver = next((word for word in words[1:] if not word.startswith("-")), "yices")
            tools.append(SOLVERS.get(solver, solver))
    missing = [tool for tool in tools if shutil.which(tool) is None]
    if missing:
        return False, "missing tool: " + " ".join(missing)

    # The committed proof must match the module's ports as they are now.
    check = subprocess.run([sys.executable, str(Path(__file__).parent / "sby" / "make_proofs.py"), "--check",
                            row["id"]], capture_output=True, text=True)
    if check.returncode != 0:
        return False, (check.stderr.strip() or check.stdout.strip() or "proof check failed")[:100]

    (work / "proof.sby").write_text(script)
    tasks = parts.get("tasks", [])
    environment = dict(os.environ, TMPDIR="/tmp")
    command = ["sby", "-f", "-j", "2", "--prefix", str(work / "sby"), str(work / "proof.sby")]
    with open(work / "sby.log", "w") as log:
        process = subprocess.Popen(command, cwd=work, stdout=log, stderr=subprocess.STDOUT, env=environment,
                                   start_new_session=True)
        try:
            process.wait(timeout=SBY_LIMIT)
        except subprocess.TimeoutExpired:
            stop(process)
            return False, f"sby past {SBY_LIMIT} s"
    output = (work / "sby.log").read_text(errors="replace")
    done = re.findall(r"DONE \((\w+)", output)
    passed = process.returncode == 0 and len(done) == max(1, len(tasks)) and set(done) == {"PASS"}
    return passed, "" if passed else f"sby {' '.join(done) or 'gave no status'}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count(), help="cores to use, one row on each")
    parser.add_argument("--memory", type=float, default=12, help="GB for the rows running together")
    parser.add_argument("--coverage", choices=("0", "1"), default="1", help="COVERAGE of make test")
    parser.add_argument("--build-limit", type=int, default=3600, help="wall-clock seconds for a build")
    parser.add_argument("--run-limit", type=int, default=1200, help="wall-clock seconds for a test")
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()

    rows = [row for row in load(args.table) if not args.only or row["id"] in args.only]
    if args.only and len(rows) != len(args.only):
        print("unknown rows: " + " ".join(sorted(set(args.only) - {row["id"] for row in rows})))
        sys.exit(1)
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    # The Makefile points the cache at its build folder. Run on its own, the runner takes the cache
    # beside its build folder, as make mutants does.
    if shutil.which("ccache"):
        os.environ.setdefault("OBJCACHE", "ccache")
        os.environ.setdefault("CCACHE_DIR", str(build.parent / "ccache"))
        os.environ.setdefault("CCACHE_BASEDIR", str(ROOT))
        os.environ.setdefault("CCACHE_NOHASHDIR", "1")
    else:
        print("no ccache: every row compiles its testbench in full")
    done = run_all(rows, max(1, args.jobs), args.memory, lambda row: run_one(row, build, args))
    results = [done[row["id"]] for row in rows]

    resolution = {row["id"]: (row.get("resolution") or "").strip() for row in rows}
    waived = {ident for ident, text in resolution.items() if text.startswith("waived:")}
    known = {ident for ident, text in resolution.items() if text.startswith("known issue:")}
    proved = {ident for ident, verdict, _, _ in results if verdict == "proved equivalent"}
    failures = 0
    if len(waived) > 2:
        print(f"{len(waived)} waivers, at most two are allowed")
        failures += 1
    for (ident, verdict, detail, seconds), row in zip(results, rows):
        note = resolution[ident] if verdict != "killed" else ""
        text = ", ".join(part for part in (detail, note) if part)
        print(f"{ident}\t{row['unit']}\t{row['test']}\t{verdict}\t{seconds:.0f} s\t{text}")
        if verdict != "killed" and ident not in proved and ident not in waived | known:
            failures += 1
    killed = sum(1 for _, verdict, _, _ in results if verdict == "killed")
    left = [(ident, verdict) for ident, verdict, _, _ in results if verdict != "killed" and ident not in proved]
    survived_known = sum(1 for ident, _ in left if ident in known)
    survived_waived = sum(1 for ident, _ in left if ident in waived)
    print(f"mutants: {killed} killed, {len(proved)} proved equivalent, {survived_waived} waived, "
          f"{survived_known} listed as known issues, "
          f"{len(left) - survived_waived - survived_known} unresolved")
    hits, compiles = [sum(counts) for counts in zip(*(cache_counts(build / row["id"]) for row in rows))]
    if compiles:
        print(f"compile cache: {hits} of {compiles} compiles hit ({100 * hits / compiles:.0f}%)")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
