# =============================================================================
# cases_burst_enable_install.py : burst mode clear and the longest shadow wait
# =============================================================================

import numpy as np

import eru_model as m
import cases_burst as cb

KNOWN, NEW     = cb.A, cb.C
KNOWN_LEVEL    = (6, 90)
TRAIN_COUNT    = 48
SETTLE         = 4

# =============================================================================
# Helpers
# =============================================================================


def idle_until(case, predicate, limit, what):
    """Idle cycles until predicate(case) holds. Returns the cycle."""
    for _ in range(limit):
        if predicate(case):
            return case.now
        case.tick()
    raise RuntimeError(f"{case.name}: no {what} within {limit} cycles")


def table_of(bank):
    return np.array(bank.entries, dtype=np.int64)


# =============================================================================
# Install served into another profile's bank, saved by the next switch
# =============================================================================


def enable_clear_install_case(folder):
    """A run of N (profile C, never stored) trained in its burst with LEVEL
    clear and SAVE set. Its divide runs into a burst of the known profile
    A, so the complete buffer waits for N. BURST_CTRL.ENABLE is cleared
    there, the install is served into A's bank with A's tag, and with
    ENABLE set again the switch to N saves the trained table into A, which
    PROFILE_INFO and a host LOAD of A read back."""
    ctrl = cb.burst_ctrl(level=False, save=True)
    case = cb.BurstCase("burst_train_enable_clear", cb.line(400, 6400, level="clean"))
    case.write(m.ADDR_TRAIN_COUNT, TRAIN_COUNT)
    case.note("A stored valid with moved entries and its own references")
    cb.start(case, [dict(profile=KNOWN, changes=cb.swapped_entries(12, 6401), level=KNOWN_LEVEL)],
             ctrl=ctrl)

    # run of N up to its divide
    case.note("burst of N, RETRAIN in it")
    cb.first_burst(case, NEW, 4)
    case.pulse(retrain=1)
    case.settle()
    case.feed_until(lambda c: c.train_state() == m.TRAIN_LOAD, 400, "divide")
    run_profile = case.model.trainer.profile

    # divide completes in A's burst
    case.note("burst of A during the divide")
    case.announce(KNOWN)
    case.steps(m.PREFETCH_LAT + 4)
    flag_known = case.flag()
    case.steps(SETTLE)
    case.streaming = False
    result = case.model.trainer.result
    if result is None:
        raise RuntimeError(f"{case.name}: divide not started")
    idle_until(case, lambda c: c.now > result.complete + SETTLE, m.DIVIDE_CYCLES + 8, "complete buffer")
    case.note("buffer complete, waiting for N")
    case.probe((m.ADDR_STATUS, m.ADDR_TRAIN_STATUS, m.ADDR_BURST_STATUS))
    case.settle()
    waiting = case.status_bit(m.STATUS_PEND_LOAD) == 0 and case.train_state() == m.TRAIN_LOAD
    bank_before = case.model.banks[case.model.active].copy()

    # ENABLE cleared, install served into A's bank
    case.note("ENABLE cleared with A active")
    clear = case.now + 1
    case.write_in(clear, m.ADDR_BURST_CTRL, ctrl & ~cb.BURST_ON)
    case.read_in(clear + 2, m.ADDR_STATUS)
    case.read_in(clear + 4, m.ADDR_TRAIN_STATUS)
    installs = []

    def installed(c):
        operation = c.model.operation
        if operation is not None and operation.kind == "load" and operation.serve not in installs:
            installs.append(operation.serve)
        return c.train_status().done == 1 and c.status_bit(m.STATUS_BUSY) == 0

    idle_until(case, installed, m.INSTALL_BOUND + 16, "install unlock")
    case.settle()
    case.probe((m.ADDR_STATUS, m.ADDR_TRAIN_STATUS, m.ADDR_BURST_STATUS, m.ADDR_ACTIVE_INFO))
    case.settle()
    bank_after = case.model.banks[case.model.active].copy()

    # ENABLE set again, the switch to N saves A
    case.note("ENABLE set again, burst of N saves A")
    case.write(m.ADDR_BURST_CTRL, ctrl)
    case.settle()
    case.announce(NEW)
    case.idle(m.PREFETCH_LAT + 4)
    case.streaming = True
    flag_new = case.flag()
    case.steps(m.SAVE_LAT + 4)
    case.streaming = False
    case.info(KNOWN)
    case.note("A loaded into the shadow and read back")
    case.profile_op(cb.LOAD, KNOWN)
    case.read(m.ADDR_SHADOW_INFO)
    case.read_shadow_table()
    case.settle()
    case.streaming = True

    # outcomes the stimulus is built for
    expected = m.install_table(result, table_of(bank_before))
    onto_reset = m.install_table(result, m.reset_table())
    profile = case.model.profiles[KNOWN]
    case.check(run_profile == NEW, f"run profile {run_profile}, expected N")
    case.expect_switch(flag_known, flag_known + m.FLAG_ARRIVAL, "A")
    case.expect_switch(flag_new, flag_new + m.FLAG_ARRIVAL, "N after ENABLE set again")
    case.check(waiting, "install request not held back while A is active")
    case.check(bank_before.profile == KNOWN, "A's bank not active when ENABLE was cleared")
    case.check(len(installs) == 1 and clear < installs[0] <= clear + 2,
               f"install served in {installs}, expected right after the clear in {clear}")
    case.check(bank_after.profile == KNOWN and bank_after.refined,
               "install did not keep A's tag or set the refined bit")
    case.check(np.array_equal(table_of(bank_after), expected), "install not onto A's entries")
    case.check(not np.array_equal(expected, onto_reset)
               and not np.array_equal(expected, table_of(bank_before)),
               "trained table does not tell A's entries from the reset table's")
    case.check(profile.valid and profile.table is not None and np.array_equal(profile.table, expected),
               "A not saved valid with the trained table")
    case.check((profile.mean, profile.dev) == tuple(result.level) != KNOWN_LEVEL,
               f"A saved with references {(profile.mean, profile.dev)}, buffer's {result.level}")
    case.check(not case.model.profiles[NEW].valid, "N saved")
    case.summary.append(f"install in {installs}, references {tuple(result.level)}, "
                        f"{int(result.counted.sum())} patterns counted")
    case.summary.append(cb.switch_delays(case))
    return cb.close_case(case, folder)


