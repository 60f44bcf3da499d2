# Bideford-LBIST

Bideford-LBIST is an at-speed logic BIST and scan-compression controller written in
Verilog-2005. It loads the scan chains of a circuit under test (CUT) from a reseedable
ring-generator PRPG through a phase shifter, captures at speed in up to eight clock
domains, masks and compacts the responses into a MISR, and compares interval signatures
with golden values on chip. A failing interval can be re-run with every captured cell
unloaded raw to the tester. The same sessions also test the CUT's embedded SRAMs at speed
and repair them with their spare rows and columns. A safety CPU runs it over APB4, and a
tester can run all of it over JTAG. Every structural size is a parameter, and the block ships as a large and a
small build.

This is release 1.0 with memory BIST and repair, packetized streaming scan and in-field
test of one domain added. Every feature below is in the RTL
and tested at the top level, and the known issues at the end list every target that is
missed and every limit that is known, including what the layout and timing runs of the
memory BIST do and do not show.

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

`bdf_tap`, `bdf_ijtag` and `bdf_jtag_bridge` give the TAP the same path to
`bdf_regfile` as APB. `bdf_mbist_ctrl` reads and writes the memory result windows of
`bdf_regfile` for the result chain.

## Features that work today

- APB4 register file with the full register map, a lock that refuses every write while
  a run is busy except the 32-bit ABORT key, keyed START, sticky status with interrupt,
  a golden-signature RAM arbitrated cycle by cycle, and an option for a CPU that sits
  inside the CUT. An access in flight at `rst_n` is never performed and ends with
  `PSLVERR` in the first cycle after the release.
- IEEE 1149.1 TAP with IDCODE, BYPASS and an IJTAG instruction, whose instruction
  register, SIBs and segments update at the falling edge of `tck` in Update-IR and
  Update-DR, an IEEE 1687 network of eight SIBs that reaches every register window, and a
  bridge to the register file through a four-phase handshake that keeps each request
  paired with its own answer through a reset of either side, and returns to idle by
  itself from any state that a partial reset can leave. A TAP reset aborts a run started
  through the TAP.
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
  channels during the capture window and injects one channel word per shift period. The
  default INIT takes at most four shift periods.
- X masking by a static chain list and by a mask LFSR with its own phase shifter,
  enabled in listed X slices (and by the LFSR in top-up sessions).
- Odd-weight space compactor, MISR at any width from 16 to 64, interval signatures,
  on-chip golden compare and per-session result records.
- Test-point enables per session.
- Diagnostic re-run: a re-run session names a BIST session and one of its intervals.
  The sequencer moves the ring generator and the toggle LFSR to the interval's first
  pattern at one step per clk cycle, then loads, captures and unloads each pattern raw.
  The chains are joined into `NUM_CHANNELS` groups through the sample and scan-in
  registers, one zero bit per hop, and shifted out on `chan_out` one bit per shift
  period, marked by `chan_strobe`.
- Memory BIST with repair: memory sessions in the same session list (test, test with
  repair, repair load) run MATS+, March C- or March SS over any set of the four data
  backgrounds on every selected memory in parallel, one operation per `clk` cycle on a
  broadcast command bus through `MBIST_PIPE` register stages. Each memory sits in a
  `bdf_mbist_collar` (shipped with the block, placed by the integrator in the CUT) that
  forms its own data, compares, counts and logs its fails, allocates spare rows and
  columns by the specification's must-repair rule, and drives the memory's repair inputs
  from an applied repair register that only a cold reset clears. After the passes a
  result chain through the collars fills a result window per memory in the register
  file, which is also the source of a repair load. In a logic session every collar
  keeps its memory deselected and its read data at zero.

## Streaming scan

In stream mode a tester reaches the channels of every die in a package through one
narrow bus instead of `chan_in` and `chan_out`. The bus (`ssn_data_in` and
`ssn_data_out`, `SSN_WIDTH` lanes, 8 in both builds) runs through one `bdf_ssn_node` per
die in series, clocked by `ssn_clk` at 64 MHz from the same reference as `clk`. It carries
back-to-back packets of `PACKET_CYCLES` bus cycles, and each die owns a field of every
packet at its `FIELD_OFFSET`: an in part with a valid bit and one channel word for the
receive FIFO, and an out part that returns one raw unload word from the transmit FIFO.
Top-up and diagnostic re-run sessions use the bus, while BIST and memory sessions run as
before. A run that the configuration check accepts keeps the pin-mode pattern period and
every capture edge. Pin mode is the reset value, and `ssn_clk` may stay stopped in pin
mode.

| Register | Address | Contents |
| --- | --- | --- |
| `STREAM_CTRL` | 0x7000 | channel source (pins or stream), node enable |
| `STREAM_NODE` | 0x7004 | receive and transmit enables, `PACKET_CYCLES` - 1, `FIELD_OFFSET`, writable only while the node is disabled |
| `STREAM_STATUS` | 0x7008 | overrun, in step, node enabled on the `ssn_clk` side |
| `STREAM_RX_COUNT` | 0x700C | words taken from the receive FIFO since START |
| `STREAM_TX_COUNT` | 0x7010 | words put into the transmit FIFO since START |

START refuses a top-up session whose words do not fit the bus by the bandwidth rule of
the specification. The table gives the smallest `PACKET_CYCLES` that holds the in parts
at 8 lanes, with one die on the bus and with a large and a small die sharing it (17 and
3 bits), and whether the rule then accepts a top-up session. The figures were computed
from the formula of the rule, not from a simulation, with the default `INIT`, `SE_PRE` and
`SE_POST` at their reset value of 1 and one capture slot. The verdicts do not change with
more capture slots.

