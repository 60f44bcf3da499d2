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


# Worst slack and required time of each port group, as the timing scripts write them
DOMAIN_LINES = [
    ("cut_iso", "setup", "5.645 6.025"), ("cut_iso", "hold", "0.157 0.000"),
    ("cut_domain_test", "setup", "10.750 11.097"), ("cut_domain_test", "hold", "12.277 -12.131"),
    ("rst_domains", "setup", "10.557 10.938"), ("rst_domains", "hold", "0.157 0.000"),
]


def domain_entries(changes=None):
    entries = []
    for name, check, figures in DOMAIN_LINES:
        for corner in ("slow", "fast"):
            value = (changes or {}).get((name, check, corner), f"2 2 {figures}")
            if value is not None:
                entries.append((name, f"{check} {corner} {value}"))
    return entries


def check_domains(entries):
    problems = []
    synth_report.check_domain_ports(entries, ("slow", "fast"), problems)
    print(f"problems: {problems}")
    return problems


def test_domain_ports_pass():
    assert check_domains(domain_entries()) == []


def test_domain_port_missing_fails():
    entries = domain_entries({("rst_domains", "hold", "fast"): None,
                              ("cut_iso", "setup", "slow"): "0 0"})
    assert check_domains(entries) == ["cut_iso setup slow: no such port in the netlist",
                                      "rst_domains hold fast: missing from the report"]


def test_domain_port_untimed_or_negative_fails():
    entries = domain_entries({("cut_domain_test", "setup", "fast"): "2 1 10.949 11.097",
                              ("rst_domains", "setup", "slow"): "2 2 -0.020 10.938"})
    assert check_domains(entries) == ["cut_domain_test setup fast: 1 of 2 ports without a timed path",
                                      "rst_domains setup slow: negative slack -0.020 ns"]


def test_isolation_under_a_multicycle_exception_fails():
    entries = domain_entries({("cut_iso", "hold", "fast"): "2 2 15.782 -15.625",
                              ("cut_iso", "setup", "slow"): "2 2 21.270 21.650"})
    assert check_domains(entries) == ["cut_iso setup slow: required time 21.650 ns, more than one cycle",
                                      "cut_iso hold fast: required time -15.625 ns, a cycle early"]


@pytest.mark.parametrize("entry", [("cut_iso", "setup typical 2 2 1.0 1.0"), ("cut_clk", "setup slow 2 2 1.0 1.0"),
                                   ("cut_iso", "setup slow 2 2 1.0"), ("cut_iso", "setup slow 2 2 5.645 6.025")])
def test_unreadable_domain_line_fails(entry):
    with pytest.raises(ValueError, match="line not understood"):
        check_domains(domain_entries() + [entry])


# Code bus and synchronized inputs of the throttle, as the timing scripts write them
def monitor_entries(changes=None):
    lines = {
        ("mon_temp_code", "slow"): "slow 10 10 10 15.104 15.437",
        ("mon_temp_code", "fast"): "fast 10 10 10 15.416 15.555",
        ("mon_temp_toggle", None): "1 0 1",
        ("mon_vdd_warn", None): "1 0 1",
    }
    lines.update(changes or {})
    return [(name, value) for (name, _), value in lines.items() if value is not None]


def check_monitors(entries):
    problems = []
    synth_report.check_monitor_ports(entries, ("slow", "fast"), problems, code_bits=10)
    print(f"problems: {problems}")
    return problems


def test_code_width_follows_the_top(tmp_path):
    top = tmp_path / "bdf_lbist_top.v"
    top.write_text("module bdf_lbist_top #(\n    parameter integer TEMP_WIDTH = 12,\n")
    assert synth_report.temperature_width(top) == 12
    top.write_text("module bdf_lbist_top;\n")
    with pytest.raises(ValueError, match="TEMP_WIDTH"):
        synth_report.temperature_width(top)


def test_monitor_ports_pass():
    assert check_monitors(monitor_entries()) == []


def test_code_bus_without_maximum_delay_fails():
    entries = monitor_entries({("mon_temp_code", "slow"): "slow 10 0 0",
                               ("mon_temp_code", "fast"): "fast 10 7 7 15.416 15.555"})
    assert check_monitors(entries) == ["mon_temp_code slow: 10 of 10 bits without a maximum delay",
                                       "mon_temp_code fast: 3 of 10 bits without a maximum delay"]


def test_code_bus_loose_negative_or_misrouted_fails():
    entries = monitor_entries({("mon_temp_code", "slow"): "slow 10 10 10 30.729 31.062",
                               ("mon_temp_code", "fast"): "fast 9 9 8 -0.050 15.555"})
    assert check_monitors(entries) == [
        "mon_temp_code slow: required time 31.062 ns, more than one cycle",
        "mon_temp_code fast: 9 port bits found, 10 expected",
        "mon_temp_code fast: 1 of 9 bits end elsewhere than at one capture register of the throttle",
        "mon_temp_code fast: negative slack -0.050 ns",
    ]


def test_synchronized_input_timed_or_elsewhere_fails():
    entries = monitor_entries({("mon_temp_toggle", None): "1 1 1", ("mon_vdd_warn", None): "1 0 0"})
    assert check_monitors(entries) == [
        "mon_temp_toggle: has a timed path, so it is not constrained as asynchronous",
        "mon_vdd_warn: does not end at the first flop of its synchronizer alone",
    ]


def test_monitor_missing_fails():
    entries = monitor_entries({("mon_temp_code", "fast"): None, ("mon_vdd_warn", None): "0 0 0",
                               ("mon_temp_toggle", None): None})
    assert check_monitors(entries) == ["mon_temp_code fast: missing from the report",
                                       "mon_temp_toggle: missing from the monitor report",
                                       "mon_vdd_warn: 0 ports found, 1 expected"]


@pytest.mark.parametrize("entry", [("mon_temp_code", "typical 10 10 10 1.0 1.0"), ("mon_temp_code", "slow 10 10 10 1.0"),
                                   ("mon_vdd_warn", "1 0"), ("mon_temp_toggle", "1 0 1"), ("rst_n", "1 0 1")])
def test_unreadable_monitor_line_fails(entry):
    with pytest.raises(ValueError, match="line not understood"):
        check_monitors(monitor_entries() + [entry])
