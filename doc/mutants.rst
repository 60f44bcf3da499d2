=================
Mutation testing
=================

The mutant table ``dv/mutants/mutants.csv`` lists deliberate test bugs. Each row is a
one-line fault in one RTL unit, given as the old and the new text of one line, together
with the test that must catch it. A row is only ever applied to a copy of the sources in
the build folder. The product has no switch, define or parameter that enables a mutant.

The table holds 30 rows, 15 in control logic and 15 in data logic. A row leaves the table
only if it no longer builds or its line is gone, and later draws only append rows.

Running the mutants
===================

You run the rows whose status is ``ci`` with::

   make mutants

For each row, ``dv/mutants/run.py`` copies ``rtl/``, ``dv/`` and ``pytest.ini`` into
``$BDF_BUILD_DIR/mutants/<id>/``, applies the row there and runs the row's test with
pytest. The old text must be found on the given line, else the row is reported as
``line gone``. Rows run in parallel, four at a time by default. You can pick rows with
``--ids``, the number of parallel rows with ``-j`` and the wall-clock limit per row with
``--timeout`` (900 s by default). Each row leaves ``pytest.log`` in its folder.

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
     - The old text is not on its line any more.
   * - time-out
     - The row ran past the wall-clock limit.

``make mutants`` fails unless every selected row is killed. A surviving row passes only if
it is listed in ``dv/mutants/waivers.csv`` with its reason, and the file accepts at most
two rows. A build error and a time-out are never counted as kills.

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
     - the unit's source file and the line that is changed
   * - ``unit``
     - the module name
   * - ``class``
     - ``control`` or ``data``
   * - ``old``, ``new``
     - the code on the line before and after the change, without indentation or comment
   * - ``test``
     - ``dv/units/seq`` for ``bdf_seq*.v``, ``dv/units/occ`` for ``bdf_shift_ctrl.v`` and
       ``bdf_occ.v``, ``dv/top`` for every other unit
   * - ``status``
     - ``ci`` when the unit's own tests pass and the row runs in ``make mutants``,
       ``pending`` while they do not

Drawing the table
=================

``dv/mutants/draw.py`` draws the rows once. It reads every unit ``rtl/bdf_*.v`` except
the top and skips ``rtl/tech`` and ``rtl/include``. A candidate line holds logic: a
continuous or procedural assignment, a condition or a case item. Declarations, parameters,
comments, module headers, instance connections, loop headers, generate conditions, the
reset test ``if (!rst_n)`` and the sinks named ``unused*`` are skipped, as is every line
that no operator below applies to.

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
configuration. A row that fails is dropped and the next line of the shuffle is taken.
None of the 30 rows of the first draw failed.

You append rows with ``python3 dv/mutants/draw.py --add N``. The new rows go to the class
with fewer rows first and never reuse a line or the text of a line already in the table.
When the tests of a unit first pass, its rows change from ``pending`` to ``ci``.

Results
=======

The ``ci`` rows were run with ``make mutants`` on the committed RTL. The ``pending`` rows
wait for the top-level tests in ``dv/top`` and were not run.

