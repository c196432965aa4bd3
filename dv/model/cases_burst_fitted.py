# =============================================================================
# cases_burst_fitted.py : fitted bit at a switch without a swap, PROFILE_INFO
# =============================================================================

import numpy as np

import eru_model as m
import cases_burst as cb

PROFILE        = 0
OTHER          = 1
LEVEL_WORDS    = 4
FITTED         = 1 << m.BURST_STATUS_FITTED
CTRL_FIT       = cb.burst_ctrl(level=True, save=False, words=LEVEL_WORDS)
CTRL_FIT_SAVE  = cb.burst_ctrl(level=True, save=True, words=LEVEL_WORDS)
L_REFINED      = 4
GAINS          = (0.7, 1.2)
TRAIN_BURSTS   = 5
# invalid NRZ profile at L 4 with the references of R(NRZ, 4)
INVALID_INFO   = 0x06000040

# =============================================================================
# Helpers
# =============================================================================


def fitted(case):
    return case.peek(m.ADDR_BURST_STATUS) & FITTED != 0


def read_at(case, cycle, address):
    """Read whose access phase is the given cycle. Returns the transfer,
    whose data the model fills in."""
    transfer = case.transfer(False, address)
    case.schedule(cycle - 1, transfer)
    return transfer


def check_fitted(case, transfer, expected, text):
    value = transfer.read_data
    case.check(value is not None and (value & FITTED != 0) == expected,
               f"{text}: BURST_STATUS {value} in cycle {transfer.complete_cycle}")


def wait_serve(case, kind, limit, what):
    """Line words until the model serves an operation of the given kind.
    Returns that operation."""
    for _ in range(limit):
        operation = case.model.operation
        if operation is not None and operation.kind == kind and operation.serve == case.now - 1:
            return operation
        case.step()
    raise RuntimeError(f"{case.name}: no {what} within {limit} words")


def fitted_burst(case, lead=m.PREFETCH_LAT + 4):
    """A burst of PROFILE switched in time and fitted. Returns the fit."""
    flag = cb.first_burst(case, PROFILE, 1, lead)
    fit = wait_serve(case, "fit", m.COMMIT_BOUND + LEVEL_WORDS + 16, "level fit")
    case.expect_switch(flag, flag + m.FLAG_ARRIVAL, "first burst")
    case.check(fit.serve == flag + m.FLAG_ARRIVAL + m.COMMIT_BOUND,
               f"fit served in {fit.serve}, not f + {m.COMMIT_BOUND}")
    return fit


def flag_in(case, arrival, text):
    """Flagged word of PROFILE whose flag arrives in the given cycle, with
    BURST_STATUS read in the cycles before and after it. Returns the accept
    cycle."""
    case.settle()
    case.announce(PROFILE)
    accept = arrival - m.FLAG_ARRIVAL
    if case.now + 4 > accept:
        raise RuntimeError(f"{case.name}: flag at {accept} is too close")
    before = read_at(case, arrival - 1, m.ADDR_BURST_STATUS)
    after = read_at(case, arrival + 1, m.ADDR_BURST_STATUS)
    while case.now < accept:
        case.step()
    case.note(text)
    flag = case.flag()
    case.steps(3)
    check_fitted(case, before, True, "before the flag")
    check_fitted(case, after, False, "after the flag")
    case.expect_switch(flag, arrival, "same profile")
    case.check(case.flag_bursts[flag].no_swap, f"flag at {flag} swapped")
    return flag


def refit(case, flag):
    """The new burst's own fit: BURST_STATUS reads FITTED 0 up to its swap
    cycle and 1 from the cycle after."""
    case.check(not fitted(case), f"FITTED set after the flag at {flag}")
    fit = wait_serve(case, "fit", m.COMMIT_BOUND + LEVEL_WORDS + 16, "second level fit")
    swap = read_at(case, fit.swap, m.ADDR_BURST_STATUS)
    after = read_at(case, fit.swap + 2, m.ADDR_BURST_STATUS)
    case.steps(m.FIT_BOUND)
    case.settle()
    check_fitted(case, swap, False, "in the second fit's swap cycle")
    check_fitted(case, after, True, "after the second fit's swap")
    return fit


