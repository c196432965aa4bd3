# =============================================================================
# test_eru_model.py : hand-worked checks of the reference model
# =============================================================================

import os
import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import eru_model as m  # noqa: E402
import gen_cases as g  # noqa: E402
import line_stimulus as ls  # noqa: E402

# =============================================================================
# Helpers
# =============================================================================


def newest_bit_table():
    """Entries +128 where the newest bit b(k) is 1, so that every decision
    equals the sign of its symbol's samples."""
    pattern = np.arange(m.PATTERNS)
    entry = np.where((pattern >> m.L_MAX) & 1, 128, -128)
    return np.repeat(entry[:, None], 2, axis=1)


def bit_words(count, seed):
    bits = np.random.default_rng(seed).integers(0, 2, size=(count, m.SYMBOLS))
    codes = np.repeat(np.where(bits == 1, 96, 32), 2, axis=1).astype(np.uint8)
    return bits, codes


def started(name="unit", table=None, enable=1):
    """Case out of reset with a committed table and ENABLE set."""
    case = g.Case(name)
    case.reset()
    if table is not None:
        case.load_table(table)
    case.ctrl(enable=enable, commit=1)
    case.drain()
    case.idle(m.COMMIT_BOUND + 2)
    return case


def words_by_accept(words):
    return {word.accept_cycle: word for word in words}


# =============================================================================
# Arithmetic
# =============================================================================


def test_symbol_metric_hand_values():
    symbols = np.array([[[63, -64]], [[10, -3]]])
    table = np.array([[-256, 255], [50, -20]])
    metric = m.symbol_metrics(symbols, table)
    # (252 + 256)^2 / 256 = 1008.06 and (-256 - 255)^2 / 256 = 1020.00
    assert metric[0, 0, 0] == 1023
    assert m.symbol_metrics(symbols, table, bm_w=11)[0, 0, 0] == 1008 + 1020
    # (40 - 50)^2 / 256 = 0.39 and (-12 + 20)^2 / 256 = 0.25
    assert metric[1, 0, 1] == 0
    # (40 + 256)^2 / 256 = 342.25 and (-12 - 255)^2 / 256 = 278.47
    assert metric[1, 0, 0] == 342 + 278


def test_branch_metric_pairs_newer_and_older_patterns():
    metrics = np.arange(3 * 64).reshape(1, 3, 64)
    branch = m.branch_metrics(metrics, 1, 3)
    for window in range(32):
        assert branch[0, window] == metrics[0, 2, window >> 1] + metrics[0, 1, window & 15]


@pytest.mark.parametrize("candidates, choice", [
    ([5, 5, 5, 5], 0),
    ([7, 5, 5, 9], 1),
    ([9, 9, 6, 6], 2),
    ([9, 9, 9, 6], 3),
    ([6, 9, 9, 6], 0),
])
def test_acs_tie_goes_to_lowest_f(candidates, choice):
    for pm_w in (None, m.PM_W):
        _, picked = m.acs_select(np.array([candidates]), pm_w)
        assert picked[0] == choice


def test_acs_modulo_compare_across_wrap():
    # 16383 is -1 modulo 2^14, so it beats 1
    metric, picked = m.acs_select(np.array([[16383, 1, 20, 30]]), m.PM_W)
    assert picked[0] == 0 and metric[0] == 16383
    metric, picked = m.acs_select(np.array([[1, 16383, 20, 30]]), m.PM_W)
    assert picked[0] == 1


def test_merge_wrap_case():
    # True forward metrics 16,380 and 16,390 are stored as 16,380 and 6.
    forward = np.array([[16380, 16390 % 2 ** 14]])
    backward = np.array([[100, 100]])
    assert np.argmin(forward + backward, axis=1)[0] == 1
    assert m.merge_winner(forward, backward)[0] == 0
    assert m.merge_winner(forward[:, ::-1], backward)[0] == 1


def test_merge_tie_goes_to_lowest_state():
    forward = np.array([[10, 5, 7, 5]])
    backward = np.array([[0, 2, 0, 2]])
    assert m.merge_winner(forward, backward)[0] == 1


def test_collapse_rounding():
    active = m.reset_table()
    active[0:4, 0] = [1, 2, 2, 2]
    active[4:8, 0] = [-1, -2, -2, -2]
    active[8:12, 0] = [1, 1, 0, 0]
    active[12:16, 0] = [-1, -1, 0, 0]
    active[0:4, 1] = [3, 4, 0, 0]
    shadow = m.l_change_table(active, 5, 3)
    assert list(shadow[0:4, 0]) == [2, -2, 1, 0]
    assert list(shadow[16:, 0]) == list(active[16:, 0])
    half = m.l_change_table(active, 5, 4)
    assert half[0, 1] == 4 and half[1, 1] == 0


