# =============================================================================
# test_monitor.py : monitor lock, counters, quality and snapshot
# =============================================================================

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import line_stimulus as ls  # noqa: E402
from line_stimulus import m  # noqa: E402

SYMBOLS = 128
MONITOR = [m.ADDR_MON_BITS_LO, m.ADDR_MON_BITS_HI, m.ADDR_MON_ERRORS, m.ADDR_MON_LOCK_LOSS,
           m.ADDR_MON_QUALITY, m.ADDR_MON_CLIPPED, m.ADDR_MON_SATURATED, m.ADDR_MON_SQUELCHED]
PROBES = [m.ADDR_STATUS, m.ADDR_IRQ_STATUS] + MONITOR


def metric(samples, entries):
    return min(1023, sum((4 * int(x) - int(r)) ** 2 // 256 for x, r in zip(samples, entries)))


def flat_table(value):
    return np.full((64, 2), value)


def monitor_read(driver, cycle):
    return {address: driver.at(address, cycle) for address in MONITOR}


# =============================================================================
# Lock, bits, errors and losses
# =============================================================================


def test_lock_errors_losses_and_snapshot():
    rule = 4 | 6 << 8 | 1 << 16
    driver = ls.Driver(PROBES)
    driver.start(ls.newest_bit_table(), writes=[(m.ADDR_TRAIN_LOCK, rule),
                                                (m.ADDR_MON_CTRL, 5),
                                                (m.ADDR_IRQ_ENABLE, 1 << m.IRQ_MON_LOCK_LOSS)])
    errors = {8: 2, 9: 3, 12: 7, 21: 1}
    line = ls.prbs31_line(120 * SYMBOLS, 51)
    sent = line.copy()
    for word, count in errors.items():
        sent[SYMBOLS * word + 40:SYMBOLS * word + 40 + count] ^= 1
    samples = ls.sign_samples(sent, 52)
    base = driver.now
    out = lambda i: base + i + 1 + ls.OUTPUT_DELAY  # noqa: E731
    first_q, second_q = out(40), out(100)
    driver.write(first_q - 1, m.ADDR_CTRL, ls.ENABLE | ls.SNAPSHOT)
    driver.write(second_q - 1, m.ADDR_CTRL, ls.ENABLE | ls.SNAPSHOT)
    bits_read = driver.read(first_q + 3, m.ADDR_MON_BITS_LO)
    driver.stream(ls.samples_to_codes(samples), los=[int(i == 30) for i in range(120)])
    words = driver.finish(until=second_q + 4)
    status = driver.trace[m.ADDR_STATUS]
    irq = driver.trace[m.ADDR_IRQ_STATUS]

    # squelched: word 0 (absent) and words 29 to 46 (los, then holdoff 16)
    squelched = [i for i, w in enumerate(words) if w.squelch]
    assert squelched == [0] + list(range(29, 47)) + [119]

    # seed 1, lock on 5; group 10 to 13 fails; seed 14, lock on 18;
    # squelched word 29 ends the lock; seed 47, lock on 51
    locked = [(out(5), 1), (out(13), 0), (out(18), 1), (out(29), 0), (out(51), 1)]
    for cycle, value in locked:
        assert status[cycle + 2] >> 19 & 1 == 1 - value
        assert status[cycle + 3] >> 19 & 1 == value
    assert irq[out(13) + 2] >> 6 & 1 == 0 and irq[out(13) + 3] >> 6 & 1 == 1
    assert driver.model.irq()

    # first snapshot: events applied before q, so words 0 to 37
    before = monitor_read(driver, first_q)
    assert all(value == 0 for address, value in before.items() if address != m.ADDR_MON_QUALITY)
    counted = list(range(6, 14)) + list(range(19, 29))
    first = monitor_read(driver, first_q + 1)
    assert first[m.ADDR_MON_BITS_LO] == 128 * len(counted) and first[m.ADDR_MON_BITS_HI] == 0
    assert first[m.ADDR_MON_ERRORS] == 2 + 3 + 7 + 1
    assert first[m.ADDR_MON_LOCK_LOSS] == 1
    assert first[m.ADDR_MON_SQUELCHED] == 1 + len(range(29, 38))
    assert first[m.ADDR_MON_SATURATED] == 0 and first[m.ADDR_MON_CLIPPED] == 0
    assert bits_read.read_data == 128 * len(counted)

    # second snapshot: words 38 to 97
    second = monitor_read(driver, second_q + 1)
    assert second[m.ADDR_MON_BITS_LO] == 128 * len(range(52, 98))
    assert second[m.ADDR_MON_ERRORS] == 0 and second[m.ADDR_MON_LOCK_LOSS] == 0
    assert second[m.ADDR_MON_SQUELCHED] == len(range(38, 47))
    held = monitor_read(driver, second_q)
    assert all(held[address] == first[address] for address in MONITOR if address != m.ADDR_MON_QUALITY)

    # quality: windows of five unsquelched words
    table = ls.newest_bit_table()
    unsquelched = [i for i in range(98) if i not in squelched]
    quality = driver.trace[m.ADDR_MON_QUALITY]
    for end in range(4, len(unsquelched), 5):
        window = unsquelched[end - 4:end + 1]
        total = 0
        for i in window:
            position = i % SYMBOLS
            pattern = ls.decided_pattern(sent, i, position)
            total += metric(samples[i, position], table[pattern])
        assert quality[out(window[-1]) + 3] == total
        if quality[out(window[-1]) + 2] != total:
            assert quality[out(window[-1]) + 2] != quality[out(window[-1]) + 3]


# =============================================================================
# Tap metric, saturation and clipping
# =============================================================================


def test_tap_metric_uses_the_word_bank():
    driver = ls.Driver(PROBES)
    driver.start(flat_table(255), writes=[(m.ADDR_MON_CTRL, 3)])
    levels = [-64, 63, -30, -20, 0, -10, 17, -64, 5, -40] * 4
    samples = np.array([np.full((SYMBOLS, 2), level) for level in levels])
    base = driver.now
    # second table staged and committed while words flow
    access = base + 3
    for pattern in range(64):
        driver.write(access, m.ADDR_SHADOW_TABLE + 4 * pattern, ls.table_data((-256, -256)))
        access += 2
    commit = access
    driver.write(commit, m.ADDR_CTRL, ls.ENABLE | ls.COMMIT)
    snapshot = commit + 120
    driver.write(snapshot - 1, m.ADDR_CTRL, ls.ENABLE | ls.SNAPSHOT)
    codes = ls.samples_to_codes(samples)
    driver.stream(np.concatenate([codes] * 5))
    words = driver.finish(until=snapshot + 3)

    # word N takes the new table when c(N+1) >= w
    expected_quality = []
    saturated = 0
    window = []
    for index, word in enumerate(words):
        output = base + index + 1 + ls.OUTPUT_DELAY
        if word.squelch or output + 2 >= snapshot:
            continue
        level = levels[index % len(levels)]
        entry = -256 if driver.accepts[index + 1] >= commit else 255
        value = metric((level, level), (entry, entry))
        assert word.epoch == (2 if entry == -256 else 1)
        saturated += value == 1023
        window.append(value)
        if len(window) == 3:
            expected_quality.append((output + 3, sum(window)))
            window = []
    assert driver.at(m.ADDR_MON_SATURATED, snapshot + 1) == saturated
    assert saturated > 10
    for cycle, total in expected_quality:
        assert driver.at(m.ADDR_MON_QUALITY, cycle) == total
    assert any(total != 3 * 1023 for _, total in expected_quality)


def test_clipped_samples_count_from_accept_plus_two():
    driver = ls.Driver(PROBES)
    driver.start(ls.newest_bit_table(), writes=[(m.ADDR_IN_CLIP, 40)])
    rng = np.random.default_rng(53)
    clipped = rng.integers(0, 6, size=30)
    clipped[9:11] = (2, 3)
    codes = []
    for count in clipped:
        samples = np.full(m.SAMPLES, 64 + 10)
        samples[rng.choice(m.SAMPLES, size=count, replace=False)] = rng.choice([64 - 60, 64 + 50],
                                                                               size=count)
        codes.append(samples.astype(np.uint8))
    base = driver.now
    # q is c(10) + 2, so word 10 counts in the new interval
    first_q = base + 12
    driver.write(first_q - 1, m.ADDR_CTRL, ls.ENABLE | ls.SNAPSHOT)
    stop = base + 30
    driver.write(stop, m.ADDR_CTRL, 0)
    second_q = base + 60
    driver.write(second_q - 1, m.ADDR_CTRL, ls.SNAPSHOT)
    driver.stream(codes, los=[int(i == 20) for i in range(30)])
    driver.idle(2)
    # words presented while ENABLE is 0 are not accepted
    driver.stream(codes[:5])
    driver.finish(until=second_q + 2)
    assert driver.at(m.ADDR_MON_CLIPPED, first_q) == 0
    assert driver.at(m.ADDR_MON_CLIPPED, first_q + 1) == int(clipped[:10].sum())
    assert driver.at(m.ADDR_MON_CLIPPED, second_q + 1) == int(clipped[10:].sum())
    assert clipped[20]


def test_counters_saturate_at_their_widths():
    monitor = m.Monitor()
    limits = {"bits": 2 ** 48 - 1, "errors": 2 ** 32 - 1, "losses": 2 ** 16 - 1,
              "clipped": 2 ** 32 - 1, "saturated": 2 ** 32 - 1, "squelched": 2 ** 32 - 1}
    for name, limit in limits.items():
        monitor.counters[name] = limit - 2
        monitor.add(name, 1)
        assert monitor.counters[name] == limit - 1
        monitor.add(name, 200)
        assert monitor.counters[name] == limit
    model = m.Model()
    model.monitor.counters["bits"] = 2 ** 48 - 1
    model.monitor.counters["errors"] = 7
    model.monitor.snapshot()
    assert model.read_register(m.ADDR_MON_BITS_LO) == (0xFFFFFFFF, False)
    assert model.read_register(m.ADDR_MON_BITS_HI) == (0xFFFF, False)
    assert model.read_register(m.ADDR_MON_ERRORS) == (7, False)
    assert model.monitor.counters["errors"] == 0


def test_monitor_registers_read_zero_after_reset():
    driver = ls.Driver(PROBES)
    driver.start(ls.newest_bit_table(), writes=[(m.ADDR_TRAIN_LOCK, 4 | 6 << 8 | 1 << 16)])
    line = ls.prbs31_line(40 * SYMBOLS, 55)
    base = driver.now
    driver.write(base + 60, m.ADDR_CTRL, ls.ENABLE | ls.SNAPSHOT)
    driver.stream(ls.samples_to_codes(ls.sign_samples(line, 56)))
    driver.idle(80)
    assert driver.model.read_register(m.ADDR_MON_BITS_LO)[0] > 0
    assert driver.model.read_register(m.ADDR_STATUS)[0] >> 19 & 1 == 0
    driver.reset()
    assert [driver.model.read_register(a)[0] for a in MONITOR] == [0] * len(MONITOR)
    assert driver.model.monitor.counters == dict.fromkeys(m.MONITOR_WIDTHS, 0)
