=====================
Zlarin-MIMO Synthesis
=====================

1. Design
=========

The engine is synthesized unit by unit with the stock OpenROAD flow on the ASAP7
platform, at the engine clock of 491.52 MHz (a period of 2,034 ps). The large build
does not fit one Yosys run in the 24 GB of the build machine, so every run takes one
unit. Yosys reads the RTL through the slang front end, and the fakeram and
fakeregfile macros behind ``zm_ram_sp`` and ``zm_ram_1r1w`` enter as black boxes from
their Liberty views. Every unit uses the same flow settings and the same SDC.

A unit with interface ports is synthesized inside a shell with flat ports
(``syn/<unit>_flat.sv``). The shell instantiates one interface per stream or RAM port
and connects its signals to ports of the same name, so it holds no logic and the ports
of the netlist are those of the unit. The shells share one macro per kind of port
(``syn/zm_flat_ports.svh``), which declares the interface and ties each of its
signals to the shell port ``<port>_<signal>``. A shell port takes the name of the unit
port, with ``rd``, ``wr``, ``fb``, ``exp`` and ``ant`` written out as ``read``,
``write``, ``feedback``, ``exponent`` and ``antenna``.

The files of the synthesis are listed below.

======================  ============================================================
File                    Content
======================  ============================================================
syn/config.mk.in        Flow settings, shared by every run
syn/constraints.sdc     Clock and port delays, shared by every run
syn/leaves.txt          Leaf blocks of each unit and their parameter sets
syn/synth.sh            Configuration, flow runs, memory guard and timing
syn/leaf_sta.tcl        Internal paths and timing model of one leaf block
syn/bind_leaves.py      Leaf instances of the unit bound to their runs
syn/sta.tcl             Setup timing of the unit at the slow corner
syn/summary.py          Figures of one unit
syn/zm_flat_ports.svh   Interfaces tied to flat ports, shared by the shells
syn/zm_<unit>_flat.sv   Flat-port shell of one unit, for every unit but ``zm_top``
======================  ============================================================

2. Leaf Blocks
==============

The flow flattens a unit before technology mapping, so the cell mapper gets the
whole unit as one netlist. For ``zm_mf`` and ``zm_inv`` that netlist holds more than
a thousand 16x16 multipliers, and no flattened run of either unit reached a netlist
(section 7.4). The slang front end gives every instance a module of its own, so
keeping the hierarchy would map each copy again and save no work.

The repeated blocks of a unit are therefore synthesized once for each parameter set
they are used with, and the unit is synthesized with them as black boxes
(``SYNTH_BLACKBOXES``). Every run uses the flow settings of section 4 and maps its
design flat. The leaf blocks are listed below.

=========  =======================  ==========  =============================================
Unit       Leaf block               Instances   Parameter sets
=========  =======================  ==========  =============================================
zm_mf      ``zm_cmul``              256         One, conjugated first operand
zm_inv     ``zm_inv_product_lane``  32          One, an output column of a product engine
zm_inv     ``zm_inv_ldl_lane``      256         One, a lane of an LDL^H row update
zm_inv     ``zm_recip``             16          One, the pivot reciprocal of an LDL^H stage
zm_inv     ``zm_inv_neumann``       1           One, two product engines
zm_inv     ``zm_inv_form``          1           One
zm_inv     ``zm_inv_yscale``        1           One
zm_inv     ``zm_inv_resid``         1           One
zm_dfe     ``zm_cmul``              256         Two, plain operands for the 136 entries on
                                                and above the diagonal, conjugated first
                                                operand for the 120 below it
zm_ingest  ``zm_ram_sp``            168         Two, 3,276 words of 512 bits (antenna and
                                                soft-symbol banks) and of 520 bits (mf
                                                banks)
zm_ingest  ``zm_ram_1r1w``          5           Two, 7,644 words of 64 bits (exponent
                                                store) and 8 words of 593 bits (input FIFO)
zm_gram    ``zm_cmul``              64          One, conjugated first operand
zm_prec    ``zm_cmul``              256         One, plain operands
zm_dlw     ``zm_cmul``              64          One, plain operands
zm_demap   ``zm_demap_llr``         8           One, the LLR codes of one sample
zm_demap   ``zm_demap_soft``        8           One, the soft symbol of one sample
=========  =======================  ==========  =============================================

The single blocks of ``zm_inv`` are leaf blocks as well, so that no one run holds
the whole unit. The RAM wrappers of ``zm_ingest`` are leaf blocks because their
read multiplexers make up most of the unit, whose flattened run did not fit the
memory guard (section 6.2). The cell count and area of the unit add the figures of
one leaf netlist for each of its instances. The timing of section 5 covers the paths inside each leaf, between
leaf instances and through the rest of the unit.

A leaf is mapped without the constants and unused outputs that its instances have in
the unit, and no logic moves across its ports. The figures are therefore an upper
bound of what the flattened unit would give.

3. Running
==========

One unit is synthesized with the command below. ``BUILD`` is ``large`` (the default)
or ``small``.

.. code-block:: sh

   make synth UNIT=zm_inv BUILD=large

The work is done in ``build/synth/<unit>-<build>``, with one folder for each leaf
parameter set and one for the unit, each holding its generated ``config.mk``, the
flow's folders and the netlist. With ``ZM_TIMING_ONLY=1`` the command times the
netlists of the last runs again, without running the flow. Every run takes the sources of ``rtl/zm_<build>.f``
without the top level and the macro models of ``rtl/common/macros.f``. The unit run
adds its shell, which is the top module. The build's ``NUM_ANT`` and ``NUM_LAYER``
are passed to each top module that declares them, and a leaf also gets the parameters
listed for it in ``syn/leaves.txt``. The timing models, the timing reports and the
summary are written to the unit's folder.

Before the first flow run the shell is elaborated with slang, and the command fails
when the shell does not elaborate or draws a warning, such as a unit port left without
a connection. Yosys leaves an unconnected input undriven and removes the logic behind
it, so a run of such a shell would give the figures of a smaller design.

The flow is asked for the netlist (``1_2_yosys.v``) and not for its database, which
is a layout input and whose reader takes no parameters on a black-box instance. The
command fails when a flow run, a timing run or the summary fails.

