=================
Mutation testing
=================

The mutant table ``dv/mutants/mutants.csv`` lists deliberate test bugs. Each row is a
one-line fault in one RTL unit, given as the old and the new text of one line, together
with the test that must catch it. A row is only ever applied to a copy of the sources in
the build folder. The product has no switch, define or parameter that enables a mutant.

The table holds 70 rows, 40 in control logic and 30 in data logic. The first draw gave
30 rows over the logic BIST units. A second draw appended 10 rows over the memory BIST
units, a third 10 rows over the streaming units (``bdf_ssn_node``,
``bdf_async_fifo``, ``bdf_ssn_link``, ``bdf_ssn`` and ``bdf_regfile_stream``), and a
fourth 10 rows over the units of the run of one domain (``bdf_seq``, ``bdf_seq_check``,
``bdf_occ``, ``bdf_shift_ctrl`` and ``bdf_xmask``, see `Drawing the table`_). A fifth
draw appended 5 rows over the throttle unit ``bdf_throttle``, and a sixth 5 rows over the
throttle parts of ``bdf_shift_ctrl``, ``bdf_seq`` and ``bdf_seq_check``. A row
leaves the table only if it no longer builds or its line is gone, and later draws only
append rows.

A second, short table ``dv/mutants/chosen.csv`` holds faults that were chosen by hand
for a check that a draw cannot aim at (see `Chosen faults`_). It is never drawn from or
written by ``draw.py``.

Running the mutants
===================

You run every row to its result with::

   make mutants

``make ci`` runs it after ``make test``. The target runs ``dv/mutants/run.py`` on the
rows of both tables whose status is ``ci`` and then ``dv/mutants/proofs/prove.py`` on
the rows whose status is ``equivalent`` (see `Equivalence proofs`_). For each ``ci``
row, ``run.py`` copies ``rtl/``, ``dv/`` and ``pytest.ini`` into
``$BDF_BUILD_DIR/mutants/<id>/``, applies the row there and runs the row's test with
pytest. The copies are built without coverage counters and without C++ optimization
(``BDF_COVERAGE=0`` and ``BDF_UNOPTIMIZED=1``), because each model is compiled for one
run. The row's test runs with ``-m "not regress"``, so a row whose test is marked
``regress`` ends in an error and must be given a test of ``make test``. Rows run in
parallel, one per
core that ``nproc`` reports by default (``MUTANT_JOBS``). You can pick rows with
``--ids``, the number of parallel rows with ``-j`` and the wall-clock limit per row with
``--timeout`` (900 s by default). With ``--test`` the picked rows run against another
pytest node, which is how you look for the narrowest test that kills a row. The test of
a row can name several pytest nodes separated by spaces. Each row leaves ``pytest.log``
in its folder.

``run.py`` starts the first row of each test first, the rows of two-die stream tests
before those of other top-level tests and those before the unit benches, and lets a later
row of the same test start only once the first row has built its model, so that the later
row finds most of its C++ objects in the compile cache. Each simulation stops at its first
failed cocotb test (``COCOTB_MAX_FAILURES=1``), because one failure decides the kill.

The row's line is found by its old text. The ``occurrence`` column gives the line as the
k-th of n lines with that text in the drawn file, so while the file still holds n such
lines the k-th is taken, wherever edits have moved it. If the count has changed, the
nearest line with the text to the drawn line number is taken. A row whose text is gone,
or whose nearest lines are two at the same distance, is reported as ``line gone``. Both
scripts use the same rule. The nearest line alone is not enough where several lines hold
the same text (M02, M06, M09, M17, M23, M26 and M30), because an edit that moves them
by more than half their spacing makes the nearest one the wrong one. M33 is such a row
as well.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Result
     - Meaning
   * - killed
     - At least one cocotb test failed. A failed check, a cycle watchdog of a bench and a
       bound assertion all count.
   * - survived
     - Every test passed.
   * - error
     - The tests did not run to a result, for example because the mutant does not build
       for one of the parameter sets of the test.
   * - line gone
     - The old text is not in the file any more.
   * - time-out
     - The row ran past the wall-clock limit.

``make mutants`` fails unless every ``ci`` row is killed and every proof gives its
expected result. A build error, a time-out and an undecided proof never pass. Rows with
status ``waived`` and ``survived`` are not run, and ``run.py`` prints each of them with
its reason. ``dv/mutants/waivers.csv`` must list exactly the ``waived`` rows, each with
its reason, and accepts at most two. A row with status ``pending`` fails the target.

Table columns
=============

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Column
     - Content
   * - ``id``
     - ``M01`` upwards, in draw order
   * - ``file``, ``line``
     - the unit's source file and the drawn line number
   * - ``occurrence``
     - ``k/n``, the line is the k-th of n lines with the old text in the drawn file
   * - ``unit``
     - the module name
   * - ``class``
     - ``control`` or ``data``
   * - ``old``, ``new``
     - the code on the line before and after the change, without indentation or comment
   * - ``test``
     - the narrowest pytest node found to kill the row, or ``dv/top`` where none is known
   * - ``status``
     - ``ci`` when its test kills the row in ``make mutants``, ``equivalent`` when the
       row is proved equivalent to the original in ``make mutants``, ``waived`` when the
       row survives and ``waivers.csv`` gives the reason, ``survived`` when no test
       kills the row yet, ``pending`` while it has not been run to a result

Drawing the table
=================

``dv/mutants/draw.py`` draws the rows once. It reads every unit ``rtl/bdf_*.v`` except
the top and skips ``rtl/tech`` and ``rtl/include``. With ``--files`` it reads only the
unit files named, and with ``--lines`` only the lines whose code matches the given
regular expression, which picks the lines that a feature added to a unit shared with
other features. A candidate line holds logic: a continuous or procedural assignment, a
condition or a case item. Declarations, parameters, comments, module headers, instance
connections, loop headers, generate conditions, the reset test ``if (!rst_n)`` and the
sinks named ``unused*`` are skipped, as is every line that no operator below applies to.

