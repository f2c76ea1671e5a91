# Zlarin-MIMO

Zlarin-MIMO is a massive-MIMO baseband engine for one 100 MHz carrier (3,276 subcarriers at 30 kHz,
14 symbols per slot) in SystemVerilog for ASAP7 at 491.52 MHz. The uplink is an iterative block
decision-feedback (IB-DFE) detector for DFT-spread and OFDM layers, from frequency-domain antenna
samples to per-layer LLRs in one to four passes. The downlink is a regularized zero-forcing
precoder. The large build has 64 antennas and 16 layers, the small build 32 antennas and 8 layers,
with the same ports.

The uplink first pass runs end to end at the top level: descriptors from the ring, channel and
noise tables over AXI, antenna samples on `s_axis_ul`, LLR blocks on `m_axis_llr` and completion
records in the completion ring, bit exact against the reference model in both builds. Each job
inverts exactly or with a Neumann series of 1 to 4 factors that falls back to the exact inverse
when its row-scaled residual is above the bound, which holds every delivered Neumann entry within
2 `RESID_BOUND` of the exact inverse, also for users 20 dB apart in power. The feedback passes run at the top level: zm_sched spills
the first-pass Gram and reloads it, re-inverts every granule with the layer scales of the pass and
sequences the feedback context of zm_dfe, whose soft means return through DFT instance #1 into the
slot store while its equalized blocks go through DFT instance #2 to demapper lane 1. A slot hands
its slot-store buffer to the next slot after its first pass, so its feedback passes overlap the
next slot's first pass. Jobs of two, three and four passes, mixed in one slot and over
back-to-back slots, with aborts, flushes, resets and AXI errors among them, give LLRs and
completion records bit exact against the reference model in the small build, and the large build
gives the same for its two-, three- and four-pass twins. The
downlink runs at the top level as well: zm_sched_dl takes downlink descriptors from their ring,
zm_dlw computes the weights of each PRB through the shared zm_gram and zm_inv into a weight
buffer of zm_prec, and zm_prec precodes `s_axis_dl` onto `m_axis_dliq`. The small-build
downlink cases, among them a full slot of 273 PRBs in exact mode, a Neumann-mode slot, several
jobs per slot, aborts and a flush, give every output beat and completion record bit exact, and
the full slot, alone and beside an uplink slot, does so in the large build as well. Downlink
slots posted one slot ahead get their weights in time beside loaded uplink slots, with the
downlink share of zm_gram and zm_inv checked at their ports. A downlink job whose channel read fails sends
zeros with `error` in every symbol of its slot, and a flush ends the jobs of both directions before
`FlushDone`. zm_gram and zm_inv keep the results of each direction in an output queue of its own,
reserved when a request is granted, so a stall of `m_axis_dliq` or `m_axis_llr` leaves the other
direction running (Interface Specification, section 14). The large build meets the throughput
target: 8 two-pass target slots at the air-interface pace beside a full downlink slot in every
slot period gave no input stall, a mean LLR output period of 244,094 cycles and last-LLR
latencies up to 272,756 cycles, and the same load at the full input rate a steady output period
of 206,169 cycles (`make measure-throughput`, on the RTL of commit 0479560, before the
scheduler and flush repairs of this version, and not run again since). The engine is not complete: the accuracy of a
layer with rho near 1 that shares its channel with a stronger layer, up to 2,576 cycles per slot
of the single-pass runs at the full input rate, coverage in CI, the synthesis of several units and
the port timing of zm_sched are open (see Known issues).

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
test and forty-one small-build top-level tests chosen so that each feature keeps one case in the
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
| One output held while the other direction keeps its pace | `top_dliq_stall_paced_short_small`, `top_llr_stall_paced_short_small` |

The cases `top_back_to_back_short_small` and `top_dl_share_short_small` hold the first two slots of
the three-slot cases `top_back_to_back_small` and `top_dl_share_small`, and
`top_dl_grant_share_short_small` is `top_dl_grant_share_small` on 96 PRBs in place of 273.
`top_dliq_stall_paced_short_small` and `top_llr_stall_paced_short_small` hold the first two slots
of both directions of `top_dliq_stall_paced_small` and `top_llr_stall_paced_small`, with the same
pass criteria. The first holds `m_axis_dliq_tready` low from cycle 4,240 of slot period 0 in place
of slot period 1, so that the hold still falls while the weights of the next downlink slot are
computed, and the second holds `m_axis_llr_tready` low twice in place of four times. The twins
took 545 and 493 processor-seconds of simulation against 744 and 707 for the long cases, on the RTL
of commit 80bb3f2 (`doc/verification.rst`, section 4.9). The longer cases run in the `full` group.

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

Runs of this version, 2026-12-24. `.ci/run` ran on a clean clone of commit 92ac44a, which has the
RTL, tests and mutant table of this version (later commits change documents and the `known` flags
of `full`-group tests only), with an empty `HOME` and `CI=true`, pinned to two cores with
`taskset -c 0,1` while other runs used the other six. It passed in 91 minutes 8 seconds of wall
time against the 100 minutes asked for two cores: `make lint`, `make elab` and `make formal`
passed, `make mutants` killed 47 of 52 rows with M14 and M28 waived and M46, M48 and M49 proved
equivalent, the model self-tests gave 833 passed and 16 expected failures, and `make test` passed
394 simulations with 0 failures and the known failure of `top_three_pass_rho_identical_users_small`.
The simulations of `make test` took 133 processor-minutes, of which the small top-level model took
19 to build and 58 to simulate. The version before, with `top_multi_job_large` still in
`make test`, took 92 minutes 43 seconds on two cores in the same conditions. The 8-core machine was
not measured alone. Before it, on the same RTL, `make lint` passed and the tests of `make test`
passed on six cores (394 passed, 0 failed).

