# Ladoga-MIMO

Ladoga-MIMO is a 64-antenna, 16-layer massive MU-MIMO uplink soft-output
detector and downlink regularized zero-forcing precoder for OFDM, in
SystemVerilog. It equalizes by optimized coordinate descent (MMSE or
box-constrained) and produces max-log LLRs for QPSK to 256-QAM. Eight
identical lanes, each interleaving 16 subcarrier contexts through a 16-stage
loop, run at 333 MHz in one clock domain.

```
 rx vectors  (AXIS 1024) --+                                      +--> reorder --> demapper -------+--> LLRs / symbols (AXIS 512)
 layer symbols (AXIS 512) -+--> ingress --> dispatcher --> lane x8 --+              precoder out ---+--> precoded vectors (AXIS 1024)
 channel     (AXIS 1024) ----> ingress --> channel buffer --fill--^
 APB4 <--> job engine <--> AXI4 manager (descriptor ring, completion records), job parameters to every unit
```

## Features

- Uplink MMSE and box-constrained equalization and downlink RZF precoding,
  chosen per job by a 64-byte descriptor.
- 1 to 16 layers, 1 to 8 iterations, 16, 32 or 64 active antennas, QPSK,
  16-, 64- or 256-QAM per layer, bundles of 1 to 12 subcarriers, slots of up
  to 16 symbols.
- Per-bundle channel normalization, 20-bit residual, reciprocal and inverse
  square root from 2,048-entry 18-bit tables.
- Exact per-axis max-log LLRs with SINR scaling, a per-layer scale, 8-bit
  saturation and a programmable bit-order table, or equalized symbols with
  their SINR.
- Descriptor ring and completion records over a 64-bit AXI4 manager,
  registers and interrupt on APB4.
- Abort of every job in flight by one register write: the units drop the
  jobs' state within 256 cycles, open output packets are closed with a
  flagged beat, each aborted job gets a record, and new jobs then run
  without a reset.
- Every array over 4,096 bits is tiled from the ASAP7 platform's fakeram
  and fakeregfile macros behind the RAM wrappers, and simulated that way.

The interface is specified in `doc/interface.rst`, every width and rounding
in `doc/arithmetic.rst`, the design in `doc/architecture.rst` and the review
of the plan in `doc/design_review.rst`. The C register header is
`sw/include/ldg_regs.h`.

## Repository

