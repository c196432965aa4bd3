# =============================================================================
# drift.py : tap samples and tracker schedule for long drift runs
# =============================================================================
#
# The tracker needs one tap symbol a word, so the samples of those symbols are
# built from the channel model's own responses rather than from its full
# waveform, which a run of 2^26 symbols cannot afford.

import dataclasses
import functools
import math

import numpy as np
import scipy.fft

import channel
import eru_model as m
import float_mlse
import learn_table

PROBE_SYMBOLS = 2048    # record of the single-bit and impulse probes
PULSE_FLOOR   = 1e-6    # response tails below this fraction are dropped
DELAY         = 2       # decision k is line bit k + 2
TAP_OFFSET    = 0       # words released before the first run word

# =============================================================================
# Drift
# =============================================================================


@dataclasses.dataclass
class Drift:
    """First-order PMD whose DGD and power split swing over one period."""

    length_km: float
    snr_db: float
    period: int
    gamma: float = channel.PMD_GAMMA
    gamma_depth: float = 0.25
    dgd_mean_ps: float = channel.PMD_DGD_MEAN_PS
    dgd_depth_ps: float = channel.PMD_DGD_DEPTH_PS

    def config(self, first_symbol=0):
        """Channel settings of a window whose first kept symbol is the given
        drift symbol."""
        return channel.ChannelConfig(length_km=self.length_km, snr_db=self.snr_db,
                                     gamma=self.gamma, dgd_mean_ps=self.dgd_mean_ps,
                                     dgd_depth_ps=self.dgd_depth_ps,
                                     dgd_period_symbols=self.period,
                                     gamma_depth=self.gamma_depth,
                                     gamma_period_symbols=self.period,
                                     drift_symbol=int(first_symbol))

    def frozen(self, symbol):
        """Channel settings held at the state of one drift symbol."""
        dgd, gamma = self.state(symbol)
        return channel.ChannelConfig(length_km=self.length_km, snr_db=self.snr_db,
                                     gamma=float(gamma), dgd_mean_ps=float(dgd))

    def state(self, symbol):
        """DGD in ps and gamma at drift symbols."""
        angle = 2.0 * np.pi * np.asarray(symbol, dtype=np.float64) / self.period
        dgd = self.dgd_mean_ps + self.dgd_depth_ps * np.sin(angle)
        gamma = np.clip(self.gamma + self.gamma_depth * np.cos(angle), 0.0, 1.0)
        return dgd, gamma


# =============================================================================
# Converter
# =============================================================================


@dataclasses.dataclass
class Converter:
    """ADC with a fixed centre and gain, an AGC settled at the start of the
    run."""

    centre: float
    gain: float

    @classmethod
    def settle(cls, analog):
        centre = float(analog.mean())
        gain = channel.AGC_MEAN_ABS_DEVIATION / float(np.abs(analog - centre).mean())
        return cls(centre, gain)

    def __call__(self, analog):
        codes = np.floor(channel.ADC_MID + self.gain * (analog - self.centre) + 0.5)
        return np.clip(codes, 0, channel.ADC_MAX).astype(np.uint8)


def signed_samples(codes):
    """Ingress with reset settings: signed values, clipped to +-IN_CLIP."""
    clip = m.FIELDS[m.ADDR_IN_CLIP]["clip"].reset
    return np.clip(np.asarray(codes, dtype=np.int64) - channel.ADC_MID, -clip, clip)


# =============================================================================
# Tap samples
# =============================================================================


def _trim(response, origin):
    """Span of a response around its origin outside which it stays below
    PULSE_FLOOR of its peak."""
    keep = np.flatnonzero(np.abs(response) > PULSE_FLOOR * np.abs(response).max())
    return keep.min() - origin, keep.max() - origin


