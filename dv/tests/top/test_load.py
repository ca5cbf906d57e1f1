# Table loads through the load doorbell: committed images, corrupted images, doorbell misuse
import cocotb
import pytest

import irb_image
import irb_regs as regs
import top_bench
from top_bench import BUILD_CODES, Bench, ts_later

TESTS = ("committed_tables", "corrupted_images", "load_doorbell_errors", "other_bank_passes_pending_load_bulk",
         "other_bank_passes_pending_load_urgent", "harq_job_waits_behind_held_job_bulk",
         "harq_job_waits_behind_held_job_urgent", "load_behind_unfetched_urgent_doorbells")

# The code in each bank, and the code bank 0 is reloaded with
BANK_CODES = {"small": ("c64_142_small", "c64_142_small", "c64_w6_small"),
              "large": ("c64_142_large", "c64_142_large", "c256_106_large")}

KNOWN = {}

# Entries of a ring's dispatch window (JOBS of irb_host_pkg)
URGENT_WINDOW = 8


def slots_expected(loaded):
    valid = sum(1 << slot for slot in loaded)
    gf256 = sum(1 << slot for slot, name in loaded.items() if top_bench.code_table(name).q == 256)
    return valid | gf256 << 4


async def check_slots(bench, loaded):
    seen = await bench.read("SLOTS")
    want = slots_expected(loaded)
    if seen != want:
        bench.fail(f"SLOTS reads 0x{seen:02x}, expected 0x{want:02x}")


@cocotb.test()
async def committed_tables(dut):
    bench = Bench(dut, 101)
    await bench.start()
    await bench.check_identity()
    await bench.configure()
    await check_slots(bench, {})

    # Each code the build takes goes into one slot of each bank
    loaded = {}
    codes = BUILD_CODES[bench.build]
    for n, name in enumerate(codes):
        words = irb_image.read_hex(name)
        assert irb_image.accepted(words, bench.build), f"{name} breaks the image rules"
        pair = [(n % 2), 2 + (n % 2)]
        jobs = [bench.load_job(f"{name} into slot {slot}", slot, words) for slot in pair]
        await bench.run_jobs(jobs)
        for slot in pair:
            loaded[slot] = name
        await check_slots(bench, loaded)

    # Images of the other build that this build refuses
    refused = [name for names in BUILD_CODES.values() for name in names
               if name not in codes and not irb_image.accepted(irb_image.read_hex(name), bench.build)]
    for name in refused:
        jobs = [bench.load_job(f"{name}, refused", 3, irb_image.read_hex(name))]
        await bench.run_jobs(jobs)
        loaded.pop(3, None)
        await check_slots(bench, loaded)

    # A job on a refused slot, then a good load back into it
    if refused:
        table = top_bench.code_table(codes[0])
        job = bench.encode_job("encode on the refused slot", table, 3)
        job.expect_error = (regs.const("ERROR_SLOT_INVALID"), 3)
        await bench.run_jobs([job, bench.load_job(f"{codes[0]} back into slot 3", 3, irb_image.read_hex(codes[0]))])
        loaded[3] = codes[0]
        await check_slots(bench, loaded)

    # Every loaded slot encodes
    jobs = []
    for slot, name in sorted(loaded.items()):
        jobs.append(bench.encode_job(f"encode on slot {slot} with {name}", top_bench.code_table(name), slot))
    await bench.run_jobs(jobs)
    await check_slots(bench, loaded)
    bench.finish()


# Corruptions, each keeping the rest of the image intact

def _set_header(words, index, low, width, value):
    mask = ((1 << width) - 1) << low
    words[index] = (words[index] & ~mask) | ((value << low) & mask)


def _edge_positions(words):
    head = irb_image.header(words)
    at = irb_image.HEADER_WORDS + head["n"]
    rows = []
    for _ in range(head["m"]):
        dc = (words[at] >> 16) & 0xF
        rows.append((at, list(range(at + 1, at + 1 + dc))))
        at += 1 + dc
    return rows


