Verification
============

The design is checked at three levels. Every unit has a self-checking
testbench in ``dv/tb/<unit>``, with expected values from the C reference
model, galois or an independent implementation written from the
specification. The chain testbenches ``txchain`` and ``rxchain`` compare every
unit boundary of the transmit and receive paths with the model (see
:doc:`verification_chains`). The top-level testbench runs two instances back to
back through the channel model. ``make test`` runs every case of every
testbench from random initial state with assertions on, and
:doc:`mutation` describes the planted faults.

.. list-table:: Testbenches
   :header-rows: 1
   :widths: 20 80

   * - Testbench
     - Scope
   * - ``common``
     - crossings, reset synchronizer and RAM wrappers
   * - ``pcs_tx``, ``mlcc_enc``, ``thp``, ``framer``
     - transmit units (see :doc:`pcs_tx`, :doc:`tx_encoder`, :doc:`header`)
   * - ``acq``, ``eq``, ``msd1``, ``bch_dec``, ``msd2``, ``link``
     - receive units (see :doc:`acquisition`, :doc:`equalizer`, :doc:`msd1`,
       :doc:`bch_dec`, :doc:`msd2`, :doc:`header`)
   * - ``mgmt``, ``axis``
     - management and the AXI4-Stream adapters (see :doc:`interface`,
       :doc:`axis`)
   * - ``model``
     - the C model and channel model against the specification and galois
   * - ``txchain``, ``rxchain``
     - unit boundaries against the model
   * - ``top``
     - two instances of ``qph_gmii_top`` through the channel model
   * - ``top_axis``
     - two instances of ``qph_axis_top`` through the channel model

Planned cases
-------------

These cases belong to parts that are not built yet. Their rules are in the
specification.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - What it must show
   * - Ends that start apart
     - Release B four blocks after A with a header-failure limit of 4. Neither
       end relinks, and both reach Data within 16 blocks. The link controller's
       side is covered by ``link/apart``.
   * - Partner state behind the local one
     - A reaches Offer while B still reports Train. A waits and does not relink.
       The link controller's side is covered by ``link/startup``.
   * - Fallback under traffic
     - Change the channel in Data so that fallback retrains. No frame is lost or
       marked bad while the training bank adapts, and both banks switch at the
       announced block.
   * - THP change under traffic
     - A commits a new THP set under traffic, and B's FFE commit for that set
       lands at several points of A's countdown. No frame is lost or marked bad.
   * - Acquisition and tracking
     - From reset at random phase and 100 ppm apart, both ends reach Data within
       16 blocks on both channels, with an rms timing error of at most 2% of a
       symbol over 4 blocks after lock and the FFE main tap in place.

Timing loop bounds on the unit
------------------------------

Three ``tb_acq`` tests check the pull-in and lock bounds that the loop must
meet (timing lock within 2 blocks of block timing at every start phase, no
loss of block timing, within 0.05 symbol of the reference after lock, and no
loss of lock on one bad pilot) with every loop register at its
reset value (``qph_pkg::timing_cfg_reset``), against the timing reference of
the C model (``qph_dpi_timing_reference``). The timing error of a sample is
its channel instant minus the symbol that its tag names minus the reference,
taken in every cycle.

.. list-table:: Timing loop bound tests
   :header-rows: 1

   * - ``+test``
     - Stimulus
     - Pass
   * - ``sweep``
     - ``+phases`` (32) start phases spread evenly over a symbol, each from
       a random stream position, at ``+ppm``
     - timing lock within 2 blocks of block timing, block timing never lost,
       timing lock never lost after it rose, and every sample within 0.05
       symbol from the rise of timing lock to the end of the run, one whole
       block past the last block allowed for the lock
   * - ``lock_pullin``
     - 6 start phases within 0.02 symbol of half a symbol from the reference,
       where the pull-in is longest
     - as ``sweep`` with two whole blocks past it, and gear 2 at every rise
       of timing lock
   * - ``lock_bad_pilot``
     - after lock, the ADC words of S2 5 in block 6 and in block 9 carry the
       pilot with echoes of opposite sign one symbol early and late, so the
       detector reads beyond +6144 and -6144
     - both bad pilots read beyond 6144 at ``ted_o``, timing lock rises once
       and never falls, no ``lock_lost_o`` pulse, block timing kept
   * - ``s1_hold``
     - the partner sends S1 only for ``+blocks`` (20) blocks with
       ``PILOT_S1`` clear
     - block timing kept with no missed S1, a hold error in nearly every
       block
   * - ``dd_loop`` with ``+data_event``
     - a decision-directed bias switched on at Data entry, one bad pilot in
       Data, or a clock step of ``+step_ppm`` in Data
     - every block mean of the phase within 0.005 symbol of the block before
       the event (bias, bad pilot), or every sample within 0.02 symbol of the
       phase before the step

The 15 m sweep at +100 ppm runs in ``make test``. The other five shortened
sweeps and the six full-size sweeps (``+cw=8``) run in ``make test-long``. A shortened sweep of 32 phases takes
about 20 s of CPU time. On the loop as it stands every sweep and lock case
passes except ``acq/sweep_full_15m_p100`` (one phase at 0.0513 symbol), the
S1-only hold keeps block timing, and at the Data-path reset values the 20 ppm
steps are tracked, ``dd_bias_50m`` misses 0.005 symbol at 0.00586, the
bad-pilot cases miss it at 0.0114 and 0.0123, and ``dd_loop_full`` slips by a
symbol at the entry to Data (see :doc:`known_issues`).

Top-level testbench
-------------------

The top-level testbench ``tb_top`` in ``dv/tb/top`` runs two instances of
``qph_gmii_top``, A and B, back to back through the C channel model in
ideal-sampling mode, with the timing loop held and the coefficient sets loaded over
MDIO. Every case builds from ``dv/tb/top/files.f``, which takes the design from
``rtl/qph_gmii_top.f`` and the testbench from ``dv/tb/top/bench.f``. The bench
list holds the reference and channel models (through ``dv/model/files.f``), the
bus-functional models of both variants and the ``tb_top`` sources. You build
and run it with::

   make BUILD=build_top build_top/top/Vtb
   python3 dv/run_tests.py --build build_top --jobs 2 top

A single case runs as ``build_top/top/Vtb`` followed by the plusargs of its
line in ``dv/tb/top/cases.txt``.

Structure
~~~~~~~~~

``tb_top`` holds one ``tb_top_pair`` instance (A and B) at the size
``BUILT_CW_PER_SB``, which is 1 unless ``QPH_TB_FULL`` is defined. The same
source builds two models: ``top`` at the shortened size and ``top_full`` at full
size, with ``QPH_TB_FULL`` defined in ``dv/tb/top_full/files.f``. ``make test``
builds only the shortened one. The plusarg ``+cw_per_sb`` must match the size
of the model, or the case fails.

A file list whose module is not ``tb_<folder>`` names it in a first line such
as ``// top: tb_top``, which the Makefile reads. The lists of ``top_axis``,
``top_mixed``, ``top_full`` and ``top_axis_full`` have one.

In ideal sampling each receiver runs on the transmit clock of its partner
(``clk_rx_i`` of B is ``clk_tx_i`` of A and the other way round), and the
channel is symbol-spaced. At every rising edge of a transmit clock the
testbench pushes the DAC word of that instance into its channel and drives the
partner's ``adc_i`` with the channel output. The channel sees the partner's
``pga_gain_o`` and a frequency word of 0, because the sampling clock is the
transmit clock itself. The two transmit clocks and the two client clocks take
their own offsets in ppm.

.. list-table:: Components
   :header-rows: 1

   * - Component
     - File
     - Job
   * - ``tb_top``
     - ``dv/tb/top/tb_top.sv``
     - clocks, resets, channel hookup, per-cycle port checks and the state
       that the steps share
   * - ``tb_top::steps``
     - ``dv/tb/top/tb_top.sv`` and the ``tb_top_*_steps.svh`` files
     - register loading, traffic, reset sequences, scenarios, read-back and
       the final verdict
   * - ``tb_top_pair``
     - ``dv/tb/top/tb_top_pair.sv``
     - A and B at one block size, with the ports and instances of the variant
       or of the mixed pair
   * - ``tb_top_line``
     - ``dv/tb/top/tb_top_pkg.sv``
     - transmit line checker, one per instance
   * - ``qph_gmii_tx_bfm``, ``qph_gmii_rx_bfm``
     - ``dv/tb/common_bfm/qph_gmii_bfm.sv``
     - GMII driver and monitor
   * - ``qph_frame``, ``qph_frame_scoreboard``
     - ``dv/tb/common_bfm/qph_frame_pkg.sv``
     - client frames and the scoreboard of one direction
   * - ``qph_mdio_bfm``
     - ``dv/tb/common_bfm/qph_mdio_bfm.sv``
     - Clause 22 station, one per instance
   * - ``qph_axis_tx_bfm``, ``qph_axis_rx_bfm``
     - ``dv/tb/common_bfm/qph_axis_bfm.sv``
     - AXI4-Stream source and sink of variant B
   * - client statistics check
     - ``dv/tb/top/tb_top_stats.svh``, ``dv/tb/top/tb_top_stats_steps.svh``
     - port records, snapshot read and comparison at the end of a case
   * - decoder count check
     - ``dv/tb/top/tb_top_decoder.svh``, ``dv/tb/top/tb_top_decoder_steps.svh``
     - the model's receive chain on the ADC words of B, timed snapshots and
       their comparison

Every task of a case is a static method of the class ``steps``, which is
declared inside ``tb_top`` and reaches its signals, instances and variables
directly. Keep new scenario tasks there too. Verilator inlines every module
task into the process that calls it, so a case written as module tasks becomes
one C++ coroutine of about 100,000 lines, which takes minutes to compile and
runs slowly. A class method is compiled as a function of its own. Checks that
run every cycle belong in ``always`` blocks of the module and in functions.

Variant B
~~~~~~~~~

The variant B model in ``dv/tb/top_axis`` is ``tb_top`` built with the define
``QPH_VARIANT_B``. Its file list takes the design from ``rtl/qph_axis_top.f``,
and the define selects the ``qph_axis_top`` instances in ``tb_top_pair`` and
the stream models in place of the GMII models. The stream models keep the
instance names and the task interface of the GMII models (``push``,
``pending``, ``busy``, ``start_next``, ``hold``, ``bytes_sent``, ``scoreboard``,
``enable``), so every scenario of ``tb_top`` runs unchanged. You build and run
it with::

   make BUILD=build_top build_top/top_axis/Vtb
   python3 dv/run_tests.py --build build_top --jobs 2 top_axis

The source sends the frame bytes after the SFD, lane 0 first, with ``tkeep`` on
the last beat and ``tuser`` on the beat that holds the byte that the GMII
driver would send with ``tx_er``. After a beat it leaves ``tvalid`` low for 1
to 7 cycles with a probability of ``+axis_gap_pct`` percent (10 by default,
``+axis_gap_max`` sets the longest gap), which never lets the transmit adapter
run dry. With ``+axis_pause_pct`` it also holds ``tvalid`` low for
``+axis_pause_len`` cycles (80 by default, at least 64) before a random beat
other than the first in that share of the packets of two beats or more, which
must end each of them dry, and records in the frame the packet bytes offered
before the pause. Without these plusargs the source makes no extra random
draws, so the traffic of the other cases does not change. The wait before a
packet is the frame's gap less the adapter's own 12 bytes. The source shares
the client reset of its instance. In reset it drops an open packet and keeps
``tvalid`` low, and it may raise ``tvalid`` at the first edge after the
release. A packet that the port has not taken for 64 cycles does not count as
busy, so a reset scenario that waits for the end of a frame goes on while the
beat stays offered.

The sink drives ``tready`` high in ``+axis_ready_pct`` percent of the cycles (60
by default). It checks the stream rules of the source port (``tvalid`` held and
the payload stable until taken, ``tkeep`` contiguous and full except on the
last beat, ``tuser`` only with ``tlast``), puts the preamble and SFD in front of
each packet and hands it to the frame scoreboard as bad when ``tuser`` is set.
It drops a partial packet in the client reset of its instance.

For the scenarios ``tx_en`` stands for ``s_axis_tvalid`` and ``rx_dv`` for
``m_axis_tvalid``. In every case ``s_axis_tready`` must be low from the fifth
client cycle of a tx or rx reset of its instance, from the second cycle of a
client reset and before the testbench forces Data for the first time. The
``+auto`` cases force nothing, so there ``s_axis_tready`` must be low at the
end of every read of ``LINK_STATUS`` that shows the link down, unless it rose
less than 100 client cycles before the read began. The first
10 client periods after power-up are not checked, for the same reason as the
assertions are held off.

Mixed pair
~~~~~~~~~~

The model in ``dv/tb/top_mixed`` is ``tb_top`` built with the define
``QPH_VARIANT_MIXED``. Its file list takes ``rtl/qph_axis_top.f`` with
``rtl/top/qph_gmii_top.sv`` added and the same ``dv/tb/top/bench.f``, and the
define makes ``tb_top_pair`` instantiate ``qph_gmii_top`` as A and
``qph_axis_top`` as B. A has the GMII driver and monitor, B has the stream
models, and the statistics records and the ``tready`` checks follow the port of
each end. The scoreboards and the line checkers are those of the other
builds, so a frame that A sends with ``tx_er`` must leave B's source with
``tuser`` on its last beat, and a packet that B takes with ``tuser`` must leave
A with ``rx_er``. Reset, link-event and reset-beat scenarios are not set up
for this pair. You build and run it with::

   make build/top_mixed/Vtb
   python3 dv/run_tests.py --jobs 2 top_mixed

Startup
~~~~~~~

With ``+auto`` the ends start up on their own. Each receiver then samples its
channel with its own ``pll_freq_o`` and ``pga_gain_o``. The channel is opened
with the offset of the transmitter against the receiver's own reference (the
ratio of the two transmit clocks), a start phase drawn from the seed
(``+phase_a``, ``+phase_b``), a PGA error drawn within 6 dB (``+pga_error_a``,
``+pga_error_b``, in dB) and ``+lead`` symbols (64) behind the newest DAC word,
so that the drift before the loop has the frequency stays inside the channel
history. The simulated receive clock remains the partner's transmit clock,
which is where a locked PLL sits. The host writes no register of the startup
path, and it checks that the loop gains read the reset values of the block
size (see :doc:`acquisition`). It polls
``LINK_STATUS`` from the release of the resets and prints, for each end, the
blocks to Data and to link up. The run fails if both ends are not up within
``+startup_blocks`` blocks (16) or if the channel ever sampled ahead of the
newest DAC word. Read-back of loaded sets is replaced by a check that both ends
are still in Data with the link up. Without ``+auto`` the testbench clears
``LINK_CTRL.AUTO_START`` on each end and proceeds as below.

The testbench designs the sets of each direction with the model's MMSE-DFE
design for the channel profile and SNR of the case (``qph_chan_coef``). Each
instance gets, through ``IND_ADDR`` and ``IND_DATA_INC``:

* the FFE taps, the main-tap delay and the feedback taps of the channel that
  arrives at it, committed with ``FFE_COMMIT.APPLY``,
* the THP taps of the channel that leaves it (the feedback taps of that
  channel's design) as set 1, committed with ``THP_COMMIT``,
* ``GAIN`` at 128, so that the PGA matches the ADC scaling of the channel model,
  and a frequency word of 0, both held through ``MODE``.

The testbench waits until ``TX_STATUS`` shows set 1 live on both instances and
then sets ``FORCE_DATA`` on both with writes that end at the same time, placed
away from the block starts of either transmitter. Traffic starts once
``LINK_STATUS.LINK_UP`` reads 1 on both. From then on ``pll_freq_o`` must stay
0 and ``pga_gain_o`` 128.

Checks
~~~~~~

The frame scoreboard of each direction numbers every frame and finds it again
by a tag and number after the SFD. A frame must arrive exactly once, in order,
with every byte from the first preamble byte to the FCS equal to what was sent,
or carry ``rx_er``. A frame that was sent with ``tx_er`` must carry ``rx_er``.
Loss, duplication, reordering and a changed frame without ``rx_er`` are errors.
Outside the loss window of a reset, ``rx_er`` on a frame sent without
``tx_er`` and any false carrier after the link came up are errors too. Every
case has a least number of intact frames per direction, so a run that delivers
nothing fails. The bytes of a frame that arrives with ``rx_er`` are compared
only for a packet that the variant B source paused, which must hold the beats
offered before the pause and the dry end's byte 0x00. Other marked frames are
checked for their place in the order and their mark, not their bytes.

The transmit line checker takes every DAC word of its instance. It finds S1
with its guards in the stream and then checks each block as a whole:

* S1, S2 and every guard symbol against the specification's sequences,
* the header: the model decodes the 1,792 PHS symbols, which must give a good
  message with no correction, and encodes the fields again, which must give
  the same symbols (only the same signs while the ``abandon`` scenario
  changes ``HDR_AMP``). Block counter, 65-bit phase and the THP countdown must
  follow from the previous header,
* the data sub-blocks in Data: the checker undoes THP with the set named in the
  header, undoes the sign scrambler, and lets the model decode each codeword
  (``qph_mlcc_decode``), which must need no correction. The payload bits,
  descrambled, give the 65-bit blocks. The model's transmitter gets exactly
  these blocks (``qph_tx_push_block``) with the phase and THP set of the block,
  and every DAC word it makes outside the header symbols must equal the
  instance's word bit for bit. The 65-bit stream must continue from one block
  to the next at the phase the header gives,
* the 65-bit blocks, decoded to client bytes with the model, must give the
  frames that the client sent, unless marked.

The line checker also records where each frame's start block lies, which gives
the straddle counts (frames that cross S1 and the block boundary, a PHS or an
S2) and the start point for the latency.

Latency is measured from the ADC sample that carries the main cursor of the
first symbol of a frame's start block to the client edge at which the monitor
takes the frame's first byte, in rx cycles. At the end of each case the
testbench reads back every register it loaded and the status of what runs
(``FFE_COMMIT``, ``EQ_STATUS``, ``TX_STATUS``, ``PARTNER_SETS``,
``LINK_STATUS``) and all counters. In a case without a reset ``HDR_FAIL``,
``CW_FAIL``, ``FRAME_DROP``, the cut counters and ``EBUF_BAD_FRAME`` must read
0, ``HDR_FAIL`` and ``CW_FAIL`` must not change between the start of traffic
and the end, and ``HDR_GOOD`` must be above 0 and no more than the headers the
partner sent.

Every case has a cycle watchdog on the transmit clock of A, prints its progress
once per block, and ends with ``TEST PASSED`` or ``TEST FAILED``. In the
``+auto`` cases the progress report gives, for each receiver, the mean and
rms timing error over the block that just ended (from the timing reference of
the C model) and ``TIM_DD_OFFSET``. With ``+phase_dump`` a startup scenario
also prints the timing error and the gain word of each receiver for every
sixteenth of a block at its end. Up to four registers can be written on both
ends at the start with ``+reg1=ADDR +val1=VALUE`` to ``+reg4``, in hex, which
you can use to try loop settings in a failing case.

A plusarg that the testbench does not read is ignored without a message, so a
case line with a misspelt plusarg, or a model built before the plusarg was
added, runs with the default. Cases that depend on a new plusarg should
therefore also have a count that fails without it (``+min_dry`` in
``top_axis/dry_source``).

Client statistics
~~~~~~~~~~~~~~~~~

Every case that carries traffic ends with a check of the statistics snapshot
of both instances. The testbench takes the snapshot with
``STATS_CONTROL.SNAPSHOT`` after the traffic has drained and the counters have
been read, checks that ``SEQ`` advanced by one, and reads 0x0220 to 0x023E in
one burst. The expected values come from records that the testbench keeps at
the ports, following the rules of the register map (Statistics):

.. list-table:: Expected statistics
   :header-rows: 1
   :widths: 30 70

   * - Statistic
     - Expected
   * - ``STAT_TX_FRAMES``, ``STAT_TX_BYTES``, ``STAT_TX_BAD_FRAMES``
     - Variant A: runs of ``tx_en`` on the GMII port, their cycles and those
       with ``tx_er``. Variant B: packets taken on the sink, ``n + 8`` bytes
       each, bad with ``tuser``. A dry end counts as a bad frame of 9 to
       ``k + 9`` bytes, ``k`` being the bytes taken when it happened. A pulse
       of ``tx_packet_dry_o`` with ``tready`` low comes from a fall of line
       ready. It cuts the frame on the byte path, which may belong to the open
       packet or to an older one still leaving the adapter, even in its
       preamble. The packet is then counted whole with one byte more, but one
       record of the group (the open packet and those taken in the 80 cycles
       before) may count as few as 2 bytes.
   * - ``STAT_TX_DROPPED``
     - ``FRAME_DROP``, and 0 in a case without a reset
   * - ``STAT_RX_FRAMES``, ``STAT_RX_BYTES``, ``STAT_RX_BAD_FRAMES``
     - Variant A: runs of ``rx_dv``, their cycles and those with ``rx_er``.
       Variant B: packets delivered on the source, ``n + 8`` bytes, bad with
       ``tuser``, plus one frame for each pulse of ``rx_packet_drop_o`` and
       ``rx_frame_empty_o``. A cut packet may have been counted with more bytes
       and without ``rx_er``.
   * - ``STAT_RX_DROPPED``, ``STAT_TX_PACKET_DRY``, ``STAT_RX_PACKET_CUT``,
       ``STAT_RX_FRAME_EMPTY``
     - pulses of the status outputs (0 in variant A)
   * - ``STAT_CW_CORRECTED``, ``STAT_CW_FAIL``
     - between the readings of ``CW_CORRECTED`` and ``CW_FAIL`` before and
       after the snapshot. ``STAT_CW_CORRECTED`` is 0 on the ideal channel and
       above 0 with noise. With ``+decoder_check`` B's counts are compared with
       the model as well (see below).
   * - ``STAT_PRBS_ERRORS``, ``STAT_PRBS_BITS``
     - 0
   * - ``STAT_LINK_QUALITY``
     - printed, and compared with the model only with ``+decoder_check``

A frame that overlaps a client or management reset of its instance, widened by
40 client cycles on each side, may be counted in part or not at all, and a
frame before a management reset is not counted. After a software reset the
loss window of the scoreboard takes the place of the reset. In a case without a
reset the statistics must also equal the scoreboards' own counts: the frames,
bytes and frames sent with an error by the driver, the frames that the line
checker decoded from the DAC words, and the frames and bad frames that reached
the scoreboard of the other direction. A packet that the source paused counts
as a bad frame of ``k + 9`` bytes, ``k`` being the bytes offered before the
pause, and at a stream end the pulses of ``tx_packet_dry`` and
``STAT_TX_PACKET_DRY`` must both equal the paused packets, which is none
unless the case asks for pauses. A frame received with ``rx_er`` that
was not sent with an error or paused requires a failed codeword or an
elastic-buffer fault in the counters.

Decoder counts and link quality
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With ``+decoder_check`` the testbench runs the model's receive chain (the
streaming receiver of the C model in fixed point) on the ADC words that B
takes, with the FFE, main-tap delay and feedback set that B is loaded with.
The model starts 16 samples ahead of the first block start that the line
checker of A finds. For every codeword it gives the failure flag and the
corrected-bit count, which the testbench keeps with the cycle in which B took
the sample of the codeword's last symbol. It also keeps the cycle in which B
took the sample of S1 symbol 0 of every block. The model is bit-exact with the
receive chain at every unit boundary (``rxchain``), so these are the counts
that B must show.

