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

``dv/mutants/run.py`` first runs every selected test on the unchanged design.
With ``--models``, as ``make mutants`` passes it, the test runs on the model that
``make test`` built in the same build folder, and the make target builds any of
those models that is missing or out of date. If ``make test`` has already passed
the case on that model, the runner takes that result instead of running the
case again. The log must start with the same command (model, seed and
plusargs), be newer than the model and end with the simulator's closing report.
Without ``--models``, the runner builds each testbench once against an unchanged
copy of ``rtl/``.

Then, for each row, it copies ``rtl/`` to ``<build>/<id>/rtl``, links ``dv/``
beside the copy, replaces the old text with the new text and runs Verilator
from ``<build>/<id>`` with the flags of the Makefile and the file list of the
testbench. The copy is found through the same relative paths as ``rtl/`` in
``make test``, and the model goes to ``<build>/<id>/build/<testbench>``, so
every generated file that the fault does not touch is the same as in the model
of ``make test``. The build is checked afterwards for any source read from the
repository's own ``rtl/``. The case runs with the plusargs of its line in
``cases.txt`` and the same seed as in ``make test``. The make target passes
``--vectors``, so testbenches with generated vectors reuse those of ``make
test``.

When ``ccache`` is installed, the runner compiles every mutant through it
(``OBJCACHE=ccache``). ``make mutants`` keeps the cache in ``<build>/ccache``
and sets the ccache sloppiness that lets it take Verilator's precompiled
headers. ``.ci/run`` installs ccache and exports ``OBJCACHE=ccache``, so that
the models of ``make test`` fill the cache and each mutant recompiles only the
generated files that its line changes. A mutant whose build misses the cache
costs what it cost without ccache.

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
``--jobs`` sets the number of mutants built and run at once, and each build
gets its share of the Makefile's ``--build-jobs``. The rows start in the order
of their cases' time limits, longest first. ``--keep`` keeps the copies and the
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

eqy proves equivalence partition by partition and, with its default
matching, needs every register to agree in both designs. A mutant that changes
a register only in states that the design never reaches, or only in values
that are overwritten before use, fails on that register's partition. You can
still prove it with eqy if you leave the mutated register unmatched
(``gold-nomatch`` and ``gate-nomatch``) and bring the logic that reads it into
one partition with ``merge`` or ``amend``, so that the masking lies inside the
partition. A partition that is masked only because of the reset state needs the
``abc pdr`` engine, because k-induction cannot tell those states from
unreachable ones. M01 and M02 predate this and are waived with an sby miter as
their reason. At most two rows of the table may be waived, each with a reason,
and ``run.py`` fails on a third, so every later survivor needs a new test or an
eqy proof. You should run ``prove.py`` again whenever a unit with a proof
changes.

When a unit's tests first pass, you take its share into CI as follows:

#. Run ``draw.py --check``. Remove rows whose line is gone with
   ``draw.py --remove`` and fill the share again with ``draw.py --add UNIT``.
   A row whose old text now sits on exactly one other line is reported as
   moved. It keeps the line of the draw, and ``run.py`` and ``prove.py`` apply
   the fault where the text is now.
#. Set the row's test to the case that exercises the line, and commit the
   table before the first run.
#. Run ``make mutants MUTANT_UNITS=<unit>``, settle every survivor, and set the
   unit's ``ci`` column in ``units.txt`` to ``yes``.

Results
-------

All twelve units are in CI. Of the 30 mutants, 25 are killed, three are proved
equivalent by eqy and two are waived with an sby proof.

