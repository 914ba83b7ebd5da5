Implementation
==============

Quince-PHY is synthesized and laid out with the OpenROAD flow on the ASAP7
platform of the flow (``$FLOW_HOME/platforms/asap7``). Synthesis and layout
read the same two files, ``syn/config.mk`` for the flow settings and
``syn/constraints.sdc`` for the timing constraints, so a unit that meets timing
in synthesis is laid out under the same clocks and port budgets. All times in
the flow, the constraints and the reports are in picoseconds.

.. list-table:: Files
   :header-rows: 1

   * - File
     - Contents
   * - ``syn/config.mk``
     - flow configuration: sources, frontend, corners, floorplan
   * - ``syn/constraints.sdc``
     - clocks, clock groups and port budgets
   * - ``syn/paths.txt``
     - register paths that are reported by name, such as the THP loop
   * - ``syn/synth.sh``
     - synthesis and slow-corner timing of one top (``make synth``)
   * - ``syn/sta.tcl``
     - OpenSTA script for the synthesized netlist
   * - ``syn/pnr.sh``
     - layout of one top and its routed checks (``make pnr``)
   * - ``syn/pnr_check.tcl``
     - routed timing at both corners and the router's DRC count
   * - ``syn/report.tcl``
     - summary lines and path reports shared by both checks
   * - ``syn/summary.py``
     - reads a summary, prints the figures and decides pass or fail

Every output goes to ``build_syn/<top>``, which git ignores. Netlists, layouts,
reports and logs are never committed.

Running synthesis
-----------------

``make synth`` synthesizes one top with the synthesis step of the flow (Yosys
with the slang frontend, mapped to the ASAP7 RVT cells), then times the
netlist in OpenSTA with the slow (WC) libraries. The top is chosen with
``SYNTH_TOP``. It is ``qph_gmii_top`` once ``rtl/qph_gmii_top.f`` exists and
``qph_thp`` until then.

.. code-block:: sh

   make synth                        # default top
   make synth SYNTH_TOP=qph_bch_dec  # one unit

A top with its own file list ``rtl/<top>.f`` is read from that list, and a unit
is read from ``rtl/qph_units.f``. The file list can hold only source paths and
``//`` comments, and any other entry stops the run.

Each run synthesizes from scratch and prints the cell count, the cell area,
the worst setup slack of every clock with its start and end points, and the
slack of every path listed for the top in ``syn/paths.txt``. The full path
reports are in ``build_syn/<top>/synth/timing.rpt``.

``make synth`` fails when a tool or the flow is missing, when synthesis or
OpenSTA reports an error, when a line of the summary cannot be parsed, when a
section of the summary is missing, and when a path of ``syn/paths.txt`` has
negative slack. Negative slack elsewhere is printed as ``VIOLATED`` but does
not fail the run.

An array over the flow limit of 4,096 bits stops the run, because the flow
refuses it. The RAM wrappers build such arrays from macros (see Memories).

Running layout
--------------

``make pnr`` runs the stock flow from synthesis to the final layout for the block
named by ``PNR_TOP`` (``qph_thp`` by default), with two cores. It then loads the
final database with its extracted parasitics and checks it at both corners.
``SYN_BUILD`` moves the run folder, for example to a disk outside the clone.

.. code-block:: sh

   make pnr PNR_TOP=qph_msd1
   make pnr PNR_TOP=qph_bch_syndrome SYN_BUILD=../layout
   make pnr PNR_TOP=qph_ram_1p PNR_PARAMS="DEPTH 741 WIDTH 8"

``PNR_PARAMS`` sets top-level parameters as name and value pairs, and such a
run is kept in its own folder (``build_syn/<top>/pnr_DEPTH_741_WIDTH_8``).

Each run clears the results of its folder first and lays the block out from
scratch, because the flow would otherwise reuse the synthesis and floorplan
of an earlier run after a change of ``syn/config.mk``.

The check writes one summary per run, ``build_syn/<top>/pnr/summary.txt``, and
``syn/summary.py`` reads it. ``make pnr`` fails when a section of the summary is
missing or cannot be parsed, when the router leaves a DRC violation, when a
signal net has no routed wire, when a setup, hold, recovery or removal check
has negative slack at either corner, and when a path of ``syn/paths.txt`` has
negative slack or no line of its own at either corner. The DRC figure is taken
twice, as the violations listed in ``5_route_drc.rpt`` and as the router's
final count in the metrics of the routing step, and the run fails when either
is missing or above zero or when they differ. The report is empty when the
router finishes clean, so an empty report alone cannot tell a clean layout
from a report that was not written in full. The path reports are in ``build_syn/<top>/pnr/timing.rpt``.
``make pnr`` is not part of the checks run on every change because a layout
takes far longer than they allow.

About 30,000 cells route in an hour on two cores, and memory grows with the
cell count (5 GB for the 17,000 cells of ``qph_thp`` and 10.7 GB for the 37,000
of ``qph_msd2``). A block past 40,000 cells is therefore laid out unit by unit
from the same configuration and constraints, and the tops are never laid out
whole:

.. list-table:: Layout units
   :header-rows: 1

   * - Block
     - Cells after synthesis
     - Laid out as
   * - ``qph_gmii_top``, ``qph_axis_top``
     - 294,343 (``qph_gmii_top`` at ``CW_PER_SB = 1``)
     - its units, each with ``make pnr PNR_TOP=<unit>``
   * - ``qph_eq``
     - 107,139
     - ``qph_eq_coef``, ``qph_eq_train``, ``qph_eq_ffe``, ``qph_eq_fbf``,
       ``qph_eq_pilot``, ``qph_eq_lms``, ``qph_eq_bank``, ``qph_eq_est``,
       ``qph_eq_presence``
   * - ``qph_bch_dec``
     - 40,653
     - ``qph_bch_syndrome``, ``qph_bch_bm``, ``qph_bch_chien``, and the
       hard-bit buffer as ``qph_ram_1p`` with ``DEPTH 741 WIDTH 8``
   * - ``qph_mgmt``
     - 47,178
     - ``qph_regfile``, ``qph_mdio_slave``, ``qph_mgmt_coef``,
       ``qph_mgmt_eq_adapt``, ``qph_mgmt_eq_cfg``, ``qph_mgmt_timing``,
       ``qph_mgmt_stats``, ``qph_stats_rx``, ``qph_stats_client``
   * - every other unit
     - under 40,000 (``qph_msd2`` is the largest at 36,945)
     - itself

