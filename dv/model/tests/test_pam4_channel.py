# =============================================================================
# test_pam4_channel.py : PAM4 line and reset table checks
# =============================================================================

import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import channel  # noqa: E402
import eru_model as m  # noqa: E402
import float_mlse  # noqa: E402

# Lock is asked within 512 words, an eighth of the reset TRAIN_TIMEOUT, to
# keep the decode short.
TRAIN_TIMEOUT = 512
LOCK_STARTS   = (1, 301, 601)


def pam4_config(length_km=0.0, snr_db=None, **fields):
    return channel.ChannelConfig(length_km=length_km, snr_db=snr_db, mode="pam4", **fields)


# =============================================================================
# Symbols and levels
# =============================================================================


def test_gray_levels_of_each_value():
    # symbol m is bits 2m and 2m+1, bit 2m+1 high
    bits = np.array([0, 0, 1, 0, 0, 1, 1, 1], dtype=np.uint8)
    assert channel.pam4_values(bits).tolist() == [0, 1, 2, 3]
    assert channel.pam4_levels(bits).tolist() == [0, 1, 3, 2]
    rng = np.random.default_rng(1)
    record = rng.integers(0, 2, size=1000).astype(np.uint8)
    assert np.array_equal(channel.pam4_bits(channel.pam4_levels(record)), record)


def test_odd_record_refused():
    with pytest.raises(ValueError):
        channel.pam4_levels(np.zeros(7, dtype=np.uint8))
    with pytest.raises(ValueError):
        channel.simulate(1001, pam4_config(), seed=1)


def test_power_levels_equally_spaced_with_extinction():
    power = channel.pam4_power(np.arange(4))
    assert np.allclose(np.diff(power), (power[3] - power[0]) / 3, rtol=0, atol=1e-15)
    assert abs(10.0 * np.log10(power[3] / power[0]) - channel.EXTINCTION_RATIO_DB) < 1e-9
    assert power[3] == 1.0


def test_record_layout_holds_whole_symbols():
    for count in range(2, 400, 2):
        total, first = channel.record_layout(count, "pam4")
        assert total % 2 == 0 and first % 2 == 0 and total >= count + 2 * first


# =============================================================================
# Back to back
# =============================================================================


