Level-2 detector and receive PCS
================================

``qph_msd2`` turns the corrected level-1 bits from ``qph_bch_dec`` and the
buffered points in ``qph_msd1`` into GMII receive bytes. In the rx domain it
detects the level-2 point of every released point, merges both levels in
stream order, descrambles, aligns the bit stream to its 65-bit blocks and
decodes them into groups of eight GMII bytes. The groups cross to the client
domain in an elastic buffer, and the client side sends them one byte per
cycle, adding or removing idle bytes between frames to absorb the clock
difference.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Domain
     - Contents
   * - ``qph_msd2_detect``
     - rx
     - level-2 buffer reads, level-2 detection, level merge, codeword counters
   * - ``qph_msd2_align``
     - rx
     - payload descrambler, 65-bit phase and aligner, error and lost block
       marking
   * - ``qph_msd2_dec65``
     - rx
     - 64B/65B decoder and frame state
   * - ``qph_msd2``
     - rx and client
     - buffer writer, rate command, ``qph_async_fifo`` of 64 entries
   * - ``qph_msd2_client``
     - client
     - buffer reader, idle insertion and deletion, GMII serializer

Level-2 detection
-----------------

For every point that ``qph_bch_dec`` releases, the detector reads the point
from the level-2 buffer one cycle later and takes the data exactly two cycles
after the request. The slot comes with the first point of the codeword and
the point index is counted from it, so the buffer sees one read per cycle for
494 cycles.

Each coordinate is detected as the specification states in fixed point. With
``Q`` the buffered coordinate and ``u`` the level-1 coordinate of the
corrected bits, ``T + 128 = Q - 32u + 512`` is formed modulo 1024, because
only the rounded value modulo 4 and the rounding error are needed. Bits 9:8
are the rounded index and bits 7:0 hold the error plus 128. When the two
indices have odd sum, the coordinate with the larger error magnitude moves
one step towards its unrounded value, the first coordinate on a tie. The
detection takes four cycles after the data arrives.

Points 0 to 416 give four level-1 bits followed by three level-2 bits, and
points 417 to 493 give their three level-2 bits only. The level-1 bits of
those points are BCH parity and are dropped.

Descrambler and 65-bit alignment
--------------------------------

The descrambler steps the binary scrambler by seven or three bits per point
and restarts at point 0 of every codeword whose tag has ``blk_first``. The
aligner shifts the bits into a 71-bit register and extracts a block whenever
65 bits of the current block are in.

The phase is unknown after reset. The first ``phase_valid_i`` pulse is held
and taken at the next block start, where the aligner counts the bits already
in the current block as ``phase65_i``. The first block after that is dropped
because its leading bits belong to an earlier block. From then on the aligner
keeps its own count. Every later pulse is compared at the next block start,
and a value that differs is counted in ``phase_mismatch_count_o`` and taken.
The block that the new phase completes is an error block. Nothing reaches the
buffer before the phase is known, and ``phase_locked_o`` shows it.

Error marking
-------------

Every 65-bit block that takes at least one bit from a failed codeword is
passed on as a lost block (``blk_lost``), including the block that the last
bits of the codeword spill into. It is also an error block (``blk_err``), as
is the block that a new phase completes. The decoder follows the sections
*64B/65B code* and *Failed codewords* of the specification, and the table
lists the cases they leave open.

.. list-table:: Decoder results
   :header-rows: 1

   * - Block
     - Inside a frame
     - Outside a frame
   * - lost (failed codeword or link down)
     - frame ends with ``rx_er``, eight idle bytes, hunt for a start
     - eight idle bytes, hunt for a start
   * - any block but a start while hunting
     - (no frame is open)
     - eight idle bytes
   * - error, bad type parity, reserved kind, new phase
     - eight bytes with ``rx_dv`` and ``rx_er``, frame continues
     - eight bytes of false carrier
   * - data
     - eight data bytes
     - eight bytes of false carrier
   * - start in lane ``k``
     - old frame ends with ``rx_er``, new frame starts
     - frame starts, ``rx_er`` on its bytes if ``bad`` is set
   * - terminate in lane ``k``
     - frame ends, ``rx_er`` on its bytes if ``bad`` is set
     - eight bytes of false carrier
   * - idle
     - frame ends with ``rx_er``
     - eight idle bytes

