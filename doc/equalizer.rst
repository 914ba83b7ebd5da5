Equalizer
=========

``qph_eq`` turns the ADC words of the receiver into symbol estimates for the
detector and the header receiver. Every sample passes through a 16-tap
symbol-spaced feed-forward equalizer (FFE). At the positions of small
sub-blocks (S1, PHS and S2) a 16-tap feedback filter then removes the
post-cursor ISI of the known symbols, which THP does not remove because pilots
and headers are sent without precoding. Both filters follow the specification
(section *Receive numerics*) bit for bit. The unit moves one sample per cycle,
has no backpressure, and delivers every output a fixed ``EQ_LAT`` (21) cycles
after its sample, for every main-tap delay.

The coefficients come from the management unit as one configuration word. A
new word only arms its set. The unit applies it at a block start, either the
block that the partner's header countdown names for the matching THP set or, on
request, the next block start. The FFE set, the main-tap delay and the
feedback set always switch together. The unit does not adapt its coefficients.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Function
   * - ``qph_eq``
     - tag pipeline, connection of the three parts below
   * - ``qph_eq_ffe``
     - sample history, tap window select, multipliers, adder tree, rounding
   * - ``qph_eq_fbf``
     - pilot generators, feedback filter, BPSK decision loop, output select
   * - ``qph_eq_coef``
     - armed set, live set, block timing, apply decision
   * - ``qph_eq_pkg``
     - configuration word ``eq_cfg_t`` and ``EQ_LAT``

Feed-forward equalizer
----------------------

The output for the symbol whose sample is ``n`` uses samples ``n+D-15`` to
``n+D``, where ``D`` is the main-tap delay (0 to 15) and tap ``C_0`` multiplies
the newest of them. To keep the latency independent of ``D``, the unit always
waits for sample ``n+15`` and keeps the last 31 samples. The window of the
active ``D`` is selected from this history in the same stage as the multiplies,
so the delay and the taps of a symbol are always taken from one set.

A cycle in which ``smp_valid_i`` is low enters the history as an ADC word of
zero and gives no output. Reset clears the history, so the first outputs after
reset see zeros in place of the older samples.

.. list-table:: FFE pipeline, sample ``n`` on the input in cycle ``c``
   :header-rows: 1

   * - Cycle
     - Stage
   * - ``c+1``
     - sample register, start of the 31-sample history
   * - ``c+15``
     - coefficient decision for sample ``n`` (see below)
   * - ``c+16``
     - window select and 16 multiplies (16 x 9 bits) with the live set
   * - ``c+17``
     - four sums of four products
   * - ``c+18``
     - sum of the four
   * - ``c+19``
     - rounding, shift by 6, saturation to 14 bits
   * - ``c+20``
     - ``Z`` ready, feedback filter output stage
   * - ``c+21``
     - ``eq_valid_o``, ``eq_o`` and ``eq_tag_o``

Feedback filter
---------------

The filter runs whenever the tag kind is ``SB_S1``, ``SB_PHS`` or ``SB_S2``,
and its output ``H`` replaces ``Z`` on ``eq_o``. At data positions ``eq_o`` is
``Z``. The symbol ``S`` sent at each position is rebuilt from the tag.

.. list-table:: Symbols fed back
   :header-rows: 1

   * - Position
     - ``S`` in DAC codes
   * - guard (``sym`` 0 to 15 and 144 to 159)
     - 0
   * - S1, ``sym`` 16 to 143
     - ``+pilot_amp_i`` for S1 bit 0, ``-pilot_amp_i`` for bit 1
   * - S2k, ``sym`` 16 to 143
     - the same with the S2 bit
   * - PHSk, ``sym`` 16 to 143
     - ``+hdr_amp_i`` when ``H`` of this symbol is at least zero, otherwise
       ``-hdr_amp_i``
   * - data, and cycles without a sample
     - 0

The S1 generator restarts at symbol 16 of every S1. The S2 generator restarts at
symbol 16 of S2_0 and runs on through the 13 S2 sub-blocks of the block. Since a
small sub-block opens with 16 guard zeros and data positions feed back zero,
``S`` is zero before the first symbol of every small sub-block without any
explicit clearing.

