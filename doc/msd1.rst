Level-1 detector
================

``qph_msd1`` is the first stage of the multi-stage detector. It takes the data
symbols from ``qph_eq``, undoes the symbol scrambler, pairs the two coordinates
of each 2D point and reduces them modulo 32 (specification, section
*Multi-stage detection*). It sends the four level-1 hard bits of every point to
``qph_bch_dec`` and keeps the reduced point in the level-2 buffer, from which
``qph_msd2`` reads it once the decoder has corrected the level-1 bits. Samples
at small sub-block positions are ignored.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Function
   * - ``qph_msd1``
     - symbol descrambler, reduction, pairing, level-1 slicer, codeword framing
   * - ``qph_msd1_l2buf``
     - level-2 buffer with its write queue and read port

Detection
---------

The symbol scrambler restarts at the first data symbol of a block (tag
``sb_index`` 0, ``cw`` 0, ``cw_sym`` 0) and steps once per data symbol. After
reset it starts from its seed, so symbols before the first block start are
descrambled correctly only if the stream began at a block start. A symbol whose
scrambler bit is 1 is negated in 14 bits with wrap-around. Each coordinate is
then reduced to ``Q = wrap10((Z' + 2) >>> 2)``, 10 bits with 5 fractional bits.

Level 1 is sliced from ``Q`` alone. Bits 7 and 6 of ``Q`` are the index bits
``i1`` and ``i0`` of the specification's ``i = floor((r + 4) / 2)``, so the Gray
pair of a coordinate is ``(g1, g0) = (Q[7], Q[7] XOR Q[6])``.

.. list-table:: Hard bits of a point
   :header-rows: 1

   * - Bit of ``hb_bits_o``
     - Stream bit
     - Source
   * - 0
     - ``c0``
     - ``g1`` of the first coordinate (``cw_sym`` even)
   * - 1
     - ``c1``
     - ``g0`` of the first coordinate
   * - 2
     - ``c2``
     - ``g1`` of the second coordinate
   * - 3
     - ``c3``
     - ``g0`` of the second coordinate

Codewords and slots
-------------------

A point is sent only when both of its coordinates arrived on consecutive data
symbols. A codeword is sent from its point 0 to its point 493. Points of a
codeword whose point 0 was not seen, for example when the stream starts in the
middle of a codeword, are dropped. Every codeword sent takes the next of the
three buffer slots in turn, starting with slot 0 after reset. The slot and the
tag (``blk_first`` for codeword 0 of data sub-block 0, ``cw_num`` =
``sb_index * CW_PER_SB + cw``) are valid on every point of the codeword.

The hard bits of a point leave two cycles after its second coordinate is on
``eq_i``, so ``hb_valid_o`` is high at most every other cycle.

Breaks in block timing
----------------------

While a codeword is open, every cycle must bring its next data symbol, with
the same ``sb_index`` and ``cw`` and the next ``cw_sym``. Anything else, and
any cycle with ``eq_valid_i`` low after a codeword has been sent since the last
break, is a break (specification, section *Breaks in block timing*). So is a
point 0 that does not belong to the codeword after the previous one sent, which
catches a jump of the tag between codewords. That codeword is dropped as well. The symbol
of that cycle is not paired, the open codeword is dropped, the slot it took is
given to the next codeword, and ``hb_cut_o`` is high for one cycle, two cycles
after the symbol, in a cycle without a point. The points of the dropped
codeword stay in the buffer and are written over by the next codeword of that
slot. A gap in ``eq_valid_i`` between two codewords, or between the two
coordinates of point 0, drops nothing and still sends ``hb_cut_o``.

Level-2 buffer
--------------

The buffer is one ``qph_ram_1p`` of 741 words of 40 bits. A word holds two
points (even point in bits 19:0) and a slot holds 247 words, so point ``p`` of
slot ``s`` is in word ``247 s + p / 2``.

``qph_msd2`` reads points 0 to 493 of a codeword on consecutive cycles. A read
of an even point reads the RAM, returns the even point and keeps the odd one,
which is returned for the read of the odd point in the next cycle. In both cases
``l2_rd_data_o`` holds the point exactly two cycles after ``l2_rd_en_i``. Reads
always get the RAM port and are never delayed. They take it at most every other
cycle.

A word is complete at most every fourth cycle. It waits in a queue of two words
and is written in the next cycle without a read. Because reads never take two
cycles in a row, a word waits at most one cycle.

A slot is free again after its point 493 has been read. With back-to-back
codewords the slot of codeword ``i`` is written again by codeword ``i + 3``,
which starts 1,978 cycles after the last point of codeword ``i``. Reading must
therefore end by then, which holds when the decoder starts reading a codeword
no later than 1,484 cycles after its last point. ``qph_bch_dec`` releases a
codeword about 600 cycles after its last point (see *Level-1 BCH decoder*).

.. list-table:: Assertions
   :header-rows: 1

   * - Name
     - Checks
   * - ``a_slot_overwrite``
     - no point is written to a slot whose codeword is complete and not yet read
   * - ``a_read_incomplete``
     - no read of a slot that holds no complete codeword
   * - ``a_fifo_overflow``
     - the write queue never overflows
   * - ``a_rd_delayed``
     - every even-point read gets the RAM in its own cycle
   * - ``a_rd_odd_follows_even``
     - an odd point is read in the cycle after its even partner
   * - ``a_rd_data_known``
     - the read data is known two cycles after every read
   * - ``a_point_order``
     - the points of a codeword arrive in order
   * - ``a_cut_alone``, ``a_cut_once``
     - ``hb_cut_o`` never comes with a point and lasts one cycle

Ports
-----

All ports are in the receive clock domain. The parameter ``CW_PER_SB`` is the
number of codewords per data sub-block.

.. list-table:: ``qph_msd1`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - ``logic``
     - receive symbol clock
   * - ``rst_ni``
     - in
     - ``logic``
     - asynchronous reset, active low
   * - ``eq_valid_i``
     - in
     - ``logic``
     - a symbol from the equalizer
   * - ``eq_i``
     - in
     - ``qph_pkg::ffe_out_t``
     - FFE output
   * - ``eq_tag_i``
     - in
     - ``qph_pkg::rx_tag_t``
     - position tag
   * - ``hb_valid_o``
     - out
     - ``logic``
     - a point of hard bits
   * - ``hb_bits_o``
     - out
     - ``logic [3:0]``
     - level-1 bits, bit 0 is stream bit ``4k``
   * - ``hb_first_o``
     - out
     - ``logic``
     - point 0 of a codeword
   * - ``hb_last_o``
     - out
     - ``logic``
     - point 493 of a codeword
   * - ``hb_tag_o``
     - out
     - ``qph_pkg::cw_tag_t``
     - codeword tag
   * - ``hb_slot_o``
     - out
     - ``logic [1:0]``
     - level-2 buffer slot of the codeword
   * - ``hb_cut_o``
     - out
     - ``logic``
     - break in block timing, one cycle
   * - ``l2_rd_en_i``
     - in
     - ``logic``
     - read a point
   * - ``l2_rd_slot_i``
     - in
     - ``logic [1:0]``
     - slot to read
   * - ``l2_rd_point_i``
     - in
     - ``logic [8:0]``
     - point to read, 0 to 493
   * - ``l2_rd_data_o``
     - out
     - ``qph_pkg::l2_point_t``
     - the point, two cycles after ``l2_rd_en_i`` (``c0`` first coordinate)

Testbench
---------

``dv/tb/msd1`` runs one block at ``CW_PER_SB`` = 8, starting inside a codeword
of data sub-block 5, so it covers back-to-back codewords, the small sub-block
gaps, a dropped partial codeword and a block start. The expected hard bits and
points come from a C reference written from the specification
(``msd1_ref.c``). The testbench reads every complete codeword back on 494
consecutive cycles, as ``qph_msd2`` does, and checks each point two cycles after
its read. A read starts 650 to 1,140 cycles after the codeword's last point.

.. list-table:: Test cases
   :header-rows: 1

   * - Case
     - Content
   * - ``random``
     - uniform 14-bit inputs with the extreme values often
   * - ``boundaries``
     - inputs within 6 LSB of level-1 decision edges and of the modulo-32 wrap
   * - ``noisy``
     - PAM16 levels expanded by the THP modulo, with noise up to one symbol
   * - ``slow_reader``
     - every read starts 1,200 cycles after the codeword's last point
   * - ``reset``
     - reset in mid-codeword, slots restart at 0 and the cut codeword is dropped
   * - ``breaks``
     - a break in every third codeword, ahead of its first symbol, after it,
       or at symbol 494, 900 (parity) or 987 (the last), alternately a gap in
       ``eq_valid_i`` with a restart at the block start and a jump of the tag,
       with every ``hb_cut_o`` and the slot order checked
