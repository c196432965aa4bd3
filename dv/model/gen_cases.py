#!/usr/bin/env python3
# =============================================================================
# gen_cases.py : top-level test cases from the reference model
# =============================================================================

import argparse
import collections
import copy
import importlib
import itertools
import os
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

# The model takes its sizes at import, so the reduced build is selected
# before it is imported.
if __name__ == "__main__" and "--reduced" in sys.argv[1:]:
    os.environ["ERU_REDUCED"] = "1"

import channel  # noqa: E402
import learn_table  # noqa: E402
import eru_model as m  # noqa: E402
import cases_cover  # noqa: E402

IDLE_LINE = "1 0 0 - -"
DATA_DIGITS = m.SAMPLES * m.SAMPLE_W // 4
WORD_DIGITS = m.SYMBOLS // 4
TRAIN_SYMBOLS = 2 ** 15
# The NRZ cases keep their 60,000 cycles. The PAM4 line cases and the
# mode-change cases add 20,000 each, because every mode change is followed by
# a training load of 822 cycles even at a short TRAIN_COUNT. The burst cases of
# the level fit on the preamble add 5,000, because a burst that is fitted must
# outlast the 163 cycles for which its fit holds the sequencer. The training
# cases add 25,000, because every training run now divides for 781 cycles
# before its install, a run that meets an L change divides twice, and a burst
# of a new transmitter pauses the run for 121 words before its fit. The
# install after a clear of BURST_CTRL.ENABLE and the longest shadow write wait
# add 1,500, because that buffer waits out its divide in a burst of another
# profile. The cases of the second check group of a burst-mode lock add 500.
# The cases of a switch without a swap in a copy cycle or at the end of a LOAD,
# and of an invalid profile's PROFILE_INFO, add 3,000, because each waits out
# a level fit of 121 cycles before the flag that it places. The late switch
# after a host LOAD and COMMIT and the double queue release add 1,000. The
# cases of a flag of the active profile in the swap cycle of a commit, an L
# change, a level fit or an install, or in the first busy cycle of a host
# profile operation, and of a swapping switch behind a copy, add 5,920. The
# cases of late switches behind a change or fit after a LOAD, of a flag in a
# switch's serve cycle, of the prefetch status and of PROFILE_INFO after every
# route that writes a profile add 3,657. The cases of the announcement queue,
# the longest late switch and the waits, lead and spacing of a switch at their
# limits add 5,886. The resets placed in the serve, swap, copy and save cycles
# of sequencer, host and burst operations add 5,956, most of it two training
# divides.
CYCLE_BUDGET = 157419
CASE_MODULES = ("cases_pam4_line", "cases_pam4_modes", "cases_pam4_probe", "cases_burst", "cases_pending",
                "cases_burst_train", "cases_burst_enable_install", "cases_burst_fitted", "cases_burst_switch",
                "cases_burst_fitted_more", "cases_burst_store_more", "cases_burst_queue_more", "cases_reset_more")
# The reduced cases also run on the synthesized netlist, where a cycle costs
# far more than in Verilator, so they keep a budget of their own. The longest
# late switch and the least lead at the reduced sizes add 824.
REDUCED_MODULES = ("cases_pam4_reduced", "cases_burst_reduced", "cases_burst_queue_reduced")
REDUCED_CYCLE_BUDGET = 4824
# Reduced cases that the test target replays from its own reduced build, each
# module's RACE list: the mode race, a switch behind a drain longer than a
# host LOAD, and the longest late switch and the least lead at the reduced
# sizes, which only those sizes give.
RACE_MODULES = ("cases_pam4_reduced", "cases_burst_switch", "cases_burst_queue_reduced")

TrainStatus = collections.namedtuple("TrainStatus", "state failed done count")

# =============================================================================
# Stimulus and expected-word files
# =============================================================================


def codes_to_hex(codes):
    codes = np.asarray(codes, dtype=np.uint8)
    bits = (codes[:, None] >> np.arange(m.SAMPLE_W)) & 1
    value = int.from_bytes(np.packbits(bits.reshape(-1)[::-1]).tobytes(), "big")
    return f"{value:0{DATA_DIGITS}x}"


def hex_to_codes(text):
    value = int(text, 16)
    return np.array([(value >> (m.SAMPLE_W * i)) & 0x7F for i in range(m.SAMPLES)], dtype=np.uint8)


def transfer_text(transfer):
    if transfer.write:
        return (f"W:{transfer.address:03x}:{transfer.data:08x}:{transfer.strobe:x}:"
                f"{int(transfer.error)}")
    data = "x" if transfer.read_data is None else f"{transfer.read_data:08x}"
    free = f":{transfer.free:08x}" if transfer.free and transfer.read_data is not None else ""
    return f"R:{transfer.address:03x}:{data}:{int(transfer.error)}{free}"


def burst_text(cycle):
    """The burst flag and the announced profile, left out when both are
    absent so that files without burst mode keep five fields a line."""
    flag = int(getattr(cycle, "burst", 0))
    announced = getattr(cycle, "announce_valid", 0)
    if not flag and not announced:
        return ""
    profile = f"{getattr(cycle, 'announce_profile', 0):02x}" if announced else "-"
    return f" {flag} {profile}"


def cycle_text(cycle):
    data = "-" if cycle.codes is None else codes_to_hex(cycle.codes)
    apb = "-" if cycle.apb is None else transfer_text(cycle.apb)
    return f"{cycle.rst_n} {cycle.valid} {cycle.los} {data} {apb}{burst_text(cycle)}"


def write_stim(path, cycles, comments):
    lines = []
    idle = 0
    for index, cycle in enumerate(cycles):
        text = cycle_text(cycle)
        if text == IDLE_LINE and index not in comments:
            idle += 1
            continue
        if idle:
            lines.append(f"I {idle}")
            idle = 0
        lines.extend(f"# {comment}" for comment in comments.get(index, []))
        lines.append(text)
    if idle:
        lines.append(f"I {idle}")
    lines.append("E")
    path.write_text("\n".join(lines) + "\n")


def write_exp(path, words, name):
    lines = [f"# {name}: {len(words)} words"]
    for word in words:
        burst = " 1" if getattr(word, "burst", False) else ""
        lines.append(f"{word.cycle} {word.accept_cycle} {int(word.squelch)} "
                     f"{word.epoch:x} {word.data:0{WORD_DIGITS}x}{burst}")
    path.write_text("\n".join(lines) + "\n")


def parse_transfer(text):
    parts = text.split(":")
    if parts[0] == "W" and len(parts) == 5:
        transfer = m.Transfer(True, int(parts[1], 16), int(parts[2], 16), int(parts[3], 16))
        transfer.error = parts[4] == "1"
        return transfer
    if parts[0] == "R" and len(parts) in (4, 5):
        transfer = m.Transfer(False, int(parts[1], 16))
        transfer.read_data = None if parts[2] == "x" else int(parts[2], 16)
        transfer.error = parts[3] == "1"
        transfer.free = int(parts[4], 16) if len(parts) == 5 else 0
        return transfer
    raise ValueError(f"bad APB field {text!r}")


def read_stim(path):
    """Cycles of a stimulus file; APB transfers carry their expectations."""
    cycles = []
    for number, line in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        fields = line.split(" ")
        if fields[0] == "E" and len(fields) == 1:
            return cycles
        if fields[0] == "I" and len(fields) == 2:
            cycles.extend(m.Cycle() for _ in range(int(fields[1])))
            continue
        if len(fields) not in (5, 7) or any(f not in "01" for f in fields[:3]):
            raise ValueError(f"{path}:{number}: bad line")
        codes = None
        if fields[3] != "-":
            if len(fields[3]) != DATA_DIGITS:
                raise ValueError(f"{path}:{number}: data is not {DATA_DIGITS} digits")
            codes = hex_to_codes(fields[3])
        apb = None if fields[4] == "-" else parse_transfer(fields[4])
        cycle = m.Cycle(int(fields[0]), int(fields[1]), int(fields[2]), codes, apb)
        if len(fields) == 7:
            if fields[5] not in "01":
                raise ValueError(f"{path}:{number}: bad burst flag")
            cycle.burst = int(fields[5])
            cycle.announce_valid = int(fields[6] != "-")
            cycle.announce_profile = 0 if fields[6] == "-" else int(fields[6], 16)
        cycles.append(cycle)
    raise ValueError(f"{path}: no E line")


def read_exp(path, burst=False):
    """Expected words as tuples; burst=True adds the o_dec_burst bit."""
    words = []
    for line in pathlib.Path(path).read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        fields = line.split(" ")
        if len(fields) == 5:
            fields.append("0")
        if len(fields) != 6:
            raise ValueError(f"{path}: bad line {line!r}")
        cycle, accept, squelch, epoch, data, flag = fields
        if len(data) != WORD_DIGITS or squelch not in "01" or flag not in "01":
            raise ValueError(f"{path}: bad line {line!r}")
        word = (int(cycle), int(accept), int(squelch), int(epoch, 16), int(data, 16))
        words.append(word + (int(flag),) if burst else word)
    return words


# =============================================================================
# Case builder
# =============================================================================