A codeword released while ``dec_ignore_i`` is high (the link is down) is
treated as failed. Its points also carry a down mark, set from the first
point released with ``dec_ignore_i`` high to the end of the codeword, so a
link that goes down in mid-codeword takes effect at the next point. A block
that takes a bit with the down mark is lost like a block of a failed
codeword, so the client port delivers nothing while the link is down. Lost
blocks count as error blocks. In ``msd2/link_down`` the open frame ended
1.9 µs after the link went down, and in ``msd2/fail_runs`` the frames cut by
a failed codeword left 0.79 to 0.81 µs after its first point.

The lost block marks the group held before it as soon as it is decoded, as an
idle block inside a frame does, so the rule adds no latency. A start in a
block that is not lost ends the hunt and begins a frame, and a start that is
itself lost leaves the decoder hunting.

The decoder holds each group for one block, so that a block can still set
``rx_er`` on the last byte of the frame before it. A start in lane 0 inside a
frame leaves no idle byte between the two frames, so the last byte of the old
frame is replaced by an idle byte and ``rx_er`` is set on the byte before.

Elastic buffer
--------------

Each entry holds one decoded group, a flag that entries were lost before it
and an optional rate command. At 1 Gb/s the client side reads one entry every
64 ns, or every 20.8 rx cycles. The fill follows the codeword schedule, not
the traffic.

.. list-table:: Fill per codeword at 1 Gb/s
   :header-rows: 1

   * - Part
     - rx cycles
     - ENTRIES written
     - Change of fill
   * - points 0 to 416
     - 417
     - 44.9
     - +24.9
   * - points 417 to 493
     - 77
     - 3.6
     - -0.1
   * - gap to the next codeword
     - 494
     - 0
     - -23.8
   * - extra small sub-block gap after the last codeword
     - 160
     - 0
     - -7.7

The fill therefore peaks at the start of the long gap (494 plus 160 cycles)
after the last codeword of a data sub-block, and the long gap drains 31.4
entries. The writer samples its own fill at that point of the schedule and
attaches a rate command to the next entry. The set point is 40 entries with
a dead band of one entry. An error beyond the dead band asks for 8 idle bytes
per entry (at most 15 entries one way and 16 the other), and each command
replaces the one before it. The client inserts idle bytes in any gap and
deletes them only after the gap already has 8 bytes, so a gap is never
shortened below 8 bytes. A 200 ppm offset needs 0.08 entries per data
sub-block.

The writer starts at the first point of a data sub-block, after reset and
after every flush, and the reader starts once its own fill reaches 26
entries. That lands the first long gap on the set point. The same start
follows every new phase. Each entry carries a generation bit, which the
writer flips when the aligner takes a phase while it had none, always at a
block start. The reader stops at the first entry of a new generation, sends
idle bytes once the entries ahead of it are out, and starts again at the
same level. If you move the set
point with ``SET_FILL``, move ``START_FILL`` with it: each entry of start
level adds about 0.45 entries at the first long gap.

Until the writer has written a group that holds a start, it writes the frame
bytes of every group as idle bytes, because a frame in progress lost its start
before the writer began. The decoder marks each group that holds a start, so
a frame that starts in the first group written is delivered whole.

.. list-table:: Elastic buffer levels, 64 entries
   :header-rows: 1

   * - Level
     - Design
     - Measured at +/-200 ppm
   * - fill at the start of the long gap
     - 40, at least 36
     - 38 to 42
   * - floor, at the end of the long gap
     - 8.6
     - 7 to 9
   * - peak
     - 41
     - 42

