#!/usr/bin/env python3
"""The small build's irb_top at gate level in Icarus, from unit and level netlists: dv/gls/top_small.py [--synth]"""
import argparse
import json
import logging
import os
import re
import signal
import subprocess
import sys
import threading
import time
from collections import Counter
from pathlib import Path

import inline_cells
import top_synth
from run import (GlsError, ROOT, cell_models, check_icarus, netlist_ports, run_test, write_summary)

sys.path.insert(0, str(ROOT / "dv" / "tests" / "top"))
import irb_unit  # noqa: E402

BUILD = top_synth.BUILD
WORK = top_synth.WORK
SIM = WORK / "sim"
TEST_ENV = {"IRB_BUILD": BUILD, "PYTHONWARNINGS": "ignore::DeprecationWarning",
            "COCOTB_REWRITE_ASSERTION_FILES": "test_*.py top_*.py"}
# Control outputs of irb_top
TOP_CONTROL = ("o_irq", "s_axil_awready", "s_axil_wready", "s_axil_bvalid", "s_axil_arready", "s_axil_rvalid",
               "m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "m_axi_arvalid", "m_axi_rready",
               "s_axis_tready", "m_axis_tvalid")
CELL = re.compile(r"^\s*(\\\S+|\w+)\s+(?:#\(.*?\)\s+)?(\\\S+|\w+)\s*\((.*?)\);", re.S | re.M)
PIN = re.compile(r"\.(\w+)\(([^()]*)\)")
CLOCK_PINS = {"CLK", "clk", "rclk", "wclk"}


# Assembly

def read_variants():
    """{module: {variant: parameters}} as dv/gls/top_synth.py found them."""
    path = WORK / "variants.txt"
    if not path.is_file():
        raise GlsError(f"no {path.relative_to(ROOT)} (dv/gls/top_synth.py writes it)")
    variants = {}
    for line in path.read_text().splitlines():
        module, variant, *pairs = line.split()
        variants.setdefault(module, {})[variant] = {name: int(value) for name, value in
                                                    (pair.split("=") for pair in pairs)}
    return variants


def module_name(unit, variant):
    return unit if variant == "base" else f"{unit}__{variant}"


def sources(text, boxes):
    """The RTL files a netlist depends on: those its cells name, every package and each black box's own file.

    A change to one unit then leaves the other netlists in use, so that only that unit is synthesized again.
    """
    named = set(re.findall(r"\brtl/([\w/]+\.sv)", text)) | {f"{box}.sv" for box in boxes}
    found = [path for path in irb_unit.read_filelist(BUILD)
             if path.name.endswith("_pkg.sv") or str(path.relative_to(ROOT / "rtl")) in named]
    missing = named - {str(path.relative_to(ROOT / "rtl")) for path in found}
    if missing:
        raise GlsError(f"the netlist names RTL files that the {BUILD} file list does not: {' '.join(sorted(missing))}")
    return found


def renamed(unit, variant, boxes):
    """A netlist's text with its module renamed for the variant and each black box named for its parameters."""
    netlist = top_synth.netlist_path(unit, variant)
    if not netlist.is_file():
        raise GlsError(f"no netlist of {unit} {variant} at {netlist.relative_to(ROOT)}")
    text = netlist.read_text()
    newer = [path.name for path in sources(text, boxes) if path.stat().st_mtime > netlist.stat().st_mtime]
    if newer:
        raise GlsError(f"the {unit} {variant} netlist is older than {' '.join(newer[:3])}")
    header = f"module {unit}("
    if text.count(header) != 1:
        raise GlsError(f"{netlist.relative_to(ROOT)} does not hold exactly one module {unit}")
    text = text.replace(header, f"module {module_name(unit, variant)}(")

    def rename(match):
        box, body, instance = match.groups()
        if box not in boxes:
            return match.group(0)
        parameters = {name: top_synth.value_of(value) for name, value in top_synth.PARAMETER.findall(body)}
        chosen, _ = top_synth.variant_of(box, parameters)
        return f"  {module_name(box, chosen)} {instance} ("

    return top_synth.INSTANCE.sub(rename, text)