Once the link is up, the testbench takes ``+dec_windows`` + 1 snapshots of B one
block apart. From each it reads ``STAT_CW_CORRECTED``, ``STAT_CW_FAIL`` and
``STAT_LINK_QUALITY``, and then ``LINK_MONITOR.QUALITY``. The rise of the two
counts between consecutive snapshots and every figure are compared with the
model.

A bank value is one that its counter held in the microsecond before the
snapshot (register map, Statistics), and the snapshot is taken when the write
of ``STATS_CONTROL.SNAPSHOT`` takes effect, within 16 tx cycles of the MDC edge
of its last bit. The testbench bounds the cycle in which a codeword is counted,
after B took the sample of its last symbol, by the documented pipeline:

.. list-table:: Bounds of the comparison
   :header-rows: 1
   :widths: 40 15 45

   * - Event
     - rx cycles
     - Source
   * - codeword counted, earliest
     - 600
     - release at least 600 cycles after the equalizer output (specification,
       Link up)
   * - codeword counted, latest
     - 740
     - acquisition 11, FFE 21, level-1 detector 2, decoder at most 700, counter
   * - block start tag at the equalizer output, latest
     - 40
     - acquisition 11, FFE 21

A codeword is in a snapshot when its count window closes before the bank's
window opens, and out when it opens after the bank's window closes. The
testbench places the last MDC edge of each snapshot write where no codeword
count and no block start tag of the schedule can fall into the bank's window,
and then takes the window from the MDC edge that was seen. A codeword whose
window still met the bank's would widen the expected rise by its bits, and the
log reports how many windows were exact.

The expected figure follows the specification (Fallback). The sum ``E`` over the
codewords released from one block start tag up to the cycle before the next,
with 32 for each failed codeword, gives ``255 - min(255, floor(E / 16))``. A
figure is compared only when the block that it sums began after the link was
up. The bank holds the figure of the last block start before its moment, and
``LINK_MONITOR.QUALITY`` that of the last one before the read.

The check fails when the model is not running once the link is up, when the
model corrected no bit between the first and the last snapshot, when no figure
below 255 was compared, and with ``+dec_failures`` when the model failed no
codeword. ``+dec_failures`` also lets frames arrive marked and false carrier
appear, and lets ``CW_FAIL`` rise under traffic.

Resets under traffic
~~~~~~~~~~~~~~~~~~~~

A reset case asserts one domain reset of one instance between clock edges in
the middle of traffic and releases it just after a client clock edge. The
client driver puts the first byte of a frame on the port for the first client
edge after the release, and the station's first MDC rising edge (a read of
``PHY_ID1``, which must return the identifier) follows the release within a tx
cycle. After a management reset the testbench loads the registers again. After
the other resets it writes nothing. It lets the link settle for some blocks
(``+settle_blocks``, 6 unless the case says otherwise), because a partner
notices a lost S1 only after ``RELINK.S1_MISS`` blocks, waits for the link on
both instances and then closes a loss window one block later. Frames that started inside the
window may be lost or carry ``rx_er``. Outside it the rules above hold, and at
least a given number of frames per direction must arrive intact after the
window. A tx reset moves the block schedule of that transmitter, and its DAC
word must be 0 while the reset is held. While a reset may restart the
transmitter, the line checker holds each block until the S1 of the next block
is in place. An S1 found anywhere else is taken as the start of the new
schedule, and the block that the restart cut is dropped. A block whose
successor shows no S1 in place is dropped too, and S1 is searched again.
After a tx reset alone or a software reset the first header that the line
checker decodes must carry the THP set that was live before the reset, with
``next_set`` equal to it and ``countdown`` 0.

The reset is asserted while the client of the instance is inside a frame.
``+reset=all`` asserts the four reset inputs of the instance together, and the
testbench then loads the sets again and forces Data, as a host would after a
power cycle of the partner. ``+reset=sw`` writes ``CONTROL.SW_RESET`` instead
of driving an input. The testbench holds the client driver idle, writes the
bit, and counts ``clk_tx_i`` edges from the MDC edge that sampled the last data
bit of the write, following the register map (Resets). The first byte of a
frame is sampled at the seventh client edge after tx edge 36, the first at
which the client datapath runs, and the first MDC rising edge of a read comes
one nanosecond after tx edge 40. The read after it returns ``CONTROL`` with
``SW_RESET`` at 0.

.. list-table:: Reset cases
   :header-rows: 1

   * - Reset
     - Case
     - Access right after the reset
   * - ``rst_tx_n_i`` of B
     - ``reset_tx``
     - GMII frame start and MDIO read
   * - ``rst_tx_n_i`` of A inside a THP countdown
     - ``thp_reset_tx``
     - GMII frame start and MDIO read
   * - ``rst_rx_n_i`` of B and of A
     - ``reset_rx``, ``reset_rx_a``
     - GMII frame start and MDIO read
   * - ``rst_client_n_i`` of B
     - ``reset_client``
     - GMII frame start and MDIO read
   * - ``rst_mgmt_n_i`` of B
     - ``reset_mgmt``
     - MDIO frame whose first MDC rising edge is in the first ``clk_tx_i``
       cycle, GMII frame start
   * - ``CONTROL.SW_RESET`` of B
     - ``reset_sw``
     - GMII frame start, MDIO read of ``PHY_ID1`` and ``CONTROL``
   * - all four inputs of B together
     - ``partner_reset``
     - GMII frame start and MDIO read

Register reset values
~~~~~~~~~~~~~~~~~~~~~

``reg_resets`` reads every address of the register map at both ends after
each kind of reset. No channel is connected, so every ADC word is 0, neither
end leaves S1-only and no client frame is sent. The expected values come from
``sw/qph_regs.csv``, which the testbench reads when the case starts, with the
shortened reset values of the model's block size. A table that cannot be
opened or parsed fails the case, and ``+regs_csv`` names another table.

A sweep reads ``IND_ADDR`` and both windows first, which must show the
extended register at ``IND_ADDR``, then the other Clause 22 registers and the
extended map in ``IND_DATA_INC`` bursts. Each end runs these steps:

#. The power-on reset of all four inputs and a sweep.
#. A write to every listed address, every unlisted Clause 22 address, the gaps
   of up to four unlisted addresses in the extended map, the address after
   each run of listed ones and the addresses 0x00FF, 0x0600, 0x1000, 0x7FFF,
   0x8000, 0xFFFE and 0xFFFF. Each rw field gets a value that differs from
   its reset value and from address to address, read-only fields, bits
   without a field and unlisted addresses get ones, and cmd and sc fields get
   0. ``MODE.FORCE_DATA`` and ``MODE.LOOP_HOLD`` stay 0 and
   ``MODE.COUNTDOWN_LEN`` is 15. ``LINK_CTRL.AUTO_START`` is then 0.
#. The domain resets named for the end, each held for 300 tx cycles and
   released 1 ns ahead of the first MDC rising edge of the sweep that follows.
   The first of these sweeps also reads the unlisted addresses that were
   written, which must read 0, so it checks that the writes to read-only
   fields and unlisted addresses were ignored. Its read at 0xFFFF must wrap
   ``IND_ADDR`` to 0. Before the first reset of the tx datapath (tx or
   software) the end commits a THP set. ``THP_COMMIT`` must then read
   ``PENDING`` 1 and ``LAST_SET`` equal to ``THP_SET``, and
   ``TX_STATUS.SWITCH_PENDING`` 1. The reset drops the switch, so ``PENDING``
   and ``TX_STATUS`` read 0 after it. Before the first reset of the rx
   datapath (rx or software) the end commits the FFE and feedback shadows
   with ``APPLY``, which the equalizer runs at once because it has no block
   timing. ``FFE_COMMIT`` and ``EQ_STATUS`` must then read commit 1 live, and
   ``EQ_LIVE_FFE_TAP`` and ``EQ_LIVE_FB_TAP`` the shadows. The reset must bring
   the same set back. The read of ``CONTROL`` in the frame after the software
   reset write must show ``SW_RESET`` at 0.
#. A statistics snapshot. ``STATS_CONTROL.SEQ`` must read 1, and the bank
   must hold 255 in ``STAT_LINK_QUALITY``, the link-quality figure after a
   reset, and 0 in every count.
#. The management reset, after which every register must read its reset value
   again, the statistics bank and ``SEQ`` included. Its sweep starts in the
   first tx cycle after the release.

A read must return the last written value in rw fields and the table's reset
value elsewhere, with the exceptions below.

.. list-table:: Fields not taken from the table
   :header-rows: 1

   * - Field
     - Expected value
     - Reason
   * - ``PHY_ID1``, ``PHY_ID2``
     - 0x5150A001 at A, 0x5150B002 at B
     - the ``PHY_ID`` parameter that the testbench gives each top
   * - ``EQ_ADAPT_STATUS.LAG``
     - ``MAIN_LAG``
     - the lag in use while no channel estimate has been published
   * - ``THP_COMMIT.PENDING``, ``LAST_SET``
     - as set by the THP commit of step 3
     - the commit of the case
   * - ``FFE_COMMIT``, ``EQ_STATUS``, ``EQ_LIVE_FFE_TAP``, ``EQ_LIVE_FB_TAP``
     - commit 1 live with the shadows from the FFE commit of step 3.
       ``EQ_STATUS.ACTIVE_SEQ`` and the live taps keep it after the
       management reset, and ``LIVE`` of both registers is not checked then
     - the commit of the case, and the equalizer keeps the sets it runs
       through a management reset. The register map does not say whether
       ``LIVE`` counts such a set as the last commit
   * - ``STATS_CONTROL.SEQ``, ``STAT_LINK_QUALITY``
     - 1 and 255 from the snapshot of step 4 to the management reset
     - the snapshot of the case
   * - ``TX_BLOCK_COUNT``
     - the whole blocks since the tx datapath last left reset, within one
     - the framer counts blocks from its reset
   * - ``TX_FILL``
     - not checked
     - the transmitter samples the client FIFO fill every data sub-block, and
       the FIFO takes the idle bytes of the client port too
   * - ``TX_IDLE_INSERT_LO`` to ``TX_IDLE_DELETE_HI``
     - not checked
     - the transmitter inserts and deletes idle bytes among the idle bytes of
       the client port as the client and line clocks drift

A sweep takes about 1.3 ms at the 12.5 MHz MDC, so each end runs two of the
four domain resets, and the variants swap them. Every reset kind is thus run
at each end in one of the two variants.

.. list-table:: Domain resets of ``reg_resets``
   :header-rows: 1

   * - Case
     - A
     - B
   * - ``top/reg_resets``
     - tx, client
     - rx, software
   * - ``top_axis/reg_resets``
     - rx, software
     - tx, client

Each mismatch names the end, the reset, the register and every field that
differs, and the case ends with the list of all of them.

Both cases were run under ``dv/run_tests.py`` with one job on a shared 8-core
machine (``make test``, ``top/reg_resets`` and ``top_axis/reg_resets``) and
passed with no mismatch. Each simulates 2,445,205 tx cycles of A (7.5 ms),
nearly all of them in MDIO frames, and took 73 s (``top``) and 76 s
(``top_axis``) of CPU time. Both ends read
``LINK_MONITOR.QUALITY`` as 255 and ``EQ_ADAPT_STATUS.LAG`` as ``MAIN_LAG``
after every reset, as the specification gives them, and the table gives both.
With the reset value of one field changed in a copy of the table
(``+regs_csv``), the case fails at the power-on and management resets of both
ends.

THP change under traffic
~~~~~~~~~~~~~~~~~~~~~~~~

In the ``thp_change`` cases A commits a second THP set (set 2) with a countdown
of 4 blocks while B arms the matching FFE and feedback set with
``FFE_COMMIT.ARM`` for set 2. The second set comes from the first by filtering
B's FFE with 1 + z^-1/4, which keeps the main cursor and turns the post-cursors
``b`` into ``b * (1 + z^-1/4)``. B therefore fails codewords whenever it runs
one set against the other. B arms before A's commit (``+thp_arm=a``), after it
sees A's countdown in ``PARTNER_SETS`` (``b``), or one block after it sees set
2 live (``c``). The line checker decodes A's data with the set that each header
names and checks the countdown from block to block, and at least one block
must be decoded with set 2. B must report the commit in ``EQ_STATUS`` within
the link time.

``thp_reset_tx`` arms B as in case a, with a countdown of 10 blocks, and resets
the tx domain of A alone once B sees the countdown. A is back in Data with
headers about two blocks later, so B gets a good header with ``countdown`` 0
long before the announced block and must cancel the switch. It must be dropped: the first header after the
restart carries set 1 with ``countdown`` 0, no block of A is precoded with set
2, ``THP_COMMIT`` reads no pending switch with ``LAST_SET`` 2, ``TX_STATUS``
reads set 1, and B must still run its first commit.

In cases a and b no codeword or header may fail and every frame must arrive
intact. In case c the codewords between the switch and B's application fail,
so a loss window runs from two blocks before B sees the switch until one block
after B runs the new set, which the specification puts at the next block start
after the arm, because the partner already runs set 2. At least one codeword must fail inside it, no
codeword may fail after it, and frames after it must arrive intact.

Clock step under traffic
~~~~~~~~~~~~~~~~~~~~~~~~

``ppm_step`` runs at the shortened size with the loops held and the client
clocks at the line's byte rate. B's transmit clock and client clock step from
-100 to +100 ppm in the middle of a frame under back-to-back 64-byte and
1,522-byte frames, and the same rules and fill samples as below apply.
``ppm_step_full`` runs at full size with back-to-back 64-byte and 1,522-byte
frames both ways. B's transmit clock and client clock start at -100 ppm and
step to +100 ppm in the middle of a frame on both client ports. No frame may be
lost or marked, and ``FRAME_DROP``, ``CLIENT_FRAME_CUT``, ``TX_FRAME_CUT`` and
``EBUF_BAD_FRAME`` must read 0. A task reads ``TX_FILL`` and ``EBUF_FILL`` of
both instances over MDIO throughout the traffic (about one sample per data
sub-block) and every sample must lie between 1 and the depth (32 and 64
entries).

Startup scenarios
~~~~~~~~~~~~~~~~~

With ``+auto`` the two receivers sample their channels at a random start
phase, with their own frequency words and PGA gain words and with the offset
between the two transmit clocks (see Structure). ``+scenario`` then takes
over the case after the reset release and the identifier check. The
testbench sets ``LINK_CTRL.AUTO_START`` only if it reads 0 after reset, and
loads no coefficient set. It reads ``TIM_GEAR0`` to ``TIM_GEAR2`` and fails
unless they hold the gains that the acquisition document gives for the block
size (``KP`` 5 and ``KI`` 10 at the shortened size, 8 and 13 at full size).
While an end is held in reset its register access is locked, so that no
access reaches a management interface in reset. The cases start
each sampling instant 256 symbols behind the newest DAC word (``+lead=256``),
so a receiver that has not yet caught the offset never samples ahead of the
line, and every scenario fails if the channel counted a late sample. A watcher reads ``LINK_STATUS`` of each end every 1/32 block.
Block counts are taken from the release of the end's ``rst_rx_n_i`` to the
first read that shows the state or bit, in blocks of A's transmit clock.

The timing error of a receiver is the channel model's sampling instant
(``qph_chan_instant``) minus the timing reference of the specification
(section *Timing reference*), taken modulo one symbol every 97th sample. The
reference comes from the C model (``qph_dpi_timing_reference``, see
:doc:`model`) for the channel profile and the ``TIM_TED_OFFSET`` that the
receiver reads back. The rms figure is taken over whole blocks, and the
result line gives the reference, the pulse maximum and the static offset
between them beside it. The FFE main tap is the largest live tap
(``EQ_LIVE_FFE_TAP``), read at the start and at the end of every tracking
block.

The mean phase into Data is kept per receiver in sixteenths of a block. The
decision-directed detector is taken to start at the first read of
``TIM_STATUS.DD`` set, and its offset measurement to end
``2^CAL * 2^LENGTH`` symbol pairs later (``TIM_DD``), at the 28 times
``988 * CW_PER_SB - 1`` pairs a block carries, plus 1/16 block. The mean
timing error over the block before the detector starts and the mean over each
of the 4 whole blocks after the measurement must differ by at most
``+phase_hold`` (0.005 symbol).

