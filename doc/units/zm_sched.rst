=====================================================
zm_sched: uplink job scheduler
=====================================================

1. Design
=========

zm_sched runs the uplink jobs of the engine. It takes validated descriptors
from zm_dma_regs, makes the slot-level checks, queues the jobs, has their noise
and channel tables read and passed to zm_gram, binds arriving slots to slot
buffers with zm_ingest and sequences the first pass symbol by symbol through
zm_mf and zm_dfe. It sits on the LLR stream between the demapper and
``m_axis_llr``, where it counts the blocks of each job and marks the erasure
blocks of failed jobs, and it writes one completion record per descriptor.
Aborts, the flush and the event counters of zm_dma_regs are handled here too.

The unit is built from the modules below, listed in compile order in
``rtl/sched/sched.f``. The bound checker is in ``rtl/sched/sched_checkers.f``.

.. table:: Modules

   ========================  ==================================================================
   Module                    Function
   ========================  ==================================================================
   zm_sched_pkg              Job record, slot entry and command types
   zm_sched_intake           Slot-level checks, job and slot tables, rejection records
   zm_sched_tables           Table reads, row stream to zm_gram, weight job announcement
   zm_sched_regions          Region owners, readers and releases
   zm_sched_seq              Slot binding, first-pass sequencing
   zm_sched_delta            Delta table, layer scales and Delta fields
   zm_sched_fb               Feedback-pass sequencing of one slot entry
   zm_sched_spill            Gram spill writes, spill sets and the pass-1 Gram reload
   zm_sched_llr              Tag map, LLR stream stage and block events
   zm_sched_out              Rejection queue and completion records
   zm_sched                  Unit top level, job state, abort and flush
   zm_sched_checker          Bound assertions
   zm_sched_regions_checker  Bound assertions of the region credits and readers
   zm_sched_llr_checker      Bound assertions of the LLR stream stage
   zm_sched_spill_checker    Bound assertions of the spill and reload
   ========================  ==================================================================

The present version runs every job with a nonzero ``symbol_mask`` for the
number of passes its ``passes`` field gives, with the feedback passes, layer
scales and completion fields of section 8, and it writes the Gram spill and
reloads it in pass 1 (sections 8.3 and 8.4). An entry hands its buffer over to
the next slot once its first pass has ended (section 8.6), so up to three
entries hold spill sets at a time and the table reads of a job with feedback
passes wait for a freed set (section 8.4).

2. Interfaces
=============

2.1 Parameters and flat ports
-----------------------------

``NUM_ANT`` (64 or 32) and ``NUM_LAYER`` (16 or 8) select the build. The flat
ports are listed below.

.. table:: Flat ports

   =====================  =====  ====  ==============================================================
   Port                   Width  Dir   Meaning
   =====================  =====  ====  ==============================================================
   ``clk``                1      in    Clock
   ``rst_n``              1      in    Synchronous reset, active low
   ``enable``             1      in    ``CTRL.ENABLE``, not used by the unit
   ``abort_all``          1      in    One-cycle abort of every job
   ``abort_tag_valid``    1      in    One-cycle abort of the jobs with tag ``abort_tag``
   ``abort_tag``          8      in    Tag of the abort
   ``flush_req``          1      in    Flush in progress
   ``flush_done``         1      out   One-cycle pulse once every job of the flush has its record
                                       handed on and ``sched_idle`` is high
   ``sched_idle``         1      out   No job is held and no record is waiting
   ``cpl_room``           1      in    The completion ring takes a record offered on ``cpl`` in
                                       this cycle
   ``release_valid``      1      out   Release one slot-store region
   ``release_region``     5      out   Buffer and symbol of that region
   ``symbol_done_valid``  1      in    zm_ingest has written one symbol of a bound slot
   ``symbol_done``        5      in    Its buffer and symbol
   ``slot_event_valid``   1      in    Slot outcome from zm_ingest
   ``slot_event``         11     in    Kind, buffer and slot number
   ``ul_valid``           1      in    ``s_axis_ul_tvalid``, for the stall counter
   ``ul_ready``           1      in    ``s_axis_ul_tready``, for the stall counter
   ``ev_slot_drop``       1      out   Pulse per dropped slot
   ``ev_input_err``       1      out   Pulse per corrupt slot
   ``ev_ul_job_done``     1      out   Pulse per completion record handed on
   ``ev_in_stall``        1      out   High in every cycle with ``ul_valid`` high and ``ul_ready`` low
   ``slot_cycles_valid``  1      out   Loads ``slot_cycles`` into ``CNT_SLOT_CYCLES``
   ``slot_cycles``        32     out   Cycles from a slot's acceptance to its last symbol
   =====================  =====  ====  ==============================================================

2.2 Streams
-----------

Every other port is a ``zm_stream_if`` modport, listed below. Types without a
package name are in ``zm_pkg``. ``last`` is ignored on every sink except
``llr_in``. Every source sets ``last`` on each beat, except ``gram_rows``, which
sets it on the last channel row of a job, and ``llr_out``, which carries it
through.

.. table:: Stream ports

   ================  =======  ================================  =======================================
   Port              Modport  Payload                           Meaning
   ================  =======  ================================  =======================================
   ``ul_desc``       sink     ``zm_dma_pkg::desc_item_t``       Descriptors with their field status
   ``cpl``           source   ``cpl_rec_t``                     Completion records
   ``noise_req``     source   ``rd_req_t``                      Noise table reads
   ``noise_data``    sink     ``rd_data_t``                     Their data
   ``chan_req``      source   ``rd_req_t``                      Channel table reads
   ``chan_data``     sink     ``rd_data_t``                     Their data
   ``gram_req``      source   ``zm_gram_pkg::gram_req_t``       One request per job
   ``gram_rows``     source   ``rd_data_t``                     Noise beats, then channel rows, per job
   ``gram_done``     sink     ``zm_gram_pkg::gram_done_t``      Channel store complete for one job
   ``gram_spill``    sink     ``zm_gram_pkg::gram_beat_t``      Gram beats to be spilled, section 8.4
   ``weight_job``    source   ``weight_job_t``                  Job announcement to zm_dfe
   ``weight_stats``  sink     ``weight_stats_t``                Job figures from zm_dfe
   ``slot_query``    sink     ``zm_ingest_pkg::slot_query_t``   Slot number of a slot start
   ``slot_answer``   source   ``zm_ingest_pkg::slot_answer_t``  Accept with buffer, or drop
   ``mf_req``        source   ``zm_mf_pkg::mf_req_t``           One job on one symbol
   ``mf_done``       sink     ``zm_mf_pkg::mf_done_t``          Its completion
   ``eq_cmd``        source   ``eq_cmd_t``                      One job on one symbol, to zm_dfe
   ``eq_done``       sink     ``eq_done_t``                     zm_dfe has read the rows of one command
   ``delta``         sink     ``zm_demap_pkg::delta_rec_t``     Delta records, section 8.2
   ``llr_in``        sink     ``llr_beat_t``                    LLR blocks from the demapper
   ``llr_out``       source   ``llr_beat_t``                    LLR blocks to ``m_axis_llr``
   ================  =======  ================================  =======================================

zm_dfe answers every ``eq_cmd``, erasure commands included, with one
``eq_done``, in command order. Every ``weight_job`` is answered with one
``weight_stats`` beat, also for a job whose table carried an error.

3. Job queue
============

3.1 Intake
----------