class Case:
    """A stimulus built cycle by cycle while the model runs beside it."""

    def __init__(self, name):
        self.name = name
        self.model = m.Model()
        self.cycles = []
        self.comments = {}
        self.queue = []
        self.scheduled = {}
        self.intended = []
        self.line = None
        self.origin = {}
        self.tracking = 0
        self.watch = False
        self.train_last = None
        self.lock_cycle = None
        self.problems = []
        self.summary = []

    @property
    def now(self):
        return len(self.cycles)

    def note(self, text, cycle=None):
        self.comments.setdefault(self.now if cycle is None else cycle, []).append(text)

    def tick(self, rst_n=1, valid=0, los=0, codes=None):
        apb = self.scheduled.pop(self.now, None)
        ready = rst_n and self.model.previous_rst_n and not self.model.apb_busy
        if apb is None and self.queue and not self.scheduled and ready:
            apb = self.queue.pop(0)
        cycle = m.Cycle(rst_n, valid, los, None if codes is None else np.asarray(codes, np.uint8), apb)
        self.model.step(cycle)
        self.cycles.append(cycle)
        if self.watch:
            self.watch_trainer()
        return cycle

    def watch_trainer(self):
        # Trainer state is applied in o(N) + 2, so the word whose check
        # group locked left the decision port three cycles before the
        # first read of the accumulate state.
        state = self.train_state()
        if state == m.TRAIN_ACCUMULATE and self.train_last != m.TRAIN_ACCUMULATE:
            self.lock_cycle = self.now - 3
        self.train_last = state

    # -------------------------------------------------------------------------
    # APB
    # -------------------------------------------------------------------------

    def transfer(self, write, address, data=0, strobe=0xF, error=False):
        transfer = m.Transfer(write, address, data, strobe)
        self.intended.append((transfer, error))
        return transfer

    def write(self, address, data, strobe=0xF, error=False):
        self.queue.append(self.transfer(True, address, data, strobe, error))

    def read(self, address, error=False):
        self.queue.append(self.transfer(False, address, error=error))

    def write_in(self, cycle, address, data, strobe=0xF, error=False):
        """Write whose access phase is the given cycle; the caller ticks."""
        self.schedule(cycle - 1, self.transfer(True, address, data, strobe, error))

    def read_in(self, cycle, address, error=False):
        self.schedule(cycle - 1, self.transfer(False, address, error=error))

    def schedule(self, setup, transfer):
        if setup < self.now or setup in self.scheduled or self.queue:
            raise RuntimeError(f"{self.name}: cannot set up a transfer in cycle {setup}")
        self.scheduled[setup] = transfer

    def drain(self):
        while self.queue or self.scheduled or self.model.apb_busy:
            self.tick()

    def idle(self, count):
        for _ in range(count):
            self.tick()

    def idle_until(self, cycle):
        while self.now < cycle:
            self.tick()

    # -------------------------------------------------------------------------
    # Common sequences
    # -------------------------------------------------------------------------

    def reset(self, cycles=2):
        for _ in range(cycles):
            self.tick(rst_n=0)
        self.tick()

    def load_table(self, table):
        for pattern, entry in enumerate(np.asarray(table)):
            self.write(m.ADDR_SHADOW_TABLE + 4 * pattern, m.table_write_data(entry))

    @staticmethod
    def ctrl_data(enable=1, commit=0, l_change=0, staging_clear=0, track_enable=0,
                  retrain=0, snapshot=0):
        return (enable << m.CTRL_ENABLE) | (commit << m.CTRL_COMMIT) \
            | (l_change << m.CTRL_L_CHANGE) | (staging_clear << m.CTRL_STAGING_CLEAR) \
            | (track_enable << m.CTRL_TRACK_ENABLE) | (retrain << m.CTRL_RETRAIN) \
            | (snapshot << m.CTRL_SNAPSHOT)

    def ctrl(self, error=False, **fields):
        self.write(m.ADDR_CTRL, self.ctrl_data(**fields), error=error)

    def read_tables(self):
        for base in (m.ADDR_ACTIVE_TABLE, m.ADDR_SHADOW_TABLE):
            for pattern in range(m.PATTERNS):
                self.read(base + 4 * pattern)

    def word(self, codes, los=0):
        return self.tick(valid=1, los=los, codes=codes)

    def stream(self, words, los=None, gaps=None):
        """Present words back to back, with optional idle cycles before
        each (gaps) and optional LOS flags."""
        for index, codes in enumerate(words):
            for _ in range(0 if gaps is None else gaps[index]):
                self.tick()
            self.word(codes, 0 if los is None else los[index])

    def stream_while_apb(self, feed):
        while self.queue or self.scheduled or self.model.apb_busy:
            self.word(next(feed))

    def stop(self, words):
        """Present the last words with ENABLE cleared in the cycle of the
        final one, so every word leaves at the continuous latency."""
        feed = iter(words)
        self.stream_while_apb(feed)
        rest = list(feed)
        self.stream(rest[:-2])
        self.write_in(self.now + 1, m.ADDR_CTRL, 0)
        self.stream(rest[-2:])

    # -------------------------------------------------------------------------
    # Line words and control
    # -------------------------------------------------------------------------

    def pulse_data(self, **fields):
        fields.setdefault("enable", 1)
        fields.setdefault("track_enable", self.tracking)
        return self.ctrl_data(**fields)

    def pulse(self, error=False, **fields):
        self.write(m.ADDR_CTRL, self.pulse_data(**fields), error=error)

    def pulse_in(self, cycle, **fields):
        self.write_in(cycle, m.ADDR_CTRL, self.pulse_data(**fields))

    def line_word(self, los=0):
        self.origin[self.now] = self.line.position
        return self.word(next(self.line), los)

    def feed(self, count, los=0, gaps=None):
        for index in range(count):
            for _ in range(0 if gaps is None else gaps[index]):
                self.tick()
            self.line_word(los)

    def feed_while_apb(self, los=0):
        count = 0
        while self.queue or self.scheduled or self.model.apb_busy:
            self.line_word(los)
            count += 1
        return count

    def feed_until(self, predicate, limit, what):
        """Line words until predicate(case) holds for a read in the next
        cycle. Returns the number of words."""
        for count in range(limit + 1):
            if predicate(self):
                return count
            if count < limit:
                self.line_word()
        raise RuntimeError(f"{self.name}: no {what} within {limit} words")

    def finish_line(self, count):
        self.stop(self.line.take(count))

    # -------------------------------------------------------------------------
    # Model state, read without a bus transfer
    # -------------------------------------------------------------------------

    def peek(self, address):
        return self.model.read_register(address)[0]

    def status_bit(self, bit):
        value = self.peek(m.ADDR_STATUS)
        return None if value is None else value >> bit & 1

    def train_status(self):
        value = self.peek(m.ADDR_TRAIN_STATUS)
        if value is None:
            return None
        return TrainStatus(value & 3, value >> m.TRAIN_STATUS_FAILED & 1,
                           value >> m.TRAIN_STATUS_DONE & 1, value >> m.TRAIN_STATUS_COUNT & 0x7FFFF)

    def train_state(self):
        status = self.train_status()
        return None if status is None else status.state

    def active_table(self):
        table = np.empty((m.PATTERNS, m.PHASES), dtype=np.int64)
        for pattern in range(m.PATTERNS):
            word = self.peek(m.ADDR_ACTIVE_TABLE + 4 * pattern)
            table[pattern] = (m.signed(word, 16), m.signed(word >> 16, 16))
        return table

    def fork(self):
        """A copy that replays this stimulus into a fresh model, so that
        builders can look ahead without changing their own stimulus."""
        def clone(transfer):
            if transfer is None:
                return None
            return m.Transfer(transfer.write, transfer.address, transfer.data, transfer.strobe)

        twin = Case(self.name)
        for cycle in self.cycles:
            copied = m.Cycle(cycle.rst_n, cycle.valid, cycle.los, cycle.codes, clone(cycle.apb))
            twin.model.step(copied)
            twin.cycles.append(copied)
        twin.queue = [clone(transfer) for transfer in self.queue]
        twin.scheduled = {setup: clone(transfer) for setup, transfer in self.scheduled.items()}
        twin.line = None if self.line is None else self.line.copy()
        twin.tracking = self.tracking
        twin.watch = self.watch
        twin.train_last = self.train_last
        twin.lock_cycle = self.lock_cycle
        return twin

    def find(self, predicate, limit, what):
        """First cycle from now in which a read sees predicate hold, with
        line words and no other stimulus."""
        twin = self.fork()
        twin.feed_until(predicate, limit, what)
        return twin.now

    # -------------------------------------------------------------------------
    # Reads and checks
    # -------------------------------------------------------------------------

    def read_active_table(self):
        for pattern in range(m.PATTERNS):
            self.read(m.ADDR_ACTIVE_TABLE + 4 * pattern)

    def read_shadow_table(self):
        for pattern in range(m.PATTERNS):
            self.read(m.ADDR_SHADOW_TABLE + 4 * pattern)

    def read_monitor(self):
        for address in m.MONITOR_REGISTERS:
            self.read(address)
        self.read(m.ADDR_STATUS)

    def read_training(self):
        self.read(m.ADDR_TRAIN_STATUS)
        self.read(m.ADDR_STATUS)

    def check(self, condition, text):
        if not condition:
            self.problems.append(text)

    # -------------------------------------------------------------------------
    # Output
    # -------------------------------------------------------------------------

    def finish(self, folder):
        self.drain()
        words = self.model.finish()
        for transfer, error in self.intended:
            if transfer.complete_cycle is None:
                raise RuntimeError(f"{self.name}: transfer at {transfer.setup_cycle} never completed")
            if transfer.error != error:
                raise RuntimeError(f"{self.name}: transfer to {transfer.address:#x} in cycle "
                                   f"{transfer.setup_cycle} gave PSLVERR {transfer.error}")
        if folder is not None:
            folder = pathlib.Path(folder)
            write_stim(folder / f"{self.name}.stim", self.cycles, self.comments)
            write_exp(folder / f"{self.name}.exp", words, self.name)
        return words


# =============================================================================
# Sample sources
# =============================================================================


def channel_words(count, length_km, level, seed, bits=None):
    """ADC codes (count x 256) and transmitted bits from the channel model,
    with random line bits unless bits are given."""
    config = channel.case_config(length_km, level)
    symbols = count * m.SYMBOLS
    if bits is None:
        config.source = "random"
        line, codes = channel.simulate(symbols, config, seed)
        return codes.reshape(count, m.SAMPLES), line
    rng = np.random.default_rng(seed)
    total, first = channel.record_layout(symbols)
    extended = rng.integers(0, 2, size=total, dtype=np.uint8)
    extended[first:first + symbols] = bits
    clean = channel.noiseless_samples(extended, symbols, config)
    noise = channel.unit_noise_samples(total, symbols, rng)
    codes = channel.agc_adc(clean + channel.noise_sigma(config.snr_db) * noise)
    return codes.reshape(count, m.SAMPLES), np.asarray(bits, dtype=np.uint8)


def learned_table(length_km, level, seed, memory=m.L_MAX, delay=2):
    """Table learned from a separate random-bit training record, with the
    reset table where a pattern is never seen."""
    config = channel.case_config(length_km, level)
    config.source = "random"
    bits, codes = channel.simulate(TRAIN_SYMBOLS, config, seed)
    default = m.reset_table()[:2 ** (memory + 1)]
    table = learn_table.learn_table(bits, codes, memory, delay, default)
    full = m.reset_table()
    full[:len(table)] = table
    return full


class Line:
    """ADC codes of one continuous line, taken a word at a time. A slip moves
    the word boundary against the line."""

    def __init__(self, count, length_km, level, seed, source="prbs31", bits=None,
                 pmd_period=None, margin=8, mode="nrz"):
        config = channel.case_config(length_km, level, pmd=pmd_period is not None, mode=mode)
        if pmd_period is not None:
            config.dgd_period_symbols = pmd_period
        symbols = (count + margin) * m.SYMBOLS
        if bits is None:
            config.source = source
            self.bits, codes = channel.simulate(symbols, config, seed)
        else:
            bits = np.asarray(bits, dtype=np.uint8)[:symbols]
            symbols = len(bits)
            rng = np.random.default_rng(seed)
            total, first = channel.record_layout(symbols, mode)
            extended = rng.integers(0, 2, size=total, dtype=np.uint8)
            extended[first:first + symbols] = bits
            clean = channel.noiseless_samples(extended, symbols, config)
            noise = channel.unit_noise_samples(total, symbols, rng)
            codes = channel.agc_adc(clean + channel.noise_sigma(config.snr_db) * noise)
            self.bits = bits
        self.codes = np.asarray(codes, dtype=np.uint8)
        self.position = 0

    def copy(self):
        return copy.copy(self)

    def __iter__(self):
        return self

    def __next__(self):
        end = self.position + m.SAMPLES
        if end > len(self.codes):
            raise RuntimeError("line has no more samples")
        word = self.codes[self.position:end]
        self.position = end
        return word

    def take(self, count):
        return [next(self) for _ in range(count)]

    def slip(self, symbols):
        self.position += m.PHASES * symbols

    def table(self, words, memory=m.L_MAX, delay=2):
        """Table learned from the first words of the line and its known bits,
        reset-table entries where a pattern is never seen."""
        symbols = words * m.SYMBOLS
        default = m.reset_table()[:2 ** (memory + 1)]
        learned = learn_table.learn_table(self.bits[:symbols], self.codes[:2 * symbols],
                                          memory, delay, default)
        full = m.reset_table()
        full[:len(learned)] = learned
        return full


# =============================================================================
# Cases
# =============================================================================

LEVELS = ("clean", "mid", "dirty")
LENGTHS = tuple(channel.FIBER_LENGTHS_KM)
SHORT, LONG = LENGTHS


def take(feed, count):
    return [next(feed) for _ in range(count)]


def bring_up(case, table):
    case.reset()
    case.read(m.ADDR_ID)
    case.read(m.ADDR_VERSION)
    case.read(m.ADDR_CONFIG)
    case.note("table load and commit with ENABLE")
    case.load_table(table)
    case.ctrl(enable=1, commit=1)
    case.drain()


