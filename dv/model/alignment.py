#!/usr/bin/env python3
# =============================================================================
# alignment.py : alignment delay and default-table key bit study
# =============================================================================
#
# A default table keyed by bit j of the pattern makes the first decisions put
# the dominant bit of each sample at position j, and training then keeps that
# alignment, so j sets the delay d of every later table. This script measures
# the float MLSE error rate for each d and which bit a plain sign decision of
# the samples follows. The late pairing takes samples 2k+1 and 2k+2 for
# symbol k, as the ingress phase setting allows, so each symbol sees its
# centre and its trailing boundary.

import argparse
import sys
import time

import numpy as np

import channel
import float_mlse

TRAIN_SYMBOLS = 2 ** 17
SHIFTS        = range(-2, 6)


def sign_agreement(bits, codes, first, last):
    """Fraction of symbols k in first..last-1 whose sample sign equals
    t(k+m), per shift m, for each sample of the pair and their sum."""
    signed = codes.astype(np.int64).reshape(-1, 2) - channel.ADC_MID
    decisions = {"sample 0": signed[:, 0] > 0, "sample 1": signed[:, 1] > 0,
                 "sum": signed.sum(axis=1) > 0}
    table = {}
    for name, decided in decisions.items():
        table[name] = {shift: float(np.mean(decided[first:last] == bits[first + shift:last + shift]))
                       for shift in SHIFTS}
    return table


def delay_scan(bits, codes, memory, first, last):
    """Float MLSE error rate for every delay d in 0..L, one batch."""
    samples = codes.astype(np.float64) - channel.ADC_MID
    delays = list(range(memory + 1))
    tables = np.stack([float_mlse.representatives(bits, samples, memory, delay,
                                                  slice(0, TRAIN_SYMBOLS))
                       for delay in delays])
    decisions = float_mlse.viterbi(np.stack([samples] * len(delays)), tables, memory)
    rates = {}
    for index, delay in enumerate(delays):
        errors, compared = float_mlse.count_errors(bits, decisions[index], delay, first, last)
        rates[delay] = (errors, compared)
    return rates


def main(argv=None):
    parser = argparse.ArgumentParser(description="Alignment delay study.")
    parser.add_argument("--symbols", type=int, default=10 ** 6)
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--level", default="mid", choices=channel.NOISE_LEVELS)
    parser.add_argument("--memories", default="3,5")
    parser.add_argument("--pairing", default="file", choices=("file", "late"),
                        help="file: samples 2k, 2k+1; late: samples 2k+1, 2k+2")
    args = parser.parse_args(argv)
    memories = [int(value) for value in args.memories.split(",")]

    for length_km in channel.FIBER_LENGTHS_KM:
        started = time.time()
        config = channel.case_config(length_km, args.level)
        bits, codes = channel.simulate(TRAIN_SYMBOLS + args.symbols + 1, config, args.seed)
        if args.pairing == "late":
            bits, codes = bits[:-1], codes[1:-1]
        first, last = TRAIN_SYMBOLS, TRAIN_SYMBOLS + args.symbols - 8

        print(f"{length_km:g} km, SNR {config.snr_db:g} dB, {args.pairing} pairing, {last - first} bits")
        for memory in memories:
            rates = delay_scan(bits, codes, memory, first, last)
            best = min(rates, key=lambda delay: rates[delay][0])
            cells = "  ".join(f"d={delay}: {errors / compared:.2e}"
                              for delay, (errors, compared) in rates.items())
            print(f"  L={memory}  {cells}  best d={best}")

        agreement = sign_agreement(bits, codes, first, last)
        for name, by_shift in agreement.items():
            best_shift = max(by_shift, key=by_shift.get)
            cells = "  ".join(f"{shift:+d}: {value:.3f}" for shift, value in by_shift.items())
            print(f"  sign of {name:8s} against t(k+m)  {cells}  best m={best_shift:+d}")
        print(f"  run {time.time() - started:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
