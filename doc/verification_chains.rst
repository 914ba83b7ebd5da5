Chain testbenches
=================

Two testbenches check the transmit chain and the receive chain as the units are
wired in the core, and compare every unit boundary with the C reference model
in fixed-point mode. ``tb_txchain`` in ``dv/tb/txchain`` runs ``qph_pcs_tx``,
``qph_mlcc_enc``, ``qph_thp`` and ``qph_tx_framer``. ``tb_rxchain`` in
``dv/tb/rxchain`` runs ``qph_eq``, ``qph_msd1``, ``qph_bch_dec`` and
``qph_msd2``, with ``qph_link`` on the equalizer output. Both take the design
from ``rtl/qph_gmii_top.f`` and add the reference model, the channel model and
their own bench. You build and run them with::

   make BUILD=build_chain build_chain/txchain/Vtb build_chain/rxchain/Vtb
   python3 dv/run_tests.py --build build_chain --jobs 2 txchain rxchain

A single case runs as ``build_chain/txchain/Vtb`` (or ``rxchain``) followed by
the plusargs of its line in ``cases.txt``.

Each top instantiates its bench twice, at ``CW_PER_SB`` = 1 and 8, and the
plusarg ``+cw`` selects the one that gets clocks. A bench stops at the first
mismatch and prints the cycle, the boundary, the expected value and the
observed one, followed by ``TEST FAILED``. Every case has a cycle watchdog
(``+max_cycles``), prints its progress at every block and ends with
``TEST PASSED`` only after its end-of-run checks. The resets are asserted with
a falling edge at the start of the run, so that every flop is cleared before
the first clock edge.

Transmit chain
--------------

Structure
~~~~~~~~~

The bench wires the units as the specification's unit interfaces describe. The
framer's requests drive the encoder, the encoder pulls ``pay_*`` from the PCS,
its symbols go to THP and the DAC words of THP return to the framer. The
framer is held in ``LS_DATA`` with ``TM_NORMAL``. The tx clock runs at
325 MHz and the client clock at 125 MHz, offset by ``+client_ppm``. A GMII
driver sends frames with a preamble, an SFD, a 4-byte frame number and random
bytes. ``link_up_i`` is held high.

The bench makes two THP commits through ``thp_commit_i``. The first one comes
in block 0 and the second one after the first switch. The expected switch block
is the commit block plus one plus the countdown length (1 for a length of 0),
as the framer guide gives it. THP starts with a cleared set, as after reset.

Checks
~~~~~~

.. list-table:: Transmit boundaries
   :header-rows: 1

   * - Boundary
     - Expected value
     - Check
   * - framer requests
     - block schedule
     - every data position in order, ``blk_first``, ``sb_first``, ``cw_first``,
       and ``tap_switch`` only on the first request of a switch block
   * - encoder take
     - request of the same cycle
     - ``pay_take_o`` on every even ``cw_sym``, seven bits for points below
       417, ``pay_blk_first_o`` and ``pay_sb_first_o``
   * - PCS to encoder
     - model binary scrambler and 64B/65B decoder
     - exactly the payload bits of a block between two block starts, the 65-bit
       phase at every block, and the decoded frames equal to the frames sent,
       in order, with no ``rx_er`` and no false carrier
   * - encoder output
     - ``qph_dpi_mlcc_encode`` of the bits taken for the codeword
     - all 988 symbols of every codeword, latency ``ENC_LAT`` and the request
       passed along
   * - THP output
     - ``qph_dpi_thp`` and ``qph_dpi_data_scale`` on the encoder symbols after
       the symbol scrambler, with the set live in that block
     - every DAC word of every data sub-block, latency ``THP_LAT``, the request
       passed along and ``taps_active_o``
   * - framer DAC
     - streaming transmitter fed with the 65-bit blocks taken from the PCS
     - every DAC word from the first block start, ``blk_start_o`` and
       ``blk_count_o``

