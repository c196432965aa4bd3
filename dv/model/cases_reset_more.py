# =============================================================================
# cases_reset_more.py : reset in sequencer, host and burst phases
# =============================================================================

import dataclasses

import cases_burst as cb
import eru_model as m

A              = cb.A
B              = cb.B
C              = cb.C
D              = 30
# announced in every reset cycle, never taken
E              = 41
IRQ_ALL        = m.IRQ_MASK
TRAIN_WORDS    = 32
FIT_WORDS      = 4
WORD_LIMIT     = 6 * m.DIVIDE_CYCLES
PAM4_L2        = 1 << 8 | 2
ENABLE         = 1 << m.CTRL_ENABLE
ENABLE_COMMIT  = ENABLE | 1 << m.CTRL_COMMIT

# Register values after reset, from the field table of the specification
RESET_VALUES = {
    m.ADDR_ID:              0x4552554D,
    m.ADDR_VERSION:         0x00010002,
    m.ADDR_CONFIG:          128 | 5 << 8 | 4 << 12 | 41 << 16 | 1 << 24 | 64 << 25,
    m.ADDR_CTRL:            0,
    m.ADDR_STATUS:          5 << 4,
    m.ADDR_L_NEXT:          5,
    m.ADDR_IN_CTRL:         0,
    m.ADDR_IN_OFFSET:       0,
    m.ADDR_IN_CLIP:         63,
    m.ADDR_STUCK_WORDS:     8,
    m.ADDR_LOS_HOLDOFF:     16,
    m.ADDR_TRAIN_COUNT:     262144,
    m.ADDR_TRAIN_LOCK:      4 | 128 << 8 | 128 << 16,
    m.ADDR_TRAIN_TIMEOUT:   4096,
    m.ADDR_TRAIN_STATUS:    0,
    m.ADDR_TRACK_CTRL:      5 | 256 << 16,
    m.ADDR_MON_CTRL:        1024,
    m.ADDR_MON_BITS_LO:     0,
    m.ADDR_MON_BITS_HI:     0,
    m.ADDR_MON_ERRORS:      0,
    m.ADDR_MON_LOCK_LOSS:   0,
    m.ADDR_MON_QUALITY:     0,
    m.ADDR_MON_CLIPPED:     0,
    m.ADDR_MON_SATURATED:   0,
    m.ADDR_MON_SQUELCHED:   0,
    m.ADDR_MON_BURSTS:      0,
    m.ADDR_MON_LATE_BURSTS: 0,
    m.ADDR_IRQ_STATUS:      0,
    m.ADDR_IRQ_ENABLE:      0,
    m.ADDR_ACTIVE_INFO:     5 << 4,
    m.ADDR_SHADOW_INFO:     5 << 4 | 1 << 8,
    m.ADDR_BURST_CTRL:      16 << 8,
    m.ADDR_BURST_STATUS:    0,
    m.ADDR_BURST_FIT:       256,
    m.ADDR_PROFILE_CMD:     5 << 8,
    m.ADDR_PROFILE_INFO:    5 << 4 | 96 << 20,
    m.ADDR_PROFILE_LEVEL:   96 << 16,
}

# an invalid profile at NRZ and L 5 with the references of R(NRZ, 5)
PROFILE_RESET_INFO = RESET_VALUES[m.ADDR_PROFILE_INFO]


def reset_entry(pattern):
    """Entry of R(NRZ, 5), keyed by bits 4 to 2 of the pattern."""
    return -192 + 128 * bin(pattern >> 2 & 7).count("1")


def reset_word(pattern):
    value = reset_entry(pattern) & 0xFFFF
    return value | value << 16


# =============================================================================
# Case builder
# =============================================================================


