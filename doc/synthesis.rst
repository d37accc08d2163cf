Synthesis and timing
====================

We synthesize both builds at full size with Yosys through the stock OpenROAD
flow and time the netlists with OpenSTA at the slow ASAP7 corner against the
3.0 ns clock. ``aqf_ftl_d`` has 16 channels of 4 dies, 2,048 superblocks and
the 64 KiB map cache. ``aqf_ftl_c`` has 8 channels of 2 dies, 1,024
superblocks and the NAND map engine. The design is built bottom up. Each
unit of ``aqf_ftl_core`` is synthesized alone as the top, at full size and
with the same flow configuration (``syn/config.mk``) and constraints
(``syn/constraints.sdc``). The top and the core glue are synthesized with
the units as black boxes, and OpenSTA links all the netlists into one design
and times it as a whole, so paths between units are timed too.

Running
-------

``make synth`` builds every unit of both builds, the glue of each, and the
timing of each whole design in ``build/syn``, and prints a summary of each
step. The unit and glue builds run as separate steps, ``SYN_JOBS`` (3) at a
time with the allocator of /D first, because it takes longest, and each
writes its log to ``build/syn/synth_<build>.<unit>.log``. A failed step
does not stop the others. The target goes on to time both designs and fails
at the end if any step or timing run failed. ``make synth-c`` does the same
for /C alone. One unit alone is built, repaired and timed with ``make
synth-unit-aqf_intake`` (``SYN_VARIANT=c`` for its /C build). ``make
synth-time`` times the whole design from the netlists already in
``build/syn`` without rebuilding them. A reduced geometry is built with
``SYN_DEFINES``, for example ``make synth-unit-aqf_gc
SYN_DEFINES="AQF_CHANNELS=2 AQF_SUPERBLOCKS=32"``, and its folders get a
``reduced_`` prefix so that the full-size results stay.

A unit target asks the flow for the unit's netlist
(``results/asap7/aqf_ftl_d/<unit>/1_2_yosys.v``) and not for its ``synth``
target, because the flow's rule for the netlist names the netlist and its SDC
as two targets of one recipe, and under ``make -j`` that recipe ran twice at
once.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``syn/config.mk``
     - Flow configuration of both builds, shared with the layout run
   * - ``syn/constraints.sdc``
     - Clock, port delays and the one timing exception
   * - ``syn/repair.tcl``
     - OpenROAD script that buffers the ports and long nets of a unit
       netlist and repairs hold, as the layout flow would
   * - ``syn/sta.tcl``
     - OpenSTA script that writes the timing report, before placement or
       of a routed netlist with its parasitics
   * - ``syn/read_reports.py``
     - Adds up the cell statistics of the top and the units, reads the
       Yosys run times and the timing report, and prints the summary. With
       ``--layout`` it reads the layout and timing reports of a layout run
   * - ``syn/pnr_check.tcl``
     - OpenROAD script that counts the cells, routed nets and router DRC
       violations of a finished layout
   * - ``syn/buffer_limit.tcl``
     - Flow hook that lifts the resizer's limit on added buffers
   * - ``syn/gl_reset.py``
     - Writes and runs the Icarus testbench that takes a netlist out of
       reset from X
   * - ``syn/syn.mk``
     - The ``synth``, ``synth-c``, ``synth-time``, ``synth-units``,
       ``synth-unit-<unit>``, ``pnr``, ``pnr-block-<block>`` and
       ``pnr-top`` targets

The results land in ``build/syn``, in one folder per build and unit
(``aqf_ftl_d/aqf_intake`` for example), ``glue`` for the top and the build's
own name for the timing of the whole design:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``results/asap7/<build>/<unit>/1_2_yosys.v``
     - Netlist of a unit or of the glue
   * - ``results/asap7/<build>/<unit>/1_3_repaired.v``
     - Netlist of a unit after ``syn/repair.tcl``, the one that is timed
   * - ``reports/asap7/<build>/<unit>/synth_stat.txt``
     - Cells by kind and area (Yosys)
   * - ``reports/asap7/<build>/<unit>/timing.rpt``
     - WNS, TNS, the worst paths, the worst path and the failing endpoints of
       every unit, and the macro input nets
   * - ``logs/asap7/<build>/<unit>/1_2_yosys.log``
     - Yosys log, with its wall and CPU time on its last line
   * - ``summary_<build>_<unit>.txt``
     - The summary printed by make

