Mutation testing
================

Mutation testing checks that the unit testbenches notice a broken design. A
mutant is a one-line fault in one of the twelve units. Every mutant is a
deliberate test bug, applied to a copy of ``rtl/`` in the build folder and
never to the design itself, and the design has no switch that turns a mutant
on. Each mutant names the test that must catch it, and it counts as killed
only when that test fails by its own check, by an assertion or by the
testbench's cycle watchdog.

The project keeps 30 mutants, drawn once across the units, half of them in
control logic. You run the mutants of the units in CI with::

   make mutants

The target builds and runs every mutant of the units marked ``yes`` in
``dv/mutants/units.txt``. You can name other units with
``MUTANT_UNITS="qph_thp qph_link"``. It prints one line per mutant and ends
with a line such as ``12 killed, 3 survived (1 proved equivalent, 2 waived, 0
open)``. The target fails if a mutant survives without a proof or a waiver, or
if any mutant cannot be judged.

The mutant table
----------------

``dv/mutants/mutants.csv`` holds one row per mutant. Its first line states
that the rows are deliberate test bugs.

.. list-table:: Columns of ``mutants.csv``
   :header-rows: 1

   * - Column
     - Content
   * - ``id``
     - ``M01`` upwards, never given twice
   * - ``unit``
     - unit under test, for example ``qph_thp``
   * - ``file``, ``line``
     - source file and line number at the draw
   * - ``kind``
     - ``control`` or ``data``
   * - ``operator``
     - fault operator, see below
   * - ``old``, ``new``
     - text of the line before and after the fault, without indentation
   * - ``test``
     - testbench and case that must kill the mutant, for example
       ``thp/switch_midrun``
   * - ``status``
     - ``drawn``, ``killed``, ``equivalent: ...``, ``waived: ...`` or the
       test gap found for the unit's designer

