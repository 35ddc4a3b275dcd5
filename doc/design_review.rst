Design review
=============

The architecture was reviewed before any RTL was written, by reviewers who
had only the requirements and the plan. They worked concrete cases through
the plan and reported faults they could show. A second reading of the plan
against the requirements added DR9 to DR12. Each row gives the failing case,
its severity, the fix that was made and the test or run that covers it. The
last column names only tests that exist in this repository.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - A 12-RE visit at U = 8, K = 3 puts the bundle's fill and eight
       preprocessing passes on the admission path. The rx queue fills, the
       ninth RE blocks the in-order ingress and the other lanes starve, so
       throughput falls to 0.23 to 0.28 RE per cycle against 0.31.
     - high
     - Preprocessing runs once per bundle and job in the background as soon
       as the bundle is written, and its result is stored in the bundle's
       layer-table row. Fills copy columns and table. Visits are opened
       ahead of the stream, resident bundles are reused and a visit can be
       split over a second lane.
     - ``make perf`` (case ``perf_bundle_12``, and the three streamed slots
       ``perf_slots_shared_12`` and ``perf_slots_disjoint_12``), and the
       dispatcher unit test, which checks exactly U preprocessing passes per
       bundle and job
   * - DR2
     - With saturated input, a visit's REs start and retire together, so an
       RE queued behind a full lane waits a whole RE lifetime. The worst
       case is about 775 cycles against 640, and no queue depth meets both
       targets.
     - high
     - Admission control: an RE's last beat is accepted only when a reorder
       credit is free and its lane will start it within 160 cycles. A result
       FIFO per lane and two reorder write ports. Latency budget 590 cycles.
     - ``make perf`` (worst latency), top-level case
       ``admission_double_retry``, and the dispatcher's assertion that no
       RE waits longer than the admission bound (plus one loop turn for each
       further result-FIFO retry on its lane, as the architecture's
       admission section explains), active in every top-level case
   * - DR3
     - With 1-subcarrier bundles every RE holds a quarter and needs its own
       fill through the one-port buffer, so throughput is at most about 0.08
       RE per cycle. The requirement gives 0.31 without a bundle size.
     - high
     - The target is measured at 12-subcarrier bundles. Throughput for
       bundle sizes 1 to 12 is measured and published, and every size that
       misses 0.31 is listed as a known issue.
     - ``make perf`` bundle-size sweep (cases ``perf_bundle_1`` to
       ``perf_bundle_12``, and ``perf_slots_shared_1`` to
       ``perf_slots_disjoint_12`` for three streamed slots)
   * - DR4
     - MMSE at B = 64 with one layer 10 dB stronger and N0 = 0.25: p_u
       rounds above 1, 1 - p_u is negative and every LLR of the layer has
       the wrong sign. At N0 = 0.01 the regularizer is below half an LSB and
       rho_u divides by zero.
     - high
     - rho_u = (norm >> b) / reg, which equals p_u / (1 - p_u) exactly. The
       regularizer is added at the tree's full precision. rho_u is carried
       as mantissa and exponent, p_u is clamped below 1 and N0 = 0 is a
       malformed descriptor.
     - top-level cases ``up_strong_layer_n0_0p25``,
       ``up_strong_layer_n0_0p01`` and ``desc_n0_zero``
   * - DR5
     - A rejected descriptor's beats are already queued at the sources, so
       after a restart the next job takes them as its own. After an abort the
       rest of the aborted job becomes the next job's input.
     - high
     - Job tag and start-of-job flag on every input stream, checked by the
       ingress, which drops beats of cancelled jobs and resynchronizes on the
       next start-of-job flag. Mismatches are flagged in the record.
     - ingress unit test (wrong and cancelled tags, and the abort cases,
       in which the aborted jobs' remaining beats are dropped and the next
       job is taken exactly), top-level cases ``tag_stray_beat`` and
       ``desc_malformed_each``
   * - DR6
     - A reset after the AW handshake and three of eight W beats leaves the
       memory taking the next record's beats at the old address. Stale read
       data and half-sent stream vectors are taken as new data.
     - high
     - The block's reset is also the reset of its AXI4 and AXI4-Stream
       peers. Abort stops the block alone and completes open bursts. After
       reset the ingress drops beats up to the next start-of-job flag, and
       every port holds its ready and valid outputs low in reset and in the
       first cycle after it.
     - top-level cases ``reset_mid_traffic`` and
       ``first_cycle_after_reset``, reset in mid-traffic in the ingress and
       channel-buffer unit tests, aborts during a descriptor fetch and a
       record write in the job-engine unit test, whose bursts complete
   * - DR7
     - A Rayleigh bundle whose exponent puts the largest mantissa near full
       scale saturates norm >> 6 and mis-scales d_u by about 3x, and a
       full-scale line-of-sight column wraps the 36-bit tree.
     - medium
     - Channel mantissas are normalized per bundle by a power of two from
       the bundle's largest magnitude, folded into the regularizer, the box
       radius and the demapper weight. The arithmetic specification shows
       the ranges.
     - lane test ``full_scale``, top-level cases ``up_full_scale``,
       ``up_full_scale_los`` and ``up_weak_column``
   * - DR8
     - In box mode the sum, the clip and the delta chained in one stage take
       about 3.3 ns. Reading the column twice per pass needs two reads per
       cycle from one-read-one-write storage.
     - low
     - The clip and the delta are computed side by side and selected, in
       their own stages. The column is carried down the pipeline with its
       pass.
     - ``make synth-lane`` on ``ldg_lane_update`` (+862 ps at 3.0 ns), lane
       test ``full_load``
   * - DR9
     - Box mode, 64-QAM, B = 64: h_1 is 1 on 63 antennas and -1 on one,
       h_2 is 3.1 on that antenna only, both layers send 7. The first step
       should leave 21.4 on that antenna, but a Q4.11 residual saturates at
       16, the lost part never returns and layer 2 is sliced as 5.
     - high
     - The residual and t are 20 bits (Q8.11). Because coordinate descent
       never increases its objective, ``||r|| <= ||y|| < 181``, so no update
       saturates in exact arithmetic.
     - arithmetic specification, section Ranges, and lane test
       ``residual_headroom``
   * - DR10
     - Downlink, two orthogonal columns 30 dB apart: the weak layer's v'
       needs about 181 against a Q4.11 range of 16, and with a wider v' the
       sum t^H t wraps the 36-bit tree.
     - high
     - Each bundle's layer symbols are scaled by 2^-s_shift, derived from
       the largest d_u of the bundle, and the output normalization removes
       the scale.
     - top-level case ``down_weak_layer`` (bit-exact against the model) and
       the precoder accuracy run ``make accuracy``
   * - DR11
     - The start-of-job flag of job 5 is lost. The ingress drops all of job
       5, then drops job 6 because it is not the expected job, and every
       later job. Job 5 never completes, so no record or interrupt shows the
       error.
     - high
     - When the first beat of the next job arrives while the expected job's
       first beat is missing, the ingress holds it, completes the expected
       job with zero-filled REs and a flag, then takes the new job.
     - ingress unit test (missing start-of-job flag), top-level case
       ``tag_wrong_zero_fill``
   * - DR12
     - A per-tag drop state set by a malformed descriptor never ends, so a
       later descriptor with the same tag, or a corrected retry, is
       discarded and every job behind it waits.
     - high
     - A tag is cancelled when its descriptor is rejected or its job is
       aborted, and the cancellation is cleared when a descriptor with that
       tag is accepted. A retry must use a new descriptor index.
     - ingress unit test (cancelled tags, and a stray first beat of a
       finished job), top-level case ``desc_malformed_each``

