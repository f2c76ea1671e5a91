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
signals to the shell port ``<port>_<signal>``.

The files of the synthesis are listed below.

======================  ============================================================
File                    Content
======================  ============================================================
syn/config.mk.in        Flow settings, shared by every unit
syn/constraints.sdc     Clock and port delays, shared by every unit
syn/synth.sh            Configuration, flow run, memory guard and timing
syn/sta.tcl             Setup timing of the netlist at the slow corner
syn/summary.py          Figures of one run
syn/zm_flat_ports.svh   Interfaces tied to flat ports, shared by the shells
syn/zm_inv_flat.sv      Flat-port shell of ``zm_inv``
syn/zm_mf_flat.sv       Flat-port shell of ``zm_mf``
======================  ============================================================

2. Running
==========

One unit is synthesized with the command below. ``BUILD`` is ``large`` (the default)
or ``small``.

.. code-block:: sh

   make synth UNIT=zm_inv BUILD=large

The configuration is generated into ``build/synth/<unit>-<build>/config.mk``. It takes
the sources of ``rtl/zm_<build>.f`` without the top level, the macro models of
``rtl/common/macros.f`` and the shell, which is the top module. The build's
``NUM_ANT`` and ``NUM_LAYER`` are passed to the shell where it declares them. The flow's
work folders, the netlist, the timing report and the summary are written to the same
folder.

The run fails when the flow, the timing or the summary fails. It is stopped, and
fails, when the resident memory of the flow's processes exceeds 12 GB
(``ZM_MEMORY_LIMIT_KB``), because eight builds share the machine's 24 GB.

The summary holds the fields below.

========================  ==========================================================
Field                     Meaning
========================  ==========================================================
cells                     Standard cells and macros in the netlist
area_um2                  Cell and macro area from the Liberty views
peak_memory_mb            Largest resident memory of one flow process
group_memory_mb           Largest sampled resident memory of all flow processes
run_time_s                Wall-clock time of the synthesis
worst_setup_slack_ps      Worst setup slack at the slow corner
total_negative_slack_ps   Sum of the negative setup slacks
worst_path_start          Start point of the worst path
worst_path_end            End point of the worst path
========================  ==========================================================

3. Constraints
==============

The SDC defines one clock on ``clk`` and gives every other port a minimum and a
maximum delay. A neighbouring unit is granted a quarter of the cycle on its side of a
port, and it holds its data for at least 50 ps after the edge. The values are listed
below.

=====================  ===========  ==================================================
Constraint             Value (ps)   Ports
=====================  ===========  ==================================================
Clock period           2,034        ``clk``
Input delay, maximum   508.5        Every input except ``clk``
Input delay, minimum   50           Every input except ``clk``
Output delay, maximum  508.5        Every output
Output delay, minimum  50           Every output
=====================  ===========  ==================================================

4. Timing
=========

The netlist is timed with OpenSTA before placement, with the slow-corner libraries of
the platform (SS, 0.63 V, 100 C) and the macro views. Wires carry no parasitics at this
point, so a path's delay reflects its logic depth and the pin load of its fanout.

Paths that start at ``rst_n`` are excluded, which is the only timing exception.
Synthesis leaves the reset net unbuffered across every register of the unit, so its
delay before placement says nothing about the placed design, where the net is
buffered and timed. Every other path ends at a register data pin, a macro pin or an
output, and is reported.

5. Results
==========

Every run below was started with ``make synth UNIT=<unit> BUILD=<build>``, one at a
time. The tables give the peak resident memory of the largest flow process and the
wall-clock time up to the end of the run. No run has produced a netlist, so no cell
count, area or setup slack is given.

5.1 Runs with unpacked pipeline arrays
--------------------------------------

The first runs used the RTL with unpacked pipeline arrays. The table also lists the
limit on plain arrays that each run used.

=======  =====  ===========  ===========  ========  ================================
Unit     Build  Array limit  Peak memory  Run time  Outcome
=======  =====  ===========  ===========  ========  ================================
zm_inv   large  4,096 bits   5.2 GB       49 min    Stopped in the check pass
zm_mf    large  4,096 bits   1.0 GB       6 min     Refused, arrays over the limit
zm_mf    large  8,192 bits   9.0 GB       17 min    Killed, build machine out of
                                                    memory
