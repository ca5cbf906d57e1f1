#!/usr/bin/env python3
"""Synthesis of the small build's irb_top unit by unit, for its netlist: dv/gls/top_synth.py [--only RUN...]"""
import argparse
import functools
import hashlib
import json
import os
import re
import signal
import subprocess
import sys
import tempfile
import time
from pathlib import Path

GLS_DIR = Path(__file__).resolve().parent
ROOT = GLS_DIR.parents[1]
BUILD = "small"
WORK = ROOT / "build" / "gls" / "top_small"
# The runs are those of make synth for the small build, in its folders
FLOW_FOLDER = "flow"
GB = 1 << 30
# The machine is shared with a layout and other runs, so a step that passes this is stopped
MEMORY_LIMIT = 8 * GB
# and a step starts only with this much free
MEMORY_FREE = 8 * GB
POLL_SECONDS = 5

INSTANCE = re.compile(r"^\s*(\w+) #\(\n(.*?)\n\s*\)\s+(\S+)\s+\(", re.S | re.M)
PARAMETER = re.compile(r"\.(\w+)\(([^()]*)\)")
NUMBER = re.compile(r"^(?:(\d+)')?(s)?([bdh])?([0-9a-fA-F_xz]+)$")


class SynthError(Exception):
    pass


# Runs

def levels():
    """(top, black boxes) of the small build's levels above the units, from syn/synth_runs.txt, top first.

    The file lists a level after its black boxes, and we need the opposite order, because a level's netlist
    gives the parameters of the levels below it.
    """
    found = {}
    for line in (ROOT / "syn" / "synth_runs.txt").read_text().splitlines():
        fields = line.split()
        if len(fields) > 4 and fields[0] == BUILD and fields[3] == "flat":
            boxes = tuple(field for field in fields[4:] if "=" not in field)
            if boxes:
                found[fields[1]] = boxes
    if not found:
        raise SynthError(f"syn/synth_runs.txt lists no {BUILD} level with black boxes")
    roots = [top for top in found if not any(top in boxes for boxes in found.values())]
    if len(roots) != 1:
        raise SynthError(f"syn/synth_runs.txt has {len(roots)} {BUILD} levels that no other level holds, not one")
    ordered = []
    while len(ordered) < len(found):
        ready = [top for top in found if top not in ordered
                 and all(top not in found[above] for above in found if above not in ordered)]
        if not ready:
            raise SynthError(f"the {BUILD} levels of syn/synth_runs.txt hold each other in a loop")
        ordered += ready
    return [(top, found[top]) for top in ordered]


@functools.cache
def run_settings():
    """{top: NAME=VALUE fields} of the top parameters of the small build's runs in syn/synth_runs.txt."""
    found = {}
    for line in (ROOT / "syn" / "synth_runs.txt").read_text().splitlines():
        fields = line.split()
        if len(fields) > 3 and fields[0] == BUILD:
            found[fields[1]] = tuple(field for field in fields[4:] if "=" in field)
    return found


def run_parameters(top):
    """{name: value} of a run's top parameters, in their order in syn/synth_runs.txt."""
    pairs = (setting.split("=", 1) for setting in run_settings().get(top, ()))
    return {name: value_of(value) for name, value in pairs}


def work_path(top):
    return ROOT / "build" / FLOW_FOLDER / f"{top}_{BUILD}"


def netlist_path(top, variant="base"):
    nick = f"{top}_{BUILD}"
    return work_path(top) / "results" / "asap7" / nick / variant / "1_2_yosys.v"


def stat_path(top, variant="base"):
    nick = f"{top}_{BUILD}"
    return work_path(top) / "reports" / "asap7" / nick / variant / "synth_stat.txt"


def value_of(text):
    """The integer of a Yosys parameter value such as 32'sd6 or 8'b00000110."""
    match = NUMBER.match(text.strip())
    if not match or any(c in match.group(4).lower() for c in "xz"):
        raise SynthError(f"parameter value {text!r} is not a plain number")
    base = {"b": 2, "d": 10, "h": 16, None: 10}[match.group(3)]
    return int(match.group(4).replace("_", ""), base)


def black_box_instances(netlist, units):
    """(unit, instance, {parameter: value}) of each black box of `units` in a level's netlist."""
    text = Path(netlist).read_text()
    found = []
    for unit, body, instance in INSTANCE.findall(text):
        if unit in units:
            found.append((unit, instance, {name: value_of(value) for name, value in PARAMETER.findall(body)}))
    for unit in units:
        plain = re.findall(rf"^\s*{unit}\s+(\S+)\s+\(", text, re.M)
        found += [(unit, instance, {}) for instance in plain]
    return found


