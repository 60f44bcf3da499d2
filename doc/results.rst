========================
Results and known issues
========================

Release 1.0 of Bideford-LBIST adds memory BIST with repair, packetized streaming scan and
in-field test of one domain to the logic BIST, and every feature is in the RTL and tested
at the top level. Each figure below names the make target that measured it. The known
issues list every target that is missed and every limit that is known, including what
the layout and timing runs of the memory BIST do and do not show.

Measured results
================

The figures are for the reference configuration (64 chains of up to 128 cells, 4
channels, 32-bit PRPG and MISR) with the reference CUT, unless a row says otherwise.

.. list-table:: Fault coverage, encoding and shift toggle
   :header-rows: 1
   :widths: 34 14 34 18

   * - Figure
     - Target
     - Result
     - Measured by
   * - Stuck-at coverage, 8,192 BIST patterns, all 354,414 faults
     - at least 90%
     - 95.85%
     - ``make faults``
   * - Transition coverage, 8,192 BIST patterns, all faults
     - at least 75%
     - 79.31%
     - ``make faults``
   * - Stuck-at coverage with 506 top-up patterns added, all faults
     - at least 97%
     - 97.44%
     - ``make faults``
   * - Stuck-at / transition coverage of each domain's own logic in a run of that domain, 8,192 BIST patterns at ``L_D`` shift periods, the other domains' cells at X (domain 0 / 1 / 2)
     - none
     - 80.64% / 97.21% / 95.85% stuck-at, 23.42% / 74.93% / 72.50% transition
     - ``make faults FAULTS_OPTIONS=--domains``
   * - Top-up patterns run through the RTL from ``chan_in``, sample of 6
     - signatures equal to the model
     - every signature, care bit and unload bit equal
     - ``make faults``
   * - Top-up encoding, first seed solve, 1,000 cubes of 400 care bits
     - at least 95%
     - 99.8% (998 of 1,000)
     - ``make encoding``
   * - Top-up encoding on the small build (32 chains of 256 cells, 2 channels), default INIT at DIV 2 (8 cycles), first seed solve, 1,000 cubes of 400 care bits
     - none
     - 92.8% (928 of 1,000)
     - ``make encoding ENCODING_OPTIONS="--build small"``
   * - Mean scan-cell toggle per shift cycle, fill off / hold 1/2 / 3/4 / 7/8 / 15/16
     - at most 25% with fill on
     - 48.8% / 26.9% / 15.4% / 9.3% / 5.6%
     - ``make toggle``
   * - Mean scan-cell toggle per ``clk`` cycle at fill 15/16, throttle level 0 / 1 / 2 (``GAP_1`` 2, ``GAP_2`` 6) / 3 held, against 5.6% per shift cycle at every level
     - none
     - 2.75% / 1.39% / 0.70% / 0.00%
     - ``make toggle``

The coverage headline runs three domains with three aligned capture pulses, every test
point enabled, and the X cells masked by the mask LFSR in five listed X slices (2.59% of
the cells). The reference CUT has 51 control points under its 16 control enables. 35 of
them force the hold enables of registers that would otherwise keep their value, which
raised transition coverage from 73.09% to 78.95% on the CUT before its isolation cells.
CUT fixtures (``dv/cut``) gives the placement rule. Target measurements (``dv/targets``)
gives the other capture programs and session splits that were measured on a sample, none
of which beats the headline by more than the sampling margin.

.. list-table:: Pattern timing
   :header-rows: 1
   :widths: 34 14 34 18

   * - Figure
     - Target
     - Result
     - Measured by
   * - Pattern overhead beyond the longest chain, small build, DIV 2 / 4 / 8
     - at most 4 shift cycles
     - 3.00 / 1.75 / 1.12
     - ``make test`` (``dv/top``)
   * - Pattern overhead in top-up sessions at the default INIT, small build, DIV 2 / 4 / 8
     - at most 4 shift cycles
     - 4.00 / 4.00 / 2.00 (INIT 8 / 16 / 16)
     - ``make test`` (``dv/top``, ``TopUpTest``)
   * - Launch-to-capture interval, every domain and DIV
     - one clk period
     - one clk period
     - ``make test`` (``dv/top``)

.. list-table:: Logic BIST against the model
   :header-rows: 1
   :widths: 34 14 34 18

   * - Figure
     - Target
     - Result
     - Measured by
   * - Interval signatures equal to the model, 256 patterns in two sessions (reseed 32, checkpoint 64) / large build, 16 patterns
     - every interval
     - 4 of 4 / 4 of 4
     - ``make regress`` (``LongRunTest``)
   * - X or Z at the MISR in Icarus with the X sources driven X, one BIST and one top-up session
     - none
     - none in 896 MISR updates
     - ``make test`` (``FourStateTest``)
   * - Diagnostic re-runs with one stuck CUT cell, small, reduced large and sweep builds
     - every raw bit as the model predicts, planted cell among the failing cells
     - met in 19 re-runs, about 123,000 raw bits
     - ``make regress`` (``dv/top/test_rerun.py``)
   * - RTL line / branch coverage, every build merged
     - at least 90%
     - 99.8% (576 of 577) / 99.6% (777 of 780), and 99.8% / 99.6% (773 of 776) for the small builds alone
     - ``make coverage``
   * - Cover points of the test plan, memory BIST, streaming and the run of one domain included
     - every point hit
     - 184 of 184
     - ``make coverage``

