# Corner cases of the requirements at the top level, each against the model
from collections import Counter

import cocotb
import pytest
from cocotbext.axi import AxiResp

import irb_image
import irb_regs as regs
import top_bench
from corner_bench import (CornerBench, ecn_rounds, sample_job, strong_samples, trace_job, unsatisfiable_rows,
                          variant)
from irbmodel.params import NM, VMAX
from top_bench import ts_later

TESTS = ("reload_both_banks_queued", "one_entry_lists_saturated", "punctured_all_equal", "duplicates_in_decode",
         "fifth_load_refused")
URGENT_TESTS = ("urgent_behind_long_bulk_queue", "urgent_with_heavier_rows")
# Tables for bank 0 and bank 1, and the table each bank is reloaded with
RELOADS = {
    "small": (("c64_142_small", "c64_w6_small"), ("c64_w6_small", "c64_142_small")),
    "large": (("c64_142_large", "c256_106_large"), ("c256_106_large", "c64_142_large")),
}
EBN0 = {64: 3.5, 256: 3.0}

# Cycles without a record before an urgent test gives up, well past the longest decode here
URGENT_WAIT = 20_000


def table_of(name):
    return top_bench.code_table(name)


async def load_tables(bench, slots):
    jobs = [bench.load_job(f"load {name} into slot {slot}", slot, irb_image.read_hex(name))
            for slot, name in slots.items()]
    await bench.run_jobs(jobs)
    assert not bench.failures, "code tables did not load:\n" + "\n".join(bench.failures)


def decode(bench, label, name, slot, max_iter=6):
    table = table_of(name)
    return bench.decode_job(f"{label}, slot {slot} with {name}", table, slot, EBN0[table.q], max_iter)


def started_after(bench, later, earlier, what):
    bench.expect(later, ts_later(later.record.start, earlier.record.stop),
                 f"START_TS {later.record.start} is not after the STOP_TS {earlier.record.stop} of {earlier} ({what})")


@cocotb.test()
async def reload_both_banks_queued(dut):
    bench = CornerBench(dut, 801)
    await bench.start()
    await bench.configure()
    (old0, new0), (old2, new2) = RELOADS[bench.build]
    await load_tables(bench, {0: old0, 2: old2})

    # Every job takes the table that its sequence number gives, whatever the fetch timing
    first = [decode(bench, "d1", old0, 0), decode(bench, "d2", old2, 2), decode(bench, "d3", old0, 0)]
    load0 = bench.load_job(f"reload slot 0 with {new0}", 0, irb_image.read_hex(new0))
    second = [decode(bench, "d4", old2, 2), decode(bench, "d5", new0, 0)]
    load2 = bench.load_job(f"reload slot 2 with {new2}", 2, irb_image.read_hex(new2))
    third = [decode(bench, "d6", new2, 2), decode(bench, "d7", new0, 0)]
    jobs = first + [load0] + second + [load2] + third

    # The two tables of each bank must not give the same result
    for old, new in ((old0, new0), (old2, new2)):
        assert table_of(old).k != table_of(new).k or table_of(old).q != table_of(new).q, f"{old} and {new} look alike"

    # One doorbell per group, so the loads are posted while jobs of both banks are queued
    await bench.run_jobs(jobs, batch=len(jobs))
    if all(job.record is not None for job in jobs):
        d1, d2, d3, d4, d5, d6, d7 = first + second + third
        started_after(bench, load0, d3, "a load waits for the earlier jobs on its bank")
        started_after(bench, d5, load0, "a later job on the bank waits for the load")
        started_after(bench, d7, load0, "a later job on the bank waits for the load")
        started_after(bench, load2, d4, "a load waits for the earlier jobs on its bank")
        started_after(bench, d6, load2, "a later job on the bank waits for the load")
        passed = ts_later(load0.record.stop, d4.record.start)
        bench.log.info("d4 on bank 1 %s the pending load of bank 0", "passed" if passed else "did not pass")
    bench.finish()


# Parameters that saturate the lists, per field: the field's largest p with the least dmax of the former PARAMS
# rule (2^p - 1 < 8 dmax), sample magnitude, slot, frames, iterations and the least number of one-entry lists
# the frames must give in the model
SATURATING = {64: (9, 64, 120, 1, 2, 8, 200), 256: (10, 128, 120, 2, 2, 6, 40)}


