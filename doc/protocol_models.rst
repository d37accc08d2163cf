Protocol models
===============

Three Murphi models check the ordering rules of the FTL.
``ordering.m`` is a message model of command ordering, GC relocation and the read fence.
``mapcache.m`` is a cycle-by-cycle model of the /D map cache pipeline.
``mapc_writeback.m`` is a message model of the /C segment write-back (pinning, the generation bump, one write-back per translation page, the directory change at program pass and the erase of stale translation pages).
All run with ``make -C model`` (rumur, C compiled with ``-O2 -mcx16``), which fails on any error or deadlock.
``make -C model counterexamples`` builds each variant without one adopted rule and fails unless that variant reports its expected error.
The /C model was written after the /C map engine, so it checks the rules that engine follows rather than guiding its first version.

Sizes and results
-----------------

Times are wall clock on 8 threads for the models and on one thread for the variants, which then print a shortest trace.

.. list-table::
   :header-rows: 1

   * - run
     - size
     - states
     - time
     - result
   * - ``ordering``
     - 2 LPNs, 2 tags, 2 buffer handles, 2 host commands of 1 or 2 units (at most 2 write units), one die, one victim of 2 units, 2 relocation slots, host stream of 3 two-unit programs, GC stream of 2, stream queues of 2, buffer-command stream of 3
     - 1,790,816
     - 17 s
     - pass
   * - ``mapcache``
     - one set of 2 ways, 3 lines of 2 entries (one per bank), 2 banks, 3 miss slots with one write-back entry each, 5 operations
     - 443,379
     - 13 s
     - pass
   * - ``ordering_early``
     - as ``ordering``, erase not held for GC programs
     - 217,768
     - 6 s
     - error, 15 steps
   * - ``mapcache_nohold``
     - as ``mapcache``, second write-back not held
     - 433,411
     - 35 s
     - error, 16 steps
   * - ``mapcache_nonewest``
     - as ``mapcache``, fill may take the older buffered copy
     - 415,143
     - 43 s
     - error, 16 steps
   * - ``mapcache_keepwrites``
     - as ``mapcache``, fill keeps the write buffer
     - 237,878
     - 14 s
     - error, 13 steps
   * - ``mapcache_release``
     - as ``mapcache``, slot releases its line at the fill
     - 302,798
     - 17 s
     - error, 13 steps
   * - ``mapc_writeback``
     - one translation page of 2 segments with one entry each, 3 NAND page slots, 2 write-back contexts, 3 updates
     - 33,709
     - under 1 s
     - pass
   * - ``writeback_reload``
     - as ``mapc_writeback``, a miss on a segment in write-back reads the old page
     - 315
     - under 1 s
     - error, 8 steps
   * - ``writeback_clean``
     - as ``mapc_writeback``, an update after the copy does not keep the segment dirty
     - 1,263
     - under 1 s
     - error, 11 steps
   * - ``writeback_two``
     - as ``mapc_writeback``, two write-backs of one page in flight
     - 17,931
     - under 1 s
     - error, 20 steps
   * - ``writeback_early``
     - as ``mapc_writeback``, directory changed at program issue
     - 1,307
     - under 1 s
     - error, 11 steps
   * - ``writeback_nofence``
     - as ``mapc_writeback``, stale page erased with a read in flight
     - 2,205
     - under 1 s
     - error, 13 steps

The first ordering model, with 3 commands and queues of 3, passed 113 million states without finishing in five minutes, so it was cut to 2 commands.
With 2 slots the map cache cannot hold two copies of one line while a third miss finds a free slot, so the map cache model uses 3 slots.

What the models check
---------------------

``ordering.m`` checks that every LPN with no write or trim in the hazard table maps to the unit holding its latest accepted write (or is unmapped after a trim), that every read returns the sequence number of the latest write accepted before it, that a compare-and-swap moves only the data it read, that no buffer command reaches a free handle and no copy reads a handle refilled with other data, that no host or GC read reaches an erased or unprogrammed unit, that erase is issued only when no map entry points into the victim, that an LPN whose latest write was flushed has a programmed copy on NAND, and that every run ends with all commands complete and the victim erased.
A completion or result that its receiver's state does not expect is an error.

``mapcache.m`` checks that every operation returns the entry value left by the operations that arrived before it on that LPN, that each operation completes exactly once, that at rest the line's entries in the cache or, if not cached, in DRAM are the latest ones, and that the pipeline always reaches rest.
Each cycle is one transition, with the requester's input, the AXI read response and the AXI write response as free choices.

``mapc_writeback.m`` checks that every lookup and every cached segment hold the latest entry, that a segment which is clean or not cached is current in the page the directory names whenever no write-back of its page is in flight, and that no load or merge read reaches a translation page that is not programmed.