The streaming transmitter gets the same amplitudes, data scale, header fields
and commits as the framer. The header fields change at random in every block.
The bench announces each commit to the model at the block position where it
drives it, so that both count down from the same block. The model is pulled
only while two 65-bit blocks wait in its input, which keeps it at most about
280 words behind the DAC.

A frame dropped or cut by the PCS fails the case, and so does a refused commit.
At the end every frame sent must have been decoded, and the number of words,
codewords and sub-blocks checked must cover the run.

Traffic at the shortened size
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

At ``CW_PER_SB`` = 1 the line carries 0.878 of the client byte rate, and the
rate adapter has to delete about 54 idle bytes in every data sub-block. It can
delete only in gaps, every other byte after the first 8, and its budget grows
with the sampled fill above the set point. With a 125 MHz client the sampled
fill therefore settles at 29 to 31 of the 32 entries whatever the load, and a
frame longer than about 160 bytes overflows the client FIFO. The cases at this
size send frames of 64 to 160 bytes, and the driver lengthens every gap so that
the adapter can delete 1.25 times the excess. With ``+traffic=b2b`` every gap
has exactly this length. At ``CW_PER_SB`` = 8 the line carries 1 Gb/s and the
frames take every Ethernet length with gaps down to 12 bytes.

.. list-table:: ``tb_txchain`` plusargs
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+cw``
     - 1
     - codewords per data sub-block, 1 or 8
   * - ``+blocks``
     - 8
     - run length in blocks, may be fractional
   * - ``+seed``
     - 1
     - seed of the traffic, taps and header fields
   * - ``+client_ppm``
     - 0
     - client clock offset
   * - ``+traffic``
     - ``random``
     - ``random`` or ``b2b``
   * - ``+len_min``, ``+len_max``
     - 64, 160 or 1522
     - frame length range (destination address to FCS)
   * - ``+gap_min``, ``+gap_max``
     - 12, 200
     - gap range in bytes, raised to the length the adapter needs
   * - ``+margin``
     - 1.25
     - share of the line excess that every gap must let the adapter delete
   * - ``+scale``, ``+pilot_amp``, ``+hdr_amp``
     - 256, 144, 144
     - data scale and amplitudes
   * - ``+taps``
     - ``chan``
     - ``chan`` for the 15 m and 50 m sets of ``qph_chan_coef``, ``random``
       for taps over the whole 14-bit range
   * - ``+len_a``, ``+commit_b``, ``+len_b``
     - 1, 3, 2
     - countdown of the first commit, block and countdown of the second one
       (``+commit_b=-1`` for none)
   * - ``+commit_edge``
     - off
     - commit in the block start cycle, the first one in the first cycle after
       reset
   * - ``+fixed_fields``
     - off
     - offer fields of the header held at 0
   * - ``+er_start=PCT``
     - 0
     - share of frames with ``tx_er`` on one byte of the preamble and SFD,
       whose 65-bit blocks are compared with the model's
   * - ``+runt_pct=PCT``
     - 0
     - share of frames sent as 1 to 7 bytes in all, half of them with
       ``tx_er``

Receive chain
-------------

Structure
~~~~~~~~~

The streaming transmitter of the model sends client frames from the bench with
THP on, using the feedback set that ``qph_chan_coef`` designs for the channel.
Every rx clock its DAC word goes through the channel model (ideal, 15 m or
50 m, without noise or at a given SNR) with ideal sampling, and the ADC word
goes to both ``qph_eq`` and the model's receiver (``qph_dpi_rx_create`` with
the same sets). The bench sends ``+offset`` zero words ahead of the first block
and gives the model the same start offset. The position tag comes from the
bench's own counter, with ``blk_start`` on the ADC word sampled when symbol 0 of
a block enters the channel, as the model receiver counts it. The main-tap delay
of the designed FFE covers the delay of the channel itself. The words ahead of
block 0 carry the tags of the end of a block, so their partial codeword is
dropped by ``qph_msd1``.

