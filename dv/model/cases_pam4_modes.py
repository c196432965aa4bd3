# =============================================================================
# cases_pam4_modes.py : top-level cases of the mode change
# =============================================================================

import numpy as np

import channel
import eru_model as m
import gen_cases as g

NRZ, PAM4      = 0, 1
STATUS_L       = 4
STATUS_MODE    = 7
INFO_L         = 4
INFO_MODE      = 7
L_NEXT_MODE    = 8
PAM4_SYMBOLS   = m.SYMBOLS // 2
PAM4_TAP_FIRST = 2      # first PAM4 tap whose pattern stays inside its word
TRAIN_WORDS    = 64     # tap symbols per training
LOCK_WORDS     = 400
GRAY           = (0, 1, 3, 2)

# =============================================================================
# Reference values from the specification
# =============================================================================


def ones(value, low, high):
    return sum(value >> bit & 1 for bit in range(low, high + 1))


def pattern_width(mode, memory):
    return 2 * memory + 2 if mode == PAM4 else memory + 1


def pam4_entry(pattern, newest):
    """Both phases of a PAM4 reset entry whose newest symbol is at pattern
    bits newest+1 and newest."""
    level, before = GRAY[pattern >> newest & 3], GRAY[pattern >> (newest - 2) & 3]
    return [-192 + 64 * (level + before), -192 + 128 * level]


def reset_entry(mode, memory, pattern):
    """Entry of R(mode, L), both phases, written out from the table of
    Section 14.3."""
    width = pattern_width(mode, memory)
    if mode == PAM4:
        return pam4_entry(pattern, 2 if pattern < 2 ** width and memory == 1 else 4)
    longest = -192 + 128 * ones(pattern, 2, 4)
    if pattern >= 2 ** width:
        return [longest] * 2
    entry = {5: longest, 4: -192 + 128 * ones(pattern, 1, 3),
             3: -192 + 128 * ones(pattern, 0, 2), 2: -128 + 128 * ones(pattern, 0, 1)}[memory]
    return [entry] * 2


def reset_table(mode, memory):
    return np.array([reset_entry(mode, memory, pattern) for pattern in range(m.PATTERNS)],
                    dtype=np.int64)


def resized_table(active, width, width_next):
    """Same-mode L change from pattern width P to P'."""
    active = np.asarray(active, dtype=np.int64)
    table = active.copy()
    shift = abs(width - width_next)
    for pattern in range(2 ** width_next):
        if width_next < width:
            members = active[pattern << shift:(pattern + 1) << shift]
            table[pattern] = (members.sum(axis=0) + (1 << shift >> 1)) >> shift
        else:
            table[pattern] = active[pattern >> shift]
    return table


def l_next(mode, memory):
    return mode << L_NEXT_MODE | memory


def field(value, lsb, width=1):
    return None if value is None else value >> lsb & ((1 << width) - 1)


# =============================================================================
# Lines and traffic
# =============================================================================


def pam4_line(count, seed, source="prbs31", length_km=channel.FIBER_LENGTHS_KM[0], level="mid",
              margin=8):
    """A Line of the channel model's PAM4 transmitter."""
    config = channel.case_config(length_km, level, mode="pam4")
    config.source = source
    line = g.Line.__new__(g.Line)
    line.bits, codes = channel.simulate((count + margin) * m.SYMBOLS, config, seed)
    line.codes = np.asarray(codes, dtype=np.uint8)
    line.position = 0
    return line


class Traffic:
    """Line words with random idle cycles and, at the given rate, gaps of
    HOLD_MAX + 1 cycles that send the word before them out at the hold
    limit."""

    def __init__(self, seed, idle=0.0, hold=0.0):
        self.rng = np.random.default_rng(seed)
        self.idle = idle
        self.hold = hold
        self.wait = 0

    def step(self, case):
        if self.wait:
            self.wait -= 1
            case.tick()
            return
        draw = self.rng.random()
        if draw < self.hold:
            self.wait = m.HOLD_MAX
            case.tick()
        elif draw < self.hold + self.idle:
            case.tick()
        else:
            case.line_word()

    def until_cycle(self, case, cycle):
        while case.now < cycle:
            self.step(case)

    def cycles(self, case, count):
        self.until_cycle(case, case.now + count)

    def while_apb(self, case):
        while case.queue or case.scheduled or case.model.apb_busy:
            self.step(case)

    def until(self, case, predicate, limit, what):
        """Steps until predicate(case) holds for a read in the next cycle."""
        end = case.now + limit
        while not predicate(case):
            if case.now >= end:
                raise RuntimeError(f"{case.name}: no {what} within {limit} cycles")
            self.step(case)
        return case.now


# =============================================================================
# Case helpers
# =============================================================================


def probe(case, cycle, address):
    """Read whose access phase is the given cycle. The transfer holds the
    model's data once that cycle has run."""
    case.read_in(cycle, address)
    return case.intended[-1][0]


def status(case):
    return case.peek(m.ADDR_STATUS)


def active_mode(case):
    return field(case.peek(m.ADDR_ACTIVE_INFO), INFO_MODE)


def active_memory(case):
    return field(case.peek(m.ADDR_ACTIVE_INFO), INFO_L, 3)


def epoch(case):
    return field(status(case), 0, m.EPOCH_W)


def idle_sequencer(case):
    value = status(case)
    return all(field(value, bit) == 0 for bit in (m.STATUS_BUSY, m.STATUS_PEND_COMMIT,
                                                   m.STATUS_PEND_L_CHANGE, m.STATUS_PEND_LOAD,
                                                   m.STATUS_PEND_TRACK))


def bring_up_pam4(case, memory, table=None):
    """Mode change into PAM4 with no words flowing, then a host commit of
    the given table, or of the reset table."""
    case.reset()
    case.write(m.ADDR_L_NEXT, l_next(PAM4, memory))
    case.ctrl(enable=0, l_change=1)
    case.drain()
    case.idle(m.L_CHANGE_BOUND + 2)
    if table is not None:
        case.load_table(table)
    case.ctrl(enable=1, commit=1)
    case.drain()
    case.idle(m.COMMIT_BOUND + 2)
    case.check(active_mode(case) == PAM4 and active_memory(case) == memory
               and field(status(case), m.STATUS_ACQUIRED) == 1, "PAM4 bring-up failed")


