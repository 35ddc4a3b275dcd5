# Lane testbench

The testbench drives one `ldg_lane` the way the dispatcher and the channel buffer do. A small
sequencer model owns the 16 contexts and issues one pass per cycle for the context that owns the
phase, admits the rx queue head into a free context once its quarter is ready, runs preprocessing
passes in free phases, and keeps result-FIFO credits, falling back to `PASS_EMIT` when it has none.
A fill model streams bundle rows on the fill bus with random gaps and with rows addressed to other
lanes. Every result is checked bit for bit against `ldg_arith_pkg` by sequence number, and every
layer-table write-back against the model's preprocessing.

The model checks the residual invariant (r = y_a - H z, or t = H v, within n_pass / 2 + 1 LSBs)
after every pass of its own. On the lane side the invariant is checked through the final z (or t),
and box results are checked against the box radius.

On the downlink the invariant holds only while t does not saturate (Arithmetic specification,
Ranges), so the testbench replays the model's passes of every downlink RE one at a time. A
component of t where the model's value differs from the unsaturated sum t + Q_r has saturated,
and it leaves the invariant for the rest of the RE, both in the model's passes and in the lane's
final t. Every other component is checked after every pass. The replay must end on the model's
own t and v, and a differing component must be the saturated sum, or the test fails. The
bit-exact comparison still covers every bit of t, saturated or not.

Stimulus is generated in SystemVerilog from a named seed per test (the test name hashed). Channels
are Rayleigh-like columns built from sums of uniforms, received vectors are H x plus noise for
random QAM symbols, aligned by the model's ingress rule.

## Running

`make test-lane` builds the testbench into `build/lane_dv/` and runs every test in its own
simulation from random initial state. One test runs with `+test=NAME` and all of them in one
simulation with `+test=all`. `+trace` prints every pass and fill row.

`make test-lane-pnr` builds the same testbench at `LDG_CFG_PNR_LANE`, the four-antenna lane that
is placed and routed, into `build/lane_pnr_dv/` and runs it the same way. The file list
`dv/lane/tb_pnr.f` selects it with `+define+TB_PNR_LANE`. Both targets are part of `make test`.
Coverage is collected from the full-size lane only.

## Tests

| test | what it covers |
| --- | --- |
| model_sanity | model only: detected symbols against the sent ones at 30 dB (MMSE and box), box radius equal to alpha in symbol units, H^H t along s on the downlink |
| layers_1 | one layer, three iterations and one iteration, single-pass REs |
| layers_16 | sixteen layers in a quarter pair |
| antennas_16, antennas_32, antennas_64 | each antenna count |
| iterations | eight jobs with 1 to 8 iterations, slots reused as jobs retire |
| full_load | all 16 contexts busy with a pass in every cycle for at least 384 cycles |
| bundles_two, bundles_four | contexts from two bundles (12 layers) and four bundles (5 layers) at once |
| fill_while_read | 24 bundles through the four quarters, fills with gaps while other quarters are read |
| recip_corners | constructed columns whose norms sit at exact powers of two and at the top reciprocal table entry |
| zero_columns | zero columns and columns whose norm rounds to zero |
| full_scale | full-scale line-of-sight columns, a weak column and full-scale received components |
| backpressure | result FIFO out of credit most of the time, so most results leave through `PASS_EMIT` |
| two_jobs | four random MMSE jobs through both job slots |
| random_a .. random_d | random jobs, backpressure and fill gaps on fixed seeds |
| box, box_zero_column, box_recip_corners | uplink box mode |
| downlink | downlink precoding with the norm pass |
| downlink_clamp | downlink, 16 layers at B = 64, where G of a pass falls below -256 and S' - G rises above 256, so that both the lower saturation of G and the upper clamp of the operand D are used. The first 15 columns are weak Rayleigh-like columns (0.7 per component) and the last is full scale, and every symbol component is full scale (+-16, which is S' at s_shift 0). After the weak layers' first passes the model's t is known, and the last column takes, on each antenna, the full-scale sign opposite to t's I and Q parts, so its first G_I is -4 (abs(t_I) + abs(t_Q)) summed over the antennas and divided by B, while its symbol's I part is +16. The testbench replays the model's passes of every RE and fails unless G goes below -256 before its saturation and S' - G above 256 before the operand's. Its two bundles reach -299 and -351 without saturating t, so the residual invariant still holds. |
| downlink_saturation | downlink, 16 layers at B = 64 and three iterations, on a channel close to rank one: every column is full scale on antenna 0 (+-4 in each part, signs drawn per layer) and weak elsewhere (0.25 per component). Each layer's symbol is full scale along conj(h_u) on antenna 0, turned by the same random quarter turn for every layer of an RE, so the first steps clamp v at 16 and add up on antenna 0 until t saturates there. The testbench fails unless every RE saturates t, checks every result bit for bit and leaves the saturated components out of the invariant. In both builds each RE saturates one component of t, and the log reports that none of them saturates the precoder output at the test's amplitude target. |
| mixed_modes | MMSE, downlink and box jobs back to back |
| exponent_extremes | the exponent paths of preprocessing at their limits, on Rayleigh channels whose exponents are moved after the stimulus is built (the lane sees them only in c, k_reg and the SINR exponent). Two MMSE and two box jobs put c near +250 and -250, so w_exp and rho_exp clamp at 127 and -128, the box radius is 0 or 32767, and R_reg saturates or vanishes. Two MMSE jobs and one downlink job pick each bundle's e_h so that k_reg lands on 36, 20, -16 and 0 (even reg_exp) or 21, 37, -17 and -15 (odd), the edges of the regularizer's alignment. The testbench fails unless at least eight entries have a clamped exponent and eight box entries a radius at 0 or 32767. |
| refill_after_emit | a quarter refilled in the cycle after its last user's emit pass |
| idle_fields | random field values on `PASS_NONE` commands, except first, which drops the rx queue head |
| residual_headroom | box mode, 64-QAM, two layers, eight iterations: h1 is 1 on antennas 0..62 and -1 on antenna 63, h2 is 3.1 on antenna 63 only, and both layers send level 7. The first step leaves 21.4 on antenna 63, beyond a Q4.11 residual. Besides the bit-exact check, both z must come out within 0.05 of 7/sqrt(42) in unit power, checked in real arithmetic. The case works in level units (z of 7.0 is level 7, c = -3), so the box radius of 8.64 levels leaves the solution inside the box. |
| abort_passes | abort of both job slots with 14 or more contexts busy and REs queued, then two more jobs in the same slots |
| abort_table | abort while a layer-table write-back waits for the buffer, then two more jobs |
| abort_result_full | abort with the result FIFO full and never taken, so the lane drops the results itself, then two more jobs |
| abort_pass_entry | abort in the cycle an emitting pass of the aborted slot arrives on `pass_i`, with the rx queue and the result FIFO empty, so that only passes in flight keep the lane busy; the pass's result must be dropped, then two more jobs |
| abort_pre, abort_pre_downlink | abort after three of the eight PRE passes of an MMSE (or downlink) bundle whose layer 0 is a zero column and layer 1 a weak column (the Rayleigh column scaled by 2^-6). The PRE pass of layer 3 is held for 24 cycles first, so the three passes have left the post-path. Clean bundles of the jobs after the abort are preprocessed on the lane (MMSE with six layers, or downlink with two layers at B = 64) and their write-backs must carry their own zero-column count and s_shift. The testbench checks that its stimulus would show figures carried over: the cut passes hold a zero column, and in the downlink case at least one clean downlink bundle would get another s_shift if the weak column's L_x counted. |
| slot_reuse | a job slot reloaded with a job of other mode and layer count, whose first fill row reaches the lane one cycle after the new parameters, the least the lane allows (checked) |

