# Shared pieces of the unit testbenches: builds, list packing, runner
import os
import re
import sys
from dataclasses import dataclass
from pathlib import Path

UNIT_DIR = Path(__file__).resolve().parent
ROOT = UNIT_DIR.parents[2]
RTL = ROOT / "rtl"
MODEL = ROOT / "dv" / "model"

for path in (str(UNIT_DIR), str(MODEL)):
    if path not in sys.path:
        sys.path.insert(0, path)

BUILDS = ("small", "large")


# Build configuration

def read_filelist(build):
    files = []
    for line in (RTL / f"irb_{build}.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith(("+", "-")):
            files.append((ROOT / line).resolve())
    return files


def read_config(build):
    cfg_files = [f for f in read_filelist(build) if f.parent.name == "cfg"]
    if len(cfg_files) != 1:
        raise RuntimeError(f"irb_{build}.f names {len(cfg_files)} configuration packages")
    text = cfg_files[0].read_text()
    config = {}
    for name, value in re.findall(r"localparam\s+(?:bit|int\s+unsigned)\s+(\w+)\s*=\s*([^;]+);", text):
        value = value.strip()
        config[name] = int(value.split("'b")[1], 2) if "'b" in value else int(value)
    return config


def clog2(x):
    return max(0, (x - 1).bit_length())


@dataclass(frozen=True)
class Layout:
    build: str
    gf256: bool
    dc_max: int
    pipes: int
    n_max: int
    m_max: int
    bank_depth: int

    # Widths follow irb_pkg
    @property
    def sym_w(self):
        return 8 if self.gf256 else 6

    @property
    def val_w(self):
        return 10 if self.gf256 else 9

    @property
    def nm_max(self):
        return 24 if self.gf256 else 16

    @property
    def len_w(self):
        return clog2(self.nm_max + 1)

    @property
    def entry_w(self):
        return self.sym_w + self.val_w

    @property
    def list_w(self):
        return self.nm_max * self.entry_w + self.val_w + self.len_w

    @property
    def dc_w(self):
        return clog2(self.dc_max + 1)

    @property
    def col_w(self):
        return clog2(self.n_max)

    @property
    def row_w(self):
        return clog2(self.m_max)

    @property
    def bank_w(self):
        return clog2(self.dc_max)

    @property
    def addr_w(self):
        return clog2(self.bank_depth)

    @property
    def pipe_w(self):
        return clog2(self.pipes) if self.pipes > 1 else 1

    @property
    def edge_w(self):
        return self.bank_w + self.addr_w + 2 * self.sym_w

    @property
    def row_rec_w(self):
        return self.row_w + self.dc_w + self.dc_max * self.edge_w

    @property
    def fields(self):
        return (64, 256) if self.gf256 else (64,)


def layout(build):
    config = read_config(build)
    return Layout(build, bool(config["GF256_EN"]), config["DC_MAX"], config["PIPES"],
                  config["N_MAX"], config["M_MAX"], config["BANK_DEPTH"])


def current_layout():
    return layout(os.environ["IRB_BUILD"])


def sim_fields():
    """Fields of the build under simulation, empty outside the simulator."""
    build = os.environ.get("IRB_BUILD")
    return layout(build).fields if build else ()


# Constants shared with irb_pkg

FIELD_CODE = {64: 0, 256: 1}
NM = {64: 16, 256: 24}
VMAX = {64: 511, 256: 1023}
MBITS = {64: 6, 256: 8}
T_ROW = {64: 18, 256: 26}
MBITS_MAX = 8
SUM_W = 10
COUNT_W = 4
DIST_W = 25
RECIP_W = 19
ECN_LAG = 8
DC_MIN = 3


def cnu_lat(q, dc_max):
    return ECN_LAG * (dc_max - DC_MIN) + NM[q] + 12


def vnu_front_lat(q):
    return NM[q] + 12


def vnu_back_lat(q):
    return NM[q] + 10


def chan_lat(q):
    return NM[q] + 20


# Lists as irb_pkg::list_t

def pack_list(lay, msg):
    """Packs a model message; entry e sits above the floor and length fields."""
    entries = list(msg.entries)
    if len(entries) > lay.nm_max:
        raise ValueError(f"list of {len(entries)} entries exceeds NM_MAX {lay.nm_max}")
    word = len(entries)
    word |= (msg.floor & ((1 << lay.val_w) - 1)) << lay.len_w
    base = lay.len_w + lay.val_w
    for e, (sym, val) in enumerate(entries):
        assert 0 <= sym < (1 << lay.sym_w) and 0 <= val < (1 << lay.val_w), (sym, val)
        word |= ((sym << lay.val_w) | val) << (base + e * lay.entry_w)
    return word


def _field(bits, low, width):
    # bits is the MSB-first string of a LogicArray
    text = bits[len(bits) - low - width:len(bits) - low]
    if any(c not in "01" for c in text):
        raise ValueError(f"unresolved bits {text!r} at [{low + width - 1}:{low}]")
    return int(text, 2)


def unpack_list(lay, value):
    """Returns (entries, floor) from a list_t value; entries past len are ignored."""
    bits = str(value)
    if len(bits) != lay.list_w:
        raise ValueError(f"list_t is {len(bits)} bits, expected {lay.list_w}")
    length = _field(bits, 0, lay.len_w)
    if length > lay.nm_max:
        raise ValueError(f"list length {length} exceeds NM_MAX")
    floor = _field(bits, lay.len_w, lay.val_w)
    base = lay.len_w + lay.val_w
    entries = []
    for e in range(length):
        word = _field(bits, base + e * lay.entry_w, lay.entry_w)
        entries.append((word >> lay.val_w, word & ((1 << lay.val_w) - 1)))
    return entries, floor


def list_length(lay, value):
    return _field(str(value), 0, lay.len_w)


def as_pair(msg):
    return [tuple(int(x) for x in entry) for entry in msg.entries], int(msg.floor)


# Other packed inputs

def pack_samples(sums, count, shortened):
    word = int(bool(shortened)) | ((count & ((1 << COUNT_W) - 1)) << 1)
    for i, s in enumerate(sums):
        word |= (s & ((1 << SUM_W) - 1)) << (1 + COUNT_W + SUM_W * i)
    return word


def pack_chan_par(dmax_k, recip_k):
    assert 0 <= dmax_k < (1 << DIST_W) and 0 <= recip_k < (1 << RECIP_W), (dmax_k, recip_k)
    return (dmax_k << RECIP_W) | recip_k


# Clock, reset and sampling

async def start(dut, cycles=4):
    """Starts the clock and holds reset; inputs are driven and outputs read at the falling edge.

    Cycle 0 of a stream is the cycle after the one in which reset is released.
    """
    from cocotb.clock import Clock
    from cocotb.triggers import FallingEdge

    Clock(dut.i_clk, 2, unit="ns").start()
    reset = getattr(dut, "i_rst_n", None)
    if reset is not None:
        reset.value = 0
    for name in ("i_valid", "i_flush"):
        handle = getattr(dut, name, None)
        if handle is not None:
            handle.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.i_clk)
    if reset is not None:
        reset.value = 1


