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
   * - Variant /C at the top level
     - The map engine ``aqf_map_nand`` is built and unit-tested, but the core
       does not attach it, and ``aqf_ftl_c``, the allocator's map stream,
       and map-block GC are not built, so /C does not run at the top level
       and has no file list. The register block's directory window is
       built but has never been simulated.
   * - Handle of a re-issued unit released under a read
     - A unit of a failed program is re-issued from its handle into a new
       program, and that program's completion releases the handle. The
       failed slot stays visible to pending lookups until the re-issue swap
       has been answered and late lookups have drained, but nothing keeps
       the new program from passing and releasing the handle before that
       when the swap is slow. A read that finds the failed slot in that time
       copies from a free handle, which can hold other data by then (wrong
       data to the host). ``small.rec_fail_read_sweep.1`` shows it: 10
       copies from free handles about 7,000 cycles after a fail whose last
       swap was answered 5,431 cycles after the fail completion. The release
       of a re-issued unit's handle must wait until its failed slot has
       left.
   * - Coverage
     - Line, branch and cover-point coverage are not collected yet.
   * - Tests of two /C write-back counterexamples
     - ``c.mapc_writeback_races.1`` reads the directory while a write-back
       program is held, and every /C test fails a read of a translation-page
       unit that completes uncorrectable or reads an erased map block. No
       /C test has yet run far enough to exercise either case, because of
       the write-back stall below.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``perf.latency_gc.1``
     - The hit-latency run with GC active on the 64-die build stops at its
       3,000,000-cycle watchdog, so the hit and miss latency with GC
       running are not measured. The test starts GC at once, so its first
       victim is a superblock written once and still all valid (V = U =
       15,360). Each GC unit then adds no credit and host placement waits
       for the whole victim, as the pacing rule allows. The walker hands
       out entries one block at a time, so all 64 relocation slots hold
       units of one die and the victim moves at about one unit per tR
       (about 39,000 cycles per die, 2.7 million for the victim). The walk
       has to interleave the dies' blocks, which needs a larger walker share
       of owned handles.
   * - Read wait at the reset hold times
     - ``small.read_wait.1`` meets the bound of 250 cycles (longest wait and
       99.99th percentile 225 cycles over 3,358 reads, no read met a fourth
       suspend) with ``SUSPEND_HOLD`` at 2,000 and ``SUSPEND_HOLD_LAST`` at
       8,000 cycles, which the test writes as firmware would. At the reset
       values (64 and 512) the longest wait is 7,835 cycles, from 22 reads
       that met an operation already suspended 4 times, and at 1,000 and
       4,000 it is 4,264 cycles. The longer holds made the run 24% longer
       for the same commands, because a die waits out the hold after every
       window. This was measured on one seed only, and the long read-wait
       run (``make read-wait``) has not finished.
   * - ``small.rec_fail_read_sweep.1``
     - Reads of the units of a failed program, one every 4 cycles from
       before the fail completion, copy from free handles in the first of
       the four fails (see the handle of a re-issued unit above), and a
       map-window access of the test in the third fail then stays busy. In
       the first two fails no read missed both the failed slot and the
       re-issued copy, which the drain of late lookups is there to prevent.
   * - /C map write-backs stall under traffic (``c.mapc_writeback_races.1``,
       ``c.mapc_dir_window.1``, ``c.mapc_reserve_floor.1``)
     - When host traffic spans more segments than the segment cache holds,
       no map program reaches NAND until a quiesce and the host commands
       stop completing. ``rw_random`` with ``+span=14336`` stops at its
       watchdog with 30 commands (no map program in 400,000 cycles) and
       passes with 10, where the only map programs are issued during the
       final quiesce. The interface asks for map programs to be padded like
       the others when the pad timer expires. The three map tests stop in
       their first traffic phase, ``c.mapc_reserve_floor.1`` was stopped by
       hand after 1,400 s of wall time without reaching its watchdog.
   * - /C GC and error tests over more than four segments
       (``c.gc_overwrite_relocating.1``, ``c.gc_episodes.1``,
       ``c.gc_reserve_floor.1``, ``c.gc_slow_reads.1``, ``c.wear_level.1``,
       ``c.read_meets_fourth_suspend.1``, ``c.read_wait.1``,
       ``c.err_program_fail_stripe.1``, ``c.err_program_fail_overwrite.1``,
       ``c.err_gc_lost.1``)
     - Run with a watchdog of 600,000 cycles and ``+map_trace``, each
       stopped at the watchdog with no map program or map read after cycle
       9,000 to 246,000, the write-back stall above. Their listed runs were
       not run to the end: the three error tests were stopped by hand after
       10 to 18 minutes of wall time, the others were not started.
   * - ``c.err_host_uncorrectable.1``
     - Right after the flush of LPNs 100 to 131 completed (cycle 2,053),
       ``MAP_*`` gave LPN 132, written by a command of LPNs 128 to 135
       accepted before the flush, the PUA 0x33, whose unit was not
       programmed. The flush rule makes that write durable at the flush's
       completion. The same test passes on /D. The cause was not found.
   * - ``c.reset_mid_traffic.1``
     - Over 8,192 LPNs (twice the segment cache) no NAND map read was seen
       before the first reset, because no write-back had reached NAND, and
       after the reset the traffic stopped until the watchdog at 4,000,000
       cycles, which matches the write-back stall above.
   * - ``c.err_mixed.2``
     - With completion and buffer backpressure, the run stops after its
       ninth round (cycle 196,053, 255 commands outstanding) and reaches
       its watchdog at 16,000,000 cycles. It was not traced, so it is not
       known whether this is the write-back stall, although its 4,000 LPNs
       fit in the segment cache.
   * - ``c.err_mixed.1``
     - After two program fails and the scrub, 30 LPNs still map into the
       retired block of superblock 28, die 0, plane 1, whose units hold
       their data, so the block was retired before its units were moved.
       The map, the spares and the valid counts agree with the model.
     - ``make wa`` (256 superblocks of 64-page blocks) and ``make
       read-wait`` have not been run to the end, so neither figure is
       measured. The last ``make wa`` run had sent its fill (458,752
       units) and two warm-up chunks by cycle 9.26 million of its 200
       million when it was stopped, on a loaded machine, before any
       comparison with the reference model. The long read-wait run needs
       about 30 million cycles, several hours at the speed the machine
       gave.
   * - Synthesis timing and storage budgets
     - ``make synth`` has been run twice on the reshaped design and the
       whole design is still not timed, because ABC's choice computation
       did not finish on ``aqf_alloc_pend`` (over 90 minutes) or on
       ``aqf_map_pipe`` (about two hours) either time. Best figures so far:
       every unit that finished has no failing setup endpoint (intake
       +562 ps, block manager +149 ps, GC +419 ps, registers +169 ps, error
       handler +155 ps, read router +290 ps, die scheduler +168 ps with
       230,677 cells and 32 macros), and the glue timed with those
       units, with the allocator, map engine and die scheduler as black
       boxes, has +193 ps (the die scheduler finished after that timing
       run). By netlist count the design has 197 macros
       (allocator 49, map engine 22, die scheduler 32, block manager 88,
       intake 6), within the budgets, and the hazard table 20,752 flops.
       No net reaches more than 64 macro pins, but 989 macro input nets of
       the block manager and 4 of the intake do not come straight from a
       flop (101 in the die scheduler), and the die scheduler's beat
       address reaches the allocator's
       store macros without a register of its own, because the die
       scheduler takes the data the cycle after its request. The map
       pipeline's cache-state bits are now written as one row a cycle,
       which halves the module's gates, but that version has not been
       through the flow. ``doc/synthesis.rst`` gives the proposed changes
       to the allocator's slot headers.
   * - Modules at the split size
     - ``aqf_blkmgr`` (626 lines of logic), ``aqf_regs`` (603) and
       ``aqf_gc`` (602) are at the house limit of about 600 lines.
       ``aqf_ftl_core`` has 909 lines, nearly all unit instances and their
       connections.
   * - CI time
     - A full ``.ci/run`` took 2,070 seconds on 8 cores (lint 20, tests
       1,570 with elab beside them, mutants 478), against the aim of ten
       minutes. The two top-level builds take 566 and 903 seconds, and the
       longest tests are ``small.gc_slow_reads.1`` (667 seconds) and
       ``perf.latency_gc.1`` (624 seconds, to its watchdog).
   * - Formal depth
     - The map-engine proof needs a depth of 22 (a waiter replayed after
       its fill is the longest request-to-result path) but checked only
       steps 0 to 17 in its 600 seconds, so it is undecided and ``make
       formal`` fails. No counterexample was found. The die-scheduler
       proof passes its bounded check at depth 30, which cannot reach a
       fifth suspend of one operation, and k-induction did not close. Both
       SVA benches pass.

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
     - The handler keeps at most four failed blocks. Fails of a fifth block
       wait, and five blocks failing with their fails interleaved can hang
       it.
   * - Re-issued GC units and the erase rule
     - A re-issued unit now counts as durable only when its new program
       passes, for host flushes and for the GC erase rule. No test covers
       the GC side, because no test fails a GC program and erases its
       victim.
   * - Pacing edges
     - The host can place 2 or 3 units beyond the window at each pacing
       wait, because the placement pulses arrive late, and that debt is
       forgiven at each collection. Above V/U of about 0.98 paced host units
       come more than 4,096 cycles apart, so the pad timer pads around each
       one.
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
   * - Allocator store and pool
     - The die scheduler's beat address reaches the unit store macros
       through the name map and the grant without a register of ours,
       because its data is due in the next cycle, so it drives the three
       macros of one channel. A channel's pool blocks if all 32 of its
       slots hold failed programs waiting for re-issue. The carry counters
       take about 9,000 flops, and re-issue reads one unit a cycle.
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
       ready depends on its write queue in the same cycle. Neither has been
       through synthesis.
   * - /C random unit test margin
     - At its fixed seed 7, ``unit_mapc_random`` returns 1,103 results
       against its floor of 1,000. Run by hand with seeds 1 to 6 it returned
       1,154, 1,009, 1,202, 1,187, 825 and 925, so two seeds fall short. The
       test's buffer port and NAND model make map load and write-back traffic
       the limit. Every result returned was correct.
   * - /C tag stage timing
     - The tag stage of ``aqf_mapc_cache`` compares the segment with 52
       waiting operations, picks a victim and drives the segment RAM address
       in one cycle. It has not been synthesized and will probably need a
       second stage.
   * - /C segment cache flops
     - The per-word dirty bits and the waiting-operation queues take about
       30,000 flops at full size.
   * - Core size
     - ``aqf_ftl_core`` is about 950 lines, nearly all instances and
       wiring between the units.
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