A flow run is stopped, and the command fails, when the resident memory of its
processes exceeds the guard ``SYNTH_MEMORY_LIMIT_KB`` of the Makefile, in kB. Several
builds share the machine's 24 GB, so the guard is 7 GB unless it is raised on the
command line, as below.

.. code-block:: sh

   make synth UNIT=zm_dft BUILD=large SYNTH_MEMORY_LIMIT_KB=11000000

The flow refuses any inferred memory of more than 4,096 bits, and it counts the
constant tables that Yosys turns into read-only memories. The constant tables of
``zm_dft`` give 44 of them, the largest 512 words of 32 bits, so its first run stopped
at that check after 1.4 minutes. The flow settings therefore raise the limit to 16,384
bits (``SYNTH_MEMORY_MAX_BITS`` in ``syn/config.mk.in``) for every run. A memory over
4,096 bits with a write port then passes as flops, so the memory list of a run
(``mem.json``) is read for such memories. ``zm_dft`` and ``zm_ingest`` have
none. ``zm_gram`` has three, of two or three words each, which its RTL holds in
registers. They are the slot registers ``slot_plain`` and ``slot_weighted`` of
``zm_gram_array`` (3 words of 4,096 bits each) and the two-word prefetch buffer of the
result FIFO of ``zm_gram_store`` (2 words of 2,081 bits). ``zm_prec`` has one, the
two-word operand register ``operand_weight`` of ``zm_prec_array`` (2 words of 4,096
bits with 3 write ports), and ``zm_dlw`` has none. With the flow's own limit the flow
would have refused ``zm_gram`` and ``zm_prec``.

The summary holds the fields below.

========================  ==========================================================
Field                     Meaning
========================  ==========================================================
cells                     Standard cells and macros of the unit
area_um2                  Cell and macro area from the Liberty views
logic_area_um2            Standard-cell area, without the macros
macro_area_um2            Macro area from the macro Liberty views
macros                    Count of each macro
peak_memory_mb            Largest resident memory of one flow process
run_time_s                Wall-clock time of the flow runs
timing_memory_mb          Largest resident memory of one timing run
timing_time_s             Wall-clock time of the timing runs
worst_setup_slack_ps      Worst setup slack at the slow corner
total_negative_slack_ps   Sum of the negative setup slacks
internal_setup_slack_ps   Worst setup slack of the paths that touch no port
worst_path_arrival_ps     Arrival time of the worst path
worst_path_start          Start point of the worst path
worst_path_end            End point of the worst path
========================  ==========================================================

4. Flow Settings and Constraints
================================

Every run reads the RTL with slang and leaves cell mapping to the flow's own mapping
step (``SYNTH_ARGS = -noabc -noshare``). Resource sharing is off because Yosys's share
pass tests every pair of variable shifters with a SAT query. On ``zm_inv_product`` of
the small build alone it took 2.3 minutes for 16,256 pairs and merged none, and the
number of pairs grows with the square of the number of shifters. Full adders go
through the general cell mapper, as the adder map is left empty.

The SDC defines one clock on ``clk`` and gives every other port a minimum and a
maximum delay. Every unit leaves half of the cycle to the logic on the far side of
each of its ports. A path from a register of one unit to a register of a neighbour
therefore fits in the cycle when both units meet the clock with these delays, and no
unit output needs a register of its own. A neighbour holds its data for at least
50 ps after the edge, which every input assumes with a minimum delay of 50 ps. The
minimum output delay of -50 ps holds every output to the same contract as a hold
requirement of 50 ps after the edge. Logic of ``zm_top`` between two units is not
part of either budget. The values are listed below.

=====================  ===========  ==================================================
Constraint             Value (ps)   Ports
=====================  ===========  ==================================================
Clock period           2,034        ``clk``
Input delay, maximum   1,017        Every input except ``clk``
Input delay, minimum   50           Every input except ``clk``
Output delay, maximum  1,017        Every output
Output delay, minimum  -50          Every output
=====================  ===========  ==================================================

5. Timing
=========

Timing uses OpenSTA before placement, with the slow-corner libraries of the platform
(SS, 0.63 V, 100 C) and the macro views. Wires carry no parasitics at this point, so
a path's delay reflects its logic depth and the pin load of its fanout. Nets are not
yet buffered, so a register that drives a whole pipeline stage, such as a valid bit
used as an enable, charges its full fanout to one path.

A unit is timed in two parts, because its netlist with every leaf instance spelled
out holds several million cells, too many for one timing run on the build machine.

1. Each leaf netlist is timed alone with the SDC of section 4, for its paths from
   register to register. The same run writes a Liberty timing model of the leaf, which
   gives each input port a setup and hold time and each output port a delay from the
   clock.
2. The unit netlist is timed with each leaf instance bound to the model of its
   parameter set, for every path that starts or ends outside a leaf, or crosses a leaf
   port.

The worst setup slack of the unit is the lower of the two, and the total negative
slack counts the slack of a leaf's own paths once for each instance. A model holds
one value per port, taken at the input slew of the leaf run, so it does not follow a
slow input edge. In the unit this matters only for an unbuffered net of large
fanout. For ``zm_mf`` the netlist with every leaf spelled out was also timed once,
and it gives 71 ps less slack on its worst path (section 7.2).

Paths that start at ``rst_n`` are excluded, which is the only timing exception.
Synthesis leaves the reset net unbuffered across every register of the unit, so its
delay before placement says nothing about the placed design, where the net is
buffered and timed. Every other path ends at a register data pin, a macro pin, a leaf
port or an output, and is reported.

The paths from an input and the paths to an output are put in path groups of their
own. The worst setup slack covers every path, and the internal slack covers only
the paths that touch no port, together with the paths inside each leaf. A unit whose
worst slack is below its internal slack misses on a port budget of section 4 and
not on its own logic.

6. Results on This Version
==========================

6.1 Full-size units
-------------------