The summary gives each unit's cells, flops, macros and the wall and CPU
time of its Yosys run (the synthesis step, ABC included; the read step
before it takes a few seconds). The timing script also checks the macro
inputs. For every data input of every macro (the clock pins aside) it finds
the driving net, counts the macro pins on it and follows it back through
buffers and inverters, up to 4 deep. The report lists every net to more than
64 macro pins and every net that does not come straight from a flop. A port
counts as not registered in a unit run, because the flop is in another unit,
so the whole-design run is the one that decides. The summary script fails
when a report, a log line or one of its sections is missing, when a line
does not parse, or when the counts do not add up, so a broken run never
passes as a clean one.

The flow maps the logic to cells with ABC after the flops, whatever
``SYNTH_ARGS`` says, and the flat full-size netlist of about 3.1 million
generic gates did not get through ABC in over 20 minutes. With
``SYNTH_HIERARCHICAL = 1`` every module above 1,000 NAND2 equivalents keeps
its hierarchy and ABC maps one module at a time, and building the units as
separate runs lets several of them map in parallel.

Flow settings
-------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``SYN_VARIANT``
     - ``d`` or ``c``
     - Picks the build: its file list, its defines and its results folder
   * - ``SYN_TOP``
     - ``aqf_ftl_d``, ``aqf_ftl_c`` or a unit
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
     - The 256-entry LPN arrays of the hazard table are flops of 7,936
       bits, compared all at once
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

The only timing exception is a false path from ``rst_ni`` of the top. The
reset is asynchronous and goes only to the clear pins of ``aqf_rst_sync``,
whose output releases the rest of the design on the clock. A unit built
alone gets that synchronized reset on its own ``rst_ni``, so there the port
is timed like any other input (1,200 ps and 0 ps), and the layout run
checks recovery and removal from it to every clear pin of the unit.

Timing before placement
-----------------------

Each unit netlist first goes through ``syn/repair.tcl``, which runs the
flow's own repair commands in the flow's order on the unplaced netlist with
ideal clocks: ``buffer_ports`` (as in global placement), ``repair_design``
for slew, capacitance and fan-out (as in the resize step) and hold repair
with the flow's hold margin (as after the clock tree), with the flow's
``DONT_USE_CELLS``. Wires have no length at this point. The repaired netlist
is the one that is timed, alone and in the whole design. Without this step a
port or a long net had one driver for hundreds of pins, and a path from a
port with a minimum delay of 0 ps to a flop had no hold buffer (the intake
failed hold by 14.7 ps that way). The glue netlist is not repaired.

We time data pins only before placement. The synchronized reset is one
net to every flop, so recovery and removal checks on the clear pins mean
nothing until the layout run has built its tree. ``syn/sta.tcl`` turns them
off when it is given no parasitics, and it does so outside the SDC so that
the layout run still checks them. Hold is reported at the slow corner with
ideal clocks, and the layout run checks it at both corners. Every timing
target fails when any worst slack in its report is negative, setup and hold
included, and prints its summary first.

The report also gives the worst path of every unit on which no net drives
more than 32 pins (``SYN_FANOUT``), so that a long net inside a kept module
does not hide the logic behind it. Each path row gives the slack, the
arrival, the number of cells and the largest net fanout on the path.

Structure for synthesis
-----------------------

State that belongs to one channel or one die is kept and worked on in that
channel's slice, and no flop array is read or written at a random index
through a mux of more than 64 entries. A larger table is sliced, or is a RAM
read a cycle ahead. Four structures broke this badly enough that ABC did not
finish them in reasonable time, and they were rebuilt:

.. list-table::
   :header-rows: 1

   * - Structure
     - Before
     - Now
   * - Allocator pending table
     - 512 slot headers of 66 bits in flops, read at a random channel and
       slot through 512-to-1 muxes from four places; ABC ran over an hour
       on ``aqf_alloc_pend`` without finishing
     - One slice per channel (``aqf_alloc_chan``) with its 32 headers, name
       map, unit store, completions and releases; work from outside the
       channel goes through a registered request and a registered select
   * - Die scheduler class lists
     - 320 heads and tails read and written at a random die and class; ABC
       stopped after 44 minutes on ``aqf_diesched_lists``
     - The 20 lists of a channel in that channel's slice
   * - /D map set state
     - Valid, dirty, busy and pseudo-LRU bits of 512 sets in flops,
       written by five statements at computed indices, and an OR over all
       sets; about 100 minutes of ABC on ``aqf_map_pipe``
     - One 15-bit row per set in a register file, read a cycle ahead and
       written once, with the two rows in flight forwarded, and a count of
       dirty lines
   * - Block manager tables
     - Write data, address and enables of the retired-block and record
       RAMs from the read-modify-write pipeline, 360 macro input nets not
       from a flop
     - A third pipeline stage registers them, with forwarding over the two
       writes in flight

The /C segment cache's tag stage got a match stage of its own and victim
choices made a cycle ahead, and the GC walker keeps the victim's retired
mask in walk order instead of reading it at the block index.

Two intake structures were rebuilt to the rule later:

.. list-table::
   :header-rows: 1

   * - Structure
     - Before
     - Now
   * - Intake per-tag fields
     - First LPN and length, 256 x 38, and read status and worst unit,
       256 x 7, in flops, read at the four types' picks and at the
       completion pick through 256-to-1 muxes
     - Four banks of 64 tags (``aqf_intake_bank``) with a read port per
       reader. Each type and the completion pick within a bank into a
       queue or slot of that bank, and the head or slot that goes on is
       chosen among the four with a registered select
   * - Intake pairing queue
     - {tag, length} of every write, 256 x 14 in flops, read at its head
       pointer
     - Two ``fakeregfile_128x64`` with a prefetched head of four entries
       (``aqf_intake_pairing``). An entry that finds the RAM empty goes
       straight to the prefetch queue

An unblocked read still shows its first unit four cycles after the host
handshake, and the map-hit latency at the top level stays at 11 cycles
(``perf.latency_hit.1``). A RAM for the per-tag fields was weighed first. The pairing queue takes
the last two macros of the intake's limit of 8, which leaves one read port
for five readers (three type queues, the completion pick and the read
status update), and a read from a registered address would put two cycles
on the four-cycle path of an unblocked read.

The /D miss slots used to keep their waiter links as 128 x 7 flops, read at
the head of every one of the 32 slots, and 128 free flags found by a
priority encoder. Each slot now keeps the operation that missed in a
register of its own, the links are in a RAM of 128 x 7 read with the
waiter's payload, and free places come from a counter and then from a FIFO
in a second RAM of 128 x 7 whose head is read a cycle ahead. Both small
RAMs are flops in ``aqf_ram_2p``, each read at one registered address. The
/C written-word bits (32 lines of 128) were written at a line and a word
together. They are now one row per line that decodes its own clears and
sets, and the copy engine reads one row through a 32-entry mux. They stay
in flops, because a masked copy needs the words written since the line was
loaded and a RAM would need a read-modify-write for every written word.

A full-size elaboration of both builds (``proc`` in Yosys, then every mux,
shift and memory port with a signal index traced to its array and line) found
the cases below. The first group is kept on purpose. The second group breaks
the rule and has not been fixed yet, so it is also in the known-issues list.

