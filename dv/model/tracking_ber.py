#!/usr/bin/env python3
# =============================================================================
# tracking_ber.py : error rate under slow and fast PMD drift
# =============================================================================

import argparse
import dataclasses
import functools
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

import channel  # noqa: E402
import drift  # noqa: E402
import eru_model as m  # noqa: E402
import gen_cases as g  # noqa: E402

LENGTH_KM       = 12.0
LEVEL           = "mid"
DELAY           = drift.DELAY
PERIODS         = (2 ** 20, 2 ** 23, 2 ** 26)
CHECKPOINTS     = 64
WINDOW_WORDS    = 128
INSTANT_SYMBOLS = 2 ** 16
SETTLE_SYMBOLS  = 2 ** 15
SHIFT           = m.FIELDS[m.ADDR_TRACK_CTRL]["track_shift"].reset
INTERVAL        = m.FIELDS[m.ADDR_TRACK_CTRL]["track_interval"].reset
SWEEP_SHIFTS    = (4, 5, 6, 7, 8, 9)
SWEEP_INTERVALS = (64, 256, 1024, 4096)
CHECK_PERIOD    = 2 ** 20
HELD_SYMBOLS    = 2 ** 24
PAM4_MEMORY     = 2
TAP_CHECK_BITS  = 6000
TAP_CHECK_DRIFT = 2 ** 13
TAP_TOLERANCE   = 1e-3      # of the eye, the model tests' bound on the NRZ taps

# The tracked table must be no worse than the frozen one in every quarter of
# these periods. At 2^20 the tracker lags the drift, and with the channel held
# it only adds the noise of its average, so those rows are reported alone.
JUDGED_PERIODS  = (2 ** 23, 2 ** 26)

# =============================================================================
# Line codes
# =============================================================================


@dataclasses.dataclass(frozen=True)
class LineCode:
    """Mode of the study's words and L in the mode's own symbols."""

    name: str
    mode: int
    memory: int

    @property
    def pam4(self):
        return self.mode == m.MODE_PAM4

    @property
    def width(self):
        return m.pattern_width(self.mode, self.memory)

    @property
    def memory_label(self):
        return f"L_p = {self.memory}" if self.pam4 else f"L = {self.memory}"

    @property
    def line_code(self):
        return "pam4" if self.pam4 else "nrz"


CODES = {"nrz":  LineCode("NRZ", m.MODE_NRZ, m.L_MAX),
         "pam4": LineCode("PAM4", m.MODE_PAM4, PAM4_MEMORY)}

# =============================================================================
# Drifting line
# =============================================================================


@dataclasses.dataclass
class Setup:
    code: LineCode
    drift: drift.Drift
    converter: drift.Converter
    start: np.ndarray           # table learned at drift symbol 0
    instant: list               # table learned at each checkpoint's state


