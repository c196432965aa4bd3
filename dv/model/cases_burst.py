# =============================================================================
# cases_burst.py : top-level burst mode cases from the reference model
# =============================================================================

import numpy as np

import alignment
import channel
import gen_cases as g
import eru_model as m
import learn_table

BURST_ON = 1 << m.BURST_CTRL_ENABLE
LEVEL_ON = 1 << m.BURST_CTRL_LEVEL
SAVE_ON = 1 << m.BURST_CTRL_SAVE
LOAD = m.PROFILE_OP_LOAD
SAVE = m.PROFILE_OP_SAVE
SET = m.PROFILE_OP_SET
SPACING = m.BURST_SPACING + 1
DEV_NRZ = 96

# Registers read after every switch of interest
PROBES = (m.ADDR_STATUS, m.ADDR_BURST_STATUS, m.ADDR_IRQ_STATUS)


# =============================================================================
# Case builder
# =============================================================================


class BurstCase(g.Case):
    """Case with the burst flag and the announcement sideband. Waiting
    helpers present line words once streaming is set, and idle cycles
    before."""

    def __init__(self, name, line=None):
        super().__init__(name)
        self.announcements = {}
        self.line = line
        self.streaming = False
        self.flags = []
        self.flag_bursts = {}

    def tick(self, rst_n=1, valid=0, los=0, codes=None, burst=0):
        apb = self.scheduled.pop(self.now, None)
        ready = rst_n and self.model.previous_rst_n and not self.model.apb_busy
        if apb is None and self.queue and not self.scheduled and ready:
            apb = self.queue.pop(0)
        profile = self.announcements.pop(self.now, None)
        if valid and burst:
            self.flags.append(self.now)
        cycle = m.Cycle(rst_n, valid, los, None if codes is None else np.asarray(codes, np.uint8),
                        apb, burst, int(profile is not None), 0 if profile is None else profile)
        self.model.step(cycle)
        self.cycles.append(cycle)
        current = self.model.current_burst
        if valid and burst and all(known is not current for known in self.flag_bursts.values()):
            self.flag_bursts[self.now - 1] = current
        if self.watch:
            self.watch_trainer()
        return cycle

    def word(self, codes, los=0, burst=0):
        return self.tick(valid=1, los=los, codes=codes, burst=burst)

    def line_word(self, los=0, burst=0):
        self.origin[self.now] = self.line.position
        return self.word(next(self.line), los, burst)

    def step(self):
        if self.streaming:
            self.line_word()
        else:
            self.tick()

    def steps(self, count):
        for _ in range(count):
            self.step()

    def announce(self, profile, cycle=None):
        self.announcements[self.now if cycle is None else cycle] = profile

    def flag(self, los=0):
        """Flagged line word; returns its accept cycle."""
        self.line_word(los=los, burst=1)
        return self.now - 1

    def settle(self):
        while self.queue or self.scheduled or self.model.apb_busy:
            self.step()

    def pending(self, bit):
        return self.status_bit(bit) == 1

    def wait_profile_op(self):
        self.settle()
        while self.pending(m.STATUS_PEND_PROFILE):
            self.step()

    def profile_cmd(self, op, profile, mode=m.MODE_NRZ, memory=m.L_MAX, error=False):
        self.write(m.ADDR_PROFILE_CMD, op << m.PROFILE_CMD_OP | mode << m.PROFILE_CMD_MODE
                   | memory << m.PROFILE_CMD_L | profile, error=error)

    def profile_op(self, op, profile, mode=m.MODE_NRZ, memory=m.L_MAX):
        self.profile_cmd(op, profile, mode, memory)
        self.wait_profile_op()

    def probe(self, addresses=PROBES):
        for address in addresses:
            self.read(address)

    def info(self, profile):
        self.profile_cmd(0, profile)
        self.read(m.ADDR_PROFILE_INFO)

    def expect_switch(self, flag, served, text):
        """Checks in the model that the flag accepted in cycle flag was
        switched in cycle served (None: never)."""
        self.check(self.switch_cycle(flag) == served,
                   f"{text}: switch of the flag at {flag} served in {self.switch_cycle(flag)}, "
                   f"expected {served}")

    def switch_cycle(self, flag):
        burst = self.flag_bursts.get(flag)
        return None if burst is None else burst.served


def switch_delays(case):
    delays = [None if burst.served is None else burst.served - flag - m.FLAG_ARRIVAL
              for flag, burst in sorted(case.flag_bursts.items())]
    return "switch delays " + " ".join("-" if d is None else str(d) for d in delays)


def burst_ctrl(level=False, save=True, words=16):
    return BURST_ON | (LEVEL_ON if level else 0) | (SAVE_ON if save else 0) \
        | words << m.BURST_CTRL_LEVEL_WORDS


def level_data(mean, dev):
    return (mean & 0x1FF) | dev << 16


def make_profile(case, profile, mode=m.MODE_NRZ, memory=m.L_MAX, changes=(), level=(0, DEV_NRZ)):
    """A valid profile: SET and LOAD give the shadow R(mode, L) when the pair
    differs from the reset one, shadow writes change some patterns, and SAVE
    stores it with the given references."""
    if (mode, memory) != (m.MODE_NRZ, m.L_MAX):
        case.profile_op(SET, profile, mode, memory)
        case.profile_op(LOAD, profile)
    for pattern, entry in changes:
        case.write(m.ADDR_SHADOW_TABLE + 4 * pattern, m.table_write_data(entry))
    case.write(m.ADDR_PROFILE_LEVEL, level_data(*level))
    case.profile_op(SAVE, profile)


def swapped_entries(count, seed):
    """Patterns whose entries are moved, so two stored tables differ."""
    rng = np.random.default_rng(seed)
    table = m.reset_table()
    patterns = rng.choice(2 ** (m.L_MAX + 1), size=count, replace=False)
    return [(int(p), tuple(int(v) + int(rng.integers(-40, 41)) for v in table[p]))
            for p in sorted(patterns)]


def start(case, profiles, ctrl=None, tracking=0):
    """Reset, burst mode on, profiles stored, then ENABLE with words from
    the line."""
    case.reset()
    case.read(m.ADDR_CONFIG)
    case.write(m.ADDR_BURST_CTRL, burst_ctrl() if ctrl is None else ctrl)
    for spec in profiles:
        make_profile(case, **spec)
    case.tracking = tracking
    case.pulse()
    case.drain()
    case.streaming = True


def line(words, seed, length_km=g.SHORT, level="mid"):
    return g.Line(words, length_km, level, seed)


# =============================================================================
# Realistic bursts from the channel model
# =============================================================================


def play(case, stream, announcements, profile_of, reads=None):
    """Every word of a burst stream under continuous input, with each
    announcement in the cycle of its word index, the first word at the
    earliest. reads maps a word index to registers read from there."""
    first = case.now
    for index, source in announcements:
        case.announce(profile_of[source], first + max(index, 0))
    reads = {} if reads is None else reads
    flags = []
    for index in range(len(stream.codes)):
        for address in reads.get(index, ()):
            case.read(address)
        case.word(stream.codes[index], int(stream.los[index]), int(stream.burst[index]))
        if stream.burst[index]:
            flags.append(case.now - 1)
    return flags


