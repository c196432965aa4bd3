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
#
# In the PAM4 mode d and the shifts count PAM4 symbols, the plain decision is
# a level decision of x0, x1 or their sum, and the late pairing takes samples
# 4m+1 and 4m+3.

import argparse
import sys
import time

import numpy as np

import channel
import float_mlse

TRAIN_SYMBOLS = 2 ** 17
SHIFTS        = range(-2, 6)
PAM4_SHIFTS   = range(-2, 4)

# Delay d of the lowest float MLSE error rate per length and PAM4 memory L_p,
# in PAM4 symbols, from the PAM4 study at the mid level
PAM4_ALIGNMENT_DELAY = {
    12.0: {1: 0, 2: 0},
    15.0: {1: 0, 2: 0},
}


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


# =============================================================================
# PAM4
# =============================================================================


def level_values(samples):
    """Symbol value of a plain four-level decision, thresholds at the mean
    and one mean absolute deviation either side of it."""
    centre = samples.mean()
    spread = np.abs(samples - centre).mean()
    level = np.searchsorted(centre + spread * np.array([-1.0, 0.0, 1.0]), samples)
    return level ^ (level >> 1)


def pam4_level_agreement(bits, codes, first, last):
    """Fraction of PAM4 symbols m in first..last-1 whose level decision
    equals v(m+s), per shift s, for x0, x1 and their sum. first and last
    count bits."""
    pairs = float_mlse.pam4_pairs(codes.astype(np.float64) - channel.ADC_MID)
    values = float_mlse.pam4_values(bits)
    decisions = {"x0": level_values(pairs[:, 0]), "x1": level_values(pairs[:, 1]),
                 "sum": level_values(pairs.sum(axis=1))}
    start, stop = first // 2, last // 2
    table = {}
    for name, decided in decisions.items():
        table[name] = {shift: float(np.mean(decided[start:stop]
                                            == values[start + shift:stop + shift]))
                       for shift in PAM4_SHIFTS}
    return table


def pam4_delay_scan(bits, codes, memory, first, last):
    """Float MLSE error rate for every PAM4 delay d in 0..L_p, one batch.
    first and last count bits."""
    samples = codes.astype(np.float64) - channel.ADC_MID
    delays = list(range(memory + 1))
    tables = np.stack([float_mlse.pam4_representatives(bits, samples, memory, delay,
                                                       slice(0, TRAIN_SYMBOLS // 2))
                       for delay in delays])
    decisions = float_mlse.pam4_viterbi(np.stack([samples] * len(delays)), tables, memory)
    rates = {}
    for index, delay in enumerate(delays):
        rates[delay] = float_mlse.count_errors(bits, decisions[index], 2 * delay, first, last)
    return rates


# =============================================================================
# Study
# =============================================================================


def main(argv=None):
    parser = argparse.ArgumentParser(description="Alignment delay study.")
    parser.add_argument("--symbols", type=int, default=10 ** 6,
                        help="decided bits, PAM4 symbols count two")
    parser.add_argument("--seed", type=int, default=3)
    parser.add_argument("--level", default="mid", choices=channel.NOISE_LEVELS)
    parser.add_argument("--mode", default="nrz", choices=("nrz", "pam4"))
    parser.add_argument("--memories", default=None,
                        help="L list, default 3,5 in NRZ and 1,2 in PAM4")
    parser.add_argument("--pairing", default="file", choices=("file", "late"),
                        help="file: samples 2k, 2k+1; late: samples 2k+1, 2k+2")
    args = parser.parse_args(argv)
    pam4 = args.mode == "pam4"
    memories = args.memories or ("1,2" if pam4 else "3,5")
    memories = [int(value) for value in memories.split(",")]
    step = channel.PAM4_BITS if pam4 else 1
    if args.symbols % step:
        parser.error("a PAM4 run needs an even number of bits")
    scan = pam4_delay_scan if pam4 else delay_scan
    agreement_of = pam4_level_agreement if pam4 else sign_agreement
    label = "L_p" if pam4 else "L"
    tail = 8 * step

    for length_km in channel.FIBER_LENGTHS_KM:
        started = time.time()
        config = channel.case_config(length_km, args.level, mode=args.mode)
        bits, codes = channel.simulate(TRAIN_SYMBOLS + args.symbols + step, config, args.seed)
        if args.pairing == "late":
            bits, codes = bits[:-step], codes[1:len(codes) - 2 * step + 1]
        first, last = TRAIN_SYMBOLS, TRAIN_SYMBOLS + args.symbols - tail

        print(("PAM4 " if pam4 else "")
              + f"{length_km:g} km, SNR {config.snr_db:g} dB, {args.pairing} pairing, {last - first} bits")
        for memory in memories:
            rates = scan(bits, codes, memory, first, last)
            best = min(rates, key=lambda delay: rates[delay][0])
            cells = "  ".join(f"d={delay}: {errors / compared:.2e}"
                              for delay, (errors, compared) in rates.items())
            print(f"  {label}={memory}  {cells}  best d={best}")

        agreement = agreement_of(bits, codes, first, last)
        for name, by_shift in agreement.items():
            best_shift = max(by_shift, key=by_shift.get)
            cells = "  ".join(f"{shift:+d}: {value:.3f}" for shift, value in by_shift.items())
            if pam4:
                print(f"  level of {name:8s} against v(m+s)  {cells}  best s={best_shift:+d}")
            else:
                print(f"  sign of {name:8s} against t(k+m)  {cells}  best m={best_shift:+d}")
        print(f"  run {time.time() - started:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
