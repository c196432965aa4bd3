# =============================================================================
# cases_burst_train.py : training runs over bursts and around the install
# =============================================================================

import numpy as np

import channel
import eru_model as m
import gen_cases as g
import cases_burst as cb
import cases_pam4_modes as modes

NRZ, PAM4      = m.MODE_NRZ, m.MODE_PAM4
LEVEL_WORDS    = 16
PREAMBLE_WORDS = LEVEL_WORDS + 1
GUARD_WORDS    = 8
FIRST_GUARD    = m.BURST_LEAD + 4
TIMEOUT        = 65535
KNOWN, OTHER   = cb.A, cb.B
NEW            = cb.C
SNR_DB         = {"nrz": 27.0, "pam4": 30.0}
MEMORY         = {"nrz": m.L_MAX, "pam4": m.PAM4_L_MAX}

# Under continuous input with the switch in time and LEVEL_WORDS 16, word
# FITTED of a burst is its first decoded with the fitted table, and the
# sequencer is idle from cycle FIT_UNLOCK after the flag's accept cycle.
FITTED         = cb.FITTED_WORD
FIT_UNLOCK     = m.FLAG_ARRIVAL + m.COMMIT_BOUND + m.FIT_BOUND

TRAIN_STATUS   = m.ADDR_TRAIN_STATUS
BURST_STATUS   = m.ADDR_BURST_STATUS
FITTED_BIT     = 1 << m.BURST_STATUS_FITTED

# =============================================================================
# Helpers
# =============================================================================


def model_mode(name):
    return PAM4 if name == "pam4" else NRZ


def transmitter(name, length_km=12.0, gain_db=0.0, offset=0.0):
    return channel.Transmitter(length_km, name, MEMORY[name], gain_db, offset, SNR_DB[name])


def tail_line(name, seed):
    """Line words for the reads and the end of a case."""
    if name == "pam4":
        return modes.pam4_line(200, seed)
    return cb.line(200, seed)


def bring_up(case, name, known, ctrl, train_count):
    """Known profiles stored valid with their reset tables, the new one set
    to the mode and L and never saved, trainer limits written."""
    mode, memory = model_mode(name), MEMORY[name]
    case.write(m.ADDR_TRAIN_COUNT, train_count)
    case.write(m.ADDR_TRAIN_TIMEOUT, TIMEOUT)
    profiles = [dict(profile=profile, mode=mode, memory=memory,
                     level=m.reset_reference(mode, memory)) for profile in known]
    cb.start(case, profiles, ctrl=ctrl)
    case.streaming = False
    if (mode, memory) != (NRZ, m.L_MAX):
        case.profile_op(cb.SET, NEW, mode, memory)
    case.settle()


class Player:
    """Words of a burst stream under continuous input. actions maps a word
    index to callables run before that word, announcements are taken in
    the cycle of their word index, and every training install served is
    logged with its serve cycle."""

    def __init__(self, case, stream, profile_of):
        self.case = case
        self.stream = stream
        self.profile_of = profile_of
        self.actions = {}
        self.installs = []
        self.flags = []
        self.first = None

    def at(self, index, action):
        self.actions.setdefault(index, []).append(action)

    def word_of(self, burst, offset):
        return self.stream.starts[burst] + offset

    def run(self, announcements):
        case = self.case
        self.first = case.now
        for index, source in announcements:
            case.announce(self.profile_of[source], self.first + max(index, 0))
        stream = self.stream
        for index in range(len(stream.codes)):
            for action in self.actions.get(index, ()):
                action(case)
            case.word(stream.codes[index], int(stream.los[index]), int(stream.burst[index]))
            if stream.burst[index]:
                self.flags.append(case.now - 1)
            operation = case.model.operation
            if operation is not None and operation.kind == "load" and operation.serve == case.now - 1:
                self.installs.append(operation.serve)
        case.streaming = True
        return self.flags


def reads(*addresses):
    return lambda case: [case.read(address) for address in addresses]


def arrival(flag):
    return flag + m.FLAG_ARRIVAL


# =============================================================================
# A new transmitter over interleaved bursts at two levels
# =============================================================================


