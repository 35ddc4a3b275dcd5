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
 channel     (AXIS 1024) ----> ingress --> channel buffer --fill x8--^
 APB4 <--> job engine <--> AXI4 manager (descriptor ring, completion records), job parameters to every unit
```

## Release status

The block is not released yet. The ID register reads 0x4C440100, which
carries version 1.0 in its low half (`sw/include/ldg_regs.h` decodes it),
and the release will be marked once its sign-off items pass. Every feature
of the requirements is built, and no data corruption or hang is known:
every unit testbench, top-level case, proof and planted fault of `make ci`
passes. These sign-off items are open, with their figures under Known
issues:

- `make pnr` fails. Of the single-lane build the pass tags, the rx queue
  and the coordinate update are routed clean at 4 antennas. The inner
  product, residual update, post-path, result path and the channel buffer
  have not finished a run on the current RTL.
- `make synth` has timed the lane, with every setup path met and hold at
  most 10.0 ps short before hold repair. No top-level run on the current
  RTL has finished, so the paths between units are not timed.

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
- The configuration's antenna count sets the width of the lane's vector
  paths and stores, the dispatcher's rx data and the channel buffer's
  column path. The shipped build has 64 antennas, and smaller builds exist
  for layout and for the gate-level case (architecture, Builds with fewer
  antennas).
- Every array over 4,096 bits is tiled from the ASAP7 platform's fakeram
  and fakeregfile macros behind the RAM wrappers, and simulated that way.
  The channel buffer registers its SRAM requests once more by the macros,
  one copy per group of four macros, and gives every lane its own fill
  register.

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
`formal`, `lint` and `elab` side by side, then `test`, then `mutants` and
`coverage` side by side, each into its own log under `build/ci/`. The
mutants take their clean runs and their simulator builds from `test`, and
`coverage` reads the files that the tests wrote. The run ends with one line
of passed and failed targets. Every job count (`TEST_JOBS`, `TOP_JOBS`,
`BUILD_JOBS`, `FORMAL_JOBS`, `MUTANT_JOBS`) follows the cores that `nproc`
reports, so a run under `taskset` uses only the cores it is given.

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on every shipped build, and the generated tables against their generator |
| `make test` | every unit testbench and the top-level cases of group `ci`, from random initial state with assertions and coverage counting on. The top-level testbench is built once. Cases in `dv/top/known_failing.txt` do not fail the target |
| `make elab` | Yosys reads the whole design with the macros as black boxes and fails on a latch, a combinational loop or an undriven or multiply driven net |
| `make formal` | SymbiYosys proves at two lanes and four contexts that no RE is lost, duplicated or reordered, and that no channel-buffer row is read by a job that did not write it, then checks the same claims and the abort drain with the abort free, as bounded proofs (`dv/formal/README.md`) |
| `make mutants` | applies each planted fault of `dv/mutants/table.tsv` (deliberate test bugs, never part of the design) to a copy of the design and runs the unit test that must catch it, first the part of it that fails first (`dv/mutants/README.md`) |
| `make coverage` | merges the tests' coverage files and fails below 90% of the lines or branches of `rtl/`, or when a cover point of `doc/test_plan.rst` is never hit. Exclusions and their reasons are in `dv/cover/exclusions.tsv` |

CI leaves the long runs to these targets, which are run by hand:

| target | what it does |
| --- | --- |
| `make perf` | throughput and latency at U = 8, K = 3, B = 64, with the channel preloaded and with three slots streamed back to back, over bundle sizes |
| `make accuracy` | the top-level RTL on 10,080 REs per SNR point and 10,080 precoded vectors, BER from the LLR signs that left the design and the precoder error, every beat checked against the model |
| `make synth` | the full design through the stock flow's synthesis on ASAP7, timed before placement |
| `make pnr` | place and route of the reduced-size units on ASAP7 |

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| throughput, U = 8, K = 3, B = 64, MMSE, 12-subcarrier bundles, 14 symbols of 96 bundles, channel preloaded | >= 0.31 RE/cycle | 0.3266 RE/cycle | `make perf` |
| the same over the middle of three slots streamed back to back, shared / disjoint bundle indices | >= 0.31 RE/cycle | 0.3281 / 0.3294 RE/cycle | `make perf` |
| worst latency, last input beat to last LLR beat, preloaded / three slots shared / disjoint | <= 640 cycles | 543 / 553 / 553 cycles | `make perf` |
| uncoded BER gap to float64 coordinate descent at 10^-2, 64 x 8 Rayleigh, 16- and 64-QAM, MMSE and box, from the LLR signs that left the RTL | <= 0.2 dB | 0.00 dB in all four cases (10,080 REs per point) | `make accuracy` |
| precoded vectors from the RTL against the float64 precoder, same iteration count | <= -40 dB per vector | -63.0 dB mean, -53.6 dB worst vector (10,080 vectors) | `make accuracy` |
| line and branch coverage of `rtl/` over the unit and top-level tests | >= 90% each | 97.1% lines, 98.1% branches, 48 of 48 cover points | `make coverage` |
| ordering and channel ownership at two lanes and four contexts | proved | both proved by induction (depths 2 and 8) with abort inactive. With the abort free, bounded to depth 38 (ordering) and 16 (ownership), and the drain to depths 32 and 22 | `make formal` |
| progress of an admitted RE at two lanes and four contexts | proved within a bound | four stage bounds proved by induction (depth 2): last pass within 16 x (passes - 1) cycles of the first, result FIFO head taken within 2 cycles, result written within 20 cycles of its emitting pass, the oldest written RE released within 7 cycles (one more than before the reorder buffer's request stage). The end-to-end bound is not proved (see Known issues) | `make formal` |
| planted faults | 30, at most two waived | 26 killed, 2 proved equivalent (m012, m018), 2 waived | `make mutants` |
| `make ci` wall time on a clean clone on two cores (`taskset -c 0,1`, job counts from `nproc`) | <= 60 min | 66 min through `.ci/run`, all six targets passed: `formal`, `lint` and `elab` 28 min, `test` 22 min, `mutants` and `coverage` 16 min. The other six cores ran a synthesis and a gate-level synthesis (load average 5 to 7 on eight cores) | `make ci` |
| full design at the default configuration, worst setup slack before placement, slow corner | >= 0 ps at 3.0 ns | lane: +1,381.6 ps. Top level not timed on the current RTL. The last top-level run, before the register stages, gave -2,809.2 ps | `make synth` |
| the same, worst hold slack, fast corner | >= 0 ps | lane: -10.0 ps (input ports at zero minimum delay, timed alone) and -2.3 ps (register file data inputs), before hold repair. Top level not timed on the current RTL | `make synth` |
| channel buffer alone at the default configuration (288 bundles), worst setup slack before placement at WC / worst hold slack at BC | >= 0 ps at 3.0 ns | +1,238.3 ps / +1.3 ps, 285,484 cells and 160 macros | `make synth-unit SYNTH_TOP=ldg_chan_buf` |
| reorder buffer alone at the default configuration, the same | >= 0 ps at 3.0 ns | +1,126.6 ps / -16.1 ps (input port to macro write data, before hold repair), 70,200 cells | `make synth-unit SYNTH_TOP=ldg_reorder` |
| size of the full design | | 12,407,321 cells, 1,645,330 um^2, and 1,200 macros of 541,819 um^2, before the register stages | `make synth` |

The accuracy figures were measured on the RTL before the register stages,
which change no arithmetic. On the current RTL every top-level case checks
each output bit against the model.

Throughput and worst latency against bundle size at the same point
(`make perf`). The streamed figures are taken over the middle slot. Only
the 12-subcarrier cases were run again on the current RTL (0.3266, 0.3281
and 0.3294 RE/cycle, worst latency 543, 553 and 553 cycles, as in the table
above). The table below is from the RTL before the register stages and the
reorder buffer's request stage, which lengthen an RE's path by a few
cycles:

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

The top-level figures of `make synth` below come from its last run, on the
RTL before the register stages that target its three failing paths, and
have not been measured again. The lane table is from the last run, on the
RTL before the post-path starts a bundle's running figures at its layer-0
pass (one 2:1 select ahead of the running minimum, in a part with
+1,562.4 ps of setup slack).
`make synth` synthesizes the lane once at 64 antennas and the top level
with the eight lanes as black boxes, both with the stock flow's
hierarchical synthesis and the RAM macros as black boxes, then times each
netlist with OpenSTA before placement: setup at the slow corner (WC) and
hold at the fast corner (BC), 3.0 ns, with the lane linked into the top
level as its own timing model. The resizer fixes slew and capacitance by
resizing, but inserts no buffers without placement, and the reset
networks are left to the routed blocks. In the last run the lane's
synthesis took 49 minutes and each corner's timing about 40 minutes, at
up to 6.3 GB per corner in an earlier run, on a machine shared with other
runs. The top level took 1 hour 41 minutes and 4.1 GB in the last run. "From other units" is the worst path that crosses the unit's
boundary. The lane parts that synthesis flattened (pass tags, rx queue and
entry delay) are counted in the lane's own row.

| unit | cells | cell area (um^2) | macros | setup (ps) | setup from other units (ps) | hold (ps) |
| --- | ---: | ---: | ---: | ---: | ---: | ---: |
| job engine | 25,805 | 3,752 | 0 | +1,615.3 | +1,615.3 | +2.3 |
| ingress | 70,576 | 7,981 | 0 | +1,438.7 | +1,438.7 | +2.1 |
| channel buffer | 198,686 | 21,133 | 160 | -2,809.2 | -2,809.2 | +38.1 |
| dispatcher | 48,730 | 6,900 | 0 | +900.3 | +1,257.0 | +33.6 |
| each of 8 lanes | 1,414,671 | 189,307 | 114 | -369.0 | -369.0 | +19.3 |
| reorder buffer | 113,511 | 12,052 | 82 | -969.4 | -969.4 | +38.1 |
| output side | 632,610 | 79,050 | 46 | +894.1 | +1,068.3 | -2.3 |
| paths to the outputs | | | | +1,343.1 | | +18.9 |

Inside the lane, timed on its own with its ports at a fifth of the period:

| lane part | cells | setup (ps) | setup from other parts (ps) | hold (ps) |
| --- | ---: | ---: | ---: | ---: |
| inner product | 612,355 | +1,604.5 | +2,520.7 | +30.8 |
| residual update | 582,502 | +1,550.1 | +1,550.1 | +36.7 |
| result path | 63,167 | +2,131.3 | +2,131.3 | +46.9 |
| column, vector and z delays | 57,344 | +2,654.4 | +2,654.4 | +36.7 |
| preprocessing post-path | 25,790 | +1,562.4 | +1,574.1 | +30.8 |
| coordinate update | 17,120 | +1,389.9 | +1,389.9 | +30.8 |
| column store (45 register files) | 2 | +1,381.6 | +1,381.6 | -1.3 |
| symbol and z stores (24 register files) | 4 | +2,410.5 | +2,410.5 | +30.4 |
| rx queue (45 register files) | 12 | +2,150.5 | | -2.3 |
| lane glue, tags, entry delay | 60,802 | +1,989.4 | +2,390.6 | -10.0 |
| paths to the lane's outputs | | +1,626.7 | | +32.0 |

The lane's worst setup path runs from the fill-hit register through one
NOR2 to the write enable of all 45 column-store register files (+1,381.6 ps
before placement, with a 3.1 ns slew that placement buffers). The -10.0 ps
hold paths run from the lane's `abort_i` and `job_i` ports straight into
its input registers, because a unit timed alone has zero minimum input
delay. At the top level these ports are driven by registers. The -1.3 and
-2.3 ps paths run from a register to a register file's data input (50 ps of
hold against 47.7 ps of clock-to-output), which the flow's hold repair
after the clock tree buffers.

Place and route (`make pnr`) takes the single-lane build (`LDG_CFG_PNR`,
a channel buffer of 32 bundles) through the stock OpenROAD flow on ASAP7
from `syn/pnr/config.mk` and `syn/pnr/constraint.sdc`: a 3.0 ns clock,
corners WC and BC, separate minimum and maximum delays on every port but
the clock, no timing exceptions, and the wrappers' macros
placed with their LEF and liberty views. `syn/pnr/check.py` fails a block
unless every net is routed, the router reports no DRC violation and setup
and hold slack are non-negative at both corners. The single-lane build is
far past 40,000 cells, so the channel buffer runs whole at 32 bundles and
the lane runs part by part (`PNR_LANE_PARTS`) at 4 antennas
(`LDG_CFG_PNR_LANE`). The antenna count sets the width of the lane's
vector paths and stores, so the parts at 4 antennas carry only their
antennas (the inner product has 367 port bits instead of 4,687, and the rx
queue keeps its 1,024 bits in flip-flops instead of 45 register files).
The lane testbench runs at this build too (`make test-lane-pnr`). The port delays are taken from
the clock at one of the block's own register clock pins, so that after the
clock tree the neighbouring blocks' launch and capture see the same
insertion delay. The maximum is 600 ps on every port, the minimum 30 ps on
inputs (the launching flip-flop's fastest clock-to-output) and -50 ps on
outputs (a register file's hold). The clock port is placed in the middle
of the die's bottom edge (`syn/pnr/io.tcl`). The runs below are on the
current RTL, except the channel buffer's last finished figures and the
inner product's, and ran on a machine shared with a synthesis and other
builds.

| block | size | cells after synthesis | macros | result |
| --- | --- | --- | --- | --- |
| coordinate update (`ldg_lane_update`) | 4 antennas | 12,788 | none | passes: 13,856 of 13,856 nets routed, 0 DRC violations, setup +567.2 ps (WC) and +1,555.7 ps (BC), hold +48.8 ps (WC) and +27.2 ps (BC), clock insertion 118 to 154 ps (WC), 72 minutes, 6.0 GB |
| pass tags (`ldg_lane_tags`) | 16 stages | 925 | none | passes: 1,906 of 1,906 nets routed, 0 DRC violations, setup +1,633.6 ps (WC) and +1,726.6 ps (BC), hold +27.6 ps (WC) and +22.4 ps (BC), clock insertion 113 to 132 ps (WC), 15 minutes, 1.4 GB |
| rx queue (`ldg_lane_rx_queue`) | 4 antennas | 5,486 | none | passes: 5,655 of 5,655 nets routed, 0 DRC violations, setup +1,736.7 ps (WC) and +2,088.4 ps (BC), hold +83.0 ps (WC) and +24.7 ps (BC), clock insertion 123 to 147 ps (WC), 41 minutes, 4.7 GB |
| channel buffer, current RTL | 32 bundles | 74,866 | 24 fakeram7_256x256 | clock port at the middle of the bottom edge: hold after the clock tree -228.5 ps before repair, at the macros' write data behind the registered request stage, repaired to +20.0 ps with 4,441 buffers. Global placement took 51 minutes. Stopped in global routing while it cleared overflow in its extra passes, to leave memory to the top level's timing |
| channel buffer, RTL before its request stage | 32 bundles | 66,875 | 24 fakeram7_256x256 | with the current SDC: hold after the clock tree -112.8 ps before repair (-953.8 ps with the earlier SDC), repaired to +20.0 ps with 10,651 buffers. After the clock tree setup +527.7 ps (WC) and +1,194.7 ps (BC), hold +39.8 ps (WC) and +12.8 ps (BC), clock insertion 820 to 1,156 ps (WC). Stopped in global routing at extra pass 9 of 30 (5.1 GB) |
| inner product (`ldg_lane_dot`) | 4 antennas | 37,052 | none | current RTL (367 port bits, was 4,687): through global routing, then stopped in detailed routing at 20% with 0 violations (9.8 GB) to leave memory to the top level's timing. With 2,048-bit paths it had stopped in detailed routing with 2,172 violations after the first pass (11.8 GB) |
| residual update (`ldg_lane_resid`) | 4 antennas | 34,292 | none | through global routing, stopped at the start of detailed routing for the same reason |
| post-path, result path | 4 antennas | | none | not run on the current RTL |

`make pnr-gates` runs the channel-buffer testbench at `LDG_CFG_PNR` on the
channel buffer's synthesized netlist, abort logic included, and starts the netlists of the channel buffer, the coordinate
update, the rx queue, the inner product and the result path from X in
Icarus. On the current RTL the channel buffer's netlist (75,348 cells)
passed all 254 checks of its testbench, and every control output of the
five netlists was known after reset. `make pnr-gates` also synthesizes `ldg_top` at
`LDG_CFG_GATES` (one lane, 32 bundles, 16 antennas), runs the top-level
case `gates_mmse_short` (an MMSE job of four REs with four 16-QAM layers,
checked by the model) on its netlist in Verilator and starts that netlist
from X in Icarus. `make test` runs the same case on the RTL
(`test-top-gates-rtl`) together with ten cases of this build's own: B of
32 and 64 rejected with `ERR_ANTENNAS`, box, downlink and input saturation
at B = 16, bundle ranges of the 32-bundle buffer (also ranges that would
fit only if cut to fewer bits), SPLIT written to 0 and above the bundle
count, and SPLIT back at its reset value after a reset in mid-traffic. All
eleven pass on the RTL. The netlist case has not run yet (see Known issues).

Before the register stages `make ci` took 24, 27 and 23 minutes in three
runs on an 8-core machine. On the current tree `.ci/run` passed on a clean
clone restricted to two cores in 66 minutes (`formal` 1,660 s, of which
`order:progress` took 918 s and `order:drain` 788 s, `test` 1,290 s, of which
`test-top` took 999 s). The unit testbenches compile their C++ at `-O0` and
the top-level testbench at `-O1`, because their builds take far longer than
their simulations.

## Known issues

- `make ci` takes 66 minutes on two cores against the 60-minute target,
  timed with the machine's other six cores running synthesis. The proofs
  alone fill both cores for 28 minutes, and the two longest
  (`order:progress` and `order:drain`) take 28 of its 55 CPU-minutes.
- Bundles of 1 and 2 subcarriers miss 0.31 RE/cycle (0.0817 and 0.1610
  with the channel preloaded), because every visit needs its own fill
  through the channel buffer's one port and a lane holds at most four
  bundles. With three slots streamed back to back, 4-subcarrier bundles
  also miss it (0.3048 with shared bundle indices, 0.3095 with disjoint
  ones), because the next slot's channel writes take the buffer's port
  from the fills. `make perf` checks the 12-subcarrier cases only.
- `make synth` misses its pass criterion after two attempts on the current
  RTL, because the paths between units have not been timed. The lane meets
  setup (+1,381.6 ps) and misses hold before hold repair by 10.0 ps at
  input ports timed alone and by 2.3 ps at register-file data inputs. The
  top level's synthesis took 1 hour 41 minutes and 4.1 GB in an earlier
  run. Of the two runs on the current RTL, one ended before its timing
  step finished, and in the other the kernel stopped the synthesis for
  lack of memory after 68 minutes, on a machine shared with other runs. A
  rerun was still in technology mapping when this list was written. The
  last top-level timing, on the RTL before the register stages, missed
  3.0 ns before placement on three paths, each dominated by one net that
  spans many loads: the channel buffer's macro address (one AOI21 driving
  the address pins of 160 macros, -2,809.2 ps), the reorder buffer's write
  decode from a lane's result valid (45 loads, -969.4 ps) and the channel
  buffer's fill row register driving all eight lanes (1,804 fF, -369.0 ps).
  The RTL now registers the SRAM request by the macros (one copy of
  request, write enable, address and write data per group of four macros),
  gives every lane its own fill register, registers the reorder grant
  before the bank write and registers every lane input. The channel buffer
  alone now has +1,238.3 ps before placement
  (`make synth-unit SYNTH_TOP=ldg_chan_buf`), but the paths between units
  are only timed by `make synth`, which takes about two hours.
- Hold before the clock tree is -2.3 ps at the lane's register-file data
  inputs (it was -50.0 ps before the lane's input registers) and was
  -2.3 ps in the output side in the last top-level run. The flow's hold
  repair after the clock tree buffers such paths, and it has not been run
  on the full design.
- `make pnr` fails after two attempts on the current RTL. The coordinate
  update, the pass tags and the rx queue at 4 antennas are routed clean
  (table above). The channel buffer at 32 bundles stopped twice in global
  routing while it cleared overflow, after hold repair after the clock
  tree (-228.5 ps repaired to +20.0 ps). The inner product at 4 antennas
  reached 20% of detailed routing with 0 violations before it was stopped,
  and its last run was stopped in global placement for lack of memory. The
  residual update reached the start of detailed routing. The post-path and
  the result path have not been run on the current RTL, and the lane's
  glue, delays and stores are not among the routed parts. The clock
  insertion delay stays near a third of the period (820 to 1,156 ps at WC
  in the channel buffer before its clock port was moved): the register
  tree is delayed to match the macros spread around the die edge. Shorter
  tree settings are in `syn/pnr/config.mk` but took only about 45 ps off in
  a trial. The clock port is now placed in the middle of the bottom edge.
- The top-level case has not been run on a netlist, because the synthesis
  of `ldg_top` at `LDG_CFG_GATES` has never finished. It was stopped four
  times in technology mapping, at up to 5.4 GB, and twice before it, to
  leave memory and cores to the other runs on a shared machine. The other checks of
  `make pnr-gates` pass on the current RTL.
- Several control registers steer wide selects from one flip-flop each,
  against the rule of about 130 pins per copy that the lane follows: the
  reorder buffer's bank grants (each gates 2,585 payload bits), its read
  bank and output-word registers (about 2,585 select pins each), the
  output router's half select (1,928) and the formatter FIFO's read-ahead
  pointers (about 1,050). The top level has not been timed on the current
  RTL, so no slack is known for these nets.
- A few assertions still restate the definition of the signal that they
  check, so they cannot fail: in `ldg_ingress` that received vectors and
  layer symbols are never valid together and that an offered RE or column
  has a valid job, in `ldg_dispatch_admit` that a commit and a
  preprocessing request never meet, in `ldg_ctx_seq` that a pass names the
  context of its phase, and in `ldg_dispatch` that nothing commits during
  an abort. The checks of the engine, ingress, admission, context
  sequencer, channel buffer, router and output buffer that restated their
  definitions were rewritten against state of their own, and each was
  shown to fire on a planted fault in a copy of the design.
- Two abort gates are reached by no test, so a fault that removes either
  would go unnoticed: the router's `!abort_i.slots[rel_i.slot]` term
  (neither the output-side test nor the reorder buffer offers a release of
  an aborted slot) and the abort term of `pre_fire` in
  `ldg_dispatch_admit` (no test starts a preprocessing request in the
  first cycle of an abort).
- The reference model takes a start-of-job beat of the next job that
  arrives in the middle of a job as ordinary data, while the interface
  (Errors) has the ingress hold it and complete the current job with
  zeros. No case sends that stimulus, so this rule is checked by the
  ingress unit test only.
- Verilator reads a bit select beyond a power-of-two-wide vector modulo its
  width, which can hide an indexing fault. The planted fault m029 passed
  the reorder tests that way until an assertion on the round robin's
  winner was added.
- No top-level case aborts a job while a bundle is in preprocessing or
  clears ENABLE during a descriptor fetch, because the top-level
  testbench cannot place either event. The lane tests `abort_pre` and
  `abort_pre_downlink` and the engine tests of a stopped ring cover both.
- The macro models return the old word when the same word is read and
  written in one cycle, and unknown data in a cycle without a read, as the
  platform's own Verilog models do. No liberty or LEF file of the platform
  states either behavior.
- The lane's result FIFO (4 x 2,594 bits) and the reorder buffer's three
  output words (3 x 2,585 bits) are register arrays over 4,096 bits. Tiling
  four words onto 32-word macros would be larger, so synthesis keeps
  arrays of at most four words as flip-flops.
- The admission bound of 160 cycles holds while no finished context waits
  more than one loop turn for a result-FIFO credit. Each further retry on a
  lane can delay that lane's queued REs by one more turn. Only latency
  grows, and nothing is lost or reordered (architecture, Admission
  control). The dispatcher's assertion allows one turn per retry.
- With the abort free, the ordering, ownership and drain claims are
  bounded proofs (depths 38, 16, 32 and 22), because the induction
  invariants describe the design without an abort.
- Progress is proved as four stage bounds (a context's passes, the result
  FIFO head, the result write and the release of the oldest written RE),
  not end to end. The wait from admission to the first pass, the emit
  retries and the wait behind older REs are not bounded by a proof. A
  cover task reaches a finished context that misses its result credit on
  two turns in a row, because a credit returns 17 cycles after the emit
  decision, one more than a loop turn, and another context can take it
  first. The end-to-end figure of 2,368 cycles at the proof size, which
  counts one retry, therefore does not bound the design. Simulation checks
  progress through the admission-bound assertion, the reorder buffer's
  assertions and the watchdogs.
- The proved release bound assumes at most four cycles of output
  backpressure in a row, so it has no concurrent copy in the RTL. The
  result-FIFO bound has one in `ldg_reorder` for any lane count (a result
  waits at most `num_lanes` cycles), and the pass bound follows from the
  context sequencer's assertions.
- Verilator 5.052 never counts a branch that ends in `return`, so the
  helper functions in `ldg_pkg` and the saturating helpers of the lane
  show uncovered branches although every test takes them. They are
  counted as uncovered, not excluded.
- The ordering proof's lane stand-in has no preprocessing post-path or
  table write-back.
- The dispatcher testbench's stand-in for the channel buffer returns a
  fill's first row one to three cycles sooner than the buffer's four cycles
  and serves one fill at a time, so the dispatcher's admission-wait figure
  in `make test-dispatch` is measured with faster fills. `make perf` runs
  the real buffer, where the admission-bound assertion is checked.