A unit laid out alone can have more port bits than fit on the edge of its
core. The pin placer puts a pin on every second M4 or M5 track, about ten pins
per um of edge, so a core of 1,100 um2 of cells at the default 45 %
utilization offers about 2,000 positions. ``syn/config.mk`` lays out
``qph_link`` (2,565 port bits on 1,122 um2), ``qph_eq_bank`` (2,535 on
1,282 um2) and ``qph_eq_train`` (1,005 on 351 um2) at 20 % instead, and
``qph_mgmt_eq_cfg`` (1,009 on 53 um2) at 6 %. In the tops these ports are nets
between units, so the lower utilization says nothing about the area of the
chip. At 20 % the pin placer found 3,140 positions for the 2,565 port bits of
``qph_link``, 3,356 for the 2,535 of ``qph_eq_bank`` and 1,764 for the 1,005
of ``qph_eq_train``. For ``qph_mgmt_eq_cfg`` it offered 468 positions at 45 %,
and 20 % would give about 700, so it found 1,248 at 6 %.

A ``fakeregfile_128x64`` with its halo is 37.6 um tall, which is more than the
side of the square core of ``qph_ram_1r1w`` alone at 45 % (35.4 um), so the
macro placer stops there. ``syn/config.mk`` lays that wrapper out at 25 %.

A smaller ``CW_PER_SB`` does not bring a top under the limit, because it
changes only a few counters and compares. The wiring between units, and the
glue logic of ``qph_core``, ``qph_eq``, ``qph_bch_dec`` and ``qph_mgmt``
around their submodules, is therefore timed only after synthesis
(``make synth``). In ``qph_mgmt`` that glue holds the crossings of the
receive configuration and of the two statistics snapshots and a few counters,
roughly 9,000 cells by difference.

Gate-level checks
-----------------

``make gates`` synthesizes ``qph_gmii_top`` and ``qph_axis_top`` with
``CW_PER_SB = 1`` and the PHY identifier of instance A of the top-level
testbench, then runs two checks on each netlist. Each top is checked in a run
of its own, so a failure in one top still leaves the other checked. You can
check one top alone with ``make gates GATES_TOPS=qph_axis_top``. The gate-level
checks are not part of the checks run on every change.

.. list-table:: Gate-level checks
   :header-rows: 1

   * - Check
     - Simulator
     - Passes when
   * - reset from unknown state (``dv/gate/tb_gate_reset_gmii.sv``,
       ``dv/gate/tb_gate_reset_axis.sv``)
     - Icarus Verilog with the ASAP7 RVT cell models of the platform and the
       macro models
     - every control output of the top is known at every rx cycle from 16
       client cycles after the resets are released, for 4,000 rx cycles, and
       the stream data of ``qph_axis_top`` is known in every sample with
       ``m_axis_tvalid_o`` high
   * - one top-level case (``b2b_short`` of ``dv/tb/top`` or
       ``dv/tb/top_axis``, unless ``QPH_GATE_CASE`` names another)
     - Verilator, with the cells turned into logic from their Liberty functions
     - the case passes with instance A of the short pair taken from the
       netlist (``+define+QPH_GATE_A``) and instance B from the RTL

The outputs of the reset check are split as below. The line outputs are
counted and reported but do not decide the result.

.. list-table:: Outputs of the reset check
   :header-rows: 1

   * - Top
     - Must be known in every sample
     - Must be known while ``m_axis_tvalid_o`` is high
     - Reported only
   * - ``qph_gmii_top``
     - ``mdio_oe_o``, ``gmii_rx_dv_o``, ``gmii_rx_er_o``
     - (none)
     - ``dac_o``, ``pga_gain_o``, ``pll_freq_o``, ``mdio_o``, ``gmii_rxd_o``
   * - ``qph_axis_top``
     - ``s_axis_tready_o``, ``m_axis_tvalid_o``, ``m_axis_tlast_o``,
       ``m_axis_tuser_o``, ``mdio_oe_o``, ``tx_packet_dry_o``,
       ``rx_packet_cut_o``, ``rx_packet_drop_o``, ``rx_frame_empty_o``
     - ``m_axis_tdata_o``, ``m_axis_tkeep_o``
     - ``dac_o``, ``pga_gain_o``, ``pll_freq_o``, ``mdio_o``

Every flop and every macro word starts unknown in Icarus, and the clocks start
unknown for the first 2 ps. All four resets are asserted from time zero for 40
client cycles and released together. The other inputs are held at their idle
values from time zero: ``adc_i`` at 0, ``mdc_i`` low, ``mdio_i`` high,
``phy_addr_i`` at 1, no GMII byte or stream beat offered and
``m_axis_tready_i`` high. No partner is on the line, so the link does not come
up and ``m_axis_tvalid_o`` stays low through the reset check. The stream data
is therefore checked in the top-level case, not in the reset check. The
Verilator run starts from random flop values, as every testbench does. The case
runs without its time limit from the ``cases.txt`` of its testbench.

