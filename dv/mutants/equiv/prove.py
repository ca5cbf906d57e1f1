#!/usr/bin/env python3
"""Proves mutant rows equivalent to the original RTL with SymbiYosys.

For each row we apply its change to a copy of its file, rename the copy's module with a _mutant
suffix and prove with abc pdr or k-induction that the row's miter, which drives both modules with
the same inputs, never sees their outputs differ. The miter then runs once more with one rule of
its input contract dropped, or against a copy that also lacks the write that the proof relies on,
and bounded model checking must find the difference there, so we know that the miter can fail.
Any other outcome exits nonzero, and so does a row whose note claims a proof that has no miter.
"""
import argparse
import glob
import os
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
sys.path.insert(0, str(HERE.parent))
from run import locate, proved, read_table  # noqa: E402

# irb_code_load's edge unit, span unit and divider are cut points of its miter, and a select of a
# packed vector past its end reads 0, as in the same netlist both copies would read the same value
LOADER = dict(
    miter="irb_code_load_miter.sv",
    files=("rtl/irb_pkg.sv", "rtl/irb_dma_pkg.sv", "rtl/irb_host_pkg.sv", "rtl/irb_gf_mul.sv",
           "rtl/models/*.sv", "rtl/irb_ram_pkg.sv", "rtl/irb_ram_array.sv", "rtl/irb_ram_macro_tile.sv",
           "rtl/irb_ram_ff.sv", "rtl/irb_ram_1r1w.sv", "rtl/irb_code_edge.sv", "rtl/irb_code_span.sv",
           "rtl/irb_recip_div.sv"),
    read_options="--allow-hierarchical-const",
    passes=("cutpoint w:u_*.u_edge.o_* w:u_*.u_span.o_* w:u_*.u_recip_div.o_*",
            "chtype -set $shift t:$shiftx"),
    control="STATE_RULES=0", control_depth=24, induction_depth=2,
)

# The loader's miter compares o_colmap_wr_col only while o_colmap_wr is high, because irb_code
# takes it only as the column RAM's write address. This proves that irb_ram_sp at that RAM's size
# ignores its write address while the write enable is low. The large build's size takes about
# 270 s, over a third of the time limit, so it runs on the small build only.
COLUMN_RAM = dict(
    name="column RAM",
    miter="irb_ram_sp_addr_miter.sv",
    files=("rtl/irb_pkg.sv", "rtl/irb_ram_pkg.sv", "rtl/models/*.sv", "rtl/irb_ram_macro_tile.sv",
           "rtl/irb_ram_array.sv", "rtl/irb_ram_sp.sv"),
    control="ADDR_RULE=0", control_depth=8, induction_depth=2, builds=("small",),
)

# Rows with a miter, the RTL each miter reads besides the row's own file, and the parameter
# override that drops a rule of the contract for the control run. A control edit is a second
# change to the control run's copy, found as a row's line is. A miter that asserts the state of
# both instances as well proves by k-induction to its depth; the others prove with abc pdr.
MITERS = {
    "d1-08": dict(miter="irb_enc_stair_miter.sv", files=("rtl/irb_pkg.sv", "rtl/irb_gf_mul.sv"),
                  control="ROW0_RULE=0", control_depth=12),
    "d4-12": dict(miter="irb_harq_rd_miter.sv",
                  files=("rtl/irb_pkg.sv", "rtl/irb_dma_pkg.sv", "rtl/irb_host_pkg.sv",
                         "rtl/irb_rm_pkg.sv"),
                  control="CLEAR_RULE=0", control_depth=8, induction_depth=4),
    "d4-05": dict(LOADER, params="MUTATED=0",
                  control_edit=dict(old="has_prev_r <= 1'b0;", new="has_prev_r <= has_prev_r;", line="581",
                                    above="has_par_r  <= 1'b0;",
                                    below="if (word_row < hdr_m) seen_r[row_idx_t'(word_row)] <= 1'b1;")),
    "d4-17": dict(LOADER, params="MUTATED=1",
                  control_edit=dict(old="used_r      <= '0;", new="used_r      <= used_r;", line="567",
                                    above="rec_count_r <= '0;", below="seen_r      <= '0;")),
    "d4-18": dict(LOADER, params="MUTATED=2", support=COLUMN_RAM,
                  control_edit=dict(old="col_idx_r   <= '0;", new="col_idx_r   <= col_idx_r;", line="565",
                                    above="end else if (state_r == LD_BODY_REQ) begin",
                                    below="rec_count_r <= '0;")),
}


def config_package(build):
    for line in (ROOT / "rtl" / f"irb_{build}.f").read_text().splitlines():
        if "/cfg/" in line:
            return line.strip()
    raise RuntimeError(f"irb_{build}.f names no configuration package")


def change(lines, row):
    """Puts the row's new text on its line; False when the line is gone."""
    index = locate([line.rstrip("\r\n") for line in lines], row)
    if index is None:
        return False
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    return True


