# =============================================================================
# cases_burst_reduced.py : burst replay cases of the reduced build
# =============================================================================

import numpy as np

import channel
import learn_table
import eru_model as m
import gen_cases as g
import cases_burst as burst

NRZ             = m.MODE_NRZ
PAM4            = m.MODE_PAM4
NRZ_DELAY       = 2
PAM4_DELAY      = 0
TRAIN_WORDS     = 256      # separate record each stored table is learned from
REFERENCE_WORDS = 16
LEVEL_WORDS     = 4
FIRST_GUARD     = m.BURST_LEAD + 4
PROBE_AFTER     = 3        # words from a flag to the probe reads

# =============================================================================
# Stored profiles
# =============================================================================


def corrected(codes):
    return np.clip(np.asarray(codes, dtype=np.int64) - 64, -64, 63)


def learned_profile(transmitter, memory, seed):
    """Table and level references of one transmitter, learned from its own
    record at its nominal level. Patterns never seen keep the reset entry."""
    bits, codes, _ = channel.burst_samples(TRAIN_WORDS * m.SYMBOLS, transmitter, seed)
    mode = PAM4 if transmitter.mode == "pam4" else NRZ
    table = m.reset_table(mode, memory)
    used = 2 ** m.pattern_width(mode, memory)
    if mode == PAM4:
        learned = learn_table.learn_pam4_table(bits, codes, memory, PAM4_DELAY, table[:used])
    else:
        learned = learn_table.learn_table(bits, codes, memory, NRZ_DELAY, table[:used])
    table[:used] = learned
    words = corrected(codes).reshape(-1, m.SAMPLES)[:REFERENCE_WORDS]
    return table, m.level_measure(list(words))


def store_profile(case, profile, mode, memory, table, level):
    """SET and LOAD give the shadow the profile's mode, L and reset table,
    the used patterns are written over it, and SAVE stores it valid."""
    case.profile_op(burst.SET, profile, mode, memory)
    case.profile_op(burst.LOAD, profile)
    for pattern in range(2 ** m.pattern_width(mode, memory)):
        case.write(m.ADDR_SHADOW_TABLE + 4 * pattern, m.table_write_data(table[pattern]))
    case.write(m.ADDR_PROFILE_LEVEL, burst.level_data(*level))
    case.profile_op(burst.SAVE, profile)


def bring_up(case, profiles, ctrl):
    case.reset()
    case.read(m.ADDR_CONFIG)
    case.write(m.ADDR_BURST_CTRL, ctrl)
    for profile, spec in profiles.items():
        store_profile(case, profile, *spec)
    for profile in profiles:
        case.info(profile)
    case.pulse()
    case.drain()


# =============================================================================
# Playing a burst stream
# =============================================================================


def play(case, stream, announcements, profile_of, probes=(m.ADDR_BURST_STATUS, m.ADDR_STATUS),
         reads=None):
    """Every word of the stream under continuous input. announcements holds
    (word index, burst number), the announcement taken with that word. The
    probe registers are read PROBE_AFTER words after each flag, and reads
    maps a word index to more registers read from there."""
    first = case.now
    for index, number in announcements:
        case.announce(profile_of[number], first + index)
    reads = {} if reads is None else reads
    flags = []
    for index in range(len(stream.codes)):
        if any(index == start + PROBE_AFTER for start in stream.starts):
            case.probe(probes)
        for address in reads.get(index, ()):
            case.read(address)
        case.word(stream.codes[index], int(stream.los[index]), int(stream.burst[index]))
        if stream.burst[index]:
            flags.append(case.now - 1)
    return flags


def lead_announcements(stream, leads):
    """(word index, burst number) with the announcement of burst k taken
    leads[k] words before its flag, or in the given word when leads[k] is
    a string naming it ('flag' for the previous flag's word, 'after' for
    the word after it)."""
    result = []
    for number, (start, lead) in enumerate(zip(stream.starts, leads)):
        previous = stream.starts[number - 1] if number else None
        if lead == "flag":
            index = previous
        elif lead == "after":
            index = previous + 1
        else:
            index = start - lead
        result.append((index, number))
    return result


