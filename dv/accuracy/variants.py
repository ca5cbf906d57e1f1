"""Decoder variants of the accuracy harness, as kernel options per code table."""

import dataclasses

from irbmodel.params import CHAN_FLOOR_OFFSET, CN_FLOOR_OFFSET, NM, VMAX

from kernel import Options, product_options

# Values in 1/2^16 of a possibility unit and a top value far from any saturation
FRAC_BITS = 16
WIDE_VMAX = 1 << 50


def _float_full(table):
    return Options(nm=table.q, vmax=WIDE_VMAX, p=table.p, dmax=table.dmax, chan_float=True,
                   frac_bits=FRAC_BITS, mu_enable=False, offset=table.offset << FRAC_BITS,
                   scale=32, ecn_exact=True, floor_mode="exact")


def _change(options, **fields):
    return dataclasses.replace(options, **fields)


def full_last(table):
    """The former out-of-list rule: a full check-node output takes its smallest value as its floor,
    a short one the bound, and a channel list the value of its floor pattern."""
    return _change(product_options(table), floor_mode="full_last", floor_delta=0, chan_floor_delta=0)


def steps(table):
    """The product arithmetic built up one switch at a time, in (name, options) order."""
    out = [("float_full", _float_full(table))]
    out.append(("list_caps", _change(out[-1][1], nm=NM[table.q])))
    out.append(("mu_rule", _change(out[-1][1], mu_enable=True)))
    out.append(("bubble_cn", _change(out[-1][1], ecn_exact=False)))
    out.append(("out_of_list", _change(out[-1][1], floor_mode="full_last")))
    out.append(("integer_chan", _change(out[-1][1], chan_float=False, frac_bits=0, offset=table.offset)))
    out.append(("widths", _change(out[-1][1], vmax=VMAX[table.q])))
    out.append(("scaling", _change(out[-1][1], scale=table.scale)))
    assert out[-1][1] == full_last(table)
    out.append(("floor_offsets", _change(out[-1][1], floor_mode="last_minus", floor_delta=CN_FLOOR_OFFSET[table.q],
                                         chan_floor_delta=CHAN_FLOOR_OFFSET[table.q])))
    assert out[-1][1] == product_options(table)
    return out


def candidates(table):
    """Changes to the free parameters, each on top of the former out-of-list rule unless named after
    floor_offsets, which is the product arithmetic."""
    base = full_last(table)
    vmax = VMAX[table.q]
    delta = CN_FLOOR_OFFSET[table.q]
    product = product_options(table)
    out = [
        ("full_last", base),
        ("cn_floor_minus", _change(base, floor_mode="last_minus", floor_delta=delta)),
        ("cn_full_floor_minus", _change(base, floor_mode="full_minus", floor_delta=delta)),
        ("chan_floor_minus", _change(base, chan_floor_delta=CHAN_FLOOR_OFFSET[table.q])),
        ("cn_floor_exact", _change(base, floor_mode="exact")),
        ("post_floor_dropped", _change(base, post_floor_mode="dropped")),
        ("bubbles_3x3", _change(base, bubble_rows=3, bubble_cols=3)),
        ("steps_plus_8", _change(base, extra_steps=8)),
        ("vmax_x2", _change(base, vmax=2 * vmax + 1)),
        ("floor_offsets_scale_30", _change(product, scale=30)),
        ("floor_offsets_post_floor_minus_16", _change(product, post_floor_mode="sum_minus", post_floor_delta=16)),
        ("floor_offsets_post_floor_kept_64", _change(product, post_floor_mode="kept_minus", post_floor_delta=64)),
    ]
    return out


def float_caps(table):
    """Floating-point layered EMS with the lists capped at n_m and an exact max-sum check node."""
    return _change(_float_full(table), nm=NM[table.q])


# Keys of a swept variant, as kernel option fields
SWEEP_KEYS = {"cn": "floor_delta", "chan": "chan_floor_delta", "scale": "scale", "mu": "mu_enable"}


def swept(name, table):
    """A variant written as base:key=value,... with base model or float_caps.

    Offsets are given in the integer units of the product arithmetic, also for float_caps, and cn
    selects the rule of a fixed step below the last listed value. For example
    model:cn=12,chan=24,scale=30 or float_caps:cn=8,chan=16.
    """
    base, _, settings = name.partition(":")
    options = {"model": product_options, "float_caps": float_caps}[base](table)
    unit = 1 << options.frac_bits
    fields = {}
    for setting in settings.split(","):
        key, value = setting.split("=")
        value = int(value)
        if key in ("cn", "chan"):
            value *= unit
        if key == "cn":
            fields["floor_mode"] = "last_minus"
        fields[SWEEP_KEYS[key]] = value
    return _change(options, **fields)


def all_variants(table):
    named = {"model": product_options(table), "float_caps": float_caps(table)}
    named.update(steps(table))
    named.update(candidates(table))
    return named


def variant(name, table):
    return swept(name, table) if ":" in name else all_variants(table)[name]
