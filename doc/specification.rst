Quince-PHY specification
========================

Quince-PHY is a full-duplex 1 Gb/s transceiver DSP and PCS for plastic optical
fiber. Two instances face each other over the fiber. Each one sends PAM16
symbols at 325 MBd in a fixed transmit block, protects them with a two-level
coset code and Tomlinson-Harashima precoding (THP), and recovers the partner's
symbols with pilot-aided timing recovery and equalization. The line follows the
reference document *1000BASE-RH PHY system simulations* closely, but this is a
link of its own and claims no interoperability with 1000BASE-RH. Where the
reference gives no encoding, this specification defines one and the C reference
model in ``dv/model`` follows it.

The constants, types and field layouts named here are mirrored in
``rtl/pkg/qph_pkg.sv``. Ports and registers are in :doc:`interface`.

Transmit block
--------------

A transmit block has 28 small sub-blocks of 160 symbols and 28 data
sub-blocks. Small sub-block ``j`` comes directly ahead of data sub-block ``j``.
Small sub-block 0 is S1, small sub-block ``2k+1`` is the header sub-block PHSk
(``k`` = 0 to 13) and small sub-block ``2k+2`` is the pilot S2k (``k`` = 0 to
12). Every small sub-block has 16 zero symbols at each end, so its 128 active
symbols are symbols 16 to 143.

A data sub-block holds ``CW_PER_SB`` codewords of 988 symbols, starting at its
first symbol. ``CW_PER_SB`` is a parameter of ``qph_core`` and of the C model.
It is 8 in every shipped top and file list, which gives the 225,792-symbol block
of the reference document (224 codewords). Tests that measure no target may set
it to 1, which gives a block of 32,144 symbols.

.. list-table:: Block geometry
   :header-rows: 1

   * - Item
     - ``CW_PER_SB`` = 8
     - ``CW_PER_SB`` = 1
   * - Data sub-block
     - 7,904 symbols
     - 988 symbols
   * - Block
     - 225,792 symbols
     - 32,144 symbols
   * - Payload bits per block
     - 705,600
     - 88,200
   * - Advance of the 65-bit phase per block
     - 25
     - 60

Sequence generators
~~~~~~~~~~~~~~~~~~~

Every pseudo-random sequence in the link comes from a Fibonacci register in the
form the reference document uses for S1. For the polynomial
``1 + x^a + x^L`` the register ``r[0..L-1]`` is loaded with the seed so that the
seed's most significant bit lands in ``r[0]``. The output is ``r[0]``. Each step
moves ``r[i]`` to ``r[i+1]`` and loads ``r[0]`` with ``r[a-1] XOR r[L-1]``.
The first output bit is the seed's most significant bit.

.. list-table:: Generators
   :header-rows: 1

   * - Sequence
     - Polynomial
     - Seed
     - Restarts at
     - Steps once per
   * - S1
     - ``1 + x^22 + x^25``
     - ``0x0AC2B4B``
     - every S1
     - S1 active symbol
   * - S2
     - ``1 + x^3 + x^25``
     - ``0x1D3C2A5``
     - S2_0 of every block
     - S2 active symbol (1,664 a block)
   * - Binary scrambler
     - ``1 + x^18 + x^23``
     - ``0x2F4A1D``
     - first payload bit of every block
     - payload bit
   * - Header scrambler
     - ``1 + x^18 + x^23``
     - ``0x51C3A7``
     - PHS0 of every block
     - header code bit (1,792 a block)
   * - Symbol scrambler
     - ``1 + x^9 + x^11``
     - ``0x5A5``
     - first data symbol of every block
     - data symbol

The first 32 bits of S1 are ``00100010001110101100111000011001``, and all 128
bits read as one number, first bit most significant, are
``0x223ACE19F65F6B225219186168EDB517``.

Pilot and header symbols are PAM2. A bit ``b`` becomes the level ``1 - 2b``
(0 gives +1, 1 gives -1), scaled by the stream's amplitude register.

Power of each stream
~~~~~~~~~~~~~~~~~~~~

The DAC word is 9 bits, two's complement, in units of 1/16 symbol, so its range
is exactly the THP modulo range [-16, 16). Pilot and header symbols are sent as
plus or minus their amplitude register, in DAC codes (default 144, or 9.0 symbol
units, close to the rms of a uniform THP output). An amplitude above the DAC
range saturates to +255 and -256. Data symbols leave THP at unit
scale and are then multiplied by the data scale register (unsigned, 8 fractional
bits, 256 for unit scale), rounded half up and saturated to the DAC range. Guard
symbols and every symbol of an idle stream are 0.

Header
------

The header of a block is one message of 1,582 bits spread over its 14 PHS
sub-blocks. PHSk carries message bits ``113k`` to ``113k+112`` as one
codeword of the header code, so each header codeword can be decoded as soon as
its PHS has arrived.

Message fields
~~~~~~~~~~~~~~

Bit 0 of the message is sent first. Fields are unsigned and least significant
bit first unless the table says otherwise. The layout is ``qph_pkg::hdr_msg_t``.

.. list-table:: Header message
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``state``
     - sender's startup state (1 Train, 2 Offer, 3 Data; S1-only sends no header)
   * - 18:3
     - ``blk_count``
     - sender's block counter, incremented every block, wraps
   * - 25:19
     - ``phase65``
     - 65-bit phase at the next block's first payload bit (0 to 64)
   * - 29:26
     - ``tx_set``
     - THP set number in use at the sender's transmitter in this block
   * - 33:30
     - ``next_set``
     - set number that goes live after the countdown, equal to ``tx_set``
       when no switch is pending
   * - 37:34
     - ``countdown``
     - blocks until ``next_set`` goes live, 0 when no switch is pending
   * - 41:38
     - ``offer_set``
     - number of the THP set offered to the partner
   * - 265:42
     - ``offer_taps``
     - 16 taps of 14 bits in the THP tap format, tap b1 in bits 55:42
   * - 273:266
     - ``link_quality``
     - sender's link-quality figure (0 worst, 255 best)
   * - 274
     - ``offer_valid``
     - the offer fields hold a set the partner should load
   * - 275
     - ``fallback_req``
     - the sender asks the partner to precode with its next offer
   * - 276
     - ``rx_up``
     - the sender's receive path is up (see Link up)
   * - 281:277
     - reserved
     - sent as 0, ignored
   * - 409:282
     - reserved for remote register access
     - sent as 0, ignored
   * - 441:410
     - reserved for low-power idle
     - sent as 0, ignored
   * - 1565:442
     - spare
     - sent as 0, ignored
   * - 1581:1566
     - ``crc``
     - CRC-16 of bits 0 to 1565, register bit 15 first (see below)

A header in block ``j`` with ``countdown`` = ``c`` > 0 announces that
``next_set`` goes live at the first data symbol of block ``j + c``. The next
block carries ``c - 1``. The header of block ``j + c`` carries ``tx_set`` equal
to the new set and ``countdown`` 0. Because every header in the countdown names
the same block, a receiver that loses some headers still acts on the right one.
A countdown length of 0 is taken as 1. A good header with ``countdown`` 0
cancels a switch that the receiver was still expecting.

CRC-16
~~~~~~

The CRC uses the polynomial ``x^16 + x^12 + x^5 + 1`` with the register preset
to ones. Message bits 0 to 1565 enter in order, most significant register bit
first out, with no reflection and no final inversion. The register value ``R``
after bit 1565 is sent as message bit ``1566 + i`` = ``R[15 - i]``. Run over
all 1,582 bits, a good message leaves the register at zero.

Header code
~~~~~~~~~~~

Each PHS carries a codeword of the binary BCH(127, 113, t=2) code over
GF(2^7) with field polynomial ``x^7 + x^3 + 1`` and generator
``x^14 + x^9 + x^8 + x^6 + x^5 + x^4 + x^2 + x + 1`` (``0x4377``), extended
by an overall even parity bit to 128 bits. The code is systematic. The 113
message bits are sent first (the first one is the coefficient of ``x^126``),
then the 14 parity bits from ``x^13`` down to ``x^0``, then the overall
parity bit, which makes the number of ones in all 128 bits even. The extended
code corrects two errors and detects three.

The 128 code bits of PHSk are XORed with header scrambler bits ``128k`` to
``128k+127`` and sent as PAM2 on the 128 active symbols of PHSk, first bit
first.

A receiver decodes every PHS on its own. A PHS is uncorrectable when the BCH
decoder fails or when it finds two errors while the overall parity is odd. One
error with even overall parity is taken as one error in the body and one in the
parity bit, and both are corrected. An uncorrectable PHS marks the message bad, and so does a PHS that is missing or out of
place because block timing was lost. The message is accepted when no PHS
failed and the CRC checks. Every attempt ends in exactly one accepted or one
failed message.

Payload
-------

64B/65B code
~~~~~~~~~~~~

Client bytes are grouped eight at a time, lane 0 first, into 65-bit blocks in
the manner of 10GBASE-T, with control codes of this link's own. Stream bit 0 of
a block is the control flag. A block with flag 0 carries eight data bytes, lane
0 in stream bits 1 to 8, each byte least significant bit first. A block with
flag 1 carries a type byte in stream bits 1 to 8 and seven payload bytes
``P0`` to ``P6`` in stream bits 9 to 64.