A descriptor is taken from ``ul_desc`` in every cycle in which the intake
register is free. The checks of the Interface Specification, section 9.3,
are made in two stages. The first stage compares the descriptor with every
queued job. The second stage compares it with the job that entered the queue
in the cycle before, looks up its slot entry and decides. One descriptor is decided
per cycle. The checks and their order are given below.

.. table:: Slot-level checks, made after the field checks of zm_dma_regs

   =====================  ===============================================================
   Status                 Fails when
   =====================  ===============================================================
   ``REJ_DUPLICATE``      A queued or running job of any slot has the same tag
   ``REJ_OVERLAP``        A job of the same slot has a PRB range that meets it, other than
                          a job of a LOST entry or a failed job of a QUEUED entry
   ``REJ_LAST``           A job of the same slot has ``last_in_slot`` set, other than a
                          failed job of a QUEUED entry
   ``REJ_JOB_COUNT``      The slot entry already holds 32 jobs, failed ones included
   ``REJ_SLOT_DONE``      The slot number equals the newest slot number or is older, the
                          slot entry of that number is already bound, or its slot start
                          was decided without it (section 5.1)
   =====================  ===============================================================

A descriptor taken while a slot start of the same or an older number is being
decided (section 5.1) is held in the second stage until the decision, since the
decision may move the newest slot number to or past the descriptor's slot and
so make it a late descriptor. A descriptor that was already in either stage
when the decision began was taken before the slot start. When its number is
the decided one and newer than the newest slot number, it counts as a queued
job of that slot, and the decision waits until it has entered the queue or
been rejected. Meanwhile the other descriptors taken before the slot start are
not held. A LOST entry takes no further job, so a descriptor of its number
that is newer than the newest slot number opens a new entry.

An entry keeps the index of its latest job with ``last_in_slot``, and the
last check reads the status of that job, so an aborted or failed last job of
a QUEUED entry lets a later descriptor of the slot in. A failed job of a
QUEUED entry keeps its index and its position in the job list, because the
sequencer sends its erasures in queue order when the slot arrives. The count
check therefore counts it. When every job of a QUEUED entry has failed, the
entry becomes LOST (section 7) and its erasures and records leave without
waiting for any slot (section 5.2). A job that enters an entry whose jobs
have all been read clears the entry's read flag, so the table reader comes
back for it.

A job holds its tag from the cycle it enters the queue until its completion
record has been handed to the completion path. A job aborted during a
feedback re-inversion may still await figures after that, and section 8.3
states how a new job with its tag is kept from them. The duplicate check compares the
tag alone because the LLR sideband carries no slot number. An empty-slot
descriptor takes part in the duplicate, last, count and slot checks and never
overlaps. A descriptor that fails any check, in zm_dma_regs
or here, is passed at once to the completion path with its tag, slot number
and status, and produces no LLR.

3.2 Tables
----------

The queue holds 96 jobs (``UlQueueDepth``). Each job has an index of 7 bits,
taken from a free list (lowest free index first). The job record, about 270
bits of descriptor fields, is written into two ``zm_ram_1r1w`` copies of
96 words, one read by the table reader and one by the sequencer. The fields
that the checks compare (tag, slot number, PRB range, valid) and the job state
are kept in flops.

Jobs are grouped into slot entries. There are four slot entries, allocated in
ring order as descriptors of new slots arrive. An entry retires as soon as its
own jobs are recorded and their table work has ended, whether or not older
entries have retired. The head pointer then steps over the free entry, so the
entries between head and tail stay in descriptor order for the table reader,
the sequencer and buffer ownership. An entry holds the slot number, its jobs in
queue order (up to 32 indices), the buffer it owns, the ``last_in_slot`` flag
and its state. While the queue is full, or a descriptor needs a new slot entry
while the entry at the tail pointer is still in use, ``ul_desc.ready`` is low
and the ring is not read further. The two intake registers then still hold one
descriptor each, so at most 98 descriptors have left the ring.

.. table:: Slot entry states

   ==========  =====================================================================
   State       Meaning
   ==========  =====================================================================
   QUEUED      Jobs are queued and the slot has not arrived
   BOUND       The slot start was accepted into the entry's buffer
   LOST        The slot is missing or was dropped for want of a buffer, or every job
               of an unbound entry has failed
   ==========  =====================================================================

3.3 Buffer ownership
--------------------

The channel store of zm_gram and the first-pass weight banks of zm_dfe hold
one slot per slot buffer, so a job's Grams need its buffer before the slot
arrives. The oldest QUEUED entry without a buffer takes a buffer that no entry
holds, buffer 0 first. The entry holds the buffer until it hands it over after
its first pass (section 8.6), or until it retires when it never hands it over.
An entry retires after the last record of its jobs has been handed on, their
table work has ended and it owns no slot-store region. The answer to a slot
start names the entry's buffer. Consecutive slots therefore alternate between
the buffers, and a slot start whose entry does not yet own a buffer is
answered once it does.

4. Tables and weights
=====================

The table reader keeps a read position for each entry and takes the next
unread job of the oldest entry that owns a buffer or is LOST, in job order.
A QUEUED entry without ``last_in_slot`` may still receive jobs, so the reader
moves on to a newer entry once the queued jobs of the older one are read and
returns to it when another job arrives. An entry has been read when every job
of it has been taken and it is no longer QUEUED or has ``last_in_slot``. For
each job that has not failed it sends, in this order, the
``weight_job`` beat (``layer_scale`` all 1.0, 16'h8000 in unsigned Q1.15,
pass 0), the
``gram_req`` beat, one noise read and the channel reads. The fields of the
Gram request are given below.

.. table:: Gram request fields

   =================  ==================================================================
   Field              Value
   =================  ==================================================================
   ``num_granules``   ``prb_count`` x 3 for granule 4, ``prb_count`` for granule 12
   ``first_granule``  3 x ``prb_start``, the slot's granule index in 4-subcarrier units
   ``granule``        Descriptor ``granule``, which sets the index step of zm_gram
   ``chan_exp``       Descriptor ``chan_exp``
   ``num_layers``     Descriptor ``num_layers``
   ``buffer``         Buffer of the job's slot entry
   ``job_tag``        Descriptor tag
   =================  ==================================================================

The noise read is ``NUM_ANT``/16 beats at ``noise_addr``. The channel table is
``num_granules`` x ``NUM_ANT`` beats from ``chan_addr``, requested in reads of
256 beats and a final shorter one, at most one every second cycle because
the address advances in two steps (low 32 bits, then the carry). zm_dma_regs
cuts them into bursts.
No channel read of a job is sent from the cycle after it has failed or been
aborted, except a read already on offer, which stays on offer until it is
taken. The rows of the reads sent are passed on, and the last of them, or the
last noise beat when no channel read was sent, carries ``last``, which ends the
Gram request early (zm_gram specification, section 5.5). Every read is a
multiple of ``NUM_ANT`` beats, so these rows end on a granule. The reader then
announces no further job until the rows of the cut job have been passed on.
During a flush zm_dma_regs answers the reads that it has not yet issued without
a memory read, with zero rows and ``error`` set (zm_dma_regs specification,
section 7).

The row stream to zm_gram takes the jobs in the same order, first the noise
beats from ``noise_data`` and then the channel beats from ``chan_data``. The
``error`` bits of a job's beats are collected, and a set bit fails the job
with ``AXI_ERROR``. The ``gram_done`` beat gives the job's ``chan_store_exp``
for its mf requests, and the ``weight_stats`` beat gives the counts and the
per-layer kappa, gamma and SINR of the completion record. Both are matched to
the job by buffer and tag. The weight figures are written into a
``zm_ram_1r1w`` of 96 words.

