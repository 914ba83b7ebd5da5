Acquisition and timing recovery
===============================

The receive front end takes one ADC word per ``clk_rx`` cycle. ``qph_acq``
finds S1 in the ADC words, creates the receive position tag that travels with
every sample from then on, steers the PGA gain word and measures a coarse
sampling phase and a coarse frequency offset. ``qph_timing`` runs a
proportional-integral loop that drives the PLL frequency word. A pilot-aided
timing error detector on the raw ADC words runs in every state, and in Data a
decision-directed detector on the FFE outputs joins it. Neither unit has
backpressure.

.. list-table:: Modules
   :header-rows: 1

   * - Module
     - Function
   * - ``qph_acq``
     - search, confirm and track states, coarse frequency, status
   * - ``qph_acq_corr``
     - 128-sample S1 correlator, window energy, threshold and peak detector
   * - ``qph_acq_tag``
     - block position counter and ``rx_tag_t``
   * - ``qph_acq_phase``
     - coarse phase of a peak from its two neighbours
   * - ``qph_acq_agc``
     - PGA gain control on the S1 power
   * - ``qph_timing``
     - error selection, gears, loop filter, frequency word, phase load, lock
       detector
   * - ``qph_timing_ted``
     - channel estimate at three lags on S1 and S2, normalized timing error
   * - ``qph_timing_dd``
     - decision-directed timing error on FFE outputs
   * - ``qph_acq_pkg``
     - widths, types, S1 levels and S2 start states shared by both units

S1 correlator
-------------

Every cycle the correlator forms::

   c[n] = sum over i = 0 to 127 of s[i] * a[n - 127 + i]

where ``a`` are the ADC words and ``s[i]`` the levels of S1 (+1 for bit 0).
The levels are constants computed at elaboration from the S1 generator of the
specification. The sum is an add and subtract tree of four stages, four inputs
a stage. A running sum of ``a^2`` over the same 128 samples gives the window
energy ``E[n]``.

A sample is a candidate when::

   c[n] > 0  and  2 * c[n]^2 >= thresh_i * E[n]

that is, when the normalized correlation ``c^2 / (128 E)`` reaches
``thresh_i / 256``. Because the test is normalized, it does not depend on the
gain, and a window that overlaps S1 only partly, or holds only guard zeros and
noise, stays far below it. A candidate is a peak when its correlation is
larger than that of the two samples before it and at least that of the two
samples after it, so the earliest sample wins a tie. The energy and the
history of the correlator are never cleared. Counting the first sample taken
after reset as sample 0, a sample can be a peak from sample 129 on, because the
five windows of its decision then hold only samples taken after reset. That
sample leaves the unit 140 cycles after sample 0.

Through the fiber the correlation traces the channel response, so the peak
lies on the main cursor. On the 15 m channel the normalized correlation at
the peak is about 0.64, on the 50 m channel about 0.55, and random PAM16 data
gives about 1/128, so ``thresh_i`` = 64 (0.25) leaves a wide margin on both
sides.

Block timing and the position tag
---------------------------------

The sample at the correlation peak is the one that carries the main cursor of
the last S1 symbol. ``qph_acq`` gives it the tag of S1 symbol
``143 + main_lag_i``, so a sample carries the tag of the transmitted symbol
whose main cursor arrives ``main_lag_i`` samples later. If you set
``main_lag_i`` to the lag of the largest tap of the symbol-spaced channel, this
is the alignment that the equalizer's main-tap delay assumes, and you must give
``qph_timing`` the same value. The tag then counts through the block exactly
as the specification's *Receive position tag* section describes. Fields that
do not apply are 0: ``small_index`` in S1 and in data, ``cw`` and ``cw_sym``
in small sub-blocks.

.. list-table:: States
   :header-rows: 1

   * - State
     - Action
     - Leaves when
   * - search
     - looks for any peak
     - a peak is found: the tag starts at that sample and ``smp_valid_o``
       rises
   * - confirm
     - looks for the next S1 peak within the window, one block later
     - a peak is found in the window: the tag is set to that peak again,
       ``s1_hit_o`` pulses and the coarse frequency is computed; or the window
       passes without a peak: back to search, ``smp_valid_o`` falls
   * - track
     - checks for a peak at the expected sample of every block
     - ``s1_miss_limit_i`` consecutive misses: back to search,
       ``locked_o`` and ``smp_valid_o`` fall and ``s1_lost_o`` pulses

The first peak inside the confirm window is taken. The confirm window is
``floor(L / 4096) + 8`` samples on either side of the
expected peak, where ``L`` is the block length: 15 samples for
``CW_PER_SB`` = 1 and 63 for ``CW_PER_SB`` = 8, which covers 250 ppm. Note
that the tag is reloaded at the confirming peak, so it can jump by up to the
window size inside S1 of that block.

In the track state a peak one sample early or late leaves the expected sample
below a neighbour, so it counts as a miss exactly like a missing S1. Each miss
pulses ``s1_miss_o``. A value of 0 in ``s1_miss_limit_i`` acts as 1. After a
late shift of one sample the search finds the same S1 one cycle after the
loss and block timing is back one block later. ``restart_i`` returns to search
at once without a pulse on ``s1_lost_o``, and a peak in the next cycle is
already taken. In ``qph_core`` the startup machine
pulses ``restart_i`` with every relink, so the timing loop opens and closes
again on a fresh pair of S1 with a new coarse frequency estimate.

Coarse phase
------------

For every peak that it uses, ``qph_acq`` estimates where the pulse maximum
lies between samples. With ``c`` the correlation of the peak and ``c_e`` and
``c_l`` those of the samples one before and one after it, both neighbours are
first corrected for the S1 sidelobe at lag 1 (``R(1)`` = -7 of 128), which
every neighbour otherwise carries from the peak::

   r    = floor(c * R(1) / 128)
   c_e' = c_e - r
   c_l' = c_l - r
   n    = min(max(late ? c_l' : c_e', 0), c)     late = (c_l' > c_e')
   q    = floor(32 * n / (c + n))                 0 to 16
   coarse_phase_o = late ? q : -q

The quotient comes from five compare-and-subtract stages. A positive phase
means that the pulse maximum lies after the sample. The rule is exact for a
triangular pulse. On a symmetric raised-cosine pulse it reads about 0.08
symbol short, and on the asymmetric fiber channels it carries the channel's
own skew, so you should treat it as a coarse figure.

Coarse frequency
----------------

The confirming peak arrives ``d`` samples from where a block of exactly ``L``
samples would put it (``d`` is the sample position of the confirming peak
minus the expected one, within the confirm window). With the coarse phases
``p1`` of the first peak and ``p2`` of the confirming peak, the spacing error
in 1/32 sample is ``D``, and the estimate is::

   D  = 32 * d + p2 - p1
   FS = floor((floor(2^36 / L) + 1) / 2)          round(2^35 / L)
   coarse_freq_o = sat24(-floor(D * FS / 2^8))

where ``sat24`` saturates to [-2^23, 2^23 - 1]. ``FS`` is 152,174 for
``CW_PER_SB`` = 8 and 1,068,932 for ``CW_PER_SB`` = 1. The value is a
correction to the frequency word that was in effect while the two peaks were
measured. ``coarse_freq_valid_o`` pulses in the cycle in which ``locked_o``
rises. If you change the held frequency word between the two peaks, the
estimate is wrong by the change.

AGC
---

At every S1 hit, in confirm and in track, the AGC takes the window energy
``E`` of the peak, which is the sum of ``a^2`` over the 128 samples that end
at the peak sample, an unsigned 24-bit value. Both ``E`` and the target power
``P = 128 * AGC_TARGET^2`` pass through a piecewise-linear base-2 logarithm
in 1/16 octave::

   lg(x) = 16 * k + floor(x * 16 / 2^k) - 16     k = index of the leading one of x
   lg(0) = 0

For ``k < 4`` the bits below the leading one are taken with zeros appended,
which the formula above gives exactly. The gain word then moves by three
quarters of the difference, which converts 1/16 octave of power into 0.25 dB
gain steps::

   delta = lg(P) - lg(E)
   s     = floor(3 * delta / 4)
   s     = 0            if -1 <= s <= 1
   s     = clip(s, -24, 24)
   GAIN  = clip(GAIN + s, 0, 255)

The gain word is ``pga_gain_o``, 0.25 dB a step with 128 at 0 dB. The step
of an S1 hit lands 2 cycles after ``s1_hit_o``. While ``AGC_HOLD`` is set the
gain word follows the register ``GAIN`` one cycle later. When ``AGC_HOLD`` is
cleared the loop starts from ``GAIN``, and a step is used only if
``AGC_HOLD`` was clear at the unit in the cycle before ``s1_hit_o`` and in the
two cycles after that one. In reset the gain word is 128. The gain word loads
``GAIN`` whenever ``AGC_HOLD`` was set in either of the two cycles before, a
reset cycle counting as set, so it reads ``GAIN`` from the second cycle after
reset and one cycle after ``AGC_HOLD`` is set.

Pilot-aided timing error detector
---------------------------------

For every S1 and S2 sub-block ``qph_timing`` correlates the ADC words with the
known pilot symbols at three lags around the main cursor ``m`` (``MAIN_LAG``)::

   h(l) = sum over i = 0 to 127 of s[i] * a[16 + i + l],   l = m - 1, m, m + 1
   E_m  = sum over i = 0 to 127 of a[16 + i + m]^2

where ``a[k]`` is the ADC word tagged with symbol ``k`` of the sub-block and
``s[i]`` the pilot levels (+1 for bit 0; S1 from its seed, S2k from the S2
generator state at the start of S2k). All sums are exact. The error is the
difference of the outer lags divided by the main lag, truncated toward zero
and limited to 13 bits of magnitude::

   e = h(m - 1) - h(m + 1)
   t = sign(e) * 8191                          if |e| >= 2 * h(m)
   t = sign(e) * floor(|e| * 4096 / h(m))      otherwise

``t`` is a 14-bit signed value in 1/4096 of the main cursor (``ted_t``), and
``sign(0)`` is +1. A sample late against the detector zero gives a positive
error. The quotient comes from a shift-and-subtract divider, one bit a cycle,
which has 2,296 cycles or more between pilots. A pilot gives no error when
any of the samples tagged ``15 + m`` to ``144 + m`` of the sub-block arrived
without ``smp_valid`` or with a tag that does not follow the one before, when
``h(m) <= 0``, or when ``h(m)^2 < 32 * E_m``. The last test rejects the S2
slots of a partner that sends S1 only, where noise passes it with a
probability near 1e-8, while a real pilot within half a symbol of the main
cursor has a normalized correlation above 0.34 on either fiber channel.

The detector runs in every state of the link, whether or not the
decision-directed detector is on.

