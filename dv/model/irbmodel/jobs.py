"""Decode jobs as a whole: what the record, the output and the HARQ process of one job should hold."""

from dataclasses import dataclass

from .decoder import decode
from .harq import pack_process, process_bytes
from .params import MBITS, MOD_BPSK, NM, T_ROW, dims, l_row, mod_supported
from .planner import plan, slot_span
from .ratematch import derate, pack_bits, sym_samples

# Record error codes and details of the sample stage's checks
FIELD = 0x06
LENGTH = 0x07
STREAM_LENGTH = 0x09
FIELD_S = 1
FIELD_PN = 2
FIELD_E = 3
FIELD_MAX_ITER = 4
FIELD_COMBINE = 5
FIELD_STREAM_BULK = 6
FIELD_MOD = 8
FIELD_MOD_STATE = 9
LENGTH_SAMPLES = 1
STREAM_SHORT = 1
STREAM_LONG = 2


@dataclass
class JobResult:
    decisions: list
    iterations: int
    converged: bool
    syndrome_weight: int
    rows: int
    hard: list
    sums: list
    counts: list


def decode_job(table, samples, S, Pn, rv, E, max_iter, stored=None, row_limit=None, mod=MOD_BPSK):
    """Decodes one job alone, from its samples and the stored process it combines with.

    row_limit cuts the job after that many kept row write-backs, as a deadline does, and 0 gives a job cut
    before its first iteration, whose decisions are the channel hard decisions. stored is the unpacked
    process (unpack_process with the same mod).
    """
    sums, counts, shortened = derate(table, samples, S, Pn, rv, E, stored=stored, mod=mod)
    positions = []

    def trace(iteration, position, run, **_):
        if run == table.m:
            positions.append(position)

    result = decode(table, sym_samples(sums, counts, shortened), max_iter, trace=trace, row_limit=row_limit,
                    mod=mod)
    if result.converged:
        rows = (result.iterations - 1) * table.m + positions[0] + 1
    elif row_limit is not None:
        rows = min(row_limit, max_iter * table.m)
    else:
        rows = result.iterations * table.m
    return JobResult(result.decisions, result.iterations, result.converged, result.syndrome_weight, rows,
                     result.hard_decisions, sums, counts)


def info_bytes(table, decisions, S):
    """Packed information symbols that are not shortened, m bits each, least significant bit first."""
    m = MBITS[table.q]
    bits = []
    for symbol in decisions[:table.k - S]:
        bits.extend((symbol >> i) & 1 for i in range(m))
    return pack_bits(bits)


def harq_image(table, sums, counts, mod=MOD_BPSK):
    """Memory image of a HARQ process after a job's write-back."""
    return process_bytes(table.q, pack_process(table.q, sums, counts, mod))


def samples_per_symbol(table, mod):
    return dims(table.q, mod)


def sample_count(table, E, mod=MOD_BPSK):
    """E D, the samples of a decode job and its SRC_LEN from memory."""
    return E * dims(table.q, mod)