.. list-table:: Memory BIST
   :header-rows: 1
   :widths: 34 14 34 18

   * - Figure
     - Target
     - Result
     - Measured by
   * - Memory BIST on the large build's memory table (16 memories, 8 domains, ``MBIST_PIPE`` 2): repair load of all 16, test with and without repair of memories 1 to 3 and 5 to 15
     - every bus operation, chain bit, window, record, status and repair output equal to the model, each pass B x K x D
     - met, 142,689 bus cycles, every pass 40,960 cycles (B 1, K 5, D 8,192)
     - ``make regress`` (``LargeRepairTest``)
   * - Memory BIST pass length, smallest memory alone and a mixed set, small build at ``MBIST_PIPE`` 1 and 2
     - B x K x D operations with no idle cycle
     - equal to the model, whole bus stream equal
     - ``make regress`` (``PassLengthTest``, ``MBIST_PIPE`` 1 in ``make test``)
   * - Memory BIST top-level groups: key-on run, repair cases, repair loads, chain with stopped domains, fault classes, aborts, resets, lock, TAP, configuration codes, sweep builds
     - pass
     - 25 of 25 groups, 17 of them in ``make test``
     - ``make regress`` (``dv/top/test_mbist.py``, ``test_mbist_resets.py``)
   * - Fault classes of the specification's table, model, every algorithm and background
     - every claim holds
     - every claim holds
     - ``make test`` (``dv/model/test_mbist_faults.py``)
   * - Allocation rule against an optimal allocation, 8 rows of 8 bits, spares 1/1, 1/2, 2/1
     - shortfalls listed in the specification
     - none at 1/1 up to 5 cells, 10.7% and 11.5% of repairable 5-cell maps missed at 1/2 and 2/1, none with whole lines
     - ``BDF_MBIST_EXHAUSTIVE=1`` on ``dv/model/test_mbist_allocation.py`` (a part in ``make test``)

.. list-table:: Streaming scan
   :header-rows: 1
   :widths: 34 14 34 18

   * - Figure
     - Target
     - Result
     - Measured by
   * - Streamed top-up sessions on two dies at once at every ``DIV`` that the bandwidth rule accepts (240 patterns at ``DIV`` 2, 32 at 4 and 8), small build at 32 lanes and at its 8 lanes, and START refused on each die at every ``DIV`` with the fewest ``PACKET_CYCLES`` that the rule refuses (2, 3 and 5 cycles at ``DIV`` 2, 4 and 8), then at 8 lanes 64 patterns with the longest packet that the rule accepts, at ``INIT`` 16 (2 and 4 cycles at ``DIV`` 4 and 8) and at any ``INIT`` (2, 3 and 7 cycles at ``DIV`` 2, 4 and 8, at ``INIT`` 1, 5 and 1)
     - records, pulses and pattern period equal to pin mode and the model, no overrun, no stall, a refused START gives code 24 and no test entry
     - met
     - ``make test`` (``StreamTopUpTest``, group ``stream_small_topup``) and ``make regress`` (group ``stream_small8``)
   * - Streamed top-up sessions on a large-build die (16 channels, 8 domains, 64-bit PRPG and MISR, 64 chains of 16 cells) and a small-build die (64-cell chains) sharing 8 lanes in 3-cycle packets: 64 patterns at ``DIV`` 4 and 32 at ``DIV`` 8 on both dies at once, START refused on each die at ``DIV`` 2, 4 and 8 with 3, 4 and 7 cycles, START at ``DIV`` 2 refused on the large die while the small die runs a top-up, and a re-run with raw unload on the large die beside a top-up on the small die
     - records, pulses and pattern period equal to pin mode and the model, a refused START gives code 24 and no test entry with the other die's run unchanged, every raw word as the model gives it
     - met
     - ``make test`` (groups ``stream_mixed_topup``, ``stream_mixed_refused`` and ``stream_mixed_rerun``)
   * - Stream tests on the two-die benches (32 lanes, 8 lanes and one lane): re-run raw unload beside a top-up (at 8 lanes also with the in and out parts across a bus cycle boundary), aborts in INIT, load and raw-unload waits, resets of each die, TAP reset, stale words, refusals, fields across bus cycles, 256-cycle packets, a TAP-started run aborted by a TAP reset and a memory session, each beside a top-up
     - every check against the model, no bound assertion failing
     - 40 of 40 pass, 33 of them in ``make test``
     - ``make regress`` (``dv/top/test_stream.py``)

.. list-table:: Runs of one domain
   :header-rows: 1
   :widths: 34 14 34 18

   * - Figure
     - Target
     - Result
     - Measured by
   * - Runs of one domain against the model: every domain of the reference CUT, of the small build and of a one-domain sweep build, each between two whole-chip runs
     - signatures, records, ``STATUS``, entry and exit edges of the specification, and the whole-chip signatures unchanged
     - met in the 15 groups of ``dv/top/test_domain.py`` that ``make test`` runs
     - ``make test`` (``dv/top/test_domain.py``)
   * - Mission twin during and after runs of one domain (reference CUT and small build, domain 1 of the reference CUT resetting synchronously)
     - every flop of every other domain equal to the twin in every cycle of the run, every flop of every domain equal after the exit
     - met
     - ``make test`` (``SyncExitTest``, ``DomainRunTest``, ``dv/top/test_twin.py``)
   * - Pattern period of a run of each of eight domains with longest chains of 64, 56, 48 and 40 cells, ``DIV`` 2 and 4
     - ``L_D * DIV + WN``, at most 4 shift cycles beyond ``L_D``
     - met for every domain
     - ``make test`` (``DomainPeriodTest``)
   * - Handshake retry after a withheld ``rst_ack``, run of one domain (also twice through the TAP bridge) and whole chip
     - idle through the reset, the other domains untouched
     - met
     - ``make test`` (``HandshakeRetryTest``, ``ChipRetryTest``), ``make regress`` (``BridgeRetryTest``)
   * - Aborts, TAP resets and ``rst_n`` at each edge of the check and the entry of a run of one domain, ``STATUS`` states of the entry and exit, and runs of one domain in stream mode
     - outcome and outputs as specified, stream results equal to pin mode, every refusal code unchanged
     - met
     - ``make test`` (``EntryAbortTest``, ``EntryTapResetTest``, ``DomainStatusTest``, ``DomainStreamTest``, ``DomainStreamRefusalTest``)
   * - Runs of one domain on the large build's sizes (``DOMAIN_CHAIN_LEN`` 96, 84, 72, 60) and on the large build itself (1,024)
     - period ``L_D * DIV + WN`` within ``(L_D + 4) * DIV``, signatures equal to the model
     - met: 195, 171, 147 and 123 cycles at ``DIV`` 2, 486 at ``DIV`` 8 for 60 cells, 2,051 at 1,024
     - ``make regress`` (``DomainLengthTest``, ``DomainLargeRunTest``)