.. list-table:: Control type byte (``qph_pkg::ctrl_type_t``)
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 2:0
     - ``lane``
     - lane of the start or terminate character
   * - 5:3
     - ``kind``
     - 0 idle, 1 start, 2 terminate, 3 error, others reserved
   * - 6
     - ``bad``
     - the frame that this block belongs to is bad
   * - 7
     - ``parity``
     - makes the number of ones in the type byte even

.. list-table:: Control blocks
   :header-rows: 1

   * - Kind
     - Lanes
     - Payload
   * - idle
     - all eight lanes idle
     - all zero
   * - start, lane ``k``
     - lanes below ``k`` idle, lane ``k`` starts the frame, lanes above ``k`` data
     - the ``7 - k`` data bytes in ``P0`` upwards, the rest zero
   * - terminate, lane ``k``
     - lanes below ``k`` data, lane ``k`` is the first byte after the frame,
       lanes above ``k`` idle
     - the ``k`` data bytes in ``P0`` upwards, the rest zero
   * - error
     - all eight lanes carry an error
     - all zero

The start character stands for the first preamble byte (0x55), so the
receiver delivers it as 0x55 with ``rx_dv`` asserted and the rest of the
preamble and the SFD arrive as data. A start in any lane is allowed, so the
encoder never adds bytes for alignment.

The transmitter never replaces client data, so a frame never loses its start
or its first bytes to an error. A frame with a byte that has ``tx_er`` is sent
with its data unchanged, and the block that ends it, its terminate, is sent
with ``bad`` set. If the error byte lies in the start's own group, the start
block is sent with ``bad`` set as well. The transmitter never sends an error block. An
error block or a block with ``bad`` set makes the receiver assert ``rx_er``
for the frame. An error block outside a frame is shown to the client as false
carrier (``rx_er`` with ``rx_dv`` low and ``rxd`` = 0x0E) for its eight bytes.

A terminate and a start never share a block, because a gap is never shorter
than 8 bytes on the line. If a client sends a shorter gap, the transmitter adds
idle bytes until the start falls into the next block.

A receiver treats a type byte with bad parity, a reserved kind, data outside a
frame and a start inside a frame as errors: inside a frame the frame is marked
bad, and outside a frame the block is shown as false carrier. A start inside a
frame also ends the current frame with ``rx_er`` and begins the new one.

The receiver resolves the remaining cases as follows:

* A terminate outside a frame is shown as false carrier.
* An idle block inside a frame ends the frame with ``rx_er``.
* A start in lane 0 inside a frame leaves no room for a gap, so the last byte
  of the old frame is dropped and ``rx_er`` is asserted on the byte before it.
* A start or terminate block with ``bad`` set asserts ``rx_er`` on the frame
  bytes of that block. For a terminate in lane 0 it is asserted on the last
  byte of the previous block.
* Error lanes inside a frame are delivered as 0x00 with ``rx_dv`` and
  ``rx_er``.
* The 65-bit block cut by a change of phase is dropped and the next block is
  decoded as an error block. The first block after the phase is first taken is
  dropped, because its leading bits are unknown.

A frame shorter than 8 bytes that would start and end in one block cannot be
coded. The transmitter sends it as a start block with ``bad`` set followed by a
terminate in lane 0 of the next block, and holds the next start back by one
block. That terminate has ``bad`` set only when a byte of the frame has
``tx_er`` or the frame was cut. Frames of Ethernet size never meet this case.

Failed codewords
~~~~~~~~~~~~~~~~

A 65-bit block that takes at least one bit from a failed codeword is lost,
including the block that the last bits of the codeword spill into. The first
lost block ends a frame that is open at the client at once: ``rx_er`` is
asserted on the last byte delivered before the block, and the frame ends
there. The lost block and every later block leave the client port as idle
bytes, never as frame bytes or false carrier, until a start block arrives in a
block that is not lost. That start begins the next frame as usual. A start in
a lost block is lost with its frame.

The rule needs no data that follows the failed codeword, because the failure
flag of a codeword comes with its first point. It adds no latency, and frames
in codewords that decoded are delivered exactly as without it. The frame that
a failed codeword cuts counts once in ``STAT_RX_FRAMES`` and
``STAT_RX_BAD_FRAMES``, and a frame whose start was lost counts nowhere. Lost
blocks are counted in ``BLK_ERR``, and so are the blocks of decoded codewords
that are out of place while no frame is open.

When every codeword of a direction fails, the frame open at the first failure
ends with ``rx_er`` on its last byte (variant A) or with ``tlast`` and
``tuser`` on its last beat (variant B), and from then on the port delivers
nothing: ``rx_dv`` and ``rx_er`` stay low in variant A and
``m_axis_tvalid_o`` stays low in variant B. If header failures then take the
receive path down, the rules of Link up keep the port silent. A frame cut before its
first byte after the SFD carries no packet byte, so variant B delivers no beat
for it.

Bit stream, phase and scrambler
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 65-bit blocks form one continuous bit stream across codewords and blocks.
The additive binary scrambler XORs every payload bit with the next bit of its
generator, which restarts at the first payload bit of every block, so a
residual bit error never multiplies. The phase of a block is the position,
within its 65-bit block, of the block's first payload bit (0 when a 65-bit
block starts there). The phase advances by the figure in the geometry table
every block. After a tx reset the phase of block ``n`` is ``n`` times that
figure, modulo 65, the S1-only block included. The header of block ``j``
carries the phase of block ``j + 1``. A receiver takes the phase from the
first good header after it starts, and afterwards checks every good header
against its own count. A mismatch is counted and the header's value is taken.

Payload PRBS
~~~~~~~~~~~~

The payload test sequence is PRBS31 with the polynomial ``1 + x^28 + x^31``,
uninverted: bit ``s[n] = s[n-28] XOR s[n-31]``. The generator sits between the
PCS and the MLCC encoder. When it is on, it gives the encoder the next PRBS bits
in place of the scrambled PCS bits, 7 or 3 a point as the encoder takes them.
The generator runs only while it is on, and its 31 bits of history start as all
ones at a tx reset. It is switched on and off only at the first point of a block,
so a block carries either the PCS stream or the PRBS from its first payload bit.

The checker takes the merged bits of each point ahead of the descrambler and
keeps the last 31 bits received. Each new bit is compared with the XOR of the
bits received 28 and 31 positions before it. The first 31 bits after the checker
is enabled or its rx reset ends only fill the history. Every later bit is
counted as checked, and a mismatch as an error. An isolated bit error on the
line produces exactly 3 mismatches, at its own position and 28 and 31 bits
later, so a run of ``e`` isolated errors counts ``3e``. Two errors closer than
32 bits can cancel or add in the later positions.

MLCC
----

Level split
~~~~~~~~~~~

Each codeword carries 3,150 payload bits on 494 2D points. Point ``k`` takes
its bits in stream order. For ``k`` below 417 these are four level-1 bits,
which are the next four message bits of the BCH codeword, followed by three
level-2 bits. For ``k`` of 417 and above the point takes three level-2 bits,
and its level-1 bits are the next four parity bits. So level-1 bits of point
``k`` are BCH stream bits ``4k`` to ``4k+3``, the BCH code sees the level-1 bits
in exactly the order in which they are sent, and neither end needs a codeword
buffer to reorder them.

Level-1 code
~~~~~~~~~~~~

Level 1 is the shortened narrow-sense binary BCH(1976, 1668, t=28) from
BCH(2047, 1739) over GF(2^11) with field polynomial ``x^11 + x^2 + 1`` and
``alpha = x``. The generator ``g(x)`` is the least common multiple of the
minimal polynomials of ``alpha^1``, ``alpha^3`` up to ``alpha^55``, degree 308
(``qph_pkg::BCH_GEN``, generated by ``dv/model/gen_bch_tables.py``). A codeword
is ``c(x) = sum of c_i x^i`` for ``i`` = 0 to 1975. Degrees 1976 to 2046 are
the shortened positions and are always zero. The code is systematic: the first
message bit in stream order is ``c_1975``, the last one is ``c_308``, and
``c_307`` to ``c_0`` are the remainder of ``m(x) x^308`` modulo ``g(x)``, sent
highest degree first. Stream bit ``p`` of the codeword (``p`` = 0 first) is
the coefficient of ``x^(1975-p)``.

A decoder fails when the length ``L`` of the Berlekamp-Massey register exceeds
28 or the number of roots found among the 1,976 real positions differs from
``L``. Because ``deg Lambda`` never exceeds ``L``, a locator whose degree falls
short of ``L`` also fails, and a root that falls in a shortened position is a
failure too. A failed codeword is released as received, with its failure flag
and a corrected-bit count of 0.

Constellation
~~~~~~~~~~~~~

A 2D point is the coset sum ``x = u + w`` of a level-1 point ``u`` and a
level-2 point ``w``, taken coordinate by coordinate. Both coordinates of ``x``
are odd integers in [-15, 15] (symbol units, the spacing of PAM16 levels is 2).
The first coordinate is sent first.

