===================================
Zlarin-MIMO Interface Specification
===================================

1. Design
=========

Zlarin-MIMO is a massive-MIMO baseband engine for one 100 MHz carrier with 3,276 occupied
subcarriers (273 PRBs of 12) at 30 kHz spacing and 14 symbols per slot. The uplink path takes
frequency-domain antenna samples of a whole slot, runs one to four IB-DFE passes per layer group
and emits per-layer LLRs. The downlink path computes regularized zero-forcing weights per PRB and
precodes per-layer symbols onto the antennas. Software controls the engine through APB registers
and through descriptor rings in system memory, which the engine reads with its AXI4 manager
together with the channel and noise tables.

Two builds are made from the same RTL through the parameters of ``zm_top``. Every port has the
same width in both builds.

.. table:: Build parameters

   ===============  ============  ============
   Parameter        Large build   Small build
   ===============  ============  ============
   ``NUM_ANT``      64            32
   ``NUM_LAYER``    16            8
   Beats per RE     4             2
   ===============  ============  ============

"Beats per RE" is the number of 16-antenna beats that carry one resource element on
``s_axis_ul`` and ``m_axis_dliq``. The algorithm, its fixed-point formats and its rounding are
given in the Zlarin-MIMO Algorithm Specification.

2. Clock and reset
==================

All ports are synchronous to ``clk`` (491.52 MHz). ``rst_n`` is a synchronous, active-low reset
of the whole engine. While ``rst_n`` is low no port accepts a transfer: ``s_axis_ul_tready``,
``s_axis_dl_tready`` and ``apb_pready`` are low, and every valid output (``m_axis_llr_tvalid``,
``m_axis_dliq_tvalid``, ``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``) is low. The
``irq`` output is low. In the first cycle after ``rst_n`` rises the engine is idle with every
register at its reset value, and an APB access or a stream beat in that cycle is handled
normally.

A reset loses every job, queued descriptor and buffered sample. Ring indices return to zero,
so software must reinitialize the rings after a reset. The AXI interconnect and memory must be
reset with the engine, because responses to requests issued before the reset are not tracked.
The LDPC decoder and the downlink IFFT on ``m_axis_llr`` and ``m_axis_dliq`` must be reset with
the engine, because a block or symbol in progress is cut without ``tlast``.

3. Ports
========

The top-level ports are listed below. Widths are in bits.

.. table:: Top-level ports

   ========================  =====  ===========  ===============================================
   Port                      Width  Direction    Description
   ========================  =====  ===========  ===============================================
   ``clk``                   1      in           Clock
   ``rst_n``                 1      in           Synchronous reset, active low
   ``s_axis_ul_t*``          512    in           Uplink antenna samples (section 4)
   ``s_axis_ul_tuser``       80     in           Block exponents, slot start, slot number
   ``m_axis_llr_t*``         512    out          LLR blocks (section 5)
   ``m_axis_llr_tkeep``      64     out          Valid bytes of the last beat of a block
   ``m_axis_llr_tuser``      24     out          Job tag, symbol, layer, pass, status
   ``s_axis_dl_t*``          512    in           Downlink layer symbols (section 6)
   ``s_axis_dl_tuser``       16     in           Slot start, slot number
   ``m_axis_dliq_t*``        512    out          Downlink antenna samples (section 7)
   ``m_axis_dliq_tuser``     16     out          Slot number, slot start, error
   ``m_axi_*``               \-     out/in       AXI4 manager, 512-bit data, 64-bit address
   ``apb_*``                 \-     in/out       APB4 subordinate, 12-bit address, 32-bit data
   ``irq``                   1      out          Level interrupt
   ========================  =====  ===========  ===============================================

Every stream has ``tvalid``, ``tready``, ``tdata`` and ``tlast``. The AXI4-Stream rules apply:
a source holds ``tvalid`` and its payload until ``tready``.

4. Uplink antenna stream
========================

4.1 Order and framing
---------------------

A slot is sent symbol by symbol. Within a symbol the antennas come in groups of 16 (group 0 holds
antennas 0 to 15), group 0 first, and each group is 3,276 beats in ascending subcarrier order with
``tlast`` on the group's last beat. A slot therefore has 14 x ``NUM_ANT``/16 groups. Beat lane
``a`` (bits 32a+31:32a) holds antenna 16g+a of group g, with I in the low 16 bits and Q in the high
16 bits, both two's complement.

The sideband is defined below.

.. table:: ``s_axis_ul_tuser`` fields

   =========  ==============  ====================================================================
   Bits       Field           Meaning
   =========  ==============  ====================================================================
   63:0       ``exponent``    4-bit block exponent of lane a in bits 4a+3:4a
   64         ``slot_start``  Set on the first beat of a slot (symbol 0, group 0, subcarrier 0)
   72:65      ``slot_num``    Slot number, valid with ``slot_start``
   79:73      reserved        Ignored
   =========  ==============  ====================================================================

The sample value of antenna a is ``y * 2^e``, where e is the lane's exponent. The exponent is held
per antenna, PRB and symbol and is taken from the first beat of each PRB (subcarriers 12k). The
exponents of the other 11 beats of the PRB are ignored.

4.2 Slot binding
----------------

A slot start binds the slot to the queued uplink jobs with the same slot number. Slot numbers are
8-bit and compared modulo 256. A number s is older than the newest number n when (n - s) mod 256
lies in 1 to 127, and newer when it lies in 128 to 255. The newest number is set by an accepted
slot start and by a consecutive dropped slot start, as given below. Until it is first set there is
no newest number, and every number counts as newer.

* A slot start whose number has at least one queued job (or an empty-slot descriptor, section
  9.2) is accepted into a slot buffer. The slot becomes the newest slot, and from then on no job
  is accepted for it (section 9.3). Its stream waits until the buffer is free.
* When a slot is accepted, every queued job of an older slot completes at once with status
  ``SLOT_MISSING``, and its LLR blocks are sent as erasures (section 5.3). This keeps the queue
  from filling with jobs whose slots were lost.
