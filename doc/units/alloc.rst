Write allocator
===============

The write allocator (``aqf_alloc``) gives every host and GC write unit its
physical unit address (PUA). It keeps one open superblock per stream, fills
one-shot programs die by die, writes each unit into a program slot of its
channel, sends the map update and, once a program is full, hands it to the
die scheduler. Handles stay in the slot until their program passes, so reads
of a unit whose program has not passed are served from its buffer handle.

The design is split over these files:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``aqf_alloc``
     - Flush fence, superblock close bookkeeping, ``idle_o`` and
       ``init_done_o``
   * - ``aqf_alloc_pkg``
     - Pool size, slot header, unit store entry and job types
   * - ``aqf_alloc_place``
     - Stream cursors, superblock requests, pad timer, the first placement
       stage
   * - ``aqf_alloc_pick``
     - Eligible streams, the round-robin stream pick, the next superblock
       request and the next-die search
   * - ``aqf_alloc_item``
     - The unit that the picked stream places
   * - ``aqf_alloc_push``
     - The second placement stage, with the unit store and summary writes,
       the issue push and the map update queues
   * - ``aqf_alloc_clear``
     - Plane-mask clear after a program fail
   * - ``aqf_alloc_pend``
     - The 16 channel slices and the logic they share, with the requests
       broadcast to the slices and the selects of their views
   * - ``aqf_alloc_chan``
     - One channel slice: the channel's slot headers, slot state and name
       map, the start checks, the free-slot pick, its unit store and
       release hold
   * - ``aqf_alloc_match``
     - Pending lookup compare against one slice's 32 headers
   * - ``aqf_alloc_finish``
     - Completion stage, slot finish, passed reports, GC durable count and
       re-issue carry counts
   * - ``aqf_alloc_recover``
     - Re-issue, takeover and held-slot query requests of the error
       handler, the late-lookup drain
   * - ``aqf_alloc_issue``
     - Filling program of each stream, issue queue and program requests to
       the die scheduler, and the queue of program fails to the error
       handler
   * - ``aqf_alloc_store``
     - One channel's unit store, its port arbitration, write queue, copy
       and release readers
   * - ``aqf_alloc_lookup``
     - The two pending lookup stages and the select of the slices' hits
   * - ``aqf_alloc_reissue``
     - Read-back of a failed or taken-over program's units for their
       re-issue
   * - ``aqf_alloc_take``
     - Takeover of the programs placed on failed blocks
   * - ``aqf_alloc_hold``
     - Release hold of one channel's slots that carry re-issued units
   * - ``aqf_alloc_source``
     - Drain of the re-issue and takeover sources for the release hold
   * - ``aqf_alloc_summary``
     - Owned-handle walk at superblock open and the summary handle table
   * - ``aqf_alloc_cpl``
     - Merge of the channels' copies and releases with summary writes, and
       ``gc_data_release_o`` and ``map_data_release_o``
   * - ``aqf_alloc_mappass``
     - Pass reports of the map stream, one per translation page (/C)

Streams
-------

There are three streams in /D: host hot (``StreamHot``), host cold
(``StreamCold``, units with ``host_unit_t.cold`` set) and GC (``StreamGc``).
/C adds the map stream (``StreamMap``), which takes the translation-page
units of the map engine (see Map stream).
A stream asks for a superblock only when it has a unit waiting and no open
superblock. One request is outstanding at a time and the grant is taken to
belong to it. GC goes first when several streams wait. The block manager
decides when a host stream may have one, the allocator just waits. The GC
and map streams may take the reserve.

After a fatal AXI error (``fatal_i``) GC frees no superblock again, so the
host streams may take the reserve as well. A host stream that has no
superblock and no request while no superblock is free is then flagged on
``host_drop_o``. Its next unit is not offered to the allocator. The core's
drop stage (``aqf_core_fatal_drop``) takes it from the intake, releases its
handle on a buffer command port of its own and answers it on the intake's
write response port as a map update with ``failed`` set, so its command
completes with internal error. The map engine's answers go first on that
port. No read can name such a handle, because the unit has no map entry and
no slot, and the hazard table holds reads of its LPNs until the write has
completed, so the release needs no ordering against copies.

The GC stream is treated the same way after the fatal error. While no
superblock is free it asks for none, and once it has no superblock either,
``gc_drop_o`` is raised. Every GC unit offered is then taken on ``gc_unit``
and not placed. The GC engine sees ``gc_drop_o`` with the handshake and
releases the unit's handle itself, so the unit stays at its victim PUA,
which is never erased after the fatal error. A re-issued or taken-over unit
is taken from the re-issue reader in a cycle with map queue room and becomes
a ``MapCas`` from its failed PUA to lost on ``err_map``, so the error handler
still gets one answer per unit. Its carried count is taken off at once, so a
flush no longer waits for it. Its handle is kept, because the failed slot
can still serve copies from it until the late-lookup drain, and no program
will release it.

A dropped unit never reaches NAND, so nothing may count it as durable. A
dropped host unit marks its fence epoch, and the fence that completes over
that epoch raises ``fence_done_lost_o`` with ``fence_done``. The mark then
passes to the next epoch and stays until reset, because every later flush
covers the same write. The intake completes such a flush with internal
error. A dropped GC unit stops ``gc_durable_o`` until reset, so no victim
collected before the fatal error that may still hold the unit's data is
erased.

