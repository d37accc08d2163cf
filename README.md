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
   | (256 tags, per-LPN order)  |      | (open streams,     |     |
   +----------------------------+      |  pending programs) |     |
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
  ordered per LPN by a pipelined 256-entry range compare; trims and flushes
  are barriers on their range.
- Map engine /D: 64 KiB 4-way cache of 32-byte lines, 32 miss slots (8 kept
  for host operations), hit under miss, entry-sliced one-port banks with
  write buffers, a 32-line write-back buffer, compare-and-swap for
  relocations.
- Write allocator: hot, cold and GC streams, 48-unit one-shot TLC programs
  striped across dies and channels, per-unit spare LPN and 48-bit sequence
  number, per-block summary pages, pad timer and flush fences, reads of
  unprogrammed data served from the buffer.
- Block manager: valid and erase counts, retired-block bitmap, free FIFO with
  a reserve for the host streams, pipelined greedy min-tree with erase-count
  tie-break.
- Die scheduler: per-die queues in a shared descriptor pool with priority
  host read, GC read, host program, GC program, erase; erase aging; program
  and erase suspend for host reads, at most 4 times per operation.
- APB4 registers with a C header (`sw/aqf_regs.h`).

The GC engine, the error handler and variant /C are not built yet; see
`doc/known_issues.rst`.

## Use

```
make test     # unit and top-level tests, assertions on, fixed seeds
make lint     # Verilator -Wall and slang on each shipped build
make elab     # Yosys elaboration: no latch, loop, undriven or multi-driven net
make mutants  # planted one-line faults against their catching tests
make model    # Murphi protocol models (needs the rumur package)
```

`.ci/run` runs lint, test, elab and mutants. The file list of the /D build is
`rtl/aqf_ftl_d.f`. Documents are in `doc/`: the interface specification
(`interface.rst`), the unit designs (`units/`), the design review, the test
plan and the known issues.

## Measured results

No figure has been measured yet.
