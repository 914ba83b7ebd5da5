Common wrappers
===============

The clock-domain crossings and memories in ``rtl/common`` are used by every
other unit. All of them include ``qph_assert.svh``. Resets are active low,
asserted asynchronously and released synchronously (through
``qph_reset_sync``) unless a table says otherwise.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Function
   * - ``qph_reset_sync``
     - reset synchronizer: asynchronous or synchronous assertion, synchronous
       release, software reset
   * - ``qph_sync``
     - multi-flop single-bit synchronizer
   * - ``qph_cdc_handshake``
     - multi-bit word from one domain to another, req/ack toggle handshake,
       sent again whenever either side has been reset
   * - ``qph_async_fifo``
     - dual-clock FIFO, Gray pointers, storage in flops, flushed by a reset of
       either side
   * - ``qph_cdc_link``
     - one side of the reset rendezvous used inside the two crossings above
   * - ``qph_ram_1p``
     - single-port RAM model
   * - ``qph_ram_1r1w``
     - one-read one-write RAM model

Assertions and names
--------------------

``qph_assert.svh`` gives every module its concurrent assertions:
``QPH_ASSERT`` (a property), ``QPH_ASSERT_NEVER`` (an expression that must
never hold), ``QPH_ASSERT_KNOWN`` (no X or Z) and ``QPH_COVER``. Each takes a
label, the clock, the active-low reset that disables it and the expression.
Assertion labels are ``a_<name>`` and cover labels ``c_<name>`` in lower case
with underscores, and localparams are in upper case with underscores
(``TX_DATA_LEAD``). Synthesis defines ``SYNTHESIS``, which empties the macros.

qph_reset_sync
--------------

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``STAGES``
     - 2
     - flops in the chain, at least 2
   * - ``SYNC_ASSERT``
     - 0
     - 0: ``rst_ni`` asserts ``rst_no`` at once; 1: both edges of ``rst_ni``
       pass through the flops

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``clk_i``
     - in
     - clock of the domain
   * - ``rst_ni``
     - in
     - reset request, asynchronous, active low
   * - ``arst_ni``
     - in
     - asynchronous clear, active low, asserts ``rst_no`` at once in either
       mode and is released like ``rst_ni``
   * - ``sw_rst_i``
     - in
     - software reset, synchronous to ``clk_i``, active high, ORed in
   * - ``rst_no``
     - out
     - reset of the domain, active low

.. list-table:: Timing (edges are rising edges of ``clk_i``)
   :header-rows: 1

   * - Event
     - ``SYNC_ASSERT = 0``
     - ``SYNC_ASSERT = 1``
   * - ``rst_ni`` falls
     - ``rst_no`` low at once
     - ``rst_no`` low from the ``STAGES``-th edge that samples ``rst_ni``
       low; changes only at edges. A low pulse that spans no edge is not seen.
   * - ``rst_ni`` rises
     - ``rst_no`` high from the ``STAGES``-th edge after
     - same
   * - ``sw_rst_i`` high at an edge
     - ``rst_no`` low from that edge
     - same
   * - ``sw_rst_i`` falls
     - ``rst_no`` high from the ``STAGES``-th edge after the last edge that
       sampled it high
     - same
   * - ``arst_ni`` falls
     - ``rst_no`` low at once
     - same
   * - power-up
     - ``rst_no`` low as soon as ``rst_ni`` or ``arst_ni`` is low
     - ``rst_no`` low as soon as ``arst_ni`` is low, otherwise valid after
       ``STAGES`` edges with ``rst_ni`` low

Use ``SYNC_ASSERT = 1`` for a domain whose reset must not cut a clock cycle in
two while logic on the same clock keeps running, such as the tx datapath next
to the management registers. Its flops keep their initial values until
``STAGES`` edges have passed with ``rst_ni`` low, unless ``arst_ni`` clears
them. ``qph_core`` clears the tx request chain this way while ``rst_tx_n_i``
and ``rst_mgmt_n_i`` are both low, but not the client chains, because a reset
of every input under traffic must still let the GMII receive port mark the
frame that it cuts. Tie ``arst_ni`` high where ``rst_ni`` alone is enough.

qph_sync
--------

.. list-table:: Parameters and ports
   :header-rows: 1

   * - Name
     - Kind
     - Meaning
   * - ``STAGES``
     - parameter, 2
     - flops in the chain, at least 2
   * - ``RESET_VALUE``
     - parameter, 0
     - value of every flop, and so of ``q_o``, in reset
   * - ``clk_i``, ``rst_ni``
     - in
     - destination clock and reset
   * - ``d_i``
     - in
     - level from another domain, driven straight from a flop
   * - ``q_o``
     - out
     - ``d_i`` after ``STAGES`` edges (``STAGES + 1`` when the change falls
       close to an edge)

