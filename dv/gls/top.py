#!/usr/bin/env python3
"""Top-level tests of the large build with unit netlists in place of their RTL, in Verilator: dv/gls/top.py"""
import argparse
import json
import logging
import subprocess
import sys
import time

from gls_units import (BUILD, TOP_CONTROL, TOP_NETLISTS, TOP_ONLY_CONTROL, TOP_RESET_SEEDS, TOP_TESTS,
                       TOP_VARIANTS, UNITS)
from run import (GLS_DIR, GlsError, ROOT, cell_models, checked_netlist, clock_depths, netlist_path, netlist_ports,
                 run_test, synthesize, write_summary)

sys.path.insert(0, str(ROOT / "dv" / "tests" / "top"))
import irb_unit  # noqa: E402
import top_bench  # noqa: E402

WORK = ROOT / "build" / "gls" / "top"
RANDOM_START = "+verilator+rand+reset+2"
SEQUENTIAL_CELLS = "asap7sc7p5t_SEQ_RVT_TT_220101.v"
TEST_ENV = {"PYTHONWARNINGS": "ignore::DeprecationWarning", "COCOTB_REWRITE_ASSERTION_FILES": "test_*.py top_*.py"}


# Hierarchy

def instances(sources, units):
    """Dotted paths below irb_top of every instance of each unit, read from Verilator's elaborated tree."""
    tree_dir = WORK / "tree"
    tree_dir.mkdir(parents=True, exist_ok=True)
    command = ["verilator", "--json-only", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", "irb_top",
               "--Mdir", str(tree_dir), *[str(s) for s in sources]]
    done = subprocess.run(command, capture_output=True, text=True)
    tree_file = tree_dir / "Virb_top.tree.json"
    if done.returncode != 0 or not tree_file.is_file():
        raise GlsError(f"Verilator could not elaborate irb_top for its hierarchy: {done.stderr.strip()[-400:]}")
    tree = json.loads(tree_file.read_text())

    modules = {}

    def collect(node):
        if isinstance(node, dict):
            if node.get("type") == "MODULE":
                modules[node["addr"]] = node
            for value in node.values():
                collect(value)
        elif isinstance(node, list):
            for value in node:
                collect(value)

    collect(tree)
    found = {unit: [] for unit in units}

    def walk(node, prefix):
        if isinstance(node, list):
            for value in node:
                walk(value, prefix)
        elif isinstance(node, dict):
            if node.get("type") == "CELL":
                path = prefix + node["name"]
                module = modules.get(node["modp"])
                name = module["origName"] if module else node["modName"]
                if name in found:
                    found[name].append(path)
                elif module:
                    walk(module.get("stmtsp", []), path + ".")
                return
            if node.get("type") in ("BEGIN", "GENBLOCK") and node.get("name"):
                prefix = f"{prefix}{node['name']}."
            for value in node.values():
                if isinstance(value, (dict, list)):
                    walk(value, prefix)

    top = next(node for node in modules.values() if node["name"] == "irb_top")
    walk(top.get("stmtsp", []), "")
    missing = [unit for unit, paths in found.items() if not paths]
    if missing:
        raise GlsError(f"irb_top has no instance of {' '.join(missing)}")
    return found


# Build

def top_netlist(unit, netlist=None):
    """A checked netlist whose flip-flops take i_clk with no buffer between, as the RTL's flip-flops do.

    A buffered clock would reach them a delta cycle after the RTL around them has already updated.
    """
    netlist = checked_netlist(unit, netlist)
    depths = clock_depths(netlist)
    if {depth for depth, _ in depths} != {0}:
        raise GlsError(f"{unit}: clock pins are behind buffers, which races the RTL around them at zero delay")
    return netlist


