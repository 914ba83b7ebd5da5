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
   * - Autonomous startup
     - The startup machine, the THP offer exchange, fallback, relink and the
       link-quality monitor are built in ``qph_link`` and tested against the
       specification in the link testbench, which stands in for the equalizer,
       the timing loop and the decoder. ``qph_eq`` has no mode, restart or report
       ports yet and ``qph_timing`` has no loss-of-lock pulse or
       decision-directed enable, so in ``qph_core`` the machine sees an equalizer
       that never converges. ``LINK_CTRL.AUTO_START`` is therefore 0 after reset,
       the top-level cases force Data over MDIO, and no top-level case runs the
       machine on its own.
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
       domain is in reset or the link is down. The adapters also leave reset two
       client cycles before the core's client datapath, whose reset is asserted
       and released through a longer chain. Frames sent then are dropped and
       counted by the core.
   * - Unit tests of the receive gating
     - Codewords received while the link is not up are decoded as failed and
       not counted. This is checked only by the top-level cases.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Failure
   * - ``top/thp_change_c``
     - An FFE commit armed for set 2 after the partner's switch to set 2 stays
       armed, so B keeps the old FFE, codewords fail until the end and A-to-B
       traffic does not recover. The specification (Coefficient sets under
       management) has the set go live at the next block start, because the
       partner already runs it. The equalizer does not follow that rule yet.

Missed targets
--------------

No target figure has been measured and missed. The targets that are not
measured yet are listed above.