class ResetCase(cb.BurstCase):
    """Burst case that places resets against the model's own timeline and
    keeps the reads whose values the specification fixes."""

    def __init__(self, name, line):
        super().__init__(name, line)
        self.expects = []
        self.resets = []
        self.restarts = []
        self.captured = None
        self.due = None

    @property
    def first_reset(self):
        return self.resets[-1][0]

    def twin(self):
        """Copy that replays this stimulus into a fresh model, burst fields
        included, for looking ahead."""
        def clone(transfer):
            if transfer is None:
                return None
            return m.Transfer(transfer.write, transfer.address, transfer.data, transfer.strobe)

        copy = ResetCase(self.name, None)
        for cycle in self.cycles:
            copied = dataclasses.replace(cycle, apb=clone(cycle.apb))
            copy.model.step(copied)
            copy.cycles.append(copied)
        copy.queue = [clone(transfer) for transfer in self.queue]
        copy.scheduled = {setup: clone(transfer) for setup, transfer in self.scheduled.items()}
        copy.line = self.line.copy()
        copy.streaming = self.streaming
        copy.announcements = dict(self.announcements)
        return copy

    def find_cycle(self, predicate, limit, what):
        """Cycle in which the twin, stepped on, first ends with predicate
        true."""
        copy = self.twin()
        for _ in range(limit):
            copy.step()
            if predicate(copy.model):
                return copy.now - 1
        raise RuntimeError(f"{self.name}: no {what} within {limit} cycles")

    def run_to(self, cycle):
        if cycle < self.now:
            raise RuntimeError(f"{self.name}: cycle {cycle} has passed")
        while self.now < cycle:
            self.step()

    def expect_read(self, address, expected, text):
        transfer = self.transfer(False, address)
        self.queue.append(transfer)
        self.expects.append((transfer, expected, text))

    def check_reads(self):
        self.settle()
        for transfer, expected, text in self.expects:
            seen = transfer.read_data
            shown = "nothing" if seen is None else f"{seen:#010x}"
            self.check(seen == expected, f"{text}: read {transfer.address:#05x} gave {shown} in "
                       f"cycle {transfer.complete_cycle}, expected {expected:#010x}")
        self.expects = []

    # -------------------------------------------------------------------------
    # Reset
    # -------------------------------------------------------------------------

    def reset_at(self, first, cycles, text, setup=None):
        """Reset from cycle first for the given cycles, with a flagged word
        and an announcement presented in every reset cycle and in the first
        cycle after. The transfer setup, if given, is set up in that first
        cycle after. The model's state at the start of the first reset
        cycle is kept in due, and at its end, before the reset is applied,
        in captured."""
        self.run_to(first)
        if self.queue or self.scheduled or self.model.apb_busy:
            raise RuntimeError(f"{self.name}: APB transfer open at the reset in {first}")
        self.note(text)
        live = self.streaming
        model = self.model
        reset = model._reset

        # The model applies reset inside step(), so its state is taken on
        # the way in.
        def capture():
            self.captured = {"operation": model.operation, "irq": model.irq(),
                             "irq_status": model.irq_status, "pending": dict(model.pending),
                             "staging": model.staging, "save": model.save, "queue": model.queue,
                             "replay": model.replay, "switch": model.switch_pending,
                             "valid": [profile.valid for profile in model.profiles],
                             "train": model.trainer.state, "burst_fit": model.burst_fit,
                             "measure": dict(model.measure_due)}
            reset()

        self.due = {"retrain": first in model.retrain_due, "snapshot": first in model.snapshot_due,
                    "save": model.save, "operation": model.operation}
        model._reset = capture
        self.announce(E)
        self.tick(rst_n=0, valid=1, codes=next(self.line), burst=1)
        model._reset = reset
        for _ in range(cycles - 1):
            self.announce(E)
            self.tick(rst_n=0, valid=1, codes=next(self.line), burst=1)
        self.resets.append((first, cycles, live))
        if setup is not None:
            self.schedule(self.now, setup)
        self.announce(D)
        self.tick(valid=1, codes=next(self.line), burst=1)
        self.streaming = False

    def first_access(self, write, address, data=0):
        """Transfer set up in the first cycle after reset. A read expects
        the reset value."""
        transfer = self.transfer(write, address, data)
        if not write:
            expected = RESET_VALUES.get(address)
            if expected is None:
                expected = reset_word((address >> 2) % m.PATTERNS)
            self.expects.append((transfer, expected, "first access after reset"))
        return transfer

    def reset_reads(self, patterns, overrides=None, text="after reset"):
        """Every register, then table patterns, as the specification gives
        them after reset."""
        values = dict(RESET_VALUES)
        values.update(overrides or {})
        for address, value in values.items():
            self.expect_read(address, value, text)
        for pattern in patterns:
            self.expect_read(m.ADDR_ACTIVE_TABLE + 4 * pattern, reset_word(pattern), text)
            self.expect_read(m.ADDR_SHADOW_TABLE + 4 * pattern, reset_word(pattern), text)
        self.check_reads()

    def restart(self, words, burst_ctrl=None, live=True):
        """Interrupts enabled, the reset table committed with ENABLE, and
        line words that must leave unsquelched after the first, unless they
        are burst words of no profile."""
        self.write(m.ADDR_IRQ_ENABLE, IRQ_ALL)
        if burst_ctrl is not None:
            self.write(m.ADDR_BURST_CTRL, burst_ctrl)
        self.write(m.ADDR_CTRL, ENABLE_COMMIT)
        self.settle()
        self.streaming = True
        if live:
            self.restarts.append((self.now, words))
        self.steps(words)

    def due_check(self, words):
        """Words of the decision port against the resets and restarts: a
        word due in the first reset cycle leaves, none leaves in a later
        reset cycle or in the first cycle after, and the restarted streams
        leave unsquelched after their first word, at epoch 1."""
        cycles = {word.cycle for word in words}
        starts = sorted(first for first, _, _ in self.resets)
        for first, count, live in self.resets:
            if live:
                self.check(first in cycles, f"no word due in the first reset cycle {first}")
            quiet = [cycle for cycle in range(first + 1, first + count + 1) if cycle in cycles]
            self.check(not quiet, f"words left in reset cycles {quiet}")
            late = [word.accept_cycle for word in words
                    if word.accept_cycle < first < word.cycle]
            self.check(not late, f"words accepted before the reset in {first} left after it: {late}")
        for start, count in self.restarts:
            end = min([start + count] + [first - m.LATENCY_MAX for first in starts if first > start])
            stream = [word for word in words if start <= word.accept_cycle < start + count]
            kept = [word for word in stream if word.accept_cycle < end]
            self.check(len(kept) >= end - start - 1 and len(stream) >= 2,
                       f"restart at {start}: {len(stream)} words out")
            if not stream:
                continue
            self.check(stream[0].squelch, f"restart at {start}: first word not squelched")
            bad = [word.accept_cycle for word in stream[1:] if word.squelch or word.epoch != 1]
            self.check(not bad, f"restart at {start}: squelched or not epoch 1: {bad}")

    def close(self, folder):
        self.check_reads()
        self.settle()
        self.streaming = True
        self.stop(self.line.take(4))
        words = self.finish(folder)
        self.due_check(words)
        return words, self