def corrupt(name, words, build):
    """Returns (words, src_len) with one fault of the named kind."""
    lim = irb_image.LIMITS[build]
    words = list(words)
    src_len = 4 * len(words)
    head = irb_image.header(words)
    n = head["n"]
    rows = _edge_positions(words)
    info_edge = next(e for _, edges in rows for e in edges if (words[e] & 0xFFFF) < head["k"])
    if name == "magic":
        words[0] ^= 0x100
    elif name == "src_len_short":
        src_len -= 16
    elif name == "src_len_unaligned":
        src_len -= 4
    elif name == "gf256_field":
        _set_header(words, 1, 0, 1, 1)
    elif name == "n_above_max":
        _set_header(words, 2, 0, 16, lim.n_max + 1)
    elif name == "m_zero":
        _set_header(words, 3, 0, 16, 0)
    elif name == "k_off_by_one":
        _set_header(words, 2, 16, 16, head["k"] + 1)
    elif name == "dc_max_two":
        _set_header(words, 3, 16, 4, 2)
    elif name == "dv_max_zero":
        _set_header(words, 3, 20, 4, 0)
    elif name == "scale_33":
        _set_header(words, 4, 8, 6, 33)
    elif name == "column_out_of_range":
        _set_header(words, info_edge, 0, 16, n)
    elif name == "bank_out_of_range":
        _set_header(words, irb_image.HEADER_WORDS + 5, 0, 8, lim.banks)
    elif name == "address_out_of_range":
        _set_header(words, irb_image.HEADER_WORDS + 5, 8, 8, lim.depth)
    elif name == "shared_bank_address":
        words[irb_image.HEADER_WORDS + 1] = words[irb_image.HEADER_WORDS]
    elif name == "row_index_twice":
        _set_header(words, rows[1][0], 0, 16, words[rows[0][0]] & 0xFFFF)
    elif name == "wrong_inverse":
        words[info_edge] ^= 1 << 24
    elif name == "zero_coefficient":
        _set_header(words, info_edge, 16, 8, 0)
    elif name == "padding_word_extra":
        words += [0, 0, 0, 0]
        _set_header(words, 5, 0, 16, len(words))
        src_len = 4 * len(words)
    else:
        raise ValueError(f"no corruption named {name}")
    return words, src_len


@cocotb.test()
async def corrupted_images(dut):
    bench = Bench(dut, 102)
    await bench.start()
    await bench.configure()
    name = BUILD_CODES[bench.build][0]
    table = top_bench.code_table(name)
    pristine = irb_image.read_hex(name)
    jobs = []
    for case in top_bench.cases("top_jobs.json")["corrupt_images"]:
        if bench.build not in case.get("builds", top_bench.BUILDS):
            continue
        words, src_len = corrupt(case["name"], pristine, bench.build)
        code, errors = irb_image.expected_result(words, src_len, bench.build)
        intended = int(case["code"], 16)
        assert intended == code or (code is None and intended in errors), \
            f"{case['name']}: the image rules give {code} {errors}, not {intended:#x}"
        slot = 1 + 2 * (len(jobs) % 2)
        jobs.append(bench.load_job(f"{case['name']} into slot {slot}", slot, words, src_len=src_len))

        # The slot stays invalid after a failed load
        job = bench.encode_job(f"encode behind {case['name']}", table, slot)
        job.expect_error = (regs.const("ERROR_SLOT_INVALID"), slot)
        jobs.append(job)
    await bench.run_jobs(jobs, batch=4)
    count = await bench.read("JOB_ERR_COUNT")
    if count != len(jobs):
        bench.fail(f"JOB_ERR_COUNT {count}, expected {len(jobs)}")
    await check_slots(bench, {})
    bench.finish()


@cocotb.test()
async def load_doorbell_errors(dut):
    bench = Bench(dut, 103)
    await bench.start()
    await bench.configure()
    name = BUILD_CODES[bench.build][0]
    words = irb_image.read_hex(name)
    code = regs.const("ERROR_LOAD_DOORBELL")

    # A load through BULK_TAIL
    job = bench.load_job("load through BULK_TAIL", 0, words, expect_error=(code, regs.const("LOAD_DB_NOT_ANNOUNCED")))
    await bench.post([job])
    await bench.collect()

    # BULK_LOAD naming a slot whose entry is an encode job
    table = top_bench.code_table(name)
    job2 = bench.encode_job("encode through BULK_LOAD", table, 0)
    job2.expect_error = (code, regs.const("LOAD_DB_NOT_LOAD"))
    await bench.post_load(job2, slot=0)
    await bench.collect()

    # BULK_LOAD of slot 1 whose entry names slot 2
    job3 = bench.load_job("load entry for another slot", 2, words, expect_error=(code, regs.const("LOAD_DB_OTHER_SLOT")))
    await bench.post_load(job3, slot=1)
    await bench.collect()

    # Nothing was loaded, then a proper load works
    await check_slots(bench, {})
    await bench.run_jobs([bench.load_job(f"{name} into slot 2", 2, words)])
    await check_slots(bench, {2: name})
    for job in (job, job2, job3):
        bench.check_job(job)
    bench.finish()


