# =============================================================================
# test_pam4_model.py : PAM4 mode of the reference model
# =============================================================================

import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import line_stimulus as ls  # noqa: E402
from line_stimulus import m  # noqa: E402

SYMBOLS      = 128
PAM4_SYMBOLS = 64
NRZ          = 0
PAM4         = 1
CHECK_WORDS  = 2
TRAIN_COUNT  = 40
LOCK_RULE    = CHECK_WORDS | (8 << 8) | (1 << 16)
PROBES       = [m.ADDR_STATUS, m.ADDR_TRAIN_STATUS, m.ADDR_IRQ_STATUS, m.ADDR_ACTIVE_INFO,
                m.ADDR_SHADOW_INFO]
SHADOW       = [m.ADDR_SHADOW_TABLE + 4 * p for p in range(64)]
STATUS_MODE  = 7

# Optical levels a quarter of full scale apart, and the ISI of the previous
# and the second previous symbol, chosen so that every sample and every
# table entry is an exact integer.
LEVELS     = np.array([-36, -12, 12, 36])
POSTCURSOR = 4      # a(m-1) / 4
SECOND     = 12     # a(m-2) / 12

pytestmark = pytest.mark.skipif(m.REDUCED, reason="shipped sizes")

# =============================================================================
# Helpers
# =============================================================================


def gray(value):
    return value ^ (value >> 1)


def symbol_levels(bits):
    """Gray level of every PAM4 symbol of a bit sequence, bit 2m first."""
    bits = np.asarray(bits, dtype=np.int64).reshape(-1)
    return gray(2 * bits[1::2] + bits[0::2])


def channel(levels, memory):
    """Received value of each PAM4 symbol through a channel of memory L_p."""
    amplitude = LEVELS[levels]
    value = amplitude.copy()
    value[1:] += amplitude[:-1] // POSTCURSOR
    if memory == 2:
        value[2:] += amplitude[:-2] // SECOND
    return value


def pam4_codes(bits, value, seed):
    """ADC codes that put a symbol's value on samples 4m and 4m+2 and noise
    on the phase-1 samples 4m+1 and 4m+3, which the PAM4 mode must ignore.
    A value of shape (n, 2) gives x0 and x1 of each symbol apart."""
    value = np.asarray(value)
    samples = np.empty(4 * len(value), dtype=np.int64)
    samples[0::2] = np.repeat(value, 2) if value.ndim == 1 else value.reshape(-1)
    samples[1::2] = np.random.default_rng(seed).integers(-64, 64, size=2 * len(value))
    return (samples.reshape(-1, m.SAMPLES) + 64).astype(np.uint8)


def channel_table(memory):
    """Table whose pattern p holds four times the channel output of the
    symbols it names, the Q1.8 form of a Q1.6 sample."""
    width = 2 * memory + 2
    pattern = np.arange(2 ** width)
    entry = np.zeros(len(pattern), dtype=np.int64)
    for age, divisor in enumerate((1, POSTCURSOR, SECOND)[:memory + 1]):
        level = gray((pattern >> (width - 2 - 2 * age)) & 3)
        entry += LEVELS[level] // divisor
    table = np.zeros((64, 2), dtype=np.int64)
    table[:len(pattern)] = np.repeat(4 * entry[:, None], 2, axis=1)
    return table


def ones(value, low, high):
    return sum((value >> i) & 1 for i in range(low, high + 1))


def closed_form(mode, memory, q):
    """Entry q < 2^P of R(mode, L), both phases, by the table of the reset
    tables section."""
    if mode == PAM4:
        newest, previous = (4, 2) if memory == 2 else (2, 0)
        level = gray((q >> newest) & 3)
        return [-192 + 64 * (level + gray((q >> previous) & 3)), -192 + 128 * level]
    if memory == 2:
        return [-128 + 128 * ones(q, 0, 1)] * 2
    return [-192 + 128 * ones(q, memory - 3, memory - 1)] * 2


def l_next(mode, memory):
    return mode << 8 | memory


def status_fields(value):
    return value & 0xF, value >> 4 & 7, value >> STATUS_MODE & 1


def mode_change_driver(probes=(), mode=PAM4, memory=2, ctrl=ls.L_CHANGE, writes=(), at=0):
    """Driver out of reset with the mode change written in cycle w, no
    earlier than at; returns the driver and the serve cycle s = w + 1."""
    driver = ls.Driver(PROBES + list(probes))
    driver.reset()
    access = driver.now + 2
    for address, data in writes:
        driver.write(access, address, data)
        access += 2
    access = max(access, at - 2)
    driver.write(access, m.ADDR_L_NEXT, l_next(mode, memory))
    driver.write(access + 2, m.ADDR_CTRL, ctrl)
    return driver, access + 3


