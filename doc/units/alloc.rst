Write allocator
===============

The write allocator (``aqf_alloc``) gives every host and GC write unit its
physical unit address (PUA). It keeps one open superblock per stream, fills
one-shot programs die by die, writes each unit into the pending-program
table, sends the map update and, once a program is full, hands it to the die
scheduler. Handles stay in the table until their program passes, so reads of
a unit whose program has not passed are served from its buffer handle.

The design is split over five files:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``aqf_alloc``
     - Flush fence, superblock close bookkeeping, ``idle_o`` and
       ``init_done_o``
   * - ``aqf_alloc_place``
     - Stream cursors, superblock requests, pad timer, the two placement
       stages, map update queues
   * - ``aqf_alloc_pend``
     - Pending slots, the per-channel unit banks, program issue, program
       completions, pending lookup
   * - ``aqf_alloc_summary``
     - Owned-handle walk at superblock open and the summary handle table
   * - ``aqf_alloc_cpl``
     - Copy of every pending handle, the reader that turns copies and
       releases into buffer commands, and the merge with summary writes

Streams
-------

There are three streams in /D: host hot (``StreamHot``), host cold
(``StreamCold``, units with ``host_unit_t.cold`` set) and GC (``StreamGc``).
A stream asks for a superblock only when it has a unit waiting and no open
superblock. One request is outstanding at a time and the grant is taken to
belong to it. GC goes first when several streams wait. The block manager
decides when a host stream may have one, the allocator just waits.

The grant gives the superblock and its retired-block mask (bit
``die * Planes + plane``). A good block is one whose bit is clear. A die with
no good block is skipped.

A stream that has placed its whole superblock (every summary issued) asks for
the next one when its next unit arrives. It also waits while the superblock
before the last one has not closed, because close tracking keeps two
superblocks per stream.

Placement order
---------------

Units of one stream are placed in the order they arrive. A program on die
``d`` at word line ``w`` holds 12 x G units, where G is the number of good
planes of ``d``. Unit ``u`` of the program (its beat index) lands on

* page ``3w + u / (4G)``,
* the ``(u / 4) mod G``-th good plane of ``d``, counted from plane 0 upward,
* unit ``u mod 4``,

so the PUA is ``{superblock, page, die, plane, unit}`` (``pua_t``). For
example, with planes 0 and 2 good (G = 2), beats 0 to 3 go to page 3w plane
0, beats 4 to 7 to page 3w plane 2 and beat 8 to page 3w+1 plane 0.

When a program is full the cursor moves to the next die number that has a
good plane, at the same word line. After the last such die it returns to the
first one and the word line goes up by one. Die numbers interleave channels
(die = die in channel x Channels + channel), so consecutive programs go to
different channels.

A program is started on a die only when its stream has a free slot there and
fewer than two programs of that stream and die are outstanding. A program
counts as outstanding from its first unit until its completion is accepted,
whatever its status. While a die is blocked the stream waits, and other
streams go on.

Summary pages
-------------

Every good block of an open superblock has ``SummaryHandles`` owned handles
(4 at full size, 1 at the small test geometry). At grant the allocator walks
the blocks in (die, plane) order and takes the handles from ``own_*``, one a
cycle, with ``own_ready_o`` raised only while it needs one. A retired block
costs one idle cycle of the walk. Placement on a die waits until the walk has
passed that die. One walk runs at a time, in grant order.

Each placed data or pad unit writes its LPN (0xFFFFFFFF for a pad) into the
summary of its block. Entry ``index = page * 4 + unit`` goes into summary
handle ``index / 1024``, 32-byte word ``(index mod 1024) / 8`` and lane
``index mod 8``. The write is one ``BufWrite`` with the value in bits
``32 * lane`` upward of ``data`` and the 4-bit byte mask of that lane set in
``mask``. There is exactly one write per placed unit.

After die ``d``'s program on the last word line is full, the stream programs
the summary page of ``d`` before it moves on. The summary program has page
``PagesPerBlock - 1`` and 4 x G beats. On each good plane, in ascending
order, beats for units 0 to 3 carry summary handles 0 to ``SummaryHandles-1``
of that block and the pad handle beyond, each with LPN 0xFFFFFFFF and sequence
number 0. The summary program is sent to the die scheduler only after every
buffer write pushed before its last beat has been accepted on ``buf_cmd``, so
the summary data is in the buffer before the program can read it.

Pending-program table
---------------------

Every program holds a slot from its first unit until its handles are
released. Each stream and die has ``PendingSlots`` (4) slots, taken in ring
order, skipping slots still held. A slot header (superblock, first page,
summary flag, good planes, unit count) is kept in flops. Units
(``pending_unit_t``: handle, 32-bit LPN, 48-bit sequence number) are kept in
beat order in one bank per channel, an ``aqf_ram_2p`` addressed by
``pending_addr_t`` {stream, die in channel, slot, beat}. The die scheduler
reads it on ``pend_rd_*``. Read data comes one cycle after ``pend_rd_en_i``,
every cycle, with no stall.

A unit is written into its bank and into the handle copy in the cycle after
its handshake, and its map update enters the map queue in the same cycle, so
the map engine sees the update at the earliest one cycle after the bank has
it.

.. list-table::
   :header-rows: 1

   * - Table
     - Wrapper
     - Size at full size
   * - Unit bank, one per channel
     - ``aqf_ram_2p``
     - 4,096 x 96
   * - Handle copy for copies and releases
     - ``aqf_ram_1p``
     - 65,536 x 16
   * - Summary handle table
     - ``aqf_ram_2p``
     - 4,096 x 16

The handle copy lets copies and releases read handles without taking the
die scheduler's bank port. Placement writes have priority on its single port.

