Acquisition and timing recovery
===============================

The receive front end takes one ADC word per ``clk_rx`` cycle. ``qph_acq``
finds S1 in the ADC words, creates the receive position tag that travels with
every sample from then on, steers the PGA gain word and measures a coarse
sampling phase and a coarse frequency offset. ``qph_timing`` runs a
proportional-integral loop that drives the PLL frequency word from a
pilot-aided timing error detector. Both units work on raw ADC words, never on
equalizer outputs, and neither has backpressure.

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
     - loop filter, frequency word, lock detector
   * - ``qph_timing_ted``
     - channel estimate at three lags on S1 and S2, normalized timing error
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
history of the correlator are never cleared. Detection starts 140 samples
after reset, when every sample that a decision reads was taken after reset.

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

The confirm window is ``floor(L / 4096) + 8`` samples on either side of the
expected peak, where ``L`` is the block length: 15 samples for
``CW_PER_SB`` = 1 and 63 for ``CW_PER_SB`` = 8, which covers 250 ppm. Note
that the tag is reloaded at the confirming peak, so it can jump by up to the
window size inside S1 of that block.

In the track state a peak one sample early or late leaves the expected sample
below a neighbour, so it counts as a miss exactly like a missing S1. Each miss
pulses ``s1_miss_o``. A value of 0 in ``s1_miss_limit_i`` acts as 1. After a
late shift of one sample the search finds the same S1 one cycle after the
loss and block timing is back one block later. ``restart_i`` returns to search
at once without a pulse on ``s1_lost_o``.

Coarse phase
------------

For every peak that it uses, ``qph_acq`` estimates where the pulse maximum
lies between samples. Both neighbours of the peak are first corrected for the
S1 sidelobe at lag 1 (``R(1)`` = -7 of 128), which every neighbour otherwise
carries from the peak. With ``n`` the larger corrected neighbour, clipped to
[0, ``c``], the fraction ``n / (c + n)`` is formed by five compare-and-subtract
stages. ``coarse_phase_o`` is that fraction in 1/32 symbol, positive when the
later neighbour is larger, which means that the pulse maximum lies after the
sample. This is exact for a triangular pulse. On a symmetric raised-cosine
pulse it reads about 0.08 symbol short, and on the asymmetric fiber channels
it carries the channel's own skew, so you should treat it as a coarse
figure.

Coarse frequency
----------------

The confirming peak arrives ``d`` samples from where a block of exactly ``L``
samples would put it. With the coarse phases ``p1`` of the first peak and
``p2`` of the confirming peak, the spacing error in 1/32 sample is ``D``, and
the estimate is::

   D = 32 * d + p2 - p1
   coarse_freq_o = -floor(D * round(2^35 / L) / 2^8)

saturated to the frequency word. The value is a correction to the frequency
word that was in effect while the two peaks were measured.
``coarse_freq_valid_o`` pulses in the cycle in which ``locked_o`` rises.
If you change ``freq_hold_i`` between the two peaks, the estimate is wrong by
the change.

AGC
---

At every S1 hit, in confirm and in track, the AGC takes the window energy of
the peak, which is the power of the 128 samples that carry S1. It compares a
piecewise-linear base-2 logarithm of that energy with the logarithm of
``128 * agc_target_i^2``, both in 1/16 octave, and moves the gain word by
three quarters of the difference, which converts the difference to 0.25 dB
steps. A change of one step or less is ignored, and a change is limited to 24
steps (6 dB) per block.

While ``agc_enable_i`` is low the gain word follows ``gain_i`` with one cycle
of delay, which is the mode used while the coefficient sets come from management. When ``agc_enable_i`` rises,
the loop starts from ``gain_i``. In reset ``pga_gain_o`` is 128 (0 dB).

Timing error detector
---------------------

For every S1 and S2 sub-block ``qph_timing`` correlates the ADC words with the
known pilot symbols at three lags around the main cursor ``m = main_lag_i``::

   h(l) = sum over i = 0 to 127 of s[i] * a[16 + i + l],  l = m - 1, m, m + 1

where ``a[k]`` is the sample tagged with symbol ``k`` of the sub-block and
``s[i]`` the pilot levels (S1 from its seed, S2k from the S2 generator state at
the start of S2k, kept in a table of 13 constants). The timing error is::

   e = h(m - 1) - h(m + 1)
   ted_o = sign(e) * min(floor(|e| * 4096 / h(m)), 8191)

in units of 1/4096. A sample late against the detector zero gives a positive
error. The quotient comes from a shift-and-subtract divider, one bit a cycle,
which has 2,296 cycles or more between pilots. A pilot gives no output when
one of its samples arrived with a gap or a jump in the tag, when
``h(m) <= 0``, or when ``h(m)^2 < 32 E_m``, with ``E_m`` the energy of the 128
samples at lag ``m``. The last test rejects the S2 slots of a partner that
sends S1 only, where noise passes it with a probability near 1e-8, while a
real pilot within half a symbol of the main cursor has a normalized
correlation above 0.34 on either fiber channel.