def test_expand_repeats_entries():
    active = np.arange(128).reshape(64, 2)
    shadow = m.l_change_table(active, 3, 5)
    for pattern in range(64):
        assert list(shadow[pattern]) == list(active[pattern >> 2])
    assert np.array_equal(m.l_change_table(active, 4, 4), active)


def test_reset_table_keyed_by_three_middle_bits():
    table = m.reset_table()
    # b(k-1), b(k-2), b(k-3) are pattern bits 4, 3 and 2 at L = 5
    assert table[0b100011, 0] == -192 and table[0b011100, 1] == 192
    assert table[0b001000, 0] == -64 and table[0b110111, 1] == 64
    assert m.table_word(table[0b001000]) == 0xFFC0FFC0
    assert m.table_word([-128, -1]) == 0xFFFFFF80


# =============================================================================
# Block decoder
# =============================================================================


def reference_block(metrics, memory):
    """Scalar Viterbi of one block span with traceback, on true integers."""
    states = 2 ** memory
    patterns = 2 * states

    def branch(k, window):
        return int(metrics[k + 1][window >> 1]) + int(metrics[k][window % patterns])

    def trellis(first_symbol, source):
        metric = [0] * states
        choices = []
        for step in range(m.STEPS):
            k = first_symbol(step)
            new, choice = [], []
            for state in range(states):
                best, best_f = None, None
                for f in range(4):
                    window, previous = source(state, f)
                    candidate = metric[previous] + branch(k, window)
                    if best is None or candidate < best:
                        best, best_f = candidate, f
                new.append(best)
                choice.append(best_f)
            metric = new
            choices.append(choice)
        return metric, choices

    forward, forward_choice = trellis(
        lambda step: 2 * step, lambda s, f: (4 * s + f, (4 * s + f) % states))
    backward, backward_choice = trellis(
        lambda step: 54 - 2 * step, lambda s, f: (f * states + s, (f * states + s) >> 2))
    total = [forward[s] + backward[s] for s in range(states)]
    winner = total.index(min(total))

    bits = [0] * 32
    state = winner
    for step in range(13, 5, -1):
        symbol = 2 * step - 12
        bits[symbol + 1] = (state >> (memory - 1)) & 1
        bits[symbol] = (state >> (memory - 2)) & 1
        state = (4 * state + forward_choice[step][state]) % states
    state = winner
    for step in range(13, 5, -1):
        f = backward_choice[step][state]
        symbol = 42 - 2 * step
        bits[symbol + 1], bits[symbol] = f >> 1, f & 1
        state = (f * states + state) >> 2
    return bits


@pytest.mark.parametrize("memory", [2, 3, 4, 5])
@pytest.mark.parametrize("kind", ["random", "saturated", "ties"])
def test_block_decoder_matches_scalar_reference(memory, kind):
    rng = np.random.default_rng(memory * 10 + len(kind))
    patterns = 2 ** (memory + 1)
    if kind == "random":
        metrics = rng.integers(0, 1024, size=(12, 56, patterns))
    elif kind == "saturated":
        metrics = np.where(rng.random((12, 56, patterns)) < 0.9, 1023, rng.integers(0, 64, (12, 56, patterns)))
    else:
        metrics = rng.integers(0, 3, size=(12, 56, patterns)) * 341
    for pm_w in (m.PM_W, None):
        bits = m.decode_blocks(metrics, memory, pm_w)
        for block in range(metrics.shape[0]):
            assert list(bits[block]) == reference_block(metrics[block], memory)


def test_noiseless_words_decode_to_their_bits():
    bits, codes = bit_words(3, 5)
    spans = m.word_spans(np.stack([c.reshape(128, 2).astype(int) - 64 for c in codes]),
                         [False, True, True], [True, True, False])
    decisions = m.decode_spans(spans, newest_bit_table(), 5)
    assert np.array_equal(decisions[1], bits[1])


def test_hex_word_order():
    codes = np.zeros(m.SAMPLES, dtype=np.uint8)
    codes[255] = 1
    assert g.codes_to_hex(codes) == "02" + "0" * 446
    codes[255], codes[0] = 0, 0x7F
    assert g.codes_to_hex(codes) == "0" * 446 + "7f"
    random = np.random.default_rng(1).integers(0, 128, size=m.SAMPLES).astype(np.uint8)
    assert np.array_equal(g.hex_to_codes(g.codes_to_hex(random)), random)
    assert m.bits_to_int([1] + [0] * 126 + [1]) == (1 << 127) | 1


