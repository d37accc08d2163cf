Error handler
=============

The error handler (``aqf_errhdl``) takes program fails from the write
allocator and sees each failed block through to its retirement. It also
merges every error event into one log stream for the registers. It holds no
RAM. Fails are taken as they come, and up to four failed blocks are handled
at once, each scrubbed and retired in turn.

Program fail
------------

A program completion with ``FlashProgramFail`` leaves its pending slot held
and visible to lookups, so reads of its units are still served from the
buffer. The allocator queues a fail event (stream, die, slot, superblock,
first page, summary flag, failed planes), and the handler takes it at once,
whatever earlier fail it is still working on. A taken fail goes into the
fail queue, and the failed blocks wait in a table of ``BlockSlots`` entries
(4) for the block stage, so a fail never waits for another block's scrub.

The fail queue feeds two stages. The clear stage sends the plane-mask clear
of each queued fail in turn, as soon as the clear before it has been
applied. The fail stage then re-issues and takes over one fail at a time,
in the same order, and starts a fail only after its own clear. A takeover
can wait a long time for programs still queued at a busy die, and the clears
of fails taken meanwhile do not wait for it. For
example, the takeover of a fail of die 0 waits for the die's summary program
behind other streams' programs, and a GC program fails on plane 1 of die 1.
That fail is taken and its clear applied at once, so the GC stream places
no more units on that block, and its re-issue starts when the takeover of
the die 0 fail ends.

Every queued fail holds a pending-slot name of its block's stream and die
until its re-issue starts, because a failed program keeps its name until
then. A stream and die have ``PendingSlots`` names (4), and the table names
at most ``BlockSlots`` streams and dies, so the queue has
``BlockSlots x PendingSlots`` places (16) and is never full when a fail is
offered (assertion ``errhdl_fail_queue_room``).

A block is one die's blocks of one superblock in one stream. A fail whose
stream, die and superblock match a table entry joins that entry, and its
planes are added to the block. A fail of a new block takes a free entry.
While the table is full, such a fail is handed back (``fail_defer_o`` with
the handshake), and the allocator keeps it in its slot and offers it again
later. It cannot wait at the head of the queue, because a fail behind it can
be the second fail of a block in the table, which keeps that block from
going quiet until it has joined. A fail that matches an entry whose scrub
has already started opens a new entry at once, or is handed back while the
table is full. It must not wait for the retire. The scrub of a map block
loads its live pages dirty in the map engine, which needs free cache lines.
When the lines that could be written back belong to pages whose write-back
is in the failed map program, only the re-issue of that program frees them,
because it names those pages to the map engine. For example, die 1 of a map
superblock fails on plane 0 at word line 0 and its scrub starts. The map
program of word line 1 then fails on plane 1. Its entry is opened, the
re-issue names its pages to the map engine, they are written again, and the
scrub of plane 0 can finish.

Each fail takes these steps, in order:

#. Clear, in the clear stage. The allocator clears the failed blocks' bits
   in the stream's plane mask, if the superblock is still the stream's open
   one. When the stream is filling a program on that die, the clear waits
   until that program is full, because a program keeps the planes it started
   with. The stream is then held while the allocator reads the cleared
   blocks' summary handles from its table, and for one more cycle after the
   mask changes. ``clear_table_ok_i`` says whether those handles are still
   the block's own: they are not once the die's summary program has been
   placed.
#. Re-issue, in the fail stage. The allocator reads the failed slot's beats
   on the failed planes from its unit bank, in cycles the die scheduler
   leaves free. Every data beat becomes a unit of the GC stream with its
   handle, LPN and sequence number and is placed with ``MapCas`` from the
   failed PUA to the new one on the error map port, so a host write or trim
   placed in between wins. Pad and summary beats are not re-issued. Beats on
   planes that passed stay where they are. Once every re-issued unit is
   placed, the allocator offers the end, and the handler takes it when every
   re-issue swap has been answered. The slot then leaves the lookups and
   releases only the handles of its passed planes. For a failed summary
   program, the skipped beats hold the block's summary handles, which go to
   the scrub.
#. Takeover, in the fail stage. The handler asks the allocator to take over
   every other program placed on the failed blocks that has not completed,
   queued or still filling (see below), and takes the end when every swap
   has been answered.

A fail of a map-stream program (/C) takes the same steps. Its re-issue and
takeover place no unit and make no swap: the allocator names each page on
the failed planes to the map engine, which writes it again from the same
handles, so the end comes as soon as the slots are read.

The block stage takes one entry at a time, the lowest entry with no fail in
the fail queue or the fail stage:

