#!/usr/bin/env python3
"""Gate-level simulation of unit netlists in Icarus: dv/gls/run.py [--synth] UNIT... or --netlist FILE UNIT"""
import argparse
import logging
import os
import re
import shutil
import subprocess
import sys
import time
from collections import Counter
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

GLS_DIR = Path(__file__).resolve().parent
ROOT = GLS_DIR.parents[1]
UNIT_TESTS = ROOT / "dv" / "tests" / "unit"
for path in (str(GLS_DIR), str(UNIT_TESTS)):
    if path not in sys.path:
        sys.path.insert(0, path)

from gls_units import BUILD, UNITS  # noqa: E402
from irb_unit import read_filelist  # noqa: E402

ICARUS_VERSION = "13."
# A synchronous reset need only be low for one rising edge
RESET_CYCLES = 1
# empty.v holds the tap, filler and decap cells of a netlist after layout
CELL_FILES = ("asap7sc7p5t_AO_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
              "asap7sc7p5t_OA_RVT_TT_201020.v", "asap7sc7p5t_SEQ_RVT_TT_220101.v",
              "asap7sc7p5t_SIMPLE_RVT_TT_201020.v", "empty.v")
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\w+)\s*;")


class GlsError(Exception):
    pass


# Inputs of a run

def netlist_path(unit):
    nick = f"{unit}_{BUILD}"
    return ROOT / "build" / "flow" / nick / "results" / "asap7" / nick / "base" / "1_2_yosys.v"


def synthesize(unit):
    """Brings the unit's netlist up to date through the flow, which reruns synthesis only on changed sources."""
    log = ROOT / "build" / "gls" / unit / "synth.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as out:
        code = subprocess.call([str(ROOT / "syn" / "flow.sh"), unit, BUILD, str(netlist_path(unit))],
                               stdin=subprocess.DEVNULL, stdout=out, stderr=subprocess.STDOUT)
    if code != 0:
        raise GlsError(f"synthesis failed, see {log.relative_to(ROOT)}")


def cell_models():
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        raise GlsError("FLOW_HOME is not set, so the ASAP7 cell models cannot be found")
    cells = [Path(flow_home) / "platforms" / "asap7" / "verilog" / "stdcell" / name for name in CELL_FILES]
    missing = [str(c) for c in cells if not c.is_file()]
    if missing:
        raise GlsError(f"missing cell models: {' '.join(missing)}")
    return cells


def check_icarus():
    if shutil.which("iverilog") is None or shutil.which("vvp") is None:
        raise GlsError("iverilog or vvp is not on PATH")
    version = subprocess.run(["iverilog", "-V"], capture_output=True, text=True).stdout.splitlines()
    if not version or f"version {ICARUS_VERSION}" not in version[0]:
        raise GlsError(f"Icarus Verilog {ICARUS_VERSION}x is required, found {version[:1]}")


def netlist_ports(netlist, unit):
    """(direction, width, name) of every port of the netlist's module `unit`."""
    ports, inside = [], False
    with open(netlist) as text:
        for line in text:
            if line.startswith("module "):
                inside = line.split("(")[0].split()[1] == unit
                continue
            if inside:
                if line.startswith("endmodule"):
                    break
                if match := PORT.match(line):
                    direction, msb, lsb, name = match.groups()
                    width = int(msb) - int(lsb) + 1 if msb is not None else 1
                    if msb is not None and int(lsb) != 0:
                        raise GlsError(f"port {name} is [{msb}:{lsb}], expected a range down to 0")
                    ports.append((direction, width, name))
    if not ports:
        raise GlsError(f"{netlist} holds no module {unit} with ports")
    return ports