| Build | Dies on the bus | `DIV` | `INIT_eff` | Smallest `PACKET_CYCLES` | Accepted |
| --- | --- | --- | --- | --- | --- |
| large | one | 2 | 4 | 3 | no, `PACKET_CYCLES` above `DIV` |
| large | one | 4 | 4 | 3 | yes |
| large | one | 8 | 4 | 3 | yes |
| small | one | 2 | 8 | 1 | yes |
| small | one | 4 | 16 | 1 | yes |
| small | one | 8 | 16 | 1 | yes |
| large and small | two | 2 | 4 and 8 | 3 | no, for both dies |
| large and small | two | 4 | 4 and 16 | 3 | yes |
| large and small | two | 8 | 4 and 16 | 3 | yes |

At `DIV` 2 a large die is accepted with `PACKET_CYCLES` 2 (at least 9 lanes) only when
its capture window is at least 12 cycles long, and otherwise needs `PACKET_CYCLES` 1
(at least 17 lanes).

## In-field test of one domain

While the car drives, the safety CPU can test the logic of one clock domain while every
other domain keeps its clock, its state and its function. Set the scope bit and the domain
`D` in `RUN_CFG` (bit 8 and bits 14:12) and start as usual. The block isolates `D`,
stops its clock two cycles later, runs the BIST sessions of the list with only `D`'s
clock, scan enable and chains taking part, and hands `D` back through a reset of `D`
alone. A whole-chip run, the reset value of the scope bit, is unchanged.

| Port | Width | Meaning |
| --- | --- | --- |
| `cut_domain_test` | `NUM_DOMAINS` | test mode per domain, equal to `cut_test_mode` on every bit in a whole-chip run, only bit `D` in a run of `D` |
| `cut_iso` | `NUM_DOMAINS` | isolation of `D` from the rest of the chip, high only in a run of `D` |
| `rst_domains` | `NUM_DOMAINS` | domains that `rst_req` asks the reset controller to reset, all ones except in a run of `D` |

Four packed parameters describe the CUT: `CHAIN_DOMAIN` (domain of each chain),
`TP_CTRL_DOMAIN` and `TP_OBS_DOMAIN` (domain of each test point enable) and
`DOMAIN_CHAIN_LEN` (longest chain of each domain). A run of `D` loads
`DOMAIN_CHAIN_LEN[D]` shift periods per pattern and masks every chain of another domain
before the compactor. START refuses a run of one domain with configuration codes 25 to
28 when `D` is not below `NUM_DOMAINS`, when a session is not a BIST session, when a
session's domain set is not exactly `D`, or when a session enables a test point of
another domain. If the reset controller does not answer within the handshake timeout,
the ABORT key retries the reset request, in either scope.

The CUT must meet these rules (In-field test of one domain in the specification gives
them in full):

- Isolation cells under `cut_iso[d]` hold every signal entering domain `d` at a fixed
  value and every signal leaving it at its value under `d`'s functional reset.
- `cut_domain_test[d]` replaces `cut_test_mode` wherever a domain's own logic is
  concerned (X blocking, functional reset held off), and each memory collar takes its
  `test_en` from `cut_domain_test` of its memory's domain.
- The reset controller resets exactly the domains in `rst_domains` and keeps the others
  running.
- `cut_iso` is a single-cycle path: the block drives it within 6.0 ns of the `clk` edge,
  and the clamps, wiring and capturing flop get the remaining 9.6 ns.
- The APB master must not sit in the domain under test.

## Using it

The interface specification (`doc/interface.rst`) defines every port, register, the
pattern timeline and the reference model's rules. `doc/microarchitecture.rst` shows how
the units divide the work. `sw/bdf_lbist_regs.h` is the register header for software.

| Path | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, `bdf_lbist_small.f` and `bdf_lbist_large.f` file lists, and `bdf_mbist_collar.f` for the collar that you place around each memory in the CUT (Memory BIST with repair in the specification gives its ports and how to connect it) |
| `rtl/include/` | register map, encodings, polynomial and phase shifter tables with their generator |
| `rtl/tech/` | clock gate, synchronizers, lockup latch and RAM wrappers |
| `rtl/sva/` | bound SystemVerilog checkers and `bdf_lbist_sva.f` |
| `dv/` | reference model, CUT fixtures, unit and top-level testbenches, formal wrappers, coverage report, mutant table, fault-coverage flow |
| `syn/` | elaboration checks, timing constraints, flow configuration and layout checks |

## Build and test

Run `bash .ci/run`. It creates `.venv` with the pinned Python packages of
`dv/requirements.txt` and runs `make ci`. Verilator, slang, Yosys, SymbiYosys (`sby`),
eqy, `yosys-abc`, Icarus Verilog and Verible must be on `PATH`. kyupy 0.0.6 needs
Python 3.12 or newer, so the script uses Python 3.12. Where `ccache` is missing, the
script installs Debian's `ccache` package with `apt-get`. If that install fails, the run
goes on without a compile cache and says so, and it then takes longer.

The C++ that Verilator writes is compiled through `ccache` whenever it is on `PATH`. The
cache is kept in `$BDF_BUILD_DIR/ccache`, so it works with an empty `HOME`, and
`BDF_CCACHE=0` turns it off. `make test` and `make mutants` print the hits and misses of
their compiles when they finish. The cache pays off most in `make mutants`, because a
mutant changes only a few of the C++ files of its model. `dv/mutants/run.py` therefore
starts the first row of every test first, longest kind of test first (stream, other top
level, unit), and lets a later row of the same test start only once the first row has
built its model. Each mutant simulation also stops at its first failed cocotb test
(`COCOTB_MAX_FAILURES=1`), because one failure decides the kill. In `make test` the hits
come from the Verilator runtime files, which every build compiles again.

