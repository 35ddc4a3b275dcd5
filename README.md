# Ladoga-MIMO

Ladoga-MIMO is a 64-antenna, 16-layer massive MU-MIMO uplink soft-output
detector and downlink regularized zero-forcing precoder for OFDM, in
SystemVerilog. It equalizes by optimized coordinate descent (MMSE or
box-constrained) and produces max-log LLRs for QPSK to 256-QAM. Eight
identical lanes, each interleaving 16 subcarrier contexts through a 16-stage
loop, run at 333 MHz in one clock domain on ASAP7.

```
 rx vectors  (AXIS 1024) --+                                      +--> reorder --> demapper -------+--> LLRs / symbols (AXIS 512)
 layer symbols (AXIS 512) -+--> ingress --> dispatcher --> lane x8 --+              precoder out ---+--> precoded vectors (AXIS 1024)
 channel     (AXIS 1024) ----> ingress --> channel buffer --fill x8--^
 APB4 <--> job engine <--> AXI4 manager (descriptor ring, completion records), job parameters to every unit
```

The ingress assembles the stream beats of each job, the channel buffer holds
288 bundles of channel columns in SRAM, and the dispatcher hands REs to the
lanes by bundle. The reorder buffer puts the lanes' results back into
subcarrier order for the demapper or the precoder output. The job engine
reads 64-byte descriptors from a ring in memory and writes a completion
record for every job.

Release 1.0 is not marked. The ID register reads 0x4C440100 (version 1.0).
Every feature of the requirements is built, every lane part is routed
clean, and the netlist of the whole block passes its top-level case and
leaves reset from X. The channel buffer routes with no DRC violation but
misses hold at the fast corner by 24.6 ps (Known issues). `make synth`
passes on the current RTL.

## Features

- Uplink MMSE or box-constrained equalization, or downlink RZF precoding,
  chosen per job by its descriptor.
- 1 to 16 layers, 1 to 8 iterations, 16, 32 or 64 active antennas, bundles of
  1 to 12 subcarriers, slots of up to 16 symbols.
- QPSK, 16-, 64- or 256-QAM per layer.
- Max-log LLRs with SINR scaling, a per-layer scale, 8-bit saturation and a
  programmable bit order, or equalized symbols with their SINR.
- 1,024-bit AXI4-Stream for received vectors, channel columns and precoded
  vectors, 512-bit AXI4-Stream for layer symbols and LLRs, a 64-bit AXI4
  manager for descriptors and records, and APB4 for registers and interrupt.
- Abort of every job in flight by one register write, after which new jobs
  run without a reset.
- One configuration struct sets the sizes. The shipped build has 64
  antennas, and smaller ones exist for layout and for the gate-level case
  (Architecture, Builds with fewer antennas).
- Every array over 4,096 bits is tiled from the platform's fakeram and
  fakeregfile macros behind the RAM wrappers, and simulated that way.

The design is in `rtl/` (file list `rtl/ldg.f`, top `ldg_top`), the
testbenches, reference model, cases, proofs, cover points, gate-level checks
and planted faults in `dv/`, the synthesis and layout set-up in `syn/`, and
the register header in `sw/include/ldg_regs.h`. The documents in `doc/` are
the Interface specification, the Arithmetic specification, the
Architecture, the Design review, the Test plan and Implementation.

## Build and test

The test command, which CI runs through `.ci/run`, is

```
make ci
```

It needs Verilator 5.052, slang 11, Yosys with `read_slang`, SymbiYosys
with Yices and Bitwuzla, and Python 3 with NumPy and SciPy. Job counts
follow `nproc`. Synthesis and layout need the OpenROAD flow with ASAP7.

