Architecture
============

Ladoga-MIMO is one clock domain built around eight identical lanes. A lane
runs optimized coordinate descent as described in "High-Throughput Data
Detection for Massive MU-MIMO-OFDM using Coordinate Descent" (Wu, Dick,
Cavallaro and Studer), Algorithm 1 in Section III-B, on up to 16 resource
elements (REs) at once. It takes one coordinate step per cycle and
interleaves the REs through a 16-stage loop, as in Section IV-A of the
paper, to hide the dependency through the residual.
Everything around the lanes keeps them fed with channel columns and
received vectors and puts their results back into subcarrier order.

The interface specification defines what is seen at the ports and
registers, and the arithmetic specification defines every width, rounding
and saturation. This document describes how the RTL in ``rtl/`` is built.
Sizes are those of ``LDG_CFG_DEFAULT`` in ``ldg_pkg`` unless a section says
otherwise.

::

                APB4 registers, interrupt               AXI4 manager (descriptors, records)
                           |                                        |
     +---------------------+----------------------------------------+---------------------+
     |                                    job engine                                      |
     +------------------------------------------------------------------------------------+
       job slots 0 and 1 go to every unit, job done and statistics come back

                                            +------------------ credits -------------------+
                                            |                                              |
   rx vectors    --+    +---------+   RE   +v-----------+ pass, rx data +----------+     +-+-------+
   layer symbols --+--->| ingress |------->| dispatcher |-------------->| lane x 8 |---->| reorder |
   channel       ------>|         |        |            |<- result pop -|          |     |         |
                        +---------+        +------------+               +----------+     +---------+
                             |               |       ^                    ^      |           |
                     columns |        fills, |       | written,      fill |      | layer     | release
                             |        closes |       | ready          bus |      | table     |
                             v               v       |                    |      v           v
                        +-------------------------------------------------------+   +-------------+
                        |                    channel buffer                     |   | output side |--> LLRs or symbols
                        +-------------------------------------------------------+   |             |--> precoded vectors
                                                                                    +-------------+

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - unit
     - modules
     - function
   * - top level
     - ``ldg_top``, ``ldg_reset_sync``
     - reset synchronizer, port gating in reset, connections by name
   * - job engine
     - ``ldg_job_engine``, ``ldg_regs``, ``ldg_desc_fetch``,
       ``ldg_record_write``
     - APB4 registers and interrupt, descriptor fetch and checks, the two
       job slots, completion records, tag cancellation
   * - ingress
     - ``ldg_ingress``, ``ldg_ingress_framer`` (one per stream),
       ``ldg_ingress_align``
     - beat assembly, start-of-job and tag checks, TLAST framing, exponent
       alignment of received vectors, input statistics
   * - channel buffer
     - ``ldg_chan_buf``, ``ldg_chan_state``
     - 288 bundles of 17 rows in one-port SRAM, bundle states, normalization
       shift, fills to the lanes, layer-table write-back, release
   * - dispatcher
     - ``ldg_dispatch``, ``ldg_dispatch_admit``, ``ldg_dispatch_fillq``,
       ``ldg_dispatch_quarters`` and ``ldg_ctx_seq`` (one each per lane)
     - admission, lane and quarter choice, preprocessing allocation,
       sequence numbers and reorder credits, one pass per lane per cycle
   * - lane (x8)
     - ``ldg_lane``, ``ldg_lane_tags``, ``ldg_lane_tables`` (fill row,
       layer tables, table write-back), ``ldg_lane_stores`` (column,
       symbol and z stores), ``ldg_lane_dot``, ``ldg_lane_update``,
       ``ldg_lane_resid``, ``ldg_lane_post``, ``ldg_lane_result``,
       ``ldg_recip`` (two), ``ldg_lane_rx_queue``, ``ldg_lane_fifo``,
       ``ldg_lane_fifo_ptr``, ``ldg_lane_delay``
     - rx queue, column store and layer tables, inner product, coordinate
       update and projection, residual update, preprocessing post-path,
       z/v/s store, result FIFO
   * - reorder buffer
     - ``ldg_reorder``
     - results by sequence number, two write ports, release in order
   * - output side
     - ``ldg_out``, ``ldg_demap``, ``ldg_demap_layer``,
       ``ldg_precode_out``, ``ldg_slot_counter``, ``ldg_formatter``,
       ``ldg_formatter_llr``, ``ldg_formatter_pre``, ``ldg_formatter_pack``,
       ``ldg_formatter_fifo``, ``ldg_formatter_output`` (one per stream),
       ``ldg_formatter_skid``
     - soft demapper or symbol output, precoder output, packing into beats,
       job done, output statistics
   * - shared
     - ``ldg_pkg``, ``ldg_recip_tables`` (generated), ``ldg_ram_1p``,
       ``ldg_ram_1r1w``
     - configuration, types, constant tables, RAM wrappers

Every RAM sits behind ``ldg_ram_1p`` or ``ldg_ram_1r1w``. A read and a
write of the same address of ``ldg_ram_1r1w`` in one cycle return the old
word, and no caller relies on anything else. Arrays of 4,096 bits or less
are flip-flops. Larger ones are tiled in width and depth from the ASAP7
platform's macros: ``ldg_ram_1p`` from fakeram7_256x256 (fakeram7_64x256 up
to 64 words) and ``ldg_ram_1r1w`` from fakeregfile_32x46, 64x64 or 128x64,
whichever fits the depth. A register remembers which row of macros was read
and steers the read data. Both wrappers can also register every request once
more beside its macros (``READ_LATENCY`` 2, one copy of the request per group
of four macros), which the channel buffer and the reorder buffer use. The
enables of that stage are reset, so a write caught in it by a reset is
dropped. The same tiling is simulated, with models of the
macros in ``rtl/macros/`` (simulation only), and a width and depth with no
mapping stops elaboration. A read and a write of one word always land in
one macro, which reads before it writes, so the old-word rule holds. The
formatter queue relies on it when it is full.

``ldg_ram_1p`` has a ``READ_LATENCY`` parameter of 1 or 2, and its read
data is valid in that cycle after the request and in no other. At 2 the
request, write enable, address and write data are registered once more on
their way to the array. A register array gets the same stage, so the
latency never depends on the mapping. Next to the macros the stage has one
copy per group of ``GROUP_MACROS`` (4) macros of one macro column, and a
copy loads only for requests to its own rows. No flop therefore drives more
than four macro pins of one kind, and the registers of idle groups hold
still. The copies of one row in different macro columns have equal inputs,
so they carry ``keep`` to stop synthesis from merging them. Every request
passes the same stage, and requests reach the macros in the order they were
made. A caller sizes its own read pipeline from the latency it passes. The
channel buffer uses 2.

Builds with fewer antennas
--------------------------

The antenna count of the configuration (``max_antennas``) sets the width
of every antenna vector in the lanes, in the dispatcher's rx data and in
the channel buffer's column path. A lane built for n antennas carries
antennas 0..n-1 on its rx data port, in its rx queue, column store,
column and vector delays, inner product, residual update and result FIFO,
and its inner product sums n products through a tree of the same depth and
latency as the full lane's. The rx data port is ``cplx_t [max_antennas-1:0]``
and the lane parts' vector ports are sized the same way. The fill row keeps
its 2,048 bits, because the layer-table row that it also carries is 2,048
bits at any antenna count, and a column fills its low ``32 * max_antennas``
bits. The lane's result port keeps the full ``result_t``, with the
precoded vector's antennas from n upwards at zero.

A build with n antennas computes exactly what the full build computes for
the same job when antennas n..63 of every received vector and channel
column are zero. Every product and sum of those antennas is then exactly
zero, so the results are equal bit for bit. The input side and the output
side keep their 64-antenna paths, because the streams always carry 64
words. The descriptor check rejects a job whose B is larger than the
build's antenna count (``ERR_ANTENNAS``).

