#!/usr/bin/env python3
# =============================================================================
# ber_float.py : threshold and float MLSE error rates per case
# =============================================================================

import argparse
import sys
import time

import numpy as np

import alignment
import channel
import float_mlse

TRAIN_SYMBOLS = 2 ** 17
BITS          = 10 ** 6
MEMORIES      = (3, 5)
SHIFTS        = range(0, 4)
PAM4_MEMORIES = (1, 2)

# In the PAM4 mode TRAIN_SYMBOLS and the bit count are bit periods, and L_p,
# the delays and the threshold shifts count PAM4 symbols.


def threshold_errors(bits, samples, first, last):
    """Sign of the centre sample against t(k+m), with m chosen on the
    training symbols ahead of first."""
    decided = float_mlse.threshold_decisions(samples, channel.CENTRE_PHASE)
    agreement = {shift: np.mean(decided[:first - shift] == bits[shift:first]) for shift in SHIFTS}
    shift = max(agreement, key=agreement.get)
    errors, compared = float_mlse.count_errors(bits, decided, shift, first, last)
    return errors, compared, shift


def pam4_threshold_errors(bits, samples, first, last):
    """Level of the centre sample 4m+2 against v(m+s), with s chosen on the
    training bits ahead of first."""
    decided = float_mlse.pam4_threshold_decisions(samples)
    agreement = {shift: np.mean(decided[:first - 2 * shift] == bits[2 * shift:first])
                 for shift in SHIFTS}
    shift = max(agreement, key=agreement.get)
    errors, compared = float_mlse.count_errors(bits, decided, 2 * shift, first, last)
    return errors, compared, shift


def nrz_rates(bits, samples, length_km, first, last):
    """Float MLSE errors per memory and noise level, with each memory's delay."""
    rates = {}
    for memory in MEMORIES:
        delay = channel.ALIGNMENT_DELAY[length_km][memory]
        tables = np.stack([float_mlse.representatives(bits, row, memory, delay,
                                                      slice(0, TRAIN_SYMBOLS))
                           for row in samples])
        decisions = float_mlse.viterbi(samples, tables, memory)
        rates[memory] = ([float_mlse.count_errors(bits, row, delay, first, last)
                          for row in decisions], delay)
    return rates


def pam4_rates(bits, samples, length_km, first, last):
    """PAM4 float MLSE errors per L_p and noise level, with each L_p's delay."""
    rates = {}
    for memory in PAM4_MEMORIES:
        delay = alignment.PAM4_ALIGNMENT_DELAY[length_km][memory]
        tables = np.stack([float_mlse.pam4_representatives(bits, row, memory, delay,
                                                           slice(0, TRAIN_SYMBOLS // 2))
                           for row in samples])
        decisions = float_mlse.pam4_viterbi(samples, tables, memory)
        rates[memory] = ([float_mlse.count_errors(bits, row, 2 * delay, first, last)
                          for row in decisions], delay)
    return rates


def main(argv=None):
    parser = argparse.ArgumentParser(description="Threshold and float MLSE BER.")
    parser.add_argument("--bits", type=int, default=BITS)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--mode", choices=("nrz", "pam4"), default="nrz")
    args = parser.parse_args(argv)
    pam4 = args.mode == "pam4"
    if pam4 and args.bits % 2:
        parser.error("a PAM4 run needs an even number of bits")
    memories = PAM4_MEMORIES if pam4 else MEMORIES
    label = "L_p=" if pam4 else "L="
    rate_of = pam4_rates if pam4 else nrz_rates
    threshold = pam4_threshold_errors if pam4 else threshold_errors

    started = time.time()
    first, last = TRAIN_SYMBOLS, TRAIN_SYMBOLS + args.bits
    if pam4:
        print(f"PAM4, {args.bits} bits per case after {TRAIN_SYMBOLS} training bits "
              f"({TRAIN_SYMBOLS // 2} PAM4 symbols), PRBS31, seed {args.seed}")
    else:
        print(f"{args.bits} bits per case after {TRAIN_SYMBOLS} training symbols, PRBS31, seed {args.seed}")
    print(f"{'fiber':>6} {'level':>6} {'SNR dB':>7} {'threshold':>10} "
          + " ".join(f"{label + str(memory) + ' d=':>10}" for memory in memories))
    for length_km in channel.FIBER_LENGTHS_KM:
        levels = channel.NOISE_LEVELS
        snrs = [channel.NOISE_SNR_DB[length_km][level] for level in levels]
        config = channel.ChannelConfig(length_km=length_km, mode=args.mode)
        bits, analog = channel.simulate_analog(last + 8, config, args.seed, snr_list=snrs)
        samples = np.stack([channel.agc_adc(values).astype(np.float64) - channel.ADC_MID
                            for values in analog])
        rates = rate_of(bits, samples, length_km, first, last)

        for index, (level, snr_db) in enumerate(zip(levels, snrs)):
            errors, compared, _ = threshold(bits, samples[index], first, last)
            cells = [f"{errors / compared:10.2e}"]
            for memory in memories:
                counts, delay = rates[memory]
                mlse_errors, mlse_compared = counts[index]
                cells.append(f"{mlse_errors / mlse_compared:7.2e} {delay}")
            print(f"{length_km:4g}km {level:>6} {snr_db:7.1f} " + " ".join(cells), flush=True)
    print(f"run {time.time() - started:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
