# =============================================================================
# cases_burst_store_more.py : swap decisions, prefetch status, PROFILE_INFO
# =============================================================================

import numpy as np

import cases_burst as burst
import cases_burst_fitted as fitted
import cases_burst_switch as switch
import eru_model as m

LOAD           = burst.LOAD
SAVE           = burst.SAVE
SET            = burst.SET
ALL            = 0xFFFFFFFF
PREFETCH_DONE  = 1 << m.BURST_STATUS_PREFETCH_DONE
STORED         = 5
OTHER          = 6
THIRD          = 7
STORED_LEVEL   = (-3, 90)
OTHER_LEVEL    = (4, 100)
HOST_LEVEL     = (-7, 70)

# References of the reset tables, Erubescite-MLSE Interface Specification,
# Section 15.1
RESET_LEVEL    = {(m.MODE_NRZ, 5):  (0, 96),
                  (m.MODE_NRZ, 4):  (0, 96),
                  (m.MODE_NRZ, 3):  (0, 96),
                  (m.MODE_NRZ, 2):  (0, 64),
                  (m.MODE_PAM4, 2): (0, 104),
                  (m.MODE_PAM4, 1): (0, 104)}

read_at = switch.read_at
steps_until = switch.steps_until
served_in = switch.served_in
burst_status = switch.burst_status
check_reads = switch.check_reads

# =============================================================================
# Helpers
# =============================================================================


def info_value(valid, mode, memory, level=None):
    """PROFILE_INFO as the register table gives it. An invalid profile
    shows the references of its reset table."""
    mean, dev = RESET_LEVEL[(mode, memory)] if not valid else level
    return (int(valid) | mode << m.PROFILE_INFO_MODE | memory << m.PROFILE_INFO_L
            | (mean & 0x1FF) << m.PROFILE_INFO_MEAN | dev << m.PROFILE_INFO_DEV)


def command(op, profile, mode=m.MODE_NRZ, memory=m.L_MAX):
    return (op << m.PROFILE_CMD_OP | mode << m.PROFILE_CMD_MODE | memory << m.PROFILE_CMD_L
            | profile)


def served_at(case, kind, cycle, text):
    """Steps to the cycle after the given one and checks that an operation
    of the kind was served there."""
    steps_until(case, cycle + 1)
    case.check(served_in(case, kind) == cycle, f"{text} not served in {cycle}")


def in_time(case, profile, lead=m.PREFETCH_LAT + 4):
    """Announcement and flag of the profile, switched in the flag's arrival
    cycle. Returns the flag's accept cycle."""
    case.settle()
    case.announce(profile)
    case.steps(lead)
    flag = case.flag()
    case.steps(m.FLAG_ARRIVAL + 1)
    case.expect_switch(flag, flag + m.FLAG_ARRIVAL, f"in-time switch to {profile}")
    return flag


def set_with_reads(case, memory, reads, edges):
    """Host SET of STORED in NRZ at the given L, served in h. edges maps a
    cycle offset from h to the register read there and the value expected.
    Returns h."""
    case.settle()
    access = case.now + 3
    case.write_in(access, m.ADDR_PROFILE_CMD, command(SET, STORED, m.MODE_NRZ, memory))
    serve = access + 1
    for offset, (address, expected, mask, text) in sorted(edges.items()):
        reads.append((read_at(case, serve + offset, address), expected, mask,
                      f"{text} in h + {offset} of the SET to L {memory}"))
    served_at(case, "profile", serve, f"SET to L {memory}")
    return serve


# =============================================================================
# Switch to the profile that is active and prefetched
# =============================================================================