def mutant_copy(row, dest, edit=None):
    """The row's file with its change (and the edit, if given) and its module renamed.

    None when a line is gone.
    """
    source = ROOT / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    if not change(lines, row) or (edit and not change(lines, edit)):
        return None
    module = source.stem
    renamed = [f"module {module}_mutant\n" if line.strip() == f"module {module}" else line for line in lines]
    if renamed == lines:
        raise RuntimeError(f"{row['file']} has no line 'module {module}'")
    dest.mkdir(parents=True, exist_ok=True)
    path = dest / f"{module}_mutant.sv"
    path.write_text("".join(renamed))
    return path


def rtl_files(patterns):
    files = []
    for pattern in patterns:
        found = sorted(glob.glob(str(ROOT / pattern)))
        if not found:
            raise RuntimeError(f"no RTL file matches {pattern}")
        files += [Path(f) for f in found]
    return files


def write_sby(spec, build, where, sources, control):
    """A proof, or its control run, of the miter of spec over the given RTL, in the folder where."""
    miter = HERE / spec["miter"]
    files = [ROOT / config_package(build)] + rtl_files(spec["files"]) + sources + [miter]
    names = " ".join(f.name for f in files)
    overrides = [spec["params"]] if "params" in spec else []
    if control:
        overrides.append(spec["control"])
    override = "".join(f" -G {o}" for o in overrides)
    read_options = f"{spec['read_options']} " if "read_options" in spec else ""
    induction = spec.get("induction_depth")
    if control:
        options = ["mode bmc", f"depth {spec['control_depth']}"]
    elif induction:
        options = ["mode prove", f"depth {induction}"]
    else:
        options = ["mode prove"]
    sby = where / ("control.sby" if control else "proof.sby")
    sby.write_text("\n".join([
        "[options]",
        *options,
        "",
        "[engines]",
        "smtbmc yices" if control or induction else "abc pdr",
        "",
        "[script]",
        f"read_slang {read_options}{names} --top {miter.stem}{override}",
        *spec.get("passes", ()),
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
        return False, "line gone"
    spec = MITERS[row["id"]]
    began = time.time()
    proof = run_sby(write_sby(spec, build, dest, [ROOT / row["file"], mutant], False), timeout)
    proof_seconds = time.time() - began
    if proof != "PASS":
        return False, f"proof {proof.lower()} in {proof_seconds:.0f} s"
    edit = spec.get("control_edit")
    if edit:
        mutant = mutant_copy(row, dest / "control", edit)
        if mutant is None:
            return False, f"proved in {proof_seconds:.0f} s, but the control edit's line is gone"
    began = time.time()
    sources = [ROOT / row["file"], mutant]
    control = run_sby(write_sby(spec, build, mutant.parent, sources, True), timeout)
    control_seconds = time.time() - began
    if control != "FAIL":
        return False, (f"proved in {proof_seconds:.0f} s, but the control run gave {control.lower()} "
                       "where a difference was due")
    result = (f"proved in {proof_seconds:.0f} s, and the control run found a difference in "
              f"{control_seconds:.0f} s")

    support = spec.get("support")
    if support and build in support["builds"]:
        where = dest / "support"
        where.mkdir()
        began = time.time()
        proof = run_sby(write_sby(support, build, where, [], False), timeout)
        if proof != "PASS":
            return False, f"{result}, but the {support['name']} proof gave {proof.lower()}"
        control = run_sby(write_sby(support, build, where, [], True), timeout)
        if control != "FAIL":
            return False, (f"{result}, but the {support['name']} control run gave {control.lower()} "
                           "where a difference was due")
        result += f", {support['name']} proved with its control run in {time.time() - began:.0f} s"
    return True, result


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--ids", default=",".join(MITERS),
                        help="comma-separated row ids (default: every row with a miter)")
    parser.add_argument("--builds", default="small,large", help="comma-separated builds (default small,large)")
    parser.add_argument("--out", default="build/equiv", help="work directories (default build/equiv)")
    parser.add_argument("--timeout", type=float, default=600,
                        help="wall-clock seconds per proof (default 600)")
    parser.add_argument("--list", action="store_true", help="print the ids of the rows with a miter and stop")
    args = parser.parse_args()
    if args.list:
        print("\n".join(MITERS))
        return

    rows = {row["id"]: row for row in read_table()}
    unbacked = sorted(i for i, row in rows.items() if proved(row) and i not in MITERS)
    if unbacked:
        sys.exit(f"equiv: rows {unbacked} are noted as proved equivalent but have no miter")
    ids = args.ids.split(",")
    missing = [i for i in ids if i not in rows or i not in MITERS]
    if missing:
        sys.exit(f"equiv: no row or no miter for {missing}")
    out = (ROOT / args.out).resolve()
    failed = 0
    for row_id in ids:
        for build in args.builds.split(","):
            passed, result = prove(rows[row_id], build, out, args.timeout)
            failed += not passed
            where = (out / f"{row_id}-{build}").relative_to(ROOT)
            print(f"equiv: {row_id} {build}: {result} ({where})", flush=True)
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
