=====================================================
zm_dma_regs: registers, rings and AXI4 manager
=====================================================

1. Design
=========

zm_dma_regs is the engine's window on the system. It holds the APB register file and the
interrupt, fetches and validates job descriptors from the uplink and downlink rings, writes
completion records to the completion ring, and is the single AXI4 manager of the engine. The
scheduler and the table readers reach memory only through its read clients and its spill write
source. The register map and the ring rules seen by software are in section 10 of the Zlarin-MIMO
Interface Specification, and this document gives the internals.

The unit is built from the modules below, listed in compile order in ``rtl/dma_regs/dma_regs.f``.
The bound checkers are in ``rtl/dma_regs/dma_regs_checkers.f``.

.. table:: Modules

   ======================  ==================================================================
   Module                  Function
   ======================  ==================================================================
   zm_dma_pkg              Descriptor stream item, error report and ring view types
   zm_dma_split            Request to burst splitter (16 beats, 4 KB pages)
   zm_dma_desc_check       Field validation of one descriptor, combinational
   zm_dma_ring_fetch       Job ring fetch, validation and hand-off, one per ring
   zm_dma_rd_mgr           AR arbitration, 32-slot reorder buffer, per-client return
   zm_dma_wr_mgr           AW arbitration, W sequencing, B accounting for two sources
   zm_dma_cpl_ring         Completion record writer
   zm_dma_apb_regs         APB register file, interrupts, counters, error capture, flush
   zm_dma_regs             Unit top level
   ======================  ==================================================================

2. Interfaces
=============

2.1 Parameters and flat ports
-----------------------------

In zm_top, ``flush_done`` comes from zm_sched_dl, which pulses it once its own jobs and the
pulse of zm_sched are done, and ``cpl`` from ``zm_sched_dl_merge``, which joins the uplink and
downlink records (zm_sched_dl specification, sections 8.3 and 9). ``dl_desc`` goes to zm_sched_dl
and ``dl_chan_req`` and ``dl_chan_data`` to zm_dlw.

The parameters ``NUM_ANT`` and ``NUM_LAYER`` only reach ``VERSION`` and the layer check. The APB
ports (``apb_*``), the AXI4 manager ports (``m_axi_*``) and ``irq`` have the names and widths of
the ``zm_top`` ports and connect to them directly. The other flat ports go to the scheduler and the
input units and are listed below.

.. table:: Flat ports to the other units

   =====================  =====  ====  ==================================================================
   Port                   Width  Dir   Meaning
   =====================  =====  ====  ==================================================================
   ``enable``             1      out   ``CTRL.ENABLE``
   ``abort_all``          1      out   One-cycle abort of every job
   ``abort_tag_valid``    1      out   One-cycle abort of the job with tag ``abort_tag``
   ``abort_tag``          8      out   Tag of the abort, valid with ``abort_tag_valid``
   ``flush_req``          1      out   High from the ``CTRL.FLUSH`` write until the flush is complete
   ``flush_done``         1      in    One-cycle pulse from the scheduler once it has aborted every job,
                                       handed on every completion record of the flush and ended its
                                       table work
   ``sched_idle``         1      in    Scheduler holds no uplink or downlink job (``STATUS.IDLE``)
   ``cpl_room``           1      out   The completion ring takes a record offered on ``cpl`` in this
                                       cycle (section 5.2)
   ``spill_base``         64     out   ``SPILL_BASE``, bits 5:0 zero
   ``resid_bound``        16     out   ``RESID_BOUND``
   ``pivot_min``          16     out   ``PIVOT_MIN``
   ``dl_share``           4      out   ``DL_SHARE``
   ``ev_slot_drop``       1      in    Pulse per dropped slot (``SlotDrop``, ``CNT_DROP_SLOTS``)
   ``ev_input_err``       1      in    Pulse per uplink framing error (``InputErr``)
   ``ev_dl_err``          1      in    Pulse per downlink error (``DlErr``)
   ``ev_ul_job_done``     1      in    Pulse per completed uplink job (``CNT_UL_JOBS``)
   ``ev_dl_job_done``     1      in    Pulse per completed downlink job (``CNT_DL_JOBS``)
   ``ev_in_stall``        1      in    High in every uplink input stall cycle (``CNT_IN_STALL``)
   ``slot_cycles_valid``  1      in    Loads ``slot_cycles`` into ``CNT_SLOT_CYCLES``
   ``slot_cycles``        32     in    Length of the last completed slot
   =====================  =====  ====  ==================================================================

