# Decode jobs from 16- and 64-QAM samples beside BPSK jobs, against the model
import cocotb
import pytest

import irb_image
import irb_regs as regs
import top_bench
from irbmodel.chan import chan_par
from irbmodel.codes import mod_dmax
from top_bench import BPSK, MOD_NAMES, MOD_RESERVED, QAM16, QAM64, dims, modulations, qam_bench, ts_diff

TESTS = ("modulation_pairs", "combining_chain", "cut_before_first_iteration", "new_errors", "modulation_state",
         "params_extremes", "screened_dmax")

KNOWN = {}

# Eb/N0 per modulation at which a frame of C64[142,71] or C256[106,53] needs one to three iterations
EBN0 = {BPSK: 4.0, QAM16: 7.0, QAM64: 11.0}

# Eb/N0 of one transmission in the noisy combining chains, too low for a frame to decode alone
CHAIN_EBN0 = {QAM16: 4.0, QAM64: 6.0}

FIELD = regs.const("ERROR_FIELD")
LENGTH = regs.const("ERROR_LENGTH")
STREAM_LENGTH = regs.const("ERROR_STREAM_LENGTH")

# A free slot on bank 1 for the tables of params_extremes and screened_dmax
PARAMS_SLOT = 3

# The dmax_b of the accuracy measurement (Decoding accuracy, QAM), another word-6 value that decodes some
# frames otherwise (the former 32 for 64-QAM, and 0 for BPSK's 70 for 16-QAM), and the Eb/N0 points of
# screened_dmax, one where most frames take three to five iterations and one near failure
SCREENED = {QAM64: ("c64_142", 16, 32, (8.0, 6.5)), QAM16: ("c256_106", 64, 0, (5.0, 4.0))}


def name_of(table, mod):
    return f"{table.name} {MOD_NAMES[mod]}"


def same_timestamps(bench, job):
    record = job.record
    bench.expect(job, record.start == record.stop == record.end,
                 f"timestamps {record.start} {record.stop} {record.end} of a job that failed before decoding")


def tables(slots):
    return [slots[shape] for shape in ("c64_142", "c256_106") if shape in slots]


def pair_points(slots, sources=(("memory", "bulk"), ("stream", "urgent"), ("memory", "urgent"))):
    return [("decode", table.q, mod, source, queue, sink) for table, _ in tables(slots)
            for mod in modulations(table.q) for source, queue in sources for sink in ("memory", "stream")]


@cocotb.test()
async def modulation_pairs(dut):
    """Every field and modulation the build takes, from memory on both rings and from the stream, to memory
    and to the stream. The bulk jobs go first in one doorbell and the urgent jobs preempt them, so both
    contexts hold QAM and BPSK jobs at once. The QAM bulk jobs shorten and puncture symbols."""
    bench, slots = await qam_bench(dut, 1101)
    bulk, urgent = [], []
    for table, slot in tables(slots):
        for mod in modulations(table.q):
            ebn0 = EBN0[mod]
            S, Pn = (7, 5) if mod != BPSK else (0, 0)
            for to_stream in (False, True):
                sink = "stream" if to_stream else "memory"
                bulk.append(bench.decode_job(f"{name_of(table, mod)} bulk from memory to {sink}, S {S} Pn {Pn}",
                                             table, slot, ebn0, 3, S=S, Pn=Pn, mod=mod, to_stream=to_stream))
                for source in ("stream", "memory"):
                    urgent.append(bench.decode_job(f"{name_of(table, mod)} urgent from {source} to {sink}", table,
                                                   slot, ebn0, 3, mod=mod, queue="urgent",
                                                   from_stream=source == "stream", to_stream=to_stream))

    # The stimulus decodes at more than one iteration for some jobs, and noise moves hard decisions in all
    jobs = bulk + urgent
    assert any(job.model.iterations > 1 for job in jobs if job.mod != BPSK), "every QAM frame decodes at once"
    for table, _ in tables(slots):
        for mod in modulations(table.q):
            assert any(job.model.hard != job.model.decisions for job in jobs if (job.table, job.mod) == (table, mod)), \
                f"no {name_of(table, mod)} frame has a channel error"
    for job in bulk:
        if job.mod == BPSK:
            continue
        counts = job.model.counts
        table = job.table
        assert all(counts[col] == 0 for col in range(table.n - 5, table.n)), f"{job} sends a punctured symbol"
        assert all(counts[col] == 0 for col in range(table.k - 7, table.k)), f"{job} sends a shortened symbol"

    # Urgent jobs in two doorbells, the second while the bulk jobs still decode
    await bench.post(bulk)
    await bench.wait_until(lambda: bench.monitor.r_log and any(rid == 2 for _, rid, _, _ in bench.monitor.r_log),
                           20_000, "the first bulk sample read")
    half = len(urgent) // 2
    for group in (urgent[:half], urgent[half:]):
        await bench.submit(group)
        await bench.cycles(1500)
    await bench.collect()
    await bench.check_all(jobs)
    bench.require_cover(pair_points(slots, (("memory", "bulk"),)) + pair_points(slots, (("stream", "urgent"),
                                                                                        ("memory", "urgent"))),
                        "field and modulation pairs")
    bench.finish()


