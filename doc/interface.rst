Ports and registers
===================

Quince-PHY is controlled over a Clause 22 MDIO port. The management unit
``qph_mgmt`` holds the register file, the coefficient shadows and the counter
view. It runs on ``clk_tx_i`` and has a reset of its own, ``rst_mgmt_n_i``, so
that a reset of a datapath domain never changes a register. Settings reach the
rx domain through a configuration handshake that sends its word again whenever
the rx domain leaves reset. Status and counters of the rx and client domains
come back as snapshots through handshakes of the same kind, and those of the tx
domain are read directly.

Top-level ports
---------------

Two tops ship. ``qph_gmii_top`` (variant A) has a GMII client port and
``qph_axis_top`` (variant B) has 64-bit AXI4-Stream sink and source ports. They
differ only at the client end, and the line format is the same, so a variant A
instance links with a variant B instance. Both take the parameters
``CW_PER_SB`` (codewords per data sub-block, 8 in every shipped file list) and
``PHY_ID`` (the value of Clause 22 registers 2 and 3).

.. list-table:: Ports of both tops
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Domain
     - Meaning
   * - ``clk_tx_i``
     - in
     - tx
     - 325 MHz transmit clock from the local reference. Also clocks management.
   * - ``clk_rx_i``
     - in
     - rx
     - 325 MHz receive clock from the fractional-N PLL steered by ``pll_freq_o``
   * - ``clk_client_i``
     - in
     - client
     - 125 MHz client clock
   * - ``rst_tx_n_i``, ``rst_rx_n_i``, ``rst_client_n_i``
     - in
     - async
     - Active-low reset of each datapath domain, asserted asynchronously.
       Release is synchronized, and the tx and client resets are also asserted
       on a clock edge.
   * - ``rst_mgmt_n_i``
     - in
     - async
     - Active-low reset of the registers and the MDIO interface
   * - ``dac_o[8:0]``
     - out
     - tx
     - DAC word, two's complement in units of 1/16 symbol, one per cycle. 0 while
       the tx domain is in reset.
   * - ``adc_i[8:0]``
     - in
     - rx
     - ADC word, two's complement, sampled at every rising edge of ``clk_rx_i``
   * - ``pga_gain_o[7:0]``
     - out
     - rx
     - PGA gain word, 0.25 dB a step, 128 is 0 dB
   * - ``pll_freq_o[23:0]``
     - out
     - rx
     - Signed PLL frequency word. The receive clock is
       ``(1 + pll_freq_o * 2^-32)`` times nominal.
   * - ``mdc_i``, ``mdio_i``
     - in
     - async
     - Clause 22 management clock and data in, sampled in ``clk_tx_i``
   * - ``mdio_o``, ``mdio_oe_o``
     - out
     - tx
     - Management data out and its output enable
   * - ``phy_addr_i[4:0]``
     - in
     - static
     - PHY address strap

.. list-table:: Client ports of ``qph_gmii_top``
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Domain
     - Meaning
   * - ``gmii_txd_i[7:0]``, ``gmii_tx_en_i``, ``gmii_tx_er_i``
     - in
     - client
     - GMII transmit byte, enable and error, one byte per cycle. Frames start
       with the preamble and SFD. Frames are discarded and counted while the
       link is not up.
   * - ``gmii_rxd_o[7:0]``, ``gmii_rx_dv_o``, ``gmii_rx_er_o``
     - out
     - client
     - GMII receive byte, data valid and error. A frame that overlaps a failed
       codeword or an elastic-buffer fault has ``rx_er`` on at least one byte.

.. list-table:: Client ports of ``qph_axis_top``
   :header-rows: 1
   :widths: 22 8 12 58

   * - Port
     - Dir
     - Domain
     - Meaning
   * - ``s_axis_tdata_i[63:0]``, ``s_axis_tkeep_i[7:0]``, ``s_axis_tlast_i``,
       ``s_axis_tuser_i``, ``s_axis_tvalid_i``, ``s_axis_tready_o``
     - in/out
     - client
     - AXI4-Stream sink of packets without preamble. Lane 0 is sent first.
       ``tuser`` on any beat marks the packet bad. ``tready`` is low while the
       client domain is in reset, while the tx domain is in reset
       (``CONTROL.SW_RESET`` included) and while the link is not up.
   * - ``m_axis_tdata_o[63:0]``, ``m_axis_tkeep_o[7:0]``, ``m_axis_tlast_o``,
       ``m_axis_tuser_o``, ``m_axis_tvalid_o``, ``m_axis_tready_i``
     - out/in
     - client
     - AXI4-Stream source. ``tuser`` on the last beat marks a packet received
       with an error or truncated because ``tready`` stayed low until the buffer
       filled.
   * - ``tx_packet_dry_o``, ``rx_packet_cut_o``, ``rx_packet_drop_o``,
       ``rx_frame_empty_o``
     - out
     - client
     - One-cycle status pulses, also counted in the statistics. The adapters
       are described in :doc:`axis`.

MDIO
----

The port takes IEEE 802.3 Clause 22 frames: a preamble of 32 ones, the start
``01``, the operation (``10`` read, ``01`` write), a 5-bit PHY address, a 5-bit
register address, two turnaround bits and 16 data bits, most significant bit
first. Frames without the full preamble are ignored, so preamble suppression
is not supported. A frame is answered only when its PHY address equals the
``phy_addr_i`` strap. Frames for any other address, 0 included, have no effect
and the line is never driven for them.

MDC is not used as a clock. MDC and MDIO are sampled in ``clk_tx_i`` through
synchronizers, and each rising edge of MDC is found in the samples. MDC may run
at up to 12.5 MHz with high and low phases of at least 30 ns. The station must
hold MDIO stable for 10 ns before and after each MDC rising edge, as Clause 22
requires. In a read the PHY drives the second turnaround bit low and then the
16 data bits. Each bit changes 2 to 4 ``clk_tx_i`` cycles (7 to 13 ns) after an
MDC rising edge, and the line is released after the rising edge that takes the
last data bit. A read takes the register value a few ``clk_tx_i`` cycles after
the MDC rising edge that ends the register address.

Register map
------------

Clause 22 registers 0 to 3 are the standard control, status and identifier
registers. Three vendor-specific registers (16 to 18) give access to an
extended map with a 16-bit address. You write the extended address to
``IND_ADDR`` and then read or write the register through one of two windows.
``IND_DATA`` leaves ``IND_ADDR`` unchanged, and ``IND_DATA_INC`` adds one to it
after every read or write, wrapping from 0xFFFF to 0x0000. To load the 16 FFE
taps, for example, you write 0x0100 to ``IND_ADDR`` and then write the taps to
``IND_DATA_INC``, tap 0 first.

Addresses that are not listed read 0 and ignore writes, and bits without a field
read 0. Every register is 16 bits wide. The access types are:

.. list-table:: Access types
   :header-rows: 1
   :widths: 10 90

   * - Access
     - Behaviour
   * - rw
     - Read and write.
   * - ro
     - Read only. Writes are ignored.
   * - sc
     - Self-clearing. Writing 1 starts the action, writing 0 has no effect, and
       the bit reads 1 while the action runs.
   * - cmd
     - Command. Writing 1 performs it, writing 0 has no effect, and the bit reads 0.
   * - ll
     - Read only and latching low (see ``STATUS.LINK``).
   * - win
     - Window onto the extended register at ``IND_ADDR``. A read returns that
       register, so a window reads ``MODE`` (0x0400) after a reset. The reset
       column of a window names that register instead of giving a number.