* A slot start is dropped when its number has no queued job, when it repeats the number of a slot
  that was accepted, or when both slot buffers are held by queued or running jobs of newer slots.
  The slot is consumed at line rate, the dropped-slot counter is incremented and the ``SlotDrop``
  interrupt status bit is set. In the last case the jobs of the dropped slot complete at once as
  ``SLOT_MISSING`` with every block an erasure.
* The engine remembers the number of the previous slot start, accepted or dropped, and forgets it
  at reset. A slot start that is dropped because its number has no queued job, whose number is
  the previous number plus one modulo 256, and which is newer than the newest number, becomes the
  newest number. Every queued job of an older slot then completes at once as ``SLOT_MISSING``
  with every block an erasure, as when a newer slot is accepted, and a later descriptor for a
  slot that is not newer is rejected with ``REJ_SLOT_DONE`` (section 9.3).
* Any other dropped slot start changes nothing beyond the counter and the ``SlotDrop`` bit. A bit
  error in one slot number therefore loses that one slot only, because the corrupted number does
  not follow its predecessor, and the queued slots behind it run when they arrive.

A gap in the stream that skips every queued slot thus frees the queue at its second consecutive
slot start, and the slots after the gap run. The first slot start after reset has no previous
number and never sets the newest number in this way. A start that repeats the number of an
accepted slot is never newer than the newest number, and a start dropped for want of a buffer has
queued jobs, so neither sets it.

The two buffers are handed to queued slots in descriptor order. The host should therefore post
the descriptors of its slots in slot-number order, since a slot whose descriptors follow those of
two newer slots finds both buffers taken and is dropped.

A job taken from the ring counts as queued from the moment it is taken (section 13.1), so a slot
start waits while a descriptor of its slot that was taken before it is still being validated. The
queue holds the jobs of at most four slots, and a descriptor for which the queue or these four
slots have no room waits in validation. While a slot start waits for a descriptor in validation,
every queued job of an older slot completes at once as ``SLOT_MISSING``, as when the slot is
accepted, which frees room for it. When only queued jobs of the same slot or of newer slots hold the room,
which happens only when descriptors are posted out of slot-number order, the slot start is decided
without that descriptor, and the descriptor is rejected with ``REJ_SLOT_DONE``.

A queued job that is aborted or fails before its slot arrives no longer counts as queued. Its
``last_in_slot`` flag then no longer closes the slot (``REJ_LAST``, section 9.3), but the job still
counts towards the 32 jobs of its slot (``REJ_JOB_COUNT``), because it keeps its place in the slot
while other jobs of the slot are queued and sends its blocks as erasures when the slot arrives.
When every job of a slot has ended in that way, the jobs complete without waiting for the slot, and
the slot start that follows finds no queued job and is dropped. A descriptor for that slot that
arrives before its slot start is accepted as usual.

4.3 Backpressure
----------------

The port feeds an input FIFO of eight beats, and ``s_axis_ul_tready`` is high while ``rst_n`` is
high and that FIFO is not full. The ready output therefore depends on no input of the same cycle,
neither ``s_axis_ul_tvalid`` nor ``s_axis_ul_tlast`` nor ``s_axis_ul_tuser``. The engine spends
four cycles binding a slot at its slot start (section 4.2), and longer while a descriptor of the
slot is still being validated, and the FIFO takes the beats that arrive meanwhile. When the beats of each symbol arrive back to back and an idle gap follows each
symbol, as at the air-interface pace, the FIFO empties in every gap and a slot start does not
lower ``s_axis_ul_tready``.

Symbol s of a slot is written only into a symbol region that has been released (section 11.2).
While the next beat's region is still referenced, the engine takes no beat from the FIFO, and
``s_axis_ul_tready`` goes low once the FIFO is full. Otherwise the stream is accepted at one beat
per cycle. A reset empties the FIFO, and the beats held in it are lost with the slot.

4.4 Framing errors
------------------

A ``tlast`` on any beat other than subcarrier 3,275, a missing ``tlast`` on subcarrier 3,275, or a
slot start in the middle of a slot is a framing error. The slot is marked corrupt and its jobs
complete with status ``INPUT_ERROR``. Blocks of symbols before the error that are already in
flight are completed normally, and every block not yet sent is sent as an erasure with ``error``
set (section 5.3). The ``InputErr`` interrupt status bit is set. Beats are then consumed and
dropped up to the next slot start, which begins a new slot normally. Beats that arrive before any
slot start are dropped in the same way.

A slot start in the middle of a slot ends the current slot with the framing error above, and the
beat that carries it is the first beat of the new slot. The new slot is bound as section 4.2 gives
and is not lost. A ``tlast`` error on that same beat belongs to the new slot.

5. LLR stream
=============

5.1 Blocks
----------

LLRs leave in blocks. A block holds one layer of one symbol of one job, which is N x Qm LLRs,
where N = 12 x PRB count is the number of subcarriers of the job and Qm is the layer's bits per
symbol. LLRs are int8, two's complement, saturated to the range -127 to 127, and positive means
that bit 0 is more likely. They are packed 64 per beat in sample order, with the bits of one
sample consecutive and bit b0 first, and byte k of a beat in bits 8k+7:8k. ``tlast`` marks the
last beat of a block, and ``tkeep`` marks its valid bytes (all ones on the other beats). N x Qm
is always a multiple of 8, so a block ends on a whole byte.

The sideband is defined below and is constant within a block.

.. table:: ``m_axis_llr_tuser`` fields

   =======  ===============  =================================================================
   Bits     Field            Meaning
   =======  ===============  =================================================================
   7:0      ``tag``          Job tag from the descriptor
   11:8     ``symbol``       Symbol index 0 to 13
   15:12    ``layer``        Layer index within the job
   17:16    ``pass``         Pass that produced the block, 0 for the first pass (section 13.1)
   18       ``erasure``      All LLRs of the block are zero and carry no information
   19       ``error``        The job failed (AXI error, input error, slot missing)
   23:20    reserved         Zero
   =======  ===============  =================================================================

