#!/usr/bin/env python3
import argparse
import re
import sys
from array import array

# Output pins of the Yosys gates, flops, arithmetic cells, ROMs and FSMs
GATE_OUTPUTS = {"\\Y", "\\Q", "\\X", "\\CO", "\\RD_DATA", "\\CTRL_OUT"}
SIGNAL_TOKEN = re.compile(r"\{|\}|[\\$]\S+(?:\s+\[\d+(?::\d+)?\])?|\d+'[01xzm-]*")


def pattern_regex(pattern):
    """Regex of a Yosys wire pattern, where % stands for the slice index."""
    text = ""
    for char in pattern:
        if char == "*":
            text += ".*"
        elif char == "?":
            text += "."
        elif char == "%":
            text += r"(?P<index>\d+)"
        else:
            text += re.escape(char)
    # Split bits carry their index in brackets.
    return re.compile(r"\\" + text + r"(?:\[(?P<bit>\d+)\])?$")


def wire_declaration(words):
    width, offset, direction = 1, 0, None
    position = 1
    while position < len(words) - 1:
        if words[position] == "width":
            width = int(words[position + 1])
            position += 2
        elif words[position] == "offset":
            offset = int(words[position + 1])
            position += 2
        elif words[position] in ("input", "output", "inout"):
            direction = words[position]
            position += 2
        else:
            position += 1
    return width, offset, direction


class Netlist:
    def __init__(self, top):
        self.top = top
        self.wires = {}  # name: (width, offset, direction, id of bit 0)
        self.bit_count = 0
        self.connects = []
        self.module_outputs = {}  # module: output port names

    def signal_bits(self, text):
        """Bit ids of an RTLIL signal, least significant first, -1 for a constant bit."""
        chunks = []
        for token in SIGNAL_TOKEN.findall(text):
            if token in "{}":
                continue
            if token[0].isdigit():
                chunks.append([-1] * int(token.split("'")[0]))
                continue
            parts = token.split()
            width, offset, _, base = self.wires[parts[0]]
            if len(parts) == 1:
                low, high = 0, width - 1
            else:
                select = parts[1][1:-1].split(":")
                high = int(select[0]) - offset
                low = int(select[-1]) - offset
            chunks.append(range(base + low, base + high + 1))
        # A concatenation lists its most significant chunk first.
        bits = []
        for chunk in reversed(chunks):
            bits.extend(chunk)
        return bits


def read_declarations(path, top):
    """Wires and connections of the top module and the output ports of every module."""
    netlist = Netlist(top)
    module = None
    in_cell = False
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            keyword = words[0]
            if keyword == "module":
                module = words[1]
                netlist.module_outputs[module] = set()
            elif module is None:
                continue
            elif keyword == "cell":
                in_cell = True
            elif keyword == "end":
                if in_cell:
                    in_cell = False
                else:
                    module = None
            elif keyword == "wire":
                width, offset, direction = wire_declaration(words)
                if direction == "output":
                    netlist.module_outputs[module].add(words[-1])
                if module == top:
                    netlist.wires[words[-1]] = (width, offset, direction, netlist.bit_count)
                    netlist.bit_count += width
            elif keyword == "connect" and not in_cell and module == top:
                netlist.connects.append(line.split(None, 1)[1])
    return netlist


