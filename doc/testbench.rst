Top-level testbench
===================

The top-level testbench puts ``aqf_ftl_d`` among behavioral models of the
devices around it: a host driver, a buffer manager, one NAND sequencer with
its dies per flash channel, an AXI4 DRAM slave and an APB driver. It is plain
SystemVerilog (modules, classes, queues and tasks) and runs in Verilator
with assertions on. Everything it knows about the block comes from the
interface specification, except one probe described at the end.

Tests are tasks in ``dv/tests`` that run inside ``tb_top``. They drive
traffic through the host driver, watch the block through observers and the
model back doors, and predict results with the reference model in
``dv/ref``.

Harness
-------

``tb_top`` owns the 3.0 ns clock, the block's reset, a cycle counter and a
watchdog. It reads these plusargs:

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Default
     - Use
   * - ``+test=NAME``
     - none
     - Test to run, passed to ``run_test(NAME)`` from ``dv/tests/dispatch.svh``
   * - ``+seed=N``
     - 1
     - Seeds the one generator behind every ``$urandom`` call
   * - ``+max_cycles=N``
     - 2,000,000
     - Watchdog. Past N cycles the test fails with ``TEST FAILED``
   * - ``+handles=N``
     - 4,096
     - Buffer handles in the buffer manager, write and owned pools together
   * - ``+owned_handles=N``
     - see below
     - Handles of the owned pool, at most half of ``+handles``
   * - ``+owned_stale``
     - off
     - Offer every owned handle holding random words, as a recycled buffer
       would, rather than the handle's token pattern
   * - ``+tr=``, ``+tprog=``, ``+tbers=``, ``+tsusp=``, ``+txfer=``
     - 200, 1,500, 4,000, 50, 2
     - NAND timing in cycles: tR, tPROG, tBERS, suspend latency, and
       channel transfer time per unit beat
   * - ``+host_idle=P``, ``+cpl_stall=P``, ``+buf_stall=P``,
       ``+fcmd_stall=P``, ``+axi_stall=P``
     - 0, 0, 0, 0, 0
     - Percent of cycles with an idle gap on the host command port, or with
       ready low on the completion, buffer command, flash command and AXI
       request ports
   * - ``+quiet``
     - off
     - Drops the per-operation info lines of the models
   * - ``+progress=N``
     - off
     - In the GC tests, prints the cycle, the host commands accepted and
       completed, the erases and the program units every N cycles. The long
       runs (``make wa`` and ``make read-wait``) set it to 1,000,000

The test list is included in ``tb_top`` as ``dv/tests/tests.svh``, which
collects the files holding ``task automatic test_<name>();``, and
``dv/tests/dispatch.svh`` defines ``task automatic run_test(string name)``.
Both are compiled inside the module, so a test reaches the names below
directly (``host.send(cmd)``, ``bring_up(1)``). The reference model package
``dv/ref/aqf_ref_pkg.sv`` is compiled ahead of ``tb_top`` and includes the
model and the invariant checks. The greedy write-amplification model
(``dv/ref/aqf_ref_greedy.sv``) is a class of its own, included by the GC
tests and by the model's self-test.

When ``run_test`` returns, ``tb_top`` prints the error count and then
``TEST PASSED`` as its last line if no error was counted anywhere (models,
assertions and checks), and ``TEST FAILED`` otherwise.

.. list-table::
   :header-rows: 1

   * - Name in ``tb_top``
     - Use
   * - ``clk``, ``rst_n``
     - Clock and the block's reset
   * - ``cycle``
     - Cycles since time 0 (``longint``, ``aqf_tb_pkg::cycle``)
   * - ``errors``
     - Errors counted so far, from every source
   * - ``error(string msg)``
     - Prints ``ERROR: msg`` with the cycle and counts it
   * - ``add_observer(aqf_observer o)``
     - Adds an observer. All observers are called in the order added
   * - ``wait_cycles(int n)``
     - Waits n clock edges
   * - ``bring_up(bit erase)``
     - Waits for ``STATUS.READY``, fills the map region (``MAP_BASE`` 0)
       with 0xFFFFFFFF through the DRAM back door, sets ``PAD_HANDLE`` to a
       handle reserved in the buffer manager, runs ``CMD.FORMAT`` (with
       ``CMD.ERASE`` if asked) until ``FORMAT_BUSY`` clears, and sets
       ``CTRL.ENABLE``
   * - ``quiesce()``
     - Waits until every sent host command has completed, sets
       ``CMD.QUIESCE`` and polls ``STATUS.QUIESCED``
   * - ``reset_dut(int cycles)``
     - Asserts ``rst_ni`` for that many cycles at any time. The host
       driver, buffer manager and DRAM slave drop their in-flight state, and
       observers get ``on_reset``. The NAND models keep running
   * - ``aqf_tb_pkg::offer_in_reset``
     - While set, the host driver, buffer manager and DRAM slave hold valid
       high on every stream they send to the block and ready high on every
       stream they take from it, for as long as the block is in reset. It
       is 0 unless a test sets it
   * - ``dut``, ``host``, ``apb``, ``buffer``, ``dram``, ``probes``
     - Instances of the block and the models

