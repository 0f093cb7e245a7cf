#!/usr/bin/env python3
"""Replace the reset synchronizer's flip-flops in a flat netlist by a black box."""

import argparse
import re
import sys

CELL = re.compile(r'^[ \t]*(\w+)[ \t]+(\\\S+|\w+)\s*\(((?:\s*\.\w+\([^()]*\)\s*,?)*)\s*\);[ \t]*\n?',
                  re.MULTILINE)
PIN = re.compile(r'\.(\w+)\(([^()]*)\)')
OUTPUT_PINS = {"Y", "QN", "CON", "SN", "H", "L"}
BUFFER = re.compile(r'^(BUF|HB\d|CKBUF)')
INVERTER = re.compile(r'^(INV|CKINV)')
TIE_HIGH = re.compile(r'^TIEHI')


class Netlist:
    def __init__(self, text):
        self.text = text
        self.cells = {}
        self.drivers = {}
        self.readers = {}
        for match in CELL.finditer(text):
            name = match.group(2).lstrip("\\")
            pins = {pin: net.strip() for pin, net in PIN.findall(match.group(3))}
            self.cells[name] = (match.group(1), pins, match)
            for pin, net in pins.items():
                if not net:
                    continue
                if pin in OUTPUT_PINS:
                    self.drivers[net] = (name, pin)
                else:
                    self.readers.setdefault(net, []).append((name, pin))

    def source(self, net):
        """Net and cell behind buffers, and the number of inverters passed."""
        inversions = 0
        while net in self.drivers:
            name, _ = self.drivers[net]
            kind, pins, _ = self.cells[name]
            if BUFFER.match(kind):
                net = pins["A"]
            elif INVERTER.match(kind):
                net = pins["A"]
                inversions += 1
            else:
                return net, kind, inversions
        return net, None, inversions

    def sinks(self, net, seen=None):
        """Pins that a net reaches through buffers and inverters."""
        seen = seen if seen is not None else set()
        reached = []
        for name, pin in self.readers.get(net, []):
            kind, pins, _ = self.cells[name]
            if BUFFER.match(kind) or INVERTER.match(kind):
                if pins["Y"] not in seen:
                    seen.add(pins["Y"])
                    reached += self.sinks(pins["Y"], seen)
            else:
                reached.append((name, pin))
        return reached


def stage_cell(netlist, instance, index):
    pattern = re.compile(re.escape(f"{instance}.chain_q[{index}]") + r'(\$\S*)?$')
    found = [name for name in netlist.cells
             if pattern.match(name) and "CLK" in netlist.cells[name][1]]
    if len(found) != 1:
        sys.exit(f"cut_reset_sync: {len(found)} cells for stage {index} of {instance}")
    return found[0]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--output", required=True)
    parser.add_argument("--instance", default="u_reset_sync")
    parser.add_argument("--module", default="ag_reset_sync")
    parser.add_argument("--clock", default="clk_i")
    parser.add_argument("--reset", default="rst_ni")
    parser.add_argument("--inverter", default="INVx1_ASAP7_75t_R")
    options = parser.parse_args()

    with open(options.netlist, encoding="utf-8") as handle:
        netlist = Netlist(handle.read())
    first = stage_cell(netlist, options.instance, 0)
    last = stage_cell(netlist, options.instance, 1)

    # STRUCTURE
    # Both stages are cleared by the reset port and clocked by the clock port,
    # the first loads a constant one, and the second loads the first.
    problems = []
    for name in (first, last):
        _, pins, _ = netlist.cells[name]
        if not {"CLK", "D", "QN", "RESETN", "SETN"} <= set(pins):
            problems.append(f"{name} is not a flip-flop with clear and preset")
            continue
        if netlist.source(pins["CLK"])[0] != options.clock:
            problems.append(f"{name} is not clocked by {options.clock}")
        net, _, inversions = netlist.source(pins["RESETN"])
        if net != options.reset or inversions % 2:
            problems.append(f"{name} is not cleared by {options.reset}")
        _, kind, inversions = netlist.source(pins["SETN"])
        if kind is None or not TIE_HIGH.match(kind) or inversions % 2:
            problems.append(f"{name} has a preset that can act")
    if problems:
        sys.exit("cut_reset_sync: " + "; ".join(problems))
    _, first_pins, first_match = netlist.cells[first]
    _, last_pins, last_match = netlist.cells[last]
    _, kind, inversions = netlist.source(first_pins["D"])
    if kind is None or not TIE_HIGH.match(kind) or inversions % 2:
        sys.exit(f"cut_reset_sync: {first} does not load a constant one")
    net, _, inversions = netlist.source(last_pins["D"])
    if net != first_pins["QN"] or inversions % 2 != 1:
        sys.exit(f"cut_reset_sync: {last} does not load the output of {first}")
    if netlist.sinks(first_pins["QN"]) != [(last, "D")]:
        sys.exit(f"cut_reset_sync: {first} drives more than {last}")

    # CUT
    # The first stage goes, and the black box with an inverter takes the place
    # of the second, whose cell gives the inverted output.
    out_net = last_pins["QN"]
    box = (f"  {options.module} \\{options.instance} (\n"
           f"    .clk_i({options.clock}),\n"
           f"    .rst_ni({options.reset}),\n"
           f"    .rst_no(cut_reset_n)\n"
           f"  );\n"
           f"  {options.inverter} cut_reset_inverter (\n"
           f"    .Y({out_net}),\n"
           f"    .A(cut_reset_n)\n"
           f"  );\n")
    parts = sorted([(first_match, f"  assign {first_pins['QN']} = 1'b0;\n"), (last_match, box)],
                   key=lambda part: part[0].start())
    text = netlist.text
    pieces = []
    position = 0
    for match, replacement in parts:
        pieces += [text[position:match.start()], replacement]
        position = match.end()
    pieces.append(text[position:])
    text = "".join(pieces)
    declaration = re.search(r'^[ \t]*wire\b[^;]*;\n', text, re.MULTILINE)
    if not declaration:
        sys.exit("cut_reset_sync: no wire declaration in the netlist")
    text = text[:declaration.start()] + "  wire cut_reset_n;\n" + text[declaration.start():]
    with open(options.output, "w", encoding="utf-8") as handle:
        handle.write(text)
    print(f"cut_reset_sync: {first} and {last} replaced by {options.module}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
