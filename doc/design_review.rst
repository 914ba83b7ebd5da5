Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
each fault with a failing case. A second reading of the plan and the
requirements added four cases (rows 10 to 13). The plan was fixed for every row.
The last column names the test or run that covers the row, or says that it does
not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 4 8 30 30 28

   * - Row
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - 1
     - high
     - Back-to-back 1,522 and 64-byte frames at full rate. A small sub-block takes
       no payload for 160 symbols while 61.5 client bytes arrive, and the
       information part of a codeword takes 3.5 bits a symbol, so the client FIFO
       fill swings about 92 bytes per data sub-block. A 32-byte FIFO overflows at
       PHS0 and runs dry inside a frame, and with a 12-byte gap floor nothing can
       be deleted at +200 ppm.
     - Client FIFO of 32 entries of 8 bytes. Idle insertion and deletion decided
       on the fill sampled once per data sub-block at a fixed schedule point. Gaps
       never shortened below 8 bytes.
     - Unit cases ``pcs_tx/b2b64_fast``, ``b2b64_slow``, ``b2b1522_fast`` and ``b2b1522_slow`` (±200 ppm) (FIFO level assertions on). Top-level ``top_full/throughput_15m`` and ``top_full/throughput_50m`` at full size, 100 ppm apart, ``top/straddle`` for frames across every kind of small sub-block, and ``top_full/ppm_step_full`` and ``top_full/ppm_step_full_a`` at full size with a step from -100 to +100 ppm under back-to-back frames.
   * - 2
     - high
     - Header symbols are BPSK and not precoded. After an FFE trained as the
       forward part of an MMSE-DFE they carry post-cursor ISI of about twice their
       amplitude, so header codewords fail every block and the link relinks for
       ever.
     - ``qph_eq`` runs a 16-tap feedback filter at small sub-block positions in
       every state, on known pilots, guard zeros and BPSK header decisions. The
       header receiver takes its output.
     - ``top/hdr_crc_50m`` reads the header failure counter as zero in Data on the 50 m channel at 25.01 dB. ``eq/feedback_full`` and the ``rxchain`` cases on 50 m compare the feedback filter with the model. The Train-state run does not exist yet, because training is not built.
   * - 3
     - high
     - A Mueller-Mueller detector on FFE outputs reads ``c(+1) - c(-1)``. Training
       leaves ``c(+1) = b1`` for the feedback filter, so the detector reads b1 at
       every phase and the main tap walks off the FFE.
     - Pilot-aided timing error from ADC words against known pilots, never from
       FFE outputs. In Data a Mueller-Muller detector works on FFE outputs
       against decisions on the THP-expanded lattice, which is blind to the
       post-cursors because the expanded symbols carry the same response as
       the FFE output. The FFE main tap stays anchored.
     - ``acq/ted_15m`` and ``acq/ted_50m`` show the sign and zero of the pilot-aided detector on ADC words. ``acq/dd_15m`` and ``acq/dd_50m`` show the decision-directed error at zero where the FFE was designed, with b1 of 1.3 and 1.6. ``acq/loop_full`` and ``acq/dd_loop_full`` measure rms timing error on the unit. ``eq/tracking_50m`` runs 32 shortened blocks of decision-directed tracking and checks that the anchored main tap keeps its value and stays the largest tap. The two-instance acquisition runs ``top_full/acq_15m_1`` to ``acq_50m_4`` close both timing loops against trained FFEs and check that the main tap stays put. On 50 m the RMS timing error after link up is 0.0049 to 0.0082 symbol in ``acq_50m_3`` and ``acq_50m_4`` and 0.0224 in one end of ``acq_50m_1``, and on 15 m it is 0.087 to 0.166 symbol, so the 2% target is missed (see :doc:`known_issues`).
   * - 4
     - medium
     - THP change under traffic. A commits a new THP set for block N and B's
       matching FFE set applies at B's next block start, so B runs the new FFE
       against A's old THP for up to a block.
     - An FFE commit only arms the set. ``qph_eq`` applies it at the block the
       partner's header names.
     - ``eq/arming`` and ``mgmt/ffe_commit`` (an armed set applies only at the block the partner names). Top-level ``top/thp_change_a`` (B arms before A's commit) and ``top/thp_change_b`` (B arms inside the countdown) pass with no failed codeword or header. ``top/thp_change_c`` (B arms one block after the switch) shows the specified outcome: codewords fail until the armed set goes live at B's next block start, the frames they carry leave marked bad or are lost whole, none is corrupted, and the link stays up and recovers. ``top/thp_reset_tx`` drops a pending switch by a tx reset of A and passes.
   * - 5
     - medium
     - An elastic buffer set point sized as a ceiling underflows in the long gap
       (494 plus 160 cycles drain 31.4 entries) before codeword 0 of the next
       sub-block.
     - A floor of 36 entries at the start of the long gap, fill sampled at a fixed
       schedule point, peak inside 64 entries.
     - ``msd2/ppm_fast`` and ``msd2/ppm_slow`` (fill 38 to 42 entries at the start of the long gap, floor 7 to 9, peak 42 of 64), with level assertions on. ``top_full/latency_full`` measures ADC to client in the same kind of run. ``top_full/ppm_step_full`` reads the elastic buffer fill samples of both ends through a step from -100 to +100 ppm.
   * - 6
     - high
     - Client reset alone mid-traffic: the elastic buffer's read pointer returns
       to 0 while the write pointer stays, so old entries are delivered again with
       good flags. An rx reset alone gives a fill above the depth. A tx reset alone
       lets the client port accept into a FIFO whose reader is in reset.
     - Each side of ``qph_async_fifo`` sees the other side's reset. A reset on
       either side empties both sides, both ports stay not ready until both sides
       are out of reset, and a cut frame leaves with an error.
     - ``common/fifo_wr_reset``, ``common/fifo_rd_reset`` and ``common/fifo_mixed_resets`` with a first-cycle access after each reset. At the top level every reset of B is asserted in mid-frame with an access in the first cycle after it: ``top/reset_tx``, ``top/reset_rx`` (and ``top/reset_rx_a`` on A), ``top/reset_client``, ``top/reset_mgmt``, ``top/reset_sw`` for the software reset and ``top/partner_reset`` for all four inputs together. :doc:`verification` lists which access each case makes. All of them pass.
   * - 7
     - medium
     - rx reset alone in forced Data: the rx copies of the taps return to
       defaults, the handshake never sends them again, and the registers report a
       configuration that is not running. A tx reset alone cleared the register
       file.
     - A separate management reset for the registers. Domain resets never clear a
       register. Every configuration handshake sends its word again when its
       destination leaves reset.
     - ``top/reset_rx``: the link returns with the loaded taps and no MDIO write, and read-back matches what runs. ``top/reset_tx`` and ``top/reset_sw`` check that the transmitter returns with the set that was live. ``mgmt/rx_reset`` and ``mgmt/tx_reset`` check that registers survive.
   * - 8
     - medium
     - The full-size top-level runs that the targets need are about 95 blocks of
       two instances, far beyond a ten-minute CI run on two cores.
     - ``qph_core`` takes the number of codewords per data sub-block as a
       parameter, 8 in every shipped top. Tests that measure no target may use 1.
     - ``CW_PER_SB`` is a parameter of ``qph_core``, 8 in every shipped file list. The README lists the block size of every top-level case. The full-size two-instance cases run under ``make test-long``. The README table of top-level cases says which target runs each one, and :doc:`verification` (*Run time*) gives the parts of ``make test`` on two cores. The whole of ``bash .ci/run`` took 25.1 minutes on two cores kept free of the machine's other jobs (see :doc:`verification`, *Run time*).
   * - 9
     - medium
     - A programmable power scale inside the THP loop needs two multiplies and a
       rounding add in the one-cycle loop, about 6.9 ns against 3.077 ns.
     - THP feeds back its output at 4 fractional bits, the modulo range fills the
       9-bit DAC word at unit scale, and power scaling sits after the loop.
     - ``make synth SYNTH_TOP=qph_thp`` gives +1,856 ps of slack on the loop path and ``make pnr`` of ``qph_thp`` +1,481 ps at the slow corner (see :doc:`implementation`). The ``thp`` unit cases run with the range assertion on.
   * - 10
     - high
     - Two ends start apart. A enters Train while B is still in S1-only and sends
       no header, so A counts header failures and relinks just as B enters Train,
       and the two alternate for ever. A partner state behind the local one is
       also read as a partner reset.
     - Header failures count towards relink only after the first good header since
       S1-only. A partner reset is a partner state earlier than the partner's own
       previous report. State timeouts count only blocks in which the partner is
       abreast, and a partner reset sends an end in Offer or Data back to Train
       without an acquisition restart, and only restarts training in Train.
     - ``link/apart`` (the partner stays in S1-only for ten blocks while this end waits in Train, then in Train for five blocks while this end offers, with both timeouts at 3 blocks), ``link/partner`` (a partner reset under traffic, and a partner behind in Train while this end offers), ``link/partner_train`` and ``link/relink`` (header failures count only after a good header), and ``link/silent_return`` (a partner that drops to S1-only before any of its headers is decoded restarts training when its pilots return, and one that drops while this end offers restarts nothing). ``eq/silent_15m`` and ``eq/silent_50m`` check that S2 sub-blocks the partner did not send never train the equalizer. At the top level ``top/apart_4`` and ``top/apart_8`` release B 4 and 8 blocks after A, and both ends reach Data without a relink or a link drop. ``top/auto_partner_reset`` and ``top/silence_b_to_a`` bring the link back within their limits.
   * - 11
     - high
     - Fallback retrains the FFE and feedback filter that live traffic uses, while
       the partner still precodes with the old set, so data carries residual ISI
       above the noise and codewords fail.
     - ``qph_eq`` keeps a training bank, used and adapted only at S2 positions
       during fallback. Both banks switch at the announced block.
     - The rule is in the specification and the training bank is built in ``qph_eq`` (see :doc:`equalizer`, section *Restart and bank switch*). ``eq/fallback_15m`` checks the training bank and the bank switch on the unit against the model, and ``link/fallback`` the startup machine's side (Fallback mode for the equalizer, a new offer and the end of the fallback at the partner's switch). ``top/fallback_snr`` falls back under traffic on both ends after an SNR drop with every frame intact, and ``top/fallback_channel`` after a change from 15 m to 50 m, with frames lost only until both fallbacks complete. ``link/fallback`` also checks that the report left from startup training is not taken as the fallback's offer, which had sent the partner the old set while the receiver switched to the retrained one. ``link/abandon`` and ``top/abandon_fallback`` check that an offer step that times out takes its offer back.
   * - 12
     - medium
     - An FFE set committed before the partner's THP change goes live at the next
       block start, while the partner still precodes with the old set.
     - The FFE commit names the partner set number it belongs to and stays armed
       until the partner's header brings that set live. Immediate application is a
       separate command.
     - ``eq/arming`` (a commit for a set the partner never announces stays armed, and an immediate commit applies at the next block start) and ``mgmt/ffe_commit``. ``top/thp_change_a`` arms B's set before A's commit under traffic.
   * - 13
     - medium
     - An asynchronous tx datapath reset clears an event pulse just before a clock
       edge, and a management counter on the same clock loads some bits and holds
       others.
     - The tx datapath reset is asserted synchronously to ``clk_tx_i`` as well as
       released synchronously.
     - ``qph_core`` asserts the tx datapath reset on a clock edge unless the tx and management reset inputs are both low. ``common/reset_sync`` checks that the synchronous variant changes only at clock edges. The path from the tx reset synchronizer into the management commit logic is an ordinary synchronous path. ``make synth`` found it to be the worst ``clk_tx`` path with +818 ps of slack, on the reset structure before the power-up path was added to the tx reset. It has not been synthesized again since that change.

