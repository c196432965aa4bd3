# =============================================================================
# test_release_edges.py : tap after a hold-limit release, disable in the hold
# =============================================================================

import dataclasses
import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import line_stimulus as ls  # noqa: E402
from line_stimulus import m  # noqa: E402

SHIFT = 4
FLAT  = 255
PROBES = [m.ADDR_STATUS, m.ADDR_MON_QUALITY, m.ADDR_SHADOW_TABLE]

# =============================================================================
# Tap of the word after a hold-limit release
# =============================================================================


def high_words(count, seed):
    """Words of samples +56 to +63, never railed, far from the saturation
    of a flat +255 table."""
    codes = np.random.default_rng(seed).integers(120, 128, size=(count, m.SAMPLES))
    return codes.astype(np.uint8)


def hold_then_tap(position, interval=65535):
    """A flat +255 table, tracking on, WINDOW 1. The word after a hold-limit
    release has its tap at the given position and both tap samples at -64,
    so its tap metric saturates and its update moves entry 0 far."""
    before = position if position else m.SYMBOLS
    driver = ls.Driver(PROBES)
    flat = np.full((m.PATTERNS, m.PHASES), FLAT)
    driver.start(flat, writes=[(m.ADDR_TRACK_CTRL, SHIFT | interval << 16),
                               (m.ADDR_MON_CTRL, 1)])
    driver.write(driver.now + 2, m.ADDR_CTRL, ls.ENABLE | ls.TRACK_ENABLE)
    driver.idle(3)

    codes = high_words(before + 6, position)
    tap = codes[before].copy()
    tap[2 * position:2 * position + 2] = 0
    codes[before] = tap
    driver.stream(codes[:before])
    driver.idle(m.HOLD_MAX + 1)
    accept = driver.now
    driver.stream(codes[before:before + 2])
    driver.idle(10)
    driver.stream(codes[before + 2:])
    output = accept + 1 + m.RELEASE_DELAY + m.RELEASE_TO_OUT
    driver.write(output + 8, m.ADDR_CTRL, ls.ENABLE | ls.TRACK_ENABLE | ls.SNAPSHOT)
    driver.idle_until(output + 12)
    saturated = driver.model.read_register(m.ADDR_MON_SATURATED)[0]
    words = driver.finish()
    return driver, words, accept, output, saturated


@pytest.mark.parametrize("position", range(m.L_MAX + 1))
def test_tap_after_hold_limit_release(position):
    driver, words, accept, output, saturated = hold_then_tap(position)
    word = next(w for w in words if w.accept_cycle == accept)
    previous = max((w for w in words if w.cycle < word.cycle), key=lambda w: w.cycle)
    assert previous.rule == "hold" and previous.squelch
    assert word.rule == "normal" and not word.squelch
    assert word.cycle == output

    # tracker write in o(N) + 1, monitor applied in o(N) + 2
    before = driver.at(m.ADDR_SHADOW_TABLE, output + 1)
    after = driver.at(m.ADDR_SHADOW_TABLE, output + 2)
    quality_before = driver.at(m.ADDR_MON_QUALITY, output + 2)
    quality_after = driver.at(m.ADDR_MON_QUALITY, output + 3)
    used = position >= m.L_MAX
    if used:
        entry = m.signed(before, 16)
        assert m.signed(after, 16) < entry - 20
        assert quality_after == 1023 and saturated == 1
    else:
        assert after == before
        assert quality_after == quality_before < 1023 and saturated == 0


@pytest.mark.parametrize("position", [1, m.L_MAX])
def test_unused_tap_still_counts_towards_interval(position):
    """INTERVAL ends on the word after the hold limit. A tracker commit
    follows only when an update was applied, which for position 1 would be
    that word's own."""
    interval = position + 1
    driver, _, _, output, _ = hold_then_tap(position, interval)
    status = driver.trace[m.ADDR_STATUS]
    busy = [cycle for cycle in range(output, output + 12) if status[cycle] >> m.STATUS_BUSY & 1]
    if position >= m.L_MAX:
        assert busy and busy[0] == output + 3
    else:
        assert not busy


