#!/usr/bin/env python3
# =============================================================================
# ber_float.py : threshold and float MLSE error rates per case
# =============================================================================

import argparse
import sys
import time

import numpy as np

import channel
import float_mlse

TRAIN_SYMBOLS = 2 ** 17
BITS          = 10 ** 6
MEMORIES      = (3, 5)
SHIFTS        = range(0, 4)


def threshold_errors(bits, samples, first, last):
    """Sign of the centre sample against t(k+m), with m chosen on the
    training symbols ahead of first."""
    decided = float_mlse.threshold_decisions(samples, channel.CENTRE_PHASE)
    agreement = {shift: np.mean(decided[:first - shift] == bits[shift:first]) for shift in SHIFTS}
    shift = max(agreement, key=agreement.get)
    errors, compared = float_mlse.count_errors(bits, decided, shift, first, last)
    return errors, compared, shift


def main(argv=None):
    parser = argparse.ArgumentParser(description="Threshold and float MLSE BER.")
    parser.add_argument("--bits", type=int, default=BITS)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)

    started = time.time()
    first, last = TRAIN_SYMBOLS, TRAIN_SYMBOLS + args.bits
    print(f"{args.bits} bits per case after {TRAIN_SYMBOLS} training symbols, PRBS31, seed {args.seed}")
    print(f"{'fiber':>6} {'level':>6} {'SNR dB':>7} {'threshold':>10} "
          + " ".join(f"{'L=' + str(memory) + ' d=':>10}" for memory in MEMORIES))
    for length_km in channel.FIBER_LENGTHS_KM:
        levels = channel.NOISE_LEVELS
        snrs = [channel.NOISE_SNR_DB[length_km][level] for level in levels]
        config = channel.ChannelConfig(length_km=length_km)
        bits, analog = channel.simulate_analog(last + 8, config, args.seed, snr_list=snrs)
        samples = np.stack([channel.agc_adc(values).astype(np.float64) - channel.ADC_MID
                            for values in analog])

        rates = {}
        for memory in MEMORIES:
            delay = channel.ALIGNMENT_DELAY[length_km][memory]
            tables = np.stack([float_mlse.representatives(bits, row, memory, delay,
                                                          slice(0, TRAIN_SYMBOLS))
                               for row in samples])
            decisions = float_mlse.viterbi(samples, tables, memory)
            rates[memory] = [float_mlse.count_errors(bits, row, delay, first, last)
                             for row in decisions]

        for index, (level, snr_db) in enumerate(zip(levels, snrs)):
            errors, compared, _ = threshold_errors(bits, samples[index], first, last)
            cells = [f"{errors / compared:10.2e}"]
            for memory in MEMORIES:
                mlse_errors, mlse_compared = rates[memory][index]
                delay = channel.ALIGNMENT_DELAY[length_km][memory]
                cells.append(f"{mlse_errors / mlse_compared:7.2e} {delay}")
            print(f"{length_km:4g}km {level:>6} {snr_db:7.1f} " + " ".join(cells), flush=True)
    print(f"run {time.time() - started:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