Observers
---------

``aqf_tb_pkg`` holds ``virtual class aqf_observer``. Every method is an
empty virtual function, so a test overrides only what it needs. Times are
``cycle`` values.

.. list-table::
   :header-rows: 1

   * - Method
     - Called when
   * - ``on_accept(host_cmd_t cmd, longint cycle)``
     - A host command handshake
   * - ``on_complete(host_cpl_t cpl, longint cycle)``
     - A host completion handshake
   * - ``on_read_data(host_dest_t dest, longint token, bit is_zero,
       bit from_flash, logic [47:0] spare_seq, logic [31:0] spare_lpn,
       longint cycle)``
     - Data reaches a host read unit: a buffer copy (the handle's token,
       spare fields 0), a zero fill (token 0, ``is_zero`` 1) when its
       response is sent, or a flash read to the host (the unit's token and
       spare) when its completion is sent
   * - ``on_handle_release(int handle)``
     - A release command reaches the buffer manager
   * - ``on_reset(longint cycle)``
     - ``reset_dut`` asserts the block's reset

Host driver (``host``)
----------------------

.. list-table::
   :header-rows: 1

   * - Name
     - Use
   * - ``alloc_tag(output tag_t tag)``
     - Task giving a random free tag, blocking until one is free. A tag is
       freed by its completion
   * - ``send(host_cmd_t cmd)``
     - Task that queues a command and returns. For a write that the block
       will not abort, it first takes ``length`` handles from the buffer
       manager (blocking while the pool is empty), gives each a new token and
       queues them for ``buf_whandle`` in command order
   * - ``last_tokens[]``
     - Tokens of the units of the last write sent, unit 0 first. Read it
       right after ``send`` returns, before any delay
   * - ``next_token()``
     - A new unique non-zero 64-bit token
   * - ``outstanding()``
     - Commands sent and not yet completed
   * - ``wait_done()``
     - Waits until ``outstanding()`` is 0
   * - ``idle_percent``, ``cpl_stall_percent``
     - Idle gaps between commands and completion backpressure, from the
       plusargs and writable by a test

A command is driven when it reaches the head of the queue, so acceptance
order is ``send`` order. A write's handles are offered only after its
command handshake. A completion for a tag not in flight is an error.

Buffer manager (``buffer``)
---------------------------

The buffer manager owns handles 0 to ``+handles`` - 1 in two pools. The
top ``+owned_handles`` form the owned pool, which it offers on ``buf_alloc``
whenever that pool is not empty, and the rest form the write pool, from
which the host driver takes its write handles. Host writes therefore can
hold every write handle without taking an owned one. A released handle goes
back to the pool it came from, and each pool hands out the handle freed
longest ago, so a stale use finds the handle free.

Until the interface specification gives the size of the owned pool, the
default is computed from the geometry: two superblocks' summaries for each
stream (``Streams x 2 x BlocksPerSuperblock x SummaryHandles``), the 64
relocation slots with a GC program filling and two queued on every die
(``64 + (2 x Dies + 1) x UnitsPerProgram``), and 6 for the walker's summary
and spare reads. That is 334 handles at the small build and 12,406 at /D
full size. It executes buffer
commands in order as they are accepted and sends the copy, zero and read
responses in order, each after a random delay of 2 to 20 cycles.

