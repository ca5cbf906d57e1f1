#!/usr/bin/env python3
"""Compares inlined cells with the library's: check_inline.py NETLIST TOP (random inputs from X) or --cells"""
import itertools
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

import inline_cells
from run import cell_models, netlist_ports

CYCLES = 2000
RESET_CYCLES = 3
# Inputs that clear or cut the work are raised rarely, so that the unit gets busy between them
RARE = ("rst", "flush", "abort")


def bench(top, ports, seed):
    """Both copies side by side on the same random inputs, every output compared with !== each cycle."""
    rng = random.Random(seed)
    inputs = [(width, name) for direction, width, name in ports if direction == "input" and name != "i_clk"]
    outputs = [(width, name) for direction, width, name in ports if direction == "output"]
    lines = ["`timescale 1ns/1ps", "module tb;", "  reg i_clk = 0;", "  integer cycle, errors = 0, known = 0;"]
    for width, name in inputs:
        lines.append(f"  reg [{width - 1}:0] {name};")
    for width, name in outputs:
        lines.append(f"  wire [{width - 1}:0] {name}_a, {name}_b;")
    for suffix, module in (("a", top), ("b", f"{top}_inlined")):
        connections = [".i_clk(i_clk)"] + [f".{name}({name})" for _, name in inputs] + \
            [f".{name}({name}_{suffix})" for _, name in outputs]
        lines.append(f"  {module} u_{suffix} ({', '.join(connections)});")
    lines.append("  always #1 i_clk = ~i_clk;")
    lines.append("  initial begin")
    for cycle in range(CYCLES):
        for width, name in inputs:
            if any(word in name for word in RARE):
                active = cycle < RESET_CYCLES or rng.random() < 0.005
                value = int(not active) if name.endswith("_n") else int(active)
            else:
                value = rng.getrandbits(width)
            lines.append(f"    {name} = {width}'h{value:x};")
        lines.append("    #2;")
        for _, name in outputs:
            lines.append(f"    if ({name}_a !== {name}_b) begin errors = errors + 1; "
                         f"$display(\"cycle {cycle}: {name} %b against %b\", {name}_a, {name}_b); end")
            lines.append(f"    if (^{name}_a !== 1'bx) known = known + 1;")
    lines += [f"    $display(\"compared {CYCLES} cycles of {len(outputs)} outputs, %0d of them known, "
              "%0d differences\", known, errors);",
              "    $finish;", "  end", "endmodule"]
    return "\n".join(lines) + "\n"


def combinational(cell):
    """A library cell of built-in gates with at least one input, which the cell check compares."""
    return (cell.outputs and len(cell.ports) > len(cell.outputs)
            and all(primitive in inline_cells.GATES for primitive, _ in cell.gates))


def cell_bench(cells):
    """Every combinational cell of the library against its inlined copy, on every input in 0, 1 and x."""
    lines = ["`timescale 1ns/1ps", "module tb;", "  integer errors = 0, rows = 0;"]
    checks = []
    for cell in sorted(cells.values(), key=lambda c: c.name):
        if not combinational(cell):
            continue
        inputs = [port for port in cell.ports if port not in cell.outputs]
        prefix = cell.name.lower()
        lines += [f"  reg {prefix}_{port};" for port in inputs]
        lines += [f"  wire {prefix}_{port}_a, {prefix}_{port}_b;" for port in cell.outputs]
        pins = ", ".join(f".{port}({prefix}_{port})" for port in inputs)
        lines.append(f"  {cell.name} u_{prefix}_a ({pins}, "
                     + ", ".join(f".{port}({prefix}_{port}_a)" for port in cell.outputs) + ");")
        lines.append(f"  {cell.name} u_{prefix}_b ({pins}, "
                     + ", ".join(f".{port}({prefix}_{port}_b)" for port in cell.outputs) + ");")
        for combination in itertools.product("01x", repeat=len(inputs)):
            step = [f"    {prefix}_{port} = 1'b{value};" for port, value in zip(inputs, combination)] + ["    #1;"]
            for port in cell.outputs:
                step.append(f"    rows = rows + 1; if ({prefix}_{port}_a !== {prefix}_{port}_b) begin "
                            f"errors = errors + 1; $display(\"{cell.name} {''.join(combination)}: {port} %b against "
                            f"%b\", {prefix}_{port}_a, {prefix}_{port}_b); end")
            checks += step
    lines += ["  initial begin", *checks,
              "    $display(\"compared %0d cell outputs, %0d differences\", rows, errors);", "    $finish;",
              "  end", "endmodule"]
    return "\n".join(lines) + "\n"