def check_switches(case, flags):
    """Model checks: each switch served in its flag's arrival cycle, the
    flagged word the first decoded with its profile and unsquelched, and
    its predecessor the last decoded with the outgoing bank."""
    words = {word.accept_cycle: word for word in case.model.words}
    for number, flag in enumerate(flags):
        case.expect_switch(flag, flag + m.FLAG_ARRIVAL, f"burst {number}")
        word = words[flag]
        profile = case.flag_bursts[flag].profile
        case.check(word.bank is not None and word.bank.profile == profile and not word.squelch_causes,
                   f"burst {number}: flagged word at {flag} not decoded with profile {profile}")
        before = word.predecessor
        if before is not None:
            case.check(before.bank.profile != profile and before.bank.epoch != word.bank.epoch,
                       f"burst {number}: the word before the flag already has the new bank")


def finish(case, folder, profiles, tail=6):
    for profile in profiles:
        case.info(profile)
    case.probe((m.ADDR_STATUS, m.ADDR_BURST_STATUS, m.ADDR_IRQ_STATUS))
    case.pulse(snapshot=1)
    case.settle()
    case.read(m.ADDR_MON_BURSTS)
    case.read(m.ADDR_MON_LATE_BURSTS)
    case.settle()
    case.stop(case.line.take(tail))
    return case.finish(folder)


# =============================================================================
# Cases
# =============================================================================


def sequence_case(folder):
    """Three transmitters with profiles stored by the host (NRZ at L = 3
    and 2, PAM4 at L_p = 1), five bursts with saves on. The first three are
    announced at BURST_LEAD, the fourth in the third flag's cycle and the
    fifth in the cycle after the fourth flag, so both wait in the queue."""
    case = burst.BurstCase("reduced_burst_sequence", g.Line(16, g.SHORT, "mid", 6100))
    transmitters = [channel.Transmitter(12.0, "nrz", 3, 0.0, 0.0, 27.0),
                    channel.Transmitter(4.0, "nrz", 2, 1.0, -2.0, 27.0),
                    channel.Transmitter(2.0, "pam4", 1, -1.0, 1.0, 30.0)]
    memories = [3, 2, 1]
    profile_of = [3, 1, 2]
    stored = {}
    for index, (transmitter, memory) in enumerate(zip(transmitters, memories)):
        mode = PAM4 if transmitter.mode == "pam4" else NRZ
        nominal = channel.Transmitter(transmitter.length_km, transmitter.mode, memory, 0.0, 0.0,
                                      transmitter.snr_db)
        stored[profile_of[index]] = (mode, memory) + learned_profile(nominal, memory, 6110 + index)
    case.note("profiles 3, 1 and 2 stored by SET, LOAD, shadow writes and SAVE")
    bring_up(case, stored, burst.burst_ctrl(save=True))

    schedule = [(0, 48), (1, 48), (2, 48), (0, 44), (1, 40)]
    stream = channel.burst_stream(transmitters, schedule, guard_words=[FIRST_GUARD] + [8] * 4,
                                  seed=6120, word_symbols=m.SYMBOLS)
    leads = [m.BURST_LEAD, m.BURST_LEAD, m.BURST_LEAD, "flag", "after"]
    sources = [profile_of[source] for source in stream.sources]
    case.note("bursts of NRZ L 3, NRZ L 2, PAM4 L_p 1, NRZ L 3, NRZ L 2; the last two "
              "announced in and after the previous flag's cycle")
    flags = play(case, stream, lead_announcements(stream, leads), sources)
    words = finish(case, folder, sorted(stored))
    check_switches(case, flags)

    for profile in stored:
        case.check(case.model.profiles[profile].valid, f"profile {profile} not valid at the end")
    saved = case.model.profiles[profile_of[0]]
    case.check(saved.table is not None and np.array_equal(saved.table, stored[profile_of[0]][2]),
               "the first transmitter's save does not hold its stored table")
    case.summary.append(burst.switch_delays(case))
    return words, case


