AXI4-Stream client ports
========================

``qph_axis_top`` is the transceiver for camera and display bridges. It is
``qph_gmii_top`` with the GMII client port replaced by a 64-bit AXI4-Stream
sink and source on ``clk_client_i``. The core is the same ``qph_core``. Two
adapters sit between the streams and the core's byte interface, which takes and
gives one GMII byte per ``clk_client_i`` cycle at 125 MHz:

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``qph_axis_tx_adapter``
     - packets to bytes: preamble, SFD, 12-byte gap, ``tuser`` to ``tx_er``,
       dry-source ends
   * - ``qph_axis_rx_adapter``
     - bytes to packets: preamble strip, packing, ``tuser``, 64-beat buffer,
       truncation under backpressure
   * - ``qph_axis_pkg``
     - beat type, states and constants of both adapters

Both adapters run on ``clk_client_i`` and are reset from ``rst_client_n_i``
through ``qph_reset_sync`` instances of ``qph_axis_top`` (see Resets). The design file list is
``rtl/qph_axis_top.f``.

Stream format
-------------

A beat carries up to eight bytes. Lane 0 (``tdata[7:0]``) is the first byte on
the line. ``tkeep`` must be contiguous from lane 0 and must not be zero, and only
the last beat of a packet (``tlast``) may be partial. A packet holds the bytes
that follow the SFD on the line, destination address first, with no preamble
and no SFD. Its length is not limited in either direction.

``tuser`` is one bit. On the sink it may be set on any beat and marks the packet
bad. On the source it is set only on the last beat, when the packet is bad.

Ports
-----

The clocks, resets, line and management ports are those of ``qph_gmii_top``.

.. list-table:: Client ports of ``qph_axis_top``
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Meaning
   * - ``s_axis_tdata_i``
     - in
     - 64
     - packet bytes to the line, lane 0 first
   * - ``s_axis_tkeep_i``
     - in
     - 8
     - byte enables, contiguous from lane 0
   * - ``s_axis_tlast_i``
     - in
     - 1
     - last beat of the packet
   * - ``s_axis_tuser_i``
     - in
     - 1
     - packet bad, on any beat
   * - ``s_axis_tvalid_i``, ``s_axis_tready_o``
     - in, out
     - 1
     - handshake
   * - ``m_axis_tdata_o``
     - out
     - 64
     - packet bytes from the line, lane 0 first
   * - ``m_axis_tkeep_o``
     - out
     - 8
     - byte enables, contiguous from lane 0
   * - ``m_axis_tlast_o``
     - out
     - 1
     - last beat of the packet
   * - ``m_axis_tuser_o``
     - out
     - 1
     - packet bad, on the last beat only
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``
     - out, in
     - 1
     - handshake
   * - ``tx_packet_dry_o``
     - out
     - 1
     - pulse: a packet was ended because the source ran dry
   * - ``rx_packet_cut_o``
     - out
     - 1
     - pulse: a packet was truncated because the receive buffer filled
   * - ``rx_packet_drop_o``
     - out
     - 1
     - pulse: a frame was dropped whole because the receive buffer was full
   * - ``rx_frame_empty_o``
     - out
     - 1
     - pulse: a frame ended before any packet byte and was not delivered

The four status pulses are one ``clk_client_i`` cycle long and at most one of
the three receive pulses is high in a cycle. The management unit counts them
(``STAT_TX_PACKET_DRY``, ``STAT_RX_PACKET_CUT``, ``STAT_RX_DROPPED`` and
``STAT_RX_FRAME_EMPTY`` in :doc:`interface`).

Transmit adapter
----------------

Accepted beats go into a buffer of four beats (parameter ``BEATS``) held in
flops. ``s_axis_tready_o`` is high when the adapter is out of reset, the line is
ready and the buffer has room, and it does not depend on ``s_axis_tvalid_i``.
The line is ready (``line_ready_i``, from ``client_tx_ready_o`` of the core)
while the transmitter of the core is out of reset and the link is up. The byte path
reads the buffer one byte a cycle, so over a long packet the sink takes one
beat in eight cycles.