Each unit below was synthesized with ``make synth UNIT=<unit> BUILD=large``, on the
commit given, while other builds shared the machine with a load average of 11 to 22
on its eight cores. The memory guard was 9 GB (``SYNTH_MEMORY_LIMIT_KB=9000000``)
for ``zm_demap``, ``zm_ingest``, ``zm_sched`` and ``zm_sched_dl`` and 6 GB
(``SYNTH_MEMORY_LIMIT_KB=6000000``) for the other units, no more than two of which
ran at a time. Cells and area
count every leaf instance. The memory is the largest resident set of one flow run,
and the run time is the wall-clock time of the flow runs without the timing. The
worst setup slack covers every path with the port budget of section 4, and the
internal slack the paths that touch no port (section 5). The figures are listed
below.

===========  =======  =========  ==========  ==========================  ============  ===========  ========  ===========  ===========
Unit         Commit   Cells      Logic area  Macros                      Macro area    Peak memory  Run time  Worst setup  Internal
\            \        \          (um2)       \                           (um2)         \            \         slack (ps)   slack (ps)
===========  =======  =========  ==========  ==========================  ============  ===========  ========  ===========  ===========
zm_demap     4e47615  726,247    97,236.7    176 fakeregfile_128x64,     50,267.7      1.3 GB       10.6 min  +413.1       +416.1
                                             8 fakeregfile_64x64
zm_ingest    52c8694  2,147,334  236,284.2   3,640 fakeram7_256x256,     12,713,394.5  1.1 GB       8.8 min   -486.6       +172.6
                                             784 fakeram7_2048x39,
                                             240 fakeregfile_128x64,
                                             13 fakeregfile_32x46
zm_sched     8bef768  319,002    43,499.7    39 fakeregfile_128x64       10,732.3      1.3 GB       42.8 min  -448.5       +376.9
zm_sched_dl  8bef768  71,866     9,836.6     9 fakeregfile_32x46         741.7         0.4 GB       9.3 min   -713.2       +872.8
zm_dma_regs  cdf5738  129,074    17,915.1    32 fakeregfile_128x64       8,806.0       0.4 GB       5.3 min   -192.7       +512.9
zm_gram      876c07b  982,356    124,665.1   82 fakeregfile_32x46,       9,051.1       1.6 GB       34.8 min  -372.1       +265.1
                                             10 fakeregfile_64x64
zm_prec      4a5882f  2,453,068  298,911.0   320 fakeram7_256x256,       881,591.5     1.7 GB       18.7 min  -675.6       +303.5
                                             12 fakeregfile_32x46
zm_mf        cdf5738  2,515,119  315,011.2   45 fakeregfile_32x46        3,708.6       1.9 GB       26.6 min  +392.4       +392.4
===========  =======  =========  ==========  ==========================  ============  ===========  ========  ===========  ===========

The sum over the eight units of the table is 9,344,066 cells, 1,143,359.6 um2 of
logic and 13,678,293.4 um2 of macros. ``zm_demap`` and ``zm_mf`` meet the clock.
``zm_dma_regs``, ``zm_gram``, ``zm_ingest``, ``zm_prec``, ``zm_sched`` and
``zm_sched_dl`` meet it on every path inside the unit and miss the port budget
(section 6.2). ``zm_sched`` and ``zm_sched_dl`` were run pinned to two cores
(``taskset -c 6,7``), and ``zm_sched_dl`` through the shell
``syn/zm_sched_dl_flat.sv``. ``zm_dfe`` and ``zm_inv`` have leaf figures only
(section 6.2), and the other units were not run to the end on this version
(section 6.3).

6.2 Changes and worst paths
---------------------------

The first run of ``zm_demap`` on this version, on commit db4101c with the port
budget of a quarter cycle then in use, missed the clock by 3,705.4 ps. The read
address that ``zm_demap_out`` sent to both lane stores was selected from the block
descriptor at the head of the granted lane without a register, and one inverter
drove it to the read-address pins of the 112 register-file macros of the two
stores (561 fF) in 3,594 ps. Commit e22d92c loads the read address and enable of
each lane store into registers of their own when a word is issued, and the word
is read in the next cycle. On that commit the internal slack was +416.1 ps, but
the unit missed the port budget of section 4 by 982.4 ps on a path from
``first_in_data`` to ``first_in_ready``. The ready of a lane depended on the
admission of the beat, which reads the block size from the beat itself, so the
ready was a function of the data through 982 ps of logic. Commit 4e47615 takes
each lane input through a buffer of two beats, whose ready comes from its own
fill (``zm_demap`` specification, section 5). On that commit ``zm_demap`` meets
the clock with 413.1 ps to spare, on a path from the input ``soft_out_ready``
through the pop of the soft-symbol FIFO of lane 1 to its read pointer at
1,602 ps, and no path misses. The worst path inside a leaf is in
``zm_demap_soft``, with 416.1 ps of slack. The unit tests of ``dv/tb/demap``
pass on both commits. The longest output wait with a complete block grew from 2
to 3 cycles, which is the limit of the testbench.

In an earlier run of the flattened ``zm_ingest`` on nearly this RTL, one register
bit of the write data of the framer drove the data pins of the antenna macros,
7,280 fF in all, and the unit missed the clock by 11,870.9 ps. Commit acdd7e4
gives each of the 28 regions a register of its own for the write data, loaded in
every cycle in which its region is the one being framed (``zm_ingest``
specification, section 3.3). The flattened run of that commit was stopped by the
9 GB memory guard at 8,873 MB after about 42 minutes, while the result of the
cell mapper was read back, so the RAM wrappers became leaf blocks (section 2).
With them, the run of the same RTL took 1.0 GB and 6.6 minutes, and it missed
by 1,040.8 ps, now on the write data of the soft-symbol banks. One register bit
of ``soft_wr_data1`` in ``zm_ingest_store`` drove 28 banks, 1,820 fF, in
3,025 ps. Commit 52c8694 gives each soft-symbol bank its own copy, loaded on a
write granted to its region. On that commit no path inside the unit misses. The
worst of them, with 172.6 ps to spare, runs from the registered region of an mf
write through the bank select to the address pins of the mf bank of region 10,
where one gate drives the 140 fF of the bank at 1,811 ps. The unit misses the
port budget by 486.6 ps on the path from ``antenna_read_addr`` to
``antenna_read_gnt``, and by 383.9 ps from the exponent read address to its
grant. The grants are combinational in the address by the ``zm_ingest``
specification, section 5.2, so that the requester learns in the same cycle that a
region is held. Meeting the budget needs a registered grant, which changes that
interface and has not been done. The total negative slack is 1,912.6 ps. The
``dv/tb/ingest`` tests other than ``ingest_full_*`` and the top-level cases
``top_mixed_small`` and ``top_multi_job_small`` pass on the changed RTL.