| folder | contents |
| --- | --- |
| `rtl/` | the design, file list `rtl/ldg.f` (top `ldg_top`), simulation models of the RAM macros in `rtl/macros/` |
| `dv/` | testbenches, the reference model (`dv/model/`), NumPy stimulus (`dv/py/`), committed cases (`dv/tests/cases/`), proofs (`dv/formal/`), cover points (`dv/cover/`), gate-level checks (`dv/gates/`), planted faults (`dv/mutants/`) |
| `doc/` | specification, design documents and the test plan |
| `syn/` | elaboration script, synthesis and place-and-route set-up |
| `scripts/` | table generator and mutant scripts |
| `sw/include/` | register header |

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make ci
```

It needs Verilator 5.052, slang 11, Yosys with `read_slang`, SymbiYosys
with Yices and Bitwuzla, and Python 3 with NumPy and SciPy. `make ci` runs
`make lint` first and then `test`, `elab`, `formal` and `mutants` side by
side, each into its own log under `build/ci/`, and finally `coverage` over
the files that the tests wrote. It ends with one line of passed and failed
targets.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped build, and the generated tables against their generator |
| `make test` | every unit testbench and the top-level cases of group `ci`, from random initial state with assertions and coverage counting on. The top-level testbench is built once. Cases in `dv/top/known_failing.txt` do not fail the target |
| `make elab` | Yosys reads the whole design with the macros as black boxes and fails on a latch, a combinational loop or an undriven or multiply driven net |
| `make formal` | SymbiYosys proves at two lanes and four contexts that no RE is lost, duplicated or reordered, and that no channel-buffer row is read by a job that did not write it, then checks the same claims and the abort drain with the abort free, as bounded proofs (`dv/formal/README.md`) |
| `make mutants` | applies each planted fault of `dv/mutants/table.tsv` (deliberate test bugs, never part of the design) to a copy of the design and runs the unit test that must catch it |
| `make coverage` | merges the tests' coverage files and fails below 90% of the lines or branches of `rtl/`, or when a cover point of `doc/test_plan.rst` is never hit. Exclusions and their reasons are in `dv/cover/exclusions.tsv` |

CI leaves the long runs to these targets, which are run by hand:

| target | what it does |
| --- | --- |
| `make perf` | throughput and latency at U = 8, K = 3, B = 64, with the channel preloaded and with three slots streamed back to back, over bundle sizes |
| `make accuracy` | the top-level RTL on 10,000 REs per SNR point, BER from the LLR signs that left the design and the precoder error, every beat checked against the model |
| `make synth` | the full design through the stock flow's synthesis on ASAP7, timed before placement |
| `make pnr` | place and route of the reduced-size units on ASAP7 |

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| throughput, U = 8, K = 3, B = 64, MMSE, 12-subcarrier bundles, 14 symbols of 96 bundles, channel preloaded | >= 0.31 RE/cycle | 0.3265 RE/cycle | `make perf` |
| the same over the middle of three slots streamed back to back, shared / disjoint bundle indices | >= 0.31 RE/cycle | 0.3282 / 0.3285 RE/cycle | `make perf` |
| worst latency, last input beat to last LLR beat, preloaded / three slots shared / disjoint | <= 640 cycles | 538 / 538 / 538 cycles | `make perf` |
| uncoded BER gap to float64 coordinate descent at 10^-2, 64 x 8 Rayleigh, 16- and 64-QAM, MMSE and box, from the LLR signs that left the RTL | <= 0.2 dB | 0.00 dB in all four cases (10,080 REs per point) | `make accuracy` |
| precoded vectors from the RTL against the float64 precoder, same iteration count | <= -40 dB | -63.0 dB mean, -57.7 dB worst vector | `make accuracy` |
| line and branch coverage of `rtl/` over the unit and top-level tests | >= 90% each | 97.2% lines, 98.0% branches, 44 of 44 cover points | `make coverage` |
| ordering and channel ownership at two lanes and four contexts | proved | both proved by induction (depths 2 and 8) with abort inactive. With the abort free, bounded to depth 36 (ordering) and 16 (ownership), and the drain to depths 32 and 22 | `make formal` |
| planted faults | 30, at most two waived | 28 killed, 2 waived | `make mutants` |

Throughput and worst latency against bundle size at the same point
(`make perf`). The streamed figures are taken over the middle slot:

| bundle size | 1 | 2 | 4 | 6 | 8 | 12 |
| --- | --- | --- | --- | --- | --- | --- |
| preloaded, RE/cycle | 0.0817 | 0.1610 | 0.3152 | 0.3275 | 0.3290 | 0.3265 |
| preloaded, worst latency | 456 | 455 | 448 | 533 | 538 | 538 |
| three slots, shared bundles, RE/cycle | 0.0786 | 0.1555 | 0.3048 | 0.3285 | 0.3285 | 0.3282 |
| three slots, shared bundles, worst latency | 457 | 457 | 445 | 523 | 540 | 538 |
| three slots, disjoint bundles, RE/cycle | 0.0795 | 0.1576 | 0.3095 | 0.3308 | 0.3196 | 0.3285 |
| three slots, disjoint bundles, worst latency | 456 | 455 | 445 | 519 | 540 | 538 |

With shared bundle indices each write of the next slot's channel waits
for the release after the current slot's last symbol, so the next slot's
channel finishes 178 to 1,693 cycles after the current slot's last output.

Lane timing before placement at the ASAP7 slow corner, 3.0 ns, data pins
only, with every store as flip-flops, before the RAM macro mapping
(`make synth-lane`, with `SYNTH_TOP` and `LANE_ANTENNAS` as given):

| part | worst slack |
| --- | --- |
| whole lane at 4 antennas (182,000 cells) | +837 ps |
| inner product at 16 antennas | +1,068 ps |
| residual update at 16 antennas | +789 ps |
| coordinate update | +862 ps |
| preprocessing post-path | +1,200 ps |

The dispatcher (46,600 cells) synthesized alone has a worst path of
1.28 ns.

Place and route (`make pnr`) takes the single-lane build (`LDG_CFG_PNR`,
a channel buffer of 32 bundles) through the stock OpenROAD flow on ASAP7
from `syn/pnr/config.mk` and `syn/pnr/constraint.sdc`: a 3.0 ns clock,
corners WC and BC, separate minimum (0) and maximum (600 ps) delays on
every port but the clock, no timing exceptions, and the wrappers' macros
placed with their LEF and liberty views. `syn/pnr/check.py` fails a block
unless every net is routed, the router reports no DRC violation and setup
and hold slack are non-negative at both corners. The single-lane build is
far past 40,000 cells, so it is run unit by unit. The lane's column paths
are 2,048 bits wide whatever the antenna count, so the lane is 188,800
cells even at 4 antennas, and the channel buffer is built for 64 antennas
only.

| block | size | cells after synthesis | macros | result |
| --- | --- | --- | --- | --- |
| coordinate update (`ldg_lane_update`) | whole | 14,515 | none | routed: 0 of 17,972 nets unrouted, 0 DRC violations, setup +558.6 ps (WC) and +1,572.6 ps (BC), hold +61.1 ps (WC) and +29.3 ps (BC) (`make pnr-lane`) |
| channel buffer | 32 bundles | 66,851 | 24 fakeram7_256x256 | synthesized only |
| lane | 4 antennas | 188,787 | 39 fakeregfile_32x46 | synthesized only |

`make pnr-gates` runs the channel-buffer testbench at `LDG_CFG_PNR` on the
channel buffer's synthesized netlist (all 150 checks pass) and starts the
channel buffer's and the coordinate update's netlists from X in Icarus:
every control output is known after reset. The channel buffer's netlist
for these checks was synthesized before its abort logic was added.

`make ci` took 24 and 27 minutes in two runs on an 8-core machine.

## Known issues

- Bundles of 1 and 2 subcarriers miss 0.31 RE/cycle (0.0817 and 0.1610
  with the channel preloaded), because every visit needs its own fill
  through the channel buffer's one port and a lane holds at most four
  bundles. With three slots streamed back to back, 4-subcarrier bundles
  also miss it (0.3048 with shared bundle indices, 0.3095 with disjoint
  ones), because the next slot's channel writes take the buffer's port
  from the fills. `make perf` checks the 12-subcarrier cases only.
- The full design has not been synthesized and timed. `make synth` maps
  the RAM wrappers to macros and synthesizes the lane once at 64 antennas
  and the top level with the lanes as black boxes. On the shared machine
  the lane's synthesis was stopped by the memory limit after 77 minutes,
  and the top level did not reach technology mapping in 40 minutes. The
  slang front end elaborates each of the lane's 128 complex multipliers as
  a module of its own, so the flow maps them one at a time. The reorder
  buffer alone (104,240 cells, 22,565 um^2 of macros) has +417 ps of setup
  slack at the slow corner after the resizer's fanout repair and -1,836 ps
  before it (one inverter driving 85 loads). The lane timing table above
  predates the macro mapping.
- `make pnr` fails: only the coordinate update has been placed and
  routed. The channel buffer at 32 bundles and the lane at 4 antennas were
  synthesized but not placed, because on the shared 24 GB machine the
  14,515-cell coordinate update already peaked at 5.2 GB in detailed
  routing, and the channel buffer's run was stopped after 19 minutes in the
  timing repair of global placement. No lane netlist runs a functional
  test at gate level, because the lane testbench needs at least 16
  antennas, and the gate-level channel-buffer netlist predates its abort
  logic.
- The precoder accuracy figure of `make accuracy` comes from 384 precoded
  vectors, not 10,000.
- The macro models return the old word when the same word is read and
  written in one cycle, and unknown data in a cycle without a read, as the
  platform's own Verilog models do. No liberty or LEF file of the platform
  states either behavior.
- The lane's result FIFO (4 x 2,594 bits) and the reorder buffer's two
  output words (2 x 2,589 bits) are register arrays over 4,096 bits. Tiling
  four words onto 32-word macros would be larger, so synthesis keeps
  arrays of at most four words as flip-flops.
- The admission bound of 160 cycles holds while no finished context waits
  more than one loop turn for a result-FIFO credit. Each further retry on a
  lane can delay that lane's queued REs by one more turn. Only latency
  grows, and nothing is lost or reordered (architecture, Admission
  control). The dispatcher's assertion allows one turn per retry.
- The kills of mutants m012 and m018 rest on how Verilator treats a loop
  index one past a fixed-size vector. Under the language standard both may
  be equivalent, and their eqy proofs did not finish in 600 s
  (`dv/mutants/README.md`).
- With the abort free, the ordering, ownership and drain claims are
  bounded proofs (depths 36, 16, 32 and 22), because the induction
  invariants describe the design without an abort. The progress property
  (an admitted RE leaves within 2,368 cycles at the proof size) is written
  in the ordering harness but not proved, because a bounded run checks
  nothing below that depth. Simulation checks it through the reorder
  buffer's release bound, the admission-bound assertion and the watchdogs.
- Verilator 5.052 never counts a branch that ends in `return`, so the
  helper functions in `ldg_pkg` and the saturating helpers of the lane
  show uncovered branches although every test takes them. They are
  counted as uncovered, not excluded.
