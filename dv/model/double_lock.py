#!/usr/bin/env python3
# =============================================================================
# double_lock.py : false trainer locks from seeds with bit errors
# =============================================================================

import argparse
import pathlib
import statistics
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import channel  # noqa: E402
import eru_model as m  # noqa: E402
import acquisition  # noqa: E402

WORDS        = 4096
TRAIN_COUNT  = 2048
STARTS       = 200
HORIZON      = 2048       # words a false lock is followed for
LOCK_ROOM    = 1024       # words left for the slowest lock after the last start
SELF_LIMITS  = (2, 4, 8)
REST_MASK    = (1 << m.SYMBOLS) - 1 - m.SEED_MASK

# TRAIN_LOCK settings compared: (CHECK_WORDS, ERR_MAX, MIN_ONES)
SETTINGS = ((4, 128, 128), (8, 255, 256), (4, 96, 128))

# Delays of decision bit k against line bit k searched for the alignment.
# The NRZ reset table gives 2, and the PAM4 reset tables, which key on the
# newest symbol of the pattern, give 0.
DELAYS   = range(0, 7)


def decisions(length_km, level, seed, words, mode=m.MODE_NRZ, memory=m.L_MAX):
    """Decision words of a continuous stream decoded with the reset table
    of the mode and L, the line's own words aligned with them, and the
    delay of that alignment, the one with the fewest errors."""
    line = acquisition.line(mode, words, length_km, level, seed)
    bits = m.decode_stream(line.codes[:words * m.SAMPLES], m.reset_table(mode, memory), memory,
                           mode=mode)
    inner = bits[m.SYMBOLS:-m.SYMBOLS]
    errors = {delay: np.count_nonzero(inner != line.bits[m.SYMBOLS + delay:][:len(inner)])
              for delay in DELAYS}
    delay = min(errors, key=errors.get)
    truth = line.bits[delay:delay + words * m.SYMBOLS]
    decided = [m.bits_to_int(bits[m.SYMBOLS * i:m.SYMBOLS * (i + 1)]) for i in range(words)]
    sent = [m.bits_to_int(truth[m.SYMBOLS * i:m.SYMBOLS * (i + 1)]) for i in range(words)]
    # the ends of the stream have an absent neighbour, which the trainer skips
    return decided[1:-1], sent[1:-1], delay


def seed_survey(decided, sent, setting):
    """Every word as a seed: its bit errors among bits 0 to 30, whether its
    check group passes, the errors of its own bits 31 up against the
    prediction, and how long a false lock lasts."""
    check_words, err_max, min_ones = setting
    rows = []
    for index in range(len(decided) - check_words - 1):
        seed = decided[index] & m.SEED_MASK
        if not seed:
            continue
        errors = ((decided[index] ^ sent[index]) & m.SEED_MASK).bit_count()
        own = m.prbs31_extend(seed, m.PRBS_ORDER, m.SYMBOLS)
        own_errors = ((own ^ decided[index]) & REST_MASK).bit_count()
        checker = m.Prbs31Checker()
        checker.check(decided[index], *setting)
        event = None
        for word in decided[index + 1:index + 1 + check_words]:
            event, _ = checker.check(word, *setting)
        passed = event == "lock"
        held = 0
        if passed and errors:
            following = decided[index + 1 + check_words:index + 1 + check_words + HORIZON]
            for word in following:
                held += 1
                event, _ = checker.check(word, *setting)
                if event == "fail":
                    break
            else:
                # a lock that outlives the horizon counts, one cut off by the
                # end of the record is left out
                held = None if len(following) == HORIZON else -1
        rows.append((errors, passed, own_errors, held))
    return rows


def trainer_runs(decided, setting, starts, train_count):
    """Trainer from RETRAIN at evenly spread words: words to the first lock,
    to the final accumulate entry, and the number of locks."""
    check_words, err_max, min_ones = setting
    fields = {"check_words": check_words, "err_max": err_max, "min_ones": min_ones,
              "train_timeout": 65535, "train_count": train_count}
    span = len(decided) - train_count - LOCK_ROOM
    results = []
    for start in np.linspace(0, span, starts, dtype=int):
        trainer = m.Trainer()
        trainer.restart()
        first = final = None
        locks = 0
        previous = trainer.state
        for offset, word in enumerate(decided[start:], 1):
            trainer.word(word, True, 0, (0, 0), fields)
            if trainer.state == m.TRAIN_ACCUMULATE and previous != m.TRAIN_ACCUMULATE:
                locks += 1
                final = offset
                first = offset if first is None else first
            if trainer.state in (m.TRAIN_LOAD, m.TRAIN_IDLE):
                break
            previous = trainer.state
        results.append((first, final if trainer.state == m.TRAIN_LOAD else None, locks))
    return results


def percent(part, whole):
    return f"{100.0 * part / whole:5.1f} %" if whole else "  n/a"