The table is committed before any of its rows is run. A row leaves the table
only if its mutant does not build or its line is gone, and a later draw only
adds rows. Rows that left are kept as comment lines (``# left M18 ...``), so
their numbers are not given again.

Drawing
-------

``dv/mutants/draw.py`` reads the source files of each unit (its section of
``rtl/qph_units.f``, or the files named after the unit while it has no
section). A candidate is a logic line that at least one operator can change.
Comments, blank lines, declarations, port lists, instance connections,
assertion macros, ``include`` and ``import`` lines, ``ifdef``
blocks (the checker code under ``ifndef SYNTHESIS``), the asynchronous reset
test itself and generate branches that hold only assertions are never
candidates.

Each candidate is classified as control or data. Conditions of ``if`` and
``while``, reset values, and assignments to a signal whose name marks control
state (valid, ready, enable, state, count, first, last, start, done, busy,
flush and similar) or whose right-hand side is a logical or equality
expression are control. Arithmetic, datapath assignments and loop bounds are
data.

For every unit and kind, ``shuf -n`` picks the unit's share from the
candidates, listed as ``file:line`` in file order. The random source of
``shuf`` is a SHAKE-256 byte stream seeded with the unit, the kind and the
first new row number, so a draw repeats exactly on the same sources. The
operator of a drawn line is a seeded pick among the operators that apply to
it, and it changes the first place in the line where it applies.

.. list-table:: Operators
   :header-rows: 1

   * - Operator
     - Change
   * - ``invert_condition``
     - ``if (c)`` becomes ``if (!(c))``, also for ``while``
   * - ``drop_negation``
     - the first unary ``!`` or ``~`` is removed
   * - ``equality_swap``
     - ``==`` and ``!=`` are exchanged
   * - ``relation_boundary``
     - ``<`` and ``<=`` are exchanged, as are ``>`` and ``>=``
   * - ``logic_swap``
     - ``&&`` and ``||`` are exchanged
   * - ``arith_swap``
     - binary ``+`` and ``-`` are exchanged
   * - ``bitwise_swap``
     - binary ``&`` and ``|`` are exchanged
   * - ``xor_to_or``
     - binary ``^`` becomes ``|``
   * - ``ternary_swap``
     - the two arms of ``?:`` are exchanged
   * - ``drop_term``
     - the first added or subtracted term is removed
   * - ``constant_step``
     - a literal goes one up, or one down at the top of its width, and
       ``'0`` and ``'1`` are exchanged
   * - ``index_step``
     - a constant bit index k becomes k - 1, and 0 becomes 1
   * - ``reset_value``
     - a reset value of zero becomes all ones and any other becomes zero

Lines in a reset branch take only ``reset_value``. Literals inside a bit
select are left to ``index_step``.

The shares are fixed in ``units.txt``. The six units with the most candidate
lines at the first draw (``qph_msd2``, ``qph_pcs_tx``, ``qph_mgmt``,
``qph_acq``, ``qph_tx_framer`` and ``qph_bch_dec``) take three mutants and the
others two, 15 control and 15 data in all. The default test of a row is the
unit's case from ``units.txt``, or its reset case for a line in a reset branch.
A row's test may be set to a better case by hand before the table is
committed.

.. list-table:: Commands of ``draw.py``
   :header-rows: 1

   * - Command
     - Effect
   * - ``--init``
     - first draw over every unit, refused once the table exists
   * - ``--add UNIT``
     - fills the unit's share again after rows have left
   * - ``--check``
     - compares every row's old text with its source and reports rows whose
       line moved or is gone
   * - ``--remove ID``
     - lets a row leave, only if its line is gone, or with
       ``--does-not-build``
   * - ``--list UNIT``
     - prints the unit's candidates with their kind and operators

Running
-------

``dv/mutants/run.py`` first builds each testbench once against an unchanged
copy of ``rtl/`` and runs every selected test on it. Then, for each row, it
copies ``rtl/`` to ``<build>/<id>/rtl``, replaces the old text with the new
text and builds the testbench with the flags of the Makefile and a file list
whose ``rtl/`` paths point into the copy. The build is checked afterwards for
any source read from the repository's own ``rtl/``. The case runs with the
plusargs of its line in ``cases.txt`` and the same seed as in ``make test``.
The make target passes ``--vectors``, so testbenches with generated vectors
reuse those of ``make test``.

.. list-table:: Outcomes
   :header-rows: 1

   * - Outcome
     - Meaning
     - Kill
     - Target passes
   * - killed
     - the test failed with ``TEST FAILED``, an assertion or its watchdog
     - yes
     - yes, unless the row is marked equivalent
   * - survived
     - the test passed
     - no
     - only with ``equivalent:`` and a proof, or ``waived:`` and a reason
   * - line gone
     - the old text is not at its line and not on exactly one other line
     - no
     - no
   * - build error, build timeout
     - the mutant did not build
     - no
     - no
   * - wrong sources
     - the build read the repository's ``rtl/`` instead of the copy
     - no
     - no
   * - wall-clock timeout
     - the case ran past the time limit of ``cases.txt``
     - no
     - no
   * - no verdict
     - the model stopped without a verdict, for example on a crash
     - no
     - no
   * - baseline fails, no test
     - the test fails on the unchanged copy or does not exist yet
     - no
     - no

Logs stay in ``<build>/<id>`` and ``<build>/results.csv`` lists every outcome.
``--jobs`` sets the number of mutants built at once, and each build gets its
share of the Makefile's ``--build-jobs``. ``--keep`` keeps the copies and the
models.

Survivors
---------

A surviving mutant either gets a new test from the unit's designer or is
proved equivalent. You run the proofs in ``dv/mutants/proofs`` with::

   python3 dv/mutants/prove.py [ID ...]

Without an ID it runs every proof. An ``.eqy`` file is an eqy project whose
gold design is ``rtl/`` and whose gate design is a copy carrying the mutant. An ``.sby`` file
is a miter of the unit module against its mutant, both started from reset,
that compares every output (data outputs while they are valid). ``prove.py``
renames the mutated module to ``<module>_mutant`` in its copy for this.

eqy proves equivalence partition by partition and needs matching registers
in both designs. A mutant that changes a register only in states that the
design never reaches, or only in values that are overwritten before use,
cannot be proved that way. For such a mutant the sby miter with the ``abc
pdr`` engine proves the outputs equal, and the row is waived with that proof
as its reason. At most two rows of the table may be waived, each with a
reason, and ``run.py`` fails on a third. You should run ``prove.py`` again
whenever a unit with a proof changes.

When a unit's tests first pass, you take its share into CI as follows:

#. Run ``draw.py --check``. Remove rows whose line is gone with
   ``draw.py --remove`` and fill the share again with ``draw.py --add UNIT``.
#. Set the row's test to the case that exercises the line, and commit the
   table before the first run.
#. Run ``make mutants MUTANT_UNITS=<unit>``, settle every survivor, and set the
   unit's ``ci`` column in ``units.txt`` to ``yes``.

Results
-------

The six units whose tests pass are in CI. Of their 15 mutants, 12 are killed,
one is proved equivalent by eqy and two are waived with an sby proof.

.. list-table:: Mutants of the units in CI
   :header-rows: 1

   * - Row
     - Line
     - Operator
     - Test
     - Outcome
   * - M01
     - ``qph_pcs_tx_adapter.sv:166``
     - ``reset_value``
     - ``pcs_tx/tx_reset_restart``
     - survived, waived
   * - M02
     - ``qph_pcs_tx_adapter.sv:231``
     - ``logic_swap``
     - ``pcs_tx/mix_fast``
     - survived, waived
   * - M03
     - ``qph_pcs_tx_enc.sv:115``
     - ``constant_step``
     - ``pcs_tx/mix_fast``
     - killed by ``a_one_start``
   * - M04
     - ``qph_mlcc_enc.sv:71``
     - ``logic_swap``
     - ``mlcc_enc/short_blocks``
     - killed by the request check
   * - M05
     - ``qph_mlcc_enc.sv:145``
     - ``relation_boundary``
     - ``mlcc_enc/short_blocks``
     - survived, equivalent (eqy)
   * - M06
     - ``qph_thp.sv:117``
     - ``invert_condition``
     - ``thp/switch_midrun``
     - killed by ``a_loop_exact``
   * - M07
     - ``qph_thp.sv:104``
     - ``constant_step``
     - ``thp/switch_midrun``
     - killed by ``a_chain_exact``
   * - M08
     - ``qph_tx_framer.sv:147``
     - ``drop_negation``
     - ``framer/modes``
     - killed by the block start check
   * - M09
     - ``qph_tx_framer.sv:177``
     - ``drop_term``
     - ``framer/full_size``
     - killed by ``RequestPerDataSlot``
   * - M10
     - ``qph_tx_framer.sv:73``
     - ``ternary_swap``
     - ``framer/modes``
     - killed by the DAC check
   * - M20
     - ``qph_bch_bm.sv:108``
     - ``logic_swap``
     - ``bch_dec/random_errors``
     - killed by ``a_lambda_constant_term``
   * - M21
     - ``qph_bch_bm.sv:64``
     - ``constant_step``
     - ``bch_dec/random_errors``
     - killed by the fail flag check
   * - M22
     - ``qph_bch_dec.sv:294``
     - ``ternary_swap``
     - ``bch_dec/random_errors``
     - killed by the output bit check
   * - M26
     - ``qph_hdr_receiver.sv:76``
     - ``constant_step``
     - ``link/timing``
     - killed by the header count check
   * - M27
     - ``qph_hdr_receiver.sv:108``
     - ``constant_step``
     - ``link/roundtrip``
     - killed by the header count check

The three survivors cannot be caught by any stimulus:

* M01 sets the reset value of ``index_q`` to 7. After a reset the hold
  register is empty, so no byte is read through ``index_q`` before
  ``load_hold`` sets it to 0. eqy fails on the ``index_q`` partition, and
  ``proofs/M01.sby`` proves the outputs equal.
* M02 turns ``emit && !group_end`` into ``emit || !group_end`` on the write of
  ``asm_q``. The extra writes go to the lane that the next emitted byte
  overwrites, or to lane 7, which lies outside ``asm_q``. eqy fails on the
  ``asm_q`` partitions, and ``proofs/M02.sby`` proves the outputs equal.
* M05 runs the delay loop of ``sym_pipe_q`` one stage further. The extra stage
  writes past the end of the array and is dropped at elaboration, and
  ``proofs/M05.eqy`` proves the designs equivalent.

Each proof was checked against a fault of the same module that is not
equivalent, and each of those checks failed as it should.

The other 15 rows belong to ``qph_acq``, ``qph_timing``, ``qph_eq``,
``qph_msd1``, ``qph_msd2`` and ``qph_mgmt``. They are drawn and wait for the
tests of their units. Units without a testbench carry the test
``<testbench>/pending``.

.. list-table:: Mutants per unit
   :header-rows: 1

   * - Unit
     - Control
     - Data
     - State
   * - ``qph_pcs_tx``
     - 2
     - 1
     - in CI, 1 killed, 2 waived
   * - ``qph_mlcc_enc``
     - 1
     - 1
     - in CI, 1 killed, 1 equivalent
   * - ``qph_thp``
     - 1
     - 1
     - in CI, 2 killed
   * - ``qph_tx_framer``
     - 2
     - 1
     - in CI, 3 killed
   * - ``qph_bch_dec``
     - 1
     - 2
     - in CI, 3 killed
   * - ``qph_link``
     - 1
     - 1
     - in CI, 2 killed
   * - ``qph_acq``
     - 1
     - 2
     - drawn
   * - ``qph_timing``
     - 1
     - 1
     - drawn
   * - ``qph_eq``
     - 1
     - 1
     - drawn
   * - ``qph_msd1``
     - 1
     - 1
     - drawn
   * - ``qph_msd2``
     - 1
     - 2
     - drawn
   * - ``qph_mgmt``
     - 2
     - 1
     - drawn

On the 2-job build the 15 mutants of the CI units take about five minutes,
most of it in the Verilator builds (one per mutant and one per testbench for
the unchanged copy).
