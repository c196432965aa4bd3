# =============================================================================
# test_reduced.py : the model and case generator at the reduced sizes
# =============================================================================

import os
import pathlib
import subprocess
import sys

import pytest

MODEL = pathlib.Path(__file__).resolve().parents[1]

# The model takes its sizes at import, so each check runs in its own
# interpreter with ERU_REDUCED set.
SIZES = """
import sys
sys.path.insert(0, {model!r})
import eru_model as m
print(m.SYMBOLS, m.SAMPLES, m.BLOCKS, m.L_MAX, m.HEAD, m.STEPS, m.PATTERNS, m.LATENCY,
      m.HOLD_MAX, m.RELEASE_TO_OUT, m.D_DRAIN, m.COMMIT_BOUND, m.L_CHANGE_BOUND, m.INSTALL_BOUND,
      m.DIVIDE_CYCLES,
      hex(m.CONFIG_VALUE), m.FIELDS[m.ADDR_L_NEXT]["l"].reset)
table = m.reset_table()
print(" ".join(str(int(v)) for v in table[:, 0]))
"""


def run_reduced(code, *args):
    environment = dict(os.environ, ERU_REDUCED="1")
    result = subprocess.run([sys.executable, *args] if code is None else [sys.executable, "-c", code],
                            capture_output=True, text=True, env=environment, timeout=600)
    assert result.returncode == 0, result.stderr
    return result.stdout.splitlines()


def test_reduced_sizes_follow_the_sizes_section():
    sizes, table = run_reduced(SIZES.format(model=str(MODEL)))
    # 32 symbols, one block, L_MAX 3, HEAD 8, 12 steps, 16 patterns, LATENCY 37,
    # HOLD_MAX 27, release to output 33, D_DRAIN 36, bounds 38, 54 and 38, a
    # divide complete 205 cycles from its start, and CONFIG with PAM4 and
    # PROFILES = 4
    assert sizes.split() == ["32", "64", "1", "3", "8", "12", "16", "37", "27", "33", "36",
                             "38", "54", "38", "205", "0x9251320", "3"]
    # reset table keyed by pattern bits 2 to 0
    expected = [-192 + 128 * bin(pattern & 7).count("1") for pattern in range(16)]
    assert [int(value) for value in table.split()] == expected


def test_reduced_case_generates(tmp_path):
    lines = run_reduced(None, str(MODEL / "gen_cases.py"), "--reduced", str(tmp_path))
    assert lines[-1] == "7 cases, 2767 cycles"
    assert (tmp_path / "tests.txt").read_text().split() == [
        "reduced_replay", "reduced_pam4", "reduced_burst_sequence", "reduced_burst_fit_save",
        "reduced_queue_bound_exact", "reduced_queue_bound_beyond", "reduced_queue_lead"
    ]
    stimulus = (tmp_path / "reduced_replay.stim").read_text().splitlines()
    data = [line.split()[3] for line in stimulus if line[:1] in "01" and line.split()[3] != "-"]
    assert data and all(len(text) == 112 for text in data)
    words = [line.split() for line in (tmp_path / "reduced_replay.exp").read_text().splitlines()
             if not line.startswith("#")]
    assert all(len(word[4]) == 8 for word in words)
    latency = [int(word[0]) - int(word[1]) for word in words]
    assert min(latency) == 37 and max(latency) == 64
    # STATUS, L_NEXT and ACTIVE_INFO read at their reduced reset values
    reads = [line.split()[4] for line in stimulus if line.split()[-1].startswith("R:")]
    assert "R:014:00000030:0" in reads and "R:018:00000003:0" in reads
    assert "R:0a0:00000030:0" in reads


def test_full_size_generator_refuses_the_reduced_model(tmp_path):
    environment = dict(os.environ, ERU_REDUCED="1")
    result = subprocess.run([sys.executable, str(MODEL / "gen_cases.py"), str(tmp_path)],
                            capture_output=True, text=True, env=environment, timeout=600)
    assert result.returncode != 0 and "other build's sizes" in result.stderr