Each Verilator model is cut down to its executable once it is built, and a mutant's
models are deleted once its row has a verdict, so that `.ci/run` fits a small disk.
`.ci/run` prints the free disk space before `make ci` and the size of `build` after it.

`make test`, `make formal` and `make mutants` run one job per core that `nproc` reports.
`JOBS` sets another number for all three, and `TEST_JOBS`, `FORMAL_JOBS`, `MUTANT_JOBS` and
`MUTANT_PROOF_JOBS` set one each. The tests run on pytest-xdist workers, and each simulator
build is compiled once for every test that uses it (Parallel runs in the verification
document).

`make test` runs every test of `dv` except the few that are marked `regress`, and
`make regress` runs the whole suite, those included. Every release must pass
`make regress` in full. A test runs in `make test` unless it carries
`pytest.mark.regress`, so a new test file is in CI without further work. The regress
tests are these:

| Test | Why it is left out of `make test` |
| --- | --- |
| `large` and `reference_long` groups of `dv/top/test_top.py` | the large build's compile, and a run of 256 patterns on the reference CUT (`LongRunTest`) |
| `large_repair` group of `dv/top/test_mbist.py` | about 17 min of memory BIST on the `rerun_large` build |
| `rerun_large` group of `dv/top/test_rerun.py` | the `rerun_large` compile |
| `large_domains` and `large_runs` groups of `dv/top/test_domain.py` | a compile of over 10 CPU minutes each (`large_domains`, `large`) |
| `small_second_seed` group of `dv/top/test_top.py`, `test_bdf_seq_second_seed` | each runs tests of `make test` again on the same build at another initial-state seed, where every group of `make test` already starts from a state of its own |
| `wide`, `wide_timing`, `middle`, `narrow_ring` and `long_chains` groups of `dv/top/test_top.py` and `dv/top/test_mbist.py` | the sweep builds' compiles (the `wide` build's is the longest of the suite), where `two_cells` keeps the small end of every range in CI and `eight_domains_timing` runs `TimingTest` over eight domains |
| `small_pipe2_pass_length` and `rerun_odd_groups` groups of `dv/top/test_mbist.py`, `rerun_odd_groups` group of `dv/top/test_rerun.py` | a build compiled for these groups alone, repeating `PassLengthTest` at `MBIST_PIPE` 2 and the re-run checks with an X cell |
| `stream_small8`, `stream_narrow` and `stream_narrow_raw` groups of `dv/top/test_stream.py` | the stream tests again at 8 lanes (which `stream_mixed` runs in CI) and at one lane |
| `tap_windows` group of `dv/top/test_mbist_resets.py`, `small_bridge_retry` group of `dv/top/test_domain.py`, collar configuration `s4c2` of `dv/units/mbist_collar` | each repeats a test of `make test` through another path or at a larger size |

The `reference_cut` build of `reference_long` is compiled in `make test` as well, for
the runs of one domain and the mission twin. `make coverage` reads only the data that
`make test` writes, and every mutant row's test runs in `make test`.

Each build and simulation writes its wall-clock and CPU time to
`$BDF_BUILD_DIR/sim/times.log`. The times below come from clean clones run with an empty
`HOME` and an empty compile cache on one eight-core machine. The two-core column is this
tree: `.ci/run` pinned to cores 0 and 1 with `taskset`, beside `make regress` pinned to
the other six cores. The eight-core column is `.ci/run` alone on the idle machine, on the
tree before the groups of the last four rows of the table above moved to `make regress`,
and it has not been timed on this tree.

| Target | What it runs | Two cores | Eight cores, idle |
| --- | --- | --- | --- |
| `make lint`, `make elab` | Verilator `-Wall` and slang on both builds and the collar, and Yosys elaboration of both builds | about 2 min with the creation of `.venv` | under 2 min with the creation of `.venv` |
| `make test` | 742 model, table, fixture, unit and top-level tests with coverage counters | 60 min 36 s | 34 min 58 s (764 tests) |
| `make coverage` | line, branch and cover point report of the `make test` data (`dv/cover`) | under 1 min | under 1 min |
| `make formal` | 16 SymbiYosys proofs of `dv/formal` | about 6 min | about 6 min |
| `make mutants` | the 49 `ci` rows and the chosen row against their tests, and the eqy proofs of the 9 equivalent rows and 3 rows that must differ (`doc/mutants.rst`) | 10 min 39 s for the rows and 8 min 28 s for the proofs | 4 min 57 s for the rows and 7 min 58 s for the proofs |
| `.ci/run` | all of the above | 87 min 35 s | 55 min 53 s |
| `make regress` | every test of `make test` and the 32 regress tests | 774 passed in 49 min 42 s on the six other cores | not run |

The two-core run's `build` folder reached 1.4 GB, and `.venv` takes 0.4 GB more.

Outside CI, `make synth` synthesizes and times a build before placement, `make pnr`
runs the layout (107 min for the small build and 70 min for the reduced large build,
each on six threads), `make gate` simulates the synthesized small netlist, and `make faults`,
`make toggle`, `make encoding` and `make testability` measure the targets on the
reference CUT.

## Measured results

Figures for the reference configuration (64 chains of up to 128 cells, 4 channels, 32-bit
PRPG and MISR) with the reference CUT, unless the row says otherwise.

