# =============================================================================
# cases_burst_queue_reduced.py : longest late switch and least lead, reduced
# =============================================================================

import cases_burst_queue_more as queue


def bound_exact_case(folder):
    """Longest late switch at the reduced sizes, 62 cycles after its flag
    (Sections 13 and 15.11)."""
    return queue.bound_case(folder, "reduced_queue_bound_exact", 0, 8900, length=320)


def bound_beyond_case(folder):
    """The commit one cycle later, so the switch is ready first and cancels
    it (Sections 15.4 and 15.11)."""
    return queue.bound_case(folder, "reduced_queue_bound_beyond", 1, 8910, length=320)


def lead_case(folder):
    """BURST_LEAD of 26 behind a host LOAD of 18 cycles, with leads of 26,
    25 and 24 (Sections 13 and 15.11)."""
    return queue.lead_case(folder, "reduced_queue_lead", 8920, length=400)


BUILDERS = [bound_exact_case, bound_beyond_case, lead_case]

# The longest late switch and the least lead exist at the reduced sizes
# only, so the test target replays them too.
RACE = BUILDERS