5. Slots
========

5.1 Binding
-----------

A ``slot_query`` beat is taken when the sequencer is not answering another,
and the answer is decided in the following cycles as below.

.. table:: Slot answers

   ================================================  ==========================================
   Case                                              Answer
   ================================================  ==========================================
   A QUEUED entry has the number and owns buffer b   Accept into b, the entry is BOUND
   A QUEUED entry has the number, no buffer yet      Wait until it owns one
   A QUEUED entry has the number, no buffer, and     Drop, the entry is LOST and its jobs fail
   both buffers belong to entries of newer slots     as ``SLOT_MISSING``
   The intake holds a descriptor of the number       Wait until it has entered the queue or
   taken before the slot start                       been rejected, then decide as above
   No QUEUED entry has the number, or a flush is     Drop
   in progress
   ================================================  ==========================================

While the slot start waits for a descriptor in the intake, the newest number
stays, and every QUEUED entry whose number is older than the slot start's
becomes LOST with its jobs failing as ``SLOT_MISSING``. The entry or the queue
room that the descriptor may wait for is thus freed by entries that retire
without the stream. When that room is held only by QUEUED entries of the same
or newer numbers, which retire only after later slot starts, the slot start is
decided without the descriptor, which is rejected with ``REJ_SLOT_DONE``. This
happens only when the host posts descriptors out of slot-number order.

The number of every decided slot start is kept as the previous number, which
reset clears. An accepted slot becomes the newest slot number. So does a slot
start that finds no QUEUED entry, when its number is the previous number plus
one and newer than the newest number (or no newest number has been set yet).
When the newest number moves in either way, every other QUEUED entry whose
number is then older becomes LOST with its jobs failing as ``SLOT_MISSING``.
Any other dropped slot start leaves the newest number unchanged. A slot with a
repeated number finds no QUEUED entry and is never newer than the newest
number, so it is dropped and changes nothing.

From the decision until the answer is taken, the entry of the slot start is
locked against becoming LOST. An abort in those cycles fails its jobs, but
the entry is still bound, because zm_ingest binds the buffer with the answer,
and its jobs send their erasures through the sequencer as a bound slot. A
``SLOT_DROPPED`` event pulses ``ev_slot_drop``. A ``SLOT_CORRUPT`` event
fails every job that has not failed of the BOUND entry whose buffer and slot
number it names with ``INPUT_ERROR`` and pulses ``ev_input_err``. Stray beats
raise no event here.

5.2 First pass
--------------

The sequencer takes the oldest LOST entry that is not yet sequenced, and
otherwise the oldest such BOUND entry. A LOST entry thus goes ahead of an
older BOUND entry, whose first pass may wait a whole slot for its symbols.
For a BOUND entry it first waits until every job of the entry that
has not failed has its ``gram_done`` and ``weight_stats``. It then goes
through symbols 0 to 13. Before symbol s of a BOUND entry whose slot is not
corrupt it waits until the entry owns that region and its ``symbol_done`` has
arrived (section 8.6). Within the symbol it reads
each job of the entry in queue order and acts as given below.

.. table:: Per job and symbol

   =======================================  =============================================
   Job                                      Action
   =======================================  =============================================
   Empty-slot job, or bit s of the mask     None
   clear
   Failed or aborted                        Erasure ``eq_cmd``
   Otherwise                                ``mf_req``, then ``eq_cmd`` after its
                                            ``mf_done``
   =======================================  =============================================

A command queue of eight entries keeps the order. An ``mf_req`` is sent when
its entry is pushed, and the head entry sends its ``eq_cmd`` when it is an
erasure or its ``mf_done`` has arrived. When the job has failed by then, the
command is sent as an erasure. Every ``eq_cmd`` has pass 0 and ``final_pass``
set. A LOST entry never waits, so its jobs' erasures follow at once.

A LOST entry is also taken while a BOUND entry is in its first pass, in the
first cycle in which that entry waits for its weights or stands before a
symbol, ready or not. The BOUND entry is held at that point while the LOST
entry sends its erasures, and then resumes there and checks the owner and
``symbol_done`` of its region again. Its commands of the earlier symbols are
already queued, so the blocks of each job stay in order and the two entries
interleave only at block boundaries. One BOUND entry is held at a time, and a
LOST entry that appears meanwhile is taken in the same way once the first has
finished. The erasures and records of a LOST entry therefore never wait for
the stream of another slot, only for the end of a symbol the sequencer has
started, whose input has already arrived.

5.3 Region release
------------------

Region (b, s) is released to zm_ingest once its ``symbol_done`` has arrived,
the sequencer has finished symbol s of the entry that owns the region, and no
reader is counted on it. A reader is counted from the push of an ``mf_req`` until the
``eq_done`` of the command that follows it, so the cycles between the
``mf_done`` and the command never look like a free region. A region that was never written is not released, because
zm_ingest still holds it as released. Its owner gives it up without a release
once it has finished the symbol and no reader is counted on it. A
``symbol_done`` counts only for the entry whose slot wrote the region
(section 8.6). A region is therefore released once per slot and never while
a reader may still use it.

6. LLR stream and completion
============================

6.1 Blocks
----------

``llr_in`` passes to ``llr_out`` through two registers at one beat per cycle.
The first looks up the job of the block's tag, the second sets ``error`` on
every erasure beat of a job that failed with ``SLOT_MISSING``,
``INPUT_ERROR`` or ``AXI_ERROR`` and counts the block when its last beat
leaves. The tag map is written when a job enters the queue, so a job aborted
after its slot start and before its first command still finds its erasure
blocks of the next pass. Two jobs whose LLR blocks are in flight at the same
time must have different tags, which the duplicate check of section 3.1
ensures. A job expects ``num_layers`` blocks for every symbol set in its mask.

6.2 Completion
--------------

A job completes when its entry has been sequenced and all its blocks have left.
Its record is then handed on, and its index returns to the free list once its
table work has also ended. A failed job can complete while a ``soft_done`` or a
spill write response of its entry is still to come, so its index returns only
once its entry has no first-pass command counted (section 8.6), no feedback
command awaiting its ``soft_done`` and no spill write outstanding. No later job
then takes those answers as its own. The fields of the record are given below.

.. table:: Completion record of an uplink job

   ======================================  ==========================================================
   Field                                   Value
   ======================================  ==========================================================
   ``desc_type``, ``tag``, ``slot_num``    0x81, descriptor tag and slot number
   ``status``                              First failure reached, else ``OK``
   ``passes_done``                         ``passes`` for ``OK``, 0 for an empty-slot job, and for
                                           a failed job as section 8.7 states
   Counts, ``kappa``, ``gamma``,           From ``weight_stats`` when it has arrived, else zero
   ``sinr_log2``
   ``delta``                               As section 8.7 states for a job that has sent a feedback
                                           record, else 65,535 (Delta_p = 1 of the first pass) for
                                           each layer of the job when ``weight_stats`` has arrived,
                                           and zero otherwise
   ======================================  ==========================================================

A rejected descriptor gives a record with its status and zero in every other
field but ``desc_type``, ``tag`` and ``slot_num``. Rejections wait in a queue
of four from the cycle after their check. Among waiting jobs the lowest job
index goes first, and its record is read into the writer once the previous job
record has been sent.