``LDG_CFG_DEFAULT`` has 64 antennas and is the only shipped build. Two
smaller ones exist for sign-off. ``LDG_CFG_GATES`` (one lane, 16 contexts,
32 bundles, 16 antennas) is the smallest whole block that a descriptor can
use, and one top-level case runs on its synthesized netlist.
``LDG_CFG_PNR_LANE`` (4 antennas) is the lane that is placed and routed
part by part. Its testbench runs the full-size lane's jobs (B of 16, 32 or
64) with zero in antennas 4 and up, which a descriptor cannot name but
which the rule above makes exact. A downlink RE's layer symbols come in on
the rx data port, one layer per antenna word, so this lane receives the
symbols of layers 0..3 only and its testbench sends zero symbols for the
other layers.

What passes between units
-------------------------

Everything that belongs to a job carries the job's slot. Valid/ready pairs
follow AXI4-Stream rules.

.. list-table::
   :header-rows: 1
   :widths: 24 22 14 40

   * - from, to
     - signal (type)
     - handshake
     - content
   * - job engine, every unit
     - ``job`` (``job_slots_t``)
     - level
     - checked parameters of the jobs in slots 0 and 1
   * - ingress, dispatcher
     - ``re`` (``re_t``)
     - valid/ready
     - one aligned received vector (or layer symbols in the low 512 bits),
       with symbol, subcarrier and framing flags
   * - ingress, channel buffer
     - ``column`` (``column_write_t``)
     - valid/ready
     - one column of raw mantissas with bundle, layer index and e_h
   * - channel buffer, dispatcher
     - ``written`` (``bundle_event_t``)
     - valid/ready
     - a bundle has all its columns and needs preprocessing
   * - channel buffer, dispatcher
     - ``bundle_ready`` (``bundle_event_t``)
     - pulse
     - the bundle's layer table is written and the bundle is READY
   * - dispatcher, channel buffer
     - ``fill_req`` (``fill_req_t``)
     - valid/ready
     - copy a bundle into a lane quarter, with or without its layer table
   * - dispatcher, channel buffer
     - ``close`` (``bundle_event_t``)
     - pulse
     - the job's last RE of the bundle has been admitted
   * - channel buffer, lane
     - ``fill`` (``fill_t``), one per lane
     - valid only
     - one normalized column or the layer-table row per cycle, on the port
       of the lane that it fills
   * - channel buffer, dispatcher
     - ``fill_note`` (``fill_note_t``)
     - valid only
     - lane, quarter, bundle, slot and last flag of every fill row, in the
       cycle in which the row reaches its lane
   * - lane, channel buffer
     - ``table_wr`` (``table_write_t``)
     - valid/ready
     - the layer-table row and zero-column count of a preprocessed bundle
   * - dispatcher, lane
     - ``pass`` (``pass_t``)
     - every cycle
     - the pass command for the context that owns the phase
   * - dispatcher, lane
     - ``rx_push``, ``rx_data`` (``column_t``)
     - push
     - an admitted RE's vector into the lane's rx queue (data shared by all
       lanes)
   * - lane, reorder buffer
     - ``result`` (``result_t``)
     - valid/ready
     - a finished RE with its sequence number
   * - lane, dispatcher
     - ``result_pop``
     - pulse
     - a result left the lane's result FIFO, taken by the reorder buffer or
       dropped for an abort
   * - dispatcher, reorder buffer
     - ``meta`` (``reorder_meta_t``)
     - pulse
     - sequence number and framing flags of an admitted RE
   * - reorder buffer, dispatcher
     - ``credit``
     - count (0 to 3)
     - entries released or dropped for an abort in the last cycle
   * - reorder buffer, output side
     - ``release_data`` (``release_t``)
     - valid/ready
     - results in sequence order
   * - output side, job engine
     - ``done`` (``job_done_t``)
     - valid/ready
     - the job's last output beat has left, or an aborted job has drained,
       with its RE count
   * - job engine, every unit
     - ``abort`` (``abort_t``)
     - level
     - an abort runs, and which slots it stops
   * - every unit, job engine
     - ``abort_idle``
     - level
     - the unit holds nothing of a stopped slot
   * - ingress, channel buffer and output side, job engine
     - ``ingress_stats``, ``zero_columns``, ``output_stats``
     - level per slot
     - counts and SINR means for the completion record
   * - job engine, ingress
     - ``cancel_tag``, ``uncancel_tag``
     - pulse
     - a tag is cancelled (job aborted or descriptor rejected) or accepted again

The lane
--------

The loop
~~~~~~~~

A pass is one coordinate step for one layer of one RE, or one of the other
pass kinds below. The dispatcher sends one pass command per lane per cycle,
and context c always issues in phase c of a free-running 16-phase counter
that all lanes share. The counter is 0 in the first cycle after reset. The loop from the residual read to the residual
write is exactly 16 stages. A context's residual leaves the last stage in
the cycle its next pass enters, and the residual travels down the loop
with the pass. The residuals of all 16 contexts therefore live in the loop
registers and need no RAM. The column that a pass reads is also carried
down the pipeline, because the residual update needs it again at stage 12
and the column store has one read port.

``ldg_lane_tags`` keeps a copy of the pass command for each stage, and each
unit reads the context, layer and flags of its pass from the stage it works
in. The stage numbers below are the constants at the top of ``ldg_lane``
(``StageOperand`` 1, ``StageSymbol`` 6, ``StageTree`` 7, ``StageZRead`` 8,
``StageZRow`` 9, ``StageDelta`` 12, ``StageResid`` 15). Stage 0 is the cycle
after the command is on ``pass_i``, because the lane registers every input
first (see Lane inputs and fan-out below).

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - stage
     - work
   * - 0
     - The command leaves the input register. Column store read (PRE and
       ITER), layer-table entry read, rx queue pop (first pass), demapper
       parameters of an emitting pass copied into the demapper FIFO. The
       vector and operand selects of stage 1 are registered.
   * - 1
     - The column leaves the store. The vector is the residual from the loop
       register, or for a first pass the rx queue head (uplink r = y_a,
       sign-extended to 20 bits) or zero (downlink t, whose layer symbols go
       into the symbol store). Operand muxes select (h, x) and register it.
   * - 2
     - Four real multiplies per antenna, 256 per lane.
   * - 3
     - Complex combine and the drop of ``PROD_DROP`` bits.
   * - 4, 5, 6
     - Balanced adder tree, two 36-bit levels per stage. Stage 6 also reads
       the symbol store and aligns the regularizer for the post-path.
   * - 7
     - Tree result T. Shifted inner product G and the downlink symbol
       operand. The post-path forms X = T + R_reg.
   * - 8
     - Operand D. The z/v store is read.
   * - 9
     - d_mant times D and p_u times z_u (z_u reads as zero in iteration 0).
   * - 10
     - Rounding by d_shift, the gain term, and the candidate deltas to the
       upper and lower limit, formed beside the sum.
   * - 11
     - Sum, saturation or box clip, delta selected from the candidates.
   * - 12
     - New z_u written to the z/v store, a result with emit set pushed into
       the result FIFO, the inverse square root of a norm pass stored for
       its context. Residual update: products h_a dz, 256 per lane.
   * - 13
     - Complex combine and ``round_shift(Q, 11)``.
   * - 14
     - Subtract (uplink) or add (downlink) with 20-bit saturation.
   * - 15
     - The new residual is registered and returns to the loop entry.

The inner-product unit is shared by the three arithmetic pass kinds, chosen
per cycle by the operand muxes as in Section IV-A of the paper: (h_u, h_u)
for preprocessing, (h_u, r or t) for an iteration and (t >> 5, t) for the
downlink norm. The residual update has 256 further multipliers. Passes
other than ITER carry the vector through unchanged.