The tracking cases take the same samples block by block. A block's mean is
the mean timing error of its samples, and its rms includes that mean. A case
fails if the mean of any block measured lies more than ``+mean_limit`` (0.02
symbol) from the reference, or if the rms over all the blocks measured
exceeds ``+max_rms`` (0.02 symbol). Once a link drops, the blocks left are
not measured and the case fails. The ``track`` scenario also ends its
measurement at the first block whose mean is past ``+stop_mean`` (0.1
symbol), so that a design whose phase walks does not run all 40 blocks.

For the detector bias the testbench writes ``TIM_DD_BIAS`` (0x0512) of
``+bias_inst`` with ``+dd_bias`` at the first read that shows that end in
Data, and reads it back. At the decision-directed detector's gain of 1.05
to 1.4 per symbol (see :doc:`acquisition`), a bias of 64 is 0.011 to 0.015
symbol, inside the reset ``TIM_DD_LIMIT`` of 96. The blocks are counted from
the write.

A bad pilot is made in the channel model (``qph_chan_burst``). Every sample
whose instant falls in a window of the DAC stream is taken ``+burst_shift``
symbols off its instant, takes ``+burst_echo`` times the signal one symbol
later minus the same times the signal one symbol earlier, and carries
Gaussian noise of ``+burst_sigma`` ADC codes on top of the line noise. The
testbench places the window on the 128 active symbols of S2 ``+burst_pilot``
of the next block on line ``+burst_line``, moved by the main-cursor lag of the
channel. It fails unless the burst hit 127 to 129 samples and the DAC words of
the window, read back from the channel's history (``qph_chan_word``), are the
levels of that S2 with its 16 guard zeros on each side.

The cases use echoes of 1, in the manner of the bad pilots of the ``acq``
unit cases. From the channel pulses, such a pilot sampled at the reference reads a
pilot error of about +5,400 on 15 m and +5,150 on 50 m, beyond the pilot
error limit of 2,048 and the unlock level of 1,228, while its main-cursor
correlation still passes the detector's acceptance test. A noise burst is
less suited, because one large enough to read that far off fails the
acceptance test and then gives no error at all.

The receiver's ``TIM_STATUS`` is read from the placement until the blocks are
measured, and the result line gives the largest gap between two reads. It
is about 10,000 transmit cycles, because the link watcher reads the same end
in between. At full size a lock that fell
needs ``LOCK_COUNT`` pilot errors, each 16,128 symbols apart, to rise again,
so a drop cannot pass unread. At the shortened size pilots are 1,148 symbols
apart and a drop can pass between two reads. A loss of timing lock in Data
also starts a relink, which the case checks at both sizes.

.. list-table:: Scenarios
   :header-rows: 1

   * - ``+scenario``
     - Stimulus
     - Pass
   * - ``acquire``
     - both ends from reset
     - both in Data within 16 blocks of their reset, link up, then over
       ``+track_blocks`` (4) blocks an rms timing error of at most 0.02 symbol
       at each receiver, the same FFE main tap, the mean phase into Data held,
       and no relink
   * - ``apart``
     - B leaves reset ``+apart_blocks`` after A
     - both in Data within 16 blocks of B's reset, no relink and no link drop
   * - ``apart_up``
     - as ``apart``
     - both in Data with the link up within 16 blocks of B's reset, no relink
       and no link drop
   * - ``track``
     - random frames from link up for ``+track_blocks`` blocks
     - every block mean within 0.02 symbol of the reference, rms over the
       blocks at most 0.02 symbol at each receiver, no relink or link drop
       after link up, every frame intact
   * - ``dd_bias``
     - ``TIM_DD_BIAS`` written at the Data entry of one end, random frames
       from link up for at least ``+traffic_blocks`` blocks
     - over ``+bias_blocks`` (6) blocks from the write, every block mean of
       that end within 0.02 symbol of the reference, rms at most 0.02, and
       the last block mean within ``+phase_hold`` (0.005 symbol) of the
       first. No relink or link drop from the write, every frame intact
   * - ``bad_pilot``
     - one S2 pilot of one line hit ``+event_at`` blocks after traffic starts
     - the receiver's timing lock never reads low over ``+traffic_blocks``
       blocks from the burst, no relink or link drop, every frame intact,
       and with ``+burst_phase_check`` every block mean within 0.02 symbol
   * - ``partner_reset``
     - the four reset inputs of B in mid-frame, nothing written afterwards
     - both ends back in Data with the link up, frames in order, intact or
       marked bad inside the loss window
   * - ``silence``
     - the line from B to A carries zeros for ``+silence_blocks`` (6)
     - A relinks and its link is down at the end of the silence, both ends
       back in Data once the line returns, and no frame is made up from the
       silence
   * - ``fallback``
     - both channels change to ``+change_profile`` or ``+change_snr`` under
       traffic
     - a completed fallback at each end, no relink and no link drop. With
       ``+fallback_clean`` every frame intact. Otherwise frames may be lost
       or marked bad only if they started from 10,000 transmit cycles before
       the change (a long frame and the transmit latency) until a quarter
       block after both fallbacks have completed
   * - ``exchange``
     - a steady channel with ``QUALITY_THRESHOLD`` at 255, and with
       ``+mdio_thp_commits`` a THP commit over MDIO on each end about three
       times a block from the reset release on
     - at least one fallback at each end, no relink, every frame intact, and
       every MDIO commit read back as refused
   * - ``throughput``
     - back-to-back frames once the link is up
     - no relink, every frame intact
   * - ``ppm_step``
     - B's transmit clock steps to ``+step_ppm`` under traffic, and both
       channels take the new offset
     - no relink, no link drop, every frame intact. With ``+step_relink``
       both ends in Data within ``+relink_limit`` blocks of the step, no frame
       corrupted or duplicated, and after the link is back no relink and
       every frame intact
   * - ``ppm_sweep``
     - B's transmit clock steps by 20, 40 and up to 180 ppm, then 190 and 200
       ppm, alternating in sign inside -100 to +100 ppm, with
       ``+step_settle`` (2) blocks of traffic after each step
     - reports the largest step before the first one that loses or marks a
       frame, drops a link or relinks, which must be at least
       ``+step_required`` (20 ppm), and no frame corrupted or duplicated
   * - ``abandon``
     - with B's fallback disabled and ``RELINK.HDR_FAIL`` of B at 15,
       ``OFFER_TIMEOUT`` of A at 2 and ``QUALITY_THRESHOLD`` of A at 255
       until a fallback starts, A's ``HDR_AMP`` is 16 from the start of the
       fallback until it ends, so B fails every header of A
     - the fallback of A reaches its offer step and ends without completing,
       A's equalizer is in Data mode 3 blocks later, neither THP set changes
       or counts down, no relink, no link drop and every frame intact

A change from 15 m to 50 m moves the main cursor one tap later. The channel
moves its sampling instant by the same amount (``qph_chan_shift``), so the
change is one of the response and not of the fiber delay, which a link meets
only at startup. ``+no_align`` leaves the delay in. The change keeps the PGA
error of each receiver, and a change of the SNR alone keeps the channel gain,
so the AGC sees a step only when the fiber changes. At the shortened size a
block holds 28 codewords, so its link-quality figure can never fall below 199.
The fallback cases at that size therefore write ``QUALITY_THRESHOLD`` 250
(``+quality_threshold``).

Receive path and link up
~~~~~~~~~~~~~~~~~~~~~~~~

The cases named ``link_rx_*`` check the rules of the specification's Link up
section at the client ports and through ``LINK_STATUS``. With ``+rx_checks``
the testbench reads ``LINK_STATUS`` of both ends over MDIO about every 1/32
block, from the link up in the forced cases and from the reset release in the
``+auto`` cases, where the startup watcher takes the reads. A read takes about
10 µs, so each end is read about nine times a block. The line checker takes
bit 276 (``rx_up``) of every header that it decodes from the DAC words, so
the testbench knows when each end reported its receive path clear.

.. list-table:: Checks of ``+rx_checks``
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Failure
   * - every read
     - ``LINK_UP`` set with ``RX_UP`` clear
   * - ``LINK_UP`` of an end read set after a read without it
     - every read of the partner that began in the two blocks before shows
       ``RX_UP`` clear, or no header of the partner with ``rx_up`` clear left
       the partner's DAC between the end of the last tx reset of the end and
       the read
   * - tx reset of an end (``link_rx_tx_reset``, ``link_rx_blind_reset``)
     - ``LINK_UP`` of the end is never read clear after the reset, or the
       partner's ``RX_UP`` is not read clear before the end's ``LINK_UP``
       returns. After a tx reset alone, ``RX_UP`` of the end reads clear in
       a read that begins before the partner's first block out of Data (an
       S1-only block or a header below Data) less 1/8 block, as the line
       checker sees it
   * - frames of the partner of a reset end, and of both ends in
       ``link_rx_power_up``
     - more frames taken at the client port and never received, intact or
       marked bad, than the sender's ``FRAME_DROP``, ``CLIENT_FRAME_CUT`` and
       ``TX_FRAME_CUT`` together, or more counted as dropped than never
       arrived. A rx, management or software reset takes the receive path of
       the reset end down, so the partner's frames that start from 60,000
       cycles before it to the read that shows the partner's link down may be
       lost without a count, and no read of the partner that begins more
       than two blocks after the reset may show its link still up

``link_rx_snr_drop`` also times the drop from the reads. ``RX_UP`` of B must
fall no earlier than ``RELINK.FAIL_BLOCKS`` less a quarter block after the
drop, and must read clear in a read that begins no later than
``FAIL_BLOCKS`` and a quarter blocks after it. The link of A must read down
in a read that begins at most two blocks after the read that first showed
``RX_UP`` of B clear, because B's next header reports it within that time.
Frames of A that start from 60,000 cycles before the drop to the end of the
read that first showed A's link down may be lost without a count. Every later
frame that never arrives must be counted at A, and every frame of B must be
received or counted at B. ``RX_UP`` of A must stay set, and B's receive port
must stay quiet from the end of the cut frame until ``RX_UP`` of B reads set
again.

``link_rx_blind_reset`` writes ``RELINK`` of B to 0x0FFF before the resets,
so that B keeps its old block timing for 15 blocks without S1 before it
searches A's moved schedule. A then has B's schedule again long before B has
A's, which is where a link that comes up without the partner's report loses
frames. The case fails when
``LINK_STATUS.LOCKED`` of A reads set just before the tx reset, because the
reset must land while block timing is lost.

