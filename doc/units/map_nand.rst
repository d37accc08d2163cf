Map engine /C
=============

The map engine of variant /C (``aqf_map_nand``) keeps the page map in NAND as
16 KiB translation pages of 4,096 entries. An on-chip directory holds the PUA
of each page's unit 0, and a cache of 4 KiB segments (one unit of a page,
1,024 entries) serves the map requests. Segment data sits in owned buffer
handles, so every entry access is a word read through the ordered buffer
command stream, and the cache keeps only tags and state bits in flops. The
request ports, results and change stream are the same as those of the /D
engine (see the map engine /D document).

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``aqf_map_nand``
     - Port arbitration and credits, result and change queues, buffer command
       and die request arbitration, owned-handle pool, invalidate
   * - ``aqf_mapc_cache``
     - Line state, the tag stage, the two park queues, the write-back
       candidate
   * - ``aqf_mapc_exec``
     - Entry reads, the table of recent writes, operation apply, entry writes
   * - ``aqf_mapc_miss``
     - Segment loads
   * - ``aqf_mapc_copy``
     - Handle copies and unmapped fills
   * - ``aqf_mapc_wb``
     - Write-back batcher with two page contexts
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

A port is accepted only when it has fewer than 4 results in flight (counted
until the result transfer), fewer than 16 port operations are in flight in
the engine, and for an update or CAS when the change queue (8 entries) has
room for it and every write ahead of it. Ports are served round robin after
the internal operations (replays, write-back probes, load-dirty).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``req_*``, ``rsp_*``, ``change_*``, ``cfg_i``, ``init_done_o``,
       ``invalidate_i``, ``quiesce_i``, ``quiesce_done_o``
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
   * - ``own_valid_i``, ``own_ready_o``, ``own_handle_i``
     - in
     - Owned handles. The engine keeps up to 2 spare.
   * - ``buf_cmd_*``
     - out
     - BufRead, BufWrite and BufRelease, ``ctx[7:6]`` = ``BufOwnerMap``
   * - ``buf_rsp_*``
     - in
     - Read answers of this engine only, in command order
   * - ``die_req_*``
     - out
     - One-unit reads of segments (``count`` 1, ``to_host`` 0)
   * - ``die_cpl_*``
     - in
     - Their completions, matched by ``ctx``
   * - ``map_unit_*``, ``map_placed_*``, ``map_passed_*``
     - out, in, in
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

The engine sends the four segments of one page back to back, segment 0
first. The allocator must place them as units 0 to 3 of one NAND page, so
that unit k holds segment k, and report the placements in the order the
pages were sent. Passes can come in any order. A program fail is not handled
(see below).

Cache and tag stage
-------------------

Segment ``s`` of LPN ``n`` is ``n >> 10``, its translation page ``n >> 12``.
The set is the low bits of ``s`` and the tag the rest. There are ``Sets`` x
``Ways`` lines (8 x 4 at full size). Each line has a state (free, loading,
ready), a tag, its handle, and the dirty, pinned and generation bits, with
two counters: operations parked on the line and operations between the tag
stage and their result. A line is a victim only when it is free, or ready,
clean, unpinned and both counters are zero.

The tag stage decides every operation in the cycle after it is picked:

* A hit on a ready line with nothing parked proceeds: the word read is
  queued and the operation waits for its answer.
* A hit on a loading line, or on a line with parked operations, parks in the
  way queue.
* A miss takes a victim line, starts its load and parks in the way queue.
* A miss without a victim, or any operation on a set that already has an
  entry in the no-way queue, parks in the no-way queue.

The way queue head replays once its line is ready. The no-way queue head
replays when its set has a hit or a victim. Both queues are in order, which
keeps the per-LPN order, and the no-way queue never blocks the way queue, so
a full set cannot deadlock the loads behind it.

Entry access
------------

An operation reads its 32-byte word with BufRead. Answers come back in
command order. Stage 1 selects the entry and compares the LPN with a table of
the last 32 applied writes, stage 2 takes the newest of the written value and
the read value, applies the operation, sends the result and change, queues a
masked BufWrite and records the write in the table. Entry writes go ahead of
every other buffer command, so a read issued after a write was queued sees
it, and a read issued before sees the table. The table is deep enough for
every operation in flight.

