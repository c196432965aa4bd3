# =============================================================================
# cases_burst_switch.py : late switches, queue releases and switch waits
# =============================================================================

import cases_burst as burst
import eru_model as m

LOAD = burst.LOAD
SAVE = burst.SAVE
SET = burst.SET
QUEUED = 1 << m.BURST_STATUS_QUEUED
PEND_PROFILE = 1 << m.STATUS_PEND_PROFILE
ALL = 0xFFFFFFFF
# active profile, QUEUED, ANNOUNCED and NEXT
SHOWN = 0x3F | 1 << m.BURST_STATUS_ACTIVE_HELD | QUEUED | 1 << m.BURST_STATUS_ANNOUNCED \
    | 0x3F << m.BURST_STATUS_NEXT

# =============================================================================
# Helpers
# =============================================================================


def read_at(case, cycle, address):
    """Read whose access phase is the given cycle; the model fills in the
    expected data, which the case checks once it has finished."""
    transfer = case.transfer(False, address)
    case.schedule(cycle - 1, transfer)
    return transfer


def steps_until(case, cycle):
    while case.now < cycle:
        case.step()


def unlocked(case):
    """Line words until the sequencer is idle."""
    case.settle()
    case.feed_until(lambda c: not c.status_bit(m.STATUS_BUSY), 2 * m.COMMIT_BOUND, "unlock")


def served_in(case, kind):
    """Serve cycle of the operation of the kind that runs at the end of the
    last cycle stepped, or None."""
    operation = case.model.operation
    if operation is None or operation.kind != kind:
        return None
    return operation.serve


def burst_status(active, prefetch, done, next_profile, refined=False, queued=False,
                 announced=False):
    """BURST_STATUS as the register table of the specification gives it."""
    return (active | 1 << m.BURST_STATUS_ACTIVE_HELD | int(refined) << m.BURST_STATUS_REFINED
            | prefetch << m.BURST_STATUS_PREFETCH | 1 << m.BURST_STATUS_PREFETCH_HELD
            | int(done) << m.BURST_STATUS_PREFETCH_DONE | int(queued) << m.BURST_STATUS_QUEUED
            | int(announced) << m.BURST_STATUS_ANNOUNCED | next_profile << m.BURST_STATUS_NEXT)


def check_reads(case, reads):
    """reads holds (transfer, expected value, mask, text)."""
    for transfer, expected, mask, text in reads:
        seen = transfer.read_data
        shown = "nothing" if seen is None else f"{seen:#010x}"
        case.check(seen is not None and seen & mask == expected & mask,
                   f"{text}: read {shown} in cycle {transfer.complete_cycle}, "
                   f"expected {expected:#010x} under mask {mask:#010x}")


# =============================================================================
# Late switch of a profile made active by a LOAD and COMMIT
# =============================================================================


