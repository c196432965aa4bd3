# =============================================================================
# test_burst_preamble.py : burst preamble, edges and nominal level
# =============================================================================

import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import channel  # noqa: E402
import eru_model as m  # noqa: E402

NRZ = channel.Transmitter(length_km=12.0, mode="nrz", memory=5)
PAM4 = channel.Transmitter(length_km=12.0, mode="pam4", memory=2)
LEVEL_WORDS = 16


def windows(values, width, base):
    """Value of every cyclic window of a periodic sequence."""
    period = len(values)
    index = (np.arange(period)[:, None] + np.arange(width)[None, :]) % period
    return (values[index] * base ** np.arange(width)[::-1]).sum(axis=1)


def prbs31_holds(bits):
    bits = np.asarray(bits, dtype=np.int64)
    return bool(np.all(bits[31:] == bits[:-31] ^ bits[3:-28]))


def preamble_stream(source, bursts, **options):
    return channel.burst_stream([source], bursts, guard_words=2, preamble_words=LEVEL_WORDS + 1,
                                preamble=True, nominal_db=channel.NOMINAL_DB, **options)


def measured(stream, burst=0):
    first = stream.starts[burst] + 1
    words = stream.codes[first:first + LEVEL_WORDS]
    return m.level_measure([m.correct_samples(word, 0, 0, 63)[0] for word in words])


def test_nrz_preamble_holds_every_pattern_once():
    bits = channel.preamble_bits("nrz", channel.PREAMBLE_SYMBOLS).astype(np.int64)
    assert sorted(windows(bits, 7, 2).tolist()) == list(range(128))
    assert bits.sum() == 64


def test_pam4_preamble_holds_every_level_pattern_once():
    bits = channel.preamble_bits("pam4", channel.PREAMBLE_SYMBOLS)
    levels = channel.pam4_levels(bits)
    assert sorted(windows(levels, 3, 4).tolist()) == list(range(64))
    assert np.bincount(levels).tolist() == [16] * 4


def test_preamble_repeats_from_its_phase():
    long = channel.preamble_bits("nrz", 3 * channel.PREAMBLE_SYMBOLS)
    assert np.array_equal(long[:128], long[128:256])
    assert np.array_equal(channel.preamble_bits("nrz", 50, phase=37), long[37:87])


@pytest.mark.parametrize("source", [NRZ, PAM4], ids=["nrz", "pam4"])
def test_burst_inside_words_carries_preamble_then_prbs31(source):
    stream = preamble_stream(source, [channel.Burst(0, 30, start=42, end=86)], seed=3)
    first = stream.starts[0]
    lit = stream.lit[first:first + 30].reshape(-1)
    assert not lit[:42].any() and lit[42:29 * 128 + 86].all() and not lit[29 * 128 + 86:].any()
    assert not stream.lit[stream.los].any()
    bits = stream.bits[first:first + 30].reshape(-1)
    split = (LEVEL_WORDS + 1) * 128
    assert np.array_equal(bits[42:split], channel.preamble_bits(source.mode, split - 42))
    assert prbs31_holds(bits[split:29 * 128 + 86])
    assert not bits[~lit].any()
    assert stream.burst.tolist().count(True) == 1 and stream.burst[first]
    assert stream.bursts[0].gain_db == source.gain_db and stream.bursts[0].end == 86


@pytest.mark.parametrize("source", [NRZ, PAM4], ids=["nrz", "pam4"])
def test_measurement_does_not_depend_on_the_first_symbol(source):
    levels = {measured(preamble_stream(source, [channel.Burst(0, 20, start=start)], seed=5))
              for start in (0, 2, 64, 126)}
    assert len(levels) == 1


def test_dark_symbols_sit_below_the_space_level():
    stream = preamble_stream(NRZ, [channel.Burst(0, 20, start=64, end=64)], seed=6)
    first = stream.starts[0]
    dark = stream.codes[first][:100]
    data = stream.codes[first + 5:first + 19].reshape(-1)
    assert dark.max() - dark.min() <= 1
    assert dark.max() < np.percentile(data, 2)
    assert abs(int(stream.codes[stream.los][0, 0]) - int(dark[0])) <= 1


def test_nominal_level_and_burst_level_about_it():
    nominal = channel.AGC_MEAN_ABS_DEVIATION * 10.0 ** (channel.NOMINAL_DB / 20.0)
    bursts = [channel.Burst(0, 120), channel.Burst(0, 120, gain_db=-3.0, offset=-8.0)]
    stream = preamble_stream(NRZ, bursts, seed=7)
    for index, (gain_db, offset) in enumerate(((0.0, 0.0), (-3.0, -8.0))):
        first = stream.starts[index] + LEVEL_WORDS + 1
        codes = stream.codes[first:first + 100].astype(np.float64)
        deviation = np.abs(codes - codes.mean()).mean()
        assert abs(deviation / (nominal * 10.0 ** (gain_db / 20.0)) - 1.0) < 0.05
        assert abs(codes.mean() - (channel.ADC_MID + offset)) < 1.5


def test_front_end_does_not_follow_the_data():
    first = preamble_stream(NRZ, [channel.Burst(0, 20)], seed=8)
    second = preamble_stream(NRZ, [channel.Burst(0, 20)], seed=9)
    assert measured(first) == measured(second)
    assert not np.array_equal(first.bits, second.bits)


def test_pam4_edges_on_whole_symbols():
    with pytest.raises(ValueError):
        preamble_stream(PAM4, [channel.Burst(0, 20, start=3)])
    with pytest.raises(ValueError):
        preamble_stream(NRZ, [channel.Burst(0, 1, start=80, end=80)])