def active_prefetched_case(folder):
    """Section 15.4: a flag whose profile is the active bank's tag is served
    in f without a swap, also when the prefetch bank is complete with the
    same profile. That prefetch has not been taken, so a host SET of the
    profile restarts it after the SET's last busy cycle h + 1 (Sections
    15.3 and 15.9): PREFETCH_DONE reads 1 in h + 1, 0 from h + 2 to h + 35
    and 1 from h + 36. Two SETs read the edges in turn, and PROFILE_INFO
    shows each SET from h + 3 (Section 15.13). A later switch into the
    profile, now invalid at L 3, must decode with R(NRZ, 3) whatever its
    RAM rows hold (Section 15.1)."""
    case = burst.BurstCase("burst_store_active_prefetched", burst.line(900, 7600))
    changes = burst.swapped_entries(8, 7601)
    burst.start(case, [dict(profile=OTHER),
                       dict(profile=STORED, changes=changes, level=STORED_LEVEL)])
    in_time(case, STORED)
    case.steps(26)
    case.pulse(staging_clear=1)
    switch.unlocked(case)

    case.note("announcement of the active profile, then its flag with the prefetch complete")
    case.announce(STORED)
    case.steps(m.PREFETCH_LAT + 4)
    case.settle()
    accept = case.now + 3
    arrival = accept + m.FLAG_ARRIVAL
    reads = [(read_at(case, arrival - 1, m.ADDR_BURST_STATUS),
              burst_status(STORED, STORED, True, STORED, announced=True), ALL,
              "BURST_STATUS before the flag"),
             (read_at(case, arrival + 1, m.ADDR_BURST_STATUS),
              burst_status(STORED, STORED, True, STORED), ALL, "BURST_STATUS after the flag")]
    steps_until(case, accept)
    again = case.flag()
    case.steps(4)

    case.note("host SET of the profile to L 2 restarts the prefetch")
    at_two = info_value(False, m.MODE_NRZ, 2)
    held = burst_status(STORED, STORED, True, STORED)
    waiting = burst_status(STORED, STORED, False, STORED)
    first_set = set_with_reads(case, 2, reads, {
        1:  (m.ADDR_BURST_STATUS, held, ALL, "BURST_STATUS"),
        3:  (m.ADDR_PROFILE_INFO, at_two, ALL, "PROFILE_INFO"),
        5:  (m.ADDR_BURST_STATUS, waiting, ALL, "BURST_STATUS"),
        35: (m.ADDR_BURST_STATUS, waiting, ALL, "BURST_STATUS"),
        37: (m.ADDR_BURST_STATUS, held, ALL, "BURST_STATUS")})
    steps_until(case, first_set + 40)
    case.check(case.model.prefetch is not None
               and case.model.prefetch.start == first_set + m.PROFILE_SET_LAST + 1,
               "the SET did not restart the prefetch after its last busy cycle")

    case.note("second host SET, to L 3")
    at_three = info_value(False, m.MODE_NRZ, 3)
    set_with_reads(case, 3, reads, {
        2:  (m.ADDR_PROFILE_INFO, at_two, ALL, "PROFILE_INFO"),
        4:  (m.ADDR_BURST_STATUS, waiting, ALL, "BURST_STATUS"),
        34: (m.ADDR_BURST_STATUS, waiting, ALL, "BURST_STATUS"),
        36: (m.ADDR_BURST_STATUS, held, ALL, "BURST_STATUS")})
    case.steps(40)
    case.settle()
    shown = case.transfer(False, m.ADDR_PROFILE_INFO)
    case.queue.append(shown)
    reads.append((shown, at_three, ALL, "PROFILE_INFO after the SET to L 3"))

    case.note("switch to the other profile, then back into the invalid one")
    in_time(case, OTHER)
    case.steps(m.COMMIT_BOUND + 2)
    back = in_time(case, STORED)
    case.steps(m.COMMIT_BOUND + 2)
    case.settle()
    case.read(m.ADDR_ACTIVE_INFO)
    case.read(m.ADDR_STATUS)
    for pattern, _ in changes:
        case.read(m.ADDR_ACTIVE_TABLE + 4 * pattern)
    case.settle()
    active = case.model.banks[case.model.active]
    stored = case.model.profiles[STORED]
    reset = m.reset_table(m.MODE_NRZ, 3)
    case.check(np.array_equal(active.entries, reset) and active.memory == 3,
               "the switch into the invalid profile did not take R(NRZ, 3)")
    case.check(stored.table is not None and not np.array_equal(stored.table, reset)
               and not stored.valid, "the invalid profile's rows hold the reset table")

    case.note("commit, so words decode unsquelched with the reset table")
    case.pulse(commit=1)
    case.settle()
    case.steps(m.COMMIT_BOUND + 40)
    case.read(m.ADDR_ACTIVE_INFO)

    words, _ = burst.close_case(case, folder)
    case.summary.append(f"flag arrival {arrival}, SETs {first_set} and later")
    case.expect_switch(again, arrival, "flag of the active profile")
    case.check(case.flag_bursts[again].no_swap, "the flag of the active profile swapped")
    case.check(not case.flag_bursts[back].no_swap, "the switch back did not swap")
    check_reads(case, reads)
    return words, case