The map is kept in ``sw/qph_regs.csv``. ``sw/gen_regs.py`` writes the C header
``sw/qph_regs.h`` (addresses, reset values, and a mask and shift for every
field) and the address package ``rtl/mgmt/qph_regs_pkg.sv`` from it, and
``make lint`` fails when either file differs from what the table gives. A
reset value that differs at ``CW_PER_SB`` = 1 follows the full-size value
after a slash in the table, and the header gives the register's reset at that
size as ``..._RESET_SHORT``. For a window the generator takes the reset value
of the register it names, after checking that this register lies at the reset
address of ``IND_ADDR``, so ``QPH_C22_IND_DATA_RESET`` is what the first read
returns.

Clause 22 registers
~~~~~~~~~~~~~~~~~~~

The control and status bits that Clause 22 defines for other PHY types read as
fixed values, and writes to them are ignored. ``SPEED_MSB`` and ``SPEED_LSB``
read 1000 Mb/s and ``DUPLEX`` reads full duplex. The identifier comes from the
``PHY_ID`` parameter of ``qph_mgmt``, which is 0 unless the top sets it.

.. list-table:: Clause 22 registers
   :header-rows: 1
   :widths: 12 20 6 20 6 8 40

   * - Address
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0
     - ``CONTROL``
     - 15
     - ``SW_RESET``
     - sc
     - 0
     - Resets the tx and rx and client datapaths but no register. Reads 1 while the reset request is held
   * -
     -
     - 14
     - ``LOOPBACK``
     - ro
     - 0
     - No loopback
   * -
     -
     - 13
     - ``SPEED_LSB``
     - ro
     - 0
     - Speed selection 1000 Mb/s (with SPEED_MSB)
   * -
     -
     - 12
     - ``ANEG_ENABLE``
     - ro
     - 0
     - No auto-negotiation
   * -
     -
     - 11
     - ``POWER_DOWN``
     - ro
     - 0
     - No power-down
   * -
     -
     - 10
     - ``ISOLATE``
     - ro
     - 0
     - No isolation
   * -
     -
     - 9
     - ``ANEG_RESTART``
     - ro
     - 0
     - No auto-negotiation
   * -
     -
     - 8
     - ``DUPLEX``
     - ro
     - 1
     - Full duplex
   * -
     -
     - 7
     - ``COLLISION_TEST``
     - ro
     - 0
     - No collision test
   * -
     -
     - 6
     - ``SPEED_MSB``
     - ro
     - 1
     - Speed selection 1000 Mb/s (with SPEED_LSB)
   * -
     -
     - 5
     - ``UNIDIRECTIONAL``
     - ro
     - 0
     - No unidirectional mode
   * - 1
     - ``STATUS``
     - 15:8
     - ``ABILITIES``
     - ro
     - 0x0
     - No 100 Mb/s or 10 Mb/s ability and no extended status register
   * -
     -
     - 7
     - ``UNIDIRECTIONAL``
     - ro
     - 0
     - No unidirectional ability
   * -
     -
     - 6
     - ``PREAMBLE_SUPPRESSION``
     - ro
     - 0
     - Every frame needs its preamble
   * -
     -
     - 5
     - ``ANEG_COMPLETE``
     - ro
     - 0
     - No auto-negotiation
   * -
     -
     - 4
     - ``REMOTE_FAULT``
     - ro
     - 0
     - No remote fault
   * -
     -
     - 3
     - ``ANEG_ABILITY``
     - ro
     - 0
     - No auto-negotiation
   * -
     -
     - 2
     - ``LINK``
     - ll
     - 0
     - Link up. Latches low when the link goes down and reads the current state after it has been read
   * -
     -
     - 1
     - ``JABBER``
     - ro
     - 0
     - No jabber detection
   * -
     -
     - 0
     - ``EXTENDED``
     - ro
     - 1
     - Extended register set present
   * - 2
     - ``PHY_ID1``
     - 15:0
     - ``OUI_HIGH``
     - ro
     - 0x0
     - Bits 31:16 of the PHY_ID parameter
   * - 3
     - ``PHY_ID2``
     - 15:0
     - ``OUI_LOW``
     - ro
     - 0x0
     - Bits 15:0 of the PHY_ID parameter
   * - 16
     - ``IND_ADDR``
     - 15:0
     - ``ADDR``
     - rw
     - 0x0
     - Address in the extended map
   * - 17
     - ``IND_DATA``
     - 15:0
     - ``DATA``
     - win
     - ``MODE`` (0x0400)
     - Reads or writes the extended register at IND_ADDR
   * - 18
     - ``IND_DATA_INC``
     - 15:0
     - ``DATA``
     - win
     - ``MODE`` (0x0400)
     - As IND_DATA and then increments IND_ADDR by one

``STATUS.LINK`` follows Clause 22. It goes to 0 as soon as the link goes down,
stays 0 until ``STATUS`` is read, and after that read shows the current link
state. A drop of a single rx cycle between two reads is caught. After the
management reset the bit reads 0 until the first read of ``STATUS``.

Settings
~~~~~~~~

``FORCE_DATA``, ``LOOP_HOLD``, ``AGC_HOLD``, the frequency word, the gain word,
the amplitudes and the thresholds are used in the rx domain. ``TEST_MODE``,
``COUNTDOWN_LEN``, the amplitudes and ``DATA_SCALE`` are used in the tx domain.
A write takes effect at once in the tx domain and a few cycles later in the rx
domain. The framer takes the test mode and the amplitudes at its next block
start. Write ``FREQ_LO`` first: the 24-bit frequency word changes only when
``FREQ_HI`` is written, so the rx domain never sees half of an update.
``FREQ_LO`` reads back the last value written to it. Test modes 5 to 7 are
reserved.

