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
# Unit netlists are synthesized as make pnr synthesizes them, flattened and in its folders under build/pnr
FLOW_FOLDER = "pnr"
FLOW_ENV = {"FLOW_FOLDER": FLOW_FOLDER, "SYNTH_HIERARCHICAL": "0"}


class GlsError(Exception):
    pass


# Inputs of a run

def netlist_path(unit, variant="base"):
    nick = f"{unit}_{BUILD}"
    return ROOT / "build" / FLOW_FOLDER / nick / "results" / "asap7" / nick / variant / "1_2_yosys.v"


def synthesize(unit, variant="base", parameters=None):
    """Brings the unit's netlist up to date through the flow, which reruns synthesis only on changed sources.

    A variant other than base is synthesized with the given top-level parameters in a folder of its own.
    """
    log = ROOT / "build" / "gls" / unit / f"synth_{variant}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    env = {**os.environ, **FLOW_ENV}
    if variant != "base":
        env["FLOW_VARIANT"] = variant
        env["VERILOG_TOP_PARAMS"] = " ".join(f"{key} {value}" for key, value in parameters.items())
    with open(log, "w") as out:
        code = subprocess.call([str(ROOT / "syn" / "flow.sh"), unit, BUILD, str(netlist_path(unit, variant))],
                               stdin=subprocess.DEVNULL, stdout=out, stderr=subprocess.STDOUT, env=env)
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

def run_test(runner, label, toplevel, work, module, test_filter, count, env, plusargs=(), outputs=(), name=None):
    """Runs one cocotb test module on a built simulation and gives (label, passed, detail, seconds).

    The run passes only with exactly `count` tests, none failed, and every file in `outputs` written.
    Its results and log are named after `name`, or else after the test module.
    """
    from cocotb_tools.check_results import get_results

    name = name or (module[-1] if isinstance(module, list) else module)
    xml = work / f"{name}.xml"
    log_path = work / f"{name}.log"
    xml.unlink(missing_ok=True)
    for path in outputs:
        path.unlink(missing_ok=True)
    began = time.monotonic()
    crash = None
    try:
        runner.test(test_module=module, hdl_toplevel=toplevel, build_dir=work, test_dir=work,
                    test_filter=test_filter, results_xml=str(xml), log_file=log_path, plusargs=list(plusargs),
                    extra_env={"IRB_BUILD": BUILD, **env})
    except (RuntimeError, SystemExit) as error:
        crash = f"simulator failed ({error})"
    seconds = time.monotonic() - began
    see = f"see {log_path.relative_to(ROOT)}"
    if not xml.is_file():
        return label, False, f"{crash or 'no results'}, {see}", seconds
    tests, failed = get_results(xml)
    missing = [path.name for path in outputs if not path.is_file()]
    passed = crash is None and tests == count and failed == 0 and not missing
    detail = f"{tests - failed} of {tests} passed" + ("" if tests == count else f", expected {count} tests")
    if crash:
        detail += f", {crash}"
    if missing:
        detail += f", did not write {' '.join(missing)}"
    if not passed:
        detail += f", {see}"
    return label, passed, detail, seconds


def simulate(unit, spec, ports, sources, work):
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

    results = []
    reference = work / "rtl_trace.json"
    if spec.reference:
        results.append(simulate_rtl(unit, spec, work / "rtl", reference))
        if not results[-1][1]:
            return results

    results.append(run_test(runner, "reset from X", unit, work, "test_reset", None, 1, {
        "GLS_INPUTS": " ".join(inputs),
        "GLS_OUTPUTS": " ".join(outputs),
        "GLS_CONTROL": " ".join(spec.control),
        "GLS_RESET_CYCLES": str(RESET_CYCLES),
    }))
    label = f"{spec.test_module} on the netlist" + (" against the RTL" if spec.reference else "")
    env = {"GLS_REFERENCE": str(reference)} if spec.reference else {}
    results.append(run_test(runner, label, unit, work, ["gls_compat", spec.test_module], spec.test_filter,
                            spec.test_count, env))
    return results


def simulate_rtl(unit, spec, work, trace):
    """The same test on the RTL under Verilator, with assertions on, writing the trace the netlist must match."""
    import irb_unit

    label = f"{spec.test_module} on the RTL (Verilator)"
    began = time.monotonic()
    runner = irb_unit.verilator()
    runner.log.setLevel(logging.WARNING)
    work.mkdir(parents=True, exist_ok=True)
    build_log = work / "build.log"
    try:
        runner.build(sources=[str(s) for s in read_filelist(BUILD)], hdl_toplevel=unit, build_dir=work,
                     build_args=irb_unit.build_args(), timescale=("1ns", "1ps"), log_file=build_log)
    except (RuntimeError, SystemExit) as error:
        return label, False, f"Verilator build failed ({error}), see {build_log.relative_to(ROOT)}", \
            time.monotonic() - began
    built = time.monotonic() - began
    label, passed, detail, seconds = run_test(
        runner, label, unit, work, spec.test_module, spec.test_filter, spec.test_count, {"GLS_TRACE_OUT": str(trace)},
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+1"], outputs=[trace])
    return label, passed, detail, built + seconds


def checked_netlist(unit, netlist=None):
    """The unit's netlist, once it is known to be newer than the RTL and safe to simulate without delays."""
    if netlist is None:
        netlist = netlist_path(unit)
        if not netlist.is_file():
            raise GlsError(f"no netlist at {netlist.relative_to(ROOT)} (make gls synthesizes it)")
    elif not netlist.is_file():
        raise GlsError(f"no netlist at {netlist}")
    newer = [f.name for f in read_filelist(BUILD) if f.stat().st_mtime > netlist.stat().st_mtime]
    if newer:
        raise GlsError(f"the {unit} netlist is older than {' '.join(newer[:3])} (make gls synthesizes it again)")

    # With zero delay, every clock pin must see the edge in the same delta cycle, or data can race it
    depths = clock_depths(netlist)
    if len(depths) != 1 or next(iter(depths))[1] != "i_clk":
        found = ", ".join(f"{count} at {depth} cells from {root}" for (depth, root), count in sorted(depths.items()))
        raise GlsError(f"{unit}: clock pins are not all the same number of buffers from i_clk: {found or 'none found'}")
    return netlist


def run_unit(unit, synth, netlist=None):
    if unit not in UNITS:
        raise GlsError(f"no entry in dv/gls/gls_units.py (units: {' '.join(UNITS)})")
    spec = UNITS[unit]
    if synth:
        synthesize(unit)
    work = ROOT / "build" / "gls" / (f"{unit}-{netlist.stem}" if netlist else unit)
    netlist = checked_netlist(unit, netlist)
    work.mkdir(parents=True, exist_ok=True)
    ports = netlist_ports(netlist, unit)
    macros = sorted((ROOT / "rtl" / "models").glob("*.sv"))
    return simulate(unit, spec, ports, [*cell_models(), *macros, netlist], work)


def write_summary(results, out):
    """Prints (unit, label, passed, detail, seconds) rows as a table and keeps a copy in `out`."""
    rows = [(unit, label, "pass" if passed else "FAIL", detail, f"{seconds:.0f} s")
            for unit, label, passed, detail, seconds in results]
    widths = [max(len(row[k]) for row in rows) for k in range(5)]
    summary = "\n".join("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip() for row in rows)
    out.parent.mkdir(parents=True, exist_ok=True)
    out.write_text(summary + "\n")
    print(summary)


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
    write_summary(results, ROOT / "build" / "gls" / "summary.txt")
    return int(not all(passed for _, _, passed, _, _ in results))


if __name__ == "__main__":
    sys.exit(main())
