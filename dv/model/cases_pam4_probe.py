# =============================================================================
# cases_pam4_probe.py : PAM4 edge cases and the mode race stress
# =============================================================================

import numpy as np

import eru_model as m
import gen_cases as g
import cases_pam4_modes as modes

NRZ, PAM4     = modes.NRZ, modes.PAM4
SWAP          = m.L_CHANGE_WRITES       # swap of a mode change, from its serve
LIVE_CYCLES   = 60
RACE_TRAIN    = 32                      # tap symbols of a race training run
RACE_INTERVAL = 16
RACE_TIMEOUT  = 96                      # words, so that a run that cannot lock leaves the tracker soon
RACE_ACTION   = 0.04                    # chance of a host action in a cycle with the bus free

# =============================================================================
# Helpers
# =============================================================================


def mode_name(mode):
    return ("NRZ", "PAM4")[mode]


def change_at_idle(case, traffic, **fields):
    """L_CHANGE with the L_NEXT already written, served in the cycle after
    its access. Returns the serve cycle."""
    traffic.while_apb(case)
    traffic.until(case, modes.idle_sequencer, m.DIVIDE_CYCLES + 4 * m.INSTALL_BOUND, "idle sequencer")
    w = case.now + 2
    case.pulse_in(w, l_change=1, **fields)
    traffic.while_apb(case)
    return w + 1


def acquire(case, traffic):
    """Host commit of the shadow, which sets ACQUIRED."""
    case.pulse(commit=1)
    traffic.while_apb(case)
    traffic.until(case, modes.idle_sequencer, m.COMMIT_BOUND + 4, "commit unlock")
    case.check(modes.field(modes.status(case), m.STATUS_ACQUIRED) == 1, "commit did not set ACQUIRED")


def tracker_epoch_start(swap, epoch):
    """Output cycle and epoch of the first word decoded after a swap."""
    return swap + 2 + m.RELEASE_TO_OUT, epoch % m.EPOCHS


def check_resized(case, start, mode, memory, memory_next, what):
    expected = modes.resized_table(start, modes.pattern_width(mode, memory),
                                   modes.pattern_width(mode, memory_next))
    case.check(modes.active_mode(case) == mode and modes.active_memory(case) == memory_next
               and (case.active_table() == expected).all(), f"{what}: L change table or L wrong")


def live(case, traffic, cycles=LIVE_CYCLES):
    traffic.cycles(case, cycles)
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_ACTIVE_INFO)
    traffic.while_apb(case)


# =============================================================================
# L_NEXT around a mode change
# =============================================================================


def l_next_in_serve_case(folder):
    """A mode change that waited behind a host commit, with L_NEXT written in
    its serve cycle: the old value is used and the new one is kept for the
    next L change."""
    case = modes.nrz_start("probe_l_next_in_serve", 5000, lines=700)
    pam4 = modes.pam4_line(500, 5001)
    traffic = modes.Traffic(5002)
    traffic.while_apb(case)
    traffic.cycles(case, m.COMMIT_BOUND + 10)

    case.note("mode change to PAM4 L_p 2 behind a commit, L_NEXT = PAM4 L_p 1 in its serve cycle")
    serve = modes.behind_commit(case, traffic, PAM4, 2)
    case.write_in(serve, m.ADDR_L_NEXT, modes.l_next(PAM4, 1))
    served = modes.probe(case, serve + 2, m.ADDR_STATUS)
    kept = modes.probe(case, serve + 4, m.ADDR_L_NEXT)
    _, dark = modes.mode_swap(case, traffic, serve, PAM4, 2, pam4, first=False)
    case.check(modes.field(served.read_data, m.STATUS_BUSY) == 1
               and modes.field(served.read_data, m.STATUS_PEND_L_CHANGE) == 0
               and kept.read_data == modes.l_next(PAM4, 1), "L_NEXT in the serve cycle not kept")
    acquire(case, traffic)
    traffic.cycles(case, 20)

    case.note("L change with the kept L_NEXT")
    start = case.active_table()
    serve = change_at_idle(case, traffic)
    traffic.until_cycle(case, serve + m.L_CHANGE_BOUND)
    check_resized(case, start, PAM4, 2, 1, "kept L_NEXT")
    live(case, traffic)
    return modes.finish(case, folder, {dark})