# =============================================================================
# Ingress
# =============================================================================


def test_ingress_corrections():
    samples, clipped = m.correct_samples([0, 127, 64, 10], 1, 0, 63)
    assert list(samples) == [63, -63, 0, 54] and clipped == 0
    samples, clipped = m.correct_samples([0, 127], 0, -10, 63)
    assert list(samples) == [-63, 53] and clipped == 1
    samples, clipped = m.correct_samples([0, 127], 0, -10, 40)
    assert list(samples) == [-40, 40] and clipped == 2
    samples, _ = m.correct_samples([120, 5], 0, 20, 63)
    assert list(samples) == [63, -39]


def test_phase_mapping():
    samples = np.arange(256)
    assert list(m.phase_map(samples, 99, 0)[1]) == [2, 3]
    mapped = m.phase_map(samples, 99, 1)
    assert list(mapped[0]) == [99, 0] and list(mapped[1]) == [1, 2]
    assert m.is_railed([0] * 256) and m.is_railed([127] * 256)
    assert not m.is_railed([0] * 255 + [127])


# =============================================================================
# Window and release
# =============================================================================


def test_decisions_and_latency_with_continuous_input():
    bits, codes = bit_words(8, 3)
    case = started("continuous", newest_bit_table())
    accept = case.now
    case.stream(codes)
    case.idle(80)
    words = words_by_accept(case.finish(None))
    assert len(words) == 8
    for index in range(8):
        word = words[accept + index]
        assert word.cycle == accept + index + m.LATENCY if index < 7 else accept + 7 + 64
        assert word.epoch == 1
        assert word.squelch == (index in (0, 7))
        if not word.squelch:
            assert word.data == m.bits_to_int(bits[index])


def test_release_rules():
    _, codes = bit_words(12, 4)
    case = started("release")
    first = case.now
    case.stream(codes[:3])
    case.idle(m.HOLD_MAX)
    normal_gap = case.now
    case.stream(codes[3:5])
    case.idle(m.HOLD_MAX + 1)
    after_hold = case.now
    case.stream(codes[5:8])
    case.write_in(case.now - 1 + 5, m.ADDR_CTRL, 0)
    case.idle(40)
    case.ctrl(enable=1)
    case.drain()
    case.stream(codes[8:10])
    case.write_in(case.now + 1, m.ADDR_CTRL, 0)
    case.stream(codes[10:12])
    words = words_by_accept(case.finish(None))
    latency = {c - first: (w.cycle - c, w.squelch, w.rule) for c, w in words.items()}

    # gap of HOLD_MAX: rule 1, latency 64
    assert latency[2] == (64, False, "normal")
    # gap of HOLD_MAX + 1: rule 3, squelched, still the next word's head
    assert words[normal_gap + 1].cycle - (normal_gap + 1) == 64
    assert words[normal_gap + 1].squelch and words[normal_gap + 1].rule == "hold"
    assert not words[after_hold].squelch and words[after_hold].causes == ()
    # ENABLE cleared 5 cycles after the last word: flushed at w + 4
    last = after_hold + 2
    assert words[last].cycle == last + 5 + 4 + m.RELEASE_TO_OUT
    assert words[last].rule == "flush" and words[last].causes == ("absent",)
    # ENABLE cleared in the cycle of the word: latency 41, squelched
    final = max(words)
    assert words[final].cycle - final == m.LATENCY and words[final].rule == "flush"
    assert words[final - 3].causes == ("absent",) and words[final - 2].causes == ()


@pytest.mark.parametrize("delay, rule", [(m.HOLD_MAX - 1, "flush"), (m.HOLD_MAX, "hold")])
def test_flush_against_hold_limit(delay, rule):
    _, codes = bit_words(3, 6)
    case = started("flush_hold")
    case.stream(codes)
    last = case.now - 1
    case.write_in(last + delay, m.ADDR_CTRL, 0)
    case.idle(40)
    word = words_by_accept(case.finish(None))[last]
    assert word.rule == rule
    assert word.cycle == last + min(delay + 4, m.HOLD_MAX + 4) + m.RELEASE_TO_OUT