async def chain(bench, table, slot, mod, proc, ebn0, label):
    """One HARQ process through four transmissions: five copies of the buffer at rv 0, five and a bit at rv 1
    and five at rv 2, which takes every symbol to count 15 and some past it, and one more copy at rv 3 from
    the urgent stream, which adds nothing. Each job runs alone, so that its process is checked after its own
    write-back."""
    base = bench.harq_process(table)
    await bench.set_harq_base(proc, base)
    ncb = table.k + table.m
    plan = [(0, 5 * ncb, "bulk"), (1, 5 * ncb + 7, "bulk"), (2, 5 * ncb, "bulk"), (3, ncb, "urgent")]
    jobs = []
    info = None
    for n, (rv, E, queue) in enumerate(plan):
        job = bench.decode_job(f"{label} transmission {n + 1}, rv {rv}, E {E}", table, slot, ebn0, 3, rv=rv, E=E,
                               mod=mod, harq=(proc, n > 0), info=info, queue=queue, from_stream=queue == "urgent")
        info = job.info
        jobs.append(job)
        if n == 0 and ebn0 is not None:
            assert not jobs[0].model.converged or jobs[0].model.iterations > 1, f"{label}: decodes alone"
        await bench.run_jobs([job])
    counts = [job.model.counts for job in jobs]
    assert min(counts[0]) == 5 and max(counts[1]) == 11 and min(counts[2]) == 15, f"{label}: counts {counts[:3]}"
    assert counts[3] == counts[2] and jobs[3].model.sums == jobs[2].model.sums, f"{label}: count 15 adds"
    return jobs


@cocotb.test()
async def combining_chain(dut):
    """Combining across redundancy versions and repetition up to count 15, noiseless and noisy, in 64-QAM
    and 16-QAM, with the stored processes matched to the model after every write-back."""
    bench, slots = await qam_bench(dut, 1102)
    chains = [(slots["c64_142"], QAM64), (slots["c64_142"], QAM16)]
    if "c256_106" in slots:
        chains = [(slots["c64_142"], QAM64), (slots["c256_106"], QAM16)]
    proc = 0
    for (table, slot), mod in chains:
        for ebn0 in (None, CHAIN_EBN0[mod]):
            label = f"{name_of(table, mod)} {'noiseless' if ebn0 is None else f'Eb/N0 {ebn0}'} chain"
            jobs = await chain(bench, table, slot, mod, proc, ebn0, label)
            proc += 1

            # A noiseless outer level summed 15 times passes a 10-bit sum
            top = max(abs(s) for sums in jobs[2].model.sums for s in sums)
            assert top > 511, f"{label}: largest sum {top}"
    for (table, _), mod in chains:
        bench.require_cover([("count 15", table.q, mod), ("combine", table.q, mod, "bulk"),
                             ("combine", table.q, mod, "urgent")], "combining")
    bench.finish()