def clock_depths(netlist):
    """Counts of (clock-tree cells from i_clk, root net) over every flip-flop and macro clock pin."""
    instance = re.compile(r"^\s*(\w+)\s+(\S+)\s*\((.*?)\);", re.S | re.M)
    pin = re.compile(r"\.(\w+)\(([^()]*)\)")
    driver, clocks = {}, []
    for cell, _, body in instance.findall(Path(netlist).read_text()):
        pins = {name: net.strip() for name, net in pin.findall(body)}
        if cell.startswith(("BUF", "CKINV", "INV")) and "A" in pins and "Y" in pins:
            driver[pins["Y"]] = pins["A"]
        elif cell.startswith("DFF"):
            clocks.append(pins.get("CLK", ""))
        elif cell.startswith("fake"):
            clocks += [net for name, net in pins.items() if name in ("clk", "rclk", "wclk")]
    depths = Counter()
    for net in clocks:
        depth = 0
        while net in driver and depth <= len(driver):
            net, depth = driver[net], depth + 1
        depths[(depth, net)] += 1
    return depths


# Simulation

def simulate(unit, spec, ports, sources, work):
    from cocotb_tools.check_results import get_results
    from cocotb_tools.runner import get_runner

    runner = get_runner("icarus")
    runner.log.setLevel(logging.WARNING)
    build_log = work / "build.log"
    try:
        runner.build(sources=[str(s) for s in sources], hdl_toplevel=unit, build_dir=work,
                     timescale=("1ns", "1ps"), always=True, log_file=build_log)
    except (RuntimeError, SystemExit) as error:
        raise GlsError(f"Icarus build failed ({error}), see {build_log.relative_to(ROOT)}")

    inputs = [name for direction, _, name in ports if direction == "input"]
    outputs = [name for direction, _, name in ports if direction == "output"]
    unknown = [name for name in spec.control if name not in outputs]
    if unknown:
        raise GlsError(f"the unit table names outputs the netlist does not have: {' '.join(unknown)}")

    checks = [("reset from X", "test_reset", None, 1, {
        "GLS_INPUTS": " ".join(inputs),
        "GLS_OUTPUTS": " ".join(outputs),
        "GLS_CONTROL": " ".join(spec.control),
        "GLS_RESET_CYCLES": str(RESET_CYCLES),
    })]
    reference = work / "rtl_trace.json"
    env = {"GLS_REFERENCE": str(reference)} if spec.reference else {}
    label = f"{spec.test_module} on the netlist" + (" against the RTL" if spec.reference else "")
    checks.append((label, spec.test_module, spec.test_filter, spec.test_count, env))

    results = []
    if spec.reference:
        results.append(simulate_rtl(unit, spec, work / "rtl", reference))
        if not results[-1][1]:
            return results

    for label, module, test_filter, count, env in checks:
        xml = work / f"{module}.xml"
        xml.unlink(missing_ok=True)
        began = time.monotonic()
        log_path = work / f"{module}.log"
        crash = None
        try:
            modules = [module] if module == "test_reset" else ["gls_compat", module]
            runner.test(test_module=modules, hdl_toplevel=unit, build_dir=work, test_dir=work,
                        test_filter=test_filter, results_xml=str(xml), log_file=log_path,
                        extra_env={"IRB_BUILD": BUILD, **env})
        except (RuntimeError, SystemExit) as error:
            crash = f"simulator failed ({error}), see {log_path.relative_to(ROOT)}"
        seconds = time.monotonic() - began
        if not xml.is_file():
            results.append((label, False, crash or f"no results, see {log_path.relative_to(ROOT)}", seconds))
            continue
        tests, failed = get_results(xml)
        passed = crash is None and tests == count and failed == 0
        detail = f"{tests - failed} of {tests} passed" + ("" if tests == count else f", expected {count} tests")
        if not passed:
            detail += f", see {log_path.relative_to(ROOT)}"
        results.append((label, passed, detail, seconds))
    return results