.. list-table:: Settings
   :header-rows: 1
   :widths: 12 20 6 20 6 8 40

   * - Address
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x0000
     - ``MODE``
     - 0
     - ``FORCE_DATA``
     - rw
     - 0
     - Forces the startup machine into Data while block timing is present
   * -
     -
     - 1
     - ``LOOP_HOLD``
     - rw
     - 0
     - Holds the timing loop at the frequency word of FREQ_LO and FREQ_HI
   * -
     -
     - 2
     - ``AGC_HOLD``
     - rw
     - 0
     - Holds the PGA at the gain word of GAIN
   * -
     -
     - 6:4
     - ``TEST_MODE``
     - rw
     - 0
     - Framer test pattern (0 normal; 1 S1 only; 2 PAM16; 3 PAM2; 4 zeros)
   * -
     -
     - 11:8
     - ``COUNTDOWN_LEN``
     - rw
     - 4
     - Blocks from a THP commit to its switch (0 counts as 1)
   * - 0x0001
     - ``FREQ_LO``
     - 15:0
     - ``VALUE``
     - rw
     - 0x0
     - Bits 15:0 of the held frequency word. Takes effect with the next write of FREQ_HI
   * - 0x0002
     - ``FREQ_HI``
     - 7:0
     - ``VALUE``
     - rw
     - 0x0
     - Bits 23:16 of the held frequency word. A write applies both halves
   * - 0x0003
     - ``GAIN``
     - 7:0
     - ``VALUE``
     - rw
     - 0x80
     - PGA gain word while AGC_HOLD is set and start value of the AGC (0.25 dB a step; 128 is 0 dB)
   * - 0x0004
     - ``PILOT_AMP``
     - 8:0
     - ``VALUE``
     - rw
     - 0x90
     - Amplitude of pilot symbols in DAC codes
   * - 0x0005
     - ``HDR_AMP``
     - 8:0
     - ``VALUE``
     - rw
     - 0x90
     - Amplitude of header symbols in DAC codes
   * - 0x0006
     - ``DATA_SCALE``
     - 9:0
     - ``VALUE``
     - rw
     - 0x100
     - Data scale after THP (8 fractional bits)
   * - 0x0008
     - ``RELINK``
     - 3:0
     - ``S1_MISS``
     - rw
     - 4
     - Consecutive blocks without S1 that end the timing lock
   * -
     -
     - 7:4
     - ``HDR_FAIL``
     - rw
     - 8
     - Run of header failures before a relink
   * -
     -
     - 11:8
     - ``FAIL_BLOCKS``
     - rw
     - 2
     - Run of receive blocks with the receive path up in which every codeword
       failed that takes the receive path down and relinks (0 acts as 1)
   * - 0x0009
     - ``LINK_UP_RUN``
     - 7:0
     - ``VALUE``
     - rw
     - 0x40
     - Run of codewords without failure that brings the receive path up
   * - 0x000A
     - ``QUALITY_THRESHOLD``
     - 7:0
     - ``VALUE``
     - rw
     - 0x40
     - Link-quality figure below which the receiver falls back
   * - 0x000B
     - ``ACQ_THRESHOLD``
     - 7:0
     - ``VALUE``
     - rw
     - 0x40
     - S1 peak threshold as a normalized correlation (1/256 a step)
   * - 0x000C
     - ``AGC_TARGET``
     - 7:0
     - ``VALUE``
     - rw
     - 0x40
     - Target rms of the S1 samples in ADC codes
   * - 0x000D
     - ``MAIN_LAG``
     - 3:0
     - ``VALUE``
     - rw
     - 0x2
     - Lag of the channel main cursor in symbols. The acquisition tag and the
       timing detector use it, and it must agree with the FFE main-tap delay
       loaded with the same channel estimate.

Coefficient shadows and commits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Tap registers are shadows. Writing them changes nothing in the datapath until a
commit copies the whole set. Tap formats are those of the specification (FFE
taps 16 bits, feedback and THP taps 14 bits in bits 13:0, two's complement).

.. list-table:: Coefficient shadows and commits
   :header-rows: 1
   :widths: 12 20 6 20 6 8 40

   * - Address
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x0100 to 0x010F
     - ``FFE_TAP0`` to ``FFE_TAP15``
     - 15:0
     - ``VALUE``
     - rw
     - 0x0
     - FFE tap shadow (tap 0 at the lowest address)
   * - 0x0110
     - ``FFE_MAIN_DELAY``
     - 3:0
     - ``VALUE``
     - rw
     - 0
     - Main-tap delay shadow
   * - 0x0111
     - ``FFE_PARTNER_SET``
     - 3:0
     - ``VALUE``
     - rw
     - 0
     - Partner THP set number that the FFE commit belongs to
   * - 0x0112
     - ``FFE_COMMIT``
     - 0
     - ``ARM``
     - cmd
     - 0
     - Commits the FFE and feedback shadows armed for the partner set in FFE_PARTNER_SET
   * -
     -
     - 1
     - ``APPLY``
     - cmd
     - 0
     - Commits the FFE and feedback shadows for the next block start (takes precedence over ARM)
   * -
     -
     - 4
     - ``ARMED``
     - ro
     - 0
     - The equalizer holds an armed set
   * -
     -
     - 5
     - ``LIVE``
     - ro
     - 0
     - The equalizer runs the last commit
   * -
     -
     - 15:8
     - ``SEQ``
     - ro
     - 0x0
     - Number of the last commit (1 to 255 and wraps to 1; 0 before the first)
   * - 0x0120 to 0x012F
     - ``FB_TAP0`` to ``FB_TAP15``
     - 13:0
     - ``VALUE``
     - rw
     - 0x0
     - Feedback tap shadow (tap b1 at the lowest address)
   * - 0x0140 to 0x014F
     - ``THP_TAP0`` to ``THP_TAP15``
     - 13:0
     - ``VALUE``
     - rw
     - 0x0
     - THP tap shadow (tap b1 at the lowest address)
   * - 0x0150
     - ``THP_SET``
     - 3:0
     - ``VALUE``
     - rw
     - 0
     - Set number announced with the next THP commit
   * - 0x0151
     - ``THP_COMMIT``
     - 0
     - ``COMMIT``
     - cmd
     - 0
     - Commits the THP shadows and starts the countdown
   * -
     -
     - 1
     - ``PENDING``
     - ro
     - 0
     - A switch is pending
   * -
     -
     - 2
     - ``REFUSED``
     - ro
     - 0
     - The last THP commit was refused
   * -
     -
     - 7:4
     - ``LAST_SET``
     - ro
     - 0
     - Set number of the last accepted THP commit

Counters
~~~~~~~~

Each counter is 32 bits wide and is read as two halves. Reading the low half
latches the high half of the same value, so you read ``*_LO`` first and then
``*_HI``. Each counter has a latch of its own, and ``*_HI`` returns the half
latched by the last read of that counter's ``*_LO`` (0 after the management
reset).

.. list-table:: Counters (read-only, reset value 0)
   :header-rows: 1
   :widths: 24 10 10 10 46

   * - Counter
     - ``*_LO``
     - ``*_HI``
     - Domain
     - Counts
   * - ``HDR_FAIL``
     - 0x0200
     - 0x0201
     - rx
     - header messages that failed (a PHS failed or the CRC did not check)
   * - ``HDR_GOOD``
     - 0x0202
     - 0x0203
     - rx
     - good header messages
   * - ``HDR_CORRECTED``
     - 0x0204
     - 0x0205
     - rx
     - bits corrected by the header code
   * - ``CW_FAIL``
     - 0x0206
     - 0x0207
     - rx
     - level-1 codewords that failed
   * - ``CW_CORRECTED``
     - 0x0208
     - 0x0209
     - rx
     - level-1 bits corrected
   * - ``BLK_ERR``
     - 0x020A
     - 0x020B
     - rx
     - 65-bit error blocks
   * - ``PHASE_MISMATCH``
     - 0x020C
     - 0x020D
     - rx
     - good headers whose 65-bit phase differed from the receiver's count
   * - ``FRAME_DROP``
     - 0x020E
     - 0x020F
     - client
     - client frames discarded whole, while the link is down or the client FIFO
       cannot take them, and frames lost whole when a reset flushes the client
       FIFO (see `Resets`_)
   * - ``CLIENT_FRAME_CUT``
     - 0x0210
     - 0x0211
     - client
     - client frames cut on the client side of the client FIFO
   * - ``TX_FRAME_CUT``
     - 0x0212
     - 0x0213
     - tx
     - client frames cut on the tx side of the client FIFO
   * - ``TX_IDLE_INSERT``
     - 0x0214
     - 0x0215
     - tx
     - idle bytes that the transmitter sends without reading the client FIFO
       (the wait for the start level, gap padding and rate corrections)
   * - ``TX_IDLE_DELETE``
     - 0x0216
     - 0x0217
     - tx
     - idle bytes deleted by the transmitter
   * - ``RX_IDLE_INSERT``
     - 0x0218
     - 0x0219
     - client
     - idle bytes inserted by the receiver
   * - ``RX_IDLE_DELETE``
     - 0x021A
     - 0x021B
     - client
     - idle bytes deleted by the receiver
   * - ``EBUF_BAD_FRAME``
     - 0x021C
     - 0x021D
     - client
     - frames marked bad by an elastic-buffer overflow or underflow