#. Quiet. It waits until no pending slot of that stream and die holds a
   program of the block (``query_busy_i`` low), no fail of the block is in
   the fail queue or the fail stage, and every re-issue swap has been
   answered, including swaps still queued in the allocator. A failed slot
   stays busy until its re-issue ends, so a second fail of the block that
   is still queued in the allocator behind other fails keeps the block from
   going quiet until it has been taken and joined.
#. Scrub. The planes whose summary handles are held are handed to GC as a
   scrub job (superblock, die, planes, summary handles, and for each plane
   the first page past the word lines placed on the block). GC walks the
   entries below that page, checks each against the map and relocates the
   live ones, then releases the summary handles. The allocator writes an
   entry only when it places the unit, so the entries past the placed word
   lines can hold anything the handle held before. The allocator's clear
   gives that page with the handles it reads from its table, from its
   stream cursor when the clear starts (``clear_extent_o``). Handles of a
   summary program come after every data word line of the die, so their
   limit is the summary page. The units of the failed word line and of the
   programs taken over are re-issued instead, and those of a later data
   program that passed before its takeover are moved by the scrub. A unit of a lower word line whose program was
   re-issued or taken over now maps elsewhere, so the walk finds it dead
   and only units of programs that passed are moved. For a map block GC
   checks translation pages against the directory instead and loads the
   live ones dirty in the map engine.
#. Retire. ``retire`` {superblock, die, planes} goes to the block manager,
   which sets the retired bits. Planes whose summary handles were never
   held are logged as ``ErrSummaryLost`` before the scrub. Each failed
   plane gets its handles from one of the three sources below, so a
   correct design never logs this record. It is kept as a check of the
   allocator, for example of a die that completed a summary program ahead
   of an earlier program of its stream. A block that failed above its
   first word line holds passed units that only the scrub moves, and the
   assertion ``errhdl_retire_scrubbed`` checks that each of its failed
   planes was scrubbed before the retire.

``idle_o`` is high when the table is empty and no fail is offered, so no
block waits for its quiet, scrub or retire step and no scrub runs. A block
whose close is still held counts as in hand until the close has been sent
on. The core reaches a quiesce only while ``idle_o`` is high, so a block
that failed before the quiesce is scrubbed and retired before
``STATUS.QUIESCED`` reads 1.

A plane's summary handles come from one of three places, depending on when
the fail arrived:

.. list-table::
   :header-rows: 1

   * - Fail
     - Summary handles of the failed planes
   * - Data program, die's summary program not yet placed
     - The allocator's table, read by the clear (``clear_table_ok_i`` high)
   * - The summary program itself
     - The skipped beats of the failed slot, with the re-issue end
   * - Data program, die's summary program already placed
     - The beats of the taken-over summary program, with the takeover end
       (``take_summary_i`` high). A summary program that passed before the
       takeover came is held by the allocator for it, and so is one that
       failed itself on other planes (its own failed planes come with its
       re-issue end)

For example, take a superblock of 4 word lines per block. Die 1 places its
last word line and then its summary program, and the program of word line 2
fails on plane 0 while both are queued. The table no longer holds plane 0's
handles for the block, but the summary program does. The takeover keeps
those beats out of the summary program's release and hands them over, and
GC scrubs word lines 0 and 1 of plane 0 from them. Word lines 2 and 3 of
plane 0 are re-issued (the failed program by the re-issue, the other by the
takeover), and the scrub stops at page 6, the first page of word line 2.
A fail of the same plane on a lower word line that is taken later moves
that page down.

Takeover interface
------------------

The takeover is the handler's half of the rule that every program already
placed on the failed blocks is taken over and re-issued.
The allocator provides the other half (see the allocator's document,
"Takeover"). The signals are:

.. list-table::
   :header-rows: 1

   * - Signal
     - Dir
     - Meaning
   * - ``take_valid_o``
     - out
     - Asserted after the fail's re-issue end, until ``take_ready_i``.
       Holds ``take_stream_o``, ``take_die_o``, ``take_superblock_o`` and
       ``take_planes_o`` (the planes of this fail) stable
   * - ``take_ready_i``
     - in
     - The allocator has marked every slot of that stream and die whose
       header names that superblock and shares a plane with
       ``take_planes_o`` and that has not completed (waiting in the issue
       queue, queued at the die scheduler, or the filling program), and the
       summary program of that superblock if it completed after a fail of
       the block and is held for this takeover. The failed slot itself is
       not marked
   * - ``take_done_valid_i``
     - in
     - Every beat of the marked slots on ``take_planes_o`` has been read,
       every data beat among them has been placed as a GC-stream unit with
       ``MapCas`` from its old PUA on the error map port (two cycles after
       the last placement, as for the re-issue end), and the held placement
       of that stream and die has been released. Held until
       ``take_done_ready_o``
   * - ``take_done_ready_o``
     - out
     - High in the takeover wait when every error-map swap has been
       answered
   * - ``take_summary_i``
     - in
     - With ``take_done_valid_i``: one marked slot was a summary program,
       and ``take_handles_i`` holds its beats on ``take_planes_o``
   * - ``take_handles_i``
     - in
     - ``handle_t [Planes][SummaryHandles]``, the summary handles per plane
       and index, valid with ``take_summary_i``