A multi-bit value may cross through one ``qph_sync`` per bit only if at most
one bit changes at a time (Gray code). Simulation with the define
``QPH_SIM_CDC_JITTER=<time>`` takes an input that changed less than that time
before an edge at its old value at random, which models the extra cycle; the
``dv/tb/common`` testbench builds with it.

qph_cdc_handshake
-----------------

Carries a word that changes rarely (configuration, header fields, counter
snapshots, coefficient sets) from a source domain to a destination domain.
The source holds the word in a register while a request toggle crosses; the
destination loads all bits in one cycle and toggles its acknowledge back.

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``WIDTH``
     - 32
     - word width, up to about 2000 bits
   * - ``RESET_VALUE``
     - 0
     - destination word in reset, ``logic [WIDTH-1:0]``
   * - ``AUTO_SEND``
     - 1
     - send whenever ``src_data_i`` differs from the last word sent
   * - ``STAGES``
     - 2
     - synchronizer stages

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``clk_src_i``, ``rst_src_ni``
     - in
     - source clock and reset
   * - ``src_data_i``
     - in
     - word to send, ``[WIDTH-1:0]``; sampled when a transfer starts
   * - ``src_send_i``
     - in
     - send ``src_data_i``; when busy, the request is held and the word is
       sampled when the transfer starts
   * - ``src_busy_o``
     - out
     - a transfer is in flight or pending, or the crossing is down
   * - ``clk_dst_i``, ``rst_dst_ni``
     - in
     - destination clock and reset
   * - ``dst_data_o``
     - out
     - destination word, ``[WIDTH-1:0]``, from a register, all bits change
       together
   * - ``dst_updated_o``
     - out
     - one-cycle pulse in the first cycle ``dst_data_o`` shows a new transfer

A transfer starts in a cycle with ``src_busy_o`` low and a send condition
(``src_send_i``, a changed word with ``AUTO_SEND``, or a pending send). The
destination loads the word ``STAGES + 1`` to ``STAGES + 2`` destination cycles
after the request leaves the source, with ``dst_updated_o`` high in the first
cycle the new word shows; ``src_busy_o`` falls again ``STAGES`` to ``STAGES + 1`` source cycles
after the load. With
``AUTO_SEND`` a word that keeps changing is sampled once per round trip, so
the destination sees the latest word, not every one.

.. list-table:: Reset behaviour
   :header-rows: 1

   * - Event
     - Source side
     - Destination side
   * - destination reset
     - busy until the destination is back, then sends its current word
     - ``dst_data_o = RESET_VALUE`` until that word arrives
   * - source reset
     - busy; sends its current word once both sides are back
     - keeps its word, then loads the word sent again
   * - both, any order or overlap
     - as above; no deadlock, no word torn or older than the last loaded
     - as above

qph_async_fifo
--------------

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``DEPTH``
     - 32
     - entries, a power of two, at least 4 (32 and 64 are used)
   * - ``WIDTH``
     - 8
     - entry width
   * - ``STAGES``
     - 2
     - synchronizer stages
   * - ``RELEASE``
     - 0
     - 1 adds the release pointer and ``wr_unreleased_o`` (the client FIFO
       of the PCS)

.. list-table:: Ports (``FW = $clog2(DEPTH) + 1``)
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``clk_wr_i``, ``rst_wr_ni``
     - in
     - write clock and reset
   * - ``wr_valid_i``
     - in
     - a word is offered; it is written in a cycle with ``wr_ready_o`` high
   * - ``wr_ready_o``
     - out
     - both sides up and not full
   * - ``wr_data_i``
     - in
     - ``[WIDTH-1:0]``
   * - ``wr_fill_o``
     - out
     - ``[FW-1:0]``, words written and not yet seen read (at least the true
       fill); ``DEPTH`` while down
   * - ``wr_unreleased_o``
     - out
     - ``[FW-1:0]``, words written and not yet seen released, up to
       ``DEPTH`` + 2 because the reader can hold a read word; ``DEPTH`` while
       down. Equals ``wr_fill_o`` with ``RELEASE`` 0
   * - ``wr_flushed_o``
     - out
     - one-cycle pulse: the write side went down after being up
   * - ``clk_rd_i``, ``rst_rd_ni``
     - in
     - read clock and reset
   * - ``rd_valid_o``
     - out
     - both sides up and not empty
   * - ``rd_ready_i``
     - in
     - the word on ``rd_data_o`` is taken in a cycle with ``rd_valid_o`` high
   * - ``rd_data_o``
     - out
     - ``[WIDTH-1:0]``, oldest word, valid with ``rd_valid_o``
   * - ``rd_fill_o``
     - out
     - ``[FW-1:0]``, words seen written and not yet read (at most the true
       fill); 0 while down
   * - ``rd_release_i``
     - in
     - the reader is done with the oldest read word not yet released, at most
       one per cycle and never more than it has read; ignored with
       ``RELEASE`` 0
   * - ``rd_flushed_o``
     - out
     - one-cycle pulse: the read side went down after being up

