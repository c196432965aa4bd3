# =============================================================================
# test_studies.py : acquisition and tracking studies on short runs
# =============================================================================

import pathlib
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import acquisition  # noqa: E402
import eru_model as m  # noqa: E402
import tracking_ber  # noqa: E402

CHECK_WORDS = 4


def test_lock_takes_a_seed_and_a_check_group_and_load_follows_the_count():
    count = 64
    first, last, load, locks = acquisition.acquire(12.0, "clean", 5, count, 200)
    assert first is not None and first >= 1 + CHECK_WORDS
    assert locks >= 1 and last >= first
    assert load == last + count


def test_error_count_is_aligned_with_the_line():
    words = 160
    line = acquisition.g.Line(words, 12.0, "clean", 7)
    table = line.table(120)
    output, case = tracking_ber.run(line, table, words, False, tracking_ber.SHIFT,
                                    tracking_ber.INTERVAL)
    errors, bits = tracking_ber.output_errors(output, case, words)
    assert bits >= (words - 4) * m.SYMBOLS
    assert errors < 0.01 * bits

    # flip three decisions that were right
    word = next(word for word in output if not word.squelch)
    start = case.origin[word.accept_cycle] // m.PHASES + tracking_ber.DELAY
    wrong = m.bits_to_int(line.bits[start:start + m.SYMBOLS]) ^ word.data
    right = [k for k in range(m.SYMBOLS) if not wrong >> k & 1][:3]
    for k in right:
        word.data ^= 1 << k
    flipped, _ = tracking_ber.output_errors(output, case, words)
    assert flipped == errors + 3


def test_window_errors_are_aligned_with_the_line():
    words = 40
    line = acquisition.g.Line(words, 12.0, "clean", 8)
    table = line.table(words)
    codes = line.codes[:words * m.SAMPLES]
    which = [0] * words
    errors, bits = tracking_ber.window_errors(line.bits, 0, 0, codes, [table], which)
    assert bits == (words - 2) * m.SYMBOLS
    assert errors < 0.001 * bits

    # one word late, the line no longer matches
    late, _ = tracking_ber.window_errors(line.bits, m.SYMBOLS, 0, codes, [table], which)
    assert late > 0.3 * bits

    # a table per word: the reset table on half the words costs errors there
    half = [word % 2 for word in range(words)]
    mixed, _ = tracking_ber.window_errors(line.bits, 0, 0, codes, [table, m.reset_table()], half)
    assert mixed > errors + 20


def test_one_wrong_seed_bit_passes_the_default_check_group_and_fails_the_next():
    sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
    import double_lock  # noqa: E402
    import line_stimulus as ls  # noqa: E402

    bits = ls.prbs31_line(80 * m.SYMBOLS, 9)
    sent = [ls.word_int(bits[m.SYMBOLS * i:m.SYMBOLS * (i + 1)]) for i in range(80)]
    decided = list(sent)
    decided[10] ^= 1 << 17
    rows = double_lock.seed_survey(decided, sent, (4, 128, 128))
    errors, passed, own, held = rows[10]
    assert (errors, passed, held) == (1, True, 4)
    assert 0 < own <= 12
    assert all(row[1] and row[0] == 0 for index, row in enumerate(rows) if index != 10)
    assert not double_lock.seed_survey(decided, sent, (4, 96, 128))[10][1]

    # false lock on word 10, its first locked group fails, then a true lock
    runs = double_lock.trainer_runs(decided[10:], (4, 128, 128), 1, 20)
    assert runs == [(5, 14, 2)]


@pytest.mark.skipif(m.REDUCED, reason="the study runs at the shipped sizes")
def test_burst_acquisition_bound_follows_the_specification_steps():
    import burst_acquire
    schedule = [(0, 1024), (1, 300), (0, 1024), (1, 300), (0, 1024), (1, 300), (0, 1024), (1, 300)]
    flags = [0, 1030, 1340, 2370, 2680, 3710, 4020, 5050]
    # the lock takes the seed word 121 and two groups of four check words,
    # so 893 taps a burst from word 130 to word 1022, and the third burst's
    # word 130 + 261 completes 2048 in cycle 3071, the buffer is complete in
    # 3071 + 41 + 3 + 781, after that burst's next flag, and the fourth
    # burst installs it when its fit unlocks in 4022 + 163 and saves at the
    # next switch, 5052 + 32
    assert burst_acquire.fit_word() == 121
    assert burst_acquire.valid_cycle(flags, schedule, 2048) == 5052 + m.SAVE_LAT
    assert burst_acquire.valid_cycle(flags[:6], schedule[:6], 2048) is None
    # with 1,786 taps from the first two bursts, TRAIN_COUNT 1,863 completes
    # on the third burst's word 130 + 76 in cycle 2886, the buffer in 3711,
    # the cycle before that burst's next flag arrives, so the install is
    # served there and saved at that switch, which waits for its drain; one
    # more tap moves the install to the fourth burst
    assert burst_acquire.valid_cycle(flags, schedule, 1863) == 3711 + m.INSTALL_BOUND + m.SAVE_LAT
    assert burst_acquire.valid_cycle(flags, schedule, 1864) == 5052 + m.SAVE_LAT
    # a burst whose next flag comes less than INSTALL_WORDS after its own
    # cannot hold the install
    short = schedule[:6] + [(0, m.INSTALL_WORDS - 5), (1, 300), (0, 400), (1, 300)]
    flags_short = flags[:6] + [4020, 4020 + m.INSTALL_WORDS - 1, 4500, 4910]
    assert burst_acquire.valid_cycle(flags_short, short, 2048) == 4912 + m.SAVE_LAT
    # at exactly INSTALL_WORDS the install is served the cycle before the
    # next flag arrives, which is then late and served at the unlock
    exact = flags[:6] + [4020, 4020 + m.INSTALL_WORDS, 4500, 4910]
    serve = 4020 + m.FLAG_ARRIVAL + m.COMMIT_BOUND + m.FIT_BOUND
    assert serve == 4020 + m.INSTALL_WORDS + 1
    assert burst_acquire.valid_cycle(exact, short, 2048) == serve + m.INSTALL_BOUND + m.SAVE_LAT