@pytest.mark.parametrize("holdoff, squelched", [(2, [4, 5, 6, 7]), (0, [4, 5, 6])])
def test_los_holdoff_span(holdoff, squelched):
    _, codes = bit_words(14, 7)
    case = g.Case("los")
    case.reset()
    case.write(m.ADDR_LOS_HOLDOFF, holdoff)
    case.ctrl(enable=1, commit=1)
    case.drain()
    case.idle(10)
    first = case.now
    case.stream(codes, los=[int(i == 5) for i in range(14)])
    words = case.finish(None)
    flags = [word.squelch for word in words if word.accept_cycle - first not in (0, 13)]
    assert [i + 1 for i, flag in enumerate(flags) if flag] == squelched
    assert [w.causes for w in words][6] == ("los", "holdoff") if holdoff else ("los",)


def test_ingress_flags_and_events_timing():
    _, codes = bit_words(12, 16)
    rail = np.zeros(m.SAMPLES, dtype=np.uint8)
    driver = ls.Driver([m.ADDR_STATUS, m.ADDR_IRQ_STATUS])
    driver.start(newest_bit_table(), writes=[(m.ADDR_STUCK_WORDS, 2)])
    words = [codes[0], codes[1], codes[2], rail, rail, codes[3], codes[4]]
    driver.stream(words, los=[0, 1, 0, 0, 0, 0, 0])
    driver.finish(until=driver.now + 10)
    status = driver.trace[m.ADDR_STATUS]
    irq = driver.trace[m.ADDR_IRQ_STATUS]
    los, stuck = driver.accepts[1], driver.accepts[4]
    for cycle, bit in ((los, m.STATUS_LOS), (stuck, m.STATUS_STUCK)):
        # the next word, accepted in cycle + 1, is not flagged
        assert status[cycle + 1] >> bit & 1 == 0 and status[cycle + 2] >> bit & 1 == 1
        assert status[cycle + 3] >> bit & 1 == 0
    for cycle, bit in ((los, m.IRQ_LOS), (stuck, m.IRQ_STUCK)):
        assert irq[cycle + 2] >> bit & 1 == 0 and irq[cycle + 3] >> bit & 1 == 1


def test_stuck_detection_counts_railed_words():
    _, codes = bit_words(6, 8)
    rail = np.zeros(m.SAMPLES, dtype=np.uint8)
    case = g.Case("stuck")
    case.reset()
    case.write(m.ADDR_STUCK_WORDS, 3)
    case.ctrl(enable=1, commit=1)
    case.drain()
    case.idle(10)
    first = case.now
    case.stream([codes[0], codes[1], rail, rail, rail, rail, codes[2], codes[3], codes[4]])
    case.idle(10)
    case.read(m.ADDR_STATUS)
    words = case.finish(None)
    causes = {w.accept_cycle - first: w.causes for w in words}
    assert causes[1] == () and causes[2] == () and "stuck" in causes[3]
    assert "stuck" in causes[4] and "stuck" in causes[6] and causes[7] == ()
    assert case.model.transfers[-1].read_data >> m.STATUS_STUCK & 1 == 0


# =============================================================================
# Sequencer
# =============================================================================


@pytest.mark.parametrize("offset, busy", [(1, 1), (41, 1), (42, 0)])
def test_commit_busy_bound(offset, busy):
    case = started("busy", enable=0)
    w = case.now + 2
    case.write_in(w, m.ADDR_CTRL, g.Case.ctrl_data(enable=0, commit=1))
    read = case.transfer(False, m.ADDR_STATUS)
    case.schedule(w + 1 + offset - 1, read)
    case.finish(None)
    assert read.read_data >> m.STATUS_BUSY & 1 == busy
    assert read.read_data & 0xF == (2 if offset else 1)


@pytest.mark.parametrize("offset, busy, epoch", [(64, 1, 1), (65, 1, 2), (105, 1, 2), (106, 0, 2)])
def test_l_change_bound(offset, busy, epoch):
    case = started("l_change", enable=0)
    case.write(m.ADDR_L_NEXT, 3)
    case.drain()
    w = case.now + 2
    case.write_in(w, m.ADDR_CTRL, g.Case.ctrl_data(enable=0, l_change=1))
    read = case.transfer(False, m.ADDR_STATUS)
    case.schedule(w + offset, read)
    case.finish(None)
    assert read.read_data >> m.STATUS_BUSY & 1 == busy
    assert read.read_data & 0xF == epoch
    assert (read.read_data >> 4) & 7 == (3 if epoch == 2 else 5)