def l_next_after_serve_case(folder):
    """L_NEXT rewritten in s+1, s+32 and s+62 of a mode change into NRZ,
    once to the other mode: the mode change keeps the value of s, and the
    next L change takes the last value written."""
    case = g.Case("probe_l_next_after_serve")
    case.line = modes.pam4_line(300, 5010)
    nrz = g.Line(600, g.SHORT, "mid", 5011)
    traffic = modes.Traffic(5012)
    modes.bring_up_pam4(case, 2)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    traffic.while_apb(case)
    traffic.cycles(case, 30)

    case.note("mode change to NRZ L 5, L_NEXT rewritten after its serve")
    serve = modes.request_change(case, traffic, NRZ, 5) + 1
    for offset, value in ((1, modes.l_next(PAM4, 1)), (32, modes.l_next(NRZ, 2)),
                          (62, modes.l_next(NRZ, 3))):
        case.write_in(serve + offset, m.ADDR_L_NEXT, value)
    _, dark = modes.mode_swap(case, traffic, serve, NRZ, 5, nrz, first=False)
    acquire(case, traffic)
    traffic.cycles(case, 20)

    case.note("L change with the last L_NEXT, NRZ L 3")
    start = case.active_table()
    serve = change_at_idle(case, traffic)
    traffic.until_cycle(case, serve + m.L_CHANGE_BOUND)
    check_resized(case, start, NRZ, 5, 3, "last L_NEXT")
    live(case, traffic)
    return modes.finish(case, folder, {dark})


# =============================================================================
# Tracker commit pending at a mode change
# =============================================================================


def tracking_start(name, seed):
    case = modes.nrz_start(name, seed, lines=900)
    case.write(m.ADDR_TRACK_CTRL, g.track_ctrl(5, RACE_INTERVAL))
    case.write(m.ADDR_L_NEXT, modes.l_next(PAM4, 2))
    case.tracking = 1
    case.pulse()
    return case


def dark_epoch(dark):
    return max(dark)[1]


def track_after_mode(case, traffic, serve, data, dark, what):
    """The tracker commit pending through the mode change is served in the
    first unlocked cycle, and the host commit behind it acquires."""
    case.check(modes.field(data["done"], m.STATUS_PEND_TRACK) == 1
               and modes.field(data["later"], m.STATUS_BUSY) == 1
               and modes.field(data["later"], m.STATUS_PEND_TRACK) == 0,
               f"{what}: tracker commit not served at the unlock")
    dark.add(tracker_epoch_start(serve + m.L_CHANGE_BOUND, dark_epoch(dark) + 1))
    done = modes.probe(case, serve + m.L_CHANGE_BOUND + m.COMMIT_BOUND + 4, m.ADDR_IRQ_STATUS)
    traffic.while_apb(case)
    traffic.until_cycle(case, serve + m.L_CHANGE_BOUND + m.COMMIT_BOUND + 6)
    case.check(modes.field(done.read_data, m.IRQ_TRACK_COMMIT) == 1, f"{what}: no TRACK_COMMIT")
    acquire(case, traffic)


def track_pending_at_mode_case(folder):
    """Tracker commit request in the cycle a mode change reaches an idle
    sequencer: the mode change goes first and the tracker commit waits."""
    case = tracking_start("probe_track_pending_at_mode", 5020)
    pam4 = modes.pam4_line(600, 5021)
    traffic = modes.Traffic(5022)
    traffic.while_apb(case)
    traffic.cycles(case, 60)

    request = g.next_tracker_request(case, case.now + 4)
    case.note(f"L_CHANGE to PAM4 reaching the sequencer with the tracker request of cycle {request}")
    case.pulse_in(request - 1, l_change=1)
    pending = modes.probe(case, request + 2, m.ADDR_STATUS)
    data, start = modes.mode_swap(case, traffic, request, PAM4, 2, pam4, first=False)
    case.check(modes.field(pending.read_data, m.STATUS_BUSY) == 1
               and modes.field(pending.read_data, m.STATUS_PEND_TRACK) == 1
               and modes.field(pending.read_data, m.STATUS_PEND_L_CHANGE) == 0,
               "mode change not served before the tracker commit")
    dark = {start}
    track_after_mode(case, traffic, request, data, dark, "request with the mode change")
    live(case, traffic)
    case.tracking = 0
    case.pulse()
    traffic.while_apb(case)
    return modes.finish(case, folder, dark)