@cocotb.test()
async def one_entry_lists_saturated(dut):
    bench = CornerBench(dut, 806)
    await bench.start()
    await bench.configure()

    # With s = 32 the check messages add up over the iterations until a posterior's other entries clip to zero
    # against its maximum. The extrinsic is then the maximum over a flat floor, whose mean is above the floor,
    # so c = 0 keeps one entry. A changed coefficient in one row keeps the decode from converging first.
    fields = (64, 256) if bench.build == "large" else (64,)
    cases = []
    for q in fields:
        p, dmax, magnitude, slot, frames, max_iter, least = SATURATING[q]
        base = table_of(next(name for name in top_bench.BUILD_CODES[bench.build]
                             if name.startswith("c64_142" if q == 64 else "c256_106")))
        table, words = variant(base, f"{base.name}_saturating", rows=unsatisfiable_rows(base), offset=0, scale=32,
                               p=p, dmax=dmax)
        await bench.run_jobs([bench.load_job(f"load the saturating GF({q}) variant into slot {slot}", slot, words)])
        jobs = []
        for n in range(frames):
            bench.np_rng = top_bench.np.random.default_rng(860 + n + q)
            samples = strong_samples(base, bench.np_rng, magnitude)
            jobs.append(sample_job(bench, f"strong GF({q}) frame {n}", table, slot, samples, max_iter))
        cases.append((q, least, jobs))

    for q, least, jobs in cases:
        stats = Counter()

        def visit(iteration, position, row, lanes, run):
            for trunc, ext, *_ in lanes:
                stats["lists"] += 1
                if len(trunc) == 1 and len(ext) > 1:
                    stats["one"] += 1
                    stats[f"one in iteration {iteration}"] += 1

        for job in jobs:
            trace_job(bench, job, visit)
        bench.log.info("model, GF(%d): %s", q, dict(stats))
        assert stats["one"] >= least, f"GF({q}): {stats['one']} one-entry lists of {stats['lists']}, expected {least}"
        assert sum(1 for key in stats if key.startswith("one in")) >= 2, f"GF({q}): one-entry lists in one iteration only"
        assert not any(job.model.converged for job in jobs), f"GF({q}): a frame converges"
    await bench.run_jobs([job for *_, jobs in cases for job in jobs], batch=4)
    bench.finish()


def flat(msg, q):
    return len(msg) == NM[q] and msg.floor == VMAX[q] and all(value == VMAX[q] for value in msg.values())


