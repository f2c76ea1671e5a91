The registers are reached through the APB4 subordinate port. Every register is 32 bits wide and
word aligned, and ``apb_paddr[1:0]`` is ignored. A transfer completes with zero wait states, so
``apb_pready`` is high in the access phase. The one exception is a transfer whose setup phase fell
in a cycle with ``rst_n`` low, which takes one wait state. ``apb_pslverr`` is always low and
``apb_pprot`` is ignored.

Writes honour ``apb_pstrb`` on every writable field, so a byte lane whose strobe is low keeps its
value. This also holds for the write-1-to-clear bits and the command bits of ``CTRL``, which act
only when the strobe of their byte is high. Writes to read-only registers and to unmapped offsets
are ignored, and unmapped offsets read as zero.

10.1 Register map
-----------------

The registers are listed below. Access types are RO (read only), RW (read and write) and W1C
(write one to clear). Bits not named in section 10.2 onwards read as zero and ignore writes.

.. table:: Register map

   ========  ====================  ======  ============  ===========================================
   Offset    Name                  Access  Reset         Contents
   ========  ====================  ======  ============  ===========================================
   0x000     ``ID``                RO      0x5a4d494d    Block identifier
   0x004     ``VERSION``           RO      see 10.2      Version and build parameters
   0x008     ``CTRL``              RW      0x00000000    Enable, flush, abort commands
   0x00c     ``STATUS``            RO      see 10.4      Ring halt flags, flush busy, idle
   0x010     ``INT_STATUS``        W1C     0x00000000    Interrupt status bits
   0x014     ``INT_ENABLE``        RW      0x00000000    Interrupt enable bits
   0x018     ``ERR_DETAIL``        RO      0x00000000    Captured AXI error
   0x01c     ``ERR_ADDR_LO``       RO      0x00000000    Address of the failing burst, bits 31:0
   0x020     ``ERR_ADDR_HI``       RO      0x00000000    Address of the failing burst, bits 63:32
   0x040     ``UL_RING_BASE_LO``   RW      0x00000000    Uplink job ring base, bits 31:6
   0x044     ``UL_RING_BASE_HI``   RW      0x00000000    Uplink job ring base, bits 63:32
   0x048     ``UL_RING_SIZE``      RW      0x00000000    Uplink job ring entries
   0x04c     ``UL_RING_HEAD``      RO      0x00000000    Uplink job ring consumer index
   0x050     ``UL_RING_TAIL``      RW      0x00000000    Uplink job ring producer index
   0x060     ``DL_RING_BASE_LO``   RW      0x00000000    Downlink job ring base, bits 31:6
   0x064     ``DL_RING_BASE_HI``   RW      0x00000000    Downlink job ring base, bits 63:32
   0x068     ``DL_RING_SIZE``      RW      0x00000000    Downlink job ring entries
   0x06c     ``DL_RING_HEAD``      RO      0x00000000    Downlink job ring consumer index
   0x070     ``DL_RING_TAIL``      RW      0x00000000    Downlink job ring producer index
   0x080     ``CPL_RING_BASE_LO``  RW      0x00000000    Completion ring base, bits 31:6
   0x084     ``CPL_RING_BASE_HI``  RW      0x00000000    Completion ring base, bits 63:32
   0x088     ``CPL_RING_SIZE``     RW      0x00000000    Completion ring entries
   0x08c     ``CPL_RING_HEAD``     RO      0x00000000    Completion ring producer index
   0x090     ``CPL_RING_TAIL``     RW      0x00000000    Completion ring consumer index
   0x0a0     ``SPILL_BASE_LO``     RW      0x00000000    Gram spill region base, bits 31:6
   0x0a4     ``SPILL_BASE_HI``     RW      0x00000000    Gram spill region base, bits 63:32
   0x0c0     ``RESID_BOUND``       RW      0x00000100    Residual bound of the inverter
   0x0c4     ``PIVOT_MIN``         RW      0x00000010    Minimum pivot of the inverter
   0x0c8     ``DL_SHARE``          RW      0x00000004    Guaranteed downlink share
   0x100     ``CNT_SLOT_CYCLES``   RO      0x00000000    Cycles of the last completed slot
   0x104     ``CNT_IN_STALL``      RO      0x00000000    Cycles of uplink input stall
   0x108     ``CNT_DROP_SLOTS``    RO      0x00000000    Dropped uplink slots
   0x10c     ``CNT_UL_JOBS``       RO      0x00000000    Completed uplink jobs
   0x110     ``CNT_DL_JOBS``       RO      0x00000000    Completed downlink jobs
   ========  ====================  ======  ============  ===========================================