@pytest.mark.parametrize("arrival, second", [(0, True), (-1, False)])
def test_commit_in_the_serve_cycle_of_a_waiting_commit(arrival, second):
    # the second commit waits for the first one's unlock and is served in s
    d = ls.Driver((m.ADDR_STATUS, m.ADDR_ACTIVE_INFO, m.ADDR_IRQ_STATUS))
    d.reset()
    w = d.now + 2
    d.write(w, m.ADDR_CTRL, ls.COMMIT)
    d.write(w + 3, m.ADDR_CTRL, ls.COMMIT)
    s = w + 1 + m.COMMIT_BOUND
    d.write(s + arrival - 1, m.ADDR_CTRL, ls.COMMIT)
    d.idle_until(s + 2 * m.COMMIT_BOUND + 4)
    pending = 1 << m.STATUS_PEND_COMMIT
    busy = 1 << m.STATUS_BUSY
    assert d.at(m.ADDR_STATUS, s) & (pending | busy) == pending
    assert [d.at(m.ADDR_ACTIVE_INFO, c) & 0xF for c in (s, s + 1)] == [1, 2]
    assert bool(d.at(m.ADDR_STATUS, s + 1) & pending) == second
    if second:
        third = s + m.COMMIT_BOUND
        assert d.at(m.ADDR_STATUS, third - 1) & busy and not d.at(m.ADDR_STATUS, third) & busy
        assert d.at(m.ADDR_STATUS, third) & pending and not d.at(m.ADDR_STATUS, third + 1) & pending
        assert [d.at(m.ADDR_ACTIVE_INFO, c) & 0xF for c in (third, third + 1)] == [2, 3]
    else:
        assert not d.at(m.ADDR_STATUS, s + m.COMMIT_BOUND) & (pending | busy)
        assert d.at(m.ADDR_ACTIVE_INFO, d.now - 1) & 0xF == 2


@pytest.mark.parametrize("arrival, second", [(0, True), (-1, False)])
def test_l_change_in_the_serve_cycle_of_a_waiting_l_change(arrival, second):
    # an L change to 3 waits behind a commit and is served in s; L_NEXT is
    # rewritten to 4 after s, so only a second operation can take it
    d = ls.Driver((m.ADDR_STATUS, m.ADDR_ACTIVE_INFO, m.ADDR_IRQ_STATUS))
    d.reset()
    d.write(d.now + 2, m.ADDR_L_NEXT, 3)
    w = d.now + 5
    d.write(w, m.ADDR_CTRL, ls.COMMIT)
    d.write(w + 3, m.ADDR_CTRL, ls.L_CHANGE)
    s = w + 1 + m.COMMIT_BOUND
    d.write(s + arrival - 1, m.ADDR_CTRL, ls.L_CHANGE)
    d.write(s + 2, m.ADDR_L_NEXT, 4)
    d.idle_until(s + 2 * m.L_CHANGE_BOUND + 4)
    pending = 1 << m.STATUS_PEND_L_CHANGE
    busy = 1 << m.STATUS_BUSY

    def info(cycle):
        value = d.at(m.ADDR_ACTIVE_INFO, cycle)
        return value & 0xF, value >> m.INFO_L & 7

    assert d.at(m.ADDR_STATUS, s) & (pending | busy) == pending
    assert bool(d.at(m.ADDR_STATUS, s + 4) & pending) == second
    assert [info(c) for c in (s + 64, s + 65)] == [(1, 5), (2, 3)]
    unlock = s + m.L_CHANGE_BOUND
    assert d.at(m.ADDR_STATUS, unlock - 1) & busy and not d.at(m.ADDR_STATUS, unlock) & busy
    assert d.at(m.ADDR_IRQ_STATUS, unlock) == 1 << m.IRQ_COMMIT_DONE | 1 << m.IRQ_L_CHANGE_DONE
    if second:
        # served at the unlock with the L_NEXT of that cycle
        assert d.at(m.ADDR_STATUS, unlock) & pending and not d.at(m.ADDR_STATUS, unlock + 1) & pending
        assert d.at(m.ADDR_STATUS, unlock + 1) & busy
        assert [info(c) for c in (unlock + 64, unlock + 65)] == [(2, 3), (3, 4)]
        assert not d.at(m.ADDR_STATUS, unlock + m.L_CHANGE_BOUND) & busy
    else:
        assert not any(d.at(m.ADDR_STATUS, c) & (pending | busy) for c in range(unlock, d.now))
        assert info(d.now - 1) == (2, 3)