Counters wrap from 0xFFFFFFFF to 0, so the difference of two readings taken
modulo 2^32 is always right. Reads never clear a counter, and writes to a counter
are ignored. Only the management reset clears them. The rx and client counters
count in their own domains and reach the registers as snapshots. A value read
is the one the counter held at most 1 µs before the read, and the two halves
always belong to the same value.

Status
~~~~~~

The rx status comes from the same snapshot as the rx counters, and the tx
status is read directly. ``TX_FILL`` and ``EBUF_FILL`` hold the last fill
sample that the rate adaptation took.

.. list-table:: Status
   :header-rows: 1
   :widths: 12 20 6 20 6 8 40

   * - Address
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x0300
     - ``LINK_STATUS``
     - 2:0
     - ``STATE``
     - ro
     - 0
     - Local startup state (0 S1-only; 1 Train; 2 Offer; 3 Data)
   * -
     -
     - 3
     - ``LINK_UP``
     - ro
     - 0
     - Link up
   * -
     -
     - 4
     - ``LOCKED``
     - ro
     - 0
     - Block timing confirmed by ``qph_acq`` (the timing lock is ``TIM_STATUS.LOCK``)
   * -
     -
     - 5
     - ``PHASE_LOCKED``
     - ro
     - 0
     - 65-bit phase taken from a header
   * -
     -
     - 6
     - ``RX_UP``
     - ro
     - 0
     - Receive path up (specification, section *Link up*). It is set only
       after ``PHASE_LOCKED`` and once the elastic buffer has refilled.
   * -
     -
     - 7
     - ``PARTNER_RX_UP``
     - ro
     - 0
     - Receive path up in the partner's last good header, cleared when the
       own receive path goes down (specification, section *Link up*)
   * -
     -
     - 10:8
     - ``PARTNER_STATE``
     - ro
     - 0
     - Startup state in the partner's last good header
   * - 0x0301
     - ``PARTNER_SETS``
     - 3:0
     - ``TX_SET``
     - ro
     - 0
     - THP set number in use at the partner
   * -
     -
     - 7:4
     - ``NEXT_SET``
     - ro
     - 0
     - Set number of the partner's last announced switch, kept after that
       switch or a cancelled countdown, so it is meaningful while
       ``SWITCH_PENDING`` is set
   * -
     -
     - 8
     - ``SWITCH_PENDING``
     - ro
     - 0
     - The partner counts down to a switch
   * - 0x0302
     - ``EQ_STATUS``
     - 7:0
     - ``ACTIVE_SEQ``
     - ro
     - 0x0
     - Commit number of the FFE and feedback sets in use
   * -
     -
     - 8
     - ``ARMED``
     - ro
     - 0
     - The equalizer holds an armed set
   * -
     -
     - 9
     - ``LIVE``
     - ro
     - 0
     - The equalizer runs the last commit
   * - 0x0303
     - ``TX_STATUS``
     - 3:0
     - ``TX_SET``
     - ro
     - 0
     - THP set number in use at the transmitter
   * -
     -
     - 7:4
     - ``COUNTDOWN``
     - ro
     - 0
     - Blocks left to the announced switch
   * -
     -
     - 8
     - ``SWITCH_PENDING``
     - ro
     - 0
     - The framer holds an armed commit or counts down
   * - 0x0304
     - ``TX_BLOCK_COUNT``
     - 15:0
     - ``VALUE``
     - ro
     - 0x0
     - Block counter of the framer
   * - 0x0305
     - ``TX_FILL``
     - 5:0
     - ``VALUE``
     - ro
     - 0x0
     - Last client FIFO fill sample of the transmitter in entries, taken in
       every data sub-block, with or without frames and before the link is up
   * - 0x0306
     - ``EBUF_FILL``
     - 6:0
     - ``VALUE``
     - ro
     - 0x0
     - Last elastic buffer fill sample of the receiver in entries

Startup machine
~~~~~~~~~~~~~~~

These registers set and watch the startup machine of ``qph_link``. The rules
they refer to are in the specification (Link controller and startup). The
settings reach the rx domain with the other rx settings, and the status comes
from the rx snapshot. ``RELINK.S1_MISS``, ``RELINK.HDR_FAIL``,
``RELINK.FAIL_BLOCKS``, ``LINK_UP_RUN`` and ``QUALITY_THRESHOLD`` in the
settings page also belong to the machine.

.. list-table:: Startup machine registers
   :header-rows: 1
   :widths: 12 20 6 20 6 8 40

   * - Address
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x0540
     - ``LINK_CTRL``
     - 0
     - ``AUTO_START``
     - rw
     - 0x1
     - Runs the startup machine from S1-only on its own. While 0 the state follows MODE.FORCE_DATA
   * -
     -
     - 1
     - ``FALLBACK_ENABLE``
     - rw
     - 0x1
     - Lets a low link-quality figure start a fallback in Data
   * - 0x0541
     - ``TRAIN_TIMEOUT``
     - 7:0
     - ``VALUE``
     - rw
     - 0x10
     - Receive blocks in Train with the partner abreast before a relink (0 never)
   * - 0x0542
     - ``OFFER_TIMEOUT``
     - 7:0
     - ``VALUE``
     - rw
     - 0x08
     - Receive blocks in Offer with the partner abreast before a relink (0 never)
   * - 0x0543
     - ``DATA_TIMEOUT``
     - 7:0
     - ``VALUE``
     - rw
     - 0x10
     - Receive blocks in Data without link up and with the partner abreast before a relink (0 never)
   * - 0x0548
     - ``RELINK_COUNT``
     - 15:0
     - ``VALUE``
     - ro
     - 0x0000
     - Relinks of the startup machine since the management reset (wraps)
   * - 0x0549
     - ``FALLBACK_COUNT``
     - 15:0
     - ``VALUE``
     - ro
     - 0x0000
     - Completed fallbacks since the management reset (wraps)
   * - 0x054A
     - ``LINK_MONITOR``
     - 7:0
     - ``QUALITY``
     - ro
     - 0xFF
     - Own link-quality figure of the last receive block (0 worst; 255 best and after a reset)
   * -
     -
     - 10:8
     - ``CAUSE``
     - ro
     - 0x0
     - Cause of the last relink (0 none; 1 timing lock; 2 S1 missing; 3 header failures; 4 partner reset; 5 timeout; 6 failed blocks)
   * -
     -
     - 11
     - ``FALLBACK``
     - ro
     - 0x0
     - A fallback is in progress

While ``AUTO_START`` is set the machine commits the THP sets that it loads from
the partner's offers, and these commits show in ``THP_COMMIT`` and
``TX_STATUS`` like commits over MDIO. The machine then owns the transmitter's
THP set, so a commit over MDIO is refused (see *THP set*).

Equalizer adaptation registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These registers control the adaptation of ``qph_eq`` and read back its state.
Their rules are in :doc:`equalizer` (section *Adaptation*). The settings reach
the receive domain through a configuration handshake, which sends them again
when the domain leaves reset. The read-only registers show a snapshot of the
receive domain that is sent again whenever the previous one has arrived, so a
read returns values at most 64 receive cycles old, and the 16 registers of one
tap group can come from different snapshots while the taps adapt. The tap
registers show the management set in ``EQ_MODE_FIXED`` and bank ``L``
otherwise.