The detector zero is where ``h(m - 1)`` equals ``h(m + 1)``. On the 15 m
channel it lies 0.31 symbol after the pulse maximum and on the 50 m channel
0.28 symbol after it, and the sample that the correlator picks stays the peak
there. The gain of the detector around its zero is about 0.7 per symbol on
the ideal channel, 1.6 on 15 m and 1.5 on 50 m.

Decision-directed timing error detector
---------------------------------------

In Data the pilots come once per data sub-block, so a second detector works on
the data symbols themselves. It is a Mueller-Muller detector on the FFE
outputs ``z`` (``ffe_i``, 7 fractional bits) against decisions on the
THP-expanded lattice, the odd integers::

   v[n] = 2 * floor(z[n] / 256) + 1                 odd integer, -63 to 63
   u[n] = z[n-1] * v[n] - z[n] * v[n-1]             exact, 1/128 symbol^2

The detector is blind to the post-cursors that THP cancels, which is why it
may work on FFE outputs where a detector against the transmitted symbols may
not. With ``x`` the THP output and ``c = (1, b1, b2, ...)`` the response that
the FFE leaves, the expanded symbols are ``v = c * x``, and at the phase where
the FFE was trained the FFE output is ``z = c * x`` too. The mean of ``u`` is
then ``sigma_x^2`` times the cross-correlation of ``c`` with itself at lag -1
minus that at lag +1, and an autocorrelation is symmetric, so the mean is zero
whatever ``b1`` is. Away from that phase the mean follows the pre-cursor minus
the post-cursor that the sampling offset adds, with the sign of the
pilot-aided detector. The tracking FFE re-equalizes a slow phase change with
the taps around its anchor, though, so the detector zero moves with the FFE
and the detector sees only the phase changes that are fast against the FFE's
tracking. The loop therefore uses it only through the offset described in
section *Loop*.

A pair ``(n-1, n)`` is used when both FFE outputs arrived with ``ffe_valid``,
both tags are of kind data in the same data sub-block and the symbol index of
``n`` is that of ``n-1`` plus one. Pairs are summed and an error is formed
every ``N = 2^DD_LENGTH`` pairs::

   S = sum of u over N pairs                         exact
   t = clip(floor(S / 2^DD_SHIFT), -8191, 8191)

``t`` has the format of the pilot-aided error. ``DD_LENGTH`` values below 4 act
as 4. A pair counts only if ``dd_enable_i`` is high and ``dd_hold_i`` low in
the cycle in which its second output is at ``ffe_i``. The sum and its pair
count are cleared in every such cycle in which ``dd_enable_i`` is low or
``dd_hold_i`` high, and they continue across pilots, headers and gaps
otherwise.

With ``g`` the response at the FFE output, the mean of ``u`` per pair is
``128 * sigma_v^2 * (g(-1) - g(+1))``, where ``sigma_v^2`` is the power of the
expanded symbols (85.3 times the energy of ``c``). The pilot-aided error is
``4096 * (g(-1) - g(+1))`` in the same sense, so ``DD_SHIFT = DD_LENGTH + 2``
gives a decision-directed error of 2/3 of the pilot-aided one or more.

Loop
----

Both detectors feed one proportional-integral loop. Its state is the
integrator ``I``, a 32-bit signed value with 8 fractional bits below the
frequency word, and the loop word ``F``, 24 bits signed. The output
``freq_word_o`` is ``F`` plus a phase pulse described below.

The loop is closed while ``locked_i`` is high and ``LOOP_HOLD`` is clear.

* While ``LOOP_HOLD`` is set, ``I = 256 * FREQ`` and ``F = FREQ`` one cycle
  later, with ``FREQ`` the held frequency word of the registers.
* In the cycle in which the loop closes, ``F = sat24(F + c)`` and
  ``I = 256 * F``, where ``c`` is the latest coarse frequency estimate that
  has not yet been used (0 if there is none). An estimate is used by this
  step, and only by it.
* While the loop is neither held nor closed, ``I`` and ``F`` keep their values.
* In reset both are 0.

While the loop is closed, every timing error ``t`` that it takes updates both::

   g = t * 2^20
   I = sat32(I + floor(g / 2^KI))
   F = sat24(floor((I + floor(g / 2^KP)) / 2^8))

The sums are exact before saturation, ``sat32`` saturates to
[-2^31, 2^31 - 1], and the second line uses the integrator after the first.
A unit error (the main cursor) is worth ``2^(24 - KP)`` steps of the frequency
word at once and ``2^(24 - KI)`` steps for good.

Pilot errors
~~~~~~~~~~~~

The loop and the lock detector take a pilot-aided error as::

   p = clip(t - TED_OFFSET, -PILOT_CLIP, PILOT_CLIP)

so the loop settles where the detector reads ``TED_OFFSET`` instead of at its
zero. A ``PILOT_CLIP`` of 0 acts as 8191. The detector zero lies about 0.3
symbol after the pulse maximum on both fiber channels, where the MMSE of the
16-tap equalizer is 2.3 to 2.6 dB worse than at the maximum. With the reset
value of -1638 (-0.40) the mean error of the 13 S2 pilots reads
``TED_OFFSET`` 0.025 symbol after the pulse maximum on 15 m and 0.016 symbol
before it on 50 m. That phase is the timing reference of the specification
(section *Timing recovery*), and every timing figure below is measured from
it. The reset ``PILOT_CLIP`` of 1024 (about 0.16 symbol) is the linear range
of the detector. In gear 2 the proportional step of one error holds for a
whole pilot interval, and a skewed S2 that passes the detector's tests (a
reading near +1.9) moved the phase 0.075 symbol with a limit of 2048 and
0.042 with 1024.

Each pilot-aided error that leaves the detector is one of the following:

* in use: every S2 error, and every S1 error while ``PILOT_S1`` is set. It is
  taken with the gains of the current gear, counts towards the gear, reaches
  the lock detector and updates the decision-directed offset;
* a hold error: an S1 error while ``PILOT_S1`` is clear and no S2 error has
  left the detector since the last S1 error or the closing of the loop;
* dropped: any other S1 error.

Hold errors
~~~~~~~~~~~

A partner in S1-only sends no S2, and with ``PILOT_S1`` clear the loop would
then hold only the coarse frequency of its closing, which drifts the phase
out of the range in which S1 passes the detector within a few blocks. The
loop therefore takes each hold error with the gains ``S1_KP`` and ``S1_KI``,
in every state and whatever ``dd_enable_i`` is. A hold error is
``clip(t - TED_OFFSET, -8191, 8191)``, without the ``PILOT_CLIP`` limit,
because the first one arrives a block after the closing (the confirming S1
gives none) and at +-100 ppm the phase has moved by up to 0.57 symbol from the
coarse frequency error by then. It does not count towards the gear, does not
reach the lock detector and does not change the decision-directed mean or
offset. The reset gains are 11 and 12 (8 and 9 at ``CW_PER_SB`` = 1), which
are stable at one error a block with a gain margin of 2 or more on both
channels (specification, section *Timing recovery*).

Gears
~~~~~

The shifts ``KP`` and ``KI`` depend on the source of the error:

.. list-table:: Loop gains
   :header-rows: 1

   * - Error
     - Taken while
     - ``KP``, ``KI``
   * - pilot-aided, in use
     - ``dd_enable_i`` low, ``dd_hold_i`` high, or ``PILOT_IN_DATA`` set
     - ``KP_g``, ``KI_g`` of the current gear ``g``
   * - pilot-aided, hold
     - always
     - ``S1_KP``, ``S1_KI``
   * - decision-directed
     - while ``dd_hold_i`` is low, corrected by the offset while
       ``dd_enable_i`` is high
     - ``DD_KP``, ``DD_KI``

A pilot-aided error in use that the loop does not take still reaches the lock
detector.

The gear and its count start when the loop closes. The gear is the first
of 0, 1 and 2 whose length is not 0 (gear 2 has no length), and the count is
0. Every pilot-aided error in use that the loop takes raises the count, and
when the count reaches ``GEAR0_LENGTH`` in gear 0 or ``GEAR1_LENGTH`` in gear
1 the gear moves on to the next gear whose length is not 0 and the count
returns to 0. The error that completes a count is taken in the old gear. Hold
and decision-directed errors leave the gear alone. While the loop is open the
gear is 0.

The reset values run gear 0 for 8 errors and gear 1 for 13, with larger gains
than gear 2, so that the loop removes the error of the coarse estimates before
it starts to track. With ``CW_PER_SB`` = 8 the shifts are 7 and 10 in gear 0,
8 and 11 in gear 1 and 9 and 13 in gear 2, and with ``CW_PER_SB`` = 1 they
are 4 and 7, 5 and 8, and 6 and 10. Gear 1 spans 13 errors, one block of S2
pilots, because the sidelobes of each S2 shift its own error by up to 0.07 of
the main cursor (about 0.045 symbol) from the mean of the 13, and a gear that
ends inside a block leaves part of that pattern in the integrator.

Decision-directed path
~~~~~~~~~~~~~~~~~~~~~~

In Data the tracking FFE and a loop steered by the decision-directed detector
share a continuum of fixed points, so the pilots alone must decide where the
loop settles (specification, section *Timing recovery*). The loop keeps two
signed state values with 4 fractional bits below the error unit, the mean
``D`` and the offset ``O``, each with a flag that marks it primed. While
``dd_enable_i`` is low both are 0 and unprimed.

While ``dd_enable_i`` is high, every decision-directed error ``t`` that leaves
the detector is first biased and then updates the mean in the same cycle::

   d = clip(t + DD_BIAS, -8191, 8191)
   D = 16 * d                                   first error
   D = D + floor((16 * d - D) / 2^DD_MEAN)      every later error

and the loop takes the corrected error, formed from ``O`` as it stands at the
start of that cycle::

   d' = clip(d + floor(O / 16), -8191, 8191)

A decision-directed error deferred by one cycle because a pilot error is taken
first keeps its ``d'``. Every pilot-aided error in use ``p`` that leaves the
detector while ``D`` is primed updates the offset, from ``D`` and ``O`` as
they stand at the start of that cycle::

   O = clip(O + floor((16 * p - D - O) / 2^DD_TRACK), -16 * DD_LIMIT, 16 * DD_LIMIT)

starting from ``O`` = 0. A ``DD_LIMIT`` of 0 holds ``O`` at 0. Hold errors
never update ``O``. While ``dd_enable_i`` is low the decision-directed error
is taken as ``clip(t + DD_BIAS, -8191, 8191)``.

While ``dd_enable_i`` and ``dd_hold_i`` are both high, ``D``, ``O`` and their
flags keep their values, no error updates them, and a decision-directed error
that leaves the detector (at most the one still in its pipeline when the hold
rose) is dropped, together with one deferred by a pilot error. In the first
cycle of the hold the loop takes an error of 0 with the decision-directed
gains (unless it takes a pilot error in that cycle), which ends the
proportional step of the last decision-directed error. That step is meant to
last one error interval (261 symbols at ``DD_LENGTH`` 8) and would otherwise
last until the next pilot. The pilot errors in use steer the loop with the
gear gains as in Train. When
``dd_hold_i`` falls the path resumes from the held ``D`` and ``O``, and the
detector starts a new sum. The startup machine drives ``dd_hold_i`` around a
fallback (specification, section *Detectors in Data*).