def track_behind_commit_case(folder):
    """Tracker commit request in the serve cycle of a host commit, and a
    mode change requested in the commit's drain: both wait, the mode change
    is served first and the tracker commit after its unlock."""
    case = tracking_start("probe_track_behind_commit", 5030)
    pam4 = modes.pam4_line(600, 5031)
    traffic = modes.Traffic(5032)
    traffic.while_apb(case)
    traffic.cycles(case, 60)

    request = g.next_tracker_request(case, case.now + 4)
    case.note(f"host commit with the tracker request of cycle {request}, L_CHANGE in its drain")
    case.pulse_in(request - 1, commit=1)
    case.pulse_in(request + 3, l_change=1)
    waiting = modes.probe(case, request + 6, m.ADDR_STATUS)
    serve = request + m.COMMIT_BOUND
    pending = modes.probe(case, serve + 2, m.ADDR_STATUS)
    data, start = modes.mode_swap(case, traffic, serve, PAM4, 2, pam4, first=False)
    case.check(modes.field(waiting.read_data, m.STATUS_PEND_TRACK) == 1
               and modes.field(waiting.read_data, m.STATUS_PEND_L_CHANGE) == 1,
               "tracker commit and L change not both waiting")
    case.check(modes.field(pending.read_data, m.STATUS_PEND_TRACK) == 1
               and modes.field(pending.read_data, m.STATUS_PEND_L_CHANGE) == 0,
               "mode change not served first at the unlock")
    dark = {start}
    track_after_mode(case, traffic, serve, data, dark, "request behind a commit")
    live(case, traffic)
    case.tracking = 0
    case.pulse()
    traffic.while_apb(case)
    return modes.finish(case, folder, dark)


# =============================================================================
# Shadow write in the cycle before the serve
# =============================================================================


def shadow_write_before_mode_case(folder):
    """A host shadow write waits on a commit's lock and completes in the
    unlock cycle, where it holds off the waiting mode change. The mode
    change is served in the next cycle during the staging it started, so
    the staging is lost."""
    case = modes.nrz_start("probe_shadow_write_before_mode", 5040, lines=700)
    pam4 = modes.pam4_line(500, 5041)
    traffic = modes.Traffic(5042, idle=0.05)
    case.write(m.ADDR_L_NEXT, modes.l_next(PAM4, 2))
    traffic.while_apb(case)
    traffic.cycles(case, m.COMMIT_BOUND + 10)
    traffic.until(case, modes.idle_sequencer, 4 * m.COMMIT_BOUND, "idle sequencer")

    w = case.now + 2
    unlock = w + 1 + m.COMMIT_BOUND
    case.note("commit, L_CHANGE waiting behind it, a shadow write waiting on the lock")
    case.pulse_in(w, commit=1)
    case.pulse_in(w + 2, l_change=1)
    case.write_in(w + 4, m.ADDR_SHADOW_TABLE + 4 * 21, m.table_write_data((100, -100)))
    write = case.intended[-1][0]
    serve = unlock + 1
    lost = modes.probe(case, serve + 2, m.ADDR_STATUS)
    data, dark = modes.mode_swap(case, traffic, serve, PAM4, 2, pam4, first=False)
    case.check(write.complete_cycle == unlock, f"shadow write completed in cycle {write.complete_cycle}, "
               f"the unlock is {unlock}")
    case.check(modes.field(lost.read_data, m.STATUS_BUSY) == 1
               and modes.field(lost.read_data, m.STATUS_STAGING) == 0
               and modes.field(lost.read_data, m.STATUS_STAGING_LOST) == 1,
               "mode change not served after the write, or staging not lost")
    case.check(modes.field(data["irq"], m.IRQ_STAGING_LOST) == 1, "no STAGING_LOST event")

    case.note("STAGING_CLEAR and a commit")
    case.pulse(staging_clear=1)
    traffic.while_apb(case)
    acquire(case, traffic)
    live(case, traffic)
    return modes.finish(case, folder, {dark})