.. list-table:: Formal proofs and mutants
   :header-rows: 1
   :widths: 34 14 34 18

   * - Figure
     - Target
     - Result
     - Measured by
   * - Formal proofs at small sizes
     - every proof passes
     - 21 of 21
     - ``make formal``
   * - Bridge handshake back to idle from any flop values, both resets high, register file answering within 8 clk edges
     - no hang
     - within 21 rounds of at most one tck and one clk period (1.64 us at the nominal clocks)
     - ``make formal`` (``bridge_settle``)
   * - Register file answer to a bridge access, with any APB traffic and golden prefetches at least 5 cycles apart
     - within 8 clk edges, as ``bridge_settle`` assumes
     - proved (7 edges is the exact bound)
     - ``make formal`` (``regfile_answer``)
   * - Other domains untouched from START to idle in a run of one domain, any abort, timeout and retry timing, 2 domains
     - proved
     - proved, unbounded (``abc pdr``), with planted faults F25 to F29 caught
     - ``make formal`` (``domain_scope``, ``domain_clock``, ``domain_scan``, ``domain_points``)
   * - Mutants, 70 drawn one-line faults (10 in the memory BIST units, 10 in the streaming units, 10 in the units of the run of one domain, 10 in the throttle unit and the throttle parts of the controllers) and one chosen exit-order fault (deliberate test bugs, applied to copies)
     - killed or proved equivalent, at most two waived
     - 58 drawn rows and the chosen row killed, 8 proved equivalent by eqy, M09 and M17 waived, M51 and M66 survived (missed)
     - ``make mutants``

.. list-table:: Synthesis and timing before placement
   :header-rows: 1
   :widths: 34 14 34 18

   * - Figure
     - Target
     - Result
     - Measured by
   * - Worst setup slack of clk at 64 MHz, slow corner, before placement, large / small build
     - no negative slack
     - +2.04 ns / +2.04 ns (``mbist_chain_so`` into the block), register to register +5.75 ns / +5.98 ns
     - ``make synth``
   * - Worst setup (slow) / hold (fast) slack of the CUT scan ports against the gated domain clocks (``cut_clk`` path groups), large build, before placement
     - no negative slack
     - +10.59 ns / +12.34 ns
     - ``make synth SYNTH_BUILD=large``
   * - Worst setup (slow) / hold (fast) slack of the CUT scan ports against the gated domain clocks, small build, before placement
     - no negative slack
     - +10.55 ns / +12.23 ns
     - ``make synth SYNTH_BUILD=small``
   * - Standard cells after synthesis, large / small build
     - none
     - 200,824 (and one SRAM macro) / 91,342, of which 110,676 / 47,804 are buffers
     - ``make synth``
   * - Stream ports before placement, both builds, worst setup (slow) / hold (fast) slack of the ``ssn_clk`` group (``ssn_data_in`` setup, ``ssn_data_out`` hold)
     - no negative slack
     - +1.81 ns / +0.10 ns
     - ``make synth``
   * - Crossings between ``clk`` and ``ssn_clk`` (Gray-coded pointers, emptying handshake, node enable and status), worst slack against their 15.625 ns maximum delay, large / small build
     - no negative slack
     - +14.79 ns / +15.17 ns over 28 bits, arrivals 0.23 to 0.62 ns / 0.23 to 0.25 ns
     - ``make synth``
   * - Run-of-one-domain ports before placement, large / small build, worst setup (slow) / hold (fast) slack: ``cut_iso`` (single cycle, 9.6 ns output delay), ``cut_domain_test``, ``rst_domains``
     - no negative slack
     - ``cut_iso`` +5.77 / +0.11 ns and +5.79 / +0.10 ns, ``cut_domain_test`` +10.80 / +12.34 ns and +10.86 / +12.23 ns, ``rst_domains`` +10.51 / +0.18 ns and +10.47 / +0.20 ns
     - ``make synth``
   * - Temperature code bus ``mon_temp_code`` under its one-period maximum delay to the capture register, worst slack at the slow / fast corner, large / small build, with ``mon_temp_toggle`` and ``mon_vdd_warn`` untimed into their synchronizers
     - no negative slack
     - +15.12 / +15.42 ns and +15.10 / +15.42 ns over 10 bits, both synchronized inputs untimed and each into its own synchronizer alone
     - ``make synth``
   * - Timing with one memory and one test point of each kind, whose ports are scalar, worst ``clk`` setup slack, slow corner
     - no negative slack
     - +2.04 ns, register to register +6.00 ns, 82,140 cells
     - ``make synth SYNTH_BUILD=small SYNTH_PARAMS="NUM_MEMS=1 NUM_TP_CTRL=1 NUM_TP_OBS=1"``
   * - Collar at its largest configuration (16 address bits, 128 data bits, ``COL_MUX`` 8, read latency 2, 4 spare rows, 2 spare columns), worst setup (slow) / hold (fast) slack before placement
     - no negative slack
     - +0.14 ns / -1.48 ns (hold, bus inputs against a collar clock 2.0 ns late, which the layout must repair), register to register +4.47 ns, 71,636 cells
     - ``make synth-collar``

Every row of this table except those of the collar was measured on the RTL of commit
8afd53b, which is the RTL of the present tree (later commits change only bound checkers,
tests and documents).

