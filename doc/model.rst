Reference and channel models
============================

The C reference model in ``dv/model`` implements both directions of the line at
transaction level, from client bytes to DAC words and from ADC words back to
client bytes. The C channel model in ``dv/channel`` sits between two of them,
or between the RTL and the model, in place of the DAC, LED, fiber, photodiode,
PGA and ADC. Both are written in C11 with no library beyond libc and libm, build
stand-alone with ``gcc``, and are reached from SystemVerilog through DPI.

The model has a fixed-point mode and a floating-point mode with the same
structure. The fixed-point mode follows the format table and the formulas of the
specification bit for bit, so it is what the RTL is compared against at every
unit boundary: DAC words, THP output, encoder symbols, FFE output, level-2
coordinates, hard bits, corrected bits, 65-bit blocks and client bytes. The
floating-point mode drops every rounding, saturation and width: THP reduces
modulo 32 in real arithmetic, the FFE runs in double and the level-2 coordinate
stays real. It serves as the reference for the fixed-point loss.

Reference model
---------------

.. list-table:: Files
   :header-rows: 1

   * - File
     - Contents
   * - ``qph_model.h``
     - constants, types and every entry point
   * - ``qph_util.c``
     - block geometry, position in the block, fixed-point helpers, generators
   * - ``qph_bch.c``
     - GF(2^11) and GF(2^7), level-1 BCH encoder and decoder, header code
   * - ``qph_header.c``
     - header message fields, CRC-16, header scrambler, PHS symbols
   * - ``qph_mlcc.c``
     - level split, Gray 16-QAM, 8-QAM, coset sum, slicers, two-stage decoder
   * - ``qph_pcs.c``
     - 64B/65B encoder and decoder
   * - ``qph_thp.c``
     - precoder and data scale
   * - ``qph_tx.c``
     - streaming transmitter
   * - ``qph_rx.c``
     - FFE, feedback filter, level-2 coordinate, streaming receiver
   * - ``qph_acq.c``
     - S1 correlator, window energy, threshold and peak rule, block timing and
       tag, coarse phase, coarse frequency, AGC
   * - ``qph_timing.c``
     - pilot-aided and decision-directed detectors, loop, gears, phase pulse,
       lock detector
   * - ``qph_timing_ref.c``
     - timing reference and pulse maximum of a channel profile
   * - ``qph_coef.c``
     - MMSE-DFE design of FFE and THP sets
   * - ``qph_eq_adapt.c``
     - equalizer adaptation: training, tracking, banks, error measure and
       channel estimate
   * - ``qph_dpi.c``, ``qph_model_dpi.sv``
     - DPI layer and its import package
   * - ``qph_cli.c``
     - failure rate against SNR
   * - ``qph_link_run.c``
     - closed-loop link run of both directions from reset to Data (``qph_cli
       --link``, see :doc:`acquisition`, section *Loop and tracking equalizer
       in Data*)
   * - ``gen_bch_tables.py``
     - generator polynomials of ``qph_pkg``
   * - ``check_bch_galois.py``
     - BCH check against galois

Transmitter
~~~~~~~~~~~

``qph_tx_create`` takes the codewords per data sub-block (``CW_PER_SB``, 8 for
the shipped size and 1 for short tests), the mode, the pilot and header
amplitudes, the data scale, the 65-bit phase of the first block and the THP set.
Each call of ``qph_tx_pull`` returns the next DAC word and, if you ask for it,
the position in the block, the encoder symbol before the sign scrambler, the
scrambler bit and the THP output. Symbols are made when they are pulled, so the
model takes client bytes at the same point of the schedule as the encoder,
seven or three payload bits a point.

Client bytes enter with ``qph_tx_push_byte`` (data, enable, error) and are
coded eight at a time. When fewer than eight bytes wait between frames, an idle
block is sent. A frame is never cut short by the model, so you must push a frame
whole and follow it by at least one idle byte. Instead of bytes you can push
65-bit blocks with ``qph_tx_push_block``. The transmitter then sends exactly
those blocks, which is how a DAC stream decoded from the RTL is re-encoded.

``qph_tx_announce`` arms a new THP set with a countdown. The next block that
starts carries the countdown in its header, and the set goes live at the first
data symbol of the block it names.

Receiver
~~~~~~~~