# =============================================================================
# Late switch behind an L change or mode change that follows a host LOAD
# =============================================================================


def change_after_load_case(folder, name, mode, memory, seed):
    """Sections 7.2, 14.5, 15.4 and 15.9: OTHER is active when a host LOAD
    of STORED is served in h, so the shadow takes STORED's tag at the end of
    h + 65. The announcement of STORED arrives in h + 2 and its prefetch
    waits for the LOAD's rows, to h + 98. A change requested during the
    LOAD is served in h + 66, discards the staging and swaps in h + 130
    with OTHER's tag kept. The flag of STORED arrives in h + 131, so the
    switch must swap, and it is late behind the drain and served in
    h + 172. It saves the refined OTHER at the new mode and L, valid only
    when ACQUIRED survived the change, and PROFILE_INFO of OTHER shows the
    save from s + 34."""
    case = burst.BurstCase(name, burst.line(700, seed))
    burst.start(case, [dict(profile=OTHER, level=OTHER_LEVEL),
                       dict(profile=STORED, changes=burst.swapped_entries(8, seed + 1),
                            level=STORED_LEVEL)])
    in_time(case, OTHER)
    case.steps(26)
    case.pulse(staging_clear=1)
    case.write(m.ADDR_L_NEXT, mode << 8 | memory)
    switch.unlocked(case)

    case.note("host LOAD of STORED in h, its announcement in h + 2, change requested in h + 10")
    load_access = case.now + 3
    load = load_access + 1
    change = load + m.PROFILE_LOAD_LAST + 1
    swap = change + m.L_CHANGE_WRITES
    arrival = swap + 1
    serve = swap + m.D_DRAIN + 2
    case.write_in(load_access, m.ADDR_PROFILE_CMD, command(LOAD, STORED))
    case.announce(STORED, load)
    target = load + m.ANNOUNCE_DELAY
    reads = [(read_at(case, target + 2, m.ADDR_BURST_STATUS),
              burst_status(OTHER, STORED, False, STORED, announced=True), ALL,
              "BURST_STATUS after the announcement's arrival")]
    served_at(case, "profile", load, "host LOAD")
    case.pulse_in(load + 10, l_change=1)
    case.write_in(load + 12, m.ADDR_PROFILE_CMD, command(0, OTHER))
    served_at(case, "l_change", change, "change after the LOAD")

    case.note("flag of STORED in the first cycle after the change's swap")
    reads += [(read_at(case, swap - 1, m.ADDR_BURST_STATUS),
               burst_status(OTHER, STORED, True, STORED, announced=True), ALL,
               "BURST_STATUS before the change's swap"),
              (read_at(case, arrival, m.ADDR_BURST_STATUS),
               burst_status(OTHER, STORED, True, STORED, refined=True, announced=True), ALL,
               "BURST_STATUS in the flag's arrival cycle"),
              (read_at(case, arrival + 2, m.ADDR_BURST_STATUS),
               burst_status(OTHER, STORED, True, STORED, refined=True), ALL,
               "BURST_STATUS after the flag's arrival")]
    read_at(case, arrival + 4, m.ADDR_ACTIVE_INFO)
    read_at(case, arrival + 6, m.ADDR_STATUS)
    steps_until(case, arrival - m.FLAG_ARRIVAL)
    flag = case.flag()
    read_at(case, serve - 1, m.ADDR_STATUS)
    reads.append((read_at(case, serve + 2, m.ADDR_BURST_STATUS),
                  burst_status(STORED, STORED, True, STORED), ALL, "BURST_STATUS after the switch"))
    read_at(case, serve + 4, m.ADDR_IRQ_STATUS)

    case.note("save of OTHER, PROFILE_INFO before and after its last write")
    acquired = mode == m.MODE_NRZ
    reads.append((read_at(case, serve + m.SAVE_LAT, m.ADDR_PROFILE_INFO),
                  info_value(True, m.MODE_NRZ, m.L_MAX, OTHER_LEVEL), ALL,
                  "PROFILE_INFO in s + 32"))
    reads.append((read_at(case, serve + m.SAVE_LAT + 2, m.ADDR_PROFILE_INFO),
                  info_value(acquired, mode, memory, OTHER_LEVEL), ALL, "PROFILE_INFO in s + 34"))
    steps_until(case, serve + 1)
    save = case.model.save
    case.check(save is not None and save["profile"] == OTHER and save["valid"] == acquired,
               "the switch does not save OTHER as expected")
    case.steps(m.SAVE_LAT + 2)
    saved = case.model.profiles[OTHER]
    case.check((saved.mode, saved.memory, saved.mean, saved.dev) == (mode, memory) + OTHER_LEVEL,
               "OTHER not saved with its bank's mode, L and references")

    case.note("host SET of STORED requested in the drain, served after the copy")
    case.settle()
    case.write_in(serve + m.SAVE_LAT + 4, m.ADDR_PROFILE_CMD, command(SET, STORED, m.MODE_NRZ, 4))
    after = serve + m.COMMIT_BOUND
    taken = burst_status(STORED, STORED, True, STORED)
    reads += [(read_at(case, after + 1, m.ADDR_BURST_STATUS), taken, ALL,
               "BURST_STATUS in h + 1 of the SET of the taken target"),
              (read_at(case, after + 3, m.ADDR_PROFILE_INFO), info_value(False, m.MODE_NRZ, 4),
               ALL, "PROFILE_INFO in h + 3 of the SET"),
              (read_at(case, after + 5, m.ADDR_BURST_STATUS), taken, ALL,
               "BURST_STATUS in h + 5 of the SET of the taken target")]
    served_at(case, "profile", after, "SET after the switch")
    case.steps(m.COMMIT_BOUND)

    words, _ = burst.close_case(case, folder)
    case.summary.append(f"LOAD {load}, change {change}, swap {swap}, flag arrival {arrival}, "
                        f"switch {serve}")
    case.expect_switch(flag, serve, "late switch behind the change")
    case.check(not case.flag_bursts[flag].no_swap, "the flag of STORED was served without a swap")
    check_reads(case, reads)
    return words, case


