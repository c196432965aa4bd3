# =============================================================================
# cases_burst_queue_more.py : announcement queue, releases and switch waits
# =============================================================================

import cases_burst as burst
import cases_burst_switch as switch
import eru_model as m

A              = burst.A
B              = burst.B
C              = burst.C
LOAD           = burst.LOAD
SAVE           = burst.SAVE
SET            = burst.SET
QUEUED         = 1 << m.BURST_STATUS_QUEUED
PREFETCH_MASK  = 0x3F << m.BURST_STATUS_PREFETCH | 1 << m.BURST_STATUS_PREFETCH_HELD
NEXT_MASK      = 0x3F << m.BURST_STATUS_NEXT | 1 << m.BURST_STATUS_ANNOUNCED
DONE           = 1 << m.BURST_STATUS_PREFETCH_DONE
LOAD_PORT_END  = m.PROFILE_LOAD_RAM
LOAD_END       = m.PROFILE_LOAD_LAST
SAVE_END       = m.PROFILE_SAVE_LAST
SET_END        = m.PROFILE_SET_LAST
LATE_BOUND     = 2 * m.PROFILE_ROWS + m.PREFETCH_LAT + m.D_DRAIN
NO_SAVE        = burst.burst_ctrl(save=False)
# profiles that are never stored, so a prefetch reads the reset table
SPARE          = tuple(range(40, 56)) if m.PROFILES > 56 else ()

read_at = switch.read_at
check_reads = switch.check_reads

# =============================================================================
# Helpers
# =============================================================================


def until(case, cycle):
    if case.now > cycle:
        raise RuntimeError(f"{case.name}: cycle {cycle} has passed")
    while case.now < cycle:
        case.step()


def flag_at(case, arrival):
    """Flagged line word whose flag arrives in the given cycle. Returns its
    accept cycle."""
    until(case, arrival - m.FLAG_ARRIVAL)
    return case.flag()


def announce_at(case, profile, arrival):
    taken = arrival - m.ANNOUNCE_DELAY
    if taken < case.now or taken in case.announcements:
        raise RuntimeError(f"{case.name}: no announcement can be taken in {taken}")
    case.announce(profile, taken)


def expect_read(case, reads, cycle, value, mask, text):
    reads.append((read_at(case, cycle, m.ADDR_BURST_STATUS), value, mask, text))


def target(profile):
    return profile << m.BURST_STATUS_PREFETCH | 1 << m.BURST_STATUS_PREFETCH_HELD


def announced(profile):
    return profile << m.BURST_STATUS_NEXT | 1 << m.BURST_STATUS_ANNOUNCED


def check_serve(case, kind, cycle):
    """Steps through the given cycle and checks that the model served an
    operation of the kind there."""
    until(case, cycle + 1)
    operation = case.model.operation
    case.check(operation is not None and operation.kind == kind and operation.serve == cycle,
               f"{kind} not served in {cycle}")


def idle(case):
    case.settle()
    case.feed_until(lambda c: not c.status_bit(m.STATUS_BUSY)
                    and not c.status_bit(m.STATUS_PEND_PROFILE), 4 * m.COMMIT_BOUND, "unlock")


def ready_other(case, profile):
    """Announcement of profile, prefetched and complete, with the sequencer
    idle."""
    case.announce(profile)
    case.steps(m.PREFETCH_LAT + 4)
    idle(case)
    prefetch = case.model.prefetch
    if prefetch is None or prefetch.profile != profile or not prefetch.complete(case.now):
        raise RuntimeError(f"{case.name}: prefetch of {profile} not complete in {case.now}")


def start_two(case, ctrl=None, words=30):
    """A and B stored with distinct tables, A active after a switch in time
    that discards the staging of the stores."""
    burst.two_profiles(case, distinct=True, ctrl=ctrl)
    first = burst.first_burst(case, A, words)
    case.pulse(staging_clear=1)
    idle(case)
    return first


def late_by(case, flag):
    served = case.switch_cycle(flag)
    return None if served is None else served - flag - m.FLAG_ARRIVAL


# =============================================================================
# Longest late switch
# =============================================================================