The allocator must also keep these rules for a marked slot:

* Its program still goes to the die, and its completion (pass or fail)
  releases only the handles of planes that were not taken over. A fail of
  such a slot reports only planes that were not taken over, and none at
  all if every failed plane was.
* Its units stay visible to pending lookups until their re-issue swaps have
  been answered, as for a failed slot.
* Its beats are read only after its program has completed, because the
  die copies the data from the handles, which the re-issued units and the
  scrub release. ``query_busy_o`` no longer counts it once
  ``take_done_valid_i`` has been taken.
* No program is placed on the failed blocks after the clear. The clear pads
  and issues a program still filling on that die, and later programs of
  the superblock leave the failed planes out of their mask. The die's
  placement is not held: a GC-stream fail whose cursor comes back to the
  die while its own re-issued units wait for placement would otherwise
  wait for itself.
* A re-issued unit, from a failed or a taken-over slot, counts as durable
  (for the GC erase rule and for a flush) only when the program that holds
  it now has passed.

Superblock close
----------------

The allocator's superblock close passes through the handler. A close of a
superblock with a block in the table is taken at once and marked on every
entry of that superblock. It is sent on to the block manager after the last
of them retires, so that superblock only closes (and can become a victim)
once its failed blocks are retired, and its later GC skips them. Closes of
other superblocks pass meanwhile. Holding the close in the allocator instead
would stop every later close, and then the streams and the GC victim that a
scrub waits for.

Log records
-----------

.. list-table::
   :header-rows: 1

   * - ``kind``
     - Source
     - Fields
   * - ``ErrProgramFail``
     - Fail event, when taken
     - die, failed planes, superblock, first page
   * - ``ErrEraseFail``
     - Erase fail pulse from the block manager
     - die, failed planes, superblock
   * - ``ErrGcLost``
     - GC ``lost_*`` pulse
     - die, plane, superblock, page and LPN of the lost unit
   * - ``ErrSummaryLost``
     - Planes of a failed block whose summary handles were not held
     - die, those planes, superblock, summary page
   * - ``ErrHostUncorrectable``
     - A host read completion with uncorrectable status
     - LPN of the completion (the lowest failing LPN), and the die,
       superblock and page where that unit was read (``host_error_place_i``
       from the intake). Planes 0, and die, superblock and page 0 for a
       unit whose map entry was lost
   * - ``ErrMapRead``, ``ErrMapWrite``
     - Map engine error stream (``map_err_*``)
     - As given by the map engine

Each pulse source has a two-entry queue, and the queues and the map
engine's stream are merged round-robin into an eight-entry log FIFO
(``aqf_errhdl_log``). A fail event is only taken while its queue has room,
and a summary-lost record waits for room, so neither is lost. The map
engine holds each record until ``map_err_ready_o``, so its records wait
rather than drop. A pulse that finds its queue full is counted in
``log_overflow_o`` (saturating at 0xFFFFFFFF) and its record is dropped.
Firmware should compare the overflow count with the records it read.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port group
     - Peer
     - Description
   * - ``fail_*``
     - allocator
     - Fail events, valid/ready, and ``fail_defer_o`` with the handshake
       for a fail handed back
   * - ``clear_*``
     - allocator
     - Plane-mask clear; ``clear_ready_i`` is high for one cycle when the
       clear is applied, with ``clear_table_ok_i`` and ``clear_handles_i``
   * - ``reissue_*``, ``reissue_done_*``
     - allocator
     - Re-issue of a failed slot, and its end with the summary handles of a
       failed summary program
   * - ``take_*``, ``take_done_*``
     - allocator
     - Takeover of the other programs on the failed blocks, as above
   * - ``query_*``
     - allocator
     - Block query, answered combinationally by ``query_busy_i``
   * - ``alloc_map_*``, ``map_req_*``, ``map_rsp_*``
     - allocator, map engine
     - Re-issue swaps, passed through to ``MapPortError`` and counted
   * - ``scrub_*``
     - GC engine
     - Scrub job, valid/ready, and a one-cycle ``scrub_done_i``
   * - ``retire_*``
     - block manager
     - Retire request
   * - ``closed_*``
     - allocator, block manager
     - Superblock close, held for the block being handled
   * - ``erase_fail_*``, ``lost_*``, ``host_error_*``
     - block manager, GC engine, host completion port
     - Observed pulses for the log
   * - ``map_err_*``
     - map engine
     - Error records (``err_record_t``), valid/ready
   * - ``log_*``, ``log_overflow_o``
     - registers
     - Log stream and overflow count
   * - ``idle_o``
     - core
     - No failed block in hand, a condition of the quiesce