The preprocessing post-path (``ldg_lane_post``) continues past the loop,
because its result goes into a layer table and not back into the residual.
It counts its stages from the same stage 0.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - stage
     - work
   * - 7
     - X = usat(T + R_reg, 36), or 2 T for a norm pass
   * - 8 to 11
     - first ``ldg_recip``: reciprocal of X, or inverse square root for a
       norm pass (``RECIP_LATENCY`` is 4). rho_u and a_u are formed beside it
   * - 12
     - d_u, and the inverse square root of a norm pass
   * - 13, 14
     - T_n times R_x, then p_u with its clamp below one (exactly one in box
       mode)
   * - 15 to 18
     - second ``ldg_recip``: reciprocal of p_u
   * - 19
     - demapper weight w_u, zero-column count and the running L_min of the
       bundle
   * - 20
     - the entry is written into the quarter's layer table. After the last
       PRE pass of a bundle, s_shift is written into every entry of the
       bundle and the table write-back is offered

Each of the two reciprocal units takes one input per cycle, and
preprocessing passes can issue back to back.

Column store and quarters
~~~~~~~~~~~~~~~~~~~~~~~~~

The column store holds 32 columns of 2,048 bits in ``ldg_ram_1r1w``, as
four quarters of eight columns. A bundle of up to 8 layers takes one
quarter and a bundle of 9 to 16 layers takes an aligned pair (quarters 0
and 1, or 2 and 3) named by its base quarter. A lane therefore holds up to
four bundles of 8 layers or fewer, or two bundles of more than 8 layers,
and the two sizes can share the store. For example, a job with U = 5
can keep four bundles resident, and a job with U = 12 keeps one bundle in
quarters 0 and 1 while the next fills quarters 2 and 3.

The store takes one fill row per cycle while the issuing pass reads one
column. Column row r of a fill at base quarter q goes to address 8q + r.
Each quarter has a layer table of eight 128-bit ``layer_entry_t`` registers
and metadata (bundle, slot, e_h, n) taken from the fill. The layer tables
are registers, since an emitting pass reads the demapper fields of all
layers in one cycle.

Other lane storage
~~~~~~~~~~~~~~~~~~

The rx queue (``ldg_lane_rx_queue``) holds ``rx_queue_depth`` (8) vectors
of admitted REs. The z/v store and the symbol store each hold one row of 16
layers per context. The result FIFO holds ``result_fifo_depth`` (4)
results. The demapper parameters of an uplink result are captured at stage
0 of the emitting pass into a second FIFO of the same depth and merged with
the result as it leaves. The quarter is therefore no longer needed once
that pass has entered the loop. Downlink results carry zero demapper
fields, and the two parts merge by OR.

Lane inputs and fan-out
~~~~~~~~~~~~~~~~~~~~~~~

Every input of the lane passes one register before the lane uses it: the
pass command, the rx push and vector, the fill row, the job parameters and
the abort. The dispatcher, the channel buffer and the job engine drive all
eight lanes, and this way each of their flip-flops sees one register per
lane and none of the lane's logic. The lane works one cycle behind its
ports. Pass commands, rx pushes, fill rows and the abort all take that
cycle, so the lane rules below hold at the ports exactly as they hold
behind the registers. An emitting pass's result is offered 14 cycles after
the pass was on ``pass_i`` at the earliest, and a table write-back 22
cycles after the bundle's last PRE pass.

The lane reads a slot's parameters from its own copy, one cycle behind the
job engine. A pass or a fill row of a slot must therefore not reach the
lane's port in the first cycle of new parameters for that slot, and the
lane asserts this for every pass and every fill row addressed to it. The
system leaves a wider margin: the dispatcher admits REs of a new job only
after its slot has been valid for two cycles, and a job's first fill row
follows its channel columns through the ingress and the channel buffer.

Where one control bit steers a wide datapath, we keep a copy of its
register per group of loads, so that no copy drives more than about 130
pins. The copies carry names ending in ``_copy_q``. They have the same
inputs, which synthesis would merge, so the canonicalization step of the
synthesis flow sets ``keep`` on them. ``GroupSize`` in ``ldg_lane`` is the
number of antennas served by one copy in the vector units (1).

.. list-table::
   :header-rows: 1
   :widths: 40 24 36

   * - register
     - copies
     - pins per copy bit
   * - operand selects of the inner product (PRE, NORM), stage 0
     - one per antenna
     - 40 and 32
   * - loop entry selects (rx queue head, zero), stage 0
     - one per antenna
     - 40 each
   * - valid and mode of residual stage 14
     - one per antenna
     - 40 each
   * - delta of the coordinate update (2 x 17 bits), stage 11
     - one per antenna
     - 31 multiplier inputs
   * - layer-table fill flags (write, upper half)
     - one per entry (32)
     - 128 to 129
   * - column-store write enable (fill row addressed to the lane, column row)
     - one per bit slice of the store (15 slices of 136 or 137 bits)
     - write enables of three register files
   * - read and write pointers of the result and demapper FIFOs
     - one-hot, one per 128-bit slice (21 and 7 slices)
     - 129 (read select, write enable)
   * - mode of each job slot for the result payload select
     - one per 128-bit slice of the payload (21)
     - 128

The column store is built as bit slices of about three 32 x 46 register
files each, one ``ldg_ram_1r1w`` per slice, so that each slice's write
enable comes from its own register. Each slice stays above the 4,096 bits
that the RAM wrapper would build from flip-flops. A 64-antenna lane has 15
slices and 45 register files, as many as the undivided store, and a
16-antenna lane has three slices of four register files.

Reads that select among many registers use registered or decoded one-hot
selects, so that a tag bit drives a decoder and not the multiplexer: the
layer-table entry of a pass (stage 0), the demapper parameters of an
emitting pass (stage 0), the pass's layer symbol (stage 7), z_u (stage 9),
the inverse square root of a context (stage 12) and the layers of a table
write-back, whose one-hot quarter selects are registered when the
post-path finishes.

Lane rules
~~~~~~~~~~

The lane relies on these rules and checks them with assertions. They are
stated at the lane's ports.

* A context's passes arrive in its phase, a whole number of loop turns
  apart, and a busy context issues in every turn. The lane never stalls.
* A pass may read a quarter from the cycle after the last row of its fill
  was on the lane's fill port.
* A quarter may be refilled from the cycle after the last pass that reads
  it, which is the pass with emit set of its last RE. A quarter in
  preprocessing stays busy until its post-path has drained and its table
  write-back has been taken.
* A fill's layer-table row writes layers 0 to 7 into quarter q. It writes
  layers 8 to 15 into quarter q + 1 only for a bundle of more than 8
  layers. A bundle of 8 layers or fewer leaves quarter q + 1 untouched.
* A bundle of more than 8 layers uses base quarter 0 or 2.
* A vector pushed into the rx queue in one cycle can be popped by a first
  pass in the next cycle.
* The fields of a ``PASS_NONE`` command are don't-care, except that first
  set on it drops the rx queue head (see Abort in the lanes).
* The first flag appears only on an ITER pass with k = 0 and u = 0, or on a
  ``PASS_NONE`` during an abort, and emit on an ITER or NORM pass only
  together with last.
* At most one table write-back is outstanding, and no PRE pass issues while
  one is.
* A bundle's first PRE pass issues only after every PRE pass of the bundle
  before has passed stage 20, and no PRE pass of another bundle issues
  between the passes of one bundle.
* An ITER or EMIT pass reads a quarter only after the quarter's PRE passes
  have passed stage 20 and its table write-back has been taken.

Abort in the lanes
~~~~~~~~~~~~~~~~~~

A lane never stops its loop for an abort. The passes of an aborted slot
that have entered the loop run to their end, and what they would leave
behind is dropped. A result of an aborted slot at the head of the result
FIFO is removed without being offered, one per cycle, and ``result_drop``
returns its FIFO credit to the sequencer like a pop. A table write-back of
an aborted slot is withdrawn, and one that the post-path finishes later is
never offered, because the channel buffer frees the bundle anyway. The
sequencer drops the lane's queued REs of the slot with ``PASS_NONE``
commands that have first set, and the lane pops its rx queue on them.