10.2 Identification
-------------------

``ID`` reads 0x5a4d494d. The fields of ``VERSION`` are given below. The large build reads
0x10400001 and the small build 0x08200001.

.. table:: ``VERSION`` fields

   =======  ==============  ==========================================================
   Bits     Field           Meaning
   =======  ==============  ==========================================================
   15:0     ``VERSION``     Register map version, 0x0001
   23:16    ``NUM_ANT``     Antennas of the build
   31:24    ``NUM_LAYER``   Layers of the build
   =======  ==============  ==========================================================

10.3 Control
------------

``CTRL`` holds the enable bit and the abort tag and takes the flush and abort commands. Its fields
are given below.

.. table:: ``CTRL`` fields

   =======  ===============  ======  ====================================================
   Bits     Field            Access  Meaning
   =======  ===============  ======  ====================================================
   0        ``ENABLE``       RW      The job rings are fetched while this bit is set
   1        ``FLUSH``        RW      Writing 1 starts a flush. Reads 1 until it is complete
   2        ``ABORT_ALL``    W       Writing 1 aborts every job. Reads 0
   3        ``ABORT_TAG``    W       Writing 1 aborts the job whose tag is in ``TAG``. Reads 0
   15:8     ``TAG``          RW      Tag used by ``ABORT_TAG``
   =======  ===============  ======  ====================================================

An abort command is passed to the scheduler as a one-cycle request in the cycle after the write.
``ABORT_TAG`` uses the tag written in the same transfer when byte lane 1 is strobed, and the held
``TAG`` otherwise. Writing 0 to ``FLUSH`` has no effect. While a flush is in progress, writes of
``FLUSH``, ``ABORT_ALL`` and ``ABORT_TAG`` are ignored, but ``ENABLE`` and ``TAG`` are still
written.

Clearing ``ENABLE`` stops new descriptor fetches. Descriptors already requested from memory are
still validated and handed on, and the completion ring is written whatever the value of
``ENABLE``, so that jobs in flight can finish.

10.4 Status
-----------

``STATUS`` is read only. Its fields are given below. The reset value is 0x00000000 with the
``IDLE`` bit from the scheduler added.

.. table:: ``STATUS`` fields

   =======  ===============  =============================================================
   Bits     Field            Meaning
   =======  ===============  =============================================================
   0        ``UL_HALTED``    The uplink job ring is halted (equal to ``INT_STATUS.UlRingErr``)
   1        ``DL_HALTED``    The downlink job ring is halted (``INT_STATUS.DlRingErr``)
   2        ``CPL_HALTED``   The completion ring is halted (``INT_STATUS.CplRingErr``)
   3        ``FLUSH_BUSY``   A flush is in progress (equal to ``CTRL.FLUSH``)
   4        ``IDLE``         No work is left that can end without new input (rule below)
   =======  ===============  =============================================================

``IDLE`` is one when no job of either direction can end or progress without
a new descriptor, slot start or ``CTRL`` write, and no flush is in progress.
No uplink job is held and no uplink record waits, and every downlink job has
had its record written. A downlink job left after its record is an aborted
one that only waits for its slot to close or to start (section 13.1), and it
does not hold ``IDLE`` at zero once its channel table reads and weight work
have ended. The symbols of such a slot are still sent as zeros with ``error``
when its slot start arrives.

10.5 Interrupts
---------------

``INT_STATUS`` holds one bit per event, and ``INT_ENABLE`` has the same layout. An event sets its
bit, and writing 1 to a bit clears it. When a write clears a bit in the same cycle as an event
sets it, the bit stays set. The ``irq`` output is registered and is high one cycle after any bit
is set in both ``INT_STATUS`` and ``INT_ENABLE``. The bits are listed below.

