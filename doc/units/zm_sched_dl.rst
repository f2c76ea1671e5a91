=====================================================
zm_sched_dl: downlink job control
=====================================================

1. Design
=========

zm_sched_dl is the downlink half of the scheduler. It takes the downlink
descriptors that zm_dma_regs has fetched and checked field by field, applies
the checks that need the queue, and hands the accepted jobs to zm_dlw in slot
order. It follows every job through zm_dlw and zm_prec and writes one
completion record per descriptor. It also passes aborts on to zm_dlw and
zm_prec, answers zm_prec's question whether a slot still has weights to come,
and takes part in the flush.

The unit holds a job table of 64 entries, two slots of 32 jobs, which is what
the two weight buffers of zm_prec can hold. An entry is taken when a
descriptor is accepted and freed once its record has been written and no
report of zm_dlw or zm_prec has to be matched to it in the table (section 9).
The descriptor itself waits in a queue of 32 jobs (``zm_fifo`` in RAM) until
zm_dlw takes it. The newest job waits in a holding register in front of the
queue until it is known whether it is the last job of its slot (section 4).

The weight-buffer credit of the Interface Specification, section 11.3, is kept
by zm_dlw, which starts the work of a slot only while ``free_buffers`` of
zm_prec is not zero (zm_dlw specification, section 6.2). zm_sched_dl does not
duplicate it.

``zm_sched_dl_merge`` joins the records of zm_sched and zm_sched_dl on the
one record port of zm_dma_regs (section 8.3). ``zm_sched_dl_match`` finds the
table entry of each done record, event and job record taken by zm_prec
(section 8.1), and ``zm_sched_dl_owed`` keeps the reports owed by retired
jobs (section 9).

2. Ports
========

The ports of zm_sched_dl are listed below. Streams are ``zm_stream_if``.

====================  =========  ===========================  ===============================================
Port                  Direction  Type                         Use
====================  =========  ===========================  ===============================================
``clk``               input      ``logic``                    Clock
``rst_n``             input      ``logic``                    Synchronous active-low reset
``dl_desc``           sink       ``zm_dma_pkg::desc_item_t``  Downlink descriptors with their field status
``job_out``           source     ``zm_dlw_pkg::dlw_job_t``    Job records to ``job_in`` of zm_dlw
``dlw_done``          sink       ``zm_dlw_pkg::dlw_done_t``   Done records of zm_dlw
``prec_event``        sink       ``zm_prec_pkg::prec_event_t``  Completion events of zm_prec
``dlw_slot_open``     input      ``logic``                    ``slot_open`` of zm_dlw
``weight_job_taken``  input      ``logic``                    zm_prec takes a job record on ``weight_in``
``weight_job_tag``    input      8 bits                       Tag of that job record
``head_start``        input      ``logic``                    The head of ``s_axis_dl`` is a slot start
``query_slot``        input      8 bits                       ``query_slot`` of zm_prec
``query_queued``      output     ``logic``                    ``query_queued`` of zm_prec
``slot_seen``         input      ``logic``                    ``slot_seen`` of zm_prec
``cpl``               source     ``cpl_rec_t``                Downlink completion records
``cpl_room``          input      ``logic``                    The completion ring can take a record
``abort_all``         input      ``logic``                    ``CTRL.ABORT_ALL`` pulse
``abort_tag_valid``   input      ``logic``                    ``CTRL.ABORT_TAG`` pulse
``abort_tag``         input      8 bits                       Tag of that abort
``abort_out_valid``   output     ``logic``                    Abort to zm_dlw and zm_prec
``abort_out_tag``     output     8 bits                       Tag of that abort
``flush_req``         input      ``logic``                    Flush in progress, also to zm_dlw and zm_prec
``ul_flush_done``     input      ``logic``                    ``flush_done`` pulse of zm_sched
``flush_done``        output     ``logic``                    ``flush_done`` pulse to zm_dma_regs
``dl_idle``           output     ``logic``                    No downlink work can end without new input
``ev_dl_job_done``    output     ``logic``                    One pulse per record written
====================  =========  ===========================  ===============================================

