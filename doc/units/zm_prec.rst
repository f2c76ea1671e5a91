=====================================================
zm_prec: downlink precoding apply
=====================================================

1. Design
=========

zm_prec applies the downlink precoder x = F s to every resource element (RE)
of a downlink slot. F is the ``NUM_ANT`` x ``NUM_LAYER`` weight matrix of the
RE's PRB, written beforehand by zm_dlw into one of two slot buffers of the
weight store, and s is the RE's layer vector from ``s_axis_dl``. For every
symbol the unit sends all 3,276 subcarriers on ``m_axis_dliq``, with zeros on
subcarriers that no downlink job of the slot covers.

The array takes one 16-antenna group per cycle. It reads the 16 weight rows
of that group (16 RAMs of one row each, one per antenna lane) and multiplies
them with the layer vector, which gives 16 x 16 = 256 complex products per
cycle in the large build and 16 x 8 = 128 in the small build. A subcarrier
takes ``NUM_ANT``/16 cycles, so one RE leaves every 4 cycles in the large
build and every 2 in the small one, which is one output beat per cycle. The
products are summed over the layers in an adder tree of one level per stage,
rounded at the PRB's weight exponent and saturated to 16 bits.

A sequencer walks the symbol positions (subcarrier and antenna group) of the
active slot buffer. An allocated position takes the input beat at the head of
``s_axis_dl``, checks its framing and issues the weight read. An unallocated
position issues a zero beat without input. Every position goes through the
same pipeline, so the output order is the position order. Positions are
issued against credits for a 16-entry output queue, so the pipeline never
stalls and output backpressure only stops the issue.

The weight store holds two slot buffers. Each buffer has its own RAM bank,
its per-PRB entries and its job records (tag, slot number, PRB range, layer
count), so one buffer can load while the other is read. A buffer passes
through the states below.

.. table:: Buffer states

   ===========  =================================================================
   State        Meaning
   ===========  =================================================================
   FREE         Holds nothing, counted in ``free_buffers``
   LOADING      Taking job records and weight rows of one slot
   READY        The slot's weights are complete
   ACTIVE       Its slot is being precoded
   RELEASE      Its completion events are being sent, then it becomes FREE
   ===========  =================================================================

2. Ports
========

The ports are listed in the table below. Streams are ``zm_stream_if``. Types
without a package name are in ``zm_prec_pkg``.

==================  =========  ===================  ===============================================
Port                Direction  Type                 Use
==================  =========  ===================  ===============================================
``clk``             input      ``logic``            Clock
``rst_n``           input      ``logic``            Synchronous active-low reset
``weight_in``       sink       ``weight_beat_t``    Job records and weight rows from zm_dlw
``dl_in``           sink       ``dl_beat_t``        Layer symbols (``s_axis_dl``)
``dliq_out``        source     ``dliq_beat_t``      Antenna samples (``m_axis_dliq``)
``event_out``       source     ``prec_event_t``     One completion event per job
``abort_valid``     input      ``logic``            Abort the job named by ``abort_tag``
``abort_tag``       input      8 bits               Tag of the job to abort
``query_slot``      output     8 bits               Slot number of the slot start at the input head
``query_queued``    input      ``logic``            The scheduler holds a job of ``query_slot``
``free_buffers``    output     2 bits               Number of FREE buffers, 0 to 2
``slot_seen``       output     ``logic``            A slot start was accepted or discarded
``framing_error``   output     ``logic``            One-cycle pulse per downlink framing error
``slot_discard``    output     ``logic``            One-cycle pulse per discarded slot start
``flush``           input      ``logic``            Flush in progress (``flush_req``)
==================  =========  ===================  ===============================================

Parameters ``NUM_ANT`` and ``NUM_LAYER`` select the build (64/16 or 32/8).
``NUM_SYMBOL`` is the number of symbols per slot. It is 14 in the engine and
is set lower only by unit tests to shorten them.

``query_queued`` is read in the same cycle as ``query_slot`` and must be high
while a downlink job of that slot is queued or its weights are being computed
and its first weight beat has not yet been taken. ``slot_seen`` marks the cycle
in which the slot start at the head is resolved, and ``query_slot`` then holds
its number, so the scheduler can expire queued jobs of older slots.