def unlocked(case, limit=2 * m.L_CHANGE_BOUND):
    case.settle()
    for _ in range(limit):
        if not case.model.locked and not any(case.model.pending.values()):
            return
        case.step()
    raise RuntimeError(f"{case.name}: sequencer still busy")


def served(case, kind, limit=16):
    """Operation of the kind once the model has served it."""
    for _ in range(limit):
        operation = case.model.operation
        if operation is not None and operation.kind == kind:
            return operation
        case.step()
    raise RuntimeError(f"{case.name}: no {kind} served within {limit} cycles")


def captured_operation(case, kind, field, cycle, text, state="captured"):
    """Field of the operation running at the end of the first reset cycle,
    or with state "due" at its start."""
    operation = getattr(case, state)["operation"]
    value = None if operation is None or operation.kind != kind else getattr(operation, field)
    case.check(value == cycle, f"{text}: {kind} {field} {value}, expected {cycle}")


# =============================================================================
# Host commit
# =============================================================================


def commit_case(folder):
    """Section 10: a commit served in the first reset cycle, and a commit
    whose copy and COMMIT_DONE event fall in the cycle after the first low
    edge with a second commit due in the first cycle after reset. Section
    12: the COMMIT_DONE event is pending and enabled at every reset, and
    IRQ_STATUS and IRQ_ENABLE read 0 after it. Host staging and the
    RETRAIN and SNAPSHOT requests that reach their units in the first reset
    cycle are undone as well (Sections 7.5, 8.3 and 8.5)."""
    case = ResetCase("reset_more_commit", cb.line(700, 9100))
    case.reset()
    case.restart(48)

    # commit served in the first reset cycle
    unlocked(case)
    first = case.now + 2
    case.pulse_in(first - 1, commit=1)
    case.reset_at(first, 1, "commit served in the first reset cycle, one reset cycle",
                  case.first_access(False, m.ADDR_STATUS))
    captured_operation(case, "commit", "serve", case.first_reset, "commit in the first reset cycle")
    case.check(case.captured["irq"], "no interrupt pending at the reset")
    case.reset_reads((0, 9, 21, 63))
    case.restart(48)

    # copy in the cycle after the first low edge, second commit due after
    unlocked(case)
    case.pulse(commit=1)
    operation = served(case, "commit")
    case.pulse(commit=1)
    case.settle()
    first = operation.copy - 1
    write = case.first_access(True, m.ADDR_IRQ_ENABLE, IRQ_ALL)
    case.reset_at(first, 2, "commit copy and COMMIT_DONE in the second reset cycle, "
                  "a second commit due in the first cycle after reset", write)
    captured_operation(case, "commit", "copy", case.first_reset + 1, "commit copy")
    case.check(case.captured["pending"]["commit"], "no second commit pending at the reset")
    case.check(case.captured["irq_status"] >> m.IRQ_COMMIT_DONE & 1, "COMMIT_DONE not pending")
    case.reset_reads((0, 9, 21, 63), {m.ADDR_IRQ_ENABLE: IRQ_ALL})
    case.restart(48)

    # staging and unit requests in the first reset cycle
    unlocked(case)
    first = case.now + 6
    case.write_in(first - 3, m.ADDR_SHADOW_TABLE + 4 * 9, m.table_write_data((100, -100)))
    case.write_in(first - 1, m.ADDR_CTRL, ENABLE | 1 << m.CTRL_TRACK_ENABLE
                  | 1 << m.CTRL_RETRAIN | 1 << m.CTRL_SNAPSHOT)
    case.reset_at(first, 2, "host staging, RETRAIN and SNAPSHOT in the first of two reset cycles",
                  case.first_access(False, m.ADDR_SHADOW_TABLE + 4 * 9))
    case.check(case.due["retrain"] and case.due["snapshot"],
               "RETRAIN and SNAPSHOT do not reach their units in the first reset cycle")
    case.check(case.captured["staging"], "host staging not set at the reset")
    case.check(case.captured["train"] == m.TRAIN_LOCK, "RETRAIN not taken in the first reset cycle")
    case.reset_reads((8, 9, 10))
    case.restart(24)
    return case.close(folder)