def four_transmitters_case(folder):
    case = BurstCase("burst_four_transmitters", line(60, 5100))
    transmitters = [channel.Transmitter(12.0, "nrz", 5, 0.0, 0.0, 27.0),
                    channel.Transmitter(4.0, "nrz", 3, 1.0, -2.0, 27.0),
                    channel.Transmitter(2.0, "pam4", 1, -1.0, 1.0, 30.0),
                    channel.Transmitter(8.0, "pam4", 2, 0.5, 0.0, 30.0)]
    profile_of = [5, 17, 33 % m.PROFILES, 62 % m.PROFILES]
    case.note("four profiles stored: NRZ L 5 and 3, PAM4 L 1 and 2")
    start(case, [dict(profile=profile_of[0]),
                 dict(profile=profile_of[1], memory=3),
                 dict(profile=profile_of[2], mode=m.MODE_PAM4, memory=1),
                 dict(profile=profile_of[3], mode=m.MODE_PAM4, memory=2)])
    case.streaming = False
    stream = channel.burst_stream(transmitters, [(0, 60), (1, 60), (2, 60), (3, 60), (0, 40)],
                                  guard_words=[40, 8, 8, 8, 8], seed=5101)
    case.note("bursts of the four transmitters, announced at the lead after each flag")
    flags = play(case, stream, stream.announcements(m.BURST_LEAD), profile_of)
    for flag in flags:
        case.expect_switch(flag, flag + m.FLAG_ARRIVAL, "in time")
    case.streaming = True
    for profile in profile_of:
        case.info(profile)
    case.probe((m.ADDR_STATUS, m.ADDR_IRQ_STATUS))
    return close_case(case, folder)


def close_case(case, folder, tail=8):
    """Registers read back with the next burst announced, then a snapshot
    of the burst counters."""
    case.settle()
    case.announce(A)
    case.steps(4)
    case.probe((m.ADDR_STATUS, m.ADDR_BURST_STATUS, m.ADDR_IRQ_STATUS))
    case.pulse(snapshot=1)
    case.settle()
    case.read(m.ADDR_MON_BURSTS)
    case.read(m.ADDR_MON_LATE_BURSTS)
    case.settle()
    case.stop(case.line.take(tail))
    return case.finish(folder), case


def save_reload_case(folder):
    """Two transmitters in turn with tracking on, each announced right after
    the previous flag, so every prefetch follows the previous save. The
    third burst reloads the table that the first one saved."""
    case = BurstCase("burst_save_reload", line(40, 5200))
    transmitters = [channel.Transmitter(12.0, "nrz", 5, 0.0, 0.0, 26.0),
                    channel.Transmitter(15.0, "nrz", 5, 0.5, 2.0, 26.0)]
    profile_of = [7, 40 % m.PROFILES]
    case.write(m.ADDR_TRACK_CTRL, g.track_ctrl(3, 24))
    start(case, [dict(profile=profile_of[0]), dict(profile=profile_of[1])], tracking=1)
    case.streaming = False
    stream = channel.burst_stream(transmitters, [(0, 72), (1, 72), (0, 72), (1, 60)],
                                  guard_words=[40, 4, 4, 4], seed=5201)
    case.note("early announcements, tracker commits in every burst")
    play(case, stream, stream.announcements(10 ** 6), profile_of)
    case.summary.append(switch_delays(case))
    case.streaming = True
    for profile in profile_of:
        case.info(profile)
    for pattern in (0, 9, 21, 42, 63):
        case.read(m.ADDR_ACTIVE_TABLE + 4 * pattern)
    saved = case.model.profiles[profile_of[0]]
    case.check(saved.valid and saved.table is not None
               and not np.array_equal(saved.table, m.reset_table()),
               "the first profile's save holds no tracker commit")
    return close_case(case, folder)


# =============================================================================
# Level fit
# =============================================================================


def level_fit_case(folder):
    """One transmitter's bursts at gains from -3 to +3 dB with offsets, all
    announced as one profile, so each switch after the first is served
    without a swap and every burst gets its own level fit."""
    case = BurstCase("burst_level_fit", line(40, 5300))
    steps = [(-3.0, -6.0), (-1.5, 3.0), (0.0, 0.0), (1.5, -3.0), (3.0, 6.0)]
    transmitters = [channel.Transmitter(12.0, "nrz", 5, gain, offset, 27.0)
                    for gain, offset in steps]
    profile = 11
    start(case, [dict(profile=profile)], ctrl=burst_ctrl(level=True, words=4))
    case.streaming = False
    schedule = [(index, 100) for index in range(len(steps))]
    stream = channel.burst_stream(transmitters, schedule, guard_words=[40] + [4] * 4, seed=5301)
    case.note("gain steps of -3, -1.5, 0, +1.5 and +3 dB, offsets -6 to +6 codes")
    first = case.now
    for index, start_word in enumerate(stream.starts):
        case.announce(profile, first + max(0, start_word - 38) if index == 0 else
                      first + stream.starts[index - 1] + 1)
    for index in range(len(stream.codes)):
        case.word(stream.codes[index], int(stream.los[index]), int(stream.burst[index]))
        if stream.burst[index] and index > 0:
            case.read(m.ADDR_BURST_FIT)
    case.streaming = True
    case.read(m.ADDR_BURST_FIT)
    case.info(profile)
    fits = [burst.level for burst in case.flag_bursts.values()]
    case.check(all(level is not None for level in fits), "a burst without a level result")
    return close_case(case, folder)


def split_words(high, low, count):
    codes = np.full(m.SAMPLES, 64 + low, dtype=np.uint8)
    codes[::2] = 64 + high
    return [codes] * count


def fit_gain_ends_case(folder):
    """Synthetic bursts whose deviation is far below and far above the
    profile's reference, so the gain clamps at 0.5 and at 2.0."""
    case = BurstCase("burst_fit_gain_ends", line(400, 5400))
    profile = 12
    start(case, [dict(profile=profile)], ctrl=burst_ctrl(level=True, words=4))
    for high, low in ((8, -8), (56, -56)):
        case.announce(profile)
        case.steps(m.PREFETCH_LAT + 4)
        case.note(f"burst of +{high} and {low} samples")
        case.word(split_words(high, low, 1)[0], burst=1)
        case.stream(split_words(high, low, 6))
        case.steps(m.FIT_BOUND)
        case.read(m.ADDR_BURST_FIT)
        case.read(m.ADDR_ACTIVE_TABLE + 4 * 5)
        case.steps(8)
    gains = [m.level_gain(burst.level[1], DEV_NRZ) for burst in case.flag_bursts.values()
             if burst.level is not None]
    case.summary.append(f"gains {gains}")
    return close_case(case, folder)



# =============================================================================
# Control cases on two stored profiles
# =============================================================================

A = 3
B = 9 % m.PROFILES
C = 20 % m.PROFILES


def two_profiles(case, distinct=False, ctrl=None, tracking=0, words=400, seed=0):
    """Profiles A and B stored valid, B with moved entries when distinct,
    which leaves host staging set until the first switch discards it."""
    if case.line is None:
        case.line = line(words, 5500 + seed)
    changes = swapped_entries(8, 5600 + seed) if distinct else ()
    start(case, [dict(profile=A), dict(profile=B, changes=changes)], ctrl, tracking)


def first_burst(case, profile, words, lead=m.PREFETCH_LAT + 4):
    case.announce(profile)
    case.steps(lead)
    flag = case.flag()
    case.steps(words - 1)
    return flag