def bound_case(folder, name, delay, seed, length=700):
    """Flag F1 of the active profile arrives in h, when a host LOAD of C is
    served, together with an announcement of B, which waits in the queue
    behind F1 and is released in h + 1. F2 of B arrives in h + 1 and takes
    it, and its prefetch waits for the LOAD's RAM reads, so it starts in
    h + 2 PROFILE_ROWS and is complete from h + 2 PROFILE_ROWS + PREFETCH_LAT.
    A host commit reaches the sequencer delay cycles after the cycle before
    that. At delay 0 the commit is served and the switch waits for its drain,
    which gives the longest wait of a late switch. At delay 1 the switch is
    ready first and cancels the commit (Section 15.11, bound of a late
    switch, and Section 15.4, a pending host commit cancelled)."""
    case = burst.BurstCase(name, burst.line(length, seed))
    first = start_two(case)
    ready_other(case, A)

    case.note("LOAD of C in h, F1 of A and the announcement of B arrive in h")
    load = case.now + 4
    case.write_in(load - 1, m.ADDR_PROFILE_CMD,
                  LOAD << m.PROFILE_CMD_OP | m.L_MAX << m.PROFILE_CMD_L | C)
    announce_at(case, B, load)
    one = flag_at(case, load)
    two = flag_at(case, load + 1)
    start = load + LOAD_PORT_END + 1
    complete = start + m.PREFETCH_LAT
    commit = complete - 1 + delay
    reads = []
    expect_read(case, reads, load + 1, QUEUED, QUEUED, "release cycle h + 1")
    expect_read(case, reads, load + 3, target(B), QUEUED | PREFETCH_MASK, "B waits for the LOAD")
    case.pulse_in(commit - 1, commit=1)
    check_serve(case, "profile", load)
    case.check(case.switch_cycle(one) == load and case.flag_bursts[one].no_swap,
               "F1 not served without a swap in its arrival cycle")

    switch = commit + m.COMMIT_BOUND if delay == 0 else complete
    read_at(case, switch + 1, m.ADDR_STATUS)
    read_at(case, switch + 3, m.ADDR_STATUS)
    expect_read(case, reads, switch + 5, B | 1 << m.BURST_STATUS_ACTIVE_HELD,
                0x3F | 1 << m.BURST_STATUS_ACTIVE_HELD, "B active after the switch")
    until(case, start + 1)
    prefetch = case.model.prefetch
    case.check(prefetch is not None and prefetch.profile == B and prefetch.start == start,
               f"prefetch of B does not start in {start}")
    if delay == 0:
        check_serve(case, "commit", commit)
    else:
        check_serve(case, "switch", switch)
        case.check(not case.model.pending["commit"], "the commit survived the switch")
    until(case, switch + m.COMMIT_BOUND + 4)
    case.probe((m.ADDR_STATUS, m.ADDR_IRQ_STATUS))

    words, _ = burst.close_case(case, folder)
    case.expect_switch(first, first + m.FLAG_ARRIVAL, "first burst")
    case.expect_switch(two, switch, "F2")
    wait = late_by(case, two)
    case.summary.append(f"LOAD {load}, F2 arrival {load + 1}, prefetch complete {complete}, "
                        f"commit request {commit}, switch {case.switch_cycle(two)} ({wait} late)")
    if delay == 0:
        case.check(wait == LATE_BOUND, f"F2 served {wait} cycles late, not {LATE_BOUND}")
    check_reads(case, reads)
    return words, case


def bound_exact_case(folder):
    return bound_case(folder, "burst_queue_bound_exact", 0, 8100)


def bound_beyond_case(folder):
    return bound_case(folder, "burst_queue_bound_beyond", 1, 8110)


# =============================================================================
# Three queue releases in a row
# =============================================================================