.. list-table:: Mutants
   :header-rows: 1

   * - Row
     - Line
     - Operator
     - Test
     - Outcome
   * - M01
     - ``qph_pcs_tx_adapter.sv:166`` (now 172)
     - ``reset_value``
     - ``pcs_tx/tx_reset_restart``
     - survived, waived
   * - M02
     - ``qph_pcs_tx_adapter.sv:231`` (now 271)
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
     - ``qph_tx_framer.sv:147`` (now 148)
     - ``drop_negation``
     - ``framer/modes``
     - killed by the block start check
   * - M09
     - ``qph_tx_framer.sv:177`` (now 178)
     - ``drop_term``
     - ``framer/full_size``
     - killed by ``a_request_per_data_slot``
   * - M10
     - ``qph_tx_framer.sv:73`` (now 74)
     - ``ternary_swap``
     - ``framer/modes``
     - killed by the DAC check
   * - M11
     - ``qph_acq.sv:172``
     - ``constant_step``
     - ``acq/acquire_15m``
     - killed by ``a_locked_without_timing``
   * - M12
     - ``qph_acq_phase.sv:92``
     - ``constant_step``
     - ``acq/acquire_ideal``
     - killed by the coarse phase check
   * - M13
     - ``qph_acq_tag.sv:78``
     - ``arith_swap``
     - ``acq/acquire_full``
     - killed by ``a_cw_range``
   * - M16
     - ``qph_eq_fbf.sv:127`` (now 126)
     - ``reset_value``
     - ``eq/reset``
     - survived, equivalent (eqy)
   * - M17
     - ``qph_eq_ffe.sv:60`` (now 61)
     - ``arith_swap``
     - ``eq/feedback_full``
     - killed by the output check
   * - M19
     - ``qph_msd1_l2buf.sv:133`` (now 134)
     - ``index_step``
     - ``msd1/random``
     - killed by the level-2 read check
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
   * - M23
     - ``qph_msd2_detect.sv:162`` (now 163)
     - ``logic_swap``
     - ``msd2/random``
     - killed by ``a_ebuf_overflow``
   * - M24
     - ``qph_msd2_client.sv:192`` (now 204)
     - ``drop_term``
     - ``msd2/ppm_slow``
     - killed by the idle deletion and buffer fill checks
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
   * - M28
     - ``qph_mgmt_coef.sv:92`` (now 119)
     - ``equality_swap``
     - ``mgmt/ffe_commit``
     - killed by the commit word check
   * - M29
     - ``qph_regfile.sv:292`` (now 333)
     - ``reset_value``
     - ``mgmt/mgmt_reset``
     - survived, equivalent (eqy)
   * - M32
     - ``qph_msd1_l2buf.sv:75``
     - ``equality_swap``
     - ``msd1/boundaries``
     - killed by ``a_addr_range`` of ``qph_ram_1p``
   * - M33
     - ``qph_msd2_align.sv:89``
     - ``constant_step``
     - ``msd2/random``
     - killed by the aligned block check
   * - M34
     - ``qph_timing_dd.sv:168``
     - ``reset_value``
     - ``acq/reset``
     - killed by the detector output check after reset
   * - M35
     - ``qph_timing_dd.sv:148``
     - ``drop_term``
     - ``acq/dd_15m``
     - killed by the decision-directed error check
   * - M36
     - ``qph_mgmt_eq_cfg.sv:55``
     - ``constant_step``
     - ``mgmt/ffe_commit``
     - killed by the ``FFE_COMMIT.LIVE`` check after the partner switch

The lines of M15, M18 and M25 were gone when their units joined, so the rows
left the table and M31 to M33 were drawn for ``qph_timing``, ``qph_msd1`` and
``qph_msd2``. The text of M15 and M25 now stands on two lines each, and the
assignment of M18 was reformatted. ``qph_timing`` has no testbench of its own,
so its rows use cases of ``acq``. When the decision-directed detector, the
gears and the lock counts were added, the lines of M14 and M31 were gone
(M31 now stands on two lines), the rows left with the proof of M31, and M34
and M35 were drawn for ``qph_timing``. M35 runs ``acq/dd_15m``, because the
default case of the unit does not turn the decision-directed detector on.
When the tx reset of the THP shadows moved to a flop of its own, the line of
M30 was gone, the row left, and M36 was drawn for ``qph_mgmt``. It survived
its default case ``mgmt/regs_12m5``, which never commits an FFE set, and runs
``mgmt/ffe_commit``, which reads the ``LIVE`` flag that the fault holds low.

The five survivors cannot be caught by any stimulus:

* M01 sets the reset value of ``index_q`` to 7. After a reset the hold
  register is empty, so no byte is read through ``index_q`` and no word is
  released before ``load_hold`` sets it to 0. eqy fails on the ``index_q``
  partition, and ``proofs/M01.sby`` proves the outputs equal.
* M02 turns ``emit && !group_end`` into ``emit || !group_end`` on the write of
  ``asm_q``. The extra writes go to the lane that the next emitted byte
  overwrites, or to lane 7, which lies outside ``asm_q``. eqy fails on the
  ``asm_q`` partitions, and ``proofs/M02.sby`` proves the outputs equal.
* M05 runs the delay loop of ``sym_pipe_q`` one stage further. The extra stage
  writes past the end of the array and is dropped at elaboration, and
  ``proofs/M05.eqy`` proves the designs equivalent.