# =============================================================================
# L change and mode change
# =============================================================================


def change_case(folder):
    """Section 10: an L change whose swap is in the first reset cycle, a
    mode change with RETRAIN whose swap falls in the cycle after the first
    low edge, and an L change request that reaches the sequencer in the
    first reset cycle. Both banks hold R(NRZ, 5) at epoch 0 and L 5 after
    each (Sections 7.1 and 11.3)."""
    case = ResetCase("reset_more_l_change", cb.line(700, 9200))
    case.reset()
    case.restart(40)

    # L change swapped in the first reset cycle
    unlocked(case)
    case.write(m.ADDR_L_NEXT, 3)
    case.pulse(l_change=1)
    operation = served(case, "l_change")
    case.settle()
    case.reset_at(operation.swap, 1, "L change to 3 swapped in the first reset cycle",
                  case.first_access(False, m.ADDR_L_NEXT))
    captured_operation(case, "l_change", "swap", case.first_reset, "L change swap")
    case.reset_reads((0, 7, 8, 42, 63))
    case.restart(40)

    # mode change swapped in the cycle after the first low edge
    unlocked(case)
    case.write(m.ADDR_L_NEXT, PAM4_L2)
    case.pulse(l_change=1, retrain=1)
    operation = served(case, "l_change")
    case.check(operation.mode_change, "the change is not a mode change")
    case.settle()
    case.reset_at(operation.swap - 1, 2, "mode change to PAM4 L 2 swapped in the second reset cycle",
                  case.first_access(False, m.ADDR_STATUS))
    captured_operation(case, "l_change", "swap", case.first_reset + 1, "mode change swap")
    case.check(case.captured["train"] != m.TRAIN_IDLE, "trainer not running at the reset")
    case.reset_reads((0, 5, 26, 37, 63))
    case.restart(40)

    # L change request reaching the sequencer in the first reset cycle
    unlocked(case)
    case.write(m.ADDR_L_NEXT, 2)
    case.settle()
    first = case.now + 2
    case.pulse_in(first - 1, l_change=1)
    case.reset_at(first, 1, "L change served in the first reset cycle",
                  case.first_access(True, m.ADDR_L_NEXT, 4))
    captured_operation(case, "l_change", "serve", case.first_reset, "L change serve")
    case.reset_reads((0, 1, 2, 3, 31), {m.ADDR_L_NEXT: 4})
    case.restart(24)
    return case.close(folder)


