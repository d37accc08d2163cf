Map engine /C
=============

The map engine of variant /C (``aqf_map_nand``) keeps the page map in NAND as
16 KiB translation pages of 4,096 entries. An on-chip directory holds the PUA
of each page's unit 0, and a cache of 4 KiB segments (one unit of a page,
1,024 entries) serves the map requests from an on-chip segment RAM of one
32-byte word per row (4,096 x 256 at full size). A miss reads its segment
from NAND into an owned buffer handle and loads it into the RAM through the
buffer read port. Dirty segments go back to NAND a translation page at a time
through owned handles and the allocator's map stream. The request ports,
results and change stream are the same as those of the /D engine (see the map
engine /D document).

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``aqf_map_nand``
     - Invalidate, directory change queue, write-back done routing, and the
       connections of the modules below
   * - ``aqf_mapc_front``
     - Request ports, load-dirty operations, segment RAM starvation hold,
       the pick into the match stage
   * - ``aqf_mapc_ports``
     - Port arbitration and credits, result and change queues
   * - ``aqf_mapc_issue``
     - Die request and buffer command arbitration
   * - ``aqf_mapc_cache``
     - Line state, the match and tag stages, the two park queues, words
       written per line
   * - ``aqf_mapc_match``
     - Segments waiting in the no-way queue and the registered match vector
   * - ``aqf_mapc_victim``
     - First and second victim choice of every set, a cycle ahead
   * - ``aqf_mapc_cand``
     - Write-back candidate
   * - ``aqf_mapc_data``
     - Segment RAM behind registered inputs, and its two read and two write
       requesters
   * - ``aqf_mapc_exec``
     - Registered entry read, operation apply, entry write, forwarding of the
       last three writes
   * - ``aqf_mapc_fetch``
     - Segment loads: owned-handle pool, misses, read fence, load
       completions and buffer reads
   * - ``aqf_mapc_miss``
     - Directory read and NAND read of each miss
   * - ``aqf_mapc_load``
     - Buffer reads of loaded segments into the RAM, unmapped fills
   * - ``aqf_mapc_copy``
     - Segment RAM to write-back handle copies
   * - ``aqf_mapc_wb``
     - Write-back batcher with four page contexts
   * - ``aqf_mapc_dir``
     - Directory RAM, sweep and register access
   * - ``aqf_mapc_pkg``
     - Cache geometry, queue sizes and internal types

Operations
----------

Lookup, Update and CAS behave as in /D: each returns the old entry with its
``ctx`` and ``lpn``, ``applied`` is 1 for an update and for a CAS whose old
entry equals ``expected``, and each applied write sends ``{old, new}`` on the
change stream. Operations on one LPN take effect in the order the engine
accepts them. Results of one port can come back out of order when a hit
overtakes a miss, so requesters match them by ``ctx``.

A port is accepted only when it has fewer than 8 results in flight (counted
until the result transfer), fewer than 48 port operations are in flight in
the engine, and for an update or CAS when the change queue (48 entries) has
room for it and every write ahead of it. The internal operations (replays,
write-back probes, load-dirty) go ahead of the ports, except that a granted
host read request goes ahead of them in every cycle after one in which it
did not. Without that, the replays of up to 48 operations parked on a
segment that has just loaded would hold a host read hit for as many
cycles, far past its latency budget.

