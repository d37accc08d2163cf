Synthesis and timing
====================

We synthesize the full-size /D design (``aqf_ftl_d`` with its default
geometry: 16 channels of 4 dies, 2,048 superblocks and the 64 KiB map cache)
with Yosys through the stock OpenROAD flow, and time the netlist with OpenSTA
at the slow ASAP7 corner against the 3.0 ns clock. The design is built bottom
up. Each unit of ``aqf_ftl_core`` is synthesized alone as the top, at full
size and with the same flow configuration (``syn/config.mk``) and constraints
(``syn/constraints.sdc``). The top and the core glue are synthesized with the
units as black boxes, and OpenSTA links all the netlists into one
``aqf_ftl_d`` and times it as a whole, so paths between units are timed too.

Running
-------

``make -j3 synth`` builds every unit, the glue and the timing of the whole
design in ``build/syn`` and prints a summary. Each unit runs on one core, so
``-j3`` runs three at a time. One unit alone is built and timed with
``make synth-unit-aqf_intake``, for example. A reduced geometry is built with
``SYN_DEFINES``, for example ``make -j3 synth SYN_DEFINES="AQF_CHANNELS=2
AQF_SUPERBLOCKS=32"``, and its folders get a ``reduced_`` prefix so that the
full-size results stay.

A unit target asks the flow for the unit's netlist
(``results/asap7/aqf_ftl_d/<unit>/1_2_yosys.v``) and not for its ``synth``
target. The flow's rule for the netlist names the netlist and its SDC as two
targets of one recipe, so under ``make -j`` the ``synth`` target ran that
recipe twice at once, and every unit was synthesized by two Yosys processes
side by side, writing the same files and log. The last full-size run, on the
revision before the registered RAM inputs, still did that (it shows two Yosys processes for
each unit, with the second start in its log), so its units took two job
slots each and ``-j4`` built only two units at a time.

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
     - Adds up the cell statistics of the top and the units, reads the
       timing report and prints the summary
   * - ``syn/syn.mk``
     - The ``synth``, ``synth-units`` and ``synth-unit-<unit>`` targets

The results land in ``build/syn``, in one variant folder per unit
(``aqf_intake`` for example), ``glue`` for the top and ``aqf_ftl_d`` for the
timing of the whole design:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``results/asap7/aqf_ftl_d/<variant>/1_2_yosys.v``
     - Netlist of a unit or of the glue
   * - ``results/asap7/aqf_ftl_d/glue/aqf_ftl_d.v``
     - Glue netlist as OpenSTA reads it
   * - ``reports/asap7/aqf_ftl_d/<variant>/synth_stat.txt``
     - Cells by kind and area (Yosys)
   * - ``reports/asap7/aqf_ftl_d/<variant>/timing.rpt``
     - WNS, TNS, the worst paths, the worst path and the failing endpoints of
       every unit, and the macro input nets
   * - ``reports/asap7/aqf_ftl_d/<variant>/timing.paths.rpt``
     - Full text of the five worst paths
   * - ``logs/asap7/aqf_ftl_d/<variant>/1_2_yosys.log``
     - Yosys log, with run time and peak memory on its last line
   * - ``summary_<variant>.txt``
     - The summary printed by make

The timing script also checks the macro inputs. The architecture asks for
every macro bank to have its own registered address, write enable and data,
so that no net drives more than 64 macro pins before placement. For every
data input of every macro (the clock pins aside) it finds the driving net,
counts the macro pins on it and follows it back through buffers and
inverters. The report lists every net to more than 64 macro pins
(``SYN_MACRO_FANOUT``) and every net that does not come straight from a flop,
with the first macro pin it reaches. A tie cell is not counted. A port
counts as not registered in a unit run, because the flop is in another unit,
so the whole-design run is the one that decides.

The summary script fails when a report or one of its sections is missing,
when a line in a section does not parse, when the cell kinds do not add up to
the cell count, or when the failing endpoints per unit do not add up to the
total. A broken run therefore never passes as a clean one.

Why bottom up
-------------