def equalization_case(folder, length_km, level, seed, memory_next=None):
    suffix = "" if memory_next is None else f"_l{memory_next}"
    case = Case(f"eq_{int(length_km)}km_{level}{suffix}")
    table = learned_table(length_km, level, seed)
    words, _ = channel_words(600, length_km, level, seed + 1)
    feed = iter(words)
    bring_up(case, table)
    if memory_next is not None:
        case.stream(take(feed, 20))
        case.note(f"L change to {memory_next} in traffic")
        case.write(m.ADDR_L_NEXT, memory_next)
        case.ctrl(enable=1, l_change=1)
        case.stream(take(feed, m.L_CHANGE_BOUND + 8))
        case.read(m.ADDR_STATUS)
        case.read(m.ADDR_ACTIVE_INFO)
        case.read(m.ADDR_ACTIVE_TABLE + 4 * 3)
    case.stop(list(feed))
    return case.finish(folder), case


def commit_in_traffic_case(folder):
    case = Case("commit_in_traffic")
    table_a = learned_table(SHORT, "mid", 11)
    table_b = learned_table(SHORT, "mid", 12)
    table_b[9] = -table_b[9]
    words, _ = channel_words(460, SHORT, "mid", 13)
    feed = iter(words)
    bring_up(case, table_a)
    case.stream(take(feed, 10))

    case.note("second table staged in traffic")
    case.load_table(table_b)
    case.read(m.ADDR_STATUS)
    case.stream_while_apb(feed)

    case.note("commit, a second commit while busy, a shadow write in the drain")
    w = case.now + 2
    case.write_in(w, m.ADDR_CTRL, case.ctrl_data(commit=1))
    case.write_in(w + 2, m.ADDR_CTRL, case.ctrl_data(commit=1))
    case.read_in(w + 4, m.ADDR_STATUS)
    case.write_in(w + 6, m.ADDR_SHADOW_TABLE + 4 * 9, m.table_write_data(table_a[9]))
    case.stream_while_apb(feed)
    case.read(m.ADDR_STATUS)
    case.stream_while_apb(feed)
    case.stream(take(feed, m.COMMIT_BOUND + 4))
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_IRQ_STATUS)
    case.read(m.ADDR_ACTIVE_TABLE + 4 * 9)
    case.stream_while_apb(feed)
    case.stop(take(feed, 40))
    return case.finish(folder), case


def commit_idle_case(folder, name, enable, edge):
    """Commit and L change with no words flowing. BUSY is read in the first
    cycle after the serve and, by edge, in the last busy cycle (0) or the
    first idle one (1)."""
    case = Case(name)
    table = learned_table(LONG, "mid", 21 + edge)
    words, _ = channel_words(80, LONG, "mid", 23 + edge)
    case.reset()
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.load_table(table)
    case.ctrl(enable=enable)
    case.drain()
    case.idle(3)

    case.note("host commit with no words flowing")
    w = case.now + 2
    serve = w + 1
    case.write_in(w, m.ADDR_CTRL, case.ctrl_data(enable=enable, commit=1))
    case.read_in(serve + 1, m.ADDR_STATUS)
    case.read_in(serve + m.COMMIT_BOUND - 1 + edge, m.ADDR_STATUS)
    case.drain()
    case.read(m.ADDR_IRQ_STATUS)
    case.write(m.ADDR_IRQ_STATUS, m.IRQ_MASK)
    case.read(m.ADDR_IRQ_STATUS)
    case.drain()

    case.note("host commit with a shadow write waiting in the drain")
    w = case.now + 2
    serve = w + 1
    case.write_in(w, m.ADDR_CTRL, case.ctrl_data(enable=enable, commit=1))
    case.read_in(serve + 1, m.ADDR_SHADOW_INFO)
    case.write_in(serve + 3, m.ADDR_SHADOW_TABLE + 4 * 5, m.table_write_data(table[5] + 1))
    case.drain()
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_SHADOW_TABLE + 4 * 5)
    case.read(m.ADDR_SHADOW_INFO)

    case.note("L change to 4 with no words flowing")
    case.write(m.ADDR_L_NEXT, 4)
    case.drain()
    w = case.now + 2
    serve = w + 1
    case.write_in(w, m.ADDR_CTRL, case.ctrl_data(enable=enable, l_change=1))
    case.read_in(serve + 1, m.ADDR_STATUS)
    case.read_in(serve + m.PATTERNS + 2, m.ADDR_ACTIVE_INFO)
    case.read_in(serve + m.L_CHANGE_BOUND - 1 + edge, m.ADDR_STATUS)
    case.drain()
    case.read(m.ADDR_IRQ_STATUS)
    case.read(m.ADDR_SHADOW_INFO)
    case.ctrl(enable=1)
    case.drain()

    case.note("words carry the latest epoch")
    case.stop(words)
    return case.finish(folder), case


def gaps_case(folder):
    case = Case("gaps_and_hold")
    table = learned_table(SHORT, "clean", 31)
    words, _ = channel_words(60, SHORT, "clean", 32)
    bring_up(case, table)
    gaps = [0] * 60
    gaps[10] = 1
    gaps[20] = m.HOLD_MAX
    gaps[30] = m.HOLD_MAX + 1
    gaps[40] = 2 * m.HOLD_MAX
    case.note("gaps of 1, HOLD_MAX, HOLD_MAX + 1 and 2 HOLD_MAX cycles")
    case.stream(words[:50], gaps=gaps[:50])
    case.note("input stopped")
    case.idle(80)
    case.stream(words[50:], gaps=gaps[50:])
    case.idle(80)
    return case.finish(folder), case


def enable_case(folder):
    case = Case("enable_flush")
    table = learned_table(SHORT, "mid", 41)
    words, _ = channel_words(130, SHORT, "mid", 42)
    feed = iter(words)
    bring_up(case, table)
    case.stream(take(feed, 20))

    case.note("ENABLE cleared in the cycle of a word")
    case.stop(take(feed, 2))
    case.idle(3)
    case.note("words presented while disabled are ignored")
    case.stream(take(feed, 3))
    case.ctrl(enable=1)
    case.drain()

    for delay, label in ((5, "five cycles"), (m.HOLD_MAX - 1, "HOLD_MAX - 1 cycles"),
                         (m.HOLD_MAX, "HOLD_MAX cycles")):
        case.stream(take(feed, 20))
        case.note(f"ENABLE cleared {label} after the last word")
        case.write_in(case.now - 1 + delay, m.ADDR_CTRL, 0)
        case.idle(40)
        case.ctrl(enable=1)
        case.drain()
    case.stream(take(feed, 20))
    case.stop(take(feed, 2))
    return case.finish(folder), case


def reenable_case(folder):
    case = Case("enable_again_in_hold")
    table = learned_table(SHORT, "mid", 45)
    words, _ = channel_words(50, SHORT, "mid", 46)
    feed = iter(words)
    bring_up(case, table)
    case.stream(take(feed, 20))
    case.note("ENABLE cleared and set again before the held word's hold limit")
    case.idle(2)
    case.write_in(case.now + 1, m.ADDR_CTRL, 0)
    case.write_in(case.now + 3, m.ADDR_CTRL, 1)
    case.idle(4)
    case.stop(take(feed, 20))
    return case.finish(folder), case


def los_case(folder):
    case = Case("los_holdoff")
    table = learned_table(LONG, "clean", 51)
    words, _ = channel_words(320, LONG, "clean", 52)
    los = np.zeros(320, dtype=int)
    los[30:33] = 1
    los[90] = 1
    los[150:152] = 1
    los[240:243] = 1
    bring_up(case, table)
    case.note("LOS for three words, holdoff 16")
    case.stream(words[:80], los=los[:80])
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_IRQ_STATUS)
    case.write(m.ADDR_LOS_HOLDOFF, 0)
    case.stream(words[80:85], los=los[80:85])
    case.note("one LOS word, holdoff 0")
    case.stream(words[85:140], los=los[85:140])
    case.write(m.ADDR_LOS_HOLDOFF, m.HOLDOFF_MAX)
    case.stream(words[140:145], los=los[140:145])
    case.note("LOS for two words, holdoff 64")
    case.stream(words[145:225], los=los[145:225])
    case.note("holdoff 65 is refused")
    case.write(m.ADDR_LOS_HOLDOFF, m.HOLDOFF_MAX + 1, error=True)
    case.read(m.ADDR_LOS_HOLDOFF)
    case.write(m.ADDR_LOS_HOLDOFF, 1)
    case.stream(words[225:230], los=los[225:230])
    case.note("LOS for three words, holdoff 1")
    case.stream(words[230:290], los=los[230:290])
    case.note("LOS in the last word before a stop")
    case.word(words[290], los=1)
    case.idle(40)
    case.read(m.ADDR_STATUS)
    case.drain()
    case.stop(words[291:])
    return case.finish(folder), case


def stuck_case(folder):
    case = Case("stuck_and_runs")
    table = learned_table(SHORT, "clean", 61)
    run_bits = np.random.default_rng(62).integers(0, 2, size=140 * m.SYMBOLS).astype(np.uint8)
    run_bits[20 * m.SYMBOLS + 40:24 * m.SYMBOLS + 7] = 1
    run_bits[50 * m.SYMBOLS + 3:55 * m.SYMBOLS + 90] = 0
    words, _ = channel_words(140, SHORT, "clean", 63, bits=run_bits)
    zeros = np.zeros(m.SAMPLES, dtype=np.uint8)
    full = np.full(m.SAMPLES, 127, dtype=np.uint8)
    feed = iter(words)
    bring_up(case, table)
    case.note("long runs of ones and of zeros")
    case.stream(take(feed, 60))

    for polarity in (0, 1):
        for rail in (zeros, full):
            case.note(f"ADC stuck at code {rail[0]}, polarity {polarity}")
            case.write(m.ADDR_IN_CTRL, polarity)
            case.stream(take(feed, 4))
            case.stream([rail] * 11)
            case.read(m.ADDR_STATUS)
            case.stream([rail] * 3)
            case.stream(take(feed, 10))
    case.note("detector off, railed words decoded")
    case.write(m.ADDR_IN_CTRL, 0)
    case.write(m.ADDR_STUCK_WORDS, 0)
    case.stream(take(feed, 2))
    case.stream([full] * 5 + [zeros] * 5)
    case.write(m.ADDR_STUCK_WORDS, 3)
    case.stream(take(feed, 3))
    case.note("detector at 3 words, alternating rails")
    case.stream([full, zeros, full, zeros])
    case.stop(take(feed, 8))
    return case.finish(folder), case


def reset_case(folder):
    case = Case("reset_mid_traffic")
    table = learned_table(SHORT, "mid", 71)
    words, _ = channel_words(400, SHORT, "mid", 72)
    feed = iter(words)
    bring_up(case, table)
    case.stream(take(feed, 50))

    case.note("reset for one cycle in mid-traffic")
    case.tick(rst_n=0, valid=1, codes=next(feed))
    case.word(next(feed))
    case.note("word and APB read in the first cycle after reset ends")
    case.read_in(case.now + 1, m.ADDR_STATUS)
    case.stream(take(feed, 6))
    case.read(m.ADDR_ACTIVE_TABLE + 4 * 20)
    case.read(m.ADDR_CTRL)
    case.read(m.ADDR_IRQ_STATUS)
    case.stream_while_apb(feed)

    case.note("tables reloaded after reset")
    case.load_table(table)
    case.ctrl(enable=1, commit=1)
    case.stream_while_apb(feed)
    case.stream(take(feed, 90))

    case.note("reset for three cycles, then an ENABLE write in the first cycle")
    for _ in range(3):
        case.tick(rst_n=0, valid=1, codes=next(feed))
    case.word(next(feed))
    case.write_in(case.now + 1, m.ADDR_CTRL, 1)
    case.stream(take(feed, 20))
    case.stop(take(feed, 2))
    return case.finish(folder), case


