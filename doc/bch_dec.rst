Level-1 BCH decoder
===================

``qph_bch_dec`` corrects the level-1 hard bits of every codeword before level 2
is detected. It decodes the shortened BCH(1976, 1668, t=28) code defined in the
specification (section *Level-1 code*) and corrects up to 28 bit errors in a
codeword. The decoder is a fixed-latency pipeline of four stages with up to
three codewords in flight, so it keeps up with back-to-back codewords at the
full rate of one point every two cycles. There is no backpressure.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Function
   * - ``qph_bch_dec``
     - input register, hard-bit buffer, error mask, output sequencer
   * - ``qph_bch_syndrome``
     - 28 odd syndromes, one point a step
   * - ``qph_bch_bm``
     - inversionless Berlekamp-Massey, binary form
   * - ``qph_bch_chien``
     - Chien search over the 1,976 codeword positions, four a cycle
   * - ``qph_bch_dec_pkg``
     - decoder types and constants, GF(2^11) functions

How the decoder works
---------------------

Syndromes
~~~~~~~~~

The odd syndromes ``S_1``, ``S_3``, ..., ``S_55`` are computed while the
codeword streams in. Each accepted point applies one Horner step of four bits
to every syndrome, ``S = S alpha^4j + b0 alpha^3j + b1 alpha^2j + b2 alpha^j +
b3``, where ``b0`` is the first bit of the point. Every term is a constant
multiplication, so a step is an XOR network. The syndromes are final in the
second cycle after the last point is on the port.

Key equation
~~~~~~~~~~~~

``qph_bch_bm`` runs the simplified inversionless Berlekamp-Massey algorithm for
binary codes. It needs only the odd discrepancies, so it takes 28 iterations.
When it starts, the even syndromes are formed by squaring (``S_2j = S_j^2``,
a constant linear map for each), and ``S_1`` to ``S_55`` are loaded into a
shift register that moves two places per iteration. Each iteration takes three
cycles and shares one general GF(2^11) multiplier per coefficient of the error
locator ``Lambda``:

#. The 29 products ``Lambda_i S_(2r+1-i)`` are registered.
#. The discrepancy ``delta`` is the XOR of the products. The products
   ``gamma Lambda_i`` are registered.
#. ``Lambda`` becomes ``gamma Lambda + delta B``.

``Lambda`` starts as 1, ``B`` as ``x`` and ``gamma`` as 1, and ``r`` counts the
iterations from 0. When ``delta`` is nonzero and the register length ``L`` is
at most ``r``, the third cycle also sets ``B`` to ``x^2`` times the old
``Lambda``, ``gamma`` to ``delta`` and ``L`` to ``2r + 1 - L``. Otherwise ``B``
is multiplied by ``x^2``. ``deg Lambda`` never exceeds ``L``. The algorithm
takes 84 cycles and one cycle to load.

Root search
~~~~~~~~~~~

Stream position ``p`` has the locator ``alpha^(1975-p)``, so ``Lambda`` is
evaluated at ``alpha^(p+72)``. ``qph_bch_chien`` loads the terms
``Lambda_i alpha^72i`` and evaluates ``Lambda`` at four consecutive positions
per cycle, multiplying term ``i`` by ``alpha^4i`` after each group. The 494
groups follow stream order. The four zero flags of a group are the error mask
of one point and are shifted into one bank of the mask, and the roots are
counted. The search covers only the 1,976 real positions, so a root in a
shortened position is never counted.

The codeword is corrected when ``L`` is at most 28 and exactly ``L`` roots are
found. Otherwise decoding has failed. Because ``deg Lambda`` is at most ``L``,
this also fails a locator whose degree falls short of ``L``, and a locator with
roots in shortened positions. The number of bits corrected is ``L``.

Output
~~~~~~

The hard bits are written into a single-port RAM (``qph_ram_1p``) of three
slots of 247 words of 8 bits, two points a word. A slot is taken when the last
point of its codeword arrives and is freed after the last output point. The
output sequencer starts in the cycle after the search has finished. It reads
one word every other cycle, shifts the mask bank out four bits a cycle and
releases the 494 points on 494 consecutive cycles. A write that meets a read
waits one cycle in a holding register.

A failed codeword is released exactly as received, with ``dec_fail_o`` set and
``dec_count_o`` zero. The decoder therefore releases either a codeword of the
code or a flagged failure, and it never changes bits silently.