def l_change_after_load_case(folder):
    return change_after_load_case(folder, "burst_store_l_change_after_load", m.MODE_NRZ, 3, 7610)


def mode_change_after_load_case(folder):
    return change_after_load_case(folder, "burst_store_mode_change_after_load", m.MODE_PAM4, 2, 7620)


# =============================================================================
# Late switch behind a level fit that follows a host LOAD
# =============================================================================


def fit_after_load_case(folder):
    """Sections 15.4, 15.6 and 15.9: with LEVEL_WORDS 64 the fit of OTHER's
    burst is pending from f + 68, behind a host LOAD of STORED served in the
    idle sequencer, so it is served after the LOAD, discards the staging and
    swaps with OTHER's tag and the shadow's STORED tag dropped. The flag of
    STORED arrives in the first cycle after the fit's swap, so it must swap,
    late behind the drain, and it does not end the fit."""
    case = burst.BurstCase("burst_store_fit_after_load", burst.line(700, 7640))
    burst.start(case, [dict(profile=OTHER, level=OTHER_LEVEL),
                       dict(profile=STORED, changes=burst.swapped_entries(8, 7641),
                            level=STORED_LEVEL)],
                ctrl=burst.burst_ctrl(level=True, words=64))
    first = in_time(case, OTHER)
    case.pulse(staging_clear=1)
    case.write(m.ADDR_PROFILE_CMD, command(LOAD, STORED))
    case.settle()
    load = fitted.wait_serve(case, "profile", 2 * m.COMMIT_BOUND, "host LOAD")
    case.check(load.serve < first + m.FLAG_ARRIVAL + 68,
               f"LOAD served in {load.serve}, after the fit became pending")
    case.announce(STORED)

    case.note("level fit served after the LOAD")
    fit = fitted.wait_serve(case, "fit", m.PROFILE_LOAD_LAST + 4, "level fit")
    case.check(fit.serve == load.copy + 1, f"fit served in {fit.serve}, not after the LOAD")
    arrival = fit.swap + 1
    serve = fit.copy + 1
    fitted_bit = 1 << m.BURST_STATUS_FITTED
    reads = [(read_at(case, fit.serve + 2, m.ADDR_STATUS), 1 << m.STATUS_STAGING_LOST,
              1 << m.STATUS_STAGING_LOST | 1 << m.STATUS_STAGING, "STATUS after the fit's serve"),
             (read_at(case, fit.swap, m.ADDR_BURST_STATUS),
              burst_status(OTHER, STORED, True, STORED, announced=True), ALL,
              "BURST_STATUS in the fit's swap cycle"),
             (read_at(case, arrival + 1, m.ADDR_BURST_STATUS),
              burst_status(OTHER, STORED, True, STORED) | fitted_bit, ALL,
              "BURST_STATUS after the flag's arrival")]
    read_at(case, arrival + 3, m.ADDR_ACTIVE_INFO)
    steps_until(case, arrival - m.FLAG_ARRIVAL)
    case.note("flag of STORED in the first cycle after the fit's swap")
    flag = case.flag()
    read_at(case, serve - 1, m.ADDR_STATUS)
    reads.append((read_at(case, serve + 2, m.ADDR_BURST_STATUS),
                  burst_status(STORED, STORED, True, STORED), ALL, "BURST_STATUS after the switch"))
    read_at(case, serve + 4, m.ADDR_IRQ_STATUS)
    case.steps(m.COMMIT_BOUND + 8)
    case.read(m.ADDR_BURST_FIT)

    words, _ = burst.close_case(case, folder)
    case.summary.append(f"LOAD {load.serve}, fit {fit.serve}, swap {fit.swap}, switch {serve}")
    case.expect_switch(flag, serve, "late switch behind the fit")
    case.check(not case.flag_bursts[flag].no_swap, "the flag of STORED was served without a swap")
    check_reads(case, reads)
    return words, case