# =============================================================================
# Switch without a swap in a copy cycle and at the end of a LOAD
# =============================================================================


def fit_copy_case(folder):
    """The next flag of the active profile arrives in the copy cycle of the
    previous burst's level fit."""
    case = cb.BurstCase("burst_fitted_fit_copy", cb.line(600, 7100))
    cb.start(case, [dict(profile=PROFILE)], ctrl=CTRL_FIT)
    fit = fitted_burst(case)
    flag = flag_in(case, fit.copy, "flag of the same profile in the fit's copy cycle")
    refit(case, flag)
    return cb.close_case(case, folder)


def commit_copy_case(folder):
    """The next flag of the active profile arrives in the copy cycle of a
    host commit, whose swap took the shadow's set fitted bit."""
    case = cb.BurstCase("burst_fitted_commit_copy", cb.line(700, 7200))
    cb.start(case, [dict(profile=PROFILE)], ctrl=CTRL_FIT)
    fitted_burst(case)
    case.steps(m.FIT_BOUND)
    case.settle()
    case.note("host commit after the fit's unlock")
    case.pulse(commit=1)
    commit = wait_serve(case, "commit", 8, "host commit")
    case.check(fitted(case), "FITTED clear after the commit's swap")
    flag = flag_in(case, commit.copy, "flag of the same profile in the commit's copy cycle")
    refit(case, flag)
    return cb.close_case(case, folder)


def load_end_case(folder):
    """The next flag of the active profile arrives in the last busy cycle
    of a host LOAD, which clears the shadow's fitted bit."""
    case = cb.BurstCase("burst_fitted_load_end", cb.line(700, 7300))
    cb.start(case, [dict(profile=PROFILE), dict(profile=OTHER)], ctrl=CTRL_FIT)
    fitted_burst(case)
    case.steps(m.FIT_BOUND)
    case.settle()
    case.note("host LOAD after the fit's unlock")
    case.profile_cmd(cb.LOAD, OTHER)
    load = wait_serve(case, "profile", 8, "host LOAD")
    case.check(load.copy == load.serve + m.PROFILE_LOAD_LAST,
               f"LOAD ends in {load.copy}, not h + {m.PROFILE_LOAD_LAST}")
    case.check(fitted(case), "FITTED clear during the LOAD")
    flag = flag_in(case, load.copy, "flag of the same profile in the LOAD's last busy cycle")
    refit(case, flag)
    case.read(m.ADDR_STATUS)
    return cb.close_case(case, folder)


class ScaledLine:
    """Line words with every sample's distance from mid-scale multiplied by
    gain, so each burst can arrive at its own level."""

    def __init__(self, source):
        self.source = source
        self.gain = 1.0

    @property
    def position(self):
        return self.source.position

    def __iter__(self):
        return self

    def __next__(self):
        codes = next(self.source).astype(np.int64) - 64
        scaled = np.floor(codes * self.gain + 0.5).astype(np.int64) + 64
        return np.clip(scaled, 0, 127).astype(np.uint8)

    def take(self, count):
        return [next(self) for _ in range(count)]