Each handle holds a 64-bit token and, once written, a byte image of its
4 KiB (128 words of 32 bytes). A word never written reads as the token
repeated. A flash read into a handle copies the unit's token and image.

.. list-table::
   :header-rows: 1

   * - Name
     - Use
   * - ``reserve_pad()``
     - Takes a handle from the pool for ``PAD_HANDLE`` (token 0)
   * - ``token_of(int handle)``
     - Token of a handle
   * - ``read_word(int handle, int word)``
     - 256-bit word of a handle's image
   * - ``check_all_released()``
     - Reports every write handle still held as an error, and returns
       their number. Call it after a quiesce. Owned handles are only
       counted, because the block may keep a stock of them, but every
       owned handle must be free, offered or held, and no handle may sit in
       the other pool's free list
   * - ``releases``, ``copies``, ``zeros``
     - Counts of executed commands
   * - ``stall_percent``
     - ``buf_cmd_ready_i`` backpressure

These are errors: a release of a free handle or of the pad handle, a copy,
read or flash program from a free handle, and a buffer write to a handle
that is not owned. A handle released twice is caught as a release of a free
handle.

NAND channels (``g_channel[c].sequencer``) and the flash array
--------------------------------------------------------------

One ``aqf_nand_channel`` per channel takes command beats, checks their
framing and runs each die's operations. The unit contents of every channel
sit in one object, ``aqf_tb_pkg::flash`` (class ``aqf_flash_array``), so a
test uses global die numbers (die ``d`` is on channel ``d mod Channels``)
and never needs the channel instance.

Timing is in cycles. A program waits for the channel bus for ``txfer`` per
unit beat and then takes ``tprog``. A read takes ``tr`` and then ``txfer`` on
the bus. An erase takes ``tbers``. A suspend freezes the operation at once
and is acknowledged (status suspended) after ``tsusp``. A resume is
acknowledged (status resumed) after 2 cycles and the operation continues
with the time it had left. A resume that arrives while a read runs on the
suspended die takes effect when that read ends. Each completion waits a random 0 to 8 cycles in
the channel's completion queue. A die is busy from the header of its
operation until its completion handshake.

.. list-table::
   :header-rows: 1

   * - ``flash`` member
     - Use
   * - ``get_unit(die, plane, block, page, unit, output programmed,
       output longint token, output logic [31:0] lpn, output logic [47:0] seq)``
     - Unit contents. Returns 1 if the unit was ever written since its last
       erase (``programmed`` is 0 for a unit of a failed plane)
   * - ``erase_count_seen(block)``
     - Largest number of erases of block ``block`` seen on any die and plane
   * - ``erase_count(die, plane, block)``
     - Erases of one block
   * - ``next_page(die, plane, block)``
     - Next page the model expects in that block
   * - ``log[$]``
     - One ``aqf_flash_op`` per read, program or erase: die, op, cmd_id,
       planes, block, page, unit, ``to_host``, destination, ``issue_cycle``
       (header), ``complete_cycle`` (completion handshake), status,
       ``die_busy`` and ``die_suspended`` at issue, and the number of
       suspends it took. A test may set ``hold_end`` on a record while the
       operation runs, which keeps it from ending its array time until the
       bit is cleared
   * - ``set_timing(tr, tprog, tbers, tsusp, txfer)``
     - Changes the timing for operations started later
   * - ``inject_program_fail(die, block, page, planes)``
     - Fails the next program of that word line on those planes
   * - ``inject_erase_fail(die, block, planes)``
     - Fails the next erase of that block on those planes
   * - ``inject_uncorrectable(die, plane, block, page, unit)``
     - Every read of that unit is uncorrectable until it is erased
   * - ``program_fail_ppm``, ``erase_fail_ppm``, ``read_fail_ppm``
     - Random fail rates in parts per million. A random program or erase
       fail hits one plane of the operation
   * - ``stall_percent``
     - ``fcmd_ready_i`` backpressure

