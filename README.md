# Zlarin-MIMO

Zlarin-MIMO is a massive-MIMO baseband engine for one 100 MHz carrier (3,276 subcarriers at 30 kHz,
14 symbols per slot) in SystemVerilog for ASAP7 at 491.52 MHz. The uplink is an iterative block
decision-feedback (IB-DFE) detector for DFT-spread and OFDM layers, from frequency-domain antenna
samples to per-layer LLRs in one to four passes. The downlink is a regularized zero-forcing
precoder. The large build has 64 antennas and 16 layers, the small build 32 antennas and 8 layers,
with the same ports.

The engine is not yet complete. The units below are built and tested on their own, and most of
them are placed at the top level, but the scheduler, the equalizer and the downlink weight unit
do not exist yet, so no uplink or downlink data passes end to end (see Known issues).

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

The state of each unit is given below. "Unit tests" are the unit's own testbench; "bit exact"
means its outputs are compared word by word with the bit-true model written from the unit's
specification.

| Unit | State |
|---|---|
| Package, unit interfaces, stream and RAM-port checkers | Built, `base_layouts` |
| Shared blocks (RAM wrappers over ASAP7 macros, FIFO, weighted round-robin arbiter, complex multiplier, reciprocal, inverse square root) | Built, unit tests, recip and rsqrt bit exact |
| zm_dft (three instances, all 53 sizes, DFT and IDFT) | Built, unit tests against numpy.fft, bit exact, placed at the top with idle inputs |
| zm_gram (weighted and plain Gram, C = D^-1 H) | Built, unit tests, bit exact, placed at the top with idle requests |
| zm_inv (exact LDL^H inverse, residual, per-layer exponents) | Built, unit tests against numpy and scipy, bit exact, placed at the top with idle requests. Neumann mode not built |
| zm_mf and the channel store | Built, unit tests, placed at the top; its slot-store ports are connected to zm_ingest |
| zm_demap (max-log LLRs, soft symbols, Delta) | Built, unit tests, bit exact; its LLR output drives `m_axis_llr` |
| zm_prec (downlink precoding apply, slot handling) | Built, unit tests; drives `s_axis_dl` and `m_axis_dliq` |
| zm_dma_regs (APB registers, rings, AXI4 manager, reorder buffer, completion ring) | Built, unit tests; drives `apb`, `m_axi` and `irq` |
| zm_ingest (antenna stream, slot store, exponent store, framing) | Built, unit tests, placed at the top; drives `s_axis_ul`, and every slot is dropped until zm_sched answers its slot starts |
| zm_sched, zm_dfe, zm_dlw | Not built |

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | Ports, stream framing, descriptors, completion records, registers (`doc/registers.rst`), errors, abort, flush, reset, contention rules |
| `doc/algorithm.rst` | Algorithm, formats between units, normalization and SINR rules |
| `doc/design_review.rst` | Review findings, their fixes and the tests that cover them |
| `doc/verification.rst` | Test plan, the double-precision model and the top-level testbench |
| `doc/units/*.rst` | Bit-exact specification and measured figures of each unit |
| `sw/zm_regs.h` | Register header |

## Build and test

The test command is `make ci`. It runs `make lint` (Verilator `-Wall` and slang on both builds,
waivers with their reasons in `rtl/lint/waivers.vlt`), then `make elab` beside `make test`, then
`make mutants`. `make elab` elaborates both builds with Yosys and checks them as set out below.
`make test` runs the model self-tests with pytest, then every testbench in `dv/tb/*/tests.list`
with Verilator, random initial state and assertions on. Each testbench is built once for each set
of Verilator arguments, and tests with the same stimulus share one simulation and run their own
checks on it. `make mutants` applies each deliberate one-line fault of `dv/mutants/table.tsv` to a
copy and runs its test there. `.ci/run` installs the Debian and Python packages these use and runs
`make ci`. `make test-long` runs the full-size zm_ingest tests, which are too slow for every
landing.

Both builds are checked for latches. Combinational loops, undriven nets and nets with more than
one driver are checked with Yosys `check` as follows.

| Build | Loop, driver and undriven check |
|---|---|
| small | Whole design, flattened, so that loops through module ports are found as well |
| large | Each module on its own with its large-build parameters, hierarchy kept. DFT instances #1 and #2 are copies of #0 and are checked as #0 |

The flattened large build does not fit in memory, so a combinational loop that passes through
module ports is found only where it also exists in the small build.

## Measured results

These figures were measured in simulation by the named tests, which `make test-rtl` runs (the
zm_ingest line rate by `make test-long`). No requirement target (throughput per slot, SINR
accuracy, iteration gain, precoder sum rate) has been measured, and nothing has been synthesized.

| Figure | Build | Measured | Test |
|---|---|---|---|
| zm_dft samples per cycle in and out, 192 mixed blocks | both | 4.000 / 4.000 | `dft_rate` |
| zm_gram cycles per granule | large / small | 136.00 / 36.00 | `gram_perf_large`, `gram_perf_small` |
| zm_inv initiation interval, 220 inversions | large | 32.00 cycles | `inv_rate` |
| zm_mf cycles per RE | large / small | 3.98 / 1.99 | `mf_perf_large`, `mf_perf_small` |
| zm_prec REs per cycle | large / small | 0.2500 / 0.5000 | `prec_rate_large`, `prec_slot14_small` |
| zm_dma_regs read and write data beats per cycle | large | 1.000 / 1.000 | `dma_data_rate` |
| zm_ingest beats per cycle within a slot | both | 1.000 | `ingest_full_large`, `ingest_full_small` |

## Known issues

| Item | Reason |
|---|---|
| No end-to-end path | zm_sched, zm_dfe and zm_dlw are not built. Every uplink slot start is answered with a drop, so uplink slots are consumed at line rate and counted as dropped. Descriptors are fetched and validated but not consumed, so no job runs and no completion record is written. Every downlink slot start finds no queued job and is discarded as a downlink error |
| Requirement targets not measured | Throughput, SINR accuracy, iteration gain and precoder sum rate need the end-to-end path |
| Neumann inversion mode not built | zm_inv runs the exact mode only |
| No synthesis or layout | `make synth` and `make pnr` do not exist yet; no timing figure is claimed |
| No coverage or formal targets | `make coverage` and `make formal` do not exist yet |
| `gram_perf_short_small` fails (known) | Back-to-back one-granule uplink jobs in the small build take 52 cycles per granule against 36, because the noise-table read of the next job is not hidden |
| zm_inv accuracy | The entry-error bounds of its specification were measured with the bit-true model on one matrix family; the ill-conditioned flag is guaranteed only from a condition number of 3 x 10^4 |
| Two model self-tests are expected failures | `test_ill_conditioned_flag[10000.0]` and `test_residual_against_recomputed[1000000.0]` in `dv/model/tests/test_inv.py` |
| Mutant table has 24 of 30 rows | The remaining rows are drawn when zm_sched, zm_dfe and zm_dlw pass their own tests |
| Mutant M22 survives | No descriptor test sets an invalid modulation above the layer count. It needs a new test. M14 is waived as equivalent (reason in the table) |
| zm_demap keeps its Delta table in flops | 4,096 entries per lane, which belongs behind a RAM wrapper |
| zm_dft rounds its per-block shift half to even | A deliberate exception to the project rounding rule, stated in its specification, to avoid a bias at the zero-frequency output |