# =============================================================================
# RETRAIN around the swap
# =============================================================================


def retrain_at(case, traffic, mode, memory, line, offset):
    """Mode change with a RETRAIN reaching the trainer in s + offset, then
    a lock on words of the new mode. Returns the dark span."""
    case.note(f"mode change to {mode_name(mode)}, RETRAIN reaching the trainer in s + {offset}")
    serve = modes.request_change(case, traffic, mode, memory) + 1
    case.pulse_in(serve + offset - 1, retrain=1)
    started = modes.probe(case, serve + offset + 1, m.ADDR_TRAIN_STATUS)
    _, dark = modes.mode_swap(case, traffic, serve, mode, memory, line, reads=False)
    case.check(modes.field(started.read_data, 0, 2) == m.TRAIN_LOCK
               and modes.field(started.read_data, m.TRAIN_STATUS_COUNT, 19) == 0,
               f"RETRAIN in s + {offset} did not restart the trainer")
    modes.lock_in_new_mode(case, traffic, mode, serve)
    traffic.cycles(case, 10)
    case.read_training()
    traffic.while_apb(case)
    return dark


def retrain_swap_case(folder, name, seed, offsets):
    """Two mode changes, NRZ to PAM4 with the trainer idle and back with it
    accumulating, each with a RETRAIN near its swap."""
    case = modes.nrz_start(name, seed, lines=900)
    nrz = case.line
    pam4 = modes.pam4_line(600, seed + 1)
    case.write(m.ADDR_TRAIN_COUNT, 4096)
    traffic = modes.Traffic(seed + 2)
    traffic.while_apb(case)
    traffic.cycles(case, 20)
    dark = {retrain_at(case, traffic, PAM4, 2, pam4, offsets[0]),
            retrain_at(case, traffic, NRZ, 5, nrz, offsets[1])}
    return modes.finish(case, folder, dark)


def retrain_kept_load_mode_case(folder):
    """RETRAIN reaching the trainer after a training load is served, with a
    mode change requested during the load: the RETRAIN takes effect in the
    load's last busy cycle in NRZ, the mode change is served in the next
    cycle and restarts the run in PAM4 in s+1."""
    case = modes.nrz_start("probe_retrain_kept_load_mode", 5070, lines=1400)
    pam4 = modes.pam4_line(500, 5071)
    traffic = modes.Traffic(5072)
    case.write(m.ADDR_TRAIN_COUNT, RACE_TRAIN)
    case.write(m.ADDR_L_NEXT, modes.l_next(PAM4, 2))
    case.pulse(retrain=1)
    traffic.while_apb(case)
    traffic.until(case, lambda c: c.train_state() == m.TRAIN_LOAD, 3 * modes.LOCK_WORDS, "load request")
    traffic.until(case, lambda c: c.status_bit(m.STATUS_BUSY) == 1
                  and c.status_bit(m.STATUS_PEND_LOAD) == 0,
                  m.DIVIDE_CYCLES + 2 * m.INSTALL_BOUND, "load serve")
    load = case.now - 1
    last_busy = load + m.INSTALL_BOUND - 1
    serve = last_busy + 1

    case.note(f"load served in cycle {load}, L_CHANGE to PAM4 and RETRAIN during it")
    case.pulse_in(load + 4, l_change=1)
    case.pulse_in(load + 20, retrain=1)
    kept = modes.probe(case, load + 23, m.ADDR_TRAIN_STATUS)
    case.write_in(serve - 8, m.ADDR_IRQ_STATUS, m.IRQ_MASK)
    ended = modes.probe(case, serve - 4, m.ADDR_TRAIN_STATUS)
    restarted = modes.probe(case, serve + 2, m.ADDR_TRAIN_STATUS)
    data, dark = modes.mode_swap(case, traffic, serve, PAM4, 2, pam4, first=False)
    case.check(modes.field(kept.read_data, 0, 2) == m.TRAIN_LOAD, "RETRAIN during the load not kept")
    case.check(modes.field(ended.read_data, 0, 2) == m.TRAIN_LOAD
               and modes.field(restarted.read_data, 0, 2) == m.TRAIN_LOCK
               and modes.field(restarted.read_data, m.TRAIN_STATUS_DONE) == 0,
               "kept RETRAIN did not restart the trainer at the end of the load")
    case.check(modes.field(data["irq"], m.IRQ_TRAIN_DONE) == 1, "no TRAIN_DONE")
    modes.lock_in_new_mode(case, traffic, PAM4, serve)
    traffic.cycles(case, 10)
    return modes.finish(case, folder, {dark})