The header decision closes a loop of one cycle, because the decision of symbol
``n-1`` enters ``H[n]`` through tap ``b1``. The filter is therefore built in
transposed form. When a symbol is decided, its products with all 16 taps are
already registered, because the magnitude of ``S`` is known from the tag. Taps
``b2`` to ``b16`` are added into a chain of partial sums, one add per stage, with
the sign of the decided symbol. One stage ahead of the output, both candidates
``partial + b1 |S|`` and ``partial - b1 |S|`` are formed. In the output stage both
are subtracted from ``Z`` and saturated, and the previous decision selects one.
The loop therefore holds only a 2:1 multiplexer.

The products of a symbol are formed with the set that is live when that symbol
is three positions behind the symbol at the tap window. Every product around a
block start is a product of zero (data before S1, guards after it), so the
feedback set switches at exactly the same symbol as the FFE set. An immediate
apply before block timing exists (see below) can mix the two feedback sets for
the three symbols around the switch, which only matters if nonzero symbols are
fed back there.

Coefficient sets
----------------

Configuration word
~~~~~~~~~~~~~~~~~~

The management unit delivers ``qph_eq_pkg::eq_cfg_t`` on ``cfg_i`` with a
one-cycle ``cfg_valid_i``. The word is captured whole. It is 497 bits wide.

.. list-table:: ``eq_cfg_t``
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 255:0
     - ``ffe_taps``
     - FFE taps ``C_0`` to ``C_15``, ``C_0`` in bits 15:0, ``qph_pkg::ffe_tap_t``
   * - 259:256
     - ``main_delay``
     - main-tap delay ``D``
   * - 483:260
     - ``fb_taps``
     - feedback taps ``b1`` to ``b16``, ``b1`` in bits 273:260,
       ``qph_pkg::thp_tap_t``
   * - 487:484
     - ``partner_set``
     - number of the partner's THP set that this configuration belongs to
   * - 488
     - ``apply_now``
     - apply at the next block start without waiting for the partner
   * - 496:489
     - ``commit_seq``
     - commit sequence number, different for every commit

Applying a set
~~~~~~~~~~~~~~

A word on ``cfg_i`` becomes the armed set and sets ``armed_o``. A later word
replaces an armed set that has not been applied yet. The armed set is applied at
a block start, which is a sample with ``blk_start`` set in its tag. The decision
is taken in cycle ``c+15`` for the block-start sample that entered in cycle
``c``. That is also the cycle in which ``psw_next_i`` and ``psw_set_i`` are
sampled. A word must therefore be on ``cfg_i`` in cycle ``c+14`` at the latest to
be considered for that block start. The new set is used for the block-start
symbol and every symbol after it, and ``active_commit_seq_o`` shows its
``commit_seq`` from cycle ``c+16``.

Block timing exists from the first block start after reset. It is lost when no
block start arrives for a block length plus 16 cycles (225,808 cycles for
``CW_PER_SB`` = 8, 32,160 for 1). Without block timing, an armed word with
``apply_now`` set is applied at once. Every output from the seventh cycle after
``cfg_valid_i`` uses it.

.. list-table:: Outcomes for an armed set
   :header-rows: 1

   * - ``apply_now``
     - Condition
     - Result
   * - 1
     - block timing exists
     - applied at the next block start
   * - 1
     - no block timing
     - applied at once
   * - 0
     - block start with ``psw_next_i`` high and ``psw_set_i`` equal to
       ``partner_set``
     - applied at this block start
   * - 0
     - block start with ``psw_next_i`` low, or with ``psw_set_i`` naming
       another set
     - stays armed
   * - 0
     - block start with ``psw_pending_i`` low and ``partner_set_i`` equal to
       ``partner_set``
     - applied at this block start
   * - 0
     - the partner neither announces nor runs ``partner_set``
     - stays armed until a new word replaces it
   * - either
     - a new word arrives before the armed set is applied
     - the new word is armed, the old one is dropped

