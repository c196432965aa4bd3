# =============================================================================
# eru_model.py : bit-exact transaction-level model of the equalizer
# =============================================================================

import dataclasses
import os

import numpy as np

# =============================================================================
# Sizes
# =============================================================================

# ERU_REDUCED=1 in the environment selects the reduced build of the
# specification's sizes section. It is read once, at import.
REDUCED        = os.environ.get("ERU_REDUCED", "0") not in ("", "0")

SYMBOLS        = 32 if REDUCED else 128
PHASES         = 2
SAMPLES        = PHASES * SYMBOLS
SAMPLE_W       = 7
BLOCK_SYMBOLS  = 32
BLOCKS         = SYMBOLS // BLOCK_SYMBOLS
HALF           = 16
L_MIN          = 2
L_MAX          = 3 if REDUCED else 5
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
TRACK_FRACTION = 8
TRACK_HALF     = 1 << (TRACK_FRACTION - 1)
TRACK_SCALE    = 1024   # Q1.6 sample to the tracker's Q1.16

# =============================================================================
# Modes
# =============================================================================

MODE_NRZ        = 0
MODE_PAM4       = 1
PAM4_L_MIN      = 1
PAM4_L_MAX      = 1 if REDUCED else 2
PAM4_SYMBOLS    = SYMBOLS // 2
PATTERN_BITS    = L_MAX + 1
MEMORY_RANGE    = {MODE_NRZ: (L_MIN, L_MAX), MODE_PAM4: (PAM4_L_MIN, PAM4_L_MAX)}

# =============================================================================
# Timing
# =============================================================================

LATENCY         = 37 if REDUCED else 41
LATENCY_MAX     = 64
HOLD_MAX        = LATENCY_MAX - LATENCY
RELEASE_DELAY   = 3     # successor accepted in c, word released in c + 3
FLUSH_DELAY     = 4     # ENABLE cleared in w, word released in w + 4
RELEASE_TO_OUT  = LATENCY - RELEASE_DELAY - 1
D_DRAIN         = 36 if REDUCED else 40
COMMIT_BOUND    = D_DRAIN + 2
L_CHANGE_WRITES = PATTERNS
L_CHANGE_BOUND  = L_CHANGE_WRITES + D_DRAIN + 2
DIVIDE_FIRST    = 24    # buffer pattern q written at the end of d + 24 + 12 q
DIVIDE_STEP     = 12
DIVIDE_CYCLES   = DIVIDE_FIRST + DIVIDE_STEP * (PATTERNS - 1) + 1   # complete from d + 781
INSTALL_SWAP    = 0     # the install writes and swaps in its serve cycle
INSTALL_BOUND   = D_DRAIN + 2
LEVEL_SUM_W     = 27
HOLDOFF_MAX     = 64
TRACK_DELAY     = 1     # tracker shadow write in o(N) + 1
APPLY_DELAY     = 2     # trainer and monitor applied in o(N) + 2
CLIP_DELAY      = 2     # clipped samples applied in c + 2
REQUEST_DELAY   = 1     # CTRL request reaches its unit in w + 1
FLAG_DELAY      = 1     # STATUS.LOS and STUCK of a word accepted in c from c + 2
FLAG_IRQ_DELAY  = 2     # its LOS and STUCK events read 1 from c + 3

# =============================================================================
# Burst mode sizes and timing
# =============================================================================

PROFILES            = 4 if REDUCED else 64
PROFILE_ROWS        = PATTERNS // 2
PREFETCH_LAT        = PROFILE_ROWS + 2
SAVE_LAT            = PROFILE_ROWS
PROFILE_LOAD_LAST   = PATTERNS + 1          # last busy cycle, from h
PROFILE_SAVE_LAST   = PROFILE_ROWS
PROFILE_SET_LAST    = 1
PROFILE_LOAD_RAM    = 2 * PROFILE_ROWS - 1  # last row read of a LOAD, from h
FIT_FIRST_WRITE     = 16
FIT_SWAP            = FIT_FIRST_WRITE + PATTERNS - 1
FIT_BOUND           = FIT_SWAP + D_DRAIN + 2
ANNOUNCE_DELAY      = 2     # announcement taken in a arrives in a + 2
FLAG_ARRIVAL        = 2     # flag of a word accepted in c arrives in c + 2
LEVEL_DELAY         = 6     # measurement done in c_K + 6
BURST_LEAD          = 26 if REDUCED else 98
BURST_SPACING       = max(SAVE_LAT + PREFETCH_LAT + 1, D_DRAIN + 2)
INSTALL_WORDS       = COMMIT_BOUND + FIT_BOUND + 1
INSTALL_WORDS_UNFIT = COMMIT_BOUND + 1
GAIN_ONE            = 256
GAIN_MIN            = 128
GAIN_MAX            = 512
LEVEL_WORDS_ALLOWED = (4, 8, 16, 32, 64)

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
ADDR_MON_BURSTS    = 0x084
ADDR_MON_LATE_BURSTS = 0x088
ADDR_IRQ_STATUS    = 0x090
ADDR_IRQ_ENABLE    = 0x094
ADDR_ACTIVE_INFO   = 0x0A0
ADDR_SHADOW_INFO   = 0x0A4
ADDR_BURST_CTRL    = 0x0B0
ADDR_BURST_STATUS  = 0x0B4
ADDR_BURST_FIT     = 0x0B8
ADDR_PROFILE_CMD   = 0x0C0
ADDR_PROFILE_INFO  = 0x0C4
ADDR_PROFILE_LEVEL = 0x0C8
ADDR_ACTIVE_TABLE  = 0x400
ADDR_SHADOW_TABLE  = 0x500

VERSION_MAJOR = 1
VERSION_MINOR = 2

ID_VALUE      = 0x4552554D
VERSION_VALUE = (VERSION_MAJOR << 16) | VERSION_MINOR
CONFIG_PAM4   = 24
CONFIG_PROFILES = 25
CONFIG_VALUE  = (SYMBOLS | (L_MAX << 8) | (BLOCKS << 12) | (LATENCY << 16)
                 | (1 << CONFIG_PAM4) | (PROFILES << CONFIG_PROFILES))

CTRL_ENABLE        = 0
CTRL_TRACK_ENABLE  = 1
CTRL_COMMIT        = 8
CTRL_L_CHANGE      = 9
CTRL_RETRAIN       = 10
CTRL_SNAPSHOT      = 11
CTRL_STAGING_CLEAR = 12

STATUS_MODE          = 7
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
STATUS_PEND_SWITCH   = 20
STATUS_PEND_FIT      = 21
STATUS_PEND_PROFILE  = 22

IRQ_COMMIT_DONE   = 0
IRQ_L_CHANGE_DONE = 1
IRQ_TRAIN_DONE    = 2
IRQ_TRAIN_FAIL    = 3
IRQ_LOS           = 4
IRQ_STUCK         = 5
IRQ_MON_LOCK_LOSS = 6
IRQ_STAGING_LOST  = 7
IRQ_TRACK_COMMIT  = 8
IRQ_BURST_LATE    = 9
IRQ_CANCELLED     = 10
IRQ_PROFILE_DONE  = 11
IRQ_FIT_DONE      = 12
IRQ_MASK          = 0x1FFF

INFO_L      = 4
INFO_MODE   = 7
INFO_BANK   = 8
INFO_LOCKED = 9

L_NEXT_MODE = 8

TRAIN_STATUS_FAILED = 4
TRAIN_STATUS_DONE   = 5
TRAIN_STATUS_COUNT  = 12

TRAIN_IDLE       = 0
TRAIN_LOCK       = 1
TRAIN_ACCUMULATE = 2
TRAIN_LOAD       = 3

BURST_CTRL_ENABLE      = 0
BURST_CTRL_LEVEL       = 1
BURST_CTRL_SAVE        = 2
BURST_CTRL_LEVEL_WORDS = 8

BURST_STATUS_ACTIVE_HELD   = 6
BURST_STATUS_REFINED       = 7
BURST_STATUS_PREFETCH      = 8
BURST_STATUS_PREFETCH_HELD = 14
BURST_STATUS_PREFETCH_DONE = 15
BURST_STATUS_QUEUED        = 16
BURST_STATUS_ANNOUNCED     = 17
BURST_STATUS_LEVEL_FAIL    = 18
BURST_STATUS_FITTED        = 19
BURST_STATUS_NEXT          = 24

BURST_FIT_MEAN = 16

PROFILE_CMD_L    = 8
PROFILE_CMD_MODE = 12
PROFILE_CMD_OP   = 16

PROFILE_OP_LOAD = 1
PROFILE_OP_SAVE = 2
PROFILE_OP_SET  = 3

PROFILE_INFO_MODE = 1
PROFILE_INFO_L    = 4
PROFILE_INFO_MEAN = 8
PROFILE_INFO_DEV  = 20

# Operation kinds in serve priority below the burst switch, with their done
# events
SERVE_ORDER = ("l_change", "commit", "fit", "load", "profile", "track")
DONE_EVENT  = {"commit":   IRQ_COMMIT_DONE,
               "l_change": IRQ_L_CHANGE_DONE,
               "load":     IRQ_TRAIN_DONE,
               "track":    IRQ_TRACK_COMMIT,
               "fit":      IRQ_FIT_DONE,
               "profile":  IRQ_PROFILE_DONE}

# Monitor counter widths
MONITOR_WIDTHS = {"bits":      48,
                  "errors":    32,
                  "losses":    16,
                  "clipped":   32,
                  "saturated": 32,
                  "squelched": 32,
                  "bursts":    32,
                  "late_bursts": 32}

MONITOR_REGISTERS = (ADDR_MON_BITS_LO, ADDR_MON_BITS_HI, ADDR_MON_ERRORS,
                     ADDR_MON_LOCK_LOSS, ADDR_MON_QUALITY, ADDR_MON_CLIPPED,
                     ADDR_MON_SATURATED, ADDR_MON_SQUELCHED, ADDR_MON_BURSTS,
                     ADDR_MON_LATE_BURSTS)
