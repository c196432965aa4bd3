# =============================================================================
# test_tracker.py : tracker arithmetic, applied updates and commits
# =============================================================================

import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import line_stimulus as ls  # noqa: E402
from line_stimulus import m  # noqa: E402

SYMBOLS = 128
SHIFT = 3
PROBES = [m.ADDR_STATUS, m.ADDR_IRQ_STATUS] + [m.ADDR_SHADOW_TABLE + 4 * p for p in range(64)]

# =============================================================================
# Arithmetic
# =============================================================================


@pytest.mark.parametrize("entry, x, shift, copy, offered", [
    (-100, -64, 1, -45568, -178),   # -25600 + (-39936 >> 1)
    (0, -1, 12, -1, -1),            # -1024 >> 12 is -1, and floor(-1 / 256) is -1
    (10, 10, 12, 2561, 10),         # 7680 >> 12 is 1, below one LSB of the entry
    (0, 63, 6, 1008, 3),            # 64512 >> 6
    (5, 0, 3, 1120, 4),             # -1280 >> 3 is -160
    (-256, 63, 1, -512, -2),        # -65536 + ((64512 + 65536) >> 1)
])
def test_update_hand_values(entry, x, shift, copy, offered):
    tracker = m.Tracker(np.zeros((64, 2), dtype=np.int64))
    tracker.set_entry(9, (entry, entry))
    new = tracker.offer(9, (x, x), shift)
    assert new == [copy, copy]
    assert [value >> m.TRACK_FRACTION for value in new] == [offered, offered]


