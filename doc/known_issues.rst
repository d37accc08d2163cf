Known issues
============

Each line is a missing feature, a failing test, a missed target or a known
weakness, with its reason. Tests named here are listed in
``dv/known_failures.txt`` and do not fail ``make test``.

Missing features
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Map-block GC (/C) at the top level
     - Map superblocks have their own states and victim context and are
       never taken as data victims, and GC's map victim context is attached
       to the map engine's ``load_dirty_*`` and directory ports. At the top
       level it has run only in the /C tests of ``make test``, none of which
       checks that a map victim was collected, and the corner test of the
       design review at the reserve floor (``c.mapc_reserve_floor.1``) has
       not finished (see the /C tests outside ``make test``).
   * - Map program fail (/C)
     - A program fail on a map-stream program is handled as a data
       program's would be, which re-issues translation-page units with
       compare-and-swaps on LPNs they do not have. The map engine takes no
       notice of the fail. A fail on a map program therefore corrupts the
       map.
   * - Coverage
     - Line, branch and cover-point coverage are not collected yet.
   * - Tests of two /C write-back counterexamples
     - ``c.mapc_writeback_races.1`` reads the directory while a write-back
       program is held, and every /C test fails a read of a translation-page
       unit that completes uncorrectable or reads an erased map block. No
       /C test has yet shown either case, and ``c.mapc_writeback_races.1``
       never reads a translation-page unit while its write-back is held
       (below).
   * - Repeated write-backs of loaded map pages
     - GC loads a map victim's live translation pages as dirty. Outside the
       flush at a victim's tail, the /C map engine cleans only the segment it
       chose in each write-back, so such a page can be written back up to
       four times, once per segment. Nothing has measured the cost in map
       units.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Read wait and the fourth suspend
     - ``small.read_wait.1`` meets the bound of 250 cycles at the reset
       hold times of 2,000 and 8,000 cycles (longest wait and 99.99th
       percentile 222 cycles over 3,345 reads in the last run, no read met
       a fourth suspend), at about 20% of the host write rate of the old
       reset values (see the die scheduler document). The result depends on
       timing. On the block manager's branch before the merge, with one
       more pipeline stage, seed 1 met an operation suspended four times
       and waited 796 cycles, while seed 2, which fails on the design before
       this change (547 cycles), passed. Only seed 1 is in the list.
   * - ``small.read_wait.2`` (``make read-wait``)
     - The long read-wait run misses the bound of 250 cycles. It sends
       200,000 commands, 30% of them reads, over 6,000 LPNs with tR 200,
       tPROG 3,000, tBERS 10,000, a suspend latency of 50 and the hold
       times at 2,000 and 8,000 cycles. Over 55,665 host reads the 99.99th
       percentile wait is 225 cycles and the longest is 7,177 cycles. Six
       reads met an operation already suspended 4 times, and the longest
       of their waits is also 7,177 cycles, so the longest wait is one of
       theirs. The run took 28,508,154 cycles. The test prints neither the
       die nor the issue cycle of that read, so the case is known by its
       seed only. The run is outside ``make test`` and is not listed in
       ``dv/known_failures.txt``.
   * - ``small.err_mixed.1`` and ``c.err_mixed.1``
     - After a program fail, LPNs still map into the retired block (28 in
       an earlier run of ``small.err_mixed.1``, 7 in one of
       ``c.err_mixed.1``), with a summary-lost record for the block's
       summary page. The die's summary program, queued behind the failed
       program, passes during the re-issue before the takeover marks it, and
       its release frees the block's summary handles, so the block is
       retired without a scrub. Marking that summary program at the fail
       fixed it, but was taken back because it stopped ``unit_alloc_cpl``
       at its seed 9 (see "Re-issue and the GC stream's names"). The error
       handler's assertion ``errhdl_retire_scrubbed`` now stops a run that
       meets the case. The case depends on timing: ``small.err_mixed.1``
       and ``.2`` both passed on this revision, and ``c.err_mixed.1`` was
       not run. The tests stay listed because the case is still open.
   * - ``small.err_pool_full.1``
     - Every data program of channel 0 is set to fail on one plane under
       random traffic. With completions waiting for room in the fail queue,
       program issue stopped after 10 fails of channel 0, with the fail
       queue full and a takeover waiting for a held completion. Completions
       no longer wait for it. A run with that change and with early marks
       of the summary program got to 44 fails of channel 0 and stopped by
       about cycle 110,000, with the four GC names of die 2 held by three
       failed GC programs of one block and that block's held summary
       program (see "Re-issue and the GC stream's names"). With the early
       marks taken back, the run now stops earlier, at the assertion
       ``errhdl_retire_scrubbed`` (simulation time 243,257,000), the check
       of the case of ``small.err_mixed.1``. Which program released that
       block's summary was not looked into.
   * - ``small.err_fail_collected.1`` and ``.2``
     - The tests fail their own check that GC took the superblock while its
       failed block was still being handled. The design keeps such a
       superblock out of GC until the block is retired, which is now the
       rule of the interface specification ("NAND errors"), so the check
       cannot be met. On seed 1 (fail on the last word line) GC's walk of
       the superblock starts at cycle 111,946 and the block is seen retired
       by 111,945. On seed 2 (word line 2) the walk starts at 60,628 and the
       block is seen retired by 60,350. The erase leaves out the retired
       plane, the invariants and the map check are clean and no
       summary-lost record is logged. The tests should instead check that
       GC's first summary read of the superblock comes after the failed
       block is retired, that GC reads no page of the retired planes, that
       the erase leaves them out and that every LPN reads back.
   * - ``c.wear_level.2`` (outside the lists)
     - Seed 2 of the /C wear-leveling test reports victims 9 (cycle
       1,082,110) and 17 (cycle 1,219,623) as greedy victims with erase
       count 3 while closed superblocks with erase count 0 wait. A run with
       a temporary display of the block manager's victim hand-offs showed
       both as map victims, given 12 cycles before those summary reads. The
       test takes every GC summary read as a data victim, so in /C it checks
       map victims against the data victims' wear rule. The erase monitor
       and the invariants are clean in that run.
   * - ``small.rec_fail_read_sweep.1``
     - The sweep of reads is now timed from the end of the fail's array
       time, and rounds 0 to 2 reach their windows. In round 3 the last
       swap is seen at offset 448, while the round's 114 reads end earlier,
       so 118 offsets of its window get no read, and 59 offsets from 0 to
       244 get none in any round. The test counts that as a failure of its
       own stimulus. Every read completed with the right data and the
       invariants are clean. The swaps of the re-issued units come later
       since the pending table was split into channel slices, which adds a
       registered cycle to each request that names a slot of another
       channel. Whether that alone moves the window was not checked.
   * - ``c.mapc_writeback_races.1``
     - The test completes with its invariants and map checks clean, but
       its stimulus never reads a unit of a translation page while that
       page's write-back program is held, so it fails its own check that
       the case was reached.
   * - ``c.read_meets_fourth_suspend.1``
     - On /C the test's host reads never meet the erase it holds (the
       erase is suspended 0 times), so its four checks that each read was
       served in a suspend window fail. The invariants are clean. Whether
       the /C map reads change the test's timing or the die scheduler
       behaves differently was not looked into. In one run with the erase
       hold in the core, the erase was suspended once and three of the
       reads were not served in a window.
   * - ``c.err_host_uncorrectable.1``
     - Right after the flush of LPNs 100 to 131 completed (cycle 2,053),
       ``MAP_*`` gave LPN 132, written by a command of LPNs 128 to 135
       accepted before the flush, the PUA 0x33, whose unit was not
       programmed. The flush rule makes that write durable at the flush's
       completion. The same test passes on /D. The cause was not found.
   * - /C tests outside ``make test``
     - ``c.gc_episodes.1``, ``c.gc_reserve_floor.1``, ``c.gc_slow_reads.1``,
       ``c.read_wait.1``, ``c.err_mixed.2``, ``c.mapc_reserve_floor.1`` and
       ``c.mapc_dir_window.1`` (``make test-top-c-long``) are kept out of
       ``make test``. In the one run of the /C list on the current RTL,
       ``c.mapc_dir_window.1`` passed in 98 seconds. ``c.gc_episodes.1``,
       ``c.gc_reserve_floor.1``, ``c.read_wait.1`` and
       ``c.mapc_reserve_floor.1`` stopped at their watchdogs of 8,000,000
       cycles with no other error, so each fails, and ``c.gc_slow_reads.1``
       and ``c.err_mixed.2`` (watchdogs of 16 million cycles) had not
       finished after more than an hour of wall time on a loaded machine.
       Why the four runs do not end was not looked into. With the erase
       hold in the core and the forced fails of the mixed error test,
       ``c.err_mixed.2`` passed in one run (776,914 cycles, 57 seconds). An earlier build,
       before the fix that lets the map stream place while the map update
       queues are full, stalled its map write-backs in each of them.
   * - Synthesis timing and storage budgets
     - The whole /D design, timed from unit netlists of the revision
       before the erase hold and the allocator's fail fixes, has a worst
       setup slack of -779.1 ps at 10,201 endpoints, all in the allocator,
       on paths from the placement cursor through one unbuffered net of
       164 pins and up to 50 cells. The whole /C design has not been timed.
       On /D the allocator fails by up to 922 ps at 14,960 endpoints,
       every failing path running through one unbuffered net of 86 pins
       from ``host_unit_valid_i``; its worst path without a net over 32
       pins has +316.6 ps, and its summary handle table takes 45 input nets
       from logic. Every other /D unit finished with no negative setup
       slack. The map engine still has 30 macro input nets that do not
       come from a flop (write-back buffer and miss pool) and the block
       manager 2 (min-tree read enables behind more buffers than the check
       follows). On /C the map engine fails by 11.3 ps at 3 endpoints from
       ``req_valid_i`` to ``req_ready_o``, which get 600 ps in a unit run,
       and its directory RAM takes its 76 input nets from logic. The /C
       allocator, block manager, die scheduler and glue runs were stopped
       to leave the machine to /D, so ``make synth-c`` has not run to its
       end. The unit netlists of /D come from the revision before the
       erase hold, the allocator's fail fixes and the registered /C
       segment RAM. Every run shared the machine with other builds.
   * - Structure rule
     - Seven places still read or write a flop array at a random index
       through more than 64 entries: the intake's per-tag LPN, length and
       completion status, its handle pairing FIFO, the allocator's GC
       durable ring, map-stream pass queue and good-block masks, the /D
       map engine's waiter list links and the /C segment cache's per-word
       dirty bits. The allocator's selects across slices also add up to
       512 entries in one cycle. The synthesis document lists each with
       its fix, and the exceptions kept on purpose with their reasons.
   * - Modules at the split size
     - Counted as lines that are neither blank nor comments, every module
       is now at or under about 600 (``aqf_alloc`` 601, ``aqf_regs`` 584),
       except ``aqf_ftl_core`` with 1,068, nearly all unit instances and
       their connections.
   * - CI time
     - The aim is ten minutes for ``.ci/run``. The last full run, on a
       clean clone with an empty HOME and with synthesis on the same
       machine, took 1,213 seconds on 8 cores: lint 96, tests 872 (with
       elab beside them, 219) and planted faults 243. The longest runs were
       ``c.gc_overwrite_relocating.1`` (317 s), ``small.gc_slow_reads.1``
       (298 s) and ``perf.latency_gc.1`` (284 s).
   * - Formal depth
     - The map-engine proof needs a depth of 22 (a waiter replayed after
       its fill is the longest request-to-result path) but checked only
       steps 0 to 17 in its 600 seconds, so it is undecided and ``make
       formal`` fails. A second attempt on the current map engine, run by
       hand with a limit of 3,600 seconds, checked steps 0 to 20 and timed
       out in step 21, also undecided. No counterexample was found. The die-scheduler
       proof passes its bounded check at depth 30, which cannot reach a
       fifth suspend of one operation, and k-induction did not close. With
       the descriptor and link RAMs behind registered inputs, its cover of
       a watched host read needs step 32 (29 before), so the cover task
       now runs to depth 34, where it passes (``die_cover_suspend`` at step
       23). Only that cover task was rerun after the change. Both SVA benches pass, and the die-scheduler bench's
       longest watched-read wait is 23 cycles against its bound of 40.

