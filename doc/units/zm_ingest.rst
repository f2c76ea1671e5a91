=====================================================
zm_ingest: antenna stream and slot store
=====================================================

1. Design
=========

zm_ingest takes the uplink antenna stream at one beat per cycle and writes it
into the slot store, which holds two slots in 14 symbol regions each. Every
slot start is shown to the scheduler, which binds the slot to a buffer or drops
it. A bound slot is written symbol by symbol, each symbol only into a region
that the scheduler has released. The unit reports each completed symbol and
each slot outcome, and it serves the later units' reads and writes of the store
through fixed-latency RAM ports.

Every symbol region has its own banks, built from ``zm_ram_sp`` wrappers: one
per antenna group, one for the matched-filter (mf) result and one for the soft
symbols. A writer of one symbol and the readers of other symbols therefore
never share a macro. Within a region, zm_mf can read antenna samples in every
cycle while it writes mf words, and soft symbols can be written and read
beside both. The per-PRB block exponents are kept in a separate exponent store
built from ``zm_ram_1r1w`` wrappers.

The unit has three modules below ``zm_ingest``: ``zm_ingest_frame`` (framing,
binding, credits and events), ``zm_ingest_store`` (banks, exponent store and
ports) and ``zm_ingest_read_mux`` (the registered region select of a read
port). An eight-entry ``zm_fifo`` between the ``ul`` port and
``zm_ingest_frame`` keeps the port's ready independent of the framing. The slot binding records are in ``zm_ingest_pkg``, and the store
addresses and the mf and soft-symbol words are the slot store views of
``zm_pkg``, which zm_mf and the later units use as well.

2. Ports
========

The ports are listed in the table below. Streams are ``zm_stream_if`` and
memory ports are ``zm_mem_if`` responders. Types without a package name are in
``zm_ingest_pkg``.

=====================  ===========  ===================================  ===============================================
Port                   Direction    Type                                 Use
=====================  ===========  ===================================  ===============================================
``clk``                input        ``logic``                            Clock
``rst_n``              input        ``logic``                            Synchronous active-low reset
``ul``                 sink         ``zm_pkg::ul_beat_t``                Antenna stream (``s_axis_ul``), into the input FIFO
``query``              source       ``slot_query_t``                     Slot number of a slot start, to the scheduler
``answer``             sink         ``slot_answer_t``                    Binding decision for the last query
``release_valid``      input        ``logic``                            Release one region
``release_region``     input        ``region_t``                         Buffer and symbol of the released region
``symbol_done_valid``  output       ``logic``                            One symbol of a bound slot is complete
``symbol_done``        output       ``region_t``                         Its buffer and symbol
``slot_event_valid``   output       ``logic``                            Slot outcome
``slot_event``         output       ``slot_event_t``                     Kind, buffer and slot number
``ant_rd``             responder    19-bit address, 512-bit data         Antenna samples of one group
``exp_rd``             responder    14-bit address, 256-bit data         Exponents of all antennas of one PRB
``mf_wr``              responder    17-bit address, 520-bit data         mf write
``mf_rd``              responder    17-bit address, 520-bit data         mf read
``fb_mf_rd``           responder    17-bit address, 520-bit data         mf read of the feedback context
``soft_wr``            responder    17-bit address, 512-bit data         Soft-symbol write
``soft_rd``            responder    17-bit address, 512-bit data         Soft-symbol read
=====================  ===========  ===================================  ===============================================

The parameters are given in the next table.

==================  ========  ==============================================================
Parameter           Default   Meaning
==================  ========  ==============================================================
``NUM_ANT``         64        Antennas, 64 (large build) or 32 (small build)
``NUM_SUBCARRIER``  3276      Subcarriers per group. Smaller multiples of 12 shrink the store
                              and the framing for simulation only
==================  ========  ==============================================================

Let A = ``NUM_ANT``/16 be the number of groups and N = ``NUM_SUBCARRIER`` the
number of subcarriers. The small records are listed below, most significant
field first.

