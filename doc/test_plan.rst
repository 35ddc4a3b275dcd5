Test plan
=========

Every testbench is built once with Verilator line, branch and user
coverage, and every simulation writes its own coverage file next to its log:
one per unit-test build, one per lane test and one per top-level case.
``make test`` runs them and ``make coverage`` merges the files of the unit
tests and of the top-level cases of the ``ci`` group with
``verilator_coverage``. It then checks three things, and fails if any is
unmet or if a coverage file is missing or has a line it cannot read:

* at least 90% of the line points and 90% of the branch points of ``rtl/``,
  summed over all runs, builds and instances;
* every exclusion is listed with its reason in ``dv/cover/exclusions.tsv``
  and its line is still found;
* every cover point of the table below was hit at least once, and no cover
  point outside the table exists.

The report, with every point that was not reached, is written to
``coverage_report/coverage.txt`` in the build folder. A failed simulation
stops without writing its file, and a failed test earns no coverage anyway,
so a top-level case on the known-failing list is counted only when it
passed. Every other case and unit test must have left its file.

Cover points
------------

The cover points sit in modules under ``dv/cover/`` that are bound into the
design, so the RTL carries none of them. ``ldg_cover_top`` is bound into
``ldg_top`` and reads the top-level ports and the nets between the units.
``ldg_cover_recip`` is bound into every ``ldg_recip``, ``ldg_cover_reorder``
into every ``ldg_reorder`` and ``ldg_cover_chan_buf`` into every
``ldg_chan_buf``, so the unit tests of the lane, the reciprocal unit, the
reorder buffer, the dispatcher and the channel buffer count towards them as
well as the top-level cases.

Job parameters are sampled once per job, in the cycle its slot is loaded.
Record status and error codes are taken from the first write beat of each
completion record (status in byte 5, code in byte 7) and from APB reads of
ERROR_INFO, so an AXI4 write error, which has no record, is counted too.

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - cover point
     - name
     - expected from
   * - MMSE job
     - ``cg_job.mode.mmse``
     - ``up_layers_1`` and most uplink cases
   * - box job
     - ``cg_job.mode.box``
     - ``box_basic``
   * - downlink job
     - ``cg_job.mode.downlink``
     - ``down_basic``
   * - QPSK layer
     - ``cg_modulation.modulation.qpsk``
     - ``up_mod_qpsk``
   * - 16-QAM layer
     - ``cg_modulation.modulation.qam16``
     - ``up_mod_16qam``
   * - 64-QAM layer
     - ``cg_modulation.modulation.qam64``
     - ``up_mod_64qam``
   * - 256-QAM layer
     - ``cg_modulation.modulation.qam256``
     - ``up_mod_256qam``
   * - one layer
     - ``cg_job.layers.one``
     - ``up_layers_1``
   * - sixteen layers
     - ``cg_job.layers.sixteen``
     - ``up_layers_16``, ``box_layers_16``, ``down_layers_16``
   * - one iteration
     - ``cg_job.iterations.one``
     - ``up_iter_1``
   * - eight iterations
     - ``cg_job.iterations.eight``
     - ``up_iter_8``
   * - 16 antennas
     - ``cg_job.antennas.ant16``
     - ``up_ant_16``
   * - 32 antennas
     - ``cg_job.antennas.ant32``
     - ``up_ant_32``
   * - 64 antennas
     - ``cg_job.antennas.ant64``
     - ``up_ant_64``
   * - bundle of one subcarrier
     - ``cg_job.bundle_size.one``
     - ``up_bundle_1``
   * - bundle of 12 subcarriers
     - ``cg_job.bundle_size.twelve``
     - ``up_bundle_12``
   * - a lane writes the layer table of a bundle with a zero column while
       its job is in box mode
     - ``ldg_cover_top.box_zero_column``
     - ``box_zero_column``
   * - reciprocal unit input that is an exact power of two (table entry 0)
     - ``ldg_cover_recip.recip_power_of_two``
     - ``up_recip_corners``, reciprocal unit test
   * - reciprocal unit table read at the top entry (address 2,047)
     - ``ldg_cover_recip.recip_top_entry``
     - ``up_recip_corners``, reciprocal unit test
   * - received beat with a full-scale sample (+32,767 or -32,768) whose
       block exponent differs from that of the previous symbol of the job
     - ``ldg_cover_top.full_scale_exponent_change``
     - ``up_exponent_change``, ``up_full_scale``
   * - CTRL.ABORT written while a lane issued a pass within the last 16
       cycles, then a record with status 3 written
     - ``ldg_cover_top.abort_with_contexts_in_flight``
     - ``abort_mid_job``
   * - every reorder-buffer entry admitted and not yet released
     - ``ldg_cover_reorder.reorder_full``
     - reorder unit test
   * - two lanes offer a new result for the same reorder bank in one cycle
       while the release is stalled (valid and not ready)
     - ``ldg_cover_reorder.bank_pair_stalled``
     - reorder unit test (same-bank pairs, release stalled in 80% of the
       cycles), ``up_bank_pairs_u1``, ``up_bank_pairs_u2``,
       ``up_bank_pairs_long``
   * - a fill with the layer table accepted in the cycle after the table
       write-back of its bundle was passed to the SRAM
     - ``ldg_cover_chan_buf.fill_after_table_write``
     - channel-buffer unit test only. At the top level the dispatcher asks
       for such a fill six cycles after the write-back at the earliest
   * - a column write in the SRAM's request stage while its bundle is
       released by an abort
     - ``ldg_cover_chan_buf.column_write_released``
     - channel-buffer unit test
   * - an abort whose first cycle finds a row read of its slot in the
       SRAM's request stage
     - ``ldg_cover_chan_buf.abort_read_in_flight``
     - channel-buffer unit test, ``abort_sweep_fill``, ``abort_sweep_chan``,
       ``abort_sweep_downlink``
   * - record status 0, OK
     - ``cg_status.status.ok``
     - every case
   * - record status 1, malformed descriptor
     - ``cg_status.status.malformed``
     - ``desc_malformed_each``
   * - record status 2, AXI4 read error
     - ``cg_status.status.axi_error``
     - ``axi_read_error``
   * - record status 3, aborted
     - ``cg_status.status.aborted``
     - ``abort_mid_job``
   * - ``ERR_MODE``
     - ``cg_error.code.mode``
     - ``desc_malformed_each``
   * - ``ERR_LAYERS``
     - ``cg_error.code.layers``
     - ``desc_malformed_each``
   * - ``ERR_ITERATIONS``
     - ``cg_error.code.iterations``
     - ``desc_malformed_each``
   * - ``ERR_ANTENNAS``
     - ``cg_error.code.antennas``
     - ``desc_malformed_each``
   * - ``ERR_BUNDLE_SIZE``
     - ``cg_error.code.bundle_size``
     - ``desc_malformed_each``
   * - ``ERR_SYMBOLS``
     - ``cg_error.code.symbols``
     - ``desc_malformed_each``
   * - ``ERR_BUNDLE_RANGE``
     - ``cg_error.code.bundle_range``
     - ``desc_malformed_each``
   * - ``ERR_REGULARIZER``
     - ``cg_error.code.regularizer``
     - ``desc_malformed_each``, ``desc_n0_zero``
   * - ``ERR_OUTPUT``
     - ``cg_error.code.output_format``
     - ``desc_malformed_each``
   * - ``ERR_AXI_READ``
     - ``cg_error.code.axi_read``
     - ``axi_read_error``
   * - ``ERR_AXI_WRITE`` (ERROR_INFO only)
     - ``cg_error.code.axi_write``
     - ``axi_write_error``
   * - LLR stream valid and not ready
     - ``ldg_cover_top.llr_backpressure``
     - every uplink case (random TREADY)
   * - precoded stream valid and not ready
     - ``ldg_cover_top.precoded_backpressure``
     - every downlink case (random TREADY)
   * - AXI4 AW valid and not ready
     - ``ldg_cover_top.axi_aw_backpressure``
     - every case (memory model ready 70% of cycles)
   * - AXI4 W valid and not ready
     - ``ldg_cover_top.axi_w_backpressure``
     - every case
   * - AXI4 AR valid and not ready
     - ``ldg_cover_top.axi_ar_backpressure``
     - every case
   * - lanes run passes of both job slots within 16 cycles of each other
       while the two jobs have different modes
     - ``ldg_cover_top.mode_change_no_drain``
     - ``mixed_up_down``, ``random_all_modes``
   * - a column of a later job is written into a bundle after the earlier
       job's last reader closed it, while the earlier job is still loaded
     - ``ldg_cover_top.bundle_refilled_behind_readers``
     - ``up_two_slots``, ``up_back_to_back``

Pipeline hazard cases
---------------------

