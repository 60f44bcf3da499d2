=============
Design review
=============

The architecture was reviewed before design work started, by working concrete cases
through it: ordinary operation, then limits, errors and mode changes, then the budgets.
A second pass over the same plan added the last five rows before shift throttling, and the
review of the throttling plan added the four rows after them. Each row gives the failing
case, its severity, how the design answers it, and the test or run that covers it. A row
whose test does not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Sampling ``cut_so`` after each period's pulse loses the cell at scan-out. A
       two-cell chain capturing r0 and r1 returns r0 and a load bit, and every padded
       chain returns one extra load bit.
     - high
     - Slice ``t`` is presented and sampled half a period before pulse ``t``, so slice 0
       falls in the capture window after the last capture edge.
     - ``dv/top`` single chain of two cells and unequal chains, every captured cell
       checked through the MISR against the model.
   * - Low-toggle hold on slice 0 repeats a stale value (the previous pattern's last
       bit, a bypass bit, or X after power-on), so a re-run applies patterns that never
       ran.
     - high
     - Slice 0 of every load is always taken, and every register feeding ``cut_si`` is
       reset.
     - ``dv/top`` fill tests compare the ``cut_si`` stream with the model at every hold
       setting. ``RerunFillTest`` re-runs an interval that starts between reseeds at
       every hold setting (off, 1/2, 3/4, 7/8, 15/16) and compares the re-run's ``cut_si``
       stream, slice by slice, with the original run's and with the model.
   * - The CPU on APB is scanned during a session. Pseudo-random bus cycles hit a
       clear-on-write fail bit or a short ABORT key.
     - high
     - Every write is refused while busy except the full 32-bit ABORT key. Sticky bits
       clear only when idle. Reads have no side effects.
     - ``dv/top`` random APB traffic during a failing session.
   * - Top-up INIT taking whole shift periods breaks the four-shift-cycle overhead.
     - high
     - The ring steps once per ``clk`` cycle during INIT, inside the window, and the
       window is ``max(INIT, SE_PRE + slots + max(SE_POST, DIV/2))``. The default INIT
       is at most 4 x ``DIV`` cycles.
     - ``TopUpTest`` measures the pattern period of top-up sessions at every ``DIV`` and
       holds the default INIT to the overhead bound on every build.
   * - A TAP reset cannot reach the sequencer, and a reset in mid-handshake can pair a
       request with another access's answer.
     - high
     - The TAP reset level crosses through an asynchronously set flop and a
       synchronizer. The clk half never acknowledges a fallen request, and the TCK half
       waits for the acknowledge to fall after a reset.
     - ``TapStartTest`` (TAP reset by ``trst_n`` and by TMS during TAP-started and
       APB-started runs) and ``BridgeResetTest`` (resets in mid-access, then a new access).
   * - A golden-window read during a session waits for the session's end and stalls an
       ABORT queued behind it.
     - high
     - The golden RAM is arbitrated cycle by cycle. Diagnosis owns it only on its one
       prefetch cycle per interval.
     - ``CollisionTest``, golden reads over the bridge aimed at the prefetch cycles, then an
       ABORT through the bridge.
   * - A runtime shift length shorter than the chains leaves captured X in far cells.
     - medium
     - There is no runtime shift length. ``MAX_CHAIN_LEN`` is the longest chain and
       every load is that long.
     - ``dv/top`` parameter sweep with unequal chains and random X sources.
   * - A 16-bit encoding ring with four INIT cycles leaves too little slack for the 95%
       first-solve target.
     - high
     - Encoding is measured in the reference configuration (32-bit ring) with the ring
       filled before slice 0.
     - ``make encoding`` and ``dv/model/test_encoding.py``, with solved cubes decompressed by
       the model. The first phase shifter with three-tap outputs solved only 74% of cubes, so
       the table now uses five-tap outputs.
   * - Mean toggle is about the average of load and response densities, so a response
       near 50% gives 28% even at hold 7/8.
     - high
     - A 15/16 hold setting. The response density of the reference CUT is measured. A
       miss is listed with its figure.
     - Toggle measurement on the reference CUT (Results and known issues).
   * - One mask seed per BIST session blinds the same cells for the whole session.
     - medium
     - In BIST the dynamic mask enable comes from a list of up to eight X slices.
     - ``DynamicMaskTest`` masks the sweep CUT's X cell through a listed slice and a solved
       mask seed.
   * - A blanket two-cycle multicycle constraint on CUT ports hides that ``cut_si``
       changes half a shift period before the pulse, a single-cycle path at ``DIV`` = 2.
     - high
     - The constraints time ``cut_si``, ``cut_so`` and ``cut_se`` as single-cycle setup
       paths against the gated domain clocks, with input and output delays on every
       port. No setup check is relaxed. The only exception checks the hold of the CUT
       outputs against the pulse one cycle before each change.
     - ``syn/bdf_lbist.sdc``, timed by ``make synth``. The layout run is not part of
       this release.
   * - ``SE_POST`` delays the rise of scan enable but leaves it one cycle to settle before
       shift pulse 0.
     - medium
     - Scan enable rises one cycle after the last capture slot, and shift pulse 0
       follows at least ``SE_POST`` full cycles later.
     - ``dv/units/occ`` and ``dv/top`` timing tests check the ``cut_se`` edges against the
       pulse edges.
   * - A CPU inside the CUT reads APB data (golden entries, sticky status) into its
       flops at capture, so signatures depend on the golden table.
     - high
     - Parameter ``CPU_IN_CUT``. When set, the APB slave answers every access with fixed
       values while ``cut_test_mode`` is high, and ``irq`` is held low.
     - ``dv/top`` register test with ``CPU_IN_CUT`` set.
   * - A decoding glitch between TAP states passes through Test-Logic-Reset and sets the
       asynchronous TAP-reset flop, aborting a TAP-started session.
     - medium
     - The Test-Logic-Reset level is taken from a TCK flop, and only that flop and
       ``trst_n`` drive the asynchronous set.
     - By construction in ``bdf_tap``. ``TapStartTest`` checks that moving between TAP
       states during a TAP-started run does not abort it. A glitch cannot be shown in
       zero-delay simulation.
   * - In top-up sessions the mask seed must also create the slice enables, so X cells
       in eight slices need 40 equations in 32 unknowns and cannot be masked.
     - high
     - The X slice list forces the enable in top-up sessions too, so each X cell costs
       one equation.
     - ``dv/model/test_solver.py`` solves the case. ``TopUpTest`` masks an X cell in a
       top-up session.