zm_mf    small  4,096 bits   0.4 GB       1 min     Refused, arrays over the limit
zm_mf    small  8,192 bits   4.3 GB       40 min    Stopped in cell mapping
=======  =====  ===========  ===========  ========  ================================

In ``zm_inv`` the read step took 14.5 minutes. Synthesis then spent 35 minutes in
Yosys's check pass, which was still collecting the signal edges of cells when the
run was stopped. The two product engines (``zm_inv_product``) hold the largest
cells of the unit. Yosys infers memories from their unpacked pipeline arrays, with
3,059 write ports and 4,093 read ports in each engine. The largest of these
memories (``tree_q``, 81,920 bits) is also above the flow's limit of 4,096 bits for
a plain array.

In ``zm_mf`` the flow stops at its limit of 4,096 bits for a plain array. The
operand, truncation and term arrays of ``zm_mf_array`` and the result banks of
``zm_mf_out`` are unpacked arrays of 6,144 to 8,192 bits, which Yosys infers as
memories. With the limit raised to 8,192 bits through the environment
(``SYNTH_MEMORY_MAX_BITS=8192``), which is not part of the committed settings, the
large build reached 9.0 GB during the fine optimization and was killed when the
build machine ran out of memory. The small build fails on the result banks alone
(three banks of 2,048 bits). With the raised limit, the small build passed the
coarse and fine steps and was stopped after 24 minutes in ABC's cell mapping,
before any netlist was written.

5.2 Runs with packed pipeline arrays
------------------------------------

The pipeline arrays of ``zm_mf_array``, ``zm_mf_out`` and ``zm_inv_product`` were
then rewritten as packed arrays, so that Yosys keeps them as registers. The runs
below used that RTL and the limit of 4,096 bits. Other builds shared the machine
during them, with a load average of 11 to 19 on its eight cores and 5 to 19 GB of
memory available.

=======  =====  =======  ===========  ========  ====================================
Unit     Build  Sharing  Peak memory  Run time  Outcome
=======  =====  =======  ===========  ========  ====================================
zm_inv   large  On       4.3 GB       22 min    Stopped in the share pass
zm_inv   large  Off      4.6 GB       15 min    Refused, arrays over the limit
zm_inv   large  Off      3.7 GB       19 min    Stopped in the fine optimization
zm_mf    small  Off      4.9 GB       53 min    Stopped in the cell mapping
=======  =====  =======  ===========  ========  ====================================

The first run of ``zm_inv`` spent its last 11 minutes in Yosys's share pass, which
looks for arithmetic cells that can be merged. It tests every pair of variable
shifters with a SAT query, and the product engines hold two for each of their
terms. On ``zm_inv_product`` of the small build alone, the pass took 2.3 minutes
for 16,256 pairs and merged none, and the number of pairs grows with the square of
the number of shifters. Resource sharing is therefore off in the flow settings
(``SYNTH_ARGS = -noabc -noshare``), for every unit.

The second run stopped at the limit on plain arrays. The row delay of every LDL^H
stage (``slot_q`` in ``zm_inv_ldl_stage``, 32,768 bits), the Gram row delay of
``zm_inv_form`` (8,192 bits) and the tag delay of the reciprocal square root in
``zm_inv_yscale`` (``tag_q`` in ``zm_ufloat_front``, 8,448 bits) were still unpacked
arrays. They are now packed as well.

The third run passed the memory check and reached the fine optimization after 14
minutes. It was stopped there after 19 minutes, before technology mapping, so that
``zm_mf`` could be run. Its multipliers had not yet been mapped to gates, so the run
gives no estimate of the final cell count or memory.

The run of ``zm_mf`` in the small build passed the memory check, the coarse and
fine steps and flip-flop mapping in 40 minutes. It was stopped after 13 minutes in
ABC's cell mapping of the flattened unit, before any netlist was written.

The large build of ``zm_mf`` was not run again with the packed arrays, and no other
unit was synthesized. The fast corner, hold timing and a gate-level
simulation of a netlist were not run.