def check_cells():
    """Builds the inlined copy of every cell as a module of the cell's own name and compares the two."""
    cells = inline_cells.read_cells(cell_models())
    with tempfile.TemporaryDirectory() as work:
        work = Path(work)
        copies = []
        for cell in cells.values():
            if not combinational(cell):
                continue
            pins = ", ".join(f".{port}({port})" for port in cell.ports)
            instance = f"  {cell.name} u_cell ({pins});"
            body, _ = inline_cells.inline(instance, cells)
            copies.append(f"module {cell.name}_inlined ({', '.join(cell.ports)});\n"
                          f"  output {', '.join(cell.outputs)};\n"
                          f"  input {', '.join(p for p in cell.ports if p not in cell.outputs)};\n"
                          f"  reg gls_notifier;\n{body}\nendmodule")
        (work / "copies.v").write_text("\n".join(copies) + "\n")
        inline_cells.write_udps(cells, work / "udps.v")
        bench = cell_bench(cells).replace("_ASAP7_75t_R u_", "_ASAP7_75t_R u_")
        # The second instance of each cell is its inlined copy
        bench = re.sub(r"^  (\w+_ASAP7_75t_R) (u_\w+_b) ", r"  \1_inlined \2 ", bench, flags=re.M)
        (work / "tb.v").write_text(bench)
        build = subprocess.run(["iverilog", "-g2012", "-o", str(work / "tb.vvp"), "-s", "tb", str(work / "tb.v"),
                                *map(str, cell_models()), str(work / "udps.v"), str(work / "copies.v")],
                               capture_output=True, text=True)
        if build.returncode != 0:
            sys.exit(f"iverilog failed:\n{build.stderr[-2000:]}")
        run = subprocess.run(["vvp", "-n", str(work / "tb.vvp")], capture_output=True, text=True)
        report = [line for line in run.stdout.splitlines() if not line.startswith(str(work))]
        print("\n".join(report[-20:]))
        summary = [line for line in report if line.startswith("compared ")]
        return 0 if summary and summary[0].endswith(" 0 differences") and "compared 0 " not in summary[0] else 1


def main():
    if sys.argv[1:] == ["--cells"]:
        return check_cells()
    if len(sys.argv) != 3:
        sys.exit(__doc__)
    netlist, top = Path(sys.argv[1]), sys.argv[2]
    cells = inline_cells.read_cells(cell_models())
    with tempfile.TemporaryDirectory() as work:
        work = Path(work)
        text, count = inline_cells.inline(netlist.read_text(), cells)
        (work / "inlined.v").write_text(text.replace(f"module {top}(", f"module {top}_inlined("))
        inline_cells.write_udps(cells, work / "udps.v")
        (work / "tb.v").write_text(bench(top, netlist_ports(netlist, top), 1))
        macros = sorted((Path(__file__).resolve().parents[2] / "rtl" / "models").glob("*.sv"))
        build = subprocess.run(["iverilog", "-g2012", "-o", str(work / "tb.vvp"), "-s", "tb", str(work / "tb.v"),
                                *map(str, cell_models()), *map(str, macros), str(netlist), str(work / "udps.v"),
                                str(work / "inlined.v")],
                               capture_output=True, text=True)
        if build.returncode != 0:
            sys.exit(f"iverilog failed:\n{build.stderr[-2000:]}")
        run = subprocess.run(["vvp", "-n", str(work / "tb.vvp")], capture_output=True, text=True)
        report = run.stdout.strip().splitlines()
        print("\n".join(report[-20:]))
        print(f"{count} cells inlined")
        summary = [line for line in report if line.startswith(f"compared {CYCLES} cycles")]
        return 0 if summary and summary[0].endswith(" 0 differences") and ", 0 of them" not in summary[0] else 1


if __name__ == "__main__":
    sys.exit(main())
