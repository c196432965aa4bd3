#!/usr/bin/env python3
# =============================================================================
# channel.py : optical channel and ADC sample generator
# =============================================================================
#
# The chain follows the optical path model of the paper on the systolic
# fractionally spaced clustering based sequence equalizer (Section II.A,
# Description of the proposed Equalizer), moved to 49.7664 Gb/s with a
# bandwidth-limited 25G-class receiver.
#
# Sample 2k is taken at the leading boundary of symbol k, half a symbol before
# its centre, and sample 2k+1 at the centre. The centre is found after the
# group delay of the electrical filter is removed. The PMD delay is not
# removed, so it moves the eye as clock recovery would see it.
#
# The PAM4 line carries the same bit rate at half the baud. Every count of a
# PAM4 run is in bit periods, so a word is 128 bits and 256 samples in both
# modes, and PAM4 symbol m takes samples 4m (leading boundary), 4m+1, 4m+2
# (centre) and 4m+3.

import argparse
import dataclasses
import functools
import json
import math
import pathlib
import sys
import typing

import numpy as np
import scipy.fft
import scipy.signal

# =============================================================================
# Line and components
# =============================================================================

LINE_RATE_BPS          = 49.7664e9
SYMBOL_PERIOD_S        = 1.0 / LINE_RATE_BPS
WAVELENGTH_M           = 1550e-9
LIGHT_SPEED_M_S        = 299792458.0
DISPERSION_PS_NM_KM    = 17.0
EXTINCTION_RATIO_DB    = 25.0
TX_BANDWIDTH_HZ        = 37.5e9   # Gaussian drive response of the modulator
OPTICAL_FILTER_ORDER   = 3
OPTICAL_BANDWIDTH_HZ   = 80e9     # full 3 dB width
ELECTRICAL_FILTER_ORDER = 4
ELECTRICAL_BANDWIDTH_HZ = 18.75e9  # 0.75 of a 25G-class receiver's rate

FINE_SAMPLES           = 16       # simulation grid points per symbol
GUARD_SYMBOLS          = 128      # keeps the circular convolutions apart
CENTRE_PHASE           = 1        # sample 2k+1 is the symbol centre

# =============================================================================
# PAM4
# =============================================================================

PAM4_BITS              = 2        # bits, and bit periods, of one PAM4 symbol
PAM4_LEVELS            = 4
PAM4_SAMPLES           = 4        # ADC samples of one PAM4 symbol
PAM4_CENTRE_SAMPLE     = 2        # sample 4m+2 is the PAM4 symbol centre

# =============================================================================
# ADC
# =============================================================================

ADC_BITS               = 7
ADC_MAX                = 2 ** ADC_BITS - 1
ADC_MID                = 2 ** (ADC_BITS - 1)
AGC_MEAN_ABS_DEVIATION = 32.0

# =============================================================================
# Test cases
# =============================================================================

# Noise is given as the electrical SNR in dB, 20 log10 of the back-to-back
# eye amplitude (mark minus space power) over the noise standard deviation at
# the output of the electrical filter. The three levels per length put the
# float MLSE at L = 5 and its best delay near BER 1e-5, 1e-3 and 1e-2.
FIBER_LENGTHS_KM       = (12.0, 15.0)
NOISE_LEVELS           = ("clean", "mid", "dirty")
NOISE_SNR_DB = {
    12.0: {"clean": 30.0, "mid": 25.7, "dirty": 21.5},
    15.0: {"clean": 33.5, "mid": 27.5, "dirty": 22.0},
}

# Delay d of the lowest float MLSE error rate per length and memory, from
# the alignment study at the mid level
ALIGNMENT_DELAY = {
    12.0: {3: 1, 5: 2},
    15.0: {3: 1, 5: 2},
}

# First-order PMD drift used by the tracking cases. At 12 km and the mid
# level it takes a table frozen at 10 ps up to ten times its error rate at
# the 18 ps peak.
PMD_GAMMA              = 0.5
PMD_DGD_MEAN_PS        = 10.0
PMD_DGD_DEPTH_PS       = 8.0
PMD_PERIOD_SYMBOLS     = 2 ** 20

# =============================================================================
# Configuration
# =============================================================================


@dataclasses.dataclass
class ChannelConfig:
    """Settings of one channel run."""

    length_km: float = 0.0
    snr_db: float | None = None          # None gives a noiseless run
    gamma: float = 1.0                   # power in the undelayed PSP
    dgd_mean_ps: float = 0.0
    dgd_depth_ps: float = 0.0
    dgd_period_symbols: float = PMD_PERIOD_SYMBOLS
    gamma_depth: float = 0.0             # swing of gamma as a cosine
    gamma_period_symbols: float = PMD_PERIOD_SYMBOLS
    drift_symbol: int = 0                # drift time of the first kept symbol
    source: str = "prbs31"               # or "random"
    mode: str = "nrz"                    # or "pam4"


