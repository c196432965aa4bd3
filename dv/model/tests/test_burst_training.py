# =============================================================================
# test_burst_training.py : result buffer, install, fitted bit and last word
# =============================================================================

import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import eru_model as m  # noqa: E402
import line_stimulus as ls  # noqa: E402
from line_stimulus import ENABLE, COMMIT, L_CHANGE  # noqa: E402
from test_burst_model import (BURST_ON, LEVEL_ON, BUSY, RETRAIN, BurstDriver, flat, split,  # noqa: E402
                              started, command, complete_buffer)

FULL = pytest.mark.skipif(m.REDUCED, reason="hand values at the shipped sizes")
PEND_LOAD = 1 << m.STATUS_PEND_LOAD
FITTED = 1 << m.BURST_STATUS_FITTED
TRAIN_FIELDS = {"check_words": 4, "err_max": 128, "min_ones": 128, "train_timeout": 100,
                "train_count": 1000}

# =============================================================================
# Level sums, references and the result buffer
# =============================================================================


@pytest.mark.parametrize("total, count, mean", [
    (5, 2, 3), (-5, 2, -2), (-3, 2, -1), (7, 3, 2), (8, 3, 3), (-8, 3, -3), (0, 5, 0),
    (255 * 2 ** 18, 2 ** 18, 255), (-256 * 2 ** 18, 2 ** 18, -256), (511 * 2 ** 18, 2 ** 18, 511),
])
def test_tap_weighted_mean_rounds_halves_up(total, count, mean):
    assert m.rounded_mean(total, count) == mean


def test_level_sums_fit_their_widths_at_the_largest_count():
    largest = 2 ** 18
    assert -2 ** (m.LEVEL_SUM_W - 1) <= -256 * largest and 255 * largest < 2 ** (m.LEVEL_SUM_W - 1)
    assert 511 * largest < 2 ** m.LEVEL_SUM_W


def test_trainer_adds_the_bank_references_of_accumulated_words_only():
    trainer = m.Trainer()
    trainer.restart(profile=1)
    trainer.state = m.TRAIN_ACCUMULATE
    trainer.checker.state = m.CHECK_LOCKED
    for level in ((10, 90), (-4, 100), (7, 80)):
        trainer.word(0, True, 0, (1, 1), TRAIN_FIELDS, level=level)
    assert trainer.level_sums == [13, 270] and trainer.count == 3
    trainer.word(0, True, 0, (1, 1), TRAIN_FIELDS, pause=True, level=(200, 200))
    assert trainer.level_sums == [13, 270] and trainer.state == m.TRAIN_LOCK
    trainer.word(0, False, 0, (1, 1), TRAIN_FIELDS, level=(200, 200))
    assert trainer.level_sums == [13, 270]
    trainer.state = m.TRAIN_ACCUMULATE
    trainer.word(0, False, 0, (1, 1), TRAIN_FIELDS, level=(200, 200))
    assert trainer.level_sums == [0, 0] and trainer.count == 0


def test_result_buffer_counts_patterns_below_two_to_the_p():
    sums = np.zeros((m.PATTERNS, 2), dtype=np.int64)
    counts = np.zeros(m.PATTERNS, dtype=np.int64)
    # L = 3 merges four L_MAX patterns into each entry
    sums[8:12] = [[40, -40], [0, 0], [20, -20], [0, 0]]
    counts[8:12] = [2, 0, 1, 0]
    result = m.training_result(sums, counts, (-9, 300), 3, 3)
    assert (result.mode, result.memory) == (m.MODE_NRZ, 3)
    assert result.counted.tolist() == [q == 2 for q in range(m.PATTERNS)]
    # floor((8 * 60 + 3) / 6) and floor((-480 + 3) / 6)
    assert result.entries[2].tolist() == [80, -80]
    assert not result.entries[np.arange(m.PATTERNS) != 2].any()
    assert result.level == (-3, 100)
    active = np.arange(2 * m.PATTERNS).reshape(m.PATTERNS, 2)
    installed = m.install_table(result, active)
    assert installed[2].tolist() == [80, -80]
    assert np.array_equal(np.delete(installed, 2, axis=0), np.delete(active, 2, axis=0))


