Block framer and header receiver
================================

The block header is built on the transmit side by ``qph_tx_framer`` and read on
the receive side by ``qph_link``. The framer also owns the whole transmit block
schedule: it places S1, the headers, the S2 pilots and the guard zeros on the
DAC word, and it requests every data symbol from the encoder and THP pipeline.
The header receiver decodes each PHS as it arrives, checks the CRC of the
message, and follows the partner's THP switch countdown so that the equalizer
can change its set at the right block.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Domain
     - Function
   * - ``qph_tx_framer``
     - tx
     - block sequencer, data requests, switch countdown, DAC word
   * - ``qph_hdr_builder``
     - tx
     - field sampling, CRC-16, header encoder, header scrambler
   * - ``qph_pilot_gen``
     - tx
     - S1 and S2 generators
   * - ``qph_link``
     - rx
     - partner countdown, partner status, local state, counters
   * - ``qph_hdr_receiver``
     - rx
     - BPSK slicer, descrambler, message assembly, CRC check
   * - ``qph_hdr_bch_dec``
     - rx
     - decoder for one 128-bit header codeword

Transmit framer
---------------

Block schedule
~~~~~~~~~~~~~~

The framer steps through the 28 small sub-blocks and 28 data sub-blocks of the
block geometry in the specification, one symbol a cycle, and starts block 0 in
the first cycle after reset. The symbol for block position ``p`` is chosen in
one cycle and registered into ``dac_o``, so ``dac_o`` carries position 0 of the
first block one cycle after the first cycle out of reset. ``blk_start_o`` is
registered with the DAC word and is high while ``dac_o`` carries position 0 of
a block.

The block state, test mode, amplitudes and header fields are all sampled in the
cycle that processes position 0, so a whole block is sent with one setting. A
change on ``state_i`` or ``test_mode_i`` therefore takes effect at the next
block start.

.. list-table:: DAC word by block state
   :header-rows: 1

   * - Block state
     - S1
     - PHS, S2
     - Data
     - Guards
   * - ``LS_S1_ONLY`` or an unused code
     - S1
     - 0
     - 0
     - 0
   * - ``LS_TRAIN``, ``LS_OFFER``
     - S1
     - header, S2
     - 0
     - 0
   * - ``LS_DATA``
     - S1
     - header, S2
     - ``thp_dac_i``
     - 0

.. list-table:: Test modes
   :header-rows: 1

   * - Mode
     - DAC word
   * - ``TM_NORMAL``
     - as the block state gives it (unused codes 5 to 7 act as ``TM_NORMAL``)
   * - ``TM_S1_ONLY``
     - S1 in every block and 0 elsewhere, whatever the state
   * - ``TM_PAM16``
     - ``thp_dac_i`` in every data slot whatever the state, small sub-blocks as
       the state gives them
   * - ``TM_PAM2``
     - the S1 generator on every symbol at the pilot amplitude, without restarts
   * - ``TM_ZEROS``
     - 0 on every symbol

In ``TM_PAM2`` the S1 generator restarts from its seed at the first block in
the mode and then runs freely, so the line carries the full period of the S1
sequence. Its first output after the restart appears at block position 1.

Pilot and header symbols are sent as the amplitude with the sign of the bit.
An amplitude above 255 saturates to 255 for a positive symbol and to -256 for
a negative one.

Data requests
~~~~~~~~~~~~~

A request (``req_valid_o`` with ``req_o``) is issued for every data symbol of
every block in every state and test mode, so the payload stream and its 65-bit
phase run on even when the DAC carries zeros. Each request leaves a flop
exactly ``TX_DATA_LEAD`` cycles before the cycle in which its DAC word is
selected, so ``thp_valid_i`` and ``thp_dac_i`` must arrive exactly
``TX_DATA_LEAD`` cycles after the request. An assertion checks this, and
another checks that every data slot has its answer. ``tap_switch`` is set only
on the request that also carries ``blk_first``.

Header construction
~~~~~~~~~~~~~~~~~~~

At the block start the builder takes the 276 field bits of the message: the
inputs, the block counter, the phase of the next block and the switch fields.
The CRC is then computed over the 1,566 bits ahead of it at 9 bits a cycle, so
it is complete 175 cycles after the block start, well before PHS0 begins (1,148
cycles after the block start at ``CW_PER_SB`` = 1). The message is then sent
bit-serially. Each PHS takes the next 113 message bits through a serial
systematic encoder that delivers the 14 parity bits and the overall parity bit
right behind them, and every code bit is XORed with the header scrambler, which
restarts at PHS0. The header is built in every block, even when the state sends
no header, which keeps the builder's timing the same in every block.

