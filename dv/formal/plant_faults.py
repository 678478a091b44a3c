#!/usr/bin/env python3
import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# Each fault is planted in a copy of rtl/ and dv/formal/ under the build folder, and both the proof
# of its unit and the Verilator run of its harness must fail. Text not found, a tool that does not
# start, or a run that passes or fails without an assertion fails the check.
# unit, file, old text, new text, what the fault does
FAULTS = [
    ("beat_queue", "rtl/msn_frame_beat_queue.sv",
     "assign write_slot = pop ? count_r - COUNT_W'(1) : count_r;",
     "assign write_slot = count_r;",
     "a beat written during a pop lands one entry past the end of the queue"),
    ("egress_fifo", "rtl/msn_rx_egress_fifo.sv",
     "second_addr = write_ptr_r[1+:BANK_ADDR_W] + BANK_ADDR_W'(write_ptr_r[0]);",
     "second_addr = write_ptr_r[1+:BANK_ADDR_W];",
     "the second word of a pair written from an odd pointer takes the row of the first"),
    ("egress_fifo", "rtl/msn_rx_egress_fifo.sv",
     "read_en = o_level != '0;",
     "read_en = o_level > LEVEL_W'(1);",
     "the last word is read only once another word follows it"),
    ("tx_ingress", "rtl/msn_tx_ingress.sv",
     "assign fetch_word[1] = fetch_data_r[!fetch_first_r];",
     "assign fetch_word[1] = fetch_data_r[fetch_first_r];",
     "the second fetched word repeats the first"),
    ("tx_ingress", "rtl/msn_tx_ingress.sv",
     "issue_count = 2'(ram_count);",
     "issue_count = '0;",
     "a single word left in the banks is never read"),
    ("rx_latency", "rtl/msn_rx_latency.sv",
     "assign pop  = i_word_out && queue_valid_r[head_r] && queue_r[head_r].first_word == taken_r;",
     "assign pop  = i_word_out && queue_valid_r[head_r];",
     "a block pops at the next client word instead of its first"),
    ("rx_latency", "rtl/msn_rx_latency.sv",
     "head_r <= head_r + 1'b1;",
     "head_r <= tail_r;",
     "a pop drops the blocks queued behind it"),
    ("rx_latency", "rtl/msn_rx_latency.sv",
     "if (push) queue_r[tail_r] <= '{first_word: announced_r, stamp: parsed_stamp_r};",
     "if (push) queue_r[tail_r] <= '{first_word: announced_r, stamp: decoded_stamp_r};",
     "a block is queued with the stamp of the block behind it"),
    ("beat_skid", "rtl/msn_beat_skid.sv",
     "if (ready_r) skid_data_r <= i_data;",
     "skid_data_r <= i_data;",
     "the skid entry takes every offered beat, so a beat held there is overwritten"),
    ("beat_skid", "rtl/msn_beat_skid.sv",
     "else if (out_load) out_valid_r <= !ready_r || i_valid;",
     "else if (out_load) out_valid_r <= i_valid;",
     "the beat in the skid entry is dropped when the output frees with no beat offered"),
    ("beat_skid", "rtl/msn_beat_skid.sv",
     "assign flush    = !i_rst_n || i_srst;",
     "assign flush    = !i_rst_n;",
     "the synchronous reset leaves the held beats in the slice"),
]

SIM_RTL = {
    "beat_queue": ["rtl/msn_pkg.sv", "rtl/msn_frame_beat_queue.sv"],
    "egress_fifo": ["rtl/msn_pkg.sv", "rtl/ram/msn_ram_1r1w.sv", "rtl/msn_rx_egress_fifo.sv"],
    "tx_ingress": ["rtl/msn_pkg.sv", "rtl/ram/msn_ram_1r1w.sv", "rtl/msn_tx_ingress.sv"],
    "rx_latency": ["rtl/msn_pkg.sv", "rtl/msn_rx_latency.sv"],
    "beat_skid": ["rtl/msn_pkg.sv", "rtl/msn_beat_skid.sv"],
}


def run(command, cwd, log):
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT)
    return result.returncode


def assertion_name(work, summary):
    """Signal asserted at the harness line that an sby summary names."""
    match = re.search(r" at (\S+\.sv):(\d+)\.", summary)
    if not match:
        return summary.strip()
    line = (work / "dv" / "formal" / match.group(1)).read_text().splitlines()[int(match.group(2)) - 1]
    name = re.search(r"assert \((\w+)\)", line)
    return name.group(1) if name else line.strip()


def check_fault(index, fault, build):
    unit, path, old, new, _ = fault
    work = build / f"fault{index}"
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(ROOT / "rtl", work / "rtl")
    shutil.copytree(ROOT / "dv" / "formal", work / "dv" / "formal")
    target = work / path
    text = target.read_text()
    if text.count(old) != 1:
        return f"old text found {text.count(old)} times"
    target.write_text(text.replace(old, new))

    # PROOF AND BOUNDED RUN
    # The bounded run leaves out the state assertions, so it names the property that breaks.
    verdicts = {}
    for task in ("prove", "bmc"):
        log = work / f"{task}.log"
        start = time.time()
        code = run(["sby", "-f", "-j", "2", "--prefix", str(work / "proof"), f"msn_{unit}.sby", task],
                   work / "dv" / "formal", log)
        seconds = time.time() - start
        failed = sorted({assertion_name(work, line) for line in log.read_text().splitlines()
                         if "summary:" in line and "failed assertion" in line})
        if code == 0:
            return f"{task} passed"
        if not failed:
            return f"{task} ended with code {code} and no failed assertion"
        verdicts[task] = f"{task} failed in {seconds:.0f} s at {', '.join(failed)}"

    # SIMULATION
    sim_dir = work / "sim"
    build_rc = run(["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
                    "-Werror-USERERROR", "--x-assign", "unique", "--x-initial", "unique", "-j", "2"]
                   + SIM_RTL[unit] + [f"dv/formal/msn_fv_{unit}.sv", f"dv/formal/tb_msn_fv_{unit}.sv",
                                      "--top-module", f"tb_msn_fv_{unit}", "-Mdir", str(sim_dir)],
                   work, work / "sim_build.log")
    if build_rc != 0:
        return "simulation did not build"
    sim_log = work / "sim.log"
    run([str(sim_dir / f"Vtb_msn_fv_{unit}"), "+verilator+rand+reset+2", "+verilator+seed+1"], work,
        sim_log)
    errors = [line for line in sim_log.read_text().splitlines() if "Assertion failed" in line]
    if "TEST PASSED" in sim_log.read_text():
        return "simulation passed"
    if not errors:
        return "simulation failed without an assertion"
    return (f"{verdicts['prove']}\n    {verdicts['bmc']}\n"
            f"    simulation: {errors[0].strip()}")


def main():
    parser = argparse.ArgumentParser(description="Check that each queue harness can fail.")
    parser.add_argument("--build", default="build/formal/faults")
    parser.add_argument("--only", type=int, nargs="*", help="fault numbers to run, from 1")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    caught = True
    for index, fault in enumerate(FAULTS, start=1):
        if args.only and index not in args.only:
            continue
        verdict = check_fault(index, fault, build)
        ok = verdict.startswith("prove failed")
        caught &= ok
        print(f"fault {index} ({fault[0]}: {fault[4]}): {'caught' if ok else 'NOT CAUGHT'}")
        print(f"    {verdict}")
    return 0 if caught else 1


if __name__ == "__main__":
    sys.exit(main())