Some hazards last only a cycle or two between registered stages: at the
channel buffer's SRAM port, on the fill bus and at the reorder buffer's bank
writes. The top-level cases below are shaped so that these cycles come up
many times in one run. They are in the ``ci`` group, and the model checks
every output beat and record of every job as usual.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - cases
     - stimulus
     - condition
   * - ``chan_writeback_fill_u1``, ``chan_writeback_fill_k8``,
       ``chan_writeback_fill_u2``
     - one job of 96 one-subcarrier bundles with one or two layers, its
       received vectors waiting at the port before their bundles are ready
     - a fill of a bundle for its REs right behind the bundle's layer-table
       write-back
   * - ``chan_handover_u1``, ``chan_handover_s1``, ``chan_handover_mixed``
     - three or four jobs back to back on the same buffer bundles, with
       symbols of 24 REs and one or two layers, so each channel is
       written faster than the job before reads its last symbol
     - the first column of a bundle waiting at the writer when the bundle
       is released
   * - ``abort_sweep_fill``, ``abort_sweep_chan``, ``abort_sweep_downlink``
     - 40 aborts each, one per epoch, whose APB writes complete on 40
       consecutive cycles (3 to 42) after a fixed channel beat of a job
       whose columns, preprocessing and fills are under way (one-layer
       bundles, eight-layer bundles, downlink). Every abort is followed by a
       small job on the aborted job's bundles, which must finish and match
       the model before the next abort
     - an abort meeting a fill, a table write-back or a column write at
       every cycle of its progress
   * - ``up_bank_pairs_u1``, ``up_bank_pairs_u2``, ``up_bank_pairs_long``
     - one iteration of one or two layers on all eight lanes, with the LLR
       sink ready in 20% of the cycles
     - results of two lanes reaching one reorder bank in the same cycle
       while the output stream is stalled

Two abort rules are reached in the unit tests only, because at the top
level the reorder buffer withdraws every release of an aborted slot and no
case begins an abort just as a preprocessing request starts. The
output-side testbench keeps releases of aborted slots on offer through an
abort (8 and 16 layers, and downlink) and checks that the router takes
none, and the dispatcher testbench begins an abort in the cycle in which a
written bundle's preprocessing would start and checks that no quarter is
allocated for it and no fill of the slot is offered.

State left by a cut job or fetch
--------------------------------

Two kinds of state can outlive the work that made it: the running figures
that a lane keeps over a bundle's PRE passes (zero-column count and L_min),
and a descriptor read that is still open when the ring stops. The tests
below start the next bundle or fetch right behind such a cut, so a stale
figure or index shows in the next write-back, record or register read.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - test
     - stimulus
     - checked
   * - lane ``abort_pre``, ``abort_pre_downlink``
     - abort after three of the eight PRE passes of a bundle whose layer 0
       is a zero column and layer 1 a weak column, then clean bundles of
       the next jobs preprocessed on the same lane (MMSE with six layers,
       or downlink with two layers at B = 64)
     - zero-column count, s_shift and every entry of each write-back, and
       every result, against the model
   * - engine, ENABLE cleared during a fetch
     - DESC_CONS = 5, the read of descriptor 5 held after three beats,
       CTRL = 0, DESC_CONS = 9, then the last five beats
     - no job, DESC_CONS 9, and descriptor 9 is the next one read once
       ENABLE is set
   * - engine, ENABLE set again before the last beat
     - as above, ENABLE set again while the last beat is held, once with
       DESC_CONS moved to 9 and once left at 5
     - the descriptor is discarded, then the one at DESC_CONS is read and
       runs
   * - engine, write error during a fetch
     - a record write gets an error response while the next descriptor's
       read is held, and software writes DESC_CONS while the ring is
       halted
     - HALTED, ERROR_INFO of the write, no job or record from the read,
       and the ring goes on at software's DESC_CONS after RESTART
   * - engine, read error after ENABLE is cleared
     - CTRL = 0 during a descriptor read that ends with an error response
     - ERROR, ERROR_INFO with ``ERR_AXI_READ`` and the index, HALTED, no
       record, and the same descriptor read again after RESTART
   * - engine, abort with a burst held open
     - ABORT written while the memory holds a descriptor read (at AR,
       before its first R beat, mid-burst or at RLAST, with and without a
       job in flight), the record of a job that finished before the abort
       (at AW, W beat 0, 9 or 15, or B), the aborted job's own record (at
       AW, mid-burst or B), or a record and a read together, each released
       more than ``ABORT_DRAIN_CYCLES`` cycles later
     - no ABORT_DONE while the burst is open, STATUS.ABORTING set, ABORT_DONE
       no earlier than the cycle after the closing RLAST or B handshake, the
       discarded descriptor read again and run, DESC_CONS and every record

One more engine case runs three jobs against a memory that raises
AWREADY only while WVALID is high, which AXI4 allows a subordinate. Every
record must be written and the block must end idle.

The engine testbench also checks every job load against the last read
burst: no job may be loaded from a read during which ENABLE was cleared,
ABORT was written or a write error response halted the ring.

No directed top-level case clears ENABLE or halts the ring during a fetch.
The top-level testbench never clears ENABLE, and its write-error case
fetches the next descriptor only after the failed record write. The soak
reaches the fetch rule when a record write with an error response halts the
ring while the next descriptor is read. That read is discarded and made
again after RESTART, and the testbench accepts one repeat of the read
before it for each such response. The model is not changed, because a
discarded and refetched descriptor gives the same job and record.

The soak's software writes RESTART on a record write error without looking
for a rejected descriptor whose record is still to come. When the rejection
was made before that RESTART, the halt it set is already cleared, and
DESC_CONS still points at the descriptor, so the block reads it again after
its record, rejects it again and writes a second record (interface
specification, Errors). The testbench expects that second record whenever
the descriptor is read again after its first record. It must carry the same
index, tag, status and error code, raise ERROR with JOB_DONE and leave the
same ERROR_INFO, and the read must follow a RESTART written after the
rejected read. An ERROR for a rejection with HALTED already clear is taken
only in that case, and the software then waits for the second record. Once
the ring is halted on the rejection, it moves DESC_CONS past the descriptor
and writes RESTART as usual. Each such read adds one allowed repeat to the
fetch order.

The read again can come before software has read STATUS for the first
record. HALTED is then already set by the second rejection, so software
moves DESC_CONS past the descriptor at once, and the second record is still
owed, because the rejection was made before the move. The second record is
owed as soon as a RESTART has come more than three cycles after the
rejected read with DESC_CONS still on the descriptor, so the case does not
end before it is written, and a case whose second record never comes fails.

Two top-level cases cut a read by an abort instead. In ``abort_desc_fetch``
the read is that of the next epoch's first descriptor, posted early. In
``abort_own_desc_fetch`` ABORT is written one cycle after the read of the
epoch's second descriptor is accepted, with a memory latency of eight
cycles. Job 0 gets its status-3 record, while job 1 gets no record before
ABORT_DONE, is read again and runs in full ahead of the next epoch's job.
DESC_CONS after ABORT_DONE and the repeated read are checked, and the case
fails if every descriptor of the epoch was accepted before the abort.

Abort beside a full completion ring
-----------------------------------

A job whose last beat has left keeps its status-0 record even when the
completion ring has no room for it, and that record is not part of a later
abort (interface specification, Abort). The engine testbench reaches this
with a two-entry completion ring. Job 0's record fills the ring, job 1
finishes and its record waits for room. Every case below writes ABORT with
ENABLE set, and ends with software consuming the records and one more job
that runs normally.

.. list-table::
   :header-rows: 1
   :widths: 26 34 40

   * - test
     - stimulus
     - checked
   * - engine, abort beside a full ring
     - ABORT written with no job in flight
     - job 1 is not aborted, ABORT_DONE comes within ``ABORT_DRAIN_CYCLES``
       cycles of the write with IRQ_STATUS showing ABORT_DONE alone,
       STATUS.ABORTING is clear, and no record write starts during the
       abort or in the 200 cycles after it. Once CPL_CONS is advanced, exactly one
       record follows, job 1's with status 0, with JOB_DONE, CPL_PROD and
       JOBS_DONE past it
   * - engine, abort beside a full ring, later job in flight
     - job 2 accepted and its done held when ABORT is written, and software
       waits for ABORT_DONE before it advances CPL_CONS
     - ABORT_DONE comes within ``ABORT_DRAIN_CYCLES`` cycles of the write
       while both records wait, STATUS.BUSY stays set and no descriptor is
       read while both slots wait. Each CPL_CONS write then lets one record
       through in descriptor order, job 1's with status 0 and then job 2's
       with status 3, with every statistic and flag taken at the job's done
   * - engine, abort against the CPL_CONS write
     - both set-ups above, with the abort write completing two or three
       cycles before or after the CPL_CONS write that makes room
       (scripted back-to-back APB writes)
     - as above, except that the status-0 record may be written during the
       abort. ABORT_DONE comes within ``ABORT_DRAIN_CYCLES`` cycles of the
       write or of the record's B handshake, with no burst open
   * - engine, abort against job 1's done
     - job 1's done taken one cycle before, in, or one cycle after the cycle
       of the abort write
     - before the write and in its cycle, job 1 is complete and the checks
       of the first row apply. After it, job 1 is aborted, its status-3
       record waits for room and ABORT_DONE comes only after that record

One APB port completes two writes no closer than two cycles apart, so the
abort cannot land in the cycle of the CPL_CONS write or next to it. In
these runs the engine offers the waiting record's AW in the cycle after the
CPL_CONS write. An abort two cycles after the write therefore meets the
record in its first cycle on offer, and an abort two cycles before it has
raised ABORT_DONE before the ring has room. All 13 runs pass on the current
RTL.