| Figure | Target | Result | Measured by |
| --- | --- | --- | --- |
| Stuck-at coverage, 8,192 BIST patterns, all 354,414 faults | at least 90% | 95.85% | `make faults` |
| Transition coverage, 8,192 BIST patterns, all faults | at least 75% | 79.31% | `make faults` |
| Stuck-at coverage with 506 top-up patterns added, all faults | at least 97% | 97.44% | `make faults` |
| Stuck-at / transition coverage of each domain's own logic in a run of that domain, 8,192 BIST patterns at `L_D` shift periods, the other domains' cells at X (domain 0 / 1 / 2) | none | 80.64% / 97.21% / 95.85% stuck-at, 23.42% / 74.93% / 72.50% transition | `make faults FAULTS_OPTIONS=--domains` |
| Top-up patterns run through the RTL from `chan_in`, sample of 6 | signatures equal to the model | every signature, care bit and unload bit equal | `make faults` |
| Top-up encoding, first seed solve, 1,000 cubes of 400 care bits | at least 95% | 99.8% (998 of 1,000) | `make encoding` |
| Top-up encoding on the small build (32 chains of 256 cells, 2 channels), default INIT at DIV 2 (8 cycles), first seed solve, 1,000 cubes of 400 care bits | none | 92.8% (928 of 1,000) | `make encoding ENCODING_OPTIONS="--build small"` |
| Pattern overhead beyond the longest chain, small build, DIV 2 / 4 / 8 | at most 4 shift cycles | 3.00 / 1.75 / 1.12 | `make test` (`dv/top`) |
| Pattern overhead in top-up sessions at the default INIT, small build, DIV 2 / 4 / 8 | at most 4 shift cycles | 4.00 / 4.00 / 2.00 (INIT 8 / 16 / 16) | `make test` (`dv/top`, `TopUpTest`) |
| Launch-to-capture interval, every domain and DIV | one clk period | one clk period | `make test` (`dv/top`) |
| Mean scan-cell toggle per shift cycle, fill off / hold 1/2 / 3/4 / 7/8 / 15/16 | at most 25% with fill on | 48.8% / 26.9% / 15.4% / 9.3% / 5.6% | `make toggle` |
| Interval signatures equal to the model, 256 patterns in two sessions (reseed 32, checkpoint 64) / large build, 16 patterns | every interval | 4 of 4 / 4 of 4 | `make regress` (`LongRunTest`) |
| X or Z at the MISR in Icarus with the X sources driven X, one BIST and one top-up session | none | none in 896 MISR updates | `make test` (`FourStateTest`) |
| Diagnostic re-runs with one stuck CUT cell, small, reduced large and sweep builds | every raw bit as the model predicts, planted cell among the failing cells | met in 19 re-runs, about 123,000 raw bits | `make regress` (`dv/top/test_rerun.py`) |
| RTL line / branch coverage, every build merged | at least 90% | 100.0% (515 of 515) / 99.5% (728 of 732), and 100.0% / 99.5% (724 of 728) for the small builds alone | `make coverage` |
| Cover points of the test plan, memory BIST, streaming and the run of one domain included | every point hit | 168 of 168 | `make coverage` |
| Formal proofs at small sizes | every proof passes | 16 of 16 | `make formal` |
| Bridge handshake back to idle from any flop values, both resets high, register file answering within 8 clk edges | no hang | within 21 rounds of at most one tck and one clk period (1.64 us at the nominal clocks) | `make formal` (`bridge_settle`) |
| Register file answer to a bridge access, with any APB traffic and golden prefetches at least 5 cycles apart | within 8 clk edges, as `bridge_settle` assumes | proved (7 edges is the exact bound) | `make formal` (`regfile_answer`) |
| Mutants, 60 drawn one-line faults (10 in the memory BIST units, 10 in the streaming units, 10 in the units of the run of one domain) and one chosen exit-order fault (deliberate test bugs, applied to copies) | killed or proved equivalent, at most two waived | 49 drawn rows and the chosen row killed, 9 proved equivalent by eqy, M09 and M17 waived | `make mutants` |
| Worst setup slack of clk at 64 MHz, slow corner, before placement, large / small build | no negative slack | +2.04 ns / +2.04 ns (`mbist_chain_so` into the block), register to register +4.12 ns / +6.37 ns | `make synth` |
| Worst setup (slow) / hold (fast) slack of the CUT scan ports against the gated domain clocks (`cut_clk` path groups), large build, before placement | no negative slack | +10.59 ns / +12.34 ns | `make synth SYNTH_BUILD=large` |
| Worst setup (slow) / hold (fast) slack of the CUT scan ports against the gated domain clocks, small build, before placement | no negative slack | +10.55 ns / +12.23 ns | `make synth SYNTH_BUILD=small` |
| Standard cells after synthesis, large / small build | none | 196,633 (and one SRAM macro) / 86,403, of which 108,480 / 45,136 are buffers | `make synth` |
| Stream ports before placement, both builds, worst setup (slow) / hold (fast) slack of the `ssn_clk` group (`ssn_data_in` setup, `ssn_data_out` hold) | no negative slack | +1.81 ns / +0.10 ns | `make synth` |
| Crossings between `clk` and `ssn_clk` (Gray-coded pointers, emptying handshake, node enable and status), worst slack against their 15.625 ns maximum delay, large / small build | no negative slack | +14.65 ns / +15.17 ns over 28 bits, arrivals 0.23 to 0.76 ns / 0.23 to 0.25 ns | `make synth` |
| Run-of-one-domain ports before placement, large / small build, worst setup (slow) / hold (fast) slack: `cut_iso` (single cycle, 9.6 ns output delay), `cut_domain_test`, `rst_domains` | no negative slack | `cut_iso` +5.77 / +0.11 ns and +5.79 / +0.10 ns, `cut_domain_test` +10.80 / +12.34 ns and +10.86 / +12.23 ns, `rst_domains` +10.51 / +0.14 ns and +10.41 / +0.22 ns | `make synth` |
| Memory BIST on the large build's memory table (16 memories, 8 domains, `MBIST_PIPE` 2): repair load of all 16, test with and without repair of memories 1 to 3 and 5 to 15 | every bus operation, chain bit, window, record, status and repair output equal to the model, each pass B x K x D | met, 142,689 bus cycles, every pass 40,960 cycles (B 1, K 5, D 8,192) | `make regress` (`LargeRepairTest`) |
| Streamed top-up sessions on two dies at once at every `DIV` that the bandwidth rule accepts (240 patterns at `DIV` 2, 32 at 4 and 8), small build at 32 lanes and at its 8 lanes, and START refused on each die at every `DIV` with the fewest `PACKET_CYCLES` that the rule refuses (2, 3 and 5 cycles at `DIV` 2, 4 and 8), then at 8 lanes 64 patterns with the longest packet that the rule accepts, at `INIT` 16 (2 and 4 cycles at `DIV` 4 and 8) and at any `INIT` (2, 3 and 7 cycles at `DIV` 2, 4 and 8, at `INIT` 1, 5 and 1) | records, pulses and pattern period equal to pin mode and the model, no overrun, no stall, a refused START gives code 24 and no test entry | met | `make test` (`StreamTopUpTest`, group `stream_small_topup`) and `make regress` (group `stream_small8`) |
| Streamed top-up sessions on a large-build die (16 channels, 8 domains, 64-bit PRPG and MISR, 64 chains of 16 cells) and a small-build die (64-cell chains) sharing 8 lanes in 3-cycle packets: 64 patterns at `DIV` 4 and 32 at `DIV` 8 on both dies at once, START refused on each die at `DIV` 2, 4 and 8 with 3, 4 and 7 cycles, START at `DIV` 2 refused on the large die while the small die runs a top-up, and a re-run with raw unload on the large die beside a top-up on the small die | records, pulses and pattern period equal to pin mode and the model, a refused START gives code 24 and no test entry with the other die's run unchanged, every raw word as the model gives it | met | `make test` (groups `stream_mixed_topup`, `stream_mixed_refused` and `stream_mixed_rerun`) |
| Stream tests on the two-die benches (32 lanes, 8 lanes and one lane): re-run raw unload beside a top-up (at 8 lanes also with the in and out parts across a bus cycle boundary), aborts in INIT, load and raw-unload waits, resets of each die, TAP reset, stale words, refusals, fields across bus cycles, 256-cycle packets, a TAP-started run aborted by a TAP reset and a memory session, each beside a top-up | every check against the model, no bound assertion failing | 40 of 40 pass, 33 of them in `make test` | `make regress` (`dv/top/test_stream.py`) |
| Memory BIST pass length, smallest memory alone and a mixed set, small build at `MBIST_PIPE` 1 and 2 | B x K x D operations with no idle cycle | equal to the model, whole bus stream equal | `make regress` (`PassLengthTest`, `MBIST_PIPE` 1 in `make test`) |
| Memory BIST top-level groups: key-on run, repair cases, repair loads, chain with stopped domains, fault classes, aborts, resets, lock, TAP, configuration codes, sweep builds | pass | 25 of 25 groups, 17 of them in `make test` | `make regress` (`dv/top/test_mbist.py`, `test_mbist_resets.py`) |
| Runs of one domain against the model: every domain of the reference CUT, of the small build and of a one-domain sweep build, each between two whole-chip runs | signatures, records, `STATUS`, entry and exit edges of the specification, and the whole-chip signatures unchanged | met in the 15 groups of `dv/top/test_domain.py` that `make test` runs | `make test` (`dv/top/test_domain.py`) |
| Mission twin during and after runs of one domain (reference CUT and small build, domain 1 of the reference CUT resetting synchronously) | every flop of every other domain equal to the twin in every cycle of the run, every flop of every domain equal after the exit | met | `make test` (`SyncExitTest`, `DomainRunTest`, `dv/top/test_twin.py`) |
| Pattern period of a run of each of eight domains with longest chains of 64, 56, 48 and 40 cells, `DIV` 2 and 4 | `L_D * DIV + WN`, at most 4 shift cycles beyond `L_D` | met for every domain | `make test` (`DomainPeriodTest`) |
| Handshake retry after a withheld `rst_ack`, run of one domain (also twice through the TAP bridge) and whole chip | idle through the reset, the other domains untouched | met | `make test` (`HandshakeRetryTest`, `ChipRetryTest`), `make regress` (`BridgeRetryTest`) |
| Aborts, TAP resets and `rst_n` at each edge of the check and the entry of a run of one domain, `STATUS` states of the entry and exit, and runs of one domain in stream mode | outcome and outputs as specified, stream results equal to pin mode, every refusal code unchanged | met | `make test` (`EntryAbortTest`, `EntryTapResetTest`, `DomainStatusTest`, `DomainStreamTest`, `DomainStreamRefusalTest`) |
| Runs of one domain on the large build's sizes (`DOMAIN_CHAIN_LEN` 96, 84, 72, 60) and on the large build itself (1,024) | period `L_D * DIV + WN` within `(L_D + 4) * DIV`, signatures equal to the model | met: 195, 171, 147 and 123 cycles at `DIV` 2, 486 at `DIV` 8 for 60 cells, 2,051 at 1,024 | `make regress` (`DomainLengthTest`, `DomainLargeRunTest`) |
| Other domains untouched from START to idle in a run of one domain, any abort, timeout and retry timing, 2 domains | proved | proved, unbounded (`abc pdr`), with planted faults F25 and F26 caught | `make formal` (`domain`) |
| Fault classes of the specification's table, model, every algorithm and background | every claim holds | every claim holds | `make test` (`dv/model/test_mbist_faults.py`) |
| Allocation rule against an optimal allocation, 8 rows of 8 bits, spares 1/1, 1/2, 2/1 | shortfalls listed in the specification | none at 1/1 up to 5 cells, 10.7% and 11.5% of repairable 5-cell maps missed at 1/2 and 2/1, none with whole lines | `BDF_MBIST_EXHAUSTIVE=1` on `dv/model/test_mbist_allocation.py` (a part in `make test`) |
| Collar at its largest configuration (16 address bits, 128 data bits, `COL_MUX` 8, read latency 2, 4 spare rows, 2 spare columns), worst setup (slow) / hold (fast) slack before placement | no negative slack | +0.14 ns / -1.48 ns (hold, bus inputs against a collar clock 2.0 ns late, which the layout must repair), register to register +4.47 ns, 71,636 cells | `make synth-collar` |
| Collar at 80 data bits (every other size at its maximum) routed whole, every net routed, router DRC and antenna violations | 0 | 28,130 cells on a 1,089 x 1,089 um die, 28,128 signal nets routed and none unrouted, 0 router and 0 antenna violations, 88 min on four threads | `make pnr-collar` |
| Collar at 80 data bits, worst setup (slow) / hold (fast) slack after routing with the memory clock 2.0 ns late or early on its bus and chain ports, every port's minimum and maximum delay checked | no negative slack | +0.05 ns / +0.19 ns, 459 ports checked | `make pnr-collar` |
| Control outputs known after reset from X, synthesized small netlist of this RTL in Icarus, with `clk`, `tck` and `ssn_clk` running through reset | every control output | all 18, `cut_iso`, `cut_domain_test`, `rst_domains` and `ssn_data_out` among them (16 were X before reset), for 256 cycles after reset | `make gate` |
| Top-level smoke test on the synthesized small netlist of this RTL, with no X on any output | passes | passes, 2 runs of 32,768 unload bits | `make gate` |
| Small build with memory BIST, streaming scan and the run of one domain routed whole, every net routed, router DRC and antenna violations | 0 | 51,457 cells on a 1,725 x 1,725 um die, 51,064 signal nets routed and none unrouted, 0 router and 0 antenna violations, 107 min on six threads | `make pnr` |
| Small build after routing, worst setup (slow) / hold (fast) slack over every path group, with the minimum and maximum delay of every port checked | no negative slack | +1.17 ns / +0.19 ns, 254 ports checked, stream crossings at least +14.28 ns against their maximum delay, `cut_iso` +4.13 / +0.86 ns | `make pnr` |
| Large build at reduced sizes (16 chains of 1,024 cells, one session, one seed, two test points of each kind, two memories, golden RAM macro) with memory BIST, streaming scan and the run of one domain routed whole, every net routed, router DRC and antenna violations | 0 | 38,313 cells (42,902 after synthesis, whose buffers the floorplan removes) and the macro on a 1,426 x 1,426 um die, 38,092 signal nets routed and none unrouted, 0 router and 0 antenna violations, 70 min on six threads | `make pnr PNR_BUILD=reduced` |
| Large build at reduced sizes after routing, worst setup (slow) / hold (fast) slack over every path group, with the minimum and maximum delay of every port checked | no negative slack | +1.68 ns / +0.19 ns, 246 ports checked, golden RAM macro +10.24 / +0.24 ns, stream crossings at least +14.06 ns against their maximum delay, `cut_iso` +4.63 / +0.62 ns, `rst_domains` +9.25 / +0.71 ns | `make pnr PNR_BUILD=reduced` |