.. table:: ``INT_STATUS`` and ``INT_ENABLE`` bits

   =====  =================  ==================================================================
   Bit    Name               Set when
   =====  =================  ==================================================================
   0      ``Completion``     A completion record has been written and ``CPL_RING_HEAD`` advanced
   1      ``UlRingErr``      The uplink job ring halts (AXI error on a descriptor read, or an
                             invalid ``UL_RING_SIZE`` while ``CTRL.ENABLE`` is set)
   2      ``DlRingErr``      The downlink job ring halts, for the same causes
   3      ``CplRingErr``     The completion ring halts (AXI error on a record write, or an
                             invalid ``CPL_RING_SIZE`` when a record is to be written)
   4      ``SlotDrop``       An uplink slot was dropped (section 4.2)
   5      ``InputErr``       An uplink framing error was found (section 4.4)
   6      ``DlErr``          A downlink framing or slot error was found (section 6)
   7      ``FlushDone``      A flush is complete
   =====  =================  ==================================================================

A ring error bit also halts its ring. Writing 1 to the bit resumes the ring. If the cause is still
present (for example an invalid size), the ring halts again at once and the bit is set again.

10.6 Error capture
------------------

``ERR_DETAIL``, ``ERR_ADDR_LO`` and ``ERR_ADDR_HI`` capture one AXI error response of SLVERR
or DECERR, from any read client or from either write source. The capture is held (``VALID``
set) and later errors do not replace it. Of two error responses, the one that counts first is
captured. An R beat counts in the cycle after its handshake and a B response in the cycle of its
handshake, and when both count in the same cycle the R beat is captured. Any write to
``INT_STATUS`` after which ``UlRingErr``, ``DlRingErr`` and ``CplRingErr`` are all clear releases
the capture, and the next error response is then captured. The released values stay readable
with ``VALID`` clear. The address is that of the first beat of the failing burst. The fields of
``ERR_DETAIL`` are given below.

.. table:: ``ERR_DETAIL`` fields

   =======  ===============  ================================================================
   Bits     Field            Meaning
   =======  ===============  ================================================================
   1:0      ``RESP``         AXI response code (2 SLVERR, 3 DECERR)
   4:2      ``SOURCE``       Read client of the burst, or 7 for a write (table below)
   8        ``WRITE``        The error was a write response
   31       ``VALID``        A capture is held
   =======  ===============  ================================================================

The source codes are listed below.

.. table:: Error sources

   ======  ===================================
   Code    Source
   ======  ===================================
   0       Uplink job ring
   1       Downlink job ring
   2       Uplink channel table
   3       Noise table
   4       Gram spill reload
   5       Downlink channel table
   7       Write (completion record or spill)
   ======  ===================================

For example, a SLVERR on a descriptor read of the uplink ring reads 0x80000002 and a DECERR on a
completion record write reads 0x8000011f.

10.7 Rings
----------

Each of the three rings has the five registers below, at offset 0x040 (uplink jobs), 0x060
(downlink jobs) and 0x080 (completions) plus the offset in the table.

.. table:: Ring registers

   ======  ============  ======  =======  ========================================================
   Offset  Name          Access  Bits     Meaning
   ======  ============  ======  =======  ========================================================
   +0x00   ``BASE_LO``   RW      31:6     Base address bits 31:6. Bits 5:0 read zero
   +0x04   ``BASE_HI``   RW      31:0     Base address bits 63:32
   +0x08   ``SIZE``      RW      31:0     Number of entries
   +0x0c   ``HEAD``      RO      15:0     Free-running index of the next entry to consume
                                          (job rings) or to write (completion ring)
   +0x10   ``TAIL``      RW      15:0     Free-running index written by software
   ======  ============  ======  =======  ========================================================

``SIZE`` is valid when it is a power of two from 2 to 65,536. Entry i of a ring is at
``BASE + (i mod SIZE) x E``, where E is 64 bytes for a job descriptor and 192 bytes for a
completion record. ``HEAD`` and ``TAIL`` are 16-bit and wrap from 0xffff to 0, and all index
arithmetic is modulo 65,536. Both indices are zero after reset, and software must write ``BASE``
and ``SIZE`` while the ring is idle.