def case_config(length_km, level, pmd=False, mode="nrz"):
    """Configuration of a named test case (fiber length and noise level)."""
    config = ChannelConfig(length_km=length_km,
                           snr_db=NOISE_SNR_DB[length_km][level], mode=mode)
    if pmd:
        config.gamma = PMD_GAMMA
        config.dgd_mean_ps = PMD_DGD_MEAN_PS
        config.dgd_depth_ps = PMD_DGD_DEPTH_PS
    return config


# =============================================================================
# Bit sources
# =============================================================================

PRBS31_TAPS = (28, 31)


def prbs31(n, state):
    """PRBS31 bits, s(i) = s(i-28) xor s(i-31), x^31 + x^28 + 1.

    The first 31 bits are the given state (31 bits, not all zero, oldest
    first), so the sequence self-synchronizes from any 31 received bits."""
    state = np.asarray(state, dtype=np.uint8)
    if state.shape != (31,) or not state.any():
        raise ValueError("PRBS31 state must be 31 bits, not all zero")
    bits = np.empty(max(n, 31), dtype=np.uint8)
    bits[:31] = state
    start = 31
    while start < n:
        # 28 new bits depend only on bits that already exist
        stop = min(start + 28, n)
        count = stop - start
        bits[start:stop] = bits[start - 28:start - 28 + count] ^ bits[start - 31:start - 31 + count]
        start = stop
    return bits[:n]


def prbs31_state(rng):
    """A random nonzero 31-bit PRBS31 state from a numpy Generator."""
    while True:
        state = rng.integers(0, 2, size=31, dtype=np.uint8)
        if state.any():
            return state


def source_bits(n, source, rng):
    """Transmitted bits, PRBS31 from a seeded state or seeded random bits."""
    if source == "prbs31":
        return prbs31(n, prbs31_state(rng))
    if source == "random":
        return rng.integers(0, 2, size=n, dtype=np.uint8)
    raise ValueError(f"unknown bit source {source!r}")


# =============================================================================
# Optical path
# =============================================================================


def _frequencies(n_fine):
    return scipy.fft.fftfreq(n_fine, d=SYMBOL_PERIOD_S / FINE_SAMPLES)


def drive_waveform(bits):
    """Rectangular NRZ drive on the fine grid, symbol k centred on point
    FINE_SAMPLES*k + FINE_SAMPLES/2 (half weight on the boundary points)."""
    level = bits.astype(np.float64)
    drive = np.repeat(level, FINE_SAMPLES)
    drive[::FINE_SAMPLES] = 0.5 * (level + np.roll(level, 1))
    return drive


def _drive_response(frequency):
    return np.exp(-0.5 * math.log(2.0) * (frequency / TX_BANDWIDTH_HZ) ** 2)


def _fiber_response(frequency, length_km):
    omega = 2.0 * math.pi * frequency
    dispersion = DISPERSION_PS_NM_KM * 1e-6           # s/m^2
    beta2 = -dispersion * WAVELENGTH_M ** 2 / (2.0 * math.pi * LIGHT_SPEED_M_S)
    phase = 0.5 * beta2 * length_km * 1e3 * omega ** 2
    half_width = 0.5 * OPTICAL_BANDWIDTH_HZ
    amplitude = np.exp(-0.5 * math.log(2.0) * (frequency / half_width) ** (2 * OPTICAL_FILTER_ORDER))
    return amplitude * np.exp(1j * phase)


def modulate(bits):
    """Chirp-free external modulator field for the extended bit record."""
    frequency = _frequencies(len(bits) * FINE_SAMPLES)
    drive = scipy.fft.ifft(scipy.fft.fft(drive_waveform(bits), workers=-1) * _drive_response(frequency),
                           workers=-1).real
    space = 10.0 ** (-EXTINCTION_RATIO_DB / 20.0)
    return space + (1.0 - space) * drive


def fiber_and_filter(field, length_km):
    """Chromatic dispersion and the Gaussian optical filter on the field."""
    frequency = _frequencies(len(field))
    return scipy.fft.ifft(scipy.fft.fft(field, workers=-1) * _fiber_response(frequency, length_km),
                          workers=-1)


def received_field(bits, length_km):
    """modulate() then fiber_and_filter(), with one real and one complex FFT."""
    n_fine = len(bits) * FINE_SAMPLES
    frequency = _frequencies(n_fine)
    half = scipy.fft.rfft(drive_waveform(bits), workers=-1)
    spectrum = np.empty(n_fine, dtype=np.complex128)
    spectrum[:len(half)] = half
    # negative frequencies of a real drive are the conjugate mirror
    mirror = n_fine - len(half)
    spectrum[len(half):] = np.conj(half[1:mirror + 1][::-1])
    space = 10.0 ** (-EXTINCTION_RATIO_DB / 20.0)
    spectrum *= (1.0 - space) * _drive_response(frequency)
    spectrum[0] += space * n_fine
    spectrum *= _fiber_response(frequency, length_km)
    return scipy.fft.ifft(spectrum, overwrite_x=True, workers=-1)


