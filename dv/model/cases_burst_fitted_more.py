# =============================================================================
# cases_burst_fitted_more.py : fitted bit at swaps beside a switch
# =============================================================================

import eru_model as m
import gen_cases as g
import cases_burst as cb
import cases_burst_fitted as bf
import cases_burst_switch as switch

PROFILE        = bf.PROFILE
OTHER          = bf.OTHER
LEVEL_WORDS    = bf.LEVEL_WORDS
CTRL_FIT       = bf.CTRL_FIT
BUSY           = 1 << m.STATUS_BUSY
EPOCH_MASK     = 0xF
FIT_WAIT       = m.COMMIT_BOUND + m.L_CHANGE_BOUND + LEVEL_WORDS + 16
LOCK_WAIT      = 150
IDLE_WAIT      = 2 * m.L_CHANGE_BOUND
TRACK_SHIFT    = 3
TRACK_INTERVAL = 24
TRACK_WAIT     = 400
TRAIN_COUNT    = 32
INSTALL_WAIT   = m.DIVIDE_CYCLES + 400

read_at = bf.read_at
steps_until = switch.steps_until
check_fitted = bf.check_fitted
wait_serve = bf.wait_serve

# =============================================================================
# Helpers
# =============================================================================


def wait_idle(case):
    """Line words until nothing runs and nothing waits in the sequencer."""
    case.settle()

    def idle(c):
        status = c.peek(m.ADDR_STATUS)
        waiting = (1 << m.STATUS_PEND_COMMIT | 1 << m.STATUS_PEND_L_CHANGE
                   | 1 << m.STATUS_PEND_FIT | 1 << m.STATUS_PEND_PROFILE | BUSY)
        return status & waiting == 0

    case.feed_until(idle, IDLE_WAIT, "idle sequencer")


def wait_accumulate(case):
    case.feed_until(lambda c: c.train_state() == m.TRAIN_ACCUMULATE, LOCK_WAIT, "trainer lock")


def flag_at(case, arrival, text, announce=True):
    """Flagged word of PROFILE, the active profile, whose flag arrives in
    the given cycle. Returns the accept cycle."""
    accept = arrival - m.FLAG_ARRIVAL
    if case.now >= accept:
        raise RuntimeError(f"{case.name}: flag at {accept} is too close")
    if announce:
        case.announce(PROFILE)
    steps_until(case, accept)
    case.note(text)
    return case.flag()


def check_no_swap(case, flag, arrival):
    case.expect_switch(flag, arrival, "same profile")
    case.check(case.flag_bursts[flag].no_swap, f"flag at {flag} swapped")


def check_both_clear(case, arrival):
    """Model state at the end of the arrival cycle: both bits clear."""
    steps_until(case, arrival + 1)
    bits = [bank.fitted for bank in case.model.banks]
    case.check(not any(bits), f"fitted bits {bits} at the end of cycle {arrival}")


def own_fit(case, text, serve=None, train=False):
    """The flagged burst's own fit: FITTED reads 0 in its swap cycle and 1
    two cycles later, and with a training run the run has paused on every
    word of the burst up to it. Returns the fit."""
    fit = wait_serve(case, "fit", FIT_WAIT, text)
    if serve is not None:
        case.check(fit.serve == serve, f"{text} served in {fit.serve}, expected {serve}")
    status = read_at(case, fit.swap - 2, m.ADDR_TRAIN_STATUS) if train else None
    swap = read_at(case, fit.swap, m.ADDR_BURST_STATUS)
    after = read_at(case, fit.swap + 2, m.ADDR_BURST_STATUS)
    steps_until(case, fit.swap + 3)
    case.settle()
    check_fitted(case, swap, False, f"{text}: in its swap cycle")
    check_fitted(case, after, True, f"{text}: after its swap")
    if train:
        state = None if status.read_data is None else status.read_data & 3
        case.check(state == m.TRAIN_LOCK, f"{text}: trainer state {state} before the fit, "
                                          "the run did not pause")
    return fit


def own_fit_after(case, fit):
    """FITTED around the swap of a fit served before the current cycle."""
    swap = read_at(case, fit.swap, m.ADDR_BURST_STATUS)
    after = read_at(case, fit.swap + 2, m.ADDR_BURST_STATUS)
    steps_until(case, fit.swap + 3)
    case.settle()
    check_fitted(case, swap, False, "last fit: in its swap cycle")
    check_fitted(case, after, True, "last fit: after its swap")


# =============================================================================
# Flag around the swap of a host commit or an L change
# =============================================================================


