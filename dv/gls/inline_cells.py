#!/usr/bin/env python3
"""Copies a netlist with each ASAP7 cell replaced by the gates of its library model: inline_cells.py IN OUT"""
import itertools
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
        self.internal, self.regs, self.gates, self.outputs = [], [], [], []
        body = COMMENT.sub("", SPECIFY.sub("", body))
        for statement in (s.strip() for s in body.split(";")):
            if not statement:
                continue
            if match := DECLARATION.match(statement):
                kind, names = match.groups()
                names = [name.strip() for name in names.split(",")]
                if kind == "output":
                    self.outputs += names
                elif kind == "wire":
                    self.internal += names
                elif kind == "reg":
                    self.regs += names
                continue
            match = GATE.match(statement)
            if not match:
                raise ValueError(f"{name}: cannot read {statement!r}")
            self.gates.append((match.group(1), [net.strip() for net in match.group(2).split(",")]))

    def folded(self):
        """True for a cell of several built-in gates, which becomes one UDP per output."""
        return len(self.gates) > 1 and all(primitive in GATES for primitive, _ in self.gates)

    def udp_name(self, output):
        return f"gls_{self.name}_{output}"

    def udps(self):
        """The UDP text of every output of a folded cell."""
        texts = []
        for output in self.outputs:
            inputs, rows = combinational_table(self, output)
            lines = [f"primitive {self.udp_name(output)} ({output}, {', '.join(inputs)});",
                     f"  output {output};", f"  input {', '.join(inputs)};", "  table"]
            # Rows that give x are left out, because a UDP gives x for every row it does not list
            lines += [f"    {' '.join(combination)} : {value};" for combination, value in rows if value != "x"]
            lines += ["  endtable", "endprimitive"]
            texts.append("\n".join(lines))
        return texts


LOGIC = ("0", "1", "x")
GATES = ("and", "or", "nand", "nor", "xor", "xnor", "not", "buf")


def evaluate(primitive, values):
    """A built-in gate on 0, 1 and x, as the simulator evaluates it."""
    if primitive in ("not", "buf"):
        value = values[0]
        return value if primitive == "buf" or value == "x" else "10"[int(value)]
    if primitive in ("and", "nand"):
        value = "0" if "0" in values else "x" if "x" in values else "1"
    elif primitive in ("or", "nor"):
        value = "1" if "1" in values else "x" if "x" in values else "0"
    else:
        value = "x" if "x" in values else str(values.count("1") % 2)
    if primitive in ("nand", "nor", "xnor") and value != "x":
        value = "10"[int(value)]
    return value


def combinational_table(cell, output):
    """Rows (inputs, output) of one output of a cell made of built-in gates, every input 0, 1 or x.

    The gates are evaluated as a network, so the table holds the same X behaviour as the gates themselves.
    """
    inputs = [port for port in cell.ports if port not in cell.outputs]
    # Gates in an order where each one's sources are known before it
    known, ordered, waiting = {*inputs, "1'b0", "1'b1"}, [], list(cell.gates)
    while waiting:
        ready = [gate for gate in waiting if all(source in known for source in gate[1][1:])]
        if not ready:
            raise ValueError(f"{cell.name}: its gates form a loop")
        for gate in ready:
            waiting.remove(gate)
            ordered.append(gate)
            known.add(gate[1][0])
    rows = []
    for combination in itertools.product(LOGIC, repeat=len(inputs)):
        nets = dict(zip(inputs, combination), **{"1'b0": "0", "1'b1": "1"})
        for primitive, (target, *sources) in ordered:
            nets[target] = evaluate(primitive, [nets[source] for source in sources])
        rows.append((combination, nets.get(output, "x")))
    return inputs, rows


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
        if cell.folded():
            for output in cell.outputs:
                inputs = [port for port in cell.ports if port not in cell.outputs]
                lines.append(f"{indent}{cell.udp_name(output)} ({', '.join(nets[p] for p in [output, *inputs])});")
            count += 1
            return "\n".join(lines)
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


def write_udps(cells, path):
    """The UDPs of every folded cell, in one file for the simulator."""
    texts = [text for cell in sorted(cells.values(), key=lambda c: c.name) if cell.folded() for text in cell.udps()]
    header = "// Generated by dv/gls/inline_cells.py from the ASAP7 cell models\n"
    Path(path).write_text(header + "\n".join(texts) + "\n")


def main():
    if len(sys.argv) < 5:
        sys.exit("usage: inline_cells.py IN OUT UDP_OUT CELL_MODEL...")
    cells = read_cells(sys.argv[4:])
    text, count = inline(Path(sys.argv[1]).read_text(), cells)
    Path(sys.argv[2]).write_text(text)
    write_udps(cells, sys.argv[3])
    print(f"{count} cells inlined")


if __name__ == "__main__":
    main()