def late_switch_after_commit_case(folder):
    """Profile 0 is active. A host LOAD of profile 1 is served in h, the
    announcement of 1 arrives in h + 2 and waits for the RAM port, and the
    flag of 1 arrives in h + 4, when the active tag is 0, so its switch is
    late and swaps. A COMMIT during the LOAD is served in h + 66 and makes
    profile 1 active and refined. After the commit's copy in h + 107 the
    switch is served in h + 108, swaps in the prefetched profile 1 and saves
    the outgoing bank into profile 1. A host SAVE and then a SET of profile 1
    after the switch leave the taken prefetch complete, and the operation
    after each is served at once."""
    case = burst.BurstCase("burst_late_switch_after_commit", burst.line(700, 5060))
    first, loaded = 0, 1
    burst.start(case, [dict(profile=first),
                       dict(profile=loaded, changes=burst.swapped_entries(8, 5061))],
                ctrl=burst.burst_ctrl(save=True, words=8))
    case.note("profile 0 switched in time, which discards the staging of the stores")
    flag_first = burst.first_burst(case, first, 30)
    case.pulse(staging_clear=1)
    unlocked(case)

    case.note("LOAD of 1 served in h, announcement of 1 in h + 2, flag of 1 in h + 4")
    load = case.now + 4
    case.write_in(load - 1, m.ADDR_PROFILE_CMD, LOAD << m.PROFILE_CMD_OP | loaded)
    case.announce(loaded, load)
    steps_until(case, load + 1)
    case.check(served_in(case, "profile") == load, f"LOAD not served in {load}")
    steps_until(case, load + 2)
    flag = case.flag()
    reads = [(read_at(case, load + 6, m.ADDR_BURST_STATUS), burst_status(first, loaded, False, loaded),
              ALL, "BURST_STATUS while the prefetch waits")]

    case.note("COMMIT during the LOAD, served after it")
    case.pulse_in(load + 10, commit=1)
    commit = load + m.PROFILE_LOAD_LAST + 1
    switch = commit + m.COMMIT_BOUND
    steps_until(case, commit + 1)
    case.check(served_in(case, "commit") == commit, f"commit not served in {commit}")
    reads.append((read_at(case, commit + 2, m.ADDR_BURST_STATUS),
                  burst_status(loaded, loaded, False, loaded, refined=True), ALL,
                  "BURST_STATUS after the commit's swap"))
    complete = load + m.PROFILE_LOAD_RAM + 1 + m.PREFETCH_LAT
    reads.append((read_at(case, complete, m.ADDR_BURST_STATUS),
                  burst_status(loaded, loaded, True, loaded, refined=True), ALL,
                  "BURST_STATUS with the prefetch complete in the drain"))
    read_at(case, switch, m.ADDR_STATUS)
    reads.append((read_at(case, switch + 2, m.ADDR_BURST_STATUS),
                  burst_status(loaded, loaded, True, loaded), ALL, "BURST_STATUS after the switch"))

    case.note("host SAVE of 1 after the switch")
    case.write_in(switch + 4, m.ADDR_PROFILE_LEVEL, burst.level_data(-3, 90))
    case.write_in(switch + 6, m.ADDR_PROFILE_CMD, SAVE << m.PROFILE_CMD_OP | loaded)
    save = switch + m.COMMIT_BOUND
    save_last = save + m.PROFILE_SAVE_LAST
    steps_until(case, switch + 1)
    save_of_switch = case.model.save
    case.check(save_of_switch is not None and save_of_switch["profile"] == loaded
               and save_of_switch["first"] == switch + 1 and save_of_switch["valid"],
               "the switch does not save the committed profile 1 valid")
    steps_until(case, save + 1)
    case.check(served_in(case, "profile") == save, f"host SAVE not served in {save}")
    reads.append((read_at(case, save_last + 2, m.ADDR_BURST_STATUS),
                  burst_status(loaded, loaded, True, loaded), ALL, "BURST_STATUS after the host SAVE"))

    case.note("host SET of 1 right after the SAVE, served at once")
    set_access = save_last + 4
    case.write_in(set_access, m.ADDR_PROFILE_CMD, SET << m.PROFILE_CMD_OP | m.L_MAX << m.PROFILE_CMD_L
                  | loaded)
    reads.append((read_at(case, set_access + 3, m.ADDR_STATUS), 0, PEND_PROFILE,
                  "STATUS.PEND_PROFILE after the host SET"))
    reads.append((read_at(case, set_access + 5, m.ADDR_BURST_STATUS),
                  burst_status(loaded, loaded, True, loaded), ALL, "BURST_STATUS after the host SET"))
    steps_until(case, set_access + 2)
    case.check(served_in(case, "profile") == set_access + 1, f"host SET not served in {set_access + 1}")

    case.note("host LOAD of 0 right after the SET, served at once")
    load_access = set_access + 7
    case.write_in(load_access, m.ADDR_PROFILE_CMD, LOAD << m.PROFILE_CMD_OP | first)
    steps_until(case, load_access + 2)
    case.check(served_in(case, "profile") == load_access + 1,
               f"host LOAD not served in {load_access + 1}")
    case.wait_profile_op()
    case.read(m.ADDR_SHADOW_INFO)
    case.pulse(staging_clear=1)
    case.info(loaded)
    case.settle()

    case.note("profile 0 again, switched in time without a save")
    case.announce(first)
    case.steps(m.PREFETCH_LAT + 4)
    back = case.flag()
    case.steps(m.COMMIT_BOUND)

    words, _ = burst.close_case(case, folder)
    case.expect_switch(flag_first, flag_first + m.FLAG_ARRIVAL, "profile 0")
    case.summary.append(f"LOAD {load}, flag arrival {flag + m.FLAG_ARRIVAL}, commit {commit}, "
                        f"switch {switch}, host SAVE {save}, SET {set_access + 1}")
    case.expect_switch(flag, switch, "late switch of 1")
    case.check(not case.flag_bursts[flag].no_swap, "the late switch of 1 was taken without a swap")
    case.expect_switch(back, back + m.FLAG_ARRIVAL, "profile 0 again")
    check_reads(case, reads)
    return words, case


# =============================================================================
# A queue release right after a queue release
# =============================================================================


