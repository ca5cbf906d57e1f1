# irb_code: table loads, validation sub-codes and read ports against irbmodel
import dataclasses
import random

import cocotb
import pytest

import irb_unit
import qam_unit
from irb_ports import Bench, Memory, ReadPort, Shapes, field
from irbmodel.chan import chan_par
from irbmodel.codes import IMAGE_MAGIC, load_table
from irbmodel.gf import mul
from irbmodel.params import T_ROW, l_row
from irbmodel.planner import plan_rows

CODES = irb_unit.ROOT / "dv" / "codes"
SPAN_W = 16
CODE_NAMES = ("c64_142_small", "c64_142_large", "c64_378_large", "c256_106_large")
SLOTS = 4
CHAN_PARS = 16
QAM_MODS = 2
DONE_TIMEOUT = 4000

QUIET = ("o_load_ready", "o_done_valid", "o_rd_req_valid", "o_rd_rsp_ready", "o_pass_ack",
         "o_pass_rvalid")

# Validation sub-codes
MAGIC, WORD_COUNT, FIELD, N_RANGE, M_RANGE, K_VALUE, DC_MAX, DV_MAX, PARAMS = range(1, 10)
ROW_WEIGHT, COLUMN, COL_WEIGHT, BANK, ADDRESS, BANK_ADDR, ROW_BANK, ROW_ORDER, STAIRCASE, INVERSE, \
    LENGTH = range(0x10, 0x1B)
ERR_READ, ERR_TABLE = 0x01, 0x08


def read_hex(path):
    words = []
    for line in path.read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("//"):
            words.append(int(line, 16))
    return words


def image_bytes(words):
    return b"".join(w.to_bytes(4, "little") for w in words)


# Editable table and its image

@dataclasses.dataclass
class Draft:
    q: int
    n: int
    k: int
    m: int
    p: int
    dmax: int
    offset: int
    scale: int
    dc_max: int
    dv_max: int
    columns: list
    rows: list
    magic: int = IMAGE_MAGIC
    extra_words: int = 0
    dmax_qam16: int = 0
    dmax_qam64: int = 0

    @classmethod
    def of(cls, table):
        rows = [dict(row=r.row, cols=list(r.cols), h=list(r.h), hinv=list(r.hinv)) for r in table.rows]
        return cls(table.q, table.n, table.k, table.m, table.p, table.dmax, table.offset, table.scale,
                   table.dc_max, table.dv_max, [list(c) for c in table.columns], rows)

    def words(self):
        words = [self.magic, (self.q == 256) | self.p << 8 | self.dmax << 16, self.n | self.k << 16,
                 self.m | self.dc_max << 16 | self.dv_max << 20, self.offset | self.scale << 8, 0,
                 self.dmax_qam16 | self.dmax_qam64 << 8, 0]
        words += [bank | addr << 8 for bank, addr in self.columns]
        for row in self.rows:
            words.append(row["row"] | len(row["cols"]) << 16)
            words += [c | h << 16 | hinv << 24 for c, h, hinv in zip(row["cols"], row["h"], row["hinv"])]
        words += [0] * (-len(words) % 4) + [0] * self.extra_words
        words[5] = len(words)
        return words


# Reference validation from the interface specification, Table loading

def build_limits(lay):
    banks = lay.dc_max
    return dict(fields=lay.fields, n_max=lay.n_max, m_max=lay.m_max, dc_max=lay.dc_max, dv_max=4,
                banks=banks, depth=lay.bank_depth, capacity=8 + lay.n_max + lay.m_max + lay.m_max * lay.dc_max)