def bit(handle):
    text = str(handle.value)
    if text not in ("0", "1"):
        raise AssertionError(f"{handle._name} is {text}")
    return int(text)


def check_width(handle, width):
    assert len(handle) == width, f"{handle._name} is {len(handle)} bits, expected {width}"


def lanes_set(handle, words, width):
    """Writes one word per lane to an array port, unpacked or packed."""
    from cocotb.handle import ArrayObject

    if isinstance(handle, ArrayObject):
        for k, word in enumerate(words):
            handle[k].value = word
    else:
        handle.value = sum(word << (k * width) for k, word in enumerate(words))


def lane_bits(bits, k, width):
    """Lane k of a packed bit string, MSB first."""
    return bits[len(bits) - (k + 1) * width:len(bits) - k * width]


def lane_value(handle, k, width):
    """Returns lane k of an array port as a bit string, MSB first."""
    from cocotb.handle import ArrayObject

    if isinstance(handle, ArrayObject):
        return str(handle[k].value)
    return lane_bits(str(handle.value), k, width)


def lane_count(handle, width):
    from cocotb.handle import ArrayObject

    if isinstance(handle, ArrayObject):
        return len(handle)
    assert len(handle) % width == 0, f"{handle._name} is {len(handle)} bits, not lanes of {width}"
    return len(handle) // width