def prbs_words(count, seed):
    line = ls.prbs31_line(count * SYMBOLS, seed)
    return line, [ls.word_int(line[SYMBOLS * i:SYMBOLS * (i + 1)]) for i in range(count)]


# =============================================================================
# Reset tables and pattern widths
# =============================================================================


@pytest.mark.parametrize("mode, memory", [(NRZ, 5), (NRZ, 4), (NRZ, 3), (NRZ, 2),
                                          (PAM4, 2), (PAM4, 1)])
def test_reset_tables_follow_their_closed_forms(mode, memory):
    width = memory + 1 if mode == NRZ else 2 * memory + 2
    longest = m.reset_table(mode, 5 if mode == NRZ else 2)
    table = m.reset_table(mode, memory)
    assert table.shape == (64, 2)
    assert np.array_equal(table[:, 0], table[:, 1]) == (mode == NRZ)
    assert table[:2 ** width].tolist() == [closed_form(mode, memory, q) for q in range(2 ** width)]
    assert np.array_equal(table[2 ** width:], longest[2 ** width:])


def test_pam4_reset_table_levels_by_newest_symbols():
    # bits b(2m+1) b(2m) = 0, 1, 2, 3 give -192, -64, +192, +64 in phase 1
    table = m.reset_table(PAM4, 2)
    assert [int(table[v << 4, 1]) for v in range(4)] == [-192, -64, 192, 64]
    assert [int(table[v << 4 | 3, 1]) for v in range(4)] == [-192, -64, 192, 64]
    # phase 0 is the mean of levels g(m) and g(m-1): values 3 and 2 are
    # levels 2 and 3, values 1 and 0 levels 1 and 0
    assert int(table[0b110000, 0]) == -192 + 64 * 2
    assert int(table[0b111000, 0]) == -192 + 64 * 5
    assert int(table[0b110111, 0]) == -192 + 64 * 3
    assert int(table[0b010000, 0]) == -192 + 64
    assert int(table[0b000111, 0]) == -192 + 64
    assert np.array_equal(m.reset_table(), m.reset_table(NRZ, 5))


def test_pattern_widths():
    assert [m.pattern_width(NRZ, memory) for memory in range(2, 6)] == [3, 4, 5, 6]
    assert [m.pattern_width(PAM4, memory) for memory in (1, 2)] == [4, 6]
    assert [m.trellis_memory(PAM4, memory) for memory in (1, 2)] == [2, 4]


def test_same_mode_pam4_l_change_collapses_and_expands_by_p():
    table = np.random.default_rng(5).integers(-256, 256, size=(64, 2))
    collapsed = m.l_change_table(table, 2, 1, PAM4)
    for q in range(16):
        for phase in range(2):
            total = int(table[4 * q:4 * q + 4, phase].sum())
            assert collapsed[q, phase] == (total + 2) // 4
    assert np.array_equal(collapsed[16:], table[16:])
    expanded = m.l_change_table(table, 1, 2, PAM4)
    assert all(np.array_equal(expanded[q], table[q >> 2]) for q in range(64))


# =============================================================================
# Decoding
# =============================================================================


@pytest.mark.parametrize("memory", [1, 2])
def test_noiseless_pam4_decodes_exactly(memory):
    bits = np.random.default_rng(10 + memory).integers(0, 2, size=6 * SYMBOLS)
    value = channel(symbol_levels(bits), memory)
    codes = pam4_codes(bits, value, 20 + memory).reshape(-1)
    decided = m.decode_stream(codes, channel_table(memory), memory, mode=PAM4)
    assert np.array_equal(decided, bits)

    # the same samples read as NRZ, or the PAM4 table read one symbol late,
    # do not decode
    assert not np.array_equal(m.decode_stream(codes, channel_table(memory), 5), bits)
    shifted = np.roll(channel_table(memory), 4, axis=0)
    assert not np.array_equal(m.decode_stream(codes, shifted, memory, mode=PAM4), bits)


