# =============================================================================
# test_burst_model.py : burst-mode rules of the transaction model
# =============================================================================

import os
import pathlib
import subprocess
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import channel  # noqa: E402
import eru_model as m  # noqa: E402
from line_stimulus import Driver, ENABLE, COMMIT, L_CHANGE, SNAPSHOT, table_data, table_read  # noqa: E402

FULL = pytest.mark.skipif(m.REDUCED, reason="hand values at the shipped sizes")

BURST_ON   = 1 << m.BURST_CTRL_ENABLE
LEVEL_ON   = 1 << m.BURST_CTRL_LEVEL
SAVE_ON    = 1 << m.BURST_CTRL_SAVE

PEND_SWITCH = 1 << m.STATUS_PEND_SWITCH
PEND_FIT    = 1 << m.STATUS_PEND_FIT
PEND_PROFILE = 1 << m.STATUS_PEND_PROFILE
BUSY        = 1 << m.STATUS_BUSY
ACQUIRED    = 1 << m.STATUS_ACQUIRED
LATE        = 1 << m.IRQ_BURST_LATE
CANCELLED   = 1 << m.IRQ_CANCELLED

PROBES = (m.ADDR_STATUS, m.ADDR_BURST_STATUS, m.ADDR_ACTIVE_INFO, m.ADDR_IRQ_STATUS,
          m.ADDR_PROFILE_INFO, m.ADDR_BURST_FIT, m.ADDR_SHADOW_INFO)


# =============================================================================
# Stimulus
# =============================================================================


class BurstDriver(Driver):
    """Driver with the burst flag and the announcement sideband."""

    def __init__(self, probes=PROBES):
        super().__init__(probes)
        self.announcements = {}

    def tick(self, valid=0, los=0, codes=None, rst_n=1, burst=0):
        for address, values in self.trace.items():
            values.append(self.model.read_register(address)[0])
        apb = self.scheduled.pop(self.now, None)
        profile = self.announcements.pop(self.now, None)
        if valid:
            self.accepts.append(self.now)
        self.model.step(m.Cycle(rst_n, valid, los, codes, apb, burst,
                                int(profile is not None), profile or 0))

    def announce(self, profile, cycle=None):
        cycle = self.now if cycle is None else cycle
        self.announcements[cycle] = profile
        return cycle

    def idle(self, count):
        for _ in range(count):
            self.tick()

    def until(self, cycle):
        self.idle(cycle - self.now)

    def stream(self, count, codes=None, flags=(0,), los=()):
        """count words under continuous input, flagged at the given indices."""
        first = self.now
        for index in range(count):
            word = codes[index] if isinstance(codes, list) else codes
            self.tick(1, int(index in los), word, burst=int(index in flags))
        return first

    def status(self, cycle):
        return self.at(m.ADDR_STATUS, cycle)

    def burst_status(self, cycle):
        return self.at(m.ADDR_BURST_STATUS, cycle)

    def epoch(self, cycle):
        return self.at(m.ADDR_ACTIVE_INFO, cycle) & 0xF

    def irq(self, cycle):
        return self.at(m.ADDR_IRQ_STATUS, cycle)


def flat(value):
    """Codes of a word whose corrected samples are all value."""
    return np.full(m.SAMPLES, 64 + value, dtype=np.uint8)


def split(high, low):
    """Codes of a word, half its samples at high and half at low."""
    codes = np.full(m.SAMPLES, 64 + low, dtype=np.uint8)
    codes[::2] = 64 + high
    return codes


def started(burst_ctrl=BURST_ON, level_words=16):
    d = BurstDriver()
    d.reset()
    d.write(d.now + 2, m.ADDR_CTRL, ENABLE)
    d.write(d.now + 5, m.ADDR_BURST_CTRL, burst_ctrl | level_words << m.BURST_CTRL_LEVEL_WORDS)
    d.idle(8)
    return d


def by_accept(words):
    return {word.accept_cycle: word for word in words}


def profile_info(valid, mode, memory, mean, dev):
    return (valid | mode << m.PROFILE_INFO_MODE | memory << m.PROFILE_INFO_L
            | (mean & 0x1FF) << m.PROFILE_INFO_MEAN | dev << m.PROFILE_INFO_DEV)


# =============================================================================
# Profiles, references and the level fit arithmetic
# =============================================================================


@FULL
@pytest.mark.parametrize("mode, memory, mean, dev", [
    (m.MODE_NRZ, 5, 0, 96), (m.MODE_NRZ, 4, 0, 96), (m.MODE_NRZ, 3, 0, 96),
    (m.MODE_NRZ, 2, 0, 64), (m.MODE_PAM4, 2, 0, 104), (m.MODE_PAM4, 1, 0, 104)])
def test_reset_table_references(mode, memory, mean, dev):
    assert m.reset_reference(mode, memory) == (mean, dev)