5.2 Order
---------

LLRs are sent only for the final pass of a job. Within a job, blocks leave with symbols ascending
and, within a symbol, layers ascending. Symbols cleared in the job's symbol mask produce no
blocks. Blocks of different jobs may interleave at block boundaries. In particular, blocks of a
single-pass job of slot n+1 can interleave with blocks of the final pass of slot n. A receiver
must therefore sort blocks by ``tag``.

5.3 Erasures
------------

Every RE of an accepted job yields exactly one LLR set, in order. When a job is aborted or fails,
the blocks of its final pass that are already in flight are completed normally, and every block
not yet sent is sent as an erasure (zero LLRs, ``erasure`` set, ``error`` set for a failure)
behind the job's last in-flight block. A job rejected by descriptor validation produces no
blocks.

6. Downlink symbol stream
=========================

A downlink slot is sent symbol by symbol. A symbol carries the allocated REs of all downlink jobs
of the slot in ascending subcarrier order, one RE per beat, with ``tlast`` on the symbol's last
beat. Lane l of a beat (bits 32l+31:32l) holds layer l as int16 I (low half) and Q (high half) in
Q4.12, a constellation point normalized to unit mean power. Lanes at or
above the job's layer count are ignored. A slot has 14 symbols.

.. table:: ``s_axis_dl_tuser`` fields

   =======  ===============  ===============================================================
   Bits     Field            Meaning
   =======  ===============  ===============================================================
   0        ``slot_start``   Set on the first beat of a downlink slot
   8:1      ``slot_num``     Downlink slot number, valid with ``slot_start``
   15:9     reserved         Ignored
   =======  ===============  ===============================================================

The symbols of slot m are accepted only once every downlink job of slot m has either all its
weights or its failure (section 11.3). Until then ``s_axis_dl_tready`` is low. The weights and the
outcome of every job of a slot are therefore settled before any of its REs is precoded, whatever
the order in which the slot start, the weights and a failure arrive.

When a downlink slot start carries number s, every downlink job of an older slot completes with
status ``SLOT_MISSING`` and its weight buffer is released, and then the weights of slot s are
used. A slot start whose number is older than every held slot, or that has no downlink job, is
discarded up to the next slot start and counted as a downlink error. In this way a missing
downlink slot loses only that slot.

A ``tlast`` that does not match the number of allocated REs, or a slot start inside a slot, is a
downlink framing error. The input is then discarded up to the next slot start, the rest of the
slot is sent on ``m_axis_dliq`` as zeros with ``error`` set, and the ``DlErr`` interrupt status bit
is set. The same happens, without ``DlErr``, for the remaining symbols of a slot whose downlink
job is aborted.

7. Downlink antenna stream
==========================

For every symbol of a downlink slot the engine sends subcarriers 0 to 3,275, each as
``NUM_ANT``/16 beats of 16 antennas (group 0 first), with ``tlast`` on the symbol's last beat.
Lane a holds antenna 16g+a as int16 I (low half) and Q (high half) in Q4.12, saturated.
Subcarriers outside every downlink job of the slot are zero.

.. table:: ``m_axis_dliq_tuser`` fields

   =======  ===============  ===============================================================
   Bits     Field            Meaning
   =======  ===============  ===============================================================
   7:0      ``slot_num``     Downlink slot number
   8        ``slot_start``   Set on the first beat of the slot
   9        ``error``        The samples of this symbol are zeros because of an error
   15:10    reserved         Zero
   =======  ===============  ===============================================================

8. AXI4 manager
===============

The manager issues INCR bursts of at most 16 beats of 64 bytes (``AxSIZE`` = 6), never crossing a
4 KB boundary, with ``AxCACHE`` = 4'b0011 and ``AxPROT`` = 0. It has up to 32 reads outstanding on
6-bit IDs and accepts read data out of order across IDs. Read data is returned to each internal
client in that client's request order by a reorder buffer. Write responses are checked. A response
of SLVERR or DECERR is an error whose outcome is given in section 12. The manager accepts one R beat
and sends one W beat per cycle.

Because AXI does not order a read behind a write, a Gram reload from the spill region is issued
only after every write response of that spill has returned.

9. Memory formats
=================

9.1 Descriptor rings
--------------------

The uplink job ring, the downlink job ring and the completion ring are arrays in system memory
described by registers (section 10). Descriptors are 64 bytes and completion records 192
bytes. Words are 32-bit and little-endian, and word w of an entry is at byte 4w.

9.2 Uplink job descriptor
-------------------------

An uplink job is one layer group: up to ``NUM_LAYER`` layers that share one PRB range of one slot.
Its fields are listed below.

.. table:: Uplink job descriptor

   ======  ======  ====================  ==========================================================
   Word    Bits    Field                 Meaning
   ======  ======  ====================  ==========================================================
   0       7:0     ``desc_type``         0x01 job, 0x02 empty slot
   0       15:8    ``tag``               Job tag, returned in LLR sidebands and the completion
   0       23:16   ``slot_num``          Slot number the job binds to
   0       24      ``last_in_slot``      Last job of the slot
   0       25      ``waveform``          0 OFDM, 1 DFT-spread
   0       26      ``inv_mode``          0 exact inverse, 1 Neumann series
   1       8:0     ``prb_start``         First PRB
   1       24:16   ``prb_count``         Number of PRBs, 1 or more
   2       4:0     ``num_layers``        1 to ``NUM_LAYER``
   2       10:8    ``passes``            1 to 4
   2       19:16   ``granule``           Weight granule in subcarriers, 4 or 12
   2       26:24   ``neumann_factors``   1 to 4, used in Neumann mode
   3       13:0    ``symbol_mask``       Bit s set when symbol s carries data
   3       23:16   ``chan_exp``          Signed exponent of the channel table entries
   4-5     63:0    ``modulation``        Bits per symbol of layer l in bits 4l+3:4l (2, 4, 6, 8)
   6-7     63:0    ``chan_addr``         Channel table address, 64-byte aligned
   8-9     63:0    ``noise_addr``        Noise table address, 64-byte aligned
   10-15   \-      reserved              Zero
   ======  ======  ====================  ==========================================================

