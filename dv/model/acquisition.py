#!/usr/bin/env python3
# =============================================================================
# acquisition.py : words to PRBS31 lock from the reset table
# =============================================================================

import argparse
import pathlib
import statistics
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import channel  # noqa: E402
import eru_model as m  # noqa: E402
import gen_cases as g  # noqa: E402
import cases_pam4_line as pam4  # noqa: E402

LOCK_LIMIT     = 65535      # words allowed for lock at the mid level
TIMEOUT_MAX    = 65535
TRAIN_COUNT    = 2048
SEARCH_WORDS   = 1024       # line words beyond TRAIN_COUNT
SEEDS          = 6

# Mode names and the memories run by default, in each mode's own symbols.
# NRZ runs at the reset L only.
MODES          = {"nrz": m.MODE_NRZ, "pam4": m.MODE_PAM4}
MODE_NAMES     = {m.MODE_NRZ: "NRZ", m.MODE_PAM4: "PAM4"}
MEMORIES       = {m.MODE_NRZ: (m.L_MAX,),
                  m.MODE_PAM4: tuple(range(m.PAM4_L_MIN, m.PAM4_L_MAX + 1))}


def line(mode, words, length_km, level, seed):
    if mode == m.MODE_PAM4:
        return pam4.Pam4Line(words, length_km, level, seed)
    return g.Line(words, length_km, level, seed)


def enter_mode(case, mode, memory):
    """Set ENABLE and, away from the reset NRZ L, change to the mode and L
    with no words flowing. Raises when the change has not finished within
    its bound."""
    if (mode, memory) == (m.MODE_NRZ, m.L_MAX):
        case.ctrl(enable=1)
        case.drain()
        return
    case.write(m.ADDR_L_NEXT, mode << m.L_NEXT_MODE | memory)
    case.ctrl(enable=1, l_change=1)
    case.drain()
    for _ in range(m.L_CHANGE_BOUND + 4):
        status = case.peek(m.ADDR_STATUS)
        if not status >> m.STATUS_BUSY & 1 and (status >> m.STATUS_MODE & 1,
                                                status >> m.INFO_L & 7) == (mode, memory):
            return
        case.tick()
    raise RuntimeError(f"change to {MODE_NAMES[mode]} L {memory} left STATUS {status:#x}")


def acquire(length_km, level, seed, train_count, search_words, mode=m.MODE_NRZ, memory=m.L_MAX):
    """Words from the RETRAIN request to the word that first locks the
    trainer, to the word that locks it for the load and to the word that
    completes the count, and the number of locks. None where the line ran
    out first."""
    case = g.Case("acquire")
    case.line = line(mode, train_count + search_words, length_km, level, seed)
    case.watch = True
    case.reset()
    case.write(m.ADDR_TRAIN_COUNT, train_count)
    case.write(m.ADDR_TRAIN_TIMEOUT, TIMEOUT_MAX)
    enter_mode(case, mode, memory)

    # Words flow before the request, so every cycle after it outputs one.
    case.feed(m.LATENCY + 2)
    case.pulse(retrain=1)
    retrain = case.intended[-1][0]
    case.feed_while_apb()
    request = retrain.complete_cycle + 1

    locks = 0
    previous = None
    lock_words = last_words = load_words = None
    available = len(case.line.codes) // m.SAMPLES - case.line.position // m.SAMPLES - 1
    for _ in range(available):
        state = case.train_state()
        if state == m.TRAIN_ACCUMULATE and previous != m.TRAIN_ACCUMULATE:
            locks += 1
            if lock_words is None:
                lock_words = case.lock_cycle - request
        if state == m.TRAIN_LOAD:
            last_words = case.lock_cycle - request
            load_words = case.now - 3 - request
            break
        if state == m.TRAIN_IDLE and previous is not None:
            break
        previous = state
        case.line_word()
    if case.model.trainer.mode != mode:
        raise RuntimeError(f"trainer ran in mode {case.model.trainer.mode}, not {mode}")
    return lock_words, last_words, load_words, locks


def spread(values):
    known = [value for value in values if value is not None]
    if not known:
        return "none"
    text = f"{min(known)} / {statistics.median(known):g} / {max(known)}"
    missing = len(values) - len(known)
    return text + (f" ({missing} none)" if missing else "")


def memory_list(text, mode):
    if text is None:
        return MEMORIES[mode]
    memories = tuple(int(value) for value in text.split(","))
    wrong = [memory for memory in memories if not m.memory_legal(mode, memory)]
    if wrong:
        raise SystemExit(f"L {wrong} is not legal in {MODE_NAMES[mode]}")
    return memories


def main(argv=None):
    parser = argparse.ArgumentParser(description="Trainer lock time from the reset table.")
    parser.add_argument("--mode", choices=sorted(MODES), default="nrz")
    parser.add_argument("--memories", help="comma list of L in the mode's own symbols")
    parser.add_argument("--seeds", type=int, default=SEEDS)
    parser.add_argument("--train-count", type=int, default=TRAIN_COUNT)
    parser.add_argument("--search-words", type=int, default=SEARCH_WORDS)
    parser.add_argument("--first-seed", type=int, default=31)
    args = parser.parse_args(argv)
    mode = MODES[args.mode]
    name = MODE_NAMES[mode]
    memories = memory_list(args.memories, mode)

    started = time.time()
    print(f"{name}, TRAIN_LOCK defaults (CHECK_WORDS 4, ERR_MAX 128, MIN_ONES 128), "
          f"TRAIN_COUNT {args.train_count}, {args.seeds} seeds")
    print("words from the RETRAIN request to the word that locks or completes the count, "
          "min / median / max")
    print(f"{'L':>2} {'fiber':>6} {'noise':>6} {'SNR dB':>7} {'first lock':>18} {'last lock':>18} "
          f"{'load request':>22} {'locks':>6}")
    failed = False
    for memory in memories:
        for length_km in channel.FIBER_LENGTHS_KM:
            for level in channel.NOISE_LEVELS:
                results = [acquire(length_km, level, args.first_seed + seed, args.train_count,
                                   args.search_words, mode, memory) for seed in range(args.seeds)]
                lock, last, load = ([result[column] for result in results] for column in range(3))
                locks = max(result[3] for result in results)
                print(f"{memory:2d} {length_km:4g}km {level:>6} "
                      f"{channel.NOISE_SNR_DB[length_km][level]:7.1f} "
                      f"{spread(lock):>18} {spread(last):>18} {spread(load):>22} {locks:6d}",
                      flush=True)
                if level == "mid" and any(words is None or words > LOCK_LIMIT for words in lock):
                    failed = True
    verdict = "FAIL" if failed else "pass"
    print(f"requirement: {name} lock within {LOCK_LIMIT} words at the mid level: {verdict}")
    print(f"run {time.time() - started:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