Level 1 is Gray 16-QAM. The four level-1 bits ``c0 c1 c2 c3`` (stream order)
give the Gray pairs ``(c0, c1)`` for the first coordinate and ``(c2, c3)`` for
the second. A Gray pair ``(g1, g0)`` gives the index ``i = 2 g1 + (g1 XOR g0)``
and the coordinate ``u = 2i - 3``, one of -3, -1, 1, 3. Indices 3 and 0 are
neighbours across the level-1 modulo boundary and differ in one bit.

Level 2 is 8-QAM on the checkerboard lattice. The three level-2 bits
``l0 l1 l2`` give the index pair ``(ax, ay)`` with ``ax = 2 l0 + (l0 XOR l1)``
and ``ay = 2 l2 + (ax mod 2)``, so ``ax + ay`` is even, and the coordinates
``w = 8a - 12``, each one of -12, -4, 4, 12.

The level-1 lattice is 8 in each coordinate, shifted by 4, because every ``w``
is 4 modulo 8. The level-2 lattice is the set of ``8(ax, ay)`` with
``ax + ay`` even. The THP modulo lattice, 32 in each coordinate, lies inside
the level-2 lattice, so the modulo never changes a label.

Multi-stage detection
~~~~~~~~~~~~~~~~~~~~~

The receiver undoes the symbol scrambler (it negates the FFE output of a data
symbol whose scrambler bit is 1), pairs the symbols of a point and reduces each
coordinate ``y`` modulo 32 into [-16, 16), keeping 5 fractional bits. This value
``q`` is the level-2 buffer's contents.

Level 1 is detected per coordinate from ``r``, the value ``q - 4`` reduced
modulo 8 into [-4, 4): the index is ``i = floor((r + 4) / 2)``, and its Gray
pair is ``(g1, g0) = (i1, i1 XOR i0)``.

Level 2 is detected after the BCH decoder has corrected the level-1 bits. The
corrected bits give ``u``. For each coordinate ``t = (q - u + 12) / 8``. The
nearest point of the checkerboard lattice is found by rounding both coordinates
half up. If the sum of the rounded values is odd, the coordinate with the larger
rounding error (the first coordinate on a tie) is moved one step towards its
unrounded value (up when its error is zero or positive). The index pair is the
result modulo 4, and the bits are ``l0 = ax1``, ``l1 = ax1 XOR ax0`` and
``l2 = ay1``.

Tomlinson-Harashima precoding
-----------------------------

The precoder works on the data symbols after the symbol scrambler. Its state is
cleared at the first data symbol of every data sub-block, which matches the 16
guard zeros that the line carries before it. With ``X`` the 9-bit output in
units of 1/16 symbol (the DAC format), ``V`` the integer symbol and ``B_i`` the
14-bit taps with 11 fractional bits (``i`` = 1 to 16)::

   F[n] = (sum over i of B_i * X[n-i] + 2^10) >>> 11
   X[n] = wrap9(16 * V[n] - F[n])

``>>>`` is an arithmetic shift and ``wrap9`` keeps the 9 least significant bits
as a two's-complement number, which is the modulo reduction into [-16, 16)
symbol units. The sum is exact, so a transposed filter that carries the partial
sum of taps 2 to 16 gives the same result. The data scale is applied after the
loop. The active tap set changes only at the first data symbol of the block that
the transmitter announced with its countdown.

Receive numerics
----------------

.. list-table:: Fixed-point formats
   :header-rows: 1

   * - Quantity
     - Bits
     - Fractional bits
     - Unit and rule
   * - ADC word
     - 9
     - 0
     - ADC code
   * - DAC word, THP output
     - 9
     - 4
     - symbol
   * - PAM16 symbol
     - 5
     - 0
     - odd integer
   * - THP tap, feedback tap
     - 14
     - 11
     - [-4, 4)
   * - FFE tap
     - 16
     - 13
     - symbol per ADC code, [-4, 4)
   * - FFE output, feedback-filter output
     - 14
     - 7
     - symbol, [-64, 64), saturated
   * - FFE accumulator of the adaptation
     - 24
     - 21
     - symbol per ADC code, saturated, filter tap is the top 16 bits
   * - Feedback accumulator of the adaptation
     - 22
     - 19
     - [-4, 4), saturated, filter tap is the top 14 bits
   * - Adaptation error
     - 15
     - 7
     - symbol, output minus target
   * - Channel estimate sum
     - 20
     - 0
     - ADC code, exact
   * - Level-2 buffer coordinate
     - 10
     - 5
     - symbol modulo 32
   * - Data scale
     - 10
     - 8
     - unsigned
   * - Pilot and header amplitude
     - 9
     - 4
     - unsigned, DAC codes
   * - PGA gain word
     - 8
     - 0
     - unsigned, 0.25 dB a step, 128 is 0 dB
   * - PLL frequency word
     - 24
     - 0
     - signed, 2^-32 of the nominal frequency a step
   * - Timing error, both detectors
     - 14
     - 12
     - main cursor, [-8191, 8191] in 1/4096
   * - Timing loop integrator
     - 32
     - 8
     - frequency word steps, saturated
   * - Coarse phase
     - 6
     - 5
     - symbol, [-1/2, 1/2]

The FFE output for the symbol at main-tap delay ``D`` is::

   Z[n] = sat14((sum over i = 0 to 15 of C_i * A[n + D - i] + 2^5) >>> 6)

with ``C_i`` the FFE taps and ``A`` the ADC words. At small sub-block positions
the feedback filter subtracts the ISI of the known symbols::

   H[n] = sat14(Z[n] - ((sum over i = 1 to 16 of B_i * S[n-i] + 2^7) >>> 8))

where ``S`` is the symbol sent at that position in DAC codes (the pilot value,
0 for guard symbols, and for header symbols the amplitude with the sign of the
BPSK decision, ``H >= 0`` deciding bit 0). ``S`` is zero before the first symbol
of the small sub-block.

