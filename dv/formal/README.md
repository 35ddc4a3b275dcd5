# Formal proofs

Two invariants of the requirements are proved with SymbiYosys at `LDG_CFG_FORMAL` (two lanes,
four contexts, eight bundles, a reorder depth of 16, two-entry rx queues and result FIFOs):

| proof | claim | units in the proof |
| --- | --- | --- |
| `order` | No RE is lost, duplicated or reordered between admission and release, across lanes and contexts. | `ldg_dispatch` with all its submodules (`ldg_dispatch_admit`, `ldg_dispatch_fillq`, `ldg_dispatch_quarters`, one `ldg_ctx_seq` per lane), per lane `ldg_lane_tags`, `ldg_lane_rx_queue` and `ldg_lane_result` (with `ldg_lane_fifo`), and `ldg_reorder` |
| `chan` | No channel-buffer entry is overwritten while its job still reads it. | `ldg_chan_buf` with `ldg_chan_state` |

`make formal BUILD_DIR=...` runs both proofs and a cover check of each harness, and prints one
line per run with its result, engine, depth and time. Any failed, errored or undecided run fails
the target. `make formal-sva` builds the dispatcher, reorder-buffer and channel-buffer
testbenches at the proof size with the simulation form of the properties bound in (see below).

## Ordering

The harness `ldg_formal_order.sv` drives the dispatcher with free jobs, REs, written and ready
events, fill completions and release backpressure. One RE, chosen freely, carries a marker bit
in its data. The scoreboard counts the REs admitted ahead of it that have not left yet, and
checks at every release that the marker comes out exactly when that count is zero, and never
before or after. Because the marked RE is arbitrary, this says that the n-th release is the n-th
admitted RE for every n: nothing is lost, duplicated or reordered.

The lane's data path is cut to what carries an RE's identity. `ldg_formal_lane.sv` keeps the
product's pass tags, rx queue and result path and replaces the residual loop and the z/v store
with one marker bit per context, written by the first pass from the rx queue head and read by
the emitting pass, as the real lane keys RE data by context. The RAM wrapper `ldg_ram_1r1w` is
replaced by `ldg_formal_ram_1r1w.sv`, which stores bit 0 exactly and returns free values for the
other bits. Only bit 0 (the marker) is observed, so the free bits can only add behaviours.

Environment rules (assumptions):

* job parameters are in their legal ranges and stay stable while the slot is valid,
* a slot is cleared only after its job's last RE has been admitted and every admitted RE of it
  has been released,
* only one RE carries the marker, written events are held until taken, and bundle numbers are
  inside the buffer,
* every accepted fill request ends with its last row on the fill bus at some later cycle.

Everything else (RE arrival, ready events, release backpressure, fill latency) is free.

## Channel buffer

The harness `ldg_formal_chan.sv` replaces the ingress, the dispatcher and the lanes by their
contracts. The channel stream delivers the columns of one bundle at a time in order, each bundle
once per job. Fill requests and closes name only bundles whose written event the dispatcher has
taken and not yet closed, a fill with the layer table follows the ready event, a close follows
the ready event and never overtakes a waiting fill of its bundle, and each written bundle gets
one table write-back. A slot is cleared only when its channel stream is done, every bundle it
wrote is closed and its fills have left.

One job (chosen at load), one bundle and one row are watched. Only that entry's column, or its
layer-table row, carries a marker (0x7FFF in antenna 1, which stays nonzero under every
normalization shift). Every fill row of the watched entry that reaches the lanes must carry the
marker exactly when the fill belongs to the watched job. A later job's data in the row, or the
watched job reading stale data, fails the check. The RAM wrapper `ldg_ram_1p` is replaced by
`ldg_formal_ram_1p.sv`, which keeps the watched row exactly and returns free data for every
other read. That covers every behaviour of the real array.

## Engines and depth

Both proofs are unbounded, by k-induction with smtbmc (bitwuzla for `order`, yices for `chan`).
Each harness carries helper
invariants (the section "Invariants that make the proof inductive") that tie the harness's view
to the design's state. They are assertions too, so the induction proves them along with the
property.

| proof | induction depth | main invariants |
| --- | --- | --- |
| `order` | 2 | every RE between admission and the reorder write sits in exactly one place (queue entry, context, pass register, emitting pass stage or FIFO entry), context passes run in their phase, credits add up, and every copy of the marker equals "this is the marked RE" |
| `chan` | 8 | pending fill counts, bundle states against the dispatcher's view, the column writer against the channel stream, and the watched row holding the marker exactly when its bundle's job is the watched one |

The cover runs show that the checks are not vacuous: the marked RE is released behind an RE
admitted before it, the watched job reads its entry, and a later job reads the same entry again.

## Limits

* `abort_i` is tied to zero (and `abort_lanes_idle_i` to one), so both proofs hold with the
  abort inactive only.
* The ordering proof is a safety property. An RE that never comes out while nothing behind it
  comes out either (a hang) does not fail it. Progress is checked in simulation by the
  dispatcher's admission-bound assertion and the testbench watchdogs.
* The lane's arithmetic and the RAM macro tiling are outside both proofs, as described above.

Each `.sby` file also has a `bmc` task, which is useful on a planted fault: it reports a
counterexample from reset instead of a failed induction step.

## Simulation form

The proofs' assertions are immediate, because Yosys takes no sequences. The same properties are
written again as concurrent SVA at the end of the units themselves, so they run in every
Verilator test:

| module | checks |
| --- | --- |
| `ldg_dispatch` | each lane's first passes take the REs in the order they were pushed into its rx queue |
| `ldg_reorder` | every admitted RE gets exactly one result, and each release is the oldest RE still held (REs of an aborted slot excepted) with the result its lane delivered |
| `ldg_chan_buf` | every row a fill reads was last written by the fill's own job |