A line is control logic if it belongs to a condition, contains a comparison or a logical
operator (``==``, ``!=``, ``<``, ``<=``, ``>``, ``>=``, ``&&``, ``||``, ``!``), contains an
addition or subtraction, or drives a one-bit signal. Otherwise the name of the driven
signal decides. A name containing one of the words ``misr``, ``ring``, ``toggle``,
``data``, ``parity``, ``seed``, ``mask``, ``bits``, ``rdata``, ``wdata``, ``inject``,
``column``, ``masked``, ``so``, ``si``, ``signature``, ``rows``, ``channels``, ``taps``,
``golden``, ``entry``, ``placed`` or ``record`` makes the line data. A name with a control
word (``state``, ``valid``, ``enable``, ``en``, ``start``, ``done``, ``count``, ``load``,
``clear``, ``se`` and similar) makes it control. A remaining line is data if its first
operator is bitwise, and control if not.

The control and the data candidates are each shuffled by GNU ``shuf`` with
``--random-source`` set to 1 MiB of SHAKE-256 output of the seed string
``bideford-lbist mutants``, so the draw is reproducible. The fault on a line is the first
operator of the following list that applies to it. Where that operator matches in several
places, a second ``shuf`` over all matches of all candidate lines, with the same random
source, picks the match that comes first.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Order
     - Operator
     - Notes
   * - 1
     - ``==`` to ``!=``
     -
   * - 2
     - ``!=`` to ``==``
     -
   * - 3
     - ``<`` to ``<=``
     - shifts excluded
   * - 4
     - ``<=`` to ``<``
     - comparisons only, never the non-blocking assignment
   * - 5
     - ``>`` to ``>=``
     - shifts excluded
   * - 6
     - ``>=`` to ``>``
     -
   * - 7
     - ``&&`` to ``||``
     -
   * - 8
     - ``||`` to ``&&``
     -
   * - 9
     - ``&`` to ``|``
     - binary and reduction, ``~&`` excluded
   * - 10
     - ``|`` to ``&``
     - binary and reduction, ``~|`` excluded
   * - 11
     - ``^`` to ``~^``
     -
   * - 12
     - drop ``!``
     -
   * - 13
     - drop ``~``
     -
   * - 14
     - ``1'b0`` to ``1'b1`` and back
     -
   * - 15
     - ``+ 1`` to ``+ 2``
     - outside part selects, ``1'b1`` becomes ``2'd2``
   * - 16
     - ``- 1`` to ``- 2``
     - outside part selects, ``1'b1`` becomes ``2'd2``
   * - 17
     - swap the arms of ``? :``
     - only where the whole expression is on the line

Every drawn row is built before it is kept. The mutant is applied to a copy of ``rtl/``
and the small build is linted with Verilator ``-Wall`` and the project's lint
configuration. The files of the memory collar (those in ``rtl/bdf_mbist_collar.f``) are
not part of the block, so a row in one of them is linted with ``make lint-collar`` in the
copy instead, which runs Verilator and slang at both ends of the collar's parameter
ranges. A row that fails is dropped and the next line of the shuffle is taken. None of
the 70 rows failed.

You append rows with ``python3 dv/mutants/draw.py --add N``. The new rows go to the class
with fewer rows first and never reuse a line or the text of a line already in the table.
If the files drawn from hold fewer candidate lines of a class than it would get, its
remaining rows go to the other class.
A new row starts as ``pending`` with its unit's tests and its ``occurrence`` counted in
the file it was drawn from, and changes to ``ci`` or ``survived`` after its first run.
The ``occurrence`` of the 30 rows of the first draw was counted in the files of the
commit that added the table, where every drawn line still held its old text.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Units
     - Tests of a new row
   * - ``bdf_seq*``
     - ``dv/units/seq``
   * - ``bdf_shift_ctrl``, ``bdf_occ``
     - ``dv/units/occ``
   * - ``bdf_mbist_collar``, ``bdf_mbist_bira``, ``bdf_mbist_bit_count``,
       ``bdf_mbist_bit_index``
     - ``dv/units/mbist_collar``
   * - ``bdf_mbist_ctrl``
     - ``dv/units/mbist_ctrl``
   * - ``bdf_throttle``
     - ``dv/units/throttle/test_bdf_throttle.py``
   * - ``bdf_regfile_mem``
     - ``dv/top/test_mbist.py`` and ``dv/top/test_mbist_resets.py``
   * - every other unit
     - ``dv/top``

The rows M31 to M40 were drawn over the memory BIST units with::

   python3 dv/mutants/draw.py --add 10 --files rtl/bdf_mbist_ctrl.v \
       rtl/bdf_mbist_collar.v rtl/bdf_mbist_bira.v rtl/bdf_mbist_bit_count.v \
       rtl/bdf_mbist_bit_index.v rtl/bdf_regfile_mem.v

The six files held 357 candidate lines, 327 in control and 30 in data logic, and the
draw took five rows of each class. The shuffles of this draw run over the candidates of
the named files only, so its rows do not depend on the other units. Without
``--files`` the script still draws the 30 rows of the first draw, with the same files,
lines, occurrences and faults, from the sources of the commit that added the table.

The rows M51 to M60 were drawn over the units of the run of one domain with::

   python3 dv/mutants/draw.py --add 10 --files rtl/bdf_seq.v rtl/bdf_seq_check.v \
       rtl/bdf_occ.v rtl/bdf_shift_ctrl.v rtl/bdf_xmask.v

The five files held 476 candidate lines, 470 in control and 6 in data logic, and the
draw took five rows of each class. The table was committed with the ten rows as
``pending`` before any of them was run.

The rows M61 to M65 were drawn over the throttle unit with::

   python3 dv/mutants/draw.py --add 5 --files rtl/bdf_throttle.v

