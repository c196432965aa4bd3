# =============================================================================
# eru_model.py : bit-exact transaction-level model of the equalizer
# =============================================================================

import dataclasses

import numpy as np

# =============================================================================
# Sizes
# =============================================================================

SYMBOLS        = 128
SAMPLES        = 256
SAMPLE_W       = 7
PHASES         = 2
BLOCKS         = 4
BLOCK_SYMBOLS  = 32
HALF           = 16
L_MIN          = 2
L_MAX          = 5
HEAD           = 2 * (L_MAX + 1)
BLOCK_SPAN     = BLOCK_SYMBOLS + 2 * HEAD
WORD_SPAN      = SYMBOLS + 2 * HEAD
STEPS          = (HALF + HEAD) // 2
PATTERNS       = 2 ** (L_MAX + 1)
REP_W          = 9
REP_MIN        = -(2 ** (REP_W - 1))
REP_MAX        = 2 ** (REP_W - 1) - 1
BM_W           = 10
PM_W           = 14
EPOCH_W        = 4
EPOCHS         = 2 ** EPOCH_W
REP_BASE       = -192
REP_STEP       = 128
DEFAULT_KEY_LSB = L_MAX - 3

# =============================================================================
# Timing
# =============================================================================

LATENCY         = 41
LATENCY_MAX     = 64
HOLD_MAX        = 23
RELEASE_DELAY   = 3     # successor accepted in c, word released in c + 3
FLUSH_DELAY     = 4     # ENABLE cleared in w, word released in w + 4
RELEASE_TO_OUT  = 37
D_DRAIN         = 40
COMMIT_BOUND    = D_DRAIN + 2
L_CHANGE_WRITES = PATTERNS
L_CHANGE_BOUND  = L_CHANGE_WRITES + D_DRAIN + 2
HOLDOFF_MAX     = 64

# The specification does not say how many cycles after acceptance STATUS.LOS,
# STATUS.STUCK and the LOS and STUCK interrupts follow a word, so reads inside
# this many cycles after a change are reported as unknown.
INGRESS_FLAG_SLACK = 4

# =============================================================================
# Register map
# =============================================================================

ADDR_ID            = 0x000
ADDR_VERSION       = 0x004
ADDR_CONFIG        = 0x008
ADDR_CTRL          = 0x010
ADDR_STATUS        = 0x014
ADDR_L_NEXT        = 0x018
ADDR_IN_CTRL       = 0x020
ADDR_IN_OFFSET     = 0x024
ADDR_IN_CLIP       = 0x028
ADDR_STUCK_WORDS   = 0x02C
ADDR_LOS_HOLDOFF   = 0x030
ADDR_TRAIN_COUNT   = 0x040
ADDR_TRAIN_LOCK    = 0x044
ADDR_TRAIN_TIMEOUT = 0x048
ADDR_TRAIN_STATUS  = 0x04C
ADDR_TRACK_CTRL    = 0x050
ADDR_MON_CTRL      = 0x060
ADDR_MON_BITS_LO   = 0x064
ADDR_MON_BITS_HI   = 0x068
ADDR_MON_ERRORS    = 0x06C
ADDR_MON_LOCK_LOSS = 0x070
ADDR_MON_QUALITY   = 0x074
ADDR_MON_CLIPPED   = 0x078
ADDR_MON_SATURATED = 0x07C
ADDR_MON_SQUELCHED = 0x080
ADDR_IRQ_STATUS    = 0x090
ADDR_IRQ_ENABLE    = 0x094
ADDR_ACTIVE_INFO   = 0x0A0
ADDR_SHADOW_INFO   = 0x0A4
ADDR_ACTIVE_TABLE  = 0x400
ADDR_SHADOW_TABLE  = 0x500

ID_VALUE      = 0x4552554D
VERSION_VALUE = 0x00010000
CONFIG_VALUE  = SYMBOLS | (L_MAX << 8) | (BLOCKS << 12) | (LATENCY << 16)

CTRL_ENABLE        = 0
CTRL_TRACK_ENABLE  = 1
CTRL_COMMIT        = 8
CTRL_L_CHANGE      = 9
CTRL_RETRAIN       = 10
CTRL_SNAPSHOT      = 11
CTRL_STAGING_CLEAR = 12

STATUS_BUSY          = 8
STATUS_PEND_COMMIT   = 9
STATUS_PEND_L_CHANGE = 10
STATUS_PEND_LOAD     = 11
STATUS_PEND_TRACK    = 12
STATUS_STAGING       = 13
STATUS_STAGING_LOST  = 14
STATUS_ACQUIRED      = 15
STATUS_LOS           = 16
STATUS_STUCK         = 17
STATUS_TRAIN_LOCKED  = 18
STATUS_MON_LOCKED    = 19

