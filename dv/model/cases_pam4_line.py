# =============================================================================
# cases_pam4_line.py : top-level PAM4 line cases at L_p = 2
# =============================================================================

import itertools

import numpy as np

import channel
import float_mlse
import learn_table
import eru_model as m
import gen_cases as g

PAM4          = m.MODE_PAM4
MEMORY        = 2      # L_p of every case here
DELAY         = 1      # decision symbol m estimates line symbol m + 1
BIT_DELAY     = 2 * DELAY
RESET_DELAY   = 0      # bit delay of decisions from R(PAM4, 2) and tables trained from them
PAM4_SAMPLES  = 4      # ADC samples of one PAM4 symbol
PAM4_SYMBOLS  = m.SYMBOLS // 2
GRAY          = (0, 1, 3, 2)
EQ_WORDS      = 360
TRAIN_WORDS   = 192    # tap symbols of a cold acquisition
TRACK_SHIFT   = 5
TRACK_EVERY   = 48
BER_LIMIT     = 0.05   # sanity bound on the replay's decisions against the line
RAW_LIMIT     = 0.05   # raw decisions from R(PAM4, 2)

# =============================================================================
# Specification values
# =============================================================================


def l_next(mode, memory):
    return mode << m.L_NEXT_MODE | memory


def pam4_reset_table():
    """R(PAM4, 2), with g(m) the level of pattern bits 5:4 and g(m-1) that
    of bits 3:2: phase 0 is -192 + 64 (g(m) + g(m-1)) and phase 1 is
    -192 + 128 g(m)."""
    newest = np.array([GRAY[p >> 4 & 3] for p in range(m.PATTERNS)], dtype=np.int64)
    previous = np.array([GRAY[p >> 2 & 3] for p in range(m.PATTERNS)], dtype=np.int64)
    return np.stack((-192 + 64 * (newest + previous), -192 + 128 * newest), axis=1)


def field(value, lsb, width=1):
    return None if value is None else value >> lsb & ((1 << width) - 1)