Core instance
-------------

The handler sits between the allocator, GC engine and block manager as
follows. The allocator's ``sb_closed_*`` goes through the handler, and the
block manager's erase result is observed where GC takes it.

.. code-block:: systemverilog

   aqf_errhdl u_errhdl (
       .clk_i               (clk_i),
       .rst_ni              (rst_n),
       .fail_valid_i        (err_fail_valid),
       .fail_ready_o        (err_fail_ready),
       .fail_stream_i       (err_fail_stream),
       .fail_die_i          (err_fail_die),
       .fail_slot_i         (err_fail_slot),
       .fail_superblock_i   (err_fail_superblock),
       .fail_page_i         (err_fail_page),
       .fail_summary_i      (err_fail_summary),
       .fail_planes_i       (err_fail_planes),
       .fail_defer_o        (err_fail_defer),
       .clear_valid_o       (err_clear_valid),
       .clear_ready_i       (err_clear_ready),
       .clear_stream_o      (err_clear_stream),
       .clear_superblock_o  (err_clear_superblock),
       .clear_die_o         (err_clear_die),
       .clear_planes_o      (err_clear_planes),
       .clear_table_ok_i    (err_clear_table_ok),
       .clear_handles_i     (err_clear_handles),
       .reissue_valid_o     (err_reissue_valid),
       .reissue_ready_i     (err_reissue_ready),
       .reissue_stream_o    (err_reissue_stream),
       .reissue_die_o       (err_reissue_die),
       .reissue_slot_o      (err_reissue_slot),
       .reissue_done_valid_i(err_reissue_done_valid),
       .reissue_done_ready_o(err_reissue_done_ready),
       .reissue_handles_i   (err_reissue_handles),
       .query_stream_o      (err_query_stream),
       .query_die_o         (err_query_die),
       .query_superblock_o  (err_query_superblock),
       .query_planes_o      (err_query_planes),
       .query_busy_i        (err_query_busy),
       .take_valid_o        (err_take_valid),
       .take_ready_i        (err_take_ready),
       .take_stream_o       (err_take_stream),
       .take_die_o          (err_take_die),
       .take_superblock_o   (err_take_superblock),
       .take_planes_o       (err_take_planes),
       .take_done_valid_i   (err_take_done_valid),
       .take_done_ready_o   (err_take_done_ready),
       .take_summary_i      (err_take_summary),
       .take_handles_i      (err_take_handles),
       .alloc_map_valid_i   (err_map_valid),
       .alloc_map_ready_o   (err_map_ready),
       .alloc_map_i         (err_map),
       .map_req_valid_o     (map_req_valid[MapPortError]),
       .map_req_ready_i     (map_req_ready[MapPortError]),
       .map_req_o           (map_req[MapPortError]),
       .map_rsp_valid_i     (map_rsp_valid[MapPortError]),
       .map_rsp_ready_o     (map_rsp_ready[MapPortError]),
       .map_rsp_i           (map_rsp[MapPortError]),
       .scrub_valid_o       (scrub_valid),
       .scrub_ready_i       (scrub_ready),
       .scrub_superblock_o  (scrub_superblock),
       .scrub_die_o         (scrub_die),
       .scrub_planes_o      (scrub_planes),
       .scrub_handles_o     (scrub_handles),
       .scrub_pages_o       (scrub_pages),
       .scrub_done_i        (scrub_done),
       .retire_valid_o      (retire_valid),
       .retire_ready_i      (retire_ready),
       .retire_o            (retire),
       .closed_valid_i      (alloc_closed_valid),
       .closed_ready_o      (alloc_closed_ready),
       .closed_i            (alloc_closed),
       .closed_valid_o      (sb_closed_valid),
       .closed_ready_i      (sb_closed_ready),
       .closed_o            (sb_closed),
       .erase_fail_valid_i  (erase_fail_valid),
       .erase_fail_i        (erase_fail),
       .lost_valid_i        (gc_lost_valid),
       .lost_pua_i          (gc_lost_pua),
       .lost_lpn_i          (gc_lost_lpn),
       .host_error_valid_i  (host_cpl_valid_o && host_cpl_ready_i &&
                             (host_cpl_o.status == CplUncorrectable)),
       .host_error_lpn_i    (host_cpl_o.lpn),
       .host_error_place_i  (host_cpl_place),
       .map_err_valid_i     (map_err_valid),
       .map_err_ready_o     (map_err_ready),
       .map_err_i           (map_err),
       .log_valid_o         (err_log_valid),
       .log_ready_i         (err_log_ready),
       .log_o               (err_log),
       .log_overflow_o      (err_log_overflow),
       .idle_o              (errhdl_idle)
   );