# =============================================================================
# Longest shadow write wait
# =============================================================================

# The write is set up in the fit's serve cycle t and waits from t + 1 to the
# switch's unlock in t + 80 + COMMIT_BOUND.
WAIT_LONGEST   = m.FIT_SWAP + 1 + m.COMMIT_BOUND


def fit_switch_wait(announce_lead):
    """A shadow write set up in the serve cycle t of A's level fit, the flag
    of B arriving in the fit's swap cycle t + FIT_SWAP, and B's announcement
    announce_lead cycles before that arrival. Returns the case, the write,
    t, whether the fit was served in t, and the flag of B."""
    case = cb.BurstCase("burst_wait_fit_switch")
    cb.two_profiles(case, ctrl=cb.burst_ctrl(level=True, words=4), words=300, seed=21)
    flag_known = cb.first_burst(case, cb.A, 4)
    serve = flag_known + m.FLAG_ARRIVAL + m.COMMIT_BOUND
    arrival = serve + m.FIT_SWAP
    case.steps(serve - case.now)
    case.note("shadow write set up in the fit's serve cycle")
    case.write_in(serve + 1, m.ADDR_SHADOW_TABLE + 4 * 5, m.table_write_data((40, -40)))
    write = case.scheduled[serve]
    case.step()
    operation = case.model.operation
    fitted = operation is not None and operation.kind == "fit" and operation.serve == serve
    case.steps(arrival - announce_lead - case.now)
    case.announce(cb.B)
    case.steps(arrival - m.FLAG_ARRIVAL - case.now)
    case.note("flag of B arriving in the fit's swap cycle")
    flag_other = case.flag()
    case.steps(m.COMMIT_BOUND + 4)
    case.probe((m.ADDR_STATUS, m.ADDR_SHADOW_INFO, m.ADDR_SHADOW_TABLE + 4 * 5))
    case.settle()
    return case, write, serve, fitted, flag_other


def fit_switch_wait_case(folder):
    """Among the announcement leads, the one whose prefetch completes one
    cycle after the flag's arrival, so the fit is ended in its swap cycle
    and the switch is served in the cycle after."""
    for lead in range(m.PREFETCH_LAT - 2, m.PREFETCH_LAT + 6):
        case, write, serve, fitted, flag_other = fit_switch_wait(lead)
        if case.switch_cycle(flag_other) == flag_other + m.FLAG_ARRIVAL + 1:
            break
    else:
        raise RuntimeError("no announcement lead serves the switch one cycle after its flag")
    case.check(fitted, f"A's fit not served in cycle {serve}")
    case.expect_switch(flag_other, flag_other + m.FLAG_ARRIVAL + 1, "one cycle after the fit's swap")
    waited = write.complete_cycle - write.setup_cycle
    case.check(waited == WAIT_LONGEST and not write.error,
               f"shadow write completed in access cycle {waited}, expected {WAIT_LONGEST}")
    case.check(case.peek(m.ADDR_SHADOW_TABLE + 4 * 5) == m.table_word((40, -40)),
               "shadow write overwritten by the switch's copy")
    case.summary.append(f"announcement lead {lead}, write completed in access cycle {waited}")
    return cb.close_case(case, folder)


BUILDERS = [enable_clear_install_case, fit_switch_wait_case]