def operation_round(case, kind, offset, train):
    """Host commit (swap in its serve cycle s) or L change at the same L
    (swap in s + 64), with the flag of the active profile arriving in the
    swap cycle plus offset. FITTED reads 1 before and 0 after, and the
    burst's own fit follows the operation's unlock."""
    wait_idle(case)
    if train:
        wait_accumulate(case)
    case.check(bf.fitted(case), f"FITTED clear before the {kind} round")
    serve = case.now + 4
    swap = serve + (0 if kind == "commit" else m.L_CHANGE_WRITES)
    arrival = swap + offset
    case.note(f"{kind} served in {serve}, flag in swap {offset:+d}")
    case.pulse_in(serve - 1, **{kind: 1})
    before = read_at(case, serve - 3 if kind == "commit" else arrival - 1, m.ADDR_BURST_STATUS)
    after = read_at(case, max(arrival + 1, serve + 1), m.ADDR_BURST_STATUS)
    flag = flag_at(case, arrival, f"flag of the active profile in the {kind} swap {offset:+d}")
    steps_until(case, serve + 1)
    operation = case.model.operation
    case.check(operation is not None and operation.kind == kind and operation.serve == serve
               and operation.swap == swap, f"{kind} not served in {serve} with its swap in {swap}")
    if train:
        case.check(case.train_state() == m.TRAIN_ACCUMULATE,
                   f"trainer not accumulating at the {kind} serve")
    check_both_clear(case, max(arrival, swap))
    case.settle()
    check_fitted(case, before, True, f"{kind} {offset:+d}: before the flag")
    check_fitted(case, after, False, f"{kind} {offset:+d}: after the flag and the swap")
    check_no_swap(case, flag, arrival)
    unlock = swap + m.D_DRAIN + 2
    own_fit(case, f"{kind} {offset:+d}: the burst's own fit",
            max(unlock, arrival + LEVEL_WORDS + 4), train)


def commit_swap_case(folder):
    """Section 15.6: a switch without a swap clears both fitted bits, which
    wins over the swap of a host commit in the same cycle (the commit takes
    the shadow's bit). The flag arrives in the commit's swap cycle and one
    cycle before and after it, and a training run with LEVEL set pauses on
    the new burst's words up to its own fit (Section 15.8)."""
    case = cb.BurstCase("burst_fitted_commit_swap", cb.line(1100, 7600, level="clean"))
    cb.start(case, [dict(profile=PROFILE)], ctrl=CTRL_FIT)
    fit = bf.fitted_burst(case)
    case.note("RETRAIN before the first fit's swap")
    case.pulse(retrain=1)
    steps_until(case, fit.copy + 1)
    for offset in (0, -1, 1):
        operation_round(case, "commit", offset, True)
    case.read(m.ADDR_TRAIN_STATUS)
    return cb.close_case(case, folder)


def change_swap_case(folder):
    """Section 15.6: the swap of an L change keeps the outgoing bank's
    fitted bit, and a switch without a swap in the same cycle clears it.
    The flag arrives in the swap cycle s + 64 of an L change to the same L,
    and one cycle after it in the drain."""
    case = cb.BurstCase("burst_fitted_change_swap", cb.line(900, 7610, level="clean"))
    cb.start(case, [dict(profile=PROFILE)], ctrl=CTRL_FIT)
    case.write(m.ADDR_L_NEXT, m.L_MAX)
    fit = bf.fitted_burst(case)
    case.note("RETRAIN before the first fit's swap")
    case.pulse(retrain=1)
    steps_until(case, fit.copy + 1)
    for offset in (0, 1):
        operation_round(case, "l_change", offset, True)
    case.read(m.ADDR_TRAIN_STATUS)
    return cb.close_case(case, folder)


# =============================================================================
# Flag around the swap cycle of a level fit
# =============================================================================