An empty-slot descriptor carries only ``desc_type``, ``tag`` and ``slot_num``. It declares that slot
``slot_num`` has no uplink job, so the slot is accepted, consumed and released without the
dropped-slot flag, and it completes with status ``OK``.

9.3 Descriptor validation
-------------------------

Each descriptor is checked when it is fetched, in the order below, and the first failing check
gives the completion status. A rejected job produces no LLRs and one completion record.

.. table:: Descriptor checks

   ====================  ===================================================================
   Status                Check
   ====================  ===================================================================
   ``REJ_TYPE``          ``desc_type`` is one the ring accepts
   ``REJ_PRB``           ``prb_count`` is 1 or more and ``prb_start + prb_count`` is at most 273;
                         a DFT-spread job also needs ``prb_count`` of the form 2^a 3^b 5^c, at
                         most 270
   ``REJ_LAYERS``        ``num_layers`` is 1 to ``NUM_LAYER``
   ``REJ_PASSES``        ``passes`` is 1 to 4
   ``REJ_GRANULE``       ``granule`` is 4 or 12
   ``REJ_MOD``           every active layer's modulation is 2, 4, 6 or 8
   ``REJ_FACTORS``       ``neumann_factors`` is 1 to 4 in Neumann mode
   ``REJ_DUPLICATE``     no uplink job of any slot holds the same tag (see below)
   ``REJ_OVERLAP``       the PRB range overlaps no queued job of the same slot
   ``REJ_LAST``          the slot has no earlier job with ``last_in_slot``
   ``REJ_JOB_COUNT``     the slot has fewer than 32 jobs
   ``REJ_SLOT_DONE``     the slot has not yet started, that is, its number is newer than the
                         newest slot number, and its slot start was not decided without the
                         descriptor (section 4.2)
   ====================  ===================================================================

A job is taken only for a slot that is still to come. A descriptor whose slot number equals the
newest slot number, or is older than it, is rejected with ``REJ_SLOT_DONE``. A slot that starts
with two of its four jobs queued therefore runs those two, and the two descriptors that arrive
later are rejected. A descriptor that arrives while the engine decides on a slot start of the same
or an older number waits for that decision.

A tag names one job in the LLR sideband, the completion record and ``CTRL.ABORT_TAG``. A job
therefore holds its tag while it is queued or running and until its completion record is sent to
the completion ring, and a descriptor with that tag is rejected in that time. Once the record has
been written the tag is free again. The queue holds fewer jobs than there are tags, so a host that
hands out tags in turn never meets a duplicate.

The uplink queue holds 96 descriptors, three slots of 32 jobs, because at full load one slot is in
its feedback pass, the next in its first pass and the one after has its Grams and first-pass
inverses computed. When the queue is full the ring is not read further. At most 98 descriptors are
then taken from the ring, 96 in the queue and two in validation, and all of them count as taken
jobs for ``CTRL.ABORT_TAG`` and ``CTRL.ABORT_ALL`` (section 13.1).

A downlink descriptor goes through the checks ``REJ_TYPE``, ``REJ_PRB``, ``REJ_LAYERS``,
``REJ_FACTORS``, ``REJ_DUPLICATE``, ``REJ_OVERLAP``, ``REJ_LAST``, ``REJ_JOB_COUNT`` and
``REJ_SLOT_DONE`` in that order. The DFT-spread rule of ``REJ_PRB`` does not apply. Its tag is
checked against the downlink jobs only, so an uplink and a downlink job may hold the same tag, and
``CTRL.ABORT_TAG`` then aborts both. The engine hands the jobs of a downlink slot on in ring order
and one slot after the other (section 11.3), so a downlink slot that is followed in the ring by a
descriptor of another slot is closed. A descriptor of the newest queued downlink slot after it has
closed is rejected with ``REJ_LAST``, and a descriptor of an older slot, or of a slot not newer
than the newest downlink slot start, with ``REJ_SLOT_DONE``. ``REJ_LAST`` and ``REJ_JOB_COUNT``
apply only to a descriptor of the newest queued downlink slot. The downlink queue holds 64 jobs,
two slots of 32, from the descriptor until the completion record is handed to the completion ring.

9.4 Downlink job descriptor
---------------------------

A downlink job is one PRB range of one downlink slot with its layers. Its fields are listed below.

.. table:: Downlink job descriptor

   ======  ======  ====================  ==========================================================
   Word    Bits    Field                 Meaning
   ======  ======  ====================  ==========================================================
   0       7:0     ``desc_type``         0x11
   0       15:8    ``tag``               Job tag
   0       23:16   ``slot_num``          Downlink slot number
   0       24      ``last_in_slot``      Last job of the downlink slot
   0       25      ``inv_mode``          0 exact inverse, 1 Neumann series
   1       8:0     ``prb_start``         First PRB
   1       24:16   ``prb_count``         Number of PRBs
   2       4:0     ``num_layers``        1 to ``NUM_LAYER``
   2       26:24   ``neumann_factors``   1 to 4, used in Neumann mode
   3       15:0    ``alpha_mant``        Regularization alpha, unsigned mantissa
   3       23:16   ``alpha_exp``         alpha = mant x 2^(exp - 15)
   3       31:24   ``chan_exp``          Signed exponent of the channel table entries
   4-11    255:0   ``layer_power``       Power of layer l in bits 16l+15:16l, unsigned Q2.14
   12-13   63:0    ``chan_addr``         Channel table address, 64-byte aligned
   14-15   \-      reserved              Zero
   ======  ======  ====================  ==========================================================

9.5 Completion record
---------------------