As in /D, the ports are granted one cycle ahead, so ``req_ready_o`` comes
from the registered grant and from the pick of the front end (ports open,
and no internal operation waiting unless it is the host read's turn), and
never from ``req_valid_i``. The grant for the next cycle checks the three
limits above with the counts as they will stand after the current cycle,
frees not counted. A waiting host read request is granted first, unless the
host read port is taken in the current cycle while another port waits. The
other ports whose requests wait are granted round robin after the port
granted last, so each of them gets at least every other grant. Without such
a request the grant stays with the port taken in this cycle,
or else rests on the host read port, so a lone host read is taken in its
first cycle. A port that was just taken may send a request whose operation
is not known yet, so it is granted again only if the change queue has room.
A request that arrives at another port on an idle engine waits one cycle
for its grant. The engine relies on a request staying valid and unchanged
until it is taken, and checks it with an assertion.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``req_*``, ``rsp_*``, ``change_*``, ``cfg_i``, ``init_done_o``,
       ``invalidate_i``, ``invalidate_busy_o``, ``quiesce_i``,
       ``quiesce_done_o``
     - as /D
     - ``cfg_i`` is not used
   * - ``dir_req_valid_i``, ``dir_req_ready_o``, ``dir_req_i``
     - in
     - Directory access: ``write``, ``index`` (translation page), ``wdata``
   * - ``dir_rsp_valid_o``, ``dir_rsp_ready_i``, ``dir_rsp_o``
     - out
     - The entry read, or the entry written. One access at a time.
   * - ``load_dirty_valid_i``, ``load_dirty_ready_o``, ``load_dirty_page_i``
     - in
     - Load a translation page's four segments and mark them dirty
   * - ``dir_change_valid_o``, ``dir_change_ready_i``, ``dir_change_o``
     - out
     - One ``{old_entry, new_entry}`` per directory write of a write-back
       (see Map-block GC)
   * - ``own_valid_i``, ``own_ready_o``, ``own_handle_i``
     - in
     - Owned handles. The engine keeps up to 2 spare, and a write-back
       takes one only while both are there, so a segment load finds one
       without waiting for the allocator and GC, which are ahead of the
       engine for new handles.
   * - ``own_load_take_o``, ``own_wb_take_o``
     - out
     - A spare handle was taken by a segment load or by a write-back
   * - ``own_wb_ok_i``
     - in
     - A write-back may take a spare handle
   * - ``buf_cmd_*``
     - out
     - BufRead, BufWrite (full 32-byte words) and BufRelease,
       ``ctx[7:6]`` = ``BufOwnerMap``
   * - ``buf_rsp_*``
     - in
     - Read answers of this engine only, in command order. Ready is high
       once ``init_done_o`` is, because room is reserved when each read is
       issued.
   * - ``die_req_*``
     - out
     - One-unit reads of segments (``count`` 1, ``to_host`` 0)
   * - ``die_cpl_*``
     - in
     - Their completions, matched by ``ctx``
   * - ``map_unit_*``, ``map_placed_*``, ``map_passed_*``,
       ``map_failed_*``
     - out, in, in, in
     - Allocator map stream, see below

A segment load for a request from the host-read port uses class
``ClassHostRead``, every other NAND read ``ClassGcRead``.

Allocator map stream
--------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Description
   * - ``map_unit_valid_o``
     - out
     - 1
     - Unit valid
   * - ``map_unit_ready_i``
     - in
     - 1
     - Unit taken
   * - ``map_unit_o.handle``
     - out
     - 16
     - Handle to program. It belongs to the allocator from the transfer on
       and is released by it when the program passes.
   * - ``map_unit_o.lpn``
     - out
     - 32
     - Translation page number with bit 31 set (spare LPN)
   * - ``map_unit_o.seq``
     - out
     - 48
     - 0
   * - ``map_placed_valid_i``
     - in
     - 1
     - One-cycle pulse, once per translation page (four units)
   * - ``map_placed_i``
     - in
     - PUA
     - PUA of the page's unit 0
   * - ``map_passed_valid_i``
     - in
     - 1
     - One-cycle pulse when the program holding the page has passed
   * - ``map_passed_i``
     - in
     - PUA
     - PUA of the page's unit 0, as placed
   * - ``map_failed_valid_i``
     - in
     - 1
     - One-cycle pulse when the page has to be written again (program fail
       or takeover of its plane)
   * - ``map_failed_i``
     - in
     - PUA
     - PUA of the page's unit 0, as placed

The engine sends the four segments of one page back to back, segment 0
first. The allocator must place them as units 0 to 3 of one NAND page, so
that unit k holds segment k, and report the placements in the order the
pages were sent. Passes can come in any order, and a pass whose PUA matches
no page in flight is ignored, so the allocator reports every page of a
passed map program, pads included. A pass and a fail never name the same
PUA in one cycle.

Map program fail
----------------

When a map-stream data program fails, the pages on its good planes are
reported passed as usual. For each page on a failed plane the allocator
sends ``map_failed`` instead of re-issuing its units, and gives the page's
four handles back to the engine unchanged: it neither releases them nor
places them again. The same holds for a page on a plane that the error
handler's takeover took from a later program on the failed blocks. The
write-back context of the page goes back to the state in which its four
handles are ready, and it sends the same handles to the map stream again,
as a new page that gets a new placement and a new pass. The directory
keeps its old entry until that pass, so every miss on the page still reads
its last good copy.

We send the handles again rather than copy the pinned segments a second
time, because the handles hold exactly the page that the failed program
was given, and copies and patches made since then went to no handle. An
update that reached a segment after its copy has kept the segment dirty,
as after any write-back, and goes out in a later one.

The failed blocks are retired by the error handler as for a data program.
Before that, GC scrubs the block from its summary, up to the failed word
line as for a data block. The entries of a map block carry spare LPN
``0x80000000 | t``, and GC sends them to its map context, which checks
unit 0 of each page against the directory and loads a page still pointed
into the block as dirty, as for a map victim. A failed
summary program of the map stream is scrubbed the same way from its held
summary handles. A test can force such fails with
``flash.inject_program_fail`` of the testbench's flash model (see the
testbench document).