A /C test can fail a map program the same way. A record of ``log[$]``
whose beats carry a spare LPN with bit 31 set (``mapc_page_of_spare``) and
that is not ``finished`` is a write-back program of the map stream, and
``inject_program_fail(op.die, op.block, op.page, planes)`` fails it when it
ends. A summary program of a map block is the record at
``SummaryPage`` of a die and block that the map monitor has seen holding
map units (``mapc_was_map_block[block * Dies + die]``). With
``MAP_FOOTPRINT`` set low (for example 1) map-block GC runs all the time,
and a map program issued while a map victim is collected carries the pages
it loaded dirty. ``hold_end`` can keep such a program running until the
case is set up. The map monitor takes a failed map program's pages on the
failed planes as not written, so the directory must keep their last passed
location.

A program stores, for each unit, the token of its handle at the header (0
for the pad handle), its spare LPN and sequence number, and the image of an
owned handle. A read completion carries the unit's spare. A read to the host
calls ``on_read_data`` with the token and spare when the completion is sent.
Failed planes of a program leave their units unprogrammed. The error tests
use ``hold_end`` to time a program's completion against their own traffic,
for example to keep a failing program running until the next program of its
stream has been placed, and its status is still decided when it ends. A read of an
unprogrammed unit completes uncorrectable and is logged, not counted as an
error.

These are errors: a beat out of framing or with a wrong count, a program not
at a word line start or the summary page, a program of a page below the
block's next page, a program or erase to a busy die or to a die with a
suspended operation, a read to a busy die that is not suspended, a suspend of
an idle die or of an operation already suspended 4 times, a resume of an
operation that is not suspended, and any beat while ``flash_halt_o`` is
high.

A suspend can cross the completion of the operation it names: the block
offers the suspend while the completion is still on its way, and the channel
takes the suspend only after the completion handshake. Such a suspend is
dropped and logged, not counted as an error, when the completion is still in
the channel's queue or was taken after the suspend beat was first offered.
Its only answer is the operation's own completion. The channel also checks
on its own that an offered beat holds until it is taken.

While ``flash_halt_o`` is high each channel drops a partly received command,
resumes its suspended operations without an acknowledgment and lets them
finish. ``fch_idle_o`` is high when no operation is running or suspended and
the completion queue is empty. The models are never reset.

AXI DRAM slave (``dram``)
-------------------------

The slave holds a sparse memory of 32-bit words. Each transaction gets a
random latency of 60 to 300 cycles from its request handshake, and responses
of different IDs come back in any order once due, with one ID kept in order.
A write takes effect when its B response is sent, so two writes to one line
with different IDs could land in either order. ``awready``, ``wready`` and
``arready`` are low on ``+axi_stall`` percent of cycles, and a due response
waits a random 0 to 3 cycles.

.. list-table::
   :header-rows: 1

   * - Name
     - Use
   * - ``read_word(addr)``, ``write_word(addr, data)``
     - Back door, byte address, 32-bit word
   * - ``fill(base, count, value)``
     - Sets ``count`` words from byte address ``base``
   * - ``read_rtt[$]``, ``write_rtt[$]``
     - Round trips in cycles, request handshake to R or B handshake
   * - ``reads``, ``writes``
     - Transaction counts
   * - ``fail_line(write, addr, count)``
     - The next ``count`` R (or B) responses of that line are errors, every
       one of them for a negative count. The code is ``error_resp``, or
       SLVERR or DECERR at random while that is 0
   * - ``hold_writes(addr, hold)``
     - While set, the B response of a write to that line is not sent, and
       writes behind it on the same ID wait as well
   * - ``read_error_percent``, ``write_error_percent``, ``error_budget``
     - Random error picks (``+axi_rerr_pct``, ``+axi_werr_pct``,
       ``+axi_err_limit``). A pick fails ``error_repeat`` responses of the
       line in a row (``+axi_err_repeat``), or 1 to ``error_repeat_max``
       when that is set, and never takes a line's run of error responses
       past ``error_run_cap`` when that is set
   * - ``injected[$]``
     - Every error response sent: direction, address, code and cycle
   * - ``keep_log``, ``write_sent[$]``, ``write_log[$]``, ``read_log[$]``
     - While ``keep_log`` is set, every write as its data is taken, every
       answered write and every answered read, with address, data,
       response code and the cycles of the request and the answer

A write answered with an error does not land, and a read answered with an
error returns lines of entry 0x00000005, which a block that used them would
map to a real PUA. These are errors: two writes to one 32-byte line
outstanding together, a read of a line with a write outstanding or whose
last write was answered with an error and not yet rewritten with OKAY, and
a request other than one 256-bit beat (``axlen`` 0, ``axsize`` 5, INCR,
``wstrb`` all ones) at a 32-byte aligned address.