READ_ONLY = (ADDR_ID, ADDR_VERSION, ADDR_CONFIG, ADDR_STATUS, ADDR_TRAIN_STATUS,
             ADDR_ACTIVE_INFO, ADDR_SHADOW_INFO, ADDR_BURST_STATUS, ADDR_BURST_FIT,
             ADDR_PROFILE_INFO) + MONITOR_REGISTERS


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
    ADDR_L_NEXT:        {"l": Field(0, 3, L_MAX, 0, L_MAX),
                         "mode": Field(L_NEXT_MODE, 2, MODE_NRZ, 0, MODE_PAM4)},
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
    ADDR_TRACK_CTRL:    {"track_shift": Field(0, 4, 5, 1, 12),
                         "track_interval": Field(16, 16, 256, 1, 65535)},
    ADDR_MON_CTRL:      {"mon_window": Field(0, 16, 1024, 1, 65535)},
    ADDR_PROFILE_LEVEL: {"level_mean": Field(0, 9, 0),
                         "level_dev": Field(16, 9, 96)},
}

# Signed fields of FIELDS, with their widths
SIGNED_FIELDS = {"offset": 7, "level_mean": REP_W}


class ModelError(Exception):
    """A stimulus that the specification does not define."""


# =============================================================================
# Tables
# =============================================================================


def memory_legal(mode, memory):
    """A mode and L pair that L_NEXT accepts, L in the mode's own symbols."""
    if mode not in MEMORY_RANGE:
        return False
    low, high = MEMORY_RANGE[mode]
    return low <= memory <= high


def pattern_width(mode, memory):
    """P of a bank or word: L+1 in NRZ, 2 L_p + 2 in PAM4."""
    return 2 * memory + 2 if mode == MODE_PAM4 else memory + 1


def trellis_memory(mode, memory):
    return 2 * memory if mode == MODE_PAM4 else memory


def gray(value):
    return value ^ (value >> 1)


def collapse_table(active, width, width_next):
    """Collapse or expand of a table from pattern width P to P'; patterns
    from 2^P' up keep their entries."""
    active = np.asarray(active, dtype=np.int64)
    result = active.copy()
    used = 2 ** width_next
    pattern = np.arange(used)
    if width_next < width:
        shift = width - width_next
        total = sum(active[(pattern << shift) + part] for part in range(2 ** shift))
        result[:used] = (total + 2 ** (shift - 1)) >> shift
    elif width_next > width:
        result[:used] = active[pattern >> (width_next - width)]
    return result


def reset_table(mode=MODE_NRZ, memory=None):
    """R(mode, L). Shorter tables are the longest table of the mode
    collapsed phase by phase."""
    pattern = np.arange(PATTERNS)
    if mode == MODE_PAM4:
        # x1 sees the centre of the newest symbol, x0 its boundary with the
        # symbol before it
        newest = gray((pattern >> (PATTERN_BITS - 2)) & 3)
        previous = gray((pattern >> (PATTERN_BITS - 4)) & 3)
        longest = np.stack((REP_BASE + REP_STEP // 2 * (newest + previous),
                            REP_BASE + REP_STEP * newest), axis=1).astype(np.int64)
    else:
        ones = sum((pattern >> (DEFAULT_KEY_LSB + i)) & 1 for i in range(3))
        entry = REP_BASE + REP_STEP * ones
        longest = np.repeat(entry[:, None], PHASES, axis=1).astype(np.int64)
    if memory is None:
        return longest
    return collapse_table(longest, PATTERN_BITS, pattern_width(mode, memory))


def l_change_table(active, memory, memory_next, mode=MODE_NRZ):
    """Shadow contents written by a same-mode L change from memory to
    memory_next, both in the mode's own symbols."""
    return collapse_table(active, pattern_width(mode, memory), pattern_width(mode, memory_next))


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
# Level references and level fit
# =============================================================================


def reset_reference(mode=MODE_NRZ, memory=None):
    """(m_ref, a_ref) of R(mode, L): the mean of its 2^P patterns of both
    phases and their mean absolute deviation about it, both rounded down."""
    memory = L_MAX if memory is None else memory
    used = reset_table(mode, memory)[:2 ** pattern_width(mode, memory)]
    count = used.size
    mean = int(used.sum()) // count
    return mean, int(np.abs(used - mean).sum()) // count


RESET_MEAN, RESET_DEV = reset_reference()


def level_measure(words):
    """(m, a) of a level measurement from the corrected samples of its K
    words, first word first. The sums are scaled to table units by the
    samples per word, which gives the specification's 64 K and 256 K at
    256 samples."""
    words = [np.asarray(word, dtype=np.int64) for word in words]
    count = len(words)
    per_word = words[0].size
    first = int(words[0].sum())
    total = sum(int(word.sum()) for word in words)
    centre = (4 * first) // per_word
    deviation = sum(int(np.abs(4 * word - centre).sum()) for word in words)
    mean = (4 * total) // (per_word * count)
    return mean, deviation // (per_word * count)


def level_gain(deviation, deviation_ref):
    """Gain g of a level fit, unsigned Q2.8, rounded to nearest with halves
    rounded up."""
    if deviation_ref == 0:
        return GAIN_MAX
    rounded = (2 * GAIN_ONE * deviation + deviation_ref) // (2 * deviation_ref)
    return min(GAIN_MAX, max(GAIN_MIN, rounded))