Cache and tag stage
-------------------

Segment ``s`` of LPN ``n`` is ``n >> 10``, its translation page ``n >> 12``.
The set is the low bits of ``s`` and the tag the rest. There are ``Sets`` x
``Ways`` lines (8 x 4 at full size), and line ``{set, way}`` owns rows
``{set, way, word}`` of the segment RAM. Each line has a state (free,
loading, ready), a tag, the dirty, pinned and generation bits, one bit per
word written since the line last matched its NAND copy, and two counters:
operations parked on the line and operations between the tag stage and their
result. A line can be a victim when it is free, or ready, clean, unpinned and
both counters are zero.

An operation passes two stages before it reaches the segment RAM. The match
stage compares its segment with the segments of the no-way queue entries
and registers the match vector. The tag stage, a cycle later, compares the
tags of the operation's set and decides:

* A hit on a ready line with nothing parked proceeds to the segment RAM.
* A hit on a loading line, or on a line with parked operations, parks in the
  way queue.
* Any operation on a segment that already has an entry in the no-way queue
  parks in the no-way queue behind it.
* A miss takes a victim line, starts its load and parks in the way queue.
* A miss without a victim parks in the no-way queue.

The way queue head replays once its line is ready, and it leaves the queue
when it is picked. The no-way queue head replays when its segment hits or
its set has a victim, and it leaves the queue only when the tag stage takes
it, so it is not offered again while it is in the match or tag stage. Both
queues are in order, which keeps the per-LPN order. A segment waiting in the
no-way queue holds back only the operations on that segment, so hits on the
other lines of its set go on. The segments of the no-way queue entries are
kept in flops beside the queue for the match stage.

The victim is a free line first, then a clean idle line starting from the
set's pointer, which every hit and every load moves past the line it used, so
with two ways the line used last is never the victim. A clean line whose
segment was copied by a write-back still in flight is taken only when no
other line is spare, because that segment cannot be loaded again until the
write-back ends. The choice is made a cycle ahead for every set from the
registered line state, and each set keeps its first and second choice in
flops. The tag stage reads the choices of its set and compares nothing but
one line number.

Pipeline hazards
----------------

The match vector and the victim choices are a cycle old when the tag stage
uses them, so the tag stage's own changes of the cycle before are forwarded.
Nothing stalls.

.. list-table::
   :header-rows: 1

   * - Change made by the older operation
     - How the younger one sees it
   * - It parks in the no-way queue on the same segment
     - The push is forwarded into the match vector, so the younger one
       parks behind it
   * - It leaves the no-way queue
     - The pop clears that bit of the match vector
   * - It takes a line as victim, parks on it or sends an operation to it
     - That line is the only one whose state the choices have not seen. When
       it is the set's first choice, the second choice is used, and a set
       with no second choice has no victim for that cycle.
   * - Tag compare, line state, parked and in-flight counts, pins and
       write-back pages
     - Read in the tag stage from the flops, so they are current

For example, two misses on different segments of set 3 come back to back.
The first takes way 1, its set's first choice. In the next cycle the second
sees way 1 as its first choice and way 2 as its second, and the forward
gives it way 2. Without the forward both would load into way 1, which the
assertion ``victim_free_or_spare`` catches.