In zm_top, ``weight_in`` comes from zm_dlw, ``free_buffers`` goes to zm_dlw,
and ``event_out``, ``query_slot``, ``query_queued`` and ``slot_seen`` connect
to zm_sched_dl. ``abort_valid`` and ``abort_tag`` come from zm_sched_dl, which
passes ``CTRL.ABORT_TAG`` on and adds aborts by tag for ``CTRL.ABORT_ALL``,
a flush and a failed channel read. zm_sched_dl holds ``query_queued`` high
also for jobs of slots older than ``query_slot``, so that their buffers are
loaded and released as ``SLOT_MISSING`` before the slot start is decided
(zm_sched_dl specification, section 7). ``framing_error`` and
``slot_discard`` set ``INT_STATUS.DlErr``.

3. Formats
==========

3.1 Weight stream
-----------------

A weight beat is either a job record or one antenna row of one PRB. Its fields
are listed below.

==============  =========  ==============================================================
Field           Bits       Meaning
==============  =========  ==============================================================
``kind``        571        1 for a job record, 0 for a weight row
``tag``         570:563    Job tag (job record)
``slot_num``    562:555    Downlink slot number (job record)
``prb_start``   554:546    First PRB of the job (job record)
``prb_count``   545:537    Number of PRBs of the job (job record)
``num_layers``  536:532    Layer count of the job, 1 to ``NUM_LAYER`` (job record)
``aborted``     531        The job was aborted before its record was offered (job record),
                           or the job failed (weight row)
``prb``         530:522    PRB of the row (weight row)
``antenna``     521:516    Antenna of the row, below ``NUM_ANT`` (weight row)
``exponent``    515:512    Weight exponent e of the PRB, 0 to 15 (weight row)
``row``         511:0      Layer l as ``cplx16_t`` in bits 32l+31:32l, re in the low half
==============  =========  ==============================================================

The weights of a slot are sent as one job record per job, each followed by
its weight rows. A job's rows cover every PRB of its range with all
``NUM_ANT`` antennas, in any order. All rows of a PRB must carry the same
exponent. Lanes at or above ``NUM_LAYER`` are ignored. ``last`` is set on the
final beat of the slot, and the buffer is READY after that beat. A slot has
at most 32 jobs on disjoint PRB ranges. A job record with ``aborted`` set may
come without rows, and then carries ``last`` itself when it is the final beat
of the slot. zm_dlw sends the record of a job that zm_sched_dl aborted before
offering it in this way, and the slot fails as in section 5.3.

A weight row with ``aborted`` set marks the job of the last job record as
failed, and its slot fails as in section 5.3. zm_dlw sets it on the last row
of a job whose channel read failed. Because that row comes before the last
beat of the slot, the failure is always known when the buffer becomes READY.

The first beat of a slot must be a job record, and it is taken only when a
buffer is FREE. zm_dlw should start the work for a slot only while
``free_buffers`` is not zero, because it is the only writer and a FREE buffer
stays FREE until it is written.

3.2 Weight value
----------------

The weight of antenna a and layer l in PRB p is

    F[a][l] = f[a][l] x 2^-(15 + e_p),

where f is the int16 pair of the row and e_p the PRB's exponent. With e_p = 0,
f is Q1.15. zm_dlw chooses e_p so that the largest entry of the PRB uses the
int16 range, which keeps about 15 bits of precision on every PRB of a matrix
with unit Frobenius norm.

3.3 Completion events
---------------------

An event is sent for every job record of a buffer when the buffer is
released, in record order, and ``last`` marks the buffer's final event. When
both buffers are released in the same cycle, the older slot's events are sent
first. Its fields are listed below.

===============  ========  =======================================================
Field            Bits      Meaning
===============  ========  =======================================================
``tag``          23:16     Job tag
``slot_num``     15:8      Downlink slot number
``status``       7:0       ``status_e`` code (table below)
===============  ========  =======================================================

The status codes are given in the following table.

====================  ================================================================
Status                Cause
====================  ================================================================
``OK``                The slot was precoded without error
``SLOT_MISSING``      A newer slot started before this slot did
``INPUT_ERROR``       A framing error, or an abort or failure of another job, in the
                      job's slot
``AXI_ERROR``         The job failed (a weight row with ``aborted``), and it was not
                      aborted
``ABORTED``           The job itself was aborted while its buffer was held or active, or
                      its buffer was held or active in a flush
====================  ================================================================

3.4 Weight store
----------------

