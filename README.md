# Aqueduct-FTL

Aqueduct-FTL is a hardware flash translation layer for an enterprise NVMe SSD
controller, written in SystemVerilog. It maps 4 KiB units onto TLC NAND,
orders host commands per LPN, keeps the page map, stripes writes into
one-shot programs and schedules every die, with no firmware in the I/O path.
Variant /D keeps the map in controller DRAM behind an AXI4 master. Variant
/C keeps it in NAND.

```
              host commands            buffer handles / commands
                   |   ^                        ^   |
                   v   | completions            |   v
   +----------------------------+      +--------------------+
   | intake and hazard table    |----->| write allocator    |-----+
   | (256 tags, wait counts)    |      | (open streams,     |     |
   +----------------------------+      |  program-slot pool)|     |
         | reads, trims                +--------------------+     |
         v                                 | map updates          | programs
   +----------------------------+<---------+                      |
   | map engine                 |--- changes ---> block manager   |
   | /D: cache + AXI4 DRAM      |                 (valid counts,  |
   +----------------------------+                  free FIFO,     |
         | lookups                                 min-tree)      |
         v                                            | erases    |
   +----------------------------+                     v           v
   | read router                |-----------> die scheduler (per-die queues,
   | (buffer hits, unmapped)    |  reads        suspend/resume, channel issue)
   +----------------------------+                     |
                                                      v
                                    16 flash channels (command, completion, idle)
```

## Features

- 256 host commands in flight, read/write/trim/flush with 1 to 32 units,
  ordered per LPN by a pipelined 256-entry range compare and a wait count
  per entry (no dependency matrix); trims and flushes are barriers on their
  range.
- Map engine /D: 64 KiB 4-way cache of 32-byte lines, 32 miss slots (8 kept
  for host operations), hit under miss, entry-sliced one-port banks with
  write buffers, a 32-line write-back buffer, compare-and-swap for
  relocations; a miss answers its first waiter straight from the fill.
  Host reads keep the last idle way of every set, 8 write-back lines, 4
  miss slots and 16 waiter places from the other ports, and a host read
  miss that has to wait gets the next way of its set before any later
  miss. AXI
  error responses are logged and retried up to a limit in a register, and a
  request past it is a fatal error: its commands complete with internal
  error, the host port closes, GC stops and an interrupt is raised. After
  it the host streams may use the reserve, and a write unit that finds no
  free superblock completes its command with internal error, so every
  accepted command completes. A flush over a write whose units were lost in
  a program fail after it completes with internal error.
- Write allocator: hot, cold and GC streams, 48-unit one-shot TLC programs
  striped across dies and channels, per-unit spare LPN and 48-bit sequence
  number, per-block summary pages, pad timer and flush fences, reads of
  unprogrammed data served from the buffer; the pending-program table built
  as one slice per channel, each with a pool of 32 program slots and its
  units in one-port macros.
- Block manager: valid and erase counts, retired-block bitmap, free FIFO with
  a reserve for the host streams, pipelined greedy min-tree with erase-count
  tie-break.
- Die scheduler: per-die queues in a shared descriptor pool, with the list
  heads of each channel's dies in that channel's slice, and priority host
  read, GC read, host program, GC program, erase; descriptors kept for host
  reads, which GC reads, programs, erases and map traffic cannot take;
  erase aging; program and erase suspend for
  host reads, at most 4 times per operation.
- GC engine: greedy victims, and wear-leveling victims under host writes,
  each paired with the next victim for pacing, summary walk, 64 relocation
  slots reserved before each map check, compare-and-swap relocation, a
  two-epoch read fence and an erase that waits until every relocated unit is
  programmed, and exact credit pacing with no divider that holds both the
  host's writes and GC's own relocations, so the free count stays just below
  the start watermark under steady writes. Owned handles come
  from a pool that host data cannot take, counted against shares per
  purpose. Scrubs run beside the victim with four relocation slots of their own,
  and a map sweep finds units whose summary and spare are both unreadable.
- Error handler: program-fail re-issue from the held handles, with re-issued
  units durable only once their new programs pass; plane-mask clear, scrub
  of the failed block over the word lines placed on it, and retirement, up
  to four failed blocks at once; a summary program that completes before its
  block's takeover, passed or failed itself, is held for it;
  erase-fail retirement; lost GC reads swapped to lost; an error log FIFO
  with an interrupt.