def test_settled_powers_after_detection():
    # long runs of each level settle on their optical power
    total, first = channel.record_layout(512, "pam4")
    levels = np.repeat(np.arange(4), total // 8)
    bits = channel.pam4_bits(levels)
    samples = channel.noiseless_samples(bits, 512, pam4_config())
    field = channel.received_pam4_field(bits, 0.0)
    power = np.abs(field) ** 2
    run = total // 8 * 2 * channel.FINE_SAMPLES
    for level in range(4):
        middle = power[level * run + run // 4:level * run + 3 * run // 4]
        assert np.abs(middle - channel.pam4_power(level)).max() < 1e-6
    assert samples.shape == (1024,)


def test_single_symbol_peaks_at_centre_sample():
    total, first = channel.record_layout(128, "pam4")
    levels = np.zeros(total // 2, dtype=np.int64)
    symbol = first // 2 + 20
    levels[symbol] = 3
    samples = channel.noiseless_samples(channel.pam4_bits(levels), 128, pam4_config())
    assert np.argmax(samples) == 4 * 20 + channel.PAM4_CENTRE_SAMPLE
    # the boundary samples either side see about half the step
    step = samples[4 * 20 + 2] - samples[0]
    for boundary in (4 * 20, 4 * 21):
        assert 0.3 * step < samples[boundary] - samples[0] < 0.7 * step


def test_back_to_back_centre_samples_error_free():
    bits, codes = channel.simulate(2 ** 14, pam4_config(source="random"), seed=5)
    centre = codes[channel.PAM4_CENTRE_SAMPLE::channel.PAM4_SAMPLES].astype(np.float64)
    levels = channel.pam4_levels(bits)
    means = np.array([centre[levels == level].mean() for level in range(4)])
    spacing = np.diff(means)
    assert np.abs(spacing - spacing.mean()).max() < 0.1 * spacing.mean()
    assert 0 < means[0] and means[3] < channel.ADC_MAX
    assert abs(means.mean() - channel.ADC_MID) < 0.1 * spacing.mean()
    samples = codes.astype(np.float64) - channel.ADC_MID
    decided = float_mlse.pam4_threshold_decisions(samples)
    assert float_mlse.count_errors(bits, decided, 0, 32, len(bits) - 32) == (0, len(bits) - 64)


def test_noise_keeps_the_outer_eye_reference():
    config = pam4_config(length_km=0.0, snr_db=20.0, source="random")
    bits, analog = channel.simulate_analog(2 ** 15, config, seed=8)
    _, clean = channel.simulate_analog(2 ** 15, pam4_config(source="random"), seed=8)
    noise = analog - clean
    assert abs(noise.std() / channel.noise_sigma(20.0) - 1.0) < 0.03
    assert np.array_equal(bits, channel.simulate(2 ** 15, config, seed=8)[0])


def test_seeded_runs_repeat_and_differ_from_nrz():
    config = channel.case_config(channel.FIBER_LENGTHS_KM[1], "dirty", mode="pam4")
    first = channel.simulate(4096, config, seed=9)
    second = channel.simulate(4096, config, seed=9)
    assert all(np.array_equal(a, b) for a, b in zip(first, second))
    nrz = channel.simulate(4096, channel.case_config(channel.FIBER_LENGTHS_KM[1], "dirty"), seed=9)
    assert np.array_equal(first[0], nrz[0])
    assert not np.array_equal(first[1], nrz[1])


# =============================================================================
# PMD and sample files
# =============================================================================


def test_pmd_one_bit_delay_averages_neighbours():
    rng = np.random.default_rng(4)
    total, _ = channel.record_layout(512, "pam4")
    bits = rng.integers(0, 2, size=total, dtype=np.uint8)
    plain = channel.noiseless_samples(bits, 512, pam4_config(length_km=4.0))
    split = pam4_config(length_km=4.0, gamma=0.5, dgd_mean_ps=channel.SYMBOL_PERIOD_S * 1e12)
    delayed = channel.noiseless_samples(bits, 512, split)
    expected = 0.5 * (plain[2:] + plain[:-2])
    assert np.abs(delayed[2:] - expected).max() < 1e-6 * np.abs(plain).max()


def test_pmd_drift_moves_the_samples():
    config = channel.case_config(channel.FIBER_LENGTHS_KM[0], "mid", pmd=True, mode="pam4")
    config.snr_db = None
    config.dgd_period_symbols = 4096
    fixed = channel.case_config(channel.FIBER_LENGTHS_KM[0], "mid", pmd=True, mode="pam4")
    fixed.snr_db = None
    fixed.dgd_depth_ps = 0.0
    _, drifting = channel.simulate_analog(4096, config, seed=6)
    _, steady = channel.simulate_analog(4096, fixed, seed=6)
    # the drift starts at the mean DGD and is largest a quarter period later
    assert np.abs(drifting[:64] - steady[:64]).max() < 0.02 * np.abs(steady).max()
    assert np.abs(drifting[1900:2200] - steady[1900:2200]).max() > 0.02 * np.abs(steady).max()


def test_sample_files(tmp_path):
    arguments = [str(tmp_path), "--symbols", "600", "--seed", "4", "--name", "short",
                 "--length-km", "12", "--snr-db", "25", "--mode", "pam4"]
    assert channel.main(arguments) == 0
    codes = [int(line, 16) for line in (tmp_path / "short_adc.hex").read_text().split()]
    bits = [int(line) for line in (tmp_path / "short_bits.txt").read_text().split()]
    expected_bits, expected_codes = channel.simulate(
        600, pam4_config(length_km=12.0, snr_db=25.0), seed=4)
    assert codes == expected_codes.tolist()
    assert bits == expected_bits.tolist()
    assert '"mode": "pam4"' in (tmp_path / "short.json").read_text()


# =============================================================================
# Reset tables
# =============================================================================


def test_reset_tables_follow_the_gray_key():
    pattern = np.arange(m.PATTERNS)
    gray = lambda value: value ^ (value >> 1)  # noqa: E731
    newest, previous = gray((pattern >> 4) & 3), gray((pattern >> 2) & 3)
    longest = np.stack([-192 + 64 * (newest + previous), -192 + 128 * newest], axis=1)
    assert np.array_equal(m.reset_table(m.MODE_PAM4, 2), longest)
    shorter = longest.copy()
    newest, previous = gray((pattern[:16] >> 2) & 3), gray(pattern[:16] & 3)
    shorter[:16] = np.stack([-192 + 64 * (newest + previous), -192 + 128 * newest], axis=1)
    assert np.array_equal(m.reset_table(m.MODE_PAM4, 1), shorter)


@pytest.mark.parametrize("length_km", channel.FIBER_LENGTHS_KM)
@pytest.mark.parametrize("level", channel.NOISE_LEVELS)
def test_reset_table_decisions_lock(length_km, level):
    """Raw decisions from R(PAM4, 2) and R(PAM4, 1) lock the trainer's
    checker at the default TRAIN_LOCK within TRAIN_TIMEOUT words, from each
    of three starts on one line."""
    words = LOCK_STARTS[-1] + TRAIN_TIMEOUT + 1
    config = channel.case_config(length_km, level, mode="pam4")
    bits, codes = channel.simulate(words * m.SYMBOLS, config, seed=int(length_km) * 10 + 3)
    late = []
    for memory in (2, 1):
        decisions = m.decode_stream(codes, m.reset_table(m.MODE_PAM4, memory), memory,
                                    mode=m.MODE_PAM4).reshape(words, m.SYMBOLS)
        data = [m.bits_to_int(word) for word in decisions]
        for start in LOCK_STARTS:
            index = m.trainer_lock_index(data[start:], [()] * (words - start), timeout=TRAIN_TIMEOUT)
            if index is None:
                late.append(f"L_p={memory} from word {start}")
    assert not late, f"no lock within {TRAIN_TIMEOUT} words: {', '.join(late)}"