def unit_netlists(unit, synth):
    """The files that stand for `unit` in the top, and a (netlist, module) pair that shows its ports."""
    if unit not in TOP_VARIANTS:
        if synth:
            synthesize(unit)
        netlist = top_netlist(unit)
        return [netlist], (netlist, unit)

    wrapper, variants = TOP_VARIANTS[unit]
    files = [GLS_DIR / wrapper]
    for variant, module, parameters in variants:
        if synth:
            synthesize(unit, variant, parameters)
        netlist = top_netlist(unit, netlist_path(unit, variant))
        text = netlist.read_text()
        header = f"module {unit}("
        if text.count(header) != 1:
            raise GlsError(f"{netlist.relative_to(ROOT)} does not hold exactly one module {unit}")
        renamed = WORK / "netlists" / f"{module}.v"
        renamed.parent.mkdir(parents=True, exist_ok=True)
        renamed.write_text(text.replace(header, f"module {module}("))
        files.append(renamed)
    return files, (renamed, module)


def build(units, synth):
    strange = [unit for unit in units if unit not in UNITS and unit not in TOP_ONLY_CONTROL]
    if strange:
        raise GlsError(f"no control outputs listed in dv/gls/gls_units.py for {' '.join(strange)}")
    netlists, shown = {}, {}
    for unit in units:
        netlists[unit], shown[unit] = unit_netlists(unit, synth)
    outputs = {unit: [name for direction, _, name in netlist_ports(*shown[unit]) if direction == "output"]
               for unit in units}

    rtl = top_bench.sources(BUILD)
    replaced = {ROOT / "rtl" / f"{unit}.sv" for unit in units}
    absent = [path.name for path in replaced if path.resolve() not in rtl]
    if absent:
        raise GlsError(f"not in the {BUILD} file list: {' '.join(absent)}")
    paths = instances(rtl, units)
    # The library's flip-flop model is swapped for ours (verilator_flops.v), and a netlist with any other
    # sequential cell then fails to build
    cells = [path for path in cell_models() if path.name != SEQUENTIAL_CELLS] + [GLS_DIR / "verilator_flops.v"]
    gates = [path for files in netlists.values() for path in files]
    sources = [*cells, *[path for path in rtl if path not in replaced], *gates]

    # The cell models and netlists are not ours to lint. Their specify blocks hold only zero delays
    # and timing checks, which Verilator ignores with a warning per block. A flattened netlist drives
    # bits of one output vector from other bits of it, which Verilator takes for a loop (UNOPTFLAT)
    # and settles in extra passes.
    WORK.mkdir(parents=True, exist_ok=True)
    waivers = WORK / "netlists.vlt"
    waivers.write_text("`verilator_config\n" + "".join(f'lint_off -file "{path}"\n' for path in [*cells, *gates])
                       + "".join(f'lint_off -rule UNOPTFLAT -file "{path}"\n' for path in gates))

    control = {unit: UNITS[unit].control if unit in UNITS else TOP_ONLY_CONTROL[unit] for unit in units}
    unknown = [f"{unit}.{name}" for unit in units for name in control[unit] if name not in outputs[unit]]
    if unknown:
        raise GlsError(f"the unit table names outputs the netlists do not have: {' '.join(unknown)}")
    public = [(unit, name) for unit in units for name in outputs[unit]]
    sim = irb_unit.verilator(public=public)
    sim.log.setLevel(logging.WARNING)
    build_log = WORK / "build.log"
    try:
        sim.build(sources=[str(s) for s in sources], hdl_toplevel="irb_top", build_dir=WORK,
                  build_args=[*irb_unit.build_args(), "-Wno-SPECIFYIGN", str(waivers)], timescale=("1ns", "1ps"),
                  always=True, log_file=build_log)
    except (RuntimeError, SystemExit) as error:
        raise GlsError(f"Verilator build failed ({error}), see {build_log.relative_to(ROOT)}")

    probes = {
        "outputs": [f"{path}.{name}" for unit in units for path in paths[unit] for name in outputs[unit]],
        "control": [*TOP_CONTROL, *[f"{path}.{name}" for unit in units for path in paths[unit]
                                    for name in control[unit]]],
        "units": {f"{path}.{name}": unit for unit in units for path in paths[unit] for name in outputs[unit]},
    }
    return sim, paths, probes


# Reset from a random state