The coverage headline runs three domains with three aligned capture pulses, every test
point enabled, and the X cells masked by the mask LFSR in five listed X slices (2.59% of
the cells). The reference CUT has 51 control points under its 16 control enables. 35 of
them force the hold enables of registers that would otherwise keep their value, which
raised transition coverage from 73.09% to 78.95% on the CUT before its isolation cells (`dv/cut/README.rst` gives the
placement rule). `dv/targets/README.rst` gives the other capture programs and session
splits that were measured on a sample, none of which beats the headline by more than the
sampling margin. The small-build synthesis figures were measured before the default INIT
limit and the APB reset rule were added, which add a few gates.

## Known issues

- At low-toggle hold 1/2 the mean toggle is 26.9%, above the 25% figure. Hold 3/4, 7/8
  and 15/16 meet it.
- In top-up sessions of the small build at DIV 2 the default INIT is 8 cycles, which
  meets the 4-shift-cycle overhead but leaves the ring with only 16 + 2t channel bits
  until slice 8. Its first-solve encoding is therefore 92.8%, where an INIT of 16 gives
  99.7% at 8 shift cycles of overhead. The 95% figure is set for the reference
  configuration only, which meets both.
- Top-up generation leaves 246 cubes that do not encode and 324 aborted faults.
  "Untestable" in the `make faults` report means untestable in one capture frame with
  every test point on. In the COP analysis of `make testability`, `tp_ctrl_en[7]` of
  the reference CUT resolves only 37 random-pattern-resistant faults.