# =============================================================================
# Second check group of a lock taken in burst mode
# =============================================================================


def prbs_words(count, seed):
    bits = ls.prbs31_line(count * m.SYMBOLS, seed)
    return [ls.word_int(bits[m.SYMBOLS * i:m.SYMBOLS * (i + 1)]) for i in range(count)]


def lock_run(words, burst, fields=TRAIN_FIELDS, trainer=None, pauses=(), unusable=()):
    """Trainer events word by word: (checker event, trainer state)."""
    if trainer is None:
        trainer = m.Trainer()
        trainer.restart(profile=1)
    check = trainer.checker.check
    seen = []

    def spy(*args, **kwargs):
        event, errors = check(*args, **kwargs)
        seen[-1] = event
        return event, errors

    trainer.checker.check = spy
    trace = []
    for index, word in enumerate(words):
        seen.append(None)
        mode = burst[index] if isinstance(burst, (list, tuple)) else burst
        trainer.word(word, index not in unusable, 0, (1, 1), fields, pause=index in pauses,
                     level=(3, 90), burst=mode)
        trace.append((seen[-1], trainer.state))
    trainer.checker.check = check
    return trainer, trace


def events(trace):
    return [(index, event) for index, (event, _) in enumerate(trace) if event is not None]


def test_burst_lock_takes_a_second_group_and_continuous_one_group():
    words = prbs_words(12, 31)
    trainer, trace = lock_run(words, True)
    assert events(trace)[:3] == [(0, "seed"), (4, "confirm"), (8, "lock")]
    assert [state for _, state in trace[:8]] == [m.TRAIN_LOCK] * 8
    assert trace[8][1] == m.TRAIN_ACCUMULATE and trainer.lock_words == 0
    assert trainer.count == 3

    trainer, trace = lock_run(words, False)
    assert events(trace)[:2] == [(0, "seed"), (4, "lock")]
    assert trace[4][1] == m.TRAIN_ACCUMULATE and trainer.count == 7


def test_mode_of_the_first_group_last_word_decides_the_second_group():
    words = prbs_words(12, 33)
    # last word of the first group in continuous mode: one group
    _, trace = lock_run(words, [True] * 4 + [False] + [True] * 7)
    assert events(trace)[:2] == [(0, "seed"), (4, "lock")]
    # last word in burst mode, second group in continuous mode: it locks
    _, trace = lock_run(words, [False] * 4 + [True] + [False] * 7)
    assert events(trace)[:3] == [(0, "seed"), (4, "confirm"), (8, "lock")]


def test_second_group_sums_its_own_errors():
    words = prbs_words(12, 35)
    fields = dict(TRAIN_FIELDS, err_max=10)
    # 6 errors in each group pass, so the second does not carry the first's
    flipped = list(words)
    for index in (2, 6):
        flipped[index] = words[index] ^ 0x3F
    _, trace = lock_run(flipped, True, fields)
    assert events(trace)[:3] == [(0, "seed"), (4, "confirm"), (8, "lock")]
    # 11 errors in the second group alone fail it
    flipped[7] ^= 0x1F << 40
    trainer, trace = lock_run(flipped, True, fields)
    assert events(trace)[:4] == [(0, "seed"), (4, "confirm"), (8, "unconfirmed"), (9, "seed")]
    assert trace[8][1] == m.TRAIN_LOCK


def test_second_group_needs_min_ones():
    words = prbs_words(12, 37)
    ones = [sum(bin(word).count("1") for word in words[start:start + 4]) for start in (1, 5)]
    fields = dict(TRAIN_FIELDS, min_ones=ones[1] + 1)
    assert ones[0] > ones[1]
    _, trace = lock_run(words, True, fields)
    assert events(trace)[:3] == [(0, "seed"), (4, "confirm"), (8, "unconfirmed")]


def kept_sums_trainer():
    """A run paused after it had accumulated, with its sums kept."""
    trainer = m.Trainer()
    trainer.restart(profile=1)
    trainer.sums[9] = (120, -80)
    trainer.counts[9] = 4
    trainer.level_sums = [12, 360]
    trainer.count = 4
    return trainer