At the top level, ``abort_full_ring`` follows the rule that a full ring never
holds back ABORT_DONE. The completion ring has two entries and software
leaves CPL_CONS alone until ABORT_DONE. Job 0's record fills the ring, job 1
is complete with its record waiting, and job 2 is aborted after 20 LLR
beats. ABORT_DONE must come within ``ABORT_DRAIN_CYCLES`` cycles plus the
time spent waiting on the streams and the memory, or the case stops on its
watchdog. Software then drains the ring one record at a time, and job 1's
status-0 record and job 2's status-3 record must follow in that order, the
second checked like every aborted record. Jobs on the freed bundles run in
the next epoch.

Interrupts, error records and the cycle count
---------------------------------------------

The top-level testbench logs the handshake of every record write response,
and checks every read of IRQ_STATUS against that log in every case. JOB_DONE
must be set once a response that came after the bit's last W1C clear is six
cycles old (the four cycles of the interface specification and two for the
APB access), and it must not be set when no response has come since that
clear. When ERROR is read for a record (a rejected descriptor or a record
write with an error response), the same read must show JOB_DONE.

One ERROR bit stands for every error record raised before the W1C write
that clears it, so a poll can find two of them behind one bit, for example a
record write error and the record of the rejected descriptor behind it, or
the two records of a descriptor rejected twice. The testbench takes every
error record whose ERROR was certainly raised before the W1C write (its
write response at least six cycles earlier, as for JOB_DONE). A record
whose response came within those six cycles may have raised ERROR on either
side of the write, so it is kept until a later read shows ERROR set, or
shows it clear after the record's ERROR was certainly raised. A read that
shows ERROR with no error record written before it fails, and so does a read
that shows it clear after an error record that no W1C write can have
cleared. ERROR_INFO must name an error record raised before the read, and
no earlier one than the last that was certainly raised. HALTED may be clear
only when the halt of every record taken came before the last RESTART.
Otherwise software moves DESC_CONS past the latest rejected descriptor
among them and writes RESTART once.

The cycles field of every record with status 0 is compared with the
testbench's own count at the ports. The model replays the ingress rules and
gives each input beat to the job that takes it, or marks it dropped, so a
dropped start-of-job beat never starts a job's count.

.. list-table::
   :header-rows: 1
   :widths: 26 37 37

   * - case
     - stimulus
     - checked
   * - ``desc_rejected_irq``
     - job 0, a descriptor with K = 0 whose beats are sent, then job 2
     - after the error record, IRQ_STATUS shows JOB_DONE and ERROR,
       ERROR_INFO holds ``ERR_ITERATIONS`` and index 1, STATUS.HALTED is set
       and DESC_CONS is 1. After the W1C write IRQ_STATUS shows neither bit,
       JOBS_DONE and CPL_PROD count both records and HALTED stays set.
       After DESC_CONS = 2 and RESTART, HALTED and ERROR are clear and job 2
       matches the model
   * - ``axi_read_error_irq``
     - the same jobs, with an error response on the read of descriptor 1
     - as above, with status 2 and ``ERR_AXI_READ``
   * - ``desc_rejected_write_error``
     - job 0 with L = 0, its beats not sent, and its record's write given
       an error response, then job 1
     - exactly one ERROR, raised with JOB_DONE, ERROR_INFO holds
       ``ERR_AXI_WRITE`` and index 0 and DESC_CONS is 0. After DESC_CONS = 1
       and RESTART job 1 matches the model
   * - ``tag_stray_later_job``
     - three uplink jobs, job 1 with 16 symbols, and received vectors
       offered in about 30% of the cycles. Ahead of job 0's channel, a
       start-of-job channel beat with job 2's tag
     - the beat is dropped into job 0's tag_errors, job 2's first beat is a
       channel beat taken later and ahead of its received vectors, and job
       2's cycles count from that beat
   * - ``tag_stray_later_job_rx``
     - as above with the dropped beat on the received-vector stream, and
       the streams held for 300 cycles so that both descriptors are
       accepted first
     - as above, with job 2's first beat on the channel stream

The five cases are in the ``ci`` group and pass on the current RTL, as does
every other case of the group with the checks above.

Next job's first beat in the middle of a job
--------------------------------------------

When the next job's first beat arrives in the middle of a job, the ingress
holds it, completes the current job with zeros and then starts the next
job with the held beat (interface specification, Errors). In the cases
below, job 0's input on one stream stops at a given beat and job 1's input
follows at once. The streams are held for 300 cycles, so that both
descriptors are accepted before the cutting beat arrives. The model pads
job 0 and gives the held beat to job 1, so every output beat, both records
and job 1's cycle count from its held beat are checked as in any other
case. Job 0's record must show status 0, flag bit 1 and one tag error, and
one framing error with flag bit 0 where the cut falls inside an item. The
testbench also checks that the model's record of job 0 shows the cut that
the case asks for, so a stimulus that misses it fails. No case may raise
IRQ_STATUS.ERROR or halt the ring.

.. list-table::
   :header-rows: 1
   :widths: 28 56 16

   * - case
     - job 1's first beat comes in place of
     - framing errors
   * - ``tag_next_job_mid_rx``
     - the second beat of RE 7 of job 0's 12 (received vectors)
     - 1
   * - ``tag_next_job_rx_boundary``
     - the first beat of RE 4, in the middle of symbol 0
     - 0
   * - ``tag_next_job_last_re``
     - the second beat of job 0's last RE
     - 1
   * - ``tag_next_job_last_re_whole``
     - the first beat of job 0's last RE
     - 0
   * - ``tag_next_job_mid_sym``
     - RE 8 of 12 of a downlink job (layer symbols), job 1 downlink too
     - 0
   * - ``tag_next_job_mid_chan``
     - the second beat of column 1 of bundle 1 of uplink job 0's three
       (channel columns), job 1 downlink. The later columns are zero and
       counted as zero columns
     - 1
   * - ``tag_next_job_last_column``
     - the second beat of uplink job 0's last column, job 1 downlink
     - 1

In ``tag_next_job_last_re`` and ``tag_next_job_last_column`` the cut item
is the job's last, so no whole RE or column is left to fill, and the job
still counts one tag error besides the framing error of the cut item. All
seven cases pass.

Start beats inside a job and held first beats
---------------------------------------------

A beat with sof set is never taken as data. Once a job has taken its first
beat, any later start beat ends the job's input whatever its tag, and the
job is completed with zeros, counts exactly one tag error and counts one
framing error if the beat cuts an item (interface specification, Errors).
The beat is then held. If its tag is cancelled on the stream, it is dropped
silently at once. Otherwise it is the first beat of the next job on the
stream, and once that job's descriptor is accepted, the beat is taken if
its tag is the job's and otherwise dropped into that job's tag_errors. Any
other beat of a cancelled tag, with or without sof, is dropped silently as
it arrives, whether or not the stream has a current job (interface
specification, Cancelled tags). So a beat of an aborted, rejected or
timed-out job never becomes data of the job behind it and never waits for
a later job.

Two testbench features reach these corners. The knob ``late_desc`` holds
back the descriptors from a given position until a given beat has been
offered at its port for a given number of cycles (200 in these cases), so
the beat arrives before its descriptor is accepted. An epoch that follows an abort can carry the last
beats of the previous epoch's stream into its model (the case line
``carry``), so a first beat offered before the abort and held over it is
checked against the jobs after the abort. The testbench then checks that
this beat was offered by the abort's edge. Every output beat, every record
and the cycle count are checked as in any other case. The testbench also
checks that the model's record of the cut job shows status 0, flag bit 1,
one tag error and the framing errors of the table, and that the record of
the job after it shows the tag errors of the table, so a stimulus that
misses its corner fails. In the cases held over an abort the cut job is
aborted. The beat that cuts it is on offer but not taken at the abort's
edge, so the cut job's tag error and the framing error of the cut item are
checked as a range (see Input counts of an aborted job).