Register stages for timing closure
----------------------------------

The register stages added for timing closure (the channel buffer's SRAM
request stage and per-lane fill registers, the lanes' input registers and
replicated stage registers, and the reorder buffer's registered grant) were
reviewed the same way, against the requirements and the architecture as
changed. The reviewer worked through aborts that meet a request in the
request stage, a release meeting the next slot's column writes, the engine
ending an abort on the units' idle reports, a slot reloaded while a lane
still held the old parameters, two lanes finishing into one reorder bank
under backpressure, and the latency and admission budgets. Those cases hold.
The faults found are below.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR13
     - The ordering proof's lane stand-in feeds the pass, rx push and abort
       straight to the lane's parts, without the lane's input register and
       without the rule that a lane is idle only once its copy of the abort
       matches the engine's. A result granted in the cycle before an abort
       is offered once more by the real lane, but not by the stand-in, so
       the proof covers a lane that differs from the one built.
     - medium
     - The stand-in now has the lane's input registers and takes the same
       idle rule, so the proofs run on the lane as built.
     - ``make formal`` (ordering and progress proofs), lane unit test
       (abort cases), reorder unit test (abort run), ``abort_sweep_fill``,
       ``abort_sweep_chan``
   * - DR14
     - The latency budget's rows added to 562 cycles while its total read
       561.
     - low
     - Total corrected to 562, leaving 78 cycles to the 640-cycle target.
     - ``make perf``
   * - DR15
     - The dispatcher testbench's stand-in for the channel buffer returns a
       fill's first row one to three cycles sooner than the four cycles of
       the buffer, and serves one fill at a time, so its admission-wait
       figure was measured with faster fills. Worked by hand, the longest
       wait for a fill at U = 8 is about 62 cycles, inside the 128-cycle
       window of the admission bound.
     - low
     - Open, listed as a known issue (Ladoga-MIMO, Known issues). The
       stand-in is to keep the buffer's four-cycle fill and its waiting
       request.
     - ``make perf`` with the real buffer, where the admission-bound
       assertion is checked
   * - DR16
     - The storage table left out the channel buffer's request-stage copies
       and its eight per-lane fill registers (about 27 Kbit).
     - low
     - Rows added.
     - ``make synth`` (cell count)
   * - DR17
     - The architecture said that in the first cycle of an abort the channel
       buffer takes a lane's table write-back of the aborted slot. It takes
       one write-back per cycle, so when two lanes offer one, the second is
       withdrawn in the next cycle instead.
     - low
     - Text corrected. The buffer's handshake assertion allows a withdrawal
       for an aborted slot only.
     - channel-buffer unit test (abort cases), ``abort_table_writeback``

RTL review of the lane arithmetic and the output side
-----------------------------------------------------

The lane's arithmetic path and the output units were read line by line
against the arithmetic and interface specifications, for sign-off at 3.0 ns.
The files read in full are ``ldg_lane`` and every ``ldg_lane_*`` part,
``ldg_recip``, ``ldg_cmul``, ``ldg_demap``, ``ldg_demap_layer``,
``ldg_precode_out``, ``ldg_out``, ``ldg_re_sat_count`` and the seven
``ldg_formatter*`` modules. ``ldg_recip_tables`` was not read entry by
entry. Instead all 4,096 entries were recomputed from the two table
formulas of the arithmetic specification with a short script, and every
entry matches. The demapper's slicer was also swept once over every Q4.11
value of x for each modulation, comparing its D_j of both axes with the
model's search over all levels, and all 1,310,720 of them agree. Neither
check is in the suite, because ``make lint-tables`` and the demapper's
random cases cover the same logic.

Every width, rounding, saturation and clamp of the inner product, the
coordinate and residual updates, the post-path, the reciprocal, the
demapper, the SINR accumulators and the precoder output agrees with the
specification, including the box and MMSE rules, the downlink operand and
its symbol scale, the per-layer modulation and LLR scale, the zero-column
and zero-RE cases and the bit-order table. We found no wrong result, hang,
loss or duplication. The valid/ready and abort paths follow the
architecture, and every control register that holds state has the
active-low asynchronous reset, with the exception in DR21. Timing was
judged with the slow-corner rule of thumb of about 1.1 ns for a 32-bit add
and 1.5 ns for a 16 x 16 multiply, and compared with the synthesis figures
(Implementation, Synthesis).

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR18
     - A copy of ``ldg_lane_post`` whose exponent clamp lets values above
       127 through unclamped (w_exp of a bundle with c near +250 then reads
       -1 instead of 127) passes all 37 lane tests. Random jobs keep c
       within about 5 of zero and k_reg well inside the regularizer's
       alignment, so the clamps of w_exp and rho_exp, the box radius at 0
       and 32767, and the saturation and vanishing of R_reg were exercised
       only in the reference model.
     - medium
     - The RTL matches the specification on these paths and is unchanged.
       The new lane test moves e_ref, e_h and inv_reg_exp to their limits
       after the stimulus is built, aims k_reg at the edges of the
       regularizer's alignment, and checks every table entry and result
       bit for bit against the model. It also fails unless it reaches at
       least eight clamped exponents and eight box radii at 0 or 32767.
       It fails on the copy above and passes on the design.
     - lane test ``exponent_extremes``, in the full-size and the
       four-antenna lane builds
   * - DR19
     - By the rule of thumb these lane stages hold more than one wide add,
       or a multiply with an add or a wide select ahead of it: the inner
       product's tree (two 36-bit levels in each of stages 4 to 6), the
       residual update's complex combine followed by the rounding increment
       in ``ldg_cmul`` (stage 13), the coordinate update's d_shift barrel
       shift with the 41-bit rounding add and saturation (stage 10), its
       sum, clip and three-input delta (stage 11), the one-hot z_u select
       ahead of the gain multiply (stage 9) and the rounding add and
       saturation of G (stage 7), and the post-path's modulation and kappa
       look-up ahead of the 16 x 18 weight multiply (stage 19).
     - low
     - No change. Synthesis at the slow corner on commit 604ebac gives the
       lane +1,277.6 ps at 3.0 ns, the coordinate update being its worst
       part and every other part above +1,376 ps, so the rule of thumb is
       far more pessimistic than the library. The lane's logic has not
       changed since that commit. Layouts exist for the lane
       parts, and a timing-only change would cost a new layout without
       need. The stages are listed so that the routed results can be read
       against them.
     - ``make synth-lane``, ``make synth``, the routed lane parts
   * - DR20
     - On the output side the same rule flags the demapper's slicing (a
       19-bit rounding add, the level clamp, the run arithmetic and a
       20-bit compare in stage 4), its distance term (a 20-bit add into a
       7 x 20 multiply, stage 5), the 50-bit and 49-bit rounding adds with
       their clamps (stages 3 and 8), the SINR term, where a 33-bit partial
       sum feeds a three-operand 64-bit add in one stage, and the precoder
       output's slot look-up ahead of its 16 x 18 gain multiply.
     - low
     - No change. The output side has +1,194.6 ps at the top level on
       commit 604ebac. It has no layout of its own, so if the routed top
       level misses timing, the slicing stage and the SINR term are the
       first to split.
     - ``make synth``
   * - DR21
     - ``symbol_write_q`` in ``ldg_lane``, the symbol store's write enable,
       has no reset. If reset is asserted between clock edges while it is
       set, the first edge in reset writes the rx queue's output into the
       symbols of context 0.
     - low
     - The register and the loop-entry selects take the asynchronous reset.
       The stray write could change no result anyway, because every RE writes
       its layer symbols at its first pass, five cycles before any pass of it
       reads them.
     - lane tests ``downlink`` and ``abort_pre_downlink``, which run
       downlink REs after reset
   * - DR22
     - Several assertions cannot fail in simulation because they restate
       their own definition. The copy checks in ``ldg_lane_update``,
       ``ldg_lane_dot``, ``ldg_lane_resid``, ``ldg_lane``,
       ``ldg_lane_stores``, ``ldg_lane_tables``, ``ldg_demap``, ``ldg_out``,
       ``ldg_precode_out``, ``ldg_formatter_llr``, the head copies of
       ``ldg_formatter_fifo`` and the head and offer copies of
       ``ldg_formatter_skid`` compare registers loaded from one expression
       in the same cycle, and the netlist simulations leave them out. ``ldg_lane_post`` checks that the gain is
       at most one right after assigning one or a value clamped below it,
       ``ldg_recip`` that a zero input gives zero after forcing it, and the
       lane's box check compares the clipped z with the radius it was
       clipped to, so it can catch only a misaligned radius delay.
     - low
     - No change, since checks are only ever added. They still catch an
       edit that gives one copy another input, which is their only use.
       The checks that compare two encodings (the one-hot pointer copies of
       ``ldg_lane_fifo``, the read-ahead fill copies of
       ``ldg_formatter_fifo``, the payload mode copies of
       ``ldg_lane_result`` against the job) can fail and are kept as they
       are.
     - none needed
   * - DR23
     - An aborted, rejected or timed-out job's input arrives after the job
       has ended, while no job of its stream is accepted, so its first beat
       waits at the port. Jobs of the other direction run, and the ring
       brings the tag back. The next job of that stream with the same tag
       takes the waiting beats as its own data, and every output beat of
       it is wrong, with nothing in its record to show it.
     - high
     - A tag is cancelled per stream: on all three by an abort or a
       rejection, and on its own stream by the input timeout. Every beat of
       a cancelled tag is dropped as it arrives, with or without sof and
       with or without a current job. Software must send a later job with
       that tag no input before its descriptor is accepted (Interface
       specification, Cancelled tags).
     - top-level cases ``tag_leftover_abort``,
       ``tag_leftover_abort_ring4``, ``tag_leftover_abort_up``,
       ``tag_leftover_reject``, ``tag_leftover_timeout`` and
       ``tag_leftover_timeout_up``, and the ingress unit cases
       ``cancelled_start_no_job``, ``held_start_rejected_no_job``,
       ``cancel_boundary_rx`` and ``timeout_late_first_rx``