``qph_rx_create`` takes the same geometry and mode, the FFE set with its main-tap
delay ``D``, the feedback set (the partner's THP set), the number of ADC words
ahead of symbol 0 of the first block, and the 65-bit phase of that block. A
phase of -1 makes the receiver wait for the first good header. Sampling is
ideal, so ADC word ``n`` plus the start offset belongs to symbol ``n``. Push ADC
words with ``qph_rx_push``. Every symbol is processed as soon as its FFE span is
in, and the results wait in FIFOs that you pull. Because block timing is never
lost in the model, its codeword stream has no breaks (specification, section
*Breaks in block timing*). The break rule is checked against the references of
the ``msd1``, ``bch_dec`` and ``msd2`` testbenches instead.

.. list-table:: Receiver outputs
   :header-rows: 1

   * - Pull
     - Record
     - Enabled by
   * - ``qph_rx_pull_byte``
     - client byte: data, ``rx_dv``, ``rx_er``
     - always
   * - ``qph_rx_pull_cw``
     - block, codeword number in the block, fail flag, corrected bits
     - always
   * - ``qph_rx_pull_sym``
     - block, index, kind, ``Z``, ``H`` (small sub-blocks), ``Q`` (data)
     - ``QPH_TRACE_SYM``
   * - ``qph_rx_pull_point``
     - hard bits, corrected bits, level-2 bits (stream bit ``4k`` in bit 0)
     - ``QPH_TRACE_POINT``
   * - ``qph_rx_pull_blk``
     - 65-bit block after error marking, error flag
     - ``QPH_TRACE_BLK``
   * - ``qph_rx_pull_hdr``
     - decoded header fields, CRC and PHS status
     - ``QPH_TRACE_HDR``

``qph_rx_arm`` loads a new FFE and feedback set for a partner THP set number. It
goes live at symbol 0 of the block at which the partner's countdown brings that
set live, or at the next block start while the partner's last good header
reports that set in use and announces no switch. A set that the partner neither
announces nor runs stays armed, and a good header with ``countdown`` 0 cancels a
switch that was expected.

Equalizer adaptation
~~~~~~~~~~~~~~~~~~~~

``qph_eq_adapt_create`` builds the adaptive equalizer of ``qph_eq`` as the
specification describes it (:doc:`equalizer`, section *Adaptation*), in the
fixed-point or the floating-point mode. It works on positions, one per cycle of
the unit, and takes two calls for each:

* ``qph_eq_adapt_sample`` with the valid bit, the ADC word and the tag of the
  position, in the cycle the sample enters the unit;
* ``qph_eq_adapt_decide`` with everything sampled in the decision cycle of the
  position (``mode_i``, a restart pulse of the cycle before, ``lag_i``,
  ``psw_next_i``, the adaptation settings and the management set live for the
  position), 15 positions after its sample.

A decision makes the bank events of the position, applies the update that
falls due, chooses the coefficients, and then computes the output, the error
and the update of the position two places back, whose feedback terms are the
last to need the new set. ``qph_eq_adapt_pull`` returns these outputs in
position order, and ``qph_eq_adapt_state`` gives the report, the estimate, the
error power, the gear and the live taps after the last decision. The
floating-point mode uses the same calls with real ADC values.

The model settles the following points where the specification leaves room.

* A restart pulse in cycle ``t`` acts on the position decided in cycle
  ``t + 1``.
* A bank switch tests ``offer_valid`` as it stood before the block start, so an
  offer and a switch never fall on the same block start.
* A bank event discards the pending updates of both banks.
* ``TRAINING`` reads 1 in ``EQ_MODE_TRAIN`` and ``EQ_MODE_FALLBACK`` until a
  switch, whatever ``FREEZE`` is.
* The partner pilot flag (:doc:`equalizer`, section *Partner pilots*) is
  updated as ``qph_eq_adapt_sample`` takes the last active sample of a header
  sub-block, and a decision reads the flag as it stands then. The flag is
  never read within 7,900 positions of a change, so the unit's timing of the
  flag inside its pipeline does not matter.
* ``EST_SHIFT`` is taken in the decision cycle of the block start that
  publishes the estimate. The unit reads it during the lag search that follows,
  so the testbench changes it only far from block starts.

Acquisition
~~~~~~~~~~~

``qph_acq_cycle`` steps ``qph_acq`` by one ``clk_rx`` cycle in the same way.
You give it the unit's inputs of that cycle (the reset, the ADC word,
``restart_i`` and the settings ``thresh_i``, ``main_lag_i``,
``s1_miss_limit_i``, ``agc_enable_i``, ``gain_i`` and ``agc_target_i``) and it
returns the outputs of that cycle: the delayed sample with its valid bit and
tag, ``pga_gain_o``, ``s1_hit_o``, ``s1_miss_o``, ``s1_lost_o``, ``locked_o``,
``coarse_freq_valid_o`` and ``coarse_freq_o``, ``peak_o`` and
``coarse_phase_o``. The model keeps its own sample history and evaluates the
correlation, the window energy, the threshold and the peak rule of the
acquisition specification on the sample that leaves in that cycle, so it needs
nothing from the RTL but the inputs. Call it in reset cycles too, with the
reset flag set, because the sample path is not reset.

In fixed-point mode every output is exact. In floating-point mode the gain
word, the coarse phase and the coarse frequency are real (the ``_float``
fields of the output), the sidelobe correction and the phase quotient are not
truncated, and the AGC step uses ``16 * log2`` of the powers. The correlation,
the energy and every decision are the same as in fixed point, so both modes
find the same peaks in the same samples. The integer outputs of the
floating-point mode are the real values rounded, because the PGA, the loop and
the phase load take integer words.

Where the specification leaves a point open, the model reads it as follows.

* In confirm the first peak inside the window is taken. When the window
  (``L - W`` to ``L + W`` samples after the first peak) has passed without a
  peak, ``smp_valid_o`` is low from the next sample on, and the search starts
  with that sample.
* At the miss that ends track, ``smp_valid_o`` and ``locked_o`` are already
  low in the cycle of ``s1_lost_o``, and the search starts with the next
  sample.
* ``restart_i`` in one cycle gives the search state from the next cycle on.
  The sample that leaves in that cycle can already be found as a peak.
* ``peak_o`` changes in the cycle in which the peak sample leaves.
* The gain word loads ``gain_i`` when ``agc_enable_i`` was low in either of
  the two cycles before, and a reset cycle counts as low. The gain word
  therefore leaves reset at 128, takes ``gain_i`` one cycle later even with the
  AGC on, and starts the loop from there.

Timing loop
~~~~~~~~~~~

``qph_timing_cycle`` steps the loop of ``qph_timing`` by one ``clk_rx`` cycle.
You give it the unit's inputs of that cycle (tagged samples, FFE outputs and
their tags, ``dd_enable_i``, ``dd_hold_i``, ``locked_i``, the coarse estimates of
``qph_acq``, ``LOOP_HOLD`` and the held word) and it returns the outputs of
the same cycle: ``freq_word_o``, ``lock_o``, ``lock_lost_o``, ``gear_o`` and
both detector outputs with their valid flags. The settings are the timing loop
registers and ``MAIN_LAG`` in ``qph_timing_config_t``, and
``qph_timing_default_config`` gives their reset values. The model contains
both detectors, the loop filter, the gears, the phase pulse and the lock
detector of the acquisition specification, with the latencies of its table,
so it needs nothing from the RTL but the inputs. The coarse estimates can come
from the RTL or from the acquisition model. S1 errors reach the loop and the
lock detector only with ``pilot_s1`` set, and both take a pilot-aided error
less ``ted_offset``, limited to 8191 in magnitude (in floating point without
the limit). The detector outputs themselves are the raw errors of every
pilot.