Each buffer has one bank of ``zm_ram_sp`` wrappers, one per antenna lane,
each ``NumPrb`` x ``NUM_ANT``/16 words of ``NUM_LAYER`` x 32 bits. Antenna a of
PRB p is word p x ``NUM_ANT``/16 + a/16 of the RAM of lane a mod 16. The large
build holds 2 x 16 RAMs of 1,092 x 512 bits (17.9 Mbit), and the small build
2 x 16 of 546 x 256 bits. A bank is written only while its buffer loads and
read only while it is active, so a single port suffices. Each RAM takes its
enable, write enable and address from registers of its own lane, loaded in
the cycle of the write or read request, so a row is written in the cycle after
it is taken and a word is read in the cycle after its issue. The layer count and
exponent of each PRB are kept in one ``zm_ram_1r1w`` of 273 x 9 bits per
buffer, and one flop per PRB marks the PRBs written since the buffer was
taken.

4. Arithmetic
=============

For an allocated subcarrier of PRB p, let L be the layer count of the job
that wrote p and s_l the int16 pair of lane l of the input beat. Lanes at or
above L are replaced by zero. For each antenna a the unit computes, with
exact integer arithmetic,

    P_re[l] = f_re s_re - f_im s_im,  P_im[l] = f_re s_im + f_im s_re,

    T[l] = floor(P[l] / 2^6)  (arithmetic shift right by 6),

    A = sum over l < ``NUM_LAYER`` of T[l],

    x = sat16(floor((A + 2^(8 + e_p)) / 2^(9 + e_p))),

separately for the real and imaginary parts, where sat16 clamps to
[-32768, 32767]. x is the antenna sample in Q4.12. The six dropped product
bits keep every add of the tree at most 31 bits wide. Because the dropped
bits only lower the sum, by less than 16 x 2^6 = 2^10 against a result LSB of
2^(15 + e_p), x is never above the round-half-up value of the exact product
F s and at most 1 LSB below it.

Unallocated subcarriers, and every position after an error (section 5.3),
give x = 0 on all antennas.

The pipeline from the issue of a position to the output queue is 2 registers
for the symbol operand and the weight read, 1 operand register, 2 stages of
``zm_cmul``, log2(``NUM_LAYER``) tree stages, 1 rounding add and 1 stage of
shift and saturation: 11 cycles in the large build and 10 in the small build.

5. Slot handling
================

5.1 Normal operation
--------------------

The sequencer waits in idle for a beat at the head of ``dl_in``. A slot start
whose number matches a READY buffer makes that buffer ACTIVE. After two
cycles, which load the first PRB entry, the symbols are sent position by
position. The first beat of the slot carries ``slot_start``, every beat
carries the slot number, and ``last`` marks subcarrier 3,275 of the last
antenna group of every symbol. After the position of the last symbol's last
beat has been issued, the buffer's RAMs are no longer read and the buffer is
released. Its events are sent and it becomes FREE.

``dl_in`` is ready while the sequencer takes the head at the last antenna group
of an allocated subcarrier, and while beats are being dropped. Until the
weights of the slot at the head are READY, ``dl_in`` is held low.

A buffer is READY only after the last weight beat of its slot, which follows
every weight row of every job of the slot together with any failure that
they carry (section 3.1). A slot start is accepted only for a READY buffer,
so the weights and the outcome of every job are settled before the first
position of the slot is issued. A slot with a failed job is accepted as an
aborted one is (section 5.3), and every beat of it is zero with ``error``
set.

5.2 Slot start at the head
--------------------------

A held buffer is one in LOADING or READY. Slot number s is older than n when
(n - s) mod 256 lies in 1 to 127. With the head a slot start of number s, the
rules below are applied in order, in every cycle until the head is taken.

.. table:: Slot start outcomes

   ==========================================================  ======================================
   Condition                                                   Outcome
   ==========================================================  ======================================
   A READY buffer holds a slot older than s                    That buffer is released as
                                                               ``SLOT_MISSING``, the head waits
   A LOADING buffer holds a slot older than s                  The head waits until it is READY
   A READY buffer holds s                                      Accepted, ``slot_seen``
   A LOADING buffer holds s                                    The head waits
   ``query_queued`` and s is not older than every held slot    The head waits
   Otherwise                                                   The slot start is taken and dropped,
                                                               with the beats after it up to the next
                                                               slot start, ``slot_discard`` and
                                                               ``slot_seen`` pulse
   ==========================================================  ======================================

