# =============================================================================
# test_drift.py : tap channel and tracker schedule of the drift study
# =============================================================================

import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import channel  # noqa: E402
import drift  # noqa: E402
import eru_model as m  # noqa: E402
import gen_cases as g  # noqa: E402
import learn_table  # noqa: E402
import tracking_ber  # noqa: E402

# =============================================================================
# Tap channel
# =============================================================================


def test_tap_samples_match_the_full_channel():
    line = drift.Drift(12.0, 25.7, 2 ** 13)
    count = 6000
    total, guard = channel.record_layout(count)
    bits = channel.prbs31(total, channel.prbs31_state(np.random.default_rng(3)))
    full = channel.noiseless_samples(bits, count, line.config(0)).reshape(count, m.PHASES)
    symbols = np.arange(64, count - 64, 5)
    dgd, gamma = line.state(symbols + 0.25)
    taps = drift.TapChannel(12.0, line.dgd_mean_ps + line.dgd_depth_ps)
    sparse = taps.samples(bits, symbols + guard, dgd, gamma)
    assert np.abs(sparse - full[symbols]).max() < 1e-3 * channel.eye_amplitude()

    # the drift matters at this scale
    still = taps.samples(bits, symbols + guard, np.full(len(symbols), 10.0), 0.5)
    assert np.abs(still - full[symbols]).max() > 0.05 * channel.eye_amplitude()


def test_tap_noise_has_the_channel_correlation():
    count = 2 ** 16
    total, _ = channel.record_layout(count)
    noise = channel.unit_noise_samples(total, count, np.random.default_rng(5)).reshape(count, 2)
    measured = np.corrcoef(noise[:, 0], noise[:, 1])[0, 1]
    assert abs(measured - drift.noise_correlation()) < 0.02
    pairs = drift.tap_noise(count, 1.0, np.random.default_rng(6))
    assert abs(np.corrcoef(pairs[:, 0], pairs[:, 1])[0, 1] - measured) < 0.02
    assert abs(pairs.std() - 1.0) < 0.02


def test_tap_patterns_follow_the_learned_table_convention():
    bits = np.random.default_rng(2).integers(0, 2, size=500, dtype=np.uint8)
    symbols = np.arange(10, 480, 7)
    expected = learn_table.pattern_indices(bits, m.L_MAX, drift.DELAY, 500)[symbols]
    assert (drift.tap_patterns(bits, symbols) == expected).all()


# =============================================================================
# Tracker schedule against the block model
# =============================================================================


@pytest.mark.parametrize("shift, interval", [(4, 128), (3, 64), (5, 43)])
def test_schedule_matches_the_block_model(shift, interval):
    words = 700
    line = g.Line(words, 12.0, "clean", 5)
    table = line.table(200)
    output, case = tracking_ber.run(line, table, words, True, shift, interval)

    # TRACK_ENABLE falls with the CTRL write that ends the stream
    cleared = max(index for index, cycle in enumerate(case.cycles)
                  if cycle.apb is not None and cycle.apb.write and cycle.apb.address == m.ADDR_CTRL) + 1
    patterns, samples, previous = [], [], 0
    for index, word in enumerate(output):
        position = index % m.SYMBOLS
        patterns.append(m.window_pattern(word.raw, previous, position))
        previous = word.raw
        start = index * m.SAMPLES + m.PHASES * position
        samples.append(drift.signed_samples(line.codes[start:start + m.PHASES]))
    used = [not word.squelch and word.cycle <= cleared for word in output]
    run = drift.track(table, np.array(patterns), np.array(samples), shift, interval, used=used)

    # the bring-up commit gave epoch 1
    epochs = np.array([word.epoch for word in output])
    assert (epochs == (run.table_index(np.arange(len(output))) + 1) % m.EPOCHS).all()
    assert len(run.tables) > 4
    assert (case.active_table() == run.tables[run.table_index(len(output) - 1)]).all()
    shadow = np.array([[m.signed(case.peek(m.ADDR_SHADOW_TABLE + 4 * p) >> (16 * phase), 16)
                        for phase in range(m.PHASES)] for p in range(m.PATTERNS)])
    assert (shadow == run.shadow).all()
    assert (run.shadow != table).any()


def test_no_update_is_applied_between_a_commit_and_the_unlock():
    table = np.zeros((m.PATTERNS, m.PHASES), dtype=np.int64)
    words = 300
    patterns = np.arange(words) % m.PATTERNS
    samples = np.full((words, 2), 40)
    run = drift.track(table, patterns, samples, 1, 100)
    assert list(run.first_word) == [0, 99 + 41, 199 + 41, 299 + 41]

    # words 100 to 141 and 200 to 241 fall in a serve or a locked shadow
    assert run.applied == words - 2 * 42
    assert (run.tables[1][:36] == 120).all() and (run.tables[1][36:] == 80).all()
