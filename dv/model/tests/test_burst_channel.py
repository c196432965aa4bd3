# =============================================================================
# test_burst_channel.py : burst source of the channel model
# =============================================================================

import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import channel  # noqa: E402
import eru_model as m  # noqa: E402

TRANSMITTERS = [
    channel.Transmitter(length_km=0.0, mode="nrz", memory=5, gain_db=0.0, offset=0.0),
    channel.Transmitter(length_km=20.0, mode="pam4", memory=2, gain_db=-3.0, offset=-2.0,
                        snr_db=30.0),
    channel.Transmitter(length_km=12.0, mode="nrz", memory=3, gain_db=3.0, offset=3.0,
                        snr_db=25.7),
]
SCHEDULE = [(0, 5), (1, 7), (2, 3), (0, 4)]


def prbs31_holds(bits):
    bits = np.asarray(bits, dtype=np.int64)
    return bool(np.all(bits[31:] == bits[:-31] ^ bits[3:-28]))


def test_layout_of_words_flags_and_guards():
    stream = channel.burst_stream(TRANSMITTERS, SCHEDULE, guard_words=2, preamble_words=2,
                                  seed=5, word_symbols=32)
    # guard, burst, guard, burst, ... and a closing guard
    assert stream.codes.shape == (2 + 5 + 2 + 7 + 2 + 3 + 2 + 4 + 2, 64)
    assert stream.bits.shape == (stream.codes.shape[0], 32)
    assert stream.starts == [2, 9, 18, 23]
    assert stream.sources == [0, 1, 2, 0]
    assert np.flatnonzero(stream.burst).tolist() == stream.starts
    guard = [0, 1, 7, 8, 16, 17, 21, 22, 27, 28]
    assert np.flatnonzero(stream.los).tolist() == guard
    assert np.flatnonzero(stream.transmitter < 0).tolist() == guard
    assert stream.transmitter[9:16].tolist() == [1] * 7
    assert np.flatnonzero(stream.preamble).tolist() == [2, 3, 9, 10, 18, 19, 23, 24]
    assert not stream.bits[guard].any()
    assert not (stream.los & stream.burst).any()


def test_guard_lengths_per_burst_and_no_leading_guard():
    stream = channel.burst_stream(TRANSMITTERS, [(0, 3), (2, 2)], guard_words=[1, 4], seed=2,
                                  word_symbols=32, lead_guard=False)
    assert stream.starts == [0, 7]
    assert stream.los.tolist() == [False] * 3 + [True] * 4 + [False] * 2 + [True] * 4
    with pytest.raises(ValueError):
        channel.burst_stream(TRANSMITTERS, [(0, 3)], guard_words=[1, 2], word_symbols=32)
    with pytest.raises(ValueError):
        channel.burst_stream(TRANSMITTERS, [(0, 0)], word_symbols=32)


def test_announcements_at_a_lead():
    stream = channel.burst_stream(TRANSMITTERS, SCHEDULE, guard_words=2, seed=5, word_symbols=32)
    assert stream.announcements(5) == [(-3, 0), (4, 1), (13, 2), (19, 0)]
    # never before the word after the previous flagged word
    assert stream.announcements(8) == [(-6, 0), (3, 1), (10, 2), (19, 0)]


def test_every_burst_is_its_own_prbs31_segment():
    stream = channel.burst_stream(TRANSMITTERS, SCHEDULE, guard_words=2, seed=9, word_symbols=32)
    for start, (_, length) in zip(stream.starts, SCHEDULE):
        assert prbs31_holds(stream.bits[start:start + length].reshape(-1))
    first = stream.bits[stream.starts[0]:stream.starts[0] + 4].reshape(-1)
    last = stream.bits[stream.starts[3]:stream.starts[3] + 4].reshape(-1)
    assert not np.array_equal(first, last)


@pytest.mark.parametrize("gain_db", [-3.0, 0.0])
@pytest.mark.parametrize("offset", [0.0, 4.0])
def test_burst_level_follows_gain_and_offset(gain_db, offset):
    source = channel.Transmitter(length_km=0.0, gain_db=gain_db, offset=offset)
    stream = channel.burst_stream([source], [(0, 64)], guard_words=1, seed=3)
    codes = stream.codes[stream.transmitter == 0].astype(np.float64)
    deviation = np.abs(codes - codes.mean()).mean()
    assert abs(codes.mean() - (64.0 + offset)) < 0.5
    assert abs(deviation - 32.0 * 10.0 ** (gain_db / 20.0)) < 0.6