# =============================================================================
# Two mode changes back to back
# =============================================================================


def mode_back_to_back_case(folder):
    """A second L_CHANGE written in the lock of a mode change into PAM4
    waits and is served at the unlock, as a mode change into NRZ at L 4 by
    an L_NEXT written after the first serve."""
    case = modes.nrz_start("probe_mode_back_to_back", 5080, lines=900)
    nrz = case.line
    pam4 = modes.pam4_line(500, 5081)
    traffic = modes.Traffic(5082)
    traffic.while_apb(case)
    traffic.cycles(case, m.COMMIT_BOUND + 10)

    case.note("mode change to PAM4 behind a commit, a second L_CHANGE after its serve")
    serve = modes.behind_commit(case, traffic, PAM4, 2)
    case.write_in(serve + 1, m.ADDR_L_NEXT, modes.l_next(NRZ, 4))
    case.pulse_in(serve + 3, l_change=1)
    both = modes.probe(case, serve + 6, m.ADDR_STATUS)
    data, first = modes.mode_swap(case, traffic, serve, PAM4, 2, pam4, first=False)
    case.check(modes.field(both.read_data, m.STATUS_PEND_L_CHANGE) == 1, "second L_CHANGE not pending")
    case.check(modes.field(data["later"], m.STATUS_BUSY) == 1
               and modes.field(data["later"], m.STATUS_PEND_L_CHANGE) == 0,
               "second mode change not served at the unlock")
    second_serve = serve + m.L_CHANGE_BOUND
    _, second = modes.mode_swap(case, traffic, second_serve, NRZ, 4, nrz, first=False, reads=False)
    modes.read_both_tables(case, traffic)
    acquire(case, traffic)
    live(case, traffic)
    return modes.finish(case, folder, {first, second})


def request_in_serve_case(folder):
    """A second L_CHANGE reaching the sequencer in the serve cycle of a mode
    change that waited behind a host commit, with L_NEXT written after that
    serve. The specification keeps such a request pending for a second
    operation, a mode change back into NRZ at L 4 at the unlock."""
    case = modes.nrz_start("probe_request_in_serve", 5130, lines=900)
    nrz = case.line
    pam4 = modes.pam4_line(500, 5131)
    traffic = modes.Traffic(5132)
    traffic.while_apb(case)
    traffic.cycles(case, m.COMMIT_BOUND + 10)

    case.note("mode change to PAM4 behind a commit, a second L_CHANGE reaching it in its serve cycle")
    serve = modes.behind_commit(case, traffic, PAM4, 2)
    case.pulse_in(serve - 1, l_change=1)
    case.write_in(serve + 2, m.ADDR_L_NEXT, modes.l_next(NRZ, 4))
    pending = modes.probe(case, serve + 4, m.ADDR_STATUS)
    data, first = modes.mode_swap(case, traffic, serve, PAM4, 2, pam4, first=False)
    dark = {first}
    if modes.field(data["later"], m.STATUS_BUSY) == 1:
        _, second = modes.mode_swap(case, traffic, serve + m.L_CHANGE_BOUND, NRZ, 4, nrz, first=False,
                                    reads=False)
        dark.add(second)

    # past the bound of a second mode change, whether or not one was served
    traffic.until_cycle(case, serve + 2 * m.L_CHANGE_BOUND + 8)
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_ACTIVE_INFO)
    case.read(m.ADDR_IRQ_STATUS)
    traffic.while_apb(case)
    traffic.cycles(case, m.LATENCY + 10)
    case.summary.append("model: second L_CHANGE "
                        + ("pending" if modes.field(pending.read_data, m.STATUS_PEND_L_CHANGE) else "merged"))
    return modes.finish(case, folder, dark)