def test_training_load_request_falls_at_its_serve():
    # the trainer is put in its load state with a buffer that is complete
    # in the next cycle and the sequencer idle, so the request is presented
    # there and served in the same cycle
    d = ls.Driver((m.ADDR_STATUS, m.ADDR_IRQ_STATUS))
    d.reset()
    d.idle(2)
    trainer = d.model.trainer
    trainer.state = m.TRAIN_LOAD
    trainer.divide(m.L_MAX, m.MODE_NRZ, d.now + 1 - m.DIVIDE_CYCLES)
    s = d.now + 1
    d.idle(m.INSTALL_BOUND + 20)
    pending = 1 << m.STATUS_PEND_LOAD
    busy = 1 << m.STATUS_BUSY
    assert not d.at(m.ADDR_STATUS, s - 1) & pending
    assert d.at(m.ADDR_STATUS, s) & (pending | busy) == pending
    assert d.at(m.ADDR_STATUS, s + 1) & (pending | busy) == busy
    assert d.at(m.ADDR_STATUS, s + m.INSTALL_BOUND - 1) & busy
    assert not any(d.at(m.ADDR_STATUS, c) & (pending | busy) for c in range(s + m.INSTALL_BOUND, d.now))
    assert d.at(m.ADDR_IRQ_STATUS, s + m.INSTALL_BOUND) == 1 << m.IRQ_TRAIN_DONE


def test_commit_epoch_boundary_in_traffic():
    _, codes = bit_words(60, 9)
    case = started("epoch")
    feed = iter(codes)
    case.stream([next(feed) for _ in range(5)])
    w = case.now + 3
    case.write_in(w, m.ADDR_CTRL, g.Case.ctrl_data(commit=1))
    case.stream(list(feed))
    words = words_by_accept(case.finish(None))
    assert words[w - 2].epoch == 1 and words[w - 1].epoch == 2


@pytest.mark.parametrize("delay, epoch", [(24, 2), (25, 1)])
def test_commit_epoch_at_hold_limit(delay, epoch):
    _, codes = bit_words(2, 10)
    case = started("epoch_hold")
    case.stream(codes)
    last = case.now - 1
    case.write_in(last + delay, m.ADDR_CTRL, g.Case.ctrl_data(commit=1))
    case.idle(70)
    word = words_by_accept(case.finish(None))[last]
    assert word.rule == "hold" and word.epoch == epoch


def test_waiting_shadow_write_delays_pending_commit():
    _, codes = bit_words(140, 11)
    case = started("wait")
    feed = iter(codes)
    case.stream([next(feed) for _ in range(4)])
    w = case.now + 2
    serve = w + 1
    case.write_in(w, m.ADDR_CTRL, g.Case.ctrl_data(commit=1))
    case.write_in(w + 2, m.ADDR_CTRL, g.Case.ctrl_data(commit=1))
    case.write_in(w + 4, m.ADDR_SHADOW_TABLE, 0x00050005)
    case.stream([next(feed) for _ in range(8)])
    status = case.transfer(False, m.ADDR_STATUS)
    case.queue.append(status)
    case.stream(list(feed))
    words = case.finish(None)
    write = case.model.transfers[-2]
    assert write.complete_cycle == serve + m.COMMIT_BOUND
    assert status.read_data >> m.STATUS_BUSY & 1 == 1
    assert status.read_data >> m.STATUS_STAGING & 1 == 0
    second_serve = serve + m.COMMIT_BOUND + 1
    first_new = min(word.cycle - m.RELEASE_TO_OUT for word in words if word.epoch == 3)
    assert first_new == second_serve + 2


def test_staging_lost_rules():
    case = started("staging")
    case.write(m.ADDR_SHADOW_TABLE + 4, 0x00100010)
    case.read(m.ADDR_STATUS)
    case.ctrl(enable=1, l_change=1, commit=1)
    case.read(m.ADDR_STATUS)
    case.drain()
    case.idle(m.L_CHANGE_BOUND)
    case.write(m.ADDR_SHADOW_TABLE + 4, 0x00200020, error=True)
    case.read(m.ADDR_SHADOW_TABLE + 4)
    case.ctrl(enable=0, commit=1, error=True)
    case.read(m.ADDR_CTRL)
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_IRQ_STATUS)
    case.ctrl(enable=1, staging_clear=1)
    case.write(m.ADDR_SHADOW_TABLE + 4, 0x00300030)
    case.ctrl(enable=1, commit=1)
    case.drain()
    case.idle(m.COMMIT_BOUND)
    case.read(m.ADDR_ACTIVE_TABLE + 4)
    case.read(m.ADDR_STATUS)
    case.finish(None)
    reads = [t.read_data for t in case.model.transfers if not t.write]
    staged, lost, shadow, ctrl, status, irq, active, final = reads
    assert staged >> m.STATUS_STAGING & 1 == 1
    assert lost >> m.STATUS_STAGING_LOST & 1 == 1 and lost >> m.STATUS_STAGING & 1 == 0
    assert lost >> m.STATUS_PEND_COMMIT & 1 == 0 and lost >> m.STATUS_BUSY & 1 == 1
    assert shadow == 0xFF40FF40
    assert ctrl == 1
    assert status & 0xF == 2 and status >> m.STATUS_BUSY & 1 == 0
    assert irq == (1 << m.IRQ_COMMIT_DONE) | (1 << m.IRQ_L_CHANGE_DONE) | (1 << m.IRQ_STAGING_LOST)
    assert active == 0x00300030
    assert final & 0xF == 3 and final >> m.STATUS_STAGING_LOST & 1 == 0