In fixed-point mode every value is exact, and the model is compared with the
RTL bit for bit. In floating-point mode the errors, ``I``, ``F``, the phase
pulse and the lock average are real (``freq_float`` and the ``_float`` fields
of the outputs), and every decision stays as in fixed point. The
floating-point mode runs in the same step. The acquisition bench runs it
beside the fixed-point model on the same inputs and reports how far its loop
word lies from the fixed-point one (about 10 to 700 steps on average in the
``model_`` cases). The floating-point mode is checked in a closed loop by
``qph_cli --acq`` (see below).

Where the specification leaves a point open, the model reads it as follows.

* The lock is a register. It is cleared at the end of the first cycle in which
  the loop is open, so ``lock_o`` is low from the next cycle on.
* The phase pulse ends in the cycle in which the loop opens, so
  ``freq_word_o`` is ``F`` in that cycle.
* A pilot gives no error unless the sample tagged ``15 + m`` also follows the
  sample before it.
* A coarse estimate that arrives in the closing cycle is used by that closing
  and never again.

Timing reference
~~~~~~~~~~~~~~~~

The specification (section *Timing reference*) measures every timing figure
from the delay ``D_ref`` at which the mean pilot-aided error of the 13 S2
pilots equals ``TED_OFFSET``. ``qph_timing_reference`` computes it for a
channel profile and a value of ``TED_OFFSET``. For a trial delay it sends each
S2 pilot alone through the whole pulse of the channel model, samples the
window of the detector at that delay, forms ``(h(m - 1) - h(m + 1)) / h(m)``
in floating point and averages over the 13 pilots. It brackets the level on a
grid of 0.025 symbol within half a symbol of the pulse maximum and bisects to
about 1e-15 symbol. The result is a pulse position in symbol periods from the
launch of a symbol, like the sampling instant of the channel model, so the
timing error of a sample is its instant minus ``D_ref``, taken modulo one
symbol. NaN means that the mean error does not rise through the level there.
``qph_timing_pulse_max`` gives the delay of the pulse maximum, and the static
offset is ``D_ref`` minus that delay.

The fixed-point detector truncates its quotient toward zero, which moves the
mean by at most half of 1/4096. That is neglected.

.. list-table:: Timing reference (``make test``, ``model/timing_ref``)
   :header-rows: 1

   * - Channel
     - ``TED_OFFSET``
     - ``D_ref``
     - Pulse maximum
     - Static offset
   * - 15 m
     - -1638
     - 2.0250
     - 2.0000
     - +0.0250
   * - 15 m
     - 0
     - 2.3037
     - 2.0000
     - +0.3037
   * - 50 m
     - -1638
     - 2.9845
     - 3.0000
     - -0.0155
   * - 50 m
     - 0
     - 3.2801
     - 3.0000
     - +0.2801

At ``TED_OFFSET`` = -1638 the delay where ``(p(m - 1) - p(m + 1)) / p(m)`` of
the pulse alone reads the offset lies 0.008 symbol (15 m) and 0.010 symbol
(50 m) early of ``D_ref``, which is the share of the pilot sidelobes.

Decisions where the specification is open
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model settles the following points, and the RTL must agree for bit-exact
comparison.

* A failed codeword is released with a corrected-bit count of 0.
* Every 65-bit block that holds at least one bit of a failed codeword is lost
  (``error`` set in ``qph_dec65_block``). The first one ends the open frame with
  ``rx_er`` on its last byte, and from it up to the next start in a block that
  is not lost the decoder sends idle bytes.
* The header code corrects up to two errors, one of which may be the overall
  parity bit. Two BCH errors with odd overall parity, or a BCH decoding failure,
  mark the PHS failed. Its 113 bits are then used as received.
* The transmitter keeps at least 8 idle bytes between two frames on the line
  (``MIN_GAP_BYTES``). A frame shorter than 8 bytes that starts and ends in one
  group is sent as a start block with ``bad`` set and a terminate in lane 0 of
  the next block, whose ``bad`` is set only when a byte of the frame has
  ``tx_er`` or the frame was cut. ``tx_er`` outside a frame is ignored.
* A frame with ``tx_er`` on a byte keeps its data. Its terminate is sent with
  ``bad`` set, and so is its start block when the error byte lies in the
  start's group.
* While no switch is pending, ``next_set`` repeats ``tx_set`` and ``countdown``
  is 0.
* ``qph_tx_restart`` models a reset of the transmit domain alone. The first
  block after it is sent as in S1-only, the set that was live stays live, a
  pending switch is dropped, the queued client bytes are flushed, and the block
  counter and the 65-bit phase start again at 0. The S1-only block takes no
  payload but counts for the phase, so block ``n`` after the restart starts at
  ``n`` times the phase step and the bit stream starts there.
* Pilot and header amplitudes above the DAC range are sent as +255 and -256.
  The receiver takes the same saturated level as the known pilot and header
  symbol.