IRQ_COMMIT_DONE   = 0
IRQ_L_CHANGE_DONE = 1
IRQ_TRAIN_DONE    = 2
IRQ_TRAIN_FAIL    = 3
IRQ_LOS           = 4
IRQ_STUCK         = 5
IRQ_MON_LOCK_LOSS = 6
IRQ_STAGING_LOST  = 7
IRQ_TRACK_COMMIT  = 8
IRQ_MASK          = 0x1FF

MONITOR_REGISTERS = (ADDR_MON_BITS_LO, ADDR_MON_BITS_HI, ADDR_MON_ERRORS,
                     ADDR_MON_LOCK_LOSS, ADDR_MON_QUALITY, ADDR_MON_CLIPPED,
                     ADDR_MON_SATURATED, ADDR_MON_SQUELCHED)
READ_ONLY = (ADDR_ID, ADDR_VERSION, ADDR_CONFIG, ADDR_STATUS, ADDR_TRAIN_STATUS,
             ADDR_ACTIVE_INFO, ADDR_SHADOW_INFO) + MONITOR_REGISTERS


@dataclasses.dataclass
class Field:
    """One writable field: bit position, width, reset value and legal range."""

    lsb: int
    width: int
    reset: int
    low: int | None = None
    high: int | None = None

    def extract(self, value):
        return (value >> self.lsb) & ((1 << self.width) - 1)

    def legal(self, value):
        return (self.low is None or value >= self.low) and (self.high is None or value <= self.high)


# RW registers other than CTRL and the interrupt registers
FIELDS = {
    ADDR_L_NEXT:        {"l": Field(0, 3, 5, L_MIN, L_MAX)},
    ADDR_IN_CTRL:       {"polarity": Field(0, 1, 0), "phase": Field(1, 1, 0)},
    ADDR_IN_OFFSET:     {"offset": Field(0, 7, 0)},
    ADDR_IN_CLIP:       {"clip": Field(0, 6, 63)},
    ADDR_STUCK_WORDS:   {"stuck_words": Field(0, 8, 8)},
    ADDR_LOS_HOLDOFF:   {"los_holdoff": Field(0, 7, 16, 0, HOLDOFF_MAX)},
    ADDR_TRAIN_COUNT:   {"train_count": Field(0, 19, 262144, 1, 262144)},
    ADDR_TRAIN_LOCK:    {"check_words": Field(0, 8, 4, 1, 255),
                         "err_max": Field(8, 8, 128),
                         "min_ones": Field(16, 16, 128)},
    ADDR_TRAIN_TIMEOUT: {"train_timeout": Field(0, 16, 4096, 1, 65535)},
    ADDR_TRACK_CTRL:    {"track_shift": Field(0, 4, 6, 1, 12),
                         "track_interval": Field(16, 16, 256, 1, 65535)},
    ADDR_MON_CTRL:      {"mon_window": Field(0, 16, 1024, 1, 65535)},
}


class ModelError(Exception):
    """A stimulus that the specification does not define, or that this model
    does not cover yet."""


# =============================================================================
# Tables
# =============================================================================


def reset_table():
    """Both entries REP_BASE + REP_STEP x (ones among b(k-1), b(k-2), b(k-3))."""
    pattern = np.arange(PATTERNS)
    ones = sum((pattern >> (DEFAULT_KEY_LSB + i)) & 1 for i in range(3))
    entry = REP_BASE + REP_STEP * ones
    return np.repeat(entry[:, None], PHASES, axis=1).astype(np.int64)


def l_change_table(active, memory, memory_next):
    """Shadow contents written by an L change from memory to memory_next."""
    active = np.asarray(active, dtype=np.int64)
    result = active.copy()
    used = 2 ** (memory_next + 1)
    pattern = np.arange(used)
    if memory_next < memory:
        shift = memory - memory_next
        total = sum(active[(pattern << shift) + part] for part in range(2 ** shift))
        result[:used] = (total + 2 ** (shift - 1)) >> shift
    elif memory_next > memory:
        result[:used] = active[pattern >> (memory_next - memory)]
    return result


def table_word(entry):
    """APB word of one pattern, both phases sign-extended to 16 bits."""
    return (int(entry[0]) & 0xFFFF) | ((int(entry[1]) & 0xFFFF) << 16)


def table_write_data(entry):
    """APB write data of one pattern."""
    return (int(entry[0]) & 0x1FF) | ((int(entry[1]) & 0x1FF) << 16)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# =============================================================================
# Ingress
# =============================================================================


def correct_samples(codes, polarity, offset, clip):
    """Signed, corrected samples of one word and its clipped-sample count."""
    value = np.asarray(codes, dtype=np.int64) - 64
    if polarity:
        value = np.minimum(-value, 63)
    value = np.clip(value + offset, -64, 63)
    clipped = np.clip(value, -clip, clip)
    return clipped, int(np.count_nonzero(clipped != value))


def is_railed(codes):
    codes = np.asarray(codes)
    return bool(np.all(codes == 0) or np.all(codes == 127))


