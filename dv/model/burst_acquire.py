#!/usr/bin/env python3
# =============================================================================
# burst_acquire.py : burst level fit and new transmitter acquisition times
# =============================================================================

import argparse
import multiprocessing
import pathlib
import statistics
import sys
import time

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import cases_burst as cb  # noqa: E402
import channel  # noqa: E402
import eru_model as m  # noqa: E402

SEEDS         = 20
LEVEL_WORDS   = 16
PREAMBLE_WORDS = LEVEL_WORDS + 1
TRAIN_COUNT   = 2048
TIMEOUT_MAX   = 65535
NEW_WORDS     = (1024, 256)
OTHER_WORDS   = (160, 480)
GUARD_WORDS   = (4, 16)
FIRST_GUARD   = m.BURST_LEAD + 4
GAIN_DB       = 3.0
OFFSET        = 8.0
RETRAIN_WORD  = 2
TAIL_WORDS    = 160
CHECK_WORDS   = 4
LOCK_GROUPS   = 2

NEW, KNOWN    = 5, (12, 23, 41)
MODES         = {"nrz": (m.MODE_NRZ, 5, 3), "pam4": (m.MODE_PAM4, 2, 1)}
MODE_NAMES    = {"nrz": "NRZ", "pam4": "PAM4"}
SNR_LEVEL     = "mid"

# =============================================================================
# Bounds from the specification
# =============================================================================


def fit_word(level_words=LEVEL_WORDS):
    """Index of the first word of a burst decoded with its fitted table,
    flagged word 0, under continuous input with a swapping switch in its
    flag's arrival cycle. Counted from the flag's accept cycle: the
    measurement is done K - 1 + LEVEL_DELAY cycles later, the switch's
    sequencer is idle from FLAG_ARRIVAL + COMMIT_BOUND, the fit swaps
    FIT_SWAP cycles after its serve, and word j is released in j + 4."""
    serve = max(level_words - 1 + m.LEVEL_DELAY, m.FLAG_ARRIVAL + m.COMMIT_BOUND)
    return serve + m.FIT_SWAP + 2 - (m.RELEASE_DELAY + 1)


def valid_cycle(flags, schedule, train_count, check_words=CHECK_WORDS):
    """End cycle of the save that first makes the new transmitter's profile
    valid, by the specification's steps: in each burst of it words up to
    the fit and its last word pause, the lock takes the seed on the first
    fitted word and the two check groups of a burst-mode lock after it,
    LOCK_GROUPS times CHECK_WORDS words, the buffer is complete DIVIDE_CYCLES
    after the divide starts in o(X) + 3, and the install is served from
    the fit's unlock of a burst of the profile whose next flag arrives
    later. The next swapping switch is served at that flag's arrival, or at
    the install's unlock when the flag arrives in its drain, and its save
    ends SAVE_LAT cycles after its serve."""
    first_fitted = fit_word()
    lock_words = LOCK_GROUPS * check_words
    fit_unlock = m.COMMIT_BOUND + m.FIT_BOUND
    count = 0
    complete = None
    for index, (which, length) in enumerate(schedule):
        if which != 0 or index + 1 >= len(flags):
            continue
        if complete is None:
            usable = max(0, length - (first_fitted + 2 + lock_words))
            if count + usable >= train_count:
                last = flags[index] + first_fitted + lock_words + train_count - count
                complete = last + m.LATENCY + 3 + m.DIVIDE_CYCLES
            count += usable
        following = flags[index + 1] + m.FLAG_ARRIVAL
        serve = None if complete is None else max(complete, flags[index] + m.FLAG_ARRIVAL + fit_unlock)
        if serve is not None and serve < following:
            return max(following, serve + m.INSTALL_BOUND) + m.SAVE_LAT
    return None


# =============================================================================
# One interleaved run
# =============================================================================


def transmitters(mode_name, rng):
    model_mode, memory, short = MODES[mode_name]

    def one(length_memory):
        length_km = float(rng.choice(channel.FIBER_LENGTHS_KM))
        return channel.Transmitter(length_km, mode_name, length_memory, 0.0, 0.0,
                                   channel.NOISE_SNR_DB[length_km][SNR_LEVEL])
    return [one(memory), one(memory), one(memory), one(short)]


def build_schedule(rng, new_words, train_count):
    """Bursts of the new transmitter, each followed by one of a known one in
    turn, at levels drawn within the fit's range, for enough rounds to
    reach a valid profile three times over, so that a run whose sums a
    failed group clears still reaches it. A run stops TAIL_WORDS after the
    profile becomes valid."""
    taps = new_words - fit_word() - 2 - LOCK_GROUPS * CHECK_WORDS
    rounds = 3 * (2 + int(np.ceil(train_count / max(1, taps))))
    schedule = []
    for round_index in range(rounds):
        for which, length in ((0, new_words),
                              (1 + round_index % 3, int(rng.integers(OTHER_WORDS[0], OTHER_WORDS[1] + 1)))):
            schedule.append(channel.Burst(which, length, float(rng.uniform(-GAIN_DB, GAIN_DB)),
                                          float(rng.uniform(-OFFSET, OFFSET))))
    guards = [FIRST_GUARD] + [int(rng.integers(GUARD_WORDS[0], GUARD_WORDS[1] + 1))
                              for _ in schedule[1:]]
    return schedule, guards