The cell models of the platform have no delays, so a flop and the logic it
drives change in the time step of the clock edge. The testbench therefore gives
every clock an even half period (1,538, 1,560 and 4,000 ps) and samples the
outputs 1 ps after each falling rx edge, when no clock moves. Note that
``$isunknown`` of a concatenation can return true in Icarus 13 although every
bit is known, so the testbench looks for unknown bits with a reduction XOR
compared against ``x``. Do not go back to ``$isunknown`` there.

For the Verilator model the script reads the cell libraries of the slow
corner with Yosys (``read_liberty``). The ASAP7 functions are written as sums
of minterms, which turns ``AOI222xp33`` into 47 gates, so every combinational
cell is reduced on its own by abc and then proved equal to its Liberty
function by SAT on a miter. The flop and latch cells are kept as read, less
the inverted state that Yosys builds for them and nothing reads. The netlist
is then flattened, and ``opt_clean -purge`` removes the wires that only rename
a net at a former cell port and any gate that drives nothing. No cell of the
netlist is changed. The flattened netlist is renamed after the top with the
suffix ``_netlist`` (``qph_axis_top_netlist``) and verilated with the flags of
the ``Makefile``, and the C++ is compiled in a second step so that Verilator
has freed its memory before the compiler starts.

Every step runs with its address space capped at ``QPH_GATE_MEM_KB`` (6,300,000
kB unless you set it), so that a step that runs short fails on its own. Note
that the cap applies to each process, and the two compiler jobs of the C++
build can together use up to twice as much. The script prints the time and
the largest process of every step.

Constraints
-----------

Clocks
~~~~~~

.. list-table:: Clocks
   :header-rows: 1

   * - Port
     - Clock
     - Period (ps)
   * - ``clk_tx_i``
     - ``clk_tx``
     - 3,077
   * - ``clk_rx_i``
     - ``clk_rx``
     - 3,077
   * - ``clk_client_i``
     - ``clk_client``
     - 8,000
   * - ``clk_i`` of a unit
     - ``clk``
     - 3,077, or 8,000 for ``qph_stats_client``
   * - ``clk_src_i``, ``clk_dst_i``, ``clk_wr_i``, ``clk_rd_i``
     - ``clk_src``, ``clk_dst``, ``clk_wr``, ``clk_rd``
     - 3,077

A clock is created only for the ports that the top has, so the same file
serves the full top and every unit. The generic crossing ports of the common
units take the faster period, which is the tighter case. MDC is not a clock.
It is data, sampled in ``clk_tx`` through ``qph_sync``.

Clock domain crossings
~~~~~~~~~~~~~~~~~~~~~~

All clocks are declared asynchronous to each other with
``set_clock_groups -asynchronous``, which removes every path between two
domains from timing. This is safe because every crossing passes through
``qph_sync``, ``qph_reset_sync``, ``qph_cdc_handshake`` or ``qph_async_fifo``:

* a ``qph_sync`` first stage only catches metastability, and its value is used
  a cycle later,
* a reset from another domain only asserts ``qph_reset_sync`` asynchronously,
  and the release passes through its flops,
* the word of ``qph_cdc_handshake`` is held stable from the request until the
  acknowledge returns,
* the pointers of ``qph_async_fifo`` cross in Gray code, and an entry is read
  only after the write pointer that covers it has passed the synchronizer, so
  the entry has been stable for at least two read cycles.

The Gray bits of one pointer change one at a time and sit in one small block,
where their skew stays far below the 3,077 ps destination period. If a later
layout spreads a FIFO over a large area, the pointer paths must be bounded with
``set_max_delay`` instead.

Ports
~~~~~

Every data port has separate minimum and maximum delays, given as fractions of
the clock period.

.. list-table:: Port budgets
   :header-rows: 1

   * - Delay
     - Maximum
     - Minimum
   * - input
     - 20 %
     - 5 %
   * - output
     - 20 %
     - 0 %

A port of a unit can be sampled in any of its domains, so every port is given
a budget against every clock. The clock groups then leave only the budget of
the domain that actually samples or launches it. Note that a combinational
path from an input straight to an output is timed against every clock, so it
can appear as the worst path of a slower domain. Reset ports get the same
budgets as data ports.

Resets before placement
~~~~~~~~~~~~~~~~~~~~~~~

The OpenSTA check after synthesis times data pins only. Recovery and removal
checks are turned off there because the reset nets are not buffered until
placement. The routed check of ``make pnr`` includes them.

Memories
--------