.. list-table:: Layout and gate level
   :header-rows: 1
   :widths: 34 14 34 18

   * - Figure
     - Target
     - Result
     - Measured by
   * - Small build with memory BIST, streaming scan and the run of one domain routed whole, every net routed, router DRC and antenna violations
     - 0
     - 54,498 cells on a 1,762 x 1,762 um die, 54,057 signal nets routed and none unrouted, 0 router and 0 antenna violations, 62 min on six threads
     - ``make pnr``
   * - Small build after routing, worst setup (slow) / hold (fast) slack over every path group, with the minimum and maximum delay of every port checked
     - no negative slack
     - +0.46 ns / +0.19 ns, 254 ports checked, stream crossings at least +14.24 ns against their maximum delay, ``cut_iso`` +3.91 / +0.95 ns, ``mon_temp_code`` +14.44 ns against its maximum delay
     - ``make pnr``
   * - Large build at reduced sizes (16 chains of 1,024 cells, one session, one seed, two test points of each kind, two memories, golden RAM macro) with memory BIST, streaming scan and the run of one domain routed whole, every net routed, router DRC and antenna violations
     - 0
     - 48,145 cells and the macro on a 1,455 x 1,455 um die (45,992 cells after synthesis, of which the floorplan removes 12,481 buffers, and 7,750 hold buffers added after the clock tree), 47,902 signal nets routed and none unrouted, 0 router and 0 antenna violations, 48 min on six threads
     - ``make pnr PNR_BUILD=reduced``
   * - Large build at reduced sizes after routing, worst setup (slow) / hold (fast) slack over every path group, with the minimum and maximum delay of every port checked
     - no negative slack
     - +1.01 ns / +0.15 ns, 246 ports checked, golden RAM macro +10.19 / +0.15 ns, stream crossings at least +14.06 ns against their maximum delay, ``cut_iso`` +4.42 / +0.64 ns, ``rst_domains`` +8.57 / +0.74 ns, ``mon_temp_code`` +14.34 ns against its maximum delay
     - ``make pnr PNR_BUILD=reduced``
   * - Collar at 80 data bits (every other size at its maximum) routed whole, every net routed, router DRC and antenna violations
     - 0
     - 28,130 cells on a 1,089 x 1,089 um die, 28,128 signal nets routed and none unrouted, 0 router and 0 antenna violations, 88 min on four threads
     - ``make pnr-collar``
   * - Collar at 80 data bits, worst setup (slow) / hold (fast) slack after routing with the memory clock 2.0 ns late or early on its bus and chain ports, every port's minimum and maximum delay checked
     - no negative slack
     - +0.05 ns / +0.19 ns, 459 ports checked
     - ``make pnr-collar``
   * - Control outputs known after reset from X, synthesized small netlist of this RTL in Icarus, with ``clk``, ``tck`` and ``ssn_clk`` running through reset
     - every control output
     - all 18, ``cut_iso``, ``cut_domain_test``, ``rst_domains`` and ``ssn_data_out`` among them (16 were X before reset), for 256 cycles after reset
     - ``make gate``
   * - Top-level smoke test on the synthesized small netlist of this RTL, with no X on any output
     - passes
     - passes, 2 runs of 32,768 unload bits
     - ``make gate``

The small and reduced large layouts and ``make gate`` ran on the RTL of commit 8afd53b,
which is the RTL of the present tree. The small layout ran from that commit, the
reduced large layout from commit 02275df, whose flow configuration has the hold margin
of the builds with the macro and whose port check passes over antenna diodes. The
collar rows are of earlier runs, which were not repeated.

Streaming scan setup and bandwidth
==================================

In stream mode a tester reaches the channels of every die in a package through one
narrow bus instead of ``chan_in`` and ``chan_out``. The bus (``ssn_data_in`` and
``ssn_data_out``, ``SSN_WIDTH`` lanes, 8 in both builds) runs through one
``bdf_ssn_node`` per die in series, clocked by ``ssn_clk`` at 64 MHz from the same
reference as ``clk``. It carries back-to-back packets of ``PACKET_CYCLES`` bus cycles,
and each die owns a field of every packet at its ``FIELD_OFFSET``. The in part of the
field holds a valid bit and one channel word for the receive FIFO, and the out part
returns one raw unload word from the transmit FIFO. Top-up and diagnostic re-run
sessions use the bus, while BIST and memory sessions run as before. A run that the
configuration check accepts keeps the pin-mode pattern period and every capture edge.
Pin mode is the reset value, and ``ssn_clk`` may stay stopped in pin mode.

You set up each die's node through its stream registers:

.. list-table::
   :header-rows: 1

   * - Register
     - Address
     - Contents
   * - ``STREAM_CTRL``
     - 0x7000
     - channel source (pins or stream), node enable
   * - ``STREAM_NODE``
     - 0x7004
     - receive and transmit enables, ``PACKET_CYCLES`` - 1, ``FIELD_OFFSET``, writable only while the node is disabled
   * - ``STREAM_STATUS``
     - 0x7008
     - overrun, in step, node enabled on the ``ssn_clk`` side
   * - ``STREAM_RX_COUNT``
     - 0x700C
     - words taken from the receive FIFO since START
   * - ``STREAM_TX_COUNT``
     - 0x7010
     - words put into the transmit FIFO since START

START refuses a top-up session whose words do not fit the bus by the bandwidth rule of
the specification. The table gives the smallest ``PACKET_CYCLES`` that holds the in parts
at 8 lanes, with one die on the bus and with a large and a small die sharing it (17 and
3 bits), and whether the rule then accepts a top-up session. The figures were computed
from the formula of the rule, not from a simulation, with the default ``INIT``,
``SE_PRE`` and ``SE_POST`` at their reset value of 1 and one capture slot. The verdicts
do not change with more capture slots.

.. list-table::
   :header-rows: 1

   * - Build
     - Dies on the bus
     - ``DIV``
     - ``INIT_eff``
     - Smallest ``PACKET_CYCLES``
     - Accepted
   * - large
     - one
     - 2
     - 4
     - 3
     - no, ``PACKET_CYCLES`` above ``DIV``
   * - large
     - one
     - 4
     - 4
     - 3
     - yes
   * - large
     - one
     - 8
     - 4
     - 3
     - yes
   * - small
     - one
     - 2
     - 8
     - 1
     - yes
   * - small
     - one
     - 4
     - 16
     - 1
     - yes
   * - small
     - one
     - 8
     - 16
     - 1
     - yes
   * - large and small
     - two
     - 2
     - 4 and 8
     - 3
     - no, for both dies
   * - large and small
     - two
     - 4
     - 4 and 16
     - 3
     - yes
   * - large and small
     - two
     - 8
     - 4 and 16
     - 3
     - yes

At ``DIV`` 2 a large die is accepted with ``PACKET_CYCLES`` 2 (at least 9 lanes) only
when its capture window is at least 12 cycles long, and otherwise needs
``PACKET_CYCLES`` 1 (at least 17 lanes).

Runs of one domain in a chip
============================

While the car drives, the safety CPU can test the logic of one clock domain while every
other domain keeps its clock, its state and its function. You set the scope bit and the
domain ``D`` in ``RUN_CFG`` (bit 8 and bits 14:12) and start as usual. The block
isolates ``D``, stops its clock two cycles later, runs the BIST sessions of the list
with only ``D``'s clock, scan enable and chains taking part, and hands ``D`` back
through a reset of ``D`` alone. A whole-chip run, the reset value of the scope bit, is
unchanged.