The loop settles where the mean of ``d'`` is zero, and ``O`` follows the mean
of ``p - d`` there, so the mean pilot error is zero at the settle point
whatever the decision-directed detector reads. The offset is never primed
from a single pilot, because one pilot error scatters by about 0.03 symbol,
more than the linear range of the decision-directed detector (about +-90, or
0.025 symbol), and an unsmoothed first offset made the loop run away at full
size. ``DD_LIMIT`` keeps the demand on the detector near that range while the
FFE follows, and it must exceed the largest bias that the offset has to
absorb. ``DD_BIAS`` is a test mode that adds a detector bias, for example at
Data entry, to check that the loop does not walk. ``TIM_DD_OFFSET`` reads
``floor(O / 16)``, and ``dd_o`` shows the detector's error before the bias.

The decision-directed errors come every ``2^DD_LENGTH`` data symbol pairs
whatever the block size, one every 261 symbols at ``DD_LENGTH`` = 8. Their
gains carry a 20 ppm step of the partner's clock, which moves the phase 0.32
symbol between two S2 pilots. A linear model of that loop, with one error of delay, gives a peak lag of
0.009 to 0.010 symbol at the reset ``DD_KP`` and ``DD_KI`` of 1 and 6 for a
detector gain of 1.05 to 1.4 per symbol, against 0.16 to 0.21 symbol at the
earlier 6 and 13. The proportional gain is then 0.54 to 0.71 of the phase
error per decision-directed error, and the loop stays stable up to about 2.7
times the larger detector gain. The
FFE's tracking step must be slow against these gains, so that the FFE does
not re-equalize a phase change before the detector has seen it, and
``EQ_TRACK.SHIFT`` is 14 at reset for that reason (section *Loop and tracking
equalizer in Data*).

Timing of the updates
~~~~~~~~~~~~~~~~~~~~~

The loop takes one error a cycle. When a pilot-aided (or hold) and a
decision-directed error are both to be taken in the same cycle, the
pilot-aided one is taken first and the decision-directed one in the next
cycle, under the conditions of that next cycle. An error is taken when it is
valid in a cycle in which the loop is closed. Its update of ``I`` lands 2
cycles later and that of ``F`` 3 cycles later, and both land even if the loop
has opened meanwhile, unless ``LOOP_HOLD`` or a new closing sets ``I`` and
``F`` in the same cycle, which takes priority. ``D`` and ``O`` are updated in
the cycle in which their error leaves the detector, whether or not the loop
is closed.

Phase load
----------

The coarse frequency removes the drift, and a phase load can move the
sampling instant to the detector zero in one step. When ``PHASE_LOAD_ENABLE``
is set and the loop closes in the cycle in which ``coarse_freq_valid_i`` is
high, the loop takes the coarse phase ``p = coarse_phase_i`` of the confirming
peak and, for exactly ``2^PHASE_LOAD_LENGTH`` cycles starting in the cycle
after the closing, drives::

   P = p + PHASE_OFFSET                              1/32 symbol
   freq_word_o = sat24(F - P * 2^(27 - PHASE_LOAD_LENGTH))

which moves the sampling instant later by ``P / 32`` symbol in all.
``PHASE_OFFSET`` is where the loop settles after the pulse maximum, in
1/32 symbol. ``PHASE_LOAD_LENGTH`` values below 10 act as 10. In every other
cycle ``freq_word_o = F``. From the closing cycle to the last cycle of the
pulse the loop takes no error and the lock detector sees none, because those
errors were measured before the phase moved. An opening of the loop ends the
pulse at once.

At any ``CW_PER_SB`` other than 1 the load is on at reset with an offset of 0,
because the timing reference at the reset ``TED_OFFSET`` lies within 0.025
symbol of the pulse maximum. With the partner sending S1 only, the first hold
error comes a block after the closing, and on 15 m the coarse estimate reads
1.3 to 2.0 ppm high (0.3 to 0.45 symbol a block). Without the load a start
phase in the early half passes -0.6 symbol before that S1, which then fails
the detector's test, and block timing falls. At ``CW_PER_SB`` = 1 the coarse
error reaches 17 ppm (0.57 symbol a block), the load made things worse, and it
is off at reset with the offset of 9 that suits both channels when it is
switched on.

Lock detector
-------------

The lock detector watches every pilot-aided error in use that arrives while
the loop is closed, whether or not the loop takes it, and never a hold error,
a decision-directed error or an error during the phase pulse. It first limits
the magnitude, ``a = min(|p|, 2 * UNLOCK_THRESH)``, and keeps an average ``A``
with 2 fractional bits, set by the first error after the loop closes and then
updated::

   A = 4 * a                                 first error
   A = A + floor((4 * a - A) / 4)            every later error
   M = floor(A / 4)

In the cycle after each error ``M`` is compared with the thresholds, and two
counts of consecutive errors are kept:

* ``M > UNLOCK_THRESH``: the count above rises, the count below is cleared,
  and when the count above reaches ``UNLOCK_COUNT`` the lock falls.
* ``M < LOCK_THRESH``: the count below rises, the count above is cleared, and
  when the count below reaches ``LOCK_COUNT`` the lock rises, but only if the
  gear in effect in the cycle of the comparison is 2.
* otherwise both counts are cleared and the lock keeps its value.

Both counts stop at 255. A count register of 0 acts as 1. While the loop is
open the lock is low, both counts are 0 and ``A`` waits for its first error.
``timing_lock_o`` is the lock, and ``lock_lost_o`` is high for one cycle,
the cycle after every fall of the lock, whatever made it fall. Because of the
limit, one error of any size cannot take the lock down while ``M`` is at most
``UNLOCK_THRESH / 2`` and the errors after it stay within ``UNLOCK_THRESH``.

Floating-point mode
-------------------

The C model's floating-point mode keeps this structure with real numbers. It
drops every ``floor``, every ``sat24`` and ``sat32`` and the limit of 8191 on
the errors, so the pilot-aided error is ``4096 * e / h(m)``, the
decision-directed error is ``S / 2^DD_SHIFT``, and ``I``, ``F``, ``D``, ``O``,
the phase pulse, the lock average, the coarse phase and the coarse frequency
are real. A hold error is ``t - TED_OFFSET`` without a limit, and a corrected
decision-directed error is ``d + O / 16``. The limits that are decisions of
the design stay: ``PILOT_CLIP`` on every pilot-aided error in use (it is a
decision about a bad pilot) and ``DD_LIMIT`` on ``O``. The AGC takes
``lg(x) = 16 * log2(x)`` and moves a real gain word by ``0.75 * delta``, with
the dead band of one step, the limit of 24 steps and the range 0 to 255 kept.
The other decisions also stay as they are: the peak choice, the pilot
acceptance tests, the odd-integer decision ``v``, the choice between in use,
hold and dropped, and every comparison and count of the lock detector and the
gear.

Loop registers
--------------

The loop settings are registers in the extended map (see the interface
specification, section *Timing loop registers*). Reset values that depend on
the block size are given for the core's ``CW_PER_SB`` of 8 (any size other
than 1) and, in parentheses, for 1.

.. list-table:: Names used above
   :header-rows: 1

   * - Name
     - Register field
     - Reset
   * - ``KP_g``, ``KI_g``
     - ``TIM_GEAR0`` to ``TIM_GEAR2``, ``KP`` and ``KI``
     - 7, 10; 8, 11; 9, 13 (4, 7; 5, 8; 6, 10)
   * - ``GEAR0_LENGTH``, ``GEAR1_LENGTH``
     - ``TIM_GEAR_LENGTH``
     - 8, 13
   * - ``DD_KP``, ``DD_KI``
     - ``TIM_DD_GAIN``
     - 1, 6
   * - ``DD_LENGTH``, ``DD_SHIFT``, ``PILOT_S1``, ``PILOT_IN_DATA``
     - ``TIM_DD``
     - 8, 10, 0, 0
   * - ``S1_KP``, ``S1_KI``
     - ``TIM_S1_GAIN``
     - 11, 12 (8, 9)
   * - ``DD_MEAN``, ``DD_TRACK``
     - ``TIM_DD_FILTER``
     - 4, 4
   * - ``DD_LIMIT``
     - ``TIM_DD_LIMIT``
     - 96
   * - ``DD_BIAS``
     - ``TIM_DD_BIAS``
     - 0
   * - ``PILOT_CLIP``
     - ``TIM_PILOT_CLIP``
     - 1024
   * - ``TED_OFFSET``
     - ``TIM_TED_OFFSET``
     - -1638
   * - ``LOCK_THRESH``
     - ``TIM_LOCK_THRESH``
     - 409
   * - ``UNLOCK_THRESH``
     - ``TIM_UNLOCK_THRESH``
     - 1228
   * - ``LOCK_COUNT``, ``UNLOCK_COUNT``
     - ``TIM_LOCK_COUNT``
     - 4, 1
   * - ``PHASE_LOAD_ENABLE``, ``PHASE_LOAD_LENGTH``, ``PHASE_OFFSET``
     - ``TIM_PHASE_LOAD``
     - 1, 12, 0 (0, 12, 9)
   * - ``LOOP_HOLD``, ``FREQ``
     - ``MODE``, ``FREQ_LO`` and ``FREQ_HI``
     - 0, 0
   * - ``MAIN_LAG``, ``AGC_HOLD``, ``GAIN``, ``AGC_TARGET``
     - ``MAIN_LAG``, ``MODE``, ``GAIN``, ``AGC_TARGET``
     - 2, 0, 128, 64

``TIM_DD_OFFSET`` is read-only and gives ``floor(O / 16)``.

Ports
-----

