# Port delay reading of the layout summary

import itertools
import sys
from pathlib import Path

import pytest

SYN = Path(__file__).resolve().parents[2] / "syn"
sys.path.insert(0, str(SYN))

import pnr_report  # noqa: E402

# Lines as OpenSTA's write_sdc gives them for the constraints of bdf_lbist.sdc
WRITTEN = """\
###############################################################################
# Created by write_sdc
###############################################################################
current_design bdf_lbist_top
create_clock -name clk -period 15.6250 [get_ports {clk}]
create_generated_clock -name cut_clk_0 -source [get_ports {clk}] -combinational -divide_by 1 [get_ports {cut_clk[0]}]
set_clock_groups -name group1 -asynchronous \\
 -group [get_clocks {clk cut_clk_0}]\\
 -group [get_clocks {ssn_clk}]
set_input_delay 0.7812 -clock [get_clocks {clk}] -min -add_delay [get_ports {PADDR[2]}]
set_input_delay 4.6875 -clock [get_clocks {clk}] -max -add_delay [get_ports {PADDR[2]}]
set_input_delay 1.0000 -clock [get_clocks {ssn_clk}] -min -add_delay [get_ports {ssn_data_in[0]}]
set_input_delay 13.6250 -clock [get_clocks {ssn_clk}] -max -add_delay [get_ports {ssn_data_in[0]}]
set_input_delay 0.7812 -clock [get_clocks {cut_clk_0}] -min -add_delay [get_ports {cut_so[3]}]
set_input_delay 0.7812 -clock [get_clocks {cut_clk_1}] -min -add_delay [get_ports {cut_so[3]}]
set_input_delay 4.6875 -clock [get_clocks {cut_clk_0}] -max -add_delay [get_ports {cut_so[3]}]
set_input_delay 4.6875 -clock [get_clocks {cut_clk_1}] -max -add_delay [get_ports {cut_so[3]}]
set_input_delay 0.5000 -clock [get_clocks {clk}] -rise -min -add_delay [get_ports {rst_ack}]
set_input_delay 0.6000 -clock [get_clocks {clk}] -fall -min -add_delay [get_ports {rst_ack}]
set_input_delay 4.6875 -clock [get_clocks {clk}] -rise -max -add_delay [get_ports {rst_ack}]
set_input_delay 4.7000 -clock [get_clocks {clk}] -fall -max -add_delay [get_ports {rst_ack}]
set_output_delay -3.1250 -clock [get_clocks {cut_clk_0}] -min -add_delay [get_ports {cut_si[0]}]
set_output_delay 4.6875 -clock [get_clocks {cut_clk_0}] -max -add_delay [get_ports {cut_si[0]}]
set_output_delay -0.0000 -clock [get_clocks {ssn_clk}] -clock_fall -min -add_delay [get_ports {ssn_data_out[0]}]
set_output_delay 12.6250 -clock [get_clocks {ssn_clk}] -clock_fall -max -add_delay [get_ports {ssn_data_out[0]}]
set_output_delay -0.0000 -clock [get_clocks {ssn_clk}] -clock_fall -rise -min -add_delay [get_ports {ssn_data_out[1]}]
set_output_delay -0.0000 -clock [get_clocks {ssn_clk}] -clock_fall -fall -min -add_delay [get_ports {ssn_data_out[1]}]
set_output_delay 12.6250 -clock [get_clocks {ssn_clk}] -clock_fall -rise -max -add_delay [get_ports {ssn_data_out[1]}]
set_output_delay 12.6250 -clock [get_clocks {ssn_clk}] -clock_fall -fall -max -add_delay [get_ports {ssn_data_out[1]}]
set_output_delay 0.0000 -clock [get_clocks {clk}] -min -add_delay [get_ports {mbist_cmd_op[0]}]
set_output_delay 9.6000 -clock [get_clocks {clk}] -max -add_delay [get_ports {mbist_cmd_op[0]}]
set_false_path\\
    -from [get_ports {rst_n}]
"""