| target | what it does |
| --- | --- |
| `make ci` | `formal`, `lint` and `elab` side by side, then `test`, then `mutants` and `coverage`, each logged under `build/ci/`, ending with one line of passed and failed targets |
| `make lint` | Verilator `-Wall` and slang on every shipped build, and the generated tables against their generator |
| `make test` | every unit testbench and the top-level cases of group `ci` from random initial state, assertions on. Cases in `dv/top/known_failing.txt` do not fail it |
| `make elab` | Yosys reads the design with the macros as black boxes and fails on a latch, a combinational loop or an undriven or multiply driven net |
| `make formal` | SymbiYosys proofs of ordering, channel ownership, abort drain and progress at two lanes and four contexts |
| `make mutants` | each planted fault of `dv/mutants/table.tsv` on a copy of the design against the test that must catch it |
| `make coverage` | fails below 90% of the lines or branches of `rtl/` or on a cover point of the test plan never hit |
| `make perf` | throughput and latency at U = 8, K = 3, B = 64, channel preloaded and three slots streamed (outside CI) |
| `make accuracy` | BER and precoder error of the RTL against float64 references (outside CI) |
| `make soak` | random top-level cases of group `soak` (`SOAK_CASES`, 300 by default) (outside CI) |
| `make synth` | the full design through synthesis on ASAP7, timed before placement (outside CI) |
| `make pnr`, `make pnr-gates` | place and route of the single-lane build part by part, and the gate-level checks (outside CI) |

## Measured results

The synthesis, layout and gate-level runs are described, with every figure
of each, in Implementation. The accuracy figures are from the RTL before
the register stages, which changed no arithmetic, and every top-level case
checks each output bit against the model.

| figure | target | measured | commit | make target |
| --- | --- | --- | --- | --- |
| throughput, U = 8, K = 3, B = 64, MMSE, 12-subcarrier bundles, one slot of 14 symbols x 96 bundles with its channel preloaded, REs over the cycles from the first received-vector beat to the last LLR beat | >= 0.31 RE/cycle | 0.3266 RE/cycle | 6fb7794 | `make perf` |
| the same over three streamed slots, shared / disjoint bundle indices, the middle slot's REs over the cycles between the last output beats of the first and second slots | >= 0.31 RE/cycle | 0.3281 / 0.3285 RE/cycle | 6fb7794 | `make perf` |
| worst latency, last input beat to last LLR beat, preloaded / shared / disjoint | <= 640 cycles | 543 / 553 / 553 cycles | 6fb7794 | `make perf` |
| uncoded BER gap to float64 at 10^-2, 64 x 8 Rayleigh, 16- and 64-QAM, MMSE and box | <= 0.2 dB | 0.00 dB in all four cases (10,080 REs per point) | 78261eb | `make accuracy` |
| precoded vectors against the float64 precoder | <= -40 dB | -63.0 dB mean, -53.6 dB worst vector (10,080 vectors) | 05ac45a | `make accuracy` |
| `make ci` wall time, clean clone through `.ci/run`, two cores (`taskset -c 0,1`) | about half an hour | 31 min 23 s (`formal`, `lint` and `elab` 641 s, `test` 675 s, `mutants` and `coverage` 574 s), beside a layout and a gate-level synthesis on the other six cores | 78ee367 | `make ci` |
| line and branch coverage of `rtl/`, cover points | >= 90% each, every point | 97.0% lines, 98.6% branches, 48 of 48 | 782b1cd | `make coverage` |
| planted faults | 30, at most two waived | 42 killed, 4 proved equivalent (m018, m053, m054, m055), none waived | 782b1cd | `make mutants` |
| ordering and channel ownership | proved | by induction (depths 2 and 8) with the abort inactive, bounded with it free (ordering 38, ownership 16, drain 32 and 22) | 3a18831 | `make formal` |
| progress of an admitted RE | proved within a bound | four stage bounds by induction (depth 2), no end-to-end bound | 3a18831 | `make formal` |
| random soak | | `soak_000` to `soak_999` pass, 778 s with `SOAK_JOBS=4` | f97f83d | `make soak` |
| full design, worst setup at WC before placement | >= 0 ps at 3.0 ns | +505.4 ps top level (ingress), +1,277.6 ps lane alone, +1,370.4 ps to the outputs | fb9de34 | `make synth` |
| the same, worst hold at BC | >= 0 ps | passes outside the counted class (register to macro write data, worst -2.3 ps) | fb9de34 | `make synth` |
| coordinate update, pass tags, rx queue, inner product, residual update, post-path, result path, each at 4 antennas (`LDG_CFG_PNR_LANE`) | every net routed, no DRC violation, no negative setup or hold slack at WC and BC | each passes | 370089b, a40e9e6, 370089b, 5844d21, 83a257f, 83a257f, 5844d21 | `make pnr-lane-<part>` |
| rest of the lane, 4 antennas | the same | passes, setup +1,373.7 ps, hold +13.1 ps (BC) | 738373b | `make pnr-lane-rest` |
| fill row and layer tables, 4 antennas | the same | passes, setup +1,464.4 ps (WC), hold +19.6 ps (BC) | fcd9e89 | `make pnr-lane-tables` |
| column, symbol and z stores, 4 antennas | the same | passes, setup +855.2 ps (WC), hold +13.9 ps (BC) | cad6720 | `make pnr-lane-stores` |
| channel buffer, 32 bundles, 16 antennas | the same | misses hold at BC by 24.6 ps (RAM write data); every net routed, no DRC violation, setup +560.1 ps (WC), hold +11.0 ps (WC) | 78ee367 | `make pnr-chan-buf` |
| `ldg_top` netlist at `LDG_CFG_GATES`, case `gates_mmse_short` and reset from X | passes one top-level test, every control output known | passes, every control output known | 4e07d4a | `make pnr-gates-top` |
| channel buffer netlist at 16 antennas, its testbench and reset from X | every control output known | 260 of 260 checks, every control output known | 78ee367 | `make pnr-gates-chan-buf` |
| lane parts' netlists at 4 antennas, reset from X | every control output known | known in the coordinate update and rx queue, inner product and result path, post-path, layer tables, rest of the lane | 83a257f, 5844d21, 83a257f, fcd9e89, 738373b | `make pnr-gates`, `make pnr-gates-lane-<part>` |

