# Zlarin-MIMO

Zlarin-MIMO is a massive-MIMO baseband engine for one 100 MHz carrier (3,276 subcarriers at 30 kHz,
14 symbols per slot) in SystemVerilog for ASAP7 at 491.52 MHz. The uplink is an iterative block
decision-feedback (IB-DFE) detector for DFT-spread and OFDM layers, from frequency-domain antenna
samples to per-layer LLRs in one to four passes. The downlink is a regularized zero-forcing
precoder. The large build has 64 antennas and 16 layers, the small build 32 antennas and 8 layers,
with the same ports.

Every unit runs at the top level. The uplink takes descriptors from its ring, channel and noise
tables over AXI and antenna samples on `s_axis_ul`, and sends LLR blocks on `m_axis_llr` and
completion records to the completion ring. Each job inverts exactly or with a Neumann series of 1
to 4 factors that falls back to the exact inverse above the residual bound. Feedback passes spill
and reload the first-pass Gram, re-invert every granule with the layer scales of the pass, and
overlap the next slot's first pass. The downlink computes the weights of each PRB through the
shared zm_gram and zm_inv and precodes `s_axis_dl` onto `m_axis_dliq`. Each direction keeps its own
output queues in zm_gram and zm_inv, so a stalled output of one direction leaves the other running
(Interface Specification, section 14). Jobs of one to four passes, mixed in a slot and over
back-to-back slots, downlink slots of exact and Neumann mode, and aborts, flushes, resets and AXI
errors among them give every LLR block, output beat and completion record bit exact against the
reference model in the top-level tests of both builds.

The large build meets the throughput target at the air-interface pace: 8 two-pass target slots
beside a full downlink slot in every slot period gave no input stall, a mean LLR output period of
244,094 cycles and last-LLR latencies up to 272,756 cycles (`make measure-throughput`, on the RTL
of commit 0479560, not run again on this version). The open points are listed under Known issues,
among them the accuracy of a layer with rho near 1 that shares its channel, the single-pass runs
at the full input rate, coverage in CI and the port timing of six units.

## Block diagram

```
 s_axis_ul ──► zm_ingest ──► slot store (2 slots x 14 symbol regions) ◄────────────────┐
                                 │ y             ▲ mf            ▲ soft symbols          │
 m_axi ◄──► zm_dma_regs ──► H, D ──► zm_gram ──► C ──► zm_mf ────┘                       │
 apb   ──►     │ rings, ROB            │ G                                              │
 irq   ◄──     │                       ▼                                                │
               │                    zm_inv ──► X banks ──► zm_dfe ──► zm_dft #0, #2 ─────┤
               │                       │                              (IDFT)            ▼
               └──► zm_sched           └──► zm_dlw                 zm_demap (2 lanes) ──► m_axis_llr
                    jobs, passes,             │                       └──► zm_dft #1 ──► soft symbols
                    credits                   ▼
 s_axis_dl ──────────────────────────► zm_prec (weight store) ──► m_axis_dliq
```

## Features

The state of each unit is given below. "Unit tests" are the unit's own testbench, "bit exact"
means its outputs are compared word by word with a bit-true model written from its specification,
and "top" means it carries data in the top-level tests of `dv/tb/top`.

| Unit | State |
|---|---|
| Package, unit interfaces, stream and RAM-port checkers | Built, `base_layouts` |
| Shared blocks (RAM wrappers over ASAP7 macros, FIFO, weighted round-robin arbiter, complex multiplier, maximum tree, reciprocal, inverse square root) | Built, unit tests (the maximum tree through the zm_inv and zm_mf tests), recip and rsqrt bit exact |
| zm_ingest (antenna stream through an input FIFO of 8 beats, slot store, exponent store, framing, feedback mf read port) | Built, unit tests (among them `ingest_paced` and `ingest_small_paced`, with no port stall at slot starts), top |
| zm_gram (weighted and plain Gram, C = D^-1 H, an output queue of three matrices per direction reserved at the grant) | Built, unit tests, bit exact, top (uplink and downlink). Each output held for a window while the other keeps delivering (`gram_hold_dl_large`, `gram_hold_ul_small`) |
| zm_inv (exact LDL^H inverse, Neumann series of 1 to 4 factors with fallback to the exact inverse, residual, per-layer exponents, two product engines shared by both modes, result queues of 16 uplink and 8 downlink results, grants only to requests that can start) | Built, unit tests against numpy and scipy, bit exact in both modes, request intervals of both modes measured (`inv_neumann_rate_p1` to `_p4`, `inv_mixed_rate`), a delivered Neumann result within 2 `RESID_BOUND` of the inverse or fallen back (zm_inv specification, section 11), top (Neumann mode in `top_neumann_small`, `top_dl_neumann_small` and the 20 dB power-spread cases `top_neumann_spread_small` and `top_dl_neumann_spread_small`) |
| zm_mf and the channel store | Built, unit tests, top |
| zm_dfe (inverter feed, UL weight store, first-pass equalizer, corner turn, feedback context with the gap (S X S G)_pp summed with its own exponent, `kappa` as a 16-bit floating field, soft return) | Built, unit tests, bit exact, top (the rho-near-1 cases `top_two_pass_rho_beside_normal_small` and `_large`, see Known issues for the accuracy left) |
| zm_dft (three instances, all 53 sizes, DFT and IDFT) | Built, unit tests against numpy.fft, bit exact, top (all three) |
| zm_demap (max-log LLRs, soft symbols, Delta) | Built, unit tests, bit exact, top (both lanes) |
| zm_sched (queue, validation, slot binding, first-pass and feedback-pass sequencing, layer scales, credits, LLR block accounting, completion records, abort, flush) | Built, unit tests, top. Gram spill and reload built. Buffer hand-over after the first pass built, unit tests (`sched_handover_overlap`, `sched_spill_set_wait`, `sched_handover_wait`, `sched_heir_arrival`, `sched_late_figures`) and twelve small top-level cases run with it (see Known issues) |
| zm_dma_regs (APB registers, rings, AXI4 manager, reorder buffer with bounded slot shares of Gram reloads and downlink channel reads, completion ring) | Built, unit tests, top. The slot shares are asserted by `zm_dma_rd_share_checker` in every test, and no unit test holds the Gram reload or downlink channel client on purpose |
| zm_prec (downlink precoding apply, slot handling) | Built, unit tests, top (the eleven `top_dl_*_small` cases, `top_dl_exact_large` and `top_dl_with_ul_large`, on the RTL of commit 44531ff) |
| zm_dlw (per-PRB channel read shared with zm_gram, inverter feed, W = H^H X at 64 CMAC per cycle, per-PRB Frobenius norm with layer powers, weight rows to zm_prec, done records) | Built, unit tests with zm_gram and zm_inv in the loop, bit exact. Top (the eleven `top_dl_*_small` cases, `top_dl_exact_large` and `top_dl_with_ul_large`, on the RTL of commit 44531ff), taking only the Gram beats and inverter results of the downlink. At the W array's rate in both builds (`dlw_rate_large`, `dlw_rate_small`) |
| zm_sched downlink control, zm_sched_dl (downlink queue of 64 jobs, validation, slots closed in ring order, missing-slot rule, aborts passed on by tag, AXI errors, downlink completion records and their merge with the uplink records, flush) | Built, unit tests with models of zm_dlw and zm_prec (`sched_dl_*`), top (the eleven `top_dl_*_small` cases, `top_dl_exact_large` and `top_dl_with_ul_large`, on the RTL of commit 44531ff) |

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, stream framing, descriptors, completion records, registers (`doc/registers.rst`), errors, abort, flush, reset, contention rules |
| `doc/algorithm.rst` | Algorithm, formats between units, normalization and SINR rules |
| `doc/design_review.rst` | Review findings, their fixes and the tests that cover them |
| `doc/verification.rst` | Test plan, the double-precision model and the top-level testbench |
| `doc/units/*.rst` | Bit-exact specification and measured figures of each unit |
| `doc/synthesis.rst` | Synthesis flow, constraints and the runs made so far |
| `sw/zm_regs.h` | Register header |

