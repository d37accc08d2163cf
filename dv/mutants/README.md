# Planted faults

`mutants.tsv` lists 30 one-line faults planted on purpose to check that the
tests can fail. They are deliberate test bugs: `run_mutants` applies each one
to a throw-away copy of the tree under `build/mutants/` and runs its catching
tests there. The product never contains them. Each copy starts with the unit
simulators that `make test` left in `build/`, with their file times, so make
rebuilds only the simulators that read the planted file. A row that rebuilds
none ran its tests on the unchanged design and counts as not built. The rows
with the longest builds in the last `make test` start first.

The lines were drawn once by `draw` (candidate lines shuffled with `shuf`,
half from control logic, each with the first operator of a fixed list that
applies); `units.txt` names each unit's files, make targets and tests. A
later draw only adds rows. A row leaves the table only if it does not build
or its line is gone. A fault is caught when any of its tests fails. Only the
units named in `active_units.txt`, whose own tests pass, run in CI. At most
two rows may carry a waiver, each with its reason.

Row M20 left the table when the map engine's tag sweep after reset was
removed, since its line is gone. Its replacement, M35, was drawn with `shuf`
from the data-path lines of the allocator's completion handling
(`aqf_alloc_chan` and `aqf_alloc_finish`), so that a fault in a channel
slice's completion path is planted too. Rows whose code moved into new files
(M02, M07, M15, M23, M32) keep their fault on the moved line.

M19 (the GC durable ring's tail) survived a run once the ring was changed
to let failed GC programs leave it, because only the allocator tests with
GC program fails move that tail. Its row now runs every allocator unit test
that passes, and `unit_alloc_take`, `unit_alloc_pool` and others catch it.
`unit_alloc_cpl` left the row when it became a listed known failure, since
a test that fails on the unchanged design cannot show a catch.