def l_change_case(folder):
    case = Case("l_change_5_3_5")
    table = learned_table(LONG, "mid", 81)
    words, _ = channel_words(900, LONG, "mid", 82)
    feed = iter(words)
    bring_up(case, table)
    case.stream(take(feed, 10))
    for memory in (3, 5):
        case.note(f"L change to {memory} in traffic, tables read back")
        case.write(m.ADDR_L_NEXT, memory)
        case.ctrl(enable=1, l_change=1)
        case.stream_while_apb(feed)
        case.stream(take(feed, m.L_CHANGE_BOUND + 4))
        case.read(m.ADDR_STATUS)
        case.read(m.ADDR_SHADOW_INFO)
        case.read_tables()
        case.stream_while_apb(feed)
        case.stream(take(feed, 10))
    case.stop(take(feed, 2))
    return case.finish(folder), case


def staging_case(folder):
    case = Case("staging_lost")
    table = learned_table(SHORT, "dirty", 91)
    words, _ = channel_words(400, SHORT, "dirty", 92)
    feed = iter(words)
    bring_up(case, table)
    case.write(m.ADDR_IRQ_ENABLE, 1 << m.IRQ_STAGING_LOST)
    case.stream_while_apb(feed)
    case.stream(take(feed, 10))

    case.note("staging, then an L change and a host commit in one write")
    for pattern in range(4):
        case.write(m.ADDR_SHADOW_TABLE + 4 * pattern, m.table_write_data(-table[pattern]))
    case.read(m.ADDR_STATUS)
    case.write(m.ADDR_L_NEXT, 5)
    case.ctrl(enable=1, l_change=1, commit=1)
    case.read(m.ADDR_STATUS)
    case.stream_while_apb(feed)
    case.stream(take(feed, m.L_CHANGE_BOUND + 2))

    case.note("shadow write and COMMIT refused while STAGING_LOST")
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_IRQ_STATUS)
    case.write(m.ADDR_SHADOW_TABLE + 4 * 7, 0x00010001, error=True)
    case.read(m.ADDR_SHADOW_TABLE + 4 * 7)
    case.ctrl(enable=0, commit=1, error=True)
    case.read(m.ADDR_CTRL)
    case.ctrl(enable=1, l_change=1)
    case.write(m.ADDR_IRQ_STATUS, 1 << m.IRQ_STAGING_LOST)
    case.read(m.ADDR_IRQ_STATUS)
    case.stream_while_apb(feed)
    case.stream(take(feed, m.L_CHANGE_BOUND + 2))

    case.note("STAGING_CLEAR, then staging and commit work again")
    case.ctrl(enable=1, staging_clear=1)
    case.write(m.ADDR_SHADOW_TABLE + 4 * 7, m.table_write_data(table[7] // 2))
    case.ctrl(enable=1, commit=1)
    case.read(m.ADDR_STATUS)
    case.stream_while_apb(feed)
    case.stream(take(feed, m.COMMIT_BOUND + 2))
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_ACTIVE_TABLE + 4 * 7)
    case.stream_while_apb(feed)
    case.stop(take(feed, 2))
    return case.finish(folder), case


def ingress_case(folder):
    case = Case("ingress_settings")
    table = learned_table(LONG, "clean", 101)
    words, _ = channel_words(220, LONG, "clean", 102)
    feed = iter(words)
    bring_up(case, table)
    case.stream(take(feed, 10))
    settings = [
        ("offset +5", m.ADDR_IN_OFFSET, 5),
        ("offset -9", m.ADDR_IN_OFFSET, 0x77),
        ("polarity inverted", m.ADDR_IN_CTRL, 1),
        ("clip 40", m.ADDR_IN_CLIP, 40),
        ("phase 1", m.ADDR_IN_CTRL, 3),
        ("offset -64 with polarity", m.ADDR_IN_OFFSET, 0x40),
        ("offset 0", m.ADDR_IN_OFFSET, 0),
        ("clip 0", m.ADDR_IN_CLIP, 0),
        ("clip 63", m.ADDR_IN_CLIP, 63),
        ("polarity and phase off", m.ADDR_IN_CTRL, 0),
    ]
    for label, address, value in settings:
        case.note(f"{label}, written in the cycle of a word")
        case.write_in(case.now + 1, address, value)
        case.stream(take(feed, 15))
    case.note("phase 1 across an idle gap")
    case.write(m.ADDR_IN_CTRL, 2)
    case.stream_while_apb(feed)
    case.stream(take(feed, 10))
    case.idle(5)
    case.stream(take(feed, 10))
    case.read(m.ADDR_IN_OFFSET)
    case.read(m.ADDR_IN_CTRL)
    case.write(m.ADDR_IN_CLIP, 0x1C5)
    case.read(m.ADDR_IN_CLIP)
    case.stream_while_apb(feed)
    case.stop(take(feed, 12))
    return case.finish(folder), case


# =============================================================================
# Training cases
# =============================================================================

TRAIN_SHORT   = 128          # tap symbols where the table's quality does not matter
SLIP_WORDS    = 1000
SLIP_SYMBOLS  = 3
MON_WINDOW    = 64
TRACK_PERIOD  = 2 ** 18      # PMD period in symbols, a quarter of the channel default


def tap_count(case):
    status = case.train_status()
    return -1 if status is None else status.count


def train_to_load(case, limit):
    """Line words until the trainer asks for its load. Returns the output
    cycle of the word that locked it last and the tap symbols taken."""
    case.feed_until(lambda c: c.train_state() == m.TRAIN_LOAD, limit, "training load request")
    return case.lock_cycle, case.train_status().count


def serve_load(case, limit=m.DIVIDE_CYCLES + 2 * m.INSTALL_BOUND):
    """Line words until the training install is served. Returns the serve
    cycle, the active table and the active L, which are the ones the
    install uses."""
    case.feed_until(lambda c: c.model.installing, limit, "load serve")
    memory = case.peek(m.ADDR_ACTIVE_INFO) >> 4 & 7
    return case.now - 1, case.active_table(), memory


def finish_load(case):
    case.feed_until(lambda c: c.status_bit(m.STATUS_BUSY) == 0, m.INSTALL_BOUND + 8, "load unlock")
    return case.active_table()


def sample_value(code):
    """Tap sample of a code with the ingress at its reset settings."""
    return int(np.clip(int(code) - 64, -63, 63))


def expected_load(case, words, lock, count, memory, active):
    """Table a load writes, summed from the line's own bits and samples
    over the count words output after the word that locked the trainer.
    Returns the table and the number of L_MAX patterns never seen."""
    line = case.line
    order = {word.cycle: index for index, word in enumerate(words)}
    used = [word for word in words if word.cycle > lock][:count]
    sums = np.zeros((m.PATTERNS, m.PHASES), dtype=np.int64)
    counts = np.zeros(m.PATTERNS, dtype=np.int64)
    for word in used:
        tap = order[word.cycle] % m.SYMBOLS
        symbol = case.origin[word.accept_cycle] // m.PHASES + tap
        pattern = 0
        for age in range(m.L_MAX + 1):
            pattern = pattern << 1 | int(line.bits[symbol + 2 - age])
        sums[pattern] += [sample_value(line.codes[2 * symbol + phase]) for phase in range(m.PHASES)]
        counts[pattern] += 1

    shift = m.L_MAX - memory
    used_patterns = 2 ** (memory + 1)
    table = np.asarray(active, dtype=np.int64).copy()
    for pattern in range(used_patterns):
        members = slice(pattern << shift, (pattern + 1) << shift)
        total = counts[members].sum()
        if total:
            entry = (8 * sums[members].sum(axis=0) + total) // (2 * total)
            table[pattern] = np.clip(entry, m.REP_MIN, m.REP_MAX)
    return table, int(np.count_nonzero(counts == 0))


def check_load(case, words, load):
    lock, count, memory, active, loaded = load
    if lock is None:
        case.check(False, "trainer never seen in the accumulate state")
        return
    expected, unseen = expected_load(case, words, lock, count, memory, active)
    wrong = np.flatnonzero((expected != loaded).any(axis=1))
    case.check(len(wrong) == 0, f"loaded table differs from the line's own sums at patterns "
               f"{wrong[:8].tolist()}")
    case.summary.append(f"load at L={memory}, {unseen} patterns unseen")


def check_live_from(case, words, first_cycle, text):
    """Every word before first_cycle squelched, every later one but the
    last live."""
    early = [word for word in words if word.cycle < first_cycle and not word.squelch]
    late = [word for word in words[:-1] if word.cycle >= first_cycle and word.squelch]
    case.check(not early and not late, f"{text}: {len(early)} live words before cycle "
               f"{first_cycle}, {len(late)} squelched after")


def check_los_recovery(case, words, last_los):
    """At most 96 squelched words after the last LOS word, none later."""
    after = [word for word in words if word.accept_cycle > last_los]
    dark = 0
    while dark < len(after) and after[dark].squelch:
        dark += 1
    late = [word for word in after[dark:-1] if word.squelch]
    case.check(dark <= 96 and not late, f"{dark} words squelched after LOS, "
               f"{len(late)} squelched later")
    case.summary.append(f"{dark} words squelched after LOS")


def train_cold_case(folder, length_km, count, seed):
    case = Case(f"train_cold_{int(length_km)}km")
    case.line = Line(count + 1500, length_km, "mid", seed)
    case.watch = True
    case.reset()
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.write(m.ADDR_TRAIN_COUNT, count)
    case.write(m.ADDR_MON_CTRL, MON_WINDOW)
    case.read_training()
    case.note("RETRAIN with ENABLE from the reset table")
    case.pulse(retrain=1)
    case.read_training()
    case.feed_while_apb()

    # lock, accumulation, load
    case.feed_until(lambda c: c.train_state() == m.TRAIN_ACCUMULATE, 1000, "lock")
    case.read_training()
    case.feed_until(lambda c: tap_count(c) >= count // 2, count, "half count")
    case.read_training()
    lock, taken = train_to_load(case, count + 200)
    case.read_training()
    serve, active, memory = serve_load(case)
    case.read_training()
    loaded = finish_load(case)

    case.note("trained table read whole, then decisions with it")
    case.read_training()
    case.read(m.ADDR_IRQ_STATUS)
    case.read(m.ADDR_ACTIVE_INFO)
    case.read_active_table()
    case.feed_while_apb()
    case.feed(40)
    case.finish_line(4)
    words = case.finish(folder)
    check_load(case, words, (lock, taken, memory, active, loaded))
    check_live_from(case, words, serve + m.INSTALL_SWAP + 2 + m.RELEASE_TO_OUT,
                    "ACQUIRED from the load's swap")
    return words, case


def train_retrain_los_case(folder):
    case = Case("train_retrain_los")
    case.line = Line(1700, SHORT, "mid", 2110)
    case.watch = True
    bring_up(case, case.line.table(300))
    case.write(m.ADDR_TRAIN_COUNT, TRAIN_SHORT)
    case.write(m.ADDR_LOS_HOLDOFF, m.HOLDOFF_MAX)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.feed_while_apb()
    case.feed(30)

    case.note("LOS for 12 words with RETRAIN written during it, holdoff 64")
    case.feed(4, los=1)
    case.pulse(retrain=1)
    case.read_training()
    sent = 4 + case.feed_while_apb(los=1)
    case.feed(max(0, 12 - sent), los=1)
    last_los = case.now - 1
    case.read_training()
    case.feed_while_apb()

    # relock after LOS, then load
    lock, taken = train_to_load(case, 600)
    _, active, memory = serve_load(case)
    case.read_training()
    loaded = finish_load(case)
    case.read_training()
    case.read(m.ADDR_IRQ_STATUS)
    case.read_active_table()
    case.feed_while_apb()
    case.feed(40)
    case.finish_line(4)
    words = case.finish(folder)
    check_load(case, words, (lock, taken, memory, active, loaded))

    check_los_recovery(case, words, last_los)
    return words, case


def train_commit_retrain_case(folder):
    case = Case("train_commit_retrain")
    case.line = Line(1600, LONG, "mid", 2120)
    case.watch = True
    table = case.line.table(300)
    staged = table.copy()
    patterns = (2, 21, 33, 47, 58, 63)
    for pattern in patterns:
        staged[pattern] = np.clip(staged[pattern] + (6 if pattern % 2 else -6), m.REP_MIN, m.REP_MAX)
    bring_up(case, table)
    case.write(m.ADDR_TRAIN_COUNT, 4096)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.feed_while_apb()
    case.feed(20)
    case.note("host staging")
    for pattern in patterns:
        case.write(m.ADDR_SHADOW_TABLE + 4 * pattern, m.table_write_data(staged[pattern]))
    case.read(m.ADDR_STATUS)
    case.feed_while_apb()

    case.note("COMMIT and RETRAIN in one CTRL write")
    w = case.now + 2
    case.pulse_in(w, commit=1, retrain=1)
    case.read_in(w + 2, m.ADDR_STATUS)
    case.read_in(w + 4, m.ADDR_TRAIN_STATUS)
    case.read_in(w + 6, m.ADDR_ACTIVE_INFO)
    case.feed_while_apb()
    case.check(case.peek(m.ADDR_ACTIVE_TABLE + 4 * patterns[0]) == m.table_word(staged[patterns[0]]),
               "staged table not active after the commit")

    case.feed_until(lambda c: tap_count(c) >= 120, 600, "accumulation")
    case.note("TRAIN_COUNT lowered below the running COUNT")
    case.write(m.ADDR_TRAIN_COUNT, 100)
    case.feed_while_apb()
    lowered = tap_count(case)
    lock, taken = train_to_load(case, 8)
    case.check(taken <= lowered + 1, f"load after {taken} tap symbols, limit lowered at {lowered}")
    _, active, memory = serve_load(case)
    loaded = finish_load(case)
    case.check(case.status_bit(m.STATUS_STAGING_LOST) == 0, "STAGING_LOST set by a load after a commit")
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_IRQ_STATUS)
    case.read(m.ADDR_ACTIVE_INFO)
    case.read_active_table()
    case.feed_while_apb()
    case.feed(30)
    case.finish_line(4)
    words = case.finish(folder)
    check_load(case, words, (lock, taken, memory, active, loaded))
    return words, case


def train_l_change_case(folder, when, seed):
    """L change to 3 during accumulation, in the first cycle of the load
    state or one cycle later, or during the divide. Each change reaching
    the sequencer from the load state on is served at once, so the buffer
    of L = 5 is divided again at L = 3. The change during accumulation
    swaps after the word that completes TRAIN_COUNT is decoded, so its
    first divide is at L = 5 as well."""
    case = Case(f"train_l_change_{when}")
    case.line = Line(2700, SHORT, "mid", seed)
    case.watch = True
    bring_up(case, case.line.table(300))
    case.write(m.ADDR_TRAIN_COUNT, TRAIN_SHORT)
    case.write(m.ADDR_L_NEXT, 3)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.feed_while_apb()
    case.feed(10)
    case.pulse(retrain=1)
    case.feed_while_apb()
    case.feed_until(lambda c: tap_count(c) >= 40, 600, "accumulation")

    if when == "accumulate":
        case.note("L change to 3 during accumulation")
        case.pulse(l_change=1)
        case.read(m.ADDR_STATUS)
        case.feed_while_apb()
        case.feed(m.L_CHANGE_BOUND)
        case.read(m.ADDR_ACTIVE_INFO)
        case.read_training()
        case.feed_while_apb()
    elif when in ("request", "after_request"):
        case.feed_until(lambda c: tap_count(c) >= TRAIN_SHORT - 16, TRAIN_SHORT, "accumulation")
        request = case.find(lambda c: c.train_state() == m.TRAIN_LOAD, 64, "load state")
        offset = 0 if when == "request" else 1
        case.note(f"L change request {'in' if offset == 0 else 'one cycle after'} "
                  f"the first cycle of the load state, {request}", request - 2 + offset)
        case.pulse_in(request - 1 + offset, l_change=1)
        case.read_in(request + 2 + offset, m.ADDR_STATUS)
        case.feed_while_apb()
    expected_memory = 3

    # divide, the divide case, install
    lock, taken = train_to_load(case, 200)
    if when == "divide":
        divide = case.now
        case.note("L change requested during the divide", divide + 389)
        case.pulse_in(divide + 390, l_change=1)
        case.read_in(divide + 392, m.ADDR_STATUS)
        case.feed_while_apb()
    serve, active, memory = serve_load(case, 2 * m.DIVIDE_CYCLES + 2 * m.INSTALL_BOUND)
    if when == "divide":
        case.note("RETRAIN during the install, kept to its last busy cycle", serve + 19)
        case.pulse_in(serve + 20, retrain=1)
        case.read_in(serve + 22, m.ADDR_TRAIN_STATUS)
        case.feed_while_apb()
        case.write(m.ADDR_TRAIN_COUNT, 262144)
        case.feed_while_apb()
    loaded = finish_load(case)
    case.check(memory == expected_memory, f"load merged at L={memory}, expected {expected_memory}")

    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_IRQ_STATUS)
    case.feed_while_apb()
    case.feed_until(lambda c: c.status_bit(m.STATUS_BUSY) == 0
                    and c.status_bit(m.STATUS_PEND_L_CHANGE) == 0, 2 * m.L_CHANGE_BOUND,
                    "idle sequencer")
    case.note("tables read after the load and the L change")
    case.read_training()
    case.read(m.ADDR_ACTIVE_INFO)
    case.read_active_table()
    case.feed_while_apb()
    case.feed(20)
    case.finish_line(4)
    words = case.finish(folder)
    check_load(case, words, (lock, taken, memory, active, loaded))
    return words, case