def least_spacing_case(folder):
    """Flags BURST_SPACING apart with each announcement taken in or right
    after the previous flag's cycle, then one announcement exactly
    BURST_LEAD cycles before its flag, taken while a host LOAD holds the
    RAM port."""
    case = BurstCase("burst_least_spacing")
    two_profiles(case, words=700, seed=17)
    case.announce(A)
    case.steps(m.PREFETCH_LAT + 4)
    sequence = (A, B, A, B)
    flags = []
    for index, following in enumerate(sequence[1:] + (None,)):
        if following is not None and index % 2 == 0:
            case.announce(following)
        flags.append(case.flag())
        if following is None:
            break
        if index % 2 == 1:
            case.announce(following)
        if index == 0:
            case.pulse(staging_clear=1)
        case.note(f"flag {index + 2} at the least spacing")
        case.steps(m.BURST_SPACING - 1)
    case.note("host LOAD served in h, announcement in h - 1, flag BURST_LEAD after it")
    case.steps(m.COMMIT_BOUND + 2)
    access = case.now + 1
    case.write_in(access, m.ADDR_PROFILE_CMD, LOAD << m.PROFILE_CMD_OP | C)
    case.announce(A, access)
    case.steps(m.BURST_LEAD)
    flags.append(case.flag())
    case.steps(20)
    for flag in flags:
        case.expect_switch(flag, flag + m.FLAG_ARRIVAL, "in time")
    return close_case(case, folder)


def announce_in_flag_cycle_case(folder):
    case = BurstCase("burst_announce_in_flag_cycle")
    two_profiles(case, distinct=True, seed=1)
    case.announce(A)
    case.steps(m.PREFETCH_LAT + 4)
    case.note("flag of A with the announcement of B in its cycle")
    case.announce(B)
    first = case.flag()
    case.steps(4)
    case.read(m.ADDR_BURST_STATUS)
    case.steps(SPACING - 4)
    case.pulse(staging_clear=1)
    second = case.flag()
    case.steps(24)
    case.note("BURST_STATUS once the flag has taken the announcement")
    case.read(m.ADDR_BURST_STATUS)
    case.expect_switch(first, first + m.FLAG_ARRIVAL, "A")
    case.expect_switch(second, second + m.FLAG_ARRIVAL, "B")
    case.check(case.flag_bursts[second].profile == B, "second burst is not B")
    return close_case(case, folder)


def announce_queued_case(folder):
    case = BurstCase("burst_announce_queued")
    two_profiles(case, distinct=True, seed=2)
    case.note("A announced six cycles before its flag, so the switch is late")
    case.announce(A)
    case.steps(6)
    first = case.flag()
    case.steps(2)
    case.note("C, then B while the switch is pending: B is queued")
    case.announce(C)
    case.steps(3)
    case.announce(B)
    case.steps(4)
    case.probe((m.ADDR_BURST_STATUS, m.ADDR_STATUS))
    case.steps(2 * m.PREFETCH_LAT + m.SAVE_LAT)
    case.read(m.ADDR_BURST_STATUS)
    case.pulse(staging_clear=1)
    second = case.flag()
    case.steps(24)
    case.check(case.switch_cycle(first) > first + m.FLAG_ARRIVAL, "A was not late")
    case.expect_switch(second, second + m.FLAG_ARRIVAL, "queued B")
    case.summary.append(switch_delays(case))
    return close_case(case, folder)


def late_and_missing_case(folder):
    case = BurstCase("burst_late_and_missing")
    two_profiles(case, distinct=True, seed=3)
    case.note("late announcement of A")
    case.announce(A)
    case.steps(4)
    late = case.flag()
    case.steps(m.PREFETCH_LAT + 8)
    case.pulse(staging_clear=1)
    case.note("C, then B before the next flag: the prefetch restarts with B")
    case.announce(C)
    case.steps(10)
    case.announce(B)
    case.steps(4)
    case.read(m.ADDR_BURST_STATUS)
    case.steps(m.PREFETCH_LAT)
    restarted = case.flag()
    case.steps(30)
    case.note("a burst with no announcement")
    missing = case.flag()
    case.steps(20)
    case.check(case.switch_cycle(late) > late + m.FLAG_ARRIVAL, "A was not late")
    case.expect_switch(restarted, restarted + m.FLAG_ARRIVAL, "restarted prefetch")
    case.check(missing not in case.flag_bursts or case.flag_bursts[missing].profile is None,
               "the unannounced burst has a profile")
    case.summary.append(switch_delays(case))
    return close_case(case, folder)


def flag_in_drain_case(folder):
    case = BurstCase("burst_flag_in_drain")
    two_profiles(case, seed=4)
    first_burst(case, A, 50)
    case.announce(B)
    case.steps(m.PREFETCH_LAT + 4)
    case.note("host commit, then the flag of B in its drain")
    case.pulse(commit=1)
    case.settle()
    case.steps(10)
    flag = case.flag()
    case.probe((m.ADDR_STATUS,))
    case.steps(m.COMMIT_BOUND + 20)
    case.check(case.switch_cycle(flag) is not None and case.switch_cycle(flag) > flag + 2,
               "the switch did not wait for the drain")
    case.summary.append(switch_delays(case))
    return close_case(case, folder)


def commit_l_change_pending_case(folder):
    case = BurstCase("burst_commit_l_change_pending")
    two_profiles(case, seed=5)
    first_burst(case, A, 50)
    case.announce(B)
    case.steps(m.PREFETCH_LAT + 4)
    case.note("host commit, then COMMIT and L_CHANGE pending behind its drain")
    case.pulse(commit=1)
    case.write(m.ADDR_L_NEXT, 3)
    case.pulse(commit=1, l_change=1)
    case.read(m.ADDR_STATUS)
    case.settle()
    flag = case.flag()
    case.read(m.ADDR_STATUS)
    case.steps(m.COMMIT_BOUND + 30)
    case.probe((m.ADDR_STATUS, m.ADDR_ACTIVE_INFO, m.ADDR_IRQ_STATUS))
    case.steps(m.L_CHANGE_BOUND)
    case.read(m.ADDR_STATUS)
    case.summary.append(switch_delays(case))
    return close_case(case, folder)


def flag_in_change_case(folder, name, mode, memory):
    case = BurstCase(name)
    two_profiles(case, seed=6 + mode)
    first_burst(case, A, 50)
    case.announce(B)
    case.steps(m.PREFETCH_LAT + 4)
    case.note("change requested, then the flag of B before its swap")
    case.write(m.ADDR_L_NEXT, mode << 8 | memory)
    case.pulse(l_change=1)
    case.settle()
    case.steps(20)
    flag = case.flag()
    case.probe((m.ADDR_STATUS, m.ADDR_IRQ_STATUS))
    case.steps(m.L_CHANGE_BOUND)
    case.probe((m.ADDR_STATUS, m.ADDR_ACTIVE_INFO, m.ADDR_IRQ_STATUS))
    case.expect_switch(flag, flag + m.FLAG_ARRIVAL, "switch over the change")
    return close_case(case, folder)