.. list-table:: Equalizer adaptation registers
   :header-rows: 1
   :widths: 12 20 6 20 6 8 40

   * - Address
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x0400
     - ``EQ_ADAPT``
     - 0
     - ``FREEZE``
     - rw
     - 0x0
     - Stops every coefficient update of the adaptation
   * -
     -
     - 1
     - ``EST_SELECT``
     - rw
     - 0x0
     - Lag in use: 0 MAIN_LAG; 1 the channel estimate once one is valid
   * -
     -
     - 7:4
     - ``TRAIN_LEAD``
     - rw
     - 0x6
     - Main-tap delay minus the lag in use in the adaptive modes
   * -
     -
     - 11:8
     - ``EST_SHIFT``
     - rw
     - 0x3
     - First tap of the estimate: at least 2^-EST_SHIFT of the main cursor
   * - 0x0401
     - ``EQ_GEAR0``
     - 3:0
     - ``FFE_SHIFT``
     - rw
     - 0x6
     - FFE step of gear 0 is 2^-(14 + FFE_SHIFT)
   * -
     -
     - 7:4
     - ``FB_SHIFT``
     - rw
     - 0x3
     - Feedback step of gear 0 is 2^-(8 + FB_SHIFT)
   * -
     -
     - 15:8
     - ``LENGTH``
     - rw
     - 0x06
     - S2 sub-blocks in gear 0 (0 counts as 1)
   * - 0x0402
     - ``EQ_GEAR1``
     - 3:0
     - ``FFE_SHIFT``
     - rw
     - 0x4
     - FFE step of gear 1
   * -
     -
     - 7:4
     - ``FB_SHIFT``
     - rw
     - 0x3
     - Feedback step of gear 1
   * -
     -
     - 15:8
     - ``LENGTH``
     - rw
     - 0x0D
     - S2 sub-blocks in gear 1
   * - 0x0403
     - ``EQ_GEAR2``
     - 3:0
     - ``FFE_SHIFT``
     - rw
     - 0x5
     - FFE step of gear 2
   * -
     -
     - 7:4
     - ``FB_SHIFT``
     - rw
     - 0x4
     - Feedback step of gear 2
   * -
     -
     - 15:8
     - ``LENGTH``
     - rw
     - 0x0D
     - S2 sub-blocks in gear 2
   * - 0x0404
     - ``EQ_GEAR3``
     - 3:0
     - ``FFE_SHIFT``
     - rw
     - 0x6
     - FFE step of gear 3
   * -
     -
     - 7:4
     - ``FB_SHIFT``
     - rw
     - 0x8
     - Feedback step of gear 3
   * -
     -
     - 15:8
     - ``LENGTH``
     - rw
     - 0x00
     - Unused because gear 3 is kept
   * - 0x0405
     - ``EQ_TRACK``
     - 3:0
     - ``SHIFT``
     - rw
     - 0xE
     - FFE step of decision-directed tracking is 2^-(14 + SHIFT)
   * - 0x0406
     - ``EQ_CONV_THRESHOLD``
     - 15:0
     - ``VALUE``
     - rw
     - 0x0150
     - Block error power below which a block counts towards convergence
   * - 0x0407
     - ``EQ_CONV_RUN``
     - 3:0
     - ``VALUE``
     - rw
     - 0x2
     - Blocks in a row below the threshold that set converged (0 counts as 1)
   * - 0x0410
     - ``EQ_ADAPT_STATUS``
     - 1:0
     - ``MODE``
     - ro
     - 0x0
     - Adaptation mode (0 fixed; 1 train; 2 data; 3 fallback)
   * -
     -
     - 3:2
     - ``GEAR``
     - ro
     - 0x0
     - Current gear
   * -
     -
     - 4
     - ``CONVERGED``
     - ro
     - 0x0
     - Training has converged
   * -
     -
     - 5
     - ``OFFER_VALID``
     - ro
     - 0x0
     - An offer is held
   * -
     -
     - 6
     - ``TRAINING``
     - ro
     - 0x0
     - Training runs (Train or Fallback before the switch) also while FREEZE holds the updates
   * -
     -
     - 7
     - ``EST_VALID``
     - ro
     - 0x0
     - A channel estimate has been published
   * -
     -
     - 11:8
     - ``EST_MAIN_LAG``
     - ro
     - 0x0
     - Main-cursor lag of the last estimate
   * -
     -
     - 15:12
     - ``LAG``
     - ro
     - 0x2
     - Lag in use (MAIN_LAG until a channel estimate replaces it)
   * - 0x0411
     - ``EQ_ERR_POWER``
     - 15:0
     - ``VALUE``
     - ro
     - 0x0000
     - Error power of the last complete block
   * - 0x0420 to 0x042F
     - ``EQ_LIVE_FFE_TAP``
     - 15:0
     - ``VALUE``
     - ro
     - 0x0000
     - FFE taps serving data (tap 0 at the lowest address)
   * - 0x0430 to 0x043F
     - ``EQ_LIVE_FB_TAP``
     - 13:0
     - ``VALUE``
     - ro
     - 0x0000
     - Feedback taps serving headers (b1 at the lowest address)
   * - 0x0440 to 0x044F
     - ``EQ_EST_TAP``
     - 15:0
     - ``VALUE``
     - ro
     - 0x0000
     - Channel estimate G_k >>> 4 (lag 0 at the lowest address)
   * - 0x0450 to 0x045F
     - ``EQ_OFFER_TAP``
     - 13:0
     - ``VALUE``
     - ro
     - 0x0000
     - Offered feedback set (b1 at the lowest address)

Statistics
~~~~~~~~~~

The statistics are read as one snapshot. Writing 1 to ``STATS_CONTROL.SNAPSHOT``
copies every statistic into a bank of registers in the ``clk_tx_i`` cycle in
which the write takes effect, and ``STATS_CONTROL.SEQ`` counts the snapshots
taken. The bank does not change until the next snapshot, so you can read it at
leisure and in any order, and both halves of a value always belong to the same
snapshot. The registers read 0 until the first snapshot.

Each statistic counts in its own clock domain and reaches the bank through a
handshake that sends it continuously, so a value in the bank is one that its
counter held in the microsecond before the snapshot. All statistics of the
client domain come from one instant of that domain, and so do the PRBS counters
and the link-quality figure of the rx domain. ``CW_CORRECTED`` and ``CW_FAIL``
are the values that the counters of the same names held at that moment. To
compare a snapshot with a scoreboard exactly, stop the traffic, wait 2 µs and
then take the snapshot.

The 32-bit statistics wrap from 0xFFFFFFFF to 0. Only the management reset
clears them, and the datapath resets and ``CONTROL.SW_RESET`` do not. A
statistic counts nothing while its domain is in reset.