Commit ea15c4d forms the 256 complex products of ``zm_dfe_array`` in ``zm_cmul``
instances, with plain operands on and above the diagonal and the first operand
conjugated below it, in place of the 1,024 real products written inline. The two
stages of ``zm_cmul`` are those of the products and sums they replace, with the
same enables, so the results are bit exact, and the 37 tests of ``dv/tb/dfe`` and
``dv/tb/dfe_soft`` outside the long group pass. Both leaf runs finished, with
8,070 cells and 973.7 um2 for the plain operands and 8,019 cells and 976.0 um2 for
the conjugated one, each in less than a minute at 0.2 GB. The unit run with the
leaves as black boxes, on the RTL of commit ea15c4d, had reached the cell mapping
(Yosys ``abc``) after 37 minutes, with 6.3 GB in Yosys and 2.1 GB in the mapper,
when it was stopped for lack of time. ``zm_dfe`` therefore has no cell count,
area or slack, and the own timing of its leaves, which follows the unit run, was
not run.

On commit 8bef768 ``zm_sched`` misses the clock by 448.5 ps, with a total negative
slack of 1,755,377.6 ps, and no path inside the unit misses (+376.9 ps). The worst
path starts at the input ``delta_data[34]``, bit 0 of the job tag of a Delta record,
at 1,017 ps. Fourteen buffers in series, each with a fanout of 10, spread the bit to
the tag compares of the 96 jobs, which takes 784 ps. The compare of one job
(an XOR2 and three OR gates, 267 ps) gives the decrement of its owed-Delta count
``job_delta_owed``, and the 8-bit sum of the count, the layer counts of ``eq_cmd``
and ``fb_cmd`` and the decrement (a carry chain of four MAJ gates, 395 ps) reaches
bit 7 of the count of job 37 (``job_delta_owed[303]``) at 2,463.6 ps. Of the 5,692
endpoints that miss on paths from an input, 699 are bits of ``job_delta_owed``, from
``delta_data``, and 4,425 start at ``gram_spill_data``. Its tag bit 0
(``gram_spill_data[271]``) passes eight buffers in series, the compares of the spill
entries and the pick of the response entry, to the outstanding-write counts of
``zm_sched_spill`` (``outstanding[30]`` at -411.0 ps), and it misses on 4,352 bits
of ``write_entries`` as well. On outputs, ``ul_desc_ready`` misses by 161.7 ps on a
path of 26 cells from ``entry_state[7]``. The input-to-output paths ``gram_spill_data``
to ``gram_spill_ready`` (-161.4 ps), ``noise_data_valid`` to ``gram_rows_valid``
(-89.7 ps), ``noise_data_data`` to the 521 bits of ``gram_rows_data`` (-52.1 ps),
``llr_out_ready`` to ``llr_in_ready`` (-73.5 ps) and ``cpl_room`` to ``cpl_valid``
(-59.0 ps) miss as well, because a path through the unit from input to output has no
budget left under section 4. The buffer chains are those of synthesis before
placement, which builds a tree instead.

On commit 8bef768 ``zm_sched_dl`` misses the clock by 713.2 ps, with a total negative
slack of 2,896.6 ps, and no path inside the unit misses (+872.8 ps). The worst path
runs from the input ``query_slot[0]`` to the output ``query_queued``. Three buffers
drive the slot to the 64 job entries, where each entry compares its slot with the
query for equal or older (``slot_older``, a carry chain of five MAJ gates), and an
OR tree of four levels over the 64 entries ends at 1,730.2 ps. The input-to-output
paths from the abort inputs to ``abort_out_tag`` (up to -265.6 ps) and
``abort_out_valid`` (-188.0 ps) miss as well, because ``abort_out_tag`` selects
between ``abort_tag`` and the tag of the owed entry. The owed counts of
``zm_sched_dl_owed`` (``done_owed``) meet the budget from an input with 0.8 ps to
spare.

The leaf runs of ``zm_inv``, on the RTL of commit b4fedb9, ran one after the other.
The product-engine lane gave 144,549 cells and 18,072.2 um2 in 12.3 minutes at
1.0 GB, the LDL^H lane 9,828 cells and 1,179.4 um2, and the pivot reciprocal
7,132 cells and 901.8 um2. The Neumann unit gave 213,323 cells and 29,365.6 um2 in
21.2 minutes at 1.9 GB. The run of ``zm_inv_form`` was stopped for lack of time
after 2 minutes, and the runs of ``zm_inv_yscale``, ``zm_inv_resid`` and the unit
were not reached. ``zm_inv`` therefore has no cell count, area or slack on this
version, and the own timing of its leaves, which follows the unit run, was not
run.

The shells of ``zm_gram`` and ``zm_inv`` still had the single output stream that both
units had before each direction got an output queue of its own, so they did not
elaborate. They now carry the uplink and downlink streams (``ul_out`` and ``dl_out``,
``ul_result`` and ``dl_result``). The shells of ``zm_prec`` and ``zm_dlw`` left the
``flush`` input of the unit without a connection, and slang passed them with a
warning. The first run of ``zm_prec`` on commit cdf5738 was made with that shell. Its
netlist held 2,261,621 cells and only the 160 macros of weight bank 0, because Yosys
had removed bank 1 together with most of the control registers behind the undriven
input. Its figures are discarded, and ``make synth`` now stops on a shell that draws
a warning (section 3).