def new_transmitter_case(folder, name, seed):
    """A new transmitter N trained over its bursts at +2 dB and +8 codes and
    at -2 dB and -8 codes, interleaved with two known transmitters, with
    RETRAIN in N's first burst before its fit and a late burst of N. Every
    word of N before its burst's fit pauses the run. The divide runs across
    the switches to the known transmitters, the buffer waits for the next
    burst of N and is installed when its fit unlocks, the switch after it
    saves N valid with the tap-weighted references, and the burst after
    that is fitted against them."""
    mode = model_mode(name)
    case = cb.BurstCase(f"burst_train_new_{name}", tail_line(name, seed))
    bring_up(case, name, (KNOWN, OTHER), cb.burst_ctrl(level=True, save=True, words=LEVEL_WORDS),
             train_count=150)
    high, low = (2.0, 8.0), (-2.0, -8.0)
    sources = [transmitter(name, 12.0), transmitter(name, 15.0), transmitter(name, 12.0)]
    schedule = [channel.Burst(1, 60), channel.Burst(0, 200, *high), channel.Burst(1, 60),
                channel.Burst(0, 200, *low), channel.Burst(2, 60), channel.Burst(0, 200, *high),
                channel.Burst(2, 300), channel.Burst(1, 300), channel.Burst(2, 260),
                channel.Burst(0, 200, *low), channel.Burst(1, 60), channel.Burst(0, 180, *high),
                channel.Burst(1, 40)]
    profile_of = [NEW, KNOWN, OTHER]
    stream = channel.burst_stream(sources, schedule, [FIRST_GUARD] + [GUARD_WORDS] * 12,
                                  preamble_words=PREAMBLE_WORDS, seed=seed, preamble=True,
                                  nominal_db=channel.NOMINAL_DB)
    player = Player(case, stream, profile_of)
    case.note("bursts of N at +2 dB and +8 codes and at -2 dB and -8 codes among A and B, "
              "RETRAIN in N's first burst, the second burst of N late")
    player.at(player.word_of(1, 2), lambda c: c.pulse(retrain=1))
    new_bursts = [index for index, burst in enumerate(schedule) if burst.transmitter == 0]
    for burst in new_bursts:
        player.at(player.word_of(burst, 100), reads(TRAIN_STATUS, BURST_STATUS))
        player.at(player.word_of(burst, 170), reads(TRAIN_STATUS, BURST_STATUS))
    player.at(player.word_of(9, 2), reads(m.ADDR_STATUS, TRAIN_STATUS))
    player.at(player.word_of(9, 190), reads(m.ADDR_STATUS, TRAIN_STATUS, m.ADDR_IRQ_STATUS))
    player.at(player.word_of(10, m.SAVE_LAT + 8), lambda c: c.info(NEW))
    player.at(player.word_of(11, FITTED + 10), reads(m.ADDR_BURST_FIT, BURST_STATUS))
    announcements = stream.announcements(m.BURST_LEAD)
    late = stream.starts[3] - 6
    announcements[3] = (late, announcements[3][1])
    flags = player.run(announcements)
    case.info(NEW)

    # outcomes the stimulus is built for
    for index, flag in enumerate(flags):
        if index != 3:
            case.expect_switch(flag, arrival(flag), f"burst {index}")
    case.check(case.switch_cycle(flags[3]) > arrival(flags[3]), "second burst of N not late")
    expected = arrival(flags[9]) + m.COMMIT_BOUND + m.FIT_BOUND
    case.check(player.installs == [expected],
               f"installs served in {player.installs}, expected in {expected}")
    profile = case.model.profiles[NEW]
    levels = [case.flag_bursts[flags[index]].level for index in new_bursts[:3]]
    case.check(profile.valid and all(level is not None for level in levels),
               "N not saved valid, or a burst of N without a level")
    if profile.valid and all(level is not None for level in levels):
        case.check(all(min(level[k] for level in levels) <= (profile.mean, profile.dev)[k]
                       <= max(level[k] for level in levels) for k in (0, 1)),
                   f"N saved with references {(profile.mean, profile.dev)} outside its bursts' "
                   f"levels {levels}")
        cb.check_fits(case, [flags[11]], (profile.table, (profile.mean, profile.dev)), "N")
    case.summary.append(f"references {(profile.mean, profile.dev)} from levels {levels}")
    case.summary.append(cb.switch_delays(case))
    return cb.close_case(case, folder)


