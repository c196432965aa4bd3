# =============================================================================
# float_mlse.py : floating-point full-sequence Viterbi equalizer
# =============================================================================
#
# Fractionally spaced, one-dimensional Euclidean equalizer of the paper on the
# systolic fractionally spaced clustering based sequence equalizer (Section
# II.A, Description of the proposed Equalizer). The whole record is one
# trellis with a single traceback from the best final state, so this model
# bounds what the block decoder can reach.

import numpy as np

from learn_table import PHASES, pattern_bins

CHUNK_STEPS = 2048
STEP_BITS   = 3


def representatives(bits, samples, memory, delay, symbols=None):
    """Float mean of each phase's samples per pattern (2^(L+1) x 2).

    Training uses the symbols selected by a slice or index array. A pattern
    never seen takes the mean of every training sample of its phase."""
    samples = np.asarray(samples, dtype=np.float64)
    n_symbols = len(samples) // PHASES
    pairs = samples[:n_symbols * PHASES].reshape(n_symbols, PHASES)
    sums, counts, seen = pattern_bins(bits, pairs, memory, delay, symbols)
    table = np.empty(sums.shape)
    for phase in range(PHASES):
        table[:, phase] = np.where(counts > 0, sums[:, phase] / np.maximum(counts, 1),
                                   seen[:, phase].mean())
    return table


def symbol_metrics(samples, table):
    """(x - r)^2 summed over both samples, for every symbol and pattern.

    samples is (B, 2m) and table (B, P, 2); the result is (B, m, P)."""
    pairs = samples.reshape(samples.shape[0], -1, PHASES)
    metric = (pairs[:, :, None, 0] - table[:, None, :, 0]) ** 2
    for phase in range(1, PHASES):
        metric += (pairs[:, :, None, phase] - table[:, None, :, phase]) ** 2
    return metric


