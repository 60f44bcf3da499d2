# Bideford-LBIST

Bideford-LBIST is an at-speed logic BIST and scan-compression controller written in
Verilog-2005. It loads the scan chains of a circuit under test (CUT) from a reseedable
ring-generator PRPG through a phase shifter, captures at speed in up to eight clock
domains, masks and compacts the responses into a MISR, and compares interval signatures
with golden values on chip. A failing interval can be re-run with every captured cell
unloaded raw to the tester. The same sessions also test the CUT's embedded SRAMs at speed
and repair them with their spare rows and columns. A safety CPU runs it over APB4, and a
tester can run all of it over JTAG. Every structural size is a parameter, and the block
ships as a large and a small build.

Release 1.0 adds memory BIST and repair, packetized streaming scan and in-field test of
one domain, and shift throttling by the temperature and supply monitors has joined it
since. Every feature below is in the RTL and tested at the top level.

```
              APB4                          tester channels
               |                                 |
        +------+-------+    +-----------+        |
        | bdf_apb_slave|--->|bdf_regfile|<-- golden RAM (bdf_ram_1p)
        +--------------+    +-----+-----+        |
                                  | session fields, seeds, goldens
                            +-----+-----+      +----------------+  mbist_cmd_*, mbist_mem_sel
                            |  bdf_seq  |----->| bdf_mbist_ctrl |---------------------------+
                            +-----+-----+      +----------------+<-- mbist_chain_so        |
                                  |  rst_req / rst_ack          bdf_mbist_collar around    |
                                  |                             each SRAM, in the CUT  <---+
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
                                                       ^            |
                                                   bdf_xmask    bdf_bypass --> chan_out
```

`bdf_throttle` takes `mon_temp_code`, `mon_temp_toggle` and `mon_vdd_warn` and gives
`bdf_shift_ctrl` the level in force and `bdf_seq` the critical request.
`bdf_tap`, `bdf_ijtag` and `bdf_jtag_bridge` give the TAP the same path to `bdf_regfile`
as APB. `bdf_mbist_ctrl` reads and writes the memory result windows of `bdf_regfile` for
the result chain.

## Features

- APB4 register file with the full register map, keyed START, sticky status with
  interrupt, a golden-signature RAM arbitrated cycle by cycle and an option for a CPU that
  sits inside the CUT. While a run is busy a lock refuses every write except the 32-bit
  ABORT key. An access in flight at `rst_n` is never performed and ends with `PSLVERR` in
  the first cycle after the release.
- IEEE 1149.1 TAP with IDCODE, BYPASS and an IJTAG instruction, and an IEEE 1687 network
  of ten SIBs that reaches every register window. The instruction register, SIBs and
  segments update at the falling edge of `tck` in Update-IR and Update-DR. The bridge's
  four-phase handshake keeps each request paired with its own answer through a reset of
  either side, and returns to idle by itself from any state that a partial reset can
  leave. A TAP reset aborts a run started through the TAP.
- Session sequencer with a configuration check before test entry, sessions in order,
  pattern, reseed and checkpoint counters, abort and timeout at pattern boundaries, and
  the exit through the reset handshake. Shift controller at clk/2, /4 and /8 with
  scan-enable settling, the capture window and the exact pattern period of the
  specification.
- On-chip clock control with one to four capture pulses per domain at the functional
  period, programmable start slots, domains left out of a session, and mission
  pass-through through latch-based clock gates.
- Ring-generator PRPG at any width from 16 to 64 with a generated phase shifter, a seed
  table with reseeding, and low-toggle fill at hold settings 1/2, 3/4, 7/8 and 15/16.
- Top-up sessions, in which the continuous-flow decompressor fills the ring from the
  tester channels during the capture window and injects one channel word per shift
  period. The default INIT takes at most four shift periods.
- X masking by a static chain list and by a mask LFSR with its own phase shifter, enabled
  in listed X slices (and by the LFSR in top-up sessions). Odd-weight space compactor,
  MISR at any width from 16 to 64, interval signatures, on-chip golden compare,
  per-session result records and test-point enables per session.
- Diagnostic re-run, in which a re-run session names a BIST session and one of its
  intervals. The sequencer moves the ring generator and the toggle LFSR to the interval's
  first pattern at one step per clk cycle, then loads, captures and unloads each pattern
  raw. The chains are joined into `NUM_CHANNELS` groups through the sample and scan-in
  registers, one zero bit per hop, and shifted out on `chan_out` one bit per shift
  period, marked by `chan_strobe`.
- Memory BIST with repair. Memory sessions in the same session list (test, test with
  repair, repair load) run MATS+, March C- or March SS over any set of the four data
  backgrounds on every selected memory in parallel, one operation per `clk` cycle on a
  broadcast command bus through `MBIST_PIPE` register stages. Each memory sits in a
  `bdf_mbist_collar` (shipped with the block, placed by the integrator in the CUT) that
  forms its own data, compares, counts and logs its fails, allocates spare rows and
  columns by the specification's must-repair rule, and drives the memory's repair inputs
  from an applied repair register that only a cold reset clears. After the passes a
  result chain through the collars fills a result window per memory in the register
  file, which is also the source of a repair load. In a logic session every collar keeps
  its memory deselected and its read data at zero.
- Packetized streaming scan, in which a tester reaches the channels of every die in a
  package through one narrow bus in top-up and re-run sessions, with the pin-mode
  pattern period.
