"""Stream run timing and flow control of the sequencer and the timing engine"""

import cocotb
import pytest

from dv.common.runner import REPO_ROOT, run_cocotb
from stream_bench import (Session, StreamBench, StreamConfig, expected_timeline,
                          measured_timeline, progress)


# Runs that cover every session kind, each DIV, the lead-in extension and the fast-forward
TIMELINE_CONFIGS = [
    StreamConfig(sessions=[Session(mode=1, patterns=2), Session(mode=0, patterns=1),
                           Session(mode=1, patterns=1, init=5)], div_sel=1, packet_m1=0),
    StreamConfig(sessions=[Session(mode=0, patterns=6, reseed=2, checkpoint=3),
                           Session(mode=2, diag_session=0, diag_interval=1),
                           Session(mode=1, patterns=1, init=3)], div_sel=0, packet_m1=0),
    StreamConfig(sessions=[Session(mode=2, diag_session=1, diag_interval=1),
                           Session(mode=0, patterns=7, reseed=0, checkpoint=2),
                           Session(mode=3), Session(mode=1, patterns=3, init=5)],
                 div_sel=2, packet_m1=3),
    StreamConfig(sessions=[Session(mode=2, diag_session=1, diag_interval=2),
                           Session(mode=0, patterns=7, reseed=3, checkpoint=2),
                           Session(mode=1, patterns=1, init=16, domains=1)],
                 div_sel=2, packet_m1=2, se_pre=3, se_post=5),
    StreamConfig(sessions=[Session(mode=1, patterns=2, init=4), Session(mode=3)], div_sel=1,
                 packet_m1=1),
]

MEMORY_CYCLES = 40


def memory_stand_in(bench, cycle):
    """Raise mb_done for one cycle MEMORY_CYCLES after each memory session starts."""
    starts = bench.edges("mb_start")
    return any(cycle == start + MEMORY_CYCLES for start in starts)


async def check_timeline(dut, cfg, *, pin=False):
    bench = StreamBench(dut, cfg, mb_done=memory_stand_in)
    await bench.reset()
    await bench.run()
    assert not bench.edges("cfg_error"), f"configuration error {bench.edges('cfg_code')}"
    measured = measured_timeline(bench)
    # mb_done rises at the edge at which the controller's cut_se rises
    memory_ends = [start + MEMORY_CYCLES for start in bench.edges("mb_start")]
    expected = expected_timeline(cfg, bench.params, measured["start"], memory_ends)
    if pin:
        assert measured["entry"] < expected["entry"], "pin-mode run waited for the entry edge"
        return bench
    assert measured["entry"] == expected["entry"], \
        f"test entry at {measured['entry']}, expected {expected['entry']}"
    for index, (got, want) in enumerate(zip(measured["sessions"], expected["sessions"])):
        pulses = [edge for edge in got["pulses"] if measured["exit"] is None or
                  edge < measured["exit"]]
        if want["first"] is None:
            assert not pulses or cfg.session(index).mode == 3
            continue
        assert pulses[0] == want["first"], \
            f"session {index}: shift pulse 0 at {pulses[0]}, expected {want['first']}"
        assert pulses[-1] == want["last"], \
            f"session {index}: last shift pulse at {pulses[-1]}, expected {want['last']}"
        if want["init"] is not None:
            assert got["inits"][0] == want["init"], \
                f"session {index}: first INIT edge {got['inits'][0]}, expected {want['init']}"
    assert len(measured["sessions"]) == len(expected["sessions"])
    assert measured["exit"] == expected["exit"], \
        f"exit stop at {measured['exit']}, expected {expected['exit']}"
    assert bench.edges("res_ran") == list(range(len(cfg.sessions)))
    return bench


@cocotb.test()
async def stream_timeline(dut):
    """Every edge of the table for runs that never wait."""
    for number, cfg in enumerate(TIMELINE_CONFIGS):
        progress(f"timeline run {number}: DIV {cfg.div}, PACKET_CYCLES {cfg.packet_cycles}, "
                 f"modes {[sess.mode for sess in cfg.sessions]}")
        await check_timeline(dut, cfg)


SOURCES = [
    REPO_ROOT / "rtl" / "tech" / "bdf_sync.v",
    REPO_ROOT / "rtl" / "tech" / "bdf_clock_gate.v",
    REPO_ROOT / "rtl" / "bdf_seq_check.v",
    REPO_ROOT / "rtl" / "bdf_seq_session.v",
    REPO_ROOT / "rtl" / "bdf_seq_rerun.v",
    REPO_ROOT / "rtl" / "bdf_seq.v",
    REPO_ROOT / "rtl" / "bdf_shift_ctrl.v",
    REPO_ROOT / "rtl" / "bdf_occ.v",
    REPO_ROOT / "rtl" / "sva" / "bdf_seq_checker.sv",
    REPO_ROOT / "rtl" / "sva" / "bdf_seq_cover.sv",
    REPO_ROOT / "rtl" / "sva" / "bdf_shift_checker.sv",
    REPO_ROOT / "dv" / "units" / "seq" / "bdf_seq_bind.sv",
    REPO_ROOT / "dv" / "units" / "seq" / "bdf_tb_seq_stream.sv",
]

BUILDS = {
    "small": {"MAX_CHAIN_LEN": 8, "NUM_CHAINS": 4},
}


@pytest.mark.parametrize("build", list(BUILDS))
def test_seq_stream(build):
    run_cocotb(
        "bdf_tb_seq_stream",
        SOURCES,
        __name__,
        includes=[REPO_ROOT / "rtl" / "include"],
        parameters=BUILDS[build],
    )