def checkpoint_words(words):
    """First word of each checkpoint window, windows centred in equal
    spans."""
    span = words / CHECKPOINTS
    return [int((index + 0.5) * span) - WINDOW_WORDS // 2 for index in range(CHECKPOINTS)]


def window_centre(index):
    """Fraction of the period at the centre of checkpoint window index."""
    return (index + 0.5) / CHECKPOINTS


def make_setup(period, seed, pool=None, code=CODES["nrz"]):
    """Converter, start table and instant tables. The drift state at each
    checkpoint is the same fraction of every period, so the instant tables
    serve every period."""
    snr_db = channel.NOISE_SNR_DB[LENGTH_KM][LEVEL]
    line = (drift.Pam4Drift if code.pam4 else drift.Drift)(LENGTH_KM, snr_db, period)
    _, analog = channel.simulate_analog(SETTLE_SYMBOLS, dataclasses.replace(line.frozen(0), source="random"),
                                        seed)
    converter = drift.Converter.settle(analog)
    states = [line.frozen(0)] + [line.frozen(window_centre(index) * period) for index in range(CHECKPOINTS)]
    jobs = [(INSTANT_SYMBOLS, state, converter, seed + 1 + index) for index, state in enumerate(states)]
    learn = drift.instant_table
    if code.pam4:
        learn = functools.partial(drift.pam4_instant_table, memory=code.memory)
    tables = pool.starmap(learn, jobs) if pool else [learn(*job) for job in jobs]
    return Setup(code, line, converter, tables[0], tables[1:])


def tap_bits(words, code):
    """First bit of each word's tap symbol from the first bit of the run. The
    tap advances one symbol a word, two bits in PAM4."""
    index = np.arange(words)
    if code.pam4:
        return index * m.SYMBOLS + channel.PAM4_BITS * ((index + drift.TAP_OFFSET) % m.PAM4_SYMBOLS)
    return index * m.SYMBOLS + (index + drift.TAP_OFFSET) % m.SYMBOLS


def tap_error(code, seed):
    """Largest error of the tap samples against the full waveform of a fast
    drifting record, as a fraction of the eye."""
    line = (drift.Pam4Drift if code.pam4 else drift.Drift)(LENGTH_KM, None, TAP_CHECK_DRIFT)
    total, guard = channel.record_layout(TAP_CHECK_BITS, code.line_code)
    bits = channel.prbs31(total, channel.prbs31_state(np.random.default_rng(seed)))
    full = channel.noiseless_samples(bits, TAP_CHECK_BITS, line.config(0)).reshape(-1, m.PHASES)
    first = np.arange(64, TAP_CHECK_BITS - 64, 10)
    taps = drift.TapChannel(LENGTH_KM, line.dgd_mean_ps + line.dgd_depth_ps)
    if code.pam4:
        positions = first[:, None] + np.arange(channel.PAM4_BITS)
        dgd, gamma = line.state(positions)
        sparse = drift.pam4_tap_samples(taps, bits, first + guard, dgd, gamma)
        expected = full[positions, 0]
    else:
        # the state between the two samples, half a bit apart
        dgd, gamma = line.state(first + 0.25)
        sparse = taps.samples(bits, first + guard, dgd, gamma)
        expected = full[first]
    return float(np.abs(sparse - expected).max() / channel.eye_amplitude())


def line_bits(words, seed):
    """PRBS31 line with a margin on both sides of the run's words."""
    rng = np.random.default_rng(seed)
    margin = 4 * channel.GUARD_SYMBOLS
    return channel.prbs31(words * m.SYMBOLS + 2 * margin, channel.prbs31_state(rng)), margin


# =============================================================================
# Decoding at checkpoints
# =============================================================================


def window_errors(bits, margin, first_word, codes, tables, table_of_word, code=CODES["nrz"]):
    """Errors and bits of the inner words of one window decoded from its
    codes, word w with tables[table_of_word[w]]."""
    count = len(codes) // m.SAMPLES
    symbols = drift.signed_samples(codes).reshape(count, m.SYMBOLS, m.PHASES)
    present = np.ones(count, dtype=bool)
    predecessor, successor = present.copy(), present.copy()
    predecessor[0] = successor[-1] = False
    spans = m.word_spans(symbols, predecessor, successor)
    decisions = np.empty((count, m.SYMBOLS), dtype=np.uint8)
    table_of_word = np.asarray(table_of_word)
    for index in np.unique(table_of_word):
        rows = np.flatnonzero(table_of_word == index)
        decisions[rows] = m.decode_spans(spans[rows], tables[index], code.memory, mode=code.mode)
    first = margin + (first_word + 1) * m.SYMBOLS + DELAY
    inner = decisions[1:-1].reshape(-1)
    expected = bits[first:first + len(inner)]
    return int(np.count_nonzero(inner != expected)), len(inner)


def period_study(period, setup, seed, settings, held=False):
    """BER of the start table, the tracker at each (SHIFT, INTERVAL) and the
    instant table over one drift period, or over as many symbols with the
    channel held at the start state."""
    words = period // m.SYMBOLS
    bits, margin = line_bits(words, seed)
    rng = np.random.default_rng(seed + 1)
    line = dataclasses.replace(setup.drift, period=period)
    instants = setup.instant
    if held:
        line = held_drift(line)
        instants = [setup.start] * CHECKPOINTS

    # one tap a word, decisions from the line
    code = setup.code
    taps = drift.TapChannel(LENGTH_KM, setup.drift.dgd_mean_ps + setup.drift.dgd_depth_ps)
    sigma = channel.noise_sigma(line.snr_db)
    if code.pam4:
        first = margin + tap_bits(words, code)
        dgd, gamma = line.state(first[:, None] + np.arange(channel.PAM4_BITS) - margin)
        analog = drift.pam4_tap_samples(taps, bits, first, dgd, gamma)
        analog += drift.pam4_tap_noise(words, sigma, rng)
        patterns = drift.pam4_tap_patterns(bits, first)
        del first
    else:
        symbols = margin + tap_bits(words, code)
        dgd, gamma = line.state(symbols - margin)
        analog = taps.samples(bits, symbols, dgd, gamma)
        analog += drift.tap_noise(words, sigma, rng)
        patterns = drift.tap_patterns(bits, symbols)
        del symbols
    samples = drift.signed_samples(setup.converter(analog))
    del analog, dgd, gamma

    # windows of the full channel model
    window_codes = drift.pam4_window_codes if code.pam4 else drift.window_codes
    starts = checkpoint_words(words)
    windows = []
    for start in starts:
        first = margin + start * m.SYMBOLS
        codes = window_codes(bits, first, WINDOW_WORDS * m.SYMBOLS, line, setup.converter, rng,
                             start * m.SYMBOLS)
        windows.append(codes)

    # errors and bits of each window
    ones = np.zeros(WINDOW_WORDS, dtype=np.int64)
    frozen = np.zeros((CHECKPOINTS, 2), dtype=np.int64)
    instant = np.zeros((CHECKPOINTS, 2), dtype=np.int64)
    for index, (start, codes) in enumerate(zip(starts, windows)):
        frozen[index] = window_errors(bits, margin, start, codes, [setup.start], ones, code)
        instant[index] = window_errors(bits, margin, start, codes, [instants[index]], ones, code)

    tracked = {}
    commits = {}
    for shift, interval in settings:
        # the tracker takes the NRZ L of the same pattern width
        run = drift.track(setup.start, patterns, samples, shift, interval, memory=code.width - 1)
        counts = np.zeros((CHECKPOINTS, 2), dtype=np.int64)
        for index, (start, codes) in enumerate(zip(starts, windows)):
            which = run.table_index(start + np.arange(WINDOW_WORDS))
            counts[index] = window_errors(bits, margin, start, codes, run.tables, which, code)
        tracked[shift, interval] = counts
        commits[shift, interval] = len(run.tables) - 1
    return dict(period=period, held=held, frozen=frozen, instant=instant, tracked=tracked,
                commits=commits)


# =============================================================================
# Cross-check against the block model on every word
# =============================================================================


def run(line, table, words, tracking, shift, interval, code=CODES["nrz"]):
    """Output words and the case that ran them from reset, with the
    learned table committed and tracking on or off. A PAM4 run changes the
    mode before the table is written."""
    case = g.Case("tracking_ber")
    case.line = line.copy()
    case.line.position = 0
    case.reset()
    if code.pam4:
        case.write(m.ADDR_L_NEXT, code.mode << m.L_NEXT_MODE | code.memory)
        case.pulse(l_change=1)
    case.load_table(table)
    case.write(m.ADDR_TRACK_CTRL, shift | interval << 16)
    case.tracking = int(tracking)
    case.pulse(commit=1)
    case.drain()
    case.feed(words)
    case.finish_line(2)
    return case.finish(None), case


def output_errors(output, case, words):
    """Errors and bits of the unsquelched output words among the first
    words of the line."""
    errors = bits = 0
    for word in output:
        if word.squelch or word.accept_cycle not in case.origin:
            continue
        start = case.origin[word.accept_cycle] // m.PHASES
        if start // m.SYMBOLS >= words:
            continue
        expected = m.bits_to_int(case.line.bits[start + DELAY:start + DELAY + m.SYMBOLS])
        errors += (expected ^ word.data).bit_count()
        bits += m.SYMBOLS
    return errors, bits


class DriftLine(g.Line):
    """Case line with the study's drift, converted at the study's AGC."""

    def __init__(self, count, line, converter, seed, margin=8):
        symbols = (count + margin) * m.SYMBOLS
        bits_rng, noise_rng = np.random.default_rng(seed), np.random.default_rng(seed + 1)
        config = line.config(0)
        total, first = channel.record_layout(symbols, config.mode)
        extended = channel.prbs31(total, channel.prbs31_state(bits_rng))
        clean = channel.noiseless_samples(extended, symbols, config)
        noise = channel.unit_noise_samples(total, symbols, noise_rng)
        self.bits = extended[first:first + symbols].copy()
        self.codes = converter(clean + channel.noise_sigma(config.snr_db) * noise)
        self.position = 0


def held_drift(line):
    """The drift held at its start state."""
    start = line.frozen(0)
    return dataclasses.replace(line, gamma=start.gamma, gamma_depth=0.0,
                               dgd_mean_ps=start.dgd_mean_ps, dgd_depth_ps=0.0)


def cross_check(setup, seed, shift, interval, held=False):
    """Tracked BER of one period of CHECK_PERIOD symbols, or as many with the
    channel held, from the block model on every word and from the faster
    path on the same samples."""
    code = setup.code
    words = CHECK_PERIOD // m.SYMBOLS
    line = dataclasses.replace(setup.drift, period=CHECK_PERIOD)
    line = DriftLine(words, held_drift(line) if held else line, setup.converter, seed)
    output, case = run(line, setup.start, words, True, shift, interval, code)
    model = output_errors(output, case, words)

    # faster path: taps of the same samples with line decisions, every word
    # decoded with the table the schedule gives it
    first = tap_bits(words, code)
    codes = line.codes[:2 * words * m.SYMBOLS].reshape(-1, m.PHASES)
    padded = np.concatenate((np.zeros(m.L_MAX, dtype=np.uint8), line.bits))
    if code.pam4:
        samples = drift.signed_samples(codes[first[:, None] + np.arange(channel.PAM4_BITS), 0])
        patterns = drift.pam4_tap_patterns(padded, first + m.L_MAX)
    else:
        samples = drift.signed_samples(codes[first])
        patterns = drift.tap_patterns(padded, first + m.L_MAX)
    tracked = drift.track(setup.start, patterns, samples, shift, interval, memory=code.width - 1,
                          used=np.arange(words) > 0)
    which = tracked.table_index(np.arange(words))
    errors, count = window_errors(line.bits, 0, 0, line.codes[:2 * words * m.SYMBOLS],
                                  tracked.tables, which, code)
    return model, (errors, count)


# =============================================================================
# Report
# =============================================================================


def rate(counts):
    """BER of an (errors, bits) pair or of the rows of such pairs."""
    counts = np.asarray(counts).reshape(-1, 2)
    return counts[:, 0].sum() / max(counts[:, 1].sum(), 1)


def period_label(result):
    return "held" if result["held"] else f"2^{int(math.log2(result['period']))}"


def quarter_states(line, quarter):
    """Lowest and highest DGD and gamma over one quarter of a period."""
    fraction = np.linspace(quarter / 4, (quarter + 1) / 4, 65)
    dgd, gamma = line.state(fraction * line.period)
    return dgd.min(), dgd.max(), gamma.min(), gamma.max()


def report(results, setup, checks, judged=(SHIFT, INTERVAL)):
    line = setup.drift
    reset = judged
    print(f"{setup.code.name} at {setup.code.memory_label}, periods in bit periods")
    print(f"{LENGTH_KM:g} km, {LEVEL} ({line.snr_db} dB), DGD {line.dgd_mean_ps:g} +- "
          f"{line.dgd_depth_ps:g} ps (sine), gamma {line.gamma:g} +- {line.gamma_depth:g} (cosine), "
          f"one period each")
    print(f"{CHECKPOINTS} windows of {WINDOW_WORDS} words a period; start and instant tables learned "
          f"from {INSTANT_SYMBOLS} symbols of the channel held at that state; held: the channel stays "
          f"at the start state")
    print()
    label = "the reset" if judged == (SHIFT, INTERVAL) else "the judged"
    print(f"BER at {label} SHIFT {judged[0]} and INTERVAL {judged[1]}")
    print(f"{'period':>8} {'time us':>8} {'bits':>9} {'frozen':>9} {'tracked':>9} {'instant':>9} "
          f"{'commits':>8}")
    for result in results:
        micro = result["period"] * channel.SYMBOL_PERIOD_S * 1e6
        print(f"{period_label(result):>8} {micro:8.0f} {result['tracked'][reset][:, 1].sum():9d} "
              f"{rate(result['frozen']):9.2e} {rate(result['tracked'][reset]):9.2e} "
              f"{rate(result['instant']):9.2e} {result['commits'][reset]:8d}")

    print()
    print(f"by quarter of the period, SHIFT {judged[0]} and INTERVAL {judged[1]}")
    print(f"{'period':>8} {'quarter':>8} {'DGD ps':>12} {'gamma':>10} {'frozen':>9} {'tracked':>9} "
          f"{'instant':>9}")
    span = CHECKPOINTS // 4
    for result in results:
        if result["held"]:
            continue
        for quarter in range(4):
            rows = slice(quarter * span, (quarter + 1) * span)
            low, high, gamma_low, gamma_high = quarter_states(line, quarter)
            print(f"{period_label(result):>8} {quarter + 1:8d} {low:5.1f}..{high:5.1f} "
                  f"{gamma_low:4.2f}..{gamma_high:4.2f} {rate(result['frozen'][rows]):9.2e} "
                  f"{rate(result['tracked'][reset][rows]):9.2e} {rate(result['instant'][rows]):9.2e}")

    settings = sorted(results[0]["tracked"])
    shifts = sorted({shift for shift, _ in settings})
    intervals = sorted({interval for _, interval in settings})
    if len(settings) > 1:
        print()
        print("tracked BER by SHIFT (rows) and INTERVAL (columns)")
        for result in results:
            print(f"{period_label(result)}: frozen {rate(result['frozen']):.2e}, "
                  f"instant {rate(result['instant']):.2e}")
            print(f"{'SHIFT':>7}" + "".join(f"{interval:>10d}" for interval in intervals))
            for shift in shifts:
                cells = [f"{rate(result['tracked'][shift, interval]):10.2e}"
                         if (shift, interval) in result["tracked"] else f"{'-':>10}"
                         for interval in intervals]
                print(f"{shift:7d}" + "".join(cells))

    if len(settings) > 1:
        print()
        print("worst quarter of each judged period, tracked BER over frozen BER, at most 1 passes")
        judged = [result for result in results if not result["held"] and result["period"] in JUDGED_PERIODS]
        print(f"{'SHIFT':>7}{'INTERVAL':>10}" + "".join(f"{period_label(result):>10}" for result in judged))
        for setting in settings:
            cells = [f"{worst_quarter(result, setting):10.3f}" for result in judged]
            print(f"{setting[0]:7d}{setting[1]:10d}" + "".join(cells))

    if checks:
        print()
        print(f"cross-check over 2^{int(math.log2(CHECK_PERIOD))} symbols, tracked BER of the block model "
              f"on every word and of the faster path on the same samples")
    for (model, fast), label in zip(checks, (f"2^{int(math.log2(CHECK_PERIOD))}", "held")):
        print(f"{label:>8}: block model {rate(model):.3e} ({model[1]} bits), "
              f"faster path {rate(fast):.3e} ({fast[1]} bits)")


def worst_quarter(result, setting):
    """Highest ratio of tracked to frozen BER over the quarters of a
    period."""
    span = CHECKPOINTS // 4
    ratios = []
    for quarter in range(4):
        rows = slice(quarter * span, (quarter + 1) * span)
        ratios.append(rate(result["tracked"][setting][rows]) / max(rate(result["frozen"][rows]), 1e-12))
    return max(ratios)


def failures(results, checks, tap, judged=(SHIFT, INTERVAL)):
    """Reasons the study fails: tap samples off the full waveform, a row,
    quarter or cross-check that counted no bits, and a quarter of a judged
    period in which the tracked table is worse than the frozen one."""
    reset = judged
    span = CHECKPOINTS // 4
    found = []
    if not tap <= TAP_TOLERANCE:
        found.append(f"tap samples {tap:.1e} of the eye off the full waveform")
    for result in results:
        label = period_label(result)
        for name, counts in (("frozen", result["frozen"]), ("tracked", result["tracked"][reset]),
                             ("instant", result["instant"])):
            empty = [quarter + 1 for quarter in range(4)
                     if counts[quarter * span:(quarter + 1) * span, 1].sum() == 0]
            if empty:
                found.append(f"{label}: no {name} bits counted in quarters {empty}")
        if result["held"] or result["period"] not in JUDGED_PERIODS:
            continue
        for quarter in range(4):
            rows = slice(quarter * span, (quarter + 1) * span)
            frozen, tracked = rate(result["frozen"][rows]), rate(result["tracked"][reset][rows])
            if tracked > frozen:
                found.append(f"{label} quarter {quarter + 1}: tracked {tracked:.2e} above frozen "
                             f"{frozen:.2e}")
    for index, pair in enumerate(checks):
        for name, counts in zip(("block model", "faster path"), pair):
            if counts[1] == 0:
                found.append(f"cross-check {index + 1}: no {name} bits counted")
    if not any(not result["held"] and result["period"] in JUDGED_PERIODS for result in results):
        found.append("none of the judged periods ran")
    return found


def main(argv=None):
    parser = argparse.ArgumentParser(description="BER under PMD drift: start, tracked and instant tables.")
    parser.add_argument("--mode", choices=sorted(CODES), default="nrz",
                        help="line code, NRZ at L = 5 or PAM4 at L_p = 2")
    parser.add_argument("--periods", default=",".join(str(p) for p in PERIODS),
                        help="drift periods in bit periods")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=41)
    parser.add_argument("--no-sweep", action="store_true", help="only the judged SHIFT and INTERVAL")
    parser.add_argument("--shift", type=int, default=SHIFT, help="SHIFT that is reported and judged")
    parser.add_argument("--interval", type=int, default=INTERVAL, help="INTERVAL that is reported and judged")
    parser.add_argument("--no-held", action="store_true", help="skip the held channel")
    parser.add_argument("--no-check", action="store_true", help="skip the block-model cross-check")
    args = parser.parse_args(argv)

    started = time.time()
    code = CODES[args.mode]
    tap = tap_error(code, args.seed)
    periods = [int(text) for text in args.periods.split(",")]
    judged = (args.shift, args.interval)
    settings = [judged]
    if not args.no_sweep:
        settings += [(shift, interval) for shift in SWEEP_SHIFTS for interval in SWEEP_INTERVALS
                     if (shift, interval) != judged]
    with multiprocessing.Pool(max(1, args.jobs)) as pool:
        setup = make_setup(periods[0], args.seed, pool, code)
        jobs = [(period, setup, args.seed + 1000 * index, settings) for index, period in enumerate(periods)]
        if not args.no_held:
            jobs.append((HELD_SYMBOLS, setup, args.seed + 1000 * len(periods), settings, True))
        # longest first, so that two workers finish together
        order = sorted(range(len(jobs)), key=lambda index: -jobs[index][0])
        pending = {index: pool.apply_async(period_study, jobs[index]) for index in order}
        checking = [] if args.no_check else [
            pool.apply_async(cross_check, (setup, args.seed + 77 + index, *judged, held))
            for index, held in enumerate((False, True))]
        results = [pending[index].get() for index in range(len(jobs))]
        checks = [job.get() for job in checking]
    report(results, setup, checks, judged)
    print()
    print(f"tap samples against the full waveform, drift period 2^{int(math.log2(TAP_CHECK_DRIFT))}: "
          f"largest error {tap:.1e} of the eye")
    found = failures(results, checks, tap, judged)
    print()
    for reason in found:
        print(f"FAIL {reason}")
    if not found:
        print(f"PASS tracked no worse than frozen in every quarter of "
              f"{', '.join(f'2^{int(math.log2(period))}' for period in JUDGED_PERIODS if period in periods)}")
    print(f"run {time.time() - started:.0f} s")
    return 1 if found else 0


if __name__ == "__main__":
    sys.exit(main())