def triple_release_case(folder):
    """Flag X of B waits for its prefetch and is served in s, with a second
    announcement of B queued behind it. Flags Y and Z arrive in s + 1 and
    s + 2, each taking the announcement released in its own cycle, so each
    is of the active profile and served without a swap. An announcement of
    B arrives with Y and one of C with Z, so each is queued behind a switch
    served in its arrival cycle and released in the next. The prefetch of C
    starts in s + 3 and is complete from s + 3 + PREFETCH_LAT, and flag W of
    C arriving in s + 42, after X's drain, is in time (Section 15.3, queue
    release in s + 1, and Section 15.13, QUEUED up to s + 1)."""
    case = burst.BurstCase("burst_queue_triple_release", burst.line(400, 8200))
    first = start_two(case)

    case.note("announcement of B, flag X two cycles after its arrival")
    arrival = case.now + 4
    announce_at(case, B, arrival)
    x = flag_at(case, arrival + 2)
    announce_at(case, B, case.now + 4)
    switch = arrival + m.PREFETCH_LAT
    reads = []
    expect_read(case, reads, switch - 2, QUEUED | announced(B) | target(B),
                QUEUED | NEXT_MASK | PREFETCH_MASK, "queued behind X")
    expect_read(case, reads, switch + 1, QUEUED, QUEUED, "QUEUED in s + 1")
    expect_read(case, reads, switch + 3, QUEUED | announced(C), QUEUED | NEXT_MASK,
                "C queued behind Z, QUEUED in s + 3")
    expect_read(case, reads, switch + 5, announced(C) | target(C),
                QUEUED | NEXT_MASK | PREFETCH_MASK, "C prefetched from s + 3")
    announce_at(case, B, switch + 1)
    announce_at(case, C, switch + 2)
    y = flag_at(case, switch + 1)
    z = flag_at(case, switch + 2)
    complete = switch + 3 + m.PREFETCH_LAT
    expect_read(case, reads, complete, target(C) | DONE, PREFETCH_MASK | DONE,
                "C's prefetch complete in s + 3 + PREFETCH_LAT")
    until(case, switch + 4)
    prefetch = case.model.prefetch
    case.check(prefetch is not None and prefetch.profile == C and prefetch.start == switch + 3,
               f"prefetch of C does not start in {switch + 3}")
    case.note("flag W of C in the first cycle after X's drain")
    w = flag_at(case, switch + m.COMMIT_BOUND)
    case.steps(m.COMMIT_BOUND)
    case.probe((m.ADDR_STATUS, m.ADDR_IRQ_STATUS))

    words, _ = burst.close_case(case, folder)
    case.expect_switch(first, first + m.FLAG_ARRIVAL, "first burst")
    case.expect_switch(x, switch, "X")
    for flag, served, text in ((y, switch + 1, "Y"), (z, switch + 2, "Z")):
        case.expect_switch(flag, served, text)
        case.check(case.flag_bursts[flag].no_swap, f"{text} swapped")
        case.check(case.flag_bursts[flag].profile == B, f"{text} is not of B")
    case.expect_switch(w, switch + m.COMMIT_BOUND, "W")
    case.check(case.flag_bursts[w].profile == C, "W is not of C")
    case.summary.append(f"X served {switch}, Y {switch + 1}, Z {switch + 2}, "
                        f"W {case.switch_cycle(w)}")
    check_reads(case, reads)
    return words, case


# =============================================================================
# Announcements two cycles either side of a flag and of a serve
# =============================================================================