def pam4_values(bits):
    """Value v = 2 b(2m+1) + b(2m) of each PAM4 symbol of an even bit record."""
    bits = np.asarray(bits, dtype=np.int64)
    if len(bits) % PAM4_BITS:
        raise ValueError("a PAM4 record needs an even number of bits")
    return 2 * bits[1::2] + bits[0::2]


def pam4_levels(bits):
    """Gray level g = v xor (v >> 1) of each PAM4 symbol, 0 the lowest power."""
    values = pam4_values(bits)
    return values ^ (values >> 1)


def pam4_bits(levels):
    """Bits of PAM4 levels, the inverse of pam4_levels()."""
    levels = np.asarray(levels, dtype=np.int64)
    values = levels ^ (levels >> 1)
    bits = np.empty(2 * len(levels), dtype=np.uint8)
    bits[0::2] = values & 1
    bits[1::2] = values >> 1
    return bits


def pam4_power(levels):
    """Settled optical power of each level, equally spaced from the
    extinction floor to 1."""
    floor = 10.0 ** (-EXTINCTION_RATIO_DB / 10.0)
    return floor + (1.0 - floor) * np.asarray(levels, dtype=np.float64) / (PAM4_LEVELS - 1)


def received_pam4_field(bits, length_km):
    """PAM4 field after the modulator, fiber and optical filter.

    The modulator drives the field to the square root of each level's power
    through the same Gaussian drive response as NRZ, so long runs settle on
    equally spaced powers."""
    amplitude = np.sqrt(pam4_power(pam4_levels(bits)))
    drive = drive_waveform(np.repeat(amplitude, PAM4_BITS))
    frequency = _frequencies(len(drive))
    spectrum = scipy.fft.fft(drive, workers=-1)
    spectrum *= _drive_response(frequency) * _fiber_response(frequency, length_km)
    return scipy.fft.ifft(spectrum, overwrite_x=True, workers=-1)


def drift_symbols(n_fine, first_fine, config):
    """Drift time in symbols at each fine grid point."""
    symbol = (np.arange(n_fine) - first_fine) / FINE_SAMPLES
    if config.drift_symbol:
        symbol += config.drift_symbol
    return symbol


def dgd_profile(n_fine, first_fine, config):
    """Differential group delay in seconds at each fine grid point."""
    if config.dgd_depth_ps == 0.0:
        return np.full(n_fine, config.dgd_mean_ps * 1e-12)
    symbol = drift_symbols(n_fine, first_fine, config)
    swing = np.sin(2.0 * math.pi * symbol / config.dgd_period_symbols)
    return (config.dgd_mean_ps + config.dgd_depth_ps * swing) * 1e-12


def gamma_profile(n_fine, first_fine, config):
    """Power in the undelayed PSP at each fine grid point, clipped to 0..1."""
    symbol = drift_symbols(n_fine, first_fine, config)
    swing = np.cos(2.0 * math.pi * symbol / config.gamma_period_symbols)
    return np.clip(config.gamma + config.gamma_depth * swing, 0.0, 1.0)