``psw_next_i`` high means that the partner's header countdown names the next
block start as the one where THP set ``psw_set_i`` goes live. ``partner_set_i``
is the THP set that the partner's last good header reports in use, and
``psw_pending_i`` is high while that header announces a switch. A set armed for
the set that the partner already runs therefore goes live at the next block
start, which lets a link recover when the FFE commit arrives after the
partner's switch. A set armed ahead of the partner's commit waits for the
announcement, because the partner's set in use is still the old one. The partner's new
set is first used at the first data symbol of that block, 160 symbols after the
block start, so the FFE and the feedback filter switch before any data symbol
precoded with it arrives.

After reset the live set is all zero (``eq_o`` is 0 for every sample), nothing
is armed and ``active_commit_seq_o`` is 0. The configuration handshake sends
its word again when the receive domain leaves reset. That word is applied at
once only if its ``apply_now`` is set. Otherwise it waits for a block start that
the partner names, and a partner already running the set will not name one.

Ports
-----

All ports are in the receive clock domain.

.. list-table:: ``qph_eq`` ports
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
   * - ``smp_valid_i``
     - in
     - ``logic``
     - a sample in this cycle
   * - ``smp_i``
     - in
     - ``qph_pkg::adc_word_t``
     - ADC word
   * - ``smp_tag_i``
     - in
     - ``qph_pkg::rx_tag_t``
     - position tag of the sample
   * - ``cfg_valid_i``
     - in
     - ``logic``
     - a new configuration word, one cycle
   * - ``cfg_i``
     - in
     - ``qph_eq_pkg::eq_cfg_t``
     - configuration word, valid with ``cfg_valid_i``
   * - ``psw_next_i``
     - in
     - ``logic``
     - the partner switches THP set at the next block start
   * - ``psw_set_i``
     - in
     - ``logic [3:0]``
     - number of the partner's set that goes live
   * - ``pilot_amp_i``
     - in
     - ``qph_pkg::amp_t``
     - pilot amplitude in DAC codes
   * - ``hdr_amp_i``
     - in
     - ``qph_pkg::amp_t``
     - header amplitude in DAC codes
   * - ``eq_valid_o``
     - out
     - ``logic``
     - ``smp_valid_i`` delayed by ``EQ_LAT``
   * - ``eq_o``
     - out
     - ``qph_pkg::ffe_out_t``
     - ``Z`` at data positions, ``H`` in small sub-blocks
   * - ``eq_tag_o``
     - out
     - ``qph_pkg::rx_tag_t``
     - ``smp_tag_i`` delayed by ``EQ_LAT``
   * - ``active_commit_seq_o``
     - out
     - ``logic [7:0]``
     - ``commit_seq`` of the live set
   * - ``armed_o``
     - out
     - ``logic``
     - a set is armed and not yet applied

The parameter ``CW_PER_SB`` sets the block length for the block timing.

Testbench
---------

``dv/tb/eq`` checks every output against a reference written in C from the
specification formulas (``eq_ref.c``), called through DPI. The testbench keeps
its own account of which set is live for every sample and checks
``active_commit_seq_o`` and ``armed_o`` in every cycle. The reference S1
generator is checked against the 128 bits listed in the specification before
each run. The block schedule uses ``CW_PER_SB`` = 1.

.. list-table:: Test cases
   :header-rows: 1

   * - Case
     - Content
   * - ``ffe_delays``
     - every main-tap delay twice, full-range and moderate taps, random samples
       with gaps, immediate apply without block timing
   * - ``feedback_full``
     - four blocks, taps and amplitudes over the full range, heavy saturation,
       a new set at every block start
   * - ``feedback_mild``
     - four blocks with moderate taps and default amplitudes, so that header
       decisions take both signs
   * - ``arming``
     - announced set applied at the named block and not before, announcement
       for another set, set never announced, ``apply_now``, latest word wins,
       a word one cycle before and in the decision cycle
   * - ``timing_loss``
     - tags lost in mid-block, armed set applied when block timing times out,
       block timing found again
   * - ``reset``
     - reset inside PHS0 with outputs in flight, then a sample and a word in the
       first cycle after reset