def viterbi(samples, table, memory, step_bits=None):
    """Full-sequence Viterbi decisions b(k), k = 0..n-1.

    samples is (2n,) or (B, 2n) and table (2^(L+1), 2) or (B, 2^(L+1), 2);
    the batch runs B independent trellises. Bit b(k) is the newest bit of the
    pattern of symbol k, so with a table learned at delay d it estimates the
    transmitted bit t(k+d). Each trellis step covers step_bits symbols (at
    most L, default min(L, 3)) with 2^step_bits branches per state, which
    gives the same path as one symbol a step except on exact metric ties."""
    if not 2 <= memory <= 5:
        raise ValueError("memory must lie in 2..5")
    step_bits = min(memory, STEP_BITS) if step_bits is None else step_bits
    if not 1 <= step_bits <= memory:
        raise ValueError("step_bits must lie in 1..L")
    samples = np.asarray(samples, dtype=np.float64)
    table = np.asarray(table, dtype=np.float64)
    single = samples.ndim == 1
    samples = np.atleast_2d(samples)
    n_symbols = samples.shape[1] // PHASES
    samples = samples[:, :PHASES * n_symbols]
    batch = samples.shape[0]
    if table.ndim == 2:
        table = np.broadcast_to(table, (batch,) + table.shape)
    states = 2 ** memory
    patterns = 2 * states
    branches = 2 ** step_bits
    groups = states // branches

    # Window w = s * 2^R + f covers symbols k..k+R-1, with s the state after
    # the step and f its R oldest bits. Symbol k+i sees pattern
    # (w >> i) mod 2^(L+1). With s = q * 2^(L-R) + r the predecessor
    # w mod 2^L is r * 2^R + f, whatever q. Candidates are held as
    # [f, q, r, batch] so the compare runs over the outer axis.
    f_index, q_index, r_index = np.meshgrid(np.arange(branches), np.arange(branches),
                                            np.arange(groups), indexing="ij")
    window = (q_index * groups + r_index) * branches + f_index
    symbol_pattern = [((window >> offset) & (patterns - 1)).ravel() for offset in range(step_bits)]

    step_count = -(-n_symbols // step_bits)
    decisions = np.empty((step_count, states, batch), dtype=np.uint8)
    metric = np.zeros((states, batch))
    previous = metric.reshape(groups, branches, batch).transpose(1, 0, 2)[:, None, :, :]
    selected = metric.reshape(branches, groups, batch)

    # add-compare-select
    for start in range(0, step_count, CHUNK_STEPS):
        stop = min(start + CHUNK_STEPS, step_count)
        count = stop - start
        chunk = symbol_metrics(samples[:, PHASES * step_bits * start:PHASES * step_bits * stop],
                               table)
        padding = count * step_bits - chunk.shape[1]
        if padding:
            # symbols past the record carry no metric
            chunk = np.concatenate([chunk, np.zeros_like(chunk[:, :padding])], axis=1)
        chunk = chunk.reshape(batch, count, step_bits, patterns)
        window_metric = np.take(chunk[:, :, 0], symbol_pattern[0], axis=-1)
        for offset in range(1, step_bits):
            window_metric += np.take(chunk[:, :, offset], symbol_pattern[offset], axis=-1)
        candidates = np.ascontiguousarray(np.moveaxis(
            window_metric.reshape(batch, count, branches, branches, groups), 0, -1))
        for current in candidates:
            np.add(previous, current, out=current)
            np.minimum.reduce(current, axis=0, out=selected)

        # first index of the minimum, so ties go to the lowest f
        best = candidates[:, 0].copy()
        choice = np.zeros(best.shape, dtype=np.uint8)
        for branch in range(1, branches):
            better = candidates[:, branch] < best
            choice[better] = branch
            np.minimum(best, candidates[:, branch], out=best)
        decisions[start:stop] = choice.reshape(count, states, batch)
        metric -= metric.min(axis=0)

    # traceback
    rows = np.arange(batch)
    state = metric.argmin(axis=0)
    path = np.empty((step_count, batch), dtype=np.int64)
    for step in range(step_count - 1, -1, -1):
        path[step] = state * branches + decisions[step, state, rows]
        state = path[step] & (states - 1)
    bits = np.empty((batch, step_count, step_bits), dtype=np.uint8)
    for offset in range(step_bits):
        bits[:, :, offset] = ((path >> (memory + offset)) & 1).T
    bits = bits.reshape(batch, -1)[:, :n_symbols]
    return bits[0] if single else bits


def equalize(bits, samples, memory, delay, train_symbols):
    """Learn the table on the first train_symbols symbols, then decide the
    whole record. Returns b(k), the estimate of t(k+d)."""
    table = representatives(bits, samples, memory, delay, slice(0, train_symbols))
    return viterbi(samples, table, memory)


def count_errors(bits, decisions, delay, first=0, last=None):
    """Errors of decisions b(k) against t(k+d) over symbols first..last-1
    (clipped to where t(k+d) is known). Returns (errors, compared)."""
    bits = np.asarray(bits)
    decisions = np.asarray(decisions)
    last = len(decisions) if last is None else last
    last = min(last, len(bits) - delay)
    if last <= first:
        return 0, 0
    errors = np.count_nonzero(decisions[..., first:last] != bits[first + delay:last + delay])
    return int(errors), last - first


def threshold_decisions(samples, phase=0, level=0.0):
    """Plain decision of one sample phase against a level."""
    samples = np.asarray(samples, dtype=np.float64)
    return (samples[phase::PHASES] > level).astype(np.uint8)


# =============================================================================
# PAM4
# =============================================================================

PAM4_SAMPLES = 4        # ADC samples of one PAM4 symbol
PAM4_PHASE   = 2        # x0 is sample 4m and x1 sample 4m+2


def pam4_pairs(samples):
    """x0 and x1 of every PAM4 symbol, (..., n, 2) from samples (..., 4n)."""
    samples = np.asarray(samples, dtype=np.float64)
    count = samples.shape[-1] // PAM4_SAMPLES
    quads = samples[..., :PAM4_SAMPLES * count].reshape(samples.shape[:-1] + (count, PAM4_SAMPLES))
    return quads[..., ::PAM4_PHASE]


def pam4_values(bits):
    """Symbol value v = 2 b(2m+1) + b(2m) of an even bit record."""
    bits = np.asarray(bits, dtype=np.int64)
    return 2 * bits[1:len(bits) // 2 * 2:2] + bits[0:len(bits) // 2 * 2:2]


def pam4_pattern_indices(bits, memory, delay, n_symbols):
    """PAM4 pattern of every symbol m < n_symbols at memory L_p and delay d.

    The pattern is v(m+d), v(m+d-1), ..., v(m+d-L_p), two bits each, with
    v(m+d) in the top bits, so it is the bit pattern b(2m+1) down to
    b(2m-2L_p) of the decisions. Symbols whose pattern runs outside the
    known bits get -1."""
    if not 0 <= delay <= memory:
        raise ValueError("delay must lie in 0..L_p")
    values = pam4_values(bits)
    pattern = np.full(n_symbols, -1, dtype=np.int64)
    first = memory - delay
    last = min(n_symbols, len(values) - delay)
    if last <= first:
        return pattern
    value = np.zeros(last - first, dtype=np.int64)
    for position in range(memory + 1):
        offset = delay - position
        value = (value << 2) | values[first + offset:last + offset]
    pattern[first:last] = value
    return pattern


def pam4_representatives(bits, samples, memory, delay, symbols=None):
    """Float mean of x0 and x1 per PAM4 pattern (4^(L_p+1) x 2). A pattern
    never seen takes the mean of every training pair."""
    pairs = pam4_pairs(samples)
    pattern = pam4_pattern_indices(bits, memory, delay, len(pairs))
    if symbols is not None:
        pattern = pattern[symbols]
        pairs = pairs[symbols]
    keep = pattern >= 0
    pattern, pairs = pattern[keep], pairs[keep]
    size = 4 ** (memory + 1)
    counts = np.bincount(pattern, minlength=size)
    table = np.empty((size, PHASES))
    for phase in range(PHASES):
        sums = np.bincount(pattern, weights=pairs[:, phase], minlength=size)
        table[:, phase] = np.where(counts > 0, sums / np.maximum(counts, 1), pairs[:, phase].mean())
    return table


def pam4_viterbi(samples, table, memory):
    """Full-sequence Viterbi decisions b(k), k = 0..n-1, of a PAM4 record.

    samples is (2n,) or (B, 2n), four a PAM4 symbol, and table
    (4^(L_p+1), 2) or (B, 4^(L_p+1), 2). State s holds the L_p newest symbol
    values, window w = 4s + f adds the oldest value f, its predecessor is
    w mod 4^L_p, and ties go to the lowest f. Decision symbol m is the newest
    value of its pattern, bit 2m+1 its high bit."""
    if not 1 <= memory <= 2:
        raise ValueError("PAM4 memory must lie in 1..2")
    pairs = pam4_pairs(samples)
    table = np.asarray(table, dtype=np.float64)
    single = pairs.ndim == 2
    if single:
        pairs = pairs[None]
    batch, n_symbols = pairs.shape[:2]
    if table.ndim == 2:
        table = np.broadcast_to(table, (batch,) + table.shape)
    states = 4 ** memory
    window = np.arange(4 * states).reshape(states, 4)
    source = window % states

    # add-compare-select, one symbol a step
    choices = np.empty((n_symbols, batch, states), dtype=np.uint8)
    metric = np.zeros((batch, states))
    for start in range(0, n_symbols, CHUNK_STEPS):
        stop = min(start + CHUNK_STEPS, n_symbols)
        chunk = symbol_metrics(pairs[:, start:stop].reshape(batch, -1), table)
        for step in range(stop - start):
            candidates = metric[:, source] + chunk[:, step, window]
            choice = candidates.argmin(axis=2)
            choices[start + step] = choice
            metric = np.take_along_axis(candidates, choice[..., None], axis=2)[..., 0]
            metric -= metric.min(axis=1, keepdims=True)

    # traceback
    rows = np.arange(batch)
    state = metric.argmin(axis=1)
    values = np.empty((batch, n_symbols), dtype=np.int64)
    for step in range(n_symbols - 1, -1, -1):
        values[:, step] = state >> (2 * memory - 2)
        state = (4 * state + choices[step, rows, state]) % states
    bits = np.empty((batch, 2 * n_symbols), dtype=np.uint8)
    bits[:, 0::2] = values & 1
    bits[:, 1::2] = values >> 1
    return bits[0] if single else bits


def pam4_equalize(bits, samples, memory, delay, train_symbols):
    """Learn the PAM4 table on the first train_symbols PAM4 symbols, then
    decide the whole record. Decision symbol m estimates line symbol m+d."""
    table = pam4_representatives(bits, samples, memory, delay, slice(0, train_symbols))
    return pam4_viterbi(samples, table, memory)


def pam4_threshold_decisions(samples, levels=None):
    """Plain decision of the centre sample (4m+2) against three thresholds
    midway between the given levels, lowest first, Gray-mapped to bits.
    Without levels the thresholds are those of four equally spaced levels
    with the samples' mean absolute deviation."""
    samples = np.asarray(samples, dtype=np.float64)
    centre = pam4_pairs(samples)[..., 1]
    if levels is None:
        spread = np.abs(centre - centre.mean()).mean()
        levels = centre.mean() + spread * np.array([-1.5, -0.5, 0.5, 1.5])
    levels = np.sort(np.asarray(levels, dtype=np.float64))
    level = np.searchsorted(0.5 * (levels[1:] + levels[:-1]), centre)
    value = level ^ (level >> 1)
    bits = np.empty(2 * len(centre), dtype=np.uint8)
    bits[0::2] = value & 1
    bits[1::2] = value >> 1
    return bits