def delayed(power, delay_s):
    """power(t - delay) by cubic Lagrange interpolation on the fine grid."""
    position = np.arange(len(power)) - delay_s * FINE_SAMPLES / SYMBOL_PERIOD_S
    base = np.floor(position).astype(np.int64)
    mu = position - base
    n = len(power)
    p0 = power[(base - 1) % n]
    p1 = power[base % n]
    p2 = power[(base + 1) % n]
    p3 = power[(base + 2) % n]
    return (p0 * (-mu * (mu - 1.0) * (mu - 2.0) / 6.0)
            + p1 * ((mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0)
            + p2 * (-(mu + 1.0) * mu * (mu - 2.0) / 2.0)
            + p3 * ((mu + 1.0) * mu * (mu - 1.0) / 6.0))


def detect(field, first_fine, config):
    """Square-law detection of both principal states of polarization."""
    power = np.abs(field) ** 2
    if config.gamma_depth != 0.0:
        gamma = gamma_profile(len(power), first_fine, config)
    elif config.gamma >= 1.0:
        return power
    else:
        gamma = config.gamma
    delay = dgd_profile(len(power), first_fine, config)
    return gamma * power + (1.0 - gamma) * delayed(power, delay)


# =============================================================================
# Receiver
# =============================================================================


@functools.lru_cache(maxsize=4)
def electrical_response(n_fine):
    """Fourth-order Bessel response on the rfft grid, group delay removed."""
    frequency = scipy.fft.rfftfreq(n_fine, d=SYMBOL_PERIOD_S / FINE_SAMPLES)
    omega_cut = 2.0 * math.pi * ELECTRICAL_BANDWIDTH_HZ
    numerator, denominator = scipy.signal.bessel(ELECTRICAL_FILTER_ORDER, omega_cut,
                                                 btype="low", analog=True, norm="mag")
    omega = 2.0 * math.pi * frequency
    _, response = scipy.signal.freqs(numerator, denominator, worN=omega)
    group_delay = denominator[-2] / denominator[-1]
    response = response * np.exp(1j * omega * group_delay)
    response.flags.writeable = False
    return response


def electrical_filter(signal):
    """Bessel filter of a real fine-grid signal."""
    response = electrical_response(len(signal))
    return scipy.fft.irfft(scipy.fft.rfft(signal, workers=-1) * response,
                           n=len(signal), workers=-1)


def sample_points(n_symbols, first_symbol):
    """Fine grid indices of samples 2k (leading boundary) and 2k+1 (centre)."""
    boundary = (np.arange(n_symbols) + first_symbol) * FINE_SAMPLES
    return np.stack([boundary, boundary + FINE_SAMPLES // 2], axis=1).reshape(-1)


def eye_amplitude():
    """Back-to-back mark minus space power, the reference of the SNR. In
    PAM4 it spans the outer levels, so each of the three eyes is a third."""
    return 1.0 - 10.0 ** (-EXTINCTION_RATIO_DB / 10.0)


def record_layout(n_symbols, mode="nrz"):
    """Extended record length and the index of its first kept symbol. A
    PAM4 record is counted in bits and holds whole PAM4 symbols."""
    total = scipy.fft.next_fast_len(n_symbols + 2 * GUARD_SYMBOLS)
    if mode == "pam4":
        if n_symbols % PAM4_BITS:
            raise ValueError("a PAM4 record needs an even number of bits")
        while total % PAM4_BITS:
            total = scipy.fft.next_fast_len(total + 1)
    return total, GUARD_SYMBOLS


def noiseless_samples(bits_extended, n_symbols, config):
    """Detected and filtered signal at the 2n sample points, without noise."""
    first = GUARD_SYMBOLS
    if config.mode == "pam4":
        field = received_pam4_field(bits_extended, config.length_km)
    else:
        field = received_field(bits_extended, config.length_km)
    power = detect(field, first * FINE_SAMPLES, config)
    del field
    filtered = electrical_filter(power)
    return filtered[sample_points(n_symbols, first)]


def unit_noise_samples(total_symbols, n_symbols, rng):
    """Electrical noise at the 2n sample points, unit standard deviation
    after the Bessel filter."""
    n_fine = total_symbols * FINE_SAMPLES
    response = electrical_response(n_fine)
    power_gain = np.abs(response) ** 2
    # mean |H|^2 over the full two-sided grid
    mean_gain = (2.0 * power_gain.sum() - power_gain[0]
                 - (power_gain[-1] if n_fine % 2 == 0 else 0.0)) / n_fine
    white = rng.standard_normal(n_fine) / math.sqrt(mean_gain)
    filtered = scipy.fft.irfft(scipy.fft.rfft(white, workers=-1) * response,
                               n=n_fine, workers=-1)
    return filtered[sample_points(n_symbols, GUARD_SYMBOLS)]


def noise_sigma(snr_db):
    """Noise standard deviation for an electrical SNR in dB."""
    return eye_amplitude() * 10.0 ** (-snr_db / 20.0)


def agc_adc(analog):
    """AGC to mid-scale with mean absolute deviation of 32 codes, then a
    7-bit offset-binary ADC (round half up, clip to 0..127)."""
    centred = analog - analog.mean()
    gain = AGC_MEAN_ABS_DEVIATION / np.abs(centred).mean()
    codes = np.floor(ADC_MID + gain * centred + 0.5)
    return np.clip(codes, 0, ADC_MAX).astype(np.uint8)


# =============================================================================
# Top level
# =============================================================================


def _generators(seed):
    bit_seed, noise_seed = np.random.SeedSequence(seed).spawn(2)
    return np.random.default_rng(bit_seed), np.random.default_rng(noise_seed)


def simulate_analog(n_symbols, config, seed, snr_list=None):
    """Bits and unquantized samples of one run.

    Returns (bits[n], analog[2n]) for config.snr_db, or, with snr_list,
    (bits, [analog for each SNR]) sharing one noise realization."""
    bit_rng, noise_rng = _generators(seed)
    total, first = record_layout(n_symbols, config.mode)
    bits_extended = source_bits(total, config.source, bit_rng)
    bits = bits_extended[first:first + n_symbols].copy()
    clean = noiseless_samples(bits_extended, n_symbols, config)

    levels = [config.snr_db] if snr_list is None else list(snr_list)
    noise = None
    if any(level is not None for level in levels):
        noise = unit_noise_samples(total, n_symbols, noise_rng)
    analog = [clean if level is None else clean + noise_sigma(level) * noise
              for level in levels]
    return bits, (analog[0] if snr_list is None else analog)


def simulate(n_symbols, config, seed):
    """Bits and ADC codes of one run: (bits[n], adc_codes[2n]).

    Samples 2k and 2k+1 belong to symbol k, codes are offset binary."""
    bits, analog = simulate_analog(n_symbols, config, seed)
    return bits, agc_adc(analog)


# =============================================================================
# Burst source
# =============================================================================

WORD_SYMBOLS           = 128
DARK_POWER             = 0.0      # optical power of the guard, no light
NOMINAL_DB             = -3.0     # nominal burst level against the continuous loading
PREAMBLE_SYMBOLS       = 128      # preamble period in bit periods, one word
FRONT_END_SYMBOLS      = 2 ** 16  # record that sets a transmitter's front end
FRONT_END_SEED         = 1


def de_bruijn(alphabet, order):
    """Lexicographically least de Bruijn sequence B(alphabet, order)."""
    word = [0] * (order + 1)
    sequence = []

    def extend(t, p):
        if t > order:
            if order % p == 0:
                sequence.extend(word[1:p + 1])
            return
        word[t] = word[t - p]
        extend(t + 1, p)
        for value in range(word[t - p] + 1, alphabet):
            word[t] = value
            extend(t + 1, t)

    extend(1, 1)
    return np.array(sequence, dtype=np.int64)


@functools.lru_cache(maxsize=2)
def _preamble(mode):
    if mode == "pam4":
        bits = pam4_bits(de_bruijn(PAM4_LEVELS, 3))
    else:
        bits = de_bruijn(2, 7).astype(np.uint8)
    if len(bits) != PREAMBLE_SYMBOLS:
        raise ValueError("preamble period differs from PREAMBLE_SYMBOLS")
    bits.flags.writeable = False
    return bits


def preamble_bits(mode, count, phase=0):
    """count bits of the mode's periodic preamble from its bit phase. NRZ
    sends B(2, 7) and PAM4 B(4, 3) over the Gray levels, so one period
    holds every pattern of L = 5 or L_p = 2 once."""
    period = _preamble(mode)
    return period[(np.arange(count) + phase) % PREAMBLE_SYMBOLS].astype(np.uint8)


@dataclasses.dataclass
class Transmitter:
    """One upstream transmitter as the receiver sees it. Gain scales the
    signal about its own mean after the nominal AGC, and offset moves it, in
    ADC codes. memory is the L of its profile, in the mode's own symbols."""

    length_km: float = 0.0
    mode: str = "nrz"
    memory: int = 5
    gain_db: float = 0.0
    offset: float = 0.0
    snr_db: float | None = None


@dataclasses.dataclass
class Burst:
    """One burst of a schedule. start is the first lit symbol of the flagged
    word and end the lit symbols of the last word, in bit periods, so a
    burst may begin and end inside words. gain_db and offset of None take
    the transmitter's."""

    transmitter: int
    words: int
    gain_db: float | None = None
    offset: float | None = None
    start: int = 0
    end: int | None = None


class Transform(typing.NamedTuple):
    """Receiver transform of a burst at gain 0 and offset 0: its codes are
    ADC_MID + scale (analog - centre), and noise is the noise in codes."""

    centre: float
    scale: float
    noise: float


@dataclasses.dataclass
class BurstStream:
    """Words of a burst sequence under continuous input, word 0 first."""

    codes: np.ndarray          # (words, 2 symbols) ADC codes
    los: np.ndarray            # (words,) LOS flag
    burst: np.ndarray          # (words,) burst flag, the first word of a burst
    transmitter: np.ndarray    # (words,) transmitter index, -1 in the guard
    bits: np.ndarray           # (words, symbols) transmitted bits, 0 in the guard
    preamble: np.ndarray       # (words,) word of a preamble
    starts: list               # first word of each burst
    sources: list              # transmitter of each burst
    bursts: list = dataclasses.field(default_factory=list)   # Burst of each burst, resolved
    lit: np.ndarray | None = None   # (words, symbols) symbol carries light

    def announcements(self, lead):
        """(word index, transmitter) of each burst's announcement, lead words
        before its flagged word but never before the word after the previous
        flagged word, where it would name the previous burst. With one word
        a cycle the index is the cycle offset from word 0, and may be
        negative."""
        result = []
        previous = None
        for start, source in zip(self.starts, self.sources):
            index = start - lead if previous is None else max(start - lead, previous + 1)
            result.append((index, source))
            previous = start
        return result


def burst_samples(n_symbols, transmitter, seed):
    """Bits, ADC codes and the receiver transform of one burst. The nominal
    AGC takes the burst to a mean absolute deviation of 32 codes about
    mid-scale, then the transmitter's residual gain and offset apply."""
    config = ChannelConfig(length_km=transmitter.length_km, snr_db=transmitter.snr_db,
                           mode=transmitter.mode)
    bits, analog = simulate_analog(n_symbols, config, seed)
    codes, transform = burst_codes(analog, transmitter)
    return bits, codes, transform


def burst_codes(analog, transmitter):
    """ADC codes of a burst's samples and the receiver transform, as
    burst_samples applies them."""
    centre = analog.mean()
    scale = AGC_MEAN_ABS_DEVIATION / np.abs(analog - centre).mean()
    gain = 10.0 ** (transmitter.gain_db / 20.0)
    value = ADC_MID + gain * scale * (analog - centre) + transmitter.offset
    codes = np.clip(np.floor(value + 0.5), 0, ADC_MAX).astype(np.uint8)
    noise = 0.0 if transmitter.snr_db is None else scale * noise_sigma(transmitter.snr_db)
    return codes, (centre, scale, noise)


def guard_samples(n_samples, transform, rng):
    """Codes of a dark receiver: zero power through the last burst's
    transform plus its noise."""
    centre, scale, noise = transform
    level = ADC_MID + scale * (DARK_POWER - centre)
    value = level + noise * rng.standard_normal(n_samples)
    return np.clip(np.floor(value + 0.5), 0, ADC_MAX).astype(np.uint8)


@functools.lru_cache(maxsize=16)
def _front_end(length_km, mode, snr_db, nominal_db):
    config = ChannelConfig(length_km=length_km, snr_db=snr_db, source="random", mode=mode)
    _, analog = simulate_analog(FRONT_END_SYMBOLS, config, FRONT_END_SEED)
    centre = float(analog.mean())
    level = 10.0 ** (nominal_db / 20.0)
    scale = level * AGC_MEAN_ABS_DEVIATION / float(np.abs(analog - centre).mean())
    noise = 0.0 if snr_db is None else scale * noise_sigma(snr_db)
    return Transform(centre, scale, noise)


def front_end(transmitter, nominal_db=NOMINAL_DB):
    """Transform of a burst-mode front end set once for a transmitter's
    channel, so that its bursts at gain 0 sit nominal_db below the
    continuous loading whatever their data."""
    return _front_end(transmitter.length_km, transmitter.mode, transmitter.snr_db, nominal_db)


def level_codes(analog, transform, gain_db=0.0, offset=0.0):
    """ADC codes of samples through a transform, with a burst's gain in dB
    about the transform's centre and its offset in codes."""
    gain = 10.0 ** (gain_db / 20.0)
    value = ADC_MID + gain * transform.scale * (analog - transform.centre) + offset
    return np.clip(np.floor(value + 0.5), 0, ADC_MAX).astype(np.uint8)


def burst_bits(mode, words, start=0, end=None, preamble_words=0, rng=None,
               word_symbols=WORD_SYMBOLS):
    """Bits and lit symbols of one burst's words. The symbols before start
    in the first word and from end in the last are dark. The preamble runs
    from the first lit symbol to the end of word preamble_words - 1, and
    PRBS31 from a state drawn from rng follows."""
    end = word_symbols if end is None else end
    total = words * word_symbols
    first, last = start, (words - 1) * word_symbols + end
    if words < 1 or not 0 <= start < word_symbols or not 0 < end <= word_symbols or first >= last:
        raise ValueError("a burst needs lit symbols inside its words")
    if mode == "pam4" and (start % PAM4_BITS or end % PAM4_BITS):
        raise ValueError("a PAM4 burst starts and ends on whole PAM4 symbols")
    lit = np.zeros(total, dtype=bool)
    lit[first:last] = True
    bits = np.zeros(total, dtype=np.uint8)
    split = min(max(preamble_words * word_symbols, first), last)
    bits[first:split] = preamble_bits(mode, split - first)
    if last > split:
        rng = np.random.default_rng() if rng is None else rng
        bits[split:last] = prbs31(last - split, prbs31_state(rng))
    return bits, lit


def modulator_field(bits, mode="nrz"):
    """Field leaving the modulator on the fine grid, before the fibre."""
    if mode != "pam4":
        return modulate(bits)
    amplitude = np.sqrt(pam4_power(pam4_levels(bits)))
    drive = drive_waveform(np.repeat(amplitude, PAM4_BITS))
    spectrum = scipy.fft.fft(drive, workers=-1) * _drive_response(_frequencies(len(drive)))
    return scipy.fft.ifft(spectrum, overwrite_x=True, workers=-1).real


def lit_analog(bits, lit, transmitter, rng):
    """Unquantized samples (2 a bit period) of a burst's words whose dark
    symbols carry no light. The laser is switched at the symbol boundary and
    the fibre and filters shape the edge. Noise is drawn from rng."""
    count = len(bits)
    config = ChannelConfig(length_km=transmitter.length_km, snr_db=transmitter.snr_db,
                           mode=transmitter.mode)
    total, first = record_layout(count, config.mode)
    extended = np.zeros(total, dtype=np.uint8)
    extended[first:first + count] = bits
    light = np.zeros(total)
    light[first:first + count] = lit
    field = modulator_field(extended, config.mode) * np.repeat(light, FINE_SAMPLES)
    field = fiber_and_filter(field, config.length_km)
    power = detect(field, first * FINE_SAMPLES, config)
    del field
    clean = electrical_filter(power)[sample_points(count, first)]
    if config.snr_db is None:
        return clean
    return clean + noise_sigma(config.snr_db) * unit_noise_samples(total, count, rng)


def own_transform(analog, lit, transmitter):
    """Transform that takes a burst's own lit samples to the continuous
    loading about their mean."""
    samples = analog[np.repeat(lit, 2)]
    centre = float(samples.mean())
    scale = AGC_MEAN_ABS_DEVIATION / float(np.abs(samples - centre).mean())
    noise = 0.0 if transmitter.snr_db is None else scale * noise_sigma(transmitter.snr_db)
    return Transform(centre, scale, noise)


def resolve_burst(entry, transmitters, word_symbols=WORD_SYMBOLS):
    """Burst record of a schedule entry, gain, offset and end filled in."""
    burst = entry if isinstance(entry, Burst) else Burst(*entry)
    source = transmitters[burst.transmitter]
    return dataclasses.replace(burst,
                               gain_db=source.gain_db if burst.gain_db is None else burst.gain_db,
                               offset=source.offset if burst.offset is None else burst.offset,
                               end=word_symbols if burst.end is None else burst.end)


def burst_stream(transmitters, schedule, guard_words=4, preamble_words=4, seed=1,
                 word_symbols=WORD_SYMBOLS, lead_guard=True, preamble=False, nominal_db=None):
    """A burst sequence: schedule holds Burst records or (transmitter
    index, burst length in words) pairs. Every burst is PRBS31 from its own
    seeded state, and its first preamble_words words are flagged as
    preamble. With preamble set those words carry the mode's preamble from
    the burst's first lit symbol. guard_words (an int or one per burst) dark
    words flagged LOS precede each burst when lead_guard is set, and always
    follow the last one.

    With nominal_db of None every burst is scaled by its own samples to the
    continuous loading. Otherwise the front end of each transmitter is set
    once, nominal_db below the continuous loading, and each burst's gain and
    offset apply about it."""
    bursts = [resolve_burst(entry, transmitters, word_symbols) for entry in schedule]
    if min((burst.words for burst in bursts), default=1) < 1:
        raise ValueError("a burst needs at least one word")
    guards = list(guard_words) if np.ndim(guard_words) else [guard_words] * len(bursts)
    if len(guards) != len(bursts):
        raise ValueError("one guard length per burst")
    seeds = np.random.SeedSequence(seed).spawn(len(bursts) + 1)
    guard_rng = np.random.default_rng(seeds[-1])
    samples = 2 * word_symbols

    records = []
    for index, burst in enumerate(bursts):
        burst_seed = int(seeds[index].generate_state(1)[0])
        source = transmitters[burst.transmitter]
        levelled = dataclasses.replace(source, gain_db=burst.gain_db, offset=burst.offset)
        whole = burst.start == 0 and burst.end == word_symbols
        if whole and not preamble and nominal_db is None:
            bits, codes, transform = burst_samples(burst.words * word_symbols, levelled, burst_seed)
            lit = np.ones(len(bits), dtype=bool)
        else:
            bit_rng, noise_rng = _generators(burst_seed)
            bits, lit = burst_bits(source.mode, burst.words, burst.start, burst.end,
                                   preamble_words if preamble else 0, bit_rng, word_symbols)
            analog = lit_analog(bits, lit, source, noise_rng)
            if nominal_db is None:
                transform = own_transform(analog, lit, source)
            else:
                transform = front_end(source, nominal_db)
            codes = level_codes(analog, transform, burst.gain_db, burst.offset)
        records.append((burst, bits, lit, codes, transform))

    code_parts, bit_parts, lit_parts, los, flag, source, marked = [], [], [], [], [], [], []
    starts, sources = [], []

    def guard(count, transform):
        code_parts.append(guard_samples(count * samples, transform, guard_rng))
        bit_parts.append(np.zeros(count * word_symbols, dtype=np.uint8))
        lit_parts.append(np.zeros(count * word_symbols, dtype=bool))
        los.extend([True] * count)
        flag.extend([False] * count)
        source.extend([-1] * count)
        marked.extend([False] * count)

    # the first guard takes the first burst's receiver setting
    position = 0
    transform = records[0][4] if records else None
    for index, (burst, bits, lit, codes, burst_transform) in enumerate(records):
        count = guards[index] if (lead_guard or index) else 0
        if count:
            guard(count, transform)
            position += count
        starts.append(position)
        sources.append(burst.transmitter)
        code_parts.append(codes)
        bit_parts.append(bits)
        lit_parts.append(lit)
        los.extend([False] * burst.words)
        flag.extend([True] + [False] * (burst.words - 1))
        source.extend([burst.transmitter] * burst.words)
        marked.extend(k < preamble_words for k in range(burst.words))
        position += burst.words
        transform = burst_transform
    if records:
        guard(guards[-1], transform)

    def joined(parts, dtype):
        return np.concatenate(parts) if parts else np.zeros(0, dtype=dtype)

    return BurstStream(joined(code_parts, np.uint8).reshape(-1, samples),
                       np.array(los, dtype=bool), np.array(flag, dtype=bool),
                       np.array(source, dtype=np.int64),
                       joined(bit_parts, np.uint8).reshape(-1, word_symbols),
                       np.array(marked, dtype=bool), starts, sources, bursts,
                       joined(lit_parts, bool).reshape(-1, word_symbols))


# =============================================================================
# Sample files
# =============================================================================


def write_case(folder, name, bits, codes, meta):
    """Write NAME_adc.hex (one code a line), NAME_bits.txt (one bit a line)
    and NAME.json (settings) into folder."""
    folder = pathlib.Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    with open(folder / f"{name}_adc.hex", "w") as handle:
        handle.write("\n".join(f"{code:02x}" for code in codes.tolist()))
        handle.write("\n")
    with open(folder / f"{name}_bits.txt", "w") as handle:
        handle.write("\n".join(str(bit) for bit in bits.tolist()))
        handle.write("\n")
    with open(folder / f"{name}.json", "w") as handle:
        json.dump(meta, handle, indent=2, sort_keys=True)
        handle.write("\n")


def _case_name(length_km, level, pmd, mode="nrz"):
    prefix = "pam4_" if mode == "pam4" else ""
    return prefix + f"len{length_km:g}km_{level}" + ("_pmd" if pmd else "")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write channel sample files.")
    parser.add_argument("folder", help="output folder")
    parser.add_argument("--symbols", type=int, default=2 ** 17)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--source", choices=("prbs31", "random"), default="prbs31")
    parser.add_argument("--mode", choices=("nrz", "pam4"), default="nrz",
                        help="line code; PAM4 counts --symbols in bits")
    parser.add_argument("--cases", action="store_true",
                        help="write every named length and noise level")
    parser.add_argument("--pmd", action="store_true",
                        help="add the named PMD drift to the named cases")
    parser.add_argument("--name", default="channel")
    parser.add_argument("--length-km", type=float, default=FIBER_LENGTHS_KM[0])
    parser.add_argument("--snr-db", type=float, default=None)
    parser.add_argument("--gamma", type=float, default=1.0)
    parser.add_argument("--dgd-mean-ps", type=float, default=0.0)
    parser.add_argument("--dgd-depth-ps", type=float, default=0.0)
    parser.add_argument("--dgd-period-symbols", type=float, default=PMD_PERIOD_SYMBOLS)
    parser.add_argument("--gamma-depth", type=float, default=0.0)
    parser.add_argument("--gamma-period-symbols", type=float, default=PMD_PERIOD_SYMBOLS)
    args = parser.parse_args(argv)

    runs = []
    if args.cases:
        for length_km in FIBER_LENGTHS_KM:
            for level in NOISE_LEVELS:
                config = case_config(length_km, level, pmd=args.pmd, mode=args.mode)
                config.source = args.source
                runs.append((_case_name(length_km, level, args.pmd, args.mode), config))
    else:
        config = ChannelConfig(length_km=args.length_km, snr_db=args.snr_db,
                               gamma=args.gamma, dgd_mean_ps=args.dgd_mean_ps,
                               dgd_depth_ps=args.dgd_depth_ps,
                               dgd_period_symbols=args.dgd_period_symbols,
                               gamma_depth=args.gamma_depth,
                               gamma_period_symbols=args.gamma_period_symbols,
                               source=args.source, mode=args.mode)
        runs.append((args.name, config))

    for name, config in runs:
        bits, codes = simulate(args.symbols, config, args.seed)
        settings = dataclasses.asdict(config)
        # drift fields at their defaults stay out, so older files read the same
        for field in ("gamma_depth", "gamma_period_symbols", "drift_symbol", "mode"):
            if settings[field] == getattr(ChannelConfig, field):
                del settings[field]
        meta = dict(settings, symbols=args.symbols, seed=args.seed,
                    line_rate_bps=LINE_RATE_BPS, sample_order="2k leading boundary, 2k+1 centre",
                    adc="offset binary, 64 = zero")
        if config.mode == "pam4":
            meta["sample_order"] = "4m leading boundary, 4m+2 centre of PAM4 symbol m"
            meta["symbol_rate_baud"] = LINE_RATE_BPS / PAM4_BITS
        write_case(args.folder, name, bits, codes, meta)
        print(f"{name}: {args.symbols} symbols written to {args.folder}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
