# =============================================================================
# test_float_mlse.py : floating-point Viterbi checks
# =============================================================================

import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import channel  # noqa: E402
import float_mlse  # noqa: E402
import learn_table  # noqa: E402


def register_exchange_viterbi(samples, table, memory):
    """One symbol a step, survivors kept as bit lists, lowest index wins ties."""
    states = 2 ** memory
    metric = [0.0] * states
    survivor = [[] for _ in range(states)]
    for k in range(len(samples) // 2):
        x0, x1 = samples[2 * k], samples[2 * k + 1]
        new_metric, new_survivor = [], []
        for state in range(states):
            best, best_from = None, None
            for oldest in (0, 1):
                pattern = 2 * state + oldest
                previous = pattern % states
                value = metric[previous] + (x0 - table[pattern][0]) ** 2 + (x1 - table[pattern][1]) ** 2
                if best is None or value < best:
                    best, best_from = value, previous
            new_metric.append(best)
            new_survivor.append(survivor[best_from] + [state >> (memory - 1)])
        metric, survivor = new_metric, new_survivor
    return np.array(survivor[int(np.argmin(metric))], dtype=np.uint8)


def isi_samples(bits, table, memory, delay, noise, seed):
    pattern = learn_table.pattern_indices(bits, memory, delay, len(bits))
    pattern = np.where(pattern < 0, 0, pattern)
    rng = np.random.default_rng(seed)
    return (table[pattern] + noise * rng.standard_normal((len(bits), 2))).reshape(-1)


@pytest.mark.parametrize("memory", [2, 3, 4, 5])
def test_matches_register_exchange_reference(memory):
    rng = np.random.default_rng(memory)
    table = rng.normal(0.0, 20.0, size=(2 ** (memory + 1), 2))
    samples = rng.normal(0.0, 25.0, size=2 * 301)
    expected = register_exchange_viterbi(samples.tolist(), table.tolist(), memory)
    for step_bits in range(1, memory + 1):
        assert np.array_equal(float_mlse.viterbi(samples, table, memory, step_bits), expected)


def test_batch_equals_single_runs():
    rng = np.random.default_rng(21)
    tables = rng.normal(0.0, 20.0, size=(3, 16, 2))
    samples = rng.normal(0.0, 25.0, size=(3, 2 * 1000))
    batch = float_mlse.viterbi(samples, tables, 3)
    for index in range(3):
        assert np.array_equal(batch[index], float_mlse.viterbi(samples[index], tables[index], 3))


@pytest.mark.parametrize("memory", [2, 3, 5])
def test_known_isi_channel_decodes_every_delay(memory):
    rng = np.random.default_rng(30 + memory)
    bits = rng.integers(0, 2, size=20001).astype(np.uint8)
    table = rng.normal(0.0, 30.0, size=(2 ** (memory + 1), 2))
    for delay in range(memory + 1):
        samples = isi_samples(bits, table, memory, delay, 0.1, seed=delay)
        learned = float_mlse.representatives(bits, samples, memory, delay, slice(0, 5000))
        assert np.abs(learned - table).max() < 0.1
        decisions = float_mlse.equalize(bits, samples, memory, delay, 5000)
        # the samples of the first and last L symbols stand on made-up bits
        last = len(bits) - 2 * memory
        assert float_mlse.count_errors(bits, decisions, delay, memory, last) == (0, last - memory)


def test_threshold_fails_where_trellis_does_not():
    # the sample of symbol k is dominated by t(k-1), so a threshold on it
    # errs about half the time against t(k)
    rng = np.random.default_rng(40)
    bits = rng.integers(0, 2, size=20000).astype(np.uint8)
    pattern = np.arange(8)
    level = 40.0 * ((pattern >> 1) & 1) - 20.0 + 5.0 * (pattern >> 2) - 3.0 * (pattern & 1)
    table = np.stack([level, level + 1.0], axis=1)
    samples = isi_samples(bits, table, 2, 0, 1.0, seed=1)
    threshold = float_mlse.threshold_decisions(samples, 0)
    errors, compared = float_mlse.count_errors(bits, threshold, 0, 2, None)
    assert errors > 0.3 * compared
    decisions = float_mlse.equalize(bits, samples, 2, 0, 4000)
    assert float_mlse.count_errors(bits, decisions, 0, 2, None)[0] == 0


def test_count_errors_alignment():
    bits = np.array([0, 1, 1, 0, 1, 0, 0, 1], dtype=np.uint8)
    assert float_mlse.count_errors(bits, bits[2:].tolist() + [1, 1], 2) == (0, 6)
    assert float_mlse.count_errors(bits, bits, 1) == (5, 7)


def test_bad_memory_refused():
    with pytest.raises(ValueError):
        float_mlse.viterbi(np.zeros(20), np.zeros((128, 2)), 6)


# =============================================================================
# PAM4
# =============================================================================


def pam4_register_exchange(samples, table, memory):
    """One PAM4 symbol a step on samples 4m and 4m+2, survivors kept as value
    lists, lowest oldest value wins ties."""
    states = 4 ** memory
    metric = [0.0] * states
    survivor = [[] for _ in range(states)]
    for m in range(len(samples) // 4):
        x0, x1 = samples[4 * m], samples[4 * m + 2]
        new_metric, new_survivor = [], []
        for state in range(states):
            best, best_from = None, None
            for oldest in range(4):
                pattern = 4 * state + oldest
                previous = pattern % states
                value = metric[previous] + (x0 - table[pattern][0]) ** 2 + (x1 - table[pattern][1]) ** 2
                if best is None or value < best:
                    best, best_from = value, previous
            new_metric.append(best)
            new_survivor.append(survivor[best_from] + [state // 4 ** (memory - 1)])
        metric, survivor = new_metric, new_survivor
    values = survivor[int(np.argmin(metric))]
    bits = []
    for value in values:
        bits += [value & 1, value >> 1]
    return np.array(bits, dtype=np.uint8)


def pam4_isi_samples(bits, table, memory, delay, noise, seed):
    """Samples 4m and 4m+2 from the table entry of each symbol's pattern,
    the two unused samples random."""
    count = len(bits) // 2
    pattern = float_mlse.pam4_pattern_indices(bits, memory, delay, count)
    pattern = np.where(pattern < 0, 0, pattern)
    rng = np.random.default_rng(seed)
    samples = 50.0 * rng.standard_normal((count, 4))
    samples[:, 0::2] = table[pattern] + noise * rng.standard_normal((count, 2))
    return samples.reshape(-1)


@pytest.mark.parametrize("memory", [1, 2])
def test_pam4_matches_register_exchange_reference(memory):
    rng = np.random.default_rng(50 + memory)
    table = rng.normal(0.0, 20.0, size=(4 ** (memory + 1), 2))
    samples = rng.normal(0.0, 25.0, size=4 * 201)
    expected = pam4_register_exchange(samples.tolist(), table.tolist(), memory)
    assert np.array_equal(float_mlse.pam4_viterbi(samples, table, memory), expected)


def test_pam4_batch_equals_single_runs():
    rng = np.random.default_rng(52)
    tables = rng.normal(0.0, 20.0, size=(3, 64, 2))
    samples = rng.normal(0.0, 25.0, size=(3, 4 * 700))
    batch = float_mlse.pam4_viterbi(samples, tables, 2)
    for index in range(3):
        assert np.array_equal(batch[index], float_mlse.pam4_viterbi(samples[index], tables[index], 2))


def test_pam4_patterns_are_bit_patterns():
    # the PAM4 pattern of symbol m at delay d is the bit pattern of bit
    # 2m at memory 2L_p+1 and delay 2d+1
    bits = np.random.default_rng(53).integers(0, 2, size=600).astype(np.uint8)
    for memory in (1, 2):
        for delay in range(memory + 1):
            symbols = float_mlse.pam4_pattern_indices(bits, memory, delay, 300)
            positions = learn_table.pattern_indices(bits, 2 * memory + 1, 2 * delay + 1, 600)
            assert np.array_equal(symbols, positions[0::2])


@pytest.mark.parametrize("memory", [1, 2])
def test_pam4_known_isi_channel_decodes_every_delay(memory):
    rng = np.random.default_rng(60 + memory)
    bits = rng.integers(0, 2, size=30000).astype(np.uint8)
    table = rng.normal(0.0, 30.0, size=(4 ** (memory + 1), 2))
    for delay in range(memory + 1):
        samples = pam4_isi_samples(bits, table, memory, delay, 0.1, seed=delay)
        learned = float_mlse.pam4_representatives(bits, samples, memory, delay, slice(0, 8000))
        assert np.abs(learned - table).max() < 0.1
        decisions = float_mlse.pam4_equalize(bits, samples, memory, delay, 8000)
        # near both ends the patterns stand on made-up values
        first, last = 2 * memory, len(bits) - 8 * memory
        assert float_mlse.count_errors(bits, decisions, 2 * delay, first, last) == (0, last - first)


def test_pam4_clean_link_decodes_without_errors():
    config = channel.ChannelConfig(length_km=channel.FIBER_LENGTHS_KM[0], snr_db=None,
                                   source="random", mode="pam4")
    bits, codes = channel.simulate(2 ** 15, config, seed=11)
    samples = codes.astype(np.float64) - channel.ADC_MID
    for memory in (1, 2):
        decisions = float_mlse.pam4_equalize(bits, samples, memory, 1 if memory == 2 else 0, 4096)
        delay = 2 if memory == 2 else 0
        errors, compared = float_mlse.count_errors(bits, decisions, delay, 32, len(bits) - 32)
        assert errors == 0 and compared > 32000


def test_pam4_threshold_worse_than_trellis_on_dispersive_link():
    config = channel.case_config(channel.FIBER_LENGTHS_KM[1], "mid", mode="pam4")
    config.source = "random"
    bits, codes = channel.simulate(2 ** 16, config, seed=12)
    samples = codes.astype(np.float64) - channel.ADC_MID
    first, last = 2 ** 14, len(bits) - 32
    threshold = float_mlse.pam4_threshold_decisions(samples)
    threshold_errors, compared = float_mlse.count_errors(bits, threshold, 0, first, last)
    decisions = float_mlse.pam4_equalize(bits, samples, 2, 1, 2 ** 13)
    trellis_errors, _ = float_mlse.count_errors(bits, decisions, 2, first, last)
    assert threshold_errors > 0.01 * compared
    assert threshold_errors > 5 * max(trellis_errors, 1)


def test_pam4_threshold_follows_gray_levels():
    levels = np.array([-48.0, -16.0, 16.0, 48.0])
    samples = np.zeros((4, 4))
    samples[:, 2] = levels
    bits = float_mlse.pam4_threshold_decisions(samples.reshape(-1), levels)
    # levels 0, 1, 2 and 3 carry values 0, 1, 3 and 2, bit 2m+1 high
    assert bits.tolist() == [0, 0, 1, 0, 1, 1, 0, 1]


def test_pam4_bad_memory_refused():
    with pytest.raises(ValueError):
        float_mlse.pam4_viterbi(np.zeros(40), np.zeros((256, 2)), 3)
