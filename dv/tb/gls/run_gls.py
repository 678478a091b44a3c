#!/usr/bin/env python3
import argparse
import os
import re
import resource
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]
TB_DIR = ROOT / "dv" / "tb" / "gls"
CELL_DIR = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms" / "asap7" / "verilog" / "stdcell"

# DATA OUTPUTS
# Payload and the fields that a valid qualifies may stay X after reset. Every other output of a
# unit is a control output and must be 0 or 1 in every checked cycle.
DATA_OUTPUTS = {
    "msn_regs": ["o_prdata"],
    "msn_tx_ingress": ["o_head_data"],
    "msn_frame_builder": ["o_beat_data", "o_beat"],
    "msn_hd_encoder": ["o_coded_data", "o_coded_beat"],
    "msn_sd_encoder": ["o_coded_data", "o_coded_beat"],
    "msn_tx_gearbox": ["o_line_data"],
    "msn_rx_aligner": ["o_data", "o_frame_pos"],
    "msn_rx_deframer": ["o_len_m_sel", "o_beat_data", "o_beat", "o_beat_hdr_err"],
    "msn_rx_egress": ["o_rx_tdata", "o_payload_word"],
    "msn_rx_latency": ["o_block_stamp"],
    "msn_hd_engine": ["o_ok", "o_count", "o_pos", "o_pos_valid", "o_element", "o_tag"],
    "msn_hd_scheduler": [
        "o_ingest_slot", "o_ingest_entry", "o_ingest_next_entry", "o_ingest_first", "o_issue_pair",
        "o_issue_prev", "o_issue_prev_valid", "o_issue_next", "o_issue_next_valid", "o_issue_slot",
        "o_issue_prev_slot", "o_issue_first", "o_issue_m_sel", "o_issue_t_sel", "o_issue_zero_column",
        "o_issue_final_column", "o_check_pair", "o_check_synd_en", "o_out_slot", "o_out_mode",
        "o_out_uncorrectable", "o_out_hdr_err", "o_out_stamp", "o_discard_slot"],
    "msn_hd_conflict_record": ["o_record"],
    "msn_hd_engine_array": [
        "o_commit_pair", "o_commit_prev", "o_commit_prev_valid", "o_commit_next", "o_commit_next_valid",
        "o_commit_slot", "o_commit_prev_slot", "o_commit_first", "o_commit_m_sel", "o_commit_flip_valid",
        "o_commit_pos", "o_commit_element"],
    "msn_hd_synd_group": ["o_synd"],
    "msn_hd_synd_commit": [
        "o_pair", "o_prev", "o_prev_valid", "o_next", "o_next_valid", "o_own_group", "o_own_synd",
        "o_row_hits", "o_column_hits", "o_column_enable", "o_row_scale", "o_column_scale"],
    "msn_hd_syndrome_store": ["o_read_synd", "o_check_nonzero"],
    "msn_hd_window": ["o_out_beat", "o_out_data", "o_corr_last", "o_corr_ones", "o_corr_zeros"],
    "msn_hd_window_bank": ["o_rd_data"],
    "msn_hd_window_band_row": ["o_band"],
    "msn_hd_window_plane": ["o_rd_data"],
    "msn_hd_window_band": ["o_row_fill_addr", "o_col_fill_addr", "o_band_index", "o_band"],
    "msn_hd_window_out": ["o_data_rd_slot", "o_data_rd_row", "o_data_rd_rows", "o_beat", "o_data",
                          "o_corr_last", "o_corr_ones", "o_corr_zeros"],
    "msn_sd_eng_select": ["o_lrp"],
    "msn_sd_eng_syndrome": ["o_synd1", "o_synd3", "o_parity", "o_test_metric"],
    "msn_sd_eng_algebra": ["o_decode"],
    "msn_sd_eng_metric": ["o_metric", "o_ok", "o_order"],
    "msn_sd_eng_extrinsic": ["o_ext", "o_decision"],
    "msn_sd_engine": ["o_ext", "o_decision"],
    "msn_sd_dec_buffers": ["o_samples", "o_ext"],
    "msn_sd_dec_output": ["o_beat_data", "o_beat", "o_beat_hdr_err", "o_beat_stamp", "o_corr_ones",
                          "o_corr_zeros"],
    "msn_sd_decoder": ["o_beat_data", "o_beat", "o_beat_hdr_err", "o_beat_stamp", "o_corr_ones",
                       "o_corr_zeros"],
    "msn_hd_decoder": ["o_beat_data", "o_beat", "o_beat_hdr_err", "o_beat_stamp", "o_corr_ones",
                       "o_corr_zeros"],
    "msn_fec_hd": ["o_rx_tdata", "o_tx_line_data", "o_prdata"],
    "msn_fec_sd": ["o_rx_tdata", "o_tx_line_data", "o_prdata"],
}