Timing recovery, second round
-----------------------------

The timing recovery was changed after the design as built walked its sampling
phase in Data (0.19 symbol in three blocks on 15 m, with most frames lost) and
relinked while it waited for a partner in S1-only. One reviewer, with only the
requirements and the plan, worked the changed plan with a linear model of the
loop, the tracking FFE and the pilots. Rows 14 to 16 are the faults found.

.. list-table::
   :header-rows: 1
   :widths: 4 8 30 30 28

   * - Row
     - Severity
     - Failing case
     - Fix
     - Covered by
   * - 14
     - high
     - Decision-directed errors on the proportional path only. The detector
       reads the sampling phase minus the phase that the tracking FFE matches,
       so it pulls the phase back to the FFE within about 1,000 symbols of each
       pilot correction, and the pilots' effect shrinks 13 to 16 times. A
       shared offset of 0.02 symbol takes 7 to 53 blocks to clear with 40 to
       60% overshoot. A detector bias switched on at Data entry or at a set
       change walks the phase to 1.2 to 5 times the bias over 1 to 4 blocks,
       and one bad pilot leaves an offset of 2 to 5% for 9 to 23 blocks.
     - The loop keeps a running estimate of the pilot error minus the
       decision-directed error, refreshed at every pilot, and adds it to each
       decision-directed error before either path of the loop takes it. Pilot
       errors are clipped to the detector's linear range. In the reviewer's
       model a bias of 0.01 symbol then clears instead of walking.
     - ``top_full/track40_15m`` and ``top_full/track40_50m`` run 40 blocks of
       traffic from link up with every loop closed and check each block's
       mean phase against the reference. ``top_full/dd_bias_15m`` and
       ``top/dd_bias_15m`` switch on a detector bias (``TIM_DD_BIAS``) at Data
       entry. ``top_full/bad_pilot_15m`` and ``top/bad_pilot_15m`` hit one S2
       pilot in Data under traffic. On the changed loop ``track40_15m``
       passes with every block mean within 0.003 symbol, where the loop
       before the change was 0.052 symbol off in the first block, and both
       bias cases pass (block means within 0.0095 symbol, no walk). The bad
       pilot no longer takes the timing lock down or relinks, but a few
       frames from B to A are still lost or marked just after it, so the bad
       pilot cases fail (see :doc:`known_issues`).
   * - 15
     - high
     - A 20 ppm step of the partner's clock in Data, with the pilots alone in
       the integrator and the decision-directed path on the proportional path.
       The decision-directed path carries the whole step at 0.020 to 0.025
       symbol of lag, the edge of its range, and the phase stays above 2% for
       4 to 17 blocks (peak 0.03 to 0.13 symbol) while the FFE walks with it.
     - As row 14. In the reviewer's model the step then peaks at 0.014 symbol
       for under 0.02 block.
     - ``top/ppm_sweep``, ``top_full/ppm_step_20_hi_full``,
       ``top_full/ppm_step_20_mid_full`` and ``top_full/ppm_sweep_full`` must
       track a 20 ppm step without a lost frame. They fail on the loop as it
       stands.
   * - 16
     - high, if the run of header failures is shorter than the S1-only lock
       time
     - Ends released some blocks apart. A locks, enters Train and counts the
       missing headers of B as CRC failures. It relinks and drops block timing
       before B leaves S1-only, then B does the same, and with a period of the
       run length plus the lock time the Train windows never overlap.
     - Header failures count towards relink only after a good header from the
       partner since the last relink, which the design already did, with a
       timeout longer than the acquisition bound.
     - ``top/apart_4`` and ``top/apart_8`` release B 4 and 8 shortened blocks
       after A. ``top_full/apart_6_full`` releases B 6 full blocks after A,
       longer than the S1-only lock time, and requires both ends in Data with
       the link up within 16 blocks of B's release and no relink. It passes
       on the loops before and after the change, with both links up within
       14.35 blocks of B's release.