On commit cdf5738 ``zm_dma_regs`` misses the clock by 192.7 ps, with a total
negative slack of 298.5 ps, and no path inside the unit misses (+512.9 ps). Four
endpoints miss, all on the port budget. The worst path runs from the input
``spill_write_data_valid`` through six cells to the output ``spill_write_data_ready``
at 1,209.7 ps. The write manager (``zm_dma_wr_mgr``) raises the ready of a source only
when the W register loads its beat, and that load depends on the valid of the same
source, so a path from input to output has no budget left under section 4. A ready
taken from registers alone would still follow ``m_axi_wready``, so the budget needs a
buffer of two beats on each write-data input whose ready comes from its own fill, as
in ``zm_demap``. The outputs ``cpl_room`` (-51.6 ps) and ``cpl_ready`` (-39.1 ps) of
the completion ring (``zm_dma_cpl_ring``) start at the head index of the ring
(``head_q``) and pass the 16-bit difference of head and tail, a carry chain of 11 MAJ
gates, and the compare with the ring mask, 20 cells to 1,068.6 ps. A registered
ring-space flag, updated with the head increment of a written record, would mend both.
The last miss (-15.1 ps) is the path of section 7.2 from ``m_axi_arready`` through the
AR load enable to bit 31 of the burst address of read client 4 (``g_split[4]``), which
now starts at the half-cycle input delay. Loading the next burst address into a
register one cycle ahead, so that the AR handshake only selects it, would take the
carry chain off that path.

On commit cdf5738 ``zm_mf`` meets the clock with 392.4 ps to spare, and no path
misses. The worst path starts at a register that synthesis left unnamed and ends at
the column shift ``next_shift[78]`` of ``zm_mf_array`` at 1,633.1 ps, after 36 cells.
The RTL loads that shift with the maximum of the block exponents less the exponent of
one antenna. The worst path
from an input starts at ``chan_read_rvalid`` and ends at the side data register of
the channel RAM wrapper in ``zm_mf_fetch`` with 597.6 ps to spare, and the worst
output (``mf_write_wdata``) has 540.9 ps. The paths inside its 256 ``zm_cmul`` leaves
have 765.2 ps of slack. The command ended with an error after it had written the
summary, because ``syn/synth.sh`` had been edited while it ran. The timing was then
run again with ``ZM_TIMING_ONLY=1``, which gave the same figures and ended without
error.

On commit 876c07b ``zm_gram`` misses the clock by 372.1 ps, with a total negative
slack of 8,717.2 ps, and no path inside the unit misses (+265.1 ps). Every miss starts
at an input. The ready of each request and row stream follows the valid of a row
stream in the same cycle. ``ul_req_ready`` depends on ``ul_rows_valid`` (-372.1 ps),
because a new uplink request is taken with the last row of the job before it, and
``dl_req_ready`` depends on ``dl_rows_valid`` (-276.8 ps) through the release of the
downlink context. ``dl_rows_ready`` (-164.5 ps) and ``ul_rows_ready`` (-158.3 ps)
follow the valid of their own stream. A buffer of two beats on each row input, whose
ready comes from its own fill, would take every one of these paths off the port, as
in ``zm_demap``. The grant of the channel store (``chan_store_gnt``) misses on the
path of section 7.2, which now starts at the half-cycle input delay. It reaches the
bypass flag of the result FIFO of ``zm_gram_store`` at -309.2 ps, its fetch flag and
side data register at up to -304.9 ps and the read enables of its register-file
macros at -111.9 ps. A register on the grant, or a FIFO push one cycle after the
grant, would mend it. The worst path inside the unit runs from the read data of an
accumulator bank of ``zm_gram_array`` through 34 cells to the readout window
``window_im`` of ``zm_gram_readout`` at 1,760.5 ps. The paths inside its 64 ``zm_cmul``
leaves have 765.2 ps of slack. This run also ended with the error of the edited
script after it had written the summary, and its timing was run again with
``ZM_TIMING_ONLY=1``, with the same figures and no error.

With its shell fixed, ``zm_prec`` was run on commit 4a5882f, whose RTL is that of
commit cdf5738. It misses the clock by 675.6 ps, with a total negative slack of
1,536.4 ps, and no path inside the unit misses (+303.5 ps). Every miss runs from an
input to an output. The worst starts at a slot-number bit of the downlink beat at the
head of the input (``dl_in_data[514]``) and passes the slot compares of the start
decision (``slot_older``, a carry chain of MAJ gates) to ``dl_in_ready`` at
1,692.6 ps, and the same decision gives ``slot_seen`` at -597.5 ps. The slot of the
head beat goes straight to ``query_slot`` through one buffer (-21.4 ps on each of the
8 bits), and the ``flush`` input reaches ``weight_in_ready`` through two gates
(-92.3 ps). A buffer of two beats on ``dl_in``, whose ready comes from its own fill,
would start the decision, ``slot_seen`` and ``query_slot`` at registers, and the flush
needs a register before it gates ``weight_in_ready`` and ``dl_in_ready``. The worst
path inside the unit is that of section 7.2, one bit of ``staged_row`` driving the
data pins of 160 RAM macros (800 fF) in 1,388 ps and returning to itself through
its load enable. The paths inside its 256 ``zm_cmul`` leaves have 650.7 ps of slack.

6.3 Not run
-----------

The units and runs below have no figures on this version.

=============  ====================================================================
Unit           State
=============  ====================================================================
zm_dft         Started on the RTL of commit ea15c4d and stopped by hand after 3
               minutes at 4.7 GB, in the mapping of the generic cells, so that it
               would not run above 5 GB beside the flattened ``zm_ingest`` run,
               which was then above 5 GB. Started again on commit 7cc4aee and
               stopped for lack of time after 7 minutes at 5.3 GB, in the
               optimization that follows that mapping, before cell mapping. Not
               started on commit cdf5738, for lack of time.
zm_dfe         Leaf blocks run. The unit run was stopped for lack of time in the
               cell mapping (section 6.2).
zm_inv         Four of the seven leaf blocks run. The unit run was not reached
               (section 6.2). Its shell has since been given the two result
               streams of the unit and elaborates, but it has not been run.
zm_top         Not run. The synthesis scripts have no configuration for the top
               level with the units as black boxes, so the logic between the units
               has not been synthesized or timed.