* M16 resets ``header_f_q`` to 1, so the first decision after a reset takes
  the sign of the filter output instead of the pilot. In that cycle every
  product register still holds the zero amplitude of the reset and
  ``small_f_q`` is clear, so the wrong sign changes no sum and no output, and
  the next decision takes the pilot again. ``proofs/M16.eqy`` leaves
  ``header_f_q`` and ``neg_q`` unmatched, amends the product and amplitude
  registers into the partitions of the sums, and proves those with ``abc
  pdr``.
* M29 resets ``local_rdata_q`` to all ones. The register reaches ``rsp_q``
  only while ``target_q`` names the settings, status or link block, and only a
  read sets ``target_q`` to a block. The same read loads ``local_rdata_q``, so
  the reset value is never read. ``proofs/M29.eqy`` proves the register with
  ``target_q`` and ``rsp_q`` in one partition (proved again after the
  register decode moved to one table of ranges).
Each proof was checked against a fault of the same module that is not
equivalent, and each of those checks failed as it should.

M32 lets the level-2 buffer pop its write queue only when the queue is empty.
The RAM port still writes the queue head in every free cycle while the count is
not zero, and the count now wraps between 3 and 0, so every word reaches the
RAM one free cycle later than before. Within ``qph_msd1`` pushes come at least
four cycles apart and even-point reads never come in two cycles running, so
the queue cannot overflow. What remains is a write of the second queue entry,
which holds nothing from after the reset, in the first free cycles after a
reset. It fails ``a_addr_range`` when the initial address of that entry lies
beyond the RAM, as it does with the seed of ``msd1/boundaries`` (about one seed
in five). M32 first ran against ``msd1/random``, whose seed left the address in
range. The kill therefore depends on the seed. A case that starts the model
with every register at ones (``+verilator+rand+reset+1``) kills M32 for any
seed, and the unchanged design passes ``msd1/random`` that way.

.. list-table:: Mutants per unit
   :header-rows: 1

   * - Unit
     - Control
     - Data
     - State
     - Mutant time (s)
   * - ``qph_pcs_tx``
     - 2
     - 1
     - 1 killed, 2 waived
     - 35
   * - ``qph_mlcc_enc``
     - 1
     - 1
     - 1 killed, 1 equivalent
     - 12
   * - ``qph_thp``
     - 1
     - 1
     - 2 killed
     - 16
   * - ``qph_tx_framer``
     - 2
     - 1
     - 3 killed
     - 26
   * - ``qph_acq``
     - 1
     - 2
     - 3 killed
     - 112
   * - ``qph_timing``
     - 1
     - 1
     - 2 killed
     - 96
   * - ``qph_eq``
     - 1
     - 1
     - 1 killed, 1 equivalent
     - 33
   * - ``qph_msd1``
     - 1
     - 1
     - 2 killed
     - 15
   * - ``qph_bch_dec``
     - 1
     - 2
     - 3 killed
     - 67
   * - ``qph_msd2``
     - 1
     - 2
     - 3 killed
     - 95
   * - ``qph_link``
     - 1
     - 1
     - 2 killed
     - 18
   * - ``qph_mgmt``
     - 2
     - 1
     - 2 killed, 1 equivalent
     - 74

The mutant time above is the wall time of the unit's rows, each built and run
on one job with two rows at a time. The models of the unit testbenches were
first built through ccache, as ``.ci/run`` builds them. ``make mutants`` then
took 5 min 49 s of wall time and 387 s of CPU time on two jobs of the shared
8-core machine. The flow before ccache, with every mutant built from scratch
and the long coroutines of the ``acq`` and ``mgmt`` testbenches compiled
without optimization, took 20 min 27 s and 1,383 s on the same machine. Both
runs included the baseline runs of the unchanged design, because no ``make
test`` logs were present. ccache served 502 of the 624 compiler calls. A
mutant that only changes code inside a module rebuilds in a few seconds, and
one that lets Verilator drop logic, such as M11 (``valid_d`` held at 0),
changes more of the generated files and takes about a minute. 25 rows were
killed and the 5 survivors are the 3 proved equivalent and the 2 waived ones,
as before.

``proofs/M29.eqy`` was run again after the timing loop registers were added
to ``qph_regfile`` and still proves M29.

The rate adapter gained its release output (``fifo_release_o``) after M01 and
M02 were drawn. The text of M01 now stands on three lines, the reset, flush and
load branches of ``index_q``, so the row names the reset line, and M02 names
the line where its text moved. The miter of ``proofs/M01.sby`` and
``proofs/M02.sby`` compares the release output as well, and both proofs still
pass. Without that comparison the miter also passed a fault that releases a
word while one of its frame starts is still unsent.