As checks of the checks, edited copies of the models (not kept in the Makefile) fail as expected. Without the read fence a host read reaches an erased block, with handle releases outside the buffer-command stream a copy reaches a free handle, an unconditional swap breaks the map invariant, and a miss served from DRAM while its line's write-back is unacknowledged returns a stale entry.

Decisions
---------

The plan leaves these rules open, and the models fix them as follows.

Ordering:

* The read router checks the pending-program table and enters its copy in the buffer-command stream in one step. When the allocator handles a program pass in the same cycle, the release goes into the stream after the copy.
* A read unit is counted in its read-fence epoch from the moment its lookup is issued to the map engine, before the map is read, until the router sends it to a die queue, to a buffer copy or to completion as unmapped.
* The allocator reports each relocated unit's program pass to GC, with the relocation slot. This is a new signal that the adopted erase rule needs.
* The erase waits for the program pass of every relocated unit whose compare-and-swap succeeded. A unit whose swap failed does not hold the erase, because its copy is dead.
* GC reads take their handles from the same buffer pool as host write data.
* A flush that finds no host program issued and not passed completes at once.
* At a die, reads go before programs and the erase, and the erase may pass queued programs.

Map cache /D:

* The pipeline has a tag stage and a bank stage. The tag stage reads the tags, the valid, dirty and replacement flops, the miss slots and the write-back addresses, and makes every allocation (miss slot, victim way, write-back entry address). The bank stage reads the operation's own bank with write-buffer forwarding, writes an update into that bank's write buffer in the same cycle, and returns the result.
* An update sets the dirty bit in the tag stage, so that a victim chosen in the next cycle sees it.
* The victim way is chosen at the miss and reserved for the miss slot. The write-back entry takes the victim's address in the tag stage and its data in the bank stage one cycle later, with forwarding from the write buffers.
* A miss that matches a write-back entry is filled from that entry once the entry holds data, and issues no AXI read.
* A fill is a pipeline operation. It enters the tag stage, which marks the way valid and clean, and writes all banks in the bank stage. It carries the fill data with it, so the slot can be freed when its last waiter replays.
* A fill discards the write-buffer entries of its way. They belong to the evicted line, whose data are already in the write-back entry. (Counterexample 4.)
* A miss slot keeps taking new operations on its line as waiters until its last waiter has entered the tag stage. Only then does the line take ordinary hits. (Counterexample 5.)
* One slot's replays finish before another fill starts. Fills and replays together alternate with new requests.
* A miss slot is free only when its last waiter has replayed and its write-back entry has been acknowledged.
* Each bank has a one-entry write buffer. It drains in any cycle in which the bank port is free. An update that finds the buffer holding an entry of the other way waits one cycle while the buffer drains.
* Write-back entries of one line are ranked by age. Only the oldest is issued on AXI, and a fill takes the newest (the adopted rule). A held entry can supply a fill.

Map cache /C:

* A write-back takes some of its page's cached segments as members and pins them, and takes each copy after that, so an update between the pin and the copy is in the copy and needs no generation bump. The page's other segments, dirty or not, are merged from the old page, and a dirty one stays dirty.
* A member's pin ends when its copy is taken, unless it was updated after the copy. It may then be evicted, and a miss on it waits until the directory names the new page. This replaces the plan's rule of pinning until the program passes, which the engine does not follow, because it frees cache ways sooner. The model checks the rule the engine follows.
* The segment's generation is compared only at program pass, so the model keeps it as one flag (updated after the copy).
* A segment that is loading when a write-back starts is not a member. The merge reads it from the old page, and the load completes clean from that same page.
* A stale translation page is erased only when no load or merge read is in flight to it. The map engine's segment loads join the read fence for this, and a merge read always ends before its own write-back can move the page.

What the models leave out
-------------------------