A record is offered on ``cpl`` only while ``cpl_room`` is high, and a waiting
rejection is offered ahead of a job record that has already been read. The
choice is therefore made in the cycle in which the record enters the
completion ring, and a job record held back by a full ring gives way to a
rejection that ends meanwhile. ``cpl_room`` is also high when the ring has an
invalid ``SIZE``. The ring then refuses the offer and halts, and the offered
record is held until it is taken, ahead of any rejection that ends later.

7. Abort, flush and counters
============================

``abort_tag_valid`` fails every queued job with that tag, and ``abort_all``
every queued job, with ``ABORTED``, unless the job has already failed or has
ended. A job has ended when all its blocks have left, or, with no blocks, when
its entry is sequenced. An aborted job goes on as in section 5.2, so its
blocks already in flight finish and the rest follow as erasures, and its
channel reads stop as section 4 states. A QUEUED
entry whose jobs have all failed becomes LOST, unless a slot start of its
number is being decided or answered, so a later slot start of that number
finds no QUEUED entry and is dropped.

The two intake stages take part in the abort. A descriptor that an abort
names while it is in either stage carries a flag, and when it passes the
checks it enters the queue as ABORTED and sends its erasures. A descriptor
that fails a check is rejected as usual.

On the rising edge of ``flush_req`` every job is aborted. Until ``flush_done``,
every QUEUED entry becomes LOST, a job that enters the queue is aborted at
once, slot starts are dropped and the sequencer no longer waits for
``symbol_done``. When every job has its record handed on and ``sched_idle``
is high, ``flush_done`` pulses once. The table work of the aborted jobs has
then ended. zm_dma_regs answers the table reads made during the flush without
a memory read, so no read of a flushed job reaches memory after the flush.

``slot_cycles`` is loaded with the cycles from the ``SLOT_ACCEPTED`` event to
the ``symbol_done`` of symbol 13 of the same buffer. ``sched_idle`` is high
when no job is queued, no record is waiting and no table read or command is in
progress.

8. Feedback passes
==================

8.1 Passes and contexts
-----------------------

A job with ``passes`` = P runs passes 0 to P - 1, and pass P - 1 is its final
pass. A job whose ``symbol_mask`` is zero has no block and gets no Delta
record, so it takes pass 0 as its final pass for every P, as an empty-slot job
does, and takes part in no feedback pass. The first-pass context of section 5.2
runs pass 0 of every entry and sets ``final_pass`` on a job's commands when
P = 1. Pass 0 of an entry begins when the sequencer takes the entry. An entry
with a job of P >= 2 with a nonzero ``symbol_mask`` that has not failed before
its first pass begins then joins the feedback queue, in the order in which the
first passes of the entries end. The feedback context takes the entry at the
head of that queue and runs passes 1 to P_max - 1 of it, where P_max is the
largest ``passes`` of its jobs, one pass after the other. It then takes the
next entry. Each pass walks symbols 0 to 13, with the jobs of the entry in
queue order inside each symbol, as the first pass does. The two contexts run at
the same time, so slot n's feedback passes overlap slot n+1's first pass. They
share zm_dfe's array, zm_inv (feedback requests first), the soft stream through
zm_dft #1 and the LLR output.

A job takes part in pass j when j < P. Its commands in pass j have ``pass`` =
j and ``final_pass`` set when j = P - 1. Feedback commands go to zm_dfe's
``fb_cmd`` and are answered on ``fb_done``. The LLR blocks of a job therefore
all come from one pass and one demapper lane, lane 0 for P = 1 and lane 1
otherwise, and section 6.1 counts them unchanged. A job completes when its
final pass has been sequenced and its blocks have left, so a single-pass job
of an entry with feedback passes completes without waiting for them.

The feedback passes add the ports below. ``gram_spill`` and ``delta`` keep their
names and are no longer discarded.

.. table:: Added ports

   ===================  =======  ================================  =========================================
   Port                 Modport  Payload                           Meaning
   ===================  =======  ================================  =========================================
   ``spill_base``       in       64 bits                           ``SPILL_BASE`` from zm_dma_regs
   ``feedback_burst``   out      1 bit                             To zm_inv, section 8.3
   ``spill_wr_req``     source   ``wr_req_t``                      One spill write request per granule
   ``spill_wr_data``    source   ``wr_data_t``                     Its 9 beats
   ``spill_wr_rsp``     sink     ``logic``                         One response per request, 1 on error
   ``spill_rd_req``     source   ``rd_req_t``                      One reload read per granule
   ``spill_rd_data``    sink     ``rd_data_t``                     Its 9 beats
   ``fb_gram``          source   ``zm_gram_pkg::gram_beat_t``      Reloaded Gram beats to zm_dfe
   ``fb_weight_job``    source   ``weight_job_t``                  Feedback job records to zm_dfe
   ``fb_weight_stats``  sink     ``weight_stats_t``                Their figures
   ``fb_cmd``           source   ``eq_cmd_t``                      Feedback commands to zm_dfe
   ``fb_done``          sink     ``eq_done_t``                     zm_dfe has read the rows of one of them
   ``soft_done``        sink     ``eq_done_t``                     zm_dfe has written the soft rows of one
                                                                   non-final command
   ===================  =======  ================================  =========================================

8.2 Layer scales of a feedback pass
-----------------------------------

zm_sched takes a ``delta`` record in every cycle in which one is offered. A
record whose tag names a running job, whose ``pass`` is the job's current pass
and whose ``symbol`` is the highest symbol set in the job's mask holds Delta_p
of that layer for the pass, and it is written into the Delta table (96 jobs x
16 layers). Every other record is dropped. With Delta = (m, e) the layer scale
of the next pass is

::

    s_p = 16'h8000                                   if e >= 0 (Delta_p >= 1)
    s_p = fix(fmul(Delta, rsqrt(Delta)), 15)         otherwise

with rsqrt the zm_rsqrt block of the common blocks specification and fix and
fmul as in the zm_dfe specification, section 3. Because zm_demap clamps Delta_p
to at least 2^-12, s_p is at least 512. Layers at or above the job's layer
count get 16'h8000.

The table (``zm_sched_delta``, a ``zm_ram_1r1w`` of 96 x 16 words, one per job
and layer) holds s_p and the completion field of section 8.7. Both are computed
when the record is taken, in 18 pipeline stages of which zm_rsqrt is 14, and
a record counts towards the start of the next pass once its word is written.
A feedback record reads the 16 words of its job, one per cycle.

zm_demap sends one record for every non-final block, erasures included, so
each job counts the records it is owed, ``num_layers`` for every command with
``final_pass`` clear that it sends on ``eq_cmd`` or ``fb_cmd``, less one for
every record with its tag. Records of the first pass come from lane 0 and
erasures of a failed job's next pass from lane 1, and the erasures can leave
first. The record of a job is therefore written only once it is owed no Delta
record, so its tag stays held (section 3.1) until its last Delta record has
arrived and a later job with that tag never takes one of them.

8.3 Re-inversion and Gram reload
--------------------------------

