# =============================================================================
# cases_cover.py : top-level cases for the test plan's cover points
# =============================================================================

import gen_cases as g
import eru_model as m

TRAIN_WORDS = 96


# =============================================================================
# Reset in every sequencer phase and trainer state
# =============================================================================

def reset_now(case, write):
    """One reset cycle with a word, then an APB access set up in the first
    cycle after it."""
    case.tick(rst_n=0, valid=1, codes=next(case.line))
    if write:
        case.write_in(case.now + 1, m.ADDR_TRAIN_COUNT, TRAIN_WORDS)
    else:
        case.read_in(case.now + 1, m.ADDR_STATUS)
    case.line_word()
    case.line_word()


def start_training(case):
    case.write(m.ADDR_TRAIN_COUNT, TRAIN_WORDS)
    case.pulse(retrain=1)
    case.feed_while_apb()


def reset_states_case(folder):
    case = g.Case("reset_in_every_state")
    case.line = g.Line(2600, g.SHORT, "clean", 2400)
    case.reset()

    case.note("reset in the lock state")
    start_training(case)
    case.feed_until(lambda c: c.train_state() == m.TRAIN_LOCK, 20, "lock state")
    case.feed(2)
    reset_now(case, write=False)

    case.note("reset in the accumulate state")
    start_training(case)
    case.feed_until(lambda c: c.train_state() == m.TRAIN_ACCUMULATE, 400, "accumulate state")
    case.feed(4)
    reset_now(case, write=True)

    case.note("reset in the load state during the divide")
    start_training(case)
    case.feed_until(lambda c: c.train_state() == m.TRAIN_LOAD, 600, "load request")
    reset_now(case, write=False)

    case.note("reset in the drain of a training install")
    start_training(case)
    case.feed_until(lambda c: c.train_state() == m.TRAIN_LOAD, 600, "load request")
    case.feed_until(lambda c: c.status_bit(m.STATUS_BUSY) == 1,
                    m.DIVIDE_CYCLES + 2 * m.INSTALL_BOUND, "install serve")
    case.feed(m.INSTALL_BOUND // 2)
    reset_now(case, write=True)

    case.note("reset in the drain after a commit")
    case.ctrl(enable=1, commit=1)
    case.feed_while_apb()
    case.feed_until(lambda c: c.status_bit(m.STATUS_BUSY) == 1, 8, "commit serve")
    case.feed(m.D_DRAIN // 2)
    reset_now(case, write=False)

    case.note("reset in the writes of an L change")
    case.write(m.ADDR_L_NEXT, 3)
    case.ctrl(enable=1, l_change=1)
    case.feed_while_apb()
    case.feed_until(lambda c: c.status_bit(m.STATUS_BUSY) == 1, 8, "L change serve")
    case.feed(m.L_CHANGE_WRITES // 2)
    reset_now(case, write=True)

    case.note("reset with the sequencer idle and the trainer idle")
    case.feed(8)
    reset_now(case, write=False)
    case.read(m.ADDR_TRAIN_STATUS)
    case.read(m.ADDR_STATUS)
    case.feed_while_apb()
    case.finish_line(4)
    return case.finish(folder), case


# =============================================================================
# Trainer causes
# =============================================================================

def train_causes_case(folder):
    case = g.Case("train_retrain_and_failed_group")
    case.line = g.Line(900, g.SHORT, "clean", 2420)
    case.watch = True
    case.reset()
    case.write(m.ADDR_TRAIN_COUNT, 4 * TRAIN_WORDS)
    case.note("commit of the reset table, so that words leave unsquelched")
    case.pulse(commit=1)
    case.pulse(retrain=1)
    case.feed_while_apb()

    case.note("RETRAIN in the lock state")
    case.feed(2)
    case.read_training()
    case.pulse(retrain=1)
    case.feed_while_apb()

    case.note("RETRAIN in the accumulate state")
    case.feed_until(lambda c: c.train_state() == m.TRAIN_ACCUMULATE, 400, "accumulate state")
    case.feed(4)
    case.read_training()
    case.pulse(retrain=1)
    case.feed_while_apb()

    case.note("random words in accumulation fail a check group")
    case.feed_until(lambda c: c.train_state() == m.TRAIN_ACCUMULATE, 400, "accumulate state")
    case.feed(8)
    prbs = case.line
    case.line = g.Line(16, g.SHORT, "clean", 2421, source="random")
    case.feed(8)
    case.line = prbs
    case.feed_until(lambda c: c.train_state() == m.TRAIN_LOCK, m.RELEASE_TO_OUT + 40, "failed group")
    case.read_training()
    case.feed_while_apb()

    case.note("lock again on the line")
    case.feed_until(lambda c: c.train_state() == m.TRAIN_ACCUMULATE, 400, "accumulate state")
    case.read_training()
    case.feed_while_apb()
    case.finish_line(4)
    return case.finish(folder), case


# =============================================================================
# L changes between 3, 4 and 5
# =============================================================================

def l_steps_case(folder):
    case = g.Case("l_change_5_4_3_4_5")
    table = g.learned_table(g.LONG, "clean", 2410)
    words, _ = g.channel_words(1400, g.LONG, "clean", 2411)
    feed = iter(words)
    g.bring_up(case, table)
    case.stream(g.take(feed, 10))
    for memory in (4, 3, 4, 5):
        case.note(f"L change to {memory} in traffic, tables read back")
        case.write(m.ADDR_L_NEXT, memory)
        if memory == 5:
            case.note("with a commit in the same write")
            case.ctrl(enable=1, commit=1, l_change=1)
        else:
            case.ctrl(enable=1, l_change=1)
        case.stream_while_apb(feed)
        case.stream(g.take(feed, m.L_CHANGE_BOUND + 4))
        case.read(m.ADDR_STATUS)
        case.read(m.ADDR_ACTIVE_INFO)
        case.read_active_table()
        case.stream_while_apb(feed)
        case.stream(g.take(feed, 10))
    case.stop(g.take(feed, 2))
    return case.finish(folder), case


BUILDERS = [reset_states_case, train_causes_case, l_steps_case]
