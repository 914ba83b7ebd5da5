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
feedback set always switch together. In the adaptive modes the unit trains its
own coefficients instead (see *Adaptation*).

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
   * - ``qph_eq_train``
     - mode, restart, gears, error power, convergence, offer, bank switch
   * - ``qph_eq_lms``
     - sample history, error, products, rounding of the tap steps
   * - ``qph_eq_bank``
     - one bank of FFE and feedback accumulators
   * - ``qph_eq_est``
     - correlation at 16 lags, main-cursor search
   * - ``qph_eq_pilot``
     - S2 pilot symbols from the output tag
   * - ``qph_eq_presence``
     - magnitude sums of S1 and header sub-blocks at the input, partner pilot flag
   * - ``qph_eq_pkg``
     - configuration word ``eq_cfg_t``, ``EQ_LAT``, adaptation types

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
     - block start with ``partner_valid_i`` high, ``psw_pending_i`` low and
       ``partner_set_i`` equal to ``partner_set``
     - applied at this block start
   * - 0
     - any other block start
     - stays armed
   * - 0
     - the partner neither announces nor runs ``partner_set``
     - stays armed until a new word replaces it
   * - either
     - a new word arrives before the armed set is applied
     - the new word is armed, the old one is dropped

``psw_next_i`` high means that the partner's header countdown names the next
block start as the one where THP set ``psw_set_i`` goes live. ``partner_set_i``
is the THP set that the partner's last good header reports in use,
``partner_valid_i`` is high once a good header has reported a state other than
S1-only, and ``psw_pending_i`` is high while the partner's countdown runs. A set armed for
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

Adaptation
----------

The unit trains itself on the S2 pilots as the forward and feedback parts of an
MMSE decision-feedback equalizer, offers the trained feedback set to the
partner for THP, and then tracks the FFE on decisions. It also estimates the
channel from the S2 pilots and finds the lag of the main cursor. The startup
machine in ``qph_link`` drives the adaptation through ``mode_i`` and
``train_restart_i`` and reads ``report_o``. Every rule below holds in the
fixed-point mode of the C model bit for bit. The floating-point mode is
described at the end.

Positions and notation
~~~~~~~~~~~~~~~~~~~~~~

Position ``n`` is the ``n``-th cycle at the sample input, whether or not
``smp_valid_i`` is set, as for the FFE formula in the specification (section
*Receive numerics*). ``A[n]`` is the ADC word of position ``n``, or 0 without a
sample. ``kind[n]`` and ``sym[n]`` are the fields of its tag. A position is
*valid* when its sample is. ``Z[n]`` and ``H[n]`` are the FFE and feedback
filter outputs of the specification, and ``Y[n]`` is the value on ``eq_o``
for position ``n`` (``H`` in small sub-blocks, ``Z`` in data).

``S[n]`` is the symbol sent at an S2 position in DAC codes: ``+pilot_amp_i``
for S2 bit 0 and ``-pilot_amp_i`` for bit 1 at ``sym`` 16 to 143, and 0 at the
guard symbols. ``x >>> k`` is an arithmetic shift right. ``rnd(x, k)`` is
``(x + 2^(k-1)) >>> k`` for ``k > 0`` and ``x`` for ``k = 0``. ``sat_w(x)``
clamps ``x`` to the range of a ``w``-bit two's-complement number.

Each position is given a *decision cycle*, the cycle in which its sample
reaches stage ``c+15`` of the FFE pipeline. ``mode_i``, ``lag_i`` and the
adaptation registers are sampled for a position in its decision cycle, except
``EST_SHIFT``, which is read during the lag search of the estimate. Every bank
event below (restart, offer, switch) takes effect in the decision cycle of one
position.

Banks
~~~~~

Two banks of adaptive coefficients are kept, the *live* bank ``L`` and the
*training* bank ``T``. Each holds 16 FFE accumulators ``CA_i`` of 24 bits with
21 fractional bits and 16 feedback accumulators ``BA_i`` (``i`` = 1 to 16) of
22 bits with 19 fractional bits. The filters use the most significant bits::

   C_i = CA_i >>> 8        (16 bits, FFE tap format)
   B_i = BA_i >>> 8        (14 bits, THP tap format)

Reset clears both banks. The main-tap delay of the adaptive modes is::

   D = min(15, lag_i + TRAIN_LEAD)

