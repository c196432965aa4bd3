# =============================================================================
# test_learn_table.py : pattern numbering and table learning checks
# =============================================================================

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import learn_table  # noqa: E402


def two_level_codes(bits, delay=0):
    """Both samples of symbol k at 96 for t(k+delay) = 1, else 32."""
    bits = np.asarray(bits)
    level = np.where(np.roll(bits, -delay) == 1, 96, 32)
    return np.repeat(level, 2).astype(np.uint8)


def test_pattern_indices_by_hand():
    bits = [1, 0, 1, 1, 0, 0, 1]
    # L = 2, d = 0: t(k) t(k-1) t(k-2), newest bit high
    assert learn_table.pattern_indices(bits, 2, 0, 7).tolist() == [-1, -1, 0b101, 0b110, 0b011, 0b001, 0b100]
    # L = 2, d = 1: t(k+1) t(k) t(k-1)
    assert learn_table.pattern_indices(bits, 2, 1, 7).tolist() == [-1, 0b101, 0b110, 0b011, 0b001, 0b100, -1]
    # L = 2, d = 2: t(k+2) t(k+1) t(k)
    assert learn_table.pattern_indices(bits, 2, 2, 7).tolist() == [0b101, 0b110, 0b011, 0b001, 0b100, -1, -1]


def test_default_table_keys():
    table = learn_table.default_table(3, 128)
    assert table.shape == (16, 2)
    assert table[0b1000].tolist() == [128, 128] and table[0b0111].tolist() == [-128, -128]
    table = learn_table.default_table(5, 100, key_bit=2)
    assert table[0b001000].tolist() == [100, 100] and table[0b110111].tolist() == [-100, -100]


def test_two_level_signal_gives_two_levels():
    rng = np.random.default_rng(11)
    bits = rng.integers(0, 2, size=5000)
    default = np.full((32, 2), 7)
    for delay in range(5):
        codes = two_level_codes(bits)
        table = learn_table.learn_table(bits, codes, 4, delay, default)
        # t(k) sits at pattern position d, counted from the newest bit
        key = (np.arange(32) >> (4 - delay)) & 1
        assert np.array_equal(table[:, 0], np.where(key == 1, 128, -128))
        assert np.array_equal(table[:, 1], table[:, 0])


def test_unseen_patterns_keep_default():
    bits = np.tile([0, 1], 200)
    codes = two_level_codes(bits)
    default = learn_table.default_table(3, 50)
    table = learn_table.learn_table(bits, codes, 3, 0, default)
    seen = {0b0101, 0b1010}
    for pattern in range(16):
        expected = ([-128, -128] if pattern == 0b0101 else [128, 128]) if pattern in seen else default[pattern].tolist()
        assert table[pattern].tolist() == expected


def test_rounding_and_saturation():
    sums = np.array([[1, -1], [3, -3], [64 * 5, -64 * 5], [-65 * 2, 10]])
    counts = np.array([8, 8, 5, 2])
    table = learn_table.table_entries(sums, counts, np.zeros((4, 2), dtype=np.int64))
    # 4 * 1/8 = 0.5 rounds up, -0.5 rounds up to 0, 1.5 -> 2, -1.5 -> -1
    assert table[0].tolist() == [1, 0]
    assert table[1].tolist() == [2, -1]
    assert table[2].tolist() == [255, -256]
    assert table[3].tolist() == [-256, 20]


def test_training_slice():
    rng = np.random.default_rng(12)
    bits = rng.integers(0, 2, size=4000)
    codes = two_level_codes(bits)
    codes[2000 * 2:] = 64
    default = np.zeros((8, 2), dtype=np.int64)
    first_half = learn_table.learn_table(bits, codes, 2, 0, default, slice(0, 2000))
    assert set(np.abs(first_half).ravel().tolist()) == {128}
    second_half = learn_table.learn_table(bits, codes, 2, 0, default, slice(2000, 4000))
    assert not second_half.any()