def assemble():
    """Writes one file per netlist under WORK/netlists and gives their paths and the cells of each."""
    variants = read_variants()
    boxes = {top: set(units) for top, units in top_synth.levels()}
    folder = WORK / "netlists"
    folder.mkdir(parents=True, exist_ok=True)
    files = []
    for unit, found in sorted(variants.items()):
        for variant in sorted(found):
            path = folder / f"{module_name(unit, variant)}.v"
            path.write_text(renamed(unit, variant, boxes.get(unit, set())))
            files.append(path)
    return files


# Clock

def clock_depths(files):
    """Counts of (buffers and inverters from irb_top's i_clk, root net) over every flip-flop and macro clock pin.

    Each module is read on its own, and the depths of a module add up through the clock port of every instance.
    """
    modules = {}
    for path in files:
        for name, body in re.findall(r"^module (\w+)\((.*?)^endmodule", path.read_text(), re.S | re.M):
            driver, sinks, children = {}, [], []
            for cell, _, pins_text in CELL.findall(body):
                pins = {pin: net.strip() for pin, net in PIN.findall(pins_text)}
                if cell.startswith(("BUF", "CKINV", "INV", "HB")) and "A" in pins and "Y" in pins:
                    driver[pins["Y"]] = pins["A"]
                elif cell.startswith(("DFF", "fake", "SDF", "ASYNC", "DHL", "DLL", "ICG")):
                    sinks += [net for pin, net in pins.items() if pin in CLOCK_PINS]
                elif "i_clk" in pins:
                    children.append((cell, pins["i_clk"]))
            modules[name] = (driver, sinks, children)

    def root(driver, net):
        depth = 0
        while net in driver and depth <= len(driver):
            net, depth = driver[net], depth + 1
        return depth, net

    depths = Counter()

    def walk(name, offset):
        if name not in modules:
            raise GlsError(f"no netlist of module {name}")
        driver, sinks, children = modules[name]
        for net in sinks:
            depth, start = root(driver, net)
            depths[(offset + depth, "i_clk" if start == "i_clk" else f"{name}.{start}")] += 1
        for child, net in children:
            depth, start = root(driver, net)
            if start != "i_clk":
                depths[(offset + depth, f"{name}.{start} into {child}")] += 1
                continue
            walk(child, offset + depth)

    walk("irb_top", 0)
    return depths


# Memory

class MemoryWatch:
    """Follows the peak memory of this process's children and stops them past top_synth.MEMORY_LIMIT."""

    def __init__(self):
        self.peak = 0
        self.stopped = False
        self.done = threading.Event()

    def poll(self):
        own = os.getpid()
        while not self.done.wait(top_synth.POLL_SECONDS):
            used = top_synth.tree_memory(own, exclude=[own])
            self.peak = max(self.peak, used)
            if used > top_synth.MEMORY_LIMIT:
                self.stopped = True
                # Every process below, because iverilog leaves the work to its ivl child
                for pid in top_synth.descendants(own) - {own}:
                    try:
                        os.kill(pid, signal.SIGKILL)
                    except OSError:
                        pass

    def __enter__(self):
        top_synth.wait_for_memory(lambda text: print(text, flush=True))
        self.thread = threading.Thread(target=self.poll, daemon=True)
        self.thread.start()
        return self

    def __exit__(self, *_):
        self.done.set()
        self.thread.join()

    def detail(self):
        text = f"peak {self.peak / top_synth.GB:.1f} GB"
        return text + (f", stopped past {top_synth.MEMORY_LIMIT / top_synth.GB:.0f} GB" if self.stopped else "")


# Simulation

def inlined(files):
    """Copies of the netlists with every cell replaced by its library model's gates or by one UDP per output.

    Icarus took 8.8 KB per cell to elaborate a module instance per cell, 4.1 KB with the cells' gates in
    place and 2.3 KB with the UDPs, and only the last fits the whole top in the memory we may use.
    check_inline.py holds every folded cell to the library's model on every input in 0, 1 and x.
    """
    cells = inline_cells.read_cells(cell_models())
    folder = WORK / "inlined"
    folder.mkdir(parents=True, exist_ok=True)
    udps = folder / "gls_udps.v"
    inline_cells.write_udps(cells, udps)
    copies = [udps]
    for path in files:
        text, _ = inline_cells.inline(path.read_text(), cells)
        copy = folder / path.name
        copy.write_text(text)
        copies.append(copy)
    return copies