@cocotb.test()
async def cut_before_first_iteration(dut):
    """Jobs whose deadline leaves no room for the first iteration after their samples are in output the
    channel hard decisions, for every field and modulation: urgent jobs whose last stream beat is held to
    just before the deadline, and bulk jobs from memory whose deadline falls just after their first row
    would issue."""
    bench, slots = await qam_bench(dut, 1103, busy=0.0)
    bench.set_traffic(0.0, latency=(12, 12))
    lines = []
    for table, slot in tables(slots):
        for mod in modulations(table.q):
            span = top_bench.job_model.launch_span(table, bench.pipes)

            # Urgent from the stream, the last beats held until 30 cycles before the deadline
            deadline = (bench.now + 1500) % 2**32
            job = bench.decode_job(f"{name_of(table, mod)} urgent, deadline at its last beat", table, slot,
                                   EBN0[mod] - 3.0, 5, mod=mod, queue="urgent", from_stream=True, deadline=deadline)
            cut, _ = top_bench.model_decode(table, job.samples, *job.params, 5, mod=mod, row_limit=0)
            assert cut.syndrome_weight > 0 and cut.decisions != job.model.decisions, f"{job}: no channel error"
            await bench.post([job])
            await bench.send_held(job)
            await bench.wait_until(lambda: not top_bench.ts_later((deadline - 30) % 2**32, bench.now), 5000,
                                   "30 cycles before the deadline")
            bench.release_packet()
            await bench.collect()
            await bench.check_all([job])
            lines.append(f"{job}: {job.record}")

            # Bulk from memory: a run without a deadline gives the first row's cycle after the doorbell
            # Both buffers start on a beat, because a QAM job's paced reads take longer for an unaligned one
            calibration = bench.decode_job(f"{name_of(table, mod)} bulk calibration", table, slot, EBN0[mod] + 3, 2,
                                           mod=mod, offsets=(0, 0))
            await bench.run_jobs([calibration])
            if calibration.record is None or calibration.record.error:
                continue
            first_row = ts_diff(calibration.record.start, calibration.posted)
            margin = 40
            assert margin < span, f"{table.name}: launch span {span}"
            job = bench.decode_job(f"{name_of(table, mod)} bulk, deadline just after its first row", table, slot,
                                   EBN0[mod] - 3.0, 5, mod=mod, deadline=(bench.now + first_row + margin) % 2**32,
                                   offsets=(0, 0))
            await bench.run_jobs([job])
            lines.append(f"{job}: {job.record}")
            for run in (calibration, job):
                addr = run.words[4]
                lines.append(f"  {run}: posted {run.posted}, deadline {run.deadline}, sample requests "
                             f"{bench.sample_request(run)} to {bench.monitor.last_read_cycle(addr, addr + run.words[5])}")
    bench.log.info("\n%s", "\n".join(lines))
    bench.require_cover([("cut before first iteration", table.q, mod, source) for table, _ in tables(slots)
                         for mod in modulations(table.q) for source in ("stream", "memory")],
                        "cuts before the first iteration")
    bench.finish()