A beat without ``slot_start`` at the head of an idle sequencer is dropped. The
first such beat after a slot that ended normally pulses ``framing_error``.
Beats after a reset, a discard or a failed slot are dropped without a pulse.

5.3 Framing errors and abort
----------------------------

The head is checked at the first antenna group of every allocated subcarrier.
It is a framing error when the head has ``slot_start`` set and is not the
first beat of the slot, or when its ``last`` differs from whether the
subcarrier is the last allocated one of the symbol. The check only runs once
the head is valid, so a late beat is never an error.

On a framing error the slot fails. The subcarrier at which it was found and
every later beat of the slot are sent as zeros with ``error`` set, and all
earlier beats are sent normally. A head with a wrong ``last`` is dropped with
the rest of the input up to the next slot start, and a head that is a slot
start is kept as the start of the next slot, which waits until the failed
slot's positions have been issued. ``framing_error`` pulses once and the
jobs of the slot complete as ``INPUT_ERROR``.

``abort_valid`` is registered and compared with the tags of every held or
active buffer and with the job record offered on ``weight_in`` in that cycle.
A hit marks the job as aborted and its slot as failed. An offered record that
is hit is marked when it is taken. A job record that the sender offers only
after the abort must carry ``aborted`` set, which has the same effect. In an
active slot, the positions issued from the second cycle after
``abort_valid`` on are zeros with ``error`` set, and the input is dropped up to
the next slot start. A slot that had not started is accepted normally when
its slot start arrives, its slot start and the rest of its input are dropped,
and all of its beats are zeros with ``error`` set. The aborted job completes
as ``ABORTED`` and the other jobs of its slot as ``INPUT_ERROR`` (or
``SLOT_MISSING`` when the slot never started). An abort does not pulse
``framing_error``, and an abort whose tag matches no held job has no effect.

5.4 Flush
---------

``flush`` is high from the first cycle of a flush to its end. In the first
cycle in which it is high, every job of every LOADING, READY or ACTIVE buffer
is marked as aborted and its slot as failed. A LOADING or READY buffer is
released at once, and an ACTIVE one at the end of its slot, whose positions
are then issued without input as zeros with ``error`` set, from the second
cycle of the flush on. Every event of a flushed buffer carries ``ABORTED``.

While ``flush`` is high, ``weight_in`` and ``dl_in`` are ready and every beat
is dropped, no slot start is decided and ``slot_seen``, ``slot_discard`` and
``framing_error`` stay low. The load in progress is closed, so the first
weight beat after the flush opens a buffer. After the flush the input is
dropped up to the next slot start without a ``framing_error`` pulse.

5.5 Reset
---------

While ``rst_n`` is low both streams are not ready, ``dliq_out`` and
``event_out`` are not valid, and every buffer returns to FREE with its weights
lost. In the first cycle after reset ``weight_in`` is ready and a slot start
at the head of ``dl_in`` is decided by section 5.2.

6. Checkers
===========

``zm_prec_checker`` is bound to every ``zm_prec``. The stream rules of the four
ports are checked by ``zm_stream_checker``, which is bound to the interfaces.
The properties are listed below.

=======================  ==============================================================
Property                 Rule
=======================  ==============================================================
``a_ready_in_reset``     Neither sink is ready during reset
``a_valid_in_reset``     Neither source is valid during reset
``a_read_active``        A bank is read only while its buffer is ACTIVE
``a_write_loading``      A bank is written only while its buffer is LOADING or READY
                         (the last row is written one cycle after it is taken)
``a_no_collision``       No bank is read and written in one cycle
``a_one_active``         At most one buffer is ACTIVE
``a_active_owned``       The sequencer runs only on an ACTIVE buffer
``a_one_loading``        At most one buffer is LOADING
``a_row_after_job``      A weight row is taken only after a job record of its slot
``a_job_count``          At most 32 job records per buffer
``a_fifo_room``          The output queue has room for every result
=======================  ==============================================================

7. Verification
===============

7.1 Testbench
-------------

The testbench ``dv/tb/prec/tb_prec.sv`` drives the weight stream and the
symbol stream from vector files, with random gaps, and takes the output and
the events with random backpressure. A scheduler model answers
``query_queued`` from the weight beats that have not yet been taken, and sets
``aborted`` in the records of an aborted job that have not yet been offered. Aborts,
flushes and resets are placed by the number of output beats, and a failure
mark can be put on the last row of any job. The generator
``gen_prec.py`` writes the vectors, and ``check_prec.py`` computes every
expected beat from section 4 with numpy and compares the output exactly,
together with the events, the slot starts seen and the error pulses. It also
compares the bit-true model with a float64 evaluation of F s, rounded half up
and saturated, and fails when they differ by more than 1 LSB. In an aborted
slot the check finds the first beat with ``error`` set, and requires every
earlier beat to match and every later one to be zero with ``error`` set. The
testbench has a cycle watchdog.