At the top level ``weight_job_taken`` is a handshake on zm_prec's
``weight_in`` with ``kind`` WEIGHT_JOB outside a flush, because zm_prec drops
the weight beats that it takes during a flush, and ``head_start`` is
``s_axis_dl_tvalid`` with the ``slot_start`` bit of ``s_axis_dl_tuser``.
``STATUS.IDLE`` is ``dl_idle`` and the idle output of zm_sched together
(Interface Specification, section 10.4). ``dlw_slot_open`` tells whether the
job that zm_dlw took last lacked ``last_in_slot`` since the last flush
(zm_dlw specification, section 2.1). The unit keeps no copy of it.

3. Queue and validation
=======================

3.1 Checks
----------

One descriptor is validated at a time, in two register stages, so the second
stage always sees every job accepted before it. zm_dma_regs has already
checked the fields (``REJ_TYPE``, ``REJ_PRB``, ``REJ_LAYERS``,
``REJ_FACTORS``, zm_dma_regs specification, section 4), and a descriptor that
failed there keeps that status. The checks below follow in the order given,
and the first one that fails gives the status.

A job is live from its acceptance until its completion record is handed to
the record port. The tail slot is the slot of the newest accepted job, from its
acceptance until a slot start of that number or a newer one is decided or a
flush begins. No slot is the tail slot during a flush. The
newest started slot is the newest number of all slot starts that zm_prec has
decided.

=====================  ====================================================================
Status                 The descriptor is rejected when
=====================  ====================================================================
``REJ_DUPLICATE``      a live downlink job, or the record being offered, has the same tag
``REJ_OVERLAP``        its PRB range overlaps that of a live job of the same slot number
``REJ_LAST``           its slot is the tail slot and the tail slot is closed (section 4)
``REJ_JOB_COUNT``      its slot is the tail slot and the tail slot has 32 jobs
``REJ_SLOT_DONE``      its slot number is not newer than the newest started slot, or it is
                       older than the tail slot
=====================  ====================================================================

Slot numbers are compared as in the zm_prec specification, section 5.2. s is
older than n when (n - s) mod 256 lies in 1 to 127, and n is then newer than s.
The tags of downlink jobs are checked against downlink jobs only. A host that
gives an uplink and a downlink job the same tag has both aborted by one
``CTRL.ABORT_TAG``.

A decision waits while a slot start at the head closes the tail slot and in
the cycle in which a decided slot start moves the newest started slot, so a
descriptor never races the slot start of its own slot.

3.2 Acceptance
--------------

An accepted descriptor takes the lowest free entry of the table, and its job
goes into the holding register. It is accepted only when an entry is free and
the holding register is empty or can pass its job into the queue in the same
cycle. Otherwise ``dl_desc`` is not ready, and the ring is not read further.
A rejected descriptor is held until its record is loaded into the record
register (section 8).

4. Slots and the job records
============================

The last job of a slot is the one that closes it. The tail slot closes in the
first of the following cases.

* The accepted descriptor has ``last_in_slot`` set.
* A descriptor of another slot is accepted.
* ``head_start`` is high and ``query_slot`` is the tail slot or a newer slot.

The job in the holding register is pushed into the queue when its slot closes
or when the next job is accepted, with ``last_in_slot`` set when its slot has
closed. An aborted job waits in the same way, because zm_prec must learn of it
when its slot has other jobs (section 9). Only in a flush is it pushed at
once, to be dropped at the queue head. The queue therefore holds the jobs in
acceptance order, which is slot order, with the flag on exactly the last job
of each slot, as zm_dlw requires (zm_dlw specification, section 2.2).