def test_tap_rule_looks_at_the_previous_output_word_only():
    """A hold-limit release two words back leaves the tap in use."""
    driver = ls.Driver(PROBES)
    driver.start(np.full((m.PATTERNS, m.PHASES), FLAT),
                 writes=[(m.ADDR_TRACK_CTRL, SHIFT | 65535 << 16), (m.ADDR_MON_CTRL, 1)])
    driver.write(driver.now + 2, m.ADDR_CTRL, ls.ENABLE | ls.TRACK_ENABLE)
    driver.idle(3)
    codes = high_words(10, 9)
    codes[4, 8:10] = 0
    driver.stream(codes[:2])
    driver.idle(m.HOLD_MAX + 1)
    driver.stream(codes[2:])
    words = driver.finish(until=driver.now + m.LATENCY_MAX + 4)
    by_accept = {w.accept_cycle: w for w in words}
    assert by_accept[driver.accepts[1]].rule == "hold"
    tapped = by_accept[driver.accepts[4]]
    assert not tapped.squelch
    assert driver.at(m.ADDR_MON_QUALITY, tapped.cycle + 3) == 1023


# =============================================================================
# ENABLE cleared while a word is held
# =============================================================================


def disable_at(offset, again=None, follow=0, presented=False):
    """Words N-3 to N back to back, ENABLE cleared by a write whose access
    cycle is c(N) + offset, set again in c(N) + again, and follow words
    from the first cycle ENABLE reads 1. With presented, a word is offered
    in every cycle after N. Returns the output words by c - c(N)."""
    codes = np.random.default_rng(offset + 40).integers(8, 120, size=(60, m.SAMPLES))
    codes = codes.astype(np.uint8)
    driver = ls.Driver()
    driver.start(m.reset_table())
    driver.idle(2)
    held = driver.now + 3
    driver.write(held + offset, m.ADDR_CTRL, 0)
    if again is not None:
        driver.write(held + again, m.ADDR_CTRL, ls.ENABLE)
    driver.stream(codes[:4])
    resume = None if again is None else held + again + 1
    feed = iter(codes[4:])
    while driver.now < held + m.HOLD_MAX + 8:
        if presented or (resume is not None and resume <= driver.now < resume + follow):
            driver.stream([next(feed)])
        else:
            driver.tick()
    words = driver.finish()
    return {w.accept_cycle - held: dataclasses.replace(w, cycle=w.cycle - held) for w in words}


@pytest.mark.parametrize("offset", [0, 1, 2, 10, m.HOLD_MAX - 1])
def test_clearing_write_in_the_hold_flushes(offset):
    words = disable_at(offset)
    word = words[0]
    assert word.rule == "flush" and word.causes == ("absent",)
    assert word.cycle == offset + m.FLUSH_DELAY + m.RELEASE_TO_OUT
    assert words[-1].rule == "normal" and not words[-1].squelch
    assert words[-1].cycle == -1 + m.LATENCY


@pytest.mark.parametrize("offset", [m.HOLD_MAX, m.HOLD_MAX + 1, m.HOLD_MAX + 3,
                                    m.HOLD_MAX + 4])
def test_clearing_write_from_the_hold_limit_on(offset):
    words = disable_at(offset)
    assert words[0].rule == "hold" and words[0].causes == ("absent",)
    assert words[0].cycle == m.LATENCY_MAX


@pytest.mark.parametrize("offset", [0, 2, m.HOLD_MAX - 3])
def test_enable_set_again_before_the_flush_release(offset):
    """ENABLE is set again two cycles after the clearing write, before
    r(N) = w + 4, and the next word arrives within the hold limit: the
    held word is still flushed and the next word starts a new stream."""
    again = offset + 2
    words = disable_at(offset, again, follow=4)
    first = again + 1
    assert first <= m.HOLD_MAX + 1
    assert words[0].rule == "flush" and words[0].cycle == offset + 4 + m.RELEASE_TO_OUT
    assert words[0].causes == ("absent",)
    assert words[first].causes == ("absent",) and words[first].rule == "normal"
    assert words[first].cycle == first + m.LATENCY
    assert not words[first + 1].squelch
    assert set(words) == {-3, -2, -1, 0, first, first + 1, first + 2, first + 3}
    in_order = [w.cycle for _, w in sorted(words.items())]
    assert in_order == sorted(in_order)


def test_words_presented_while_disabled_are_ignored():
    words = disable_at(3, again=9, presented=True)
    assert not [offset for offset in words if 3 < offset < 10]
    assert words[3].rule == "flush" and words[3].cycle == 3 + 4 + m.RELEASE_TO_OUT
    assert words[2].rule == "normal" and not words[2].squelch
    assert words[10].causes == ("absent",) and not words[11].squelch
