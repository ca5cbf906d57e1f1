#!/usr/bin/env python3
"""Proves mutant rows equivalent to the original RTL with SymbiYosys.

For each row we apply its change to a copy of its file, rename the copy's module with a _mutant
suffix and prove with abc pdr that the row's miter, which drives both modules with the same
inputs, never sees their outputs differ. The miter then runs once more with one rule of its input
contract dropped, and bounded model checking must find the difference there, so we know that the
miter can fail and that the copy carries the change. Any other outcome exits nonzero.
"""
import argparse
import os
import shutil
import signal
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE.parent))
from run import locate, read_table  # noqa: E402

# Rows with a miter, the RTL each miter reads besides the row's own file, and the parameter
# override that drops a rule of the contract for the control run. A miter that asserts the state
# of both instances as well proves by k-induction to its depth; the others prove with abc pdr.
MITERS = {
    "d1-08": dict(miter="irb_enc_stair_miter.sv", files=("rtl/irb_pkg.sv", "rtl/irb_gf_mul.sv"),
                  control="ROW0_RULE=0", control_depth=12),
    "d4-12": dict(miter="irb_harq_rd_miter.sv",
                  files=("rtl/irb_pkg.sv", "rtl/irb_dma_pkg.sv", "rtl/irb_host_pkg.sv",
                         "rtl/irb_rm_pkg.sv"),
                  control="CLEAR_RULE=0", control_depth=8, induction_depth=4),
}


def config_package(build):
    for line in (ROOT / "rtl" / f"irb_{build}.f").read_text().splitlines():
        if "/cfg/" in line:
            return line.strip()
    raise RuntimeError(f"irb_{build}.f names no configuration package")


def mutant_copy(row, dest):
    """The row's file with its change and its module renamed; None when its line is gone."""
    source = ROOT / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    index = locate([line.rstrip("\r\n") for line in lines], row)
    if index is None:
        return None
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    module = source.stem
    renamed = [f"module {module}_mutant\n" if line.strip() == f"module {module}" else line for line in lines]
    if renamed == lines:
        raise RuntimeError(f"{row['file']} has no line 'module {module}'")
    path = dest / f"{module}_mutant.sv"
    path.write_text("".join(renamed))
    return path


def write_sby(row, build, dest, mutant, control):
    spec = MITERS[row["id"]]
    miter = HERE / spec["miter"]
    files = [ROOT / config_package(build)] + [ROOT / f for f in spec["files"]]
    files += [ROOT / row["file"], mutant, miter]
    names = " ".join(f.name for f in files)
    override = f" -G {spec['control']}" if control else ""
    induction = spec.get("induction_depth")
    if control:
        options = ["mode bmc", f"depth {spec['control_depth']}"]
    elif induction:
        options = ["mode prove", f"depth {induction}"]
    else:
        options = ["mode prove"]
    sby = dest / ("control.sby" if control else "proof.sby")
    sby.write_text("\n".join([
        "[options]",
        *options,
        "",
        "[engines]",
        "smtbmc yices" if control or induction else "abc pdr",
        "",
        "[script]",
        f"read_slang {names} --top {miter.stem}{override}",
        f"prep -top {miter.stem}",
        "",
        "[files]",
        *[str(f) for f in files],
        "",
    ]))
    return sby


def run_sby(sby, timeout):
    """PASS, FAIL, ERROR, UNKNOWN or TIMEOUT, from the run's status file."""
    work = sby.with_suffix("")
    command = ["sby", "-f", "-d", str(work), str(sby)]
    # In its own session, so that a time-out also ends the solvers that sby started
    proc = subprocess.Popen(command, cwd=sby.parent, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True, start_new_session=True)
    try:
        output, _ = proc.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return "TIMEOUT"
    sby.with_suffix(".log").write_text(output)
    status = work / "status"
    return status.read_text().split()[0] if status.is_file() else "ERROR"


def prove(row, build, out, timeout):
    dest = out / f"{row['id']}-{build}"
    if dest.exists():
        shutil.rmtree(dest)
    dest.mkdir(parents=True)
    mutant = mutant_copy(row, dest)
    if mutant is None:
        return "line gone"
    proof = run_sby(write_sby(row, build, dest, mutant, False), timeout)
    if proof != "PASS":
        return f"proof {proof.lower()}"
    control = run_sby(write_sby(row, build, dest, mutant, True), timeout)
    if control != "FAIL":
        return f"proved, but the control run gave {control.lower()} where a difference was due"
    return "proved"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--ids", default=",".join(MITERS),
                        help="comma-separated row ids (default: every row with a miter)")
    parser.add_argument("--builds", default="small,large", help="comma-separated builds (default small,large)")
    parser.add_argument("--out", default="build/equiv", help="work directories (default build/equiv)")
    parser.add_argument("--timeout", type=float, default=1800, help="wall-clock seconds per proof")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table()}
    ids = args.ids.split(",")
    missing = [i for i in ids if i not in rows or i not in MITERS]
    if missing:
        sys.exit(f"equiv: no row or no miter for {missing}")
    out = (ROOT / args.out).resolve()
    failed = 0
    for row_id in ids:
        for build in args.builds.split(","):
            result = prove(rows[row_id], build, out, args.timeout)
            failed += result != "proved"
            where = (out / f"{row_id}-{build}").relative_to(ROOT)
            print(f"equiv: {row_id} {build}: {result} ({where})", flush=True)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
