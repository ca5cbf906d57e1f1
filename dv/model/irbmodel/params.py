"""Per-field constants of the decoder."""

NM = {64: 16, 256: 24}
VMAX = {64: 511, 256: 1023}
VAL_BITS = {64: 9, 256: 10}
MBITS = {64: 6, 256: 8}
T_ROW = {64: 18, 256: 26}

# Out-of-list values sit this far below the last listed value
CN_FLOOR_OFFSET = {64: 8, 256: 16}
CHAN_FLOOR_OFFSET = {64: 16, 256: 32}

ECN_LAG = 8
ECN_VIS = 4
CHAN_AMP = 32

# Channel sample widths
SAMPLE_MIN = -128
SAMPLE_MAX = 127
SUM_MIN = -512
SUM_MAX = 511
SUM_BITS = 10
COUNT_MAX = 15

# Modulations of the descriptor's MOD field
MOD_BPSK = 0
MOD_QAM16 = 1
MOD_QAM64 = 2
MODS = (MOD_BPSK, MOD_QAM16, MOD_QAM64)
MOD_BITS = {MOD_BPSK: 1, MOD_QAM16: 2, MOD_QAM64: 3}
MOD_AMP = {MOD_BPSK: CHAN_AMP, MOD_QAM16: 24, MOD_QAM64: 12}
QSUM_BITS = 12
QSUM_MIN = -2048
QSUM_MAX = 2047

RECIP_FRAC = 24
RECIP_BITS = 19
SCALE_FRAC = 5


def l_row(q, dc_max):
    return 3 * NM[q] + 48 + 8 * (dc_max - 3)


def mod_supported(q, mod):
    return mod in MODS and MBITS[q] % MOD_BITS[mod] == 0


def dims(q, mod):
    """Samples per symbol, D."""
    assert mod_supported(q, mod), f"modulation {mod} on GF({q})"
    return MBITS[q] // MOD_BITS[mod]