def flag_in_fit_case(folder):
    case = BurstCase("burst_flag_in_fit")
    two_profiles(case, ctrl=burst_ctrl(level=True, words=4), seed=8)
    first_burst(case, A, 60)
    case.note("A again before the fit's swap: served without a swap, the fit ends")
    case.announce(A)
    case.steps(20)
    again = case.flag()
    case.read(m.ADDR_STATUS)
    case.announce(B)
    case.steps(50)
    case.note("B before the second fit's swap: the switch abandons it")
    other = case.flag()
    case.probe((m.ADDR_STATUS, m.ADDR_BURST_FIT))
    case.steps(m.FIT_BOUND)
    case.read(m.ADDR_BURST_FIT)
    case.expect_switch(again, again + m.FLAG_ARRIVAL, "same profile")
    case.expect_switch(other, other + m.FLAG_ARRIVAL, "over the fit")
    return close_case(case, folder)


def flag_in_load_case(folder, name="burst_flag_in_load", mode=m.MODE_NRZ, seed=5700):
    """A training run of A whose divide meets the flag of B, then a short
    burst of A in which the complete buffer's install request waits behind
    the switch's drain and is outranked by the next switch, and a burst of
    A in which the install is served after its switch's drain."""
    memory = m.L_MAX if mode == m.MODE_NRZ else m.PAM4_L_MAX
    if mode == m.MODE_NRZ:
        source = line(1500, seed, level="clean")
    else:
        import cases_pam4_modes as modes
        source = modes.pam4_line(1500, seed, level="clean")
    case = BurstCase(name, source)
    case.write(m.ADDR_TRAIN_COUNT, 8)
    start(case, [dict(profile=A, mode=mode, memory=memory), dict(profile=B, mode=mode, memory=memory)])
    first_burst(case, A, 20)
    case.note("training run of A up to its divide")
    case.pulse(retrain=1)
    case.settle()
    case.feed_until(lambda c: c.train_state() == m.TRAIN_LOAD, 300, "divide")
    complete = case.now + m.DIVIDE_CYCLES
    case.announce(B)
    case.steps(m.PREFETCH_LAT + 4)
    case.note("flag of B during the divide, which goes on")
    other = case.flag()
    case.probe((m.ADDR_STATUS, m.ADDR_TRAIN_STATUS))
    case.steps(complete - case.now - 24)
    case.read(m.ADDR_STATUS)
    case.announce(A)
    case.steps(m.PREFETCH_LAT + 4)

    case.note("A for 30 words: the install request waits behind the switch's drain")
    short = case.flag()
    case.announce(B)
    case.steps(10)
    case.probe((m.ADDR_STATUS, m.ADDR_TRAIN_STATUS))
    case.steps(19)
    case.note("flag of B in the drain, served before the install when the sequencer is idle")
    late = case.flag()
    case.steps(m.COMMIT_BOUND + 10)
    case.probe((m.ADDR_STATUS, m.ADDR_TRAIN_STATUS))
    case.announce(A)
    case.steps(m.PREFETCH_LAT + 4)
    case.note("A again: the install is served after its switch's drain")
    again = case.flag()
    case.steps(m.COMMIT_BOUND + 10)
    case.probe((m.ADDR_STATUS, m.ADDR_TRAIN_STATUS, m.ADDR_IRQ_STATUS, m.ADDR_BURST_STATUS))
    case.announce(B)
    case.steps(m.PREFETCH_LAT + 4)
    case.note("switch to B saves A valid")
    case.flag()
    case.steps(m.SAVE_LAT + 4)
    case.info(A)

    case.expect_switch(other, other + m.FLAG_ARRIVAL, "over the divide")
    case.expect_switch(short, short + m.FLAG_ARRIVAL, "short A")
    case.expect_switch(late, short + m.FLAG_ARRIVAL + m.COMMIT_BOUND, "B in the drain")
    case.expect_switch(again, again + m.FLAG_ARRIVAL, "A again")
    case.check(case.model.profiles[A].valid and case.model.profiles[A].table is not None,
               "A not saved valid after its install")
    return close_case(case, folder)


def flag_in_profile_op_case(folder):
    case = BurstCase("burst_flag_in_profile_op")
    two_profiles(case, seed=10)
    first_burst(case, A, 50)
    case.announce(B)
    case.steps(m.PREFETCH_LAT + 4)
    case.note("host LOAD of C, then the flag of B while it runs")
    case.profile_cmd(LOAD, C)
    case.settle()
    case.steps(10)
    flag = case.flag()
    case.probe((m.ADDR_STATUS,))
    case.steps(m.PROFILE_LOAD_LAST + m.COMMIT_BOUND)
    case.probe((m.ADDR_STATUS, m.ADDR_IRQ_STATUS, m.ADDR_SHADOW_INFO))
    case.check(case.switch_cycle(flag) is not None and case.switch_cycle(flag) > flag + 2,
               "the switch did not wait for the host LOAD")
    case.summary.append(switch_delays(case))
    return close_case(case, folder)


def staging_across_switch_case(folder):
    case = BurstCase("burst_staging_across_switch")
    two_profiles(case, seed=11)
    first_burst(case, A, 50)
    case.note("host LOAD of C starts staging")
    case.profile_op(LOAD, C)
    case.write(m.ADDR_SHADOW_TABLE + 4 * 3, m.table_write_data((100, -100)))
    case.settle()
    case.note("shadow writes while B is prefetched")
    case.announce(B)
    for pattern in (4, 5, 6):
        case.write(m.ADDR_SHADOW_TABLE + 4 * pattern, m.table_write_data((90 + pattern, -90)))
    case.read(m.ADDR_BURST_STATUS)
    case.settle()
    case.steps(m.PREFETCH_LAT)
    case.note("a shadow write completing in the switch cycle, one waiting in the drain")
    flag = case.now
    case.write_in(flag + m.FLAG_ARRIVAL, m.ADDR_SHADOW_TABLE + 4 * 7, m.table_write_data((77, 77)))
    case.flag()
    case.settle()
    case.read(m.ADDR_STATUS)
    case.pulse(staging_clear=1)
    case.write(m.ADDR_SHADOW_TABLE + 4 * 8, m.table_write_data((88, 88)))
    case.read(m.ADDR_STATUS)
    case.settle()
    case.probe((m.ADDR_STATUS, m.ADDR_IRQ_STATUS))
    case.read(m.ADDR_SHADOW_TABLE + 4 * 7)
    case.read(m.ADDR_SHADOW_TABLE + 4 * 8)
    case.expect_switch(flag, flag + m.FLAG_ARRIVAL, "over staging")
    return close_case(case, folder)


def profile_op_races_case(folder):
    case = BurstCase("burst_profile_op_races")
    two_profiles(case, seed=12)
    first_burst(case, A, 50)
    case.note("SET of C requested as B's prefetch starts: the prefetch goes first")
    case.announce(B)
    case.step()
    case.profile_cmd(SET, C, m.MODE_NRZ, 3)
    case.profile_cmd(SET, C, m.MODE_NRZ, 4, error=True)
    case.read(m.ADDR_STATUS)
    case.wait_profile_op()
    case.info(C)
    case.steps(10)
    case.note("flag of B, then a SAVE of C behind its save")
    flag = case.flag()
    case.write(m.ADDR_PROFILE_LEVEL, level_data(-5, 80))
    case.profile_cmd(SAVE, C)
    case.read(m.ADDR_STATUS)
    case.wait_profile_op()
    case.info(C)
    case.info(A)
    case.note("SET of the prefetch target before its switch: the prefetch restarts")
    case.announce(A)
    case.steps(4)
    case.profile_op(SET, A, m.MODE_NRZ, 4)
    case.read(m.ADDR_BURST_STATUS)
    case.steps(m.PREFETCH_LAT + 4)
    again = case.flag()
    case.steps(30)
    case.probe((m.ADDR_STATUS, m.ADDR_ACTIVE_INFO))
    case.expect_switch(flag, flag + m.FLAG_ARRIVAL, "B")
    case.summary.append(switch_delays(case))
    return close_case(case, folder)