def fit_swap_case(folder):
    """Section 15.6: a flag that arrives before or in the swap cycle t + 79
    of a served fit ends it, with no swap and BUSY 0 two cycles after the
    arrival. A flag one cycle after the swap finds the bank fitted and
    clears both bits in the drain. Each flag's own fit is the next one met."""
    case = cb.BurstCase("burst_fitted_fit_swap", cb.line(800, 7620))
    cb.start(case, [dict(profile=PROFILE)], ctrl=CTRL_FIT)
    fit = bf.fitted_burst(case)
    for offset in (-1, 0, 1):
        arrival = fit.swap + offset
        ended = offset <= 0
        epoch = case.peek(m.ADDR_ACTIVE_INFO) & EPOCH_MASK
        before = read_at(case, arrival - 1, m.ADDR_BURST_STATUS)
        after = read_at(case, arrival + 1, m.ADDR_BURST_STATUS)
        info = read_at(case, arrival + 3, m.ADDR_ACTIVE_INFO)
        status = read_at(case, arrival + 5, m.ADDR_STATUS)
        flag = flag_at(case, arrival, f"flag of the active profile in the fit's swap {offset:+d}")
        check_both_clear(case, arrival)
        case.check((case.model.operation is not None and case.model.operation.kind == "abort") == ended,
                   f"fit {offset:+d}: ended is not {ended}")
        steps_until(case, arrival + 6)
        case.settle()
        check_fitted(case, before, False, f"fit {offset:+d}: before the flag")
        check_fitted(case, after, False, f"fit {offset:+d}: after the flag")
        expected_epoch = epoch if ended else (epoch + 1) % m.EPOCHS
        seen = None if info.read_data is None else info.read_data & EPOCH_MASK
        case.check(seen == expected_epoch, f"fit {offset:+d}: epoch {seen}, expected {expected_epoch}")
        busy = None if status.read_data is None else status.read_data & BUSY != 0
        case.check(busy == (not ended), f"fit {offset:+d}: BUSY {busy} at the arrival + 5")
        check_no_swap(case, flag, arrival)
        serve = arrival + LEVEL_WORDS + 4 if ended else fit.copy + 1
        fit = wait_serve(case, "fit", FIT_WAIT, f"fit after {offset:+d}")
        case.check(fit.serve == serve, f"fit after {offset:+d} served in {fit.serve}, expected {serve}")
    own_fit_after(case, fit)
    return cb.close_case(case, folder)


# =============================================================================
# Flag in the first busy cycle of a host profile operation
# =============================================================================


def profile_first_case(folder):
    """Section 15.6: a switch without a swap in the first busy cycle h + 1
    of a host SET, SAVE and LOAD of another profile clears the bit, and the
    burst's own fit is served after the operation's last busy cycle. The
    LOAD's staging is discarded by that fit."""
    case = cb.BurstCase("burst_fitted_profile_first", cb.line(1000, 7630))
    cb.start(case, [dict(profile=PROFILE), dict(profile=OTHER)], ctrl=CTRL_FIT)
    bf.fitted_burst(case)
    last_busy = {cb.SET: m.PROFILE_SET_LAST, cb.SAVE: m.PROFILE_SAVE_LAST,
                 cb.LOAD: m.PROFILE_LOAD_LAST}
    for op, name in ((cb.SET, "SET"), (cb.SAVE, "SAVE"), (cb.LOAD, "LOAD")):
        wait_idle(case)
        case.check(bf.fitted(case), f"FITTED clear before the {name}")
        case.announce(PROFILE)
        case.steps(m.PREFETCH_LAT + 4)
        serve = case.now + 4
        arrival = serve + 1
        case.note(f"host {name} of another profile served in {serve}")
        case.write_in(serve - 1, m.ADDR_PROFILE_CMD, op << m.PROFILE_CMD_OP | m.L_MAX << m.PROFILE_CMD_L
                      | OTHER)
        before = read_at(case, serve - 3, m.ADDR_BURST_STATUS)
        after = read_at(case, arrival + 1, m.ADDR_BURST_STATUS)
        flag = flag_at(case, arrival, f"flag of the active profile in the {name}'s first busy cycle",
                       announce=False)
        steps_until(case, serve + 1)
        operation = case.model.operation
        case.check(operation is not None and operation.kind == "profile" and operation.serve == serve,
                   f"{name} not served in {serve}")
        check_both_clear(case, arrival)
        case.settle()
        check_fitted(case, before, True, f"{name}: before the flag")
        check_fitted(case, after, False, f"{name}: after the flag")
        check_no_swap(case, flag, arrival)
        unlock = serve + last_busy[op] + 1
        own_fit(case, f"{name}: the burst's own fit", max(unlock, arrival + LEVEL_WORDS + 4))
    case.probe((m.ADDR_STATUS, m.ADDR_IRQ_STATUS))
    case.pulse(staging_clear=1)
    return cb.close_case(case, folder)


# =============================================================================
# Shadow bit left by a swap beside a switch without a swap
# =============================================================================