==================================  ==============================================================
Type                                Fields
==================================  ==============================================================
``slot_query_t``                    ``slot_num`` (8)
``slot_answer_t``                   ``accept`` (1), ``buffer`` (1)
``region_t``                        ``buffer`` (1), ``symbol`` (4)
``slot_event_t``                    ``kind`` (2), ``buffer`` (1), ``slot_num`` (8)
``zm_pkg::slot_beat_addr_t``        ``buffer`` (1), ``symbol`` (4), ``subcarrier`` (12),
                                    ``group`` (2)
``zm_pkg::slot_row_addr_t``         ``buffer`` (1), ``symbol`` (4), ``subcarrier`` (12)
``zm_pkg::slot_exp_addr_t``         ``buffer`` (1), ``symbol`` (4), ``prb`` (9)
==================================  ==============================================================

The ``query`` beat has ``last`` set, and the ``last`` of ``answer`` is ignored.

3. Slot store
=============

3.1 Regions and rows
--------------------

Region r of the store holds symbol s of buffer b, with r = 14 b + s. A region
has N rows, one per subcarrier k, and each row has the fields below. Each field
is a separate bank of N words, so every field of a row can be accessed in the
same cycle as any other field.

==================  ==========  ======================================================
Field               Bits        Contents
==================  ==========  ======================================================
Antenna group g     512         Beat of group g for subcarrier k, as received
(g = 0 .. A-1)
mf                  520         ``zm_pkg::mf_word_t``, layer p in bits 32p+31:32p as
                                ``cplx16_t`` and the signed exponent in bits 519:512
Soft symbols        512         ``zm_pkg::soft_word_t``, layer p in bits 32p+31:32p
                                as ``cplx16_t``
==================  ==========  ======================================================

In the antenna field, lane a (bits 32a+31:32a) is antenna 16g+a with I in the
low half. The store keeps the mf and soft-symbol words as written and does not
interpret them.

Row k of region (b, s) holds the frequency-domain soft-symbol means of
subcarrier k for every layer of the job that covers k, written in one access
by zm_dfe's soft return after a non-final pass of that job on symbol s (the
zm_dfe specification, section 8.6), and read by the feedback context in the
next pass of the job. The row of a subcarrier that no multi-pass job covers,
or of a symbol cleared in the job's mask, is neither written nor read. Nothing
clears the field between slots, so a row is read only after its ``soft_done``,
and zm_sched releases a region only after the last reader and the last soft
write of its slot have ended. The feedback context reads the mf field through
a second read port, ``fb_mf_rd``, with the address, data and latency of
``mf_rd``. It is not granted while ``mf_wr`` or ``mf_rd`` accesses the same
region in that cycle, which does not happen in normal operation because the
two contexts work on different buffers.

3.2 Exponent store
------------------

The exponent store holds one 64-bit word per group, PRB, symbol and buffer:
the 16 4-bit exponents of the group's lanes, lane a in bits 4a+3:4a. Group g
is a separate ``zm_ram_1r1w`` of 28 x N/12 words (7,644 in the product), and
the word of region r and PRB p is at index r x N/12 + p. The word is written
from the beat of subcarrier 12p of the group, and the exponents of the other
11 beats of the PRB are not stored.

3.3 Macros
----------

The wrappers tile the banks from the ASAP7 macros by the rule of the shared
blocks specification (section 2.3). The result for the product sizes is given
below. These figures are computed from that rule and have not been taken from
a synthesis run.

=================  ===============  ====================  ======  =======================
Bank               Words x bits     Macro                 Count   Per build
=================  ===============  ====================  ======  =======================
Antenna group      3,276 x 512      fakeram7_256x256      26      28 A banks
mf                 3,276 x 520      fakeram7_2048x39      28      28 banks
Soft symbols       3,276 x 512      fakeram7_256x256      26      28 banks
Exponent group     7,644 x 64       fakeregfile_128x64    60      A banks
Input FIFO         8 x 593          fakeregfile_32x46     13      1 bank
=================  ===============  ====================  ======  =======================

The large build uses 4,677 macros (15.3 mm^2 with halo) and the small build
3,101 macros (10.5 mm^2). The input FIFO of section 4.1 holds 4,744 bits,
above the 4,096-bit flop limit of ``zm_fifo``, so its entries are kept in
macros behind a two-entry flop prefetch buffer. A depth of six would keep it in
flops but leave no margin for a late answer.