def train_retrain_at_load_case(folder):
    """RETRAIN while the install request waits behind a host commit, then a
    RETRAIN that reaches the trainer in the install's serve cycle. The
    request is presented from the cycle the buffer is complete."""
    case = Case("train_retrain_at_load")
    case.line = Line(3400, LONG, "mid", 2180)
    case.watch = True
    bring_up(case, case.line.table(300))
    case.write(m.ADDR_TRAIN_COUNT, TRAIN_SHORT)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.feed_while_apb()
    case.feed(10)
    case.pulse(retrain=1)
    case.feed_while_apb()

    # request withdrawn
    case.feed_until(lambda c: tap_count(c) >= TRAIN_SHORT - 24, 600, "accumulation")
    request = case.find(lambda c: c.train_state() == m.TRAIN_LOAD, 64, "load state") + m.DIVIDE_CYCLES
    case.note("host commit served ten cycles before the install request", request - 11)
    case.pulse_in(request - 10, commit=1)
    case.read_in(request + 2, m.ADDR_STATUS)
    case.note("RETRAIN while the install request waits", request + 3)
    case.pulse_in(request + 4, retrain=1)
    case.read_in(request + 6, m.ADDR_TRAIN_STATUS)
    case.read_in(request + 8, m.ADDR_STATUS)
    case.feed_while_apb()
    case.feed_until(lambda c: c.status_bit(m.STATUS_BUSY) == 0, m.COMMIT_BOUND, "commit unlock")
    case.feed(4)
    case.check(case.status_bit(m.STATUS_BUSY) == 0 and case.status_bit(m.STATUS_PEND_LOAD) == 0
               and case.train_state() in (m.TRAIN_LOCK, m.TRAIN_ACCUMULATE),
               "load request not withdrawn by RETRAIN")

    # kept until the load's last busy cycle
    case.feed_until(lambda c: tap_count(c) >= TRAIN_SHORT - 24, 600, "accumulation")
    request = case.find(lambda c: c.train_state() == m.TRAIN_LOAD, 64, "load state") + m.DIVIDE_CYCLES
    case.note("RETRAIN reaching the trainer in the install's serve cycle", request - 2)
    case.pulse_in(request - 1, retrain=1)
    case.read_in(request + 2, m.ADDR_STATUS)
    case.read_in(request + 4, m.ADDR_TRAIN_STATUS)
    lock, taken = train_to_load(case, 64)
    serve, active, memory = serve_load(case)
    case.check(serve == request, f"load served in cycle {serve}, requested in {request}")
    case.write(m.ADDR_TRAIN_COUNT, 262144)
    case.feed_while_apb()
    loaded = finish_load(case)
    status = case.train_status()
    case.check(status.state == m.TRAIN_LOCK and status.done == 0
               and case.peek(m.ADDR_IRQ_STATUS) >> m.IRQ_TRAIN_DONE & 1,
               "RETRAIN kept through the load did not restart the trainer at its end")
    case.read_training()
    case.read(m.ADDR_IRQ_STATUS)
    case.read_active_table()
    case.feed_while_apb()
    case.feed(30)
    case.read_training()
    case.feed_while_apb()
    case.finish_line(4)
    words = case.finish(folder)
    check_load(case, words, (lock, taken, memory, active, loaded))
    return words, case


def railed_word(code):
    return np.full(m.SAMPLES, code, dtype=np.uint8)


def run_bits(seed):
    """Line bits with runs of eight words of zeros and of ones."""
    runs = [np.zeros(8 * m.SYMBOLS), np.ones(8 * m.SYMBOLS)] * 2
    rng = np.random.default_rng(seed)
    padding = rng.integers(0, 2, size=8 * m.SYMBOLS)
    return np.concatenate(runs + [padding]).astype(np.uint8)