def schedule(rng, count, spacing, gap_max=8, back_to_back=0.6, first=2):
    """Input cycles at least `spacing` apart, most of them exactly `spacing` apart."""
    cycles = []
    cycle = first
    for _ in range(count):
        cycles.append(cycle)
        cycle += spacing if rng.random() < back_to_back else spacing + rng.randint(1, gap_max)
    return cycles


def reset_in_flight(cycles, latency, index, length):
    """Moves a reset into the flight of item `index`; returns the new cycles and the reset window.

    Items that start after the reset begins are moved so that the first of them starts in the
    first cycle after the reset ends, keeping their spacing.
    """
    begin = cycles[index] + latency // 2
    end = begin + length
    later = [c for c in cycles if c >= begin]
    shift = end - later[0] if later else 0
    return [c if c < begin else c + shift for c in cycles], (begin, end)


async def stream(dut, items, cycles, latency, drive, idle, check, reset=None):
    """Drives item n in cycles[n] and checks its output exactly `latency` cycles later.

    drive(item) sets the inputs with i_valid high, idle() sets them with i_valid low,
    and check(item, index) reads the outputs in the output cycle. o_valid must be low
    in every other cycle after reset. With reset = (begin, end), i_rst_n is low in cycles
    begin to end - 1 and the items still in flight then are abandoned: they give no output.
    """
    from cocotb.triggers import FallingEdge

    begin, end = reset if reset else (None, None)
    abandoned = set()
    if reset:
        assert not any(begin <= c < end for c in cycles), "an item starts during reset"
        abandoned = {n for n, c in enumerate(cycles) if c < begin < c + latency}
        assert abandoned and max(cycles) >= end, "the reset must meet items in flight and be followed by more"
    due = {cycle + latency: n for n, cycle in enumerate(cycles) if n not in abandoned}
    start_of = {cycle: n for n, cycle in enumerate(cycles)}
    assert len(start_of) == len(items) == len(due) + len(abandoned)
    checked = 0
    for cycle in range(max(due) + 4):
        await FallingEdge(dut.i_clk)
        valid = bit(dut.o_valid)
        if cycle in due:
            assert valid, f"item {due[cycle]}: o_valid low {latency} cycles after i_valid"
            check(items[due[cycle]], due[cycle])
            checked += 1
        else:
            assert not valid, f"o_valid high in cycle {cycle}, no output due"
        if reset:
            dut.i_rst_n.value = int(not begin <= cycle < end)
        if cycle in start_of:
            dut.i_valid.value = 1
            drive(items[start_of[cycle]])
        else:
            dut.i_valid.value = 0
            idle()
    assert checked == len(due)
    return abandoned


def flush_plan(pairs, latency_of, spacing_of, first=2, gap=6):
    """Rows and flushes that meet a row at every cycle of its flight.

    For each (a, b) in pairs and each offset k from 0 to the latency of kind a, a row of kind a
    enters T_row after another of its kind, the flush comes k cycles after it entered, and two rows
    of kind b follow from three cycles after the flush. At k equal to the latency the row leaves in
    the flush cycle and must be delivered. Returns the (cycle, kind) of every row and the flush cycles.
    """
    rows, flushes = [], []
    cycle = first
    for a, b in pairs:
        for k in range(latency_of(a) + 1):
            rows += [(cycle, a), (cycle + spacing_of(a), a)]
            flush = cycle + spacing_of(a) + k
            flushes.append(flush)
            rows += [(flush + 3, b), (flush + 3 + spacing_of(b), b)]
            cycle = flush + 3 + spacing_of(b) + latency_of(b) + gap
    return rows, flushes