def test_pam4_branch_metric_has_no_pair_sum():
    """One block at L_p = 1 worked through a scalar Viterbi with the branch
    metric of one PAM4 symbol per radix-4 step."""
    rng = np.random.default_rng(3)
    spans = rng.integers(-64, 64, size=(1, 56, 2))
    table = rng.integers(-256, 256, size=(64, 2))
    symbols = m.pam4_symbols(spans)[0]
    assert np.array_equal(symbols[:, 0], spans[0, 0::2, 0])
    assert np.array_equal(symbols[:, 1], spans[0, 1::2, 0])
    metric = [[min(1023, sum(((4 * int(symbols[n, i]) - int(table[w, i])) ** 2) >> 8
                             for i in range(2))) for w in range(16)] for n in range(28)]

    # forward over symbols 0 to 13 and backward over 27 down to 14, states
    # of the trellis at L = 2, true integers, ties to the lowest f
    def run(order, source):
        path = [0] * 4
        choice = []
        for n in order:
            best = []
            for s in range(4):
                candidates = [path[source(s, f)] + metric[n][window(s, f)] for f in range(4)]
                best.append(min(range(4), key=lambda f: (candidates[f], f)))
            choice.append(best)
            path = [path[source(s, best[s])] + metric[n][window(s, best[s])] for s in range(4)]
        return path, choice

    forward_window = lambda s, f: 4 * s + f  # noqa: E731
    backward_window = lambda s, f: 4 * f + s  # noqa: E731
    window = forward_window
    forward, forward_choice = run(range(14), lambda s, f: (4 * s + f) % 4)
    window = backward_window
    backward, backward_choice = run(range(27, 13, -1), lambda s, f: (4 * f + s) >> 2)
    total = [forward[s] + backward[s] for s in range(4)]
    state = min(range(4), key=lambda s: (total[s], s))

    expected = [0] * 32
    path = state
    for step in range(13, 5, -1):
        expected[2 * step - 12 + 1] = path >> 1 & 1
        expected[2 * step - 12] = path & 1
        path = (4 * path + forward_choice[step][path]) % 4
    path = state
    for step in range(13, 5, -1):
        f = backward_choice[step][path]
        position = 54 - 2 * step - 12
        expected[position + 1] = f >> 1
        expected[position] = f & 1
        path = (4 * f + path) >> 2

    metrics = m.symbol_metrics(symbols[None], table[:16])
    bits = m.decode_blocks(metrics, 2, None, pam4=True)
    assert list(bits[0]) == expected
    assert list(m.decode_blocks(metrics, 2, m.PM_W, pam4=True)[0]) == expected


def test_pam4_words_through_registers():
    """Mode change to PAM4 at L_p = 2, a host table and a commit, then words
    from the channel decode exactly and carry the new epoch."""
    bits = np.random.default_rng(31).integers(0, 2, size=12 * SYMBOLS)
    codes = pam4_codes(bits, channel(symbol_levels(bits), 2), 32)
    driver, s = mode_change_driver()
    access = s + m.L_CHANGE_BOUND + 1
    for pattern, entry in enumerate(channel_table(2)):
        driver.write(access, m.ADDR_SHADOW_TABLE + 4 * pattern, ls.table_data(entry))
        access += 2
    driver.write(access, m.ADDR_CTRL, ls.ENABLE | ls.COMMIT)
    driver.idle_until(access + m.COMMIT_BOUND + 2)
    assert status_fields(driver.model.read_register(m.ADDR_STATUS)[0]) == (2, 2, PAM4)
    driver.stream(codes)
    words = driver.finish()
    assert len(words) == 12 and not any(word.squelch for word in words[1:-1])
    for index, word in enumerate(words[1:-1], 1):
        assert word.epoch == 2
        assert word.data == ls.word_int(bits[SYMBOLS * index:SYMBOLS * (index + 1)])


# =============================================================================
# Registers
# =============================================================================


def test_l_next_pairs():
    driver = ls.Driver([m.ADDR_L_NEXT])
    driver.reset()
    access = driver.now + 2
    results = []
    for mode in range(4):
        for memory in range(8):
            data = l_next(mode, memory) | 0xFFFF_FC00 | 0xF8
            setup = l_next(NRZ, 3) if (mode, memory) != (NRZ, 3) else l_next(PAM4, 1)
            driver.write(access, m.ADDR_L_NEXT, setup)
            results.append((mode, memory, driver.write(access + 2, m.ADDR_L_NEXT, data),
                            access + 3, setup))
            access += 4
    driver.finish(until=access + 2)
    allowed = {(NRZ, 2), (NRZ, 3), (NRZ, 4), (NRZ, 5), (PAM4, 1), (PAM4, 2)}
    for mode, memory, transfer, after, setup in results:
        refused = (mode, memory) not in allowed
        assert transfer.error is refused, (mode, memory)
        expected = setup if refused else l_next(mode, memory)
        assert driver.at(m.ADDR_L_NEXT, after) == expected, (mode, memory)