# =============================================================================
# Training install
# =============================================================================


def install_serve(case):
    case.write(m.ADDR_TRAIN_COUNT, TRAIN_WORDS)
    case.pulse(retrain=1)
    case.settle()
    return case.find_cycle(lambda model: model.operation is not None and model.operation.kind == "load"
                     and model.operation.serve == model.cycle - 1, WORD_LIMIT, "training install")


def install_case(folder):
    """Section 10 with Section 9 (reset during a training install): an
    install served in the first reset cycle, and an install due in the
    cycle after the first low edge. The active table stays R(NRZ, 5),
    TRAIN_STATUS and ACQUIRED read 0, and no TRAIN_DONE event is raised."""
    case = ResetCase("reset_more_install", cb.line(2400, 9300, level="clean"))
    case.reset()
    case.restart(8)

    serve = install_serve(case)
    case.reset_at(serve, 1, "training install served in the first reset cycle",
                  case.first_access(False, m.ADDR_TRAIN_STATUS))
    captured_operation(case, "load", "serve", case.first_reset, "install")
    case.reset_reads((0, 9, 21, 42, 63))
    case.restart(8)

    serve = install_serve(case)
    case.reset_at(serve - 1, 2, "training install due in the second reset cycle",
                  case.first_access(False, m.ADDR_STATUS))
    case.check(case.captured["train"] == m.TRAIN_LOAD and case.captured["operation"] is None
               and serve == case.first_reset + 1,
               "install not due in the second reset cycle")
    case.reset_reads((0, 9, 21, 42, 63))
    case.restart(24)
    return case.close(folder)


# =============================================================================
# Burst switch
# =============================================================================


def switch_case(folder):
    """Sections 10 and 15.10: a swapping switch with its save due, served
    in the first reset cycle with an announcement queued, and a late switch
    pending with a queued announcement across two reset cycles. After each
    reset BURST_STATUS reads 0, every profile reads invalid in PROFILE_INFO,
    and a burst of a profile stored before the reset is squelched, because
    its switch takes the reset table with valid 0 (Sections 15.1 and
    15.7)."""
    case = ResetCase("reset_more_switch", None)
    case.line = cb.line(900, 9400)
    ctrl = cb.burst_ctrl(save=True)
    cb.two_profiles(case, distinct=True, ctrl=ctrl)
    case.write(m.ADDR_IRQ_ENABLE, IRQ_ALL)

    # swapping switch in the first reset cycle
    cb.first_burst(case, A, 4)
    case.pulse(staging_clear=1)
    case.pulse(commit=1)
    case.settle()
    unlocked(case)
    case.announce(B)
    case.steps(m.PREFETCH_LAT + 4)
    case.announce(C)
    flag = case.flag()
    case.reset_at(flag + m.FLAG_ARRIVAL, 1, "switch to B in the first reset cycle, C queued",
                  case.first_access(False, m.ADDR_BURST_STATUS))
    case.expect_switch(flag, case.first_reset, "switch in the first reset cycle")
    save = case.captured["save"]
    case.check(save is not None and save["profile"] == A, "no save of A due")
    replay = case.captured["replay"]
    case.check(replay is not None and replay[1] == C, "C not queued behind the switch")
    case.reset_reads((0, 9, 21, 63))
    for profile in (A, B):
        case.write(m.ADDR_PROFILE_CMD, profile)
        case.expect_read(m.ADDR_PROFILE_INFO, PROFILE_RESET_INFO, f"profile {profile}")
    case.check_reads()
    case.restart(4, ctrl, live=False)
    case.announce(A)
    case.steps(m.PREFETCH_LAT + 4)
    bursts = [case.flag()]
    case.steps(24)

    # late switch pending with a queued announcement
    cb.make_profile(case, A)
    cb.make_profile(case, B, changes=cb.swapped_entries(8, 9401))
    case.pulse(staging_clear=1)
    case.settle()
    unlocked(case)
    case.announce(B)
    case.steps(4)
    late = case.flag()
    case.steps(4)
    case.announce(C)
    case.steps(8)
    case.reset_at(case.now, 2, "late switch to B pending, C queued, two reset cycles",
                  case.first_access(False, m.ADDR_STATUS))
    case.check(case.captured["switch"] is not None, "no switch pending at the reset")
    case.check(case.captured["queue"] == C, "C not queued")
    case.check(case.switch_cycle(late) is None, "the late switch was served")
    case.reset_reads((0, 9, 21, 63))
    case.restart(4, ctrl, live=False)
    case.announce(B)
    case.steps(m.PREFETCH_LAT + 4)
    bursts.append(case.flag())
    case.steps(24)
    case.probe()
    for flag in bursts:
        case.expect_switch(flag, flag + m.FLAG_ARRIVAL, "burst after reset")
    words, case = case.close(folder)
    for flag in bursts:
        squelched = [word.squelch for word in words if flag <= word.accept_cycle < flag + 20]
        case.check(len(squelched) == 20 and all(squelched),
                   f"burst flagged in {flag} after reset not squelched")
    return words, case