@cocotb.test()
async def new_errors(dut):
    """FIELD 8 (MOD 3, and 64-QAM on a GF(256) table), LENGTH 1 against E D, STREAM_LENGTH against
    ceil(E D / 8), and their order among the other checks, from both rings, with good jobs between them.
    Encode and load jobs ignore the field."""
    bench, slots = await qam_bench(dut, 1104)
    table, slot = slots["c64_142"]
    jobs = []

    # FIELD 8 on each ring, ahead of a LENGTH fault, and FIELD 1 ahead of FIELD 8
    jobs.append(bench.decode_job("MOD 3, bulk", table, slot, 5.0, 3, mod=MOD_RESERVED))
    jobs.append(bench.decode_job("MOD 3 with a wrong SRC_LEN, urgent", table, slot, 5.0, 3, mod=MOD_RESERVED,
                                 queue="urgent", src_len=table.n * 3))
    jobs.append(bench.decode_job("MOD 3 from the stream", table, slot, 5.0, 3, mod=MOD_RESERVED, queue="urgent",
                                 from_stream=True))
    first = bench.decode_job("MOD 3 with S = K", table, slot, 5.0, 3, mod=MOD_RESERVED)
    first.words[1] = regs.prep("DESC_S", table.k)
    first.expect_error = (FIELD, regs.const("FIELD_S"))
    jobs.append(first)
    if "c256_106" in slots:
        wide, wide_slot = slots["c256_106"]
        jobs.append(bench.decode_job("64-QAM on GF(256), bulk", wide, wide_slot, 5.0, 3, mod=QAM64))
        jobs.append(bench.decode_job("64-QAM on GF(256), urgent", wide, wide_slot, 5.0, 3, mod=QAM64,
                                     queue="urgent"))
        jobs.append(bench.decode_job("MOD 3 on GF(256) from the stream", wide, wide_slot, 5.0, 3,
                                     mod=MOD_RESERVED, queue="urgent", from_stream=True))
        jobs.append(bench.decode_job("16-QAM on GF(256), good", wide, wide_slot, EBN0[QAM16], 3, mod=QAM16))

    # LENGTH 1: BPSK's length, one byte over and one under E D
    for mod in (QAM16, QAM64):
        E = table.k + table.m
        for label, length in (("BPSK's E m", E * 6), ("E D + 1", E * dims(64, mod) + 1),
                              ("E D - 1", E * dims(64, mod) - 1)):
            for queue in ("bulk", "urgent"):
                jobs.append(bench.decode_job(f"{MOD_NAMES[mod]} SRC_LEN {label}, {queue}", table, slot, 5.0, 3,
                                             mod=mod, src_len=length, queue=queue))
        jobs.append(bench.decode_job(f"{MOD_NAMES[mod]} good after them", table, slot, EBN0[mod], 3, mod=mod))
    # STREAM_LENGTH: 141 64-QAM symbols fill 35 beats and a quarter, so the packet has 36 beats
    E = table.k + table.m - 1
    stream = []
    for label, change, detail in (("one beat short", -1, regs.const("STREAM_SHORT")), ("exact", 0, None),
                                  ("one beat long", 1, regs.const("STREAM_LONG"))):
        job = bench.decode_job(f"64-QAM, E {E}, packet {label}", table, slot, EBN0[QAM64], 3, mod=QAM64, E=E,
                               queue="urgent", from_stream=True)
        assert len(job.packet) == 8 * 36
        if change < 0:
            job.packet = job.packet[:-8]
        elif change > 0:
            job.packet = job.packet + bytes(range(8))
        if detail is not None:
            job.expect_error = (STREAM_LENGTH, detail)
        stream.append(job)
    bpsk_length = bench.decode_job("16-QAM sent with BPSK's packet length", table, slot, 5.0, 3, mod=QAM16,
                                   queue="urgent", from_stream=True)
    assert len(bpsk_length.packet) == 8 * 54
    bpsk_length.packet = bpsk_length.packet + bytes(8 * 53)
    bpsk_length.expect_error = (STREAM_LENGTH, regs.const("STREAM_LONG"))
    stream.append(bpsk_length)
    stream.append(bench.decode_job("16-QAM after them", table, slot, EBN0[QAM16], 3, mod=QAM16, queue="urgent",
                                   from_stream=True))
    jobs += stream

    # Encode and load jobs with MOD 3 in word 2
    encode = bench.encode_job("encode with MOD 3", table, slot, S=3, Pn=2, rv=1)
    encode.words[2] |= top_bench.mod_field(MOD_RESERVED)
    load = bench.load_job(f"reload {table.name} with MOD 3 in word 2", slot, irb_image.read_hex(table.name))
    load.words[2] |= top_bench.mod_field(MOD_RESERVED)
    jobs += [encode, load, bench.decode_job("BPSK after the reload", table, slot, EBN0[BPSK], 3)]

    for job in jobs:
        if job.expect_error[0] in (FIELD, LENGTH, STREAM_LENGTH):
            job.checks.append(same_timestamps)

    errors_before = await bench.read("JOB_ERR_COUNT")
    await bench.run_jobs(jobs, batch=6)
    await bench.expect_register("DROP_COUNT", 0)
    errors = sum(1 for job in jobs if job.expect_error != (0, 0))
    await bench.expect_register("JOB_ERR_COUNT", errors_before + errors)
    points = [("error", FIELD, 8, 64, MOD_RESERVED), ("error", FIELD, 1, 64, MOD_RESERVED),
              ("error", LENGTH, 1, 64, QAM16), ("error", LENGTH, 1, 64, QAM64),
              ("error", STREAM_LENGTH, 1, 64, QAM64), ("error", STREAM_LENGTH, 2, 64, QAM64),
              ("error", STREAM_LENGTH, 2, 64, QAM16)]
    if "c256_106" in slots:
        points += [("error", FIELD, 8, 256, QAM64), ("error", FIELD, 8, 256, MOD_RESERVED)]
    bench.require_cover(points, "new errors")
    bench.finish()