def announce_offsets_case(folder):
    """One round for each offset d from -2 to 2. Flag F of a spare profile
    Y is late, because Y arrives four cycles before F. An announcement of a
    spare profile Z arrives in f + d, so with d < 0 it is F's profile and
    restarts the prefetch, and otherwise it waits in the queue. An
    announcement of W (A or B, whichever is not active) arrives in s + d for
    F's serve cycle s. Up to d = 0 it is queued and released in s + 1, at
    d = 1 it follows the release of Z in s + 1, and at d = 2 it restarts the
    prefetch in s + 2. BURST_STATUS read in s + 35 shows whether W's
    prefetch is complete, which it is from s + 35 when it started in s + 1
    and not yet when it started in s + 2. Flag G of W arrives in s + 42,
    the first cycle after F's drain (Sections 15.2, 15.3 and 15.12)."""
    case = burst.BurstCase("burst_queue_announce_offsets", burst.line(1000, 8300))
    first = start_two(case, ctrl=NO_SAVE)
    active, other = A, B
    rounds = []
    reads = []
    spare = iter(SPARE)
    for offset in (-2, -1, 0, 1, 2):
        y, z = next(spare), next(spare)
        f = case.now + 8
        case.note(f"round d = {offset}: Y {y} in f - 4, Z {z} in f + d, W {other} in s + d")
        announce_at(case, y, f - 4)
        announce_at(case, z, f + offset)
        flag = flag_at(case, f)
        if offset < 0:
            profile, switch = z, f + offset + m.PREFETCH_LAT
        else:
            profile, switch = y, f - 4 + m.PREFETCH_LAT
            expect_read(case, reads, f + 3, QUEUED | announced(z), QUEUED | NEXT_MASK,
                        f"Z queued behind F, d = {offset}")
        announce_at(case, other, switch + offset)
        start = switch + max(1, offset)
        shown = other if offset <= 0 else z
        expect_read(case, reads, switch + 1, QUEUED | announced(shown), QUEUED | NEXT_MASK,
                    f"QUEUED in s + 1, d = {offset}")
        expect_read(case, reads, switch + 3, announced(other) | target(other),
                    QUEUED | NEXT_MASK | PREFETCH_MASK, f"W prefetched, d = {offset}")
        probe = switch + m.PREFETCH_LAT + 1
        expect_read(case, reads, probe,
                    target(other) | int(probe >= start + m.PREFETCH_LAT) << m.BURST_STATUS_PREFETCH_DONE,
                    PREFETCH_MASK | DONE, f"W's prefetch in s + 35, d = {offset}")
        until(case, start + 1)
        prefetch = case.model.prefetch
        case.check(prefetch is not None and prefetch.profile == other and prefetch.start == start,
                   f"d = {offset}: prefetch of W does not start in {start}")
        served = switch + m.COMMIT_BOUND
        g = flag_at(case, served)
        rounds.append((offset, flag, profile, switch, g, served))
        case.steps(m.COMMIT_BOUND + 2)
        active, other = other, active
    case.probe((m.ADDR_STATUS, m.ADDR_IRQ_STATUS))

    words, _ = burst.close_case(case, folder)
    case.expect_switch(first, first + m.FLAG_ARRIVAL, "first burst")
    for offset, flag, profile, switch, g, served in rounds:
        case.check(case.flag_bursts[flag].profile == profile,
                   f"d = {offset}: F of {case.flag_bursts[flag].profile}, not {profile}")
        case.expect_switch(flag, switch, f"F, d = {offset}")
        case.expect_switch(g, served, f"G, d = {offset}")
    case.summary.append(" ".join(f"d{o}:F+{s - f - m.FLAG_ARRIVAL},G+{late_by(case, g)}"
                                 for o, f, _, s, g, _ in rounds))
    check_reads(case, reads)
    return words, case


# =============================================================================
# A later flag one cycle either side of a late switch's serve
# =============================================================================


def flag_replaces_case(folder):
    """Flag F1 of a spare profile is late and would be served in s1, and
    the announcement of W (A or B, whichever is not active) waits in the
    queue behind it. Flag F2 arrives in s1 + e. At e = -1 and e = 0 it
    replaces F1's pending switch, which is never served, and W becomes F2's
    profile with its prefetch started in F2's arrival cycle. At e = 1 F1 is
    served in s1, W is released in s1 + 1 ahead of F2, and F2 waits for F1's
    drain (Sections 15.3, 15.4 and 15.12)."""
    case = burst.BurstCase("burst_queue_flag_replaces", burst.line(900, 8350))
    first = start_two(case, ctrl=NO_SAVE)
    active, other = A, B
    rounds = []
    spare = iter(SPARE)
    for offset in (-1, 0, 1):
        y = next(spare)
        f1 = case.now + 8
        case.note(f"F1 of {y} late, W {other} queued, F2 in s1 {offset:+d}")
        announce_at(case, y, f1 - 4)
        announce_at(case, other, f1 + 1)
        one = flag_at(case, f1)
        s1 = f1 - 4 + m.PREFETCH_LAT
        f2 = s1 + offset
        if offset <= 0:
            first_served, served = None, f2 + m.PREFETCH_LAT
        else:
            first_served, served = s1, s1 + m.COMMIT_BOUND
        two = flag_at(case, f2)
        until(case, f2 + 1)
        prefetch = case.model.prefetch
        start = f2 if offset <= 0 else s1 + 1
        case.check(prefetch is not None and prefetch.profile == other and prefetch.start == start,
                   f"e = {offset}: prefetch of W does not start in {start}")
        until(case, served + 2)
        case.probe((m.ADDR_STATUS, m.ADDR_BURST_STATUS))
        rounds.append((offset, one, first_served, two, served))
        case.steps(m.COMMIT_BOUND)
        idle(case)
        active, other = other, active
    case.probe((m.ADDR_STATUS, m.ADDR_IRQ_STATUS))

    words, _ = burst.close_case(case, folder)
    case.expect_switch(first, first + m.FLAG_ARRIVAL, "first burst")
    for offset, one, first_served, two, served in rounds:
        case.expect_switch(one, first_served, f"F1, e = {offset}")
        case.expect_switch(two, served, f"F2, e = {offset}")
    case.summary.append(" ".join(f"e{r[0]}:F1 {'-' if r[2] is None else late_by(case, r[1])},"
                                 f"F2 {late_by(case, r[3])}" for r in rounds))
    return words, case