A frame starts when the first beat of a packet is in the buffer and at least
12 idle bytes have passed since the last frame. The adapter sends seven bytes of
0x55 and the SFD 0xD5 with ``gmii_tx_en`` high, then the packet bytes, and then
drops ``gmii_tx_en`` for at least 12 cycles. A source that keeps the buffer
supplied therefore gets frames back to back with 12-byte gaps, which is the full
line rate.

Every byte of a beat that has ``tuser`` set is sent with ``gmii_tx_er``. The
core sends the frame with its data unchanged and sets ``bad`` on the block that
ends it, and on its start block when such a byte lies in the start's group, so
the frame reaches the far end with ``rx_er``.

Dry source
~~~~~~~~~~

The adapter cannot stall the byte path inside a frame. If the byte path needs
the next beat of an open packet and the buffer is empty, the source has run dry.
The adapter then sends one byte 0x00 with ``gmii_tx_en`` and ``gmii_tx_er`` as
the last byte of the frame, pulses ``tx_packet_dry_o`` in the same cycle, and
starts the 12-byte gap. The beats of the packet that arrive later are accepted
and discarded up to and including the one with ``tlast``. A dry end always falls
on a beat boundary, so the frame carries a whole number of beats and then the
error byte.

A source that keeps ``tvalid`` low for at most 7 cycles between two beats of a
packet never runs dry. A pause of 64 cycles or more inside a packet always ends
it, because the buffer, the rest of a gap and the preamble cover at most 52
cycles.

Receive adapter
---------------

The bytes from the core are registered once and parsed per frame, a frame being
a run of cycles with ``gmii_rx_dv`` high. Bytes before the first 0xD5 are the
preamble and are dropped. A preamble byte other than 0x55, or any byte of the
frame with ``gmii_rx_er``, makes the packet bad. A frame that ends before the
SFD or right after it carries no packet byte, is not delivered, and pulses
``rx_frame_empty_o``. ``gmii_rx_er`` with ``gmii_rx_dv`` low (false carrier) is
ignored. After a reset the adapter waits for ``gmii_rx_dv`` low before it takes
a frame, so it never delivers the tail of a frame that it did not see start.

The packet bytes are packed lane 0 first. A full beat is held until the next
byte arrives, because only then is it known not to be the last. The last beat is
complete when ``gmii_rx_dv`` falls, and it carries ``tuser`` if the packet is
bad or was cut.

Buffer and truncation
~~~~~~~~~~~~~~~~~~~~~

Complete beats are written to a buffer of 64 beats (parameter ``BEATS``, a power
of two of at least 4) in ``qph_ram_1r1w``, 64 words of 74 bits. A two-beat
output register behind the RAM reads ahead, so ``m_axis_tvalid_o`` and the
payload come from flops and the source can deliver one beat a cycle. The
adapter holds at most 66 beats.

The GMII side cannot be stalled, so the buffer only covers the time in which
the sink does not take beats. A bridge normally takes beats much faster than
the line brings them (one beat in eight cycles at most), and 64 beats cover a
stall of 512 byte times (4.1 µs) even with frames back to back. A buffer for a
whole 1,522-byte frame (191 beats) would only lengthen the stall that is
survived, and a longer stall still has to end in truncation. You can raise
``BEATS`` if your sink stalls longer.

The write rule keeps the last entry free for the end of a packet:

* a beat that is not the last of its frame is written only while at least two
  entries are free,
* the last beat of a frame is written while at least one entry is free, which is
  always the case for a packet that is already open in the buffer,
* a beat that is not the last and finds exactly one free entry is written as the
  last beat of the packet with ``tuser`` set, ``rx_packet_cut_o`` pulses, and the
  rest of the frame is discarded,
* a first beat that finds the buffer full is not written, the whole frame is
  discarded, and ``rx_packet_drop_o`` pulses.

A delivered packet is therefore either the whole frame, or a whole number of
beats from its start with ``tuser`` set. Frames after a cut or a drop are taken
again as soon as there is room for their first beat.

Resets
------