`make test-full` was run in parts on the RTL of commit 92ac44a. `make test` ran as above, and the
`full` group ran as `run_tests.py --group full -j 6` on six cores beside the two-core `.ci/run`.
When this README was written it had passed 60 tests with 0 unexpected failures, among them
every new case of this version in the small build, `top_sched_overlap_aborted_large`,
`top_dl_abort_last_open_large`, `top_dl_flush_open_next_large`, `top_dl_flush_open_next_three_large`,
`top_ul_flush_reads_large`, `top_sched_far_spill_large`, `top_sched_mask_zero_two_large`,
`_four_large` and `top_multi_job_large`, and the known-issue tests `top_abort_backpressure_large`,
`top_three_pass_rho_identical_users_large` and `top_sched_abort_tag_reuse_large` had failed as
listed. The rest of the group, mostly large-build cases, had not ended.
`top_sched_mask_zero_two_small` and `_four_small` passed in a separate run. The `long` group was not
run on this version. `top_throughput_*` and `top_capacity_*` last ran on commits 0479560 and
ccca2e2 (Measured results), `top_full_load_ofdm_small` on commit f842118, and `top_full_load_*`
other than the OFDM case, `ingest_full_*` and `top_slot_drop_large` were not run on this version.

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

| Item | Reason |
|---|---|
| Feedback passes, open points | Every feedback case of `dv/tb/top/tests.list` passes bit exact on this RTL in both builds and none carries `known` (test section). Before the buffer hand-over, the model was corrected to the zm_sched specification in four places. A failed job reports the figures of the last stats record it received and the Delta of section 8.7 (sections 6.2 and 8.7). The job of a reload error takes its pass-1 figures from the zero data that the testbench memory returns with SLVERR. An abort or flush placed by final-pass blocks comes after the next slot's start has been accepted, so that slot is not dropped and its two-pass job sends its erasures in pass 1 (section 8.5, case key `next_slot_bound`). A spill write error of the first slot fails its job during pass 0, so its erasures belong to pass 1 (sections 5.2, 8.1 and 8.5), and the model refuses a spill write error outside the first slot, where the pass depends on timing. `top_abort_queued_feedback_small` aborts a two-pass job of a third slot that waits in the queue without a buffer, and `top_reset_overlap_small` resets the engine after 56 of the 112 final-pass blocks of a two-pass job while the next slot's two-pass job is in its first pass. Both place their event by an LLR block count, and neither checks by itself that the next slot is in its first pass at that point. zm_sched now hands an entry's buffer to the next slot once the entry's first pass has ended, each slot-store region records its owner entry, and a slot-corrupt event is matched by buffer and slot number (zm_sched specification, section 8.6). The unit tests `sched_handover_overlap`, `sched_spill_set_wait` and `sched_handover_wait` cover review rows R23, R35, R36 and R39 with the task models of the unit testbench. Of the top-level runs that the review gives for those rows, that of R39 is `top_feedback_region_owner_small`, and the throughput run over two-pass slots of R18, R23 and R35 is `top_throughput_large` with its small twin, which ran 8 back-to-back two-pass slots with no slot dropped and every job `OK`. A job aborted during a feedback re-inversion can send its record while its `fb_weight_stats` is still due. The table reader now holds a later job with the same tag in the same buffer until those figures have arrived (zm_sched specification, section 8.3, `sched_late_figures`). Each `symbol_done` is matched to the entry last bound to its buffer, so a heir's arrival on a region that the owner's slot never wrote stays with the heir (section 8.6, `sched_heir_arrival`). The same-cycle and flushed-slot cases of that match are reached by no test (section 10) |
| Neumann requests limited by one matrix in the Neumann unit | The Neumann products run on the two product engines of the exact path in the slots that exact runs leave free, and each product loads its operands while the run before it is in the engine (zm_inv specification, section 10.7). Exact requests are accepted while the unit works, but the unit holds one matrix at a time, so a Neumann request waits for the one before it. Neumann requests follow each other every 68, 140, 176 and 204 cycles for P = 1 to 4 in the large build (`inv_neumann_rate_p1` to `_p4`), and three exact requests with one Neumann request of P = 4 take 4 x 57.87 cycles instead of 4 x 40 (`inv_mixed_rate`, 4 x 56.94 before exact requests of other clients could pass a waiting Neumann request). A Neumann request is offered to the arbiter only while the Neumann unit is free, so it never holds the grant from a request of another client (Interface Specification, section 14.3). The Neumann result must be ready when its slot in the output format comes, which the assertion `a_series_on_time` checks in every test but which is not proven for every traffic pattern. zm_inv_neumann and zm_inv_nscale each keep their own row-scaling pipeline |
| Downlink verified at the top level in thirteen cases | The eleven small-build downlink cases of `doc/verification.rst`, section 4.8, other than the three share cases, pass bit exact on every `m_axis_dliq` beat and completion record, without `known`. `top_dl_exact_small` and `top_dl_neumann_small` run in `make test` and the other nine in the `full` group. Their large-build twins `top_dl_exact_large` and `top_dl_with_ul_large` passed as well, on the RTL of this version (test section). The other nine cases have no large-build twin. zm_gram and zm_inv each keep an output queue per direction, reserved before a request is granted, and zm_top connects the uplink queues to zm_dfe and the downlink queues to zm_dlw, which `tb_zm_top_checker` asserts in every top-level test by the client of every beat (Interface Specification, sections 14.2 and 14.3). A request that cannot start, for lack of room in its queue or because the Neumann unit is busy, is not offered to the arbiter. `top_dl_grant_share_small` and its short twin give the downlink Neumann-mode jobs, because with exact-mode downlink requests, which can start while the uplink waits for the Neumann unit, the downlink never waited behind N' - 1 uplink grants and the short case failed its check that the share was reached (no downlink grant by the share in 96). With the Neumann-mode downlink, 94 of 96 and 271 of 273 downlink inversions were granted by the share (`doc/verification.rst`, section 4.9). `top_dliq_stall_paced_small` holds `m_axis_dliq_tready` low for most of a slot while two-pass uplink slots run at the air-interface pace, and `top_llr_stall_paced_small` holds `m_axis_llr_tready` low for long stretches while downlink slots keep their pace (`full` group, with short twins in `make test`). Both pass, but the first also passed on the RTL before the output queues, with the hold starting at cycle 120,000 or 250,000, so it has not shown the stall it guards against. Their large twins `top_dliq_stall_paced_large` and `top_llr_stall_paced_large` passed in the `full` group (test section). No top-level case measures how long downlink beats wait. A failed channel read reaches zm_prec on the job's last weight row, before its buffer can start a slot, and a flush ends every downlink job in zm_dlw and zm_prec before `FlushDone` (zm_sched_dl specification, sections 6 and 9, Interface Specification, section 13.2). Both are covered by unit tests (`prec_fail_*`, `prec_flush_*`, `dlw_fail_small`, `dlw_flush_small`, `sched_dl_axi`, `sched_dl_flush`, `sched_dl_flush_held`) and by the top-level cases `top_dl_fail_window_small` (with three more offsets of the slot start in the `full` group), `top_dl_flush_weights_small` and `top_dl_flush_precoding_small`. The failure-window cases pass on the RTL before this change as well, and the ports do not show whether any offset fell inside the few cycles of the old window. The flush bound of section 13.2 has been compared with these cases and `top_dl_flush_small` only, and its T_PRB term uses zm_gram and zm_inv latencies that no test measures. zm_sched_dl is instantiated beside zm_sched in zm_top rather than inside it. Three share cases load the downlink beside the uplink (`doc/verification.rst`, section 4.9). `top_dl_share_small` runs three loaded uplink slots with a downlink slot of 273 PRBs each, posted one slot ahead, and every downlink slot start was taken 4 cycles after it was offered, against a bound of 5, with both outputs bit exact (`make test`). `top_dl_grant_share_small` keeps zm_inv busy with Neumann-mode uplink requests at `DL_SHARE` 3, and the bound checkers of zm_inv and zm_gram found no grant against the rules, with 204 of 273 downlink inversions and 102 downlink granules granted by the share before the output queues per direction. Both run in `make test`, `top_dl_grant_share_small` in its short twin. `top_dl_burst_feedback_small` posts a burst of five downlink jobs while a two-pass job re-inverts, and the last LLR may come at most 2 NUM_LAYER cycles later for each downlink inversion that zm_inv accepts during the re-inversion, since Interface Specification section 14 suspends the downlink guarantee then. It failed before the zm_inv rework (3,164 cycles later against a bound of 2,928) and passes on the RTL of commit 44531ff (3,865 against 4,144, `make test-full`). Part of that delay arises before the zm_inv input, most likely from the reload reads sharing the AXI read port and its reorder slots with the downlink channel reads. Interface Specification section 14.4 now bounds that share, with at most 8 reorder slots for Gram reloads and 8 kept for downlink channel reads (zm_dma_regs specification, section 3.3), and `top_dl_burst_feedback_small` passed on it in the `full` group (test section) |
| Full-rate single-pass runs, up to 2,576 cycles per slot | The miss depends on the load. With one OFDM job of 273 PRBs on every layer, 256QAM, granule 12 and one pass, three slots back to back at one beat per cycle in the small build give an LLR output period of 94,304 cycles against an input period of 91,728, so the last-LLR latency grows by 2,576 cycles per slot (23,351, 25,925 and 28,497 cycles, `top_full_load_ofdm_small`, `make test-long`, on the RTL of commit f842118). In that run the zm_dfe issue was held for corner-turn rows in 45,228 of 307,828 cycles, and the cause of the miss has not been traced. The two DFT-spread jobs of 270 and 3 PRBs of `top_full_load_small` miss by 24 cycles per slot, as follows. `top_full_load_large` and `top_full_load_small` drive loaded single-pass slots back to back at the full input rate of one beat per cycle, 183,460 cycles per slot in the large build, which is faster than the 245,760-cycle slot period. Before the channel queue of zm_mf was deepened from 8 to 16 words, the LLRs of consecutive slots left 229,320 cycles apart, 5 cycles per RE against 4 input beats, and the last-LLR latency grew by 45,860 cycles per slot (181,665 to 273,385). The small build showed the same ratio (114,660 cycles per slot against an input period of 91,732). The fifth cycle was in zm_mf. A channel word waits in its queue for the sample beats of its group, which the slot store returns after 4 cycles, so 8 credits allowed 8 words in every 10 cycles (`doc/verification.rst`, section 7.1). The channel queue now has 16 words. In the small build the output period then fell to 97,440 cycles against the input period of 91,732, and the last-LLR latency went from 52,498 to 58,206 cycles over 2 slots (`top_full_load_small`). Those 5,708 cycles per slot were demap lane 0 refusing DFT #0 for 408 cycles per job symbol, because a final-pass block was admitted only while a maximum block of 405 words fitted in the lane's 810-word store (`doc/verification.rst`, section 7.1). A lane now admits a block when its own words fit, frees each word as it is read and holds 32 block descriptors (zm_demap specification, section 5). With that, `top_full_load_small` gave an output period of 91,756 cycles and last-LLR latencies of 47,180 and 47,204 cycles, and lane 0 refused DFT #0 in no cycle. The latency still grows by 24 cycles per slot. DFT #0 carries 91,728 beats in a slot of 91,732 cycles, so a loss of 28 cycles per slot on its path gives that growth. The wait of a zm_dft slot stage before a block of smaller radix, which blocks of 3,240 and 36 points meet 28 times per slot, was suspected and removed (`dft_alternate` now measures 4.000 samples per cycle out against 3.991 before). `top_full_load_small` (`make test-long`) then gave the same output period of 91,756 cycles, last-LLR latencies of 47,191 and 47,215 cycles (11 cycles of added zm_dft latency) and the same stage counters, so the wait was not the cause. Idle-cycle counters in a second run place the loss in zm_mf. Its slot-store reads stop for one cycle at the start of each of the 28 job symbols of a slot, and DFT #0 inherits the same 28 idle cycles. zm_mf_fetch takes its next request only once the previous one is no longer active, which was taken for the cause. A trial that accepted the next request in the cycle of the last read passed every mf unit test and `top_multi_job_small`, `top_dfts_12_small` and `top_symbol_mask_small`, but `top_full_load_small` gave the same output period of 91,756 cycles and latencies of 47,191 and 47,215 cycles, so the idle cycle comes before the request port of zm_mf, and the trial was not kept. Counters in zm_sched then showed its sequencer holding the next matched-filter request in 183,273 cycles in which zm_mf was busy, and a run with the same trial showed zm_mf_fetch reading in every cycle from each request to its last read, with no credit wait and the next request already valid at 55 of the 56 job ends, and still the same period. The cause is therefore neither the command pace of the sequencer nor the request intake or credits of zm_mf_fetch, and it is not found. After these attempts the miss stands at 24 cycles per slot in the small build, 91,756 against 91,732 cycles (`top_full_load_small`, on the RTL of commit aef291e). At the air-interface pace the latency does not grow (`top_throughput_small`). The large build has not been measured at the full input rate since the change to zm_mf |
| SINR accuracy measured on the bit-true model only | `make measure-sinr` measures the bit-true model, to which the RTL is bit exact in the top-level cases that pass. The RTL itself was not simulated over the 100 channels |
| Iteration gain measured on the bit-true model only | `make measure-iteration` measures the bit-true model of the feedback passes. The RTL runs the same passes bit exact in every top-level feedback case, but the BER sweep was not simulated on the RTL |
| Precoder sum rate measured on the bit-true model only | `make measure-precoder` runs the bit-true zm_dlw model with the zm_gram, zm_inv and zm_prec models. The RTL is bit exact to that model in the small-build downlink cases, but the sum rate was not measured on the RTL |
| `top_abort_backpressure_d16_small` and `top_abort_backpressure_large` fail (known) | `ABORT_ALL` written 16 cycles after the start of slot 81, while held LLR blocks of slot 80 wait, ends every job as the model gives, but the two-pass job of slot 81 sends its 112 erasures in pass 0, where the model lists pass 1. The zm_sched specification, section 8.5, lets a job aborted before its pass 0 begins take pass 0 as its final pass, and that point is not seen at the ports, so the model's rule for the slot that started before the abort does not hold this early. The large build shows the same at 200 cycles. At 200 and 3,000 cycles in the small build (`top_abort_backpressure_small`, `top_abort_backpressure_d3000_small`) and with one-pass jobs at 16 cycles (`top_abort_backpressure_early_small`) the case passes. The specification has to state the pass of such erasures so that the outcome can be predicted from the ports |
| Residual flag reached by one case | The `_invariants` post checks hold gamma_p within 2^-10 of 1 in every pass and the residual rule of the zm_inv specification on every two-pass case of the small build, and the flag side of the residual rule (condition number from 3 x 10^4) is reached only by `top_two_pass_identical_users_invariants_small`. gamma_p of the non-final passes is not reported by the engine, so for those passes the check takes the bit-true model's value |
| Record order across a completion ring halt | A record is offered to the completion ring only while the ring has room, and a pending rejection goes first (Interface Specification section 9.5, `sched_record_order`, `top_record_order_small`). A ring with an invalid `SIZE` refuses the offered record and halts, and that record stays offered until it is taken after the resume, ahead of any rejection that ended meanwhile (`sched_refused_offer`) |
| Slot start inside a slot, tested cases | Interface Specification section 4.4 ends the cut slot with a framing error and takes the beat that carries the early start as the first beat of the new slot, and zm_ingest and the reference model follow it. `top_slot_start_inside_small` cuts a slot inside group 1 of symbol 3 and `top_slot_start_inside_boundary_small` where group 1 of symbol 9 would begin, each followed by a slot with its own job, and both pass. In both runs every block of the symbols before the cut left normal, so the erasure tail that the comparison allows for them was not exercised. No top-level case sends a `tlast` error on the beat that carries the early start, or an early start that repeats an accepted slot number |
| Synthesis on this version: zm_ingest, zm_sched and zm_sched_dl miss the port budget, zm_dfe and zm_inv unfinished, six units not run | `make synth` synthesizes the repeated blocks of a unit once and the unit with them as black boxes, and every unit port now leaves half of the cycle to the neighbour, so paths between units are covered when both sides meet it (`doc/synthesis.rst`, sections 4 and 6). zm_demap meets the clock with 413.1 ps to spare on commit 4e47615, after the read address of its lane stores was registered and its lane inputs were given a two-beat buffer. zm_ingest meets the clock on every path inside it (+172.6 ps, commit 52c8694) after the write data of its antenna and soft-symbol banks was given one register per region, but its combinational read grants miss the port budget by up to 486.6 ps. A registered grant would change the zm_ingest interface (zm_ingest specification, section 5.2) and has not been made. Its flattened run stopped at the 9 GB guard, so its RAM wrappers are leaf blocks. The 256 array products of zm_dfe are now zm_cmul leaves, bit exact, but its unit run did not finish by the deadline. zm_inv is synthesized by seven leaf blocks and a remainder, and only four of the leaf runs finished, so zm_inv still has no cell count, area or slack. zm_sched and zm_sched_dl meet the clock inside (+376.9 and +872.8 ps) and miss the port budget on the RTL of commit 8bef768 (`make synth UNIT=zm_sched BUILD=large`, `make synth UNIT=zm_sched_dl BUILD=large`, the latter through a flat-port shell not yet in the repository). zm_sched misses by 448.5 ps on the owed-Delta update (its own row), by up to 411.0 ps from the `gram_spill_data` tag to the spill unit, by 161.7 ps from `entry_state` to `ul_desc_ready`, and by 52.1 to 161.4 ps on five paths straight from an input to an output (among them `gram_spill_data` to `gram_spill_ready` and `llr_out_ready` to `llr_in_ready`), which no depth can meet with half a cycle on each side. zm_sched_dl misses by 713.2 ps from `query_slot` through the 64 entry compares to `query_queued`, and by up to 265.6 ps from the abort inputs to `abort_out_tag`. zm_dft, zm_mf, zm_dlw, zm_prec, zm_gram and zm_dma_regs were not run on this version, and their last figures were taken with a quarter-cycle port budget. zm_top has no synthesis configuration with the units as black boxes, so the logic of zm_top between the units is not timed. No hold or fast-corner timing was run, and `make pnr` does not exist (`doc/synthesis.rst`) |
| Coverage not measured in full, formal proofs partial | `make coverage` exists (`doc/verification.rst`, section 8), but no run has reached its end, and its check has not passed. On commit f26c282, 88 of the 282 simulations of `make test` ran with coverage, without the large-build model and without the unit tests of ten units, and gave 97.4% of lines (7800 of 8008) and 95.5% of branch points (4695 of 4914) with no exclusion, and two cover bins not hit (section 8.3). The per-unit figures are in that section. `make formal` proves zm_fifo in flops (depths 1, 3 and 4), the share of zm_wrr_arb, the region credits and owners of zm_sched (`zm_sched_regions`, two buffers of two symbols) and its LLR stream stage (`zm_sched_llr`, four jobs and 2-bit tags) without bound, and checks the reorder buffer of zm_dma_rd_mgr at two clients and two slots for 18 cycles from reset only (`doc/verification.rst`, section 9). Not proven are zm_fifo with RAM storage, the reorder buffer beyond 18 cycles or at full size, its read latency bound (left undecided by abc pdr after 10 minutes), the zm_sched region owners at full size and the assumptions their proof makes of the sequencer and zm_ingest (asserted in simulation only), and the LLR block accounting of a zm_sched job (its block count across passes and aborts), whose counts stay in the job table of zm_sched.sv. With `share` lowered while the last requester waits, the `zm_wrr_arb_checker` property of fewer than N' grants to others fails, although the arbiter then grants that requester at once, and the specification of the shared blocks does not say whether `share` may change then |
| Loops through module ports of the large build | `make elab-large` checks each module on its own, so a loop that passes through module ports is found only where it is also in the small build |
| CI time on two cores, `make coverage` not in `make ci` | `.ci/run` took 91 minutes 8 seconds on two cores on this version (test section), 9 minutes inside the limit of 100, although the large-build top-level cases now run only in the `full` group. The new tests of this version used the time that their move saved. The small-build paced twins `top_dliq_stall_paced_short_small` and `top_llr_stall_paced_short_small` take 17 of the 58 processor-minutes of top-level simulation and are the next to move if the margin shrinks. The partial run of `make coverage` on commit f26c282 already used about 74 processor-minutes for 81 of its 282 simulations, without the large-build model, so `make coverage` is left out of `make ci` (`doc/verification.rst`, section 8.4). It is a second build in `build/cov`, since a `make test` built with coverage would hand its models to `make mutants` as well. A full timed run has not been made. The 8-core machine was not measured alone |
| `top_slot_drop_large` not run (known) | This long-group test of `make test-long` and `make test-full` was not run since zm_ingest was placed at the top level. Its small-build twin `top_slot_drop_small` runs in `make ci` and passes |
| zm_inv accuracy | The entry-error bounds of its specification were measured with the bit-true model on one matrix family; the ill-conditioned flag is guaranteed only from a condition number of 3 x 10^4 |
| Neumann bound measured, not derived | The Neumann entry-error bound of 2 `RESID_BOUND` in the zm_inv specification, section 11, was measured with the bit-true model on four users with power spreads up to 30 dB (`dv/model/tests/test_inv.py`), not derived. With the row-scaled residual more PRBs fall back at 4 antennas per layer, and the bit-true fallback share of the Verification Plan, section 7.3, was measured again by `make measure-precoder`. The residual's row scaling and rounding floor carry no concurrent assertion of their own |
| Expected failures of model self-tests | `test_ill_conditioned_flag[10000.0]` and `test_residual_against_recomputed[1000000.0]` in `dv/model/tests/test_inv.py`, the SINR log-table bound of zm_dfe (3.37 against a stated 3 units of 256 x log2) in `dv/model/tests/test_dfe.py`, and 13 points of `dv/model/tests/test_dfe_rho.py` (10 of the gain and weight sweep, 1 of the `kappa` sweep and the X_pp = 1.0 draw in both modes, see the row on rho near 1) |
| Mutants M14 and M28 waived as equivalent | Both waivers the table allows are taken. The eqy proof of M28 (`dv/mutants/M28.eqy`) covers the 16-layer build only. It was repeated on the RTL of commit dbc9d44, with the job register `scale0_q`, which is loaded on the mutated line, now left unmatched beside the other job registers, and passed in 29 minutes of wall time with one job (`prove_mutant.py M28 -j 1`) |
| Mutant rows of the new logic | Rows M31 to M40 cover zm_dlw, the feedback feed and fetch and the soft return of zm_dfe, the feedback sequencer, the layer scales and the Gram spill of zm_sched. M37 survived `sched_two_pass` and is killed by `sched_soft_backlog`, written for it. Every row ran in the `.ci/run` of this version (test section). Rows M41 and M42 were drawn for zm_sched_dl and its record merge. M41 is killed by `sched_dl_basic`. Rows M43, M44 and M47 were drawn for the zm_sched sequencer after the buffer hand-over and are killed by `sched_handover_wait` and `sched_handover_overlap`, M45 for the demap lane is killed by `demap_behind_max`, and M46 for the zm_dft slot stage survives `dft_alternate`. M46 lets a delay loop write one element past the end of `group_side_q`, a write the language drops. `dv/mutants/M46.eqy` proves it equivalent on zm_dft_slot with `SLOT` 0. The unit has no build parameter, so the proof holds for both builds, but the other five slot stages, whose tables differ, were not proved. `prove_mutant.py M46 -j 1` passed in 10 minutes 58 seconds of wall time and 9 minutes 42 seconds of processor time, and its waiver rests on that proof and does not count towards the two allowed. Rows M02 and M27 left the table, because the zm_dft slot-stage rework and the hand-over removed their lines. M26, M43, M44 and M47 were re-pointed to their moved lines after the writer match of the zm_sched sequencer and are killed in the `.ci/run` of this version. M42, the reset value of the merge's turn bit, survived `sched_dl_basic`, which runs without the merge. The zm_sched_dl specification gives the order in which its merge takes an uplink and a downlink record offered in the same cycle (the direction that did not write the last record first), while Interface Specification section 9.5 leaves the order of pending records of both directions to the engine, and `sched_dl_merge`, a unit test of the merge written for it, kills M42. Rows M48 and M49 were drawn for the Neumann unit of zm_inv after its products moved to the two engines of the exact path, and M50 for zm_sched. M50 stops the cycle count behind `slot_cycles` and survived `sched_late_figures` until the zm_sched testbench gained a check of every `slot_cycles` load against its own count, which kills it. M48 and M49 survive `inv_bitexact_mixed_rate` and are proved equivalent by eqy on zm_inv_neumann with two layers, so their waivers rest on the proofs and do not count towards the two allowed. M48 sets the default of `factor_last`, which is read only together with `factor_valid`, and `dv/mutants/M48.eqy` leaves both unmatched, so the proof compares their readers. It passed in 6 minutes 28 seconds with one job. M49 sets the reset value of `all_issued_q`, which is read only in the PRODUCT state, entered from FORM with the flag cleared. `dv/mutants/M49.eqy` gives both designs their reset state as initial values and leaves the sequence registers unmatched, so the proof follows both copies from reset. It passed in 3 minutes 49 seconds with one job. Neither proof covers the 8 or 16 layers of the builds, and `make mutants` reads the waiver text and does not run the proofs again. Row M36 left the table, because the row writers per lane of the soft return removed its line. Rows M51 (zm_dfe_soft, killed by `dfe_soft_random_small`), M52 and M53 (zm_inv_resid, killed by `inv_bitexact_neumann_p3`), M54 (zm_prec, killed by `prec_fail_after_start_small`) and M55 (zm_dlw_issue, killed by `dlw_flush_small`) were drawn for the units changed in this version. The script draws lines from the whole file, so none of them falls on a line added in this version |
| zm_dft rounds its per-block shift half to even | A deliberate exception to the project rounding rule, stated in its specification, to avoid a bias at the zero-frequency output |
| Feedback gain of a layer with rho near 1 | zm_dfe forms the feedback gain, `kappa` and the demapper weight from the gap (S X S G)_pp of the delivered X and the granule's G, summed with its own exponent (zm_dfe specification, section 8.4), and reports `kappa` as a 16-bit floating field (Interface Specification, completion record). `test_gap_within_its_bound_over_delta` in `dv/model/tests/test_dfe_rho.py` finds the gap within the bound of the Algorithm Specification, section 9, at every point of its sweep, and the X_pp = 1.0 draw of `test_dfe_feedback.py` (seed 26) now gives a finite gain and a non-zero weight. Against the double-precision receiver, `test_dfe_rho.py` (`make test-model`) sweeps Delta_p of one layer from 1 to 2^-12. On random channels every figure stays within 0.3% and `kappa` within 0.1%, and with both layers of a shared channel at the same Delta_p within 10%. On a layer that shares its channel with one layer at Delta = 1, the gain error is 6% to 33% in exact mode (33% at 2^-10), up to 31% for the gain and 32% for the weight in Neumann mode down to 2^-11, and 220% for the gain and 100% for the weight in Neumann mode at 2^-12. This error is (S E S G)_pp, the entry error E of X from zm_inv times a cancellation ratio near 2 G_pp + 1, which zm_dfe does not reduce, and the gain still removes the bias of the X that the engine applies. With a layer 20 dB below the other on one channel, the Gram rounded to 16 bits is not positive definite in some granules, and the weak layer's figures are off by 100% or more at Delta_p = 1 and 2^-1 in exact mode and from 1 to 2^-2 in Neumann mode, where its gain saturates in some granules. The points past the 1 dB allowed to the worst layer are expected failures of that test. `top_three_pass_rho_identical_users_small` is a known failure for the pivot clamp of zm_inv (row on the first-pass pivot). The entry error of zm_inv on shared channels, which starts in its Q16.16 pivots, is not changed, so the accuracy of a layer with rho near 1 that shares its channel stays open |
| Soft-return hold checked against the largest command | zm_dfe specification, section 8.6, bounds the wait of a soft beat by the rows of the largest command of its lane that still holds ring words. `dfe_soft_hold_small` and `dfe_soft_hold_lane_small` check the wait against the largest command of the whole test (2,625 and 2,529 cycles against 3,264 and 3,204), not against the tighter bound per command |
| First-pass pivot of two users on identical channels | A probe of the bit-true model with 8 layers on 32 antennas, layers 0 and 1 on identical channels, clamped a pivot of the first pass at `PIVOT_MIN` 16'h0010. The result is flagged singular and ill-conditioned as the zm_inv specification states, and X_pp of those layers comes out as 0.25 where double precision gives 0.5, because M = G + I keeps its identity only at the scale of G's shared exponent. The top-level cases `top_identical_users_small` and `top_two_pass_identical_users_invariants_small` are bit exact against the model and within the residual rule, and no test compares their SINR with double precision. The same clamp occurs in the feedback passes: in `top_three_pass_rho_identical_users_small`, with the weak user 20 dB below the other and a condition number near 100, zm_inv clamps a pivot of the weak layer in pass 1, those granules fail the residual invariant of `check_invariants.py`, and the gain and weight of both layers miss the 1 dB that `check_feedback_bound.py` allows against the double-precision receiver. That test is marked known |
| `sched_handover_wait` reaches its wait with few seeds | The scenario of `sched_handover_wait` requires slot 102 to wait for its first region while slot 100 runs its feedback pass. With the seed of `make test` it does, but with seeds 2, 3, 4, 6 and 7 (`run_tests.py --seed`) slot 100 released that region before slot 102 arrived and the test fails its own scenario check, not a check of the design. A checker that drew random numbers from the testbench's sequence showed this first |
| Modules past the split rule | zm_sched.sv (about 1,500 lines), zm_dfe_weights.sv (about 1,050 lines) and zm_sched_dl.sv (about 630 lines of logic, after the report matching moved into zm_sched_dl_match) are past the 600 lines of logic at which a module is split |
| Lost slot behind a started slot | The sequencer takes a LOST entry ahead of every BOUND entry that has not started, but an entry that becomes LOST after the sequencer has started a BOUND entry sends its erasures and records only after that slot's first pass (zm_sched specification, section 5.2). This breaks no order of LLR blocks or records of the Interface Specification. When every job of a queued slot is aborted while the running slot's stream is stalled, their records wait until that stream resumes or a flush begins |
| Spill sets of the top-level model | The top-level model (`dv/model/zm_model/top.py`) and `gen_top_case.py` give the spill sets to accepted slots in turn, 0, 1, 2 and again 0, while zm_sched gives a slot with a multi-pass job the lowest free set when the table reader takes its first such job (Interface Specification, section 9.7). Both give set 0 to the first slot, which is the only slot of `top_spill_write_error_*` and `top_reload_error_*`, the cases whose outcome depends on the set. A case that places a spill or reload error in a later slot behind a single-pass slot would be given the wrong address |
| Flush bound terms derived, not measured | The terms of Interface Specification section 13.2 were derived by reading the RTL. The flush-end check of `top_dl_flush_open_small` and `top_ul_flush_reads_small` and `_large` takes T_UL as zero and 4,000 cycles for T_G and T_I together, so F, E and G_U of T_UL are not checked at the top level. In `top_ul_flush_reads_large` the flushes of tables of 345, 699 and 735 granules ended after 13,329, 24,938 and 26,184 cycles, below G_U of 14,200, 25,800 and 27,000 cycles with r taken at its bound of 16 and `DL_SHARE` 1. The rate of the granules without rows in G_U, NG + 1 cycles at zm_gram, is measured by `gram_cancel_perf_large` and `_small` (18.00 and 10.00 cycles per granule). An uplink job or a downlink request in Neumann mode has no bound |
| Flush of unissued reads | During a flush zm_dma_rd_mgr answers every granted burst locally with zero data and `error` set, and the flush ends only when every such beat has been taken, so a client that stops taking read data during a flush would hold the flush open (zm_sched cannot, zm_dlw and the Gram reload were not checked). The `dma_rd.order` proof ties `block` low, so the local answers are checked by simulation (`dma_flush_reads`) and the `rd_local_not_issued` assertion only. A real AXI error on a descriptor read that returns during a flush no longer halts its ring, the descriptor is read again after the flush |
| Figures of a failed uplink job | Interface Specification section 9.5 gives a job that does not end `OK` the counts and figures of its last pass whose weights were complete before its record, or zero when its first-pass weights were not, and which of the two applies is not seen at the ports. The top-level record check (`check_record` in `dv/tb/top/tb_zm_top_case.svh`) therefore accepts for a failed job either the model's figures or a record with the model's `passes_done` and every count and figure zero. In `top_sched_mask_zero_two_*` and `_four_*`, tag 43, a one-pass job of slot 92 that the start of slot 93 cuts inside symbol 0 while both buffers are held by slots 90 and 91, fails before its tables are read and reports zero figures, where the model gives its first-pass figures. The records of failed jobs are compared only in the cases that set `check_failed_words`. Since a failure now stops the channel reads of a job, the granules left unread are inverted as zero Gram matrices, and the counts of such a job's record include them. No case compares those counts |
| Pass of an aborted multi-pass job | The pass in which an abort reaches a running job is not seen at the ports, so the step model of `top_sched_abort_tag_reuse_*` lists a record for each pass the abort may reach (zm_sched specification, sections 8.5 and 8.7), with `passes_done`, the figures of that pass and the Delta it was equalized with, and the testbench takes the final pass from the `pass` field of the job's LLR blocks and accepts a record of that pass. For an abort between two passes it accepts either `passes_done`. The Interface Specification does not say when a pass has ended relative to the start of the next. `top_sched_abort_tag_reuse_small` passes. `top_sched_abort_tag_reuse_large` fails (known): the record of tag 60, aborted in its final pass 2, gives `kappa` of layers 0 and 1 zero where the step model gives the figures of pass 2, and the cause has not been analysed |
| Multi-pass jobs with a zero `symbol_mask` | Such a job takes pass 0 as its final pass and reports `passes_done` equal to `passes` (Interface Specification section 11.1). The reference model gives it the first-pass figures, and the Delta field 65,535, from the same rule, not from figures of its own |
| Top-level cases that have not shown their fault | `top_sched_entries_full_small` passed on the RTL before the slot-binding repair, so it has not shown the fault it was written for, which `sched_bind_entry_room` and `sched_large_entry_room` show in the unit testbench. `top_sched_abort_tag_reuse_small` and `_large` were not run on the RTL before the repair of the first-pass command count. `top_dl_abort_last_open_two_small`, which aborts the last of two downlink jobs at its first channel read, passed on the RTL before the slot-close repair, and `top_dl_flush_open_next_*`, which cut an open downlink slot with a flush, passed before the repair of the last-job flag of zm_dlw as well, because after a flush both weight buffers are free. That repair is shown by `dlw_flush_open_small` and `_large` in the zm_dlw testbench |
| Uplink latency under LLR backpressure | `top_llr_stall_paced_small` holds `m_axis_llr_tready` low for 150,000 of every 200,000 cycles, and the last LLR of its slot 1 left 509,607 cycles after that slot's last input, past the 491,520 of the target, which is stated without output backpressure. The case checks the downlink pace, not the uplink latency. `check_throughput.py --terms full` judges the output period only, so `top_full_load_ofdm_small` passes while its latency grows by 2,576 cycles per slot |
| Downlink job aborted before it reaches zm_dlw | No case of the test lists runs a downlink job that is not the last of its slot and is aborted before it has gone to zm_dlw. Reading zm_sched_dl suggested that such a job is dropped and its slot runs with its other jobs, but a small-build run outside the test lists, four jobs of one slot with the second or third aborted by tag before the slot start, sent every beat of the slot as zeros with `error` and ended the job `ABORTED`, with `DlErr` clear, as Interface Specification section 6 gives. The other jobs of such a slot end `INPUT_ERROR` by the zm_prec specification, sections 3 and 5.3, which the Interface Specification does not state |
| Cost of an aborted last downlink job | An aborted downlink job that carries `last_in_slot`, behind jobs of its slot that have gone to zm_dlw, is sent to zm_dlw to close the slot and has all its weights computed, up to 273 PRBs of channel reads, Gram and inverter time, and `STATUS.IDLE` stays 0 while an aborted held job waits for its slot to close (zm_sched_dl specification, sections 4 and 9) |
| Intake checks against aborted jobs | `REJ_OVERLAP` leaves out failed and aborted jobs (zm_sched specification, section 3.1), but `REJ_LAST` and `REJ_JOB_COUNT` still count the aborted jobs of a queued slot, which Interface Specification section 4.2 no longer counts as queued |
| Owed Delta records, timing | Each live uplink job counts the Delta records it is owed, and its record waits for zero (zm_sched specification, section 8.2). The update compares the tag of an arriving Delta record with each of the 96 job entries and subtracts in the same cycle. `make synth UNIT=zm_sched BUILD=large` on the RTL of commit 8bef768 gave 319,002 cells and 43,499.7 µm² of logic, +376.9 ps on paths inside the unit, and -448.5 ps from the `delta_data` input, with its half-cycle port budget, to `job_delta_owed`, so zm_sched misses the clock on that path. Registering the Delta record before the update would remove it. |
