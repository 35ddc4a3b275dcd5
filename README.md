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

The interface is specified in `doc/interface.rst`, every width and rounding
in `doc/arithmetic.rst`, the design in `doc/architecture.rst` and the review
of the plan in `doc/design_review.rst`. The C register header is
`sw/include/ldg_regs.h`.

## Repository

| folder | contents |
| --- | --- |
| `rtl/` | the design, file list `rtl/ldg.f` (top `ldg_top`) |
| `dv/` | testbenches, the reference model (`dv/model/`), NumPy stimulus (`dv/py/`), committed cases (`dv/tests/cases/`) |
| `doc/` | specification and design documents |
| `syn/` | elaboration script and synthesis set-up |
| `scripts/` | table generator and mutant scripts |
| `sw/include/` | register header |

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make lint test elab mutants
```

It needs Verilator 5.052, slang 11, Yosys with `read_slang` and Python 3
with NumPy and SciPy. `make lint` runs Verilator `-Wall` and slang on every
shipped build and checks the generated tables against their generator.
`make test` runs every unit and top-level testbench from random initial
state with assertions on. `make elab` reads the whole design with Yosys and
fails on a latch, a combinational loop or an undriven or multiply driven
net. `make mutants` applies each planted fault of `dv/mutants/table.tsv`
(deliberate test bugs, never part of the design) to a copy of the design and
runs the unit test that must catch it.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| throughput, U = 8, K = 3, B = 64, MMSE, 12-subcarrier bundles, 14 symbols of 96 bundles | >= 0.31 RE/cycle | 0.3265 RE/cycle | `make perf` |
| worst latency, last input beat to last LLR beat, same point | <= 640 cycles | 538 cycles | `make perf` |
| uncoded BER gap to float64 coordinate descent at 10^-2, 64 x 8 Rayleigh, 16- and 64-QAM, MMSE and box | <= 0.2 dB | 0.00 dB in all four cases | `make accuracy-top` |
| precoded vectors against the float64 precoder, same iteration count | <= -40 dB | -63.0 dB mean, -57.7 dB worst vector | `make accuracy-top` |

Throughput against bundle size at the same point (`make perf`):

| bundle size | 1 | 2 | 4 | 6 | 8 | 12 |
| --- | --- | --- | --- | --- | --- | --- |
| RE/cycle | 0.0817 | 0.1610 | 0.3152 | 0.3275 | 0.3290 | 0.3265 |
| worst latency (cycles) | 456 | 455 | 448 | 533 | 538 | 538 |

The accuracy figures were computed with the bit-exact reference model
(`dv/model/`), which the top-level tests compare bit for bit against the
RTL. They were not produced by an RTL simulation of 10,000 REs per point.

Lane timing before placement at the ASAP7 slow corner, 3.0 ns, data pins
only (`make synth-lane`, with `SYNTH_TOP` and `LANE_ANTENNAS` as given):

| part | worst slack |
| --- | --- |
| whole lane at 4 antennas (182,000 cells) | +837 ps |
| inner product at 16 antennas | +1,068 ps |
| residual update at 16 antennas | +789 ps |
| coordinate update | +862 ps |
| preprocessing post-path | +1,200 ps |

The dispatcher (46,600 cells) synthesized alone has a worst path of
1.28 ns.

## Known issues

- Abort is not built beyond the job engine. CTRL.ABORT stops descriptor
  fetches, but the jobs in flight run to completion with status 0 and no
  packet is cut short. The top-level cases `abort_mid_job` and
  `abort_open_packet` fail and are listed in `dv/top/known_failing.txt`.
- Bundles of 1 and 2 subcarriers miss 0.31 RE/cycle (0.0817 and 0.1610),
  because every visit needs its own fill through the channel buffer's one
  port and a lane holds at most four bundles.
- The lane has not been synthesized whole at 64 antennas: the stock flow's
  synthesis of the 64-antenna residual unit did not finish in 45 minutes.
  Its parts were timed at reduced antenna counts (table above), which keeps
  every stage's logic depth except the last tree stage.
- The full design is not yet synthesized and timed (`make synth`), and
  there is no place and route (`make pnr`), coverage or formal target yet.
  The RAM wrappers have simulation models only. A build with
  `LDG_SYNTH_MACROS` stops with an error until macros are mapped.
- The admission bound of 160 cycles holds for one result-FIFO retry per
  context. Two retries in a row on one lane could exceed it. No run has
  shown it.
- The top-level testbench checks the record's `cycles` field within two
  cycles, not exactly.
- The planted faults of the ingress and of the job engine do not run in CI
  yet. Each unit has one surviving fault (m018, m012) that is believed
  equivalent, but its eqy proof did not finish in 600 s and both waivers are
  used (`dv/mutants/README.md`).
- CI takes longer than the ten-minute aim, mostly for building the
  top-level testbench and for the Yosys elaboration of the whole design
  (about 7 minutes each).