def fit_save_case(folder):
    """Profile P learned at the nominal level and profile Q of another
    fibre. P's bursts come at +3 dB and then at -1.5 dB with offsets, each
    fitted from the LEVEL_WORDS words after its flag. Only fits change P's
    bank, so the switches to Q leave P's stored table and references as the
    host saved them, and the second P burst fits the stored table afresh.
    The host then reads P back by PROFILE_INFO and a LOAD into the
    shadow."""
    case = burst.BurstCase("reduced_burst_fit_save", g.Line(16, g.SHORT, "mid", 6200))
    p_profile, q_profile = 2, 0
    nominal_p = channel.Transmitter(12.0, "nrz", 3, 0.0, 0.0, 27.0)
    nominal_q = channel.Transmitter(15.0, "nrz", 3, 0.0, 0.0, 27.0)
    table_p, level_p = learned_profile(nominal_p, 3, 6210)
    table_q, level_q = learned_profile(nominal_q, 3, 6211)
    transmitters = [channel.Transmitter(12.0, "nrz", 3, 3.0, 4.0, 27.0),
                    channel.Transmitter(15.0, "nrz", 3, 0.0, 0.0, 27.0),
                    channel.Transmitter(12.0, "nrz", 3, -1.5, -3.0, 27.0)]
    profile_of = [p_profile, q_profile, p_profile]
    case.note("P and Q stored, level fit on at LEVEL_WORDS 4, saves on")
    bring_up(case, {p_profile: (NRZ, 3, table_p, level_p), q_profile: (NRZ, 3, table_q, level_q)},
             burst.burst_ctrl(level=True, save=True, words=LEVEL_WORDS))

    schedule = [(0, 100), (1, 44), (2, 100), (1, 40)]
    stream = channel.burst_stream(transmitters, schedule, guard_words=[FIRST_GUARD, 12, 12, 12],
                                  seed=6220, word_symbols=m.SYMBOLS)
    sources = [profile_of[source] for source in stream.sources]
    fit_read = {start + 90: (m.ADDR_BURST_FIT, m.ADDR_ACTIVE_TABLE + 4 * 5)
                for start, source in zip(stream.starts, stream.sources) if source != 1}
    case.note("P at +3 dB, Q, P at -1.5 dB, Q; BURST_FIT and an active entry read after each fit")
    flags = play(case, stream, lead_announcements(stream, [m.BURST_LEAD] * len(schedule)),
                 sources, reads=fit_read)

    case.note("P read back: PROFILE_INFO, then a LOAD and the whole shadow table")
    case.info(p_profile)
    case.profile_op(burst.LOAD, p_profile)
    case.read_shadow_table()
    case.read(m.ADDR_SHADOW_INFO)
    case.pulse(staging_clear=1)
    words = finish(case, folder, (p_profile, q_profile))
    check_switches(case, flags)

    # both P bursts are fitted from the stored table, which stays as saved
    levels = [case.flag_bursts[flag].level for flag in flags]
    case.check(all(level is not None for level in levels), "a burst without a level result")
    stored = case.model.profiles[p_profile]
    case.check(stored.valid and np.array_equal(stored.table, table_p)
               and (stored.mean, stored.dev) == tuple(level_p),
               "a switch saved P, whose bank only level fits changed")
    if all(level is not None for level in levels):
        gains = []
        for number in (0, 2):
            mean, dev = levels[number]
            gain = m.level_gain(dev, level_p[1])
            gains.append(gain)
            fitted = m.level_fit_table(table_p, mean, gain, level_p[0])
            banks = [word.bank for word in case.model.words
                     if word.burst is case.flag_bursts[flags[number]] and word.bank is not None
                     and (word.bank.mean, word.bank.dev) == (mean, dev)]
            case.check(bool(banks) and all(np.array_equal(bank.entries, fitted) for bank in banks),
                       f"P burst {number} is not decoded with the stored table fitted to it")
        case.check(gains[0] > m.GAIN_ONE and gains[1] < m.GAIN_ONE,
                   f"gains {gains} are not a step up then down")
        case.summary.append(f"gains {gains[0] / m.GAIN_ONE:.3f} {gains[1] / m.GAIN_ONE:.3f}")
    case.summary.append(burst.switch_delays(case))
    return words, case


BUILDERS = [sequence_case, fit_save_case]