The job record copies ``tag``, ``slot_num``, ``inv_mode``,
``neumann_factors``, ``prb_start``, ``prb_count``, ``num_layers``,
``chan_exp``, ``layer_power`` and ``chan_addr`` from the descriptor.
``alpha`` is ``alpha_mant`` with exponent ``alpha_exp``. ``aborted`` is set
when the job was aborted before it was first offered to zm_dlw (section 9),
and it does not change while the record is offered.

5. Weight buffers
=================

zm_dlw reserves its stores and issues the channel read of a slot's first PRB
only while zm_prec has a FREE weight buffer, and its requests to zm_gram and
zm_inv follow from those reads. A downlink job therefore requests the shared
units only while it holds a free weight buffer, which is review row R9. A slot
whose weights are all taken by zm_prec holds its buffer until zm_prec releases
it.

6. Channel reads and AXI errors
===============================

The channel table of each PRB is read by zm_dlw on the downlink channel port
of zm_dma_regs (zm_dlw specification, section 2.3). A read that received
SLVERR or DECERR sets ``error`` on its beats, and zm_dlw reports it in the
job's done record. zm_sched_dl then marks the job as ``AXI_ERROR``, which is
its final status unless it was aborted before. No abort is sent for it.

The failure reaches zm_prec with the weights instead. zm_dlw sets ``aborted``
on the last weight row of the failed job (zm_dlw specification, section 2.6),
zm_prec fails the job's slot when it takes that row, and its buffer becomes
READY only after the last row of the slot. zm_prec accepts a slot start only
for a READY buffer, so every job of the slot has sent all its weight rows and
its failure before the first position is precoded, whatever the order in
which the slot start and the rows arrive. The symbols of the slot leave as
zeros with ``error`` set, the failed job's event carries ``AXI_ERROR`` and
the other jobs of the slot complete as ``INPUT_ERROR`` (or ``SLOT_MISSING``).

7. Slot starts and missing slots
================================

``query_queued`` is high while the table holds a job of ``query_slot`` or of
an older slot whose job record zm_prec has not yet taken and that has not
been dropped at the queue head. An aborted job therefore counts until it is
sent or dropped, because it may still fail its slot. zm_prec then keeps a
slot start at its head waiting (zm_prec specification, section 5.2). The jobs of older
slots therefore reach their weight buffers first and are released by zm_prec
as ``SLOT_MISSING``, and then the weights of the new slot are used, which is
the rule of the Interface Specification, section 6, and review row R17. A
slot start that finds neither a held buffer nor such a job is discarded by
zm_prec and counted as a downlink error.

Every ``slot_seen`` with a ``query_slot`` newer than the newest started slot
moves the newest started slot, and from then on a descriptor of that slot or
an older one is rejected with ``REJ_SLOT_DONE``.

8. Completion records
=====================

8.1 Ending a job
----------------

A job ends when both its zm_dlw done record and its zm_prec event have
arrived, or at once when it is aborted. Its status is the first one reached,
in the order below. A job whose job record zm_prec never took, which happens
only in a flush, is owed no event once its done record has arrived.

================  ===============================================================
Status            Reached when
================  ===============================================================
``ABORTED``       An abort names the job, or ``ABORT_ALL`` or a flush begins, before
                  the job has ended or reached ``AXI_ERROR``
``AXI_ERROR``     Its done record carries ``error``
event status      The zm_prec event arrives (``OK``, ``SLOT_MISSING``,
                  ``INPUT_ERROR``, ``AXI_ERROR`` or ``ABORTED``)
================  ===============================================================

Done records and events are matched with the job by tag. A job whose record
was written on an abort still owes its done record and event, and these are
matched to it ahead of any later job with the same tag, because zm_dlw and
zm_prec report in the order in which they took the jobs and the tag is taken
again only after the record. Section 9 gives where such a job waits.

8.2 Record
----------

The record follows the Interface Specification, section 9.5, with the fields
below. Every other field is zero.