.. list-table::
   :header-rows: 1
   :widths: 26 50 12 12

   * - case
     - stimulus
     - framing errors of the cut job
     - tag errors of the next job
   * - ``tag_next_job_late_mid_rx``
     - job 1's first received-vector beat in place of the second beat of
       RE 7 of job 0's 12, with job 1's descriptor posted 200 cycles after
       the beat is offered
     - 1
     - 0
   * - ``tag_next_job_late_last_re``
     - the same in place of the second beat of job 0's last RE
     - 1
     - 0
   * - ``tag_next_job_late_last_column``
     - downlink job 1's first channel beat in place of the second beat of
       uplink job 0's last column, descriptor posted late
     - 1
     - 0
   * - ``tag_next_job_late_last_sym``
     - downlink job 1's first layer-symbol beat in place of downlink job 0's
       last RE, descriptor posted late. A layer-symbol item is one beat, so
       the beat cannot cut an item on this stream
     - 0
     - 0
   * - ``tag_other_mid_rx``
     - a start beat of tag 0x5A between the two beats of job 0's RE 7, then
       the rest of job 0 and job 1, with both descriptors accepted first.
       The rest of job 0 is dropped while job 1 waits
     - 1
     - 1
   * - ``tag_other_rx_boundary``
     - the same after job 0's RE 3
     - 0
     - 1
   * - ``tag_other_last_re``
     - the same between the two beats of job 0's last RE
     - 1
     - 1
   * - ``tag_other_late_last_re``
     - as ``tag_other_last_re``, with job 1's descriptor posted 200 cycles
       after the start beat is offered
     - 1
     - 1
   * - ``tag_cancelled_mid_rx``
     - a start beat with the tag of a rejected descriptor (index 1, K = 0)
       between the two beats of job 0's RE 7. The next job is job 2,
       fetched after RESTART
     - 1
     - 0
   * - ``tag_other_mid_chan``
     - a start beat of tag 0x5A between the two beats of column 1 of bundle
       1 of uplink job 0's three, job 1 downlink
     - 1
     - 1
   * - ``tag_other_last_column``
     - the same in uplink job 0's last column
     - 1
     - 1
   * - ``tag_other_mid_sym``
     - a start beat of tag 0x5A after downlink job 0's RE 2. No item is cut
       on this stream
     - 0
     - 1
   * - ``tag_other_last_sym``
     - the same ahead of downlink job 0's last RE, which follows it and is
       dropped
     - 0
     - 1
   * - ``tag_held_abort_rx``
     - job 1's first received-vector beat in place of the second beat of
       job 0's last RE, before job 1's descriptor is posted. The abort is
       written 40 cycles after job 0's last beat is taken, and the missing
       beat of job 0 is sent after ABORT_DONE, with job 1's descriptor.
       A source that keeps each stream in order never sends a beat of job 0
       after job 1's first beat, but the case still runs, because the
       interface drops such a beat wherever it arrives
     - 1
     - 0
   * - ``tag_held_abort_before_rx``
     - as ``tag_held_abort_rx``, with job 0's beat sent right behind the
       first beat, so it waits at the port through the abort
     - 1
     - 0
   * - ``tag_held_abort_mid_rx``
     - as ``tag_held_abort_rx``, with the cut in RE 7 and three beats of job
       0 sent after ABORT_DONE
     - 1
     - 0
   * - ``tag_held_abort_chan``
     - downlink job 1's first channel beat in place of the second beat of
       uplink job 0's last column, the missing beat sent after ABORT_DONE
     - 1
     - 0
   * - ``tag_held_abort_sym``
     - downlink job 1's first layer-symbol beat in place of downlink job 0's
       last RE, which is sent after ABORT_DONE
     - 0
     - 0

The 18 cases are in the ``ci`` group and pass on the current RTL.

A first beat on the other RE stream never ends a job's wait, because the
streams have no order between them. In ``tag_lost_start_mode_change`` uplink
job 0's first received-vector beat has no start-of-job flag and job 1 is a
downlink job. Job 0 drops its received vectors uncounted and waits, and job
1's first layer-symbol beat stays on offer. ABORT is written 300 cycles
after job 0's last channel beat. Both records must show status 3, no RE and
no tag error, and the layer symbols of job 1 are carried into the next
epoch, whose jobs on the freed bundles are checked against the model. The
case is in the ``ci`` group and passes on the current RTL.

The ingress testbench checks the per-stream cancelled tags (interface
specification, Cancelled tags) in the cases below, which ``make
test-ingress`` runs. Throughout the run it also fails any beat of a tag
cancelled on its stream that waits more than one cycle at the port while
no job is loaded.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - case
     - stimulus and expected outcome
   * - ``cancelled_start_no_job``
     - input of an aborted job and of a rejected descriptor, start beats
       included, on all three streams with no job loaded. Every beat is
       dropped as it arrives and counted nowhere, and a job that reuses the
       aborted tag takes its input sent after its acceptance
   * - ``held_start_rejected_no_job``
     - a held start beat of a job not yet accepted whose descriptor is then
       rejected while no job is loaded. The beat is dropped, and the job
       accepted later starts from its own first beat
   * - ``cancel_boundary_rx``
     - a start beat of a cancelled tag at the port one cycle before the
       uncancel cycle is dropped, and a start beat that reaches the port in
       the uncancel cycle is the new job's first beat
   * - ``cancelled_start_in_job_rx``
     - a start beat of a cancelled tag cuts a job, which counts one framing
       and one tag error, and is dropped although the job with that tag is
       accepted while the cut job is still padded
   * - ``cancelled_start_waits_sym``
     - the same on the layer symbols with the beat waiting for the sink
       while its tag is uncancelled. It ends the job and is still dropped
   * - ``timeout_late_first_rx``
     - a job's received vectors end by the timeout while its channel is
       still sent. The last channel column, sent after the timeout, is
       taken, the job's late start beat is dropped uncounted while the next
       job waits, and a later job with the same tag takes its input

Input timeout
-------------

The input timeout is off at reset, and every case checks that
INPUT_TIMEOUT reads 0 after reset and reads back all ones and then the
case's value after writing them. Every case also checks IRQ_STATUS bit 3
(INPUT_TIMEOUT). The testbench notes the bit in every read, because the
interrupt handler's W1C write clears it. Every read after the record of a
job ended by the timeout must find it set or have found it before, and at
the end it must have been seen set exactly when the case expects a
timeout.

A case names each timeout it expects by the stream and the beat position
before which the stream's current job loses its input. The model treats
that point as a start beat that ends the job, except that the job gets
flag bit 5 and no tag error. A job still waiting for its first beat is
zero-filled in full, and an item cut short is completed with zeros and
counted once in framing_errors. A named timeout that ends no job fails the
case.

The timeout also cancels the job's tag on that stream, so every beat of the
job that comes later, its first beat included, is dropped uncounted as it
arrives (interface specification, Cancelled tags). The model has no time,
so the case marks these beats with the line ``ended`` (see Left-over input
of an ended job), and the model drops them before any tag check. A later
beat with the timed-out job's tag that the case leaves unmarked fails the
case where the model would count it as a tag or framing error or take it as
data, so no case can expect a tag error for such a beat.

A case can also hold a beat at its source for a given number of cycles
after the beat before it was taken or after one of the epoch's descriptor
reads ended. The block's idle count starts when the job is
accepted, a few cycles after its read ends, so a gap counted from the read
is a little longer than the idle count it gives.

A case can write INPUT_TIMEOUT at a time placed in the same way as a gap.
A gap can also hold the beats that an aborted epoch left at a port, named
by a negative position counted back from the next epoch's first beat, so
that their drop starts a known number of cycles after a descriptor read.
The idle count runs through such a drop while a job waits for its first
beat, and a timeout that falls inside it is named before that job's first
beat, which gives the same outcome.