.. list-table:: Statistics (read-only, reset value 0)
   :header-rows: 1
   :widths: 24 9 9 8 50

   * - Statistic
     - ``*_LO``
     - ``*_HI``
     - Domain
     - Counts
   * - ``STAT_TX_FRAMES``
     - 0x0220
     - 0x0221
     - client
     - frames on the client transmit port, each in the cycle of its first byte
   * - ``STAT_TX_BYTES``
     - 0x0222
     - 0x0223
     - client
     - cycles with ``tx_en`` on the client transmit port, preamble and SFD included
   * - ``STAT_TX_BAD_FRAMES``
     - 0x0224
     - 0x0225
     - client
     - transmit frames with ``tx_er`` on at least one byte, once per frame
   * - ``STAT_TX_DROPPED``
     - 0x0226
     - 0x0227
     - client
     - transmit frames discarded whole by the PCS, as ``FRAME_DROP``
   * - ``STAT_RX_FRAMES``
     - 0x0228
     - 0x0229
     - client
     - frames on the client receive port, each in the cycle of its first byte
   * - ``STAT_RX_BYTES``
     - 0x022A
     - 0x022B
     - client
     - cycles with ``rx_dv`` on the client receive port
   * - ``STAT_RX_BAD_FRAMES``
     - 0x022C
     - 0x022D
     - client
     - receive frames with ``rx_er`` on at least one byte, once per frame
   * - ``STAT_RX_DROPPED``
     - 0x022E
     - 0x022F
     - client
     - frames dropped whole by the AXI4-Stream receive adapter (``rx_packet_drop_o``)
   * - ``STAT_TX_PACKET_DRY``
     - 0x0230
     - 0x0231
     - client
     - pulses of ``tx_packet_dry_o``
   * - ``STAT_RX_PACKET_CUT``
     - 0x0232
     - 0x0233
     - client
     - pulses of ``rx_packet_cut_o``
   * - ``STAT_RX_FRAME_EMPTY``
     - 0x0234
     - 0x0235
     - client
     - pulses of ``rx_frame_empty_o``
   * - ``STAT_CW_CORRECTED``
     - 0x0236
     - 0x0237
     - rx
     - level-1 bits corrected, as ``CW_CORRECTED``
   * - ``STAT_CW_FAIL``
     - 0x0238
     - 0x0239
     - rx
     - level-1 codewords that failed, as ``CW_FAIL``
   * - ``STAT_PRBS_ERRORS``
     - 0x023A
     - 0x023B
     - rx
     - payload bits that differ from the PRBS prediction (see `Payload test`_)
   * - ``STAT_PRBS_BITS``
     - 0x023C
     - 0x023D
     - rx
     - payload bits checked against the PRBS

``STAT_LINK_QUALITY`` (0x023E, bits 7:0) holds the link-quality figure of the
last complete receive block, the same figure that ``LINK_MONITOR.QUALITY``
shows and the header carries (specification, Fallback).

The client statistics watch the byte interface of ``qph_core``, which is the
GMII port in variant A and the bytes between the adapters and the core in
variant B. A frame is a run of cycles with the enable high. False carrier
(``rx_er`` with ``rx_dv`` low) is never counted. Nothing is counted in the first
``clk_client_i`` cycle after a client reset. A run that is open in that cycle
began before the reset or during it, so it is not counted as a frame or as a
bad frame, and only its bytes from the second cycle on are counted. A frame
that began before the reset has been counted once already, and the PCS counts
it as cut, never as dropped (see the PCS transmit path document, *Frame cuts
and resets*). In variant B, a packet of ``n``
bytes accepted whole on the sink therefore adds 1 to ``STAT_TX_FRAMES`` and
``n + 8`` to ``STAT_TX_BYTES``, and a packet ended dry after ``k`` bytes adds
``k + 9`` bytes and one bad frame. The three AXI4-Stream statistics stay 0 in
variant A.

.. list-table:: Statistics control
   :header-rows: 1
   :widths: 12 20 6 20 6 8 40

   * - Address
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x0580
     - ``STATS_CONTROL``
     - 0
     - ``SNAPSHOT``
     - cmd
     - 0x0
     - Latches every statistics counter and figure at once
   * -
     -
     - 15:8
     - ``SEQ``
     - ro
     - 0x00
     - Number of snapshots taken (wraps)
   * - 0x0581
     - ``PRBS_CONTROL``
     - 0
     - ``TX_ENABLE``
     - rw
     - 0x0
     - Sends the payload PRBS in place of client data, from the first payload
       bit of a block (see `Payload test`_)
   * -
     -
     - 1
     - ``RX_ENABLE``
     - rw
     - 0x0
     - Checks the received payload against the PRBS
   * -
     -
     - 8
     - ``RX_LOCKED``
     - ro
     - 0x0
     - The checker holds 31 received bits and checks every bit

Timing loop registers
~~~~~~~~~~~~~~~~~~~~~

These registers set the gains, gears, error limit, decision-directed detector
and offset, lock detector and phase load of the timing loop, whose arithmetic
the document *Acquisition and timing recovery* gives. They are used in the rx
domain and reach it as one word, a few cycles after a write, so the loop never
sees part of an update. The word is sent again whenever the rx domain leaves
reset. At reset the loop pulls in through two gears on S2 errors, holds on S1
errors with the S1 gains while the partner sends S1 only, settles at a
pilot-aided error of ``TIM_TED_OFFSET``, and in Data follows the
decision-directed errors corrected by the offset, which the pilots set. At
full size the coarse phase is loaded when the loop closes, and with
``CW_PER_SB`` = 1 it is not. ``LOOP_HOLD`` and the held frequency word stay in
``MODE``, ``FREQ_LO`` and ``FREQ_HI``.

The reset gains follow the ``CW_PER_SB`` parameter of ``qph_core``, so a core
of either size starts up without a register write. With ``CW_PER_SB`` = 1 the
pilots are seven times closer and the core starts with the larger gains given
in parentheses below. Every other size takes the full-size values.

``TIM_STATUS``, the two frequency word registers and ``TIM_DD_OFFSET`` come
from one snapshot of the rx domain, taken again as soon as the previous one
has arrived, so they always belong together and are at most about 1 µs old.