Each side takes one word per cycle. A written word is visible to the reader
``STAGES`` to ``STAGES + 1`` read cycles later; a read frees its entry for the
writer ``STAGES`` to ``STAGES + 1`` write cycles later. A release reaches
``wr_unreleased_o`` with the same delay, through a third Gray-coded pointer
that is cleared with the read pointer.

.. list-table:: Reset behaviour
   :header-rows: 1

   * - Event
     - Write side
     - Read side
   * - own reset asserted
     - not ready at once; no ``wr_flushed_o``
     - not valid at once; no ``rd_flushed_o``
   * - other side's reset asserted
     - not ready within ``STAGES + 1`` write cycles; ``wr_flushed_o`` pulse
     - not valid within ``STAGES + 1`` read cycles; ``rd_flushed_o`` pulse
   * - after either reset
     - the FIFO is empty on both sides. Both ports stay not ready until both
       sides are out of reset and both have cleared their pointers (about
       three synchronizer round trips, some 25 to 120 ns for 325 MHz against
       125 MHz), including the first cycle after a reset ends
     - no word written before the flush is delivered, and no word is
       delivered twice

The flushed pulses let a client close a frame that the flush cut, for
example with an error. A word accepted by the writer before its side saw the
flush is lost with the flush.

qph_cdc_link
------------

The reset rendezvous of the two crossings above; it is not meant for direct
use. Each side walks ``RESET`` (00), ``ARMED`` (01), ``READY`` (11), a step
only once the peer has echoed the current state back, and is up when it is
``READY``, sees the peer ``READY`` and sees the peer seeing it ``READY``. A
reset of either side takes both sides down. Registers that cross between the
domains (pointers, toggles, the handshake word) have no asynchronous reset:
they are held while a side is in ``RESET`` and cleared only while ``clr_o``
says the peer is known to be down, so a side's own reset never changes a value
that a peer still up could sample.

.. list-table:: Ports (one instance per side, wired crosswise)
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``STAGES``
     - parameter, 2
     - synchronizer stages
   * - ``clk_i``, ``rst_ni``
     - in
     - clock and reset of this side
   * - ``peer_state_i``, ``peer_seen_i``
     - in
     - the peer's ``state_o`` and ``seen_o``
   * - ``state_o``, ``seen_o``
     - out
     - this side's state, and its synchronized copy of the peer's state
   * - ``up_o``
     - out
     - both sides up
   * - ``clr_o``
     - out
     - clear crossing registers and local state

qph_ram_1p
----------

.. list-table:: Parameters and ports
   :header-rows: 1

   * - Name
     - Kind
     - Meaning
   * - ``DEPTH``, ``WIDTH``
     - parameters, 256, 32
     - words and word width; ``DEPTH`` at least 2, need not be a power of two
   * - ``clk_i``
     - in
     - clock
   * - ``en_i``
     - in
     - access in this cycle
   * - ``we_i``
     - in
     - with ``en_i``: write ``wdata_i``; otherwise read
   * - ``addr_i``
     - in
     - ``[$clog2(DEPTH)-1:0]``, below ``DEPTH``
   * - ``wdata_i``
     - in
     - ``[WIDTH-1:0]``
   * - ``rdata_o``
     - out
     - ``[WIDTH-1:0]``, word read, from the cycle after the read; held until
       the next read (also through writes)

qph_ram_1r1w
------------

.. list-table:: Parameters and ports
   :header-rows: 1

   * - Name
     - Kind
     - Meaning
   * - ``DEPTH``, ``WIDTH``
     - parameters, 256, 32
     - words and word width; ``DEPTH`` at least 2
   * - ``clk_i``
     - in
     - clock of both ports
   * - ``rd_en_i``, ``rd_addr_i``
     - in
     - read request and address
   * - ``rd_data_o``
     - out
     - ``[WIDTH-1:0]``, word read, from the cycle after the read; held until
       the next read
   * - ``wr_en_i``, ``wr_addr_i``, ``wr_data_i``
     - in
     - write request, address and word

A read of the address written in the same cycle returns the old word.

Both RAMs are plain arrays with one cycle of read latency and no reset of the
contents or of the read register (read data is undefined until the first
read). Arrays over 4,096 bits are mapped to the PDK's fakeram macros at
layout: the layout flow replaces these files with wrappers of the same name
and ports, so users must not rely on anything beyond the behaviour above.
