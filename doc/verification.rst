============
Verification
============

Every expected value comes from the transaction-level model in ``dv/model``, which is
written from the interface specification alone, or from an independent implementation
(galois for the polynomials, kyupy for the reference CUT). The design is never its own
reference. All tests run from pytest on fixed seeds, in Verilator with
assertions on and every bound checker of ``rtl/bdf_lbist_sva.f`` attached. ``make test``
runs them in CI, apart from the few that are marked ``regress`` (see `Parallel runs`_),
and ``make regress`` runs all of them before a release. The four-state
runs of the reference CUT use Icarus Verilog instead, which has no concurrent assertions, so
there a cocotb monitor takes the place of the X checker.

Model and fixtures
==================

.. list-table::
   :header-rows: 1

   * - Part
     - What it provides
   * - ``dv/model``
     - register map, ring generator, phase shifter, fill, compactor, MISR, pattern timeline, configuration check and a whole-run model of BIST, top-up and diagnostic re-run sessions
   * - ``dv/model/stream.py``
     - packet layout, packet builder and out-part monitor of streaming scan, the stream-run edges, the tester schedule and the outcome of a stream run
   * - ``dv/cut/bdf_sweep_cut.v``
     - parameterized CUT for the sweep, with a capture function that ``dv/model/cut_sim.py`` implements independently, and an optional stuck cell (``FAULT_CELL``, ``FAULT_VALUE``) for the diagnosis tests
   * - ``dv/cut/bdf_ref_cut.v``
     - reference CUT of about 5,000 mux-D cells in three domains, with X sources and test points, isolation cells on every path between domains, a functional reset per domain (synchronous in domain 1) and a mission workload that changes every domain in every cycle
   * - mission twin in ``dv/top/bdf_tb_top.v``
     - a second instance of the CUT fixture that never enters test and shares ``x_src``, ``cut_iso`` and the functional resets, with a count per domain of the cycles in which the CUT differs from it (``twin_check_en``, ``twin_diffs``)
   * - reset controller model in ``dv/top/tb_env.py``
     - answers ``rst_req`` after a random delay and holds only the domains named by ``rst_domains`` in functional reset while ``rst_ack`` is high, or withholds ``rst_ack`` until the test calls ``answer()``
   * - ``dv/model/cut_sim.py``
     - kyupy capture and fault simulation of the reference CUT's Yosys netlist

Test suites
===========

.. list-table::
   :header-rows: 1

   * - Suite
     - Scope
   * - ``dv/tables``
     - polynomial primitivity, companion-matrix step, phase shifter separations
   * - ``dv/regmap``
     - C register header against the register map include
   * - ``dv/model``
     - the model against galois, a cell-by-cell reference and hand-worked cases
   * - ``dv/cut``
     - fixtures against their Python references, kyupy against four-state Icarus, the isolation, per-domain resets and mission workload of the reference CUT in Icarus
   * - ``dv/top/test_domain.py``, ``dv/top/test_domain_tables.py``
     - runs of one domain against the model: every domain of the reference CUT, the small build and a one-domain sweep build between whole-chip runs, the synchronous-reset exit against the twin, the handshake retry in both scopes and through the bridge, abort, timeout, TAP reset, ``rst_n``, aborts and resets at each edge of the check and the entry, the sequencer states in ``STATUS``, stream mode, refusals 25 to 28 in both modes, APB traffic, the first access after each reset, the pattern period of eight domains, runs of unequal domains on the large build's sizes and runs on the large build (listed below); legal and illegal domain tables at elaboration
   * - ``dv/syn``
     - the port delay reader of the layout check and the synthesis report against every delay form
   * - ``dv/top/test_throttle.py``
     - shift throttling against the throttle model (see Shift throttling tests)
   * - ``dv/top/test_twin.py``
     - the CUT equal to its mission twin after power-on and after a whole-chip run, and in a run of each domain every other domain equal to the twin in every cycle, with ``rst_ack`` withheld for a while
   * - ``dv/units/tech``
     - clock gate, synchronizers and RAM wrapper
   * - ``dv/units/seq``
     - sequencer: every configuration error, abort at every phase, timeout, TAP-reset rule, handshake timeout, reset mid-session, re-run target fields, seed and fast-forward step count, re-run loads and aborts, entry and exit edges of a run of one domain, refusal codes 25 to 28 and their order, the handshake retry in both scopes
   * - ``dv/units/occ``
     - timing engine and clock controller: pulse edges at every DIV, slot programs, stop points, mission pass-through
   * - ``dv/units/ssn_node``
     - stream node: field positions at every bus width, offset and packet length, sync, disable, reset, overrun, FIFO handshakes, listed below
   * - ``dv/units/async_fifo``
     - stream FIFO at the receive and transmit depths: order, drops while full, counts, emptying, resets of each side and of both, listed below
   * - ``dv/units/compactor``
     - compactor and MISR against the model's compactor and MISR: BIST and top-up unloads with every kind of mask, load 0, re-run and raw slices kept out, clears, ``rst_n`` during an unload
   * - ``dv/units/regfile``
     - register file behind its APB slave: reset values, writable bits and errors of every register from both masters, the lock and the keys, masters that meet in one cycle, result records, sticky bits and ``irq``, golden reads against the prefetch, memory and stream windows, ``rst_n`` during accesses, listed below
   * - ``dv/top``
     - top level with the sweep CUT and the reference CUT, listed below
   * - ``dv/top/test_rerun.py``
     - diagnostic re-runs on builds whose sweep CUT has a stuck cell, listed below
   * - ``dv/top/test_stream.py``, ``dv/top/test_stream_model.py``
     - packetized streaming scan on two dies chained on one bus, and the stream model's own checks, listed below
   * - ``dv/targets``
     - fault coverage and toggle rate on the reference CUT, the top-up cube generator against kyupy's fault injection
   * - ``dv/model/test_encoding.py``
     - first-solve encoding of random top-up cubes, solved cubes decompressed by the model

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``RegisterAccessTest``
     - reset values, RW bits, PSLVERR cases, PSTRB, keys, sticky W1C, irq
   * - ``RegisterLockTest``
     - random APB traffic to every address during a failing session, only the exact ABORT key aborts
   * - ``BistRunTest``
     - four sessions signed against the model's goldens, then planted golden mismatches with the first failing interval, pattern and signature
   * - ``FillStreamTest``
     - ``cut_si`` slice by slice with fill off and at every hold setting
   * - ``TimingTest``
     - pattern period, capture pulse edges, ``cut_se`` edges at DIV 2, 4 and 8, one domain left out, one to four pulses, on the small build, on the eight-domain ``eight_domains`` build and, in ``make regress``, on the eight-domain ``wide`` build
   * - ``ReseedCheckpointTest``
     - reseed and interval end in one window, ``K`` not dividing ``N``, ``R`` = 1
   * - ``StaticMaskTest``
     - all chains masked, alternate chains masked
   * - ``AbortTest``, ``TimeoutTest``
     - ABORT taken at ``E`` - 3 (ending the run in its check, with every mission pulse kept), at ``E`` - 2 and at ``E`` - 1 (entering at ``E`` and ending in session 0's lead-in), ABORT during shift, during capture, between sessions and in the exit handshake, and the run timeout
   * - ``AbortTailTest``
     - ABORT in the tail after the filler load of the first of two sessions, which must leave that session's record as run to its end
   * - ``ConfigErrorTest``
     - every reachable configuration error code with its session and check time
   * - ``HandshakeTest``
     - ``rst_ack`` late and never
   * - ``MidSessionResetTest``
     - ``rst_n`` during a load, then an APB access in the first cycle after release
   * - ``ApbResetTest``
     - ``rst_n`` in the setup or access phase of a write, a read and a START key, each refused with ``PSLVERR`` and zero data at the third edge after the release and followed back to back by an access that sees the reset values
   * - ``CpuInCutTest``
     - with ``CPU_IN_CUT`` set, APB answers fixed values in test mode and irq stays low
   * - ``DynamicMaskTest``
     - the sweep CUT's X cell masked through a listed slice and a solved mask seed, and the model flags the X when the seed or the list is wrong
   * - ``TopUpTest``
     - top-up sessions with solved channel words at DIV 2, 4 and 8 and several INIT values, every care bit on ``cut_si``, ``chan_strobe`` edges, pattern period, goldens with per-pattern mask seeds, and at most 4 shift cycles of overhead at the default INIT on every build
   * - ``TapInstructionTest``, ``IjtagNetworkTest``
     - IDCODE after both TAP resets, BYPASS, Capture-IR, SIB open and close, data register length
   * - ``UpdateEdgeTest``
     - DR scans straight after Update-IR and Update-DR see the new instruction and path, and at a slow ``tck`` a bridge write reaches the register file between the rising edge that leaves Update-DR and the next falling edge, never before
   * - ``TapPauseTest``
     - IR and DR scans held in Pause-IR and Pause-DR, Capture-IR and Capture-DR straight to Update
   * - ``BridgeReadTest``, ``BridgeWriteTest``
     - every register window through the bridge against APB, refused writes, segment order
   * - ``TapStartTest``
     - a START through the bridge marks the run, a TAP reset aborts only a TAP-started run
   * - ``CollisionTest``
     - APB and bridge in the same cycle, golden reads against the prefetch, ABORT through the bridge
   * - ``BridgeResetTest``
     - ``trst_n`` and ``rst_n`` in the middle of bridge accesses, then an access after each
   * - ``BridgeBothResetsTest``
     - ``rst_n`` and ``trst_n`` together 60 ns after a bridge read of ``ID`` or write of ``IRQ_EN`` is raised, after the register file has taken it and before the next ``tck`` edge, at four ``tck`` phases and held 10 to 22 cycles, then bridge accesses that end within their bound with the model's data and ``IRQ_EN`` at its reset value
   * - ``BuildSmokeTest``
     - one checked run on the large build and on the sweep points (one chain of two cells, unequal chains with an X cell, 512 chains, 4,096-cell chains, 8 domains, 16-bit and 64-bit registers)
   * - ``FourStateTest``
     - Icarus, reference CUT with every ``x_src`` bit X and the X chains statically masked: a BIST session (4 patterns, reseed and checkpoint every 2, fill 3/4) and a top-up session (3 solved cubes) signed against the model, with no X or Z at the MISR input on any update, in the MISR state or on any output but ``cut_so``, every unload slice seen by the monitor and X seen on ``cut_so``
   * - ``ResetAloneTest``
     - each reset alone with the other side running, listed under Resets alone
   * - ``LongRunTest``
     - reference CUT build: two BIST sessions of 128 patterns, reseed every 32, checkpoint every 64, every interval signature read from the result record as it completes and compared with the model; large build, in the same model as its ``BuildSmokeTest``: two sessions of 8 patterns, reseed and checkpoint every 4
   * - ``InitialStateTest``
     - golden words read before any write, at Verilator seeds 11, 12 and 11 again (``test_initial_state_follows_seed``)
   * - ``UnmaskedXTest``
     - Icarus, reference CUT with X chain 9 left out of the static mask: passes only if the X monitor reports X at the MISR input, in the cycle after the model's unload slice is sampled
   * - ``TopUpPatternTest``
     - run by ``make faults`` outside ci: six generated top-up patterns fed on ``chan_in`` to the reference CUT with the X cells masked by per-pattern seeds, every care bit, unload bit and interval signature against the model

Diagnostic re-run tests
-----------------------

Every build of ``dv/top/test_rerun.py`` plants one stuck cell in the sweep CUT, so the BIST
session fails against goldens of the fault-free CUT. The model run on the faulty CUT
predicts every observed bit, and the model run on the fault-free CUT gives the expected
response. For each raw bit the testbench reads ``chan_out`` in its strobe cycle, checks
that it holds for the shift period, compares it with both model runs and names the cell
it came from. The planted cell must be among the failing cells, and the failing cells
must be exactly those that the faulty model predicts. Every run also checks the pulses,
``cut_se``, the test points and the exit as for BIST runs, the ``cut_si`` stream of every
re-run load, ``chan_strobe`` in exactly the raw unload cycles, and ``chan_out`` low at
every other time.

The raw bits of the X cell of ``rerun_odd_groups`` are compared too. The testbench logs
``x_src``, which it drives itself, and gives the model the value of bit 0 before each
capture slot edge of the pattern timeline. The model then predicts the X cell like any
other cell. The reference CUT's X sources are not compared, because no re-run build uses
that CUT.

.. list-table::
   :header-rows: 1

   * - Test
     - Builds
     - Checks
   * - ``RerunDiagnosisTest``
     - ``rerun_small``
     - first failing interval and pattern read from the result record, that interval
       re-run as session 0 with its target outside the run, over APB and through the
       TAP bridge, ``PATTERN_LIVE`` and ``STATUS`` in every raw unload, lead-in within
       the fast-forward bound, and each re-run's ``cut_si`` stream against the failing
       run's (fill 3/4, separate runs)
   * - ``RerunDivTest``
     - ``rerun_small``
     - re-runs after their target in one run, at DIV 2, 4 and 8, of interval 0, of an
       interval that starts on a reseed, of intervals between reseeds and of the short
       last interval, each with its ``cut_si`` stream against the target's (fill off and
       7/8)
   * - ``RerunFillTest``
     - ``rerun_odd_groups``, ``rerun_large``
     - the re-run's ``cut_si`` stream against the original run's at every hold setting,
       in the load after the fast-forward and in the load after a raw unload
   * - ``RerunAbortTest``
     - ``rerun_small``
     - ABORT in a raw unload, and a TAP reset in the raw unload of a TAP-started re-run,
       both taking effect when that raw unload has ended, ABORT in a load (that pattern
       is neither captured nor unloaded), ABORT in a fast-forward of 1,536 steps (the
       session ends without a load), and ABORT between the capture pulses of a window
       (every pulse kept, that pattern unloaded raw, then the exit). The window case runs
       once in the first of two patterns (``RES_STATUS`` bit 2) and once in the only
       pattern of an interval re-run after its target, where the re-run gets bit 0, the
       BIST session after it does not start, and the ``cut_si`` stream is compared with
       the target's. Raw bits, records, signatures, ``STICKY``, ``ERROR_INFO`` and the
       exit are checked against the model
   * - ``RerunResetTest``
     - ``rerun_small``
     - ``rst_n`` in a raw unload with every output at its reset value, an access in the
       first cycle after it, then a full re-run
   * - ``RerunConfigErrorTest``
     - ``rerun_small``
     - codes 14 and 15 and target codes reported in the re-run session, with the check
       time
   * - ``RerunSweepTest``
     - ``rerun_two_cells`` (one chain of two cells on 3 channels, so two channels have no
       group), ``rerun_odd_groups`` (7 unequal chains on 3 channels, with the X cell),
       ``rerun_large`` (the large build with 64 chains of 48 cells)
     - a failing session and the re-run of its first failing interval over APB, with
       the re-run's ``cut_si`` stream against the failing run's