APB driver (``apb``)
--------------------

``apb_write(addr, data)`` and ``apb_read(addr, output data, output slverr)``
run one APB4 transfer each (setup, then access until ``pready``), one at a
time. ``last_slverr`` holds the ``pslverr`` of the last write. Register
offsets are named in ``aqf_tb_pkg`` (``RegStatus``, ``RegCtrl`` and so on).

Builds and test lists
---------------------

``dv/tb/top.mk`` builds two simulators in ``build/tb``: the small build with
the small test geometry, and the perf build with 16 channels of 4 dies,
4 planes, 16 pages per block and 64 superblocks. ``dv/tests/tests.mk``
defines the tests as two lists, ``TOP_TESTS_SMALL`` and ``TOP_TESTS_PERF``,
whose entries are ``NAME:SEED:PLUSARGS`` with the plusargs joined by commas
(``smoke:1:+max_cycles=200000,+tr=300``). Each entry runs as
``Vtb_top +test=NAME +seed=SEED PLUSARGS`` and leaves its verdict under
``small.NAME.SEED`` or ``perf.NAME.SEED``, the names used in the known
failures list. ``make test-top`` runs both lists.

In ``make test`` every top-level test is a make target of its own
(``run-small.smoke.1``), so ``make -j`` draws the two top-level builds and
their tests from one pool of job slots. The runs named in ``TB_LONG_RUNS``
in ``dv/tb/top.mk`` are listed first, longest first, because the test stage
cannot end before its longest test does. Every top-level run waits for both
top-level builds. Make resumes its scan of the run list where it last
stopped, so when the runs of the small build started first, the longest
perf runs were left until last. The unit builds and tests and the model self-tests run at
the same time in a second make with three job slots of its own
(``UNIT_JOBS``) at nice 10. They take the cores that the top-level work
leaves idle, above all while the two top-level builds are in their longest
files, and they never hold a job slot that a long run waits for. When the
unit make ends it leaves ``build/results/units.done``, and ``.ci/run``
then starts the planted faults at nice 15 beside the rest of the test
stage. A failed top-level build leaves the tests of that build without a
verdict, and the summary reports each of them. A test missing from
``TB_LONG_RUNS`` still runs, only later, and a new list that ``top.mk``
does not yet name in ``TB_SMALL_RUNS`` or ``TB_PERF_RUNS`` runs through its
group target as before. The group targets
(``make test-top-gc`` and so on) still run one list by hand, ``TEST_JOBS``
tests at a time (1 unless set).

Verdicts and known failures
---------------------------

``dv/bin/run_test`` passes a test when its simulator exits with 0, prints
``TEST PASSED`` and prints no failure message. A failure message is a line
that starts with ``ERROR:`` (the testbench's own checks), or a line with
``%Error``, ``%Fatal`` or a failed assertion. ``dv/bin/summarize`` then
counts the verdicts of every test in ``ALL_TESTS`` against
``dv/known_failures.txt``. Each line of that list names one failing test, the
signature of its failure and the reason, separated by `` | ``:

.. code-block:: text

   small.err_pool_full.1 | watchdog: test err_pool_full still running after [0-9]+ cycles | program issue stops ...

The signature is an extended regular expression (``grep -E``) matched
against the failure messages of the test's log. A listed test fails in the
known way only when its log has a failure message and every failure message
matches the signature, so a second fault in the same test, a data miscompare
for example, still fails the run.

.. list-table::
   :header-rows: 1

   * - Case
     - Summary line
     - Fails ``make test``
   * - Listed test fails with its signature only
     - ``known failure: NAME``
     - No
   * - Listed test passes
     - ``listed but passed: NAME``
     - No
   * - Listed test fails with any other message, or with none
     - ``unexpected failure: NAME (listed, ...)`` and the first three
       messages that do not match
     - Yes
   * - Test not listed fails
     - ``unexpected failure: NAME``
     - Yes
   * - Test has no verdict (build or run failed)
     - ``no verdict: NAME``
     - Yes
   * - Listed test is not in the run
     - ``known failure not in the run: NAME``
     - Yes
   * - List line without three fields, or with a signature that is not
       a valid pattern
     - ``known-failures list line N ...``
     - Yes

The last line of the summary counts the tests passed, failed, unexpected and
listed but passed. A listed test that passes is taken off the list, after it
has also passed on more seeds where its result depends on timing (the read
wait test, for example).

``run_test`` writes each test's wall time and CPU time next to its verdict
(``NAME.seconds`` and ``NAME.cpu``) and prints the simulated cycles per CPU
second of a top-level test, and every simulator build adds a line with its
wall and CPU time to ``build/results/builds.txt``. ``.ci/run`` prints
these, with the time of each stage, the 20 longest tests, the total and
the CPU time of the whole run. The machine is often shared, so the CPU
times are the figures to compare between runs.

Every build compiles Verilator's run-time library (``verilated.cpp`` and
its companions) with the same flags, about 16 s of CPU time for a unit
build and 25 s for a top-level build. ``dv/bin/objcache`` is given to each
build as Verilator's ``OBJCACHE``, and it keeps those objects in
``build/objcache``, keyed by the compile command, the compiler version and
the sources, so that only the first build of a run compiles them. The
planted-fault copies use the cache of the tree they were copied from. The
generated model files are always compiled.