**Job rings.** Software writes descriptors at index ``TAIL`` and then advances ``TAIL``. The ring
is empty when ``HEAD`` equals ``TAIL``. While ``CTRL.ENABLE`` is set, the ring is not halted and
no flush is in progress, the engine reads the descriptors from ``HEAD`` up to ``TAIL`` in bursts
of at most 16 that do not pass the end of the ring or a 4 KB boundary. Each descriptor is
validated (section 9.3, the checks up to ``REJ_FACTORS``) and handed to the scheduler with its
status, and ``HEAD`` advances by one when the scheduler takes it. A descriptor that fails
validation is still handed on, and the scheduler completes it with the rejection status. A new
``TAIL`` is used from the next fetch on. With a ``SIZE`` of 65,536 at most 65,535 descriptors can
be posted at once, because the indices cannot tell a full ring from an empty one.

**Completion ring.** The engine writes each completion record at index ``HEAD`` and advances
``HEAD`` once the write response has returned OKAY, then sets ``INT_STATUS.Completion``.
Software reads the records up to ``HEAD`` and then advances ``TAIL``. The engine writes only while
``HEAD - TAIL`` is below ``SIZE`` (and below 65,535), and otherwise holds the completion stream,
which in turn holds the jobs that are ending. A record may be split into two bursts where it
crosses a 4 KB boundary.

**Halts.** An AXI error on a descriptor read halts that job ring. ``HEAD`` stays on the failing
descriptor, descriptors of the failing burst are not handed on, and they are read again after the
ring is resumed. An AXI error on a completion write halts the completion ring. The record is kept
and written again at the same ``HEAD`` when the ring is resumed, so no record is lost.

10.8 Settings
-------------

The settings below are passed to the other units as they are written.

.. table:: Settings

   ==================  =======  ================================================================
   Register            Bits     Meaning
   ==================  =======  ================================================================
   ``SPILL_BASE_LO``   31:6     Gram spill region base bits 31:6 (section 9.7). Bits 5:0 read 0
   ``SPILL_BASE_HI``   31:0     Gram spill region base bits 63:32
   ``RESID_BOUND``     15:0     Residual bound of the inverter, unsigned with 16 fraction bits
                                (0x0100 is 2^-8). An inverse whose largest residual entry is above
                                it counts in ``residual_count``, and a Neumann result above it is
                                replaced by the exact inverse
   ``PIVOT_MIN``       15:0     Minimum pivot of the inverter, unsigned with 16 fraction bits
   ``DL_SHARE``        3:0      N of the guaranteed downlink share (section 14)
   ==================  =======  ================================================================

10.9 Counters
-------------

The counters are read only, 32-bit and reset to zero. The event counters stop at 0xffffffff. They
are listed below.

.. table:: Counters

   =====================  ======================================================================
   Register               Contents
   =====================  ======================================================================
   ``CNT_SLOT_CYCLES``    Length in cycles of the last completed uplink slot, as measured by the
                          scheduler
   ``CNT_IN_STALL``       Cycles in which ``s_axis_ul_tvalid`` was high and ``tready`` low
   ``CNT_DROP_SLOTS``     Uplink slots dropped (section 4.2)
   ``CNT_UL_JOBS``        Uplink completion records handed to the completion ring, rejections
                          included
   ``CNT_DL_JOBS``        Downlink completion records handed to the completion ring, rejections
                          included
   =====================  ======================================================================

10.10 Flush as seen in the registers
------------------------------------

A flush runs in three steps. First no new AR or AW request is issued, spill beats still owed to
accepted write bursts are sent with ``WSTRB`` low, and the engine waits for every R and B response.
A read that the engine has requested but not issued when the flush begins, or requests during the
flush, is answered inside the engine with zero data and never reaches memory. Then completion record writes
resume, so that the records of the jobs that the scheduler aborts reach the completion ring, and
the engine waits until the scheduler reports that it has handed on the last of them, that its table
reads have ended and that record has been written. Finally ``CTRL.FLUSH`` returns to zero and
``INT_STATUS.FlushDone`` is set. A flush therefore completes only when the completion ring can take
the records of the aborted jobs. Job ring fetching resumes after the flush if ``CTRL.ENABLE`` is
set, from the current ``HEAD``.