def enable_clear_case(folder):
    case = BurstCase("burst_enable_clear")
    two_profiles(case, seed=13)
    first_burst(case, A, 50)
    ctrl = burst_ctrl()
    case.note("ENABLE cleared during the prefetch of B, set again")
    case.announce(B)
    case.steps(10)
    case.write(m.ADDR_BURST_CTRL, ctrl & ~BURST_ON)
    case.read(m.ADDR_BURST_STATUS)
    case.write(m.ADDR_BURST_CTRL, ctrl)
    case.settle()
    case.steps(m.PREFETCH_LAT)
    case.read(m.ADDR_BURST_STATUS)
    case.note("a flag after ENABLE rose again has no profile")
    case.flag()
    case.steps(10)
    case.note("ENABLE cleared with the switch of B pending")
    case.announce(B)
    case.steps(4)
    pending = case.flag()
    case.write_in(case.now + 3, m.ADDR_BURST_CTRL, ctrl & ~BURST_ON)
    case.steps(4)
    case.read(m.ADDR_STATUS)
    case.write(m.ADDR_BURST_CTRL, ctrl)
    case.settle()
    case.steps(m.PREFETCH_LAT + 4)
    case.note("ENABLE cleared after the switch of B is served: the save of A completes")
    case.announce(B)
    case.steps(m.PREFETCH_LAT + 4)
    served = case.flag()
    case.write_in(case.now + 2, m.ADDR_BURST_CTRL, ctrl & ~BURST_ON)
    case.steps(m.COMMIT_BOUND)
    case.info(A)
    case.probe((m.ADDR_STATUS, m.ADDR_BURST_STATUS))
    case.check(case.switch_cycle(pending) is None, "the dropped switch was served")
    case.expect_switch(served, served + m.FLAG_ARRIVAL, "before the clear")
    return close_case(case, folder)


def stamp_hold_limit_case(folder):
    case = BurstCase("burst_stamp_hold_limit")
    two_profiles(case, distinct=True, seed=14)
    first_burst(case, A, 20)
    case.pulse(staging_clear=1)
    flags = []
    for gap, profile in ((m.HOLD_MAX + 6, B), (m.HOLD_MAX, A), (1, B), (0, A)):
        case.note(f"{gap} idle cycles before the flag of {'A' if profile == A else 'B'}")
        case.announce(profile)
        case.steps(SPACING)
        for _ in range(gap):
            case.tick()
        flags.append(case.flag())
        case.steps(12)
    for flag in flags:
        case.expect_switch(flag, flag + m.FLAG_ARRIVAL, "stamp")
    return close_case(case, folder)


def los_stuck_case(folder):
    case = BurstCase("burst_los_stuck")
    case.write(m.ADDR_STUCK_WORDS, 4)
    case.write(m.ADDR_LOS_HOLDOFF, 6)
    two_profiles(case, seed=15)
    first_burst(case, A, 10)
    case.note("a LOS word in mid-burst")
    case.line_word(los=1)
    case.steps(10)
    case.note("a stuck ADC in mid-burst")
    railed = g.railed_word(0)
    case.stream([railed] * 6)
    case.steps(6)
    case.announce(B)
    case.steps(m.PREFETCH_LAT + 4)
    case.note("LOS words, then a flag on a railed word")
    case.line_word(los=1)
    case.line_word(los=1)
    case.word(railed, burst=1)
    case.stream([railed] * 3)
    case.steps(12)
    case.probe((m.ADDR_STATUS, m.ADDR_IRQ_STATUS))
    return close_case(case, folder)


def reset_mid_burst_case(folder):
    case = BurstCase("burst_reset_mid")
    two_profiles(case, seed=16)
    first_burst(case, A, 60)
    case.announce(B)
    case.steps(10)
    case.note("reset in mid-burst with a prefetch running, then BURST_CTRL first")
    case.tick(rst_n=0, valid=1, codes=next(case.line), burst=1)
    case.write_in(case.now + 1, m.ADDR_BURST_CTRL, burst_ctrl())
    case.tick()
    case.probe((m.ADDR_BURST_STATUS, m.ADDR_STATUS))
    case.info(A)
    case.pulse()
    case.settle()
    case.announce(A)
    case.steps(m.PREFETCH_LAT + 4)
    case.flag()
    case.steps(20)
    return close_case(case, folder)



def train_interleaved_case(folder):
    """A new transmitter N (profile C, never stored) trained over its own
    bursts, interleaved with bursts of the known transmitter A and with one
    late burst of N. Saves are off, so every prefetch starts at once."""
    case = BurstCase("burst_train_interleaved", line(1400, 5800, level="clean"))
    case.write(m.ADDR_TRAIN_COUNT, 48)
    start(case, [dict(profile=A)], ctrl=burst_ctrl(save=False))
    case.note("first burst of N, RETRAIN in it")
    first_burst(case, C, 4)
    case.pulse(retrain=1)
    case.settle()
    case.announce(A)
    case.steps(m.PREFETCH_LAT + 2)
    case.note("burst of A pauses the run")
    case.flag()
    case.read(m.ADDR_TRAIN_STATUS)
    case.announce(C)
    case.steps(m.PREFETCH_LAT + 2)
    case.note("late burst of N")
    case.flag()
    case.steps(3)
    case.announce(A)
    case.steps(m.PREFETCH_LAT + 2)
    case.read(m.ADDR_TRAIN_STATUS)
    case.flag()
    case.steps(30)
    case.announce(C)
    case.steps(4)
    case.note("last burst of N up to the load's unlock")
    case.flag()
    case.feed_until(lambda c: c.train_status().done == 1,
                    m.DIVIDE_CYCLES + 2 * m.INSTALL_BOUND, "load done")
    case.probe((m.ADDR_STATUS, m.ADDR_TRAIN_STATUS, m.ADDR_IRQ_STATUS))
    for pattern in (0, 21, 42, 63):
        case.read(m.ADDR_ACTIVE_TABLE + 4 * pattern)
    case.summary.append(switch_delays(case))
    return close_case(case, folder)

# =============================================================================
# Level fit on the preamble
# =============================================================================

LEVEL_WORDS = 16
PREAMBLE_WORDS = LEVEL_WORDS + 1
NOMINAL_WORDS = 160
# Under continuous input, with the switch in time and the sequencer idle from
# its copy, word N + FITTED_WORD is the first decoded with the fitted table.
FITTED_WORD = m.FLAG_ARRIVAL + m.COMMIT_BOUND + m.FIT_SWAP + 2 - (m.RELEASE_DELAY + 1)
FIT_SPACING = m.FLAG_ARRIVAL + m.COMMIT_BOUND + m.FIT_BOUND
LEVEL_FAIL = 1 << m.BURST_STATUS_LEVEL_FAIL
REFINED = 1 << m.BURST_STATUS_REFINED