CELL_LINE = re.compile(rb"^\s+(?:[A-Za-z0-9]+_ASAP7_75t_R|fakeregfile_128x64)\s")
PORT_DECL = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+?)\s*;")


def parse_netlist(path, unit, boxes):
    """Ports of the unit's module, its own cell count and its instances of each black box."""
    ports = {}
    cells = 0
    instances = {box: 0 for box in boxes}
    box_line = re.compile(rb"^\s+(" + b"|".join(re.escape(b.encode()) for b in boxes) + rb")\s") if boxes else None
    in_top = False
    header = re.compile(r"^module\s+" + re.escape(unit) + r"\s*\(")
    with open(path, "rb") as netlist:
        for line in netlist:
            if CELL_LINE.match(line):
                cells += 1
                continue
            if box_line is not None:
                match = box_line.match(line)
                if match:
                    instances[match.group(1).decode()] += 1
                    continue
            if line.startswith(b"module"):
                in_top = bool(header.match(line.decode()))
            elif in_top and (b"input" in line or b"output" in line or b"inout" in line):
                match = PORT_DECL.match(line.decode())
                if match:
                    kind, msb, lsb, name = match.groups()
                    width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                    ports[name] = (kind, width)
    return ports, cells, instances


def write_wrapper(path, unit, ports):
    """Wrapper with idle inputs and the outputs split into control and data vectors."""
    data_names = set(DATA_OUTPUTS.get(unit, []))
    control, data, lines = [], [], []
    for name, (kind, width) in ports.items():
        if kind == "output":
            (data if name in data_names else control).append((name, width))
    control_w = max(1, sum(w for _, w in control))
    data_w = max(1, sum(w for _, w in data))
    lines.append("`timescale 1ns / 10ps")
    lines.append("module msn_gls_dut (")
    lines.append("    input i_clk,")
    lines.append("    input i_rst_n,")
    lines.append(f"    output [{control_w - 1}:0] o_control,")
    lines.append(f"    output [{data_w - 1}:0] o_data")
    lines.append(");")
    for group, vector in ((control, "o_control"), (data, "o_data")):
        offset = 0
        for name, width in group:
            lines.append(f"  wire [{width - 1}:0] out_{name};")
            lines.append(f"  assign {vector}[{offset + width - 1}:{offset}] = out_{name};")
            offset += width
        if offset == 0:
            lines.append(f"  assign {vector} = 1'b0;")
    connections = []
    for name, (kind, width) in ports.items():
        if name == "i_clk":
            connections.append(f"    .{name}(i_clk)")
        elif name == "i_rst_n":
            connections.append(f"    .{name}(i_rst_n)")
        elif kind == "output":
            connections.append(f"    .{name}(out_{name})")
        elif name.endswith("ready"):
            connections.append(f"    .{name}({{{width}{{1'b1}}}})")
        else:
            connections.append(f"    .{name}({width}'b0)")
    lines.append(f"  {unit} u_unit (")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("endmodule")
    path.write_text("\n".join(lines) + "\n")
    return control, data, control_w, data_w


def x_ports(group, bits):
    """Names of the ports with an X or Z bit in a vector printed MSB first."""
    names = []
    offset = 0
    total = len(bits)
    for name, width in group:
        field = bits[total - offset - width:total - offset]
        unknown = sum(1 for bit in field if bit not in "01")
        if unknown:
            names.append(name if width == 1 else f"{name} ({unknown} of {width} bits)")
        offset += width
    return names


def limit_memory(limit):
    def apply():
        resource.setrlimit(resource.RLIMIT_AS, (limit, limit))
    return apply


