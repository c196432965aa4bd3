# =============================================================================
# cases_pending.py : STATUS pending bits read cycle by cycle
# =============================================================================

import eru_model as m
import gen_cases as g

TRAIN_WORDS   = 32
TRAIN_LOCK    = 2 | 64 << 8 | 64 << 16    # two-word check group
INTERVAL      = 16
COMMIT_AHEAD  = 10                        # host commit access before the install request
RETRAIN_AFTER = 12                        # install request to RETRAIN arrival, at least


# =============================================================================
# Reads and their expected bits
# =============================================================================


def bit(value, position):
    return value >> position & 1


class Probe:
    """STATUS reads in chosen access cycles, each with the pending and BUSY
    values that the specification gives for its cycle. Every cycle fed is
    logged with the model's STATUS and TRAIN_STATUS."""

    def __init__(self, case, pending_bit):
        self.case = case
        self.pending_bit = pending_bit
        self.planned = []
        self.log = {}

    def read(self, cycle, pending, busy):
        self.case.read_in(cycle, m.ADDR_STATUS)
        self.planned.append((self.case.intended[-1][0], cycle, pending, busy))

    def feed_to(self, end):
        case = self.case
        while case.now < end:
            self.log[case.now] = (case.peek(m.ADDR_STATUS), case.peek(m.ADDR_TRAIN_STATUS))
            case.line_word()

    def feed_while_apb(self):
        case = self.case
        while case.queue or case.scheduled or case.model.apb_busy:
            self.feed_to(case.now + 1)

    def check(self, least_ones):
        case = self.case
        ones = 0
        for transfer, cycle, pending, busy in self.planned:
            if transfer.setup_cycle != cycle - 1 or transfer.complete_cycle != cycle:
                case.check(False, f"STATUS read planned for cycle {cycle} set up in "
                           f"{transfer.setup_cycle}, completed in {transfer.complete_cycle}")
                continue
            value = transfer.read_data
            seen = (bit(value, self.pending_bit), bit(value, m.STATUS_BUSY))
            case.check(seen == (pending, busy), f"STATUS in cycle {cycle} reads pending, BUSY "
                       f"{seen}, specification {(pending, busy)}")
            ones += seen[0]
        case.check(ones >= least_ones, f"{ones} reads see the pending bit, expected {least_ones}")
        case.summary.append(f"{len(self.planned)} STATUS reads, {ones} pending")


def output_cycles(case, since):
    return sorted(word.output_cycle for word in case.model.words
                  if not word.dropped and word.output_cycle is not None
                  and word.output_cycle > since)


# =============================================================================
# Training install request
# =============================================================================


def start_training(probe):
    case = probe.case
    case.write(m.ADDR_TRAIN_COUNT, TRAIN_WORDS)
    case.write(m.ADDR_TRAIN_LOCK, TRAIN_LOCK)
    case.pulse(retrain=1)
    probe.feed_while_apb()


def load_request(probe):
    """First cycle of the install request: the buffer is complete
    DIVIDE_CYCLES after the first cycle in which TRAIN_STATUS reads the
    load state."""
    divide = probe.case.find(lambda c: c.train_state() == m.TRAIN_LOAD, 4 * TRAIN_WORDS + 80,
                             "load state")
    return divide + m.DIVIDE_CYCLES


def check_load_request(probe, request):
    case = probe.case
    divide = request - m.DIVIDE_CYCLES
    before = probe.log[divide - 1][1]
    after = probe.log[divide][1]
    completing = divide - 3 in output_cycles(case, divide - 4)
    case.check(before & 3 == m.TRAIN_ACCUMULATE
               and before >> m.TRAIN_STATUS_COUNT & 0x7FFFF == TRAIN_WORDS - 1
               and after & 3 == m.TRAIN_LOAD and completing,
               f"divide of cycle {divide} does not start in o(N) + 3 of the word that "
               f"completes TRAIN_COUNT")
    case.check(not any(bit(probe.log[cycle][0], m.STATUS_PEND_LOAD)
                       for cycle in range(divide, request)),
               f"install request before the buffer is complete in cycle {request}")


