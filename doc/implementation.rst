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

Memories above the flow limit of 4,096 bits are cut to one row in this step,
so the logic around them is timed while the RAM wrapper has no macro. The
run lists them, and the cell counts of those units leave the array out.

Running layout
--------------

``make pnr`` runs the stock flow from synthesis to the final layout for the top
named by ``PNR_TOP`` (``qph_thp`` by default), with two cores. It then loads the
final database with its extracted parasitics and checks it at both corners.

.. code-block:: sh

   make pnr PNR_TOP=qph_thp
   make pnr PNR_TOP=qph_bch_chien

``make pnr`` fails when the router leaves a DRC violation, when a setup, hold,
recovery or removal check has negative slack at either corner, and when a path
of ``syn/paths.txt`` has negative slack. The path reports are in
``build_syn/<top>/pnr/timing.rpt``. ``make pnr`` is not part of the checks run
on every change because a layout takes far longer than they allow.

The layout of ``qph_thp`` took just under an hour on two cores, with a peak of
5 GB in the detailed router. A block past 40,000 cells is therefore laid out
unit by unit from the same configuration and constraints. This holds for both full tops, for ``qph_eq`` and for
``qph_bch_dec``, whose submodules are in ``rtl/qph_units.f`` and can be named in
``PNR_TOP`` directly. A smaller ``CW_PER_SB`` does not help, because it changes
only a few counters and compares. Top-level parameters can still be set for a
layout with ``PNR_PARAMS`` as name and value pairs, for example
``PNR_PARAMS="CW_PER_SB 1"``, and such a run is kept in its own folder
(``build_syn/<top>/pnr_CW_PER_SB_1``).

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
     - 3,077, or 8,000 for ``qph_client_stats``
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

Arrays over 4,096 bits must be built from the fakeram macros of the platform
through the RAM wrappers ``qph_ram_1p`` and ``qph_ram_1r1w``. The macros then
go into ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``. No array has a macro yet.
The arrays below are over the limit.

.. list-table:: Arrays over 4,096 bits
   :header-rows: 1

   * - Unit
     - Array
     - Words x bits
     - Bits
     - Note
   * - ``qph_msd1``
     - ``qph_msd1_l2buf`` through ``qph_ram_1p``
     - 741 x 40
     - 29,640
     - one-port, one bit wider than the deepest macro (2,048 x 39)
   * - ``qph_bch_dec``
     - hard-bit buffer through ``qph_ram_1p``
     - 741 x 8
     - 5,928
     - one-port
   * - ``qph_msd2``
     - elastic buffer in ``qph_async_fifo``
     - 64 x 87
     - 5,568
     - two clocks and a read without a register, which no platform macro has
   * - ``qph_axis_top``
     - ``qph_axis_rx_adapter`` through ``qph_ram_1r1w``
     - 64 x 74
     - 4,736
     - one read and one write port, wider than the 64-bit register files
   * - ``qph_ram_1p``, ``qph_ram_1r1w`` alone
     - default parameters
     - 256 x 32
     - 8,192
     - only when synthesized alone

Until the macros are in place, ``make pnr`` stops in synthesis for these units
and for every top that contains them, because the flow refuses an array over
the limit.

Results
-------

The synthesis figures were measured at the slow corner on the synthesized
netlist, with the arrays listed above cut to one row. Cell counts include the
flops. The figures of the two full tops were measured before the equalizer
adaptation was added, which grew ``qph_eq`` by about 60,000 cells, and have not
been measured again.

.. list-table:: Synthesis, ``make synth SYNTH_TOP=<top>``
   :header-rows: 1

   * - Top
     - Cells
     - Area (um2)
     - Worst setup slack (ps)
   * - ``qph_gmii_top``
     - 169,346
     - 24,256.8
     - clk_tx 818.3, clk_rx 1,282.8, clk_client 6,142.1
   * - ``qph_axis_top``
     - 172,890
     - 24,740.6
     - clk_tx 818.3, clk_rx 1,300.3, clk_client 6,020.1
   * - ``qph_thp``
     - 16,623
     - 2,061.6
     - clk 1,358.4
   * - ``qph_mlcc_enc``
     - 2,505
     - 397.7
     - clk 1,696.9
   * - ``qph_tx_framer``
     - 3,491
     - 471.9
     - clk 2,032.8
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
     - 104,977
     - 13,684.9
     - clk 1,149.3
   * - ``qph_msd1``
     - 1,406
     - 225.1
     - clk 2,141.0
   * - ``qph_bch_dec``
     - 40,133
     - 5,990.5
     - clk 2,322.6
   * - ``qph_bch_chien``
     - 5,092
     - 782.1
     - clk 2,103.7
   * - ``qph_msd2``
     - 6,343
     - 937.4
     - clk_rx 1,780.3, clk_client 6,257.6
   * - ``qph_link``
     - 5,161
     - 714.1
     - clk 1,849.5
   * - ``qph_mgmt``
     - 23,742
     - 3,598.9
     - clk_tx 2,135.5, clk_rx 2,096.9, clk_client 6,286.3
   * - ``qph_rx_stats``
     - 1,145
     - 195.5
     - clk 2,212.5
   * - ``qph_client_stats``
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
     - 284
     - 41.4
     - clk 2,233.1
   * - ``qph_ram_1r1w``
     - 211
     - 36.6
     - clk 2,203.1

The layout of ``qph_thp`` routed with no DRC violation and positive slack in
every check at both corners. The cell count after layout includes the buffers of placement, clock tree and hold
repair, and leaves out tap and filler cells.

.. list-table:: Layout of ``qph_thp``, ``make pnr PNR_TOP=qph_thp``
   :header-rows: 1

   * - Figure
     - WC
     - BC
   * - cells
     - 17,334
     - 17,334
   * - worst setup slack (ps)
     - 1,355.8
     - 2,010.8
   * - worst hold slack (ps)
     - 40.1
     - 25.0
   * - worst recovery slack (ps)
     - 2,037.7
     - 2,264.2
   * - worst removal slack (ps)
     - 43.6
     - 84.2
   * - routing DRC violations
     - 0
     - same layout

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
     - ``u_core.u_thp.x_q[3]``
     - ``u_core.u_thp.x_q[8]``
     - 1,576.9
     - 1,464.6
   * - ``thp_loop``
     - ``make synth SYNTH_TOP=qph_axis_top``
     - ``u_core.u_thp.x_q[1]``
     - ``u_core.u_thp.x_q[8]``
     - 1,506.5
     - 1,534.8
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