The flow maps the logic to cells with ABC after the flops are mapped, and
``SYNTH_ARGS = -noabc`` only removes the ``abc -fast`` pass inside
``synth``. The final ABC run uses the flow's timing script
(``abc_speed.script``, five rounds of restructuring and mapping).

The flat full-size netlist is about 3.1 million generic gates before ABC.
We measured this with Yosys on the elaborated design (``proc``, ``memory``,
``memory_map`` and ``techmap`` with the hierarchy kept, about six minutes):

.. list-table::
   :header-rows: 1

   * - Module
     - Gates after ``techmap``
     - Flops
   * - Hazard table (``aqf_hazard``)
     - 693,353
     - 83,018
   * - Allocator pending table (``aqf_alloc_pend``)
     - 506,110
     - 40,454
   * - Round-robin arbiters, all instances
     - 243,403
     - 
   * - Intake (``aqf_intake``)
     - 173,294
     - 13,888
   * - FIFOs, all instances
     - 167,071
     - 
   * - Die scheduler channels, all 16
     - 151,200
     - 
   * - Intake pickers, all 5
     - 150,565
     - 
   * - Map pipeline (``aqf_map_pipe``)
     - 135,638
     - 9,488

ABC got this as one 197 MB netlist and did not finish in over 20 minutes,
with either script. Two changes bring the time down. With
``SYNTH_HIERARCHICAL = 1`` every module above ``SYNTH_MINIMUM_KEEP_SIZE``
(1,000 NAND2 equivalents on ASAP7) keeps its hierarchy and ABC maps one module
at a time. Building the units as separate runs then lets three of them map in
parallel. The slow modules are still slow on their own. The allocator pending
table took about 18 minutes in ABC, the hazard table about 16 minutes, and
the map pipeline, which is 514 AND levels deep as ABC reads it, about 40
minutes. These times were taken on a loaded machine.

On the reshaped design ABC ran for over an hour on each of the allocator
pending module (``aqf_alloc_pend``) and the map pipeline (``aqf_map_pipe``)
without finishing. To see why, we elaborated each module alone with Yosys
(``proc``, ``opt``, ``memory``, ``techmap``, its submodules flattened in),
counted the gates by RTL source line, and ran the commands of the ABC speed
script one at a time on the map pipeline's AIG:

.. list-table::
   :header-rows: 1

   * - Module
     - Gates after ``techmap``
     - Flops
     - Where the gates are
   * - ``aqf_alloc_pend``
     - 270,840
     - 58,178
     - The slot headers (``hdr_q``, 16 channels of 32 pool slots of 66
       bits, 33,792 flops) are read at random by the completion (31,600
       gates), the re-issue (23,400), the issue (15,800) and the block
       query (15,800), each through a 512-to-1 multiplexer. The writes into
       the slot state (allocation, the carry counts, which are incremented
       in place through two more such reads, completion and release) take
       about 72,000 gates more.
   * - ``aqf_map_pipe``
     - 132,495
     - 12,570
     - The valid, dirty, busy and pseudo-LRU bits of the 512 sets (7,680
       flops) are written by five separate statements, each at the stage 2
       set and its own way, so every flop gets its own chain of decoded
       write enables.

The map pipeline is 241,247 AIG nodes and 514 levels deep (the any-dirty OR
runs through all 512 sets in one chain). ``&syn2`` took 3 s, ``&if -g``
18 s and ``&nf`` 6 s on it, but ``&dch`` had not finished after 14 minutes
and ``dch`` of the area script had not finished after 30 minutes. The speed
script computes choices six times (``&dch`` once and ``&synch2`` five times)
and the area script once, so neither ABC script of the flow gets through
these modules in reasonable time, and no flow setting splits a module. With
the AIG balanced first (63 levels) ``&dch`` had not finished after 6 minutes
either, so the depth is not the main cause. When the map pipeline writes the whole 15-bit row of its set once,
computed from the stage 2 read, it has 80,814 cells and 116,051 AIG nodes,
and ``&dch`` finishes in 485 s. All these times were taken on a machine
loaded with other builds.