def phase_map(samples, previous_last, phase):
    """Symbol samples (128 x 2) after sample-phase mapping."""
    samples = np.asarray(samples, dtype=np.int64)
    if phase == 0:
        return samples.reshape(SYMBOLS, PHASES).copy()
    shifted = np.concatenate(([previous_last], samples[:-1]))
    return shifted.reshape(SYMBOLS, PHASES)


# =============================================================================
# Branch metrics
# =============================================================================


def symbol_metrics(symbols, table, bm_w=BM_W):
    """M(k, p) for symbols (..., n, 2) and table (P, 2); result (..., n, P)."""
    symbols = np.asarray(symbols, dtype=np.int32)
    table = np.asarray(table, dtype=np.int32)
    metric = np.zeros(symbols.shape[:-1] + (table.shape[0],), dtype=np.int32)
    for phase in range(PHASES):
        difference = 4 * symbols[..., phase, None] - table[:, phase]
        metric += (difference * difference) >> 8
    return np.minimum(metric, 2 ** bm_w - 1)


def branch_metrics(metrics, k, memory):
    """B(w) over symbols k and k+1 for every window at memory L."""
    window = np.arange(2 ** (memory + 2))
    newer = metrics[:, k + 1, window >> 1]
    older = metrics[:, k, window & (2 ** (memory + 1) - 1)]
    return newer + older


# =============================================================================
# Trellis and merge
# =============================================================================


def acs_select(candidates, pm_w):
    """Tournament over four candidates (..., 4): pairs first, then winners,
    each compare taking the later one only when it is strictly smaller.
    With pm_w None the compare is on true integers, otherwise modulo."""
    def less(a, b):
        if pm_w is None:
            return a < b
        return ((a - b) & ((1 << pm_w) - 1)) >= (1 << (pm_w - 1))

    c0, c1, c2, c3 = (candidates[..., f] for f in range(4))
    pick01 = less(c1, c0)
    pick23 = less(c3, c2)
    low = np.where(pick01, c1, c0)
    high = np.where(pick23, c3, c2)
    pick = less(high, low)
    metric = np.where(pick, high, low)
    choice = np.where(pick, 2 + pick23, pick01).astype(np.uint8)
    return metric, choice