@pytest.mark.parametrize("value", ["", "0"])
def test_shipped_sizes_without_the_switch(value):
    environment = dict(os.environ, ERU_REDUCED=value)
    code = f"import sys; sys.path.insert(0, {str(MODEL)!r}); import eru_model as m; " \
           "print(m.SYMBOLS, m.HOLD_MAX, m.RELEASE_TO_OUT, m.D_DRAIN)"
    result = subprocess.run([sys.executable, "-c", code], capture_output=True, text=True,
                            env=environment, timeout=600)
    assert result.stdout.split() == ["128", "23", "37", "40"]


PAM4 = """
import sys
sys.path.insert(0, {model!r})
import numpy as np
import eru_model as m
print(m.PAM4_L_MAX, m.PAM4_SYMBOLS, m.memory_legal(1, 1), m.memory_legal(1, 2),
      m.memory_legal(0, 3), m.memory_legal(0, 4))
print(" ".join(str(int(v)) for v in m.reset_table(1, 1).reshape(-1)))

# noiseless PAM4 at L_p = 1 through a channel with one symbol of postcursor
rng = np.random.default_rng(4)
bits = rng.integers(0, 2, size=6 * m.SYMBOLS)
level = m.gray(2 * bits[1::2] + bits[0::2])
amplitude = np.array([-36, -12, 12, 36])[level]
value = amplitude + np.concatenate(([0], amplitude[:-1] // 4))
samples = np.repeat(value, 4)
codes = (samples + 64).astype(np.uint8)
pattern = np.arange(16)
entry = 4 * (np.array([-36, -12, 12, 36])[m.gray(pattern >> 2)]
             + np.array([-36, -12, 12, 36])[m.gray(pattern & 3)] // 4)
table = np.repeat(entry[:, None], 2, axis=1)
print(int(np.count_nonzero(m.decode_stream(codes, table, 1, mode=1) != bits)))
"""


def test_reduced_pam4_mode():
    limits, table, errors = run_reduced(PAM4.format(model=str(MODEL)))
    # PAM4_L_MAX 1, tap modulo 16, L_NEXT takes PAM4 at L_p 1 and NRZ up to 3
    assert limits.split() == ["1", "16", "True", "False", "True", "False"]
    # R(PAM4, 1) is the longest PAM4 table here, keyed by the Gray levels of
    # pattern bits 3:2 (newest symbol) and 1:0 (the symbol before it)
    gray = [0, 1, 3, 2]
    expected = []
    for q in range(16):
        newest, previous = gray[q >> 2 & 3], gray[q & 3]
        expected += [-192 + 64 * (newest + previous), -192 + 128 * newest]
    assert [int(v) for v in table.split()] == expected
    assert errors == "0"


PROFILE_COMMANDS = """
import sys
sys.path.insert(0, {model!r})
import eru_model as m

model = m.Model()
model.step(m.Cycle(rst_n=0))
model.step(m.Cycle(rst_n=0))
writes = [3, 4, 4 | m.PROFILE_OP_SET << m.PROFILE_CMD_OP, 63 | m.PROFILE_OP_LOAD << m.PROFILE_CMD_OP,
          1 | 2 << m.PROFILE_CMD_L | m.PROFILE_OP_SET << m.PROFILE_CMD_OP]
for data in writes:
    model.step(m.Cycle(apb=m.Transfer(True, m.ADDR_PROFILE_CMD, data)))
    model.step(m.Cycle())
    read = m.Transfer(False, m.ADDR_PROFILE_CMD)
    model.step(m.Cycle(apb=read))
    model.step(m.Cycle())
    print(int(model.transfers[-2].error), hex(read.read_data))
for _ in range(4):
    model.step(m.Cycle())
print(model.profiles[1].memory, model.profiles[1].valid)
"""


def test_reduced_profile_command_refuses_profiles_past_four():
    lines = run_reduced(PROFILE_COMMANDS.format(model=str(MODEL)))
    # PROFILE 3 is taken; PROFILE 4 or more is refused whatever OP, and the
    # register keeps 3; a SET of profile 1 to L 2 is taken and served
    assert lines == ["0 0x3", "1 0x3", "1 0x3", "1 0x3", "0 0x201", "2 False"]