A build with one session cannot run a re-run, because the target must be a BIST session
other than the re-run itself, so ``rerun_two_cells`` has two sessions.

``RerunDiagnosisTest`` and ``RerunAbortTest`` run in simulations of their own, because a
failed bound assertion stops the simulation.

Streaming scan tests
--------------------

The streaming tests run on ``bdf_tb_stream``, which chains two instances of
``bdf_tb_top`` on one bus, each with its own block, sweep CUT and memory collar. Die 0
takes ``ssn_data_in`` from the tester and die 1 takes die 0's ``ssn_data_out``, and the
tester captures die 1's output. Each die takes its own parameter set (``D0_`` and ``D1_``
parameters, with die 1 defaulting to die 0's), so one bench can place two builds side
by side, and only ``SSN_WIDTH`` is shared. The environment keeps a model and a CUT model
per die. Each die has its own ``clk``, APB port, ``rst_n``,
``rst_ack`` responder and JTAG pins. ``dv/top/stream_env.py`` drives ``ssn_clk`` and the
two ``clk`` inputs at 15.625 ns, each ``clk`` with a phase of its own (3.9 ns and 11.3 ns
after ``ssn_clk``) and a jitter of up to 250 ps on every edge that does not accumulate.
``chan_in`` carries random noise throughout a stream run, which the block must ignore.

The tester works at the falling edge of ``ssn_clk``. It reads ``ssn_data_out`` there,
which is what a next node would sample at the rising edge before, and sets
``ssn_data_in`` for the next rising edge. After both nodes are enabled and show
``STREAM_STATUS`` [2], it sends one sync cycle, and every bus cycle after it is a cycle of
the packet stream. A packet builder puts each die's words into the in parts of their
packets, and an out-part monitor per transmitting die collects the words whose valid bit
is set, in order.

Every word comes from the model. A top-up run takes the channel words that the pin-mode
tests drive on ``chan_in``, load by load with the INIT words first, and a re-run sends
the raw unload stream of the specification, stream bit ``t`` of every group as one word.
The tester sends word ``k`` in the first packet after word ``k`` - 1's whose write edge
``w`` is at least ``S`` + 1 + 32 and at least ``T_(k-24)`` + 8. ``w`` is the nearest nominal
``clk`` edge of the die to the ``ssn_clk`` edge at which the node writes the word, which
is within one cycle of the real one. ``T_k`` is the edge at which the block takes word
``k``, from the model's load timeline placed at the edges of the specification's stream
run timing: test entry, the lead-in start 7 edges after it (or after the end of the
session before, with a re-run's fast-forward in front), the first shift pulse, the
top-up lead-in extension of 32 x ``PACKET_CYCLES`` and the end ``DIV`` + 5 edges after
the last shift pulse. These edges are kept in ``STREAM_RUN_TIMING`` in
``dv/model/stream.py`` and nowhere else. A memory session has no end edge in the model,
so a stream run with one cannot be scheduled. A test that makes the block wait at a
chosen word stops sending before it. The load-wait tests send at most 28 words as early as
the schedule allows, and the INIT-wait tests send theirs on the schedule.

Each run is checked against the model: ``STICKY``, ``ERROR_INFO`` and every result record
word, every ``cut_clk`` pulse of every domain in test mode against the pin-mode load
timeline (so the pattern period and every capture edge equal those of pin mode),
the first shift pulse and the exit request at the edges of the stream run timing (where
no raw unload waits), ``STREAM_STATUS``, ``STREAM_RX_COUNT`` and ``STREAM_TX_COUNT``,
every raw word, and ``chan_out`` and ``chan_strobe`` low. ``StreamTopUpTest`` then runs
the same sessions again in pin mode, with each die's words presented on ``chan_in`` in
the cycles in which ``chan_strobe`` is high, and requires the same record words and the
same pulses, counted from the first, as in the stream run.

.. list-table::
   :header-rows: 1

   * - Test
     - Builds
     - Checks
   * - ``StreamTopUpTest``
     - ``stream_small``, ``stream_small8``, ``stream_mixed``
     - top-up sessions on both dies at once at every ``DIV`` that the bandwidth rule
       accepts for their shared packet, 240 patterns at ``DIV`` 2 and 32 at ``DIV`` 4 and
       8, no overrun and no wait, each run again in pin mode with equal records and
       pulses, then at each ``DIV`` the shortest packet that the rule refuses (code 24)
       on each die in turn. At 8 lanes both dies then run 64 patterns with the longest
       packet that the rule accepts, with the same checks: at ``INIT`` 16 (2 cycles at
       ``DIV`` 4 and 4 at ``DIV`` 8, while at ``DIV`` 2 it is the 1-cycle packet already
       run) and at any ``INIT`` (2, 3 and 7 cycles at ``DIV`` 2, 4 and 8, at ``INIT`` 1, 5
       and 1). On ``stream_mixed`` the shared packet has 3 cycles, so both dies run 64
       patterns at ``DIV`` 4 and 32 at ``DIV`` 8, and each die is refused at ``DIV`` 2, 4
       and 8 with 3, 4 and 7 cycles
   * - ``StreamRefusedBesideTest``
     - ``stream_mixed``
     - START of a top-up session at ``DIV`` 2 refused on the large die with code 24 and
       no test entry, on the 3-cycle packet, once the small die has shifted its first load
       of a 24-pattern top-up session at ``DIV`` 4 beside it. The large die's node stays in
       step with nothing taken, and the small die's pulses, run edges, records and word
       count are those of the model
   * - ``StreamRerunTest``
     - ``stream_small``, ``stream_small8``, ``stream_mixed``
     - a re-run on die 0 with die 1's node off, then beside a top-up session on die 1 in
       the same packet, every raw word. At 8 lanes the packet has 2 cycles, and the bus
       cycle boundary falls once inside die 1's in part and once inside die 0's out part.
       On ``stream_mixed`` the re-run is on the large die at ``DIV`` 4, whose 17-bit out
       part spans all 3 cycles of the packet
   * - ``StreamInitAbortTest``
     - ``stream_small``
     - ABORT and timeout in an INIT wait on a capture slot, each pending inside the window
       (ABORT completing at ``W0`` of window 0, and the timeout at ``S`` + 1 + 1024 in a later
       window, whose position the test sets by its choice of ``INIT``): ``W0`` at its
       stream run edge, every domain's pulses up to the end of the window, and the exit
       request after ``SE_POST``
   * - ``StreamStaleWordsTest``
     - ``stream_small``
     - a retry after a run aborted in an INIT wait, with eight stale words in the receive
       FIFO and more in every packet on the bus until START is accepted, and code 20
       after words sent in pin mode overran the FIFO (``STICKY`` bit 7 alone), with the
       flag cleared by the node enable
   * - ``StreamEmptyingTest``
     - ``stream_small``
     - a re-run at ``PACKET_CYCLES`` 1 that fills the transmit FIFO (8 words put) while
       the tester withholds the sync, then every raw word in order after the sync, the
       first 8 in consecutive packets; stale words in every packet up to START and in
       every packet written up to ``S`` + 5, then a top-up run on the tester
       schedule with the model's records; the node enable cleared and START (refused with
       code 22) written 0 to 12 cycles later, each with ``STREAM_STATUS`` and
       ``STREAM_RX_COUNT`` zero, then a whole top-up run with the model's records and
       pulses
   * - ``StreamWaitAbortTest``
     - ``stream_small``
     - ABORT and timeout in a load wait, a tester that stops sending ended by the
       timeout, and ABORT and timeout in a raw-unload wait (``PACKET_CYCLES`` 16 at
       ``DIV`` 2), with every raw word on the bus the next one of the re-run, then a whole
       top-up run after the aborted re-runs
   * - ``StreamPinsAfterAbortTest``
     - ``stream_small``
     - three re-runs ended by ABORT or the timeout in a raw-unload wait, each followed by
       ``STREAM_CTRL`` cleared, with ``chan_out`` and ``chan_strobe`` low in mission mode
   * - ``StreamConfigTest``
     - ``stream_small``
     - codes 19 and 21 to 24: timeout off, field past the end, node or part off for
       top-up and re-run, ``PACKET_CYCLES`` above ``DIV``, ``INIT`` above 16 and a top-up
       session after a re-run, each with no test entry and ``irq`` before the test entry
       edge
   * - ``StreamRegisterTest``
     - ``stream_small``
     - reset values, ``PARAM4``, every ``STREAM_NODE`` field refused while the node is
       enabled and unchanged, read-only words, both writable stream registers refused
       while busy
   * - ``StreamResetTest``
     - ``stream_small``
     - ``rst_n`` of each die during the other's top-up, with an access in the first cycle
       that the reset die accepts after it, ``rst_n`` of die 0 during its own top-up beside
       die 1's (test mode left at once, stream registers, ``STICKY`` and records at their
       reset values, die 1 unaffected), and an overrun from words sent too far ahead
       (abort source 4, ``STICKY`` bits 2 and 7)
   * - ``StreamRawResetTest``
     - ``stream_small``
     - ``rst_n`` of each die during the other's raw unload, with an access after it, and a
       TAP reset of die 0 (``trst_n`` and five ``tms`` cycles) during its own raw unload,
       with an access in the first cycle after ``trst_n`` rises and the stream registers
       and status unchanged
   * - ``StreamFirstUseTest``
     - ``stream_small``
     - the first runs after power-on and after ``rst_n`` of both dies: a top-up run on die 0
       whose tester sends INIT word 0 of the lead-in (then slice 0 of load 0) 32 cycles
       after its take edge, beside a re-run on die 1 whose out parts carry nothing before
       its first raw word; then an INIT word on a capture slot of window 0 sent 300
       cycles late. The run must move later by the lateness (one cycle less to five more,
       for the 4-cycle crossing and the one-cycle uncertainty of ``w``), every pulse
       before the wait, the window's capture pulses included, must keep its stream run
       edge and every later one move by exactly that, and the signature must match
   * - ``StreamLongPauseTest``
     - ``stream_small``
     - tester pauses longer than 255 cycles in top-up runs on die 0 at ``DIV`` 2 on 1-cycle
       packets: INIT word 1 of load 1 sent 100 cycles after its take edge and slice 0 of
       load 1 248 cycles after its own in a session of one pattern, so slice 0 comes about
       257 cycles after ``W0``, then pauses of 280 to 511 cycles before an INIT word,
       slice 0 or a later slice of four random loads of a 6-pattern session. Each held
       word moves the pulses from the first one that it delays by its lateness, with the
       tolerance of ``StreamFirstUseTest``, and words that delay the same pulse move it by
       the latest of them. Every earlier pulse, the capture pulses of the window before
       included, keeps its edge, the exit request moves by the sum of the waits, and the
       records and ``STREAM_RX_COUNT`` are those of the model
   * - ``StreamFieldTest``
     - ``stream_small``, ``stream_narrow``
     - 16-pattern top-up through in parts that span two bus cycles or end at the packet's
       last bit: at 32 lanes die 0 at bit 31 and die 1 at the last three bits of a
       2-cycle packet, and on one lane die 1 alone in a 3-cycle packet
   * - ``StreamLongPacketTest``
     - ``stream_narrow``
     - a raw unload from a field at the last three bits of a 256-cycle packet on one
       lane, with die 0's node off
   * - ``StreamTapResetTest``
     - ``stream_small``
     - a top-up run on die 0 configured and started through the TAP and the bridge,
       beside a top-up run on die 1 started over APB, aborted by ``trst_n`` in a load
       wait, by five ``tms`` cycles in an INIT wait on a capture slot, and by each of the
       two in an INIT wait of the lead-in (INIT word 4 of 8 withheld, the exit at ``A`` + 3
       with no pulse, START placed by the last mission pulse at ``T0``): abort source 2,
       the exit edge, pulses and records of both dies, stream registers and status of
       die 0 unchanged, and the first APB and bridge accesses after the reset. During each
       of die 1's runs its TAP captures IDCODE, BYPASS by code 1111 and by an unlisted
       code, reads ``STATUS`` (busy, not started from the TAP) through the bridge and is
       reset by the other kind of TAP reset, which the run ignores. A TAP monitor on each
       die checks ``tdo_en`` against the TAP state, ``tdo`` low while ``tdo_en`` is low,
       both changing only at falling ``tck`` edges, and every ``tdo`` bit in Shift-IR and
       Shift-DR against the register that the capture selected: Capture-IR 0101, the
       IDCODE value, the bypass bit, the SIB bits and the request and reserved bits of
       every open segment, and ``tdi`` after the register's length
   * - ``StreamMemorySessionTest``
     - ``stream_small``
     - a memory test session (MATS+, one stuck cell) on die 0 with its channel source on
       the stream and eight stray words in its in part, beside a top-up run on die 1:
       records and memory window words equal to the model, every operation and field of
       die 0's command bus at its model cycle from ``E0`` + ``MBIST_PIPE`` + 2, every
       ``mbist_chain_si`` and ``mbist_chain_so`` bit, the reads and writes that reach the
       memory, ``mbist_mem_sel`` up to the session's end, die 1's bus idle with no memory
       selected, ``STREAM_RX_COUNT`` and ``STREAM_TX_COUNT`` zero, no out part with data,
       ``chan_out`` and ``chan_strobe`` low

The builds keep the chains short. ``stream_small`` is the small build with 16-cell chains
and its bus at 32 lanes, ``stream_small8`` the same with the 8 lanes that the small build
ships with, and ``stream_narrow`` has 4 chains of 4 cells on 2 channels and one lane, so
the two ends of the ``SSN_WIDTH`` range are simulated. ``stream_mixed`` places a die of
the large build (16 channels, 8 domains, 64-bit PRPG and MISR, 64 chains of 16 cells)
ahead of a die of the small build with 64-cell chains, both at 8 lanes, as a package
would have them. The small die's chains must be at least 38 cells long, or the bandwidth
rule refuses its top-up sessions at ``DIV`` 4 on the 3-cycle packet that the two in
parts need. Each build has one memory per die. With 32 lanes two in parts of the small
build always share one bus cycle, so ``StreamTopUpTest`` and ``StreamRerunTest`` run
there at ``PACKET_CYCLES`` 1, and the other tests run at 32 lanes only. The other tests
take every size from one build and refuse to run on ``stream_mixed``.
``dv/units/ssn_node`` covers the node at every width.

