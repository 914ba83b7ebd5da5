PCS transmit path
=================

``qph_pcs_tx`` turns the GMII transmit stream of the client into the scrambled
64B/65B bit stream that ``qph_mlcc_enc`` pulls point by point. It spans two
clock domains. On ``clk_client_i`` a writer groups the client bytes eight at a
time, idle bytes included, into a client FIFO of 32 entries. On ``clk_tx_i`` a
rate adapter reads the FIFO one byte a cycle, adds or removes idle bytes in
inter-frame gaps, and passes groups of eight bytes to the 64B/65B encoder. The
gearbox behind the encoder scrambles the blocks and always shows the next seven
stream bits on ``pay_bits_o``.

The design is split into these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Domain
     - Function
   * - ``qph_pcs_tx_writer``
     - client
     - frame tracking, link and port checks, word assembly
   * - ``qph_async_fifo``
     - both
     - client FIFO, 32 entries of ``qph_pkg::client_word_t``
   * - ``qph_pcs_tx_adapter``
     - tx
     - rate adaptation, gap floor, frame cuts, fill sample
   * - ``qph_pcs_tx_enc``
     - tx
     - 64B/65B encoder
   * - ``qph_pcs_tx_gearbox``
     - tx
     - binary scrambler and bit gearbox

Normal operation
----------------

While ``link_up_i`` is high and the FIFO is up, every client byte is written,
and frames appear on the line unchanged apart from the start character, which
stands for the first preamble byte. A frame with a byte that has
``gmii_tx_er_i`` is sent with its data unchanged, and its terminate block is
sent with ``bad`` set (its start block too when the byte lies in the start's
group), so the frame keeps its preamble, SFD and head and still arrives
marked bad. The encoder never sends an error block.
``gmii_tx_er_i`` with ``gmii_tx_en_i`` low is ignored.

The adapter keeps at least 8 idle bytes between two frames on the line
(``qph_pkg::MIN_GAP_BYTES``). A client gap shorter than 8 bytes is padded to 8,
so a terminate and the next start never share a block. A frame of fewer than 8
bytes that starts and ends in the same block cannot be coded. It is sent as a
start block with ``bad`` set followed by a terminate in lane 0, and the next
start is held back by one more block. The terminate takes ``bad`` from the
frame's own error bytes and abort mark only.

The gearbox starts at phase 0 with the first bit taken after the tx reset, so
the phase of block ``n`` after the reset is the phase step of the block geometry
times ``n``, modulo 65. The scrambler restarts on the point flagged with
``pay_blk_first_i``, and the bits shown in that same cycle already use the
restarted sequence.

Rate adaptation
---------------

The line takes client data unevenly even at the nominal rate. The client writes
125/325 of a byte every tx cycle (0.385 bytes). The information part of a
codeword takes 7 bits every two cycles, or 0.431 client bytes a cycle after
64B/65B, and its parity part takes 3 bits every two cycles, or 0.185 bytes a
cycle. A small sub-block takes nothing for 160 cycles.

.. list-table:: Fill changes at the nominal rate, ``CW_PER_SB`` = 8
   :header-rows: 1

   * - Part of the schedule
     - Cycles
     - Fill change
   * - small sub-block
     - 160
     - +61.5 bytes
   * - information part of a codeword
     - 834
     - -38.5 bytes
   * - parity part of a codeword
     - 154
     - +30.8 bytes
   * - data sub-block of 8 codewords
     - 7,904
     - -61.5 bytes

The fill is highest at the first point of a data sub-block and lowest after the
information part of its last codeword, 92.4 bytes (11.6 entries) lower. The
adapter samples the read-side fill once per data sub-block, on the pull with
``pay_sb_first_i``, which is the peak of this swing. The instantaneous fill is
never used for the decision.

.. list-table:: Rate adaptation settings (``qph_pcs_tx_pkg``)
   :header-rows: 1

   * - Setting
     - Value
   * - set point of the sample
     - 22 entries
   * - dead band
     - 21 to 23 entries, no correction
   * - correction
     - 8 idle bytes per entry outside the dead band
   * - largest correction per data sub-block
     - 64 bytes
   * - start level after a flush or a dry FIFO
     - 16 entries

Each sample replaces the budget left from the previous one. An insert budget
adds idle bytes in the next gaps without reading the FIFO, with no limit per
gap. A delete budget reads idle bytes without sending them, only after the
first 8 idle bytes of a gap have been sent and never two in a row, so a 12-byte
gap gives up to 2 bytes.

At 200 ppm the client gains or loses 25,000 bytes a second, or 0.62 bytes per
data sub-block (24.8 µs). With back-to-back 1,522-byte frames there are about
two gaps per data sub-block, so up to 4 bytes a sub-block can be deleted, which
covers a client up to about 1,300 ppm fast. With 64-byte frames there are 37
gaps a sub-block.

