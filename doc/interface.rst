Interface specification
=======================

Ladoga-MIMO is one synchronous block with one clock and one active-low
reset. Software places job descriptors in a ring in memory, the block
fetches them over its AXI4 manager port, takes the job's data on three
AXI4-Stream inputs, returns LLRs, equalized symbols or precoded vectors on
two AXI4-Stream outputs, and writes one completion record per job back to
memory. Registers and the interrupt are on APB4. Types and constants named
here are those of ``ldg_pkg``. The arithmetic of every output is defined in
the arithmetic specification.

Ports
-----

The top level is ``ldg_top``. The AXI4, APB4 and stream ports are packed
structs, passed as type parameters with the ``ldg_pkg`` types as defaults.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - type
     - function
   * - ``clk_i``
     - in
     - logic
     - clock, 333 MHz
   * - ``rst_ni``
     - in
     - logic
     - asynchronous active-low reset, released synchronously inside
   * - ``apb_req_i``
     - in
     - ``apb_req_t``
     - APB4 completer request (PSEL, PENABLE, PWRITE, PADDR[11:0],
       PWDATA[31:0], PSTRB[3:0], PPROT[2:0])
   * - ``apb_rsp_o``
     - out
     - ``apb_rsp_t``
     - PREADY, PRDATA[31:0], PSLVERR
   * - ``axi_req_o``
     - out
     - ``axi_req_t``
     - AXI4 manager AW, W, AR channels and BREADY, RREADY; 64-bit data,
       64-bit address, 4-bit ID
   * - ``axi_rsp_i``
     - in
     - ``axi_rsp_t``
     - AWREADY, WREADY, B, ARREADY, R
   * - ``rx_i``, ``rx_tready_o``
     - in, out
     - ``wide_in_t``
     - received vectors, 1,024 bits
   * - ``chan_i``, ``chan_tready_o``
     - in, out
     - ``wide_in_t``
     - channel columns, 1,024 bits
   * - ``sym_i``, ``sym_tready_o``
     - in, out
     - ``narrow_in_t``
     - downlink layer symbols, 512 bits
   * - ``llr_o``, ``llr_tready_i``
     - out, in
     - ``narrow_out_t``
     - LLRs or equalized symbols, 512 bits with TKEEP
   * - ``pre_o``, ``pre_tready_i``
     - out, in
     - ``wide_out_t``
     - precoded vectors, 1,024 bits
   * - ``irq_o``
     - out
     - logic
     - level interrupt, high while any enabled status bit is set

Stream beats
------------

Every complex value on a stream is a 32-bit word with I in bits [15:0] and
Q in bits [31:16], both Q4.11. Word w of a beat lies in bits
[32w+31:32w].

.. list-table::
   :header-rows: 1

   * - stream
     - beats per item
     - beat contents
     - TLAST
   * - received vectors
     - 2 per RE
     - beat 0 antennas 0..31, beat 1 antennas 32..63
     - last beat of the last RE of each OFDM symbol
   * - channel columns
     - 2 per column, U columns per bundle
     - beat 0 antennas 0..31, beat 1 antennas 32..63 of column u
     - last beat of the last column of each bundle
   * - layer symbols
     - 1 per RE
     - word u is the symbol of layer u (unit power, Q4.11)
     - last beat of the last RE of each OFDM symbol
   * - LLRs
     - ceil(bytes / 64) per RE
     - LLR bytes of the RE, layer 0 first, output bit 0 of each layer first,
       byte k in bits [8k+7:8k]
     - last beat of the last RE of each OFDM symbol
   * - equalized symbols
     - 1 per RE for U <= 8, else 2
     - 8 bytes per layer: I [15:0], Q [31:16], rho_mant [47:32],
       rho_exp [55:48], flags [63:56] (bit 0 zero column); layers 0..7 in
       the first beat
     - as for LLRs
   * - precoded vectors
     - 2 per RE
     - beat 0 antennas 0..31, beat 1 antennas 32..63
     - last beat of the last RE of each OFDM symbol

Antennas at or above the job's active count B are ignored on input and
zero on output, but every item always has its full number of beats. An RE
with U layers of modulation m_u carries ``2 * sum(m_u)`` LLR bytes; every
RE starts a new beat, and TKEEP is set for exactly the bytes that carry
data (unused bytes are zero). Equalized-symbol beats set TKEEP for 8U bytes
in total. Precoded beats have no TKEEP.