- APB4 registers with a C header (`sw/aqf_regs.h`), a quiesced state held
  until the next host command, and a 64-bit credit balance read whole as
  LO, then HI.

Variant /C (`aqf_ftl_c`) is built from the same tree with its NAND map
engine (directory, segment cache, write-back of every dirty segment of a
translation page in one program through a fourth, map stream, and a failed
map program sent again from the pinned segments), map-block GC as a second victim context and the directory
register window. 38 of its top-level tests run in `make test` (37 pass, 1 is a listed failure), and six longer ones have not been run to the end. Open items of both variants are in `doc/known_issues.rst`.

## Use

```
make test     # unit and top-level tests, assertions on, fixed seeds
make lint     # Verilator -Wall and slang on each shipped build
make elab     # Yosys elaboration: no latch, loop, undriven or multi-driven net
make mutants  # planted one-line faults against their catching tests
make model    # Murphi protocol models (needs the rumur package)
make synth    # synthesis of every /D unit and timing of the whole design
make pnr SYN_TOP=aqf_regs SYN_DEFINES="..."  # layout of one unit, outside CI
```

The design is far too large to lay out whole on our machines, so `make pnr`
lays it out unit by unit at a reduced geometry, from the one flow
configuration and SDC (`syn/config.mk`, `syn/constraints.sdc`). Only the
registers (`aqf_regs`) at the small test geometry have been laid out. The
command and the checks are in `doc/synthesis.rst`.