Pass j of an entry starts once every command of the feedback context's
previous pass, of this entry or of the previous one, has its ``fb_done``, and
every job taking part in pass j has the Delta record of each of its layers for
pass j - 1. The first condition is needed because zm_dfe's feedback X bank is
rewritten in place and its G bank is read by every feedback RE. For each such
job in queue order the sequencer then sends one ``fb_weight_job`` record
(``pass`` j, the entry's buffer, ``layer_scale`` s_p). In pass 1 the record is
followed by the job's Gram reload, which is described below. A command of a job
that is not an erasure is sent only after the job's ``fb_weight_stats`` of the
pass and after the ``soft_done`` of the same job and symbol in pass j - 1.
``feedback_burst`` of zm_inv is high from the first ``fb_weight_job`` of a
pass until its last ``fb_weight_stats``.

The reload of a job reads its K granule records from the spill set of the
entry (Interface Specification, section 9.7), one read of 9 beats per granule
in ascending granule unit u at ``SPILL_BASE`` + 2^19 set + 576 u. The reads
of one entry are sent only after every spill write response of that entry
has returned. Each record is unpacked into the NG Gram beats of the zm_gram
beat format, client ``CLIENT_FEEDBACK``, and sent on zm_dfe's
``fb_gram_in``. Once a job's ``fb_weight_job`` has been sent, all its reload
reads and beats are sent and its ``fb_weight_stats`` is awaited, also when the
job fails or is aborted meanwhile, because zm_dfe counts K granules per record.
A read beat with ``error`` set fails the job with ``AXI_ERROR``.

A job aborted during its re-inversion takes erasures in that pass and can
send its completion record before its ``fb_weight_stats`` has arrived. Its tag
is then free for a new descriptor (section 3.1), but the job keeps its queue
index, and the map from buffer and tag to job keeps naming it, until the
figures have arrived. The table reader does not read a later job with the
same tag whose entry owns the same buffer before then, so the late figures
always reach the aborted job. Such a job is held at the reader for at most
the re-inversion time of the aborted job, and the entries behind it wait with
it.

8.4 Gram spill
--------------

zm_gram's ``spill_out`` carries every uplink Gram. The beats of a job with
P >= 2 and a nonzero ``symbol_mask`` that has not failed are packed into the
9-beat record of its granule and written with one spill write request per
granule, in the order zm_gram produces them, to the entry's spill set. The
beats of any other job are taken and dropped. A response with the error flag
fails the job with ``AXI_ERROR``, and that job is never reloaded. The sequencer
counts the outstanding responses of each entry.

An entry takes a spill set when the table reader takes its first job with
P >= 2 and a nonzero ``symbol_mask`` that has not failed. It takes the lowest
set that no entry holds, and the set is free again once the entry has no
feedback pass left, which is when its feedback passes have sent their last
commands, its first pass has ended without a feedback pass, or it has become
LOST or retired. While every set is held, the reader holds such a job. The
waiting entry owns a table buffer, and at most one other entry owns the other
one (section 3.3), so at least two of the three holders have handed their
buffers on after their first passes. They free their sets at the end of their
feedback passes, which wait for no newer entry, so a set held by a slot that
has not arrived never holds up the slots sent before it. The Gram request of
such a job is sent only once its entry holds a set, so zm_gram never waits for
``spill_out`` and the downlink Grams are never held behind it.

The spill and reload are built in ``zm_sched_spill`` as described below.

* Spill writes. A job's beats are kept or dropped by the decision taken on
  beat 0 of each granule. The beats are written into one record register of
  NE entries, and after beat NG - 1 the write request and the 9 data beats
  are sent from it. The record's address is formed in the two cycles after
  beat 0, as a 32-bit add and a carry add. Beat 0 of the next granule waits
  until the request and the last data beat have left, which is never long
  because a granule takes NG x NUM_ANT/8 cycles in zm_gram.
* Responses. A 32-entry queue holds the job and entry of every request sent,
  and responses are matched to it in order. Each entry counts its records from
  beat 0 until their responses, so a record still being assembled also holds
  back the reload.
* Reload. A ``fb_weight_job`` record of pass 1 queues the job (32 entries).
  The head job is taken once its entry has no spill write outstanding, and one
  read is sent for each granule unit u from 3 ``prb_start`` to
  3 (``prb_start`` + ``prb_count``) - 1 in steps of 1 or 3 for granules of 4
  or 12 subcarriers. Up to four reads are outstanding. The 9 beats of a record
  are gathered in a register, and its NG Gram beats are then sent with
  ``tag.error`` set when a beat of the record carried ``error``, ``last`` on
  beat NG - 1, and ``num_layers``, ``buffer`` and ``job_tag`` of the job.

8.5 Failure and abort in a feedback run
---------------------------------------

A job that has failed or been aborted when one of its passes begins takes that
pass as its final pass. Every command of it in that pass is an erasure with
``final_pass`` set, it sends no ``fb_weight_job`` in that pass and takes
part in no later pass. A job that fails or is aborted during a non-final pass
has no further command sent in that pass, a command already queued is sent as
an erasure with ``final_pass`` clear, and the job sends all its blocks as
erasures in the next pass of its entry. Its LLR blocks thus keep their order,
and no final block of it has left before the failure. A region counts no reader
for an erasure command, so a failed job holds no region.

Pass 0 of an entry begins when the sequencer takes it (section 8.1), which for
a BOUND entry is after its binding and after the first pass of the previous
entry has been sequenced. The previous first pass can be held by the command
queue and the LLR stream for a long time, so an abort that follows the slot
start can reach a job with P >= 2 either before its pass 0 begins or during
it. The job then sends its erasures in pass 0 with ``final_pass`` set, or in
pass 1 with the pass 0 commands already queued sent as erasures with
``final_pass`` clear. Both give ``passes_done`` 0 (section 8.7), and pass 0
cannot end before the ``symbol_done`` of symbol 13, so any abort that comes
before the last beat of the slot ends in one of these two ways. The outcome is
not seen at the ports, and the interface specification allows both.

8.6 Buffer hand-over
--------------------

With the feedback context an entry does not keep its buffer until it retires.
It owns the buffer's tables (zm_gram's channel store half, zm_dfe's first-pass
X and scalar halves) until every first-pass command of the entry has ended, a
final command when its last block has left ``llr_out`` and a non-final one when
its ``soft_done`` has arrived, and its table work has ended. The buffer then
passes to the oldest QUEUED entry without one, which reads its tables into it
and answers its slot start with it. The slot-store regions of the buffer are
guarded by the region credits of section 5.3 alone, so the next slot may start
arriving while this entry is still in its feedback passes. Region (b, s) is
released when the last pass of every job of the entry has finished symbol s
and no reader is counted on it. A non-final command counts as a reader of its
region from its push until its ``soft_done``, so no soft row is written into a
region after its release.

Two BOUND entries can then share a buffer, so every region records its owner
entry. Region (b, s) belongs to the older entry until its release and to the
newer one from then on. A first-pass symbol of an entry waits until the entry
owns the region and a ``symbol_done`` of the entry's own slot has arrived for
it, and a ``SLOT_CORRUPT`` event fails the jobs of the BOUND entry whose
buffer and slot number it names.

zm_ingest writes only the slot it bound last, so the sequencer keeps for each
buffer the entry whose slot start was last accepted into it, the writer of
the buffer. A ``symbol_done`` of (b, s) belongs to the writer of buffer b and
is matched against the region's owner and heir as given below.

.. table:: Matching of a ``symbol_done`` of region (b, s)

   ===========================================  =========================================
   Region (b, s)                                Action
   ===========================================  =========================================
   Owned by the writer of buffer b              Arrived for the owner
   Inherited by the writer of buffer b          Arrived for the heir, which keeps it until
                                                it takes the region over
   Claimed by no entry                          Arrived, and released at once
   Owned and inherited by other entries         Ignored
   ===========================================  =========================================