- The large build goes through the layout only at reduced sizes (16 of its 512 chains,
  one session, one seed, two test points of each kind and two memories, with the 64-bit
  ring and MISR, 16 channels, 8 domains, 1024-cell chains, the golden RAM macro,
  `MBIST_PIPE` 2 and the stream ports), because the whole build has over 128,000 cells.
  The reduced build synthesizes to 42,902 cells, of them 11,802 buffers that the
  floorplan removes, which leaves 38,313 after the layout. No sizes that keep those
  features bring it under 40,000 cells with the buffers (40,870 at the smallest), so it
  is laid out as it synthesizes.
- The CUT scan port delays use an assumed CUT budget (clock tree up to 0.15 of a clk
  period, scan cell hold 0.05, routing and setup 0.30), which the CUT's owner must
  confirm. The whole large build is timed against them only before placement
  (`make synth`), and after routing only at reduced sizes.
- Equivalence of the synthesized netlist with the RTL has not been checked.
- The four-state MISR check runs only in Icarus, on the reference CUT, and without the
  bound checkers, because Icarus has no concurrent assertions.
- The bridge handshake is reset only while `rst_n` and `trst_n` are both low, and the
  specification requires the two to overlap for at least one period of the slower clock.
  If that rule is broken, the access in flight may be performed twice, or dropped with
  the answer of an earlier access. The handshake never hangs and returns to idle within
  21 rounds (`bridge_settle`).