def level_fit_table(active, mean, gain, mean_ref):
    """Shadow entries written by a level fit from the active entries."""
    active = np.asarray(active, dtype=np.int64)
    scaled = (gain * (active - mean_ref) + GAIN_ONE // 2) // GAIN_ONE
    return np.clip(mean + scaled, REP_MIN, REP_MAX)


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


def decode_blocks(metrics, memory, pm_w=PM_W, pam4=False):
    """Decisions of blocks from their span metrics (B, 56, P), (B, 32).

    Forward step j covers span symbols 2j and 2j+1, backward step j covers
    54-2j and 55-2j. pm_w None runs true-integer metrics. With pam4 set,
    memory is the trellis L and metrics (B, 28, 2^(L+2)) hold one PAM4
    symbol a step, whose metric is the whole branch metric."""
    def branch_at(k):
        if pam4:
            return metrics[:, k // 2, :2 ** (memory + 2)]
        return branch_metrics(metrics, k, memory)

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
        branch = branch_at(2 * step)
        candidates = forward[:, forward_source] + branch[:, forward_window]
        if mask is not None:
            candidates &= mask
        forward, forward_choice[:, step] = acs_select(candidates, pm_w)

        branch = branch_at(BLOCK_SPAN - 2 - 2 * step)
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


def pam4_symbols(spans):
    """PAM4 symbol samples (..., n/2, 2) from bit-position samples (..., n, 2):
    the phase-0 samples of bit positions 2m and 2m+1."""
    spans = np.asarray(spans)
    return np.stack((spans[..., 0::2, 0], spans[..., 1::2, 0]), axis=-1)


def decode_spans(spans, table, memory, bm_w=BM_W, pm_w=PM_W, chunk=512, mode=MODE_NRZ):
    """Decisions (W, 128) of words from their spans (W, 152, 2), symbol -12
    first, with one table (64, 2) at memory L of the mode, in its own
    symbols. Spans are bit positions in both modes."""
    spans = np.asarray(spans)
    pam4 = mode == MODE_PAM4
    used = np.asarray(table)[:2 ** pattern_width(mode, memory)]
    step = 2 if pam4 else 1
    result = np.empty((spans.shape[0], SYMBOLS), dtype=np.uint8)
    for start in range(0, spans.shape[0], chunk):
        part = spans[start:start + chunk]
        metrics = symbol_metrics(pam4_symbols(part) if pam4 else part, used, bm_w)
        first = BLOCK_SYMBOLS // step
        span = BLOCK_SPAN // step
        blocks = np.stack([metrics[:, first * b:first * b + span] for b in range(BLOCKS)], axis=1)
        blocks = blocks.reshape(-1, span, blocks.shape[-1])
        bits = decode_blocks(blocks, trellis_memory(mode, memory), pm_w, pam4)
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
                  polarity=0, offset=0, clip=63, phase=0, mode=MODE_NRZ):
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
    return decode_spans(spans, table, memory, bm_w, pm_w, mode=mode).reshape(-1)


def bits_to_int(bits):
    """Decision word as an integer, bit k = symbol k."""
    return int.from_bytes(np.packbits(np.asarray(bits, dtype=np.uint8)[::-1]).tobytes(), "big")


# =============================================================================
# PRBS31 checker
# =============================================================================

PRBS_ORDER = 31
PRBS_TAP   = 28
SEED_MASK  = (1 << PRBS_ORDER) - 1

CHECK_UNSEEDED = 0
CHECK_SEEDED   = 1
CHECK_LOCKED   = 2
CHECK_CONFIRM  = 3


def prbs31_extend(bits, known, total):
    """Extend t(n) = t(n-31) ^ t(n-28), held as an int with bit n = t(n),
    from its first known bits to total bits."""
    while known < total:
        chunk = min(PRBS_TAP, total - known)
        new = ((bits >> (known - PRBS_ORDER)) ^ (bits >> (known - PRBS_TAP))) & ((1 << chunk) - 1)
        bits |= new << known
        known += chunk
    return bits


def prbs31_next_word(previous):
    return prbs31_extend(previous, SYMBOLS, 2 * SYMBOLS) >> SYMBOLS


class Prbs31Checker:
    """Seed, check groups and locked groups of one checker."""

    def __init__(self):
        self.restart()

    def restart(self):
        self.state = CHECK_UNSEEDED
        self.predicted = 0
        self.previous = 0
        self._new_group()

    def _new_group(self):
        self.group_words = 0
        self.group_errors = 0
        self.group_ones = 0

    @property
    def locked(self):
        return self.state == CHECK_LOCKED

    def check(self, data, check_words, err_max, min_ones, confirm=False):
        """Take one usable word. Returns (event, errors of the word), with
        event None, "seed", "confirm", "lock", "reject", "unconfirmed" or
        "fail". confirm asks for a second group when the first passes on
        this word, as the trainer does for a word accepted in burst mode."""
        if self.state == CHECK_UNSEEDED:
            seed = data & SEED_MASK
            if not seed:
                return None, 0
            self.previous = 0
            self.predicted = prbs31_extend(seed, PRBS_ORDER, SYMBOLS)
            self.state = CHECK_SEEDED
            self._new_group()
            return "seed", 0

        self.previous = self.predicted
        self.predicted = prbs31_next_word(self.predicted)
        errors = (self.predicted ^ data).bit_count()
        self.group_words += 1
        self.group_errors += errors
        self.group_ones += data.bit_count()
        if self.group_words < check_words:
            return None, errors

        # group complete
        event = None
        passed = self.group_errors <= err_max and self.group_ones >= min_ones
        if self.state == CHECK_SEEDED and passed and confirm:
            self.state = CHECK_CONFIRM
            event = "confirm"
        elif self.state == CHECK_SEEDED:
            self.state = CHECK_LOCKED if passed else CHECK_UNSEEDED
            event = "lock" if passed else "reject"
        elif self.state == CHECK_CONFIRM:
            self.state = CHECK_LOCKED if passed else CHECK_UNSEEDED
            event = "lock" if passed else "unconfirmed"
        elif self.group_errors > err_max:
            self.state = CHECK_UNSEEDED
            event = "fail"
        self._new_group()
        return event, errors


def window_pattern(current, previous, position):
    """Bits b(T) .. b(T-5) of a word, newest high. Negative positions come
    from the word before it. A PAM4 tap passes its bit position 2T+1."""
    joined = (current << SYMBOLS) | previous
    return (joined >> (SYMBOLS + position - L_MAX)) & (PATTERNS - 1)


def usable_for_training(causes):
    return not {"absent", "los", "stuck"} & set(causes)


def tap_metric(samples, entries, saturation=2 ** BM_W - 1):
    total = sum(((4 * int(x) - int(r)) ** 2) >> 8 for x, r in zip(samples, entries))
    return min(saturation, total)


# =============================================================================
# Trainer
# =============================================================================


@dataclasses.dataclass
class TrainResult:
    """Result buffer of a divide: entries (0 where not counted), the counted
    bits, the mode and L of the divide's first cycle, the references and
    the cycle from which the buffer is complete."""

    mode: int
    memory: int
    counted: np.ndarray
    entries: np.ndarray
    level: tuple
    complete: int = 0


class Trainer:
    """Trainer states, sums, level sums and counts, and the result buffer
    of its divide. The install runs in the sequencer."""

    def __init__(self):
        self.checker = Prbs31Checker()
        self.sums = np.zeros((PATTERNS, PHASES), dtype=np.int64)
        self.counts = np.zeros(PATTERNS, dtype=np.int64)
        self.level_sums = [0, 0]
        self.state = TRAIN_IDLE
        self.failed = False
        self.done = False
        self.count = 0
        self.lock_words = 0
        self.mode = MODE_NRZ
        self.profile = None
        self.divide_due = None
        self.divide_memory = L_MAX
        self.result = None

    def _clear(self):
        self.sums[:] = 0
        self.counts[:] = 0
        self.level_sums = [0, 0]
        self.count = 0

    def _lose_lock(self):
        self._clear()
        self.checker.restart()
        self.state = TRAIN_LOCK

    def restart(self, mode=MODE_NRZ, profile=None):
        self.mode = mode
        self.profile = profile
        self.divide_due = None
        self.result = None
        self._clear()
        self.failed = False
        self.done = False
        self.checker.restart()
        self.lock_words = 0
        self.state = TRAIN_LOCK

    def status(self):
        return (self.state | int(self.failed) << TRAIN_STATUS_FAILED
                | int(self.done) << TRAIN_STATUS_DONE | self.count << TRAIN_STATUS_COUNT)

    def divide(self, memory, mode, cycle):
        """Start a divide in cycle d at the given mode and L: the run's mode
        and the L of the word that completes TRAIN_COUNT for the first, the
        active ones of cycle d for a divide again."""
        self.result = training_result(self.sums, self.counts, self.level_sums, self.count,
                                      memory, mode)
        self.result.complete = cycle + DIVIDE_CYCLES
        self.divide_due = None

    def word(self, data, usable, position, samples, fields, pause=False, level=(0, 0),
             burst=False):
        """Apply one word. Returns True when it times the lock out. A pause
        unseeds the checker and keeps the sums and the lock-word count.
        level is the word's bank references, added to the level sums. burst
        tells that the word was accepted in burst mode, where a passing
        first group is confirmed by a second before the lock."""
        check = (fields["check_words"], fields["err_max"], fields["min_ones"])
        if pause:
            if self.state in (TRAIN_LOCK, TRAIN_ACCUMULATE):
                self.checker.restart()
                self.state = TRAIN_LOCK
            return False
        if self.state == TRAIN_LOCK:
            self.lock_words += 1
            event = None
            if usable:
                event, _ = self.checker.check(data, *check, confirm=burst)
            else:
                self.checker.restart()
            if event == "lock":
                self.state = TRAIN_ACCUMULATE
                self.lock_words = 0
            elif self.lock_words >= fields["train_timeout"]:
                self.state = TRAIN_IDLE
                self.failed = True
                return True
        elif self.state == TRAIN_ACCUMULATE:
            if not usable:
                self._lose_lock()
                return False
            event, _ = self.checker.check(data, *check)
            pattern = window_pattern(self.checker.predicted, self.checker.previous, position)
            self.sums[pattern] += samples
            self.counts[pattern] += 1
            self.level_sums[0] += int(level[0])
            self.level_sums[1] += int(level[1])
            self.count += 1
            if event == "fail":
                self._lose_lock()
            elif self.count >= fields["train_count"]:
                self.state = TRAIN_LOAD
        return False


def rounded_mean(total, count):
    """floor((2 S + C) / (2 C)), the tap-weighted mean rounded to nearest
    with halves rounded up."""
    return (2 * int(total) + count) // (2 * count) if count else 0


def training_result(sums, counts, level_sums, count, memory, mode=MODE_NRZ):
    """Result buffer of a divide at memory L of the mode."""
    width = pattern_width(mode, memory)
    used = 2 ** width
    group = 2 ** (PATTERN_BITS - width)
    total = np.asarray(sums, dtype=np.int64).reshape(used, group, PHASES).sum(axis=1)
    taps = np.asarray(counts, dtype=np.int64).reshape(used, group).sum(axis=1)[:, None]
    entry = np.floor_divide(8 * total + taps, 2 * np.maximum(taps, 1))
    entry = np.clip(entry, REP_MIN, REP_MAX)
    counted = np.zeros(PATTERNS, dtype=bool)
    counted[:used] = taps[:, 0] > 0
    entries = np.zeros((PATTERNS, PHASES), dtype=np.int64)
    entries[:used][counted[:used]] = entry[counted[:used]]
    level = (rounded_mean(level_sums[0], count), rounded_mean(level_sums[1], count))
    return TrainResult(mode, memory, counted, entries, level)


def install_table(result, active):
    """Shadow entries of a training install: the buffer's counted patterns,
    the active bank's own entries elsewhere."""
    table = np.array(active, dtype=np.int64)
    table[result.counted] = result.entries[result.counted]
    return table


def training_table(sums, counts, active, memory, mode=MODE_NRZ):
    """Entries that a training install of these sums writes over the
    active table at memory L of the mode."""
    return install_table(training_result(sums, counts, (0, 0), 0, memory, mode), active)


def trainer_lock_index(decisions, tags, check_words=4, err_max=128, min_ones=128, timeout=None):
    """Index of the word on which a restarted trainer's checker locks, or
    None. decisions are raw decision words as ints, tags their squelch
    causes."""
    trainer = Trainer()
    trainer.restart()
    fields = {"check_words": check_words, "err_max": err_max, "min_ones": min_ones,
              "train_timeout": float("inf") if timeout is None else timeout}
    for index, (data, causes) in enumerate(zip(decisions, tags)):
        trainer.word(int(data), usable_for_training(causes), 0, 0, fields)
        if trainer.state == TRAIN_ACCUMULATE:
            return index
        if trainer.state == TRAIN_IDLE:
            return None
    return None


# =============================================================================
# Tracker and monitor
# =============================================================================


class Tracker:
    """Shadow copy with TRACK_FRACTION more fractional bits, word count and
    the cycle of the last applied update."""

    def __init__(self, table, fraction=0):
        self.copy = (np.asarray(table, dtype=np.int64) << TRACK_FRACTION) + fraction
        self.count = 0
        self.last_applied = None

    def set_entry(self, pattern, entry, fraction=0):
        self.copy[pattern] = (np.asarray(entry, dtype=np.int64) << TRACK_FRACTION) + fraction

    def reload(self, table, fraction=0):
        self.copy = (np.asarray(table, dtype=np.int64) << TRACK_FRACTION) + fraction

    def offer(self, pattern, samples, shift):
        """e' of both phases of one pattern."""
        return [int(e) + ((TRACK_SCALE * int(x) - int(e)) >> shift)
                for e, x in zip(self.copy[pattern], samples)]


class Monitor:
    def __init__(self):
        self.checker = Prbs31Checker()
        self.counters = dict.fromkeys(MONITOR_WIDTHS, 0)
        self.registers = dict.fromkeys(MONITOR_WIDTHS, 0)
        self.quality = 0
        self.quality_sum = 0
        self.window_words = 0

    def add(self, name, amount):
        self.counters[name] = min(self.counters[name] + amount, (1 << MONITOR_WIDTHS[name]) - 1)

    def snapshot(self):
        self.registers = self.counters
        self.counters = dict.fromkeys(MONITOR_WIDTHS, 0)

    def word(self, data, squelched, metric, saturation, fields, tap_used=True, unchecked=False):
        """Apply one output word. Returns True on a lock loss. An unchecked
        word, a burst's last word, unseeds the checker like a squelched one
        and still gives its tap metric."""
        if squelched:
            self.checker.restart()
            self.add("squelched", 1)
            return False

        # PRBS check
        lost = False
        if unchecked:
            self.checker.restart()
        else:
            was_locked = self.checker.locked
            event, errors = self.checker.check(data, fields["check_words"], fields["err_max"],
                                               fields["min_ones"])
            if was_locked:
                self.add("bits", SYMBOLS)
                self.add("errors", errors)
                if event == "fail":
                    self.add("losses", 1)
                    lost = True

        # quality
        if not tap_used:
            return lost
        self.quality_sum += metric
        self.window_words += 1
        if self.window_words >= fields["mon_window"]:
            self.quality = self.quality_sum
            self.quality_sum = 0
            self.window_words = 0
        if metric == saturation:
            self.add("saturated", 1)
        return lost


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
    free: int = 0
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
    burst: int = 0
    announce_valid: int = 0
    announce_profile: int = 0


@dataclasses.dataclass
class Bank:
    entries: np.ndarray
    epoch: int = 0
    memory: int = L_MAX
    mode: int = MODE_NRZ
    profile: int | None = None
    mean: int = RESET_MEAN
    dev: int = RESET_DEV
    refined: bool = False
    fitted: bool = False

    def copy(self):
        return dataclasses.replace(self, entries=self.entries.copy())

    @property
    def width(self):
        return pattern_width(self.mode, self.memory)

    def info(self):
        return self.epoch | self.memory << INFO_L | self.mode << INFO_MODE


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
    raw: int | None = None
    tap_index: int = 0
    position: int = 0
    samples: tuple = (0, 0)
    pattern: int = 0
    tap_used: bool = True
    burst_input: bool = False
    burst_mode: bool = False
    flagged: bool = False
    burst: "Burst | None" = None
    last: bool = False
    level_on: bool = False

    @property
    def mode(self):
        return self.bank.mode

    @property
    def used_pattern(self):
        """Decided tap pattern at the word's own mode and L (top P bits)."""
        return self.pattern >> (PATTERN_BITS - self.bank.width)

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
    raw: int = 0
    burst: bool = False


@dataclasses.dataclass
class Operation:
    kind: str
    serve: int
    swap: int
    copy: int
    memory: int
    new_entries: np.ndarray | None = None
    mode: int = MODE_NRZ
    old_mode: int = MODE_NRZ
    bank: Bank | None = None
    valid: bool = False
    level: tuple = (0, 0)
    request: tuple | None = None

    @property
    def mode_change(self):
        return self.kind == "l_change" and self.mode != self.old_mode


@dataclasses.dataclass
class Burst:
    """Words from one flag to the next. The profile is latched when the
    flag arrives; a burst without a flag never has one."""

    profile: int | None = None
    no_swap: bool = False
    served: int | None = None
    level: tuple | None = None
    level_on: bool = False


@dataclasses.dataclass
class Profile:
    """One stored profile. The table is None until a save writes it."""

    valid: bool = False
    mode: int = MODE_NRZ
    memory: int = L_MAX
    mean: int = RESET_MEAN
    dev: int = RESET_DEV
    table: np.ndarray | None = None

    def read(self):
        """Bank contents as a prefetch or a LOAD reads them."""
        if not self.valid:
            mean, dev = reset_reference(self.mode, self.memory)
            return Bank(reset_table(self.mode, self.memory), 0, self.memory, self.mode,
                        None, mean, dev)
        return Bank(self.table.copy(), 0, self.memory, self.mode, None, self.mean, self.dev)

    def info(self):
        mean, dev = (self.mean, self.dev) if self.valid else reset_reference(self.mode, self.memory)
        return (int(self.valid) | self.mode << PROFILE_INFO_MODE | self.memory << PROFILE_INFO_L
                | (mean & 0x1FF) << PROFILE_INFO_MEAN | (dev & 0x1FF) << PROFILE_INFO_DEV)


@dataclasses.dataclass
class Prefetch:
    profile: int
    arrival: int
    start: int | None = None
    bank: Bank | None = None
    valid: bool = False
    taken: bool = False

    def complete(self, cycle):
        return self.start is not None and cycle >= self.start + PREFETCH_LAT


# =============================================================================
# Burst mode
# =============================================================================


class BurstMode:
    """Burst mode of the block model, mixed into Model.

    Stimulus. Three fields of Cycle drive the burst ports, and every other
    field is as before:

        Cycle(rst_n, valid, los, codes, apb, burst, announce_valid, announce_profile)

    burst is i_adc_burst and acts only on a word accepted while
    BURST_CTRL.ENABLE is 1, also when its flag arrives after ENABLE is
    cleared. announce_valid and announce_profile are the sideband
    i_burst_next_valid and i_burst_next_profile. An announcement is taken
    only while ENABLE is 1, and a profile at or above PROFILES raises
    ModelError. A PROFILE_CMD write with such a profile completes with
    Transfer.error set. A case
    that flags its burst at accept cycle c and wants the switch in time
    takes its announcement at c - BURST_LEAD or earlier, and after the
    previous flag's arrival (c_previous + FLAG_ARRIVAL). channel.burst_stream
    gives the words, flags and announcement offsets of a burst sequence.

    Expected words. OutputWord.burst is o_dec_burst, which follows the burst
    input of every accepted word. A word squelched by the profile cause has
    "profile" in OutputWord.causes. squelch, epoch and data are as before.

    Registers. Reads and writes go through Transfer as before, at
    ADDR_BURST_CTRL, ADDR_BURST_STATUS, ADDR_BURST_FIT, ADDR_PROFILE_CMD,
    ADDR_PROFILE_INFO, ADDR_PROFILE_LEVEL, ADDR_MON_BURSTS and
    ADDR_MON_LATE_BURSTS, with the field positions BURST_CTRL_*,
    BURST_STATUS_*, BURST_FIT_MEAN, PROFILE_CMD_*, PROFILE_OP_* and
    PROFILE_INFO_*. STATUS gains STATUS_PEND_SWITCH, STATUS_PEND_FIT and
    STATUS_PEND_PROFILE, and IRQ_STATUS gains IRQ_BURST_LATE, IRQ_CANCELLED,
    IRQ_PROFILE_DONE and IRQ_FIT_DONE. read_register(address) gives the value
    a read in the current cycle returns, the same as a read whose access
    cycle is the model's next step().

    Timing constants follow the build: PROFILES, ANNOUNCE_DELAY,
    FLAG_ARRIVAL, PREFETCH_LAT, SAVE_LAT, LEVEL_DELAY, FIT_FIRST_WRITE,
    FIT_SWAP, FIT_BOUND, PROFILE_LOAD_LAST, PROFILE_SAVE_LAST,
    PROFILE_SET_LAST, BURST_LEAD and BURST_SPACING.

    State for checks. profiles[i] is a Profile (valid, mode, memory, mean,
    dev and table, None until a save writes it), banks[i].profile, .mean,
    .dev, .refined and .fitted are the bank tags, references, refined and
    fitted bits, Word.last is the window's last-word mark,
    prefetch is the prefetch bank or None, and level_fail is
    BURST_STATUS.LEVEL_FAIL. reset_reference, level_measure, level_gain and
    level_fit_table give the arithmetic of the references and the level
    fit. trainer.result is the result buffer (TrainResult), and
    training_result, rounded_mean and install_table give the arithmetic of
    the divide and the install."""

    # -------------------------------------------------------------------------
    # Reset and registers
    # -------------------------------------------------------------------------

    def _reset_burst(self):
        self.burst_enable = 0
        self.level_on = 0
        self.save_on = 0
        self.level_words = 16
        self.profile_cmd = {"profile": 0, "l": L_MAX, "mode": MODE_NRZ}
        self.profiles = [Profile() for _ in range(PROFILES)]
        self.profile_request = None
        self.profile_info_read = self.profiles[0].info()
        self.profile_info_latch = self.profile_info_read
        self.burst_fit = (GAIN_ONE, 0)
        self.fit_request = None

        self.current_burst = Burst()
        self.arrived_burst = None
        self.flag_due = {}
        self.announce_due = {}
        self.next_profile = None
        self.next_value = 0
        self.next_shown = (False, 0)
        self.queued_shown = False
        self.queue = None
        self.replay = None
        self.prefetch = None
        self.prefetch_shown = None
        self.switch_pending = None
        self.save = None
        self.measure = None
        self.measure_due = {}
        self.level_fail = False
        self.level_fail_due = {}
        self.burst_drop_due = None
        self.burst_counts = []

    def _profile_pending(self):
        return self.pending["profile"] or (self.operation is not None
                                           and self.operation.kind == "profile")

    def _burst_status(self):
        active = self.banks[self.active].profile
        value = 0 if active is None else active | 1 << BURST_STATUS_ACTIVE_HELD
        value |= int(self.banks[self.active].refined) << BURST_STATUS_REFINED
        value |= int(self.banks[self.active].fitted) << BURST_STATUS_FITTED
        value |= int(self.level_fail) << BURST_STATUS_LEVEL_FAIL
        prefetch = self.prefetch_shown
        if prefetch is not None:
            value |= prefetch.profile << BURST_STATUS_PREFETCH | 1 << BURST_STATUS_PREFETCH_HELD
            value |= int(prefetch.complete(self.cycle)) << BURST_STATUS_PREFETCH_DONE
        announced, profile = self.next_shown
        value |= int(self.queued_shown) << BURST_STATUS_QUEUED
        value |= int(announced) << BURST_STATUS_ANNOUNCED
        value |= profile << BURST_STATUS_NEXT
        return value

    def _profile_info(self):
        index = self.profile_cmd["profile"]
        return self.profiles[index].info() if index < PROFILES else 0

    def _apply_burst_ctrl(self, data):
        enable = data >> BURST_CTRL_ENABLE & 1
        if self.burst_enable and not enable:
            self.burst_drop_due = self.cycle + 1
        self.burst_enable = enable
        self.level_on = data >> BURST_CTRL_LEVEL & 1
        self.save_on = data >> BURST_CTRL_SAVE & 1
        self.level_words = data >> BURST_CTRL_LEVEL_WORDS & 0x7F

    def _apply_profile_cmd(self, data):
        command = {"profile": data & 0x3F, "l": data >> PROFILE_CMD_L & 7,
                   "mode": data >> PROFILE_CMD_MODE & 3}
        self.profile_cmd = command
        operation = data >> PROFILE_CMD_OP & 3
        if operation:
            self._request("profile")
            self.profile_request = (operation, command["profile"], command["mode"], command["l"])

    # -------------------------------------------------------------------------
    # Announcements, flags and prefetch
    # -------------------------------------------------------------------------

    def _burst_start_of_cycle(self):
        """Arrivals and RAM port of this cycle, before any serve."""
        cycle = self.cycle
        self.profile_info_read = self.profile_info_latch
        self.profile_info_latch = self._profile_info()
        self.flag_arrived = None

        # A queued announcement replayed in this cycle arrived before a flag
        # of this cycle, so it goes first. A new announcement follows the flag.
        if self.replay is not None and self.replay[0] == cycle:
            self._announce(self.replay[1], replay=True)
            self.replay = None
        burst = self.flag_due.pop(cycle, None)
        if burst is not None:
            self._flag_arrival(burst)
        profile = self.announce_due.pop(cycle, None)
        if profile is not None and self.burst_enable:
            self._announce(profile)
        result = self.measure_due.pop(cycle, None)
        if result is not None:
            self._measure_done(*result)

        # prefetch start
        prefetch = self.prefetch
        if prefetch is not None and prefetch.start is None and not self._ram_busy():
            stored = self.profiles[prefetch.profile]
            prefetch.start = cycle
            prefetch.bank = stored.read()
            prefetch.bank.profile = prefetch.profile
            prefetch.valid = stored.valid

        # A fit waiting for its switch is pending from the switch's serve
        # cycle, which is known here because nothing before the serve changes.
        burst = self.switch_pending
        if burst is not None and burst.level is not None and burst.level_on and self._switch_ready():
            self.fit_request = burst.level
            self.pending["fit"] = True

        self.pending["load"] = self._install_request()

    def _flag_arrival(self, burst):
        """A flag of a word accepted in burst mode. One that arrives in the
        cycle after a clearing write of ENABLE still finds the announcement,
        and one that arrives later acts without a profile."""
        cycle = self.cycle
        enabled = bool(self.burst_enable) or self.burst_drop_due == cycle
        self.arrived_burst = burst
        self.flag_arrived = burst
        burst.profile = self.next_profile if enabled else None
        self.next_profile = None
        self.burst_counts.append("bursts")

        # a flag drops a pending fit and ends a served one before its swap
        self.pending["fit"] = False
        self.fit_request = None
        operation = self.operation
        if operation is not None and operation.kind == "fit" and cycle <= operation.swap:
            self.operation = Operation("abort", operation.serve, None, cycle + 1, operation.memory,
                                       operation.new_entries, request=operation.request)

        if self.switch_pending is not None:
            self.switch_pending = None
            if self.queue is not None and enabled:
                self._start_prefetch(self.queue)
                self.queue = None
        if burst.profile is None:
            return
        self.switch_pending = burst
        burst.no_swap = burst.profile == self.banks[self.active].profile

    def _announce(self, profile, replay=False):
        if not replay:
            self.next_profile = profile
            self.next_value = profile
        if self.switch_pending is not None:
            self.queue = profile
        else:
            self._start_prefetch(profile)

    def _start_prefetch(self, profile):
        self.prefetch = Prefetch(profile, self.cycle)

    def _ram_busy(self):
        """The RAM port is held by a save or a host profile operation."""
        cycle = self.cycle
        save = self.save
        if save is not None and save["first"] <= cycle <= save["last"]:
            return True
        operation = self.operation
        if operation is None or operation.kind != "profile":
            return False
        # a SET uses no RAM row
        last = {PROFILE_OP_LOAD: PROFILE_LOAD_RAM,
                PROFILE_OP_SAVE: PROFILE_SAVE_LAST}.get(operation.request[0])
        return last is not None and operation.serve < cycle <= operation.serve + last

    # -------------------------------------------------------------------------
    # Switch, save and host profile operations
    # -------------------------------------------------------------------------

    def _switch_ready(self):
        burst = self.switch_pending
        if burst is None or burst.no_swap:
            return False
        prefetch = self.prefetch
        if prefetch is None or prefetch.profile != burst.profile or not prefetch.complete(self.cycle):
            return False
        operation = self.operation
        if operation is None:
            return True
        if operation.kind == "profile":
            return False
        # a drain runs from the cycle after the swap to the copy cycle
        return operation.swap is None or operation.swap >= self.cycle

    def _serve_switch(self):
        """A swapping burst switch served in this cycle. It abandons an
        operation that has not passed its swap."""
        cycle = self.cycle
        burst = self.switch_pending
        events = 0
        abandoned = self.operation
        if abandoned is not None:
            if abandoned.kind == "l_change":
                events |= 1 << IRQ_CANCELLED
        if self.pending["l_change"]:
            self.pending["l_change"] = False
            events |= 1 << IRQ_CANCELLED
        self.pending["commit"] = False
        if self.staging:
            self.staging = False
            self.staging_lost = True
            events |= 1 << IRQ_STAGING_LOST

        # save of the outgoing bank, only when more than level fits changed it
        outgoing = self.banks[self.active]
        if self.save_on and outgoing.profile is not None and outgoing.refined:
            self.save = {"first": cycle + 1, "last": cycle + SAVE_LAT, "profile": outgoing.profile,
                         "bank": outgoing.copy(), "valid": self.acquired}

        prefetch = self.prefetch
        prefetch.taken = True
        self.operation = Operation("switch", cycle, cycle, cycle + D_DRAIN + 1,
                                   prefetch.bank.memory, prefetch.bank.entries.copy(),
                                   prefetch.bank.mode, outgoing.mode, bank=prefetch.bank.copy(),
                                   valid=prefetch.valid)
        self.locked = True
        self.last_serve = cycle
        self._switch_served(burst)
        return events

    def _switch_served(self, burst):
        burst.served = self.cycle
        self.switch_pending = None
        if self.queue is not None:
            self.replay = (self.cycle + 1, self.queue)
            self.queue = None
        if burst.level is not None and burst.level_on:
            self.fit_request = burst.level
            self.pending["fit"] = True

    def _may_serve(self, kind):
        if kind != "profile":
            return True
        save = self.save
        if save is not None and self.cycle <= save["last"]:
            return False
        prefetch = self.prefetch
        return prefetch is None or prefetch.complete(self.cycle)

    def _profile_end(self, operation):
        code, index, mode, memory = operation.request
        profile = self.profiles[index]
        shadow = self.banks[1 - self.active]
        if code == PROFILE_OP_LOAD:
            loaded = operation.bank
            shadow.mode, shadow.memory = loaded.mode, loaded.memory
            shadow.profile, shadow.mean, shadow.dev = index, loaded.mean, loaded.dev
            shadow.fitted = False
            self.staging = True
            self.pending["track"] = False
            return
        if code == PROFILE_OP_SAVE:
            profile.table = shadow.entries.copy()
            profile.mode, profile.memory = shadow.mode, shadow.memory
            profile.mean, profile.dev = operation.level
            profile.valid = True
        else:
            profile.mode, profile.memory = mode, memory
            profile.mean, profile.dev = reset_reference(mode, memory)
            profile.valid = False
        prefetch = self.prefetch
        if prefetch is not None and prefetch.profile == index and not prefetch.taken:
            self.prefetch = Prefetch(index, self.cycle + 1)

    def _burst_end_of_cycle(self):
        cycle = self.cycle
        events = 0
        # a switch clears the fitted bit over any swap of this cycle
        burst = self.switch_pending
        if burst is not None and burst.no_swap:
            self._switch_served(burst)
            for bank in self.banks:
                bank.fitted = False
        burst = self.flag_arrived
        if burst is not None and (burst.profile is None or burst.served != cycle):
            events |= 1 << IRQ_BURST_LATE
            self.burst_counts.append("late_bursts")
        for name in self.burst_counts:
            self.monitor.add(name, 1)
        self.burst_counts = []

        fail = self.level_fail_due.pop(cycle, None)
        if fail is not None:
            self.level_fail = fail

        # save
        save = self.save
        if save is not None and cycle == save["last"]:
            profile = self.profiles[save["profile"]]
            bank = save["bank"]
            profile.table = bank.entries.copy()
            profile.mode, profile.memory = bank.mode, bank.memory
            profile.mean, profile.dev = bank.mean, bank.dev
            profile.valid = save["valid"]
            self.save = None

        if cycle == self.burst_drop_due:
            self.burst_drop_due = None
            self.next_profile = None
            self.queue = None
            self.replay = None
            self.prefetch = None
            self.switch_pending = None

        # ANNOUNCED, NEXT, QUEUED and the prefetch target show an arrival, a
        # flag or a release from the next cycle. A released announcement is
        # still queued until it is handled in the cycle after the switch.
        self.next_shown = (self.next_profile is not None, self.next_value)
        self.queued_shown = self.queue is not None or self.replay is not None
        self.prefetch_shown = self.prefetch
        return events

    # -------------------------------------------------------------------------
    # Level measurement, training and tracking
    # -------------------------------------------------------------------------

    def _measure_word(self, samples, flagged, ends):
        """Level measurement over the K words accepted after a flagged word.
        A LOS, stuck or burst-mode-off word among them ends it without a
        result, and LEVEL_FAIL follows in c + 2 like STATUS.LOS."""
        if flagged:
            self.measure = {"burst": self.current_burst, "count": self.level_words, "words": []}
            self.level_fail_due[self.cycle + FLAG_DELAY] = False
            return
        measure = self.measure
        if measure is None:
            return
        if ends:
            self.measure = None
            self.level_fail_due[self.cycle + FLAG_DELAY] = True
            return
        measure["words"].append(np.array(samples, dtype=np.int64))
        if len(measure["words"]) == measure["count"]:
            self.measure_due[self.cycle + LEVEL_DELAY] = (measure["burst"],
                                                          level_measure(measure["words"]))
            self.measure = None

    def _measure_done(self, burst, level):
        # a flag that arrived since drops the result
        if burst is not self.arrived_burst:
            return
        burst.level = level
        burst.level_on = bool(self.level_on)
        if burst.profile is not None and burst.level_on and burst.served is not None:
            self.fit_request = level
            self.pending["fit"] = True

    def _load_gated(self):
        return bool(self.burst_enable) and self.banks[self.active].profile != self.trainer.profile

    def _install_request(self):
        """Divide start and install request of this cycle. The request is
        presented while the buffer is complete and holds the active mode
        and L, and a buffer of another mode or L is divided again from the
        kept sums, both only while the active mode is the run's and, in
        burst mode, the run profile is active."""
        trainer = self.trainer
        if trainer.state != TRAIN_LOAD or self.installing:
            return False
        active = self.banks[self.active]
        if trainer.divide_due == self.cycle:
            trainer.divide(trainer.divide_memory, trainer.mode, self.cycle)
            return False
        result = trainer.result
        if result is None or self.cycle < result.complete:
            return False
        if active.mode != trainer.mode or self._load_gated():
            return False
        if (result.mode, result.memory) != (active.mode, active.memory):
            trainer.divide(active.memory, active.mode, self.cycle)
            return False
        return True

    def _trainer_suspends(self):
        return self.trainer.state != TRAIN_IDLE and not self._load_gated()


# =============================================================================
# Block model
# =============================================================================


class Model(BurstMode):
    """Cycle-driven model of eru_top. Feed one Cycle per step(), then call
    finish(). Released words are decoded in batches when the first of them
    reaches its output cycle, because the trainer, tracker and monitor need
    their decisions there."""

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
        self._burst_start_of_cycle()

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
        self.pending = dict.fromkeys(SERVE_ORDER, False)
        self.arrival = {}
        self.pending_from = {}
        self.last_serve = None
        self.staging = False
        self.staging_lost = False
        self.acquired = False

        self.trainer = Trainer()
        self.trainer_cutoff = None
        self.retrain_kept = False
        self.installing = False
        self.mode_restart_due = None
        self.tracker = Tracker(self.banks[1].entries)
        self.monitor = Monitor()
        self.retrain_due = set()
        self.snapshot_due = set()
        self.track_request_due = set()
        self.outputs = {}
        self.tracker_due = {}
        self.applied_due = {}
        self.clipped_due = {}
        self.undecoded = []
        self.accepted_since_reset = 0
        self.previous_raw = 0
        self.previous_rule = None

        self.previous_last = 0
        self.stream_start = True
        self.railed_run = 0
        self.since_los = None
        self.last_los = False
        self.last_stuck = False
        self.previous_flags = (False, False)
        self.flags_due = {}
        self.flag_events_due = {}
        self.held = None
        self.stamps = {}
        self._reset_burst()

    # -------------------------------------------------------------------------
    # Register reads
    # -------------------------------------------------------------------------

    def _status(self):
        value = self.banks[self.active].info()
        value |= int(self.locked) << STATUS_BUSY
        value |= int(self.pending["commit"]) << STATUS_PEND_COMMIT
        value |= int(self.pending["l_change"]) << STATUS_PEND_L_CHANGE
        value |= int(self.pending["load"]) << STATUS_PEND_LOAD
        value |= int(self.pending["track"]) << STATUS_PEND_TRACK
        value |= int(self.staging) << STATUS_STAGING
        value |= int(self.staging_lost) << STATUS_STAGING_LOST
        value |= int(self.acquired) << STATUS_ACQUIRED
        value |= int(self.last_los) << STATUS_LOS
        value |= int(self.last_stuck) << STATUS_STUCK
        value |= int(self.trainer.state in (TRAIN_ACCUMULATE, TRAIN_LOAD)) << STATUS_TRAIN_LOCKED
        value |= int(self.monitor.checker.locked) << STATUS_MON_LOCKED
        value |= int(self.switch_pending is not None) << STATUS_PEND_SWITCH
        value |= int(self.pending["fit"]) << STATUS_PEND_FIT
        value |= int(self._profile_pending()) << STATUS_PEND_PROFILE
        return value

    def _monitor_read(self, address):
        registers = self.monitor.registers
        if address == ADDR_MON_BITS_LO:
            return registers["bits"] & 0xFFFFFFFF
        if address == ADDR_MON_BITS_HI:
            return registers["bits"] >> 32
        if address == ADDR_MON_QUALITY:
            return self.monitor.quality
        name = {ADDR_MON_ERRORS: "errors", ADDR_MON_LOCK_LOSS: "losses",
                ADDR_MON_CLIPPED: "clipped", ADDR_MON_SATURATED: "saturated",
                ADDR_MON_SQUELCHED: "squelched", ADDR_MON_BURSTS: "bursts",
                ADDR_MON_LATE_BURSTS: "late_bursts"}[address]
        return registers[name]

    def read_register(self, address):
        """(data, error) of a read in the current cycle; data None is unknown."""
        if address & 3:
            return 0, True
        if ADDR_ACTIVE_TABLE <= address < ADDR_ACTIVE_TABLE + 4 * PATTERNS:
            pattern = (address - ADDR_ACTIVE_TABLE) >> 2
            return table_word(self.banks[self.active].entries[pattern]), False
        if ADDR_SHADOW_TABLE <= address < ADDR_SHADOW_TABLE + 4 * PATTERNS:
            pattern = (address - ADDR_SHADOW_TABLE) >> 2
            return table_word(self.banks[1 - self.active].entries[pattern]), False
        if address == ADDR_ID:
            return ID_VALUE, False
        if address == ADDR_VERSION:
            return VERSION_VALUE, False
        if address == ADDR_CONFIG:
            return CONFIG_VALUE, False
        if address == ADDR_CTRL:
            return self.enable | (self.track_enable << CTRL_TRACK_ENABLE), False
        if address == ADDR_STATUS:
            return self._status(), False
        if address in FIELDS:
            value = 0
            for name, field in FIELDS[address].items():
                value |= (self.fields[name] & ((1 << field.width) - 1)) << field.lsb
            return value, False
        if address == ADDR_TRAIN_STATUS:
            return self.trainer.status(), False
        if address in MONITOR_REGISTERS:
            return self._monitor_read(address), False
        if address == ADDR_IRQ_STATUS:
            return self.irq_status, False
        if address == ADDR_IRQ_ENABLE:
            return self.irq_enable, False
        if address in (ADDR_ACTIVE_INFO, ADDR_SHADOW_INFO):
            index = self.active if address == ADDR_ACTIVE_INFO else 1 - self.active
            bank = self.banks[index]
            value = bank.info() | (index << INFO_BANK)
            if address == ADDR_SHADOW_INFO:
                value |= int(self.locked) << INFO_LOCKED
            return value, False
        if address == ADDR_BURST_CTRL:
            return (self.burst_enable | self.level_on << BURST_CTRL_LEVEL
                    | self.save_on << BURST_CTRL_SAVE
                    | self.level_words << BURST_CTRL_LEVEL_WORDS), False
        if address == ADDR_BURST_STATUS:
            return self._burst_status(), False
        if address == ADDR_BURST_FIT:
            gain, mean = self.burst_fit
            return gain | (mean & 0x1FF) << BURST_FIT_MEAN, False
        if address == ADDR_PROFILE_CMD:
            command = self.profile_cmd
            return (command["profile"] | command["l"] << PROFILE_CMD_L
                    | command["mode"] << PROFILE_CMD_MODE), False
        if address == ADDR_PROFILE_INFO:
            return self.profile_info_read, False
        return 0, True

    def free_bits(self, address):
        """Bits of a read in the current cycle that the specification leaves
        free. PREFETCH_DONE is free in the cycle that sets a new target."""
        if address == ADDR_BURST_STATUS and self.prefetch is not self.prefetch_shown:
            return 1 << BURST_STATUS_PREFETCH_DONE
        return 0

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
        if address == ADDR_BURST_CTRL:
            return (data >> BURST_CTRL_LEVEL_WORDS & 0x7F) not in LEVEL_WORDS_ALLOWED
        if address == ADDR_PROFILE_CMD:
            operation = data >> PROFILE_CMD_OP & 3
            if data & 0x3F >= PROFILES:
                return True
            if not operation:
                return False
            if self._profile_pending():
                return True
            if operation == PROFILE_OP_SET:
                return not memory_legal(data >> PROFILE_CMD_MODE & 3, data >> PROFILE_CMD_L & 7)
            return operation == PROFILE_OP_SAVE and self.staging_lost
        if address == ADDR_L_NEXT:
            fields = FIELDS[address]
            return not memory_legal(fields["mode"].extract(data), fields["l"].extract(data))
        if address in FIELDS:
            return not all(field.legal(field.extract(data)) for field in FIELDS[address].values())
        return True

    def _apply_write(self, transfer, events):
        """Register effects of an accepted write, at the end of this cycle."""
        address, data = transfer.address, transfer.data
        if self._is_shadow(address):
            operation = self.operation
            if operation is not None and operation.kind == "switch" and operation.serve == self.cycle:
                return
            pattern = (address - ADDR_SHADOW_TABLE) >> 2
            shadow = self.banks[1 - self.active]
            shadow.entries[pattern] = (signed(data, REP_W), signed(data >> 16, REP_W))
            self.tracker.set_entry(pattern, shadow.entries[pattern], self._track_fraction())
            self.staging = True
            self.pending["track"] = False
        elif address == ADDR_CTRL:
            self._apply_ctrl(data)
        elif address == ADDR_BURST_CTRL:
            self._apply_burst_ctrl(data)
        elif address == ADDR_PROFILE_CMD:
            self._apply_profile_cmd(data)
        elif address == ADDR_IRQ_STATUS:
            events["clear"] = data & IRQ_MASK
        elif address == ADDR_IRQ_ENABLE:
            self.irq_enable = data & IRQ_MASK
        else:
            for name, field in FIELDS[address].items():
                value = field.extract(data)
                width = SIGNED_FIELDS.get(name)
                self.fields[name] = value if width is None else signed(value, width)

    def _apply_ctrl(self, data):
        self.track_enable = data >> CTRL_TRACK_ENABLE & 1
        if not self.track_enable:
            self.tracker.count = 0
        if data >> CTRL_RETRAIN & 1:
            self.retrain_due.add(self.cycle + REQUEST_DELAY)
        if data >> CTRL_SNAPSHOT & 1:
            self.snapshot_due.add(self.cycle + REQUEST_DELAY)
        enable = data >> CTRL_ENABLE & 1
        if self.enable and not enable:
            self._flush()
        if enable and not self.enable:
            self.stream_start = True
            self.previous_last = 0
        self.enable = enable
        if data >> CTRL_COMMIT & 1:
            self._request("commit")
        if data >> CTRL_L_CHANGE & 1:
            self._request("l_change")
        if data >> CTRL_STAGING_CLEAR & 1:
            self.staging_lost = False

    # -------------------------------------------------------------------------
    # Window
    # -------------------------------------------------------------------------

    def _release(self, word, cycle, rule):
        word.release_cycle = cycle
        word.release_rule = rule
        self.stamps.setdefault(cycle - 1, []).append(word)
        self.outputs[cycle + RELEASE_TO_OUT] = word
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
        samples, clipped = correct_samples(codes, fields["polarity"], fields["offset"], fields["clip"])
        self.clipped_due[self.cycle + CLIP_DELAY] = clipped
        los = bool(cycle.los)
        burst_mode = bool(self.burst_enable)
        flagged = burst_mode and bool(cycle.burst)
        if flagged:
            # a flag starts a new run of railed words and ends the holdoff
            self.railed_run = 0
            self.since_los = None
            self.current_burst = Burst()
            self.flag_due[self.cycle + FLAG_ARRIVAL] = self.current_burst
        elif not burst_mode:
            self.current_burst = Burst()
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
        self._measure_word(samples, flagged, los or stuck or not burst_mode)
        if los or stuck:
            samples = np.zeros_like(samples)
        previous_last = 0 if self.stream_start else self.previous_last
        symbols = phase_map(samples, previous_last, fields["phase"])
        self.previous_last = int(samples[-1])

        # ingress status and events
        events = 0
        if los and not self.previous_flags[0]:
            events |= 1 << IRQ_LOS
        if stuck and not self.previous_flags[1]:
            events |= 1 << IRQ_STUCK
        self.previous_flags = (los, stuck)
        self.flags_due[self.cycle + FLAG_DELAY] = (los, stuck)
        self.flag_events_due[self.cycle + FLAG_IRQ_DELAY] = events

        predecessor = None if self.stream_start else (self.words[-1] if self.words else None)
        word = Word(self.cycle, symbols, los, stuck, holdoff, predecessor)
        word.burst_input = bool(cycle.burst)
        word.burst_mode = burst_mode
        word.flagged = flagged
        word.burst = self.current_burst
        word.tap_index = self.accepted_since_reset
        self.accepted_since_reset += 1
        if self.held is not None:
            self.held.successor = word
            self.held.last = los or flagged
            self._release(self.held, self.cycle + RELEASE_DELAY, "normal")
        self.held = word
        self.words.append(word)
        self.stream_start = False

    # -------------------------------------------------------------------------
    # Sequencer
    # -------------------------------------------------------------------------

    def _request(self, kind):
        """A request that reaches the sequencer in the next cycle."""
        arrival = self.cycle + 1
        if not self.pending[kind]:
            self.pending_from[kind] = arrival
        self.pending[kind] = True
        self.arrival[kind] = arrival

    def _second_request(self, kind):
        """Whether a request of the kind served in this cycle stays pending.
        A request that arrives in the serve cycle of an older one of its kind
        is kept for a second operation. The training load has no such
        request, because its request falls at the serve."""
        cycle = self.cycle
        if self.arrival.get(kind) != cycle or self.pending_from.get(kind) == cycle:
            return False
        self.pending_from[kind] = cycle
        return True

    def _serve(self, kind):
        cycle = self.cycle
        active = self.banks[self.active]
        events = 0
        self.last_serve = cycle
        if kind in ("commit", "track"):
            operation = Operation(kind, cycle, cycle, cycle + D_DRAIN + 1, active.memory,
                                  mode=active.mode, old_mode=active.mode)
        elif kind == "fit":
            mean, dev = self.fit_request
            self.fit_request = None
            gain = level_gain(dev, active.dev)
            swap = cycle + FIT_SWAP
            operation = Operation(kind, cycle, swap, swap + D_DRAIN + 1, active.memory,
                                  level_fit_table(active.entries, mean, gain, active.mean),
                                  active.mode, active.mode, level=(mean, dev),
                                  request=(gain, mean))
        elif kind == "profile":
            code, index, mode, memory = self.profile_request
            last = {PROFILE_OP_LOAD: PROFILE_LOAD_LAST, PROFILE_OP_SAVE: PROFILE_SAVE_LAST,
                    PROFILE_OP_SET: PROFILE_SET_LAST}[code]
            bank = None
            if code == PROFILE_OP_LOAD:
                bank = self.profiles[index].read()
                bank.profile = index
            operation = Operation(kind, cycle, None, cycle + last, active.memory, bank=bank,
                                  level=(self.fields["level_mean"], self.fields["level_dev"]),
                                  request=self.profile_request)
        else:
            mode = active.mode
            if kind == "l_change":
                memory = self.fields["l"]
                mode = self.fields["mode"]
                swap = cycle + L_CHANGE_WRITES
                if mode == active.mode:
                    new_entries = l_change_table(active.entries, active.memory, memory, mode)
                else:
                    new_entries = reset_table(mode, memory)
            else:
                result = self.trainer.result
                memory, mode = result.memory, result.mode
                swap = cycle + INSTALL_SWAP
                new_entries = install_table(result, active.entries)
                self.installing = True
            operation = Operation(kind, cycle, swap, swap + D_DRAIN + 1, memory, new_entries,
                                  mode, active.mode)
            if kind == "load":
                operation.level = self.trainer.result.level
            if operation.mode_change:
                # a pending host commit would set ACQUIRED on an untrained table
                self.pending["commit"] = False
                self.mode_restart_due = cycle + 1

        # staging discarded by every operation that writes the whole shadow
        if kind in ("l_change", "load", "fit") and self.staging:
            self.staging_lost = True
            self.pending["commit"] = False
            events |= 1 << IRQ_STAGING_LOST
        if kind in ("commit", "l_change", "load", "fit"):
            self.staging = False
        self.pending[kind] = self._second_request(kind)
        self.operation = operation
        self.locked = True
        return events

    def target_mode(self):
        """Active mode, or the incoming mode from s+1 of a mode change to
        its swap."""
        operation = self.operation
        if operation is not None and operation.mode_change and operation.serve < self.cycle:
            return operation.mode
        return self.banks[self.active].mode

    def _shadow_write(self, pattern, entry):
        self.banks[1 - self.active].entries[pattern] = entry
        self.tracker.set_entry(pattern, entry, self._track_fraction())

    def _track_fraction(self):
        """Fraction of an estimate set from an entry: one half in burst mode,
        where the estimates are set again from the entries at every switch
        and fit."""
        return TRACK_HALF if self.burst_enable else 0

    def _sequencer_end_of_cycle(self):
        operation = self.operation
        events = 0
        if operation is None:
            return events
        cycle = self.cycle

        # shadow writes
        kind = operation.kind
        if kind == "l_change" and operation.serve < cycle <= operation.swap:
            pattern = cycle - operation.serve - 1
            self._shadow_write(pattern, operation.new_entries[pattern])
        elif kind == "load" and cycle == operation.serve:
            # the whole shadow in the serve cycle, without the port
            self.banks[1 - self.active].entries = operation.new_entries.copy()
        elif kind == "fit" or (kind == "abort" and cycle < operation.copy):
            # an ended fit still makes its write of the flag's arrival cycle
            pattern = cycle - operation.serve - FIT_FIRST_WRITE
            if 0 <= pattern < PATTERNS:
                self._shadow_write(pattern, operation.new_entries[pattern])
            if pattern == 0:
                self.burst_fit = operation.request
        elif kind == "profile" and operation.request[0] == PROFILE_OP_LOAD:
            # pattern q of a LOAD is written in h + 2 + q
            pattern = cycle - operation.serve - 2
            if 0 <= pattern < PATTERNS:
                self._shadow_write(pattern, operation.bank.entries[pattern])
        elif kind == "switch" and cycle == operation.serve:
            self.tracker.reload(operation.new_entries, self._track_fraction())

        # swap
        if cycle == operation.swap:
            old = self.banks[self.active]
            self.active = 1 - self.active
            new = self.banks[self.active]
            new.epoch = (old.epoch + 1) % EPOCHS
            new.refined = kind != "switch" and (kind != "fit" or old.refined)
            if kind == "fit":
                new.fitted = True
            elif kind == "switch" or operation.mode_change:
                new.fitted = False
            elif kind in ("l_change", "load"):
                new.fitted = old.fitted
            if kind == "switch":
                incoming = operation.bank
                new.entries = incoming.entries.copy()
                new.memory, new.mode = incoming.memory, incoming.mode
                new.profile, new.mean, new.dev = incoming.profile, incoming.mean, incoming.dev
                self.acquired = operation.valid
            elif kind not in ("commit", "track"):
                # commits keep the shadow's own mode, L, profile and references
                new.memory = operation.memory
                new.mode = operation.mode
                new.profile = old.profile
                new.mean, new.dev = operation.level if kind in ("fit", "load") else (old.mean, old.dev)
            if kind in ("commit", "load"):
                self.acquired = True
            if operation.mode_change:
                self.acquired = False

        # host profile operation end, which unlocks without a copy
        if kind == "profile" and cycle == operation.copy:
            self._profile_end(operation)
            self.locked = False
            self.operation = None
            return events | 1 << IRQ_PROFILE_DONE

        # drain done, copy and unlock
        if cycle == operation.copy:
            self.banks[1 - self.active] = self.banks[self.active].copy()
            self.locked = False
            self.operation = None
            if kind in DONE_EVENT:
                events |= 1 << DONE_EVENT[kind]
            if kind in ("switch", "abort", "load"):
                self.tracker.reload(self.banks[self.active].entries, self._track_fraction())
            if operation.kind == "load":
                self.installing = False
                self.trainer.state = TRAIN_IDLE
                self.trainer.done = True
                if self.retrain_kept:
                    self._restart_trainer()
        return events

    # -------------------------------------------------------------------------
    # Trainer, tracker and monitor
    # -------------------------------------------------------------------------

    def _decode_released(self):
        """Decode every word whose bank is stamped, squelched ones too,
        because the trainer takes raw decisions."""
        groups = {}
        for word in self.undecoded:
            word.squelch_causes = self._squelch_causes(word)
            key = (word.bank.mode, word.bank.memory, word.bank.entries.tobytes())
            groups.setdefault(key, (word.bank, []))[1].append(word)
        self.undecoded = []
        for bank, members in groups.values():
            spans = np.zeros((len(members), WORD_SPAN, PHASES), dtype=np.int64)
            for index, word in enumerate(members):
                spans[index, HEAD:HEAD + SYMBOLS] = word.symbols
                if word.predecessor is not None:
                    spans[index, :HEAD] = word.predecessor.symbols[SYMBOLS - HEAD:]
                if word.release_rule == "normal":
                    spans[index, HEAD + SYMBOLS:] = word.successor.symbols[:HEAD]
            bits = decode_spans(spans, bank.entries, bank.memory, self.bm_w, self.pm_w,
                                mode=bank.mode)
            for word, row in zip(members, bits):
                word.raw = bits_to_int(row)
                word.data = 0 if word.squelch_causes else word.raw

    def _output(self, word):
        """Word N on the decision port in cycle o(N)."""
        if word.raw is None:
            self._decode_released()
        if word.bank.mode == MODE_PAM4:
            # the pattern of PAM4 symbol T is read from its newer bit 2T+1
            symbol = word.tap_index % PAM4_SYMBOLS
            word.position = 2 * symbol + 1
            word.samples = (int(word.symbols[2 * symbol, 0]), int(word.symbols[2 * symbol + 1, 0]))
        else:
            word.position = word.tap_index % SYMBOLS
            word.samples = tuple(int(x) for x in word.symbols[word.position])
        word.pattern = window_pattern(word.raw, self.previous_raw, word.position)
        self.previous_raw = word.raw
        word.level_on = bool(self.level_on)

        # A pattern that reaches back into a word released at the hold limit
        # holds decisions taken against a zeroed tail.
        word.tap_used = not (self.previous_rule == "hold" and word.position < L_MAX)
        self.previous_rule = word.release_rule

        # tracker word count
        if self.track_enable:
            self.tracker.count += 1
            if self.tracker.count >= self.fields["track_interval"]:
                self.tracker.count = 0
                self.track_request_due.add(self.cycle + APPLY_DELAY)
            if not word.squelch_causes and word.tap_used:
                self.tracker_due[self.cycle + TRACK_DELAY] = word
        self.applied_due[self.cycle + APPLY_DELAY] = word

    def _tracker_offer(self, word, serve, host_shadow_write):
        """Update of word N in cycle o(N) + 1, or None when it is not
        applied."""
        if word.bank.epoch != self.banks[self.active].epoch or self._trainer_suspends():
            return None
        pattern = word.used_pattern
        copy = self.tracker.offer(pattern, word.samples, self.fields["track_shift"])
        if self.locked or host_shadow_write or self.staging or serve is not None:
            return None
        return pattern, copy

    def _restart_trainer(self):
        self.trainer.restart(self.target_mode(), self.banks[self.active].profile)
        self.trainer_cutoff = self.cycle
        self.retrain_kept = False
        self.pending["load"] = False

    def _retrain(self):
        if self.installing:
            self.retrain_kept = True
        else:
            self._restart_trainer()

    def _apply_word(self, word):
        """Trainer and monitor effects of word N in cycle o(N) + 2."""
        events = 0
        trainer = self.trainer
        used = self.trainer_cutoff is None or word.output_cycle > self.trainer_cutoff
        if used and trainer.state in (TRAIN_LOCK, TRAIN_ACCUMULATE):
            causes = set(word.squelch_causes)
            usable = usable_for_training(causes) and word.mode == trainer.mode
            pause = word.burst_mode and ("profile" in causes or word.bank.profile != trainer.profile
                                         or word.los or word.last
                                         or (word.level_on and not word.bank.fitted))
            level = (word.bank.mean, word.bank.dev)
            if trainer.word(word.raw, usable, word.position, word.samples, self.fields, pause,
                            level, word.burst_mode):
                events |= 1 << IRQ_TRAIN_FAIL
            if trainer.state == TRAIN_LOAD:
                # the first divide takes the word's own L, because in burst
                # mode another profile may be active by its start
                trainer.divide_due = self.cycle + 1
                trainer.divide_memory = word.bank.memory

        if word.flagged:
            self.monitor.checker.restart()
        pattern = word.used_pattern
        saturation = 2 ** self.bm_w - 1
        metric = tap_metric(word.samples, word.bank.entries[pattern], saturation)
        if self.monitor.word(word.raw, bool(word.squelch_causes), metric, saturation, self.fields,
                             word.tap_used, word.burst_mode and word.last):
            events |= 1 << IRQ_MON_LOCK_LOSS
        return events

    def _track_request(self):
        """Tracker commit request presented in the next cycle."""
        tracker = self.tracker
        if (tracker.last_applied is not None
                and (self.last_serve is None or tracker.last_applied > self.last_serve)
                and not self.staging and not self._trainer_suspends()):
            self._request("track")

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------

    def step(self, cycle):
        """Run one cycle of inputs. Returns the transfer completed in it."""
        if self.ended:
            raise ModelError("stimulus already ended")
        if self.cycle == 0 and cycle.rst_n:
            raise ModelError("the stimulus must start in reset")
        now = self.cycle
        in_reset = not self.previous_rst_n
        completed = None
        events = {"set": 0, "clear": 0}

        # APB
        if cycle.apb is not None:
            if self.apb_active is not None:
                raise ModelError(f"APB schedule overrun in cycle {now}")
            if not cycle.rst_n:
                raise ModelError("APB transfer set up in reset")
            cycle.apb.setup_cycle = now
            self.transfers.append(cycle.apb)
        transfer = self.apb_active
        shadow_write_access = False
        if transfer is not None:
            if not cycle.rst_n:
                raise ModelError("APB transfer in progress at reset")
            refused = transfer.write and self._write_refused(transfer)
            shadow_write_access = transfer.write and self._is_shadow(transfer.address) and not refused
            waits = shadow_write_access and self.locked
            if not in_reset and not waits:
                completed = transfer
                transfer.complete_cycle = now
                if transfer.write:
                    transfer.error = refused
                    transfer.read_data = None
                else:
                    transfer.read_data, transfer.error = self.read_register(transfer.address)
                    transfer.free = self.free_bits(transfer.address)
                    if transfer.error:
                        transfer.read_data = 0
        host_shadow_write = completed is not None and shadow_write_access

        # sequencer serve
        serve = None
        if not in_reset and self._switch_ready():
            serve = "switch"
        elif not self.locked and not shadow_write_access and not in_reset:
            serve = next((kind for kind in SERVE_ORDER
                          if self.pending[kind] and self._may_serve(kind)), None)

        # window stamps for releases in the next cycle
        for word in self.stamps.pop(now, []):
            word.bank = self.banks[self.active].copy()
            word.acquired = self.acquired
            self.undecoded.append(word)

        # hold limit
        held = self.held
        if held is not None and now == held.accept_cycle + 2 + HOLD_MAX:
            self._release(held, held.accept_cycle + FLUSH_DELAY + HOLD_MAX, "hold")

        # ingress and announcements
        if cycle.valid and cycle.rst_n and self.enable and not in_reset:
            self._accept(cycle)
        if cycle.announce_valid and cycle.rst_n and self.burst_enable and not in_reset:
            if not 0 <= cycle.announce_profile < PROFILES:
                raise ModelError(f"announcement of profile {cycle.announce_profile}, "
                                 f"beyond the {PROFILES} of the build")
            self.announce_due[now + ANNOUNCE_DELAY] = cycle.announce_profile

        # decision port, tracker offer
        word = self.outputs.pop(now, None)
        if word is not None:
            self._output(word)
        word = self.tracker_due.pop(now, None)
        update = None if word is None else self._tracker_offer(word, serve, host_shadow_write)

        # end of cycle
        if serve == "switch":
            events["set"] |= self._serve_switch()
        elif serve is not None:
            events["set"] |= self._serve(serve)
        # A mode change restarts a busy trainer in s+1, and a RETRAIN in the
        # same cycle gives one restart, not two.
        retrain = now in self.retrain_due
        self.retrain_due.discard(now)
        if now == self.mode_restart_due:
            self.mode_restart_due = None
            if self.trainer.state != TRAIN_IDLE:
                self._restart_trainer()
                retrain = False
        if retrain:
            self._retrain()
        if now in self.snapshot_due:
            self.snapshot_due.discard(now)
            self.monitor.snapshot()
        word = self.applied_due.pop(now, None)
        if word is not None:
            events["set"] |= self._apply_word(word)
        self.monitor.add("clipped", self.clipped_due.pop(now, 0))
        if now in self.flags_due:
            self.last_los, self.last_stuck = self.flags_due.pop(now)
        events["set"] |= self.flag_events_due.pop(now, 0)
        if update is not None:
            pattern, copy = update
            self.banks[1 - self.active].entries[pattern] = [value >> TRACK_FRACTION for value in copy]
            self.tracker.copy[pattern] = copy
            self.tracker.last_applied = now
        events["set"] |= self._sequencer_end_of_cycle()
        if completed is not None:
            self.apb_active = None
            if completed.write and not completed.error:
                self._apply_write(completed, events)
        if cycle.apb is not None:
            self.apb_active = cycle.apb
        events["set"] |= self._burst_end_of_cycle()
        if now + 1 in self.track_request_due:
            self.track_request_due.discard(now + 1)
            self._track_request()
        self.irq_status = (self.irq_status & ~events["clear"]) | events["set"]

        # reset
        if not cycle.rst_n:
            for word in self.words:
                if word.output_cycle is None or word.output_cycle > now:
                    word.dropped = True
            self._reset()
        self.previous_rst_n = cycle.rst_n
        self.cycle += 1
        self._burst_start_of_cycle()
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
        """Idle cycles after the end of the stimulus, then decode the rest."""
        if self.apb_busy:
            raise ModelError("APB transfer in progress at the end of the stimulus")
        idle = 0
        while self.in_flight() and idle < idle_limit:
            self.step(Cycle())
            idle += 1
        self.ended = True
        self._decode_released()
        return self.output_words()

    @staticmethod
    def _squelch_causes(word):
        causes = []
        predecessor_present = word.predecessor is not None
        successor_present = word.release_rule == "normal"
        if not predecessor_present or not successor_present:
            causes.append("absent")
        neighbours = [word]
        if not word.burst_mode:
            neighbours += ([word.predecessor] if predecessor_present else []) \
                + ([word.successor] if successor_present else [])
        if any(other.los for other in neighbours):
            causes.append("los")
        if any(other.stuck for other in neighbours):
            causes.append("stuck")
        if word.holdoff:
            causes.append("holdoff")
        if not word.acquired:
            causes.append("acquire")
        if word.burst_mode and (word.burst.profile is None or word.bank.profile != word.burst.profile):
            causes.append("profile")
        return tuple(causes)

    def output_words(self):
        """Output words in order: (cycle, accept_cycle, squelch, epoch, data)."""
        words = [word for word in self.words if not word.dropped and word.release_cycle is not None]
        words.sort(key=lambda word: word.output_cycle)
        return [OutputWord(word.output_cycle, word.accept_cycle, bool(word.squelch_causes),
                           word.bank.epoch, word.data, word.squelch_causes, word.release_rule,
                           word.raw or 0, word.burst_input)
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