# =============================================================================
# Saves and host profile operations
# =============================================================================


def new_profile_saved(case, ctrl):
    """Profile C, never stored, switched in and committed, then a switch to
    A that saves C valid. Returns the accept cycle of A's flag."""
    case.write(m.ADDR_IRQ_ENABLE, IRQ_ALL)
    case.write(m.ADDR_BURST_CTRL, ctrl)
    cb.make_profile(case, A)
    case.pulse()
    case.settle()
    case.streaming = True
    cb.first_burst(case, C, 4)
    case.pulse(commit=1)
    case.settle()
    unlocked(case)
    case.announce(A)
    case.steps(m.PREFETCH_LAT + 4)
    return case.flag()


def save_case(folder):
    """Sections 10 and 15.1: the last write of a switch's save, which sets
    the profile valid, in the first reset cycle and in the cycle after the
    first low edge, a host SAVE whose last busy cycle is the first reset
    cycle, a host SET whose profile update falls in the cycle after the
    first low edge, and a host LOAD in mid-transfer. Every profile reads
    invalid after reset, a LOAD of it gives R(NRZ, 5), and STAGING reads 0."""
    case = ResetCase("reset_more_save", cb.line(1200, 9500))
    ctrl = cb.burst_ctrl(save=True)
    case.reset()

    for cycles, offset in ((1, 0), (1, 1)):
        flag = new_profile_saved(case, ctrl)
        serve = flag + m.FLAG_ARRIVAL
        case.reset_at(serve + m.SAVE_LAT - offset, cycles,
                      f"save of C ending {offset} cycles after the first reset cycle",
                      case.first_access(True, m.ADDR_PROFILE_CMD, C))
        case.expect_switch(flag, serve, "switch to A")
        # the model retires a save at the end of its last cycle
        save = case.captured["save"]
        valid = case.captured["valid"][C]
        if offset == 0:
            started = case.due["save"]
            case.check(save is None and valid and started is not None
                       and started["last"] == case.first_reset,
                       "C not saved valid in the first reset cycle")
        else:
            case.check(save is not None and save["profile"] == C and save["valid"] and not valid
                       and save["last"] == case.first_reset + offset,
                       "save of C not ending in the second reset cycle")
        case.reset_reads((0, 9, 21, 63), {m.ADDR_PROFILE_CMD: C})
        case.profile_op(cb.LOAD, C)
        for pattern in (0, 9, 21, 63):
            case.expect_read(m.ADDR_SHADOW_TABLE + 4 * pattern, reset_word(pattern), "LOAD of C")
        case.check_reads()
        case.restart(24)

    # host SAVE ending in the first reset cycle
    unlocked(case)
    case.write(m.ADDR_PROFILE_LEVEL, cb.level_data(12, 80))
    case.profile_cmd(cb.SAVE, D)
    case.settle()
    operation = served(case, "profile")
    case.reset_at(operation.copy, 2, "host SAVE of D ending in the first reset cycle",
                  case.first_access(True, m.ADDR_PROFILE_CMD, D))
    # the model retires an operation at the end of its last busy cycle
    captured_operation(case, "profile", "copy", case.first_reset, "host SAVE", "due")
    case.check(case.captured["valid"][D], "D not valid at the end of the first reset cycle")
    case.reset_reads((0, 63), {m.ADDR_PROFILE_CMD: D})

    # host SET taking effect in the cycle after the first low edge
    case.profile_cmd(cb.SET, E, m.MODE_PAM4, 1)
    case.settle()
    serve = case.find_cycle(lambda model: model.operation is not None
                      and model.operation.kind == "profile", 16, "host SET")
    case.reset_at(serve, 1, "host SET of E at PAM4 L 1 in the second busy cycle",
                  case.first_access(True, m.ADDR_PROFILE_CMD, E))
    captured_operation(case, "profile", "copy", case.first_reset + 1, "host SET")
    case.reset_reads((0, 63), {m.ADDR_PROFILE_CMD: E})

    # host LOAD in mid-transfer
    case.write(m.ADDR_BURST_CTRL, ctrl)
    cb.make_profile(case, A, changes=cb.swapped_entries(12, 9501))
    case.profile_cmd(cb.LOAD, A)
    case.settle()
    operation = served(case, "profile")
    case.reset_at(operation.serve + 20, 1, "host LOAD of A in mid-transfer",
                  case.first_access(False, m.ADDR_SHADOW_TABLE + 4 * 9))
    load = case.captured["operation"]
    case.check(load is not None and load.kind == "profile" and load.request[0] == cb.LOAD
               and load.serve + 1 < case.first_reset < load.copy, "no LOAD running at the reset")
    case.reset_reads(range(0, 64, 3))
    case.write(m.ADDR_PROFILE_CMD, A)
    case.expect_read(m.ADDR_PROFILE_INFO, PROFILE_RESET_INFO, "profile A after the LOAD's reset")
    case.restart(24)
    return case.close(folder)


