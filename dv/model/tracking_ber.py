#!/usr/bin/env python3
# =============================================================================
# tracking_ber.py : error rate under PMD drift, tracker on and off
# =============================================================================

import argparse
import math
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import channel  # noqa: E402
import eru_model as m  # noqa: E402
import gen_cases as g  # noqa: E402

LENGTH_KM    = 12.0
LEVEL        = "mid"
DELAY        = 2            # decision k is line bit k + 2
LEARN_WORDS  = 512
SEGMENTS     = 8
SHIFT        = 6
INTERVAL     = 256


def run(line, table, words, tracking, shift, interval):
    """Output words and the case that ran them from reset, with the
    learned table committed and tracking on or off."""
    case = g.Case("tracking_ber")
    case.line = line.copy()
    case.line.position = 0
    case.reset()
    case.load_table(table)
    case.write(m.ADDR_TRACK_CTRL, shift | interval << 16)
    case.tracking = int(tracking)
    case.pulse(commit=1)
    case.drain()
    case.feed(words)
    case.finish_line(2)
    return case.finish(None), case


def segment_errors(output, case, words):
    """Errors and bits of the live words in each of SEGMENTS equal spans of
    the line."""
    errors = np.zeros(SEGMENTS, dtype=np.int64)
    bits = np.zeros(SEGMENTS, dtype=np.int64)
    span = words * m.SYMBOLS // SEGMENTS
    for word in output:
        if word.squelch or word.accept_cycle not in case.origin:
            continue
        start = case.origin[word.accept_cycle] // m.PHASES
        if start // span >= SEGMENTS:
            continue
        line_bits = case.line.bits[start + DELAY:start + DELAY + m.SYMBOLS]
        expected = m.bits_to_int(line_bits)
        errors[start // span] += (expected ^ word.data).bit_count()
        bits[start // span] += m.SYMBOLS
    return errors, bits


def dgd_range(segment, words, period):
    """Lowest and highest differential group delay of a segment, in ps."""
    span = words * m.SYMBOLS / SEGMENTS
    symbol = np.linspace(segment * span, (segment + 1) * span, 64)
    dgd = channel.PMD_DGD_MEAN_PS + channel.PMD_DGD_DEPTH_PS * np.sin(2 * math.pi * symbol / period)
    return dgd.min(), dgd.max()


def main(argv=None):
    parser = argparse.ArgumentParser(description="BER under PMD drift with and without tracking.")
    parser.add_argument("--words", type=int, default=channel.PMD_PERIOD_SYMBOLS // m.SYMBOLS)
    parser.add_argument("--length-km", type=float, default=LENGTH_KM)
    parser.add_argument("--level", default=LEVEL, choices=channel.NOISE_LEVELS)
    parser.add_argument("--shift", type=int, default=SHIFT)
    parser.add_argument("--interval", type=int, default=INTERVAL)
    parser.add_argument("--seed", type=int, default=41)
    args = parser.parse_args(argv)

    started = time.time()
    period = channel.PMD_PERIOD_SYMBOLS
    line = g.Line(args.words, args.length_km, args.level, args.seed, pmd_period=period)
    table = line.table(LEARN_WORDS)
    results = {}
    for tracking in (False, True):
        output, case = run(line, table, args.words, tracking, args.shift, args.interval)
        commits = sum(1 for before, after in zip(output, output[1:]) if before.epoch != after.epoch)
        results[tracking] = segment_errors(output, case, args.words) + (commits,)

    print(f"{args.length_km:g} km, {args.level} ({channel.NOISE_SNR_DB[args.length_km][args.level]} dB), "
          f"PMD gamma {channel.PMD_GAMMA}, DGD {channel.PMD_DGD_MEAN_PS:g} +- "
          f"{channel.PMD_DGD_DEPTH_PS:g} ps over {period} symbols")
    print(f"table learned from the first {LEARN_WORDS} words, tracker SHIFT {args.shift}, "
          f"INTERVAL {args.interval}")
    print(f"{'segment':>8} {'DGD ps':>12} {'bits':>9} {'BER frozen':>11} {'BER tracked':>12}")
    for segment in range(SEGMENTS):
        low, high = dgd_range(segment, args.words, period)
        frozen, tracked = results[False], results[True]
        bits = tracked[1][segment]
        print(f"{segment:8d} {low:5.1f}..{high:5.1f} {bits:9d} "
              f"{frozen[0][segment] / max(frozen[1][segment], 1):11.3e} "
              f"{tracked[0][segment] / max(bits, 1):12.3e}")
    rates = {}
    for tracking in (False, True):
        errors, bits, commits = results[tracking]
        rates[tracking] = errors.sum() / max(bits.sum(), 1)
        label = "tracked" if tracking else "frozen"
        print(f"{label:>8}: {errors.sum()} errors in {bits.sum()} bits, BER {rates[tracking]:.3e}, "
              f"{commits} epoch changes")
    if rates[True]:
        print(f"frozen over tracked BER: {rates[False] / rates[True]:.2f}")
    print(f"run {time.time() - started:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