where ``lag_i`` is the main-cursor lag in use (the ``MAIN_LAG`` register or the
estimate, chosen in ``qph_core`` by ``EQ_ADAPT.EST_SELECT``), and the anchor
tap is ``a = D - lag_i``.

.. list-table:: Coefficients used for each position
   :header-rows: 1

   * - ``mode_i``
     - S2 positions
     - all other positions
   * - ``EQ_MODE_FIXED``
     - management set
     - management set
   * - ``EQ_MODE_TRAIN``
     - bank ``L``
     - bank ``L``
   * - ``EQ_MODE_DATA``
     - bank ``L``
     - bank ``L``
   * - ``EQ_MODE_FALLBACK``
     - bank ``T``
     - bank ``L``

The FFE of position ``p`` uses the set and ``D`` chosen in the decision cycle of
``p``. In small sub-blocks, the feedback term of symbol ``p - i`` uses the set
chosen for position ``p - i + 3``, because the filter forms the products of a
symbol three positions after its FFE taps were chosen. A set that changes
between S2 symbols therefore changes the feedback terms three symbols late.
Bank boundaries never split a term with a nonzero symbol, because guard zeros
surround every small sub-block. In ``EQ_MODE_FIXED`` the unit behaves exactly as
described under *Coefficient sets*, and the management set also keeps arming
and applying in the other modes, where it is not used.

Error
~~~~~

The error ``e[n]`` of a position is taken from ``Y[n]`` (7 fractional bits)
against a target ``R[n]`` in the same unit::

   e[n] = Y[n] - R[n]

.. list-table:: Targets
   :header-rows: 1

   * - Position
     - Target ``R[n]``
     - Range of ``e``
   * - S2 training position (see below)
     - ``8 * S[n]``, the pilot in 1/128 symbol
     - 15 bits
   * - data position in ``EQ_MODE_DATA``, or with bank ``L`` in
       ``EQ_MODE_FALLBACK``
     - ``256 * (Y[n] >>> 8) + 128``, the nearest odd integer (ties upwards)
     - 8 bits, [-128, 127]

The data target is the mod-lattice decision of the precoded signal. Every odd
integer is a point of the THP-expanded PAM16 lattice, and the symbol
scrambler does not change it.

An S2 training position is a valid position with ``kind = SB_S2`` and
``31 - D <= sym <= 159 - D``, with the ``D`` of that position (the management
main-tap delay in ``EQ_MODE_FIXED``). Its FFE window (samples ``sym + D - 15`` to
``sym + D``) and its feedback symbols then lie inside the S2 sub-block and
after its first 16 guard samples, so they see only pilots and guard symbols.
Every S2 sub-block gives exactly 129 training positions for every ``D``, and a
block gives 1,677.

LMS updates
~~~~~~~~~~~

An updating position ``n`` changes the accumulators of one bank, the bank that
served it. The regressor of FFE tap ``i`` is ``A[n + D - i]``, and ``D`` and the
anchor ``a`` are those of position ``n``::

   CA_i <- sat24(CA_i - rnd(e[n] * A[n + D - i], rc))          (i = 0 to 15)
   BA_i <- sat22(BA_i + rnd(e[n] * S[n - i], rb))               (i = 1 to 16)

so the steps are ``mu_C = 2^-(14 + rc)`` on ``C`` and ``mu_B = 2^-(8 + rb)`` on
``B`` in symbol units. The products are exact (24 and 25 bits). ``rc`` and
``rb`` are shifts from 0 to 15 taken from the gear (training) or from
``EQ_TRACK`` (data).

.. list-table:: Updating positions
   :header-rows: 1

   * - Mode and bank
     - Positions
     - FFE taps
     - Feedback taps
     - Shifts
   * - ``EQ_MODE_TRAIN``, bank ``L``
     - S2 training positions
     - all 16
     - all 16 until the offer is taken, none after
     - ``rc``, ``rb`` of the current gear
   * - ``EQ_MODE_FALLBACK``, bank ``T``
     - S2 training positions, until the banks switch
     - all 16
     - all 16 until the offer is taken, none after
     - ``rc``, ``rb`` of the current gear
   * - ``EQ_MODE_DATA`` and ``EQ_MODE_FALLBACK``, bank ``L``
     - valid positions with ``kind = SB_DATA``
     - all except the anchor ``C_a``
     - none
     - ``rc = EQ_TRACK.SHIFT``
   * - ``EQ_MODE_FIXED``
     - none
     - none
     - none
     -