def withdrawn_round(probe, parity):
    """Install request raised while a host commit holds the sequencer, then
    withdrawn by RETRAIN. The reads keep the parity of the RETRAIN write's
    access cycle, so the two rounds together cover every cycle from four
    before the request to three before the RETRAIN arrives."""
    case = probe.case
    request = load_request(probe)
    arrival = request + RETRAIN_AFTER + 1 - parity
    case.note(f"host commit, then an install request in cycle {request} withdrawn by RETRAIN "
              f"in cycle {arrival}", request - COMMIT_AHEAD - 1)
    case.pulse_in(request - COMMIT_AHEAD, commit=1)
    for cycle in range(request - 4 + parity, arrival - 1, 2):
        probe.read(cycle, int(request <= cycle <= arrival), 1)
    case.pulse_in(arrival - 1, retrain=1)
    for cycle in (arrival + 1, arrival + 3):
        probe.read(cycle, 0, 1)
    probe.feed_to(arrival + 4)
    check_load_request(probe, request)
    commit = request - COMMIT_AHEAD + 1
    case.check(bit(probe.log[commit][0], m.STATUS_BUSY) == 0
               and bit(probe.log[commit + 1][0], m.STATUS_BUSY) == 1,
               f"host commit not served in its arrival cycle {commit}")


def served_round(probe, parity):
    """Install request raised with the sequencer idle and served in the
    cycle it arrives."""
    case = probe.case
    request = load_request(probe)
    case.note(f"install request in cycle {request}, served in that cycle", request - 5)
    for cycle in range(request - 4 + parity, request + 5, 2):
        probe.read(cycle, int(cycle == request), int(cycle > request))
    probe.feed_to(request + 5)
    check_load_request(probe, request)


def pending_load_case(folder):
    case = g.Case("pending_load")
    case.line = g.Line(600 + 4 * m.DIVIDE_CYCLES, g.SHORT, "mid", 2500)
    probe = Probe(case, m.STATUS_PEND_LOAD)
    case.reset()
    case.note("training from the reset table, TRAIN_COUNT 32, two-word check groups")
    start_training(probe)

    withdrawn_round(probe, 0)
    withdrawn_round(probe, 1)
    served_round(probe, 0)

    case.note("reset in the install's drain")
    case.reset()
    start_training(probe)
    served_round(probe, 1)

    case.finish_line(4)
    words = case.finish(folder)
    probe.check(least_ones=RETRAIN_AFTER)
    return words, case


# =============================================================================
# Tracker commit request
# =============================================================================


def check_track_request(probe, request, enabled):
    """A tracker commit request is presented in o(N) + 2 of the word that
    brings the word count to INTERVAL."""
    case = probe.case
    counted = output_cycles(case, enabled)
    boundaries = set(counted[INTERVAL - 1::INTERVAL])
    case.check(request - 2 in boundaries, f"tracker commit request of cycle {request} is not "
               f"o(N) + 2 of an INTERVAL word")


def track_served_round(probe, parity, enabled):
    case = probe.case
    request = g.next_tracker_request(case, case.now + 8)
    case.note(f"tracker commit request in cycle {request}, served in that cycle", request - 5)
    for cycle in range(request - 4 + parity, request + 5, 2):
        probe.read(cycle, int(cycle == request), int(cycle > request))
    probe.feed_to(request + 5)
    check_track_request(probe, request, enabled)


def track_waiting_round(probe, parity, enabled):
    """Host commit reaching the sequencer with the tracker commit request,
    which waits for the unlock. The COMMIT write takes the slots of cycles
    r - 2 and r - 1."""
    case = probe.case
    request = g.next_tracker_request(case, case.now + 10)
    serve = request + m.COMMIT_BOUND
    case.note(f"host commit and tracker commit request in cycle {request}, the tracker's "
              f"served in cycle {serve}", request - 7)
    for cycle in (request - 6 + parity, request - 4 + parity):
        probe.read(cycle, 0, 0)
    case.pulse_in(request - 1, commit=1)
    for cycle in range(request + 1 + parity, serve + 5, 2):
        probe.read(cycle, int(cycle <= serve), int(cycle != serve))
    probe.feed_to(serve + 5)
    check_track_request(probe, request, enabled)


def pending_track_case(folder):
    case = g.Case("pending_track")
    case.line = g.Line(600, g.SHORT, "mid", 2510)
    probe = Probe(case, m.STATUS_PEND_TRACK)
    case.reset()
    case.note(f"host commit of the reset table, tracking on, INTERVAL {INTERVAL}")
    case.write(m.ADDR_TRACK_CTRL, g.track_ctrl(5, INTERVAL))
    case.tracking = 1
    case.pulse(commit=1)
    enabling = case.intended[-1][0]
    probe.feed_while_apb()
    enabled = enabling.complete_cycle

    track_served_round(probe, 0, enabled)
    track_served_round(probe, 1, enabled)
    track_waiting_round(probe, 0, enabled)
    track_waiting_round(probe, 1, enabled)

    case.finish_line(4)
    words = case.finish(folder)
    probe.check(least_ones=m.COMMIT_BOUND + 1)
    return words, case


BUILDERS = [pending_load_case, pending_track_case]
