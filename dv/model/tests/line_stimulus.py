# =============================================================================
# line_stimulus.py : PRBS31 line words and a cycle driver for model tests
# =============================================================================

import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import eru_model as m  # noqa: E402

ENABLE       = 1 << m.CTRL_ENABLE
TRACK_ENABLE = 1 << m.CTRL_TRACK_ENABLE
COMMIT       = 1 << m.CTRL_COMMIT
L_CHANGE     = 1 << m.CTRL_L_CHANGE
RETRAIN      = 1 << m.CTRL_RETRAIN
SNAPSHOT     = 1 << m.CTRL_SNAPSHOT

OUTPUT_DELAY = 40   # o(N) = c(N+1) + 3 + 37 under continuous input

# =============================================================================
# Line bits and samples
# =============================================================================


def prbs31_line(count, seed=1):
    """Line bits t(n) = t(n-31) ^ t(n-28), one at a time from a random start."""
    start = np.random.default_rng(seed).integers(0, 2, size=31)
    bits = [int(b) for b in start]
    bits[0] = 1
    while len(bits) < count:
        n = len(bits)
        bits.append(bits[n - 31] ^ bits[n - 28])
    return np.array(bits[:count], dtype=np.uint8)


def word_int(bits):
    return sum(int(b) << k for k, b in enumerate(bits))


def sign_samples(bits, seed, magnitude=(1, 63)):
    """Samples (words, 128, 2) whose sign is the bit, with a magnitude drawn
    from an inclusive range or fixed."""
    bits = np.asarray(bits).reshape(-1, m.SYMBOLS)
    if np.ndim(magnitude):
        low, high = magnitude
        magnitude = np.random.default_rng(seed).integers(low, high + 1, size=bits.shape + (2,))
    else:
        magnitude = np.full(bits.shape + (2,), magnitude)
    return np.where(bits[..., None] == 1, magnitude, -magnitude)


def samples_to_codes(samples):
    return (np.asarray(samples).reshape(len(samples), m.SAMPLES) + 64).astype(np.uint8)


def matched_samples(bits):
    """Samples equal to the reset table's level for decision bits b, so the
    reset table decodes them exactly."""
    bits = np.asarray(bits, dtype=np.int64)
    padded = np.concatenate((np.zeros(3, dtype=np.int64), bits))
    ones = padded[2:-1] + padded[1:-2] + padded[:-3]
    level = (-192 + 128 * ones) // 4
    return np.repeat(level[:, None], 2, axis=1).reshape(-1, m.SYMBOLS, 2)


def newest_bit_table():
    """Entries +128 where b(k) is 1, -128 where it is 0."""
    pattern = np.arange(m.PATTERNS)
    entry = np.where((pattern >> m.L_MAX) & 1, 128, -128)
    return np.repeat(entry[:, None], 2, axis=1)


def decided_pattern(line, word, position, memory=m.L_MAX):
    """b(T) .. b(T-5) of a word taken from the line, newest bit high."""
    value = 0
    for age in range(m.L_MAX + 1):
        value = (value << 1) | int(line[m.SYMBOLS * word + position - age])
    return value >> (m.L_MAX - memory)


def table_data(entry):
    return (int(entry[0]) & 0x1FF) | ((int(entry[1]) & 0x1FF) << 16)


def table_read(entry):
    return (int(entry[0]) & 0xFFFF) | ((int(entry[1]) & 0xFFFF) << 16)


# =============================================================================
# Cycle driver
# =============================================================================


class Driver:
    """Steps the model and records the probed registers in every cycle."""

    def __init__(self, probes=()):
        self.model = m.Model()
        self.scheduled = {}
        self.trace = {address: [] for address in probes}
        self.accepts = []

    @property
    def now(self):
        return self.model.cycle

    def tick(self, valid=0, los=0, codes=None, rst_n=1):
        for address, values in self.trace.items():
            values.append(self.model.read_register(address)[0])
        apb = self.scheduled.pop(self.now, None)
        if valid:
            self.accepts.append(self.now)
        self.model.step(m.Cycle(rst_n, valid, los, codes, apb))

    def at(self, address, cycle):
        return self.trace[address][cycle]

    def write(self, access, address, data):
        """Write whose access phase is the given cycle."""
        transfer = m.Transfer(True, address, data)
        self._schedule(access, transfer)
        return transfer

    def read(self, access, address):
        transfer = m.Transfer(False, address)
        self._schedule(access, transfer)
        return transfer

    def _schedule(self, access, transfer):
        if access - 1 < self.now or any(abs(access - 1 - setup) < 2 for setup in self.scheduled):
            raise ValueError(f"cannot place a transfer with access in cycle {access}")
        self.scheduled[access - 1] = transfer

    def reset(self):
        self.tick(rst_n=0)
        self.tick(rst_n=0)
        self.tick()

    def idle(self, count):
        for _ in range(count):
            self.tick()

    def idle_until(self, cycle):
        while self.now < cycle:
            self.tick()

    def stream(self, codes, los=None):
        for index, word in enumerate(codes):
            self.tick(valid=1, los=0 if los is None else int(los[index]), codes=word)

    def start(self, table=None, writes=()):
        """Reset, optional register writes and table, then ENABLE with a commit."""
        self.reset()
        access = self.now + 2
        for address, data in writes:
            self.write(access, address, data)
            access += 2
        if table is not None:
            for pattern, entry in enumerate(table):
                self.write(access, m.ADDR_SHADOW_TABLE + 4 * pattern, table_data(entry))
                access += 2
            self.write(access, m.ADDR_CTRL, ENABLE | COMMIT)
            access += 1 + m.COMMIT_BOUND
        else:
            self.write(access, m.ADDR_CTRL, ENABLE)
        self.idle_until(access + 1)

    def output_cycle(self, index):
        """o(N) of stream word index, with its successor accepted."""
        return self.accepts[index + 1] + OUTPUT_DELAY

    def finish(self, until=None):
        while self.scheduled or self.model.apb_busy or (until is not None and self.now < until):
            self.tick()
        return self.model.finish()
