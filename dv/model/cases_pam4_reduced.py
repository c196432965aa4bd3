# =============================================================================
# cases_pam4_reduced.py : PAM4 replay case of the reduced build
# =============================================================================

import numpy as np

import channel
import float_mlse
import learn_table
import eru_model as m
import gen_cases as g
import cases_pam4_modes as modes
import cases_pam4_probe as probe

PAM4        = m.MODE_PAM4
MEMORY      = 1      # the reduced build's only L_p
DELAY       = 0      # decision symbol m estimates line symbol m
LIVE_WORDS  = 120
TRAIN_WORDS = 1024   # separate record the host table is learned from
BER_LIMIT   = 0.02

# =============================================================================
# Table and checks
# =============================================================================


def pam4_table(line, words):
    """Table at L_p = 1 learned from the first words of a line and its known
    bits, with the R(PAM4, 1) entry where a pattern is never seen."""
    symbols = words * m.SYMBOLS
    codes = line.codes[:m.PHASES * symbols].astype(np.int64) - channel.ADC_MID
    pairs = float_mlse.pam4_pairs(codes).astype(np.int64)
    pattern = float_mlse.pam4_pattern_indices(line.bits[:symbols], MEMORY, DELAY, len(pairs))
    keep = pattern >= 0
    counts = np.bincount(pattern[keep], minlength=m.PATTERNS)
    sums = np.stack([np.bincount(pattern[keep], weights=pairs[keep, phase], minlength=m.PATTERNS)
                     for phase in range(m.PHASES)], axis=1).round().astype(np.int64)
    return learn_table.table_entries(sums, counts, modes.reset_table(PAM4, MEMORY))


def check_bank(case, mode, memory, acquired, table, what):
    status = case.peek(m.ADDR_STATUS)
    case.check(modes.field(status, m.STATUS_MODE) == mode
               and modes.field(status, m.INFO_L, 3) == memory
               and modes.field(status, m.STATUS_ACQUIRED) == acquired,
               f"{what}: STATUS {status:#x}")
    wrong = np.flatnonzero((case.active_table() != table).any(axis=1))
    case.check(len(wrong) == 0, f"{what}: active table differs at patterns {wrong[:8].tolist()}")


def line_errors(case, words, switch):
    """Bit errors and bits of the live PAM4 words against the PAM4 line."""
    errors = total = 0
    for word in words:
        origin = case.origin.get(word.accept_cycle)
        if word.squelch or word.accept_cycle < switch or origin is None:
            continue
        first = origin // m.PHASES + 2 * DELAY
        line = case.line.bits[first:first + m.SYMBOLS]
        errors += int(np.count_nonzero(m.word_bits(word.data) != line))
        total += m.SYMBOLS
    return errors, total


# =============================================================================
# Case
# =============================================================================


def reduced_pam4_case(folder):
    """NRZ traffic on the reset table, a mode change into PAM4 at L_p = 1 in
    traffic, a learned table written behind it and committed, then PAM4
    traffic with gaps up to the hold limit."""
    case = g.Case("reduced_pam4")
    nrz = g.Line(80, g.SHORT, "mid", 2600, source="random")
    pam4 = modes.pam4_line(LIVE_WORDS + 160, 2601, source="random")
    table = pam4_table(modes.pam4_line(TRAIN_WORDS, 2602, source="random", margin=0), TRAIN_WORDS)
    case.line = nrz
    case.reset()
    case.read(m.ADDR_CONFIG)
    case.read(m.ADDR_L_NEXT)
    case.note("reset table committed with ENABLE, NRZ at L = 3")
    case.ctrl(enable=1, commit=1)
    case.drain()
    case.feed_until(modes.idle_sequencer, m.COMMIT_BOUND, "commit unlock")

    case.note("mode change to PAM4 at L_p = 1 in traffic, active table read after the swap, "
              "learned table written behind it and committed")
    case.write(m.ADDR_L_NEXT, modes.l_next(PAM4, MEMORY))
    case.feed_while_apb()
    serve = case.now + 3
    swap = serve + m.L_CHANGE_WRITES
    case.pulse_in(serve - 1, l_change=1)
    case.read_in(swap + 2, m.ADDR_STATUS)
    case.read_active_table()
    case.load_table(table)
    case.read(m.ADDR_STATUS)
    case.pulse(commit=1)
    case.read(m.ADDR_SHADOW_INFO)
    # A word takes the bank of its release, so the first word decoded in
    # PAM4 is the one accepted two cycles before the swap.
    while case.now < swap - 2:
        case.line_word()
    switch = case.now
    case.line = pam4
    case.feed_until(lambda c: c.now >= serve + m.L_CHANGE_BOUND, m.L_CHANGE_BOUND, "unlock")
    check_bank(case, PAM4, MEMORY, 0, modes.reset_table(PAM4, MEMORY), "after the mode change")
    case.feed_while_apb()
    case.feed_until(lambda c: c.status_bit(m.STATUS_BUSY) == 0, m.COMMIT_BOUND + 4, "commit")
    check_bank(case, PAM4, MEMORY, 1, table, "after the commit")

    case.note("PAM4 traffic, gaps of 1 and HOLD_MAX + 1 cycles")
    gaps = [0] * LIVE_WORDS
    gaps[LIVE_WORDS // 4] = 1
    gaps[LIVE_WORDS // 2] = m.HOLD_MAX + 1
    case.feed(LIVE_WORDS, gaps=gaps)
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_ACTIVE_INFO)
    case.read(m.ADDR_ACTIVE_TABLE + 4 * 9)
    case.feed_while_apb()
    case.finish_line(8)
    words = case.finish(folder)

    first = min((word.accept_cycle for word in case.model.words
                 if word.bank is not None and word.bank.mode == PAM4), default=None)
    case.check(first == switch,
               f"first PAM4 word accepted in cycle {first}, line switched in cycle {switch}")
    late = [word.cycle - word.accept_cycle for word in words
            if word.cycle - word.accept_cycle != m.LATENCY]
    case.check(sorted(late) == [m.LATENCY + 1, m.LATENCY_MAX],
               f"latency {late} off the continuous one, one cycle more and the hold limit expected")
    errors, total = line_errors(case, words, switch)
    case.check(total >= LIVE_WORDS * m.SYMBOLS and errors < BER_LIMIT * total,
               f"{errors} errors in {total} live PAM4 bits")
    case.summary.append(f"BER {errors / max(total, 1):.2e} over {total} PAM4 bits")
    return words, case


BUILDERS = [reduced_pam4_case]
RACE = [probe.race_reduced_case]