# Delays of those lines by port, kind and data edge
WRITTEN_DELAYS = {
    "PADDR[2]": {"input min": (0.7812, 0.7812), "input max": (4.6875, 4.6875)},
    "ssn_data_in[0]": {"input min": (1.0, 1.0), "input max": (13.625, 13.625)},
    "cut_so[3]": {"input min": (0.7812, 0.7812), "input max": (4.6875, 4.6875)},
    "rst_ack": {"input min": (0.5, 0.6), "input max": (4.6875, 4.7)},
    "cut_si[0]": {"output min": (-3.125, -3.125), "output max": (4.6875, 4.6875)},
    "ssn_data_out[0]": {"output min": (0.0, 0.0), "output max": (12.625, 12.625)},
    "ssn_data_out[1]": {"output min": (0.0, 0.0), "output max": (12.625, 12.625)},
    "mbist_cmd_op[0]": {"output min": (0.0, 0.0), "output max": (9.6, 9.6)},
}

# Lines that must stop the port check
UNREADABLE = [
    "set_output_delay 1.0 -clock [get_clocks {clk}] -reference_pin [get_pins {u/Q}] [get_ports {y}]",
    "set_output_delay -clock [get_clocks {clk}] -max [get_ports {y}]",
    "set_output_delay 1.0 2.0 -clock [get_clocks {clk}] -max [get_ports {y}]",
    "set_output_delay 1.0 -clock [get_clocks {clk}] -max [get_pins {u/Q}]",
    "set_output_delay 1.0 -clock [get_clocks {clk}] -max",
    "set_output_delay 1.0 -clock [get_clocks {clk}] -max [get_ports {y]",
    "set_output_delay 1.0 -clock [get_clocks {clk}] -min -max [get_ports {y}]",
    "set_output_delay 1.0 -clock [get_clocks {clk}] -rise -fall [get_ports {y}]",
    "set_output_delay 1.0 -clock [get_clocks {clk other}] -max [get_ports {y}]",
    "set_output_delay 1.0 -clock [get_clocks {clk}] -max [get_ports {y}] [get_ports {z}]",
    "set_output_delay 1.0 -clock [get_clocks {clk}] -max [get_ports {cut_clk\\[0\\]}]",
    "set_output_delay 1.0x -clock [get_clocks {clk}] -max [get_ports {y}]",
    "set_output_delay $out_max -clock [get_clocks {clk}] -max [get_ports {y}]",
    "if {1} { set_input_delay 1.0 -clock [get_clocks {clk}] [get_ports {a}] }",
]


def delays_from(tmp_path, text):
    sdc = tmp_path / "constraints.sdc"
    sdc.write_text(text)
    return pnr_report.read_port_delays(sdc)


def edges(delays, name, kind):
    found = pnr_report.delays_of(delays, name)[kind]
    return tuple(sorted(found["rise"]) + sorted(found["fall"]))


def test_written_lines(tmp_path):
    delays = delays_from(tmp_path, WRITTEN)
    print(f"read {len(delays)} ports from {WRITTEN.count(chr(10))} written lines")
    assert set(delays) == set(WRITTEN_DELAYS)
    for name, kinds in WRITTEN_DELAYS.items():
        assert set(delays[name]) == set(kinds), name
        for kind, (rise, fall) in kinds.items():
            found = pnr_report.delays_of(delays, name)[kind]
            assert set(found["rise"]) == {rise} and set(found["fall"]) == {fall}, f"{name} {kind}"


@pytest.mark.parametrize("clock_fall,edge,bound,add_delay,order",
                         list(itertools.product([False, True], [None, "rise", "fall"],
                                                [None, "min", "max"], [False, True],
                                                ["value_first", "value_last"])))
def test_every_switch_form(tmp_path, clock_fall, edge, bound, add_delay, order):
    switches = ["-clock", "[get_clocks {ssn_clk}]"]
    switches += ["-clock_fall"] * clock_fall + [f"-{edge}"] * bool(edge)
    switches += [f"-{bound}"] * bool(bound) + ["-add_delay"] * add_delay
    value = "-0.0000" if bound == "min" else "-2.5e-1"
    words = [value, *switches] if order == "value_first" else [*switches, value]
    line = " ".join(["set_output_delay", *words, "[get_ports {ssn_data_out[0] ssn_data_out[12] chan_strobe}]"])
    print(line)
    delays = delays_from(tmp_path, line + "\n")
    bounds = [bound] if bound else ["min", "max"]
    covered = [edge] if edge else ["rise", "fall"]
    for name in ("ssn_data_out[0]", "ssn_data_out[12]", "chan_strobe"):
        assert set(delays[name]) == {f"output {each}" for each in bounds}
        for each in bounds:
            assert delays[name][f"output {each}"] == {side: [float(value)] for side in covered}