The allocator's new ports connect by the same names (``fail_*_o`` to
``err_fail_*``, ``clear_*``, ``reissue_*``, ``query_*``, ``err_map_*`` to
``err_map*``, ``take_*`` to ``err_take_*``), its ``sb_closed_*`` moves to
``alloc_closed*``, the GC engine's ``scrub_*`` connect to ``scrub_*``, and
the map engine's error stream connects to ``map_err*``. Until the
allocator's takeover and the map engine's stream exist, the core ties them
off. The handle arrays are
``handle_t [Planes][SummaryHandles]`` (unpacked).

Unit testbench
--------------

``dv/unit/errhdl/tb_errhdl.sv`` offers scenarios of one to four fails in
order, as the allocator's fail queue would, and answers every port after a
random delay, with swaps on the error map port before each re-issue and
takeover end. Its model keeps each failed slot's block busy until that
fail's re-issue has ended. A late fail is offered once a scrub runs, opens a
block of its own, and holds the end of that scrub until its re-issue has
ended, as a map engine would. The model predicts from the fails alone each
block's planes, which planes are scrubbed with which summary handles, the
retire and the log records. It checks that each fail is taken within four
cycles of its offer and that each clear is offered as soon as the clear
before it was applied. Clears, re-issues and takeovers must keep the order
of the fails and carry their fields, and a re-issue must come after its
fail's clear. The model also checks that a scrub or retire starts only on a
quiet block, and that a close of a failed block's superblock passes only
after its last retire, while a close of another superblock passes at once.
It then checks GC lost and host records, map records against a stalled log
(the stream waits and nothing is dropped) and map records beside GC pulses.
Run it with ``make test-unit-errhdl``.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``unit_errhdl_directed``
     - Handles from the table, a failed summary program, a lost summary on
       the first word line, a fail after the summary program was placed
       (handles from the takeover), a second fail of a block queued behind a
       fail of another block, two blocks of one superblock with a repeated
       plane, a fail of a block under scrub whose scrub ends only after
       that fail's re-issue, and fails of other blocks and of the same block
       while the first takeover end waits until every fail has been cleared
   * - ``unit_errhdl_random``
     - 60 scenarios of one to four fails over six blocks, with joins,
       random summary flags and handle sources, a third of them with the
       takeover ends held as above. Once a block has a fail without table
       handles, its later fails have none either and none is its summary
       program, as in the allocator. Only a fail on the first word line may
       come without a source, as the assertion on the retire requires

Known limits
------------

* At most ``BlockSlots`` blocks are handled at once. A fail of a fifth block
  is handed back until a retire frees an entry, so it may pass the queue
  several times and reach the handler out of completion order. Its clear is
  sent only when it is taken, so until then its stream keeps placing on the
  failed blocks, and the takeover re-issues those units. We cannot send the
  clear at the hand-back, because the clear hands over the summary handles
  of the failed planes, which then need an entry to wait in, and the
  allocator's table gives them to the stream's next superblock.
* A die that loses its last good plane in an open superblock leaves the
  stream's cursor on an empty die.
* The scrub runs only between victims, and GC does not start it while its
  victim request is outstanding. GC raises that request right after reset,
  while the free count still reads 0, and keeps it up until the first
  superblock closes, so a scrub in that time waits for the collection of a
  victim that GC did not need.
* A read whose map result named the failed PUA before the re-issue swap and
  whose pending lookup reaches the allocator after the slot is freed goes
  to the failed unit on NAND. The window is the few cycles between the map
  engine's host-read result and the pending lookup.
* A failed GC program is counted durable when its units have been
  re-issued, not when the programs holding them pass, and a flush counts a
  failed host program as done at the same point. The takeover rules above
  ask the allocator to change this.
* The allocator's ``nand_programmed_o`` counts nothing for a failed
  program, including its passed planes.
* Uncorrectable summary reads in GC are not logged yet, because the GC
  engine has no output for them.