def decode_blocks(metrics, memory, pm_w=PM_W):
    """Decisions of blocks from their span metrics (B, 56, P), (B, 32).

    Forward step j covers span symbols 2j and 2j+1, backward step j covers
    54-2j and 55-2j. pm_w None runs true-integer metrics."""
    count = metrics.shape[0]
    states = 2 ** memory
    mask = None if pm_w is None else (1 << pm_w) - 1
    state = np.arange(states)
    forward_source = (4 * state[:, None] + np.arange(4)) & (states - 1)
    backward_source = (np.arange(4) * states + state[:, None]) >> 2
    forward_window = 4 * state[:, None] + np.arange(4)
    backward_window = np.arange(4) * states + state[:, None]
    dtype = np.int64 if pm_w is None else np.int32

    # forward and backward ACS
    forward = np.zeros((count, states), dtype=dtype)
    backward = np.zeros((count, states), dtype=dtype)
    forward_choice = np.empty((count, STEPS, states), dtype=np.uint8)
    backward_choice = np.empty((count, STEPS, states), dtype=np.uint8)
    for step in range(STEPS):
        branch = branch_metrics(metrics, 2 * step, memory)
        candidates = forward[:, forward_source] + branch[:, forward_window]
        if mask is not None:
            candidates &= mask
        forward, forward_choice[:, step] = acs_select(candidates, pm_w)

        branch = branch_metrics(metrics, BLOCK_SPAN - 2 - 2 * step, memory)
        candidates = backward[:, backward_source] + branch[:, backward_window]
        if mask is not None:
            candidates &= mask
        backward, backward_choice[:, step] = acs_select(candidates, pm_w)

    winner = merge_winner(forward, backward, pm_w)

    # survivors
    rows = np.arange(count)
    bits = np.empty((count, BLOCK_SYMBOLS), dtype=np.uint8)
    path = winner.copy()
    for step in range(STEPS - 1, HEAD // 2 - 1, -1):
        symbol = 2 * step - HEAD
        bits[:, symbol + 1] = (path >> (memory - 1)) & 1
        bits[:, symbol] = (path >> (memory - 2)) & 1
        choice = forward_choice[rows, step, path].astype(np.int64)
        path = (4 * path + choice) & (states - 1)
    path = winner.copy()
    for step in range(STEPS - 1, HEAD // 2 - 1, -1):
        symbol = BLOCK_SPAN - 2 - 2 * step - HEAD
        choice = backward_choice[rows, step, path].astype(np.int64)
        bits[:, symbol + 1] = choice >> 1
        bits[:, symbol] = choice & 1
        path = (choice * states + path) >> 2
    return bits


def merge_winner(forward, backward, pm_w=PM_W):
    """Meeting state of each block from final metrics (B, 2^L); each
    direction is taken relative to state 0 before the sum."""
    forward = np.asarray(forward, dtype=np.int64)
    backward = np.asarray(backward, dtype=np.int64)
    if pm_w is None:
        total = forward + backward
    else:
        total = (_signed_array(forward - forward[:, :1], pm_w)
                 + _signed_array(backward - backward[:, :1], pm_w))
    return np.argmin(total, axis=1)


def _signed_array(value, width):
    value = value & ((1 << width) - 1)
    return np.where(value >= (1 << (width - 1)), value - (1 << width), value)


def decode_spans(spans, table, memory, bm_w=BM_W, pm_w=PM_W, chunk=512):
    """Decisions (W, 128) of words from their spans (W, 152, 2), symbol -12
    first, with one table (64, 2) at memory L."""
    spans = np.asarray(spans)
    used = np.asarray(table)[:2 ** (memory + 1)]
    result = np.empty((spans.shape[0], SYMBOLS), dtype=np.uint8)
    for start in range(0, spans.shape[0], chunk):
        part = spans[start:start + chunk]
        metrics = symbol_metrics(part, used, bm_w)
        blocks = np.stack([metrics[:, BLOCK_SYMBOLS * b:BLOCK_SYMBOLS * b + BLOCK_SPAN]
                           for b in range(BLOCKS)], axis=1)
        blocks = blocks.reshape(-1, BLOCK_SPAN, blocks.shape[-1])
        bits = decode_blocks(blocks, memory, pm_w)
        result[start:start + part.shape[0]] = bits.reshape(part.shape[0], SYMBOLS)
    return result


def word_spans(symbols, predecessor_present, successor_present):
    """Spans (W, 152, 2) of consecutive words (W, 128, 2); absent neighbour
    samples are 0."""
    symbols = np.asarray(symbols, dtype=np.int64)
    count = symbols.shape[0]
    spans = np.zeros((count, WORD_SPAN, PHASES), dtype=np.int64)
    spans[:, HEAD:HEAD + SYMBOLS] = symbols
    if count > 1:
        spans[1:, :HEAD] = symbols[:-1, SYMBOLS - HEAD:]
        spans[:-1, HEAD + SYMBOLS:] = symbols[1:, :HEAD]
    spans[~np.asarray(predecessor_present, dtype=bool), :HEAD] = 0
    spans[~np.asarray(successor_present, dtype=bool), HEAD + SYMBOLS:] = 0
    return spans


def decode_stream(codes, table, memory, bm_w=BM_W, pm_w=PM_W,
                  polarity=0, offset=0, clip=63, phase=0):
    """Decisions of a continuous stream of whole words of ADC codes, with
    every word released normally and the ends of the stream absent."""
    codes = np.asarray(codes)
    words = len(codes) // SAMPLES
    samples = np.empty((words, SAMPLES), dtype=np.int64)
    for index in range(words):
        samples[index], _ = correct_samples(codes[index * SAMPLES:(index + 1) * SAMPLES],
                                            polarity, offset, clip)
    if phase == 0:
        symbols = samples.reshape(words, SYMBOLS, PHASES)
    else:
        previous = np.concatenate(([0], samples[:-1, -1]))
        symbols = np.concatenate((previous[:, None], samples[:, :-1]), axis=1)
        symbols = symbols.reshape(words, SYMBOLS, PHASES)
    present = np.ones(words, dtype=bool)
    predecessor = present.copy()
    predecessor[0] = False
    successor = present.copy()
    successor[-1] = False
    spans = word_spans(symbols, predecessor, successor)
    return decode_spans(spans, table, memory, bm_w, pm_w).reshape(-1)


def bits_to_int(bits):
    """Decision word as an integer, bit k = symbol k."""
    return int.from_bytes(np.packbits(np.asarray(bits, dtype=np.uint8)[::-1]).tobytes(), "big")


# =============================================================================
# Transactions
# =============================================================================


@dataclasses.dataclass
class Transfer:
    """One APB transfer; the expected fields are filled in by the model."""

    write: bool
    address: int
    data: int = 0
    strobe: int = 0xF
    read_data: int | None = None
    error: bool | None = None
    setup_cycle: int | None = None
    complete_cycle: int | None = None


@dataclasses.dataclass
class Cycle:
    """Inputs of one clock cycle."""

    rst_n: int = 1
    valid: int = 0
    los: int = 0
    codes: np.ndarray | None = None
    apb: Transfer | None = None


@dataclasses.dataclass
class Bank:
    entries: np.ndarray
    epoch: int = 0
    memory: int = L_MAX

    def copy(self):
        return Bank(self.entries.copy(), self.epoch, self.memory)


@dataclasses.dataclass
class Word:
    """An accepted word, from ingress to the decision port."""

    accept_cycle: int
    symbols: np.ndarray
    los: bool
    stuck: bool
    holdoff: bool
    predecessor: "Word | None"
    successor: "Word | None" = None
    release_cycle: int | None = None
    release_rule: str | None = None
    bank: Bank | None = None
    acquired: bool = False
    dropped: bool = False
    squelch_causes: tuple = ()
    data: int = 0

    @property
    def output_cycle(self):
        return None if self.release_cycle is None else self.release_cycle + RELEASE_TO_OUT


@dataclasses.dataclass
class OutputWord:
    cycle: int
    accept_cycle: int
    squelch: bool
    epoch: int
    data: int
    causes: tuple = ()
    rule: str = "normal"


@dataclasses.dataclass
class Operation:
    kind: str
    serve: int
    swap: int
    copy: int
    memory: int
    new_entries: np.ndarray | None = None
    old_entries: np.ndarray | None = None


# =============================================================================
# Block model
# =============================================================================


class Model:
    """Cycle-driven model of eru_top. Feed one Cycle per step(), then call
    finish(); words are decoded in batches at the end."""

    def __init__(self, bm_w=BM_W, pm_w=PM_W):
        self.bm_w = bm_w
        self.pm_w = pm_w
        self.cycle = 0
        self.previous_rst_n = 0
        self.words = []
        self.transfers = []
        self.apb_active = None
        self.ended = False
        self._reset()

    # -------------------------------------------------------------------------
    # Reset
    # -------------------------------------------------------------------------

    def _reset(self):
        self.enable = 0
        self.track_enable = 0
        self.fields = {name: field.reset for register in FIELDS.values()
                       for name, field in register.items()}
        self.irq_status = 0
        self.irq_enable = 0
        self.banks = [Bank(reset_table()), Bank(reset_table())]
        self.active = 0
        self.locked = False
        self.operation = None
        self.pending = {"l_change": False, "commit": False}
        self.staging = False
        self.staging_lost = False
        self.acquired = False

        self.previous_last = 0
        self.stream_start = True
        self.railed_run = 0
        self.since_los = None
        self.last_los = False
        self.last_stuck = False
        self.flag_change_cycle = None
        self.irq_ingress_cycle = None
        self.held = None
        self.stamps = {}

    # -------------------------------------------------------------------------
    # Register reads
    # -------------------------------------------------------------------------

    def _status(self):
        value = self.banks[self.active].epoch
        value |= self.banks[self.active].memory << 4
        value |= int(self.locked) << STATUS_BUSY
        value |= int(self.pending["commit"]) << STATUS_PEND_COMMIT
        value |= int(self.pending["l_change"]) << STATUS_PEND_L_CHANGE
        value |= int(self.staging) << STATUS_STAGING
        value |= int(self.staging_lost) << STATUS_STAGING_LOST
        value |= int(self.acquired) << STATUS_ACQUIRED
        value |= int(self.last_los) << STATUS_LOS
        value |= int(self.last_stuck) << STATUS_STUCK
        return value

    def _ingress_flags_settled(self):
        change = self.flag_change_cycle
        return change is None or self.cycle > change + INGRESS_FLAG_SLACK

    def _shadow_entry_read(self, pattern):
        shadow = self.banks[1 - self.active].entries[pattern]
        operation = self.operation
        if (operation is not None and operation.kind == "l_change"
                and operation.serve + 2 <= self.cycle <= operation.serve + L_CHANGE_WRITES
                and not np.array_equal(operation.new_entries[pattern],
                                       operation.old_entries[pattern])):
            # The order of the L-change writes is not specified.
            return None
        return table_word(shadow)

    def read_register(self, address):
        """(data, error) of a read in the current cycle; data None is unknown."""
        if address & 3:
            return 0, True
        if ADDR_ACTIVE_TABLE <= address < ADDR_ACTIVE_TABLE + 4 * PATTERNS:
            pattern = (address - ADDR_ACTIVE_TABLE) >> 2
            return table_word(self.banks[self.active].entries[pattern]), False
        if ADDR_SHADOW_TABLE <= address < ADDR_SHADOW_TABLE + 4 * PATTERNS:
            return self._shadow_entry_read((address - ADDR_SHADOW_TABLE) >> 2), False
        if address == ADDR_ID:
            return ID_VALUE, False
        if address == ADDR_VERSION:
            return VERSION_VALUE, False
        if address == ADDR_CONFIG:
            return CONFIG_VALUE, False
        if address == ADDR_CTRL:
            return self.enable | (self.track_enable << CTRL_TRACK_ENABLE), False
        if address == ADDR_STATUS:
            return (self._status() if self._ingress_flags_settled() else None), False
        if address in FIELDS:
            value = 0
            for name, field in FIELDS[address].items():
                value |= (self.fields[name] & ((1 << field.width) - 1)) << field.lsb
            return value, False
        if address == ADDR_TRAIN_STATUS or address in MONITOR_REGISTERS:
            return 0, False
        if address == ADDR_IRQ_STATUS:
            settled = (self.irq_ingress_cycle is None
                       or self.cycle > self.irq_ingress_cycle + INGRESS_FLAG_SLACK)
            return (self.irq_status if settled else None), False
        if address == ADDR_IRQ_ENABLE:
            return self.irq_enable, False
        if address in (ADDR_ACTIVE_INFO, ADDR_SHADOW_INFO):
            index = self.active if address == ADDR_ACTIVE_INFO else 1 - self.active
            bank = self.banks[index]
            value = bank.epoch | (bank.memory << 4) | (index << 8)
            if address == ADDR_SHADOW_INFO:
                value |= int(self.locked) << 9
            return value, False
        return 0, True

    def irq(self):
        return bool(self.irq_status & self.irq_enable)

    # -------------------------------------------------------------------------
    # Register writes
    # -------------------------------------------------------------------------

    @staticmethod
    def _is_shadow(address):
        return (ADDR_SHADOW_TABLE <= address < ADDR_SHADOW_TABLE + 4 * PATTERNS
                and not address & 3)

    def _write_refused(self, transfer):
        address, data = transfer.address, transfer.data
        if address & 3 or transfer.strobe != 0xF:
            return True
        if self._is_shadow(address):
            return self.staging_lost
        if address == ADDR_CTRL:
            return bool(data >> CTRL_COMMIT & 1) and self.staging_lost
        if address in (ADDR_IRQ_STATUS, ADDR_IRQ_ENABLE):
            return False
        if address in FIELDS:
            return not all(field.legal(field.extract(data)) for field in FIELDS[address].values())
        return True

    def _apply_write(self, transfer, events):
        """Register effects of an accepted write, at the end of this cycle."""
        address, data = transfer.address, transfer.data
        if self._is_shadow(address):
            pattern = (address - ADDR_SHADOW_TABLE) >> 2
            shadow = self.banks[1 - self.active]
            shadow.entries[pattern] = (signed(data, REP_W), signed(data >> 16, REP_W))
            self.staging = True
        elif address == ADDR_CTRL:
            self._apply_ctrl(data)
        elif address == ADDR_IRQ_STATUS:
            events["clear"] = data & IRQ_MASK
        elif address == ADDR_IRQ_ENABLE:
            self.irq_enable = data & IRQ_MASK
        else:
            for name, field in FIELDS[address].items():
                value = field.extract(data)
                self.fields[name] = signed(value, 7) if name == "offset" else value

    def _apply_ctrl(self, data):
        if data >> CTRL_TRACK_ENABLE & 1:
            raise ModelError("tracking is not modelled yet")
        if data >> CTRL_RETRAIN & 1:
            raise ModelError("training is not modelled yet")
        if data >> CTRL_SNAPSHOT & 1:
            raise ModelError("monitor counters are not modelled yet")
        enable = data >> CTRL_ENABLE & 1
        if self.enable and not enable:
            self._flush()
        if enable and not self.enable:
            self.stream_start = True
            self.previous_last = 0
        self.enable = enable
        if data >> CTRL_COMMIT & 1:
            self.pending["commit"] = True
        if data >> CTRL_L_CHANGE & 1:
            self.pending["l_change"] = True
        if data >> CTRL_STAGING_CLEAR & 1:
            self.staging_lost = False

    # -------------------------------------------------------------------------
    # Window
    # -------------------------------------------------------------------------

    def _release(self, word, cycle, rule):
        word.release_cycle = cycle
        word.release_rule = rule
        self.stamps.setdefault(cycle - 1, []).append(word)
        if self.held is word:
            self.held = None

    def _flush(self):
        word = self.held
        if word is None:
            return
        if self.cycle + FLUSH_DELAY < word.accept_cycle + FLUSH_DELAY + HOLD_MAX:
            self._release(word, self.cycle + FLUSH_DELAY, "flush")
        else:
            self._release(word, word.accept_cycle + FLUSH_DELAY + HOLD_MAX, "hold")

    def _accept(self, cycle):
        codes = np.zeros(SAMPLES, dtype=np.int64) if cycle.codes is None else cycle.codes
        fields = self.fields
        samples, _ = correct_samples(codes, fields["polarity"], fields["offset"], fields["clip"])
        los = bool(cycle.los)
        self.railed_run = self.railed_run + 1 if is_railed(codes) else 0
        stuck = fields["stuck_words"] != 0 and self.railed_run >= fields["stuck_words"]
        # each word compares its own count with the setting in force at accept
        if los:
            holdoff = False
            self.since_los = 0
        elif self.since_los is None:
            holdoff = False
        else:
            self.since_los += 1
            holdoff = self.since_los <= fields["los_holdoff"]
        if los or stuck:
            samples = np.zeros_like(samples)
        previous_last = 0 if self.stream_start else self.previous_last
        symbols = phase_map(samples, previous_last, fields["phase"])
        self.previous_last = int(samples[-1])

        # ingress status and events
        if (los, stuck) != (self.last_los, self.last_stuck):
            self.flag_change_cycle = self.cycle
        events = 0
        if los and not self.last_los:
            events |= 1 << IRQ_LOS
        if stuck and not self.last_stuck:
            events |= 1 << IRQ_STUCK
        if events:
            self.irq_ingress_cycle = self.cycle
        self.last_los, self.last_stuck = los, stuck

        predecessor = None if self.stream_start else (self.words[-1] if self.words else None)
        word = Word(self.cycle, symbols, los, stuck, holdoff, predecessor)
        if self.held is not None:
            self.held.successor = word
            self._release(self.held, self.cycle + RELEASE_DELAY, "normal")
        self.held = word
        self.words.append(word)
        self.stream_start = False
        return events

    # -------------------------------------------------------------------------
    # Sequencer
    # -------------------------------------------------------------------------

    def _serve(self, kind):
        cycle = self.cycle
        active = self.banks[self.active]
        events = 0
        if kind == "commit":
            operation = Operation(kind, cycle, cycle, cycle + D_DRAIN + 1, active.memory)
            self.staging = False
        else:
            memory = self.fields["l"]
            swap = cycle + L_CHANGE_WRITES
            operation = Operation(kind, cycle, swap, swap + D_DRAIN + 1, memory)
            operation.new_entries = l_change_table(active.entries, active.memory, memory)
            operation.old_entries = self.banks[1 - self.active].entries.copy()
            if self.staging:
                self.staging_lost = True
                self.pending["commit"] = False
                events |= 1 << IRQ_STAGING_LOST
            self.staging = False
        self.pending[kind] = False
        self.operation = operation
        self.locked = True
        return events

    def _sequencer_end_of_cycle(self):
        operation = self.operation
        events = 0
        if operation is None:
            return events
        cycle = self.cycle
        if operation.kind == "l_change" and operation.serve < cycle <= operation.swap:
            pattern = cycle - operation.serve - 1
            shadow = self.banks[1 - self.active]
            shadow.entries[pattern] = operation.new_entries[pattern]
        if cycle == operation.swap:
            old = self.banks[self.active]
            self.active = 1 - self.active
            new = self.banks[self.active]
            new.epoch = (old.epoch + 1) % EPOCHS
            new.memory = operation.memory
            if operation.kind == "commit":
                self.acquired = True
        if cycle == operation.copy:
            self.banks[1 - self.active] = self.banks[self.active].copy()
            self.locked = False
            self.operation = None
            events |= 1 << (IRQ_COMMIT_DONE if operation.kind == "commit" else IRQ_L_CHANGE_DONE)
        return events

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------

    def step(self, cycle):
        """Run one cycle of inputs. Returns the transfer completed in it."""
        if self.ended:
            raise ModelError("stimulus already ended")
        if self.cycle == 0 and cycle.rst_n:
            raise ModelError("the stimulus must start in reset")
        in_reset = not self.previous_rst_n
        completed = None
        events = {"set": 0, "clear": 0}

        # APB
        if cycle.apb is not None:
            if self.apb_active is not None:
                raise ModelError(f"APB schedule overrun in cycle {self.cycle}")
            if not cycle.rst_n:
                raise ModelError("APB transfer set up in reset")
            cycle.apb.setup_cycle = self.cycle
            self.transfers.append(cycle.apb)
        transfer = self.apb_active
        shadow_write_access = False
        if transfer is not None:
            if not cycle.rst_n:
                raise ModelError("APB transfer in progress at reset")
            refused = transfer.write and self._write_refused(transfer)
            shadow_write_access = transfer.write and self._is_shadow(transfer.address)
            waits = shadow_write_access and self.locked and not refused
            if not in_reset and not waits:
                completed = transfer
                transfer.complete_cycle = self.cycle
                if transfer.write:
                    transfer.error = refused
                    transfer.read_data = None
                else:
                    transfer.read_data, transfer.error = self.read_register(transfer.address)
                    if transfer.error:
                        transfer.read_data = 0

        # sequencer serve
        serve = None
        if not self.locked and not shadow_write_access and not in_reset:
            for kind in ("l_change", "commit"):
                if self.pending[kind]:
                    serve = kind
                    break

        # window stamps for releases in the next cycle
        for word in self.stamps.pop(self.cycle, []):
            word.bank = self.banks[self.active].copy()
            word.acquired = self.acquired

        # hold limit
        held = self.held
        if held is not None and self.cycle == held.accept_cycle + 2 + HOLD_MAX:
            self._release(held, held.accept_cycle + FLUSH_DELAY + HOLD_MAX, "hold")

        # ingress
        if cycle.valid and cycle.rst_n and self.enable and not in_reset:
            events["set"] |= self._accept(cycle)

        # end of cycle
        if serve is not None:
            events["set"] |= self._serve(serve)
        events["set"] |= self._sequencer_end_of_cycle()
        if completed is not None:
            self.apb_active = None
            if completed.write and not completed.error:
                self._apply_write(completed, events)
        if cycle.apb is not None:
            self.apb_active = cycle.apb
        self.irq_status = (self.irq_status & ~events["clear"]) | events["set"]

        # reset
        if not cycle.rst_n:
            for word in self.words:
                if word.output_cycle is None or word.output_cycle > self.cycle:
                    word.dropped = True
            self._reset()
        self.previous_rst_n = cycle.rst_n
        self.cycle += 1
        return completed

    @property
    def apb_busy(self):
        return self.apb_active is not None

    # -------------------------------------------------------------------------
    # End of stimulus
    # -------------------------------------------------------------------------

    def in_flight(self):
        return any(not word.dropped and (word.output_cycle is None or word.output_cycle >= self.cycle)
                   for word in self.words)

    def finish(self, idle_limit=200):
        """Idle cycles after the end of the stimulus, then decode."""
        if self.apb_busy:
            raise ModelError("APB transfer in progress at the end of the stimulus")
        idle = 0
        while self.in_flight() and idle < idle_limit:
            self.step(Cycle())
            idle += 1
        self.ended = True
        self._decode()
        self._mask_monitor_status()
        return self.output_words()

    def _mask_monitor_status(self):
        # STATUS.MON_LOCKED and the lock-loss interrupt follow the monitor,
        # which is not modelled, so reads from the first word that could
        # lock its checker on are reported as unknown.
        words = [word for word in self.output_words() if not word.squelch]
        check_words = self.fields["check_words"]
        first = monitor_lock_cycle(words, check_words, self.fields["err_max"],
                                   self.fields["min_ones"])
        if first is None:
            return
        for transfer in self.transfers:
            if (not transfer.write and transfer.address in (ADDR_STATUS, ADDR_IRQ_STATUS)
                    and transfer.complete_cycle is not None and transfer.complete_cycle >= first):
                transfer.read_data = None

    def _decode(self):
        groups = {}
        for word in self.words:
            if word.dropped or word.release_cycle is None:
                continue
            causes = []
            predecessor_present = word.predecessor is not None
            successor_present = word.release_rule == "normal"
            if not predecessor_present or not successor_present:
                causes.append("absent")
            neighbours = [word] + ([word.predecessor] if predecessor_present else []) \
                + ([word.successor] if successor_present else [])
            if any(other.los for other in neighbours):
                causes.append("los")
            if any(other.stuck for other in neighbours):
                causes.append("stuck")
            if word.holdoff:
                causes.append("holdoff")
            if not word.acquired:
                causes.append("acquire")
            word.squelch_causes = tuple(causes)
            if causes:
                word.data = 0
                continue
            key = (word.bank.memory, word.bank.entries.tobytes())
            groups.setdefault(key, (word.bank, []))[1].append(word)
        for bank, members in groups.values():
            symbols = np.stack([word.symbols for word in members])
            spans = word_spans(symbols, np.ones(len(members), bool), np.ones(len(members), bool))
            for index, word in enumerate(members):
                spans[index, :HEAD] = word.predecessor.symbols[SYMBOLS - HEAD:]
                spans[index, HEAD + SYMBOLS:] = word.successor.symbols[:HEAD]
            bits = decode_spans(spans, bank.entries, bank.memory, self.bm_w, self.pm_w)
            for word, row in zip(members, bits):
                word.data = bits_to_int(row)

    def output_words(self):
        """Output words in order: (cycle, accept_cycle, squelch, epoch, data)."""
        words = [word for word in self.words if not word.dropped and word.release_cycle is not None]
        words.sort(key=lambda word: word.output_cycle)
        return [OutputWord(word.output_cycle, word.accept_cycle, bool(word.squelch_causes),
                           word.bank.epoch, word.data, word.squelch_causes, word.release_rule)
                for word in words]


# =============================================================================
# Monitor lock check
# =============================================================================


def prbs31_predict(seed, count):
    """count bits after 31 seed bits (oldest first), t(n) = t(n-31) ^ t(n-28)."""
    bits = np.empty(31 + count, dtype=np.uint8)
    bits[:31] = seed
    for start in range(31, 31 + count, 28):
        stop = min(start + 28, 31 + count)
        bits[start:stop] = bits[start - 31:stop - 31] ^ bits[start - 28:stop - 28]
    return bits[31:]


def word_bits(data):
    return np.array([(data >> k) & 1 for k in range(SYMBOLS)], dtype=np.uint8)


def monitor_lock_cycle(words, check_words, err_max, min_ones):
    """Output cycle of the first unsquelched word from which a PRBS31
    checker seeded on it could lock, or None."""
    for start in range(len(words) - check_words):
        group = words[start:start + check_words + 1]
        seed = word_bits(group[0].data)
        checked = np.concatenate([word_bits(word.data) for word in group[1:]])
        predicted = prbs31_predict(seed[:31], SYMBOLS - 31 + len(checked))[SYMBOLS - 31:]
        errors = int(np.count_nonzero(predicted != checked))
        if errors <= err_max and int(checked.sum()) >= min_ones:
            return group[0].cycle
    return None


# =============================================================================
# Whole stimulus
# =============================================================================


def run(cycles, bm_w=BM_W, pm_w=PM_W):
    """Run a whole stimulus. Returns (output words, transfers with results)."""
    model = Model(bm_w, pm_w)
    for cycle in cycles:
        model.step(cycle)
    return model.finish(), model.transfers