.. list-table::
   :header-rows: 1
   :widths: 10 25 12 53

   * - Row
     - Unit
     - Class
     - Result
   * - M01
     - ``bdf_seq``
     - control
     - survived, waived (equivalent)
   * - M02
     - ``bdf_seq_session``
     - control
     - survived (equivalent, not waived)
   * - M03
     - ``bdf_regfile``
     - control
     - pending, not run
   * - M04
     - ``bdf_seq``
     - control
     - killed (handshake timeout check)
   * - M05
     - ``bdf_compactor``
     - control
     - pending, not run
   * - M06
     - ``bdf_seq``
     - control
     - killed (assertion ``seq_tp_load_gates_closed``)
   * - M07
     - ``bdf_seq``
     - control
     - killed (handshake timeout check)
   * - M08
     - ``bdf_shift_ctrl``
     - control
     - killed (assertion ``strobes_in_session``)
   * - M09
     - ``bdf_seq``
     - control
     - survived, waived (equivalent)
   * - M10
     - ``bdf_seq_check``
     - control
     - killed (cycle watchdog)
   * - M11
     - ``bdf_regfile_golden``
     - control
     - pending, not run
   * - M12
     - ``bdf_shift_ctrl``
     - control
     - killed (assertion ``topup_events_only_in_topup``)
   * - M13
     - ``bdf_regfile``
     - control
     - pending, not run
   * - M14
     - ``bdf_diag``
     - control
     - pending, not run
   * - M15
     - ``bdf_seq_check``
     - control
     - killed (cycle watchdog)
   * - M16
     - ``bdf_regfile_sessions``
     - data
     - pending, not run
   * - M17
     - ``bdf_diag``
     - data
     - pending, not run
   * - M18
     - ``bdf_prpg``
     - data
     - pending, not run
   * - M19
     - ``bdf_regfile``
     - data
     - pending, not run
   * - M20
     - ``bdf_regfile_tables``
     - data
     - pending, not run
   * - M21
     - ``bdf_regfile_golden``
     - data
     - pending, not run
   * - M22
     - ``bdf_compactor``
     - data
     - pending, not run
   * - M23
     - ``bdf_misr``
     - data
     - pending, not run
   * - M24
     - ``bdf_regfile``
     - data
     - pending, not run
   * - M25
     - ``bdf_regfile``
     - data
     - pending, not run
   * - M26
     - ``bdf_regfile_results``
     - data
     - pending, not run
   * - M27
     - ``bdf_compactor``
     - data
     - pending, not run
   * - M28
     - ``bdf_misr``
     - data
     - pending, not run
   * - M29
     - ``bdf_regfile``
     - data
     - pending, not run
   * - M30
     - ``bdf_diag``
     - data
     - pending, not run

Seven of the ten ``ci`` rows are killed, two by a failed check of the sequencer bench, two
by its cycle watchdog and three by bound assertions. ``make mutants`` over the ten rows
took 3 min 1 s on an eight-core machine, and 4 min 15 s when the machine was shared with
other jobs.

Three rows survive, and all three were proved equivalent. Each proof is a Yosys miter of
the original against the mutant, started from reset with every other input free, that ABC
reduces to a constant (``scorr``, then ``dprove`` or ``pdr``). The same flow finds the
difference of a killed row (``M06``) one cycle after reset.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Row
     - Proved on
     - Why the fault cannot be seen
   * - ``M01``
     - ``bdf_seq``, all ports
     - ``timeout_units_q`` is read only while ``timeout_armed_q`` is set, and that flag
       is set only on the edge that loads ``timeout_units_q`` from ``rf_timeout``.
   * - ``M02``
     - ``bdf_seq``, ``bdf_shift_ctrl`` and ``bdf_prpg`` of the small build, every port
       except ``seq_stop`` and ``seq_reseed_next``
     - ``seq_reseed_next`` is high from reset until the first session latches its fields.
       ``bdf_prpg`` reads it only with ``shift_window_w0``, which cannot occur before the
       latch.
   * - ``M09``
     - as ``M02``
     - ``seq_stop`` stays high while the sequencer is idle after an aborted run.
       ``bdf_shift_ctrl`` reads it only in the lead-in and the window, and every start
       clears it.

``M02`` differs at the ports of ``bdf_seq`` one cycle after reset, so a unit test could
catch it only by checking a value that neither the specification nor the microarchitecture
gives. ``M01`` and ``M09`` are listed in ``dv/mutants/waivers.csv``. The file accepts two
rows, so ``make mutants`` still reports ``M02`` as a failing survivor.

Several ``pending`` rows need particular top-level stimulus to be killed. ``M05``,
``M22`` and ``M27`` change compactor rows that are used only when there are more chains
than MISR bits. ``M18`` changes the channel injection of the ring, which only top-up
sessions use. ``M24`` and ``M29`` change ``bridge_rsp_rdata``, which is observable only
through the TAP bridge.