The level-2 coordinate is ``Q = wrap10((Z' + 2) >>> 2)``, where ``Z'`` is the
FFE output after the sign descrambler, negated in 14 bits with wrap-around.
Both the wrap of the negation and the reduction of ``Q`` are harmless because
they are multiples of 32 symbols.

Signal-to-noise ratio
~~~~~~~~~~~~~~~~~~~~~

SNR figures in this project follow the reference document's convention. SNR
is the power of the THP output (256/3 in symbol units squared) over ``N0``, and
the noise at the slicer of the floating-point model has a variance of ``N0/2``.
At 25.01 dB this gives a level-1 bit error rate of about 3.2e-3 before BCH
decoding, close to the reference document's figure.

The PLL frequency word raises the receive clock when it is positive. A word
``f`` sets the receive clock to ``(1 + f * 2^-32)`` times its nominal
frequency.

The adaptation of the FFE and the feedback taps, the error power and the channel
estimate follow :doc:`equalizer` (section *Adaptation*) bit for bit.

The C model has a floating-point mode that uses the same structure without any
rounding, saturation or fixed widths. Its fixed-point mode follows this table
bit for bit. The arithmetic of the AGC, the coarse estimates, both timing error
detectors, the loop and the lock detector is given in the document
*Acquisition and timing recovery*.

Timing recovery
---------------

The receiver samples the line with the clock of its own PLL, and the loop of
``qph_timing`` steers that clock through the frequency word until the samples
sit at a fixed phase of the partner's symbols. The pilot-aided detector
decides that phase in every state. In Data a decision-directed detector on the
FFE outputs fills in the phase changes between pilots, but it never decides
where the loop settles. The arithmetic of the detectors, the loop and the lock
detector is given in the document *Acquisition and timing recovery*. This
section gives the reference that the loop settles on and the bounds that it
must meet.

Timing reference
~~~~~~~~~~~~~~~~

A sample tagged with symbol ``n`` sees the transmitted symbol ``n`` at the
channel delay ``D`` symbols. For a channel with the continuous pulse ``p``
(the channel model's pulse, whose symbol-spaced taps are ``p(0)``, ``p(1)``
and so on), the mean pilot-aided error of samples at delay ``D`` is::

   h_k(l) = sum over d = -127 to 127 of R_k(d) * p(D + l + d),   l = -1, 0, 1
   E(D)   = (1 / 13) * sum over k = 0 to 12 of
            4096 * (h_k(-1) - h_k(1)) / h_k(0)

where ``R_k`` is the aperiodic autocorrelation of the 128 levels of S2k. The
data and header symbols around a pilot and the noise add nothing to the mean,
and the guard symbols are zero. ``E`` does not depend on ``MAIN_LAG``, because
the tag and the detector move together. The timing reference ``D_ref`` is the
delay within half a symbol of the pulse maximum at which ``E(D_ref)`` equals
``TED_OFFSET``. The timing error of a sample is ``D - D_ref``, and the static
offset of a channel is ``D_ref`` minus the delay of the pulse maximum. Every
timing figure of this project is measured against ``D_ref``, which the C
model computes for each channel.

.. list-table:: Timing reference at the reset value of ``TED_OFFSET`` (-1638), ``make test`` (``model/timing_ref``)
   :header-rows: 1

   * - Channel
     - Pulse maximum, symbol
     - ``D_ref``, symbol
     - Static offset, symbol
   * - 15 m
     - 2
     - 2.025
     - +0.025
   * - 50 m
     - 3
     - 2.984
     - -0.016

Pull-in
~~~~~~~

The loop closes when block timing is confirmed and starts from the coarse
frequency of the two S1 peaks. At any ``CW_PER_SB`` other than 1 it also loads
the coarse phase of the confirming peak at the closing, which centres the
sampling instant before the first S2 pilot arrives. It then takes its S2
errors in three gears: gear 0 for the first ``GEAR0_LENGTH`` errors, gear 1
for the next ``GEAR1_LENGTH`` and gear 2 from then on. The first two gears
have the larger gains and remove the error of the coarse estimates, and gear 2
tracks. Every pilot error is limited to ``PILOT_CLIP`` before any use, so one
bad pilot that passes the detector's tests moves the phase by little.

With every loop register at its reset value, at either block size, on either
fiber channel, at any start phase and at any transmit clock offset from -100
to +100 ppm, with the partner sending S1 and S2:

* timing lock rises within 2 blocks of the rise of block timing
  (``locked_o`` of ``qph_acq``);
* block timing is not lost;
* from the rise of timing lock on, the timing error of every sample stays
  within 0.05 symbol while the partner's clock does not change.

S1 hold
~~~~~~~

A partner that waits in S1-only sends no S2, so the only pilot is S1, one a
block. While no S2 error has left the detector since the last S1 error (or
since the closing), the loop takes each S1 error as a hold error with the
gains ``S1_KP`` and ``S1_KI``. A hold error keeps block timing while the end
waits in S1-only or in Train for such a partner. It is limited only to 8191,
not to ``PILOT_CLIP``, because the first one arrives a block after the
closing, when the phase may already have moved by half a symbol, and noise
cannot pass the S1 test anyway. It does not count towards the gear, does not
reach the lock detector and does not change the decision-directed offset. As
soon as S2 errors arrive, S1 errors are dropped again unless ``PILOT_S1`` is
set.

The hold gains must be stable at one error a block. With a detector gain
``g`` (in main cursors per symbol) and a block of ``L`` symbols, one hold error
moves the phase by ``Kp`` times the error over the next block and the
frequency by ``Ki`` times it for good, with::

   Kp = 2^(12 - S1_KP) * 4096 * g * L / 2^32
   Ki = 2^(12 - S1_KI) * 4096 * g * L / 2^32

and the loop is stable while ``2 * Kp + Ki < 4``.

.. list-table:: Hold loop at the reset gains
   :header-rows: 1

   * - ``CW_PER_SB``
     - ``S1_KP``, ``S1_KI``
     - ``Kp``, ``Ki`` (15 m, g = 1.6)
     - Pole radius, 15 m and 50 m
     - Gain margin
   * - 8
     - 11, 12
     - 0.69, 0.34
     - 0.56, 0.60
     - 2.3
   * - 1
     - 8, 9
     - 0.79, 0.39
     - 0.46, 0.51
     - 2.0

The gain margin is the factor by which the detector gain may grow before the
loop becomes unstable, so a phase error decays to about a third in two blocks
on either channel.

Lock and loss of lock
~~~~~~~~~~~~~~~~~~~~~

The lock detector filters the magnitude of the pilot-aided errors in use into
an average ``M``, with every magnitude limited to ``2 * UNLOCK_THRESH`` before
it enters the filter. Hold errors never reach it. Timing lock rises after
``LOCK_COUNT`` consecutive errors with ``M`` below ``LOCK_THRESH``, and only
while the loop is in gear 2, so it never rises while the loop is still pulling
in. It falls after ``UNLOCK_COUNT`` consecutive errors with ``M`` above
``UNLOCK_THRESH``, and whenever the loop opens.

Because of the limit, one error cannot take the lock down. While ``M`` is at
most ``UNLOCK_THRESH / 2``, one pilot-aided error of any value, followed by
errors of magnitude at most ``UNLOCK_THRESH``, never makes timing lock fall.

Detectors in Data
~~~~~~~~~~~~~~~~~

In Data the equalizer's FFE tracks on decisions against the THP-expanded
lattice, whose target response is fixed by the partner's set. At any phase
near the trained one the FFE reconverges to that response, and the
decision-directed detector on its output then reads zero again. A loop that
settled where that detector reads zero would drift with the FFE, so the
pilot-aided detector alone decides where the loop settles and the
decision-directed detector only sets the bandwidth.

The loop keeps two running values while ``dd_enable`` is high: the mean ``D``
of the decision-directed errors and the offset ``O``, a running mean of the
pilot error minus ``D``, refreshed at every S2 pilot with a weight of
``2^-DD_TRACK``. Every decision-directed error is taken by both paths of the
loop as its value plus ``O``. The loop settles where that sum is zero on
average, so ``O`` equals minus the mean decision-directed error there, and
since ``O`` also follows the mean of (pilot error minus decision-directed
error), the mean pilot error is zero at the settle point. A bias of the
decision-directed detector is absorbed by ``O`` and moves the settle point by
nothing. S2 errors are not taken directly in Data unless ``PILOT_IN_DATA`` is
set. They still reach the lock detector.

``O`` starts from 0 when ``dd_enable`` rises and is limited to
``DD_LIMIT`` in magnitude (1/4096 of the main cursor). The limit keeps the
demand on the decision-directed detector inside its linear range (about
+-90, 0.025 symbol) while the FFE follows, and it must leave room for the
largest bias that the offset has to absorb. ``dd_enable`` is asserted only while
the startup machine is in Data and the equalizer mode is not Train (see
Startup machine). The partner sends codewords precoded with its live set from
its entry to Data, and the equalizer stays in Train until the announced block,
so the mean and the offset are never learnt on the codewords before it.

Around a fallback the decision-directed path is held (``dd_hold``). While it
is held, the detector forms no error and restarts its sum, an error that
leaves it is dropped, every S2 error is taken with the gains of the current
gear as in Train, and ``D`` and ``O`` keep their values. The loop takes an
error of 0 as the hold begins, so the proportional step of the last
decision-directed error does not last until the next pilot. When the hold ends
the path resumes from the held ``D`` and ``O``. The startup machine holds the
path from the third failed codeword in a row that the decoder releases in
Data while a fallback can follow (see Startup machine) until the next good
codeword, or, if a fallback starts meanwhile, until the fallback ends.

The hold guards the loop against a live bank that no longer fits the channel.
Its decisions are then mostly wrong, and at ``DD_KP`` 1 a single
decision-directed error from them can move the phase by a symbol, so the hold
must start well before the block start at which the fallback starts. One or
two failed codewords come from a bad pilot or a clock step, where the path
must stay on, so a shorter run does not hold it. The errors of the three
codewords before the hold still move the phase, by up to 0.11 symbol at full
size in the C model, while every codeword fails anyway until the new set is
live. A fallback without such a run, for example after the SNR falls while
the live sets still decode, keeps the path on, because its decisions are good
and the pilots alone let the phase wander more. The held ``O`` stays valid for
the bank that the fallback makes live. ``O`` absorbs the difference between
the zero of the decision-directed detector and the settle point of the pilots
(a detector bias or ``DD_BIAS``). The new bank is trained on S2 at the phase
that the pilots hold during the hold, and at the phase where the FFE was
trained the detector reads zero whatever the response, so that difference is
the same for both banks. Restarting ``O`` from 0 instead would make the loop
walk by the bias until ``O`` has taken it up again.

The noise of ``O`` sets how much the settle point wanders. One S2 pilot error
scatters by about 0.03 symbol at 25.01 dB, and the running mean with weight
``2^-k`` passes ``sqrt(2^-k / (2 - 2^-k))`` of that, so:

.. list-table:: Noise of the offset at 25.01 dB
   :header-rows: 1

   * - ``DD_TRACK``
     - Time constant, S2 pilots
     - Noise of ``O``, symbol
   * - 2
     - 4
     - 0.011
   * - 3
     - 8
     - 0.008
   * - 4
     - 16
     - 0.005

The decision-directed path follows ``O`` within a few hundred symbols, so the
noise of ``O`` reaches the sampling phase in full. The reset value 4 takes a
quarter of the 2% target and follows a change of the settle point, or absorbs
a detector bias, within about 16 pilots (1.1 blocks).

Tracking and clock steps
~~~~~~~~~~~~~~~~~~~~~~~~

After lock the RMS timing error is at most 0.02 symbol, measured over at least
4 full blocks, at both ends of the link, on both fiber channels. In Data the
mean timing error of every block stays within 0.02 symbol, and the block means
from the third block of data mode on stay within 0.005 symbol of each other,
also with a decision-directed bias of 64 (``DD_BIAS``) switched on at data
mode. The loop tracks a step of the partner's transmit clock of up to 20 ppm
anywhere in the range of -100 to +100 ppm without losing timing lock, block
timing or a frame. A larger step can take timing lock or block timing down,
and the link then relinks on its own and is back in Data within 16 blocks of
the step. No step in that range corrupts or duplicates a frame, because a
break in block timing drops the codewords it cuts (see Breaks in block
timing).

The S2 pilots are 16,128 symbols apart (20.2 kHz). The gains follow from the
figures below.

.. list-table:: Figures behind the loop gains
   :header-rows: 1

   * - Figure
     - Value
   * - phase drift between pilots at 1 ppm of residual frequency error
     - 0.016 symbol, so 2% needs the frequency within 1.24 ppm
   * - phase drift between pilots after a 20 ppm step
     - 0.32 symbol
   * - loop bandwidth on the pilots at gear 2 (9, 13)
     - about 0.6 kHz, one thirtieth of the pilot rate
   * - decision-directed error rate
     - one per 261 symbols (1.24 MHz)
   * - lag during a 20 ppm step, ``DD_KP``, ``DD_KI`` at reset
     - 0.009 to 0.010 symbol at ``DD_KP``, ``DD_KI`` = 1, 6, for a
       decision-directed gain of 1.05 to 1.4 per symbol (0.16 to 0.21 symbol
       at 6, 13)
   * - noise of ``O`` at ``DD_TRACK`` = 4
     - 0.005 symbol

A loop on the pilots alone cannot hold a 20 ppm step within 2%, because the
phase moves 16 times the target between two pilots. The decision-directed
errors carry the step instead, and their gains are chosen so that the lag
stays within the linear range of their detector. The FFE tracks slowly against
that loop (``EQ_TRACK.SHIFT`` = 14), so that it does not re-equalize a phase
change before the detector has seen it. The figures measured on the whole link are given in the
document *Acquisition and timing recovery* (section *Loop and tracking
equalizer in Data*).

Unit interfaces
---------------

Every unit of the DSP moves one symbol per cycle with no backpressure. A
stream carries a valid bit and, in the receiver, the position tag.

Transmit data request
~~~~~~~~~~~~~~~~~~~~~

``qph_tx_framer`` owns the block schedule. For every data symbol it issues a
request (``qph_pkg::tx_req_t``) exactly ``TX_DATA_LEAD`` cycles (14) ahead of
the cycle in which the symbol is selected onto the DAC word. The request
carries the symbol's codeword index, its symbol index in the codeword and the
flags ``blk_first`` (first data symbol of the block), ``sb_first`` (first symbol
of a data sub-block), ``cw_first`` and ``tap_switch`` (the block in which a new
THP set goes live). ``qph_mlcc_enc`` answers with the symbol after exactly
``ENC_LAT`` cycles (8), and ``qph_thp`` with the DAC word after exactly
``THP_LAT`` cycles (6), each passing the request along.

Payload bits
~~~~~~~~~~~~

``qph_mlcc_enc`` pulls the payload from ``qph_pcs_tx``. The PCS always shows
the next seven scrambled stream bits (bit 0 first). In a cycle in which the
encoder takes bits it asserts ``take`` with the count (7 or 3) and the flags of
the point (first point of the block, first point of a data sub-block). When the
point is the first of a block, the PCS restarts its scrambler before these bits
and the bits shown already carry the restarted sequence. The PCS never runs dry,
because it sends idle blocks when its client FIFO is empty.

Receive position tag
~~~~~~~~~~~~~~~~~~~~

``qph_acq`` creates the tag (``qph_pkg::rx_tag_t``) when it finds S1, and each
unit delays the tag with its data, so no other unit keeps a block counter. The
tag gives the sub-block kind, the sub-block index (0 to 27 for data and for
small sub-blocks), the small sub-block number within its kind (``k`` of PHSk or
S2k), the symbol index in the sub-block, and in data the codeword and the
symbol index in the codeword. ``blk_start`` marks symbol 0 of S1.

The S1 correlation peaks at the sample where the channel's main cursor lands.
``qph_acq`` gives that sample the tag of S1 symbol ``143 + MAIN_LAG``, where
``MAIN_LAG`` is a register. When it equals the lag of the main cursor in the
channel estimate, the tag of every ADC word names the symbol whose channel tap
0 falls on that word, which is the convention of the C model and of the FFE
main-tap delay. Software must load ``MAIN_LAG`` with the FFE set designed for
the same channel estimate. With ``EQ_ADAPT.EST_SELECT`` set, the lag from the
equalizer's own channel estimate replaces ``MAIN_LAG`` once the first estimate
is published (see :doc:`equalizer`, section *Channel estimate*).

Codewords that arrive while the link is not up are decoded as failed, so their
65-bit blocks become error blocks, and they are not counted as failed or
corrected codewords. A partner in S1-only sends zero data sub-blocks, which
would otherwise reach the client and the counters as noise.

Decoder streams
~~~~~~~~~~~~~~~

``qph_msd1`` sends four hard bits per point to ``qph_bch_dec`` (stream bit
``4k`` in bit 0), with the first and last point of each codeword flagged, the
codeword tag (``qph_pkg::cw_tag_t``: first codeword of a block, codeword number
in the block) and the number of the level-2 buffer slot that holds the
codeword's points. ``qph_bch_dec`` releases the corrected bits one point a cycle
for 494 consecutive cycles, with the failure flag, the corrected-bit count, the
tag and the slot on the first point. ``qph_msd2`` reads the level-2 point of
each released point from the buffer in ``qph_msd1`` by slot and point index and
gets it a fixed two cycles later.

Breaks in block timing
~~~~~~~~~~~~~~~~~~~~~~

Block timing can be lost, restarted or moved while codewords are in flight, for
example when the partner goes silent, when it resets, at a relink or after a
clock step with the loops closed. The receive datapath treats every such event
as a break in the codeword stream and applies one rule to it: a codeword whose
symbols were interrupted is never released, the frame that the break cuts
leaves the client port with ``rx_er``, and the stream starts again at the first
whole codeword after the break.

``qph_msd1`` decides where a break falls. While a codeword is open (its point 0
has been sent and its point 493 has not), the next data symbol of that codeword
must arrive in every cycle, with the same sub-block and codeword number and the
next symbol index. Any other input is a break, and so is any cycle without a
valid tag once a codeword has been sent since the last break. A codeword that
does not follow the previous one in the block schedule is also a break, and is
dropped with it. At a break
``qph_msd1`` drops the open codeword, gives its level-2 slot back to the next
codeword and pulses ``hb_cut`` for one cycle, never together with a point. A
first coordinate is kept only for the symbol right behind it, so a point is
never paired across a break.

``qph_bch_dec`` drops the open codeword at ``hb_cut``. The dropped codeword
takes no hard-bit slot, so the decoder and the level-2 buffer keep the same
slot order, and the codewords already complete are decoded and released as
usual. The decoder then sends one mark, ``dec_cut``, behind the last whole
codeword that arrived before the break. The mark comes with that codeword's
point 493, or alone once that codeword has left, and always before the next
codeword's point 0. Breaks with no whole codeword between them share one mark,
and a break before the first whole codeword after reset gives none.

At the mark ``qph_msd2`` drops the bits of the partial 65-bit block, forgets
its 65-bit phase and any header phase not yet taken, and ends a frame that is
still open. It releases the group it was holding with ``rx_er`` on the frame's
last byte and follows it with a group of idle bytes, so the client port ends
the frame at once rather than when timing returns. Nothing is delivered after a
break until a new header phase has been taken at a block start, and the first
65-bit block after it is dropped, as after reset (see Bit stream, phase and
scrambler).

A break changes no counter. The elastic buffer runs empty while the stream is
broken. The first group written after the new phase has been taken starts the
buffer again as after reset: the client-side reader stops at it, sends idle
bytes until the fill reaches its start level, and then runs on, which puts
the fill at its set point at the first long gap. The receive path stays down
until the reader runs again (see Link up), so the link is still down while the
buffer refills and the codewords of that time carry no client data.

Link controller and startup
---------------------------

The startup machine lives in ``qph_link``. Its state is sent in every header,
and its transmit-side actions reach the framer through a configuration
handshake. The framer owns the switch countdown.

.. list-table:: Startup states
   :header-rows: 1

   * - State
     - Transmitter sends
     - Receiver does
     - Leaves when
   * - S1-only
     - S1 in every block, zeros elsewhere
     - AGC, S1 search, coarse frequency
     - its block timing is confirmed
   * - Train
     - S1, S2 and headers, zero data sub-blocks
     - locks the timing loop on S2, trains the FFE and the feedback filter on
       S2, decodes headers
     - its own timing is locked, its equalizer has converged and the
       partner's headers are good
   * - Offer
     - as Train, with the THP set offered in the header
     - waits for the partner's offer
     - the partner's offer is received, THP is loaded and the countdown started
   * - Data
     - codewords precoded with its live set from the entry to Data
     - switches to data mode at the block the partner named
     - see fallback and relink

Startup machine
~~~~~~~~~~~~~~~

The machine runs on its own while ``LINK_CTRL.AUTO_START`` is set, which it is
after reset, so two ends start up without software. Setting the bit restarts
the machine from S1-only (this is not counted as a relink). While the bit is
clear, the state is Data when ``MODE.FORCE_DATA`` is set and block timing is
present, and S1-only otherwise, the equalizer mode is Fixed, no offer is sent
and nothing is loaded. An end that has lost block timing therefore sends
S1-only blocks in this mode too, which its partner sees as a failed header
(see Link up).
For ideal-sampling operation with loaded sets you must clear the bit before you
set ``MODE.FORCE_DATA``.

The machine moves at most one state a cycle:

* S1-only to Train when block timing is present. ``train_restart`` is pulsed
  for one cycle as the machine moves to Train, again in the cycle after
  timing lock rises in Train, again at a partner reset in Train (see
  Header failures and partner resets), and again in Train when the
  equalizer's ``pilots`` flag rises, which is the partner returning from
  S1-only or starting to send (see Partner pilots). This restart does not
  depend on any header from the partner, because an equalizer that has not
  trained decodes none. The timing loop locks on the partner's S2
  pilots, which the partner sends only once it has left S1-only itself, so
  waiting for timing lock in S1-only would hold both ends there.
* Train to Offer when the equalizer reports both ``converged`` and
  ``offer_valid``, timing lock is high and was high in the cycle before, and
  the last header message from the partner was good. The
  offered taps are taken from the report and numbered one above the partner's
  live set (``tx_set`` of its headers, modulo 16).
* Offer to Data in the cycle after the machine loads the partner's offer.

The equalizer clears its report two cycles after ``train_restart``, so a
report that comes from training before the restart is still shown in the cycle
after the pulse. The machine therefore takes no report from the pulse until the
report has shown ``converged`` low, in Train and in the retrain step of a
fallback alike.

In Offer and Data the header carries ``offer_valid`` with the set offered last.
The equalizer mode is Train in Train and Offer, and in Data it is Data once the
partner's live set is the offered set number (Train before that, Fallback
during a fallback). ``dd_enable`` is asserted for the timing loop in Data
while the equalizer mode is not Train, so the decision-directed detector starts
with the partner's first precoded codewords. Asserted from the start of Data,
it would learn for several blocks on zero data sub-blocks.

``dd_hold`` is asserted only with ``dd_enable``. It rises in the cycle after
the third failed or silent codeword in a row is released while the machine
runs on its own, ``LINK_CTRL.FALLBACK_ENABLE`` is set and the link is up. A
good codeword restarts the count. ``dd_hold`` falls in the cycle after a good
codeword is released while no fallback is in progress or starting, in the
cycle after a fallback ends (complete, abandoned in the retrain step, or at
the end of the hold that follows an abandoned offer step), and when the
machine leaves Data. A run that reaches three in the cycle in which a
fallback ends keeps it asserted.

Each state other than S1-only has a timeout in receive blocks:
``TRAIN_TIMEOUT`` in Train, ``OFFER_TIMEOUT`` in Offer and ``DATA_TIMEOUT`` in
Data. The count starts at zero in the cycle the state is entered and steps at
a block start tag at the equalizer output only when the partner is abreast,
which means that the last header message was good and reported the local state
or a later one. In Data the count is held at zero while the link is up. A count
that reaches a non-zero timeout relinks.

A partner that is behind is waited for without a limit, because a restart of
the end that is ahead cannot help the partner on, and the S1-only blocks of
the restart leave the partner without pilots. The partner's own count runs while it
is behind and restarts it if it cannot progress. An end that waits in Offer
counts no block in practice, since a partner in Offer or Data offers its set
and the load ends Offer at once.

Partner pilots
~~~~~~~~~~~~~~

A partner in S1-only, or one that has stopped sending, leaves zeros at the S2
positions. Training that adapted on them in its last gear takes many blocks to
recover, so ``qph_eq`` decides from its own input samples whether the partner
sent each header sub-block. Its output cannot tell, because a restarted
equalizer shows nothing until it has trained.

The equalizer sums the magnitudes of the samples at the 128 active symbols of
every small sub-block. The sum of an S1 becomes the reference when all its
active symbols were taken with no cycle without a sample in between. A header
or S2 sub-block is loud when all its active symbols were taken that way, a
reference has been taken since reset, and four times its sum is at least the
reference. At the last active symbol of PHSk the flag ``pilots`` is set when
PHSk is loud, or when the last S2 sub-block was loud and the header sub-block
before that S2 was not. It is cleared otherwise. The flag is 0 after reset and
keeps its value between header sub-blocks, so in every block the flag that
PHSk left is in force over S2k.

The second term serves a partner whose ``HDR_AMP`` is below a quarter of its
``PILOT_AMP``. Its headers are never loud, but its S2 sub-blocks are, so the
flag is set from its second S2 sub-block on. A partner that stops sending is
still found at the first quiet header, because the header before it was loud.
The flag is decided on the S2 sub-blocks rather than by a legal range of the
two registers because the flag for S2k must be known before the first update
of S2k, and an S2 sub-block is compared with S1 at the same amplitude. A range
would also forbid the weak headers that you may set to test header failures.
With headers below a quarter, one silent S2 sub-block is still trained when
the partner stops, because a quiet header cannot be told from a weak one.

An S2 sub-block trains only while ``pilots`` is set. While the flag is
clear, the S2 positions make no LMS update and the sub-block does not count
towards the next gear, in every mode and bank. The error measure still takes
its positions, so a block with a silent S2 sub-block does not count towards
convergence. The channel estimate skips such a sub-block as well, so a block
with one publishes no estimate and the last estimate stays in force.

In Train the rise of ``pilots`` restarts training (see above). In Offer and
Data the machine does nothing when the partner's pilots return, because the
silent blocks did not train the equalizer and the offer made from it still
holds. A partner that returns with an earlier state than it reported before
is a partner reset (see Header failures and partner resets).

THP exchange
~~~~~~~~~~~~

In Offer and Data the machine loads an offer from a good partner header that
reports Offer or Data with ``offer_valid`` set, when it has loaded nothing since
it last entered Train or when the header's ``offer_set`` differs from the set it
loaded last. The load passes ``offer_set`` and ``offer_taps`` to the own
transmitter as a THP commit. The framer announces the switch with the countdown
of ``MODE.COUNTDOWN_LEN`` and THP takes the taps at the announced block. The
partner's equalizer applies the matching FFE set at the same block through the
countdown in the headers, as for a commit over management.

The machine owns the THP set while ``LINK_CTRL.AUTO_START`` is set. A THP commit
from management is then refused in every state, as a commit that meets a
pending switch is, and never reaches the framer. A load is never refused. A
load that meets a pending switch (an earlier load still counting down) or a tx
reset waits and is committed as soon as the framer is free, and a newer load
replaces a waiting one. The partner's fallback waits for exactly the set it
offered, so a lost load would end in the offer timeout.

Link up
~~~~~~~

Each end keeps two states. The receive path is up (``rx_up``) while the end
delivers the partner's codewords to its client, and the link is up while the
end also sends client frames to the partner. Every header carries the sender's
receive state in its ``rx_up`` bit, so an end sends frames only to a partner
that reports that it receives them.

The receive path is up while every one of these conditions holds:

* the local state is Data and block timing is locked;
* the partner's last good header reports Data;
* the header failure run (see below) is below ``RELINK.HDR_FAIL``;
* the failed-block run (see below) is below ``RELINK.FAIL_BLOCKS``;
* no silent codeword is waiting in the decoder;
* the receive PCS can deliver: it has taken the 65-bit phase from a header,
  and its elastic buffer has been refilled to its start level since the last
  break in block timing, rx reset or client reset, with the reader running
  from there;
* the receive path is already up, or at least ``LINK_UP_RUN`` codewords in a
  row have been released by the decoder without failure while the first three
  conditions held.

A codeword breaks the run when the decoder fails it or when it was silent. A
failed codeword does not take a receive path that is up down. Its 65-bit
blocks are lost instead, so the frame that it cuts ends at once with ``rx_er``
and nothing is delivered until the next start in a codeword that decoded (see
Failed codewords). The receive path goes down in the cycle after any of the
first six conditions stops holding. It comes back once all of them hold again
and the run is complete, so a run that no failed or silent codeword broke
while the receive PCS refilled needs no restart.

The receive PCS condition is what makes the partner's first frames safe. The
header that first reports ``rx_up`` is sent only once the phase is known and
the buffer is back at its set point, so every frame that the partner sends in
answer arrives intact, and none meets an empty buffer at nominal clocks. After
a break in block timing, with a partner that answers at once, the receive path
comes up a little over one block after block timing returns, because the
phase of a block is sent in the header of the block before it.

The link is up while every one of these conditions holds:

* the receive path is up;
* a good partner header that arrived after the own receive path last went
  down reports ``rx_up``, and no later good header reports it clear;
* the own transmitter is out of reset, and a good partner header that arrived
  after the last tx reset ended has reported ``rx_up`` clear.

The link goes down in the same cycle as the receive path, and in the cycle
after either of the other two conditions stops holding. An rx reset alone
does not start the wait that follows a tx reset. While the
link is down the transmitter discards client frames and counts them, before
the first link up as after a link drop. A frame that is open at the client
transmit port when the link goes down ends with an error code on the line and
is counted once, as cut. ``LINK_STATUS.LINK_UP`` shows the link and
``LINK_STATUS.RX_UP`` the receive path.

An end's link comes up a little after its receive path, once the partner's
header reports the partner's own receive path up. A report received before
the own receive path last went down is not used. The cause of the fall often
takes the partner's receive path down as well (an rx reset of the partner, or
the S1-only blocks that this end sends without block timing), and the
partner's headers show that only later. ``LINK_STATUS.PARTNER_RX_UP`` reads
clear from the fall until the next good header. The header fields are taken
at the block start of the sender, and the message is decoded after its last PHS
arrives, so the report reaches the end between one and two blocks after the
partner's receive path came up. Before that report the end keeps discarding
and counting client frames, and none of them reaches a partner that does not
yet deliver them. When the partner's receive path goes down again, frames that
the end sends until the next header reports it are lost at the partner with
their blocks, which the partner counts in ``BLK_ERR``. That happens only when
the partner has lost the line (lost block timing, failed headers, silence or a
failed-block run) or left Data, and then the partner's header is late or
already reports an earlier state.