def validate(words, src_len, limits):
    """Returns (header sub-code or 0, set of broken body sub-codes, reads the loader makes)."""
    if src_len < 4:
        return WORD_COUNT, set(), 0
    head = words + [0] * 8
    q = 256 if head[1] & 1 else 64
    p, dmax = field(head[1], 8, 4), field(head[1], 16, 8)
    n, k = field(head[2], 0, 16), field(head[2], 16, 16)
    m, dc_max, dv_max = field(head[3], 0, 16), field(head[3], 16, 4), field(head[3], 20, 4)
    scale = field(head[4], 8, 6)
    count = head[5]
    val_bits = 10 if q == 256 else 9
    # Word 6 gives the dmax of 16-QAM and 64-QAM, 0 standing for BPSK's
    dmaxes = [dmax] + [field(head[6], low, 8) or dmax for low in (0, 8)]
    header = [
        (MAGIC, head[0] != IMAGE_MAGIC),
        (WORD_COUNT, count != src_len // 4 or src_len % 16 or count > limits["capacity"]),
        (FIELD, q not in limits["fields"]),
        (N_RANGE, n < 2 or n > limits["n_max"]),
        (M_RANGE, m == 0 or m > limits["m_max"] or 2 * m > n),
        (K_VALUE, k != n - m),
        (DC_MAX, not 3 <= dc_max <= limits["dc_max"]),
        (DV_MAX, not 1 <= dv_max <= limits["dv_max"]),
        (PARAMS, not 1 <= p <= val_bits or scale > 32
         or any(not 1 <= d <= 145 or (1 << p) - 1 >= 32 * d for d in dmaxes)),
    ]
    for code, broken in header:
        if broken:
            return code, set(), 1
    if src_len == 32:
        return 0, {LENGTH}, 1

    broken = set()
    columns = [(field(w, 0, 8), field(w, 8, 8)) for w in words[8:8 + n]]
    at = 8 + n
    edges = 0
    weight = [0] * n
    naturals = []
    for _ in range(m):
        if at >= len(words):
            broken.add(LENGTH)
            break
        natural, dc = field(words[at], 0, 16), field(words[at], 16, 4)
        row_edges = [(field(w, 0, 16), field(w, 16, 8), field(w, 24, 8)) for w in words[at + 1:at + 1 + dc]]
        at += 1 + dc
        edges += dc
        naturals.append(natural)
        if not 3 <= dc <= dc_max:
            broken.add(ROW_WEIGHT)
        cols = [c for c, _, _ in row_edges]
        if any(c >= n for c in cols) or len(set(cols)) != len(cols):
            broken.add(COLUMN)
        inside = sorted({c for c in cols if c < n})
        for c in inside:
            weight[c] += 1
        banks = [columns[c][0] for c in inside]
        if len(set(banks)) != len(banks):
            broken.add(ROW_BANK)
        parity = {c for c in cols if c >= k}
        wanted = {k + natural} | ({k + natural - 1} if natural else set())
        if parity != wanted:
            broken.add(STAIRCASE)
        for _, h, hinv in row_edges:
            if h == 0 or h >= q or hinv >= q or mul(q, h, hinv) != 1:
                broken.add(INVERSE)
    if any(w > dv_max for w in weight):
        broken.add(COL_WEIGHT)
    if any(bank >= limits["banks"] for bank, _ in columns):
        broken.add(BANK)
    if any(addr >= limits["depth"] for _, addr in columns):
        broken.add(ADDRESS)
    if len(set(columns)) != len(columns):
        broken.add(BANK_ADDR)
    if sorted(naturals) != list(range(m)):
        broken.add(ROW_ORDER)
    if count != 8 + n + m + edges + (-(8 + n + m + edges) % 4):
        broken.add(LENGTH)
    return 0, broken, 2


# Corrupted images, each built from a good table so that the named rule is broken

def corrupted_cases(table, lay, rng):
    """Yields (name, words, src_len) for every validation sub-code the build can see."""
    limits = build_limits(lay)
    base = Draft.of(table)

    def variant(**changes):
        d = dataclasses.replace(base, columns=[list(c) for c in base.columns],
                                rows=[dict(r, cols=list(r["cols"]), h=list(r["h"]), hinv=list(r["hinv"]))
                                      for r in base.rows])
        for key, value in changes.items():
            setattr(d, key, value)
        return d

    def plain(name, draft):
        words = draft.words()
        return name, words, 4 * len(words)

    yield plain("magic", variant(magic=IMAGE_MAGIC ^ 0x100))
    words = base.words()
    yield "word_count_mismatch", words[:5] + [words[5] + 4] + words[6:], 4 * len(words)
    yield "length_not_multiple_of_16", words, 4 * len(words) - 4
    big = limits["capacity"] + 4
    yield "word_count_over_capacity", words[:5] + [big] + words[6:] + [0] * (big - len(words)), 4 * big
    yield "source_shorter_than_a_word", words, 2
    if 256 not in lay.fields:
        yield plain("field_gf256", variant(q=256, p=9, dmax=70))
    yield plain("n_below_two", variant(n=1))
    yield plain("n_above_max", variant(n=lay.n_max + 1, k=lay.n_max + 1 - base.m))
    yield plain("m_zero", variant(m=0, k=base.n))
    yield plain("m_above_half", variant(m=base.n // 2 + 1, k=base.n - base.n // 2 - 1))
    yield plain("k_not_n_minus_m", variant(k=base.k + 1))
    yield plain("dc_max_below_three", variant(dc_max=2))
    yield plain("dc_max_above_build", variant(dc_max=lay.dc_max + 1))
    yield plain("dv_max_zero", variant(dv_max=0))
    yield plain("dv_max_above_build", variant(dv_max=5))
    yield plain("params_p_zero", variant(p=0))
    yield plain("params_p_above_value_width", variant(p=11 if base.q == 256 else 10, dmax=145))
    yield plain("params_dmax_zero", variant(dmax=0))
    yield plain("params_dmax_above_145", variant(dmax=146))
    yield plain("params_clip_too_small", variant(p=8, dmax=7))
    yield plain("params_clip_too_small_p9", variant(p=9, dmax=15))
    yield plain("params_scale_above_32", variant(scale=33))
    yield "header_only", words[:5] + [8, 0, 0], 32

    # Body rules
    yield plain("row_weight_above_header", variant(dc_max=3))
    d = variant()
    row = next(r for r in d.rows if r["row"] > 0)
    keep = [i for i, c in enumerate(row["cols"]) if c >= d.k]
    for key in ("cols", "h", "hinv"):
        row[key] = [row[key][i] for i in keep]
    yield plain("row_weight_two", d)

    d = variant()
    row = rng.choice(d.rows)
    lane = next(i for i, c in enumerate(row["cols"]) if c < d.k)
    row["cols"][lane] = d.n
    yield plain("column_at_n", d)

    d = variant()
    row = rng.choice(d.rows)
    info = [i for i, c in enumerate(row["cols"]) if c < d.k]
    row["cols"][info[0]] = row["cols"][info[1]]
    yield plain("column_twice_in_row", d)

    yield plain("column_weight_above_header", variant(dv_max=1))

    d = variant()
    d.columns[rng.randrange(d.n)][0] = limits["banks"]
    yield plain("bank_out_of_range", d)

    d = variant()
    d.columns[rng.randrange(d.n)][1] = limits["depth"]
    yield plain("address_out_of_range", d)

    # The remaining rules need a search for a change that breaks that rule alone
    def search(name, code, candidates):
        for draft in candidates:
            words = draft.words()
            header, broken, _ = validate(words, 4 * len(words), limits)
            if header == 0 and broken == {code}:
                return name, words, 4 * len(words)
        raise AssertionError(f"no {name} image found that breaks only sub-code {code:#x}")

    def bank_addr_candidates():
        for _ in range(400):
            i, j = rng.sample(range(base.n), 2)
            d = variant()
            d.columns[j] = list(d.columns[i])
            yield d
    yield search("bank_and_address_twice", BANK_ADDR, bank_addr_candidates())

    def row_bank_candidates():
        used = {tuple(c) for c in base.columns}
        for _ in range(400):
            row = rng.choice(base.rows)
            a, b = rng.sample(row["cols"], 2)
            bank = base.columns[b][0]
            free = [addr for addr in range(limits["depth"]) if (bank, addr) not in used]
            if free:
                d = variant()
                d.columns[a] = [bank, rng.choice(free)]
                yield d
    yield search("row_with_two_columns_in_a_bank", ROW_BANK, row_bank_candidates())

    d = variant()
    first, second = rng.sample(range(len(d.rows)), 2)
    d.rows[first], d.rows[second] = d.rows[second], d.rows[first]
    yield plain("rows_swapped", d)

    d = variant()
    d.rows[rng.randrange(d.m)]["row"] = d.m + 3
    yield plain("row_index_out_of_range", d)

    def row_order_candidates():
        for _ in range(2000):
            d = variant()
            a, b = rng.sample(d.rows, 2)
            if a["row"] == 0 or b["row"] == 0:
                continue
            b["row"] = a["row"]
            b["cols"] = [c for c in b["cols"] if c < d.k] + [c for c in a["cols"] if c >= d.k]
            yield d
    yield search("row_index_twice", ROW_ORDER, row_order_candidates())

    def staircase_candidates():
        for _ in range(400):
            d = variant()
            row = rng.choice(d.rows)
            lane = rng.choice([i for i, c in enumerate(row["cols"]) if c < d.k])
            choice = rng.choice([c for c in range(d.k, d.n) if c not in row["cols"]])
            row["cols"][lane] = choice
            yield d
    yield search("staircase_extra_parity", STAIRCASE, staircase_candidates())

    def staircase_missing_candidates():
        for _ in range(400):
            d = variant()
            row = rng.choice(d.rows)
            lane = row["cols"].index(d.k + row["row"])
            row["cols"][lane] = rng.choice([c for c in range(d.k) if c not in row["cols"]])
            yield d
    yield search("staircase_missing_diagonal", STAIRCASE, staircase_missing_candidates())

    d = variant()
    row = rng.choice(d.rows)
    row["hinv"][0] ^= 1
    yield plain("inverse_wrong", d)
    d = variant()
    row = rng.choice(d.rows)
    row["h"][1] = 0
    yield plain("inverse_h_zero", d)
    if base.q == 64:
        d = variant()
        row = rng.choice(d.rows)
        row["h"][2] = 64
        yield plain("inverse_h_outside_field", d)

    yield plain("length_extra_words", variant(extra_words=4))


# Reader of the three row and column ports

class Reader:
    """Random reads of the readable slots on the tab, pass and column ports.

    Tab and column rows are checked two cycles after their request. A pass request is taken into a
    one-row hold when the hold is empty or being read, and the hold is read in the first cycle after
    one in which the tab port did not request its slot, with the row one cycle after that read."""

    def __init__(self, lay, rng, rate=0.5):
        self.lay, self.rng, self.rate = lay, rng, rate
        self.shapes = Shapes(lay)
        self.tables = {}
        self.checked = {"tab": 0, "pass": 0, "col": 0}
        self.reset()

    def reset(self):
        self.tables = {}
        self.withdrawn = {}
        self.due = {}
        self.pass_due = {}
        self.pass_req = None
        self.tab = None
        self.tab_before = None
        self.hold = None

    def drive(self, bench):
        rng, bus = self.rng, bench.bus
        slots = sorted(self.tables)
        self.tab = None
        if slots and rng.random() < self.rate:
            slot = rng.choice(slots)
            self.tab = (slot, rng.randrange(self.tables[slot].m))
            bus.set("i_tab_req", 1)
            bus.set("i_tab_slot", slot)
            bus.set("i_tab_pos", self.tab[1])
        else:
            bus.set("i_tab_req", 0)
            bus.set("i_tab_slot", rng.randrange(SLOTS))
            bus.set("i_tab_pos", rng.getrandbits(self.lay.row_w))

        if self.pass_req is None and slots and rng.random() < self.rate:
            slot = rng.choice(slots)
            self.pass_req = (slot, rng.randrange(self.tables[slot].m))
        bus.set("i_pass_req", int(self.pass_req is not None))
        if self.pass_req is not None:
            bus.set("i_pass_slot", self.pass_req[0])
            bus.set("i_pass_pos", self.pass_req[1])

        self.col = None
        if slots and rng.random() < self.rate:
            slot = rng.choice(slots)
            self.col = (slot, rng.randrange(self.tables[slot].n))
            bus.set("i_col_req", 1)
            bus.set("i_col_slot", slot)
            bus.set("i_col_col", self.col[1])
        else:
            bus.set("i_col_req", 0)
            bus.set("i_col_col", rng.getrandbits(self.lay.col_w))

    def sample(self, bench):
        bus, cycle = bench.bus, bench.cycle
        lay, shapes = self.lay, self.shapes

        # Responses due now
        for kind, key in (("tab", "o_tab"), ("col", "o_col")):
            item = self.due.pop((kind, cycle), None)
            if item is None or item[1] not in self.tables or self.tables[item[1]] is not item[0]:
                continue
            table, slot, index = item
            if kind == "tab":
                row, cols = bus.get("o_tab_row"), bus.get("o_tab_cols")
                want_row, want_cols = shapes.pack_row(table, index), shapes.pack_cols(table, index)
                assert (row, cols) == (want_row, want_cols), (
                    f"cycle {cycle}: slot {slot} tab position {index}: row {row:#x} cols {cols:#x}, "
                    f"expected {want_row:#x} {want_cols:#x}")
            else:
                got = (bus.get("o_col_bank"), bus.get("o_col_addr"))
                assert got == tuple(table.columns[index]), (
                    f"cycle {cycle}: slot {slot} column {index}: {got}, expected {table.columns[index]}")
            self.checked[kind] += 1

        item = self.pass_due.pop(cycle, None)
        rvalid = bus.get("o_pass_rvalid")
        assert rvalid == (item is not None), f"cycle {cycle}: o_pass_rvalid {rvalid}, expected {int(item is not None)}"
        if item is not None and item[1] in self.tables and self.tables[item[1]] is item[0]:
            table, slot, pos = item
            row, cols = bus.get("o_pass_row"), bus.get("o_pass_cols")
            want = (shapes.pack_row(table, pos), shapes.pack_cols(table, pos))
            assert (row, cols) == want, (
                f"cycle {cycle}: slot {slot} pass position {pos}: row {row:#x} cols {cols:#x}, "
                f"expected {want[0]:#x} {want[1]:#x}")
            self.checked["pass"] += 1

        # Requests of this cycle
        if self.tab is not None:
            self.due[("tab", cycle + 2)] = (self.tables[self.tab[0]], *self.tab)
        if self.col is not None:
            self.due[("col", cycle + 2)] = (self.tables[self.col[0]], *self.col)
        hold_read = self.hold is not None and self.tab_before != self.hold[1]
        if hold_read:
            self.pass_due[cycle + 1] = self.hold
        ack = bus.get("o_pass_ack")
        want_ack = int(self.pass_req is not None and (self.hold is None or hold_read))
        assert ack == want_ack, f"cycle {cycle}: o_pass_ack {ack}, expected {want_ack}"
        if hold_read:
            self.hold = None
        if ack:
            # A request held since before its slot was withdrawn for a reload reads the old table
            slot = self.pass_req[0]
            table = self.tables[slot] if slot in self.tables else self.withdrawn[slot]
            self.hold = (table, *self.pass_req)
            self.pass_req = None
        self.tab_before = None if self.tab is None else self.tab[0]


# Load port

class Loader:
    def __init__(self, lay, rng, port):
        self.lay, self.rng, self.port = lay, rng, port
        self.shapes = Shapes(lay)
        self.results = []
        self.reset()

    def reset(self):
        self.job = None
        self.active = None
        self.done_seen = None
        self.done_ready = 0
        self.slot_valid = 0

    def offer(self, slot, addr, length):
        self.job = dict(slot=slot, addr=addr, length=length)

    def drive(self, bench):
        bus = bench.bus
        bus.set("i_load_valid", int(self.job is not None))
        if self.job is not None:
            bus.set("i_load_slot", self.job["slot"])
            bus.set("i_load_addr", self.job["addr"])
            bus.set("i_load_len", self.job["length"])
        self.done_ready = int(self.rng.random() < 0.6)
        bus.set("i_done_ready", self.done_ready)

    def sample(self, bench):
        bus, cycle = bench.bus, bench.cycle
        valid_bits = bus.get("o_slot_valid")
        done = bus.get("o_done_valid")

        if self.active is not None:
            slot = self.active["slot"]
            if done and self.done_seen is None:
                self.done_seen = cycle
                self.active["stop_expected"] = bench.now(cycle - 1)
                self.active["valid_at_rise"] = valid_bits
            if self.done_seen is None and cycle > self.active["accepted"]:
                assert not valid_bits >> slot & 1, f"cycle {cycle}: slot {slot} valid while it loads"
            if done and self.done_ready:
                result = dict(self.active, cycle=cycle, first_done=self.done_seen,
                              slot_seen=bus.get("o_done_slot"), error=bus.get("o_done_error"),
                              detail=bus.get("o_done_detail"), start_ts=bus.get("o_done_start_ts"),
                              stop_ts=bus.get("o_done_stop_ts"), slot_valid=valid_bits)
                result["reads"] = list(self.port.epoch_requests[self.active["reads_before"]:])
                self.results.append(result)
                self.active = None
                self.done_seen = None
        else:
            assert not done, f"cycle {cycle}: o_done_valid without a load"

        if self.job is not None and bus.get("o_load_ready"):
            self.active = dict(self.job, accepted=cycle, reads_before=len(self.port.epoch_requests))
            self.job = None


# Bench

class CodeBench:
    def __init__(self, dut, seed):
        self.lay = irb_unit.current_layout()
        self.limits = build_limits(self.lay)
        self.bench = Bench(dut, seed, quiet_in_reset=QUIET)
        self.rng = self.bench.rng
        self.memory = Memory()
        self.fault = None
        self.port = self.bench.add(ReadPort(self.memory, self.rng, errors=self.read_fault, rsp_valid=0.7))
        self.loader = self.bench.add(Loader(self.lay, self.rng, self.port))
        self.reader = self.bench.add(Reader(self.lay, self.rng))
        self.next_addr = 0x10000
        self.rise_checks = []
        self.valid = {}

    async def quiet(self, slot):
        """Lets reads of a slot drain before it loads; a pass request is held until its ack and read."""
        reader = self.reader
        await self.bench.until(lambda: (reader.pass_req is None or reader.pass_req[0] != slot)
                               and (reader.hold is None or reader.hold[1] != slot), 100, "pass read")
        await self.bench.cycles(3)

    def read_fault(self, addr, length):
        if self.fault is None:
            return None
        index, beat = self.fault
        if len(self.port.epoch_requests) - self.loader.active["reads_before"] == index:
            self.fault = None
            return min(beat, -(-length // 16) - 1)
        return None

    def place(self, words_bytes):
        addr = self.next_addr + self.rng.randrange(16)
        self.memory.write(addr, words_bytes)
        self.next_addr = (addr + len(words_bytes) + 0x100) & ~0xF
        return addr

    async def load(self, slot, words, src_len=None, fault=None):
        """Runs one load job and checks its result; returns the result record."""
        bench, lay = self.bench, self.lay
        src_len = 4 * len(words) if src_len is None else src_len
        addr = self.place(image_bytes(words))
        if slot in self.reader.tables:
            self.reader.withdrawn[slot] = self.reader.tables.pop(slot)
        self.valid.pop(slot, None)
        await self.quiet(slot)
        self.reader.withdrawn.pop(slot, None)
        self.fault = fault
        count = len(self.loader.results)
        self.loader.offer(slot, addr, src_len)
        await bench.until(lambda: len(self.loader.results) > count, DONE_TIMEOUT, f"load of slot {slot}")
        result = self.loader.results[-1]
        assert result["slot_seen"] == slot, f"o_done_slot {result['slot_seen']}, expected {slot}"

        # Expected outcome
        reads = result["reads"]
        if fault is not None:
            expected = (ERR_READ, 2)
        else:
            header, broken, read_count = validate(words, src_len, self.limits)
            assert len(reads) == read_count, (
                f"slot {slot}: {len(reads)} image reads {reads}, expected {read_count}")
            if read_count >= 1:
                assert (reads[0].addr, reads[0].length) == (addr, min(src_len, 32)), f"header read {reads[0]}"
            if read_count == 2:
                assert (reads[1].addr, reads[1].length) == (addr + 32, src_len - 32), f"body read {reads[1]}"
            expected = (ERR_TABLE, header) if header else None
            if broken:
                assert (result["error"], result["detail"]) in {(ERR_TABLE, code) for code in broken}, (
                    f"slot {slot}: error {result['error']:#x}/{result['detail']:#x}, "
                    f"expected TABLE with one of {sorted(hex(c) for c in broken)}")
                expected = (result["error"], result["detail"])
        seen = (result["error"], result["detail"])
        assert seen == (expected or (0, 0)), f"slot {slot}: error/detail {seen}, expected {expected or (0, 0)}"

        # Timestamps
        want_start = bench.now(reads[0].cycle) if reads else bench.now(result["accepted"])
        assert result["start_ts"] == want_start, f"START_TS {result['start_ts']:#x}, expected {want_start:#x}"
        assert result["stop_ts"] == result["stop_expected"], (
            f"STOP_TS {result['stop_ts']:#x}, expected {result['stop_expected']:#x}")

        # Slot state, one cycle after the result is taken
        ok = expected is None
        self.rise_checks.append((slot, ok, result["valid_at_rise"] >> slot & 1))
        await bench.step()
        valid = bench.bus.get("o_slot_valid")
        assert (valid >> slot & 1) == ok, f"slot {slot} valid bit {valid:#x} after the result"
        for other, table in self.valid.items():
            assert valid >> other & 1, f"slot {other} lost its table during the load of {slot}"
        if ok:
            table = self.table_of(words)
            self.valid[slot] = table
            self.reader.tables[slot] = table
        return result

    def table_of(self, words):
        """Table read back from an image that validated, through the generic image layout."""
        from irbmodel.codes import Row, Table
        n, k, m = field(words[2], 0, 16), field(words[2], 16, 16), field(words[3], 0, 16)
        columns = tuple((field(w, 0, 8), field(w, 8, 8)) for w in words[8:8 + n])
        rows, at = [], 8 + n
        for _ in range(m):
            dc = field(words[at], 16, 4)
            edges = words[at + 1:at + 1 + dc]
            rows.append(Row(field(words[at], 0, 16), tuple(field(w, 0, 16) for w in edges),
                            tuple(field(w, 16, 8) for w in edges), tuple(field(w, 24, 8) for w in edges)))
            at += 1 + dc
        return Table("image", self.lay.build, 256 if words[1] & 1 else 64, n, k, m, field(words[1], 8, 4),
                     field(words[1], 16, 8), field(words[4], 0, 8), field(words[4], 8, 6),
                     field(words[3], 16, 4), field(words[3], 20, 4), columns, tuple(rows))

    def check_slot_registers(self):
        bus, shapes = self.bench.bus, Shapes(self.lay)
        valid = bus.get("o_slot_valid")
        want = sum(1 << s for s in self.valid)
        assert valid == want, f"o_slot_valid {valid:#x}, expected {want:#x}"
        for slot, table in self.valid.items():
            span = bus.get("o_slot_span", slot, SPAN_W)
            want_span = first_span(table, self.lay.pipes)
            assert span == want_span, f"slot {slot} span {span}, planner {want_span}"
            par = bus.get("o_slot_par", slot, shapes.par_w)
            assert par == shapes.pack_par(table), (
                f"slot {slot} code_par {shapes.unpack_par(par)}, expected {shapes.unpack_par(shapes.pack_par(table))}")
            for k in range(CHAN_PARS):
                word = bus.get("o_slot_chan", slot * CHAN_PARS + k, shapes.chan_w)
                dmax_k, recip_k = chan_par(table.p, table.dmax, k)
                want_word = irb_unit.pack_chan_par(dmax_k, recip_k)
                assert word == want_word, (
                    f"slot {slot} chan_par[{k}] ({word >> irb_unit.RECIP_W}, {word & ((1 << irb_unit.RECIP_W) - 1)}), "
                    f"expected ({dmax_k}, {recip_k})")

    async def read_back(self, cycles):
        before = dict(self.reader.checked)
        await self.bench.cycles(cycles)
        self.check_slot_registers()
        done = {k: self.reader.checked[k] - before[k] for k in before}
        assert all(done.values()), f"reads checked {done}"


def first_span(table, pipes):
    """W_1 - I_1 of the empty-pipeline plan from position 0, the largest over the offsets."""
    cols = [row.cols for row in table.rows]
    spans = []
    for offset in range(pipes):
        plan = plan_rows(cols, pipes, offset, 1, l_row(table.q, table.dc_max), T_ROW[table.q])
        spans.append(plan.last_wb[0] - plan.first_issue[0])
    return max(spans)


def fits(lay, table):
    return (table.q in lay.fields and table.n <= lay.n_max and table.m <= lay.m_max
            and max(b for b, _ in table.columns) < lay.dc_max
            and max(a for _, a in table.columns) < lay.bank_depth and table.dc_max <= lay.dc_max)


def committed(lay):
    """The committed images and whether this build takes them."""
    out = []
    for name in CODE_NAMES:
        table = load_table(CODES / f"{name}.json")
        out.append((name, table, fits(lay, table)))
    return out


async def code_bench(dut, seed):
    cb = CodeBench(dut, seed + irb_unit.BUILDS.index(irb_unit.current_layout().build))
    irb_unit.check_width(dut.o_slot_par, SLOTS * cb.reader.shapes.par_w)
    irb_unit.check_width(dut.o_slot_chan, SLOTS * CHAN_PARS * cb.reader.shapes.chan_w)
    irb_unit.check_width(dut.o_tab_row, cb.reader.shapes.row_w)
    await cb.bench.start()
    return cb


# Tests

@cocotb.test()
async def committed_images(dut):
    cb = await code_bench(dut, 10)
    lay = cb.lay
    assert cb.bench.bus.get("o_slot_valid") == 0
    taken = [(name, table) for name, table, fits in committed(lay) if fits]
    refused = [(name, table) for name, table, fits in committed(lay) if not fits]
    expected_taken = {"small": {"c64_142_small"}, "large": set(CODE_NAMES)}[lay.build]
    assert {name for name, _ in taken} == expected_taken, f"images the {lay.build} build takes: {taken}"

    slots = list(range(SLOTS))
    for index, (name, table) in enumerate(taken * (SLOTS // len(taken))):
        words = read_hex(CODES / f"{name}.hex")
        assert validate(words, 4 * len(words), cb.limits) == (0, set(), 2), f"{name} fails the reference rules"
        await cb.load(slots[index], words)
        assert Draft.of(cb.valid[slots[index]]) == Draft.of(table), f"{name}: image and JSON disagree"
        await cb.read_back(40)

    # Walk every position and column of every slot
    cb.reader.rate = 0.9
    await cb.read_back(max(t.n for t in cb.valid.values()) * 6)
    cb.check_slot_registers()

    # Images of the other build fail as the reference rules say
    for name, table in refused:
        words = read_hex(CODES / f"{name}.hex")
        await cb.load(1, words)
        await cb.read_back(30)
    cb.check_slot_registers()
    cb.bench.finish()

@cocotb.test()
async def first_iteration_span(dut):
    """Every code in dv/codes that the build takes, then one of them in random row orders."""
    cb = await code_bench(dut, 70)
    names = sorted(path.stem for path in CODES.glob("*.json"))
    taken = [name for name in names if fits(cb.lay, load_table(CODES / f"{name}.json"))]
    assert len(taken) >= 3, f"the {cb.lay.build} build takes only {taken}"
    cb.bench.dut._log.info("codes loaded: %s", ", ".join(taken))
    spans = set()
    for index, name in enumerate(taken * 2):
        await cb.load(index % SLOTS, read_hex(CODES / f"{name}.hex"))
        cb.check_slot_registers()
        spans.add(first_span(cb.valid[index % SLOTS], cb.lay.pipes))
    assert len(spans) >= 3, f"only the spans {sorted(spans)} were exercised"

    # The same rows in random orders, each record's edges shuffled too
    base = load_table(CODES / f"c64_142_{cb.lay.build}.json")
    for index in range(8):
        draft = Draft.of(base)
        cb.rng.shuffle(draft.rows)
        for row in draft.rows:
            edges = list(zip(row["cols"], row["h"], row["hinv"]))
            cb.rng.shuffle(edges)
            row["cols"], row["h"], row["hinv"] = (list(x) for x in zip(*edges))
        await cb.load(index % SLOTS, draft.words())
        cb.check_slot_registers()
        spans.add(first_span(cb.valid[index % SLOTS], cb.lay.pipes))
    assert len(spans) >= 8, f"only the spans {sorted(spans)} were exercised"
    cb.bench.finish()


@cocotb.test()
async def corrupted_images(dut):
    cb = await code_bench(dut, 20)
    lay = cb.lay
    base = load_table(CODES / f"c64_142_{lay.build}.json")
    good = Draft.of(base).words()
    await cb.load(0, good)
    await cb.load(2, good)
    cases = list(corrupted_cases(base, lay, random.Random(21)))
    codes = set()
    for n, (name, words, src_len) in enumerate(cases):
        slot = (1, 3)[n % 2]
        cb.bench.dut._log.info("case %s", name)
        result = await cb.load(slot, words, src_len)
        codes.add(result["detail"] if result["error"] == ERR_TABLE else 0)
        cb.check_slot_registers()
        await cb.read_back(10)
    wanted = {MAGIC, WORD_COUNT, N_RANGE, M_RANGE, K_VALUE, DC_MAX, DV_MAX, PARAMS, ROW_WEIGHT, COL_WEIGHT,
              BANK, ADDRESS, BANK_ADDR, ROW_BANK, ROW_ORDER, STAIRCASE, INVERSE, LENGTH}
    if 256 not in lay.fields:
        wanted.add(FIELD)
    assert wanted <= codes, f"sub-codes never reported: {sorted(hex(c) for c in wanted - codes)}"
    cb.bench.finish()

@cocotb.test()
async def slot_valid_with_result(dut):
    cb = await code_bench(dut, 60)
    words = read_hex(CODES / f"c64_142_{cb.lay.build}.hex")
    await cb.load(0, words)
    await cb.load(1, words[:5] + [words[5] + 4] + words[6:])
    await cb.load(2, words)
    late = [(slot, ok) for slot, ok, seen in cb.rise_checks if seen != ok]
    assert not late, f"o_slot_valid not in step with the rise of o_done_valid for (slot, valid): {late}"
    cb.bench.finish()

@cocotb.test()
async def read_errors(dut):
    cb = await code_bench(dut, 30)
    base = load_table(CODES / f"c64_142_{cb.lay.build}.json")
    words = Draft.of(base).words()
    await cb.load(0, words)
    for fault in ((0, 0), (0, 1), (1, 0), (1, 7), (1, 1000)):
        await cb.load(2, words, fault=fault)
        await cb.read_back(20)
        await cb.load(2, words)
        await cb.read_back(20)
    cb.check_slot_registers()
    cb.bench.finish()

@cocotb.test()
async def reads_during_loads(dut):
    cb = await code_bench(dut, 40)
    lay = cb.lay
    names = [name for name, _, fits in committed(lay) if fits]
    images = [read_hex(CODES / f"{name}.hex") for name in names]
    await cb.load(0, images[0])
    cb.reader.rate = 0.8
    for n in range(6):
        slot = (2, 1, 3, 2, 1, 3)[n]
        await cb.load(slot, images[n % len(images)])
        cb.check_slot_registers()
    assert cb.reader.checked["tab"] > 500 and cb.reader.checked["pass"] > 300
    cb.bench.finish()

async def reset_scenario(dut, quiet_reset):
    cb = await code_bench(dut, 50)
    bench = cb.bench
    words = read_hex(CODES / f"c64_142_{cb.lay.build}.hex")
    await cb.load(0, words)
    await cb.load(3, words)

    # Reset while slot 1 loads, with its body read in flight
    addr = cb.place(image_bytes(words))
    cb.reader.tables.pop(1, None)
    await cb.quiet(1)
    before = len(cb.port.epoch_requests)
    cb.loader.offer(1, addr, 4 * len(words))
    await bench.until(lambda: len(cb.port.epoch_requests) >= before + 2, 400, "body read")
    await bench.cycles(cb.rng.randint(5, 60))
    assert cb.loader.active is not None, "the load finished before the reset"

    # A load is offered in the first cycle after reset
    addr = cb.place(image_bytes(words))
    cb.valid.clear()
    await bench.reset(cb.rng.randint(1, 4))
    cb.port.epoch_requests.clear()
    cb.loader.offer(2, addr, 4 * len(words))
    count = len(cb.loader.results)
    first = bench.cycle + 1
    await bench.until(lambda: cb.loader.active is not None, 4, "load accept after reset")
    assert cb.loader.active["accepted"] <= first + 1, "load not accepted by the second cycle after reset"
    assert bench.bus.get("o_slot_valid") == 0, "slots valid after reset"
    await bench.until(lambda: len(cb.loader.results) > count, DONE_TIMEOUT, "load after reset")
    result = cb.loader.results[-1]
    assert (result["error"], result["detail"]) == (0, 0), f"load after reset failed: {result}"
    cb.valid[2] = cb.table_of(words)
    cb.reader.tables[2] = cb.valid[2]
    await cb.read_back(300)
    cb.bench.finish(quiet_reset)


@cocotb.test()
async def reset_in_mid_load(dut):
    await reset_scenario(dut, False)


@cocotb.test()
async def outputs_low_in_reset(dut):
    await reset_scenario(dut, True)

# Symbol-level demapping: the dmax of each modulation

def qam_dmaxes(words):
    """dmax_b of 16-QAM and 64-QAM from words 1 and 6 of an image."""
    bpsk = field(words[1], 16, 8)
    return {qam_unit.QAM16: field(words[6], 0, 8) or bpsk, qam_unit.QAM64: field(words[6], 8, 8) or bpsk}


def check_qam_chan(cb, qam):
    """o_slot_chan_qam of every valid slot against the model's chan_par for counts 1 to 15."""
    bus, width = cb.bench.bus, Shapes(cb.lay).chan_w
    checked = 0
    for slot, (p, dmaxes) in qam.items():
        if slot not in cb.valid:
            continue
        for mod in (qam_unit.QAM16, qam_unit.QAM64):
            for k in range(1, CHAN_PARS):
                word = bus.get("o_slot_chan_qam", (slot * QAM_MODS + mod - 1) * CHAN_PARS + k, width)
                want = chan_par(p, dmaxes[mod], k)
                seen = (word >> irb_unit.RECIP_W, word & ((1 << irb_unit.RECIP_W) - 1))
                assert seen == want, (
                    f"slot {slot} {qam_unit.MOD_NAME[mod]} p {p} dmax_b {dmaxes[mod]} count {k}: "
                    f"(dmax_k, recip_k) {seen}, expected {want}")
                checked += 1
    return checked


def qam_param_cases(lay):
    """(name, q, p, BPSK dmax, 16-QAM word-6 value, 64-QAM word-6 value), accepted and refused."""
    cases = []
    for q in lay.fields:
        top = qam_unit.VAL_BITS[q]
        least = (1 << top) // 32
        cases += [
            ("both_bpsk", q, 8, 40, 0, 0),
            ("p1_dmax_1_and_145", q, 1, 1, 1, 145),
            ("p1_dmax_145_and_1", q, 1, 145, 145, 1),
            ("p1_16qam_only", q, 1, 7, 145, 0),
            ("p8_at_bound", q, 8, 145, 8, 8),
            ("p8_64qam_only", q, 8, 8, 0, 145),
            ("p8_former_bound_minus_one", q, 8, 31, 31, 31),
            ("p9_at_bound", q, 9, 16, 16, 16),
            ("p9_16qam_at_bound", q, 9, 145, 16, 0),
            ("ptop_at_bound", q, top, least, least, 145),
            ("ptop_at_bound_64qam", q, top, 145, 145, least),
            ("ptop_bpsk_for_both", q, top, least + 1, 0, 0),
            ("refused_16qam_146", q, 8, 40, 146, 40),
            ("refused_64qam_146", q, 8, 40, 40, 146),
            ("refused_16qam_255", q, 1, 40, 255, 0),
            ("refused_64qam_255", q, 1, 40, 0, 255),
            ("refused_p8_bpsk_below_bound", q, 8, 7, 8, 8),
            ("refused_p8_16qam_below_bound", q, 8, 40, 7, 40),
            ("refused_p8_64qam_below_bound", q, 8, 40, 0, 7),
            ("refused_p9_bpsk_below_bound", q, 9, 15, 16, 0),
            ("refused_p9_16qam_below_bound", q, 9, 16, 15, 16),
            ("refused_p9_64qam_below_bound", q, 9, 145, 0, 15),
            ("refused_ptop_16qam_below_bound", q, top, 145, least - 1, 0),
            ("refused_ptop_64qam_below_bound", q, top, least, least, least - 1),
            ("p5_64qam_1", q, 5, 40, 40, 1),
            ("refused_p6_64qam_1", q, 6, 40, 40, 1),
            ("refused_p6_16qam_1", q, 6, 145, 1, 145),
        ]
    return cases


@cocotb.test()
async def qam_params_extremes(dut):
    """Loads at the PARAMS ends of every modulation's dmax, with the QAM constants read back per count."""
    cb = await code_bench(dut, 80)
    lay = cb.lay
    irb_unit.check_width(dut.o_slot_chan_qam, SLOTS * QAM_MODS * CHAN_PARS * Shapes(lay).chan_w)
    qam = {}
    results = []
    for n, (name, q, p, dmax, dmax16, dmax64) in enumerate(qam_param_cases(lay)):
        base = load_table(CODES / f"{'c256_106' if q == 256 else 'c64_142'}_{lay.build}.json")
        draft = dataclasses.replace(Draft.of(base), p=p, dmax=dmax, dmax_qam16=dmax16, dmax_qam64=dmax64)
        words = draft.words()
        refused = name.startswith("refused")
        header, _, _ = validate(words, 4 * len(words), cb.limits)
        assert header == (PARAMS if refused else 0), f"{name}: the reference rules give {header}"
        slot = n % SLOTS
        cb.bench.dut._log.info("case %s: p %d, dmax %d, word 6 %#06x", name, p, dmax, words[6])
        qam.pop(slot, None)
        result = await cb.load(slot, words)
        results.append((name, result["error"], result["detail"]))
        if not refused:
            qam[slot] = (p, qam_dmaxes(words))
        if cb.valid:
            await cb.read_back(20)
        else:
            await cb.bench.cycles(20)
            cb.check_slot_registers()
        checked = check_qam_chan(cb, qam)
        assert checked == len(qam) * 2 * (CHAN_PARS - 1)
    refused = [r for r in results if r[0].startswith("refused")]
    assert refused and all((error, detail) == (ERR_TABLE, PARAMS) for _, error, detail in refused), refused
    cb.bench.finish()


@pytest.mark.parametrize("build", irb_unit.BUILDS)
def test_irb_code(build):
    irb_unit.run("irb_code", build, "test_code")