7.2 Tests
---------

The tests are listed in ``dv/tb/prec/tests.list`` and run with
``python3 dv/scripts/run_tests.py -k prec``. Slots have 3 symbols unless
stated.

==============================  =====================================================================
Test                            Content
==============================  =====================================================================
prec_random_large               Two slots back to back in alternating buffers, 3 and 2 jobs with
                                random layer counts and garbage in unused lanes, 30% output stall,
                                20% input gaps, an abort of an unknown tag
prec_random_small               As above in the small build
prec_saturate_large             Weights and symbols at full scale with exponent 0, 389,500 output
                                parts (real or imaginary) saturated
prec_saturate_small             As above in the small build
prec_missing_large              Slot 40 loaded but never sent, slot 41 sent, stray beats, a slot
                                start for slot 39 that is discarded, then slot 42
prec_frame_large                Early ``last`` in symbol 1 of a slot, then a normal slot
prec_startin_small              A slot start inside symbol 1 of a slot, then that slot
prec_abort_large                Abort of a job in the middle of its active slot
prec_abort_ready_large          Abort of a job of the next slot while its weights are held
prec_abort_loading_small        Abort of a job of the next slot while its buffer loads and before
                                its record is offered, with 97% weight stream gaps
prec_fail_before_start_small    The first job of a slot fails, and the slot start is offered only
                                after the last weight beat: the whole slot is zeros with
                                ``error``, events ``AXI_ERROR`` and ``INPUT_ERROR``, then a
                                normal slot
prec_bare_last_small            The last job of a slot comes as a job record with ``aborted``
                                and ``last`` and no rows: the buffer closes, the whole slot is
                                zeros with ``error``, events ``ABORTED`` and ``INPUT_ERROR``, then
                                a normal slot
prec_fail_with_start_large      As above with the last job failed and the slot start offered in
                                the cycle in which its failed row, the slot's last beat, is taken
prec_fail_after_start_small     As above with the slot start waiting at the head from the first
                                cycle, before the failed row arrives
prec_flush_loading_small        Flush while a buffer loads and another is READY: the weight
                                stream is dropped, both buffers release ``ABORTED``, then a normal
                                slot after the flush
prec_flush_active_large         Flush in the middle of an active slot: the rest of the slot is
                                zeros with ``error`` at full rate, the input is dropped, then a
                                normal slot after the flush
prec_reset_large                Reset in the middle of a slot, then a slot start and a weight beat
                                in the first cycle after reset
prec_reset_small                As above in the small build
prec_rate_large                 Two full slots of 273 PRBs back to back, no stall
prec_slot14_small               Two slots of 14 symbols in the small build
prec_slot14_large               Two slots of 14 symbols in the large build, 5% output stall
==============================  =====================================================================

7.3 Measured figures
--------------------

The figures below were printed by ``check_prec.py`` in the tests named, run
with ``python3 dv/scripts/run_tests.py -k prec``.

=====================================================  ==============  ==================
Figure                                                 Value           Test
=====================================================  ==============  ==================
Output rate, large build, two slots back to back       0.2500 RE per   prec_rate_large
(78,624 beats in 78,627 cycles)                        cycle
Output rate, small build, two 14-symbol slots          0.5000 RE per   prec_slot14_small
(183,456 beats in 183,459 cycles)                      cycle
Beats that differ from the bit-true model              0               every test
Bit-true model against float64, largest difference     1 LSB           every test
Bit-true model against float64, samples that differ    12,415 of       prec_rate_large
                                                       1,257,984
=====================================================  ==============  ==================

The three idle cycles between slots are the decision cycle and the two
cycles that load the first PRB entry.

Lint with ``verilator --lint-only -Wall`` and with ``slang`` is clean for both
builds, with the package, the interfaces, the shared blocks and the checkers.
Yosys reads the unit in both builds, with the macro models in place of the
PDK macros, and finds no latch and no structural problem (``check -assert``).
The unit has not been synthesized or timed.