## Build and test

The test command is `make ci`. It runs `make lint` (Verilator `-Wall` and slang on both builds,
waivers with their reasons in `rtl/lint/waivers.vlt`), `make elab`, `make test`, `make mutants`
and `make formal` (the SymbiYosys proofs of `dv/formal`, `doc/verification.rst`, section 9)
side by side on one make jobserver with as many slots as the machine has cores (`JOBS`). A failing
check lets the others finish, and then fails the run. `.ci/run` installs the Debian and Python
packages these use and runs `make ci`.

`make test` runs the model self-tests with pytest, then the tests of `dv/tb/*/tests.list` that
belong to no group with Verilator, random initial state and assertions on. These are every unit
test and thirty-nine small-build top-level tests chosen so that each feature keeps one case in the
per-landing run. The large-build top-level cases, `top_multi_job_large` among them, are in the
`full` group, because the large top-level model alone takes about 22 processor-minutes to build,
which the two-core limit of `.ci/run` does not leave. The large build is linted and elaborated in
every run, and every unit has large-build tests in `make test`. The tests are listed below.

| Feature | Small-build tests in `make test` |
|---|---|
| Reset, registers, APB in reset | `top_reset_small`, `top_registers_small`, `top_apb_reset_small` |
| First pass, OFDM and DFT-spread, every modulation | `top_mixed_small` |
| Several jobs in one slot, back-to-back slots | `top_multi_job_small`, `top_back_to_back_short_small` |
| Abort, flush | `top_abort_small`, `top_flush_small` |
| Descriptor rejects, `SLOT_MISSING`, AXI read error on a table | `top_rejects_small`, `top_slot_rejects_small`, `top_table_error_small` |
| Slot start inside a slot, which ends the cut slot as a framing error | `top_slot_start_inside_small` |
| Neumann-mode uplink inversion, 20 dB power spread | `top_neumann_small`, `top_neumann_spread_small` |
| Feedback pass of a layer at Delta_p = 2^-12 that shares its channel | `top_two_pass_shared_rho_small` |
| A layer at rho near 1 beside normal layers, two users on one channel at rho near 1 | `top_two_pass_rho_beside_normal_small`, `top_three_pass_rho_identical_users_small` (known) |
| Feedback passes, two, three, and one, two and four in one slot | `top_two_pass_ofdm_64qam_small`, `top_three_pass_small`, `top_pass_mix_small` |
| gamma_p of every pass and the inverse residual against the condition number, both inversion modes | `top_two_pass_neumann_small`, and the `_invariants` post checks of the three feedback tests above |
| Downlink, exact and Neumann mode, 20 dB power spread | `top_dl_exact_small`, `top_dl_neumann_small`, `top_dl_neumann_spread_small` |
| Downlink share of zm_gram and zm_inv beside loaded uplink slots | `top_dl_share_short_small`, `top_dl_grant_share_short_small` |
| Slot start while a descriptor of its slot is in validation or waits for a slot entry, a lost slot ended at the newer slot's start | `top_sched_entries_full_small`, `top_sched_missing_at_start_small` |
| A queued job aborted while the stream of the slot ahead is paused | `top_abort_queued_paused_small` |
| Flush with a downlink job held for its slot, a flush that cuts an open downlink slot before the next, the downlink queue after `ABORT_ALL`, a flush during channel table reads | `top_dl_flush_open_small`, `top_dl_flush_open_next_small`, `_early_small`, `_late_small`, `top_dl_abort_all_queue_small`, `top_ul_flush_reads_small` |
| Reset falling between clock edges with transfers waiting on every output | `top_reset_between_edges_small` |

The cases `top_back_to_back_short_small` and `top_dl_share_short_small` hold the first two slots of
the three-slot cases `top_back_to_back_small` and `top_dl_share_small`, and
`top_dl_grant_share_short_small` is `top_dl_grant_share_small` on 96 PRBs in place of 273.
The cases of one output held while the other direction keeps its pace, `top_dliq_stall_paced_small`
and `top_llr_stall_paced_small` and their two-slot twins `top_dliq_stall_paced_short_small` and
`top_llr_stall_paced_short_small`, run in the `full` group only, because the twins took 926 and 905
seconds of simulation on this version and `.ci/run` with them missed the two-core limit (Known
issues). That feature therefore has no case in the per-landing run.

`make test-full` runs the model self-tests and every test of every list. It adds the `full`
group, which holds the other small-build and large-build top-level cases, and the `long` group,
which holds the full-size zm_ingest tests and the full-load runs. `make test-long` runs the `long`
group alone. A test keeps its `known` flag in either group.

`make coverage` builds every model of `make test` a second time, with Verilator line and user
coverage, in `build/cov` (`run_tests.py --coverage`), runs the simulations of `make test` there and
checks the merged data with `dv/scripts/coverage.py`. It fails below 90% of the lines or of the
branch points of the design files, checkers left out, on a cover point of `doc/verification.rst`,
section 8.1, that is neither hit nor excluded, and on a missing coverage file. Every exclusion
stands in `dv/coverage/exclusions.txt` with its reason. The target is not part of `make ci`, for
the reason given in the known issues ("CI time on two cores, `make coverage` not in `make ci`").