Memory BIST with repair
=======================

The memory BIST plan was reviewed in the same way before its design work, in one pass
over ordinary operation, limits and mode changes, and budgets.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A repair load (row 0x35 from fuses) followed by a test with repair: the analysis
       does not know the spare is in use, gives it to a new fail at row 0x80, and the
       end-of-pass copy drops the fused repair, so the memory fails in mission mode.
     - high
     - At the start of a test pass with repair the shadow is loaded from the applied
       register, and those spares count as used and their rows and columns as covered.
     - ``RepairLoadTest`` (repair load, then a test with repair and a new fault),
       ``RepairKeptTest`` (two repair sessions in one run, a second run without a cold
       reset, the repair kept through the functional reset and cleared by ``rst_n``).
   * - A session selects only memory 3 of a chain 0 to 3 with memories 0 and 1 in a
       stopped domain: their collars never shift, so a repair load fills memory 3 with a
       constant and the windows of 0 and 1 are overwritten.
     - high
     - Every domain that holds a collar runs while the chain shifts and for a whole
       repair load. Unselected collars pass the chain along, and the block writes only
       the windows of the session's set.
     - ``StoppedDomainTest``, one memory selected with unselected collars in stopped
       domains before and after it, for a test and a repair load, every window and every
       domain's pulses checked.
   * - Sixteen bits, one spare row, two spare columns, bit lines 3 and 9 and row 200
       stuck: "two failing bits take a row" spends the row at row 0 and calls the memory
       unrepairable.
     - medium
     - Must-repair rule with pending fails, written exactly in the specification. The
       rule is compared with an optimal allocation at three spare mixes and its
       shortfalls are listed.
     - ``ReviewMapTest`` at the top level, ``dv/model/test_mbist_allocation.py`` (exhaustive
       comparison), ``dv/units/mbist_collar`` (the RTL against the model's rule).
   * - The command bus, with a new operation every cycle, was budgeted like the scan
       ports under a two-cycle exception, so a collar could capture a mix of two
       operations.
     - medium
     - The bus and chain ports are single-cycle paths with minimum and maximum delays in
       the block constraints and matching ones in the collar's, and the specification
       states the largest memory clock delay against ``clk``.
     - ``make synth`` of both builds and ``make synth-collar``, setup and hold reported,
       and the routed port timing of ``make pnr``.
   * - With ``MBIST_ADDR_WIDTH`` 14, one selected 1K-word memory under March SS with four
       backgrounds sweeps 16,384 addresses per element, 1.44 M cycles per pass instead
       of 90 K.
     - medium
     - Each element sweeps to the deepest memory of the session's set, from the
       ``MEM_ADDR_WIDTH`` table.
     - ``PassLengthTest``, the pass length of the smallest memory alone and of a mixed
       set, compared with the model at each ``MBIST_PIPE`` of the builds.

Packetized streaming scan
=========================

The streaming section of the plan was reviewed in one pass over ordinary operation,
limits, errors and mode changes, and budgets, against the rest of the plan.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - Reference configuration at ``DIV`` 2 with ``INIT_eff`` 8: the capture slots sit at
       ``W0`` + 1 to ``W0`` + 4 and the INIT steps at ``W0`` - 2 to ``W0`` + 5. INIT word 4
       is late at ``W0`` + 2 while an ABORT is pending. Ending every stream wait at once
       stops the clocks, so the domains in slots 2 and 3 lose their pulses.
     - high
     - An abort ends a load wait or a raw-unload wait at once. An abort that meets an INIT
       wait inside a capture window takes effect after the window's last capture slot
       and ``SE_POST``.
     - ``stream_aborts`` in ``dv/units/seq/test_seq_stream.py`` aborts in all three
       waits, including an INIT wait with capture slots still to come, and hits
       ``cover_abort_init_wait_in_capture``. At the top level ``StreamInitAbortTest``
       counts every domain's pulses and checks the exit edge, but its ABORT key becomes
       pending at the last capture slot and its timeout after the window, so it does not
       reach that case. ``StreamWaitAbortTest`` (load and raw-unload waits) is a known
       failure.
   * - Large build with 8 lanes at ``DIV`` 2: the 17-bit in part takes 3 bus cycles per
       word against 2 ``clk`` cycles per shift, so a pattern takes about 3,084 cycles
       instead of the 2,056 allowed and the overhead figure no longer holds.
     - high
     - Bandwidth rule in the specification, checked at START as code 24, so a run that
       starts keeps the pin-mode pattern period. With 8 lanes a large and a small die
       share a 3-cycle packet at ``DIV`` 4 and 8.
     - ``StreamConfigTest`` refuses a 3-cycle packet at ``DIV`` 2 and an ``INIT`` above
       16. ``stream_config_check`` in ``dv/units/seq/test_seq_stream.py`` checks codes 19
       to 24 with random runs against the model. ``StreamTopUpTest`` checks the pulses
       and run edges of two dies against the pin-mode timeline at every accepted
       ``DIV`` on the small build at 8 and 32 lanes, and the shortest refused packet at
       each ``DIV`` at 8 lanes. The large build itself is not simulated in stream mode.
   * - ``ssn_clk`` and ``clk`` asynchronous with 100 ppm between them: a fixed tester
       schedule drifts by about 0.2 cycles per large-build pattern, so a long session
       either overruns the receive FIFO or starves the block.
     - high
     - In stream mode ``ssn_clk`` has the frequency of ``clk`` from the same reference, at
       any phase. The specification gives the tester's schedule from START and the 8
       cycles of phase uncertainty that the receive FIFO absorbs on either side.
     - ``StreamTopUpTest``, two dies whose ``clk`` runs at the ``ssn_clk`` frequency with
       phases of 3.9 ns and 11.3 ns and 0.25 ns of jitter, 240 patterns on the full
       schedule with no overrun and every ``cut_clk`` pulse on the pin-mode timeline.
   * - Two dies on the bus: the downstream die's ``rst_n`` pulses while the upstream die
       streams raw unload words. A node in reset drives every lane low, so those words
       vanish. In the other order the downstream die waits forever with the timeout off.
     - high
     - The pass-through registers are plain data flops outside every reset, so a node in
       reset, disabled or out of step still forwards every bus cycle. START refuses a
       stream run with ``TIMEOUT`` zero (code 19).
     - ``StreamResetTest`` (``rst_n`` of each die during the other's top-up) and
       ``StreamRawResetTest`` (during the other's raw unload), the other die's signature
       and raw words checked. ``StreamConfigTest`` refuses the timeout off.
       ``node_reset_midstream`` in ``dv/units/ssn_node`` checks forwarding in reset.
   * - A node enabled for receive only gets its transmit enable set for a re-run without
       being re-enabled. START accepts, the node runs its old copy, the transmit FIFO
       fills and the run hangs. An offset change while enabled writes another die's
       bits, and words sent after an aborted run become the next run's INIT words.
     - high
     - Writes to ``STREAM_NODE`` are refused while the node is enabled. START empties the
       receive FIFO and refuses a stream run while the overrun flag is set (code 20).
     - ``StreamRegisterTest`` writes every ``STREAM_NODE`` field while the node is
       enabled and checks the refusal and the unchanged value. ``StreamStaleWordsTest``
       (a retry after an aborted run with stale words, and the refusal with the overrun
       flag set) is a known failure. ``stream_config_check`` covers code 20.

In-field test of one domain
===========================

The section of the plan on testing one domain while the others keep running was reviewed
in one pass over ordinary operation, limits, errors and mode changes, and budgets, against
the rest of the plan.

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - ``cut_iso`` fell under the scan ports' ``DIV`` = 2 multicycle exception. In a run of
       domain 1, ``cut_iso[1]`` rises at cycle c and clamps a valid bit and a 16-bit word
       into domain 0, which still captures at c + 1, so a 20 ns path passes timing while
       domain 0 takes a half-clamped word.
     - high
     - ``cut_iso`` is a single-cycle path with minimum and maximum output delays outside the
       multicycle exception, and the specification gives the CUT-side budget of the clamps
       (6.0 ns in the block, 9.6 ns in the CUT).
     - ``make synth`` reports ``cut_iso`` as a single-cycle port (``syn/synth_report.py``
       fails if it falls under the hold exception). ``make pnr`` of the small build times it
       after routing at +4.13 ns setup (slow) and +0.86 ns hold (fast).
   * - The exit dropped ``cut_iso[D]`` while D's clock was still stopped. A domain with a
       synchronous functional reset still held its last filler load, so the running
       domains saw filler values until D's first clock edge.
     - medium
     - D's gate returns to pass-through in the same cycle as ``cut_domain_test[D]`` falls,
       while D is held in reset, and ``cut_iso[D]`` falls two cycles later, before
       ``rst_req`` falls.
     - ``SyncExitTest``: a run of domain 1 of the reference CUT, which resets synchronously,
       with every flop of the other domains equal to the mission twin in every cycle through
       the exit and every flop of every domain equal after it.
   * - The mission-mode invariant and the collar rule were written on ``cut_test_mode``,
       which stays low in a run of D, so the invariant fails on every run of D as written and
       a checker on its falling edge never fires.
     - medium
     - The invariant is stated per domain on ``cut_domain_test[d]``, ``cut_se[d]``,
       ``rst_ack`` and ``rst_domains[d]``, and each collar takes ``cut_domain_test`` of its
       memory's domain.
     - ``bdf_domain_checker`` (bound on every top-level build), the runs of every domain in
       ``dv/top/test_domain.py``, and the four ``domain`` proofs with their planted faults F25
       to F29. The exit-order mutant row is listed in ``doc/mutants.rst``.
   * - In a run of D the reset controller never answers. The handshake timeout raises a
       status the running CPU cannot clear, ABORT does nothing in the exit and START is
       refused, so only a cold reset of every domain gets out.
     - medium
     - After the handshake timeout of the wait for ``rst_ack``, in either scope, the ABORT
       key is a retry: ``rst_req`` falls and rises again once ``rst_ack`` is low, with
       ``rst_domains`` unchanged.
     - ``HandshakeRetryTest`` (run of D) and ``ChipRetryTest`` (whole chip): a withheld
       ``rst_ack``, the timeout, an early ABORT that is ignored, the retry, idle, and the
       fourth invariant and the twin comparison throughout. ``handshake_retry`` in
       ``dv/units/seq``.
   * - Eight-domain large build with ``MAX_CHAIN_LEN`` 1,024 set by domain 0 and domain 5's
       longest chain at 96 cells: a run of domain 5 still loads 1,024 shift periods per
       pattern, ten times the overhead rule.
     - medium
     - ``DOMAIN_CHAIN_LEN`` gives the longest chain of each domain, and a run of D loads
       ``L_D`` shift periods, a constant selected by D with the padding rule unchanged.
     - ``DomainPeriodTest`` on the ``eight_domains`` build (``L_d`` of 64, 56, 48 and 40
       cells): the pattern period of a run of every domain at ``DIV`` 2 and 4 against
       ``L_D * DIV + WN``, and ``domain_runs`` in ``dv/units/occ``.
   * - A key-on whole-chip BIST run over APB with throttling on, ``SUPPLY_LEVEL`` 3 and
       the timeout off. ``mon_vdd_warn`` stays high on a weak battery, so the first shift
       pulse holds. The CPU is stopped in the CUT, a TAP reset is ignored for an APB run,
       the critical flag never sets, and every domain stays in test until a cold reset. A
       die held between ``TH_3`` and ``TH_CRIT`` does the same.
     - high
     - START refuses with code 31 a run in which holding can apply (throttling enabled, a
       BIST session, no tester session) while the timeout is off.
     - ``ThrottleCheckTest`` (code 31 with ``TIMEOUT`` 0) and ``ThrottleAbortTest`` (a held
       run ended by the timeout through the normal exit), in ``dv/top/test_throttle.py``.
   * - The invariant "in a run with a tester session or with throttling off, every shift
       period is ``DIV`` cycles" fails on legal stream waits: a re-run in stream mode at
       ``DIV`` 2 fills the transmit FIFO, and a top-up load waits on an empty receive FIFO.
     - medium
     - The invariant says that the throttle never lengthens a period. In such runs a
       period exceeds ``DIV`` only in cycles in which a stream wait is pending, and the
       bound checker ``bdf_thr_checker`` allows wait cycles only in throttled BIST loads.
     - ``bdf_thr_checker`` bound on every top-level build, with ``ThrottleTopUpTest`` (a
       top-up run at level 3). No stream test runs with throttling enabled (Results and
       known issues, Shift throttling).
   * - Exact-cycle level timing across an asynchronous input: with a sensor on a clock of
       its own, which ``clk`` edge samples a change depends on the simulator's event order,
       and at ``DIV`` 2 with ``GAP_2`` 255 one period lasts 257 or 2 cycles.
     - medium
     - The specification gives every latency from the first ``clk`` edge that samples the
       change and states its one-cycle uncertainty. Exact-cycle tests change the toggle and
       the warning away from the rising edge, and a separate test with a free-running
       sensor clock checks signatures, records and the period rules only.
     - ``ThrottleLevelTest``, ``ThrottleDivTest`` and ``ThrottleChangeTest`` (stimulus on
       the falling edge of ``clk``) and ``ThrottleSensorClockTest``.
   * - A key-on run started right after ``rst_n``, before the sensor's first conversion:
       the cleared code reads 0, the coldest value, so a hot die runs unthrottled, and with
       ``TEMP_MAX_AGE`` 0 nothing ever notices.
     - medium
     - The code is not valid until the first conversion after ``rst_n`` and counts as
       stale until then. START refuses a throttled run with code 30 while the code is
       stale or not valid.
     - ``ThrottleCheckTest``: START before the first conversion and with a stale code,
       both refused with code 30, and a run accepted after the first conversion.
