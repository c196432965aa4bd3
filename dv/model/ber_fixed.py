#!/usr/bin/env python3
# =============================================================================
# ber_fixed.py : fixed-point against floating-point MLSE error rate
# =============================================================================

import argparse
import dataclasses
import math
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import alignment  # noqa: E402
import channel  # noqa: E402
import eru_model as m  # noqa: E402
import float_mlse  # noqa: E402
import learn_table  # noqa: E402

TARGET_BER     = 1e-3
RATIO_LIMIT    = 1.25
BITS           = 10 ** 6
TRAIN_SYMBOLS  = 2 ** 16
SEARCH_SYMBOLS = 2 ** 17
SEARCH_SNR_DB  = (18.0, 20.0, 22.0, 24.0, 26.0, 28.0, 30.0, 32.0)
BM_WIDTHS      = (9, 10, 11)

# Bit counts (BITS, TRAIN_SYMBOLS, SEARCH_SYMBOLS) are bit periods in both
# modes, so a PAM4 run trains on 2^15 PAM4 symbols.

# =============================================================================
# Modes
# =============================================================================


@dataclasses.dataclass(frozen=True)
class Mode:
    name: str
    model_mode: int
    memory: int          # L in the mode's own symbols
    step: int            # bits of one symbol

    def delay(self, length_km):
        """Table delay d in the mode's own symbols, from the alignment study."""
        if self.model_mode == m.MODE_PAM4:
            return alignment.PAM4_ALIGNMENT_DELAY[length_km][self.memory]
        return channel.ALIGNMENT_DELAY[length_km][self.memory]


MODES = {
    "nrz":  Mode("nrz", m.MODE_NRZ, 5, 1),
    "pam4": Mode("pam4", m.MODE_PAM4, 2, channel.PAM4_BITS),
}


def pm_width(bm_w):
    """Smallest modulo width whose half range exceeds four branch metrics.
    A PAM4 branch metric is at most half the NRZ pair sum, so the NRZ width
    serves both modes."""
    spread = 4 * 2 * (2 ** bm_w - 1)
    return spread.bit_length() + 1


