Known issues
============

This list holds every feature not yet built or not yet joined up, every missed
target and every test that fails on the design as it stands. A failing test
stays in the suite and is named in ``dv/known_failures.txt``, so ``make test``
reports it as a known failure instead of failing.

Features not built or not joined up
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Feature
     - State
   * - Autonomous startup
     - ``LINK_CTRL.AUTO_START`` is 1 after reset and the machine drives the
       equalizer, the timing loop and, on every relink, ``qph_acq``. The
       ideal-sampling cases clear the bit before they force Data. The ``+auto``
       cases of ``dv/tb/top`` start both ends from reset with the loops closed
       through the channel model. At the shortened size ``top/thp_exchange``
       passes (both ends in Data 9.1 and 9.0 blocks after reset, link up at
       15.4), and ``top/apart_4`` reaches Data at both ends but fails on a
       testbench read (see *Failing tests*). The other ``+auto`` cases fail as
       listed below. At the shortened size the testbench writes that size's
       loop gains (``KP`` 5, ``KI`` 10), so those runs are not free of
       software.
   * - Acquisition and tracking targets at the top level
     - Not measured at the full size, where the targets apply. At the
       shortened size both ends reached Data within 10.3 blocks and the link
       was up at 16.7 blocks. The RMS timing error after lock has no result.
   * - Block timing lost inside a codeword
     - ``a_first_while_open`` of ``qph_bch_dec`` fires when block timing ends
       while ``qph_msd1`` has a codeword open, because the next codeword then
       starts before the open one was completed. It stopped the first of the
       shortened runs above in A at 18.9 blocks, two blocks after B's relink,
       which is where A is expected to relink on the partner reset and restart
       ``qph_acq``. With ``+auto`` at ``CW_PER_SB`` = 8 it fires about 480
       cycles after the second S1 that a receiver sees, on 15 m and 50 m. No
       fix is made yet. The decoder stream needs a rule for a codeword cut by
       the loss of block timing.
   * - Timing loop rules in the model
     - ``TIM_DD.PILOT_S1`` and ``TIM_TED_OFFSET`` are not in the C model of the
       loop. The ``acq`` bench runs with S1 errors on and no offset, which the
       model follows, so the reset values of both are exercised only at the
       top level.
   * - Equalizer adaptation at the top level
     - ``qph_eq`` trains, tracks, estimates the channel and keeps the second
       bank for fallback, and the unit testbench checks it bit for bit against
       the model. At the top level only the ``+auto`` runs train. One of them
       reached Data and carried traffic on trained sets (see *Autonomous
       startup*).
   * - Variant B at the top level
     - ``tb_top_axis`` runs two ``qph_axis_top`` instances through the channel
       model (see :doc:`verification`). No case links a variant A instance
       with a variant B instance, and the variant B cases have no clock step
       and no THP change.
   * - Client statistics at the top level
     - Every top-level case with traffic compares the statistics snapshot with
       the testbench's port records and scoreboards. The link-quality figure is
       printed but not checked, and the PRBS statistics are checked only in
       ``top/prbs_errors``.
   * - Coverage and formal targets
     - ``make coverage`` and ``make formal`` do not exist yet.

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
       detector zero. ``TIM_PHASE_LOAD.ENABLE`` is therefore cleared at reset.
   * - Main-cursor lag
     - The acquisition tag is placed ``MAIN_LAG`` symbols after the S1
       correlation peak, or at the lag of the channel estimate when
       ``EQ_ADAPT.EST_SELECT`` is set. The estimate picks the first tap above
       ``2^-EST_SHIFT`` of the main cursor, which on the 50 m channel gives 2
       where the channel table's largest tap is at 3 (see :doc:`equalizer`).
   * - Coefficient commits while the machine runs
     - Software THP commits and the loads of the startup machine share the
       framer's one pending switch. Software must not commit THP sets while
       ``LINK_CTRL.AUTO_START`` is set.
   * - Flushed frames
     - Frames still inside the client FIFO when a reset flushes it are lost
       without a counter.
   * - Receive restart
     - After a reset the level-2 detector waits for the next data sub-block
       once the elastic buffer is up, so up to one sub-block of data is lost.
   * - Variant B line drop inside a packet
     - ``tready`` falls when the link goes down or the transmitter is reset, so a
       packet that is open at that moment ends dry. ``top_axis/reset_rx`` and
       ``top_axis/reset_rx_a`` take the link down inside a packet.
   * - Unit tests of the receive gating
     - Codewords received while the link is not up are decoded as failed and
       not counted. This is checked only by the top-level cases.
   * - Mutation table
     - The table was drawn before any run but first committed after the first
       runs of six units, and both waivers are used (M01 and M02, proved equal
       by an sby miter, which the rule does not name). M14, M15 and M31 left the
       table because their lines are gone, and M34 and M35 were drawn for
       ``qph_timing`` in their place. ``make mutants`` on the design as it
       stands kills 25 rows, proves M05, M16 and M29 equivalent and waives
       M01 and M02.
   * - Arming for the partner's running set
     - An FFE commit armed for the THP set that the partner already runs goes
       live at the next block start. Only the top-level case
       ``top/thp_change_c`` and the model self-tests check this. The ``eq``
       unit testbench ties the partner inputs of ``qph_eq`` low.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Best figure and reason
   * - CI time on a 2-core machine
     - CI should finish within 30 minutes on a 2-core machine. ``bash .ci/run``
       without ``make mutants`` took 34 minutes on an 8-core machine shared with
       other builds, the Verilator builds of the two-instance and equalizer
       testbenches take several minutes each, and the 254 cases of ``make test``
       took 67 minutes of CPU time, so about an hour is expected on two cores.
       No 2-core run has been made. The full-size cases already run under
       ``make test-long`` instead of ``make test``.
   * - Trained sets against the MMSE design
     - The trained sets leave the slicer 0.1 to 0.3 dB below the MMSE design
       at the same channel noise (floating point at 25.01 dB: 24.91 dB on
       15 m and 24.84 dB on 50 m against 25.01 and 25.00 dB for the designed
       sets, ``qph_cli --adapt``). The gap was about 0.5 dB until the reset
       gears let the feedback taps lead (:doc:`equalizer`, *Choosing the
       gears*). The rest comes from slow modes of the LMS, in which FFE taps
       that see only past symbols and the feedback taps cancel the same
       post-cursor ISI. With the reset gears no codeword failed in 60,031 at
       25.00 dB on either channel with seeds 1 and 2, in float and fixed point.
       The throughput target at the top level is still measured with designed
       sets only.
   * - Equalizer convergence within 4 blocks
     - On 50 m training takes 5 full-size blocks from the restart
       (``eq/converge_50m``), and on 15 m it takes 4. The reset gears that
       close most of the gap above cost one block against the earlier 3 and
       4. The 4-block figure is the design review's estimate for the 16-block
       acquisition budget, which is not yet measured at the top level.