The block counter starts at 0 in the first block after reset and wraps at 16
bits. The phase of block ``j`` is ``j`` times ``phase65_step(CW_PER_SB)``
modulo 65, and the header of block ``j`` carries the phase of block ``j + 1``.

Switch countdown
~~~~~~~~~~~~~~~~

A pulse on ``thp_commit_i`` arms ``thp_commit_set_i`` with the length on
``countdown_len_i``. The next block start copies the armed commit into the
countdown, so that block's header carries ``countdown`` equal to the length and
``next_set`` equal to the new set. Every later block start decrements the
countdown. The block start at which it reaches 0 is the switch block: its
header carries the new set in ``tx_set`` and a countdown of 0, ``tx_set_o``
changes at its ``blk_start_o``, and its first data request carries
``tap_switch``. While no switch is pending, ``next_set`` repeats ``tx_set``.

The following rules apply to commits:

* A commit is refused while a commit is armed or the countdown is running. It is
  then ignored, and ``commit_refused_o`` is set until ``commit_refused_clr_i``
  clears it. A refusal in the same cycle as a clear wins.
* A commit in the block start cycle counts as made just after the block start,
  so it is judged against the countdown of the new block and starts counting in
  the header of the block after it.
* A length of 0 is treated as 1.
* A reset clears the countdown, the armed commit and the refusal flag. The
  first block after a reset is a switch block for the set on
  ``restart_set_i``: its header carries that set in ``tx_set`` and
  ``next_set`` with a countdown of 0, ``tx_set_o`` takes it at its
  ``blk_start_o``, and its first data request carries ``tap_switch``.

Ports
~~~~~

All ports are in the tx domain. ``CW_PER_SB`` (default
``qph_pkg::CW_PER_SB_FULL``) sets the data sub-block length.