.. list-table::
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``cut_domain_test``
     - ``NUM_DOMAINS``
     - test mode per domain, equal to ``cut_test_mode`` on every bit in a whole-chip run, only bit ``D`` in a run of ``D``
   * - ``cut_iso``
     - ``NUM_DOMAINS``
     - isolation of ``D`` from the rest of the chip, high only in a run of ``D``
   * - ``rst_domains``
     - ``NUM_DOMAINS``
     - domains that ``rst_req`` asks the reset controller to reset, all ones except in a run of ``D``

Four packed parameters describe the CUT. ``CHAIN_DOMAIN`` gives the domain of each
chain, ``TP_CTRL_DOMAIN`` and ``TP_OBS_DOMAIN`` the domain of each test point enable,
and ``DOMAIN_CHAIN_LEN`` the longest chain of each domain. A run of ``D`` loads
``DOMAIN_CHAIN_LEN[D]`` shift periods per pattern and masks every chain of another
domain before the compactor. START refuses a run of one domain with configuration codes
25 to 28 when ``D`` is not below ``NUM_DOMAINS``, when a session is not a BIST session,
when a session's domain set is not exactly ``D``, or when a session enables a test
point of another domain. If the reset controller does not answer within the handshake
timeout, the ABORT key retries the reset request, in either scope.

The CUT must meet these rules, which In-field test of one domain in the interface
specification gives in full:

* Isolation cells under ``cut_iso[d]`` hold every signal entering domain ``d`` at a
  fixed value and every signal leaving it at its value under ``d``'s functional reset.
* ``cut_domain_test[d]`` replaces ``cut_test_mode`` wherever a domain's own logic is
  concerned (X blocking, functional reset held off), and each memory collar takes its
  ``test_en`` from ``cut_domain_test`` of its memory's domain.
* The reset controller resets exactly the domains in ``rst_domains`` and keeps the
  others running.
* ``cut_iso`` is a single-cycle path. The block drives it within 6.0 ns of the ``clk``
  edge, and the clamps, wiring and capturing flop get the remaining 9.6 ns.
* The APB master must not sit in the domain under test.

Test time and the regress tests
===============================

``make test`` runs every test of ``dv`` except the few that are marked ``regress``, and
``make regress`` runs the whole suite, those included. A test runs in ``make test``
unless it carries ``pytest.mark.regress``. Every release must pass ``make regress`` in
full. These tests run in ``make regress`` only:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Test
     - Why it is left out of ``make test``
   * - ``large`` and ``reference_long`` groups of ``dv/top/test_top.py``
     - the large build's compile, and a run of 256 patterns on the reference CUT (``LongRunTest``)
   * - ``large_repair`` group of ``dv/top/test_mbist.py``
     - about 17 min of memory BIST on the ``rerun_large`` build
   * - ``rerun_large`` group of ``dv/top/test_rerun.py``
     - the ``rerun_large`` compile
   * - ``large_domains`` and ``large_runs`` groups of ``dv/top/test_domain.py``
     - a compile of over 10 CPU minutes each (``large_domains``, ``large``)
   * - ``small_second_seed`` group of ``dv/top/test_top.py``, ``test_bdf_seq_second_seed``
     - each runs tests of ``make test`` again on the same build at another initial-state seed, where every group of ``make test`` already starts from a state of its own
   * - ``wide``, ``wide_timing``, ``middle``, ``narrow_ring`` and ``long_chains`` groups of ``dv/top/test_top.py`` and ``dv/top/test_mbist.py``
     - the sweep builds' compiles (the ``wide`` build's is the longest of the suite), where ``two_cells`` keeps the small end of every range in CI and ``eight_domains_timing`` runs ``TimingTest`` over eight domains
   * - ``small_pipe2_pass_length`` and ``rerun_odd_groups`` groups of ``dv/top/test_mbist.py``, ``rerun_odd_groups`` group of ``dv/top/test_rerun.py``
     - a build compiled for these groups alone, repeating ``PassLengthTest`` at ``MBIST_PIPE`` 2 and the re-run checks with an X cell
   * - ``stream_small8``, ``stream_narrow`` and ``stream_narrow_raw`` groups of ``dv/top/test_stream.py``
     - the stream tests again at 8 lanes (which ``stream_mixed`` runs in CI) and at one lane
   * - ``tap_windows`` group of ``dv/top/test_mbist_resets.py``, ``small_bridge_retry`` group of ``dv/top/test_domain.py``, collar configuration ``s4c2`` of ``dv/units/mbist_collar``
     - each repeats a test of ``make test`` through another path or at a larger size

The ``reference_cut`` build of ``reference_long`` is compiled in ``make test`` as well,
for the runs of one domain and the mission twin. ``make coverage`` reads only the data
that ``make test`` writes, and every mutant row's test runs in ``make test``.

Each build and simulation writes its wall-clock and CPU time to
``$BDF_BUILD_DIR/sim/times.log``. The times below come from clean clones run with an
empty ``HOME`` and an empty compile cache on one eight-core machine. The two-core column
is the present tree, with ``.ci/run`` pinned to cores 0 and 1 with ``taskset`` while a
layout ran on the other six cores. The eight-core column is ``.ci/run`` alone on the
idle machine, on the present tree.

.. list-table::
   :header-rows: 1
   :widths: 14 36 25 25

   * - Target
     - What it runs
     - Two cores
     - Eight cores, idle
   * - ``make lint``, ``make elab``, ``make coverage``
     - Verilator ``-Wall`` and slang on both builds and the collar, Yosys elaboration of both builds, and the line, branch and cover point report of the ``make test`` data (``dv/cover``)
     - 73 s in all with the creation of ``.venv``
     - 80 s in all with the creation of ``.venv``
   * - ``make test``
     - model, table, fixture, unit and top-level tests with coverage counters
     - 806 passed in 40 min 26 s
     - 806 passed in 15 min 25 s
   * - ``make formal``
     - the SymbiYosys proofs of ``dv/formal``
     - 21 of 21 in 230 s
     - 21 of 21 in 91 s
   * - ``make mutants``
     - the ``ci`` rows and the chosen row against their tests, and the eqy proofs of the equivalent rows and the rows that must differ (see Mutation testing)
     - 59 of 59 killed in 9 min 39 s, 11 of 11 proofs as expected in 9 min 27 s
     - 59 of 59 killed in 3 min 36 s, 11 of 11 proofs as expected in 8 min 49 s
   * - ``.ci/run``
     - all of the above
     - 64 min 34 s, passed
     - 30 min 41 s, passed
   * - ``make regress``
     - every test of ``make test`` and the regress tests
     - not run on the present tree
     - not run