def test_seed_with_one_bit_error_passes_the_first_group_and_fails_the_second():
    words = prbs_words(30, 9)
    words[0] ^= 1 << 17
    trainer = kept_sums_trainer()
    trainer, trace = lock_run(words[:17], True, trainer=trainer)
    assert events(trace) == [(0, "seed"), (4, "confirm"), (8, "unconfirmed"), (9, "seed"),
                             (13, "confirm")]
    # the failed second group unseeds in the lock state and keeps the sums
    assert all(state == m.TRAIN_LOCK for _, state in trace)
    assert trainer.count == 4 and trainer.counts[9] == 4 and trainer.sums[9].tolist() == [120, -80]
    assert trainer.level_sums == [12, 360] and trainer.lock_words == 17
    assert not trainer.failed
    _, trace = lock_run(words[17:21], True, trainer=trainer)
    assert events(trace) == [(0, "lock")]
    assert trainer.state == m.TRAIN_ACCUMULATE and trainer.count == 7
    assert trainer.level_sums == [12 + 3 * 3, 360 + 3 * 90]


def test_same_seed_error_locks_falsely_in_continuous_mode_and_clears():
    words = prbs_words(30, 9)
    words[0] ^= 1 << 17
    trainer = kept_sums_trainer()
    trainer, trace = lock_run(words[:10], False, trainer=trainer)
    assert events(trace) == [(0, "seed"), (4, "lock"), (8, "fail"), (9, "seed")]
    assert trainer.count == 0 and not trainer.counts.any() and trainer.level_sums == [0, 0]


@pytest.mark.parametrize("between", ["pause", "unusable"])
@pytest.mark.parametrize("cut", [2, 5, 7])
def test_pause_or_unusable_word_in_either_group_restarts_with_a_first_group(between, cut):
    # word 2 lies in the first group, word 5 is the first after the confirm
    # and word 7 lies inside the second group
    words = prbs_words(40, 39)
    trainer = kept_sums_trainer()
    pauses, unusable = ((cut,), ()) if between == "pause" else ((), (cut,))
    restart = cut + 1
    _, before = lock_run(words[:restart + 8], True, trainer=trainer, pauses=pauses,
                         unusable=unusable)
    assert [item for item in events(before) if item[0] >= restart] \
        == [(restart, "seed"), (restart + 4, "confirm")]
    assert all(state == m.TRAIN_LOCK for _, state in before)
    assert trainer.count == 4 and trainer.counts[9] == 4
    assert trainer.lock_words == restart + 8 - (between == "pause")
    _, after = lock_run(words[restart + 8:], True, trainer=trainer)
    assert events(after)[0] == (0, "lock")
    assert trainer.count == 4 + len(words) - (restart + 9)


@pytest.mark.parametrize("timeout, state", [(9, m.TRAIN_ACCUMULATE), (8, m.TRAIN_IDLE)])
def test_second_group_words_count_towards_the_timeout(timeout, state):
    words = prbs_words(10, 41)
    trainer, trace = lock_run(words[:9], True, dict(TRAIN_FIELDS, train_timeout=timeout))
    assert trainer.state == state
    assert trainer.failed == (state == m.TRAIN_IDLE)


def test_monitor_checker_locks_on_one_group_in_burst_mode():
    words = prbs_words(8, 43)
    monitor = m.Monitor()
    fields = dict(TRAIN_FIELDS, mon_window=64)
    locked = []
    for word in words:
        monitor.word(word, False, 0, 1023, fields)
        locked.append(monitor.checker.locked)
    assert locked == [False] * 4 + [True] * 4