- In-field test of one domain, in which the safety CPU tests the logic of one clock domain
  while the car drives and every other domain keeps its clock, its state and its function.
- Shift throttling by the on-die temperature sensor and the supply monitor. At level 1 or
  2 every shift period of a BIST load is stretched by `GAP_1` or `GAP_2` idle cycles, at
  level 3 shifting holds with the gates closed, and a critical or stale temperature code
  aborts the run. Signatures, records and launch-to-capture intervals equal those of the
  unthrottled run, and capture windows are never stretched.

## Using it

The interface specification (`doc/interface.rst`) defines every port, register, the
pattern timeline and the reference model's rules. `doc/microarchitecture.rst` shows how
the units divide the work, and `sw/bdf_lbist_regs.h` is the register header for software.

| Path | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, the `bdf_lbist_small.f`, `bdf_lbist_large.f` and `bdf_lbist_sva.f` file lists, and `bdf_mbist_collar.f` for the collar that you place around each memory in the CUT (Memory BIST with repair in the specification gives its ports and how to connect it) |
| `rtl/include/` | register map, encodings, polynomial and phase shifter tables with their generator |
| `rtl/tech/` | clock gate, synchronizers, lockup latch and RAM wrappers |
| `rtl/sva/` | bound SystemVerilog checkers |
| `dv/` | reference model, CUT fixtures, unit and top-level testbenches, formal wrappers, coverage report, mutant table, fault-coverage flow |
| `syn/` | elaboration checks, timing constraints, flow configuration and layout checks |

## Build and test

CI runs `bash .ci/run`. The script checks the tools, creates `.venv` with the pinned
Python packages of `dv/requirements.txt`, and then runs

```
make --no-print-directory ci PYTHON=.venv/bin/python
```

which runs `make lint`, `make elab`, `make test`, `make coverage`, `make formal` and
`make mutants` in that order. Verilator, slang, Yosys, SymbiYosys (`sby`), eqy,
`yosys-abc`, Icarus Verilog and Verible must be on `PATH`. kyupy 0.0.6 needs Python 3.12
or 3.13, so the script looks for one of them. Where `ccache` is missing, the script
installs Debian's package with `apt-get`, and if that fails it says so and goes on more
slowly without a compile cache.

`make test`, `make formal` and `make mutants` run one job per core (Parallel runs in the
verification document gives the settings). `make test` runs every test of `dv` except
those marked `pytest.mark.regress`, so a new test file is in CI without further work.
`make regress` runs the whole suite, and every release must pass it in full.

Outside CI, `make synth` synthesizes and times a build before placement, `make pnr` runs
the layout, `make gate` simulates the synthesized small netlist, and `make faults`,
`make toggle`, `make encoding` and `make testability` measure the targets on the
reference CUT.

## Measured results

The figures are for the reference configuration (64 chains of up to 128 cells, 4
channels, 32-bit PRPG and MISR) with the reference CUT, unless a row says otherwise.
Results and known issues (`doc/results.rst`) gives every figure with the conditions of
its run, the regress tests, the setup of streaming scan and of a run of one domain, and
the known issues.

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Stuck-at coverage, 8,192 BIST patterns | at least 90% | 95.85% | `make faults` |
| Transition coverage, 8,192 BIST patterns | at least 75% | 79.31% | `make faults` |
| Stuck-at coverage with 506 top-up patterns added | at least 97% | 97.44% | `make faults` |
| Top-up encoding, first seed solve | at least 95% | 99.8% | `make encoding` |
| Pattern overhead beyond the longest chain, small build, DIV 2 / 4 / 8 | at most 4 shift cycles | 3.00 / 1.75 / 1.12, and 4.00 / 4.00 / 2.00 in top-up sessions | `make test` |
| Launch-to-capture interval, every domain and DIV | one clk period | one clk period | `make test` |
| Mean scan-cell toggle per shift cycle, hold 1/2 / 3/4 / 7/8 / 15/16 | at most 25% with fill on | 26.9% (missed) / 15.4% / 9.3% / 5.6% | `make toggle` |
| Mean scan-cell toggle per clk cycle at throttle level 0 / 1 / 2 / 3 (held), hold 15/16, `GAP_1` 2, `GAP_2` 6 | none | 2.75% / 1.39% / 0.70% / 0.00% | `make toggle` |
| RTL line / branch coverage, every build merged | at least 90% | 99.8% / 99.6% | `make coverage` |
| Cover points of the test plan | every point hit | 184 of 184 | `make coverage` |
| Formal proofs at small sizes | every proof passes | 21 of 21 | `make formal` |
| Mutants, 70 drawn and one chosen | killed or proved equivalent, at most two waived | 58 drawn and the chosen row killed, 8 proved equivalent, 2 waived, M51 and M66 survived (missed) | `make mutants` |
| Worst setup slack of clk at 64 MHz before placement, large / small build | no negative slack | +2.04 ns / +2.04 ns | `make synth` |
| Worst setup / hold slack after routing, small build / large build at reduced sizes, RTL of commit 8afd53b | no negative slack | +0.46 / +0.19 ns and +1.01 / +0.15 ns | `make pnr`, `make pnr PNR_BUILD=reduced` |
| `.ci/run` on eight idle cores / two cores | half an hour / 90 minutes | 30 min 41 s (missed) / 64 min 34 s | `.ci/run` |