====================  ===================================================================
Field                 Value
====================  ===================================================================
``desc_type``         0x91
``tag``               Tag of the descriptor
``slot_num``          Slot number of the descriptor
``status``            Section 8.1, or the rejection status of section 3.1
``singular_count``    ``singular_count`` of the done record, zero without one
``residual_count``    ``residual_count`` of the done record, zero without one
``fallback_count``    ``fallback_count`` of the done record, zero without one
``passes_done``       Zero
====================  ===================================================================

A pending rejection is loaded into the record register first, and otherwise
the ended job in the lowest table entry. A record is loaded only while
``cpl_room`` is high, and it stays offered on ``cpl`` until it is taken.
``ev_dl_job_done`` pulses one cycle after each record is taken, and
``CNT_DL_JOBS`` counts these pulses.

8.3 Record merge
----------------

``zm_sched_dl_merge`` passes one of its two sinks, ``ul_cpl`` from zm_sched
and ``dl_cpl`` from zm_sched_dl, to its source. A record that has been
offered keeps the port until it is taken. When both sinks offer a record
together, the one that did not have the last record goes first. The order
among uplink records is the one zm_sched gives, which keeps a pending uplink
rejection ahead of pending uplink job records.

9. Abort and flush
==================

``CTRL.ABORT_TAG`` reaches zm_dlw and zm_prec through ``abort_out``
unchanged. ``ABORT_ALL`` and a flush abort jobs by tag through the same
port. Every job that owes such an abort and has been taken by zm_dlw
gets one, lowest entry first, one per cycle in cycles without a register
abort.

An aborted job that has not been offered to zm_dlw is sent at the queue head
with ``aborted`` set, and no abort by tag is owed for it. zm_dlw then does no
channel read, Gram or inverter work for the job and passes only its job record
to zm_prec, which fails the slot and closes it when the record carries
``last_in_slot`` (zm_dlw specification, section 6.5). The slot's symbols
therefore leave as zeros with ``error`` set, and the slot's weight buffer
never stays in LOADING to take the jobs of the next slot. The job is dropped
at the queue head instead, without being sent, when a flush is in progress or
when it carries ``last_in_slot`` and ``dlw_slot_open`` is low, so that it is
the only job of its slot to reach the queue head.

A job that is being offered when it is aborted is sent unchanged, because a
stream does not withdraw an offer, and is aborted by tag once it is in zm_dlw,
where its weights are still computed. A job in zm_dlw or zm_prec runs to the
end of its slot there as the zm_dlw and zm_prec specifications describe, and
its slot leaves as zeros with ``error`` set.

A descriptor taken from the ring while an abort or a flush is in progress,
or held in validation when one arrives, is aborted unless validation rejects
it. Its record is written at once.

A flush aborts every job, and ``flush_req`` also reaches zm_dlw and zm_prec,
which end their work on the flushed jobs without the channel reads that the
flush holds back (zm_dlw specification, section 6.6, and zm_prec
specification, section 5.4). The unit's ``flush_done`` pulses once every job
has been handed to the record port, every entry has been freed, no retired
job owes a report and zm_sched's ``flush_done`` pulse has come. ``dl_idle`` is
therefore high when ``flush_done`` pulses.

An entry is freed when its record has been handed on and one of the
following holds.

* The job was dropped before zm_dlw.
* Its done record has arrived and, when zm_prec took its job record, its
  event too.
* zm_prec has taken its job record. The job is then retired.

A retired job is counted against its tag, in one count of owed done records
and one of owed events per tag, until both reports have arrived. A done record
or event whose tag has a count above zero lowers the count and is not matched
in the table. One job is retired per cycle, chosen a cycle ahead, lowest entry
first, and not before its owed abort has been sent. A count holds at most
three jobs, and a job whose count is full stays in the table until the count
falls. An aborted job in a weight buffer is therefore held only by the counts,
until zm_prec releases the buffer when its slot has been sent or a newer slot
has started, and the table takes new descriptors meanwhile.