Hit latency is 6 cycles plus the buffer read round trip, from the request
handshake to ``rsp_valid_o``. The unit test measures 10 to 12 cycles with a
buffer that answers in 2 to 7 cycles. The intake-to-enqueue budget of 16
cycles allots 4 cycles to the map pipeline, and this engine does not meet it
yet.

Segment loads
-------------

A load reads the directory entry of its page, takes an owned handle, and
then either reads the segment's unit (the entry with its unit field set to
the segment index) from NAND into it, or, for a page never written, fills it
with 0xFFFFFFFF through 128 BufWrites. The line becomes ready on the
completion or after the last write. Loads run in parallel, each waiting only
for its NAND read.

Write-back
----------

A write-back starts when ``quiesce_i`` is high, when half of the lines are
dirty, or when the no-way queue head is blocked. The candidate is the first
dirty, unpinned line whose page has no write-back in flight, with the
blocked set first. Each of two contexts handles one page:

#. Four probes pass the tag stage. A ready line of the page is pinned and its
   generation bit cleared.
#. The directory entry of the page is read.
#. Each segment gets a new owned handle. A pinned segment is copied into it
   by the copy engine, a segment that is not loaded is read from the page's
   NAND copy, and for a page never written the handle is filled with
   unmapped entries.
#. Once all four are in, the handles go to the map stream.
#. When the program passes, the directory entry is written, the lines are
   unpinned, and each becomes clean unless its generation bit was set.

An update or load-dirty on a pinned line sets the generation bit, so a
change made after the copy is written back by the next write-back. Only one
write-back per page is in flight, and a second one reads the directory only
after the first has changed it. For example, segment 4 of page 1 is dirty
and written back, and while the program is pending segment 6 of page 1 is
loaded from the old page and updated. The second write-back of page 1 waits
for the first pass and then reads segment 7 from the first one's new page.

A copy ends only when its last BufWrite has left on ``buf_cmd_o``, so the
allocator never gets a handle with a write still pending.

Quiesce, invalidate, load-dirty and reset
-----------------------------------------

``quiesce_done_o`` is high when no line is dirty, no write-back context is
busy and no load-dirty is running. It does not depend on ``quiesce_i``.

``invalidate_i`` closes the ports and waits until every operation, load,
copy and write-back has finished. The lines are then walked, each loaded
line's handle is released, all line state is cleared and the directory is
swept to unmapped.

A load-dirty request becomes four internal operations, one per segment,
which load the segment if needed and mark it dirty. The next request is
taken once all four are done.

After reset the directory is swept to unmapped (``DirDepth`` cycles, 64 Ki
at full size) and ``init_done_o`` rises. Every input stream holds ready low
until then. The buffer manager, the die scheduler and the allocator must be
reset with the engine, because answers and completions of commands issued
before reset are not recognized.

Limitations
-----------

* A NAND read completion is taken as passed whatever its status, and a map
  program fail is not handled.
* One copy job runs at a time, so a write-back of a page with loaded
  segments costs about 256 buffer commands per loaded segment. With a cache
  much smaller than the working set the random test is limited by this and
  sees few results.
* Firmware writes to the directory through ``dir_req`` are only safe while
  the engine is quiesced and its cache holds none of that page.
* The tag stage selects the set, compares the tags and picks a victim in one
  cycle. Nothing has been synthesized or timed.
* A miss read from a page whose write-back has just passed is possible, and
  map-block GC must not erase an old page while such a read is queued.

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
     - Access in the first cycle after reset, hit latency, lookups of pinned
       segments during a held write-back (no NAND read allowed), an update
       of a pinned segment (must go out in the next write-back), two
       write-backs of one page (the second waits and reads from the new
       page), load-dirty, invalidate
   * - ``unit_mapc_random``
     - Random lookups, updates and CAS on all seven ports over a moving
       window of segments, load-dirty requests, quiesce and compare three
       times, reset in mid-traffic, invalidate