def test_reset_values_of_the_mode_fields():
    model = m.Model()
    assert model.read_register(m.ADDR_CONFIG)[0] >> 24 & 1 == 1
    assert model.read_register(m.ADDR_L_NEXT)[0] == 5
    for address in (m.ADDR_STATUS, m.ADDR_ACTIVE_INFO, m.ADDR_SHADOW_INFO):
        assert model.read_register(address)[0] >> STATUS_MODE & 1 == 0


# =============================================================================
# Mode change
# =============================================================================


def test_mode_change_write_schedule_and_swap():
    driver, s = mode_change_driver(SHADOW)
    driver.finish(until=s + m.L_CHANGE_BOUND + 4)
    old = m.reset_table(NRZ, 5)
    new = m.reset_table(PAM4, 2)
    changed = [q for q in range(64) if old[q, 0] != new[q, 0]]
    assert len(changed) > 20
    for q in range(64):
        shadow = driver.trace[SHADOW[q]]
        assert shadow[s] == ls.table_read(old[q])
        assert shadow[s + 1 + q] == ls.table_read(old[q])
        if q < 63:
            assert shadow[s + 2 + q] == ls.table_read(new[q])
        # from the swap the shadow is the old active bank until the copy
        assert shadow[s + 65] == ls.table_read(old[q])
        assert shadow[s + 106] == ls.table_read(new[q])

    status = driver.trace[m.ADDR_STATUS]
    info = driver.trace[m.ADDR_ACTIVE_INFO]
    assert status[s] >> 8 & 1 == 0 and status[s + 1] >> 8 & 1 == 1
    assert status_fields(status[s + 64]) == (0, 5, NRZ)
    assert status_fields(status[s + 65]) == (1, 2, PAM4)
    assert info[s + 64] == 0x050 and info[s + 65] == 0x1A1
    assert status[s + 105] >> 8 & 1 == 1 and status[s + 106] >> 8 & 1 == 0
    assert driver.trace[m.ADDR_SHADOW_INFO][s + 106] == 0x0A1
    assert driver.trace[m.ADDR_IRQ_STATUS][s + 105] == 0
    assert driver.trace[m.ADDR_IRQ_STATUS][s + 106] == 1 << m.IRQ_L_CHANGE_DONE
    assert np.array_equal(driver.model.banks[driver.model.active].entries, new)
    assert np.array_equal(driver.model.tracker.copy, new << 8)