def mode_in_drain_case(folder):
    """PAM4 at L_p 1 to NRZ at L 3, with a mode change to PAM4 at L_p 2
    requested in its drain and served at its unlock."""
    case = g.Case("probe_mode_in_drain")
    case.line = modes.pam4_line(300, 5090)
    nrz = g.Line(400, g.SHORT, "mid", 5091)
    pam4 = modes.pam4_line(400, 5092)
    traffic = modes.Traffic(5093, idle=0.05)
    modes.bring_up_pam4(case, 1)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    traffic.while_apb(case)
    traffic.cycles(case, 30)

    case.note("mode change to NRZ L 3, a mode change to PAM4 L_p 2 requested in its drain")
    serve = modes.request_change(case, traffic, NRZ, 3) + 1
    case.write_in(serve + SWAP + 6, m.ADDR_L_NEXT, modes.l_next(PAM4, 2))
    case.pulse_in(serve + SWAP + 8, l_change=1)
    waiting = modes.probe(case, serve + SWAP + 10, m.ADDR_STATUS)
    data, first = modes.mode_swap(case, traffic, serve, NRZ, 3, nrz, first=False, reads=False)
    case.check(modes.field(waiting.read_data, m.STATUS_PEND_L_CHANGE) == 1
               and modes.field(waiting.read_data, m.STATUS_MODE) == NRZ, "mode change not waiting")
    second_serve = serve + m.L_CHANGE_BOUND
    _, second = modes.mode_swap(case, traffic, second_serve, PAM4, 2, pam4, first=False)
    modes.read_both_tables(case, traffic)
    acquire(case, traffic)
    live(case, traffic)
    return modes.finish(case, folder, {first, second})


# =============================================================================
# Mode changes into NRZ at L 3 and 4
# =============================================================================


def mode_into_nrz_case(folder, memory, seed):
    """PAM4 traffic, a mode change into NRZ at a short L with the reset
    table read back, and NRZ traffic decoded with it after a commit."""
    case = g.Case(f"probe_mode_nrz_l{memory}")
    case.line = modes.pam4_line(300, seed)
    nrz = g.Line(600, g.SHORT, "clean", seed + 1)
    traffic = modes.Traffic(seed + 2, idle=0.05, hold=0.01)
    modes.bring_up_pam4(case, 2)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    traffic.while_apb(case)
    traffic.cycles(case, 30)

    case.note(f"mode change into NRZ at L {memory}")
    serve = modes.request_change(case, traffic, NRZ, memory) + 1
    _, dark = modes.mode_swap(case, traffic, serve, NRZ, memory, nrz)
    modes.read_both_tables(case, traffic)
    acquire(case, traffic)
    live(case, traffic, 2 * LIVE_CYCLES)
    return modes.finish(case, folder, {dark})


# =============================================================================
# PAM4 with PHASE = 1
# =============================================================================