A request that a stream made before the fatal error while no superblock was
free would wait for good. Only the GC stream can be left with one, because
a host stream asks only while the block manager can grant at once. While
``fatal_i`` is high and no superblock is free, a waiting request is
withdrawn: ``sb_req_valid_o`` falls without a handshake and the stream is
empty again, so its units are dropped as above. The block manager keeps no
state for a request it has not taken.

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

Program slots and unit store
----------------------------

Every program holds a slot from its first unit until its handles are
released. The slots form a pool of ``PoolSlots`` (32) per channel, shared by
the channel's dies and streams. The die scheduler and the error handler know
a program by its name {stream, die, ring slot}, where each stream and die
has ``PendingSlots`` (4) ring slots taken in ring order. A name map in flops
gives the pool slot of each name. A slot header (superblock, die in channel,
first page, summary flag, good planes, unit count, stream, ring slot, close
generation, fence epoch, durability ring index, re-issue carry counts) is
kept in flops.

A stream may start a program on die ``d`` when all of these hold:

* it has a free ring slot on ``d``,
* fewer than two of its programs on ``d`` are outstanding,
* the channel of ``d`` has a free pool slot, and for a host stream more than
  ``PoolReserve`` (1) free slots,
* the channel's store write queue has room.

A program counts as outstanding from its first unit until its completion is
accepted, whatever its status. The free pool slot (lowest index) is picked
one cycle ahead from the next state of the busy bits.

Units (``pending_unit_t`` with four flag bits) are kept in beat order in
the channel's unit store, a one-port RAM of ``PoolSlots`` x 64 entries
addressed by {pool slot, beat}. At full size that is 2,048 x 100 bits in
three ``fakeram7_2048x39`` per channel, 48 macros in all. There is no other
copy of the handles. Four users share the store's port:

.. list-table::
   :header-rows: 1

   * - User
     - Access
     - Priority
   * - Die scheduler beat reads (``pend_rd_*``)
     - Read, data two cycles later, never stalled
     - Always first
   * - Placement writes
     - Through a 4-entry write queue
     - Round robin with the next two
   * - Copies and releases
     - Read, one beat a grant, in turn once the release job's copies are out
     - Round robin
   * - Re-issue reads
     - Read, one at a time
     - Round robin

The three users below the die scheduler load a registered port stage. A die
scheduler read in the same cycle takes the port and the staged access waits
a cycle. The winner of each cycle, die scheduler read or staged access, is
registered at the macro inputs (address, write enable, data and request),
so every bank of the store has its own registered inputs and no access
reaches the macros through the name map or the grant mux in its own cycle.
Read data leaves two cycles after the die scheduler's request, and the
copy, release and re-issue results a cycle later than the port stage. Every
access passes that one register, so the RAM sees them in grant order. A copy
first searches the write queue and takes the unit from there on a match. A
program is sent to the die scheduler only once none of its units is left in
the write queue or the port stage, so beat reads never need that search,
and releases and re-issue reads only touch passed or failed programs.

.. list-table::
   :header-rows: 1

   * - Table
     - Wrapper
     - Size at full size
     - Macros
   * - Unit store, one per channel
     - ``aqf_ram_1p``
     - 2,048 x 100
     - 3 ``fakeram7_2048x39`` each, 48 in all
   * - Summary handle table
     - ``aqf_ram_1p``
     - 2,048 x 32
     - 1 ``fakeram7_2048x39``

A unit enters the write queue in the cycle after its handshake, and its map
update enters the map queue in the same cycle, so the map engine sees the
update at the earliest one cycle after the unit can be found by a copy.

Channel slices
--------------

The pending table is built as one slice per channel (``aqf_alloc_chan``,
16 at full size). A slice keeps its channel's 32 slot headers, the slot
state (busy, live, failed planes, full, taken, took, hidden, takeover wait)
and the name map of its four dies in flops, next to the channel's unit
store and release hold. It takes the channel's allocations, unit writes,
completions, finishes and releases, picks its own free slot and compares a
pending lookup with its own headers. The name map of a slice has
``Streams x 4 x 4`` entries (48 in /D, 64 in /C). Four tables of the
allocator outside the slices are still read at a random index through more
than 64 entries at full size: the GC durable ring (256 entries in /D), the
map-stream pass queue (128 entries in /D, where the map stream is not used),
and the per-stream good-block masks that placement and the summary walk read
(192 and 768 entries). The selects across slices also add up to 512 entries
where a 32-slot select inside each slice feeds a 16-way channel select in the
same cycle. The synthesis document lists them with the rest of the design's
exceptions.

Work that names a slot from outside its channel reaches the slice through a
register that is broadcast to every slice with the channel, and comes back
through a select by that channel of one header at most. The selects are fed
by registers in the slice, or by the compare of one slice in the lookup's
second stage, which returns a hit and a slot. Writes from the shared logic
(allocation, unit writes, issue, completion, finish, marks) are broadcast
with a channel enable.

.. list-table::
   :header-rows: 1

   * - Request
     - Registered request
     - Answer
     - Cycles added
   * - Completion
     - The completion stage
     - Header read in the slice as the completion is taken in
     - 1 to the slot finish and the fail event
   * - Slot finish
     - Finish broadcast
     - Finished header, for the passed report and the durable count
     - 1 to ``passed_*`` and the durable count
   * - Re-issue or takeover read
     - Name or pool slot in the reader
     - Slot, header and failed planes, registered in the slice
     - 1 to the reader's load
   * - Takeover marks
     - Takeover request register
     - Names, slots and placement fields of the four ring slots
     - 1 before ``take_ready_o``
   * - Fail waiting in its slot
     - The slice's pick of its next waiting fail
     - Slot, header and failed planes of that fail
     - 1 to the fail queue
   * - Held-slot query
     - Query register
     - Busy bit, registered in the slice
     - 2 to ``query_busy_o``
   * - Pending lookup
     - First lookup stage
     - Hit and slot of the channel's compare
     - None