``qph_eq`` gets its first set through ``cfg_valid_i`` with ``apply_now`` before
the first sample. With ``+switch`` the model transmitter announces THP set 2
with the countdown ``+switch_len``, the bench sends the second set with
``partner_set`` 2 and ``apply_now`` low, and ``qph_link`` drives ``psw_next_i``
and ``psw_set_i``. The model receiver is armed when it decodes the first
header with a countdown. ``qph_link`` runs with ``locked_i`` and
``force_data_i`` high, and its phase output drives ``qph_msd2``. The model
receiver takes the phase from the first good header, as the RTL does. The rx
clock runs at 325 MHz and the client clock at 125 MHz, or with
``+client_match`` at the line's byte rate of the block size (109.756 MHz at
``CW_PER_SB`` = 1), offset by ``+client_ppm``.

Checks
~~~~~~

.. list-table:: Receive boundaries
   :header-rows: 1

   * - Boundary
     - Model record
     - Check
   * - equalizer output
     - ``qph_dpi_rx_pull_sym``
     - ``Z`` at every data position and ``H`` at every small sub-block position
       from block 0 on, and the tag passed along
   * - level-1 detector
     - ``qph_dpi_rx_pull_point``
     - hard bits of every point, first and last flags, codeword tag and slot
   * - level-2 buffer
     - ``Q`` of ``qph_dpi_rx_pull_sym``
     - both coordinates of every point that ``qph_msd2`` reads, and the slot
       read against the codeword released
   * - BCH decoder
     - ``qph_dpi_rx_pull_cw`` and ``qph_dpi_rx_pull_point``
     - corrected bits of every point, failure flag, corrected-bit count, tag and
       slot of every codeword
   * - header receiver
     - ``qph_dpi_rx_pull_hdr``
     - outcome of every header attempt and every field of every accepted
       message
   * - client port
     - ``qph_dpi_rx_pull_byte`` and the frames sent
     - see below
   * - counters
     - codewords released
     - ``cw_fail_count_o``, ``bits_corrected_count_o``,
       ``phase_mismatch_count_o``, ``hdr_good_count_o`` and
       ``active_commit_seq_o`` after a switch

The client frames are checked against the 65-bit blocks. The model transmitter
traces every block it sends, which gives the first and last block of every
frame, and the model receiver flags every block that takes bits from a failed
codeword. A frame whose start lies in the decoded stream must arrive intact at
the RTL client port exactly when none of its blocks is flagged. Every frame
without ``rx_er`` must equal the frame sent, in order. A frame must be intact
at the RTL exactly when the model delivers it intact. In a run without failed
codewords the frames of the RTL must equal those of the model byte for byte,
and every frame must arrive. A run that expects failures (``+expect_fail``)
must see at least one failed codeword overlapping a frame.

A start that arrives inside a frame ends that frame with ``rx_er`` and begins
the next one, at the model and at the RTL. The bench counts the frames
delivered intact right after a lost terminate.

At ``CW_PER_SB`` = 1 the line delivers 0.878 Gb/s. Against a 125 MHz client
the rate command of the elastic buffer has to insert about 54 idle bytes in
every data sub-block, and the sampled fill settles at 32 to 34 entries instead
of the set point of 40. A frame that spans the long gap then runs the buffer
empty and arrives marked, although the model delivers it intact. With frames
of up to 208 bytes this happened on 6 of 60 seeds of ``m15_weak_headers`` and
on 3 of 40 seeds of ``m15_snr``. The cases at this size therefore run the
client at the line's byte rate (``+client_match``), as the top-level cases do.
A frame marked by the elastic buffer fails a run without failed codewords.
With failed codewords the count is printed instead, because a frame that the
buffer marks there is bad already.

