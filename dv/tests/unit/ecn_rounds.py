# Where duplicate symbols meet in the bubble walk of an ECN and of a whole check node
from dataclasses import dataclass, field

NM = {64: 16, 256: 24}
VMAX = {64: 511, 256: 1023}

# Bubble start and advance, in priority order
STARTS = ((0, 0), (1, 0), (2, 0), (2, 1))
STEPS = ((0, 1), (0, 1), (1, 0), (1, 0))

ECN_LAG = 8
ECN_VIS = 4

# A symbol output this few steps before a pop is still in the flag lookup's pipeline and must be forwarded
FORWARD_WINDOW = 3


@dataclass
class Rounds:
    entries: list = field(default_factory=list)
    steps: list = field(default_factory=list)
    bound: int = 0
    same_round: int = 0
    forwarded: int = 0
    dropped: int = 0

    def add(self, other):
        self.same_round += other.same_round
        self.forwarded += other.forwarded
        self.dropped += other.dropped


def walk(a, b, q, a_vis, b_vis, start=0, a_bound=None, b_bound=None):
    """Replays the walk of one ECN over (symbol, value) lists and counts duplicate meetings.

    same_round counts steps at which two candidate bubbles carry one output symbol, forwarded counts pops
    dropped against a symbol output at most FORWARD_WINDOW steps earlier.
    """
    nm, vmax = NM[q], VMAX[q]
    bound = max(a[0][1] + (b_bound or 0), (a_bound or 0) + b[0][1]) - vmax
    bubbles = [list(pos) for pos in STARTS]
    output_step = {}
    rounds = Rounds(bound=bound)
    for t in range(nm + 2):
        step = start + t
        candidates = [(n, i, j) for n, (i, j) in enumerate(bubbles)
                      if i < len(a) and j < len(b) and a_vis[i] <= step and b_vis[j] <= step]
        if not candidates:
            continue
        symbols = [a[i][0] ^ b[j][0] for _, i, j in candidates]
        if len(set(symbols)) < len(symbols):
            rounds.same_round += 1

        # Largest sum, ties to the lower bubble
        n, i, j = max(candidates, key=lambda c: (a[c[1]][1] + b[c[2]][1], -c[0]))
        bubbles[n] = [i + STEPS[n][0], j + STEPS[n][1]]
        symbol = a[i][0] ^ b[j][0]
        if symbol in output_step:
            rounds.dropped += 1
            if step - output_step[symbol] <= FORWARD_WINDOW:
                rounds.forwarded += 1
            continue
        if len(rounds.entries) == nm:
            continue
        output_step[symbol] = step
        rounds.entries.append((symbol, max(a[i][1] + b[j][1] - vmax, bound)))
        rounds.steps.append(step)
    return rounds


class _Node:
    def __init__(self, entries, bound, vis, level):
        self.entries, self.bound, self.vis, self.level = entries, bound, vis, level


def check_node(lists, q):
    """Walks the forward, backward and merge ECNs of one row.

    lists are the check node's inputs as ((symbol, value) entries, floor). Returns the unscaled output
    entries O_0 to O_{dc-1} and the duplicate counts summed over the row's ECNs.
    """
    total = Rounds()

    def combine(x, y):
        level = 1 + max(x.level, y.level)
        rounds = walk(x.entries, y.entries, q, x.vis, y.vis, level * ECN_LAG, x.bound, y.bound)
        total.add(rounds)
        return _Node(rounds.entries, rounds.bound, [step + ECN_VIS for step in rounds.steps], level)

    dc = len(lists)
    inputs = [_Node(list(entries), floor, [0] * len(entries), -1) for entries, floor in lists]
    forward = {0: inputs[0]}
    for k in range(1, dc - 1):
        forward[k] = combine(forward[k - 1], inputs[k])
    backward = {dc - 1: inputs[dc - 1]}
    for k in range(dc - 2, 0, -1):
        backward[k] = combine(backward[k + 1], inputs[k])
    outputs = [backward[1]] + [combine(forward[k - 1], backward[k + 1]) for k in range(1, dc - 1)]
    outputs.append(forward[dc - 2])
    return [node.entries for node in outputs], total
