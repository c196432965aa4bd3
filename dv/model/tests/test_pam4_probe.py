# =============================================================================
# test_pam4_probe.py : PAM4 edge cases and the mode race stress
# =============================================================================

import os
import pathlib
import subprocess
import sys

import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))

import cases_pam4_probe as probe  # noqa: E402
import eru_model as m  # noqa: E402
import gen_cases as g  # noqa: E402

RACE = "probe_race_pam4"
MODEL = pathlib.Path(__file__).resolve().parents[1]


@pytest.fixture(scope="module")
def generated(tmp_path_factory):
    """Folder of the test target's cases, or the probe cases alone."""
    given = os.environ.get("ERU_CASE_DIR")
    if given:
        return pathlib.Path(given)
    folder = tmp_path_factory.mktemp("probe")
    g.write_cases(folder, probe.BUILDERS)
    return folder


def transfers(folder, name):
    return [cycle.apb for cycle in g.read_stim(folder / f"{name}.stim") if cycle.apb is not None]


# =============================================================================
# Race stress
# =============================================================================


def test_race_pairs_are_every_legal_pair():
    pairs = probe.race_pairs()
    assert len(set(pairs)) == len(pairs)
    assert all(m.memory_legal(mode, memory) for mode, memory in pairs)
    expected = (m.L_MAX - m.L_MIN + 1) + (m.PAM4_L_MAX - m.PAM4_L_MIN + 1)
    assert len(pairs) == expected


def test_race_changes_mode_both_ways_and_meets_staging_lost(generated):
    written = transfers(generated, RACE)
    modes = {transfer.data >> m.L_NEXT_MODE & 3 for transfer in written
             if transfer.write and transfer.address == m.ADDR_L_NEXT}
    assert modes == {probe.NRZ, probe.PAM4}
    refused = [transfer for transfer in written if transfer.write and transfer.error]
    assert any(transfer.address >= m.ADDR_SHADOW_TABLE for transfer in refused)
    changes = [transfer for transfer in written if transfer.write and transfer.address == m.ADDR_CTRL
               and transfer.data >> m.CTRL_L_CHANGE & 1]
    assert len(changes) >= 10


def test_reduced_race_is_generated_alone(tmp_path):
    """The reduced race, the switch behind a drain and the queue cases of the
    reduced build have their own option, so that the test target replays them
    without the rest of the reduced case set."""
    environment = dict(os.environ, ERU_REDUCED="1")
    result = subprocess.run([sys.executable, str(MODEL / "gen_cases.py"), "--reduced", "--race", str(tmp_path)],
                            capture_output=True, text=True, env=environment, timeout=600)
    assert result.returncode == 0, result.stdout + result.stderr
    assert (tmp_path / "tests.txt").read_text().split() == ["reduced_race", "reduced_switch_wait_drain",
                                                              "reduced_queue_bound_exact",
                                                              "reduced_queue_bound_beyond", "reduced_queue_lead"]
    # the data field has the reduced width, so only the APB field is parsed here
    lines = (tmp_path / "reduced_race.stim").read_text().splitlines()
    written = [g.parse_transfer(line.split()[4]) for line in lines
               if line[:1] in "01" and line.split()[4] != "-"]
    modes = {transfer.data >> m.L_NEXT_MODE & 3 for transfer in written
             if transfer.write and transfer.address == m.ADDR_L_NEXT}
    assert modes == {probe.NRZ, probe.PAM4}


# =============================================================================
# Probe cases
# =============================================================================


def test_probe_cases_are_listed(generated):
    names = set((generated / "tests.txt").read_text().split())
    assert {RACE, "probe_request_in_serve", "probe_pam4_phase1", "pam4_l1_hold_tap_1",
            "probe_mode_nrz_l3", "probe_mode_nrz_l4"} <= names
    assert len([name for name in names if name.startswith("probe_")]) >= 14


def test_phase_one_is_written_in_pam4(generated):
    written = transfers(generated, "probe_pam4_phase1")
    phases = [transfer.data >> 1 & 1 for transfer in written
              if transfer.write and transfer.address == m.ADDR_IN_CTRL]
    assert phases == [1, 0]


def test_request_in_serve_reaches_the_sequencer_in_the_serve_cycle(generated):
    """The second L_CHANGE write's access cycle is the one before the serve
    of the first, which the STATUS read two cycles after the serve shows
    busy."""
    cycles = g.read_stim(generated / "probe_request_in_serve.stim")
    changes = [index for index, cycle in enumerate(cycles) if cycle.apb is not None and cycle.apb.write
               and cycle.apb.address == m.ADDR_CTRL and cycle.apb.data >> m.CTRL_L_CHANGE & 1]
    assert len(changes) == 2
    serve = changes[1] + 2
    status = [cycle.apb for cycle in cycles[serve + 1:serve + 4]
              if cycle.apb is not None and not cycle.apb.write and cycle.apb.address == m.ADDR_STATUS]
    assert status and status[0].read_data >> m.STATUS_BUSY & 1