.. list-table:: Timing loop registers
   :header-rows: 1
   :widths: 12 20 6 20 6 8 40

   * - Address
     - Register
     - Bits
     - Field
     - Access
     - Reset
     - Meaning
   * - 0x0500
     - ``TIM_GEAR0``
     - 4:0
     - ``KP``
     - rw
     - 0x07 (0x04)
     - Proportional shift of timing loop gear 0 (a unit error moves the frequency word by 2^(24 - KP))
   * -
     -
     - 12:8
     - ``KI``
     - rw
     - 0x0A (0x07)
     - Integral shift of timing loop gear 0
   * - 0x0501
     - ``TIM_GEAR1``
     - 4:0
     - ``KP``
     - rw
     - 0x08 (0x05)
     - Proportional shift of timing loop gear 1
   * -
     -
     - 12:8
     - ``KI``
     - rw
     - 0x0B (0x08)
     - Integral shift of timing loop gear 1
   * - 0x0502
     - ``TIM_GEAR2``
     - 4:0
     - ``KP``
     - rw
     - 0x09 (0x06)
     - Proportional shift of timing loop gear 2
   * -
     -
     - 12:8
     - ``KI``
     - rw
     - 0x0D (0x0A)
     - Integral shift of timing loop gear 2
   * - 0x0503
     - ``TIM_GEAR_LENGTH``
     - 7:0
     - ``GEAR0``
     - rw
     - 0x08
     - Pilot-aided errors taken in gear 0 (0 skips the gear)
   * -
     -
     - 15:8
     - ``GEAR1``
     - rw
     - 0x0D
     - Pilot-aided errors taken in gear 1 (0 skips the gear)
   * - 0x0504
     - ``TIM_DD_GAIN``
     - 4:0
     - ``KP``
     - rw
     - 0x01
     - Proportional shift for decision-directed timing errors
   * -
     -
     - 12:8
     - ``KI``
     - rw
     - 0x06
     - Integral shift for decision-directed timing errors
   * - 0x0505
     - ``TIM_DD``
     - 3:0
     - ``LENGTH``
     - rw
     - 0x8
     - 2^LENGTH symbol pairs per decision-directed timing error (below 4 acts as 4)
   * -
     -
     - 12:8
     - ``SHIFT``
     - rw
     - 0x0A
     - Right shift of the decision-directed pair sum
   * -
     -
     - 14
     - ``PILOT_S1``
     - rw
     - 0x0
     - S1 timing errors steer the loop and reach the lock detector (S2 errors always do)
   * -
     -
     - 15
     - ``PILOT_IN_DATA``
     - rw
     - 0x0
     - Pilot-aided timing errors also steer the loop directly in Data (in Data they always update the decision-directed offset)
   * - 0x0506
     - ``TIM_LOCK_THRESH``
     - 12:0
     - ``VALUE``
     - rw
     - 0x0199
     - Timing lock level of the filtered pilot-aided error (1/4096)
   * - 0x0507
     - ``TIM_UNLOCK_THRESH``
     - 12:0
     - ``VALUE``
     - rw
     - 0x04CC
     - Timing unlock level of the filtered pilot-aided error (1/4096)
   * - 0x0508
     - ``TIM_LOCK_COUNT``
     - 7:0
     - ``LOCK``
     - rw
     - 0x04
     - Consecutive errors below the lock level for timing lock (0 acts as 1)
   * -
     -
     - 15:8
     - ``UNLOCK``
     - rw
     - 0x01
     - Consecutive errors above the unlock level for loss of timing lock (0 acts as 1)
   * - 0x0509
     - ``TIM_PHASE_LOAD``
     - 5:0
     - ``OFFSET``
     - rw
     - 0x00 (0x09)
     - Detector zero after the pulse maximum in 1/32 symbol (signed)
   * -
     -
     - 11:8
     - ``LENGTH``
     - rw
     - 0xC
     - Phase pulse of 2^LENGTH cycles (below 10 acts as 10)
   * -
     -
     - 15
     - ``ENABLE``
     - rw
     - 0x1 (0x0)
     - Loads the coarse phase when the timing loop closes
   * - 0x050A
     - ``TIM_STATUS``
     - 0
     - ``LOCK``
     - ro
     - 0x0
     - Timing lock
   * -
     -
     - 2:1
     - ``GEAR``
     - ro
     - 0x0
     - Current gear of the timing loop
   * -
     -
     - 3
     - ``DD``
     - ro
     - 0x0
     - Decision-directed timing detector on (in Data and not held around a fallback)
   * - 0x050B
     - ``TIM_FREQ_LO``
     - 15:0
     - ``VALUE``
     - ro
     - 0x0000
     - Bits 15:0 of the PLL frequency word
   * - 0x050C
     - ``TIM_FREQ_HI``
     - 7:0
     - ``VALUE``
     - ro
     - 0x00
     - Bits 23:16 of the PLL frequency word
   * - 0x050D
     - ``TIM_TED_OFFSET``
     - 13:0
     - ``VALUE``
     - rw
     - 0x399A
     - Pilot-aided error at which the loop settles (1/4096; signed)
   * - 0x050E
     - ``TIM_DD_OFFSET``
     - 13:0
     - ``VALUE``
     - ro
     - 0x0000
     - Offset added to every decision-directed timing error in Data (1/4096; signed)
   * - 0x050F
     - ``TIM_PILOT_CLIP``
     - 12:0
     - ``VALUE``
     - rw
     - 0x0400
     - Limit of the pilot-aided timing errors in use after TED_OFFSET (1/4096; 0 acts as 8191). S1 hold errors are not limited
   * - 0x0510
     - ``TIM_S1_GAIN``
     - 4:0
     - ``KP``
     - rw
     - 0x0B (0x08)
     - Proportional shift for S1 timing errors while the partner sends S1 only and PILOT_S1 is clear
   * -
     -
     - 12:8
     - ``KI``
     - rw
     - 0x0C (0x09)
     - Integral shift for S1 timing errors while the partner sends S1 only and PILOT_S1 is clear
   * - 0x0511
     - ``TIM_DD_FILTER``
     - 3:0
     - ``MEAN``
     - rw
     - 0x4
     - Each decision-directed error moves the decision-directed mean by 2^-MEAN of the difference
   * -
     -
     - 11:8
     - ``TRACK``
     - rw
     - 0x4
     - Each pilot-aided error in Data moves the decision-directed offset by 2^-TRACK of the difference
   * - 0x0512
     - ``TIM_DD_BIAS``
     - 13:0
     - ``VALUE``
     - rw
     - 0x0000
     - Test bias added to every decision-directed timing error (1/4096; signed)
   * - 0x0513
     - ``TIM_DD_LIMIT``
     - 12:0
     - ``VALUE``
     - rw
     - 0x0060
     - Limit of the decision-directed offset (1/4096; 0 holds the offset at 0)

Test modes
~~~~~~~~~~

Two kinds of test run without a client. ``MODE.TEST_MODE`` replaces what the
framer puts on the DAC, and ``PRBS_CONTROL`` replaces the payload.

.. list-table:: Framer test patterns (``MODE.TEST_MODE``)
   :header-rows: 1
   :widths: 10 20 70

   * - Value
     - Pattern
     - DAC word
   * - 0
     - normal
     - as the startup state gives it
   * - 1
     - S1 only
     - S1 at the pilot amplitude in small sub-block 0 of every block, 0 elsewhere
   * - 2
     - PAM16
     - the THP output in every data slot whatever the state, small sub-blocks as
       the state gives them
   * - 3
     - PAM2
     - the S1 generator on every symbol at the pilot amplitude, restarted at the
       first block in the mode and then free-running, first output at block
       position 1. Position 0 of that block carries plus or minus
       ``PILOT_AMP``, its sign free.
   * - 4
     - zeros
     - 0 on every symbol

The framer takes a new pattern at its next block start. Values 5 to 7 act as 0.
Pattern 2 with ``TX_ENABLE`` sends PRBS symbols through the whole transmit
chain without a link.

Payload test
~~~~~~~~~~~~

With ``PRBS_CONTROL.TX_ENABLE`` set, the transmitter sends the PRBS31 sequence
of the specification (Payload PRBS) in every payload bit position in place of
the scrambled PCS stream. The encoder takes the bit when it takes the first
payload point of a block, so every block carries either the PCS stream or the
PRBS from its first payload bit, and setting or clearing the bit applies from
the block given under `Requests that meet`_. The PCS keeps running and discards
client frames as usual.

With ``PRBS_CONTROL.RX_ENABLE`` set, the receiver compares the merged payload
bits ahead of its descrambler with the PRBS. The checker is self-synchronizing:
it predicts each bit from the 31 bits received before it, so it needs no seed
and no alignment. It locks once it holds 31 bits after the bit is set or after
an rx reset, and from then on every bit is counted in ``STAT_PRBS_BITS`` and
every mismatch in ``STAT_PRBS_ERRORS``. Because each received bit also enters
two later predictions, a single bit error on the line counts as 3 errors
when it lies more than 31 bits from any other error. The bit error rate is
therefore ``STAT_PRBS_ERRORS / (3 * STAT_PRBS_BITS)`` for sparse errors.

Every codeword is checked, including those that fail, so the count is the
residual error after the level-1 decoder. While the partner sends PRBS, the
receive PCS decodes it as noise, so the client port shows false carrier and the
other receive counters move. Both instances of a link can run the test in both
directions at once.

Coefficient commits
-------------------

A commit copies its shadows when the write to the commit register takes
effect. Shadow writes after that change only the next commit.

FFE and feedback sets
~~~~~~~~~~~~~~~~~~~~~

