# Bideford-LBIST

Bideford-LBIST is an at-speed logic BIST and scan-compression controller written in
Verilog-2005. It loads the scan chains of a circuit under test (CUT) from a reseedable
ring-generator PRPG through a phase shifter, captures at speed in up to eight clock
domains, masks and compacts the responses into a MISR, and compares interval signatures
with golden values on chip. A safety CPU runs it over APB4. Every structural size is a
parameter, and the block ships as a large and a small build.

```
              APB4                          tester channels
               |                                 |
        +------+-------+    +-----------+        |
        | bdf_apb_slave|--->|bdf_regfile|<-- golden RAM (bdf_ram_1p)
        +--------------+    +-----+-----+        |
                                  | session fields, seeds, goldens
                            +-----+-----+
                            |  bdf_seq  |--- rst_req / rst_ack
                            +-----+-----+
                                  |
                         +--------+--------+
                         | bdf_shift_ctrl  |--- cut_se, chan_strobe
                         +---+---------+---+
                             |         |
                      +------+--+   +--+------+
                      | bdf_occ |   |bdf_prpg |<-- chan_in
                      +----+----+   +----+----+
                           |             |
                        cut_clk   bdf_phase_shifter
                                         |
                                    bdf_scan_in --> cut_si
                                                       |
                                                      CUT
                                                       |
   irq <-- bdf_regfile <-- bdf_diag <-- bdf_misr <-- bdf_compactor <-- cut_so
                                                       ^
                                                   bdf_xmask
```

## Features that work today

- APB4 register file with the full register map, a lock that refuses every write while
  a run is busy except the 32-bit ABORT key, keyed START, sticky status with interrupt,
  a golden-signature RAM arbitrated cycle by cycle, and an option for a CPU that sits
  inside the CUT.
- IEEE 1149.1 TAP with IDCODE, BYPASS and an IJTAG instruction, an IEEE 1687 network of
  seven SIBs that reaches every register window, and a bridge to the register file
  through a four-phase handshake. A TAP reset aborts a run started through the TAP.
- Session sequencer: configuration check before test entry, sessions in order,
  pattern, reseed and checkpoint counters, abort and timeout at pattern boundaries, and
  the exit through the reset handshake.
- Shift controller at clk/2, /4 and /8 with scan-enable settling, the capture window
  and the exact pattern period of the specification.
- On-chip clock control: one to four capture pulses per domain at the functional
  period, programmable start slots, domains left out of a session, mission pass-through
  through latch-based clock gates.
- Ring-generator PRPG at any width from 16 to 64 with a generated phase shifter, seed
  table with reseeding, and low-toggle fill at hold settings 1/2, 3/4, 7/8 and 15/16.
- Top-up sessions: the continuous-flow decompressor fills the ring from the tester
  channels during the capture window and injects one channel word per shift period.
- X masking by a static chain list and by a mask LFSR with its own phase shifter,
  enabled in listed X slices (and by the LFSR in top-up sessions).
- Odd-weight space compactor, MISR at any width from 16 to 64, interval signatures,
  on-chip golden compare and per-session result records.
- Test-point enables per session.

## Using it

The interface specification (`doc/interface.rst`) defines every port, register, the
pattern timeline and the reference model's rules. `doc/microarchitecture.rst` shows how
the units divide the work. `sw/bdf_lbist_regs.h` is the register header for software.

| Path | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, `bdf_lbist_small.f` and `bdf_lbist_large.f` file lists |
| `rtl/include/` | register map, encodings, polynomial and phase shifter tables with their generator |
| `rtl/tech/` | clock gate, synchronizers and RAM wrappers |
| `rtl/sva/` | bound SystemVerilog checkers and `bdf_lbist_sva.f` |
| `dv/` | reference model, CUT fixtures, unit and top-level testbenches |
| `syn/` | elaboration checks and timing constraints |

## Build and test

