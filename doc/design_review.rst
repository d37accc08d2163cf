Design review
=============

The plan was reviewed before design work by reviewers who saw only the
requirements and the plan. They worked concrete cases through it (operations
meeting on the same state, full queues, errors and resets in mid-operation)
and recomputed its budgets. A second reading of the plan added the cases
numbered R1 to R6. Each row gives the failing case, its severity, the fix
taken into the design or the reason for none, and the test or run that
covers it. A row whose test is not written yet says so.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - GC stops above the stop watermark while the credit balance is below
       the window. Nothing adds credit again and host writes hang.
     - critical
     - Pacing applies only while GC collects for space. The balance is
       cleared when GC stops and never rises above 64 G.
     - ``unit_gc_directed`` and ``unit_gc_random`` (balance carried across
       victims and cleared at GC stop, checked against a model), ``gc_episodes``
       (host writes keep completing after each stop).
   * - 2
     - A wear-leveling victim or a victim near all valid has V equal to U.
       GC adds no credit, so host writes stop with free superblocks left.
     - major
     - A wear-leveling victim shares its cost with the greedy victim after
       it (row WL1 below). Near-all-valid victims slow the host in proportion
       but never to zero, because a GC unit earns at least U/64+1.
     - ``unit_gc_directed`` (pair pacing, host units during an all-valid
       victim), ``wear_level``, ``wear_unbroken`` and ``gc_reserve_floor``.
   * - 3
     - The first 64 live entries take every relocation slot and the 65th
       check result blocks the map output, stalling the swaps that would
       free slots.
     - critical
     - A relocation slot is reserved before each check and freed at once for
       a dead entry. Every map requester reserves its result space at issue.
     - Result reservation: ``unit_map_random``. Slot reservation:
       ``unit_gc_directed`` (all 64 slots busy with slow reads) and
       ``gc_slow_reads``.
   * - 4
     - Programs keep every die busy, erases wait as the lowest class and the
       reserve empties.
     - major
     - An erase goes ahead of programs after an age limit, or whenever the
       free count is at or below the start watermark. At most two programs
       per die and stream are queued.
     - ``unit_diesched_directed`` (erase aging and the free-count rule),
       ``gc_reserve_floor`` (each erase within its age limit).
   * - 5
     - Reads reach a die every 150 cycles during a 1,000-cycle program. Four
       reads use the four suspends and the fifth waits about 400 cycles.
     - critical (both rules are required)
     - The fourth window uses a longer hold. Reads that meet an operation
       already suspended 4 times are reported apart from the maximum and
       99.99th percentile, and a missed bound is a known issue.
     - ``unit_diesched_directed`` (cap of 4, no window for GC reads),
       ``read_meets_fourth_suspend``, ``read_wait``, ``sva_diesched_suspend``
       and the bounded proof in ``make formal`` (depth 30). The long
       read-wait run (``make read-wait``) misses the bound, and its longest
       wait is that of a read that met a fourth suspend (see the known
       issues).
   * - 6
     - /C: a segment copied for write-back is evicted before its program
       passes, a miss loads the old translation page, and an update after
       the copy is lost.
     - critical
     - A segment in a write-back stays pinned until its copy is taken. It
       may then be evicted, and a miss on it waits until the directory
       changes at program pass, so it never loads the old page. An update
       after the copy bumps a generation and keeps the segment dirty. One
       write-back per translation page. This rule replaced pinning until
       program pass, and the /C write-back model checks it.
     - ``unit_mapc_directed`` (a miss during a write-back, an update during
       a write-back, two write-backs of one translation page),
       ``unit_mapc_random`` and the ``mapc_writeback`` Murphi model with its
       counterexamples. /C is not run at the top level yet.
   * - 7
     - /C at full size: each relocated unit costs about four map units, one
       data victim needs about 4.5 superblocks and the reserve empties.
     - critical
     - A second GC victim context for map superblocks runs whenever closed
       map superblocks exceed a limit. Map units count as GC units in the
       pacing and may use the reserve.
     - ``unit_blkmgr_map`` (map superblocks kept apart from data victims,
       map victim pick, count at zero), ``unit_gc_map`` (limit, live pages
       loaded dirty, flush at a victim's tail, erase at zero after the fence,
       map units in the pacing) and ``unit_mapc_fence`` (segment loads in the
       read fence). The corner test at the reserve floor is not written,
       because /C has no top-level test yet.
   * - 8
     - A program fails on one plane, the open superblock's plane mask still
       includes it, later word lines land in the retired block and its count
       never reaches zero.
     - major
     - The retired block's bit is cleared in the open superblock's mask
       before the die's next word line, and placement on that die waits.
     - ``unit_errhdl_directed`` (mask clear before the re-issue and the
       retire) and ``err_program_fail_stripe``.
   * - 9
     - Reset arrives while a program and an AXI miss are outstanding. After
       the sweep an old completion matches a new command id, and a stale R
       beat fills a new miss slot.
     - major
     - The AXI port shares the block's reset. After reset the block
       discards flash completions until every channel reports idle.
     - ``reset_mid_traffic``, ``regs_reset``, ``unit_diesched_directed``
       (reset drain), ``unit_map_random`` (reset in mid-traffic).
   * - 10
     - With 64 superblocks of 16 pages the LPN space does not fit beside the
       reserve and open streams, and with 64 pages the garbage left is too
       small to measure write amplification.
     - major
     - The write-amplification run uses at least 256 superblocks of 64-page
       blocks.
     - ``wa_steady`` under ``make wa``, which passes with the block's write
       amplification at 0.9987 of the reference's.
   * - 11
     - GC map checks take every miss slot or fill the write-back buffer, so
       a host miss waits an extra round trip and a hit overruns 16 cycles.
     - major
     - Eight slots are kept for host operations, the write-back buffer has
       32 lines, fill replays alternate with new requests, and misses to a
       fully pending set are counted.
     - ``unit_map_random`` (slot reservation), ``latency_hit``,
       ``latency_miss`` (a miss costs 11 cycles beyond its round trip, the
       same as a hit) and ``latency_gc`` (listed until it is shown to
       finish).
   * - 12
     - One-port macros without write masks need a read and a write for
       every update, halving the update rate.
     - major
     - The data array is sliced by entry into eight banks with write
       buffers and forwarding. Valid, dirty and replacement bits are in
       flops.
     - ``unit_map_directed`` (back-to-back updates and lookups). Synthesis
       of the full-size design has not finished (see the known issues).
   * - 13
     - With 256 tags and few test dies the dies limit the read rate, so a
       small test reports a miss against correct logic.
     - major
     - The read-throughput run uses all 64 dies with a tR of 1,500 cycles.
     - ``read_rate`` (perf build).
   * - R1
     - Line L is evicted dirty (write-back 1, ID 3), reloaded from the
       write-back buffer, updated and evicted again (write-back 2, ID 7)
       before write-back 1 is acknowledged. AXI may apply the two writes in
       either order and DRAM ends with the old line.
     - critical
     - A line's second write-back is held in the buffer until the first is
       acknowledged, and a fill matching two buffered copies takes the newer.
     - ``unit_map_two_writebacks`` and ``unit_map_newest_copy``, and the
       Murphi map-cache model with its counterexample variants.
   * - R2
     - A GC-relocated unit is placed in a partly filled program, the
       victim's count reaches zero and it is erased. A reset then drops the
       pending program, so the only copy of flushed data is gone.
     - critical
     - A victim is erased only after every unit relocated out of it has
       been programmed successfully. GC may start the next victim meanwhile.
     - The erase monitor of every GC test (no erase of a block holding the
       only programmed copy of an LPN's latest data), ``unit_gc_directed``
       (the durability assertion), and the Murphi ordering model with its
       counterexample variant. Units re-issued after a program fail count
       as durable only when their new programs pass:
       ``rec_reissue_durable`` (fail, flush, reset before the re-issue
       passes, rebuild) and ``unit_alloc_pool``.
   * - R3
     - Sequence numbers restart at reset. After a power cycle a new write
       gets a lower number than the old copy on NAND, and the next rebuild
       picks the old data.
     - critical
     - ``SEQ_NEXT`` loads the counter. Firmware loads it above every number
       found on NAND before it opens the host port.
     - ``regs_rw`` (``SEQ_NEXT`` load and read back) and
       ``rec_rebuild_seq_next``: two power cycles with overwrites of the
       same LPNs, a rebuild from the spares after each reset, and
       ``SEQ_NEXT`` loaded one above the largest number found. The second
       rebuild must give every LPN its latest write. Run without the load,
       the test fails with 74 of its 192 LPNs rebuilt to older data.
   * - R4
     - After a program fail the scrub reads units of word lines placed but
       not yet programmed, marking good data lost, or waits for a
       retirement that waits for the scrub, deadlocking the GC stream.
     - major
     - On the fail status the block's plane-mask bit is cleared at once.
       Programs already placed on the block finish, then the whole buffered
       summary is scrubbed, then the block is retired.
     - ``unit_errhdl_directed`` and ``unit_errhdl_random`` (clear, re-issue,
       quiet, scrub, retire in that order), ``err_program_fail_stripe``,
       ``err_program_fail_overwrite`` and ``err_summary_fail``,
       ``err_mixed``, ``rec_second_fail`` and ``rec_fail_after_summary``
       (a fail after the die's summary program was placed is scrubbed from
       the summary handles of the taken-over summary program).
   * - R5
     - A victim's summary page is unreadable, so its live units cannot be
       found, its count never reaches zero and GC stops for good. Summaries
       of superblocks open at a reset were never programmed at all.
     - major
     - When a summary is unreadable, GC reads the block's units and takes
       the LPNs from their spares. Live units that remain are found by a
       sweep of the map and swapped to lost.
     - ``unit_gc_directed`` and ``unit_gc_random`` (unreadable summaries,
       unreadable units under them, the map sweep with host writes between
       its lookups and swaps), and ``err_summary_unit_lost`` at the top
       level (an unreadable summary with an unreadable live unit under it,
       the LPN swapped to lost and the superblock erased).
   * - R6
     - Reset arrives while a die holds a suspended program, or halfway
       through a program's unit beats. The channel never goes idle, or the
       sequencer takes the next header as a unit beat.
     - major
     - ``flash_halt_o`` tells the sequencers that the block is in reset.
       They drop a partly received command, resume and finish suspended
       operations, and report idle only when nothing is in flight.
     - ``reset_sequencer``.

Review of the storage change
----------------------------

The first full-size synthesis showed a 256 x 256 dependency matrix in the
hazard table and over 1,300 macros in the allocator's pending table and
handle copy. The plan was changed to a counted hazard table, a pool of
program slots per channel with a one-port unit store, storage budgets and an
owned-handle pool that host data cannot take. The changed plan was reviewed
once more from the requirements and the plan alone.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 14
     - A write of LPN 7 is still between compare and insertion when a read
       of LPN 7 is compared. The read counts nothing, dispatches and returns
       the old data.
     - critical
     - The command in the insertion stage is compared directly and added to
       the new command's compare vector.
     - ``unit_hazard_pairs`` (every ordered type pair, 0 to 3 cycles apart)
       and ``unit_intake_directed``.
   * - 15
     - A write stays in the table while 300 other commands pass, so a 9-bit
       age reads a later conflicting read as older. The read misses its
       decrement and never dispatches.
     - critical
     - No age in the decrement. A command broadcasts its retire only after
       its own count is zero, so every live conflicting entry is younger and
       counted it.
     - ``unit_hazard_long_hold`` (one entry held over 512 insertions, then
       a conflicting command behind it).
   * - 16
     - Tag 5 retires with its broadcast queued, the host reuses tag 5 for a
       conflicting write, and a read compared after it is decremented by the
       old broadcast and passes the new write.
     - critical
     - An entry stays in the table until its broadcast passes, and the host
       completion is posted from the broadcast stage. A broadcast that passes
       a command in the count pipeline is subtracted only if its tag is set
       in that command's compare vector.
     - ``unit_hazard_tag_reuse`` (completion, tag reuse and a conflicting
       read in consecutive cycles with the broadcast queue backed up) and
       ``unit_hazard_random``.
   * - 17
     - Program P1 at word line w fails on plane 2 while P2 at w+1 on the
       same blocks is queued. P2 passes into the failing block, is neither
       re-issued nor scrubbed, and the victim's erase is refused forever.
     - critical
     - The failed planes leave the mask at the fail. The error handler takes
       over every program already placed on the failed blocks and scrubs
       only units whose programs passed, then retires the blocks.
     - ``rec_fail_queued`` (the next program full and queued on the die at
       the fail, then GC of the superblock to its erase), ``rec_fail_filling``
       (the next program still filling at the fail is padded and issued as
       it stands), ``unit_alloc_take`` (takeover of queued, filling and
       summary programs) and ``unit_errhdl_directed``. The die's placement
       is not held until the takeover ends. The clear pads the filling
       program and later programs leave the failed planes out, because a
       held GC-stream die could wait for its own re-issued units.
   * - 18
     - Relocated units hold their owned handles until their GC programs
       pass, so a share sized for the 64 slots caps GC, and one shared pool
       lets host data or GC data starve the summaries.
     - major
     - Owned handles come from a pool that host data cannot take, and the
       block counts its owned handles per share (allocator summaries, GC
       summary reads, GC data) and stops asking at each share. The pool size
       is stated in the interface specification.
     - ``rec_paced_owned`` (host writes hold every write handle while paced,
       with GC collecting) and ``unit_gc_directed`` (share counts).

Cases of the /C map engine
--------------------------

These /C cases came up once the /C tests ran at the top level, and were
worked through like the rows above.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - A map-stream program fails. Its translation-page units are re-issued
       like data units, with compare-and-swaps on the host LPNs that their
       page numbers alias, and the map is corrupted.
     - critical
     - A failed or taken-over map page is not re-issued. The allocator
       names it to the map engine, which sends the same four handles again
       as a new page, and the directory keeps its old entry until a program
       of the page passes. Pages on good planes pass as usual. The scrub of
       a failed map block checks its pages against the directory and loads
       the live ones dirty, so the block is retired only after they have
       reached the engine.
     - ``unit_mapc_map_fail`` (engine, one fail in five map programs). The
       top-level test ``c.err_map_program_fail.1`` is to come.
   * - C2
     - A flush of LPNs 100 to 131 completes, and LPN 132 of a write of LPNs
       132 to 139 accepted just before it is not on NAND yet.
     - none (test)
     - The write overlaps no LPN of the flush and had not completed when
       the flush was accepted, so the flush rule does not cover it. It was
       placed after the flush's fence. The test now flushes every LPN it
       wrote before it makes any of them unreadable.
     - ``c.err_host_uncorrectable.1``. A test of a flush that covers a
       write in flight on the map path (``c.flush_durable_wb.1``) is to
       come.
   * - C3
     - GC loads a map victim's page as four dirty segments, and each
       write-back cleans only the segment that was chosen, so the page is
       programmed up to four times.
     - minor
     - A write-back cleans every segment of its page that is dirty when it
       probes the page.
     - ``unit_mapc_directed`` and ``unit_mapc_random``, which check the
       map after each write-back. No test counts the programs of a page
       loaded dirty yet.

Review of the channel slices
----------------------------

Once the whole design could not be taken through synthesis, the allocator's
pending table and the die scheduler's class lists were moved into channel
slices, with the rule that no flop array is read or written at a random
index through a mux of more than 64 entries. The same review covered a
power-fail drain and mount, a map program fail in /C and the handling of AXI
error responses. It found no fault it could show in the channel slices or
in the structure rule. Its findings on the drain and mount belong to features that are not built
yet, and are listed in the known issues until they are. The two on AXI
errors are fixed as below, and the one on a reset during a suspend window
is met by the channel's idle rule.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 23
     - /D: line X's write-back W1 gets SLVERR. X is evicted again and W2
       (newer) is answered OKAY. W1 is retried after W2, and DRAM ends with
       the old entry.
     - critical
     - A line has one write in flight until it is answered OKAY, and a
       newer copy waits behind it. A retry sends the line's newest data: at
       the error response a waiting newer copy takes over the retry and its
       error count, and the older copy is dropped.
     - ``unit_map_axi_rewrite`` (one SLVERR with a newer copy waiting: two
       AXI writes in all, DRAM up to date after the retry, then a miss reads
       the newest data) and ``unit_map_errors``. At the top level
       ``small.edge_axi_error_rewrite.1`` (a write-back answered SLVERR while
       its line is updated and evicted again, then a miss on the line),
       which passes.
   * - 24
     - After an AXI failure drops a victim, it is still the greedy minimum,
       GC takes it again for ever, and paced host writes never complete.
     - major
     - Retries stop at ``AXI_RETRY_LIMIT``, and the response past it is a
       fatal error. At the fatal error GC takes no new victim and never
       erases the one it has, the credit pacing is cleared, and the host
       port closes for good, so writes already accepted complete.
     - ``unit_map_axi_fatal`` and ``unit_map_axi_transient`` (the limit, the
       failed results and the records). At the top level
       ``small.edge_axi_transient.1`` passes. ``small.edge_axi_fatal.1``
       passes its checks of the completions, the closed port, the pacing
       and the log, but fails because it also waits for GC to finish its
       victim and for a quiesce, which the specification rules out (listed
       in the known issues).

   * - 25
     - After a reset a die still holds a suspended program, its channel
       reports idle, and the block issues a new program to that die with
       nothing resuming the old one.
     - major
     - A channel reports idle only when no operation on its dies is
       running or suspended, and the sequencer, which is not reset,
       resumes what it suspended. The block already issues nothing until
       every channel has reported idle after a reset. The NAND channel
       model follows the rule: it resumes suspended operations while
       ``flash_halt_o`` is high and reports idle only when nothing runs or
       is suspended.
     - Not covered yet. ``reset_sequencer`` resets 5 cycles after a
       suspend command, before the operation is suspended, and its later
       programs are not aimed at that die, and ``reset_mid_traffic`` does
       not aim at a suspend. Listed in the known issues.

The slices themselves are checked by the unit tests of the allocator
(``unit_alloc_pool_full``, ``unit_alloc_port``, ``unit_alloc_cpl`` and the
earlier ones) and of the die scheduler (``unit_diesched_every``), by every
top-level test, and by the planted fault M35 in the slice's completion
handling.

Later findings
--------------

These cases were found in the recovery and error tests and their analysis
after the design was complete. Where a case is still open the row says why.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - GC1
     - Every one of the 64 relocation slots holds a victim unit that waits
       for the GC stream, while the GC stream waits for a failed block's
       retire, which waits for its scrub. The scrub gets no slot and GC
       stalls.
     - major
     - Slots 60 to 63 are kept for scrubs and never take a victim entry, and
       a scrub entry takes one of them first.
     - ``unit_gc_directed`` (a scrub of dead units ends and a scrub of live
       units fills the kept slots while the GC stream takes nothing and the
       victim holds its 60 slots, and a scrub with unreadable units during
       a map sweep). Without the kept slots the first scrub does not end.
   * - DS1
     - Host reads reach a die every 200 to 3,000 cycles while its program is
       suspended. Each read restarts the hold, so the windows stay open for
       as long as they come, the die idles between them, and the suspended
       program and every program queued behind it wait without bound.
     - major
     - An operation's windows also end once they have idled for four times
       ``SUSPEND_HOLD_LAST`` in all, so a suspended operation idles at most
       32,000 cycles at the reset values. The ``die_window_idle_bound``
       assertion checks the resume request.
     - ``unit_diesched_directed`` (40 reads 150 cycles apart with holds of
       200 and 500 must give at least two suspends; the design before the
       change gave one window idle for 4,491 cycles) and
       ``rec_fail_queued``.
   * - PF1
     - A program fails on the last word line of a die, with the die's
       summary program queued behind it. The summary program passes while
       the failed program's units are re-issued, before the takeover marks
       it, and its release frees the block's summary handles. The block is
       retired with a summary-lost record and no scrub, and the units of its
       earlier word lines are lost.
     - critical
     - A summary program that completes while a fail of its stream, die
       and superblock on one of its planes waits for its takeover is parked
       in its slot with its handles, and gives its name back. The takeover
       finds it by pool slot, reads its summary beats and hands them to the
       scrub. A summary program still held when a later fail of its block
       comes is parked again for that fail. A data program that passes
       before its takeover is released, and the scrub moves its units.
       ``errhdl_retire_scrubbed`` stays in the error handler.
     - ``unit_alloc_take``, whose model expects a summary program that
       passed before its takeover to come back from it with its handles
       (24 such takeovers at seed 11, at least one required; the design
       before the change missed 18), ``small.err_mixed.1`` and
       ``c.err_mixed.1``, ``err_summary_behind_fail`` (small and /C: the
       summary program passes about 80 cycles after the fail, and the block
       is retired with none of its live units left in it and its
       superblock later erased; on the design before the change
       ``errhdl_retire_scrubbed`` stops both runs), and
       ``errhdl_retire_scrubbed`` in every top-level run.
   * - PF2
     - Four fails are queued for the error handler, whose takeover waits
       for the completion of a marked program. A fifth failing completion
       waits in the completion stage for room in the fail queue, every
       completion behind it waits, and no program is issued
       (``small.err_pool_full.1``).
     - critical
     - A completion never waits for the fail queue. A fail that finds it
       full waits in its slot and joins the queue later, each slice and
       then each channel in turn.
     - With the early marks of row PF1, ``small.err_pool_full.1`` got past
       that point (44 fails of channel 0 against 10) and then stopped on the
       GC stream's names (see the known issues). Without them it stops at
       the assertion of row PF1, so the test stays listed.
   * - PF3
     - Four blocks fill the error handler's table. A fail of a fifth block
       waits at the head of the fail queue, and behind it the second fail
       of a block in the table, which that block needs before it can go
       quiet. The handler waits for good.
     - major
     - A fail of a new block that finds the table full is handed back with
       the handshake and waits in its slot in the allocator, which offers
       the waiting fails in turn.
     - Hand-backs were seen in a debug run of ``small.err_pool_full.1``.
       ``err_six_blocks`` fails six plane blocks of four die blocks, so the
       table never holds a fifth, and no passing test reaches the case yet.
   * - PF4
     - A GC superblock is fully placed and one of its programs has failed
       behind the re-issue in progress. The GC stream waits for that
       superblock to close before it takes a new one, and the re-issue
       waits for the GC stream (``unit_alloc_cpl`` on most seeds).
     - major
     - Open. A wait table of two entries, to which a fully placed
       superblock whose open programs had all failed or were held left
       close tracking, was tried and taken back, because with it
       ``unit_alloc_cpl`` stopped at its seed 9.
     - ``unit_alloc_cpl`` passes at seed 9 and stops on seeds 1 and 3 to 8
       of 1 to 9, as before.
   * - PF5
     - A program fails on the last data word line of a die on one plane,
       and the die's summary program behind it fails on the other plane
       before the takeover marks it. The summary program is neither
       outstanding nor parked when the takeover looks, so the end of its
       own re-issue releases its handles of the waiting plane. That block
       is retired without its scrub and its live units stay mapped into it.
     - critical
     - At its completion a summary program records the waiting planes it
       still owes a takeover. A failed one keeps its name for its own
       re-issue and is shown to the takeover as parked, which reads only
       the owed planes. If its re-issue ends first, the slot is parked
       there and the later takeover finishes it. The release at the
       re-issue end skips the failed and the taken planes.
     - ``unit_alloc_sumfail`` and ``unit_alloc_sumdefer`` (the re-issue
       ending first); on the design before the change both report handles
       released before their program passed and a takeover that missed the
       summary program. ``err_summary_fails_itself`` (small and /C): before
       the change ``errhdl_retire_scrubbed`` stops both runs, after it both
       blocks are retired with none of their live units left in them.
   * - Q1
     - /D: after a quiesce, with GC held back only by it, one ``MAP_*``
       lookup of a line that misses the cache takes a miss slot. The idle
       condition that both ``STATUS.QUIESCED`` and the GC hold followed
       falls while the lookup runs, GC takes a new victim and relocates it,
       and ``STATUS.QUIESCED`` reads 0 with no host command sent.
     - major
     - The quiesced state is a flag in the register block, set when a
       requested quiesce is reached and cleared only by the next accepted
       host command, a format or reset. ``STATUS.QUIESCED`` reads the flag,
       and GC is held on the request or the flag.
     - ``small.quiesce_map_window.1`` (a ``MAP_*`` read that misses and
       one that hits after a quiesce, with GC otherwise free to run.
       ``STATUS`` reads 0xD and no flash read or program is issued until a
       host read, after which GC reads again) and ``regs_counters`` (a host
       read ends the quiesced state and GC goes on).
   * - Q2
     - /C: a map program fails shortly before a quiesce. The failed block
       still waits in the error handler for its quiet step, GC has no scrub
       running, so the quiesce is reported. The scrub then starts and loads
       a live translation page dirty, and ``STATUS.QUIESCED`` reads 0 with
       no host command sent.
     - major
     - A quiesce is reached only while the error handler has no failed
       block in hand (``idle_o``), in both variants. A scrub job is not
       taken while the block is quiesced. Scrubs are not held during the
       quiesce itself, because reaching it waits for them.
     - ``unit_errhdl_directed`` and ``unit_errhdl_random`` (``idle_o`` is
       low while a taken block is not retired, and high once every block
       is retired) and ``unit_gc_directed`` (a scrub offered under the hold
       is not taken until the hold ends). ``c.mapc_quiesce_fail.1`` and
       ``.2`` (map program fails, two of them after the quiesce request in
       seed 1, then ``STATUS`` reads 0xD with no flash read or program for
       20,000 cycles) pass, but they do not show the case: with the stop of
       row Q3 mended and this change taken out, both still pass.
       ``c.mapc_quiesce_failed_block.1`` and ``.2`` fail a map program on a
       plane that holds only pads over a live translation page, as the last
       flash operation of a quiesce (seed 1) or 20 cycles before
       ``CMD.QUIESCE`` (seed 2), and pass. With this change taken out,
       seed 1 fails because the quiesce never ends (``STATUS.QUIESCED``
       still 0 after 2,000,000 cycles, the block retired).
   * - AX1
     - /D: GC is collecting with the free count near the reserve when a map
       line fails for good. GC frees no superblock again, the host streams
       stop at the reserve, and the writes accepted before the fatal error
       that need a new superblock never complete.
     - critical
     - From the fatal error on the host streams may take the reserve. A
       host write unit whose stream needs a superblock when none is free is
       not placed: its handle is released and its command completes with
       internal error.
     - ``unit_blkmgr_directed`` (a host stream is granted the whole reserve
       after the fatal error, and waits at the reserve without the fix) and
       ``small.edge_axi_fatal_full.1`` (every command accepted before the
       fatal error completes, with status ok or internal error, and no
       write handle is held. On the design before the change 99 accepted
       writes had no completion 400,000 cycles later).
   * - SF1
     - A block fails on word line 1 of plane 0 (small test build). The
       allocator has written only entries 0 to 23 of that plane's summary
       handle, but the scrub walks all 60 and takes the stale words for
       LPNs, so GC checks an LPN past the logical space, a map read leaves
       the map region, and in /C a stale word with bit 31 set is taken for a
       translation page.
     - major
     - The allocator's clear gives, with the summary handles it reads, the
       first page past the word lines placed on the failed die, from its
       stream cursor (the summary page for handles of a summary program).
       The error handler hands it over with the scrub job, and the scrub
       walker ends each summary unit there and only releases a unit that
       lies wholly past it. A first version ended the walk at the lowest
       failed word line, which left the units of a later data program that
       passed before its takeover in the retired block
       (``err_six_blocks.1`` and ``.2`` and ``err_gc_program_fail.1`` found
       them mapped there).
     - ``scrub_map_range`` (both planes of die 0 fail on word line 1 with
       stale owned handles, and every AXI line address stays in the map
       region), ``unit_gc_directed`` (phase "scrub below the failed word
       lines": stale entries past word lines 0, 1, 2 and 3, and no summary
       word or LPN past them may be read, which the walker before the fix
       failed with 580 errors), ``unit_errhdl_directed`` and
       ``unit_errhdl_random`` (the limit of each scrub against the source
       of its handles), and ``err_six_blocks``, ``err_gc_program_fail`` and
       ``err_mixed`` (no LPN maps into a retired block).
   * - EL1
     - An uncorrectable host read logs its kind 5 record with the right
       LPN but die, superblock and page 0, so firmware cannot tell which
       block went bad.
     - minor
     - The die scheduler returns each read's superblock and page with its
       completion, the read router passes them with the unit completion,
       and the intake keeps them beside the worst unit of each tag and
       gives them to the error handler with the host completion.
     - ``errlog_read_location`` in both variants (every kind 5 record
       against the unit the NAND model failed), ``err_host_uncorrectable``
       (every kind 5 record of a unit made unreadable names its die,
       superblock and page), ``unit_rdroute_random``,
       ``unit_diesched_random`` and ``unit_errhdl_directed``.
   * - RG1
     - The pacing balance crosses zero every few cycles. Read HI, LO, HI
       by the rule of the unit counters, HI can change and change back
       between the reads, and the pair gives a balance of about -2^32.
     - minor
     - A read of ``GC_CREDIT_LO`` captures the high half in the same cycle
       and ``GC_CREDIT_HI`` returns it, so firmware reads LO, then HI.
     - ``regs_counters`` (every balance sample read LO, then HI, within
       the model's bounds) and ``credit_whole_read`` (no LO-then-HI read
       outside the 32-bit range of a balance in 1,600 reads with 40 sign
       changes).
   * - AX2
     - /D: a program fails after the fatal AXI error while no superblock is
       free. Its units are re-issued through the GC stream, which waits for
       a superblock for good, and a flush waiting on those units never
       completes. GC relocations of the victim in hand wait the same way.
     - critical
     - After the fatal error the GC stream asks for a superblock only while
       one is free. Once it has none, its units are not placed: a relocated
       unit stays at its victim PUA and GC releases its handle, and a
       re-issued unit is swapped from its failed PUA to lost and its carried
       count is taken off, so the flush completes. A superblock request made
       before the fatal error at an empty free list is withdrawn at it.
     - ``unit_gc_directed`` (every unit taken while the GC stream cannot
       place is released and its slot freed; with the slot change taken out
       60 units are never released). ``small.edge_axi_fatal_fail`` fails
       a host program after the fatal error with the free list empty and
       the GC stream without a superblock. On seeds 1 to 5 the 12 units of
       the failed plane map to lost, every command completes and the flush
       over those writes completes with internal error (row AX3). It was
       not run on the design before the change. ``unit_alloc_fatal_gc_request``
       for the withdrawn request (before the change the request still waited
       and no unit was handed back).
   * - AX3
     - /D: a write and a flush over it are accepted, and the write's program
       fails after the fatal error with no superblock free. The re-issued
       units are dropped and their entries swapped to lost, and the dropped
       units count as finished, so the flush completes ok although its data
       is not on NAND.
     - critical
     - The allocator marks the fence epoch of each dropped host unit, and
       the mark carries into every later epoch until reset, because every
       later flush covers the same write. The intake completes a flush of a
       marked epoch with internal error. A dropped GC unit stops the GC
       durable count until reset, so a victim is never erased over it.
     - ``unit_alloc_fatal_flush``, ``unit_alloc_fatal_gc_durable`` and the
       intake benches (each failed on the design before the change),
       ``small.edge_axi_fatal_flush_lost`` (before the change the flush
       completed with status 0 about 80 cycles after the fail on seeds 1 to
       5), ``small.edge_axi_fatal_fail`` and
       ``small.edge_axi_fatal_many_fails`` (six blocks failed after the
       fatal error, each retired with one kind 1 record, every command
       completed).
   * - FM1
     - /C format: the block manager ends its part of the format while the
       map engine still drains its cache and sweeps the directory, one entry
       a cycle over 65,536 entries at full size. ``CMD.FORMAT`` reads 0 and
       the format-done interrupt is raised about 65,000 cycles early, and
       every command sent in that time waits.
     - minor
     - Each map engine reports its invalidate busy until its ports open
       again, and the format stays busy while the block manager or the map
       engine is. /D has the same rule, where the set sweep is shorter than
       the block manager's format.
     - ``unit_mapc_random`` and ``unit_mapc_directed`` (busy through the
       whole directory sweep with the request ports closed),
       ``unit_map_directed``, and ``c.format_then_serve.1`` for the bound on
       the first commands after the format. The small /C build's directory
       has only 4 entries, so no top-level test reaches the full-size
       delay.
   * - LS1
     - Small test build: the logical space of 7/8 of raw (14,336 LPNs) is
       more than 32 superblocks of 480 data units hold beside the reserve
       and the open streams. Writing every LPN once leaves writes without a
       completion and GC with nothing to free.
     - major
     - The logical space is 7/8 of raw, or the data units of the superblocks
       left beside the reserve, one open superblock per stream and one
       victim, in whole map segments, whichever is smaller. The full-size
       and write-amplification figures are unchanged.
     - ``small.fill_logical_space.1`` writes every LPN of the small build
       once in 32-unit writes, each within a bound. The other top-level
       tests of the small, /C and performance builds take the new logical
       space (11,264, 10,240 and 860,160 LPNs) from the package.
   * - PC1
     - Pacing: the credit took a host unit from the allocator's placement
       pulse, two cycles after the pick had read the pacing gate, so three
       or four host units could be placed on one non-negative balance and
       the balance fell to about -4V.
     - minor
     - The credit charges a host unit in the cycle the allocator takes it,
       selecting between two sums formed from registers, so no host unit is
       in flight to the balance. A unit taken between two victims costs the
       earlier V, and the next victim raises a balance below its -V to -V.
     - ``unit_gc_directed`` and ``unit_gc_random`` (balance against the
       model, never below -V, no host unit charged to a negative balance),
       the assertions ``gc_credit_host_paced`` and ``gc_credit_floor`` in
       every top-level test, and ``pacing_floor``.
   * - Q3
     - /C: a map program fails on a block whose scrub has started, for
       example die 1 of a map superblock on plane 0 at word line 0 and then
       on plane 1 at word line 1. The second fail waits for the first
       block's retire. The scrub loads live translation pages dirty in the
       map engine, whose write-back contexts wait for the passes of pages
       in the second failed program, and those pages are named back to the
       engine only by its re-issue. Host traffic stops for good.
     - critical
     - The error handler takes a fail of a block whose scrub has started
       into a new entry at once, or hands it back while the table is full.
       The block stage takes the new entry after the first one retires.
     - ``unit_errhdl_directed`` (a fail offered while a scrub of its block
       runs, with the scrub held until that fail's re-issue ends) and
       ``c.mapc_quiesce_fail.1`` (the case at cycle 23,941, after two
       earlier fails of superblock 1).

Review of the GC pacing
-----------------------

The change that paces GC's own relocations by the credit balance below the
start watermark, and holds them at or above it, was worked through from the
requirements, the pacing paragraphs of the interface specification (section
"APB4 registers and interrupt") and the GC engine note, without the RTL. The
cases follow the text as written. Unless a row says otherwise, figures are
for the small test build (U = 480, four dies, 24 units per program) with the
reset watermarks (8, 12 and 4) and the testbench's NAND times (tR 200 and
tPROG 1,500 cycles), so host writes reach at most 96 units per 1,500 cycles.
The last column names the test or run that covers each row, where there is
one.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - GP1
     - Below ``GC_START`` the two rules are space-neutral. GC moves the V live
       units of a victim and earns V x G, the host spends that on U - V units,
       the victim frees U and GC fills V, so the free count does not move, and
       the lead keeps GC within 64 units of that. The only surplus comes from
       host writes that kill the victim's live units after its V was latched.
       Where the host rewrites a hot set and the victims' live units are cold
       data written earlier into the same superblocks, there is none, and a
       loss is never won back while host writes go on. For example, with the
       free count at 7, victim A (V = 360) is collected and the count reads 8,
       so GC starts no relocation and the GC stream's open program stays at,
       say, 10 of its 24 units. The host now fills the rest of its open
       superblock, and whenever more than 262 units of it remain this takes
       over 4,096 cycles, so the pad timer pads the GC program with 14 pads.
       Scrub units (each adds G and frees nothing), a balance raised to -V at a
       latch, victims above 63U/64 valid (the floor gives the host G - (U - V)
       units more than they free), superblocks retired whole at an erase fail,
       wear-leveling victims (GP2) and map units (GP3) add to the loss. After
       some hundreds of victims the free count is at the reserve, and from then
       on the host streams stop each time one needs a superblock. The claim
       that the free count "stays just below ``GC_START``" holds only without
       losses. Before the change GC relocated at its own rate below the
       watermark and won such losses back. The pads also count in
       ``NAND_UNITS`` and not in the reference model.
     - major (host writes stop while the reserve holds)
     - Not mended. GC now relocates without pacing while ``FREE_COUNT`` is at
       or below ``RESERVE`` + 1, but the balance still pays the host for every
       GC unit at the victim's ratio, so the loss is not won back. A mend needs
       the host to pay more near the reserve, which changes the balance's
       bounds, and is listed in the known issues.
     - ``small.pace_reserve_band.1`` (cold data under a rewritten hot set with
       the default ``PAD_TIMEOUT``) fails with ``FREE_COUNT`` at 3 and is a
       listed known failure.
   * - GP2
     - A wear-leveling victim is taken at a free count of 8 while the host
       writes. Pacing is then out of force, so the balance is cleared and the
       host is not held, even once the count falls below ``GC_START``. Host
       programs go ahead of GC programs at every die, so under writes at the
       NAND rate the host gets most of the program time. It fills three
       superblocks (1,440 units), and the GC stream takes one, before the
       victim's 480 units (all valid, as a cold superblock is) have moved, and
       the free count is 4. The host streams then stop at the reserve until the
       wear-leveling victim, which frees no net space, and a greedy victim have
       been collected. A model that follows the text places only host units
       during a wear-leveling victim (a balance of 0 is not negative), so it
       never collects the victim.
     - major (host writes stop while the reserve holds), and a hang of the
       reference model
     - Mended by the later change reviewed below: a wear-leveling victim is
       paced with the pair counts of row WL1 and is not taken within three
       superblocks of the reserve (row WR3).
     - ``pace_wear_pair`` and ``wear_unbroken``.
   * - GP3
     - /C: map-stream units add G, but they free no data space and take
       superblocks themselves. At /C full size (U = 261,888) with a victim of V
       = 196,416 (G = 65,472) and about four map units per data unit (row 7,
       and a host unit updates the map the same way through a cache of 32
       segments), each host unit moves the balance by -V + 4G = +65,472 on
       average. The host is never held, the balance passes 64 G, and from then
       on GC starts no relocation below ``GC_START``. The free count falls to
       the reserve, the host streams stop there, and GC collects unpaced until
       the count is one above it, where the balance still holds GC back and the
       cycle repeats. With one map unit per data unit the host still gets 3U/4
       units per victim against U/4 freed, and half a superblock is lost per
       victim. Map victims add G for their units too.
     - major (host writes stop at the reserve at every data victim)
     - Map-stream units add nothing to the balance (interface specification,
       map-block GC and pacing paragraphs), so the host spends only what data
       victims free, and the reserve rule of GP1 wins back the map stream's
       space.
     - ``c.mapc_pace_steady.1`` (steady random writes with map write-backs
       under pacing) and ``unit_gc_map`` (a map pulse leaves the balance
       alone).
   * - GP4
     - The specification has no rule for a paced host when GC has no victim to
       collect for. A victim of V = 450 (G = 30) is in collection with the free
       count at 6 (it was 7 when the victim was taken, and a host stream has
       since taken a superblock), and firmware sets ``CMD.QUIESCE`` while 40
       accepted write units wait. GC finishes the victim unpaced and the count
       reads 7. Its last unit leaves the balance at -420, because a host unit
       took it from 0 to -450 just before. GC takes no new victim during the
       quiesce, so no GC unit comes again. Pacing stays in force (GC runs and
       its last victim was for space), the balance is not cleared, and below
       ``GC_START`` the host units wait for a balance that never rises. The
       255-cycle rule does not apply while they wait, the quiesce needs them
       placed, and the block hangs. The same happens when a victim is collected
       with no closed superblock left (``GC_START`` near the superblock count).
       The GC engine note clears the balance in both cases ("no victim to
       collect for"), but the specification does not, so a model of it predicts
       a hang.
     - critical as specified (hang). The design note's rule avoids it.
     - The design already cleared the balance while GC holds no victim and can
       take none. The specification now says so.
     - ``small.pace_quiesce_held.1`` and ``.2`` (quiesces that meet a negative
       balance with writes waiting). They pass on the design before and after
       the change, so they have not been seen to fail. The case with no closed
       superblock has no test.
   * - GP5
     - The host is held for as long as GC places nothing while the balance is
       negative and the free count is below ``GC_START``. A victim with an
       unreadable summary and an unreadable unit under it is swept for its lost
       units, and it places no unit and is not collected during the sweep. Once
       the host has spent the lead, at most 64 G / V + 1 = 22 host units for V
       = 360, it stops for the whole sweep, which at /D full size is at least
       1.9G lookups (about 5.6 s). When a host stream took a superblock during
       a victim, the count is still below ``GC_START`` once the victim is
       collected. The next victim is asked for only once no slot is in flight,
       and its first GC unit follows a summary read and a relocation read. GC
       reads do not suspend programs, so each can wait for a running program,
       and the host stops for most of 400 to 3,400 cycles at each such victim
       end.
     - major (host writes stop, not a smooth slowing)
     - Pacing is out of force, and the balance cleared, while the victim in
       hand is in its map sweep. The gap at a victim end is not mended: the
       balance carried over victims covers part of it, and the rest is listed
       in the known issues.
     - ``small.rec_scrub_map_sweep.1`` sends writes one at a time during a
       sweep and needs one of their programs. With the relocation pacing and
       without this rule it failed (no program during the sweep). The unit GC
       bench models the cleared balance during its two sweeps.
   * - GP6
     - The balance is not bounded by 64 G as stated. The start rule admits a
       relocation while B + G x k < 64 G, so after it is placed B can reach 64
       G + G - 1. A unit placed whose G is not yet added ("a few cycles") is
       counted in neither term, so GC can start one more for each such unit.
       Map units (/C), scrub units and spare-entry units add G with no cap
       while paced. For example, a victim of V = 350 (G = 130) ends at B =
       7,670 with no host unit after its last GC unit. The next victim, V = 360
       (G = 120, 64 G = 7,680), keeps 7,670, GC starts a relocation with none
       in flight, and B reads 7,790. "GC thus runs at most 64 units ahead" then
       means 65 units or more, and "the balance stays between those two bounds"
       fails.
     - minor (wrong figure). A checker of the stated bound fails on a block
       that follows the rules.
     - The balance saturates at 64 G at all times and is lowered to the new
       victim's 64 G at a latch. A relocation counts as in flight from its
       start until its map update, a failed read or a drop, so the start rule
       also covers units placed whose gain is not yet added.
     - ``small.pace_credit_bounds.1``, ``small.credit_whole_read.1``,
       ``small.pace_idle_catch_up.1`` and the balance model of
       ``unit_gc_directed`` and ``unit_gc_random``.
   * - GP7
     - The GC engine note still describes the rules before the change. It
       clears the balance when a victim is collected (sections "Pacing" and
       "Collection end and erase"), while the specification carries it over. It
       has no lead, no hold of relocations at or above ``GC_START``, no unpaced
       cases (quiesce, reserve, idle host), no lowering to 64 G at a latch and
       no saturation, and its ports have no input for the reserve compare or
       the host wait. Its ``free_count_i`` is not said to include the
       superblocks awaiting erase. A block built to the note and checked
       against a model of the specification differs at the first victim end.
     - minor (unclear text)
     - The GC engine note now describes the relocation gate, the carried
       balance, its ceiling, the unpaced cases and the watermark free count.
     - Not applicable (text).
   * - GP8
     - A model that follows the text cannot predict the block. Its rules leave
       out the wear-leveling victim (GP2), the reserve, the idle host, the stop
       and the quiesce, and "the same watermarks, victims and balance" does not
       say whether the model takes the block's victims or picks greedy ones at
       its own times. The block latches its next victim before a stretch of
       uncharged host writes at or above ``GC_START``, so its V differs. "Once
       no host write unit has waited for placement for 255 cycles" reads either
       as 255 cycles with no unit waiting or as no unit having waited 255
       cycles, which is true almost always. "A few cycles" and "started and not
       yet placed" leave the lead's count to timing. Whether the free count of
       the wear-leveling pick and of the die scheduler's erase rule includes
       the superblocks awaiting erase, and whether a map victim awaiting erase
       counts, is not said.
     - minor (unclear text)
     - The specification now says that the model chooses its own greedy victims
       and leaves out the lead and the unpaced cases, words the idle rule as
       255 cycles with no host write unit waiting, and says that wear leveling
       and the die scheduler compare ``FREE_COUNT``.
     - ``small.wa_small.1`` and ``small.wa_small.2`` (fast and slow NAND times)
       and ``wa.wa_steady.1`` (``make wa``).

Review of wear-leveling pacing
------------------------------

Once GC's relocations were paced, the free count stayed below the start
watermark under unbroken host writes, and a wear-leveling victim, taken only
at or above it, was no longer taken while the host wrote. The change that
takes it at any free count and paces it was reviewed twice from the
requirements and the pacing paragraphs of the interface specification,
without the RTL. The first reading (rows WL1 to WL6) was of a version that
paced the wear-leveling victim with the mean of its live units and those of
the victim before it. The text was revised, and the second reading (rows WR1
to WR6) was of that revision. The text was revised once more after it, and
the fix column gives the rule as built. Figures are for the small test build
(U = 480, 32 superblocks, ``RESERVE`` 4) unless a row says otherwise, and
host-unit counts are budgets worked from the rules, not measurements.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - WL1
     - The wear-leveling victim W shares its cost with the victim A before it,
       whose own budget has already been paid out. With A at V = 120, W all
       valid and the greedy victim B after it at V = 360, W is paced with
       300 and the host gets 288 units while W frees nothing, and B, paced
       with 420, gives 51 more for 120 freed. The pair is 219 units short,
       and after a format, a stop or a quiesce A is stale altogether. The
       pacing never wins such a loss back (GP1), so a few runs of wear
       leveling take the free count to the reserve.
     - major
     - W is paired with the greedy choice of its own moment. The block
       manager gives that superblock's live units Vg with W, and W and the
       next data victim are both paced with ceil((Vw + Vg) / 2). The greedy
       choice stays closed and its live units only fall, so the victim after
       W has at most Vg and the pair gives the host no more than it frees.
     - ``unit_gc_directed`` (pair phase), ``unit_blkmgr_directed`` (Vg with
       the victim), ``pace_wear_pair``.
   * - WL2
     - Retired blocks give W and the victim paired with it different U, and
       with each paced by its own U the pair is inexact. A W of U = 240, all
       valid, next to a greedy choice of U = 480 and V = 360 is paced with
       300, above its own U, so G falls to its floor of 4 and the host gets
       one unit per 75 GC units, below the stated one per 64, and the pair is
       99 units short.
     - major
     - The block manager also gives the greedy choice's good data units Ug,
       carried with the greedy root through the min-tree, and both victims
       are paced with U = floor((Uw + Ug) / 2). The case above is then exact.
     - ``unit_gc_directed`` (retired W, retired greedy choice),
       ``unit_mintree_random``.
   * - WL3
     - Taken at any free count, W can be taken at ``RESERVE`` + 1. Its
       relocation makes the GC stream open a superblock from the reserve,
       and a host stream then waits for W, which frees nothing, where a
       greedy victim would have freed space.
     - major
     - W is not taken within three superblocks of the reserve, row WR3.
     - ``unit_blkmgr_directed`` (band).
   * - WL4
     - Choices left open: whether "the victim before" means the one before
       the pair, which kind a victim is that is both the smallest erase count
       and the greedy pick, which superblock wins among equal erase counts,
       whether a reset clears the history, and whether a /C map victim loads
       ``GC_VICTIM_VALID``.
     - minor (unclear text)
     - The pairing with the greedy choice removes the first and fourth. A
       superblock that is both is taken as a greedy victim. Ties go to the
       lowest superblock number. ``GC_VICTIM_VALID`` names the data victim.
     - ``unit_blkmgr_directed``.
   * - WL5
     - The pacing count and the victim's kind cannot be read at the ports,
       so a test cannot form the balance bounds during W and the victim
       after it from the registers.
     - minor
     - ``GC_VICTIM_VALID`` and ``GC_VICTIM_UNITS`` read the pacing counts.
       The kind is not readable, and tests find W from the flash log.
     - ``pace_wear_pair`` (bounds from the registers).
   * - WL6
     - Other documents and the ``wear_level`` test still gave the old rule.
       A block built to the new text fails ``wear_level``, which reports a
       cold superblock taken below the start watermark as a greedy victim.
     - minor
     - The GC and block manager notes, this review's row 2 and GP2, the
       known issues and ``wear_level`` follow the new rule.
     - ``wear_level``.
   * - WR1
     - A pending pair count was kept across a format. W all valid is taken
       with Vg = 120, and firmware quiesces and formats without a reset. The
       first victim after the fill has 470 live units and is paced with 300,
       so the host gets 282 units for 10 freed.
     - major
     - A format clears a pending pair, as a reset does.
     - ``unit_gc_directed`` (format with a pair pending).
   * - WR2
     - As WL2, with U still each victim's own. A full W next to a greedy
       choice of U = 240 and V = 180 gives the host 220 units for 60 freed.
     - major
     - As WL2. Where the victim after W is not the greedy choice of W's
       moment and has fewer good units, the host can get up to the
       difference more, which the specification states.
     - As WL2.
   * - WR3
     - W taken at ``RESERVE`` + 2. At ``FREE_COUNT`` 6 the GC stream opens a
       superblock for W's units (5), the hot stream opens one (4), and the
       cold stream then waits at the reserve while W's last units and its
       erase remain. Taking the greedy choice in the same state makes nothing
       wait. In /C the map stream makes this happen one superblock higher.
     - major
     - No W while ``FREE_COUNT`` is below ``RESERVE`` + 3, one superblock for
       each of the GC and host streams. The /C map stream is not allowed
       for, because a band of four sits at ``GC_START`` with the reset
       watermarks, and the pacing holds the free count one below it under
       host writes, so /C would take no W while the host writes (found when
       ``c.wear_level`` ran on the first build of the band). Listed in the
       known issues.
     - ``unit_blkmgr_directed`` (band). No top-level test reaches
       ``RESERVE`` + 2 with wear leveling triggered.
   * - WR4
     - At the floor of G the pair is not exact: W all valid with a greedy
       choice of 470 is paced with 475 and G = 8, and the host gets 16 units
       for 10 freed. Losses run from 1 to 16 units a pair for Vg from 465 to
       480.
     - minor
     - None, because a smaller G would go below the host's floor. The
       specification states the limit, and the known issues list it.
     - Not applicable (a stated limit).
   * - WR5
     - The greedy order beyond erase count was not stated, and the third
       exception depends on it, and it was not said at which moment Vg is
       read against a host update in flight.
     - minor (unclear text)
     - The specification gives the full greedy order (live units, erase
       count, superblock number) and reads Vg and Ug at the same moment as
       W's own counts, after every change taken before the victim request.
     - ``unit_blkmgr_directed``.
   * - WR6
     - As WL6, the revision had changed only the interface specification.
     - minor
     - As WL6.
     - ``wear_level``.

Review of the host-read descriptor reserve
------------------------------------------

GC reads, programs and erases could take every descriptor of the die
scheduler, and a host read then waited to be enqueued until one of them
completed. The first change kept the last free descriptors for host-class
requests. It was reviewed from the requirements, the architecture and the
interface and die scheduler documents, without the RTL, and the rule was
changed after the review to the one in the fix column of DR1. Figures are
for the small test build (64 descriptors, 4 dies) unless a row says
otherwise.

.. list-table::
   :header-rows: 1
   :widths: 4 38 8 30 20

   * - #
     - Failing case
     - Severity
     - Fix or reason
     - Covered by
   * - DR1
     - With the other classes held off by a count of free descriptors, a
       host that keeps over 64 read units outstanding on die 0 takes every
       descriptor as it is released. Dies 1 to 3 drain and go idle, and no
       program, GC read or erase is enqueued on any die while the backlog
       lasts, so host writes stop with free superblocks left.
     - major
     - The scheduler counts the descriptors the other classes hold and
       offers them while that count is below ``Descriptors`` -
       ``HostReadReserve``. Host reads keep the same guarantee, and the
       other ports get every other accept when host reads hold most of the
       pool.
     - ``unit_diesched_reserve`` (62 host reads held, a GC read still
       taken).
   * - DR2
     - On /C a GC-class segment load raised on the map port at the limit
       cannot be withdrawn and keeps the host-class translation read behind
       it waiting for a release, up to an erase.
     - medium
     - The map port's other-class requests get ``MapPortShare`` descriptors
       beyond the other ports, so such a read is refused only while map
       traffic itself holds that share. The engine still sends its reads in
       order, which the known issues list.
     - ``unit_diesched_map_share``.
   * - DR3
     - The wait stated for a host read at the enqueue did not hold: host
       reads that keep the reserve behind an operation suspended four
       times, behind the rest of a 32-unit read to one die, or on a channel
       whose completions a port holds back keep later host reads waiting,
       and no run measured that wait.
     - medium
     - The die scheduler document states the wait that remains, the known
       issues list it, and ``read_enqueue_gc`` measures the enqueue of every
       host read that reaches NAND.
     - ``read_enqueue_gc``.
   * - DR4
     - At full size the other classes can hold at most 768 of 1,024
       descriptors (/D), so the limit never acts there and the reserve only
       matters in the test builds.
     - minor
     - The die scheduler document gives the bound of each build.
     - Not applicable (a stated bound).
   * - DR5
     - The timing of the limit's flag was not stated. Loaded from the
       current count it lags a cycle, and two other-class accepts in a row
       can leave host reads one descriptor short.
     - minor
     - The count and both flags are loaded from their next values, and
       assertions check every other-class accept against its flag and the
       count against its bound.
     - ``unit_diesched_reserve``, ``unit_diesched_map_share``.
   * - DR6
     - The die scheduler document said the allocator takes a program
       completion only with room in its fail queue, where the allocator's
       document says it needs room in every channel's release queue only.
     - minor (documents)
     - The die scheduler document follows the allocator's.
     - Not applicable (documents).
