Synthesis and timing
====================

We synthesize the full-size /D design (``aqf_ftl_d`` with its default
geometry: 16 channels of 4 dies, 2,048 superblocks and the 64 KiB map cache)
with Yosys through the stock OpenROAD flow, and time the netlist with OpenSTA
at the slow ASAP7 corner against the 3.0 ns clock. The layout run uses the
same flow configuration (``syn/config.mk``) and constraints
(``syn/constraints.sdc``), so a path that fails here fails there too, only
later.

Running
-------

``make synth`` runs the flow in ``build/syn`` and prints a summary. The files
are:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``syn/config.mk``
     - Flow configuration, shared with the layout run
   * - ``syn/constraints.sdc``
     - Clock, port delays and the one timing exception
   * - ``syn/sta.tcl``
     - OpenSTA script that writes the timing report
   * - ``syn/read_reports.py``
     - Reads the cell statistics and the timing report and prints the
       summary
   * - ``syn/syn.mk``
     - The ``synth`` target

The results land in ``build/syn``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``results/asap7/aqf_ftl_d/base/1_2_yosys.v``
     - Netlist
   * - ``reports/asap7/aqf_ftl_d/base/synth_stat.txt``
     - Cells by kind and area (Yosys)
   * - ``reports/asap7/aqf_ftl_d/base/timing.rpt``
     - WNS, TNS, the worst paths and the worst path of every unit
   * - ``reports/asap7/aqf_ftl_d/base/timing.paths.rpt``
     - Full text of the five worst paths
   * - ``logs/asap7/aqf_ftl_d/base/1_2_yosys.log``
     - Yosys log, with run time and peak memory on its last line
   * - ``summary_base.txt``
     - The summary printed by ``make synth``

The summary script fails when a report or one of its sections is missing, or
when a line in a section does not parse, so a broken run can never pass as a
clean one. A reduced geometry is built with ``SYN_DEFINES``, for example
``make synth SYN_DEFINES="AQF_CHANNELS=2 AQF_SUPERBLOCKS=32"``. It goes to the
``reduced`` variant folders and leaves the full-size results alone.

Flow settings
-------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - The RTL uses SystemVerilog that the built-in reader does not take
   * - ``SYNTH_ARGS``
     - ``-noabc -nofsm``
     - The flow runs ABC itself after mapping the flops. FSM extraction ran
       for over 12 minutes at full size without finishing, so state
       registers keep their RTL encoding.
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 8192
     - The 256-entry LPN arrays of the intake and of the hazard table are
       flops of up to 8,192 bits, read all at once or by several ports
   * - ``ADDITIONAL_LEFS``, ``ADDITIONAL_LIBS``
     - The macros below
     - Arrays over 4,096 bits are tiled by ``aqf_ram_1p`` and ``aqf_ram_2p``
   * - ``CORNER``, ``CORNERS``
     - ``WC``, ``WC BC``
     - Synthesis maps at the slow corner, layout checks hold at the fast one
   * - ``ADDER_MAP_FILE``
     - empty
     - Adders are left to ABC rather than mapped to the full-adder cells
   * - ``MACRO_PLACE_HALO``
     - 2 2
     - Layout only
   * - ``GDS_ALLOW_EMPTY``
     - ``fake.*``
     - The macros have no layout of their own

Constraints
-----------

There is one clock, ``clk_i``, with a period of 3,000 ps. Every other port
except ``rst_ni`` gets an input or output delay relative to ``clk_i``, with the
maximum and minimum given separately:

.. list-table::
   :header-rows: 1

   * - Ports
     - Maximum delay
     - Minimum delay
     - Drive or load
   * - Inputs
     - 1,200 ps
     - 0 ps
     - ``BUFx2_ASAP7_75t_R``
   * - Outputs
     - 1,200 ps
     - 0 ps
     - 2 fF

The maximum leaves the neighbouring block 40% of the period on its side of
the interface, and the minimum of 0 ps assumes that it launches and captures
on the same edge with no delay of its own, which is the hardest case for hold.

The only timing exception is a false path from ``rst_ni``. The reset is
asynchronous and goes only to the clear pins of ``aqf_rst_sync``, whose
output releases the rest of the design on the clock.

Before placement we time data pins only. The synchronized reset is one
unbuffered net to every flop, so recovery and removal checks on the clear
pins mean nothing until the layout run has buffered it. ``syn/sta.tcl``
turns them off, and it does so outside the SDC so that the layout run still
checks them.

Macros
------

At full size the RAM wrappers place 1,520 macros of six kinds. The counts
below come from elaborating the design with the macro Liberty files as black
boxes.

.. list-table::
   :header-rows: 1

   * - Macro
     - Count
     - Where
   * - ``fakeregfile_128x64``
     - 1,234
     - Allocator pending table (1,024) and summaries (32), block manager
       free FIFO, records and min-tree (78), intake handles and sequence
       numbers (66), die scheduler descriptors, links and ring (32), map
       miss pool (2)
   * - ``fakeram_512x8``
     - 256
     - Allocator completion handles
   * - ``fakeram7_2048x39``
     - 8
     - Map cache banks
   * - ``fakeram7_256x32``
     - 8
     - Map cache tags
   * - ``fakeram7_256x256``
     - 8
     - Block manager retired bitmap
   * - ``fakeregfile_64x64``
     - 6
     - Map write-back buffer (4), block manager min-tree (2)

The allocator alone holds 1,312 of them. A floorplan with that many macros
is not practical, so the layout run has to use a reduced geometry until the
allocator tables are reshaped into fewer, deeper arrays.

Results
-------

The full-size run is limited by ABC. Reading, elaboration and the coarse
passes take about 22 minutes and at most 6.2 GB, after which ABC gets a
197 MB netlist. With the flow's timing script (``abc_speed.script``, five
mapping rounds) ABC had not finished after 22 minutes, and neither had a
second run with ``ABC_AREA=1`` (one mapping pass) after 19 minutes, so no
cell count, area or timing figure exists yet for the full-size design. The
total run is past 45 minutes.

A reduced geometry does not help much. With the test geometry of the unit
testbenches (``AQF_CHANNELS=2``, ``AQF_DIES_PER_CHANNEL=2``, ``AQF_PLANES=2``,
``AQF_PAGES_PER_BLOCK=16``, ``AQF_SUPERBLOCKS=32``, ``AQF_MAP_SETS=16``,
``AQF_DESCRIPTORS=64``) ABC still gets a 99 MB netlist and ran for over
24 minutes without finishing, because the 256-entry hazard table and the
intake arrays do not shrink with the geometry.

.. list-table::
   :header-rows: 1

   * - Figure
     - Full size
   * - Cells, area
     - Not obtained (ABC unfinished)
   * - Macros
     - 1,520, from elaboration (see above)
   * - WNS, TNS at the slow corner
     - Not obtained
   * - Run time to ABC
     - 22 minutes
   * - Peak memory before ABC
     - 6.2 GB

Failing paths
-------------

No path has been timed yet, so no failing path can be named. The owners
should still look at two structures that are likely to need a cut at
3.0 ns. They are read from the RTL, not measured.

.. list-table::
   :header-rows: 1

   * - Unit
     - Structure
     - Concern
   * - Intake
     - ``lpn_q`` read at completion
     - A 256:1 multiplexer over 32-bit entries, followed by a 32-bit add
       (``lpn_q[cpl_tag_q] + worst_q[cpl_tag_q]``) in the same cycle
   * - Hazard table
     - Compare 1
     - 256 range compares of 31-bit LPNs in one stage, then the reduction
       into the dependency row