def test_fraction_builds_over_updates():
    tracker = m.Tracker(np.full((64, 2), 10))
    copy = [2560, 2560]
    for _ in range(300):
        new = tracker.offer(0, (10, -64), 12)
        tracker.copy[0] = new
        copy = [c + (1024 * x - c) // 4096 for c, x in zip(copy, (10, -64))]
    assert list(tracker.copy[0]) == copy
    assert copy[0] == 2560 + 300 and copy[0] >> 8 == 11
    assert -65536 < copy[1] < -65536 + 4096 * 17


# =============================================================================
# Tracker in the model
# =============================================================================


class Run:
    """A PRBS31 stream with the newest-bit table committed, and the rules
    of the tracker worked word by word for comparison."""

    def __init__(self, words, seed, interval=65535, timeout=4096, prbs=True):
        self.driver = ls.Driver(PROBES)
        self.driver.start(ls.newest_bit_table(),
                          writes=[(m.ADDR_TRACK_CTRL, SHIFT | interval << 16),
                                  (m.ADDR_TRAIN_TIMEOUT, timeout),
                                  (m.ADDR_IRQ_ENABLE, m.IRQ_MASK)])
        self.first_serve = self.driver.now - m.COMMIT_BOUND - 1
        self.base = self.driver.now
        if prbs:
            self.line = ls.prbs31_line(words * SYMBOLS, seed)
        else:
            self.line = np.random.default_rng(seed).integers(0, 2, size=words * SYMBOLS)
        self.samples = ls.sign_samples(self.line, seed + 1, (36, 44))
        self.codes = ls.samples_to_codes(self.samples)
        self.interval = interval

    def out(self, index):
        if index == len(self.codes) - 1:
            return self.base + index + m.LATENCY_MAX
        return self.base + index + 1 + ls.OUTPUT_DELAY

    def expected(self, enable, disable=None, busy=(), host_write=None, host_commit=None):
        """Shadow after every applied update, and the tracker commits.

        enable and disable are CTRL write cycles, busy the cycles in which
        the trainer is not idle, host_write (cycle, pattern, entry) and
        host_commit the access cycle of a commit."""
        copy = {p: [int(v) << 8 for v in entry] for p, entry in enumerate(ls.newest_bit_table())}
        shadow = {p: [v >> 8 for v in copy[p]] for p in copy}
        serves = [] if host_commit is None else [host_commit + 1]
        last_serve = self.first_serve if host_commit is None else host_commit + 1
        last_applied = None
        count = 0
        applied, offered, skipped = [], [], 0
        words = len(self.codes)

        def epoch_in(cycle):
            return 1 + sum(1 for s in serves if s < cycle)

        def locked(cycle):
            return any(s < cycle <= s + m.COMMIT_BOUND - 1 for s in serves)

        pending_write = host_write
        for index in range(words):
            output = self.out(index)
            update = output + 1
            if pending_write is not None and update > pending_write[0]:
                _, pattern, entry = pending_write
                copy[pattern] = [v << 8 for v in entry]
                shadow[pattern] = list(entry)
                pending_write = None
            if output <= enable or (disable is not None and output > disable):
                continue

            # update in o(N) + 1
            release = output - m.RELEASE_TO_OUT
            word_epoch = 1 + sum(1 for s in serves if s + 2 <= release)
            unsquelched = 0 < index < words - 1
            if unsquelched and word_epoch == epoch_in(update) and update not in busy:
                position = index % SYMBOLS
                pattern = ls.decided_pattern(self.line, index, position)
                new = [e + ((1024 * int(x) - e) >> SHIFT)
                       for e, x in zip(copy[pattern], self.samples[index, position])]
                staging = (host_write is not None and host_write[0] < update
                           and (host_commit is None or update <= host_commit + 1))
                writing = host_write is not None and update == host_write[0]
                if not (locked(update) or update in serves or staging or writing):
                    copy[pattern] = new
                    shadow[pattern] = [v >> 8 for v in new]
                    last_applied = update
                    applied.append((update, pattern, list(shadow[pattern])))
                else:
                    offered.append((update, pattern, list(shadow[pattern])))

            # word count and commit request
            count += 1
            if count == self.interval:
                count = 0
                request = output + 2
                if last_applied is not None and last_applied > last_serve:
                    assert not locked(request)
                    serves.append(request)
                    last_serve = request
                else:
                    skipped += 1
        return applied, offered, serves, skipped, shadow


def shadow_at(driver, pattern, cycle):
    word = driver.at(m.ADDR_SHADOW_TABLE + 4 * pattern, cycle)
    return [m.signed(word, 16), m.signed(word >> 16, 16)]


def check_updates(run, applied, offered, serves):
    """Shadow after every offered update, except where it reads the old
    active bank between a swap and its copy."""
    checked = 0
    for update, pattern, entry in applied + offered:
        if any(s <= update <= s + m.D_DRAIN for s in serves):
            continue
        assert shadow_at(run.driver, pattern, update + 1) == entry, (update, pattern)
        checked += 1
    return checked


def test_updates_applied_and_discarded():
    run = Run(260, 61, timeout=10, prbs=False)
    driver = run.driver
    enable = run.base + 3
    retrain = run.out(20)
    host_write = (run.out(60) + 1, 5, (-77, 33))
    host_commit = run.out(80)
    disable = run.out(200)
    driver.write(enable, m.ADDR_CTRL, ls.ENABLE | ls.TRACK_ENABLE)
    driver.write(retrain - 1, m.ADDR_CTRL, ls.ENABLE | ls.TRACK_ENABLE | ls.RETRAIN)
    driver.write(host_write[0], m.ADDR_SHADOW_TABLE + 4 * 5, ls.table_data(host_write[2]))
    driver.write(host_commit, m.ADDR_CTRL, ls.ENABLE | ls.TRACK_ENABLE | ls.COMMIT)
    driver.write(disable, m.ADDR_CTRL, ls.ENABLE)
    driver.stream(run.codes)
    words = driver.finish(until=run.out(len(run.codes) - 1) + 4)
    assert all(w.data == ls.word_int(run.line[SYMBOLS * i:SYMBOLS * (i + 1)])
               for i, w in enumerate(words[1:-1], 1))

    # the trainer restarts in q and times out on the tenth word after it
    first = next(i for i in range(300) if run.out(i) > retrain)
    busy = set(range(retrain + 1, run.out(first + 9) + 3))
    assert driver.model.read_register(m.ADDR_TRAIN_STATUS)[0] == 1 << 4
    applied, offered, serves, _, shadow = run.expected(enable, disable, busy, host_write,
                                                       host_commit)
    assert check_updates(run, applied, offered, serves) > 120
    updates = {update for update, _, _ in applied}
    # each rule discards at least one update
    assert host_write[0] in {update for update, _, _ in offered}
    assert any(host_write[0] < u <= host_commit + 1 for u, _, _ in offered)
    assert any(host_commit + 1 < u <= host_commit + m.COMMIT_BOUND for u, _, _ in offered)
    assert not updates & busy and not any(u > disable + 1 for u in updates)
    assert min(u for u in updates if u > host_commit) == host_commit + 1 + m.COMMIT_BOUND
    assert len(applied) > 100
    final = [driver.model.read_register(m.ADDR_SHADOW_TABLE + 4 * p)[0] for p in range(64)]
    assert final == [ls.table_read(shadow[p]) for p in range(64)]
    assert driver.at(m.ADDR_STATUS, host_write[0] + 1) >> 13 & 1 == 1


def test_interval_and_tracker_commits():
    run = Run(420, 63, interval=8)
    driver = run.driver
    enable = run.base + 3
    driver.write(enable, m.ADDR_CTRL, ls.ENABLE | ls.TRACK_ENABLE)
    driver.stream(run.codes)
    words = driver.finish(until=run.out(len(run.codes) - 1) + 4)
    assert all(w.data == ls.word_int(run.line[SYMBOLS * i:SYMBOLS * (i + 1)])
               for i, w in enumerate(words[1:-1], 1))
    applied, offered, serves, skipped, _ = run.expected(enable)
    assert check_updates(run, applied, offered, serves) > 50
    assert len(serves) >= 5 and skipped >= 5

    status = driver.trace[m.ADDR_STATUS]
    pending = [cycle for cycle, value in enumerate(status) if value >> 12 & 1]
    assert pending == serves
    epochs = [cycle for cycle in range(1, len(status))
              if status[cycle] & 0xF != status[cycle - 1] & 0xF]
    assert epochs[1:] == [s + 1 for s in serves]
    first = serves[0]
    assert status[first + 41] >> 8 & 1 == 1 and status[first + 42] >> 8 & 1 == 0
    irq = driver.trace[m.ADDR_IRQ_STATUS]
    assert irq[first + 41] >> 8 & 1 == 0 and irq[first + 42] >> 8 & 1 == 1
    # tracker commits leave ACQUIRED and the shadow as they were
    assert all(w.epoch == 1 + sum(1 for s in serves if s + 2 <= w.cycle - m.RELEASE_TO_OUT)
               for w in words)


def test_first_host_write_cancels_the_request():
    run = Run(120, 65, interval=8)
    driver = run.driver
    enable = run.base + 3
    _, _, serves, _, _ = run.expected(enable)
    request = serves[0]
    driver.write(enable, m.ADDR_CTRL, ls.ENABLE | ls.TRACK_ENABLE)
    driver.write(request, m.ADDR_SHADOW_TABLE + 4 * 7, ls.table_data((1, 2)))
    driver.stream(run.codes)
    driver.finish()
    status = driver.trace[m.ADDR_STATUS]
    assert status[request] >> 12 & 1 == 1 and status[request + 1] >> 12 & 1 == 0
    assert status[request + 1] >> 13 & 1 == 1 and status[request + 1] >> 8 & 1 == 0
    # staging suspends the tracker, so nothing is committed afterwards
    assert all(value & 0xF == 1 and not value >> 12 & 1 for value in status[request + 1:])