@pytest.mark.parametrize("mode, memory", [(NRZ, 2), (PAM4, 1)])
def test_mode_change_writes_the_target_reset_table(mode, memory):
    writes = [] if mode == PAM4 else [(m.ADDR_L_NEXT, l_next(PAM4, 2)),
                                      (m.ADDR_CTRL, ls.L_CHANGE)]
    driver, s = mode_change_driver(mode=mode, memory=memory, writes=writes)
    driver.finish(until=s + 2 * m.L_CHANGE_BOUND + 4)
    assert status_fields(driver.at(m.ADDR_STATUS, -1)) == (len(writes) // 2 + 1, memory, mode)
    assert np.array_equal(driver.model.banks[driver.model.active].entries,
                          m.reset_table(mode, memory))


def test_same_mode_pam4_l_change_in_the_sequencer():
    writes = [(m.ADDR_L_NEXT, l_next(PAM4, 2)), (m.ADDR_CTRL, ls.L_CHANGE)]
    driver, s = mode_change_driver(SHADOW, memory=1, writes=writes)
    s += m.L_CHANGE_BOUND - 4   # the second change waits for the first to unlock
    driver.finish(until=s + m.L_CHANGE_BOUND + 2)
    active = m.reset_table(PAM4, 2)
    expected = m.l_change_table(active, 2, 1, PAM4)
    assert np.array_equal(expected, m.reset_table(PAM4, 1))
    status = driver.trace[m.ADDR_STATUS]
    assert status_fields(status[s + 64]) == (1, 2, PAM4)
    assert status_fields(status[s + 65]) == (2, 1, PAM4)
    for q in (5, 17, 40):
        assert driver.trace[SHADOW[q]][s + 2 + q] == ls.table_read(expected[q])


def test_mode_change_clears_acquired_and_cancels_the_commit():
    # a host commit sets ACQUIRED, then COMMIT and L_CHANGE go in one write
    writes = [(m.ADDR_CTRL, ls.COMMIT)]
    driver, s = mode_change_driver(ctrl=ls.L_CHANGE | ls.COMMIT, writes=writes,
                                   at=10 + m.COMMIT_BOUND)
    driver.finish(until=s + 2 * m.L_CHANGE_BOUND)
    status = driver.trace[m.ADDR_STATUS]
    acquired = [value >> m.STATUS_ACQUIRED & 1 for value in status]
    assert acquired[s] == 1 and acquired[s + 64] == 1 and acquired[s + 65] == 0
    assert not any(value >> m.STATUS_PEND_COMMIT & 1 for value in status[s + 1:])
    assert not any(acquired[s + 65:])
    assert status[s + 106] >> 8 & 1 == 0 and status[-1] >> 8 & 1 == 0
    assert status_fields(status[-1]) == (2, 2, PAM4)
    irq = driver.trace[m.ADDR_IRQ_STATUS]
    assert irq[-1] == 1 << m.IRQ_COMMIT_DONE | 1 << m.IRQ_L_CHANGE_DONE


def test_commit_after_the_mode_change_serve_is_kept():
    driver, s = mode_change_driver()
    driver.write(s + 1, m.ADDR_CTRL, ls.COMMIT)     # reaches the sequencer in s + 2
    driver.finish(until=s + m.L_CHANGE_BOUND + m.COMMIT_BOUND + 4)
    status = driver.trace[m.ADDR_STATUS]
    assert status[s + 1] >> m.STATUS_PEND_COMMIT & 1 == 0
    assert status[s + 2] >> m.STATUS_PEND_COMMIT & 1 == 1
    unlock = s + m.L_CHANGE_BOUND
    assert status[unlock] >> m.STATUS_PEND_COMMIT & 1 == 1
    assert status[unlock + 1] >> m.STATUS_PEND_COMMIT & 1 == 0
    assert status[unlock] >> m.STATUS_ACQUIRED & 1 == 0
    assert status[unlock + 1] >> m.STATUS_ACQUIRED & 1 == 1
    assert status_fields(status[unlock + 1]) == (2, 2, PAM4)


def test_mode_change_during_staging_discards_it():
    writes = [(m.ADDR_SHADOW_TABLE + 4 * 9, ls.table_data((77, -77)))]
    driver, s = mode_change_driver(SHADOW, writes=writes)
    driver.finish(until=s + m.L_CHANGE_BOUND + 2)
    status = driver.trace[m.ADDR_STATUS]
    assert status[s] >> m.STATUS_STAGING & 1 == 1 and status[s] >> m.STATUS_STAGING_LOST & 1 == 0
    assert status[s + 1] >> m.STATUS_STAGING & 1 == 0
    assert status[s + 1] >> m.STATUS_STAGING_LOST & 1 == 1
    assert driver.trace[m.ADDR_IRQ_STATUS][s + 1] >> m.IRQ_STAGING_LOST & 1 == 1
    assert driver.trace[SHADOW[9]][s + 11] == ls.table_read(m.reset_table(PAM4, 2)[9])


# =============================================================================
# Tap
# =============================================================================


def pam4_stream(count, memory=1, gaps=None, seed=41):
    """Driver in PAM4 at L_p with a matching table committed and ENABLE set,
    and the codes of random line bits."""
    bits = np.random.default_rng(seed).integers(0, 2, size=count * SYMBOLS)
    codes = pam4_codes(bits, channel(symbol_levels(bits), memory), seed + 1)
    driver, s = mode_change_driver(probes=[m.ADDR_MON_QUALITY], memory=memory)
    access = s + m.L_CHANGE_BOUND + 1
    for pattern, entry in enumerate(channel_table(memory)):
        driver.write(access, m.ADDR_SHADOW_TABLE + 4 * pattern, ls.table_data(entry))
        access += 2
    driver.write(access, m.ADDR_MON_CTRL, 4)
    driver.write(access + 2, m.ADDR_CTRL, ls.ENABLE | ls.COMMIT)
    driver.idle_until(access + 3 + m.COMMIT_BOUND)
    for index, word in enumerate(codes):
        driver.idle(0 if gaps is None else gaps.get(index, 0))
        driver.tick(valid=1, codes=word)
    driver.finish(until=driver.now + m.LATENCY_MAX + 8)
    return driver, bits, codes


def test_pam4_tap_samples_and_pattern():
    driver, bits, codes = pam4_stream(70)
    words = [word for word in driver.model.words if word.raw is not None]
    assert len(words) == 70
    for n, word in enumerate(words):
        assert word.mode == PAM4
        symbol = n % PAM4_SYMBOLS
        assert word.position == 2 * symbol + 1
        assert word.samples == (int(codes[n, 4 * symbol]) - 64, int(codes[n, 4 * symbol + 2]) - 64)
        if n == 0:
            continue
        newest = SYMBOLS * n + 2 * symbol + 1
        pattern = sum(int(bits[newest - age]) << (5 - age) for age in range(6))
        assert word.pattern == pattern
        assert word.used_pattern == pattern >> 2
        assert word.tap_used


@pytest.mark.parametrize("symbol, used", [(0, False), (1, False), (2, True)])
def test_pam4_tap_after_a_hold_limit_release(symbol, used):
    # word 63 + symbol has tap symbol T, and the word before it waits past
    # the hold limit
    index = PAM4_SYMBOLS + symbol
    driver, bits, codes = pam4_stream(index + 3, gaps={index: m.HOLD_MAX + 2})
    words = {word.tap_index: word for word in driver.model.words}
    assert words[index - 1].release_rule == "hold"
    assert words[index].position == 2 * symbol + 1
    assert words[index].tap_used is used
    assert words[index + 1].tap_used


def test_pam4_quality_sum_uses_the_pattern_width():
    """MON_QUALITY over windows of four words, each tap metric worked from
    the line bits and the committed table."""
    driver, bits, codes = pam4_stream(30)
    table = channel_table(1)
    quality = driver.trace[m.ADDR_MON_QUALITY]
    words = [word for word in driver.model.words if word.raw is not None]
    metrics = []
    for n, word in enumerate(words):
        if word.squelch_causes:
            continue
        symbol = n % PAM4_SYMBOLS
        newest = SYMBOLS * n + 2 * symbol + 1
        pattern = sum(int(bits[newest - age]) << (3 - age) for age in range(4))
        x = (int(codes[n, 4 * symbol]) - 64, int(codes[n, 4 * symbol + 2]) - 64)
        metric = sum(((4 * x[i] - int(table[pattern, i])) ** 2) >> 8 for i in range(2))
        metrics.append((word.output_cycle, min(metric, 1023)))
    assert len(metrics) >= 24
    for window in range(len(metrics) // 4):
        group = metrics[4 * window:4 * window + 4]
        applied = group[-1][0] + 2
        assert quality[applied + 1] == sum(metric for _, metric in group)
    # a matched channel leaves every tap metric small but not all zero,
    # because the samples were rounded to integers
    assert all(metric < 8 for _, metric in metrics)


def test_pam4_tracker_updates_the_pattern_of_width_p():
    driver, bits, codes = pam4_stream(6)
    model = driver.model
    word = next(word for word in model.words if not word.squelch_causes)
    pattern = word.used_pattern
    assert pattern < 16
    copy = model.tracker.offer(pattern, word.samples, 3)
    expected = [int(e) + ((1024 * x - int(e)) >> 3)
                for e, x in zip(np.asarray(channel_table(1)[pattern]) << 8, word.samples)]
    assert copy == expected


# =============================================================================
# Training in one mode
# =============================================================================


def nrz_training_driver(probes=(), writes=()):
    """NRZ newest-bit table committed, short training count and lock rule,
    ENABLE set."""
    driver = ls.Driver(PROBES + list(probes))
    driver.start(ls.newest_bit_table(), writes=[(m.ADDR_TRAIN_COUNT, TRAIN_COUNT),
                                                (m.ADDR_TRAIN_LOCK, LOCK_RULE),
                                                *writes])
    return driver


def nrz_line_codes(count, seed):
    line = ls.prbs31_line(count * SYMBOLS, seed)
    return line, ls.samples_to_codes(ls.sign_samples(line, seed + 1, 32))


def out_cycle(base, index):
    return base + index + 1 + ls.OUTPUT_DELAY


@pytest.mark.parametrize("mode", [NRZ, PAM4])
def test_words_of_another_mode_are_unusable(mode):
    """RETRAIN during a change to L = 5 NRZ (a commit in effect) or to
    PAM4. The NRZ words in flight decode to the PRBS31 line, which an NRZ
    run locks on and a PAM4 run must not use."""
    line, codes = nrz_line_codes(160, 51)
    driver = nrz_training_driver()
    base = driver.now
    w = out_cycle(base, 10)
    driver.write(w - 2, m.ADDR_L_NEXT, l_next(mode, 5 if mode == NRZ else 2))
    driver.write(w, m.ADDR_CTRL, ls.ENABLE | ls.L_CHANGE)
    driver.write(w + 2, m.ADDR_CTRL, ls.ENABLE | ls.RETRAIN)
    driver.stream(codes)
    driver.finish()
    s = w + 1
    train = driver.trace[m.ADDR_TRAIN_STATUS]
    assert train[w + 3] == 0 and train[w + 4] == 1
    assert driver.model.trainer.mode == mode
    # the last NRZ word was released in s + 65, so it leaves in s + 102
    tagged = range(w + 4, s + 65 + m.RELEASE_TO_OUT + 3)
    if mode == NRZ:
        assert any(train[c] & 3 == 2 for c in tagged)
    else:
        assert all(train[c] & 3 == 1 for c in tagged)


def test_unusable_words_count_towards_the_timeout():
    line, codes = nrz_line_codes(100, 52)
    driver = nrz_training_driver(writes=[(m.ADDR_TRAIN_TIMEOUT, 10)])
    base = driver.now
    w = out_cycle(base, 10)
    driver.write(w - 2, m.ADDR_L_NEXT, l_next(PAM4, 2))
    driver.write(w, m.ADDR_CTRL, ls.ENABLE | ls.L_CHANGE)
    driver.write(w + 2, m.ADDR_CTRL, ls.ENABLE | ls.RETRAIN)
    driver.stream(codes)
    driver.finish()
    q = w + 3
    train = driver.trace[m.ADDR_TRAIN_STATUS]
    # words leave one a cycle, so the tenth word after q is applied in q + 12
    assert train[q + 12] == 1 and train[q + 13] == 1 << m.TRAIN_STATUS_FAILED
    assert driver.trace[m.ADDR_IRQ_STATUS][q + 13] >> m.IRQ_TRAIN_FAIL & 1 == 1


def test_mode_change_restarts_a_busy_trainer_in_s_plus_1():
    line, codes = nrz_line_codes(80, 53)
    driver = nrz_training_driver()
    base = driver.now
    q = out_cycle(base, 2)
    driver.write(q - 1, m.ADDR_CTRL, ls.ENABLE | ls.RETRAIN)
    # the trainer locks on word 5 and accumulates from word 6
    w = out_cycle(base, 20)
    driver.write(w - 2, m.ADDR_L_NEXT, l_next(PAM4, 2))
    driver.write(w, m.ADDR_CTRL, ls.ENABLE | ls.L_CHANGE)
    driver.stream(codes)
    driver.finish()
    s = w + 1
    train = driver.trace[m.ADDR_TRAIN_STATUS]
    assert train[s] & 3 == 2 and train[s + 1] & 3 == 2 and train[s + 1] >> 12 > 0
    assert train[s + 2] == 1
    assert driver.model.trainer.mode == PAM4 and driver.model.trainer_cutoff == s + 1


def test_mode_change_leaves_an_idle_trainer_idle():
    line, codes = nrz_line_codes(60, 54)
    driver = nrz_training_driver()
    w = out_cycle(driver.now, 10)
    driver.write(w - 2, m.ADDR_L_NEXT, l_next(PAM4, 2))
    driver.write(w, m.ADDR_CTRL, ls.ENABLE | ls.L_CHANGE)
    driver.stream(codes)
    driver.finish()
    assert not any(driver.trace[m.ADDR_TRAIN_STATUS])


def test_retrain_written_with_the_mode_change():
    line, codes = nrz_line_codes(60, 55)
    driver = nrz_training_driver()
    w = out_cycle(driver.now, 10)
    driver.write(w - 2, m.ADDR_L_NEXT, l_next(PAM4, 1))
    driver.write(w, m.ADDR_CTRL, ls.ENABLE | ls.L_CHANGE | ls.RETRAIN)
    driver.idle_until(w + 1)
    s = w + 1
    assert driver.model.target_mode() == NRZ
    driver.tick()
    assert driver.model.trainer.mode == NRZ and driver.model.trainer_cutoff == s
    assert driver.model.target_mode() == PAM4
    driver.tick()
    assert driver.model.trainer.mode == PAM4 and driver.model.trainer_cutoff == s + 1
    driver.stream(codes)
    driver.finish()
    train = driver.trace[m.ADDR_TRAIN_STATUS]
    assert train[s] == 0 and train[s + 1] == 1 and train[s + 2] == 1


def test_mode_change_withdraws_a_waiting_load():
    """The mode change and the install request meet in one cycle. The mode
    change is served first, and the restart in s+1 drops the buffer."""
    line, codes = nrz_line_codes(120, 56)
    driver = nrz_training_driver()
    base = driver.now
    driver.write(out_cycle(base, 2) - 1, m.ADDR_CTRL, ls.ENABLE | ls.RETRAIN)
    # seed word 3, lock word 5, divide from o(45) + 3, install request
    # from the buffer's completion
    s = out_cycle(base, 5 + TRAIN_COUNT) + 3 + m.DIVIDE_CYCLES
    driver.write(s - 4, m.ADDR_L_NEXT, l_next(PAM4, 2))
    driver.write(s - 1, m.ADDR_CTRL, ls.ENABLE | ls.L_CHANGE)
    driver.stream(codes)
    driver.finish(until=s + m.L_CHANGE_BOUND + 2)
    train = driver.trace[m.ADDR_TRAIN_STATUS]
    status = driver.trace[m.ADDR_STATUS]
    assert train[s] & 3 == 3 and status[s] >> m.STATUS_PEND_LOAD & 1 == 1
    assert status[s + 1] >> m.STATUS_PEND_LOAD & 1 == 1 and status[s + 1] >> 8 & 1 == 1
    assert status[s + 2] >> m.STATUS_PEND_LOAD & 1 == 0 and train[s + 2] == 1
    assert status_fields(status[s + m.L_CHANGE_BOUND]) == (2, 2, PAM4)
    assert driver.trace[m.ADDR_IRQ_STATUS][-1] >> m.IRQ_TRAIN_DONE & 1 == 0


def test_pam4_training_load_merges_by_p():
    """PAM4 at L_p = 1 from its reset table. Samples near a quarter of its
    entries, x0 at the mean of the levels of symbols m and m-1 and x1 at the
    level of symbol m, make the raw decisions equal the line. A small term
    from symbol m-2 moves the samples off the table. The trainer locks, and
    its load merges the four bins of that oldest symbol into each entry,
    phase by phase."""
    words = 160
    line = ls.prbs31_line(words * SYMBOLS, 57)
    levels = symbol_levels(line)
    previous = np.concatenate(([0], levels[:-1]))
    oldest = np.concatenate(([0, 0], levels[:-2]))
    value = np.stack(((-192 + 64 * (levels + previous)) // 4 + oldest - 1,
                      (-192 + 128 * levels) // 4 + 1 - oldest), axis=1)
    codes = pam4_codes(line, value, 58)
    driver, s = mode_change_driver(memory=1, writes=[(m.ADDR_TRAIN_COUNT, TRAIN_COUNT),
                                                     (m.ADDR_TRAIN_LOCK, LOCK_RULE)])
    access = s + m.L_CHANGE_BOUND + 1
    driver.write(access, m.ADDR_CTRL, ls.ENABLE)
    driver.idle_until(access + 1)
    base = driver.now
    driver.write(out_cycle(base, 2) - 1, m.ADDR_CTRL, ls.ENABLE | ls.RETRAIN)
    driver.stream(codes)
    words_out = driver.finish(until=out_cycle(base, words) + m.DIVIDE_CYCLES + m.INSTALL_BOUND)
    assert all(word.raw == ls.word_int(line[SYMBOLS * i:SYMBOLS * (i + 1)])
               for i, word in enumerate(words_out[1:-1], 1))

    # seed word 3, check words 4 and 5, taps of words 6 to 45
    sums = {}
    for n in range(6, 6 + TRAIN_COUNT):
        symbol = n % PAM4_SYMBOLS
        newest = SYMBOLS * n + 2 * symbol + 1
        pattern = sum(int(line[newest - age]) << (5 - age) for age in range(6))
        entry = sums.setdefault(pattern >> 2, [0, 0, 0])
        entry[0] += int(value[PAM4_SYMBOLS * n + symbol, 0])
        entry[1] += int(value[PAM4_SYMBOLS * n + symbol, 1])
        entry[2] += 1
    expected = m.reset_table(PAM4, 1)
    for q, (first, second, count) in sums.items():
        expected[q] = [max(-256, min(255, (8 * total + count) // (2 * count)))
                       for total in (first, second)]
    train = driver.trace[m.ADDR_TRAIN_STATUS]
    assert train[-1] == 1 << m.TRAIN_STATUS_DONE | TRAIN_COUNT << 12
    assert driver.model.trainer.mode == PAM4
    active = driver.model.banks[driver.model.active]
    assert (active.mode, active.memory) == (PAM4, 1)
    assert np.array_equal(active.entries, expected)
    assert not np.array_equal(expected, m.reset_table(PAM4, 1))
    assert driver.model.read_register(m.ADDR_STATUS)[0] >> m.STATUS_ACQUIRED & 1 == 1