def burst_lock_events(burst_ctrl):
    """Trainer and monitor checker events, by the cycle in which each word
    is applied, of a line decoded exactly with the reset table: a flagged
    burst of profile 3 in burst mode, or the same words with burst mode
    off. A COMMIT with the RETRAIN sets ACQUIRED, so that the monitor
    checks the words after its swap."""
    d = started(burst_ctrl)
    d.announce(3)
    d.idle(m.BURST_LEAD)
    bits = ls.prbs31_line(100 * m.SYMBOLS, 45)
    codes = list(ls.samples_to_codes(ls.matched_samples(bits)))
    seen = {"trainer": [], "monitor": []}
    model = d.model
    for name, checker in (("trainer", model.trainer.checker), ("monitor", model.monitor.checker)):
        def spy(*args, check=checker.check, name=name, **kwargs):
            event, errors = check(*args, **kwargs)
            if event is not None:
                seen[name].append((model.cycle, event))
            return event, errors
        checker.check = spy
    d.stream(6, codes[:6], flags=(0,))
    d.write(d.now + 2, m.ADDR_CTRL, ENABLE | RETRAIN | COMMIT)
    d.stream(94, codes[6:], flags=())
    d.idle(80)
    return seen, d


@pytest.mark.parametrize("burst_ctrl", [BURST_ON, 0])
def test_model_confirms_a_lock_only_for_words_accepted_in_burst_mode(burst_ctrl):
    seen, d = burst_lock_events(burst_ctrl)
    trained = [event for _, event in seen["trainer"]]
    expected = ["seed", "confirm", "lock"] if burst_ctrl else ["seed", "lock"]
    assert trained == expected
    cycles = [cycle for cycle, _ in seen["trainer"]]
    assert cycles[-1] - cycles[0] == (2 if burst_ctrl else 1) * TRAIN_FIELDS["check_words"]
    locked = [c for c in range(d.now) if d.status(c) >> m.STATUS_TRAIN_LOCKED & 1]
    assert locked and locked[0] == cycles[-1] + 1
    monitored = [event for _, event in seen["monitor"]]
    assert monitored[:2] == ["seed", "lock"] and "confirm" not in monitored
    assert seen["monitor"][1][0] - seen["monitor"][0][0] == TRAIN_FIELDS["check_words"]


# =============================================================================
# Divide, install request and install
# =============================================================================


def test_divide_starts_in_the_first_cycle_of_the_load_state_and_completes_later():
    d = started()
    d.idle(2)
    trainer = d.model.trainer
    trainer.state = m.TRAIN_LOAD
    trainer.profile = None
    trainer.divide_due = d.now + 1
    start = d.now + 1
    d.idle(m.DIVIDE_CYCLES + 4)
    assert trainer.result is not None and trainer.result.complete == start + m.DIVIDE_CYCLES
    assert not any(d.status(c) & (PEND_LOAD | BUSY) for c in range(start, start + m.DIVIDE_CYCLES))
    assert d.status(start + m.DIVIDE_CYCLES) & PEND_LOAD
    assert d.status(start + m.DIVIDE_CYCLES + 1) & BUSY


def test_first_divide_takes_the_l_of_the_word_that_completes_the_count():
    d = started()
    d.idle(2)
    trainer = d.model.trainer
    trainer.state = m.TRAIN_LOAD
    trainer.divide_due = d.now + 1
    trainer.divide_memory = 3
    d.idle(2)
    assert d.model.banks[d.model.active].memory == m.L_MAX
    assert (trainer.result.mode, trainer.result.memory) == (m.MODE_NRZ, 3)


def test_buffer_of_another_l_is_divided_again_at_the_active_l():
    d = BurstDriver()
    d.reset()
    d.write(d.now + 2, m.ADDR_CTRL, ENABLE)
    d.write(d.now + 5, m.ADDR_L_NEXT, 3)
    d.write(d.now + 8, m.ADDR_CTRL, ENABLE | L_CHANGE)
    d.idle(m.L_CHANGE_BOUND + 12)
    complete_buffer(d.model, None, d.now + 1)
    d.model.trainer.result.memory = m.L_MAX
    x = d.now + 1
    d.idle(4)
    result = d.model.trainer.result
    assert (result.memory, result.complete) == (3, x + m.DIVIDE_CYCLES)
    assert not any(d.status(c) & PEND_LOAD for c in range(x - 1, d.now))
    d.idle(m.DIVIDE_CYCLES)
    assert d.status(x + m.DIVIDE_CYCLES) & PEND_LOAD
    assert d.model.banks[d.model.active].memory == 3