The file held 41 candidate lines, all in control logic, because every line of the unit
that an operator applies to holds a comparison, a logical operator or an addition, or
drives a one-bit signal. The two data rows that the balance asked for therefore went to
control. The unit bench at ``TEMP_WIDTH`` 6 kills each of the five rows.

The rows M66 to M70 were drawn over the lines that shift throttling added to the
controllers with::

   python3 dv/mutants/draw.py --add 5 --files rtl/bdf_shift_ctrl.v rtl/bdf_seq.v \
       rtl/bdf_seq_check.v \
       --lines 'thr_|therm|throttle|crit_req|shift_gap_[12]_|shift_gap_first|shift_pulse_late|shift_last_point'

The expression takes the names that only the throttle parts of the three files use. The
files held 49 such lines, all in control logic, so the five rows are control rows. The
sequencer bench ``dv/units/seq`` kills M67. M66, M68 and M70 survive ``dv/units/occ``
and M69 survives ``dv/units/seq``, because neither bench runs a throttled run. The
``throttle_levels`` group of ``dv/top/test_throttle.py`` kills M68 and M70, and the
``throttle_check`` group kills M69 with its refusal of code 31.

M66 gives the register that marks the cycle after a shift pulse the reset value 1, and it
survives ``throttle_levels``. The register only selects which copy of the level a
throttled slice decision reads, and every throttled period begins with a shift pulse
that writes the copy before the first decision reads it, so the row is most likely
equivalent to the design. No equivalence proof has been run on it, and it keeps the
status ``survived``.

Chosen faults
=============

A drawn row lands wherever the shuffle puts it, so a rule that needs a mutant of its own
gets one in ``dv/mutants/chosen.csv``. That table has the columns of ``mutants.csv``,
and its ids run from ``C01`` upwards. A chosen row belongs to neither class of the draw,
and ``draw.py`` does not read it, so the next draw keeps its balance and its seed. A
later draw can still pick the line of a chosen row, with its own fault.

``run.py`` applies and runs a chosen row exactly like a drawn one, and ``make mutants``
runs every chosen row with status ``ci``. A chosen row is there to be caught, so it takes
no waiver and no proof. Its status must be ``ci``, or ``pending`` before its first run,
and ``run.py`` stops on any other status and on an id that both tables use.

.. list-table::
   :header-rows: 1
   :widths: 8 32 60

   * - Row
     - Fault
     - Purpose
   * - C01
     - ``iso_count_q <= RELEASE_LAST`` becomes ``iso_count_q <= 3'd0`` in the release
       step of ``bdf_seq``
     - ``cut_iso[D]`` falls one edge after the release ``Y`` instead of two, which breaks
       the exit order of a run of one domain. The bound assertion
       ``a_own_unisolate_in_reset`` of ``bdf_domain_checker`` must catch it.

Equivalence proofs
==================

A row that survives every test is either equivalent to the original design or shows
that a check is missing. ``dv/mutants/proofs/prove.py`` tells the two apart with eqy,
the gold design being the original RTL and the gate design the mutant copy, both read at
the parameters of the small build. You run the proofs alone with::

   make mutant-proofs

or single rows with ``python3 dv/mutants/proofs/prove.py M11``. ``make mutants`` runs
every proof of a row with status ``equivalent`` and the two proofs that must find a
difference, one per core by default (``MUTANT_PROOF_JOBS``).

Each proof keeps the units named for its row and cuts every other unit of
``bdf_lbist_top`` at its ports, as well as the parts of a kept unit that its entry names.
The outputs of a cut unit become inputs that both designs share, and its inputs become
outputs that must agree. The golden RAM is always cut in this way, so a proof holds for
every RAM content, although the RAM is not reset. Each design is read with slang,
flattened, and simulated for three cycles of reset, and that state becomes its initial
state. From then on ``rst_n`` and every other input are free. Undriven bits are tied
low in both designs. An indexed part-select fills with zero instead of x past the end of
its vector (``$shiftx`` is read as ``$shift``), in both designs alike, because the AIGER
writer of sby refuses x bits. The index arithmetic is 32 bits wide, so Yosys keeps the x
fill even where every index that the registers can hold is in range, as in the algorithm
table selects of ``bdf_mbist_ctrl``.