In the ``link_rx_silence_*`` cases the line from B into A falls silent at a
point of a block of B and returns at a block start of B. B's client holds
its frames while the line is silent. With ``+silence_keep`` it goes on
sending, and the silence begins so late in a block of B that A's next header
should still report ``rx_up``. The link must return within ``+link_blocks``
blocks. Frames of B may be lost without a count only from 60,000 cycles
before the silence to the end of the first read that shows B's link down
(to A's first header that reports ``rx_up`` if none does), and every frame of
A must arrive or be counted. ``link_rx_rx_reset_a`` and
``link_rx_client_reset_a`` put an rx reset and a client reset of A in place of
the silence. After the client reset, frames of B may be lost without a count
from 60,000 cycles before the fall of ``rst_client_n_i`` to A's first header
that reports ``rx_up``.

``+rx_return`` adds the checks below on the end that lost the line or was
reset. The line checker finds the first block of that end after the event
whose header reports ``rx_up``, and the testbench reads ``EBUF_BAD_FRAME``
there.

.. list-table:: Checks of ``+rx_return``
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Failure
   * - every read of either end
     - ``RX_UP`` or ``LINK_UP`` set with ``PHASE_LOCKED`` clear
   * - the header that reports ``rx_up``
     - none within ``+link_blocks`` blocks after the event, or no read of the
       end after the event
   * - frames of the partner put on the line from the start of that block
     - one never arrives or arrives with ``rx_er``, or there is none
   * - ``EBUF_BAD_FRAME`` of the end
     - it rises between the read at that header and the end of the case

.. list-table:: Plusargs of the receive path cases
   :header-rows: 1

   * - Plusarg
     - Meaning
   * - ``+rx_checks``
     - status reads and the checks above
   * - ``+rx_up_bit=N``
     - position of ``LINK_STATUS.RX_UP``, 6 unless given
   * - ``+reset=rx_tx``, ``+tx_after=N``
     - rx reset of the reset end, then its tx reset ``N`` blocks after the
       rx reset ends
   * - ``+partner_relink=HEX``
     - ``RELINK`` of the partner of the reset end, written before the resets
   * - ``+rx_drop``
     - with ``+drop_snr`` and Data forced, hold the drop for ``+drop_blocks``
       and check the receive path as above instead of a link that stays up
   * - ``+scenario=rx_power_up``
     - traffic from the reset release while both ends start on their own
   * - ``+rx_return``
     - the checks of the return above
   * - ``+rx_silence``, ``+silence_at=F``, ``+silence_blocks=F``
     - mute the line into ``+event_inst`` from F of a block of its partner
       (0.5 unless given), ``+event_at`` blocks after traffic starts, until
       the partner's first block start about ``+silence_blocks`` later
   * - ``+silence_keep``
     - the partner's client goes on sending while the line is silent
   * - ``+tx_lag_a=F``
     - release the tx reset of A F blocks after that of B, so that the block
       schedule of A runs F blocks behind

Cases
~~~~~

Cases that measure no target use ``CW_PER_SB`` = 1, and targets are measured at
``CW_PER_SB`` = 8. The shortened block carries 0.878 Gb/s of client data. The
client FIFO takes every client byte, idle ones included, and the rate adapter
absorbs only a few hundred ppm, so a 125 MHz client at this size overflows the
FIFO inside any long frame. Most ``CW_PER_SB`` = 1 cases therefore run both
client clocks at the byte rate of the shortened line, 109.756 MHz
(``+client_match``), with the case's offsets in ppm on top. ``short_frames``
keeps the nominal 125 MHz clocks with 64-byte frames at half load.

.. list-table:: Main plusargs
   :header-rows: 1

   * - Plusarg
     - Meaning
   * - ``+cw_per_sb=1|8``
     - block size of the pair that runs
   * - ``+profile=0|1|2``, ``+snr=DB``
     - channel (ideal, 15 m, 50 m) and SNR at the slicer, no noise above 200 dB
   * - ``+tx_ppm_a``, ``+tx_ppm_b``, ``+client_ppm_a``, ``+client_ppm_b``
     - clock offsets in ppm
   * - ``+client_match``
     - client clocks at the line's client byte rate of the block size
   * - ``+traffic=random|b2b|b2b64|b2b1522|er_pairs``
     - random lengths and gaps, back-to-back 64 and 1,522-byte frames with
       12-byte gaps, or pairs of a frame with ``tx_er`` and a clean frame 1 to
       11 bytes behind it
   * - ``+len_min``, ``+len_max``, ``+gap_min``, ``+gap_max``, ``+gap_per_byte``, ``+er_pct``
     - random traffic, a gap floor that grows with the frame length, and the
       share of frames sent with ``tx_er``
   * - ``+traffic_blocks=N``
     - duration of traffic in blocks
   * - ``+reset=tx|rx|client|mgmt|sw|all``, ``+reset_inst=0|1``, ``+reset_at=N``
     - reset under traffic, its instance and its time in blocks after traffic
       starts
   * - ``+reset_beat=first|last``
     - variant B only: assert the tx reset in the client cycle after the first
       or the last beat of a packet is taken on ``s_axis``
   * - ``+link_event=relink|mute``, ``+event_inst=0|1``, ``+event_at=N``,
       ``+down_blocks=N``
     - take the link of one end down once a frame opens at its receive port,
       by clearing ``MODE.FORCE_DATA`` or by muting the line into it, at
       ``+event_at`` blocks after traffic starts and for ``+down_blocks``
       blocks
   * - ``+drop_snr=DB``, ``+drop_blocks=N``, ``+drop_relink``
     - lower the SNR of the line into ``+event_inst`` to DB once a frame opens
       at its receive port, ``+event_at`` blocks after traffic starts, for N
       blocks with Data forced, or with ``+auto +scenario=snr_drop
       +drop_relink`` until that end relinks, at most N blocks
   * - ``+thp_arm=a|b|c``, ``+thp_at=N``
     - THP change of A and the point at which B arms, time of the change in
       blocks after traffic starts
   * - ``+step_at=N``, ``+tx_ppm_step_b``, ``+client_ppm_step_b``
     - clock step of B in blocks after traffic starts, and the offsets after it
   * - ``+min_frames``, ``+min_after``, ``+min_cross``, ``+min_dry``,
       ``+latency_limit``
     - least intact frames per direction, least intact frames after a reset
       window, least frames crossing each kind of small sub-block, least
       paused packets per direction that end dry as expected, latency bound
       in rx cycles
   * - ``+countdown=N``
     - ``MODE.COUNTDOWN_LEN`` of the register load, 4 unless the case says
       otherwise
   * - ``+readback_in_traffic``
     - read the sets and the status registers back under traffic once the
       reset, THP change or link event of the case is over, and read
       ``LINK_STATUS`` once more after the drain
   * - ``+max_cycles=N``
     - watchdog in tx cycles of A
   * - ``+prbs_case``, ``+pattern_case``
     - run the payload PRBS case or the framer pattern case after link up
       instead of traffic
   * - ``+decoder_check``, ``+dec_windows=N``, ``+dec_failures``
     - compare the decoder counts and the link-quality figure of B with the
       model over N windows of one block, and allow failed codewords
   * - ``+regs_case``, ``+regs_a=KINDS``, ``+regs_b=KINDS``, ``+regs_csv=FILE``
     - run the register reset case instead of a link, with the domain resets of
       each end (``tx``, ``rx``, ``client``, ``sw``, comma-separated) and the
       table to read
   * - ``+ffe_shift=K``, ``+acq_threshold=N``
     - move the FFE along its delay line by K taps, write ``ACQ_THRESHOLD``
       (for isolating receive faults)

.. list-table:: Cases in ``dv/tb/top/cases.txt``
   :header-rows: 1

   * - Case
     - ``CW_PER_SB``
     - Channel
     - What it checks
   * - ``ideal_random``
     - 1
     - ideal, no noise
     - random lengths (64 to 1,522 bytes) and gaps in both directions, 3 % of
       frames sent with ``tx_er``, transmit clocks 100 ppm apart
   * - ``short_frames``
     - 1
     - 15 m, no noise
     - 64-byte frames with 125 MHz client clocks at -100 and +100 ppm
   * - ``b2b_short``
     - 1
     - 15 m, no noise
     - back-to-back 64 and 1,522-byte frames at the full rate of the shortened
       line
   * - ``ch15_clean``, ``ch15_snr``
     - 1
     - 15 m, no noise and 25.01 dB
     - random traffic both ways, counters read as zero
   * - ``ch50_clean``, ``ch50_snr``
     - 1
     - 50 m, no noise and 25.01 dB
     - random traffic both ways, counters read as zero
   * - ``hdr_crc_50m``
     - 1
     - 50 m, 25.01 dB
     - 16 blocks in Data with light traffic, ``HDR_FAIL`` reads 0
   * - ``straddle``
     - 1
     - 15 m, no noise
     - full-rate random traffic, at least 5 frames on each line crossing S1 and
       the block boundary, a PHS and an S2
   * - ``reset_tx``, ``reset_rx``, ``reset_client``, ``reset_mgmt``
     - 1
     - 15 m, no noise
     - one domain reset of B under traffic with accesses in the first cycle
       after it. After ``reset_rx`` the link returns without any MDIO write and
       the read-back matches what runs. During ``reset_client`` and
       ``partner_reset`` the GMII receive port of B must be idle from the fifth
       client edge of the reset
   * - ``reset_sw``
     - 1
     - 15 m, no noise
     - software reset of B under traffic
   * - ``client_cut_run``, ``client_cut_early``, ``client_cut_start``
     - 1
     - 15 m, no noise
     - a client reset of A inside a GMII frame of 1,400 to 1,500 bytes whose
       ``tx_en`` runs on across the reset, with traffic from B to A only. In
       ``client_cut_run`` the reset falls after byte 400, once the
       transmitter reads the frame, with a frame of B open at A's receive
       port, and rises 20 to 220 client cycles later. The frame must reach B
       marked bad and add 1 to ``STAT_TX_FRAMES`` and to ``TX_FRAME_CUT`` and
       nothing to ``FRAME_DROP`` or ``STAT_TX_DROPPED``.
       ``client_cut_early`` starts the frame on an idle line and drops the
       reset after byte 100, before the transmitter has begun the frame. The
       frame must never reach B and must add 1 to ``STAT_TX_FRAMES`` and to
       ``CLIENT_FRAME_CUT`` and nothing to ``TX_FRAME_CUT``, ``FRAME_DROP``
       or ``STAT_TX_DROPPED``. In ``client_cut_start`` the frame's first byte comes in the reset and must
       not be counted in ``STAT_TX_FRAMES``. In both ``STAT_RX_FRAMES`` must
       rise by the number of frame starts on A's receive port
   * - ``client_reset_held``, ``client_reset_random``,
       ``client_reset_random_400``
     - 1
     - ideal line
     - client resets of A with its client clock at 125 MHz and B idle, under
       frames of 46 to 160 bytes (up to 392 in ``client_reset_random_400``)
       with one gap in three of 1 to 7 bytes and the others of 30 to 89
       (300 to 600 in ``client_reset_held``). ``client_reset_held`` makes 32
       resets, each held 8 to 200 cycles after a long idle that brings the
       FIFO to its set point. Before each one a lead-in of frames with gaps of
       1 to 7 bytes raises the fill, because the adapter deletes no idle byte
       in such gaps. A frame of 154 bytes, F of 164 and G of 128 are then
       placed at client cycles -380, -219 and -54 of the fall. The fall is
       moved across the line period in eight steps of 143 tx cycles from 100
       before a pilot or header sub-block on A's DAC, and the lead-in grows
       from 200 to 350 client cycles in steps of 50, so some resets find F's
       start held in the transmitter. Each reset is counted exactly. A placed
       frame that never reached A's line adds 1 to ``FRAME_DROP`` and
       ``STAT_TX_DROPPED`` when it was written whole and 1 to
       ``CLIENT_FRAME_CUT`` when it was still being written, and one cut on
       the line adds 1 to ``TX_FRAME_CUT``. A full FIFO can cut a frame
       written whole without the line showing it, so such a frame may add its
       1 to ``CLIENT_FRAME_CUT`` instead, and the two counts must then sum to
       the frames lost. The writer may count a frame cut
       within 102 tx cycles of its start block as well. The lead-in frames
       must arrive intact, and the case reports the resets at which F was lost
       with no count. The random cases make eight resets at
       random times or in a pilot or header sub-block. Between resets the
       port is held and the counters are read, and every frame taken in the
       interval must reach B intact or count once on the counter that
       *Frame cuts and resets* in :doc:`pcs_tx` names. A frame cut by the
       flush within 102 tx cycles of its start block may also be counted by
       the writer, and such double counts are reported. The ``_s01`` to
       ``_s16`` cases of ``make test-long`` repeat both with other seeds.
       On the design before the transmitter counted a frame as read once its
       start is sent, ``client_reset_held`` lost F with no count at 3 of its
       32 resets (offsets 43, -100 and 758 tx cycles, lead-ins 200, 350 and
       350), and it passes on the delivered design.
       ``client_reset_random_400`` fails on both designs, and
       ``client_reset_random`` passes on both (see :doc:`known_issues`)
   * - ``reg_resets``
     - 1
     - none
     - every register of both ends after power-on, writes, two domain resets
       of each end and a management reset, against ``sw/qph_regs.csv`` (see
       Register reset values)
   * - ``link_down_relink``, ``link_down_mute``
     - 1
     - 15 m, no noise
     - the link of B goes down with a frame of 1,000 to 1,522 bytes open at
       its receive port, as ``MODE.FORCE_DATA`` of B is cleared (block timing
       stays) or as the line from A is muted for half a block. The frame must
       end with ``rx_er`` on its last byte within 10 µs of the write, or
       within 10 µs plus two data sub-blocks and three small sub-blocks of
       the mute (the time in which a silent codeword reaches the decoder),
       ``LINK_STATUS`` must read the link down, and the port must show no
       ``rx_dv`` or ``rx_er`` from the end of the frame until the write or
       the line is undone
   * - ``snr_drop``
     - 1
     - 15 m, no noise
     - the line from A to B drops to 21 dB, where the C model fails every
       codeword on 15 m (``qph_cli --profile 15m --cw-per-sb 1``), for 0.75
       block with Data forced, 8 client cycles after a frame of 1,500 to
       1,522 bytes starts at B's receive port. The frame must end with
       ``rx_er`` on its last byte within the limit of ``link_down_mute``, and
       the port must show no ``rx_dv`` or ``rx_er`` from the end of the frame
       until the SNR returns. Every codeword of the drop must count in
       ``CW_FAIL`` (within 4), the link must stay up, because no block fails
       in every codeword, exactly one frame must arrive marked bad, the
       statistics must equal the scoreboards' counts and at least 10 frames
       must arrive intact after the loss window
   * - ``snr_drop_relink``
     - 1
     - 15 m, 25.01 dB
     - the same drop with both ends started from reset by the startup
       machine, held until B relinks, at most 12 blocks. The relink must read
       cause 6 in ``LINK_MONITOR.CAUSE``, the frame and the port are checked
       as in ``snr_drop``, and once the SNR is back both ends must return to
       Data with the link up within 24 blocks, relink no more, and deliver at
       least 10 frames intact each way
   * - ``link_rx_tx_reset``
     - 1
     - 15 m, no noise
     - tx reset of A under traffic both ways with ``+rx_checks``. ``RX_UP``
       of A stays set, the link of A returns only after B's ``RX_UP`` has read
       clear and B's header has reported it, and every frame that B took is
       received at A or counted at B
   * - ``link_rx_blind_reset``
     - 1
     - 15 m, no noise
     - rx reset of A, then its tx reset a quarter block later while A has no
       block timing, with B slow to search again (``RELINK`` 0x0FFF). The checks of
       ``link_rx_tx_reset`` less the one on ``RX_UP`` of A, and the
       dropped-frame check of the reset cases at A
   * - ``link_rx_snr_drop``
     - 1
     - 15 m, no noise
     - with Data forced the line from A to B drops to 21 dB for 6 blocks under
       frames of 1,500 to 1,522 bytes. ``RX_UP`` of B falls on the
       failed-block run and the link of A within two blocks of it, frames of A
       are lost without a count only until A's link reads down, B's port is
       quiet until ``RX_UP`` of B returns, and both links return within 16
       blocks of the SNR
   * - ``link_rx_power_up``
     - 1
     - 15 m, 25.01 dB
     - both ends start on their own with traffic from the reset release. No
       ``LINK_UP`` rises before the partner's ``RX_UP``, and every frame taken
       before the link is up is counted at its sender
   * - ``link_rx_mgmt_reset``
     - 1
     - 15 m, no noise
     - ``reset_mgmt`` with ``+rx_checks``, so the frames of A, the partner of
       the reset end, are checked against A's counts as well
   * - ``link_rx_silence_2``, ``link_rx_silence_16``
     - 1
     - ideal, no noise
     - ``RELINK.S1_MISS`` 1, ``LINK_UP_RUN`` 2 and 16, frames of 46 to 300
       bytes with gaps of 12 to 31 bytes. The line from B to A falls silent
       in the middle of a block of B for 1.5 blocks, with the checks of
       ``+rx_return``
   * - ``link_rx_silence_keep_16``
     - 1
     - ideal, no noise
     - as ``link_rx_silence_16`` with B sending throughout and a silence of one
       block from 0.99 into a block of B
   * - ``link_rx_rx_reset_a``, ``link_rx_client_reset_a``
     - 1
     - ideal, no noise
     - the checks of ``+rx_return`` after an rx reset and a client reset of A
       under the same traffic, ``LINK_UP_RUN`` 2
   * - ``link_rx_silence_full_2``
     - 8
     - ideal, no noise
     - as ``link_rx_silence_2``, with the schedule of A 0.026 block behind that
       of B, so that A's first header after its receive path returns reaches
       B before B's next block start
   * - ``link_rx_silence_full_64``
     - 8
     - ideal, no noise
     - as ``link_rx_silence_keep_16`` with ``LINK_UP_RUN`` at its reset value
       64 and the silence from 0.998 into a block of B
   * - ``reset_tx_short``
     - 1
     - 15 m, no noise
     - tx reset of B under back-to-back 64-byte frames, so that whole frames
       sit in the client FIFO when it is flushed, with the dropped-frame
       check below
   * - ``er_pairs``
     - 1
     - 15 m, no noise
     - frames of 64 to 200 bytes in pairs: the first carries ``tx_er`` on its
       last byte, in its last 8 bytes or in its first 16 bytes, and the
       second follows 1 to 11 bytes behind it, so every start falls at every
       lane and often in the group of the error. The first must arrive marked
       bad and the second intact, both with their start. An error block can
       replace the tag and number of the first frame, so the scoreboard takes
       a marked frame that keeps its preamble and SFD, and has the length of
       the next frame sent with ``tx_er``, as that frame
   * - ``partner_reset``
     - 1
     - 15 m, no noise
     - all four resets of B together under traffic, sets loaded again
   * - ``thp_change_a``, ``thp_change_b``, ``thp_change_c``
     - 1
     - 15 m, no noise
     - THP change of A under traffic with B arming before the commit, inside
       the countdown, or one block after the switch
   * - ``thp_reset_tx``
     - 1
     - 15 m, no noise
     - tx reset of A inside its THP countdown, the switch is dropped
   * - ``reset_rx_a``
     - 1
     - 15 m, 25.01 dB
     - rx reset of A under traffic
   * - ``latency_full``
     - 8
     - 15 m, 25.01 dB
     - ADC-to-client latency below 3,250 rx cycles (10 µs)
   * - ``ppm_step``
     - 1
     - 15 m, 25.01 dB
     - clock step of B from -100 to +100 ppm under back-to-back frames with the
       client clocks at the line's byte rate, fill samples inside the depth of
       both buffers
   * - ``ppm_step_full``
     - 8
     - 15 m, 25.01 dB
     - clock step of B from -100 to +100 ppm under back-to-back frames, fill
       samples inside the depth of both buffers
   * - ``prbs_errors``
     - 1
     - ideal, no noise
     - payload PRBS both ways: no error and one block of payload bits checked
       per block, link quality 255, the DAC words decoded and checked against
       PRBS31 in the testbench, then 12 data symbols from A to B moved by 16
       symbol units in the channel, which must count exactly 54 errors at B
       (6 for a first coordinate and 3 for a second, see Payload test)
   * - ``framer_patterns``
     - 1
     - ideal, no noise
     - test patterns 4, 1, 3, 2 and 0 on A: zeros, S1 at the block start, the S1
       generator from its seed on every symbol, and the model comparison of
       the normal stream in patterns 2 and 0
   * - ``dec_stats_50m``
     - 1
     - 50 m, 25.01 dB
     - random traffic both ways and ``+decoder_check``: the rise of
       ``STAT_CW_CORRECTED`` and ``STAT_CW_FAIL`` of B over three windows of
       one block, and the figures of the blocks that began after link up,
       against the model (about 8 bits corrected a codeword)
   * - ``dec_fail_50m``
     - 1
     - 50 m, 23.8 dB
     - ``+decoder_check`` with ``+dec_failures`` and no traffic, four windows in
       which some codewords fail, so that the failure count and the weight
       of 32 in the figure are compared too

The full-size cases are in ``dv/tb/top_full/cases.txt``, marked
``suite=long``. They run under ``make test-long`` and are left out of ``make
test``, because each simulates two instances for several full blocks: ``latency_full``, ``throughput_15m``,
``throughput_50m``, ``ppm_step_full`` and ``ppm_step_full_a``.

.. list-table:: Timing tracking cases
   :header-rows: 1

   * - Case
     - ``CW_PER_SB``
     - Channel
     - What it checks
   * - ``top_full/track40_15m``, ``top_full/track40_50m``
     - 8
     - 15 m and 50 m, 25.01 dB
     - both ends from reset, transmit clocks 100 ppm apart, 40 blocks of
       random frames from link up, each block mean within 0.02 symbol of the
       reference and rms over the 40 blocks at most 0.02 at both receivers
   * - ``top_full/dd_bias_15m``, ``top/dd_bias_15m``
     - 8 and 1
     - 15 m, 25.01 dB
     - a decision-directed bias of 64 switched on at A's Data entry, and A's
       phase held over 6 blocks
   * - ``top_full/bad_pilot_15m``, ``top/bad_pilot_15m``
     - 8 and 1
     - 15 m, 25.01 dB
     - S2 6 of one block from B to A with echoes of opposite sign one symbol
       early and late under traffic, and at full size the block means held
       within 0.02 symbol
   * - ``top_full/apart_6_full``
     - 8
     - 15 m, 25.01 dB
     - B released 6 blocks after A, longer than the S1-only lock time

``make test`` keeps at least one shortened case of every kind, and in
variant B every kind that the client edge takes part in. The shortened cases
that repeat a kind on another channel, seed, instance, arming point or variant
are marked ``suite=long`` too: ``ch15_clean``, ``ch15_snr``, ``ch50_clean``,
``hdr_crc_50m``, ``reset_rx_a``, ``thp_change_a``, ``thp_change_c``,
``thp_reset_tx``, ``apart_8``, ``auto_partner_reset``, ``silence_b_to_a``,
``fallback_channel``, ``thp_exchange``, ``thp_exchange_mdio``,
``ppm_step_auto``, ``ppm_step_20_hi``, ``ppm_sweep``, ``link_down_mute`` and
``snr_drop_relink`` of ``top``, ``ideal_random``, ``short_frames``,
``reset_tx``, ``reset_rx_a``, ``link_down_mute``, ``thp_change_b``,
``apart_4``, ``fallback_snr``, ``prbs_errors``, ``framer_patterns`` and
``snr_drop_relink`` of ``top_axis``, and ``dec_stats_50m`` of
``top_mixed``. The README lists every top-level case with
the target that runs it.

The variant B cases in ``dv/tb/top_axis/cases.txt`` take the plusargs of the
variant A cases of the same name. The ``hold_*`` cases are run by the module
``tb_top_axis_hold`` in ``dv/tb/top_axis``, which is bound into ``tb_top``
and selected by ``+hold_case``. ``tb_top`` brings the link up and sends
warm-up traffic, and the module then holds that traffic, drives its own
packets and resets, reads the counters of A before and after each reset and
ends the run with the scoreboards and checkers of ``tb_top``. Whether a
packet's start left A is taken from the line checker, which decodes A's DAC
words, and after a tx reset from B, because the block in flight is lost. ``throughput_15m`` and ``throughput_50m`` of
``dv/tb/top_axis_full`` are marked ``suite=long``.

.. list-table:: Variant B cases
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Traffic and what it covers
   * - ``ideal_random``
     - random frames of 64 to 1,522 bytes on the ideal line, ``tuser`` on 3 % of
       the packets, clocks apart
   * - ``short_frames``
     - 64-byte frames at 125 MHz client clocks on 15 m
   * - ``small_packets``
     - packets of 6 to 72 bytes (single beats and partial last beats), sinks
       ready in 40 % of the cycles
   * - ``tuser_random``
     - ``tuser`` on 20 % of the packets both ways at 25.01 dB, beat gaps after
       30 % of the beats and sinks ready in 30 % of the cycles
   * - ``b2b_short``
     - back-to-back 64 and 1,522-byte packets at the shortened size
   * - ``dry_source``
     - random packets of 64 to 1,522 bytes both ways, ``tuser`` on 10 % of
       them, beat gaps after 30 % of the beats and a pause of 64 cycles in
       30 % of the packets. Every paused packet must arrive with ``tuser``
       and hold exactly the beats offered before the pause and then one byte
       0x00, without counting as an unexpected mark, and at least
       ``+min_dry`` (8) paused packets must end so in each direction. The
       dry ends and the bytes of paused packets are also checked in the
       statistics (see Client statistics)
   * - ``reset_tx``, ``reset_rx``, ``reset_rx_a``, ``reset_client``,
       ``reset_mgmt``, ``reset_sw``, ``partner_reset``
     - the resets of the variant A cases in the middle of a packet, with a beat
       offered in the first cycle after the reset ends
   * - ``reg_resets``
     - no traffic, the register reset case with the domain resets of the two
       ends swapped
   * - ``straddle``, ``thp_change_b``, ``ppm_step``, ``apart_4``,
       ``fallback_snr``, ``prbs_errors``, ``framer_patterns``
     - the variant A cases of the same name with the stream models
   * - ``throughput_15m``, ``throughput_50m``
     - the throughput target of variant A with beat gaps and backpressure
   * - ``link_down_relink``, ``link_down_mute``
     - as in variant A with ``m_axis_tready`` held high: the open packet must
       end with ``tlast`` and ``tuser`` within the limit and ``m_axis_tvalid``
       must stay low until the link is back
   * - ``snr_drop``, ``snr_drop_relink``
     - as in variant A with ``m_axis_tready`` held high: the open packet must
       end with ``tlast`` and ``tuser`` within the limit and
       ``m_axis_tvalid`` must stay low until the SNR returns
   * - ``link_rx_tx_reset``, ``link_rx_snr_drop``
     - the receive path cases of variant A, with ``m_axis_tready`` held high
       in the drop
   * - ``reset_tx_first``, ``reset_tx_last``
     - a tx reset of B in the client cycle after the first or the last beat
       of a packet is taken. ``s_axis_tready`` must be low at every client
       edge from the fourth after the fall of ``rst_tx_n`` to the second edge
       after its rise.
       At most one ``tx_packet_dry`` pulse may follow, within four client
       cycles of the fall, and after a last beat exactly one, because that
       beat cannot have left the adapter. The remaining beats of the packet
       must still be taken, the packet offered next must be taken whole, and
       no packet taken after the reset may arrive marked bad. A cut frame
       that arrived without its mark would fail the scoreboard as corrupted
   * - ``reset_tx_lead_30``, ``reset_tx_lead_mid``
     - a tx reset of B 30 ps before a rising client edge or in the middle of
       a client period, while a beat is offered and ``s_axis_tready`` is
       high. From the fall until 20 client cycles after the rise
       ``s_axis_tready`` must change only at rising client edges, and it must
       be low from the third edge after the fall. A fifth of the packets
       carry ``tuser``, and the scoreboard checks that the packets after the
       reset arrive in order, intact or marked, each with its own mark
   * - ``hold_client_whole``, ``hold_client_open``
     - client resets of A 40 to 100 words into a pilot or header sub-block,
       with B idle and no beat gaps at the source. A 64-byte packet is
       followed by a packet of 6 to 40 bytes taken whole, or by one of 1,000
       to 1,400 bytes still open at the reset. The case first finds the
       shortest lead from the first beat to the pause at which the start
       leaves A before the reset, and then resets 1 to 4 client cycles short
       of it, where the start waits in A. Every packet whose
       start never reaches the line must add exactly 1 to ``FRAME_DROP`` and
       ``STAT_TX_DROPPED`` when whole and to ``CLIENT_FRAME_CUT`` when open,
       a packet cut on the line exactly 1 to ``TX_FRAME_CUT``, and the
       64-byte packet must arrive intact
   * - ``hold_tx_whole``
     - the same search with client resets, then tx resets of A 8 to 17
       client cycles short of it, before the transmitter can have passed the
       start on. The whole packet must add exactly 1 to
       ``FRAME_DROP`` and ``STAT_TX_DROPPED`` and nothing to
       ``CLIENT_FRAME_CUT`` or ``TX_FRAME_CUT``
   * - ``hold_random``, ``hold_random_2``, ``hold_random_3``
     - 8 or 16 client resets of A per run at random points, half of them (80
       % in ``hold_random_3``) in a pilot or header sub-block, with short
       packets and open long ones around the pause. The counts are those of
       ``hold_client_whole``, except that a packet whose start reaches the
       line from 3 client cycles before the reset to 6 client and 260 tx
       cycles after it may be counted once more by the writer, and a packet
       whose last beat is less than 48 client cycles old at the reset may
       count as whole or as open

The ``hold_*`` cases were run on the design before the transmitter counted a
frame as read once its start is sent and on the design after it, with the
same seeds. Before, ``hold_client_whole`` lost the whole packet without a
count in two resets, both at a lead of 133 client cycles where the start
leaves A from 137 (``FRAME_DROP`` +0), and ``hold_client_open`` lost the open
packet in one, at 131 against 133 (``CLIENT_FRAME_CUT`` +0). Every other
reset counted as specified. After,
both pass, with 6 packets never sent and 1 cut on the line in each.
``hold_tx_whole`` passes on both designs, because at 8 to 17 client cycles
short of the lead the start word was still unread in the FIFO, so it checks
the count of a tx reset but not a held start (``pcs_tx/held_pause_tx`` and
the other ``pcs_tx`` tx reset cases do). With the tx resets 2 to 5 cycles
short of the lead, one to three of four lost the packet without a count on both
designs. A probe in a copy of the testbench showed the rate adapter inside
that packet at the reset, so its start had been passed on and the packet was
lost with the tx datapath before it reached the DAC, which the known issue
*Frames lost in the transmit datapath* describes.
``hold_random`` passes on both, because none of its eight resets hit a held
start. ``hold_random_2`` failed before in two resets that fell in a data
sub-block, where an open packet cut on the line added 1 to both
``TX_FRAME_CUT`` and ``CLIENT_FRAME_CUT``, and passes after, as does
``hold_random_3``, which was not run before. ``hold_random`` takes about 90 s,
the directed client cases 90 to 115 s, ``hold_tx_whole`` 140 to 220 s and the
two long seeds about 140 s each on one core.

The mixed pair has two cases. ``top_mixed/ideal_random`` takes the plusargs of
``ideal_random``: random frames of 64 to 1,522 bytes both ways on the ideal
line, 3 % of them sent with ``tx_er`` at A or ``tuser`` at B, transmit clocks
100 ppm apart, beat gaps at B's source and backpressure at its sink.
``top_mixed/dec_stats_50m``, marked ``suite=long``, sends the same kind of
traffic on 50 m at 25.01 dB and compares the decoder counts and the figure of
B, the AXI4-Stream end, with the model.

At the end of every case with one domain reset (``reset_tx``, ``reset_rx``,
``reset_client``, ``reset_mgmt`` and ``reset_sw`` of both variants,
``reset_rx_a`` of both, ``reset_tx_short``, ``thp_reset_tx``,
``reset_tx_first`` and ``reset_tx_last``), every frame that the reset end
took at its client port over the whole case and that never reached the
partner, intact or marked bad, is counted and compared with
``STAT_TX_DROPPED`` of the last statistics snapshot plus
``CLIENT_FRAME_CUT``. They may differ by at most two. This is tighter than
the bound of the specification for a tx reset (Resets), which allows more
frames lost with the tx datapath when the frames are short. These cases pass
with two at their reset times, and a case with short frames and a tx reset
late in a codeword could exceed it while meeting the specification. Frames
taken after the reset count too, because an end whose link is down discards
and counts the frames it takes, and its
link must not be up before the partner receives its schedule again. In
``reset_client`` a GMII frame that starts while the client reset is asserted,
or within four client cycles of its release, is left out, because no port
takes it. After ``reset_mgmt`` both counts start from the management reset,
while the link is still up. The scoreboard still accepts loss in the
direction into the reset end inside the loss window. A tx reset now leaves the
receive path of the reset end up, so the frames that the partner sent before
it learnt of the reset should arrive, but this check has not been tightened.

Results
~~~~~~~

Every top-level case was run under ``dv/run_tests.py``, which starts every
model from random initial state, on the joined design with six jobs on a shared
8-core machine, and all passed except ``thp_change_c``. The link controller was
then changed so that a failed codeword no longer takes a link that is up down,
and ``thp_change_a``, ``thp_change_b``, ``thp_change_c``, ``thp_reset_tx`` and
every reset case (``reset_tx``, ``reset_rx``, ``reset_rx_a``, ``reset_client``,
``reset_mgmt``, ``reset_sw``, ``partner_reset``) were run again and passed. The
other cases were not run again after that change, which acts only after a
codeword fails while the link is up.

Variant B and the statistics check were run under ``dv/run_tests.py`` with one
job each, on a shared 8-core machine. Every variant A case of ``make test`` was
run again with the statistics check and passed, and so did ``throughput_15m``
and ``throughput_50m``. Each of them read every statistic as expected, and in
the cases without a reset every statistic equalled the scoreboards' counts.

The table gives the results on the variant B branch, before the changes of
the startup machine were merged. On the merged design the variant B cases of
``make test`` were run again with six jobs: ``ideal_random``,
``short_frames``, ``small_packets``, ``b2b_short``, ``reset_rx``,
``reset_rx_a``, ``reset_mgmt`` and ``reset_tx`` pass, and ``tuser_random``,
``partner_reset``, ``reset_client`` and ``reset_sw`` fail (see
:doc:`known_issues`). The full-size cases were not run on the merged design.
On the merged design the variant A cases of ``make test`` that existed before
the startup cases were also run again and passed.

The power-up assertions of ``fallback_channel``, ``reset_client`` and
``reset_sw`` came from the client reset, which arrives on the fourth client
edge, while the testbench turned assertions on after four client periods.
The testbench now waits eight. With the client reset chains cleared at once at
power-up instead, and the stream ports of variant B held from the fall of
``rst_client_n_i``, every variant B case of ``make test`` was run with two
jobs. ``reset_client`` and ``partner_reset`` passed with the statistics in
range, ``reset_sw`` failed on a packet cut by the software reset, and
``tuser_random`` failed as before. The variant A cases ``reset_tx``,
``reset_rx``, ``reset_rx_a``, ``reset_client``, ``reset_mgmt`` and ``reset_sw``
passed, ``fallback_channel`` failed after the channel change, and
``partner_reset`` failed on a frame cut without ``rx_er``, because the
asynchronous clear also acts when every reset falls under traffic. That clear
was therefore taken out again. The top-level cases have not been run on the
design with the later testbench wait.

With the receive path and the link of the specification (Link up), where each
end sends only once the partner's header reports ``rx_up``, every case of
``make test`` of ``tb_top`` and ``tb_top_axis`` was run with two jobs (48
cases). 43 passed, ``top/reset_mgmt`` and ``top/bad_pilot_15m`` passed while
listed as known failures, ``top_axis/reset_mgmt`` still failed, now on a
statistic and without a lost packet, and ``top/reset_sw`` and
``top_axis/reset_sw`` failed on the line monitor (see :doc:`known_issues`).
The link now comes up one to two blocks later than before in the cases that
force Data, so their traffic and resets fall later in the block schedule.
Of the ``suite=long`` cases only those with resets were run: ``reset_rx_a``
of both variants and ``top/auto_partner_reset`` passed, and
``top/thp_reset_tx`` failed on the count of intact frames (see
:doc:`known_issues`).

Once the scenario steps had become class methods, every case of ``top`` and
``top_axis`` was run under ``dv/run_tests.py`` with four jobs. The 38 cases
that passed before passed, the five listed failures failed as before, and the
logs of ``top/b2b_short`` and ``top_axis/tuser_random`` equal those of the
models built from module tasks line for line. The cases added to ``top_axis``
and the two ``ppm_step`` cases pass. ``top_axis/apart_4`` and
``top_axis/fallback_snr`` failed at first on the check that ``tready`` stays
low until Data is forced, which an ``+auto`` case never does, and pass with
the check against the ``LINK_STATUS`` reads described under Variant B.

.. list-table:: Results of the variant B cases
   :header-rows: 1
   :widths: 25 15 60

   * - Case
     - Result
     - Figures
   * - ``throughput_15m``
     - pass
     - 887 and 828 frames at 0.986 and 0.990 Gb/s offered, all intact,
       latency 1,923 to 2,190 rx cycles, no dry end
   * - ``throughput_50m``
     - pass
     - 828 and 827 frames at 0.990 Gb/s offered each way, all intact,
       latency 1,921 to 2,187 rx cycles, no dry end
   * - ``ideal_random``
     - pass
     - 76 and 78 frames, the 3 sent with ``tuser`` delivered with ``tuser``
   * - ``short_frames``
     - pass
     - 373 and 375 frames at 0.543 and 0.546 Gb/s offered, all intact
   * - ``small_packets``
     - pass
     - 455 and 466 packets of 6 to 72 bytes, all intact
   * - ``tuser_random``
     - pass
     - 59 and 54 frames, the 13 and 7 sent with ``tuser`` delivered with
       ``tuser``, the rest intact at 25.01 dB
   * - ``b2b_short``
     - pass
     - 57 and 59 frames at 0.909 and 0.911 Gb/s offered, all intact
   * - ``reset_mgmt``
     - pass
     - one dry end at each end while the link was down, 25 and 28 frames
       intact after the loss window
   * - ``reset_rx``
     - pass
     - the link of B went down inside a packet, which ended dry (one
       ``STAT_TX_PACKET_DRY``), 31 and 27 frames intact after the window
   * - ``reset_rx_a``
     - pass
     - as ``reset_rx`` for A, with a dry end at A
   * - ``partner_reset``
     - pass
     - all resets of B in mid-packet, frames after the window intact (before
       the source pacing changed it failed as ``reset_client`` does)
   * - ``reset_client``
     - fail
     - ``a_s_valid_hold`` two client cycles into the client reset of B (see
       :doc:`known_issues`)
   * - ``reset_tx``, ``reset_sw``
     - fail
     - an assertion at power-up, 33 to 36 ns, before any traffic (see
       :doc:`known_issues`)

.. list-table:: Wall-clock times of the top-level cases
   :header-rows: 1

   * - Cases
     - Time each
   * - shortened-block cases of ``make test``
     - 77 to 177 s
   * - ``latency_full``, ``ppm_step_full``, ``ppm_step_full_a``
     - 189, 224 and 213 s
   * - ``throughput_15m``, ``throughput_50m``
     - 347 and 341 s

The client-edge cases were run one by one with the plusargs of their lines,
two at a time, on the design with the fixes of the receive PCS, the PCS
transmit encoder, the variant B transmit adapter and the flush count merged
in. Every case in the table passed there, and so did ``top/ideal_random``,
``top_axis/ideal_random`` and ``top_axis/tuser_random``. On the design without
those fixes, ``link_down_relink`` and ``link_down_mute`` failed in both
variants (the open frame did not end within half a block), ``er_pairs`` failed
on frames with ``tx_er`` behind their start that arrived marked bad but
without their preamble and SFD intact,
``reset_tx_first`` failed on a dry end 17.9 client cycles after the reset and
``reset_tx_last`` on a reset that gave no dry end. The dropped-frame check
passed there too: in ``top/reset_tx_short`` 5 frames were lost against 3
counted (4 with the flush count), which the limit of two allows, so no case
at this load tells the two designs apart. The other cases of ``make test``,
``thp_reset_tx`` among them, were not run on the new testbench.

.. list-table:: Results of the client-edge cases
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Figures
   * - ``top/link_down_relink``
     - frame ended with ``rx_er`` 1.382 µs after the write (limit 10 µs), no
       byte on the port until the write was undone
   * - ``top/link_down_mute``
     - frame ended with ``rx_er`` 7.626 µs after the mute (limit 19.034 µs)
   * - ``top_axis/link_down_relink``
     - packet ended with ``tlast`` and ``tuser`` 2.857 µs after the write
   * - ``top_axis/link_down_mute``
     - packet ended with ``tlast`` and ``tuser`` 7.025 µs after the mute
   * - ``top/er_pairs``
     - 199 and 201 frames, 100 and 101 of them with ``tx_er`` delivered
       marked bad with their start, the rest intact
   * - ``top_axis/reset_tx_first``
     - no dry end, the packet not delivered (A was relinking), the next
       packet taken whole
   * - ``top_axis/reset_tx_last``
     - one dry end 1.9 client cycles after the fall, the packet delivered
       marked bad, the next packet taken whole
   * - dropped-frame count
     - frames taken up to the end of the reset and lost against
       ``STAT_TX_DROPPED`` plus ``CLIENT_FRAME_CUT``: ``top/reset_tx`` 1 and 2,
       ``top/reset_client`` 1 and 1, ``top/reset_sw`` 2 and 2,
       ``top_axis/reset_tx`` 0 and 1, ``top_axis/reset_client`` 1 and 1,
       ``top_axis/reset_sw`` 0 and 0, ``top_axis/reset_tx_first`` 1 and 1,
       ``top_axis/reset_tx_last`` 0 and 2, ``top/reset_tx_short`` 5 and 4

Each new check was also run once with the quantity it measures made wrong
(the time to the end of the frame, its mark, the port after the end, the link
status, ``s_axis_tready``, the number of dry ends, the rest of the cut packet,
the mark of the next packet and the dropped-frame count), and each failed.

The dropped-frame check was later widened from the frames taken up to the
end of the reset to every frame taken over the case, and the SNR drop cases
were added. The changed and new cases were run under ``dv/run_tests.py``, one
job per case and two at a time on a shared 8-core machine, on the design of
commit aaee111. The cases in the table fail there on a fault of the design
and are listed in :doc:`known_issues`. ``reset_rx``, ``reset_rx_a`` and
``reset_client`` pass in both variants, with 65 frames taken and lost
against 66 counted (``top/reset_rx``), 71 against 72 (``top/reset_rx_a``)
and 1 against 1 (``top/reset_client``). Each case took 33 to 61 s of CPU
time, ``thp_reset_tx`` 79 s and the ``snr_drop_relink`` cases 82 and 84 s.
The 46 cases of ``make test`` in ``top`` and ``top_axis`` were then run
together with two jobs (1,464 s, 1,881 s of CPU time): 34 pass, and the 11
of them that the table names and ``top/ppm_step_20_mid`` fail as listed.

.. list-table:: Results of the widened dropped-frame check and the SNR drop
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Figures
   * - ``top/reset_tx``
     - 91 frames taken at B and never delivered, 90 of them after the reset,
       against 2 counted as dropped or cut
   * - ``top/reset_tx_short``
     - 939 against 4
   * - ``top/thp_reset_tx``
     - 94 taken at A against 2
   * - ``top_axis/reset_tx``, ``reset_tx_first``, ``reset_tx_last``
     - 99 against 1, 92 against 1, 92 against 2
   * - ``reset_sw``
     - 94 against 67 (``top``), 28 against 0 (``top_axis``). B's link is up
       0.23 ms before A's
   * - ``reset_mgmt``
     - 150 against 130 (``top``), 24 against 1 (``top_axis``). B's link is up
       0.16 ms before A's
   * - ``top/snr_drop``
     - 22 codewords failed in 0.75 block (21 sent), no failed header, the
       link stayed up, and the frame open at B stayed open with ``rx_dv`` in
       6,052 client cycles of the drop, and counted once as bad
   * - ``top_axis/snr_drop``
     - 21 codewords failed (21 sent), the packet stayed open with
       ``m_axis_tvalid`` in 756 client cycles of the drop
   * - ``snr_drop_relink``
     - no relink in 12 blocks of failed codewords in either variant, with
       timing lock and headers kept. In the variant B case B's equalizer
       error power rose from 240 to about 850 during the drop and stayed near
       490 after the SNR returned, with every codeword still failing

The power-on sequence of the link cases and of the register case is one task
of the steps class. With it, the logs of ``top/b2b_short``,
``top/reg_resets``, ``top_axis/b2b_short``, ``top_axis/reg_resets`` and
``top_mixed/ideal_random`` equal those of the models built before the change
line for line, apart from the command line and the source line of
``$finish``.

The test-mode cases were run under ``dv/run_tests.py`` as listed, with
``ideal_random`` and ``short_frames`` run again on the same model:

.. list-table:: Results of the test-mode cases
   :header-rows: 1

   * - Case
     - Result
     - Figures
   * - ``prbs_errors``
     - pass
     - 880,929 payload bits checked at each end, 0 errors on the clean channel,
       54 errors at B for the 12 injected symbols (54 expected), 970,169 PRBS
       bits decoded from each DAC stream without a mismatch, link quality 255
   * - ``framer_patterns``
     - pass
     - one block of zeros, one block of S1 only (32,144 words), one block of
       the S1 generator from its seed (found at output 54,279 after the
       restart), and the model comparison of patterns 2 and 0

.. list-table:: Measured figures
   :header-rows: 1

   * - Figure
     - Value
     - Case
   * - ADC-to-client latency, full size, A to B
     - 1,852 to 2,127 rx cycles, mean 1,999 (129 frames)
     - ``latency_full``
   * - ADC-to-client latency, full size, B to A
     - 1,885 to 2,132 rx cycles, mean 2,004 (126 frames)
     - ``latency_full``
   * - ADC-to-client latency, full size, back-to-back frames
     - 1,853 to 2,133 rx cycles, mean 1,998 and 2,004 (821 and 851 frames)
     - ``throughput_15m``
   * - ADC-to-client latency, ``CW_PER_SB`` = 1
     - 1,989 to 2,248 rx cycles
     - ``straddle``
   * - Back-to-back 64 and 1,522-byte frames for 8 blocks at 25.01 dB, 15 m
     - 821 and 851 frames sent at 0.990 and 0.988 Gb/s of frame bytes, all
       intact, none lost or marked
     - ``throughput_15m``
   * - Frames crossing S1 and the block boundary, a PHS, an S2 (line A, line B)
     - 8, 87, 80 and 8, 84, 85 of 112 and 107 frames
     - ``straddle``
   * - Transmit words compared bit for bit with the model
     - 2,240,000 per line (10 full blocks)
     - ``throughput_15m``
   * - Fill samples through a step from -100 to +100 ppm, back-to-back frames
     - client FIFO 20 to 24 of 32 entries, elastic buffer 39 to 41 of 64, no
       frame lost or marked (336 and 349, 328 and 321 frames)
     - ``ppm_step_full``, ``ppm_step_full_a``
   * - Set armed by B one block after A's switch
     - applied at B's next block start (FFE commit 2 live), 56 failed
       codewords at B between A's switch and that block
     - ``thp_change_c``
   * - Wall-clock time of one run on one core
     - 33 to 59 s for ``CW_PER_SB`` = 1 cases, 92 s for ``latency_full``,
       132 s for ``throughput_15m``
     -

The latency runs from the ADC sample that carries the main cursor of the
first symbol of a frame's start block to the client edge at which the monitor
samples the frame's first byte, so it includes one client cycle of sampling.
The specification's limit is 3,250 rx cycles (10 µs).

The decoder-count cases and the mixed pair were run under ``dv/run_tests.py``
on the design as it stands, and all passed, with 32 s (``dec_stats_50m``),
38 s (``dec_fail_50m``), 35 s (``top_mixed/ideal_random``) and 31 s
(``top_mixed/dec_stats_50m``) of CPU time. The ``top_mixed`` model adds one
Verilator build to ``make test``.

.. list-table:: Decoder counts and link quality of B against the model
   :header-rows: 1

   * - Case
     - Rise of ``STAT_CW_CORRECTED`` per window
     - Rise of ``STAT_CW_FAIL``
     - Figures compared
   * - ``top/dec_stats_50m``
     - 226, 226, 221, equal to the model, every window exact
     - 0, 0, 0
     - 5 (241, 242), equal to the model
   * - ``top/dec_fail_50m``
     - 525, 557, 528, 500, equal to the model, every window exact
     - 0, 0, 1, 3
     - 7 (218 to 222), equal to the model

``top_mixed/ideal_random`` delivered 78 frames from A to B and 73 from B to A,
4 and 3 of them marked as they were sent, and every statistic of both ends equalled
the port records and the scoreboards. ``top_mixed/dec_stats_50m`` passed with
rises of 220, 223 and 221 corrected bits and no failed codeword, and five
figures (241 and 242), all equal to the model. Each comparison was also run once on a
copy of the testbench with a fault in the expected values, and each failed
there: the model's count raised by one in one codeword of 50 (one window of
``STAT_CW_CORRECTED``), the failure flag set in one codeword of 50 (both
counts and two figures), the figure computed with ``E / 15`` (four figures),
and in the mixed pair a source at B that never sets ``tuser`` (two frames
unmarked at A and ``STAT_TX_BAD_FRAMES`` of B against the scoreboard).