.. list-table::
   :header-rows: 1

   * - Where
     - Array, entries x width at /D
     - Why
   * - ``aqf_hazard`` (writes at the insert tag, reads at the queued tag)
     - Entry valid, state, count, type and LPN range, 256 x 1 to 31
     - Every entry is compared with every new command in every cycle, so
       the entries must be flops. The one random read goes straight into a
       register.
   * - ``aqf_hazard_count``
     - Captured compare vectors, 256 x 1
     - A one-bit pick from the vector that the compare has just written
   * - ``aqf_intake_done`` (``remaining_q``, ``busy_q``)
     - 256 x 6 and 256 x 1
     - Every entry counts down or is read whole (``idle_o``) in one cycle,
       and the writes are decoders
   * - Allocator selects across slices
     - 32 slots in a slice, then 16 channels (512 in all)
     - The two selects are registered on each side, but the slice's 32-way
       select and the channel select sit in one cycle in the completion,
       the issue check and the takeover views

.. list-table::
   :header-rows: 1

   * - Where
     - Array, entries x width at /D
     - Fix
   * - ``aqf_alloc_durable``
     - GC durable ring, 256 x 7
     - A RAM with the head read a cycle ahead, or the passed bits kept by
       die and slot in the slices
   * - ``aqf_alloc_mappass``
     - Map-stream pass queue, 128 x 31 (the map stream exists only in /C,
       where the queue has 32 entries)
     - Size it by the /C build only
   * - ``aqf_alloc_place``, ``aqf_alloc_summary``
     - Good-block masks read at stream and die, 192 x 4 and 768 x 1
     - Keep the masks in the channel slices, or register the row a cycle
       ahead

The RAM wrappers also select among the outputs of their macro rows. That
reads macros, not flops, so it is outside the rule, but it is deep for the
/C segment RAM (32 rows of 256 bits) and directory (32 rows of 39 bits).

Macros
------

The architecture allows at most 250 macros in /D, 64 in the allocator and 8
in the intake, and asks for every macro bank to have its own registered
address, write enable and data. The /D counts below come from the unit
netlists of the run described under Results.

.. list-table::
   :header-rows: 1

   * - Unit
     - Macros at /D
   * - Allocator
     - 49 ``fakeram7_2048x39`` (three per channel for the unit store, one
       for the summary handles), counted from the elaborated netlist
   * - Map engine /D
     - 8 ``fakeram7_2048x39`` and 8 ``fakeram7_256x32`` (cache data and
       tags), 6 ``fakeregfile_128x64`` (set state rows and miss pool) and 4
       ``fakeregfile_64x64`` (write-back buffer), 26 in all
   * - Block manager
     - 78 ``fakeregfile_128x64``, 2 ``fakeregfile_64x64`` and 8
       ``fakeram7_256x256``, 88 in all
   * - Die scheduler
     - 32 ``fakeregfile_128x64``
   * - Intake
     - 4 ``fakeram7_2048x39`` (handles) and 4 ``fakeregfile_128x64``
       (sequence numbers and pairing queue), 8 in all, from the intake's
       own run described under Results

That makes 203 macros, within all three limits. The /C map engine has 160:
32 ``fakeram7_2048x39`` for the directory and 128 ``fakeregfile_128x64`` for
the segment RAM, which must have one read and one write port.

The wrappers ``aqf_ram_1p`` and ``aqf_ram_2p`` pass an access to the macros
in the cycle it is made, and decode each macro row's enable from the
address. ``aqf_ram_2p_reg`` registers the row enables (decoded in front of
the register), the address and the data, so every macro pin comes straight
from a flop, and a read returns two cycles after its request instead of
one. Both share their tiling (``aqf_ram_2p_tiles``), which can also keep one
address register per group of rows so that no register drives more than 64
macro pins, as the /C segment RAM does.

Results
-------