# =============================================================================
# Later flag in the serve cycle of a late switch
# =============================================================================


def replaced_switch_case(folder, name, offset, seed):
    """Sections 15.3 and 15.4: the flag of STORED waits for its prefetch,
    complete in s, and an announcement of THIRD is queued behind it. A later
    flag arrives in s + offset. With offset 0 the switch is no longer
    pending in s and is never served, and the queued THIRD becomes the later
    burst's profile, prefetched from s and served in s + 34. With offset 1
    the switch is served in s, the queue is released in s + 1 ahead of the
    flag, and the later switch waits for the drain to s + 42."""
    case = burst.BurstCase(name, burst.line(500, seed))
    burst.start(case, [dict(profile=OTHER),
                       dict(profile=STORED, changes=burst.swapped_entries(8, seed + 1)),
                       dict(profile=THIRD, changes=burst.swapped_entries(8, seed + 2))])
    in_time(case, OTHER)
    case.pulse(staging_clear=1)
    switch.unlocked(case)

    case.note("announcement of STORED four cycles before its flag, THIRD queued")
    taken = case.now
    case.announce(STORED)
    case.steps(4)
    late = case.flag()
    case.steps(4)
    case.announce(THIRD)
    ready = taken + m.ANNOUNCE_DELAY + m.PREFETCH_LAT
    arrival = ready + offset
    queued = burst_status(OTHER, STORED, False, THIRD, queued=True, announced=True)
    reads = [(read_at(case, ready - 2, m.ADDR_BURST_STATUS), queued, ALL,
              "BURST_STATUS with THIRD queued")]
    steps_until(case, arrival - m.FLAG_ARRIVAL)
    case.note(f"later flag arriving in s + {offset}")
    later = case.flag()
    if offset == 0:
        expected = ready + m.PREFETCH_LAT
        reads.append((read_at(case, ready + 1, m.ADDR_BURST_STATUS),
                      burst_status(OTHER, THIRD, False, THIRD), ALL,
                      "BURST_STATUS after the later flag"))
    else:
        expected = ready + m.COMMIT_BOUND
        reads.append((read_at(case, ready + 3, m.ADDR_BURST_STATUS),
                      burst_status(STORED, THIRD, False, THIRD), ALL, "BURST_STATUS in s + 3"))
    read_at(case, expected - 1, m.ADDR_STATUS)
    reads.append((read_at(case, expected + 1, m.ADDR_BURST_STATUS),
                  burst_status(THIRD, THIRD, True, THIRD), ALL, "BURST_STATUS after the later switch"))
    case.steps(expected - case.now + 8)
    case.probe((m.ADDR_IRQ_STATUS, m.ADDR_STATUS))

    words, _ = burst.close_case(case, folder)
    case.summary.append(f"prefetch complete {ready}, later flag arrival {arrival}, served {expected}")
    case.expect_switch(late, None if offset == 0 else ready, "switch of STORED")
    case.expect_switch(later, expected, "switch of THIRD")
    case.check(case.flag_bursts[later].profile == THIRD, "the later burst is not of THIRD")
    check_reads(case, reads)
    return words, case