2.2 Streams
-----------

Every other port is a ``zm_stream_if`` modport, listed below. A source holds ``valid`` and the
payload until ``ready``. ``last`` is ignored on every sink.

.. table:: Stream ports

   ==================  =======  ================  =========================================================
   Port                Modport  Payload           Meaning
   ==================  =======  ================  =========================================================
   ``ul_desc``         source   ``desc_item_t``   Uplink descriptors with their status, ``last`` always 1
   ``dl_desc``         source   ``desc_item_t``   Downlink descriptors with their status, ``last`` always 1
   ``cpl``             sink     ``cpl_rec_t``     Completion records, one per transfer
   ``chan_req``        sink     ``rd_req_t``      Uplink channel table read requests
   ``chan_data``       source   ``rd_data_t``     Their data
   ``noise_req``       sink     ``rd_req_t``      Noise table read requests
   ``noise_data``      source   ``rd_data_t``     Their data
   ``spill_rd_req``    sink     ``rd_req_t``      Gram spill reload requests
   ``spill_rd_data``   source   ``rd_data_t``     Their data
   ``dl_chan_req``     sink     ``rd_req_t``      Downlink channel table read requests
   ``dl_chan_data``    source   ``rd_data_t``     Their data
   ``spill_wr_req``    sink     ``wr_req_t``      Gram spill write requests
   ``spill_wr_data``   sink     ``wr_data_t``     Their data beats, in request order
   ``spill_wr_rsp``    source   ``logic``         One response per spill request, payload 1 on error
   ==================  =======  ================  =========================================================

``desc_item_t`` (``zm_dma_pkg``) holds ``status`` (``status_e``) above ``desc`` (the 512-bit
descriptor, to be cast to ``ul_desc_t`` or ``dl_desc_t``). ``status`` is ``ST_OK`` or the first
failing ``ST_REJ_*`` code of section 4.

A read request names a 64-byte aligned address (bits 5:0 are ignored), a beat count of 1 to 255
(0 reads 256 beats) and a tag. The data stream returns exactly that many beats, each with the
request's tag, in the order of the client's requests, with ``last`` on the final beat of each
request. ``error`` is set on every beat of an AXI burst that received SLVERR or DECERR on any of
its beats. Every accepted request is answered in full, also across a flush, in which the bursts
not yet issued are answered without a memory read (section 7).

A spill write request names a 64-byte aligned address and 1 to 255 beats (0 means 256). The data
beats of the requests follow on ``spill_wr_data`` in request order, with ``strb`` used as
``WSTRB``. One response per request is returned in order, after every write response of its
bursts, with the payload set when any burst received SLVERR or DECERR, when the request was cut
short by a flush, or when the response is given during a flush.

3. Read path
============

3.1 Bursts and IDs
------------------

Each read client (index ``rd_client_e``: the two internal job rings, then channel, noise, spill
reload and downlink channel) has its own splitter. A burst is the smaller of the beats left, 16,
and the beats to the next 4 KB boundary. A splitter offers one burst every second cycle at most,
which is far above any client's need because a burst carries up to 16 beats.