``EQ_ADAPT.FREEZE`` stops every update and holds the gear counter. The
estimate, the error measure and the report keep running.

Partner pilots
~~~~~~~~~~~~~~

``qph_eq_presence`` implements the flag ``pilots`` of the specification
(section *Partner pilots*) on the ADC words at the input of ``qph_eq``, with
``|A[n]|`` summed over ``16 <= sym <= 143`` of every small sub-block in a
16-bit register and the comparison ``4 * sum >= reference`` made on the sum
that includes symbol 143. Two flops keep whether the last header and the last
S2 sub-block were loud. The flag leaves the unit as ``pilots_o`` one cycle
after symbol 143 of a header sub-block. ``qph_eq_train`` clears the ``train``
bit of every position and holds the gear counter while the flag is clear, and
``qph_eq_est`` takes no position of an S2 sub-block while it is clear. The flag changes at least 7,900 cycles away
from every S2 position, so the pipeline delay between the input and the
decision cycle does not matter.

The update of position ``n`` takes effect ``UPD_LAT`` = 10 positions later. The
FFE of position ``n + 10`` is the first to use it, and so is the feedback term
of symbol ``n + 7``. Updates are applied in position order, so position
``n + 10`` sees the updates of every position up to ``n``. The taps are never
time-multiplexed, and all 32 taps update at every updating position.

A bank event (restart, offer or switch) decided for position ``p`` discards
the updates of positions ``p - 10`` to ``p - 1`` that have not yet taken effect.
The update of position ``p`` itself and later ones apply to the bank as the
event leaves it.

The anchor keeps the FFE main tap where training put it. In data mode the
decision-directed timing detector and the FFE could otherwise trade phase and
walk the main tap off the FFE (design review row 3). Training itself runs on
pilots against a timing loop that reads only ADC words, so it needs no anchor.

Gears
~~~~~

Training steps come from four gears in the registers ``EQ_GEAR0`` to
``EQ_GEAR3``, each with ``FFE_SHIFT`` (``rc``), ``FB_SHIFT`` (``rb``) and
``LENGTH``. A restart selects gear 0 and clears the gear counter. The counter
counts S2 sub-blocks whose valid position with ``sym = 159`` is decided while
the training bank of the mode adapts (``EQ_MODE_TRAIN``, or ``EQ_MODE_FALLBACK``
before the switch) and ``FREEZE`` is clear. When it reaches ``LENGTH`` of gear
``g < 3``, gear ``g + 1`` is selected and the counter is cleared, so the new
gear starts with the next S2 sub-block. Gear 3 is kept. A ``LENGTH`` of 0 acts
as 1.

.. list-table:: Gear defaults
   :header-rows: 1

   * - Gear
     - ``rc``
     - ``rb``
     - ``LENGTH`` (S2 sub-blocks)
   * - 0
     - 6
     - 3
     - 6
   * - 1
     - 4
     - 3
     - 13
   * - 2
     - 5
     - 4
     - 13
   * - 3
     - 6
     - 8
     - kept

Choosing the gears
~~~~~~~~~~~~~~~~~~

The feedback taps lead in the first gears. Gear 0 runs a slow FFE with a fast
feedback filter, gear 1 runs both fast, and the steps then decrease. The
reason is that the FFE taps whose samples hold only past symbols and the
feedback taps cancel the same post-cursor ISI. Along that direction the
training error changes only through the noise that those FFE taps pass, so its
LMS time constant is a few hundred blocks or more at any stable step. Training
never corrects it, and the split between FFE and feedback filter is the one
that the first S2 sub-blocks after the restart leave behind. The MMSE design
puts the post-cursor ISI into the feedback filter.

If the FFE adapts as fast as the feedback filter at the start (``rc`` and
``rb`` of 4 and 4, 4 and 6, 5 and 7, then 6 and 8), it takes up a large part of
that ISI itself. The offer then comes out too small (``b1`` of 0.81 instead of
1.11 on the 50 m channel), the FFE pays for it with noise enhancement, and the
slicer SNR of the trained set lies about 0.5 dB below the design. More
training blocks, smaller steps in gear 3, another ``TRAIN_LEAD`` or the table
lag in place of the estimate do not change this. The training positions
themselves are not at fault. The least-squares solution over the 1,677
training positions of a block, with their guard zeros and S2 sequences, lies
within 0.01 dB of the MMSE design on both channels, and the gap is the same in
the floating-point mode of the model.