def test_buffer_of_another_l_waits_for_the_run_profile_before_its_new_divide():
    d = started()
    d.idle(2)
    complete_buffer(d.model, 5, d.now + 1)
    d.model.trainer.result.memory = 3
    d.idle(10)
    assert d.model.trainer.result.memory == 3
    assert not any(d.status(c) & PEND_LOAD for c in range(d.now - 10, d.now))


def test_install_writes_and_swaps_in_its_serve_cycle():
    d = started()
    d.write(d.now + 2, m.ADDR_SHADOW_TABLE + 4 * 40, 0x00210021)
    d.idle(4)
    model = d.model
    model.tracker.copy += 19
    complete_buffer(model, None, d.now + 1)
    s = d.now + 1
    active = model.banks[model.active].entries.copy()
    d.idle(m.INSTALL_BOUND + 4)
    status = [d.status(c) for c in range(s - 1, s + m.INSTALL_BOUND + 2)]
    assert status[1] & (PEND_LOAD | BUSY) == PEND_LOAD
    assert status[1] >> m.STATUS_STAGING & 1 and not status[2] >> m.STATUS_STAGING & 1
    assert status[2] >> m.STATUS_STAGING_LOST & 1 and status[2] & BUSY
    assert d.epoch(s) == 0 and d.epoch(s + 1) == 1
    assert status[2] >> m.STATUS_ACQUIRED & 1 and not status[1] >> m.STATUS_ACQUIRED & 1
    bank = model.banks[model.active]
    assert bank.entries[0].tolist() == [255, 255]
    assert np.array_equal(bank.entries[1:], active[1:])
    assert (bank.mean, bank.dev, bank.profile, bank.refined) == (5, 90, None, True)
    assert d.irq(s + m.INSTALL_BOUND) & 1 << m.IRQ_TRAIN_DONE
    assert not d.irq(s + m.INSTALL_BOUND - 1) & 1 << m.IRQ_TRAIN_DONE
    # the copies are set from the new bank, with the half step of burst mode
    expected = (bank.entries.astype(np.int64) << m.TRACK_FRACTION) + model._track_fraction()
    assert (model.tracker.copy == expected).all()
    assert model.trainer.state == m.TRAIN_IDLE and model.trainer.done


def test_retrain_during_the_divide_drops_the_buffer():
    d = started()
    d.idle(2)
    complete_buffer(d.model, None, d.now + 100)
    retrain = d.write(d.now + 2, m.ADDR_CTRL, ENABLE | RETRAIN)
    d.idle(120)
    q = retrain.complete_cycle + 1
    locked = [d.status(c) >> m.STATUS_TRAIN_LOCKED & 1 for c in (q, q + 1)]
    assert locked == [1, 0] and d.model.trainer.state == m.TRAIN_LOCK
    assert d.model.trainer.result is None
    assert not any(d.status(c) & (PEND_LOAD | BUSY) for c in range(q, d.now))


# =============================================================================
# Fitted bit
# =============================================================================


def fitted_bits(model):
    return [bank.fitted for bank in model.banks]


def test_fit_sets_and_every_switch_clears_the_fitted_bit():
    d = started(BURST_ON | LEVEL_ON, level_words=4)
    d.announce(2)
    d.idle(m.BURST_LEAD)
    flag = d.stream(200, split(40, -8), flags=(0,))
    t = flag + m.FLAG_ARRIVAL + m.COMMIT_BOUND
    swap = t + m.FIT_SWAP
    assert not d.burst_status(swap) & FITTED and d.burst_status(swap + 1) & FITTED
    words = {word.accept_cycle: word for word in d.model.words}
    first = min(c for c, word in words.items() if word.bank is not None and word.bank.fitted)
    assert words[first].release_cycle == swap + 2
    # a flag of the same profile is served without a swap and clears both
    d.announce(2)
    d.idle(2)
    again = d.stream(4, split(40, -8), flags=(0,))
    assert d.burst_status(again + m.FLAG_ARRIVAL) & FITTED
    assert not d.burst_status(again + m.FLAG_ARRIVAL + 1) & FITTED
    assert fitted_bits(d.model) == [False, False]
    # the fit of that burst sets it again, and a swapping switch clears it
    d.stream(m.FIT_BOUND + 4, split(40, -8), flags=())
    assert d.burst_status(d.now - 1) & FITTED
    d.announce(1)
    d.idle(m.BURST_LEAD)
    other = d.stream(8, split(40, -8), flags=(0,))
    assert not d.burst_status(other + m.FLAG_ARRIVAL + 1) & FITTED