.. list-table::
   :header-rows: 1
   :widths: 28 38 34

   * - case
     - stimulus
     - checked
   * - ``timeout_lost_start_mode_change``
     - INPUT_TIMEOUT 600. Uplink job 0's received vectors have no
       start-of-job flag, and two downlink jobs follow
     - job 0's vectors are dropped uncounted and its REs zero-filled, with
       status 0, flag bit 5 alone and no tag or framing error. The
       downlink jobs run after it and match the model
   * - ``timeout_lost_start_mode_change_down``
     - the same with a downlink job 0, whose layer symbols have no
       start-of-job flag, and two uplink jobs after it
     - as above, with zero layer symbols
   * - ``timeout_cut_mid_re``
     - INPUT_TIMEOUT 600. Uplink job 0's received vectors are held for 900
       cycles after the first beat of its sixth RE, and uplink job 1
       follows
     - job 0 gets status 0, flag bit 5 and one framing error, with the cut
       RE completed with zeros and the rest zero-filled. Its five late
       beats are dropped uncounted and job 1 matches the model with no tag
       error
   * - ``timeout_late_first_beat``
     - the same jobs, with job 0's first beat held until 900 cycles after
       its descriptor read
     - job 0 is zero-filled in full with flag bit 5. Tag 0 is then
       cancelled on the stream, so its late first beat is dropped uncounted
       like its other beats, and job 1 matches the model with no tag error
   * - ``timeout_gaps_not_cut``
     - INPUT_TIMEOUT 600 and gaps of 500 cycles before the first beat
       after three descriptor reads, inside a two-beat vector and column,
       between REs, between symbols and between bundles, on all three
       streams
     - every output and record exact, no flag bit 5, IRQ bit 3 never set
   * - ``timeout_stall_not_counted``
     - INPUT_TIMEOUT 600, with the LLR stream held for 3,000 cycles so that
       received vectors are refused for at least 1,200 cycles in a row
     - as above. The block's own stall never counts toward the timeout
   * - ``timeout_meets_abort``
     - INPUT_TIMEOUT 1,000. Job 0's vectors stop after 11 beats, and ABORT
       comes 500 cycles later with the LLR stream held until 700 cycles
       after the write. In the next epoch job 2's vectors stop inside an
       RE, and ABORT comes 1,400 cycles after the last one. The last epoch
       holds job 4's first vector for 700 cycles after its descriptor read
     - job 0's record has status 3 and no flag bit 5, so the idle count
       stopped at the write. Job 2's status-3 record has flag bit 5 and
       one framing error. Jobs 4 and 5 run to the end with no timeout, so
       the count restarted after ABORT_DONE
   * - ``timeout_off``
     - INPUT_TIMEOUT written to all ones and then 0, and gaps of 3,000
       cycles inside an RE, between symbols and before a downlink job's
       first layer symbol
     - nothing is cut and IRQ bit 3 is never set
   * - ``timeout_lowered_above_count``
     - INPUT_TIMEOUT 5,000. Job 0's received vectors are held for 1,500
       cycles after the first beat of RE 4, and INPUT_TIMEOUT is written to
       1,000 about 700 cycles into the gap. Job 1 has a gap of 800 cycles
     - job 0 is cut at the held beat, with one framing error and flag
       bit 5, because the count runs on across the write. A count restarted
       by the write would not reach 1,000 before the gap ends. Job 1 runs
       whole
   * - ``timeout_lowered_below_count``
     - INPUT_TIMEOUT 3,000. Job 0's vectors are held for 1,300 cycles ahead
       of its last RE, and INPUT_TIMEOUT is written to 500 about 1,000
       cycles into the gap. Job 1 has a gap of 800 cycles inside RE 2, and
       job 2 follows
     - job 0 ends at the write, with its last RE zero-filled and flag
       bit 5. Its two late beats are dropped while job 1 waits, which takes
       its first beat about 300 cycles after the cut. Job 1 is cut at its
       gap with one framing error, and job 2 runs whole
   * - ``timeout_zeroed_mid_count``
     - INPUT_TIMEOUT 1,000. Job 0's vectors are held for 2,200 cycles inside
       RE 4, with INPUT_TIMEOUT written to 0 about 800 cycles into the gap
       and back to 1,000 about 1,500 cycles into it. Job 1 has a gap of
       1,300 cycles inside RE 4, and job 2 follows
     - job 0 is not cut, because the count starts afresh at the second
       write and is 700 when the gap ends. A count held over the off time
       would cut it 200 cycles after that write, and one that ran on would
       cut it at once. Job 1 is cut at its gap, and job 2 runs whole
   * - ``timeout_reset_mid_count``
     - INPUT_TIMEOUT 600. Uplink job 0's vectors are held after the first
       beat of RE 4 and downlink job 1's first layer symbol is held, and the
       reset comes 400 cycles after job 0's last beat. An APB write and the
       new jobs' beats come in the first cycle after the reset, and the new
       jobs have gaps of 500 cycles on all three streams
     - IRQ_STATUS read just before the reset shows no timeout. Nothing is
       cut after the reset, so no count survives it
   * - ``timeout_reset_after_cut``
     - as above, with job 1's layer symbols not held and the reset 620
       cycles after job 0's last beat, about 20 cycles after the timeout
       ended job 0's input
     - IRQ_STATUS read just before the reset shows INPUT_TIMEOUT. Nothing is
       cut after the reset
   * - ``timeout_abort_leftover``
     - INPUT_TIMEOUT 600. Jobs 0 and 1, with 320 and 560 received-vector
       beats, are aborted 100 cycles after job 0's 20th beat with the rest
       held at the source. The 860 left-over beats, job 1's start beat
       among them, are released 20 cycles after job 2's descriptor read
       and dropped one a cycle ahead of job 2's beats, with job 3 behind
     - the drop counts toward job 2's timeout, which zero-fills job 2 in
       full with flag bit 5 about 280 cycles before the drop ends. The
       left-over beats never become data and job 1's start beat counts no
       tag error. Job 2's beats, its late start beat included, are dropped
       uncounted as beats of a cancelled tag, and job 3 runs whole with no
       tag error
   * - ``timeout_cancelled_leftover``
     - INPUT_TIMEOUT 600. A rejected descriptor's 800 received-vector beats
       come 20 cycles after the descriptor read of job 2, which is fetched
       after RESTART, and job 2's beats follow at once, with job 3 behind
     - as above, with the cut about 220 cycles before the drop ends
   * - ``timeout_cancelled_count_held``
     - INPUT_TIMEOUT 600. 400 idle cycles after job 2's descriptor read, 80
       beats of a rejected descriptor, then 400 idle cycles before job 2's
       first beat, with job 3 behind it
     - the drop neither holds nor restarts the count, which reaches 600
       about 120 cycles into the second gap. Job 2 is zero-filled in full
       with flag bit 5, its late first beat and the rest of its beats are
       dropped uncounted, and job 3 runs whole with no tag error

The case's gaps stay at least 100 cycles short of the timeout, and a gap,
drop or write that is meant to cut leaves at least 200 cycles between the
count reaching INPUT_TIMEOUT and the next beat the job could take. Source
gaps of 10% add a few cycles at most, so the margins are wide. The timeout cases
that expect a cut fail on an RTL whose ingress has no timeout, because the
waiting job then never ends and the watchdog stops the case. In these
cases, beats of an ended job that come after the timeout are sent only
while the next job of the same stream has been accepted. The cases under
Left-over input of an ended job send them while no job of their stream is
accepted.

No top-level case drops a left-over beat while the block holds TREADY low
for the waiting job itself, where the count holds, because the testbench
cannot place a beat inside a stall of the block.

In the two reset cases the testbench reads IRQ_STATUS just before it
asserts the reset, because a timeout shortly before a reset leaves no
record. The eight cases from ``timeout_lowered_above_count`` on are in the
``ci`` group and pass on the current RTL, as ``timeout_late_first_beat``
does. On an ingress that does not cancel a timed-out job's tag,
``timeout_abort_leftover``, ``timeout_cancelled_leftover``,
``timeout_cancelled_count_held`` and ``timeout_late_first_beat`` fail,
because it takes the late first beat as a wrong-tag beat of the next job,
whose record then shows one tag error and flag bit 1 that the model does
not expect. The eight cases were run against
faults planted in a copy of the RTL, which are not part of the mutant
table, and every row gives the cases that failed. For the three left-over
cases those runs used the expectation that the late first beat counts one
tag error in job 3, and they have not been repeated with the current one.
A run counts a design assertion as a failure, and where only the design's
assertion caught a fault the row says so.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - planted fault
     - cases that failed
   * - INPUT_TIMEOUT compared for equality with the count
     - ``timeout_lowered_below_count``
   * - the count held instead of cleared while INPUT_TIMEOUT is zero
     - ``timeout_zeroed_mid_count``
   * - the count held while the framer drops a beat of a cancelled tag on
       its own path
     - none
   * - the count held in every cycle in which the framer drops a beat,
       whatever the reason
     - none
   * - the idle count restarts at every dropped beat of a cancelled tag
     - ``timeout_abort_leftover``, ``timeout_cancelled_count_held``
   * - the idle count restarts when INPUT_TIMEOUT is written
     - ``timeout_lowered_above_count``, ``timeout_lowered_below_count``
   * - the framer takes INPUT_TIMEOUT only when its stream's current job
       changes
     - ``timeout_lowered_above_count``, ``timeout_lowered_below_count``,
       ``timeout_zeroed_mid_count``
   * - the framer takes INPUT_TIMEOUT only while its stream has no current
       job
     - ``timeout_lowered_above_count``, ``timeout_lowered_below_count``,
       ``timeout_zeroed_mid_count``
   * - INPUT_TIMEOUT keeps its value through a reset
     - all eight, which read INPUT_TIMEOUT after the first reset from
       random initial state. The two reset cases also fail at the reset in
       mid-run
   * - the framer's flag that ends a timed-out job keeps its value through a
       reset
     - all eight, on the framer's assertion for a one-beat item waiting
       after the timeout, at the first reset from random initial state. From
       zeroed initial state both reset cases pass, so only the assertion
       catches it
   * - a start beat of a cancelled tag counts a tag error
     - ``timeout_abort_leftover``, ``timeout_cancelled_leftover``,
       ``timeout_cancelled_count_held``
   * - the idle count cleared neither by the reset nor while its stream has
       no current job
     - none
   * - the count not restarted by the timeout's own cut
     - none
   * - a waiting beat of a cancelled tag left to the framer's ordinary drop
     - none

The two faults that hold the count during a drop failed no case. The
left-over beats have no start flag, and while a job waits for its first
beat such a beat is presumably taken and discarded by the framer's search
for a start beat rather than dropped on either path, so neither fault
holds the count there. They therefore do not model a block that holds the
count during a left-over drop, which the left-over cases would fail
because they expect job 2 to be cut. No planted fault has yet shown that.
No case sends a beat of a cancelled tag inside a job that has taken its
first beat, so the count across such a beat is not tested.

The fault that leaves the idle count uncleared survives because
INPUT_TIMEOUT resets to 0 and the count restarts while it is 0. The fault
that leaves the cut out of the restart survives because the end of the
job's input restarts the count too. A waiting beat of a cancelled tag left
to the ordinary drop survives because a beat without a start flag is
dropped anyway while the job waits for its first beat. The reasons given
are readings of the framer, not proofs.

Left-over input of an ended job
-------------------------------

An aborted job, a rejected descriptor and a job ended by the input timeout
cancel their tag, and a beat of that tag is dropped uncounted as it reaches
its port, whether or not the stream has a current job. The tag stays
cancelled until a descriptor with the same tag is accepted (interface
specification, Cancelled tags). The cases below send the ended job's input
only after the job has ended, run jobs of the other direction, and then
bring the tag back with the next job of the ended job's direction at ring
index 0 again. Software keeps to the two limits that the specification
sets. The new job's descriptor is posted only once the ended job's first
beat on its RE stream has been on offer for 300 cycles (knob
``late_desc``, which can also act in the epoch after an abort), and the new
job's own beats are sent 20 cycles after its descriptor read.

