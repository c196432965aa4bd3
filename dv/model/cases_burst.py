# =============================================================================
# cases_burst.py : top-level burst mode cases from the reference model
# =============================================================================

import numpy as np

import channel
import gen_cases as g
import eru_model as m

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


def play(case, stream, announcements, profile_of):
    """Every word of a burst stream under continuous input, with each
    announcement in the cycle of its word index, the first word at the
    earliest."""
    first = case.now
    for index, source in announcements:
        case.announce(profile_of[source], first + max(index, 0))
    flags = []
    for index in range(len(stream.codes)):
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


def flag_in_load_case(folder):
    case = BurstCase("burst_flag_in_load", line(700, 5700, level="clean"))
    case.write(m.ADDR_TRAIN_COUNT, 8)
    two_profiles(case, seed=9)
    first_burst(case, A, 50)
    case.note("training run of A up to its load")
    case.pulse(retrain=1)
    case.settle()
    case.announce(B)
    case.feed_until(lambda c: c.train_state() == m.TRAIN_LOAD, 300, "load request")
    case.feed_until(lambda c: c.status_bit(m.STATUS_BUSY) == 1, 100, "load serve")
    case.steps(30)
    case.note("flag of B during the load's writes")
    other = case.flag()
    case.probe((m.ADDR_STATUS, m.ADDR_TRAIN_STATUS))
    case.steps(m.COMMIT_BOUND + 10)
    case.probe((m.ADDR_STATUS, m.ADDR_TRAIN_STATUS))
    case.announce(A)
    case.steps(m.PREFETCH_LAT + 4)
    case.note("A again: the load is requested again")
    case.flag()
    case.steps(m.COMMIT_BOUND + 10)
    case.probe((m.ADDR_STATUS, m.ADDR_TRAIN_STATUS))
    case.expect_switch(other, other + m.FLAG_ARRIVAL, "over the load")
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
    case.feed_until(lambda c: c.train_status().done == 1, 2 * m.LOAD_BOUND, "load done")
    case.probe((m.ADDR_STATUS, m.ADDR_TRAIN_STATUS, m.ADDR_IRQ_STATUS))
    for pattern in (0, 21, 42, 63):
        case.read(m.ADDR_ACTIVE_TABLE + 4 * pattern)
    case.summary.append(switch_delays(case))
    return close_case(case, folder)

BUILDERS = [four_transmitters_case, save_reload_case, level_fit_case, fit_gain_ends_case,
            announce_in_flag_cycle_case, announce_queued_case, late_and_missing_case,
            least_spacing_case, flag_in_drain_case, commit_l_change_pending_case,
            lambda f: flag_in_change_case(f, "burst_flag_in_l_change", m.MODE_NRZ, 3),
            lambda f: flag_in_change_case(f, "burst_flag_in_mode_change", m.MODE_PAM4, 2),
            flag_in_fit_case, flag_in_load_case, flag_in_profile_op_case,
            staging_across_switch_case, profile_op_races_case, enable_clear_case,
            stamp_hold_limit_case, los_stuck_case, reset_mid_burst_case,
            train_interleaved_case]