# =============================================================================
# Level fit
# =============================================================================


def fitted_burst(case, ctrl):
    """Burst of A, never stored, switched in time with LEVEL set. Returns
    the accept cycle of its flagged word."""
    case.write(m.ADDR_IRQ_ENABLE, IRQ_ALL)
    case.write(m.ADDR_BURST_CTRL, ctrl)
    case.pulse()
    case.settle()
    case.streaming = True
    case.announce(A)
    case.steps(m.PREFETCH_LAT + 4)
    return case.flag()


def fit_case(folder):
    """Sections 10 and 15.6: a level fit swapped in the first reset cycle,
    a level fit whose copy and FIT_DONE event fall in the cycle after the
    first low edge, and a level measurement done in the cycle after the
    first low edge. BURST_FIT, BURST_STATUS and STATUS read their reset
    values, so no fit result and no pending fit survive."""
    case = ResetCase("reset_more_fit", cb.line(800, 9600))
    ctrl = cb.burst_ctrl(level=True, save=False, words=FIT_WORDS)
    case.reset()

    for cycles, field in ((1, "swap"), (2, "copy")):
        flag = fitted_burst(case, ctrl)
        fit = served(case, "fit", m.COMMIT_BOUND + 16)
        case.check(fit.serve == flag + m.FLAG_ARRIVAL + m.COMMIT_BOUND,
                   f"fit served in {fit.serve}, not f + {m.COMMIT_BOUND}")
        first = getattr(fit, field) - cycles + 1
        case.reset_at(first, cycles, f"level fit {field} in reset cycle {cycles}",
                      case.first_access(False, m.ADDR_BURST_FIT))
        case.expect_switch(flag, flag + m.FLAG_ARRIVAL, "burst of A")
        captured_operation(case, "fit", field, case.first_reset + cycles - 1, "level fit")
        case.check(case.captured["burst_fit"] != (m.GAIN_ONE, 0), "BURST_FIT unchanged by the fit")
        case.reset_reads((0, 9, 21, 63))
        case.restart(8)

    flag = fitted_burst(case, ctrl)
    done = flag + FIT_WORDS + m.LEVEL_DELAY
    case.reset_at(done - 1, 1, "level measurement done in the cycle after the first low edge",
                  case.first_access(False, m.ADDR_STATUS))
    case.check(case.first_reset + 1 in case.captured["measure"],
               f"no measurement due in the second reset cycle")
    case.reset_reads((0, 9, 21, 63))
    case.restart(24)
    return case.close(folder)


BUILDERS = [commit_case, change_case, install_case, switch_case, save_case, fit_case]
