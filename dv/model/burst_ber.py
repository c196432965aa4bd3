#!/usr/bin/env python3
# =============================================================================
# burst_ber.py : error rate after the level fit against own-level tables
# =============================================================================

import argparse
import math
import multiprocessing
import pathlib
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import ber_fixed  # noqa: E402
import cases_burst as cb  # noqa: E402
import channel  # noqa: E402
import eru_model as m  # noqa: E402

RATIO_LIMIT   = ber_fixed.RATIO_LIMIT
BITS          = 10 ** 6
TRAIN_SYMBOLS = ber_fixed.TRAIN_SYMBOLS
LEVEL_WORDS   = 16
GAINS_DB      = (-3.0, -1.5, 0.0, 1.5, 3.0)
OFFSETS       = (-8.0, -4.0, 0.0, 4.0, 8.0)
PROFILE       = 9
GUARD_WORDS   = m.BURST_LEAD + 2
FIT_WORDS     = m.COMMIT_BOUND + m.FIT_BOUND + 32
IN_CLIP       = 63

# Offsets are in ADC codes. The fitted mean spans the whole ADC, so the
# largest offset is set by headroom instead: at +3 dB and 8 codes a quarter
# of the samples or more sit on the ADC rails.

# =============================================================================
# Level fit by the interface specification
# =============================================================================


def expected_level(words):
    """(m, a) of a level measurement over the words' codes, with the ingress
    at its reset settings."""
    samples = [np.clip(np.asarray(word, dtype=np.int64) - 64, -IN_CLIP, IN_CLIP) for word in words]
    count = len(samples)
    per_word = samples[0].size
    centre = (4 * int(samples[0].sum())) // per_word
    total = sum(int(word.sum()) for word in samples)
    deviation = sum(int(np.abs(4 * word - centre).sum()) for word in samples)
    return (4 * total) // (per_word * count), min(511, deviation // (per_word * count))


