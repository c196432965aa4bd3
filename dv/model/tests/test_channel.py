# =============================================================================
# test_channel.py : channel model and PRBS31 checks
# =============================================================================

import hashlib
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import channel  # noqa: E402
import float_mlse  # noqa: E402

PRBS31_PERIOD = 2 ** 31 - 1

# =============================================================================
# PRBS31
# =============================================================================


def serial_prbs31(state_bits, count):
    """Bit-serial shift register, taps 31 and 28, oldest bit out first."""
    register = list(state_bits)
    out = []
    for _ in range(count):
        out.append(register[0])
        register = register[1:] + [register[-31] ^ register[-28]]
    return out


def gf2_mod(value, modulus):
    width = modulus.bit_length()
    while value.bit_length() >= width:
        value ^= modulus << (value.bit_length() - width)
    return value


def gf2_power_of_x(exponent, modulus):
    result, base = 1, 2
    while exponent:
        if exponent & 1:
            result = gf2_mod(_gf2_multiply(result, base), modulus)
        base = gf2_mod(_gf2_multiply(base, base), modulus)
        exponent >>= 1
    return result


def _gf2_multiply(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        a <<= 1
        b >>= 1
    return product


def test_prbs31_matches_serial_register():
    rng = np.random.default_rng(3)
    state = channel.prbs31_state(rng)
    bits = channel.prbs31(4000, state)
    assert bits.tolist() == serial_prbs31(state.tolist(), 4000)


def test_prbs31_recurrence_and_distinct_states():
    state = channel.prbs31_state(np.random.default_rng(6))
    bits = channel.prbs31(2 ** 17, state).astype(np.int64)
    assert np.array_equal(bits[31:], bits[3:-28] ^ bits[:-31])

    # every 31-bit window inside one period is a distinct nonzero state
    windows = np.zeros(len(bits) - 30, dtype=np.int64)
    for offset in range(31):
        windows = (windows << 1) | bits[offset:offset + len(windows)]
    assert np.count_nonzero(windows == 0) == 0
    assert len(np.unique(windows)) == len(windows)

    # roughly balanced
    assert abs(bits.mean() - 0.5) < 0.01


def test_prbs31_polynomial_period():
    # s(i+31) = s(i+3) + s(i) has characteristic x^31 + x^3 + 1, the
    # reciprocal of x^31 + x^28 + 1. Its order divides the prime 2^31 - 1
    # and is not 1, so the period is exactly 2^31 - 1.
    modulus = (1 << 31) | (1 << 3) | 1
    assert gf2_power_of_x(PRBS31_PERIOD, modulus) == 1
    assert gf2_power_of_x(1, modulus) != 1


def test_prbs31_refuses_zero_state():
    try:
        channel.prbs31(100, np.zeros(31, dtype=np.uint8))
    except ValueError:
        return
    raise AssertionError("all-zero state accepted")


# =============================================================================
# Channel
# =============================================================================


def test_back_to_back_is_error_free():
    config = channel.ChannelConfig(length_km=0.0, snr_db=None, source="random")
    bits, codes = channel.simulate(2 ** 14, config, seed=5)
    samples = codes.astype(np.float64) - channel.ADC_MID
    threshold = float_mlse.threshold_decisions(samples, phase=channel.CENTRE_PHASE)
    assert float_mlse.count_errors(bits, threshold, 0, 16, len(bits) - 16) == (0, len(bits) - 32)
    for memory, delay in ((3, 1), (5, 2)):
        decisions = float_mlse.equalize(bits, samples, memory, delay, 2 ** 12)
        errors, compared = float_mlse.count_errors(bits, decisions, delay, 16, len(bits) - 16)
        assert errors == 0 and compared > 16000


def test_adc_format_and_agc():
    config = channel.case_config(channel.FIBER_LENGTHS_KM[0], "mid")
    bits, codes = channel.simulate(2 ** 14, config, seed=2)
    assert codes.dtype == np.uint8 and codes.shape == (2 * len(bits),)
    assert codes.max() <= channel.ADC_MAX
    assert abs(codes.mean() - channel.ADC_MID) < 4.0

    # without clipping the AGC lands exactly on its targets
    rng = np.random.default_rng(2)
    analog = 3.0 + 0.5 * rng.integers(0, 2, size=10000) + 0.01 * rng.standard_normal(10000)
    codes = channel.agc_adc(analog).astype(np.float64)
    assert 0 < codes.min() and codes.max() < channel.ADC_MAX
    assert abs(codes.mean() - channel.ADC_MID) < 0.05
    assert abs(np.abs(codes - channel.ADC_MID).mean() - channel.AGC_MEAN_ABS_DEVIATION) < 0.3


def test_nrz_runs_keep_their_samples():
    # digests of bits and codes from the NRZ-only channel, so that the PAM4
    # line leaves every NRZ seed as it was
    runs = {(12.0, "mid", False, 9): "f0178205414caa2677560ffd1ed71f87a6ba7bd4edc9aa908e91135db78b1c1d",
            (15.0, "dirty", True, 4): "efc18f92eb6fdc7c003a12413eb284addc4acf1a3998739188b22e1957a222d5"}
    for (length_km, level, pmd, seed), digest in runs.items():
        config = channel.case_config(length_km, level, pmd=pmd)
        assert config.mode == "nrz"
        bits, codes = channel.simulate(4096, config, seed)
        assert hashlib.sha256(bits.tobytes() + codes.tobytes()).hexdigest() == digest


def test_seeded_runs_repeat():
    config = channel.case_config(channel.FIBER_LENGTHS_KM[1], "dirty")
    first = channel.simulate(4096, config, seed=9)
    second = channel.simulate(4096, config, seed=9)
    other = channel.simulate(4096, config, seed=10)
    assert all(np.array_equal(a, b) for a, b in zip(first, second))
    assert not np.array_equal(first[1], other[1])


def test_sample_order_boundary_then_centre():
    config = channel.ChannelConfig(length_km=0.0)
    total, first = channel.record_layout(64)
    bits = np.zeros(total, dtype=np.uint8)
    bits[first + 20] = 1
    samples = channel.noiseless_samples(bits, 64, config)
    assert channel.CENTRE_PHASE == 1
    assert np.argmax(samples) == 41
    # boundaries either side of the pulse see nearly the same power, the
    # Bessel phase being linear only near DC
    assert abs(samples[42] - samples[40]) < 0.1 * samples[41]
    assert samples[40] < samples[41]


def test_dispersion_keeps_power():
    rng = np.random.default_rng(1)
    field = channel.modulate(rng.integers(0, 2, size=2048, dtype=np.uint8))
    short = np.abs(channel.fiber_and_filter(field, 0.0)) ** 2
    long = np.abs(channel.fiber_and_filter(field, channel.FIBER_LENGTHS_KM[1])) ** 2
    assert abs(short.mean() - long.mean()) < 1e-9 * short.mean()
    assert np.abs(short - long).max() > 0.1


def test_fused_optical_path_matches_steps():
    rng = np.random.default_rng(7)
    for count in (1000, 1001):
        bits = rng.integers(0, 2, size=count, dtype=np.uint8)
        stepwise = channel.fiber_and_filter(channel.modulate(bits), 12.0)
        fused = channel.received_field(bits, 12.0)
        assert np.abs(stepwise - fused).max() < 1e-12


def test_pmd_one_symbol_delay_averages_neighbours():
    rng = np.random.default_rng(4)
    total, first = channel.record_layout(512)
    bits = rng.integers(0, 2, size=total, dtype=np.uint8)
    plain = channel.noiseless_samples(bits, 512, channel.ChannelConfig(length_km=4.0))
    split = channel.ChannelConfig(length_km=4.0, gamma=0.5,
                                  dgd_mean_ps=channel.SYMBOL_PERIOD_S * 1e12)
    delayed = channel.noiseless_samples(bits, 512, split)
    expected = 0.5 * (plain[2:] + plain[:-2])
    assert np.abs(delayed[2:] - expected).max() < 1e-6 * np.abs(plain).max()


def test_dgd_drift_profile():
    config = channel.ChannelConfig(gamma=0.5, dgd_mean_ps=6.0, dgd_depth_ps=4.0,
                                   dgd_period_symbols=1000)
    quarter = 250 * channel.FINE_SAMPLES
    profile = channel.dgd_profile(4 * quarter + 1, 0, config) * 1e12
    assert abs(profile[0] - 6.0) < 1e-9
    assert abs(profile[quarter] - 10.0) < 1e-9
    assert abs(profile[3 * quarter] - 2.0) < 1e-9


def test_noise_level_matches_snr():
    total, _ = channel.record_layout(2 ** 15)
    rng = np.random.default_rng(8)
    noise = channel.unit_noise_samples(total, 2 ** 15, rng)
    assert abs(noise.std() - 1.0) < 0.03
    assert abs(channel.noise_sigma(20.0) / channel.eye_amplitude() - 0.1) < 1e-12


def test_sample_files(tmp_path):
    arguments = [str(tmp_path), "--symbols", "300", "--seed", "4", "--name", "short",
                 "--length-km", "12", "--snr-db", "25"]
    assert channel.main(arguments) == 0
    codes = [int(line, 16) for line in (tmp_path / "short_adc.hex").read_text().split()]
    bits = [int(line) for line in (tmp_path / "short_bits.txt").read_text().split()]
    expected_bits, expected_codes = channel.simulate(
        300, channel.ChannelConfig(length_km=12.0, snr_db=25.0), seed=4)
    assert codes == expected_codes.tolist()
    assert bits == expected_bits.tolist()
    assert (tmp_path / "short.json").exists()


def test_power_split_drift_profile():
    config = channel.ChannelConfig(gamma=0.5, gamma_depth=0.25, gamma_period_symbols=1000)
    quarter = 250 * channel.FINE_SAMPLES
    profile = channel.gamma_profile(4 * quarter + 1, 0, config)
    assert abs(profile[0] - 0.75) < 1e-12
    assert abs(profile[quarter] - 0.5) < 1e-12
    assert abs(profile[2 * quarter] - 0.25) < 1e-12
    clipped = channel.ChannelConfig(gamma=0.9, gamma_depth=0.5, gamma_period_symbols=1000)
    assert channel.gamma_profile(4 * quarter, 0, clipped).max() == 1.0


def test_held_power_split_is_the_fixed_split():
    rng = np.random.default_rng(6)
    total, _ = channel.record_layout(400)
    bits = rng.integers(0, 2, size=total, dtype=np.uint8)
    fixed = channel.ChannelConfig(length_km=12.0, gamma=0.3, dgd_mean_ps=9.0)
    # a period so long that the cosine stays at 1 to double precision
    held = channel.ChannelConfig(length_km=12.0, gamma=0.1, gamma_depth=0.2,
                                 gamma_period_symbols=1e12, dgd_mean_ps=9.0)
    plain = channel.noiseless_samples(bits, 400, fixed)
    drifting = channel.noiseless_samples(bits, 400, held)
    assert np.abs(plain - drifting).max() < 1e-9


def test_drift_symbol_moves_the_window_along_the_drift():
    rng = np.random.default_rng(9)
    count, later = 2048, 1024
    total, first = channel.record_layout(count)
    bits = rng.integers(0, 2, size=total + later, dtype=np.uint8)
    drift = dict(length_km=12.0, gamma=0.5, gamma_depth=0.3, gamma_period_symbols=3000,
                 dgd_mean_ps=10.0, dgd_depth_ps=8.0, dgd_period_symbols=3000)
    whole = channel.noiseless_samples(bits[:total], count, channel.ChannelConfig(**drift))
    part = channel.noiseless_samples(bits[later:later + total], count,
                                     channel.ChannelConfig(drift_symbol=later, **drift))
    # symbols far from both records' ends see the same bits and drift
    overlap = slice(2 * 64, 2 * (count - later - 64))
    shifted = slice(2 * (later + 64), 2 * (count - 64))
    assert np.abs(whole[shifted] - part[overlap]).max() < 1e-6
    unshifted = channel.noiseless_samples(bits[later:later + total], count, channel.ChannelConfig(**drift))
    assert np.abs(whole[shifted] - unshifted[overlap]).max() > 1e-3