The heir's slot can write a region before the heir owns it only when the
owner's slot never wrote it, because zm_ingest then holds the region as
released. Such an arrival therefore never counts for the owner and never
releases the region. The last row cannot occur, because an entry that binds
takes or inherits every region of its buffer and stays the writer until the
next bind, and the bound checker asserts that it does not. A region that
nobody claims is one whose owner gave it up unwritten, for instance after a
flush, and whose slot wrote it later. Its release returns it to zm_ingest.

An entry that binds to a buffer takes every region of it that no entry owns.
For a region that an older entry still owns it becomes the heir, and it takes
the region over at the release. An owner whose slot never wrote the region,
because the slot turned corrupt or a flush ended it, gives the region up
without a release once it has finished the symbol and no reader is counted on
it, and the heir takes it with the arrival it has kept. When the owner's own
slot writes the region in the cycle the owner gives it up, the region stays
arrived and unclaimed and is released. A symbol that the heir finishes before it
owns the region counts as finished once it does. When the heir hands its own
buffer on before it owns the region, which only a corrupt or flushed slot
does, the entry that binds next replaces it as heir. An entry retires only
when it owns and inherits no region, so that its index is not reused while a
region still names it.

The first-pass commands of an entry are counted from their push into the
command queue. Each command carries the entry that pushed it, and its end is
counted to that entry. A final command ends when it is sent, and its job's
blocks are then waited for as stated above. A non-final command ends with its
``soft_done``. The entry hands its buffer over once its first pass has been
sequenced, the table reader has read it (section 4), no first-pass command of
it is counted, every job whose final pass is pass 0 has sent all its blocks and
no job of the entry has table work outstanding.

8.7 Completion
--------------

A job completes when the pass that is its final pass has been sequenced, all
its blocks have left and it is owed no Delta record (section 8.2).
``passes_done`` is P for ``OK``, and for a failed job the number of its
non-final passes that had ended before it failed, so a failed
single-pass job reports 0 as section 6.2 states. The counts, ``kappa``,
``gamma`` and ``sinr_log2`` come from the stats record of the final pass, with
``singular_count``, ``residual_count`` and ``fallback_count`` summed over all
its passes and saturated at 65,535. ``delta`` holds, per layer,
rnd(m, -(e + 1)) limited to 65,535 of the Delta record (m, e) with which the
final pass was equalized, which is 65,535 for a job whose final pass is pass 0,
because the first pass uses Delta_p = 1. This is fix(Delta_p, 16) of the zm_dfe
specification, section 3, with the limit 65,535 in place of 32,767. Layers at
or above the job's layer count hold zero. A failed job reports the Delta of the
last pass for which it sent a ``fb_weight_job`` record, or the first-pass value
of section 6.2 when it sent none. Its counts and figures are those of the stats
records that had arrived before its record was written, so a job aborted during
a re-inversion whose record leaves before that pass's ``fb_weight_stats``
(section 8.3) reports the figures of the pass before with the Delta of the
aborted pass. A job with a zero ``symbol_mask`` takes pass 0
as its final pass (section 8.1), so its record carries the figures of its
first-pass ``weight_stats`` and the Delta field 65,535 on each of its layers,
as a single-pass job with the same descriptor does.

8.8 Abort, flush and reset
--------------------------

An abort acts on a job in a feedback pass as section 8.5 states. A flush aborts
every job. The spill writes that zm_dma_regs answers with an error during the
flush change nothing, because the jobs have already failed, and the reload
reads made during the flush are answered with zero beats and ``error`` set,
which are sent on to zm_dfe or dropped as section 8.3 states. A spill record whose request was sent before
the flush is sent to its last beat, which zm_dma_regs accepts and drops, so no
beat of it is left to be taken as data of a later request. The later beats of
zm_gram belong to aborted jobs and are taken and dropped. Reset empties the feedback queue, the Delta table and
the spill-set ownership, and the next entry takes set 0.

9. Verification
===============

The testbench ``dv/tb/sched`` drives the unit with task models of its
partners: a descriptor source, table memories behind ``noise_req`` and
``chan_req``, zm_gram and zm_dfe responders, an mf responder, slot starts and
symbols from a zm_ingest model that waits for region releases, and a
demapper model that turns every final command into its blocks. For the
feedback passes a zm_dfe model answers ``fb_weight_job`` with
``fb_weight_stats`` and every command with its done record, every non-final
command with a ``soft_done`` of its lane after a random delay, and a Delta
record per layer of every non-final command, erasures included, and it
answers a ``fb_weight_job`` record of pass 1 only after all the job's reloaded granules have arrived. The zm_gram
model sends the NG beats of every granule with random entries on
``gram_spill``. A spill memory takes the writes and reads with random
readiness and latency, checks every written record against the record
packed from the beats sent as the Interface Specification, section 9.7, lays
it out, checks that the reads of a job follow its pass-1 record in ascending
granule unit in the set it was written to, and returns the stored beats. A
response or a read beat with an error can be injected on the first granule of
one job. Every reloaded beat is compared with the Gram beat sent. The model checks that a command with data of a
feedback pass follows the job's figures of the pass and the soft rows of its
symbol in the previous pass, that a feedback record follows the done records
of the previous pass and that every command and mf request reads a region
written with its own slot. The pace of ``fb_done`` can be lowered so that the
feedback passes of one slot last over the arrival of later slots. The
Delta values, the layer scales and the completion fields expected from them
are written by ``dv/tb/sched/sched_scales.py`` with the rsqrt, fmul and fix
functions of the bit-true model. Expected records and block counts are written
from the Interface Specification. The bound checker asserts that a region is
never released twice without a ``symbol_done`` between, never while a reader
is outstanding and never before the last pass of its entry has passed its
symbol, that a buffer is never owned by two entries, that each job gets at
most one record, that every Delta record is owed by a job that has not sent
its record, that every ``fb_weight_job`` is answered by one
``fb_weight_stats`` before the job's next record, that every ``soft_done``
has a command and names a job that still holds its index in the entry that
pushed the command, that every ``symbol_done`` names the owner or heir of its
region or an unclaimed region, that no entry counts more first-pass commands
than the command queue, the command register and the soft-row queue hold
(8 + 1 + 16 = 25), and that the stream sources hold their payload.

``zm_sched_regions_checker`` models zm_ingest as a credit per region and keeps
its own reader count per region. It asserts that zm_ingest holds no region
while the region has a reader or an entry is inside it, that a region is
released only once after each ``symbol_done``, that a ready region was written
by the entry's own slot, and that an entry binds only while it holds no region.
``zm_sched_llr_checker`` asserts that every beat leaves ``llr_out`` in order
and unchanged but for its error flag, that each block is counted once to the
job its tag named on entry, and that the error flag is set only on erasures
and is the same on every beat of a block. The same properties are proven
without bound on small sizes, as the Verification Plan, section 9, states.

The tests are listed in ``dv/tb/sched/tests.list`` and are run with
``python3 dv/scripts/run_tests.py -k sched_``. They use the small build except
the nine whose names begin with ``sched_large_``, which run in the large build.
All sixty-six pass with the default seed on this version. The first forty-one also passed with seeds
3 and 17 before the tag map was moved to intake, and no other seed has been
run since. ``sched_heir_arrival`` and ``sched_late_figures`` fail on the
previous version of the unit, whose region owners took any ``symbol_done``
and whose table reader did not wait for late figures. ``sched_late_delta``
fails on the version before the owed Delta records were counted, where a job
with the reused tag took a held record of the aborted job.