def model_mode(transmitter):
    return m.MODE_PAM4 if transmitter.mode == "pam4" else m.MODE_NRZ


def corrected(codes):
    return m.correct_samples(codes, 0, 0, 63)[0]


def nominal_profile(transmitter, seed):
    """Table and references of a transmitter as the host stores them from
    an earlier burst at the nominal level: the table learned from the
    PRBS31 after the preamble, the references measured on the LEVEL_WORDS
    preamble words after the flagged word."""
    stream = channel.burst_stream([transmitter], [channel.Burst(0, NOMINAL_WORDS, 0.0, 0.0)],
                                  guard_words=1, preamble_words=PREAMBLE_WORDS, seed=seed,
                                  preamble=True, nominal_db=channel.NOMINAL_DB)
    first = stream.starts[0]
    codes = stream.codes[first:first + NOMINAL_WORDS]
    bits = stream.bits[first + PREAMBLE_WORDS:first + NOMINAL_WORDS].reshape(-1)
    level = m.level_measure([corrected(word) for word in codes[1:PREAMBLE_WORDS]])
    training = codes[PREAMBLE_WORDS:].reshape(-1)
    mode = model_mode(transmitter)
    table = m.reset_table(mode, transmitter.memory)
    used = 2 ** m.pattern_width(mode, transmitter.memory)
    if mode == m.MODE_PAM4:
        delay = alignment.PAM4_ALIGNMENT_DELAY[transmitter.length_km][transmitter.memory]
        table[:used] = learn_table.learn_pam4_table(bits, training, transmitter.memory, delay,
                                                    table[:used])
    else:
        delay = channel.ALIGNMENT_DELAY[transmitter.length_km][transmitter.memory]
        table[:used] = learn_table.learn_table(bits, training, transmitter.memory, delay,
                                               table[:used])
    return table, level


def nominal_spec(profile, transmitter, stored):
    """make_profile arguments that store a nominal profile."""
    table, level = stored
    mode = model_mode(transmitter)
    used = 2 ** m.pattern_width(mode, transmitter.memory)
    return dict(profile=profile, mode=mode, memory=transmitter.memory,
                changes=[(pattern, table[pattern]) for pattern in range(used)], level=level)


def check_fits(case, flags, stored, text):
    """Each burst is fitted from the stored table and references, and word
    N + FITTED_WORD is the first decoded with the fitted table."""
    table, (mean_ref, dev_ref) = stored
    words = {word.accept_cycle: word for word in case.model.words}
    gains = []
    for flag in flags:
        burst = case.flag_bursts[flag]
        case.check(burst.level is not None, f"{text}: burst at {flag} has no level result")
        if burst.level is None:
            continue
        mean, dev = burst.level
        gain = m.level_gain(dev, dev_ref)
        gains.append(gain)
        fitted = m.level_fit_table(table, mean, gain, mean_ref)
        first = next((cycle for cycle in sorted(words) if cycle >= flag
                      and words[cycle].burst is burst and words[cycle].bank is not None
                      and (words[cycle].bank.mean, words[cycle].bank.dev) == (mean, dev)), None)
        case.check(first == flag + FITTED_WORD,
                   f"{text}: first fitted word at {first}, expected {flag + FITTED_WORD}")
        if first is not None:
            case.check(np.array_equal(words[first].bank.entries, fitted),
                       f"{text}: word {first} is not decoded with the stored table fitted to it")
            case.check(np.array_equal(words[first - 1].bank.entries, table),
                       f"{text}: word {first - 1} is not decoded with the stored table")
    case.summary.append("gains " + " ".join(f"{gain / m.GAIN_ONE:.3f}" for gain in gains))


def fit_preamble_case(folder, name, fitted, other, seed):
    """Transmitter P stored at the nominal level, its bursts with the
    preamble starting on the flagged word's first symbol and in mid-word,
    and a short burst of Q between them, whose switch takes P's bank out.
    Only level fits change P's bank, so P is not saved, and both bursts are
    fitted from the stored table."""
    case = BurstCase(name, line(40, seed))
    p_profile, q_profile = 21, 46 % m.PROFILES
    stored = nominal_profile(fitted, seed + 1)
    start(case, [nominal_spec(p_profile, fitted, stored), dict(profile=q_profile)],
          ctrl=burst_ctrl(level=True, words=LEVEL_WORDS))
    case.streaming = False
    mid = 58 if fitted.mode == "pam4" else 57
    schedule = [channel.Burst(0, FIT_SPACING + 2, 2.0, 5.0),
                channel.Burst(1, 12),
                channel.Burst(0, FIT_SPACING, -2.5, -7.0, start=mid, end=90)]
    stream = channel.burst_stream([fitted, other], schedule, guard_words=[8, 4, 32],
                                  preamble_words=PREAMBLE_WORDS, seed=seed + 2, preamble=True,
                                  nominal_db=channel.NOMINAL_DB)
    profile_of = [p_profile, q_profile]
    case.announce(p_profile)
    case.steps(m.PREFETCH_LAT + 4)
    case.note("P from the first symbol at +2 dB and +5 codes, Q short, P from symbol "
              f"{mid} at -2.5 dB and -7 codes")
    reads = {start_word + 3: (m.ADDR_BURST_STATUS,) for start_word in stream.starts}
    for start_word in stream.starts[0::2]:
        reads[start_word + FITTED_WORD + 2] = (m.ADDR_BURST_FIT, m.ADDR_BURST_STATUS, m.ADDR_STATUS)
    reads[stream.starts[1] + 16] = (m.ADDR_BURST_STATUS,)
    flags = play(case, stream, stream.announcements(m.BURST_LEAD)[1:], profile_of, reads)
    case.streaming = True
    case.info(p_profile)
    for flag in flags:
        case.expect_switch(flag, flag + m.FLAG_ARRIVAL, "in time")
    check_fits(case, flags[0::2], stored, "P")
    case.check(case.flag_bursts[flags[1]].level is None, "the short burst of Q has a level")
    profile = case.model.profiles[p_profile]
    case.check(np.array_equal(profile.table, stored[0]) and (profile.mean, profile.dev) == stored[1],
               "P was saved although only level fits changed its bank")
    return close_case(case, folder)


def fit_los_window_case(folder):
    """A LOS word and a stuck word among the measured words end the
    measurement: no fit, and LEVEL_FAIL until the next flag."""
    case = BurstCase("burst_fit_los_window")
    case.write(m.ADDR_STUCK_WORDS, 2)
    two_profiles(case, ctrl=burst_ctrl(level=True, words=LEVEL_WORDS), seed=20)
    case.announce(A)
    case.steps(m.PREFETCH_LAT + 4)
    case.note("A with a LOS word as its fifth measured word")
    first = case.flag()
    case.steps(4)
    case.line_word(los=1)
    case.steps(4)
    case.probe((m.ADDR_BURST_STATUS, m.ADDR_STATUS))
    case.announce(B)
    case.steps(m.COMMIT_BOUND)
    case.note("B with railed words as its third and fourth measured words")
    second = case.flag()
    case.read(m.ADDR_BURST_STATUS)
    case.steps(1)
    railed = g.railed_word(127)
    case.stream([railed] * 2)
    case.steps(4)
    case.probe((m.ADDR_BURST_STATUS, m.ADDR_STATUS, m.ADDR_BURST_FIT))
    case.announce(A)
    case.steps(m.COMMIT_BOUND)
    case.note("A with a clean window, fitted")
    third = case.flag()
    case.read(m.ADDR_BURST_STATUS)
    case.steps(FIT_SPACING)
    case.probe((m.ADDR_BURST_STATUS, m.ADDR_BURST_FIT))
    for flag in (first, second, third):
        case.expect_switch(flag, flag + m.FLAG_ARRIVAL, "in time")
    case.check(case.flag_bursts[first].level is None and case.flag_bursts[second].level is None,
               "an ended measurement gave a level")
    case.check(case.flag_bursts[third].level is not None, "the clean window gave no level")
    return close_case(case, folder)