.. list-table:: ``qph_tx_framer`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - ``logic``
     - tx clock
   * - ``rst_ni``
     - in
     - ``logic``
     - asynchronous reset, active low
   * - ``state_i``
     - in
     - ``qph_pkg::link_state_e``
     - local startup state, sampled at each block start
   * - ``test_mode_i``
     - in
     - ``qph_pkg::test_mode_e``
     - test pattern, sampled at each block start
   * - ``pilot_amp_i``
     - in
     - ``qph_pkg::amp_t``
     - S1 and S2 amplitude in DAC codes, sampled at each block start
   * - ``hdr_amp_i``
     - in
     - ``qph_pkg::amp_t``
     - header amplitude in DAC codes, sampled at each block start
   * - ``offer_valid_i``
     - in
     - ``logic``
     - header field ``offer_valid``
   * - ``offer_set_i``
     - in
     - ``logic [3:0]``
     - header field ``offer_set``
   * - ``offer_taps_i``
     - in
     - ``qph_pkg::thp_set_t``
     - header field ``offer_taps``
   * - ``link_quality_i``
     - in
     - ``logic [7:0]``
     - header field ``link_quality``
   * - ``fallback_req_i``
     - in
     - ``logic``
     - header field ``fallback_req``
   * - ``thp_commit_i``
     - in
     - ``logic``
     - one-cycle pulse that commits a new THP set
   * - ``thp_commit_set_i``
     - in
     - ``logic [3:0]``
     - number of the committed set, valid with ``thp_commit_i``
   * - ``countdown_len_i``
     - in
     - ``logic [3:0]``
     - countdown length in blocks, valid with ``thp_commit_i``
   * - ``restart_set_i``
     - in
     - ``logic [3:0]``
     - live THP set number, taken at the first block start after reset
   * - ``req_valid_o``
     - out
     - ``logic``
     - data-symbol request, registered
   * - ``req_o``
     - out
     - ``qph_pkg::tx_req_t``
     - request fields, valid with ``req_valid_o``
   * - ``thp_valid_i``
     - in
     - ``logic``
     - THP answer, ``TX_DATA_LEAD`` cycles after each request
   * - ``thp_dac_i``
     - in
     - ``qph_pkg::dac_word_t``
     - DAC word of the requested data symbol
   * - ``dac_o``
     - out
     - ``qph_pkg::dac_word_t``
     - DAC word, registered, 0 in reset
   * - ``blk_start_o``
     - out
     - ``logic``
     - high while ``dac_o`` carries position 0 of a block
   * - ``blk_count_o``
     - out
     - ``logic [15:0]``
     - block counter of the block on ``dac_o``
   * - ``tx_set_o``
     - out
     - ``logic [3:0]``
     - THP set number in use, changes at the switch block start
   * - ``switch_pending_o``
     - out
     - ``logic``
     - a commit is armed or the countdown is running
   * - ``countdown_o``
     - out
     - ``logic [3:0]``
     - countdown sent in the current block's header
   * - ``commit_refused_o``
     - out
     - ``logic``
     - sticky, a commit was refused
   * - ``commit_refused_clr_i``
     - in
     - ``logic``
     - clears ``commit_refused_o``

Header receiver
---------------

Decoding
~~~~~~~~

The receiver takes the feedback-filtered equalizer output and uses only symbols
whose tag has kind ``SB_PHS`` and a symbol index from 16 to 143. The sign bit of
``eq_i`` is the BPSK decision (a value of 0 or more gives bit 0), and the
header scrambler, restarted at PHS0, recovers the code bit.

``qph_hdr_bch_dec`` decodes each PHS as its 128 bits arrive. The syndromes
``S1`` and ``S3`` and the overall parity ``P`` are accumulated bit by bit, and
the 113 information bits are kept in a shift register. One cycle after the last
bit the decoder forms the locator ``S1 + S1^2 x + (S3 + S1^3) x^2``, which needs
no inversion, and then tests one position a cycle, from ``x^126`` down to
``x^0``. During the first 113 steps it releases the information bits one a
cycle, each inverted where the locator has a root. The decision follows at the
end of the search.

.. list-table:: Decoder decision
   :header-rows: 1

   * - Syndromes
     - Locator degree
     - ``P`` = 0
     - ``P`` = 1
   * - ``S1`` = 0, ``S3`` = 0
     - 0
     - no error
     - parity bit corrected (1)
   * - ``S1`` = 0, ``S3`` not 0
     - none
     - failure
     - failure
   * - ``S3`` = ``S1^3``, ``S1`` not 0
     - 1
     - two corrected, one being the parity bit
     - one corrected
   * - otherwise
     - 2
     - two corrected if both roots are found, else failure
     - failure

Every pattern of up to two errors among the 128 bits is corrected, and every
pattern of three errors is detected. Because the information bits leave the
decoder before its decision, the receiver feeds them straight into the CRC and
the field register and drops the message if the decision is a failure.

Message acceptance
~~~~~~~~~~~~~~~~~~

A header attempt starts at the first symbol of PHS0 while ``locked_i`` is high.
From then on the receiver expects every header symbol in order. The attempt is
aborted, with a ``hdr_fail_o`` pulse, when any of the following happens before
it ends:

* ``locked_i`` falls.
* A block start tag arrives.
* A header symbol arrives out of place, for example after a missing PHS or
  ahead of the decoder finishing the previous PHS.
* Inside a PHS, a valid symbol other than the next header symbol arrives.

A first symbol of PHS0 always starts a new attempt, after aborting the current
one if there is one. When the decoder of PHS13 finishes, the attempt ends with
``hdr_valid_o`` if every PHS decoded and the CRC register is zero, and with
``hdr_fail_o`` otherwise. Each attempt therefore gives exactly one pulse.
``hdr_valid_o`` is high 129 cycles after the last symbol of PHS13 was on
``eq_i``, and ``hdr_msg_o`` holds the accepted message until the next one. The
reserved and spare fields of ``hdr_msg_o`` are always 0, and its ``crc`` field
holds the received CRC bits in message order.

With every good header ``phase_valid_o`` pulses with the phase of the next
block on ``phase65_o``, provided the value is below 65.

Partner countdown
~~~~~~~~~~~~~~~~~

Every good header loads the remaining countdown and, when it is not 0,
``next_set``. Each block start tag decrements a non-zero count, so the count
still runs out at the announced block when later headers are lost. A good
header with a countdown of 0 cancels a pending switch. ``psw_next_o`` is high
while the count is 1, which means that the next block start tag is the
partner's switch, and ``psw_set_o`` gives the set that goes live there.
An equalizer can apply an armed set at the block start tag where
``psw_next_o`` is high, or at the next block start when ``psw_pending_o`` is
low. At the switch
block start ``partner_tx_set_o`` takes the new set without waiting for that
block's header. The count is cleared while ``locked_i`` is low, because block
starts may have been missed.

Link state and counters
~~~~~~~~~~~~~~~~~~~~~~~

The startup machine sits in ``qph_link_fsm`` inside ``qph_link``. Its states,
the receive path and link-up rules with the silent-codeword check, the THP
exchange, fallback and relink follow the specification (Link controller and
startup). While ``auto_start_i`` is low, ``state_o`` is ``LS_DATA`` when
``force_data_i`` and ``locked_i`` are high and ``LS_S1_ONLY`` otherwise.

``rx_up_o`` is the receive path, which gates the decoder and ends open frames
on the client side. ``link_up_o`` is the link, which gates the transmit side.
Both are registered from the same next value of the receive path, so the link
is never up without it. The receive path also needs ``pcs_ready_i``
(``ready_o`` of ``qph_msd2``), which is high only once the receive PCS has its
65-bit phase and has refilled its elastic buffer. The receive path goes into the header through
``tx_o.rx_up``, and ``partner_rx_up_o`` holds the ``rx_up`` bit of the
partner's last good header. It is cleared in the cycle in which the receive
path goes down, so the link returns only on a header received after the fall.
``partner_state_o`` keeps the last good header, because the receive path only
gates the own delivery and the decoder checks every codeword that it releases. ``tx_up_i`` is the tx datapath reset of the own
end, synchronized to the rx clock in ``qph_core``. While it is low the link is
held down, and the hold stays until a good header reports the partner's
receive path down after the reset ended. The synchronizer resets high, so an
rx reset alone does not start the hold.

``qph_core`` carries ``tx_o`` to the framer through a handshake that sends the
word whenever it changes. A change of ``rx_up`` reaches the framer within
about ten cycles, even when a word with a new link-quality figure is still in
flight, because each word crosses two synchronizer stages each way. That is
far inside a block, and the header of a block carries the value that the
framer holds at its block start.

``qph_link`` takes the first point of every
codeword that the decoder releases (``cw_valid_i`` with its failure flag,
corrected-bit count and the two low bits of its number), and it sends the header
offer, the link-quality figure and THP loads to its own transmitter as one word
(``qph_pkg::link_tx_t``). A load is marked by a new ``load_seq``, which the
coefficient unit in management turns into a THP commit. ``mgmt/link_load``
checks that side: a new load number commits its set, which goes live at the
announced block, while the same number sent again or a word without
``load_valid`` commits nothing.

.. list-table:: Counters (32 bits, wrapping, cleared by reset)
   :header-rows: 1

   * - Port
     - Counts
   * - ``hdr_good_count_o``
     - ``hdr_valid_o`` pulses
   * - ``hdr_fail_count_o``
     - ``hdr_fail_o`` pulses: PHS failures, CRC failures and aborted attempts
   * - ``hdr_corrected_count_o``
     - bits corrected in every PHS that decoded, whatever the outcome of its
       message

Ports
~~~~~

All ports are in the rx domain. ``CW_PER_SB`` is accepted for symmetry with
the other receive units and only range-checked.

.. list-table:: ``qph_link`` ports
   :header-rows: 1

   * - Port
     - Direction
     - Type
     - Description
   * - ``clk_i``
     - in
     - ``logic``
     - rx clock
   * - ``rst_ni``
     - in
     - ``logic``
     - asynchronous reset, active low
   * - ``eq_valid_i``
     - in
     - ``logic``
     - ``eq_i`` and ``eq_tag_i`` hold a symbol
   * - ``eq_i``
     - in
     - ``qph_pkg::ffe_out_t``
     - equalizer output, feedback-filtered at small sub-block positions, 7 fractional bits
   * - ``eq_tag_i``
     - in
     - ``qph_pkg::rx_tag_t``
     - position tag of ``eq_i``
   * - ``locked_i``
     - in
     - ``logic``
     - block timing found
   * - ``timing_lock_i``
     - in
     - ``logic``
     - timing loop locked
   * - ``lock_lost_i``
     - in
     - ``logic``
     - pulse, the timing loop lost lock
   * - ``pilots_i``
     - in
     - ``logic``
     - the equalizer found the partner's last header sub-block at its input
       (``pilots_o`` of ``qph_eq``)
   * - ``cw_valid_i``
     - in
     - ``logic``
     - pulse, first point of a codeword released by the decoder
   * - ``cw_fail_i``
     - in
     - ``logic``
     - the released codeword failed
   * - ``cw_corrected_i``
     - in
     - ``logic [4:0]``
     - corrected bits of the released codeword
   * - ``cw_num_lsb_i``
     - in
     - ``logic [1:0]``
     - two low bits of the released codeword's number in its block
   * - ``tx_up_i``
     - in
     - ``logic``
     - the own transmitter is out of reset
   * - ``pcs_ready_i``
     - in
     - ``logic``
     - the receive PCS can deliver (``ready_o`` of ``qph_msd2``)
   * - ``eq_mode_o``
     - out
     - ``qph_pkg::eq_mode_e``
     - equalizer adaptation mode
   * - ``train_restart_o``
     - out
     - ``logic``
     - pulse, the equalizer restarts training
   * - ``eq_report_i``
     - in
     - ``qph_pkg::eq_report_t``
     - convergence and offered THP taps of the equalizer
   * - ``dd_enable_o``
     - out
     - ``logic``
     - decision-directed timing allowed (state Data)
   * - ``dd_hold_o``
     - out
     - ``logic``
     - decision-directed timing held around a fallback
   * - ``force_data_i``
     - in
     - ``logic``
     - management forces the local state to ``LS_DATA``
   * - ``auto_start_i``
     - in
     - ``logic``
     - ``LINK_CTRL.AUTO_START``
   * - ``fallback_enable_i``
     - in
     - ``logic``
     - ``LINK_CTRL.FALLBACK_ENABLE``
   * - ``hdr_fail_limit_i``
     - in
     - ``qph_pkg::link_limit_t``
     - ``RELINK.HDR_FAIL``
   * - ``fail_blocks_i``
     - in
     - ``qph_pkg::link_limit_t``
     - ``RELINK.FAIL_BLOCKS``
   * - ``link_up_run_i``
     - in
     - ``qph_pkg::link_run_t``
     - ``LINK_UP_RUN``
   * - ``quality_threshold_i``
     - in
     - ``qph_pkg::link_quality_t``
     - ``QUALITY_THRESHOLD``
   * - ``train_timeout_i``
     - in
     - ``qph_pkg::link_blocks_t``
     - ``TRAIN_TIMEOUT``
   * - ``offer_timeout_i``
     - in
     - ``qph_pkg::link_blocks_t``
     - ``OFFER_TIMEOUT``
   * - ``data_timeout_i``
     - in
     - ``qph_pkg::link_blocks_t``
     - ``DATA_TIMEOUT``
   * - ``tx_o``
     - out
     - ``qph_pkg::link_tx_t``
     - header offer, link quality, fallback request, receive path and THP load
       for the own transmitter
   * - ``hdr_valid_o``
     - out
     - ``logic``
     - pulse, a header message was accepted
   * - ``hdr_msg_o``
     - out
     - ``qph_pkg::hdr_msg_t``
     - last accepted message
   * - ``hdr_fail_o``
     - out
     - ``logic``
     - pulse, a header attempt failed
   * - ``psw_pending_o``
     - out
     - ``logic``
     - a partner switch is pending
   * - ``psw_next_o``
     - out
     - ``logic``
     - the next block start tag is the partner's switch
   * - ``psw_set_o``
     - out
     - ``qph_pkg::thp_set_num_t``
     - set that goes live at the partner's switch
   * - ``phase_valid_o``
     - out
     - ``logic``
     - pulse, ``phase65_o`` holds the phase of the next block
   * - ``phase65_o``
     - out
     - ``qph_pkg::phase65_t``
     - 65-bit phase of the next block's first payload bit
   * - ``partner_state_o``
     - out
     - ``qph_pkg::link_state_e``
     - partner state from the last good header
   * - ``partner_rx_up_o``
     - out
     - ``logic``
     - ``rx_up`` from the partner's last good header, cleared when the receive path goes down
   * - ``partner_tx_set_o``
     - out
     - ``qph_pkg::thp_set_num_t``
     - THP set the partner transmits with
   * - ``state_o``
     - out
     - ``qph_pkg::link_state_e``
     - local startup state
   * - ``rx_up_o``
     - out
     - ``logic``
     - receive path up
   * - ``link_up_o``
     - out
     - ``logic``
     - link up
   * - ``fallback_o``
     - out
     - ``logic``
     - a fallback is in progress (retrain or offer step)
   * - ``link_quality_o``
     - out
     - ``qph_pkg::link_quality_t``
     - link-quality figure of the last block
   * - ``relink_count_o``
     - out
     - ``qph_pkg::link_events_t``
     - relinks, wrapping
   * - ``fallback_count_o``
     - out
     - ``qph_pkg::link_events_t``
     - completed fallbacks, wrapping
   * - ``relink_cause_o``
     - out
     - ``qph_pkg::relink_cause_e``
     - cause of the last relink
   * - ``hdr_fail_count_o``
     - out
     - ``qph_pkg::link_count_t``
     - failed header attempts
   * - ``hdr_good_count_o``
     - out
     - ``qph_pkg::link_count_t``
     - accepted headers
   * - ``hdr_corrected_count_o``
     - out
     - ``qph_pkg::link_count_t``
     - corrected header bits

Verification
------------

``tb_framer`` drives the framer from block vectors written by
``dv/tb/framer/gen_header.py``, which builds every header from the
specification with galois for the BCH code. The testbench answers each request
after ``TX_DATA_LEAD`` cycles with a word derived from the request, and checks
every DAC word against its own S1 and S2 generators, the expected schedule and
the expected header symbols, every request against the expected data slot, and
the switch status at every block. Every scenario drives a random value on
``restart_set_i`` in blocks that follow no reset, so the framer must ignore it
there. If you change the vector scenarios, run the
script from the repository root to rewrite the vector files.

``tb_link`` connects a framer with ``CW_PER_SB`` = 1 to ``qph_link`` through a
channel that scales the DAC word by 8, adds uniform noise of up to 300 (2.3
symbol units, below the smallest header amplitude used), negates chosen header
symbols and delays everything by three cycles. The tag comes from a counter in
the testbench.

.. list-table:: Test cases
   :header-rows: 1

   * - Case
     - Checks
   * - ``framer/header``
     - header symbols of random fields, saturated amplitudes, an S1-only block,
       a reset late in a block
   * - ``framer/countdown``
     - countdown headers, ``tap_switch``, ``tx_set_o``, refusal and its clear,
       a length of 0, commits in the block start cycle and in the first cycle
       after a reset
   * - ``framer/modes``
     - every test mode, the PAM2 sequence against S1 and its recurrence
   * - ``framer/full_size``
     - three blocks at ``CW_PER_SB`` = 8 with a switch
   * - ``link/roundtrip``
     - random messages, ``rx_up`` included, are accepted intact, phase and
       partner status follow
   * - ``link/correct``
     - one or two errors in every PHS are corrected and counted
   * - ``link/detect``
     - three errors in one PHS (including two plus the parity bit) fail the
       message
   * - ``link/crc``
     - a valid codeword added to one PHS passes the decoder and fails the CRC
   * - ``link/countdown``
     - partner switches found at the right block start with headers lost
   * - ``link/timing``
     - a gap inside a PHS, a missing PHS and a loss of lock fail the attempt
   * - ``link/reset``
     - a link reset in the middle of a header gives no pulse, clears the
       counters and the partner status, and the next header is accepted
   * - ``link/linkup``
     - forced Data: codewords with 255, 256 and 257 loud symbols, failed
       codewords and a partner that reports S1-only or Train bring the link down
       and up as the link-up rule says
   * - ``link/startup``
     - S1-only to Data with the partner behind in Train while this end offers,
       load of the partner's offer, equalizer modes and link up
   * - ``link/apart``
     - the partner stays in S1-only for ten blocks while this end waits in
       Train, with no header failure counted, then stays in Train for five
       blocks while this end offers, with both timeouts at 3 blocks and no
       relink
   * - ``link/partner``
     - a partner reset under traffic (Data followed by Train) relinks to Train
       without an acquisition restart, and the
       link returns
   * - ``link/partner_train``
     - the partner goes back from Offer to Train while this end trains, which
       restarts training without a relink, and the link comes up
   * - ``link/silent_return``
     - the partner drops to S1-only for a block before any of its headers has
       been decoded, and the return of its pilots restarts training. A second
       gap while this end offers restarts nothing, and the link comes up
       without a relink
   * - ``link/relink``
     - loss of timing lock, a run of header failures and loss of block timing,
       each with its cause code
   * - ``link/timeout``
     - Train and Offer timeouts with the partner abreast (a partner in Offer
       whose headers carry no offer), repeated
   * - ``link/fallback``
     - a low link-quality figure starts a fallback, a new offer follows, and the
       fallback completes at the partner's switch. The report left over from
       startup training is still shown when the fallback starts and is not
       taken as the new offer
   * - ``link/fallback_fail``
     - as ``link/fallback`` with four failed codewords in each of the two
       blocks before the fallback starts. ``dd_hold`` rises at the third of
       them, stays high through the fallback (13 checks) and falls when it
       completes
   * - ``link/abandon``
     - the partner ignores the first fallback offer, the offer step times out
       and the header offers the live set again, the withdrawn set is held for
       four blocks in equalizer mode Fallback, and the next fallback completes
   * - ``link/abandon_late``
     - as ``link/abandon`` with an offer timeout of 2, so the partner's
       countdown to the second offer arrives after it was taken back. The
       equalizer follows the switch to the withdrawn set and the switch back,
       and the live bank holds the partner's set at both
   * - ``link/tx_reset``
     - a tx reset of the own end with the link up takes the link down within
       three cycles. The link stays down while the partner reports Data and
       ``rx_up`` for two more blocks, and comes back after the partner was
       silent for a block, trained again and reported its receive path up
   * - ``link/fail_run``
     - every codeword of three blocks fails with the link up, and the second
       block without a good codeword relinks with cause 6 (``RELINK.FAIL_BLOCKS``
       at 2). The link comes up again once codewords decode
   * - ``link/rx_report``
     - the partner reaches Data but reports ``rx_up`` only from block 14, so
       the receive path is up for several blocks before the link. A report of
       ``rx_up`` clear in Data takes the link down while the receive path
       stays up, and the link returns without a relink
   * - ``link/tx_hold``
     - forced Data: a tx reset with block timing holds the link down while the
       partner stays in Data and reports ``rx_up`` for two more blocks, until
       its headers report ``rx_up`` clear. The link returns with the next
       report of ``rx_up``, and the receive path stays up throughout
   * - ``link/tx_hold_unlock``
     - as ``link/tx_hold`` with block timing lost for 400 cycles around the tx
       reset. The receive path returns at once, and the link waits for the
       report of ``rx_up`` clear
   * - ``link/fail_forced``
     - forced Data: every codeword of three blocks fails, the second block
       without a good codeword takes the receive path and the link down
       without a relink, and both return with the next run of
       ``LINK_UP_RUN`` clean codewords
   * - ``link/pcs_ready``
     - forced Data: ``pcs_ready_i`` falls with the receive path up for 300
       cycles, for 3,000 cycles across codeword releases, for 3,000 cycles
       after a failed codeword and for a block and a half, and block timing is
       lost once. The receive path falls with it each time and returns when
       it rises, with a new codeword run only after the failed codeword
   * - ``link/stale_report``
     - forced Data: the partner sends one S1-only block, and later reports
       ``rx_up`` clear for two blocks after this end lost block timing. Both
       times the own receive path falls and returns ahead of the partner's
       next header, the partner's ``rx_up`` is cleared at the fall, and the
       link returns only on a header received after it

In the machine cases the testbench stands in for the timing loop (lock level
and loss pulse), the equalizer (a report that the link's restart pulse clears
two cycles later, as in ``qph_eq``, a new one some blocks after each
restart, and a pilot flag set at the end of every header sub-block with at
least 64 of its 128 symbols at 2 units or more), the receive PCS
(``pcs_ready_i`` high from 1,000 cycles after block timing returns, except in
scripted windows) and the
decoder (every codeword released 700 cycles after its last symbol, with
scripted failures and corrections), and it plays the partner through the
framer's state, offer and ``rx_up`` inputs and its THP commits. The partner
reports ``rx_up`` from its second block in Data once it has seen this end in
Data for two blocks, except where a case scripts it otherwise. It also keeps the set
number of each equalizer bank as the equalizer's rules (restart, offer and
bank switch) move them, and fails a case when the partner switches to a set
that the live bank does not hold, since every codeword would fail there. A model written from the
specification's rules follows the same inputs, and the state, receive path,
the partner's ``rx_up``, link up, equalizer mode, offer, load, relink count
and cause, fallback and link-quality figure are compared with it twice a
block.