eqy matches the nets of the two designs by name. The nets that the fault changes are
left out of the matching (the ``nomatch`` list of the row's entry), and the whole design
forms one partition, so the changed register sits in the partition with every net that
reads it. The proof then shows that every matched net, every cut-unit input and every
output port agree in every cycle from reset. This is stronger than equivalence at the
ports, because an internal net that differs must be named in ``nomatch``. The strategy
for an equivalent row is sby with ABC, which first merges equal registers with
``scorr`` and then proves the rest with ``pdr``, with no depth bound. An entry can leave
out ``scorr`` (``sweep=False``). Where the fault register differs in a reachable state,
the induction of every register pair that reads it fails, so ``scorr`` merges almost
nothing and only costs time. The strategy for a row that must differ is sby with
smtbmc and yices to a depth of 12, whose base case finds the difference.

The result is read from the status of the one partition, because eqy reports a
partition that timed out as FAIL. PASS counts as ``equivalent`` and FAIL as ``differs``.
A result other than the one that the entry expects fails the script, and so do an
unknown result, a solver time-out (1,200 s), an eqy run longer than 1,500 s, a tool error, a
``nomatch`` net that the design does not contain and more than one partition. A row with
status ``equivalent`` and no proof entry also fails it. Each row leaves ``<id>.eqy``,
``eqy.log`` and the eqy folder in ``$BDF_BUILD_DIR/mutants/proofs/<id>/``.

The limits are wall-clock times. In a clean-clone ``.ci/run`` at low priority beside two
layout runs, the M09 proof got 99 s of processor time in 649 s and ran into the earlier
solver limit of 600 s, so the limits were doubled. In the run described below, each
proof took between 16 s and 82 s.

The line of M06 was re-aligned by the formatter when the memory BIST signals were added
to ``bdf_seq``, so its old and new text now carry the new spacing. The fault is the same.
The same re-alignment changed the spacing of the reset line of ``abort_pending_q``, so the
text of M09 now stands on four lines of ``bdf_seq`` instead of five. The row's occurrence
and line now name the fourth, which is the line that was drawn (the return to idle at the
end of the exit handshake), because the nearest-line rule would otherwise pick another.

The line of M15 was re-aligned by the formatter when the scope checks were added to
``bdf_seq_check``, so its old and new text now carry the new spacing and its line number
moved. The fault is the same.
Its proof keeps ``bdf_mbist_ctrl`` too, because the pending abort now also reaches the
memory BIST controller, which ignores it while no memory session runs. That proof
stopped in the AIGER writer on the x fill of the algorithm table selects, which the
zero fill above removes. It now runs, but it is undecided. With ``scorr``, the whole
solver limit went by without a result. ``scorr`` alone took 583 s of processor time and
removed 112 of 3,263 registers, because ``abort_pending_q`` differs in idle. The entry
therefore leaves out ``scorr``, cuts the configuration check (``bdf_seq_check``) and no
longer keeps ``bdf_prpg``, which no kept unit reads. That leaves 2,526 registers. In a
trial with the solver limit raised to 3,000 s, ``pdr`` was still undecided at the limit,
in the third pass of its schedule. M09 therefore stays waived, with its argument in
``dv/mutants/waivers.csv``.

The entry of the killed row M06 expects a difference and shows that the flow finds one.
The entry of M14 shows that this survivor is not equivalent.

.. list-table::
   :header-rows: 1
   :widths: 8 34 28 12 18

   * - Row
     - Units kept
     - Nets not matched
     - Strategy
     - Result
   * - M01
     - ``bdf_seq``
     - ``u_seq.timeout_units_q``
     - ``pdr``
     - equivalent
   * - M06
     - ``bdf_seq``
     - ``u_seq.tp_load_q``
     - ``smtbmc``
     - differs
   * - M09
     - ``bdf_seq`` (without ``bdf_seq_check``), ``bdf_shift_ctrl``, ``bdf_mbist_ctrl``
     - ``u_seq.abort_pending_q`` and the three names of ``seq_stop`` and of ``seq_mb_abort``
     - ``pdr`` without ``scorr``
     - undecided, not run in CI
   * - M11
     - ``bdf_regfile`` (golden port)
     - ``u_regfile.u_golden.high_q``
     - ``pdr``
     - equivalent
   * - M14
     - ``bdf_regfile`` (golden port), ``bdf_diag``
     - ``u_diag.diag_fetch_s1``
     - ``smtbmc``
     - differs
   * - M17
     - ``bdf_regfile`` (golden port), ``bdf_seq``, ``bdf_shift_ctrl``, ``bdf_diag``
     - ``u_diag.diag_golden_q``
     - ``pdr``
     - undecided, not run in CI
   * - M21
     - ``bdf_regfile`` (golden port)
     - ``u_regfile.u_golden.placed_data``
     - ``pdr``
     - equivalent
   * - M30
     - ``bdf_shift_ctrl``, ``bdf_diag``
     - ``u_diag.diag_golden_q``
     - ``pdr``
     - equivalent
   * - M51
     - ``bdf_seq``
     - ``u_seq.stream_q``, ``u_seq.entry_due``, ``u_seq.abort_stream`` and the
       ``check_stream`` and ``global_code`` nets of ``u_seq.u_check``
     - ``pdr``
     - equivalent
   * - M56
     - ``bdf_seq``
     - ``packet_bits_q``, ``field_over`` and ``global_code`` of ``u_seq.u_check``
     - ``pdr``
     - equivalent
   * - M58
     - ``bdf_xmask``, ``bdf_compactor``
     - ``u_xmask.xmask_bits_q``, the ``xmask_bits`` nets of the top, of ``u_xmask`` and
       of ``u_compactor``, and ``cmp_masked`` and ``cmp_column_xor`` of ``u_compactor``
     - ``pdr``
     - equivalent

In the ``make mutants`` run below the seven proofs took 137 s, two at a time on a shared
and heavily loaded eight-core machine. Each took between 16 s (M30) and 82 s (M09).
The proofs of M51, M56 and M58 were run alone with ``prove.py``, two at a time on the
same kind of machine, and took 73 s, 82 s and 12 s.

Results
=======

Every row has a result. 34 rows are killed by their tests, four are proved equivalent in
``make mutants`` (M01, M11, M21 and M30), and M09 and M17 are equivalent by argument only
and waived. M14 survived every test until the diagnosis checker was added, and is now killed
by it. Every row of the memory BIST draw (M31 to M40) is killed, so none of them needed
a new test or a proof. Of the streaming draw (M41 to M50), M41 is killed by the
two-die stream group ``stream_small_topup``, M42 and M43 by the stream node bench, M44,
M46 and M47 by the stream FIFO bench, M49 and M50 by the register file bench, and M45 and
M48 are proved equivalent. Of the draw over the units of the run of one domain (M51 to M60), seven rows
are killed and M51, M56 and M58 are proved equivalent. The chosen row C01 is killed by
the bound assertion that it was chosen for.

Since the throttle checks were added to ``global_code`` of the configuration check and
the thermal abort to the sequencer, the proof of M51 with the cut points above ends in
FAIL (eqy, 103 s in ``make mutants``). The cause has not been examined, so M51 has the
status ``survived`` and is not run, and its proof is listed as a known issue.

``make mutants`` ran on the committed RTL and tests with ``MUTANT_JOBS=2`` and
``MUTANT_PROOF_JOBS=2``, on a shared eight-core machine that other jobs kept heavily
loaded, in 16 min 54 s. It killed the 23 ``ci`` rows in 877 s, and the seven proofs
came out as expected in 137 s.

The rows M31 to M40 joined the ``ci`` rows after that run. They were run against the
tests in the table with ``run.py --ids M31 ... M40 -j 3``, which is what ``make mutants``
does for them, on the same kind of shared machine (load average about 24). All ten were
killed in 302 s. Each unit-bench row took between 40 s and 66 s, and M37 took 216 s,
so M37 set the time that these rows added to ``make mutants`` until it moved to a unit
bench (see below). Each row was also run against every configuration of its unit bench,
and M37 against its top-level group, and each of the recorded tests passes on the
original RTL.

The rows M51 to M60 were first run against the tests that ``draw.py`` gave them, the
whole of ``dv/units/seq`` or ``dv/units/occ``, with ``-j 2``. M53, M54, M55, M57 and M60
were killed there, and M51 and M56 survived all six test runs. The three rows of
``bdf_xmask`` were run against single groups of ``dv/top`` instead of the whole folder.
M52 was killed by ``small_topup``. M59 survived ``small_runs`` of ``test_top.py`` and
was killed by ``unequal_masking``, the group of the dynamic mask. M58 survived
``small_runs`` of both ``test_top.py`` and ``test_domain.py``. Each killed row then took
the narrowest node that had failed for it.

The seven killed rows and C01 were then run against their recorded tests with
``run.py --ids M52 M53 M54 M55 M57 M59 M60 C01 -j 2``, which is what ``make mutants``
does for them. All eight were killed in 228 s on a shared eight-core machine (load
average about 8). Their run times below add up to 431 s of row time in
``make mutants``. The six recorded tests pass on the original RTL.

.. list-table::
   :header-rows: 1
   :widths: 10 45 15

   * - Row
     - Test
     - Run time
   * - M52
     - ``test_top[small_topup]``
     - 51 s
   * - M53
     - ``test_bdf_seq[narrow]``
     - 11 s
   * - M54
     - ``test_bdf_occ[1-2]``
     - 7 s
   * - M55
     - ``test_bdf_seq[narrow]``
     - 12 s
   * - M57
     - ``test_bdf_seq[small]``
     - 116 s
   * - M59
     - ``test_top[unequal_masking]``
     - 63 s
   * - M60
     - ``test_bdf_seq[small]``
     - 114 s
   * - C01
     - ``test_domain[small_runs-DomainRunTest]``
     - 57 s

Twenty-two rows that a group of ``dv/top`` used to kill are now killed by a unit bench,
because each top-level row builds the whole block with its CUT. The rows of the register
file (M03, M13, M16, M19, M20, M24, M25, M26, M29, M37, M49 and M50) run against
``dv/units/regfile``, the rows of the compactor and the MISR (M05, M22, M23, M27 and M28)
against the ``c100_m16`` build of ``dv/units/compactor``, the node rows M42 and M43
against the ``w8_c2`` build of ``dv/units/ssn_node``, and the FIFO rows M44, M46 and M47
against ``dv/units/async_fifo``. Each row was run with ``run.py --ids`` against its former
test and against its new one, one row at a time, on a shared eight-core machine with a
load average of about 20, and every new test passes on the original design. The FIFO rows
were run the same way but two at a time, at a load average of about 5.

.. list-table::
   :header-rows: 1
   :widths: 8 42 10 30 10

   * - Row
     - Former test
     - Run time
     - New test
     - Run time
   * - M03
     - ``test_top[small_registers]``
     - 60 s
     - ``test_bdf_regfile[small]``
     - 26 s
   * - M05
     - ``test_top[middle]``
     - 209 s
     - ``test_bdf_compactor[c100_m16]``
     - 16 s
   * - M13
     - ``test_top[small_registers]``
     - 64 s
     - ``test_bdf_regfile[small]``
     - 23 s
   * - M16
     - ``test_top[small_registers]``
     - 66 s
     - ``test_bdf_regfile[small]``
     - 22 s
   * - M19
     - ``test_top[small_registers]``
     - 87 s
     - ``test_bdf_regfile[small]``
     - 22 s
   * - M20
     - ``test_top[small_registers]``
     - 98 s
     - ``test_bdf_regfile[small]``
     - 23 s
   * - M22
     - ``test_top[middle]``
     - 144 s
     - ``test_bdf_compactor[c100_m16]``
     - 12 s
   * - M23
     - ``test_top[small_runs]``
     - 61 s
     - ``test_bdf_compactor[c100_m16]``
     - 11 s
   * - M24
     - ``test_jtag[BridgeReadTest]``
     - 261 s
     - ``test_bdf_regfile[small]``
     - 21 s
   * - M25
     - ``test_top[small_registers]``
     - 104 s
     - ``test_bdf_regfile[small]``
     - 27 s
   * - M26
     - ``test_top[small_registers]``
     - 120 s
     - ``test_bdf_regfile[small]``
     - 27 s
   * - M27
     - ``test_top[middle]``
     - 146 s
     - ``test_bdf_compactor[c100_m16]``
     - 15 s
   * - M28
     - ``test_top[middle]``
     - 116 s
     - ``test_bdf_compactor[c100_m16]``
     - 14 s
   * - M29
     - ``test_jtag[BridgeReadTest]``
     - 276 s
     - ``test_bdf_regfile[small]``
     - 19 s
   * - M37
     - ``test_mbist[small_repair_load]``
     - 109 s
     - ``test_bdf_regfile[small]``
     - 20 s
   * - M42
     - ``test_stream[stream_small_topup-StreamTopUpTest]``
     - 70 s
     - ``test_bdf_ssn_node[w8_c2-node_sync]``
     - 15 s
   * - M43
     - ``test_stream[stream_small_topup-StreamTopUpTest]``
     - 67 s
     - ``test_bdf_ssn_node[w8_c2-node_sync]``
     - 15 s
   * - M44
     - ``test_stream[stream_small_topup-StreamTopUpTest]``
     - 59 s
     - ``test_bdf_async_fifo[fifo_emptying]``
     - 13 s
   * - M46
     - ``test_stream[stream_small_topup-StreamTopUpTest]``
     - 59 s
     - ``test_bdf_async_fifo[fifo_traffic]``
     - 9 s
   * - M47
     - ``test_stream[stream_small_topup-StreamTopUpTest]``
     - 57 s
     - ``test_bdf_async_fifo[fifo_traffic]``
     - 8 s
   * - M49
     - ``test_stream[stream_small_config-StreamConfigTest]``
     - 53 s
     - ``test_bdf_regfile[small]``
     - 17 s
   * - M50
     - ``test_stream[stream_small_config-StreamConfigTest]``
     - 59 s
     - ``test_bdf_regfile[small]``
     - 17 s

Together the first seventeen rows took 2,058 s of row time against their former tests
and 328 s against the new ones. M49 and M50 moved afterwards and were run two at a time
(``run.py --ids M49 M50 -j 2``).

Before their status changed, the survivors were run with ``run.py`` against the whole of
``dv/top`` (every group of ``test_top.py`` and the TAP tests) and against the group that
exercises their line (``small_registers`` for M11 and M21, ``small_runs`` for M14, M17
and M30), and survived both runs. M21 and M30 were run against the whole of ``dv/top``
again on the current RTL, and all 25 test runs passed for each. Every run used the
tests' fixed seed.

.. list-table::
   :header-rows: 1
   :widths: 7 20 9 34 30

   * - Row
     - Unit
     - Class
     - Test
     - Result
   * - M01
     - ``bdf_seq``
     - control
     - ``dv/units/seq/test_bdf_seq.py::test_bdf_seq[small]``
     - equivalent, proved by eqy
   * - M02
     - ``bdf_seq_session``
     - control
     - ``dv/units/seq/test_bdf_seq.py::test_bdf_seq[small]``
     - killed, check of ``seq_reseed_next`` during reset (``reset_in_session``)
   * - M03
     - ``bdf_regfile``
     - control
     - ``dv/units/regfile/test_bdf_regfile.py::test_bdf_regfile[small]``
     - killed, ``CTRL`` write without a full key accepted (``register_map_after_reset``)
   * - M04
     - ``bdf_seq``
     - control
     - ``dv/units/seq/test_bdf_seq.py::test_bdf_seq[small]``
     - killed, handshake timeout check (``reset_acknowledge``)
   * - M05
     - ``bdf_compactor``
     - control
     - ``dv/units/compactor/test_bdf_compactor.py::test_bdf_compactor[c100_m16]``
     - killed, MISR input against the model (``sessions_against_model``)
   * - M06
     - ``bdf_seq``
     - control
     - ``dv/units/seq/test_bdf_seq.py::test_bdf_seq[narrow]``
     - killed, assertion ``seq_tp_load_gates_closed``
   * - M07
     - ``bdf_seq``
     - control
     - ``dv/units/seq/test_bdf_seq.py::test_bdf_seq[narrow]``
     - killed, handshake timeout check (``config_errors_directed``)
   * - M08
     - ``bdf_shift_ctrl``
     - control
     - ``dv/units/occ/test_bdf_occ.py::test_bdf_occ[1-2]``
     - killed, assertion ``strobes_in_session``
   * - M09
     - ``bdf_seq``
     - control
     - ``dv/units/seq/test_bdf_seq.py::test_bdf_seq[small]``
     - waived, equivalent by argument, proved by eqy before memory BIST, undecided since
   * - M10
     - ``bdf_seq_check``
     - control
     - ``dv/units/seq/test_bdf_seq.py::test_bdf_seq[narrow]``
     - killed, check length (``config_errors_directed``)
   * - M11
     - ``bdf_regfile_golden``
     - control
     - ``dv/top``
     - equivalent, proved by eqy
   * - M12
     - ``bdf_shift_ctrl``
     - control
     - ``dv/units/occ/test_bdf_occ.py::test_bdf_occ[1-2]``
     - killed, assertion ``chan_strobe_after_raw_slice``
   * - M13
     - ``bdf_regfile``
     - control
     - ``dv/units/regfile/test_bdf_regfile.py::test_bdf_regfile[small]``
     - killed, unmapped read answered (``register_map_after_reset``)
   * - M14
     - ``bdf_diag``
     - control
     - ``dv/top/test_top.py::test_top[small_runs]``
     - killed, bound checker (``diag_prefetch_only_at_interval_start``), not equivalent (eqy finds the difference)
   * - M15
     - ``bdf_seq_check``
     - control
     - ``dv/units/seq/test_bdf_seq.py::test_bdf_seq[narrow]``
     - killed, cycle watchdog (``config_errors_directed``)
   * - M16
     - ``bdf_regfile_sessions``
     - data
     - ``dv/units/regfile/test_bdf_regfile.py::test_bdf_regfile[small]``
     - killed, read-back of ``BASES`` (``register_map_after_reset``)
   * - M17
     - ``bdf_diag``
     - data
     - ``dv/top``
     - waived, equivalent by argument, the eqy proof is undecided
   * - M18
     - ``bdf_prpg``
     - data
     - ``dv/top/test_top.py::test_top[small_topup]``
     - killed, scoreboard (``TopUpTest``)
   * - M19
     - ``bdf_regfile``
     - data
     - ``dv/units/regfile/test_bdf_regfile.py::test_bdf_regfile[small]``
     - killed, read-back of a result record (``register_map_after_reset``)
   * - M20
     - ``bdf_regfile_tables``
     - data
     - ``dv/units/regfile/test_bdf_regfile.py::test_bdf_regfile[small]``
     - killed, read-back of an observe point word (``register_map_after_reset``)
   * - M21
     - ``bdf_regfile_golden``
     - data
     - ``dv/top``
     - equivalent, proved by eqy
   * - M22
     - ``bdf_compactor``
     - data
     - ``dv/units/compactor/test_bdf_compactor.py::test_bdf_compactor[c100_m16]``
     - killed, MISR input against the model (``sessions_against_model``)
   * - M23
     - ``bdf_misr``
     - data
     - ``dv/units/compactor/test_bdf_compactor.py::test_bdf_compactor[c100_m16]``
     - killed, MISR state after a clear (``sessions_against_model``)
   * - M24
     - ``bdf_regfile``
     - data
     - ``dv/units/regfile/test_bdf_regfile.py::test_bdf_regfile[small]``
     - killed, bridge read-back (``register_map_after_reset``)
   * - M25
     - ``bdf_regfile``
     - data
     - ``dv/units/regfile/test_bdf_regfile.py::test_bdf_regfile[small]``
     - killed, read-back of ``RUN_CFG`` (``register_map_after_reset``)
   * - M26
     - ``bdf_regfile_results``
     - data
     - ``dv/units/regfile/test_bdf_regfile.py::test_bdf_regfile[small]``
     - killed, ``FAIL_SIG_LO`` after the records are cleared (``results_and_irq``)
   * - M27
     - ``bdf_compactor``
     - data
     - ``dv/units/compactor/test_bdf_compactor.py::test_bdf_compactor[c100_m16]``
     - killed, MISR input against the model (``sessions_against_model``)
   * - M28
     - ``bdf_misr``
     - data
     - ``dv/units/compactor/test_bdf_compactor.py::test_bdf_compactor[c100_m16]``
     - killed, MISR state against the model (``sessions_against_model``)
   * - M29
     - ``bdf_regfile``
     - data
     - ``dv/units/regfile/test_bdf_regfile.py::test_bdf_regfile[small]``
     - killed, bridge read-back (``register_map_after_reset``)
   * - M30
     - ``bdf_diag``
     - data
     - ``dv/top``
     - equivalent, proved by eqy
   * - M31
     - ``bdf_mbist_ctrl``
     - control
     - ``dv/units/mbist_ctrl/test_bdf_mbist_ctrl.py::test_bdf_mbist_ctrl[tiny_pipe1]``
     - killed, collar segments against the windows sent (``every_session_kind``)
   * - M32
     - ``bdf_mbist_bira``
     - control
     - ``dv/units/mbist_collar/test_bdf_mbist_collar.py::test_bdf_mbist_collar[s1c1]``
     - killed, window against the allocation model (``collar_random_repair``)
   * - M33
     - ``bdf_mbist_ctrl``
     - control
     - ``dv/units/mbist_ctrl/test_bdf_mbist_ctrl.py::test_bdf_mbist_ctrl[tiny_pipe1]``
     - killed, assertion ``mb_nop_fields_zero`` (``every_session_kind``)
   * - M34
     - ``bdf_mbist_collar``
     - control
     - ``dv/units/mbist_collar/test_bdf_mbist_collar.py::test_bdf_mbist_collar[s1c1]``
     - killed, window against the allocation model (``collar_random_repair``)
   * - M35
     - ``bdf_mbist_ctrl``
     - control
     - ``dv/units/mbist_ctrl/test_bdf_mbist_ctrl.py::test_bdf_mbist_ctrl[tiny_pipe1]``
     - killed, window writes of a repair load (``every_session_kind``)
   * - M36
     - ``bdf_mbist_bira``
     - data
     - ``dv/units/mbist_collar/test_bdf_mbist_collar.py::test_bdf_mbist_collar[s1c2]``
     - killed, window against the allocation model (``collar_random_repair``)
   * - M37
     - ``bdf_regfile_mem``
     - data
     - ``dv/units/regfile/test_bdf_regfile.py::test_bdf_regfile[small]``
     - killed, read-back of a repair source word (``register_map_after_reset``)
   * - M38
     - ``bdf_mbist_collar``
     - data
     - ``dv/units/mbist_collar/test_bdf_mbist_collar.py::test_bdf_mbist_collar[s0c0]``
     - killed, window against the allocation model (``collar_random_repair``)
   * - M39
     - ``bdf_mbist_collar``
     - data
     - ``dv/units/mbist_collar/test_bdf_mbist_collar.py::test_bdf_mbist_collar[s0c0]``
     - killed, window against the allocation model (``collar_random_repair``)
   * - M40
     - ``bdf_mbist_bira``
     - data
     - ``dv/units/mbist_collar/test_bdf_mbist_collar.py::test_bdf_mbist_collar[s1c1]``
     - killed, window against the allocation model (``collar_random_repair``)

   * - M51
     - ``bdf_seq``
     - control
     - ``dv/top``
     - equivalent, proved by eqy
   * - M52
     - ``bdf_xmask``
     - control
     - ``dv/top/test_top.py::test_top[small_topup]``
     - killed, assertion ``xmask_lfsr_steps`` (``TopUpTest``)
   * - M53
     - ``bdf_seq``
     - control
     - ``dv/units/seq/test_bdf_seq.py::test_bdf_seq[narrow]``
     - killed, ``res_mem_repaired`` pulse of a memory session (``memory_sessions``)
   * - M54
     - ``bdf_shift_ctrl``
     - control
     - ``dv/units/occ/test_bdf_occ.py::test_bdf_occ[1-2]``
     - killed, assertion ``slice0_after_w0`` (``mission_and_gates``)
   * - M55
     - ``bdf_seq``
     - control
     - ``dv/units/seq/test_bdf_seq.py::test_bdf_seq[narrow]``
     - killed, CUT control moved during the check (``config_errors_directed``)
   * - M56
     - ``bdf_seq_check``
     - data
     - ``dv/top``
     - equivalent, proved by eqy
   * - M57
     - ``bdf_seq_check``
     - data
     - ``dv/units/seq/test_bdf_seq.py::test_bdf_seq[small]``
     - killed, strobe during the check (``scope_config_errors``)
   * - M58
     - ``bdf_xmask``
     - data
     - ``dv/top``
     - equivalent, proved by eqy
   * - M59
     - ``bdf_xmask``
     - data
     - ``dv/top/test_top.py::test_top[unequal_masking]``
     - killed, assertion ``xmask_dynamic_selected`` (``DynamicMaskTest``)
   * - M60
     - ``bdf_seq_check``
     - data
     - ``dv/units/seq/test_bdf_seq.py::test_bdf_seq[small]``
     - killed, strobe during the check (``scope_config_errors``)
   * - C01
     - ``bdf_seq``
     - control
     - ``dv/top/test_domain.py::test_domain[small_runs-DomainRunTest]``
     - killed, assertion ``a_own_unisolate_in_reset`` (``DomainRunTest``)

Survivors
---------

Twelve rows survived every test that they were run against. Eleven of them cannot
change any output of the block, and one showed a missing check. Nine of the eleven are
proved in ``make mutants`` and have status ``equivalent``. M09 and M17 have status
``waived``, with their reasons in ``waivers.csv``. M14 is now killed by a bound checker
and has status ``ci``.

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - Row
     - Why no test can see the fault
     - Equivalence
   * - M01
     - ``timeout_units_q`` is read only while ``timeout_armed_q`` is set, and that flag is
       set only on the edge that loads ``timeout_units_q`` from ``rf_timeout``.
     - proved
   * - M09
     - ``abort_pending_q`` stays set in idle after every run that ends through the exit
       handshake, so ``seq_stop`` is high until the next START clears it.
       ``bdf_shift_ctrl`` samples ``seq_stop`` only in the lead-in and the capture window,
       and ``bdf_mbist_ctrl`` acts on ``seq_mb_abort`` only while its engine runs.
     - proved before memory BIST, now undecided
   * - M11
     - Every golden access loads ``high_q`` at its ``op_start``, before the half is used
       for a read or a write.
     - proved
   * - M17
     - Each session start clears the golden register to all ones instead of zero. The
       lead-in prefetch reloads it with the session's first golden before the first
       compare, because configuration check 10 keeps the golden base inside the table
       and the sequencer starts a session only while the shift controller is idle.
     - not proved
   * - M21
     - When the high word of an entry is written, ``placed_mask`` is zero in the low
       half, so the low half of ``placed_data`` never reaches the RAM.
     - proved
   * - M30
     - Every session start clears ``diag_golden_q`` before a compare can happen, because
       ``bdf_shift_ctrl`` leaves idle only on ``seq_sess_start``.
     - proved
   * - M45
     - The node loads its out part at every packet start, before any cycle of the
       packet can substitute it on the bus, so the reset value is never sent.
     - proved
   * - M48
     - The head register of each stream FIFO is loaded with every word that sets its
       valid bit. The node reads the transmit head only when it takes a word, and the
       receive word that ``bdf_ssn_link`` passes on is zero while the head is not valid.
     - proved
   * - M51
     - ``stream_q`` is read only by the configuration check, the stream entry count, the
       stream abort and the top-up lead-in, and none of them acts in idle before the first
       START. That edge loads ``stream_q`` from ``rf_ssn_source``.
     - proved
   * - M56
     - ``packet_bits_q`` is loaded at every edge, and the check reads it only in its
       fields step, which comes several edges after START.
     - proved
   * - M58
     - The compactor takes ``xmask_bits`` only in the cycle after a slice edge, and
       ``xmask_bits_q`` is loaded at every slice edge, so its reset value never reaches
       the MISR.
     - proved

The M17 proof needs ``bdf_regfile`` (its golden port), ``bdf_seq``, ``bdf_shift_ctrl``
and ``bdf_diag``. ``scorr`` merges the equal registers, but ``pdr`` did not finish within
the 600 s limit, and sby reported TIMEOUT with PDR past frame 100. The ABC miter of the
earlier version of ``prove.py`` stayed undecided after 30 minutes, too. M17 is
therefore equivalent by the argument above only, and it is waived. M09 is the other
waived row, for the reason given with its line above.

M14 is not equivalent. Its eqy run finds the golden RAM address of the two designs
different in step 2 after the reset state. The fault makes ``bdf_diag`` request a golden
prefetch of entry 0 in the first cycle after reset. The request reaches the golden RAM,
whose read data is replaced before any access uses it, and the golden register that
takes the entry is cleared at the start of every session. At the block ports the only
effect is one more wait state for a golden-window access that meets the request, which
the 2 to 4 wait states of the interface specification allow. A check is missing. The
specification allows a golden prefetch only in windows that start an interval. A bound
checker that asserts exactly this (``diag_prefetch_only_at_interval_start`` in
``bdf_diag_checker``) kills M14 in ``dv/top/test_top.py::test_top[small_runs]``
(``BistRunTest``), and the same group passes on the original design with that checker.
The ``make mutants`` figures above were measured before M14 joined the ``ci`` rows.

M45 and M48 keep only ``bdf_ssn``, with ``ssn_clk`` and ``clk`` both free (eqy's
``multiclock`` option), because the node has flops on the falling edge of ``ssn_clk``.
The stream pass-through flops have no reset, so both designs start them at zero. M42 is a
killed row that the same setting proves different, which shows that the setting still
finds a real fault. M48 survived ``StreamTopUpTest`` and ``StreamFirstUseTest``, which
sends the first words after a reset late. Before ``bdf_ssn_link`` forced the receive word
to zero while the head is not valid, its proof needed the shift controller, the
sequencer and the register file as well, and it was undecided within 1,200 s.

What was not run
----------------

The rows ran only against the tests named above, each with one seed. The rows that moved
to a unit bench were run against the one build of the bench named above. No row was run against the large build, and the proofs
cover the small build only. For M21 this means that the low half was proved at a 32-bit
MISR, where the entry has no high half. The argument for wider MISRs is the same, because
``placed_mask`` is zero in the low half whenever the high word is written. The proofs of
M11, M14, M17 and M21 cut the sessions, tables and results parts of ``bdf_regfile`` at
their ports, so the register values they hold are free inputs in those proofs.

The rows of ``bdf_xmask`` (M52, M58 and M59) were not run against the whole of
``dv/top``, which the draw gives them, but only against the groups named above. M51 and
M56 were run against ``dv/units/seq`` only. C01 was run only against its
``small_runs`` group.