def run_timed(command, log, limit, timeout):
    """Runs a command under /usr/bin/time. Returns status, seconds and peak memory in MB."""
    stats = log.with_suffix(".time")
    full = ["/usr/bin/time", "-f", "%e %M", "-o", str(stats)] + command
    with open(log, "w") as out:
        try:
            status = subprocess.run(full, stdout=out, stderr=subprocess.STDOUT, timeout=timeout,
                                    preexec_fn=limit_memory(limit)).returncode
        except subprocess.TimeoutExpired:
            return "timeout", float(timeout), 0
    try:
        seconds, peak = stats.read_text().split()[-2:]
        return status, float(seconds), int(peak) // 1024
    except (OSError, ValueError):
        return status, 0.0, 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True, help="synthesis work folder")
    parser.add_argument("--out", required=True, help="build folder of the check")
    parser.add_argument("--units", default="", help="units that must have a netlist")
    parser.add_argument("--only", default="", help="check these units alone")
    parser.add_argument("--boxes", action="append", default=[], help="a unit and its black boxes (unit=box box)")
    parser.add_argument("--max-cells", type=int, required=True)
    parser.add_argument("--memory-mb", type=int, default=3000)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--reset-cycles", type=int, default=1)
    parser.add_argument("--check-cycles", type=int, default=16)
    args = parser.parse_args()

    work = Path(args.work)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    boxes = {}
    for entry in args.boxes:
        unit, _, names = entry.partition("=")
        boxes[unit] = names.split()

    units = sorted(set(args.units.split()) | {p.parent.name for p in work.glob("*/netlist.v")})
    if args.only:
        units = args.only.split()
    cell_files = sorted(CELL_DIR.glob("*RVT*.v")) + [CELL_DIR / "empty.v"]
    limit = args.memory_mb * 1024 * 1024
    parsed = {}

    def netlist_of(unit):
        """Netlist files of a unit and its black boxes, and the total cell count."""
        path = work / unit / "netlist.v"
        if not path.exists():
            raise FileNotFoundError(f"no netlist of {unit} in {work}")
        if unit not in parsed:
            parsed[unit] = parse_netlist(path, unit, boxes.get(unit, []))
        ports, cells, instances = parsed[unit]
        files = [path]
        total = cells
        for box, count in instances.items():
            if count:
                box_files, box_cells = netlist_of(box)
                files += [f for f in box_files if f not in files]
                total += count * box_cells
        return files, total

    results = []
    for unit in units:
        start = time.time()
        folder = out / unit
        folder.mkdir(exist_ok=True)
        try:
            files, cells = netlist_of(unit)
        except FileNotFoundError as error:
            results.append(f"FAIL {unit} cells=- {error}")
            print(results[-1], flush=True)
            continue
        if cells > args.max_cells:
            results.append(f"NOT RUN {unit} cells={cells} over the limit of {args.max_cells} cells "
                           f"that Icarus simulates in {args.memory_mb} MB")
            print(results[-1], flush=True)
            continue

        ports = parsed[unit][0]
        control, data, control_w, data_w = write_wrapper(folder / "msn_gls_dut.v", unit, ports)
        compile_command = ["iverilog", "-g2012", "-o", str(folder / "sim.vvp"), "-s", "tb_msn_gls",
                           f"-Ptb_msn_gls.CONTROL_W={control_w}", f"-Ptb_msn_gls.DATA_W={data_w}",
                           f"-Ptb_msn_gls.RESET_CYCLES={args.reset_cycles}",
                           f"-Ptb_msn_gls.CHECK_CYCLES={args.check_cycles}"]
        compile_command += [str(f) for f in cell_files] + [str(TB_DIR / "fakeregfile_128x64.v")]
        compile_command += [str(f) for f in files] + [str(folder / "msn_gls_dut.v"), str(TB_DIR / "tb_msn_gls.sv")]
        status, compile_seconds, compile_mb = run_timed(compile_command, folder / "compile.log", limit,
                                                        args.timeout)
        figures = f"cells={cells}"
        if status != 0:
            results.append(f"FAIL {unit} {figures} compile {status} (see {folder / 'compile.log'})")
            print(results[-1], flush=True)
            continue
        status, sim_seconds, sim_mb = run_timed(["vvp", "-n", str(folder / "sim.vvp")], folder / "sim.log",
                                                limit, args.timeout)
        figures += (f" time={compile_seconds + sim_seconds:.0f}s memory={max(compile_mb, sim_mb)}MB")
        log = (folder / "sim.log").read_text(errors="replace")
        done = re.search(r"^GLS DONE (\d+) (\d+)", log, re.M)
        if status != 0 or not done:
            results.append(f"FAIL {unit} {figures} simulation {status} (see {folder / 'sim.log'})")
            print(results[-1], flush=True)
            continue

        x_control = []
        for match in re.finditer(r"^GLS XCONTROL (\d+) ([01xzXZ]+)", log, re.M):
            for name in x_ports(control, match.group(2)):
                if name not in x_control:
                    x_control.append(name)
        data_bits = re.search(r"^GLS DATA ([01xzXZ]+)", log, re.M).group(1)
        x_data = x_ports(data, data_bits) if data else []
        note = f" data X: {', '.join(x_data)}" if x_data else ""
        if x_control:
            results.append(f"FAIL {unit} {figures} control X: {', '.join(x_control)};{note}")
        elif not control:
            results.append(f"PASS {unit} {figures} no control outputs;{note}")
        else:
            results.append(f"PASS {unit} {figures} {sum(w for _, w in control)} control bits known;{note}")
        print(results[-1], flush=True)

    (out / "summary.txt").write_text("\n".join(results) + "\n")
    passed = sum(1 for line in results if line.startswith("PASS"))
    print(f"GLS {passed} of {len(results)} units passed")
    return 0 if passed == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