async def stream_flush(dut, items, cycles, flushes, drive, idle, check):
    """Drives item n in cycles[n] and i_flush in every cycle of `flushes`.

    Each item carries its latency in item["lat"]. An item that is in flight at a flush, having
    entered at or before it and being due after it, must give no output; every other item is
    checked exactly at its latency, and o_valid must be low in every other cycle.
    """
    from cocotb.triggers import FallingEdge

    flush_set = set(flushes)
    for f in flushes:
        assert f + 1 not in cycles and f + 2 not in cycles, f"an item enters within two cycles of flush {f}"
    dropped = {n for n, c in enumerate(cycles) if any(c <= f < c + items[n]["lat"] for f in flushes)}
    kept = [n for n in range(len(items)) if n not in dropped]
    assert dropped and kept, "the flushes must meet items in flight and let others through"
    due = {cycles[n] + items[n]["lat"]: n for n in kept}
    assert len(due) == len(kept), "two items due in one cycle"
    start_of = {cycle: n for n, cycle in enumerate(cycles)}
    checked = 0
    for cycle in range(max(max(due), max(flushes)) + 4):
        await FallingEdge(dut.i_clk)
        valid = bit(dut.o_valid)
        if cycle in due:
            assert valid, f"item {due[cycle]}: o_valid low {items[due[cycle]]['lat']} cycles after i_valid"
            check(items[due[cycle]], due[cycle])
            checked += 1
        else:
            assert not valid, f"o_valid high in cycle {cycle}, no output due"
        dut.i_flush.value = int(cycle in flush_set)
        if cycle in start_of:
            dut.i_valid.value = 1
            drive(items[start_of[cycle]])
        else:
            dut.i_valid.value = 0
            idle()
    assert checked == len(kept)
    return dropped


# Simulator builds