Build time
----------

Every task of ``tb_top``, the tests among them, is compiled as a C++
function of its own (``dv/tb/tb_top.vlt``). Verilator inlines tasks by
default, and with the tests included in ``tb_top`` it made the whole test
suite one coroutine in the initial block: a single file
(``Vtb_top_tb_top__0.cpp``) of 17 MB with one function, which gcc compiles
for far longer than the rest of the model together. Separate functions also
stop the helper tasks (``bring_up``, ``quiesce`` and so on) from being
copied into every test, so the C++ shrinks from 31 MB to 13 MB and the
largest file is 1.8 MB. The test bodies are unchanged.

A task that is not inlined reads and writes the module's variables, which
Verilator reports as IMPURE, and that warning is turned off in the same
file. The tasks run only in processes started by the initial block. The
register tests and ``smoke`` were run on this build and pass. No inlined build of the same sources
was completed to compare cycle counts with, so that comparison is still
open. Note that in Verilator 5.052 the ``inline`` command with ``-task`` is
the one that keeps a task out of line, and ``no_inline -task`` is refused.

``TB_JOBS`` sets the compiler jobs of the top-level builds (``SIM_JOBS``
unless set, the number of cores in ``.ci/run``), and as many compile units
(``--output-groups``). Verilator 5.052 otherwise takes the number of
compile units from the first ``-j`` on its command line, the two of
``VSIM``, and the perf build was compiled as two files of 13 MB of
per-cycle code, each taking about half of the build's 1,173 s of CPU time
in a single compiler.

The per-cycle functions are split at 3,000 statements
(``--output-split-cfuncs``). At 20,000 they were single functions of up to
1.6 MB, and gcc at ``-O2`` spends far longer on a megabyte of such a
function than on smaller ones: one 1.6 MB function of the perf build took
71 s of CPU time at ``-O2`` and 43 s at ``-O1``. The table gives the small
build's model compile time (without Verilator's run-time library) on the
same loaded machine. The first build also had one compile unit a file
rather than eight, which adds the start-up cost of each unit (about 5 s of
CPU time on that machine), so part of the difference is the grouping.

.. list-table::
   :header-rows: 1

   * - Small build
     - Model compile CPU time
     - Largest unit
     - ``small.rw_random.1``, 342,538 cycles
   * - Split at 20,000, 83 units
     - 719 s
     - 145 s
     - 21.2 s CPU
   * - Split at 3,000, eight units and the large files alone
     - 440 s
     - 54 s
     - 20.0 s CPU

Smaller files do not help on their own. With ``--output-split 3000`` as
well and no grouping, 25 files of 0.1 MB took 106 s of CPU time a megabyte
against 60 s for the 20,000 split, because each compile unit loads the
precompiled header and Verilator's headers again. On the /C map bench,
``--output-split-cfuncs 2000`` left its one function of 82,000 lines whole
and the build took the same CPU time.