# =============================================================================
# A switch behind host operations, at the longest wait
# =============================================================================


def wait_host_case(folder):
    """A flag of the other stored profile, whose prefetch is complete,
    arrives in the cycle after a host commit, SET, SAVE and LOAD is served
    in h. The switch is served in the cycle after the operation's last busy
    cycle: h + D_DRAIN + 2 after the commit and h + 2, h + 33 and h + 66
    after the profile operations (Section 15.11, wait of a switch, and
    Section 15.9, last busy cycles)."""
    case = burst.BurstCase("burst_queue_wait_host", burst.line(800, 8400))
    first = start_two(case, ctrl=NO_SAVE)
    other = B
    rounds = []
    for kind, op, bound in (("commit", None, m.COMMIT_BOUND), ("profile", SET, SET_END + 1),
                            ("profile", SAVE, SAVE_END + 1), ("profile", LOAD, LOAD_END + 1)):
        ready_other(case, other)
        serve = case.now + 4
        case.note(f"{kind} {op} served in h, flag of {other} in h + 1")
        if op is None:
            case.pulse_in(serve - 1, commit=1)
        else:
            case.write_in(serve - 1, m.ADDR_PROFILE_CMD,
                           op << m.PROFILE_CMD_OP | m.L_MAX << m.PROFILE_CMD_L | C)
        flag = flag_at(case, serve + 1)
        read_at(case, serve + 3, m.ADDR_STATUS)
        check_serve(case, kind, serve)
        rounds.append((op, flag, serve + bound))
        until(case, serve + bound + 2)
        idle(case)
        other = A if other == B else B
    case.probe((m.ADDR_STATUS, m.ADDR_IRQ_STATUS))

    words, _ = burst.close_case(case, folder)
    case.expect_switch(first, first + m.FLAG_ARRIVAL, "first burst")
    for op, flag, served in rounds:
        case.expect_switch(flag, served, f"behind operation {op}")
    case.summary.append("waits " + " ".join(str(late_by(case, flag)) for _, flag, _ in rounds))
    return words, case


# =============================================================================
# A switch at the swap of an L change and of a level fit, and one after it
# =============================================================================