Writing ``FFE_COMMIT.ARM`` copies the 16 FFE taps, the main-tap delay, the 16
feedback taps and ``FFE_PARTNER_SET`` into a commit with the next number
(``FFE_COMMIT.SEQ``) and sends it to the equalizer. The equalizer arms the
commit and applies it at the block start at which the partner's header countdown
brings set ``FFE_PARTNER_SET`` live, or at the next block start when the
partner's header already reports set ``FFE_PARTNER_SET`` in use and announces no
switch. A commit for a set that the partner neither announces nor runs stays
armed. Writing ``FFE_COMMIT.APPLY`` instead makes a commit that
the equalizer applies at its next block start, or at once while the receiver has
no block timing. You use it when the partner does not change its set, for
example for the first sets after power-up. If both bits are written as 1,
``APPLY`` is taken.

A new commit replaces an armed one, also one that has not yet reached the
equalizer. ``ARMED`` shows that the equalizer holds an armed commit, ``LIVE``
that it runs the commit numbered ``SEQ``, and ``EQ_STATUS.ACTIVE_SEQ`` the number
of the commit it runs.

THP set
~~~~~~~

Writing ``THP_COMMIT.COMMIT`` copies the 16 THP taps and ``THP_SET`` and passes
the commit to the framer. The framer arms it, starts a countdown of
``MODE.COUNTDOWN_LEN`` blocks at its next block start and announces the switch
in every header of the countdown. The new taps go live at the first data
symbol of the announced block, where ``TX_STATUS.TX_SET`` changes to the new set.

A commit is refused while a switch is pending (armed or counting down), while
the tx domain is in reset and while ``LINK_CTRL.AUTO_START`` is set. A refused
commit changes nothing, and the set that is pending still goes live with the
taps it was committed with. ``THP_COMMIT.REFUSED`` tells whether the last
commit was refused, ``LAST_SET`` gives the set of the last accepted commit, and
``PENDING`` is 1 from an accepted commit until its switch.

A set that the startup machine loads is never refused. When it meets a pending
switch or a tx reset it waits, and it is committed in the first cycle in which
no switch is pending and the tx domain is out of reset. A later load replaces
a waiting one.

Requests that meet
------------------

Where two requests meet on one resource, the outcome is fixed as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - Shadow write while a commit is pending
     - The pending commit keeps its copy. The write changes only the next commit.
   * - THP commit while a switch is pending
     - Refused. ``REFUSED`` reads 1, ``LAST_SET`` keeps its value, and the pending
       switch goes ahead unchanged.
   * - THP commit over MDIO while ``LINK_CTRL.AUTO_START`` is set, in any state
       of the startup machine
     - Refused in the same way, and the startup machine's loads go ahead. The
       commit never reaches the framer, so it cannot delay or replace a load.
   * - THP load of the startup machine while a switch is pending
     - The load waits and is committed once the switch has gone live.
   * - THP commit in the same ``clk_tx_i`` cycle as a block start
     - Taken as arriving after that block start. If a countdown ends at that
       block start, the switch goes live and the commit is accepted for a new
       countdown. If a commit was armed, its countdown starts at that block start
       and the new commit is refused.
   * - FFE commit reaching the equalizer in the cycle of a block start
     - Taken as arriving after that block start. An ``APPLY`` commit goes live at
       the next block start, and an ``ARM`` commit waits for a later announcement.
   * - FFE commit while an earlier one is armed or still crossing
     - The later commit replaces the earlier one.
   * - Counter read while the counter counts
     - The value before or after the increment, never a mixture. The low half
       latches the high half of the same value.
   * - Write to a counter
     - Ignored. Counters are not cleared by writes or reads.
   * - Link drop in the cycle of a ``STATUS`` read
     - The read returns the latched value, and ``LINK`` stays 0 until the next
       read.
   * - Snapshot command while a statistic counts
     - The bank takes the value before or after the event, never a mixture,
       and the next snapshot has the event.
   * - Read of the bank while a snapshot is taken
     - Taken in order of arrival at the register file. A read that follows the
       command sees the new bank.
   * - ``PRBS_CONTROL.TX_ENABLE`` written near a block start
     - Count the ``clk_tx_i`` cycles from the block's first DAC word (block
       position 0) to the MDC rising edge that samples the last data bit of the
       write. A write at up to 140 cycles applies from the first payload bit of
       that block, and a write at 141 cycles or more from the next block.
   * - Register write in the first cycle after a domain reset ends
     - Taken. A tx setting applies at once, and the rx handshake sends the new
       value.
   * - Management reset during a frame
     - The frame is lost. A frame whose first MDC rising edge comes in the first
       ``clk_tx_i`` cycle after the reset ends is taken.

Resets
------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Reset
     - Effect on management
   * - ``rst_mgmt_n_i``
     - Every register, latch and counter returns to its reset value, and a frame
       in progress is lost. The datapaths keep running. The rx domain receives the
       reset settings through its handshake. The equalizer keeps the sets it runs,
       because no commit exists after the reset, and ``FFE_COMMIT.SEQ`` starts
       again from 1. A pending THP switch goes live with the taps it was
       committed with. Sets that went live before this reset are not
       remembered, so a later tx or rx reset restarts that domain without them
       until the next commits.
   * - ``rst_tx_n_i``
     - No register changes. A pending THP switch is dropped, so ``PENDING`` reads
       0, and a THP commit made while the domain is in reset is refused. The taps
       and the number of the set that was live are offered to the transmitter
       again when the domain leaves reset. ``FRAME_DROP`` and
       ``STAT_TX_DROPPED`` count the frames that the flush of the client FIFO
       loses whole (specification, Resets).
   * - ``rst_rx_n_i``
     - No register, counter or statistic changes. The PRBS checker fills its
       history again before it counts. When the domain leaves reset it receives
       the current settings and the last FFE commit again. A commit that was live
       goes live again at the first block start, so the link returns with the
       loaded taps without any MDIO write. A commit that was still armed is armed
       again.
   * - ``rst_client_n_i``
     - No register changes. ``FRAME_DROP`` and ``STAT_TX_DROPPED`` count the
       frames that the flush of the client FIFO loses whole, in the first of
       the two cycles ahead of the client datapath reset. A frame that the
       client was still writing adds 1 to ``CLIENT_FRAME_CUT`` when the
       transmitter had not begun it, or to ``TX_FRAME_CUT`` when it had. A
       frame whose start the transmitter sends in the window that the
       specification gives (Resets) counts in both ``TX_FRAME_CUT`` and
       ``FRAME_DROP`` or ``CLIENT_FRAME_CUT``. No other counter or statistic
       changes.
   * - ``CONTROL.SW_RESET``
     - The tx, rx and client datapaths are reset together for 32 ``clk_tx_i``
       cycles, with the effects of the three rows above. The registers are not
       reset, and the bit reads 0 again by the next frame. Count the rising
       edges of ``clk_tx_i`` after the MDC rising edge that samples the last
       data bit of the write. The request is held from edge 4 to edge 36. The
       tx datapath reset is asserted at edge 6 and released at edge 40, so edge
       41 is the first at which the tx datapath runs. The client datapath reset
       is asserted at the fifth rising edge of ``clk_client_i`` after edge 4 and
       released at the sixth after edge 36. The rx datapath reset is asserted at
       the third rising edge of ``clk_rx_i`` after edge 4 and released at the
       fourth after edge 36. A synchronizer that samples its input as it
       changes adds one edge to the figures behind it.

An event that a unit counts less than one cycle before its rx or client reset
asserts can be lost, because the unit's running total is cleared asynchronously.