- `bridge_settle` has no bound SVA checker, because a simulation never starts the
  handshake from arbitrary flop values. The register file answer that it assumes is
  proved by `regfile_answer`, which in turn assumes golden prefetches at least 5 cycles
  apart (`prefetch_spaced` checks that in simulation). Neither proof covers a golden
  access that the register file finishes after a stray request from a partly reset
  handshake has fallen.
- The formal wrappers repeat parts of the top-level port connections, because each
  connects a different subset of units with its own tie-offs. The two-die stream
  testbench (`dv/top/bdf_tb_stream.v`) repeats the parameter and port connections of its
  two die instances, because the Python environment drives each die through ports of its
  own.
- The `bridge_answer` proof gives each request four free data bits, not a full word,
  because `abc pdr` did not finish with full words. The bridge never looks at the data.
- The `seq_exit` proof runs to a depth of 160 cycles, down from 270 before the re-run
  logic was added, because `abc bmc3` makes no progress past depth 160 within its time
  limit. Exits reached later than cycle 160 are not proved.
- `occ_pulses`, `seq_exit` and `seq_response` are bounded proofs on narrowed settings, and bridge
  liveness (no request lost) is not proved.
- M09 is equivalent by argument only and waived. Its eqy proof held before memory BIST.
  With the memory BIST controller kept in it, as the new `seq_mb_abort` port needs, the
  proof runs but is undecided within its 1,200 s limit, and within 3,000 s in a trial.
- M17 is equivalent by argument only and waived, because its eqy proof does not finish
  within 600 s.
- The re-run tests compare the raw bits of an X cell only on `rerun_odd_groups`, the one
  re-run build whose CUT has an X cell, which runs in `make regress` only. Its domain pulses once per pattern there, so 12
  such bits are compared in all, and a capture with several X source values in one
  window is tested in the model tests only. An abort in a re-run's capture window is
  tested at the top level with the ABORT key at `DIV` 2, not with the timeout or a TAP
  reset. On the small build the re-run's `cut_si` stream is compared with the original
  run's at fill off, 3/4 and 7/8, not at 1/2 and 15/16, which `make regress` compares on
  `rerun_odd_groups` and `rerun_large`.
- The specification says nothing about a reset of one side of a stream FIFO alone,
  because `rst_n` resets both sides in the block. The FIFO unit bench
  (`dv/units/async_fifo`) resets each side alone as well and accepts any held word until
  the emptying that follows ends. After such a reset `wr_free` reads above the FIFO's
  depth (up to 63 of 32 and 15 of 8) until that emptying copies the read pointer.
- The specification bounds the receive FIFO's emptying after START only from above (12
  cycles), not from below. `StreamEmptyingTest` sends stale words written up to `S` + 5
  and relies on the request and its answer crossing three two-flop synchronizers before
  the write side takes words again. The cover points of a word during the emptying and
  of a restarted emptying are hit by that test on die 0 only.
- The coverage report holds only the small build to the 90% figure. The other builds of
  `make test` reach 70.7% to 80.9% of the lines on their own (`make coverage`), and the
  regress groups write no data to it.
- Memory BIST is tested in depth on the small build (four memories, `MBIST_PIPE` 1 and
  2). The sweep builds, which reach both ends of every memory parameter range, run one
  test with repair each. `MBIST_PIPE` 2 on the small build and every sweep build but
  `two_cells` run in `make regress` only. In `make test` the controller unit bench
  reaches 16 memories and 14 address bits, and the collar unit bench 12 address bits and
  37 data bits, but no top-level run reaches the upper ends of the memory ranges.
- `make test` no longer runs the `wide` sweep build, so the upper ends of `NUM_CHAINS`
  (512), `NUM_SESSIONS` (8), `NUM_SEEDS` (64), `GOLDEN_DEPTH` (1,024) and the test point
  counts (256) are simulated at the top level in `make regress` only. Its line and cover
  point figures do not change without it (`make coverage`). The large build's memory table runs one group in `make regress`
  (`LargeRepairTest`, on the `rerun_large` build, which has the large build's memories,
  domains and `MBIST_PIPE` 2 with a smaller CUT). Its memories 0 and 4 (14 address bits)
  take part in the repair load only, so no top-level pass drives bit 13 of
  `mbist_cmd_addr`, and the `large` build itself runs no memory session. The group takes
  about 17 minutes of CPU time.
- The allocation rule misses a repair that an optimal allocation finds for about 11% of
  the repairable maps of up to five failing cells at one spare row and two spare
  columns, or two spare rows and one spare column. The specification lists the smallest
  cases. MATS+ detects address decoder and rising transition faults with the solid
  background only.
- The collar is laid out at 80 data bits (`make pnr-collar`), not at its largest
  configuration, and not at 108 bits, whose two layouts were stopped in detailed routing.
  Its worst routed setup slack, +0.05 ns from `cmd_addr` with the memory clock 2.0 ns
  early, leaves little margin. The hold of `test_en` is checked one cycle early, because
  it changes only at a `clk` edge without a domain clock pulse. At its largest
  configuration the collar is timed before placement only, where its bus inputs show
  -1.48 ns of hold slack against a memory clock 2.0 ns late, which the layout's hold
  repair must add. 37,083 of its 71,636 cells are buffers that the mapper inserted.
