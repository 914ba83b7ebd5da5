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
       equalizer, the timing loop and, on every relink but one on a partner
       reset, ``qph_acq``. The
       ideal-sampling cases clear the bit before they force Data. The ``+auto``
       cases of ``dv/tb/top`` start both ends from reset with the loops closed
       through the channel model. At the shortened size ``top/thp_exchange``,
       ``top/thp_exchange_mdio``, ``top/apart_4``, ``top/apart_8``,
       ``top/fallback_snr``, ``top/fallback_channel``,
       ``top/abandon_fallback``, ``top/silence_b_to_a``, ``top_axis/apart_4``
       and ``top_axis/fallback_snr`` pass, and the other ``+auto`` cases fail
       as listed below. The timing loop gains reset to the values of the block size, so
       the ``+auto`` runs write no register of the startup path except in
       ``top/abandon_fallback``, which sets the fallback up by its registers.
   * - Acquisition and tracking targets at the top level
     - Missed at full size (``make test-long``, the eight ``top_full/acq_*``
       cases, from the timing reference of the model: static offset +0.025
       symbol on 15 m and -0.016 on 50 m). All eight seeds have both ends in
       Data within 16 blocks, at 9.02 to 14.00 blocks, but the cases fail on
       the timing loop. In ``acq_15m_1``, ``acq_15m_3``, ``acq_15m_4`` and
       ``acq_50m_2`` one end holds its coarse frequency word for four blocks
       without timing lock, its block timing falls at about 5 blocks and it
       relinks once (cause 2). Its S1-only block no longer trains the
       partner's equalizer (see :doc:`specification`, section *Partner
       pilots*). The RMS timing error after link up is 0.0029 to 0.0198 symbol
       on 50 m except 0.0227 in one end of ``acq_50m_1``, and 0.071 to 0.172
       on 15 m, against 0.02. In every 50 m seed the mean phase of both ends
       moves by more than 0.005 symbol in the blocks after Data starts. The 32-phase pull-in sweep and the lock-detector
       cases of ``acq`` fail on this loop (see *Failing tests*), and no clock
       step of 20 ppm is tracked without a lost frame (``top/ppm_sweep``,
       ``top_full/ppm_step_20_*``).
   * - Equalizer adaptation at the top level
     - ``qph_eq`` trains, tracks, estimates the channel and keeps the second
       bank for fallback, and the unit testbench checks it bit for bit against
       the model. At the top level only the ``+auto`` runs train. One of them
       reached Data and carried traffic on trained sets (see *Autonomous
       startup*).
   * - Variant B at the top level
     - ``tb_top`` built with ``QPH_VARIANT_B`` runs two ``qph_axis_top``
       instances through the channel model (see :doc:`verification`).
       ``top_mixed/ideal_random`` links a ``qph_gmii_top`` with a
       ``qph_axis_top`` on the ideal line with random frames and error marks
       both ways, and ``top_mixed/dec_stats_50m`` (``make test-long``) the
       same on 50 m at 25.01 dB. The mixed pair runs no case with resets or
       link events.
   * - Client statistics at the top level
     - Every top-level case with traffic compares the statistics snapshot with
       the testbench's port records and scoreboards. The decoder counts and
       the link-quality figure are compared with the model's receive chain
       only for B on 50 m, in ``top/dec_stats_50m`` (25.01 dB, no failed
       codeword), ``top/dec_fail_50m`` (23.8 dB, no traffic) and
       ``top_mixed/dec_stats_50m`` (B with AXI4-Stream). Elsewhere the
       figure is printed, not checked, and the counts are only checked to lie
       between the counter readings around the snapshot. The timing of those
       comparisons rests on pipeline latencies from the unit documents,
       because the specification bounds when a codeword is counted only from
       below. The PRBS statistics are checked only in ``top/prbs_errors``.
   * - Formal target
     - ``make formal`` does not exist yet.
   * - Cover points of a full elastic buffer and an empty client FIFO
     - ``cov_ebuf_full`` (a write offered to a full elastic buffer) is hit by
       no case, and ``a_ebuf_overflow`` of ``qph_msd2`` asserts that it never
       happens while both sides run. ``cov_client_fifo_empty`` (the reader of
       the client FIFO wanting a word in a running stream while the FIFO is
       empty) is hit by no case either, because the FIFO also takes the idle
       bytes and its reader runs dry only while the FIFO is down. ``make
       coverage`` fails on both until the test plan says which conditions
       stand for these corners or a case reaches them.
   * - Run time of CI with coverage
     - The coverage counters make the top-level cases about 2.2 times slower
       even with the BCH field arithmetic left out, so ``bash .ci/run`` is
       expected to take well over 30 minutes on two cores. It has not been
       run with ``make coverage``.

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
   * - Frames lost in the transmit datapath
     - A frame that the transmitter had begun to read from the client FIFO
       when a tx reset came is lost with the tx datapath and counted nowhere.
       A frame whose first word the transmitter took in the last three client
       cycles before a flush is counted as dropped and can still reach the
       partner, marked bad. The frames wholly inside the FIFO are counted in
       ``FRAME_DROP`` (``pcs_tx/flush_tx``, ``pcs_tx/flush_client``), and the
       reset cases of both variants compare the count with the scoreboard
       (``top/reset_tx_short`` and the other ``reset_*`` cases).
   * - Receive restart
     - After a reset the level-2 detector waits for the next data sub-block
       once the elastic buffer is up, so up to one sub-block of data is lost.
   * - Frames lost while the partner relinks
     - A tx reset of one end moves its block schedule, and the partner's link
       stays down until its receiver has found the new schedule. The reset
       end's own link stays up, so it sends the frames it takes in that time,
       and the partner loses them without a count at either end (90 frames in
       ``top/reset_tx``, 96 in ``top_axis/reset_tx_first``). The top-level
       check of the dropped-frame count therefore compares only the frames
       taken up to the end of the reset (see :doc:`verification`).
   * - Variant B line drop inside a packet
     - When the link goes down or the transmitter is reset, the transmit
       adapter ends an open packet at once with an error byte and drops the
       rest of it (``axis/line_cut``). ``top_axis/reset_rx`` and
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
   * - Offer taken back at the end of the offer step
     - A fallback abandoned in the offer step takes its offer back, and the
       offer step counts no block while the partner counts down to the offered
       set. A partner that loads the offer in the last blocks before
       ``OFFER_TIMEOUT``, so late that its countdown reaches this end only after
       the step has timed out, still switches to the set that was taken back
       and then loads the live set again. Codewords fail between the two
       switches, because the live bank stays with the old set. The window is
       the round trip from the offer to the partner's countdown, two to three
       blocks, so keep ``OFFER_TIMEOUT`` well above it (reset value 8). This
       follows from the rules of the specification and was found by reasoning
       and in ``link/abandon`` with a timeout of 2, which no case now runs.
   * - Weak partner headers and the pilot flag
     - A partner whose ``HDR_AMP`` is below a quarter of its ``PILOT_AMP`` is
       found by its S2 sub-blocks from its second S2 sub-block on
       (``eq/weak_headers_15m``). When such a partner stops sending, the first
       silent S2 sub-block still trains, because a quiet header cannot be told
       from a weak one. No case runs that transition.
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
   * - Timing loop: static offset, pull-in, lock and a 20 ppm clock step
     - Missed after two attempts. The second was a loop with two pull-in gears
       at reset, lock allowed only in the last gear with a limited error
       magnitude, and a decision-directed offset measured at the entry to Data
       and moved by the pilot errors. Built model first and bit-exact, it met
       the pull-in and lock bounds of every ``acq`` sweep at both sizes (timing
       lock one block after block timing, worst sample 0.041 symbol from the
       reference), but at the top level at full size it did worse than the
       loop as it stands: no seed met the RMS figure (50 m 0.021 to 0.076
       symbol, 15 m 0.12 to 0.25), and in ``top_full/throughput_auto_50m`` the
       frames of both directions were lost from about block 17 on while the
       link stayed up, with the decision-directed detectors of both ends
       switched off from block 19 (``top/auto_partner_reset`` failed too), so
       it was taken out again. The best figures are those of the loop as it stands
       (see *Acquisition and tracking targets at the top level*).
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
     - ``make pnr`` has passed for every unit and every submodule of the
       blocks that are laid out unit by unit, with the macros in place (see
       :doc:`implementation`). The layouts were made at different commits,
       which are given there. Every unit whose own RTL changed after its
       first layout was laid out again at commit 78e0fdd. ``qph_thp``,
       ``qph_mlcc_enc``, ``qph_tx_framer``, ``qph_mdio_slave`` and the units
       laid out at fc796f5 were not, because since their layouts ``qph_pkg``
       only gained new definitions, and ``rtl/common`` changed only in
       ``qph_reset_sync``, which none of them uses.
   * - Gate-level coverage
     - ``make gates`` runs one top-level case (``top/b2b_short``) with
       instance A taken from the netlist of ``qph_gmii_top`` at
       ``CW_PER_SB = 1``, and it passes. ``qph_axis_top``, the full size and
       the other cases are not simulated at gate level. The cells have no
       delays, so the gate-level runs check function and reset, and timing is
       left to STA.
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