def summary(values):
    if not values:
        return "none"
    return f"{statistics.median(values):g} / {max(values)}"


def report(memory, length_km, level, setting, decided, sent, delay, starts):
    """One line of the table. Returns False when a false lock outlived the
    horizon, which could carry wrong sums into a load."""
    raw = sum((a ^ b).bit_count() for a, b in zip(decided, sent)) / (len(decided) * m.SYMBOLS)
    rows = seed_survey(decided, sent, setting)
    by = {key: [row for row in rows if min(row[0], 2) == key] for key in (0, 1, 2)}
    passes = {key: sum(row[1] for row in by[key]) for key in by}
    held = [row[3] for row in rows if row[1] and row[0] and row[3] is not None and row[3] >= 0]
    endless = sum(1 for row in rows if row[1] and row[0] and row[3] is None)
    own = []
    for limit in SELF_LIMITS:
        good = sum(1 for row in by[0] if row[1] and row[2] <= limit)
        false = sum(1 for row in rows if row[0] and row[1] and row[2] <= limit)
        own.append(f"{percent(good, passes[0]).strip():>7}/{false:<5d}")
    runs = trainer_runs(decided, setting, starts, TRAIN_COUNT)
    done = [run for run in runs if run[1] is not None]
    double = [run for run in done if run[2] > 1]
    extra = [run[1] - run[0] for run in double]
    print(f"{memory:2d} {length_km:4g}km {level:>6} {setting[0]:>2} {setting[1]:>3} {delay:2d} "
          f"{raw:8.4f} {len(rows):6d} "
          f"{len(by[1]):6d} {percent(passes[0], len(by[0])):>8} {percent(passes[1], len(by[1])):>8} "
          f"{percent(passes[2], len(by[2])):>8} "
          f"{summary(held) + ('' if not endless else f' +{endless}'):>11} "
          f"{percent(len(double), len(done)):>8} {summary([run[0] for run in done]):>11} "
          f"{summary([run[1] for run in done]):>11} {summary(extra):>9} "
          f"{len(done):>4}/{len(runs):<4}"
          + " ".join(f"{text:>13}" for text in own), flush=True)
    return not endless


def main(argv=None):
    parser = argparse.ArgumentParser(description="False trainer locks from seeds with errors.")
    parser.add_argument("--mode", choices=sorted(acquisition.MODES), default="nrz")
    parser.add_argument("--memories", help="comma list of L in the mode's own symbols")
    parser.add_argument("--words", type=int, default=WORDS)
    parser.add_argument("--starts", type=int, default=STARTS)
    parser.add_argument("--seed", type=int, default=71)
    args = parser.parse_args(argv)
    mode = acquisition.MODES[args.mode]
    name = acquisition.MODE_NAMES[mode]
    memories = acquisition.memory_list(args.memories, mode)
    started = time.time()
    print(f"{name} reset tables, L {', '.join(str(memory) for memory in memories)}, {args.words} "
          f"words a run, trainer from {args.starts} RETRAIN points, TRAIN_COUNT {TRAIN_COUNT}")
    print(f"{'L':>2} {'fiber':>6} {'noise':>6} {'CW':>2} {'EM':>3} {'d':>2} {'raw err':>8} "
          f"{'seeds':>6} {'1 err':>6} "
          f"{'pass 0':>8} {'pass 1':>8} {'pass 2+':>8} {'false held':>11} "
          f"{'double':>8} {'first lock':>11} {'final lock':>11} {'extra':>9} {'loaded':>9} "
          + " ".join(f"{'own<=' + str(limit):>13}" for limit in SELF_LIMITS))
    passed = True
    for memory in memories:
        for length_km in channel.FIBER_LENGTHS_KM:
            for level in channel.NOISE_LEVELS:
                decided, sent, delay = decisions(length_km, level, args.seed, args.words, mode,
                                                 memory)
                for setting in SETTINGS:
                    passed &= report(memory, length_km, level, setting, decided, sent, delay,
                                     args.starts)
    print("\nL: memory in the mode's own symbols. CW, EM: TRAIN_LOCK CHECK_WORDS and ERR_MAX "
          "(MIN_ONES 32 a word). d: delay of the decisions against the line bits. raw err: "
          "decision errors of the reset table. pass e: seeds with e errors among bits 0 to 30 "
          "whose check group locks. false held: words a false lock lasts, median / max (+n "
          "never failed within the horizon). double: runs that lock more than once. first and "
          "final lock: words from RETRAIN, median / max. extra: final minus first lock in "
          "double runs, median / max. loaded: runs that reached the load within the record. "
          "own<=n: good locks kept / false locks left if the seed word's bits 31 up must match "
          "its own prediction within n errors.")
    verdict = "pass" if passed else "FAIL"
    print(f"{name}: every false lock failed within {HORIZON} words: {verdict}")
    print(f"run {time.time() - started:.0f} s")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
