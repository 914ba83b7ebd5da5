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
       ``top/fallback_snr``, ``top/fallback_channel``, ``top/abandon_fallback``,
       ``top/silence_b_to_a``,
       ``top_axis/apart_4`` and ``top_axis/fallback_snr`` pass, and so do the
       other ``+auto`` cases except those listed below. The timing loop gains reset to the values of the block size, so
       the ``+auto`` runs write no register of the startup path except in
       ``top/abandon_fallback``, which sets the fallback up by its registers.
   * - Acquisition and tracking targets at the top level
     - Met at full size (``make test-long``): all eight ``top_full/acq_*``
       seeds pass, with both ends in Data at 10.02 blocks (one end at 11.02 in
       one seed) and the link up at 16.01 to 17.01 blocks in the last run, an
       RMS timing error of 0.0034 to 0.0042 symbol over 4 blocks of A, and
       ``top_full/track40_*`` pass. What is left is listed under *Limits of
       the design as built* (the margin of the 20 ppm step, large clock steps
       and bad pilots).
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
   * - Bounded proof of the dual-clock FIFO across resets
     - The data properties of ``qph_async_fifo`` are proved without a bound
       only for a FIFO that is not reset after the start. Across resets they
       are proved by bmc, to 60 steps of the global clock from reset and to
       20 steps from the state after the reset rendezvous, which reach no
       read after a flush. The reset properties of the FIFO are proved
       without a bound.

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
       THP-expanded lattice. The loop must therefore be settled before Data,
       and the decision-directed offset is limited to ``TIM_DD_LIMIT`` (96 at
       reset) so that it never asks the detector for much more. Set from one
       pilot, as first defined, the offset threw the loop out of that range at
       full size. With ``PILOT_IN_DATA`` cleared (its reset value) a phase or
       clock change that takes the detector out of its range is not pulled
       back. The 20 ppm steps of ``acq/dd_ppm_step_15m`` and
       ``acq/dd_ppm_step_full`` stay in range at the reset values, but
       ``acq/dd_loop_full`` slips by one symbol at the entry to Data and is
       not pulled back (see *Failing tests*).
   * - Lock detector and rejected pilots
     - The lock detector sees only pilots that pass the detector's tests. When
       the phase slips fast, after a clock step far beyond 20 ppm, every pilot
       is rejected, the lock filter sees no error and timing lock stays up
       while the phase slips (four blocks and about 17 symbols in the model's
       link run). The end then relinks only on the failed-block run (cause 6)
       or on lost S1. Counting a rejected pilot as an error above the unlock
       level would end this, but it changes the loop's arithmetic and is not
       built. Found in the model's link run and in ``top/ppm_step_auto``.
   * - Return after a large clock step
     - After a step of 100 to 200 ppm the ends relink and come back. In the
       last ``make test-long`` ``top_full/ppm_step_relink_full`` relinked once
       (cause 2) and had both ends in Data 14.9 blocks after the step, and no
       step of ``top_full/ppm_sweep_full`` was followed by a second relink.
       Earlier trees lost the link again on cause 6 4 to 5 blocks after it
       returned, and ``top/ppm_step_auto`` with seeds 11 to 13 did so too. That
       was not traced, and those seeds were not run again.
   * - Margin of the 20 ppm step at full size
     - The last ``make test-long`` tracked every 20 ppm step without a lost
       or marked frame, ``top_full/ppm_step_20_hi_full`` (15 m, +100 to
       +80 ppm) included, with 402 of 402 frames intact. On earlier trees the
       same case marked one frame at the step in one run and passed in
       another, so the margin is small. The loop and the two earlier attempts
       are described in :doc:`acquisition`, section *Loop and tracking
       equalizer in Data*.
   * - Bad pilot in Data
     - One pilot that passes the detector's tests but reads about +5,400
       moves the decision-directed offset by up to ``DD_LIMIT`` and the
       phase by about 0.01 symbol. Whether codewords fail then depends on
       where the traffic stands against the pilot. At full size no frame was
       lost before the receive path was added, and 4 frames are marked and 2
       lost now (``top_full/bad_pilot_15m``). At the shortened size, with nine
       decision-directed errors a pilot interval, three frames were lost
       before the receive path was added and none now
       (``top/bad_pilot_15m``), and the unit cases ``acq/dd_bad_pilot_*``
       move the block mean by more than 0.005 symbol.
   * - Coarse phase load
     - The phase pulse moves the sampling instant by exactly the loaded amount
       (``acq/phase_load_15m``, ``acq/phase_load_50m``), but the coarse phase
       carries the skew of the fiber channels, so after the pulse the sampling
       instant was up to 0.44 symbol (15 m) and 0.53 symbol (50 m) from the
       detector zero. The pull-in gears take it from there. The load is on at
       reset at full size, with ``OFFSET`` 0, because it keeps block timing
       while the partner sends S1 only, and off at ``CW_PER_SB`` = 1, where it
       made pull-in worse.
   * - Main-cursor lag
     - The acquisition tag is placed ``MAIN_LAG`` symbols after the S1
       correlation peak, or at the lag of the channel estimate when
       ``EQ_ADAPT.EST_SELECT`` is set. The estimate picks the first tap above
       ``2^-EST_SHIFT`` of the main cursor, which on the 50 m channel gives 2
       where the channel table's largest tap is at 3 (see :doc:`equalizer`).
   * - Frames lost in the transmit datapath
     - The frames whose start the rate adapter passed on more than about one
       client cycle before a tx reset, and that did not leave in a whole
       codeword, are lost with the tx datapath and counted by no counter, also
       when the line had not yet carried their start. The specification bounds
       their number (Resets, ``rst_tx_n_i``). With short frames several are
       lost in one reset. ``pcs_tx/held_sweep_tx`` checks that such a frame
       is never counted twice, and ``top_axis/hold_tx_whole`` showed such a
       packet in a trial run with its tx resets 2 to 5 client cycles ahead of
       the start. A frame whose start the adapter sends in the window of a
       client reset that the specification gives (Resets,
       ``rst_client_n_i``) is counted by the writer and also reaches the
       partner, marked bad and counted in ``TX_FRAME_CUT``, so it is counted
       twice (``pcs_tx/held_sweep_fine``). The frames wholly inside the FIFO are
       counted in ``FRAME_DROP`` (``pcs_tx/flush_tx``,
       ``pcs_tx/flush_client``), and the reset cases of both variants compare
       the count with the scoreboard (``top/reset_tx_short`` and the other
       ``reset_*`` cases).
   * - Cut at a full FIFO, then a client reset
     - A frame that the writer cuts because the client FIFO is full counts
       once in ``CLIENT_FRAME_CUT``, and its abort mark follows in the next
       word written. When a client reset flushes the FIFO before the
       transmitter reaches that mark, the transmitter ends the frame at the
       flush and counts it again in ``TX_FRAME_CUT``.
       ``top/client_reset_random_400`` shows it in its fifth reset: the
       frame was cut 80 client cycles before the request with 31 words in
       the FIFO, and it is listed as failing for that reason.
   * - Frame ending in lane 7 at a tx reset
     - The writer sets a frame's end mark with the word that holds the first
       byte after the frame. A whole frame whose last byte is in lane 7 and
       whose start is still unread is lost without a count when the flush of
       a tx reset reaches the client side before that next word is written,
       from about 80 to 16 ns before the word's write edge. A client reset
       counts such a frame. Probes in copies of the ``pcs_tx`` testbench
       showed it, and no case of the suite covers it (``pcs_tx/flush_tx``
       allows one frame of difference).
   * - Frames that share a client FIFO word
     - Each FIFO entry holds one start mark and one end mark, so frames that
       start in the same word count as one frame when a flush drops them.
       Only frames shorter than 8 bytes with gaps that bring two starts into
       one word do this. A probe in a copy of the ``pcs_tx`` testbench counted
       four such frames in one word as one. No case covers it.
   * - Two cuts at a client reset request
     - With the client FIFO full in the first cycle of a client reset request
       and a new frame start in the second, two cuts can fall in one cycle of
       ``client_frame_cut_o`` and are counted once. No case covers it.
   * - Receive restart
     - After a reset the level-2 detector waits for the next data sub-block
       once the elastic buffer is up, so up to one sub-block of data is lost.
   * - Frames sent before the partner's report
     - An end sends until a header reports that the partner's receive path
       went down, which takes one to two blocks. Frames sent in that time are
       lost at the partner and counted there only in ``BLK_ERR``. This is the
       specified behavior, and it happens only after the partner lost the
       line, left Data or was reset.
   * - Partner report after a loss of block timing
     - The partner's ``rx_up`` report is cleared when the own receive path
       falls, but not when block timing is lost while the path is already
       down. This is harmless, because the receive PCS then waits for a new
       header phase, and that header brings a new report. No case covers it.
   * - Elastic-buffer underflow at full size
     - No top-level case reproduces, at full size, the elastic-buffer underflow
       of a receive path that came up before the buffer refilled, with a
       partner that keeps sending through the silence.
       ``top/link_rx_silence_keep_16`` and ``top_full/link_rx_silence_full_64``
       pass, but in both the partner's link went down first, so the buffer
       had refilled before the partner sent again.
   * - Variant B line drop inside a packet
     - When the link goes down or the transmitter is reset, the transmit
       adapter ends an open packet at once with an error byte and drops the
       rest of it (``axis/line_cut``). ``top_axis/reset_rx`` and
       ``top_axis/reset_rx_a`` take the link down inside a packet.
   * - Unit tests of the receive gating
     - Codewords received while the receive path is down are decoded as
       failed and not counted. This is checked only by the top-level cases.
       ``link/*`` checks ``rx_up_o`` itself against the specification's rules.
   * - Mutation table
     - The table was drawn before any run but first committed after the first
       runs of six units, and both waivers are used (M01 and M02, proved equal
       by an sby miter, which the rule does not name). M14, M15 and M31 left the
       table because their lines are gone, and M34 and M35 were drawn for
       ``qph_timing`` in their place. ``make mutants`` on the design as it
       stands kills 25 rows, proves M05, M16 and M29 equivalent and waives
       M01 and M02.
   * - Late countdown after a withdrawn offer
     - After an abandoned offer step the withdrawn set is held for four
       receive blocks, which covers every countdown that the specification
       allows (one that starts at the latest three blocks after the last
       header that offered the set). ``link/abandon_late`` (offer timeout 2)
       and ``eq/fallback_back_15m`` check the switches, but no top-level case
       makes the partner's countdown arrive late.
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
   * - CI within 30 minutes with coverage
     - ``bash .ci/run`` with ``make test COVERAGE=1`` and ``make coverage``
       took 41.4 minutes on two cores (a599731, ``taskset -c 6,7`` with no
       other job of ours running, :doc:`verification`, *Run time*), of which
       ``make test`` took 37.9. The counters make the top-level cases about
       1.8 times slower and the builds about 1.2 to 1.4 times. Two rounds of
       moves of repeated kinds to ``make test-long`` took the estimate from
       34.5 to 32.8 minutes before the seven receive path cases were added,
       and every other case of ``make test`` is the only one of its kind or
       the only one that checks something. The cases added since raise the
       CPU time of ``make test COVERAGE=1`` to 5,472 s (61e721c), which
       scales to about 50 minutes on two idle cores, and the held-start cases
       of ``pcs_tx``, ``top`` and ``top_axis`` add about 1,600 s, for about
       65 minutes. Those figures are estimates, because the runs on 61e721c
       (66.1 minutes) and 277080d (47.1 minutes on eight jobs) shared the
       machine with layouts, gate-level checks and ``make test-long``.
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
       which are given there, and ``syn/elab_hash.sh`` shows that the
       elaborated logic of every one of them at commit 9fb578b, whose logic
       the delivered RTL has, equals that at its layout commit
       (``syn/elab_equiv.sh`` for ``qph_msd2``, whose hash moves only by the
       order of its internal names). The hash does not cover the flow
       scripts, so a layout made before a change of ``syn/config.mk`` or
       ``syn/constraints.sdc`` was not repeated under the new files.
   * - Gate-level coverage
     - ``make gates`` checks the reset of both tops at ``CW_PER_SB = 1``
       from unknown state and runs one top-level case on each with instance
       A taken from the netlist (``top/b2b_short`` for ``qph_gmii_top``,
       ``top_axis/b2b_short`` for ``qph_axis_top``). All four checks pass on
       commit 9fb578b, whose logic the delivered RTL has.
       The full size and the other cases are not simulated at gate level. No
       partner is on the line in the reset check, so the stream data of
       ``qph_axis_top`` is checked at gate level only in its top-level case.
       The cells have no delays, so the gate-level runs check function and
       reset, and timing is left to STA.
   * - Wiring between units
     - The tops are laid out unit by unit, so the wiring between units and the
       glue logic of ``qph_core``, ``qph_eq`` and ``qph_bch_dec`` around their
       submodules are timed only after synthesis.
   * - Register-file collisions
     - ``qph_ram_1r1w`` expects a read of the word being written at the same
       edge to return the old word. The macro model does so, but the Liberty
       view of the register file does not state it.
   * - Elastic buffer in flops
     - The 64 x 88 elastic buffer of ``qph_msd2`` is over the flow limit of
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
   * - ``acq/dd_bad_pilot_15m``
     - The block mean of the phase moves 0.0123 symbol in the block of the
       bad pilot against 0.005. The pilot, limited to 1024, moves the
       decision-directed offset by about 64 at ``DD_TRACK`` 4, and at
       ``DD_KP`` 1 the phase follows the offset within the block. Timing lock
       is kept.
   * - ``acq/dd_bad_pilot_50m``
     - The block mean of the phase moves 0.0114 symbol in the block of the
       bad pilot and 0.0052 in the next against 0.005, for the same reason.
       Timing lock is kept.
   * - ``acq/dd_bias_50m``
     - With a decision-directed bias of -41 from Data entry the block mean of
       the phase moves 0.00586 symbol in the first block of Data against
       0.005, before the offset has taken up the bias (``acq/dd_bias_15m``,
       +41, passes at 0.0047).
   * - ``acq/dd_loop_full``
     - At the reset ``DD_KP`` and ``DD_KI`` of 1 and 6 the phase slips by one
       symbol in the first block of Data against the bench's fixed FFE
       (50 m, +100 ppm). The offset stops at ``DD_LIMIT``, timing lock falls
       in block 9 and the loop runs away. The rms timing error over blocks 8
       to 11 is 0.999 symbol against 0.02. With 6 and 13 the case failed too
       (0.240 symbol), and with 1 and 6 and ``DD_LIMIT`` at 48 it holds
       (0.0092 symbol, run by hand). ``acq/dd_loop_full_pilots``, with the same settings
       and ``PILOT_IN_DATA`` set, passes at 0.0058 symbol.
   * - ``acq/dd_handover_50m``
     - With the decision-directed path held for two blocks (50 m, +100 ppm,
       a detector bias of -41 from Data entry) the block mean of the phase
       moves 0.00582 symbol in the second block of the hold against 0.005,
       because the pilots alone steer with the gear-2 gains of
       ``CW_PER_SB`` = 1. The offset is held at 51, and after the release the
       block means stay within 0.0005 symbol of the block before the hold.
       ``acq/model_dd_handover`` (15 m) stays within 0.0044.
   * - ``acq/loop_s1only``
     - Timing lock in block 17 against 16. With ``PILOT_S1`` set the one S1
       error a block is limited to ``PILOT_CLIP`` (1024), which slows the
       pull-in. With the limit off the lock comes in block 12.
   * - ``acq/model_dd_loop_full``
     - Agrees with the C model in every cycle. As in ``acq/dd_loop_full`` the
       phase leaves the design phase in the first block of Data, timing lock
       falls in block 9 and the frequency word ends 286 ppm off (rms timing
       error 33.8 symbol against 0.02).
   * - ``acq/model_dd_only``
     - Agrees with the C model in every cycle. With decision-directed errors
       16 times as often as at reset (1,727 a block) and the reset gains of 1
       and 6 the frequency word reads up to 12 ppm off at a block end and
       averages 1.70 ppm off against 1 ppm. The rms timing error is 0.0060
       symbol.
   * - ``top/client_reset_random_400``
     - At its fifth client reset ``CLIENT_FRAME_CUT`` rose by 17 against 16.
       Frame 510 was cut at a full FIFO 80 client cycles before the request,
       and the reset flushed the FIFO with 31 words in it before the
       transmitter reached the abort mark, so the frame was ended at the flush
       and counted again in ``TX_FRAME_CUT`` (see *Cut at a full FIFO, then a
       client reset*). The design before the transmitter counted a frame as
       read once its start is sent fails the same way.
   * - ``top/client_reset_random_s11``, ``_s12``,
       ``top/client_reset_random_400_s03``, ``_s06``, ``_s10``, ``_s12``,
       ``_s13``, ``_s16``
     - Under the load of these cases A's client FIFO overflows, and one or
       two intervals of each count ``FRAME_DROP`` and ``CLIENT_FRAME_CUT``
       apart from the testbench's classes. In some the sum matches and frames
       that the bench sees lost whole were counted as cut, because a full
       FIFO can cut a frame written whole without the line showing it (the
       bench of ``top/client_reset_held`` allows this, the interval check of
       the random cases does not). In some ``CLIENT_FRAME_CUT`` is one over,
       with a frame cut at a full FIFO and then by the flush (*Cut at a full
       FIFO, then a client reset*), and in some one under, as with *Two cuts
       at a client reset request*. The intervals were not analysed frame by
       frame, and these seeds were not run on the design before the release
       of held start words.
   * - ``top_full/bad_pilot_15m``
     - The bad pilot moves A's block mean to -0.0107 symbol, and 6 codewords
       from B to A fail, so 4 frames arrive marked and 2 are lost, with no
       relink and timing lock kept. The design before the decision-directed
       hold (a7a4872) and the present design with the hold switched off (a
       copy with ``HOLD_FAILS`` at 1000, run by hand) give the same frames.
       The case passed before the receive path was added, which brings the
       link up 1.7 blocks later and so moves the traffic against the pilot.
       The effect of one bad pilot at full size is therefore marginal (see
       *Bad pilot in Data*).
   * - ``top_full/ppm_sweep_full``
     - The 20 ppm step is tracked without a lost frame. Every larger step
       relinks and returns with at most 2 frames lost or marked, and no second
       relink on cause 6 follows a return any more. The sweep ends on the
       case's watchdog of 16 million cycles after the 140 ppm step, because
       every return now also waits for the partner's report of its receive
       path. A run by hand with 28 million cycles reached the relink of the
       200 ppm step and ended on the watchdog before the link returned.