def main():
    parser = argparse.ArgumentParser(
        description="Mark the cells of a flat RTLIL module with the slice of their input cone."
    )
    parser.add_argument("--top", required=True)
    parser.add_argument("--partition", required=True, help="pattern and slice width pairs")
    parser.add_argument("--blackboxes", default="")
    parser.add_argument("source")
    parser.add_argument("target")
    args = parser.parse_args()

    top_name = "\\" + args.top
    netlist = read_declarations(args.source, top_name)
    if top_name not in netlist.module_outputs:
        sys.exit(f"{args.top} not found")
    blackboxes = {"\\" + name for name in args.blackboxes.split()}

    # ALIASES
    alias = array("i", range(netlist.bit_count))

    def find(bit):
        root = bit
        while alias[root] != root:
            root = alias[root]
        while alias[bit] != root:
            alias[bit], bit = root, alias[bit]
        return root

    for text in netlist.connects:
        tokens = SIGNAL_TOKEN.findall(text)
        depth, split = 0, None
        for position, token in enumerate(tokens):
            depth += token == "{"
            depth -= token == "}"
            if depth == 0:
                split = position + 1
                break
        left = netlist.signal_bits(" ".join(tokens[:split]))
        right = netlist.signal_bits(" ".join(tokens[split:]))
        for left_bit, right_bit in zip(left, right):
            if left_bit >= 0 and right_bit >= 0:
                alias[find(left_bit)] = find(right_bit)
    netlist.connects = None

    # SLICE STARTS
    words = args.partition.split()
    if len(words) % 2:
        sys.exit("partition needs pattern and width pairs")
    entries = []
    start_entries = {}
    for pattern, slice_bits in zip(words[::2], words[1::2]):
        slice_bits = int(slice_bits)
        regex = pattern_regex(pattern)
        starts = {}
        for name, (width, _, _, base) in netlist.wires.items():
            match = regex.match(name)
            if not match:
                continue
            for index in range(width):
                if slice_bits > 0:
                    position = index if match.group("bit") is None else int(match.group("bit"))
                    key = position // slice_bits
                else:
                    key = int(match.group("index"))
                bit = find(base + index)
                starts.setdefault(key, set()).add(bit)
                start_entries[bit] = True
        if not starts:
            sys.exit(f"{pattern} matched no wires")
        entries.append((pattern, starts))

    stop = array("b", bytes(netlist.bit_count))
    for width, _, direction, base in netlist.wires.values():
        if direction == "output":
            for index in range(width):
                stop[find(base + index)] = 1

    # CELLS
    driver = array("i", [-1]) * netlist.bit_count
    input_start = array("i")
    input_bits = array("i")
    readers = {}
    cell_count = 0
    module = None
    cell_type = None
    with open(args.source) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            keyword = words[0]
            if keyword == "module":
                module = words[1]
            elif module != top_name:
                continue
            elif keyword == "cell":
                cell_type = words[1]
                input_start.append(len(input_bits))
                cell_count += 1
            elif keyword == "connect" and cell_type is not None:
                if cell_type in blackboxes:
                    continue
                outputs = netlist.module_outputs.get(cell_type, GATE_OUTPUTS)
                is_output = words[1] in outputs
                for bit in netlist.signal_bits(line.split(None, 2)[2]):
                    if bit < 0:
                        continue
                    bit = find(bit)
                    if is_output:
                        driver[bit] = cell_count - 1
                    else:
                        input_bits.append(bit)
                        if bit in start_entries:
                            readers.setdefault(bit, []).append(cell_count - 1)
            elif keyword == "end":
                if cell_type is not None:
                    cell_type = None
                else:
                    module = None
    input_start.append(len(input_bits))

    # CONES
    # The cones are traced here because Yosys select expansion rescans the whole module for
    # every logic level. Cells are known by their position, so that no name is kept.
    owner = array("i", [-1]) * cell_count
    labels = []
    for entry, (pattern, starts) in enumerate(entries):
        for key in sorted(starts):
            label = len(labels)
            labels.append(f"slice_{entry}_{key}")
            start_bits = starts[key]
            for bit in start_bits:
                for cell in readers.get(bit, []):
                    owner[cell] = label
            seen = set()
            pending = list(start_bits)
            while pending:
                bit = pending.pop()
                if bit in seen:
                    continue
                seen.add(bit)
                if stop[bit] and bit not in start_bits:
                    continue
                cell = driver[bit]
                if cell < 0 or owner[cell] == label:
                    continue
                owner[cell] = label
                pending.extend(input_bits[input_start[cell] : input_start[cell + 1]])
        print(f"Partitioning {args.top} by {pattern} into {len(starts)} slices")

    placed = sum(1 for label in owner if label >= 0)
    if placed == 0:
        sys.exit("no cell was placed in a slice")

    # ANNOTATED NETLIST
    cell_index = 0
    module = None
    with open(args.source) as source, open(args.target, "w") as target:
        for line in source:
            words = line.split()
            if words and words[0] == "module":
                module = words[1]
            elif words and words[0] == "cell" and module == top_name:
                label = owner[cell_index]
                cell_index += 1
                if label >= 0:
                    indent = line[: len(line) - len(line.lstrip())]
                    target.write(f'{indent}attribute \\submod "{labels[label]}"\n')
            target.write(line)
    print(f"{placed} of {cell_count} cells placed in slices")


if __name__ == "__main__":
    main()