The link of an end is up only while its transmitter runs the block schedule
that the partner last locked to. A tx reset moves the schedule, so the link
goes down within three rx cycles of the reset (the tx reset reaches the rx
domain through a two-stage synchronizer). The partner keeps reporting
``rx_up`` until it notices the move, and frames sent in that time would be
lost. The link therefore stays down after the reset until a good partner
header reports ``rx_up`` clear. The partner's receive path goes down when it
finds the line silent or its header failure run reaches its limit, and it
comes back only after the partner has found the new schedule. This holds
whether or not the own block timing was locked at the reset, and it needs no
report that the partner would not send: at power-up every header reports
``rx_up`` clear until its sender's receive path is up. A tx reset leaves the
own receive path up, so frames that the partner sent before it noticed the
move are still delivered. The wait ends only with a good header. If every
partner header fails between the partner finding the new schedule and its
receive path coming up, the link stays down until ``DATA_TIMEOUT`` relinks,
or, with ``LINK_CTRL.AUTO_START`` clear, until the partner's receive path goes
down again.

While the receive path is down every released codeword is decoded as failed
and delivers nothing to the client. A bit is taken as released while the
receive path is down when the receive path was down at the first point of its
codeword, or at its own point or any earlier point of the same codeword. A
65-bit block that holds such a bit is lost, as a block of a failed codeword is
(see Failed codewords). The first one ends a frame that is still open, with
``rx_er`` on its last byte, and this block and every later one leave the
client port as idle bytes, never as data or false carrier, until a start block
arrives among the blocks of the codewords released with the receive path up.
The blocks are counted in ``BLK_ERR``. Because block timing is a condition of
the receive path, a break in block timing ends the open frame by this rule
before its mark arrives (see Breaks in block timing).