Assertions of the stages: the registered match vector equals a compare made
in the tag stage (``match_still_valid``) and names only waiting entries, a
victim is never pinned and is free or spare when it is taken
(``victim_never_pinned``, ``victim_free_or_spare``), the two choices of a set
differ, a way queue replay finds its line with operations parked, and a
way queue head is taken only when offered.

Entry access
------------

An operation that proceeds has its segment RAM address registered in stage
0, which requests its 32-byte word. The RAM registers the request in stage 1
and returns the word in stage 2, where it is registered. Stage 3 takes the
entry, applies the operation, sends the result and change and writes the
whole word back.

The RAM registers its write requests too, and a read sees every write
requested at least one cycle before the read request. The read of an
operation is requested three cycles before its stage 3, so it misses the
writes of the three operations ahead of it. Stage 3 keeps those three writes
in registers and takes the newest one whose row matches. For example, three
updates of one word in consecutive cycles each read the old word from the
RAM, and the second and third build on the word written by the one before.
Assertions in ``aqf_mapc_exec`` compare the word used in stage 3 with the
newest matching write of the last three cycles, and the RAM's word with a
write made four cycles before when no newer one matches.

Hit latency is 7 cycles from the request handshake to ``rsp_valid_o``
(acceptance, match stage, tag stage, stages 0 to 3 into the result queue).
The intake-to-enqueue budget of 16 cycles allots 4 cycles to the map
pipeline, so the /C engine takes all 3 spare cycles.

Segment RAM
-----------

The segment RAM is tiled into 128 register files (``fakeregfile_128x64``)
at full size, 32 rows of 4. The read and write requests are chosen first
and then registered in front of the macros. The row enables are decoded before that register, so
each row has its own read and write enable flop. The read and write
addresses are registered once per group of 16 rows, so no address flop
drives more than 64 macro pins, and a group loads its address only when one
of its rows is addressed. Each bit of the write data drives 32 macro pins.
The output mux picks the row of the last read from a registered row number.

The entry access has the segment RAM first. Segment fills use the write port
and write-back copies the read port when the entry access leaves it free. A
fill or copy that is refused for 4 cycles in a row holds the tag stage
picks until it gets through, so a stream of hits cannot starve the loads.

Directory
---------

The directory is a one-port RAM of ``DirDepth`` x 32 bits (64 Ki x 32 at
full size) split into banks of one ``fakeram7_2048x39`` each. Every access
is chosen in front of a register stage. Each bank has its own registered
enable, and the write enable, address and write data are registered once
for all banks, so each of those bits drives 32 macro pins. The order is the
sweep, the write-back's directory write, loads, write-back reads and the
register port. A write is granted in the cycle it is registered. A load or
write-back read is registered first and granted in the next cycle, when the
RAM reads it, so its data still comes one cycle after the grant. Both readers
hold their request until it is granted, which assertions check, and the
reader being granted is not chosen again in the same cycle. A read on the
register port returns its entry two cycles after its grant.

Segment loads
-------------

A load reads the directory entry of its page. For a page never written the
load engine writes 0xFFFFFFFF into the line's 128 rows without using the
buffer. Otherwise the miss takes an owned handle and reads the segment's unit
(the entry with its unit field set to the segment index) from NAND into it.
When the NAND read completes, the load engine issues 128 BufReads of the
handle, one a cycle, and the BufRelease of the handle right behind them. The
answers are written into the line's rows as they come, and the line becomes
ready after the last one. At most 8 reads are between issue and RAM write,
which is the room the answer queue keeps. Loads are read back one after the
other, in the order their NAND reads complete.

Write-back
----------

A write-back cleans every dirty segment of one translation page in one
program. The candidate page is picked from the dirty, unpinned lines whose
page has no write-back in flight, in this order:

#. a line in the set of a blocked no-way queue head,
#. while at least half of the lines are dirty, a line that is next in line
   for eviction in its set,
#. on a quiesce, any dirty line.

Every dirty ready line of the page is cleaned, not only the candidate, so a
page loaded dirty by map-block GC goes out in one program rather than one
per segment. Each of four contexts handles one page:

#. The directory entry of the page is read.
#. Four probes pass the tag stage. A dirty ready line to clean is pinned and
   its generation bit cleared.