``ordering.m`` leaves out program fail and re-issue, erase fail, uncorrectable reads and lost GC reads, suspend and resume, pacing, summaries and the summary walk (GC reads the victim's LPNs directly), the valid counts (erase checks the map instead), more than one die, victim or superblock reuse after erase, commands longer than 2 units and more than 2 commands in a run.
The map engine is one atomic step per operation (the pipeline is the second model).

``mapcache.m`` leaves out the arbitration and result stages (they read and write no shared state), the per-requester result queues and their reservations, the host and GC split of the miss slots, backpressure on AXI requests, more than one set, updates to lines other than L, and reset.
An AXI read samples DRAM when its response arrives, and an AXI write lands in DRAM when its response arrives. The run starts with L dirty in one way and M clean in the other, as after an update of L and a lookup of M, and takes 5 further operations.

``mapc_writeback.m`` leaves out the set and way structure of the segment cache (any clean, unpinned segment may be evicted at any time), more than one translation page, program fail of a map page, the buffer handles that hold the copies, map-block GC victim choice (a stale page is simply erased), and reset.

Counterexamples
---------------

1. Erase before the GC program (``ordering_early``). L0 is trimmed, so only V1 (L1, flushed) is live. GC checks both units, reads V1 and places it in GC program G0, and the swap moves L1 to G0. The slots are empty, so GC flips the epoch and erases the victim while G0 waits for the pad timer. L1's flushed write now has no programmed copy on NAND.
2. Write-backs reordered on AXI (``mapcache_nohold``). L is dirty (a = 1). A lookup of N misses in slot 0 and evicts L, which is written back with ID 0. An update of a misses in slot 1, is filled from write-back entry 0 and sets a = 2, and a second update sets a = 3. A lookup of M misses in slot 1 and evicts L again, written back with ID 1. The ID 1 write lands first and the ID 0 write lands after it, so DRAM holds a = 1 with L not cached.
3. Older buffered copy used (``mapcache_nonewest``). As in 2, L is written back with ID 0 (a = 1), reloaded, updated (a = 2) and evicted again into entry 1, which is held behind entry 0. An update of a misses in slot 2, both entries match, the fill takes entry 0, and the update sees a = 1 instead of 2.
4. Buffered write lands on a new line (``mapcache_keepwrites``). An update of a hits L in way 0 and waits in bank 0's write buffer while the bank stays busy. A lookup of M evicts L into a write-back entry (forwarding makes that copy correct), and M's fill writes way 0. The buffered write then drains onto way 0, and a lookup of M returns L's value.
5. New operation overtakes a replay (``mapcache_release``). The slot for L stops taking new operations once its fill starts. A new update of L arrives while L's waiters are still replaying, finds the way reserved and misses again, so a second slot loads L from DRAM. The first slot's waiting update is then applied after the newer one, and it sees an older value.

6. Reload from the old page (``writeback_reload``). Segment 0 is loaded and updated, and a write-back copies it. It is evicted before the program passes, a lookup misses and loads it from the old page at once, and the cache holds the old entry.
7. Update after the copy lost (``writeback_clean``). A write-back copies segment 0 (value 1), an update sets it to 2, and the program passes and marks it clean. After an eviction the page holds value 1.
8. Two write-backs of one page (``writeback_two``). Write-back 0 pins and copies segment 0 (value 1). Segment 1 is loaded and updated (value 2), and write-back 1 pins and copies it. Each merges the other segment from the old page. Write-back 1 passes first and write-back 0 passes last, so the directory names a page with segment 1 at 0 while segment 1 is clean.
9. Directory changed at issue (``writeback_early``). The directory moves to the new page when its program is issued, and a miss then reads a page that is still being programmed.
10. Stale page erased under a read (``writeback_nofence``). A miss starts to read the directory's page, a write-back passes and makes that page stale, the page is erased, and the read completes from an erased page.

Directed cases
--------------

Erase held for GC programs. Make L1 the only live unit of a victim (trim L0) and flush L1. Run GC so that L1 is relocated into a GC program that stays partly filled, with the pad timer set long. The erase of the victim must not be issued before that GC program passes. The testbench checks at every erase that each flushed LPN has a passed program holding its latest sequence number outside the erased superblock.

Two write-backs of one line. Hold the AXI write response for the first write-back of line L (the dirty line is evicted by a miss). Update an entry of L so that it misses and is filled from the write-back buffer, then evict L again with another miss. The second write-back must not appear on AW until the first response returns. Return the responses in the order allowed, then read L after both and check it returns the second version.

Newest buffered copy. With the first write-back of L unacknowledged and the second held, send an update of L that misses. The update must return the second version as its old entry and no AXI read for L may be issued.

Fill over a buffered write. Keep an update to line L's entry waiting in its bank's write buffer by sending lookups to the same bank every cycle, then evict L with a miss whose fill returns quickly into the same way. A lookup of the new line must return the new line's entry, and a later lookup of L must return the updated value.

Operations behind a replaying fill. Queue two updates of one LPN behind a miss, return the fill, and send a third update of that LPN in the cycle the fill enters the pipeline and in each of the next cycles (one run each). Each update must return the value left by the one before it, and only one AXI read of the line may be issued.

Segment write-back (``unit_mapc_directed``). Misses during a write-back must return the current entries, an update during a write-back must go out in the next write-back of that page, and a second write-back of one page must wait until the first one's program has passed. Counterexamples 9 and 10 have no directed test yet, because /C has no top-level test. The segment loads' part of the read fence, which counterexample 10 calls for, has a unit test (``unit_mapc_fence``).