.. table:: Tests

   ========================  ==========================================================================
   Test                      Contents
   ========================  ==========================================================================
   sched_basic               Three slots, jobs with cleared symbols and with every layer, an
                             empty-slot descriptor, a slot with no job (dropped), table rows, Gram
                             request fields, command fields, records and block order checked
   sched_large_basic         As sched_basic in the large build
   sched_reject              Field status passed through, overlap, second last-in-slot (also for a
                             descriptor that arrives after its slot), an older slot, a duplicate tag
   sched_missing             A slot that never arrives before a newer one, a repeated slot number,
                             a job whose slot is skipped (erasures with ``error``, ``SLOT_MISSING``),
                             which stays queued through a dropped newer slot start and completes
                             when a newer slot is accepted
   sched_corrupt             A slot marked corrupt after five symbols, then a good slot
   sched_axi_error           A channel table with a read error (erasures with ``error``,
                             ``AXI_ERROR``) beside two good jobs
   sched_abort               Abort of one tag in mid-slot, the same abort again, abort of all
                             before two slots arrive (their slots are dropped)
   sched_abort_intake        96 queued jobs and two descriptors in the intake stages, abort of all,
                             all 98 complete ``ABORTED`` with their erasures without their slots,
                             and the four slots sent afterwards are dropped
   sched_abort_done          Abort of two jobs whose blocks have all left while the completion ring
                             is stopped, one record in the writer and one waiting (both keep
                             ``OK``), and of a queued job of the next slot
   sched_flush               Flush in mid-slot with queued jobs and an empty-slot descriptor, one
                             ``flush_done`` after every record, a job after the flush
   sched_flush_tables        Flush 136 to 399 cycles after the first channel read of a 100-PRB
                             job, ``flush_done`` with the unit idle and every table beat
                             delivered, no table read in the 3,000 cycles after it
   sched_abort_reads         Abort by tag 4 to 63 cycles after the first channel read of a
                             273-PRB job, granule 4 and then granule 12, no channel read once
                             the read on offer has been taken, rows cut on a granule with
                             ``last``, a job after them runs as usual
   sched_flush_reads         As above with a flush in place of the abort, ``flush_done`` with
                             the unit idle
   sched_reset_llr_first     ``rst_n`` falling between two edges while an LLR beat is offered,
                             ``llr_out.valid`` low at the first edge that samples the reset
   sched_queue_full          128 descriptors of four slots, ring intake stopped at 98, every
                             job completed once the slots arrive
   sched_job_count           A 33rd and 34th job of one slot rejected
   sched_out_of_order        Descriptors of slot 5 after those of slots 6 and 7, slot 5 dropped
                             while both buffers belong to the later slots, and its job recorded as
                             ``SLOT_MISSING`` before slot 6 starts
   sched_ooo_hang            Descriptors of slots 7, 5 and 6, slots sent as 5, 6 and 7. Slot 5
                             retires ahead of slot 7 and hands its buffer to slot 6, and all three
                             slots complete ``OK`` with no drop
   sched_tag_reuse           Tag 7 in slots 10 and 11. The second use is rejected as
                             ``REJ_DUPLICATE`` while the first job is queued and again while its
                             blocks leave, and is accepted and completes once the first record is out
   sched_address_carry       A channel table that crosses a carry out of the low 32 address bits
   sched_reset               Reset in mid-slot with commands in flight, every port quiet from the
                             second reset cycle, then two new slots with a reused tag
   sched_late_descriptor     Slot 20 starts with two jobs queued. A third descriptor during the slot
                             and a fourth after its records are rejected as ``REJ_SLOT_DONE``
   sched_late_while_binding  A descriptor of slot 6 arrives while the start of slot 6 waits for a
                             buffer held by slot 5, and is rejected once the slot is accepted
   sched_corrupt_number      A job-less first slot start 64 ahead of the queued slots is dropped and
                             no job fails. A corrupted number in place of slot 41 loses slot 41
                             only (``SLOT_MISSING`` once slot 42 is accepted), and slots 40, 42
                             and 50 run ``OK``
   sched_abort_binding       ``ABORT_ALL`` with the answer of slot 60 and with the start of slot 62
                             (both taken, jobs ``ABORTED``), and slot 61, whose only job was
                             aborted before its start, dropped
   sched_idle_intake         One rejected descriptor, then one job, each alone in the intake
                             stages. ``sched_idle`` stays low from the cycle after a descriptor is
                             taken until its record has been written
   sched_stream_gap          Four queued slots skipped by the stream. The first job-less start
                             retires nothing, the second consecutive one retires the four slots
                             as ``SLOT_MISSING`` with erasures, and the waiting descriptor of slot
                             40 and a later one of slot 41 then run ``OK``
   sched_idle_stream         Slot 254 runs and slots 255 and 0 pass with no job. Late descriptors
                             of slots 255 and 0 are rejected as ``REJ_SLOT_DONE``, and an early
                             one of slot 1 runs ``OK``
   sched_record_order        A job record read while the completion ring is stopped, then a
                             rejection. The rejection record is written first
   sched_refused_offer       A job record offered to a completion path that refuses it is held
                             with its payload and written ahead of a later rejection
   sched_two_pass            One two-pass slot with jobs of one, two and all layers, a cleared
                             symbol and a job that ends on symbol 9. Final pass, ``final_pass``,
                             feedback records, layer scales, summed counts and Delta fields checked
   sched_multi_pass          Three- and four-pass jobs in one slot, then a four-pass slot
   sched_mixed_passes        One-, two- and four-pass jobs and a single-pass slot and an
                             empty slot behind them
   sched_queue_two_pass      Three slots of 32 two-pass jobs, 96 queued jobs (review row R18)
   sched_large_two_pass      As sched_two_pass in the large build
   sched_soft_order          A three-pass job on symbol 13 only beside a two-pass slot, with soft
                             rows returned up to 400 cycles late (review row R34)
   sched_soft_backlog        Two three-pass jobs on every symbol whose pass-1 soft rows are held
                             until more are owed than the sequencer may have outstanding
   sched_abort_first_pass    A two-pass job aborted at symbol 6 of its first pass: no further
                             command in that pass and 14 erasures in pass 1 (review row R38)
   sched_abort_bound         A two-pass job aborted after its slot start is accepted and
                             before its first symbol. No first-pass command, 14 erasures
                             counted to it in pass 1
   sched_abort_feedback      Abort of a three-pass job once its pass-1 record is sent (it takes no
                             record in pass 2 and sends 14 erasures there), of a two-pass job after
                             four feedback commands and of a queued two-pass job (review row R37,
                             without the reload)
   sched_abort_all_feedback  ``ABORT_ALL`` with one slot in its second pass and the next queued or
                             in its first, then a two-pass slot
   sched_flush_feedback      Flush in a feedback pass, ``flush_done`` after every record, then a
                             two-pass slot
   sched_reset_feedback      Reset in a feedback pass, then two-pass and three-pass slots with a
                             reused tag
   sched_spill_reload        Two- and three-pass jobs beside a single-pass job. Every spill record
                             is checked against the Gram beats sent, only the multi-pass jobs are
                             written, the first entry uses set 0 and every reloaded beat equals
                             the beat sent
   sched_spill_wrap          Four two-pass slots back to back take sets 0, 1, 2 and 0, and every
                             job is reloaded from its own set
   sched_spill_write_error   A write response with the error flag fails its job with
                             ``AXI_ERROR``, which then takes no reload
   sched_spill_read_error    A reload beat with ``error`` fails its three-pass job with
                             ``AXI_ERROR``, and every granule of it is still sent on ``fb_gram``
   sched_handover_overlap    Slot 90 with two two-pass jobs in slow feedback passes, a single-pass
                             slot 91 and slot 92 with two- and one-pass jobs. Slot 92 has its
                             Gram request sent, its start answered into buffer 0 and its first
                             command sent before the last feedback command of slot 90, and every
                             command reads its own slot's samples (review row R23)
   sched_spill_set_wait      Five two-pass slots back to back with slow feedback passes take spill
                             sets 0, 1, 2, 0 and 1. The table reader holds slot 98 for set 0, and
                             its Gram request follows the pass-1 commands of slot 95 on symbol 9
                             (review rows R35 and R36)
   sched_handover_wait       Slot 102 is answered into buffer 0 before the last feedback command
                             of slot 100, and its first symbol waits for slot 100 to release
                             region (0, 0). Slot 102 turns corrupt after three symbols while
                             slot 100 still runs, which fails slot 102's job only. Slots 103 and
                             104 then run ``OK``, slot 104 in buffer 0 over regions that slot 102
                             never wrote (review row R39)
   sched_heir_arrival        Slot 131 turns corrupt inside symbol 0 after its first pass has begun,
                             so it holds every region of buffer 1 unwritten until its erasure pass,
                             which waits behind the slow feedback pass of slot 130. Slot 133 takes
                             buffer 1 as heir, writes symbol 0 before that pass and runs ``OK``
   sched_late_figures        Tag 71 aborted once its pass-1 record is sent, its figures held 3,000
                             cycles, so its record leaves first. A job of slot 142 with tag 71 in
                             the same buffer is read only after those figures and runs ``OK``
   sched_first_pass_backlog  Soft rows of the first pass held back. The first-pass command count of
                             the entry peaks at 24 against the asserted bound of 25
   sched_far_slot_ahead      Jobs without ``last_in_slot`` of slots 165, 161 and 162, posted in
                             that order. Slot 161 runs in buffer 1 and hands it to slot 162, slot
                             165 runs in buffer 0, and no slot is dropped
   sched_mask_zero_passes    Jobs with ``symbol_mask`` 0 and two, three and four passes beside a
                             one-pass and a two-pass job with data, then three slots. The mask-0
                             jobs end ``OK`` with ``passes_done`` = ``passes``, the figures of the
                             ``weight_stats`` beat sent for them, ``delta`` 65,535 on their layers
                             and no feedback record
   sched_abort_index_reuse   A three-pass job aborted in its first pass while the soft rows of its
                             first-pass commands are held back past its record. A job with its tag
                             enters the queue before they return, and they are counted to the
                             aborted job's entry
   sched_bind_lost_entry     Slot 69 runs with the completion ring stopped, so its record holds the
                             record writer. The only job of slot 70 is aborted and its LOST entry
                             cannot retire. Two later jobs of slot 70, one on the PRBs of the
                             aborted job, are bound to the slot and run ``OK`` with no drop
   sched_bind_entry_room     Queued slots 30 to 33, which the stream skips, hold every slot entry,
                             and two descriptors of slot 34 wait in the intake stages. The start of
                             slot 34 waits for them, slots 30 to 33 end ``SLOT_MISSING`` and slot
                             34 runs ``OK`` with no drop
   sched_bind_room_newer     Queued slots 35 to 38 hold every slot entry ahead of a descriptor of
                             slot 34. The start of slot 34 is dropped, the descriptor is rejected
                             as ``REJ_SLOT_DONE`` within 1,000 cycles, and slots 35 to 38 run ``OK``
   sched_lost_first          Slot 48 is cut after two symbols, which keeps the sequencer busy when
                             slot 50 starts. A job of slot 49, posted behind slot 50, ends
                             ``SLOT_MISSING`` within 3,000 cycles, while the first symbol of slot 50
                             is held back for 20,000 cycles
   sched_large_lost_entry    As sched_bind_lost_entry in the large build
   sched_large_entry_room    As sched_bind_entry_room in the large build
   sched_large_lost_first    As sched_lost_first in the large build
   sched_late_delta          A two-pass job aborted once its 14 first-pass commands are sent, while
                             their Delta records are held for 4,000 cycles. Its pass-1 erasures
                             leave first, its record follows the held records, and a later job
                             with its tag takes none of them and runs ``OK``
   sched_large_late_delta    As sched_late_delta in the large build
   sched_spill_far_slot      Two-pass jobs of slot 205 posted ahead of two-pass slots 201 to 203,
                             slots sent in number order. Slot 205 takes set 0 and buffer 0, slot
                             203 takes another set, and every job runs ``OK`` with no drop
   sched_overlap_aborted     A job on the PRBs of an aborted job of a queued slot is accepted, one
                             on the PRBs of a live job is rejected as ``REJ_OVERLAP``, and a job
                             on the PRBs of a job aborted in the intake, checked against it one
                             cycle after it entered the queue, is accepted
   sched_large_spill_far     As sched_spill_far_slot in the large build
   sched_large_overlap       As sched_overlap_aborted in the large build
   sched_abort_paused        The stream of slot 90 stops for 40,000 cycles inside symbol 5. Both jobs
                             of queued slot 91 are aborted 1,000 cycles into the pause and their
                             records leave before it ends, the record of slot 90 follows the pause, and
                             slot 91 is then dropped
   sched_last_aborted        A ``last_in_slot`` job of a queued slot that is aborted, fails its table
                             read or is aborted in the intake no longer closes the slot, so a later job
                             is accepted, and a further one is rejected as ``REJ_LAST`` behind a live
                             last job. A slot of 32 jobs, one of them aborted, rejects one more as
                             ``REJ_JOB_COUNT``
   sched_large_abort_paused  As sched_abort_paused in the large build
   sched_large_last_aborted  As sched_last_aborted in the large build
   ========================  ==========================================================================