def short_bursts_case(folder):
    """Bursts of A shorter than the window: K words then a LOS guard word
    ends the measurement, a next flag among the measured words drops it
    without LEVEL_FAIL, and K + 1 words give a fit."""
    case = BurstCase("burst_short")
    two_profiles(case, ctrl=burst_ctrl(level=True, words=LEVEL_WORDS), seed=21)
    flags = []
    for words, guard in ((8, 4), (LEVEL_WORDS, 4), (10, 0), (LEVEL_WORDS + 1, 4)):
        case.announce(A)
        case.steps(m.PREFETCH_LAT + 4 if not flags else 2)
        case.note(f"A for {words} words, then {guard} LOS words")
        flags.append(case.flag())
        case.steps(words - 1)
        for _ in range(guard):
            case.line_word(los=1)
        if guard:
            case.steps(2)
            case.probe((m.ADDR_BURST_STATUS, m.ADDR_STATUS))
    case.steps(FIT_SPACING)
    case.probe((m.ADDR_BURST_STATUS, m.ADDR_BURST_FIT))
    case.expect_switch(flags[0], flags[0] + m.FLAG_ARRIVAL, "first")
    for flag in flags[1:]:
        case.check(case.flag_bursts[flag].no_swap, f"flag at {flag} swapped")
    levels = [case.flag_bursts[flag].level for flag in flags]
    case.check(all(level is None for level in levels[:3]) and levels[3] is not None,
               f"levels {levels}")
    return close_case(case, folder)


def level_ctrl_case(folder):
    """LEVEL_WORDS written in a flagged word's accept cycle and during its
    measurement acts from the next flag, and LEVEL is read in the done
    cycle. A is active before the first of these flags, so each is served
    without a swap and a fit is served in its done cycle."""
    case = BurstCase("burst_level_ctrl")
    two_profiles(case, ctrl=burst_ctrl(level=False, words=LEVEL_WORDS), seed=22)
    case.announce(A)
    case.steps(m.PREFETCH_LAT + 4)
    case.flag()
    case.announce(A)
    case.write(m.ADDR_BURST_CTRL, burst_ctrl(level=True, words=LEVEL_WORDS))
    case.steps(m.COMMIT_BOUND)
    case.settle()

    case.note("LEVEL_WORDS 4 written in the flagged word's accept cycle and after it")
    accept = case.now + 2
    case.write_in(accept, m.ADDR_BURST_CTRL, burst_ctrl(level=True, words=4))
    case.steps(2)
    first = case.flag()
    case.write(m.ADDR_BURST_CTRL, burst_ctrl(level=True, words=4))
    done = first + LEVEL_WORDS + m.LEVEL_DELAY
    case.settle()
    case.read_in(done - 1, m.ADDR_STATUS)
    case.read_in(done + 1, m.ADDR_STATUS)
    case.steps(m.FIT_SWAP + LEVEL_WORDS + 12 - (case.now - first))
    case.announce(A)
    case.steps(4)

    case.note("LEVEL cleared before the done cycle of a measurement of 4 words")
    second = case.flag()
    done = second + 4 + m.LEVEL_DELAY
    case.write_in(done - 1, m.ADDR_BURST_CTRL, burst_ctrl(level=False, words=4))
    case.read_in(done + 1, m.ADDR_STATUS)
    case.steps(m.COMMIT_BOUND)
    case.announce(A)
    case.steps(4)

    case.note("LEVEL set before the done cycle")
    third = case.flag()
    done = third + 4 + m.LEVEL_DELAY
    case.write_in(done - 1, m.ADDR_BURST_CTRL, burst_ctrl(level=True, words=4))
    case.read_in(done + 1, m.ADDR_STATUS)
    case.steps(m.FIT_BOUND + 4)
    case.read(m.ADDR_BURST_FIT)
    fits = [(burst.level, burst.level_on) for burst in
            (case.flag_bursts[first], case.flag_bursts[second], case.flag_bursts[third])]
    case.check([on for _, on in fits] == [True, False, True], f"LEVEL at done {fits}")
    case.check(all(case.flag_bursts[flag].no_swap for flag in (first, second, third)),
               "a flag of A swapped")
    return close_case(case, folder)


def fit_not_saved_case(folder):
    """A burst of A with a level fit and nothing else: the switch to B does
    not save A, and PROFILE_INFO and a LOAD read A's stored table and
    references back."""
    case = BurstCase("burst_fit_not_saved")
    two_profiles(case, distinct=True, ctrl=burst_ctrl(level=True, words=LEVEL_WORDS), words=700,
                 seed=23)
    case.announce(A)
    case.steps(m.PREFETCH_LAT + 4)
    flag = case.flag()
    case.steps(FIT_SPACING - 1)
    case.probe((m.ADDR_BURST_STATUS, m.ADDR_BURST_FIT, m.ADDR_ACTIVE_TABLE + 4 * 12))
    case.announce(B)
    case.steps(m.PREFETCH_LAT + 4)
    case.note("switch to B, no save of A")
    other = case.flag()
    case.steps(m.COMMIT_BOUND)
    case.info(A)
    case.pulse(staging_clear=1)
    case.profile_op(LOAD, A)
    for pattern in (0, 12, 33, 63):
        case.read(m.ADDR_SHADOW_TABLE + 4 * pattern)
    case.read(m.ADDR_SHADOW_INFO)
    case.pulse(staging_clear=1)
    case.expect_switch(flag, flag + m.FLAG_ARRIVAL, "A")
    case.expect_switch(other, other + m.FLAG_ARRIVAL, "B")
    fitted = case.flag_bursts[flag].level
    profile = case.model.profiles[A]
    case.check(fitted is not None and (profile.mean, profile.dev) == (0, DEV_NRZ)
               and np.array_equal(profile.table, m.reset_table()),
               "A was saved although only a level fit changed its bank")
    return close_case(case, folder)