def test_hand_written_shape(tmp_path):
    text = ("set_output_delay -clock ssn_clk -clock_fall -max 12.625 [get_ports {ssn_data_out[*]}]\n"
            "set_output_delay -clock ssn_clk -clock_fall -min -0.0 [get_ports {ssn_data_out[*]}]\n"
            "set_input_delay -clock clk 0.5 [get_ports rst_ack]\n")
    delays = delays_from(tmp_path, text)
    assert edges(delays, "ssn_data_out[7]", "output max") == (12.625, 12.625)
    assert edges(delays, "ssn_data_out[7]", "output min") == (0.0, 0.0)
    assert edges(delays, "rst_ack", "input min") == (0.5, 0.5)
    assert edges(delays, "rst_ack", "input max") == (0.5, 0.5)
    assert not pnr_report.delays_of(delays, "ssn_data_in[7]")


@pytest.mark.parametrize("line", UNREADABLE)
def test_unreadable_line_fails(tmp_path, line):
    print(f"expect a failure on: {line}")
    text = WRITTEN + line + "\n"
    with pytest.raises(ValueError, match="delay not understood"):
        delays_from(tmp_path, text)


def test_port_check(tmp_path):
    # Give one port a rise edge only and leave another without a minimum delay
    text = WRITTEN + ("set_output_delay 0.0 -clock [get_clocks {clk}] -rise -min [get_ports {irq}]\n"
                      "set_output_delay 4.0 -clock [get_clocks {clk}] -max [get_ports {irq}]\n"
                      "set_output_delay 4.0 -clock [get_clocks {clk}] -max [get_ports {PREADY}]\n")
    delays = delays_from(tmp_path, text)
    entries = [(name, f"{'input' if 'input min' in kinds else 'output'} arcs 3 min 0.100 max 1.000")
               for name, kinds in WRITTEN_DELAYS.items()]
    problems = []
    pnr_report.check_ports(entries, delays, [], problems)
    print(f"{len(entries)} written ports checked, problems: {problems}")
    assert problems == []

    entries += [("irq", "output arcs 1 min 0.100 max 1.000"), ("PREADY", "output arcs 1 min 0.100 max 1.000")]
    pnr_report.check_ports(entries, delays, [], problems)
    print(f"problems with irq and PREADY added: {problems}")
    assert problems == ["output port irq has no min output delay for its fall edge",
                        "output port PREADY has no min output delay"]


def test_maximum_delay_port_check(tmp_path):
    # A port under a maximum delay alone must keep no port delay and no min path
    code = [(r"mon_temp_code(\[\d+\])?", "sensor code")]
    text = WRITTEN + "set_input_delay 4.0 -clock [get_clocks {clk}] -max [get_ports {mon_temp_code[2]}]\n"
    delays = delays_from(tmp_path, text)
    entries = [("mon_temp_code[0]", "input arcs 1 min none max 15.104"),
               ("mon_temp_code[1]", "input arcs 1 min none max -0.020"),
               ("mon_temp_code[2]", "input arcs 1 min none max 15.104"),
               ("mon_temp_code[3]", "input arcs 1 min 0.100 max 15.104"),
               ("mon_temp_code[4]", "input arcs 1 min none max none"),
               ("PADDR[2]", "input arcs 3 min 0.100 max 1.000")]
    problems = []
    pnr_report.check_ports(entries, delays, [], problems, code)
    print(f"problems: {problems}")
    assert problems == ["input port mon_temp_code[1]: negative max slack -0.020 ns",
                        "port mon_temp_code[2] is timed by a maximum delay alone but has a port delay",
                        "port mon_temp_code[3] is timed by a maximum delay alone but has a min path",
                        "input port mon_temp_code[4] has no timed max path"]