One record is written for every descriptor taken from the uplink or the downlink ring, in the
order in which the jobs end. A job ends when its last LLR block has been sent, or, for a job
without blocks, once its slot has been processed, and a rejected descriptor ends when it is
validated. A record is pending from the end of its job until it is written, and records that are
pending at the same time are not ordered among themselves. A pending uplink rejection record is
written ahead of pending uplink job records. Other pending records, of one direction or of both,
are written in an order of the engine's choosing. Its fields are listed below.

.. table:: Completion record

   ======  ======  ====================  ==========================================================
   Word    Bits    Field                 Meaning
   ======  ======  ====================  ==========================================================
   0       7:0     ``desc_type``         0x81 uplink, 0x91 downlink
   0       15:8    ``tag``               Job tag
   0       23:16   ``slot_num``          Slot number of the job
   0       31:24   ``status``            Status code (table below)
   1       15:0    ``singular_count``    Pivots clamped to the minimum, over all inversions
   1       31:16   ``residual_count``    Inversions whose residual exceeded the bound
   2       2:0     ``passes_done``       Passes completed
   2       31:16   ``fallback_count``    Neumann results replaced by the exact inverse
   4-11    255:0   ``delta``             Delta of layer l after the last pass, unsigned Q0.16
   12-19   255:0   ``kappa``             kappa of layer l in the last pass, 16-bit float (below)
   20-27   255:0   ``gamma``             gamma of layer l in the last pass, unsigned Q2.14
   28-35   255:0   ``sinr_log2``         Mean SINR of layer l, 256 x log2, signed
   36-47   \-      reserved              Zero
   ======  ======  ====================  ==========================================================

An uplink job that does not end ``OK`` reports the counts and figures of its last pass whose
weights were complete before its record, in which the granules of a channel table whose reads
were stopped by the failure are inverted as zero Gram matrices. A job whose first-pass weights were not complete
reports zero in ``singular_count``, ``residual_count``, ``fallback_count``, ``delta``, ``kappa``,
``gamma`` and ``sinr_log2``. Which of the two applies depends on the progress of its table work,
which is not seen at the ports.

Each ``kappa`` field holds kappa as a 16-bit floating value with an exponent E in bits 15 to 11
and a mantissa M in bits 10 to 0, so kappa = (2048 + M) 2^(E - 11). It spans 1.0 to 2^32 - 2^20
with 12 significant bits, which covers the feedback gain of a layer with Delta down to 2^-12.
The field 16'hffff marks a layer whose gain saturated.

The status codes are listed below.

.. table:: Status codes

   ======  ====================  ============================================================
   Code    Name                  Meaning
   ======  ====================  ============================================================
   0x00    ``OK``                Completed
   0x01    ``ABORTED``           Aborted by register or flush
   0x02    ``SLOT_MISSING``      Its slot never arrived (section 4.2, section 6)
   0x03    ``INPUT_ERROR``       Its slot had a framing error
   0x04    ``AXI_ERROR``         A channel, noise or spill transfer failed
   0x10    ``REJ_TYPE``          Rejected, section 9.3
   0x11    ``REJ_PRB``           Rejected, section 9.3
   0x12    ``REJ_LAYERS``        Rejected, section 9.3
   0x13    ``REJ_PASSES``        Rejected, section 9.3
   0x14    ``REJ_GRANULE``       Rejected, section 9.3
   0x15    ``REJ_MOD``           Rejected, section 9.3
   0x16    ``REJ_OVERLAP``       Rejected, section 9.3
   0x17    ``REJ_LAST``          Rejected, section 9.3
   0x18    ``REJ_JOB_COUNT``     Rejected, section 9.3
   0x19    ``REJ_DUPLICATE``     Rejected, section 9.3
   0x1a    ``REJ_FACTORS``       Rejected, section 9.3
   0x1b    ``REJ_SLOT_DONE``     Rejected, section 9.3
   ======  ====================  ============================================================

9.6 Channel and noise tables
----------------------------

A channel table holds one estimate per weight granule (4 or 12 subcarriers, the estimator's value
for the granule) of the job's PRB range, granules in ascending subcarrier order. A granule is
``NUM_ANT`` beats, antenna 0 first, and one beat is one antenna's row of 16 layers, layer l as I
(bits 32l+15:32l) and Q (bits 32l+31:32l+16) in int16. The value is ``h x 2^chan_exp``. Entries of
layers at or above ``num_layers`` are ignored. The downlink table has the same layout with the
granule equal to one PRB.

A noise table holds the per-antenna noise-plus-distortion variance of the job as ``NUM_ANT`` 32-bit
words, antenna 0 first. Bits 15:0 are an unsigned mantissa m and bits 23:16 a signed exponent e,
and the variance is ``m x 2^(e - 15)`` in the units of the squared sample value of section 4.1.

9.7 Gram spill region
---------------------

The first-pass Gram of every uplink
granule of a job with two or more passes and a nonzero ``symbol_mask`` is written to the spill
region at ``SPILL_BASE`` and reloaded by the feedback passes. The region holds three slot sets of
512 KiB, and slot set k starts at ``SPILL_BASE + k x 2^19``. A slot with such a job takes a set when
the Grams of its first such job are computed, which is before its slot start at full load. It takes
the lowest-numbered set that no other slot holds and keeps it until its feedback passes have ended,
so a reload never reads a Gram of another slot. While all three sets are held, the Grams wait until
one is freed. A slot without such a job takes no set. The record of the
granule that starts at subcarrier 4u is 9 beats at offset 576 x u within the set, laid out as
below. The software must not use this region for anything else.

.. table:: Gram spill record

   ======  =========  =========================================================================
   Beat    Bits       Contents
   ======  =========  =========================================================================
   0-7     511:0      Entries 16b to 16b + 15 of the row-major upper triangle (p <= q) of beat b,
                      entry 16b + i in bits 32i+31:32i, I in the low half, as ``cplx16_t``
   8       255:0      Entries 128 to 135 in the same form
   8       263:256    Shared exponent exp_G, signed
   8       511:264    Zero
   ======  =========  =========================================================================

The small build has 36 entries, in beats 0 to 2, and writes the other entries as zero. The
record is reloaded unchanged, so a feedback pass uses exactly the Gram of the first pass.