REs of a job arrive in symbol order, subcarriers ascending from 0 to
``bundle_size * bundle_count - 1``. Bundle j of the job is subcarriers
``j * bundle_size`` to ``(j + 1) * bundle_size - 1`` and its channel sits in
buffer bundle ``first_bundle + j``. Outputs leave in the same order, and
jobs leave in descriptor order on both output streams together, so a stalled
LLR stream also holds a following downlink job.

The three input streams must be driven independently of one another. The
block holds TREADY low on one stream while it waits for beats of another:
the last beat of an RE waits until the channel of its bundle has been
written and preprocessed, and a channel column for a buffer bundle that the
previous job still reads waits until that job has passed the bundle
(Concurrent requests). A source that offers one stream only after a
handshake on another, for example one DMA engine that sends a job's
received vectors ahead of its channel columns, can therefore stop the block
for good.

TUSER
~~~~~

.. list-table::
   :header-rows: 1

   * - stream
     - bits
     - field
   * - inputs (``in_user_t``)
     - [0]
     - ``sof``, start of job: set on the first beat of a job, clear on all
       others
   * -
     - [8:1]
     - ``tag``, the job tag, on every beat. It is checked on a beat with
       sof set, and an abort drops beats by it
   * -
     - [16:9]
     - ``exponent`` (signed): the block exponent e_y on the first beat of
       every RE (received vectors), the bundle exponent e_h on the first
       beat of every bundle (channel columns); ignored elsewhere
   * - outputs (``out_user_t``)
     - [0]
     - ``sof`` on the first beat of a job
   * -
     - [8:1]
     - ``tag`` of the job, on every beat
   * -
     - [9]
     - ``aborted``: the beat closes a packet cut short by an abort
   * -
     - [10]
     - ``symbols``: the job outputs equalized symbols instead of LLRs

The job tag is the low 8 bits of the job's descriptor index. Two jobs that
follow each other in the ring therefore always have different tags, because
a ring size whose low byte is 1 (1, 257, 513 and so on) is refused
(Registers). Software that moves DESC_CONS by hand must keep the next
descriptor's tag different from that of every job still in flight.

Job descriptor
--------------

A descriptor is 64 bytes, little-endian, aligned to 64 bytes. Reserved
fields are ignored.

.. list-table::
   :header-rows: 1

   * - bytes
     - field
     - legal values and meaning
   * - 0 [1:0]
     - mode
     - 0 uplink MMSE, 1 uplink box, 2 downlink RZF
   * - 0 [2]
     - out_symbols
     - uplink: 0 LLRs, 1 equalized symbols with SINR. Must be 0 for downlink
   * - 1
     - layers
     - U, 1..16
   * - 2
     - iterations
     - K, 1..8
   * - 3
     - antennas
     - B, 16, 32 or 64, and at most the build's maximum antennas (CONFIG)
   * - 4
     - bundle_size
     - subcarriers per bundle, 1..12
   * - 5
     - symbols
     - OFDM symbols in the job, 1..16
   * - 6..7
     - first_bundle
     - first buffer bundle of the job
   * - 8..9
     - bundle_count
     - 1..288; ``[first_bundle, first_bundle + bundle_count)`` must lie
       inside the job direction's part of the buffer
   * - 10
     - e_ref
     - signed reference exponent of the received vectors
   * - 12..13, 14
     - reg_mant, reg_exp
     - regularizer ``reg_mant * 2^reg_exp`` (signed exponent): N0 for the
       uplink, beta for the downlink. reg_mant must not be 0 in MMSE and
       downlink mode
   * - 16..17, 18
     - inv_reg_mant, inv_reg_exp
     - 1/N0 for the uplink SINR, ``inv_reg_mant * 2^inv_reg_exp``
   * - 20..23
     - inv_re_count
     - ``min(round(2^32 / N), 2^32 - 1)`` with N = symbols * bundle_size *
       bundle_count, UQ0.32, for the SINR means
   * - 24..27
     - modulation
     - 2 bits per layer, layer u in bits [2u+1:2u]: 0 QPSK, 1 16-QAM,
       2 64-QAM, 3 256-QAM
   * - 28..29
     - amp_target
     - downlink: target 2-norm of each precoded vector, UQ8.8
   * - 32..47
     - llr_scale
     - one byte per layer, UQ3.5
   * - 48..63
     - reserved
     -

A descriptor that breaks any rule above is malformed. The checks are made
in the order of the ``err_e`` codes (mode, layers, iterations, antennas,
bundle size, symbols, bundle range, regularizer, output) and the first
failing one is reported.