@cocotb.test()
async def punctured_all_equal(dut):
    bench = CornerBench(dut, 803)
    await bench.start()
    await bench.configure()
    slots = await top_bench.load_codes(bench)
    jobs = []
    for shape, (table, slot) in slots.items():
        if shape == "c64_378":
            continue
        m = table.m

        # Heavy parity puncturing, and a short transmission that leaves some symbols unsent
        for n, (Pn, rv, short) in enumerate(((m // 4, 0, 0), (m - 1, 1, 0), (m // 8, 2, m // 6))):
            bench.np_rng = top_bench.np.random.default_rng(820 + n)
            E = table.k + m - Pn - short
            jobs.append(bench.decode_job(f"{table.name} Pn {Pn} rv {rv} E {E}", table, slot, 5.0, 8, Pn=Pn, rv=rv,
                                         E=E))

    stats = Counter()

    def visit(iteration, position, row, lanes, run, q=None):
        flats = sum(flat(ext, q) for _, ext, *_ in lanes)
        stats["flat extrinsics"] += flats
        stats["rows with two flat inputs"] += flats >= 2
        stats["flat posteriors"] += sum(post.floor == VMAX[q] for *_, post, _, _ in lanes)

    for job in jobs:
        result, symbols = trace_job(bench, job, lambda q=job.table.q, **kw: visit(q=q, **kw))
        stats["punctured symbols"] += sum(1 for _, count, shortened in symbols if count == 0 and not shortened)
    bench.log.info("model: %s", dict(stats))
    assert stats["punctured symbols"] > 0 and stats["flat extrinsics"] > 0, "no all-equal list reaches a row"
    assert stats["rows with two flat inputs"] > 0, "no row meets two all-equal lists"
    assert any(job.model.converged for job in jobs), "no punctured frame converges"
    await bench.run_jobs(jobs, batch=4)
    bench.finish()


@cocotb.test()
async def duplicates_in_decode(dut):
    bench = CornerBench(dut, 804)
    await bench.start()
    await bench.configure()
    slots = await top_bench.load_codes(bench)
    jobs = []
    for shape, (table, slot) in slots.items():
        if shape == "c64_378":
            continue
        for n, Pn in enumerate((0, table.m // 3)):
            bench.np_rng = top_bench.np.random.default_rng(830 + n)
            jobs.append(bench.decode_job(f"{table.name} Pn {Pn}", table, slot, 2.5, 4, Pn=Pn))

    # A replay of every check node's bubble walk, which must give the model's own outputs
    meetings = ecn_rounds.Rounds()
    mismatches = []

    def visit(iteration, position, row, lanes, run, q=None):
        outputs, rounds = ecn_rounds.check_node([(trunc.entries, trunc.floor) for trunc, *_ in lanes], q)
        meetings.add(rounds)
        if [[sym for sym, _ in out] for out in outputs] != [lane[2].symbols() for lane in lanes]:
            mismatches.append((iteration, position))

    for job in jobs:
        trace_job(bench, job, lambda q=job.table.q, **kw: visit(q=q, **kw))
    bench.log.info("model: %d steps with two candidates on one symbol, %d duplicates dropped, %d inside the "
                   "forwarding window", meetings.same_round, meetings.dropped, meetings.forwarded)
    assert not mismatches, f"the bubble walk replay disagrees with the model at {mismatches[:4]}"
    assert meetings.same_round > 0 and meetings.forwarded > 0, "no duplicates met in one bubble round"
    await bench.run_jobs(jobs, batch=4)
    bench.finish()


@cocotb.test()
async def fifth_load_refused(dut):
    bench = CornerBench(dut, 805)
    await bench.start()
    name = top_bench.BUILD_CODES[bench.build][0]
    words = irb_image.read_hex(name)
    loads_mask = regs.const("STATUS_LOADS_MASK")

    async def refused_fifth(slot):
        tail, seq = await bench.read("BULK_TAIL"), await bench.read("SEQ")
        extra = bench.load_job("fifth load", slot, words)
        bench.mem.write(top_bench.BULK_BASE + 64 * tail, irb_image.image_bytes(extra.words))
        resp = await bench.axil.write(regs.reg("BULK_LOAD"), slot.to_bytes(4, "little"))
        if resp.resp != AxiResp.SLVERR:
            bench.fail(f"fifth BULK_LOAD answered {resp.resp.name}, expected SLVERR")
        err = await bench.read("ERR")
        if err != regs.const("ERR_LOAD_REFUSED_MASK"):
            bench.fail(f"ERR reads {err:#x} after the refused load, expected LOAD_REFUSED only")
        for reg, before in (("BULK_TAIL", tail), ("SEQ", seq)):
            seen = await bench.read(reg)
            if seen != before:
                bench.fail(f"{reg} moved from {before} to {seen} on a refused load")
        status = await bench.read("STATUS")
        if (status & loads_mask) >> regs.const("STATUS_LOADS_SHIFT") != 4:
            bench.fail(f"STATUS.LOADS reads {(status & loads_mask) >> regs.const('STATUS_LOADS_SHIFT')}, expected 4")
        await bench.write("ERR", err)
        if await bench.read("ERR"):
            bench.fail("ERR.LOAD_REFUSED does not clear")

    # Four loads posted while fetching is off stay pending
    await bench.configure(enable=False)
    loads = [bench.load_job(f"pending load {n}", n, words) for n in range(4)]
    for job in loads:
        await bench.post_load(job)
    await refused_fifth(1)
    await bench.write("CTRL", 1)
    await bench.collect()
    extra = bench.load_job("fifth load, written again", 1, words)
    await bench.run_jobs([extra])

    # Four loads held behind a long decode on their bank
    table = top_bench.code_table(name)
    bench.np_rng = top_bench.np.random.default_rng(850)
    long_job = bench.decode_job("long decode on slot 0", table, 0, 0.5, 8)
    assert not long_job.model.converged, "the long decode converges"
    await bench.post([long_job])
    held = [bench.load_job(f"held load {n}", 1, words) for n in range(4)]
    for job in held:
        await bench.post_load(job)
    await refused_fifth(1)
    await bench.collect()
    for job in loads + held + [long_job]:
        bench.check_job(job)
    await bench.run_jobs([decode(bench, "decode on the reloaded slot", name, 1)])
    bench.finish()


@cocotb.test()
async def urgent_behind_long_bulk_queue(dut):
    """The example of the interface specification, Sequence numbers and table loads."""
    bench = CornerBench(dut, 806)
    await bench.start()
    await bench.configure(enable=False)
    await bench.configure_urgent()
    seen = await bench.read("URG_SIZE")
    assert seen == 4, f"URG_SIZE reads {seen} after a write of 4"
    await bench.write("CTRL", 1)
    # Both banks start with the same code, so the slot-2 job preempts a bulk job of its own L_row
    (old0, new0), _ = RELOADS[bench.build]
    await load_tables(bench, {0: old0, 2: old0})

    # Thirty bulk decodes on slot 0, a load of slot 0, then urgent decodes on slots 0 and 2
    table = table_of(old0)
    bulk = [bench.decode_job(f"bulk {n}", table, 0, 5.0, 3) for n in range(30)]
    await bench.post(bulk)
    load0 = bench.load_job(f"reload slot 0 with {new0}", 0, irb_image.read_hex(new0))
    await bench.post_load(load0)
    # The urgent ring dispatches in order, so the slot-2 job goes ahead of the one that waits for the load
    urgent2 = bench.make_urgent(decode(bench, "urgent", old0, 2))
    urgent0 = bench.make_urgent(decode(bench, "urgent", new0, 0))
    await bench.post_urgent([urgent2, urgent0])
    await bench.collect(limit=URGENT_WAIT)

    jobs = bulk + [load0, urgent2, urgent0]
    for job in jobs:
        bench.check_job(job)
    if all(job.record is not None for job in jobs):
        started_after(bench, load0, bulk[-1], "the load waits for the bulk jobs on its bank")
        started_after(bench, urgent0, load0, "the urgent job on slot 0 waits for the load")
        bench.expect(urgent2, ts_later(bulk[-1].record.start, urgent2.record.start),
                     f"the urgent job on slot 2 started at {urgent2.record.start}, after the last bulk job "
                     f"started at {bulk[-1].record.start}")
    bench.finish()


# A bulk code and a code of heavier rows (larger L_row) of the same field
HEAVIER = {"small": ("c64_142_small", "c64_w6_small"), "large": ("c64_142_large", "c64_w8_large")}


@cocotb.test()
async def urgent_with_heavier_rows(dut):
    """Urgent jobs whose L_row differs from that of the bulk job they preempt, in both directions."""
    bench = CornerBench(dut, 807)
    await bench.start()
    await bench.configure(enable=False)
    await bench.configure_urgent()
    seen = await bench.read("URG_SIZE")
    assert seen == 4, f"URG_SIZE reads {seen} after a write of 4"
    await bench.write("CTRL", 1)
    light, heavy = HEAVIER[bench.build]
    await load_tables(bench, {0: light, 2: heavy})

    for n, (bulk_code, bulk_slot, urgent_code, urgent_slot) in enumerate(((light, 0, heavy, 2), (heavy, 2, light, 0))):
        bulk_table, urgent_table = table_of(bulk_code), table_of(urgent_code)
        bench.np_rng = top_bench.np.random.default_rng(870 + n)
        bulk = bench.decode_job(f"bulk {bulk_code}", bulk_table, bulk_slot, 1.0, 6)
        urgent = bench.make_urgent(bench.decode_job(f"urgent {urgent_code}", urgent_table, urgent_slot, 3.0, 6))
        assert bulk.model.iterations >= 3, f"{bulk} stops before the urgent job can meet it"

        # The urgent job arrives while the bulk job is in its first iterations
        await bench.post([bulk])
        await bench.cycles(600)
        await bench.post_urgent([urgent])
        await bench.collect(limit=URGENT_WAIT)
        for job in (bulk, urgent):
            bench.check_job(job)
        if bulk.record is not None and urgent.record is not None:
            bench.expect(urgent, ts_later(bulk.record.stop, urgent.record.start),
                         f"START_TS {urgent.record.start} is not before the bulk job's STOP_TS {bulk.record.stop}")
    bench.finish()


@pytest.mark.parametrize("build,test", top_bench.test_params(TESTS + URGENT_TESTS, {}))
def test_corners(build, test):
    top_bench.run_top(build, "test_corners", test)