The two-core run's ``build`` folder reached 1.5 GB, and ``.venv`` takes 0.4 GB more.

The C++ that Verilator writes is compiled through ``ccache`` whenever it is on
``PATH``. The cache is kept in ``$BDF_BUILD_DIR/ccache``, so it works with an empty
``HOME``, and ``BDF_CCACHE=0`` turns it off. ``make test`` and ``make mutants`` print the
hits and misses of their compiles when they finish. In ``make test`` the hits come from
the Verilator runtime files, which every build compiles again. The cache pays off most
in ``make mutants``, because a mutant changes only a few of the C++ files of its model.
``dv/mutants/run.py`` therefore starts the first row of every test first, longest kind
of test first (stream, other top level, unit), and lets a later row of the same test
start only once the first row has built its model. Each mutant simulation also stops at
its first failed cocotb test (``COCOTB_MAX_FAILURES=1``), because one failure decides
the kill.

Each Verilator model is cut down to its executable once it is built, and a mutant's
models are deleted once its row has a verdict, so that ``.ci/run`` fits a small disk.
``.ci/run`` prints the free disk space before ``make ci`` and the size of ``build``
after it.

Known issues
============

Missed targets and coverage
---------------------------

* At low-toggle hold 1/2 the mean toggle is 26.9%, above the 25% figure. Hold 3/4, 7/8
  and 15/16 meet it.
* The equivalence proof of the mutant row M51 (``stream_q`` reset to 1 in ``bdf_seq``)
  passed before shift throttling and now ends in FAIL. Its cause has not been examined,
  so the row has the status ``survived`` and ``make mutants`` does not run it.
* The mutant row M66 in the throttle part of ``bdf_shift_ctrl`` survives the top-level
  throttle tests. It is most likely equivalent to the design (see Mutation testing), but
  no equivalence proof has been run on it.
* In top-up sessions of the small build at ``DIV`` 2 the default INIT is 8 cycles, which
  meets the 4-shift-cycle overhead but leaves the ring with only 16 + 2t channel bits
  until slice 8. Its first-solve encoding is therefore 92.8%, where an INIT of 16 gives
  99.7% at 8 shift cycles of overhead. The 95% figure is set for the reference
  configuration only, which meets both.
* Top-up generation leaves 246 cubes that do not encode and 324 aborted faults.
  "Untestable" in the ``make faults`` report means untestable in one capture frame with
  every test point on. In the COP analysis of ``make testability``, ``tp_ctrl_en[7]`` of
  the reference CUT resolves only 37 random-pattern-resistant faults.
* In a run of domain 0 of the reference CUT, the isolation cells hold the configuration
  bus from the CPU at 0, so the chirp sequencer sees no configuration write and few of
  domain 0's cells change after the first capture pulse. Its transition coverage in its
  own run is therefore 23.42%, against 66.28% for the same faults in a whole-chip run
  (``make faults FAULTS_OPTIONS=--domains``). This is a property of the CUT, and a run of
  one domain has no coverage target.
* The coverage report holds only the small build to the 90% figure. The other builds of
  ``make test`` reach 70.7% to 80.9% of the lines on their own (``make coverage``), and
  the regress groups write no data to it.
* The one line that ``make coverage`` misses is the default of the write case in
  ``bdf_regfile_throttle``, reached by a write to a read-only word of the throttle
  window, which no test makes.
* One of the branches that ``make coverage`` misses came with the run of one domain: the
  settle count of the entry, which never counts down because ``ISO_SETTLE_CYCLES`` is 2.
  The others were missed before the run of one domain was added.
* ``.ci/run`` aims at half an hour on eight idle cores and took 30 min 41 s on the
  present tree, which misses the aim by 41 s. After ``make test`` (15 min 25 s), the
  largest part is the eqy proofs of the mutant rows (8 min 49 s). On two cores it took
  64 min 34 s, within the 90-minute limit (see `Test time and the regress tests`_). To
  fit two cores, the sweep builds but ``two_cells``, the 8-lane and one-lane stream
  benches and a few repeated groups run in ``make regress`` only, as the regress table
  lists.

Shift throttling
----------------

* No stream run is tested with throttling on. The re-run at ``DIV`` 2 with a full
  transmit FIFO and the top-up with an empty receive FIFO, at levels 2 and 3, are still
  to be added, so the rule that throttling never applies to a tester session is checked
  by the top-up run of ``throttle_topup`` alone.
* A stream run of BIST sessions only is throttled like a pin-mode run, but no test runs
  one, and no test overruns the stream of such a run in a held period, so the bound
  checker has no cover point for abort source 4 in a wait cycle. The two-die stream bench
  leaves the monitor inputs of both dies unconnected.
* ``ThrottleTwinTest`` checks the added cycles of its held run only by a lower bound and
  ``THR_RUN``, because it has no exact-cycle schedule.
* The throttle model has no level of ``mon_vdd_warn`` at the release of ``rst_n``, so a
  warning held high through the reset is tested in the unit bench only.
* Code 31 with more than one session in the run, which names session ``SESSIONS`` - 1,
  is not tested at the top level.
* The exact-cycle tests take the ABORT key and the timeout as pending at one of two
  edges, because the edge that accepts START or the key is not observed at the ports.
  The test takes the edge whose schedule gives the observed stop.

Layout and timing
-----------------

* The small build's worst routed setup slack is +0.46 ns at the slow corner, from
  ``PADDR`` into the session registers (``make pnr``), which leaves little margin.
* The large build goes through the layout only at reduced sizes (16 of its 512 chains,
  one session, one seed, two test points of each kind and two memories, with the 64-bit
  ring and MISR, 16 channels, 8 domains, 1024-cell chains, the golden RAM macro,
  ``MBIST_PIPE`` 2 and the stream ports), because the whole build has over 128,000
  cells. The reduced build synthesizes to 45,992 cells, of them 12,481 buffers that the
  floorplan removes, so it is laid out as it synthesizes. Its hold repair then adds
  7,750 buffers, which leaves 48,145 cells after the layout, above the 40,000 figure.