At the client ports this gives the following rule, which holds in both
variants. A frame that is open when the receive path goes down ends within
10 µs of the rx cycle in which the receive path goes down, with ``rx_er`` on
its last byte in variant A and with ``tlast`` and ``tuser`` on its last beat in
variant B (with ``m_axis_tready_i`` held high). From then until the receive
path is up again the port delivers nothing: ``rx_dv`` and ``rx_er`` stay low in
variant A, and ``m_axis_tvalid_o`` stays low in variant B. The frame counts
once in ``STAT_RX_FRAMES`` and ``STAT_RX_BAD_FRAMES``.

A codeword is silent when fewer than 256 of its 988 symbols leave the equalizer
with a magnitude of 2 symbol units or more (``|Z| >= 256`` in the FFE output
format). A partner in Data sends symbols whose magnitude is 1 or more and
mostly 3 or more, while a partner in S1-only or Train, or one that has stopped
sending, leaves only noise. This check is needed because the all-zero word belongs to
the level-1 code. Zero data sub-blocks therefore decode without failure, and
after the descrambler they carry the scrambler sequence, which can look like
frames. Silence is decided at the last symbol of the codeword, and the receive
path goes down within three cycles. The decoder releases the codeword at least
600 cycles later, so no codeword of a silent partner reaches the client. A
codeword cut by the loss of block timing is dropped (see Breaks in block
timing).