async def bank_bench(dut, seed):
    """Both rings configured, bank 0 and bank 1 each holding a table, and the table that reloads bank 0."""
    bench = Bench(dut, seed)
    await bench.start()
    await bench.configure(urgent_log2=5)
    first, second, reload = BANK_CODES[bench.build]
    await bench.run_jobs([bench.load_job(f"{first} into slot 0", 0, irb_image.read_hex(first)),
                          bench.load_job(f"{second} into slot 2", 2, irb_image.read_hex(second))])
    assert not bench.failures, "code tables did not load:\n" + "\n".join(bench.failures)
    return bench, top_bench.code_table(first), top_bench.code_table(second), reload


def started_before(bench, earlier, later, what):
    if earlier.record is None or later.record is None:
        return
    bench.expect(earlier, ts_later(later.record.start, earlier.record.start),
                 f"START_TS {earlier.record.start} is not before the START_TS {later.record.start} of {later} ({what})")


def started_after_stop(bench, later, earlier, what):
    if earlier.record is None or later.record is None:
        return
    bench.expect(later, ts_later(later.record.start, earlier.record.stop),
                 f"START_TS {later.record.start} is not after the STOP_TS {earlier.record.stop} of {earlier} ({what})")


@cocotb.test()
async def other_bank_passes_pending_load_bulk(dut):
    bench, table0, table2, reload = await bank_bench(dut, 104)
    new0 = top_bench.code_table(reload)

    # The load waits for the decode ahead of it on bank 0, and holds the bank-0 decode behind it
    ahead = bench.decode_job("bulk decode on slot 0 ahead of the load", table0, 0, 0.5, 4)
    load = bench.load_job(f"reload slot 0 with {reload}", 0, irb_image.read_hex(reload))
    held = bench.decode_job("bulk decode on slot 0 behind the load", new0, 0, 4.0, 6)
    passing = bench.decode_job("bulk decode on slot 2 behind the load", table2, 2, 4.0, 6)
    await bench.post([ahead])
    await bench.post_load(load)
    await bench.post([held, passing])
    await bench.collect()
    jobs = [ahead, load, held, passing]
    await bench.check_all(jobs)
    started_after_stop(bench, load, ahead, "a load waits for the earlier jobs on its bank")
    started_after_stop(bench, held, load, "a later job on the bank waits for the load")
    started_before(bench, passing, held, "a job on the other bank passes the job held by the pending load")
    bench.finish()


@cocotb.test()
async def other_bank_passes_pending_load_urgent(dut):
    """The example of the interface specification, Sequence numbers and table loads, with one bulk decode."""
    bench, table0, table2, reload = await bank_bench(dut, 105)
    new0 = top_bench.code_table(reload)

    # A long bulk decode keeps the load of slot 0 pending while both urgent jobs are posted
    ahead = bench.decode_job("bulk decode on slot 0 ahead of the load", table0, 0, 0.5, 8)
    assert ahead.model.iterations == 8, "the bulk frame converges"
    load = bench.load_job(f"reload slot 0 with {reload}", 0, irb_image.read_hex(reload))
    held = bench.decode_job("urgent decode on slot 0 behind the load", new0, 0, 4.0, 6, queue="urgent")
    passing = bench.decode_job("urgent decode on slot 2 behind it", table2, 2, 4.0, 6, queue="urgent")
    await bench.post([ahead])
    await bench.post_load(load)
    await bench.post([held, passing])
    await bench.collect()
    jobs = [ahead, load, held, passing]
    await bench.check_all(jobs)
    started_after_stop(bench, load, ahead, "a load waits for the earlier jobs on its bank")
    started_after_stop(bench, held, load, "a later job on the bank waits for the load")
    if passing.record is not None and ahead.record is not None:
        bench.expect(passing, ts_later(ahead.record.stop, passing.record.start),
                     f"START_TS {passing.record.start} is not before the STOP_TS {ahead.record.stop} of the bulk "
                     "decode, so it did not run at once")
    bench.finish()