With the default gears the trained sets come within 0.1 to 0.3 dB of the
design over channel seeds 1 to 3, and convergence takes one block more than
with equal steps. ``FB_SHIFT`` must not be set below 3, because the feedback
loop diverges at 2 with the update delay of 10 positions. This limit was found
at the default pilot amplitude (144), and the effective feedback step grows
with the square of the pilot amplitude.

.. list-table:: Trained sets at 25.01 dB (floating-point model, channel seed 3)
   :header-rows: 1

   * - Channel
     - Set
     - Slicer SNR
     - ``E`` in training
     - Full blocks to ``converged``
   * - 15 m
     - designed
     - 25.01 dB
     - 226.0
     -
   * - 15 m
     - trained, equal steps at the start
     - 24.49 dB
     - 257.7
     - 3
   * - 15 m
     - trained, default gears
     - 24.91 dB
     - 236.7
     - 4
   * - 50 m
     - designed
     - 25.00 dB
     - 226.6
     -
   * - 50 m
     - trained, equal steps at the start
     - 24.54 dB
     - 252.9
     - 4
   * - 50 m
     - trained, default gears
     - 24.84 dB
     - 238.6
     - 5

The slicer SNR is measured on the data symbols of a run with the trained FFE
and the offered set, or with the designed sets. ``E`` of a trained set is the
mean over blocks 7 to 14 of a run with 14 training blocks, and ``E`` of a
designed set is its MMSE over the training positions, computed from the
channel. The blocks to ``converged`` are counted in the unit testbench from a
restart at a block start.

Convergence and offer
~~~~~~~~~~~~~~~~~~~~~

The error power of a block is the sum over its S2 training positions, in every
mode::

   P = sum of e[n]^2           (exact, 40 bits)
   E = min(65535, P >>> 14)    (symbol squared, summed)

``E`` is formed from the positions between two block starts. At a block start,
``E`` of the block that ends is shown in ``EQ_ERR_POWER``, unless the block
began before the last restart or before the first block start after reset, in
which case it is dropped. A restart that acts on a block-start position is
taken before the block start. The block that begins at that position did not
begin before the restart, and its ``E`` is shown at the next block start. At a
nominal SNR of 25.01 dB the MMSE of the 50 m channel gives an ``E`` of about
226.

In ``EQ_MODE_TRAIN`` and ``EQ_MODE_FALLBACK`` (before the switch), each block
start with a shown ``E`` updates a run counter: it counts up when ``E`` is
below ``EQ_CONV.THRESHOLD`` and returns to 0 otherwise. ``converged`` is set
when the run reaches ``EQ_CONV.RUN`` (0 acts as 1) and stays set until a
restart or a switch.

The offer is taken at the block start at which ``converged`` is set, from the
bank that trains (``L`` in ``EQ_MODE_TRAIN``, ``T`` in ``EQ_MODE_FALLBACK``)::

   O_i = sat14(rnd(BA_i, 8))                     (i = 1 to 16)
   BA_i <- 256 * O_i

The feedback accumulators of that bank are loaded with the offer and frozen,
so the feedback filter uses exactly the set that the partner will precode with,
and the FFE keeps training against it. ``offer_valid`` is set with the offer and
``offer_taps`` holds ``O``.

The offer is not scaled beyond this rounding. The training target is the pilot
in symbol units, so the trained response has a main cursor of one less the
MMSE bias (error power over pilot power, 0.998 at 25.01 dB), and the feedback
taps are already referred to it. The bias is left in, because it costs less
than 0.02 dB and the FFE, which keeps adapting after the offer and in data
mode, absorbs it.

Restart and bank switch
~~~~~~~~~~~~~~~~~~~~~~~

A pulse on ``train_restart_i`` acts on the position whose decision cycle
follows the pulse. It selects gear 0, clears the gear counter, the run counter,
``converged``, ``offer_valid`` and ``offer_taps``, drops the partial block of
the error measure, and resumes training if it had stopped after a switch. It
then sets up the banks according to ``mode_i`` in that decision cycle.

.. list-table:: Restart
   :header-rows: 1

   * - ``mode_i``
     - Banks
   * - ``EQ_MODE_TRAIN``
     - every accumulator of bank ``L`` is cleared
   * - ``EQ_MODE_FALLBACK``
     - bank ``T`` is loaded with bank ``L``
   * - ``EQ_MODE_DATA``, ``EQ_MODE_FIXED``
     - unchanged