zm_dlw         Started with its shell fixed on commit ef86ab7, whose RTL is that of
               commit cdf5738, and stopped for lack of time after 29 minutes, with
               2.4 GB in Yosys and 0.7 GB in the mapper, in the cell mapping (Yosys
               ``abc``). The figures of section 7 were taken on earlier RTL
               with the quarter-cycle port budget.
=============  ====================================================================

The small build was not synthesized. The fast corner, hold timing, placement and a
gate-level simulation of a netlist were not run.

7. Earlier Results
==================

The runs of this section were made on earlier versions of the RTL, with a port
budget of a quarter of the cycle on each side of a port, and are kept for
comparison. Section 6 gives the runs on this version.

7.1 Full-size units
-------------------

Each unit below was synthesized with ``make synth UNIT=<unit> BUILD=large``, one run at
a time, in the background while other builds shared the machine. ``zm_sched`` was run
on the RTL of commit dce911b, and ``zm_dma_regs`` and ``zm_gram`` on commit 17f7c02,
with a memory guard of 7 GB. ``zm_dlw`` and ``zm_prec`` were run with a guard of
11 GB (``SYNTH_MEMORY_LIMIT_KB=11000000``), on the commits listed. The figures of
``zm_mf`` come from an earlier run, on RTL before its channel queue was deepened from 8
to 16 words, and were not repeated.

Cells and area count every leaf instance. The logic area is that of the standard cells
and the macro area that of the RAM macros, both from the Liberty views. The memory is
the largest resident set of one flow process, and the run time is the wall-clock time
of the flow runs, without the timing. The figures are listed below.

===========  =========  ==========  ===========================  ==========  ===========  ========  ===========  =======
Unit         Cells      Logic area  Macros                       Macro area  Peak memory  Run time  Worst setup  Commit
             \          (um2)       \                            (um2)       \            \          slack (ps)   \
===========  =========  ==========  ===========================  ==========  ===========  ========  ===========  =======
zm_dma_regs  128,886    17,853.9    32 fakeregfile_128x64        8,806.0     0.4 GB       3.8 min   +451.4       17f7c02
zm_sched     295,547    40,418.4    39 fakeregfile_128x64        10,732.3    1.3 GB       61 min    +126.2       dce911b
zm_gram      972,220    123,016.0   82 fakeregfile_32x46         6,757.9     1.5 GB       24 min    +196.0       17f7c02
zm_dlw       1,087,378  137,797.7   57 fakeregfile_128x64,       16,757.1    2.5 GB       28 min    +116.0       0269ec8
                                    13 fakeregfile_32x46
zm_prec      2,454,129  298,980.3   320 fakeram7_256x256,        881,591.5   1.7 GB       9.0 min   +353.0       161857b
                                    12 fakeregfile_32x46
zm_mf        2,513,275  Not split   Not split                    Not split   1.9 GB       32 min    +394         Earlier
===========  =========  ==========  ===========================  ==========  ===========  ========  ===========  =======

The area of ``zm_mf`` was recorded only as a total of 0.319 mm2, cells and macros
together. The sum over the other five units of the table is 4,938,160 cells,
618,066.3 um2 of logic and 924,644.8 um2 of macros. The cells of ``zm_gram`` count
its 64 ``zm_cmul`` leaf instances, those of ``zm_dlw`` its 64 and those of ``zm_prec``
its 256. The paths of ``zm_dlw`` and ``zm_prec`` and their changes are given in
section 7.2. On commit dce911b, before its read address
was registered, ``zm_dma_regs`` gave 111,725 cells, 15,541.1 um2 of logic and a worst
slack of -880.2 ps in 6.1 minutes.

The earlier runs of ``zm_dlw`` and ``zm_prec``, each on the RTL before the change that
followed it, are listed below. Commit af82306 and commit 6ad32fb hold the RTL of both
units as it was before these changes.

=======  =======  =========  ==========  ===========  ========  ===========  ================
Unit     Commit   Cells      Logic area  Peak memory  Run time  Worst setup  Total negative
                  \          (um2)       \            \          slack (ps)   slack (ps)
=======  =======  =========  ==========  ===========  ========  ===========  ================
zm_dlw   af82306  1,085,923  137,511.1   2.5 GB       41 min    -83.3        -1,306.4
zm_dlw   b999dcb  1,086,557  137,592.2   2.5 GB       35 min    -49.4        -2,944.4
zm_prec  6ad32fb  2,449,265  298,264.5   1.7 GB       11 min    -7,525.1     -19,102,496.0
=======  =======  =========  ==========  ===========  ========  ===========  ================

The units that did not reach figures are listed below with the state of their last
run.

============  =====================================================================
Unit          State
============  =====================================================================
zm_demap      Not run on this version. On commit dce911b the run was stopped by
              the 7 GB guard at 6.9 GB after 22.5 minutes, in the mapping of the
              generic cells to gates (Yosys ``techmap``), before cell mapping. Its
              LLR and soft-symbol blocks have since become leaf blocks (section 2),
              and no run has used them yet.
zm_dft        Not run on this version. On commit 17f7c02 the run was stopped by the
              7 GB guard at 7.0 GB after 39 minutes, as the cell mapping (Yosys
              ``abc``) began to write out the gate netlist.
zm_ingest     Started on commit 6ad32fb with a guard of 11 GB and stopped by hand
              after 2 minutes, in the first Yosys step, to free the machine for a
              run of ``zm_dlw``. On commit 17f7c02 the run was stopped by the 7 GB
              guard at 6.8 GB after 15 minutes, in the cell mapping, with Yosys
              holding 3.8 GB and the mapper 2.5 GB two minutes before the stop.
zm_dfe        Not run (section 7.5).
zm_inv        Not run on this version (section 7.3).
============  =====================================================================

None of these runs wrote a netlist.

The leaf blocks were synthesized and timed on their own. Their figures are listed
below, for one instance. The ``zm_cmul`` with plain operands has 256 instances in
``zm_prec`` and 64 in ``zm_dlw``, and its figures come from the ``zm_prec`` run on
commit 6ad32fb. The runs of ``zm_dlw`` gave the same cells, area and slack.