The header failure run counts failed header messages in a row. It is held at
zero while block timing is lost and, when the machine runs on its own, while it
is in S1-only. It counts only after the first good header since it was last
held, and it returns to zero with every good header. A run at
``RELINK.HDR_FAIL`` (0 is taken as 1) holds the receive path down until the
next good header.

The failed-block run counts receive blocks, from one block start tag at the
equalizer output to the cycle before the next, in which the decoder released
at least one codeword and every released codeword failed or was silent. It
counts only while the receive path is up and no fallback is in progress
(``LINK_MONITOR.FALLBACK``), and is held at zero otherwise, because a fallback
retrains while every codeword may fail and ends on its own timeouts. A block
with a good codeword returns it to zero, and a block without a released
codeword leaves it unchanged. A run at ``RELINK.FAIL_BLOCKS`` (0 is taken as 1,
reset value 2) takes the receive path down, which returns the run to zero, and
relinks when the machine runs on its own (see Relink). With
``LINK_CTRL.AUTO_START`` clear the receive path then comes back with the next
run of ``LINK_UP_RUN`` clean codewords. With the receive path up a direction in
which every codeword fails would otherwise stay up for good, and the fallback
cannot help it, because a fallback needs the link-quality monitor and a working
header path.

Header failures and partner resets
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An end that is ahead in startup waits for its partner. Two rules keep the
relink triggers from firing during normal startup, when the partner may still
be in S1-only and send no header at all:

* Header failures count towards the run only after the first good header since
  the local machine left S1-only (see Link up). Before that, a missing or bad
  header is normal and changes nothing.
* A partner reset is a good header that reports an earlier state than the
  previous good header since the local machine left S1-only (for example Data
  followed by Train). A partner that reports a state behind the local one, but
  not behind its own previous report, is simply behind and is waited for.
* A partner reset relinks only in Offer and Data, where the local end holds
  a load from the partner or waits for one, and that relink goes back to
  Train, not to S1-only (see Relink). In Train nothing depends on the
  partner's earlier state, so a partner reset there only restarts training
  (see Startup machine). S1-only blocks of the local end would take the
  pilots from the partner while it trains again, and its timing loop and
  equalizer would drift without them.

Fallback
~~~~~~~~

Fallback keeps timing and traffic. The link-quality monitor sums, over the
codewords that the decoder releases from one receive block start (the block
start tag at the equalizer output) up to the cycle before the next, the
corrected bits of every good codeword and 32 for every failed or silent
codeword. At each block start the sum ``E`` of the block just ended gives the
link-quality figure ``255 - min(255, floor(E / 16))``, which is sent in the
header and shown in ``LINK_MONITOR.QUALITY``. The figure is 255 after a reset
and the sum restarts while block timing is lost.

A fallback starts at a block start whose figure is below
``QUALITY_THRESHOLD``, when the machine runs on its own, is in Data with the
link up, ``LINK_CTRL.FALLBACK_ENABLE`` is set and no fallback is in progress.
It has two steps, and the state stays Data throughout:

#. Retrain. The equalizer mode is Fallback and ``train_restart`` is pulsed.
   ``qph_eq`` adapts its training bank on S2 while the live bank serves data.
   The header carries ``fallback_req``. The step ends when the equalizer
   reports an offer, which is taken as the new offer with a set number one
   above the partner's live set.
#. Offer. The header offers the new set. The partner loads it (see THP
   exchange) and announces the switch with its countdown. The fallback is
   complete at the block where the partner's live set becomes the new set
   number, and ``FALLBACK_COUNT`` counts it.

A step that lasts ``TRAIN_TIMEOUT`` (retrain) or ``OFFER_TIMEOUT`` (offer)
receive blocks without ending abandons the fallback, and the link keeps its
live sets. The offer step counts no block while the partner's headers count
down to the offered set number, because the partner is then committed to the
switch. A fallback abandoned in the offer step takes its offer back, so the
header again offers the set number and taps that it offered before the
fallback.

``qph_eq`` keeps two banks of FFE and feedback taps. The live bank serves data
and header symbols. The training bank is used and adapted only at S2 positions
during fallback. At the block that the partner's countdown names, the two banks
swap in equalizer mode Fallback, so live traffic never runs on a half-trained
pair and the set that was live stays in the training bank.

A partner may have loaded the offer before it saw the offer taken back. It
then still counts down to the withdrawn set, and afterwards to the live set
again, because the offer it sees differs from the set it loaded last. The
countdown to the withdrawn set starts at the latest three receive blocks after
the last header that offered it. An abandoned offer step is therefore followed
by a hold, in which the header offers the live set, the equalizer mode stays
Fallback and no fallback starts. In the hold the equalizer follows every
countdown of the partner to the set in its training bank, which is the
withdrawn set before the first switch and the earlier live set after it, so no
codeword fails at either switch. The hold ends at a block start at least four
receive blocks after it began, when the partner's live set is the set offered
and no switch is pending. ``LINK_MONITOR.FALLBACK`` and ``fallback_req`` are
clear in the hold, and a switch in it does not count in ``FALLBACK_COUNT``.
The equalizer mode then returns to Data.

Relink
~~~~~~

When the machine runs on its own and is not in S1-only, it relinks in the
cycle after the first of these triggers holds, and ``LINK_MONITOR.CAUSE``
takes the code of the first one in this order:

.. list-table:: Relink triggers
   :header-rows: 1

   * - Code
     - Trigger
   * - 1
     - timing lock is low in Offer or Data, or the timing loop pulses loss of
       lock
   * - 2
     - block timing is lost, which ``qph_acq`` reports after ``RELINK.S1_MISS``
       blocks without S1
   * - 3
     - the header failure run reaches ``RELINK.HDR_FAIL``
   * - 4
     - a partner reset in Offer or Data
   * - 5
     - the timeout of the current state (see Startup machine)
   * - 6
     - the failed-block run reaches ``RELINK.FAIL_BLOCKS`` (see Link up)

