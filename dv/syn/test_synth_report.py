# Stream crossing check of the timing summaries

import sys
from pathlib import Path

import pytest

SYN = Path(__file__).resolve().parents[2] / "syn"
sys.path.insert(0, str(SYN))

import synth_report  # noqa: E402

DEFS = """\
localparam integer SSN_RX_DEPTH_LOG2 = 4;
localparam integer SSN_TX_DEPTH_LOG2 = 2;
"""

# Synchronized bits with receive depth 2^4 and transmit depth 2^2
WIDTHS = {
    "rx_write_pointer": 5, "rx_read_pointer": 5, "rx_empty_request": 1, "rx_empty_answer": 1,
    "tx_write_pointer": 3, "tx_read_pointer": 3, "tx_empty_request": 1, "tx_empty_answer": 1,
    "node_enable": 1, "node_status": 3,
}


def clean_entries():
    return [(name, f"{bits} {bits} 15.100 0.240 0.250") for name, bits in WIDTHS.items()]


def check(entries):
    problems = []
    synth_report.check_crossings(entries, "slow", problems, WIDTHS)
    print(f"problems: {problems}")
    return problems


def test_widths_follow_the_depths(tmp_path):
    defs = tmp_path / "bdf_defs.vh"
    defs.write_text(DEFS)
    widths = synth_report.crossing_widths(defs)
    print(f"widths from a receive depth of 16 and a transmit depth of 4: {widths}")
    assert widths == WIDTHS


def test_missing_depth_fails(tmp_path):
    defs = tmp_path / "bdf_defs.vh"
    defs.write_text(DEFS.splitlines()[0] + "\n")
    with pytest.raises(ValueError, match="SSN_TX_DEPTH_LOG2"):
        synth_report.crossing_widths(defs)


def test_clean_report_passes():
    assert check(clean_entries()) == []


def test_missing_crossing_fails():
    entries = [entry for entry in clean_entries() if entry[0] != "tx_read_pointer"]
    assert check(entries) == ["crossing tx_read_pointer: missing from the slow corner report"]


def test_untimed_bits_fail():
    entries = clean_entries()
    entries[0] = ("rx_write_pointer", "5 3 15.100 0.240 0.250")
    entries[1] = ("rx_read_pointer", "5 0")
    assert check(entries) == [
        "crossing rx_write_pointer: 2 of 5 bits without a maximum delay at the slow corner",
        "crossing rx_read_pointer: 5 of 5 bits without a maximum delay at the slow corner",
    ]


def test_wrong_width_fails():
    entries = clean_entries()
    entries[4] = ("tx_write_pointer", "4 4 15.100 0.240 0.250")
    assert check(entries) == ["crossing tx_write_pointer: 4 synchronizer bits found, 3 expected"]


def test_negative_slack_fails():
    entries = clean_entries()
    entries[9] = ("node_status", "3 3 -0.010 0.240 15.650")
    assert check(entries) == ["crossing node_status: negative slack -0.010 ns at the slow corner"]


@pytest.mark.parametrize("entry", [("rx_write_pointer", "5 5 15.1"), ("fifo_words", "5 5 1.0 0.1 0.2"),
                                   ("node_enable", "")])
def test_unreadable_line_fails(entry):
    entries = clean_entries() + [entry]
    with pytest.raises(ValueError, match="line not understood"):
        check(entries)