`make coverage` has not been run to its end. On commit f26c282, 88 of the 282 simulations of
`make test` were run with coverage (`doc/verification.rst`, section 8.3), without the large-build
model and without the unit tests of ten units, and the check failed on the 194 simulations without
data and on two cover bins not hit, the stall of `m_axis_dliq` and the DFT size class of 3 with 5.
The figures of those simulations, with no exclusion, are listed below per RTL folder.

| RTL folder | Lines hit | % | Branch points hit | % |
|---|---|---|---|---|
| common | 480/483 | 99.4 | 410/412 | 99.5 |
| demap | 536/584 | 91.8 | 295/320 | 92.2 |
| dfe | 1364/1390 | 98.1 | 794/841 | 94.4 |
| dft | 508/511 | 99.4 | 221/237 | 93.2 |
| dlw | 707/724 | 97.7 | 430/452 | 95.1 |
| dma_regs | 505/527 | 95.8 | 335/357 | 93.8 |
| gram | 503/513 | 98.1 | 283/296 | 95.6 |
| ingest | 223/223 | 100.0 | 113/116 | 97.4 |
| inv | 1072/1077 | 99.5 | 606/613 | 98.9 |
| mf | 270/275 | 98.2 | 154/159 | 96.9 |
| prec | 263/278 | 94.6 | 176/191 | 92.1 |
| sched | 1364/1418 | 96.2 | 871/913 | 95.4 |
| top | 5/5 | 100.0 | 7/7 | 100.0 |
| Total | 7800/8008 | 97.4 | 4695/4914 | 95.5 |

Runs of this version, 2026-12-24. `.ci/run` ran on a clean clone of commit 5117602, which has the
RTL and mutant table of this version, with an empty `HOME` and `CI=true`, pinned to two cores with
`taskset -c 0,1` while other runs used the other six. When this README was written it had run for
118 minutes, past the 100 minutes asked for two cores, and had not ended. By then `make lint`,
`make elab` and `make formal` had passed, `make mutants` had killed every other row it had reported,
with M14 and M28 waived and M46, M48 and M49 proved equivalent, the model self-tests gave 838 passed and 16 expected failures, and
every simulation of `make test` it had reported passed. Later commits move
`top_dliq_stall_paced_short_small` and `top_llr_stall_paced_short_small` (926 and 905 seconds of
simulation) from `make test` to the `full` group and change documents and `known` flags of the
`full` group, and that state of `.ci/run` was not timed on two cores. The 8-core machine was not
measured alone.

`make test-full` was run in parts on commit 5117602, on six cores beside the two-core `.ci/run`.
The unit tests of zm_sched, zm_sched_dl, zm_dlw and zm_prec in both builds passed (139), the
small-build top-level tests of `make test` passed (41, with the known failure of
`top_three_pass_rho_identical_users_small`), and 21 cases of the `full` group chosen for the
changes of this version passed, among them the four small paused-stream abort cases, the four
small mid-slot downlink abort cases, `top_abort_backpressure_d16_small` and
`top_sched_abort_tag_reuse_small`. The rest of the `full` group ran as `run_tests.py --group full
-j 5` and had passed 11 tests with no failure when this README was written, most of the group not
ended. The `long` group was not run on this version. `top_throughput_*` and `top_capacity_*` last
ran on commits 0479560 and ccca2e2 (Measured results).