def build(files):
    from cocotb_tools.runner import get_runner

    depths = clock_depths(files)
    if len(depths) != 1 or next(iter(depths))[1] != "i_clk":
        found = ", ".join(f"{count} at {depth} from {start}" for (depth, start), count in sorted(depths.items()))
        raise GlsError(f"clock pins are not all the same number of buffers from i_clk: {found or 'none found'}")
    macros = sorted((ROOT / "rtl" / "models").glob("*.sv"))
    # The library files stay in for the flip-flops' UDPs
    sources = [*cell_models(), *macros, *inlined(files)]
    runner = get_runner("icarus")
    runner.log.setLevel(logging.WARNING)
    SIM.mkdir(parents=True, exist_ok=True)
    build_log = SIM / "build.log"
    with MemoryWatch() as watch:
        try:
            runner.build(sources=[str(s) for s in sources], hdl_toplevel="irb_top", build_dir=SIM,
                         timescale=("1ns", "1ps"), always=True, log_file=build_log)
        except (RuntimeError, SystemExit) as error:
            raise GlsError(f"Icarus build failed ({error}, {watch.detail()}), see {build_log.relative_to(ROOT)}")
    return runner, f"{sum(depths.values()):,} clock pins at one depth, {watch.detail()}"


def cell_counts(files):
    """Standard cells and macros over the whole top, each netlist counted once per instance."""
    counts, children = {}, {}
    for path in files:
        for name, body in re.findall(r"^module (\w+)\((.*?)^endmodule", path.read_text(), re.S | re.M):
            cells = CELL.findall(body)
            counts[name] = Counter("macro" if cell.startswith("fake") else "cell" for cell, _, _ in cells
                                   if cell.endswith("_ASAP7_75t_R") or cell.startswith("fake"))
            children[name] = [cell for cell, _, _ in cells
                              if not cell.endswith("_ASAP7_75t_R") and not cell.startswith("fake")]

    def total(name):
        found = Counter(counts.get(name, {}))
        for child in children.get(name, []):
            found += total(child)
        return found

    return total("irb_top")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--synth", action="store_true", help="run dv/gls/top_synth.py first")
    parser.add_argument("--tests", nargs="+", default=["reset_from_x", "decode"])
    args = parser.parse_args()
    logging.basicConfig(level=logging.WARNING)
    summary = WORK / "summary.txt"
    results = []

    began = time.monotonic()
    try:
        check_icarus()
        if args.synth and subprocess.call([sys.executable, str(Path(__file__).with_name("top_synth.py"))]) != 0:
            raise GlsError(f"synthesis did not finish, see {(WORK / 'synth.txt').relative_to(ROOT)}")
        files = assemble()
        counts = cell_counts(files)
        results.append(("assemble", True, f"{len(files)} netlists, {counts['cell']:,} cells, "
                        f"{counts['macro']} macros", time.monotonic() - began))
        began = time.monotonic()
        runner, detail = build(files)
        results.append(("Icarus build", True, detail, time.monotonic() - began))
    except GlsError as error:
        results.append(("setup", False, str(error), time.monotonic() - began))
        write_summary([("irb_top", *row) for row in results], summary)
        return 1

    ports = netlist_ports(WORK / "netlists" / "irb_top.v", "irb_top")
    inputs = [name for direction, _, name in ports if direction == "input"]
    outputs = [name for direction, _, name in ports if direction == "output"]
    for test in args.tests:
        speed = SIM / f"speed_{test}.json"
        env = {**TEST_ENV, "GLS_INPUTS": " ".join(inputs), "GLS_OUTPUTS": " ".join(outputs),
               "GLS_CONTROL": " ".join(TOP_CONTROL), "GLS_SPEED_OUT": str(speed)}
        with MemoryWatch() as watch:
            label, passed, detail, seconds = run_test(runner, test, "irb_top", SIM,
                                                      ["gls_compat", "test_top_small"], rf"test_top_small\.{test}$",
                                                      1, env, outputs=[speed], name=f"test_top_small_{test}")
        passed = passed and not watch.stopped
        detail += f", {watch.detail()}"
        if speed.is_file():
            figures = json.loads(speed.read_text())
            detail += f", {figures['cycles']} cycles at {figures['cycles'] / figures['seconds']:.2f} per second"
        results.append((label, passed, detail, seconds))
    write_summary([("irb_top", *row) for row in results], summary)
    return int(not all(row[1] for row in results))


if __name__ == "__main__":
    os.chdir(ROOT)
    sys.exit(main())