def run_seed(task):
    mode_name, seed, train_count, new_words = task
    started = time.time()
    model_mode = MODES[mode_name][0]
    rng = np.random.default_rng(seed)
    sources = transmitters(mode_name, rng)
    schedule, guards = build_schedule(rng, new_words, train_count)
    stream = channel.burst_stream(sources, schedule, guard_words=guards, seed=seed,
                                  preamble_words=PREAMBLE_WORDS, preamble=True,
                                  nominal_db=channel.NOMINAL_DB)
    profile_of = [NEW] + list(KNOWN)

    # known transmitters stored valid with their reset tables, the new one
    # set to its mode and L and never saved
    case = cb.BurstCase("burst_acquire")
    case.reset()
    case.write(m.ADDR_TRAIN_COUNT, train_count)
    case.write(m.ADDR_TRAIN_TIMEOUT, TIMEOUT_MAX)
    case.write(m.ADDR_BURST_CTRL, cb.burst_ctrl(level=True, save=True, words=LEVEL_WORDS))
    for source, profile in zip(sources[1:], KNOWN):
        cb.make_profile(case, profile, model_mode, source.memory,
                        level=m.reset_reference(model_mode, source.memory))
    new = sources[0]
    if (model_mode, new.memory) != (m.MODE_NRZ, m.L_MAX):
        case.profile_op(cb.SET, NEW, model_mode, new.memory)
    case.pulse()
    case.drain()

    # bursts under continuous input, RETRAIN in the new transmitter's first
    first = case.now
    starts = [first + start for start in stream.starts]
    for index, source in stream.announcements(m.BURST_LEAD):
        case.announce(profile_of[source], first + max(index, 0))
    new_start = stream.starts[0]
    model = case.model
    events = {"reject": 0, "unconfirmed": 0}
    check = model.trainer.checker.check

    def counted_check(*args, **kwargs):
        event, errors = check(*args, **kwargs)
        if event in events:
            events[event] += 1
        return event, errors

    model.trainer.checker.check = counted_check
    installs = []
    valid = None
    fitted = None
    flags = []
    clears = 0
    count = 0
    for index in range(len(stream.codes)):
        case.word(stream.codes[index], int(stream.los[index]), int(stream.burst[index]))
        if stream.burst[index]:
            flags.append(case.now - 1)
        clears += int(model.trainer.count < count and model.trainer.state != m.TRAIN_IDLE)
        count = model.trainer.count
        operation = model.operation
        if operation is not None and operation.kind == "load" and operation.serve == case.now - 1:
            installs.append(operation.serve)
        if index == new_start + RETRAIN_WORD:
            case.pulse(retrain=1)
        if fitted is None and model.trainer.state == m.TRAIN_IDLE and model.trainer.done:
            fitted = case.now - 1
        if valid is None and model.profiles[NEW].valid:
            valid = case.now - 1
        if valid is not None and case.now - 1 >= valid + TAIL_WORDS:
            break
    last = case.now - 1
    case.settle()
    if flags != starts[:len(flags)]:
        raise RuntimeError(f"flags accepted in {flags}, expected {starts[:len(flags)]}")

    # words from each flag to its burst's fitted table, for every burst fed
    # past the word of its fit
    output = {word.accept_cycle: word for word in model.finish()}
    fits = []
    late = 0
    behind_install = 0
    observed = [flag for flag in flags if flag + fit_word() < last]
    for index, flag in enumerate(observed):
        length = schedule[index].words
        flagged = output.get(flag)
        if flagged is None or "profile" in flagged.causes:
            # a flag that arrives in an install's drain is late by rule
            arrival = flag + m.FLAG_ARRIVAL
            if any(serve < arrival < serve + m.INSTALL_BOUND for serve in installs):
                behind_install += 1
            else:
                late += 1
            continue
        for offset in range(1, length):
            word = output.get(flag + offset)
            if word is None:
                break
            if word.epoch != flagged.epoch:
                fits.append(offset)
                break

    status = model.trainer.status()
    plan = [(burst.transmitter, burst.words) for burst in schedule]
    bound = valid_cycle(starts, plan, train_count)
    return dict(seed=seed, new_words=new_words, fits=fits, late=late, flags=len(observed),
                behind_install=behind_install, clears=clears,
                rejects=events["reject"] + events["unconfirmed"], unconfirmed=events["unconfirmed"],
                valid=None if valid is None else valid + 1 - flags[0],
                installed=None if fitted is None else fitted + 1 - flags[0],
                bound=None if bound is None else bound + 1 - starts[0],
                failed=bool(status >> m.TRAIN_STATUS_FAILED & 1),
                seconds=time.time() - started)