Layout and gate-level coverage
------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - State
   * - Units laid out
     - ``make pnr`` has passed for ``qph_thp``, ``qph_timing``, ``qph_msd1``,
       ``qph_axis_rx_adapter``, ``qph_pcs_tx``, ``qph_axis_tx_adapter``,
       ``qph_mlcc_enc``, ``qph_tx_framer``, ``qph_regfile`` and
       ``qph_mdio_slave``, with the
       macros of ``qph_msd1`` and ``qph_axis_rx_adapter`` in place (see
       :doc:`implementation`). ``qph_acq``, ``qph_msd2``, ``qph_link``, the
       other submodules of ``qph_mgmt``, every submodule of ``qph_eq`` and
       ``qph_bch_dec`` and the hard-bit buffer of ``qph_bch_dec`` have not
       been laid out for lack of machine time. ``qph_msd2`` (36,945 cells)
       and ``qph_acq`` (15,690 cells) are under the limit and go whole.
   * - Full-top synthesis slack
     - After synthesis the clk_tx domain fails by 3,427.2 ps in
       ``qph_gmii_top`` and 3,429.3 ps in ``qph_axis_top``, on the paths from
       the synchronized tx reset to the synchronous reload of ``taps_q`` and
       ``taps_set_q`` in ``qph_mgmt_coef``. The reset net has 2,117 loads and
       no buffer tree before placement. Every other clk_tx path meets timing
       with at least 1,457.4 ps to spare. The reload select needs a local flop
       set by the tx reset, so that the reset net drives no data pin.
   * - Top-level case on the netlist
     - Not run yet. The reset check of ``make gates`` passes, but the
       Verilator model of the top-level testbench with the flattened netlist
       of 294,343 cells grew past 9.7 GB within 8 minutes of verilation and
       was stopped before it was built. Run ``make gates`` when that much
       memory is free.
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
     - The synthesis figures of the smaller units that :doc:`implementation`
       does not name as measured again were taken on older sources.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Reason
   * - ``acq/model_acq_reset_edge``
     - ``qph_acq`` finds an S1 peak only from sample 131 after reset on,
       counting the first sample taken after reset as sample 0. The
       acquisition specification starts detection 140 samples after reset,
       when every sample that a decision reads was taken after reset, which is
       sample 129, and the model follows that. A peak on sample 129 or 130 is
       found one block later by the RTL.
   * - ``top/apart_4``, ``top/apart_8``
     - The startup watcher of the testbench reads B over MDIO while B is still
       held in reset, and B gives no answer, as a port behind a reset must.
       The startup itself completes: in ``apart_4`` A reached Data 13.2 blocks
       after its reset and B 9.2 blocks after its own.
   * - ``top/silence_b_to_a``, ``top/auto_partner_reset``,
       ``top/ppm_step_auto``
     - ``a_first_while_open`` of ``qph_bch_dec`` fires when block timing is
       lost while a codeword is open (see *Block timing lost inside a
       codeword* above).
   * - ``top/fallback_snr``
     - After the SNR drop the fallback loses 78 frames from A to B and 13
       from B to A and marks others bad.
   * - ``top/fallback_channel``
     - ``a_state_legal`` of the link of the client FIFO fires at the first
       clock edge after the testbench turns assertions on, before any reset is
       released. It depends on the seed (the random initial state), like
       ``top_axis/reset_client`` and ``top_axis/reset_sw`` below. The cause is not
       found. Either a reset does not reach the link's state before that edge
       or the testbench turns the assertions on too early.
   * - ``top_full/acq_15m_1`` to ``acq_15m_4``, ``acq_50m_1`` to
       ``acq_50m_4``, ``fallback_channel_full``,
       ``throughput_auto_15m`` and ``throughput_auto_50m``
     - At full size the assertion ``a_first_while_open`` of ``qph_bch_dec``
       fired in A or in B about one block after reset (between 696.57 and
       696.64 µs in every run) on the design before the last change of the
       startup machine. These cases have not been run since. The assertion
       stops the simulation, so the acquisition, tracking and throughput targets
       are not measured with the loops closed.
   * - ``top_axis/reset_client``, ``top_axis/partner_reset``
     - The stream source of B shares the client reset and drops ``tvalid`` in
       it, as an AXI4-Stream source must. ``a_s_valid_hold`` of the transmit
       adapter fails two client cycles after ``rst_client_n_i`` falls, because
       the adapter's reset arrives later than the input reset. It fails only
       when a beat is waiting for ``tready`` at the reset. On the merged design
       ``partner_reset`` fails this way, and ``reset_client`` fails earlier on
       the power-up assertion of ``top/fallback_channel``.
   * - ``top_axis/reset_sw``
     - ``a_m_keep_legal`` of the receive adapter fails at power-up, three
       client edges into the reset and before any traffic, with the random
       initial state of this seed (see ``top/fallback_channel``).
       ``top_axis/reset_tx`` failed the same way on the variant B branch and
       passes on the merged design.
   * - ``top_axis/tuser_random``
     - On the merged design a frame from B to A (249 bytes) is lost at
       1.40 ms, and at the end ``STAT_RX_BYTES`` and ``STAT_RX_BAD_FRAMES`` of
       A differ from the scoreboard's counts. The case passed on the variant B
       branch before the changes of the startup machine were merged. The cause
       has not been investigated.