The timing cases were run with ``dv/run_tests.py``, one or two jobs on a
shared 8-core machine, first on the loop before the change (before the
decision-directed offset, ``TIM_PILOT_CLIP`` and ``TIM_DD_BIAS``), then on the
changed loop as merged from main at e6a63c0. The tables give the results and
the CPU time of each case.

.. list-table:: Timing cases on the changed loop
   :header-rows: 1
   :widths: 25 10 10 55

   * - Case
     - Result
     - CPU (s)
     - Figures
   * - ``top_full/track40_15m``
     - pass
     - 579
     - link up at 17.34 and 18.31 blocks, then 40 blocks with every block
       mean within 0.0025 symbol at A and 0.0030 at B, rms 0.0041 symbol at
       both, 4,076 and 4,101 frames intact, no relink after link up (B
       relinked once on the way, cause 2)
   * - ``top_full/track40_50m``
     - pass
     - 450
     - 40 blocks with every block mean within 0.0019 symbol at both ends,
       rms 0.0035 symbol at both, 4,058 and 4,068 frames intact, no relink
       after link up (B relinked once on the way, cause 2)
   * - ``top_full/dd_bias_15m``
     - pass
     - 138
     - block means of A within 0.0095 symbol over the 6 blocks from the
       write, rms 0.0065, last block mean 0.0009 symbol from the first.
       ``TIM_DD_OFFSET`` of A goes from 0 to -80
   * - ``top/dd_bias_15m``
     - pass
     - 30
     - block means within 0.0074 symbol, rms 0.0057, moved 0.0005 symbol.
       ``TIM_DD_OFFSET`` goes from 0 to -48
   * - ``top_full/bad_pilot_15m``
     - fail
     - 190
     - timing lock kept (150 reads at most 9,984 transmit cycles apart), no
       relink, block means within 0.014 symbol, but A fails 3 codewords after
       the bad pilot, 2 frames from B to A lost and 3 marked
   * - ``top/bad_pilot_15m``
     - fail
     - 38
     - timing lock kept, no relink, but 1 frame from B to A lost and 1 marked
       after the bad pilot
   * - ``top_full/apart_6_full``
     - pass
     - 167
     - both in Data at 8.99 and 10.0 blocks of B's release, link up within
       14.35 blocks of it, no relink