def expected_fit(stored, level, reference):
    mean, deviation = level
    mean_ref, deviation_ref = reference
    if deviation_ref == 0:
        gain = 512
    else:
        gain = min(512, max(128, (256 * deviation) // deviation_ref))
    stored = np.asarray(stored, dtype=np.int64)
    entries = mean + (gain * (stored - mean_ref) + 128) // 256
    return np.clip(entries, -256, 255), gain


# =============================================================================
# Level fit in the block model
# =============================================================================


def model_fit(mode, stored, reference, words, level_words):
    """Active bank after the level fit of a burst that starts with words,
    announced for a profile that holds stored at the reference level."""
    case = cb.BurstCase("burst_ber")
    changes = [(pattern, tuple(int(v) for v in stored[pattern])) for pattern in range(m.PATTERNS)]
    cb.start(case, [dict(profile=PROFILE, mode=mode.model_mode, memory=mode.memory,
                         changes=changes, level=reference)],
             ctrl=cb.burst_ctrl(level=True, save=False, words=level_words))
    case.streaming = False

    dark = np.full(m.SAMPLES, channel.ADC_MID, dtype=np.uint8)
    case.announce(PROFILE)
    for _ in range(GUARD_WORDS):
        case.word(dark, los=1)
    epoch = case.model.banks[case.model.active].epoch
    for index, codes in enumerate(words[:level_words + FIT_WORDS]):
        case.word(codes, burst=int(index == 0))

    model = case.model
    bank = model.banks[model.active]
    served = (bank.epoch - epoch) % m.EPOCHS
    if model.operation is not None or served != 2:
        raise RuntimeError(f"switch and level fit not complete after {level_words + FIT_WORDS} words "
                           f"({served} swaps)")
    gain = model.read_register(m.ADDR_BURST_FIT)[0] & 0xFFFF
    return bank, gain


# =============================================================================
# Study
# =============================================================================


def payload_words(mode, length_km):
    delay = mode.delay(length_km)
    return math.ceil((TRAIN_SYMBOLS + BITS + 2 * m.SYMBOLS + mode.step * delay) / m.SYMBOLS)


def stored_profile(mode, length_km, snr_db, seed, level_words):
    """Table learned at the reference level in an earlier burst, and the
    references that a level fit of that burst leaves with it."""
    words = math.ceil((TRAIN_SYMBOLS + 2 * m.SYMBOLS) / m.SYMBOLS)
    config = channel.ChannelConfig(length_km=length_km, snr_db=snr_db, source="random",
                                   mode=mode.name)
    bits, analog = channel.simulate_analog(words * m.SYMBOLS, config, seed)
    codes, _ = channel.burst_codes(analog, channel.Transmitter(length_km, mode.name, mode.memory,
                                                               0.0, 0.0, snr_db))
    table = ber_fixed.learned_table(mode, mode.delay(length_km), bits, codes)
    first = codes[:level_words * m.SAMPLES].reshape(level_words, m.SAMPLES)
    corrected = [m.correct_samples(word, 0, 0, IN_CLIP)[0] for word in first]
    reference = m.level_measure(corrected)
    if reference != expected_level(first):
        raise RuntimeError(f"model level {reference} differs from {expected_level(first)}")
    return table, reference


def run_length(task):
    mode_name, length_km, seed, gains, offsets, level_words = task
    mode = ber_fixed.MODES[mode_name]
    started = time.time()
    snr_db = ber_fixed.find_snr(mode, length_km, seed)
    delay = mode.delay(length_km)
    stored, reference = stored_profile(mode, length_km, snr_db, seed + 2, level_words)

    config = channel.ChannelConfig(length_km=length_km, snr_db=snr_db, source="random",
                                   mode=mode.name)
    bits, analog = channel.simulate_analog(payload_words(mode, length_km) * m.SYMBOLS, config,
                                           seed + 1)
    first, last = TRAIN_SYMBOLS, TRAIN_SYMBOLS + BITS
    rows = []
    for gain_db in gains:
        for offset in offsets:
            point = time.time()
            source = channel.Transmitter(length_km, mode.name, mode.memory, gain_db, offset,
                                         snr_db)
            codes, _ = channel.burst_codes(analog, source)
            words = codes.reshape(-1, m.SAMPLES)
            level = expected_level(words[:level_words])
            expected, gain = expected_fit(stored, level, reference)
            bank, model_gain = model_fit(mode, stored, reference, words, level_words)
            agrees = ((bank.mean, bank.dev) == level and model_gain == gain
                      and np.array_equal(bank.entries, expected) and bank.profile == PROFILE
                      and (bank.mode, bank.memory) == (mode.model_mode, mode.memory))

            own = ber_fixed.learned_table(mode, delay, bits, codes)
            own_errors, compared, _ = ber_fixed.fixed_ber(mode, delay, bits, codes, own,
                                                          first, last, m.BM_W, m.PM_W)
            fit_errors, _, _ = ber_fixed.fixed_ber(mode, delay, bits, codes, bank.entries,
                                                   first, last, m.BM_W, m.PM_W)
            payload = codes[2 * first:2 * last]
            rail = np.count_nonzero((payload == 0) | (payload == channel.ADC_MAX)) / payload.size
            rows.append(dict(length_km=length_km, snr_db=snr_db, gain_db=gain_db, offset=offset,
                             level=level, gain=model_gain, reference=reference,
                             compared=compared, own_errors=own_errors, fit_errors=fit_errors,
                             rail=rail, agrees=agrees, seconds=time.time() - point))
    return dict(length_km=length_km, rows=rows, seconds=time.time() - started)


def main(argv=None):
    parser = argparse.ArgumentParser(description="BER after the burst level fit.")
    parser.add_argument("--mode", choices=tuple(ber_fixed.MODES), default="nrz")
    parser.add_argument("--seed", type=int, default=7)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--gains", help="comma list of burst gains in dB")
    parser.add_argument("--offsets", help="comma list of burst offsets in ADC codes")
    parser.add_argument("--level-words", type=int, choices=m.LEVEL_WORDS_ALLOWED,
                        default=LEVEL_WORDS)
    args = parser.parse_args(argv)
    mode = ber_fixed.MODES[args.mode]
    gains = GAINS_DB if args.gains is None else tuple(float(v) for v in args.gains.split(","))
    offsets = OFFSETS if args.offsets is None else tuple(float(v) for v in args.offsets.split(","))

    started = time.time()
    label = f"PAM4 at L_p = {mode.memory}" if mode.model_mode == m.MODE_PAM4 \
        else f"NRZ at L = {mode.memory}"
    print(f"{label}, {BITS} bits a point after {TRAIN_SYMBOLS} training bits, "
          f"LEVEL_WORDS {args.level_words}, profile learned at 0 dB and offset 0 in an earlier burst")
    print("own: table learned at the burst's level; fit: the model's level fit of the profile")
    tasks = [(args.mode, length_km, args.seed + 100 * index, gains, offsets, args.level_words)
             for index, length_km in enumerate(channel.FIBER_LENGTHS_KM)]
    jobs = max(1, min(args.jobs, len(tasks)))
    if jobs == 1:
        results = [run_length(task) for task in tasks]
    else:
        with multiprocessing.Pool(jobs) as pool:
            results = pool.map(run_length, tasks)

    print(f"{'fiber':>6} {'SNR dB':>7} {'gain dB':>7} {'offset':>6} {'m':>5} {'a':>4} "
          f"{'g':>4} {'rail %':>6} {'bits':>8} {'own BER':>9} {'fit BER':>9} {'ratio':>6}")
    failed = False
    for result in results:
        row = result["rows"][0]
        print(f"{row['length_km']:4g}km reference m_ref {row['reference'][0]}, "
              f"a_ref {row['reference'][1]}; run {result['seconds']:.0f} s")
        for row in result["rows"]:
            own = row["own_errors"] / row["compared"]
            fit = row["fit_errors"] / row["compared"]
            ratio = row["fit_errors"] / row["own_errors"] if row["own_errors"] else math.inf
            verdict = "pass" if ratio <= RATIO_LIMIT and row["agrees"] else "FAIL"
            if not row["agrees"]:
                verdict += " fit differs from the specification"
            failed |= verdict != "pass"
            print(f"{row['length_km']:4g}km {row['snr_db']:7.2f} {row['gain_db']:+7.1f} "
                  f"{row['offset']:+6.0f} {row['level'][0]:5d} {row['level'][1]:4d} "
                  f"{row['gain']:4d} {100 * row['rail']:6.2f} {row['compared']:8d} "
                  f"{own:9.3e} {fit:9.3e} {ratio:6.3f} {verdict}", flush=True)
    print(f"limit: BER after the fit within {RATIO_LIMIT} x the own-level table's, "
          f"at the float MLSE's {ber_fixed.TARGET_BER:g} point")
    print(f"run {time.time() - started:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