# =============================================================================
# RETRAIN during a pause
# =============================================================================


def retrain_pause_case(folder, name, seed):
    """A run of N that has counted taps pauses in a burst of A, and a
    RETRAIN there clears its sums and makes A the run profile, whose words
    before A's fit pause it in turn. A second RETRAIN in the next burst of
    N, before its fit, makes N the run profile again."""
    case = cb.BurstCase(f"burst_train_retrain_pause_{name}", tail_line(name, seed))
    bring_up(case, name, (KNOWN,), cb.burst_ctrl(level=True, save=False, words=LEVEL_WORDS),
             train_count=4096)
    sources = [transmitter(name, 12.0), transmitter(name, 15.0)]
    schedule = [channel.Burst(0, 170, 1.0, 4.0), channel.Burst(1, 160),
                channel.Burst(0, 170, -1.0, -4.0)]
    stream = channel.burst_stream(sources, schedule, [FIRST_GUARD, GUARD_WORDS, GUARD_WORDS],
                                  preamble_words=PREAMBLE_WORDS, seed=seed, preamble=True,
                                  nominal_db=channel.NOMINAL_DB)
    player = Player(case, stream, [NEW, KNOWN])
    case.note("N, RETRAIN before its fit, then A with a RETRAIN in its pause, then N again")
    player.at(player.word_of(0, 2), lambda c: c.pulse(retrain=1))
    player.at(player.word_of(1, 58), reads(TRAIN_STATUS, BURST_STATUS))
    player.at(player.word_of(1, 60), lambda c: c.pulse(retrain=1))
    player.at(player.word_of(1, 64), reads(TRAIN_STATUS))
    player.at(player.word_of(2, 58), reads(TRAIN_STATUS, BURST_STATUS))
    player.at(player.word_of(2, 60), lambda c: c.pulse(retrain=1))
    player.at(player.word_of(2, 64), reads(TRAIN_STATUS))
    counts = {}

    def sample(key):
        return lambda c: counts.__setitem__(key, (c.model.trainer.count, c.model.trainer.profile))

    for burst in (1, 2):
        player.at(player.word_of(burst, 58), sample(burst))
    flags = player.run(stream.announcements(m.BURST_LEAD))
    case.settle()
    case.steps(m.LATENCY + 4)
    case.read(TRAIN_STATUS)
    sample("end")(case)
    for flag in flags:
        case.expect_switch(flag, arrival(flag), "in time")
    case.check(counts[1][0] > 0 and counts[1][1] == NEW, f"N's taps not kept in A's pause: {counts}")
    case.check(counts[2][1] == KNOWN, f"RETRAIN in A's burst did not make A the run profile: {counts}")
    case.check(counts["end"][1] == NEW and counts["end"][0] > 0,
               f"RETRAIN in N's pause did not restart on N: {counts}")
    case.summary.append(f"count and run profile {counts}")
    return cb.close_case(case, folder)


# =============================================================================
# Bursts that start and end inside words
# =============================================================================