def wait_change_case(folder):
    """An L change served in l swaps in l + 64. A flag of the other profile
    arriving in that cycle finds the change not yet past its swap, so the
    switch is served there and cancels it. A flag arriving in l + 65 waits
    for the change's drain and is served in l + L_CHANGE_BOUND. The same
    pair follows for a mode change to PAM4 (Sections 15.4 and 15.11)."""
    case = burst.BurstCase("burst_queue_wait_change", burst.line(1100, 8500))
    first = start_two(case, ctrl=NO_SAVE)
    other = B
    rounds = []
    changes = ((m.MODE_NRZ, m.L_MAX - 1), (m.MODE_PAM4, m.PAM4_L_MAX))
    for mode, memory in changes:
        for after in (0, 1):
            ready_other(case, other)
            case.write(m.ADDR_L_NEXT, mode << 8 | memory)
            case.settle()
            change = case.now + 4
            swap = change + m.L_CHANGE_WRITES
            case.note(f"change to mode {mode} L {memory} in l, flag in l + {swap - change + after}")
            case.pulse_in(change - 1, l_change=1)
            served = swap if after == 0 else change + m.L_CHANGE_BOUND
            read_at(case, served + 1, m.ADDR_STATUS)
            check_serve(case, "l_change", change)
            flag = flag_at(case, swap + after)
            until(case, served + 2)
            case.probe((m.ADDR_ACTIVE_INFO, m.ADDR_IRQ_STATUS))
            rounds.append((mode, after, flag, served))
            idle(case)
            other = A if other == B else B
    case.probe((m.ADDR_STATUS, m.ADDR_IRQ_STATUS))

    words, _ = burst.close_case(case, folder)
    case.expect_switch(first, first + m.FLAG_ARRIVAL, "first burst")
    for mode, after, flag, served in rounds:
        case.expect_switch(flag, served, f"mode {mode}, swap + {after}")
    case.summary.append("waits " + " ".join(str(late_by(case, r[2])) for r in rounds))
    return words, case


def wait_fit_case(folder):
    """LEVEL set with four measured words, so every switch in time is
    followed by a level fit served 42 cycles after it. A flag of the other
    profile in the fit's swap cycle t + FIT_SWAP drops the fit and is
    served there, and one in t + FIT_SWAP + 1 waits for the fit's drain and
    is served in t + FIT_BOUND (Sections 15.4, 15.6 and 15.11)."""
    case = burst.BurstCase("burst_queue_wait_fit", burst.line(800, 8600))
    burst.two_profiles(case, distinct=True, ctrl=burst.burst_ctrl(level=True, save=False, words=4))
    first = burst.first_burst(case, A, 1)
    case.pulse(staging_clear=1)
    case.settle()
    other = B
    rounds = []
    for after in (0, 1):
        case.feed_until(lambda c: c.model.operation is not None
                        and c.model.operation.kind == "fit", 2 * m.COMMIT_BOUND, "level fit")
        fit = case.model.operation
        case.check(fit.serve == case.now - 1, f"fit served in {fit.serve}, seen in {case.now - 1}")
        case.announce(other)
        swap = fit.serve + m.FIT_SWAP
        case.note(f"flag of {other} in the fit's swap cycle + {after}")
        flag = flag_at(case, swap + after)
        served = swap if after == 0 else fit.serve + m.FIT_BOUND
        read_at(case, served, m.ADDR_STATUS)
        until(case, served + 2)
        case.probe((m.ADDR_BURST_FIT, m.ADDR_IRQ_STATUS, m.ADDR_BURST_STATUS))
        rounds.append((after, flag, served))
        other = A if other == B else B
    case.steps(m.FIT_BOUND)
    case.probe((m.ADDR_STATUS, m.ADDR_BURST_FIT))

    words, _ = burst.close_case(case, folder)
    case.expect_switch(first, first + m.FLAG_ARRIVAL, "first burst")
    for after, flag, served in rounds:
        case.expect_switch(flag, served, f"fit swap + {after}")
    case.summary.append("waits " + " ".join(str(late_by(case, r[1])) for r in rounds))
    return words, case


# =============================================================================
# Least spacing and lead, at the limit and one cycle short
# =============================================================================