``dl_idle`` follows the rule of the Interface Specification, section 10.4. It
is high while no flush is in progress, no descriptor or record is in the
unit, no retired job owes a done record, and every entry is free or belongs to
a job whose record has been written and that is in one of these states:

* in the holding register, waiting for its slot to close (not yet closed and
  not pushed by a flush),
* taken by zm_dlw and by zm_prec with its done record arrived, waiting only
  for the event that the release of its weight buffer brings.

10. Reset
=========

During reset ``dl_desc``, ``dlw_done`` and ``prec_event`` are not ready and
no record is offered. Every entry, the holding register, the queue and the
slot state are cleared, so the first descriptor after reset is checked only
against the slot starts that follow.

11. Checkers
============

``zm_sched_dl_checker`` is bound to every ``zm_sched_dl``. The stream rules of
its ports are checked by ``zm_stream_checker`` and those of its queue by
``zm_fifo_checker``. The properties are listed below.

========================  ==================================================================
Property                  Rule
========================  ==================================================================
``a_done_owner``          Every done record finds a retired job or a job taken by zm_dlw with
                          its tag
``a_event_owner``         Every event finds a retired job or a job whose record zm_prec took
                          with its tag
``a_load_owner``          Every job record taken by zm_prec finds a job taken by zm_dlw
``a_accept_room``         A job is accepted only with a free entry and room in the queue
``a_slot_jobs``           The tail slot never has more than 32 jobs
``a_retire_room``         Retired only when zm_prec took the job and its counts have room
``a_flush_owed``          ``flush_done`` pulses only when no retired job owes a report
``a_loaded_after_sent``   A job is taken by zm_prec only after zm_dlw took it
``a_result_after_sent``   A done record or event comes only after zm_dlw took the job
``a_event_after_load``    An event comes only after zm_prec took the job record
``a_free_recorded``       A new entry starts without a record written
``a_record_room``         A record is loaded only while the ring has room
``a_record_held``         An offered record stays offered until it is taken
``a_job_held``            An offered job record stays offered until zm_dlw takes it
``a_aborted_held``        The ``aborted`` flag of an offered job record does not change
========================  ==================================================================

12. Verification
================

12.1 Testbench
--------------

``dv/tb/sched/tb_sched_dl.sv`` drives zm_sched_dl alone. A model of zm_dlw
takes the job records, optionally stalling, reports each one as taken by
zm_prec and returns a done record with counts derived from the tag and with
``error`` for chosen tags. A model of zm_prec starts a slot by holding
``head_start`` until ``query_queued`` falls, pulses ``slot_seen`` and sends
events, ``SLOT_MISSING`` for loaded jobs of older slots, ``ABORTED`` for jobs
whose tag was aborted, ``AXI_ERROR`` for a job whose done record carried
``error`` and ``OK`` otherwise. In a flush the model drops the job records
that are still to be loaded and sends the done records of the jobs it holds
without events for them. The completion port is stalled
one cycle in three. The expected records and job flags are written in the
test from this specification. The testbench has a watchdog.

12.2 Tests
----------

The tests are in ``dv/tb/sched/tests.list`` and run with
``python3 dv/scripts/run_tests.py -k '^sched_dl_'``.

======================  =========================================================================
Test                    Content
======================  =========================================================================
sched_dl_basic          Two jobs of one slot with ``last_in_slot`` on the second, a third job of
                        the next slot closed only by its slot start, counts copied to the records
sched_dl_reject         A field status passed on, ``REJ_DUPLICATE``, ``REJ_OVERLAP``,
                        ``REJ_LAST``, ``REJ_SLOT_DONE`` for an older slot and for a started slot,
                        32 jobs of one slot and ``REJ_JOB_COUNT`` for the 33rd
