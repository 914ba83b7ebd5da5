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
   * - Decision-directed timing detector at the top level
     - ``qph_timing`` takes the FFE outputs and turns the decision-directed
       detector on when the startup state is Data. Only the unit testbench
       runs it, with its own FFE model. ``timing_lock_o`` and the
       ``lock_lost_o`` pulse of the timing instance do not reach the link
       controller yet, because the startup machine is not built.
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
   * - Decision-directed pull-in range
     - The decision-directed detector reads the timing error only within about
       0.025 symbol of the phase the FFE was trained at (``acq/dd_15m``,
       ``acq/dd_50m``), because a larger offset closes the eye of the
       THP-expanded lattice. With ``PILOT_IN_DATA`` cleared the loop must
       therefore be settled before Data. ``acq/dd_loop_full`` enters Data in
       block 6. In block 4 at full size the pilot-aided loop was still
       0.6 ppm and 0.036 symbol off, and the loop then walked away in Data.
       Keep ``PILOT_IN_DATA`` set (its reset value) unless the startup
       sequence guarantees that.
   * - Coarse phase load
     - The phase pulse moves the sampling instant by exactly the loaded amount
       (``acq/phase_load_15m``, ``acq/phase_load_50m``), but the coarse phase
       carries the skew of the fiber channels. After the pulse the sampling
       instant was up to 0.44 symbol (15 m) and 0.53 symbol (50 m) from the
       detector zero when the later neighbour of the peak is the larger one.
       ``TIM_PHASE_LOAD.ENABLE`` is therefore cleared at reset.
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
   * - ``acq/model_loop_rehold``
     - When the loop is held for a few cycles after timing lock and released,
       ``qph_timing`` adds the coarse frequency estimate of the first closing
       to F again, although that estimate was already used. The frequency
       word jumps by about 100 ppm and timing lock is regained only five
       blocks later.

Missed targets
--------------

No target figure has been measured and missed. The targets that are not
measured yet are listed above.
