=====================================
Shared building blocks (rtl/common)
=====================================

1. Design
=========

The shared blocks are the RAM wrappers, the FIFO, the share arbiter, the
complex multiplier and the two pipelined functions of a ``ufloat_t`` (the
reciprocal and the inverse square root). Every unit of the engine builds its
storage, queues and arithmetic from them. All blocks run on ``clk`` with the
synchronous active-low reset ``rst_n``. Valid and control state is reset, and
data registers and arrays are not.

The files are listed in compile order in ``rtl/common/common.f``. The
simulation models of the ASAP7 macros are in ``rtl/common/macros.f``, which is
read by simulation only, and the bound checkers are in
``rtl/common/common_checkers.f``.

The following table lists the blocks.

=============== ======================================================= =========
Module          Function                                                Latency
=============== ======================================================= =========
zm_ram_sp       Single-port RAM, flops or fakeram tiles                 1
zm_ram_1r1w     One-read one-write RAM, flops or fakeregfile tiles      1
zm_fifo         First-word fall-through FIFO with count                 1
zm_wrr_arb      Fixed priority with a guaranteed share for the last     0
zm_cmul         Exact complex product, optional conjugate of ``a``      2
zm_recip        Reciprocal of a ``ufloat_t``                            10
zm_rsqrt        Inverse square root of a ``ufloat_t``                   14
zm_max_tree     Largest of COUNT values, balanced compare tree          0
=============== ======================================================= =========

2. RAM wrappers
===============

2.1 Ports
---------

The single-port wrapper ``zm_ram_sp #(DEPTH, WIDTH)`` has the ports below.
``DEPTH`` must be at least 2.

=========== ====== ===================== ==============================================
Port        Dir    Width                 Meaning
=========== ====== ===================== ==============================================
clk         in     1                     Clock
rst_n       in     1                     Synchronous reset, active low
en          in     1                     Access this cycle
we          in     1                     Write when ``en`` is high, else read
addr        in     $clog2(DEPTH)         Word address, below ``DEPTH``
wdata       in     WIDTH                 Write data
rdata       out    WIDTH                 Read data
=========== ====== ===================== ==============================================

The 1R1W wrapper ``zm_ram_1r1w #(DEPTH, WIDTH)`` has the ports below.

=========== ====== ===================== ==============================================
Port        Dir    Width                 Meaning
=========== ====== ===================== ==============================================
clk         in     1                     Clock
rst_n       in     1                     Synchronous reset, active low
wr_en       in     1                     Write ``wr_data`` to ``wr_addr``
wr_addr     in     $clog2(DEPTH)         Write address, below ``DEPTH``
wr_data     in     WIDTH                 Write data
rd_en       in     1                     Read ``rd_addr``
rd_addr     in     $clog2(DEPTH)         Read address, below ``DEPTH``
rd_data     out    WIDTH                 Read data
=========== ====== ===================== ==============================================

2.2 Operation
-------------

Read data appears in the cycle after the read (``en && !we``, or ``rd_en``)
and is held until the next read, whatever is written in between. A read and a
write of the same address in one cycle of ``zm_ram_1r1w`` return the old data.
The arrays are not reset, so a word that was never written reads as unknown
content. An address at or above ``DEPTH`` is illegal and is flagged by the
checker.

2.3 Mapping to flops and macros
-------------------------------

An array of at most 4,096 bits (``DEPTH * WIDTH <= 4096``) is built from flops
inside the wrapper. A larger array is tiled from the PDK's macros. The
single-port wrapper uses fakeram macros and the 1R1W wrapper uses fakeregfile
macros. For each candidate macro of D words by W bits the wrapper computes

    rows = ceil(DEPTH / D), columns = ceil(WIDTH / W),
    cost = rows * columns * footprint,

where the footprint is the macro area including the 2 um placement halo on
every side, and it picks the candidate with the smallest cost (the first in
table order on a tie). The choice is made at elaboration from the parameters.

The candidates are given in the following table, in table order.