The set point puts the low point of the swing near 10 entries and the peak seen
by the writer near 23 entries, which leaves about 9 entries of margin at each
end. The adapter runs one byte operation a cycle, 2.3 times the peak need of the
line.

After a reset, a flush, or a FIFO found empty, the adapter sends idle without
reading until the FIFO holds 16 entries. A frame that then starts at any point
of the schedule meets at least 4.5 entries at the low point and at most 27.5
entries at the peak, and the next sample brings the fill back to the set point.

Measured in the unit testbench over three blocks, with the client clock offset
from the tx clock:

.. list-table:: FIFO fill, entries
   :header-rows: 1

   * - Traffic
     - Clock offset
     - Samples
     - Reader low
     - Writer high
   * - back-to-back 64-byte frames, 12-byte gaps
     - +200 ppm
     - 17 to 24
     - 9
     - 24
   * - back-to-back 64-byte frames, 12-byte gaps
     - -200 ppm
     - 17 to 22
     - 9
     - 22
   * - back-to-back 1,522-byte frames, 12-byte gaps
     - +200 ppm
     - 17 to 24
     - 9
     - 24
   * - back-to-back 1,522-byte frames, 12-byte gaps
     - -200 ppm
     - 17 to 22
     - 9
     - 22
   * - back-to-back 1,522-byte frames, 12-byte gaps
     - +1,000 ppm
     - 17 to 25
     - 9
     - 25

The samples of 17 are the first ones after the start level is reached.

Note that with ``CW_PER_SB`` = 1 the line carries about 0.88 Gb/s, so a
full-rate client overflows the FIFO within one long frame. Tests at that size
must keep frames short or the load low.

Frame cuts and resets
---------------------

A frame that cannot be completed is ended on the line with a terminate block
that has ``bad`` set, at the point where it was cut. Inside the PCS a byte with
``en`` clear and ``er`` set marks such an end. In a gap it reads as idle.

.. list-table::
   :header-rows: 1

   * - Event
     - Line
     - Counter
   * - frame starts while ``link_up_i`` is low
     - frame dropped whole
     - ``client_frame_drop_o``
   * - ``link_up_i`` falls inside a frame
     - rest dropped, frame ends bad
     - ``client_frame_cut_o``
   * - frame starts while the FIFO is down or full
     - frame dropped whole
     - ``client_frame_drop_o``
   * - FIFO full or down inside a frame
     - rest dropped, frame ends bad (or is lost with a tx reset)
     - ``client_frame_cut_o``
   * - FIFO runs dry inside a frame
     - frame ends bad, its rest is read and dropped
     - ``tx_frame_cut_o``
   * - FIFO flushed by a client reset inside a frame that the reader had begun
     - frame ends bad
     - ``tx_frame_cut_o``
   * - FIFO flushed by any reset with whole frames unread, the word with
       the start held by the adapter included
     - those frames lost
     - ``client_frame_drop_o``, one count per frame
   * - FIFO flushed by any reset while the writer is still writing a frame
       whose first word is unread or held by the adapter
     - frame lost
     - ``client_frame_cut_o``

A client reset alone flushes the FIFO on both sides. The adapter ends a frame in
flight on the line and waits for the start level again. The client port accepts
nothing until both sides are out of reset and the FIFO is up, so a frame that
starts in the first cycles after the reset is dropped whole.

A frame starts in the cycle in which ``gmii_tx_en_i`` rises. The writer samples
the enable in reset too, so the rest of a run that is still open when the
reset ends, because the MAC was not reset with the PHY, is neither written nor
counted as dropped. The writer takes the next rise of the enable as the next
start. A frame whose first byte came before the reset is therefore counted
once as cut, by ``tx_frame_cut_o`` when the reader had begun it and by
``client_frame_cut_o`` otherwise, and a frame whose first byte came while the
client side was in reset is not counted.

A tx reset alone restarts the encoder and the gearbox at phase 0 and flushes the
FIFO. The writer cuts a frame in progress and drops the rest of it, and drops
whole any frame that starts before the FIFO is up again.

A flush empties both sides of the FIFO, so no byte is sent twice. The adapter
reads a word into its hold register and releases it once no frame start is
left unsent in it, and the write side counts a word as unread until it sees
the release (``wr_unreleased_o`` of ``qph_async_fifo``). A frame whose start
the adapter holds back, through a line pause, gap padding or an idle
insertion, is therefore still unread there, and a frame is read exactly when
its start has been sent. The entry itself is freed at the read as before, so
up to 34 words can be unread, and the writer keeps the frame marks of the last
64 words.