@cocotb.test()
async def modulation_state(dut):
    """The per-process modulation state: a 16-QAM retransmission accepted after reset and a BPSK one after a
    HARQ_BASE write, both against a 16-QAM record, and combines against a known other modulation refused
    with FIELD 9 on both rings, leaving the process as it was. The process sits at HARQ_BASE's reset value, so
    that the reset case writes no HARQ_BASE."""
    bench, slots = await qam_bench(dut, 1105)
    table, slot = slots["c64_142"]
    proc = 6
    base = bench.harq_process_at(table, 0)
    lines = []

    async def run(job):
        await bench.run_jobs([job])
        lines.append(f"{job}: {job.record}")
        return job

    # A first 16-QAM transmission sets the state, and combines of BPSK and 64-QAM are refused
    first = await run(bench.decode_job("16-QAM first transmission", table, slot, 0.0, 3, mod=QAM16,
                                       harq=(proc, False)))
    for mod, queue in ((BPSK, "bulk"), (QAM64, "urgent")):
        job = bench.decode_job(f"{MOD_NAMES[mod]} combine on the 16-QAM state, {queue}", table, slot, 3.0, 3,
                               mod=mod, harq=(proc, True), queue=queue, from_stream=queue == "urgent",
                               info=first.info)
        assert job.expect_error == (FIELD, top_bench.FIELD_MOD_STATE)
        await run(job)

    # After reset the state is unknown and a 16-QAM retransmission combines
    await bench.reset()
    await bench.configure(urgent_log2=5)
    slots = await top_bench.load_qam_codes(bench)
    table, slot = slots["c64_142"]
    after_reset = await run(bench.decode_job("16-QAM retransmission after reset", table, slot, 0.0, 3, rv=2,
                                             mod=QAM16, harq=(proc, True), info=first.info))
    await run(bench.decode_job("BPSK combine on the 16-QAM state, urgent", table, slot, 3.0, 3,
                               harq=(proc, True), queue="urgent", info=first.info))

    # A HARQ_BASE write of the same address makes it unknown again, and a BPSK job combines with the
    # 16-QAM record, reading it as BPSK sums
    await bench.set_harq_base(proc, base)
    bpsk = await run(bench.decode_job("BPSK combine after a HARQ_BASE write", table, slot, 3.0, 3, rv=1,
                                      harq=(proc, True), queue="urgent", from_stream=True, info=first.info))
    await run(bench.decode_job("16-QAM combine on the BPSK state", table, slot, 3.0, 3, mod=QAM16,
                               harq=(proc, True), info=first.info))
    await run(bench.decode_job("BPSK combine on the BPSK state", table, slot, 3.0, 3, rv=3, harq=(proc, True),
                               info=first.info))
    bench.log.info("\n%s", "\n".join(lines))
    bench.require_cover([("combine", 64, QAM16, "bulk"), ("combine", 64, BPSK, "urgent"),
                         ("error", FIELD, 9, 64, BPSK), ("error", FIELD, 9, 64, QAM64),
                         ("error", FIELD, 9, 64, QAM16)], "modulation state")
    for job in (after_reset, bpsk):
        bench.expect(job, job.record is not None and job.record.error == 0, "refused")
    bench.finish()