=====================  ========  ==========  =========  =========  ===================
Leaf block             Cells     Area (um2)  Instances  Run time   Own worst slack
=====================  ========  ==========  =========  =========  ===================
zm_cmul                8,019     976.0       256        1.6 min    +765 ps
zm_cmul, plain         8,070     973.7       256, 64    0.7 min    +650.7 ps
zm_inv_product_lane    144,549   18,072.2    32         20 min     +240 ps
zm_inv_ldl_lane        9,828     1,179.4     256        1.8 min    +703 ps
=====================  ========  ==========  =========  =========  ===================

``zm_mf`` was synthesized with a load average of 8 to 15 on the eight cores and 18 to
21 GB of memory available. The whole command took 33 minutes, of which the timing runs
took 1.5 minutes at a peak of 1.4 GB. An earlier run of the same RTL, made with a
version of the script that asked the flow for its database as well, wrote the same
cell count, area and worst slack. The runs on commit dce911b were made with a load
average of 2 to 22 on the eight cores. Their timing took 28 seconds at a peak of
0.4 GB for ``zm_dma_regs`` and 77 seconds at a peak of 1.0 GB for ``zm_sched``. Of the
61 minutes of ``zm_sched``, 53 went to the cell mapping (Yosys ``abc``) of its 232,481
generic gates. The runs on commit 17f7c02 were made with a load average of 13 to 14.
Their timing took 20 seconds at a peak of 0.5 GB for ``zm_dma_regs`` and 54 seconds
at a peak of 1.3 GB for ``zm_gram``. The runs of ``zm_dlw`` and ``zm_prec`` were made
with a load average of 11 to 16. Their timing took 44 to 53 seconds at a peak of
1.7 GB for ``zm_dlw`` and 62 seconds at a peak of 1.3 GB for ``zm_prec``. Of the 41 minutes of the
first ``zm_dlw`` run, about half an hour went to the cell mapping of 564,542 generic
gates.

7.2 Worst paths
---------------

The worst setup path of ``zm_dma_regs`` meets the clock with 451 ps to spare. It
starts at the input port ``m_axi_arready``, which arrives at 508.5 ps, and runs
through the AR load enable of the read manager (``u_dma_regs.u_rd``) into the burst
address counter of the splitter of client 0 (``g_split[0].u_split``), where a carry
chain of 17 AND gates brings bit 31 of ``burst_addr`` to 1,574 ps. No path misses
the clock, and the total negative slack is zero.

On commit dce911b the worst path missed the clock by 880 ps. It ran from the read-out
pick of the reorder buffer in ``zm_dma_rd_mgr`` through the reorder-RAM read address
(``rob_rd_addr``), which one unbuffered inverter drove to the 32 register-file macros
and 5 other loads in 1,058 ps, into the order-queue pop and count. The pick now loads
the read address into a register, and the RAM is read from that register one cycle
later (``zm_dma_regs`` specification, section 3.2). The order-queue pointers and
counts that ended the old path now have at least 506 ps of slack, and every endpoint
below the 20 worst has at least 519 ps. The extra cycle is covered by a fourth entry
in each of the six read output FIFOs, so one client still takes one beat per cycle
(``dma_data_rate``).

The worst setup path of ``zm_gram`` meets the clock with 196 ps to spare. It starts
at the input port ``chan_store_gnt``, the grant of the channel store, which arrives at
508.5 ps. Six cells form an enable that a second buffer drives to 55 loads with
235 fF, which takes 787 ps, and an AND gate ends the path at the bypass flag of the RAM
wrapper under the result FIFO of ``zm_gram_store``
(``u_gram.u_store.u_fifo.g_ram.u_ram.g_macro.bypass_q``) at 1,806 ps. The next
endpoints are the fetch flag and the side data register of the same FIFO. No path of
``zm_gram`` misses the clock, and the paths inside its ``zm_cmul`` leaves have 765 ps
of slack.

The worst setup path of ``zm_sched`` meets the clock with 126 ps to spare. It starts
at the input port ``gram_spill_data[271]``, bit 0 of the job tag of a spilled Gram
beat, which arrives at 508.5 ps. Eleven buffers in series, each with a fanout of 10,
spread that bit to the compares that find its entry, which take 350 ps, and the entry
then selects the outstanding-write count of the spill unit
(``u_sched.u_spill.outstanding[23]``), which arrives at 1,889 ps. No path of
``zm_sched`` misses the clock.

The first run of ``zm_dlw`` (commit af82306) missed the clock by 83.3 ps on the gain
products of its output stage. The path starts at ``half_q`` of ``zm_dlw_out``, which
selects the PRB entry of the half being sent. The entry gives the job, the job selects
the root powers of its 16 layers from the job table, and each root power is multiplied
by the inverse norm into ``gain_product_q``, which it reaches at 2,109.8 ps. The root
powers of a job are final before its first PRB leaves the idle state, so commit b999dcb
loads them into registers at the first step of the scalar sequence, where the powers
of the same job are loaded, and the multiply starts from those registers. The results
are bit exact and the latency is unchanged.

On commit b999dcb no gain product is among the 20 worst endpoints, and the unit misses
by 49.4 ps in ``zm_dlw_array`` instead. That path starts at the layer count of the
buffer being loaded (``buffer_meta``), masks the 16 row exponents with it, takes their
maximum through a tree of 15 signed compares, subtracts each row exponent and clamps
the result into the column shift ``shift[177]`` at 2,075.0 ps. Every one of the 20
worst endpoints is a bit of ``shift``. Commit 0269ec8 keeps a second copy of the row
exponents of the buffer being loaded, written as each row is captured, one with absent
rows at zero and one with absent rows at the floor of the maximum tree, so the shifts
start from registers without the layer-count mask. On commit 0269ec8 ``zm_dlw`` meets
the clock with 116.0 ps to spare, on a path from the masked exponents through the
maximum tree to ``shift[11]`` at 1,898.9 ps, and no path misses.

