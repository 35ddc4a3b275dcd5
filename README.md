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
make lint test elab
```

It needs Verilator 5.052, slang 11, Yosys with `read_slang` and Python 3
with NumPy and SciPy. `make lint` runs Verilator `-Wall` and slang on every
shipped build and checks the generated tables against their generator.
`make test` runs every unit and top-level testbench from random initial
state with assertions on. `make elab` reads the whole design with Yosys and
fails on a latch, a combinational loop or an undriven or multiply driven
net.

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| throughput, U = 8, K = 3, B = 64, 12-subcarrier bundles | >= 0.31 RE/cycle | not yet measured | `make perf` |
| latency, same point | <= 640 cycles | not yet measured | `make perf` |

## Known issues

- Not built yet: box mode and downlink precoding in the lanes' tests at top
  level, abort, statistics in the completion record beyond the RE count,
  coverage, formal proofs, place and route.