The lane acts on its registered copy of ``abort``, one cycle behind the job
engine. In the first cycle of an abort it can therefore still offer a
result or a table write-back of an aborted slot. The reorder buffer takes
such a result and drops it, and a result taken that way returns its credit
like any other. The channel buffer takes at most one write-back per cycle,
so a second lane's write-back of the slot may instead be withdrawn in the
next cycle, which its handshake assertion allows for an aborted slot only. From the second cycle on the lane offers nothing of
an aborted slot.

``abort_idle`` of a lane is high when its copy of ``abort`` equals the
engine's (or no abort runs), no pass of an aborted slot is in the tag
stages up to stage 12, the post-path holds no pass, no write-back is
pending, the result FIFO and the rx queue are empty, no push is in the
input register and the fill row in the input register is not of an aborted
slot. The first condition keeps the lane from reporting idle in the first
cycle of an abort, when its copy does not yet mark the slots. The empty
FIFO and queue are stricter than needed, but every job that is not aborted
during an abort has already left the block. A lane is idle 14 to 16 cycles
after the abort in ``make test-lane``. An aborted slot's quarters are
written by its last post-path entries (stage 20) and by a fill that the
buffer cuts short, and both end before the lane is idle. Nothing is
allocated before the abort ends, so no such write lands in a quarter of a
later job.

Context sequencer and pass protocol
-----------------------------------

Each lane has one ``ldg_ctx_seq``. It keeps a record per context (state
FREE, BUSY or DONE, slot, base quarter, sequence number, layer u,
iteration k, a norm flag and the passes left), the metadata of the lane's
rx queue, the lane's result-FIFO credits and the one bundle the lane is
preprocessing. In phase c it decides for context c, in this order:

1. BUSY: issue the next pass of the RE.
2. DONE: issue ``PASS_EMIT``.
3. FREE and the rx queue head's quarter is filled: admit the head and issue
   its first pass in the same phase.
4. Owner free and not admitting, a bundle in preprocessing and its quarter
   filled: issue the next ``PASS_PRE``.
5. Otherwise ``PASS_NONE``.

``pass_o`` is a register, and the lane sees the command one cycle after the
decision. Because context c of each lane issues in the same phase, results
from context c of several lanes can reach the reorder buffer in the same
cycle.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - kind
     - what the lane does
   * - ``PASS_NONE``
     - nothing
   * - ``PASS_PRE``
     - h_u^H h_u of column u, then the post-path into the quarter's layer
       table. ``last`` marks layer U - 1
   * - ``PASS_ITER``
     - one coordinate step of layer u in iteration k, and the residual
       update
   * - ``PASS_NORM``
     - t^H t and its inverse square root, downlink only, after the last
       iteration
   * - ``PASS_EMIT``
     - no arithmetic. The residual (t) is carried through and the finished
       result is offered again

Passes of one RE run u = 0 .. U - 1 inside k = 0 .. K - 1, and a downlink RE
adds one norm pass. An RE takes U K passes uplink and U K + 1 downlink.
``first`` is set on the admitting pass, which pops the rx queue. ``last`` is
set on the final arithmetic pass (ITER with k = K - 1 and u = U - 1 uplink,
NORM downlink). ``emit`` is set on the final pass, or on a ``PASS_EMIT``,
only when the sequencer holds a result-FIFO credit for its lane. Credits
start at ``result_fifo_depth``, drop by one per emit and return one per
result that leaves the lane. A final pass without a credit leaves the
context DONE, and the context then issues ``PASS_EMIT`` once per turn until
a credit is there. The context becomes FREE after the pass that carries
emit, and the RE stops counting as a user of its quarter in the cycle that
pass enters the lane.

For example, a downlink RE with U = 2 and K = 2 admitted into context 5
issues ITER (u 0, k 0, first), ITER (u 1, k 0), ITER (u 0, k 1), ITER (u 1,
k 1) and NORM (last, emit), in five consecutive visits of phase 5, if a
credit is there for the norm pass. Its result enters the result FIFO at
stage 12 of the norm pass.

During an abort, a BUSY or DONE context of an aborted slot becomes FREE in
its next phase without issuing a pass, so every context retires within one
loop turn and no result is emitted for it. Its passes already in the loop
finish in the lane and are discarded there, which avoids stopping the loop
in mid-turn. The sequencer stops preprocessing of an aborted bundle at
once, never admits an aborted rx queue head, and drops one such head per
cycle in which the phase issues nothing else, with a ``PASS_NONE`` that has
first set. A quarter is not retired by a dropped context, because the
quarter tracker frees every quarter of the slot itself.

Admission control
-----------------

REs of a job arrive in a fixed order (symbols, and subcarriers ascending
inside a symbol). ``ldg_dispatch_admit`` therefore knows the bundle of the
next RE and plans its lane before the RE arrives. The plan is registered
and drives ``re_ready``. The ingress takes an RE's last beat from the
stream only in the cycle the dispatcher accepts the RE. An RE that is not
yet admitted waits upstream, and that time does not count against the
latency.

The plan picks one lane by a key of three parts, compared in this order:
the lane holds the bundle (a quarter holds or is filling this bundle of
this slot with its table), the lane holds it or has an idle quarter (an
idle aligned pair for U > 8), and the lane's spare. Ties go to the lower
lane number. Each RE is placed separately. When the lane that holds a
bundle runs out of spare, the next REs of the bundle go to a second lane.

Spare is the number of the lane's contexts that will be free within a
window, minus the REs already queued for the lane. A context's remaining
time is exact (16 cycles per pass left plus the distance to its phase), and
the sequencer counts the contexts whose next RE would start within the
window. The window is ``admission_bound`` (160) minus two loop turns, 128
cycles. One turn covers the queue head waiting for its fill and the
one-cycle lag of the count, the other a result that finds no credit and
keeps its context for one more turn. The count is taken one cycle late and
also subtracts the pops of this and the last cycle, which can only
understate the spare.

An RE is accepted only when all of the following hold:

* its job slot has been valid for two cycles and has not yet admitted its
  last RE,
* its bundle is READY for the slot (a ``bundle_ready`` event was seen),
* a lane with spare above zero and room in its rx queue holds the bundle
  or has an idle quarter,
* a reorder credit is free (256 after reset),
* the fill queue has room (fewer than 4 entries),
* no preprocessing allocation is made in the same cycle,
* if a written bundle has waited 64 cycles for a lane, the chosen lane
  already holds the RE's bundle (see the next section), and
* no RE was accepted in the previous cycle. At most one RE is accepted
  every two cycles, which matches the two beats of a received vector.

On acceptance the RE takes the next sequence number (modulo 256) and one
credit, its metadata goes to the reorder buffer, its vector goes into the
lane's rx queue in the next cycle, and its quarter gains a user. If the
lane had to take a new quarter, the quarter is marked FILLING and a fill
with the layer table joins the fill queue. If this is the last RE of its
bundle in the job's last symbol, a close joins the same queue. The queue
sends a close only after all fills ahead of it have been accepted by the
channel buffer, so a close never overtakes a fill of its bundle.

The dispatcher asserts the bound it promises: no RE's first pass comes more
than ``admission_bound`` cycles after the RE was accepted, which includes
the wait for its phase and for its fill.

The bound holds as long as no finished context waits more than one turn
for a result-FIFO credit. While a lane's FIFO holds a result, the reorder
buffer's round robin grants the lane at least once every ``num_lanes``
cycles, so at least two credits come back per turn. A second retry in a row
therefore needs more than ``result_fifo_depth`` + 2 (six) final passes on
one lane within one turn while the other lanes keep the same reorder bank
busy, for example after a burst of REs that waited for their fills and
started in consecutive phases. Such second retries do occur (49 in the
throughput case of ``make test-dispatch``, where no RE waited more than 141
cycles), but the window does not cover them, and an RE queued on that lane
can then start up to one more turn late for every further retry. Nothing else changes: the rx queue is guarded by its own
full flag, the result FIFO by its credits and the release order by the
sequence numbers, so a late RE only raises the latency and no data is lost
or reordered. The assertion therefore allows one extra loop turn for every
``PASS_EMIT`` without emit that the RE's lane issued while the RE waited.

