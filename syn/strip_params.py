#!/usr/bin/env python3
"""Copies a synthesized netlist without the parameter lists of its black-box instances, which OpenSTA cannot read."""
import re
import sys

INSTANCE = re.compile(r"^(\s*)(\w+) #\($")
INSTANCE_END = re.compile(r"^\s*\) (\S+) +\($")


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: strip_params.py NETLIST OUTPUT")
    lines = []
    opened = None
    with open(sys.argv[1]) as netlist:
        for line in netlist:
            if opened is None:
                if match := INSTANCE.match(line):
                    opened = match.group(1) + match.group(2)
                else:
                    lines.append(line)
            elif match := INSTANCE_END.match(line):
                lines.append(f"{opened} {match.group(1)} (\n")
                opened = None
    if opened is not None:
        sys.exit(f"strip_params.py: unterminated parameter list of {opened.strip()}")
    with open(sys.argv[2], "w") as output:
        output.writelines(lines)


if __name__ == "__main__":
    main()
