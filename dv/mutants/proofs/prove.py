#!/usr/bin/env python3
"""Mutant equivalence proofs"""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from run import REPO_ROOT, TABLE, locate, read_csv  # noqa: E402

TOP = "bdf_lbist_top"
FILELIST = "rtl/bdf_lbist_small.f"
UNITS = (
    "bdf_tap", "bdf_ijtag", "bdf_jtag_bridge", "bdf_apb_slave", "bdf_regfile", "bdf_seq",
    "bdf_shift_ctrl", "bdf_occ", "bdf_tp_ctrl", "bdf_prpg", "bdf_phase_shifter", "bdf_scan_in",
    "bdf_xmask", "bdf_compactor", "bdf_misr", "bdf_diag", "bdf_bypass", "bdf_mbist_ctrl",
    "bdf_ssn",
)

# The golden RAM is not reset. Cutting it out makes its read data one input shared by both
# copies, and its enable, address and write data outputs that must agree, so the proof
# holds for every RAM content.
ALWAYS_CUT = ("bdf_ram_1p",)

# Wall-clock limits in seconds, for the solver and for the whole eqy run
SOLVER_TIMEOUT = 1200
EQY_TIMEOUT = 1500

# Merge equal registers with ABC scorr first, so PDR only has to prove what is left, with
# no depth bound. A row that must differ uses the smtbmc base case, which finds the
# difference without a reduction of the miter.
STRATEGIES = {
    "equivalent": ("use sby", "xprop off", f"timeout {SOLVER_TIMEOUT}",
                   "engine abc scorr -F 3; pdr"),
    "differs": ("use sby", "xprop off", "depth 12", f"timeout {SOLVER_TIMEOUT}",
                "engine smtbmc yices"),
}

# eqy status of the one partition for each expectation
STATUS = {"PASS": "equivalent", "FAIL": "differs"}


@dataclass(frozen=True)
class Proof:
    keep: tuple
    nomatch: tuple
    expect: str = "equivalent"
    cut: tuple = ()
    options: tuple = ()
    sweep: bool = True


# The register file rows need only its golden port
REGFILE_TABLES = ("bdf_regfile_sessions", "bdf_regfile_tables", "bdf_regfile_results",
                  "bdf_regfile_mem")

# Units kept around each row, every other unit of the small build is cut at its ports, and
# so are the parts of a kept unit named in cut.
# nomatch names the flattened nets that the fault changes. They are left out of the
# matching, so the proof only asks that they never reach a port. M06 is a killed row and
# checks that the flow finds a real difference. M14 survives without being equivalent,
# and its entry shows the difference. The stream rows keep bdf_ssn with both clocks free
# (multiclock), because the node has falling-edge flops on ssn_clk, and killed M42 shows
# that this setting still finds a difference.
# sweep False leaves out scorr. A fault register that differs in reachable states breaks
# the induction of every register pair that reads it, so scorr merges almost nothing
# there and only costs time.
# M09 keeps bdf_mbist_ctrl, which reads seq_mb_abort. bdf_prpg stays cut because no kept
# unit reads it, and so does the configuration check, whose outputs only end the check
# state and pick the first session.
PROOFS = {
    "M01": Proof(("bdf_seq",), ("u_seq.timeout_units_q",)),
    "M06": Proof(("bdf_seq",), ("u_seq.tp_load_q",), expect="differs"),
    "M09": Proof(("bdf_seq", "bdf_shift_ctrl", "bdf_mbist_ctrl"),
                 ("u_seq.abort_pending_q", "seq_stop", "u_seq.seq_stop", "u_shift_ctrl.seq_stop",
                  "seq_mb_abort", "u_seq.seq_mb_abort", "u_mbist_ctrl.seq_mb_abort"),
                 cut=("bdf_seq_check",), sweep=False),
    "M11": Proof(("bdf_regfile",), ("u_regfile.u_golden.high_q",), cut=REGFILE_TABLES),
    "M14": Proof(("bdf_regfile", "bdf_diag"), ("u_diag.diag_fetch_s1",), expect="differs",
                 cut=REGFILE_TABLES),
    "M17": Proof(("bdf_regfile", "bdf_seq", "bdf_shift_ctrl", "bdf_diag"),
                 ("u_diag.diag_golden_q",), cut=REGFILE_TABLES),
    "M21": Proof(("bdf_regfile",), ("u_regfile.u_golden.placed_data",), cut=REGFILE_TABLES),
    "M30": Proof(("bdf_shift_ctrl", "bdf_diag"), ("u_diag.diag_golden_q",)),
    "M42": Proof(("bdf_ssn",), ("u_ssn.u_node.node_packet_end",), expect="differs",
                 options=("multiclock on",)),
    "M45": Proof(("bdf_ssn",), ("u_ssn.u_node.node_out_part_q", "u_ssn.u_node.out_part",
                                "u_ssn.u_node.out_bits"), options=("multiclock on",)),
    "M48": Proof(("bdf_ssn",), ("u_ssn.u_rx_fifo.rd_data_q", "u_ssn.u_rx_fifo.rd_data",
                                "u_ssn.rx_data", "u_ssn.u_link.rx_data",
                                "u_ssn.u_tx_fifo.rd_data_q", "u_ssn.u_tx_fifo.rd_data",
                                "u_ssn.tx_word", "u_ssn.u_node.tx_word"),
                 options=("multiclock on",)),
    "M51": Proof(("bdf_seq",), ("u_seq.stream_q", "u_seq.entry_due", "u_seq.abort_stream",
                                "u_seq.u_check.check_stream", "u_seq.u_check.global_code")),
    "M56": Proof(("bdf_seq",), ("u_seq.u_check.packet_bits_q", "u_seq.u_check.field_over",
                                "u_seq.u_check.global_code")),
    "M58": Proof(("bdf_xmask", "bdf_compactor"),
                 ("u_xmask.xmask_bits_q", "u_xmask.xmask_bits", "xmask_bits",
                  "u_compactor.xmask_bits", "u_compactor.cmp_masked",
                  "u_compactor.cmp_column_xor")),
}