def train_copy_case(folder):
    """A training run of the active profile with LEVEL set, over bursts at
    two levels, each next flag in the copy cycle of the previous burst's
    fit. Every burst's words up to its own fit pause the run, which
    TRAIN_STATUS shows in the lock state with COUNT kept."""
    case = cb.BurstCase("burst_fitted_train_copy", ScaledLine(cb.line(900, 7500, level="clean")))
    cb.start(case, [dict(profile=PROFILE)], ctrl=CTRL_FIT)
    case.line.gain = GAINS[0]
    fit = fitted_burst(case)
    case.note("RETRAIN before the first fit's swap")
    case.pulse(retrain=1)
    case.settle()
    paused = []
    for index in range(1, TRAIN_BURSTS):
        case.line.gain = GAINS[index % 2]
        flag = flag_in(case, fit.copy, f"burst at gain {case.line.gain} in the fit's copy cycle")
        case.check(not fitted(case), f"FITTED set after the flag at {flag}")
        fit = wait_serve(case, "fit", m.COMMIT_BOUND + LEVEL_WORDS + 16, "level fit")
        status = read_at(case, fit.swap, m.ADDR_TRAIN_STATUS)
        while case.now <= fit.swap:
            case.step()
        paused.append(status)
    states = [(value.read_data & 3, value.read_data >> m.TRAIN_STATUS_COUNT & 0x7FFFF)
              for value in paused]
    case.summary.append("state and COUNT before each fit " + " ".join(f"{s}:{c}" for s, c in states))
    case.check(all(state == m.TRAIN_LOCK for state, _ in states),
               "the run did not pause before a burst's fit")
    case.check(states[-1][1] > 0, "the run took no word")
    case.steps(8)
    case.read(m.ADDR_TRAIN_STATUS)
    return cb.close_case(case, folder)


# =============================================================================
# PROFILE_INFO of a profile saved invalid
# =============================================================================


def invalid_info_case(folder):
    """No commit since reset, so the switch to the new profile PROFILE
    leaves ACQUIRED 0. Its level fit and an L change refine the bank, and
    the switch to OTHER saves PROFILE invalid with the measured references,
    which PROFILE_INFO and a LOAD must not show."""
    case = cb.BurstCase("burst_invalid_profile_info", cb.line(800, 7400))
    cb.start(case, [], ctrl=CTRL_FIT_SAVE)
    fitted_burst(case)
    case.steps(m.FIT_BOUND)
    case.settle()
    case.note(f"L change to {L_REFINED}, which sets the refined bit")
    case.write(m.ADDR_L_NEXT, L_REFINED)
    case.pulse(l_change=1)
    case.settle()
    case.steps(m.L_CHANGE_BOUND)
    case.probe((m.ADDR_STATUS, m.ADDR_BURST_STATUS))
    case.announce(OTHER)
    case.steps(m.PREFETCH_LAT + 4)
    case.note("switch to another profile saves the refined bank invalid")
    other = case.flag()
    case.steps(m.SAVE_LAT + 4)
    case.profile_cmd(0, PROFILE)
    info = case.transfer(False, m.ADDR_PROFILE_INFO)
    case.queue.append(info)
    case.pulse(staging_clear=1)
    case.profile_op(cb.LOAD, PROFILE)
    case.read(m.ADDR_SHADOW_INFO)
    case.read(m.ADDR_SHADOW_TABLE)
    case.pulse(staging_clear=1)

    # The loaded reset table is committed, which sets ACQUIRED, and a burst
    # of the profile is decoded with it unsquelched.
    case.note("commit of the loaded profile and a burst of it without a swap")
    case.settle()
    case.pulse(commit=1)
    wait_serve(case, "commit", 16, "host commit")
    case.steps(m.COMMIT_BOUND)
    case.settle()
    case.announce(PROFILE)
    case.steps(4)
    again = case.flag()
    case.steps(32)
    case.read(m.ADDR_STATUS)

    case.expect_switch(other, other + m.FLAG_ARRIVAL, "switch to the other profile")
    case.expect_switch(again, again + m.FLAG_ARRIVAL, "burst of the loaded profile")
    case.check(case.flag_bursts[again].no_swap, f"flag at {again} swapped")
    profile = case.model.profiles[PROFILE]
    level = next(iter(case.flag_bursts.values())).level
    case.check(not profile.valid and profile.memory == L_REFINED and profile.table is not None,
               "the profile was not saved invalid at the new L")
    case.check(level is not None and (profile.mean, profile.dev) == level
               and level != m.reset_reference(m.MODE_NRZ, L_REFINED),
               f"saved references {(profile.mean, profile.dev)}, measured {level}")
    case.check(info.read_data == INVALID_INFO, f"PROFILE_INFO {info.read_data}")
    return cb.close_case(case, folder)


BUILDERS = [fit_copy_case, commit_copy_case, load_end_case, train_copy_case, invalid_info_case]