`.ci/run` runs lint, test, elab and mutants (897 seconds on 8 cores in the last full run, of which the tests took 632). The file lists of the two builds are
`rtl/aqf_ftl_d.f` and `rtl/aqf_ftl_c.f`. Documents are in `doc/`: the interface specification
(`interface.rst`), the unit designs (`units/`), the design review, the test
plan and the known issues.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Intake to die-queue enqueue, map hit (/D, 64 dies) | at most 16 cycles | 11 cycles, max and mean | `make test` (`perf.latency_hit.1`) |
| Map miss beyond its AXI round trip | nothing beyond the hit latency | 11 cycles, max and mean, with the hit latency 11 cycles in the same run | `make test` (`perf.latency_miss.1`) |
| Random 4 KiB reads at 70% map hits (/D, 64 dies, tR 1,500) | one every 48 cycles | one every 48.00 cycles at 71.2% hits | `make test` (`perf.read_rate.1`) |
| Host-read wait at a die, random writes and reads (tR 200, tPROG 3,000, tBERS 10,000, suspend 50) | suspend latency plus one tR (250 cycles) | max and 99.99th percentile 225 cycles over 3,358 reads, none met a fourth suspend, at the reset hold times of 2,000 and 8,000 cycles; 5,708 host write units per million cycles. Seed 3, run by hand: 225 cycles over 3,387 reads, none met a fourth suspend, 5,866 host write units per million cycles. The test stays a listed known failure, because a read that meets a fourth suspend misses the bound (see known issues) | `make test` (`small.read_wait.1`) |
| Host-read wait at a die, long run (seed 2, 200,000 commands, same NAND times and hold times) | suspend latency plus one tR (250 cycles) | missed: max 5,407 cycles, 99.99th percentile 227 cycles over 55,597 reads; 1 read met an operation suspended 4 times and waited those 5,407 cycles; 24,267,994 cycles (see known issues) | `make read-wait` (`small.read_wait.2`) |
| Write amplification, uniform random 4 KiB writes in steady state (2x2 dies, 2 planes, 256 superblocks of 64-page blocks, 458,752 LPNs) | within 2% of the reference model | block 6.5135, reference 6.5162, ratio 0.9996, over a window of 57,344 host units after the fill and 8 warm-up chunks of 28,672 units; run 19,989,497 cycles (1,041 s) | `make wa` (`wa.wa_steady.1`) |
| Write amplification, small test build (21,000 single-unit writes over 6,000 LPNs, the last 9,000 measured; tR 20, tPROG 60, tBERS 100) | within 2% of the reference model | block 1.4240, reference 1.4150, ratio 1.0064 (seed 1; seeds 2 and 3 by hand 1.0010 and 1.0036) | `make test` (`small.wa_small.1`) |
| Write amplification, small test build, same writes at tR 200, tPROG 3,000, tBERS 10,000 | within 2% of the reference model | block 1.4036, reference 1.4154, ratio 0.9916 (seed 2; seeds 1 and 3 by hand 1.0026 and 0.9917) | `make test` (`small.wa_small.2`) |
| Map engine hit latency, request to result | 5 cycles (budget) | 5 cycles; one operation a cycle on hits | `make test` (`unit_map_directed`) |
| Host command to map lookup, unblocked read | 4 cycles (budget) | 4 cycles | `make test` (`unit_intake_directed`) |
| Planted faults caught | all but at most 2 waived | 29 of 30 caught, 1 equivalent and waived | `make mutants` |
| Hit latency with GC running (/D, 64 dies, tR 1,500) | at most 16 cycles | max 15 cycles, mean 11.82, over 200 samples while GC collected (41,504 GC units and 192 erases during the samples); map misses in the same run max 310 cycles, mean 196.83, over 36 samples, AXI round trip included; one seed | `make test` (`perf.latency_gc.1`) |
| Intake to die-queue enqueue, segment hit (/C, small geometry) | at most 16 cycles | 13 cycles, max and mean | `make test` (`c.mapc_latency_hit.1`) |
| Layout, stock OpenROAD flow to routing, WC and BC, 3.0 ns | every net routed, no router DRC violation, no negative setup, hold, recovery or removal slack at either corner; the netlist leaves reset from X with every control output known and passes one top-level test | `aqf_regs` at the small test geometry only: 15,463 cells (2,285 of them hold buffers), 15,818 of 15,818 nets routed, 0 router DRC violations; worst setup +35.1 ps (WC), hold +19.3 ps (BC), recovery +1,087.3 ps (WC), removal +26.6 ps (BC); reset from X in Icarus passes on the routed netlist. No other unit and not the whole block has been laid out, and no top-level test has run on a netlist (see known issues) | `make pnr SYN_TOP=aqf_regs` at the small geometry |
| Murphi models | no error or deadlock | 1.79 M, 0.44 M and 33.7 k states, pass | `make model` |
| Formal, map compare-and-swap order | proof | bounded, needs depth 22; steps 0 to 17 checked in its 600 s, undecided (see known issues) | `make formal` |
| Formal, suspend count and one operation per die | proof | bounded, depth 30, pass; covers run to depth 34, a suspend reached at step 23 and a watched host read at step 32 (cover task run alone) | `make formal` |
| Synthesis at full size, slow corner, 3.0 ns | no negative setup slack; at most 250 macros in /D (64 in the allocator, 8 in the intake); at most 24,000 flops in the hazard table; every macro input from a flop; each unit's Yosys run under an hour on one core | /D units, each from its own revision (see `doc/synthesis.rst`): every unit but the allocator has no negative setup slack (worst +131.7 ps, the die scheduler, built on the revision that keeps descriptors for host reads); the intake with its banked tables and pairing RAM has 398,546 cells, 8 macros and +562.3 ps, the longest Yosys run at 31:57 of CPU time (59:39 wall on a loaded machine); the map engine with registered macro inputs has 166,281 cells and +565.2 ps. The allocator (1,008,776 cells, on a revision before its timing changes) fails by 922 ps at 14,960 endpoints, all behind one unbuffered net of 86 pins from `host_unit_valid_i`, with +316.6 ps on its worst path without a net over 32 pins, and took 52:10 of CPU time. The whole design, timed from the earlier netlists, has a worst setup slack of -779.1 ps at 10,201 endpoints, all in the allocator behind one unbuffered net of 164 pins from its placement cursor; it has not been timed with the newer intake and map engine netlists or with any netlist of the current RTL. Macros come to 203 (allocator 49, counted from its elaborated netlist, intake 8), the hazard table has 20,752 flops, no net drives more than 64 macro pins, and the allocator's 45 summary-table nets and the block manager's 2 do not come from a flop. /C: the map engine meets timing with +339.7 ps, 160 macros and every macro input from a flop; intake, GC, registers, error handler and read router have no negative slack; allocator, block manager, die scheduler and the whole design not run | `make synth`, `make synth-c`, `make synth-unit-<unit>` |