==================== ======= ====== =============== =============== ============
Macro                Words   Bits   Size (um)       Cost (um^2)     Wrapper
==================== ======= ====== =============== =============== ============
fakeram7_256x256     256     256    33.25 x 84.00   3,278           zm_ram_sp
fakeram7_64x256      64      256    33.25 x 46.80   1,892           zm_ram_sp
fakeram7_2048x39     2,048   39     20.33 x 166.60  4,151           zm_ram_sp
fakeram7_128x64      128     64     16.72 x 21.60   530             zm_ram_sp
fakeram7_256x32      256     32     8.36 x 42.00    569             zm_ram_sp
fakeregfile_128x64   128     64     8.36 x 33.60    465             zm_ram_1r1w
fakeregfile_64x64    64      64     8.36 x 28.00    396             zm_ram_1r1w
fakeregfile_32x46    32      46     6.08 x 16.80    210             zm_ram_1r1w
==================== ======= ====== =============== =============== ============

The word address is split into a macro address (the low log2(D) bits) and a
row number (the bits above). Every macro of a row shares the row's chip
enable, and column c holds data bits ``c*W`` to ``c*W+W-1``. Bits above
``WIDTH`` in the last column are written as zero and never read. The row of a
read is registered with it, and the read data is taken from that row through
a multiplexer after the macro outputs, in the same cycle. Every macro has a
clock-to-output delay of 218 ps in its LIB file, and the multiplexer adds
about log2(rows) levels, so callers of a wrapper with many rows should
register ``rdata`` before further logic.

The following table gives examples of the mapping. These are the sizes that
the RAM test runs.

=============== ============ ==================== ====== ========
Wrapper         DEPTH x W    Built from           Rows   Columns
=============== ============ ==================== ====== ========
zm_ram_sp       64 x 32      flops                1      1
zm_ram_sp       600 x 300    fakeram7_128x64      5      5
zm_ram_sp       512 x 512    fakeram7_256x256     2      2
zm_ram_sp       2048 x 39    fakeram7_2048x39     1      1
zm_ram_sp       64 x 512     fakeram7_64x256      1      2
zm_ram_sp       1000 x 32    fakeram7_256x32      4      1
zm_ram_1r1w     32 x 64      flops                1      1
zm_ram_1r1w     300 x 100    fakeregfile_128x64   3      2
zm_ram_1r1w     64 x 128     fakeregfile_64x64    1      2
zm_ram_1r1w     32 x 184     fakeregfile_32x46    1      4
=============== ============ ==================== ====== ========

2.4 Read hold and write staging
-------------------------------

The LIB files state no value for a macro's output after a write, nor a result
for a read and a write of one address in the same cycle. The wrappers do not
depend on either.

In the single-port wrapper the macro output is used only in the cycle after a
read. In that cycle it is also copied into a hold register, and ``rdata``
shows the hold register in later cycles.

In the 1R1W wrapper every write is staged in a register for one cycle and
written to the macros in the next cycle. A read whose address equals the
staged address is served from the staging register and not from the macros.
One side register holds either that bypassed word or the last read result, so
the extra storage is two words of ``WIDTH`` flops. With the staging, a read in
the cycle of a write to the same address returns the old data, and a read in
the cycle after it returns the new data, as for the flop array. The 1R1W
wrapper has no restriction on addresses or on the timing of reads and
writes.

2.5 Macro connection and simulation models
------------------------------------------

The pins are connected as follows. ``clk`` drives ``clk`` of a fakeram and both
``rclk`` and ``wclk`` of a fakeregfile. ``ce_in``, ``we_in``, ``ren_in`` and
``wen_in`` are taken as active high, and ``wmask_in`` is tied high with the
meaning "write this bit". The LIB files do not state the polarity, so it must
be confirmed against the memory compiler's views of the real macros.

The models in ``rtl/common/macros/`` have the macros' module and pin names.
A fakeram model returns the addressed word one cycle after a read and makes
its output unknown after a write. A fakeregfile model writes the masked bits
and returns unknown data for a read of the address being written in the same
cycle. Both pessimistic cases are there to show that the wrappers do not rely
on the output after a write or on the collision result.

For place and route, ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS`` must list the
LEF and LIB files of every macro of section 2.3 that a build uses. Yosys
elaborates a wrapper with macros when the macros' LIB files are read first
with ``read_liberty -lib`` and ``read_slang`` is given ``--extern-modules``.
Simulation and lint read the models through ``rtl/common/macros.f``.

3. FIFO
=======

3.1 Ports
---------

``zm_fifo #(WIDTH, DEPTH)`` has the ports below.