@functools.cache
def default_parameters(unit):
    """{name: value} of the parameters an instance of `unit` can set, elaborated by slang at their defaults.

    Defaults are often expressions of the build's package, so the header's text cannot be compared.
    """
    with tempfile.TemporaryDirectory() as scratch:
        dump = Path(scratch) / "ast.json"
        result = subprocess.run(["slang", "-q", "-D", "SYNTHESIS", "-f", f"rtl/irb_{BUILD}.f", "--top", unit,
                                 "--ast-json", str(dump), "--ast-json-scope", unit],
                                cwd=ROOT, capture_output=True, text=True)
        if result.returncode != 0 or not dump.is_file():
            raise SynthError(f"slang failed to elaborate {unit}: {result.stderr.strip()}")
        members = json.loads(dump.read_text())["body"]["members"]
    found = {}
    for member in members:
        if member.get("kind") == "Parameter" and member.get("isPort") and not member.get("isLocal"):
            try:
                found[member["name"]] = value_of(str(member.get("value", "")))
            except SynthError:
                found[member["name"]] = str(member.get("value", ""))
    return found


def overrides(unit, parameters):
    """An instance's parameters, without localparams, genvars and values equal to the default."""
    settable = default_parameters(unit)
    return {name: value for name, value in parameters.items() if name in settable and settable[name] != value}


def variant_of(unit, parameters):
    """(variant, parameters it is synthesized at) of an instance with `parameters`.

    The variant is base, make synth's own run, when they are the parameters of the unit's line in
    syn/synth_runs.txt, and otherwise named from a digest of them.
    """
    chosen = overrides(unit, parameters)
    if chosen == run_parameters(unit):
        return "base", run_parameters(unit)
    text = " ".join(f"{name}={value}" for name, value in sorted(chosen.items()))
    return "top_" + hashlib.sha1(text.encode()).hexdigest()[:8], chosen


def cell_count(top, variant="base"):
    stat = stat_path(top, variant)
    if not stat.is_file():
        return None
    counts = re.findall(r"^\s*(\d+)\s+\S+\s+cells$|^\s+Number of cells:\s+(\d+)", stat.read_text(), re.M)
    return int(counts[-1][0] or counts[-1][1]) if counts else None


def descendants(pid):
    """A process and every process below it, from /proc."""
    parents = {}
    for entry in Path("/proc").iterdir():
        if entry.name.isdigit():
            try:
                parents[int(entry.name)] = int((entry / "stat").read_text().rsplit(")", 1)[1].split()[1])
            except (OSError, IndexError, ValueError):
                pass
    tree, grown = {pid}, True
    while grown:
        below = {child for child, parent in parents.items() if parent in tree} - tree
        grown = bool(below)
        tree |= below
    return tree


def tree_memory(pid, exclude=()):
    """Resident memory of a process and every process below it."""
    total = 0
    for member in descendants(pid) - set(exclude):
        try:
            status = Path(f"/proc/{member}/status").read_text()
        except OSError:
            continue
        if match := re.search(r"^VmRSS:\s+(\d+) kB", status, re.M):
            total += int(match.group(1)) * 1024
    return total


def available_memory():
    return int(re.search(r"^MemAvailable:\s+(\d+) kB", Path("/proc/meminfo").read_text(), re.M).group(1)) * 1024


def wait_for_memory(log):
    while available_memory() < MEMORY_FREE:
        log(f"waiting: {available_memory() / GB:.1f} GB available")
        time.sleep(60)


def run_flow(top, variant, env_extra, log):
    """Synthesizes one run through syn/flow.sh, stopping it past MEMORY_LIMIT. Gives (status, seconds, peak)."""
    target = netlist_path(top, variant)
    out = WORK / "logs" / f"{top}_{variant}.log"
    out.parent.mkdir(parents=True, exist_ok=True)
    env = {**os.environ, "NUM_CORES": os.environ.get("NUM_CORES", "2"), "FLOW_FOLDER": FLOW_FOLDER,
           "SYNTH_HIERARCHICAL": "0", "SYNTH_BLACKBOXES": "", **env_extra}
    if variant != "base":
        env["FLOW_VARIANT"] = variant
    else:
        # The base variant is make synth's own run, and we keep its top parameters in syn/synth.sh's
        # record, because the flow does not notice a change of them
        made = base_record(top)
        if made is not None:
            return f"refused, made with '{made or 'none'}'", 0.0, 0, out
    wait_for_memory(log)
    began = time.monotonic()
    peak = 0
    with open(out, "w") as text:
        process = subprocess.Popen([str(ROOT / "syn" / "flow.sh"), top, BUILD, str(target)], stdin=subprocess.DEVNULL,
                                   stdout=text, stderr=subprocess.STDOUT, env=env, start_new_session=True)
        status = None
        while process.poll() is None:
            peak = max(peak, tree_memory(process.pid))
            if peak > MEMORY_LIMIT:
                os.killpg(process.pid, signal.SIGTERM)
                process.wait()
                status = f"stopped at {peak / GB:.1f} GB"
                break
            time.sleep(POLL_SECONDS)
    seconds = time.monotonic() - began
    if status is None:
        status = "done" if process.returncode == 0 and target.is_file() else f"failed (exit {process.returncode})"
    return status, seconds, peak, out