def stale_shadow_case(folder):
    """Section 15.6: the flag arrives in the swap cycle of a host commit and
    of an L change, so the outgoing bank becomes the shadow with its bit
    set, which the switch clears. A COMMIT written in the drain is served
    at the unlock, ahead of the burst's pending fit (Section 15.11), and
    takes the shadow's bit as the copy left it, so FITTED stays 0 until the
    fit swaps."""
    case = cb.BurstCase("burst_fitted_stale_shadow", cb.line(1000, 7640))
    cb.start(case, [dict(profile=PROFILE)], ctrl=CTRL_FIT)
    case.write(m.ADDR_L_NEXT, m.L_MAX)
    bf.fitted_burst(case)
    for kind in ("commit", "l_change"):
        wait_idle(case)
        case.check(bf.fitted(case), f"FITTED clear before the {kind}")
        serve = case.now + 4
        swap = serve + (0 if kind == "commit" else m.L_CHANGE_WRITES)
        copy = swap + m.D_DRAIN + 1
        case.note(f"{kind} served in {serve}, flag in its swap cycle")
        case.pulse_in(serve - 1, **{kind: 1})
        flag = flag_at(case, swap, f"flag of the active profile in the {kind}'s swap cycle")
        check_both_clear(case, swap)
        check_no_swap(case, flag, swap)
        case.note("COMMIT in the drain, served at the unlock before the fit")
        case.pulse_in(swap + 8, commit=1)
        drain = read_at(case, copy - 1, m.ADDR_BURST_STATUS)
        steps_until(case, serve + 2)
        commit = wait_serve(case, "commit", IDLE_WAIT, f"COMMIT after the {kind}")
        case.check(commit.serve == copy + 1, f"COMMIT served in {commit.serve}, expected {copy + 1}")
        case.check(case.model.pending["fit"], "no fit pending at the second commit")
        after = read_at(case, commit.swap + 2, m.ADDR_BURST_STATUS)
        late = read_at(case, commit.copy, m.ADDR_BURST_STATUS)
        steps_until(case, commit.copy + 1)
        case.settle()
        check_fitted(case, drain, False, f"{kind}: in the drain")
        check_fitted(case, after, False, f"{kind}: after the second commit's swap")
        check_fitted(case, late, False, f"{kind}: in the second commit's copy cycle")
        own_fit(case, f"{kind}: the burst's own fit", commit.copy + 1)
    case.probe((m.ADDR_STATUS, m.ADDR_ACTIVE_INFO))
    return cb.close_case(case, folder)


# =============================================================================
# Flag in the swap cycle of a tracker commit
# =============================================================================


def tracker_swap_case(folder):
    """Section 15.6: the swap of a tracker commit takes the shadow's set
    bit, and a switch without a swap in the same cycle clears both. The
    tracker commit's serve cycle is found by a first build without the
    flag, whose stimulus is the same up to the flag."""
    serve = tracker_build(None, None)
    return tracker_build(folder, serve)


def tracker_build(folder, serve):
    case = cb.BurstCase("burst_fitted_tracker_swap", cb.line(800, 7650))
    case.write(m.ADDR_TRACK_CTRL, g.track_ctrl(TRACK_SHIFT, TRACK_INTERVAL))
    cb.start(case, [dict(profile=PROFILE)], ctrl=CTRL_FIT, tracking=1)
    bf.fitted_burst(case)
    wait_idle(case)
    earliest = case.now + 8
    if serve is None:
        for _ in range(TRACK_WAIT):
            operation = case.model.operation
            if operation is not None and operation.kind == "track" and operation.serve >= earliest:
                return operation.serve
            case.step()
        raise RuntimeError(f"{case.name}: no tracker commit within {TRACK_WAIT} words")
    case.check(bf.fitted(case), "FITTED clear before the tracker commit")
    before = read_at(case, serve - 1, m.ADDR_BURST_STATUS)
    after = read_at(case, serve + 1, m.ADDR_BURST_STATUS)
    case.note(f"tracker commit due in {serve}")
    flag = flag_at(case, serve, "flag of the active profile in the tracker commit's swap cycle")
    steps_until(case, serve + 1)
    operation = case.model.operation
    case.check(operation is not None and operation.kind == "track" and operation.serve == serve,
               f"tracker commit not served in {serve}")
    check_both_clear(case, serve)
    case.settle()
    check_fitted(case, before, True, "before the flag")
    check_fitted(case, after, False, "after the flag and the tracker commit's swap")
    check_no_swap(case, flag, serve)
    own_fit(case, "the burst's own fit", serve + m.COMMIT_BOUND)
    case.probe((m.ADDR_STATUS, m.ADDR_ACTIVE_INFO))
    return cb.close_case(case, folder)


# =============================================================================
# Swapping switch behind a copy cycle
# =============================================================================