def word_bits(value):
    return np.unpackbits(np.frombuffer(int(value).to_bytes(m.SYMBOLS // 8, "little"), np.uint8),
                         bitorder="little")


# =============================================================================
# PAM4 line
# =============================================================================


def pam4_codes(count, length_km, level, seed, bits=None, pmd_period=None, source="random"):
    """ADC codes (count x 256) and line bits of a PAM4 run. With bits, the
    record carries them, padded with random bits outside."""
    config = channel.case_config(length_km, level, pmd=pmd_period is not None, mode="pam4")
    if pmd_period is not None:
        config.dgd_period_symbols = pmd_period
    length = count * m.SYMBOLS
    if bits is None:
        config.source = source
        line, codes = channel.simulate(length, config, seed)
        return np.asarray(codes, np.uint8).reshape(count, m.SAMPLES), line
    rng = np.random.default_rng(seed)
    total, first = channel.record_layout(length, "pam4")
    extended = rng.integers(0, 2, size=total, dtype=np.uint8)
    extended[first:first + length] = bits[:length]
    clean = channel.noiseless_samples(extended, length, config)
    noise = channel.unit_noise_samples(total, length, rng)
    codes = channel.agc_adc(clean + channel.noise_sigma(config.snr_db) * noise)
    return np.asarray(codes, np.uint8).reshape(count, m.SAMPLES), np.asarray(bits[:length], np.uint8)


def pam4_table(bits, codes):
    """Table at L_p = 2 learned from known line bits: the rounded mean of x0
    (sample 4m) and x1 (sample 4m+2) per PAM4 pattern, with the R(PAM4, 2)
    entry where a pattern is never seen."""
    codes = np.asarray(codes, dtype=np.int64).reshape(-1)
    pairs = float_mlse.pam4_pairs(codes - channel.ADC_MID).astype(np.int64)
    pattern = float_mlse.pam4_pattern_indices(bits, MEMORY, DELAY, len(pairs))
    keep = pattern >= 0
    counts = np.bincount(pattern[keep], minlength=m.PATTERNS)
    sums = np.stack([np.bincount(pattern[keep], weights=pairs[keep, phase], minlength=m.PATTERNS)
                     for phase in range(m.PHASES)], axis=1).round().astype(np.int64)
    return learn_table.table_entries(sums, counts, pam4_reset_table())


def learned_pam4_table(length_km, level, seed):
    """Table learned from a separate random-bit PAM4 record."""
    words = g.TRAIN_SYMBOLS // m.SYMBOLS
    codes, bits = pam4_codes(words, length_km, level, seed)
    return pam4_table(bits, codes)


class Pam4Line(g.Line):
    """A continuous PAM4 line taken a word at a time."""

    def __init__(self, count, length_km, level, seed, source="prbs31", bits=None,
                 pmd_period=None, margin=8):
        codes, self.bits = pam4_codes(count + margin, length_km, level, seed, bits=bits,
                                      pmd_period=pmd_period, source=source)
        self.codes = codes.reshape(-1)
        self.position = 0

    def table(self, words):
        symbols = words * m.SYMBOLS
        return pam4_table(self.bits[:symbols], self.codes[:2 * symbols])


# =============================================================================
# Bring-up and checks
# =============================================================================


def mode_change(case):
    case.write(m.ADDR_L_NEXT, l_next(PAM4, MEMORY))
    case.pulse(l_change=1)


def bring_up_pam4(case, table):
    """Reset, mode change with no words flowing, then the table written
    behind it. The first shadow write meets the locked shadow and waits with
    PREADY low, so it completes at the unlock."""
    case.reset()
    case.read(m.ADDR_ID)
    case.read(m.ADDR_VERSION)
    case.read(m.ADDR_CONFIG)
    case.note("mode change to PAM4 at L_p = 2, learned table written behind it")
    mode_change(case)
    case.read(m.ADDR_STATUS)
    case.load_table(table)
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_ACTIVE_INFO)
    case.pulse(commit=1)
    case.drain()
    case.idle(2)
    check_active(case, table, acquired=1)


def check_active(case, table, acquired):
    status = case.peek(m.ADDR_STATUS)
    case.check(field(status, m.STATUS_MODE) == PAM4 and field(status, m.INFO_L, 3) == MEMORY,
               f"STATUS {status:#x} does not show PAM4 at L_p = {MEMORY}")
    case.check(field(status, m.STATUS_ACQUIRED) == acquired, f"ACQUIRED is not {acquired}")
    wrong = np.flatnonzero((case.active_table() != table).any(axis=1))
    case.check(len(wrong) == 0, f"active table differs at patterns {wrong[:8].tolist()}")


def check_latency(case, words):
    late = [word for word in words if word.cycle - word.accept_cycle != m.LATENCY]
    case.check(not late, f"{len(late)} words not at latency {m.LATENCY}")


def line_errors(case, words, delay=BIT_DELAY, raw=False):
    """Bit errors and bits of unsquelched words (or, with raw, of every word
    free of absent, los and stuck) against the line, decision bit k being
    line bit k + delay."""
    errors = total = 0
    for word in words:
        if raw and not m.usable_for_training(word.causes):
            continue
        if not raw and word.squelch:
            continue
        origin = case.origin.get(word.accept_cycle)
        if origin is None:
            continue
        first = origin // m.PHASES + delay
        line = case.line.bits[first:first + m.SYMBOLS]
        if len(line) < m.SYMBOLS or first < 0:
            continue
        errors += int(np.count_nonzero(word_bits(word.raw if raw else word.data) != line))
        total += m.SYMBOLS
    return errors, total


def check_alignment(case, words, expected=BIT_DELAY, raw=False, limit=BER_LIMIT):
    """The decisions sit at the expected delay against the line, as the key
    of the table in use puts them."""
    rates = {}
    for delay in range(-2, 7):
        errors, total = line_errors(case, words, delay, raw)
        if total:
            rates[delay] = errors / total
    if not rates:
        case.check(False, "no words to align with the line")
        return None
    best = min(rates, key=rates.get)
    case.check(best == expected and rates[best] < limit,
               f"decisions align with the line at delay {best}, bit error rate {rates[best]:.4f}")
    case.summary.append(f"BER {rates[best]:.2e} at delay {best}")
    return best


def check_offline(case, words, codes, table):
    """Unsquelched decisions of one continuous stream equal the block
    decoder run offline over the same words with the same table."""
    offline = m.decode_stream(np.asarray(codes).reshape(-1), table, MEMORY, mode=PAM4)
    offline = offline.reshape(-1, m.SYMBOLS)
    case.check(len(words) == len(offline), f"{len(words)} words out, {len(offline)} in")
    wrong = [index for index, word in enumerate(words[:len(offline)])
             if not word.squelch and not np.array_equal(word_bits(word.data), offline[index])]
    case.check(not wrong, f"words {wrong[:6]} differ from the offline decoder")


def check_float(case, words, codes, bits, table_bits, table_codes):
    """Line errors of the replay stay near those of the float MLSE on the
    same samples. The margin of 20 bits covers the short record."""
    offset = float(channel.ADC_MID)
    table = float_mlse.pam4_representatives(table_bits, table_codes.reshape(-1) - offset,
                                            MEMORY, DELAY)
    decisions = float_mlse.pam4_viterbi(np.asarray(codes, np.float64).reshape(-1) - offset,
                                        table, MEMORY)
    fixed = np.concatenate([word_bits(word.data) for word in words])
    live = np.repeat([not word.squelch for word in words], m.SYMBOLS)
    line = np.asarray(bits[BIT_DELAY:], np.uint8)
    span = min(len(line), len(fixed))
    live = live[:span]
    float_errors = int(np.count_nonzero(decisions[:span][live] != line[:span][live]))
    fixed_errors = int(np.count_nonzero(fixed[:span][live] != line[:span][live]))
    case.summary.append(f"float {float_errors}, fixed {fixed_errors} errors")
    case.check(fixed_errors <= 1.25 * float_errors + 20,
               f"fixed point {fixed_errors} errors, float MLSE {float_errors}")


# =============================================================================
# Equalization
# =============================================================================


def pam4_equalization_case(folder, length_km, level, seed):
    case = g.Case(f"pam4_eq_{int(length_km)}km_{level}")
    table_codes, table_bits = pam4_codes(g.TRAIN_SYMBOLS // m.SYMBOLS, length_km, level, seed)
    table = pam4_table(table_bits, table_codes)
    case.line = Pam4Line(EQ_WORDS, length_km, level, seed + 1, source="random", margin=0)
    bring_up_pam4(case, table)
    case.write(m.ADDR_MON_CTRL, g.MON_WINDOW)
    case.note("PAM4 traffic at one word a clock")
    case.feed_while_apb()
    case.feed(20)
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_ACTIVE_INFO)
    case.read(m.ADDR_SHADOW_INFO)
    case.read(m.ADDR_IRQ_STATUS)
    case.read(m.ADDR_ACTIVE_TABLE + 4 * 45)
    case.feed_while_apb()
    case.feed(EQ_WORDS - 80 - case.line.position // m.SAMPLES)
    case.note("monitor snapshot in PAM4 traffic")
    case.pulse(snapshot=1)
    case.read_monitor()
    case.feed_while_apb()
    case.check(case.peek(m.ADDR_MON_QUALITY) > 0, "no PAM4 quality window completed")
    case.finish_line(EQ_WORDS - case.line.position // m.SAMPLES)
    words = case.finish(folder)

    check_latency(case, words)
    case.check(sum(word.squelch for word in words) == 2, "squelched words other than the ends")
    streamed = case.line.codes[:case.line.position]
    # every accepted word is the next word of the line
    case.origin = {word.accept_cycle: index * m.SAMPLES for index, word in enumerate(words)}
    check_offline(case, words, streamed, table)
    check_alignment(case, words)
    check_float(case, words, streamed, case.line.bits, table_bits, table_codes)
    return words, case


# =============================================================================
# Cold acquisition
# =============================================================================


def expected_pam4_load(case, words, lock, count, active, delay):
    """Table a PAM4 load writes at L_p = 2, summed from the line's own bits
    and samples over the count words output after the word that locked the
    trainer. Returns the table and the number of patterns never seen."""
    line = case.line
    order = {word.cycle: index for index, word in enumerate(words)}
    used = [word for word in words if word.cycle > lock][:count]
    sums = np.zeros((m.PATTERNS, m.PHASES), dtype=np.int64)
    counts = np.zeros(m.PATTERNS, dtype=np.int64)
    for word in used:
        tap = order[word.cycle] % PAM4_SYMBOLS
        start = case.origin[word.accept_cycle]
        newest = start // m.PHASES + 2 * tap + 1 + delay
        pattern = 0
        for age in range(m.L_MAX + 1):
            pattern = pattern << 1 | int(line.bits[newest - age])
        sample = start + PAM4_SAMPLES * tap
        sums[pattern] += [g.sample_value(line.codes[sample]), g.sample_value(line.codes[sample + 2])]
        counts[pattern] += 1
    table = learn_table.table_entries(sums, counts, active)
    return table, int(np.count_nonzero(counts == 0))


def pam4_train_cold_case(folder, length_km, count, seed):
    case = g.Case(f"pam4_train_cold_{int(length_km)}km")
    case.line = Pam4Line(count + 1500, length_km, "mid", seed)
    case.watch = True
    case.reset()
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.write(m.ADDR_TRAIN_COUNT, count)
    case.write(m.ADDR_MON_CTRL, g.MON_WINDOW)
    case.note("mode change to PAM4 at L_p = 2 in traffic")
    mode_change(case)
    case.read(m.ADDR_STATUS)
    case.feed_while_apb()
    case.feed_until(lambda c: c.status_bit(m.STATUS_BUSY) == 0, m.L_CHANGE_BOUND + 4, "mode change")
    check_active(case, pam4_reset_table(), acquired=0)
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_ACTIVE_INFO)
    case.read(m.ADDR_IRQ_STATUS)
    case.read_active_table()
    case.feed_while_apb()

    case.note("RETRAIN from the PAM4 reset table")
    case.pulse(retrain=1)
    case.read_training()
    case.feed_while_apb()
    case.feed_until(lambda c: c.train_state() == m.TRAIN_ACCUMULATE, 1000, "lock")
    case.read_training()
    case.feed_until(lambda c: g.tap_count(c) >= count // 2, count, "half count")
    case.read_training()
    lock, taken = g.train_to_load(case, count + 200)
    case.read_training()
    serve, active, memory = g.serve_load(case)
    case.read_training()
    loaded = g.finish_load(case)

    case.note("trained table read whole, then decisions with it")
    case.read_training()
    case.read(m.ADDR_IRQ_STATUS)
    case.read(m.ADDR_ACTIVE_INFO)
    case.read_active_table()
    case.feed_while_apb()
    case.feed(40)
    case.finish_line(4)
    words = case.finish(folder)

    case.check(memory == MEMORY and case.model.trainer.mode == PAM4,
               f"load at L {memory} in mode {case.model.trainer.mode}")
    # R(PAM4, 2) keys its levels on the newest symbol of the pattern, so the
    # raw decisions estimate the line symbol itself. The trainer sums by the
    # patterns it decides, so the loaded table keeps that alignment.
    swap = serve + m.INSTALL_SWAP
    delay = check_alignment(case, [w for w in words if lock is not None and lock < w.cycle < swap],
                            RESET_DELAY, raw=True, limit=RAW_LIMIT)
    check_alignment(case, [w for w in words if w.cycle > swap + m.LATENCY], RESET_DELAY)
    if lock is None:
        case.check(False, "trainer never seen in the accumulate state")
    elif delay is not None:
        expected, unseen = expected_pam4_load(case, words, lock, taken, active, delay)
        wrong = np.flatnonzero((expected != loaded).any(axis=1))
        case.check(len(wrong) == 0, f"loaded table differs from the line's own sums at "
                   f"patterns {wrong[:8].tolist()}")
        case.summary.append(f"{unseen} patterns unseen")
    g.check_live_from(case, words, serve + m.INSTALL_SWAP + 2 + m.RELEASE_TO_OUT,
                      "ACQUIRED from the load's swap")
    return words, case


# =============================================================================
# Tracking with racing host writes
# =============================================================================


def pam4_track_races_case(folder):
    case = g.Case("pam4_track_races")
    case.line = Pam4Line(2100, g.SHORT, "mid", 3210, pmd_period=g.TRACK_PERIOD)
    start = case.line.table(256)
    rng = np.random.default_rng(3211)
    bring_up_pam4(case, start)
    case.write(m.ADDR_TRACK_CTRL, g.track_ctrl(TRACK_SHIFT, TRACK_EVERY))
    case.write(m.ADDR_MON_CTRL, g.MON_WINDOW)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.note(f"tracking on, INTERVAL {TRACK_EVERY}, SHIFT {TRACK_SHIFT}")
    case.tracking = 1
    case.pulse()
    case.feed_while_apb()
    case.feed(120)

    g.staging_races(case, rng, start, (0, -1, 1, None, 0, 1), (90, 150))

    case.note("monitor snapshot, tables read with tracking on, then off")
    case.pulse(snapshot=1)
    case.read_monitor()
    case.read_active_table()
    case.feed_while_apb()
    case.tracking = 0
    case.pulse()
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_ACTIVE_INFO)
    case.read_shadow_table()
    case.feed_while_apb()
    bits = case.peek(m.ADDR_MON_BITS_LO)
    errors = case.peek(m.ADDR_MON_ERRORS)
    case.check(bits > 0 and errors < bits // 100, f"monitor counted {errors} errors in {bits} bits")
    case.finish_line(4)
    words = case.finish(folder)

    commits = sum(1 for before, after in zip(words, words[1:]) if before.epoch != after.epoch)
    case.check(commits >= 15, f"only {commits} epoch changes in the output")
    moved = int(np.count_nonzero((case.active_table() != start).any(axis=1)))
    case.check(moved >= 16, f"only {moved} patterns moved by tracking")
    case.summary.append(f"{commits} epoch changes, {moved} patterns moved")
    return words, case


# =============================================================================
# Loss of signal, stuck ADC and reset
# =============================================================================


def check_los_episodes(case, words, episodes):
    """With holdoff H, the max(2, H+1) - 1 words after the last LOS word of
    an episode are squelched and the next one is live."""
    for last, holdoff in episodes:
        after = [word for word in words if word.accept_cycle > last]
        dark = max(2, holdoff + 1) - 1
        squelched = [word.squelch for word in after[:dark + 1]]
        case.check(squelched == [True] * dark + [False],
                   f"after LOS in cycle {last}, holdoff {holdoff}: squelch {squelched[:dark + 1]}")
    case.summary.append(f"{len(episodes)} LOS episodes")


def pam4_los_case(folder):
    case = g.Case("pam4_los")
    table = learned_pam4_table(g.LONG, "clean", 3300)
    words, _ = pam4_codes(300, g.LONG, "clean", 3301)
    los = np.zeros(len(words), dtype=int)
    los[30:33] = 1
    los[90] = 1
    los[150:152] = 1
    bring_up_pam4(case, table)
    episodes = []
    case.note("LOS for three words, holdoff 16")
    case.stream(words[:34], los=los[:34])
    episodes.append((case.now - 2, 16))
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_IRQ_STATUS)
    case.stream(words[34:80], los=los[34:80])
    case.write(m.ADDR_LOS_HOLDOFF, 0)
    case.stream(words[80:85], los=los[80:85])
    case.note("one LOS word, holdoff 0")
    case.stream(words[85:91], los=los[85:91])
    episodes.append((case.now - 1, 0))
    case.stream(words[91:140], los=los[91:140])
    case.write(m.ADDR_LOS_HOLDOFF, m.HOLDOFF_MAX)
    case.stream(words[140:145], los=los[140:145])
    case.note("LOS for two words, holdoff 64")
    case.stream(words[145:152], los=los[145:152])
    episodes.append((case.now - 1, m.HOLDOFF_MAX))
    case.stream(words[152:240], los=los[152:240])
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_ACTIVE_INFO)
    feed = iter(words[240:])
    case.stream_while_apb(feed)
    case.note("LOS in the last word before a stop")
    case.word(next(feed), los=1)
    case.idle(40)
    case.read(m.ADDR_STATUS)
    case.drain()
    case.stop(list(feed))
    out = case.finish(folder)
    check_los_episodes(case, out, episodes)
    return out, case


def level_runs(seed):
    """PAM4 line bits with runs of six words at each of the four levels,
    random bits between them."""
    rng = np.random.default_rng(seed)
    parts = []
    for level in range(4):
        value = GRAY[level]
        run = np.tile([value & 1, value >> 1], 3 * m.SYMBOLS).astype(np.uint8)
        parts += [rng.integers(0, 2, size=2 * m.SYMBOLS).astype(np.uint8), run]
    parts.append(rng.integers(0, 2, size=50 * m.SYMBOLS).astype(np.uint8))
    return np.concatenate(parts)


def pam4_stuck_case(folder):
    case = g.Case("pam4_stuck")
    table = learned_pam4_table(g.SHORT, "clean", 3400)
    bits = level_runs(3401)
    words, _ = pam4_codes(len(bits) // m.SYMBOLS, g.SHORT, "clean", 3402, bits=bits)
    zeros = g.railed_word(0)
    full = g.railed_word(127)
    feed = iter(words)
    bring_up_pam4(case, table)
    case.note("runs of six words at each PAM4 level")
    case.stream(g.take(feed, 32))

    for polarity in (0, 1):
        for rail in (zeros, full):
            case.note(f"ADC stuck at code {rail[0]}, polarity {polarity}")
            case.write(m.ADDR_IN_CTRL, polarity)
            case.stream(g.take(feed, 3))
            case.stream([rail] * 10)
            case.read(m.ADDR_STATUS)
            case.stream([rail] * 2)
            case.stream(g.take(feed, 6))
    case.note("detector off, railed words decoded in PAM4")
    case.write(m.ADDR_IN_CTRL, 0)
    case.write(m.ADDR_STUCK_WORDS, 0)
    case.stream(g.take(feed, 2))
    railed = range(case.now, case.now + 8)
    case.stream([full] * 4 + [zeros] * 4)
    case.read(m.ADDR_STATUS)
    case.stop(g.take(feed, 6))
    out = case.finish(folder)

    stuck = [word for word in case.model.words if word.stuck]
    case.check(len(stuck) == 4 * 5, f"{len(stuck)} stuck-flagged words, expected 20")
    live = [word for word in out if word.accept_cycle in railed and not word.squelch]
    case.check(len(live) == len(railed), f"{len(live)} of {len(railed)} railed words live "
               f"with the detector off")
    return out, case


def pam4_reset_case(folder):
    case = g.Case("pam4_reset_mid_word")
    table = learned_pam4_table(g.SHORT, "mid", 3500)
    words, _ = pam4_codes(800, g.SHORT, "mid", 3501)
    feed = iter(words)
    bring_up_pam4(case, table)
    case.stream(g.take(feed, 40))

    case.note("reset for one cycle in PAM4 traffic")
    case.tick(rst_n=0, valid=1, codes=next(feed))
    case.word(next(feed))
    case.note("word and APB read in the first cycle after reset ends, NRZ at L = 5 again")
    case.read_in(case.now + 1, m.ADDR_STATUS)
    case.stream(g.take(feed, 4))
    case.read(m.ADDR_ACTIVE_INFO)
    case.read(m.ADDR_L_NEXT)
    case.read(m.ADDR_ACTIVE_TABLE + 4 * 20)
    case.stream_while_apb(feed)
    case.check(field(case.peek(m.ADDR_ACTIVE_INFO), m.INFO_MODE) == m.MODE_NRZ,
               "reset left the PAM4 mode active")

    case.note("mode change and table reload in traffic")
    mode_change(case)
    case.load_table(table)
    case.pulse(commit=1)
    case.stream_while_apb(feed)
    case.stream(g.take(feed, m.COMMIT_BOUND + 4))
    case.read(m.ADDR_STATUS)
    case.stream_while_apb(feed)
    check_active(case, table, acquired=1)
    case.stream(g.take(feed, 60))

    case.note("reset for three cycles in the writes of a mode change to NRZ")
    case.write(m.ADDR_L_NEXT, l_next(m.MODE_NRZ, 3))
    case.pulse(l_change=1)
    case.stream_while_apb(feed)
    case.stream(g.take(feed, m.L_CHANGE_WRITES // 2))
    case.check(case.status_bit(m.STATUS_BUSY) == 1, "mode change not in progress at the reset")
    for _ in range(3):
        case.tick(rst_n=0, valid=1, codes=next(feed))
    case.word(next(feed))
    case.note("ENABLE write in the first cycle after reset")
    case.write_in(case.now + 1, m.ADDR_CTRL, 1)
    case.stream(g.take(feed, 10))
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_SHADOW_INFO)
    case.read(m.ADDR_SHADOW_TABLE + 4 * 20)
    case.stream_while_apb(feed)

    case.note("PAM4 again after the reset")
    mode_change(case)
    case.load_table(table)
    case.pulse(commit=1)
    case.stream_while_apb(feed)
    case.stream(g.take(feed, 40))
    check_active(case, table, acquired=1)
    case.stop(g.take(feed, 2))
    out = case.finish(folder)
    check_latency(case, out)
    return out, case


# =============================================================================
# Case list
# =============================================================================

BUILDERS = [lambda f, l=length, v=level, s=3000 + 10 * index: pam4_equalization_case(f, l, v, s)
            for index, (length, level) in enumerate(itertools.product(g.LENGTHS, g.LEVELS))]
BUILDERS += [lambda f: pam4_train_cold_case(f, g.SHORT, TRAIN_WORDS, 3100),
             lambda f: pam4_train_cold_case(f, g.LONG, TRAIN_WORDS + 64, 3101),
             pam4_track_races_case, pam4_los_case, pam4_stuck_case, pam4_reset_case]