``qph_link`` pulses ``train_restart_i`` when it enters Train, when it starts
a fallback, and in Train when timing lock or ``pilots_o`` rises or the partner
resets.

In ``EQ_MODE_FALLBACK`` with ``offer_valid`` set, the banks switch at the first
block start whose decision cycle sees ``psw_next_i`` high. The two banks swap,
so the block-start position and everything after it use the retrained FFE and,
at small sub-blocks, the offered feedback set, and bank ``T`` keeps the set that
was live. The partner's new set is first used at the first data symbol of that
block. The switch clears ``converged`` and ``offer_valid`` and stops training
until the next restart, so ``qph_link`` must take ``offer_taps`` before the
partner's countdown ends. While training is stopped after a switch and the mode
stays ``EQ_MODE_FALLBACK``, the next block start with ``psw_next_i`` high swaps
the banks again. ``qph_link`` keeps that mode only in the hold after an offer
it took back, where the partner's countdowns go first to the withdrawn set in
bank ``T`` and then back to the set that was live (see the specification,
Fallback). The switch needs only the ``psw_next_i`` path already used for
management sets, because in fallback the partner changes its set only to the
sets that ``qph_link`` offered.

Channel estimate
~~~~~~~~~~~~~~~~

The estimate correlates the ADC words with the known S2 symbols at 16 lags
``k`` = 0 to 15, lag ``k`` meaning ``k - 4`` samples after the symbol's own
tag::

   G_k = sum of s[n] * A[n + k - 4]

over every valid position ``n`` of the block with ``kind = SB_S2`` and
``20 <= sym <= 143``, where ``s[n]`` is +1 for S2 bit 0 and -1 for bit 1. This
is 124 pilots of every S2 sub-block, 1,612 a block, and every sample used lies
at ``sym`` 16 to 154 of the same S2 sub-block. ``G_k`` is exact in 20 bits.

Only S2 sub-blocks over which the flag ``pilots`` is set are summed (see
*Partner pilots*). At every block start the sums of the block that ends are
published if they hold all 13 S2 sub-blocks (the position with ``sym = 143``
of each was seen with the flag set), and are then cleared in any case. A
block with a silent S2 sub-block therefore leaves the last estimate in force. Publishing loads ``EQ_EST_TAP`` with
``G_k >>> 4`` and finds the main cursor::

   p = the smallest k with |G_k| = max over j of |G_j|
   f = the smallest k <= p with |G_k| * 2^EST_SHIFT >= |G_p|
   est_main_lag = min(15, p - f + 1)

``est_valid_o`` rises with the first publication after reset and stays high.
``est_main_lag_o`` and the estimate registers change together, at most 64
cycles after the decision cycle of the block start. The estimate runs in every
mode and does not depend on the equalizer coefficients.

The lag counts the samples from the last sample ahead of the pulse to the main
cursor, as the channel tables do, with the pulse taken to start at the first
tap above ``2^-EST_SHIFT`` of the main cursor. Because the result is a
difference of two lags, it does not change when the tag moves with the lag in
use, so feeding it back to ``qph_acq`` is stable. On the 15 m channel it gives
2, as the table does. On the 50 m channel it gives 2 where the table gives 3,
because that table starts with a tap of 0.1% of the main cursor. Both values
place the FFE window on the same samples, since ``D`` follows the lag.

Floating-point mode
~~~~~~~~~~~~~~~~~~~

The floating-point mode of the C model keeps the same structure, positions,
targets, modes, events, update delay and gears, with real numbers in place of
the accumulators. The filters use ``C_i`` and ``B_i`` directly, ``H`` and ``Z``
are not rounded or saturated, ``rnd`` and every ``sat`` are left out, and the
steps are ``mu_C = 2^-(14 + rc)`` per ADC code and ``mu_B = 2^-(8 + rb)``::

   C_i <- C_i - mu_C * e[n] * A[n + D - i]
   B_i <- B_i + mu_B * e[n] * S[n - i] / 16

with ``e`` in symbols, ``A`` in ADC codes and ``S`` in DAC codes. The offer is
``B`` itself, and the error power is ``E = P`` in symbol squared with no
clamp. The data target is still the nearest odd integer, ties upwards. The
estimate uses the same sums on the real ADC values.