Each group of ``dv/top/test_stream.py`` runs its tests in one simulation, which goes on
past a failed bound assertion, so every test still gives the verdict of its own checks.
``test_stream_assertions`` then requires that no bound assertion failed in the group. A
failure of the design is kept as a strict expected failure, a test in ``KNOWN_FAILURES``
or the assertions of a group by name in ``KNOWN_ASSERTIONS``, and any other assertion
failing in such a group fails the test. Both lists are empty at present.

``dv/top/test_stream_model.py`` checks the model alone: the field layout at 1, 8 and 32
lanes, packets through the builder and the monitor, codes 19 to 24 alone and in order,
the bandwidth statements of the specification for a large and a small die on 8 lanes
(``DIV`` 2 on the large die refused with 3 bus cycles by code 24, and with 2 by code 21
because its in part does not fit), hand-worked cases at the edge of the bandwidth rule,
the stream run edges of top-up, BIST and re-run sessions against the pattern timeline,
the schedule margins over two top-up sessions with a BIST session between them at every
``DIV``, a word held back in the tester schedule, the outcome of a stream error, and the
sizes of ``stream_mixed`` with its verdicts on the 3-cycle packet (``DIV`` 2 refused on
both dies, 4 and 8 accepted).

Memory BIST tests
-----------------

Every build of ``dv/top`` places one ``bdf_mbist_collar`` around one behavioural SRAM
(``dv/cut/bdf_tb_sram.v``) for each memory, clocked from the memory's domain clock, with
the collars chained from ``mbist_chain_si`` to ``mbist_chain_so``. The SRAM holds up to
eight injectable faults in the descriptor format of ``dv/model/mbist_sram.py`` and flags
any access with X or out-of-range inputs. The model runs the same session on its own
SRAM models and gives the whole bus stream with its cycle offsets, every chain bit in
both directions, the read and write count of every memory, every window word, the
applied repair of every collar, the result records, ``STICKY`` and ``irq``. The
testbench compares all of them. The memory builds are tabled in ``dv/top/builds.py``;
between them they reach both ends of every memory parameter range.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``KeyOnRunTest``
     - a memory session with repair on every memory with planted faults, then logic
       sessions and the exit, every window, record, status bit and ``irq``, and the
       repaired memories read back correctly through the functional ports in mission mode
   * - ``RepairCasesTest``, ``ReviewMapTest``
     - rows only, columns only, mixed, spares exhausted, failed after repair, and the
       sixteen-bit map with bit lines 3 and 9 and row 200 stuck
   * - ``RepairLoadTest``, ``RepairKeptTest``
     - repair load from window words, then a test with repair and a new fault; two repair
       sessions in one run; a second run without a cold reset; the repair kept through
       the functional reset and cleared by ``rst_n``
   * - ``StoppedDomainTest``
     - one memory selected with unselected collars in stopped domains before and after it,
       for a test and a repair load, every window and every domain's pulses
   * - ``PassLengthTest``, ``FailEveryCycleTest``
     - pass length of the smallest memory alone and of a mixed set at ``MBIST_PIPE`` 1
       and 2; a stuck column failing every read of a whole pass
   * - ``FaultClassTest``
     - each fault class of the specification's table detected or missed as stated
   * - ``MemoryConfigTest``, ``CheckOrderTest``
     - configuration codes 5, 16, 17 and 18 in their order, with no CUT-side change
   * - ``KeyAbortTest``, ``TapKeyAbortTest``, ``TimeoutAbortTest``, ``MemoryAbortTest``
     - ABORT over APB and the bridge and the timeout in the test pass, the verify pass, the
       chain shift and a repair load: bus to NOP, session end, exit, windows word by word
       old or new, applied repair, records
   * - ``ColdResetTest``, ``MemoryResetTest``, ``TapResetAbortTest``
     - ``rst_n`` in mid-pass and mid-shift, ``trst_n`` and a TAP reset of TAP-started and
       APB-started memory runs, each with an access on each port in the first cycle after
   * - ``LockedWriteTest``, ``MemoryLockTest``, ``TapWindowTest``, ``MemoryTapTest``
     - writes refused by the lock during a memory session; memory sessions programmed and
       started over the TAP, windows read through SIB 7
   * - ``LargeRepairTest``
     - the large build's memory table: a repair load of all 16 memories, then a test with
       repair and a test without repair of memories 1 to 3 and 5 to 15, with every window,
       status, record and collar repair output, the applied repair after each session and
       the length of every pass
   * - ``MemorySmokeTest``
     - a test with repair on every memory of the sweep builds

``LargeRepairTest`` is the ``large_repair`` group of ``dv/top/test_mbist.py`` and runs in
``make regress`` only. You can run it alone with ``pytest dv/top/test_mbist.py -k large_repair``.
It runs on the model of the ``rerun_large`` build, which the ``rerun_large`` group of
``dv/top/test_rerun.py`` also uses. That build has the large build's memory table, eight domains and ``MBIST_PIPE`` 2,
and differs from ``large`` only in its CUT (64 chains of 48 cells with one stuck cell),
which a memory session does not use. The ``large`` build itself would add a compile of its
524,288 scan cells and clock all of them in every cycle of the passes. Memories 0 and 4
(14 address bits) are left out of the tested set, because either would double every pass,
so they take part in the repair load only. Memory 12 of domain 4 then sets ``D`` to 8,192,
and a MATS+ pass on one background is 40,960 cycles. Bit 13 of ``mbist_cmd_addr``
therefore stays zero in every pass of the group. The repair words of the load include
fields that the collars must drop: a row and a column for memories 0 and 15, which have no
spares, and a row number wider than the 12 row bits of memory 12. The test with repair
uses the solid background and the test without repair the checkerboard. Each fault map
below was built for a known status and applied repair under the allocation rule. The test
checks the model against both, and the design against the model in every window, record
and repair output.

.. list-table::
   :header-rows: 1

   * - Memory
     - Spare rows, columns
     - Faults
     - Status after the test with repair, without repair
   * - 3
     - 3, 0
     - a cell in the loaded row 0x80, a cell in row 0x10
     - 2, 1
   * - 9
     - 4, 0
     - cells in rows 3, 511 and 200
     - 2, 1
   * - 12
     - 2, 0
     - row 0x800 stuck, a cell in the loaded row 5 (loaded as 0xF005)
     - 2, 1
   * - 5
     - 0, 2
     - cells in bits 2 and 17
     - 2, 1
   * - 10
     - 0, 1
     - bit 20 stuck at mux position 1
     - 2, 1
   * - 7
     - 2, 1
     - a rising transition in row 17
     - 2, 1
   * - 8
     - 3, 2
     - a cell in the loaded row 0x40, bit 7 stuck at mux position 2, row 300 stuck, a
       cell in row 9
     - 2, 1
   * - 11
     - 1, 2
     - three failing bits in one word of row 1, a cell in row 3
     - 2, 1
   * - 13
     - 3, 1
     - rows 10, 20 and 30 stuck, cells in rows 50 and 60
     - 3, 5
   * - 14
     - 4, 2
     - a cell in row 1, a cell in spare row 0
     - 4, 5
   * - 15
     - 0, 0
     - one cell
     - 3, 5
   * - 1, 2, 6
     - 1, 1 / 2, 2 / 1, 0
     - none, with a loaded repair
     - 1, 1

After the sessions memories 9, 5 and 8 are written and read back through their
functional ports in mission mode.

``dv/units/mbist_collar`` runs random fault maps through the collar at five spare mixes
and every ``COL_MUX`` and read latency, with the allocation taken from
``dv/model/mbist_bira.py``. ``dv/units/mbist_ctrl`` checks the controller's operation
stream, pass length, run domains, session end, aborts and chain master at two sizes and
two ``MBIST_PIPE`` values against the specification. ``dv/model/test_mbist_allocation.py``
compares the allocation rule with a brute-force optimal allocation (the full set with
``BDF_MBIST_EXHAUSTIVE=1``, a part of it in ``make test``).

Stream node tests
-----------------

``dv/units/ssn_node`` compares ``bdf_ssn_node`` with a reference of the node that is
written from the interface specification (Packetized streaming scan). The testbench plays
the tester and both FIFOs. A model transmit FIFO of 8 words presents its head on
``tx_valid`` and ``tx_word``, pops it on ``node_tx_take`` and empties itself on
``node_tx_empty_start``, and a model receive FIFO of settable capacity, drained at a
random rate, answers an offered word with ``rx_drop`` when it is full. While
``rx_emptying`` is high it drops every offered word, and in some runs it raises
``rx_drop`` for those words too, which must not set the overrun flag. The reference finds
the sync cycle, keeps the packet position, gathers the in part and fills the out part. At
every rising edge of ``ssn_clk`` the testbench compares ``ssn_data_out``,
``node_rx_valid`` with its word, ``node_tx_take``, ``node_in_step`` and ``node_overrun``
with the reference, and every lane outside the out part must show the input of two edges
earlier, in reset as well.

Each build runs every test in one simulation, and the pytest cases read their verdicts
from it, so a build is compiled once. The node has no bound checker of its own
(``bdf_ssn_checker`` is bound to ``bdf_ssn``), so these runs carry no assertions.

.. list-table::
   :header-rows: 1

   * - Build
     - ``SSN_WIDTH``
     - ``NUM_CHANNELS``
   * - ``w1_c1``
     - 1
     - 1
   * - ``w3_c2``
     - 3
     - 2
   * - ``w8_c2``
     - 8
     - 2
   * - ``w8_c16``
     - 8
     - 16
   * - ``w32_c16``
     - 32
     - 16

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``node_sync``
     - lane 0 high before the enable is ignored, the first lane-0 cycle after it is the
       sync, and lane 0 is data afterwards, with the field at offset 0 so that lane 0
       carries the valid bit
   * - ``node_disable_resync``
     - a disable at a random cycle of a packet, lane 0 ignored while the node is off, and
       a new sync at another offset and packet length
   * - ``node_reset_midstream``
     - ``ssn_rst_n`` for 1, 2, 5 and 9 cycles in a stream and once while off, with the
       bus passed through at its delay and the node out of step and off afterwards
   * - ``node_overrun``
     - a full FIFO emptied while words arrive with ``rx_drop`` high (no overrun), then
       overrun, the flag held while the FIFO drains and cleared by the disable
   * - ``node_full_rate``
     - a word each way in every packet at the smallest ``PACKET_CYCLES`` that holds the
       field, for receive only, transmit only and both, at the first, last and a random
       offset
   * - ``node_field_positions``
     - ``PACKET_CYCLES`` 1, 2, 3 and 256 and two random lengths for each part mix, every
       offset when fewer than 48 fit, otherwise both ends, cycle boundaries and random
       offsets, fields that end at the last bit of the packet included
   * - ``node_random_streams``
     - 24 streams with random fields, valid bits, FIFO capacity, drain rate and emptying,
       each ended by a disable or a reset
   * - ``node_disable_strict``
     - disables at every cycle of a packet with words in both directions, where the node
       must handle its field at every edge that sees ``node_on`` high

The specification leaves some cycle timing open, and the testbench accepts the following.

- ``node_on`` changes between 2 and 8 edges after the first edge that sees
  ``cfg_node_en`` change, and the reference takes ``node_on`` as the node's enable.
- From the first edge that sees ``cfg_node_en`` low to the first edge that sees
  ``node_on`` low, the node may still handle its field, or not. ``node_disable_strict``
  allows this at the last of these edges only. The out part of the two cycles and the
  word in flight when ``ssn_rst_n`` falls may also go either way.
- ``node_in_step`` and ``node_overrun`` may follow the reference one edge late.
- ``node_tx_empty_start`` is high for exactly one cycle within one edge of every fall of
  ``node_on`` outside reset.

``node_disable_strict`` passes on every build. A transmit word taken at the last edge
that sees ``node_on`` high, for an out part that spans later bus cycles, is sent only in
part, because the node sees its enable fall before those cycles. The emptying that the
disable starts clears the transmit FIFO, so the tester loses only that word.

Stream FIFO tests
-----------------

``dv/units/async_fifo`` tests ``bdf_async_fifo`` at the two depths of ``bdf_ssn``, 32
words (``u_rx_fifo``) and 8 words (``u_tx_fifo``), both with a ``WIDTH`` of 4, in one
harness (``tb_async_fifo``). Each FIFO has its own two clocks and two resets, and
``bdf_async_fifo_checker`` is bound to both through
``dv/units/async_fifo/bdf_async_fifo_bind.sv``. The scoreboard is written from the
interface specification (Packetized streaming scan, FIFOs) and the microarchitecture
(Streaming scan, FIFOs). Each side samples the outputs at the falling edge of its clock
and drives its inputs for the next rising edge. Write valid and read take are random on
fixed seeds, and a take is only made while ``rd_valid`` is high.

.. list-table::
   :header-rows: 1

   * - Side
     - Check
   * - write
     - a word offered with ``wr_full`` and ``wr_emptying`` low is accepted, ``wr_drop``
       is high exactly when a word is offered with ``wr_full`` high and ``wr_emptying``
       low, ``wr_full`` is high exactly when ``wr_free`` is 0, and ``wr_free`` plus the
       words held never exceeds the depth
   * - read
     - while ``rd_valid`` is high, ``rd_data`` is the oldest word held and ``rd_count`` is
       at least 1, ``rd_count`` never exceeds the words held, and ``rd_valid`` and
       ``rd_count`` are low in reset and during an emptying
   * - read
     - a word is presented at every read edge at least 4 read cycles after its write edge
       (or after the read side leaves reset), and a take at a count above one is
       followed by the next word at the next edge
   * - both, settled
     - after both sides have been idle for 8 cycles of the slower clock, ``rd_count``
       equals the words held, ``rd_valid`` is high exactly when a word is held, and
       ``wr_free`` is the depth less the words held
   * - emptying
     - every word accepted before the write side shows ``wr_emptying`` is removed, every
       later word comes out in order, the emptying ends only after the write side has
       shown the request, and an emptying started with both sides out of reset ends
       within 12 cycles of the slower clock

Words are also offered to the write side while it is in reset. The scoreboard does not
count them, so one that came out would show as a wrong word.