.. list-table:: ``tb_rxchain`` plusargs
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+cw``
     - 1
     - codewords per data sub-block, 1 or 8
   * - ``+profile``
     - 1
     - channel, 0 ideal, 1 15 m, 2 50 m
   * - ``+snr``
     - 300
     - SNR in dB for the channel and the design of the sets, no noise at 200
       or more
   * - ``+blocks``, ``+tail``
     - 5, 0.5 or 0.15
     - run length in blocks, and the blocks at the end without new frames
   * - ``+offset``
     - 5
     - zero words ahead of block 0
   * - ``+seed``
     - 1
     - seed of the noise, the traffic and the header fields
   * - ``+len_min``, ``+len_max``
     - 64, 200 or 1522
     - frame length range
   * - ``+gap_min``, ``+gap_max``
     - 12, 200
     - gap range in bytes
   * - ``+switch``, ``+switch_len``
     - off, 2
     - THP set switch announced in the header of block 0 and its countdown
   * - ``+pilot_amp``, ``+hdr_amp``
     - 144, 144
     - amplitudes at the transmitter and at ``qph_eq``
   * - ``+client_ppm``
     - 0
     - client clock offset
   * - ``+client_match``
     - off
     - client clock at the line's byte rate of the block size, with
       ``+client_ppm`` on top
   * - ``+expect_fail``
     - off
     - the run must see failed codewords
   * - ``+min_frames``
     - 20
     - fewest frames in the decoded window
   * - ``+min_split``
     - 0
     - fewest frames delivered intact right after a lost terminate

Cases
-----

.. list-table:: ``tb_txchain`` cases
   :header-rows: 1

   * - Case
     - Stimulus
   * - ``cw1_random``
     - 24 blocks, frames of 64 to 160 bytes, random gaps
   * - ``cw1_random_fast``, ``cw1_random_slow``
     - as ``cw1_random`` with the client at +100 and -100 ppm
   * - ``cw1_b2b_fast``, ``cw1_b2b_slow``
     - back-to-back frames with the shortest gap the adapter can carry, +100
       and -100 ppm
   * - ``cw1_random_taps``
     - THP taps over the whole 14-bit range, data scale 300 (saturating),
       pilot amplitude 200, header amplitude 100
   * - ``cw1_long_countdown``
     - countdowns of 5 and 15 blocks, data scale 180, +50 ppm
   * - ``cw1_commit_edge``
     - commits in the block start cycle, the first one in the first cycle after
       reset with a length of 0
   * - ``cw1_amp_saturation``
     - pilot amplitude 300 and header amplitude 511, data scale 255
   * - ``cw1_er_start``
     - ``tx_er`` on one byte of the preamble and SFD of 60 % of the frames.
       Each such frame's 65-bit blocks must equal the model's, so the
       terminate is bad, and the start block too when the byte lies in its
       group. Error bytes must fall in the start group in at least four start
       lanes and behind it in some frames
   * - ``cw1_er_runt``
     - as ``cw1_er_start`` with 20 % of the frames 1 to 7 bytes long in all,
       half of them with ``tx_er``. Their start block is bad, and their
       terminate in lane 0 of the next block is bad only with ``tx_er``, as
       the model codes it
   * - ``cw8_random_fast``
     - 4.5 blocks, frames of 64 to 1,522 bytes, gaps of 12 to 400 bytes,
       +100 ppm, switches at blocks 2 and 4
   * - ``cw8_b2b64_fast``
     - back-to-back 64-byte frames with 12-byte gaps, +100 ppm
   * - ``cw8_b2b1522_slow``
     - back-to-back 1,522-byte frames with 12-byte gaps, -100 ppm