=========== ====== ======================= ===========================================
Port        Dir    Width                   Meaning
=========== ====== ======================= ===========================================
clk         in     1                       Clock
rst_n       in     1                       Synchronous reset, active low
in_valid    in     1                       Entry offered
in_ready    out    1                       Not full and not in reset
in_data     in     WIDTH                   Entry
out_valid   out    1                       Not empty
out_ready   in     1                       Head taken
out_data    out    WIDTH                   Head entry
count       out    $clog2(DEPTH+1)         Entries held
=========== ====== ======================= ===========================================

3.2 Operation
-------------

An entry is pushed when ``in_valid && in_ready`` and popped when
``out_valid && out_ready``. A push and a pop can happen in the same cycle.
``in_ready`` is ``rst_n && !full``, so nothing is accepted during reset and a
push in the first cycle after reset is accepted. The ``rst_n`` input therefore
has a combinational path to ``in_ready``. ``count`` is registered and follows
``count + push - pop``. ``out_valid`` equals ``count != 0`` and the head is in
``out_data`` whenever ``out_valid`` is high, so an entry pushed into an empty
FIFO is visible in the next cycle. Reset empties the FIFO and drops its
contents.

Because ``in_ready`` is low when full, a full FIFO does not take a push in a
cycle where it pops. A one-entry FIFO therefore moves at most one entry every
two cycles, and a FIFO of two or more entries sustains one entry per cycle.

3.3 Storage
-----------

A FIFO of at most 4,096 bits (``DEPTH * WIDTH <= 4096``) keeps its entries in
flops and shows the head through a read-pointer multiplexer. A larger FIFO
keeps them in a ``zm_ram_1r1w`` of ``DEPTH`` words, which is tiled from
fakeregfile macros, with a two-entry prefetch buffer of flops in front of the
output. The buffer is refilled from the RAM one cycle ahead of need, and a
push goes straight into the buffer when the RAM holds nothing and the buffer
has room behind any word returning from the RAM. The behaviour at the ports is
the same for both kinds of storage.

4. Share arbiter
================

4.1 Ports
---------

``zm_wrr_arb #(NUM_REQ = 3, SHARE_WIDTH = 4)`` has the ports below. Let L be
``NUM_REQ - 1``, the guaranteed requester.

=========== ====== ================= =================================================
Port        Dir    Width             Meaning
=========== ====== ================= =================================================
clk         in     1                 Clock
rst_n       in     1                 Synchronous reset, active low
request     in     NUM_REQ           Requests, index 0 has the highest priority
advance     in     1                 The granted request was taken this cycle
share       in     SHARE_WIDTH       N, the guaranteed share of requester L
suspend     in     1                 Guarantee off, pure priority
grant       out    NUM_REQ           One-hot or zero, combinational
=========== ====== ================= =================================================

4.2 Operation
-------------

The arbiter keeps one counter P, the number of grants taken by requesters
other than L while L waits. Let N' be ``share``, or 1 when ``share`` is zero.
L waits while ``request[L]`` is high and ``suspend`` is low.

The grant in a cycle is formed as follows:

* If L waits and P >= N' - 1, the grant goes to L.
* Otherwise it goes to the lowest index whose request is high, or to no one.

P is updated at the clock edge as follows:

* P is cleared when L does not wait, or when ``advance`` is high and L holds
  the grant.
* Otherwise P increments when ``advance`` is high and another requester holds
  the grant. P saturates at its maximum value.
* In all other cases P holds.

So while L waits and the guarantee is on, at most N' - 1 grants in a row are
taken by the others, and N = 1 gives L every grant. A grant that is not taken
(``advance`` low) does not count. Raising ``suspend`` clears P, and the count
starts again from zero when ``suspend`` falls.

5. Complex multiplier
=====================

``zm_cmul #(CONJ_A = 0, TAG_WIDTH = 1)`` has the ports below.

=========== ====== ============= =====================================================
Port        Dir    Width         Meaning
=========== ====== ============= =====================================================
clk         in     1             Clock
rst_n       in     1             Synchronous reset, active low
in_valid    in     1             Operands valid
in_tag      in     TAG_WIDTH     Carried to ``out_tag``
a           in     cplx16_t      First operand
b           in     cplx16_t      Second operand
out_valid   out    1             Result valid, two cycles after ``in_valid``
out_tag     out    TAG_WIDTH     Tag of the result
out_re      out    33, signed    Real part
out_im      out    33, signed    Imaginary part
=========== ====== ============= =====================================================

