"""Variable node: extrinsic and mu rule ahead of the check node, posterior merge after it."""

from .gf import mul_table
from .lists import Msg, empty, mean, normalize, value_order
from .params import NM, VMAX


def vnu_front(post, old, h, q, offset):
    vmax = VMAX[q]
    if old is None:
        old = empty()

    # Extrinsic over the posterior's symbols
    old_values = dict(old.entries)
    ext_floor = post.floor - old.floor
    raw = [(sym, max(val - old_values.get(sym, old.floor), ext_floor)) for sym, val in post.entries]
    ext = normalize(raw, ext_floor, vmax)
    ext = Msg(value_order(ext.entries), ext.floor)

    # mu rule, then permute by h
    mu = mean(ext, q) - offset
    kept = [(sym, val) for sym, val in ext.entries if val >= mu]
    row = mul_table(q)[h]
    trunc = Msg([(row[sym], val) for sym, val in kept], ext.floor)
    return trunc, ext


def vnu_back(ext, cnu_out, hinv, q):
    nm = NM[q]
    vmax = VMAX[q]

    # New message, unpermuted
    row = mul_table(q)[hinv]
    new_msg = Msg([(row[sym], val) for sym, val in cnu_out.entries], cnu_out.floor)

    # Union of both lists
    ext_values = dict(ext.entries)
    msg_values = dict(new_msg.entries)
    union = []
    for sym in ext_values.keys() | msg_values.keys():
        value = ext_values.get(sym, ext.floor) + msg_values.get(sym, new_msg.floor)
        union.append((sym, value))
    kept = value_order(union)[:nm]
    post = normalize(kept, ext.floor + new_msg.floor, vmax, top=kept[0][1])

    dec = 0 if post.floor == vmax else post.entries[0][0]
    return post, new_msg, dec