def test_commit_takes_the_shadow_bit_and_l_change_keeps_the_active_one():
    d = started()
    model = d.model
    d.idle(2)
    model.banks[model.active].fitted = True
    model.banks[1 - model.active].fitted = False
    d.write(d.now + 2, m.ADDR_CTRL, ENABLE | COMMIT)
    d.idle(m.COMMIT_BOUND + 4)
    assert fitted_bits(model) == [False, False]
    model.banks[model.active].fitted = True
    d.write(d.now + 2, m.ADDR_L_NEXT, 4)
    d.write(d.now + 5, m.ADDR_CTRL, ENABLE | L_CHANGE)
    d.idle(m.L_CHANGE_BOUND + 6)
    assert fitted_bits(model) == [True, True]
    d.write(d.now + 2, m.ADDR_L_NEXT, 1 | m.MODE_PAM4 << m.L_NEXT_MODE)
    d.write(d.now + 5, m.ADDR_CTRL, ENABLE | L_CHANGE)
    d.idle(m.L_CHANGE_BOUND + 6)
    assert fitted_bits(model) == [False, False]


def test_install_keeps_and_a_same_cycle_switch_clears_the_fitted_bit():
    d = started()
    model = d.model
    d.idle(2)
    model.banks[model.active].fitted = True
    complete_buffer(model, None, d.now + 1)
    d.idle(m.INSTALL_BOUND + 4)
    assert model.banks[model.active].fitted and model.trainer.done

    # profile 2 active, then a flag of profile 2 arriving in the install's
    # serve cycle: both are served, and the new active bank's bit is clear
    d.announce(2)
    d.idle(m.BURST_LEAD)
    d.stream(m.COMMIT_BOUND + 4, flat(20), flags=(0,))
    model.banks[model.active].fitted = True
    d.announce(2)
    d.idle(2)
    arrival = d.now + m.FLAG_ARRIVAL
    complete_buffer(model, 2, arrival)
    flag = d.stream(4, flat(20), flags=(0,))
    d.idle(4)
    assert flag + m.FLAG_ARRIVAL == arrival
    assert d.status(arrival) & PEND_LOAD and d.status(arrival + 1) & BUSY
    assert d.epoch(arrival + 1) == d.epoch(arrival) + 1
    assert not d.burst_status(arrival + 1) & FITTED and fitted_bits(model) == [False, False]


def test_host_load_clears_the_shadow_fitted_bit():
    d = started()
    model = d.model
    d.idle(2)
    for bank in model.banks:
        bank.fitted = True
    d.write(d.now + 2, m.ADDR_PROFILE_CMD, command(4, m.PROFILE_OP_LOAD))
    d.idle(m.PROFILE_LOAD_LAST + 4)
    assert model.banks[model.active].fitted and not model.banks[1 - model.active].fitted


# =============================================================================
# Last word, the pause before the fit and the monitor
# =============================================================================


def test_last_word_mark_follows_the_successor_flags():
    d = started()
    d.announce(2)
    d.idle(m.BURST_LEAD)
    first = d.stream(12, flat(20), flags=(0, 6), los=(10,))
    d.idle(m.HOLD_MAX + 4)
    d.stream(3, flat(20), flags=())
    d.idle(m.HOLD_MAX + 4)
    words = {word.accept_cycle: word for word in d.model.words}
    marked = [cycle - first for cycle, word in sorted(words.items()) if word.last]
    # before the second flag, before the LOS word, and the LOS word before
    # another word of the stream is not LOS or flagged; hold-limit releases
    # are never last
    assert marked == [5, 9]