The four products ``a.re*b.re``, ``a.im*b.im``, ``a.re*b.im`` and
``a.im*b.re`` are registered in the first stage and summed in the second. With
``CONJ_A = 0`` the result is ``a*b``, with ``out_re = re*re - im*im`` and
``out_im = re*im + im*re``. With ``CONJ_A = 1`` it is ``conj(a)*b``, with
``out_re = re*re + im*im`` and ``out_im = re*im - im*re``. The results are
exact for every operand, including -32768. The multipliers are fed directly
from the ports, so ``a`` and ``b`` should come from registers.

6. Maximum tree
===============

``zm_max_tree #(COUNT, WIDTH, SIGNED)`` returns the largest of ``COUNT`` values
of ``WIDTH`` bits, compared as signed numbers when ``SIGNED`` is set. It is
combinational. The values are compared in pairs over ceil(log2(COUNT)) levels,
so the depth of a 64-value maximum is six compares rather than 63. Leaves beyond
``COUNT`` hold the smallest value of the range and never win. zm_mf_array uses
it for the exponent maximum over the antennas, and zm_inv for the largest
Y row exponent and the largest output norm over the active layers.

7. Reciprocal and inverse square root
=====================================

7.1 Ports
---------

``zm_recip #(TAG_WIDTH = 1)`` and ``zm_rsqrt #(TAG_WIDTH = 1)`` have the same
ports, listed below. Each accepts one input per cycle, with or without gaps.
The latency is fixed and is given by the localparam ``LATENCY`` in the
parameter list: 10 for ``zm_recip`` and 14 for ``zm_rsqrt``.

=========== ====== ============= =====================================================
Port        Dir    Width         Meaning
=========== ====== ============= =====================================================
clk         in     1             Clock
rst_n       in     1             Synchronous reset, active low
in_valid    in     1             Input valid
in_tag      in     TAG_WIDTH     Carried to ``out_tag``
in_value    in     ufloat_t      Any mantissa, zero allowed
out_valid   out    1             Result valid, ``LATENCY`` cycles after ``in_valid``
out_tag     out    TAG_WIDTH     Tag of the result
out_value   out    ufloat_t      Result, mantissa normalized (bit 15 set)
out_zero    out    1             The input mantissa was zero
=========== ====== ============= =====================================================

A ``ufloat_t`` with mantissa M and exponent X has the value M * 2^(X-15).

7.2 Notation
------------

All quantities are unsigned integers unless marked signed. ``>>`` is a shift
right that rounds towards minus infinity (an arithmetic shift for signed
values), and ``~P`` is the bitwise complement of P. Bits
``[a:b]`` of a value are ``(value >> b) mod 2^(a-b+1)``, read as signed where
stated. No step rounds unless it says so.

7.3 Normalization and special cases
-----------------------------------

If M is zero, the result is mantissa ``0xffff`` and exponent 127 with
``out_zero`` high, for both functions. Otherwise ``out_zero`` is low and the
input is normalized:

    s = number of leading zeros of the 16-bit M (0 to 15),
    m = M << s (a 16-bit value with bit 15 set),
    e = X - s (signed, -143 to 127).

The input value is then m * 2^(e-15), and both algorithms read ``m`` with
``f = m / 2^15`` in [1, 2).

7.4 Seed tables
---------------

Both seed tables are indexed by the six bits ``i = m[14:9]``. Entry i of the
reciprocal table is

    R[i] = floor(2^22 / (65 + i)).

Each entry is below 1/f for every f of its interval, so every iterate of the
reciprocal stays below the true value. The inverse square root table has 128
entries, indexed by ``64*o + i``, where o is the exponent parity of section
6.6. With ``g_low = 2^o * (1 + i/64)`` and ``g_high = 2^o * (1 + (i+1)/64)``
the entry is

    Q[64*o + i] = min(floor(2^16 * sqrt(2 / (g_low + g_high)) + 1/2), 0xffff).

The tables are constant modules (``zm_recip_seed``, ``zm_rsqrt_seed``) written
by ``rtl/common/gen_tables.py``.

7.5 Reciprocal
--------------

The result is found as y, an approximation of 2^16 / f. With Y = y / 2^16,
each of the two Newton steps computes Y' = Y + Y * (1 - f*Y). All products
are 16 x 16 bits.