Every case below is in ``dv/known_failures.txt`` with the same reason, from
the last run of ``make test`` and ``make test-long``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Reason
   * - ``acq/lock_bad_pilot_15m``
     - Timing lock falls at each of the two bad pilots (unlock in blocks 6 and
       9), because the lock filter takes the error magnitude unlimited.
   * - ``acq/lock_bad_pilot_50m``
     - Timing lock falls at each of the two bad pilots (unlock in blocks 6 and
       9), because the lock filter takes the error magnitude unlimited.
   * - ``acq/lock_pullin_15m``
     - Timing lock rises while samples are still up to 0.054 symbol from the
       timing reference against 0.05.
   * - ``acq/lock_pullin_50m``
     - Timing lock rises while samples are still up to 0.061 symbol from the
       timing reference against 0.05.
   * - ``acq/sweep_15m_0``
     - After timing lock samples lie more than 0.05 symbol from the timing
       reference at several start phases.
   * - ``acq/sweep_15m_m100``
     - After timing lock samples lie more than 0.05 symbol from the timing
       reference at several start phases.
   * - ``acq/sweep_15m_p100``
     - After timing lock samples lie up to 0.081 symbol from the timing
       reference against 0.05 (8,025 samples at start phase 0.153).
   * - ``acq/sweep_50m_0``
     - After timing lock samples lie more than 0.05 symbol from the timing
       reference at several start phases.
   * - ``acq/sweep_50m_m100``
     - After timing lock samples lie up to 0.081 symbol from the timing
       reference against 0.05 (start phases 0.017 to 0.067 among others).
   * - ``acq/sweep_50m_p100``
     - After timing lock samples lie more than 0.05 symbol from the timing
       reference at several start phases.
   * - ``acq/sweep_full_15m_0``
     - After timing lock samples lie more than 0.05 symbol from the timing
       reference at several start phases.
   * - ``acq/sweep_full_15m_m100``
     - After timing lock samples lie more than 0.05 symbol from the timing
       reference at several start phases.
   * - ``acq/sweep_full_15m_p100``
     - After timing lock samples lie up to 0.066 symbol from the timing
       reference against 0.05.
   * - ``acq/sweep_full_50m_0``
     - After timing lock samples lie more than 0.05 symbol from the timing
       reference at several start phases.
   * - ``acq/sweep_full_50m_m100``
     - After timing lock samples lie up to 0.075 symbol from the timing
       reference against 0.05.
   * - ``acq/sweep_full_50m_p100``
     - After timing lock samples lie more than 0.05 symbol from the timing
       reference at several start phases.
   * - ``top/ppm_step_20_hi``
     - The step from +100 to +80 ppm is not tracked without a lost frame.
   * - ``top/ppm_step_20_mid``
     - After the 20 ppm step frames from A to B are marked or lost, and from
       0.3 ms after it none arrives, without a relink or a link drop.
   * - ``top/ppm_sweep``
     - The steps of 20 and 40 ppm each lose 2 frames, so no step is tracked
       without a lost frame.
   * - ``top_full/acq_15m_1``
     - Both ends in Data at 12.97 and 13.03 blocks, but the rms timing error
       after link up is 0.121 and 0.071 symbol against 0.02, and A's block
       timing falls at 5.02 blocks before its timing loop locks (one relink,
       cause 2).
   * - ``top_full/acq_15m_2``
     - Both ends in Data at 9.99 blocks, but the rms timing error after link up
       is 0.150 and 0.143 symbol against 0.02.
   * - ``top_full/acq_15m_3``
     - Both ends in Data at 12.97 and 13.03 blocks and link up at 17.34 blocks,
       but the timing loop misses three checks. The rms timing error after
       link up is 0.154 and 0.172 symbol against 0.02, the mean phase moves up
       to 0.018 symbol in the blocks after Data starts against 0.005, and B's
       block timing falls at 5.01 blocks before its loop locks (one relink,
       cause 2).
   * - ``top_full/acq_15m_4``
     - Both ends in Data at 14.00 and 13.03 blocks, but the rms timing error
       after link up is 0.104 and 0.143 symbol against 0.02, and B's block
       timing falls before its timing loop locks (one relink, cause 2).
   * - ``top_full/acq_50m_1``
     - Both ends in Data at 9.02 and 9.99 blocks, rms timing error after link
       up 0.0227 symbol in A against 0.02 (B 0.0044).
   * - ``top_full/acq_50m_2``
     - Both ends in Data at 12.97 and 14.00 blocks with an rms timing error of
       0.0039 and 0.0078 symbol, but the timing loop misses two checks. B's
       block timing falls at 5.01 blocks before its loop locks (one relink,
       cause 2, lock at 7.61 blocks), and the mean phase of A and B moves up
       to 0.025 and 0.030 symbol in the blocks after Data starts against
       0.005.
   * - ``top_full/acq_50m_3``
     - Both ends in Data at 10.00 and 9.02 blocks with an rms timing error of
       0.0029 and 0.0046 symbol, but the mean phase of A and B moves up to
       0.018 and 0.023 symbol in the blocks after Data starts against 0.005.
   * - ``top_full/acq_50m_4``
     - Both ends in Data at 9.02 and 9.99 blocks with an rms timing error of
       0.0058 and 0.0198 symbol, but the mean phase of A and B moves up to
       0.022 and 0.037 symbol in the blocks after Data starts against 0.005.
   * - ``top_full/fallback_channel_full``
     - Both links come up from reset (A at 17.34 and B at 18.31 blocks, after
       B relinks at 5.01 blocks because its block timing falls before its
       timing loop locks). Frames from B to A are lost or marked from the start
       of traffic on 15 m, and after the change to 50 m no fallback completes
       and both ends relink on header failures (cause 3).
   * - ``top_full/ppm_step_20_hi_full``
     - The step from +100 to +80 ppm on 15 m takes A's link down and B relinks
       on timing lock.
   * - ``top_full/ppm_step_20_mid_full``
     - The step from -10 to +10 ppm on 50 m makes A relink on timing lock.
   * - ``top_full/ppm_step_relink_full``
     - Both links come up from reset (A at 18.31 and B at 17.34 blocks, after
       B relinks at 5.01 blocks because its block timing falls before its
       timing loop locks). Frames from B to A are lost or marked from the
       start of traffic on 15 m. After the step both ends relink on block
       timing (cause 2) and are in Data 14.57 blocks later, but the link does
       not come up again, so B relinks on its Data timeout (cause 5) and A on
       the partner reset that follows (cause 4).
   * - ``top_full/ppm_sweep_full``
     - The steps of 20, 40 and 80 ppm each lose 2 frames and the step of 60 ppm
       is tracked, so no step up to 20 ppm is tracked without a lost frame.
   * - ``top_full/throughput_auto_15m``
     - Both ends in Data at 14.00 blocks and link up at 18.31 blocks, after A
       relinks at 5.02 blocks because its block timing falls before its timing
       loop locks (cause 2). A's sampling instant then moves 0.19 symbol in the
       three blocks after Data starts, and from block 20 the frames from B to
       A are lost (854 sent, 176 intact, 6 marked, 672 lost), which the
       timing loop causes.