def test_words_before_a_los_word_are_marked_with_burst_mode_off():
    d = BurstDriver()
    d.reset()
    d.write(d.now + 2, m.ADDR_CTRL, ENABLE)
    d.idle(4)
    d.stream(6, flat(20), flags=(), los=(3,))
    d.idle(60)
    words = [word for word in d.model.words]
    assert [word.last for word in words] == [False, False, True, False, False, False]
    assert not words[2].burst_mode


def run_monitor_word(unchecked, squelched=False):
    monitor = m.Monitor()
    monitor.checker.state = m.CHECK_LOCKED
    fields = {"check_words": 4, "err_max": 128, "min_ones": 128, "mon_window": 2}
    monitor.quality_sum = 10
    monitor.window_words = 1
    lost = monitor.word(0, squelched, 1023, 1023, fields, True, unchecked)
    return monitor, lost


def test_monitor_leaves_a_last_word_unchecked_and_takes_its_tap_metric():
    monitor, lost = run_monitor_word(True)
    assert not lost and monitor.checker.state == m.CHECK_UNSEEDED
    assert monitor.counters["bits"] == 0 and monitor.counters["errors"] == 0
    assert monitor.counters["losses"] == 0 and monitor.counters["squelched"] == 0
    assert monitor.quality == 1033 and monitor.counters["saturated"] == 1
    checked, _ = run_monitor_word(False)
    assert checked.counters["bits"] == m.SYMBOLS
    squelched, _ = run_monitor_word(True, squelched=True)
    assert squelched.counters["squelched"] == 1 and squelched.quality == 0


@pytest.mark.parametrize("burst", [BURST_ON, 0])
def test_monitor_skips_last_words_accepted_in_burst_mode_only(burst):
    d = started(burst)
    seen = []
    word = d.model.monitor.word

    def spy(*args):
        seen.append(args[6])
        return word(*args)

    d.model.monitor.word = spy
    d.announce(2)
    d.idle(m.BURST_LEAD)
    d.stream(10, flat(20), flags=(0,), los=(6,))
    d.idle(80)
    assert len(seen) == 10 and seen == [bool(burst) and index == 5 for index in range(10)]


@FULL
@pytest.mark.parametrize("level, pauses", [(1, True), (0, False)])
def test_unfitted_word_of_the_run_profile_pauses_only_with_level_set(level, pauses):
    d = started(BURST_ON | level << m.BURST_CTRL_LEVEL, level_words=64)
    d.write(d.now + 2, m.ADDR_TRAIN_TIMEOUT, 20)
    d.announce(2)
    d.idle(m.BURST_LEAD)
    flag = d.stream(4, flat(20), flags=(0,))
    retrain = d.write(d.now + 2, m.ADDR_CTRL, ENABLE | RETRAIN)
    d.stream(60, flat(20), flags=())
    d.idle(20)
    q = retrain.complete_cycle + 1
    assert d.model.trainer.profile == 2 and q > flag
    # with LEVEL set no word is fitted yet, so none counts towards the
    # timeout; with it clear the words count and time the lock out
    failed = any(d.irq(c) & 1 << m.IRQ_TRAIN_FAIL for c in range(q, d.now))
    assert failed != pauses


@FULL
def test_level_is_read_by_the_trainer_in_the_output_cycle():
    d = started(BURST_ON | LEVEL_ON, level_words=64)
    d.write(d.now + 2, m.ADDR_TRAIN_TIMEOUT, 20)
    d.announce(2)
    d.idle(m.BURST_LEAD)
    d.stream(4, flat(20), flags=(0,))
    retrain = d.write(d.now + 2, m.ADDR_CTRL, ENABLE | RETRAIN)
    d.stream(8, flat(20), flags=())
    first = d.now
    clear = d.write(first + m.LATENCY + 1, m.ADDR_BURST_CTRL, BURST_ON | 64 << m.BURST_CTRL_LEVEL_WORDS)
    d.stream(60, flat(20), flags=())
    d.idle(20)
    w = clear.complete_cycle
    words = [word for word in d.model.words if word.output_cycle is not None]
    assert all(word.level_on == (word.output_cycle <= w) for word in words
               if word.output_cycle > retrain.complete_cycle)