async def harq_job_waits_behind_held_job(dut, queue, seed):
    """A job that would pass a held job on the same HARQ process waits behind it, in one ring."""
    bench, table0, table2, _ = await bank_bench(dut, seed)
    first, *_ = BANK_CODES[bench.build]
    proc = 4
    await bench.set_harq_base(proc, bench.harq_process(table0))

    # Slot 0 is reloaded with the code it holds, so both banks decode the same code and the process combines
    ahead = bench.decode_job("bulk decode on slot 0 ahead of the load", table0, 0, 0.5, 8)
    assert ahead.model.iterations == 8, "the bulk frame converges"
    load = bench.load_job(f"reload slot 0 with {first}", 0, irb_image.read_hex(first))
    held = bench.decode_job(f"{queue} decode on slot 0 behind the load, writing process {proc}", table0, 0, 1.0, 6,
                            queue=queue, harq=(proc, False))
    free = bench.decode_job(f"{queue} decode on slot 2 without HARQ", table2, 2, 4.0, 6, queue=queue)
    passing = bench.decode_job(f"{queue} decode on slot 2 combining process {proc}", table2, 2, 1.0, 6, rv=2,
                               queue=queue, harq=(proc, True), info=held.info)
    await bench.post([ahead])
    await bench.post_load(load)
    await bench.post([held, free, passing])
    await bench.collect()
    jobs = [ahead, load, held, free, passing]
    await bench.check_all(jobs)
    started_after_stop(bench, held, load, "a later job on the bank waits for the load")
    started_before(bench, free, held, "a job on the other bank passes the job held by the pending load")
    started_after_stop(bench, passing, held, "a job on the held job's HARQ process waits behind it")
    bench.finish()


@cocotb.test()
async def harq_job_waits_behind_held_job_bulk(dut):
    await harq_job_waits_behind_held_job(dut, "bulk", 106)


@cocotb.test()
async def harq_job_waits_behind_held_job_urgent(dut):
    await harq_job_waits_behind_held_job(dut, "urgent", 107)


@cocotb.test()
async def load_behind_unfetched_urgent_doorbells(dut):
    """A load numbered above urgent doorbells of its bank that wait unfetched behind a full urgent window."""
    bench, table0, _, reload = await bank_bench(dut, 108)
    new0 = top_bench.code_table(reload)

    # Stream jobs whose packets are held fill the urgent window, so the last doorbells stay unfetched
    urgent = []
    for n in range(URGENT_WINDOW + 3):
        job = bench.decode_job(f"urgent stream decode {n} on slot 0", table0, 0, 4.0, 6, queue="urgent",
                               from_stream=True)
        job.send = False
        await bench.post([job])
        urgent.append(job)
    await bench.cycles(500)
    load = bench.load_job(f"reload slot 0 with {reload}", 0, irb_image.read_hex(reload))
    await bench.post_load(load)
    after = bench.decode_job("urgent stream decode on slot 0 behind the load", new0, 0, 4.0, 6, queue="urgent",
                             from_stream=True)
    after.send = False
    await bench.post([after])
    await bench.cycles(500)
    for job in urgent + [after]:
        await bench.send_packet(job)
    await bench.collect()
    jobs = urgent + [load, after]
    await bench.check_all(jobs)

    # The load must have been read while the last urgent doorbell was still unfetched
    load_read, urgent_read = bench.fetch_cycle(load), bench.fetch_cycle(urgent[-1])
    bench.expect(load, load_read is not None and urgent_read is not None and ts_later(urgent_read, load_read),
                 f"load descriptor read in cycle {load_read}, not before the last urgent descriptor in cycle "
                 f"{urgent_read}")
    started_after_stop(bench, load, urgent[-1], "a load waits for the earlier jobs on its bank in the other ring")
    started_after_stop(bench, after, load, "a later job on the bank waits for the load")
    bench.finish()


@pytest.mark.parametrize("build,test", top_bench.test_params(TESTS, KNOWN))
def test_load(build, test):
    top_bench.run_top(build, "test_load", test)