def word_ends_case(folder, name, seed):
    """Training of N with LEVEL clear over bursts whose first and last lit
    symbols fall inside words, so every last word carries a dark remainder
    and pauses the run, and the monitor leaves the last words of A's
    bursts unchecked. The last burst of N is long enough for its own
    divide and install, and the switch after it saves N valid."""
    symbols = m.SYMBOLS
    step = 2 if name == "pam4" else 1
    case = cb.BurstCase(f"burst_train_word_ends_{name}", tail_line(name, seed))
    bring_up(case, name, (KNOWN,), cb.burst_ctrl(level=False, save=True, words=LEVEL_WORDS),
             train_count=160)
    sources = [transmitter(name, 12.0), transmitter(name, 15.0)]

    def inside(value):
        return value // step * step

    schedule = [channel.Burst(1, 80, start=inside(symbols // 3), end=inside(symbols // 2)),
                channel.Burst(0, 120, start=inside(symbols // 4), end=inside(3 * symbols // 4)),
                channel.Burst(1, 80, start=0, end=inside(symbols // 5)),
                channel.Burst(0, 120, start=inside(symbols // 2), end=inside(symbols // 3)),
                channel.Burst(1, 80, start=inside(2 * symbols // 3), end=symbols),
                channel.Burst(0, 900, start=inside(symbols // 8), end=inside(symbols // 2)),
                channel.Burst(1, 60, start=inside(symbols // 4), end=inside(symbols // 4))]
    stream = channel.burst_stream(sources, schedule, [FIRST_GUARD] + [GUARD_WORDS] * 6, seed=seed)
    player = Player(case, stream, [NEW, KNOWN])
    case.note("bursts of N and A from and to symbols inside words, LEVEL clear")
    player.at(player.word_of(1, 1), lambda c: c.pulse(retrain=1))
    for burst in (1, 3, 5):
        player.at(player.word_of(burst, 60), reads(TRAIN_STATUS))
    player.at(player.word_of(5, 400), reads(m.ADDR_STATUS, TRAIN_STATUS))
    player.at(player.word_of(6, m.SAVE_LAT + 8), lambda c: c.info(NEW))
    player.at(player.word_of(6, 58), lambda c: c.pulse(snapshot=1))
    player.at(player.word_of(6, 59), reads(m.ADDR_MON_BITS_LO, m.ADDR_MON_ERRORS,
                                           m.ADDR_MON_LOCK_LOSS, m.ADDR_MON_SQUELCHED))
    flags = player.run(stream.announcements(m.BURST_LEAD))
    for flag in flags:
        case.expect_switch(flag, arrival(flag), "in time")
    words = {word.accept_cycle: word for word in case.model.words}
    lasts = [flags[index + 1] - GUARD_WORDS - 1 for index in range(len(flags) - 1)]
    case.check(all(words[cycle].last for cycle in lasts), "a burst's last word not marked")
    case.check(sum(word.last and not word.los for word in words.values()) == len(flags),
               "last words other than those before a guard")
    case.check(len(player.installs) == 1 and flags[5] < player.installs[0] < flags[6],
               f"installs served in {player.installs}, expected in the last burst of N")
    case.check(case.model.profiles[NEW].valid, "N not saved valid")
    case.summary.append(f"install in {player.installs}, flags {flags}")
    return cb.close_case(case, folder)


# =============================================================================
# Second check group of a burst-mode lock
# =============================================================================

# Trainer effects of a word accepted in c under continuous input are applied
# in o + 2 = c + LATENCY + 2 and read from the next cycle.
APPLIED        = m.LATENCY + 2
SECOND_FLAG    = 96     # line word of the second flag
FLIPPED        = 15     # line bit of that word sent in error


def prbs31_before(bits, count):
    """The count line bits before 31 known ones, by t(n) = t(n+31) ^ t(n+3)."""
    line = list(bits)
    for _ in range(count):
        line.insert(0, line[30] ^ line[2])
    return line[:count]


def second_group_case(folder, name, seed):
    """Two bursts of a new transmitter N on a clean PRBS31 line with LEVEL
    clear, so the run uses N's words from each flagged word on. In the first
    the seed word's first group passes without a lock, the second group
    locks and the run accumulates. In the second, one line bit of the
    flagged word is sent in error, so the seed word decided with one bit
    error passes its first group and fails its second, which unseeds the
    checker in the lock state with COUNT kept, and the next word seeds a
    lock that accumulates on top of the first burst's taps."""
    mode = model_mode(name)
    rng = np.random.default_rng(seed)
    bits = channel.prbs31((SECOND_FLAG + 88) * m.SYMBOLS, channel.prbs31_state(rng))
    bits[SECOND_FLAG * m.SYMBOLS + FLIPPED] ^= 1
    line = g.Line(SECOND_FLAG + 80, channel.FIBER_LENGTHS_KM[0], "clean", seed, bits=bits,
                  mode=name)
    case = cb.BurstCase(f"burst_train_second_group_{name}", line)
    case.reset()
    if mode == PAM4:
        case.profile_op(cb.SET, NEW, mode, MEMORY[name])
    case.write(m.ADDR_TRAIN_COUNT, 4096)

    # N's words are squelched until its profile is acquired, so a commit of
    # the reset table gives unsquelched words before burst mode is set
    case.streaming = True
    case.pulse(commit=1)
    case.settle()
    case.steps(4)
    case.write(m.ADDR_BURST_CTRL, cb.burst_ctrl(level=False, save=False))
    case.settle()

    events = []
    model = case.model
    check = model.trainer.checker.check

    def spy(*args, **kwargs):
        event, errors = check(*args, **kwargs)
        if event is not None:
            events.append((model.cycle - APPLIED, event, model.trainer.count,
                           model.trainer.sums.copy()))
        return event, errors

    model.trainer.checker.check = spy
    reads = []

    def status_in(cycle):
        case.read_in(cycle, TRAIN_STATUS)
        reads.append(case.intended[-1][0])

    def line_word():
        return case.line.position // m.SAMPLES

    case.note("first burst of N, RETRAIN after its switch")
    first = cb.first_burst(case, NEW, 1)
    case.pulse_in(first + 4, retrain=1)
    case.steps(2)
    case.announce(NEW)
    status_in(first + 6 + APPLIED)
    while line_word() < SECOND_FLAG:
        case.step()

    case.note("second burst of N, a line bit of its flagged word sent in error")
    second = case.flag()
    status_in(second + 12 + APPLIED)
    status_in(second + 24 + APPLIED)
    case.steps(24 + APPLIED - 3)
    case.read(m.ADDR_STATUS)
    case.settle()
    case.stop(case.line.take(4))
    words = case.finish(folder)

    # outcomes the stimulus is built for
    for flag in (first, second):
        case.expect_switch(flag, arrival(flag), "in time")
    case.check(model.trainer.profile == NEW, f"run profile {model.trainer.profile}, expected N")
    seen = [(cycle - first, event) for cycle, event, *_ in events if cycle < second]
    case.check(seen == [(0, "seed"), (4, "confirm"), (8, "lock")],
               f"first burst: checker events {seen}")
    seen = [(cycle - second, event) for cycle, event, *_ in events if cycle >= second]
    case.check(seen == [(0, "seed"), (4, "confirm"), (8, "unconfirmed"), (9, "seed"),
                        (13, "confirm"), (17, "lock")],
               f"second burst: checker events {seen}")
    kept = [count for cycle, _, count, _ in events if cycle >= second]
    sums = [total for cycle, _, _, total in events if cycle >= second]
    case.check(len(kept) == 6 and len(set(kept)) == 1 and kept[0] > 0
               and all(np.array_equal(total, sums[0]) for total in sums),
               f"second burst: COUNT {kept} or the sums not kept through the rejected seed")
    output = {word.accept_cycle: word for word in model.words}
    seeded, reseeded = output[second].raw, output[second + 9].raw
    truth = prbs31_before([reseeded >> k & 1 for k in range(31)], 9 * m.SYMBOLS)
    wrong = [k for k in range(31) if (seeded >> k & 1) != truth[k]]
    case.check(len(wrong) == 1, f"seed word wrong in bits {wrong} of bits 0 to 30, expected one")
    states = [(read.read_data & 3, read.read_data >> m.TRAIN_STATUS_COUNT) for read in reads]
    case.check(len(kept) > 0 and states[0] == (m.TRAIN_LOCK, 0)
               and states[1] == (m.TRAIN_LOCK, kept[0])
               and states[2][0] == m.TRAIN_ACCUMULATE and states[2][1] > kept[0],
               f"TRAIN_STATUS reads {states}")
    case.summary.append(f"seed bit {wrong} wrong, COUNT kept at {kept[:1]}, reads {states}")
    return words, case


# =============================================================================
# Continuous mode: commit, L change and RETRAIN around the divide and install
# =============================================================================


def continuous_case(folder, name, seed):
    """A training run with burst mode off. A host commit served during the
    divide, an L change during the divide, which divides the buffer again at
    the new L, a host shadow write and COMMIT pending with the install
    request, served first so that the install takes the committed entries
    above 2^P, and a RETRAIN during the install, kept to its last busy
    cycle."""
    mode = model_mode(name)
    memory, shorter = (m.L_MAX, 3) if mode == NRZ else (m.PAM4_L_MAX, 1)
    case = g.Case(f"train_install_races_{name}")
    case.watch = True
    if mode == NRZ:
        case.line = g.Line(2600, g.SHORT, "mid", seed)
        g.bring_up(case, case.line.table(300))
        count = g.TRAIN_SHORT
    else:
        case.line = modes.pam4_line(2600, seed)
        modes.bring_up_pam4(case, memory)
        count = modes.TRAIN_WORDS
    case.write(m.ADDR_TRAIN_COUNT, count)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.write(m.ADDR_L_NEXT, modes.l_next(mode, shorter))
    case.feed_while_apb()
    case.pulse(retrain=1)
    case.feed_while_apb()
    g.train_to_load(case, 3 * modes.LOCK_WORDS)
    divide = case.now

    case.note("host commit during the divide", divide + 99)
    case.pulse_in(divide + 100, commit=1)
    case.read_in(divide + 102, m.ADDR_STATUS)
    case.note("L change during the divide", divide + 299)
    case.pulse_in(divide + 300, l_change=1)
    case.read_in(divide + 302, m.ADDR_STATUS)
    case.feed_while_apb()
    redivide = divide + m.DIVIDE_CYCLES
    request = redivide + m.DIVIDE_CYCLES
    case.read_in(redivide + 2, m.ADDR_STATUS)
    case.note("shadow write of a pattern above 2^P and COMMIT reaching the sequencer with the "
              "install request", request - 9)
    top = m.PATTERNS - 1
    case.write_in(request - 8, m.ADDR_SHADOW_TABLE + 4 * top, m.table_write_data((77, -77)))
    case.pulse_in(request - 1, commit=1)
    case.read_in(request + 1, m.ADDR_STATUS)
    serve = request + m.COMMIT_BOUND
    case.note("RETRAIN during the install", serve + 9)
    case.pulse_in(serve + 10, retrain=1)
    case.read_in(serve + 12, TRAIN_STATUS)
    case.read_in(serve + m.INSTALL_BOUND + 2, TRAIN_STATUS)
    case.feed_while_apb()
    case.write(m.ADDR_TRAIN_COUNT, 262144)
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_IRQ_STATUS)
    case.read(m.ADDR_ACTIVE_INFO)
    case.read(m.ADDR_ACTIVE_TABLE + 4 * top)
    case.feed_while_apb()
    case.feed(m.LATENCY + 8)
    case.finish_line(4)
    words = case.finish(folder)

    bank = case.model.banks[case.model.active]
    case.check(bank.memory == shorter and bank.mode == mode, "install not at the new L")
    case.check(bank.entries[top].tolist() == [77, -77], "install did not keep the committed "
               "entry above 2^P")
    status = case.train_status()
    case.check(status.state in (m.TRAIN_LOCK, m.TRAIN_ACCUMULATE) and status.done == 0
               and case.peek(m.ADDR_IRQ_STATUS) >> m.IRQ_TRAIN_DONE & 1,
               "kept RETRAIN did not restart the trainer at the install's end")
    return words, case


BUILDERS = []
for _index, _name in enumerate(("nrz", "pam4")):
    BUILDERS += [lambda f, n=_name, s=6100 + 50 * _index: new_transmitter_case(f, n, s),
                 lambda f, n=_name, s=6110 + 50 * _index: retrain_pause_case(f, n, s),
                 lambda f, n=_name, s=6120 + 50 * _index: word_ends_case(f, n, s),
                 lambda f, n=_name, s=6130 + 50 * _index: continuous_case(f, n, s),
                 lambda f, n=_name, s=6142 + 50 * _index: second_group_case(f, n, s)]