The model has no notion of time, so the case marks the ended job's beats
that arrive while their tag is cancelled (case line ``ended``). The model
drops a marked beat before any tag check and counts it nowhere, even when
a later job of the epoch has taken the tag back. The testbench checks that
every marked beat carries a tag that an abort, a rejection or a timeout of
the run has cancelled, and that the block took the beat before the
descriptor read of the job that takes the tag back ended. Every output
beat and record is checked against the model as in any other case. The
jobs are small (U = 2, B = 16, one bundle of two subcarriers, two
symbols).

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - case
     - stimulus
   * - ``tag_leftover_abort``
     - DESC_SIZE 2. Downlink job 0 is aborted 200 cycles after its
       descriptor is posted, before any of its input has arrived. Its
       channel columns and layer symbols come after ABORT_DONE, then uplink
       job 1 runs, then downlink job 0 again
   * - ``tag_leftover_abort_ring4``
     - as above with DESC_SIZE 4 and uplink jobs 1 to 3 between
   * - ``tag_leftover_abort_up``
     - as ``tag_leftover_abort`` for an aborted uplink job 0, whose
       received vectors come after ABORT_DONE, with downlink job 1 between
   * - ``tag_leftover_reject``
     - DESC_SIZE 2. Downlink descriptor 0 is rejected (K = 0) and its input
       comes 100 cycles after its read. Software moves DESC_CONS to 1 and
       writes RESTART, uplink job 1 runs, then a valid downlink job 0
   * - ``tag_leftover_timeout``
     - DESC_SIZE 2. INPUT_TIMEOUT is written to 100 30 cycles after
       downlink job 0's descriptor read and back to 0 370 cycles later.
       Job 0's channel is sent and its layer symbols are held until 500
       cycles after the read, so the timeout zero-fills job 0 (status 0,
       flag bit 5) and cancels tag 0 on the layer-symbol stream. Uplink
       job 1 and downlink job 0 follow
   * - ``tag_leftover_timeout_up``
     - as above for uplink job 0, whose received vectors are held, with
       DESC_SIZE 4 and downlink jobs 1 to 3 between

The six cases are in the ``ci`` group and pass on the current RTL. On an
ingress that lets the ended job's first beat wait at the port while no job
of its stream is accepted, each fails: the job that takes the tag back
takes that beat and the beats behind it as its own, so every output beat of
that job differs. With the ended job's beats sent without a start-of-job
flag and with a tag that no job uses, and left unmarked, each case passed on
that ingress too, which checks the rest of its stimulus. That variant is not
in the suite.

Ring sizes
----------

``ring_size_257`` writes DESC_SIZE values of 257, 1, 513 and 65,281, once
at the reset value and once after a legal size of 258, and each write must
respond with PSLVERR and leave the register as it was. The ring of 258
entries then runs descriptors 256, 257, 0 and 1 (tags 0, 1, 0, 1), so
jobs 257 and 0 are in flight together across the wrap, and every output
and record must match the model. Every other case reads DESC_SIZE back
after writing its size.

Records around ABORT_DONE
-------------------------

When the testbench sees ABORT_DONE, every aborted job's record (status 3)
and every pending record of a rejected descriptor must have been written,
unless the completion ring is full. In that case the testbench drains the
ring before it goes on and checks the waiting records as they come. A
job whose last output beat was accepted at or before the abort's edge is
complete, and its status-0 record may be written before or after
ABORT_DONE (interface specification, Abort). Such a record that is still
missing is kept with the job's expected record and port cycles and checked
against them when it is written, ahead of the next epoch's records, so the
descriptor order still holds. JOBS_DONE and CPL_PROD read after ABORT_DONE
may or may not count it yet, and a reset before its write drops it. At the
end of a case no such record may be missing.

.. list-table::
   :header-rows: 1
   :widths: 26 37 37

   * - case
     - stimulus
     - checked
   * - ``abort_last_beat``
     - a box job of twelve one-beat REs and a downlink job, with ABORT
       completing in the cycle that the first job's last LLR beat is
       accepted
     - job 0 keeps status 0 and job 1 gets status 3, both before
       ABORT_DONE
   * - ``abort_after_last_beat``
     - the same uplink job and a one-RE downlink job of 16 layers, with
       ABORT completing just after the last precoded beat and before job
       0's record
     - both records have status 0, and job 1's record follows ABORT_DONE

Input counts of an aborted job
------------------------------

The input statistics of an aborted job cover the beats taken before the
abort, including a beat taken at the edge that completes the APB write of
ABORT (interface specification, Abort). The testbench notes the cycle in
which every input beat is taken and the beat that waits at each port at the
abort's edge. Once the abort has ended, it runs the model's stream
classification again on exactly the beats that each stream had taken by
that edge, as if the streams ended there, and takes each aborted job's
tag_errors, framing_errors and input_saturations from that run. An item
still half assembled at the edge is left out, so a received vector of which
only the first beat was taken adds no saturations, and a job that still
waits for its first beat counts only the start beats dropped so far. The
model's full run must give the same three counts as its own records, which
every case checks.

Two counts are not fixed by the specification and are checked as a range.
A start beat that is on offer but not taken at the edge may or may not have
ended the job it falls in, so the cut job's tag error, and the framing error
and saturations of an item that the beat cuts, may each be counted or not.
After a missing TLAST, a wide item of which only one beat has been dropped
by the edge may count as one item or as none. Output saturations and SINR
means keep their bounds of up to ``ABORT_OUTPUT_SLACK`` REs beyond
re_count, and zero columns may be any count up to the full job's.

The cases below place each abort against one errored beat. The case event
``beat`` holds that beat at its source until every beat ahead of it has
been taken and a delay has passed (30 cycles, 150 in ``abort_stray_rx``),
and then writes ABORT so that the released beat, taken at once, is taken a
given number of cycles from the abort's edge. The testbench checks that the
beat was taken before the edge for a negative offset, at the edge for
offset 0 (a start beat may wait there on offer instead) and not by the edge
for a positive offset, so a stimulus that misses its corner fails. Every
epoch runs fresh jobs on the same buffer bundles, the jobs of the last
epoch run to the end and are checked in full, and the errored stream has no
source gaps. The errored uplink jobs of the received-vector cases have 9
REs (three symbols of three subcarriers) whose received vectors are aligned
up by four bits, so many components saturate. Those of the channel cases
have three bundles of four columns, and the downlink jobs have 9 REs.

.. list-table::
   :header-rows: 1
   :widths: 28 54 18

   * - case
     - errored beat
     - offsets
   * - ``abort_early_tlast_rx``
     - early TLAST on the second beat of RE 1 of symbol 1 (one RE padded)
       or on its first beat (that RE cut and one more padded). The last
       abort comes while the next RE is half taken
     - -6 and +2, then -6, then +2
   * - ``abort_early_tlast_edge_rx``
     - the same TLAST beats, and TLAST on the first or second beat of RE 0
       of symbol 1 (up to three REs padded)
     - 0, 0, -1, -1 and -2
   * - ``abort_early_tlast_chan``
     - early TLAST on the second beat of column 2 of bundle 1 or on its
       first beat. The last abort comes while a column of bundle 2 is half
       taken
     - -6 and +2, then -6, then +2
   * - ``abort_early_tlast_edge_chan``
     - the same TLAST beats, and TLAST on the first beat of column 0 of
       bundle 1 (four columns padded)
     - 0, 0, -1 and -3
   * - ``abort_early_tlast_sym``
     - early TLAST on RE 1 or RE 0 of symbol 1 of a downlink job, with 60%
       backpressure on precoded vectors
     - -6 and +2, then -6
   * - ``abort_early_tlast_edge_sym``
     - the same
     - 0, then -1 and -2
   * - ``abort_late_tlast_rx``
     - TLAST missing at the end of symbol 1, and three beats of the job
       dropped up to the next TLAST (two items). The abort is placed
       against each dropped beat
     - +2 on the first, 0 on each, -6 on the last
   * - ``abort_late_tlast_chan``
     - the same at the end of bundle 1, with every ABORT written twice
     - as above
   * - ``abort_late_tlast_sym``
     - the same at the end of symbol 1 of a downlink job, with two dropped
       beats
     - +2 on the first, 0 on each, -6 on the last
   * - ``abort_cut_rx``
     - job 1's first received-vector beat in place of the second beat of
       RE 1 of symbol 1 of job 0, or on the boundary before that RE, with
       80% LLR backpressure
     - -80, 0 and +2, and 0 on the boundary
   * - ``abort_cut_chan``
     - downlink job 1's first channel beat in place of the second beat of
       column 1 of bundle 1 of uplink job 0
     - -80, 0 and +2
   * - ``abort_cut_sym``
     - downlink job 1's first layer-symbol beat after RE 0 of symbol 1 of
       downlink job 0
     - -80, 0 and +2
   * - ``abort_stray_rx``
     - a start beat of tag 0x5A ahead of job 0's received vectors, dropped
       into its tag_errors. In the second epoch the same beat comes after
       the abort's edge, waits through the abort with the aborted job's
       vectors behind it and is dropped into the tag_errors of the job of
       the last epoch
     - -10 and +1