The first run of ``zm_prec`` (commit 6ad32fb) missed the clock by 7,525.1 ps. The
path starts at the input port ``dl_in_valid`` (508.5 ps), which decides the issue of a
position and with it the read select of the weight bank. One buffer drives that
select to 169 loads in 2,610 ps, and one AO21 gate per address bit then drives the
``addr_in`` pins of all 160 macros of the bank (800 fF) in 6,214 ps, to 9,509.1 ps.
The 16 lane RAMs of a bank shared one address, so synthesis kept one gate for it.
Commit 493e52c gives each lane RAM registers of its own for the enable, the write
enable and the address, loaded in the cycle of the request and enabled by the lane's
own write select, so that synthesis does not merge them. A word is therefore read in
the cycle after its issue, and the pipeline from the issue to the output queue grows
from 10 to 11 cycles in the large build (``zm_prec`` specification, section 4). The
output rate stays at 0.2500 RE per cycle (``prec_rate_large``). On commit 161857b, which differs from 493e52c only in the checker
outputs, ``zm_prec`` meets the clock with 353.0 ps to spare. Its worst paths run from
each bit of the staged write row in ``zm_prec_store`` through its load enable back to
itself. Each bit of ``staged_row`` drives the ``wd_in`` pins of the 160 macros that share it, 800 fF on one unbuffered
net, which takes 1,388 ps and which placement will have to buffer. The paths inside its
``zm_cmul`` leaves have 650.7 ps of slack.

The worst setup path of ``zm_mf`` starts at a register that synthesis left unnamed
and ends at side data register 2038 of the channel RAM in ``zm_mf_fetch``
(``u_mf.u_fetch.u_chan_data``). It arrives at 1,621 ps and spends 770 ps in one
buffer that drives 54 loads, which placement will split. The worst path inside a
complex multiplier is the sum of its two products, with 765 ps of slack.

The netlist of ``zm_mf`` with all 256 multipliers spelled out was also timed once,
with the same SDC and libraries (6.2 GB and 4 minutes of timing). Its worst path runs
from the first valid bit of the token pipeline in ``zm_mf_array`` (``token_valid[0]``)
to a product register of the first multiplier, with a slack of +323 ps. That valid
bit enables the product registers of all 256 multipliers, 1,281 pins on one
unbuffered net, and its edge takes 2.3 ns to settle. The timing model of
``zm_cmul`` takes the setup of ``in_valid`` at a sharp edge, which is why the timing
with models finds 394 ps on another path instead.

7.3 zm_inv
----------

``zm_inv`` was run with ``make synth UNIT=zm_inv BUILD=large`` with a load average of
11 to 19 on the eight cores and 10 to 22 GB of memory available. Both of its leaf
blocks were synthesized (section 7.1), and their own paths meet the clock. The worst
path of a product-engine lane is one level of its adder tree, a 34-bit add and the
saturation to 32 bits, which arrives at 1,787 ps.

The unit run, with its 288 leaf instances as black boxes, was stopped by the memory
guard at 11.8 GB after 20 minutes, in the fine optimization that follows the mapping
of the arithmetic to gates, before cell mapping. No netlist was written, so the unit
has no cell count, area or slack. Beside its leaves the unit still holds the 16
LDL^H stages with their reciprocals and row delays, the operand registers of the two
product engines, ``zm_inv_form`` and ``zm_inv_yscale``, about 180 multipliers in all.
Each LDL^H stage has a parameter set of its own, so it cannot be mapped once and
reused. These runs were made before the Neumann unit, with its third product engine,
was added to ``zm_inv``, and were not repeated since.

7.4 Earlier runs of the flattened units
---------------------------------------

Before the leaf blocks, each unit was synthesized as one flattened netlist. None of
these runs wrote a netlist, and they are listed below with the peak resident memory of
the largest flow process and the wall-clock time up to the end of the run. Other
builds shared the machine during the later runs, with a load average of 11 to 19 on
its eight cores.

=======  =====  ===========================  ===========  ========  =====================
Unit     Build  RTL and settings             Peak memory  Run time  Outcome
=======  =====  ===========================  ===========  ========  =====================
zm_inv   large  Unpacked pipeline arrays     5.2 GB       49 min    Stopped in the check
                                                                    pass
zm_mf    large  Unpacked, 8,192-bit limit    9.0 GB       17 min    Killed, machine out
                                                                    of memory
zm_mf    small  Unpacked, 8,192-bit limit    4.3 GB       40 min    Stopped in cell
                                                                    mapping
zm_inv   large  Packed, sharing on           4.3 GB       22 min    Stopped in the share
                                                                    pass
zm_inv   large  Packed, sharing off          4.6 GB       15 min    Refused, arrays over
                                                                    4,096 bits
zm_inv   large  Packed, sharing off          3.7 GB       19 min    Stopped in fine
                                                                    optimization
zm_mf    small  Packed, sharing off          4.9 GB       53 min    Stopped in cell
                                                                    mapping
=======  =====  ===========================  ===========  ========  =====================

With unpacked pipeline arrays, Yosys inferred memories with thousands of ports in
the product engines of ``zm_inv`` and in ``zm_mf_array`` and ``zm_mf_out``, and several
were above the flow's limit of 4,096 bits for a plain array. The 8,192-bit limit was
set through the environment (``SYNTH_MEMORY_MAX_BITS``) and is not part of the
settings. The arrays were then packed, so that Yosys keeps them as registers. The
share pass stalled on the variable shifters of the product engines, which is why
sharing is off (section 4), and the row delays of the LDL^H stages, the Gram row delay
of ``zm_inv_form`` and the tag delay of ``zm_ufloat_front`` were packed after the
second of those runs. The two last runs were stopped, before any netlist was written,
to give the machine to the next run.

7.5 Not run
-----------

``zm_dfe`` has a shell and was not run. It has no leaf row, because the 1,024
products of its 16 by 16 array are written inline in ``zm_dfe_array`` and not in a
module of their own, so a run would map them flat. No flattened run of ``zm_mf``,
with as many products, reached a netlist (section 7.4). ``zm_demap``, ``zm_dft`` and ``zm_ingest`` were not run to the end
on this version (section 7.1), and ``zm_inv`` was not run again. The small build was
not synthesized with the leaf blocks. A path of ``zm_inv`` outside its two leaf blocks
has not been timed. The fast corner, hold timing, placement and a gate-level
simulation of a netlist were not run.