In the abort tests the sequencer model frees the aborted contexts, drops the queued REs with `PASS_NONE` commands that have first set and reuses no quarter until the lane reports idle. The lane registers the abort, so a result or write-back of an aborted slot offered in the first cycle of the abort is taken and dropped, as the reorder buffer and the channel buffer do. From the second cycle on none may be offered, the lane must not be idle in the first cycle, it must be idle within 48 cycles with every result credit back, and the jobs after the abort are checked bit for bit.

Every other test refills a quarter no earlier than 16 cycles after its last user's emit pass.

## Reduced build

A lane built for fewer antennas computes exactly what the full lane computes when the antennas it
lacks are zero (Architecture, Builds with fewer antennas), so the reduced build runs the full
build's tests and checks every result bit for bit against the unchanged model. Every job keeps the
antenna count B of its full-size test (16, 32 or 64), and its channel columns and received vectors
are generated on antennas 0..3 with zero on antennas 4..B-1. The lane sees antennas 0..3 on
`rx_data_i`, and a column fill row carries the column in bits [127:0] with zero above. The precoded
vector's antennas 4..63 must come out zero, which the bit-exact comparison covers. The testbench
checks its own stimulus for a set bit above the build's antennas.

On the downlink the rx vector carries layer u's symbol in word u, so at four antennas only layers
0..3 can carry a symbol. Layers 4..15 of a downlink RE send zero there, and the model is given the
same zero symbols. Downlink jobs with more than four layers still run every layer's passes.

Some cases read differently at four antennas. In `downlink_saturation` antennas 1..3 are the weak
ones and only layers 0..3 carry a symbol, and t still saturates on antenna 0. In
`residual_headroom` h1 is 1 on antennas 0..2 and -1 on antenna 3 and h2 is 3.1 on antenna 3, so
the first step leaves 16.3 on antenna 3, still beyond a Q4.11 residual. `recip_corners` spreads each target norm over four antennas and shifts
targets above the four-antenna range down by powers of four, which keeps their form.

Two tests do not run at the reduced build:

| test | reason |
| --- | --- |
| model_sanity | It checks the model alone against the sent symbols, with eight layers on 64 antennas. It never drives the lane, and four antennas cannot separate eight layers. |
| downlink_clamp | No four-antenna channel reaches the clamp. G_I sums four antennas with abs(h) <= 4 per part and is divided by B, so it cannot pass -256 at B = 32 or 64 even with t at the rails. At B = 16 the eight parts of t must sum to more than 1,024 in magnitude, which needs a 2-norm of t above 362. Coordinate descent never increases v^H (H^H H / B + beta) v / 2 - Re(s'^H v), which starts at 0, and only layers 0..3 carry a symbol, so norm(t)^2 <= 2 B norm(s') norm(v_0..3) <= 2 x 16 x 2,048, and norm(t) stays within 256 up to rounding. |