def float_ber(mode, delay, bits, codes, first, last):
    samples = codes.astype(np.float64) - 64
    if mode.model_mode == m.MODE_PAM4:
        decisions = float_mlse.pam4_equalize(bits, samples, mode.memory, delay,
                                             TRAIN_SYMBOLS // mode.step)
    else:
        decisions = float_mlse.equalize(bits, samples, mode.memory, delay, TRAIN_SYMBOLS)
    return float_mlse.count_errors(bits, decisions, mode.step * delay, first, last)


def fixed_ber(mode, delay, bits, codes, table, first, last, bm_w, pm_w):
    decisions = m.decode_stream(codes, table, mode.memory, bm_w=bm_w, pm_w=pm_w,
                                mode=mode.model_mode)
    errors, compared = float_mlse.count_errors(bits, decisions, mode.step * delay, first, last)
    return errors, compared, decisions


def learned_table(mode, delay, bits, codes):
    """Table learned from the known line bits of the training symbols, the
    reset table of the mode where a pattern is never seen."""
    default = m.reset_table(mode.model_mode, mode.memory)
    if mode.model_mode == m.MODE_PAM4:
        return learn_table.learn_pam4_table(bits, codes, mode.memory, delay, default,
                                            slice(0, TRAIN_SYMBOLS // mode.step))
    default = default[:2 ** (mode.memory + 1)]
    return learn_table.learn_table(bits, codes, mode.memory, delay, default,
                                   slice(0, TRAIN_SYMBOLS))


# =============================================================================
# Study
# =============================================================================


def find_snr(mode, length_km, seed):
    """SNR at which the float MLSE reaches TARGET_BER, interpolated in
    log BER between the two grid points around it."""
    config = channel.ChannelConfig(length_km=length_km, source="random", mode=mode.name)
    bits, analog = channel.simulate_analog(SEARCH_SYMBOLS, config, seed, snr_list=SEARCH_SNR_DB)
    first, last = TRAIN_SYMBOLS, SEARCH_SYMBOLS - m.SYMBOLS
    delay = mode.delay(length_km)
    points = []
    for snr_db, samples in zip(SEARCH_SNR_DB, analog):
        errors, compared = float_ber(mode, delay, bits, channel.agc_adc(samples), first, last)
        points.append((snr_db, max(errors, 0.5) / compared))
        if points[-1][1] < TARGET_BER:
            break
    for (snr_low, ber_low), (snr_high, ber_high) in zip(points, points[1:]):
        if ber_low >= TARGET_BER > ber_high:
            fraction = (math.log(ber_low) - math.log(TARGET_BER)) / (math.log(ber_low) - math.log(ber_high))
            return snr_low + fraction * (snr_high - snr_low)
    raise SystemExit(f"{length_km:g} km: float BER does not cross {TARGET_BER:g} "
                     f"on the search grid: {points}")


def run_length(mode, length_km, seed):
    started = time.time()
    snr_db = find_snr(mode, length_km, seed)
    delay = mode.delay(length_km)
    words = math.ceil((TRAIN_SYMBOLS + BITS + 2 * m.SYMBOLS + mode.step * delay) / m.SYMBOLS)
    config = channel.ChannelConfig(length_km=length_km, snr_db=snr_db, source="random",
                                   mode=mode.name)
    bits, codes = channel.simulate(words * m.SYMBOLS, config, seed + 1)
    first = TRAIN_SYMBOLS
    last = first + BITS
    table = learned_table(mode, delay, bits, codes)

    float_errors, compared = float_ber(mode, delay, bits, codes, first, last)
    results = {}
    for bm_w in BM_WIDTHS:
        errors, _, decisions = fixed_ber(mode, delay, bits, codes, table, first, last,
                                         bm_w, pm_width(bm_w))
        results[bm_w] = errors
        if bm_w == m.BM_W:
            reference = decisions
    narrow = m.decode_stream(codes, table, mode.memory, bm_w=m.BM_W, pm_w=m.PM_W - 1,
                             mode=mode.model_mode)
    narrow_differences = int(np.count_nonzero(narrow != reference))
    return dict(length_km=length_km, snr_db=snr_db, compared=compared, float_errors=float_errors,
                fixed=results, narrow_differences=narrow_differences,
                seconds=time.time() - started)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Fixed-point against float MLSE BER.")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--mode", choices=tuple(MODES), default="nrz")
    args = parser.parse_args(argv)
    mode = MODES[args.mode]

    failed = False
    if mode.model_mode == m.MODE_PAM4:
        delays = ", ".join(f"{length_km:g} km d = {mode.delay(length_km)}"
                           for length_km in channel.FIBER_LENGTHS_KM)
        print(f"PAM4 at L_p = {mode.memory}, table and float MLSE at delay d in "
              f"PAM4 symbols: {delays}")
    print(f"{'fiber':>6} {'SNR dB':>7} {'bits':>8} {'float BER':>10} "
          + " ".join(f"{'BM_W=' + str(w):>10}" for w in BM_WIDTHS) + f" {'ratio':>6}")
    for index, length_km in enumerate(channel.FIBER_LENGTHS_KM):
        result = run_length(mode, length_km, args.seed + 100 * index)
        compared = result["compared"]
        float_rate = result["float_errors"] / compared
        rates = {w: result["fixed"][w] / compared for w in BM_WIDTHS}
        ratio = rates[m.BM_W] / float_rate if float_rate else math.inf
        verdict = "pass" if ratio <= RATIO_LIMIT else "FAIL"
        failed |= verdict == "FAIL"
        print(f"{length_km:4g}km {result['snr_db']:7.2f} {compared:8d} {float_rate:10.3e} "
              + " ".join(f"{rates[w]:10.3e}" for w in BM_WIDTHS)
              + f" {ratio:6.3f} {verdict}", flush=True)
        print(f"       PM_W = {m.PM_W - 1} at BM_W = {m.BM_W} changes "
              f"{result['narrow_differences']} decisions; run {result['seconds']:.0f} s", flush=True)
    print(f"limit: fixed BER at BM_W = {m.BM_W}, PM_W = {m.PM_W} within "
          f"{RATIO_LIMIT} x float at the float's {TARGET_BER:g} point")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