10. Registers
=============

.. include:: registers.rst

11. Operation
=============

11.1 Job flow
-------------

An uplink job is fetched from the ring, validated and queued. Its channel and noise tables are read
and its Grams and first-pass inverses are computed as soon as the inverter is free, which for the
throughput figure means during the previous slot. When its slot arrives, the first pass runs symbol
by symbol across all jobs of the slot in queue order. A job with more passes then runs its feedback
passes while the next slot takes its first pass. A job with a zero ``symbol_mask`` sends no LLR and
runs no feedback pass, and its record gives ``passes_done`` equal to ``passes``. Every other field
of its record is that of a single-pass job with the same descriptor, with the figures of its first
pass and 65,535 in the ``delta`` field of each of its layers. LLRs leave during the final pass, and
the completion record is written after the job's last block has left.

11.2 Slot store credits
-----------------------

The slot store holds two slots in 14 symbol regions each. A symbol region is released when every
job of its slot has finished its last pass on that symbol, or has been aborted and its readers have
drained. Symbol s of a new slot is written only into a released region (section 4.3).

11.3 Downlink
-------------

The weights of a downlink slot are computed into one of two weight buffers. A downlink job uses the
shared Gram unit and inverter only while it holds a free weight buffer, so it never stalls the
uplink. The buffer is released when the slot's last symbol has been precoded.

The weights are computed slot by slot in ring order. A downlink slot is closed by a descriptor with
``last_in_slot``, by a descriptor of another slot or by the slot's own slot start on
``s_axis_dl``, so a slot start also finds the weights of a slot whose last descriptor lacked the
flag. A downlink job whose channel table read fails (SLVERR or DECERR on any beat) has failed once
its weights have been computed, and the failure is known to the precoder before its slot can
start (section 6). The job completes as ``AXI_ERROR``, and every symbol of its slot is sent on
``m_axis_dliq`` as zeros with ``error`` set, with the input of the slot consumed and dropped. The
other jobs of that slot complete as ``INPUT_ERROR``, or as ``SLOT_MISSING`` when a newer slot
starts first.

A downlink completion record carries ``desc_type`` 0x91, the tag, slot number and status, and the
singular, residual and fallback counts summed over the job's PRBs. ``passes_done`` and the
per-layer fields are zero.

12. Errors
==========

The outcome of each error is given below. Every accepted uplink job ends with one completion
record and exactly one LLR set per RE.

.. table:: Error outcomes

   ==========================================  ====================================================
   Event                                       Outcome
   ==========================================  ====================================================
   Descriptor fails validation                 Completion with a ``REJ_*`` status, no LLRs, the
                                               ring goes on
   Slot start with no queued job, repeated     Slot consumed at line rate and dropped, counted,
   number, or both buffers held by newer       ``SlotDrop`` set. A job-less start that follows
   slots                                       the previous start by one and is newer than the
                                               newest number becomes the newest number (section
                                               4.2)
   Job of a slot older than a new newest       Completes as ``SLOT_MISSING``, all blocks erasures
   number, or of a slot dropped for want of a
   buffer
   AXI error on a descriptor read              That ring halts, ``UlRingErr`` or ``DlRingErr`` set,
                                               ``ERR_DETAIL`` latched
   AXI error on a completion write             Completion ring halts, ``CplRingErr`` set
   AXI error on a channel, noise or spill      Job completes as ``AXI_ERROR``, its remaining blocks
   transfer                                    are erasures with ``error`` set, a failed spill is
                                               never reloaded
   Antenna framing error                       Section 4.4
   Downlink framing error, slot mismatch,      Section 6
   downlink abort
   No released symbol region                   Input FIFO fills, then ``s_axis_ul_tready`` low
   Singular pivot, residual above bound        Counted in the completion record
   Abort of one job or of all                  Section 13.1, status ``ABORTED``
   ==========================================  ====================================================

13. Abort, flush and reset
==========================

13.1 Abort
----------

``CTRL.ABORT_TAG`` aborts the queued or running job with the given tag, and ``CTRL.ABORT_ALL``
aborts every job. A job taken from the ring counts as queued from the moment it is taken, so the
descriptors still in validation are aborted as well unless validation rejects them. A job that
has ended (section 9.5) keeps its status, even while its record waits for the completion ring.
For an aborted job, blocks of a final pass that are already in flight finish, all work of non-final
passes is dropped, every block not yet sent is sent as an erasure behind the job's last in-flight
block, and the job completes as ``ABORTED``. Its slot-store rows are released only after its last
reader has drained. An abort of a tag that matches no job has no effect.

Every block of an aborted uplink job carries the same ``pass``, that of the pass which became its
final pass. When final-pass blocks of the job have already left, the erasures follow in their pass.
A job aborted while it is still queued sends its erasures in pass 0. A job with two or more passes
that is aborted after its slot start has been accepted and before the last beat of its slot has
been accepted sends its erasures in pass 0 when the abort reaches it before the engine begins the
first pass of its slot, and in pass 1 otherwise. That first pass begins after the slot start, once
the first pass of the previous slot has been sequenced, and this point is not seen at the ports.
Either pass is therefore correct for such a job, and its record has ``passes_done`` 0 in both
cases. The same holds for an abort written in the few cycles before the slot start is accepted,
where the port timing does not show whether the job was still queued when the abort reached it.

An aborted downlink job completes as ``ABORTED`` at once. Its weights are still computed into a
weight buffer only when the job had already been offered to the weight unit. Otherwise no channel
table read, Gram or inverter work is done for it, and the weight unit passes only its job record
to the precoder. In both cases the rest of its slot is sent as zeros with ``error`` set (section
6). A slot whose only job is aborted before it reaches the weight unit has no job, and its slot
start is discarded (section 6).

13.2 Flush
----------