def params_variants(table):
    """Images of one code at the PARAMS extremes, with the modulations each one decodes.

    A dmax must exceed (2^p - 1) / 32 and be at most 145, so p = 8 takes 8 to 145, p = 9 takes 16 to 145
    and p = 10 takes 32 to 145.
    """
    words = irb_image.read_hex(table.name)
    mods = modulations(table.q)
    qam = tuple(mod for mod in mods if mod != BPSK)
    p = irb_image.header(words)["p"]
    low = (2**p - 1) // 32 + 1
    top_p = irb_image.VAL_BITS[table.q]
    top_low = (2**top_p - 1) // 32 + 1
    accepted = [
        (f"p {p}, 16-QAM dmax {low}, 64-QAM dmax 145", dict(dmax_qam16=low, dmax_qam64=145), qam),
        (f"p {p}, 16-QAM dmax 145, 64-QAM dmax {low}", dict(dmax_qam16=145, dmax_qam64=low), qam),
        (f"p {p}, dmax {low}, word 6 zero", dict(dmax=low, dmax_qam16=0, dmax_qam64=0), mods),
        (f"p {p}, dmax 145, word 6 zero", dict(dmax=145, dmax_qam16=0, dmax_qam64=0), mods),
        (f"p {top_p}, dmax {top_low}, 16-QAM dmax 145, 64-QAM dmax {top_low}",
         dict(p=top_p, dmax=top_low, dmax_qam16=145, dmax_qam64=top_low), mods),
        ("p 1, every dmax 1", dict(p=1, dmax=1, dmax_qam16=1, dmax_qam64=1), mods),
    ]
    refused = [
        (f"p {p}, 16-QAM dmax {low - 1}", dict(dmax_qam16=low - 1)),
        (f"p {p}, BPSK dmax {low - 1}, word 6 zero", dict(dmax=low - 1, dmax_qam16=0, dmax_qam64=0)),
        (f"p {p}, 64-QAM dmax 146", dict(dmax_qam64=146)),
        (f"p {top_p}, BPSK dmax {top_low}, word 6 zero, 64-QAM dmax {top_low - 1}",
         dict(p=top_p, dmax=top_low, dmax_qam16=0, dmax_qam64=top_low - 1)),
    ]
    return ([(label, irb_image.set_params(words, **change), mods) for label, change, mods in accepted],
            [(label, irb_image.set_params(words, **change)) for label, change in refused])


@cocotb.test()
async def params_extremes(dut):
    """Tables at the PARAMS extremes of every modulation, each loaded and decoding a frame of every
    modulation it changes, and word 6 values that PARAMS refuses, after which the slot is invalid."""
    bench, slots = await qam_bench(dut, 1106)
    lines = []
    for table, _ in tables(slots):
        accepted, refused = params_variants(table)
        for label, words, mods in accepted:
            assert irb_image.accepted(words, bench.build), f"{label}: the bench's own rules refuse it"
            variant = top_bench.table_of_image(table, words)
            jobs = [bench.load_job(f"{table.name} {label}", PARAMS_SLOT, words)]
            for mod in mods:
                jobs.append(bench.decode_job(f"{name_of(table, mod)}, {label}", variant, PARAMS_SLOT, EBN0[mod], 2,
                                             mod=mod, queue="urgent" if mod == QAM16 else "bulk",
                                             to_stream=mod == QAM64))
            await bench.run_jobs(jobs)
            lines += [f"{job}: {job.record}" for job in jobs]
        for label, words in refused:
            code, _ = irb_image.expected_result(words, 4 * len(words), bench.build)
            assert code == regs.const("TABLE_PARAMS"), f"{label}: the bench's own rules give {code}"
            load = bench.load_job(f"{table.name} {label}", PARAMS_SLOT, words)
            after = bench.decode_job(f"{name_of(table, QAM16)} on the refused table", table, PARAMS_SLOT, 5.0, 2,
                                     mod=QAM16)
            after.expect_error = (regs.const("ERROR_SLOT_INVALID"), PARAMS_SLOT)
            await bench.run_jobs([load, after])
            lines += [f"{job}: {job.record}" for job in (load, after)]
    bench.log.info("\n%s", "\n".join(lines))
    bench.finish()