Completion record
-----------------

One record of 128 bytes is written per job, little-endian, into the
completion ring, in descriptor order. Every count stops at its largest
value instead of wrapping. A record with status 1 or 2 carries the index,
tag, status and error code, and every other field is zero.

.. list-table::
   :header-rows: 1

   * - bytes
     - field
     - meaning
   * - 0..1
     - index
     - descriptor index
   * - 4
     - tag
     - job tag
   * - 5
     - status
     - 0 OK, 1 malformed descriptor, 2 AXI4 error, 3 aborted
   * - 6
     - flags
     - bit 0 TLAST early or late on an input, bit 1 wrong tag or missing
       start-of-job flag, bit 2 input saturation, bit 3 output saturation,
       bit 4 zero column, bit 5 input ended by the input timeout. Bit 1 is
       set exactly when tag_errors is not zero
   * - 7
     - error_code
     - ``err_e`` code of the failed check (malformed or AXI4 error), zero
       for status 0 and 3
   * - 12..15
     - re_count
     - REs output for the job
   * - 16..19
     - input_saturations
     - received components saturated by alignment (saturating count)
   * - 20..21
     - output_saturations
     - LLRs, symbol components or precoded components saturated
       (saturating count)
   * - 22..23
     - zero_columns
     - flagged (bundle, layer) pairs (saturating count)
   * - 24..25
     - framing_errors
     - input items padded or dropped because TLAST came early or late
       (saturating count)
   * - 26..27
     - tag_errors
     - input beats dropped because their start-of-job flag or tag was not
       the expected one (saturating count)
   * - 28..31
     - cycles
     - ``c_last - c_first``. c_first is the cycle in which the job's first
       beat is accepted at its port, on whichever input stream (channel
       columns included) that happens first. The first beat is the
       start-of-job beat that the ingress takes as the start of the job's
       input. A start-of-job beat that the ingress drops, because its tag is
       not the expected job's, its tag is cancelled or the ingress is still
       resynchronizing after reset, sets no job's c_first, even when its tag
       is that of a later job. c_last is the cycle in which the job's last
       output beat is accepted
   * - 64..127
     - sinr_mean
     - per layer u at bytes 64+4u, the mean of rho_u over the job's REs,
       UQ16.16 (zero for u >= U and for downlink jobs)

Registers
---------

All registers are 32 bits. Unlisted offsets read as zero and respond with
PSLVERR, and a write to one changes nothing. A write to a read-only
register changes nothing and responds without PSLVERR. The block inserts no
wait states, so PREADY is high in every access phase outside reset. A read
returns the register's value in the access phase, so a change made at the
clock edge that completes the read (an IRQ_STATUS bit set by an event, for
example) shows only in the next read.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - fields
   * - 0x000
     - ID
     - RO
     - 0x4C440100. [31:16] 0x4C44 ("LD"), [15:8] major version (1),
       [7:0] minor version (0)
   * - 0x004
     - CONFIG
     - RO
     - [3:0] lanes, [8:4] contexts, [15:9] maximum antennas, [20:16]
       maximum layers, [31:21] bundles
   * - 0x008
     - CTRL
     - RW
     - [0] ENABLE: fetch descriptors. [1] ABORT: write 1 to abort every job
       in flight, reads 0. [2] RESTART: write 1 to leave the halted state,
       reads 0
   * - 0x00C
     - STATUS
     - RO
     - [0] BUSY (a descriptor read, a job in flight or a record not yet
       written), [1] HALTED (the ring stopped on an error), [2] ABORTING
   * - 0x010
     - IRQ_STATUS
     - W1C
     - [0] JOB_DONE (a record was written), [1] ERROR, [2] ABORT_DONE,
       [3] INPUT_TIMEOUT (a job's input on a stream was ended by the input
       timeout)
   * - 0x014
     - IRQ_ENABLE
     - RW
     - same bits as IRQ_STATUS
   * - 0x018, 0x01C
     - DESC_BASE_LO, _HI
     - RW
     - descriptor ring base address, bits [5:0] read as zero
   * - 0x020
     - DESC_SIZE
     - RW
     - [15:0] ring entries, 2..65535 with a low byte other than 1. A write
       of a value whose low byte is 1, judged on the value after the byte
       strobes are applied, responds with PSLVERR and changes nothing, so
       that the last and the first descriptor of the ring never share a tag
   * - 0x024
     - DESC_PROD
     - RW
     - [15:0] producer index, written by software
   * - 0x028
     - DESC_CONS
     - RW
     - [15:0] next descriptor to fetch. Writable only while HALTED is set
       or ENABLE is clear, and a write at other times is ignored, without
       PSLVERR
   * - 0x02C, 0x030
     - CPL_BASE_LO, _HI
     - RW
     - completion ring base, bits [6:0] read as zero
   * - 0x034
     - CPL_SIZE
     - RW
     - [15:0] ring entries, 2..65535
   * - 0x038
     - CPL_PROD
     - RO
     - [15:0] next record to write
   * - 0x03C
     - CPL_CONS
     - RW
     - [15:0] consumer index, written by software
   * - 0x040
     - SPLIT
     - RW
     - [8:0] uplink bundles: buffer bundles below SPLIT are uplink, the rest
       downlink. A value above the build's bundle count makes every bundle
       uplink, and uplink ranges still end at the bundle count. Reset value
       half the build's bundle count (144)
   * - 0x044
     - ERROR_INFO
     - RO
     - [7:0] ``err_e`` code, [31:16] descriptor index of the last error
   * - 0x048
     - JOBS_DONE
     - RO
     - count of record writes completed since reset, including a write
       that ended with an error response, so it always moves with CPL_PROD
   * - 0x04C
     - INPUT_TIMEOUT
     - RW
     - [31:0] input timeout in cycles, 0 turns it off (Errors)
   * - 0x100..0x11C
     - BIT_ORDER
     - RW
     - word 2*mod + (o >> 2), byte o mod 4: ``bit_order_t`` of output bit o
       of modulation mod. Bits [7:5] of each byte read as zero