The framer holds one register of the beat data for each region, loaded in
every cycle in which that region is the one being framed, and a bank takes its write
data from the register of its region. In the large build a register bit thus
drives the data pins of 52 macros, where a single register for all regions
would drive 1,456. The store likewise keeps one register of the ``soft_wr`` write
data for each soft-symbol bank, loaded on a write granted to its region.

4. Antenna stream
=================

4.1 Input FIFO
--------------

Every beat of ``ul`` passes through an input FIFO (``zm_fifo``, eight entries
of beat and ``last``), and the framing logic takes the beats from its head. A
beat taken at the port is at the head in the next cycle at the earliest.
``ul.ready`` is high while ``rst_n`` is high and the FIFO is not full. It is
the FIFO's registered room and depends on no input of the cycle, neither
``ul.valid`` nor ``ul.last`` nor ``ul.data.user``, which takes the framing
decisions of sections 4.4 and 6.1 off the port's timing path.

The framing logic refuses the head beat during the binding of a slot (section
4.3) and while a beat waits for its region (section 4.4). Such refusals fill
the FIFO first and reach ``ul.ready`` only when it is full. A refusal of R
consecutive cycles inside a run of back-to-back beats raises the occupancy to
R + 1, since the FIFO already holds one beat while beats flow through it, and
a full FIFO lowers ``ul.ready``. The depth must therefore be at least R + 2.
The binding takes R = 4 cycles when the answer comes two cycles after the
query is taken, as zm_sched gives it, so the eight entries also absorb an
answer up to two cycles later. The occupancy falls by one in every
cycle without a beat, so the idle gap after each symbol at the air-interface
pace empties the FIFO before the next slot start.

4.2 Framing and writing
-----------------------

The framing logic has the states below. In the rest of this section and in
section 6 a beat is taken when the framing logic takes it from the FIFO.

==========  ===================================================================  ============
State       Action                                                               Head taken
==========  ===================================================================  ============
IDLE        Out of reset and after the last beat of a slot. A beat without       1
            ``slot_start`` is dropped and reported as a stray beat, then
            DISCARD
DISCARD     Beats are dropped                                                    1
QUERY       ``query`` offers the slot number until it is taken                   0
ANSWER      ``answer`` is taken. Accept gives FIRST, drop gives DISCARD          0
FIRST       The slot-start beat, kept from IDLE, DISCARD or WRITE, is written    0
WRITE       Beats of the bound slot are written. A slot start gives QUERY        see 4.4
==========  ===================================================================  ============

In IDLE and DISCARD a beat with ``slot_start`` set is taken, kept in a
register and begins the binding in QUERY. In WRITE such a beat first ends the
bound slot as a framing error (section 6.1) and is then kept in the same way.
The slot-start beat is therefore taken before the answer, and no beat is taken
from the next cycle until the slot-start beat has been written.

A bound slot is written in stream order. The beat of group g, subcarrier k of
symbol s goes to row k of region (b, s), field "antenna group g", and when k
is a multiple of 12 its exponents go to word (14 b + s) x N/12 + k/12 of
exponent group g. Each beat is written to the RAM in the cycle after it is
taken. After group A-1 of symbol s the unit asserts ``symbol_done`` with
(b, s) in the cycle in which the last beat is written, and a read of that
region accepted in the same cycle or later returns the new data. After symbol
13 the state returns to IDLE.

4.3 Slot binding
----------------

The slot number of the slot-start beat is offered on ``query``. The scheduler
answers with ``accept`` and ``buffer``, or with ``accept`` low to drop the
slot. An accepted slot is reported as ``SLOT_ACCEPTED`` with its buffer and
number, and a dropped slot as ``SLOT_DROPPED``. A dropped slot is consumed at
one beat per cycle up to the next slot start and is not checked. The unit
makes no decision of its own on slot numbers, so a repeated or unknown number
is dropped only when the scheduler says so.

4.4 Region credits
------------------