# Proofs that start first, longest first, because M30 alone takes most of a two-core run
START_FIRST = ("M30", "M56", "M01", "M51")


def progress(message):
    print(f"[proofs] {message}", flush=True)


def copy_sources(row, folder, mutate):
    """Copy rtl/ into folder and apply the row there when mutate is set."""
    shutil.rmtree(folder, ignore_errors=True)
    shutil.copytree(REPO_ROOT / "rtl", folder / "rtl")

    # Point the file lists at the copy, because eqy runs Yosys in its own folder
    for filelist in (folder / "rtl").glob("*.f"):
        filelist.write_text(re.sub(r"(?<![\w/])rtl/", f"{folder}/rtl/", filelist.read_text()))
    if not mutate:
        return True
    target = folder / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return False
    start = lines[index].index(row["old"])
    lines[index] = lines[index][:start] + row["new"] + lines[index][start + len(row["old"]):]
    target.write_text("".join(lines))
    return True


def read_script(side, proof):
    cut = [unit for unit in UNITS if unit not in proof.keep] + list(proof.cut) + list(ALWAYS_CUT)
    blackboxes = " ".join(f"--blackboxed-module {unit}" for unit in cut)

    # Tie undriven bits low in both copies, so they never differ by themselves. Three
    # cycles of reset give the initial state, and rst_n is free from then on. The stream
    # pass-through flops have no reset, so they start at zero in both copies, because
    # free initial values would differ between the copies at ssn_data_out.
    # Fill indexed part-selects with zero instead of x, because the AIGER writer refuses x
    # bits. The index arithmetic is 32 bits wide, so the x fill stays in the logic even
    # where every index the registers can hold is in range, as in bdf_mbist_ctrl.
    return f"""
read_slang --top {TOP} --ignore-assertions {blackboxes} -f {side}/{FILELIST}
hierarchy -top {TOP}
proc
chtype -map $shiftx $shift t:$shiftx
expose -evert {TOP}/t:bdf_*
opt_clean
setundef -undriven -zero
sim -clock clk -resetn rst_n -rstlen 3 -n 3 -w {TOP}
setundef -zero -init
"""


def eqy_config(folder, proof):
    nomatch = "\n".join(f"gold-nomatch {net}\ngate-nomatch {net}" for net in proof.nomatch)
    strategy = STRATEGIES[proof.expect]
    if not proof.sweep:
        strategy = tuple("engine abc pdr" if line.startswith("engine abc") else line
                         for line in strategy)
    options = tuple(f"option {line}" for line in proof.options)
    strategy = "\n".join(strategy + options)

    # One partition holds both copies, so an unmatched register sits with every reader
    return f"""[gold]
{read_script(folder / "gold", proof)}
[gate]
{read_script(folder / "gate", proof)}
[match {TOP}]
{nomatch}

[partition {TOP}]
name miter *

[strategy {proof.expect}]
{strategy}
"""


