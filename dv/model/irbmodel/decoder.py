"""Layered mu-EMS decoding in the table's row order, with the run-counter stop rule."""

from dataclasses import dataclass, field

from .chan import chan_list
from .codes import mod_dmax
from .cnu import cnu
from .gf import mul_table
from .params import MOD_BPSK
from .vnu import vnu_back, vnu_front


@dataclass
class DecodeResult:
    decisions: list
    iterations: int
    converged: bool
    syndrome_weight: int
    hard_decisions: list = field(default_factory=list)


def syndrome_ok(row, decisions, q):
    table = mul_table(q)
    total = 0
    for col, h in zip(row.cols, row.h):
        total ^= table[h][decisions[col]]
    return total == 0


def syndrome_weight(table, decisions):
    return sum(0 if syndrome_ok(row, decisions, table.q) else 1 for row in table.rows)


def sample_fields(sample):
    if hasattr(sample, "sums"):
        return sample.sums, sample.count, sample.shortened
    sums, count, shortened = sample
    return sums, count, shortened


def decode(table, sym_samples, max_iter, first_touch_chan=True, trace=None, row_limit=None, mod=MOD_BPSK):
    """Decode one job.

    row_limit stops the job after that many row write-backs in total, as a
    deadline cut of a suspended job does. trace, when given, is called at every
    row write-back with the iteration (from 1), the row's position in the
    order, the row, the lane lists and the run counter. mod picks the demapping
    of the channel lists, whose sums then number D per symbol.
    """
    q = table.q

    # Channel lists and hard decisions
    dmax = mod_dmax(table, mod)
    chan = []
    for j in range(table.n):
        sums, count, shortened = sample_fields(sym_samples[j])
        chan.append(chan_list(sums, count, shortened, q, table.p, dmax, mod))
    hard = [hd for _, hd in chan]
    decisions = list(hard)

    # Posteriors and old messages
    if first_touch_chan:
        posterior = [None] * table.n
    else:
        posterior = [msg for msg, _ in chan]
    old = [[None] * len(row.cols) for row in table.rows]

    run = 0
    converged = False
    stopped = False
    iterations = 0
    written = 0
    for iteration in range(1, max_iter + 1):
        for position, row in enumerate(table.rows):
            if row_limit is not None and written == row_limit:
                stopped = True
                break
            iterations = iteration
            written += 1

            # VNU front
            truncs = []
            exts = []
            for lane, (col, h) in enumerate(zip(row.cols, row.h)):
                post = posterior[col] if posterior[col] is not None else chan[col][0]
                trunc, ext = vnu_front(post, old[position][lane], h, q, table.offset)
                truncs.append(trunc)
                exts.append(ext)

            outs = cnu(truncs, q, table.scale)

            # VNU back and write-back
            changed = False
            lanes = []
            for lane, (col, hinv) in enumerate(zip(row.cols, row.hinv)):
                post, new_msg, dec = vnu_back(exts[lane], outs[lane], hinv, q)
                posterior[col] = post
                old[position][lane] = new_msg
                changed |= dec != decisions[col]
                decisions[col] = dec
                lanes.append((truncs[lane], exts[lane], outs[lane], post, new_msg, dec))

            # Stop rule
            if changed or not syndrome_ok(row, decisions, q):
                run = 0
            else:
                run += 1
            if trace is not None:
                trace(iteration=iteration, position=position, row=row, lanes=lanes, run=run)
            if run == table.m:
                converged = True
                break
        if converged or stopped:
            break

    weight = syndrome_weight(table, decisions)
    assert not converged or weight == 0
    return DecodeResult(decisions, iterations, converged, weight, hard)