A completion is taken in only when it can leave the stage in the next
cycle, because the die scheduler, the lookups and the testbench count it as
done from its handshake. It needs room in every channel's release queue,
and it never follows a completion that reports a fail in the next cycle. It
does not need room in the fail queue (see Takeover). A slice that still
finds its release queue full at
the finish holds the release as in Release of a re-issued unit.

``query_busy_o`` answers the query of two cycles before. It also reads busy
while the query inputs differ from those of either of the two cycles
before, and when a program of the query's stream, die and superblock
started in the cycle before, because only such a start can make the block
busy again. The error handler can
therefore take a low ``query_busy_o`` as it did before.

The issue queue does not read a header. It keeps the program fields of each
stream's filling program from its first unit and sends them with the
program, and it learns from the slice of the queue head's channel whether
units of that slot are still in the store's write queue.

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
``host_pace_ok_i`` is low, in the same cycle, because the pacing credit
charges a host unit at its handshake on ``host_unit_*`` and not at the later
pulse.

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
     - ``pending_ref_t`` {stream, ring slot}, zero-extended
   * - ``ctx``
     - {pool slot, stream, die, ring slot} in the low bits

A completion with ``FlashPass`` frees the program for lookups at once and
queues its release at the channel's store. The releases are one
``BufRelease`` per beat in beat order, skipping beats that carry the pad
handle (``cfg_i.pad_handle``), so every data handle and every summary handle
is released exactly once. The slot and its name are free again once its last
beat has been read out.

``gc_data_release_o`` pulses one cycle after each ``BufRelease`` of an
owned GC data handle leaves on ``buf_cmd``. Owned units are the GC stream's
relocated units and re-issued units that were relocated units before. Pad,
summary and host write handles never pulse it. At most one release leaves a
cycle, so one bit is enough.
``nand_programmed_o`` gives the unit count of the passed program (data, pad
and summary beats alike) two cycles after the completion handshake.

A superblock is reported on ``sb_closed`` once it is fully placed and every
program of it, data and summary, has passed.

A completion with ``FlashProgramFail`` leaves the slot held with all its
handles and still visible to lookups, and queues a fail event on
``fail_*``. The error handler then drives the plane-mask clear
(``clear_*``), the re-issue of the failed planes' units (``reissue_*``) and
the block query (``query_*``), as described in the error handler's document.
Re-issued units are placed in the GC stream ahead of GC units, with
``MapCas`` on ``err_map`` and no relocation slot. They are not counted on
``gc_placed_o``. The re-issue reads the failed slot through the store port,
one unit at a time. Two cycles after the last one has been placed, the end of
the re-issue is offered on ``reissue_done``. The error handler takes it once
every re-issue swap has been answered, so until then a read that still finds
the failed PUA in the map is served from the slot's handles. After the
late-lookup drain (below) the slot is freed as if it had passed, except that
its release skips the failed planes. The handles of those planes are
released by the programs that now carry the units (see Release of a
re-issued unit).

Takeover
--------

After the re-issue, the error handler asks for the takeover of every other
program on the failed blocks (``take_*``). The request is registered and
sent to the slice of its die, so ``take_ready_o`` rises one cycle after
``take_valid_i`` at the earliest. In the cycle of ``take_ready_o`` the
allocator marks each program of that stream and die that has not
completed, names that superblock and has a failed plane that no earlier
takeover took. That covers programs in the issue queue, programs queued at
the die scheduler and the program still filling. No program is marked in a
cycle in which a completion is taken in or leaves the completion stage, so
a program is either marked or has completed. The marked planes of a slot are kept in the slot table
(``taken_q``).

A filling program that is marked is padded at once and issued as it stands.
The takeover reads the marked slots one at a time, lowest page first (so a
summary program comes last), each once its program has completed. It must
wait for that, because until then the die still takes the program's data
from the very handles that the re-issued units and the scrub take over, and
their new owners may release them early. It uses the re-issue reader, which
reads only the beats on the newly taken planes. Each data beat becomes a GC-stream
unit with ``MapCas`` from its old PUA on the error map port, exactly as a
re-issued unit, and the beats of a summary program on those planes give the
summary handles returned on ``take_handles_o`` with ``take_summary_o``. Two
cycles after the last unit was placed, ``take_done_valid_o`` is raised.

A marked program still goes to the die. Its completion is handled as
follows.

.. list-table::
   :header-rows: 1

   * - Completion
     - Action
   * - Pass, or fail only on taken planes
     - Treated as passed, but held back until the takeover has drained. The
       slot stays visible and keeps its handles until then, and its release
       skips the taken planes, whose handles now belong to the re-issued
       units or the scrub
   * - Fail on a plane not taken
     - Fail event with only those planes, then an ordinary re-issue of them

A completion never waits for the fail queue. A fail that finds the queue
(four entries) full is kept in its slot (``owed``) and joins the queue in a
later cycle with room and no fail from the completion stage. Each slice
offers its waiting slots in turn, registered, and the channels take turns
too. A fail that the error handler hands back because its block table is
full goes back to its slot the same way. Before this, completions waited for
room, so a takeover that needed the completion of a marked program waited
for the error handler, which waited for the takeover.

