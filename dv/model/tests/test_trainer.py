# =============================================================================
# test_trainer.py : PRBS31 checker, trainer and training load
# =============================================================================

import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import line_stimulus as ls  # noqa: E402
from line_stimulus import m  # noqa: E402

SYMBOLS = 128

# =============================================================================
# Helpers
# =============================================================================


def line_words(count, seed=1):
    line = ls.prbs31_line(count * SYMBOLS, seed)
    return line, [ls.word_int(line[SYMBOLS * i:SYMBOLS * (i + 1)]) for i in range(count)]


def flip(word, positions):
    for position in positions:
        word ^= 1 << position
    return word


def fields(**values):
    result = {"check_words": 2, "err_max": 4, "min_ones": 1, "train_timeout": 1000,
              "train_count": 1000}
    result.update(values)
    return result


def expected_load(line, samples, taps, active, memory=5):
    """Table of a training load from the taps of the given words, worked
    pattern by pattern with Python integers."""
    sums = {}
    for word in taps:
        position = word % SYMBOLS
        pattern = ls.decided_pattern(line, word, position)
        entry = sums.setdefault(pattern, [0, 0, 0])
        entry[0] += int(samples[word, position, 0])
        entry[1] += int(samples[word, position, 1])
        entry[2] += 1
    table = np.array(active, dtype=np.int64)
    group = 2 ** (5 - memory)
    for q in range(2 ** (memory + 1)):
        parts = [sums.get(q * group + j, [0, 0, 0]) for j in range(group)]
        count = sum(part[2] for part in parts)
        if count:
            for phase in range(2):
                total = sum(part[phase] for part in parts)
                table[q, phase] = max(-256, min(255, (8 * total + count) // (2 * count)))
    return table


# =============================================================================
# Checker
# =============================================================================


def test_checker_predicts_the_line_and_locks():
    _, words = line_words(10, 3)
    checker = m.Prbs31Checker()
    events = []
    for word in words:
        event, errors = checker.check(word, 4, 0, 128)
        events.append(event)
        if event != "seed":
            assert errors == 0 and checker.predicted == word
    assert events == ["seed", None, None, None, "lock"] + [None] * 5


def test_zero_seed_is_skipped():
    _, words = line_words(4, 5)
    checker = m.Prbs31Checker()
    assert checker.check(1 << 31 | 1 << 127, 2, 0, 1) == (None, 0)
    assert checker.state == m.CHECK_UNSEEDED
    assert checker.check(words[0], 2, 0, 1)[0] == "seed"
    assert [checker.check(w, 2, 0, 1)[0] for w in words[1:3]] == [None, "lock"]
    seeded = m.Prbs31Checker()
    assert seeded.check(1 << 30, 2, 0, 1)[0] == "seed"


@pytest.mark.parametrize("flips, event", [(5, "lock"), (6, "reject")])
def test_check_group_err_max(flips, event):
    _, words = line_words(6, 7)
    group = [flip(words[1], range(3)), flip(words[2], range(40, 40 + flips - 3))]
    checker = m.Prbs31Checker()
    checker.check(words[0], 2, 5, 1)
    assert checker.check(group[0], 2, 5, 1) == (None, 3)
    assert checker.check(group[1], 2, 5, 1) == (event, flips - 3)
    # a rejected group leaves the next word to seed
    assert checker.check(words[3], 2, 5, 1)[0] == ("seed" if event == "reject" else None)


@pytest.mark.parametrize("extra, event", [(0, "lock"), (1, "reject")])
def test_check_group_min_ones(extra, event):
    line, words = line_words(4, 9)
    ones = int(line[SYMBOLS:3 * SYMBOLS].sum())
    checker = m.Prbs31Checker()
    checker.check(words[0], 2, 0, ones + extra)
    assert [checker.check(w, 2, 0, ones + extra)[0] for w in words[1:3]] == [None, event]


def test_bad_seed_rejected_then_reseeded():
    _, words = line_words(8, 11)
    checker = m.Prbs31Checker()
    assert checker.check(flip(words[0], [5]), 2, 10, 1)[0] == "seed"
    events = [checker.check(w, 2, 10, 1)[0] for w in words[1:6]]
    assert events == [None, "reject", "seed", None, "lock"]


def test_locked_group_fails_on_its_last_word():
    _, words = line_words(12, 13)
    checker = m.Prbs31Checker()
    for word in words[:3]:
        checker.check(word, 2, 4, 1)
    assert checker.locked
    passing = [checker.check(w, 2, 4, 1)[0] for w in (flip(words[3], range(4)), words[4])]
    assert passing == [None, None] and checker.locked
    failing = [checker.check(w, 2, 4, 1) for w in (flip(words[5], range(5)), words[6])]
    assert failing == [(None, 5), ("fail", 0)]
    assert checker.state == m.CHECK_UNSEEDED
    assert checker.check(words[7], 2, 4, 1)[0] == "seed"


def test_trainer_lock_index_helper():
    _, words = line_words(8, 15)
    tags = [("absent", "acquire"), ("holdoff",), (), (), ("los",), (), (), ()]
    decisions = [words[0], 1 << 40] + words[2:]
    # word 1 has a zero seed, word 2 seeds, word 4 is unusable, word 5 seeds
    assert m.trainer_lock_index(decisions, tags, 2, 0, 1) == 7
    assert m.trainer_lock_index(decisions, [()] * 8, 1, 0, 1) == 3
    assert m.trainer_lock_index(decisions, tags, 2, 0, 1, timeout=7) is None


# =============================================================================
# Trainer states
# =============================================================================


def test_timeout_counts_unusable_words():
    words = np.random.default_rng(17).integers(0, 2 ** 62, size=9)
    trainer = m.Trainer()
    trainer.restart()
    timed_out = [trainer.word(int(w), i % 3 != 1, 0, (0, 0), fields(train_timeout=7))
                 for i, w in enumerate(words)]
    assert timed_out == [False] * 6 + [True, False, False]
    assert trainer.status() == (1 << 4)


@pytest.mark.parametrize("timeout, state", [(3, m.TRAIN_ACCUMULATE), (2, m.TRAIN_IDLE)])
def test_lock_wins_over_timeout_on_the_same_word(timeout, state):
    _, words = line_words(3, 19)
    trainer = m.Trainer()
    trainer.restart()
    for word in words:
        trainer.word(word, True, 0, (0, 0), fields(train_timeout=timeout))
        if trainer.state == m.TRAIN_IDLE:
            break
    assert trainer.state == state


def accumulating(seed, **values):
    line, words = line_words(12, seed)
    trainer = m.Trainer()
    trainer.restart()
    for word in words[:3]:
        trainer.word(word, True, 0, (0, 0), fields(**values))
    assert trainer.state == m.TRAIN_ACCUMULATE
    return line, words, trainer


def test_unusable_word_clears_sums():
    _, words, trainer = accumulating(21)
    for index in (3, 4):
        trainer.word(words[index], True, 10 + index, (7, -9), fields())
    assert trainer.count == 2 and trainer.sums.sum() == -4
    trainer.word(words[5], False, 15, (7, -9), fields())
    assert trainer.state == m.TRAIN_LOCK and trainer.count == 0
    assert not trainer.sums.any() and not trainer.counts.any()
    assert trainer.checker.state == m.CHECK_UNSEEDED


@pytest.mark.parametrize("errors, count", [(4, 2), (5, 0)])
def test_failed_group_clears_its_last_word(errors, count):
    _, words, trainer = accumulating(23)
    trainer.word(words[3], True, 20, (5, 5), fields())
    trainer.word(flip(words[4], range(errors)), True, 21, (6, 6), fields())
    assert trainer.count == count
    assert trainer.sums.sum() == (22 if count else 0)
    assert trainer.state == (m.TRAIN_ACCUMULATE if count else m.TRAIN_LOCK)


@pytest.mark.parametrize("errors, state", [(0, m.TRAIN_LOAD), (5, m.TRAIN_LOCK)])
def test_train_count_reached_unless_the_group_fails(errors, state):
    _, words, trainer = accumulating(25, train_count=4)
    for index in range(3, 6):
        trainer.word(words[index], True, index, (1, 1), fields(train_count=4))
    assert trainer.state == m.TRAIN_ACCUMULATE and trainer.count == 3
    trainer.word(flip(words[6], range(errors)), True, 6, (1, 1), fields(train_count=4))
    assert trainer.state == state


def test_taps_go_to_the_predicted_pattern():
    line, words, trainer = accumulating(27)
    position = 3
    decided = flip(words[3], [position - 1])
    trainer.word(decided, True, position, (11, -13), fields())
    # b(T) .. b(T-5) with T = 3 reaches two bits into word 2
    predicted = ls.decided_pattern(line, 3, position)
    assert predicted != ls.decided_pattern(np.concatenate(
        (line[:3 * SYMBOLS], [(decided >> k) & 1 for k in range(SYMBOLS)])), 3, position)
    assert list(trainer.sums[predicted]) == [11, -13] and trainer.counts[predicted] == 1
    assert trainer.counts.sum() == 1


# =============================================================================
# Merge and divide
# =============================================================================


def test_divide_hand_values():
    sums = np.zeros((64, 2), dtype=np.int64)
    counts = np.zeros(64, dtype=np.int64)
    active = np.full((64, 2), 77)
    sums[5], counts[5] = (-3, 3), 2        # -5.5 -> -6 and 6.5 -> 6
    sums[6], counts[6] = (100, -100), 1    # saturated to 255 and -256
    sums[7], counts[7] = (-1, 1), 3        # -1.33 + 0.5 -> -1, 1.33 + 0.5 -> 1
    table = m.training_table(sums, counts, active, 5)
    assert list(table[5]) == [-6, 6]
    assert list(table[6]) == [255, -256]
    assert list(table[7]) == [-1, 1]
    assert list(table[8]) == [77, 77]


@pytest.mark.parametrize("memory", [2, 3, 4, 5])
def test_merge_at_each_memory(memory):
    rng = np.random.default_rng(memory)
    counts = rng.integers(0, 4, size=64)
    counts[rng.integers(0, 64, size=20)] = 0
    counts[16:32] = 0
    sums = rng.integers(-64, 64, size=(64, 2)) * counts[:, None]
    sums[3] = (2 ** 24 - 1, -(2 ** 24))
    counts[3] = 2 ** 18
    active = rng.integers(-256, 256, size=(64, 2))
    group = 2 ** (5 - memory)
    expected = [list(map(int, row)) for row in active]
    for q in range(2 ** (memory + 1)):
        count = int(sum(counts[q * group + j] for j in range(group)))
        if count == 0:
            continue
        for phase in range(2):
            total = int(sum(sums[q * group + j, phase] for j in range(group)))
            value = (8 * total + count) // (2 * count)
            expected[q][phase] = max(-256, min(255, value))
    table = m.training_table(sums, counts, active, memory)
    assert [list(map(int, row)) for row in table] == expected
    assert (counts.reshape(-1, group).sum(axis=1) == 0).any()


# =============================================================================
# Trainer in the model
# =============================================================================

CHECK_WORDS = 2
TRAIN_COUNT = 40
LOCK_RULE = CHECK_WORDS | (8 << 8) | (1 << 16)
PROBES = [m.ADDR_STATUS, m.ADDR_TRAIN_STATUS, m.ADDR_IRQ_STATUS]


def trained_stream(words, seed, train_count=TRAIN_COUNT, flips=None, magnitude=(1, 63)):
    """Driver with the newest-bit table committed and ENABLE set, and the
    codes of a PRBS31 line with optional flipped symbols."""
    probes = PROBES + [m.ADDR_SHADOW_TABLE + 4 * p for p in range(64)]
    driver = ls.Driver(probes)
    driver.start(ls.newest_bit_table(), writes=[(m.ADDR_TRAIN_COUNT, train_count),
                                (m.ADDR_TRAIN_LOCK, LOCK_RULE),
                                (m.ADDR_IRQ_ENABLE, m.IRQ_MASK)])
    line = ls.prbs31_line(words * SYMBOLS, seed)
    sent = line.copy()
    for index in flips or ():
        sent[index] ^= 1
    samples = ls.sign_samples(sent, seed + 1, magnitude)
    return driver, line, samples, ls.samples_to_codes(samples)


def output_cycles(base):
    """Output cycles of stream words, with continuous input from base."""
    return lambda index: base + index + 1 + ls.OUTPUT_DELAY


def test_training_load_schedule():
    driver, line, samples, codes = trained_stream(900, 31)
    base = driver.now
    out = output_cycles(base)
    # RETRAIN reaches the trainer in q = o(5), so words 0 to 5 are not used
    q = out(5)
    retrain = driver.write(q - 1, m.ADDR_CTRL, ls.ENABLE | ls.RETRAIN)
    status_read = driver.read(q + 1, m.ADDR_TRAIN_STATUS)
    driver.stream(codes)
    words = driver.finish(until=q + 60 + m.DIVIDE_CYCLES + m.INSTALL_BOUND)
    assert retrain.error is False and driver.accepts[0] == base
    assert all(w.data == ls.word_int(line[SYMBOLS * i:SYMBOLS * (i + 1)])
               for i, w in enumerate(words[1:500], 1))

    seed_word = 6
    assert line[SYMBOLS * seed_word:SYMBOLS * seed_word + 31].any()
    lock_word = seed_word + CHECK_WORDS
    last_word = lock_word + TRAIN_COUNT
    train = driver.trace[m.ADDR_TRAIN_STATUS]
    status = driver.trace[m.ADDR_STATUS]
    irq = driver.trace[m.ADDR_IRQ_STATUS]

    # restart, lock and accumulation
    assert train[q] == 0 and train[q + 1] == 1 and status_read.read_data == 1
    assert train[out(lock_word) + 2] == 1 and train[out(lock_word) + 3] == 2
    assert status[out(lock_word) + 2] >> 18 & 1 == 0 and status[out(lock_word) + 3] >> 18 & 1 == 1
    for k in range(1, TRAIN_COUNT):
        assert train[out(lock_word + k) + 3] == 2 | k << 12

    # divide in the trainer, then the install request and its serve
    d = out(last_word) + 3
    s = d + m.DIVIDE_CYCLES
    assert train[d - 1] == 2 | (TRAIN_COUNT - 1) << 12
    assert train[d] == 3 | TRAIN_COUNT << 12
    assert not any(status[c] >> 11 & 1 or status[c] >> 8 & 1 for c in range(d, s))
    assert status[s] >> 11 & 1 == 1 and status[s] >> 8 & 1 == 0
    assert status[s + 1] >> 11 & 1 == 0 and status[s + 1] >> 8 & 1 == 1

    # whole shadow written and swapped in s, drain and done
    expected = expected_load(line, samples, range(lock_word + 1, last_word + 1),
                             ls.newest_bit_table())
    old = ls.newest_bit_table()
    for pattern in range(64):
        shadow = driver.trace[m.ADDR_SHADOW_TABLE + 4 * pattern]
        assert shadow[s] == shadow[s + m.D_DRAIN + 1] == ls.table_read(old[pattern])
        assert shadow[s + m.D_DRAIN + 2] == ls.table_read(expected[pattern])
    assert not np.array_equal(expected, old)
    assert status[s] & 0xF == 1 and status[s + 1] & 0xF == 2
    assert status[s + 41] >> 8 & 1 == 1 and status[s + 42] >> 8 & 1 == 0
    assert irq[s + 41] >> 2 & 1 == 0 and irq[s + 42] >> 2 & 1 == 1
    assert train[s + 41] == 3 | TRAIN_COUNT << 12
    assert train[s + 42] == 1 << 5 | TRAIN_COUNT << 12
    assert status[s + 42] >> 18 & 1 == 0
    active = [driver.model.read_register(m.ADDR_ACTIVE_TABLE + 4 * p)[0] for p in range(64)]
    assert active == [ls.table_read(entry) for entry in expected]
    assert driver.model.irq()

    # the first word released two cycles after the swap carries epoch 2
    first_new = min(i for i, w in enumerate(words) if w.epoch == 2)
    assert driver.accepts[first_new + 1] + 3 == s + 2


def run_retrain(state):
    """RETRAIN in a given trainer state; returns the driver, the RETRAIN
    cycle q, the serve cycle of the first load s and the output cycles.
    With a constant magnitude the trained table is the newest-bit table
    again, so the line still decodes exactly after the load."""
    driver, line, samples, codes = trained_stream(1000, 33, magnitude=32)
    base = driver.now
    out = output_cycles(base)
    driver.write(out(2) - 1, m.ADDR_CTRL, ls.ENABLE | ls.RETRAIN)
    # trainer restarted at o(2): seed word 3, lock word 5, divide after word 45
    d = out(5 + TRAIN_COUNT) + 3
    s = d + m.DIVIDE_CYCLES
    q = {"lock": out(4),
         "accumulate": out(20),
         "divide": d + 100,
         "waiting": s + 3,
         "served": s + 20,
         "served_in_q": s}[state]
    if state == "waiting":
        # an L change to the same L, served in the install request's first
        # cycle, keeps the sequencer busy
        driver.write(s - 1, m.ADDR_CTRL, ls.ENABLE | ls.L_CHANGE)
    driver.write(q - 1, m.ADDR_CTRL, ls.ENABLE | ls.RETRAIN)
    driver.stream(codes)
    driver.finish()
    return driver, q, s, out


def test_retrain_in_lock_state():
    driver, q, s, out = run_retrain("lock")
    train = driver.trace[m.ADDR_TRAIN_STATUS]
    # without the second RETRAIN the trainer would lock on word 5
    assert train[q] == 1 and train[out(5) + 3] == 1
    assert train[out(7) + 2] == 1 and train[out(7) + 3] == 2


def test_retrain_in_accumulate_state():
    driver, q, s, out = run_retrain("accumulate")
    train = driver.trace[m.ADDR_TRAIN_STATUS]
    # words 6 to 17 are applied before q
    assert train[q] == 2 | 12 << 12
    assert train[q + 1] == 1
    assert train[out(21 + 2) + 3] == 2


def test_retrain_stops_a_divide():
    driver, q, s, out = run_retrain("divide")
    train = driver.trace[m.ADDR_TRAIN_STATUS]
    status = driver.trace[m.ADDR_STATUS]
    assert train[q] & 3 == 3 and train[q + 1] == 1
    # the buffer is dropped: no install request, no install
    assert not any(status[c] >> 11 & 1 or status[c] >> 8 & 1 for c in range(q, s + 10))
    assert driver.model.trainer.result is None or driver.model.trainer.result.complete > s


def test_retrain_withdraws_a_waiting_load():
    driver, q, s, out = run_retrain("waiting")
    train = driver.trace[m.ADDR_TRAIN_STATUS]
    status = driver.trace[m.ADDR_STATUS]
    assert status[s] >> 10 & 1 == 1 and status[s] >> 11 & 1 == 1
    assert status[q] >> 11 & 1 == 1 and train[q] & 3 == 3
    assert status[q + 1] >> 11 & 1 == 0 and train[q + 1] == 1
    # only the L change is served: epoch 2 after it, BUSY low when it ends
    end = s + m.L_CHANGE_BOUND
    assert status[end - 1] >> 8 & 1 == 1 and status[end] >> 8 & 1 == 0
    assert status[end] & 0xF == 2
    assert driver.trace[m.ADDR_IRQ_STATUS][end] >> 2 & 1 == 0


@pytest.mark.parametrize("state", ["served", "served_in_q"])
def test_retrain_during_a_served_load(state):
    driver, q, s, out = run_retrain(state)
    train = driver.trace[m.ADDR_TRAIN_STATUS]
    status = driver.trace[m.ADDR_STATUS]
    assert status[s + 1] >> 8 & 1 == 1
    assert train[q + 1] & 3 == 3 and train[s + 41] & 3 == 3
    assert status[s] & 0xF == 1 and status[s + 1] & 0xF == 2
    # the install completes and the trainer restarts at its TRAIN_DONE
    assert driver.trace[m.ADDR_IRQ_STATUS][s + 42] >> 2 & 1 == 1
    assert train[s + 42] == 1
    # words output up to the TRAIN_DONE cycle are not used
    first = next(i for i in range(2000) if out(i) > s + 41)
    assert train[out(first + 2) + 2] == 1 and train[out(first + 2) + 3] == 2


def test_timeout_raises_train_fail():
    driver = ls.Driver(PROBES)
    driver.start(ls.newest_bit_table(), writes=[(m.ADDR_TRAIN_TIMEOUT, 12),
                                                (m.ADDR_TRAIN_LOCK, LOCK_RULE)])
    bits = np.random.default_rng(35).integers(0, 2, size=40 * SYMBOLS)
    codes = ls.samples_to_codes(ls.sign_samples(bits, 36))
    out = output_cycles(driver.now)
    driver.write(out(0) - 1, m.ADDR_CTRL, ls.ENABLE | ls.RETRAIN)
    los = [int(i == 5) for i in range(40)]
    driver.stream(codes, los=los)
    driver.finish(until=out(20))
    train = driver.trace[m.ADDR_TRAIN_STATUS]
    irq = driver.trace[m.ADDR_IRQ_STATUS]
    # words 1 to 12 count, the LOS words 4 to 6 among them
    assert train[out(12) + 2] == 1 and irq[out(12) + 2] >> 3 & 1 == 0
    assert train[out(12) + 3] == 1 << 4 and irq[out(12) + 3] >> 3 & 1 == 1
    assert train[-1] == 1 << 4


def test_unusable_word_failed_group_and_predicted_bits():
    # word 20 goes LOS, word 34 carries 9 errors, word 50 one error at its tap
    flips = list(range(34 * SYMBOLS, 34 * SYMBOLS + 9)) + [50 * SYMBOLS + 50]
    driver, line, samples, codes = trained_stream(1000, 37, train_count=30, flips=flips)
    out = output_cycles(driver.now)
    driver.write(out(0) - 1, m.ADDR_CTRL, ls.ENABLE | ls.RETRAIN)
    los = [int(i == 20) for i in range(1000)]
    driver.stream(codes, los=los)
    driver.finish()
    train = driver.trace[m.ADDR_TRAIN_STATUS]

    # seed 1, lock 3; word 19 is the first with the los cause
    assert train[out(18) + 3] == 2 | 15 << 12
    assert train[out(19) + 3] == 1
    # seed 22, lock 24; the group of words 33 and 34 fails
    assert train[out(24) + 3] == 2
    assert train[out(33) + 3] == 2 | 9 << 12
    assert train[out(34) + 3] == 1
    # seed 35, lock 37, then 30 words
    last = 37 + 30
    assert train[out(last) + 3] == 3 | 30 << 12
    s = out(last) + 3
    expected = expected_load(line, samples, range(38, last + 1), ls.newest_bit_table())
    active = [driver.model.read_register(m.ADDR_ACTIVE_TABLE + 4 * p)[0] for p in range(64)]
    assert driver.model.cycle > s + m.DIVIDE_CYCLES + m.INSTALL_BOUND
    assert active == [ls.table_read(entry) for entry in expected]


def test_l_change_during_training_sets_the_load_memory():
    driver, line, samples, codes = trained_stream(1000, 39)
    out = output_cycles(driver.now)
    driver.write(out(0) - 1, m.ADDR_CTRL, ls.ENABLE | ls.RETRAIN)
    driver.write(out(6), m.ADDR_L_NEXT, 3)
    driver.write(out(8), m.ADDR_CTRL, ls.ENABLE | ls.L_CHANGE)
    # L_NEXT no longer matches the active L when the load is served
    driver.write(out(8) + 20, m.ADDR_L_NEXT, 4)
    driver.stream(codes)
    last = 3 + TRAIN_COUNT
    d = out(last) + 3
    s = d + 2 * m.DIVIDE_CYCLES
    words = driver.finish(until=s + m.INSTALL_BOUND + 5)
    assert all(w.data == ls.word_int(line[SYMBOLS * i:SYMBOLS * (i + 1)])
               for i, w in enumerate(words[1:400], 1))
    train = driver.trace[m.ADDR_TRAIN_STATUS]
    status = driver.trace[m.ADDR_STATUS]
    # the divide starts at L 5 before the L change's swap, and its buffer
    # is divided again at L 3 in the cycle it is complete
    assert out(8) + 1 + m.L_CHANGE_WRITES > d and train[d] & 3 == 3 and status[d] >> 4 & 7 == 5
    assert not any(status[c] >> 11 & 1 for c in range(d, s))
    assert driver.model.trainer.result.mode == m.MODE_NRZ
    assert status[s] >> 11 & 1 == 1 and status[s] >> 8 & 1 == 0 and status[s] >> 4 & 7 == 3
    assert status[s + 1] >> 8 & 1 == 1 and status[s + 1] >> 11 & 1 == 0
    active_l3 = m.l_change_table(ls.newest_bit_table(), 5, 3)
    expected = expected_load(line, samples, range(4, last + 1), active_l3, memory=3)
    active = [driver.model.read_register(m.ADDR_ACTIVE_TABLE + 4 * p)[0] for p in range(64)]
    assert active == [ls.table_read(entry) for entry in expected]
    assert driver.model.read_register(m.ADDR_STATUS)[0] >> 4 & 7 == 3


def test_l_change_waits_for_the_load():
    driver, line, samples, codes = trained_stream(950, 41)
    out = output_cycles(driver.now)
    driver.write(out(0) - 1, m.ADDR_CTRL, ls.ENABLE | ls.RETRAIN)
    s = out(3 + TRAIN_COUNT) + 3 + m.DIVIDE_CYCLES
    driver.write(s + 10, m.ADDR_CTRL, ls.ENABLE | ls.L_CHANGE)
    driver.stream(codes)
    driver.finish(until=s + m.INSTALL_BOUND + m.L_CHANGE_BOUND)
    status = driver.trace[m.ADDR_STATUS]
    assert status[s + 1] >> 8 & 1 == 1
    assert status[s + 11] >> 10 & 1 == 1 and status[s + 42] >> 10 & 1 == 1
    assert status[s + 42] >> 8 & 1 == 0
    assert status[s + 43] >> 10 & 1 == 0 and status[s + 43] >> 8 & 1 == 1
    assert status[s + 42 + 64] & 0xF == 2 and status[s + 42 + 65] & 0xF == 3


def test_load_during_staging_sets_staging_lost():
    driver, line, samples, codes = trained_stream(950, 43)
    out = output_cycles(driver.now)
    driver.write(out(0) - 1, m.ADDR_CTRL, ls.ENABLE | ls.RETRAIN)
    s = out(3 + TRAIN_COUNT) + 3 + m.DIVIDE_CYCLES
    driver.write(s - 20, m.ADDR_SHADOW_TABLE + 4 * 9, 0x00330033)
    driver.stream(codes)
    driver.finish()
    status = driver.trace[m.ADDR_STATUS]
    irq = driver.trace[m.ADDR_IRQ_STATUS]
    shadow = driver.trace[m.ADDR_SHADOW_TABLE + 4 * 9]
    assert status[s] >> 13 & 1 == 1 and status[s] >> 14 & 1 == 0 and irq[s] >> 7 & 1 == 0
    assert status[s + 1] >> 13 & 1 == 0 and status[s + 1] >> 14 & 1 == 1
    assert irq[s + 1] >> 7 & 1 == 1
    # the install writes the whole shadow and swaps in s, so the staged
    # entry is gone from s + 1
    assert shadow[s] == 0x00330033 and shadow[s + 1] != 0x00330033
    assert driver.model.banks[driver.model.active].entries[9].tolist() != [0x33, 0x33]


def test_cold_start_acquires_at_the_swap():
    driver = ls.Driver(PROBES)
    driver.start(None, writes=[(m.ADDR_TRAIN_COUNT, TRAIN_COUNT), (m.ADDR_TRAIN_LOCK, LOCK_RULE)])
    line = ls.prbs31_line(900 * SYMBOLS, 45)
    samples = ls.matched_samples(line)
    out = output_cycles(driver.now)
    driver.write(out(0) - 1, m.ADDR_CTRL, ls.ENABLE | ls.RETRAIN)
    driver.stream(ls.samples_to_codes(samples))
    words = driver.finish()
    assert all(w.raw == ls.word_int(line[SYMBOLS * i:SYMBOLS * (i + 1)])
               for i, w in enumerate(words[1:-1], 1))
    status = driver.trace[m.ADDR_STATUS]
    d = out(3 + TRAIN_COUNT) + 3
    s = d + m.DIVIDE_CYCLES
    assert driver.trace[m.ADDR_TRAIN_STATUS][d] & 3 == 3
    assert status[s] >> 8 & 1 == 0 and status[s + 1] >> 8 & 1 == 1
    assert status[s] >> 15 & 1 == 0 and status[s + 1] >> 15 & 1 == 1
    # the first word stamped after the swap is the first unsquelched one
    acquired = [i for i, w in enumerate(words) if "acquire" not in w.causes]
    assert driver.accepts[acquired[0] + 1] + 3 - 1 == s + 1
    assert words[acquired[0]].epoch == 1 and words[acquired[0] - 1].epoch == 0
    assert words[acquired[0] - 1].causes == ("acquire",) and words[acquired[0]].causes == ()
    # the trained table equals the reset table wherever a pattern was seen
    active = [driver.model.read_register(m.ADDR_ACTIVE_TABLE + 4 * p)[0] for p in range(64)]
    assert active == [ls.table_read(entry) for entry in m.reset_table()]