The measured latency from the first point of a codeword at the decoder
output to the client byte is 222 to 923 rx cycles (0.7 to 2.8 µs).

When the buffer is full the group is dropped and the next entry carries the
loss flag. The reader sets ``rx_er`` on the frame bytes on either side of the
loss. When the buffer runs empty inside a frame the reader sends bytes with
``rx_dv`` and ``rx_er`` until data returns. Each frame marked in one of these
ways counts once in ``ebuf_bad_frame_count_o``. Neither happens at up to
200 ppm, and an assertion fails on an overflow.

With ``CW_PER_SB`` = 1 the line carries 878 Mb/s after 64B/65B, below the
client rate. Light traffic still passes, because an empty buffer between
frames only adds idle bytes, but dense traffic runs the buffer empty inside
frames and those frames are marked bad.

Breaks in block timing
----------------------

``dec_cut_i`` marks a break in the codeword stream (specification, section
*Breaks in block timing*). It comes with the last point of a codeword or alone
between codewords. The mark travels through the detector with the points, and
at the aligner it drops the bits of the partial 65-bit block and clears the
phase and any header phase not yet taken. ``phase_locked_o`` falls, and the
aligner delivers nothing until it takes the next ``phase_valid_i`` at a block
start, after which the first block is dropped as after reset.

The 64B/65B decoder releases the group it holds as soon as the mark arrives.
If a frame is open, the frame's last byte in that group gets ``rx_er`` and a
group of eight idle bytes follows, so the reader ends the frame instead of
sending error bytes until the stream returns. The buffer then runs empty
between frames, and the reader sends idle bytes. The first group after the
next phase starts a new generation, so the reader refills to its start level
before it reads on (see Elastic buffer), and the fill is at the set point at
the first long gap.

``ready_o`` tells the link controller that the unit can deliver. It is high
while the phase is locked and the reader runs on the generation that the
writer is writing. The reader's running flag and generation reach the rx
domain through two ``qph_sync`` stages each. The reader sets its generation
one client cycle before it reports running, so a skew between the two
synchronizers can only hold ``ready_o`` low for a cycle longer. ``ready_o``
falls in the cycle after a phase is taken from scratch and two to three rx
cycles after the reader stops, which includes a client reset.

Resets
------

A reset of the rx side or of the client side alone empties the buffer on both
sides, and both ports stay not ready until both sides are out of reset. The
reader sets ``rx_er`` on one extra byte if the flush cuts a frame and then
sends idle bytes until it starts again. A client reset of the core is
announced two cycles ahead on ``client_stop_i``. The reader then stops taking
entries, ends a frame in progress with one byte that has ``rx_er`` set unless
its last byte already has it, and sends idle bytes. The flush that follows
restarts the writer, which hides the rest of any frame in progress, so the
reader resumes at a frame start. Nothing that was sent is sent again. After an
rx reset the phase must be taken again from the next ``phase_valid_i`` pulse.
Because the writer waits for the first point of a data sub-block once the
buffer is up, data up to one data sub-block after the buffer comes back is not
delivered.

Testbench
---------

``tb_msd2`` feeds the unit from a line model of frames, 64B/65B blocks and
codewords, checks every aligned block against the line and every decoded group
against the 64B/65B decoder of the C model (``qph_dec65_block`` through DPI),
and scores the frames at the GMII port. ``fail_runs`` fails runs of codewords
that cut a long frame, lie between frames and cover several frames, and
checks that each frame with a clean start arrives once, bad exactly when one
of its blocks is lost, that the cut frame leaves within 4 µs of the first
failed point, that the first frame after a run arrives intact, and that no
false carrier appears.

Ports
-----