.. list-table:: Timing cases on the loop before the change
   :header-rows: 1
   :widths: 25 10 10 55

   * - Case
     - Result
     - CPU (s)
     - Figures
   * - ``top_full/track40_15m``
     - fail
     - 295
     - link up at 18.31 blocks, then a block mean of -0.052 symbol at A and
       +0.041 at B in the first block, frames from A to B lost and marked. The
       case then ended its measurement at the first block past 0.02 symbol
   * - ``top_full/track40_50m``
     - pass
     - 716
     - 40 blocks, block means up to 0.016 symbol at A and 0.005 at B, rms
       0.0117 and 0.0029 symbol, 4,059 and 4,069 frames intact, no relink
       after link up (B relinked once on the way, cause 2)
   * - ``top_full/dd_bias_15m``
     - fail
     - 192
     - ``TIM_DD_BIAS`` reads 0 after the write, A's block means 0.0218 and
       0.0235 symbol in blocks 2 and 6 against 0.02, rms 0.0171, last block
       mean 0.0041 symbol from the first
   * - ``top/dd_bias_15m``
     - fail
     - 37
     - ``TIM_DD_BIAS`` reads 0 after the write. A's block means stay within
       0.014 symbol and move 0.0008 symbol
   * - ``top_full/bad_pilot_15m``
     - fail
     - 248
     - burst on S2 6 of block 16 from B to A, the words under it checked.
       A's lock falls, A relinks (cause 1) and both links drop. A's phase was
       0.18 symbol from the reference before the burst
   * - ``top/bad_pilot_15m``
     - fail
     - 47
     - A's lock falls at the burst, A relinks (cause 1) and B on the partner
       reset, frames lost both ways
   * - ``top_full/apart_6_full``
     - pass
     - 243
     - B released 6 blocks after A. Both in Data at 8.99 and 9.02 blocks of B's
       release, link up at 13.30 and 13.33 blocks, no relink

After main was merged again at 1ce271f, with the changed frame accounting
of the testbench and no change of the design, ``top/dd_bias_15m``,
``top/bad_pilot_15m``, ``top_full/dd_bias_15m`` and
``top_full/bad_pilot_15m`` were run once more with the same results. The
other timing cases were not run on that merge.

The receive path cases were run with ``dv/run_tests.py``, one or two jobs on
a shared 8-core machine, on the design before the receive path (082d4b9, with
the changed testbench) and on the design with it (f8ce638, merged with the
testbench). The table gives the CPU time of the runs with the receive path.

.. list-table:: Receive path cases
   :header-rows: 1
   :widths: 25 10 10 10 45

   * - Case
     - Before
     - With
     - CPU (s)
     - Figures with the receive path
   * - ``top/link_rx_tx_reset``
     - fail
     - pass
     - 31
     - ``RX_UP`` of A set in 31 of 31 reads until B left Data, ``RX_UP`` of
       B read clear 0.13 blocks after the reset, 119 frames of B lost and 119
       counted as dropped
   * - ``top/link_rx_blind_reset``
     - fail
     - pass
     - 47
     - the link of B read down 0.26 blocks after the rx reset of A, 4 frames
       of B lost before it and every later one counted, 250 frames of A lost
       against 251 counted
   * - ``top/link_rx_snr_drop``
     - fail
     - pass
     - 35
     - ``RX_UP`` of B fell 1.98 to 2.21 blocks after the drop, the link of A
       1.78 to 2.26 blocks after that, 29 frames of A lost before its link
       read down and every later one counted, ``RX_UP`` back 2.41 blocks
       after the SNR, no byte at B's port in between
   * - ``top/link_rx_power_up``
     - fail
     - pass
     - 30
     - every frame taken before the link was up counted at its sender
   * - ``top/link_rx_mgmt_reset``
     - fail
     - pass
     - 44
     - the link of A read down 0.40 blocks after the reset, 8 frames of A lost
       before it and every later one counted
   * - ``top_axis/link_rx_tx_reset``
     - fail
     - pass
     - 38
     - as in variant A
   * - ``top_axis/link_rx_snr_drop``
     - fail
     - pass
     - 38
     - as in variant A

The clear report was later required to follow the end of the tx reset, as the
specification now words it. The seven cases were run again on the same design
and passed, and were not run on the design before it after that change. On the same design
the ``make test`` cases of ``top`` and ``top_axis`` passed except
``top/reset_sw``, ``top_axis/reset_sw`` and ``top_axis/reset_mgmt`` (see
:doc:`known_issues`), and of
the ``suite=long`` cases ``auto_partner_reset`` passed and ``thp_reset_tx``
failed (it passes on the design before the receive path).

The three failures of ``make test`` and ``thp_reset_tx`` were faults of the
testbench, which were then corrected:

* ``reset_sw`` (both variants). B's software reset fell 0.9 µs after one of
  its block starts, and the line checker locked to the S1 of the block that
  the reset cut. It now holds each block for the next S1 while a restart is
  allowed and takes the first S1 after the restart as the block start (see
  Resets under traffic). With a data symbol written by hand into the first
  block after B's restart, ``top/reset_sw`` failed on that block carrying
  data without a header, as it must.
* ``top_axis/reset_sw``. A's transmit adapter cut a frame after four
  preamble bytes when its link went down. The register map counts every
  cycle with ``tx_en``, and the adapter ends a frame in its preamble too, so
  a cut by line ready may now count from 2 bytes.
* ``top_axis/reset_mgmt``. B's link went down just after the management
  reset ended, and 0.08 µs after the end B's adapter cut the frame then on
  its byte path, which was that of the packet taken during the reset. The
  testbench had charged the cut to the open packet, which instead waited in
  the adapter and reached A whole after the link returned. A run that
  printed the records showed B's ``STAT_TX_BYTES`` of 35,552 to be the
  34,446 bytes of the later packets, the 1,099 bytes of the open packet and
  7 bytes of the cut frame after the clear, which is what the register map
  defines.
* ``thp_reset_tx``. The link returns about 10 blocks after A's tx reset,
  so the case now carries 22 blocks of traffic instead of 18. It passed with
  146 frames from B to A intact (at least 100) in 59 s of CPU time.

After these changes every case of ``make test`` of ``tb_top`` and
``tb_top_axis`` was run with two jobs (55 cases, 1,676 s of CPU time), and
all passed. ``top/bad_pilot_15m`` passed while listed as a known failure, as
it did before. ``top/reset_sw``, ``top_axis/reset_sw`` and
``top_axis/reset_mgmt`` took 30, 30 and 39 s of CPU time. The one case of
``top_mixed`` passed too. Of the ``suite=long`` cases only ``thp_reset_tx``
was run, and ``top_full`` and ``top_axis_full`` were not run.

A full-size block of two instances takes 10 to 13 s of CPU time, so a
``track40`` case that passes takes about 60 blocks and 580 to 720 s. The
``top_full`` timeouts allow about three times the wall-clock time that the
runs above took.

Formal proofs
-------------

``make formal`` runs SymbiYosys on the proof harnesses in ``dv/formal``, one
``.sby`` file per unit with a task per property group, two proofs at a time.
It prints the name, kind, result and run time of each proof as it ends and
fails if a proof fails, leaves a cover unreached, stops with an error or runs
past 240 s. The harnesses instantiate the RTL unchanged and read it with
``SYNTHESIS`` defined, so the concurrent assertions of the RTL are left out.
Each property is written again as a concurrent assertion in a bind file beside
the harnesses (``qph_async_fifo_sva``, ``qph_cdc_handshake_sva``,
``qph_msd2_client_sva``, ``qph_bch_dec_sva`` and ``qph_link_fsm_sva``). The
testbenches ``common``, ``msd2``, ``bch_dec`` and ``link`` compile them in, so
they run in ``make test`` on every instance of the unit in those models. The
THP property is the RTL's own ``a_unit_scale``.

The two crossings are proved in the multiclock mode of SymbiYosys. Each clock
toggles at any step of a global clock, so the two run at any ratio and either
may stop. A reset falls at any step and rises only at a step where its own
clock does not rise, as ``qph_reset_sync`` releases it. Metastability is not
modelled, so a synchronizer never takes the extra cycle, and the bounds taken
from the unit documents still allow ``STAGES + 1`` cycles. A clock edge takes
two steps of the global clock, and the reset rendezvous about 30.

The data properties use tracked data. A word is picked at random as it is
written, the harness counts the words ahead of it, and the word must be read
with its value exactly when those have been read. For the elastic buffer
reader two byte values mark two frame bytes, each taken once, the first ahead
of the second. The reader never looks at the data of a byte, so the two marks
stand for any two bytes and every other byte can be zero.

The proofs by induction carry invariants that are proved with the
properties. For the FIFO without resets these say that both links stay up,
each pointer and its Gray code agree, the copies of a pointer in the other
domain lag it in order, the writer's view of the fill is at most ``DEPTH`` and
the picked word sits in the entry where the reader will find it. For the
elastic buffer reader they say that a marked byte waits in the window at most
once, only after it was taken and before it was sent, the first ahead of the
second.

The release pointer of the FIFO is proved with a reader that holds one read
word until it releases it, as the PCS adapter does. The harness counts the
words written and released in each session, restarting each count where its
side clears its pointers, and samples the release count at every write edge.
With both sides held up the count on ``wr_unreleased_o`` must then lie between
the words written less the releases sampled ``STAGES`` edges back and the
words written less those sampled ``STAGES + 1`` edges back, which is the delay
that :doc:`common` gives. The induction adds to the invariants of the FIFO
that the read and release pointers are sampled together on the write side
and differ by the word the reader holds. With resets, pdr proves only the
start of a session.
A release of the new session needs a write, a read and two crossings, so for
its first ``STAGES`` write cycles the count must equal the words written in
it, and a release of the session before would show there.

The adapter harness defines a frame start from the bytes read from the FIFO,
as a byte with ``en`` set after a byte with ``en`` clear, the stream beginning
after a byte with ``en`` clear at each flush or reset. It counts the starts of
each word read and the starts among the bytes the adapter sends on. A start
sent into a group that is still being assembled is on no port, so the bytes
sent are taken from the adapter's internal ``emit`` and ``emit_byte``. The
invariants of the induction say that the word held is pending exactly until
it is released, that its starts not yet passed are the ones owed, and that
the byte before the hold position has ``en`` set while the rest of a cut
frame is discarded and otherwise matches the frame flag when the head has
``en`` set. pdr closed the same properties only with the gap and budget
counters cut free, in 72 s to over 240 s depending on the load.

The decoder's slots are proved by induction over three cycles. The syndromes,
the key equation, the root search results and the buffer contents are cut to
free values, which leaves the stage control of the decoder as built. The
harness ages the two newest codewords from their last input point and states,
from the pipeline table of :doc:`bch_dec`, which stage holds a codeword of
each age. Those invariants are proved with the properties.

.. list-table:: Proofs of ``make formal``
   :header-rows: 1
   :widths: 26 13 14 7 40

   * - Property
     - Unit
     - Kind and depth
     - Time (s)
     - Leaves out
   * - Every word read once, in order and unchanged, none written while full
       or read while empty
     - ``qph_async_fifo`` (``DEPTH`` 4, ``WIDTH`` 2, ``STAGES`` 2)
     - bmc, 60 steps from reset (``async_fifo_data``)
     - 12
     - Depth. The rendezvous takes about 30 of the 60 steps, and the cover
       reaches a word read behind two others at step 53 but no full FIFO.
       pdr did not close within 5 minutes.
   * - The same
     - ``qph_async_fifo`` (as above)
     - bmc, 20 steps from the state right after the rendezvous, with both
       sides up and empty (``async_fifo_up``)
     - 4
     - Depth. The cover reaches a read from a full FIFO at step 15, but no
       pointer wrap (step 43) and no read after a flush.
   * - The same
     - ``qph_async_fifo`` (as above)
     - prove, induction over 4 steps from the state right after the
       rendezvous (``async_fifo_steady``)
     - 1
     - Resets after the start
   * - No word taken in reset, and none from the ``STAGES + 1``-th edge after
       the other side's reset fell
     - ``qph_async_fifo`` (as above)
     - prove, pdr (``async_fifo_resets``)
     - 1
     - Metastability
   * - With ``RELEASE`` 1, ``wr_unreleased_o`` is at least ``wr_fill_o``
       and at most ``DEPTH`` + 2, shows a release ``STAGES`` to
       ``STAGES + 1`` write cycles after it is sampled, starts from 0 and
       rises by one at most, only after a write
     - ``qph_async_fifo`` (``DEPTH`` 4, ``WIDTH`` 1, ``STAGES`` 2,
       ``RELEASE`` 1)
     - prove, induction over 4 steps from the state right after the
       rendezvous (``async_fifo_release_steady``)
     - 2
     - Resets after the start. The cover reaches a count of ``DEPTH`` + 1
       at step 21.
   * - The count is 0 when the write side comes up and equals the words
       written for the first ``STAGES`` write cycles, so no release made
       before a flush is counted after it
     - ``qph_async_fifo`` (as above)
     - prove, pdr, from reset with resets at any step
       (``async_fifo_release_start``)
     - 23
     - The bounds and steps of the row above after a reset. pdr did not
       close them within 2.5 minutes, and bmc from the state after the
       rendezvous took 100 s for 40 steps, too few for a second rendezvous.
   * - A word is released only once every frame start in it has been sent
       into the group being assembled, at the next read at the latest unless
       a flush comes first, never without a word read and not yet released,
       and every start sent is a start read
     - ``qph_pcs_tx_adapter`` (as built)
     - prove, induction over 4 cycles (``pcs_tx_adapter_prove``)
     - 1
     - Nothing of the adapter. The FIFO port is free apart from no word
       offered in reset or with a flush and a flush of one cycle. The cover
       reaches
       a flush with a start held back at step 3, a release in the cycle of
       the next read with its start sent at step 10 and the release of a
       word with two starts at step 18.
   * - One load for every transfer, no transfer while one is in flight, the
       word loaded is the word sent and the port shows it, and once the
       source has seen a reset it stays busy until it has sent its word again
       and the destination has loaded it
     - ``qph_cdc_handshake`` (``WIDTH`` 2, ``AUTO_SEND`` 1, ``STAGES`` 2)
     - prove, pdr (``cdc_handshake_prove``)
     - 8
     - Metastability, ``AUTO_SEND`` 0
   * - Frame data only from entries taken, each byte once and in order, and
       no frame data from an empty window
     - ``qph_msd2_client`` (as built)
     - prove, induction over 3 cycles (``msd2_client_prove``)
     - 5
     - The buffer itself, whose read port is free here: valid, fill, flush
       and the entries are inputs. The cover reaches both marked bytes sent
       at step 6 and frame data again after an empty window inside a frame
       at step 12.
   * - No slot written while its codeword waits, output only from a waiting
       slot, and every codeword's first point out within 700 cycles of its
       last input point
     - ``qph_bch_dec`` (as built)
     - prove, induction over 3 cycles (``bch_dec_prove``)
     - 3
     - The datapath (syndromes, key equation, root search results and buffer
       contents are free values)
   * - The DAC word at unit data scale is the loop output of its symbol,
       which its 9 bits keep inside the modulo range [-16, 16)
     - ``qph_thp`` (16 taps, as built)
     - prove, pdr (``thp_prove``)
     - 4
     - Data scales other than unit. The congruence of the loop output with
       the exact feedback sum modulo 32 is checked in simulation only
       (``a_loop_exact``, ``a_chain_exact``).
   * - Only the steps of the state table, at most one a cycle, S1-only only
       after a relink or a restart, Data only from Offer under automatic
       start, and with ``AUTO_START`` clear Data only while forced and block
       timing is present
     - ``qph_link_fsm`` (as built)
     - prove, pdr (``link_fsm_prove``)
     - 1
     - Nothing. The inputs are free, including combinations that the rest
       of ``qph_link`` never makes.