Each testbench is built once for each set of Verilator arguments, and tests with the same stimulus
share one simulation and run their own checks on it. The test runner verilates, compiles and
simulates in separate steps that take their slots from the jobserver, and it starts the work with
the longest time limit first, so the large top-level testbench is verilated at once and its C++
compiles on every slot that the shorter tests leave free. Each run of the runner keeps one slot
of its own and takes the others from the jobserver, so a run can always go on with its own work
while another run waits for a build lock that it holds. Among the simulations, those that took the
most processor time in an earlier run in the same build folder start first, and the runner keeps
these times in `build/test/durations.tsv`. The runner compiles every model with `-O0` for `OPT_FAST`, `OPT_SLOW` and `OPT_GLOBAL`,
because the unit simulations take seconds and at the `-Os` of the Verilator makefile their compiles
cost several times as much processor time. The top-level testbenches compile the code that runs in
every cycle with `-O1`, given as `-MAKEFLAGS OPT_FAST=-O1` in their arguments, which the runner
passes to the model's make after its defaults. The large top-level testbench is verilated with `--output-split-cfuncs
2000`, which cuts its largest functions into pieces that gcc compiles in much less time. A model whose sources and arguments are unchanged
since its last verilation in the same build folder is neither verilated nor compiled again. The C++
compiles go through ccache when it is installed, with the cache in `build/ccache`. The runner takes
the wall and processor time of every verilation, compile and simulation, writes them to
`build/test/times.tsv`, and prints their sums per build key and per simulation
(`build/test/times.txt`) before its last line.

`make mutants` applies each deliberate one-line fault of `dv/mutants/table.tsv` to a copy inside
`build` and runs its test there. Before the first fault of each testbench, the unchanged testbench
is built in `build/test` with `run_tests.py --build-only`, under the same lock as `make test`, so
the copies take every object that the fault does not change from the cache and `make test` finds
that model built. The first fault of each testbench runs before the others of that testbench. The
faults run with `+stop_on_fail`, with which a unit testbench ends its simulation at the first
failing check, and a test run without it reports as before. Each fault's output is kept in
`build/mutants`, with the processor time of every step in `build/mutants/times.txt`.

`make elab` elaborates the small build and then the large build with Yosys `read_slang`, with
unpacked arrays read as registers, which is what the RAM wrappers leave to synthesis. Read as
memories, the arrays written in loops became memory cells with thousands of ports, and the check
pass did not finish on them. Each build gets the same four checks. No process is left unlowered,
there is no latch cell, and Yosys `check -assert` finds no combinational loop, no undriven net that
is read and no net with more than one driver. A latch that the frontend builds as a feedback
multiplexer is reported as a loop. The frontend drives a variable that is never assigned, or the
bits of it that are never assigned, through a buffer from a constant with x bits, which the check
pass counts as a driver. The last check therefore lists every buffer whose input holds such a
constant, alone or in a concatenation, with the signal that it drives, and fails on any.

The small build is checked flat, so loops that pass through module ports are found as well, and
every instance is checked in place. The large build keeps its hierarchy, because the check pass
does not finish on it flat. The frontend then gives each instance a module of its own, so every
module definition with every parameter set of the large build is checked at least once, but a loop
that passes through a module port is found only in the small build. On the RTL with the
rebuilt zm_dlw output stage, `make elab-small` took 6 minutes 21 seconds at a peak of 8.6 GB and
`make elab-large` 17 minutes 4 seconds at a peak of 3.0 GB, each on a shared machine beside one
test simulation. The `.ci/run` above peaked at 8.6 GB of resident memory in one process.

`make synth UNIT=<unit> BUILD=<build>` runs the stock OpenROAD synthesis of one unit
(`doc/synthesis.rst`). `make measure-throughput`, `make measure-sinr`, `make measure-iteration`
and `make measure-precoder` measure the targets (`doc/verification.rst`, section 7), and
`make test-full` runs every test of every group. None of these is part of `make ci`.

## Measured results

The unit figures below were measured in simulation by the named tests, which `make test-rtl` runs
(the zm_ingest line rate by `make test-long`). The target figures and the synthesis figures were
measured by the make targets named in the table, outside the per-landing run. The synthesis
figures are those of the netlist before placement, timed at the slow corner against the
2,034 ps clock (`doc/synthesis.rst`, section 6). The zm_demap, zm_ingest, zm_dfe, zm_inv, zm_sched, zm_sched_dl, zm_dma_regs, zm_gram, zm_prec and zm_mf rows were measured on this version, on the commits named in them, with half of the cycle left to the neighbour on each side of a port. The zm_dlw run was made on the commit named in its row, with a quarter of the cycle left to the neighbour (`doc/synthesis.rst`, section 7).

| Figure | Build | Measured | Test or target |
|---|---|---|---|
| zm_dft samples per cycle in and out, 192 mixed blocks | both | 4.000 / 4.000 | `dft_rate` |
| zm_gram cycles per granule | large / small | 136.00 / 36.00 | `gram_perf_large`, `gram_perf_small` |
| zm_gram cycles per granule, back-to-back uplink jobs of one granule | large / small | 136.00 / 36.00 | `gram_perf_short_large`, `gram_perf_short_small` |
| zm_inv initiation interval, 220 inversions | large | 32.00 cycles | `inv_rate` |
| zm_inv Neumann request interval, 40 requests, P = 1 / 2 / 3 / 4 | large | 68.00 / 140.00 / 176.34 / 204.00 cycles | `inv_neumann_rate_p1` to `inv_neumann_rate_p4` |
| zm_inv Neumann request interval, 40 requests, P = 1 / 2 / 3 / 4 | small | 52.00 / 98.00 / 118.00 / 148.90 cycles | `inv_small_neumann_rate_p1` to `inv_small_neumann_rate_p4` |
| zm_inv request interval, three exact requests and one Neumann request with P = 4, repeated, 80 requests | large / small | 56.94 / 37.39 cycles | `inv_mixed_rate`, `inv_small_mixed_rate` |
| zm_mf cycles per RE | large / small | 3.98 / 1.99 | `mf_perf_large`, `mf_perf_small` |
| zm_mf cycles per RE, one slot's PRBs with the store latencies of the top level, granule 4 / 12 | large | 4.00 / 4.00 | `mf_rate_g4_large`, `mf_rate_g12_large` |
| zm_mf cycles per RE, one slot's PRBs with the store latencies of the top level, granule 4 / 12 | small | 2.00 / 2.00 | `mf_rate_g4_small`, `mf_rate_g12_small` |
| zm_dfe equalized REs per cycle, 600 REs | large / small | 1.000 / 1.000 | `dfe_rate_large`, `dfe_rate_small` |
| zm_prec REs per cycle | large / small | 0.2500 / 0.5000 | `prec_rate_large`, `prec_slot14_small` |
| zm_dfe feedback REs per cycle, feedback context alone | small | 0.500 | `dfe_fb_rate_small` |
| zm_dfe soft return, soft beats per cycle with the write port always granted | large / small | 1.000 / 1.000 | `dfe_soft_rate_large`, `dfe_soft_rate_small` |
| zm_dlw cycles per PRB, 40 PRBs (target 256 / 64) | large / small | 251.18 / 63.17 | `dlw_rate_large`, `dlw_rate_small` |
| zm_dma_regs read and write data beats per cycle | large | 1.000 / 1.000 | `dma_data_rate` |
| zm_ingest beats per cycle within a slot | both | 1.000 | `ingest_full_large`, `ingest_full_small` |
| Target slots at the air-interface pace beside a downlink slot, 8 slots, input stall cycles (target 0) | small | 0, on the RTL of commit ccca2e2 | `top_throughput_small` (`make test-long`) |
| Target slots at the air-interface pace, LLR output period of each slot (reported, not a target) | small | 245,740, 249,011, 245,600, 242,135 and 245,760 cycles for slots 1 to 5, 240,066 and 224,928 for slots 6 and 7, on the RTL of commit ccca2e2 | `top_throughput_small` (`make test-long`) |
| Target slots at the air-interface pace, mean LLR output period from slot 0 to slot 7 (target 245,760 cycles) | small | 241,891.4 cycles, on the RTL of commit ccca2e2 | `top_throughput_small` (`make test-long`) |
| Target slots at the air-interface pace, last LLR after the slot's last input beat (limit 491,520 cycles) | small | 143,325 to 173,636 cycles, on the RTL of commit ccca2e2 | `top_throughput_small` (`make test-long`) |
| Downlink slot beside the target slots, margin of the last antenna beat before the next slot period (target 0 or more) | small | 10,973 cycles in every slot, on the RTL of commit ccca2e2 | `top_throughput_small` (`make test-long`) |
| Target slots at the full input rate beside a downlink slot, steady LLR output period over 6 slots (target 245,760 cycles) | small | 144,192.6 cycles, on the RTL of commit ccca2e2 | `top_capacity_small` (`make test-long`) |
| Target slots at the air-interface pace beside a downlink slot, 8 slots, input stall cycles (target 0) | large | 0, on the RTL of commit 0479560 | `top_throughput_large` (`make measure-throughput`) |
| Target slots at the air-interface pace, LLR output period of each slot (reported, not a target) | large | 245,993, 245,550, 246,180, 245,824 and 245,904 cycles for slots 1 to 5, 235,879 and 243,327 for slots 6 and 7, on the RTL of commit 0479560 | `top_throughput_large` (`make measure-throughput`) |
| Target slots at the air-interface pace, last LLR after the slot's last input beat (limit 491,520 cycles) | large | 260,442 to 272,756 cycles, on the RTL of commit 0479560 | `top_throughput_large` (`make measure-throughput`) |
| Downlink slot beside the target slots, margin of the last antenna beat before the next slot period (target 0 or more) | large | 4,420 cycles in every slot, every symbol beat taken 4 cycles after its place in the pace, on the RTL of commit 0479560 | `top_throughput_large` (`make measure-throughput`) |
| Target slots at the air-interface pace, mean LLR output period from slot 0 to slot 7 (target 245,760 cycles) | large | 244,093.9 cycles (1,708,657 over 7), on the RTL of commit 0479560 | `top_throughput_large` (`make measure-throughput`) |
| Target slots at the full input rate beside a downlink slot, steady LLR output period over 6 slots (target 245,760 cycles) | large | 206,169.2 cycles (last LLR of slot 5 less that of slot 0, over 5), 208,326.8 without the last slot, which has no first pass beside its feedback pass; 120,370 input stall cycles in all, last-LLR latency 403,119 to 442,032 cycles, on the RTL of commit 0479560 | `top_capacity_large` (`make measure-throughput`) |
| Loaded single-pass slots at the full input rate, LLR output period (target 245,760 cycles per slot, two passes) | large | 229,320 cycles over 3 slots, before the change to the zm_mf channel queue | `top_full_load_large` (`make test-long`) |
| Last LLR after the slot's last input beat (limit 491,520 cycles) | large | 181,665, 227,525, 273,385 cycles over 3 slots, before the change to the zm_mf channel queue | `top_full_load_large` (`make test-long`) |
| Loaded single-pass slots at the full input rate, LLR output period | small | 91,756 cycles over 2 slots, against an input period of 91,732, on the RTL of commit 5d486f5 | `top_full_load_small` (`make test-long`) |
| Last LLR after the slot's last input beat | small | 47,212 and 47,236 cycles, on the RTL of commit 5d486f5 | `top_full_load_small` (`make test-long`) |
| Loaded single-pass OFDM slots of 273 PRBs at the full input rate, LLR output period | small | 94,304 cycles over 3 slots, against an input period of 91,728, on the RTL of commit f842118 | `top_full_load_ofdm_small` (`make test-long`) |
| Last LLR after the slot's last input beat | small | 23,351, 25,925 and 28,497 cycles, on the RTL of commit f842118 | `top_full_load_ofdm_small` (`make test-long`) |
| zm_dft samples per cycle in and out, 200 blocks of large and small sizes alternating | both | 4.000 / 4.000 | `dft_alternate` |
| First-pass SINR, bit-true model against double precision, 100 channels of 4 PRBs, mean over the draws of the worst layer and worst layer of a single draw (target 0.3 dB and 1 dB, judged by `make measure-sinr`) | large | OFDM -0.006 and -0.028 dB (20 dB SNR), -0.072 and -0.152 dB (30 dB SNR); DFT-s -0.011 and -0.049 dB, -0.130 and -0.280 dB, measured SINR, target met on commit ddf7310 | `make measure-sinr`, which runs `measure_sinr_top.py --build large --draws 100` for OFDM and DFT-s at seed 1 on the bit-true model |
| Uncoded BER per pass, bit-true model against the double-precision IB-DFE, Eb/N0 at BER 1e-2 and 1e-3 (target within 0.5 dB at every pass, pass 2 below pass 1) | small | passes 1 to 4 within 0.01 dB, pass 2 5.94 dB and 8.75 dB against pass 1 6.76 dB and 10.20 dB, on the model with the feedback gap of this version | `make measure-iteration` |
| Exact-mode sum rate against ideal ZF, bit-true model, 200 i.i.d. Rayleigh PRBs, 20 and 30 dB (target within 1%) | large / small | 0.9998 to 1.0002 / 0.9999 to 1.0002 | `make measure-precoder` |
| zm_mf cells, logic area, macros, worst setup slack, before placement | large | 2,515,119 cells, 315,011.2 µm² of logic, 45 fakeregfile_32x46 (3,708.6 µm²), +392.4 ps from a register to the column shift of zm_mf_array, 1.9 GB, 26.6 min, commit cdf5738 | `make synth UNIT=zm_mf BUILD=large` |
| zm_dma_regs cells, logic area, macros, worst setup slack, before placement | large | 129,074 cells, 17,915.1 µm² of logic, 32 fakeregfile_128x64 (8,806.0 µm²), -192.7 ps from `spill_write_data_valid` to `spill_write_data_ready`, +512.9 ps on paths that touch no port, 0.4 GB, 5.3 min, commit cdf5738 | `make synth UNIT=zm_dma_regs BUILD=large` |
| zm_sched cells, logic area, macros, worst setup slack, before placement | large | 319,002 cells, 43,499.7 µm² of logic, 39 fakeregfile_128x64 (10,732.3 µm²), -448.5 ps from `delta_data` to the owed-Delta counts, +376.9 ps on paths that touch no port, 1.3 GB, 42.8 min, commit 8bef768 | `make synth UNIT=zm_sched BUILD=large` |
| zm_sched_dl cells, logic area, macros, worst setup slack, before placement | large | 71,866 cells, 9,836.6 µm² of logic, 9 fakeregfile_32x46 (741.7 µm²), -713.2 ps from `query_slot` to `query_queued`, +872.8 ps on paths that touch no port, 0.4 GB, 9.3 min, commit 8bef768 | `make synth UNIT=zm_sched_dl BUILD=large` |
| zm_gram cells, logic area, macros, worst setup slack, before placement | large | 982,356 cells with 64 zm_cmul leaves, 124,665.1 µm² of logic, 82 fakeregfile_32x46 and 10 fakeregfile_64x64 (9,051.1 µm²), -372.1 ps from `ul_rows_valid` to `ul_req_ready`, +265.1 ps on paths that touch no port, 1.6 GB, 34.8 min, commit 876c07b | `make synth UNIT=zm_gram BUILD=large` |
| zm_dlw cells, logic area, macros, worst setup slack, before placement | large | 1,087,378 cells with 64 zm_cmul leaves, 137,797.7 µm² of logic, 57 fakeregfile_128x64 and 13 fakeregfile_32x46 (16,757.1 µm²), +116.0 ps from the registered exponents through the maximum tree of zm_dlw_array to a column shift, 2.5 GB, 28 min, commit 0269ec8, before the output stage gained its scaled W store and its own norm-step module, which have not been synthesized. A run on commit ef86ab7 was stopped for lack of time after 29 min, 14 of them in ABC cell mapping | `make synth UNIT=zm_dlw BUILD=large` |
| zm_prec cells, logic area, macros, worst setup slack, before placement | large | 2,453,068 cells with 256 zm_cmul leaves, 298,911.0 µm² of logic, 320 fakeram7_256x256 and 12 fakeregfile_32x46 (881,591.5 µm²), -675.6 ps from the slot number of the head beat of `dl_in_data` through the slot compares to `dl_in_ready`, +303.5 ps on paths that touch no port, 1.7 GB, 18.7 min, commit 4a5882f | `make synth UNIT=zm_prec BUILD=large` |
| zm_demap cells, logic area, macros, worst setup slack, before placement | large | 726,247 cells with 8 zm_demap_llr and 8 zm_demap_soft leaves, 97,236.7 µm² of logic, 176 fakeregfile_128x64 and 8 fakeregfile_64x64 (50,267.7 µm²), +413.1 ps from `soft_out_ready` through the soft FIFO pop of lane 1 to its read pointer, +416.1 ps on paths that touch no port, 1.3 GB, 10.6 min, commit 4e47615 | `make synth UNIT=zm_demap BUILD=large` |
| zm_ingest cells, logic area, macros, worst setup slack, before placement | large | 2,147,334 cells with 168 zm_ram_sp and 5 zm_ram_1r1w leaves, 236,284.2 µm² of logic, 3,640 fakeram7_256x256, 784 fakeram7_2048x39, 240 fakeregfile_128x64 and 13 fakeregfile_32x46 (12,713,394.5 µm²), -486.6 ps on the combinational grant from `antenna_read_addr` to `antenna_read_gnt`, +172.6 ps on paths that touch no port, 1.1 GB, 8.8 min, commit 52c8694 | `make synth UNIT=zm_ingest BUILD=large` |
| zm_dfe synthesis | large | No unit figures. Its 256 array products are now zm_cmul leaves, 8,070 cells and 973.7 µm² with plain operands and 8,019 cells and 976.0 µm² with the first operand conjugated. The unit run with the leaves as black boxes was stopped for lack of time after 37 min in the cell mapping, at 6.3 GB in Yosys and 2.1 GB in the mapper, commit ea15c4d | `make synth UNIT=zm_dfe BUILD=large` |
| zm_inv synthesis | large | No unit figures. Leaf runs on this version: product-engine lane 144,549 cells (18,072.2 µm², 12.3 min, 1.0 GB), LDL^H lane 9,828 cells, pivot reciprocal 7,132 cells, Neumann unit 213,323 cells (29,365.6 µm², 21.2 min, 1.9 GB). zm_inv_form was stopped for lack of time, and zm_inv_yscale, zm_inv_resid and the unit remainder were not reached, commit b4fedb9 | `make synth UNIT=zm_inv BUILD=large` |
| zm_dft, zm_top synthesis | large | Not run on this version. zm_dft was stopped by hand after 3 min at 4.7 GB to keep within the memory share, and a second run was stopped for lack of time after 7 min at 5.3 GB, before cell mapping. A third run on the RTL of commit 8ff9d1c was stopped for lack of time after 46 min in ABC technology mapping. It was not started on commit cdf5738. No configuration exists for zm_top with the units as black boxes | `make synth UNIT=zm_dft BUILD=large` |
| Synthesis sum over the units with figures on this version | large | zm_demap, zm_ingest, zm_sched, zm_sched_dl, zm_dma_regs, zm_gram, zm_prec and zm_mf, on the commits of their rows: 9,344,066 cells, 1,143,359.6 µm² of logic, 13,678,293.4 µm² of macros | `make synth UNIT=<unit> BUILD=large` |
| Synthesis of earlier versions | large | zm_dlw (commit 0269ec8): 1,087,378 cells, 137,797.7 µm² of logic, 16,757.1 µm² of macros | `make synth UNIT=zm_dlw BUILD=large` |

## Known issues

Each row is an open point of this version: a target missed, a test that fails or was not run, a
check that is weaker than its rule, or a weakness found by reading. Tests named `known` in a
`tests.list` are run and reported but do not fail `make test`.

| Item | Reason |
|---|---|
| Full-rate single-pass runs miss the input rate | At one beat per cycle, which is faster than the air-interface pace, one OFDM job of 273 PRBs per slot (256QAM, granule 12, one pass) gives an LLR output period of 94,304 cycles against an input period of 91,728 in the small build, so the last-LLR latency grows by 2,576 cycles per slot (`top_full_load_ofdm_small`, `make test-long`, RTL of commit f842118). The two DFT-spread jobs of `top_full_load_small` give 91,756 against 91,732 cycles, 24 cycles per slot (RTL of commit aef291e). The small loss was traced to one idle cycle of the zm_mf slot-store reads at each of the 28 job symbols of a slot, upstream of the zm_mf request port and not caused by the sequencer's command pace or by the zm_mf credits. The cause of neither loss is found. At the air-interface pace the latency does not grow (`top_throughput_small`, `top_throughput_large`). The large build has not been run at the full input rate since the zm_mf channel queue was deepened |
| Uplink latency under LLR backpressure | `top_llr_stall_paced_small` holds `m_axis_llr_tready` low for 150,000 of every 200,000 cycles, and the last LLR of its slot 1 left 509,607 cycles after that slot's last input, past the 491,520 of the target, which is stated without output backpressure. The case checks the downlink pace only. `check_throughput.py --terms full` judges the output period and not the latency |
| Accuracy of a layer with rho near 1 on a shared channel | zm_dfe forms the feedback gain, `kappa` and the demapper weight from the gap (S X S G)_pp summed with its own exponent (zm_dfe specification, section 8.4), within the bound of the Algorithm Specification, section 9. Against the double-precision receiver (`test_dfe_rho.py`, `make test-model`), every figure of random channels stays within 0.3% and `kappa` within 0.1%. A layer that shares its channel with a layer at Delta = 1 has a gain error of 6% to 33% in exact mode and up to 220% in Neumann mode at Delta_p = 2^-12. The error is the entry error of X from zm_inv (its Q16.16 pivots) magnified by about 2 G_pp + 1, which zm_dfe does not reduce. With a layer 20 dB below the other on one channel, the Gram rounded to 16 bits is not positive definite in some granules and the weak layer's figures are off by 100% or more. These points are expected failures of `test_dfe_rho.py` |
| Pivot clamp of two users on identical channels | With layers 0 and 1 on identical channels, zm_inv clamps a first-pass pivot at `PIVOT_MIN` and flags the result singular and ill-conditioned, as its specification states, and X_pp of those layers is 0.25 where double precision gives 0.5. `top_identical_users_small` and `top_two_pass_identical_users_invariants_small` are bit exact against the model, and no test compares their SINR with double precision. `top_three_pass_rho_identical_users_small` and `_large` (weak user 20 dB below, condition number near 100) fail (known): a clamped pivot of the weak layer in pass 1 fails the residual invariant of `check_invariants.py`, and the gain and weight of both layers miss the 1 dB of `check_feedback_bound.py` |
| Targets measured on the bit-true model | `make measure-sinr`, `make measure-iteration` and `make measure-precoder` measure the bit-true model, to which the RTL is bit exact in the top-level cases. The 100-channel SINR run, the BER sweep and the sum-rate run were not simulated on the RTL |
| `top_abort_backpressure_large` not run under the pass rule (known) | Interface Specification section 13.1 lets a multi-pass job aborted between the acceptance of its slot start and the last beat of its slot send its erasures in pass 0 or pass 1, with `passes_done` 0, and the testbench takes the pass from the job's first erasure. `top_abort_backpressure_d16_small` passes with pass 0, `top_abort_backpressure_small` and `_d3000_small` with pass 1 (`run_tests.py --all`). The large case keeps `known` and has not been run under this rule. The model offers the choice of pass only for an abort after the next slot's start, so an abort a few cycles before that start, which section 13.1 also allows, has no case. The testbench matches the pass choice by tag, so a case that reused such a tag would force the later job to the same pass |
| Pass of an aborted multi-pass job | The pass in which an abort reaches a running job is not seen at the ports, so the step model of `top_sched_abort_tag_reuse_*` lists a record for each pass the abort may reach (zm_sched specification, sections 8.5 and 8.7), and the testbench takes the final pass from the `pass` field of the job's LLR blocks. A job aborted during a re-inversion whose record leaves before that pass's figures reports the figures of the pass before with the Delta of the aborted pass, and the model lists that record as well, so the check accepts more than one record per pass. `top_sched_abort_tag_reuse_small` passes. `top_sched_abort_tag_reuse_large` keeps `known`: it passed with this model before the pass rule of section 13.1 was added and has not been run since. The Interface Specification does not say when a pass has ended relative to the start of the next |
| Figures of a failed uplink job | Interface Specification section 9.5 gives a job that does not end `OK` the figures of its last pass whose weights were complete before its record, or zero, and which applies is not seen at the ports, so the top-level record check accepts either for a failed job. Records of failed jobs are compared only in the cases that set `check_failed_words`. The granules left unread by a failed job are inverted as zero Gram matrices and counted in its record, and no case compares those counts |
| Multi-pass jobs with a zero `symbol_mask` | Such a job takes pass 0 as its final pass and reports `passes_done` equal to `passes` (Interface Specification section 11.1). The reference model gives it first-pass figures and the Delta field 65,535 from the same rule, not from figures of its own |
| Intake checks against aborted jobs at the top level | `REJ_OVERLAP` and `REJ_LAST` leave out the failed and aborted jobs of a queued slot, and `REJ_JOB_COUNT` still counts them, because a slot keeps 32 job places (Interface Specification, section 4.2, zm_sched specification, section 3.1). `sched_last_aborted`, `sched_overlap_aborted` and their large twins check this in the unit testbench, and at the top level only `REJ_OVERLAP` is checked (`top_sched_overlap_aborted_*`). The top-level model counts aborted jobs in its `REJ_LAST` check, and no case aborts a `last_in_slot` job and then posts another job of its slot |
| Paused-stream abort cases of the large build (known) | `top_abort_queued_paused_small` and its three small twins abort a queued job while the stream of the slot ahead is paused, and pass: the last erasure left 714 cycles and the record 726 cycles after the abort, inside the pause. `top_abort_queued_paused_large` and `top_abort_queued_paused_two_pass_large` have not been run and keep `known` |
| Downlink abort, open points | A downlink job aborted before it has gone to zm_dlw is sent to zm_dlw with `aborted` set, without channel reads, Gram or inverter work, unless it is alone in its slot or a flush runs, and its slot goes out as zeros with `error` while the other jobs of the slot end `INPUT_ERROR` (Interface Specification, section 13.1, `sched_dl_abort_mid`, `sched_dl_abort_first`, `dlw_aborted_small`, `top_dl_abort_mid_*_small`). `top_dl_abort_mid_third_small`, whose third job is aborted before its channel reads, sent the slot with a framing error and `DlErr` before this repair and now passes. `top_dl_abort_mid_large` has not been run. The slot start of such a slot is held one or two cycles longer while an aborted held job is sent or dropped, which was not measured. `STATUS.IDLE` can read 1 while the zeros of a slot whose jobs were all aborted still leave on `m_axis_dliq` (Interface Specification, section 10.4), and no bound in cycles is given for IDLE after a slot. The testbench compares words 1 to 47 of failed downlink records only where a case sets `check_failed_words`, so their counts are not checked in these cases. The zm_sched_dl testbench models the open-slot flag of zm_dlw on its own, so the connection of the two units is exercised only at the top level |
| Spill sets of the top-level model | The top-level model gives spill sets to accepted slots in turn, while zm_sched gives a slot the lowest free set when its first multi-pass job is read (Interface Specification, section 9.7). Both give set 0 to the first slot, the only slot of `top_spill_write_error_*` and `top_reload_error_*`. The model refuses a spill write error outside the first slot |
| Feedback cases placed by block counts | `top_abort_queued_feedback_small` and `top_reset_overlap_small` place their event by an LLR block count and do not check that the next slot is in its first pass at that point. The same-cycle and flushed-slot cases of the `symbol_done` match of zm_sched are reached by no test (zm_sched specification, section 10) |
| Top-level cases that have not shown their fault | `top_sched_entries_full_small`, `top_dl_abort_last_open_two_small`, `top_dl_flush_open_next_*` and `top_dliq_stall_paced_small` passed on the RTL before the repairs they were written for. The faults are shown by the unit tests `sched_bind_entry_room`, `sched_large_entry_room` and `dlw_flush_open_*`. The `top_dl_fail_window_*` cases do not show from the ports whether an offset fell inside the old failure window |
| Downlink cases without a large twin | Of the downlink cases, only `top_dl_exact`, `top_dl_with_ul`, `top_dl_neumann_spread`, `top_dl_flush_open`, `top_dl_flush_open_next` and its `_three` variant, `top_dl_abort_all_queue`, `top_dl_abort_last_open` and `top_dl_abort_mid` have a large-build twin, and no top-level case measures how long downlink beats wait |
| Slot start inside a slot | `top_slot_start_inside_small` and `top_slot_start_inside_boundary_small` pass, but in both every block before the cut left normal, so the erasure tail allowed for them was not exercised. No case sends a `tlast` error on the beat of the early start, or an early start that repeats an accepted slot number |
| Flush bounds | The terms of Interface Specification section 13.2 were derived by reading the RTL. The top-level flush cases take T_UL as zero and 4,000 cycles for T_G and T_I, so F, E and G_U are not checked at the top. `top_ul_flush_reads_large` ended flushes of 345, 699 and 735 granules after 13,329, 24,938 and 26,184 cycles, below G_U. A job or downlink request in Neumann mode has no bound. During a flush zm_dma_rd_mgr answers every granted burst locally, and a client that stopped taking read data would hold the flush open (zm_sched cannot, zm_dlw and the Gram reload were not checked) |
| Neumann requests one at a time | The Neumann unit of zm_inv holds one matrix, so a Neumann request waits for the one before it: requests follow each other every 68, 140, 176 and 204 cycles for P = 1 to 4 (large build, `inv_neumann_rate_p1` to `_p4`), and three exact requests with one Neumann request of P = 4 take 4 x 57.87 cycles (`inv_mixed_rate`). The assertion `a_series_on_time` checks in every test that a Neumann result is ready in time, which is not proven for every traffic pattern |
| zm_inv error bounds measured, not derived | The entry-error bounds of the zm_inv specification, the Neumann bound of 2 `RESID_BOUND` among them, were measured with the bit-true model on one matrix family and on four users with power spreads up to 30 dB. The ill-conditioned flag is guaranteed from a condition number of 3 x 10^4, and only `top_two_pass_identical_users_invariants_small` reaches it at the top level |
| Expected failures of model self-tests | `test_ill_conditioned_flag[10000.0]` and `test_residual_against_recomputed[1000000.0]` (`test_inv.py`), the SINR log-table bound of zm_dfe (3.37 against a stated 3 units of 256 x log2, `test_dfe.py`) and 13 points of `test_dfe_rho.py` (see the rho row) |
| Soft-return hold checked against the largest command | `dfe_soft_hold_small` and `dfe_soft_hold_lane_small` check the wait of a soft beat against the largest command of the test (2,625 and 2,529 cycles against 3,264 and 3,204), not the tighter bound per command of the zm_dfe specification, section 8.6 |
| `sched_handover_wait` reaches its wait with few seeds | With seeds 2, 3, 4, 6 and 7 (`run_tests.py --seed`) the scenario of slot 102 waiting for its first region is not reached and the test fails its own scenario check. The seed of `make test` reaches it |
| zm_dft rounds its per-block shift half to even | A deliberate exception to the project rounding rule, stated in its specification, to avoid a bias at the zero-frequency output |
| Synthesis on this version: six units miss the port budget, four without figures | `make synth` synthesizes the repeated blocks of a unit once and the unit with them as black boxes, with half of the cycle left to the neighbour on each port (`doc/synthesis.rst`, sections 4 and 6). zm_demap (+413.1 ps) and zm_mf (+392.4 ps) meet the clock. zm_ingest, zm_sched, zm_sched_dl, zm_dma_regs, zm_gram and zm_prec meet it on every path inside the unit and miss the port budget. zm_ingest misses by 486.6 ps on its combinational read grants, and a registered grant would change its interface. zm_sched misses by 448.5 ps on the owed-Delta update (its own row), by 411.0 ps from the `gram_spill_data` tag to the spill unit and by 161.7 ps to `ul_desc_ready`. zm_sched_dl misses by 713.2 ps from `query_slot` to `query_queued` and by 265.6 ps from the abort inputs to `abort_out_tag`. zm_dma_regs misses by 192.7 ps from `spill_write_data_valid` to `spill_write_data_ready` and by about 50 ps on `cpl_room` and `cpl_ready`, zm_gram by 372.1 ps from the row-stream valids to the request readies and by 309.2 ps from `chan_store_gnt`, and zm_prec by 675.6 ps from the slot number of the head beat of `dl_in_data` to `dl_in_ready`. A path straight from an input to an output has no budget under the half-cycle rule. zm_sched has five such paths, and zm_dma_regs, zm_gram and zm_prec have more, each of which needs a buffer of two beats on the input, as in zm_demap (`doc/synthesis.rst`, section 6.2). The zm_sched and zm_sched_dl figures are of commit 8bef768, before the downlink abort changes of zm_sched_dl in this version. zm_dlw was stopped after 29 minutes in ABC cell mapping, zm_dft was not started, and zm_dfe and zm_inv have leaf figures only. zm_top has no synthesis configuration with the units as black boxes, so the logic of zm_top between the units is not timed. No hold or fast-corner timing was run, and `make pnr` does not exist |
| Owed Delta records, timing | Each live uplink job counts the Delta records it is owed, and its record waits for zero (zm_sched specification, section 8.2). The update compares the tag of an arriving Delta record with each of the 96 job entries and subtracts in the same cycle. `make synth UNIT=zm_sched BUILD=large` on the RTL of commit 8bef768 gave 319,002 cells and 43,499.7 µm² of logic, +376.9 ps on paths inside the unit, and -448.5 ps from the `delta_data` input, with its half-cycle port budget, to `job_delta_owed`, so zm_sched misses the clock on that path. Registering the Delta record before the update would remove it. |
| Modules past the split rule | zm_sched.sv (about 1,500 lines), zm_dfe_weights.sv (about 1,050) and zm_sched_dl.sv (about 630 lines of logic) are past the 600 lines of logic at which a module is split |
| Coverage not measured in full | `make coverage` (`doc/verification.rst`, section 8) has not been run to its end and its check has not passed. A partial run on commit f26c282 (88 of 282 simulations, no large-build model, ten units without their unit tests) gave 97.4% of lines and 95.5% of branch points with no exclusion, and two cover bins not hit. It is not in `make ci`, because the partial run alone took about 74 processor-minutes |
| Formal proofs partial | `make formal` proves zm_fifo in flops, the share of zm_wrr_arb, the region credits and owners of zm_sched at two buffers of two symbols and its LLR stream stage at four jobs, without bound, and the reorder buffer of zm_dma_rd_mgr at two clients and two slots for 18 cycles from reset only (`doc/verification.rst`, section 9). Not proven are zm_fifo with RAM storage, the reorder buffer at depth or full size, its read latency bound, the region owners at full size with the assumptions their proof makes of the sequencer, and the LLR block count of a zm_sched job across passes and aborts. `zm_wrr_arb_checker` fails when `share` is lowered while the last requester waits, and the shared-block specification does not say whether `share` may change then |
| Mutant waivers and proofs | M14 and M28 are waived as equivalent, the two waivers allowed. M28's eqy proof covers the 16-layer build only. M46, M48 and M49 are proved equivalent by eqy at reduced sizes (zm_dft_slot with `SLOT` 0, zm_inv_neumann with two layers), and `make mutants` reads their waiver text without running the proofs again |
| Loops through module ports of the large build | `make elab-large` checks each module on its own, so a loop through module ports is found only where it is also in the small build |
| `top_slot_drop_large` not run (known) | Not run since zm_ingest was placed at the top level. `top_slot_drop_small` runs in `make ci` and passes |
| CI time on two cores, `make coverage` not in `make ci` | `.ci/run` of commit 5117602 ran past 118 minutes on two cores (test section), past the limit of 100, against 91 minutes 8 seconds on the version before. The two paced short twins (about 30 processor-minutes) have since moved to the `full` group, and the time of `.ci/run` without them was not measured on two cores. The 8-core machine was not measured alone. `make coverage` is left out of `make ci`, because a partial run on commit f26c282 already took about 74 processor-minutes for 81 of its 282 simulations (`doc/verification.rst`, section 8.4). Coverage in CI, which the requirements ask for, needs the per-landing run shortened first |