def stuck_training_case(folder, name, acquired, seed):
    """ADC stuck at each rail with each polarity, with and without the
    stuck detector, then long runs of zeros and ones, all during training.
    Random-bit words separate the blocks, so that each railed run starts
    afresh and nothing in the pipeline can lock a checker."""
    case = Case(name)
    case.line = Line(500, SHORT, "mid", seed)
    runs = Line(32, SHORT, "mid", seed + 1, bits=run_bits(seed + 2))
    filler = Line(200, SHORT, "mid", seed + 3, source="random")
    case.reset()
    if acquired:
        bring_up(case, case.line.table(300))
        case.write(m.ADDR_MON_CTRL, MON_WINDOW)
        case.feed_while_apb()
        case.feed_until(lambda c: c.status_bit(m.STATUS_MON_LOCKED) == 1, 100, "monitor lock")
        case.feed(10)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.note("random bits until the PRBS31 words have left the pipeline")
    case.stream_while_apb(filler)
    case.stream(filler.take(m.LATENCY + 4))
    case.note("RETRAIN, then only railed, run and random-bit words")
    case.pulse(retrain=1)
    case.stream_while_apb(filler)

    # rails, polarities, detector on and off
    for stuck_words in (8, 0):
        case.write(m.ADDR_STUCK_WORDS, stuck_words)
        for polarity in (0, 1):
            for code in (0, 127):
                case.write(m.ADDR_IN_CTRL, polarity)
                case.stream_while_apb(filler)
                case.note(f"ADC stuck at code {code}, polarity {polarity}, "
                          f"stuck detector at {stuck_words} words")
                case.stream([railed_word(code)] * 12)
                case.read_training()
                case.stream_while_apb(filler)

    case.write(m.ADDR_IN_CTRL, 0)
    case.write(m.ADDR_STUCK_WORDS, 8)
    case.stream_while_apb(filler)
    case.note("long runs of zeros and of ones")
    case.stream(runs.take(32))
    case.read_training()
    case.stream_while_apb(filler)
    # nothing locked, nothing loaded
    for bit, text in ((m.STATUS_TRAIN_LOCKED, "trainer locked"), (m.STATUS_MON_LOCKED, "monitor locked"),
                      (m.STATUS_BUSY, "load served"), (m.STATUS_PEND_LOAD, "load requested")):
        case.check(case.status_bit(bit) == 0, f"{text} on railed or run input")
    case.check(case.status_bit(m.STATUS_ACQUIRED) == int(acquired), "ACQUIRED changed")
    case.check(case.train_state() == m.TRAIN_LOCK, "trainer left the lock state")

    case.note("PRBS31 line again, the trainer locks")
    case.feed_until(lambda c: c.status_bit(m.STATUS_TRAIN_LOCKED) == 1, 400, "trainer lock")
    case.read_training()
    if acquired:
        case.feed_until(lambda c: c.status_bit(m.STATUS_MON_LOCKED) == 1, 100, "monitor lock")
        case.note("snapshot and monitor registers")
        case.pulse(snapshot=1)
        case.read_monitor()
    else:
        case.note("host commit of the reset table sets ACQUIRED")
        case.pulse(commit=1)
        case.read(m.ADDR_STATUS)
        commit = case.intended[-2][0]
    case.feed_while_apb()
    case.feed(60)
    case.finish_line(4)
    words = case.finish(folder)
    if not acquired:
        serve = commit.complete_cycle + 1
        check_live_from(case, words, serve + 2 + m.RELEASE_TO_OUT, "ACQUIRED from the commit")
    return words, case


def train_slip_case(folder, kind, seed):
    """LOS or a disable of SLIP_WORDS words halfway through accumulation,
    the line slipped by three symbols on return."""
    case = Case(f"train_{kind}_slip")
    case.line = Line(TRAIN_SHORT + SLIP_WORDS + 1500, SHORT, "mid", seed)
    case.watch = True
    bring_up(case, case.line.table(300))
    case.write(m.ADDR_TRAIN_COUNT, TRAIN_SHORT)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.feed_while_apb()
    case.feed(10)
    case.pulse(retrain=1)
    case.feed_while_apb()
    case.feed_until(lambda c: tap_count(c) >= TRAIN_SHORT // 2, 600, "half count")
    case.read_training()
    case.feed_while_apb()

    if kind == "los":
        case.note(f"LOS for {SLIP_WORDS} words halfway through accumulation")
        case.feed(100, los=1)
        case.read_training()
        case.feed(SLIP_WORDS - 100, los=1)
        last_los = case.now - 1
        case.line.slip(SLIP_SYMBOLS)
        case.note(f"line slipped by {SLIP_SYMBOLS} symbols")
    else:
        case.note(f"ENABLE cleared for {SLIP_WORDS} words halfway through accumulation, "
                  f"words still presented")
        case.pulse(enable=0)
        case.feed_while_apb()
        case.feed(100)
        case.read_training()
        case.feed(SLIP_WORDS - 100)
        case.line.slip(SLIP_SYMBOLS)
        case.note(f"line slipped by {SLIP_SYMBOLS} symbols, ENABLE set again")
        case.pulse()
        case.feed_while_apb()
    back = case.now
    case.check(tap_count(case) == 0 and case.train_state() == m.TRAIN_LOCK,
               "sums not discarded after the interruption")
    case.feed(8)
    case.read_training()

    # new lock and load
    lock, taken = train_to_load(case, 800)
    case.check(lock is not None and lock > back, "trainer did not lock again after the slip")
    _, active, memory = serve_load(case)
    loaded = finish_load(case)
    case.read_training()
    case.read_active_table()
    case.feed_while_apb()
    case.feed(30)
    case.finish_line(4)
    words = case.finish(folder)
    check_load(case, words, (lock, taken, memory, active, loaded))
    if kind == "los":
        check_los_recovery(case, words, last_los)
    return words, case


def train_staging_case(folder):
    case = Case("train_staging_lost")
    case.line = Line(1700, LONG, "mid", 2140)
    case.watch = True
    table = case.line.table(300)
    bring_up(case, table)
    case.write(m.ADDR_TRAIN_COUNT, TRAIN_SHORT)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.feed_while_apb()
    case.feed(10)
    case.pulse(retrain=1)
    case.feed_while_apb()
    case.feed_until(lambda c: c.train_state() == m.TRAIN_ACCUMULATE, 600, "lock")

    case.note("host staging during accumulation")
    patterns = (3, 17, 40, 62)
    for pattern in patterns:
        case.write(m.ADDR_SHADOW_TABLE + 4 * pattern, m.table_write_data(-table[pattern]))
    case.read(m.ADDR_STATUS)
    case.feed_while_apb()

    case.note("training load served during staging")
    lock, taken = train_to_load(case, 300)
    _, active, memory = serve_load(case)
    case.check(case.status_bit(m.STATUS_STAGING_LOST) == 1 and case.status_bit(m.STATUS_STAGING) == 0,
               "load during staging did not set STAGING_LOST")
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_IRQ_STATUS)
    case.note("shadow write and COMMIT refused during the load")
    case.write(m.ADDR_SHADOW_TABLE + 4 * patterns[0], m.table_write_data(table[patterns[0]]), error=True)
    case.pulse(commit=1, error=True)
    case.read(m.ADDR_SHADOW_TABLE + 4 * patterns[1])
    case.read(m.ADDR_STATUS)
    case.feed_while_apb()
    loaded = finish_load(case)
    case.read(m.ADDR_STATUS)
    case.read_active_table()
    case.feed_while_apb()

    case.note("refused after the load, accepted after STAGING_CLEAR")
    case.write(m.ADDR_SHADOW_TABLE + 4 * patterns[1], m.table_write_data(table[patterns[1]]), error=True)
    case.pulse(staging_clear=1)
    case.write(m.ADDR_SHADOW_TABLE + 4 * patterns[1], m.table_write_data(table[patterns[1]] + 2))
    case.pulse(commit=1)
    case.read(m.ADDR_STATUS)
    case.feed_while_apb()
    case.feed(m.COMMIT_BOUND + 4)
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_IRQ_STATUS)
    case.read(m.ADDR_ACTIVE_TABLE + 4 * patterns[1])
    case.feed_while_apb()
    case.finish_line(4)
    words = case.finish(folder)
    check_load(case, words, (lock, taken, memory, active, loaded))
    return words, case