Update pipeline
~~~~~~~~~~~~~~~

Every stage of the adaptation holds at most one multiply or one add, besides
the barrel shift of the rounding, so that it meets the 325 MHz clock. The table
follows one position whose sample enters in cycle ``c``.

.. list-table:: Update pipeline
   :header-rows: 1

   * - Cycle
     - Stage
   * - ``c+15``
     - decision cycle: mode, coefficient select, ``D``, anchor and bank events
       (``qph_eq_train``)
   * - ``c+16``
     - FFE multiply with the selected set, training window check with ``D``
   * - ``c+21``
     - error from ``eq_o`` against the pilot or the odd integer, S2 pilot,
       estimate correlation
   * - ``c+22``
     - 16 products of the error with the regressor samples, product with the
       pilot amplitude, square of the error
   * - ``c+23``
     - FFE steps rounded, feedback steps given the sign of their pilot
   * - ``c+24``
     - FFE steps negated, feedback steps rounded
   * - ``c+25``
     - accumulation with saturation into the bank
   * - ``c+26``
     - new taps at the FFE multiply of position ``n + 10``

The lag search of the estimate handles one lag a cycle, 16 cycles for the peak
and at most 16 for the first tap.

``make synth SYNTH_TOP=qph_eq`` (ASAP7, slow corner, 3,077 ps clock) gave
104,977 cells and 13,684.9 um2 for the whole unit with the adaptation, and a
worst setup slack of +1,149.3 ps, on the path from ``pilot_amp_i`` into the
product with the pilot amplitude. No path of the update pipeline is worse.

Adaptation registers
~~~~~~~~~~~~~~~~~~~~

The registers are listed in :doc:`interface` (section *Equalizer adaptation
registers*). The adaptation settings reach the unit as one word on
``adapt_cfg_i`` (``qph_eq_pkg::eq_adapt_cfg_t``) and are sampled in every
decision cycle.

.. list-table:: Adaptation settings
   :header-rows: 1

   * - Setting
     - Default
     - Meaning
   * - ``FREEZE``
     - 0
     - stop every update
   * - ``TRAIN_LEAD``
     - 6
     - ``D - lag_i`` in the adaptive modes (4 bits)
   * - ``EST_SHIFT``
     - 3
     - threshold of the first tap, ``2^-EST_SHIFT`` of the main cursor
   * - gears 0 to 3
     - see *Gears*
     - ``rc``, ``rb``, ``LENGTH``
   * - ``EQ_TRACK.SHIFT``
     - 14
     - ``rc`` of decision-directed tracking
   * - ``EQ_CONV.THRESHOLD``
     - 336
     - ``E`` below this counts towards convergence (about 0.2 symbol
       squared a training position, 1.7 dB above the MMSE at 25.01 dB)
   * - ``EQ_CONV.RUN``
     - 2
     - blocks in a row below the threshold

