# =============================================================================
# learn_table.py : representative tables learned from known bits
# =============================================================================

import numpy as np

REP_W   = 9
REP_MIN = -(2 ** (REP_W - 1))
REP_MAX = 2 ** (REP_W - 1) - 1
PHASES  = 2
ADC_MID = 64


def pattern_indices(bits, memory, delay, n_symbols):
    """Pattern of every symbol k < n_symbols at memory L and delay d.

    The pattern is t(k+d), t(k+d-1), ..., t(k+d-L) with t(k+d) as the most
    significant bit. Symbols whose pattern runs outside the known bits get -1."""
    if not 0 <= delay <= memory:
        raise ValueError("delay must lie in 0..L")
    bits = np.asarray(bits, dtype=np.int64)
    pattern = np.full(n_symbols, -1, dtype=np.int64)
    first = memory - delay
    last = min(n_symbols, len(bits) - delay)
    if last <= first:
        return pattern
    value = np.zeros(last - first, dtype=np.int64)
    for position in range(memory + 1):
        offset = delay - position
        value = (value << 1) | bits[first + offset:last + offset]
    pattern[first:last] = value
    return pattern


def default_table(memory, level, key_bit=0):
    """Reset table: +level or -level by bit key_bit of the pattern, counted
    from the newest bit (0) towards the oldest (L)."""
    patterns = np.arange(2 ** (memory + 1))
    bit = (patterns >> (memory - key_bit)) & 1
    entry = np.where(bit == 1, level, -level)
    return np.repeat(entry[:, None], PHASES, axis=1).astype(np.int64)


def bin_pairs(pattern, pairs, size, symbols=None):
    """Per pattern and phase, the sum of the sample pairs and the count, over
    the symbols selected by a slice or index array, with the pairs that fell
    in a pattern."""
    if symbols is not None:
        pattern = pattern[symbols]
        pairs = pairs[symbols]
    keep = pattern >= 0
    pattern = pattern[keep]
    pairs = pairs[keep]
    counts = np.bincount(pattern, minlength=size)
    sums = np.stack([np.bincount(pattern, weights=pairs[:, phase], minlength=size)
                     for phase in range(PHASES)], axis=1)
    return sums, counts, pairs


def pattern_bins(bits, pairs, memory, delay, symbols=None):
    """Per pattern and phase, the sum of the symbols' sample pairs (n x 2) and
    the count, over the symbols selected by a slice or index array, with the
    pairs that fell in a pattern."""
    pattern = pattern_indices(bits, memory, delay, len(pairs))
    return bin_pairs(pattern, pairs, 2 ** (memory + 1), symbols)


def pattern_sums(bits, codes, memory, delay, symbols=None):
    """Per pattern and phase, the sum of signed samples (code - 64) and the
    count, over the symbols selected by a slice or index array."""
    codes = np.asarray(codes)
    n_symbols = len(codes) // PHASES
    signed = codes[:n_symbols * PHASES].astype(np.int64).reshape(n_symbols, PHASES) - ADC_MID
    sums, counts, _ = pattern_bins(bits, signed, memory, delay, symbols)
    return sums.round().astype(np.int64), counts.astype(np.int64)


def table_entries(sums, counts, default):
    """Q1.8 entries round(4 * sum / count), ties toward +inf, saturated to
    -256..255. Patterns with no count keep the default."""
    counts = np.asarray(counts, dtype=np.int64)
    sums = np.asarray(sums, dtype=np.int64)
    table = np.array(default, dtype=np.int64, copy=True)
    seen = counts > 0
    count = counts[seen][:, None]
    entry = (8 * sums[seen] + count) // (2 * count)
    table[seen] = np.clip(entry, REP_MIN, REP_MAX)
    return table


def learn_table(bits, codes, memory, delay, default, symbols=None):
    """Hardware-format table (2^(L+1) patterns x 2 phases, signed Q1.8) from
    known transmitted bits and ADC codes at memory L and delay d."""
    sums, counts = pattern_sums(bits, codes, memory, delay, symbols)
    default = np.broadcast_to(np.asarray(default, dtype=np.int64), sums.shape)
    return table_entries(sums, counts, default)


# =============================================================================
# PAM4
# =============================================================================

PAM4_SAMPLES = 4


def pam4_pattern_indices(bits, memory, delay, n_symbols):
    """Pattern of every PAM4 symbol m < n_symbols at memory L_p and delay d
    in PAM4 symbols.

    The pattern is the 2 L_p + 2 bits t(2m+2d+1) down to t(2m+2d-2L_p),
    newest bit high, which is the bit pattern at memory 2 L_p + 1 and delay
    2d + 1 taken at bit 2m. Symbols whose pattern runs outside the known
    bits get -1."""
    if not 0 <= delay <= memory:
        raise ValueError("delay must lie in 0..L_p")
    return pattern_indices(bits, 2 * memory + 1, 2 * delay + 1, 2 * n_symbols)[0::2]


def pam4_pattern_sums(bits, codes, memory, delay, symbols=None):
    """Per PAM4 pattern and phase, the sum of signed x0 (sample 4m) and x1
    (sample 4m+2) and the count, over the PAM4 symbols selected by a slice
    or index array."""
    codes = np.asarray(codes)
    n_symbols = len(codes) // PAM4_SAMPLES
    quads = codes[:n_symbols * PAM4_SAMPLES].astype(np.int64).reshape(n_symbols, PAM4_SAMPLES)
    pairs = quads[:, 0::2] - ADC_MID
    pattern = pam4_pattern_indices(bits, memory, delay, n_symbols)
    sums, counts, _ = bin_pairs(pattern, pairs, 4 ** (memory + 1), symbols)
    return sums.round().astype(np.int64), counts.astype(np.int64)


def learn_pam4_table(bits, codes, memory, delay, default, symbols=None):
    """Hardware-format PAM4 table (4^(L_p+1) patterns x 2 phases, signed
    Q1.8) from known line bits and ADC codes at memory L_p and delay d, in
    PAM4 symbols."""
    sums, counts = pam4_pattern_sums(bits, codes, memory, delay, symbols)
    default = np.broadcast_to(np.asarray(default, dtype=np.int64), sums.shape)
    return table_entries(sums, counts, default)