Slack is setup slack before placement at the slow corner, on data pins
only, and hold is at the slow corner with ideal clocks, so it means little
before the layout run. Each unit is timed with its own ports constrained as
described above, so these slacks include the paths from unit inputs to unit
outputs, which get 600 ps. The Yosys times are the synthesis step of the
flow. Every run shared the machine with simulation builds and other
synthesis runs (load average 10 to 38 on 8 cores), so the CPU time is the
figure for one core and the wall time is longer.

The /D units below were built by ``make -j3 synth`` on the revision in which
the channel slices and the other changes of this document were merged,
except the intake, which was built alone later (see below).
Three later changes are not in these netlists: the erase hold in the core
glue, the allocator's program-fail fixes (durable ring, store arbitration,
the skip of a die with no planes left) and the /C segment RAM registers. The
last adds a parameter to ``aqf_ram_2p_tiles`` whose default keeps the
earlier logic, which the /D units use. The map engine's row is the
exception. It comes from ``make synth-unit-aqf_map_dram`` on the later
revision in which the miss slots keep the operation that missed and the
waiter pool, the write-back buffer and the tag RAM rows have registered
inputs. Later still, and in none of these netlists, came the AXI error
limit and fatal error (map engine, intake, read router, registers and GC),
the four relocation slots kept for scrubs in GC, the bound on a die's idle
suspend windows in the die scheduler, and the /C map program fail and
batched write-backs.

.. list-table:: /D at full size
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Worst setup slack
     - Hold
     - Macro inputs not from a flop
     - Yosys wall, CPU
   * - ``aqf_intake``
     - 398,546
     - 37,452
     - 8
     - +562.3 ps
     - -14.7 ps, 39 endpoints
     - 0
     - 59:39, 31:57
   * - ``aqf_map_dram``
     - 166,281
     - 26,028
     - 26
     - +565.2 ps
     - -1.1 ps, 2 endpoints
     - 0
     - 15:00, 7:33
   * - ``aqf_diesched``
     - 290,443
     - 38,700
     - 32
     - +131.7 ps
     - met
     - 0
     - 6:42, 6:45
   * - ``aqf_blkmgr``
     - 78,825
     - 12,579
     - 88
     - +118.8 ps
     - -1.1 ps, 2 endpoints
     - 1 (a min-tree read enable, see below)
     - 1:05, 1:05
   * - ``aqf_regs``
     - 13,313
     - 2,193
     - 0
     - +141.2 ps
     - met
     - 0
     - 2:04, 0:41
   * - ``aqf_errhdl``
     - 13,924
     - 2,283
     - 0
     - +157.4 ps
     - met
     - 0
     - 1:13, 0:44
   * - ``aqf_rdroute``
     - 1,341
     - 116
     - 0
     - +287.2 ps
     - met
     - 0
     - 0:25, 0:05
   * - ``aqf_gc``
     - 124,960
     - 18,909
     - 0
     - +406.4 ps
     - -14.7 ps, 15 endpoints
     - 0
     - 3:46, 3:49
   * - ``aqf_alloc``
     - 1,008,776
     - 91,746
     - 49
     - -922.0 ps, 14,960 endpoints (below)
     - -11.4 ps, 23 endpoints
     - 45 (summary handle table)
     - 1:09:35, 52:10

The allocator fails by up to 922 ps (TNS -2,371,560 ps) at 14,960
endpoints, 14,772 of them in the pending table. Every failing path starts at
``host_unit_valid_i`` and runs through one net of 86 pins, which is not
buffered before placement, and 24 to 40 cells. The worst path of the unit
on which no net drives more than 32 pins has +316.6 ps (``query_die_i`` to
``query_busy_o``), so the failures come from that fan-out at the unit's
input and are for the layout run or a registered copy of the input to
settle. The allocator is also the largest unit by far, with 1,008,776
cells and 91,746 flops, and its size has not been broken down yet. Its 45 macro input nets that do not come from a flop are
the write enable, address and data of the summary handle table, which is
still written through muxes. Its Yosys run took 52:10 of CPU time, under
the hour, and 1:09:35 of wall time on the loaded machine.