.. list-table:: Receive side of the 64B/65B code
   :header-rows: 1

   * - Block
     - Outside a frame
     - Inside a frame
   * - lost (bit of a failed codeword)
     - 8 idle bytes, hunt for a start
     - 8 idle bytes, frame ends with ``rx_er`` on the last byte of the block
       before, hunt for a start
   * - any block but a start while hunting
     - 8 idle bytes
     -
   * - data
     - 8 bytes of false carrier
     - 8 data bytes
   * - error, bad parity, reserved kind
     - 8 bytes of false carrier
     - 8 bytes with ``rx_dv`` and ``rx_er``, data 0, frame goes on
   * - idle
     - 8 idle bytes
     - 8 idle bytes, frame ends with ``rx_er`` on the last byte of the block
       before
   * - start in lane ``k``
     - idle below ``k``, 0x55 and data from ``k``, ``rx_er`` on them if ``bad``
     - as outside a frame, and the open frame ends with ``rx_er`` on its last
       byte (``k`` > 0) or loses its last byte and gets ``rx_er`` on the byte
       before it (``k`` = 0)
   * - terminate in lane ``k``
     - 8 bytes of false carrier
     - data below ``k`` (``rx_er`` if ``bad``), idle from ``k``, frame ends,
       and for ``k`` = 0 with ``bad`` set ``rx_er`` on the last byte of the
       block before

Idle bytes are data 0 with ``rx_dv`` and ``rx_er`` low. False carrier is 0x0E
with ``rx_er`` high and ``rx_dv`` low.

Four rows change the last byte of the block before. ``qph_dec65_block`` reports
this in the decoder's ``fix`` field (1 marks that byte, 2 drops it and marks
the byte before), and the caller must hold each block's lanes until the next
block is decoded. The streaming receiver does so, so its bytes come out one
65-bit block later than the block's last bit.

Equalizer and precoder design
-----------------------------

``qph_coef_design`` takes a symbol-spaced channel response and an SNR and
designs a finite-length MMSE-DFE with a 16-tap FFE and a 16-tap feedback
filter. It tries every main-tap delay from 0 to 15, keeps the one with the
lowest error, removes the MMSE bias so that the main cursor is one, and takes
the feedback taps from the post-cursors of the equalized response. The channel
noise for the design is set so that the FFE output meets the requested slicer
SNR, which takes a few iterations.

.. list-table:: Design outputs
   :header-rows: 1

   * - Field
     - Meaning
   * - ``delay``
     - main-tap delay ``D`` of the FFE
   * - ``ffe``, ``fb``
     - float sets, FFE in symbols per channel-output symbol
   * - ``ffe_adc``
     - float FFE in symbols per ADC code, used by the float receiver
   * - ``ffe_fixed``
     - FFE taps in the 16-bit FFE format
   * - ``fb_fixed``
     - THP and feedback taps in the 14-bit tap format
   * - ``adc_gain``
     - ADC codes per DAC code at a PGA word of 128
   * - ``noise_gain``, ``residual_isi``
     - sum of squared FFE taps, and ISI power left outside the feedback span

The ADC gain is one over the sum of the absolute channel taps, so a data symbol
never clips the ADC without noise. These are the sets that you load over MDIO in
an ideal-sampling run, and ``qph_chan_coef`` returns them for a channel profile.

Channel model
-------------

``gen_channels.py`` builds the 15 m and 50 m profiles from a one-symbol DAC
hold, a first-order LED, a Gaussian modal spread with an exponential modal tail
and a first-order receiver, tuned to the plots of the estimated-channel slides
of *1000BASE-RH PHY system simulations*. Its header comment states the
assumptions. It writes ``qph_channels.h`` with each pulse at 64 points a
symbol. The symbol-spaced taps are the table values at the phase with the
largest main cursor, and every profile sums to one. Run it again only if you
change a profile.

.. list-table:: Profiles
   :header-rows: 1

   * - Profile
     - Taps
     - Main cursor
     - Response at Nyquist
   * - ``ideal``
     - 5 (pure delay of 2)
     - 1.0
     - 0 dB
   * - ``15m``
     - 25
     - 0.40 at tap 2
     - -15.9 dB
   * - ``50m``
     - 36
     - 0.32 at tap 3
     - -21.8 dB

Every receive clock the channel sums the pulse over the past DAC words at the
current sampling instant, adds Gaussian noise, applies the PGA and the ADC
gain, and rounds to a 9-bit ADC word with saturation. The pulse is interpolated
linearly between its table points. At an integer instant this is exactly the
symbol-spaced FIR, so a start phase of 0 with no frequency offset gives ideal
sampling.

The sampling instant is counted in transmit symbol periods. It starts at the
start phase and advances every receive clock by
``(1 + ppm * 1e-6) / (1 + f * 2^-32)``, where ``ppm`` is the transmitter's
offset from the nominal rate and ``f`` the signed 24-bit PLL frequency word. A
positive word raises the receive clock, so ``f = ppm * 1e-6 * 2^32`` locks the
receiver to the transmitter. The PGA word gives ``0.25 dB`` a step around 128.

SNR is the THP output power (256/3 symbol squared) over ``N0`` at the slicer of
the float model, with a slicer noise variance of ``N0/2``. This is the
convention of the performance analysis in *1000BASE-RH PHY system
simulations*, under which 25.01 dB gives a level-1 input bit error rate of
3.3e-3. The model measures 3.2e-3 at that point. ``qph_channel_noise_sigma``
returns the noise standard deviation in DAC codes at the channel output for a
target SNR, from the ADC gain and the FFE in symbols per ADC code.

DPI
---

Each import package holds the functions below. Instances are small integer
handles, and 0 means that creation failed. Arrays of bits or symbols are
``int`` arrays in stream order. A 65-bit block is ``{payload[31:0],
payload[63:32], ctrl}``. A header is 26 ints: ``state``, ``blk_count``,
``phase65``, ``tx_set``, ``next_set``, ``countdown``, ``offer_set``, the 16
offered taps, ``link_quality``, ``offer_valid`` and ``fallback_req``. The DPI
streams run in fixed-point mode.