- Before placement the large build shows -0.18 ns of `clk` hold slack into the golden
  RAM macro's data inputs (`make synth`), which the layout's hold repair removes in the
  reduced large build (+0.24 ns at the macro after routing, `make pnr PNR_BUILD=reduced`).
- A transmit word that `bdf_ssn_node` takes at the last `ssn_clk` edge before its enable
  falls is sent only in part when its out part spans later bus cycles. The disable
  empties both FIFOs, so only that word is lost.
- Stream mode is simulated on two-die benches of the small build at 32 lanes and at its
  shipped 8 lanes, and of a narrow configuration at one lane. At 8 lanes only the top-up
  and re-run tests run (group `stream_small8`). The other stream tests run at 32 lanes,
  and the field and long-packet tests also at one lane. The 8-lane and one-lane groups
  run in `make regress` only, so `make test` reaches 8 lanes only on the mixed bench and
  runs the long-packet test nowhere. The large build runs in stream
  mode at the top level only at reduced sizes (64 chains of 16 cells), beside a
  small-build die with 64-cell chains on 8 lanes (groups `stream_mixed_topup`,
  `stream_mixed_refused` and `stream_mixed_rerun`). Only the top-up, refusal and re-run
  tests run there, the refusal beside a running die is tried at one point of the other
  die's run (after its first load), and the large die's re-run compares 136 raw words at
  `DIV` 4 with no planted fault. The full 512 chains of 1,024 cells are not simulated in
  stream mode. A top-up run on die 0 that is configured and started through the TAP is aborted by
  `trst_n` in a load wait, by five TMS-high cycles in an INIT wait on a capture slot and
  by each of the two in an INIT wait of the lead-in, and a memory test session with a
  stuck cell runs on die 0 with its node enabled, each beside a top-up run on die 1
  (`StreamTapResetTest`, `StreamMemorySessionTest`). Only die 0 runs a TAP-started run or
  a memory session in stream mode, and only a MATS+ test session. Die 1's TAP is used
  and reset only during its own runs started over APB. The TAP monitors of both dies, and
  their check of every shifted `tdo` bit, run only in `StreamTapResetTest`, because the
  other stream tests leave `tck` stopped or, in `StreamRawResetTest`, drive it by hand.
  The one-die TAP tests do not switch that bit check on. The monitor cannot know the
  write, offset, data and status fields of a segment, which the JTAG driver's own
  segment model checks in each scan that it drives.
- The maximum delay on the stream crossings between `clk` and `ssn_clk` and the
  constraints of `cut_iso`, `cut_domain_test` and `rst_domains` are timed after routing on
  the small and reduced large builds, and before placement only on the whole large build.
- Runs of one domain are tested at the top level on the reference CUT (domains 0, 1 and
  2), the small build, a one-domain sweep build, an eight-domain sweep build of 16 chains,
  and `large_domains`, a build with the large build's widths, sessions, memories and
  domain tables at 64 chains of up to 96 cells. The last two have unequal
  `DOMAIN_CHAIN_LEN` (`dv/top/test_domain.py`). `large_domains` and two domains of the
  large build itself, whose every `DOMAIN_CHAIN_LEN` is 1,024, run in `make regress` only,
  because each needs a compile of over 10 CPU minutes. Stream-mode runs of one domain are
  BIST runs on the one-die bench, with the node never in step.
- No test takes an ABORT key at the edge after the START edge, which only a bridge key
  meeting an APB START in the same cycle can reach. A second APB write is taken two edges
  after START at the earliest, and a TAP reset acts no sooner.
- In a run of domain 0 of the reference CUT, the isolation cells hold the configuration
  bus from the CPU at 0, so the chirp sequencer sees no configuration write and few of
  domain 0's cells change after the first capture pulse. Its transition coverage in its own run is therefore 23.42%, against 66.28% for the same
  faults in a whole-chip run (`make faults FAULTS_OPTIONS=--domains`). This is a property
  of the CUT, and a run of one domain has no coverage target.
- Two of the four branches that `make coverage` misses are new: the settle count of the
  entry, which never counts down because `ISO_SETTLE_CYCLES` is 2, and a retry whose
  synchronized `rst_ack` is still high when the request falls, which no test produces.
  The other two were missed before the run of one domain was added.
- The testbench's reset controller model releases the domains in the same cycle as it
  drops `rst_ack`. The specification lets a controller release them earlier, which no
  test exercises.
- In the sweep fixture a control point enable reaches chains of other domains unless
  `NUM_TP_CTRL` is a multiple of `NUM_DOMAINS`, which code 28 cannot see. Every sweep
  build that runs a run of one domain meets that rule.
- `syn/bdf_lbist.sdc` names bus ports with `[*]`, so a build with a single memory or a
  single test point of a kind, whose port is then scalar, stops OpenSTA. The shipped
  builds have neither.
- `.ci/run` aims at half an hour on eight idle cores and took 55 min 53 s on an idle
  eight-core machine, on the tree before the last regress groups were moved, which misses
  the aim. On two cores it took 87 min 35 s on this tree, within the 90-minute limit with
  little margin (Build and test). The machine of both runs compiles about twice as slowly
  as the one of earlier timings (1,215 s of CPU time for the `wide` build, where 640 s were
  measured before), and `make test` is most of both runs. To fit two cores, the sweep
  builds but `two_cells`, the 8-lane and one-lane stream benches and a few repeated groups
  run in `make regress` only (Build and test lists them).