def compare_resets(traces, units):
    """Failures of the traces of several seeds: a netlist that starts the same, or a control output that differs."""
    failures = []
    first, *others = traces
    varied = {unit: 0 for unit in units}
    for path, unit in first["units"].items():
        if any(trace["before"][path] != first["before"][path] for trace in others):
            varied[unit] += 1
    failures += [f"{unit} outputs are the same under every seed before the first edge, so its start is not random"
                 for unit, count in varied.items() if count == 0]

    for trace in others:
        for cycle, (seen, expected) in enumerate(zip(trace["after"], first["after"])):
            differ = [path for path in expected if seen[path] != expected[path]]
            if differ:
                failures.append(f"seed {trace['seed']} against seed {first['seed']}, cycle {cycle} after reset: "
                                f"{', '.join(differ[:4])} differ")
                break
    return failures


def reset_checks(sim, probes, units, seeds):
    probe_file = WORK / "probes.json"
    probe_file.write_text(json.dumps(probes))
    env = {**TEST_ENV, "GLS_PROBES": str(probe_file)}
    results, traces = [], []
    for seed in seeds:
        trace = WORK / f"reset_seed{seed}.json"
        result = run_test(sim, f"reset from a random state, seed {seed}", "irb_top", WORK, "test_top_reset",
                          r"test_top_reset\.reset_from_random_state$", 1,
                          {**env, "GLS_SEED": str(seed), "GLS_TRACE_OUT": str(trace)},
                          plusargs=[RANDOM_START, f"+verilator+seed+{seed}"], outputs=[trace],
                          name=f"test_top_reset_seed{seed}")
        results.append(result)
        if result[1]:
            traces.append({**json.loads(trace.read_text()), "units": probes["units"]})

    began = time.monotonic()
    label = f"control outputs the same under seeds {' '.join(map(str, seeds))}"
    if len(traces) < len(seeds) or len(seeds) < 2:
        results.append((label, False, "needs a passing reset under at least two seeds", 0.0))
    else:
        failures = compare_resets(traces, units)
        detail = "; ".join(failures) if failures else (
            f"{len(probes['control'])} control outputs over {len(traces[0]['after'])} cycles")
        results.append((label, not failures, detail, time.monotonic() - began))
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--synth", action="store_true", help="bring each netlist up to date through syn/flow.sh first")
    parser.add_argument("--units", nargs="+", default=list(TOP_NETLISTS), help="netlists put in place of their RTL")
    args = parser.parse_args()
    logging.basicConfig(level=logging.WARNING)

    began = time.monotonic()
    try:
        sim, paths, probes = build(args.units, args.synth)
    except GlsError as error:
        results = [("irb_top", "setup", False, str(error), time.monotonic() - began)]
        write_summary(results, ROOT / "build" / "gls" / "top_summary.txt")
        return 1
    netlists = ", ".join(f"{unit} ({len(paths[unit])})" for unit in args.units)
    results = [("irb_top", "build", True, f"netlists {netlists}", time.monotonic() - began)]

    results += reset_checks(sim, probes, args.units, TOP_RESET_SEEDS)
    rtl_began = time.monotonic()
    try:
        rtl_sim, rtl_work = top_bench.build_top(BUILD)
    except (RuntimeError, SystemExit) as error:
        rtl_sim, rtl_work = None, None
        results.append(("RTL build", False, f"failed ({error})", time.monotonic() - rtl_began))
    for module, test in TOP_TESTS:
        for where, simulation, work in (("RTL", rtl_sim, rtl_work), ("netlists", sim, WORK)):
            label = f"{module}.{test} on the {where}"
            if simulation is None:
                results.append((label, False, "no RTL build", 0.0))
                continue
            results.append(run_test(simulation, label, "irb_top", work, module, rf"{module}\.{test}$", 1, TEST_ENV,
                                    plusargs=[RANDOM_START, "+verilator+seed+1"], name=f"gls_{module}_{test}"))

    rows = [results[0], *[("irb_top", *result) for result in results[1:]]]
    write_summary(rows, ROOT / "build" / "gls" / "top_summary.txt")
    return int(not all(row[2] for row in rows))


if __name__ == "__main__":
    sys.exit(main())