Ports
-----

All ports are in the receive clock domain.

.. list-table:: ``qph_bch_dec`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - ``logic``
     - symbol clock
   * - ``rst_ni``
     - in
     - ``logic``
     - asynchronous reset, active low
   * - ``hb_valid_i``
     - in
     - ``logic``
     - a point of hard bits, at most every other cycle
   * - ``hb_bits_i``
     - in
     - ``logic [3:0]``
     - level-1 bits of the point, bit 0 is stream bit ``4k``
   * - ``hb_first_i``
     - in
     - ``logic``
     - point 0 of a codeword
   * - ``hb_last_i``
     - in
     - ``logic``
     - point 493 of a codeword
   * - ``hb_tag_i``
     - in
     - ``qph_pkg::cw_tag_t``
     - codeword tag, sampled with ``hb_first_i``
   * - ``hb_slot_i``
     - in
     - ``logic [1:0]``
     - level-2 buffer slot, sampled with ``hb_first_i``
   * - ``hb_cut_i``
     - in
     - ``logic``
     - break in block timing, one cycle and never with a point
   * - ``dec_valid_o``
     - out
     - ``logic``
     - a corrected point
   * - ``dec_bits_o``
     - out
     - ``logic [3:0]``
     - corrected bits, in the order of ``hb_bits_i``
   * - ``dec_first_o``
     - out
     - ``logic``
     - point 0, the four fields below are valid with it
   * - ``dec_last_o``
     - out
     - ``logic``
     - point 493
   * - ``dec_fail_o``
     - out
     - ``logic``
     - decoding failed, the bits are as received
   * - ``dec_count_o``
     - out
     - ``qph_bch_dec_pkg::bch_count_t`` (5 bits)
     - number of bits corrected, 0 to 28, zero on failure
   * - ``dec_tag_o``
     - out
     - ``qph_pkg::cw_tag_t``
     - tag of the codeword
   * - ``dec_slot_o``
     - out
     - ``logic [1:0]``
     - slot of the codeword
   * - ``dec_cut_o``
     - out
     - ``logic``
     - break mark, with point 493 of the last codeword before the break or
       alone

The fields that come with ``dec_first_o`` hold their value until the next
codeword. Use the ``dec_first_o`` cycle to update correction and failure
counters.

Latency and throughput
----------------------

The pipeline has a fixed latency that does not depend on the number of errors.
With the last point of a codeword on the port in cycle ``t``, the stages run as
follows.

.. list-table:: Pipeline, last input point in cycle ``t``
   :header-rows: 1

   * - Cycle
     - Stage
   * - ``t+1``
     - input register, last Horner step
   * - ``t+2``
     - odd syndromes final, Berlekamp-Massey loads
   * - ``t+3`` to ``t+86``
     - 28 iterations of three cycles
   * - ``t+87``
     - search loads ``Lambda``
   * - ``t+88`` to ``t+581``
     - search of the 494 groups
   * - ``t+583``
     - failure flag and count ready
   * - ``t+584``
     - output sequencer starts, first buffer read
   * - ``t+587``
     - ``dec_first_o`` with point 0

The figures below were measured by ``make test``.

.. list-table:: Measured figures
   :header-rows: 1

   * - Figure
     - Value
     - Requirement
     - Test case
   * - latency from the last input point to the first output point
     - 587 cycles in every codeword
     - at most 700
     - every case, ``bch_dec/full_rate_t28`` with 28 errors in each codeword
   * - interval between output codewords at full input rate
     - 988 cycles, 99 intervals in each case
     - 988
     - ``bch_dec/full_rate_t28``, ``bch_dec/errors_29``
   * - longest stage
     - 988 cycles (input), 494 (search and output), 85 (key equation)
     - at most 988
     - by construction, checked by the assertions

The three hard-bit slots are enough at full rate. A codeword's slot is read out
freed 1,079 cycles after the last point of its codeword, while the codeword
three behind it starts at least 1,978 cycles after that last point. The two mask
banks are likewise never written and read at the same time.

Input rules and reset
---------------------

Points must be at least two cycles apart, and a codeword must have exactly 494
points from ``hb_first_i`` to ``hb_last_i``. Codewords may follow back to back,
with point 0 two cycles after point 493, or with gaps of any length. Points
that arrive outside a codeword, for example the rest of a codeword that was cut
by a reset, are ignored.

A pulse on ``hb_cut_i`` is a break in block timing (specification, section
*Breaks in block timing*). The open codeword, if there is one, is dropped. It
has not taken a hard-bit slot, because a slot is taken only at the last point,
and its syndromes are discarded when the next point 0 restarts them. A codeword
may start two cycles after the pulse. The codewords already complete go on
through the pipeline, so neither the three-codeword budget nor the latency
changes.

The decoder keeps one flag per slot for the mark. At the pulse, when a whole
codeword has arrived since the previous pulse, the flag of the newest complete
codeword is set, and ``dec_cut_o`` goes high with that codeword's point 493.
When that codeword has already left, or is leaving in the same cycle,
``dec_cut_o`` goes high two cycles after the pulse on its own or with the last
point.

Reset clears all control state and drops every codeword in flight. No output is
produced for them. A codeword may start in the first cycle after the reset is
released.

Assertions
----------

The decoder checks the input rate, the position of ``hb_last_i``, that no new
codeword starts while one is open, that ``hb_cut_i`` never comes with a point,
that ``dec_cut_o`` never falls inside an output codeword, and that no point is
written into a slot that still waits for output. It checks that every output codeword comes on 494
consecutive cycles with ``dec_first_o`` and ``dec_last_o`` in place, that the
latency stays within 700 cycles, and that the count never exceeds 28 on
success and is zero on failure. The stages check that none is started while it
is still busy and that the two mask banks are never shifted by the search and
the output at once.

Testbench
---------

``tb_bch_dec`` drives the decoder with vectors from
``dv/tb/bch_dec/gen_vectors.py``. The script builds BCH(2047, 1739) with galois
over GF(2^11) with ``x^11 + x^2 + 1``, checks its generator against
``qph_pkg::BCH_GEN``, encodes random 1,668-bit messages and decodes the received
words with galois. A galois result counts as a correction only when the
re-encoded message lies at the reported distance from the received word, which
rules out corrections in shortened positions. Otherwise the expected output is
the received word with the failure flag. ``make models`` runs the script with
seed 1 and 100 words a set and writes the sets into the build folder of the
testbench.

The testbench checks every output bit, ``dec_first_o``, ``dec_last_o``, the
failure flag, the count, the tag and the slot against the expectation. At each
break it drops the open word from its list and expects one mark behind the last
whole word, before the next word's point 0. It also
checks every output against the code itself. A corrected word must leave no
remainder modulo ``g(x)`` and differ from the received word in exactly
``dec_count_o`` bits, and a failed word must equal the received word. It
measures the latency of each codeword and the interval between output
codewords, and a cycle watchdog ends a run that stalls.

.. list-table:: Test cases
   :header-rows: 1

   * - Case
     - Stimulus
     - Result
   * - ``bch_dec/random_errors``
     - 0 to 28 random errors (every eighth word clean), gaps of 0 to 40 cycles
     - 100 decoded, 1,288 bits corrected
   * - ``bch_dec/full_rate_t28``
     - 28 errors in every word, back to back at one point every two cycles
     - 100 decoded, 2,800 bits corrected, output every 988 cycles
   * - ``bch_dec/errors_29``
     - 29 random errors, back to back
     - 100 failures, as galois
   * - ``bch_dec/shortened_roots``
     - a full-length codeword with 1 to 5 ones in the shortened positions,
       truncated, plus errors up to a total distance of 28
     - 100 failures
   * - ``bch_dec/random_gaps``
     - gaps of 0 to 3,000 cycles between words and 0 to 3 extra cycles between
       points
     - 100 decoded, 1,288 bits corrected
   * - ``bch_dec/reset_mid_traffic``
     - 200 words with five resets inside words, each followed by a word in the
       first cycle after the reset
     - 190 decoded, 10 dropped by the resets
   * - ``bch_dec/cut_points``
     - 28 errors in every word at full rate, a break in every third word, in
       turn between words and after points 0, 247, 450 (parity) and 492 (the
       last point missing)
     - 74 decoded, 26 dropped, 33 marks all with a last point, latency 587
   * - ``bch_dec/cut_gaps``
     - mixed errors, gaps of up to 1,500 cycles, a break in every second word
     - 49 marks, 28 of them alone

All eight cases pass. Run them with ``make test`` or, for this testbench alone,
with ``make models`` followed by ``python3 dv/run_tests.py bch_dec``.