def switch_copy_case(folder):
    """Section 15.4 and 15.6: the flag of another profile, whose prefetch
    is complete, arrives in the copy cycle of a level fit, so the switch is
    late by one cycle and swaps in s = copy + 1. The copy takes the set bit
    into the shadow, and the switch clears the new active bank's bit.
    The flag of PROFILE after the other burst's fit swaps back in time."""
    case = cb.BurstCase("burst_fitted_switch_copy", cb.line(700, 7660))
    cb.start(case, [dict(profile=PROFILE), dict(profile=OTHER)], ctrl=CTRL_FIT)
    fit = bf.fitted_burst(case)
    case.announce(OTHER)
    arrival = fit.copy
    before = read_at(case, arrival - 1, m.ADDR_BURST_STATUS)
    late = read_at(case, arrival + 1, m.ADDR_BURST_STATUS)
    after = read_at(case, arrival + 3, m.ADDR_BURST_STATUS)
    steps_until(case, arrival - m.FLAG_ARRIVAL)
    case.note("flag of another profile in the fit's copy cycle")
    flag = case.flag()
    steps_until(case, arrival + 2)
    case.check(not case.model.banks[case.model.active].fitted, "new active bank fitted after the switch")
    case.settle()
    check_fitted(case, before, True, "before the flag")
    check_fitted(case, late, True, "in the switch's serve cycle")
    check_fitted(case, after, False, "after the switch")
    case.expect_switch(flag, arrival + 1, "switch behind the copy")
    case.check(not case.flag_bursts[flag].no_swap, f"flag at {flag} did not swap")
    own_fit(case, "the other burst's own fit", arrival + 1 + m.COMMIT_BOUND)
    back_arrival = case.now + m.PREFETCH_LAT + 8
    case.announce(PROFILE)
    back = read_at(case, back_arrival + 1, m.ADDR_BURST_STATUS)
    flag_back = flag_at(case, back_arrival, "flag of the first profile, in time", announce=False)
    steps_until(case, back_arrival + 2)
    case.settle()
    check_fitted(case, back, False, "after the switch back")
    case.expect_switch(flag_back, back_arrival, "switch back")
    own_fit(case, "the first profile's fit", back_arrival + m.COMMIT_BOUND)
    return cb.close_case(case, folder)


# =============================================================================
# Flag in the serve cycle of a training install
# =============================================================================


def install_swap_case(folder):
    """Section 15.12: a switch without a swap and a training install served
    in the same cycle are both served, and the new active bank's fitted bit
    is clear although the install keeps the outgoing bank's set bit. The
    install's serve cycle is found by a first build without the flag."""
    serve = install_build(None, None)
    return install_build(folder, serve)


def install_build(folder, serve):
    case = cb.BurstCase("burst_fitted_install_swap", cb.line(1400, 7670, level="clean"))
    case.write(m.ADDR_TRAIN_COUNT, TRAIN_COUNT)
    cb.start(case, [dict(profile=PROFILE)], ctrl=CTRL_FIT)
    fit = bf.fitted_burst(case)
    case.note("RETRAIN before the first fit's swap")
    case.pulse(retrain=1)
    steps_until(case, fit.copy + 1)
    case.feed_until(lambda c: c.train_state() == m.TRAIN_LOAD, 2 * LOCK_WAIT, "trainer load")
    if serve is None:
        for _ in range(INSTALL_WAIT):
            operation = case.model.operation
            if operation is not None and operation.kind == "load":
                return operation.serve
            case.step()
        raise RuntimeError(f"{case.name}: no training install within {INSTALL_WAIT} words")
    case.check(bf.fitted(case), "FITTED clear before the install")
    before = read_at(case, serve - 1, m.ADDR_BURST_STATUS)
    after = read_at(case, serve + 1, m.ADDR_BURST_STATUS)
    case.note(f"training install due in {serve}")
    flag = flag_at(case, serve, "flag of the active profile in the install's serve cycle")
    steps_until(case, serve + 1)
    operation = case.model.operation
    case.check(operation is not None and operation.kind == "load" and operation.serve == serve
               and operation.swap == serve, f"training install not served and swapped in {serve}")
    check_both_clear(case, serve)
    case.settle()
    check_fitted(case, before, True, "before the flag")
    check_fitted(case, after, False, "after the flag and the install's swap")
    check_no_swap(case, flag, serve)
    own_fit(case, "the burst's own fit", serve + m.COMMIT_BOUND)
    case.probe((m.ADDR_STATUS, m.ADDR_TRAIN_STATUS, m.ADDR_IRQ_STATUS))
    return cb.close_case(case, folder)


BUILDERS = [commit_swap_case, change_swap_case, fit_swap_case, profile_first_case, stale_shadow_case,
            tracker_swap_case, switch_copy_case, install_swap_case]