def pam4_phase1_case(folder):
    """PAM4 at L_p 2 with IN_CTRL.PHASE = 1, so x0 of symbol 0 is sample 255
    of the word before. Tracking and a monitor window of one word take the
    tap through two turns of its position, across a hold-limit release, a
    disable and a return to PHASE = 0."""
    case = g.Case("probe_pam4_phase1")
    case.line = modes.pam4_line(500, 5100)
    traffic = modes.Traffic(5101, idle=0.03)
    modes.bring_up_pam4(case, 2)
    case.write(m.ADDR_TRACK_CTRL, g.track_ctrl(4, 24))
    case.write(m.ADDR_MON_CTRL, 1)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.tracking = 1
    case.pulse()
    traffic.while_apb(case)
    traffic.cycles(case, 20)

    case.note("PHASE = 1 written in traffic")
    case.write(m.ADDR_IN_CTRL, 1 << 1)
    traffic.while_apb(case)
    for turn in range(2):
        traffic.cycles(case, modes.PAM4_SYMBOLS + 4)
        case.read(m.ADDR_MON_QUALITY)
        case.read(m.ADDR_STATUS)
        traffic.while_apb(case)

    case.note("hold-limit gap, then ENABLE cleared and set again")
    case.idle(m.HOLD_MAX + 1)
    traffic.cycles(case, 8)
    case.write(m.ADDR_CTRL, case.pulse_data(enable=0))
    case.pulse()
    traffic.while_apb(case)
    traffic.cycles(case, 40)
    case.read(m.ADDR_MON_QUALITY)

    case.note("PHASE = 0 again")
    case.write(m.ADDR_IN_CTRL, 0)
    traffic.while_apb(case)
    traffic.cycles(case, 30)
    case.tracking = 0
    case.pulse()
    case.read_shadow_table()
    traffic.while_apb(case)
    case.finish_line(4)
    words = case.finish(folder)
    modes.check_stream(case, words)
    live_words = sum(not word.squelch for word in words)
    case.check(live_words >= len(words) - 6, f"{len(words) - live_words} of {len(words)} words squelched")
    return words, case


# =============================================================================
# Race stress
# =============================================================================


def race_pairs():
    pairs = [(NRZ, memory) for memory in range(m.L_MIN, m.L_MAX + 1)]
    return pairs + [(PAM4, memory) for memory in range(m.PAM4_L_MIN, m.PAM4_L_MAX + 1)]


def race_lock():
    """TRAIN_LOCK of the reset values at full size, scaled with the word at
    the reduced build, whose 32-symbol words could never show the reset
    MIN_ONES in a group of four."""
    scale = m.SYMBOLS / 128
    return 4 | int(128 * scale) << 8 | int(128 * scale) << 16