An array of up to 4,096 bits is kept in flops inside the RAM wrapper. A larger
one is built from the fakeram macros of the platform, which the wrapper
instantiates directly, so the flow never sees an array over its limit. The
macros are listed in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` of
``syn/config.mk``.

.. list-table:: Macros used by the wrappers
   :header-rows: 1

   * - Wrapper
     - Macros
     - Words x bits
     - Footprint with the 2 um halo (um2)
   * - ``qph_ram_1p``
     - ``fakeram7_128x64`` or ``fakeram7_256x32``, one port, no write mask
     - 128 x 64 or 256 x 32
     - 530 or 569
   * - ``qph_ram_1r1w``
     - ``fakeregfile_64x64`` or ``fakeregfile_128x64``, one read and one
       write port
     - 64 x 64 or 128 x 64
     - 396 or 465

The wrapper splits the address into a macro and a word, places as many macros
side by side as the width needs, and picks the macro type that gives the
smaller footprint in total. Read data is taken from the macro that was read,
selected by a register of the macro index. The register-file ports share the
wrapper's clock and the write mask is tied high. A read of the word being
written at the same edge must return the old word, which the wrapper contract
requires and the macro model follows. Confirm this against the real register
file before tape-out, because the Liberty view does not say.

The simulation models of the macros are in ``rtl/macro/``. They are our own
behavioural models with the port names of the macro views, and the file lists
carry them so that lint, elaboration and every testbench use them. The flow
configuration leaves them out of synthesis, where the macros are black boxes
from their Liberty views. Outside a read, the model holds its read data, as the
flop version of the wrapper does.

.. list-table:: Arrays over 4,096 bits
   :header-rows: 1

   * - Unit
     - Array
     - Words x bits
     - Built from
     - Bits used
   * - ``qph_msd1``
     - level-2 point buffer (``qph_msd1_l2buf``)
     - 741 x 40
     - 6 x ``fakeram7_128x64``, 768 x 64
     - 29,640 of 49,152 (60 %)
   * - ``qph_bch_dec``
     - hard-bit buffer
     - 741 x 8
     - 3 x ``fakeram7_256x32``, 768 x 32
     - 5,928 of 24,576 (24 %)
   * - ``qph_axis_top``
     - beat buffer of ``qph_axis_rx_adapter``
     - 64 x 74
     - 2 x ``fakeregfile_64x64``, 64 x 128
     - 4,736 of 8,192 (58 %)
   * - ``qph_msd2``
     - elastic buffer in ``qph_async_fifo``
     - 64 x 88
     - flops
     - all

The unused bits cost about 830 um2 of macro area in ``qph_msd1`` (40 % of
2,064 um2), 780 um2 in ``qph_bch_dec`` (76 % of 1,032 um2) and 190 um2 in
``qph_axis_rx_adapter`` (42 % of 459 um2). No ``fakeram7`` macro is 40 bits wide
and deep enough for the point buffer (``fakeram7_2048x39`` is one bit short),
and none is narrower than 21 bits, so the narrow hard-bit buffer wastes the
most.

The elastic buffer of ``qph_msd2`` has a write and a read clock and an
unregistered read, which no platform macro offers, so it stays in flops as the
architecture places it. ``syn/config.mk`` raises ``SYNTH_MEMORY_MAX_BITS`` to
5,632 for ``qph_msd2`` and the two tops, and for no other block.

Results
-------

The synthesis figures were measured at the slow corner on the synthesized
netlist. Cell counts include the flops, and areas include the macros. The rows
of both tops were measured at commit 9fb578b, whose logic is the delivered one,
with ``CW_PER_SB = 8``. Their worst hold slacks were 67.2 ps (clk_tx), 61.3 ps
(clk_rx) and 66.9 ps (clk_client) in ``qph_gmii_top`` and 67.2, 61.3 and
47.9 ps in ``qph_axis_top``. The rows
of ``qph_tx_framer``, ``qph_mlcc_enc``, ``qph_acq``,
``qph_axis_tx_adapter``, ``qph_msd2``, ``qph_link``, ``qph_mgmt`` and the
submodules of ``qph_mgmt``, ``qph_eq``, and ``qph_bch_dec`` with its three
``fakeram7_256x32`` macros, were measured at commit 34cfb69, with the elastic
buffer of ``qph_msd2`` in flops. The rows of ``qph_msd1`` and the two wrappers
alone (256 x 32 by default) were also measured with their macros in place. The
rows of the eight submodules of ``qph_eq`` and of ``qph_bch_syndrome`` and
``qph_bch_bm`` were measured at commit fc796f5. The other rows are older.

.. list-table:: Synthesis, ``make synth SYNTH_TOP=<top>``
   :header-rows: 1

   * - Top
     - Cells
     - Area (um2)
     - Worst setup slack (ps)
   * - ``qph_gmii_top``
     - 300,713
     - 45,269.7
     - clk_tx 1,392.9, clk_rx 909.1, clk_client 5,794.3
   * - ``qph_axis_top``
     - 305,898
     - 46,480.5
     - clk_tx 1,360.5, clk_rx 923.8, clk_client 5,963.1
   * - ``qph_thp``
     - 16,623
     - 2,061.6
     - clk 1,358.4
   * - ``qph_mlcc_enc``
     - 2,505
     - 397.7
     - clk 1,696.9
   * - ``qph_tx_framer``
     - 3,285
     - 455.8
     - clk 2,017.9
   * - ``qph_pcs_tx``
     - 18,161
     - 2,456.9
     - clk_tx 1,614.7, clk_client 4,568.5
   * - ``qph_acq``
     - 15,690
     - 2,448.7
     - clk 1,184.5
   * - ``qph_timing``
     - 6,502
     - 806.0
     - clk 1,283.5
   * - ``qph_eq``
     - 107,139
     - 13,813.4
     - clk 1,074.5
   * - ``qph_eq_coef``
     - 3,837
     - 605.9
     - clk 2,088.5
   * - ``qph_eq_train``
     - 2,992
     - 350.8
     - clk 1,314.2
   * - ``qph_eq_ffe``
     - 20,080
     - 2,487.6
     - clk 1,086.6
   * - ``qph_eq_fbf``
     - 22,653
     - 2,789.3
     - clk 1,016.9
   * - ``qph_eq_pilot``
     - 103
     - 17.3
     - clk 1,604.0
   * - ``qph_eq_lms``
     - 34,634
     - 4,356.6
     - clk 1,212.8
   * - ``qph_eq_bank``
     - 10,259
     - 1,282.2
     - clk 1,718.3
   * - ``qph_eq_est``
     - 6,524
     - 895.9
     - clk 1,525.5
   * - ``qph_msd1``
     - 1,700
     - 2,297.2
     - clk 1,862.7
   * - ``qph_bch_dec``
     - 40,653
     - 7,042.7
     - clk 2,322.6
   * - ``qph_bch_syndrome``
     - 2,527
     - 376.0
     - clk 2,171.1
   * - ``qph_bch_bm``
     - 19,468
     - 2,601.2
     - clk 2,163.1
   * - ``qph_bch_chien``
     - 5,092
     - 782.1
     - clk 2,103.7
   * - ``qph_msd2``
     - 36,945
     - 5,047.0
     - clk_rx 1,659.3, clk_client 5,733.7
   * - ``qph_link``
     - 8,018
     - 1,122.3
     - clk 1,374.4
   * - ``qph_mgmt``
     - 47,178
     - 7,282.2
     - clk_tx 2,041.1, clk_rx 1,797.2, clk_client 6,272.9
   * - ``qph_regfile``
     - 3,913
     - 524.2
     - clk 2,059.8
   * - ``qph_mdio_slave``
     - 414
     - 63.1
     - clk 2,249.6
   * - ``qph_mgmt_coef``
     - 9,137
     - 1,354.2
     - clk 1,948.6
   * - ``qph_mgmt_eq_adapt``
     - 12,013
     - 1,810.5
     - clk 1,858.7, clk_rx 1,804.4
   * - ``qph_mgmt_eq_cfg``
     - 593
     - 52.2
     - clk 1,694.8
   * - ``qph_mgmt_timing``
     - 2,390
     - 373.4
     - clk 1,989.4, clk_rx 2,063.3
   * - ``qph_mgmt_stats``
     - 7,956
     - 1,286.7
     - clk_tx 1,966.7, clk_rx 2,372.5, clk_client 6,272.9
   * - ``qph_rx_stats`` (since merged into ``qph_stats_rx``)
     - 1,145
     - 195.5
     - clk 2,212.5
   * - ``qph_client_stats`` (since merged into ``qph_stats_client``)
     - 714
     - 118.0
     - clk 6,265.8
   * - ``qph_async_fifo``
     - 1,803
     - 250.3
     - clk_wr 2,038.0, clk_rd 2,015.5
   * - ``qph_cdc_handshake``
     - 494
     - 73.4
     - clk_src 2,147.9, clk_dst 2,368.7
   * - ``qph_cdc_link``
     - 28
     - 5.0
     - clk 2,261.3
   * - ``qph_sync``
     - 5
     - 0.9
     - clk 2,359.9
   * - ``qph_reset_sync``
     - 6
     - 1.0
     - clk 2,372.5
   * - ``qph_ram_1p``
     - 1 (one ``fakeram7_256x32``)
     - 344.0
     - clk 2,243.6
   * - ``qph_ram_1r1w``
     - 83 (two ``fakeregfile_128x64``)
     - 558.0
     - clk 2,182.0
   * - ``qph_axis_tx_adapter``
     - 1,760
     - 241.8
     - clk 1,764.7

The synchronized tx reset drives about 2,100 reset and set pins, and before
placement it is a single buffer (4.9 ns), so no data pin may hang on it.
``qph_mgmt_coef`` once used it as the synchronous reload select of ``taps_q``
and ``taps_set_q``, and both tops then failed clk_tx by 3.4 ns. The select now
comes from a local flop that the tx reset sets. The unit run of ``qph_mgmt``
never showed the path, because there the reset is an input port with an ideal
driver.

Each layout below was made with ``make pnr PNR_TOP=<unit>`` on two cores of a
shared machine, at the commit given in its row. The synthesis and gate-level
runs of this guide were made at commit 9fb578b, whose RTL is the delivered
one. ``syn/elab_hash.sh`` takes the sources of a commit, reads a unit as the
flow does, elaborates and flattens it in Yosys, and hashes the result after
removing unused wires, source positions and internal names. Comments, moved
lines and renamed locals therefore leave the hash unchanged, and a change of
logic alters it. At 61e721c the hash of every unit equalled that at the commit
of its layout. Commit 9fb578b changed the logic of ``qph_pcs_tx``, which was
laid out again, and the instance of the client FIFO in ``qph_msd2``. The hash
of ``qph_msd2`` moved because Yosys numbers the internal names in another
order, so ``syn/elab_equiv.sh`` proves the two netlists equivalent instead
(7,385 equivalence cells proven, none unproven). It fails on ``qph_pcs_tx``
across the same two commits, as it must. The units of ``qph_mgmt`` read the
changed package and keep their hashes, and no other unit imports a changed
file. Every row therefore holds for the delivered RTL.

.. code-block:: sh

   syn/elab_hash.sh 61e721c qph_link
   syn/elab_hash.sh fc796f5 qph_ram_1p DEPTH 741 WIDTH 8
   syn/elab_equiv.sh 602319f 9fb578b qph_msd2

Every run in the table passed: no routing DRC violation in the report or in
the router's count, no unrouted signal net, and no negative setup, hold,
recovery or removal slack at either corner. The ``qph_thp`` run predates the
count of unrouted nets. It was made before commit eedb37d, which recorded its
figures, and ``qph_thp.sv`` has not changed since. The cell count after layout
includes the buffers of placement, clock tree and hold repair, and leaves out
tap and filler cells. Run time is the wall time of ``make pnr`` at a load
average of about 10 to 18 on 8 cores, and peak memory is that of the largest
step in the flow log. Recovery and removal are the checks of the reset pins,
and a unit with several clocks lists its setup and hold slacks per clock.

.. list-table:: Layout, ``make pnr PNR_TOP=<unit>``
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Recovery WC / BC (ps)
     - Removal WC / BC (ps)
     - Run time
     - Peak memory
   * - ``qph_thp``
     - eedb37d
     - 17,334
     - 1,355.8 / 2,010.8
     - 40.1 / 25.0
     - 2,037.7 / 2,264.2
     - 43.6 / 84.2
     - just under 1 h
     - 5 GB
   * - ``qph_mlcc_enc``
     - 34cfb69
     - 2,767
     - 1,573.1 / 1,725.7
     - 21.8 / 25.1
     - 2,254.0 / 2,356.4
     - 4.4 / 79.0
     - 26 min
     - 1.8 GB
   * - ``qph_pcs_tx``
     - 9fb578b
     - 19,709
     - clk_client 4,370.9 / 4,604.4, clk_tx 1,417.1 / 1,650.6
     - clk_client 64.4 / 28.1, clk_tx 61.5 / 26.7
     - 2,332.0 / 2,402.4
     - 44.1 / 87.9
     - 94 min
     - 6.3 GB
   * - ``qph_tx_framer``
     - 60d0c01
     - 4,037
     - 2,009.4 / 2,250.1
     - 29.2 / 33.0
     - 2,047.7 / 2,274.1
     - 35.9 / 92.5
     - 14 min
     - 1.8 GB
   * - ``qph_acq``
     - b2c23e4
     - 15,817
     - 1,215.5 / 1,892.6
     - 48.6 / 24.6
     - 2,251.6 / 2,381.3
     - 49.2 / 92.5
     - 36 min
     - 5.1 GB
   * - ``qph_timing``
     - 60d0c01
     - 12,461
     - 217.5 / 1,449.7
     - 31.9 / 33.1
     - 1,898.5 / 2,225.0
     - 37.1 / 83.3
     - 31 min
     - 3.8 GB
   * - ``qph_msd1``, 6 ``fakeram7_128x64``
     - 78e0fdd
     - 2,204
     - 1,954.3 / 2,227.1
     - 20.4 / 14.9
     - 2,409.9 / 2,452.3
     - 25.7 / 75.9
     - 13 min
     - 2.2 GB
   * - ``qph_msd2``
     - 794557a
     - 37,947
     - clk_client 5,540.7 / 6,030.3, clk_rx 1,694.6 / 2,147.2
     - clk_client 62.1 / 27.8, clk_rx 58.0 / 23.9
     - 2,036.4 / 2,282.3
     - 65.2 / 79.1
     - 1 h 49 min
     - 11.1 GB
   * - ``qph_link``, 20 % utilization
     - e689d2f
     - 12,035
     - 1,271.5 / 1,581.6
     - 34.5 / 24.7
     - 2,023.5 / 2,281.0
     - 56.8 / 83.9
     - 32 min
     - 4.9 GB
   * - ``qph_bch_syndrome`` (in ``qph_bch_dec``)
     - fc796f5
     - 2,755
     - 1,968.9 / 2,221.7
     - 49.3 / 52.7
     - 2,565.1 / 2,512.5
     - 28.4 / 88.1
     - 14 min
     - 1.8 GB
   * - ``qph_bch_bm`` (in ``qph_bch_dec``)
     - b2c23e4
     - 19,045
     - 1,665.2 / 2,036.6
     - 37.5 / 46.8
     - 2,474.5 / 2,487.4
     - 64.2 / 92.4
     - 53 min
     - 5.9 GB
   * - ``qph_bch_chien`` (in ``qph_bch_dec``)
     - fc796f5
     - 5,139
     - 1,880.3 / 2,191.6
     - 45.7 / 30.5
     - 2,554.4 / 2,514.7
     - 17.1 / 81.0
     - 18 min
     - 2.5 GB
   * - ``qph_ram_1p`` with ``DEPTH 741 WIDTH 8``, 3 ``fakeram7_256x32`` (in ``qph_bch_dec``)
     - fc796f5
     - 168
     - 2,033.5 / 2,136.3
     - 74.0 / 56.2
     - no reset
     - no reset
     - 6 min
     - 1.3 GB
   * - ``qph_eq_coef`` (in ``qph_eq``)
     - fc796f5
     - 5,242
     - 1,862.1 / 2,183.0
     - 49.2 / 47.5
     - 2,200.2 / 2,353.9
     - 31.1 / 93.5
     - 21 min
     - 2.1 GB
   * - ``qph_eq_train`` (in ``qph_eq``), 20 % utilization
     - 60d0c01
     - 4,022
     - 1,192.3 / 1,547.9
     - 56.7 / 38.3
     - 2,099.9 / 2,298.8
     - 29.4 / 88.1
     - 13 min
     - 2.0 GB
   * - ``qph_eq_ffe`` (in ``qph_eq``)
     - b2c23e4
     - 20,009
     - 751.2 / 1,690.8
     - 47.0 / 25.2
     - 2,242.0 / 2,353.7
     - 56.6 / 95.2
     - 44 min
     - 5.7 GB
   * - ``qph_eq_fbf`` (in ``qph_eq``)
     - c26ca0e
     - 22,224
     - 1,027.5 / 1,830.7
     - 29.6 / 28.5
     - 2,323.7 / 2,414.1
     - 69.4 / 97.6
     - 1 h 0 min
     - 6.4 GB
   * - ``qph_eq_pilot`` (in ``qph_eq``)
     - fc796f5
     - 150
     - 1,419.0 / 1,653.3
     - 78.6 / 37.6
     - 2,387.6 / 2,434.4
     - 67.5 / 113.2
     - 2 min
     - 1.0 GB
   * - ``qph_eq_lms`` (in ``qph_eq``)
     - c26ca0e
     - 34,690
     - 952.5 / 1,894.2
     - 45.9 / 15.5
     - 2,195.0 / 2,351.5
     - 80.3 / 90.3
     - 1 h 37 min
     - 9.9 GB
   * - ``qph_eq_bank`` at 20 % utilization`` (in ``qph_eq``)
     - b2c23e4
     - 13,083
     - 1,727.1 / 2,138.5
     - 36.1 / 41.2
     - 2,078.5 / 2,299.2
     - 69.1 / 85.9
     - 36 min
     - 5.3 GB
   * - ``qph_eq_est`` (in ``qph_eq``)
     - 60d0c01
     - 7,220
     - 1,095.4 / 1,913.6
     - 83.4 / 37.0
     - 1,917.0 / 2,199.8
     - 33.1 / 87.6
     - 21 min
     - 2.5 GB
   * - ``qph_eq_presence`` (in ``qph_eq``)
     - 60d0c01
     - 591
     - 1,650.7 / 2,090.2
     - 96.4 / 42.1
     - 2,391.5 / 2,442.0
     - 82.0 / 115.3
     - 5 min
     - 1.1 GB
   * - ``qph_regfile`` (in ``qph_mgmt``)
     - 60d0c01
     - 5,100
     - 2,022.0 / 2,262.4
     - 18.8 / 30.3
     - 1,918.9 / 2,203.2
     - 15.5 / 85.3
     - 21 min
     - 2.1 GB
   * - ``qph_mdio_slave`` (in ``qph_mgmt``)
     - fdfc9bb
     - 548
     - 2,208.7 / 2,346.3
     - 56.6 / 30.7
     - 2,329.5 / 2,406.0
     - 80.3 / 115.2
     - 7 min
     - 1.2 GB
   * - ``qph_mgmt_coef`` (in ``qph_mgmt``)
     - 60d0c01
     - 11,676
     - 1,539.2 / 2,056.3
     - 32.2 / 38.5
     - 1,990.6 / 2,238.8
     - 32.8 / 82.0
     - 33 min
     - 3.8 GB
   * - ``qph_mgmt_eq_adapt`` (in ``qph_mgmt``)
     - 60d0c01
     - 14,007
     - clk 1,668.3 / 2,063.8, clk_rx 1,286.3 / 1,911.3
     - clk 26.4 / 27.8, clk_rx 42.8 / 29.0
     - 1,857.6 / 2,180.8
     - 28.0 / 76.7
     - 1 h 1 min
     - 4.8 GB
   * - ``qph_mgmt_eq_cfg`` at 6 % utilization`` (in ``qph_mgmt``)
     - 9ca344d
     - 147
     - 1,614.5 / 1,735.6
     - 83.5 / 37.0
     - 2,504.1 / 2,485.5
     - 89.3 / 116.4
     - 3 min
     - 1.3 GB
   * - ``qph_mgmt_timing`` (in ``qph_mgmt``)
     - 60d0c01
     - 3,887
     - clk 1,893.5 / 2,206.3, clk_rx 2,011.1 / 2,255.3
     - clk 42.3 / 30.2, clk_rx 67.0 / 30.4
     - 2,127.5 / 2,297.4
     - 13.2 / 84.4
     - 15 min
     - 1.9 GB
   * - ``qph_mgmt_stats`` (in ``qph_mgmt``)
     - b2c23e4
     - 7,883
     - clk_client 5,306.0 / 5,894.3, clk_rx 1,937.6 / 2,224.7, clk_tx 1,431.8 / 1,998.5
     - clk_client 66.7 / 29.4, clk_rx 67.8 / 30.4, clk_tx 43.9 / 26.8
     - 1,972.3 / 2,211.5
     - 14.6 / 75.6
     - 32 min
     - 3.8 GB
   * - ``qph_stats_rx`` (in ``qph_mgmt``)
     - 60d0c01
     - 2,466
     - 2,129.7 / 2,307.2
     - 13.0 / 36.7
     - 1,940.6 / 2,218.3
     - 21.4 / 84.3
     - 7 min
     - 1.5 GB
   * - ``qph_stats_client`` (in ``qph_mgmt``)
     - 61e721c
     - 3,413
     - 6,076.7 / 6,247.9
     - 94.6 / 41.7
     - 5,994.4 / 6,221.7
     - 269.7 / 331.8
     - 6 min
     - 1.7 GB
   * - ``qph_ram_1r1w``, 2 ``fakeregfile_128x64`` at 25 % utilization``
     - be7ad45
     - 358
     - 2,069.2 / 2,152.9
     - 80.8 / 65.4
     - no reset
     - no reset
     - 5 min
     - 1.7 GB
   * - ``qph_axis_rx_adapter``, 2 ``fakeregfile_64x64``
     - 78e0fdd
     - 1,511
     - 1,757.2 / 1,805.0
     - 24.5 / 1.5
     - 2,316.2 / 2,417.3
     - 13.6 / 79.5
     - 7 min
     - 1.6 GB
   * - ``qph_axis_tx_adapter``
     - 78e0fdd
     - 1,777
     - 1,698.9 / 1,779.2
     - 85.4 / 39.3
     - 2,418.7 / 2,451.8
     - 19.8 / 81.9
     - 7 min
     - 1.6 GB

The removal check of ``qph_mlcc_enc`` at WC ends at a remainder flop of the
BCH encoder, and the worst hold path of ``qph_axis_rx_adapter`` at BC ends at
a write-data pin of a register file. The worst setup path of ``qph_pcs_tx`` runs from the input ``link_up_i``
to the output ``client_frame_drop_o[5]`` in both domains, and its worst hold
paths are in the synchronizers of its FIFO.

Both adapters of variant B run on the client clock in ``qph_axis_top``, but
their own clock port is ``clk_i``, so they are laid out at the line period of
3,077 ps. That is the tighter case. ``qph_axis_top`` itself, whose tx reset
hold of ``tready`` changed at 61e721c, is timed only by ``make synth``, like
the other glue logic between the units.

Every unit and every submodule of the layout units is laid out. The wrappers
and synchronizers of ``rtl/common`` are laid out only inside the units that
contain them.

Gate-level results
~~~~~~~~~~~~~~~~~~

``make gates`` synthesized both tops of commit 9fb578b, whose logic is the
delivered one, with ``CW_PER_SB = 1`` and ran every check on the netlists. The machine was
shared with layouts and other runs, so the times below are long. The cell
counts are standard cells without the macros, and the area includes the
macros.

.. list-table:: Netlists of ``make gates``
   :header-rows: 1

   * - Top
     - Cells
     - Macros
     - Area (um2)
     - Synthesis (min)
     - Yosys memory (GB)
   * - ``qph_gmii_top``
     - 299,771
     - 6 ``fakeram7_128x64``, 3 ``fakeram7_256x32``
     - 45,187.1
     - 26.8
     - 1.30
   * - ``qph_axis_top``
     - 305,449
     - 6 ``fakeram7_128x64``, 3 ``fakeram7_256x32``, 2 ``fakeregfile_64x64``
     - 46,420.5
     - 24.8
     - 1.34

.. list-table:: Gate-level checks, ``make gates``
   :header-rows: 1

   * - Check
     - Target
     - Result
   * - ``qph_gmii_top``, reset from unknown state in Icarus
     - every control output known after reset
     - pass: control and data outputs known in all 4,000 samples. At commit
       b2c23e4, a copy of the testbench that forces ``gmii_rx_dv_o`` to ``x``
       for 20 ns failed with 6 unknown samples.
   * - ``qph_gmii_top``, ``top/b2b_short`` with instance A from the netlist
     - the case passes
     - pass: 51 frames from A to B and 55 from B to A, all intact, and 13
       blocks of each end's line words (394,576 words) equal to the C model.
       At commit b2c23e4, a copy of the converted netlist in which the flop
       of ``u_dec65.data_q[20]`` takes its data inverted, built and run by
       hand with the commands of the script, failed the case with all 55
       frames from B to A corrupted.
   * - ``qph_axis_top``, reset from unknown state in Icarus
     - every control output known after reset
     - pass: control and line outputs known in all 4,000 samples, and
       ``m_axis_tvalid_o`` low in all of them. At commit 05a5c3f, a copy of
       the testbench with ``rst_client_n_i`` left unconnected failed with all
       4,000 samples unknown (``m_axis_tvalid_o``, ``m_axis_tlast_o``,
       ``m_axis_tuser_o`` and the four status pulses).
   * - ``qph_axis_top``, ``top_axis/b2b_short`` with instance A from the
       netlist
     - the case passes
     - pass: 44 frames from A to B and 48 from B to A, all intact, and
       13 blocks of each end's line words (394,576 words) equal to the C
       model. At commit 05a5c3f, a copy of the converted netlist in which the
       flop of ``u_rx_adapter.m_axis_tdata_o[20]`` takes its data inverted
       failed the case with all frames from B to A corrupted.

The steps of ``make gates`` after synthesis took the time and memory below,
each under the default cap of ``QPH_GATE_MEM_KB``. The flattened netlists
have 679,252 gates and flops (``qph_gmii_top``) and 684,921
(``qph_axis_top``).

.. list-table:: Steps of ``make gates`` after synthesis
   :header-rows: 1

   * - Step
     - ``qph_gmii_top`` time (s)
     - ``qph_gmii_top`` largest process (MB)
     - ``qph_axis_top`` time (s)
     - ``qph_axis_top`` largest process (MB)
   * - Icarus build (``iverilog``)
     - 40
     - 3,414
     - 38
     - 3,475
   * - reset run (``vvp``)
     - 848
     - 1,278
     - 1,540
     - 1,301
   * - cells reduced and proved (three Yosys runs)
     - 25
     - 88
     - 121
     - 88
   * - netlist flattened (Yosys)
     - 191
     - 4,353
     - 252
     - 4,418
   * - verilation with the netlist
     - 344
     - 3,665
     - 498
     - 3,764
   * - C++ compile, two jobs
     - 665
     - 588
     - 635
     - 800
   * - ``b2b_short`` (1.8 ms of simulated time)
     - 528
     - 21
     - 481
     - 21

Every step runs under its own cap. In a run on ``qph_gmii_top`` at commit
b2c23e4, sampled every 10 s, the processes never used more than 4.4 GB
together, during the flattening in Yosys.

The synthesized netlist is reused while it is newer than every file of
``rtl/``, ``syn/config.mk`` and ``syn/constraints.sdc``. At commit 05a5c3f,
on a less loaded machine, a run without changes there took about 24 min for
``qph_gmii_top`` and 25 min for ``qph_axis_top``, and synthesis added 15.5
and 12.7 min.

THP loop
~~~~~~~~

The one-cycle THP loop runs from ``x_q`` through the buffer tree of its fanout,
the product with the negated first tap, the three-input add and the enable mux
back to ``x_q``. The chain update starts from the same ``x_q``. Both are
listed in ``syn/paths.txt``, so ``make synth`` and ``make pnr`` fail if either
has negative slack.

.. list-table:: THP loop at the slow corner
   :header-rows: 1

   * - Path
     - Measured by
     - Start
     - End
     - Arrival (ps)
     - Slack (ps)
   * - ``thp_loop``
     - ``make synth SYNTH_TOP=qph_thp``
     - ``x_q[2]``
     - ``x_q[8]``
     - 1,186.5
     - 1,856.1
   * - ``thp_chain``
     - ``make synth SYNTH_TOP=qph_thp``
     - ``x_q[3]``
     - ``acc_q`` bit 127
     - 1,227.8
     - 1,808.1
   * - ``thp_loop``
     - ``make synth``
     - ``u_core.u_thp.x_q[6]``
     - ``u_core.u_thp.x_q[8]``
     - 1,601.2
     - 1,440.3
   * - ``thp_loop``
     - ``make synth SYNTH_TOP=qph_axis_top``
     - ``u_core.u_thp.x_q[2]``
     - ``u_core.u_thp.x_q[8]``
     - 1,627.4
     - 1,414.0
   * - ``thp_loop``
     - ``make pnr PNR_TOP=qph_thp``
     - ``x_q[5]``
     - ``x_q[8]``
     - 1,709.6
     - 1,480.8
   * - ``thp_chain``
     - ``make pnr PNR_TOP=qph_thp``
     - ``x_q[1]``
     - ``acc_q`` bit 100
     - 1,821.7
     - 1,355.8

A routed arrival includes the clock network delay at the launching flop
(138.8 ps for the loop and 141.9 ps for the chain).