The intake's figures come from ``make synth-unit-aqf_intake`` on the
revision that moved its per-tag fields into banks of 64 tags and its
pairing queue into a RAM. Before that change it had 411,572 cells, 39,534
flops and 6 macros, with the same slacks, and its Yosys run took 52:22 of
wall time and 30:53 of CPU time. The worst path is still the unit's
port-to-port path from ``host_open_i`` to ``host_cmd_ready_o``, and the
worst path that ends inside has +1,242.3 ps (``host_cmd_i`` to the last
LPN of the intake stage). The hazard table still takes most of the run.
ABC was mapping ``aqf_hazard`` for over 20 minutes of wall time.

The figures of GC and the block manager come from ``make
synth-unit-aqf_gc`` and ``make synth-unit-aqf_blkmgr`` on the revision that
paces wear-leveling victims in pairs. GC's worst path is now the port path
from ``hold_i`` to ``host_pace_ok_o``, and its worst path that ends inside
has +509.9 ps (a host unit into the balance). A first build of that
revision failed by 79.2 ps from a die completion through the relocation end
count into the in-flight gain of the pacing, so the end count now selects
one of four values formed from registers instead of feeding an adder. An
earlier build of the relocation pacing, with the relocation gate formed in
the same cycle as the slots' pick, failed by 510.7 ps, so the gate is a
register. The block manager's worst path is the port path from ``fatal_i``
to ``erase_req_ready_o``, with +755.6 ps inside. It grew by 5,619 cells and
994 flops, mostly the greedy root's good-block count that the min-tree now
carries. The same target on the revision before gave +97.7 ps, against the
+166.9 ps recorded here earlier for the same port path.

The die scheduler's figures come from ``make synth-unit-aqf_diesched`` on
the revision that keeps descriptors from the other classes for host reads.
Its worst path is the port path from ``req_i`` to ``req_ready_o`` through
the host-read arbitration, and the new held count has +1,172.8 ps (``req_i``
to ``other_held_q``). It has 30,470 cells and 4,094 flops more than the
build recorded here before, which came from an earlier revision that was
not built again, so the growth has not been split between this change and
the ones in between.

The hazard table has
20,752 flops (``aqf_hazard`` 20,133 and ``aqf_hazard_count`` 619), within its
limit of 24,000. No net drives more than 64 macro pins in any unit. The net of
the block manager is a min-tree read enable that comes from its own flop in
the wrapper through more buffers and inverters than the check follows (the
earlier build counted two such nets).

The map engine used to have 30 macro input nets that did not come from a
flop: the read enable and address of the write-back buffer, the enables and
addresses of the waiter pool and the row enables of the tag RAMs. With the
pool and the buffer behind ``aqf_ram_2p_reg`` and a RAM of its own for each
tag macro row, all 1,148 macro input pins (813 nets, at most 8 pins each)
come from flops. The operation that missed is now kept in its slot (about
3,100 flops), so its answer still comes in the cycle after the read data
without a pool read. The unit has 4,311 more flops and 28,797 fewer cells
than before. Its worst path, +565.2 ps, runs from stage 2's line through
the slot and pool counts to the next grant.

``make synth`` then timed the whole /D design from the unit netlists of the
merge revision, with the intake's netlist from before its banked tables,
and the glue of the same revision. Its worst setup slack is -779.1 ps, with a TNS of
-1,743,700 ps over 10,201 failing endpoints, and hold misses by 1.1 ps at 2
endpoints. The failing endpoints are in the allocator, and the worst paths
start at the placement stage's cursor (``cursor_die_o``), whose net drives
164 pins and is not buffered before placement, and run through up to 50
cells to the GC placed total. The worst path that ends in each other unit
has positive slack: GC +165.7 ps (from the same allocator net), the intake
+306.3 ps, the error handler +421.0 ps, the map engine +512.4 ps, the block
manager +997.7 ps, the die scheduler +1,064.0 ps and the registers
+1,168.8 ps, and the top's ports +169.0 ps. The OpenSTA run had not
written the rest of its report (failing endpoints per unit, paths below the
fan-out limit and the macro input check of the whole design) when these
figures were taken, so they are not given here.