.. list-table:: Parameters
   :header-rows: 1

   * - Name
     - Default
     - Meaning
   * - ``CW_PER_SB``
     - 8
     - codewords per data sub-block
   * - ``SET_FILL``
     - 40
     - write-side fill at the start of the long gap, in entries
   * - ``START_FILL``
     - 26
     - read-side fill at which the reader starts, in entries

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Domain
     - Meaning
   * - ``clk_rx_i``, ``rst_rx_ni``
     - in
     - 1
     - rx
     - clock and active-low reset
   * - ``clk_client_i``, ``rst_client_ni``
     - in
     - 1
     - client
     - clock and active-low reset
   * - ``client_stop_i``
     - in
     - 1
     - client
     - high from two cycles before ``rst_client_ni`` falls until two cycles
       before it rises
   * - ``dec_valid_i``
     - in
     - 1
     - rx
     - corrected point valid
   * - ``dec_bits_i``
     - in
     - 4
     - rx
     - level-1 bits of the point, first in bit 0
   * - ``dec_first_i``, ``dec_last_i``
     - in
     - 1
     - rx
     - first and last point of a codeword
   * - ``dec_fail_i``
     - in
     - 1
     - rx
     - codeword failed, with the first point
   * - ``dec_ignore_i``
     - in
     - 1
     - rx
     - the link is down, read in every cycle (see Error marking)
   * - ``dec_count_i``
     - in
     - 5
     - rx
     - corrected bits, with the first point
   * - ``dec_tag_i``
     - in
     - ``cw_tag_t``
     - rx
     - codeword tag, with the first point
   * - ``dec_slot_i``
     - in
     - 2
     - rx
     - level-2 buffer slot, with the first point
   * - ``dec_cut_i``
     - in
     - 1
     - rx
     - break in the codeword stream, with a last point or alone
   * - ``l2_rd_en_o``
     - out
     - 1
     - rx
     - level-2 read
   * - ``l2_rd_slot_o``
     - out
     - 2
     - rx
     - slot of the read
   * - ``l2_rd_point_o``
     - out
     - 9
     - rx
     - point index of the read
   * - ``l2_rd_data_i``
     - in
     - ``l2_point_t``
     - rx
     - point, two cycles after the read
   * - ``phase_valid_i``
     - in
     - 1
     - rx
     - header phase valid, one cycle
   * - ``phase65_i``
     - in
     - 7
     - rx
     - 65-bit phase at the first payload bit of the next block
   * - ``gmii_rxd_o``
     - out
     - 8
     - client
     - receive data
   * - ``gmii_rx_dv_o``, ``gmii_rx_er_o``
     - out
     - 1
     - client
     - receive data valid and error
   * - ``phase_locked_o``
     - out
     - 1
     - rx
     - 65-bit phase known
   * - ``ready_o``
     - out
     - 1
     - rx
     - phase known and the reader running from its start level on the
       entries written since (see Breaks in block timing)
   * - ``cw_fail_count_o``
     - out
     - 32
     - rx
     - codewords failed
   * - ``bits_corrected_count_o``
     - out
     - 32
     - rx
     - sum of the corrected-bit counts of codewords that did not fail
   * - ``blk_err_count_o``
     - out
     - 32
     - rx
     - 65-bit blocks decoded as errors: error, bad-parity, reserved-kind and
       failed blocks, and blocks out of place (data or terminate outside a
       frame, start or idle inside one)
   * - ``phase_mismatch_count_o``
     - out
     - 32
     - rx
     - headers whose phase differed from the count
   * - ``ebuf_fill_sample_o``
     - out
     - 7
     - rx
     - write-side fill at the start of the last long gap
   * - ``idle_insert_count_o``, ``idle_delete_count_o``
     - out
     - 32
     - client
     - idle bytes inserted and deleted
   * - ``ebuf_bad_frame_count_o``
     - out
     - 32
     - client
     - frames marked bad by an overflow or an underflow

You read each counter in the domain given in the table. All counters wrap
and are cleared only by the reset of their own domain.