def simulate_rtl(unit, spec, work, trace):
    """The same test on the RTL under Verilator, with assertions on, writing the trace the netlist must match."""
    from cocotb_tools.check_results import get_results

    import irb_unit

    label = f"{spec.test_module} on the RTL (Verilator)"
    began = time.monotonic()
    trace.unlink(missing_ok=True)
    runner = irb_unit.verilator()
    runner.log.setLevel(logging.WARNING)
    work.mkdir(parents=True, exist_ok=True)
    log_path = work / "run.log"
    xml = work / f"{spec.test_module}.xml"
    xml.unlink(missing_ok=True)
    try:
        runner.build(sources=[str(s) for s in read_filelist(BUILD)], hdl_toplevel=unit, build_dir=work,
                     build_args=irb_unit.build_args(), timescale=("1ns", "1ps"), log_file=work / "build.log")
        runner.test(test_module=spec.test_module, hdl_toplevel=unit, build_dir=work, test_dir=work,
                    test_filter=spec.test_filter, results_xml=str(xml), log_file=log_path,
                    plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"],
                    extra_env={"IRB_BUILD": BUILD, "GLS_TRACE_OUT": str(trace)})
    except (RuntimeError, SystemExit) as error:
        return label, False, f"failed ({error}), see {log_path.relative_to(ROOT)}", time.monotonic() - began
    seconds = time.monotonic() - began
    tests, failed = get_results(xml) if xml.is_file() else (0, 0)
    passed = tests == spec.test_count and failed == 0 and trace.is_file()
    detail = f"{tests - failed} of {tests} passed" + ("" if passed else f", see {log_path.relative_to(ROOT)}")
    return label, passed, detail, seconds


def run_unit(unit, synth, netlist=None):
    if unit not in UNITS:
        raise GlsError(f"no entry in dv/gls/gls_units.py (units: {' '.join(UNITS)})")
    spec = UNITS[unit]
    if synth:
        synthesize(unit)
    work = ROOT / "build" / "gls" / (f"{unit}-{netlist.stem}" if netlist else unit)
    if netlist is None:
        netlist = netlist_path(unit)
        if not netlist.is_file():
            raise GlsError(f"no netlist at {netlist.relative_to(ROOT)} (make gls synthesizes it)")
    elif not netlist.is_file():
        raise GlsError(f"no netlist at {netlist}")
    newer = [f.name for f in read_filelist(BUILD) if f.stat().st_mtime > netlist.stat().st_mtime]
    if newer:
        raise GlsError(f"the netlist is older than {' '.join(newer[:3])} (make gls synthesizes it again)")
    # With zero delay, every clock pin must see the edge in the same delta cycle, or data can race it
    depths = clock_depths(netlist)
    if len(depths) != 1 or next(iter(depths))[1] != "i_clk":
        found = ", ".join(f"{count} at {depth} cells from {root}" for (depth, root), count in sorted(depths.items()))
        raise GlsError(f"clock pins are not all the same number of buffers from i_clk: {found or 'none found'}")
    work.mkdir(parents=True, exist_ok=True)
    ports = netlist_ports(netlist, unit)
    macros = sorted((ROOT / "rtl" / "models").glob("*.sv"))
    return simulate(unit, spec, ports, [*cell_models(), *macros, netlist], work)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+")
    parser.add_argument("--synth", action="store_true", help="bring each netlist up to date through syn/flow.sh first")
    parser.add_argument("--jobs", type=int, default=1, help="units simulated at once")
    parser.add_argument("--netlist", type=Path, help="another netlist of the one unit given, such as a layout's 6_final.v")
    args = parser.parse_args()
    if args.netlist and (args.synth or len(args.units) != 1):
        parser.error("--netlist takes one unit and no --synth")
    logging.basicConfig(level=logging.WARNING)

    try:
        check_icarus()
        cell_models()
    except GlsError as error:
        print(f"gls: {error}", file=sys.stderr)
        return 1

    def unit_rows(unit):
        began = time.monotonic()
        try:
            results = run_unit(unit, args.synth, args.netlist and args.netlist.resolve())
        except GlsError as error:
            results = [("setup", False, str(error), time.monotonic() - began)]
        return [(unit, label, passed, detail, seconds) for label, passed, detail, seconds in results]

    # The simulators run as subprocesses, so threads are enough to run units side by side
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = [row for rows in pool.map(unit_rows, args.units) for row in rows]
    rows = [(unit, label, "pass" if passed else "FAIL", detail, f"{seconds:.0f} s")
            for unit, label, passed, detail, seconds in results]
    status = int(not all(passed for _, _, passed, _, _ in results))

    widths = [max(len(row[k]) for row in rows) for k in range(5)]
    summary = "\n".join("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip() for row in rows)
    out = ROOT / "build" / "gls" / "summary.txt"
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(summary + "\n")
    print(summary)
    return status


if __name__ == "__main__":
    sys.exit(main())