The per-cycle C++ of the top-level builds (Verilator's fast files) is
compiled at ``-O2``, and the rest at Verilator's defaults. On the small
build ``-O2`` took 504 s of compile CPU time against 370 s at ``-Os``, and
``small.rw_random.1`` then ran the same 342,538 cycles in 26.9 s of CPU time
against 36.9 s. The unit benches stay at ``-Os``. Their tests run for
seconds, and on the GC bench the lower levels saved little of the C++
build (50 s at ``-Os``, 53 s at ``-O1``, 43 s at ``-O0``), while ``-O0``
ran its tests five times slower. The allocator bench gave the same picture: 60 s
of build CPU time at ``-Os`` and 51 s at ``-O0``, and its three tests
then took 6.4 s of CPU time against 0.7 s.

The figures below were taken on the 8-core development machine while other
builds kept its load average between 17 and 24, so the wall times are long
and vary. CPU time is the steadier figure.

.. list-table::
   :header-rows: 1

   * - Small build, 2 compiler jobs
     - Wall time
     - CPU time
   * - Tasks inlined, ``-Os`` (before)
     - not finished: stopped after 59 min
     - over 24 min in the one 17 MB file alone
   * - Tasks as functions, ``-Os`` (now), two builds
     - 9 min 33 s and 12 min 6 s
     - 5 min 50 s and 6 min 0 s

Every simulation build keeps loops of more than four passes as loops in the
C++ (``--unroll-count 4`` in ``VSIM``). Verilator unrolls loops of up to 64
passes by default, and the unit benches' loops over blocks and entries then
gave C++ files of several megabytes. The table gives the C++ of each build
and the two builds that were timed, on the same loaded machine.

.. list-table::
   :header-rows: 1

   * - Build
     - C++ unrolled
     - C++ with ``--unroll-count 4``
     - CPU time of the build
   * - GC bench
     - 15.7 MB
     - 1.1 MB
     - 360 s before, 63 s after
   * - Small top-level build
     - 14.7 MB
     - 12.6 MB
     - 425 s before, 370 s after
   * - Map bench
     - 5.0 MB
     - 2.9 MB
     - not timed
   * - Block manager bench
     - 4.7 MB
     - 2.4 MB
     - not timed
   * - Min-tree bench
     - 2.9 MB
     - 1.0 MB
     - not timed

The GC unit tests, ``unit_gc_directed`` and ``unit_gc_random``, run in about the
same time on both builds. ``small.rw_random.1`` ran the same 342,538 cycles with
the same counts on both small builds, in 35.0 s and 35.3 s of CPU time. Note
that a seeded test can still take another path after a change of the build
options: ``unit_gc_random`` (seed 7) erased 14 victims on both GC builds but
met 444 failed swaps instead of 486. We have not found which random draw
moved.

Simulation is now the larger share of the test time. On the same loaded
machine, running two tests at once, the small build ran these tests:

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles
     - Wall time
   * - ``small.regs_rw.1``
     - 154,013
     - 52 s
   * - ``small.smoke.1``
     - 136,165
     - 103 s
   * - ``small.regs_indirect.1``
     - 274,095
     - 124 s
   * - ``small.regs_reset.1``
     - 481,705
     - 326 s

That is 1,300 to 3,000 cycles a second. Run again later, when the load
average had fallen to about 10, ``small.smoke.1`` took 15 s, about 9,000
cycles a second, so the load accounts for much of these times. A test of
several million cycles still runs for minutes, and each test list runs
several tests at once in CI.
The speed of the inlined ``-Os`` build was not measured, because that build
never finished. We expect no change: the tasks run once per command or
register poll, while the time of each cycle goes to the block and the
models, which compile as before. A build at ``-O0`` was not kept, because
it was started but not finished on the loaded machine either, so its
slowdown was not measured.

The /C build
------------

Built with ``+define+AQF_VARIANT_C``, ``tb_top`` instantiates ``aqf_ftl_c``
instead of ``aqf_ftl_d``. Its ports are those of ``aqf_ftl_d`` without the
AXI master, so there is no DRAM slave, the AXI nets of ``tb_top`` are tied
idle for the port checks, ``+axi_stall`` is ignored and ``bring_up`` skips
the DRAM fill and the ``MAP_BASE`` writes. ``+map_footprint=N`` makes
``bring_up`` write ``MAP_FOOTPRINT``, which otherwise keeps its reset
value of 0. ``+map_trace`` prints each map program, its end and each read
of a translation-page unit, as the map monitor of the /C tests sees them.
Every other model, the observers and the reference model are the same as
in /D.

``dv/tests/tests_c.mk`` builds ``build/tb/top_c`` from ``rtl/aqf_ftl_c.f``
at the small geometry with a segment cache of 2 sets of 2 ways
(``AQF_SEGMENT_SETS`` and ``AQF_SEGMENT_WAYS``). That is 4 segments of
1,024 entries against 10,240 LPNs, or 10 segments in 3 translation pages
(the last one half used), so the LPN space is 2.5 times the cache and
ordinary traffic misses, evicts and writes back. This geometry was fixed
before any /C figure was taken. Its tests are named ``c.NAME.SEED`` and run
with ``make test-top-c``, or ``make test-top-c-map`` for the map tests
alone.

``dv/tests/tests_rules.mk`` adds a second /C build for the format test,
``build/tb/top_c_format``, with 2 channels of 4 dies, 4 planes, 1,024 pages
per block, 256 superblocks and the same segment cache. Its directory has
7,168 translation pages against 256 superblocks, so a format that reports
done before its directory is cleared is seen by the commands sent right
after ``CMD.FORMAT`` reads 0. In the small /C build the four pages are
cleared before the first command arrives. The run is named
``c_format.format_then_serve.1`` and is started with
``make test-top-c-format``.

The tests that need the AXI port or the DRAM model are left out of the /C
build (``axi_latency``, ``latency_gc``, the perf measurements, the edge
tests), and so are the register and recovery tests, which read the map
through the DRAM back door or are not yet on the /C list.

In /C the map has no back door. ``check_invariants`` reads the directory
through the ``DIR_*`` window after the quiesce (``read_directory``, one
``dir_access`` per translation page) and then takes the entry of LPN ``n``
from the NAND array: translation page ``n / 4096`` is at the PUA in its
directory entry, unit ``(n / 1024) mod 4`` of that NAND page holds its
segment, and the entry is bits ``32 (n mod 8)`` up of 32-byte word
``(n mod 1024) / 8`` of the unit's stored image (``tb_map_entry``). A
missing image word is an error. The same function reads the DRAM back door
in /D, so the tests that walk the map use it in both builds.

The buffer manager's default owned pool adds, in /C only, the three map
shares of the interface specification (segment loads, write-backs with the
map programs filling and queued, and the engine's stock), 238 handles at
the /C build, for 588 in all.

Port assertions
---------------

``aqf_port_checks`` is instantiated in ``tb_top`` on every stream of the
block, in both directions. On each one a raised valid holds with stable data
until ready, and after reset no valid or ready is X. On each flash channel a
header is followed by exactly ``count`` unit beats and no beat is sent while
``flash_halt_o`` is high. On APB, ``pready`` is low in reset and up to the
third rising edge after reset ends, and from then on a transfer completes in
its first access cycle. An assertion that fails counts an error. The properties are sampled on the
falling clock edge, where every port has settled, because Verilator sampled
some model outputs after their rising-edge update and reported false
failures. Note that
Verilator simulates two states, so the X checks only act in a four-state
simulator.

Model self-tests
----------------

``make tb-selftest`` runs two benches without the block.
``tb_nand_selftest`` drives one channel directly and checks erase, program
and read timing to the cycle, the one-shot unit layout, spare contents,
suspend and resume with a read on the suspended die, injected program,
erase and read faults, a read into an owned handle, and the halt drain. It
also provokes each protocol error once and checks that the model counts it.
``tb_axi_selftest`` checks the back door, round trips within 60 to 300
cycles, reordering across IDs with one ID kept in order, and the errors for
two writes to one line and a read over an outstanding write.

Intake latency probe
--------------------

``aqf_probes`` is the only place where the testbench looks inside the block.
It records a host read unit's enqueue at the die scheduler, the handshake
``dut.u_core.die_req_valid[0] && dut.u_core.die_req_ready[0]``, whose
``die_req[0].ctx`` holds the unit's ``host_dest_t`` in its low bits. Each
record in ``probes.latency[$]`` gives the tag, unit index, the cycle of the
command handshake on the host port and the cycle of the enqueue.