Every test runs at each of the clock pairings below, and each clock restarts at a random
phase whenever the pairing changes.

.. list-table::
   :header-rows: 1

   * - Pairing
     - Write period
     - Read period
   * - ``equal``
     - 16.0 ns
     - 16.0 ns
   * - ``read_faster``
     - 16.0 ns
     - 10.0 ns
   * - ``write_faster``
     - 10.0 ns
     - 16.0 ns
   * - ``read_slower``
     - 16.0 ns
     - 41.0 ns
   * - ``write_slower``
     - 41.0 ns
     - 16.0 ns
   * - ``near_equal``
     - 16.0 ns
     - 16.2 ns

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``fifo_traffic``
     - five mixes of write and take rates, both every cycle among them, each followed by
       a settled check
   * - ``fifo_full_and_empty``
     - the read side stopped while words are offered well past full, after which exactly
       the depth is held and every further word was dropped with ``wr_drop``, a drain to
       empty, and traffic held near full and near empty
   * - ``fifo_emptying``
     - emptying started at random read edges in traffic, at full and at empty, and a second
       start 1, 2, 3, 5 and 8 read cycles after the first while words are offered
   * - ``fifo_resets``
     - three rounds of a reset of both sides, asserted together in traffic and released
       1 and 4, 4 and 1 or a random number of cycles apart, a reset of the read side
       alone and a reset of the write side alone, with a word offered in the first write
       cycle after each reset and an emptying started in the first read cycle after a
       read-side reset

The specification says that the FIFOs are empty after ``rst_n``, which resets both sides,
but not what a reset of one side alone leaves behind. The testbench therefore has the
read side empty the FIFO after a lone reset, in the first read cycle after a read-side
reset and after or during a write-side reset. Until that emptying ends, the words held
are left unchecked, and only the drop rule and an empty read side in reset and during the
emptying are checked. The bound checker is held in reset until the write side shows the
request (``u_check_gate`` in the binding file), because it numbers the words from a reset
of both sides. Note that ``wr_free`` can exceed the depth in that time, which is harmless
because every word accepted then is emptied.

All four tests run in one simulation of about 9 s of CPU time, and the model takes about
16 s of CPU time to build without C++ optimization. ``test_bdf_async_fifo_second_seed``
runs them again at another Verilator seed.

Register file tests
-------------------

``dv/units/regfile`` tests ``bdf_regfile`` with all of its sub-blocks and the golden RAM
wrapper, behind ``bdf_apb_slave`` and the reset synchronizer, wired as in the block. The
testbench drives APB and the bridge request port, and plays the sequencer, the diagnosis
unit, the memory BIST controller and the stream node at the register file's own ports.
Expected values come from the register map in ``dv/model/regs.py``, which gives every
register's reset value, writable bits and access. ``bdf_lock_checker`` and
``bdf_answer_checker`` are bound through ``dv/units/regfile/bdf_regfile_bind.sv``. Every
access is checked for its answer, its error flag and, on APB, its number of wait states.
The build is the small one, and all tests run in one simulation on fixed seeds.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``register_map_after_reset``
     - every mapped word and its unmapped neighbours read after reset over both ports,
       then written with random data and strobes and read back, the sequencer-side
       outputs of every session, and ``CTRL`` words that are not a full key
   * - ``random_traffic``
     - 800 random reads and writes, a third of them from both masters at once with the
       bridge request offset by 0 to 2 cycles, then the whole map read back
   * - ``same_cycle_masters``
     - APB and bridge requests in the same cycle on one register, two START keys, and an
       APB START with a bridge ABORT
   * - ``lock_and_keys``
     - every write refused from both masters while busy, START refused while busy, the
       ABORT key from the bridge, ``STATUS``, sticky bits cleared only while idle, a
       START from the bridge shown in ``STATUS`` bit 2
   * - ``results_and_irq``
     - result records over a run of four sessions with one failing interval, a run ended
       by a configuration error that leaves them, and a run that clears them and is
       aborted, with ``ERROR_INFO`` after each run and ``irq`` rising two edges after a
       sticky event
   * - ``golden_arbitration``
     - goldens written and read from both masters while a prefetch comes every five to
       seven cycles, 2 to 4 wait states on APB, and every prefetch answered once with the
       entry asked for
   * - ``memory_and_stream_windows``
     - controller writes to every window word read over APB and the window read port,
       strobed master writes to words 5 to 7, words 0 and 1 cleared at START, the stream
       node fields refused while the node is enabled, stream status and counts
   * - ``reset_in_traffic``
     - ``rst_n`` in the setup or access phase of an APB write, with and without a bridge
       request, for 1 to 4 cycles. The APB outputs and ``irq`` are low while it is low,
       the held access ends with an error at the third edge after ``rst_n`` rises, the
       registers are back at reset with the goldens kept, and an access in the first
       cycle after the release completes normally

Some behaviour at these ports is internal to the block, and the testbench assumes the
following.

- The sequencer raises ``seq_busy`` in the cycle after ``rf_start`` and holds it for at
  least two cycles. The testbench allows the register file three cycles to see it fall.
- The result record written by ``diag_res_update``, ``seq_res_ran`` and
  ``seq_res_aborted`` is that of ``seq_session``, which the testbench keeps equal to
  ``seq_sess_sel``. ``diag_res_fail_first`` marks the first failing interval, and the
  testbench raises it at most once per session. Intervals are reported in order from 0.
- ``seq_res_clear`` clears every record and words 0 and 1 of every memory window.
- ``ERROR_INFO`` shows ``seq_cfg_code`` and ``seq_cfg_session`` from a configuration
  error, and ``seq_abort_source``, which the testbench holds from the abort until the
  next START.
- The memory BIST controller writes only the listed fields of a window word.

Compactor and MISR tests
------------------------

``dv/units/compactor`` chains ``bdf_compactor`` into ``bdf_misr`` and plays the shift
controller, the mask unit and the diagnosis unit around them. The testbench holds each
slice's ``cut_so`` and ``xmask_bits`` for a whole shift period at ``DIV`` 2, 4 or 8 and
pulses ``shift_slice`` once. Every MISR input word is compared with the model's
compactor (``dv/model/compactor.py``) applied to the masked slice, in order, and
``misr_state`` is compared with the model's MISR at every cycle. ``bdf_compactor_checker``
is bound through ``dv/units/compactor/bdf_compactor_bind.sv``. The builds are
``c32_m32`` (32 chains into a 32-bit MISR, one input per chain) and ``c100_m16`` (100
chains into a 16-bit MISR, so most chains feed three inputs).

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``sessions_against_model``
     - 12 sessions of BIST or top-up unloads with no mask, a sparse mask, a random mask
       or every chain masked, the MISR cleared after some loads and after each session,
       then a single one walked through every chain
   * - ``rerun_and_first_load``
     - no MISR input from the slices of load 0, of a re-run or of a raw unload, with a
       signature other than zero held meanwhile, then the clear
   * - ``reset_mid_unload``
     - ``rst_n`` with a slice in the pipeline, the MISR zero and no input while it is
       low, and a session started in the first cycle after the release

Run of one domain tests
-----------------------

The groups of ``dv/top/test_domain.py`` run on the small build, the reference CUT, the
sweep builds ``eight_domains`` and ``two_cells``, ``large_domains`` and the ``large``
build. Every run of ``D`` is checked against the model and against the entry and exit
tables of the specification, with the mission twin compared in every cycle and every
bound checker attached. ``large_domains`` has the large build's channels, ring and MISR
widths, sessions, memories and domain tables with 64 chains of up to 96 cells, and
domains of 96, 84, 72 and 60 cells (``DOMAIN_CHAIN_LEN``). The table lists the tests of
the handshake retry through the bridge, the aborts in the check and the entry, the
``STATUS`` states, stream mode and the large builds.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``BridgeRetryTest``
     - a run of ``D`` started over APB whose reset controller withholds ``rst_ack`` through two handshake timeouts, each with ``D`` stopped and isolated and ``STATUS`` in state 7 and each followed by the ABORT key through the bridge as the retry, taken between Update-DR and the end of the access. An ABORT through the bridge before the first timeout and one over APB before the second, in the wait that the first retry restarts, are ignored. The exit of ``D`` and the fourth invariant are checked up to idle
   * - ``ChipHeldAnswerRetryTest``
     - a whole-chip retry taken at the edge at which ``rst_ack`` rises, with ``rst_ack`` then held high for two handshake timeouts and a second ABORT key in that wait, which is ignored: the ``rst_req`` edges against the model's retry edges, ``cut_test_mode``, the domain outputs, the signature and ``STICKY``
   * - ``EntryAbortTest``
     - the ABORT key taken at each edge from the first that a second APB write reaches after START to the scan-on step, each run ending in its check with the chip untouched up to ``E`` - 3 and leaving after its entry through the exit of ``D`` from ``E`` - 2 on, then ``cut_iso``, ``cut_domain_test``, ``rst_domains``, ``rst_req`` and every domain clock checked and the twin compared, and ``rst_n`` in the check and after each entry step
   * - ``EntryTapResetTest``
     - a TAP reset of a TAP-started run of ``D`` pulled after each edge ``T`` from the START edge to one edge past the scan-on step, with the same checks, ending in the check up to ``T`` = ``E`` - 6 and after the entry from ``E`` - 4 on
   * - ``DomainStatusTest``
     - ``STATUS`` read back to back through the entry and the exit of runs of both domains at three read phases: state 2 at the isolate and close steps, 7 while ``rst_req`` waits for ``rst_ack``, 8 from the release to the unisolate step, 0 when idle, and the scope, ``D``, test mode and ``rst_req`` bits
   * - ``DomainStreamTest``
     - a whole-chip stream run entering at ``T0``, the same run with the ABORT key taken at ``T0`` - 3 (no test entry) and at ``T0`` - 2 (entry at ``T0``), and a run of ``D`` in pin mode and in stream mode with the node off and on, the stream runs isolating at ``T0`` and shifting two edges later than the whole-chip stream run, with the signatures, scan data and pattern period of pin mode
   * - ``DomainStreamRefusalTest``
     - every refusal of ``DomainRefusalTest`` in stream mode with the same code, and code 25 before code 19
   * - ``DomainLengthTest``
     - on ``large_domains``, a run of one domain of each length at ``DIV`` 2 and of the shortest at ``DIV`` 8, each pattern period ``L_D * DIV + WN`` within ``(L_D + 4) * DIV``, and the last signature equal to the model's
   * - ``DomainLargeRunTest``
     - on the ``large`` build itself, runs of domains 3 and 6 at ``L_D`` = 1024 with the same checks

An APB key is expected to end the run in its check when the register file takes it at
``E`` - 3 or earlier and to let the entry finish from ``E`` - 2 on, with nothing left open.
A TAP reset pulled after edge ``T`` counts as a key taken at ``T`` + 2 or ``T`` + 3, so
either outcome is accepted at ``T`` = ``E`` - 5 only. In the simulation that run ends in
its check, because the testbench pulls ``trst_n`` just after an edge. A read of ``STATUS``
that completes at edge ``c`` is checked against the state after edge ``c`` - 2 and after
``c`` - 1, and only where the two agree. A second APB write is taken at START + 2 at the
earliest, and a TAP reset pulled after the START edge counts as a key taken at START + 2
or later, so no test takes a key at the edge after START. Only a bridge key that meets an
APB START in the same cycle can be taken there.

Shift throttling tests
----------------------

The throttle model ``dv/model/throttle.py`` follows the unit edge by edge from the
monitor stimulus and the register writes, and gives the level in force in every cycle,
every shift pulse, slice edge and wait cycle of a throttled run, ``THR_STATUS``,
``THR_RUN``, ``THR_ADDED``, the refusal codes and the outcome of an abort in a wait cycle.
``dv/model/test_throttle.py`` checks it against hand-worked cases. The unit bench
``dv/units/throttle`` runs ``bdf_throttle`` at ``TEMP_WIDTH`` 6 and 16 against a cycle
reference of its own, with the counter saturation reached from a preloaded value. Its
``toggle_at_release`` test releases ``rst_n`` with the toggle high or low and its last
change long past, puts a critical or a level 0 code on the bus at the second or third
edge after the release, and checks that the code stays 0 and not valid at level 3 until
the next toggle change, which is taken at ``e0`` + 2. It also changes the toggle at the
first edge after the release, which takes no code, and at the second, which is taken at
the fourth edge.

The groups of ``dv/top/test_throttle.py`` run on the small build. Each scenario first
runs once unthrottled, and the throttled run must then give the same records,
signatures and sticky bits, with every shift pulse, ``cut_se`` change and stop edge at
the cycle that the model gives. The sensor and the warning change on the falling edge of
``clk``, so the edge that samples them is known exactly.

.. list-table::
   :header-rows: 1

   * - Group
     - What it checks
   * - ``throttle_levels``, ``throttle_divs``
     - constant levels 0, 1 and 2 at ``DIV`` 2, 4 and 8, and a hold at level 3 released
       with the next pulse at ``R`` + 1 + ``H``
   * - ``throttle_changes``
     - level changes at a shift pulse, inside a period, inside a capture window, in the
       last period and in the exit, the warning with its hold, a stale code in a run, and
       aborts by the key, the timeout and the critical flag in a held period
   * - ``throttle_check``
     - refusals 29, 30 (before the first conversion and with a stale code) and 31, the
       code walked across each threshold and its hysteresis edge, and a sensor on a
       free-running clock of its own, checked by signatures, records and the period rules
   * - ``throttle_topup``
     - a top-up run at level 3, which throttling must leave at full rate
   * - ``throttle_resets``
     - the first access after ``rst_n`` with throttling on, a toggle left high through
       ``rst_n`` with a critical or a level 0 code put on the bus after the release
       (``THR_STATUS`` not valid and START refused with code 30 until the next toggle
       change), a toggle falling while ``rst_n`` is low, and toggle changes at the unit's
       first edge (no code) and second edge (code taken, START refused with code 31)
   * - ``throttle_tap``
     - the first bridge access after a TAP reset, and a TAP-started run held at level 3
       and ended by ``trst_n``
   * - ``throttle_twin``
     - a throttled and a held run of domain 1 with the mission twin compared in every
       cycle

The bound checker ``bdf_thr_checker`` allows wait cycles only in throttled BIST loads,
and requires the gates of the domains under test closed, their ``cut_se`` high and no
slice edge or pulse in each of them, and a level below 3 at every throttled slice edge.
Its cover points take every level at a throttled pulse, a level change at each change
point, codes 29 to 31 and the abort sources in a wait cycle.