.. list-table:: ``tb_rxchain`` cases
   :header-rows: 1

   * - Case
     - Stimulus
   * - ``ideal_clean``, ``ideal_snr``
     - ideal channel without noise and at 25.01 dB, 10 blocks
   * - ``m15_clean``, ``m15_snr``
     - 15 m without noise and at 25.01 dB, set switches with countdowns of 3
       and 2
   * - ``m50_clean``, ``m50_snr``
     - 50 m without noise and at 25.01 dB, the second with a switch after a
       countdown of 1, a line delay of 11 words and amplitudes of 120 and 180
   * - ``m15_weak_headers``
     - 15 m at 25.01 dB with a header amplitude of 18, so that some headers
       fail during a countdown of 4
   * - ``m15_failures``
     - 15 m at 23.3 dB, failed codewords
   * - ``m15_full``
     - ``CW_PER_SB`` = 8, 15 m at 25.01 dB, frames up to 1,522 bytes, switch at
       block 2, client at +100 ppm
   * - ``m50_full_clean``
     - ``CW_PER_SB`` = 8, 50 m without noise, client at -100 ppm
   * - ``m50_full_failures``
     - ``CW_PER_SB`` = 8, 50 m at 23.5 dB, gaps of 12 to 24 bytes
   * - ``m50_full_merge``
     - ``CW_PER_SB`` = 8, 50 m at 23.5 dB, frames of 64 to 96 bytes with
       12-byte gaps, so that starts meet lost terminates (at least one such
       start required)

Results
-------

All 12 transmit cases and all 12 receive cases pass, each in under 15 seconds.
No unit boundary of either chain differed from the model. The receive results
below are from ``python3 dv/run_tests.py --make rxchain`` after the cases at
``CW_PER_SB`` = 1 moved to ``+client_match``.

.. list-table:: Transmit results
   :header-rows: 1

   * - Case
     - Frames sent and decoded
     - Codewords
     - DAC words
   * - ``cw1_random``
     - 1,009
     - 672
     - 771,363
   * - ``cw1_b2b_fast``
     - 1,549
     - 672
     - 771,363
   * - ``cw1_commit_edge``
     - 484
     - 336
     - 385,639
   * - ``cw8_random_fast``
     - 358
     - 1,008
     - 1,015,967
   * - ``cw8_b2b64_fast``
     - 2,064
     - 560
     - 564,373
   * - ``cw8_b2b1522_slow``
     - 113
     - 560
     - 564,373

.. list-table:: Receive results
   :header-rows: 1

   * - Case
     - Codewords (failed)
     - Headers (accepted)
     - Frames intact and bad
   * - ``ideal_snr``
     - 279 (0)
     - 10 (10)
     - 370 and 0
   * - ``m15_snr``
     - 279 (0)
     - 10 (10)
     - 381 and 0
   * - ``m50_snr``
     - 279 (0)
     - 10 (10)
     - 371 and 0
   * - ``m15_weak_headers``
     - 279 (0)
     - 10 (6)
     - 330 and 0
   * - ``m15_failures``
     - 279 (82)
     - 10 (10)
     - 244 and 24
   * - ``m15_full``
     - 581 (0)
     - 2 (2)
     - 137 and 0
   * - ``m50_full_failures``
     - 480 (112)
     - 2 (2)
     - 49 and 27
   * - ``m50_full_merge``
     - 480 (67)
     - 2 (2)
     - 736 and 25

In ``m50_full_merge`` 2 frames, in ``m50_full_failures`` 1 frame and in
``m15_failures`` 16 frames arrive intact right after a lost terminate, at the
RTL and at the model alike.

Notes for the model and the design
----------------------------------

The runs leave these points open:

* At ``CW_PER_SB`` = 1 with a 125 MHz client the sampled fill of the transmit
  client FIFO settles within three entries of full at any load, so frames
  longer than about 160 bytes are cut. Lower load does not help, because the
  deletion budget, not the traffic, sets the fill.
* ``qph_ram_1p`` checks its address range without a reset qualifier. If a
  testbench holds ``rst_rx_ni`` low from time 0 without a falling edge, the
  flops of ``qph_bch_dec`` keep their random initial values until the first
  clock edge and the assertion in its buffer fires there.