Every relink increments ``RELINK_COUNT``. A relink on a partner reset (code 4)
returns the machine to Train instead of S1-only, because the local block
timing and timing lock are intact. It pulses ``train_restart`` as every entry
to Train does, and the machine loads the partner's next offer as if it had
left S1-only. Every other relink restarts ``qph_acq``, which
returns to search in the next cycle. Block timing therefore falls, the timing
loop opens with its lock cleared and keeps its frequency word. The loop closes
again at the next confirming S1 and adds the coarse frequency estimate of that
S1. S1 is sent in
every state, so neither side waits for the other to relock.

Coefficient sets under management
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In ideal-sampling operation the management registers load the FFE, the
feedback set and the THP set, and force the machine into Data with the timing
loop held. A THP commit starts the countdown, and the set goes live at the
announced block. An FFE commit names the partner THP set number that it belongs
to. It only arms the new FFE and feedback sets, which ``qph_eq`` applies at the
block where the partner's header countdown brings that set number live, or at
the next block start when the partner's header already reports that set in use
with no switch pending. A commit for a set the partner neither announces nor
runs stays armed. Immediate application
at the next block start is a separate command, used when the partner does not
change its set (for example to load the first sets after reset).

Resets
------

Each clock domain has its own active-low reset input, asserted asynchronously
and released through ``qph_reset_sync``. The transmit datapath reset is an
exception: its assertion is also synchronized to ``clk_tx_i``, because the
management registers share that clock with their own reset. An asynchronous
assertion could clear a datapath event pulse just before a clock edge and leave
a management counter or control bit half updated. With a synchronous assertion
every flop that management samples changes only on a clock edge. Only while
``rst_tx_n_i`` and ``rst_mgmt_n_i`` are both low, as at power-up, is the
transmit datapath reset asserted at once.

The client datapath reset is also asserted on clock edges. ``rst_client_n_i``
passes a two-stage synchronizer, and the reset itself follows two cycles later,
which gives the GMII receive port time to mark a frame that the reset cuts. The
client clock must therefore run while ``rst_client_n_i`` is low. This holds at
power-up too, so the client datapath is in reset only from the fourth rising
edge of ``clk_client_i`` with ``rst_client_n_i`` low, and the client ports are
undefined before that edge.

.. list-table:: Reset of one domain alone
   :header-rows: 1

   * - Reset
     - Effect
   * - ``rst_tx_n_i``
     - The DAC word goes to zero, the framer restarts at its first state, the
       client FIFO is flushed on both sides and its write port is not ready until
       both sides are out of reset. Every frame whose first word and end were in
       the client FIFO, with the first word unread, is lost and counted in
       ``FRAME_DROP`` and ``STAT_TX_DROPPED``. A frame counts as read only once
       the transmitter has sent its start, also when the start word waits in
       the transmitter through a pause of the line. The client side learns of
       the reset and of the sent starts through synchronizers, so a frame whose
       start the transmitter sent less than one client cycle before the reset
       can be counted too. A frame that
       the client was still writing is counted in ``CLIENT_FRAME_CUT`` instead,
       also when its start has already reached the partner, which then
       receives it marked bad. The frames whose start the transmitter had sent
       earlier and that did not leave in a whole codeword are lost with the tx
       datapath without a count. Their starts lie in the bytes from the 65-bit
       block in which the cut codeword begins up to the rate adapter, which
       are at most 430 byte positions (423 at ``CW_PER_SB`` = 1): the codeword's
       3,150 payload bits, the bits of the next codeword already taken, and
       the gearbox, the 64B/65B encoder and the adapter's output and assembly
       registers. A frame whose last byte is in lane 7 of a client FIFO word
       and whose start is unread is lost without a count as well when the
       flush reaches the client side before the next word is written. At the
       top level, for each reset, the frames taken at the client transmit
       port up to the end of the reset and not received by the partner, intact
       or marked bad, differ from the increase of ``FRAME_DROP`` and
       ``CLIENT_FRAME_CUT`` by at most 7 for frames of 64 bytes or more (72
       bytes on the port with preamble and SFD). Frames start at least
       ``L`` + 8 bytes apart on the line, where ``L`` is the shortest frame on
       the port, preamble and SFD included, so for ``L`` of 8 or more the bound
       is ``floor(429 / (L + 8)) + 2``. Frames shorter than 8 bytes whose gaps
       put two starts in one client FIFO word are counted once per word (see
       known issues), and the difference can then exceed this bound. The link
       goes down within three rx cycles of the reset and comes
       back only after the partner has found the new block schedule (see Link
       up), so the frames taken in that time are discarded and counted as well,
       and none is sent on a line that the partner cannot decode. Registers
       keep their values, and every
       configuration handshake sends its word again when the domain leaves reset.
       The transmitter comes back with the THP set that was last live. Its first
       block is sent as in S1-only, because the startup state reaches the framer
       again only after that block has started, and the following blocks follow
       the startup state. The first block loads the taps of the live set at its
       first data symbol as a switch does, a switch that was still pending is
       dropped, and the headers carry the set in ``tx_set`` and ``next_set``
       with ``countdown`` 0 until the next commit. The block counter and the
       65-bit phase of the first block are 0, as after power-up, and the
       partner's receiver treats the new phase as any other mismatch (see Bit
       stream, phase and scrambler).
   * - ``rst_rx_n_i``
     - Acquisition restarts and the link goes down. The elastic buffer is flushed
       on both sides, a frame cut by the flush leaves the client port with
       ``rx_er``, and nothing already delivered is delivered again. The rx copies
       of the configuration are sent again when the domain leaves reset, so the
       link returns with the loaded taps without any MDIO write.
   * - ``rst_client_n_i``
     - Both client buffers are flushed. Every frame whose first word and end
       were in the client FIFO, with the first word unread, is lost and
       counted in ``FRAME_DROP`` and ``STAT_TX_DROPPED``. A frame that the
       client was still writing is cut and counted in ``CLIENT_FRAME_CUT``
       when the transmitter had not sent its start. A frame that the
       transmitter was sending ends bad on the line and is counted in
       ``TX_FRAME_CUT``. The client side learns of the sent starts through a
       synchronizer, and the flush reaches the transmitter two to three tx
       cycles after the client datapath reset. A frame whose start the
       transmitter sends from one client cycle before ``rst_client_n_i``
       falls to 4.8 client cycles after it is therefore counted twice, on the
       client side (``FRAME_DROP`` when written whole, ``CLIENT_FRAME_CUT``
       when still being written) and again in ``TX_FRAME_CUT``. The window
       opens at the last rising edge of ``clk_client_i`` before the fall, or
       at the first one after it for a frame still being written, and closes
       one tx cycle before the flush reaches the transmitter, at most 38.2 ns
       after the fall. A frame in flight on the line ends with an
       error code, and the client ports stay idle (``tready`` low in the AXI4-Stream
       variant) until both sides of each buffer are out of reset. The receive
       path is down from the reset until the elastic buffer has refilled (see
       Link up), and the partner stops sending frames once a header reports it. A frame that the
       GMII receive port is still delivering when the reset takes hold ends with a
       byte that has ``gmii_rx_er_o`` set. From the fifth rising edge of
       ``clk_client_i`` after ``rst_client_n_i`` falls until it rises again,
       ``gmii_rx_dv_o`` and ``gmii_rx_er_o`` are low.
   * - ``rst_mgmt_n_i``
     - The registers and the MDIO interface return to their reset values. The
       datapaths keep running, and the new register values reach them through the
       configuration handshakes.

The three domain resets never clear a register. The software reset bit resets
the datapaths of all three domains but not the registers. The cycles in which it
takes effect are given with the register map (Resets).

The AXI4-Stream adapters of variant B take their reset from
``rst_client_n_i`` alone, with the delay of the client reset of ``qph_core``,
so the software reset does not reset them. The transmit adapter also
holds ``tready`` low while the transmitter is in reset or the link is not up.
``qph_core`` brings both signals out in the client domain (``client_rst_n_o``
and ``client_tx_ready_o``, the second from a two-flop synchronizer of the tx
reset and of link up), so no beat is accepted that the core would discard.
Because the client reset of the core arrives four edges after
``rst_client_n_i`` falls, ``qph_axis_top`` also holds ``s_axis_tready_o`` and
``m_axis_tvalid_o`` low from the moment ``rst_client_n_i`` falls. It holds
``s_axis_tready_o`` low for ``rst_tx_n_i`` too, through a two-stage
synchronizer that asserts and releases on ``clk_client_i`` edges, because the
transmit adapter is not reset by the tx reset and its buffer must see every
change of ``tready`` on a clock edge. ``s_axis_tready_o`` is therefore low from
the second rising edge of ``clk_client_i`` after ``rst_tx_n_i`` falls. A beat
can still be taken at the first two edges, and it waits in the adapter's
buffer. Both holds are released two client edges after their input rises. The
transmit adapter's line ready is ``client_tx_ready_o`` with the hold of
``rst_tx_n_i``. While it is
low the adapter starts no frame from its buffer, and a frame that is open when
it falls ends in the next client cycle with an error byte, so no frame is
started toward a transmitter in reset and none is cut short without an error.