.. list-table:: ``qph_model_dpi``
   :header-rows: 1

   * - Function
     - Use
   * - ``qph_dpi_lfsr(len, tap, seed, bits[])``, ``qph_dpi_s1(bits[128])``,
       ``qph_dpi_s2(bits[1664])``
     - sequence generators
   * - ``qph_dpi_bch_encode(msg[1668], cw[1976])``
     - level-1 codeword
   * - ``qph_dpi_bch_decode(rx[1976], out[1976], fail, count)``
     - corrected word, fail flag and count, returns ``deg Lambda``
   * - ``qph_dpi_mlcc_encode(payload[3150], sym[988])``
     - one codeword of PAM16 symbols
   * - ``qph_dpi_mlcc_decode(q[988], payload[3150], hard[1976], corrected[1976], count)``
     - both levels from ``Q``, returns the fail flag
   * - ``qph_dpi_l1_slice(q)``, ``qph_dpi_l2_detect(q0, q1, u0, u1)``
     - level-1 Gray pair, level-2 bits of one point
   * - ``qph_dpi_thp(v[], taps[16], x[])``
     - precoder output of a symbol sequence from a cleared state
   * - ``qph_dpi_data_scale(x, scale)``, ``qph_dpi_ffe(taps[16], window[16])``,
       ``qph_dpi_fbf(z, taps[16], past[16])``, ``qph_dpi_l2_coord(z, flip)``
     - one DAC word, ``Z``, ``H`` or ``Q`` (``window[i]`` is ``A[n+D-i]``,
       ``past[i]`` is ``S[n-1-i]``)
   * - ``qph_dpi_coef_design(h[], snr_db, delay, ffe[16], fb[16], adc_gain)``
     - fixed-point sets for any symbol-spaced channel
   * - ``qph_dpi_crc16(bits[])``, ``qph_dpi_hdr_cw_encode(msg[113], cw[128])``,
       ``qph_dpi_hdr_cw_decode(rx[128], out[128], count)``
     - CRC register, one header codeword, returns the fail flag
   * - ``qph_dpi_hdr_encode(fields[26], amp, msg[1582], sym[1792])``,
       ``qph_dpi_hdr_decode(sym[1792], fields[26], msg[1582], fail_mask, corrected)``
     - header message to the 14 x 128 PHS symbols and back, returns valid
   * - ``qph_dpi_enc65_create``, ``_push(h, data, en, er)``, ``_queued(h)``,
       ``_next(h, blk[3])``, ``_free(h)``
     - 64B/65B encoder
   * - ``qph_dpi_dec65_create``, ``_block(h, blk[3], error, bytes[24])``, ``_free(h)``
     - 64B/65B decoder, 8 x (data, ``rx_dv``, ``rx_er``)
   * - ``qph_dpi_dec65_fix(h)``, ``_starts_in_frame(h)``
     - change to the block before (0 none, 1 mark, 2 drop and mark), starts
       counted inside a frame
   * - ``qph_dpi_timing_create(fixed, cfg[23])``, ``_config(h, cfg[23])``,
       ``_reset(h)``, ``_cycle(h, in[19], out[8], freq_float)``, ``_free(h)``
     - timing loop, one call per cycle, fields in the order of
       ``qph_model_dpi``
   * - ``qph_dpi_timing_reference(profile, ted_offset)``,
       ``qph_dpi_timing_pilot_mean(profile, phase)``,
       ``qph_dpi_timing_pulse_max(profile)``
     - timing reference, mean pilot-aided error at a pulse position, pulse
       maximum
   * - ``qph_dpi_acq_create(cw_per_sb, fixed)``,
       ``_cycle(h, in[9], out[18], out_float[3])``, ``_free(h)``
     - acquisition, one call per cycle, fields in the order of
       ``qph_model_dpi``
   * - ``qph_dpi_tx_create(cw_per_sb, pilot_amp, hdr_amp, data_scale, phase65, tx_set, taps[16])``
     - streaming transmitter
   * - ``qph_dpi_tx_push_byte(h, data, en, er)``, ``_push_block(h, blk[3])``,
       ``_queued(h)``
     - client input
   * - ``qph_dpi_tx_pull(h, info[8])``
     - DAC word, with block, index, kind, sub-block, symbol in sub-block,
       encoder symbol, scrambler bit and THP output
   * - ``qph_dpi_tx_restart(h)``
     - restart after a reset of the transmit domain alone
   * - ``qph_dpi_tx_announce(h, next_set, taps[16], countdown)``,
       ``_header(h, fields[26])``, ``_trace_blocks(h, on)``, ``_pull_block(h, blk[3])``
     - THP switch, header fields, 65-bit blocks sent
   * - ``qph_dpi_rx_create(cw_per_sb, pilot_amp, hdr_amp, start_offset, phase65, delay, ffe[16], fb[16])``
     - streaming receiver
   * - ``qph_dpi_rx_push(h, adc)``, ``_arm(h, set, delay, ffe[16], fb[16])``,
       ``_trace(h, mask)``
     - ADC input, set switch, traces
   * - ``qph_dpi_eqa_create(pilot_amp, hdr_amp)``, ``_reset(h)``, ``_free(h)``
     - adaptive equalizer in fixed point
   * - ``qph_dpi_eqa_sample(h, valid, adc, blk_start, kind, small_index, sym)``,
       ``_decide(h, mode, restart, lag, psw_next, cfg[18], delay, ffe[16], fb[16])``
     - one position in and its decision (``cfg`` is ``FREEZE``,
       ``TRAIN_LEAD``, ``EST_SHIFT``, the four gears as ``FFE_SHIFT``,
       ``FB_SHIFT``, ``LENGTH``, then ``EQ_TRACK.SHIFT``, the threshold and the
       run, with the management set last)
   * - ``qph_dpi_eqa_pull(h, rec[6])``
     - position, valid, ``eq_o``, training flag, error and ``D`` of the next
       output
   * - ``qph_dpi_eqa_state(h, st[73])``
     - mode, lag, gear, converged, offer valid, training, estimate valid and
       lag, error power, then the offer, the estimate registers, the live FFE
       and the live feedback taps
   * - ``qph_dpi_rx_pull_byte(h, data, dv, er)``,
       ``_pull_cw(h, block, cw_num, fail, count)``, ``_pull_sym(h, rec[6])``,
       ``_pull_point(h, rec[7])``, ``_pull_blk(h, blk[3], error)``,
       ``_pull_hdr(h, block, valid, fields[26])``, ``_stats(h, stats[9])``
     - receiver outputs, each returns 1 when a record was pulled