#. Each segment gets a new owned handle. If the page was written before, the
   segment's unit is read from the page's NAND copy into it, and a pinned
   segment is then patched by the copy engine with the words written since it
   last matched NAND. For a page never written, a pinned segment is copied
   whole and every other segment is filled with unmapped entries.
#. Once all four are in, the handles go to the map stream.
#. When the program passes, the directory entry is written.

A pinned line is unpinned when its copy ends. It becomes clean unless its
generation bit was set, and its written-word bits are cleared with it. A
segment that becomes dirty after the probes (its line was still loading, or
a load-dirty marked it later) goes into the new page with its old NAND
contents and stays dirty with its written-word bits, so its newer entries go
out in a later write-back. Until the directory is written, a segment that was
copied is not loaded again, because the old page is stale for it. Other
segments of the page can be loaded from the old page, which holds the same
entries for them.

Only one write-back per page is in flight, and a second one reads the
directory only after the first has changed it. For example, segment 4 of
page 1 is evicted and written back, and while the program is pending segment
5 of page 1 is updated. Segment 5 stays dirty. The next write-back of page 1
waits for the first pass and reads segment 5's old unit from the first one's
new page before patching it.

The copy engine reads one word a cycle whenever the entry access leaves the
RAM's read port free. The word arrives two cycles after its read, and the
words in those two cycles count against the four entries of the output
queue, so a read is issued only when its word has a place there.

A copy ends only when its last BufWrite has left on ``buf_cmd_o``, so the
allocator never gets a handle with a write still pending.

Quiesce, invalidate, load-dirty and reset
-----------------------------------------

``quiesce_done_o`` is high when no line is dirty, no write-back context is
busy and no load-dirty is running. It does not depend on ``quiesce_i``. As
in /D, the core uses it only to decide when a requested quiesce is reached,
and the quiesced state is a flag in the register block. A failed map block
is scrubbed before the quiesce is reached, so the live pages that its scrub
loads dirty are written back within the quiesce.

``invalidate_i`` closes the ports and waits until every operation, load,
copy and write-back has finished. All line state is then cleared and the
directory is swept to unmapped. ``invalidate_busy_o`` is high from the cycle
after ``invalidate_i`` until the sweep ends and the ports open again. At full
size the sweep alone takes 64 Ki cycles, far longer than the block manager's
format, so the core holds ``CMD.FORMAT`` and ``STATUS.FORMAT_BUSY`` on this
signal as well.

A load-dirty request becomes four internal operations, one per segment,
which load the segment if needed and mark it dirty. The next request is
taken once all four are done. Such a segment has no written words, so its
patch writes only word 0 from the RAM, which already matches.

After reset the directory is swept to unmapped (``DirDepth`` cycles, 64 Ki
at full size) and ``init_done_o`` rises. Every input stream holds ready low
until then. The buffer manager, the die scheduler and the allocator must be
reset with the engine, because answers and completions of commands issued
before reset are not recognized.

In the core
-----------

The core builds the engine in /C only, inside ``aqf_core_map_c``, and it
sits on the map request ports where the /D engine sits in /D. Its other
connections are these:

.. list-table::
   :header-rows: 1

   * - Engine port
     - Connected to
   * - ``die_req_*``, ``die_cpl_*``
     - Port 4 of the die scheduler. Segment loads for host reads come with
       ``ClassHostRead``, every other read with ``ClassGcRead``, and the
       completions return on the same port.
   * - ``buf_cmd_*``
     - Input 3 of the buffer command merge (``aqf_core_bufcmd``), a round
       robin that keeps each producer's order. The engine releases only its
       load handles, which no copy can name, so the rule that a release never
       overtakes a copy decided before it is kept by the allocator alone.
   * - ``buf_rsp_*``
     - Read answers whose context names ``BufOwnerMap``
   * - ``own_*``
     - Third in line for owned handles, after the allocator and GC
   * - ``map_unit_*``, ``map_placed_*``, ``map_passed_*``,
       ``map_failed_*``
     - The allocator's map stream
   * - ``dir_req_*``, ``dir_rsp_*``
     - The register window ``aqf_regs_dir_window`` (``DIR_*``) and
       map-block GC, the window first. The answer goes to whoever made the
       access, because the directory takes one access at a time.
   * - ``dir_change_*``
     - Joined with ``change_*`` in ``aqf_core_map_c`` as four unit changes
       per directory change, one per unit of the page, round robin with the
       engine's map changes, into the block manager
   * - ``load_dirty_*``
     - GC's map victim context
   * - ``quiesce_i``
     - The register block's quiesce, ORed with GC's ``map_flush_o``
   * - ``fence_flip_i``, ``fence_drained_o``
     - GC's read fence flip, and the engine's drained flag, which the core
       ANDs with that of the read router