All thirteen cases pass on the current RTL with exact counts. The ingress
counts an early TLAST's framing errors, for the item it cuts and every item
it pads, in the cycle the TLAST beat is taken, and the input saturations of
a received vector cut on its first beat from the next cycle. It counts a
dropped beat of a missing TLAST in the cycle it is taken, at the edge too,
and takes a start beat that cuts a job at once, so the cut cases check
exact counts at every offset.

Error counts at their limit
---------------------------

The record's error counts are 16 bits wide and stop at 65,535 (interface
specification, Completion record). The ingress testbench drives
framing_errors and tag_errors of one job past that limit. Each case takes
about 65,000 cycles of the testbench's 100,000-cycle watchdog, so it runs
as a simulation of its own after the main one, with the same build. The
testbench expects the smaller of the errors it has caused and 65,535. It
reads the slot's count once the sources have drained at 65,534, 65,535
and 65,541 errors, so a count that stops one early or one late fails as
well as one that wraps. The job's final counts are then checked as in
every other case.

.. list-table::
   :header-rows: 1
   :widths: 22 52 26

   * - case
     - stimulus
     - counts checked
   * - ``saturating_framing``
     - downlink job of two symbols with one subcarrier. The layer-symbol
       beat of symbol 0 has no TLAST, and 65,541 beats follow up to the
       next TLAST, each dropped as one item
     - framing_errors 65,534, 65,535 and 65,535, tag_errors 0
   * - ``saturating_tags``
     - uplink job that waits for its first beats, with start beats of a tag
       that no job has, in turn on the received vectors and the channel
     - tag_errors 65,534, 65,535 and 65,535, framing_errors 0

zero_columns has the same 16-bit saturation in the channel buffer, but no
job can reach it. A job flags each of its (bundle, layer) pairs at most
once, so the count never passes bundles times layers, which is 288 x 16
= 4,608 at the largest configuration. No test reaches its limit, and none
can.

Downlink saturation
-------------------

The residual invariant holds for t only while t does not saturate
(arithmetic specification, Ranges). The top-level testbench therefore
replays the model's downlink passes of every RE one at a time, from the
model's own columns and symbols, and marks a component of t as saturated
from the pass where the model's t differs from the unsaturated sum. A miss
of the invariant in a marked component is not counted, and any other miss
fails the case. The replay must also reach the model's precoded output of
every RE, and the precoded beats and records are compared bit for bit as
in every other case.

.. list-table::
   :header-rows: 1
   :widths: 22 50 28

   * - case
     - stimulus
     - checked
   * - ``down_saturation``
     - 16 layers, 3 iterations, 64 antennas, 12 REs in two bundles. Every
       column is full scale on antenna 0 and about 24 dB weaker elsewhere,
       and every layer's symbol is full scale along conj(h_u) on antenna 0,
       turned by the same random quarter turn per RE. The amplitude target
       is 48
     - t saturates in at least 10 REs and the downlink record counts at
       least one output saturation, both from the model, or the case fails

AXI4 memory model
-----------------

The top-level testbench's memory (``ldg_axi_mem``) answers the manager port
the way interconnects and memory controllers do. By default it raises
ARREADY, AWREADY and WREADY and offers R beats in 70% of cycles, and sends
B after a random latency of up to ``axi_latency`` cycles. A case changes
this behaviour with these knobs:

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - knob
     - default
     - effect
   * - ``axi_aw_rule``
     - 0
     - AWREADY is independent of W (0), raised only once the burst's
       WVALID has been seen (1), raised only after its WLAST beat was taken
       (2), or one of these drawn per burst (3)
   * - ``axi_w_ahead``
     - 0
     - W beats may be taken before the burst's AW handshake. Rule 2 takes
       them ahead in any case
   * - ``axi_ar_gap``, ``axi_r_gap``, ``axi_aw_gap``, ``axi_w_gap``,
       ``axi_b_gap``
     - 30, 30, 30, 30, 0
     - percentage of cycles in which ARREADY, RVALID, AWREADY, WREADY or
       BVALID is withheld
   * - ``axi_gap_length``
     - 1
     - a withheld channel stays withheld for 1 to this many cycles
   * - ``axi_decerr``
     - 0
     - error responses are DECERR instead of SLVERR, on reads and writes
   * - ``axi_read_error_beat``
     - -1
     - the one beat of the read chosen by ``read_error_index`` that carries
       the error response, or every beat (-1)

``read_error_index`` and ``write_error_record`` choose the erroneous read
and write. An error response on any beat of a descriptor read makes the
whole read fail, so the model gives the job the same status-2 record
whichever beat carries it.

The memory also checks the manager and fails the case on any finding:

* ARVALID, AWVALID and WVALID stay high with an unchanged payload until
  their handshake;
* a read is an INCR burst of eight 8-byte beats with ARID 0 and ARCACHE
  0b0011 on a 64-byte boundary, a write an INCR burst of sixteen 8-byte
  beats with AWID 0 on a 128-byte boundary, and neither crosses a 4 KB
  boundary;
* WLAST is set on the last beat of the burst and on no other, and every
  strobe is set;
* the first W beat is offered in the cycle AWVALID rises, and WVALID is
  never high before the burst's AWVALID;
* at most one read and one write burst are outstanding, and no W beat is
  taken without a burst to belong to.

The interface specification asks nothing of BREADY and RREADY outside
reset, where the testbench's port assertions check them, so the memory does
not check them.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - case
     - memory
     - checked beyond the model
   * - ``axi_aw_after_wvalid``
     - rule 1, with five short jobs of MMSE, box and downlink mode
     - none
   * - ``axi_aw_after_wlast``
     - rule 2, the same jobs
     - all five addresses taken after WLAST, all 80 beats ahead
   * - ``axi_w_ahead``
     - W ahead, AWREADY withheld in 80% of cycles in runs of up to 8
     - at least one beat taken ahead
   * - ``axi_slow_channels``
     - every channel withheld in 80% of cycles in runs of up to 16, and a
       latency of up to 40 cycles
     - none
   * - ``axi_random_subordinate_a``
     - random knobs. An uplink and a downlink job aborted two cycles after
       the first record's AW handshake, then jobs on their bundles
     - the abort's records and timing, as in every abort case
   * - ``axi_random_subordinate_b``
     - random knobs. Six random jobs of every mode and an error response on
       the read of descriptor 2
     - ERROR, ERROR_INFO and HALTED, then RESTART
   * - ``axi_read_decerr_beat``
     - DECERR on beat 3 of the read of descriptor 1, OKAY on the others
     - status-2 record with ``ERR_AXI_READ``, ERROR and HALTED
   * - ``desc_read_error_last_beat``
     - SLVERR on beat 7 of the read of descriptor 1, OKAY on the others
     - as above
   * - ``axi_write_decerr``
     - DECERR on the write response of the second record
     - ERROR with ``ERR_AXI_WRITE``, HALTED, and the record counted

Random soak
-----------

``make soak`` runs random top-level cases of group ``soak`` by hand, outside
CI. They are named ``soak_000`` to ``soak_999`` and each takes its seed from
its name, as every other case does, so a failing case is run again by name
(``TOP_ONLY``). ``SOAK_CASES`` (300 by default) cases are run from
``soak_<SOAK_FIRST>`` on, ``SOAK_JOBS`` (3) at a time, and every output beat
and record is checked against the model as in the ``ci`` group.

Each case draws one to four epochs, ended by an abort, a reset or a reset in
the middle of an abort at a random port event or cycle. An abort may also
come on any output beat of a job, its last beat included, so a job can be
complete at the abort with its status-0 record still to be written. An
epoch holds one to six jobs of MMSE, box and downlink mode (one or two
before an abort), each with its layers, iterations, antennas, bundle size,
bundle count and symbols drawn over the descriptor's ranges, every
modulation per layer, random LLR scales, LLR or symbol output and random
amplitude targets. Jobs take random buffer bundles, often those of the job
before (a slot after a slot), and SPLIT is moved in about a third of the
cases. The channel has spread layer gains, zero columns, full-scale
mantissas or an offset bundle exponent, and received vectors change their
exponent by a pattern or sit below e_ref. About one job in six has a
framing or tag error on one of its streams (early or late TLAST, or a
foreign start beat ahead of it or inside it).

These are drawn as knobs:

* stream gaps, backpressure up to 95% and AXI4 latency up to 40 cycles;
* an LLR stall of up to 6,000 cycles at the start of the first epoch, and
  in about one later epoch in eight a stall of up to 6,000 cycles from that
  epoch's own start;
* received vectors and layer symbols of each job held until the block has
  taken the job's last channel beat, in epochs of any number of jobs;
* descriptor rings of 2 to 16 or 64 entries and completion rings of 2 to
  11 or 64 entries, the completion ring at least 6 entries in cases with
  aborts so that the records written during an abort find room, or in about
  one case in six a descriptor ring of 65,280 to 65,535 entries whose
  indices start one to three entries short of its end after every reset,
  so the ring index wraps to 0;
* a completion consumer held back, polled interrupts with any ring size, a
  random bit order, rejected descriptors and AXI4 error responses;
* a record write error in about one case in twenty, and in three of four
  of them the next descriptor of the epoch, where there is one, made
  malformed so that it is rejected behind the failed record, half of these
  with polled interrupts. These draws have a seed of their own, so the
  other cases keep their stimulus;