A frame whose bytes were still in the FIFO is lost, and the writer counts it
as dropped when both its first word and its end had been written and its first
word had not been read. The writer marks the entry of each frame's first word
and sets a second mark on it when it writes the word in which it sees the
frame's end, the first byte after the frame. An entry holds one mark of each
kind, so frames that start in the same word, which only frames shorter than
8 bytes with short gaps can do, count as one. The count of marked entries
among the unread ones is kept one cycle late. A flush seen by the write side
(a tx reset) adds that count to ``client_frame_drop_o``. A frame whose last
byte is in lane 7 gets its second mark only with the next word, so a tx reset
whose flush the writer sees before that word is written loses the frame
without a count. A
client reset is announced on ``client_stop_i`` two cycles before it arrives.
Counts made in the second cycle are cleared with the reset, so the writer
settles every frame in the first cycle of the request. It adds the count, a
frame completed in the cycle before, and a frame whose end it has seen but
whose last word is still unwritten to ``client_frame_drop_o``. A frame that it
is still writing is counted as cut on ``client_frame_cut_o``, never as
dropped, when its first word is unread or not yet written. A frame that starts
in the second cycle of the request is counted at once on the outputs, as cut
or, when refused, as dropped.

The release count reaches the writer through a synchronizer, about three
client cycles late. A frame whose start the adapter sends from three client
cycles before a client reset request until one tx cycle before the flush
reaches the adapter, two to three tx cycles after the reset, is therefore
counted by the writer and also reaches the line, ended bad and counted on
``tx_frame_cut_o``. For a frame still being written the window opens two
client cycles before the request, because the writer decides the cut from
the release count of the request's first cycle, while its count of whole
frames is kept one cycle late. The specification gives the same window from
the fall of ``rst_client_n_i`` (Resets). The writer
learns of a tx reset through a synchronizer too, so there it counts a frame
whose start was sent less than one client cycle before the reset as dropped,
depending on the clock phase. The frames whose start was sent earlier and
that had not left in a whole codeword are lost with the tx datapath without a
count. The specification gives their bound (Resets, ``rst_tx_n_i``).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Domain
     - Description
   * - ``clk_client_i``
     - in
     - 1
     - client
     - client clock, 125 MHz
   * - ``rst_client_ni``
     - in
     - 1
     - client
     - client reset, active low, asynchronous assertion
   * - ``gmii_txd_i``
     - in
     - 8
     - client
     - GMII transmit data
   * - ``gmii_tx_en_i``
     - in
     - 1
     - client
     - GMII transmit enable
   * - ``gmii_tx_er_i``
     - in
     - 1
     - client
     - GMII transmit error
   * - ``link_up_i``
     - in
     - 1
     - client
     - link up, synchronized to ``clk_client_i``
   * - ``client_stop_i``
     - in
     - 1
     - client
     - client reset request, two cycles ahead of ``rst_client_ni``
   * - ``client_frame_drop_o``
     - out
     - 6
     - client
     - frames dropped whole in this cycle, one for a frame started with the
       link down plus those lost to a flush
   * - ``client_frame_cut_o``
     - out
     - 1
     - client
     - pulse per frame cut on the client side
   * - ``clk_tx_i``
     - in
     - 1
     - tx
     - transmit clock, 325 MHz
   * - ``rst_tx_ni``
     - in
     - 1
     - tx
     - tx reset, active low, asynchronous assertion
   * - ``pay_bits_o``
     - out
     - 7
     - tx
     - next seven scrambled stream bits, bit 0 first
   * - ``pay_take_i``
     - in
     - 1
     - tx
     - the encoder takes bits in this cycle
   * - ``pay_take7_i``
     - in
     - 1
     - tx
     - take 7 bits, else 3
   * - ``pay_blk_first_i``
     - in
     - 1
     - tx
     - first point of a block, scrambler restarts
   * - ``pay_sb_first_i``
     - in
     - 1
     - tx
     - first point of a data sub-block, fill sample
   * - ``tx_idle_insert_o``
     - out
     - 1
     - tx
     - pulse per idle byte sent that was not read from the FIFO
   * - ``tx_idle_delete_o``
     - out
     - 1
     - tx
     - pulse per idle byte read and not sent
   * - ``tx_frame_cut_o``
     - out
     - 1
     - tx
     - pulse per frame cut by a dry FIFO or a flush
   * - ``tx_fill_valid_o``
     - out
     - 1
     - tx
     - pulse with each fill sample
   * - ``tx_fill_o``
     - out
     - 6
     - tx
     - last fill sample, entries

The event outputs are registered and pulse for one cycle of their own clock.
Takes come at most every second cycle, and the flags are only valid with
``pay_take_i``. The gap floor, the FIFO handshakes and a gearbox that never
holds fewer than seven bits once filled are checked by assertions.