def test_level_measurement_formula():
    # S1 = 256 * 16, u = 64; every sample is 96 from u after the factor 4
    words = [np.tile([40, -8], m.SAMPLES // 2)] * 4
    assert m.level_measure(words) == (64, 96)

    # first word flat at 10 (u = 40), second flat at -6: D = 0 + 256 * 64
    words = [np.full(m.SAMPLES, 10), np.full(m.SAMPLES, -6)]
    # m = floor(256 * 4 / (64 * 2)) = 8 and a = floor(256 * 64 / 512) = 32
    assert m.level_measure(words) == (8, 32)

    # negative mean rounds down: all samples -1 gives m = -4, one sample -2 pulls it below
    words = [np.full(m.SAMPLES, -1)]
    words[0][0] = -2
    assert m.level_measure(words)[0] == -5

    # the widest swing: u = floor(256 * 63 / 64) = 252, |4 (-64) - 252| = 508
    # on three of four words, so a = 381
    words = [np.full(m.SAMPLES, 63)] + [np.full(m.SAMPLES, -64)] * 3
    assert m.level_measure(words) == (63 - 3 * 64, 381)

    # terms of 508 after a first word at the top rail: no limit is needed
    words = [np.full(m.SAMPLES, 63), np.full(m.SAMPLES, -64)]
    assert m.level_measure(words)[1] == 254
    words = [np.full(m.SAMPLES, 63)] + [np.full(m.SAMPLES, -64)] * 63
    assert m.level_measure(words)[1] == 500


@pytest.mark.parametrize("deviation, reference, gain", [
    (67, 96, 179),     # -3 dB of 96: 178.67 rounds up
    (68, 96, 181),     # 181.33 rounds down
    (96, 96, 256),     # 0 dB
    (135, 96, 360),    # +3 dB: exactly 360
    (97, 96, 259),     # 258.67
    (40, 96, 128),     # below 0.5, clamped
    (200, 96, 512),    # above 2.0, clamped
    (48, 96, 128),     # exactly 0.5
    (192, 96, 512),    # exactly 2.0
    (48, 97, 128),     # 126.68 rounds to 127, clamped to 0.5
    (49, 97, 129),     # 129.32
    (253, 127, 510),   # 509.98 rounds up to 510
    (254, 127, 512),   # exactly 2.0
    (508, 508, 256),   # the widest deviation over itself
    (508, 1, 512),
])
def test_level_gain(deviation, reference, gain):
    assert m.level_gain(deviation, reference) == gain


def test_level_gain_zero_reference():
    assert m.level_gain(0, 0) == 512
    assert m.level_gain(50, 0) == 512


@pytest.mark.parametrize("gain, mean, mean_ref, entries, expected", [
    # 0 dB about a zero mean moves the levels by m
    (256, 64, 0, [-192, -64, 64, 192], [-128, 0, 128, 255]),
    # -3 dB: floor((178 e + 128) / 256)
    (178, 8, 0, [-192, -64, 64, 192], [8 - 133, 8 - 44, 8 + 45, 8 + 134]),
    # +3 dB: floor((360 e + 128) / 256)
    (360, 0, 0, [-192, -64, 64, 192], [-256, -90, 90, 255]),
    # the difference is taken from m_ref, and the product rounds half up
    (128, 0, 10, [7, 8, 9, 11], [-1, -1, 0, 1]),
    # clamps at both ends
    (512, 100, 0, [255], [255]),
    (512, -100, 0, [-256], [-256]),
])
def test_level_fit_entries(gain, mean, mean_ref, entries, expected):
    table = np.repeat(np.array(entries)[:, None], 2, axis=1)
    fitted = m.level_fit_table(table, mean, gain, mean_ref)
    assert fitted[:, 0].tolist() == expected
    assert fitted[:, 1].tolist() == expected


# =============================================================================
# Registers
# =============================================================================


def test_burst_register_reset_values_and_refusals():
    d = started(burst_ctrl=0)
    reads = [d.read(d.now + 2 + 3 * i, address) for i, address in enumerate(
        (m.ADDR_CONFIG, m.ADDR_BURST_CTRL, m.ADDR_BURST_STATUS, m.ADDR_BURST_FIT,
         m.ADDR_PROFILE_CMD, m.ADDR_PROFILE_INFO, m.ADDR_PROFILE_LEVEL, m.ADDR_MON_BURSTS,
         m.ADDR_MON_LATE_BURSTS))]
    d.idle(30)
    refused = d.write(d.now + 2, m.ADDR_BURST_CTRL, BURST_ON | 5 << m.BURST_CTRL_LEVEL_WORDS)
    accepted = d.write(d.now + 5, m.ADDR_BURST_CTRL, SAVE_ON | 64 << m.BURST_CTRL_LEVEL_WORDS)
    readback = d.read(d.now + 8, m.ADDR_BURST_CTRL)
    enables = d.write(d.now + 11, m.ADDR_IRQ_ENABLE, 0xFFFFFFFF)
    enables_back = d.read(d.now + 14, m.ADDR_IRQ_ENABLE)
    written = d.write(d.now + 17, m.ADDR_BURST_STATUS, 0)
    d.idle(20)
    values = [transfer.read_data for transfer in reads]
    assert values[0] >> m.CONFIG_PROFILES == m.PROFILES
    assert values[1] == 16 << 8
    assert values[2:] == [0, 256, m.L_MAX << 8, profile_info(0, 0, m.L_MAX, 0, m.RESET_DEV),
                          96 << 16, 0, 0]
    assert refused.error and not accepted.error and not written.error is False
    assert readback.read_data == 4 | 64 << 8
    assert not enables.error and enables_back.read_data == 0x1FFF
    assert written.error


def test_profile_level_mean_is_signed():
    d = started()
    d.write(d.now + 2, m.ADDR_PROFILE_LEVEL, 0x1FB | 80 << 16)
    back = d.read(d.now + 5, m.ADDR_PROFILE_LEVEL)
    d.idle(8)
    assert back.read_data == 0x1FB | 80 << 16
    assert d.model.fields["level_mean"] == -5


# =============================================================================
# Burst switch
# =============================================================================


def switched(lead=m.BURST_LEAD, before=2, after=40, profile=3, burst_ctrl=BURST_ON):
    """One announcement, then words with the flag on word `before`."""
    d = started(burst_ctrl)
    announce = d.announce(profile)
    d.idle(lead)
    first = d.stream(before + after, flat(20), flags=(before,))
    d.idle(80)
    return d, announce, first + before, d.model.finish()


def test_switch_exact_cycle_under_continuous_input():
    d, _, flag, words = switched()
    arrival = flag + m.FLAG_ARRIVAL
    words = by_accept(words)
    assert words[flag].epoch == 1 and words[flag - 1].epoch == 0
    assert words[flag].burst and not words[flag - 1].burst and not words[flag + 1].burst
    assert [bool(d.status(c) & PEND_SWITCH) for c in (arrival - 1, arrival, arrival + 1)] \
        == [False, True, False]
    assert [d.epoch(c) for c in (arrival, arrival + 1)] == [0, 1]
    assert d.burst_status(arrival) & 0x7F == 0
    assert d.burst_status(arrival + 1) & 0x7F == 3 | 1 << m.BURST_STATUS_ACTIVE_HELD
    assert d.status(arrival + 1) & BUSY and d.status(arrival + m.D_DRAIN + 1) & BUSY
    assert not d.status(arrival + m.COMMIT_BOUND) & BUSY

    # an invalid profile leaves ACQUIRED clear, so the burst is squelched by
    # the acquire cause only, and words before the first flag have no profile
    assert "profile" not in words[flag].causes and "acquire" in words[flag].causes
    assert "profile" in words[flag - 1].causes
    assert not d.irq(arrival + 1) & LATE


def test_switch_after_a_hold_limit_release():
    d = started()
    d.announce(2)
    d.idle(m.BURST_LEAD)
    before = d.stream(1, flat(10), flags=())
    d.idle(m.HOLD_MAX + 6)
    flag = d.stream(4, flat(10), flags=(0,))
    d.idle(80)
    words = by_accept(d.model.finish())
    assert words[before].rule == "hold" and words[before].epoch == 0
    assert words[flag].epoch == 1
    assert not d.irq(flag + 3) & LATE


def test_switch_after_a_gap():
    d = started()
    d.announce(2)
    d.idle(m.BURST_LEAD)
    before = d.stream(1, flat(10), flags=())
    d.idle(10)
    flag = d.stream(4, flat(10), flags=(0,))
    d.idle(80)
    words = by_accept(d.model.finish())
    assert words[before].rule == "normal" and words[before].epoch == 0
    assert words[flag].epoch == 1


def test_same_profile_served_without_swap():
    d = started()
    d.announce(3)
    d.idle(m.BURST_LEAD)
    first = d.stream(10, flat(20), flags=(0,))
    d.idle(m.COMMIT_BOUND)
    d.announce(3)
    d.idle(m.BURST_LEAD)
    second = d.stream(10, flat(20), flags=(0,))
    d.idle(80)
    arrival = second + m.FLAG_ARRIVAL
    words = by_accept(d.model.finish())
    assert words[first].epoch == 1 and words[second].epoch == 1
    assert d.status(arrival) & PEND_SWITCH and not d.status(arrival + 1) & PEND_SWITCH
    assert not d.status(arrival + 1) & BUSY
    assert not d.irq(arrival + 1) & LATE
    assert "profile" not in words[second + 5].causes


def test_late_prefetch_squelches_until_the_switch():
    lead = m.PREFETCH_LAT // 2
    d, announce, flag, words = switched(lead=lead, before=0, after=30)
    arrival = flag + m.FLAG_ARRIVAL
    served = announce + m.ANNOUNCE_DELAY + m.PREFETCH_LAT
    assert served > arrival
    assert not d.irq(arrival) & LATE and d.irq(arrival + 1) & LATE
    assert d.status(served) & PEND_SWITCH and not d.status(served + 1) & PEND_SWITCH
    assert d.epoch(served) == 0 and d.epoch(served + 1) == 1
    assert not d.burst_status(served - 1) & 1 << m.BURST_STATUS_PREFETCH_DONE
    assert d.burst_status(served) & 1 << m.BURST_STATUS_PREFETCH_DONE

    # words released before s + 2 (r = c + 4) carry the profile cause
    words = by_accept(words)
    cut = served + 2 - m.RELEASE_DELAY - 1
    assert all("profile" in words[c].causes for c in range(flag, cut))
    assert all("profile" not in words[c].causes for c in range(cut, flag + 30 - 1))
    assert words[cut - 1].epoch == 0 and words[cut].epoch == 1


def test_flag_without_announcement_is_squelched_whole():
    d = started()
    flag = d.stream(12, flat(20), flags=(2,)) + 2
    d.write(d.now + 2, m.ADDR_CTRL, ENABLE | SNAPSHOT)
    bursts = d.read(d.now + 5, m.ADDR_MON_BURSTS)
    late = d.read(d.now + 8, m.ADDR_MON_LATE_BURSTS)
    d.idle(80)
    words = by_accept(d.model.finish())
    arrival = flag + m.FLAG_ARRIVAL
    assert d.irq(arrival + 1) & LATE
    assert not any(d.status(c) & PEND_SWITCH for c in range(flag, flag + 30))
    assert all("profile" in words[c].causes for c in range(flag, flag + 10))
    assert {words[c].epoch for c in words} == {0}
    assert (bursts.read_data, late.read_data) == (1, 1)


def test_announced_and_next_change_at_the_end_of_the_arrival_cycle():
    d = started()
    taken = d.announce(5)
    d.idle(m.BURST_LEAD)
    flag = d.stream(4, flat(20), flags=(0,))
    d.idle(20)
    arrival = taken + m.ANNOUNCE_DELAY
    announced = 1 << m.BURST_STATUS_ANNOUNCED
    assert d.burst_status(arrival) & (announced | 0x3F << m.BURST_STATUS_NEXT) == 0
    # the prefetch fields show the new target from the cycle after its arrival
    held = 1 << m.BURST_STATUS_PREFETCH_HELD
    assert not d.burst_status(arrival) & (held | 0x3F << m.BURST_STATUS_PREFETCH)
    assert d.burst_status(arrival + 1) >> m.BURST_STATUS_PREFETCH & 0x3F == 5
    assert d.burst_status(arrival + 1) & announced
    assert d.burst_status(arrival + 1) >> m.BURST_STATUS_NEXT & 0x3F == 5
    taken_by = flag + m.FLAG_ARRIVAL
    assert d.burst_status(taken_by) & announced and not d.burst_status(taken_by + 1) & announced
    assert d.burst_status(taken_by + 1) >> m.BURST_STATUS_NEXT & 0x3F == 5


def test_announcement_in_the_flag_cycle_is_for_the_next_burst():
    d = started()
    d.announce(1)
    d.idle(m.BURST_LEAD)
    flag = d.now
    d.announce(2, flag)
    d.stream(6, flat(20), flags=(0,))
    d.idle(60)
    arrival = flag + m.FLAG_ARRIVAL
    queued = 1 << m.BURST_STATUS_QUEUED
    announced = 1 << m.BURST_STATUS_ANNOUNCED
    assert d.burst_status(arrival + 1) & 0x3F == 1
    # QUEUED changes at the end of the cycle, and the switch served in the
    # arrival cycle releases the queue, which is handled in the cycle after
    assert not d.burst_status(arrival) & queued and d.burst_status(arrival + 1) & queued
    assert not d.burst_status(arrival + 2) & queued
    # ANNOUNCED and NEXT change at the end of the arrival cycle, so a read in
    # it still shows the announcement that the flag takes
    assert d.burst_status(arrival) & announced and d.burst_status(arrival + 1) & announced
    assert d.burst_status(arrival) >> m.BURST_STATUS_NEXT & 0x3F == 1
    assert d.burst_status(arrival + 1) >> m.BURST_STATUS_NEXT & 0x3F == 2
    # the queue is handled in s + 1, and no save holds the port, so the new
    # target shows from s + 2
    assert d.burst_status(arrival + 1) >> m.BURST_STATUS_PREFETCH & 0x3F == 1
    assert d.burst_status(arrival + 2) >> m.BURST_STATUS_PREFETCH & 0x3F == 2
    done = 1 << m.BURST_STATUS_PREFETCH_DONE
    start = arrival + 1
    assert not d.burst_status(start + m.PREFETCH_LAT - 1) & done
    assert d.burst_status(start + m.PREFETCH_LAT) & done


def test_later_flag_replaces_a_pending_switch():
    d = started()
    announce = d.announce(1)
    d.idle(m.PREFETCH_LAT // 4)
    flag = d.stream(3, flat(20), flags=(0,))
    d.announce(2)
    d.stream(3, flat(20), flags=())
    second = d.stream(30, flat(20), flags=(0,))
    d.idle(80)
    words = by_accept(d.model.finish())
    arrival = second + m.FLAG_ARRIVAL
    # the first switch waits for its prefetch and is dropped by the second flag
    assert d.status(arrival - 1) & PEND_SWITCH
    assert all(d.epoch(c) == 0 for c in range(announce, arrival + 1))
    assert d.burst_status(arrival) >> m.BURST_STATUS_PREFETCH & 0x3F == 1
    assert d.burst_status(arrival + 1) >> m.BURST_STATUS_PREFETCH & 0x3F == 2
    served = arrival + m.PREFETCH_LAT
    assert d.epoch(served) == 0 and d.epoch(served + 1) == 1
    assert d.burst_status(served + 1) & 0x3F == 2
    assert all("profile" in words[c].causes for c in range(flag, second))


def test_flag_during_a_drain_is_late_and_served_after_the_copy():
    d = started()
    d.announce(0)
    d.idle(m.BURST_LEAD)
    d.stream(2, flat(20), flags=())
    commit = d.write(d.now + 2, m.ADDR_CTRL, ENABLE | COMMIT)
    d.stream(6, flat(20), flags=())
    flag = d.stream(60, flat(20), flags=(0,))
    d.idle(80)
    serve = commit.complete_cycle + 1
    arrival = flag + m.FLAG_ARRIVAL
    assert serve < arrival <= serve + m.D_DRAIN + 1
    copy = serve + m.D_DRAIN + 1
    assert d.irq(arrival + 1) & LATE
    assert d.status(copy + 1) & PEND_SWITCH and not d.status(copy + 2) & PEND_SWITCH
    assert d.status(copy) & BUSY and not d.status(copy + 1) & BUSY
    assert d.epoch(copy + 1) == 1 and d.epoch(copy + 2) == 2
    assert d.status(copy + 2) & BUSY


def test_flag_cancels_an_l_change_before_its_swap():
    d = started()
    start = d.announce(0)
    d.write(d.now + 2, m.ADDR_L_NEXT, 2)
    d.until(start + m.BURST_LEAD - m.L_CHANGE_WRITES // 2 - 3)
    change = d.write(d.now + 2, m.ADDR_CTRL, ENABLE | L_CHANGE)
    d.until(start + m.BURST_LEAD)
    flag = d.stream(10, flat(20), flags=(0,))
    d.idle(160)
    serve = change.complete_cycle + 1
    arrival = flag + m.FLAG_ARRIVAL
    assert serve < arrival < serve + m.L_CHANGE_WRITES
    assert not d.irq(arrival) & CANCELLED and d.irq(arrival + 1) & CANCELLED
    assert d.epoch(arrival + 1) == 1
    # the prefetch bank's L, never the cancelled change's
    assert all(d.at(m.ADDR_ACTIVE_INFO, c) >> m.INFO_L & 7 == m.L_MAX
               for c in range(serve, arrival + 120))
    assert not d.irq(arrival + 120) & 1 << m.IRQ_L_CHANGE_DONE


def test_flag_cancels_pending_commit_and_l_change():
    d = started()
    d.announce(0)
    d.idle(m.BURST_LEAD)
    d.stream(2, flat(20), flags=())
    commit = d.write(d.now + 2, m.ADDR_CTRL, ENABLE | COMMIT)
    d.write(d.now + 5, m.ADDR_CTRL, ENABLE | COMMIT | L_CHANGE)
    d.stream(8, flat(20), flags=())
    flag = d.stream(50, flat(20), flags=(0,))
    d.idle(80)
    copy = commit.complete_cycle + 1 + m.D_DRAIN + 1
    pending = 1 << m.STATUS_PEND_COMMIT | 1 << m.STATUS_PEND_L_CHANGE
    # the switch is served in copy + 1, where both still read pending
    assert d.status(copy + 1) & pending == pending
    assert not d.status(copy + 2) & pending
    assert not d.irq(copy + 1) & CANCELLED and d.irq(copy + 2) & CANCELLED
    assert d.epoch(copy + 2) == 2 and d.epoch(copy + 60) == 2
    assert flag + m.FLAG_ARRIVAL < copy


def test_flag_discards_host_staging():
    d = started()
    d.announce(0)
    d.idle(m.BURST_LEAD - 10)
    d.write(d.now + 2, m.ADDR_SHADOW_TABLE, table_data((50, -50)))
    d.idle(10)
    flag = d.stream(6, flat(20), flags=(0,))
    d.idle(60)
    arrival = flag + m.FLAG_ARRIVAL
    staging = 1 << m.STATUS_STAGING
    lost = 1 << m.STATUS_STAGING_LOST
    assert d.status(arrival) & staging and not d.status(arrival) & lost
    assert d.status(arrival + 1) & lost and not d.status(arrival + 1) & staging
    assert d.irq(arrival + 1) & 1 << m.IRQ_STAGING_LOST


def test_save_and_reload_across_bursts():
    d = started(BURST_ON | SAVE_ON)
    d.write(d.now + 2, m.ADDR_PROFILE_CMD, 1)
    d.announce(1)
    d.idle(m.BURST_LEAD)
    first = d.stream(20, flat(20), flags=(0,))
    d.idle(30)

    # a committed table in burst A sets ACQUIRED, so the save marks A valid
    d.write(d.now + 2, m.ADDR_SHADOW_TABLE, table_data((100, -100)))
    commit = d.write(d.now + 5, m.ADDR_CTRL, ENABLE | COMMIT)
    d.idle(50)
    d.announce(2)
    d.idle(m.BURST_LEAD)
    second = d.stream(4, flat(20), flags=(0,))
    switch = second + m.FLAG_ARRIVAL
    d.announce(1)
    d.stream(16, flat(20), flags=())
    d.idle(m.BURST_LEAD + 10)
    third = d.stream(20, flat(20), flags=(0,))
    table = d.read(d.now + 2, m.ADDR_ACTIVE_TABLE)
    d.idle(80)
    words = by_accept(d.model.finish())

    assert commit.complete_cycle < switch - 60
    assert d.status(switch) & ACQUIRED and not d.status(switch + 1) & ACQUIRED
    last = switch + m.SAVE_LAT
    assert d.at(m.ADDR_PROFILE_INFO, last + 1) & 1 == 0
    assert d.at(m.ADDR_PROFILE_INFO, last + 2) == profile_info(1, 0, m.L_MAX, m.RESET_MEAN, m.RESET_DEV)

    # the next prefetch waits for the save to free the RAM port
    done = 1 << m.BURST_STATUS_PREFETCH_DONE
    assert not d.burst_status(last + m.PREFETCH_LAT) & done
    assert d.burst_status(last + 1 + m.PREFETCH_LAT) & done

    # burst A again: its own table, ACQUIRED from the saved valid bit
    arrival = third + m.FLAG_ARRIVAL
    assert d.status(arrival + 1) & ACQUIRED
    assert table.read_data == table_read((100, -100))
    assert "acquire" not in words[third].causes and "profile" not in words[third].causes
    assert not words[third].squelch
    assert words[first].epoch == 1 and words[second].epoch == 3 and words[third].epoch == 4


def test_switch_spacing_with_queued_announcements_and_save():
    spacing = m.BURST_SPACING
    d = started(BURST_ON | SAVE_ON)
    d.announce(1)
    d.idle(m.BURST_LEAD)
    d.stream(4, flat(20), flags=(0,))
    d.announce(2)
    d.stream(spacing - 4, flat(20), flags=())
    d.announce(3)
    d.stream(spacing, flat(20), flags=(0,))
    third = d.stream(spacing, flat(20), flags=(0,))
    d.idle(60)
    late = [c for c in range(len(d.trace[m.ADDR_IRQ_STATUS])) if d.irq(c) & LATE]
    assert not late
    assert d.epoch(third + m.FLAG_ARRIVAL + 1) == 3
    assert d.burst_status(third + m.FLAG_ARRIVAL + 1) & 0x3F == 3


@FULL
def test_switch_one_cycle_short_of_spacing_is_late():
    d = started(BURST_ON | SAVE_ON)
    d.announce(1)
    d.idle(m.BURST_LEAD)
    d.stream(4, flat(20), flags=(0,))
    d.announce(2)
    d.stream(m.BURST_SPACING - 4, flat(20), flags=())
    second = d.stream(m.BURST_SPACING - 1, flat(20), flags=(0,))
    d.announce(3)
    third = d.stream(m.BURST_SPACING - 1, flat(20), flags=(0,))
    d.idle(60)
    # burst 1 was invalid and never acquired, so its save still holds the port
    assert not d.irq(second + m.FLAG_ARRIVAL + 1) & LATE
    assert d.irq(third + m.FLAG_ARRIVAL) == 0
    assert d.irq(third + m.FLAG_ARRIVAL + 1) & LATE


def test_host_shadow_write_in_the_switch_cycle_is_overwritten():
    d = started()
    d.announce(2)
    d.idle(m.BURST_LEAD)
    flag = d.now
    write = d.write(flag + m.FLAG_ARRIVAL, m.ADDR_SHADOW_TABLE + 8, table_data((77, -77)))
    d.stream(6, flat(20), flags=(0,))
    d.idle(m.COMMIT_BOUND + 4)
    shadow = d.read(d.now + 2, m.ADDR_SHADOW_TABLE + 8)
    d.idle(6)
    arrival = flag + m.FLAG_ARRIVAL
    assert write.complete_cycle == arrival and not write.error
    assert d.epoch(arrival + 1) == 1
    staging = 1 << m.STATUS_STAGING | 1 << m.STATUS_STAGING_LOST
    assert not any(d.status(c) & staging for c in range(arrival, d.now))
    assert shadow.read_data == table_read(m.reset_table()[2])


def test_announcements_and_flags_are_ignored_with_burst_mode_off():
    d = started(burst_ctrl=0)
    d.announce(2)
    d.idle(4)
    d.write(d.now + 2, m.ADDR_BURST_CTRL, BURST_ON | 16 << m.BURST_CTRL_LEVEL_WORDS)
    d.idle(m.BURST_LEAD)
    flag = d.stream(6, flat(20), flags=(0,))
    d.idle(50)
    assert not d.burst_status(flag) & 1 << m.BURST_STATUS_ANNOUNCED
    assert d.irq(flag + m.FLAG_ARRIVAL + 1) & LATE
    assert all(d.epoch(c) == 0 for c in range(flag, d.now))


def test_reset_in_mid_burst_clears_tags_and_profiles():
    d = started(BURST_ON | SAVE_ON)
    d.announce(2)
    d.idle(m.BURST_LEAD)
    d.stream(6, flat(20), flags=(0,))
    d.write(d.now + 2, m.ADDR_PROFILE_CMD, command(2, m.PROFILE_OP_SET, m.MODE_NRZ, 2))
    d.idle(m.COMMIT_BOUND + 10)
    assert d.model.profiles[2].memory == 2 and d.burst_status(d.now - 1) & 0x7F
    d.tick(rst_n=0)
    d.tick()
    d.idle(2)
    assert d.burst_status(d.now - 1) == 0
    assert d.model.profiles[2].memory == m.L_MAX and not d.model.profiles[2].valid
    assert d.at(m.ADDR_PROFILE_INFO, d.now - 1) == profile_info(0, 0, m.L_MAX, 0, m.RESET_DEV)
    assert d.model.prefetch is None and d.model.switch_pending is None


# =============================================================================
# Host profile operations
# =============================================================================


def command(profile, operation=0, mode=m.MODE_NRZ, memory=m.L_MAX):
    return (profile | memory << m.PROFILE_CMD_L | mode << m.PROFILE_CMD_MODE
            | operation << m.PROFILE_CMD_OP)


def test_profile_set_timing_info_and_refusals():
    d = started()
    pam4 = min(2, m.PAM4_L_MAX)
    set_op = d.write(d.now + 2, m.ADDR_PROFILE_CMD, command(2, m.PROFILE_OP_SET, m.MODE_PAM4, pam4))
    d.idle(4)
    bad_pair = d.write(d.now + 2, m.ADDR_PROFILE_CMD, command(2, m.PROFILE_OP_SET, m.MODE_PAM4, 3))
    d.idle(10)
    h = set_op.complete_cycle + 1
    assert not set_op.error and bad_pair.error
    assert d.status(h) & PEND_PROFILE and d.status(h + 1) & PEND_PROFILE
    assert not d.status(h + 2) & PEND_PROFILE
    assert d.status(h + 1) & BUSY and not d.status(h + 2) & BUSY
    assert not d.irq(h + 1) & 1 << m.IRQ_PROFILE_DONE and d.irq(h + 2) & 1 << m.IRQ_PROFILE_DONE
    mean, dev = m.reset_reference(m.MODE_PAM4, pam4)
    assert d.at(m.ADDR_PROFILE_INFO, h + 2) == profile_info(0, 0, m.L_MAX, 0, m.RESET_DEV)
    assert d.at(m.ADDR_PROFILE_INFO, h + 3) == profile_info(0, 1, pam4, mean, dev)


def test_profile_command_refused_while_pending():
    d = started()
    first = d.write(d.now + 2, m.ADDR_PROFILE_CMD, command(1, m.PROFILE_OP_SAVE))
    second = d.write(d.now + 5, m.ADDR_PROFILE_CMD, command(1, m.PROFILE_OP_SET))
    select = d.write(d.now + 8, m.ADDR_PROFILE_CMD, command(3))
    back = d.read(d.now + 11, m.ADDR_PROFILE_CMD)
    d.idle(50)
    assert not first.error and second.error and not select.error
    assert back.read_data == command(3)


def test_profile_save_then_load_and_commit():
    d = started()
    d.write(d.now + 2, m.ADDR_PROFILE_LEVEL, 0x1FB | 80 << 16)
    d.write(d.now + 5, m.ADDR_SHADOW_TABLE + 4, table_data((30, -40)))
    save = d.write(d.now + 8, m.ADDR_PROFILE_CMD, command(1, m.PROFILE_OP_SAVE))
    d.idle(40)
    # the host write moved the shadow; restore it through a commit and an
    # unrelated shadow entry, then load profile 1 back
    d.write(d.now + 2, m.ADDR_CTRL, ENABLE | COMMIT)
    d.idle(50)
    load = d.write(d.now + 2, m.ADDR_PROFILE_CMD, command(1, m.PROFILE_OP_LOAD))
    d.idle(80)
    commit = d.write(d.now + 2, m.ADDR_CTRL, ENABLE | COMMIT)
    table = d.read(d.now + 5, m.ADDR_ACTIVE_TABLE + 4)
    d.idle(50)

    h = save.complete_cycle + 1
    assert d.status(h + m.PROFILE_SAVE_LAST) & BUSY and not d.status(h + m.PROFILE_SAVE_LAST + 1) & BUSY
    assert d.irq(h + m.PROFILE_SAVE_LAST + 1) & 1 << m.IRQ_PROFILE_DONE
    assert d.at(m.ADDR_PROFILE_INFO, h + m.PROFILE_SAVE_LAST + 2) == profile_info(1, 0, m.L_MAX, -5, 80)

    h = load.complete_cycle + 1
    last = h + m.PROFILE_LOAD_LAST
    staging = 1 << m.STATUS_STAGING
    assert d.status(last) & BUSY and not d.status(last + 1) & BUSY
    assert not d.status(last) & staging and d.status(last + 1) & staging
    assert d.burst_status(last + 1) & 0x7F == 0
    s = commit.complete_cycle + 1
    assert d.burst_status(s + 1) & 0x7F == 1 | 1 << m.BURST_STATUS_ACTIVE_HELD
    assert d.status(s + 1) & ACQUIRED
    assert table.read_data == table_read((30, -40))
    assert (d.model.banks[d.model.active].mean, d.model.banks[d.model.active].dev) == (-5, 80)


def test_profile_save_takes_the_level_of_its_serve_cycle():
    d = started()
    d.write(d.now + 2, m.ADDR_PROFILE_LEVEL, 0x1FB | 80 << 16)
    w = d.now + 5
    save = d.write(w, m.ADDR_PROFILE_CMD, command(1, m.PROFILE_OP_SAVE))
    h = w + 1
    later = d.write(h + 1, m.ADDR_PROFILE_LEVEL, 7 | 90 << 16)
    d.idle(m.PROFILE_SAVE_LAST + 10)
    assert save.complete_cycle + 1 == h and later.complete_cycle == h + 1
    assert d.at(m.ADDR_PROFILE_INFO, h + m.PROFILE_SAVE_LAST + 2) == profile_info(1, 0, m.L_MAX, -5, 80)
    assert d.model.fields["level_mean"] == 7


def test_profile_select_only_sets_its_fields():
    # OP = 0 takes PROFILE, L and MODE whatever the pair, and requests nothing
    d = started()
    select = d.write(d.now + 2, m.ADDR_PROFILE_CMD, command(2, 0, 3, 7))
    back = d.read(d.now + 5, m.ADDR_PROFILE_CMD)
    d.idle(10)
    w = select.complete_cycle
    assert not select.error and back.read_data == command(2, 0, 3, 7)
    assert not any(d.status(c) & (PEND_PROFILE | BUSY) for c in range(w, d.now))
    assert not d.irq(d.now - 1) & 1 << m.IRQ_PROFILE_DONE
    assert d.at(m.ADDR_PROFILE_INFO, w + 2) == profile_info(0, 0, m.L_MAX, 0, m.RESET_DEV)


@pytest.mark.parametrize("operation, start", [
    # a SET uses no RAM row, a SAVE holds h + 1 to h + 32 and a LOAD h + 1 to
    # h + 63
    (m.PROFILE_OP_SET, 1), (m.PROFILE_OP_SAVE, m.PROFILE_ROWS + 1),
    (m.PROFILE_OP_LOAD, 2 * m.PROFILE_ROWS)])
def test_ram_port_hold_of_a_host_operation(operation, start):
    d = started()
    request = d.write(d.now + 2, m.ADDR_PROFILE_CMD, command(2, operation))
    h = d.now + 3
    d.announce(1, h - 1)
    d.idle(2 * m.PROFILE_ROWS + m.PREFETCH_LAT + 10)
    assert request.complete_cycle + 1 == h and d.status(h + 1) & BUSY
    held = 1 << m.BURST_STATUS_PREFETCH_HELD
    done = 1 << m.BURST_STATUS_PREFETCH_DONE
    # the announcement arrives in h + 1 and shows from h + 2
    assert h - 1 + m.ANNOUNCE_DELAY == h + 1
    assert not d.burst_status(h + 1) & held and d.burst_status(h + 2) & held
    complete = h + start + m.PREFETCH_LAT
    assert not d.burst_status(complete - 1) & done and d.burst_status(complete) & done


def test_profile_save_refused_while_staging_lost():
    d = started()
    d.write(d.now + 2, m.ADDR_SHADOW_TABLE, table_data((1, 1)))
    d.write(d.now + 5, m.ADDR_CTRL, ENABLE | L_CHANGE)
    d.idle(m.L_CHANGE_BOUND + 4)
    save = d.write(d.now + 2, m.ADDR_PROFILE_CMD, command(1, m.PROFILE_OP_SAVE))
    load = d.write(d.now + 5, m.ADDR_PROFILE_CMD, command(1, m.PROFILE_OP_LOAD))
    d.idle(10)
    assert d.status(save.complete_cycle) & 1 << m.STATUS_STAGING_LOST
    assert save.error and not load.error


def test_flag_during_a_host_profile_operation_is_late():
    d = started()
    start = d.announce(2)
    d.until(start + m.BURST_LEAD - m.PROFILE_LOAD_LAST // 2)
    load = d.write(d.now + 2, m.ADDR_PROFILE_CMD, command(1, m.PROFILE_OP_LOAD))
    d.until(start + m.BURST_LEAD)
    flag = d.stream(90, flat(20), flags=(0,))
    d.idle(60)
    last = load.complete_cycle + 1 + m.PROFILE_LOAD_LAST
    arrival = flag + m.FLAG_ARRIVAL
    assert arrival < last
    assert d.irq(arrival + 1) & LATE
    assert d.status(last + 1) & PEND_SWITCH and not d.status(last + 2) & PEND_SWITCH
    assert d.epoch(last + 2) == 1
    # the switch discards the LOAD's staging
    assert d.status(last + 2) & 1 << m.STATUS_STAGING_LOST


def test_host_save_of_the_prefetch_target_restarts_its_prefetch():
    d = started()
    d.announce(1)
    d.idle(50)
    save = d.write(d.now + 2, m.ADDR_PROFILE_CMD, command(1, m.PROFILE_OP_SAVE))
    d.idle(40 + m.PREFETCH_LAT)
    last = save.complete_cycle + 1 + m.PROFILE_SAVE_LAST
    done = 1 << m.BURST_STATUS_PREFETCH_DONE
    assert d.burst_status(last) & done and not d.burst_status(last + 1) & done
    assert not d.burst_status(last + m.PREFETCH_LAT) & done
    assert d.burst_status(last + 1 + m.PREFETCH_LAT) & done


def test_profile_operation_waits_for_a_prefetch():
    d = started()
    d.announce(1)
    request = d.write(d.now + 4, m.ADDR_PROFILE_CMD, command(2, m.PROFILE_OP_SET))
    d.idle(60)
    start = request.complete_cycle - 4 + m.ANNOUNCE_DELAY
    # the request reaches the sequencer while the prefetch runs
    assert d.status(request.complete_cycle + 1) & PEND_PROFILE
    assert not d.status(start + m.PREFETCH_LAT) & BUSY
    assert d.status(start + m.PREFETCH_LAT + 1) & BUSY


def test_profile_command_reaching_the_serve_cycle_is_refused():
    # PEND_PROFILE reads 1 while the first operation waits, so a second one
    # that would reach the sequencer in its serve cycle h is refused
    d = started()
    announce = d.announce(1)
    request = d.write(d.now + 4, m.ADDR_PROFILE_CMD, command(2, m.PROFILE_OP_SET))
    h = announce + m.ANNOUNCE_DELAY + m.PREFETCH_LAT
    second = d.write(h - 1, m.ADDR_PROFILE_CMD, command(3, m.PROFILE_OP_SET, m.MODE_NRZ, 2))
    d.until(h + 20)
    assert not request.error and second.error
    assert d.status(h) & PEND_PROFILE and not d.status(h) & BUSY
    assert d.status(h + 1) & PEND_PROFILE and not d.status(h + 2) & (PEND_PROFILE | BUSY)
    assert not any(d.status(c) & BUSY for c in range(h + 2, d.now))
    assert d.model.profiles[3].memory == m.L_MAX


# =============================================================================
# ENABLE cleared
# =============================================================================


def test_enable_cleared_drops_the_prefetch_and_the_announcement():
    d = started()
    d.announce(1)
    d.idle(10)
    clear = d.write(d.now + 2, m.ADDR_BURST_CTRL, 16 << m.BURST_CTRL_LEVEL_WORDS)
    d.write(d.now + 5, m.ADDR_BURST_CTRL, BURST_ON | 16 << m.BURST_CTRL_LEVEL_WORDS)
    d.idle(m.BURST_LEAD)
    flag = d.stream(6, flat(20), flags=(0,))
    d.idle(60)
    w = clear.complete_cycle
    held = 1 << m.BURST_STATUS_PREFETCH_HELD | 1 << m.BURST_STATUS_ANNOUNCED
    assert d.burst_status(w + 1) & held == held
    assert not d.burst_status(w + 2) & held
    assert d.irq(flag + m.FLAG_ARRIVAL + 1) & LATE
    assert all(d.epoch(c) == 0 for c in range(w, flag + 60))


def test_enable_cleared_with_a_switch_pending():
    d = started()
    d.announce(1)
    d.idle(m.PREFETCH_LAT // 4)
    flag = d.stream(4, flat(20), flags=(0,))
    clear = d.write(d.now + 2, m.ADDR_BURST_CTRL, 16 << m.BURST_CTRL_LEVEL_WORDS)
    d.stream(50, flat(20), flags=())
    d.idle(60)
    w = clear.complete_cycle
    words = by_accept(d.model.finish())
    assert d.status(w + 1) & PEND_SWITCH and not d.status(w + 2) & PEND_SWITCH
    assert all(d.epoch(c) == 0 for c in range(flag, w + 100))
    # words accepted after the clear are not in burst mode and have no profile cause
    assert "profile" in words[flag].causes
    assert "profile" not in words[w + 1].causes and not words[w + 1].burst


@pytest.mark.parametrize("offset, lead", [(0, m.BURST_LEAD), (1, m.BURST_LEAD), (2, m.BURST_LEAD),
                                          (1, 4)])
def test_flag_arriving_after_enable_is_cleared(offset, lead):
    # the flagged word is accepted in cycle w - 2 + offset, so its flag
    # arrives in w + offset. In w + 1 it still finds the announcement and is
    # switched when the switch is ready then, and from w + 2 its burst has no
    # profile.
    d = started()
    d.announce(1)
    d.idle(lead)
    w = d.now + 6
    clear = d.write(w, m.ADDR_BURST_CTRL, 16 << m.BURST_CTRL_LEVEL_WORDS)
    first = d.stream(12, flat(20), flags=(w - 2 + offset - d.now,))
    d.idle(m.COMMIT_BOUND)
    snapshot = d.write(d.now + 2, m.ADDR_CTRL, ENABLE | SNAPSHOT)
    bursts = d.read(d.now + 5, m.ADDR_MON_BURSTS)
    late = d.read(d.now + 8, m.ADDR_MON_LATE_BURSTS)
    d.idle(60)
    words = by_accept(d.model.finish())
    assert clear.complete_cycle == w and not snapshot.error
    flag = w - 2 + offset
    arrival = flag + m.FLAG_ARRIVAL
    switched = offset < 2 and lead == m.BURST_LEAD
    assert first < flag and words[flag].burst
    assert (bursts.read_data, late.read_data) == ((1, 0) if switched else (1, 1))
    if switched:
        assert d.epoch(arrival + 1) == 1 and not d.irq(arrival + 1) & LATE
        assert "profile" not in words[flag].causes
    else:
        assert d.irq(arrival + 1) & LATE and not d.irq(arrival) & LATE
        assert all(d.epoch(c) == 0 for c in range(flag, d.now))
        assert "profile" in words[flag].causes
    if offset == 2:
        assert not any(d.status(c) & PEND_SWITCH for c in range(arrival, arrival + 20))
    if offset == 1 and not switched:
        assert d.status(arrival) & PEND_SWITCH and not d.status(arrival + 1) & PEND_SWITCH


def test_burst_flag_output_with_burst_mode_off():
    d = started(burst_ctrl=0)
    first = d.stream(8, flat(20), flags=(0, 3))
    d.idle(60)
    words = by_accept(d.model.finish())
    assert [words[first + k].burst for k in range(7)] == [1, 0, 0, 1, 0, 0, 0]
    assert all("profile" not in words[first + k].causes for k in range(7))
    assert not d.irq(first + 10) & LATE


# =============================================================================
# Level measurement and level fit
# =============================================================================


@FULL
@pytest.mark.parametrize("high, low, gain, fitted", [
    # mean 16 samples, so m = 64, and |4 s - 64| = 96 gives a = 96 and g = 1.0
    (40, -8, 256, [-128, 0, 128, 255]),
    # |4 s - 64| = 144 gives a = 144 and g = 1.5: 64 + floor((384 e + 128) / 256)
    (52, -20, 384, [-224, -32, 160, 255]),
    # |4 s - 64| = 64 gives a = 64 and g = 256 * 64 / 96 = 170.67, rounded to
    # 171: 64 + floor((171 e + 128) / 256)
    (32, 0, 171, [64 - 128, 64 - 43, 64 + 43, 64 + 128]),
])
def test_level_fit_in_traffic(high, low, gain, fitted):
    d = started(BURST_ON | LEVEL_ON, level_words=4)
    d.announce(2)
    d.idle(m.BURST_LEAD)
    flag = d.stream(60, split(high, low), flags=(0,))
    d.idle(150)
    table = [d.read(d.now + 2 + 3 * i, m.ADDR_ACTIVE_TABLE + 4 * pattern)
             for i, pattern in enumerate((0, 4, 12, 28))]
    d.idle(20)
    arrival = flag + m.FLAG_ARRIVAL
    done = flag + 4 + m.LEVEL_DELAY
    t = arrival + m.COMMIT_BOUND
    assert not d.status(done - 1) & PEND_FIT and d.status(done) & PEND_FIT
    assert d.status(t) & PEND_FIT and not d.status(t + 1) & PEND_FIT
    assert d.at(m.ADDR_BURST_FIT, t + 16) == 256
    assert d.at(m.ADDR_BURST_FIT, t + 17) == gain | 64 << 16
    assert d.epoch(t + m.FIT_SWAP) == 1 and d.epoch(t + m.FIT_SWAP + 1) == 2
    assert d.status(t + m.FIT_BOUND - 1) & BUSY and not d.status(t + m.FIT_BOUND) & BUSY
    assert d.irq(t + m.FIT_BOUND) & 1 << m.IRQ_FIT_DONE
    assert not d.irq(t + m.FIT_BOUND - 1) & 1 << m.IRQ_FIT_DONE
    # patterns 0, 4, 12 and 28 hold -192, -64, 64 and 192 in R(NRZ, 5)
    assert [transfer.read_data for transfer in table] == [table_read((v, v)) for v in fitted]
    bank = d.model.banks[d.model.active]
    assert (bank.mean, bank.profile) == (64, 2) and bank.dev == abs(4 * high - 64)


def test_level_measurement_done_before_a_late_switch_waits_for_it():
    d = started(BURST_ON | LEVEL_ON, level_words=4)
    d.announce(2)
    d.idle(1)
    flag = d.stream(60, split(40, -8), flags=(0,))
    d.idle(80)
    done = flag + 4 + m.LEVEL_DELAY
    served = flag - 1 + m.ANNOUNCE_DELAY + m.PREFETCH_LAT
    assert done < served
    assert not d.status(served - 1) & PEND_FIT and d.status(served) & PEND_FIT
    t = served + m.COMMIT_BOUND
    assert d.status(t) & PEND_FIT and not d.status(t + 1) & PEND_FIT


def test_flag_drops_a_fit_before_its_swap():
    d = started(BURST_ON | LEVEL_ON, level_words=4)
    d.announce(2)
    d.idle(m.BURST_LEAD)
    flag = d.stream(m.COMMIT_BOUND + m.FIT_SWAP // 2, split(40, -8), flags=(0,))
    second = d.stream(10, split(40, -8), flags=(0,))
    d.idle(80)
    t = flag + m.FLAG_ARRIVAL + m.COMMIT_BOUND
    arrival = second + m.FLAG_ARRIVAL
    assert t < arrival < t + m.FIT_SWAP
    # no profile on the second burst: the fit ends, the shadow is copied in
    # the next cycle, and BUSY reads 0 two cycles after the arrival
    assert d.status(arrival + 1) & BUSY and not d.status(arrival + 2) & BUSY
    assert all(d.epoch(c) == 1 for c in range(t, arrival + 60))
    assert not d.irq(arrival + 60) & 1 << m.IRQ_FIT_DONE


# =============================================================================
# Measured words and LEVEL_FAIL
# =============================================================================

LEVEL_FAIL = 1 << m.BURST_STATUS_LEVEL_FAIL
REFINED    = 1 << m.BURST_STATUS_REFINED


def level_ctrl(words=4, extra=LEVEL_ON):
    return BURST_ON | extra | words << m.BURST_CTRL_LEVEL_WORDS


def test_flagged_word_and_later_words_are_not_measured():
    d = started(BURST_ON | LEVEL_ON, level_words=4)
    d.announce(2)
    d.idle(m.BURST_LEAD)
    codes = [split(40, -8)] * 60
    codes[0] = codes[5] = flat(-60)
    flag = d.stream(60, codes, flags=(0,))
    d.idle(150)
    t = flag + m.FLAG_ARRIVAL + m.COMMIT_BOUND
    assert not d.status(flag + 4 + m.LEVEL_DELAY - 1) & PEND_FIT
    assert d.status(flag + 4 + m.LEVEL_DELAY) & PEND_FIT
    assert d.at(m.ADDR_BURST_FIT, t + 17) == 256 | 64 << 16
    assert not any(d.burst_status(c) & LEVEL_FAIL for c in range(flag, d.now))


@pytest.mark.parametrize("position, ends", [(1, True), (4, True), (5, False)])
def test_los_word_among_the_measured_words_ends_the_measurement(position, ends):
    d = started(BURST_ON | LEVEL_ON, level_words=4)
    d.announce(2)
    d.idle(m.BURST_LEAD)
    flag = d.stream(60, split(40, -8), flags=(0, 40), los=(position,))
    d.idle(80)
    second = flag + 40
    ended = flag + position
    if ends:
        assert not d.burst_status(ended + 1) & LEVEL_FAIL
        assert all(d.burst_status(c) & LEVEL_FAIL for c in range(ended + 2, second + 2))
        assert not d.burst_status(second + 2) & LEVEL_FAIL
        assert not any(d.status(c) & (PEND_FIT | BUSY) for c in range(flag + 50, second))
    else:
        assert not any(d.burst_status(c) & LEVEL_FAIL for c in range(flag, d.now))
        assert d.status(flag + 4 + m.LEVEL_DELAY) & PEND_FIT


def test_stuck_word_among_the_measured_words_ends_the_measurement():
    d = started(BURST_ON | LEVEL_ON, level_words=8)
    d.write(d.now + 2, m.ADDR_STUCK_WORDS, 2)
    d.announce(2)
    d.idle(m.BURST_LEAD)
    railed = np.zeros(m.SAMPLES, dtype=np.uint8)
    codes = [split(40, -8)] * 60
    codes[3] = codes[4] = railed
    flag = d.stream(60, codes, flags=(0,))
    d.idle(80)
    assert not d.burst_status(flag + 5) & LEVEL_FAIL and d.burst_status(flag + 6) & LEVEL_FAIL
    assert not any(d.status(c) & PEND_FIT for c in range(flag, d.now))


@pytest.mark.parametrize("offset", [0, 2])
def test_word_accepted_with_burst_mode_off_ends_the_measurement(offset):
    # offset 0 clears ENABLE in the flagged word's accept cycle: the flag
    # still acts, and its successor, accepted with burst mode off, ends the
    # measurement
    d = started(BURST_ON | LEVEL_ON, level_words=4)
    d.announce(2)
    d.idle(m.BURST_LEAD)
    flag = d.now + 4
    d.write(flag + offset, m.ADDR_BURST_CTRL, level_ctrl(extra=LEVEL_ON) & ~BURST_ON)
    d.write(flag + offset + 3, m.ADDR_BURST_CTRL, level_ctrl())
    snapshot = d.write(flag + 60, m.ADDR_CTRL, ENABLE | SNAPSHOT)
    bursts = d.read(flag + 63, m.ADDR_MON_BURSTS)
    d.stream(80, split(40, -8), flags=(4,))
    d.idle(60)
    words = by_accept(d.model.finish())
    ended = flag + offset + 1
    assert not snapshot.error and bursts.read_data == 1 and words[flag].burst
    assert not d.burst_status(ended + 1) & LEVEL_FAIL and d.burst_status(ended + 2) & LEVEL_FAIL
    assert not any(d.status(c) & PEND_FIT for c in range(flag, flag + 120))
    arrival = flag + m.FLAG_ARRIVAL
    assert d.epoch(arrival + 1) == (0 if offset == 0 else 1)
    assert bool(d.irq(arrival + 1) & LATE) == (offset == 0)


def test_next_flag_within_the_measured_words_drops_the_measurement():
    d = started(BURST_ON | LEVEL_ON, level_words=8)
    d.announce(2)
    d.idle(m.BURST_LEAD)
    d.announce(2, d.now + 2)
    flag = d.stream(80, split(40, -8), flags=(0, 5))
    d.idle(150)
    done = flag + 5 + 8 + m.LEVEL_DELAY
    assert not any(d.status(c) & PEND_FIT for c in range(flag, done))
    assert d.status(done) & PEND_FIT
    assert not any(d.burst_status(c) & LEVEL_FAIL for c in range(flag, d.now))
    assert d.status(flag + m.FLAG_ARRIVAL + m.COMMIT_BOUND) & PEND_FIT


@pytest.mark.parametrize("written, words", [(-1, 16), (0, 4)])
def test_level_words_is_read_in_the_flagged_word_accept_cycle(written, words):
    d = started(BURST_ON | LEVEL_ON, level_words=4)
    d.announce(2)
    d.idle(m.BURST_LEAD)
    flag = d.now + 4
    d.write(flag + written, m.ADDR_BURST_CTRL, level_ctrl(16))
    d.write(flag + 10, m.ADDR_BURST_CTRL, level_ctrl(64))
    d.stream(80, split(40, -8), flags=(4,))
    d.idle(40)
    done = flag + words + m.LEVEL_DELAY
    assert not d.status(done - 1) & PEND_FIT and d.status(done) & PEND_FIT


@pytest.mark.parametrize("before, written, fit", [
    (0, -1, True), (LEVEL_ON, -1, False), (0, 0, False), (LEVEL_ON, 0, True)])
def test_level_is_read_in_the_done_cycle(before, written, fit):
    d = started(BURST_ON | before, level_words=4)
    d.announce(2)
    d.idle(m.BURST_LEAD)
    flag = d.now + 4
    done = flag + 4 + m.LEVEL_DELAY
    d.write(done + written, m.ADDR_BURST_CTRL, level_ctrl(extra=LEVEL_ON ^ before))
    d.stream(80, split(40, -8), flags=(4,))
    d.idle(40)
    assert bool(d.status(done) & PEND_FIT) == fit
    assert any(d.status(c) & PEND_FIT for c in range(flag, d.now)) == fit


# =============================================================================
# Refined bit and the save it decides
# =============================================================================


def two_bursts(d, profile, other, words=200, codes=None):
    """A burst of profile, then the flag of other, both announced in time."""
    d.announce(profile)
    d.idle(m.BURST_LEAD)
    d.announce(other, d.now + 2)
    return d.stream(words, split(40, -8) if codes is None else codes, flags=(0, words - 10))


def test_burst_with_only_level_fits_is_not_saved():
    d = started(BURST_ON | LEVEL_ON | SAVE_ON, level_words=4)
    d.write(d.now + 2, m.ADDR_PROFILE_CMD, m.PROFILE_OP_SAVE << m.PROFILE_CMD_OP | 1)
    d.idle(m.PROFILE_SAVE_LAST + 10)
    flag = two_bursts(d, 1, 2)
    d.idle(80)
    second = flag + 190 + m.FLAG_ARRIVAL
    t = flag + m.FLAG_ARRIVAL + m.COMMIT_BOUND
    assert d.epoch(t + m.FIT_SWAP) == 1 and d.epoch(t + m.FIT_SWAP + 1) == 2
    assert not any(d.burst_status(c) & REFINED for c in range(flag, d.now))
    assert d.at(m.ADDR_PROFILE_INFO, second + m.SAVE_LAT + 2) == profile_info(1, 0, m.L_MAX, 0, 96)
    assert d.model.profiles[1].mean == 0
    assert np.array_equal(d.model.profiles[1].table, m.reset_table())


def test_refined_bit_set_by_a_commit_kept_by_a_fit_and_saved():
    d = started(BURST_ON | LEVEL_ON | SAVE_ON, level_words=4)
    d.announce(1)
    d.idle(m.BURST_LEAD)
    flag = d.now
    arrival = flag + m.FLAG_ARRIVAL
    commit = d.write(arrival + 5, m.ADDR_CTRL, ENABLE | COMMIT)
    d.announce(1, flag + 10)
    d.announce(2, flag + 240)
    codes = [split(40, -8)] * 20 + [split(52, -20)] * 300
    d.stream(320, codes, flags=(0, 20, 300))
    d.idle(80)
    # the commit waits for the switch's drain and swaps in its serve cycle
    served = arrival + m.COMMIT_BOUND
    assert commit.complete_cycle == arrival + 5
    assert not d.burst_status(served) & REFINED and d.burst_status(served + 1) & REFINED
    # the second flag of profile 1 is served without a swap, and its fit keeps the bit
    t = flag + 20 + m.FLAG_ARRIVAL
    t = next(c for c in range(t, t + 100) if d.status(c) & PEND_FIT and d.status(c + 1) & BUSY)
    assert d.epoch(t + m.FIT_SWAP + 1) == d.epoch(t) + 1
    assert all(d.burst_status(c) & REFINED for c in range(served + 1, flag + 302))
    # the switch to profile 2 clears the bit and saves the fitted table
    switch = flag + 300 + m.FLAG_ARRIVAL
    assert not d.burst_status(switch + 1) & REFINED
    saved = d.model.profiles[1]
    assert (saved.mean, saved.dev) == (64, 144) and saved.valid
    assert saved.table is not None and saved.table[28].tolist() == [255, 255]


def test_l_change_sets_the_refined_bit():
    d = started(BURST_ON | SAVE_ON)
    d.write(d.now + 2, m.ADDR_L_NEXT, 4)
    d.announce(1)
    d.idle(m.BURST_LEAD)
    flag = d.now
    d.write(flag + m.FLAG_ARRIVAL + 3, m.ADDR_CTRL, ENABLE | L_CHANGE)
    d.stream(200, flat(20), flags=(0,))
    d.idle(20)
    served = flag + m.FLAG_ARRIVAL + m.COMMIT_BOUND
    swap = served + m.L_CHANGE_WRITES
    assert not d.burst_status(swap) & REFINED and d.burst_status(swap + 1) & REFINED
    assert d.at(m.ADDR_ACTIVE_INFO, swap + 1) >> m.INFO_L & 7 == 4


def test_tracker_commit_sets_the_refined_bit_and_is_saved():
    d = started(BURST_ON | SAVE_ON)
    d.write(d.now + 2, m.ADDR_TRACK_CTRL, 5 | 16 << 16)
    d.write(d.now + 5, m.ADDR_PROFILE_CMD, m.PROFILE_OP_SAVE << m.PROFILE_CMD_OP | 1)
    d.write(d.now + 8, m.ADDR_CTRL, ENABLE | 1 << m.CTRL_TRACK_ENABLE)
    d.idle(m.PROFILE_SAVE_LAST + 10)
    flag = two_bursts(d, 1, 2, codes=flat(20))
    d.idle(80)
    # a tracker commit's drain may make the second switch late
    arrival = flag + 190 + m.FLAG_ARRIVAL
    swap = next(c for c in range(flag + 4, arrival) if d.epoch(c) == 2)
    switched = next(c for c in range(arrival, arrival + 60) if d.burst_status(c) & 0x3F == 2)
    assert not any(d.burst_status(c) & REFINED for c in range(flag, swap))
    assert all(d.burst_status(c) & REFINED for c in range(swap, switched))
    assert not d.burst_status(switched) & REFINED
    saved = d.model.profiles[1]
    assert saved.valid and not np.array_equal(saved.table, m.reset_table())


def test_reenable_with_no_word_between_keeps_the_burst():
    d = started()
    d.announce(1)
    d.idle(m.BURST_LEAD)
    flag = d.stream(10, flat(20), flags=(0,))
    w = d.now + 2
    d.write(w, m.ADDR_BURST_CTRL, 16 << m.BURST_CTRL_LEVEL_WORDS)
    d.write(w + 3, m.ADDR_BURST_CTRL, BURST_ON | 16 << m.BURST_CTRL_LEVEL_WORDS)
    d.idle(w + 4 - d.now)
    after = d.stream(10, flat(20), flags=())
    d.write(d.now + 2, m.ADDR_BURST_CTRL, 16 << m.BURST_CTRL_LEVEL_WORDS)
    d.write(d.now + 5, m.ADDR_BURST_CTRL, BURST_ON | 16 << m.BURST_CTRL_LEVEL_WORDS)
    later = d.stream(10, flat(20), flags=())
    d.idle(60)
    words = by_accept(d.model.finish())
    assert words[flag].epoch == 1 and "profile" not in words[flag].causes
    assert words[after].epoch == 1 and "profile" not in words[after].causes
    assert "profile" in words[later + 9].causes


# =============================================================================
# Squelch, loss of signal and stuck ADC
# =============================================================================


def test_ended_fit_writes_in_the_arrival_cycle_and_reloads_the_tracker():
    # the second flag has no profile and arrives in t + 39, the write cycle
    # of pattern 23, whose R(NRZ, 5) entry 64 is fitted to 64 + 64 = 128
    d = started(BURST_ON | LEVEL_ON, level_words=4)
    d.announce(2)
    d.idle(m.BURST_LEAD)
    flag = d.now
    t = flag + m.FLAG_ARRIVAL + m.COMMIT_BOUND
    arrival = t + 39
    first = d.read(arrival + 1, m.ADDR_SHADOW_TABLE + 4 * 23)
    second = d.read(arrival + 3, m.ADDR_SHADOW_TABLE + 4 * 23)
    d.stream(arrival - m.FLAG_ARRIVAL - flag, split(40, -8), flags=(0,))
    d.tick(1, 0, split(40, -8), burst=1)
    d.tick(1, 0, split(40, -8))
    d.until(arrival + 4)
    copy = d.model.tracker.copy.copy()
    d.idle(40)
    assert d.status(arrival + 1) & BUSY and not d.status(arrival + 2) & BUSY
    assert first.read_data == table_read((128, 128)) and second.read_data == table_read((64, 64))
    active = d.model.banks[d.model.active].entries
    assert (copy == (active.astype(np.int64) << m.TRACK_FRACTION) + m.TRACK_HALF).all()
    assert active[23].tolist() == [64, 64] and d.epoch(arrival + 4) == 1


def test_same_profile_flag_ends_a_fit_before_its_swap():
    d = started(BURST_ON | LEVEL_ON, level_words=4)
    d.announce(2)
    d.idle(m.BURST_LEAD)
    d.announce(2, d.now + 10)
    flag = d.stream(m.COMMIT_BOUND + m.FIT_SWAP // 2, split(40, -8), flags=(0,))
    second = d.stream(60, split(40, -8), flags=(0,))
    d.idle(m.FIT_BOUND + 20)
    t = flag + m.FLAG_ARRIVAL + m.COMMIT_BOUND
    arrival = second + m.FLAG_ARRIVAL
    assert d.status(t) & PEND_FIT and d.status(t + 1) & BUSY and t < arrival < t + m.FIT_SWAP
    # served in f without a swap: the fit ends, and the copy follows in f + 1
    assert d.status(arrival) & PEND_SWITCH and not d.status(arrival + 1) & PEND_SWITCH
    assert d.status(arrival + 1) & BUSY and not d.status(arrival + 2) & BUSY
    assert not d.irq(arrival + 1) & LATE
    assert all(d.epoch(c) == 1 for c in range(t, arrival + 20))
    assert not any(d.irq(c) & 1 << m.IRQ_FIT_DONE for c in range(t, arrival + 20))
    # the second burst measures again and gets its own fit
    done = second + 4 + m.LEVEL_DELAY
    assert not d.status(done - 1) & PEND_FIT and d.status(done) & PEND_FIT
    assert d.status(done + 1) & BUSY and d.epoch(done + 1 + m.FIT_SWAP) == 2


def test_level_fit_discards_host_staging():
    # the shadow write waits out the switch's drain, completes in t, and the
    # fit is then served in t + 1 with STAGING set
    d = started(BURST_ON | LEVEL_ON, level_words=4)
    d.announce(2)
    d.idle(m.BURST_LEAD)
    flag = d.now
    arrival = flag + m.FLAG_ARRIVAL
    t = arrival + m.COMMIT_BOUND
    write = d.write(t, m.ADDR_SHADOW_TABLE + 4, table_data((11, -11)))
    d.stream(60, split(40, -8), flags=(0,))
    d.idle(m.FIT_BOUND + 20)
    staging = 1 << m.STATUS_STAGING
    lost = 1 << m.STATUS_STAGING_LOST
    assert write.complete_cycle == t and not write.error
    assert d.status(t) & PEND_FIT and not d.status(t) & staging
    assert d.status(t + 1) & (PEND_FIT | staging) == PEND_FIT | staging
    assert not d.status(t + 1) & (BUSY | lost)
    assert d.status(t + 2) & (staging | lost | BUSY) == lost | BUSY
    assert not d.irq(t + 1) & 1 << m.IRQ_STAGING_LOST and d.irq(t + 2) & 1 << m.IRQ_STAGING_LOST
    # the fit writes pattern 1 from the active entry, -192 fitted at gain 1.0
    # about m = 64
    assert d.model.banks[d.model.active].entries[1].tolist() == [-128, -128]
    assert d.irq(t + 1 + m.FIT_BOUND) & 1 << m.IRQ_FIT_DONE


def test_burst_words_look_at_their_own_los_and_flag_ends_holdoff():
    d = started()
    d.announce(2)
    d.idle(m.BURST_LEAD)
    first = d.stream(16, flat(20), flags=(4,), los=(0, 1, 2, 3, 14, 15))
    d.idle(60)
    words = by_accept(d.model.finish())
    flag = first + 4
    assert "los" not in words[flag].causes and "holdoff" not in words[flag].causes
    assert "los" not in words[flag + 9].causes
    assert "los" in words[flag + 10].causes
    assert all("holdoff" not in words[c].causes for c in range(flag, flag + 10))


def test_holdoff_without_a_flag_outside_burst_mode():
    d = started(burst_ctrl=0)
    first = d.stream(8, flat(20), flags=(4,), los=(0, 1, 2, 3))
    d.idle(60)
    words = by_accept(d.model.finish())
    assert "los" in words[first + 4].causes and "holdoff" in words[first + 4].causes


def test_flag_restarts_the_stuck_detector():
    d = started()
    d.write(d.now + 2, m.ADDR_STUCK_WORDS, 2)
    d.idle(4)
    railed = np.zeros(m.SAMPLES, dtype=np.uint8)
    first = d.stream(5, railed, flags=(1,))
    d.idle(60)
    words = by_accept(d.model.finish())
    assert "stuck" not in words[first + 1].causes
    assert "stuck" in words[first + 2].causes


# =============================================================================
# Training, tracking and monitoring
# =============================================================================

RETRAIN = 1 << m.CTRL_RETRAIN


def test_trainer_pause_keeps_sums_and_lock_count():
    fields = {"check_words": 4, "err_max": 128, "min_ones": 128, "train_timeout": 10,
              "train_count": 1000}
    trainer = m.Trainer()
    trainer.restart(profile=3)
    trainer.state = m.TRAIN_ACCUMULATE
    trainer.checker.state = m.CHECK_LOCKED
    trainer.sums[5] = (40, -40)
    trainer.counts[5] = 2
    trainer.count = 2
    trainer.lock_words = 0
    trainer.word(0x1234, True, 0, (1, 1), fields, pause=True)
    assert trainer.state == m.TRAIN_LOCK and trainer.checker.state == m.CHECK_UNSEEDED
    assert trainer.sums[5].tolist() == [40, -40] and trainer.count == 2
    for _ in range(20):
        assert not trainer.word(0x1234, True, 0, (1, 1), fields, pause=True)
    assert trainer.lock_words == 0 and trainer.state == m.TRAIN_LOCK

    # an unusable word still counts and clears
    trainer.word(0x1234, False, 0, (1, 1), fields)
    assert trainer.lock_words == 1


def test_words_of_another_profile_pause_the_run():
    # the run starts while profile 3 is active and takes the last words of
    # its burst, then every later word is of profile 2 or LOS-flagged
    d = started()
    d.write(d.now + 2, m.ADDR_TRAIN_TIMEOUT, 60)
    d.announce(3)
    d.idle(m.BURST_LEAD)
    d.stream(m.LATENCY, flat(20), flags=(0,))
    d.announce(2)
    d.stream(m.BURST_LEAD - 3, flat(20), flags=())
    retrain = d.write(d.now + 2, m.ADDR_CTRL, ENABLE | RETRAIN)
    d.stream(3, flat(20), flags=())
    second = d.stream(100, flat(20), flags=(0,), los=tuple(range(60, 100)))
    d.idle(80)
    q = retrain.complete_cycle + 1
    assert d.burst_status(q) & 0x3F == 3 and q == second
    assert d.model.trainer.profile == 3
    used = [c for c in d.accepts if c < second and c + m.LATENCY > q]
    assert len(used) == m.LATENCY - 1
    assert not any(d.irq(c) & 1 << m.IRQ_TRAIN_FAIL for c in range(q, d.now))
    assert d.model.trainer.state == m.TRAIN_LOCK
    # the word before the second flag is its burst's last word and pauses,
    # and the last word of all leaves at the hold limit, so it is absent
    # as well, and it still pauses the run
    assert d.model.trainer.lock_words == len(used) - 1


def test_words_of_another_profile_in_another_mode_pause_the_run():
    # profile 2 is set to PAM4, so the words of its burst differ from the
    # NRZ run in mode as well as in profile
    d = started()
    d.write(d.now + 2, m.ADDR_TRAIN_TIMEOUT, 60)
    d.write(d.now + 5, m.ADDR_PROFILE_CMD, command(2, m.PROFILE_OP_SET, m.MODE_PAM4, 1))
    d.idle(8)
    d.announce(3)
    d.idle(m.BURST_LEAD)
    d.stream(m.LATENCY, flat(20), flags=(0,))
    d.announce(2)
    d.stream(m.BURST_LEAD - 3, flat(20), flags=())
    retrain = d.write(d.now + 2, m.ADDR_CTRL, ENABLE | RETRAIN)
    d.stream(3, flat(20), flags=())
    second = d.stream(100, flat(20), flags=(0,))
    d.idle(80)
    q = retrain.complete_cycle + 1
    assert q == second and d.model.trainer.mode == m.MODE_NRZ
    assert d.at(m.ADDR_ACTIVE_INFO, second + 10) >> m.INFO_MODE & 1 == m.MODE_PAM4
    used = [c for c in d.accepts if c < second and c + m.LATENCY > q]
    assert not any(d.irq(c) & 1 << m.IRQ_TRAIN_FAIL for c in range(q, d.now))
    assert d.model.trainer.state == m.TRAIN_LOCK
    # the word before the second flag is its burst's last word
    assert d.model.trainer.lock_words == len(used) - 1


def test_words_of_the_run_profile_count_towards_the_timeout():
    d = started()
    d.write(d.now + 2, m.ADDR_TRAIN_TIMEOUT, 10)
    d.announce(3)
    d.idle(m.BURST_LEAD)
    d.stream(10, flat(20), flags=(0,))
    retrain = d.write(d.now + 2, m.ADDR_CTRL, ENABLE | RETRAIN)
    d.stream(40, flat(20), flags=())
    d.idle(80)
    q = retrain.complete_cycle + 1
    assert any(d.irq(c) & 1 << m.IRQ_TRAIN_FAIL for c in range(q, d.now))


def complete_buffer(model, profile, complete):
    """The trainer in its load state for the given run profile, with one
    tap in pattern 0 and a buffer complete from the given cycle."""
    trainer = model.trainer
    trainer.state = m.TRAIN_LOAD
    trainer.profile = profile
    trainer.sums[0] = (64, 64)
    trainer.counts[0] = 1
    trainer.count = 1
    trainer.level_sums = [5, 90]
    active = model.banks[model.active]
    trainer.divide(active.memory, active.mode, complete - m.DIVIDE_CYCLES)


def test_load_request_presented_only_while_the_run_profile_is_active():
    d = started()
    d.idle(2)
    complete_buffer(d.model, 2, d.now)
    d.idle(4)
    clear = d.write(d.now + 2, m.ADDR_BURST_CTRL, 16 << m.BURST_CTRL_LEVEL_WORDS)
    d.idle(6)
    w = clear.complete_cycle
    pend_load = 1 << m.STATUS_PEND_LOAD
    assert not any(d.status(c) & pend_load for c in range(w - 4, w + 1))
    assert not any(d.status(c) & BUSY for c in range(w - 4, w + 1))
    # with burst mode off the request is presented and served at once
    assert d.status(w + 1) & pend_load and d.status(w + 2) & BUSY


def test_trainer_suspends_the_tracker_only_on_its_own_profile():
    d = started()
    d.idle(2)
    d.model.trainer.state = m.TRAIN_LOCK
    d.model.trainer.profile = 2
    assert not d.model._trainer_suspends()
    d.model.trainer.profile = None
    assert d.model._trainer_suspends()
    d.model.burst_enable = 0
    d.model.trainer.profile = 2
    assert d.model._trainer_suspends()


def test_switch_outranks_an_install_request_of_its_arrival_cycle():
    d = started()
    d.announce(3)
    d.idle(m.BURST_LEAD)
    arrival = d.now + m.FLAG_ARRIVAL
    complete_buffer(d.model, None, arrival)
    flag = d.stream(10, flat(20), flags=(0,))
    d.idle(60)
    pend_load = 1 << m.STATUS_PEND_LOAD
    assert not d.status(arrival - 1) & pend_load and d.status(arrival) & pend_load
    assert flag + m.FLAG_ARRIVAL == arrival and not d.irq(arrival + 1) & LATE
    assert d.epoch(arrival + 1) == 1 and d.burst_status(arrival + 1) & 0x3F == 3
    # the buffer waits for its run profile, which is not active
    assert not any(d.status(c) & pend_load for c in range(arrival + 1, d.now))
    assert d.model.trainer.state == m.TRAIN_LOAD and d.model.trainer.result is not None

    # with burst mode off the request is presented, and the install keeps
    # the active bank's profile tag and takes the buffer's references
    clear = d.write(d.now + 2, m.ADDR_BURST_CTRL, 16 << m.BURST_CTRL_LEVEL_WORDS)
    d.idle(m.INSTALL_BOUND + 4)
    w = clear.complete_cycle
    assert not d.status(w) & pend_load and d.status(w + 1) & pend_load
    assert d.status(w + 2) & BUSY and d.epoch(w + 2) == 2
    bank = d.model.banks[d.model.active]
    assert bank.profile == 3 and (bank.mean, bank.dev) == (5, 90) and bank.refined
    assert bank.entries[0].tolist() == [255, 255]
    assert d.irq(w + 1 + m.INSTALL_BOUND) & 1 << m.IRQ_TRAIN_DONE
    assert not d.irq(w + m.INSTALL_BOUND) & 1 << m.IRQ_TRAIN_DONE


def test_switch_copy_reloads_the_tracker():
    d = started()
    d.announce(3)
    d.idle(m.BURST_LEAD)
    d.model.tracker.copy += 37
    flag = d.stream(4, flat(20), flags=(0,))
    arrival = flag + m.FLAG_ARRIVAL
    d.until(arrival + m.D_DRAIN + 2)
    active = d.model.banks[d.model.active].entries
    assert (d.model.tracker.copy == (active.astype(np.int64) << m.TRACK_FRACTION) + m.TRACK_HALF).all()


def test_burst_mode_sets_estimates_to_the_middle_of_the_step():
    # a host shadow write sets its pattern's estimates to 256 v + 128 in
    # burst mode and to 256 v with burst mode off
    for ctrl, fraction in ((BURST_ON, m.TRACK_HALF), (0, 0)):
        d = started(ctrl)
        d.write(d.now + 2, m.ADDR_SHADOW_TABLE + 4 * 5, m.table_write_data((40, -24)))
        d.idle(4)
        assert d.model.tracker.copy[5].tolist() == [40 * 256 + fraction, -24 * 256 + fraction]


def test_monitor_reseeds_at_a_flag_without_a_lock_loss():
    d = started()
    load = d.write(d.now + 2, m.ADDR_PROFILE_CMD, command(3, m.PROFILE_OP_LOAD))
    d.idle(m.PROFILE_LOAD_LAST + 4)
    d.write(d.now + 2, m.ADDR_CTRL, ENABLE | COMMIT)
    d.idle(50)
    assert load.complete_cycle and d.status(d.now - 1) & ACQUIRED
    d.announce(3)
    d.idle(m.BURST_LEAD)
    codes = [np.where(np.arange(m.SAMPLES) % 6 < 3, 84, 44).astype(np.uint8)] * 12
    flag = d.stream(12, codes, flags=(4,)) + 4
    output = flag + m.LATENCY
    d.until(output + m.APPLY_DELAY)
    d.model.monitor.checker.state = m.CHECK_LOCKED
    d.tick()
    assert d.model.monitor.checker.state == m.CHECK_SEEDED
    assert d.model.monitor.counters["losses"] == 0
    d.idle(60)
    words = by_accept(d.model.finish())
    assert not words[flag].squelch and words[flag].burst


def test_lead_covers_a_host_load_just_before_the_announcement():
    # the LOAD is served the cycle before the announcement arrives and holds
    # the RAM port through its last row read, so the prefetch completes in
    # time for a flag accepted BURST_LEAD cycles after the announcement
    d = started()
    announce = d.now + 3
    load = d.write(announce, m.ADDR_PROFILE_CMD, command(1, m.PROFILE_OP_LOAD))
    d.announce(2, announce)
    d.until(announce + m.BURST_LEAD)
    flag = d.stream(10, flat(20), flags=(0,))
    d.idle(80)
    h = load.complete_cycle + 1
    arrival = flag + m.FLAG_ARRIVAL
    assert h == announce + m.ANNOUNCE_DELAY - 1
    assert d.burst_status(h + 2 * m.PROFILE_ROWS) & 1 << m.BURST_STATUS_PREFETCH_HELD
    # one cycle to spare: p = h + 2 PROFILE_ROWS, complete PREFETCH_LAT later
    complete = h + 2 * m.PROFILE_ROWS + m.PREFETCH_LAT
    assert complete == arrival - 1
    assert d.burst_status(complete) & 1 << m.BURST_STATUS_PREFETCH_DONE
    assert not d.burst_status(complete - 1) & 1 << m.BURST_STATUS_PREFETCH_DONE
    assert not d.irq(arrival + 1) & LATE and d.epoch(arrival + 1) == 1


def test_switch_abandons_a_level_fit_before_its_swap():
    d = started(BURST_ON | LEVEL_ON, level_words=4)
    d.announce(2)
    d.idle(m.BURST_LEAD)
    flag = d.stream(m.COMMIT_BOUND, split(40, -8), flags=(0,))
    d.announce(1)
    d.stream(m.FIT_SWAP // 2, split(40, -8), flags=())
    second = d.stream(10, split(40, -8), flags=(0,))
    d.idle(m.FIT_BOUND + 40)
    t = flag + m.FLAG_ARRIVAL + m.COMMIT_BOUND
    arrival = second + m.FLAG_ARRIVAL
    assert d.status(t + 1) & BUSY and t < arrival < t + m.FIT_SWAP
    assert d.epoch(arrival) == 1 and d.epoch(arrival + 1) == 2
    assert d.burst_status(arrival + 1) & 0x3F == 1
    assert not d.irq(arrival + 1) & LATE
    assert not any(d.irq(c) & 1 << m.IRQ_FIT_DONE for c in range(t, arrival + m.COMMIT_BOUND))
    # the second burst's own fit follows its switch
    assert d.status(arrival + m.COMMIT_BOUND) & PEND_FIT


def test_level_off_gives_no_fit():
    d = started(BURST_ON, level_words=4)
    d.announce(2)
    d.idle(m.BURST_LEAD)
    flag = d.stream(60, split(40, -8), flags=(0,))
    d.idle(40)
    assert not any(d.status(c) & PEND_FIT for c in range(flag, d.now))
    assert d.epoch(d.now - 1) == 1


def test_announcement_while_a_switch_is_pending_is_queued():
    d = started()
    announce = d.announce(1)
    d.idle(1)
    flag = d.stream(4, flat(20), flags=(0,))
    second = d.announce(3)
    d.stream(40, flat(20), flags=())
    d.idle(60)
    arrival = flag + m.FLAG_ARRIVAL
    served = announce + m.ANNOUNCE_DELAY + m.PREFETCH_LAT
    queued = 1 << m.BURST_STATUS_QUEUED
    assert arrival < second + m.ANNOUNCE_DELAY < served
    # QUEUED shows an arrival and a release from the next cycle
    taken = second + m.ANNOUNCE_DELAY
    assert not d.burst_status(taken) & queued and d.burst_status(taken + 1) & queued
    assert d.burst_status(served + 1) & queued and not d.burst_status(served + 2) & queued
    assert d.burst_status(served + 1) >> m.BURST_STATUS_PREFETCH & 0x3F == 1
    assert d.burst_status(served + 2) >> m.BURST_STATUS_PREFETCH & 0x3F == 3
    assert d.burst_status(served + 1) & 0x3F == 1


def test_save_off_leaves_the_profile_alone():
    d = started(BURST_ON)
    d.write(d.now + 2, m.ADDR_PROFILE_CMD, 1)
    d.announce(1)
    d.idle(m.BURST_LEAD)
    d.stream(20, flat(20), flags=(0,))
    d.idle(30)
    d.write(d.now + 2, m.ADDR_SHADOW_TABLE, table_data((100, -100)))
    d.write(d.now + 5, m.ADDR_CTRL, ENABLE | COMMIT)
    d.idle(50)
    d.announce(2)
    d.idle(m.BURST_LEAD)
    second = d.stream(4, flat(20), flags=(0,))
    d.idle(m.SAVE_LAT + 10)
    switch = second + m.FLAG_ARRIVAL
    assert d.status(switch) & ACQUIRED
    assert d.at(m.ADDR_PROFILE_INFO, d.now - 1) == profile_info(0, 0, m.L_MAX, m.RESET_MEAN, m.RESET_DEV)
    assert d.model.profiles[1].table is None


# =============================================================================
# Training a new transmitter over interleaved bursts
# =============================================================================


@FULL
def test_training_a_new_transmitter_over_interleaved_bursts():
    sources = [channel.Transmitter(length_km=12.0), channel.Transmitter(length_km=15.0, gain_db=-2.0)]
    # A (its divide meets the next flag), B, A, B, A (long enough to be
    # installed in), B, A
    schedule = [(0, 100), (1, 70), (0, 100), (1, 70), (0, 1000), (1, 70), (0, 40)]
    stream = channel.burst_stream(sources, schedule, guard_words=4, seed=21,
                                  word_symbols=m.SYMBOLS)
    profiles = {0: 1, 1: 2}
    probes = PROBES + (m.ADDR_TRAIN_STATUS,)
    d = BurstDriver(probes)
    d.reset()
    d.write(d.now + 2, m.ADDR_CTRL, ENABLE)
    d.write(d.now + 5, m.ADDR_BURST_CTRL, BURST_ON | SAVE_ON | 16 << m.BURST_CTRL_LEVEL_WORDS)
    d.write(d.now + 8, m.ADDR_TRAIN_COUNT, 60)
    d.write(d.now + 11, m.ADDR_PROFILE_CMD, 1)
    d.idle(14)
    first = d.now + m.BURST_LEAD
    for offset, source in stream.announcements(m.BURST_LEAD):
        d.announce(profiles[source], first + offset)
    d.until(first)
    retrain = d.write(first + stream.starts[0] + 10, m.ADDR_CTRL, ENABLE | RETRAIN)
    for index in range(len(stream.los)):
        d.tick(1, int(stream.los[index]), stream.codes[index], burst=int(stream.burst[index]))
    d.idle(80)
    words = d.model.finish()

    last = len(d.trace[m.ADDR_STATUS])
    active = [d.burst_status(c) & 0x7F for c in range(last)]
    status = [d.status(c) for c in range(last)]
    train = [d.at(m.ADDR_TRAIN_STATUS, c) for c in range(last)]
    assert d.burst_status(retrain.complete_cycle + 1) & 0x7F == 1 | 1 << m.BURST_STATUS_ACTIVE_HELD
    assert not any(d.irq(c) & LATE for c in range(last))

    # the load request is presented only while profile 1 is active
    pending = [c for c in range(last) if status[c] & 1 << m.STATUS_PEND_LOAD]
    assert pending and all(active[c] & 0x3F == 1 for c in pending)

    # the divide goes on across the flags of later bursts, and the request
    # waits for a burst of A
    flags = [first + start for start in stream.starts]
    divide = next(c for c in range(last) if train[c] & 3 == m.TRAIN_LOAD)
    assert any(divide < flag < divide + m.DIVIDE_CYCLES for flag in flags[1::2])
    serve = next(c for c in range(last) if status[c] & 1 << m.STATUS_PEND_LOAD
                 and status[c + 1] & BUSY)
    assert serve >= divide + m.DIVIDE_CYCLES
    assert not any(status[c] & 1 << m.STATUS_PEND_LOAD for c in range(divide, serve))
    assert all(status[c] & BUSY for c in range(serve + 1, serve + m.INSTALL_BOUND))

    # COUNT is kept from the divide, through the gated wait, to the install
    counts = [value >> m.TRAIN_STATUS_COUNT & 0x7FFFF for value in train]
    loading = [c for c in range(last) if train[c] & 3 == m.TRAIN_LOAD]
    assert loading and all(counts[c] == 60 for c in range(loading[0], last))
    gated = [c for c in loading if active[c] & 0x3F == 2]
    assert gated and not any(status[c] & 1 << m.STATUS_PEND_LOAD for c in gated)
    assert not any(value & 1 << m.TRAIN_STATUS_FAILED for value in train)

    # the load completes in the long A burst, and the switch to B saves it
    assert train[-1] & 3 == m.TRAIN_IDLE and train[-1] & 1 << m.TRAIN_STATUS_DONE
    save_end = first + stream.starts[5] + m.FLAG_ARRIVAL + m.SAVE_LAT
    assert d.burst_status(save_end - m.SAVE_LAT) & REFINED
    assert d.at(m.ADDR_PROFILE_INFO, save_end + 2) & 1
    stored = d.model.profiles[1].table
    assert stored is not None and not np.array_equal(stored, m.reset_table())

    # the last A burst is decoded with its trained table, acquired
    last_a = first + stream.starts[6]
    by_cycle = by_accept(words)
    assert not by_cycle[last_a + 5].squelch


# =============================================================================
# Sizes
# =============================================================================

SIZES = """
import sys
sys.path.insert(0, {model!r})
import eru_model as m
print(m.PROFILES, m.PROFILE_ROWS, m.PREFETCH_LAT, m.SAVE_LAT, m.PROFILE_LOAD_LAST + 1,
      m.PROFILE_SAVE_LAST + 1, m.PROFILE_SET_LAST + 1, m.FIT_FIRST_WRITE, m.FIT_SWAP,
      m.FIT_BOUND, m.BURST_LEAD, m.BURST_SPACING, m.CONFIG_VALUE >> m.CONFIG_PROFILES)
"""


@pytest.mark.parametrize("reduced, expected", [
    # Section 15.11 and the host operation bounds of Section 15.9
    ("0", [64, 32, 34, 32, 66, 33, 2, 16, 79, 121, 98, 67, 64]),
    # Section 13: 4 profiles of 8 rows, a LOAD of 18 cycles and a SAVE of 9
    ("1", [4, 8, 10, 8, 18, 9, 2, 16, 31, 69, 26, 38, 4]),
])
def test_burst_sizes_of_both_builds(reduced, expected):
    model = str(pathlib.Path(m.__file__).resolve().parent)
    environment = dict(os.environ, ERU_REDUCED=reduced)
    result = subprocess.run([sys.executable, "-c", SIZES.format(model=model)], capture_output=True,
                            text=True, env=environment, timeout=600)
    assert result.returncode == 0, result.stderr
    assert [int(value) for value in result.stdout.split()] == expected