=========== ==================================================================
Stage       Operation
=========== ==================================================================
1           s and the zero flag
2           m and e
3           y0 = R[m[14:9]]
4           r1 = bits [24:9] of ~(m * y0)
5           t1 = y0 * r1
6           y1 = y0 + (t1 >> 22)
7           r2 = bits [19:4] of ~(m * y1)
8           t2 = y1 * r2
9           q = ((y1 << 8) + 128 + (t2 >> 19)) >> 8
10          Result mantissa and exponent
=========== ==================================================================

Because m * y0 and m * y1 are below 2^31, bits [30:0] of ~(m*y) equal
2^31 - 1 - m*y, the residual of the step scaled by 2^31. The residual of the
first step is below 2^25 and that of the second below 2^20, so r1 and r2 are
the residuals shifted right by 9 and 4 without loss of their upper bits. y1 is
below 2^16. The constant 128 rounds the sum to 16 bits, half up.

The result is formed in stage 10:

* If q >= 2^16, the mantissa is ``0x8000`` and the exponent is -e.
* Otherwise the mantissa is q and the exponent is -e - 1.
* If that exponent is above 127, the result saturates to mantissa ``0xffff``
  and exponent 127, with ``out_zero`` low. The exponent is never below -128.

7.6 Inverse square root
-----------------------

The exponent parity is ``o = e mod 2`` (bit 0 of e) and the half exponent is
``h = e >> 1``. For odd e the mantissa is read as 2f, so the value is
g * 2^(2h) with g = f for even e and g = 2f for odd e, and g lies in [1, 4).
The result is found as y, an approximation of 2^16 / sqrt(g). With
Y = y / 2^16, each of the two Newton steps computes
Y' = Y + Y * (1 - g*Y^2) / 2.

One step with input y and shift k is made of the following operations:

=========== ==================================================================
Operation   Definition
=========== ==================================================================
Square      S = y * y
Round       w = (S + 2^15) >> 16 for even e, and
            w = min((S + 2^14) >> 15, 0xffff) for odd e
Residual    P = m * w, d = bits [k+15:k] of ~P, read as a signed 16-bit value
Product     t = (y >> 1) * d, a signed product
=========== ==================================================================

P is below 2^32, and bits [31:0] of ~P with bit 31 inverted, read as a signed
32-bit value, equal 2^31 - 1 - P, the residual scaled by 2^31. The residual is
within +-2^25 in the first step and within +-2^19 in the second, so d keeps its
sign and upper bits.

The pipeline is given in the following table.

=========== ==================================================================
Stage       Operation
=========== ==================================================================
1           s and the zero flag
2           m and e
3           y0 = Q[64*o + m[14:9]], o and h
4 to 7      First step from y0 with k = 10 (square, round, residual, product)
8           y1 = min(max(y0 + (t >> 21), 0), 0xffff)
9 to 12     Second step from y1 with k = 4
13          q = ((y1 << 8) + 128 + (t >> 19)) >> 8
14          Result mantissa and exponent
=========== ==================================================================

The result is formed in stage 14:

* If q >= 2^16, the mantissa is ``0x8000`` and the exponent is -h.
* Otherwise the mantissa is q and the exponent is -h - 1.

The exponent lies between -64 and 72, so no saturation is needed.

7.7 Accuracy
------------

The requirement is a mantissa within 1 LSB of the exactly rounded result over
every normalized mantissa and both exponent parities. The error is measured
in LSBs of the exactly rounded result, which is computed in float64 with
round half up. The sweep of the tests ``common_recip`` and ``common_rsqrt`` is
every 16-bit mantissa with exponents 0 and 1, plus 265 mantissas at each of the
exponents -128, -127, -113, -112, 62, 63, 126 and 127 (133,192 inputs). The
following table gives the measured results.

================================= ============== ==============
Figure                            zm_recip       zm_rsqrt
================================= ============== ==============
Zero inputs                       10             10
Saturated results                 199            0
Exactly rounded                   132,869        115,771
Off by 1 LSB                      114            17,411
Off by more than 1 LSB            0              0
Largest distance from exact value 0.501 LSB      0.835 LSB
================================= ============== ==============

The inverse square root is limited by the rounding of y^2 to 16 bits in each
step, which can move the result by up to about 0.35 LSB before the final
rounding.

8. Checkers
===========

The bound checkers are listed in ``rtl/common/common_checkers.f``. Each file
ends with its ``bind`` statement to every instance of its block. The following
table lists their properties.

