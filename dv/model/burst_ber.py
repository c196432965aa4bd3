#!/usr/bin/env python3
# =============================================================================
# burst_ber.py : error rate after the level fit against own-level tables
# =============================================================================

import argparse
import dataclasses
import math
import multiprocessing
import os
import pathlib
import sys
import time

# One thread of linear algebra a process, so that --jobs counts the cores
for _name in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_name, "1")

import numpy as np  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import ber_fixed  # noqa: E402
import cases_burst as cb  # noqa: E402
import channel  # noqa: E402
import drift  # noqa: E402
import eru_model as m  # noqa: E402

RATIO_LIMIT    = ber_fixed.RATIO_LIMIT
BITS           = 10 ** 6
TRAIN_SYMBOLS  = ber_fixed.TRAIN_SYMBOLS
LEVEL_WORDS    = 16
GAINS_DB       = (-3.0, -1.5, 0.0, 1.5, 3.0)
OFFSETS        = (-8.0, -4.0, 0.0, 4.0, 8.0)
EDGES          = ((3.0, 8.0), (-3.0, -8.0))
PROFILE        = 9
OTHER          = 10
IN_CLIP        = m.FIELDS[m.ADDR_IN_CLIP]["clip"].reset
SHIFT          = m.FIELDS[m.ADDR_TRACK_CTRL]["track_shift"].reset
INTERVAL       = m.FIELDS[m.ADDR_TRACK_CTRL]["track_interval"].reset
WORD           = m.SYMBOLS
MID_START      = 70         # first lit symbol of a burst that starts inside its word
REFERENCE_START = 38        # first lit symbol of the burst the references come from

# Chains of bursts
CHAIN_BURSTS   = 1000
JUDGED_BURSTS  = 10
BURST_WORDS    = (256, 1024)
OTHER_WORDS    = (200, 400)
GUARD_WORDS    = (4, 16)
EDGE_WORDS     = 4096
CHECK_BURSTS   = 10
FIT_WORDS      = m.COMMIT_BOUND + m.FIT_BOUND + 32
MARGIN_WORDS   = 2          # words each side of a waveform piece that only carry its edges

# =============================================================================
# Level measurement and fit
# =============================================================================


def corrected(codes):
    return m.correct_samples(codes, 0, 0, IN_CLIP)[0]


def measure(words):
    """(m, a) of the K measured words, from their codes at the reset ingress
    settings."""
    return m.level_measure([corrected(word) for word in words])


def fit(entries, reference, level):
    """Gain and entries of a level fit of a bank at the reference level."""
    gain = m.level_gain(level[1], reference[1])
    return gain, m.level_fit_table(entries, level[0], gain, reference[0])