def track_saved_case(folder):
    """A burst of A with a level fit and then a tracker commit, which sets
    the refined bit: the switch to B saves A's fitted and tracked table with
    the fit's references."""
    case = BurstCase("burst_track_saved", line(900, 5524, level="clean"))
    case.write(m.ADDR_TRACK_CTRL, g.track_ctrl(3, 16))
    two_profiles(case, ctrl=burst_ctrl(level=True, words=LEVEL_WORDS), tracking=1, seed=24)
    case.announce(A)
    case.steps(m.PREFETCH_LAT + 4)
    flag = case.flag()
    case.note("fit, then tracker commits after it")
    case.steps(FIT_SPACING)
    case.feed_until(lambda c: c.peek(m.ADDR_BURST_STATUS) & REFINED, 200, "tracker commit")
    case.read(m.ADDR_BURST_STATUS)
    case.tracking = 0
    case.pulse()
    case.settle()
    case.feed_until(lambda c: not c.status_bit(m.STATUS_BUSY), 100, "unlock")
    case.steps(4)
    case.announce(B)
    case.steps(m.PREFETCH_LAT + 4)
    case.note("switch to B saves A")
    other = case.flag()
    case.read(m.ADDR_BURST_STATUS)
    case.steps(m.SAVE_LAT + 4)
    case.info(A)
    case.pulse(staging_clear=1)
    case.profile_op(LOAD, A)
    for pattern in (0, 12, 33, 63):
        case.read(m.ADDR_SHADOW_TABLE + 4 * pattern)
    case.read(m.ADDR_SHADOW_INFO)
    case.pulse(staging_clear=1)
    case.expect_switch(flag, flag + m.FLAG_ARRIVAL, "A")
    case.expect_switch(other, other + m.FLAG_ARRIVAL, "B")
    level = case.flag_bursts[flag].level
    profile = case.model.profiles[A]
    case.check(level is not None and profile.valid and (profile.mean, profile.dev) == level,
               f"A saved with references {(profile.mean, profile.dev)}, fit {level}")
    if level is not None:
        fit = m.level_fit_table(m.reset_table(), level[0], m.level_gain(level[1], DEV_NRZ), 0)
        case.check(profile.table is not None and not np.array_equal(profile.table, fit),
                   "A's saved table holds no tracker commit")
    return close_case(case, folder)


def enable_clear_at_flag_case(folder):
    """ENABLE cleared by writes whose access cycle is one before, the same
    as, one after and two after a flagged word's accept cycle. The flag
    acts in all but the first. It arrives two cycles after the write in the
    second and has no profile, one cycle after it in the third and fourth,
    where it still finds its announcement and is switched only when the
    switch is ready, and in the write's cycle in the last."""
    case = BurstCase("burst_enable_clear_at_flag")
    two_profiles(case, ctrl=burst_ctrl(level=True, words=4), seed=25)
    ctrl = burst_ctrl(level=True, words=4)
    flags = []
    for offset, profile, lead in ((-1, A, m.COMMIT_BOUND), (0, B, m.COMMIT_BOUND), (1, B, 4),
                                  (1, B, m.COMMIT_BOUND), (2, A, m.COMMIT_BOUND)):
        case.announce(profile)
        case.steps(lead)
        case.settle()
        case.note(f"ENABLE cleared {offset:+d} cycles from the flagged word's accept cycle, "
                  f"announced {lead} cycles before")
        accept = case.now + 2
        case.write_in(accept + offset, m.ADDR_BURST_CTRL, ctrl & ~BURST_ON)
        case.steps(2)
        flags.append(case.flag())
        case.steps(3)
        case.probe((m.ADDR_BURST_STATUS, m.ADDR_STATUS))
        case.write(m.ADDR_BURST_CTRL, ctrl)
        case.settle()
    case.steps(m.COMMIT_BOUND)
    words = {word.accept_cycle: word for word in case.model.words}
    case.check([words[flag].flagged for flag in flags] == [False, True, True, True, True],
               "a flag acted with ENABLE clear at its acceptance, or did not act with it set")
    case.check([words[flag].burst.profile for flag in flags[1:]] == [None, B, B, A],
               "a flag two cycles after the clearing write has a profile, or one before it none")
    case.expect_switch(flags[2], None, "flag in w + 1 whose prefetch is not complete")
    case.expect_switch(flags[3], flags[3] + m.FLAG_ARRIVAL, "flag in w + 1")
    case.expect_switch(flags[4], flags[4] + m.FLAG_ARRIVAL, "flag in w")
    return close_case(case, folder)


def switch_acting_flag_case(folder):
    """The switch cycle of the acting flag under continuous input, after a
    predecessor released at the hold limit and in the cycle after it, with
    BURST_STATUS and STATUS read in the arrival cycle and the one after,
    then flags of B on two consecutive words, the second announced with the
    first and served without a swap."""
    case = BurstCase("burst_switch_acting_flag")
    two_profiles(case, distinct=True, words=800, seed=26)
    first_burst(case, A, 20)
    case.pulse(staging_clear=1)
    case.settle()
    flags = []
    variants = ((0, B, m.ADDR_STATUS, 0), (0, A, m.ADDR_BURST_STATUS, 1),
                (m.HOLD_MAX + 1, B, m.ADDR_BURST_STATUS, 0), (m.HOLD_MAX + 2, A, m.ADDR_STATUS, 1),
                (m.HOLD_MAX - 1, B, m.ADDR_BURST_STATUS, 1))
    for gap, profile, first_read, offset in variants:
        case.note(f"{gap} idle cycles before the flag of {'A' if profile == A else 'B'}")
        case.announce(profile)
        case.steps(SPACING)
        case.settle()
        for _ in range(gap):
            case.tick()
        arrival = case.now + m.FLAG_ARRIVAL
        second_read = m.ADDR_STATUS + m.ADDR_BURST_STATUS - first_read
        case.read_in(arrival + offset, first_read)
        case.read_in(arrival + offset + 2, second_read)
        flags.append(case.flag())
        case.steps(12)
    case.note("flags of B on consecutive words, the second announced with the first")
    case.announce(B)
    case.steps(SPACING)
    case.announce(B)
    flags += [case.flag(), case.flag()]
    case.read(m.ADDR_BURST_STATUS)
    case.steps(m.COMMIT_BOUND)
    for flag in flags:
        case.expect_switch(flag, flag + m.FLAG_ARRIVAL, "acting flag")
    case.check(case.flag_bursts[flags[-1]].no_swap, "the second consecutive flag swapped")
    case.summary.append(switch_delays(case))
    return close_case(case, folder)


BUILDERS = [four_transmitters_case, save_reload_case, level_fit_case, fit_gain_ends_case,
            announce_in_flag_cycle_case, announce_queued_case, late_and_missing_case,
            least_spacing_case, flag_in_drain_case, commit_l_change_pending_case,
            lambda f: flag_in_change_case(f, "burst_flag_in_l_change", m.MODE_NRZ, 3),
            lambda f: flag_in_change_case(f, "burst_flag_in_mode_change", m.MODE_PAM4, 2),
            flag_in_fit_case, flag_in_load_case,
            lambda f: flag_in_load_case(f, "burst_flag_in_load_pam4", m.MODE_PAM4, 5750),
            flag_in_profile_op_case,
            staging_across_switch_case, profile_op_races_case, enable_clear_case,
            stamp_hold_limit_case, los_stuck_case, reset_mid_burst_case,
            train_interleaved_case,
            lambda f: fit_preamble_case(f, "burst_fit_preamble_nrz",
                                        channel.Transmitter(12.0, "nrz", 5, 0.0, 0.0, 27.0),
                                        channel.Transmitter(15.0, "nrz", 5, 0.0, 0.0, 27.0), 5900),
            lambda f: fit_preamble_case(f, "burst_fit_preamble_pam4",
                                        channel.Transmitter(12.0, "pam4", 2, 0.0, 0.0, 30.0),
                                        channel.Transmitter(15.0, "nrz", 5, 0.0, 0.0, 27.0), 5950),
            fit_los_window_case, short_bursts_case, level_ctrl_case, fit_not_saved_case,
            track_saved_case, enable_clear_at_flag_case, switch_acting_flag_case]