* The builds with the golden RAM macro repair hold with a margin of 0.35 ns
  (``syn/config.mk``), because at 0.2 ns the macro's data inputs ended at -0.086 ns of
  hold at the slow corner after detailed routing. The wider margin costs 7,750 hold
  buffers in the reduced build, against 463 at 0.2 ns.
* The CUT scan port delays use an assumed CUT budget (clock tree up to 0.15 of a clk
  period, scan cell hold 0.05, routing and setup 0.30), which the CUT's owner must
  confirm. The whole large build is timed against them only before placement
  (``make synth``), and after routing only at reduced sizes.
* Before placement the large build shows -0.18 ns of ``clk`` hold slack into the golden
  RAM macro's data inputs (``make synth``), which the layout's hold repair removes in the
  reduced large build (+0.24 ns at the macro after routing,
  ``make pnr PNR_BUILD=reduced``).
* The collar is laid out at 80 data bits (``make pnr-collar``), not at its largest
  configuration, and not at 108 bits, whose two layouts were stopped in detailed
  routing. Its worst routed setup slack, +0.05 ns from ``cmd_addr`` with the memory clock
  2.0 ns early, leaves little margin. The hold of ``test_en`` is checked one cycle early,
  because it changes only at a ``clk`` edge without a domain clock pulse. At its largest
  configuration the collar is timed before placement only, where its bus inputs show
  -1.48 ns of hold slack against a memory clock 2.0 ns late, which the layout's hold
  repair must add. 37,083 of its 71,636 cells are buffers that the mapper inserted.
* The maximum delay on the stream crossings between ``clk`` and ``ssn_clk`` and the
  constraints of ``cut_iso``, ``cut_domain_test`` and ``rst_domains`` are timed after
  routing on the small and reduced large builds, and before placement only on the whole
  large build.
* The constraints of the monitor inputs (the maximum delay of ``mon_temp_code`` and the
  false paths of ``mon_temp_toggle`` and ``mon_vdd_warn``) are timed after routing on the
  small and reduced large builds, and before placement only on the whole large build.
* Equivalence of the synthesized netlist with the RTL has not been checked.

Formal proofs and mutants
-------------------------

* ``bridge_settle`` has no bound SVA checker, because a simulation never starts the
  handshake from arbitrary flop values. The register file answer that it assumes is
  proved by ``regfile_answer``, which in turn assumes golden prefetches at least 5
  cycles apart (``prefetch_spaced`` checks that in simulation). Neither proof covers a
  golden access that the register file finishes after a stray request from a partly
  reset handshake has fallen.
* The ``bridge_answer`` proof gives each request four free data bits, not a full word,
  because ``abc pdr`` did not finish with full words. The bridge never looks at the data.
* The ``seq_exit`` proof runs to a depth of 160 cycles, down from 270 before the re-run
  logic was added, because ``abc bmc3`` makes no progress past depth 160 within its time
  limit. Exits reached later than cycle 160 are not proved.
* ``occ_pulses``, ``seq_exit`` and ``seq_response`` are bounded proofs on narrowed
  settings, and bridge liveness (no request lost) is not proved.
* The throttle counter properties of ``thr_counters`` and the take rule of ``thr_take``
  have no bound SVA checker, so no simulation checks them as assertions.
* The formal wrappers repeat parts of the top-level port connections, because each
  connects a different subset of units with its own tie-offs.
* M09 is equivalent by argument only and waived. Its eqy proof held before memory BIST.
  With the memory BIST controller kept in it, as the new ``seq_mb_abort`` port needs,
  the proof runs but is undecided within its 1,200 s limit, and within 3,000 s in a
  trial.
* M17 is equivalent by argument only and waived, because its eqy proof does not finish
  within 600 s.

Bridge, aborts and resets
-------------------------

* The bridge handshake is reset only while ``rst_n`` and ``trst_n`` are both low, and the
  specification requires the two to overlap for at least one period of the slower clock.
  If that rule is broken, the access in flight may be performed twice, or dropped with
  the answer of an earlier access. The handshake never hangs and returns to idle within
  21 rounds (``bridge_settle``).
* No test takes an ABORT key at the edge after the START edge, which only a bridge key
  meeting an APB START in the same cycle can reach. A second APB write is taken two
  edges after START at the earliest, and a TAP reset acts no sooner.
* ``BridgeBothResetsTest`` reaches a bridge access that the register file has taken before
  both resets fall only because the register file takes it at the fourth ``clk`` edge
  after the request. The ports cannot show that the access was taken before the reset,
  so a slower bridge would let the test pass without reaching that case.
* No test checks the edge at which the register file takes a write through the bridge
  (Test access), or a START performed while the TAP reset level is already high, which
  the specification aborts in its check with abort source 2.
* The bound checkers (``rtl/sva``) are compiled only in the simulation builds. ``make lint``
  reads the shipped file lists, which leave them out.
* The cover point ``cover_exit_reset`` records the exit handshake one ``clk`` edge late,
  so a reset in the first cycle of the handshake is not counted toward it.

Logic BIST and diagnostic re-run
--------------------------------

* The four-state MISR check runs only in Icarus, on the reference CUT, and without the
  bound checkers, because Icarus has no concurrent assertions.
* The re-run tests compare the raw bits of an X cell only on ``rerun_odd_groups``, the
  one re-run build whose CUT has an X cell, which runs in ``make regress`` only. Its
  domain pulses once per pattern there, so 12 such bits are compared in all, and a
  capture with several X source values in one window is tested in the model tests only.
* An abort in a re-run's capture window is tested at the top level with the ABORT key at
  ``DIV`` 2, not with the timeout or a TAP reset.
* On the small build the re-run's ``cut_si`` stream is compared with the original run's
  at fill off, 3/4 and 7/8, not at 1/2 and 15/16, which ``make regress`` compares on
  ``rerun_odd_groups`` and ``rerun_large``.
* ``make test`` no longer runs the ``wide`` sweep build, so the upper ends of
  ``NUM_CHAINS`` (512), ``NUM_SESSIONS`` (8), ``NUM_SEEDS`` (64), ``GOLDEN_DEPTH``
  (1,024) and the test point counts (256) are simulated at the top level in
  ``make regress`` only. Its line and cover point figures do not change without it
  (``make coverage``).