def race_case(folder, name, seed, cycles, memory):
    """Mode changes, L changes, training loads, host commits, host staging
    and tracker updates at random times in traffic with gaps, starting in
    PAM4 at the given L_p. PSLVERR of every write is taken from the model,
    because a write can meet STAGING_LOST or not by a cycle. During a
    divide the mode changes, L changes and RETRAINs come at a tenth of
    their rate, because any of them drops or repeats the divide, which
    would then never reach its install. The full-size race runs 4,700
    cycles, so that it still holds ten L changes."""
    case = g.Case(name)
    words = cycles + 400
    lines = {NRZ: g.Line(words, g.SHORT, "mid", seed), PAM4: modes.pam4_line(words, seed + 1)}
    rng = np.random.default_rng(seed + 2)
    traffic = modes.Traffic(seed + 3, idle=0.05, hold=0.004)
    case.line = lines[PAM4]
    case.watch = True
    modes.bring_up_pam4(case, memory)
    case.write(m.ADDR_TRAIN_COUNT, RACE_TRAIN)
    case.write(m.ADDR_TRAIN_TIMEOUT, RACE_TIMEOUT)
    case.write(m.ADDR_TRAIN_LOCK, race_lock())
    case.write(m.ADDR_TRACK_CTRL, g.track_ctrl(5, RACE_INTERVAL))
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.tracking = 1
    case.pulse()
    pairs = race_pairs()
    counts = dict.fromkeys(("mode", "l", "retrain", "commit", "staging", "clear", "track"), 0)
    served = {}
    end = case.now + cycles
    while case.now < end:
        operation = case.model.operation
        if operation is not None:
            kind = "mode change" if operation.mode_change else operation.kind
            served.setdefault(operation.serve, kind)
        mode = modes.active_mode(case)
        if case.line is not lines[mode]:
            case.line = lines[mode]
        if case.queue or case.scheduled or case.model.apb_busy or rng.random() >= RACE_ACTION:
            traffic.step(case)
            continue
        draw = rng.random()
        if draw < 0.21 and case.model.trainer.state == m.TRAIN_LOAD and rng.random() >= 0.1:
            draw = 1.0
        if draw < 0.10:
            target = pairs[rng.integers(len(pairs))]
            if target[0] == mode:
                target = (1 - mode, m.PAM4_L_MAX if mode == NRZ else int(rng.integers(m.L_MIN, m.L_MAX + 1)))
            case.write(m.ADDR_L_NEXT, modes.l_next(*target))
            case.pulse(l_change=1, retrain=int(rng.random() < 0.1))
            if rng.random() < 0.5:
                case.pulse(commit=1)
            counts["mode"] += 1
        elif draw < 0.18:
            choices = [pair for pair in pairs if pair[0] == mode]
            case.write(m.ADDR_L_NEXT, modes.l_next(*choices[rng.integers(len(choices))]))
            case.pulse(l_change=1)
            counts["l"] += 1
        elif draw < 0.21:
            case.pulse(retrain=1)
            counts["retrain"] += 1
        elif draw < 0.36:
            case.pulse(commit=1)
            counts["commit"] += 1
        elif draw < 0.54:
            table = case.active_table()
            for pattern in rng.choice(m.PATTERNS, size=int(rng.integers(1, 4)), replace=False):
                entry = np.clip(table[pattern] + rng.integers(-4, 5, size=2), m.REP_MIN, m.REP_MAX)
                case.write(m.ADDR_SHADOW_TABLE + 4 * int(pattern), m.table_write_data(entry))
            if rng.random() < 0.6:
                case.pulse(commit=1)
            counts["staging"] += 1
        elif draw < 0.62:
            case.pulse(staging_clear=1)
            counts["clear"] += 1
        elif draw < 0.68:
            case.tracking = int(rng.random() < 0.75)
            case.pulse()
            counts["track"] += 1
        else:
            case.read(m.ADDR_STATUS)
            case.read(m.ADDR_TRAIN_STATUS)
            case.read(m.ADDR_ACTIVE_INFO)

    case.note("reads at the end")
    case.tracking = 0
    case.pulse()
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_IRQ_STATUS)
    case.read_active_table()
    traffic.while_apb(case)
    case.finish_line(4)
    case.drain()
    case.intended = [(transfer, transfer.error) for transfer, _ in case.intended]
    words = case.finish(folder)
    modes.check_stream(case, words)
    epochs = sum(1 for before, after in zip(words, words[1:]) if before.epoch != after.epoch)
    modes_seen = {word.bank.mode for word in case.model.words if word.bank is not None}
    case.check(modes_seen == {NRZ, PAM4}, "race ran in one mode only")
    kinds = [list(served.values()).count(kind) for kind in ("mode change", "l_change", "load", "commit", "track")]
    case.check(epochs >= 10, f"only {epochs} epoch changes in the output")
    case.check(all(kinds), f"served operations by kind {kinds}, one kind never served")
    case.summary.append("served: {} mode changes, {} L changes, {} loads, {} commits, {} tracker commits"
                        .format(*kinds))
    return words, case


def race_reduced_case(folder):
    return race_case(folder, "reduced_race", 5300, 2500, m.PAM4_L_MAX)


BUILDERS = [l_next_in_serve_case, l_next_after_serve_case, track_pending_at_mode_case,
            track_behind_commit_case, shadow_write_before_mode_case,
            lambda folder: retrain_swap_case(folder, "probe_retrain_before_swap", 5050, (SWAP - 1, SWAP)),
            lambda folder: retrain_swap_case(folder, "probe_retrain_after_swap", 5060, (SWAP + 1, SWAP + 2)),
            retrain_kept_load_mode_case, mode_back_to_back_case, request_in_serve_case,
            mode_in_drain_case,
            lambda folder: mode_into_nrz_case(folder, 3, 5110),
            lambda folder: mode_into_nrz_case(folder, 4, 5120),
            pam4_phase1_case]
BUILDERS += [lambda folder, position=position: modes.pam4_hold_tap_case(folder, position, memory=1)
             for position in (1, 2)]
BUILDERS += [lambda folder: race_case(folder, "probe_race_pam4", 5210, 4700, 2)]