Abort in the dispatcher
~~~~~~~~~~~~~~~~~~~~~~~

``re_ready`` and preprocessing allocation are held low while
``abort.active`` is set, so nothing of any slot is admitted during an
abort. In the first cycle of the abort the admission position skips every
aborted job that has not yet taken its last RE. Such jobs were loaded in
slot order from the current slot on, so the position moves on by their
number and names the slot that the engine loads next. The ready map of an
aborted slot is cleared, and written and ready events of the slot are
taken and dropped. Fill requests and closes of the slot leave the fill
queue head unsent, one per cycle, and a fill request already on offer is
withdrawn, which the channel buffer allows for an aborted slot. Every
quarter of the slot is freed at once, whatever its users or preprocessing
flag, since nothing is allocated before the abort ends.

Sequence numbers are not rewound. The reorder buffer drops the slot's
entries in order and returns each credit, so when both units are idle the
credit count is full again and the next RE takes the number after the last
one issued. ``abort_idle`` of the dispatcher is high when no context, queued
RE, preprocessing request, fill-queue entry or quarter of an aborted slot
is left and no admission metadata of one is still on its way to the
reorder buffer. It takes at most one loop turn plus the rx queue depth
(17 cycles with every context of every lane busy in ``make
test-dispatch``).

Quarters as the dispatcher sees them
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ldg_dispatch_quarters`` tracks each quarter of its lane as FREE, FILLING
or RESIDENT, with its bundle, slot, a preprocessing flag, a table-valid
flag and a count of users. The users are the REs admitted to the quarter
that have not yet issued their emitting pass. A quarter becomes RESIDENT
when the fill note of the last row of its fill arrives. A resident quarter
with no users and no preprocessing is idle and can be given to another
bundle. Free quarters are taken before idle ones. A quarter whose job slot
has been cleared is marked stale. A later job in the same slot does not
match it, although the quarter can still be reused. A quarter with users or in
preprocessing is never given away.

Preprocessing in the background
-------------------------------

Preprocessing runs once per bundle and job as soon as the channel buffer
has written the bundle, in lane phases that no RE needs.

1. The channel buffer queues a ``written`` event (up to 4).
2. The dispatcher takes one event at a time and gives the bundle to a lane
   with no bundle in preprocessing and an idle quarter (or pair), in
   rotating order, in a cycle with no RE acceptance and an empty fill
   queue. The quarter is marked FILLING with the preprocessing flag, and a
   fill without the table is requested.
3. When the quarter is filled, the lane's sequencer issues ``PASS_PRE`` for
   layers 0 to U - 1 in phases whose context is free and not admitting.
4. The post-path writes each layer's entry into the quarter's layer table
   at stage 20. After the last layer the lane offers the whole row on
   ``table_wr``.
5. The channel buffer writes the row into the bundle's row 16, marks the
   bundle READY and sends ``bundle_ready``. The dispatcher marks the bundle
   ready for its slot, and the quarter keeps the bundle with a valid table.
   REs of that bundle can then use this lane without another fill.

If a written bundle finds no lane for 64 cycles, admission stops taking new
quarters (REs of resident bundles still go) until one frees up. The
zero-column count travels with the table write-back and is summed per job
slot in the channel buffer.

Channel buffer
--------------

The buffer keeps ``num_bundles`` (288) bundles in one ``ldg_ram_1p`` of
2,048-bit rows. Bundle b uses rows 17 b to 17 b + 16. Rows 0 to 15 hold the
raw column mantissas and row 16 holds the layer table. Each bundle has a
set of state registers in ``ldg_chan_state``, and no release or lookup
searches the array.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - state
     - entered when
     - left when
   * - FREE
     - reset, the release below, or an abort of the bundle's slot
     - the first column of the bundle is written (slot and e_h recorded)
   * - FILLING
     - first column written
     - the last column is written
   * - WRITTEN
     - last column written. n is recorded and a ``written`` event queued
     - the lane's layer table is written into row 16
   * - READY
     - layer table written, ``bundle_ready`` sent
     - the bundle is closed and no fill of it is pending, then FREE

The writer holds one column. The first column of a bundle waits until the
bundle is FREE, so the next job's channel fills in behind the readers of
the current one. While the bundle is written we OR the magnitudes of its
active components, because the leading one of the OR is the leading one of
the largest magnitude, and n follows from it when the last column is
written.

The SRAM port serves fills first, then layer-table writes, then column
writes. A fill reads rows 0 to U - 1 and, if requested, row 16. The buffer
keeps one fill in service and one waiting, and back-to-back fills stream
without a gap. The SRAM has a read latency of two cycles, so the first row
reaches its lane four cycles after the buffer accepts an idle request, and
the rows follow one per cycle:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - cycle
     - first row of a fill request accepted in cycle 0
   * - 1
     - address formed from the bundle's base row and the row counter, and
       the request passed to the SRAM's request stage
   * - 2
     - request at the macros
   * - 3
     - row out of the SRAM, normalized and loaded into its lane's output
       register and into the dispatcher's fill note. The last row of a fill
       ends the fill here.
   * - 4
     - row on the lane's ``fill`` port, note on ``fill_note``

Column rows are normalized on the way out (``round_shift(H, -n)``, inactive
antennas zero). Every lane has its own output register, loaded only with
that lane's rows, so no register drives the fill inputs of more than one
lane. The dispatcher reads only the control fields and gets its own narrow
copy of them. Layer-table write-backs from the eight lanes are taken in
rotating order, one at a time.

The controls that steer a whole 2,048-bit row are registered in one copy
per group of four antennas (128 bits), as in the lane. The copies are
loaded in the cycle before the row leaves the SRAM, from the read stage
before the last, so the fill latency above is unchanged.

.. list-table::
   :header-rows: 1
   :widths: 44 32 24

   * - register
     - copies
     - loads per copy bit
   * - normalization shift (as n + 3), active-antenna flag
     - one per four active antennas (16 at 64 antennas)
     - eight normalizers
   * - layer-table row select of the normalizer output
     - one per four antennas of the row (16)
     - 128 multiplexer selects
   * - load enable of a lane's output register
     - one per four antennas and one for the control fields (17 per lane)
     - 128 flip-flops
   * - row select of the SRAM read data (one-hot)
     - one per 128 bits of the row (16)
     - 128 AND inputs
   * - layer-table write-back held, as the select of the SRAM write data
     - one per four antennas of the row (16)
     - 128 multiplexer selects

The shift and the antenna flags load in every cycle, because they are read
only with a valid row. A group of four antennas is either wholly active or
wholly inactive, since a job has 16, 32 or 64 antennas. The write data of
the SRAM macros loads in every cycle too, without an enable, and only the
registered write enable decides whether a macro writes it. A column write
waits while a layer-table write-back is held, also in the cycle in which
one of an aborted slot is dropped, so that the write data select is a
register and not the port arbitration.

A bundle's state changes as the request that earns it is issued: the first
column write makes it FILLING, the layer-table write makes it READY, and the
end of its last fill (cycle 3 above) lets a closed bundle return to FREE.
Every request passes the same request stage, so a request that the new
state admits always reaches the macros behind the one that earned it. For
example, a fill with the table that is accepted in the cycle after the
layer-table write issues its first read one cycle later, and that read
reaches the macros two cycles after the write.