# The generated C++ is compiled at -O1, not Verilator's -Os. Every build compiles the same Verilator
# runtime files again, so they go through ccache where it is installed. For a small unit the runtime
# is most of the build: the coverage run of test_irb_ecn on the small build took 21 s without ccache
# and 8 s with the runtime cached.
CXX_OPT = "-O1"
# Half the cores the process may run on, at least two. Under make -j the first shard of each group builds
# its model while the group's other shards wait for it, so the builds can take the spare cores.
BUILD_JOBS = max(2, len(os.sched_getaffinity(0)) // 2)

# Coverage builds (IRB_COVERAGE=1) live under build/coverage/sim, apart from the normal models, and
# each simulation writes its own data file into build/coverage/data for dv/coverage/report.py.
COVERAGE_DIR = ROOT / "build" / "coverage"
_coverage_runs = {}


def coverage_on():
    return os.environ.get("IRB_COVERAGE", "0") not in ("", "0")


def _coverage_path(path):
    path = Path(path).resolve()
    sim = ROOT / "build" / "sim"
    return COVERAGE_DIR / "sim" / path.relative_to(sim) if path.is_relative_to(sim) else path


def _coverage_file(build_dir):
    test = os.environ.get("PYTEST_CURRENT_TEST", "run").rsplit(" (", 1)[0]
    name = re.sub(r"[^\w.-]+", "_", f"{Path(build_dir).name}.{test}").strip("_")
    _coverage_runs[name] = _coverage_runs.get(name, 0) + 1
    return COVERAGE_DIR / "data" / f"{name}.{_coverage_runs[name]}.dat"


BUILD_STAMP = "irb_build.key"


def _build_key(commands, build_dir):
    """A digest of a model's build commands and of every source file they can read."""
    import hashlib

    digest = hashlib.sha256()
    for command in commands:
        digest.update("\0".join(map(str, command)).encode())
        digest.update(b"\n")
    files = {Path(arg) for command in commands for arg in map(str, command)
             if arg.endswith((".sv", ".svh", ".v", ".vlt")) and Path(arg).is_file()}
    files |= {path for path in RTL.rglob("*") if path.suffix in (".sv", ".svh", ".v")}
    files |= {path for path in build_dir.glob("*.vlt")}
    for path in sorted(files):
        digest.update(str(path).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


def verilator(public=(), ports_only=True):
    """A cocotb Verilator runner that shows the bench the top's ports and the (module, signal) pairs in public.

    With ports_only false every signal stays public, as cocotb builds it.
    """
    import shutil

    import cocotb_tools.runner as runner_module

    runner_module.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS

    class Verilator(runner_module.Verilator):
        def _build_command(self):
            verilate, make = super()._build_command()

            # cocotb makes every signal public, which keeps Verilator from optimizing across the
            # hierarchy. With only the top's signals public the top-level tests run several times faster.
            if ports_only:
                control = Path(self.build_dir) / "public.vlt"
                control.parent.mkdir(parents=True, exist_ok=True)
                lines = ["`verilator_config", f'public_flat_rw -module "{self.hdl_toplevel}" -var "*"']
                lines += [f'public_flat_rd -module "{module}" -var "{signal}"' for module, signal in public]
                control.write_text("\n".join(lines) + "\n")
                verilate = [arg for arg in verilate if arg != "--public-flat-rw"]
                at = verilate.index("--vpi") + 1
                verilate[at:at] = [str(control)]

            if coverage_on():
                verilate[1:1] = ["--coverage-line", "--coverage-user"]

            make = make + [f"OPT_FAST={CXX_OPT}", f"OPT_GLOBAL={CXX_OPT}"]
            if shutil.which("ccache"):
                make.append("OBJCACHE=ccache")
            commands = [verilate, make]

            # A model that another test process has already built from the same sources and options is
            # taken as it is (see build below)
            self._build_key = _build_key(commands, Path(self.build_dir))
            stamp = Path(self.build_dir) / BUILD_STAMP
            binary = Path(self.build_dir) / self.hdl_toplevel
            if binary.is_file() and stamp.is_file() and stamp.read_text() == self._build_key:
                self.log.info("model in %s is up to date", self.build_dir)
                return []
            stamp.unlink(missing_ok=True)
            return commands

        def build(self, *args, build_dir="sim_build", **kwargs):
            import fcntl

            if coverage_on():
                build_dir = _coverage_path(build_dir)

            # Test groups run in several processes at once (make's shards), and those of one group build
            # the same models. The lock lets one process build a model while the others wait, and the
            # stamp lets them take it afterwards instead of building it again.
            lock_path = Path(build_dir).resolve().with_suffix(".lock")
            lock_path.parent.mkdir(parents=True, exist_ok=True)
            with open(lock_path, "w") as lock:
                fcntl.flock(lock, fcntl.LOCK_EX)
                result = super().build(*args, build_dir=build_dir, **kwargs)
                (Path(self.build_dir) / BUILD_STAMP).write_text(self._build_key)
            return result

        def test(self, *args, build_dir=None, test_dir=None, results_xml=None, plusargs=(), **kwargs):
            if coverage_on():
                build_dir, test_dir, results_xml = (
                    None if path is None else _coverage_path(path) for path in (build_dir, test_dir, results_xml))
                data = _coverage_file(build_dir or self.build_dir)
                data.parent.mkdir(parents=True, exist_ok=True)
                data.unlink(missing_ok=True)
                plusargs = [*plusargs, f"+verilator+coverage+file+{data}"]
                results_xml = None if results_xml is None else str(results_xml)
            results = super().test(*args, build_dir=build_dir, test_dir=test_dir, results_xml=results_xml,
                                   plusargs=plusargs, **kwargs)
            if coverage_on():
                assert data.is_file(), f"the simulation wrote no coverage data to {data}"
            return results

    return Verilator()


def build_args():
    """Verilator options of every testbench build, with the module search path of rtl/."""
    search = sorted({str(p.parent) for p in RTL.rglob("*.sv") if p.parent.name != "cfg"})
    return [
        "--assert",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "+libext+.sv",
        *[arg for d in search for arg in ("-y", d)],
    ]


# Runner

def run(unit, build, module, seed=1, parameters=None, variant=None, extra_env=None):
    """Builds `unit` for `build` under build/sim/<unit>[_<variant>]_<build> and runs the cocotb tests of `module`."""
    from cocotb_tools.check_results import get_results

    top = RTL / f"{unit}.sv"
    if not top.is_file():
        raise FileNotFoundError(f"{top.relative_to(ROOT)} does not exist")

    sources = read_filelist(build)
    if top.resolve() not in sources:
        sources.append(top.resolve())

    name = f"{unit}_{variant}" if variant else unit
    build_dir = ROOT / "build" / "sim" / f"{name}_{build}"
    sim = verilator()
    sim.build(
        sources=[str(s) for s in sources],
        hdl_toplevel=unit,
        build_dir=build_dir,
        build_args=build_args(),
        parameters=parameters or {},
        timescale=("1ns", "1ps"),
        always=True,
    )
    results = sim.test(
        test_module=module,
        hdl_toplevel=unit,
        build_dir=build_dir,
        test_dir=build_dir,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env={"IRB_BUILD": build, **(extra_env or {})},
    )
    tests, failed = get_results(Path(results))
    assert tests > 0, f"{module} ran no tests on the {build} build"
    assert failed == 0, f"{failed} of {tests} tests of {module} failed on the {build} build"


# Random lists

def random_list(rng, q, length, kind="spread", order="value"):
    """A normalized list of `length` distinct symbols with the floor at or below every entry.

    kind: spread, peaked, flat (every value VMAX), ties (few distinct values).
    order: value (value order), stream (non-increasing with a few late entries),
    shuffled_ties (non-increasing, ties in random symbol order).
    """
    from irbmodel.lists import Msg

    vmax = VMAX[q]
    symbols = rng.sample(range(q), length)
    if kind == "flat":
        values = [vmax] * length
        floor = vmax if rng.random() < 0.7 else rng.randrange(vmax)
    elif kind == "peaked":
        low = rng.randrange(0, vmax // 4)
        values = [vmax] + [low + rng.randrange(0, 3) for _ in range(length - 1)]
        floor = max(0, low - rng.randrange(0, 3))
    elif kind == "ties":
        levels = sorted({vmax} | {rng.randrange(vmax // 2, vmax) for _ in range(3)}, reverse=True)
        values = [vmax] + [rng.choice(levels) for _ in range(length - 1)]
        floor = rng.choice([min(values), min(values) - 1, 0]) if min(values) > 0 else 0
    else:
        bottom = rng.randrange(0, vmax)
        values = [vmax] + [rng.randrange(bottom, vmax + 1) for _ in range(length - 1)]
        floor = rng.randrange(0, min(values) + 1)
    floor = max(0, min(floor, min(values)))

    entries = list(zip(symbols, values))
    entries[1:] = sorted(entries[1:], key=lambda e: -e[1])
    if order == "value":
        entries = sorted(entries, key=lambda e: (-e[1], e[0]))
    elif order == "shuffled_ties":
        rng.shuffle(entries)
        entries = sorted(entries, key=lambda e: -e[1])
        # Entry 0 must hold VMAX, which the stable sort keeps in front
    elif order == "stream":
        for _ in range(rng.randrange(0, 3)):
            if length > 2:
                i = rng.randrange(1, length - 1)
                entries[i], entries[i + 1] = entries[i + 1], entries[i]
    return Msg(entries, floor)


def random_kind(rng):
    return rng.choice(["spread", "spread", "spread", "peaked", "ties", "flat"])


def random_length(rng, q):
    nm = NM[q]
    return rng.choice([nm, nm, nm, 1, 2, rng.randint(1, nm)])


def idle_list_word(lay, rng, nm=None):
    """Random list_t bits with a legal length, for cycles in which the port is don't care."""
    word = rng.getrandbits(lay.list_w) & ~((1 << lay.len_w) - 1)
    return word | rng.randint(0, nm or lay.nm_max)
