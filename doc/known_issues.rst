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
     - ``qph_eq`` trains, tracks, estimates the channel and keeps the second
       bank for fallback, and the unit testbench checks it against the model.
       The startup machine does not drive ``mode_i`` and ``train_restart_i``
       yet, so the adaptation has no top-level test.
     - LMS training on S2, decision-directed tracking, the channel estimate,
       the THP offer and the training bank for fallback are built in
       ``qph_eq`` (see :doc:`equalizer`, section *Adaptation*), but no
       committed test checks them yet. The existing ``eq`` and ``rxchain``
       cases run the unit in ``EQ_MODE_FIXED`` only. ``qph_core`` holds the
       unit in ``EQ_MODE_FIXED`` with no restart until ``qph_link`` drives
       ``mode_i`` and ``train_restart_i``, so the top level never trains. The
       target of convergence within 4 full-size blocks on the 50 m channel at
       25.01 dB is not measured by any committed case.
   * - Decision-directed timing detector
     - Only the pilot-aided detector is built. The loop gains and lock
       thresholds of ``qph_timing`` are constants in ``qph_core``, not registers.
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
   * - Client statistics at the top level
     - The ``stats`` case of ``tb_mgmt`` compares every statistic with the
       bench's own counts. No top-level case yet compares the client statistics
       with the frame scoreboards, and the link-quality figure is checked at the
       top level only on a clean channel (255).
   * - Link-quality figure in use
     - The figure is computed and reported in the statistics, but the header
       field ``link_quality`` is still sent as 0 and no fallback acts on it,
       because the startup machine is not built.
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
       domain is in reset or the link is down. The adapters also leave reset two
       client cycles before the core's client datapath, whose reset is asserted
       and released through a longer chain. Frames sent then are dropped and
       counted by the core.
   * - Variant B line drop inside a packet
     - ``tready`` falls when the link goes down or the transmitter is reset, so a
       packet that is open at that moment ends dry. The ``line_ready`` case of
       ``tb_axis`` drops the line only between packets, and no top-level case
       takes the link down under AXI4-Stream traffic.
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
   * - ``top/thp_change_c``
     - An FFE commit armed for set 2 after the partner's switch to set 2 stays
       armed, so B keeps the old FFE, codewords fail until the end and A-to-B
       traffic does not recover. The specification does not say whether an armed
       set whose number the partner already runs applies at the next block
       start. The test expects it to, because the link must recover.
     - After a reset of the tx domain alone the transmitter comes back with THP
       set 0 instead of the last live set, so the partner's codewords fail until
       software commits again.
   * - ``top/reset_client``
     - A client reset cuts the frame being delivered on the GMII receive port
       without ``rx_er``.
   * - ``eq/training_50m``, ``eq/tracking_50m``, ``eq/fallback_15m``,
       ``eq/restart_15m``, ``eq/freeze_50m``, ``eq/gears_15m``,
       ``eq/gaps_15m``, ``eq/converge_15m``, ``eq/converge_50m``
     - When a restart acts on a block-start position, the RTL drops the error
       power of the block that starts there, which the specification shows.
       In ``eq/gears_15m`` this delays convergence by a block, so the offer and
       the feedback outputs after it differ from the model. Every ``eq_o``
       word, ``report_o`` and the estimate outputs agree with the model
       everywhere else.
       traffic does not recover. The specification (Coefficient sets under
       management) has the set go live at the next block start, because the
       partner already runs it. The equalizer does not follow that rule yet.
   * - ``eq/freeze_50m``
     - While ``EQ_ADAPT.FREEZE`` is set in ``EQ_MODE_TRAIN``, the RTL shows
       ``TRAINING`` as 0 in ``EQ_ADAPT_STATUS``. The model keeps it at 1,
       because it reads the flag as independent of ``FREEZE``. Every other
       output agrees with the model.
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

The fixed-point loss against floating point with trained sets meets its target
(0.11 dB on 15 m and 0.17 dB on 50 m, see :doc:`model`), but the trained sets
themselves leave the slicer about 0.5 dB below the MMSE design at the same
channel noise. On 50 m at 25.01 dB the training error power settles near 260
against about 229 for the designed set on the same pilots, and neither 20
blocks of training nor 8 blocks of tracking in Data bring it down (``qph_cli
--adapt --profile 50m --snr 25.01:25.01:1 --train-blocks 20 --track-blocks 8
--verbose``). The cause has not been found.
With trained sets the fixed-point runs had one failed codeword in 60,031 at
25.00 dB on 15 m, and with ``--seed 2`` one on 15 m and two on 50 m, so
``qph_cli --full --adapt`` reports a failure at the reference operating point. The throughput target is measured with designed sets only.
