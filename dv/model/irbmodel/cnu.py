"""Check node: forward, backward and merge ECNs with streaming, then s/32 scaling."""

from .ecn import ecn
from .lists import Msg
from .params import ECN_LAG, ECN_VIS, SCALE_FRAC, VMAX


class Node:
    def __init__(self, msg, vis, level):
        self.msg = msg
        self.vis = vis
        self.level = level


def combine(x, y, q):
    level = 1 + max(x.level, y.level)
    out, steps = ecn(x.msg, y.msg, q, x.vis, y.vis, level * ECN_LAG)
    return Node(out, [step + ECN_VIS for step in steps], level)


def scale_value(value, vmax, scale):
    scaled = vmax - (((vmax - value) * scale) >> SCALE_FRAC)
    assert scaled >= 0, "scale above one drives values below zero"
    return scaled


def scale_msg(msg, q, scale):
    vmax = VMAX[q]
    entries = [(sym, scale_value(val, vmax, scale)) for sym, val in msg.entries]
    return Msg(entries, scale_value(msg.floor, vmax, scale))


def cnu_unscaled(lists, q):
    """ECN outputs O_0 to O_{dc-1} before scaling, as Nodes."""
    dc = len(lists)
    assert dc >= 3
    inputs = [Node(msg, [0] * len(msg), -1) for msg in lists]

    # Forward and backward chains
    forward = {0: inputs[0]}
    for k in range(1, dc - 1):
        forward[k] = combine(forward[k - 1], inputs[k], q)
    backward = {dc - 1: inputs[dc - 1]}
    for k in range(dc - 2, 0, -1):
        backward[k] = combine(backward[k + 1], inputs[k], q)

    # Merges
    outputs = [backward[1]]
    for k in range(1, dc - 1):
        outputs.append(combine(forward[k - 1], backward[k + 1], q))
    outputs.append(forward[dc - 2])
    return outputs


def cnu(lists, q, scale):
    return [scale_msg(node.msg, q, scale) for node in cnu_unscaled(lists, q)]