The unit keeps one released bit per region. Reset sets all 28 bits. A release
input sets the bit of its region from the next cycle, and a release naming a
symbol above 13 is ignored. In WRITE the first beat of a symbol (group 0,
subcarrier 0) is taken only while the bit of its region is set, and taking it
clears the bit. The other beats of a symbol are taken without a check. The
slot-start beat in FIRST waits for the bit of symbol 0 in the same way.

In WRITE the head beat is taken when it is not the first of a symbol, when
its region is released, or when it is misframed (section 6.1). A misframed
beat is taken without its region, so this decision depends on the ``last``
and ``slot_start`` of the head beat through logic only. It drives the read
side of the FIFO and not ``ul.ready``.

The cost of a slot start is the binding round trip. From the cycle in which the
slot-start beat is taken, ``query`` is valid in the next cycle, and the second
beat of the slot can be taken two cycles after the answer. A slot start inside
a slot costs the same. The port keeps accepting beats during the round trip
while the FIFO has room, so the cost shows as FIFO occupancy, which the next
idle cycles of the stream remove. Within a slot the unit takes one beat per
cycle as long as the regions are released.

4.5 Slot events
---------------

At most one slot event is raised per cycle, in the cycle after its cause. The
kinds are listed below.

==================  =====  ===========================================================
Kind                Code   Raised when
==================  =====  ===========================================================
``SLOT_ACCEPTED``   0      The answer accepts the slot (``buffer`` is the answer's)
``SLOT_DROPPED``    1      The answer drops the slot (``buffer`` is not meaningful)
``SLOT_CORRUPT``    2      A bound slot has a framing error (``buffer`` and number of
                           the slot)
``SLOT_STRAY``      3      A beat without ``slot_start`` arrives in IDLE (``buffer``
                           and ``slot_num`` are zero)
==================  =====  ===========================================================

5. Memory ports
===============

5.1 Addresses and data
----------------------

All addresses are the packed records of section 2 with b the buffer, s the
symbol (0 to 13), k the subcarrier (0 to N-1), g the group (0 to A-1) and p the
PRB (0 to N/12-1). The data of each port is given below.

============  ======================  ===========================================================
Port          Address                 Data
============  ======================  ===========================================================
``ant_rd``    ``slot_beat_addr_t``    Antenna word of group g in row k of region (b, s)
``exp_rd``    ``slot_exp_addr_t``     Exponent word of group g and PRB p in bits 64g+63:64g,
                                      zero for g >= A
``mf_wr``     ``slot_row_addr_t``     ``mf_word_t`` written to row k of region (b, s)
``mf_rd``     ``slot_row_addr_t``     ``mf_word_t`` of row k of region (b, s)
``fb_mf_rd``  ``slot_row_addr_t``     ``mf_word_t`` of row k of region (b, s)
``soft_wr``   ``slot_row_addr_t``     ``soft_word_t`` written to row k of region (b, s)
``soft_rd``   ``slot_row_addr_t``     ``soft_word_t`` of row k of region (b, s)
============  ======================  ===========================================================

zm_mf reads the sample beats of an RE through ``ant_rd`` and the exponents of
its PRB once through ``exp_rd``, so the antenna port carries no exponents. In
the exponent word, antenna a's exponent is in bits 4a+3:4a. The read ports
take only reads and the write ports only writes. A request of the wrong kind is never granted and is flagged by the
checker, as is an address outside the ranges above.

5.2 Grants
----------

``gnt`` is combinational and low while ``rst_n`` is low. The rules below decide
between requests that meet on one bank in the same cycle.

=============================  ==============================================================
Case                           Outcome
=============================  ==============================================================
``ant_rd`` or ``exp_rd`` of a  Not granted while the region's released bit is set, or while
region                         the region is open for writing (its first beat written and its
                               ``symbol_done`` not yet raised)
``mf_wr`` and ``mf_rd`` on     ``mf_wr`` is granted and ``mf_rd`` waits
one region
``fb_mf_rd`` and ``mf_wr`` or  ``fb_mf_rd`` waits
``mf_rd`` on one region
``soft_wr`` and ``soft_rd``    ``soft_wr`` is granted and ``soft_rd`` waits
on one region
=============================  ==============================================================

Write ports are granted in every cycle. Requests on different regions never
wait for each other, so zm_mf can read one region at full rate while the
stream writes another.

5.3 Latency and order
---------------------

Read data is returned with ``rvalid`` exactly four cycles after the cycle in
which the read was granted, and a port's reads return in order. A write
granted in cycle t is in the RAM at the end of cycle t+1, and a read of the
same row granted in cycle t+1 or later returns the written word. The pipeline
of a read is: request registered, bank access, symbol select within each
buffer registered, buffer select registered. Reset empties the read pipelines,
so no read granted before a reset returns data after it.

6. Special cases
================

6.1 Framing errors
------------------

In WRITE and FIRST a beat is misframed when its ``last`` differs from
(k = N-1), or, in WRITE only, when it carries ``slot_start``. A misframed beat
is taken, is not written into the bound slot, and raises ``SLOT_CORRUPT`` for
that slot. After a ``last`` error the state becomes DISCARD, so beats are
dropped up to the next slot start.

A slot start inside a slot is the first beat of the next slot, as the
Interface Specification, section 4.4, requires. It raises ``SLOT_CORRUPT`` for
the bound slot in the cycle after it is taken, and the state becomes QUERY, so
its number is offered in that same cycle and the new slot is bound or dropped
by the scheduler like any other. Its ``last`` is judged only for the new slot,
in FIRST, where a ``last`` on this beat raises ``SLOT_CORRUPT`` for the new
slot after its ``SLOT_ACCEPTED``. The slot-start beat waits in FIRST for the
region of symbol 0 of its own buffer, not for the region that the interrupted
slot was about to open.

If the region of the interrupted symbol has received its first beat, it was
never announced by ``symbol_done``, so the unit sets its released bit again
in the cycle after the error. Regions of the slot that completed before the
error remain held until the scheduler releases them.

6.2 Stray beats and reset
-------------------------

Beats before any slot start, and beats between the end of a slot and the next
slot start, are dropped at one beat per cycle, and the first of each such run
raises ``SLOT_STRAY``.

Reset returns the framing to IDLE, empties the input FIFO, sets every
released bit and empties the read pipelines, but does not clear the RAMs.
Beats held in the FIFO are lost with their slot. ``ul.ready`` is low while
``rst_n`` is low and high in the first cycle after reset, so a slot-start beat
is accepted at the port in that cycle, taken by the framing logic in the next
and queried in the one after.

7. Verification
===============

7.1 Testbench
-------------

The testbench (``dv/tb/ingest``) drives the stream from ``stream.txt``, which
a Python generator writes together with the scheduler answers, a release plan
and the timing checks of the case. A small scheduler model in the testbench
answers each query after a random delay and issues each planned release a
given number of cycles after a given count of ``symbol_done`` events. After
the stream the testbench reads back every region that it holds through
``ant_rd`` and ``exp_rd``, with random idle cycles on both ports. A Python model of
sections 4 and 6 runs the same stream and answers, and the check script
compares the queries, slot events and ``symbol_done`` events in order and
every row and exponent word read back with the model. It also applies the
timing checks. The beats of a slot from the first beat of symbol 1 to its
last beat are accepted at the port in consecutive cycles when the source has
no gaps and the regions were released early. A beat waiting for a region is
taken by the framing logic in the cycle after its release reaches the unit.
The slot start after a reset is accepted at the port in the first cycle after
it. In the paced tests the port may not stall at all. The testbench counts the
cycles with ``ul.valid`` high and ``ul.ready`` low, and it follows the input
FIFO with its own list of the beats accepted at the port, emptied at reset, so
that it knows which beat the framing logic takes.

In some tests the mf, feedback mf and soft-symbol ports carry random writes
and reads on few regions during the stream, so that writes and reads meet on
one bank. Half of the time ``fb_mf_rd`` and ``soft_rd`` read the row whose
write was granted in the cycle before. The testbench checks every read
against its own record of the writes, and in these tests it requires at least
one feedback mf read, one such read right after an mf write and one right
after a soft-symbol write. With three regions or fewer it also requires that
``fb_mf_rd`` waited at least once for a first-pass access of its region. The bound
checkers assert that a region is opened only while released, that every write
follows the previous one in group and subcarrier order, that ``symbol_done``
follows exactly the last beat of the symbol, that a free region takes one beat
per cycle, that no bank sees two accesses in one cycle and that every request
address is legal. The ``zm_fifo`` checker on the input FIFO asserts its
occupancy, a stable head while it is refused and a low ready in reset. They also assert that a slot start taken in WRITE is offered
on ``query`` in the next cycle, and that ``fb_mf_rd`` never shares an mf bank
with another port in one cycle and is granted whenever no first-pass mf access
of its region is granted. The testbench has a cycle watchdog.

7.2 Tests
---------

The tests below are in ``dv/tb/ingest/tests.list`` and are run with
``python3 dv/scripts/run_tests.py -k ingest``. The tests with N = 48 set
``NUM_SUBCARRIER`` = 48, and the full tests send real groups of 3,276 beats.
The full large build instantiates about 5,000 macro models, and it is built
with ``--output-split-cfuncs 2000`` because its C++ otherwise compiled for
more than 30 minutes. The thirteen tests with N = 48 passed with the input
FIFO of section 4.1, and so did ``ingest_full_small`` and
``ingest_full_large`` (``--group long``). The full tests send their slots with
no idle cycle between them, so the round trips of successive slot starts add
up in the FIFO, and both counted 14 port stall cycles outside their line-rate
windows.

=====================  ========  =====  ==================================================================
Test                   Antennas  N      Contents
=====================  ========  =====  ==================================================================
ingest_basic           64        48     Stray beats before the first slot, five slots into alternating
                                        buffers, mf and soft-symbol traffic on three regions
ingest_drop            64        48     Dropped slot, repeated slot number answered as drop, stray beats
                                        after a complete slot
ingest_framing         64        48     Early ``last``, missing ``last``, ``last`` on the slot-start beat,
                                        each followed by a good slot. Slot starts inside a slot on the
                                        first beat of a later symbol and of a later group, on the second
                                        beat of the slot, mid-group, on the last beat of a group with
                                        ``last`` and mid-group with ``last``. Each begins the next slot,
                                        which is complete, corrupt by its ``last`` or dropped, and the
                                        last one begins the slot that is read back
ingest_backpressure    64        48     Regions released 150 and 90 cycles late, waits and resumption
ingest_gaps            64        48     Source gaps on half the beats, slow answers, mf and soft-symbol
                                        traffic on all regions
ingest_reset           64        48     Reset in symbol 5, slot start in the first cycle after reset
ingest_feedback        64        48     Two slots, 4,000 mf and soft-symbol operations on two regions,
                                        so that ``fb_mf_rd`` meets the first-pass mf ports
ingest_paced           64        48     Eight slots into alternating buffers, an idle gap of 60 cycles
                                        before every symbol, every answer two cycles late, no port stall
                                        allowed
ingest_small_basic     32        48     As ingest_basic
ingest_small_framing   32        48     As ingest_framing
ingest_small_reset     32        48     As ingest_reset
ingest_small_feedback  32        48     As ingest_feedback
ingest_small_paced     32        48     As ingest_paced
ingest_full_large      64        3276   Three full slots, line rate checked on each
ingest_full_small      32        3276   As ingest_full_large
=====================  ========  =====  ==================================================================

7.3 Measured figures
--------------------

The figures below were measured by the tests named in the table. The last
row comes from the top-level throughput run of the small build, eight slots
at the air-interface pace, which counts the cycles with ``s_axis_ul_tvalid``
high and ``s_axis_ul_tready`` low. That run still fails on its output period,
which is outside this unit. The read latency of section 5.3 is a property of
the pipeline. The tests check the order and contents of returned reads but do
not time them.

======================================  ======  ==========  ============================================
Figure                                  Target  Measured    Command
======================================  ======  ==========  ============================================
Beats per cycle within a slot, 64 ant   1       1           ``-k ingest_full_large``
Beats per cycle within a slot, 32 ant   1       1           ``-k ingest_full_small``
Port stall cycles, paced slots, 64 ant  0       0           ``-k ingest_paced``
Port stall cycles, paced slots, 32 ant  0       0           ``-k ingest_small_paced``
Port stall cycles, top level, small     0       0           ``--all -k top_throughput_small``
======================================  ======  ==========  ============================================