A round-robin arbiter over the offers of the clients that may take a slot (section 3.2) loads the
AR output register when that register is free or being accepted and no flush is in progress.
During a flush the arbiter grants offers in the same way, whatever the state of the AR register,
but the granted burst is answered locally (section 7) and not loaded. While
the downlink channel client offers a burst, each other client is granted at most once before it, so
at most five bursts and at most one Gram reload burst come between two of its bursts. The lowest
free slot of 32
is taken, and its number is the ARID (``{1'b0, slot}``), so every burst in flight has its own ID
and the memory may return bursts in any order and interleave their beats. Every AR carries
``ARSIZE`` 6, ``ARBURST`` INCR, ``ARCACHE`` 4'b0011 and ``ARPROT`` 0. The slot records the client,
tag, length, request end flag and address of the burst, and its number is pushed into the
client's order queue.

3.2 Reorder buffer
------------------

``m_axi_rready`` is high whenever ``rst_n`` is high, because every burst already owns its slot.
R beats are registered once and written into a 512 x 512 RAM (``zm_ram_1r1w``) at
``{slot, beat}``, one beat per cycle. A slot becomes ready when its ``RLAST`` has been written,
and the error flag of the slot is the OR of the ``RRESP[1]`` bits of its beats. Waiting for the
whole burst is what lets the error bit be set on every beat, and it costs at most 16 cycles of
latency.

A second round-robin arbiter picks one client per cycle whose oldest slot is ready and whose output
FIFO has room. The pick registers the beat's RAM address, and the RAM is read from that register in
the next cycle, so the address that fans out to every register-file macro starts at a flop. The
read data reaches a four-entry output FIFO per client two cycles after the pick. Room means that
the FIFO count plus the beats of that client in the two stages after the pick is below four, which
sustains one beat per cycle into one client. After the last beat of a slot is picked, the slot is
freed and the client's order queue advances, so a client always receives its bursts in request
order. A freed slot is read once more in the cycle after its last pick, which is safe because its
next burst has not yet been issued on AR.

3.3 Slot shares
---------------

A slot is held from the AR load of its burst until the pick of its last beat, so a client whose
output FIFO is not drained keeps its slots. The unit counts the free slots and the slots held by
each client, and bounds the shares of the Gram reload client (``RD_SPILL``) and the downlink
channel client (``RD_DL_CHAN``) as given below (Interface Specification, section 14.4).

======================================  ==================================================
Rule                                    Value
======================================  ==================================================
Slots held by the Gram reload client    At most 8
Downlink reserve                        8 less the slots the downlink channel client holds,
                                        at least 0
Slot taken by the downlink channel      When any slot is free
client
Slot taken by any other client          When more slots are free than the downlink reserve
======================================  ==================================================

The other clients therefore hold at most 24 slots while the downlink channel client holds none,
and all 32 are in use only when it holds at least 8. ``zm_dma_rd_share_checker`` asserts that the
free count matches the free slots, that the held counts and the free count add up to 32, both
bounds above, that a grant goes only to a client that may take a slot, and that no more than five
bursts of other clients come between two bursts of the downlink channel client while it offers.

3.4 Outstanding reads and drain
-------------------------------

At most 32 reads are outstanding, one per slot, counting from the AR load to the registered
``RLAST``. The read side is idle for the flush when that count is zero. Data still waiting in the
reorder RAM or the output FIFOs is delivered to the clients after the drain.

4. Descriptor validation
========================

Each fetched descriptor is checked in one combinational stage and registered with its status. The
first failing check gives the status, in the order below. The checks use only the descriptor.

.. table:: Descriptor checks

   ==================  ==============  ========================================================
   Status              Ring            Check
   ==================  ==============  ========================================================
   ``ST_REJ_TYPE``     both            Uplink ring: ``DESC_UL_JOB`` or ``DESC_UL_EMPTY``.
                                       Downlink ring: ``DESC_DL_JOB``
   ``ST_REJ_PRB``      both            ``prb_count`` >= 1 and ``prb_start + prb_count`` <= 273.
                                       Uplink DFT-spread job: also ``prb_count`` <= 270 and of
                                       the form 2^a 3^b 5^c (53 values from 1 to 270)
   ``ST_REJ_LAYERS``   both            1 <= ``num_layers`` <= ``NUM_LAYER``
   ``ST_REJ_PASSES``   uplink          1 <= ``passes`` <= 4
   ``ST_REJ_GRANULE``  uplink          ``granule`` is 4 or 12
   ``ST_REJ_MOD``      uplink          modulation nibble of every layer below ``num_layers`` is
                                       2, 4, 6 or 8
   ``ST_REJ_FACTORS``  both            1 <= ``neumann_factors`` <= 4 when ``inv_mode`` is Neumann
   ==================  ==============  ========================================================

An empty-slot descriptor (``DESC_UL_EMPTY``) passes with ``ST_OK`` after the type check, because
its other fields carry nothing. The slot-level checks (overlap, second last-in-slot, job count,
duplicate tag, slot done) are made by the scheduler.

5. Rings
========

5.1 Job ring fetch
------------------

A fetcher waits in idle until ``CTRL.ENABLE`` is set, its ring is not halted, no flush is in
progress, ``SIZE`` is valid and ``HEAD`` differs from ``TAIL``. It then forms the address in two
cycles (low 32 bits, then the carry into the high bits), takes the count as the smallest of
``TAIL - HEAD``, the entries to the ring end, 16 and the beats to the 4 KB boundary, and issues one
request, which is therefore one burst. Each returned beat is checked and placed in the output
register, and ``HEAD`` advances when the scheduler takes it. The next request is issued only when
every descriptor of the previous one has been handed on, so ``HEAD`` is exact when a fetch starts.

A beat with the error bit outside a flush halts the ring (``halt_set``), and it and the rest of the
request are dropped. While a flush is in progress returned beats are dropped too. In both cases
``HEAD`` stays put and the descriptors are read again later. An invalid ``SIZE`` while
``CTRL.ENABLE`` is set halts the ring from idle.

5.2 Completion ring
-------------------

The writer takes a record from ``cpl`` when it is idle, the completion ring is not halted,
``SIZE`` is valid and ``HEAD - TAIL`` is below ``SIZE`` and below 65,535. It computes the address
``BASE + (HEAD mod SIZE) x 192`` in three cycles (index times three, low 32 bits, high carry) and
sends a write request of three beats, record bits 511:0 first. When the response returns without
error, ``HEAD`` advances and ``Completion`` is set. On an error the ring halts and the record is
kept, and the write is repeated at the same ``HEAD`` after the ring is resumed. An invalid
``SIZE`` with a record waiting halts the ring as well.

``cpl_room`` is the writer's ``cpl.ready`` and does not depend on ``cpl.valid``. The scheduler
offers a record only while it is high, so that the choice between pending records is made at the
moment a record enters the ring.

6. Write path
=============

The write manager has two sources, completion records (0) and spill writes (1), each with its own
splitter. The AW register is loaded from the offering source, alternating when both offer, while
the W and B order queues (16 entries each) have room. All writes use ``AWID`` 0, so B responses
return in AW order. ``AWSIZE``, ``AWBURST``, ``AWCACHE`` and ``AWPROT`` are as for reads.

Each loaded burst pushes its source and length into the W queue and its source and address into
the B queue. The W sequencer sends the beats of the burst at the head of the W queue from that
source's data stream through a W output register, one beat per cycle, with ``WLAST`` on the last.
W may lead the AW handshake, which AXI4 allows.

When a source's splitter finishes a request it pushes a record of the number of bursts issued
into that source's record queue. A response is due when the head record's burst count equals the
number of B responses counted for it. ``m_axi_bready`` is held low while the B queue's head
source has a response due that has not been taken, so the count of one request never absorbs a
response of the next. ``m_axi_bready`` is otherwise high.

7. Flush
========

The flush sequence is held in ``zm_dma_apb_regs`` and has three states.

.. table:: Flush states

   ======  ====================================================================================
   State   Behaviour
   ======  ====================================================================================
   IDLE    Normal operation. A write of ``CTRL.FLUSH`` moves to DRAIN
   DRAIN   ``flush_req`` high. No AR is loaded and no AW of either source. Read bursts are
           answered locally. The spill splitter cuts its request. Spill beats still owed to
           loaded bursts are sent as zero data with ``WSTRB`` 0, and ``spill_wr_data`` is
           accepted and dropped. Job rings drop returned beats. Moves to WAIT when no read is
           outstanding, the AW register is empty and every B response has returned
   WAIT    As DRAIN, except that completion record bursts are issued again. Moves to IDLE and sets
           ``FlushDone`` once ``flush_done`` has been seen (in DRAIN or WAIT), the completion
           writer is idle, every B response has returned, no read splitter holds a request and
           every beat answered locally has been taken by its client
   ======  ====================================================================================

A spill request cut in DRAIN answers once the bursts it issued have their B responses, and a
spill request that arrives during the flush is answered at once without any burst. Both answers,
and every other spill answer given during the flush, carry the error flag.

A read burst that a splitter offers during the flush, whether its request came before the flush
or during it, is answered locally. It takes a reorder slot and a place in its client's order
queue like an issued burst, but no AR, and the slot is ready at once. Its beats are returned in
client order with zero data and the error bit set, and they do not reach ``ERR_DETAIL``. A burst
already held in the AR register when the flush begins is issued and answered by memory. When
the flush ends, no read requested before its end is left to be issued, so no read of a flushed
job reaches memory after ``FlushDone``.

8. Reset
========

All control state is reset by ``rst_n``. ``apb_pready``, ``irq``, ``m_axi_arvalid``,
``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_rready``, ``m_axi_bready`` and every sink ``ready``
are gated with ``rst_n``, so they are low in every cycle in which ``rst_n`` is low, including the
cycle before the first edge that samples it. Every stream ``valid`` to the other units is low from
the first reset edge on. Read data is taken into the APB read register in every cycle of a transfer
and ``apb_pready`` follows one cycle later, so an access whose setup phase is the first cycle after
reset completes with zero wait states, and one whose setup phase was in reset takes one wait state.
Outstanding AXI transactions are not tracked across reset, so the interconnect must be reset with
the engine.

9. Checkers
===========

The bound checkers hold the assertions below. They run in every test of the unit.

.. table:: Assertions

   ============================  ==================================================================
   Assertion                     Rule
   ============================  ==================================================================
   ``ar_stable``, ``aw_stable``  An address held without ready keeps its ID, address and length
   ``w_stable``                  A W beat held without ready keeps data, strobe and ``WLAST``
   ``ar_page``, ``aw_page``      Address 64-byte aligned, at most 16 beats, no 4 KB crossing
   ``ar_len``                    ``ARLEN`` below 16
   ``rd_id_range``               ``RID`` names one of the 32 slots
   ``outstanding_limit``         At most 32 reads outstanding
   ``rd_beat_room``              No R beat beyond the length of its burst
   ``rd_last_place``             ``RLAST`` exactly on the last beat
   ``rob_client_known``          A client beat belongs to a burst the client asked for
   ``rob_beat_received``         Every client beat was received on R or answered locally, and is
                                 returned once
   ``rob_beat_data``             Client beat data equals the R beat, in client request order, or
                                 zero for a burst answered locally
   ``rob_beat_error``            Client error bit equals the OR of the burst's responses, or one
                                 for a burst answered locally
   ``rob_request_known``         A client beat belongs to a request the client made
   ``rob_request_tag``           Client beat tag equals the tag of its request, in request order
   ``rob_request_last``          ``last`` exactly on the final beat of each request
   ``w_after_aw``                A W beat belongs to an address already presented
   ``w_last_place``              ``WLAST`` exactly after ``AWLEN`` + 1 beats
   ``b_after_data``              A B response is taken only after its AW and all its data
   ``reset_quiet``               AXI valid and ready outputs low in every reset cycle
   ``rd_local_not_issued``       A burst answered locally never appears on AR
   ============================  ==================================================================

10. Verification
================

The testbench (``dv/tb/dma_regs``) drives the unit with an APB driver, an AXI4 memory model with
random ready, random read latency, out-of-order and interleaved read data across IDs, in-order
write responses with random latency and per-page SLVERR or DECERR, and agents for every stream
with random ready. A watchdog fails a test that stops making progress. Expected read data comes
from the memory model, descriptor status from a model of section 4 written from the descriptor
word layout, and record contents from the values the testbench wrote. The completion agent checks
in every cycle that no record is taken while ``cpl_room`` is low. The tests are listed below
and run with ``python3 dv/scripts/run_tests.py -k dma``, all passing with seeds 1 to 7 and 11
to 16.

.. table:: Tests

   =======================  ======================================================================
   Test                     Contents
   =======================  ======================================================================
   dma_regs_access          Reset value of every register, read and write with random
                            ``PSTRB``, read-only and unmapped offsets, W1C with and without
                            strobe, W1C against an event in the same cycle, ``irq``, counters and
                            saturation, abort pulses and the held tag, halts on invalid sizes
   dma_ring_wrap            Both job rings with random sizes from 2 to 64 and random bases,
                            software posting random batches, at least six wraps per ring, every
                            descriptor and ``HEAD`` compared
   dma_desc_check           As above with 45 % of the descriptors spoiled in one field, statuses
                            against the model, every ``ST_REJ_*`` code of section 4 seen
   dma_desc_unused_mod      Uplink jobs of 1 to 15 layers with each invalid modulation code on
                            the first unused layer and random invalid codes above it, all
                            accepted, and the same codes on the last active layer, all rejected
                            with ``REJ_MOD``, statuses against the model
   dma_rob_reorder          Four clients, random requests of 1 to 40 beats, latency 1 to 400 then
                            200 to 400 cycles with 32 reads outstanding, random client ready,
                            SLVERR and DECERR pages
   dma_rob_share            Gram reload, channel and noise reads with their data held, then 12
                            downlink channel reads, which must all complete while the others
                            stay held, and Gram reloads holding exactly their bound of 8 slots
   dma_split_4k             Requests that end near 4 KB boundaries, up to 256 beats, and one across
                            a carry out of the low 32 bits of the beat address, AR count against
                            a model of the split
   dma_cpl_ring             Random size and base, five rings' worth of records, a slow software
                            consumer, ring-full backpressure observed, record contents and
                            ``Completion`` checked, with 40 spill writes of random length and
                            strobes sharing the write channel
   dma_flush_mid_burst      Flush after 5 of 16 spill beats with client and descriptor reads in
                            flight: filler beats with ``WSTRB`` 0, spill answers with error, no
                            new AR or AW, no descriptor handed on, the aborted job's record
                            written after the drain, ``FlushDone`` only after ``flush_done``,
                            registers kept, descriptors fetched again once each, spill writes
                            working again
   dma_axi_errors           Descriptor read error (halt, ``ERR_DETAIL``, resume and refetch),
                            completion write error (halt, capture held across a later error and
                            an ``INT_STATUS`` write, retry), spill write error, invalid sizes
   dma_reset_mid            Reset with reads, a spill write and an APB setup phase in flight,
                            quiet ports in reset, APB accesses across the end of reset and in the
                            first cycle after it, traffic again afterwards
   dma_flush_reads          Flush with 1,144 channel and noise beats requested and most of them
                            still in the splitters: no AR during or after the flush, every beat
                            not issued returned as zero with error set, ``FlushDone`` only after
                            every request is answered, a read after the flush served by memory
   dma_reset_first          ``rst_n`` falling between two edges with AR, AW and W held without
                            ready and ``irq`` high: the four outputs low at the first edge that
                            samples the reset, traffic again afterwards
   dma_data_rate            Sustained client read and spill write rate
   dma_regs_header          ``sw/zm_regs.h`` offsets, bits, status codes and every record field
                            against ``zm_pkg``, through DPI-C
   =======================  ======================================================================

The measured figures are below, each from ``python3 dv/scripts/run_tests.py -k dma_data_rate``
or ``-k dma_rob_reorder`` (printed in the test's ``sim.log``).

.. table:: Measured figures

   ===========================================  ========================  ======================
   Figure                                       Result                    Test
   ===========================================  ========================  ======================
   Read data into one client, 1,024 beats       1.000 beats per cycle     dma_data_rate
   Spill write data on W, 512 beats             1.000 beats per cycle     dma_data_rate
   Reads outstanding at once                    32                        dma_rob_reorder
   ===========================================  ========================  ======================

Not covered by these tests: the free-running indices passing 0xffff (it would take 65,536
descriptors) and ring bases whose entries cross a carry out of the low 32 address bits. The
unit's timing before placement is given in the Synthesis document, section 6, from
``make synth UNIT=zm_dma_regs BUILD=large``. ``zm_dma_regs`` has interface ports, so it is
linted through a small wrapper that instantiates the interfaces. Verilator ``-Wall`` and slang
report no warning for the RTL and the checkers, in both builds.