Map updates
-----------

.. list-table::
   :header-rows: 1

   * - Unit
     - Port
     - Request
   * - Host
     - ``host_map``
     - ``MapUpdate``, ``lpn``, ``new_entry = pua_to_entry(pua)``,
       ``ctx = {tag, index}`` in the low 13 bits
   * - GC
     - ``gc_map``
     - ``MapCas``, ``lpn``, ``expected = pua_to_entry(victim)``,
       ``new_entry = pua_to_entry(pua)``, ``ctx`` = relocation slot

Pad units have no map update. The results go to the intake and to GC, not to
the allocator. ``host_placed_o``, ``gc_placed_o`` and ``stream_placed_o``
pulse for one cycle per host or GC unit, two cycles after its handshake. Pad
and summary beats are not counted there. Host placement waits while
``host_pace_ok_i`` is low.

Program issue and completion
----------------------------

A full program goes on ``prog_req`` in the order programs become full.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``cls``
     - ``ClassHostProg`` for hot and cold, ``ClassGcProg`` for GC
   * - ``die``, ``block``
     - Die and superblock
   * - ``planes``
     - Good-plane mask of the die
   * - ``page``
     - 3w, or ``PagesPerBlock - 1`` for a summary
   * - ``unit``, ``to_host``
     - 0
   * - ``count``
     - 12 x G, or 4 x G for a summary
   * - ``handle``
     - ``pending_ref_t`` {stream, slot}, zero-extended
   * - ``ctx``
     - {stream, die, slot} in the low bits

A completion with ``FlashPass`` frees the program for lookups at once and
queues its release. The releases are one ``BufRelease`` per beat in beat
order, skipping beats that carry the pad handle (``cfg_i.pad_handle``), so
every data handle and every summary handle is released exactly once. The
slot is free again after its last handle has been read out.
``nand_programmed_o`` gives the unit count of the passed program (data, pad
and summary beats alike) one cycle after the completion handshake.

A superblock is reported on ``sb_closed`` once it is fully placed and every
program of it, data and summary, has passed.

A completion with ``FlashProgramFail`` leaves the slot held with all its
handles and still visible to lookups, and queues a fail event on
``fail_*``. The error handler then drives the plane-mask clear
(``clear_*``), the re-issue of the failed planes' units (``reissue_*``) and
the block query (``query_*``), as described in the error handler's document.
Re-issued units are placed in the GC stream ahead of GC units, with
``MapCas`` on ``err_map`` and no relocation slot. They are not counted on
``gc_placed_o``. Two cycles after the last one has been placed, the end of
the re-issue is offered on ``reissue_done``. The error handler takes it once
every re-issue swap has been answered, so until then a read that still finds
the failed PUA in the map is served from the slot's handles. The slot is
then freed as if it had passed, except that its release skips the failed
planes.

Pad timer
---------

A program that has units but has had no new unit for ``cfg_i.pad_timeout``
cycles is padded. The first pad beat is placed ``pad_timeout + 2`` cycles
after the handshake of the last unit at the earliest. Pad beats carry the pad
handle, LPN 0xFFFFFFFF and sequence number 0, write 0xFFFFFFFF into the
summary and have no map update. Once a stream pads, its new units wait until
the program is full. The timer runs for every stream, GC included.

Flush fence
-----------

A fence (``fence_*``, with a tag) is taken only while no other fence is open,
so fences complete in order. Taking it starts a new fence epoch. In the next
cycle every partly filled hot or cold program is padded. ``fence_done``
(with the tag) is raised once every host program that took its first unit
before or in the cycle of the fence handshake has passed, at the earliest two
cycles after the handshake. Programs started later belong to the next epoch
and do not hold it up. GC programs are not counted.

Pending lookup and buffer commands
----------------------------------

A lookup (``pend_lookup``) is accepted when the first lookup stage is free or
moving on. In the next cycle its PUA is compared with every slot of its die.
It hits when a slot of any stream holds the PUA's superblock and plane, the
page is in the slot's word line (or is the summary page of a summary slot)
and the program has not passed. The result (hit, PUA, destination) is valid
two cycles after acceptance when ``pend_result`` is not stalled. A program
whose completion was accepted before the cycle of the compare is a miss, and
one whose completion is accepted in that cycle still hits.

A hit queues one ``BufCopy`` (handle of that unit, ``dest``). The copy can
leave on ``buf_cmd`` before the result is taken.

Copies, releases and summary writes share one ordered stream. One reader
walks the handle copy for copies and releases with copies first. A release
job only becomes visible to the reader together with, or after, every copy
decided before the program was freed, so a handle is never released ahead of
a copy from it. Read results and summary writes then alternate round-robin
onto ``buf_cmd``.

Throughput
----------

Placement takes one unit a cycle across all streams, with the streams served
round-robin. Every data or pad unit costs one summary write and, later, one
release on the single ``buf_cmd`` stream, so the sustained rate is one unit
every two cycles when the buffer takes a command every cycle, and lower while
copies are being sent.

Reset and idle
--------------

After reset the three RAMs are cleared by a sweep. It takes as many cycles
as the handle copy has entries (2,048 at the small geometry, 65,536 at full
size). ``init_done_o`` rises at its end, and every input stream's ready stays
low until then. ``idle_o`` is high when no program is partly filled or being
built, no slot is held, no fence is open and no buffer command is waiting.

Known limits
------------

* The grant carries no stream, so only one superblock request is
  outstanding. A host request that the block manager holds at the reserve
  floor would also hold back a GC request behind it.
* See the error handler's document for the limits of program-fail
  handling.
* The sustained rate is set by the buffer command stream, not by placement.