Verilator ``-Wall`` and slang report no warning for the whole design in both
builds (``make lint``), which includes ``rtl/sched`` through ``zm_top``.

10. Limits of this version
==========================

The following is not built or not verified. The buffer hand-over with region
owners (section 8.6) is verified against the task models of the unit
testbench and in the top-level cases that the README names, and the
top-level runs that the design review gives for rows R23, R35, R36 and R39
have not all been made. The matching of a ``symbol_done`` to its writer
(section 8.6) is verified in the unit testbench for a heir that writes a
region its owner never wrote. An arrival in the same cycle as the owner gives
the region up and the late ``symbol_done`` of a flushed slot are handled by
the same match and watched by the checker, but no test places them. The spill and
reload are verified against the task models of the unit testbench only, and
not with zm_dma_regs and zm_dfe. A spill write error or reload read error
during a flush and a reset with spill writes or reloads in flight are not
covered by a test. The record register of the reload is filled and emptied in
turn, so a granule takes 9 + NG cycles at least, and the spill record
register holds NE entries as flops in both directions.
The unit has not been synthesized, so its timing at 491.52 MHz is not known.
The wide per-job searches (done and free job, weights ready, Delta records
ready, Delta records owed, further passes per entry and the tag hold of the table reader) are single-level priority encoders and OR
reductions over 96 flops that may need a pipeline stage.