Parallel runs
-------------

``make test`` runs pytest with pytest-xdist, one worker per core that ``nproc`` reports,
and deselects the tests marked ``regress`` (``-m "not regress"``). ``make regress`` runs
the same way with every test. A test belongs to CI unless it carries
``pytest.mark.regress``, so a new test file runs in ``make test`` without further work.
The top-level modules list their regress groups in ``REGRESS_GROUPS``, which marks their
tests and which ``dv/cover/report.py`` reads to leave their coverage files out. These are
the regress groups:

.. list-table::
   :header-rows: 1

   * - Group
     - Build
     - Why it leaves CI
   * - ``large`` (``test_top.py``)
     - ``large``
     - its compile takes about 500 s of CPU time at ``-O0``, and its run clocks 524,288 scan cells
   * - ``large_repair`` (``test_mbist.py``)
     - ``rerun_large``
     - about 17 minutes of CPU time, and the build's compile about 350 s
   * - ``rerun_large`` (``test_rerun.py``)
     - ``rerun_large``
     - it would keep the ``rerun_large`` compile in CI for one group
   * - ``reference_long`` (``test_top.py``)
     - ``reference_cut``
     - its build is compiled for this group alone (about 290 s of CPU time with the run), and the small build checks the same interval signatures
   * - ``large_domains`` (``test_domain.py``)
     - ``large_domains``
     - its build is compiled for this group alone (710 s of CPU time at ``-O0``), and ``eight_domains`` checks the pattern period of unequal domains in CI
   * - ``large_runs`` (``test_domain.py``)
     - ``large``
     - it needs the ``large`` compile (781 s of CPU time at ``-O0``), and its two runs take 509 s of CPU time
   * - ``small_second_seed`` (``test_top.py``)
     - ``small``
     - it runs ``RegisterAccessTest``, ``BistRunTest`` and ``MidSessionResetTest`` of ``make test`` again at another initial-state seed, where every group already starts from a seed of its own
   * - ``wide``, ``wide_timing`` (``test_top.py``), ``wide`` (``test_mbist.py``)
     - ``wide``
     - its compile takes 1,215 s of CPU time at ``-O0``, the most of any build, and its three groups 386 s. ``eight_domains_timing`` runs ``TimingTest`` over eight domains in CI
   * - ``middle``, ``narrow_ring``, ``long_chains`` (``test_top.py`` and ``test_mbist.py``)
     - the sweep builds of the same names
     - each is compiled for two smoke tests (263, 261 and 170 s of CPU time), and ``two_cells`` keeps the small end of every range in CI
   * - ``small_pipe2_pass_length`` (``test_mbist.py``)
     - ``small_pipe2``
     - its build is compiled for this group alone, which repeats ``PassLengthTest`` of ``small_pass_length`` at ``MBIST_PIPE`` 2
   * - ``rerun_odd_groups`` (``test_rerun.py`` and ``test_mbist.py``)
     - ``rerun_odd_groups``
     - 217 s of CPU time for a build of its own. ``rerun_small`` runs the re-run checks in CI at three fill settings, without an X cell, and ``rerun_two_cells`` runs ``RerunSweepTest``
   * - ``stream_small8`` (``test_stream.py``)
     - ``stream_small8``
     - 556 s of CPU time, repeating the top-up and re-run tests of ``stream_small`` at 8 lanes, which ``stream_mixed`` also runs on an 8-lane bus
   * - ``stream_narrow``, ``stream_narrow_raw`` (``test_stream.py``)
     - ``stream_narrow``
     - 175 s of CPU time for the field test at one lane, which ``stream_small`` runs at 32, and the long-packet test, which runs on this bench only
   * - ``tap_windows`` (``test_mbist_resets.py``)
     - ``small``
     - 156 s of CPU time, repeating the memory sessions of ``MemoryTapTest`` with every window read through SIB 7
   * - ``small_bridge_retry`` (``test_domain.py``)
     - ``small``
     - 110 s of CPU time, repeating the handshake retry of ``small_retry`` with the key sent through the bridge
   * - ``s4c2`` (``dv/units/mbist_collar``)
     - the collar at 128 data bits
     - 417 s of CPU time for its compile and run, where the other five configurations reach the same lines

The CPU times are those of the idle eight-core run in the timing table of Results and
known issues (Test time and the regress tests).
Without these groups ``make test`` still reaches every line, every cover point and the
same branches, all but the two named under Results (``make coverage`` on the data of a
``make test`` run with these groups left out). The re-run's ``cut_si`` comparison runs
in CI on ``rerun_small``, the 8-domain pulses on ``eight_domains``, the 64-bit ring and
MISR on the large die of ``stream_mixed``, and ``MBIST_PIPE`` 2 on that die and 4 on
``two_cells``. Every mutant row's test stays in ``make test``.

``make test`` runs one pytest-xdist worker per core that ``nproc`` reports, and
``make formal`` and ``make mutants`` one job per core. ``FORMAL_JOBS``, ``MUTANT_JOBS``
and ``MUTANT_PROOF_JOBS`` set the jobs of each. Each simulator build is compiled once and
shared by every test that uses it. You can set another number with ``TEST_JOBS`` (``TEST_JOBS=0`` runs in one process), and
``JOBS`` sets the jobs of ``make test``, ``make formal`` and ``make mutants`` at once. Every
top-level group, re-run group and unit bench configuration is a pytest test of its own, and
a worker is given the next one only when it is about to run out. The groups of
``dv/top/test_top.py`` start first, because their builds take longest to compile (in
``make regress`` the large build and its long run are the longest chain of the suite). The other tests of ``dv/top`` follow, then those of
``dv/units``, ``dv/targets`` and ``dv/cut``, and the model tests fill the time that is left.

``test_bdf_seq_second_seed`` of ``dv/units/seq`` is marked ``regress`` for the same
reason as ``small_second_seed``.

``run_cocotb`` in ``dv/common/runner.py`` builds each configuration once, into
``$BDF_BUILD_DIR/sim/<simulator>/models/<build>-<digest>``. The digest covers the sources,
include folders, parameters, defines and build options, so two test modules that use the
same configuration (``test_top.py`` and ``test_jtag.py`` on the small build, for example)
share one model. A lock file beside the folder lets one worker build while the others
that need the model wait and then use it. Once a Verilator model is built, everything in
its folder but the executable is deleted, because the generated C++, objects and
precompiled headers take up to 1.1 GB for one model and the suite builds over fifty. A file
``bdf_model.sha256`` beside the executable holds a digest of the configuration, the
Verilator and cocotb versions and the contents of every source and include file. A worker
that finds the same digest runs the executable as it is, and any other digest, or none,
builds the model again from an empty folder (``BDF_KEEP_MODEL_FILES=1`` keeps the
generated files, for debugging). ``dv/mutants/run.py`` deletes the models of a mutant's
copy once its row has a verdict. When ``ccache``
is on ``PATH``, the C++ of every model is compiled through it, with its cache in
``$BDF_BUILD_DIR/ccache`` (``BDF_CCACHE=0`` turns it off). In ``make test`` the hits are
mostly the Verilator runtime files, which every model compiles again, and in
``make mutants`` most of the objects of a mutant's model. Each simulation
runs in a folder of its own, ``sim/<simulator>/<module>/<build>/<run>``, and writes its
coverage counters to ``coverage/<module>/<build>/<run>.dat``. The run name is the
``run_name`` argument, or the test names joined by ``+`` when it is not given. Two
simulations that can run at the same time must differ in module, build or run name.

Tests that use one module or session fixture are sent to one worker, which runs the
fixture once, and ``pytest.mark.xdist_group`` keeps other tests together in the same way.
The groups are read by ``dv/conftest.py``, and the test ids stay as they are.

A new test group of the top level is written like ``dv/top/test_top.py``:

- Each simulation is one pytest test, parametrized by the group name, which calls
  ``run_build`` with ``run_name`` set to the group name. Groups that run the same tests on
  the same build would otherwise share a folder and a coverage file.
- Groups of one build share its model without further work. A build that takes long
  should be the first group in the table, so that its model is started early.
- Several pytest tests that read the results of one simulation get it from a module
  fixture, or carry one ``pytest.mark.xdist_group`` name and keep the results in a module
  cache, as ``dv/top/test_rerun.py`` does.
- ``dv/cover/report.py`` lists the coverage files that it expects, so a new module is
  added there.

Invariants
==========

.. list-table::
   :header-rows: 1

   * - Invariant
     - Checked by
   * - no X enters the MISR
     - ``bdf_misr_checker`` (four-state simulators with concurrent assertions), the X monitor of ``dv/top`` in the Icarus runs (``FourStateTest``, ``UnmaskedXTest``), and in Verilator random values on every X source, so an unmasked X cell changes the signature that the model predicts
   * - each enabled domain gets exactly its programmed pulses, none clipped
     - ``bdf_occ_checker``, ``bdf_shift_checker`` and the pulse monitor of ``dv/top``
   * - mission mode only through reset, with scan enable low
     - ``bdf_top_checker``, ``bdf_seq_checker`` and the exit checks of ``dv/top``
   * - mission mode of each domain only through its own reset, with scan enable low
     - ``bdf_domain_checker`` (``a_domain_mission_through_reset``, ``a_domain_scan_in_test``)
   * - in a run of ``D`` every other domain keeps its clock and sees no scan enable, test mode, isolation, reset or test point from the block
     - ``bdf_domain_checker`` (``a_other_*``) and the four ``domain`` proofs

Corner cases
============

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - reseed in the same window as a checkpoint
     - ``ReseedCheckpointTest``
   * - abort during capture
     - ``AbortTest``, ``RerunAbortTest`` (re-run windows) and ``dv/units/seq``
   * - TAP reset in mid-session
     - ``TapStartTest`` and ``dv/units/seq``
   * - a single chain of two cells
     - ``BuildSmokeTest`` on the two-cell build, ``RerunSweepTest`` on ``rerun_two_cells``
   * - all chains masked
     - ``StaticMaskTest``
   * - one domain disabled inside a multi-domain capture
     - ``TimingTest``

Resets alone
============

Each reset is applied while the other clock domain keeps running and traffic is in
flight. After each one, an IDCODE scan starts in the first ``tck`` cycle, an APB access
has its setup phase in the first ``clk`` cycle that the block accepts, and a bridge access
follows.

.. list-table::
   :header-rows: 1

   * - Reset
     - During an APB access
     - During a bridge access
     - During a run
   * - ``rst_n``, ``trst_n`` high
     - ``ResetAloneTest``: ``PREADY``, ``PSLVERR``, ``PRDATA`` and the CUT-side outputs low while ``rst_n`` is low, the access refused at the third edge after the release, then the reset value read back; ``ApbResetTest``: the same for a write, a read and a START key in their setup or access phase, each followed back to back by another access
     - ``BridgeResetTest``: busy while ``rst_n`` is low, then status error
     - ``ResetAloneTest`` (top-up run, ``chan_strobe`` low and ``cut_clk`` following ``clk`` while an IDCODE scan runs), ``MidSessionResetTest``
   * - ``trst_n``, ``rst_n`` high
     - ``ResetAloneTest``: asserted in Shift-DR during APB traffic, every access checked, ``tdo_en`` and ``tdo`` low at every ``tck`` edge while ``trst_n`` is low
     - ``BridgeResetTest``: the access is dropped and the next request gets its own answer
     - ``TapStartTest``: a TAP-started run is aborted, an APB-started run goes on
   * - TMS reset, ``rst_n`` high
     - ``ResetAloneTest``: from Shift-DR during APB traffic
     - ``ResetAloneTest``: after Update-DR of a read and a write, the segment captures idle with zero fields, the next request gets its own answer
     - ``TapStartTest``

The scoreboard checks every APB access during which ``rst_n`` fell against the rule of
the specification: ``PSLVERR`` high and ``PRDATA`` zero at the third edge after ``rst_n``
rises, and no effect on the registers that later reads could show.

Random initial state
====================

Every Verilator run starts from random values in every variable (``--x-assign unique``,
``--x-initial unique`` and ``+verilator+rand+reset+2``). The seed is fixed per run and
printed by the runner, so a failing run can be repeated. Each group of ``dv/top`` takes a
seed derived from its name, so the groups start from different states. The
``small_second_seed`` group runs ``RegisterAccessTest``, ``BistRunTest`` and
``MidSessionResetTest`` again at seed 2, in ``make regress`` only, because the groups
of ``make test`` already run these tests on the same build from states of their own.
``InitialStateTest`` shows that the seed takes effect, because the golden RAM is not
reset: its unwritten words must repeat under one seed and differ between two. The unit
tests of ``dv/units`` run at seed 1, and ``test_bdf_occ_second_seed`` and
``test_bdf_seq_second_seed`` (the latter in ``make regress`` only, for the same reason)
run one build of each again at another seed.

Each module's copy of a port starts from its own random value, so a clock could rise and
a reset could stay low without a falling edge at time zero. The testbench therefore holds
``clk`` and ``tck`` off (``tb_clocks_on`` in ``bdf_tb_top``) and both resets high for one
period, then asserts both resets and starts the clocks one period later. The monitors
check from the reset on. The unit benches do the same with ``clk`` and ``rst_n``. The
clock controller harness gates ``clk`` with its own ``tb_clocks_on``, and the sequencer,
which is its own top level, gates only the clock of its bound checker
(``u_clock_hold`` in ``dv/units/seq/bdf_seq_bind.sv``).

Coverage
========

Every Verilator build of ``make test`` carries line, branch and cover point counters
(``--coverage-line`` and ``--coverage-user``), and each simulation writes its counts to
``$BDF_BUILD_DIR/coverage``, one file per build and test group. ``make coverage`` merges
these files with ``verilator_coverage`` and reports them with ``dv/cover/report.py``.
It runs ``dv/units`` and ``dv/top`` again only when a file is missing or older than the
RTL. You can build without counters by setting ``BDF_COVERAGE=0``, which ``make mutants``
does for its copies.

Line and branch points are the ones Verilator places. A line point is a block of
statements, including every case item, and a branch point is one arm of an ``if``
(the missing ``else`` included) or of a conditional operator. Only the RTL under ``rtl/``
is counted. The testbench, the CUT fixtures and the checkers under ``rtl/sva`` are built
without line counters (``dv/cover/bdf_coverage.vlt``). A point of a module counts as
hit when any instance of the module hits it. A generate branch that a build does not
elaborate has no points in that build.