Known weaknesses
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Start of a rebuilt drive
     - The interface specification gives no way to load a superblock's
       state: writes of the state table are ignored and a format makes every
       good superblock free. Firmware can keep the data of a rebuilt drive
       only by loading every superblock that holds data as retired before
       the format, as ``rec_rebuild_seq_next`` does, and those superblocks
       are then never collected or erased.
   * - Held programs in the error tests
     - ``rec_fail_queued``, ``rec_fail_filling`` and ``rec_fail_read_sweep``
       keep the failing program at the end of its array time
       (``hold_end``) for up to a few thousand cycles beyond tPROG, so the
       fail arrives after the case has been set up. No die takes that long.
       The first two send their cold writes one at a time so that programs
       fill in LPN order, which concurrent writes do not do (their units
       are interleaved in the programs).
   * - Queued program after a fail
     - In one run of ``rec_fail_queued`` on the current design, the die's
       next program, full and queued when the fail arrived, reached the die
       about 71,000 cycles after the fail. The test passes, and the cause
       of the delay was not looked into.
   * - Unreadable summary test size
     - ``err_summary_unit_lost`` runs at the small geometry, where a
       block's summary is one unit, so a summary that is partly readable is
       not tested. It makes one live unit unreadable under one summary.
   * - Failed blocks in the error handler
     - The handler keeps at most four failed blocks. A fail of a fifth block
       is handed back to the allocator and offered again later, so fails
       behind it are not held up. ``err_six_blocks`` fails six plane blocks
       of four die blocks within 3 cycles, on word line 0 and on word line
       2, and both runs pass, but they never fill the table, so no passing
       test reaches a fifth block. Word line 2 stopped at an allocator
       assertion until placement skipped a die whose every plane had been
       cleared from the mask while a stream's cursor waited on it.
   * - Re-issued GC units and the erase rule
     - A re-issued unit now counts as durable only when its new program
       passes, for host flushes and for the GC erase rule.
       ``err_gc_program_fail`` fails one GC program, which held the last 8
       of the victim's units and 16 other units, and the victim's erase
       came 16 cycles after the re-issued copies passed. That is one run of
       one case. The failed program was full rather than padded, so the
       pad that GC adds at a victim's end was not tested with a fail.
   * - GC latency run margins
     - ``perf.latency_gc.1`` passes with a longest hit latency of 16 cycles,
       exactly its target (mean 11.18 over 200 samples), and its miss
       samples reach 315 cycles (mean 195 over 35). Its fill of 20,000 units
       and flush end only at cycle 1,132,331, while the first victim, which
       is all valid, paces the host. Where that time goes has not been
       analysed. The run covers one seed.
   * - Pacing edges
     - The host can place 2 or 3 units beyond the window at each pacing
       wait, because the placement pulses arrive late, and that debt is
       forgiven at each collection. With a victim near all valid the pacing
       floor gives the host one unit per up to 64 GC units, so where GC
       places fewer than one unit per 64 cycles, paced host units come more
       than 4,096 cycles apart and the pad timer pads around each one. When
       the start watermark is set near the superblock count and little data
       is invalid, as in ``perf.latency_gc.1``, every victim is near all
       valid and host writes run at about a sixty-fourth of the GC rate for
       as long as that lasts.
   * - Host read behind a program transfer
     - A channel holds programs while a host read waits on it, whatever the
       transfer time, but a read that arrives while a program's data is
       already on the bus waits for the rest of that transfer. Avoiding it
       needs the sequencer to let read data go first or to report the end
       of a transfer.
   * - Programs held by host reads
     - Programs of a channel wait as long as host reads keep its queue
       non-empty. The effect on write throughput is not measured.
   * - GC while quiesced
     - GC takes no new victim while the block is quiesced, so no collection
       runs between a quiesce and the next host command.
   * - Map DRAM that never answers OKAY
     - A failed AXI read or write is retried until it is answered OKAY, so
       a line whose DRAM keeps failing stalls its operations for good, with
       one log record per response. While a read error record waits for
       the log, the read data behind it waits too.
   * - Map engine sizes
     - One map set is not supported (the set index is still one bit wide).
   * - Re-issue and the GC stream's names
     - A failed program keeps its die-scheduler name until its re-issue
       ends. When failed programs take all four GC names of the die on
       which the GC cursor waits, the GC stream cannot start the program
       that the re-issue in progress needs, and placement stops. A summary
       program held for a takeover keeps its name too. Marking the die's
       summary program at a fail and holding it until the takeover had read
       it (the fix of ``small.err_mixed.1``) added such held programs, and
       ``unit_alloc_cpl`` then stopped at its seed 9 with the four GC names
       of die 0 held by two failed programs and two held summary programs.
       Those marks were taken back. Its bench drives no plane-mask clear,
       so every later GC program of the die lands on the failed plane
       again.
   * - Re-issue and a stream's next superblock
     - A stream that has placed its whole superblock waits for the one
       before the last to close. A superblock with a failed program that
       waits behind the current re-issue never closes, so the GC stream
       gets no new superblock and the re-issue it must place never ends.
       ``unit_alloc_cpl`` passes at its seed 9 and at seed 2, but seeds 1
       and 3 to 8 stop at the watchdog with a re-issue that does not end.
       Which of the two stops each seed meets was not looked into. A wait table of two entries, to which
       such a superblock left close tracking, was tried and taken back,
       because with it ``unit_alloc_cpl`` stopped at seed 9. The GC durable
       ring lets a failed or held-back program leave it at its completion,
       so a full ring does not block the GC stream.
   * - Allocator store and pool
     - A channel's pool blocks if all 32 of its slots hold failed
       programs waiting for re-issue. Every busy slot holds a name, so at
       the small geometry (24 names a channel) the pool cannot fill, but at
       full size (48 names a channel) it can, and no assertion checks it. The carry counters take about
       9,000 flops, and re-issue reads one unit a cycle. The pool test
       reaches its state of a full pool with a failed program, a
       takeover, a summary and a fence only on some seeds (seeds 3, 4,
       5, 7, 11, 14 and 16 of 1 to 16 on the current design), so the
       test runs seed 4. A slot that carries re-issued units keeps its pool slot after
       it passed until the failed slot has left the lookups, which lasts
       as long as the error handler waits for the swaps (5,431 cycles
       after the first fail of ``rec_fail_read_sweep``). The hold takes
       about 3,800 flops at full size, about half of them the skipped
       planes of held slots.
   * - Map replays behind one busy line
     - Filled miss slots of the /D map engine take replay turns
       round-robin, one waiter per turn, so a steady stream of requests
       for one line no longer holds back the waiters of other lines
       (``unit_map_busy_line``; in ``rec_fail_read_sweep`` the last swap is
       now seen within 577 cycles of the fail). Such a line still keeps its
       slot and stays busy while requests join it as fast as they are
       replayed. A waiter's bound grows with the number of ready slots
       (1 + k·N turns of 3 or 4 cycles, N up to 32) and stretches while
       other fills use the waiter pool or the pipeline. The choice of the
       next slot runs from the arbiter's take through the waiter counts in
       one cycle and has not been synthesized.
   * - Hazard broadcast latency
     - Retires wait in one flag per tag and broadcast one a cycle, so when
       every tag retires at once a broadcast can wait about 256 cycles.
       Completions and unblocked commands come 3 cycles later than with the
       old dependency matrix.
   * - Scrubs and the GC stream
     - A scrub runs beside the victim and takes free slots ahead of it,
       but has no slots of its own. If every slot holds a victim unit that
       waits for the GC stream while the GC stream waits for the scrub, GC
       still stalls. No unit test runs a scrub during a map sweep.
   * - Map sweep length
     - A victim with a unit whose summary and spare are both unreadable gets
       a sweep of the whole map before its erase, about 1.9G lookups (at
       least 5.6 seconds) at /D full size, however few units it looks for.
   * - Untimed paths
     - The AXI read ID goes through a 32-to-1 selection to the waiter pool's
       read address in the cycle it arrives, and the intake's write-handle
       ready depends on its write queue in the same cycle. Both are timed
       only inside their unit runs, which have no failing endpoint, and not
       yet across the whole design.
   * - /C random unit test margin
     - At its fixed seed 7, ``unit_mapc_random`` returns 1,103 results
       against its floor of 1,000. Run by hand with seeds 1 to 6 it returned
       1,154, 1,009, 1,202, 1,187, 825 and 925, so two seeds fall short. The
       test's buffer port and NAND model make map load and write-back traffic
       the limit. Every result returned was correct.
   * - /C map engine timing
     - The tag stage of ``aqf_mapc_cache`` has a match stage ahead of it and
       takes its victim choices a cycle ahead, and the segment RAM (4,096 x
       256 bits as 128 register files) takes its inputs from registers, with
       one address register per 64 macro pins. In its unit run the engine
       still fails by 11.3 ps at 3 endpoints, all on the path from
       ``req_valid_i`` to ``req_ready_o``, which gets 600 ps in a unit run,
       and the 76 input nets of the directory RAM (32 pins each) do not
       come straight from a flop.
   * - /C segment cache flops
     - The per-word dirty bits and the waiting-operation queues take about
       30,000 flops at full size.
   * - Repeated code
     - The write buffer with forwarding of ``aqf_map_bank`` repeats that of
       ``aqf_map_tags``, and ``aqf_map_miss`` repeats one shape of its
       waiter list handling. The register windows for the directory and the
       tables share a port list shape, as do the GC scrub and walker.
   * - Core size
     - ``aqf_ftl_core`` is about 1,100 lines, nearly all instances and
       wiring between the units. The /C glue (buffer command merge, map
       engine shares, directory sharing and change merge) is in
       ``aqf_core_bufcmd``, ``aqf_core_map_c`` and ``aqf_core_map_share``,
       and the erase hold of both variants in ``aqf_core_erase_hold``.
       ``aqf_map_nand`` has about 520 lines of logic, most of it submodule
       wiring.
   * - Testbench tasks out of line
     - The top-level testbench compiles its tasks as separate functions
       (``dv/tb/tb_top.vlt``) with Verilator's IMPURE warning off, which
       cut its build from over 59 minutes to about 10. No build with the
       tasks inlined finished for a comparison of cycle counts.
   * - Victim credit in the counter test
     - ``regs_counters`` checks the victim's V, U and balance against the
       model only on the first victim taken from a quiesced drive, in two
       directed rounds, because only there are the valid counts known
       exactly. During its random traffic the victim registers are only
       bounded (V at most U, U at most the data units of a superblock), and
       the balance is never checked across two victims.
   * - Hazard tests and the old table
     - The hazard ordering tests see only the intake's ports. They pass on
       the counted table and passed on the old dependency matrix too, so
       they show ordering, not which table is inside.
   * - Verilator and generate loops
     - Verilator 5.052 mixes up the sampled values of ``$stable`` and
       ``|=>`` between iterations of a generate loop, so the flash port hold
       checks register their offer by hand, and two handshake assertions
       on generated ports were removed from the RTL (the FIFOs behind them
       still check the same outputs).