The detector zero is where ``h(m - 1)`` equals ``h(m + 1)``. On the 15 m
channel it lies 0.31 symbol after the pulse maximum and on the 50 m channel
0.28 symbol after it, and the sample that the correlator picks stays the peak
there. The gain of the detector around its zero is about 0.7 per symbol on
the ideal channel, 1.6 on 15 m and 1.5 on 50 m.

Loop
----

The loop is closed when ``locked_i`` is high and ``loop_hold_i`` is low. In
the cycle in which it closes, the integrator and the frequency word both take
the current frequency word plus the latest coarse estimate that has not been
used yet. On every timing error while closed, with ``t`` the error in its own
units, ``g = t * 2^20`` and ``I`` the integrator with 8 fractional bits below
the frequency word (so a unit of error is worth ``2^24`` frequency steps
before the shift)::

   I           <- sat32(I + (g >>> ki_shift_i))
   freq_word_o <- sat24((I + (g >>> kp_shift_i)) >>> 8)

While ``loop_hold_i`` is high, ``freq_word_o`` and the integrator follow
``freq_hold_i`` one cycle later. While the loop is neither held nor closed
the frequency word stays where it is.

The lock detector filters ``|ted_o|`` as ``F <- F + (|t| - F) / 4``, starting
from the first error after the loop closes. ``lock_o`` rises after
``lock_count_i`` consecutive errors with ``F < lock_thresh_i`` and falls when
``F > unlock_thresh_i`` or when the loop opens. ``lock_o`` is never high while
the loop is open.

.. list-table:: Suggested loop settings
   :header-rows: 1

   * - Pilots sent
     - ``CW_PER_SB``
     - ``kp_shift_i``
     - ``ki_shift_i``
     - Note
   * - S1 and S2
     - 1
     - 5
     - 10
     - timing lock one block after block timing
   * - S1 and S2
     - 8
     - 8
     - 13
     - timing lock with block timing
   * - S1 only
     - 1
     - 8
     - 9
     - one error a block, timing lock about 11 blocks after block timing
   * - S1 only
     - 8
     - 11
     - 12
     - one error a block, timing lock about 11 blocks after block timing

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
   * - ``locked_i``
     - in
     - logic
     - ``locked_o`` of ``qph_acq``
   * - ``coarse_freq_valid_i``, ``coarse_freq_i``
     - in
     - logic, ``freq_word_t``
     - coarse estimate of ``qph_acq``
   * - ``loop_hold_i``
     - in
     - logic
     - hold the loop open at ``freq_hold_i``
   * - ``freq_hold_i``
     - in
     - ``freq_word_t``
     - frequency word while held
   * - ``main_lag_i``
     - in
     - ``lag_t``
     - the same value as for ``qph_acq``
   * - ``kp_shift_i``, ``ki_shift_i``
     - in
     - ``shift_t`` (5)
     - loop gains ``2^(24 - shift)`` steps per unit of error
   * - ``lock_thresh_i``, ``unlock_thresh_i``
     - in
     - ``ted_mag_t`` (13)
     - lock and unlock levels of the filtered error, 1/4096
   * - ``lock_count_i``
     - in
     - ``count_t`` (8)
     - consecutive errors below ``lock_thresh_i`` for lock
   * - ``freq_word_o``
     - out
     - ``freq_word_t``
     - PLL frequency word
   * - ``lock_o``
     - out
     - logic
     - timing lock
   * - ``ted_valid_o``, ``ted_o``
     - out
     - logic, ``ted_t`` (14)
     - timing error of each accepted pilot, 1/4096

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
   * - ``ted_valid_o``
     - ``freq_word_o``
     - 3
   * - ``ted_valid_o``
     - ``lock_o``
     - 2
   * - ``locked_i`` rising or ``loop_hold_i`` falling
     - seeded ``freq_word_o``
     - 1
   * - ``freq_hold_i``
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
correlation of the ADC words and its own evaluation of the phase rule. Every ``ted_o`` is compared with
an independent computation on the stream that ``qph_timing`` receives, and
``freq_word_o`` is compared in every cycle with a model of the loop equations
above. ``+cw=8`` runs the full block size.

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
   * - ``loop_15m_p100``, ``loop_50m_m100``
     - frequency word within 0.02 ppm, rms timing error 0.012 and 0.016
       symbol, timing lock in block 3
   * - ``loop_full``
     - 50 m, +100 ppm, ``CW_PER_SB`` = 8: within 0.01 ppm, mean -0.010 and
       rms 0.014 symbol about the mean, 0.017 in all
   * - ``loop_step``
     - a 0.45 symbol phase step drops ``lock_o`` in the same block and lock
       returns one block later, block timing kept
   * - ``loop_s1only``, ``loop_s1only_full``
     - timing lock in block 13, frequency within 0.01 ppm
   * - ``agc``
     - from 7 dB low, S1 level within 0.1 dB of the target after 3 blocks
   * - ``reset``
     - reset in the data of block 3, sample of the first cycle after reset
       delivered, detection in block 4 and every tag exact
   * - ``restart``, ``hold``
     - search restarted without loss pulse; ``freq_word_o`` equal to
       ``freq_hold_i`` while held

The bias of the detector zero is the sidelobe pattern of the pilots. With
S1 alone it moves the loop 0.03 symbol early of the pulse's own detector
zero. With all 14 pilots it stays within 0.01 symbol.