Ports of the adaptation
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table:: Adaptation ports of ``qph_eq``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``mode_i``
     - in
     - ``qph_pkg::eq_mode_e``
     - adaptation mode from ``qph_link``
   * - ``train_restart_i``
     - in
     - ``logic``
     - one-cycle restart of the adaptation
   * - ``lag_i``
     - in
     - ``qph_acq_pkg::lag_t``
     - main-cursor lag in use, the same value that ``qph_acq`` and
       ``qph_timing`` get
   * - ``adapt_cfg_i``
     - in
     - ``qph_eq_pkg::eq_adapt_cfg_t``
     - adaptation settings
   * - ``report_o``
     - out
     - ``qph_pkg::eq_report_t``
     - ``converged``, ``offer_valid`` and ``offer_taps``, changing in the
       cycle after the decision cycle of a block start or a restart
   * - ``pilots_o``
     - out
     - ``logic``
     - the last header sub-block at the input came from the partner (see
       Partner pilots)
   * - ``est_valid_o``
     - out
     - ``logic``
     - an estimate has been published
   * - ``est_main_lag_o``
     - out
     - ``qph_acq_pkg::lag_t``
     - main-cursor lag of the last estimate
   * - ``status_o``
     - out
     - ``qph_eq_pkg::eq_adapt_status_t``
     - live taps, estimate, error power, gear and flags for the registers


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
   * - ``partner_valid_i``
     - in
     - ``logic``
     - the partner has reported its state in a good header
   * - ``partner_set_i``
     - in
     - ``logic [3:0]``
     - THP set that the partner reports in use
   * - ``psw_pending_i``
     - in
     - ``logic``
     - the partner's switch countdown runs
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
each run. The block schedule uses ``CW_PER_SB`` = 1. Every case runs the unit
in ``EQ_MODE_FIXED``, so none of them checks the adaptation.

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
   * - ``estimate_15m``, ``estimate_50m``
     - channel estimate over four blocks with ``EST_SHIFT`` changed every
       block, lag 2 on both channels at the default threshold
   * - ``training_50m``
     - estimate, restart in ``EQ_MODE_TRAIN``, training to the offer and two
       blocks more
   * - ``tracking_50m``
     - training with ``lag_i`` at the main cursor of the channel table (3),
       then 32 blocks in ``EQ_MODE_DATA`` on precoded data with the offered
       set, anchor tap unchanged and the largest tap at the anchor
   * - ``fallback_15m``
     - training and Data, then a fallback restart in mid-block, the training
       bank converging to a new offer while bank ``L`` tracks and ``psw_next_i``
       is held high (no switch at the block start that takes the offer), a
       block start without ``psw_next_i``, the bank switch at the named block
       start and Data again
   * - ``fallback_back_15m``
     - as ``fallback_15m``, then a second named block start in
       ``EQ_MODE_FALLBACK`` with the line back on the first offer, after which
       the live feedback set is the one that was live before the fallback
   * - ``restart_15m``
     - restarts inside S2_3 with updates in flight, on a block-start position,
       two pulses back to back, and in ``EQ_MODE_DATA``
   * - ``freeze_50m``
     - ``FREEZE`` for a block in training (taps and gear held) and for a block
       in Data
   * - ``gears_15m``
     - gear registers at the ends of their ranges (a ``LENGTH`` of 0, shifts 0
       and 15) with saturating accumulators, a ``TRAIN_LEAD`` of 9, a lag of 12
       that clamps ``D`` to 15, ``EQ_CONV.RUN`` of 0
   * - ``gaps_15m``
     - training, then Data and fallback with one cycle in 16 without a sample
       inside data sub-blocks
   * - ``silent_15m``, ``silent_50m``
     - training, then two (15 m) or one (50 m) blocks in which the line sends
       S1 alone, with ``pilots_o`` checked low at every S2 of those blocks and
       high before and after, the live taps, the gear and the estimated lag
       unchanged across the silent blocks, and training on to the offer once S2
       returns
   * - ``weak_headers_15m``
     - the line sends its headers at 18 against pilots at 144, below a
       quarter: estimate from the second block, ``pilots_o`` high at every S2
       of a training block, and training to the offer
   * - ``converge_15m``, ``converge_50m``
     - full-size blocks at 25.01 dB, converged within 4 blocks (15 m) and
       5 blocks (50 m) of the restart
   * - ``training_mid_50m``, ``tracking_mid_50m``, ``fallback_mid_15m``,
       ``gaps_mid_15m``
     - as the cases without ``mid``, with the first restart acting on position
       300 of a block instead of the block start

In the adaptation cases the expected ``eq_o`` of every sample, ``report_o`` in
every cycle and ``est_valid_o`` with ``est_main_lag_o`` come from the fixed-point
adaptation model of ``dv/model`` through DPI. The estimate outputs may take
either the old or the new value for 64 cycles after the decision cycle of a
block start. The register values on ``status_o`` have no cycle timing of their
own, so each field is compared once the model has held it for 64 cycles. The
line comes from the model transmitter and the C channel at 25.01 dB, with zero
data sub-blocks in training and data precoded with the offered set in Data.
The testbench tags every ADC word with the symbol whose channel tap 0 falls on
it, as the model does, and no acquisition moves the tags with ``lag_i``. On the
50 m channel the estimate (2) then places the anchor one tap before the largest
FFE tap, so the tracking case drives ``lag_i`` with the table value, as software
would load ``MAIN_LAG``. The cases run with the unit's ``CW_PER_SB`` of 1, so in the full-size cases the
block timing of the management sets times out inside each block, which the
adaptation does not use. The timing part of design review row 3 (the
decision-directed timing loop walking the main tap) needs the timing loop and
is covered at the top level, not here.

``+converge_blocks`` sets the number of full blocks that ``converge`` allows
(4 unless given).