.. list-table:: ``qph_channel_dpi``
   :header-rows: 1

   * - Function
     - Use
   * - ``qph_chan_create(profile, snr_db, seed, start_phase, ppm)``
     - channel with the designed ADC gain and the noise for the SNR, none at
       200 dB or more
   * - ``qph_chan_create_raw(profile, adc_gain, noise_sigma, seed, start_phase, ppm)``
     - channel with explicit gain and noise (DAC codes)
   * - ``qph_chan_push(h, dac)``, ``qph_chan_pull(h, freq_word, gain_word)``
     - one DAC word a transmit clock, one ADC word a receive clock
   * - ``qph_chan_instant(h)``, ``qph_chan_stats(h, stats[4])``, ``qph_chan_free(h)``
     - sampling instant, words pushed, pulled, late and clipped
   * - ``qph_chan_taps(profile, taps[64])``
     - symbol-spaced taps, returns their number
   * - ``qph_chan_coef(profile, snr_db, delay, ffe[16], fb[16], adc_gain)``
     - the fixed-point sets to load over MDIO
   * - ``qph_chan_noise_sigma(profile, snr_db)``
     - noise in DAC codes for the SNR
   * - ``qph_chan_change(h, profile, snr_db)``
     - switch a running channel to another profile with the designed ADC gain
       and noise of that profile and SNR
   * - ``qph_chan_set_profile(h, profile)``, ``qph_chan_set_gain(h, adc_gain)``,
       ``qph_chan_set_noise(h, sigma)``, ``qph_chan_set_ppm(h, ppm)``
     - change one property of a running channel
   * - ``qph_chan_mute(h, on)``
     - the line carries zeros from the next DAC word until it is restored
   * - ``qph_chan_pulse(profile, t)``
     - pulse response at ``t`` symbol periods, interpolated as the channel does

A change takes effect at the next sample. The DAC words already in the fiber
take the new pulse at once, and a muted line still delivers the words sent
before it was muted, plus the noise. Model tests of these changes are in the
``chan`` case of ``tb_model``.

A testbench includes ``dv/model/files.f``, which lists the DPI packages and the
C files of both models, in its own ``files.f`` (``-f dv/model/files.f``), as
``dv/tb/model/files.f`` does, and imports ``qph_model_dpi`` and
``qph_channel_dpi``. Pull a sample only after the DAC word of the same instant
has been pushed, or the channel counts it as late.

Failure rate against SNR
------------------------

``make model`` builds ``$(BUILD)/model/qph_cli`` and the shared library
``libqph_model.so`` that the galois check loads. The driver runs the streaming
transmitter, the channel and the streaming receiver in both modes at every SNR
point, with idle payload, on the ideal, 15 m and 50 m profiles and the sets that
``qph_coef_design`` computes for each point. Both modes see the same noise.

.. list-table:: Options
   :header-rows: 1

   * - Option
     - Effect
   * - none
     - short run: 23.0, 24.0 and 25.01 dB, two blocks a point, a few seconds
   * - ``--full``
     - 23.25 to 24.5 dB in steps of 0.25 dB, up to 60,000 codewords or 200
       failures a point, and the SNR at a failure rate of 1e-3
   * - ``--profile NAME``
     - one profile, may be repeated
   * - ``--snr FROM:TO:STEP``, ``--codewords N``, ``--failures N``
     - grid and run length
   * - ``--cw-per-sb N``, ``--seed N``, ``--verbose``
     - geometry, noise seed, designed sets
   * - ``--adapt``
     - sets trained by the adaptation model in the mode of the run (see below)
   * - ``--train-blocks N``, ``--track-blocks N``
     - blocks of training after the estimate block (6) and of tracking on
       precoded data (4)

For every point the table gives the slicer SNR measured in the float run, the
failed codewords of both modes, the level-1 input bit error rate of both modes
counted against the symbols sent, and the fixed-point loss that this error rate
amounts to. The run fails on an undetected block error, a measured SNR more
than 0.3 dB off, a level-1 loss above 0.5 dB, a failed codeword at 25.01 dB, or
(with ``--full``) a gap above 0.5 dB at a failure rate of 1e-3.

The results below were measured with ``make model`` followed by
``build/model/qph_cli --full`` (``CW_PER_SB`` = 8).

.. list-table:: SNR at a codeword failure rate of 1e-3
   :header-rows: 1

   * - Channel
     - Float
     - Fixed
     - Gap
   * - ideal
     - 23.98 dB
     - 23.94 dB
     - -0.04 dB
   * - 15 m
     - 23.99 dB
     - 24.06 dB
     - 0.07 dB
   * - 50 m
     - 23.99 dB
     - 24.14 dB
     - 0.16 dB