===================== ===========================================================
Checker               Properties
===================== ===========================================================
zm_ram_sp_checker     ``en`` known, ``we`` and ``addr`` known when ``en``,
                      ``addr < DEPTH`` when ``en``
zm_ram_1r1w_checker   ``wr_en`` and ``rd_en`` known, ``wr_addr < DEPTH`` when
                      ``wr_en``, ``rd_addr < DEPTH`` when ``rd_en``
zm_fifo_checker       ``in_ready`` low in reset, ``count <= DEPTH``, no push when
                      full, no pop when empty, ``in_ready`` equals
                      ``count != DEPTH``, ``out_valid`` equals ``count != 0``,
                      count follows push and pop, head stable and known while
                      stalled, count equal to pushes minus pops, and a push
                      picked at random returned by the pop of its own number
zm_wrr_arb_checker    Grant one-hot or zero and only to a requester, some grant
                      whenever there is a request, fewer than N' grants to others
                      while L waits with the guarantee on, and the grant to L
                      once N' - 1 have passed
===================== ===========================================================

9. Verification
===============

The tests are listed in ``dv/tb/common/tests.list`` and run with
``python3 dv/scripts/run_tests.py -k common``. They use fixed seeds, start from
random initial state with assertions on, and have a cycle watchdog. The
following table lists them. All six pass.

=============== =================================================================
Test            Content
=============== =================================================================
common_ram      Both wrappers at the sizes of section 2.3, 4,000 random reads and
                writes each against a shadow array. The read-during-write rule of
                the 1R1W wrapper is checked with reads of the written address and
                of the address written in the previous cycle, and the read hold
                of ``rdata`` across later writes.
common_fifo     Depths 1, 5 and 8 in flops and 100 and 128 in RAM. Random push
                and pop with backpressure, fill to full, drain to empty, full-rate
                throughput, reset in mid-traffic, and a push in the first cycle
                after each reset, against a queue model.
common_arb      2, 3 and 5 requesters. Random requests with suspension for every
                share from 0 to 15, the grant compared with a reference every
                cycle, the exact share N' - 1 under full load, and no grant to L
                while suspended.
common_cmul     Both ``CONJ_A`` values. All 1,296 combinations of the corner
                values -32768, -32767, -1, 0, 1 and 32767 and 20,000 random
                operand pairs, against 64-bit products in the testbench, with
                latency and tag checked.
common_recip    The sweep of section 6.7 with random input gaps. A post command
                checks the error bound against float64 and compares every result
                with a bit-true model written from section 6.
common_rsqrt    As common_recip, for the inverse square root.
=============== =================================================================

Lint with ``verilator --lint-only -Wall`` and with ``slang`` is clean for every
block, at its default parameters and at flop and macro sizes of the RAM
wrappers and the FIFO, with the package, the interfaces, the macro models and
the checkers. Yosys finds no latch, combinational loop, undriven or multiply
driven net in any block at those sizes.

10. Implementation figures
==========================

The arithmetic blocks were taken through synthesis, floorplan, placement and
clock tree synthesis of the OpenROAD flow on ASAP7, each as its own top with
``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=<config> synth floorplan place
cts``. The configuration used ``SYNTH_HDL_FRONTEND = slang``,
``SYNTH_ARGS = -noabc``, ``CORNER = WC``, ``CORE_UTILIZATION = 40`` and
``PLACE_DENSITY = 0.6``. The constraints were a 2,034 ps clock on ``clk`` and
input and output delays of 10% of the period on every other port except
``rst_n``. The slacks below are from the flow's report after clock tree
synthesis, at the slow corner, with placement parasitics and no routing. Cells
and area are from synthesis.

================ ======= ============ ======= ============ ============ =====================================
Block            Cells   Area (um^2)  Flops   Setup slack  Hold slack   Worst setup path
================ ======= ============ ======= ============ ============ =====================================
zm_recip         7,107   900          462     +648 ps      +98 ps       Seed register to first residual
zm_rsqrt         10,909  1,374        719     +557 ps      +96 ps       Seed register to first square
zm_cmul          8,070   974          198     +389 ps      +103 ps      Input port ``a`` to product register
================ ======= ============ ======= ============ ============ =====================================

The RAM wrappers, the FIFO and the arbiter were not run through the flow, so
the read-return path of section 2.3 is not measured. Routing and the fast
corner were not run.