A bundle is released when the dispatcher has closed it (the job's last RE
of the bundle in the job's last symbol has been admitted) and all fills
of it accepted before the close have read their last row. A lane that
keeps a copy of the bundle needs nothing more from the buffer. Up to four
fills of one bundle can be pending: one waiting, one in service and one
ending in each of the two SRAM read stages.

When a job slot is aborted, the buffer drops everything of that slot that
it holds or that still arrives. A fill of the slot reads no further row,
rows already requested are dropped at their next pipeline stage and reach
neither a lane nor the dispatcher, and a new fill request is taken and
dropped. A column in the writer's register, a layer-table write-back and a
close of the slot are dropped too. A write that is already in the SRAM's
request stage is not recalled. It lands one cycle later in a bundle of the
aborted slot, which stays unusable until it is released, and a released
bundle is written again from its first column before any fill reads it.
Written and ready events of the slot are not offered, and a queued written
event leaves the queue unseen. Every bundle of the slot (FILLING, WRITTEN
or READY) returns to FREE in one cycle once ``abort_lanes_idle`` shows that
the dispatcher and every lane hold nothing of the slot and no fill or write
of it is left in the buffer's own registers. A write in the SRAM's request
stage does not hold the release back, so the release can come in the very
cycle the write reaches the macros, and every later write to the bundle
comes behind it. A half-written bundle needs nothing more, because the
writer starts the magnitude OR afresh with the first column of the next
bundle.

Job slots and job changes
-------------------------

The job engine loads checked jobs into slots 0, 1, 0, 1 in descriptor
order. A slot's parameters stay stable while its valid bit is set. When the
output side reports the job's last beat, the engine copies the job's
statistics and clears the slot's valid bit. The ingress adds a received
vector's saturations to its slot's count two cycles after the vector is
taken, or three cycles after the beat for a vector cut by TLAST on its
first beat, and marks the slot as pending in between. The engine holds a
done whose slot is pending, which only an aborted job's done can meet, for
at most those three cycles. The ingress and the channel
buffer clear their counts for the slot when the valid bit falls, and the
output side restarts its counts with the first RE of the next job in the
slot and reports zero until then.
The slot is loaded again only after the job's record has been written. A
third job therefore waits until the first has its record.

Each unit follows the jobs with local slot pointers. The ingress has one
for the RE streams (received vectors for uplink jobs, layer symbols for
downlink jobs) and one for the channel stream, and the dispatcher has one
for admission. Everything in flight carries its slot bit: columns, bundle
events, fills, quarters, pass commands, contexts, results, reorder entries
and released results. Lanes read the mode, U, K and B of each pass from
``job[slot]``.

Jobs therefore change without draining. The channel of job N + 1 can fill
FREE bundles as soon as its descriptor is accepted. REs of job N + 1 are
admitted as soon as job N's last RE has been admitted, once the new slot
has been valid for two cycles and its first bundle is READY. Contexts of
both jobs, of any mode, layer count or iteration count, then run side by
side in the lanes. The dispatcher does not reuse a slot whose job has
admitted its last RE until the engine has cleared and reloaded it.

An accepted abort write (CTRL.ABORT while no abort runs) sets
STATUS.ABORTING in the next cycle, together with the ``abort`` broadcast
(``abort_t``). Its slot bits mark every job in flight, which is every valid
slot whose done was not taken in the cycle of the write. No descriptor is
accepted until the abort ends. A fetch in progress completes and its
descriptor is dropped unchecked, so DESC_CONS stays where it was. A read
error on that fetch still sets ERROR_INFO, IRQ_STATUS.ERROR and HALTED, but
no record is written for it. The output side then sends one done per
aborted job with ``aborted`` set and the count of REs that left whole, and
the engine writes the job's record with status 3 and a zero cycle count in
the usual order, cancelling the tag through the usual port. A done without
``aborted`` for a marked slot still gives status 0, which is how a job
whose last beat left in the cycle of the write ends. The engine raises
ABORT_DONE, and clears ABORTING and the broadcast in the same cycle, once
``abort_idle`` (the AND of every unit's report, formed in ``ldg_top``) is
high, every marked slot has its record, no error record is pending and
neither AXI4 burst is open.

The framers count a framing error in the cycle the beat that causes it is
taken. An early TLAST counts the item it cuts and every item it pads at
once, as a variable amount added to the slot's count, and the padded items
count nothing as they leave. For example, TLAST on the first beat of RE 1
of a symbol of three subcarriers adds 2 in the cycle that beat is taken. An
abort that stops the padding halfway therefore leaves the full count. A
received vector cut on its first beat waits in the hold register completed
with zeros, and its saturations are counted from there in the next cycle,
whether or not the dispatcher ever takes it, and not again when it leaves.
A start beat taken for the current job counts as it is taken. A start beat
held for a job not yet accepted counts when it is classified as that job's
first beat, because only then is the job known.

From the cycle a slot's bit of ``abort`` is set, the ingress treats its job
as gone. The framers offer no further RE or column of it and discard a
half-assembled vector, symbol or column. Each ingress slot pointer steps
past the aborted jobs it still expects, one per cycle, as if their input had
ended, so after the abort it names the slot that the engine loads next.

A beat whose TUSER.tag is an aborted job's tag is taken and dropped without
being counted, whatever its start-of-job flag. Each framer registers the
tag match of the beat on its stream and raises TREADY in the next cycle,
because the beat cannot change before it is taken. TREADY therefore never
depends on TUSER within a cycle, and a drain takes one beat every two
cycles. Beats of jobs that are not yet accepted wait as before, and a start
beat of such a job that is already held stays held over the abort. The
engine cancels an aborted job's tag when it clears the job's valid bit,
before the abort ends, and from then on the cancellation drops the job's
late beats.

Each stream keeps its own 256-bit set of cancelled tags. The engine's
cancel port (an abort or a rejected descriptor) sets a tag in all three
sets, and its uncancel port (an accepted descriptor) clears it in all
three. The input timeout sets the ended job's tag in the set of its own
stream only, so a job whose received vectors timed out still takes its
channel columns. A beat whose tag is cancelled on its stream is dropped in
the same way as a beat of an aborted job, with or without a start-of-job
flag and whether or not the stream has a current job, so a left-over beat
never waits at the port for a later job with the same tag.

The look-up of the cancelled bit is an 8-bit select from the stream's set,
with this cycle's cancel and uncancel compared beside it, so it gives the
set as it will be after the cycle. The engine shows an accepted job in its
slot, and uncancels the job's tag, in the cycle after the acceptance. A
beat that waited at the port before that cycle matched the old set and is
dropped in it, and a beat that arrives in that cycle is the new job's. The
timeout's own update is seen only from the next cycle, which is early
enough because the stream takes no beat while the ended job is padded.

When a beat of a cancelled tag arrives where it would complete an item,
the framer holds the item's valid low instead, and the beat is taken and
discarded if the sink is ready, or dropped by the registered match in the
next cycle. The look-up is then in series with the item valid, but never
with TREADY, because neither the dispatcher's ``re_ready`` nor the channel
buffer's column ready depends on the valid.

A start beat inside a running job is the one beat that the match does not
drop, because it must end that job with its tag error. The framer marks it
instead, and the mark stays while the beat waits for the sink. Once taken,
the beat ends the job and is discarded rather than held, even if its tag
was uncancelled in the meantime, so it never becomes the first beat of the
new job. A start beat already in the hold register is dropped in the cycle
after its tag is cancelled, also while no job is loaded or while the job it
ended is still being padded.

Once an item is offered with its last beat waiting at the port, it stays
offered until the sink takes it, because the dispatcher plans admission
from the offered RE. A register set while such an item waits masks the
look-up and the registered drop for that beat, so a tag cancelled by a
rejected descriptor in that wait leaves the beat as data. Only an abort
withdraws an offered item.

Output side
-----------

The reorder buffer has ``reorder_depth`` (256) entries indexed by the
sequence number. Results are written into two banks chosen by the low bit
of the sequence number, each a 128-entry ``ldg_ram_1r1w`` with a separate
write port, and lanes that want the same bank are served in rotating order.
The slot and framing flags come from the dispatcher at admission. The
reader issues the head entry once it is written, the word comes out of its
bank two cycles later into a three-entry output buffer, and one credit
returns per release. Because each admitted RE owns its entry, a lane's
result is not refused for lack of space.

A bank arbitrates in one cycle and writes in the next. It registers the
one-hot grant with the sequence number and slot of the chosen result, and
in the next cycle ``result_ready`` of that lane is the registered grant. The
bank then takes the result from the lane port and writes it. The lane must
hold an offered result until it is taken, so its result FIFO serves as the
data register and only the grant and the index are stored. The write
enable and address of the macros come from these registers, and no path
runs from a lane's valid through the arbitration into the banks. A lane is
left out of the arbitration in the cycle its result is taken, because its
next result shows only one cycle later, so one lane writes at most every
other cycle. The round robin still grants every lane that holds a result
at least once every ``num_lanes`` cycles. An entry can be read in the cycle
after its write. A result that meets no other lane at its bank and finds
the head waiting for it is therefore on offer to the output side five
cycles after the lane first offered it (grant, write, issue, read, output
buffer).

The banks use ``ldg_ram_1r1w`` at ``READ_LATENCY`` 2, so the read and the
write requests are registered once more next to the macros, one copy per
four macros, before they reach the 41 macros of a bank. A read issued in
cycle t sits in the issue stage in t + 1, its word leaves the bank in the
read stage in t + 2 and it is on offer from t + 3. The write is delayed by
the same cycle, so a read issued after the write cycle still returns the
new word. The reader issues when the output buffer's entries and the two
stages together are fewer than three, counting a release in the same
cycle. Without backpressure one entry is then always in each stage and
one in the output buffer, and the head is released in every cycle. Under
backpressure the output buffer fills to three and the reader waits.

For example, lanes 2 and 5 offer sequence numbers 40 and 42 in cycle t,
and the pointer of bank 0 stands at lane 3. Lane 5 is granted in t and its
result is written in t + 1, while lane 2 is granted. Sequence number 40 is
written in t + 2, issued in t + 3 if it is the head, read in t + 4 and
offered from t + 6 on.

Every register that steers a whole 2,585-bit word has its own copy for
each group of 128 bits of the word, so that no flop drives more than about
130 pins. These are each bank's one-hot grant, which gates the lanes'
payloads into the bank's write data, the bank select of the read stage and
the output buffer's one-hot read pointer and write enables. The write
enable copies are set a cycle ahead, from the issue stage. The head
pointer has one copy for each select over the 256 entries (written flag,
abort of the head and of the next entry, clearing, and each of the four
metadata fields). The copies are named ``*_copy_q``, which synthesis keeps
as separate cells, and assertions check that they equal their register.

During an abort the reorder buffer releases nothing of an aborted slot
from the first cycle on. An entry of the slot in the output buffer is
withdrawn and dropped, a result of the slot from a lane is taken and
dropped, and the read head skips admitted entries of the slot two at a
time. A result granted in the cycle before the abort began is not written,
whether or not the lane still offers it. Entries of a slot that is not
aborted stay in order and hold the head until they are released, so the
drop never overtakes them. Every dropped entry returns its credit, up to
three per cycle, so a full buffer of aborted entries drains in about
``reorder_depth`` / 2 (128) cycles (129 with 256 entries in
``make test-reorder``). This is the longest drain of
the dispatcher, the lanes and the reorder buffer, well inside
``ABORT_DRAIN_CYCLES``.
``abort_idle`` is high when no admitted entry, grant, output-buffer entry
or read in either stage of an aborted slot is left and no credit is on its
way. An aborted entry already issued goes on through both stages and is
dropped from the output buffer.

``ldg_out`` routes each released result. An uplink RE goes through the
demapper as one half of eight layers, or two halves on consecutive cycles
for U > 8. A downlink RE goes through the precoder output as two halves of
32 antennas. The router holds a credit per formatter queue entry (32
RE entries for LLRs and symbols, 16 beat entries for precoded vectors), so
the demapper (9 cycles) and the precoder output (4 cycles) do not stall. It
starts an RE on one stream only when all released REs of the other stream
have left the block, which keeps the global job order on the two streams. A
stalled LLR stream therefore also holds a following downlink job.

The formatter joins the demapper halves, packs the layers towards byte 0
(two register stages), queues one entry per RE and sends it as one or two
512-bit beats. Precoded halves are queued as one entry per 1,024-bit beat.
Both streams end in the same output stage (``ldg_formatter_output``), which
moves the queue head into a two-entry output buffer, drives the port and
keeps track of the open packet. Each RE starts a new beat, TLAST marks the
last beat of the last RE of each OFDM symbol, and the first beat of a job
carries ``sof``. After a job's last beat has been taken, the formatter
offers ``done`` with the RE count. A job end enters an output buffer only
while no other job end is pending, so the ``done`` reports, and with them
the records, come in job order.

During an abort the router takes no release of a marked slot. A first half
that was already issued gets its second half without a release, so the
datapaths and the credits only ever see whole REs. What the output side
holds of the aborted jobs flows on into the formatter queues and is dropped
at the queue heads (one entry per cycle) and in the output buffers. Only a
beat that was already on offer stays until it is taken. If a packet of an
aborted job is then open, the output buffer offers one closing beat with
TLAST and TUSER.aborted set, the job's tag and symbols flag, and TDATA and
TKEEP zero. Once nothing of the marked slots is left, the formatter sends
each aborted job's done, oldest job first. Its RE count is kept per slot
and counts the REs whose last beat has left. ``abort_idle`` of ``ldg_out``
is high when the router, the datapaths, the queues and the output buffers
hold nothing, no closing beat is owed and every marked slot has had its
done.

The demapper and the precoder output stop counting saturations and SINR
terms of a marked slot from the first cycle of the abort. Their counts may
still include REs that had passed the counting stage (stage 3 for the
SINR, the last stage for saturations) but are dropped later. There are at
most 35 of them (``ABORT_OUTPUT_SLACK``): the 32 RE entries that the
router's LLR credits cover, the queue's two read-ahead registers and the
output-buffer entry behind the beat on offer, which itself leaves and is
counted. A job none of whose REs was counted reports zero, because a slot's
counts show only after the job's first RE has restarted them.

Wide words on the output side are steered as in the lane (see Lane inputs
and fan-out). Every register whose bit selects or enables a wide word has
one copy per group of about 128 loads, named ``*_copy_q`` and kept apart in
synthesis. Each copy has the same inputs as the register it copies, and an
assertion checks that they agree. The copies change no timing at the ports.

.. list-table::
   :header-rows: 1
   :widths: 44 32 24

   * - register
     - copies
     - loads per copy bit
   * - router half select of the issue registers
     - one per layer of the uplink word (8), one per two antennas of the
       downlink word (16)
     - 81 and 80 multiplexer selects
   * - read-ahead head select and write enables of the formatter queues
     - one per 128-bit slice of the entry (9 in each queue)
     - 128
   * - head and tail pointers and offer flags of the output buffers
     - one per 128-bit slice of the beat (5 for LLRs, 9 for precoded
       vectors)
     - 128 (head select, write enable, port select)
   * - beat select of an LLR entry's TDATA
     - one per 128 bits (4)
     - 128
   * - demapper half flag, for joining two halves in the formatter
     - one per 128 bits of the RE entry (8)
     - 128
   * - router slot for the demapper's parameter lookups
     - one per layer (8)
     - about 60 (modulation, scale, layer count, RE count)
   * - demapper reciprocal RE count (SINR terms)
     - one per four layers (2)
     - 128 multiplier inputs
   * - demapper slot and clear flag of the SINR accumulator update
     - one per two layers (8)
     - 112 multiplexer selects
   * - demapper started flag of a slot's SINR means
     - one per four layers (4 per slot)
     - 128
   * - demapper slot of the bit-order table lookup
     - one per two modulations (2)
     - 80
   * - demapper LLR shift of stage 7
     - one per label bit in each layer (4)
     - 98 shifter selects
   * - demapper output slot, for the formatter's layout and tag lookups
     - two
     - 96 (gaps) and about 64 (unit counts, total, tag)
   * - precoder output gain and shift
     - one per antenna (32)
     - two multipliers, 74 shifter selects

The formatter takes a second demapper half in the cycle after the first,
so the low half of an RE is simply the demapper data of the cycle before.
Its 512 registers load every cycle and need no write enable.

Flow control
------------

The lane loop never stalls. Everything else waits on a handshake or a
credit, as listed below. Backpressure on an output stream travels back
step by step: the formatter queue fills, the router stops, the reorder
buffer stops releasing, credits stop returning, admission stops once 256
REs are outstanding, and the ingress holds TREADY low.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - point
     - waits
     - until
   * - rx or symbol stream
     - last beat of an RE
     - the dispatcher accepts the RE
   * - channel stream
     - next column
     - the channel buffer's column register is free
   * - column write
     - channel buffer writer
     - the bundle is FREE (first column), the SRAM port is not taken by a
       fill or a table write, and the written queue has room (last column)
   * - written event
     - channel buffer queue of 4
     - the dispatcher has placed its previous bundle
   * - fill request
     - dispatcher fill queue of 4
     - the buffer has a free request register
   * - emit
     - finished context (DONE)
     - a result-FIFO credit
   * - lane result
     - result FIFO
     - its reorder bank granted the lane in the cycle before
   * - release
     - reorder output buffer
     - the output side takes it
   * - output router
     - released result
     - formatter queue credits, and all released REs of the other stream
       have left
   * - output streams
     - formatter output buffer
     - TREADY
   * - job done
     - formatter
     - the engine takes the previous ``done``
   * - record
     - job engine
     - the completion ring has room

The ports themselves are held not ready and not valid while the block is in
reset and in the first cycle after the synchronized reset is released, as
the interface specification (section Reset) requires.

Budgets
-------

Throughput
~~~~~~~~~~

A lane issues one pass per cycle. An RE takes U K passes uplink and U K + 1
downlink. At U = 8 and K = 3 an RE costs 24 passes, and eight lanes give
at most 8 / 24 = 1/3 RE per cycle. The input side accepts up to one RE
every two cycles and the LLR output one RE per cycle at 8 layers, and
neither limits. The cost comes from three places: U preprocessing passes
per bundle and job, phases left empty while an RE waits for its fill, and
the channel buffer's one port, which moves one row per cycle for all lanes
(U + 1 rows per fill). The requirement's 0.31 RE per cycle is measured at
12-subcarrier bundles by ``make perf``.

Smaller bundles cost more fills per RE. The table gives throughput and worst
latency against bundle size at U = 8, K = 3 and B = 64, measured by
``make perf`` on commit 6fb7794 with slots of 14 symbols x 96 bundles. A
preloaded slot has its whole channel written before its first received
vector, and its rate is its REs over the cycles from the first
received-vector beat to the last LLR beat. Streamed slots run three back to
back, each slot's channel coming in while the slot before it runs, and the
rate is the middle slot's REs over the cycles between the last output beats
of the first and second slots. Bundles of 1 and 2 subcarriers miss the
requirement's 0.31 RE per cycle in every set-up, and 4 subcarriers miss it
with streamed slots. These misses are listed as known issues.

.. list-table::
   :header-rows: 1
   :widths: 40 10 10 10 10 10 10

   * - bundle size
     - 1
     - 2
     - 4
     - 6
     - 8
     - 12
   * - preloaded, RE/cycle
     - 0.0813
     - 0.1602
     - 0.3142
     - 0.3274
     - 0.3182
     - 0.3266
   * - preloaded, worst latency
     - 460
     - 459
     - 452
     - 536
     - 555
     - 543
   * - three slots, shared bundles, RE/cycle
     - 0.0784
     - 0.1543
     - 0.3023
     - 0.3287
     - 0.3285
     - 0.3281
   * - three slots, shared bundles, worst latency
     - 461
     - 461
     - 451
     - 527
     - 549
     - 553
   * - three slots, disjoint bundles, RE/cycle
     - 0.0791
     - 0.1571
     - 0.3078
     - 0.3297
     - 0.3198
     - 0.3285
   * - three slots, disjoint bundles, worst latency
     - 460
     - 462
     - 452
     - 522
     - 549
     - 553

With shared bundle indices each write of the next slot's channel waits for
the release after the current slot's last symbol, so the next slot's channel
finishes 146 to 1,796 cycles after the current slot's last output.

Latency
~~~~~~~

The budget below is computed from the pipeline depths in the RTL for an
uplink RE at U = 8 and K = 3 without backpressure. It counts from the
cycle the RE's last beat is accepted to the cycle its LLR beat is valid.

.. list-table::
   :header-rows: 1
   :widths: 60 14 26

   * - step
     - cycles
     - set by
   * - acceptance to first pass, phase wait and fill included
     - at most 160
     - ``admission_bound``, asserted
   * - first pass to the result in the result FIFO (23 turns of 16, then
       the lane's input register and stages 0 to 12 of the last pass)
     - 382
     - loop length
   * - reorder grant, write, two-cycle read and output buffer
     - 5
     - ``ldg_reorder``
   * - router issue register
     - 1
     - ``ldg_out``
   * - demapper
     - 9
     - ``ldg_demap``
   * - pack, queue read-ahead and output buffer
     - 6
     - ``ldg_formatter``
   * - total
     - 563
     - target 640

The remaining 77 cycles cover waiting for earlier sequence numbers, bank
conflicts at the reorder buffer's two write ports (eight lanes can finish
in the same cycle and take four cycles to write) and a final pass that
finds no credit. ``make perf`` measures the latency at this point.

Storage
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 44 26 30

   * - store
     - size
     - kind
   * - column store, per lane
     - 32 x 2,048 bits
     - 15 ``ldg_ram_1r1w`` slices, 45 fakeregfile_32x46 in all
   * - column carried with the pass, per lane
     - 11 x 2,048 bits
     - registers
   * - residuals in the loop, per lane
     - 16 x 2,560 bits
     - registers
   * - rx queue, per lane
     - 8 x 2,048 bits
     - ``ldg_ram_1r1w``, 45 fakeregfile_32x46
   * - z/v store and symbol store, per lane
     - 2 x 16 x 512 bits
     - ``ldg_ram_1r1w``, 2 x 12 fakeregfile_32x46
   * - layer tables, per lane
     - 32 x 128 bits
     - registers
   * - input registers for the rx vector and the fill row, per lane
     - 2 x 2,048 bits
     - registers
   * - result FIFO and demapper FIFO, per lane
     - 4 x 2,594 and 4 x 784 bits
     - registers
   * - reciprocal and inverse square root tables, per ``ldg_recip``
     - 2 x 2,048 x 18 bits
     - constant tables
   * - channel buffer
     - 288 x 17 x 2,048 bits (9.4 Mbit of columns and 0.6 Mbit of layer
       tables)
     - ``ldg_ram_1p``, 160 fakeram7_256x256
   * - channel buffer request stage, one copy per group of four macros
     - 40 x (256 + 8 + 1 + 4) bits
     - registers
   * - channel buffer fill registers, one per lane
     - 8 x 2,048 bits
     - registers
   * - reorder buffer
     - 2 x 128 x 2,585 bits
     - ``ldg_ram_1r1w``, 82 fakeregfile_128x64
   * - reorder request stage and output buffer
     - request copies per group of four macros, 3 x 2,585 bits
     - registers
   * - formatter queues
     - 32 LLR entries and 16 precoded entries
     - ``ldg_ram_1r1w``, 46 fakeregfile_32x46

Each lane has 512 real multipliers in its two vector units, plus a few in
the coordinate update and the post-path.