Every group also has a cover task (``<unit>_cover``, ``async_fifo_data_cover``,
``async_fifo_up_cover``, ``async_fifo_steady_cover`` and
``async_fifo_release_steady_cover``) that must reach the events named above, so that
no proof passes because its assumptions leave nothing to check. The two pdr
proofs of the FIFO with resets (``async_fifo_resets`` and
``async_fifo_release_start``) assume nothing beyond the clock and reset model
and have no cover task. Before the release proofs, the whole of
``make formal`` took 32 s on two jobs of a shared machine. With them it runs 22 proofs and covers, which
took 126 s on one job of a loaded machine, 32 s of it in the five new ones.
Each proof was also run on a copy of the RTL with a one-line fault in the
unit (a word sampled out of turn, a full or empty flag stuck low, a skipped
guard of the state table, a skipped byte position, the loop output one symbol
late, a slot advanced at the first point) and did not pass. The release
proofs were run in the same way on a release pointer left uncleared, stepped
by two, read through two more synchronizer stages, or replaced by the read
pointer or the fill, and on an adapter that releases with a start unsent in
the word or at its head, releases again after a release or not at the read
of the next word, or keeps the lane 0 start state across a flush or ignores
it. None passed.

The properties of the startup machine are written against the state table
and read the machine only through its ports. They rest on four things that a
change to the relink causes or to the link-down conditions could touch:
every relink increments ``relink_count_o`` in the cycle the state changes, a
relink leads to S1-only or, from Offer and Data, to Train, a load increments
``load_seq_o`` in the cycle Offer moves to Data, and the guards of the three
forward steps are the inputs named in the specification (``locked_i``;
``converged``, ``offer_valid``, ``timing_lock_i`` in this cycle and the one
before, and ``hdr_good_i``). A new cause that moves the state without counting
a relink, or a link-down condition that changes the state, breaks the first
two.

Every relink trigger is a free input of the harness, the failed-block run
(``blocks_failed_i``, cause 6) included, so a relink on any of them is
covered by the first two. The hold after an abandoned fallback offer keeps
the state at Data and needs no property of its own. With ``AUTO_START``
clear the state must be Data exactly when ``MODE.FORCE_DATA`` was set and
``locked_i`` was high in the cycle before, and S1-only otherwise. The proof
fails, as it should, on a copy of the machine that forces Data without block
timing and on one that relinks on failed blocks without counting the relink.
``dd_enable_o`` is not part of the proof, and of ``dd_hold_o`` the proof
shows only that it is asserted with ``dd_enable_o`` and in Data. The ``link``
testbench checks both against its own model of the state, the equalizer mode,
the fallback and the failed codewords.

Cover points
------------

The cover points of the test plan are immediate ``cover`` statements in
``dv/coverage/qph_cover.sv``. The file binds a small module into each unit
that it observes and reads design signals only, so it leaves the testbenches
and the RTL as they are. With ``COVERAGE=1`` every model of ``make test`` is
built with it and with ``--coverage-user``, so each case records which points
it hits, and ``make coverage`` checks the table below against the data of
every case. A point that no case hits fails, a point in the file that the
table does not name fails too, and so does a case in the last column that
does not hit its point. A name with ``*`` stands for every point that matches
it.

Each module samples its points in one ``always`` block on the clock of the
signals, out of reset, so a point is hit when its condition holds at a clock
edge, as for a cover property. The few points that span cycles (the stream
covers of variant B and the first edge after a reset) keep the earlier cycles
in flops of the cover module. Cover properties were used first, but
Verilator queries the assertion controls twice per property and clock and
keeps a sampled copy of every signal that a property reads, which made
``top/b2b_short`` 28 % slower (see *Run time*). The statements of one block
share a single query.

Verilator keeps one counter per cover statement over every instance, so a
statement in a generate loop counts every iteration together, and a module
bound into two places counts both. Lane covers are therefore written out one
per lane, and the client FIFO and the elastic buffer have one module each.

.. list-table:: Cover points of the test plan
   :header-rows: 1
   :widths: 32 44 24

   * - Cover point
     - Condition
     - Case
   * - ``cov_state_s1_only``
     - startup machine in S1-only with automatic start
     - ``top/apart_4``
   * - ``cov_state_train``
     - startup machine in Train
     - ``top/apart_4``
   * - ``cov_state_offer``
     - startup machine in Offer
     - ``top/apart_4``
   * - ``cov_state_data``
     - startup machine in Data with the link up
     - ``top/apart_4``
   * - ``cov_fallback_train``
     - fallback retraining in Data
     - ``top/fallback_snr``
   * - ``cov_fallback_offer``
     - fallback offering in Data
     - ``top/fallback_snr``
   * - ``cov_relink_timing``
     - relink on cause 1, timing lock lost
     - ``link/relink``
   * - ``cov_relink_s1``
     - relink on cause 2, S1 lost
     - ``link/relink``
   * - ``cov_relink_header``
     - relink on cause 3, headers lost
     - ``link/relink``
   * - ``cov_relink_partner``
     - relink on cause 4, partner reset
     - ``link/partner``
   * - ``cov_relink_timeout``
     - relink on cause 5, state timeout
     - ``link/timeout``
   * - ``cov_relink_fail_blocks``
     - relink on cause 6, a run of blocks in which every codeword fails
     - ``link/fail_run``, and ``top/snr_drop_relink`` under ``make test-long``
   * - ``cov_partner_reset_in_data``
     - partner reset seen in Data
     - ``link/partner``
   * - ``cov_bch_28_corrected``
     - codeword with exactly 28 errors corrected
     - ``bch_dec/full_rate_t28``
   * - ``cov_bch_fail_degree``
     - codeword failed on a locator of degree above 28
     - ``top/ch50_snr``
   * - ``cov_bch_fail_roots``
     - codeword failed on a locator whose roots are not all found, hit by
       29 errors and by errors in shortened positions
     - ``bch_dec/errors_29``, ``bch_dec/shortened_roots``
   * - ``cov_block_data``
     - data block decoded
     - ``top/b2b_short``
   * - ``cov_block_idle``
     - idle block decoded
     - ``top/b2b_short``
   * - ``cov_block_start_*``
     - start block in each lane (eight points)
     - ``msd2/random``
   * - ``cov_block_term_*``
     - terminate block in each lane (eight points)
     - ``msd2/random``
   * - ``cov_block_bad_term``
     - terminate block marked bad
     - ``top/ideal_random``
   * - ``cov_block_error``
     - block with a bad type byte or from a failed codeword
     - ``top/prbs_errors``
   * - ``cov_block_lost``
     - block lost with the link down
     - ``top/b2b_short``
   * - ``cov_straddle_s1``
     - frame open across S1 and the block boundary
     - ``top/straddle``
   * - ``cov_straddle_phs``
     - frame open across a header sub-block
     - ``top/straddle``
   * - ``cov_straddle_s2``
     - frame open across a pilot sub-block
     - ``top/straddle``
   * - ``cov_client_fifo_full``
     - client FIFO full with a write offered
     - ``pcs_tx/overflow``
   * - ``cov_client_fifo_empty``
     - client FIFO empty while its reader wants a word in a running stream,
       with a client clock 5 % slow
     - ``pcs_tx/dry``
   * - ``cov_ebuf_full``
     - elastic buffer full with a write offered, with a client clock 5 % slow
     - ``msd2/overflow``
   * - ``cov_ebuf_empty``
     - elastic buffer empty with a read offered
     - ``msd2/underflow``
   * - ``cov_reset_tx_alone``
     - tx reset alone with a frame on the client port
     - ``top/reset_tx``
   * - ``cov_reset_rx_alone``
     - rx reset alone with a frame on the client port
     - ``top/reset_rx``
   * - ``cov_reset_client_alone``
     - client reset alone with a frame on the client port
     - ``top/reset_client``
   * - ``cov_reset_mgmt_alone``
     - management reset alone with a frame on the client port
     - ``top/reset_mgmt``
   * - ``cov_reset_all``
     - every reset of one end under traffic (partner reset)
     - ``top/partner_reset``
   * - ``cov_reset_tx_first``
     - frame byte on the first client edge after a tx reset
     - ``top/reset_tx``
   * - ``cov_reset_rx_first``
     - frame byte on the first client edge after an rx reset
     - ``top/reset_rx``
   * - ``cov_reset_client_first``
     - frame byte on the first client edge after a client reset
     - ``top/reset_client``
   * - ``cov_reset_mgmt_first``
     - frame byte on the first client edge after a management reset
     - ``top/reset_mgmt``
   * - ``cov_thp_change_in_traffic``
     - THP taps switched with the link up and a frame on the port
     - ``top/thp_change_b``
   * - ``cov_clock_step_in_traffic``
     - transmit clock of B steps while both ends send
     - ``top/ppm_step``
   * - ``cov_axis_tx_stall``
     - ``s_axis`` beat offered while ``tready`` is low
     - ``top_axis/reset_client``
   * - ``cov_axis_tx_line_stop``
     - ``s_axis`` beat offered while the line refuses data
     - ``top_axis/link_down_relink``
   * - ``cov_axis_tx_source_gap``
     - source leaves ``tvalid`` low for a cycle inside a packet
     - ``top_axis/reset_client``
   * - ``cov_axis_tx_dry``
     - transmit adapter runs dry in a packet
     - ``top_axis/link_down_relink``
   * - ``cov_axis_rx_stall``
     - ``m_axis`` beat held by ``tready`` low, then taken
     - ``top_axis/reset_client``
   * - ``cov_axis_rx_stall_last``
     - last beat of a packet held by ``tready`` low
     - ``top_axis/reset_client``
   * - ``cov_axis_rx_long_stall``
     - ``m_axis`` beat held for 64 cycles
     - ``axis/backpressure``
   * - ``cov_axis_rx_cut``
     - receive packet cut under backpressure
     - ``axis/backpressure``
   * - ``cov_axis_rx_drop``
     - receive packet dropped under backpressure
     - ``axis/backpressure``

Both buffers take every byte of the client stream, idle bytes included, and
the rate adaptation keeps them off their limits for any clock within the
specification, so the two corners need a client clock far outside it. In
``pcs_tx/dry`` the client clock is 5 % slow. The adapter's idle insertion
cannot make up the difference, so the client FIFO runs dry inside frames.
As :doc:`pcs_tx` requires, each frame cut there must end on the line with a
terminate block marked bad, be counted once on ``tx_frame_cut_o`` and have
its rest read and dropped. The case checks that every frame arrives intact or
marked bad, that the frames marked bad are exactly those counted, and that
nothing is dropped or cut on the client side. ``msd2/overflow`` runs the
client clock of the receive side 5 % slow, so the elastic buffer fills up.
``a_ebuf_overflow`` fires there as it should, so the case turns off the
assert directives with ``$assertcontrol`` and leaves the cover directives on.
As :doc:`msd2` requires, the frames cut by the full buffer must arrive marked
bad and be counted once on ``ebuf_bad_frame_count_o``, which the case checks.

Further ``pcs_tx`` cases check the error marks of the start group and the
counts across a reset. In the ``held_*`` cases the reset comes while the rate
adapter holds the start of a frame F that it has read but not yet sent. The
testbench predicts the word that the adapter will hold from the bits that the
line still takes, starts F in lane 0 or lane 7 of that word, and follows the
FIFO reads. When the word is not held as planned, F is sent as usual and the
case tries again in a later sub-block, and it fails after 12 tries. A whole F
must be counted once on ``client_frame_drop_o``, an F still being written
once on ``client_frame_cut_o``, and F must never reach the line. The frame
before F, where there is one, must arrive after a client reset and is counted
on ``tx_frame_cut_o`` only when it arrives cut. After a tx reset it is lost
without a count. Note that a start in lane 0 is held only by gap padding. The
adapter sends such a start when it reads the word, and a runt's extra block
or an idle insertion is spent before that read.

.. list-table:: Further ``pcs_tx`` cases
   :header-rows: 1

   * - Case
     - Checks
   * - ``pcs_tx/tx_er_preamble``
     - ``tx_er`` on one byte of the preamble and SFD of 40 % of the frames,
       which lands in the start block's group or in the block after it,
       depending on the start lane. Every such frame must arrive with its
       terminate marked bad
   * - ``pcs_tx/client_reset_run``
     - back-to-back 1,522-byte frames and a client reset inside a frame that
       the line has begun, with ``gmii_tx_en_i`` held high across the reset as
       by a MAC that is not reset. The rest of the run is no new frame, so
       the drops counted after the reset must equal the frames lost whole
   * - ``pcs_tx/client_reset_early``
     - a client reset after byte 100 of a frame that the line has not begun
       (gaps of 300 to 400 bytes), with the enable falling at the request. The
       frame must be counted once as dropped by the flush and never as cut, and
       the frames lost or marked must equal the counts of drops and cuts
   * - ``pcs_tx/client_reset_early_run``
     - as ``pcs_tx/client_reset_early`` with the enable held across the reset.
       The frame must be counted once on ``client_frame_cut_o``, with no drop
       by the flush and no cut on the line
   * - ``pcs_tx/held_pause_client``, ``held_pause_client_run``,
       ``held_pause_tx``, ``held_pause_tx_writing``
     - F starts in lane 7 of the last word read before a small sub-block, and
       the reset comes 40 cycles into the sub-block. A client or tx reset, with
       F of 64 bytes written whole or of 1,522 bytes still being written (the
       enable held across a client reset)
   * - ``pcs_tx/held_pad_client_first``, ``held_pad_client_last_run``,
       ``held_pad_tx_first_writing``, ``held_pad_tx_last``
     - a 64-byte frame, a 1-byte gap and F, which the adapter pads to 8 bytes.
       F starts in lane 0 or lane 7 of a word read early in the parity part of
       a codeword, and the reset is requested 12 tx cycles after the read
   * - ``pcs_tx/held_insert_client``, ``held_insert_tx_writing``
     - client clock 10,000 ppm slow, so every fill sample gives an insert
       budget. F's word is held through the small sub-block and the insertion
       after it, and the reset comes at cycle 40 of the data sub-block with
       idle bytes inserted and the word still held
   * - ``pcs_tx/held_runt_client``, ``held_runt_tx_writing``
     - a 1-byte runt in a lane of a line block other than the last, 8 or 9
       gap bytes and F in lane 7 of the next word, held for the extra block.
       The runt must arrive marked bad and is not counted
   * - ``pcs_tx/held_sweep``, ``held_sweep_fine`` (``make test-long``)
     - 31 and 100 client resets, requested from 2 to 26 tx cycles after the
       first take after the small sub-block that holds F. Every F must be
       counted once or twice, on the line exactly when its start was sent
       before the flush. It may be counted twice only with the start sent at
       most four client cycles before the request, and once on the line only
       with the start sent more than two client cycles before it
   * - ``pcs_tx/held_sweep_tx``
     - the same with 40 tx resets. Every F must be lost and counted at most
       once as dropped, always when its start was not sent and never when it
       was sent more than 1.5 client cycles before the reset

The sweeps take the time of the start from the adapter's next read, which
falls in the cycle in which it releases the word, and the request from the
first client edge at which the core sees ``client_stop_i``. The testbench
asserts the client reset 10.34 ns after that edge.

.. list-table:: Double count at a flush, ``pcs_tx/held_sweep_fine`` and ``pcs_tx/held_sweep_tx``
   :header-rows: 1

   * - Bound
     - Specification
     - Measured
   * - client reset, start before the request and counted twice
     - 3 client cycles (24 ns) for a whole frame, 2 (16 ns) for a frame
       still being written
     - up to 23.64 ns, and a start 27.90 ns before it counted once
   * - client reset, start after the reset and counted twice
     - until one tx cycle before the flush reaches the adapter, which is 2
       to 3 tx cycles (6.15 to 9.23 ns) after the reset
     - up to 6.11 ns, with the flush at the adapter 6.19 to 9.19 ns after
       the reset
   * - tx reset, start before the reset and counted as dropped
     - under 1 client cycle (8 ns), depending on the clock phase
     - 1.11 ns and 7.26 ns, while starts 4.19 ns and 13.42 ns before the
       reset were lost without a count

Coverage
--------

With ``COVERAGE=1`` the models of ``make test`` count the lines and branches
of the RTL (``--coverage-line``). The counters are off by default, and
``bash .ci/run`` turns them on and runs ``make coverage`` after
``make test``. ``dv/coverage/coverage.vlt`` turns the counting off for
every file under ``dv``, so the testbench classes, the reference model
wrappers and the cover modules cost no counters. Each case writes its data
file into its own folder (``build/<testbench>/<case>/coverage.dat``, given
with ``+verilator+coverage+file+``), and ``make coverage`` merges the files
of every case of ``make test`` with ``verilator_coverage`` and counts the
shipped RTL files, the files of the two top file lists. No case runs a
second time for coverage.

``make coverage`` fails when a case has no data file or one older than its
model, when a line of a data file cannot be parsed, below 90 % of the lines
or of the branches in total, on an exclusion that matches nothing, and on the
cover points as above. A case listed in ``dv/known_failures.txt`` that stops
on ``$fatal`` writes no data. Its missing file is excused only when its log
is newer than its model and ends in the testbench's own ``TEST FAILED``, so a
listed case that crashes, runs out of time or passes without a data file
still fails the report.

``make coverage COVERAGE_TBS="<testbench> ..."`` reports on the cases of the
named testbenches alone. It prints the same figures, still fails on a missing
data file and on the cover points whose cases in the table all belong to
those testbenches, and leaves out the 90 % targets and every other point.
``bash .ci/run`` never sets it, so CI demands the data of every case.

A line is a statement line of a ``v_line`` or ``v_branch`` point, as
``verilator_coverage --write-info`` lists it, and is hit when any instance
executes it. Verilator 5.052 reports branches in two forms. An ``if`` without
an ``else`` or with a plain ``else``, and every conditional operator, give two
``v_branch`` points (``if`` and ``else``, ``cond_then`` and ``cond_else``). A
chain of ``else if`` and every ``case`` give one ``v_line`` point per arm
(``elsif``, ``if``, ``else``, ``case``). The branch figure counts every one of
these arms, each once over all instances. The ``BRDA`` records of
``--write-info`` are not used, because they only group points that share a
source line. The units are those of ``dv/coverage/units.txt``, and
``build/coverage/missed.txt`` lists every line and arm that no case reached.

Every exclusion is a line of ``dv/coverage/exclusions.txt`` with the file and
a line or range, the kind and its reason. The kinds ``line``, ``branch`` and
one arm such as ``branch:else`` only drop points from the figures. The kind
``off`` also leaves the range uninstrumented, through a configuration file
that the Makefile writes into the build folder. Only code that cannot be
reached by construction is excluded, and code that no case reaches yet is
not. The eight exclusions are the default arms of three state machines whose
enum leaves codes unused (``qph_mdio_slave``, ``qph_eq_est``,
``qph_link_fsm``), functions that run only at elaboration
(``qph_bch_bm``, ``qph_pcs_tx_gearbox``), and the bit loops of the BCH field
arithmetic (``qph_bch_dec_pkg``, ``qph_hdr_bch_dec``). Those loops are plain
XOR networks whose arms select data bits, and counting them made the
top-level cases five times slower (see *Run time*). Every decoder case runs
them, and the decoder results are checked against the model.

The table gives the figures of ``make coverage`` over the data of one full
run of ``make test COVERAGE=1`` with two jobs on the shared machine (346
cases, 336 passed and the ten listed failures failed as listed). The seven
listed ``acq`` failures stop on ``$fatal`` and left no data, so 339 files
were merged, and ``make coverage`` passed. Every cover point of the table was
hit by the case that it names. After six cases moved to ``make test-long``
(see *Run time*), the report over the remaining 340 cases gave the same
figures and passed.