def written_fit(entries, reference, words):
    """Level, gain and entries of a fit, from the arithmetic as the
    interface specification writes it, to hold the model's functions to."""
    samples = [np.clip(np.asarray(word, dtype=np.int64) - 64, -IN_CLIP, IN_CLIP) for word in words]
    count, per_word = len(samples), samples[0].size
    centre = (4 * int(samples[0].sum())) // per_word
    mean = (4 * sum(int(word.sum()) for word in samples)) // (per_word * count)
    deviation = sum(int(np.abs(4 * word - centre).sum()) for word in samples) // (per_word * count)
    mean_ref, deviation_ref = reference
    gain = 512 if deviation_ref == 0 else \
        min(512, max(128, (512 * deviation + deviation_ref) // (2 * deviation_ref)))
    scaled = (gain * (np.asarray(entries, dtype=np.int64) - mean_ref) + 128) // 256
    return (mean, deviation), gain, np.clip(mean + scaled, -256, 255)


# =============================================================================
# Block model
# =============================================================================


def stored_profiles(mode, stored, reference, profiles):
    changes = [(pattern, tuple(int(v) for v in stored[pattern])) for pattern in range(m.PATTERNS)]
    return [dict(profile=profile, mode=mode.model_mode, memory=mode.memory, changes=changes,
                 level=reference) for profile in profiles]


def model_fit(mode, stored, reference, words, level_words):
    """Active bank and BURST_FIT gain of the block model after the switch
    and level fit of a burst whose words start with the flagged word."""
    case = cb.BurstCase("burst_ber")
    cb.start(case, stored_profiles(mode, stored, reference, [PROFILE]),
             ctrl=cb.burst_ctrl(level=True, save=False, words=level_words))
    case.streaming = False

    dark = np.full(m.SAMPLES, channel.ADC_MID, dtype=np.uint8)
    case.announce(PROFILE)
    for _ in range(m.BURST_LEAD + 2):
        case.word(dark, los=1)
    epoch = case.model.banks[case.model.active].epoch
    for index, codes in enumerate(words[:level_words + FIT_WORDS]):
        case.word(codes, burst=int(index == 0))

    model = case.model
    bank = model.banks[model.active]
    served = (bank.epoch - epoch) % m.EPOCHS
    if model.operation is not None or served != 2:
        raise RuntimeError(f"switch and level fit not complete after {level_words + FIT_WORDS} "
                           f"words ({served} swaps)")
    return bank, model.read_register(m.ADDR_BURST_FIT)[0] & 0xFFFF


def fit_agrees(mode, stored, reference, words, level_words, level, gain, entries):
    bank, model_gain = model_fit(mode, stored, reference, words, level_words)
    return ((bank.mean, bank.dev) == tuple(level) and model_gain == gain
            and np.array_equal(bank.entries, entries) and bank.profile == PROFILE
            and (bank.mode, bank.memory) == (mode.model_mode, mode.memory))


# =============================================================================
# Records
# =============================================================================


@dataclasses.dataclass
class Setup:
    """One fiber length of a mode: the float MLSE's 1e-3 point, the
    transmitter, the table stored at the nominal level and its references."""

    mode_name: str
    length_km: float
    seed: int
    snr_db: float
    stored: np.ndarray
    reference: tuple
    bits: int = BITS

    @property
    def mode(self):
        return ber_fixed.MODES[self.mode_name]

    @property
    def delay(self):
        return self.mode.delay(self.length_km)

    @property
    def shift(self):
        """Line bits from a decision to the bit it estimates."""
        return self.mode.step * self.delay

    @property
    def transmitter(self):
        return channel.Transmitter(self.length_km, self.mode_name, self.mode.memory, 0.0, 0.0,
                                   self.snr_db)


def generators(seed, count=2):
    return [np.random.default_rng(child) for child in np.random.SeedSequence(seed).spawn(count)]


def burst_record(transmitter, words, start, preamble_words, seed):
    """Bits, lit symbols and unquantized samples of one burst."""
    bit_rng, noise_rng = generators(seed)
    bits, lit = channel.burst_bits(transmitter.mode, words, start, None, preamble_words, bit_rng,
                                   WORD)
    return bits, lit, channel.lit_analog(bits, lit, transmitter, noise_rng)


def make_setup(task):
    """The float MLSE's 1e-3 point, then an earlier burst at the nominal
    level: its table learned from the training bits after its preamble, and
    its references measured on the preamble."""
    mode_name, length_km, seed, level_words, counted = task
    started = time.time()
    mode = ber_fixed.MODES[mode_name]
    snr_db = ber_fixed.find_snr(mode, length_km, seed)
    setup = Setup(mode_name, length_km, seed, snr_db, None, None, counted)
    preamble = level_words + 1
    words = preamble + math.ceil(TRAIN_SYMBOLS / WORD) + MARGIN_WORDS
    bits, _, analog = burst_record(setup.transmitter, words, REFERENCE_START, preamble, [seed, 1])
    codes = channel.level_codes(analog, channel.front_end(setup.transmitter))
    setup.reference = measure(codes.reshape(-1, m.SAMPLES)[1:1 + level_words])
    first = preamble * WORD
    setup.stored = ber_fixed.learned_table(mode, setup.delay, bits[first:], codes[2 * first:])
    return setup, time.time() - started


@dataclasses.dataclass
class Record:
    """A burst of the fitted level's preamble, training bits and counted
    bits, kept unquantized so that every level shares its noise."""

    start: int
    bits: np.ndarray
    analog: np.ndarray
    preamble: int

    def codes(self, setup, gain_db, offset):
        return channel.level_codes(self.analog, channel.front_end(setup.transmitter), gain_db,
                                   offset)

    def data(self, codes):
        first = self.preamble * WORD
        return self.bits[first:], codes[2 * first:]


def counted_record(setup, start, level_words):
    preamble = level_words + 1
    symbols = TRAIN_SYMBOLS + setup.bits + 2 * WORD + setup.shift
    words = preamble + math.ceil(symbols / WORD)
    bits, _, analog = burst_record(setup.transmitter, words, start, preamble, [setup.seed, 2, start])
    return Record(start, bits, analog, preamble)


def judge(setup, record, gain_db, offset, table):
    """Errors of the counted bits with a table learned at the burst's own
    level and with the given table, at one gain and offset."""
    mode = setup.mode
    codes = record.codes(setup, gain_db, offset)
    bits, data = record.data(codes)
    own = ber_fixed.learned_table(mode, setup.delay, bits, data)
    first, last = TRAIN_SYMBOLS, TRAIN_SYMBOLS + setup.bits
    own_errors, compared, _ = ber_fixed.fixed_ber(mode, setup.delay, bits, data, own, first, last,
                                                  m.BM_W, m.PM_W)
    fit_errors, _, _ = ber_fixed.fixed_ber(mode, setup.delay, bits, data, table, first, last,
                                           m.BM_W, m.PM_W)
    payload = data[2 * first:2 * last]
    rail = np.count_nonzero((payload == 0) | (payload == channel.ADC_MAX)) / payload.size
    return dict(compared=compared, own_errors=own_errors, fit_errors=fit_errors, rail=rail)


# =============================================================================
# Sequencer under continuous input
# =============================================================================

# Word w is accepted in cycle w, its flag arrives in w + 2, it is stamped
# with the active bank in w + 3 and output in w + 41, and its tracker update
# falls in w + 42.
FLAG_AFTER   = m.FLAG_ARRIVAL
STAMP_AFTER  = m.RELEASE_DELAY
UPDATE_AFTER = m.LATENCY + m.TRACK_DELAY
SWITCH_BUSY  = m.COMMIT_BOUND


@dataclasses.dataclass
class ChainBurst:
    """One burst of a chain and what the sequencer did with it."""

    profile: int
    flag: int
    words: int
    level: tuple | None
    gain_db: float = 0.0
    offset: float = 0.0
    start: int = 0
    end: int = WORD
    served: int | None = None
    fit_serve: int | None = None
    gain: int | None = None
    fitted: np.ndarray | None = None
    stored: tuple | None = None
    base: tuple | None = None
    commits: int = 0
    updates: int = 0
    saved: bool = False


@dataclasses.dataclass
class BankState:
    entries: np.ndarray
    mean: int
    dev: int
    profile: int | None
    refined: bool
    epoch: int


class Sequencer:
    """Switches, saves, level fits and tracker commits of a chain of bursts
    at one word a cycle, as the interface specification gives them (Sections
    7, 8.4 and 15). No host operation, L change or training run takes part,
    and every announcement is in time."""

    def __init__(self, profiles, level_words, tracking, shift=SHIFT, interval=INTERVAL):
        self.profiles = {key: (np.array(value[0], dtype=np.int64), value[1][0], value[1][1], True)
                         for key, value in profiles.items()}
        mean, dev = m.reset_reference()
        self.active = BankState(m.reset_table(), mean, dev, None, False, 0)
        self.acquired = False
        self.level_words = level_words
        self.tracking = tracking
        self.shift = shift
        self.interval = interval
        self.tracker = m.Tracker(self.active.entries)
        self.busy_until = 0
        self.last_serve = None
        self.last_applied = None
        self.count = 0
        self.track_pending = False
        self.track_request = None
        self.switch_pending = None
        self.fit_pending = None
        self.fit_swap = None
        self.current = None
        self.current_previous = None
        self.applied = []

    def snapshot(self):
        profiles = {key: (value[0].copy(), value[1], value[2], value[3])
                    for key, value in self.profiles.items()}
        bank = self.active
        return profiles, (bank.entries.copy(), bank.mean, bank.dev, bank.profile, bank.refined)

    def _swap(self, entries, mean, dev, profile, refined):
        self.active = BankState(entries, mean, dev, profile, refined, (self.active.epoch + 1) % m.EPOCHS)

    def _serve(self, cycle):
        """Operation served in this cycle, or None. Its effects on the banks
        are applied by _finish at the end of the cycle."""
        if cycle < self.busy_until:
            return None
        if self.switch_pending is not None:
            return "switch"
        if self.fit_pending is not None:
            return "fit"
        if self.track_pending:
            return "track"
        return None

    def _finish(self, operation, cycle):
        burst = None
        if operation == "switch":
            burst, self.switch_pending = self.switch_pending, None
            outgoing = self.active
            if outgoing.profile is not None and outgoing.refined:
                self.profiles[outgoing.profile] = (outgoing.entries.copy(), outgoing.mean,
                                                   outgoing.dev, self.acquired)
                if self.current_previous is not None:
                    self.current_previous.saved = True
            entries, mean, dev, valid = self.profiles[burst.profile]
            burst.stored = (entries.copy(), mean, dev)
            self._swap(entries.copy(), mean, dev, burst.profile, False)
            self.acquired = valid
            self.tracker = m.Tracker(self.active.entries, m.TRACK_HALF)
            self.busy_until = cycle + SWITCH_BUSY
            burst.served = cycle
        elif operation == "fit":
            burst, self.fit_pending = self.fit_pending, None
            bank = self.active
            burst.base = (bank.entries.copy(), bank.mean, bank.dev)
            burst.gain, burst.fitted = fit(bank.entries, (bank.mean, bank.dev), burst.level)
            burst.fit_serve = cycle
            self.fit_swap = (cycle + m.FIT_SWAP, burst)
            self.tracker = m.Tracker(burst.fitted, m.TRACK_HALF)
            self.busy_until = cycle + m.FIT_BOUND
        elif operation == "track":
            self.track_pending = False
            bank = self.active
            entries = self.tracker.copy >> m.TRACK_FRACTION
            self._swap(entries, bank.mean, bank.dev, bank.profile, True)
            self.busy_until = cycle + m.COMMIT_BOUND
            if self.current is not None:
                self.current.commits += 1
        if operation is not None:
            self.last_serve = cycle

    def run(self, bursts, los, samples, patterns, snapshots=()):
        """Runs the words of a chain. bursts are ChainBurst records in flag
        order, los flags guard words, samples and patterns give each word's
        tap. Returns the state at the start of each cycle in snapshots."""
        words = len(los)
        burst_of = np.full(words, -1, dtype=np.int64)
        for index, burst in enumerate(bursts):
            burst_of[burst.flag:burst.flag + burst.words] = index
        flag_at = {burst.flag + FLAG_AFTER: burst for burst in bursts}
        stamp_epoch = np.zeros(words, dtype=np.int64)
        stamp_valid = np.zeros(words, dtype=bool)
        samples = np.asarray(samples, dtype=np.int64).tolist()
        patterns = np.asarray(patterns, dtype=np.int64).tolist()
        wanted = set(snapshots)
        taken = {}
        done_at = None

        for cycle in range(words + UPDATE_AFTER + 2):
            if cycle in wanted:
                taken[cycle] = self.snapshot()

            # flag arrival
            burst = flag_at.get(cycle)
            if burst is not None:
                if self.fit_swap is not None and cycle <= self.fit_swap[0]:
                    raise RuntimeError(f"flag of word {burst.flag} ends a level fit before its "
                                       f"swap, which this sequencer does not follow")
                self.current_previous, self.current = self.current, burst
                self.fit_pending = None
                done_at = None if burst.level is None else burst.flag + self.level_words + m.LEVEL_DELAY
                if burst.profile == self.active.profile:
                    burst.served = cycle
                else:
                    self.switch_pending = burst
            if self.track_request == cycle:
                self.track_pending = True

            # level fit pending from its measurement and its switch
            current = self.current
            if (done_at is not None and cycle >= done_at and current.served is not None
                    and current.served < cycle):
                self.fit_pending, done_at = current, None

            operation = self._serve(cycle)

            # word stamped with the active bank
            word = cycle - STAMP_AFTER
            if 0 <= word < words:
                owner = burst_of[word]
                stamp_epoch[word] = self.active.epoch
                stamp_valid[word] = (not los[word] and owner >= 0 and self.acquired
                                     and self.active.profile == bursts[owner].profile)

            # tracker update and word count
            word = cycle - UPDATE_AFTER
            if self.tracking and 0 <= word < words:
                if (stamp_valid[word] and stamp_epoch[word] == self.active.epoch
                        and operation is None and cycle >= self.busy_until):
                    pattern = patterns[word]
                    self.tracker.copy[pattern] = self.tracker.offer(pattern, samples[word],
                                                                    self.shift)
                    self.last_applied = cycle
                    self.applied.append(word)
                    bursts[burst_of[word]].updates += 1
                if operation is not None:
                    self.last_serve = cycle
                self.count += 1
                if self.count >= self.interval:
                    self.count = 0
                    if self.last_applied is not None and (self.last_serve is None
                                                          or self.last_applied > self.last_serve):
                        self.track_request = cycle + 1

            self._finish(operation, cycle)
            if self.fit_swap is not None and self.fit_swap[0] == cycle:
                fitted = self.fit_swap[1]
                self._swap(fitted.fitted.copy(), fitted.level[0], fitted.level[1],
                           self.active.profile, self.active.refined)
                self.fit_swap = None
        return taken


# =============================================================================
# Chains of bursts
# =============================================================================


@dataclasses.dataclass
class ChainPlan:
    """Bursts of a chain: profile, words, level, first and last lit
    symbols, and the guard words before each."""

    bursts: list
    guards: list


def draw_chain(count, rng, words=BURST_WORDS, other_words=OTHER_WORDS, pam4=False):
    """count bursts of PROFILE, each followed by one of OTHER unless
    other_words is None, at levels, lengths, guards and edges drawn within
    the study's ranges. Half the bursts start and half end inside a
    word."""
    step = channel.PAM4_BITS if pam4 else 1

    def edge(low):
        inside = rng.random() < 0.5
        return int(rng.integers(low, WORD // step)) * step if inside else None

    bursts, guards = [], []
    for _ in range(count):
        spans = ((PROFILE, words),) if other_words is None else ((PROFILE, words), (OTHER, other_words))
        for profile, span in spans:
            start = edge(1) or 0
            end = edge(1) or WORD
            bursts.append(dict(profile=profile, words=int(rng.integers(span[0], span[1] + 1)),
                               gain_db=float(rng.uniform(-3.0, 3.0)),
                               offset=float(rng.uniform(-8.0, 8.0)), start=start, end=end))
            guards.append(int(rng.integers(GUARD_WORDS[0], GUARD_WORDS[1] + 1)))
    return ChainPlan(bursts, guards)


class TapSource:
    """Taps and measured words of bursts on one transmitter's channel. The
    head (flagged word and measured words) and the tail of each burst come
    from the full waveform, and the taps between from the tap channel."""

    def __init__(self, setup, level_words):
        self.setup = setup
        self.level_words = level_words
        self.transmitter = setup.transmitter
        self.transform = channel.front_end(self.transmitter)
        self.taps = drift.TapChannel(setup.length_km, 0.0)
        self.sigma = channel.noise_sigma(setup.snr_db)
        self.pam4 = setup.mode_name == "pam4"

    def pattern(self, bits, positions):
        """Decided patterns of the taps when every decision is right."""
        shift = self.setup.shift
        pattern = np.zeros(len(positions), dtype=np.int64)
        for back in range(m.L_MAX + 1):
            pattern = (pattern << 1) | bits[positions + shift - back]
        return pattern

    def tap_positions(self, word_index, tap_offset):
        """Bit position of each word's tap in its word."""
        tap = (word_index + tap_offset) % WORD
        if self.pam4:
            return 2 * (tap % m.PAM4_SYMBOLS) + 1
        return tap

    def burst(self, plan, rng, tap_offset):
        """Measured level, tap samples (corrected) and tap patterns of one
        burst. The taps between head and tail are left to the batch of the
        whole chain, as (words, padded bits, positions in them)."""
        words = plan["words"]
        bits, lit = channel.burst_bits(self.transmitter.mode, words, plan["start"], plan["end"],
                                       self.level_words + 1, rng, WORD)
        pad = np.zeros(MARGIN_WORDS * WORD + 64, dtype=np.uint8)
        padded = np.concatenate((pad, bits, pad))
        origin = len(pad)
        positions = np.arange(words) * WORD + self.tap_positions(np.arange(words), tap_offset)
        patterns = self.pattern(padded, positions + origin)
        samples = np.zeros((words, m.PHASES), dtype=np.int64)

        # full waveform of the head and the tail
        head = min(words, self.level_words + 1 + MARGIN_WORDS)
        level = None
        pieces = [(0, head, 0, min(words, head + MARGIN_WORDS))]
        tail = max(head, words - MARGIN_WORDS)
        if tail < words:
            pieces.append((tail, words, max(0, tail - MARGIN_WORDS), words))
        for used_first, used_last, first, last in pieces:
            span = slice(first * WORD, last * WORD)
            analog = channel.lit_analog(bits[span], lit[span], self.transmitter, rng)
            codes = channel.level_codes(analog, self.transform, plan["gain_db"],
                                        plan["offset"]).reshape(-1, m.SAMPLES)
            if first == 0 and words > self.level_words:
                level = measure(codes[1:1 + self.level_words])
            for word in range(used_first, used_last):
                samples[word] = self.word_tap(codes[word - first], positions[word] - word * WORD)
        middle = np.arange(head, tail)
        return level, samples, patterns, (middle, padded, origin + positions[middle])

    def word_tap(self, codes, position):
        values = corrected(codes)
        if self.pam4:
            first = position - 1
            return values[2 * first], values[2 * first + 2]
        return values[2 * position], values[2 * position + 1]

    def middle_taps(self, bits, positions, rng):
        """Analog tap samples with noise, (n, 2)."""
        count = len(positions)
        if self.pam4:
            first = positions - 1
            dgd = np.zeros((count, channel.PAM4_BITS))
            analog = drift.pam4_tap_samples(self.taps, bits, first, dgd, np.ones_like(dgd))
            return analog + drift.pam4_tap_noise(count, self.sigma, rng)
        analog = self.taps.samples(bits, positions, np.zeros(count), np.ones(count))
        return analog + drift.tap_noise(count, self.sigma, rng)


def synthetic_chain(setup, plan, level_words, seed, tap_offset=0):
    """Chain words for the sequencer from the tap source: bursts, LOS,
    tap samples and patterns."""
    rng = np.random.default_rng(seed)
    source = TapSource(setup, level_words)
    los, samples, patterns, bursts, middles = [], [], [], [], []
    position = 0
    for burst, guard in zip(plan.bursts, plan.guards):
        los += [True] * guard
        samples.append(np.zeros((guard, m.PHASES), dtype=np.int64))
        patterns.append(np.zeros(guard, dtype=np.int64))
        position += guard
        level, taps, decided, middle = source.burst(burst, rng, tap_offset + position)
        bursts.append(ChainBurst(burst["profile"], position, burst["words"], level,
                                 burst["gain_db"], burst["offset"], burst["start"], burst["end"]))
        los += [False] * burst["words"]
        samples.append(taps)
        patterns.append(decided)
        middles.append(middle)
        position += burst["words"]
    los += [True] * MARGIN_WORDS
    samples.append(np.zeros((MARGIN_WORDS, m.PHASES), dtype=np.int64))
    patterns.append(np.zeros(MARGIN_WORDS, dtype=np.int64))
    samples = np.concatenate(samples)

    # taps between the heads and tails, one batch for the chain
    words, positions, gains, offsets, records = [], [], [], [], []
    base = 0
    for burst, (middle, padded, inside) in zip(bursts, middles):
        words.append(burst.flag + middle)
        positions.append(base + inside)
        gains.append(np.full(len(middle), burst.gain_db))
        offsets.append(np.full(len(middle), burst.offset))
        records.append(padded)
        base += len(padded)
    words = np.concatenate(words)
    analog = source.middle_taps(np.concatenate(records), np.concatenate(positions), rng)
    codes = channel.level_codes(analog, source.transform, np.concatenate(gains)[:, None],
                                np.concatenate(offsets)[:, None])
    samples[words] = np.clip(codes.astype(np.int64) - channel.ADC_MID, -IN_CLIP, IN_CLIP)
    return bursts, np.array(los), samples, np.concatenate(patterns)


def run_chain(setup, plan, level_words, tracking, seed):
    bursts, los, samples, patterns = synthetic_chain(setup, plan, level_words, seed)
    profiles = {profile: (setup.stored, setup.reference) for profile in (PROFILE, OTHER)}
    sequencer = Sequencer(profiles, level_words, tracking)
    sequencer.run(bursts, los, samples, patterns)
    return bursts, sequencer


# =============================================================================
# Cross-check of the sequencer against the block model
# =============================================================================


def cross_check(setup, level_words, seed, alone=False):
    """A short chain from the full burst source, run cycle by cycle in the
    block model with tracking on, and in the study's sequencer with the
    model's own tap samples and decided patterns. The stored profiles and
    the active bank must agree at every flag. Also returns how many tap
    patterns the line bits would change."""
    mode = setup.mode
    rng = np.random.default_rng(seed)
    count = CHECK_BURSTS if alone else CHECK_BURSTS // 2
    plan = draw_chain(count, rng, (300, 700), None if alone else OTHER_WORDS,
                      setup.mode_name == "pam4")
    plan.guards[0] = m.BURST_LEAD + 2
    transmitters = [setup.transmitter]
    schedule = [channel.Burst(0, burst["words"], burst["gain_db"], burst["offset"], burst["start"],
                              burst["end"]) for burst in plan.bursts]
    stream = channel.burst_stream(transmitters, schedule, guard_words=plan.guards,
                                  preamble_words=level_words + 1, seed=seed, word_symbols=WORD,
                                  preamble=True, nominal_db=channel.NOMINAL_DB)
    profile_of = [burst["profile"] for burst in plan.bursts]

    case = cb.BurstCase("burst_ber_check")
    cb.start(case, stored_profiles(mode, setup.stored, setup.reference, [PROFILE, OTHER]),
             ctrl=cb.burst_ctrl(level=True, save=True, words=level_words), tracking=1)
    case.streaming = False
    first = case.now
    for (index, _), profile in zip(stream.announcements(m.BURST_LEAD), profile_of):
        case.announce(profile, first + max(index, 0))
    model = case.model
    expected = {}
    for index in range(len(stream.codes)):
        if stream.burst[index]:
            expected[index] = model_state(model)
        case.word(stream.codes[index], int(stream.los[index]), int(stream.burst[index]))
    tail = len(stream.codes)
    for _ in range(UPDATE_AFTER + 2):
        case.word(np.full(m.SAMPLES, channel.ADC_MID, dtype=np.uint8), los=1)
    expected[tail + UPDATE_AFTER + 2] = model_state(model)

    # the model's taps, every word in order
    taps = {word.accept_cycle - first: word for word in model.words}
    count = tail + UPDATE_AFTER + 2
    samples = np.array([taps[index].samples for index in range(count)], dtype=np.int64)
    patterns = np.array([taps[index].pattern for index in range(count)], dtype=np.int64)
    positions = np.array([taps[index].position for index in range(tail)], dtype=np.int64)
    los = np.concatenate((stream.los, np.ones(count - tail, dtype=bool)))

    bursts = []
    for burst, start in zip(plan.bursts, stream.starts):
        words = stream.codes[start + 1:start + 1 + level_words]
        level = measure(words) if burst["words"] > level_words else None
        bursts.append(ChainBurst(burst["profile"], start, burst["words"], level))
    profiles = {profile: (setup.stored, setup.reference) for profile in (PROFILE, OTHER)}
    sequencer = Sequencer(profiles, level_words, True)
    taken = sequencer.run(bursts, los, samples, patterns, snapshots=expected)
    differences = [cycle for cycle in expected if not same_state(expected[cycle], taken[cycle])]

    # line-bit patterns against the decided ones, on the words the tracker
    # took
    source = TapSource(setup, level_words)
    padded = np.concatenate((np.zeros(64, dtype=np.uint8), stream.bits.reshape(-1),
                             np.zeros(64, dtype=np.uint8)))
    line = source.pattern(padded, 64 + np.arange(tail) * WORD + positions)
    applied = np.array(sequencer.applied, dtype=np.int64)
    changed = int(np.count_nonzero(line[applied] != patterns[applied]))
    commits = sum(burst.commits for burst in bursts)
    saves = sum(burst.saved for burst in bursts)
    return dict(flags=len(expected), differences=differences, changed=changed,
                commits=commits, saves=saves, updates=len(applied), alone=alone)


def model_state(model):
    profiles = {}
    for key in (PROFILE, OTHER):
        profile = model.profiles[key]
        table = None if profile.table is None else profile.table.copy()
        profiles[key] = (table, profile.mean, profile.dev, profile.valid)
    bank = model.banks[model.active]
    return profiles, (bank.entries.copy(), bank.mean, bank.dev, bank.profile, bank.refined)


def same_state(model, sequencer):
    model_profiles, model_bank = model
    own_profiles, own_bank = sequencer
    for key, (table, mean, dev, valid) in model_profiles.items():
        own = own_profiles[key]
        if table is not None and not np.array_equal(table, own[0]):
            return False
        if (mean, dev, valid) != own[1:]:
            return False
    return np.array_equal(model_bank[0], own_bank[0]) and model_bank[1:] == own_bank[1:]


# =============================================================================
# Study tasks
# =============================================================================


def grid_task(task):
    """Points of the grid on one record: the profile stored at the nominal
    level, fitted to each burst."""
    setup, start, points, level_words = task
    started = time.time()
    record = counted_record(setup, start, level_words)
    rows = []
    for gain_db, offset in points:
        codes = record.codes(setup, gain_db, offset)
        words = codes.reshape(-1, m.SAMPLES)
        level = measure(words[1:1 + level_words])
        gain, entries = fit(setup.stored, setup.reference, level)
        written = written_fit(setup.stored, setup.reference, words[1:1 + level_words])
        agrees = (written[:2] == (level, gain) and np.array_equal(written[2], entries)
                  and fit_agrees(setup.mode, setup.stored, setup.reference, words, level_words,
                                 level, gain, entries))
        row = dict(part="grid", length_km=setup.length_km, gain_db=gain_db, offset=offset,
                   start=start, level=level, gain=gain, agrees=agrees)
        row.update(judge(setup, record, gain_db, offset, entries))
        rows.append(row)
    return rows, time.time() - started


def edge_task(task):
    """A profile fitted, tracked over a long burst and saved at one edge of
    the range, then fitted to a burst at the opposite edge."""
    setup, level_words, seed = task
    started = time.time()
    record = counted_record(setup, MID_START, level_words)
    rows = []
    for index, ((gain_a, offset_a), (gain_b, offset_b)) in enumerate((EDGES, EDGES[::-1])):
        bursts = [dict(profile=PROFILE, words=EDGE_WORDS, gain_db=gain_a, offset=offset_a,
                       start=0, end=WORD),
                  dict(profile=OTHER, words=OTHER_WORDS[0], gain_db=0.0, offset=0.0,
                       start=MID_START, end=WORD // 2),
                  dict(profile=PROFILE, words=OTHER_WORDS[1], gain_db=gain_b, offset=offset_b,
                       start=MID_START, end=WORD)]
        plan = ChainPlan(bursts, [GUARD_WORDS[1], GUARD_WORDS[0], GUARD_WORDS[0]])
        chain, _ = run_chain(setup, plan, level_words, True, seed + [index])
        tracked, judged = chain[0], chain[2]
        if not tracked.saved or judged.fitted is None:
            raise RuntimeError("edge burst not saved or opposite burst not fitted")
        row = dict(part="edge", length_km=setup.length_km, gain_db=gain_b, offset=offset_b,
                   start=MID_START, level=judged.level, gain=judged.gain, agrees=True,
                   source=(gain_a, offset_a), commits=tracked.commits)
        row.update(judge(setup, record, gain_b, offset_b, judged.fitted))
        rows.append(row)
    return rows, time.time() - started


def chain_task(task):
    """One transmitter over CHAIN_BURSTS saved bursts, each followed by a
    burst of another, judged on its last JUDGED_BURSTS bursts. Alone, the
    transmitter's bursts follow each other with no other between, so every
    switch is served without a swap."""
    setup, level_words, tracking, count, seed, alone = task
    started = time.time()
    plan_rng, = generators(seed, 1)
    plan = draw_chain(count, plan_rng, other_words=None if alone else OTHER_WORDS,
                      pam4=setup.mode_name == "pam4")
    chain, _ = run_chain(setup, plan, level_words, tracking, seed + [1])
    own = [burst for burst in chain if burst.profile == PROFILE]
    record = counted_record(setup, MID_START, level_words)
    rows = []
    for number, burst in enumerate(own[-JUDGED_BURSTS:], len(own) - JUDGED_BURSTS + 1):
        if burst.fitted is None:
            raise RuntimeError(f"burst {number} of the chain got no fit")
        row = dict(part="chain", length_km=setup.length_km, gain_db=burst.gain_db,
                   offset=burst.offset, start=burst.start, level=burst.level, gain=burst.gain,
                   agrees=True, tracking=tracking, burst=number, alone=alone)
        row.update(judge(setup, record, burst.gain_db, burst.offset, burst.fitted))
        rows.append(row)

    # how far the table each burst is fitted from has moved from the
    # nominal one, in table units at the nominal references
    drift_rows = []
    for number in sorted({1, min(10, count), min(100, count), count}):
        entries, mean, dev = own[number - 1].base
        _, back = fit(entries, (mean, dev), setup.reference)
        moved = back - setup.stored
        drift_rows.append((number, int(np.abs(moved).max()), float(np.abs(moved).mean()),
                           float(moved.mean())))
    fresh = sum(burst.base is not None and np.array_equal(burst.base[0], setup.stored)
                and burst.base[1:] == tuple(setup.reference) for burst in own)
    summary = dict(length_km=setup.length_km, tracking=tracking, alone=alone, fresh=fresh,
                   count=len(own),
                   saves=sum(burst.saved for burst in own),
                   commits=sum(burst.commits for burst in own),
                   late=sum(burst.served != burst.flag + FLAG_AFTER for burst in chain),
                   unfitted=sum(burst.fitted is None for burst in chain), drift=drift_rows)
    return rows, summary, time.time() - started


def check_task(task):
    setup, level_words, seed, alone = task
    started = time.time()
    result = cross_check(setup, level_words, seed, alone)
    result["length_km"] = setup.length_km
    return result, time.time() - started


# =============================================================================
# Report
# =============================================================================


def ratio_of(row):
    return row["fit_errors"] / row["own_errors"] if row["own_errors"] else math.inf


def verdict(row):
    passed = ratio_of(row) <= RATIO_LIMIT and row["agrees"]
    text = "pass" if passed else "FAIL"
    if not row["agrees"]:
        text += " fit differs from the specification"
    return passed, text


def print_rows(title, rows, extra=None):
    print()
    print(title)
    print(f"{'fiber':>6} {'gain dB':>7} {'offset':>6} {'start':>5} {'m':>5} {'a':>4} {'g':>4} "
          f"{'rail %':>6} {'bits':>8} {'own BER':>9} {'fit BER':>9} {'ratio':>6}"
          + ("" if extra is None else f" {extra[0]:>10}"))
    failed = 0
    for row in rows:
        passed, text = verdict(row)
        failed += not passed
        own = row["own_errors"] / row["compared"]
        fitted = row["fit_errors"] / row["compared"]
        print(f"{row['length_km']:4g}km {row['gain_db']:+7.2f} {row['offset']:+6.1f} "
              f"{row['start']:5d} {row['level'][0]:5d} {row['level'][1]:4d} {row['gain']:4d} "
              f"{100 * row['rail']:6.2f} {row['compared']:8d} {own:9.3e} {fitted:9.3e} "
              f"{ratio_of(row):6.3f}" + ("" if extra is None else f" {extra[1](row):>10}")
              + f" {text}", flush=True)
    worst = max(rows, key=ratio_of)
    print(f"{len(rows) - failed} of {len(rows)} pass, worst ratio {ratio_of(worst):.3f} at "
          f"{worst['length_km']:g} km, {worst['gain_db']:+.2f} dB, {worst['offset']:+.1f} codes")
    return failed


def main(argv=None):
    parser = argparse.ArgumentParser(description="BER after the burst level fit.")
    parser.add_argument("--mode", choices=tuple(ber_fixed.MODES), default="nrz")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--level-words", type=int, choices=m.LEVEL_WORDS_ALLOWED,
                        default=LEVEL_WORDS)
    parser.add_argument("--parts", default="grid,edge,chain,check",
                        help="comma list of grid, edge, chain and check")
    parser.add_argument("--chain-bursts", type=int, default=CHAIN_BURSTS,
                        help="bursts of the judged transmitter in a chain")
    parser.add_argument("--bits", type=int, default=BITS, help="counted bits a point")
    args = parser.parse_args(argv)
    parts = set(args.parts.split(","))
    mode = ber_fixed.MODES[args.mode]
    level_words = args.level_words

    started = time.time()
    label = f"PAM4 at L_p = {mode.memory}" if mode.model_mode == m.MODE_PAM4 \
        else f"NRZ at L = {mode.memory}"
    print(f"{label}, LEVEL_WORDS {level_words}, {args.bits} bits a point after {TRAIN_SYMBOLS} "
          f"training bits")
    print(f"nominal level {channel.NOMINAL_DB:g} dB against the continuous loading; profile "
          f"learned at the nominal level in an earlier burst, references from its preamble")
    print("own: table learned at the burst's level; fit: the level fit of the profile; "
          "start: first lit symbol of the flagged word")

    with multiprocessing.Pool(max(1, args.jobs)) as pool:
        setups = pool.map(make_setup, [(args.mode, length_km, args.seed + 100 * index, level_words,
                                        args.bits)
                                       for index, length_km in enumerate(channel.FIBER_LENGTHS_KM)])
        for setup, seconds in setups:
            print(f"{setup.length_km:g} km: SNR {setup.snr_db:.2f} dB, references m_ref "
                  f"{setup.reference[0]}, a_ref {setup.reference[1]}; setup {seconds:.0f} s")
        setups = [setup for setup, _ in setups]

        points = [(gain_db, offset) for gain_db in GAINS_DB for offset in OFFSETS]
        jobs = []
        if "chain" in parts:
            jobs += [(chain_task, (setup, level_words, tracking, args.chain_bursts,
                                   [args.seed, 3, index, tracking], False))
                     for index, setup in enumerate(setups) for tracking in (False, True)]
        if "alone" in parts:
            jobs += [(chain_task, (setup, level_words, tracking, args.chain_bursts,
                                   [args.seed, 4, index, tracking], True))
                     for index, setup in enumerate(setups) for tracking in (False, True)]
        if "grid" in parts:
            jobs += [(grid_task, (setup, start, points[parity::2], level_words))
                     for setup in setups for parity, start in enumerate((0, MID_START))]
        if "edge" in parts:
            jobs += [(edge_task, (setup, level_words, [args.seed, 5, index]))
                     for index, setup in enumerate(setups)]
        if "check" in parts:
            jobs += [(check_task, (setup, level_words, [args.seed, 6, index, alone], alone))
                     for index, setup in enumerate(setups) for alone in (False, True)]
        pending = [(function.__name__, pool.apply_async(function, (task,))) for function, task in jobs]
        results = [(name, job.get()) for name, job in pending]

    def of(wanted):
        return [result for name, result in results if name == wanted]

    failed = 0
    grid = [row for rows, _ in of("grid_task") for row in rows]
    if grid:
        grid.sort(key=lambda row: (row["length_km"], row["gain_db"], row["offset"]))
        failed += print_rows("(a) profile stored at the nominal level, every gain and offset", grid)
    edge = [row for rows, _ in of("edge_task") for row in rows]
    if edge:
        failed += print_rows("(b) profile tracked and saved at one edge, fitted at the opposite",
                             edge, ("from", lambda row: f"{row['source'][0]:+g}/{row['source'][1]:+g}"))
    chains = [(rows, summary) for rows, summary, _ in of("chain_task")]
    for alone in (False, True):
        for tracking in (False, True):
            rows = [row for rows, summary in chains if summary["tracking"] == tracking
                    and summary["alone"] == alone for row in rows]
            if not rows:
                continue
            if alone:
                title = (f"(d) one transmitter alone over {args.chain_bursts} consecutive bursts, "
                         f"tracking {'on' if tracking else 'off'}, its last {JUDGED_BURSTS} bursts")
            else:
                title = (f"(c) one transmitter over {args.chain_bursts} saved bursts, tracking "
                         f"{'on' if tracking else 'off'}, its last {JUDGED_BURSTS} bursts")
            failed += print_rows(title, rows, ("burst", lambda row: str(row["burst"])))
    for rows, summary in chains:
        state = ("alone, " if summary["alone"] else "") \
            + ("tracking on" if summary["tracking"] else "tracking off")
        moved = ", ".join(f"burst {number}: {largest} max, {mean:.2f} mean, {signed:+.2f} offset"
                          for number, largest, mean, signed in summary["drift"])
        print(f"{summary['length_km']:g} km {state}: {summary['saves']} saves, "
              f"{summary['commits']} tracker commits, {summary['late']} late switches, "
              f"{summary['unfitted']} bursts without a fit; table fitted from against the "
              f"stored one, both at the stored references, in table units: {moved}")
        if not summary["tracking"] and not summary["alone"]:
            print(f"{summary['fresh']} of {summary['count']} bursts fitted from the stored table "
                  f"and its references")
            if summary["saves"] or summary["fresh"] != summary["count"]:
                print("FAIL a bank that only level fits changed was saved")
                failed += 1
    checks = [result for result, _ in of("check_task")]
    if checks:
        print()
        print("sequencer against the block model, tracking on, state at every flag")
    for result in checks:
        state = "agrees" if not result["differences"] else \
            f"FAIL differs at cycles {result['differences'][:4]}"
        print(f"{result['length_km']:g} km{', alone' if result['alone'] else ''}: "
              f"{result['flags']} states compared, {result['updates']} "
              f"tracker updates, {result['commits']} commits, {result['saves']} saves, {state}; "
              f"line bits would change {result['changed']} of the updates' decided patterns")
        failed += bool(result["differences"])
    for name, result in results:
        seconds = result[-1]
        print(f"{name}: {seconds:.0f} s")
    print(f"limit: BER after the fit within {RATIO_LIMIT} x the own-level table's, "
          f"at the float MLSE's {ber_fixed.TARGET_BER:g} point")
    print(f"run {time.time() - started:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