The /C units were built alone at full size, on three revisions, and the
whole /C design has not been timed:

.. list-table:: /C at full size
   :header-rows: 1

   * - Unit
     - Cells
     - Flops
     - Macros
     - Worst setup slack
     - Yosys wall, CPU
     - Revision
   * - ``aqf_map_nand``
     - 221,779
     - 36,464
     - 160
     - +339.7 ps
     - 18:30, 9:35
     - With the registered directory inputs and port grants
   * - ``aqf_intake``
     - 385,359
     - 37,941
     - 6
     - +562.3 ps
     - 51:45, 33:32
     - Before the changes of this document. The intake's banked tables
       and pairing RAM came later and have not been built for /C
   * - ``aqf_gc``
     - 107,278
     - 16,464
     - 0
     - +445.8 ps
     - 7:45, 5:48
     - The split GC engine, before the relocation pacing (not built again
       for /C)
   * - ``aqf_regs``
     - 13,206
     - 2,173
     - 0
     - +181.0 ps
     - 2:13, 0:51
     - The split registers (unchanged since)
   * - ``aqf_errhdl``
     - 13,521
     - 2,220
     - 0
     - +132.3 ps
     - 1:22, 0:34
     - As the /D run
   * - ``aqf_rdroute``
     - 1,332
     - 116
     - 0
     - +287.2 ps
     - 0:17, 0:05
     - As the /D run

Before the segment RAM was registered, the /C map engine failed by up to
2,572 ps at 1,795 endpoints, all pins of the segment RAM, whose address came
from 31 levels of logic and drove 128 macro pins. On the next revision it
failed by 11.3 ps at 3 endpoints, all ``req_valid_i`` to ``req_ready_o``,
and its directory RAM took its 76 input nets from logic. Now the ports are
granted a cycle ahead and every directory bank has registered inputs. No
endpoint fails, hold is met (+1.5 ps), and all 11,680 macro input pins (424
nets, at most 64 pins each) come from flops. The worst path, +339.7 ps, is
the register port's ``dir_req_valid_i`` to ``dir_req_ready_o``, an
in-to-out path with 600 ps, and the map ports' ready has +437.6 ps from the
no-way queue's read pointer. The /C allocator,
block manager and die scheduler and the /C glue were started and then
stopped, to leave the machine to the /D run, so ``make synth-c`` has not run
to its end.

Layout
------

``make pnr`` lays out one top through the stock OpenROAD flow, from the same
``syn/config.mk`` and ``syn/constraints.sdc`` as synthesis, to the routed and
filled design and its GDS, and then checks the result. ``SYN_TOP`` picks the
top (the whole build by default) and ``SYN_DEFINES`` the geometry. The run
described below is the registers at the small test geometry:

.. code-block:: shell

   make pnr SYN_TOP=aqf_regs SYN_DEFINES="AQF_CHANNELS=2 AQF_DIES_PER_CHANNEL=2 \
     AQF_PLANES=2 AQF_PAGES_PER_BLOCK=16 AQF_SUPERBLOCKS=32 AQF_MAP_SETS=16 \
     AQF_DESCRIPTORS=64"

The flow runs on ``PNR_CORES`` threads (3) and writes its results under the
flow variant ``pnr_reduced_aqf_regs`` (``pnr_<top>`` at full size) in
``build/syn``. Nothing of a layout run is kept in the repository.

The whole block cannot be laid out on our machine. About 30,000 cells route
in an hour and 60,000 cells take 18 GB, while the /D units add up to about
two million cells at full size. We therefore use the requirements' allowance
for a block of more than 40,000 cells and lay it out unit by unit, at reduced
size, from the one configuration and SDC. So far the only run is of
``aqf_regs`` at the small test geometry (see Results of the layout run
below).

