#!/usr/bin/env python3
"""Copies a netlist with each ASAP7 cell replaced by the gates of its library model: inline_cells.py IN OUT"""
import re
import sys
from pathlib import Path

MODULE = re.compile(r"^module (\w+)\s*\((.*?)\);(.*?)^endmodule", re.S | re.M)
SPECIFY = re.compile(r"\bspecify\b.*?\bendspecify\b", re.S)
COMMENT = re.compile(r"//[^\n]*")
GATE = re.compile(r"^(\w+)\s*(?:\w+\s*)?\((.*)\)$", re.S)
INSTANCE = re.compile(r"^(\s*)(\w+_ASAP7_75t_R)\s+(\\\S+|\w+)\s*\((.*?)\);", re.S | re.M)
PIN = re.compile(r"\.(\w+)\(([^()]*)\)")
ATTRIBUTE = re.compile(r"^\s*\(\*.*?\*\)\n", re.M)
DECLARATION = re.compile(r"^(input|output|wire|reg)\s+(.*)$", re.S)


class Cell:
    """A library cell: its ports, its internal nets and its gates, each gate a (primitive, nets) pair."""

    def __init__(self, name, ports, body):
        self.name = name
        self.ports = [port.strip() for port in ports.split(",") if port.strip()]
        self.internal, self.regs, self.gates = [], [], []
        body = COMMENT.sub("", SPECIFY.sub("", body))
        for statement in (s.strip() for s in body.split(";")):
            if not statement:
                continue
            if match := DECLARATION.match(statement):
                kind, names = match.groups()
                names = [name.strip() for name in names.split(",")]
                if kind == "wire":
                    self.internal += names
                elif kind == "reg":
                    self.regs += names
                continue
            match = GATE.match(statement)
            if not match:
                raise ValueError(f"{name}: cannot read {statement!r}")
            self.gates.append((match.group(1), [net.strip() for net in match.group(2).split(",")]))


def read_cells(paths):
    cells = {}
    for path in paths:
        text = Path(path).read_text()
        for name, ports, body in MODULE.findall(text):
            cells[name] = Cell(name, ports, body)
    return cells


def inline(text, cells):
    """The netlist's text with every library cell instance replaced by its gates."""
    count = 0
    fresh = 0

    def internal():
        nonlocal fresh
        fresh += 1
        return f"gls_{fresh}"

    def replace(match):
        nonlocal count
        indent, name, instance, pins_text = match.groups()
        cell = cells.get(name)
        if cell is None:
            raise ValueError(f"no library model of {name}")
        # An escaped name ends at white space, which strip() would take away
        pins = {pin: net.strip() + (" " if net.strip().startswith("\\") else "") for pin, net in PIN.findall(pins_text)}
        lines = []
        nets = {}
        for port in cell.ports:
            if pins.get(port):
                nets[port] = pins[port]
            else:
                nets[port] = internal()
                lines.append(f"{indent}wire {nets[port]};")
        for net in cell.internal:
            # The timing checks' delayed copies of a pin are the pin itself without timing
            if net.startswith("delayed_") and net[len("delayed_"):] in nets:
                nets[net] = nets[net[len("delayed_"):]]
            else:
                nets[net] = internal()
                lines.append(f"{indent}wire {nets[net]};")
        for net in cell.regs:
            # A notifier that no timing check drives stays X with no event, the same for every cell
            nets[net] = "gls_notifier"
        for primitive, arguments in cell.gates:
            lines.append(f"{indent}{primitive} ({', '.join(nets.get(a, a) for a in arguments)});")
        count += 1
        return "\n".join(lines)

    # Attributes only cost memory in the simulator
    result = INSTANCE.sub(replace, ATTRIBUTE.sub("", text))
    if count:
        result = re.sub(r"^(module \w+\(.*?\);)", r"\1\n  reg gls_notifier;", result, flags=re.S | re.M)
    return result, count


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: inline_cells.py IN OUT CELL_MODEL...")
    cells = read_cells(sys.argv[3:])
    text, count = inline(Path(sys.argv[1]).read_text(), cells)
    Path(sys.argv[2]).write_text(text)
    print(f"{count} cells inlined")


if __name__ == "__main__":
    main()