def test_irq_clear_loses_to_same_cycle_event():
    for offset, expected in ((41, 1), (43, 0)):
        case = started("irq", enable=0)
        case.write(m.ADDR_IRQ_STATUS, m.IRQ_MASK)
        case.write(m.ADDR_IRQ_ENABLE, 1)
        case.drain()
        w = case.now + 2
        case.write_in(w, m.ADDR_CTRL, g.Case.ctrl_data(enable=0, commit=1))
        case.write_in(w + 1 + offset, m.ADDR_IRQ_STATUS, 1)
        case.drain()
        assert case.model.irq() == bool(expected)
        case.read(m.ADDR_IRQ_STATUS)
        case.finish(None)
        assert case.model.transfers[-1].read_data == expected


# =============================================================================
# Registers and reset
# =============================================================================


REFUSED = [
    (m.ADDR_ID, 0, 0xF),
    (0x00C, 0, 0xF),
    (0x011, 1, 0xF),
    (m.ADDR_L_NEXT, 5, 0x7),
    (m.ADDR_L_NEXT, 1, 0xF),
    (m.ADDR_L_NEXT, 6, 0xF),
    (m.ADDR_LOS_HOLDOFF, 65, 0xF),
    (m.ADDR_TRAIN_COUNT, 0, 0xF),
    (m.ADDR_TRAIN_COUNT, 262145, 0xF),
    (m.ADDR_TRAIN_LOCK, 0x00801000, 0xF),
    (m.ADDR_TRAIN_TIMEOUT, 0, 0xF),
    (m.ADDR_TRACK_CTRL, 0x00050000, 0xF),
    (m.ADDR_TRACK_CTRL, 0x0005000D, 0xF),
    (m.ADDR_MON_CTRL, 0, 0xF),
    (m.ADDR_ACTIVE_TABLE + 8, 0, 0xF),
    (m.ADDR_STATUS, 0, 0xF),
    (0x600, 0, 0xF),
]


@pytest.mark.parametrize("address, data, strobe", REFUSED)
def test_refused_writes_have_no_effect(address, data, strobe):
    case = g.Case("refused")
    case.reset()
    case.write(address, data, strobe, error=True)
    case.read(m.ADDR_TRACK_CTRL)
    case.read(m.ADDR_L_NEXT)
    case.read(m.ADDR_TRAIN_LOCK)
    case.finish(None)
    reads = [t.read_data for t in case.model.transfers if not t.write]
    assert reads == [0x01000005, 5, 0x00808004]


def test_reads_and_reserved_bits():
    case = g.Case("reads")
    case.reset()
    for address in (m.ADDR_ID, m.ADDR_VERSION, m.ADDR_CONFIG, m.ADDR_STATUS,
                    m.ADDR_SHADOW_INFO, m.ADDR_TRAIN_COUNT, m.ADDR_STUCK_WORDS):
        case.read(address)
    case.read(0x00C, error=True)
    case.read(0x016, error=True)
    case.write(m.ADDR_L_NEXT, 0xFFFFFCF3)
    case.read(m.ADDR_L_NEXT)
    case.write(m.ADDR_IN_OFFSET, 0xFFFFFF80 | 0x7B)
    case.read(m.ADDR_IN_OFFSET)
    case.write(m.ADDR_IRQ_ENABLE, 0xFFFFFFFF)
    case.read(m.ADDR_IRQ_ENABLE)
    case.write(m.ADDR_CTRL, 0xFFFFE0F1 & ~0x0E02)
    case.read(m.ADDR_CTRL)
    case.finish(None)
    reads = [t.read_data for t in case.model.transfers if not t.write]
    # CONFIG: PROFILES 64 in 31:25, PAM4 in 24, LATENCY 41, BLOCKS 4, L_MAX 5,
    # SYMBOLS 128; IRQ_ENABLE holds 13 bits
    assert reads == [0x4552554D, 0x00010002, 0x81294580, 0x50, 0x150, 262144, 8,
                     0, 0, 3, 0x7B, 0x1FFF, 1]
    assert case.model.fields["offset"] == -5


