Known issues
============

Each line is a missing feature, a failing test, a missed target or a known
weakness, with its reason. Tests named here are listed in
``dv/known_failures.txt`` with the signature of their failure message, and
they do not fail ``make test`` as long as they fail with that message only.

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
   * - Map program fail (/C) at the top level
     - A failed map-stream program now has its pages sent again from the
       same handles, and the scrub of a failed map block loads its live
       pages dirty (see the map engine /C document). The engine's half is
       run by ``unit_mapc_map_fail``. No top-level test in the lists forces
       a fail on a write-back program, on a map-stream summary program or
       during map-block GC yet (``c.err_map_program_fail.1`` is to come).
       One probe was run by hand on the /C build and not kept: with
       ``MAP_FOOTPRINT`` at 1, it failed one plane of four map write-back
       programs (word line 1 of superblock 1 on each die) and the summary
       program of die 0 of that superblock, under rounds of host writes to
       every segment and random traffic. The error handler was idle again
       by cycle 214,572 (it was sampled every 50,000 cycles), the quiesce
       of round 3 (of 12) ended with no write-back context busy, and the
       directory then matched the map monitor for every page. From cycle 2,114,572 on, in
       round 7, 38 host commands stayed outstanding until the watchdog at
       8,000,000, with one write-back context waiting for its placement
       and one for its pass, and the error handler idle. A debug build of
       the same run showed, at cycles 2,200,000 and 2,300,000, the map
       stream's filling program (superblock 14, die 1, word line 4) holding
       7 units with its page cursor at unit 3, so it waits for the fourth
       unit of a page, while the map engine offers no unit and its context
       for that page waits for the placement, so the engine has sent all
       four. The pad timer (227,425 cycles) cannot pad it, because a
       map-stream pad starts only on a page boundary. A trace of the map
       stream shows how it got there: at cycle 2,071,088 the engine sent
       three units of page 1 (handles 3525, 3656 and 3661) to die 1, the
       stream then waited, and at cycle 2,072,571 the next unit came as a
       unit of page 0 (handle 3553), followed by three more of page 0. So
       the write-back context being sent changed its page between two
       units of one page, and every later placement is one unit out of
       step with the engine's pages. No map program failed near that time.
       Which state change of ``aqf_mapc_wb`` allows it was not found. This
       may be the stop of the long /C tests (below), which was not checked.
       Before the late-lookup drain was skipped for map-stream slots, the
       same probe hung at its second fail: the first fail's re-issue waited
       for the drain, the drain for a host read in the map engine, the read
       for the page whose re-sent program had failed again, and that fail
       for the first.
   * - Coverage
     - Line, branch and cover-point coverage are not collected yet.
   * - Tests of two /C write-back counterexamples
     - ``c.mapc_writeback_races.1`` reads the directory while a write-back
       program is held, and every /C test fails a read of a translation-page
       unit that completes uncorrectable or reads an erased map block. No
       /C test has yet shown either case (below).

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``small.read_wait.1``
     - The result depends on timing and on the seed, so the test stays
       listed with the signature of its bound check. Seeds 1 and 3 pass on
       the current design, with no read meeting a fourth suspend (the
       figures are in the measured results of the README). A read that
       meets an operation already suspended 4 times waits for it to finish
       and misses the bound. With a map engine /D that granted host reads
       first (not taken), seed 1 had one such read, which waited 1,901
       cycles. Seed 3 had one on an earlier revision, one of its 3,378
       reads, which waited 825 cycles (die 2, oldest from cycle 1,886,778,
       issued at cycle 1,887,603). Seed 1 missed the bound in the same way
       on two earlier branches of the design, and the long run below still
       has reads that meet a fourth suspend.
   * - ``small.read_wait.2`` (``make read-wait``)
     - The long read-wait run misses the bound of 250 cycles. It sends
       200,000 commands, 30% of them reads, over 6,000 LPNs with tR 200,
       tPROG 3,000, tBERS 10,000, a suspend latency of 50 and the hold
       times at 2,000 and 8,000 cycles. Over 55,597 host reads the 99.99th
       percentile wait is 227 cycles and the longest is 5,407 cycles, that
       of the one read that met an operation already suspended 4 times (die
       2, oldest from cycle 11,287,221, issued at cycle 11,292,628). The run
       took 24,267,994 cycles. It is outside ``make test`` and is not
       listed in ``dv/known_failures.txt``.
   * - ``unit_map_host_wait`` and ``_2``
     - The map engine /D takes a waiting host read in its round-robin turn
       among seven ports, each followed by an internal operation, so with
       the other six ports streaming a host read waited up to 11 cycles for
       its grant (10 on seed 2) against the 5 that the intake-to-enqueue
       target of 16 leaves beside the idle path. A mend that granted a
       waiting host read first brought the worst case to 4 to 6 cycles
       over seeds 1 to 20 (the tag write buffer, filled by the other ports'
       misses, still holds every port off for up to five cycles). It was
       not taken, because with it ``small.read_wait.1`` met an operation
       suspended four times and waited 1,901 cycles, and
       ``small.err_pool_full.1`` stopped with no traffic from about cycle
       200,000. Neither has been traced to a fault of that mend.
   * - ``read_enqueue_gc`` at full length
     - With ``+run_cycles=2500000`` (seeds 1 and 5, run by hand outside
       ``make test``) the test misses its enqueue bound of 16 cycles on a
       few reads that found their map entry without a DRAM read: 23 cycles
       once on seed 1 and 25 cycles twice on seed 5, over about 5,600 reads
       each. In each case ``die_req_valid[0]`` rose for the read only at
       its enqueue, so the cycles were spent before the die scheduler. The
       die wait stays within its bound of 266 cycles (251 and 240 at the
       longest). The listed run, seed 1 at 655,000 cycles, passes. The test
       also prints intake to enqueue less the AXI round trip for misses
       that fetched their own map line, without a bound. It reaches 111
       cycles on seed 1 at full length, against the 16 of
       ``perf.latency_miss.1``.
       The test runs on /D only, because on /C the prefill alone took
       2,690,000 cycles and the translation-page read does not give a round
       trip to time a miss by.
   * - ``small.edge_axi_fatal.1``
     - The test expects GC to finish the victim it was collecting at the
       fatal error and a quiesce to end afterwards, and then checks the map
       and the valid counts from DRAM. The interface specification says
       that GC keeps that victim and never erases it, and that a quiesce
       never ends while GC holds a victim, and the design does so: in the
       last full run GC still held its victim 350,000 cycles after the
       fatal error and no quiesce ended. Everything else the test checks
       passed (3 internal-error completions, the closed host port, no new
       victim, the pacing cleared, 9 kind 6 records and 1 kind 8 record).
       The test has to check the map without a quiesce, through the
       ``MAP_*`` window, which has not been written yet.
   * - /C quiesce with a failed block in hand
     - ``c.mapc_quiesce_failed_block.1`` and ``.2`` reach the case of design
       review row Q2 and pass. With the quiesced-state change taken out,
       seed 1 fails in another way than the row describes. The failed map
       block is scrubbed and retired, but ``STATUS.QUIESCED`` is still 0
       2,000,000 cycles after ``CMD.QUIESCE`` was written, so the quiesce
       never ends rather than ending early. Seed 3 with ``+quiesce_after=20``
       (not in the lists) fails the same way. Seed 3 reached the case there,
       kept ``STATUS`` at 0xD until the host command and then failed only
       because ``STATUS`` still read 0xD after it. Seed 2 stopped at its watchdog
       in the traffic of round 25 before it reached the case, which may be
       the stop of the long /C tests. A quiesce reported before the failed
       block's scrub, followed by a scrub read and ``STATUS`` 0x9, has not
       been seen at the top level.
   * - ``small.err_fail_retire_state.1``
     - The test fails its own check that GC found the failed block's
       summary unreadable before the block was retired, so the state of
       ``small.err_mixed.1`` is not reached. With the fail on word line 4
       of die 0 and reads of 3,000 cycles, the scrub of the block's 48 live
       units ran first, and GC's walk of the superblock began at cycle
       161,369 as the block was retired (seen by 161,433), so GC never read
       that summary page and no summary-lost record was logged. That check
       is the test's only failure. With reads of 400 cycles the walk began
       at 35,120 and the retirement was seen at 35,797. In both runs the
       invariants, the map check of retired blocks and the reads are clean. The scrub seems to run before GC's
       next victim, which the interface specification does not state.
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
       marks taken back, a run on that branch stopped earlier, at the
       assertion ``errhdl_retire_scrubbed`` (simulation time 243,257,000),
       the check of a block retired without its scrub. In the last full run
       of the merged design no assertion fired: 38 programs of channel 0
       failed, the last program was issued by cycle 111,068, and 256 host
       commands stayed outstanding until the watchdog at 2,000,000 cycles.
       With summary programs parked for their takeover, a fail of a block
       under scrub given an entry of its own and the scrub ended at the
       placed word lines, the run no longer stops: all 64 programs of
       channel 0 set to fail were handled and the traffic drained by about
       cycle 450,000. It now fails its own check of the case, because at
       most 21 failed programs of channel 0 waited for re-issue at once, so
       the pool of 32 slots was never full of them. Which change ended the
       stop was not looked into. With a map engine /D that granted a waiting
       host read first, and once on a build of the die scheduler's first
       host-read reserve, the run stopped again: from about cycle 200,000
       the die scheduler had every descriptor free and no request or
       completion, and the watchdog ended the run at 2,000,000 cycles. The
       stop depends on timing. Its cause has not been traced, and it is a
       hang.
   * - ``small.err_fail_collected.1`` and ``.2``
     - The tests fail their own check that GC took the superblock while its
       failed block was still being handled. The design keeps such a
       superblock out of GC until the block is retired, which is now the
       rule of the interface specification ("NAND errors"), so the check
       cannot be met. On seed 1 (fail on the last word line) GC's walk of
       the superblock starts at cycle 113,399 and the block is seen retired
       by 113,394. On seed 2 (word line 2) the walk starts at 61,234 and the
       block is seen retired by 60,844. Each run fails with that message
       only. The erase leaves out the retired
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
   * - ``unit_mapc_random`` traffic floor
     - The test fails unless 1,000 results reach its checks. With the
       batched write-backs and the registered directory reads together,
       its listed seed 7 returned 1,117 results (105 page write-backs), and
       seeds 1 to 6 run by hand returned 1,273, 1,008, 1,534, 1,308, 826
       and 1,422, so seed 5 fell below the floor. Now that a host read can go
       ahead of replays and a write-back leaves the last spare handle to the
       loads, seed 7 returns 1,320 results (105 page write-backs) and passes,
       and seeds 1 to 6 return 1,021, 1,259, 1,074, 1,014, 1,057 and 949, so
       seed 6 falls below the floor. Either change alone made seed 7 fail
       (841 and 958 results). The mean of seeds 1 to 10 moved from 1,187 to
       1,130, within the spread between seeds. Longer rounds
       (8,000 cycles instead of 6,000) did not lift seed 7 of a tree in
       between by more than 2%, so the engine's rate, not the run length,
       sets the count. A write-back pins a line in each set that holds a
       dirty segment of its page until the patch of that segment ends,
       which in the test's cache of 4 sets of 2 ways leaves misses fewer
       victims. Whether that alone costs the results was not measured.
       Every result returned was correct.
   * - ``c.mapc_writeback_races.1``
     - The test completes with its invariants and map checks clean, but in
       the last full run its stimulus never read a unit of a translation
       page while that page's write-back program was held, so it failed its
       own check that the case was reached. A run on this revision held
       six rounds with no such read and failed that check only. It passed
       on two branches of
       the merged changes (one such read in six rounds each), so it reaches
       the case by a margin of about one read, through timing rather than
       through its stimulus.
   * - ``c.err_summary_unit_lost.1``
     - The ``MAP_*`` read of the lost LPN after the collection keeps
       ``MAP_CTRL.GO`` set past the test's limit of 2,000 polls, so the test
       reads a stale ``MAP_DATA`` and fails. Since the balance is cleared
       during a victim's map sweep, the host writes of the test's background
       traffic are no longer held while the sweep runs, and in /C the map
       access then waits behind their segment loads and write-backs. A copy
       of the test with a limit of 200,000 polls passes (GO clears, the LPN
       reads lost and every check holds), so the access finishes but is
       slow. The specification gives no bound for a ``MAP_*`` access, and
       the /C map engine gives register accesses no share of its bandwidth
       under host traffic.
   * - ``small.pace_reserve_band.1``
     - Under cold data with a rewritten hot set and the default
       ``PAD_TIMEOUT``, the free count drifts down with the padded GC
       programs and is not won back while writes go on. In seed 1
       ``FREE_COUNT`` falls from a mean of 6.2 to 4.4 over 53 erased
       superblocks (1,242 pad units) and reads 3 at cycle 2,365,947. The
       exact pacing pays the host for every GC unit, so GC relocating
       unpaced at ``RESERVE`` + 1 does not change the ratio. A host that
       pays more near the reserve (for example 2V per unit) would win the
       space back but widens the balance's lower bound, and has not been
       built.
   * - ``c.mapc_pace_steady.1``
     - Under uniform single-unit writes over the whole logical space at the
       reset watermarks, the map stream places more than ten
       translation-page units for every host unit (5,840 map units for
       647 writes sent) and may take the reserve. GC does not free space as
       fast, although it relocates unpaced at ``RESERVE`` + 1, so
       ``FREE_COUNT`` falls to 1 and reads below ``RESERVE`` in 14,695
       samples. Host writes then wait at the reserve, and no command
       completed for 1,000,000 cycles from about cycle 1,979,000, so the
       invariants were not checked. The balance stays within [-V, 64 G]
       and moves as predicted over every interval of one victim (map units
       add nothing). The design before the relocation pacing stopped in the
       same way (last command near cycle 2,126,000), so the cause is the
       map stream's share at the reserve, which has not been traced.
   * - /C tests outside ``make test``
     - ``c.gc_episodes.1``, ``c.gc_reserve_floor.1``, ``c.gc_slow_reads.1``,
       ``c.read_wait.1``, ``c.err_mixed.2`` and ``c.mapc_reserve_floor.1``
       (``make test-top-c-long``) are kept out of ``make test``.
       ``c.gc_episodes.1``,
       ``c.gc_reserve_floor.1``, ``c.read_wait.1`` and
       ``c.mapc_reserve_floor.1`` stopped at their watchdogs of 8,000,000
       cycles with no other error, so each fails, and ``c.gc_slow_reads.1``
       and ``c.err_mixed.2`` (watchdogs of 16 million cycles) had not
       finished after more than an hour of wall time on a loaded machine.
       On the tree with the map program fail handling, ``c.gc_episodes.1``
       ran again by hand: episode 0 ended with GC stopped at cycle
       3,510,661 (13 free, 232 erases) and its writes after the stop done
       in 16,190 cycles, and the run then stopped at the watchdog in
       episode 1 with no other error. With the relocation pacing it ran
       once more by hand: episodes 0 and 1 ended with GC stopped at cycles
       3,268,571 and 7,851,644 (13 free each, 220 and 316 erases), and the
       run stopped at the watchdog in episode 2 with no other error. Why
       the runs stop was not found. The
       probe run of map program fails stopped the same way with host
       commands outstanding and map write-backs waiting for placement and
       pass (see Map program fail above). With the erase
       hold in the core and the forced fails of the mixed error test,
       ``c.err_mixed.2`` passed in one run (776,914 cycles, 57 seconds). An earlier build,
       before the fix that lets the map stream place while the map update
       queues are full, stalled its map write-backs in each of them.
   * - /C long tests with a longer watchdog
     - Run by hand on this revision with a watchdog of 24,000,000 cycles,
       ``c.gc_episodes.1`` passed in 21,240,299 cycles, with all four
       episodes, so its run is long rather than stopped.
       ``c.gc_reserve_floor.1`` and ``c.mapc_reserve_floor.1`` still
       stopped at that watchdog with no other error.
   * - Synthesis timing and storage budgets
     - The whole /D design, timed from unit netlists of the revision
       before the erase hold and the allocator's fail fixes, has a worst
       setup slack of -779.1 ps at 10,201 endpoints, all in the allocator,
       on paths from the placement cursor through one unbuffered net of
       164 pins and up to 50 cells, so ``make synth``, which fails on any
       negative worst slack, fails. The whole /C design has not been timed.
       On /D the allocator fails by up to 922 ps at 14,960 endpoints,
       every failing path running through one unbuffered net of 86 pins
       from ``host_unit_valid_i``; its worst path without a net over 32
       pins has +316.6 ps, and its summary handle table takes 45 input nets
       from logic. Every other /D unit finished with no negative setup
       slack. The block manager still has 2 macro input nets that do not
       come from a flop (min-tree read enables behind more buffers than the
       check follows). The map engine has none since its waiter pool,
       write-back buffer and tag rows got registered inputs. On /C the map
       engine meets timing with +339.7 ps and takes every macro input from
       a flop. The /C allocator, block manager, die scheduler and glue runs
       were stopped to leave the machine to /D, so ``make synth-c`` has not
       run to its end. The unit netlists of /D, except the map engine's and
       the intake's, come from the revision before the erase hold, the
       allocator's fail fixes and the registered /C segment RAM. The intake
       and the map engine were built alone later, and neither has negative
       setup slack, but the whole design has not been timed with their
       netlists and the /C intake has not been rebuilt. Every run shared
       the machine with other builds.
   * - Layout
     - ``make pnr`` has laid out only ``aqf_regs`` at the small test
       geometry. That run passes every check: all 15,818 nets routed, no
       router DRC violation, no negative setup, hold, recovery or removal
       slack at WC or BC (worst setup +35.1 ps at WC, worst hold +19.3 ps
       and removal +26.6 ps at BC), and the routed netlist leaves reset from
       X with every output known. No other unit has been laid out, at any
       size, and neither has the whole block, which at about two million
       cells at full size is far beyond what our machine can route. So the
       release of the synchronized reset from ``aqf_rst_sync`` to the clear
       pins of the whole design, hold at the fast corner in every other
       unit, and a top-level test and the reset from X on a netlist of the
       whole design have not been run.
   * - Structure rule
     - Three places still read or write a flop array at a random index
       through more than 64 entries: the allocator's GC durable ring,
       map-stream pass queue and good-block masks. The allocator's selects
       across slices also add up to 512 entries in one cycle. The
       synthesis document lists each with
       its fix, and the exceptions kept on purpose with their reasons.
   * - Modules at the split size
     - Counted as lines that are neither blank nor comments, four modules
       are now a little past 600 (``aqf_alloc`` 657, ``aqf_alloc_chan`` 657,
       ``aqf_alloc_pend`` 636 and ``aqf_regs`` 624) and have not been split
       again, and ``aqf_ftl_core`` has 1,168, nearly all unit instances and
       their connections.
   * - CI time
     - The aim is ten minutes for ``.ci/run``. The last full run, on a
       clean clone with an empty HOME and nothing else on the machine, took
       897 seconds on 8 cores: lint 42, tests 632 (with elab beside them,
       103) and planted faults 221. The longest runs were
       ``perf.latency_gc.1`` (227 s), ``small.gc_slow_reads.1`` (147 s) and
       ``small.pace_reserve_band.1`` (140 s).
   * - Formal depth
     - The map-engine proof needs a depth of 22 (a waiter replayed after
       its fill is the longest request-to-result path), and by the design's
       timing 23 since the waiter pool got registered inputs, but checked only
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
   * - Spread bound of ``wear_unbroken``
     - The specification does not say which free superblock a stream takes
       next, so its wear rule alone bounds no erase spread: a stream that
       took the same superblock again each time could erase it at every
       greedy victim. The bound of T + 3 assumes that greedy victims come
       round the hot superblocks in about the order they closed, and it
       grows by one for every victim whose window did not read
       ``FREE_COUNT`` at or above ``RESERVE`` + 3, where no wear-leveling
       victim is taken. Against a block with the alternating rule, seeds 1
       to 3 reached a spread of at most 2 in the 300,000 cycles after the
       cold superblock was erased.
   * - Victim decisions seen from the NAND log
     - ``wear_level`` and ``wear_unbroken`` take a data victim's decision to
       fall within one program, one erase and 500 cycles before its first
       summary read. A block that chose its next victim earlier, from a
       closed set that has changed since, would be judged against the wrong
       set. The band below ``RESERVE`` + 3 is judged from
       ``FREE_COUNT`` samples 20 to 100 cycles apart (about 70 in
       ``pace_wear_pair``), so a change that comes and goes between two
       samples is missed. Live units come from the reference model, which
       takes a write when it is accepted, with a margin of the write units
       accepted and not yet completed over the window, so a victim whose
       live count is within that margin of another's is left of unknown
       class. At the reset watermarks most victims of ``wear_level`` are
       decided with ``FREE_COUNT`` below ``RESERVE`` + 3 (23 of 30 in
       ``small.wear_level.1`` and 53 of 57 in ``c.wear_level.1``), where the
       band takes none, while ``wear_unbroken`` (``GC_START`` 12) had none
       there.
   * - Scope of the greedy write-amplification model
     - The model places one unit at a time and has no notion of time. It
       counts a unit in ``NAND_UNITS`` when it is placed rather than when
       its program passes, relocates only units that are live when they
       are placed, pads the GC stream only when GC stops and never pads a
       host stream, and has no wear leveling. ``wa_small`` and
       ``wa_steady`` therefore fail if the model's erase spread passes
       ``WEAR_THRESHOLD``, and ``wa_small`` sets a ``PAD_TIMEOUT`` that no
       pause of its streams reaches. It also leaves out the unpaced
       relocations of the block once no host write unit has waited for 255
       cycles, which only pauses of the host reach.
   * - Limits of the wear-leveling pair
     - A wear-leveling victim and the data victim after it are paced with
       pair counts that give the host no more than the two free, with two
       exceptions that the interface specification states. At the floor of
       G the host gets up to 2 (floor(U / 64) + 1) units more per pair, and
       where the victim after it is not the greedy choice of its moment and
       has fewer good units, up to the difference more. Both add to the
       losses of ``small.pace_reserve_band.1``. No wear-leveling victim is
       taken below ``RESERVE`` + 3. With the reset watermarks the pacing
       holds the free count at ``GC_START`` - 1, which is exactly
       ``RESERVE`` + 3, so once such losses take the count lower, static
       wear leveling waits until host writes pause. In /C the map stream can
       open a superblock during a wear-leveling victim as well, which the
       band does not allow for, so a host stream can wait at the reserve
       for that victim.
   * - Host wait at a victim end
     - When a victim ends with the free count below ``GC_START`` and the
       host has spent the balance, the host waits until the next victim's
       summary and first relocation reads return and its first unit is
       placed. GC reads do not suspend programs, so with tPROG 1,500 the
       wait can reach a few thousand cycles. The balance carried over
       victims covers part of the gap. No test bounds this wait.
   * - Quiesce under pacing
     - ``pace_quiesce_held`` passes on the current design at seeds 1 and 2,
       so it has not been seen to fail on any design. Each seed ends three
       victims during a quiesce with the balance negative and writes
       waiting, and every quiesce is reached within 38,000 cycles against
       the bound of 125,000. The other case in which GC holds no victim and
       can take none, with no superblock closed, has no test.
   * - Reserve band criterion
     - ``pace_reserve_band`` fails whenever ``FREE_COUNT`` reads below
       ``RESERVE``. The GC stream may take a reserved superblock, so a design
       that wins its losses back can still read one below ``RESERVE`` for a
       short time when the GC stream opens a superblock at the reserve. The
       run prints how many samples read each count, which tells the two
       apart.
   * - Reset during a suspend window
     - No test resets the block while a die holds a suspended operation
       and then sends programs to that die (finding 25 of the design
       review). ``reset_sequencer`` resets 5 cycles after a suspend
       command, with a suspend latency of 50 cycles, so the operation is
       not yet suspended, and its later programs are not aimed at that die.
       A test must reset after the suspended answer, check that
       ``flash_halt_o`` stays high until the old operation has finished,
       and then place a program on every die.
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
   * - Programs behind suspend windows
     - In ``rec_fail_queued`` the die's next program, full and queued at
       cycle 214,110, was issued 8 cycles after the failing program
       completed, but that program completed only at cycle 221,280, about
       13,200 cycles after the test released it. Host reads of the side
       traffic reached its die every 200 to 3,000 cycles and opened two
       suspend windows (cycles 206,424 to 213,216 and 213,942 to 221,274),
       each ended by the hold of 2,000 cycles after its last read, and the
       die was idle for most of them. An operation's windows now end once
       they have idled for four times ``SUSPEND_HOLD_LAST`` in all, so a
       program queued behind a suspended one can still wait up to 32,000
       idle cycles at the reset values plus the reads served. The 71,000
       cycles seen on an earlier design were not reproduced.
   * - Unreadable summary test size
     - ``err_summary_unit_lost`` runs at the small geometry, where a
       block's summary is one unit, so a summary that is partly readable is
       not tested. It makes one live unit unreadable under one summary.
   * - Clear of a map-stream die in mid-page
     - Found by reading the allocator, not seen in a run. While a clear
       waits on a die where the map stream is filling a program, it asks
       for a pad and the stream may not place until the pad starts, but a
       map-stream pad starts only on a page boundary. If the fail's clear
       meets the map stream between units of a translation page on that
       die, the page can never be finished and the stream would hang.
   * - Failed blocks in the error handler
     - The handler keeps at most four failed blocks. A fail of a fifth block
       is handed back to the allocator and offered again later, so fails
       behind it are not held up. ``err_six_blocks`` fails six plane blocks
       of four die blocks within 3 cycles, on word line 0 and on word line
       2, and both runs pass, but they never fill the table, so no passing
       test reaches a fifth block. Word line 2 stopped at an allocator
       assertion until placement skipped a die whose every plane had been
       cleared from the mask while a stream's cursor waited on it. The
       plane-mask clear of a fifth block is sent only when its fail is
       taken, so its stream keeps placing on it until a retire frees an
       entry. The clear hands over the failed planes' summary handles,
       which need an entry to wait in, so it cannot be sent at the hand-back
       without more storage or a change in the allocator.
   * - Re-issued GC units and the erase rule
     - A re-issued unit now counts as durable only when its new program
       passes, for host flushes and for the GC erase rule.
       ``err_gc_program_fail`` fails one GC program, which held the last 8
       of the victim's units and 16 other units, and the victim's erase
       came 16 cycles after the re-issued copies passed. That is one run of
       one case. The failed program was full rather than padded, so the
       pad that GC adds at a victim's end was not tested with a fail.
   * - Write-amplification margin
     - ``wa_small`` passes on seeds 1 to 3 at both sets of NAND times. Over
       the last 9,000 of 21,000 random single-unit writes to 6,000 LPNs the
       ratios to the model are 1.0064, 1.0004 and 0.9992 at tR 20, tPROG 60
       and tBERS 100, and 0.9951, 0.9910 and 0.9998 at tR 200, tPROG 3,000
       and tBERS 10,000 (``small.wa_small.1`` and ``small.wa_small.2``, the
       other seeds run by hand with the same plusargs). The block runs up to
       64 units ahead of the model, which has no lead, and with slow erases
       the sampled ``FREE_COUNT`` is lower in the block than the model's
       free count, because the watermarks count a collected superblock as
       free while its erase runs and ``FREE_COUNT`` does not. Only uniform
       random writes with a ``PAD_TIMEOUT`` that no pause reaches are
       compared.
   * - GC latency run margins
     - ``perf.latency_gc.1`` passes with a longest hit latency of 15 cycles
       against its target of 16 (mean 11.82 over 200 samples), and its miss
       samples reach 310 cycles (mean 196.83 over 36). Its fill of 20,000
       units and flush end at cycle 1,207,157, and GC starts collecting only
       206 cycles later, so the relocation pacing does not change the fill.
       Where the fill's time goes has not been analysed. The run covers one
       seed.
   * - Pacing with a victim near all valid
     - The pacing floor gives the host one unit per up to 64 GC units, so
       where GC places fewer than one unit per 64 cycles, paced host units
       come more than 4,096 cycles apart and the pad timer pads around each
       one. When the start watermark is set near the superblock count and
       little data is invalid, as in ``perf.latency_gc.1``, every victim is
       near all valid and host writes run at about a sixty-fourth of the GC
       rate for as long as that lasts.
   * - Host write stops behind GC reads of one die
     - In ``small.pace_write_rate.1`` host placement stopped 11 times for
       more than half the test's bound of 17,328 cycles, the longest for
       12,647 cycles. Seeds 2 and 3, run by hand with the same plusargs,
       stopped for at most 10,903 and 11,339 cycles. The bound is met. In
       the first of these stops (cycles 146,878 to 156,479) GC read its
       victim on all four dies until about cycle 148,500, then on die 2
       only, 26 reads one after another up to cycle 155,021, while dies 0, 1
       and 3 finished their programs by cycle 151,562 and then sat idle.
       Host units were placed again once die 2 had programmed. Why GC read
       no other die meanwhile has not been traced, and the other stops have
       not been analysed. Over the 20,000 measured writes the host placed
       198 units per 10,000 cycles on average and at least 12 in any
       window. With ``+pace_span=9000`` (seed 4, run by hand and in no list)
       the host placed 70 units per 10,000 cycles on average, and
       ``FREE_COUNT`` was at or below ``RESERVE`` in 10,653 of the samples
       and fell to 3. The longest stop above ``RESERVE`` was 12,647 cycles,
       and the longest at any free count 18,097 cycles.
   * - Host reads at the descriptor reserve
     - The die scheduler keeps ``HostReadReserve`` descriptors from the
       other classes, first come, first served, not per die. Host reads
       that hold them while they wait behind an operation suspended four
       times, behind the rest of a long read to one die, or on a channel
       whose completions a port holds back, keep later host reads at the
       enqueue for as long as that lasts. ``read_enqueue_gc`` at its listed
       length did not meet such a case.
   * - Host reads behind other traffic in the map engine /D
     - Found by reading the RTL and, for the first, by a probe, and not
       mended: a request to a line with a miss in flight joins its waiters
       even when the line is filled, and waiters are replayed one every 4
       or 5 cycles, so a host read behind GC checks of one line waits about
       4 cycles for each (69 cycles in the probe); the one fill register in
       front of the read-data queue serves the fills in arrival order, so
       GC read data that arrives just before a host read's adds 2 to 5
       cycles each. The rules for the last way and write-back entry are
       the two failing unit tests above.
   * - Host reads behind other traffic in the map engine /C
     - Found by reading the RTL and not mended. Misses are issued in
       order, one at a time, so a host-class translation read waits behind
       GC-class misses and write-back reads of the map port, and behind the
       map port's share of descriptors once that is held. The way queue is
       one FIFO for every line, so a host operation parked behind a GC load
       replays only after that load, which can wait for an erase. The
       no-way queue's head blocks the entries of every set. A miss in a set
       with no clean line waits for a write-back, whose GC-class reads wait
       behind programs and erases. A segment copied by a write-back in
       flight is loaded only after the map program passes. Loads are read
       back one at a time in completion order, host and GC alike. A host
       miss right behind another miss that took the last spare owned handle
       waits for the refill, which comes after the allocator's and GC's.
       The host-read grant ahead of replays and the last spare handle kept
       for loads are mended, with ``unit_mapc_directed`` checking the first.
   * - Map engine parameters
     - ``MissSlots`` must be at least 4, which an elaboration check enforces,
       so that host operations keep a miss slot. ``MapWaiters`` below seven
       ports times 16 results lets the other ports' waiters fill the pool,
       and no check enforces it, because the formal build uses 16.
   * - Host read behind a program transfer
     - A channel holds programs while a host read waits on it, whatever the
       transfer time, but a read that arrives while a program's data is
       already on the bus waits for the rest of that transfer. Avoiding it
       needs the sequencer to let read data go first or to report the end
       of a transfer.
   * - Programs held by host reads
     - Programs of a channel wait as long as host reads keep its queue
       non-empty. The effect on write throughput is not measured.
   * - Completions held at a port
     - A completion that finds its port's two-entry output FIFO full keeps
       its die running in the die scheduler and holds back every later
       completion of its channel, so no die of that channel issues until the port takes it,
       and its descriptor stays taken. The allocator's program port takes a
       program's completion only while the release queue of every channel
       has room. Host reads waiting on such a channel keep their
       descriptors, so if they hold the host-read reserve of the die
       scheduler, later host reads wait at the enqueue as well.
   * - GC while quiesced
     - GC takes no new victim while the block is quiesced, so no collection
       runs between a quiesce and the next host command.
   * - Scrub during a quiesce with no free superblock
     - A quiesce waits for the error handler to scrub and retire its failed
       blocks, and GC takes no new victim while the quiesce is requested.
       If a scrub needs a new superblock for the GC stream while the free
       FIFO is empty, nothing frees one and only a reset ends the wait.
       This follows from the rules and has not been seen in a test.
   * - Read error records
     - While a read error record waits for the log, the read data behind it
       waits too.
   * - Victim after a fatal AXI error
     - The settled behaviour has the victim that GC drops stay closed. GC
       stops and never erases it, but the block manager has no operation
       that returns a victim to closed, so it reads state 3 (victim) through
       ``TBL_*`` and the interface specification says so.
   * - Failed lines remembered
     - The map engine records the lines whose read failed in a table of 32
       entries. Once more than 32 lines have failed, the oldest is
       forgotten, and a later miss on it reads DRAM again (with its own
       count, records and fatal response) instead of failing at once. No
       test fails more than two lines.
   * - Quiesce and format after a failed write-back
     - A write-back that failed for good keeps its entry in the write-back
       buffer, so a quiesce or a format started after it never finishes.
       Only a reset recovers the block, as the interface specification
       states.
   * - Handles of dropped re-issued units
     - A re-issued unit dropped after the fatal error keeps its buffer
       handle until reset, because no program will release it and the
       failed slot may still copy from it until its drain. A host write
       handle is then not returned, and an owned handle stays counted in
       GC's data share.
   * - Newer copy linked at an error response
     - A newer copy of a line that is linked in the same cycle as the error
       response of the older copy waits behind the older copy's retry
       instead of taking it over. The line is then written twice, in order,
       which is correct. If that response is the fatal one, the newer copy
       waits for good and the line takes a second buffer entry.
   * - Map engine sizes
     - One map set is not supported (the set index is still one bit wide).
   * - Re-issue and the GC stream's names
     - A failed program keeps its die-scheduler name until its re-issue
       ends. When failed programs take all four GC names of the die on
       which the GC cursor waits, the GC stream cannot start the program
       that the re-issue in progress needs, and placement stops. A program
       marked by a takeover while outstanding keeps its name until the
       takeover finishes it. A summary program that passed before its
       takeover and is parked for it gives its name back at its
       completion. A summary program that failed itself keeps its name
       until its re-issue ends.
       The allocator bench drives no plane-mask clear, so every later GC
       program of the die lands on the failed plane again.
   * - Re-issue and a stream's next superblock
     - A stream that has placed its whole superblock waits for the one
       before the last to close. A superblock with a failed program that
       waits behind the current re-issue never closes, so the GC stream
       gets no new superblock and the re-issue it must place never ends.
       ``unit_alloc_cpl`` fails at its listed seed 9 since summary programs
       that pass before their takeover are parked for it. The state at the
       watchdog was read out once: the GC stream had placed its whole
       superblock and waited for superblock 7, its superblock before the
       last, to close, and superblock 7 held a failed GC program queued
       behind the re-issue in progress (hot stream, die 2, 7 of 12 units
       placed) and its parked summary program. The failed program alone
       keeps the superblock open, so this is the stop above, met at a new
       seed because the timing changed. Of seeds 1 to 16 the test now passes
       on 1, 4 and 13, and before parking it passed on 2, 9, 10 and 15.
       Every other seed stops at the watchdog with a re-issue open, and
       which of the two stops each meets was not looked into. The test is
       listed in ``dv/known_failures.txt`` and planted fault M19 no longer
       counts it among its catching tests. A wait table of two entries, to
       which such a superblock left close tracking, was tried earlier and
       taken back, because with it ``unit_alloc_cpl`` stopped at seed 9. The GC durable
       ring lets a failed or held-back program leave it at its completion,
       so a full ring does not block the GC stream.
   * - Allocator store and pool
     - A channel's pool blocks if all 32 of its slots hold failed
       programs waiting for re-issue. Every busy slot except a parked summary
       program holds a name, so at the small geometry (24 names a channel)
       the pool fills only if at least 8 summary programs of a channel are
       parked at once, but at
       full size (48 names a channel) it can, and no assertion checks it. The carry counters take about
       9,000 flops, and re-issue reads one unit a cycle. The pool test
       reaches its state of a full pool with a failed program, a
       takeover, a summary and a fence only because the bench fails the
       last data word line of a block often until the state is seen
       (every seed from 1 to 30 then reaches it). A slot that carries re-issued units keeps its pool slot after
       it passed until the failed slot has left the lookups, which lasts
       as long as the error handler waits for the swaps (5,431 cycles
       after the first fail of ``rec_fail_read_sweep``). The hold takes
       about 3,800 flops at full size, about half of them the skipped
       planes of held slots.
   * - Takeover check of the allocator unit testbench
     - The bench matches the programs of a takeover by stream, die and
       superblock only, so once a run uses a superblock again, a summary
       program of the later use is compared with an earlier takeover of
       that superblock and its handles differ by one round of owned
       handles (0x100 at the small geometry). None of the listed unit runs
       fails this way, but the pool test run for 16,000 host units does on
       seed 9.
   * - Map replays behind one busy line
     - Filled miss slots of the /D map engine take replay turns
       round-robin, one waiter per turn, so a steady stream of requests
       for one line no longer holds back the waiters of other lines
       (``unit_map_busy_line``; in ``rec_fail_read_sweep`` the last swap is
       now seen within 577 cycles of the fail). Such a line still keeps its
       slot and stays busy while requests join it as fast as they are
       replayed. A waiter's bound grows with the number of ready slots
       (1 + k·N turns of 4 or 5 cycles since the waiter pool got
       registered inputs, 3 or 4 before, N up to 32) and stretches while
       other fills use the waiter pool or the pipeline.
       ``unit_map_busy_line`` now measures 31 cycles against its bound of 36
       (25 before), and a turn that alternates with new requests can take 5
       cycles, so the worst case of that test's pattern is above its bound
       although no run has shown it. The choice of the
       next slot runs from the arbiter's take through the waiter counts in
       one cycle and has not been synthesized.
   * - Line eviction in the map engine /D unit bench
     - Several unit tests push a line out of the cache with four GC checks
       into its set. The ports other than host read hold at most three ways
       of a set at a time, so the fourth check takes a way only after a
       fill, and it replaces the line only if the pseudo-LRU tree points to
       it. The listed seeds reach their cases. Of seeds 1 to 25 run by hand,
       ``unit_map_two_writebacks``, ``unit_map_newest_copy`` and
       ``unit_map_axi_rewrite`` fail on seed 5, ``unit_map_axi_transient``
       on seed 8, ``unit_map_axi_fatal`` on seed 6 and ``unit_map_errors``
       on seed 23, each on its own check that the line was written back.
       Before the host read shares every one of them passed on those seeds,
       and ``unit_map_errors`` failed the same check on seeds 17 and 24
       instead, which now pass.
   * - Hazard broadcast latency
     - Retires wait in one flag per tag and broadcast one a cycle, so when
       every tag retires at once a broadcast can wait about 256 cycles.
       Completions and unblocked commands come 3 cycles later than with the
       old dependency matrix.
   * - Scrubs and the GC stream
     - Four relocation slots are kept for scrubs, so a scrub no longer
       waits for slots that hold victim units. Its live units still need
       the GC stream to take units, so a GC stream that can take no unit
       until the scrub's own block retires would still stall GC. No
       top-level test has run a scrub while every victim slot was busy.
       At the top level ``rec_scrub_map_sweep`` runs a scrub read of a
       failed block while the sweep reads the map, and
       ``rec_scrub_slots_busy`` runs a scrub beside a victim holding 70
       owned handles over its base. Both passed before the kept slots were
       added, and neither makes every slot wait for the GC stream.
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
       tables share a port list shape, as do the GC scrub and walker. The
       allocator bench of the fatal-error cases repeats the allocator
       instance and clock set-up of the main allocator bench.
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