def stream_beats(table, E, mod=MOD_BPSK):
    return -(-sample_count(table, E, mod) // 8)


def decode_check(table, S, Pn, E, max_iter, mod=MOD_BPSK, harq_en=False, combine=False, src_stream=False,
                 urgent=False, src_len=None, states=None, proc=0):
    """(ERROR, DETAIL) of a decode job's FIELD and LENGTH checks at its dispatch, (0, 0) when it passes.

    The lowest DETAIL broken is reported, FIELD before LENGTH. states is the ModulationStates of the HARQ
    processes, src_len the descriptor's SRC_LEN of a job from memory.
    """
    fields = []
    if S >= table.k:
        fields.append(FIELD_S)
    if Pn >= table.m:
        fields.append(FIELD_PN)
    if E == 0:
        fields.append(FIELD_E)
    if max_iter == 0:
        fields.append(FIELD_MAX_ITER)
    if combine and not harq_en:
        fields.append(FIELD_COMBINE)
    if src_stream and not urgent:
        fields.append(FIELD_STREAM_BULK)
    if not mod_supported(table.q, mod):
        fields.append(FIELD_MOD)
    if combine and states is not None and states.conflicts(proc, mod):
        fields.append(FIELD_MOD_STATE)
    if fields:
        return FIELD, min(fields)
    if not src_stream and src_len is not None and src_len != sample_count(table, E, mod):
        return LENGTH, LENGTH_SAMPLES
    return 0, 0


def stream_length_error(table, E, last_at, mod=MOD_BPSK):
    """(ERROR, DETAIL) of a stream packet whose TLAST is on beat index last_at, None when the expected last
    beat came without TLAST."""
    want = stream_beats(table, E, mod)
    if last_at is not None and last_at < want - 1:
        return STREAM_LENGTH, STREAM_SHORT
    if last_at != want - 1:
        return STREAM_LENGTH, STREAM_LONG
    return 0, 0


def stream_packet(samples):
    """Input stream packet of a job: eight samples a beat, the last beat padded with zeros."""
    data = bytes(s & 0xFF for s in samples)
    return data + bytes(-len(data) % 8)


def row_latency(table):
    return l_row(table.q, table.dc_max)


def iteration_cost(table, pipes):
    """Cycles per iteration, the largest over the pipeline offsets a job can start with."""
    return max(max(plan(table, pipes, offset, 3, row_latency(table), T_ROW[table.q]).cost)
               for offset in range(pipes))


def launch_span(table, pipes):
    """The first-iteration bound a new job launches on, W_1 - I_1 of the empty-pipeline plan."""
    return slot_span([row.cols for row in table.rows], pipes, row_latency(table), T_ROW[table.q])


def last_writebacks(table, pipes, iterations, offset=0):
    """W_t of iterations 1 up, in cycles from the job's first row issue."""
    return plan(table, pipes, offset, iterations, row_latency(table), T_ROW[table.q]).last_wb


def latency_bound(iterations, cost, first_cost, row_lat, queued=0, start=64, output=64):
    """Last input beat offered to last output beat: T = Q + 64 + C_1 + (I - 1) C + L_row + 64."""
    if iterations == 0:
        return queued + start + output
    return queued + start + first_cost + (iterations - 1) * cost + row_lat + output


def start_latency(table):
    return NM[table.q] + 16


# An urgent go flushes 3 cycles later, and a bulk job relaunches at most 7 cycles after an urgent stop (5
# after the stop cycle, which follows STOP_TS by two after a convergence). A launch row issues 1 + START_LAT
# after its launch.
FLUSH_AFTER_GO = 3
RESUME_AFTER_STOP = 7


def preemption_delay(table, urgent_work):
    """What one preemption adds at most to every later row of the bulk job.

    urgent_work is the time from the flush to the bulk job's resume launch. The kept row issued less
    than L_row before the flush, and from empty pipelines no later row of the job issues later, relative
    to the kept row, than it did in the plan it was dropped from.
    """
    return urgent_work + 1 + start_latency(table) + row_latency(table) - 1


def urgent_work_bound(table, urgent_span, start=64):
    """Flush to resume launch for an urgent job seen at the ports, from its STOP_TS - START_TS.

    The go comes at most start cycles before START_TS. An urgent job that issued no row may not cover the
    bulk job's new plan, so that case is given M + start.
    """
    if urgent_span == 0:
        return table.m + start
    return urgent_span + start - FLUSH_AFTER_GO + RESUME_AFTER_STOP


def bulk_latency_bound(table, iterations, urgent_spans, cost, first_cost, start=64, output=64):
    """Last sample read to last output beat of a bulk job, with the STOP_TS - START_TS of every urgent
    job that decoded during its life."""
    own = latency_bound(iterations, cost, first_cost, row_latency(table), start=start, output=output)
    return own + sum(preemption_delay(table, urgent_work_bound(table, span, start)) for span in urgent_spans)


def progress_gap(table, resume_after_stop, flush_after_go):
    """The smallest time from one urgent stop to the next urgent go that lets the resumed bulk job keep a
    row: its first row issues 1 + START_LAT after the resume launch and must write back at or before the
    next flush. With a shorter gap every row it issues is dropped."""
    return resume_after_stop + 1 + start_latency(table) + row_latency(table) - flush_after_go


# Deadlines of waiting jobs
DEADLINE_PASSED = 0x0B
DEADLINE_PASSED_WAITING = 1
DEADLINE_PASSED_LOADED = 2


def later(a, b):
    """a is later than b on the 32-bit timestamp counter."""
    return 0 < (a - b) % 2**32 < 2**31


def waiting_end(deadline, fetched):
    """The cycle in which a fetched decode job that still waits for its dispatch ends with DEADLINE_PASSED.

    It is checked from its fetch on, and ends in the first cycle whose timestamp is not earlier than its
    deadline, so at the deadline itself, or at once when the deadline had passed before the fetch. None for
    a job without a deadline.
    """
    if not deadline:
        return None
    return deadline if later(deadline, fetched) else fetched


def waiting_record(deadline, fetched, detail=DEADLINE_PASSED_WAITING):
    """(error, detail, START_TS, STOP_TS, END_TS) of a job that ends while it waits for its dispatch (DETAIL 1),
    or after its dispatch while the decoder has not taken it (DETAIL 2)."""
    end = waiting_end(deadline, fetched)
    return DEADLINE_PASSED, detail, end, end, end


def cut_in_time(stop, deadline):
    """The Latency rule for a job that the deadline cuts: STOP_TS is not later than the deadline."""
    return not deadline or not later(stop, deadline)


@dataclass
class ExpectedDecode:
    """What a decode job's record, output and HARQ write-back should hold.

    error and detail are nonzero for a job that fails its checks, and then nothing else applies.
    """
    error: int
    detail: int
    iterations: int = 0
    converged: bool = False
    syndrome_weight: int = 0
    rows: int = 0
    output: bytes = b""
    harq: bytes = None
    result: JobResult = None


def expected_decode(table, samples, S, Pn, rv, E, max_iter, mod=MOD_BPSK, stored=None, row_limit=None,
                    harq_en=False, combine=False, src_stream=False, urgent=False, src_len=None, states=None,
                    proc=0):
    """The model's expectation of one decode job that runs alone.

    stored is the unpacked process a combining job starts from. row_limit cuts the job after that many
    kept rows (0 before its first iteration, which outputs the channel hard decisions). With states, a job
    that writes back updates its process's modulation state.
    """
    error, detail = decode_check(table, S, Pn, E, max_iter, mod, harq_en, combine, src_stream, urgent, src_len,
                                 states, proc)
    if error:
        return ExpectedDecode(error, detail)
    result = decode_job(table, samples, S, Pn, rv, E, max_iter, stored=stored if combine else None,
                        row_limit=row_limit, mod=mod)
    harq = harq_image(table, result.sums, result.counts, mod) if harq_en else None
    if harq_en and states is not None:
        states.write_back(proc, mod)
    return ExpectedDecode(0, 0, result.iterations, result.converged, result.syndrome_weight, result.rows,
                          info_bytes(table, result.decisions, S), harq, result)
