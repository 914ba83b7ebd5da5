Transmit encoder and precoder
=============================

The data symbols of the transmit path are produced by two units that form one
fixed-latency pipeline behind the framer's data request. ``qph_mlcc_enc`` pulls
payload bits from ``qph_pcs_tx`` and answers each request with its PAM16 symbol
``ENC_LAT`` (8) cycles later. ``qph_thp`` scrambles the sign of that symbol,
precodes it and scales it, and delivers the DAC word ``THP_LAT`` (6) cycles
after the symbol. Each unit passes the request along with its output, so the
framer receives the word for a request exactly ``TX_DATA_LEAD`` (14) cycles
after it issued it. Neither unit has backpressure or a stall.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Function
   * - ``qph_mlcc_enc``
     - level split, Gray 16-QAM and 8-QAM maps, coset sum, coordinate interleave
   * - ``qph_bch_enc``
     - systematic encoder of the shortened BCH(1976, 1668), four bits a step
   * - ``qph_thp``
     - symbol scrambler, 16-tap THP, tap set switch, data power scaling

MLCC encoder
------------

Operation
~~~~~~~~~

A codeword arrives as 988 requests on consecutive cycles, and two requests form
one 2D point (``cw_sym`` even for the first coordinate). In the cycle of the
first request of a point the encoder takes its bits from the PCS. It asserts
``pay_take_o`` with ``pay_take7_o`` high for the 417 information points and low
for the 77 parity points. On the first point of a block it also asserts
``pay_blk_first_o``, and on the first point of a data sub-block
``pay_sb_first_o``. These outputs are combinational from ``req_valid_i`` and
``req_i``, and the PCS must show the restarted scrambler sequence on
``pay_bits_i`` in the same cycle as ``pay_blk_first_o``. Register the request
in the framer so that this path starts at a flop.

In the next cycle the four level-1 bits of an information point enter
``qph_bch_enc``, which divides by ``g(x)`` four message bits at a time in a
308-bit remainder register. The remainder is cleared on the first point of each
codeword (``cw_sym`` = 0). From point 417 on, the register shifts by four bits
a point instead, and its four highest bits are the level-1 bits of the point,
highest degree first. The last message bits enter the remainder two cycles
before point 417 reads its first parity bits, so no codeword buffer is
needed.

In the same cycle the point is mapped. The level-1 bits select the Gray 16-QAM
point, the level-2 bits select the 8-QAM point, and both coordinates of the
coset sum are registered. The coordinate is then selected by bit 0 of
``cw_sym`` and delayed to make up ``ENC_LAT``.

.. list-table:: Encoder pipeline, request in cycle ``t``
   :header-rows: 1

   * - Cycle
     - Work
   * - ``t``
     - payload bits taken, request registered
   * - ``t+1``
     - BCH step or parity shift, level split, maps, coset sum
   * - ``t+2``
     - coordinate selected for the request
   * - ``t+3`` to ``t+7``
     - delay
   * - ``t+8``
     - ``sym_valid_o``, ``sym_o`` and ``sym_req_o``

Ports
~~~~~

All ports are in the tx domain.

.. list-table:: ``qph_mlcc_enc`` ports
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
   * - ``req_valid_i``
     - in
     - ``logic``
     - data-symbol request from the framer
   * - ``req_i``
     - in
     - ``qph_pkg::tx_req_t``
     - request fields, valid with ``req_valid_i``
   * - ``pay_bits_i``
     - in
     - ``logic [6:0]``
     - next seven scrambled payload bits, bit 0 first in stream order
   * - ``pay_take_o``
     - out
     - ``logic``
     - the encoder takes bits in this cycle
   * - ``pay_take7_o``
     - out
     - ``logic``
     - with ``pay_take_o``, 1 for seven bits and 0 for three bits
   * - ``pay_blk_first_o``
     - out
     - ``logic``
     - with ``pay_take_o``, first point of a block
   * - ``pay_sb_first_o``
     - out
     - ``logic``
     - with ``pay_take_o``, first point of a data sub-block
   * - ``sym_valid_o``
     - out
     - ``logic``
     - ``sym_o`` holds a data symbol
   * - ``sym_o``
     - out
     - ``qph_pkg::pam_sym_t``
     - PAM16 symbol, an odd integer in [-15, 15]
   * - ``sym_req_o``
     - out
     - ``qph_pkg::tx_req_t``
     - the request of ``sym_o``

Precoder
--------

Sign scrambler
~~~~~~~~~~~~~~

The symbol scrambler restarts from its seed on the request with ``blk_first``
and steps once for every valid symbol. A scrambler bit of 1 negates the symbol.
The scrambled symbol ``V`` is registered before the loop.

Loop and timing structure
~~~~~~~~~~~~~~~~~~~~~~~~~

The filter is in transposed form. A chain of 15 registers holds exact partial
sums of taps 2 to 16, and the chain advances on every valid symbol with the
previous output ``X[n-1]``, one multiply and one add per register. The first
register then holds the whole sum of taps 2 to 16 for the current symbol. Only
the first tap is inside the one-cycle loop, which is one 15 by 9-bit multiply,
one three-input add and a bit slice:

.. code-block:: text

   S    = (-b1) * X[n-1] + A[n] + (V[n] * 2^15 + 1023)
   X[n] = S[19:11]

``A[n]`` is the negated partial sum from the chain. Negating the feedback turns
``16 V - F`` into a plain floor, so ``X`` is a slice of the sum with no
subtraction after the add. The constant 1023 is the rounding term ``2^10`` less
one, which converts the floor of the negated sum. Only bits 19 to 11 reach
``X``, so the loop add is 20 bits wide, and the result is bit-exact to the
formula of the specification. The negated first tap is formed, with one extra
bit, when a set is loaded.