Writing ``CTRL.FLUSH`` stops new AR and AW requests, completes every accepted write burst (with
``WSTRB`` low where its source was flushed), drains all R and B responses, aborts every job, writes
the aborted jobs' completion records, and empties the queues. The registers keep their values.
``CTRL.FLUSH`` reads as one until the flush is complete, and then ``FlushDone`` is set. Stream input
that arrives during a flush is consumed and dropped.

The flush covers the downlink in the same way. Every downlink job that has not ended when the
flush begins completes as ``ABORTED``, and its record is written during the flush, with the
singular, residual and fallback counts zero unless its weights were complete. The table below
gives the outcome on ``m_axis_dliq`` by the state of the job when the flush begins.

.. table:: Downlink jobs caught by a flush

   ==========================================  ====================================================
   Job state                                   Outcome on ``m_axis_dliq``
   ==========================================  ====================================================
   Queued, or weights being computed           Nothing is sent. No further PRB of the job is
                                               started, and its weights are not used
   Weights complete, slot not started          Nothing is sent. The weights are discarded
   Slot being precoded                         The slot is completed at one beat per cycle. Up to
                                               16 beats, issued before the second cycle of the
                                               flush, still leave normally after the ``CTRL``
                                               write, and every later beat of the slot is zero
                                               with ``error`` set
   ==========================================  ====================================================

``s_axis_dl`` input that arrives during the flush, slot starts included, is consumed and dropped,
and after the flush the input is dropped up to the next slot start. A slot start of a flushed
slot that arrives after the flush has no job and is discarded (section 6). Channel table rows of
reads issued before the flush that arrive after it are consumed and dropped.

When the flush ends, no job of either direction is held and ``STATUS.IDLE`` is one. With t = 0 at
the ``CTRL`` write, the flush ends by the cycle

    T = T_AXI + max(T_UL, T_DL) + R,

where the terms are given in the following table.

.. table:: Flush bound terms

   =========  ===========================================================================
   Term       Cycles
   =========  ===========================================================================
   T_AXI      From t = 0 to the last R or B beat of the requests issued before the flush
   T_UL       At most max(F + E + W + S_UL + 32, G_U). The final-pass blocks in flight at
              t = 0 are those of the symbols received in full on ``s_axis_ul`` before t = 0
              that have not left on ``m_axis_llr``, and they finish as in normal operation.
              F is the sum of N + L N/4 over their commands, one per job and symbol, with
              N = 12 P subcarriers, P = ``prb_count`` and L = ``num_layers``, plus 7,400
              when one of them is DFT-spread. E is the sum of 3 P L + 1 over the erasure
              commands, one for each aborted job and set bit of its ``symbol_mask`` whose
              final-pass blocks were not in flight at t = 0. An erasure block of N
              subcarriers thus takes N/4 cycles for its ceil(N Qm/64) beats, about Qm/16
              beats per cycle. W is the number of beats of the final-pass blocks in flight
              at t = 0 and of the longest erasure block, and S_UL is the number of cycles
              with ``m_axis_llr_tvalid`` high and ``m_axis_llr_tready`` low.
              The uplink Gram requests accepted before t = 0, at most two, end within
              G_U = (r + 2) x NE + s x (NG + ``NUM_LAYER``) + NG + 17 + T_I, with
              NE = ``NUM_LAYER`` x (``NUM_LAYER`` + 1)/2 and NG given in section 14.2. Once
              a job is aborted, only the channel reads already requested of zm_dma_regs or
              on offer to it are issued. r counts their granules that have not entered the
              Gram array, at most ceil((2 x 256 + 24 x 16 + 32)/``NUM_ANT``) + 1 (16 in the
              large build and 30 in the small one), which pass the array at NE cycles
              each. s counts the later granules, each of which is sent to zm_inv without
              array work in NG + ``NUM_LAYER`` cycles. G_U holds while zm_inv takes each
              request at once. A job with ``inv_mode`` Neumann is not bounded by G_U,
              since its granules wait for the Neumann unit
   T_DL       max(P + S_DL + 32, 8 T_PRB)
   P          Beats of the slot being precoded that remain at t = 0, at most
              14 x 3,276 x ``NUM_ANT``/16 (183,456 in the large build and 91,728
              in the small one), and zero when no slot is being precoded
   S_DL       Cycles with ``m_axis_dliq_tvalid`` high and ``m_axis_dliq_tready`` low
   T_PRB      ``NUM_ANT`` x ``NUM_LAYER``/4 + 4 ``NUM_ANT`` + T_G + T_I + 64, the time of one
              PRB through the weight unit
   T_G        At most (N + 2) x ``NUM_LAYER`` x (``NUM_LAYER`` + 1)/2 + NG + 17 with
              N = max(``DL_SHARE``, 1), from the first cycle in which a downlink Gram
              request can start (section 14.2) to its last beat in the downlink queue,
              while the rows of each uplink granule are offered in every cycle
   T_I        At most 4 N x ``NUM_LAYER`` + 27 x ``NUM_LAYER`` + log2(``NUM_LAYER``) +
              45, from the first cycle in which an exact downlink inverter request can
              start (section 14.3) to its last result beat, outside a feedback
              re-inversion and while each uplink request offers its beats in
              consecutive cycles. A request in Neumann mode is not bounded by T_I,
              since it also waits for the Neumann unit and its Neumann products
   R          Completion records, one per ended job of either direction, written one at a
              time while the completion ring has room. Each record takes at most 10 cycles
              from the B handshake of the record before it, or from the end of T_AXI for
              the first, to the first cycle of its ``m_axi_awvalid``, and then the cycles
              to the B handshake of its last burst (at least 4). The flush ends 2 cycles
              after the B handshake of the last record
   =========  ===========================================================================

13.3 Reset
----------

Section 2 gives the reset behaviour.

14. Ordering and contention
===========================

14.1 Rules
----------

Where requests meet on one resource, the outcome is given below. Sections 14.2 to 14.4 state the
rules for the Gram unit, the inverter and the AXI read port in full.