.. list-table:: ``qph_acq`` ports (parameter ``CW_PER_SB``)
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - ``clk_rx`` and its active-low reset
   * - ``adc_i``
     - in
     - ``adc_word_t``
     - ADC word, one a cycle
   * - ``restart_i``
     - in
     - logic
     - return to search
   * - ``thresh_i``
     - in
     - ``thresh_t`` (8)
     - peak threshold, normalized correlation in 1/256
   * - ``main_lag_i``
     - in
     - ``lag_t`` (4)
     - lag of the main cursor in samples
   * - ``s1_miss_limit_i``
     - in
     - ``miss_limit_t`` (4)
     - consecutive missed S1 for loss of lock
   * - ``agc_enable_i``
     - in
     - logic
     - AGC on, otherwise the gain follows ``gain_i``
   * - ``gain_i``
     - in
     - ``gain_t``
     - gain word of the register, start value of the AGC
   * - ``agc_target_i``
     - in
     - ``agc_target_t`` (8)
     - rms of the S1 samples in ADC codes
   * - ``smp_valid_o``
     - out
     - logic
     - block timing exists, ``smp_tag_o`` is meaningful
   * - ``smp_o``
     - out
     - ``adc_word_t``
     - ADC word, delayed
   * - ``smp_tag_o``
     - out
     - ``rx_tag_t``
     - position tag of ``smp_o``
   * - ``pga_gain_o``
     - out
     - ``gain_t``
     - PGA gain word
   * - ``coarse_freq_valid_o``
     - out
     - logic
     - pulse, ``coarse_freq_o`` is new
   * - ``coarse_freq_o``
     - out
     - ``freq_word_t``
     - frequency correction from the spacing of two S1
   * - ``locked_o``
     - out
     - logic
     - block timing confirmed
   * - ``s1_hit_o``
     - out
     - logic
     - pulse, S1 found where expected (confirm and track)
   * - ``s1_miss_o``
     - out
     - logic
     - pulse, S1 missing or off by a sample in track
   * - ``s1_lost_o``
     - out
     - logic
     - pulse, loss of lock after ``s1_miss_limit_i`` misses
   * - ``peak_o``
     - out
     - ``corr_t`` (17)
     - correlation of the last peak used
   * - ``coarse_phase_o``
     - out
     - ``phase_t`` (6)
     - coarse phase of the last peak used, 1/32 symbol