A summary program can complete between a fail of its stream, die and
superblock and the mark of that fail's takeover, for example when it was
queued right behind the failed program and passes while the re-issue runs.
Its release would free the summary handles that the scrub of the failed
block needs, so the slice parks it instead. Each slice keeps, per stream and
die, the superblock of the latest fail and its failed planes that no
takeover has marked yet. A summary program of that superblock that passes
(or fails only on taken planes) with one of those planes among its own is
held like a marked slot whose completion was held back, but it gives its
name back at once. The takeover of its superblock sees the parked slot as
one more entry beside the names of its stream and die, marks it, reads its
summary beats last and finishes it after the drain, as for any held
completion. A parked or marked summary program that a later fail of its
block still needs when its takeover finishes it is parked again for that
fail's takeover.

The slice notes at the completion which of the waiting planes the summary
program still owes a takeover (``owe_q``), and keeps them with the slot. A
fail of the die's next superblock can replace the waiting planes before
those takeovers come, and that must not free the program early. No fail of
the block itself can come later, because every other program of the block
on that die was placed before the summary program, and a die completes the
programs of one stream in order.

A summary program can also fail itself in that window, on planes other than
the waiting ones. Its fail event reports only its own failed planes, and it
keeps its name, because its own re-issue needs it. The takeover sees it in
the parked entry with its failed planes counted as taken, marks and reads
the planes it owes and leaves its completion alone, because the re-issue
end finishes the slot. That release then skips both its failed and its
taken planes, so the summary handles of the first go to the scrub with the
re-issue end and those of the second with the takeover end. The re-issue
can also end before the takeover has marked it, for example when the error
handler handed the first fail back and took the summary program's fail
first. The slot is then parked at the re-issue end instead of finished, its
name goes back, and the takeover finishes it later like any parked slot.
The release of such a slot skips the planes of its own fail as well.

For example, die 1 fails word line 4 on plane 0 while its summary program
is queued, and the summary program then fails on plane 1 while word line 4
is re-issued. Its fail event names plane 1 only. The takeover of the
plane-0 fail marks the summary program on plane 0 and returns that plane's
handles, the summary program's own re-issue end returns those of plane 1,
and none of its handles is released.

Parked slots are found by pool slot, so they hold no name. A held name
would count against the four names of its stream on the die, and a
re-issue that runs ahead of the takeover may need every GC name of that
die. A data program that passes before the takeover marks it is released
as usual, and its units on the failed blocks are moved by the scrub, which
walks them as live units of the block.

``query_busy_o`` stops counting the taken planes of a slot once
``take_done`` has been taken, and the pending lookup stops hitting them
after the drain. A re-issued unit counts as a carried unit until the program
that holds it now passes (see Re-issued units), so neither a flush nor the GC
durable count takes it as durable earlier.

The plane-mask clear keeps no unit off the failed blocks by holding the
stream on the die until the takeover ends. A program that the stream is
filling on the failed die at the clear is padded instead, and the clear then
takes the mask bits away, so every later program on that die leaves the
failed planes out. Holding the die until ``take_done`` would stop a GC
stream whose cursor comes back to that die while it still has re-issued or
taken-over units to place, and the takeover could never end.

A clear can take the last good plane of the die on which a stream's cursor
waits for its next program (for example, both planes of die 0 fail in one
program). The stream then passes over that die as if its program had been
placed: the cursor moves to the next die with a good plane, a new word line
starts after the last die, and the superblock is finished when the skip
passes its last word line or the die's summary program. A skip waits for the
clear's hold to end, so the die search already sees the new mask, and two
skips of a stream are at least a cycle apart.

Late-lookup drain
-----------------

A host read looks up the map and then, a few cycles later, the pending
lookup. If the read saw the old PUA just before a re-issue swap took effect,
it must still find that PUA's slot. A failed slot therefore leaves the
lookups only after a drain, and so do the taken planes of a marked slot and
a marked slot whose completion was held back.

The allocator raises ``drain_flip_o`` for one cycle when the re-issue end or
the takeover end has been taken, and waits for ``drain_done_i``. The read
router flips its drain epoch and raises ``drain_done_i`` once every host read
that entered the map before the flip has left (see the read router's
document). One flip serves every request raised before it. Because the
error handler takes each end only after its swaps were answered, a read that
still carries the old PUA entered the map before the flip, so it passes the
pending lookup while the slot is visible.

Release of a re-issued unit
---------------------------

A re-issued or taken-over unit keeps its buffer handle, so for a while two
slots name that handle: the old one, which still serves lookups of the old
PUA until the late-lookup drain, and the new one. The handle is released
once, by the new slot, and only when both of these hold:

* the new program has passed,
* the old slot has left the lookups, and every copy decided from it before
  that has gone out on ``buf_cmd``.

The old slot's release skips the failed or taken planes, as described
above. The two slots are often on different channels, whose copies and
releases are merged round robin, so the store order of one channel does not
cover this case.