Reset values are zero (so the input timeout is off) except SPLIT, given
above, and BIT_ORDER, which resets to the canonical order of the arithmetic
specification (I and Q label bits interleaved from the most significant).
Entries past a modulation's 2m output bits reset to zero. Rings are empty
when the producer index equals the consumer index, so software keeps at
most size - 1 descriptors outstanding. The completion ring is full when
``(CPL_PROD + 1) mod CPL_SIZE = CPL_CONS``. The block then waits before
writing the next record, and everything behind that record waits too.

Operation
---------

While ENABLE is set, the ring is not halted and a job slot is free, the job
engine fetches the descriptor at DESC_CONS with one AXI4 INCR burst of
eight 64-bit beats (ARID 0, ARSIZE 3, ARCACHE 0b0011), checks it, advances
DESC_CONS and loads the job into the next of two job slots. The job's
input may arrive on the streams before or after its descriptor is fetched.
It is taken once the descriptor has been accepted. Two jobs can be in
flight, so job N+1 (of any mode or size) starts while job N drains. A
third waits until job N has written its record.

When a job's last output beat has left, the engine writes the job's record
with one INCR burst of sixteen beats (AWID 0, AWSIZE 3) at
``CPL_BASE + 128 * CPL_PROD``. The first data beat is offered in the same
cycle as the address, and neither channel waits for the other's handshake,
so a subordinate may hold AWREADY until it sees WVALID. The block has at
most one read and one write burst outstanding.

CPL_PROD and JOBS_DONE advance past a record within four cycles of its write
response, and IRQ_STATUS.JOB_DONE is set in the same cycle. This holds for
every record the block writes: a completed or aborted job's record, the
record of a rejected descriptor (status 1 or 2), and a record whose write
ended with an AXI4 error response. Where the Errors table below raises
IRQ_STATUS.ERROR for a record, ERROR is set in that same cycle as well. A
software handler can therefore drain the completion ring on JOB_DONE alone.
An error that writes no record (a descriptor read discarded during an abort
or after ENABLE is cleared) raises ERROR without JOB_DONE.

Errors
------