.. list-table:: Failed codewords, full run
   :header-rows: 1

   * - SNR
     - ideal float
     - ideal fixed
     - 15 m float
     - 15 m fixed
     - 50 m float
     - 50 m fixed
   * - 23.25 dB
     - 200/671
     - 215/895
     - 202/671
     - 257/671
     - 216/671
     - 220/447
   * - 23.50 dB
     - 212/2,911
     - 202/3,583
     - 209/2,687
     - 212/1,567
     - 216/2,463
     - 203/1,119
   * - 23.75 dB
     - 200/17,471
     - 201/26,879
     - 200/15,903
     - 202/8,063
     - 206/15,455
     - 203/4,927
   * - 24.00 dB
     - 50/60,031
     - 34/60,031
     - 55/60,031
     - 155/60,031
     - 52/60,031
     - 201/41,439
   * - 24.25 dB
     - 2/60,031
     - 1/60,031
     - 2/60,031
     - 4/60,031
     - 0/60,031
     - 19/60,031
   * - 24.50 dB
     - 0/60,031
     - 0/60,031
     - 0/60,031
     - 0/60,031
     - 0/60,031
     - 0/60,031

With ``--adapt`` the sets are not designed but trained, separately in each
mode, by the adaptation model at the SNR of the point. The transmitter sends one
block for the channel estimate and six blocks with zero data sub-blocks, in
which the model trains in ``EQ_MODE_TRAIN`` from a restart with the estimated
lag and the default register settings. The convergence threshold is scaled by
the noise power relative to 25.01 dB, so it stays 1.7 dB above the MMSE at
every point. The transmitter then precodes with the offered set, and the model
tracks in ``EQ_MODE_DATA`` for four blocks. The live FFE set and the offer are
then loaded into the receiver and the transmitter of the measurement, which
holds them. The design only sets the channel noise, so the SNR axis is the same
as for the designed sets. The slicer SNR measured with trained sets is about
0.5 dB below the axis, because the training stops about 0.5 dB above the MMSE
(see :doc:`known_issues`). The check of the measured slicer SNR is therefore
made for designed sets only.

The results below were measured with ``make model`` followed by
``build/model/qph_cli --full --adapt --profile 15m --profile 50m --snr
23.5:25.0:0.25`` (``CW_PER_SB`` = 8).

.. list-table:: SNR at a codeword failure rate of 1e-3, trained sets
   :header-rows: 1

   * - Channel
     - Float
     - Fixed
     - Gap
   * - 15 m
     - 24.50 dB
     - 24.61 dB
     - 0.11 dB
   * - 50 m
     - 24.54 dB
     - 24.71 dB
     - 0.17 dB

The run reports a failure, because the 15 m fixed-point point at 25.00 dB had
one failed codeword in 60,031 (see :doc:`known_issues`). No point showed an
undetected error. The same run with ``--seed 2`` gave gaps of 0.11 dB on 15 m
and 0.17 dB on 50 m, with one failed 15 m and two failed 50 m fixed-point
codewords at 25.00 dB.

The fixed-point loss comes mostly from the ADC, whose quantization noise grows
against the channel noise as the FFE gain rises with the fiber length. No run
showed an undetected error. The full run takes about a quarter of an hour.

Acquisition in a closed loop
----------------------------

``qph_cli --acq`` checks the floating-point mode of the acquisition and the
loop against the targets and against the fixed-point mode. The streaming
transmitter sends full blocks from a random position in the block, and the
channel runs at 25 dB with a random start phase. The acquisition model with the
AGC on from a random gain word between 96 and 160 feeds the timing loop model,
and the loop's frequency word and the gain word drive the channel. Each run
takes 16 blocks of the short size (``--cw-per-sb`` and ``--blocks`` change
that), on 15 m and 50 m at +100 and -100 ppm. Both modes start from the same
phase, gain, stream position and noise. The real words of the floating-point
mode are rounded before they reach the channel. The loop runs with
``PILOT_S1`` set and ``TED_OFFSET`` at 0, so that it settles at the detector
zero. With ``--loop-reset`` it runs with both at their reset values (S2 errors
only, ``TED_OFFSET`` = -1638).

The timing error is measured every 97th sample in the second half of the run,
as the sampling instant minus the transmit symbol that the sample's tag names
minus the settling point of the channel. The settling point is the detector
zero, or with ``--loop-reset`` the phase where ``(p(m - 1) - p(m + 1)) / p(m)``
of the channel pulse ``p`` equals ``TED_OFFSET / 4096``, which neglects the
pilot sidelobes. A run fails when a mode does any of the following:

* has no timing lock by block 6 (block 8 at full size), loses it, or misses an
  S1;
* has an rms timing error above 0.02 symbol;
* has a mean frequency word more than 1 ppm from the offset.

It also fails when the two modes disagree by more than these tolerances:

.. list-table:: Fixed point against floating point
   :header-rows: 1

   * - Quantity
     - Tolerance
   * - block of ``locked_o``
     - same block
   * - block of timing lock
     - one block
   * - final gain word
     - 2 steps
   * - coarse frequency
     - ``2 * FS / 256 + 1`` words, because truncating each coarse phase to
       1/32 sample moves ``D`` by less than 1
   * - mean frequency word
     - 0.05 ppm
   * - timing error
     - 0.005 symbol rms, 0.01 symbol mean

The results below were measured with ``make model`` followed by
``build/model/qph_cli --acq`` (``CW_PER_SB`` = 1, the ``acq_float`` case) and
``build/model/qph_cli --acq --cw-per-sb 8``. The rms timing error is in
symbols over the last 8 blocks of the run, and includes the mean.

