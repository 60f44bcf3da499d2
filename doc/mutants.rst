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
pytest. The row's line is found by its old text, at the drawn line number or, when
edits above it have moved it, at the nearest line with the same text. A row whose text
is gone, or found twice at the same distance, is reported as ``line gone``. Rows run in parallel, four at a time by default. You can pick rows with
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
     - the narrowest pytest node found to kill the row, or ``dv/top`` where none is known
   * - ``status``
     - ``ci`` when the row runs in ``make mutants`` (and so in ``make ci``), ``pending``
       while it has not been run to a result, ``survived`` when no test kills it yet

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

Every row except M21, M23 and M30 was run against the test in its ``test`` column,
or against the whole of ``dv/top``, on the RTL as committed. M11, M14 and M17 change a
reset value of the golden or signature registers and survived every top-level test,
because the registers are loaded before they are read. They are listed in the README's
known issues until a test or an equivalence proof covers them. M21, M23 and M30 had not
finished their run against ``dv/top``.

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
     - killed by ``dv/units/seq/test_bdf_seq.py::test_bdf_seq[small]``
   * - M03
     - ``bdf_regfile``
     - control
     - killed by ``dv/top/test_top.py::test_top[small_registers]``
   * - M04
     - ``bdf_seq``
     - control
     - killed by ``dv/units/seq/test_bdf_seq.py::test_bdf_seq[small]``
   * - M05
     - ``bdf_compactor``
     - control
     - killed by ``dv/top/test_top.py::test_top[middle]``
   * - M06
     - ``bdf_seq``
     - control
     - killed by ``dv/units/seq/test_bdf_seq.py::test_bdf_seq[narrow]``
   * - M07
     - ``bdf_seq``
     - control
     - killed by ``dv/units/seq/test_bdf_seq.py::test_bdf_seq[narrow]``
   * - M08
     - ``bdf_shift_ctrl``
     - control
     - killed by ``dv/units/occ/test_bdf_occ.py::test_bdf_occ[1-2]``
   * - M09
     - ``bdf_seq``
     - control
     - survived, waived (equivalent)
   * - M10
     - ``bdf_seq_check``
     - control
     - killed by ``dv/units/seq/test_bdf_seq.py::test_bdf_seq[narrow]``
   * - M11
     - ``bdf_regfile_golden``
     - control
     - survived
   * - M12
     - ``bdf_shift_ctrl``
     - control
     - killed by ``dv/units/occ/test_bdf_occ.py::test_bdf_occ[1-2]``
   * - M13
     - ``bdf_regfile``
     - control
     - killed by ``dv/top/test_top.py::test_top[small_registers]``
   * - M14
     - ``bdf_diag``
     - control
     - survived
   * - M15
     - ``bdf_seq_check``
     - control
     - killed by ``dv/units/seq/test_bdf_seq.py::test_bdf_seq[narrow]``
   * - M16
     - ``bdf_regfile_sessions``
     - data
     - killed by ``dv/top/test_top.py::test_top[small_registers]``
   * - M17
     - ``bdf_diag``
     - data
     - survived
   * - M18
     - ``bdf_prpg``
     - data
     - killed by ``dv/top/test_top.py::test_top[small_topup]``
   * - M19
     - ``bdf_regfile``
     - data
     - killed by ``dv/top/test_top.py::test_top[small_registers]``
   * - M20
     - ``bdf_regfile_tables``
     - data
     - killed by ``dv/top/test_top.py::test_top[small_registers]``
   * - M21
     - ``bdf_regfile_golden``
     - data
     - not run to a result
   * - M22
     - ``bdf_compactor``
     - data
     - killed by ``dv/top/test_top.py::test_top[middle]``
   * - M23
     - ``bdf_misr``
     - data
     - not run to a result
   * - M24
     - ``bdf_regfile``
     - data
     - killed by ``dv/top/test_jtag.py``
   * - M25
     - ``bdf_regfile``
     - data
     - killed by ``dv/top/test_top.py::test_top[small_registers]``
   * - M26
     - ``bdf_regfile_results``
     - data
     - killed by ``dv/top/test_top.py::test_top[small_registers]``
   * - M27
     - ``bdf_compactor``
     - data
     - killed by ``dv/top/test_top.py::test_top[middle]``
   * - M28
     - ``bdf_misr``
     - data
     - killed by ``dv/top/test_top.py::test_top[middle]``
   * - M29
     - ``bdf_regfile``
     - data
     - killed by ``dv/top/test_jtag.py``
   * - M30
     - ``bdf_diag``
     - data
     - not run to a result