@functools.lru_cache(maxsize=4)
def responses(length_km):
    """Field of one bit and the electrical impulse response on the fine grid,
    taken from the channel model by probing it.

    Returns (space field, bit field over fine offsets first..last from the
    bit's leading boundary, first, impulse over offsets -reach..reach, reach)."""
    fine = channel.FINE_SAMPLES
    centre = PROBE_SYMBOLS // 2
    zeros = np.zeros(PROBE_SYMBOLS, dtype=np.uint8)
    one = zeros.copy()
    one[centre] = 1
    space = channel.received_field(zeros, length_km)
    bit = channel.received_field(one, length_km) - space
    first, last = _trim(bit, centre * fine)
    field = bit[centre * fine + first:centre * fine + last + 1].copy()

    delta = np.zeros(PROBE_SYMBOLS * fine)
    delta[0] = 1.0
    impulse = np.roll(channel.electrical_filter(delta), PROBE_SYMBOLS * fine // 2)
    low, high = _trim(impulse, PROBE_SYMBOLS * fine // 2)
    reach = max(-low, high)
    middle = PROBE_SYMBOLS * fine // 2
    kernel = impulse[middle - reach:middle + reach + 1].copy()
    return complex(space.mean()), field, first, kernel, reach


@functools.lru_cache(maxsize=4)
def noise_correlation():
    """Correlation of the filtered noise at the two samples of a symbol."""
    n_fine = PROBE_SYMBOLS * channel.FINE_SAMPLES
    gain = np.abs(channel.electrical_response(n_fine)) ** 2
    autocorrelation = scipy.fft.irfft(gain, n=n_fine)
    return float(autocorrelation[channel.FINE_SAMPLES // 2] / autocorrelation[0])


def _lagrange(mu):
    """Weights of the four points of the channel's cubic delay."""
    return np.stack([-mu * (mu - 1.0) * (mu - 2.0) / 6.0,
                     (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0,
                     -(mu + 1.0) * mu * (mu - 2.0) / 2.0,
                     (mu + 1.0) * mu * (mu - 1.0) / 6.0], axis=-1)


class TapChannel:
    """Noiseless samples of chosen symbols of a long bit record, with the DGD
    and gamma of each symbol held over the few symbols that reach it."""

    def __init__(self, length_km, max_dgd_ps):
        space, field, first, kernel, reach = responses(length_km)
        fine = channel.FINE_SAMPLES
        self.space = space
        shift_low = -math.ceil(max_dgd_ps * 1e-12 * fine / channel.SYMBOL_PERIOD_S) - 1
        shift_high = 2
        self.shift_low = shift_low

        # power points needed around a symbol's leading boundary
        self.point_low = -reach + shift_low
        self.point_high = fine // 2 + reach + shift_high
        points = np.arange(self.point_low, self.point_high + 1)

        # bits whose field reaches those points
        last = first + len(field) - 1
        self.bit_low = math.floor((self.point_low - last) / fine)
        self.bit_high = math.ceil((self.point_high - first) / fine)
        offsets = np.arange(self.bit_low, self.bit_high + 1)
        relative = points[None, :] - fine * offsets[:, None] - first
        inside = (relative >= 0) & (relative < len(field))
        self.field = np.where(inside, field[np.clip(relative, 0, len(field) - 1)], 0.0)

        # filter output at phase o from power shifted by r points, column
        # phase x shifts + r - shift_low
        self.shifts = shift_high - shift_low + 1
        matrix = []
        for offset in (0, fine // 2):
            for shift in range(shift_low, shift_high + 1):
                lag = offset + shift - points
                valid = np.abs(lag) <= reach
                matrix.append(np.where(valid, kernel[np.clip(lag + reach, 0, 2 * reach)], 0.0))
        self.filter = np.array(matrix).T

    def samples(self, bits, symbols, dgd_ps, gamma, batch=4096):
        """Analog samples (n, 2) of the given symbols of bits."""
        symbols = np.asarray(symbols, dtype=np.int64)
        if symbols.min() + self.bit_low < 0 or symbols.max() + self.bit_high >= len(bits):
            raise ValueError("tap symbols too close to the ends of the bit record")
        offsets = np.arange(self.bit_low, self.bit_high + 1)
        delay = np.asarray(dgd_ps) * 1e-12 * channel.FINE_SAMPLES / channel.SYMBOL_PERIOD_S
        whole = np.floor(-delay).astype(np.int64)
        weights = _lagrange(-delay - whole)
        if whole.min() - 1 < self.shift_low:
            raise ValueError("DGD beyond the range the tap channel was built for")
        gamma = np.broadcast_to(np.asarray(gamma, dtype=np.float64), symbols.shape)
        result = np.empty((len(symbols), m.PHASES))
        for start in range(0, len(symbols), batch):
            part = slice(start, start + batch)
            window = bits[symbols[part, None] + offsets[None, :]].astype(np.float64)
            power = np.abs(self.space + window @ self.field) ** 2
            filtered = power @ self.filter
            rows = np.arange(filtered.shape[0])
            for phase in range(m.PHASES):
                base = phase * self.shifts - self.shift_low
                moved = np.zeros(filtered.shape[0])
                for point in range(4):
                    moved += weights[part, point] * filtered[rows, base + whole[part] - 1 + point]
                result[part, phase] = gamma[part] * filtered[:, base] + (1.0 - gamma[part]) * moved
        return result


def tap_noise(count, sigma, rng):
    """Filtered noise at the two samples of count far-apart symbols."""
    rho = noise_correlation()
    white = rng.standard_normal((count, 2))
    return sigma * np.stack([white[:, 0], rho * white[:, 0] + math.sqrt(1.0 - rho * rho) * white[:, 1]],
                            axis=1)


def tap_patterns(bits, symbols):
    """Decided pattern at L_MAX of each tap symbol when every decision is
    right: line bits k+2 down to k-3, newest high."""
    pattern = np.zeros(len(symbols), dtype=np.int64)
    for position in range(m.L_MAX + 1):
        pattern = (pattern << 1) | bits[symbols + DELAY - position]
    return pattern


# =============================================================================
# Windows of the full channel model
# =============================================================================


def window_codes(bits, first, count, drift, converter, rng, drift_symbol):
    """ADC codes (2 count) of symbols first..first+count-1 of the bit record
    from the full channel model, the first at the given drift symbol."""
    total, guard = channel.record_layout(count)
    if first - guard < 0 or first - guard + total > len(bits):
        raise ValueError("window too close to the ends of the bit record")
    extended = bits[first - guard:first - guard + total]
    config = drift.config(drift_symbol)
    clean = channel.noiseless_samples(extended, count, config)
    noise = channel.unit_noise_samples(total, count, rng)
    return converter(clean + channel.noise_sigma(config.snr_db) * noise)


def frozen_codes(count, config, converter, seed):
    """Random bits and ADC codes of a channel held in one state."""
    config = dataclasses.replace(config, source="random")
    bits, analog = channel.simulate_analog(count, config, seed)
    return bits, converter(analog)


def instant_table(count, config, converter, seed):
    """Table learned with known bits from a channel held in one state."""
    bits, codes = frozen_codes(count, config, converter, seed)
    full = m.reset_table()
    full[:] = learn_table.learn_table(bits, codes, m.L_MAX, DELAY, full)
    return full


# =============================================================================
# Tracker under continuous input
# =============================================================================

# With one word a cycle, word N is output in cycle N (Section 8.1 timing
# shifted by a constant). A commit requested by word N is served in N + 2,
# the first word decoded with the new table is N + 41, and the shadow is
# locked up to the copy in N + 43.
SERVE_AFTER   = m.APPLY_DELAY
NEW_TABLE     = SERVE_AFTER + m.RELEASE_TO_OUT + 2
UNLOCK_AFTER  = SERVE_AFTER + m.D_DRAIN + 2


@dataclasses.dataclass
class TrackedRun:
    """Tables committed by the tracker and the word from which each one is
    used. first_word[0] is 0 and tables[0] is the start table."""

    first_word: np.ndarray
    tables: list
    applied: int
    shadow: np.ndarray

    def table_index(self, words):
        return np.searchsorted(self.first_word, np.asarray(words), side="right") - 1


def track(table, patterns, samples, shift, interval, memory=m.L_MAX, used=None):
    """Tracker updates (Section 8.4) from one tap a word, every word output
    one cycle after the other with TRACK_ENABLE set and no host or trainer
    activity. patterns are decided patterns at L_MAX, samples the tap's two
    corrected samples, used marks the unsquelched words (all by default)."""
    tracker = m.Tracker(np.asarray(table, dtype=np.int64))
    copy = tracker.copy.tolist()
    rows = (np.asarray(patterns, dtype=np.int64) >> (m.L_MAX - memory)).tolist()
    used = [True] * len(rows) if used is None else list(used)
    first = (m.TRACK_SCALE * np.asarray(samples[:, 0], dtype=np.int64)).tolist()
    second = (m.TRACK_SCALE * np.asarray(samples[:, 1], dtype=np.int64)).tolist()
    first_word = [0]
    tables = [np.asarray(table, dtype=np.int64).copy()]
    blocked_until = -1          # last word whose update falls in a serve or lock
    last_applied = None
    last_serve = None
    count = 0
    applied = 0
    for word in range(len(rows)):
        if word > blocked_until and used[word]:
            entry = copy[rows[word]]
            entry[0] += (first[word] - entry[0]) >> shift
            entry[1] += (second[word] - entry[1]) >> shift
            last_applied = word
            applied += 1
        count += 1
        if count >= interval:
            count = 0
            if last_applied is not None and (last_serve is None or last_applied > last_serve):
                last_serve = word + SERVE_AFTER - m.TRACK_DELAY
                blocked_until = word + UNLOCK_AFTER - m.TRACK_DELAY - 1
                first_word.append(word + NEW_TABLE)
                tables.append(np.array(copy, dtype=np.int64) >> m.TRACK_FRACTION)
    shadow = np.array(copy, dtype=np.int64) >> m.TRACK_FRACTION
    return TrackedRun(np.array(first_word), tables, applied, shadow)


# =============================================================================
# PAM4 line
# =============================================================================
#
# Drift periods and positions stay in bit periods, two to a PAM4 symbol, as in
# the channel model. The PAM4 field is the NRZ bit response weighted by each
# bit's share of its symbol's amplitude, so the tap channel probed on the NRZ
# line serves both.

PAM4_DELAY = DELAY // channel.PAM4_BITS     # decision symbol m is line symbol m + 1


@dataclasses.dataclass
class Pam4Drift(Drift):
    """The same drift on the PAM4 line."""

    def config(self, first_symbol=0):
        return dataclasses.replace(super().config(first_symbol), mode="pam4")

    def frozen(self, symbol):
        return dataclasses.replace(super().frozen(symbol), mode="pam4")


def pam4_weights(bits):
    """Weight of every bit of an even record on the NRZ bit field, 0 for the
    space and 1 for the mark: its symbol's amplitude over the NRZ swing."""
    space = 10.0 ** (-channel.EXTINCTION_RATIO_DB / 20.0)
    amplitude = np.sqrt(channel.pam4_power(channel.pam4_levels(bits)))
    return np.repeat((amplitude - space) / (1.0 - space), channel.PAM4_BITS)


def pam4_tap_samples(taps, bits, first_bits, dgd_ps, gamma, chunk=2 ** 14):
    """Analog x0 and x1 (n, 2) of the PAM4 symbols that start at the given
    bits, the phase-0 samples of both bit positions. dgd_ps and gamma hold
    the state at each of the two (n, 2)."""
    first_bits = np.asarray(first_bits, dtype=np.int64)
    if (first_bits % channel.PAM4_BITS).any():
        raise ValueError("a PAM4 symbol starts on an even bit")
    dgd_ps = np.asarray(dgd_ps, dtype=np.float64).reshape(-1, channel.PAM4_BITS)
    gamma = np.asarray(gamma, dtype=np.float64).reshape(-1, channel.PAM4_BITS)
    result = np.empty((len(first_bits), channel.PAM4_BITS))
    for start in range(0, len(first_bits), chunk):
        part = slice(start, start + chunk)
        positions = first_bits[part, None] + np.arange(channel.PAM4_BITS)

        # weights of the bits that reach this chunk, whole symbols only
        low = (positions.min() + taps.bit_low) // channel.PAM4_BITS * channel.PAM4_BITS
        high = positions.max() + taps.bit_high + 1
        high += (high - low) % channel.PAM4_BITS
        if low < 0 or high > len(bits):
            raise ValueError("tap symbols too close to the ends of the bit record")
        weights = pam4_weights(bits[low:high])

        analog = taps.samples(weights, (positions - low).reshape(-1), dgd_ps[part].reshape(-1),
                              gamma[part].reshape(-1))
        result[part] = analog[:, 0].reshape(-1, channel.PAM4_BITS)
    return result


@functools.lru_cache(maxsize=1)
def pam4_noise_correlation():
    """Correlation of the filtered noise at x0 and x1 of a PAM4 symbol, one
    bit period apart."""
    n_fine = PROBE_SYMBOLS * channel.FINE_SAMPLES
    gain = np.abs(channel.electrical_response(n_fine)) ** 2
    autocorrelation = scipy.fft.irfft(gain, n=n_fine)
    return float(autocorrelation[channel.FINE_SAMPLES] / autocorrelation[0])


def pam4_tap_noise(count, sigma, rng):
    """Filtered noise at x0 and x1 of count far-apart PAM4 symbols."""
    rho = pam4_noise_correlation()
    white = rng.standard_normal((count, 2))
    return sigma * np.stack([white[:, 0], rho * white[:, 0] + math.sqrt(1.0 - rho * rho) * white[:, 1]],
                            axis=1)


def pam4_tap_patterns(bits, first_bits):
    """Decided pattern of each PAM4 tap symbol when every decision is right.
    The tap's decisions b(2T+1) down to b(2T-4) are the line bits two later,
    so the NRZ pattern of the symbol's second bit is the same six bits."""
    return tap_patterns(bits, np.asarray(first_bits, dtype=np.int64) + 1)


def pam4_window_codes(bits, first, count, drift, converter, rng, drift_symbol):
    """ADC codes (2 count) of bits first..first+count-1 of the bit record
    from the full PAM4 channel model, the first at the given drift symbol."""
    total, guard = channel.record_layout(count, "pam4")
    if (first - guard) % channel.PAM4_BITS:
        raise ValueError("a PAM4 window starts on an even bit")
    if first - guard < 0 or first - guard + total > len(bits):
        raise ValueError("window too close to the ends of the bit record")
    extended = bits[first - guard:first - guard + total]
    config = dataclasses.replace(drift.config(drift_symbol), mode="pam4")
    clean = channel.noiseless_samples(extended, count, config)
    noise = channel.unit_noise_samples(total, count, rng)
    return converter(clean + channel.noise_sigma(config.snr_db) * noise)


def pam4_instant_table(count, config, converter, seed, memory=m.PAM4_L_MAX):
    """Table at L_p learned with known bits from a PAM4 channel held in one
    state, x0 and x1 averaged per pattern at one symbol of delay."""
    config = dataclasses.replace(config, mode="pam4")
    bits, codes = frozen_codes(count, config, converter, seed)
    pairs = float_mlse.pam4_pairs(codes.astype(np.int64) - channel.ADC_MID)
    pattern = float_mlse.pam4_pattern_indices(bits, memory, PAM4_DELAY, len(pairs))
    keep = pattern >= 0
    used = 2 ** m.pattern_width(m.MODE_PAM4, memory)
    counts = np.bincount(pattern[keep], minlength=used)
    sums = np.stack([np.bincount(pattern[keep], weights=pairs[keep, phase], minlength=used)
                     for phase in range(m.PHASES)], axis=1).round().astype(np.int64)
    full = m.reset_table(m.MODE_PAM4, memory)
    full[:used] = learn_table.table_entries(sums, counts, full[:used])
    return full
