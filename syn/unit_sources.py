#!/usr/bin/env python3
"""Lists the source files that the synthesis run of one unit reads, from its elaboration by slang."""
import json
import os
import subprocess
import sys
import tempfile
from pathlib import Path

# Files that syn/config.mk leaves out of VERILOG_FILES, because the flow takes these macros from the platform
MACRO_FOLDER = "rtl/models/"
SOURCE_KEYS = ("source_file", "source_file_start", "source_file_end")

# Where slang places the values of the -G overrides
COMMAND_LINE = "<command-line>"


class Unclear(Exception):
    pass


def read_file_list(file_list):
    """Synthesized files and macro models of a .f that holds nothing but paths of existing files."""
    synthesized, macros = [], []
    for number, line in enumerate(Path(file_list).read_text().splitlines(), 1):
        entry = line.strip()
        if not entry:
            continue
        if entry.startswith(("-", "+", "/", "#")) or " " in entry or not Path(entry).is_file():
            raise Unclear(f"{file_list}:{number} is not the path of a source file: {entry}")
        (macros if entry.startswith(MACRO_FOLDER) else synthesized).append(os.path.normpath(entry))
    if not synthesized:
        raise Unclear(f"{file_list} lists no synthesized file")
    return synthesized, macros


def elaborate(top, parameters, synthesized, macros, scratch):
    """The AST of `top` and the include files, elaborated with the flow's defines and compatibility mode."""
    dump = Path(scratch) / "ast.json"
    includes = Path(scratch) / "includes.d"
    command = ["slang", "-q", "-D", "SYNTHESIS", "--compat=vcs", "--top", top,
               "--ast-json", str(dump), "--ast-json-source-info", "--Minclude", str(includes)]
    for parameter in parameters:
        command += ["-G", parameter]
    command += synthesized

    # Macro models resolve the macro instances only, as the platform's cells do in the flow
    for macro in macros:
        command += ["-v", macro]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not dump.is_file() or not includes.is_file():
        raise Unclear(f"slang failed on {top}: {result.stderr.strip() or 'no output'}")
    return json.loads(dump.read_text()), includes.read_text().split()


def hierarchy_files(design, top, parameters):
    """Every file that an elaborated symbol of the design comes from, packages included."""
    roots = [member for member in design["members"] if member.get("kind") != "CompilationUnit"]
    if [(member.get("kind"), member.get("name")) for member in roots] != [("Instance", top)]:
        raise Unclear(f"the elaboration has no single top instance {top}")

    # slang passes over an override of a parameter that the top does not have
    overridable = {member["name"] for member in roots[0]["body"].get("members", [])
                   if member.get("kind") == "Parameter" and not member.get("isLocal")}
    for parameter in parameters:
        name = parameter.partition("=")[0]
        if name not in overridable:
            raise Unclear(f"{name} is no parameter of {top}")
    files, dumped, referenced = set(), set(), set()

    def walk(node):
        if isinstance(node, list):
            for item in node:
                walk(item)
            return
        if not isinstance(node, dict):
            return
        kind = node.get("kind")
        if "addr" in node:
            dumped.add(node["addr"])
        if kind in ("UninstantiatedDef", "PrimitiveInstance"):
            raise Unclear(f"{node.get('name')} is an instance of no known module")
        if kind == "InstanceBody" and "source_file" not in node:
            raise Unclear(f"the body of {node.get('name')} has no source file")

        # An instance body seen before is dumped once and then referred to by its address
        body = node.get("body")
        if isinstance(body, str):
            referenced.add(int(body.split()[0]))
        for key in SOURCE_KEYS:
            if key in node:
                files.add(os.path.normpath(node[key]))
        for value in node.values():
            walk(value)

    walk(design["members"])
    if referenced - dumped:
        raise Unclear(f"{len(referenced - dumped)} instance bodies of {top} are referred to but not dumped")
    return files


def unit_sources(file_list, top, parameters):
    synthesized, macros = read_file_list(file_list)
    with tempfile.TemporaryDirectory() as scratch:
        tree, includes = elaborate(top, parameters, synthesized, macros, scratch)
    design = tree["design"]

    # Every synthesized file declares a module, an interface or a package, and nothing else at its root
    declared = {}
    for definition in tree["definitions"]:
        if "source_file" not in definition:
            raise Unclear(f"module {definition.get('name')} has no source file")
        declared.setdefault(os.path.normpath(definition["source_file"]), []).append(definition["name"])
    packages = set()
    for unit in design["members"]:
        if unit.get("kind") != "CompilationUnit":
            continue
        for member in unit.get("members", []):
            where = os.path.normpath(member.get("source_file", "?"))
            if member.get("kind") != "Package":
                raise Unclear(f"{where} declares {member.get('kind')} {member.get('name')} outside a module")
            packages.add(where)
    for path in synthesized:
        if path not in declared and path not in packages:
            raise Unclear(f"{path} declares no module, interface or package")

    # Hierarchy, every package and every include file
    includes = {os.path.normpath(os.path.relpath(path)) for path in includes}
    used = hierarchy_files(design, top, parameters) | packages | includes
    known = set(synthesized) | set(macros) | includes
    if parameters:
        used.discard(COMMAND_LINE)
    if used - known:
        raise Unclear(f"{top} reads {', '.join(sorted(used - known))}, which the file list does not name")
    if not any(top in declared.get(path, []) for path in synthesized):
        raise Unclear(f"no synthesized file declares {top}")
    listed = [path for path in synthesized if path in used]
    return listed + sorted(includes - set(listed))


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: unit_sources.py FILE_LIST TOP [NAME=VALUE]...")
    file_list, top = sys.argv[1:3]
    try:
        sources = unit_sources(file_list, top, sys.argv[3:])
    except (Unclear, OSError, ValueError, KeyError) as error:
        sys.exit(f"unit_sources.py: {error}")
    print("\n".join(sources))


if __name__ == "__main__":
    main()