* the memory's behaviour (``axi_subordinate_knobs``), in cases with and
  without aborts, from a seed of its own taken from the case name, so that
  the other draws of a soak case do not depend on it.

A slow memory, or two job slots that are both taken, can leave a descriptor
of the epoch unread when the abort is written, or its read still open. That
read is discarded and DESC_CONS stays on the descriptor (interface
specification, Abort), so the job is neither aborted nor lost. The testbench
counts the descriptor reads whose last beat came before the abort's edge,
and every later job of the epoch must get no record before ABORT_DONE.
DESC_CONS read after ABORT_DONE must point at the first of these jobs (or
past it, if the fetch made again has already been accepted), and the
discarded read is expected once more in the fetch order. These jobs are then
put at the front of the next epoch together with their input beats, which
still wait at the sources, and run and are checked like every other job. A
read whose last beat comes at the abort's edge itself is not ordered against
the abort by the interface, so either outcome is taken, and the job's record
before ABORT_DONE shows which one happened. When the epoch ends in a reset
instead, these jobs are dropped with the rest of it.

In a polled case a poll whose 64-cycle tick is taken by a descriptor post
is made as soon as the post ends, so a descriptor that waits for ring room
does not hold back the polls that free it.

Error records that meet are reached by a few seeds. In ``soak_525`` a
record write error and the record of the descriptor rejected behind it fall
into one 64-cycle poll, and software takes both with one ERROR read
(Interrupts, error records and the cycle count). In ``soak_244``,
``soak_658`` and ``soak_932`` the RESTART for a record write error leaves
DESC_CONS on the rejected descriptor, and the block reads it again before
software has read STATUS for its first record. The testbench logs both
events (``error records taken by one ERROR read`` and ``read again before
STATUS was read``), so a changed generator can be checked for them with
grep. In all, 13 of the thousand cases see a descriptor rejected twice, but
none puts the two records of one descriptor into a single poll.

``soak_000`` to ``soak_999`` pass on commit 508d923, run as one
``make soak SOAK_FIRST=0 SOAK_CASES=1000 SOAK_JOBS=2`` in 1,234 s of wall
time with the simulator already built.

Some corners are left out by the generator, because the testbench cannot
run them:

* an error on the channel stream of a case that holds each job's received
  vectors for its channel, because beats after a missing TLAST on a job's
  last column wait for the next job and would hold that job's vectors too;
* a tag reused after an abort before the next reset, and a rejected
  descriptor or an error response in an epoch that ends in an abort;
* a foreign start beat in an epoch that ends in an abort without a reset,
  because a beat still at its source at the abort is taken in the next
  epoch, whose model does not hold it, and counted in that epoch's first
  job;
* a completion ring index near the 16-bit wrap, because CPL_PROD is read
  only and restarts at 0 after every reset, so only a run of 65,534
  records would reach it.

Two named cases in the ``ci`` group came out of the soak:
``abort_last_beat`` and ``abort_after_last_beat`` (Records around
ABORT_DONE).

Reduced build
-------------

``make test-top-gates-rtl`` builds the top-level testbench at
``LDG_CFG_GATES`` (one lane, 32 bundles, 16 antennas) and runs the cases of
``dv/gates/gen_gates_case.py`` against the same model, which takes the
build's antenna and bundle counts from the configuration. Every case also
reads ID, CONFIG, STATUS, SPLIT and BIT_ORDER after reset, so CONFIG must
show this build's sizes and SPLIT its reset value of 16. A case that
writes SPLIT reads it back before it posts a descriptor. Only
``gates_mmse_short`` is in the ``gates`` group, which the netlist run of
``make pnr-gates`` takes. The others are in the ``reduced`` group.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - case
     - stimulus and what is checked
   * - ``gates_mmse_short``
     - MMSE, four REs of four 16-QAM layers
   * - ``gates_reject_b32``
     - an MMSE descriptor with B = 32, its beats sent, then the same job
       with B = 16. The first gets a record with status 1 and
       ``ERR_ANTENNAS``, IRQ_STATUS.ERROR, ERROR_INFO, STATUS.HALTED and
       DESC_CONS on the rejected descriptor. Its beats are dropped, and the
       second job completes after RESTART
   * - ``gates_reject_b64``
     - box and downlink descriptors with B = 64, both rejected the same
       way with their beats sent, then a box and a downlink job with B = 16
       back to back
   * - ``gates_box_short``
     - box mode, three REs with QPSK, 16- and 64-QAM layers
   * - ``gates_downlink_short``
     - downlink, four REs in the last two buffer bundles. Precoded words of
       antennas 16..63 must be zero
   * - ``gates_input_saturation``
     - received vectors aligned up by one or more bits, so components
       saturate, with random words on antennas 16..63 that must not be
       counted
   * - ``gates_desc_limits``
     - bundle ranges past SPLIT and past bundle 31 (including a downlink
       job placed as on the full build) are rejected with
       ``ERR_BUNDLE_RANGE``, jobs in bundles 15 and 31 complete, and B = 32
       or 64 together with a later failing check reports ``ERR_ANTENNAS``,
       while B = 64 with zero layers reports ``ERR_LAYERS``
   * - ``gates_range_wrap``
     - ranges that would fit the buffer if the block cut them to fewer bits
       are rejected with ``ERR_BUNDLE_RANGE``: first bundle 65,535 with
       counts of 2 and 33 (the end wraps to 1 and 32 in 16 bits), uplink
       jobs at bundles 515 and 35 (3 in nine and in five bits) and a
       downlink job at bundle 48. An uplink job in bundle 3 then completes
   * - ``gates_split_beyond``
     - SPLIT written to 40, above the bundle count, so the whole buffer is
       uplink. An uplink job in bundles 30..33 and downlink jobs starting at
       bundles 32 and 40 are rejected with ``ERR_BUNDLE_RANGE``, and an
       uplink job in bundles 30 and 31 completes
   * - ``gates_split_zero``
     - SPLIT written to 0, so the whole buffer is downlink. An uplink job in
       bundle 0 and a downlink job of 33 bundles are rejected with
       ``ERR_BUNDLE_RANGE``, and a downlink job over all 32 bundles
       completes
   * - ``gates_split_reset``
     - SPLIT written to 8, uplink and downlink jobs on either side of it
       (one with equalized-symbol output), a reset after five output beats
       with an APB write in the first cycle after it, SPLIT read back as 16,
       and the jobs run again

All eleven cases pass on the current RTL. Their simulations take under a
second together, so the target's time is that of the Verilator build, about
two to three minutes at two build jobs.

Formal proofs
-------------

``make formal`` runs the SymbiYosys tasks below at two lanes and four
contexts and fails on any task that is not proved. The harnesses, their
assumptions and the depth of each bounded task are described in the README
of ``dv/formal``.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - task
     - claim
     - result
   * - ``order:kind``
     - no RE is lost, duplicated or reordered between admission and
       release, across lanes and contexts
     - unbounded (induction)
   * - ``order:progress``
     - a context issues its final pass within 16 x (passes - 1) cycles of
       its first, a result FIFO head is taken within 2 cycles, a result is
       written into the reorder buffer within 20 cycles of its emitting
       pass, and the oldest RE is released within 7 cycles of its result
       being written, with release stalls of at most 4 cycles
     - unbounded (induction)
   * - ``order:abort``
     - the ordering claim with the abort free, and no RE is admitted or
       released while an abort runs
     - bounded
   * - ``order:drain``
     - every unit is idle within 20 cycles of an abort's first cycle, with
       every credit home and the reorder buffer empty
     - bounded
   * - ``order:cover``, ``order:abort_cover``, ``order:progress_cover``
     - the ordering runs reach a release behind an older RE, an abort with
       REs in flight, its end and a release after it, and the progress run
       reaches the cases its bounds are about
     - cover
   * - ``chan:kind``, ``chan:abort``, ``chan:drain``, ``chan:cover``,
       ``chan:abort_cover``
     - no channel-buffer entry is overwritten while its job still reads
       it, also with the abort free, and the buffer drains after an abort
     - unbounded, bounded and cover

The end-to-end progress bound (an admitted RE leaves within 2,368 cycles at
the proof size) is not proved. The admission wait and the wait of a
finished context for a result credit have no proof, and ``order:progress_cover``
reaches a context that misses its credit on two turns in a row. Simulation
checks the whole bound through the reorder buffer's release-bound
assertion.

Exclusions
----------

An exclusion removes the points of one source line from the line and branch
figures. Each row of ``dv/cover/exclusions.tsv`` gives the file, the line
number, the text of the line and the reason. When the line has moved, the
text is looked up in the rest of the file, and ``make coverage`` fails
unless it is found exactly once. A row whose line is ``ifndef SYNTHESIS``
removes every point inside the assertion blocks of the matching files,
which never reach synthesis.

Verilator 5.052 never counts a branch or case item whose statements end in
``return``. Such points in functions (``antennas_of`` and ``ant_shift`` in
``ldg_pkg``, and the saturating helpers of the lane and the demapper) always
read zero even when the tests take them. They are not excluded, so they
count against the figures. The same function written with a result variable
and one return at its end is counted normally.
