# =============================================================================
# test_pam4_cases.py : helpers of the mode-change cases
# =============================================================================

import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import cases_pam4_modes as c  # noqa: E402
import eru_model as m  # noqa: E402
import gen_cases as g  # noqa: E402

PAIRS = [(c.NRZ, memory) for memory in range(2, 6)] + [(c.PAM4, memory) for memory in (1, 2)]

# =============================================================================
# Reset tables and L changes
# =============================================================================


@pytest.mark.parametrize("mode,memory", PAIRS)
def test_reset_table_is_the_collapsed_longest(mode, memory):
    longest = c.reset_table(mode, 5 if mode == c.NRZ else 2)
    collapsed = c.resized_table(longest, 6, c.pattern_width(mode, memory))
    assert (c.reset_table(mode, memory) == collapsed).all()


@pytest.mark.parametrize("mode,memory", PAIRS)
def test_reset_table_matches_the_model(mode, memory):
    assert (c.reset_table(mode, memory) == m.reset_table(mode, memory)).all()


def test_pam4_reset_levels():
    table = c.reset_table(c.PAM4, 2)
    # newest symbol values 0 to 3 are levels 0, 1, 3, 2 in phase 1
    assert [int(table[value << 4, 1]) for value in range(4)] == [-192, -64, 192, 64]
    assert (table[:, 1] == np.repeat([-192, -64, 192, 64], 16)).all()
    # phase 0 is the mean of the newest level and the level before it
    levels = np.array([0, 1, 3, 2])
    boundary = -192 + 64 * (levels[:, None] + levels[None, :])
    assert (table[:, 0] == np.repeat(boundary.reshape(-1), 4)).all()
    shorter = c.reset_table(c.PAM4, 1)
    assert (shorter[:16, 0] == boundary.reshape(-1)).all()
    assert (shorter[:16, 1] == np.repeat([-192, -64, 192, 64], 4)).all()
    assert (shorter[16:] == table[16:]).all()


def test_resized_table_rounds_and_expands():
    active = np.zeros((m.PATTERNS, m.PHASES), dtype=np.int64)
    active[:4] = [[1, -1], [2, -2], [2, -3], [2, -3]]
    active[63] = [9, 9]
    collapsed = c.resized_table(active, 6, 4)
    assert collapsed[0].tolist() == [2, -2]
    assert (collapsed[16:] == active[16:]).all()
    expanded = c.resized_table(collapsed, 4, 6)
    assert (expanded[:4] == collapsed[0]).all()
    assert expanded[63].tolist() == collapsed[15].tolist()


def test_l_next_places_the_mode_field():
    assert c.l_next(c.PAM4, 2) == 0x102
    assert c.field(0x102, c.L_NEXT_MODE, 2) == c.PAM4


# =============================================================================
# PAM4 line and traffic
# =============================================================================


@pytest.mark.parametrize("memory", [1, 2])
def test_pam4_line_locks_from_the_reset_table(memory):
    """The cases expect a trainer lock within a few words of a mode change,
    so the raw decisions must be close to the line bits and a seed word
    must come soon."""
    line = c.pam4_line(24, 7)
    decided = m.decode_stream(line.codes[:20 * m.SAMPLES], c.reset_table(c.PAM4, memory), memory,
                              mode=m.MODE_PAM4)
    errors = {delay: np.mean(decided[m.SYMBOLS:-m.SYMBOLS]
                             != line.bits[m.SYMBOLS + delay:len(decided) - m.SYMBOLS + delay])
              for delay in range(8)}
    delay = min(errors, key=errors.get)
    assert errors[delay] < 0.1
    wrong = decided[:18 * m.SYMBOLS] != line.bits[delay:18 * m.SYMBOLS + delay]
    seeds = ~wrong.reshape(18, m.SYMBOLS)[:, :31].any(axis=1)
    assert seeds[1:9].any()


def test_traffic_hold_gap_is_hold_max_plus_one():
    case = g.Case("traffic")
    case.line = c.pam4_line(8, 1)
    case.reset()
    case.ctrl(enable=1)
    case.drain()
    traffic = c.Traffic(0, hold=1.0)
    traffic.cycles(case, m.HOLD_MAX + 1)
    traffic.hold = 0.0
    traffic.cycles(case, 1)
    assert [cycle.valid for cycle in case.cycles[-(m.HOLD_MAX + 2):]] == [0] * (m.HOLD_MAX + 1) + [1]


def test_check_squelch_finds_a_live_word_after_a_mode_change():
    case = g.Case("squelch")
    words = [m.OutputWord(100 + index, 59 + index, 3 <= index < 6, 1 + (index >= 3) + (index >= 6), 0)
             for index in range(10)]
    c.check_squelch(case, words, {(103, 2)})
    assert not case.problems
    words[4].squelch = False
    c.check_squelch(case, words, {(103, 2)})
    assert case.problems
