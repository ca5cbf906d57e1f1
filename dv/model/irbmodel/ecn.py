"""Elementary check node: four bubbles walking an L of the candidate matrix."""

from .lists import Msg
from .params import CN_FLOOR_OFFSET, NM, VMAX

# Bubble start and advance, in priority order
BUBBLE_START = ((0, 0), (1, 0), (2, 0), (2, 1))
BUBBLE_STEP = ((0, 1), (0, 1), (1, 0), (1, 0))


def ecn(a, b, q, a_vis=None, b_vis=None, start=0):
    nm = NM[q]
    vmax = VMAX[q]
    assert len(a) > 0 and len(b) > 0
    if a_vis is None:
        a_vis = [start] * len(a)
    if b_vis is None:
        b_vis = [start] * len(b)

    a_val0 = a.entries[0][1]
    b_val0 = b.entries[0][1]
    bound = max(a_val0 + b.bound_value(), a.bound_value() + b_val0) - vmax

    bubbles = [list(pos) for pos in BUBBLE_START]
    seen = set()
    out = []
    out_steps = []
    for t in range(nm + 2):
        step = start + t

        # Pop the best visible candidate
        best = -1
        best_sum = 0
        for n, (i, j) in enumerate(bubbles):
            if i < len(a) and j < len(b) and a_vis[i] <= step and b_vis[j] <= step:
                total = a.entries[i][1] + b.entries[j][1]
                if best < 0 or total > best_sum:
                    best = n
                    best_sum = total
        if best < 0:
            continue
        i, j = bubbles[best]
        bubbles[best] = [i + BUBBLE_STEP[best][0], j + BUBBLE_STEP[best][1]]

        # Exact duplicate removal and the output cap
        sym = a.entries[i][0] ^ b.entries[j][0]
        if sym in seen or len(out) == nm:
            continue
        seen.add(sym)
        out.append((sym, max(best_sum - vmax, bound)))
        out_steps.append(step)

    # Unlisted symbols go a fixed step below the last listed value, never below the bound
    floor = max(min(val for _, val in out) - CN_FLOOR_OFFSET[q], bound)
    return Msg(out, floor, bound), out_steps