def check_nomatch(workdir, proof):
    """Names of nomatch nets that the designs do not contain."""
    names = set()
    for side, ids in (("gold", "gold.ids"), ("gate", "gate_recoded.ids")):
        for line in (workdir / ids).read_text().splitlines():
            fields = line.split()
            if len(fields) > 1 and fields[0] == TOP:
                names.add((side, fields[1]))
    return [net for net in proof.nomatch
            if ("gold", net) not in names or ("gate", net) not in names]


def prove(row, proof, root):
    folder = root / row["id"]
    started = time.monotonic()
    progress(f"{row['id']} {row['unit']}: keep {', '.join(proof.keep)}, expect {proof.expect}")

    # Copy the original and the mutant
    folder.mkdir(parents=True, exist_ok=True)
    copy_sources(row, folder / "gold", mutate=False)
    if not copy_sources(row, folder / "gate", mutate=True):
        return "line gone", "old text not found near its line", time.monotonic() - started

    # Run eqy on the one partition
    config = folder / f"{row['id']}.eqy"
    config.write_text(eqy_config(folder, proof))
    workdir = folder / "eqy"
    environment = dict(os.environ, TMPDIR="/tmp")
    with (folder / "eqy.log").open("w") as log:
        try:
            subprocess.run(["eqy", "-f", "-j", "1", "-d", str(workdir), str(config)],
                           cwd=folder, stdout=log, stderr=subprocess.STDOUT, env=environment,
                           timeout=EQY_TIMEOUT)
        except subprocess.TimeoutExpired:
            return "time-out", f"no result after {EQY_TIMEOUT} s", time.monotonic() - started
    seconds = time.monotonic() - started

    # Read the status of the one partition, because eqy reports a time-out as FAIL too
    statuses = [path.read_text().strip() for path in workdir.glob("strategies/*/*/status")]
    status = statuses[0] if len(statuses) == 1 else "ERROR"

    # Drop the solver models, about 100 MB a proof, once the status is read
    for model in workdir.glob("strategies/*/*/*/model"):
        shutil.rmtree(model, ignore_errors=True)
    partitions = (workdir / "partition.list").read_text().splitlines() \
        if (workdir / "partition.list").exists() else []
    if (workdir / "gold.ids").exists():
        missing = check_nomatch(workdir, proof)
        if missing:
            return "error", f"no net {', '.join(missing)}", seconds
    if len(partitions) != 1:
        return "error", f"{len(partitions)} partitions instead of one", seconds
    verdict = STATUS.get(status, "undecided" if status in ("UNKNOWN", "TIMEOUT") else "error")
    progress(f"{row['id']} {verdict} ({status}), {seconds:.0f} s")
    return verdict, f"eqy {status}, see {folder / 'eqy.log'}", seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="rows to prove, every listed row by default")
    parser.add_argument("-j", "--jobs", type=int, default=len(os.sched_getaffinity(0)),
                        help="proofs run in parallel")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_csv(TABLE)}
    missing = [row_id for row_id, row in rows.items()
               if row["status"] == "equivalent" and (row_id not in PROOFS or
                                                     PROOFS[row_id].expect != "equivalent")]
    if missing:
        sys.exit(f"[proofs] no equivalence proof for {', '.join(missing)}")

    # Prove the equivalent rows and show the differences by default
    ids = args.ids or [row_id for row_id, proof in PROOFS.items()
                       if proof.expect == "differs" or rows[row_id]["status"] == "equivalent"]
    unknown = [row_id for row_id in ids if row_id not in PROOFS or row_id not in rows]
    if unknown:
        sys.exit(f"[proofs] no proof for {', '.join(unknown)}")
    if shutil.which("eqy") is None:
        sys.exit("[proofs] eqy is not on PATH")

    root = Path(os.environ.get("BDF_BUILD_DIR", REPO_ROOT / "build")).resolve() / "mutants" / \
        "proofs"
    started = time.monotonic()
    order = sorted(ids, key=lambda row_id: START_FIRST.index(row_id)
                   if row_id in START_FIRST else len(START_FIRST))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        done = pool.map(lambda row_id: (row_id, *prove(rows[row_id], PROOFS[row_id], root)),
                        order)
        results = sorted(done, key=lambda result: ids.index(result[0]))

    # Print the summary
    failed = 0
    print(f"\n{'id':4} {'expected':10} {'result':10} {'time':>6}  detail")
    for row_id, verdict, detail, seconds in results:
        if verdict != PROOFS[row_id].expect:
            failed += 1
        print(f"{row_id:4} {PROOFS[row_id].expect:10} {verdict:10} {seconds:5.0f}s  {detail}")
    print(f"\n[proofs] {len(results) - failed} of {len(results)} as expected, "
          f"{time.monotonic() - started:.0f} s")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