@pytest.mark.parametrize("gain_db", [-3.0, 3.0])
def test_gain_scales_about_mid_scale(gain_db):
    # +3 dB clips the outer samples, so the ratio is taken where neither clips
    streams = [channel.burst_stream([channel.Transmitter(length_km=12.0, gain_db=gain, offset=2.0)],
                                    [(0, 32)], guard_words=1, seed=8) for gain in (0.0, gain_db)]
    nominal, scaled = (stream.codes[stream.transmitter == 0].astype(np.float64) - 66.0
                       for stream in streams)
    inside = (np.abs(nominal) > 8) & (np.abs(nominal) < 40)
    ratio = np.median(scaled[inside] / nominal[inside])
    assert abs(ratio - 10.0 ** (gain_db / 20.0)) < 0.03


def test_noiseless_nrz_burst_carries_its_bits():
    source = channel.Transmitter(length_km=0.0)
    stream = channel.burst_stream([source], [(0, 16)], guard_words=1, seed=4)
    rows = stream.transmitter == 0
    centre = stream.codes[rows][:, 1::2].astype(np.int64).reshape(-1)
    bits = stream.bits[rows].reshape(-1)
    assert np.mean((centre > 64) == (bits == 1)) > 0.99


def test_pam4_burst_levels_order_with_the_gray_level():
    source = channel.Transmitter(length_km=0.0, mode="pam4", memory=2)
    stream = channel.burst_stream([source], [(0, 16)], guard_words=1, seed=6)
    rows = stream.transmitter == 0
    centre = stream.codes[rows][:, 2::4].astype(np.float64).reshape(-1)
    levels = channel.pam4_levels(stream.bits[rows].reshape(-1))
    means = [centre[levels == level].mean() for level in range(4)]
    assert means == sorted(means) and means[3] - means[0] > 60


def test_guard_is_dark_and_noisy():
    quiet = channel.burst_stream([channel.Transmitter()], [(0, 8)], guard_words=3, seed=1)
    noisy = channel.burst_stream([channel.Transmitter(snr_db=25.0)], [(0, 8)], guard_words=3,
                                 seed=1)
    burst = quiet.codes[quiet.transmitter == 0]
    dark = quiet.codes[quiet.los]
    # no light lies at or below the space level of the burst
    assert dark.max() == dark.min() and dark.max() <= np.percentile(burst, 5)
    assert noisy.codes[noisy.los].std() > 1.0


def test_same_seed_same_stream():
    first = channel.burst_stream(TRANSMITTERS, SCHEDULE, guard_words=2, seed=11, word_symbols=32)
    again = channel.burst_stream(TRANSMITTERS, SCHEDULE, guard_words=2, seed=11, word_symbols=32)
    other = channel.burst_stream(TRANSMITTERS, SCHEDULE, guard_words=2, seed=12, word_symbols=32)
    for name in ("codes", "los", "burst", "transmitter", "bits", "preamble"):
        assert np.array_equal(getattr(first, name), getattr(again, name))
    assert not np.array_equal(first.codes, other.codes)
    assert not np.array_equal(first.bits, other.bits)


def test_stream_drives_the_model_with_every_switch_in_time():
    # bursts at least BURST_SPACING words apart, and past the drain of the
    # switch before, the later ones announced in the word after the previous
    # flagged word
    length = max(m.BURST_SPACING, m.COMMIT_BOUND)
    stream = channel.burst_stream(TRANSMITTERS, [(0, length), (1, length), (2, length)],
                                  guard_words=4, seed=7, word_symbols=m.SYMBOLS)
    enable = 1 << m.CTRL_ENABLE
    cycles = [m.Cycle(rst_n=0), m.Cycle(rst_n=0), m.Cycle(),
              m.Cycle(apb=m.Transfer(True, m.ADDR_CTRL, enable)), m.Cycle(),
              m.Cycle(apb=m.Transfer(True, m.ADDR_BURST_CTRL,
                                     1 << m.BURST_CTRL_ENABLE | 16 << m.BURST_CTRL_LEVEL_WORDS)),
              m.Cycle(), m.Cycle()]
    first = len(cycles) + m.BURST_LEAD
    cycles += [m.Cycle() for _ in range(m.BURST_LEAD)]
    for index in range(len(stream.los)):
        cycles.append(m.Cycle(valid=1, los=int(stream.los[index]), codes=stream.codes[index],
                              burst=int(stream.burst[index])))
    for offset, source in stream.announcements(m.BURST_LEAD):
        cycles[first + offset].announce_valid = 1
        cycles[first + offset].announce_profile = source
    model = m.Model()
    for cycle in cycles:
        model.step(cycle)
    words = model.finish()
    assert not model.irq_status & 1 << m.IRQ_BURST_LATE
    assert [word.burst for word in words] == stream.burst.tolist()
    epochs = [word.epoch for word in words]
    assert [epochs[start] for start in stream.starts] == [1, 2, 3]
    assert [epochs[start - 1] for start in stream.starts] == [0, 1, 2]
    assert all("profile" not in words[index].causes for index in range(stream.starts[0], len(words)))