The filter state (the previous output and the chain) is cleared when the first
symbol of a data sub-block enters the unit, one cycle before that symbol
reaches the loop. The symbol that is in the loop at that moment still uses the
old state.

Tap set switch
~~~~~~~~~~~~~~

The active set is loaded from ``taps_next_i`` in the cycle in which a request
with both ``blk_first`` and ``tap_switch`` enters on ``sym_req_i``, and the
first symbol of that block is the first one precoded with it. ``taps_next_i``
must be stable in that cycle and the cycle before it. ``tap_switch`` on other
requests of the block is ignored. The active set reads back on
``taps_active_o`` from the next cycle on. Reset clears the active set, so the
precoder is a plain modulo until the first switch.

Data power scaling
~~~~~~~~~~~~~~~~~~

The scale is applied after the loop and never inside it. The DAC word is
``X * scale`` rounded half up to integer DAC codes and saturated to the 9-bit
range. ``scale_i`` is sampled two cycles after the symbol enters. Change it
only while no data symbol is in flight, for example during a small sub-block.

.. list-table:: Precoder pipeline, symbol in cycle ``t``
   :header-rows: 1

   * - Cycle
     - Work
   * - ``t``
     - sign scrambler, tap set load, state clear
   * - ``t+1``
     - THP loop and chain update
   * - ``t+2``
     - product with the scale and rounding term
   * - ``t+3``
     - shift and saturation
   * - ``t+4`` and ``t+5``
     - delay
   * - ``t+6``
     - ``dac_valid_o``, ``dac_o`` and ``dac_req_o``

Ports
~~~~~

All ports are in the tx domain.

.. list-table:: ``qph_thp`` ports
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
   * - ``sym_valid_i``
     - in
     - ``logic``
     - data symbol from the encoder
   * - ``sym_i``
     - in
     - ``qph_pkg::pam_sym_t``
     - PAM16 symbol, odd
   * - ``sym_req_i``
     - in
     - ``qph_pkg::tx_req_t``
     - request of the symbol
   * - ``taps_next_i``
     - in
     - ``qph_pkg::thp_set_t``
     - set that goes live at the next switch, element 0 is b1
   * - ``scale_i``
     - in
     - ``qph_pkg::scale_t``
     - data scale, 256 for unit scale
   * - ``dac_valid_o``
     - out
     - ``logic``
     - ``dac_o`` holds a data word
   * - ``dac_o``
     - out
     - ``qph_pkg::dac_word_t``
     - scaled THP output in DAC codes
   * - ``dac_req_o``
     - out
     - ``qph_pkg::tx_req_t``
     - the request of ``dac_o``
   * - ``taps_active_o``
     - out
     - ``qph_pkg::thp_set_t``
     - set in use, for status

Assertions
----------

Both units check their latency and that the request leaves with its output. The
encoder also checks that the requests of a codeword follow one another without
a gap and that exactly 3,150 payload bits are taken per codeword.

A 9-bit wrap always lands in the modulo range, so the precoder checks the
arithmetic in front of it instead. In simulation it keeps the last 16 outputs
and recomputes ``16 V - F`` in direct form with the exact sum. Every loop output
must lie in [-256, 256) and equal that value modulo 512, and the first chain
register must equal the negated sum of taps 2 to 16. The DAC word is checked
against the scale formula in plain integers, and at unit scale it must equal
the loop output.

Testbenches
-----------

``tb_mlcc_enc`` acts as the framer and as the PCS. It reads random payload and
the expected symbols from ``vectors.txt`` in its build folder, which
``dv/tb/mlcc_enc/gen_vectors.py`` writes with galois's BCH(2047, 1739) and its
own implementation of the level split and the maps. ``make models`` runs the
script. The PCS model scrambles the stream with a sequence of its own that
restarts only on ``pay_blk_first_o``, so a block start flagged on the wrong
point corrupts the bits. ``tb_thp`` checks every DAC word against
``dv/tb/thp/thp_ref.c``, a C implementation of the scrambler, the THP formula
and the scaling, called through DPI.

.. list-table:: Test cases
   :header-rows: 1

   * - Case
     - Stimulus
   * - ``mlcc_enc/basic``
     - one codeword a sub-block, 160-cycle gaps
   * - ``mlcc_enc/full_sub_block``
     - eight codewords a sub-block, back to back
   * - ``mlcc_enc/short_blocks``
     - frequent block starts, random gaps
   * - ``mlcc_enc/back_to_back``
     - gaps of 0 to 3 cycles between sub-blocks
   * - ``mlcc_enc/reset_midrun``
     - reset inside a codeword, a request in the first cycle after it
   * - ``thp/real_unit``
     - b1 near 1.5 and tap sum near 2, unit scale
   * - ``thp/full_range``
     - taps uniform over the 14-bit range, random scale, a switch every block
   * - ``thp/extreme_taps``
     - every tap at -4 or just below 4
   * - ``thp/switch_midrun``
     - short blocks, switches with data flowing and gaps down to 0
   * - ``thp/gaps_random``
     - random gaps between sub-blocks
   * - ``thp/scale_sat``
     - scales that saturate at least 1,000 words
   * - ``thp/full_size``
     - eight codewords a sub-block
   * - ``thp/reset_midrun``, ``thp/reset_long``
     - reset of 2 and 12 cycles inside a sub-block, a request in the first cycle
       after it

Run them with ``make test`` or, for these two testbenches alone, with
``make models`` followed by ``python3 dv/run_tests.py mlcc_enc thp``.