@cocotb.test()
async def screened_dmax(dut):
    """64-QAM on C64[142,71] and, on the large build, 16-QAM on C256[106,53] with the QAM dmax_b of the
    accuracy measurement: bulk jobs from memory and urgent jobs from the stream and from memory, to memory
    and to the stream, at 10 iterations. The 64-QAM reciprocals need more than 17 bits."""
    bench, slots = await qam_bench(dut, 1107)
    lines = []
    for mod, (shape, dmax_b, former, points) in SCREENED.items():
        if shape not in slots:
            continue
        table, _ = slots[shape]
        field_name = "dmax_qam64" if mod == QAM64 else "dmax_qam16"
        words = irb_image.set_params(irb_image.read_hex(table.name), **{field_name: dmax_b})
        assert irb_image.accepted(words, bench.build), f"{table.name}: the bench's own rules refuse dmax {dmax_b}"
        variant = top_bench.table_of_image(table, words)
        assert mod_dmax(variant, mod) == dmax_b and mod_dmax(variant, BPSK) == table.dmax
        if mod == QAM64:
            assert chan_par(variant.p, dmax_b, 1)[1] >= 1 << 17, f"dmax {dmax_b} keeps recip_1 within 17 bits"
        jobs = [bench.load_job(f"{table.name} with {MOD_NAMES[mod]} dmax {dmax_b}", PARAMS_SLOT, words)]
        for ebn0 in points:
            for queue, from_stream, to_stream in (("bulk", False, False), ("bulk", False, True),
                                                  ("urgent", True, False), ("urgent", False, True)):
                source = "stream" if from_stream else "memory"
                sink = "stream" if to_stream else "memory"
                jobs.append(bench.decode_job(f"{name_of(table, mod)} dmax {dmax_b} at {ebn0} dB, {queue} from "
                                             f"{source} to {sink}", variant, PARAMS_SLOT, ebn0, 10, mod=mod,
                                             queue=queue, from_stream=from_stream, to_stream=to_stream))
        decodes = jobs[1:]

        # The stimulus needs iterations, and the former dmax_b would decode some frames otherwise
        assert any(job.model.iterations > 2 for job in decodes), f"{table.name}: every frame decodes at once"
        before = top_bench.table_of_image(table, irb_image.set_params(words, **{field_name: former}))
        differ = []
        for job in decodes:
            other, _ = top_bench.model_decode(before, job.samples, *job.params, 10, mod=mod)
            if (other.decisions, other.iterations) != (job.model.decisions, job.model.iterations):
                differ.append(job)
        assert differ, f"{table.name}: word-6 value {former} gives the same result for every frame"
        await bench.run_jobs(jobs)
        lines += [f"{job}: {job.record}" for job in jobs]
        lines.append(f"{len(differ)} of {len(decodes)} decodes differ at word-6 value {former}")
    bench.log.info("\n%s", "\n".join(lines))
    bench.finish()


@pytest.mark.parametrize("build,test", top_bench.test_params(TESTS, KNOWN))
def test_qam(build, test):
    top_bench.run_top(build, "test_qam", test)