.. list-table:: Coverage of the RTL per unit (``make coverage``)
   :header-rows: 1
   :widths: 16 30 30 24

   * - Unit
     - Lines
     - Branches
     - Exclusions
   * - ``acq``
     - 641 of 647 (99.1 %)
     - 275 of 290 (94.8 %)
     - 0
   * - ``axis``
     - 189 of 189 (100.0 %)
     - 71 of 71 (100.0 %)
     - 0
   * - ``bch_dec``
     - 252 of 252 (100.0 %)
     - 126 of 126 (100.0 %)
     - 3
   * - ``common``
     - 105 of 105 (100.0 %)
     - 67 of 68 (98.5 %)
     - 0
   * - ``eq``
     - 462 of 477 (96.9 %)
     - 189 of 200 (94.5 %)
     - 1
   * - ``framer``
     - 266 of 267 (99.6 %)
     - 113 of 114 (99.1 %)
     - 0
   * - ``link``
     - 425 of 427 (99.5 %)
     - 236 of 239 (98.7 %)
     - 2
   * - ``mgmt``
     - 668 of 669 (99.9 %)
     - 371 of 374 (99.2 %)
     - 1
   * - ``mlcc_enc``
     - 62 of 62 (100.0 %)
     - 26 of 26 (100.0 %)
     - 0
   * - ``msd1``
     - 134 of 134 (100.0 %)
     - 54 of 54 (100.0 %)
     - 0
   * - ``msd2``
     - 565 of 565 (100.0 %)
     - 216 of 216 (100.0 %)
     - 0
   * - ``pcs_tx``
     - 388 of 388 (100.0 %)
     - 178 of 178 (100.0 %)
     - 1
   * - ``thp``
     - 83 of 83 (100.0 %)
     - 27 of 27 (100.0 %)
     - 0
   * - ``top``
     - 1 of 1 (100.0 %)
     - 2 of 2 (100.0 %)
     - 0
   * - total
     - 4,241 of 4,266 (99.4 %)
     - 1,951 of 1,985 (98.3 %)
     - 8

The lines and arms that no case reached are of four kinds. Saturation arms
that no case drives into their limit: the coarse frequency of ``qph_acq``, the
AGC gain sum, the FFE and feedback sums of ``qph_eq_bank`` and ``qph_eq_fbf``,
the THP tap rounding of ``qph_eq_train``, the integrator, frequency and error
limits of ``qph_timing``, ``qph_timing_dd`` and ``qph_timing_ted``, and the
shift of zero in ``qph_eq_lms``. The MDIO opcodes ``00`` and ``11``
(``qph_mdio_slave``, the default of the opcode case), which no case sends.
Rare control arms: the fallback step timing out in Train
(``qph_link_fsm``), the wrap of ``commit_seq`` in ``qph_mgmt_coef``, one
arm of the run counter of ``qph_eq_train`` and of the error sum of
``qph_link``, the DD wait value of ``qph_timing`` and the negative level of
the framer's test pattern. And the jitter arm of the simulation model in
``qph_sync``, which runs only when two edges fall within the set jitter.
``build/coverage/missed.txt`` gives each by file and line.


Run time
--------

Most of the run time of a top-level case goes to the two instances of the
design. A profile of ``top/b2b_short`` with ``perf`` puts 65 % of the samples
in the generated code of the processes, 17 % in the scheduler of the Verilator
runtime, 8 % in the sampling and control of the assertions and 6 % in the
commit of unpacked arrays written with non-blocking assignments. The testbench
classes, the C model and the channel model take about 2 % together, so the
cost of a case follows its simulated cycles. ``top/b2b_short`` simulates
582,381 transmit cycles of A, about 18.1 shortened blocks. The register load
over MDIO and the THP countdown take the first 5.5 blocks, the link-up 4, the
traffic 4, and the drain and the read-back of the counters and statistics the
last 4.5. MDIO runs at 12.5 MHz, the fastest MDC that the specification
allows.

Six measures keep ``make test`` short:

* The forced-Data cases of ``make test`` load their sets with a one-block
  countdown (``+countdown=1``) where no load or THP change falls under
  traffic, and read the sets and the status back while the traffic runs
  (``+readback_in_traffic``) where no fill samples are taken over MDIO. The
  traffic, the checks and the pass criteria stay as they were, and
  ``top/b2b_short`` runs 27 % fewer cycles (796,145 before).
* ``top`` and ``top_axis``, and the full-size models, are compiled at -O2,
  which makes their cases run about a quarter faster and their compile take
  about a quarter longer. ``top_mixed`` has one short case in ``make test``
  and is compiled at -O1 like the unit models.
* The DPI wrappers of the reference model (``qph_model_dpi``) are compiled at
  -O0 in every model. GCC spends 6 s on them in the ``top`` model, against
  24 s at -O1 out of 155 s for the whole model. They cost little at run time.
  In ``acq/model_loop_full``, which calls the model every cycle, they take
  4.7 % of the ``perf`` samples at -O0 and 1.0 % at -O1, and in
  ``top/b2b_short`` 0.16 % and 0.07 %.
* ``make test`` leaves the model builds to ``dv/run_tests.py --make``, which
  runs them on the jobs of the cases, one compiler process each and the
  top-level models first. A case starts once its model is built, so no job
  waits while the last models compile. The test vectors and the C model are
  built with the models of ``bch_dec``, ``mlcc_enc`` and ``model``
  (``make tb-<name>``).
* galois runs its kernels on one thread (``NUMBA_NUM_THREADS``), which takes
  ``model/galois`` from 139 s to 23 s of CPU time.
* Cases that repeat a kind of ``make test`` in variant B, on another channel
  or with other MDC phases (``mgmt/regs_skewed``) run under
  ``make test-long``. The cases moved for the coverage counters are listed
  below.

The table gives the parts of ``bash .ci/run`` as it prints them, on a clean
clone of commit f9912bf with an empty HOME. The run was started as
``taskset -c 6,7 bash .ci/run`` inside the clone while every other job of
the machine was kept on its other six cores, so the two cores were its own,
but memory and caches were shared with layouts and test runs. The CPU column
is the user and system time of every process of the part.

.. list-table:: Parts of ``bash .ci/run`` on two cores of a shared machine
   :header-rows: 1

   * - Part
     - Wall-clock (s)
     - CPU (s)
   * - packages
     - 2
     - 1
   * - ``make lint elab``
     - 29
     - 46
   * - ``make test``, 19 models and 319 cases on two jobs
     - 1,329
     - 2,633 (865 in the builds, 1,766 in the cases)
   * - ``make mutants``, 30 rows
     - 155
     - 294
   * - ``bash .ci/run``
     - 1,515
     - 2,974

The run took 25.2 minutes and passed. Every case of ``make test`` passed
except the seven listed in ``dv/known_failures.txt``, which failed as listed,
and ``make mutants`` ended with 25 killed, 3 proved equivalent and 2 waived.
The processes of the run held about 1.2 GB at most.

The same command on a clean clone of commit 098ca8e, which adds the two
``reg_resets`` cases (about 150 s of CPU time) and the partner pilot flag, took
1,508 s (25.1 minutes) under the same conditions and passed. Its parts were
26 s for ``make lint elab``, 1,337 s and 2,652 s of CPU time for
``make test`` (324 cases, 317 passed and the seven listed failures failed as
listed) and 143 s for ``make mutants`` (25 killed, 3 proved equivalent, 2
waived). That is within the aim of 30 minutes, but no run has been made on a
machine with two cores alone.

Neither run included ``make formal``, which ``bash .ci/run`` now runs after
``make test``. On its own it took 69 s on two jobs of the shared machine (see
Formal proofs), which brings the last run to about 26 minutes. The whole of
``bash .ci/run`` has not been run again since.

The same command on a clean clone of commit c26ca0e, before the last three
measures, took 1,767 s (29.4 minutes) and 3,471 s of CPU time and passed with
the same results. Its models, vectors and C model took 523 s before the first
case started, the 319 cases 1,032 s and 2,041 s of CPU time, and
``make mutants`` 179 s. Note that the two runs are not a clean comparison.
The cases of the second run took 13 % less CPU time although their models
changed only in ``top_mixed`` and in the DPI wrappers, so a good part of the
difference comes from the load on the other cores. An earlier run of commit
8c63a4c under the same conditions took 31.3 minutes.

The coverage counters cost run time. A first instrumented run of
``make test``, with every RTL line counted, took 6,378 s of CPU time in the
cases and 2,039 s in the builds, against 1,766 s and 865 s in the run of
commit f9912bf. A ``perf`` profile of that model put about 60 % of the
samples in the field arithmetic of the BCH decoder (``gf_apply``, ``gf_mul``,
``gf_times_alpha``). Each of these loops over the bits of a field element
with an ``if`` per bit, which Verilator turns into an XOR network unless a
counter sits in every arm. They are therefore excluded and not instrumented,
which took ``top/b2b_short`` from 80.7 s to 36.0 s of CPU time against 16.5 s
without coverage.

The table splits the rest of the cost. Each pair of rows was run at the
same time, one job each, so that both saw the same load of the shared
machine, and the pairs one after the other. The load still moves the figures
by about 10 % between pairs.

.. list-table:: CPU time of ``top/b2b_short`` by instrumentation (``top`` model)
   :header-rows: 1

   * - Pair
     - Model
     - CPU (s)
   * - 1
     - without coverage
     - 16.9
   * - 1
     - line counters and immediate cover statements (as built now)
     - 31.5
   * - 2
     - line counters only
     - 27.9
   * - 2
     - cover properties only
     - 25.5
   * - 3
     - line counters and immediate cover statements
     - 30.3
   * - 3
     - without coverage
     - 16.7
   * - 4
     - line counters and cover properties (before)
     - 36.2
   * - 4
     - line counters and immediate cover statements
     - 31.3

The line counters cost about two thirds of the time without coverage. A
``perf`` profile attributes them to no single unit. The hottest functions of
the generated code hold the counters of the syndrome loops of
``qph_bch_syndrome``, the correlator of ``qph_acq_corr``, the coefficient
banks and LMS of the equalizer and the synchronizers of ``qph_sync``, none
more than about 15 % of the samples. Leaving the two hottest datapath loops
(the syndrome bit loop and the sign of the correlator terms) uninstrumented
as well saved under 4 % of the CPU time of the case, so they stay counted.
The cover properties alone cost between 28 % and 52 % in two measurements.
A third of that went to the assertion-control queries that Verilator makes
twice per property and clock (``assertCtlGet`` and ``assertOnMask``, 10 % of
the samples of the instrumented model against 2.6 % without coverage), and
most of the rest to the sampled copies of the signals that they read. The
cover points are therefore immediate ``cover`` statements in one block per
clock and module (see *Cover points*), which share one query and need no
sampled copies. That took 14 % off the CPU time of the case (pair 4), and
brought its ratio to the model without coverage from about 2.1 to 1.8. The
builds of the instrumented models took 1,191 s of CPU time in all, against
865 s without coverage.

.. list-table:: CPU time of single cases, instrumented against plain models, run side by side
   :header-rows: 1

   * - Case
     - Plain (s)
     - ``COVERAGE=1`` (s)
     - Ratio
   * - ``top/b2b_short``
     - 16.8
     - 30.9
     - 1.84
   * - ``top/reset_tx``
     - 25.6
     - 46.7
     - 1.82
   * - ``top_axis/b2b_short``
     - 18.2
     - 34.2
     - 1.88
   * - ``acq/loop_15m_p100``
     - 1.3
     - 1.4
     - 1.08
   * - ``acq/model_loop_15m``
     - 1.7
     - 2.0
     - 1.18
   * - ``eq/converge_15m``
     - 7.2
     - 7.7
     - 1.07
   * - ``eq/estimate_15m``
     - 0.7
     - 0.7
     - 1.0
   * - ``msd2/ppm_fast``
     - 2.4
     - 2.8
     - 1.17
   * - ``msd2/random``
     - 0.7
     - 0.9
     - 1.3
   * - ``bch_dec/full_rate_t28``
     - 0.7
     - 0.5
     - 0.7
   * - ``bch_dec/random_errors``
     - 0.3
     - 0.5
     - 1.7

The unit cases spend most of their time in the testbench and the C model, so
the counters add little there, and the cases under a second are dominated by
the start of the model. Nearly all of the cost falls on the top-level cases.

``make test COVERAGE=1`` was run once in full with two jobs on the shared
machine, with the other six cores busy with other work. Its 19 models and 346
cases took 2,321 s (38.7 minutes), 2,945 s of CPU time in the cases and
1,191 s in the builds. 336 cases passed and the ten listed failures failed as
listed. ``make coverage`` then took 3 s and passed, with 339 data files
merged (the seven listed ``acq`` failures stop on ``$fatal``), 99.4 % of the
lines and 98.3 % of the branches, and every cover point of the table hit by
the case it names.

From the CPU time of each build and case, the runner's order (builds first,
longest timeouts first) on two cores that are its own gives 2,068 s
(34.5 minutes) for ``make test COVERAGE=1``. With 25 s for
``make lint elab``, 28 s for ``make formal`` and about 150 s for
``make mutants`` from the last run of ``bash .ci/run``, CI would take about
38 minutes. Two rounds of moves to ``make test-long`` were therefore made,
each a case that repeats a kind that stays in ``make test``.

.. list-table:: Cases moved to ``make test-long`` for the run time
   :header-rows: 1

   * - Round
     - Moved case
     - CPU (s), ``COVERAGE=1``
     - Case of the same kind that stays
   * - 1
     - ``top_axis/ideal_random``
     - 34.8
     - ``top_axis/tuser_random`` (random packets in variant B)
   * - 1
     - ``top_axis/short_frames``
     - 30.9
     - ``top_axis/small_packets`` (short packets in variant B)
   * - 1
     - ``top_axis/reset_tx``
     - 45.3
     - ``top_axis/reset_tx_first`` and ``top_axis/reset_tx_last``
   * - 1
     - ``top_axis/link_down_mute``
     - 38.2
     - ``top_axis/link_down_relink``
   * - 2
     - ``top/link_down_mute``
     - 39.7
     - ``top/link_down_relink``
   * - 2
     - ``acq/sweep_50m_m100``
     - 14.4
     - ``acq/sweep_15m_p100``

The moves take the estimate of ``make test COVERAGE=1`` to 1,993 s after the
first round and 1,966 s (32.8 minutes) after the second. No cover point loses
its last case in ``make test``, and the figures of ``make coverage`` over the
remaining 340 cases are unchanged. The other variant B cases stay, because
each is the only one of its kind at the variant B client edge (see the case
list of ``top_axis``), and so do the top-level cases of variant A, which each
check something that no other case of ``make test`` does. With the parts
above, ``bash .ci/run`` is estimated at about 36 minutes on two cores of its
own. That is over the aim of 30 minutes and under 60 (see
:doc:`known_issues`). ``make mutants`` runs with ``COVERAGE=1`` so that its
builds have the flags of the instrumented models and ccache serves them, and
its unchanged-design runs reuse the passes of ``make test``. With the cache
of an instrumented ``thp`` model, each of the two ``qph_thp`` rows took 3.7 s
to build and run, against 15.3 s with an empty cache.

``bash .ci/run`` with coverage was then measured on a clean clone of commit
a599731 with an empty HOME, started as ``taskset -c 6,7 bash .ci/run`` with
no other job of ours on the machine. It passed in 2,481 s (41.4 minutes).
That commit adds the seven receive path cases (about 250 s of CPU time without
counters) to the estimate above.

.. list-table:: Parts of ``bash .ci/run`` with coverage on two cores (a599731)
   :header-rows: 1

   * - Part
     - Wall-clock (s)
     - CPU (s)
   * - packages
     - 1
     - 1
   * - ``make lint elab``
     - 23
     - 38
   * - ``make test COVERAGE=1``, 19 models and 354 cases on two jobs
     - 2,273
     - 4,523 (1,000 in the builds, 3,521 in the cases)
   * - ``make coverage``
     - 3
     - 4
   * - ``make formal``
     - 27
     - 51
   * - ``make mutants``, 30 rows
     - 154
     - 280
   * - ``bash .ci/run``
     - 2,481
     - 4,897

346 cases passed, 0 failed, the eight listed ``acq`` failures failed as
listed and ``top/bad_pilot_15m`` passed while listed. ``make coverage``
merged 346 data files (the eight listed ``acq`` failures stop on
``$fatal``) and passed with 99.4 % of the lines and 98.3 % of the branches
and every cover point of the table hit. ``make formal`` proved or covered
all 17, and ``make mutants`` ended with 25 killed, 3 proved equivalent and
2 waived. The run is over the aim of 30 minutes and under 60 (see
:doc:`known_issues`).

The last run was made on a clean clone of commit 277080d with an empty HOME,
as ``bash .ci/run`` without ``taskset``, so ``make test`` ran eight jobs on a
machine that also ran ``make test-long`` on five jobs and the gate-level
checks. It passed in 2,828 s (47.1 minutes): 74 s for ``make lint elab``,
2,531 s and 10,742 s of CPU time for ``make test COVERAGE=1`` (393 cases and
19 models, 8,482 s of CPU time in the cases and 2,250 s in the builds, 384
passed, 0 failed, the eight listed ``acq`` failures and
``top/client_reset_random_400`` failed as listed), 6 s for ``make coverage``
(385 data files, 99.4 % of the lines, 98.3 % of the branches, every cover
point hit), 75 s for ``make formal`` (22 of 22) and 138 s for
``make mutants`` (25 killed, 3 proved equivalent, 2 waived). The CPU time of
the cases is inflated by the shared cores and says little about two idle
cores. The cases added with it (the held-start cases of ``pcs_tx``, ``top``
and ``top_axis``) take about 890 s without coverage, or about 1,600 s with
it, which would bring the estimate below to about 65 minutes. That was not
measured.

The run was repeated on a clean clone of commit 61e721c with an empty HOME,
started as ``taskset -c 6,7 bash .ci/run`` while layouts, gate-level checks
and ``make test-long`` ran on the machine. For its first 45 minutes the
layouts and the gate-level steps could also run on cores 6 and 7. It passed
in 3,965 s (66.1 minutes): 48 s for ``make lint elab``, 3,723 s and 5,472 s
of CPU time for ``make test COVERAGE=1`` (372 cases and 19 models, 4,311 s of
CPU time in the cases and 1,157 s in the builds, 364 passed, 0 failed, the
eight listed ``acq`` failures failed as listed), 4 s for ``make coverage``
(99.4 % of the lines, 98.3 % of the branches, every cover point hit), 31 s
for ``make formal`` (17 of 17) and 150 s for ``make mutants`` (25 killed, 3
proved equivalent, 2 waived). The wall-clock time of that run says little
about an idle machine. Scaled by the CPU time of ``make test`` against the
run of a599731 (5,472 s against 4,523 s), ``bash .ci/run`` on two idle cores
is estimated at about 50 minutes. That was not measured.

``bash .ci/run`` before coverage joined it, on a clean clone of commit
9c5e1de with an empty HOME, started as ``taskset -c 6,7 bash .ci/run`` while
``make test-long`` ran on the other six cores, took 1,623 s (27.1 minutes)
and passed. Its parts were 25 s for ``make lint elab``, 1,418 s and 2,805 s
of CPU time for ``make test`` (345 cases, 335 passed and the ten listed
failures failed as listed), 28 s for ``make formal`` (17 proofs and covers)
and 150 s for ``make mutants`` (25 killed, 3 proved equivalent, 2 waived).

A mutant is built in a folder of its own under the paths of ``make test``,
so ccache serves every file whose generated code has not changed. Most rows
build in under 12 s, and the first row of a testbench is no slower than the
next (the ``mgmt`` rows build in 8 to 10 s, while the ``mgmt`` model of
``make test`` takes 96 to 114 s). A row takes longer when its line changes a
class header that Verilator generates. The precompiled header includes every
class header, so every file compiled against it misses the cache. ``M11``
(``valid_d`` of ``qph_acq`` held at 0) and ``M35`` both change two headers of
the ``acq`` bench. 30 of the 50 compiles of ``M11`` miss, and the two rows
build in 32 to 43 s.