# =============================================================================
# Report
# =============================================================================


def spread(values):
    known = [value for value in values if value is not None]
    if not known:
        return "none"
    text = f"{statistics.median(known):g} / {max(known)}"
    missing = len(values) - len(known)
    return text + (f" ({missing} none)" if missing else "")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Burst level fit and new transmitter acquisition.")
    parser.add_argument("--mode", choices=sorted(MODES), default="nrz")
    parser.add_argument("--seeds", type=int, default=SEEDS)
    parser.add_argument("--first-seed", type=int, default=71)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--train-count", type=int, default=TRAIN_COUNT)
    parser.add_argument("--new-words", type=int, nargs="+", default=list(NEW_WORDS))
    args = parser.parse_args(argv)
    name = MODE_NAMES[args.mode]
    model_mode, memory, short = MODES[args.mode]

    started = time.time()
    print(f"{name} burst mode: a new transmitter at L {memory} among three known ones "
          f"(L {memory}, {memory}, {short}), one burst of a known one after each of the new one, "
          f"{OTHER_WORDS[0]} to {OTHER_WORDS[1]} words, guards of {GUARD_WORDS[0]} to "
          f"{GUARD_WORDS[1]} words, every burst at a gain within +-{GAIN_DB:g} dB and an offset "
          f"within +-{OFFSET:g} codes of the nominal level, with its preamble, {SNR_LEVEL} noise, "
          f"LEVEL_WORDS {LEVEL_WORDS}, TRAIN_COUNT {args.train_count}, {args.seeds} seeds for each "
          f"length of the new one's bursts")
    tasks = [(args.mode, args.first_seed + seed, args.train_count, words)
             for words in args.new_words for seed in range(args.seeds)]
    if args.jobs > 1:
        with multiprocessing.Pool(args.jobs) as pool:
            results = pool.map(run_seed, tasks)
    else:
        results = [run_seed(task) for task in tasks]

    print(f"{'words':>5} {'seed':>5} {'bursts':>6} {'late':>4} {'drain':>5} {'fit words min/max':>17} "
          f"{'installed':>9} {'valid profile':>13} {'bound':>6} {'clears':>6} {'rejects':>7} {'second':>6} {'s':>4}")
    for result in results:
        fits = result["fits"]
        text = f"{min(fits)}/{max(fits)}" if fits else "none"
        print(f"{result['new_words']:5d} {result['seed']:5d} {result['flags']:6d} {result['late']:4d} "
              f"{result['behind_install']:5d} {text:>17} {str(result['installed']):>9} "
              f"{str(result['valid']):>13} {str(result['bound']):>6} {result['clears']:6d} "
              f"{result['rejects']:7d} {result['unconfirmed']:6d} {result['seconds']:4.0f}")

    fits = [words for result in results for words in result["fits"]]
    expected = fit_word()
    behind = sum(result["behind_install"] for result in results)
    fit_fail = (not fits or max(fits) > expected or any(result["late"] for result in results)
                or sum(len(result["fits"]) for result in results) + behind
                < sum(result["flags"] for result in results))
    print(f"words from the flag to the fitted table, median / worst over "
          f"{len(fits)} bursts switched in time: {spread(fits)}, specification {expected}, "
          f"{behind} late by an install's drain: {'FAIL' if fit_fail else 'pass'}")

    valid_fail = False
    for words in args.new_words:
        group = [result for result in results if result["new_words"] == words]
        missed = [result["seed"] for result in group
                  if result["valid"] is None or result["bound"] is None
                  or result["valid"] > result["bound"] or result["failed"]]
        valid_fail |= bool(missed)
        clears = [result["clears"] for result in group]
        clean = [result for result in group if not result["clears"]]
        rejected = [result for result in clean if result["rejects"]]
        print(f"bursts of {words} words: words from the new transmitter's first flag to its "
              f"first valid profile, median / worst: {spread([r['valid'] for r in group])}, "
              f"bound median / worst {spread([r['bound'] for r in group])}, "
              f"{len(group) - len(missed)} of {len(group)} seeds within their bound: "
              f"{'FAIL' if missed else 'pass'}")
        print(f"bursts of {words} words: sums cleared {sum(clears)} times over {len(group)} seeds, "
              f"in {sum(1 for value in clears if value)} seeds, at most {max(clears)} in one")
        print(f"bursts of {words} words: {sum(r['rejects'] for r in group)} seed words rejected, "
              f"{sum(r['unconfirmed'] for r in group)} of them by the second check group")
        print(f"bursts of {words} words: of the {len(clean)} seeds never cleared, "
              f"{sum(1 for result in clean if result['valid'] is not None and result['bound'] is not None and result['valid'] <= result['bound'])} "
              f"within their bound, {len(rejected)} with a rejected seed word "
              f"(median {statistics.median([r['rejects'] for r in rejected]) if rejected else 0:g})")
    print(f"run {time.time() - started:.0f} s")
    return 1 if fit_fail or valid_fail else 0


if __name__ == "__main__":
    sys.exit(main())