def request_change(case, traffic, mode, memory, **fields):
    """L_NEXT, then an L change written to an idle sequencer, so that it is
    served in the cycle after its access. Tracking is paused first, because
    its count restarts when TRACK_ENABLE is 0 and no tracker commit can then
    come before the serve. Returns the access cycle."""
    case.write(m.ADDR_L_NEXT, l_next(mode, memory))
    if case.tracking:
        case.pulse(track_enable=0)
    traffic.while_apb(case)
    traffic.cycles(case, 4)
    traffic.until(case, idle_sequencer, m.DIVIDE_CYCLES + 4 * m.INSTALL_BOUND, "idle sequencer")
    w = case.now + 2
    case.pulse_in(w, l_change=1, **fields)
    traffic.while_apb(case)
    return w


def mode_swap(case, traffic, serve, mode, memory, line=None, first=True, reads=True):
    """Register values around a mode change served in cycle s, with the line
    switched to the new modulation after the swap. Checks busy and no
    pending commit from s+1, the old mode up to the swap, the new mode and L
    with ACQUIRED clear after it, the unlock at the bound, and the reset
    table of the new mode. The values are checked in the model and read
    over APB where the bus is free. Returns the values, and the output
    cycle and epoch of the first word decoded in the new mode."""
    swap = serve + m.L_CHANGE_WRITES
    looks = [("before", swap, m.ADDR_STATUS, True), ("after", swap + 2, m.ADDR_STATUS, True),
             ("last", serve + m.L_CHANGE_BOUND - 1, m.ADDR_STATUS, True),
             ("done", serve + m.L_CHANGE_BOUND, m.ADDR_STATUS, False),
             ("later", serve + m.L_CHANGE_BOUND + 1, m.ADDR_STATUS, True),
             ("irq", serve + m.L_CHANGE_BOUND + 4, m.ADDR_IRQ_STATUS, True)]
    if first:
        looks.insert(0, ("serve", serve + 1, m.ADDR_STATUS, True))
    for name, cycle, address, bus in looks:
        if reads and bus:
            probe(case, cycle, address)
    data = {}
    for name, cycle, address, _ in looks:
        traffic.until_cycle(case, cycle)
        data[name] = case.peek(address)
        if cycle == swap + 2 and line is not None:
            case.line = line
    table = case.active_table()
    traffic.while_apb(case)

    if first:
        case.check(field(data["serve"], m.STATUS_BUSY) == 1
                   and field(data["serve"], m.STATUS_PEND_L_CHANGE) == 0
                   and field(data["serve"], m.STATUS_PEND_COMMIT) == 0,
                   f"mode change not served in cycle {serve}, or a host commit still pending")
    case.check(field(data["before"], STATUS_MODE) != mode, "mode changed before the swap")
    case.check(field(data["after"], STATUS_MODE) == mode
               and field(data["after"], STATUS_L, 3) == memory
               and field(data["after"], m.STATUS_ACQUIRED) == 0,
               "mode, L or ACQUIRED wrong after the swap")
    case.check(field(data["last"], m.STATUS_BUSY) == 1 and field(data["done"], m.STATUS_BUSY) == 0,
               "mode change not unlocked at its bound")
    case.check(field(data["irq"], m.IRQ_L_CHANGE_DONE) == 1, "no L_CHANGE_DONE")
    wrong = np.flatnonzero((table != reset_table(mode, memory)).any(axis=1))
    case.check(len(wrong) == 0, f"table after the mode change is not the reset table of mode "
               f"{mode} at L {memory}, patterns {wrong[:8].tolist()}")
    return data, (swap + 2 + m.RELEASE_TO_OUT, field(data["after"], 0, m.EPOCH_W))


def read_both_tables(case, traffic):
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_ACTIVE_INFO)
    case.read(m.ADDR_SHADOW_INFO)
    case.read_tables()
    traffic.while_apb(case)


def first_output_of_mode(case, mode, after):
    cycles = [word.output_cycle for word in case.model.words
              if word.bank is not None and word.bank.mode == mode and not word.dropped
              and word.output_cycle is not None and word.output_cycle > after]
    return min(cycles) if cycles else None


def check_new_mode_lock(case, mode, serve):
    """The trainer locks on words of the new mode only, so its seed word and
    whole check group are words of that mode."""
    first = first_output_of_mode(case, mode, serve)
    check_words = field(case.peek(m.ADDR_TRAIN_LOCK), 0, 8)
    case.check(case.lock_cycle is not None and first is not None
               and case.lock_cycle >= first + check_words,
               f"trainer locked on the word output in cycle {case.lock_cycle}, and the first "
               f"word of the new mode left in cycle {first}")


def lock_in_new_mode(case, traffic, mode, serve):
    traffic.until(case, lambda c: c.status_bit(m.STATUS_TRAIN_LOCKED) == 1, LOCK_WORDS,
                  "trainer lock")
    check_new_mode_lock(case, mode, serve)
    case.read_training()
    traffic.while_apb(case)


def check_stream(case, words):
    """Every accepted word output once and in order, and epochs that step by
    one at most between neighbours."""
    writes = sorted((transfer.complete_cycle, transfer.data) for transfer in case.model.transfers
                    if transfer.write and transfer.address == m.ADDR_CTRL and not transfer.error
                    and transfer.complete_cycle is not None)
    enable = 0
    accepted = []
    for index, cycle in enumerate(case.cycles):
        if not cycle.rst_n:
            enable = 0
        elif cycle.valid and enable:
            accepted.append(index)
        while writes and writes[0][0] == index:
            enable = writes.pop(0)[1] & 1
    out = [word.accept_cycle for word in words]
    case.check(out == accepted, f"{len(accepted)} words accepted and {len(out)} output")
    steps = [(after.epoch - before.epoch) % m.EPOCHS for before, after in zip(words, words[1:])]
    case.check(all(step in (0, 1) for step in steps), "epoch skipped between two words")