def replaced_in_serve_case(folder):
    return replaced_switch_case(folder, "burst_store_flag_in_serve", 0, 7650)


def flag_after_serve_case(folder):
    return replaced_switch_case(folder, "burst_store_flag_after_serve", 1, 7660)


# =============================================================================
# Prefetch target shown from the cycle after the one that sets it
# =============================================================================


def target_shown_case(folder):
    """Section 15.13: the prefetch fields show a new target from the cycle
    after the one that sets it, with PREFETCH_DONE free there. The target
    is set by an announcement in its arrival cycle x (Section 15.3), so a
    read in x shows the old target, and by a queued announcement in s + 1
    of the switch that releases it, so a read in s + 1 shows the old one.
    Both are read in the setting cycle and two cycles later."""
    case = burst.BurstCase("burst_store_target_shown", burst.line(400, 7670))
    burst.start(case, [dict(profile=OTHER),
                       dict(profile=STORED, changes=burst.swapped_entries(8, 7671)),
                       dict(profile=THIRD, changes=burst.swapped_entries(8, 7672))])
    in_time(case, OTHER)
    case.pulse(staging_clear=1)
    switch.unlocked(case)

    case.note("announcement of STORED arriving in x, target OTHER before it")
    case.settle()
    taken = case.now + 2
    arrival = taken + m.ANNOUNCE_DELAY
    case.announce(STORED, taken)
    reads = [(read_at(case, arrival, m.ADDR_BURST_STATUS), burst_status(OTHER, OTHER, False, OTHER),
              ALL & ~PREFETCH_DONE, "BURST_STATUS in the announcement's arrival cycle"),
             (read_at(case, arrival + 2, m.ADDR_BURST_STATUS),
              burst_status(OTHER, STORED, False, STORED, announced=True), ALL,
              "BURST_STATUS two cycles after the arrival")]
    case.steps(m.PREFETCH_LAT + 8)

    case.note("late flag of THIRD, STORED queued and released in s + 1")
    case.settle()
    taken = case.now
    case.announce(THIRD)
    case.steps(4)
    late = case.flag()
    case.steps(2)
    case.announce(STORED)
    serve = taken + m.ANNOUNCE_DELAY + m.PREFETCH_LAT
    reads.append((read_at(case, serve + 1, m.ADDR_BURST_STATUS),
                  burst_status(THIRD, THIRD, True, STORED, queued=True, announced=True),
                  ALL & ~PREFETCH_DONE, "BURST_STATUS in s + 1"))
    reads.append((read_at(case, serve + 3, m.ADDR_BURST_STATUS),
                  burst_status(THIRD, STORED, False, STORED, announced=True), ALL,
                  "BURST_STATUS in s + 3"))
    steps_until(case, serve + m.COMMIT_BOUND + 2)
    case.note("flag of the released STORED, in time")
    again = case.flag()
    case.steps(m.COMMIT_BOUND)

    words, _ = burst.close_case(case, folder)
    case.summary.append(f"announcement arrival {arrival}, late switch {serve}")
    case.expect_switch(late, serve, "late switch of THIRD")
    case.expect_switch(again, again + m.FLAG_ARRIVAL, "switch of the released STORED")
    check_reads(case, reads)
    return words, case