The figures are kept per build and merged as follows. The target is 90% of the lines and
90% of the branches, and the report fails on a target figure below it.

.. list-table::
   :header-rows: 1

   * - Figure
     - Runs merged
     - Target
   * - ``small``
     - the top-level, TAP, re-run and memory BIST tests on ``rtl/bdf_lbist_small.f`` (testbench builds ``small``, ``small_cpu``, ``unequal``, ``rerun_small`` and ``small_pipe2``), the two-die stream groups on that file list (``stream_small``) and the unit benches
     - 90%
   * - ``units``
     - the unit benches of ``dv/units`` alone
     - none
   * - ``large``, ``reference``, each sweep build and each other re-run build
     - the top-level tests of that build alone, which are a smoke test on most of them
   * - ``stream_small`` and ``stream_narrow``
     - the two-die stream groups of ``dv/top/test_stream.py`` on that build alone
     - none
     - none
   * - ``all``
     - every run above
     - 90%

Exclusions are listed in ``dv/cover/exclusions``, one line each with the file, the source
text of the excluded line and the reason. A line that opens a function stands for the
whole function, and ``*`` for the whole file. An entry that matches no point fails the
report, so an entry cannot outlive its line. The present entries are the constant
functions that compute localparams (the polynomial and phase shifter tables, the
compactor columns, the injection points, the register and result window masks, the memory
BIST algorithm table, the memory table check and the collar's odd bit mask), which run
only at elaboration, the ``default`` item of the sequencer state case, which no state
reaches, and the start address of a downward first element in ``rtl/bdf_mbist_ctrl.v``,
because the first element of every algorithm sweeps upwards. The report also writes every
missed point of each figure to ``$BDF_BUILD_DIR/coverage/missed``, and
``dv/cover/report.py --per-file`` prints the figures of each source file of the ``all``
figure.

Cover points
------------

The cover points are ``cover property`` statements in six bound cover checkers and in
``bdf_shift_checker``. ``bdf_seq_cover`` is bound to ``bdf_seq`` in the top level and in the
sequencer benches, and ``bdf_top_cover`` and ``bdf_domain_cover`` to ``bdf_lbist_top``.
``bdf_mbist_cover`` is bound to ``bdf_mbist_ctrl`` and ``bdf_mbist_collar_cover`` to every ``bdf_mbist_collar``, in the
top level and in the two memory BIST benches (``rtl/sva/bdf_mbist_cover_bind.sv``).
``bdf_ssn_cover`` is bound to ``bdf_ssn`` (``rtl/sva/bdf_ssn_bind.sv``).
``bdf_shift_checker`` is bound to ``bdf_lbist_top`` and placed in the clock controller
bench and the sequencer stream bench.

A point is named from the innermost ``u_*_cover`` or ``u_*_checker`` instance down
(``u_seq_cover.cover_cfg_div``, ``u_shift_checker.cover_load_wait``), which gives the same
name in every bench and every die. The hits of every instance and every run are added
under that name, so a copy of a point in a bench that never reaches it is no failure as
long as another bench hits it. ``dv/cover/cover_points`` lists the names that must be hit
at least once. A listed point that is missing from the data, a point with no hits and a
point that is not listed all fail the report. A new session mode adds its three DIV
points to the checker and to the list.

.. list-table::
   :header-rows: 1

   * - Group
     - Points
   * - session mode and DIV
     - a capture slot in BIST, top-up and diagnostic re-run sessions at DIV 2, 4 and 8
   * - capture pulses
     - one, two, three and four pulses in a window, for every domain index (indices 2 to 7 come from the eight-domain builds)
   * - fill
     - a BIST load at each fill setting (off, 1/2, 3/4, 7/8, 15/16)
   * - corner cases
     - reseed and interval end in one window, an abort arriving during a capture pulse, a TAP reset aborting a session, a capture on the build with one chain of two cells, an unload with every chain masked, a capture with a domain left out, and one with a domain left out while at least two capture
   * - configuration errors
     - each code from 1 to 18
   * - abort
     - an abort arriving in the configuration check, test entry, session setup, lead-in, load, capture window and tail, an ABORT key ignored in the exit handshake, an abort taking effect at each of the two decision points, and the ABORT key, timeout and TAP reset sources
   * - exit handshake
     - normal release, handshake timeout, release after a timeout, and ``rst_n`` during the handshake
   * - diagnostic re-run
     - an abort arriving in a raw unload and in the fast-forward, a re-run of an interval that starts on a reseed after pattern 0 (its fast-forward takes no step), and a ``chan_strobe`` of a raw unload with ``chan_in`` data on a channel at or above ``NUM_CHAINS`` (builds with more channels than chains)
   * - memory sessions
     - a test, a test with repair and a repair load run to their end, a test pass of each algorithm, a READ or WRITE with each background, and an UPDATE on the bus
   * - memory aborts
     - an abort taking effect in a pass, in a chain shift, and in the first shift of a repair load
   * - collar bus
     - a selected collar idling on an address beyond its depth, a SHIFT reaching an unselected collar, and a test fail arriving with the fail count at 65535
   * - collar status
     - each status from 1 to 5 reached
   * - allocation rule
     - a row must-repair, a column must-repair, a full pending table, a pending entry resolved at PASS_END to a spare row and to spare columns, and an overflow in a pass and in the resolution
   * - streaming scan
     - a node coming into step, an overrun, a receive word and a transmit word in two cycles in a row with packets of one cycle, a full receive FIFO and a full transmit FIFO, an emptying of each FIFO run to its end, a receive word dropped by an emptying, and an emptying start that waits for the previous answer to fall
   * - stream configuration errors and aborts
     - each stream configuration error code (timeout, overrun, field, receive off, transmit off, bandwidth), an abort arriving in the stream entry wait, and an abort raised by a stream error
   * - stream waits
     - a load, INIT and raw unload wait of the shift controller without an abort, and an abort arriving in each of them, the one in the INIT wait with a capture pending
   * - run of one domain
     - each entry step (isolate, close, test mode, scan on) and exit step (stop, request, release, unisolate, end request, idle) of ``D``, a handshake retry in a run of ``D`` and in a whole-chip run, each refusal code from 25 to 28, and an abort of a run of ``D`` by the ABORT key, the timeout and a TAP reset

Results
-------

``make coverage`` gave these figures from the data that ``make test`` wrote in a
clean-clone ``.ci/run`` on two pytest-xdist workers, with the regress groups left out. The
four-state builds run in Icarus and write no coverage data, so they are not merged.

.. list-table::
   :header-rows: 1

   * - Figure
     - Runs
     - Lines
     - Branches
     - Target
   * - ``small``
     - 94
     - 100.0% (515 of 515)
     - 99.5% (724 of 728)
     - 90%, met
   * - ``units``
     - 35
     - 99.7% (390 of 391)
     - 99.0% (566 of 572)
     - none
   * - ``eight_domains``
     - 2
     - 71.0% (365 of 514)
     - 63.9% (464 of 726)
     - none
   * - ``reference``
     - 1
     - 70.7% (364 of 515)
     - 63.2% (460 of 728)
     - none
   * - ``reference_cut``
     - 5
     - 73.4% (378 of 515)
     - 67.2% (489 of 728)
     - none
   * - ``rerun_two_cells``
     - 1
     - 74.7% (381 of 510)
     - 65.1% (470 of 722)
     - none
   * - ``stream_mixed``
     - 3
     - 80.9% (416 of 514)
     - 74.2% (542 of 730)
     - none
   * - ``two_cells``
     - 3
     - 78.0% (398 of 510)
     - 75.2% (543 of 722)
     - none
   * - ``all``
     - 109
     - 100.0% (515 of 515)
     - 99.5% (728 of 732)
     - 90%, met

All 168 listed cover points were hit. Every line was reached, and four branches were
missed. Each is counted and not excluded.

- The re-read of a golden write step that a prefetch has stalled
  (``rtl/bdf_regfile_golden.v``) is not expected to be reachable, because writes are
  refused from START on and a prefetch only comes in a session.
- The ``else`` of the start test in the idle step of ``rtl/bdf_seq_rerun.v`` is not
  expected to be reachable either, because the sequencer enables the re-run steps only in
  the cycle after the start.
- The settle count of the entry of a run of one domain (``rtl/bdf_seq.v``) never counts
  down, because ``ISO_SETTLE_CYCLES`` is 2.

The counters cost CPU time. Run from empty build folders with ``BDF_COVERAGE=0`` and
``1``, the unit benches took 409 s and 522 s of CPU time (28% more), the TAP tests 165 s
and 175 s (7%), the small build's top-level groups 206 s and 238 s (16%) and the
``middle`` build 101 s and 122 s (20%), which is 20% over the four. Wall-clock times were
not compared, because the machine's load changed several-fold between the runs.

Formal proofs
=============

``make formal`` runs the SymbiYosys proofs of ``dv/formal`` with ``dv/formal/run.py``,
one per core that ``nproc`` reports (``FORMAL_JOBS``). Each proof elaborates a few units at small sizes inside a wrapper that
drives their inputs the way the rest of the block does, and checks immediate assertions
of one expression each. Yosys reads the RTL with ``read_slang``. The target fails on any
result other than PASS, so a time-out, an undecided proof and a tool error are failures.
Each proof leaves its sby folder and log in ``$BDF_BUILD_DIR/formal``, and you can run
single proofs by name, for example ``python3 dv/formal/run.py lock``.

Register values that the sequencer would latch (the pulse program, DIV, ``SE_PRE`` and
the session fields) are flops in the wrappers that have no reset and hold their value,
so every proof holds for every legal value they can start with. The wrappers hold ``rst_n`` low in the
first cycle only, except the bridge proofs. Both resets are free in ``bridge_once``,
``bridge_access`` and ``bridge_answer``, and held high from the start in ``bridge_settle``.

.. list-table::
   :header-rows: 1
   :widths: 14 22 34 12 18

   * - Proof
     - Units and sizes
     - Property
     - Engine
     - Depth
   * - ``occ_pulses``
     - ``bdf_shift_ctrl``, ``bdf_occ``; 2 domains, ``L`` = 2
     - In every capture window each domain in the set gets exactly ``COUNT_d`` pulses in
       consecutive cycles, none before slot ``START_d``, and a domain outside the set gets
       none. Outside the windows every domain pulses together. ``seq_stop`` is free, so
       an abort can come in any cycle.
     - ``abc bmc3``
     - 72 cycles, bounded
   * - ``occ_gate``
     - ``bdf_occ``, ``bdf_clock_gate``; 2 domains
     - The gate enables change only at a rising edge of ``clk`` (outside reset), and every
       ``cut_clk`` edge comes with the same edge of ``clk``. A second gate whose enable
       settles at any time during the high phase still gives whole pulses.
     - ``abc pdr``, multiclock
     - unbounded
   * - ``mask_misr``
     - ``bdf_xmask``, ``bdf_compactor``, ``bdf_misr``; 20 chains, 16-bit registers
     - Two compactor and MISR copies whose ``cut_so`` differ only in the chains that the
       slice's mask covers keep equal signatures. The MISR takes only slices of an unload
       after load 0 and holds between them, and it never takes a slice of a re-run
       session. The mode and ``shift_raw_slice`` are free in every cycle.
     - ``abc pdr``
     - unbounded
   * - ``seq_exit``
     - ``bdf_seq`` (with ``bdf_seq_rerun``), ``bdf_shift_ctrl``, ``bdf_occ``; 2 sessions,
       2 domains, 2 chains on 1 channel, ``L`` = 2
     - ``cut_test_mode`` falls only while ``rst_req`` is high and ``rst_ack`` has passed
       its synchronizer, with every ``cut_se`` low. While the request waits, every
       ``cut_se`` and every gate enable is low. ``rst_ack``, ABORT, START and the TAP
       reset level are free.
     - ``abc bmc3``
     - 160 cycles, bounded
   * - ``seq_response``
     - as ``seq_exit``
     - Every run of BIST and top-up sessions ends with done or a configuration error
       within 80 cycles of the rise of busy, when ``rst_ack`` follows ``rst_req`` within
       3 cycles.
     - ``abc bmc3``
     - 90 cycles, bounded
   * - ``domain_scope``
     - ``bdf_seq`` (with ``bdf_seq_rerun``), ``bdf_shift_ctrl``, ``bdf_occ``,
       ``bdf_tp_ctrl``; 2 sessions, 2 domains, 2 control and 2 observe points, ``L`` = 2
     - In a run of ``D``, the scope and ``D`` taken at the START edge hold in every busy
       cycle, and every other domain's ``cut_domain_test``, ``cut_iso`` and
       ``rst_domains`` are low.
     - ``abc pdr``
     - unbounded
   * - ``domain_clock``
     - as ``domain_scope``
     - In a run of ``D``, every other domain's gate enable is high and its capture hit is
       low.
     - ``abc pdr``
     - unbounded
   * - ``domain_scan``
     - as ``domain_scope``
     - In a run of ``D``, every other domain's ``cut_se`` is low.
     - ``abc pdr``
     - unbounded
   * - ``domain_points``
     - as ``domain_scope``
     - In a run of ``D``, the enable of every test point outside ``D`` is low.
     - ``abc pdr``
     - unbounded
   * - ``lock``
     - ``bdf_apb_slave``, ``bdf_regfile``; 1 session, 2 goldens, 16-bit registers,
       ``TEMP_WIDTH`` = 6
     - Two register files see the same traffic, except that every write under the lock
       other than the full ABORT key may carry any address, data and strobes in the
       second copy. Every output of the two copies stays equal.
     - ``abc scorr -F 3; pdr``
     - unbounded
   * - ``bridge_once``
     - ``bdf_jtag_bridge`` and its halves; 2 segments
     - An answer goes only to a segment that waits for one, and to one segment at a time,
       across resets of either side.
     - ``abc pdr``, multiclock
     - unbounded
   * - ``bridge_access``
     - as ``bridge_once``
     - The register file takes each request at most once.
     - ``abc pdr``, multiclock
     - unbounded
   * - ``bridge_answer``
     - as ``bridge_once``
     - The answer that completes a request is the register file's answer to that request,
       or the error answer after an ``rst_n`` reset during the request or within three
       ``clk`` edges of its release.
     - ``abc pdr``, multiclock
     - unbounded
   * - ``bridge_settle``
     - ``bdf_jtag_bridge`` and its halves; segments free
     - From any value of every bridge flop, with no new request and a register file that
       answers within 8 ``clk`` edges, the request, both synchronizers, the ``clk`` half's
       state and acknowledge and ``bridge_req_valid`` are at their reset values after 21
       rounds and stay there.
     - ``abc pdr``, multiclock
     - unbounded
   * - ``regfile_answer``
     - ``bdf_regfile``; 1 session, 2 goldens, 16-bit registers
     - A bridge request that stays high is answered by the 8th ``clk`` edge after it
       rises. Both request ports, their addresses and data, the lock and every
       sequencer, diagnosis and throttle monitor input are free in every cycle, and
       golden prefetches come at least 5 cycles apart.
     - ``abc pdr``
     - unbounded
   * - ``mbist_bus``
     - ``bdf_mbist_ctrl``; 1 memory, 4 address bits, ``MBIST_PIPE`` 2; session fields,
       abort and chain data free
     - Every field is zero in a NOP cycle, nothing but NOP leaves while no memory session
       runs, a read or write comes only inside a pass that PASS_START opened with the
       same pass and repair fields, no pass opens inside another, and CAPTURE, SHIFT and
       UPDATE come only in the chain phase.
     - ``abc pdr``
     - unbounded
   * - ``bira``
     - ``bdf_mbist_bira``; 4 data bits, 2 row bits, 2 spare rows, 2 spare columns; fails,
       passes and loads free
     - No two spare rows or spare columns hold the same row or bit, and a row or bit that
       a spare already covers is never given another spare.
     - ``abc pdr``
     - unbounded
   * - ``async_fifo``
     - ``bdf_async_fifo``; 4 entries of 2 bits, both clocks free
     - Every accepted word comes out once, in order and with its data, unless an emptying
       removes it. No word is presented or counted that the FIFO does not hold, and no
       word is accepted into a full FIFO. An emptying removes exactly the words accepted
       before the write side saw the request, so no word from before it appears after it
       and no word accepted after the write side saw the request low is lost.
     - ``abc pdr``, multiclock
     - unbounded
   * - ``async_fifo_time``
     - as ``async_fifo``, no start during an emptying
     - An emptying ends (``rd_emptying`` low) within 12 rounds of the edge that raises
       its request, where a round holds at least one rising edge of each clock.
     - ``abc pdr``, multiclock
     - unbounded
   * - ``thr_counters``
     - ``bdf_throttle``; ``TEMP_WIDTH`` = 6
     - The run counters are zero after ``rst_n`` and after START. Each wait cycle of a
       throttled run adds one to ``thr_added``, which then holds at all ones, and
       ``thr_max_level`` is the highest level of any cycle of a throttled run.
     - ``abc pdr``
     - unbounded
   * - ``thr_take``
     - ``bdf_throttle``; ``TEMP_WIDTH`` = 6; code and toggle free
     - The code and the valid flag change only at the edge two after the first
       synchronizer flop took a new toggle level, and there they take the code on the
       pins, unless the level before it was the one taken at the first edge after
       ``rst_n``.
     - ``abc pdr``
     - unbounded

The four ``domain`` proofs share one wrapper, and each task reads it with its own
define, so each proves one group of the assertions. START, ABORT, the TAP reset level,
``rst_ack``, and the scope and ``D`` taken at each START are free, so every abort,
handshake timeout and retry timing is included. ``D`` may be at or above
``NUM_DOMAINS``. The run timeout is off, because it takes the same abort path as the
ABORT key. ``domain_clock`` and ``domain_points`` also prove these invariants, which let
``abc pdr`` close the induction without learning the configuration check clause by
clause:

- In a checked run of one domain, every session of the run passed the check (BIST mode,
  a domain set of ``D`` alone and no test point outside ``D``).
- During set-up and the session, the sequencer reads the session that it counts, and
  set-up never reaches its re-run step.
- The shift controller is idle, with no capture, outside the session (``domain_clock``
  only).
- A latched session of a run of one domain holds ``D`` alone as its domain set
  (``domain_clock`` only).

Without these invariants, on a copy of the wrapper run two at a time under a load
average near 13, ``domain_clock`` passed in 139 s and ``domain_points`` in 54 s.

Both sequencer proofs drive the X slice list, the mask seed and the timeout with zero,
and limit the pattern count and the reseed and checkpoint intervals to 0 to 3. Their
counters only slow the proofs down, and ABORT and the TAP reset level take the same
abort path as the timeout.

Both are bounded and limit the configuration further, to ``SE_PRE`` and ``SE_POST`` of
1 or 2, ``START_d`` of 0 to 2, ``INIT`` of up to 4, one pattern per session, no fill or
masking, and reseed and checkpoint intervals of 0 or 1. ``seq_exit`` allows up to two
sessions at every DIV, and ``seq_response`` one session at DIV = 2. The domain set, the
pulse counts, ABORT, START and the TAP reset level stay free.

Both sequencer proofs are of BIST and top-up sessions. They limit the mode to those two
and drive both ``DIAG`` fields with zero, so ``bdf_seq_rerun`` is elaborated but never
started, and ``shift_raw_end`` and ``seq_load_last`` are connected as in the top level.
The bound of 80 cycles in ``seq_response`` is that of BIST and top-up runs, because a
re-run session adds 32 cycles to the configuration check and its own setup. A
``seq_exit`` run that also allowed re-run sessions (any target session, target interval
0 or 1, 2 chains on 1 channel, so a raw unload of 6 shift periods) reached depth 182 of
270 in about one minute and then made no progress for two more, so it was stopped and
the re-run exit is left to the bound checkers in simulation. In
``seq_response`` a run started by the first START after reset that lasted past 80 cycles
would fail an assertion in cycle 84, so the depth of 90 covers it, and a later run
behaves like the first, because START reloads or clears every register that a run reads
and the shift controller is idle between runs. ``seq_exit`` checks every exit handshake
that a run reaches within 160 cycles of reset. It has no argument that this covers every
run of its configuration, because the bound on the run length was not decided for two
sessions. ``abc pdr`` proved ``seq_exit`` without a bound on an earlier wrapper that left
all session fields free, in 3.5 minutes on an idle core, but ran past 7 minutes on the
loaded machine, so the bounded form is the one that runs.

``occ_pulses`` runs BIST and top-up sessions only, so no raw unload follows a window.
``seq_load_last`` is free in every cycle, as ``seq_stop`` is.

``occ_pulses`` is bounded because ``abc pdr`` stayed undecided after 5 minutes. The
program is limited to ``SE_PRE`` and ``SE_POST`` of 1 to 3, ``START_d`` of 0 to 4 and
``INIT`` of 1 to 8, so ``WN`` is at most 15 cycles. From a session start in cycle 1, the
lead-in (at most ``DIV`` + ``H`` + ``WN`` cycles), the first load (``L`` x ``DIV`` = 16
cycles) and the first window up to the next slice 0 (at most ``DIV`` + ``WN`` cycles)
end by cycle 70 at ``DIV`` = 8. A cover of the check at that load's slice 0, run once
with sby at ``DIV`` = 8 and ``WN`` = 15, was reached in 57 cycles. The shift controller keeps no state from one pattern to
the next apart from its counters, which restart at each slice 0, so every later window
and every later session repeats a window that the 72 cycles cover.

Every proof must finish within its sby time limit, and ``dv/formal/run.py`` prints each
proof's time beside its limit. A result that comes after the limit fails like a
time-out, and a pass that takes more than a third of the limit is flagged in the
summary. ``make formal FORMAL_JOBS=2`` ran the twenty proofs other than ``thr_take`` in
204 s with every result as expected, on an eight-core machine under a load average of 2
to 7 from other work. The times were these, with that of ``thr_take`` from a run of its
own. A second run, while the load average rose to 13, took 214 s, and no proof took more
than a third of its limit in either run. In a ``.ci/run`` pinned to two cores all 21
proofs took 230 s.

.. list-table::
   :header-rows: 1

   * - Proof
     - Time
     - sby time limit
   * - ``async_fifo_time``
     - 84 s
     - 600 s
   * - ``async_fifo``
     - 69 s
     - 600 s
   * - ``occ_pulses``
     - 55 s
     - 300 s
   * - ``lock``
     - 53 s
     - 300 s
   * - ``bridge_answer``
     - 35 s
     - 600 s
   * - ``seq_exit``
     - 23 s
     - 300 s
   * - ``bridge_access``
     - 18 s
     - 120 s
   * - ``domain_clock``
     - 17 s
     - 300 s
   * - ``seq_response``
     - 16 s
     - 300 s
   * - ``domain_points``
     - 10 s
     - 300 s
   * - ``thr_counters``
     - 7 s
     - 120 s
   * - ``thr_take``
     - 1 s
     - 120 s
   * - ``domain_scope``, ``domain_scan``
     - 3 s each
     - 120 s each
   * - ``regfile_answer``, ``mbist_bus``, ``bridge_settle``, ``mask_misr``, ``bira``
     - 1 s each
     - 300 s, 60 s, 60 s, 60 s, 120 s
   * - ``occ_gate``, ``bridge_once``
     - under 1 s each
     - 60 s, 120 s

In ``lock``, busy may rise only in the cycle after the START pulse and may fall in any
cycle. The wrapper builds this rule into the busy input (a free input gated by the
START pulse or busy of the cycle before) instead of assuming it, which allows exactly
the same busy traces. ABC folds an assumption into a flop that records a violation, and
from such a state the two lock flops can differ, so no register pair could be shown
equal by induction. Without the assumption, ``scorr`` merges the registers that the two
copies hold equal, and ``pdr`` proves what is left. ``dv/formal/run.py -j 1 lock``
passed in 49 s, of which the Yosys steps took about 37 s and ABC 12 s. With the
assumption and ``abc pdr`` alone, an earlier form of the same proof took 608 s of
processor time, 487 s of it in ``pdr``, which had to learn the equality of every
register pair of the two copies one by one. Both copies get the same throttle monitor
inputs at ``TEMP_WIDTH`` = 6, and their throttle configuration outputs are compared
like the other outputs. ``dv/formal/run.py --faults F09 F30`` caught both lock rows in
51 s and 48 s. F30 lets a write under the lock reach the throttle configuration.

The time of ``bridge_answer`` depends strongly on the machine's load. It ran into a limit
of 300 s on two jobs beside a layout run, so its limit is 600 s.
``dv/formal/run.py --faults -j 1`` caught F01 to F10 and F13 in 2 min 48 s before the
bridge fixes, and ``dv/formal/run.py --faults -j 1 F10 F11 F12 F14`` caught the four
bridge faults in 1 s, 7 s, 2 s and 1 s after the partial-reset fix, and
``dv/formal/run.py --faults F15`` caught F15 in 1 s. ``dv/formal/run.py --faults -j 1
async_fifo`` caught F18 to F23 in 2 s to 13 s each. Most of them fail one of the guiding
invariants of the wrapper first. With those invariants removed from a copy of the
wrapper, every one of the six still failed a property of the table above (held words
above 4, a head word while emptying, or a count above the held words) within 25 s. The
whole ``make formal-faults`` has not been run since.

The ``domain`` proof was one task, which took 566 s of its 600 s limit on an idle
eight-core machine and ran past it in ``make formal``. It is now four tasks of one
assertion group each, and the four took 33 s together in the run above, at limits of
300 s for ``domain_clock`` and ``domain_points`` and 120 s for the other two.
``dv/formal/run.py --faults F25 F26 F27 F28 F29`` caught all five rows in 4 s to 12 s.
F25 takes the held-open term out of the gate enable, F26 raises test mode on every
domain in a run of one domain, F27 and F29 drop the configuration check of the domain
set and of the test points, and F28 lets ``cut_se`` reach every domain. F27 fails the
first session invariant first. On a copy of the wrapper without the invariants, it
failed the capture hit assertion of ``domain_clock`` at step 34, in 152 s. The same
single task at 3 domains and 3 points of each kind passed once, in 611 s under a load
average near 20, before the split.

``thr_take`` passed in 1 s, and ``dv/formal/run.py --faults -j 1 F31 F32`` caught both
rows in 1 s each.
The ``abc pdr`` engine proves the property unbounded, so it covers the handshake
timeout of 65,536 cycles and the retry after it, which no bounded run of this size
reaches.

The two clocks of the bridge proof are free inputs in sby's multiclock mode, so ``clk``
and ``tck`` may have any ratio and phase, and ``rst_n`` and ``trst_n`` may fall and rise
in any time step. The wrapper models the segments (one request at a time, held until its
answer or a TAP reset) and a register file that takes an access when a free grant allows
and answers it one cycle later. Each request carries a running number in its data, which
is how a duplicate or a wrong answer is told apart. The number runs on through TAP
resets and skips the numbers of the last access taken and of the requests in the bridge,
so a repeated number at the register file is always a repeated access. In
``bridge_answer`` each request carries four free data bits instead, with zeros above
them, because ``abc pdr`` was still undecided after 6 minutes with full words. The
bridge moves words without looking at their bits and the register file model inverts
them, so four free bits still show an answer that belongs to another request, and a real
answer never reads as the error answer (data 0).

``bridge_settle`` has its own wrapper. It starts without a reset, from any value of every
flop of the bridge and of the register file model's answer, which covers whatever a runt
pulse on ``bridge_link_rst_n`` can leave. Both resets stay high, the segment status and
the TAP reset level are free, and the wrapper assumes that ``bridge_start`` stays low.
Time is counted in rounds. A round ends at a rising edge of ``clk`` that follows a rising
edge of ``tck`` of the same round, and a ``tck`` edge at the same instant as a ``clk``
edge counts as the later one. A round therefore holds at least one edge of each clock and
lasts at most one ``tck`` period plus one ``clk`` period, at any ratio.

The bound is 13 + A rounds when the register file answers at the A-th ``clk`` edge after
``bridge_req_valid`` rises. The slowest start is a request that is high with every other
handshake flop idle. A ``tck`` change reaches the ``clk`` half in the same round, but a
``clk`` change reaches the ``tck`` half two rounds later at worst, because a ``tck`` edge
at the instant that ends a round still samples the old value. The request reaches the
access in round 3, the answer in round 3 + A and the acknowledge in round 4 + A. The
acknowledge passes its synchronizer in round 7 + A and drops the request in round 8 + A,
the ``clk`` half is idle in round 10 + A, and the acknowledge synchronizer is clear in
round 13 + A. The proof uses A = 8, so 21 rounds, which is at most 1.64 µs at the
nominal clocks. Run once with other values, it passed at 13 + A rounds and failed at
12 + A rounds for A = 1, 2, 4 and 8, so the bound is exact. ``regfile_answer`` proves
that ``bdf_regfile`` answers within those 8 edges.

``regfile_answer`` holds ``rst_n`` low in the first cycle and leaves the APB request
port free in every cycle, which covers an APB access in the same cycle as the bridge
request, APB golden accesses that hold the RAM, and any master behaviour. The golden
prefetch needs one assumption, because a prefetch steals the RAM for its cycle and sends
a golden write back to its read. Prefetches come at W0 + 2 of windows that start an
interval, so they are at least one pattern period apart, which is 6 cycles at the
smallest legal sizes, and the proof assumes at least 5. Run once with other values, the
proof failed with prefetches 4 cycles apart (an answer at the 9th edge), passed with an
answer bound of 7 edges and failed with 6, so the register file answers within 7 edges
and 8 leaves one edge of margin. ``bridge_settle``'s register file model answers only
while a request is high. The real register file can also finish a golden access after
a stray request from a partly reset handshake has fallen, which delivers that answer to
the next request, as the specification allows. This case is not part of either proof.

Each property is also a concurrent assertion in a bound checker of
``rtl/bdf_lbist_sva.f``, so it runs in every top-level simulation:

.. list-table::
   :header-rows: 1

   * - Proof
     - Bound assertions
   * - ``occ_pulses``
     - ``bdf_occ_checker``: ``capture_pulse_present``, ``no_stray_pulse``,
       ``outside_set_no_capture``, ``capture_count_exact``
   * - ``occ_gate``
     - ``bdf_gate_checker``: ``gate_enable_from_rise``, ``gate_pulse_count``
   * - ``mask_misr``
     - ``bdf_xmask_checker``: ``xmask_compactor_blocked``; ``bdf_compactor_checker``:
       ``compactor_valid_slice_only``; ``bdf_misr_checker``: ``misr_holds_when_idle``;
       ``bdf_bypass_checker``: ``misr_idle_in_rerun``, ``misr_holds_in_rerun``
   * - ``seq_exit``
     - ``bdf_top_checker``: ``a_mission_through_reset``, ``a_no_scan_in_mission``;
       ``bdf_seq_checker``: ``seq_test_mode_falls_on_ack``; ``bdf_exit_checker``:
       ``exit_clocks_stopped``
   * - ``seq_response``
     - ``bdf_exit_checker``: ``exit_run_reports``, and ``exit_abort_bounded``, which
       limits the time from an ABORT in test mode to ``rst_req`` to
       (``MAX_CHAIN_LEN`` + 4) x 8 + 272 cycles. A key taken in the exit handshake is
       left out, because a handshake retry waits with ``rst_req`` low for as long as
       ``rst_ack`` stays high
   * - ``domain_scope``
     - ``bdf_domain_checker``: ``a_scope_from_start``, ``a_scope_held_in_run``,
       ``a_other_outputs_low``
   * - ``domain_clock``
     - ``bdf_domain_checker``: ``a_other_gate_open``, ``a_other_no_pulse``
   * - ``domain_scan``
     - ``bdf_domain_checker``: ``a_other_outputs_low``
   * - ``domain_points``
     - ``bdf_domain_checker``: ``a_other_tp_ctrl_off``, ``a_other_tp_obs_off``
   * - ``lock``
     - ``bdf_lock_checker``: ``lock_no_table_write``, ``lock_registers_hold``,
       ``lock_sticky_not_cleared``, ``lock_apb_write_refused``, ``lock_bridge_write_refused``
   * - ``bridge_once``
     - ``bdf_bridge_checker``: ``bridge_done_to_waiting``, ``bridge_done_single``
   * - ``bridge_access``
     - ``bdf_bridge_checker``: ``bridge_access_once``, which also checks that the access
       carries the fields of the request that the ``tck`` half holds
   * - ``bridge_answer``
     - ``bdf_bridge_checker``: ``bridge_answer_own``
   * - ``bridge_settle``
     - none, because a simulation never starts the handshake from arbitrary values
   * - ``regfile_answer``
     - ``bdf_answer_checker``: ``bridge_answer_bounded``, and ``prefetch_spaced``, which
       checks the proof's assumption on the prefetch spacing
   * - ``mbist_bus``
     - ``bdf_mbist_bus_checker``, the same properties of the bus order
   * - ``bira``
     - ``bdf_mbist_collar_checker``: no spare allocated twice, no covered row or column
       allocated again, on every collar of every build
   * - ``async_fifo``
     - ``bdf_async_fifo_checker``: ``fifo_head_held``, ``fifo_head_data``,
       ``fifo_no_overfill``, ``fifo_count_held``, ``fifo_free_held``,
       ``fifo_emptying_empty``, with a queue of every accepted word in place of the
       tracked word, on both FIFOs of ``bdf_ssn``
   * - ``async_fifo_time``
     - ``bdf_async_fifo_checker``: ``fifo_emptying_rounds``, which stops counting when a
       start arrives during an emptying

The checker numbers the requests at each rise of ``bridge_tck_req``, in place of the
wrapper's numbers in the data, so a request that a reset of both sides drops before the
next ``tck`` edge keeps its own number. ``bdf_diag_checker`` holds two more assertions
that no proof covers: a golden prefetch only two cycles after the lead-in's ``W0`` or
after a ``W0`` whose window starts an interval, and never in two cycles in a row.

Asynchronous FIFO proof
-----------------------

``async_fifo`` proves ``bdf_async_fifo`` at ``WIDTH`` 2 and ``DEPTH_LOG2`` 2 with
``abc pdr`` and ``multiclock on``, so the result is unbounded. Both clocks are free
inputs and no fairness is assumed, because every property is a safety property. Each
side is held in reset until its first edge and stays out of reset afterwards. The write
data, ``wr_valid``, ``rd_empty_start`` and the wish to take are free in every cycle, and
the wrapper takes only while ``rd_valid`` is high, as the interface requires.

The wrapper numbers the accepted words on the write side (``wr_valid`` high, ``wr_full``
and ``wr_emptying`` low) and notes that number while ``wr_emptying`` is high. The read
side follows the number of the head word, which moves with each take and is set to the
noted number while ``rd_emptying`` is high. One accepted word, chosen by the solver, is
tracked with its number and data, and it is checked to be the head word when its number
comes up, unless it was accepted before an emptying. Because the solver chooses the word
and all data, a lost, repeated or reordered word fails the check. The pointer
synchronizers are modelled as plain two-flop delays, so the proof does not cover
metastability. Binary pointers still fail it (F18), because the read side decodes gray
code.

``async_fifo_time`` counts a round at each rising edge of ``rd_clk`` that follows a
rising edge of ``wr_clk``, so a round is never longer than a cycle of the slower clock,
and clocks that stop end no round. The property therefore needs no fairness assumption.
The bound is the specification's 12 cycles of the slower clock, and it is tight, because
with a bound of 11 the solver finds an emptying that is still running in round 12.

The wrapper also asserts a few invariants that guide ``abc pdr``: each pointer equals
the word number of its side, each gray register encodes its pointer, and the pointer held
in each synchronizer stage lies between the pointer it copies and the older stage. With
them ``async_fifo`` takes about 2 to 3 minutes and ``async_fifo_time`` about 4 minutes
on a loaded machine. ``async_fifo`` took about 8 minutes without them.

Signals the proofs depend on
----------------------------

The proofs connect the units by their ports. These internal names are also used, and a
change to them must be carried into the wrappers and the bind file:

.. list-table::
   :header-rows: 1

   * - Proof
     - Internal signals
   * - ``occ_pulses``, ``occ_gate``, ``seq_exit``
     - ``bdf_occ.occ_enable_q``
   * - ``lock`` (bound checker only)
     - ``bdf_regfile``: ``locked``, ``register_write``, ``abort_accept``, ``take`` terms,
       the window decodes, ``run_cfg_q``, ``irq_en_q``, ``shift_cfg_q``, ``timeout_q``,
       ``sticky_q``
   * - ``bridge_access``, ``bridge_answer``
     - ``bdf_jtag_bridge``: ``bridge_tck_req``, ``bridge_tck_write``, ``bridge_tck_addr``,
       ``bridge_tck_wdata``
   * - ``bridge_settle``
     - ``bdf_jtag_bridge_tck``: ``bridge_start``, ``bridge_req_q``, ``u_ack_sync``;
       ``bdf_jtag_bridge_clk``: ``u_req_sync``, ``bridge_state_q``, ``bridge_ack_q``;
       ``bdf_sync``: ``sync_meta_q``, ``sync_data_q``
   * - ``async_fifo``
     - ``bdf_async_fifo``: ``wr_ptr_q``, ``rd_ptr_q``, ``wr_gray_q``, ``rd_gray_q``,
       ``u_wr_ptr_sync``, ``u_rd_ptr_sync``; the bound checkers also use
       ``rd_head_ptr_q``, ``rd_request_q``, ``rd_copy``, ``rd_restart_q`` and
       ``bdf_ssn_node``: ``out_here``, ``node_packet_next``

Deliberate faults
-----------------

``make formal-faults`` (outside ``make ci``) applies each row of
``dv/formal/faults.csv`` to a copy of ``rtl/`` in ``$BDF_BUILD_DIR/formal/faults`` and
runs the row's proof, which must fail with a counterexample. The product has no switch
for any of them.

.. list-table::
   :header-rows: 1
   :widths: 8 14 40 38

   * - Row
     - Proof
     - Fault
     - Result
   * - F01
     - ``occ_pulses``
     - ``bdf_occ`` matches the slot without ``seq_domains[domain]``
     - FAIL, pulse count of a domain outside the set
   * - F02
     - ``occ_pulses``
     - ``bdf_shift_ctrl`` samples ``seq_stop`` at gap 3 of the window instead of gap 0
     - FAIL, pulse count of a window cut short by a stop
   * - F03
     - ``occ_gate``
     - ``bdf_clock_gate`` latch open while ``clk`` is high
     - FAIL, gated pulse that starts inside the high phase
   * - F04
     - ``occ_gate``
     - ``bdf_occ`` enable flops on the falling edge of ``clk``
     - FAIL, enable that changes away from a rising edge
   * - F05
     - ``mask_misr``
     - ``bdf_compactor`` ignores ``xmask_bits``
     - FAIL, signatures differ
   * - F06
     - ``mask_misr``
     - ``bdf_misr`` updates without ``cmp_misr_valid``
     - FAIL, MISR moves between slices
   * - F07
     - ``seq_exit``
     - ``bdf_seq`` leaves the request state without the synchronized ``rst_ack``
     - FAIL, test mode falls without the acknowledge
   * - F08
     - ``seq_response``
     - ``bdf_shift_ctrl`` reports the end of the tail at gap 255 instead of after ``TAIL_CYCLES``
     - FAIL, run longer than 80 cycles
   * - F09
     - ``lock``
     - ``bdf_regfile`` write error no longer depends on the lock outside CTRL
     - FAIL, the copies differ
   * - F10
     - ``bridge_once``
     - ``bdf_jtag_bridge_tck`` finishes on the synchronized acknowledge alone
     - FAIL, answer to a segment that does not wait
   * - F11
     - ``bridge_access``
     - ``bdf_jtag_bridge_tck`` resets its acknowledge synchronizer with ``trst_n``, so a
       TAP reset ends the request before the ``clk`` half has answered it
     - FAIL, the same request taken twice
   * - F12
     - ``bridge_answer``
     - ``bdf_jtag_bridge_clk`` resets its error flag to 0
     - FAIL, answer with data 0 and no error after ``rst_n``
   * - F13
     - ``mask_misr``
     - ``bdf_compactor`` updates the MISR without checking for a re-run session
     - FAIL, MISR moves in a re-run session
   * - F14
     - ``bridge_settle``
     - ``bdf_jtag_bridge_clk`` holds the unused state while the request is high, as it did
       before the partial-reset fix
     - FAIL, request high and no acknowledge after 21 rounds
   * - F15
     - ``regfile_answer``
     - ``bdf_regfile_golden`` never reports a golden write as done
     - FAIL, bridge request unanswered after 8 edges
   * - F18
     - ``async_fifo``
     - ``bdf_async_fifo`` sends the binary write pointer through the synchronizer
       instead of the gray one
     - FAIL, synchronized write pointer ahead of its newer stage
   * - F19
     - ``async_fifo``
     - ``bdf_async_fifo`` takes the answer from the first synchronizer stage, so the read
       side copies a write pointer that is one stage late
     - FAIL, read pointer differs from the head word number after the emptying
   * - F20
     - ``async_fifo``
     - ``bdf_async_fifo`` never copies the write pointer into the read pointer on an
       emptying
     - FAIL, read pointer differs from the head word number after the emptying
   * - F21
     - ``async_fifo``
     - ``bdf_async_fifo`` writes offered words while the write side sees the request
     - FAIL, write pointer ahead of the accepted words
   * - F22
     - ``async_fifo``
     - ``bdf_async_fifo`` never reports full
     - FAIL, write pointer more than 4 entries ahead of the read pointer it has received
   * - F23
     - ``async_fifo``
     - ``bdf_async_fifo`` raises a new request while the previous answer is still high
     - FAIL, read pointer differs from the head word number after the emptying
   * - F31
     - ``thr_take``
     - ``bdf_throttle`` takes a code for a toggle that is high at the release of ``rst_n``
     - FAIL, code taken with no toggle change after the first edge
   * - F32
     - ``thr_take``
     - ``bdf_throttle`` never arms the take after ``rst_n``
     - FAIL, no code taken two edges after a toggle change

Known issues
------------

``seq_exit`` was bounded at 270 cycles before the diagnostic re-run was added to the
sequencer. With ``bdf_seq_rerun`` elaborated, ``abc bmc3`` reaches depth 160 in about a
minute and then makes no progress within the time limit of 300 s, and neither
``smtbmc`` with yices or bitwuzla nor ``abc pdr`` came close within several minutes.
The proof therefore runs to depth 160, which passes in about 85 s, so exits that a run
reaches between cycles 160 and 270 are no longer proved. The cause of the slowdown has
not been found.

Not verified yet
================

The layout run is not part of ``make ci``.
The formal proofs cover the small sizes named above only, and ``occ_pulses``,
``seq_exit`` and ``seq_response`` are bounded. No proof covers a diagnostic re-run
session apart from the MISR property of ``mask_misr``.
``async_fifo`` models each synchronizer as a plain two-flop delay and does not cover
metastability.