``aqf_alloc_hold`` tracks it with two bits per pool slot, one for the open
re-issue and one for the open takeover. A bit is set when a unit read back
by that source is written into the slot (``carry_t.take`` names the source).
When the source leaves the lookups (the re-issue's slot finish, or the
takeover's hide after its drain), we note how many copies its channel has
queued so far and wait until that many have left the store. The bit is then
cleared in every slot. A new source of the same kind is not started before
that, so one bit per kind is enough, because the error handler runs one
re-issue and one takeover at a time.

A slot finish (pass, re-issue end or held-back takeover completion) does
everything it did before, including leaving the lookups and the fence and
close bookkeeping, but its release job is held while either bit is set. Each
slice keeps its own bits and tickets, and ``aqf_alloc_source`` keeps the
channel and the ticket each draining source waits for. A slice releases its
held slots lowest slot first, one job every other cycle at most, in cycles
with no other finish on its channel. A held slot keeps its pool slot and its
name until the release has been read out.

For example, a GC program B takes units re-issued from a failed host
program A on another channel, and the error handler waits several thousand
cycles for the swaps. B passes first. Its completion is accepted and B
leaves the lookups, but its release waits. A read that still found the old
PUA copies from A's handle. Once A has been finished after the drain and that
copy has left, B's release goes to its store.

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
and do not hold it up. GC programs are not counted, except for the host
units re-issued into them (see below).

Re-issued units
---------------

A unit read back for re-issue is not durable until the program that now
carries it passes. Each such unit is counted from the cycle it is read back,
as a host unit of its first program's fence epoch or as a GC unit, and the
slot it is placed in keeps a count of the carried units of each kind. When
that slot passes, or fails and is re-issued in turn, its counts are taken
off. ``fence_done`` also waits until no host unit of the old epoch is
carried, and the GC durable count (``gc_durable_o``) does not move while any
GC unit is carried.

GC data programs enter the durable ring (``Dies x PendingSlots`` entries) at
their first unit and leave it in that order once completed. A program that
fails, or whose completion a takeover holds back, leaves the ring at its
completion, because its re-issue or takeover needs new GC programs and the
GC stream cannot start one while the ring is full. The counts of the
programs that left the ring are added to ``gc_durable_o`` only while no such
program waits for its slot finish and no GC unit is carried. For example,
with a failed GC program at the ring head, the GC programs started after it
still pass and leave the ring, and ``gc_durable_o`` takes all their units at
once after the re-issued units' new programs have passed.

Pending lookup and buffer commands
----------------------------------

A lookup (``pend_lookup``) is accepted when the first lookup stage is free or
moving on. In the next cycle its PUA is compared with the 32 slot headers of
its channel, in that channel's slice. It hits when a live slot holds the
PUA's die, superblock and plane, the page is in the slot's word line (or is
the summary page of a summary slot) and the program has not passed. The
result (hit, PUA, destination) is valid two cycles after acceptance when
``pend_result`` is not stalled. A lookup accepted in a cycle after a
completion's handshake misses that program, and one accepted in the same
cycle can still hit it.

A hit queues one ``BufCopy`` (handle of that unit, ``dest``) at the
channel's store. The copy can leave on ``buf_cmd`` before the result is
taken. A hit needs a free entry in the channel's copy queue (four entries),
so it waits in the first stage while that queue is full and is compared
again in every cycle it waits. A miss goes to the die and never waits for
the copy queue. The queue drains only as fast as the store's releases and
copies leave on ``buf_cmd``, and under heavy releases it can stay full for
a hundred cycles or more. A miss held there would also hold every later
read of the read router, whose lookups are in order.

The ready towards the read router does not see the compare. While a lookup
is in the stage, the next one is taken only if the lookup's channel has copy
room, whether it hits or not, so the slices' compare stays off the path to
the read router and the map result pop. A miss that leaves without copy room
therefore leaves the stage empty for one cycle. For example, with the copy
queue of channel 3 full, a miss on channel 3 accepted in cycle 10 gives its
result in cycle 12, and the next lookup is accepted in cycle 12 rather than
11.

A release job at the head of a store's release queue first waits for the
copies that were queued when it got there. Every copy of one of its handles
was decided before its slot left the lookups, so it is among them. From then
on the job and the newer copies take the buffer reads in turn, so a lookup
that hits on the channel every cycle slows the release down to one beat
every other read but never stops it. The store's results leave in read
order. The channels are merged round robin,
and their results alternate round robin with summary writes onto
``buf_cmd``. The merge holds nothing, so a result that has left its store is
on ``buf_cmd``. A handle is named by one slot, except a re-issued unit's,
whose release waits as described in Release of a re-issued unit.

Throughput
----------

Placement takes one unit a cycle across all streams, with the streams served
round-robin. Every data or pad unit costs one summary write and, later, one
release on the single ``buf_cmd`` stream, so the sustained rate is one unit
every two cycles when the buffer takes a command every cycle, and lower while
copies are being sent. Each unit takes three store accesses on its channel
(write, beat read, release read), so a channel's port is far from busy when
placement moves to a new channel at each program. Placement waits while the
summary handle walk writes a pair of handles, one cycle per pair.

Pool progress
-------------

The pool never blocks for good, also with a failed program, a summary
program and a fence holding slots. Every slot is in one of these states:

.. list-table::
   :header-rows: 1

   * - State
     - Leaves it by
     - Needs a new slot
   * - Filling
     - Filling up, the pad timer or a fence pad
     - No
   * - Issued
     - Die scheduler completion
     - No
   * - Passed, releasing
     - Release reads (store port, round robin) and ``buf_cmd``
     - No
   * - Failed, waiting for re-issue
     - Re-issue through the GC stream, then the drain
     - Yes, a GC program
   * - Marked by a takeover, completed and held back
     - The takeover's reads and placement, then the drain
     - Yes, a GC program
   * - Finished with re-issued units, release held
     - Its sources leaving the lookups, and their copies
     - No, but a source may still need a GC program

A summary program is an ordinary issued program, and a fence only pads
filling programs, so both leave by the first two rows. A marked program
that is still filling is padded, so it also leaves by the first two rows. The die scheduler's
reads never wait for the allocator and the release readers only wait for the
port and the buffer, so every slot that is not failed is freed in bounded
time without taking a slot. Host streams never take the last free slot of a
channel, so a freed slot can always go to the GC stream, which places
re-issued units ahead of GC units. The pool can therefore only block if
every slot of a channel is failed, held by a takeover or held for the release
of re-issued units, which needs ``PoolSlots`` programs of one channel failed,
marked or carrying re-issued units before one re-issue finishes. The error
handler re-issues one program at a time and every fail clears planes from
the stream's mask, but the design does not bound the count of waiting
failed slots below 32 by itself (see Known limits).

A bound from the names covers the geometries tested. Every busy slot holds
the name of its stream and die until its release, and a channel has
``Streams x DiesPerChannel x PendingSlots`` names. At the small geometry (2
dies a channel) that is 24 names for 32 slots, so the pool can never be full
and a re-issue never waits for a slot. At full size (4 dies a channel) a
channel has 48 names, so the pool can fill, and the bound above rests on
the count of failed and held slots, which the design does not limit (see
Known limits).

A free pool slot is not all the GC stream needs to start a program. It also
needs a free name on its cursor's die, room in the durable ring and, when it
has placed its whole superblock, the close of the superblock before the
last. A failed or held-back GC program leaves the durable ring at its
completion (see Re-issued units), so the ring does not wait for a re-issue.
The other two can still wait for one, which stops every stream (see Known
limits).

The pool test (``unit_alloc_pool``) runs the unit testbench over 8,000 host
units with four slots a channel, fails 8% of data programs on one plane and
re-issues and takes
them over through a model of the error handler, with fences every few
hundred cycles. It requires that a channel's pool was full while holding a
failed program and a summary program with a fence open, full while holding
a failed or taken-over program, a marked slot and a summary program with a
fence open, that a store port was wanted by all four users in one cycle, and
that the run ends idle with every check passed. The second state needs a
fail on the last data word line of a block, so that the block's summary
program is queued right behind it and is held for the fail's takeover. At
the ordinary fail rate that happens on some seeds only, so until the state
has been seen the bench fails such a program on one plane 40% of the time.
With that, the state is reached on every seed from 1 to 30, and the test
runs seed 4.

Unit testbench
--------------

``dv/unit/alloc/tb_alloc.sv`` checks placement order, program contents,
summaries, map updates, releases, copies, fences and closes against its own
model. Its error handler model re-issues each failed program and then takes
over the block. It predicts the marked programs from the programs it saw
issued and completed: a program is marked when it placed its first unit
before the mark and completed after it. It checks that every takeover moved
exactly the data units on its planes of those programs, each with a swap
from its old PUA, that a queued summary program's handles come back, and
that a marked program's fail reports only the planes not taken over. A
summary program issued after the mark may or may not have been marked, so
only its handles are checked when the takeover reports one. The model also
keeps the failed planes of each fail until its takeover marks. A summary
program of that stream, die and superblock that passes on one of those
planes meanwhile must come back from that takeover with its handles. One
that an earlier takeover still held when a later fail of its block came may
come back from the later takeover, and then its handles are checked too.

For the drain, the testbench models the read router's counter: a flip
waits for every lookup it has decided. At some re-issue and takeover swaps
it decides a lookup of the PUA the unit leaves and offers it three cycles
after the next flip, so it reaches the pending lookup after the slot would
have been freed without the drain. Such a lookup must hit.

In the takeover test, half of the re-issue ends are taken only once every
re-issued unit's new program has passed (or after 20,000 cycles), as when the
swaps are answered slowly (``+slow_end_rate`` sets the share, 0 in the other
tests). A late lookup then hits the old slot after the new program passed,
and its copy must leave before the handle's release. The takeover test needs
at least one such slow end, the takeover and pool tests need at least one
lookup that hit an old slot after the new program passed, and a copy or a
hit of a released handle fails every test.

``dv/unit/alloc/tb_alloc_fatal.sv`` drives the fatal-error cases directly,
with simple models around the allocator: a block manager that takes a
request only while its free count is above 0, a die that completes each
program when told, and an error handler that re-issues each fail at once.
The failed plane's units are found from the host map updates it saw, and
each must come back as exactly one swap from its PUA to lost.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``unit_alloc_directed``, ``unit_alloc_random``
     - Host and GC traffic, retired blocks, fences, a reset in traffic
       (random only)
   * - ``unit_alloc_take``
     - Host streams with 15% of data programs failing on one plane. It
       requires a takeover of a program queued at the die, of a program not
       yet issued and padded, of a summary program and of a summary program
       that passed before its takeover, and late lookups that hit
   * - ``unit_alloc_sumfail``
     - Host streams. The last word line of a die fails on its lowest good
       plane, and that block's summary program, held until every data
       program of the block has completed, fails on another plane. The
       takeover of the first fail waits until the summary program has
       completed. It requires at least one such case, checks that the
       takeover returns the summary handles of the waiting planes, that the
       re-issue end returns those of the summary program's own failed
       planes, and that none of them is released
   * - ``unit_alloc_sumdefer``
     - As ``unit_alloc_sumfail``, but the bench hands the data fail back
       (``fail_defer_i``) until the summary program's own re-issue has
       ended, so the slot is parked at that end. It requires at least one
       data fail taken after such a re-issue
   * - ``unit_alloc_copy_room``
     - Host streams, with lookups only where the test makes them. The
       completions of channel 0 are held and ``buf_cmd`` is held low while
       hits of one of its pending units fill its copy queue. A lookup of a
       passed unit of channel 0 must then give its miss two cycles after
       acceptance, and a lookup of the pending unit must give no result
       for 200 cycles and then hit once ``buf_cmd`` moves again
   * - ``unit_alloc_large_block``
     - Blocks of 1,024 pages
   * - ``unit_alloc_pool``
     - Four slots a channel, as above
   * - ``unit_alloc_fatal_flush``
     - Directed (``tb_alloc_fatal``). A flush over passed programs completes
       without the lost mark. Then a host program fails on plane 0 after the
       fatal error with no superblock free: its four units must be swapped
       to lost from their PUAs, the flush over them and a later flush must
       complete with the lost mark
   * - ``unit_alloc_fatal_gc_request``
     - Directed (``tb_alloc_fatal``). The GC stream asks for a superblock at
       an empty free list, then the fatal error comes: the request must be
       withdrawn, the GC unit handed back, and the units of a host program
       that then fails must be swapped to lost and the flush over them
       complete with the lost mark
   * - ``unit_alloc_fatal_gc_durable``
     - Directed (``tb_alloc_fatal``). The GC stream fills its superblock
       while every program passes except its first data program of the last
       word line, and then asks for a superblock at an empty free list. At
       the fatal error that request must be withdrawn. The held program then
       fails on plane 0: its units there must be swapped to lost, and
       ``gc_durable_o`` must never take the held program's units

Reset and idle
--------------

After reset the summary handle table is cleared by a sweep of 2,048 cycles
at full size. The unit stores are not cleared, because a beat is read only
after it was written. ``init_done_o`` rises at the end of the sweep, and
every input stream's ready stays low until then. ``idle_o`` is high when no program is partly filled or being
built, no slot is held, no fence is open and no buffer command is waiting.

Port changes
------------

``aqf_alloc`` has the takeover ports of the error handler's document
(``take_*``, ``take_done_*``), the drain handshake with the read router
(``drain_flip_o``, ``drain_done_i``) and ``gc_data_release_o``. The program
request's ``ctx`` carries the pool slot above {stream, die, ring slot}.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``drain_flip_o``
     - out
     - One cycle, asks the read router to flip its drain epoch
   * - ``drain_done_i``
     - in
     - High while no host read of the epoch before the last flip is
       between the map request and the pending lookup answer
   * - ``fatal_i``
     - in
     - High from the fatal AXI error until reset
   * - ``host_drop_o``
     - out
     - Per stream, high for a host stream whose next unit must be dropped
   * - ``gc_drop_o``
     - out
     - High while the GC stream's units are taken and not placed
   * - ``fence_done_lost_o``
     - out
     - With ``fence_done``, a host unit of the fenced writes was dropped
       after the fatal error

Map stream
----------

In /C the map engine (``aqf_map_nand``) sends the four segments of each
translation page it writes back as four units on ``map_unit``, segment 0
first. Each unit carries its owned handle, the spare LPN
``0x80000000 | t`` of translation page ``t`` and sequence number 0. The map
stream places them like any other stream, in arrival order and into whole
one-shot programs, and issues its programs with ``ClassGcProg``. The four
units of a page must land on units 0 to 3 of one page of one plane. That
holds because placement fills four units of a plane before it moves on, and
because a map-stream pad starts only when the cursor is at unit 0. The pad
timer still runs, so a page that has arrived waits at most
``cfg_i.pad_timeout`` cycles for its program to be issued. While
``map_pad_i`` is high (the core drives it with the quiesce request) and no
map unit waits, the map stream pads its filling program at once, because
a quiesce waits for every write-back program to pass.

A map unit has no map update, so the map stream does not wait for room in
the map update queues, as the other streams do. This matters because the
map engine closes its ports while its in-flight operations wait for a
segment to be written back. The host map queue then fills, and a map
stream that waited for it would never place the write-back that frees the
engine.

Map units write their spare LPN into the summary like any other unit, so the
summary of a map block lists ``0x80000000 | t`` for each page unit and
0xFFFFFFFF for each pad. They have no map update and are not counted on
``host_placed_o`` or ``gc_placed_o``, but ``stream_placed_o[StreamMap]``
pulses once per map unit, so ``STREAM_UNITS[3]`` counts them.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``map_unit_valid_i``, ``map_unit_ready_o``, ``map_unit_i``
     - in, out, in
     - Map units (``pending_unit_t``: handle, LPN, sequence number)
   * - ``map_pad_i``
     - in
     - Pad the map stream's filling program when no map unit waits
   * - ``map_placed_valid_o``, ``map_placed_o``
     - out
     - One cycle per translation page, two cycles after its unit 3 was
       taken, with the PUA of unit 0. Pages are reported in arrival order.
   * - ``map_passed_valid_o``, ``map_passed_o``
     - out
     - One cycle per page of a map-stream data program that passed, with the
       PUA of unit 0 of that page
   * - ``map_failed_valid_o``, ``map_failed_o``
     - out
     - One cycle per page of a map-stream data program on a failed or
       taken-over plane, with the PUA of unit 0 of that page
   * - ``map_data_release_o``
     - out
     - One cycle after each ``BufRelease`` of a map-stream data handle
       leaves on ``buf_cmd``

When a map-stream data program completes, ``aqf_alloc_mappass`` reports
every page of it on each plane that neither failed nor was taken over,
three pages a plane, one a cycle and page by page.
A page that holds only pads is reported too, and the map engine ignores a
PUA it never placed. The reports of one program take ``3 x G`` cycles, while
filling a program takes at least ``12 x G`` placements, so the queue of
programs to report (``2 x Dies`` entries) never fills. Summary programs of
the map stream are not reported. The release of a map-stream data handle is
marked in its release job, because every non-pad beat of such a program is
a map unit, and ``map_data_release_o`` lets the core count the map engine's
write-back handles until they are back in the pool.

A failed or taken-over map-stream program goes through the re-issue reader
like any other, but its units are not placed again. The reader pulses
``map_failed_o`` with the PUA of unit 0 of each page it reads, and the
slot's release skips those planes as usual, so the four handles of the page
go back to the map engine, which sends them again as a new page. Nothing is
sent on the error map port for them, because a map unit has no host LPN.
Such a slot, and a takeover of the map stream, also skips the late-lookup
drain: no map entry names a map unit, and the drain could wait for a host
read that the map engine holds until the failed page has been written
again, which a second fail of that page would keep behind the first.

In /D the map ports are tied off in the core (no unit is offered), and
``StreamMap`` has no state, since ``Streams`` is 3.

Known limits
------------

* The grant carries no stream, so only one superblock request is
  outstanding. A host request that the block manager holds at the reserve
  floor would also hold back a GC request behind it.
* See the error handler's document for the limits of program-fail
  handling.
* The sustained rate is set by the buffer command stream, not by placement.
* The count of failed and marked slots waiting on one channel is not
  bounded below ``PoolSlots`` by the design. At full size the pool of a
  channel can therefore fill with them (see Pool progress), and no
  assertion checks for it.
* A failed program keeps its name until its re-issue ends. When all four
  names of the GC stream on the die its cursor waits on belong to failed
  programs, the GC stream cannot start a program there, so the re-issue in
  progress never places a unit and placement stops. The unit testbench can
  reach it with 12% of GC programs failing and no plane-mask clear.
* A failed program keeps its superblock from closing until its re-issue
  ends, and a stream that has placed its whole superblock waits for the
  superblock before the last to close. When that is a GC superblock whose
  failed program waits behind the re-issue in progress, the GC stream gets
  no new superblock and placement stops. ``unit_alloc_cpl`` stops so at its
  listed seed 9 (see the parked summary limit below). Closing such a superblock
  early is not a fix, because GC could then collect it while the map still
  points at the failed pages. A wait table of two entries, to which such a
  superblock left close tracking so that its stream could take a new one,
  was tried and taken back, because with it ``unit_alloc_cpl`` stopped at
  its seed 9 (a re-issue of stream 1 on die 3 had swapped none of its 12
  units at the watchdog). Why that re-issue stopped was not looked into.
* The clear pads the filling program on the failed die instead of holding
  placement of the stream on that die until the takeover ends (see
  Takeover). The error handler's document asks for the hold.
* The takeover ends only after every marked program has completed, so the
  error handler's fail stage waits for them. The error handler's document
  expects the takeover to end without waiting for those programs.
* A slice keeps the failed planes waiting for a takeover for one
  superblock per stream and die, the one of the latest fail. A summary
  program of an older superblock that completes after a fail of a newer one
  on the same die is not parked. The die runs a stream's programs in order,
  so this needs completions out of order within a die.
* The search for a parked slot compares the stream, die and superblock of
  every pool slot of the channel in the cycle of the takeover's mark, ahead
  of the header select that the names also go through, and the block query
  does the same for parked slots. Neither path has been synthesized.
* A summary program that fails itself, on planes other than those waiting
  for a takeover, is re-issued as usual, and the end of its re-issue
  releases its beats on the waiting planes. Only its failed planes' handles
  go to the error handler.
* A parked summary program keeps its superblock from closing until its
  takeover ends, a little after the failed program of that superblock
  stops keeping it at its re-issue end. Parking changed the timing of
  ``unit_alloc_cpl`` enough that its listed seed 9 now meets the next
  superblock stop above: at the watchdog the GC stream had placed its whole
  superblock and waited for its superblock before the last to close, whose
  failed GC program was one of four fails queued behind a re-issue of
  the hot stream that had placed 7 of its 12 units. Of seeds 1 to 16 the
  test passes on 1, 4 and 13 (before parking on 2, 9, 10 and 15), and every
  other seed stops at the watchdog with a re-issue open.
* A slot that carries re-issued units keeps its pool slot after its program
  passed until the sources of those units have left the lookups, which can
  take as long as the error handler waits for the swaps. It is counted among
  the slots that can fill a channel's pool.
* A source's bit is cleared only when every copy its channel queued up to
  its leave has gone out, including copies of other slots, so under heavy
  copy traffic on that channel the hold lasts a few cycles longer than
  needed.
* The unit testbench drives no plane-mask clear and no block query, so the
  clear's pad and ``query_busy_o`` are only exercised at the top level.
* A map-stream program that fails is handled like a data program: its
  units would be re-issued through the GC stream with compare-and-swaps on
  their spare LPNs, which for translation pages are not LPNs. The map engine
  does not handle a map program fail either, so a fail on a map program
  breaks the map. A plane-mask clear that asks for a pad while the map
  cursor is inside a page holds the map stream on that die until the pad
  can start, which it never does if no more map units come.
* The map stream is exercised only at the /C top level. The unit testbench
  ties it off.
* Two flop arrays of the allocator are still read at a random index through
  a mux of more than 64 entries. The GC durable ring (``Dies x
  PendingSlots`` entries, 256 at full size) is read at its head and marked
  passed at the ring index of a completion, and the map-stream pass queue
  (``2 x Dies`` entries, 128 at full size, /C only) is read at its head.
  Neither is sliced or in a RAM yet.