Run `bash .ci/run`. It creates `.venv` with the pinned Python packages of
`dv/requirements.txt` and runs `make ci`, which is `make lint`, `make elab`,
`make test` and `make mutants` (the deliberate test bugs of `doc/mutants.rst`). Verilator, slang, Yosys, Icarus Verilog and Verible must be on `PATH`.
kyupy 0.0.6 needs Python 3.12 or newer, so the script uses Python 3.12.

## Measured results

Figures for the reference configuration (64 chains of up to 128 cells, 4 channels, 32-bit
PRPG and MISR) with the reference CUT, unless the row says otherwise.

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Stuck-at coverage, 8,192 BIST patterns | at least 90% | 93.6% +- 0.5% | `make faults` |
| Transition coverage, 8,192 BIST patterns | at least 75% | 69.7% +- 0.9% (missed) | `make faults` |
| Top-up encoding, first seed solve, 1,000 cubes of 400 care bits | at least 95% | 99.8% (998 of 1,000) | `make encoding` |
| Pattern overhead beyond the longest chain, small build, DIV 2 / 4 / 8 | at most 4 shift cycles | 3.00 / 1.75 / 1.12 | `make test` (`dv/top`) |
| Launch-to-capture interval, every domain and DIV | one clk period | one clk period | `make test` (`dv/top`) |
| Mean scan-cell toggle per shift cycle, fill off / hold 1/2 / 3/4 / 7/8 / 15/16 | at most 25% with fill on | 49.0% / 26.3% / 14.4% / 8.3% / 4.9% | `make toggle` |
| Worst setup slack of clk at 64 MHz, slow corner, before placement, large / small build | no negative slack | +5.15 ns / +5.33 ns | `make synth` |
| Standard cells after synthesis, large / small build | none | 128,154 (and one SRAM macro) / 39,615 | `make synth` |

The coverage figures come from a random sample of 8,000 of the 166,973 fault sites
with 95% intervals, on three domains with three aligned capture pulses and every test
point enabled, the three chains that hold X cells being masked (4.7% of cells). The
other capture programs that `make faults` reports give lower transition coverage.

## Known issues

- Transition coverage of the reference CUT is 69.7%, below the 75% target, after two
  attempts (staggered and aligned two-pulse programs, then three aligned pulses). The
  masked chains and the rarely changing configuration registers of the CUT cost most
  of the difference. `dv/targets/test_targets.py::test_transition_coverage` records the
  miss as an expected failure.
- At low-toggle hold 1/2 the mean toggle is 26.3%, above the 25% figure. Hold 3/4, 7/8
  and 15/16 meet it.
- In top-up sessions of the small build (2 channels, 32-bit ring) the default INIT of
  16 cycles makes the capture window 16 cycles, so the pattern overhead at DIV 2 is 8
  shift cycles, over the 4-cycle figure (`make test`, `TopUpTest`). The reference
  configuration meets it (4.00, 2.00 and 1.12 shift cycles at DIV 2, 4 and 8).
- The diagnostic re-run with raw unload through the chain bypass is not built. START
  refuses mode 2 with configuration error 5, and `chan_out` is held low.
- Verilator is a two-state simulator, so the bound check that no X reaches the MISR
  cannot fire in Verilator runs. X sources in the CUT fixtures are driven with random
  values instead, so an unmasked X cell changes the signature that the model predicts.
- The TAP loads its instruction register, SIBs and segments at the rising edge of `tck`
  that leaves Update-IR or Update-DR, not at the falling edge inside the Update state as
  IEEE 1149.1 describes. A tester that follows the standard state sequence sees no
  difference.
- Only synthesis has been timed. The layout flow (`make pnr`), gate-level simulation
  and equivalence checking have not been run, and the large build's golden RAM input
  shows a hold violation of 0.14 ns before clock-tree synthesis.
- Line and branch coverage, formal proofs and their make targets are not set up yet.
- Of the 30 mutants, 22 are killed and run in `make mutants`, and two are waived as
  proved equivalent. M11, M14 and M17 (reset values of the golden and signature
  registers) survive every test, and M21, M23 and M30 have not been run to a result.
- The reference CUT's toggle harness (`dv/targets/bdf_tb_toggle.v`) repeats most of the
  top-level harness (`dv/top/bdf_tb_top.v`).
