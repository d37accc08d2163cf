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
       the register directory window and map-block GC are not built, so /C
       does not run at the top level and has no file list.
   * - Coverage
     - Line, branch and cover-point coverage are not collected yet.
   * - Tests of two /C write-back counterexamples
     - The /C write-back model's counterexamples of a directory change at
       program issue and of a stale translation page erased under a read
       have no directed test, because the /C top and map-block GC are not
       built.

Failing tests and missed targets
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - ``perf.latency_miss.1``: miss latency
     - A map miss costs 15 cycles beyond its AXI round trip (hit latency 11
       cycles in the same run), against the target of the hit latency plus
       one round trip and nothing else. The fill serves its first waiter on
       its way through the pipeline, and the rest goes to the miss slot, the
       tag and bank stages and the result queue, which the read data would
       have to bypass to meet the target.
   * - ``small.read_wait.1``: host-read wait at a die
     - The longest wait of a host read at its die was 8,119 cycles, against
       the bound of suspend latency plus one tR (250 cycles at the test's
       timing), and the 99.99th percentile is the same figure over 3,383
       reads. 33 reads met an operation already suspended 4 times, and the
       longest of them is that same wait, which the four-suspend cap
       allows. In debug runs with a per-read split, every other read waited
       at most 222 cycles.
   * - ``perf.latency_gc.1``
     - The hit-latency run with GC active on the 64-die build does not
       finish within its 3,000,000-cycle budget, so the figure with GC is
       not measured. The test keeps GC collecting nearly all-valid victims.
       In a small-geometry copy of it, queued 32-unit host writes took all
       4,096 buffer handles and NAND activity stopped, because GC's owned
       handles came from the same pool, and with 16,384 handles about one
       write completed per 9,000 cycles, too slow for the run's 200 read
       pairs. The interface now asks the buffer manager for an owned pool
       that host writes cannot take, and GC counts its handles against
       shares of it, but the run has not been repeated since.
   * - ``small.err_mixed.1`` and ``small.err_mixed.2``
     - With every error kind mixed under traffic, ``GC_LOST_UNITS`` reads one
       or two more lost GC units than the model predicts. The cause has not
       been found. The other error tests pass.
   * - Write amplification and long read-wait runs
     - ``make wa`` (256 superblocks of 64-page blocks) and ``make
       read-wait`` have not been run to the end, so neither figure is
       measured. The write-amplification test now takes its prediction from
       the greedy model alone and judges steady state from the model's
       figure over successive chunks, but its build did not finish in the
       time available. The generated testbench file of the top takes over
       an hour to compile on a loaded machine.
   * - Synthesis timing
     - ``make synth`` maps each unit alone at full size and times the whole
       /D design as one netlist at the slow corner and 3.0 ns. Worst slack
       is -29,971 ps with 59,191 failing endpoints, all through nets to 66
       or more macro pins before placement: the allocator's pending-table
       sweep and write address to 1,024 register files (-29,971 ps), the
       allocator's handle-table write enable to 256 macros (-8,527 ps), and
       the intake's handle pairing (-437 ps). The allocator's 1,312 macros
       are not a practical floorplan and need a banked one-port layout of
       fewer, deeper macros with a registered address per bank. The unit
       netlists were taken from the RTL before the last changes to the
       allocator, die scheduler, GC, map engine and error handler.
   * - Formal depth
     - The map-engine proof is bounded to depth 27 at 2 sets and 4 miss
       slots and the die-scheduler proof to depth 30. The read-issue bound
       of the die scheduler holds in simulation only. The die-scheduler
       proof passed again after the channel change. The map proof has not
       been rerun to its depth since the miss-path change: one run on a
       loaded machine reached step 19 of 27 in its 600 seconds, so it is
       undecided. Its SVA bench passes.

Known weaknesses
----------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Program fail after the summary program was placed
     - The block is retired without a scrub and a summary-lost record is
       logged. Its live units on earlier word lines stay mapped to the
       retired block, so a later GC erase of that superblock is refused.
   * - Second program fail on one block
     - Fail events are handled in order. A second fail of the block being
       handled, queued behind a fail of another block, leaves the handler
       waiting.
   * - Durability of re-issued units
     - A failed program counts as durable (for the GC erase rule and for a
       flush) once its units are re-issued, before the new programs pass.
   * - Pacing edges
     - The host can place 2 or 3 units beyond the window at each pacing
       wait, because the placement pulses arrive late, and that debt is
       forgiven at each collection. Above V/U of about 0.98 paced host units
       come more than 4,096 cycles apart, so the pad timer pads around each
       one. If GC runs but never gets a victim, the host waits with a
       negative balance until GC stops.
   * - Program slot after a read
     - A channel holds programs back while one of its dies has a host read
       queued, except for 16 cycles after each read grant. This assumes a
       program's data transfer is shorter than tR, as at the test timing.
   * - Failed slot and a late lookup
     - A read whose pending-program lookup arrives just after a failed
       program's slot is freed can miss both the slot and the re-issued
       copy's map entry for a few cycles.
   * - GC while quiesced
     - GC takes no new victim while the block is quiesced, so no collection
       runs between a quiesce and the next host command.
   * - AXI error responses
     - A read or write response other than OKAY is not reported.
   * - Map engine sizes
     - One map set is not supported (the set index is still one bit wide).
       The waiter pool is sized to cover every operation that can be in
       flight (7 ports of 16, against 128 waiters) and the engine does not
       check for room itself.
   * - Module size
     - ``aqf_alloc_pend``, ``aqf_alloc_place``, ``aqf_intake`` and
       ``aqf_map_pipe`` are over about 600 lines of logic and should be
       split.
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
   * - Hazard table area
     - The dependency rows are 65,536 flops at every geometry, because
       there are always 256 tags.
   * - Scrubs and the GC stream
     - A scrub now runs beside the victim and takes free slots ahead of it,
       but has no slots of its own. If every slot holds a victim unit that
       waits for the GC stream while the GC stream waits for the scrub, GC
       still stalls. The unit test covers a scrub during a victim, not this
       case, and no top-level test has been run with the change.
   * - Map sweep length
     - A victim with a unit whose summary and spare are both unreadable gets
       a sweep of the whole map before its erase, about 1.9G lookups (at
       least 5.6 seconds) at /D full size, however few units it looks for.
   * - Verilator and generate loops
     - Verilator 5.052 mixes up the sampled values of ``$stable`` and
       ``|=>`` between iterations of a generate loop, so the flash port hold
       checks register their offer by hand, and two handshake assertions
       on generated ports were removed from the RTL (the FIFOs behind them
       still check the same outputs).