def double_release_case(folder):
    """Flag A of profile 1 waits for its prefetch, and a second announcement
    of 1 is queued behind its switch. A's switch is served in s, and flag B,
    now of the active profile, arrives in s + 1 together with an
    announcement of 3. The queued announcement of 1 is released in s + 1,
    B is served there without a swap, and the announcement of 3, queued
    behind B, is released in s + 2 and prefetched for the next flag, which
    is in time."""
    case = burst.BurstCase("burst_double_release", burst.line(300, 5070))
    first, repeated, third = 0, 1, 3
    burst.start(case, [dict(profile=first),
                       dict(profile=repeated, changes=burst.swapped_entries(8, 5071)),
                       dict(profile=third, changes=burst.swapped_entries(8, 5072))])
    flag_first = burst.first_burst(case, first, 30)
    case.pulse(staging_clear=1)
    unlocked(case)

    case.note("announcement of 1, flag A of 1 two cycles later, a second announcement of 1 queued")
    taken = case.now
    case.announce(repeated)
    case.steps(2)
    flag_a = case.flag()
    case.announce(repeated)
    served = taken + m.ANNOUNCE_DELAY + m.PREFETCH_LAT
    reads = [(read_at(case, served - 2, m.ADDR_BURST_STATUS),
              burst_status(first, repeated, False, repeated, queued=True, announced=True), ALL,
              "BURST_STATUS with the announcement queued")]
    steps_until(case, served - 1)

    case.note("flag B of 1 and the announcement of 3 arrive in s + 1")
    case.announce(third)
    flag_b = case.flag()
    reads.append((read_at(case, served + 1, m.ADDR_BURST_STATUS),
                  burst_status(repeated, 0, False, repeated, queued=True, announced=True),
                  SHOWN, "BURST_STATUS in s + 1"))
    reads.append((read_at(case, served + 3, m.ADDR_BURST_STATUS),
                  burst_status(repeated, third, False, third, announced=True), ALL,
                  "BURST_STATUS in s + 3"))
    read_at(case, served + 5, m.ADDR_STATUS)
    case.steps(m.PREFETCH_LAT + 8)
    case.read(m.ADDR_BURST_STATUS)
    case.note("flag C of 3, in time")
    flag_c = case.flag()
    case.steps(m.COMMIT_BOUND)

    words, _ = burst.close_case(case, folder)
    case.expect_switch(flag_first, flag_first + m.FLAG_ARRIVAL, "profile 0")
    case.summary.append(f"A arrival {flag_a + m.FLAG_ARRIVAL}, served {served}, "
                        f"B arrival {flag_b + m.FLAG_ARRIVAL}, C arrival {flag_c + m.FLAG_ARRIVAL}")
    case.expect_switch(flag_a, served, "A")
    case.expect_switch(flag_b, served + 1, "B")
    case.check(case.flag_bursts[flag_b].no_swap, "B swapped")
    case.expect_switch(flag_c, flag_c + m.FLAG_ARRIVAL, "C")
    case.check(case.flag_bursts[flag_c].profile == third, "C is not of profile 3")
    check_reads(case, reads)
    return words, case


# =============================================================================
# Reduced build: a switch that waits for a drain longer than a host LOAD
# =============================================================================


def switch_wait_drain_case(folder):
    """Reduced build, where a drain waits D_DRAIN + 2 = 38 cycles and a host
    LOAD 18. A host commit is served in s0, and the flag of another profile,
    whose prefetch is complete, arrives in s0 + 12. The switch is served in
    s0 + 38, after the commit's copy."""
    case = burst.BurstCase("reduced_switch_wait_drain", burst.line(200, 5080))
    first, other = 3, 1
    burst.start(case, [dict(profile=first),
                       dict(profile=other, changes=burst.swapped_entries(4, 5081))])
    flag_first = burst.first_burst(case, first, 20)
    case.pulse(staging_clear=1)
    case.announce(other)
    case.steps(m.PREFETCH_LAT + 4)
    unlocked(case)

    case.note("host commit served in s0, flag of the other profile in s0 + 12")
    commit = case.now + 3
    case.pulse_in(commit - 1, commit=1)
    steps_until(case, commit + 1)
    case.check(served_in(case, "commit") == commit, f"commit not served in {commit}")
    steps_until(case, commit + 12 - m.FLAG_ARRIVAL)
    flag = case.flag()
    switch = commit + m.COMMIT_BOUND
    reads = [(read_at(case, commit + 14, m.ADDR_BURST_STATUS),
              burst_status(first, other, True, other, refined=True), ALL, "BURST_STATUS in the drain")]
    read_at(case, switch, m.ADDR_STATUS)
    reads.append((read_at(case, switch + 2, m.ADDR_BURST_STATUS),
                  burst_status(other, other, True, other), ALL, "BURST_STATUS after the switch"))
    case.steps(m.COMMIT_BOUND + 4)
    case.probe((m.ADDR_STATUS, m.ADDR_IRQ_STATUS))

    words, _ = burst.close_case(case, folder)
    case.expect_switch(flag_first, flag_first + m.FLAG_ARRIVAL, "first")
    case.summary.append(f"commit {commit}, flag arrival {flag + m.FLAG_ARRIVAL}, switch {switch}")
    case.expect_switch(flag, switch, "switch behind the drain")
    check_reads(case, reads)
    return words, case


BUILDERS = [late_switch_after_commit_case, double_release_case]
RACE = [switch_wait_drain_case]