After the flow, ``make pnr`` runs three checks, and each one fails the target
on its own:

.. list-table::
   :header-rows: 1

   * - Check
     - What fails it
   * - ``syn/pnr_check.tcl`` on the final database counts the cells (taps,
       fillers and decaps left out), the signal nets with two pins or more
       and how many of them have a routed wire, and takes the router's
       violation count from the log of the detailed route
     - An unrouted net, a DRC violation, or a route log without its count
   * - ``syn/sta.tcl`` on the routed netlist with the parasitics extracted
       by the flow, once with the slow (WC) and once with the fast (BC)
       libraries of ``config.mk``, clocks propagated and recovery and
       removal checks on
     - A negative worst slack of any kind of check at either corner, or a
       corner report with no recovery or no removal check
   * - ``syn/gl_reset.py`` runs the routed netlist in Icarus with the ASAP7
       ``*RVT*.v`` cell models and ``empty.v``. Every flop starts at X,
       ``rst_ni`` goes from X to low for 4 cycles with every other input at
       0, and is then released for 32 cycles
     - Any output bit at X or Z in reset or in any cycle after the
       release, data outputs included

The flow extracts one set of parasitics, and both corners use it. A clear
pin is never timed through to its flop's output. The cell models are
simulated without delays, so the reset check shows the logic of the
netlist and not its timing. The RAM macros run as the behavioural models
of the testbench (``dv/macros/aqf_macro_models.sv``), which are plain
Verilog-2005 so that Icarus reads them as they are.

In a unit run, ``rst_ni`` is the synchronized reset and is timed from the
port with the input delays of the SDC, so recovery and removal are checked
at every clear pin of the unit. The synchronizer itself sits in
``aqf_ftl_core`` and is laid out only with the whole block.

Results of the layout run
~~~~~~~~~~~~~~~~~~~~~~~~~

``make pnr`` on ``aqf_regs`` at the small test geometry ran the whole flow
in 5,435 s of wall time (about 91 minutes on a machine with a load average
of 11 to 24), and all three checks pass. The detailed route needed five
iterations (3,506, 468, 231, 8 and 0 violations). Timing is from
``syn/sta.tcl`` on the routed netlist with the parasitics extracted by the
flow and propagated clocks.

.. list-table:: ``aqf_regs`` at the small test geometry, ``make pnr``
   :header-rows: 1

   * - Figure
     - WC
     - BC
   * - Cells after synthesis
     - 11,689 (area 1,603 um\ :sup:`2`)
     -
   * - Cells in the layout, taps and fillers left out
     - 15,463, of which 2,285 hold buffers
     -
   * - Utilization after the clock tree
     - 48%
     -
   * - Signal nets routed
     - 15,818 of 15,818
     -
   * - Router DRC violations
     - 0
     -
   * - Worst setup slack
     - +35.1 ps (``paddr_i[11]`` to ``format_erase_o``, a port-to-port
       path with 600 ps), +690.7 ps at a flop
     - +329.1 ps
   * - Worst hold slack
     - +85.0 ps
     - +19.3 ps
   * - Worst recovery slack
     - +1,087.3 ps
     - +1,440.9 ps
   * - Worst removal slack
     - +85.6 ps
     - +26.6 ps
   * - Reset from X in Icarus (routed netlist)
     - Pass, every bit of the 23 output ports known in reset and in each
       of the 32 cycles after the release
     -

Before the clock tree, 2,031 endpoints failed hold at the fast corner, by
up to 180.9 ps, and the worst of them was the removal check of a clear pin.
Every input has a minimum delay of 0 ps, so each path from a port to a flop
needs enough delay to cover the clock insertion delay, and the flow added the
2,285 hold buffers for it.

This is one unit at the small geometry. The other units, the whole block at
any size and a top-level test on a netlist have not been run (see the
known issues).
