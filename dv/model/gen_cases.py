#!/usr/bin/env python3
# =============================================================================
# gen_cases.py : top-level test cases from the reference model
# =============================================================================

import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import channel  # noqa: E402
import learn_table  # noqa: E402
import eru_model as m  # noqa: E402

IDLE_LINE = "1 0 0 - -"
DATA_DIGITS = m.SAMPLES * m.SAMPLE_W // 4
TRAIN_SYMBOLS = 2 ** 15
CYCLE_BUDGET = 60000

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
    return f"R:{transfer.address:03x}:{data}:{int(transfer.error)}"


def cycle_text(cycle):
    data = "-" if cycle.codes is None else codes_to_hex(cycle.codes)
    apb = "-" if cycle.apb is None else transfer_text(cycle.apb)
    return f"{cycle.rst_n} {cycle.valid} {cycle.los} {data} {apb}"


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
        lines.append(f"{word.cycle} {word.accept_cycle} {int(word.squelch)} "
                     f"{word.epoch:x} {word.data:032x}")
    path.write_text("\n".join(lines) + "\n")


def parse_transfer(text):
    parts = text.split(":")
    if parts[0] == "W" and len(parts) == 5:
        transfer = m.Transfer(True, int(parts[1], 16), int(parts[2], 16), int(parts[3], 16))
        transfer.error = parts[4] == "1"
        return transfer
    if parts[0] == "R" and len(parts) == 4:
        transfer = m.Transfer(False, int(parts[1], 16))
        transfer.read_data = None if parts[2] == "x" else int(parts[2], 16)
        transfer.error = parts[3] == "1"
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
        if len(fields) != 5 or any(f not in "01" for f in fields[:3]):
            raise ValueError(f"{path}:{number}: bad line")
        codes = None
        if fields[3] != "-":
            if len(fields[3]) != DATA_DIGITS:
                raise ValueError(f"{path}:{number}: data is not {DATA_DIGITS} digits")
            codes = hex_to_codes(fields[3])
        apb = None if fields[4] == "-" else parse_transfer(fields[4])
        cycles.append(m.Cycle(int(fields[0]), int(fields[1]), int(fields[2]), codes, apb))
    raise ValueError(f"{path}: no E line")


def read_exp(path):
    words = []
    for line in pathlib.Path(path).read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        cycle, accept, squelch, epoch, data = line.split(" ")
        if len(data) != 32 or squelch not in "01":
            raise ValueError(f"{path}: bad line {line!r}")
        words.append((int(cycle), int(accept), int(squelch), int(epoch, 16), int(data, 16)))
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

    @property
    def now(self):
        return len(self.cycles)

    def note(self, text):
        self.comments.setdefault(self.now, []).append(text)

    def tick(self, rst_n=1, valid=0, los=0, codes=None):
        apb = self.scheduled.pop(self.now, None)
        ready = rst_n and self.model.previous_rst_n and not self.model.apb_busy
        if apb is None and self.queue and not self.scheduled and ready:
            apb = self.queue.pop(0)
        cycle = m.Cycle(rst_n, valid, los, None if codes is None else np.asarray(codes, np.uint8), apb)
        self.model.step(cycle)
        self.cycles.append(cycle)
        return cycle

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
    def ctrl_data(enable=1, commit=0, l_change=0, staging_clear=0):
        return (enable << m.CTRL_ENABLE) | (commit << m.CTRL_COMMIT) \
            | (l_change << m.CTRL_L_CHANGE) | (staging_clear << m.CTRL_STAGING_CLEAR)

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
# Main
# =============================================================================


def generate(folder):
    folder = pathlib.Path(folder)
    folder.mkdir(parents=True, exist_ok=True)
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
    names = []
    total = 0
    for build in builders:
        words, case = build(folder)
        names.append(case.name)
        total += case.now
        latency = [word.cycle - word.accept_cycle for word in words]
        squelched = sum(word.squelch for word in words)
        print(f"{case.name:24s} {case.now:6d} cycles {len(words):5d} words "
              f"{squelched:4d} squelched latency {min(latency)}..{max(latency)}")
    (folder / "tests.txt").write_text("\n".join(names) + "\n")
    print(f"{len(names)} cases, {total} cycles")
    if total > CYCLE_BUDGET:
        raise SystemExit(f"cases take {total} cycles, above the budget of {CYCLE_BUDGET}")
    return names


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write top-level test cases.")
    parser.add_argument("folder", help="output folder")
    args = parser.parse_args(argv)
    generate(args.folder)
    return 0


if __name__ == "__main__":
    sys.exit(main())