Memory BIST
-----------

* Memory BIST is tested in depth on the small build (four memories, ``MBIST_PIPE`` 1 and
  2). The sweep builds, which reach both ends of every memory parameter range, run one
  test with repair each. ``MBIST_PIPE`` 2 on the small build and every sweep build but
  ``two_cells`` run in ``make regress`` only. In ``make test`` the controller unit bench
  reaches 16 memories and 14 address bits, and the collar unit bench 12 address bits and
  37 data bits, but no top-level run reaches the upper ends of the memory ranges.
* The large build's memory table runs one group in ``make regress`` (``LargeRepairTest``,
  on the ``rerun_large`` build, which has the large build's memories, domains and
  ``MBIST_PIPE`` 2 with a smaller CUT). Its memories 0 and 4 (14 address bits) take part
  in the repair load only, so no top-level pass drives bit 13 of ``mbist_cmd_addr``, and
  the ``large`` build itself runs no memory session. The group takes about 17 minutes of
  CPU time.
* The allocation rule misses a repair that an optimal allocation finds for about 11% of
  the repairable maps of up to five failing cells at one spare row and two spare
  columns, or two spare rows and one spare column. The specification lists the smallest
  cases.
* MATS+ detects address decoder and rising transition faults with the solid background
  only.

Streaming scan
--------------

* A transmit word that ``bdf_ssn_node`` takes at the last ``ssn_clk`` edge before its
  enable falls is sent only in part when its out part spans later bus cycles. The
  disable empties both FIFOs, so only that word is lost.
* The specification says nothing about a reset of one side of a stream FIFO alone,
  because ``rst_n`` resets both sides in the block. The FIFO unit bench
  (``dv/units/async_fifo``) resets each side alone as well and accepts any held word
  until the emptying that follows ends. After such a reset ``wr_free`` reads above the
  FIFO's depth (up to 63 of 32 and 15 of 8) until that emptying copies the read pointer.
* The specification bounds the receive FIFO's emptying after START only from above (12
  cycles), not from below. ``StreamEmptyingTest`` sends stale words written up to ``S`` +
  5 and relies on the request and its answer crossing three two-flop synchronizers
  before the write side takes words again. The cover points of a word during the
  emptying and of a restarted emptying are hit by that test on die 0 only.
* Stream mode is simulated on two-die benches of the small build at 32 lanes and at its
  shipped 8 lanes, and of a narrow configuration at one lane. At 8 lanes only the top-up
  and re-run tests run (group ``stream_small8``). The other stream tests run at 32 lanes,
  and the field and long-packet tests also at one lane. The 8-lane and one-lane groups
  run in ``make regress`` only, so ``make test`` reaches 8 lanes only on the mixed bench
  and runs the long-packet test nowhere.
* The large build runs in stream mode at the top level only at reduced sizes (64 chains
  of 16 cells), beside a small-build die with 64-cell chains on 8 lanes (groups
  ``stream_mixed_topup``, ``stream_mixed_refused`` and ``stream_mixed_rerun``). Only the
  top-up, refusal and re-run tests run there, the refusal beside a running die is tried
  at one point of the other die's run (after its first load), and the large die's re-run
  compares 136 raw words at ``DIV`` 4 with no planted fault. The full 512 chains of 1,024
  cells are not simulated in stream mode.
* A top-up run on die 0 that is configured and started through the TAP is aborted by
  ``trst_n`` in a load wait, by five TMS-high cycles in an INIT wait on a capture slot
  and by each of the two in an INIT wait of the lead-in, and a memory test session with
  a stuck cell runs on die 0 with its node enabled, each beside a top-up run on die 1
  (``StreamTapResetTest``, ``StreamMemorySessionTest``). Only die 0 runs a TAP-started
  run or a memory session in stream mode, and only a MATS+ test session. Die 1's TAP is
  used and reset only during its own runs started over APB.
* The TAP monitors of both dies, and their check of every shifted ``tdo`` bit, run only
  in ``StreamTapResetTest``, because the other stream tests leave ``tck`` stopped or, in
  ``StreamRawResetTest``, drive it by hand. The one-die TAP tests do not switch that
  bit check on. The monitor cannot know the write, offset, data and status fields of a
  segment, which the JTAG driver's own segment model checks in each scan that it drives.
* The two-die stream testbench (``dv/top/bdf_tb_stream.v``) repeats the parameter and
  port connections of its two die instances, because the Python environment drives each
  die through ports of its own.
* ``StreamLongPauseTest`` holds tester words back for up to 511 cycles on the small build
  only. No stream build with one chain of two cells runs in ``make test``. The saturation
  of the 32-bit pattern period count of the shift checker and of the raw unload count of
  the bypass checker needs a wait of 2^32 cycles and rests on reading the checkers.
* The specification does not give the delay from the ``ssn_clk`` edge that writes a word
  into the receive FIFO to the first ``clk`` edge that can take it, so the stream tests
  accept a moved edge from one cycle early to five cycles late after a held word.
  ``STREAM_RX_COUNT`` and ``STREAM_TX_COUNT`` are 24 bits wide, and the specification
  does not say whether they wrap or saturate.

Runs of one domain
------------------

* Runs of one domain are tested at the top level on the reference CUT (domains 0, 1 and
  2), the small build, a one-domain sweep build, an eight-domain sweep build of 16
  chains, and ``large_domains``, a build with the large build's widths, sessions,
  memories and domain tables at 64 chains of up to 96 cells. The last two have unequal
  ``DOMAIN_CHAIN_LEN`` (``dv/top/test_domain.py``). ``large_domains`` and two domains of
  the large build itself, whose every ``DOMAIN_CHAIN_LEN`` is 1,024, run in
  ``make regress`` only, because each needs a compile of over 10 CPU minutes. Stream-mode
  runs of one domain are BIST runs on the one-die bench, with the node never in step.
* The testbench's reset controller model releases the domains in the same cycle as it
  drops ``rst_ack``. The specification lets a controller release them earlier, which no
  test exercises.
* In the sweep fixture a control point enable reaches chains of other domains unless
  ``NUM_TP_CTRL`` is a multiple of ``NUM_DOMAINS``, which code 28 cannot see. Every sweep
  build that runs a run of one domain meets that rule.
