#!/usr/bin/env python3
"""Checks that every black-box instance of a level has the parameters its unit run was synthesized at."""
import json
import re
import subprocess
import sys
import tempfile
from pathlib import Path

INSTANCE = re.compile(r"^\s*(\w+) #\(\n(.*?)\n\s*\)\s+(\S+)\s+\(", re.S | re.M)
PLAIN_INSTANCE = r"^\s*{}\s+(\S+)\s+\("
PARAMETER = re.compile(r"\.(\w+)\(([^()]*)\)")
NUMBER = re.compile(r"^(?:(\d+)')?(s)?([bdh])?([0-9a-fA-F_]+)$")


def value_of(text):
    """An integer for a plain Verilog number (32'sd6, 8'b0110, 6), else the text itself."""
    match = NUMBER.match(text.strip())
    if not match:
        return text.strip()
    base = {"b": 2, "d": 10, "h": 16, None: 10}[match.group(3)]
    return int(match.group(4).replace("_", ""), base)


def instances(netlist, modules):
    """(module, instance, {parameter: value}) of every instance of `modules` in a Yosys netlist."""
    text = Path(netlist).read_text()
    found = [(module, instance, {name: value_of(value) for name, value in PARAMETER.findall(body)})
             for module, body, instance in INSTANCE.findall(text) if module in modules]
    for module in modules:
        found += [(module, instance, {}) for instance in re.findall(PLAIN_INSTANCE.format(module), text, re.M)]
    return found


def unit_parameters(file_list, unit, overrides):
    """Parameters and localparams of `unit` elaborated as a top, as its unit run synthesizes it."""
    with tempfile.TemporaryDirectory() as scratch:
        dump = Path(scratch) / "ast.json"
        command = ["slang", "-q", "-D", "SYNTHESIS", "-f", file_list, "--top", unit,
                   "--ast-json", str(dump), "--ast-json-scope", unit]
        command += [argument for name, value in overrides.items() for argument in ("-G", f"{name}={value}")]
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0 or not dump.is_file():
            sys.exit(f"box_params.py: slang failed on {unit}: {result.stderr.strip()}")
        top = json.loads(dump.read_text())
    return {member["name"]: value_of(str(member.get("value", "")))
            for member in top["body"]["members"] if member.get("kind") == "Parameter"}


def main():
    if len(sys.argv) < 4:
        sys.exit("usage: box_params.py NICK NETLIST FILE_LIST MODULE[:NAME=VALUE,...]...")
    nick, netlist, file_list = sys.argv[1:4]
    boxes = {}
    for entry in sys.argv[4:]:
        module, _, settings = entry.partition(":")
        boxes[module] = dict(setting.split("=", 1) for setting in settings.split(",") if setting)

    failures = []
    found = instances(netlist, set(boxes))
    for module, settings in boxes.items():
        unit = unit_parameters(file_list, module, settings)
        placed = [(instance, parameters) for name, instance, parameters in found if name == module]
        if not placed:
            failures.append(f"{module} is listed as a black box but has no instance")
        for instance, parameters in placed:
            # A genvar's last value is listed with the parameters, and it is no parameter of the unit
            for name, value in sorted(parameters.items()):
                if name in unit and unit[name] != value:
                    failures.append(f"{instance} ({module}) has {name} = {value}, its unit run {unit[name]}")
    for failure in failures:
        print(f"{nick}: {failure}", file=sys.stderr)
    if failures:
        sys.exit(f"{nick}: black-box parameters differ from their unit runs")
    print(f"{nick}: {len(found)} black-box instances of {len(boxes)} modules at their unit runs' parameters")


if __name__ == "__main__":
    main()