## Known issues

- Bundles of 1 and 2 subcarriers miss 0.31 RE/cycle, and 4 subcarriers miss it with streamed slots, because every visit needs its own fill through the channel buffer's one port. With slots of 14 symbols x 96 bundles (`make perf`, 6fb7794), 1, 2 and 4 subcarriers give 0.0813, 0.1602 and 0.3142 RE/cycle preloaded, 0.0784, 0.1543 and 0.3023 over three streamed slots on shared bundle indices, and 0.0791, 0.1571 and 0.3078 on disjoint ones.
- Hold before the clock tree misses by up to 2.3 ps at register-file write data (7,243 pins at the top level and 2,048 in the lane on fb9de34), because 50 ps of macro hold meets about 47.7 ps of clock-to-output. `make synth` counts them apart for the layout's hold repair, but no layout of the full design shows it.
- The channel buffer misses hold at BC by 24.6 ps (total -177.2 ps) from the RAM wrapper's write-data registers to the macros, because the clock tree reaches the macros about 75 ps after those registers and the hold repair's 20 ps margin was lost on the routed wires. It was run twice on its die sized to the RAM array, and the 50 ps margin that let the stores pass has not been tried on it (Implementation, Place and route).
- The context sequencer's check that no RE is pushed during an abort and the quarter tracker's check that an allocation and a use never meet cannot fail on their own, because they restate rules of the admission.
- A planted fault that counts an aborted job as recorded when its record write starts passes the engine testbench, because ABORT_DONE also waits for an idle record writer (worked out cycle by cycle, not proved).
- An early ABORT_DONE while ARVALID or AWVALID waits is caught by the engine testbench alone, because the engine's assertion counts a burst as open only from its address handshake.
- An aborted job's record is checked with two input counts as a range and its output saturations, SINR means and zero columns within bounds, because the interface specification leaves them open.
- The agreement checks between copies of a steering register catch only an edit to one copy, because every copy has the same expression.
- The demapper and the precoder output write one stage of valid and side data that nothing reads, and the ingress's `started` field is read only by its testbench. Synthesis removes them.
- The top-level testbench subtracts invariant misses in saturated components of t, which a change in the model's miss count could break silently.
- Verilator reads a bit select past a power-of-two vector modulo its width, which can hide an indexing fault (m029 passed that way until an assertion was added).
- The residual invariant holds only while t does not saturate, which a badly conditioned downlink can cause, so the testbenches leave saturated components out of it (Arithmetic specification, Ranges).
- The lane case `downlink_clamp` runs at 64 antennas only, because no 4-antenna channel can drive G below -256.
- No top-level case aborts during preprocessing or clears ENABLE during a fetch, because the testbench cannot place either event. Lane and engine tests cover both.
- The macro models' old word on a same-cycle read and write, and unknown data without a read, follow the platform's Verilog models, because no liberty or LEF file states either.
- The result FIFO (4 x 2,594 bits) and the reorder output words (3 x 2,585 bits) are flip-flop arrays over 4,096 bits, because tiling four words onto 32-word macros would be larger.
- The admission bound of 160 cycles holds only while no finished context waits more than one loop turn for a result credit, because each retry delays a lane's queue by one turn (Architecture, Admission control).
- With the abort free, the ordering, ownership and drain claims are bounded (depths 38, 16, 32 and 22), because the induction invariants assume no abort.
- Progress is proved as four stage bounds, not end to end (2,368 cycles at the proof size), because a context can miss its result credit on two turns in a row.
- The proved release bound has no concurrent copy in the RTL, because it assumes at most four cycles of output backpressure in a row.
- Helper functions ending in `return` show uncovered branches, because Verilator 5.052 never counts such a branch. They are not excluded.
- The ordering proof's lane stand-in has no preprocessing post-path or table write-back, so neither is in that proof.
- The dispatcher testbench's channel-buffer stand-in fills one to three cycles faster than the buffer, so its admission-wait figure is optimistic. `make perf` checks the bound on the real buffer.
- `ldg_cmul`, `ldg_demap_layer`, `ldg_ingress_align`, `ldg_lane_delay` and `ldg_aborted_slots` have no assertions, because the first four are checked bit for bit through the model and the last serves other units' assertions.
- Planted fault m052 (the LLR formatter's pack keeps one unit past each layer's last) is not in the table, because the extra unit is always zero, so no test at the ports can kill it, and the scoped proof compares keep flags, which differ.
- The random soak does not reach channel-stream errors in cases that hold each job's received vectors for its channel, foreign start beats or error responses in an epoch that ends in an abort without a reset, the completion ring's 16-bit wrap (CPL_PROD restarts at 0 after a reset), or a tag reused after an abort, a rejection or an input timeout, which only the directed `tag_leftover_*` top-level cases reach.
- After a job is aborted, rejected or ended by the input timeout, a later job with its tag must not send input before its descriptor is accepted, and late beats of the ended job must arrive before then (Interface specification, Cancelled tags). The block cannot tell the two jobs' beats apart by tag, so input sent early for the later job is dropped, and that job then waits for its first beat until the input timeout or an abort ends it.
- The soak puts two ERRORs into one poll only as a record write error with the rejection behind it (`soak_525`), never as the two records of one descriptor rejected twice, because no seed of `soak_000` to `soak_999` times them into one poll.
- The input timeout is not tested with a left-over beat dropped while the block holds TREADY low for the waiting job, because the top-level testbench cannot place a beat inside the block's own stall, nor with a cancelled-tag beat inside a job that has taken its first beat. Three planted timeout faults of the Test plan (the idle count not cleared, the count not restarted by the timeout's own cut, a waiting cancelled-tag beat left to the ordinary drop) fail no case, because each is masked at the ports by another restart or drop (read from the framer, not proved).
- A bundle none of whose columns arrived before its job's channel input ended takes the exponent of the last channel beat taken, which the interface specification does not define. Its columns are zero, so no output depends on it.
- `ldg_top` builds only with `axi_req_t` and `axi_rsp_t` of the package's field layout, because the descriptor fetch and record writer use those channel types directly.