def check_squelch(case, words, dark):
    """Words from a mode change to the next epoch change squelched, and
    every other word but the first and last unsquelched unless its successor
    came after the hold limit. With no mode changes given, every word is
    squelched."""
    if dark is None:
        case.check(all(word.squelch for word in words), "live word with no table acquired")
        return
    unlit = set()
    for start, new_epoch in dark:
        index = next((i for i, word in enumerate(words) if word.cycle >= start), len(words))
        case.check(index < len(words) and words[index].epoch == new_epoch,
                   f"first word from cycle {start} not in epoch {new_epoch}")
        while index < len(words) and words[index].epoch == new_epoch:
            unlit.add(index)
            index += 1
    lit = [index for index in range(1, len(words) - 1) if index in unlit and not words[index].squelch]
    dim = [index for index in range(1, len(words) - 1) if index not in unlit and words[index].squelch
           and words[index + 1].accept_cycle - words[index].accept_cycle <= m.HOLD_MAX + 1]
    case.check(not lit and not dim, f"{len(lit)} live words after a mode change, "
               f"{len(dim)} squelched words elsewhere")


# =============================================================================
# Training
# =============================================================================


def sample_value(code):
    return int(np.clip(int(code) - 64, -63, 63))


def line_delay(case, line, words):
    """Offset from a decision bit to the line bit it decides. It depends on
    where the table in use keys its levels, so it is taken from the raw
    decisions of the words the trainer summed."""
    errors = {}
    for delay in range(-8, 9):
        errors[delay] = sum(
            int(np.count_nonzero(m.word_bits(word.raw) != line.bits[
                case.origin[word.accept_cycle] // m.PHASES + delay:][:m.SYMBOLS]))
            for word in words)
    return min(errors, key=errors.get)


def expected_load(case, words, result):
    """Table a load writes, summed from the line's own bits and samples
    over the words output after the lock. Returns the table and the number
    of L_MAX patterns unseen."""
    line, mode, memory = result["line"], result["mode"], result["memory"]
    order = {word.cycle: index for index, word in enumerate(words)}
    used = [word for word in words if word.cycle > result["lock"]][:result["count"]]
    delay = line_delay(case, line, used)
    sums = np.zeros((m.PATTERNS, m.PHASES), dtype=np.int64)
    counts = np.zeros(m.PATTERNS, dtype=np.int64)
    for word in used:
        first = case.origin[word.accept_cycle]
        if mode == PAM4:
            tap = order[word.cycle] % PAM4_SYMBOLS
            newest, samples = 2 * tap + 1, (4 * tap, 4 * tap + 2)
        else:
            tap = order[word.cycle] % m.SYMBOLS
            newest, samples = tap, (2 * tap, 2 * tap + 1)
        bit = first // m.PHASES + newest + delay
        pattern = 0
        for age in range(m.L_MAX + 1):
            pattern = pattern << 1 | int(line.bits[bit - age])
        sums[pattern] += [sample_value(line.codes[first + sample]) for sample in samples]
        counts[pattern] += 1

    width = pattern_width(mode, memory)
    shift = m.L_MAX + 1 - width
    table = np.asarray(result["active"], dtype=np.int64).copy()
    for pattern in range(2 ** width):
        members = slice(pattern << shift, (pattern + 1) << shift)
        total = counts[members].sum()
        if total:
            entry = (8 * sums[members].sum(axis=0) + total) // (2 * total)
            table[pattern] = np.clip(entry, m.REP_MIN, m.REP_MAX)
    return table, int(np.count_nonzero(counts == 0))


def train(case, traffic, what):
    """Lock, accumulation and load of a training run already started.
    Returns what check_training needs."""
    traffic.until(case, lambda c: c.train_state() == m.TRAIN_LOAD, 3 * LOCK_WORDS,
                  f"{what} load request")
    lock, count = case.lock_cycle, case.train_status().count
    traffic.until(case, lambda c: c.status_bit(m.STATUS_BUSY) == 1
                  and c.status_bit(m.STATUS_PEND_LOAD) == 0,
                  m.DIVIDE_CYCLES + 2 * m.INSTALL_BOUND, f"{what} load serve")
    info = case.peek(m.ADDR_ACTIVE_INFO)
    active = case.active_table()
    traffic.until(case, lambda c: c.status_bit(m.STATUS_BUSY) == 0, m.INSTALL_BOUND + 8, f"{what} unlock")
    case.check(field(status(case), m.STATUS_ACQUIRED) == 1 and case.train_status().done == 1,
               f"{what} load did not set ACQUIRED and DONE")
    return dict(line=case.line, lock=lock, count=count, mode=field(info, INFO_MODE),
                memory=field(info, INFO_L, 3), active=active, loaded=case.active_table())


def check_training(case, words, result):
    expected, unseen = expected_load(case, words, result)
    wrong = np.flatnonzero((expected != result["loaded"]).any(axis=1))
    case.check(len(wrong) == 0, f"load differs from the line's own sums at patterns {wrong[:8].tolist()}")
    case.summary.append(f"{('NRZ', 'PAM4')[result['mode']]} load at L {result['memory']}, "
                        f"{unseen} patterns unseen")


def retrain_and_load(case, traffic, mode, memory, serve, what):
    case.pulse(retrain=1)
    traffic.while_apb(case)
    result = train(case, traffic, what)
    check_new_mode_lock(case, mode, serve)
    case.check(result["mode"] == mode and result["memory"] == memory,
               f"{what} load at mode {result['mode']}, L {result['memory']}")
    return result


def finish(case, folder, dark, results=()):
    case.finish_line(4)
    words = case.finish(folder)
    check_stream(case, words)
    check_squelch(case, words, dark)
    for result in results:
        check_training(case, words, result)
    return words, case


# =============================================================================
# Live changes
# =============================================================================


def mode_live_case(folder):
    """NRZ to PAM4 and back in traffic with tracking on and gaps, trained
    after each mode change, with L_p 2, 1, 2 in between."""
    case = g.Case("mode_live_nrz_pam4")
    nrz = g.Line(4000, g.SHORT, "mid", 3100, pmd_period=g.TRACK_PERIOD)
    pam4 = pam4_line(3000, 3101)
    case.line = nrz
    case.watch = True
    traffic = Traffic(3102, idle=0.1, hold=0.01)
    training = Traffic(3103, idle=0.1)
    g.bring_up(case, nrz.table(256))
    case.write(m.ADDR_TRAIN_COUNT, TRAIN_WORDS)
    case.write(m.ADDR_TRACK_CTRL, g.track_ctrl(5, 32))
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.note("tracking on, gaps in i_adc_valid")
    case.tracking = 1
    case.pulse()
    traffic.while_apb(case)
    traffic.cycles(case, 150)
    dark = set()
    results = []

    for mode, memory, line in ((PAM4, 2, pam4), (NRZ, 5, nrz)):
        case.note(f"mode change to {('NRZ', 'PAM4')[mode]} at L {memory}")
        serve = request_change(case, traffic, mode, memory) + 1
        _, start = mode_swap(case, traffic, serve, mode, memory, line)
        dark.add(start)
        read_both_tables(case, traffic)

        case.note("RETRAIN in the new mode")
        results.append(retrain_and_load(case, training, mode, memory, serve, "new mode"))
        read_both_tables(case, traffic)
        traffic.cycles(case, 200)

        for memory_next in ((1, 2) if mode == PAM4 else ()):
            case.note(f"L_p change to {memory_next}")
            serve = request_change(case, traffic, PAM4, memory_next) + 1
            start = case.active_table()
            traffic.until_cycle(case, serve + m.L_CHANGE_BOUND)
            expected = resized_table(start, pattern_width(PAM4, memory), pattern_width(PAM4, memory_next))
            case.check(field(status(case), m.STATUS_BUSY) == 0 and active_mode(case) == PAM4
                       and active_memory(case) == memory_next and (case.active_table() == expected).all(),
                       f"L_p change to {memory_next} differs from the collapse and expand rule")
            memory = memory_next
            read_both_tables(case, traffic)
            traffic.cycles(case, 200)

    case.tracking = 0
    case.pulse()
    traffic.while_apb(case)
    return finish(case, folder, dark, results)


def pam4_l_steps_case(folder):
    """L_p 2, 1, 1, 2 in PAM4 traffic with tracking on and gaps, refused
    L_NEXT pairs, and L_NEXT rewritten while the L change waits."""
    case = g.Case("pam4_l_steps")
    case.line = pam4_line(2000, 3200, length_km=g.LONG)
    traffic = Traffic(3201, idle=0.1, hold=0.01)
    bring_up_pam4(case, 2)
    case.write(m.ADDR_TRACK_CTRL, g.track_ctrl(5, 24))
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.tracking = 1
    case.pulse()
    traffic.while_apb(case)
    traffic.cycles(case, 150)

    case.note("refused L_NEXT pairs leave it unchanged")
    for mode, memory in ((PAM4, 3), (PAM4, 0), (2, 1), (3, 2), (NRZ, 1), (NRZ, 6)):
        case.write(m.ADDR_L_NEXT, l_next(mode, memory), error=True)
    case.read(m.ADDR_L_NEXT)
    traffic.while_apb(case)
    case.check(case.peek(m.ADDR_L_NEXT) == l_next(PAM4, 2), "refused L_NEXT write took effect")

    memory = 2
    for memory_next in (1, 1):
        case.note(f"L_p change from {memory} to {memory_next}")
        serve = request_change(case, traffic, PAM4, memory_next) + 1
        start, old_epoch = case.active_table(), epoch(case)
        traffic.until_cycle(case, serve + m.L_CHANGE_BOUND)
        expected = resized_table(start, pattern_width(PAM4, memory), pattern_width(PAM4, memory_next))
        case.check(field(status(case), m.STATUS_BUSY) == 0 and active_memory(case) == memory_next
                   and epoch(case) == (old_epoch + 1) % m.EPOCHS
                   and field(status(case), m.STATUS_ACQUIRED) == 1
                   and (case.active_table() == expected).all(),
                   f"L_p change to {memory_next} differs from the rule")
        memory = memory_next
        read_both_tables(case, traffic)
        traffic.cycles(case, 150)

    case.note("L change waiting behind a host commit, L_NEXT rewritten before its serve")
    case.write(m.ADDR_L_NEXT, l_next(PAM4, 1))
    traffic.while_apb(case)
    traffic.until(case, idle_sequencer, 4 * m.COMMIT_BOUND, "idle sequencer")
    w = case.now + 2
    case.pulse_in(w, commit=1)
    case.pulse_in(w + 2, l_change=1)
    case.write_in(w + 4, m.ADDR_L_NEXT, l_next(PAM4, 2))
    waiting = probe(case, w + 6, m.ADDR_STATUS)
    traffic.while_apb(case)
    traffic.until(case, lambda c: c.status_bit(m.STATUS_BUSY) == 1
                  and c.status_bit(m.STATUS_PEND_L_CHANGE) == 0, 2 * m.COMMIT_BOUND, "L change serve")
    start = case.active_table()
    traffic.until(case, lambda c: c.status_bit(m.STATUS_BUSY) == 0, m.L_CHANGE_BOUND + 2, "unlock")
    case.check(field(waiting.read_data, m.STATUS_PEND_L_CHANGE) == 1, "L change not pending")
    expected = resized_table(start, pattern_width(PAM4, 1), pattern_width(PAM4, 2))
    case.check(active_memory(case) == 2 and (case.active_table() == expected).all(),
               "L change did not take L_NEXT of its serve cycle")
    read_both_tables(case, traffic)
    traffic.cycles(case, 150)
    case.tracking = 0
    case.pulse()
    traffic.while_apb(case)
    return finish(case, folder, set())


# =============================================================================
# Retrain after a mode change into a short L
# =============================================================================


def mode_retrain_nrz_case(folder):
    case = g.Case("mode_retrain_nrz_l2")
    case.line = pam4_line(200, 3300)
    nrz = g.Line(1800, g.SHORT, "mid", 3301)
    case.watch = True
    traffic = Traffic(3302)
    bring_up_pam4(case, 2)
    case.write(m.ADDR_TRAIN_COUNT, TRAIN_WORDS)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    traffic.while_apb(case)
    traffic.cycles(case, 40)

    case.note("mode change into NRZ at L 2, then RETRAIN")
    serve = request_change(case, traffic, NRZ, 2) + 1
    _, dark = mode_swap(case, traffic, serve, NRZ, 2, nrz)
    read_both_tables(case, traffic)
    result = retrain_and_load(case, traffic, NRZ, 2, serve, "NRZ L 2")
    read_both_tables(case, traffic)
    traffic.cycles(case, 40)
    return finish(case, folder, {dark}, [result])


def mode_retrain_pam4_case(folder):
    case = g.Case("mode_retrain_pam4_l1")
    case.line = g.Line(400, g.SHORT, "mid", 3400)
    pam4 = pam4_line(1800, 3401)
    case.watch = True
    traffic = Traffic(3402)
    g.bring_up(case, case.line.table(256))
    case.write(m.ADDR_TRAIN_COUNT, TRAIN_WORDS)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    traffic.while_apb(case)
    traffic.cycles(case, 40)

    case.note("mode change into PAM4 at L_p 1, then RETRAIN")
    serve = request_change(case, traffic, PAM4, 1) + 1
    _, dark = mode_swap(case, traffic, serve, PAM4, 1, pam4)
    read_both_tables(case, traffic)
    result = retrain_and_load(case, traffic, PAM4, 1, serve, "PAM4 L_p 1")
    read_both_tables(case, traffic)
    traffic.cycles(case, 40)
    return finish(case, folder, {dark}, [result])


# =============================================================================
# Retrain meeting a mode change
# =============================================================================


def nrz_start(name, seed, lines=1200, source="prbs31"):
    case = g.Case(name)
    case.line = g.Line(lines, g.SHORT, "mid", seed, source=source)
    case.watch = True
    if source == "prbs31":
        g.bring_up(case, case.line.table(256))
    else:
        case.reset()
        case.ctrl(enable=1)
    case.write(m.ADDR_TRAIN_COUNT, TRAIN_WORDS)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    return case


def behind_commit(case, traffic, mode, memory, retrain_offset=None):
    """Host commit, then an L change that waits behind it and is served in
    the commit's unlock cycle s. With retrain_offset, a RETRAIN reaches the
    trainer in cycle s + offset. Returns s."""
    case.write(m.ADDR_L_NEXT, l_next(mode, memory))
    case.write(m.ADDR_IRQ_STATUS, m.IRQ_MASK)
    traffic.while_apb(case)
    traffic.until(case, idle_sequencer, 4 * m.COMMIT_BOUND, "idle sequencer")
    w = case.now + 2
    serve = w + 1 + m.COMMIT_BOUND
    case.pulse_in(w, commit=1)
    case.pulse_in(w + 4, l_change=1)
    waiting = probe(case, w + 6, m.ADDR_STATUS)
    if retrain_offset is not None:
        case.pulse_in(serve + retrain_offset - 1, retrain=1)
    traffic.until_cycle(case, w + 7)
    case.check(field(waiting.read_data, m.STATUS_BUSY) == 1
               and field(waiting.read_data, m.STATUS_PEND_L_CHANGE) == 1,
               "L change not waiting behind the commit")
    return serve


def mode_at_retrain_start_case(folder):
    """RETRAIN reaching the trainer in the serve cycle of a mode change that
    waited behind a host commit: the run starts in NRZ and is restarted in
    PAM4 in s+1, and the load is a PAM4 one."""
    case = nrz_start("mode_at_retrain_start", 3500)
    pam4 = pam4_line(1800, 3501)
    traffic = Traffic(3502)
    traffic.while_apb(case)
    traffic.cycles(case, m.COMMIT_BOUND + 10)

    case.note("mode change to PAM4 served in the cycle a RETRAIN reaches the trainer")
    serve = behind_commit(case, traffic, PAM4, 2, retrain_offset=0)
    started = probe(case, serve + 1, m.ADDR_TRAIN_STATUS)
    _, dark = mode_swap(case, traffic, serve, PAM4, 2, pam4, first=False)
    case.check(field(started.read_data, 0, 2) == m.TRAIN_LOCK, "trainer not started in cycle s")
    result = train(case, traffic, "PAM4")
    check_new_mode_lock(case, PAM4, serve)
    case.check(result["mode"] == PAM4, "load in NRZ")
    read_both_tables(case, traffic)
    traffic.cycles(case, m.COMMIT_BOUND + 10)
    return finish(case, folder, {dark}, [result])


def mode_retrain_with_change_case(folder):
    """RETRAIN and L_CHANGE in one CTRL write."""
    case = nrz_start("mode_retrain_with_change", 3600)
    pam4 = pam4_line(1800, 3601)
    traffic = Traffic(3602)
    traffic.while_apb(case)
    traffic.cycles(case, m.COMMIT_BOUND + 10)

    case.note("RETRAIN and L_CHANGE to PAM4 in one write")
    serve = request_change(case, traffic, PAM4, 2, retrain=1) + 1
    started = probe(case, serve + 3, m.ADDR_TRAIN_STATUS)
    _, dark = mode_swap(case, traffic, serve, PAM4, 2, pam4)
    case.check(field(started.read_data, 0, 2) == m.TRAIN_LOCK, "trainer not in lock after the write")
    result = train(case, traffic, "PAM4")
    check_new_mode_lock(case, PAM4, serve)
    case.check(result["mode"] == PAM4, "load in NRZ")
    read_both_tables(case, traffic)
    traffic.cycles(case, m.COMMIT_BOUND + 10)
    return finish(case, folder, {dark}, [result])


def mode_retrain_during_case(folder):
    """PAM4 to NRZ with a RETRAIN reaching an idle trainer in s+1, and a
    second one in the middle of the table writes."""
    case = g.Case("mode_retrain_during")
    case.line = pam4_line(200, 3700)
    nrz = g.Line(800, g.SHORT, "mid", 3701)
    case.watch = True
    traffic = Traffic(3702)
    bring_up_pam4(case, 2)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    traffic.while_apb(case)
    traffic.cycles(case, m.COMMIT_BOUND + 10)

    case.note("mode change to NRZ, RETRAIN reaching the trainer in s+1 and s+40")
    serve = behind_commit(case, traffic, NRZ, 5, retrain_offset=1)
    first = probe(case, serve + 3, m.ADDR_TRAIN_STATUS)
    case.pulse_in(serve + 39, retrain=1)
    _, dark = mode_swap(case, traffic, serve, NRZ, 5, nrz, first=False)
    case.check(field(first.read_data, 0, 2) == m.TRAIN_LOCK, "RETRAIN in s+1 did not start the trainer")
    lock_in_new_mode(case, traffic, NRZ, serve)
    traffic.cycles(case, 20)
    return finish(case, folder, {dark})


# =============================================================================
# Mode change meeting a training run
# =============================================================================


def mode_in_lock_case(folder):
    """Mode change while the trainer searches for lock on random bits: the
    restart in s+1 clears the lock-word count, so TRAIN_TIMEOUT runs from
    there. A host commit after the failure acquires the PAM4 reset table,
    so the last words are decided live."""
    timeout = 48
    case = nrz_start("mode_in_lock", 3800, lines=300, source="random")
    random_pam4 = pam4_line(300, 3801, source="random")
    traffic = Traffic(3802)
    case.write(m.ADDR_TRAIN_TIMEOUT, timeout)
    case.pulse(retrain=1)
    traffic.while_apb(case)
    traffic.cycles(case, m.LATENCY + 20)

    case.note(f"mode change to PAM4 in the lock state, timeout {timeout} words")
    serve = request_change(case, traffic, PAM4, 2) + 1
    fail = serve + 1 + timeout + 3
    before = probe(case, fail - 2, m.ADDR_TRAIN_STATUS)
    after = probe(case, fail, m.ADDR_TRAIN_STATUS)
    _, dark = mode_swap(case, traffic, serve, PAM4, 2, random_pam4)
    case.check(field(before.read_data, m.TRAIN_STATUS_FAILED) == 0
               and field(after.read_data, m.TRAIN_STATUS_FAILED) == 1
               and field(after.read_data, 0, 2) == m.TRAIN_IDLE,
               f"FAILED not first read in cycle {fail}")
    case.read(m.ADDR_IRQ_STATUS)
    traffic.while_apb(case)
    traffic.cycles(case, 20)

    case.note("host commit of the PAM4 reset table after the failed run")
    case.pulse(commit=1)
    traffic.while_apb(case)
    traffic.cycles(case, m.COMMIT_BOUND + 2)
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_ACTIVE_INFO)
    traffic.while_apb(case)
    case.check(field(status(case), m.STATUS_ACQUIRED) == 1 and active_mode(case) == PAM4
               and epoch(case) == (dark[1] + 1) % m.EPOCHS, "host commit after the failure not served")
    traffic.cycles(case, m.LATENCY + 40)
    return finish(case, folder, {(0, 0), dark})


def mode_in_accumulate_case(folder):
    case = nrz_start("mode_in_accumulate", 3900)
    pam4 = pam4_line(800, 3901)
    traffic = Traffic(3902)
    case.write(m.ADDR_TRAIN_COUNT, 4096)
    case.pulse(retrain=1)
    traffic.while_apb(case)
    traffic.until(case, lambda c: g.tap_count(c) >= 20, LOCK_WORDS, "accumulation")

    case.note("mode change to PAM4 during accumulation")
    case.write(m.ADDR_L_NEXT, l_next(PAM4, 2))
    traffic.while_apb(case)
    w = case.now + 4
    counting = probe(case, w - 2, m.ADDR_TRAIN_STATUS)
    case.pulse_in(w, l_change=1)
    serve = w + 1
    still = probe(case, serve + 1, m.ADDR_TRAIN_STATUS)
    restarted = probe(case, serve + 3, m.ADDR_TRAIN_STATUS)
    unlocked = probe(case, serve + 5, m.ADDR_STATUS)
    _, dark = mode_swap(case, traffic, serve, PAM4, 2, pam4, first=False)
    case.check(field(counting.read_data, 0, 2) == m.TRAIN_ACCUMULATE
               and field(still.read_data, 0, 2) == m.TRAIN_ACCUMULATE,
               "trainer not accumulating up to cycle s+1")
    case.check(field(restarted.read_data, 0, 2) == m.TRAIN_LOCK
               and field(restarted.read_data, m.TRAIN_STATUS_COUNT, 19) == 0
               and field(unlocked.read_data, m.STATUS_TRAIN_LOCKED) == 0,
               "trainer not restarted in cycle s+1")
    lock_in_new_mode(case, traffic, PAM4, serve)
    traffic.cycles(case, 20)
    return finish(case, folder, {dark})


def mode_load_pending_case(folder):
    """Install request waiting behind a host commit when a mode change is
    served: the buffer is dropped and no install follows."""
    case = nrz_start("mode_load_pending", 4000)
    pam4 = pam4_line(800, 4001)
    traffic = Traffic(4002)
    case.write(m.ADDR_L_NEXT, l_next(PAM4, 2))
    case.pulse(retrain=1)
    traffic.while_apb(case)
    traffic.until(case, lambda c: g.tap_count(c) >= TRAIN_WORDS - 24, LOCK_WORDS, "accumulation")
    case.write(m.ADDR_IRQ_STATUS, m.IRQ_MASK)
    traffic.while_apb(case)
    request = case.find(lambda c: c.train_state() == m.TRAIN_LOAD, 64, "load state") + m.DIVIDE_CYCLES

    case.note("host commit ten cycles before the install request, then a mode change")
    case.pulse_in(request - 10, commit=1)
    serve = request - 9 + m.COMMIT_BOUND
    waiting = probe(case, request + 2, m.ADDR_STATUS)
    case.pulse_in(request + 4, l_change=1)
    both = probe(case, request + 6, m.ADDR_STATUS)
    served = probe(case, serve + 1, m.ADDR_STATUS)
    withdrawn = probe(case, serve + 3, m.ADDR_STATUS)
    restarted = probe(case, serve + 5, m.ADDR_TRAIN_STATUS)
    data, dark = mode_swap(case, traffic, serve, PAM4, 2, pam4, first=False)
    case.check(field(waiting.read_data, m.STATUS_PEND_LOAD) == 1
               and field(both.read_data, m.STATUS_PEND_L_CHANGE) == 1
               and field(both.read_data, m.STATUS_PEND_LOAD) == 1, "load and L change not both waiting")
    case.check(field(served.read_data, m.STATUS_BUSY) == 1
               and field(served.read_data, m.STATUS_PEND_L_CHANGE) == 0, "L change not served first")
    case.check(field(withdrawn.read_data, m.STATUS_PEND_LOAD) == 0
               and field(restarted.read_data, 0, 2) == m.TRAIN_LOCK
               and field(restarted.read_data, m.TRAIN_STATUS_COUNT, 19) == 0,
               "load request not withdrawn in cycle s+1")
    case.check(field(data["done"], m.STATUS_PEND_LOAD) == 0
               and field(data["irq"], m.IRQ_TRAIN_DONE) == 0
               and field(data["irq"], m.IRQ_COMMIT_DONE) == 1, "a load followed the mode change")
    lock_in_new_mode(case, traffic, PAM4, serve)
    traffic.cycles(case, 20)
    return finish(case, folder, {dark})


# =============================================================================
# Mode change meeting host commits and staging
# =============================================================================


def mode_commit_with_change_case(folder):
    """COMMIT in the write of a mode change is cancelled, and a COMMIT that
    reaches the sequencer after the serve waits and sets ACQUIRED."""
    case = nrz_start("mode_commit_with_change", 4100, lines=600)
    pam4 = pam4_line(800, 4101)
    nrz = case.line
    traffic = Traffic(4102)
    traffic.while_apb(case)
    traffic.cycles(case, m.COMMIT_BOUND + 10)

    case.note("COMMIT and L_CHANGE to PAM4 in one write")
    case.write(m.ADDR_IRQ_STATUS, m.IRQ_MASK)
    serve = request_change(case, traffic, PAM4, 2, commit=1) + 1
    data, first_dark = mode_swap(case, traffic, serve, PAM4, 2, pam4)
    case.check(field(data["done"], m.STATUS_PEND_COMMIT) == 0
               and field(data["irq"], m.IRQ_COMMIT_DONE) == 0, "cancelled commit was served")
    traffic.cycles(case, 40)
    case.check(field(status(case), m.STATUS_ACQUIRED) == 0, "ACQUIRED set without a commit")

    case.note("COMMIT reaching the sequencer in s+2 of a mode change to NRZ")
    case.write(m.ADDR_IRQ_STATUS, m.IRQ_MASK)
    w = request_change(case, traffic, NRZ, 5)
    serve = w + 1
    case.pulse_in(w + 2, commit=1)
    waiting = probe(case, w + 4, m.ADDR_STATUS)
    committed = probe(case, serve + m.L_CHANGE_BOUND + 6, m.ADDR_STATUS)
    data, second_dark = mode_swap(case, traffic, serve, NRZ, 5, nrz, first=False)
    case.check(field(waiting.read_data, m.STATUS_PEND_COMMIT) == 1
               and field(data["done"], m.STATUS_PEND_COMMIT) == 1,
               "COMMIT after the serve not pending until the unlock")
    case.check(field(committed.read_data, m.STATUS_BUSY) == 1
               and field(committed.read_data, m.STATUS_PEND_COMMIT) == 0
               and field(committed.read_data, m.STATUS_ACQUIRED) == 1,
               "pending COMMIT not served at the unlock")
    traffic.cycles(case, m.COMMIT_BOUND + 30)
    case.read(m.ADDR_IRQ_STATUS)
    traffic.while_apb(case)
    return finish(case, folder, {first_dark, second_dark})


def mode_commit_behind_drain_case(folder):
    """COMMIT and an L change both waiting in a tracker commit's drain, the
    L change made a mode change by an L_NEXT write before its serve: it goes
    first and cancels the commit."""
    case = nrz_start("mode_commit_behind_drain", 4200, lines=600)
    pam4 = pam4_line(800, 4201)
    traffic = Traffic(4202)
    case.write(m.ADDR_TRACK_CTRL, g.track_ctrl(5, 16))
    case.write(m.ADDR_L_NEXT, l_next(NRZ, 3))
    case.tracking = 1
    case.pulse()
    traffic.while_apb(case)
    traffic.cycles(case, m.COMMIT_BOUND + 10)
    case.write(m.ADDR_IRQ_STATUS, m.IRQ_MASK)
    traffic.while_apb(case)

    twin = case.fork()
    while True:
        twin.feed_until(lambda c: c.status_bit(m.STATUS_BUSY) == 0, 2 * m.COMMIT_BOUND, "unlock")
        twin.feed_until(lambda c: c.status_bit(m.STATUS_BUSY) == 1, 400, "tracker commit")
        track = twin.now - 1
        if track >= case.now + 4:
            break
    case.note(f"tracker commit served in cycle {track}, COMMIT and L_CHANGE in its drain")
    case.pulse_in(track + 3, commit=1)
    case.pulse_in(track + 5, l_change=1)
    waiting = probe(case, track + 7, m.ADDR_STATUS)
    case.note("L_NEXT turns the waiting L change into a mode change", track + 8)
    case.write_in(track + 9, m.ADDR_L_NEXT, l_next(PAM4, 2))
    serve = track + m.COMMIT_BOUND
    data, dark = mode_swap(case, traffic, serve, PAM4, 2, pam4)
    case.check(field(waiting.read_data, m.STATUS_PEND_COMMIT) == 1
               and field(waiting.read_data, m.STATUS_PEND_L_CHANGE) == 1,
               "COMMIT and L change not both waiting")
    case.check(field(data["irq"], m.IRQ_TRACK_COMMIT) == 1 and field(data["irq"], m.IRQ_COMMIT_DONE) == 0
               and field(data["done"], m.STATUS_PEND_COMMIT) == 0, "waiting COMMIT not cancelled")
    case.tracking = 0
    case.pulse()
    traffic.while_apb(case)
    traffic.cycles(case, 20)
    return finish(case, folder, {dark})


def mode_staging_case(folder):
    """Mode change served during host staging, with tracking on; then a
    host shadow write that waits through a mode change."""
    case = nrz_start("mode_staging", 4300, lines=800)
    nrz = case.line
    pam4 = pam4_line(1000, 4301)
    traffic = Traffic(4302, idle=0.05)
    case.write(m.ADDR_TRACK_CTRL, g.track_ctrl(5, 16))
    case.tracking = 1
    case.pulse()
    traffic.while_apb(case)
    traffic.cycles(case, 60)
    table = case.active_table()

    case.note("host staging, then a mode change to PAM4")
    patterns = (5, 22, 41, 60)
    for pattern in patterns:
        case.write(m.ADDR_SHADOW_TABLE + 4 * pattern, m.table_write_data(-table[pattern]))
    case.read(m.ADDR_STATUS)
    traffic.while_apb(case)
    case.check(field(status(case), m.STATUS_STAGING) == 1, "staging not set")
    case.write(m.ADDR_L_NEXT, l_next(PAM4, 2))
    traffic.while_apb(case)
    traffic.until(case, idle_sequencer, 4 * m.COMMIT_BOUND, "idle sequencer")
    w = case.now + 2
    serve = w + 1
    case.pulse_in(w, l_change=1)
    lost = probe(case, serve + 3, m.ADDR_IRQ_STATUS)
    case.write_in(serve + 9, m.ADDR_SHADOW_TABLE + 4 * patterns[0],
                  m.table_write_data(table[patterns[0]]), error=True)
    case.write_in(serve + 11, m.ADDR_CTRL, case.pulse_data(commit=1), error=True)
    data, first_dark = mode_swap(case, traffic, serve, PAM4, 2, pam4)
    case.check(field(data["serve"], m.STATUS_STAGING) == 0
               and field(data["serve"], m.STATUS_STAGING_LOST) == 1
               and field(lost.read_data, m.IRQ_STAGING_LOST) == 1, "staging not lost at the serve")

    case.note("STAGING_CLEAR, a staged entry and a host commit")
    case.pulse(staging_clear=1)
    case.write(m.ADDR_SHADOW_TABLE + 4 * patterns[1], m.table_write_data((200, -200)))
    case.pulse(commit=1)
    traffic.while_apb(case)
    traffic.cycles(case, m.COMMIT_BOUND + 2)
    case.check(case.peek(m.ADDR_ACTIVE_TABLE + 4 * patterns[1]) == m.table_word((200, -200))
               and field(status(case), m.STATUS_ACQUIRED) == 1, "host commit after STAGING_CLEAR failed")
    traffic.cycles(case, 60)

    case.note("host shadow write waiting through a mode change to NRZ")
    serve = request_change(case, traffic, NRZ, 5) + 1
    case.write_in(serve + 9, m.ADDR_SHADOW_TABLE + 4 * patterns[2], m.table_write_data((100, 100)))
    waiting = case.intended[-1][0]
    data, second_dark = mode_swap(case, traffic, serve, NRZ, 5, nrz, reads=False)
    case.check(waiting.complete_cycle == serve + m.L_CHANGE_BOUND
               and field(status(case), m.STATUS_STAGING) == 1
               and case.peek(m.ADDR_SHADOW_TABLE + 4 * patterns[2]) == m.table_word((100, 100)),
               f"shadow write completed in cycle {waiting.complete_cycle}, not at the unlock")
    case.pulse(commit=1)
    case.read(m.ADDR_STATUS)
    traffic.while_apb(case)
    traffic.cycles(case, m.COMMIT_BOUND + 30)
    case.tracking = 0
    case.pulse()
    traffic.while_apb(case)
    return finish(case, folder, {first_dark, second_dark})


# =============================================================================
# Hold-limit release before a PAM4 tap
# =============================================================================


def pam4_hold_tap_case(folder, position, memory=2):
    """A word released at the hold limit, then a PAM4 word whose tap symbol
    T has all four samples at code 0. Against a flat +255 table the tap
    metric saturates and the tracker moves its entry far, so a tap that is
    used shows in the shadow, MON_QUALITY and MON_SATURATED. Whether the tap
    is used depends on T alone, also at L_p = 1, where the pattern of T = 1
    lies inside its word."""
    prefix = "pam4" if memory == 2 else f"pam4_l{memory}"
    case = g.Case(f"{prefix}_hold_tap_{position}")
    rng = np.random.default_rng(4400 + position)
    before = position if position else PAM4_SYMBOLS
    flat = np.full((m.PATTERNS, m.PHASES), m.REP_MAX)
    bring_up_pam4(case, memory, flat)
    case.write(m.ADDR_TRACK_CTRL, g.track_ctrl(g.HOLD_TAP_SHIFT, before + 1))
    case.write(m.ADDR_MON_CTRL, 1)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.tracking = 1
    case.pulse()
    case.drain()

    case.stream(g.high_words(rng, before))
    case.note("gap of HOLD_MAX + 1, the last word leaves at the hold limit")
    case.idle(m.HOLD_MAX + 1)
    tapped = g.high_words(rng, 1)[0]
    tapped[4 * position:4 * position + 4] = 0
    accept = case.now
    case.note(f"PAM4 tap at symbol {position}, samples at code 0")
    case.stream([tapped] + g.high_words(rng, 1))
    case.idle(10)
    case.stream(g.high_words(rng, 4))

    output = accept + 1 + m.RELEASE_DELAY + m.RELEASE_TO_OUT
    twin = case.fork()
    twin.idle_until(output + 1)
    word = next(w for w in twin.model.words if w.accept_cycle == accept)
    pattern = word.used_pattern
    used = position >= PAM4_TAP_FIRST
    case.read_in(output + m.TRACK_DELAY + 1, m.ADDR_SHADOW_TABLE + 4 * pattern)
    case.read_in(output + m.APPLY_DELAY + 2, m.ADDR_MON_QUALITY)
    case.read_in(output + m.APPLY_DELAY + 4, m.ADDR_STATUS)
    case.idle_until(output + m.TRACK_DELAY)
    entry = case.peek(m.ADDR_SHADOW_TABLE + 4 * pattern)
    case.idle_until(output + m.TRACK_DELAY + 1)
    moved = case.peek(m.ADDR_SHADOW_TABLE + 4 * pattern) != entry
    case.idle_until(output + m.APPLY_DELAY + 6)
    case.check(word.bank.mode == PAM4 and not word.squelch_causes, "tapped word squelched or not PAM4")
    case.check(word.tap_used == used and moved == used,
               f"tap at T = {position} {'used' if word.tap_used else 'unused'}, entry "
               f"{'moved' if moved else 'kept'}")
    case.summary.append(f"pattern {pattern}, tap {'used' if word.tap_used else 'unused'}")

    case.note("snapshot, monitor and shadow read back")
    case.pulse(snapshot=1)
    case.read_monitor()
    case.read_shadow_table()
    case.read(m.ADDR_IRQ_STATUS)
    case.drain()
    case.check(case.peek(m.ADDR_MON_SATURATED) == int(used), "saturated count differs from the tap rule")
    case.stop(g.high_words(rng, 4))
    return case.finish(folder), case


BUILDERS = [mode_live_case, pam4_l_steps_case, mode_retrain_nrz_case, mode_retrain_pam4_case,
            mode_at_retrain_start_case, mode_retrain_with_change_case, mode_retrain_during_case,
            mode_in_lock_case, mode_in_accumulate_case, mode_load_pending_case,
            mode_commit_with_change_case, mode_commit_behind_drain_case, mode_staging_case]
BUILDERS += [lambda folder, position=position: pam4_hold_tap_case(folder, position)
             for position in range(PAM4_TAP_FIRST + 1)]