sched_dl_abort          Abort of a queued job behind an offered one (record at once, sent with
                        ``aborted`` set, its slot ends ``INPUT_ERROR``), then ``ABORT_ALL`` with
                        a job in the weight unit (record at once, abort passed on by tag, no
                        second record when its event comes)
sched_dl_axi            A done record with ``error``, no abort passed on, ``AXI_ERROR`` kept
                        against the event
sched_dl_missing        Jobs of slots 20 and 21 and a slot start of 21 while the weight unit
                        stalls: the start waits for slot 20 to load, which ends ``SLOT_MISSING``,
                        and a later descriptor of slot 20 is rejected
sched_dl_flush          Flush with an offered job and a queued one: both recorded ``ABORTED``,
                        the offered job sent and aborted, the queued one dropped, no
                        ``flush_done`` while the sent job owes its done record, then
                        ``flush_done`` with ``dl_idle`` high
sched_dl_flush_held     Flush with one job loaded into the weight unit and one taken by it but
                        never loaded: ``flush_done`` only after both done records and the
                        loaded job's event, ``dl_idle`` high at ``flush_done``
sched_dl_held_abort     A job without ``last_in_slot`` in the holding register aborted by tag
                        (record, ``dl_idle`` high, dropped when a job of the next slot closes
                        its slot), a second one caught by a flush (``flush_done``, ``dl_idle``
                        high, not sent), then a slot that runs
sched_dl_abort_loaded   64 jobs of slots 40 and 41 loaded and aborted with ``ABORT_ALL``: 64
                        records, the job in validation recorded ``ABORTED`` and sent with
                        ``aborted`` set ahead of the other three jobs of slot 42, which are
                        taken and sent before any event arrives, then slot 42 started, its
                        jobs ``INPUT_ERROR`` and ``dl_idle`` high
sched_dl_abort_last     The last job of a slot aborted in the queue after the first job has
                        gone: it is sent with ``last_in_slot`` and ``aborted`` ahead of the next
                        slot's job, the first job ends ``INPUT_ERROR``
sched_dl_abort_held_    The newest job of a slot, behind one that has gone, aborted in the
last                    holding register: it stays there until a job of the next slot closes
                        its slot, and is then sent with ``last_in_slot`` and ``aborted``
sched_dl_flush_tail     A flush of a closed slot, then a descriptor of the same slot accepted
                        and run
sched_dl_tag_owed       A retired job owing its done record and event, its tag given to a job
                        of the next slot: the late reports go to the counts, the new job ends
                        ``OK``
sched_dl_owed_full      Four aborted jobs with one tag loaded in turn: three fill the event
                        count, the fourth stays in the table until the first event arrives
sched_dl_abort_mid      The middle job of three aborted in the queue after the first has gone:
                        sent with ``aborted`` set and without ``last_in_slot``, the other two
                        jobs end ``INPUT_ERROR``
sched_dl_abort_first    The first job of a slot aborted in the holding register: it waits
                        there with ``dl_idle`` high and is sent with ``aborted`` set once a
                        second job of its slot is accepted. A lone aborted job of a later slot
                        is dropped when a job of another slot closes its slot
sched_dl_idle_held      Every job of a slot aborted, one in a weight buffer and one in the
                        holding register: ``dl_idle`` high until a job of the next slot
                        closes the slot, the held job then sent with ``aborted`` set
======================  =========================================================================

12.3 Coverage limits
--------------------

The tests drive the unit with models, so the connection to the real zm_dlw,
zm_prec and zm_dma_regs is exercised only by the top-level cases. No test
resets the unit mid-traffic or offers two records to the merge in one cycle.
The zm_prec model fails a slot with an aborted job only once it has loaded
that job, and it does not keep a slot start waiting for a loading buffer, so
an aborted job held until its slot start closes its slot is run only at the
top level. The model of zm_dlw keeps its own ``slot_open`` from the job
records it takes, so the connection to the real flag is exercised only by the
top-level cases.