def base_record(top):
    """Records a base run's top parameters as syn/synth.sh does, or gives those of a folder made with others."""
    wanted = " ".join(run_settings().get(top, ()))
    work = work_path(top)
    record = work / "top_params"
    if (work / "results").is_dir():
        made = record.read_text().strip() if record.is_file() else ""
        if made != wanted:
            return made
    work.mkdir(parents=True, exist_ok=True)
    record.write_text(wanted + "\n")
    return None


def write_variants(variants):
    """Keeps the parameter sets found, which dv/gls/top_small.py reads to assemble the netlist."""
    rows = [f"{module} {variant} " + " ".join(f"{name}={value}" for name, value in sorted(parameters.items()))
            for module, found in sorted(variants.items()) for variant, parameters in sorted(found.items())]
    (WORK / "variants.txt").write_text("\n".join(row.rstrip() for row in rows) + "\n")


# Steps

def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", nargs="+", help="units or levels to run, by name")
    parser.add_argument("--skip", nargs="+", default=[], help="units or levels to leave out")
    args = parser.parse_args()
    if not os.environ.get("FLOW_HOME"):
        print("top_synth: FLOW_HOME is not set", file=sys.stderr)
        return 1
    WORK.mkdir(parents=True, exist_ok=True)
    table = WORK / "synth.txt"

    def log(text):
        stamp = time.strftime("%H:%M:%S")
        print(f"{stamp} {text}", flush=True)

    def record(name, variant, status, seconds, peak, out):
        cells = cell_count(name, variant)
        row = f"{name:16} {variant:24} {status:24} {cells if cells is not None else '-':>9} cells " \
              f"{seconds:7.0f} s {peak / GB:5.1f} GB  {out.relative_to(ROOT)}"
        log(row)
        with open(table, "a") as rows:
            rows.write(row + "\n")
        return status == "done"

    def wanted(name):
        return (not args.only or name in args.only) and name not in args.skip

    status = 0
    tops = levels()
    above = {top for top, _ in tops}
    units = sorted({unit for _, boxes in tops for unit in boxes} - above)
    variants = {tops[0][0]: {"base": run_parameters(tops[0][0])}}

    # Levels from the top down: each netlist gives the parameters of the units and levels below it
    for top, boxes in tops:
        if top not in variants:
            log(f"no netlist above {top} gives its parameters")
            status = 1
            continue
        for variant, parameters in sorted(variants[top].items()):
            env = {"SYNTH_HIERARCHICAL": "0", "SYNTH_BLACKBOXES": " ".join(boxes),
                   "VERILOG_TOP_PARAMS": " ".join(f"{name} {value}" for name, value in parameters.items())}
            if wanted(top) and not record(top, variant, *run_flow(top, variant, env, log)):
                status = 1
            netlist = netlist_path(top, variant)
            if not netlist.is_file():
                log(f"no netlist of {top} {variant}, so the parameters of its units are not known")
                status = 1
                continue
            for unit, _, parameters in black_box_instances(netlist, set(boxes)):
                name, chosen = variant_of(unit, parameters)
                variants.setdefault(unit, {})[name] = chosen
    write_variants(variants)
    missing = [unit for unit in units if unit not in variants]
    if missing:
        log(f"no instance found of {' '.join(missing)}")
        status = 1

    # Units, smallest netlists first by their large-build size, so that a unit that cannot finish comes last
    order = ["irb_out", "irb_chan", "irb_vnu_front", "irb_vnu_back", "irb_enc", "irb_dma", "irb_host",
             "irb_cnu", "irb_code", "irb_harq", "irb_dec", "irb_sched"]
    for unit in sorted(set(variants) - above, key=lambda name: order.index(name) if name in order else len(order)):
        if not wanted(unit):
            continue
        for variant, parameters in sorted(variants[unit].items()):
            env = {"VERILOG_TOP_PARAMS": " ".join(f"{name} {value}" for name, value in parameters.items())}
            if not record(unit, variant, *run_flow(unit, variant, env, log)):
                status = 1
    return status


if __name__ == "__main__":
    try:
        sys.exit(main())
    except SynthError as error:
        sys.exit(f"top_synth: {error}")