Owned-handle shares. ``aqf_core_map_share`` counts the handles the engine
holds for segment loads (from ``own_load_take_o`` to the engine's
``BufRelease``) and for write-backs (from ``own_wb_take_o`` to the
allocator's ``map_data_release_o``). A write-back takes a spare handle only
while the write-back share, ``16 + (2 * Dies + 1) * UnitsPerProgram``
(1,600 at /C full size), has room, so write-back handles waiting for map
programs to pass never hold the handles a host read's segment load needs.
Loads need no limit of their own, because each loading line holds at most
one handle, so they stay within ``SegmentSets * SegmentWays``, which an
assertion checks. Loads for GC checks and for the other ports share the
load count with host-read loads.

Map-block GC
------------

Map-block GC (a second GC victim context, in the GC engine and the block
manager) learns about map blocks as follows.

* The map stream's superblocks are the grants the block manager gives for
  a request with ``sb_req_stream`` = ``StreamMap``, and the allocator
  reports their close on ``sb_closed`` like any other.
* Each unit of a map block carries the spare LPN ``0x80000000 | t``, and its
  summary page lists the same value (0xFFFFFFFF for a pad). The four units
  of page ``t`` are units 0 to 3 of one page of one plane.
* The unit at PUA ``p`` with spare LPN ``0x80000000 | t`` is live when the
  directory entry of ``t`` equals ``p`` with its unit field cleared. GC reads the directory on
  ``gc_dir_req_*`` of ``aqf_core_map_c`` (page number in, entry out, with
  no ready on the answer).
* ``dir_change_o`` reports every directory write of a write-back, when the
  program holding the new copy has passed: ``new_entry`` is the PUA of
  unit 0 of the new copy, which becomes valid, and ``old_entry`` the
  previous entry, whose page stops being valid (0xFFFFFFFF for a page never
  written). The engine holds the directory write until the pair fits in a
  queue of two, so no pair is lost while ``dir_change_ready_i`` is low. The
  core turns each pair into four unit changes (unit k of the old copy to
  unit k of the new one) on the block manager's change stream, so a map
  superblock's valid count is four times its live translation pages, as a
  data superblock's is its live data units. Map changes and directory
  changes never name the same superblock, so their order does not matter.
* GC moves a live page by sending its number on ``load_dirty_*``. Its
  segments are then written back into the map stream, and its old copy
  stops being valid at the write-back's ``dir_change``.
* ``stream_placed[StreamMap]`` of the allocator pulses once per map unit
  placed, for the pacing.

Limitations
-----------

* A NAND read completion is taken as passed whatever its status.
* A segment of a load-dirty request that is marked dirty only after its
  page's write-back has probed the page goes out in a later write-back.
* Firmware writes to the directory through ``dir_req`` are only safe while
  the engine is quiesced and its cache holds none of that page.
* The engine has been synthesized alone at /C full size (8 sets of 4 ways)
  and timed before placement at the slow corner with a 3.0 ns clock
  (``make synth-unit-aqf_map_nand SYN_VARIANT=c``). No endpoint fails and
  hold is met. The worst path, +339.7 ps, runs from ``dir_req_valid_i`` to
  ``dir_req_ready_o`` through 5 cells, because the register port is still
  granted in the cycle of its request, and ``req_ready_o`` has +437.6 ps
  from the no-way queue. All 11,680 macro input pins of the segment RAM and
  the directory come from flops, and the widest macro input net drives 64
  pins. The run gives 221,779 cells, 36,464 flops and 160 macros, in 18:30
  of Yosys wall time and 9:35 of CPU time on a shared machine. Before the
  port grants and the directory registers, 3 endpoints failed by up to
  11.3 ps, all ``req_valid_i`` to ``req_ready_o``, and the directory took
  its 76 input nets from logic.
* The park queues (52 entries each), the no-way segment compare and the
  written-word bits (128 per line) are flops, about 30,000 at full size.
* A miss read from a page whose write-back has just passed is possible. Such
  a load counts against the read fence (``aqf_mapc_fence``) from its
  directory read until its NAND read leaves the engine, or until it fills
  unmapped entries instead, so a map victim is erased only after it. Loads
  leave in the order they read the directory, one at a time, so the fence
  keeps two counts and takes a leaving load from the older epoch first.
* ``dir_change_*`` is not checked by the unit testbench, which ties its
  ready high.
* The unit testbench fails whole pages only. A program holding pages of
  several write-backs, pages on good planes of a failed program and the
  takeover of map programs are left to the top level.
* The written-word bits are kept as one row of 128 flops per line. Each row
  decodes its own clears and the set of one bit at a write's word, and the
  copy engine reads one row through a 32-entry mux. They are neither in a
  RAM nor limited to the lines being written back, because a masked copy
  needs the words written since the line was loaded, and a RAM would need a
  read-modify-write for every written word.

Verification
------------

The unit testbench (``dv/unit/mapc/tb_mapc.sv``) runs at the small /C
geometry (7 translation pages) with a cache of 4 sets of 2 ways, set by
``AQF_SEGMENT_SETS`` and ``AQF_SEGMENT_WAYS``, so that segments are evicted.
It models the buffer manager (handle images, owners, in-order execution,
answers after 2 to 7 cycles), the die scheduler with NAND pages (reads
complete in any order after 20 to 220 cycles), and the allocator's map
stream (a PUA per page, placement in order, pass after 100 to 600 cycles).
Every output has random backpressure. A reference map applies each accepted
request, every result is checked by ``ctx``, every change against the
changes owed, and after each quiesce the directory and NAND pages are
compared with the reference for every LPN. The models flag buffer commands
on handles the engine does not hold, handles changed after hand-off, a
second write-back of a page in flight, and reads of unwritten units.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``unit_mapc_directed``
     - Access in the first cycle after reset, hit latency, a host read hit
       offered as 40 operations of five other ports start to replay after
       their segment loads (at most 10 cycles from offer to result, the hit
       latency and the 3 cycles the intake budget leaves), two misses of one
       set in consecutive cycles (both segments must stay loaded), lookups of
       written-back segments during a held write-back (no NAND read
       allowed), an update after the copy (must go out in the next
       write-back), two write-backs of one page (the second waits and reads
       from the new page), load-dirty, invalidate
   * - ``unit_mapc_random``
     - Random lookups, updates and CAS on all seven ports over a moving
       window of segments, load-dirty requests, quiesce and compare three
       times, reset in mid-traffic, invalidate. It needs at least 1,000
       results and 20 page write-backs.
   * - ``unit_mapc_map_fail``
     - ``unit_mapc_random`` with one map program in five failing instead of
       passing (``+map_fail_pct=20``). A failed page must come back with
       the same four handles and unchanged data, and the directory and NAND
       pages are compared as before. It needs at least 5 fails and 5 pages
       sent again.

.. list-table:: Results at the unit test geometry
   :header-rows: 1

   * - Figure
     - Value
   * - Hit lookup and hit update latency, handshake to result
     - 7 cycles
   * - Host read hit offered as the replays start, offer to result
     - 8 cycles (48 before the host read could go ahead of replays)
   * - ``unit_mapc_random`` at its seed 7
     - 1,320 results, 105 page write-backs, 490 NAND reads, 0 mismatches
   * - The same test run by hand with seeds 1 to 6
     - 1,021, 1,259, 1,074, 1,014, 1,057 and 949 results, so seed 6 falls
       below the floor of 1,000 (see the known issues)
   * - ``unit_mapc_map_fail`` at seed 7
     - 1,084 results, 130 page write-backs, 21 map programs failed and 21
       pages sent again, 0 mismatches
   * - Intake to die-queue enqueue on a segment hit at the top level
       (``c.mapc_latency_hit.1``, budget 16)
     - 13 cycles in each of 200 samples (12 before the segment RAM inputs
       were registered)

With this test's buffer model (one command a cycle at most, 30% backpressure)
and NAND model (reads of 20 to 220 cycles), the results are limited by the
time a miss takes to get a clean victim and load its segment, while the
operations on the missing segment fill the in-flight limit.
