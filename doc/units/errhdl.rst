Error handler
=============

The error handler (``aqf_errhdl``) takes program fails from the write
allocator and sees each failed block through to its retirement. It also
merges every error event into one log stream for the registers. It holds no
RAM. One failed block is handled at a time.

Program fail
------------

A program completion with ``FlashProgramFail`` leaves its pending slot held
and visible to lookups, so reads of its units are still served from the
buffer. The allocator queues a fail event (stream, die, slot, superblock,
first page, summary flag, failed planes). The handler then runs these steps:

#. Clear. The allocator clears the failed blocks' bits in the stream's
   plane mask, if the superblock is still the stream's open one. When the
   stream is filling a program on that die, the clear waits until that
   program is full, because a program keeps the planes it started with. The
   stream is then held while the allocator reads the cleared blocks' summary
   handles from its table, and for one more cycle after the mask changes.
   The answer says whether those handles are still the block's own: they
   are not once the die's summary program has been placed.
#. Re-issue. The allocator reads the failed slot's beats on the failed
   planes from its unit bank, in cycles the die scheduler leaves free. Every
   data beat becomes a unit of the GC stream with its handle, LPN and
   sequence number and is placed with ``MapCas`` from the failed PUA to the
   new one on the error map port, so a host write or trim placed in between
   wins. Pad and summary beats are not re-issued. Beats on planes that
   passed stay where they are.
#. Free. Once every re-issued unit is placed, the allocator offers the end
   of the re-issue, and the handler takes it when every re-issue swap has
   been answered by the map engine. Until then the slot stays visible to
   lookups, so a read that still finds the failed PUA in the map is served
   from the buffer. The slot then leaves the lookups and its release job
   runs with the failed planes skipped, so only the handles of the passed
   planes are released. The moved handles belong to the new program. For a
   failed summary program, the skipped beats hold the block's summary
   handles, which go to the scrub.
#. Quiet. The handler waits until no pending slot of that stream and die
   holds a program of the block, and until every re-issue swap has been
   answered (including swaps still queued in the allocator). Programs placed
   on the block before the clear therefore finish first.
#. Scrub. The block's buffered summary is handed to GC as a scrub job
   (superblock, die, planes, summary handles). GC runs it between victims:
   it walks the entries, checks each against the map and relocates the live
   ones, then releases the summary handles.
#. Retire. ``retire`` {superblock, die, planes} goes to the block manager,
   which sets the retired bits.

The allocator's superblock close passes through the handler. A close of the
superblock being handled is taken into a holding register and sent on to the
block manager after the retire, so that superblock only closes (and can
become a victim) once its failed block is retired, and its later GC skips
the retired block. Closes of other superblocks pass meanwhile. Holding the
close in the allocator instead would stop every later close, and then the
streams and the GC victim that the scrub waits for.

A second fail of the same block while the handler waits in step 4 is taken
at once and runs steps 1 to 3 again, with its planes added to the block.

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
     - A failed block whose buffered summary was no longer held
     - die, planes, superblock, summary page
   * - ``ErrHostUncorrectable``
     - A host read completion with uncorrectable status
     - LPN of the completion (the lowest failing LPN), other fields 0

Each source has a two-entry queue, and the queues are merged round-robin
into an eight-entry log FIFO. A fail event is only taken while its queue has
room, so program-fail records are never lost. A pulse that finds its queue
full is counted in ``log_overflow_o`` (saturating at 0xFFFFFFFF) and its
record is dropped. Firmware should compare the overflow count with the
records it read.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port group
     - Peer
     - Description
   * - ``fail_*``
     - allocator
     - Fail events, valid/ready
   * - ``clear_*``
     - allocator
     - Plane-mask clear; ``clear_ready_i`` is high for one cycle when the
       clear is applied, with ``clear_table_ok_i`` and ``clear_handles_i``
   * - ``reissue_*``, ``reissue_done_*``
     - allocator
     - Re-issue of a failed slot, and its end with the summary handles of a
       failed summary program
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
   * - ``log_*``, ``log_overflow_o``
     - registers
     - Log stream and overflow count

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
       .log_valid_o         (err_log_valid),
       .log_ready_i         (err_log_ready),
       .log_o               (err_log),
       .log_overflow_o      (err_log_overflow)
   );

The allocator's new ports connect by the same names (``fail_*_o`` to
``err_fail_*``, ``clear_*``, ``reissue_*``, ``query_*``, ``err_map_*`` to
``err_map*``), its ``sb_closed_*`` moves to ``alloc_closed*``, and the GC
engine's ``scrub_*`` connect to ``scrub_*``. The handle arrays are
``handle_t [Planes][SummaryHandles]`` (unpacked).

Known limits
------------

* A fail reported after the die's summary program was placed finds the
  summary table overwritten or about to be released. The block is retired
  without a scrub and ``ErrSummaryLost`` is logged, so its live units on
  earlier word lines stay mapped to the retired block. A later GC of that
  superblock cannot find them and its erase is refused.
* Fail events are taken in order. A fail of another block at the head of
  the allocator's fail queue blocks a second fail of the block being
  handled behind it, and the handler then waits for good.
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
  re-issued, not when the programs holding them pass. A victim can then be
  erased while a re-issued copy is still only in the buffer.
* A flush counts a failed host program as done when its units have been
  re-issued into the GC stream, before those programs pass.
* The allocator's ``nand_programmed_o`` counts nothing for a failed
  program, including its passed planes.
* Uncorrectable summary reads in GC are not logged yet, because the GC
  engine has no output for them.