That row version is the one in the full run. ABC read its map pipeline in the full run as
98,756 AND nodes and still 514 levels deep, because the any-dirty OR was
computed in a variable of the reset ``always_ff``, one set after the other.
The slang frontend also warned there, and for the waiter list pointers of
``aqf_map_miss``, that the asynchronous load value was missing, since such
variables become flops with no reset value. Both are now computed in
``always_comb``, the any-dirty OR as a reduction of one flag per set, and
the whole design elaborates without a frontend warning. Elaborated alone
(``proc``, ``memory``, ``techmap``), the map pipeline's longest path went
from 514 cells to 67. It has not been through ABC in this form.

The round-robin arbiter was a large part of the gate count because it
searched the requesters from the last grant with a 32-bit index sum, a
compare and a variable bit select per requester. It now masks the requesters
above the last grant and picks the lowest one with an add and an OR encoder,
which gives the same grant (checked against the old version with a Yosys SAT
miter from reset, 20 cycles at 3 and 4 requesters, 16 at 5, 14 at 8 and 4 at
64).

Flow settings
-------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``SYN_TOP``
     - ``aqf_ftl_d`` or a unit
     - Builds one unit alone at the same geometry, settings and constraints
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - The RTL uses SystemVerilog that the built-in reader does not take
   * - ``SYNTH_ARGS``
     - ``-noabc -nofsm``
     - The flow runs ABC itself after mapping the flops. FSM extraction ran
       for over 12 minutes at full size without finishing, so state
       registers keep their RTL encoding.
   * - ``SYNTH_HIERARCHICAL``
     - 1
     - ABC maps each large module alone, see above. The glue run sets it to 0
       because its black boxes have no size for the keep decision.
   * - ``SYNTH_BLACKBOXES``
     - The units (glue run only)
     - The units come from their own runs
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

Every unit is built with its default parameters, which are the ones that
``aqf_ftl_core`` uses. Optimization across unit boundaries is lost, so a path
between units may be a little slower than in a flat build.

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
A unit built alone gets the same delays on its own ports, so a path from a
unit input to a unit output has 600 ps, which is stricter than inside the
core.

The only timing exception is a false path from ``rst_ni``. The reset is
asynchronous and goes only to the clear pins of ``aqf_rst_sync``, whose
output releases the rest of the design on the clock.

Timing before placement
-----------------------

Before placement we time data pins only. The synchronized reset is one
unbuffered net to every flop, so recovery and removal checks on the clear
pins mean nothing until the layout run has buffered it. ``syn/sta.tcl`` turns
them off, and it does so outside the SDC so that the layout run still checks
them. Hold is reported at the slow corner with ideal clocks, and only the
layout run checks it properly, at the fast corner.

No net is buffered across a kept module boundary either, and a net that
drives hundreds of macro pins can show tens of nanoseconds here. The layout
run adds the buffer tree. So that such a net does not hide the logic behind
it, the report also gives the worst path of every unit on which no net drives
more than 32 pins (``SYN_FANOUT``). Each path row gives the slack, the
arrival, the number of cells and the largest net fanout on the path.

Macros
------

The architecture allows at most 250 macros in all, 64 in the allocator and 8
in the intake, and asks for every macro bank to have its own registered
address, write enable and data. The counts below come from the netlists of
the last run where the unit finished, and from the elaborated netlist
(before ABC) where it did not. Registering the RAM inputs did not change
any count.

.. list-table::
   :header-rows: 1

   * - Unit
     - Macros
     - Source
   * - Allocator
     - 49 ``fakeram7_2048x39`` (three per channel for the unit store, one
       for the summary handles)
     - Elaborated netlist, synthesis not finished
   * - Map engine
     - 8 ``fakeram7_2048x39`` and 8 ``fakeram7_256x32`` (cache data and
       tags), 4 ``fakeregfile_64x64`` (write-back buffer) and 2
       ``fakeregfile_128x64`` (miss pool), 22 in all
     - Unit netlist
   * - Block manager
     - 78 ``fakeregfile_128x64``, 2 ``fakeregfile_64x64`` and 8
       ``fakeram7_256x256``, 88 in all
     - Unit netlist
   * - Die scheduler
     - 32 ``fakeregfile_128x64``
     - Unit netlist of an earlier RTL
   * - Intake
     - 4 ``fakeram7_2048x39`` (handles) and 2 ``fakeregfile_128x64``
       (sequence numbers), 6 in all
     - Unit netlist

