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


def flip_flops(netlist, instance, register):
    """Cells of one register of the instance, by bit."""
    pattern = re.compile(re.escape(f"{instance}.{register}") + r'(?:\[(\d+)\])?(\$\S*)?$')
    found = {}
    for name, (_, pins, _) in netlist.cells.items():
        match = pattern.match(name)
        if match and "CLK" in pins:
            bit = int(match.group(1) or 0)
            if bit in found:
                sys.exit(f"cut_reset_sync: two cells for {register}[{bit}] of {instance}")
            found[bit] = name
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--output", required=True)
    parser.add_argument("--instance", default="u_reset_sync")
    parser.add_argument("--module", default="ag_reset_sync")
    parser.add_argument("--copies", type=int, default=1, help="copies of the last stage")
    parser.add_argument("--clock", default="clk_i")
    parser.add_argument("--reset", default="rst_ni")
    parser.add_argument("--inverter", default="INVx1_ASAP7_75t_R")
    options = parser.parse_args()

    with open(options.netlist, encoding="utf-8") as handle:
        netlist = Netlist(handle.read())
    chain = flip_flops(netlist, options.instance, "chain_q")
    copies = flip_flops(netlist, options.instance, "release_q")
    if sorted(chain) != [0]:
        sys.exit(f"cut_reset_sync: first stage of {options.instance} not found once ({len(chain)} cells)")
    if sorted(copies) != list(range(options.copies)):
        sys.exit(f"cut_reset_sync: {len(copies)} copies of the last stage of {options.instance}, "
                 f"{options.copies} expected")
    first = chain[0]
    lasts = [copies[bit] for bit in range(options.copies)]

    # STRUCTURE
    # Every stage is cleared by the reset port and clocked by the clock port,
    # the first loads a constant one, and each copy of the last loads the first.
    problems = []
    for name in [first] + lasts:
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
    _, kind, inversions = netlist.source(first_pins["D"])
    if kind is None or not TIE_HIGH.match(kind) or inversions % 2:
        sys.exit(f"cut_reset_sync: {first} does not load a constant one")
    for last in lasts:
        net, _, inversions = netlist.source(netlist.cells[last][1]["D"])
        if net != first_pins["QN"] or inversions % 2 != 1:
            sys.exit(f"cut_reset_sync: {last} does not load the output of {first}")
    if sorted(netlist.sinks(first_pins["QN"])) != sorted((last, "D") for last in lasts):
        sys.exit(f"cut_reset_sync: {first} drives more than the last stage")

    # CUT
    # The first stage goes, and the black box with an inverter for each copy
    # takes the place of the last stage, whose cells give the inverted output.
    box = (f"  {options.module} \\{options.instance} (\n"
           f"    .clk_i({options.clock}),\n"
           f"    .rst_ni({options.reset}),\n"
           f"    .rst_no(cut_reset_n)\n"
           f"  );\n")
    parts = [(first_match, f"  assign {first_pins['QN']} = 1'b0;\n")]
    for bit, last in enumerate(lasts):
        _, last_pins, last_match = netlist.cells[last]
        inverter = (f"  {options.inverter} cut_reset_inverter_{bit} (\n"
                    f"    .Y({last_pins['QN']}),\n"
                    f"    .A(cut_reset_n[{bit}])\n"
                    f"  );\n")
        parts.append((last_match, (box if bit == 0 else "") + inverter))
    parts.sort(key=lambda part: part[0].start())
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
    text = (text[:declaration.start()] + f"  wire [{options.copies - 1}:0] cut_reset_n;\n"
            + text[declaration.start():])
    with open(options.output, "w", encoding="utf-8") as handle:
        handle.write(text)
    print(f"cut_reset_sync: {first} and {options.copies} copies of the last stage "
          f"replaced by {options.module}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