.. table:: Contention rules

   ================================================  ================================================
   Case                                              Outcome
   ================================================  ================================================
   Inverter requests from the feedback context,      Served in that order of priority among the
   the first-pass context and the downlink           requests that can start (section 14.3). The
                                                     downlink gets at least one of every
                                                     ``DL_SHARE`` grants while it waits, except
                                                     during a feedback re-inversion
   Gram unit requests from the first-pass context    First-pass ahead of the downlink among the
   and the downlink                                  requests that can start, with the same
                                                     guaranteed share (section 14.2)
   Gram beats and inverter results of the uplink     Each direction has its own output queue, and
   and the downlink                                  neither direction's consumer holds the other
                                                     (section 14.2)
   Gram reload reads and downlink channel reads on   Bounded shares of the reorder slots and of the
   the AXI read port                                 read address channel (section 14.4)
   LLR blocks of the two demapper lanes              Whole blocks alternate, and the order within a
                                                     job is kept (section 5.2)
   Completion records of uplink and downlink jobs    Written in the order in which the jobs end,
                                                     except among records that are pending
                                                     together (section 9.5)
   APB write to ``CTRL`` during a flush              ``ABORT_*`` writes are ignored until the flush
                                                     is complete
   APB write of a ring ``TAIL`` while the ring is    The new value is used for the next fetch
   being fetched
   W1C write and a new event on the same interrupt   The bit stays set
   status bit in one cycle
   Two aborts naming the same job                    The second has no effect
   Abort and the job's normal completion in one      The job completes with the status it reached
   cycle                                             first, and exactly one record is written
   ``ABORT_ALL`` or ``ABORT_TAG`` in the cycles      The slot is accepted and consumed, and its
   between a slot start and its binding              aborted jobs complete as ``ABORTED`` with every
                                                     block an erasure
   ``ABORT_ALL`` or ``ABORT_TAG`` while the slot of  The erasures of every job of two or more passes
   the job is received                               carry pass 0 or pass 1, all the same, and its
                                                     record has ``passes_done`` 0 (section 13.1)
   Every job of a slot aborted or failed before      The jobs complete without waiting for the slot,
   its slot start                                    and the slot start is dropped (section 4.2)
   Downlink slot start offered before, with or       The slot start waits for the weights or the
   after the failure of one of its jobs              failure of every job of the slot, and every
                                                     symbol of the slot is zeros with ``error`` set
   Flush while a downlink slot is being precoded     Section 13.2
   Framing error while blocks of the slot are in     Blocks in flight finish, the rest are erasures
   flight                                            with ``error`` set (sections 4.4 and 5.3)
   ================================================  ================================================

14.2 Gram unit
--------------

The Gram unit serves two directions, the uplink (first-pass context) and the downlink. Each
direction has its own output queue of three matrices, 3 NG beats with NG = 17 in the large build and
9 in the small one, and a credit count of the beats in its queue that are neither filled nor
reserved. A request of a direction can start when the direction holds a job, its rows are offered
and its credit count is at least NG. Only requests that can start are offered to the arbiter, and
a grant reserves NG beats of the granted direction's queue before the first row of the granule is
taken. A reserved beat returns to the count when it leaves the queue, for the uplink once both the
inverter feed and the spill writer have taken it.

The arbiter grants the uplink ahead of the downlink and gives the downlink one of every N grants
while its request is offered, with N = ``DL_SHARE`` (0 acts as 1). Since the downlink credit count
falls only at a downlink grant, a downlink request that is offered stays offered until it is
granted or its rows stop. A full uplink queue therefore never delays a downlink granule, and a
full downlink queue never delays an uplink granule. Each output leaves its queue in the order of
that direction's grants.

14.3 Inverter
-------------

The inverter serves three clients in two directions. The feedback and first-pass contexts form the
uplink direction, and the downlink forms the other. Each direction has its own output queue of
results, 16 results for the uplink and 8 for the downlink, with one credit per result. An exact
request needs one credit and a Neumann request two, one for each of its results. A request can
start when its direction holds the credits it needs and, for a Neumann request, when the Neumann
unit holds no other matrix. Only requests that can start are offered to the arbiter, and a grant
takes the credits. A credit returns when its result has left the queue, or has been dropped when
the other result of a Neumann request is delivered.

The arbiter grants the feedback context first, then the first-pass context, then the downlink,
among the offered requests. It counts the grants to the uplink while a downlink request is valid,
whether or not it is offered, and outside a feedback re-inversion (``feedback_burst``). Once that
count has reached N - 1 with N = ``DL_SHARE`` (0 acts as 1), the downlink is granted at the first
grant at which its request is offered. A downlink request that waits for the Neumann unit or for
downlink credits therefore never holds the grant from the uplink, and is granted first when it can
start again. The guarantee is suspended during a feedback re-inversion, as the contention rules
of section 14.1 state. Each result output leaves its queue in the order of that direction's
grants, so a downlink result held by its consumer never delays an uplink result, and the reverse.

14.4 AXI read port
------------------

The AXI read port has 32 reorder slots, one for each read burst in flight or waiting in the
reorder buffer. A slot is held from the burst's address handshake until its last beat has been
passed to its client, so a client that holds its data holds its slots. The shares of the two
clients named here are bounded as follows.

.. table:: Bounds of the AXI read port

   ====================================  ========================================================
   Bound                                 Value
   ====================================  ========================================================
   Slots held by Gram reload reads       At most 8
   Slots kept for downlink channel       8, less those that downlink channel reads already hold.
   reads                                 Another client takes a slot only while more slots are
                                         free than that reserve
   Read bursts issued between two        At most 5, one of each other client in round-robin
   bursts of the downlink channel        order, while the downlink channel offers a burst
   client                                
   Read bursts issued between two        At most 5 likewise, so at most one Gram reload burst
   bursts of the Gram reload client      comes between two downlink channel bursts while both
                                         offer
   ====================================  ========================================================

A downlink channel read therefore always finds a slot within the time the reserve takes to drain
at the port, whatever the Gram reload client holds, and Gram reloads never hold more than a
quarter of the reorder buffer.