.. list-table::
   :header-rows: 1

   * - case
     - what the block does
   * - malformed descriptor
     - the job is not started and the ring halts. STATUS.HALTED is set
       when the descriptor is rejected. Once every earlier job has written
       its record, a record with status 1 and the error code is written,
       and its write response sets ERROR_INFO and raises IRQ_STATUS.ERROR
       together with JOB_DONE. The job's tag is marked cancelled, so input
       beats of that job are dropped silently. Software fixes the descriptor
       or moves DESC_CONS past it and writes CTRL.RESTART. No descriptor is
       read from the rejection until that record is written. A RESTART
       written in that time (for an earlier record's write error, say)
       clears the halt at once, and fetching resumes at DESC_CONS after the
       record. If DESC_CONS still points at the rejected descriptor, it is
       read and rejected again and gets a second record
   * - AXI4 error response on a descriptor read
     - an error response on any of the eight beats fails the whole read.
       The burst completes with all its beats, and the descriptor is
       handled as a malformed one, with status 2 and code ``ERR_AXI_READ``
   * - AXI4 error response on a record write
     - IRQ_STATUS.ERROR together with JOB_DONE, ERROR_INFO with
       ``ERR_AXI_WRITE``, and the ring halts. CPL_PROD and JOBS_DONE still
       advance past the record. When the failed write is the record of a
       rejected descriptor, the block reports one error, not two: ERROR
       rises once at that response and ERROR_INFO holds ``ERR_AXI_WRITE``
       with the descriptor's index
   * - TLAST early or late on an input
     - counted in framing_errors and flagged, once per item padded or
       dropped. An item cut short by an early TLAST is completed with zeros
       and beats after a missing TLAST are dropped up to the next TLAST (two
       dropped beats count as one item on the wide streams, and an odd
       number rounds up). A missing TLAST on the last item of a job counts
       once, and the beats after it are dropped without counting up to the
       next start-of-job beat. The job's RE and column counts stay exact, so
       its output count is exact
   * - missing start-of-job flag or wrong tag
     - the ingress drops beats until the expected job's first beat (sof set
       and the expected tag). A dropped first beat of another job is counted
       in the expected job's tag_errors and flagged, unless its tag is
       cancelled. If the first beat of the job after the expected one
       arrives instead, the ingress holds it, completes the expected job
       with zero-filled REs or columns (flag bit 1, status 0, tag_errors + 1)
       and then takes the held beat. This needs the next job's descriptor to
       have been accepted when its first beat arrives, otherwise the beat is
       dropped as a wrong tag. Beats without a start-of-job flag that are
       dropped while waiting are not counted. Only a first beat on the same
       stream ends the wait, because beats on different streams have no
       order between them. When the next job takes its REs from the other
       stream (uplink after downlink or the reverse), a job whose first
       received-vector or layer-symbol beat was lost therefore waits until
       the input timeout ends it, or until an abort if the timeout is off
   * - start-of-job beat inside a job
     - a beat with sof set is never taken as data. Once a job has taken its
       first beat, any later beat with sof set ends that job's input,
       whatever its tag and wherever it falls (inside a two-beat item,
       between items or in the job's last item). The job is completed with
       zero-filled REs or columns (flag bit 1, status 0), an item the beat
       cuts short is completed with zeros and counted once in
       framing_errors, and the job counts exactly one tag error. The beat is
       then held. If its tag is cancelled on the stream it is dropped
       silently at once. Otherwise it is handled as the first beat the next
       job is waiting for: it waits until the next descriptor of the stream
       has been accepted, and is then taken if its tag is that job's, and
       otherwise dropped and counted in that job's tag_errors. So a lost
       flag never hangs the block while the next job uses the same stream,
       and a first beat is never lost because its descriptor came late
   * - beat of a cancelled tag
     - a beat whose tag is cancelled on its stream (Cancelled tags below)
       is accepted and dropped silently wherever it arrives, with or
       without sof and whether or not the stream has a current job, also as
       the beat after a first beat that was held over an abort. So a beat
       of an aborted, rejected or timed-out job never waits at the port for
       a later job and never becomes data of another job. The one exception
       is a beat that completes an item: its tag is checked in the first
       cycle in which it waits at the port, and a tag cancelled by a
       rejected descriptor later in that wait does not drop it. A beat with
       sof that falls inside a job that has taken its first beat ends that
       job as above, and is then dropped silently instead of being taken or
       counted
   * - input timeout
     - while INPUT_TIMEOUT is not zero, the ingress keeps an idle count for
       each input stream. The stream's current job is the oldest accepted
       job whose input on that stream is not complete. The count runs in
       every cycle in which the stream has a current job, TREADY is high and
       no beat is taken for that job (TVALID is low, or the beat is
       dropped, as a wrong-tag first beat or a beat after a missing TLAST
       is). A beat of an aborted job or a cancelled tag dropped in a cycle
       in which the job could take a beat is such a dropped beat, so a
       stream of left-over beats counts toward the timeout of the job that
       waits for its first beat. The count holds its value while TREADY is
       low, and also while TREADY is raised only to drop a waiting beat of
       an aborted job or a cancelled tag at a time the job itself cannot
       take one. It restarts from zero when a beat is taken for the job
       (its first beat or data) and when the stream's current job changes,
       and it stays at zero while INPUT_TIMEOUT is zero, so a count starts
       afresh when the timeout is turned on again. INPUT_TIMEOUT is compared
       with the count in every cycle, so a value written at or below the
       count already reached acts as the count reaching it. When the count
       reaches INPUT_TIMEOUT, the job's input on that stream
       ends in the next cycle as if a start-of-job beat of another job had
       arrived: the job is completed with zero-filled REs, layer symbols or
       columns, an item cut short is completed with zeros and counted once
       in framing_errors, and the job gets status 0 with flag bit 5 set.
       tag_errors is not counted for the timeout. IRQ_STATUS.INPUT_TIMEOUT
       is set in that cycle, and the job's tag is cancelled on that stream
       (Cancelled tags below). The stream then waits for the next job's
       first beat as usual, and every beat of the ended job that arrives
       later on that stream, its first beat included, is dropped uncounted
       as a beat of a cancelled tag. A gap
       of fewer than INPUT_TIMEOUT cycles between the beats of a job is
       never cut. A beat after INPUT_TIMEOUT - 1 idle cycles is taken, and
       after INPUT_TIMEOUT idle cycles the input has ended. A first beat of
       the next job taken in the cycle in which the count reaches
       INPUT_TIMEOUT ends the job as such a beat always does (one tag
       error), and the timeout does not act. The timeout must exceed the
       longest gap between a slot's symbols that the sources can produce,
       and the block's own stalls do not count toward it because TREADY is
       then low
   * - abort (CTRL.ABORT)
     - every job in flight is stopped, closed with a record of status 3
       and removed from the block, as the Abort section describes, and
       IRQ_STATUS.ABORT_DONE is raised

Cancelled tags
--------------

A tag is cancelled on all three input streams when its job is aborted or
its descriptor is rejected, and on one input stream when the input timeout
ends its job's input on that stream. It stays cancelled on a stream until a
descriptor with the same tag is accepted, at the clock edge at which
DESC_CONS moves past that descriptor. A beat that first reaches the port
after that edge is the new job's, and a beat that was already at the port
before it is dropped. While a tag is cancelled on a
stream, every beat with that tag that reaches the stream's port is dropped
as the Errors table says, so a left-over beat of the ended job is dropped as
it arrives and never waits for a later job. Aborted, rejected and timed-out
jobs are treated alike.

The rule puts two limits on software, for a later job with the same tag as
a job that was aborted, rejected or ended by the input timeout:

* its input must not reach the ports before its descriptor has been
  accepted (DESC_CONS has moved past it), because until then its beats are
  dropped as beats of the ended job;
* every beat of the ended job that is sent at all must reach its port
  before that acceptance, because a later one is taken as the new job's.

Software must not reuse a descriptor index for a retry while the old job's
input may still be sent, and a corrected descriptor must use a new index.

Abort
-----

Writing CTRL with bit 1 (ABORT) set stops every job in flight. A job is in
flight from the acceptance of its descriptor until its last output beat
has left. A job whose last output beat left before the write is complete
and gets its normal record with status 0, even if that record has not been
written yet. A job whose last output beat is offered but not yet accepted
at the clock edge that completes the write is aborted (status 3), and that
beat's RE counts in its re_count. ENABLE is written by the same access as
usual, so software that wants the ring to stay stopped writes ABORT with
ENABLE clear.

The abort runs in this order:

1. STATUS.ABORTING is set in the cycle after the write. Descriptor
   fetching stops. A descriptor read that is in progress completes with
   all its beats and is then discarded unchecked, and DESC_CONS does not
   advance, so the same descriptor is fetched again after the abort if
   ENABLE is set. The block checks a descriptor in the three cycles after
   its last read beat, and the read is in progress until then, so a read
   whose last beat is taken in the cycle of the ABORT write or in one of
   the three cycles before it is discarded too. A record write in progress completes and is counted.
2. The ingress stops taking input for the aborted jobs. Their tags are
   cancelled, a half-assembled vector, symbol beat or column of theirs is
   discarded, and every later beat with an aborted job's tag is accepted
   and dropped without being counted in any statistic. Beats of jobs that
   are not yet accepted are handled as before. Beats of an aborted job
   that arrive after ABORT_DONE are dropped as beats of a cancelled tag
   (Cancelled tags), also when no job is accepted.
3. Every unit drops the aborted jobs' state: queued and in-flight REs,
   contexts, preprocessing passes, table write-backs, fills and reorder
   entries. No result of an aborted job reaches the output streams after
   the abort has been written, except a beat that was already offered.
   Every buffer bundle that an aborted job had taken (FILLING, WRITTEN or
   READY) returns to FREE once no fill or table write-back of it is in
   flight, so the next slot's channel can fill it. The units inside the
   block finish this within ``ABORT_DRAIN_CYCLES`` (``ldg_pkg``, 256)
   cycles of the write. Only the output streams' backpressure and the AXI4
   memory can make the whole abort take longer.
4. On each output stream, a beat already offered (TVALID high at the
   clock edge that completes the APB write of ABORT) stays offered
   unchanged until it is accepted, as AXI4-Stream requires, and it counts
   as having left. If a packet of an
   aborted job is then still open (a beat without TLAST has left and the
   packet's TLAST has not), it is closed by one beat with TLAST set,
   TUSER.aborted set, TUSER.tag of the job, TUSER.sof clear, TUSER.symbols
   as for the job, TDATA zero and TKEEP zero. A stream with no open packet
   gets no extra beat. No other beat of an aborted job follows.
5. Each aborted job then gets its record, in descriptor order, with status
   3. Its re_count counts the REs all of whose beats left, so an RE cut
   short by the closing beat is not counted. Its statistics and flags are
   those counted up to the abort. The input statistics cover the beats
   taken before the abort, including a beat taken at the clock edge that
   completes the APB write of ABORT. A received vector of which only the
   first beat was taken adds no input saturations, because it is
   discarded. A vector cut by TLAST on its first beat is complete (its
   second half is zero), so its saturations count once that beat is taken,
   and an early TLAST counts the framing errors of every item it cuts or
   pads in the same way. output_saturations and sinr_mean (the sum of
   rho_u scaled by inv_re_count, as for a complete job) cover every RE
   counted in re_count and may also cover up to ``ABORT_OUTPUT_SLACK``
   (``ldg_pkg``, 35) REs that follow them in RE order and were inside the
   output side when the abort was written. Each of the two may cover a
   different number of those REs. An aborted job's closing beat
   is accepted before the last beat of its record is written. Its cycles field is zero. CPL_PROD, JOBS_DONE
   and IRQ_STATUS.JOB_DONE advance for each record as usual.
6. When every aborted job's record and any pending record of a rejected
   descriptor has been written or waits only for room in a full completion
   ring, no AXI4 burst is open and every unit reports that it holds no
   state of an aborted job, IRQ_STATUS.ABORT_DONE is set and
   STATUS.ABORTING clears in the same cycle. A complete job's status-0
   record that has not started is not part of the abort, and ABORT_DONE
   does not wait for it. ABORT_DONE may still wait for the status-0 record
   of a job whose last output beat left in the cycle of the write or a few
   cycles before it, because that job's completion is then still on its
   way to the job engine. A full completion ring therefore never holds
   back ABORT_DONE, and software that waits for ABORT_DONE before it
   drains the ring cannot deadlock. Records still waiting are written after
   ABORT_DONE, in descriptor order, as software advances CPL_CONS, with
   the contents they had at the abort. Their jobs keep their job slots
   until the records are written, so a new descriptor is fetched only once
   a slot is free. A record that an earlier abort left waiting is not part
   of a later abort and keeps its status and contents. While a rejected
   descriptor's record waits, no descriptor is fetched, even after
   RESTART. The block is then empty apart from such records, and
   from the next cycle on APB accesses, descriptors and stream beats are
   handled as after a reset, except that registers keep their values and
   cancelled tags stay cancelled. Fetching resumes if ENABLE is set.

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - abort with no job in flight
     - STATUS.ABORTING is set for at least one cycle and ABORT_DONE is
       raised within ``ABORT_DRAIN_CYCLES`` cycles. No record is written
   * - ABORT written while STATUS.ABORTING is set
     - ignored. The running abort completes and raises ABORT_DONE once
   * - abort while a rejected descriptor's record is pending, or with the
       ring halted by an AXI4 error
     - the error record (status 1 or 2) is written in its place in the
       record order. HALTED stays set and ABORT does not clear it
   * - AXI4 error response on a burst that completes during the abort
     - IRQ_STATUS.ERROR, ERROR_INFO and HALTED are set as without the
       abort. A descriptor read is discarded in any case, so an error on
       it writes no record and cancels no tag, and DESC_CONS still points
       at that descriptor
   * - a job whose descriptor was accepted but none of whose input has
       arrived
     - aborted like any other job in flight: record with status 3 and
       re_count 0
   * - abort while a complete job's record waits for room in a full
       completion ring, with no other job in flight
     - ABORT_DONE is raised within ``ABORT_DRAIN_CYCLES`` cycles. The
       status-0 record is written once software advances CPL_CONS, with
       JOB_DONE as usual
   * - abort while a complete job's record waits for room in a full
       completion ring and a later job is in flight
     - ABORT_DONE is raised within ``ABORT_DRAIN_CYCLES`` cycles, without
       waiting for room. The status-0 record and then the aborted job's
       record (status 3) are written once software advances CPL_CONS
   * - input timeout whose idle count reaches INPUT_TIMEOUT at the clock
       edge that completes the ABORT write or later
     - the abort wins. The idle counts stop at the write and restart from
       zero after ABORT_DONE. A stream whose count reached INPUT_TIMEOUT
       before that edge is ended by the timeout (in the cycle of the write
       at the latest) and keeps flag bit 5 in the aborted job's record
   * - reset during an abort
     - the reset wins. Everything restarts from its reset value and no
       record is written for the jobs that were being aborted

Reset
-----

There is one clock and one reset, so no part of the block is ever in reset
alone. ``rst_ni`` is also the reset of the AXI4 and AXI4-Stream interfaces
and must be asserted together with the interconnect, the memory and every
stream peer, because AXI4 cannot cancel a burst. To stop the block alone,
software uses abort, which completes every open burst.

While ``rst_ni`` is low and in the first cycle after it rises, every port
holds its ready and valid outputs low: TREADY of the three inputs, TVALID of
the two outputs, ARVALID, AWVALID, WVALID, BREADY, RREADY and PREADY. The
reset is released through a two-stage synchronizer, so the block takes its
first APB access or stream beat no earlier than the third rising edge after
``rst_ni`` rises. An APB access started earlier is extended by PREADY low,
never lost. After reset the ingress drops beats up to the next start-of-job
flag, so a half-sent vector is never taken for a new one. All registers take
their reset values and both rings restart at index 0.

Concurrent requests
-------------------

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - DESC_PROD written during a descriptor fetch
     - the fetch completes. The new producer index is used for the next
       fetch decision. No descriptor is fetched twice or skipped
   * - abort during a descriptor fetch, a record write or a burst
     - the burst completes with all its beats. A fetched descriptor is
       discarded. A record being written is completed and counted. A job
       whose last output beat had left keeps status 0, every other job in
       flight gets status 3
   * - ENABLE cleared, or the ring halted by an AXI4 error, during a
       descriptor fetch
     - the burst completes with all its beats. The descriptor is discarded
       unchecked when the APB write that clears ENABLE, or the error
       response of a record write that halts the ring, completes before the
       cycle of the last read beat, in that cycle or in one of the two
       cycles after it, even if ENABLE is set again meanwhile. DESC_CONS
       then keeps its value, or the value that software writes meanwhile,
       so the descriptor is fetched again once the ring runs, and an error
       response on the burst sets IRQ_STATUS.ERROR, ERROR_INFO and HALTED
       and writes no record. When the write or error response completes in
       the third cycle after the last read beat or later, the descriptor has
       been checked by then and is accepted or rejected as if the ring had
       not stopped. An accepted one advances DESC_CONS and its job runs,
       also while the ring is halted. Either way nothing is lost, and
       DESC_CONS shows whether the descriptor was taken
   * - abort in the cycle a job's last output beat is accepted
     - the job is complete and gets status 0
   * - W1C clear of an IRQ_STATUS bit in the cycle a new event sets it
     - the bit stays set
   * - BIT_ORDER written while jobs run
     - the table is copied into the job slot when a descriptor is accepted,
       so a write affects only jobs accepted after it
   * - SPLIT written while jobs run
     - SPLIT is checked only when a descriptor is accepted. Jobs in flight
       keep their bundles. Software changes SPLIT only while both
       directions' jobs are idle
   * - records of two jobs
     - written in descriptor order, one burst at a time
   * - the next job's channel for a bundle still read by the current job
     - the writer waits until the bundle is free (the current job's last
       symbol has been admitted past it and its fills have read it)