.. list-table:: ``qph_timing`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - logic
     - ``clk_rx`` and its active-low reset
   * - ``smp_valid_i``, ``smp_i``, ``smp_tag_i``
     - in
     - logic, ``adc_word_t``, ``rx_tag_t``
     - tagged samples from ``qph_acq``
   * - ``ffe_valid_i``, ``ffe_i``, ``ffe_tag_i``
     - in
     - logic, ``ffe_out_t``, ``rx_tag_t``
     - FFE outputs and their tags from ``qph_eq``
   * - ``dd_enable_i``
     - in
     - logic
     - decision-directed detector on (Data)
   * - ``dd_hold_i``
     - in
     - logic
     - decision-directed path held, ``D`` and ``O`` kept (around a fallback)
   * - ``locked_i``
     - in
     - logic
     - ``locked_o`` of ``qph_acq``
   * - ``coarse_freq_valid_i``, ``coarse_freq_i``
     - in
     - logic, ``freq_word_t``
     - coarse frequency of ``qph_acq``
   * - ``coarse_phase_i``
     - in
     - ``phase_t``
     - ``coarse_phase_o`` of ``qph_acq``
   * - ``main_lag_i``
     - in
     - ``lag_t``
     - the same value as for ``qph_acq``
   * - ``loop_hold_i``, ``freq_hold_i``
     - in
     - logic, ``freq_word_t``
     - ``LOOP_HOLD`` and the held frequency word
   * - ``cfg_i``
     - in
     - ``qph_pkg::timing_cfg_t``
     - the timing loop registers
   * - ``freq_word_o``
     - out
     - ``freq_word_t``
     - PLL frequency word
   * - ``lock_o``
     - out
     - logic
     - timing lock
   * - ``lock_lost_o``
     - out
     - logic
     - pulse, the cycle after ``lock_o`` falls
   * - ``gear_o``
     - out
     - logic [1:0]
     - current gear
   * - ``ted_valid_o``, ``ted_o``
     - out
     - logic, ``ted_t`` (14)
     - pilot-aided error of each accepted pilot, 1/4096
   * - ``dd_valid_o``, ``dd_o``
     - out
     - logic, ``ted_t`` (14)
     - decision-directed error of the detector, 1/4096, before the bias
   * - ``dd_offset_o``
     - out
     - ``ted_t`` (14)
     - ``floor(O / 16)``, the decision-directed offset, 1/4096

``ted_o`` and ``dd_o`` hold their last error between valid cycles and are 0
after reset.

.. list-table:: Latencies
   :header-rows: 1

   * - From
     - To
     - Cycles
   * - ``adc_i``
     - ``smp_o``, ``smp_tag_o``, ``smp_valid_o``
     - 11
   * - the output sample tagged S1 symbol ``143 + main_lag_i``
     - ``s1_hit_o``, ``s1_miss_o``, ``s1_lost_o``
     - 0
   * - the peak sample at ``smp_o`` (with ``s1_hit_o`` or ``smp_valid_o``
       rising)
     - ``peak_o``
     - 0
   * - ``s1_hit_o`` of the confirming S1
     - ``locked_o``, ``coarse_freq_valid_o``
     - 9
   * - ``s1_hit_o``, or ``smp_valid_o`` rising
     - ``coarse_phase_o``
     - 7
   * - ``s1_hit_o``
     - ``pga_gain_o``
     - 2
   * - last pilot sample at ``smp_i`` (symbol ``144 + main_lag_i``)
     - ``ted_valid_o``
     - 17
   * - last pair sample at ``ffe_i``
     - ``dd_valid_o``
     - 4
   * - ``ted_valid_o`` or ``dd_valid_o`` of an error taken at once
     - ``freq_word_o``
     - 3
   * - ``ted_valid_o``
     - ``lock_o``
     - 2
   * - ``ted_valid_o`` of a pilot in use with ``D`` primed and
       ``dd_enable_i`` high
     - ``dd_offset_o``
     - 1
   * - ``lock_o`` falling
     - ``lock_lost_o``
     - 1
   * - ``locked_i`` rising or ``LOOP_HOLD`` falling
     - seeded ``freq_word_o``, first cycle of the phase pulse
     - 1
   * - held word
     - ``freq_word_o`` while held
     - 1

Verification
------------

``tb_acq`` in ``dv/tb/acq`` drives both units through the C channel model
over DPI, with the fractional sampling phase, the frequency word and the gain
word fed back from the units. The bench generates its own transmit blocks
(S1 and S2 from generators written from the specification and checked against
its first 32 S1 bits, random PHS levels, random PAM16 data, guard zeros) and
keeps its own position counter. Every ADC word that leaves ``qph_acq`` is
compared with the word that went in 11 cycles earlier, and with ``ppm`` = 0
every tag is compared with the bench's own. At every peak that ``qph_acq``
uses, ``peak_o`` and ``coarse_phase_o`` are compared with the bench's own
correlation of the ADC words and its own evaluation of the phase rule, and
with the AGC on every gain step is compared with the AGC rule above on the
bench's own window energy.

For the decision-directed detector the bench precodes its data with THP and
runs an FFE of the specification's formula on the stream that ``qph_timing``
receives. Both sets come from an MMSE-DFE design for the channel sampled at
the pilot-aided detector zero. In ``dd_loop`` cases the sets are designed
again when Data starts, at the mean phase where the pilot-aided loop sat
during the block before, which stands in for equalizer training.

Unlike the receiver's equalizer, the bench's FFE does not track. It keeps the
sets designed at the entry to Data for the rest of the case, so the
decision-directed detector has a fixed zero of its own near the design phase,
as with ``EQ_ADAPT.FREEZE`` set in the link run. The offset ``O`` must then
hold the whole difference between that zero and the pilots' zero for as long
as Data lasts, and a phase that moves more than about 0.025 symbol from the
design phase stays out of the detector's range, because no FFE follows it.
The reset values of the Data path were chosen on the link run with the
tracking FFE (section *Loop and tracking equalizer in Data*), so the
``dd_loop`` cases check the rules of the loop at those values on another
equalizer than the receiver's, and their figures do not stand for the top
level. On 50 m at full size the decision-directed errors read about -35/4096
where the pilots settle, so ``O`` must carry a large part of the detector's
range, and ``dd_loop_full`` slips by a symbol in its first block of Data at
``DD_LIMIT`` 96 (see :doc:`known_issues`).

Every ``ted_o`` and ``dd_o`` is compared with an independent computation on the
streams that ``qph_timing`` receives. ``freq_word_o``, ``lock_o``,
``lock_lost_o``, ``gear_o`` and ``dd_offset_o`` are compared in every cycle
with the bench's own model of the loop, gear, phase pulse, hold, offset and
lock rules above. ``+cw=8`` runs the full block size. Timing errors are
measured against the sampling instants of the channel model, every 97th
sample.

With ``+cmodel=1`` the bench also steps the C model of the loop (see
:doc:`model`) on the inputs of ``qph_timing`` in every cycle and compares
``freq_word_o``, ``lock_o``, ``lock_lost_o``, ``gear_o``, ``ted_o``, ``dd_o``
and ``dd_offset_o`` with it, so these outputs are checked against a model that
contains its own detectors. The model gives the offset after its cycle, which
the unit shows one cycle later, so ``dd_offset_o`` is compared with the
model's value of the cycle before. The ``model_`` cases repeat the loop, gear,
step, hold, reset, loss, phase load and decision-directed cases this way, and
add a hold with three releases (``model_hold_twice``), a short hold after
timing lock (``model_loop_rehold``), 16 pairs an error (``model_dd_only``,
``model_dd_collide``), a partner in S1-only for 20 blocks on both channels
(``model_s1_hold``, ``model_s1_hold_50m``, 34 hold errors), a bias of +41 from
Data entry (``model_dd_offset``), a bad pilot in Data limited by
``PILOT_CLIP`` (``model_dd_clip``) and a hold of two blocks with the bias of
+41 from Data entry (``model_dd_handover``), these last five at the reset
values.
The decision-directed cases run at the reset ``DD_KP`` and ``DD_KI``, except
``model_dd_collide``, which keeps 10 and 17 on purpose. Every ``model_`` case
agrees with the model in every cycle (``make test``, ``acq/model_*``: 42
cases, 21.2 million cycles, 5,076 pilot-aided and 28,498 decision-directed
errors, 72 pilot errors limited, 34 hold errors and 501 offset updates), but
``model_dd_loop_full`` and ``model_dd_only`` fail on their phase and frequency
bounds at the reset gains (see :doc:`known_issues`). No run has had a
pilot-aided and a decision-directed error in the same cycle, or an opening of
the loop during the phase pulse, so those two rules are modelled but not
compared.

The bench sets ``PILOT_S1``, a ``TED_OFFSET`` of 0 and one gear (both gear
lengths 0) unless a case gives ``+pilot_s1``, ``+ted_offset`` or the gear
settings, and takes every other loop register from the reset values of its
block size. The ``sweep``, ``lock_`` and ``s1_hold`` cases and the cases with
``+reset_regs=1`` take every loop register at its reset value. The bench's
own loop reference follows all of these settings. In the ``loop`` cases the
timing error is measured against the phase where
``(p(m - 1) - p(m + 1)) / p(m)`` of the channel pulse ``p`` equals
``TED_OFFSET / 4096``, which neglects the pilot sidelobes. A ``loop`` case with
``PILOT_S1`` cleared fails if no S1 error reached the closed loop to be
dropped. The bench counts the pilot errors that the limit cuts after the
offset. With ``PILOT_CLIP`` at 1024 most loop cases have some.

The ``dd_loop`` cases with ``+data_event`` change one thing in Data and hold
the mean phase of every later block against the block before the change:
``bias`` sets ``DD_BIAS`` to ``+dd_bias`` in the cycle in which
``dd_enable_i`` rises, ``bad_pilot`` replaces S2 5 of one block by the
bad pilot of ``lock_bad_pilot``, and ``hold`` raises ``dd_hold_i`` for
``+hold_blocks`` blocks. Each block mean must stay within 0.005 symbol. A
``hold`` case also requires that ``dd_offset_o`` does not move and no
decision-directed error leaves the detector after its pipeline has drained
during the hold, that the offset at the release equals the held one and is
not 0, and that the offset is updated again after the release. With
``+bias_at_data`` the bias of ``bias`` is switched on at Data entry in any
case, so that the held offset carries it. ``ppm_step`` moves the partner's clock by ``+step_ppm`` at the start
of a block, and every sample from then on must stay within 0.02 symbol of the
phase before the step. ``s1_hold`` runs a partner that sends S1 only with
``PILOT_S1`` clear and requires block timing to be kept without a missed S1
and a hold error in nearly every block.

With ``+acqmodel=1`` the bench steps the C model of ``qph_acq`` (see
:doc:`model`) on the unit's own inputs in every cycle, reset cycles included,
and compares ``smp_o``, ``smp_valid_o``, ``s1_hit_o``, ``s1_miss_o``,
``s1_lost_o``, ``locked_o``, ``coarse_freq_valid_o``, ``pga_gain_o`` and
``coarse_phase_o`` in every cycle, ``smp_tag_o`` in every cycle in which both
mark the sample valid, ``coarse_freq_o`` at every estimate, and ``peak_o`` at
every peak that is used. The first difference fails the case with its cycle and
both values. A floating-point model runs beside it on the same inputs, and the
bench reports how far its gain word, coarse phase and coarse frequency lie
from the fixed-point ones. ``+agc=1`` turns the AGC on for any case, and
``+gain_random=1`` draws the start gain word from 96 to 160 (-8 to +8 dB).
The ``model_acq_`` cases run this way.

.. list-table:: Cases compared with the acquisition model
   :header-rows: 1

   * - Case
     - Stimulus
   * - ``model_acq_15m_p100``, ``model_acq_15m_m100``, ``model_acq_50m_p100``,
       ``model_acq_50m_m100``
     - closed loop of ``loop`` at +100 and -100 ppm on both fiber channels,
       random start phase, AGC on from a random gain word, 20 blocks, also
       compared with the loop model
   * - ``model_acq_acquire``
     - 4 sampling phases on 50 m from random stream positions
   * - ``model_acq_coarse_full``
     - coarse estimate at -100 ppm at ``CW_PER_SB`` = 8 with the loop held,
       so the S1 drifts away in track and is missed
   * - ``model_acq_loss``, ``model_acq_late``, ``model_acq_early``
     - S1 removed for 3 blocks, every S1 one sample late and one sample early
   * - ``model_acq_restart``, ``model_acq_reset``
     - restart and reset in the data of block 3
   * - ``model_acq_agc_high``
     - AGC from 8 dB high with target 48, then held again
   * - ``model_acq_confirm_miss``
     - S1 removed in the block that should confirm, so the confirm window
       passes empty and the next S1 is found again
   * - ``model_acq_reset_edge``
     - ideal channel without noise, 13 resets placed so that an S1 peak falls
       on sample 124 to 136 after reset (``+edge_low``, ``+edge_high``)
   * - ``model_acq_agc_hold``
     - AGC on, ``agc_enable_i`` low for one cycle at -3 to +3 cycles from the
       S1 hit of successive blocks, with the target moved by 6 dB every block
       so that every hit asks for a full step
   * - ``model_tim_15m_p100``, ``model_tim_15m_m100``, ``model_tim_50m_p100``,
       ``model_tim_50m_m100``
     - as ``model_acq_15m_p100`` and the others, with ``PILOT_S1`` cleared on
       15 m at +100 ppm and on 50 m at -100 ppm, and ``TED_OFFSET`` at -1638,
       -819, -1638 and -1200, also compared with the loop model
   * - ``model_tim_late``
     - 15 m at +100 ppm, ``PILOT_S1`` cleared, ``TED_OFFSET`` at +600
   * - ``model_tim_full``
     - 50 m at -100 ppm, ``CW_PER_SB`` = 8, 10 blocks, every loop register at
       its reset value

Every ``model_acq_`` and ``model_tim_`` case agrees with both models in every
cycle. The ``model_acq_`` cases compare 7.09 million cycles with 142 S1 hits
and 31 coarse estimates, and the ``model_tim_`` cases 5.26 million cycles
with 98 S1 hits and 6 coarse estimates. In ``model_acq_reset_edge`` a peak on
sample 128 after reset is found one block later and a peak on sample 129 in
the same block, and the bench checks that on its own too. In
``model_acq_agc_hold`` the step is dropped for a hold at -1, 0 and +1 and used
for a hold at -3 and -2, as the AGC rule says. The floating-point mode is
checked on its own in a closed loop by ``qph_cli --acq``
(``model/acq_float``).

Most results below were measured on the RTL of the loop before the pilot
error limit, the gears, the hold errors and the decision-directed offset of
section *Loop*, with the reset values of that loop. The rows of the
``dd_loop`` cases, the sweeps, ``s1_hold_full`` and the lock cases are from
the loop as it stands, with the ``dd_loop`` rows at the Data-path reset
values (``make test`` and ``make test-long``). The model runs of the changed
loop follow in section *Model runs of the loop*.

.. list-table:: Measured results (SNR 25 dB at the slicer where noise is used)
   :header-rows: 1

   * - Case
     - Result
   * - ``acquire_ideal``, ``acquire_15m``, ``acquire_50m``
     - 8 sampling phases each from random stream positions: detection at the
       first whole S1, lock one block later, no miss, every tag exact
   * - ``acquire_ideal``
     - coarse phase within 0.09 symbol of the pulse maximum
   * - ``acquire_full``
     - 2 phases at ``CW_PER_SB`` = 8, every tag exact
   * - ``silent``, ``silent_s1only``
     - no detection in 5 blocks without S1
   * - ``loss_removed``, ``loss_short``
     - S1 removed for 3 blocks with limit 3: misses in blocks 4 to 6, loss in
       block 6, lock again in block 8; for 2 blocks: no loss
   * - ``loss_late``, ``loss_early``
     - every S1 one sample late (limit 3): loss in block 7, found again in the
       same S1; one sample early (limit 1): loss in block 5, found in block 6
   * - ``coarse_p100``, ``coarse_m100_held``
     - error 0.06 and 0.18 sample a block (1.8 and 5.6 ppm) at ``CW_PER_SB`` = 1
   * - ``coarse_full``
     - error 0.23 sample a block (1.0 ppm) at ``CW_PER_SB`` = 8
   * - ``ted_ideal``
     - mean error -0.317, -0.072, 0.000, 0.072, 0.317 at -0.3 to 0.3 symbol
   * - ``ted_15m``
     - mean error -0.425, -0.149, 0.007, 0.178, 0.556
   * - ``ted_50m``
     - mean error -0.401, -0.133, 0.009, 0.158, 0.461
   * - ``dd_ideal``
     - decision-directed mean error -0.0090, -0.0045, 0.0000, 0.0042, 0.0087
       at -0.02 to 0.02 symbol from the design phase
   * - ``dd_15m`` (b1 = 1.35)
     - -0.0146, -0.0101, 0.0005, 0.0108, 0.0134, where the pilot-aided error
       reads 0.0039 at the design phase
   * - ``dd_50m`` (b1 = 1.63)
     - -0.0183, -0.0137, 0.0006, 0.0140, 0.0188, pilot-aided 0.0077 at the
       design phase
   * - ``loop_15m_p100``, ``loop_50m_m100``
     - frequency word within 0.02 ppm, rms timing error 0.012 and 0.016
       symbol, timing lock in block 3
   * - ``loop_full``
     - 50 m, +100 ppm, ``CW_PER_SB`` = 8: within 0.01 ppm, mean -0.010 and
       rms 0.014 symbol about the mean, 0.017 in all
   * - ``model_tim_full``
     - 50 m, -100 ppm, ``CW_PER_SB`` = 8, loop registers at reset (S2 errors
       only, ``TED_OFFSET`` = -1638): timing lock in block 4, within 0.05 ppm,
       mean -0.008 and rms 0.018 symbol about the mean from the phase where
       the detector reads -0.40, 0.020 in all
   * - ``model_tim_15m_p100``, ``model_tim_50m_p100``
     - ``TED_OFFSET`` = -1638, S1 errors unused and used: timing lock in
       blocks 3 and 4, rms 0.016 and 0.015 symbol in all
   * - ``dd_loop_full``
     - 50 m, +100 ppm, ``CW_PER_SB`` = 8, decision-directed errors with the
       offset in Data from block 6: the phase slips by one symbol in block 6,
       ``O`` stops at ``DD_LIMIT`` and timing lock falls in block 9, rms
       timing error 0.999 symbol over blocks 8 to 11 (fails). Run by hand
       with ``+dd_limit=48`` added, it holds at 0.0092 symbol with ``O`` at
       the limit
   * - ``dd_loop_full_pilots``
     - the same with ``PILOT_IN_DATA`` set: rms timing error 0.0058 symbol
   * - ``dd_loop_15m``
     - 15 m, -100 ppm, ``CW_PER_SB`` = 1, Data from block 8: rms timing error
       0.0042 symbol over blocks 10 to 13
   * - ``loop_gears``
     - gears of 6 and 12 pilot errors before gear 2, timing lock in block 3,
       within 0.08 ppm
   * - ``loop_step``, ``loop_unlock_count``
     - a 0.45 symbol phase step drops ``lock_o`` in the same block and lock
       returns one block later, block timing kept, one ``lock_lost_o`` pulse
       per fall of ``lock_o``, with ``UNLOCK_COUNT`` 1 and 2
   * - ``loop_s1only``, ``loop_s1only_full``
     - ``PILOT_S1`` set, one gear: timing lock in blocks 17 and 8, frequency
       within 0.03 and 0.07 ppm. ``loop_s1only`` misses its bound of block 16
       (block 12 with ``PILOT_CLIP`` = 0)
   * - ``s1_hold_full``
     - 50 m, -100 ppm, ``CW_PER_SB`` = 8, partner in S1-only for 20 blocks,
       registers at reset: block timing kept with no missed S1, 17 hold
       errors, block means up to 0.37 symbol from the reference while the
       loop pulls in (block 4) and within 0.012 from block 9
   * - ``sweep_*``, ``sweep_full_*``
     - 32 start phases each, registers at reset: timing lock one block after
       block timing in every run, worst sample after lock 0.041 to 0.047
       symbol at ``CW_PER_SB`` = 1 and 0.044 to 0.050 at full size, except
       0.0513 in ``sweep_full_15m_p100`` (one phase)
   * - ``lock_pullin_15m``, ``lock_pullin_50m``
     - every rise in gear 2, worst sample after lock 0.042 and 0.040 symbol
   * - ``lock_bad_pilot_15m``, ``lock_bad_pilot_50m``
     - both bad pilots read beyond 6144, timing lock rises once in block 3
       and never falls
   * - ``dd_bias_15m``, ``dd_bias_50m``
     - bias of +41 and -41 from Data entry: block means at most 0.0047 and
       0.0059 symbol from the block before Data, samples at most 0.016 and
       0.019. ``dd_bias_50m`` misses the bound of 0.005 (0.00586 in block 8,
       the first block of Data)
   * - ``model_dd_handover``, ``dd_handover_50m``
     - bias of +41 and -41 from Data entry, decision-directed path held in
       blocks 11 and 12: offset held at -32 and 51 with no error taken,
       block means at most 0.0044 and 0.0058 symbol from block 10 in the
       hold, where the pilots alone steer, and at most 0.0013 after the
       release. ``dd_handover_50m`` misses the bound of 0.005 in the second
       block of the hold
   * - ``dd_bad_pilot_15m``, ``dd_bad_pilot_50m``
     - one bad pilot in block 10: timing lock kept, block mean moves 0.0123
       and 0.0114 symbol against 0.005, because the limited pilot moves the
       offset by about 64 and the phase follows it within the block
   * - ``dd_ppm_step_15m``, ``dd_ppm_step_full``
     - 20 ppm step in Data (``PILOT_IN_DATA`` clear): tracked, every sample
       within 0.0187 and 0.0123 symbol of the phase before the step, timing
       lock kept, rms timing error 0.0046 and 0.0074 symbol
   * - ``phase_load_15m``, ``phase_load_50m``
     - S1 only, 4 phases each: the pulse moves the sampling instant by
       ``P / 32`` within 0.02 symbol. The instant then lies from -0.02 to 0.44
       (15 m) and -0.02 to 0.53 symbol (50 m) from the detector zero
   * - ``agc``, ``agc_high``
     - from 7 dB low and from 8 dB high (50 m, target 48), S1 level within
       0.05 dB of the target after 3 blocks, every gain step as the AGC rule
   * - ``reset``
     - reset in the data of block 3, sample of the first cycle after reset
       delivered, detection in block 4 and every tag exact
   * - ``restart``, ``hold``
     - search restarted without loss pulse; ``freq_word_o`` equal to
       ``freq_hold_i`` while held

The bias of the detector zero is the sidelobe pattern of the pilots. With
S1 alone it moves the loop 0.03 symbol early of the pulse's own detector
zero. With all 14 pilots it stays within 0.01 symbol.

The requirement of at most 2% of a symbol rms timing error after lock is met
on the unit by ``dd_loop_full_pilots`` (0.0058 symbol), ``dd_ppm_step_full``
(0.0074) and ``loop_full`` (0.017), and missed by ``dd_loop_full`` (0.999).
These runs use the bench's FFE and a fixed partner, so they do not replace
the two-instance runs.

Model runs of the loop
----------------------

The loop of section *Loop* was tuned on the C model before the RTL follows
it, with ``make model`` and ``build/model/qph_cli --acq --loop-reset`` (every
loop register at its reset value, see :doc:`model`, section *Acquisition in a
closed loop*). A run covers both fiber channels at +100 and -100 ppm, and
``--phases N`` spreads the start phases evenly. Timing figures are measured
from the timing reference, and ``--fixed-only`` leaves out the floating-point
mode.

.. list-table:: Acquisition runs of the model at the reset values
   :header-rows: 1

   * - Run
     - Options
     - Result
   * - S1 and S2, ``CW_PER_SB`` = 1
     - ``--phases 16 --fixed-only``
     - block timing in block 2 and timing lock in block 3 in all 64 runs,
       rms 0.0066 symbol or less over the second half, largest sample error
       0.048 symbol
   * - partner in S1-only, ``CW_PER_SB`` = 1
     - ``--s1-only --phases 16 --blocks 23 --fixed-only``
     - block timing kept for 23 blocks in all 64 runs
   * - partner in S1-only, full size
     - ``--s1-only --cw-per-sb 8 --phases 8 --blocks 23 --fixed-only``
     - block timing kept for 23 blocks in all 32 runs
   * - skewed S2 two blocks after timing lock, ``CW_PER_SB`` = 1
     - ``--bad-pilot skew --phases 16 --fixed-only``
     - timing lock in block 3 in all 64 runs, block mean moved by 0.025
       symbol or less after the skewed pilot, largest sample error 0.048
       symbol

The reset values of ``PILOT_CLIP``, the hold errors and the phase load were
chosen on such runs. With the hold errors limited to 2048, 6 of 32 S1-only
runs at ``CW_PER_SB`` = 1 lost block timing, and without the phase load 5 of
32 S1-only runs at full size did. With ``PILOT_CLIP`` at 2048 a skewed S2 moved
the phase by 0.075 symbol, against the 0.05 bound after lock.

Loop and tracking equalizer in Data
-----------------------------------

The unit runs above use a fixed partner and the bench's own FFE. The C model
also closes every loop of a whole link, so that the timing loop, the tracking
FFE and the startup can be studied together before the RTL changes. Run it
with ``make model`` followed by ``build/model/qph_cli --link`` and the options
below.

.. list-table:: Options of ``qph_cli --link``
   :header-rows: 1

   * - Option
     - Effect
   * - ``--profile 15m|50m``
     - one channel, may be repeated (both by default)
   * - ``--blocks N``, ``--seed N``
     - blocks from data mode (40), noise and start phases (1)
   * - ``--freeze``
     - ``EQ_ADAPT.FREEZE`` from the block where the equalizer enters data mode
   * - ``--dd-off``, ``--dd-off-from N``
     - ``dd_enable`` held low, or from ``N`` blocks after data mode
   * - ``--dd-with-state``
     - ``dd_enable`` rises with Data instead of with Data and the
       equalizer's data mode
   * - ``--bias-at-data N``
     - ``DD_BIAS`` set to ``N`` at the block where the equalizer enters data
       mode
   * - ``--agc-hold``
     - ``AGC_HOLD`` from data mode at the gain word reached
   * - ``--step-ppm X``, ``--step-block N``
     - both partner clocks step by ``X`` ppm ``N`` blocks after data mode
   * - ``--change-profile 15m|50m``, ``--change-block N``
     - both channels change ``N`` blocks after data mode, with the main
       cursor kept where it arrives and the gain and noise of the new
       channel's design
   * - ``--fallback-fails N``
     - failed codewords in a block that start a fallback (8, 0 for none)
   * - ``--fallback-dd MODE``
     - decision-directed path around a fallback: ``hold`` from a run of
       failed codewords as the startup machine holds it (default), ``whole``
       held for the whole equalizer mode Fallback, ``on``, ``clear`` with
       ``dd_enable`` low in the fallback, ``restart`` with ``dd_enable`` low
       where ``hold`` holds
   * - ``--hold-fails N``
     - failed codewords in a row that start the hold (3)
   * - ``--set NAME=VALUE``
     - a timing loop register (``dd_kp``, ``dd_ki``, ``dd_mean``,
       ``dd_track``, ``dd_limit``, ``dd_bias``, ``pilot_clip``, ``s1_kp``,
       ``gear_ki2``, ``pilot_in_data`` and the others of
       ``qph_timing_config_t``) or ``track_shift`` (``EQ_TRACK.SHIFT``)
   * - ``--main-lag N``
     - ``MAIN_LAG`` of both ends
   * - ``--response``, ``--quiet``, ``--label TEXT``
     - response columns, summary only, a title for the run

Each direction of the link is the streaming transmitter of the sending end,
the channel model at 25.01 dB, and in the receiving end the models of
``qph_acq``, ``qph_timing`` and the adaptation of ``qph_eq``, one call each
per ``clk_rx`` cycle. The frequency word and the gain word of each receiver
drive its own channel, so each receiver tracks only its partner's transmit
clock. A transmits at the nominal rate and B at +100 ppm. Both ends leave
reset together at ``CW_PER_SB`` = 8 with every register at its reset value
(``MAIN_LAG`` = 2 on both channels, ``EST_SELECT`` clear) and run the
startup of the specification (section *Link controller and startup*):

#. S1-only until block timing is confirmed, then Train with a training
   restart, and a second restart in the cycle after timing lock rises.
#. Offer when the equalizer reports ``converged`` and ``offer_valid`` after
   a report with ``converged`` low, timing lock was high in this cycle and the
   one before, and the partner's last header was good. The offered taps are
   the trained feedback taps in the header format, numbered one above the
   partner's ``tx_set``.
#. Data when a good partner header in Offer or Data offers a set. The load
   announces the set with ``COUNTDOWN_LEN`` = 4.
#. The equalizer mode becomes Data at the block start that the partner's
   countdown names for the offered set, or while the partner's ``tx_set`` is
   that set. Data sub-blocks carry precoded codewords from the announced
   block on and zeros before it. ``dd_enable`` rises with the data mode, as
   the startup machine asserts it (specification, section *Startup
   machine*).

The headers are real. The transmitter sends them with the fields of its
end, and the receiver decodes them from the BPSK decisions of the feedback
filter output with the header code and the CRC. The run simplifies the rest
as follows:

* The two directions take one receive cycle each in turn, so the events that
  pass from one direction to the other ignore the 100 ppm between the two
  receive clocks (under 0.01 block over a run).
* A load reaches the transmitter model in the cycle the header is decoded,
  without the configuration handshake.
* Nothing relinks. A fall of timing lock or a lost S1 is counted and the run
  goes on. There is no link-up run and no client traffic (the payload is idle
  blocks).
* A fallback starts at the block start at the equalizer output that follows
  a block with ``--fallback-fails`` failed codewords, in place of the
  link-quality figure, and has no timeouts. The retrain step ends on the
  equalizer's report as in Train, the partner loads the offer from the header
  with ``COUNTDOWN_LEN`` = 4, the banks swap at the block start that the
  countdown names, and the fallback is complete once the partner's ``tx_set``
  is the offered set. A codeword failure is known at its last symbol, up to
  700 cycles before ``qph_bch_dec`` would release it.
* The training restart on a rise of the equalizer's ``pilots`` flag is left
  out, because the partner's S2 pilots always arrive before timing lock.
* ``dd_enable`` and ``DD_BIAS`` change at the decision of the block start
  that enters data mode, not at the equalizer output.
* The equalizer model returns an output 17 cycles after its sample, so the
  decision-directed detector gets it 4 cycles later, at the 21 cycles of
  ``eq_o``.
* Codeword failures come from the two-stage decoder of the model on the
  level-2 coordinates of the equalizer model's FFE outputs, not from a
  separate ``qph_rx``.

For every receive block from three blocks before the equalizer's data mode
the run prints the items below. Block 0 is the first block in data mode, and
the summary covers blocks 0 to 39. It gives per direction the largest block
mean, block rms and single sample, the walk (last block mean less the
first), the spread (largest less smallest block mean from block 2 on), the
largest frequency error, the failed codewords and the first block with one,
failed headers and falls of timing lock.

.. list-table:: Per-block figures of ``qph_cli --link``
   :header-rows: 1

   * - Column
     - Meaning
   * - ``phase``, ``rms``, ``peak``
     - mean, rms and largest magnitude of the sampling instant minus
       ``D_ref`` (see :doc:`model`, section *Timing reference*), every 16th
       sample, in symbols
   * - ``pilot``, ``dd err``, ``dd off``
     - mean pilot-aided error less ``TED_OFFSET`` (S2 pilots only), mean
       decision-directed error before ``DD_BIAS`` and mean of
       ``TIM_DD_OFFSET``, in 1/4096
   * - ``a5``, ``a6``, ``a7``
     - FFE taps around the anchor (``C_6``) at the block start
   * - ``freq ppm``
     - mean frequency word less the partner's clock offset
   * - ``cw fail``, ``hdr``, ``snr dB``
     - failed codewords of 224, failed header messages, and the slicer SNR
       from the error against the nearest odd integer
   * - ``g(-1)`` to ``g(3)``, ``sym err`` (``--response``)
     - response at the FFE output, from the correlation of ``Z`` with the
       precoder output of the partner, and the rate of decisions that differ
       from the expanded symbol sent

Configurations 1 to 4 and the results of this section up to the two rules
at its end were measured on the loop before the decision-directed offset
(commit 2b6065e: one gear at ``KP`` = 8 and ``KI`` = 13, ``DD_KP`` = 6 and
``DD_KI`` = 13, pilot-aided errors in the loop in Data, no offset,
``dd_enable`` with Data, ``EQ_TRACK.SHIFT`` = 8), and they explain the
changes. With seed 1 both ends have block timing in block 0, timing lock in
blocks 1 and 2, Offer in blocks 6 and 7 and Data in blocks 7 and 8 on both
channels, and the equalizers enter data mode in blocks 12 and 13. The trained
offers have ``b1`` of 0.74 to 0.77 on 15 m and 0.93 to 0.96 on 50 m.
Configuration 5 is the loop at its reset values (``qph_cli --link``), which
*Loop in Data at the reset values* below describes.

.. list-table:: Link run from data mode, 40 blocks, seed 1 (``qph_cli --link``)
   :header-rows: 1

   * - Configuration
     - Channel
     - Direction
     - Largest block mean
     - Largest block rms
     - Failed codewords
   * - 1: loop before the change
     - 15 m
     - B to A
     - 0.194
     - 0.194
     - 8,557 of 8,960 from block 1
   * -
     - 15 m
     - A to B
     - -0.132
     - 0.132
     - 3 of 8,960
   * -
     - 50 m
     - B to A
     - -0.006
     - 0.006
     - 0
   * -
     - 50 m
     - A to B
     - 0.013
     - 0.013
     - 0
   * - 2: FFE frozen at data mode (``--freeze``)
     - 15 m
     - B to A, A to B
     - 0.005, 0.006
     - 0.005, 0.006
     - 0
   * -
     - 50 m
     - B to A, A to B
     - -0.003, 0.002
     - 0.003, 0.002
     - 0
   * - 3: ``dd_enable`` low, FFE frozen (``--dd-off --freeze``)
     - 15 m
     - B to A, A to B
     - 0.003, 0.003
     - 0.012, 0.011
     - 212 and 459 from block 0
   * -
     - 50 m
     - B to A, A to B
     - 0.002, 0.003
     - 0.012, 0.012
     - 475 and 550 from block 0
   * - 4: ``dd_enable`` low, FFE tracking (``--dd-off``)
     - 15 m
     - B to A, A to B
     - 0.003, 0.003
     - 0.012, 0.011
     - 0
   * -
     - 50 m
     - B to A, A to B
     - 0.002, 0.003
     - 0.012, 0.012
     - 0
   * - 5: changed loop at its reset values
     - 15 m
     - B to A, A to B
     - -0.003, 0.005
     - 0.005, 0.007
     - 0
   * -
     - 50 m
     - B to A, A to B
     - 0.004, 0.005
     - 0.005, 0.006
     - 0

With seed 2 both 15 m directions walk, by 0.198 and 0.185 symbol with 8,539
and 8,309 failed codewords, 50 m stays within 0.014 symbol, and
configuration 4 stays within 0.003 symbol without a failed codeword.
The frequency word stays within 0.04 ppm of the partner except during the
walk of configuration 1 (up to 0.38 ppm). No header failed, timing lock never
fell and the gain word did not move in data mode in any of these runs.
Configurations 3 and 4 have the same phase, because with ``dd_enable`` low the
loop never sees the FFE.

The walk is the shared fixed point of the tracking FFE and the
decision-directed path. In configuration 1 on 15 m, A's sampling instant
moves 0.19 symbol in the three blocks after data mode starts (0.014, 0.060,
0.157, 0.194), as at the top level (``top_full/throughput_auto_15m``). The
response at the FFE output stays at the THP target throughout: ``g(0)``,
``g(1)`` and ``g(2)`` read 1.00, 0.76 and 0.33 at the trained phase and 0.97,
0.77 and 0.32 at 0.19 symbol, because the FFE re-equalizes the shifted phase
with the taps around the anchor. The decision-directed detector therefore
reads only -14 to -17 there while the pilots read +1,060 to +1,100. A block
gives 13 pilot errors and 864 decision-directed errors, with ``KI`` = 13 for
both, so the integrator settles where 13 times the pilot mean cancels 864
times the decision-directed mean, and a residual of a few 1/4096 in the
decision-directed detector moves the phase by a tenth of a symbol or more.
Freezing the FFE (configuration 2) gives the detector a zero of its own and
the phase holds within 0.006 symbol. With ``dd_enable`` low (configuration
4) nothing else moves the phase: the tracking FFE keeps the response, the
mean pilot error stays within 12/4096 every block after THP starts, and no
header or codeword fails. Tracking is needed, though, because the trained FFE
alone (configuration 3) leaves the slicer at 24.2 to 24.4 dB against 24.6 to
24.8 dB and loses 2 to 6% of the codewords.

The frame loss of the second attempt that went on with the decision-directed
paths off is the tracking FFE losing its hold on the lattice, which no pilot
or timing figure shows. With the loop before the change and the
decision-directed path switched off six blocks into data mode (``--profile
15m --dd-off-from 6 --response``), the pilots bring A's phase from 0.187 symbol back to 0.027
symbol in one block and within 0.006 symbol in four, far faster than the FFE
can follow at ``EQ_TRACK.SHIFT`` = 8. The eye closes against the FFE that was
tracked at the walked phase. The decision error rate goes from 12% to 63% in
that block and on to 90%, the slicer error becomes uniform (21.07 dB, the
figure of random decisions), the response at the FFE output drifts away
(``g(-1)`` -0.31, ``g(0)`` 0.83) and every codeword fails, while timing lock
stays up. Nothing retrains the FFE while the link is up, so the loss is
permanent. Switched off two blocks into data mode, at 0.06 symbol, the FFE
follows and no codeword fails after the switch, and in the other direction
a walk of 0.09 symbol recovers too.

The second attempt (the timing model of commit c886fea built into the same
run) fails in two steps. Its decision-directed offset is measured over the
first 1,024 errors after ``dd_enable`` rises, about five blocks before the
partner's precoded data arrives, so on FFE outputs of zero data
sub-blocks. From there the offset integrates the pilot errors into every
decision-directed error while the detector has no slope, the loop oscillates
(rms 0.2 symbol in the block before data mode on both channels), timing lock
falls and block timing slips. With ``dd_enable`` rising only with data mode
(``--dd-with-mode``) the offset is measured on data and the phase holds for
two blocks, but the loop of the offset still oscillates, because a pilot
error that moves the offset reaches the loop through all 864
decision-directed errors of a block: the rms grows to 0.027, 0.11 and 0.49
symbol in blocks 2 to 4 of data mode, and timing lock falls in block 4 on
both channels. With the decision-directed path off four blocks into data
mode (and ``dd_enable`` with Data) the phase comes back within 0.003 symbol
within four blocks, and every codeword still fails for the rest of the run
with the slicer at 21.07 dB, as above.

A step of 20 ppm of both partner clocks four blocks into data mode, with the
FFE frozen so that nothing walks (``--profile 15m --freeze --step-ppm -20
--step-block 4``), is not tracked by the loop before the change. The phase
moves 0.32 symbol between pilots, the pilot-aided detector rejects the
pilots, the decision-directed detector leaves its range of about 0.025
symbol, and the frequency word stays 19 ppm off while the phase slips by
about 4.4 symbols a block.

Two rules follow for the loop and the startup. An excursion of the phase
against the FFE in Data of 0.19 symbol lost the link until the equalizer is
retrained, whatever the loop did afterwards, while 0.06 and 0.09 symbol did
not, so a correction of the settle point must be slow against the FFE's
tracking. And ``dd_enable`` rose with Data, several blocks before the
partner's precoded data reached the detector, so anything that the loop
learnt from the decision-directed errors in those blocks was learnt on
noise.

Loop in Data at the reset values
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The loop of section *Loop* keeps to both rules. In Data the pilots reach the
loop only through the offset ``O``, which moves the settle point by
``2^-DD_TRACK`` of each pilot's error, so the phase never moves far against
the FFE, and ``dd_enable`` rises with the equalizer's data mode.
With every register at its reset value (``DD_KP`` 1, ``DD_KI`` 6,
``DD_MEAN`` 4, ``DD_TRACK`` 4, ``DD_LIMIT`` 96, ``PILOT_IN_DATA`` 0 and
``EQ_TRACK.SHIFT`` 14) the runs below cover both channels and seeds 1 and 2.
The step moves both partner clocks 10 blocks after data mode, so A to B goes
from 0 to +-20 ppm and B to A from +100 to +120 or +80 ppm. The bias run sets
``DD_BIAS`` to 64 at data mode. The figures are the largest over the four
directions of a seed (both channels) and, for the spread, from block 2 on.

.. list-table:: Link run at the reset values, 40 blocks from data mode (``qph_cli --link``)
   :header-rows: 1

   * - Run
     - Options
     - Largest block mean
     - Largest block rms
     - Spread of block means
     - Failed codewords of 35,840
   * - 20 ppm up, seed 1
     - ``--step-ppm 20 --step-block 10``
     - 0.0047
     - 0.0068
     - 0.0033 to 0.0054
     - 0
   * - 20 ppm down, seed 1
     - ``--step-ppm -20 --step-block 10``
     - 0.0047
     - 0.0068
     - 0.0035 to 0.0055
     - 0
   * - 20 ppm up, seed 2
     - ``--seed 2 --step-ppm 20 --step-block 10``
     - 0.0043
     - 0.0062
     - 0.0036 to 0.0058
     - 1 (15 m A to B, block 23)
   * - 20 ppm down, seed 2
     - ``--seed 2 --step-ppm -20 --step-block 10``
     - 0.0043
     - 0.0062
     - 0.0037 to 0.0058
     - 1 (15 m A to B, block 23)
   * - bias 64, seed 1
     - ``--bias-at-data 64``
     - 0.0119 (block 0)
     - 0.0125 (block 0)
     - 0.0032 to 0.0052
     - 7 (15 m, block 0)
   * - bias 64, seed 2
     - ``--seed 2 --bias-at-data 64``
     - 0.0114 (block 0)
     - 0.0120 (block 0)
     - 0.0034 to 0.0057
     - 2 (15 m A to B, blocks 0 and 23)

Timing lock never fell, no header failed and the frequency word stayed
within 0.06 ppm of the partner in every block of these runs. The step does
not show in the block figures (block 10 of 15 m with seed 1: mean 0.0001,
rms 0.0043 symbol), and the slicer stays at 24.7 to 24.9 dB from block 1
on. Every block
mean lies within 0.02 symbol and every block rms within 0.02 symbol. Two
bounds of the run are missed. The block means wander by up to 0.0058 symbol
against the 0.005 asked, without a trend: the wander is the pilot noise that
passes through ``O`` (0.0008 to 0.0013 symbol rms from block to block), not a walk, and the
same runs with ``--dd-off`` wander by 0.0036 to 0.0048. And a few codewords
fail. In the bias runs ``O`` starts at 0 and reaches -64 within two blocks
(-40 on average over block 0, -66 to -74 over block 2), so in block 0 the
phase sits up to 0.012 symbol early, and 1 to 6 codewords fail there on
15 m. The single failure in block 23 of 15 m A to B with seed 2 comes in all
three seed-2 runs, with and without a step, so it belongs to that noise
sequence.

The values were found with seed 1, mostly on 15 m with a bias of 64 and a
step of -20 ppm in one run of 24 to 30 blocks (``--profile 15m --blocks 24
--bias-at-data 64 --step-ppm -20 --step-block 10`` and the settings named
below):

* At ``EQ_TRACK.SHIFT`` 8 (``--set track_shift=8``) the FFE re-equalizes a
  phase change within a few thousand symbols, so the decision-directed
  detector reads almost nothing during a ramp. ``DD_KP``, ``DD_KI`` of 9 and
  19, 8 and 16, 7 and 15, 6 and 16, 6 and 13, and 4 and 13, with
  ``DD_TRACK`` 3 and ``DD_LIMIT`` 96, all lost the step in its block (the
  phase slipped by symbols and every codeword failed), and 2 and 7 ran away
  within two blocks of data mode even without the bias (block 1 mean -10
  symbols).
* The earlier reset values (``--set dd_kp=6 --set dd_ki=13 --set dd_track=3
  --set dd_limit=48 --set track_shift=8``, 40 blocks, no step) oscillate with
  a period of about two blocks: block means up to 0.072 symbol, 1,130 of
  8,960 codewords failed on 15 m B to A.
* With ``DD_TRACK`` 3 and 2 and 7, the largest block rms falls from 0.015 to
  0.016 symbol at ``EQ_TRACK.SHIFT`` 12 to 0.009 at 14 and 0.008 at 15, and
  2 to 5 codewords fail in the block of the step. With
  ``EQ_TRACK.SHIFT`` 14 and without the bias (40 blocks, both channels), 2
  and 6 lost 2 codewords in each 15 m direction in the step block of the
  -20 ppm run with seed 1, and 1 and 6 none with seed 1 and 2 with seed 2. Both also lost up to 4
  codewords of 8,960 in scattered blocks on 15 m.
* ``DD_TRACK`` 4 passes less of the pilot noise to the phase. With 1 and 6 it
  brings the block rms from 0.008 to 0.010 symbol down to 0.004 to 0.007, and
  the scattered failures go. ``DD_TRACK`` 5 lowers the rms of the step runs
  to 0.004 to 0.005 but absorbs the bias too slowly (``--bias-at-data 64 --set
  dd_track=5``: block 0 mean up to 0.019 symbol, spread up to 0.0073).
* ``O`` must absorb the bias, so ``DD_LIMIT`` must exceed 64. With 96 its
  block means lie from -60 to -72 from block 3 on.
* With the decision-directed path off (``--dd-off``) the phase holds with a
  block rms of 0.006 symbol and no codeword fails, but the pilots alone
  cannot follow a 20 ppm step, which moves the phase by 0.32 symbol between
  two pilots.

The same reset values with a detector bias of 43/4096 (about 0.01 symbol of
detector error on 15 m) switched on with data mode (``--bias-at-data 43`` and
``--bias-at-data -43``, 40 blocks, seed 1) move the block mean by at most
0.007 symbol at +43 and 0.015 at -43 in the block where the bias starts, and
there -43 fails 1 to 8 codewords of 224 (largest sample 0.032 symbol). From
the next block on every block mean is within 0.004 symbol. ``DD_TRACK`` 3
(``--set dd_track=3``) fails 2 to 19 codewords with the bias of -43, and 2
runs away. In the block of a 20 ppm step eight blocks into data mode
(``--blocks 20 --step-ppm -20 --step-block 8``) the largest sample lies
0.023 symbol from the reference on 15 m A to B, against 0.017 in the run
without the step. At ``EQ_TRACK.SHIFT`` 8, ``DD_KP`` 9, ``DD_KI`` 18,
``DD_TRACK`` 1 and ``DD_LIMIT`` 256 (``--dd-with-state --set dd_kp=9 --set
dd_ki=18 --set dd_track=1 --set dd_limit=256 --set track_shift=8``) hold
every block mean within 0.005 symbol and every block rms within 0.006 for 40
blocks on both channels with no failed codeword, and absorb a bias of 50
from data mode, but lose a 20 ppm step like the other gains at that
tracking step.

Fallback after a channel change
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A channel change makes the live bank unfit for the channel, and its
decisions become mostly wrong. At ``DD_KP`` 1 and ``DD_KI`` 6 a single
decision-directed error from them can move the phase by a symbol and the
frequency word by about 100 ppm, so the path must stop within a few codewords
of the change, long before the fallback starts at the next block start.
The runs below change both channels from 15 m to 50 m six blocks after data
mode (``qph_cli --link --profile 15m --change-profile 50m --change-block 6``,
20 or 30 blocks, seed 1, every register at its reset value) and set
``--fallback-dd`` and ``--hold-fails`` as named. The figures are the largest
block mean and block rms of the phase from the block of the change to two
blocks after the fallback is complete, against the 50 m reference after the
change.

.. list-table:: Channel change from 15 m to 50 m in Data (``qph_cli --link``)
   :header-rows: 1

   * - ``--fallback-dd``
     - B to A
     - A to B
     - Fallback complete
   * - ``on``, ``whole`` and ``clear``
     - phase lost in the block of the change (block mean -670 symbols,
       frequency word 1,021 ppm off)
     - phase lost (block mean -142 symbols, frequency word 212 ppm off)
     - never
   * - ``hold``, ``--hold-fails 1``
     - mean -0.0137 (block 7), rms 0.0216 (block 6)
     - mean -0.0321, rms 0.0332 (block 7)
     - block 17 in both directions
   * - ``hold``, ``--hold-fails 2``
     - mean -0.0490, rms 0.0502
     - mean -0.0817, rms 0.0838
     - block 18
   * - ``hold`` (3, the rule of the startup machine)
     - mean -0.0861, rms 0.0881 (block 7)
     - mean -0.1092, rms 0.1120 (block 7)
     - block 18
   * - ``hold``, ``--hold-fails 4``
     - mean -0.1778, rms 0.1815
     - mean -0.1396, rms 0.1433
     - block 18

With the path held from the third failed codeword in a row (``--blocks 20``),
both fallbacks start in block 7, offer in block 11 and complete in block 18, timing lock
never falls and no header fails. The phase is pulled back within 0.0063
symbol by block 9 while the pilots steer, the path resumes from the held
offsets (6 and 12) on the new banks, and from block 18 on every block mean
lies within 0.002 symbol and no codeword fails. Every codeword from the
change to the switch fails (2,688 in each direction), as the live bank
cannot decode 50 m, so the excursion of blocks 6 to 8 costs no further
codeword. It misses the 0.02 target there. With the path off for the whole
run (``--dd-off``) the change costs 0.007 symbol in block 7, because the
timing reference of 50 m lies 0.041 symbol earlier against the pulse maximum
than that of 15 m and the pilots pull the phase over within three blocks. The
rest comes from the decision-directed errors that the loop takes before the
hold, which the table shows growing with the run that starts it, and at the
top level the decoder's latency adds up to 700 cycles to that. A run of one
would keep the excursion within 0.032 symbol, but with the hold then released
only at the next block start it also held the path after the bad pilot of
``top/bad_pilot_15m``, where the pilots alone lost 9 frames and marked 1. Before the loop took
an error of 0 at the start of the hold, the proportional step of the last
decision-directed error lasted to the next pilot, and with a run of one the
block means reached 0.053 symbol in B to A and 0.029 in A to B.

At the top level ``top/fallback_channel`` (``make test-long``, shortened
blocks, no noise) passes with the hold. Both fallbacks complete 10.70 blocks
after the change without a relink, and every frame after the loss window
arrives intact. The block means of the phase reach -0.0213 symbol (block rms
0.0299) in the block of the change and stay within 0.0155 symbol from the
next block on. At full size ``top_full/fallback_channel_full`` (25.01 dB,
reset value of ``QUALITY_THRESHOLD``) passes as well, where before no
fallback completed within 24 blocks and A relinked on lost S1. Both fallbacks
complete 11.79 blocks after the change without a relink, and every frame
after the loss window arrives intact. As in the C model, the phase leaves the
0.02 target while the decision-directed errors of the first failed codewords
act: B's block means are 0.052, 0.110, 0.043 and 0.011 symbol in the four
blocks from the change (A's -0.032 at most), and every block mean lies
within 0.005 symbol from then on. ``top/fallback_snr``,
``top_axis/fallback_snr`` and ``top/abandon_fallback`` fail no codeword, so
the path is never held there, and they pass as before.