# =============================================================================
# PROFILE_INFO after every route that writes a profile
# =============================================================================


def info_routes_case(folder):
    """Sections 15.1, 15.5, 15.9, 15.10 and 15.13. No commit since reset,
    so the switch into the new profile SAVED leaves ACQUIRED 0, and an L
    change to 2 refines the bank, whose references stay those of R(NRZ, 5).
    The next switch saves SAVED invalid at L 2, so PROFILE_INFO must show
    R(NRZ, 2)'s references from s + 35 and the old value in s + 33. A SET
    to L 4 shows R(NRZ, 4)'s, a LOAD must give R(NRZ, 4) whatever the rows
    hold, a host SAVE of that invalid bank into profile 0 is valid with
    PROFILE_LEVEL, the loaded table committed decodes a burst of SAVED
    unsquelched, and a reset in mid-burst returns profile 0 to its reset
    state, read in the first access after the reset."""
    case = burst.BurstCase("burst_store_info_routes", burst.line(800, 7630))
    saved, later, host = 10, 11, 0
    burst.start(case, [])
    case.profile_cmd(0, later)
    after_start = case.transfer(False, m.ADDR_PROFILE_INFO)
    case.queue.append(after_start)

    case.note("switch into SAVED and an L change to 2")
    in_time(case, saved)
    switch.unlocked(case)
    case.write(m.ADDR_L_NEXT, m.MODE_NRZ << 8 | 2)
    case.pulse(l_change=1)
    case.settle()
    case.steps(m.L_CHANGE_BOUND)
    switch.unlocked(case)
    active = case.model.banks[case.model.active]
    case.check(active.memory == 2 and active.refined and active.profile == saved,
               "the L change did not refine SAVED at L 2")
    case.announce(later)
    case.write(m.ADDR_PROFILE_CMD, command(0, saved))
    case.steps(m.PREFETCH_LAT + 4)
    case.settle()

    case.note("switch to LATER saves SAVED invalid at L 2")
    accept = case.now + 3
    serve = accept + m.FLAG_ARRIVAL
    reads = [(after_start, info_value(False, m.MODE_NRZ, m.L_MAX), ALL, "PROFILE_INFO after start"),
             (read_at(case, serve + m.SAVE_LAT + 1, m.ADDR_PROFILE_INFO),
              info_value(False, m.MODE_NRZ, m.L_MAX), ALL, "PROFILE_INFO in s + 33"),
             (read_at(case, serve + m.SAVE_LAT + 3, m.ADDR_PROFILE_INFO),
              info_value(False, m.MODE_NRZ, 2), ALL, "PROFILE_INFO in s + 35")]
    steps_until(case, accept)
    flag = case.flag()
    steps_until(case, serve + 1)
    save = case.model.save
    case.check(save is not None and save["profile"] == saved and not save["valid"],
               "the switch does not save SAVED invalid")
    case.steps(m.SAVE_LAT + 4)
    stored = case.model.profiles[saved]
    case.check(not stored.valid and stored.memory == 2
               and (stored.mean, stored.dev) == RESET_LEVEL[(m.MODE_NRZ, m.L_MAX)],
               "SAVED not stored invalid at L 2 with the references of R(NRZ, 5)")
    switch.unlocked(case)

    case.note("host SET of SAVED to L 4")
    case.settle()
    access = case.now + 3
    case.write_in(access, m.ADDR_PROFILE_CMD, command(SET, saved, m.MODE_NRZ, 4))
    reads.append((read_at(case, access + 2, m.ADDR_PROFILE_INFO),
                  info_value(False, m.MODE_NRZ, 2), ALL, "PROFILE_INFO in h + 1 of the SET"))
    reads.append((read_at(case, access + 4, m.ADDR_PROFILE_INFO),
                  info_value(False, m.MODE_NRZ, 4), ALL, "PROFILE_INFO in h + 3 of the SET"))
    served_at(case, "profile", access + 1, "SET")
    case.steps(4)

    case.note("host SAVE of the invalid active copy into profile 0")
    case.settle()
    case.write(m.ADDR_PROFILE_LEVEL, burst.level_data(*HOST_LEVEL))
    case.settle()
    access = case.now + 3
    case.write_in(access, m.ADDR_PROFILE_CMD, command(SAVE, host))
    last = access + 1 + m.PROFILE_SAVE_LAST
    reads.append((read_at(case, last + 1, m.ADDR_PROFILE_INFO),
                  info_value(False, m.MODE_NRZ, m.L_MAX), ALL, "PROFILE_INFO in h + 33 of the SAVE"))
    reads.append((read_at(case, last + 3, m.ADDR_PROFILE_INFO),
                  info_value(True, m.MODE_NRZ, m.L_MAX, HOST_LEVEL), ALL,
                  "PROFILE_INFO in h + 35 of the SAVE"))
    served_at(case, "profile", access + 1, "host SAVE")
    case.steps(m.PROFILE_SAVE_LAST + 4)
    written = case.model.profiles[host]
    case.check(written.valid and (written.mean, written.dev) == HOST_LEVEL,
               "the host SAVE did not store profile 0 valid with PROFILE_LEVEL")

    case.note("host LOAD of SAVED gives R(NRZ, 4)")
    case.settle()
    case.profile_op(LOAD, saved)
    reset = m.reset_table(m.MODE_NRZ, 4)
    differing = [int(p) for p in np.flatnonzero(np.any(stored.table != reset, axis=1))]
    case.check(len(differing) > 0, "the rows of SAVED hold R(NRZ, 4)")
    case.read(m.ADDR_SHADOW_INFO)
    for pattern in differing[:8]:
        case.read(m.ADDR_SHADOW_TABLE + 4 * pattern)
    case.settle()
    shadow = case.model.banks[1 - case.model.active]
    case.check(np.array_equal(shadow.entries, reset), "the LOAD of SAVED did not give R(NRZ, 4)")
    case.steps(8)

    case.note("commit and a burst of SAVED, decoded unsquelched with the loaded reset table")
    case.pulse(commit=1)
    case.settle()
    case.steps(m.COMMIT_BOUND)
    case.announce(saved)
    case.steps(4)
    own = case.flag()
    case.steps(m.LATENCY_MAX + 8)

    case.note("reset in mid-burst, PROFILE_INFO of profile 0 in the first access after it")
    case.settle()
    case.tick(rst_n=0, valid=1, codes=next(case.line))
    first = read_at(case, case.now + 1, m.ADDR_PROFILE_INFO)
    reads.append((first, info_value(False, m.MODE_NRZ, m.L_MAX), ALL, "PROFILE_INFO after reset"))
    case.tick()
    case.write(m.ADDR_BURST_CTRL, burst.burst_ctrl())
    case.info(saved)
    case.pulse()
    case.settle()

    words, _ = burst.close_case(case, folder)
    case.summary.append(f"save switch {serve}")
    case.expect_switch(flag, serve, "switch to LATER")
    case.expect_switch(own, own + m.FLAG_ARRIVAL, "burst of SAVED")
    case.check(case.flag_bursts[own].no_swap, "the burst of SAVED swapped")
    check_reads(case, reads)
    return words, case


BUILDERS = [active_prefetched_case, l_change_after_load_case, mode_change_after_load_case,
            fit_after_load_case, replaced_in_serve_case, flag_after_serve_case, target_shown_case,
            info_routes_case]