def spacing_case(folder):
    """A host commit refines the active bank of A. Flag F1 of B is in time
    and saves A, and the announcement of A arriving with it waits in the
    queue, so A's prefetch starts after the save in f1 + SAVE_LAT + 1. A
    flag of A BURST_SPACING after F1 is in time. The same pair then runs
    with the flag of A one cycle earlier, which is late by one cycle
    (Section 15.11, BURST_SPACING)."""
    case = burst.BurstCase("burst_queue_spacing", burst.line(900, 8700))
    first = start_two(case)
    rounds = []
    for spacing in (m.BURST_SPACING, m.BURST_SPACING - 1):
        case.note("host commit refines the bank of A")
        case.pulse(commit=1)
        idle(case)
        ready_other(case, B)
        f1 = case.now + 4
        announce_at(case, A, f1)
        one = flag_at(case, f1)
        start = f1 + m.SAVE_LAT + 1
        case.note(f"flag of A {spacing} cycles after the flag of B")
        until(case, f1 + 1)
        case.check(case.model.save is not None and case.model.save["profile"] == A,
                   "the switch to B does not save A")
        until(case, start + 1)
        prefetch = case.model.prefetch
        case.check(prefetch is not None and prefetch.profile == A and prefetch.start == start,
                   f"prefetch of A does not start in {start}")
        two = flag_at(case, f1 + spacing)
        read_at(case, f1 + spacing + 1, m.ADDR_IRQ_STATUS)
        rounds.append((spacing, one, two, max(f1 + spacing, start + m.PREFETCH_LAT)))
        case.steps(m.COMMIT_BOUND + 2)
        idle(case)
    case.probe((m.ADDR_STATUS, m.ADDR_IRQ_STATUS))

    words, _ = burst.close_case(case, folder)
    case.expect_switch(first, first + m.FLAG_ARRIVAL, "first burst")
    for spacing, one, two, served in rounds:
        case.expect_switch(one, one + m.FLAG_ARRIVAL, f"F1, spacing {spacing}")
        case.expect_switch(two, served, f"F2, spacing {spacing}")
    case.check(late_by(case, rounds[0][2]) == 0 and late_by(case, rounds[1][2]) == 1,
               "spacing limit not met exactly")
    case.summary.append(switch_summary(case, rounds, 2))
    return words, case


def switch_summary(case, rounds, index):
    return " ".join(f"{r[0]}:{late_by(case, r[index])}" for r in rounds)


def lead_case(folder, name="burst_queue_lead", seed=8800, length=900):
    """The announcement of B is taken in a and a host LOAD of C is served in
    a + 1, so the LOAD holds the RAM port from the announcement's arrival to
    a + 1 + 2 PROFILE_ROWS - 1. The prefetch starts in the next cycle and is
    complete PREFETCH_LAT later, in a + 2 PROFILE_ROWS + PREFETCH_LAT + 1. A
    flagged word accepted BURST_LEAD - 1 cycles after a is in time, and one
    accepted a cycle earlier is late by one cycle, so BURST_LEAD holds one
    cycle of margin (Section 15.11, BURST_LEAD, and Section 15.3, RAM port
    held by a LOAD)."""
    case = burst.BurstCase(name, burst.line(length, seed))
    first = start_two(case, ctrl=NO_SAVE)
    other = B
    rounds = []
    for lead in (m.BURST_LEAD, m.BURST_LEAD - 1, m.BURST_LEAD - 2):
        idle(case)
        taken = case.now + 4
        case.note(f"announcement of {other} in a, LOAD of C in a + 1, flag accepted in a + {lead}")
        case.announce(other, taken)
        case.write_in(taken, m.ADDR_PROFILE_CMD,
                      LOAD << m.PROFILE_CMD_OP | m.L_MAX << m.PROFILE_CMD_L | C)
        check_serve(case, "profile", taken + 1)
        complete = taken + 1 + LOAD_PORT_END + 1 + m.PREFETCH_LAT
        flag = flag_at(case, taken + lead + m.FLAG_ARRIVAL)
        case.check(case.model.prefetch.start == complete - m.PREFETCH_LAT,
                   f"prefetch does not start in {complete - m.PREFETCH_LAT}")
        rounds.append((lead, flag, max(flag + m.FLAG_ARRIVAL, complete)))
        case.steps(m.COMMIT_BOUND + 2)
        case.pulse(staging_clear=1)
        other = A if other == B else B
    case.probe((m.ADDR_STATUS, m.ADDR_IRQ_STATUS))

    words, _ = burst.close_case(case, folder)
    case.expect_switch(first, first + m.FLAG_ARRIVAL, "first burst")
    for lead, flag, served in rounds:
        case.expect_switch(flag, served, f"lead {lead}")
    case.check([late_by(case, r[1]) for r in rounds] == [0, 0, 1], "lead limit not met exactly")
    case.summary.append(switch_summary(case, rounds, 1))
    return words, case


BUILDERS = [bound_exact_case, bound_beyond_case, triple_release_case, announce_offsets_case,
            flag_replaces_case, wait_host_case, wait_change_case, wait_fit_case, spacing_case, lead_case]