def test_version_fields():
    case = g.Case("version")
    case.reset()
    case.read(m.ADDR_VERSION)
    case.write(m.ADDR_VERSION, 0x00020003, error=True)
    case.read(m.ADDR_VERSION)
    case.finish(None)
    reads = [t.read_data for t in case.model.transfers if not t.write]
    assert [value >> 16 for value in reads] == [1, 1]
    assert [value & 0xFFFF for value in reads] == [2, 2]


def test_reset_drops_words_in_flight():
    _, codes = bit_words(80, 12)
    case = started("reset")
    first = case.now
    case.stream(codes[:60])
    reset = case.now
    case.tick(rst_n=0, valid=1, codes=codes[60])
    case.word(codes[61])
    case.read_in(case.now + 1, m.ADDR_STATUS)
    case.stream(codes[62:])
    words = case.finish(None)
    assert max(word.cycle for word in words) == reset
    assert len(words) == reset - m.LATENCY - first + 1
    read = case.model.transfers[-1]
    assert read.complete_cycle == reset + 3 and read.read_data == 0x50


def test_case_files_round_trip(tmp_path):
    _, codes = bit_words(40, 13)
    case = started("round_trip", newest_bit_table())
    case.read(m.ADDR_STATUS)
    case.stream(codes[:20], gaps=[0] * 10 + [30] + [0] * 9)
    case.write_in(case.now + 1, m.ADDR_CTRL, 0)
    case.stream(codes[20:22])
    expected = case.finish(tmp_path)
    cycles = g.read_stim(tmp_path / "round_trip.stim")
    assert len(cycles) == len(case.cycles)
    words, transfers = m.run(cycles)
    assert [(w.cycle, w.accept_cycle, int(w.squelch), w.epoch, w.data) for w in words] \
        == g.read_exp(tmp_path / "round_trip.exp") \
        == [(w.cycle, w.accept_cycle, int(w.squelch), w.epoch, w.data) for w in expected]
    written = [c.apb for c in cycles if c.apb is not None]
    assert [(t.read_data, t.error) for t in transfers if not t.write] \
        == [(t.read_data, t.error) for t in written if not t.write]


# The test target gives the folder that its testbench replays, so that these
# checks read the same files and the cases are generated once.
@pytest.fixture(scope="module")
def generated(tmp_path_factory):
    given = os.environ.get("ERU_CASE_DIR")
    if given:
        folder = pathlib.Path(given)
        if not (folder / "tests.txt").is_file():
            pytest.fail(f"ERU_CASE_DIR {given} holds no generated cases")
        return folder
    folder = tmp_path_factory.mktemp("cases")
    g.generate(folder)
    return folder


def test_generated_cases_parse_and_replay(generated):
    names = (generated / "tests.txt").read_text().split()
    assert len(names) >= 15
    total = 0
    for name in names:
        cycles = g.read_stim(generated / f"{name}.stim")
        expected = g.read_exp(generated / f"{name}.exp")
        total += len(cycles)
        words, transfers = m.run(cycles)
        assert [(w.cycle, w.accept_cycle, int(w.squelch), w.epoch, w.data) for w in words] == expected
        written = [c.apb for c in cycles if c.apb is not None]
        assert [(t.error, t.read_data, t.free if t.read_data is not None else 0) for t in transfers] == \
            [(t.error, t.read_data if not t.write else None, t.free) for t in written]
        assert all(0 < cycle - accept <= m.LATENCY_MAX for cycle, accept, *_ in expected)
        assert any(not squelch for _, _, squelch, _, _ in expected) or name.startswith("reset")
    assert total <= g.CYCLE_BUDGET


def test_monitor_lock_check():
    seed = np.random.default_rng(14).integers(0, 2, size=31).astype(np.uint8)
    line = np.concatenate((seed, m.prbs31_predict(seed, 6 * m.SYMBOLS - 31)))
    words = [m.OutputWord(100 + i, 59 + i, False, 1, m.bits_to_int(line[128 * i:128 * (i + 1)]))
             for i in range(6)]
    assert m.monitor_lock_cycle(words, 4, 16, 128) == 100
    assert m.monitor_lock_cycle(words, 4, 16, 400) is None
    noise = np.random.default_rng(15).integers(0, 2, size=6 * m.SYMBOLS)
    random = [m.OutputWord(100 + i, 59 + i, False, 1, m.bits_to_int(noise[128 * i:128 * (i + 1)]))
              for i in range(6)]
    assert m.monitor_lock_cycle(random, 4, 16, 128) is None