That makes 197 macros, within all three limits.

The wrappers ``aqf_ram_1p`` and ``aqf_ram_2p`` pass an access to the macros
in the cycle it is made. When an array spans several macro rows, they
decode each row's enable from the address, so even with registered inputs
those enables come through logic. ``aqf_ram_2p_reg`` registers the row
enables (decoded in front of the register), the address and the data, so
every macro pin comes straight from a flop. A read returns two cycles after
its request instead of one, and because reads and writes pass the same
register, a read still sees exactly the writes requested before its own
cycle. The allocator's unit store registers its macro inputs itself, behind
its own port arbitration, and the intake's handle banks already did. The
allocator's summary handle table (one macro) still takes its request, write
enable, address and data through muxes. The allocator has not been through
the macro check, because it has not finished synthesis. The map engine's
30 such nets are given under Results.

The macro input check of the unit runs found no net to more than 64 macro
pins. The widest are 32 pins in the block manager and 2 in the intake. The
nets that do not come straight from a flop are:

.. list-table::
   :header-rows: 1

   * - Unit
     - Last run before these changes
     - Changed since
     - Left
   * - Block manager
     - 989
     - Min-tree RAMs and the free FIFO behind ``aqf_ram_2p_reg``
     - 394 in a unit run before the free FIFO change (below)
   * - Die scheduler
     - 101
     - Descriptor RAM, free-id ring and link RAM behind
       ``aqf_ram_2p_reg``
     - Not measured, the unit run did not finish
   * - Intake
     - 4 (row enables of the sequence-number register files)
     - Sequence numbers behind ``aqf_ram_2p_reg``
     - Not measured
   * - Allocator
     - Not measured
     - Unit store inputs registered
     - Not measured

The block manager run (RTL with the min-tree change, before the free FIFO
change) left 394 nets. The write data, address and enables of the
retired-block RAM (273 nets) and the write data, row enables and read
address of the record RAM (87 nets) come from the read-modify-write
pipeline, which reads a record at the issue and writes it back from stage
B, so registering them needs a third stage and forwarding over two
operations. The free FIFO's 32 row enables have since moved behind
``aqf_ram_2p_reg``. The last 2 are the read enables of min-tree levels 4
and 5. We followed the first by hand in the netlist: it comes from its own
flop in the wrapper through two buffers, an inverter and three buffers that
ABC put in, and the check follows buffers and inverters only 4 deep, so it
reports logic. The second was not followed.

Results
-------

Slack is setup slack before placement at the slow corner, on data pins
only. Hold is at the slow corner with ideal clocks, so it means little
before the layout run. Each unit is timed with its own ports constrained as
described above, so these slacks include the paths from unit inputs to unit
outputs. All runs shared the machine with other builds.

The figures come from three sets of runs, on different RTL:

* ``make synth -k -j4`` on the revision before the registered RAM inputs
  and the other changes described above (the full run below).
  It still ran every unit's Yosys twice at once (see Running).
* ``make synth-unit-aqf_blkmgr`` and ``make synth-unit-aqf_diesched`` on
  this RTL. The block manager run had the min-tree change but not the free
  FIFO change. The die scheduler run was stopped in ABC on the class lists
  (136,626 AND nodes, 33 levels deep, 27 minutes of CPU time in 44), to
  leave the machine to the full run.