.. list-table:: Closed-loop acquisition, fixed and floating point
   :header-rows: 1

   * - Run
     - ``CW_PER_SB``
     - Timing lock, fixed / float
     - rms error, fixed / float
     - Frequency word, fixed / float
   * - 15 m, +100 ppm
     - 1
     - block 3 / 4
     - 0.0129 / 0.0130
     - -0.027 / -0.030 ppm
   * - 15 m, -100 ppm
     - 1
     - block 3 / 3
     - 0.0125 / 0.0125
     - -0.011 / -0.013 ppm
   * - 50 m, +100 ppm
     - 1
     - block 4 / 4
     - 0.0165 / 0.0166
     - -0.015 / -0.016 ppm
   * - 50 m, -100 ppm
     - 1
     - block 3 / 3
     - 0.0167 / 0.0167
     - -0.008 / -0.008 ppm
   * - 15 m, +100 ppm
     - 8
     - block 3 / 3
     - 0.0112 / 0.0112
     - -0.002 / -0.002 ppm
   * - 15 m, -100 ppm
     - 8
     - block 3 / 3
     - 0.0109 / 0.0109
     - 0.001 / 0.001 ppm
   * - 50 m, +100 ppm
     - 8
     - block 3 / 3
     - 0.0147 / 0.0148
     - 0.001 / 0.001 ppm
   * - 50 m, -100 ppm
     - 8
     - block 3 / 4
     - 0.0144 / 0.0145
     - 0.002 / 0.003 ppm

Block timing locks in block 2 in every run, one block after the first whole
S1. The final gain words of the two modes lie within 0.7 steps of each other.
Note that the coarse estimate itself is off by up to 0.6 sample a block in
these runs (18 ppm at ``CW_PER_SB`` = 1 and 1.5 ppm at 8), because the
two-neighbour phase rule reads the fractional spacing short on the fiber
channels. The loop removes the rest.

The same runs with ``--loop-reset`` (``acq_float_reset`` at ``CW_PER_SB`` = 1)
gave the results below, with the same phases, gain words and noise. The rms
error is measured from the phase where the detector reads -0.40, about 0.3
symbol before its zero.

.. list-table:: Closed-loop acquisition at the loop reset values, fixed and floating point
   :header-rows: 1

   * - Run
     - ``CW_PER_SB``
     - Timing lock, fixed / float
     - rms error, fixed / float
     - Frequency word, fixed / float
   * - 15 m, +100 ppm
     - 1
     - block 4 / 4
     - 0.0144 / 0.0144
     - -0.044 / -0.046 ppm
   * - 15 m, -100 ppm
     - 1
     - block 3 / 3
     - 0.0145 / 0.0145
     - -0.029 / -0.031 ppm
   * - 50 m, +100 ppm
     - 1
     - block 4 / 4
     - 0.0158 / 0.0158
     - -0.026 / -0.026 ppm
   * - 50 m, -100 ppm
     - 1
     - block 3 / 3
     - 0.0165 / 0.0165
     - -0.020 / -0.021 ppm
   * - 15 m, +100 ppm
     - 8
     - block 3 / 3
     - 0.0137 / 0.0138
     - -0.002 / -0.002 ppm
   * - 15 m, -100 ppm
     - 8
     - block 2 / 2
     - 0.0144 / 0.0143
     - 0.004 / 0.003 ppm
   * - 50 m, +100 ppm
     - 8
     - block 3 / 3
     - 0.0153 / 0.0153
     - -0.001 / -0.001 ppm
   * - 50 m, -100 ppm
     - 8
     - block 3 / 3
     - 0.0167 / 0.0169
     - 0.002 / 0.002 ppm

Self-tests
----------

``make test`` runs the cases of ``dv/tb/model/cases.txt`` on ``tb_model``,
which calls both models through DPI, so every case also exercises the DPI layer.
Expected values come from the specification's formulas written again in
SystemVerilog, from the constants of ``qph_pkg``, or from galois.

.. list-table:: Cases
   :header-rows: 1

   * - Case
     - Checks
   * - ``seq``
     - S1 against the specification's 128 bits, every generator against the
       register description
   * - ``bch``
     - codewords divisible by ``qph_pkg::BCH_GEN``, 0 to 28 errors corrected, 29
       to 31 errors and errors in shortened positions flagged with the word
       unchanged
   * - ``hdr``
     - field layout against ``qph_pkg::hdr_msg_t``, CRC, header codewords and
       scrambler, two errors a PHS corrected, three detected
   * - ``pcs``
     - control block format, frames intact or marked bad, 8-byte gaps, with and
       without corrupted blocks
   * - ``mlcc``
     - symbols against the level maps, slicers against the rounding rules,
       codewords with noise and level-1 errors
   * - ``thp``
     - THP, data scale, FFE, feedback filter and level-2 coordinate against the
       formulas
   * - ``chan``
     - FIR, PGA, ADC saturation, one-symbol phase, DC gain at fractional
       phases, sampling instants, noise level
   * - ``link_ideal``
     - whole link, noise-free ideal channel, ``CW_PER_SB`` = 1
   * - ``link_15m``
     - 15 m at 25.01 dB, three full blocks, THP switch at block 1
   * - ``link_50m``
     - 50 m at 25.01 dB, three full blocks
   * - ``link_phase``
     - 15 m, phase taken from the header, block start after 5 samples
   * - ``galois``
     - runs ``check_bch_galois.py``: generators, encoders and decoders of both
       codes against galois, including 29 errors and shortened positions
   * - ``snr_short``
     - runs the short ``qph_cli`` table
   * - ``acq_float``
     - runs ``qph_cli --acq``
   * - ``acq_float_reset``
     - runs ``qph_cli --acq --loop-reset``
   * - ``timing_ref``
     - on every profile, for three values of ``TED_OFFSET``, the S2 pilots
       sampled through the channel model at ``D_ref`` read the offset within
       0.001 symbol with guard zeros and within 0.005 symbol with random DAC
       words in the gaps, read below and above it 0.01 symbol to either side,
       ``D_ref`` lies within half a symbol of the pulse maximum, and the pulse
       maximum matches a scan at 1/1024 symbol

The link cases pass when every frame arrives intact, no codeword fails, and
every header is valid with the expected fields.
