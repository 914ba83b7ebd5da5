Known issues
============

This list holds every feature not yet built, every missed target and every
test that fails on the design as it stands. A failing test stays in the suite
and is named in ``dv/known_failures.txt``, so ``make test`` reports it as a
known failure instead of failing.

Features not built yet
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Startup machine
     - ``qph_link`` reports S1-only or, when management forces it, Data. The
       Train and Offer states, the THP offer exchange, fallback and relink are
       specified (Link controller and startup) but not built, so the rules for
       header failures during startup and for partner resets have no test yet.
   * - Equalizer adaptation
     - The FFE and feedback sets come from management. LMS training on S2, the
       decision-directed update, the channel estimate, the computation of the
       THP set offered to the partner and the second tap bank for fallback are
       not built.
   * - Decision-directed timing detector
     - Only the pilot-aided detector is built. The loop gains and lock
       thresholds of ``qph_timing`` are constants in ``qph_core``, not registers.
   * - Acquisition and tracking targets
     - Not measured at the top level. The unit testbench of ``qph_acq`` and
       ``qph_timing`` closes the loop on the channel model (see
       :doc:`acquisition`), but the two-instance runs use ideal sampling with
       the loop held.
   * - AXI4-Stream status counters
     - The four status pulses of ``qph_axis_top`` are top-level outputs and are
       not counted by management.
   * - Coverage and formal targets
     - ``make coverage`` and ``make formal`` do not exist yet.
   * - Mutation shares
     - ``make mutants`` runs the shares of ``qph_pcs_tx``, ``qph_mlcc_enc``,
       ``qph_thp``, ``qph_tx_framer``, ``qph_bch_dec`` and ``qph_link``. The
       shares of the other six units are drawn but have not joined CI
       (``ci`` column of ``dv/mutants/units.txt``). The table was drawn before
       any run but first committed after the first runs, and both waivers are
       used (M01 and M02, proved equal by an sby miter, which the rule does not
       name).

Limits of the design as built
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Limit
     - Detail
   * - Shortened blocks
     - With one codeword per data sub-block the line carries about 0.88 Gb/s
       of client data. A 125 MHz client then overflows the client FIFO with long
       frames, so the top-level cases at that size run the client clocks at the
       shortened line's byte rate. Full-rate traffic is tested at full size.
   * - Main-cursor lag
     - The acquisition tag is placed ``MAIN_LAG`` symbols after the S1
       correlation peak. Software must set ``MAIN_LAG`` to the main cursor of the
       channel estimate that the FFE set was designed for.
   * - Flushed frames
     - Frames still inside the client FIFO when a reset flushes it are lost
       without a counter.
   * - Receive restart
     - After a reset the level-2 detector waits for the next data sub-block
       once the elastic buffer is up, so up to one sub-block of data is lost.
   * - Variant B resets
     - The AXI4-Stream adapters follow the client reset input. The software
       reset bit does not reach them, and ``tready`` does not show that the tx
       domain is in reset or the link is down. Frames sent then are dropped and
       counted by the core.
   * - Reference model corners
     - The model's receive decoder merges two frames when a start block arrives
       inside a frame, leaves a frame unmarked when its terminate in lane 0 has
       ``bad`` set, and does not saturate pilot and header amplitudes above 255.
       The RTL follows the specification in all three. The testbenches that
       compare with the model work around these corners.
   * - Unit tests of the receive gating
     - Codewords received while the link is not up are decoded as failed and
       not counted. This is checked only by the top-level cases.

Layout and gate-level coverage
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Units laid out
     - ``make pnr`` has passed for ``qph_thp``, ``qph_timing``, ``qph_msd1``
       and ``qph_axis_rx_adapter``, the last two with their macros (see
       :doc:`implementation`). The layout of ``qph_pcs_tx`` was stopped before
       it finished, and the other units, among them every submodule of
       ``qph_eq`` and ``qph_bch_dec`` and the hard-bit buffer of
       ``qph_bch_dec``, have not been laid out.
   * - Gate-level reset from unknown state
     - ``make gates`` fails. In 1 of 3,999 samples a control output of the
       synthesized GMII top was reported unknown, although the values printed
       in the same step were known, and the data outputs were reported unknown
       in every sample although all were known at the end. The cause is not
       found, so it counts as a failure.
   * - Top-level case on the netlist
     - Not run, because ``make gates`` stops at the failed reset check.
   * - Wiring between units
     - The tops are laid out unit by unit, so the wiring between units and the
       glue logic of ``qph_core``, ``qph_eq`` and ``qph_bch_dec`` around their
       submodules are timed only after synthesis.
   * - Register-file collisions
     - ``qph_ram_1r1w`` expects a read of the word being written at the same
       edge to return the old word. The macro model does so, but the Liberty
       view of the register file does not state it.
   * - Elastic buffer in flops
     - The 64 x 87 elastic buffer of ``qph_msd2`` is over the flow limit of
       4,096 bits and stays in flops, because no platform macro has two clocks
       and an unregistered read. ``syn/config.mk`` raises the limit for the
       blocks that contain it.
   * - Stale synthesis rows
     - The synthesis figures of ``qph_bch_dec``, ``qph_msd2`` and both tops
       were measured with their large arrays cut to one row, before the
       wrappers used macros.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Failure
   * - ``top/reset_tx``
     - After a reset of the tx domain alone the transmitter comes back with THP
       set 0 instead of the last live set, so the partner's codewords fail until
       software commits again.
   * - ``top/reset_client``
     - A client reset cuts the frame being delivered on the GMII receive port
       without ``rx_er``.
   * - ``top/reset_mgmt``
     - While the partner falls back to S1-only after its management reset, the
       receiver keeps the last good header's state for the partner and passes
       decoded zero data sub-blocks to its client as false carrier and bad frames,
       with three short frames that carry no mark.

Missed targets
--------------

No target figure has been measured and missed. The targets that are not
measured yet are listed above.