* The unit targets of ``make synth`` on an earlier revision, for the
  units that the full run had not finished.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Area (um\ :sup:`2`)
     - Worst setup slack
     - Hold
     - Yosys wall time
     - Run
   * - ``aqf_regs``
     - 13,048
     - 2,193
     - 0
     - 1,824
     - +139.7 ps
     - met
     - 1:00
     - Full run
   * - ``aqf_rdroute``
     - 1,341
     - 116
     - 0
     - 145
     - +287.2 ps
     - met
     - 0:09
     - Full run
   * - ``aqf_blkmgr``
     - 69,669
     - 10,786
     - 88
     - 53,296
     - +149.4 ps
     - -1.1 ps, 2 endpoints
     - 7:26
     - This RTL, before the free FIFO change
   * - ``aqf_diesched``
     - not finished
     -
     - 32 (elaborated)
     -
     -
     -
     - stopped after 44 minutes in ABC on
       ``aqf_diesched_lists``
     - This RTL
   * - ``aqf_intake``
     - 411,537
     - 39,474
     - 6
     - 64,490
     - +562.3 ps
     - -14.7 ps, 39 endpoints
     - 57:21
     - Earlier unit runs
   * - ``aqf_gc``
     - 99,976
     - 15,561
     - 0
     - 13,487
     - +419.2 ps
     - -14.7 ps, 2 endpoints
     - 7:27
     - Earlier unit runs
   * - ``aqf_errhdl``
     - 13,920
     - 2,283
     - 0
     - 1,911
     - +155.4 ps
     - met
     - 1:01
     - Earlier unit runs
   * - ``aqf_alloc``
     - not finished
     -
     - 49 (elaborated)
     -
     -
     -
     - not started
     - Full run
   * - ``aqf_map_dram``
     - 237,887
     - 29,466
     - 22
     - 61,655
     - -230.9 ps, 7 endpoints
     - -1.1 ps, 2 endpoints
     - 2:01:37
     - Full run

The map engine is the only unit with failing setup endpoints (TNS
-1,504 ps). All 7 are paths from its inputs to its outputs, from
``req_valid_i`` and ``quiesce_i`` to ``req_ready_o`` (20 cells, 2,031 ps),
which get only 600 ps in a unit run, so they are not yet failures inside
the core. Its worst path that ends inside the unit has +641.9 ps, from
``req_valid_i`` to the read address of the miss pool. Its macro check
found 30 nets not from a flop, the read enable and address of the
write-back buffer (6 nets to 4 pins each) and the enables and addresses of
the miss pool (24 nets to 2 pins each), and no net to more than 8 macro
pins.

The hazard table of the intake run on an earlier revision has 20,752 flops
(``aqf_hazard`` 20,133 and ``aqf_hazard_count`` 619), within its limit of
24,000.

When it was stopped, the full run had finished the registers, the read router
and the map engine. The map engine's Yosys took 2:01 in each of its two
copies with 28% of a core, because the machine's load average was about 30
on 8 cores, and ABC spent about 100 minutes on ``aqf_map_pipe``. The intake
had spent 69 minutes in ABC on the hazard table  and was
mapping its smaller modules. The allocator, block manager, die scheduler,
GC and error handler had not started, because each running unit held two
of the four job slots. ABC read the map pipeline as 98,756 AND nodes, 514 levels
deep, and the hazard table as 405,966 AND nodes, 24 levels deep.

The glue alone (``aqf_ftl_d`` with the units as black boxes) was 514 cells
in the earlier unit runs, and the die scheduler of that RTL finished
later with 230,677 cells, 32 macros and +168 ps. The glue was then timed by
hand with the six units that had finished, using ``syn/sta.tcl`` on their
netlists with the allocator, the map engine and the die scheduler left as
black boxes. That run (604,285 cells, 94 macros) had a worst setup slack of
+193.1 ps, from ``buf_rsp_i`` to ``buf_rsp_ready_o``, and no failing
endpoint. Paths into or out of the three black boxes have no timing figure.

The whole design was not timed. ``make synth`` times it only once every unit
netlist is there, and the allocator and the map engine have not got through
ABC in any run. The last whole-design timing was taken before the
allocator's pending table was pooled and the intake's handle RAM was
banked. Its failing endpoints all sat behind nets to 66 or more macro pins
in those two tables, and both are gone.