def train_timeout_case(folder):
    case = Case("train_timeout")
    timeout = 40
    case.line = Line(300, SHORT, "mid", 2150, source="random")
    prbs = Line(600, SHORT, "mid", 2151)
    bring_up(case, case.line.table(200))
    case.write(m.ADDR_TRAIN_TIMEOUT, timeout)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.feed_while_apb()
    case.feed(m.LATENCY + 10)

    case.note(f"RETRAIN on random bits, timeout {timeout} words, LOS words counted too")
    w = case.now + 2
    case.pulse_in(w, retrain=1)
    case.feed_while_apb()
    case.feed(12)
    case.read_training()
    case.feed(4, los=1)
    case.feed_while_apb()
    case.feed_until(lambda c: c.train_status() is not None and c.train_status().failed == 1,
                    2 * timeout, "timeout")
    failed = case.now
    case.check(failed == w + 1 + timeout + 3, f"FAILED read from cycle {failed}, "
               f"expected {w + 1 + timeout + 3}")
    case.read_training()
    case.read(m.ADDR_IRQ_STATUS)
    case.write(m.ADDR_IRQ_STATUS, 1 << m.IRQ_TRAIN_FAIL)
    case.feed_while_apb()

    case.note("timeout lowered below the running lock-word count")
    case.write(m.ADDR_TRAIN_TIMEOUT, 4 * timeout)
    case.pulse(retrain=1)
    case.feed_while_apb()
    case.feed(30)
    v = case.now + 2
    case.write_in(v, m.ADDR_TRAIN_TIMEOUT, timeout // 2)
    case.feed_while_apb()
    case.feed_until(lambda c: c.train_status().failed == 1, 4, "timeout")
    case.check(case.now == v + 2, f"FAILED read from cycle {case.now}, expected {v + 2}")
    case.read_training()
    case.read(m.ADDR_IRQ_STATUS)
    case.feed_while_apb()
    case.feed(20)

    case.note("PRBS31 line, then RETRAIN clears FAILED and the trainer locks")
    case.line = prbs
    case.write(m.ADDR_TRAIN_TIMEOUT, 4096)
    case.feed_while_apb()
    case.feed(m.LATENCY + 10)
    case.pulse(retrain=1)
    case.read_training()
    case.feed_while_apb()
    case.feed_until(lambda c: c.status_bit(m.STATUS_TRAIN_LOCKED) == 1, 400, "trainer lock")
    case.read_training()
    case.feed_while_apb()
    case.finish_line(4)
    return case.finish(folder), case


# =============================================================================
# Tracking cases
# =============================================================================


def track_ctrl(shift, interval):
    return shift | interval << 16


def gap_list(rng, count):
    gaps = np.where(rng.random(count) < 0.12, rng.integers(1, 4, size=count), 0)
    gaps[rng.random(count) < 0.015] = m.HOLD_MAX + 1
    return gaps.tolist()


def next_tracker_request(case, earliest):
    """Cycle of the next tracker commit request at or after earliest, with
    no host traffic."""
    twin = case.fork()
    while True:
        twin.feed_until(lambda c: c.status_bit(m.STATUS_BUSY) == 0
                        and c.status_bit(m.STATUS_PEND_TRACK) == 0, 400, "idle sequencer")
        twin.feed_until(lambda c: c.status_bit(m.STATUS_PEND_TRACK) == 1, 400, "tracker commit")
        if twin.now >= earliest:
            return twin.now


def staging_races(case, rng, start, offsets, gap):
    """Host staging of four patterns near the start table, each with its
    first shadow write in (0), one cycle before (-1) or one cycle after (1)
    a tracker commit request, or at a random time (None), then the host
    commit and a random number of words within gap."""
    for offset in offsets:
        patterns = rng.choice(m.PATTERNS, size=4, replace=False)
        entries = [np.clip(start[p] + rng.integers(-3, 4, size=2), m.REP_MIN, m.REP_MAX)
                   for p in patterns]
        if offset is None:
            case.feed(int(rng.integers(10, 60)))
            first = case.now + 2
            case.note("host staging at a random time")
        else:
            request = next_tracker_request(case, case.now + 3)
            first = request + offset
            label = {0: "in the cycle of", -1: "one cycle before", 1: "one cycle after"}[offset]
            case.note(f"host's first shadow write {label} the tracker commit request "
                      f"of cycle {request}", first - 1)
        case.write_in(first, m.ADDR_SHADOW_TABLE + 4 * int(patterns[0]), m.table_write_data(entries[0]))
        transfer = case.intended[-1][0]
        case.feed_while_apb()
        if offset is not None:
            case.feed_until(lambda c: c.now > request + 1, 4, "request cycle")
            if offset < 1:
                case.check(case.status_bit(m.STATUS_STAGING) == 1
                           and case.status_bit(m.STATUS_BUSY) == 0
                           and case.status_bit(m.STATUS_PEND_TRACK) == 0,
                           f"tracker commit not cancelled, host write {offset} from its request")
            else:
                case.check(transfer.complete_cycle >= request + m.COMMIT_BOUND,
                           "host write did not wait for the tracker commit")

        # rest of the staging and the host commit
        for pattern, entry in zip(patterns[1:], entries[1:]):
            case.write(m.ADDR_SHADOW_TABLE + 4 * int(pattern), m.table_write_data(entry))
        case.read(m.ADDR_STATUS)
        case.pulse(commit=1)
        case.feed_while_apb()
        case.feed(int(rng.integers(*gap)))


def track_races_case(folder):
    case = Case("track_drift_races")
    case.line = Line(3000, SHORT, "mid", 2210, pmd_period=TRACK_PERIOD)
    start = case.line.table(256)
    rng = np.random.default_rng(2211)
    bring_up(case, start)
    case.write(m.ADDR_TRACK_CTRL, track_ctrl(5, 48))
    case.write(m.ADDR_MON_CTRL, MON_WINDOW)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.note("tracking on, PMD period 2^18 symbols, INTERVAL 48, SHIFT 5")
    case.tracking = 1
    case.pulse()
    case.feed_while_apb()
    case.feed(150)

    staging_races(case, rng, start, (0, -1, 1, 0, None, -1, 1, None), (100, 180))

    case.note("tables read with tracking on, then off")
    case.read_active_table()
    case.feed_while_apb()
    case.tracking = 0
    case.pulse()
    case.read(m.ADDR_STATUS)
    case.read(m.ADDR_ACTIVE_INFO)
    case.feed_while_apb()
    case.finish_line(4)
    words = case.finish(folder)
    commits = sum(1 for before, after in zip(words, words[1:]) if before.epoch != after.epoch)
    case.check(commits >= 20, f"only {commits} epoch changes in the output")
    case.summary.append(f"{commits} epoch changes")
    return words, case


def track_fractions_case(folder):
    case = Case("track_fractions")
    case.line = Line(2700, SHORT, "mid", 2220, pmd_period=TRACK_PERIOD)
    learned = case.line.table(256)
    pattern = np.arange(m.PATTERNS)
    # Entries start 64 LSB off, so the error is steady and SHIFT 9 keeps
    # every step below one LSB.
    bias = np.where(pattern % 2 == 0, 64, -64)[:, None]
    start = np.clip(learned + bias, m.REP_MIN, m.REP_MAX)
    bring_up(case, start)
    case.write(m.ADDR_TRACK_CTRL, track_ctrl(9, 64))
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.note("tracking on, SHIFT 9, every update below one LSB")
    case.tracking = 1
    case.pulse()
    case.feed_while_apb()
    case.feed(1300)
    case.read_active_table()
    case.feed_while_apb()
    case.feed(1000)

    case.note("tracking off, both tables read")
    case.tracking = 0
    case.pulse()
    case.feed_while_apb()
    moved = int(np.count_nonzero((case.active_table() != start).any(axis=1)))
    case.check(moved >= 32, f"only {moved} patterns moved")
    case.summary.append(f"{moved} patterns moved")
    case.read_active_table()
    case.read_shadow_table()
    case.read(m.ADDR_SHADOW_INFO)
    case.feed_while_apb()
    case.finish_line(4)
    return case.finish(folder), case


def track_l_steps_case(folder):
    case = Case("track_l_steps")
    case.line = Line(1900, LONG, "mid", 2230, pmd_period=TRACK_PERIOD)
    rng = np.random.default_rng(2231)
    bring_up(case, case.line.table(256))
    case.write(m.ADDR_TRACK_CTRL, track_ctrl(5, 40))
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.tracking = 1
    case.pulse()
    case.feed_while_apb()
    case.note("tracking on, gaps in i_adc_valid")
    case.feed(200, gaps=gap_list(rng, 200))

    for memory in (3, 5):
        case.note(f"L change to {memory} with tracking on")
        case.write(m.ADDR_L_NEXT, memory)
        case.pulse(l_change=1)
        while case.queue or case.scheduled or case.model.apb_busy:
            case.feed(1, gaps=gap_list(rng, 1))
        count = m.L_CHANGE_BOUND + 20
        case.feed(count, gaps=gap_list(rng, count))
        case.read(m.ADDR_STATUS)
        case.read(m.ADDR_ACTIVE_INFO)
        case.read(m.ADDR_SHADOW_INFO)
        case.read_active_table()
        case.feed_while_apb()
        case.check(case.peek(m.ADDR_ACTIVE_INFO) >> 4 & 7 == memory, f"L is not {memory}")
        case.feed(300, gaps=gap_list(rng, 300))

    case.note("INTERVAL lowered while the tracker counts")
    case.write(m.ADDR_TRACK_CTRL, track_ctrl(5, 400))
    case.feed_while_apb()
    case.feed(150)
    case.write(m.ADDR_TRACK_CTRL, track_ctrl(5, 16))
    case.read(m.ADDR_STATUS)
    case.feed_while_apb()
    case.feed(60)
    case.finish_line(4)
    return case.finish(folder), case


# =============================================================================
# Monitor cases
# =============================================================================


def monitor_value(case, address):
    value = case.peek(address)
    return -1 if value is None else value


def mon_noisy_case(folder):
    case = Case("mon_noisy")
    case.line = Line(1100, SHORT, "dirty", 2310)
    table = case.line.table(300)
    bring_up(case, table)
    case.write(m.ADDR_MON_CTRL, 100)
    case.write(m.ADDR_IN_CLIP, 56)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.feed_while_apb()
    case.feed_until(lambda c: c.status_bit(m.STATUS_MON_LOCKED) == 1, 60, "monitor lock")
    case.feed(250)

    case.note("snapshot, every monitor register read")
    case.pulse(snapshot=1)
    case.read_monitor()
    case.feed_while_apb()
    for address, text in ((m.ADDR_MON_BITS_LO, "bits"), (m.ADDR_MON_ERRORS, "errors"),
                          (m.ADDR_MON_QUALITY, "quality"), (m.ADDR_MON_CLIPPED, "clipped")):
        case.check(monitor_value(case, address) > 0, f"no {text} counted")
    case.summary.append(f"errors {monitor_value(case, m.ADDR_MON_ERRORS)} in "
                        f"{monitor_value(case, m.ADDR_MON_BITS_LO)} bits")
    case.feed(60)
    case.note("WINDOW lowered while the quality sum runs")
    case.write(m.ADDR_MON_CTRL, 30)
    case.read(m.ADDR_MON_QUALITY)
    case.feed_while_apb()
    case.feed(90)

    case.note("flat table at +255, so tap metrics of low samples saturate")
    case.load_table(np.full((m.PATTERNS, m.PHASES), m.REP_MAX))
    case.pulse(commit=1)
    case.feed_while_apb()
    case.feed(60)
    case.note("learned table back")
    case.load_table(table)
    case.pulse(commit=1)
    case.feed_while_apb()
    case.feed(80)
    case.pulse(snapshot=1)
    case.read_monitor()
    case.feed_while_apb()
    case.check(monitor_value(case, m.ADDR_MON_SATURATED) > 0, "no saturated words counted")
    case.check(monitor_value(case, m.ADDR_MON_LOCK_LOSS) > 0, "flat table did not break the lock")
    case.feed(20)
    case.finish_line(4)
    return case.finish(folder), case


def mirrored(word, symbols):
    word = np.array(word, dtype=np.uint8)
    for symbol in symbols:
        word[2 * symbol:2 * symbol + 2] = 127 - word[2 * symbol:2 * symbol + 2]
    return word


def lock_loss_cycle(case):
    """Cycle in which the next monitor lock loss is applied."""
    return case.find(lambda c: c.status_bit(m.STATUS_MON_LOCKED) == 0, 100, "lock loss") - 1


def mon_injected_case(folder):
    case = Case("mon_injected")
    rng = np.random.default_rng(2320)
    count = 1000
    bits = channel.prbs31((count + 8) * m.SYMBOLS, channel.prbs31_state(rng))
    flips = []
    for word in range(150, 350, 3):
        position = word * m.SYMBOLS + int(rng.integers(0, m.SYMBOLS))
        bits[position] ^= 1
        flips.append(position)
    case.line = Line(count, SHORT, "clean", 2321, bits=bits)
    bring_up(case, case.line.table(120))
    case.write(m.ADDR_MON_CTRL, MON_WINDOW)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.feed_while_apb()
    case.feed_until(lambda c: c.status_bit(m.STATUS_MON_LOCKED) == 1, 60, "monitor lock")
    case.pulse(snapshot=1)
    case.feed_while_apb()

    case.note(f"{len(flips)} line bits flipped, one in every third word")
    case.feed_until(lambda c: c.line.position >= 400 * m.SAMPLES, 450, "end of flips")
    case.pulse(snapshot=1)
    case.read_monitor()
    case.feed_while_apb()
    case.summary.append(f"{len(flips)} line bits flipped, "
                        f"{monitor_value(case, m.ADDR_MON_ERRORS)} errors counted")
    case.check(monitor_value(case, m.ADDR_MON_ERRORS) >= len(flips), "flipped bits not all counted")

    case.note("samples of three symbols mirrored in every fourth word")
    for index in range(24):
        word = next(case.line)
        if index % 4 == 0:
            word = mirrored(word, rng.choice(m.SYMBOLS, size=3, replace=False))
        case.word(word)
    case.feed(m.LATENCY + 4)
    case.pulse(snapshot=1)
    case.read_monitor()
    case.feed_while_apb()
    case.check(monitor_value(case, m.ADDR_MON_ERRORS) > 0, "mirrored samples gave no errors")
    case.summary.append(f"{monitor_value(case, m.ADDR_MON_ERRORS)} errors from mirrored samples")
    case.feed(10)

    for offset, label in ((0, "in the cycle of"), (1, "one cycle after")):
        case.note(f"line slipped by {SLIP_SYMBOLS} symbols, SNAPSHOT request {label} the lock loss")
        case.line.slip(SLIP_SYMBOLS)
        loss = lock_loss_cycle(case)
        case.note(f"lock loss applied in cycle {loss}", loss - 2 + offset)
        case.pulse_in(loss - 1 + offset, snapshot=1)
        case.feed_while_apb()
        case.read_monitor()
        case.read(m.ADDR_IRQ_STATUS)
        case.feed_while_apb()
        losses = monitor_value(case, m.ADDR_MON_LOCK_LOSS)
        case.check(losses == offset * 2, f"MON_LOCK_LOSS {losses} after a snapshot {label} a loss")
        case.feed_until(lambda c: c.status_bit(m.STATUS_MON_LOCKED) == 1, 100, "monitor lock")
        case.feed(20)
    case.pulse(snapshot=1)
    case.read_monitor()
    case.feed_while_apb()
    case.finish_line(4)
    return case.finish(folder), case


# =============================================================================
# Hold-limit tap and disable cases
# =============================================================================

HOLD_TAP_SHIFT = 4


def high_words(rng, count):
    """Words of codes 120 to 127, never railed, whose tap metrics against a
    flat +255 table stay far below saturation."""
    return list(rng.integers(120, 128, size=(count, m.SAMPLES)).astype(np.uint8))


def hold_tap_case(folder, position):
    """A word released at the hold limit, then a word whose tap is at the
    given position with both tap samples at -64. Against a flat +255 table
    that tap saturates and moves its entry far, so an unused tap that is
    taken shows in the shadow, MON_QUALITY, MON_SATURATED and the tracker
    commit that INTERVAL brings on that word."""
    case = Case(f"hold_tap_p{position}")
    rng = np.random.default_rng(2400 + position)
    before = position if position else m.SYMBOLS
    bring_up(case, np.full((m.PATTERNS, m.PHASES), m.REP_MAX))
    case.idle(m.COMMIT_BOUND)
    case.write(m.ADDR_TRACK_CTRL, track_ctrl(HOLD_TAP_SHIFT, before + 1))
    case.write(m.ADDR_MON_CTRL, 1)
    case.write(m.ADDR_IRQ_ENABLE, m.IRQ_MASK)
    case.note(f"tracking on, SHIFT {HOLD_TAP_SHIFT}, INTERVAL ends on the word after the hold")
    case.tracking = 1
    case.pulse()
    case.drain()

    case.stream(high_words(rng, before))
    case.note("gap of HOLD_MAX + 1, the last word leaves at the hold limit")
    case.idle(m.HOLD_MAX + 1)
    tapped = high_words(rng, 1)[0]
    tapped[m.PHASES * position:m.PHASES * position + m.PHASES] = 0
    accept = case.now
    case.note(f"tap at symbol {position}, samples -64")
    case.stream([tapped] + high_words(rng, 1))
    case.idle(10)
    case.stream(high_words(rng, 4))

    # reads right after the word's tracker write and monitor update
    output = accept + 1 + m.RELEASE_DELAY + m.RELEASE_TO_OUT
    twin = case.fork()
    twin.idle_until(output + 1)
    word = next(w for w in twin.model.words if w.accept_cycle == accept)
    pattern = word.used_pattern
    case.read_in(output + m.TRACK_DELAY + 1, m.ADDR_SHADOW_TABLE + 4 * pattern)
    case.read_in(output + m.APPLY_DELAY + 2, m.ADDR_MON_QUALITY)
    case.read_in(output + m.APPLY_DELAY + 4, m.ADDR_STATUS)
    case.idle_until(output + m.APPLY_DELAY + 6)
    case.check(not word.squelch_causes, "word after the hold limit is squelched")
    case.summary.append(f"pattern {pattern}, tap {'used' if word.tap_used else 'unused'}")

    case.note("snapshot, monitor and shadow read back")
    case.pulse(snapshot=1)
    case.read_monitor()
    case.read_shadow_table()
    case.read(m.ADDR_IRQ_STATUS)
    case.drain()
    case.stop(high_words(rng, 4))
    return case.finish(folder), case


def disable_segment(case, feed, offset, again=None, presented=False, successor=False):
    """Three words and a held word N, ENABLE cleared by a write whose
    access cycle is c(N) + offset and, with again, set in c(N) + again.
    Words follow from the first cycle ENABLE reads 1 again, and with
    presented they are offered in every cycle, ignored while disabled.
    With successor a word is presented in the clearing write's cycle."""
    held = case.now + 3
    text = f"ENABLE cleared in c(N) + {offset}"
    if again is not None:
        text += f", set again in c(N) + {again}"
    case.note(text + (", words offered throughout" if presented else ""))
    case.write_in(held + offset, m.ADDR_CTRL, 0)
    if again is not None:
        case.write_in(held + again, m.ADDR_CTRL, 1)
    case.stream(take(feed, 4))
    end = held + m.HOLD_MAX + 8
    resume = None if again is None else held + again + 1
    while case.now < end or (resume is not None and case.now < resume + 4):
        offered = presented or (resume is not None and case.now >= resume)
        offered = offered or (successor and case.now == held + offset)
        if offered:
            case.word(next(feed))
        else:
            case.tick()
    if again is None:
        case.ctrl(enable=1)
        case.drain()
    case.stream(take(feed, 3))


def disable_hold_case(folder):
    case = Case("enable_clear_in_hold")
    words, _ = channel_words(120, SHORT, "mid", 2410)
    feed = iter(words)
    case.reset()
    case.ctrl(enable=1, commit=1)
    case.drain()
    case.idle(m.COMMIT_BOUND)
    case.stream(take(feed, 4))
    for offset in (1, m.HOLD_MAX - 1, m.HOLD_MAX, m.HOLD_MAX + 1, m.HOLD_MAX + 4):
        disable_segment(case, feed, offset)
    case.note("word accepted in the clearing write's cycle")
    disable_segment(case, feed, 5, successor=True)
    case.note("successor in the hold-limit cycle, with the clearing write")
    disable_segment(case, feed, m.HOLD_MAX + 1, successor=True)
    case.stop(take(feed, 6))
    return case.finish(folder), case


def reenable_hold_case(folder):
    case = Case("enable_again_before_flush")
    words, _ = channel_words(160, SHORT, "mid", 2420)
    feed = iter(words)
    case.reset()
    case.ctrl(enable=1, commit=1)
    case.drain()
    case.idle(m.COMMIT_BOUND)
    case.stream(take(feed, 4))
    for offset, again, presented in ((0, 2, False), (3, 5, True), (m.HOLD_MAX - 3, m.HOLD_MAX - 1, False),
                                     (m.HOLD_MAX - 1, m.HOLD_MAX + 1, True),
                                     (m.HOLD_MAX, m.HOLD_MAX + 2, False)):
        disable_segment(case, feed, offset, again, presented)
    case.stop(take(feed, 6))
    return case.finish(folder), case


# =============================================================================
# Reduced build
# =============================================================================


def reduced_case(folder):
    """Bring-up, reset values, gaps up to the hold limit, a commit and an
    L change in traffic, on the reduced build."""
    case = Case("reduced_replay")
    table = learned_table(SHORT, "mid", 2500)
    second = learned_table(SHORT, "mid", 2501)
    words, _ = channel_words(400, SHORT, "mid", 2502)
    feed = iter(words)
    case.reset()
    for address in (m.ADDR_ID, m.ADDR_VERSION, m.ADDR_CONFIG, m.ADDR_STATUS, m.ADDR_L_NEXT,
                    m.ADDR_ACTIVE_INFO, m.ADDR_SHADOW_INFO, m.ADDR_ACTIVE_TABLE + 4 * 5):
        case.read(address)
    case.note("table load and commit with ENABLE")
    case.load_table(table)
    case.ctrl(enable=1, commit=1)
    case.drain()
    case.stream(take(feed, 40))

    gaps = [0] * 40
    gaps[8] = 1
    gaps[16] = m.HOLD_MAX
    gaps[24] = m.HOLD_MAX + 1
    case.note("gaps of 1, HOLD_MAX and HOLD_MAX + 1 cycles")
    case.stream(take(feed, 40), gaps=gaps)

    case.note("second table staged and committed in traffic")
    case.load_table(second)
    case.stream_while_apb(feed)
    case.ctrl(enable=1, commit=1)
    case.stream_while_apb(feed)
    case.stream(take(feed, m.COMMIT_BOUND + 4))

    case.note("L change to 2 and back to 3 in traffic")
    for memory in (2, m.L_MAX):
        case.write(m.ADDR_L_NEXT, memory)
        case.ctrl(enable=1, l_change=1)
        case.stream_while_apb(feed)
        case.stream(take(feed, m.L_CHANGE_BOUND + 4))
        case.read(m.ADDR_ACTIVE_INFO)
        case.read(m.ADDR_ACTIVE_TABLE + 4 * 3)
        case.stream_while_apb(feed)
    case.stop(take(feed, 10))
    return case.finish(folder), case


# =============================================================================
# Main
# =============================================================================


def generate(folder, reduced=False, race=False):
    folder = pathlib.Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
    if reduced != m.REDUCED:
        raise SystemExit("the model was imported at the other build's sizes")
    if reduced:
        if race:
            modules = [importlib.import_module(name) for name in RACE_MODULES]
            return write_cases(folder, [build for module in modules for build in module.RACE])
        modules = [importlib.import_module(name) for name in REDUCED_MODULES]
        builders = [reduced_case] + [build for module in modules for build in module.BUILDERS]
        return write_cases(folder, builders, REDUCED_CYCLE_BUDGET)
    builders = []
    seed = 1000
    for length_km in LENGTHS:
        for level in LEVELS:
            seed += 10
            builders.append(lambda f, l=length_km, v=level, s=seed: equalization_case(f, l, v, s))
    builders.append(lambda f: equalization_case(f, SHORT, "mid", 1200, memory_next=3))
    builders.append(lambda f: equalization_case(f, LONG, "clean", 1300, memory_next=2))
    builders += [commit_in_traffic_case,
                 lambda f: commit_idle_case(f, "commit_enable_low", 0, 0),
                 lambda f: commit_idle_case(f, "commit_valid_low", 1, 1),
                 gaps_case, enable_case, reenable_case, los_case, stuck_case,
                 reset_case, l_change_case, staging_case, ingress_case]
    builders += [lambda f: train_cold_case(f, SHORT, 192, 2100),
                 lambda f: train_cold_case(f, LONG, 256, 2101),
                 train_retrain_los_case, train_commit_retrain_case,
                 lambda f: train_l_change_case(f, "accumulate", 2130),
                 lambda f: train_l_change_case(f, "request", 2131),
                 lambda f: train_l_change_case(f, "after_request", 2132),
                 lambda f: train_l_change_case(f, "divide", 2133),
                 lambda f: stuck_training_case(f, "train_stuck_cold", False, 2160),
                 lambda f: train_slip_case(f, "los", 2170),
                 lambda f: train_slip_case(f, "disable", 2171),
                 train_staging_case, train_timeout_case, train_retrain_at_load_case,
                 track_races_case, track_fractions_case, track_l_steps_case,
                 mon_noisy_case, mon_injected_case,
                 lambda f: stuck_training_case(f, "mon_stuck_runs", True, 2330)]
    builders += [lambda f, p=position: hold_tap_case(f, p) for position in range(m.L_MAX + 1)]
    builders += [disable_hold_case, reenable_hold_case]
    builders += cases_cover.BUILDERS
    for name in CASE_MODULES:
        try:
            module = importlib.import_module(name)
        except ModuleNotFoundError as error:
            if error.name != name:
                raise
            raise SystemExit(f"case module {name} not found") from error
        builders += module.BUILDERS
    return write_cases(folder, builders)


def write_cases(folder, builders, budget=CYCLE_BUDGET):
    names = []
    problems = []
    total = 0
    for build in builders:
        try:
            words, case = build(folder)
        except (RuntimeError, m.ModelError) as error:
            problems.append(f"not generated: {error}")
            print(f"NOT GENERATED {error}")
            continue
        names.append(case.name)
        total += case.now
        latency = [word.cycle - word.accept_cycle for word in words]
        squelched = sum(word.squelch for word in words)
        notes = "" if not case.summary else "  " + ", ".join(case.summary)
        print(f"{case.name:28s} {case.now:6d} cycles {len(words):5d} words "
              f"{squelched:4d} squelched latency {min(latency)}..{max(latency)}{notes}")
        for problem in case.problems:
            problems.append(f"{case.name}: {problem}")
            print(f"  CHECK {problem}")
    (folder / "tests.txt").write_text("\n".join(names) + "\n")
    print(f"{len(names)} cases, {total} cycles")
    if total > budget:
        raise SystemExit(f"cases take {total} cycles, above the budget of {budget}")
    if problems:
        raise SystemExit(f"{len(problems)} case checks failed")
    return names


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write top-level test cases.")
    parser.add_argument("folder", help="output folder")
    parser.add_argument("--reduced", action="store_true", help="reduced build's sizes and cases")
    parser.add_argument("--race", action="store_true",
                        help="with --reduced, the cases of the test target alone")
    args = parser.parse_args(argv)
    generate(args.folder, args.reduced, args.race)
    return 0


if __name__ == "__main__":
    sys.exit(main())