Both adapters are reset from ``rst_client_n_i`` alone, through a four-stage
synchronizer of their own that matches the client reset of the core. That reset
takes hold four client edges after ``rst_client_n_i`` falls, so that the core
can end a frame in flight with an error code. The software reset
(``CONTROL.SW_RESET``) does not reset the adapters. The stream ports follow
``rst_client_n_i`` itself. From the moment it falls, ``s_axis_tready_o`` and
``m_axis_tvalid_o`` are low, and they stay low until the adapters are out of
reset. A stream partner that shares ``rst_client_n_i`` as its ``ARESETn`` may
therefore drop ``tvalid`` and its open packet as soon as the reset falls, as
the AXI4-Stream protocol allows. While the adapters are in reset both buffers
are empty and ``gmii_tx_en`` is low.

``s_axis_tready_o`` rises no earlier than the second cycle after the reset
ends, and only once the line is ready, so a beat offered in the first cycle is
taken when ``tready`` rises. After a reset of the client domain alone the core
needs a few more cycles to see link up again through its synchronizer.
Packets in flight at the reset are lost on both sides, and the core ends a
frame on the line with an error code, as the specification describes for
``rst_client_n_i``. An open packet that the transmit adapter can no longer
complete ends dry with an error byte.

While the tx domain is in reset or the link is down, ``s_axis_tready_o`` stays
low and the beats wait at the source. Line ready falls at the second rising
edge of ``clk_client_i`` after ``rst_tx_n_i`` falls, and up to three client
cycles after a software reset or the loss of the link. All three reach the
client domain through synchronizers, so that ``tready`` and the buffer of the
adapter, which the tx reset does not clear, change only on clock edges. Beats
taken at the first two edges after ``rst_tx_n_i`` falls wait in the buffer. A
beat offered while the line is not ready is taken in the first cycle in which
the line is ready again, if the buffer has room.

Nothing leaves the adapter toward a core that is in reset or down. While line
ready is low the adapter starts no frame, and the beats already in its buffer
wait there. If line ready falls inside a frame, the frame ends in the next
client cycle with one error byte (``gmii_tx_en`` and ``gmii_tx_er``), which
pulses ``tx_packet_dry_o`` as a dry end does, and the rest of the packet is
discarded up to and including the beat with ``tlast``. The beats that are
still to come are taken from ``s_axis`` once ``tready`` rises again and are
discarded, and ``STAT_TX_PACKET_DRY`` counts the packet once. The frame
therefore reaches the partner marked bad or not at all, never cut short
without an error. This holds whether the frame is in its preamble, its first
beat or its last beat (``axis/line_cut``).

The software reset resets the datapaths of the core but neither adapter nor
stream port. The core ends a frame open at its receive port with an error byte
before its client datapath enters reset, so a packet open on ``m_axis`` ends
with ``tlast`` and ``tuser``. A packet open on ``s_axis`` ends with an error
byte once line ready falls, as described above.

Assertions
----------

Each adapter checks its stream port with concurrent assertions:

.. list-table::
   :header-rows: 1

   * - Port
     - Property
   * - sink
     - ``tvalid`` stays high until ``tready``, the payload is stable while
       stalled, ``tkeep`` is contiguous from lane 0 and not zero, only the last
       beat is partial, ``tready`` is low in reset and while the line is not
       ready. The first four are off while ``rst_client_n_i`` is low.
   * - source
     - the same four stream rules for ``m_axis``, ``tuser`` only with ``tlast``,
       ``tvalid`` low in reset, payload known while valid
   * - buffers
     - no overflow, no read of an empty RAM, no open packet with the RAM full,
       no drop of an open packet, output register never overrun, no dry end
       inside a beat

Verification
------------

The testbench ``tb_axis`` in ``dv/tb/axis`` runs the two adapters back to back.
The bytes of the transmit adapter pass a checker and a byte loop before they
reach the receive adapter. You build and run it with::

   make BUILD=build_axis build_axis/axis/Vtb
   python3 dv/run_tests.py --build build_axis --jobs 2 axis

The source sends random packets (60 to 1,522 bytes, and 1 to 59 bytes in some
cases) with random ``tuser`` beats, ``tvalid`` gaps and long pauses. The sink
drives ``tready`` at random and adds long stalls. The checks are:

* the transmit checker: seven bytes of 0x55 and the SFD, at least 12 idle bytes
  between frames (exactly 12 where the source keeps up), every byte equal to the
  packet, ``tx_er`` exactly on the beats with ``tuser``, and for a dry end the
  error byte 0x00 with ``tx_er`` after a whole number of beats that equals the
  bytes accepted when the adapter had to decide. A paused packet must end dry
  exactly at its pause, and with gaps of at most 7 cycles no other packet may.
  The error byte of a line cut is checked for its place and ``tx_er`` only,
  because its value is not specified,
* the byte loop: optional ``rx_er`` and preamble errors, false carrier, frames
  without packet bytes, and gaps down to one byte,
* the sink: the stream rules, every packet in order, intact or with ``tuser``
  exactly when the frame had an error or was cut, a cut packet a whole-beat
  prefix of the frame, and each status pulse tied to its frame. A packet that
  ended dry at a pause, in a frame that the loop left alone and the buffer did
  not cut, must be the bytes that the source sent before the pause and then
  0x00, with ``tuser``,
* the buffer: the beats held, counted from the frames and the deliveries, at
  most 68, and from 63 to 66 at every cut or drop. The adapter holds at most 66,
  but a frame of 9 to 16 packet bytes is counted with both its beats until its
  drop pulse arrives.

Each case ends with the number of dry ends whose error byte was checked by the
transmit checker and at the sink. A case with a minimum of dry ends
(``dry_source``) fails if either number is below the dry ends it saw.

The testbench resets the adapters as ``qph_axis_top`` does. The adapter reset
falls on the fourth edge after the client reset request and rises four edges
after the request ends, and the port reset falls with the request.

.. list-table:: Cases
   :header-rows: 1

   * - Case
     - Traffic
     - Result
   * - ``line_rate``
     - 300 packets back to back, ``tready`` high
     - all intact, every gap 12 bytes
   * - ``small_packets``
     - 2,000 packets of 1 to 64 bytes, gaps up to 7 cycles, ``tready`` 60 %
     - all intact, no dry end
   * - ``random_mix``
     - 600 packets of 1 to 1,522 bytes, ``tuser`` on 20 %
     - 477 intact, 123 with ``tuser``, all as sent
   * - ``dry_source``
     - 400 packets, a pause of 64 to 128 cycles in 25 %
     - 104 dry ends, exactly the packets with a pause
   * - ``backpressure``
     - 600 packets, stalls of 500 to 3,000 cycles
     - 82 cuts and 167 drops, at most 68 beats counted
   * - ``loop_errors``
     - 500 packets with loop errors, false carrier and 50 frames without
       packet bytes, gaps of 1 to 12 bytes
     - 119 packets with ``tuser``, 50 empty frames
   * - ``client_reset``
     - four client resets in the middle of a packet, transfer offered in the
       first cycle after each
     - 396 intact, 4 lost to the resets
   * - ``client_reset_held``
     - as above with ``tvalid`` held through the reset
     - 396 intact, 4 lost to the resets
   * - ``line_ready``
     - 500 packets, the line not ready for 40 to 200 cycles 25 times between
       packets, a beat offered throughout
     - ``tready`` low whenever the line is not ready, the waiting beat taken in
       the first ready cycle each time, all packets as sent
   * - ``top_reset``, ``top_reset_seed2`` to ``top_reset_seed5``
     - two ``qph_axis_top`` instances (``CW_PER_SB`` = 1) from reset for
       36,000 tx cycles, one beat offered throughout, each case with its own
       random initial state
     - outputs equal, reset values as above, S1 on the DAC, ``tready`` low
       and the beat not taken because the link never comes up

Verilator simulates two states, so ``top_reset`` shows known outputs by running
two instances with different random initial values and the same inputs: any
output that depended on an uninitialized flop would differ between them. All
four resets fall together before the first clock edge, which puts every domain
in reset except the client domain, whose reset arrives on the fourth client
edge. Assertions and comparisons therefore start at the seventh client edge.
With assertions on from the second edge, 5 of 10 seeds failed, which is the
power-up failure of the top-level cases.
