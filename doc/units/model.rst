==========================================
zm_model: bit-true reference model
==========================================

1. Design
=========

The package ``dv/model/zm_model`` is a bit-true Python and NumPy model of the
arithmetic units. Each module is written from the arithmetic section of its
unit specification and reproduces every rounding, shift and saturation of
that section, so its output can be compared word for word with the RTL. The
model reads no RTL, no generated table file and no testbench source. Tables
such as the seed tables of the reciprocal and the twiddle roots of the DFT are
computed from the rules in the specifications.

The modules are listed in the table below.

===============  ===============================  ===============================================
Module           Unit specification               Content
===============  ===============================  ===============================================
``common.py``    Shared building blocks           zm_cmul, zm_recip and zm_rsqrt with seed tables
``dft.py``       zm_dft                           All 53 sizes, both directions, block floating
                                                  point, twiddle quantization and output scale
``demap.py``     zm_demap                         Max-log LLR codes, soft-symbol mean and
                                                  variance, Delta_p records
``gram.py``      zm_gram                          Antenna weights, C = D^-1 H, Gram sums, shared
                                                  exponent, channel store words
``inv.py``       zm_inv                           Forming of M', LDL^H with substitution, row
                                                  scaling, inverse product, output format,
                                                  residual and flags
``mf.py``        zm_mf                            PRB sums with exponent alignment, mf word
                                                  normalization and exponent
``dfe.py``       zm_dfe, zm_sched section 8.2     Row gains and weights, job sums and figures,
                                                  stats fields, equalizer in Q4.12, feedback
                                                  gains, weights and equalizer, layer scales
``dlw.py``       zm_dlw                           W product, column exponents, per-PRB norm,
                                                  layer gains, weight rows, job and done
                                                  records, testbench files
``prec.py``      zm_prec                          Precoding apply x = F s in Q4.12
``fixed.py``     Package zm_pkg                   Packing of cplx16_t, ufloat_t and block_tag_t
``records.py``   Interface specification          Descriptors, validation, completion records
``memory.py``    Interface specification          Beat memory, antenna stream framing
``top.py``       Interface specification          Uplink passes of zm_top, Gram spill addresses
``dltop.py``     Interface specification          Downlink jobs of zm_top and zm_prec slot rules,
                                                  antenna beats, double-precision check
``report.py``    (none)                           Mismatch log and exit status of the checkers
===============  ===============================  ===============================================

The top-level model and its case files are described in the Zlarin-MIMO
Verification Plan.

2. Bit-exact checkers
=====================

A checker reads the stimulus and dump files that a unit testbench leaves in
its run folder, runs the model on the stimulus and compares every output word.
It prints the first ten mismatches as short cases (input, expected value, seen
value) and exits with status 1 on any mismatch, on a missing or unparsable
file and when nothing was compared. The checkers are listed below.

=====================  ========================================  =================================
Checker                Files read                                Options
=====================  ========================================  =================================
``check_common.py``    ``recip_out.txt`` or ``rsqrt_out.txt``    ``recip`` or ``rsqrt``, dump name
``check_dft.py``       ``dft_in.hex``, ``dft_out.hex``           ``--resume-beat`` after a reset
``check_demap.py``     ``lane0.txt``, ``lane1.txt``,             none
                       ``llr.txt``, ``soft.txt``, ``delta.txt``
``check_gram.py``      ``ul_req.hex``, ``dl_req.hex``,           ``--ant``, ``--layers``
                       ``ul_rows.hex``, ``dl_rows.hex``,
                       ``gram.txt``, ``store.txt``,
                       ``done.txt``, ``events.txt``
``check_inv.py``       ``requests.hex``, ``settings.txt``,       ``--layers``
                       ``accepted.txt``, ``results.hex``
=====================  ========================================  =================================

Output blocks are matched to input blocks by their tags and in the order that
the specification gives. Without a reset, every input block must produce its
output exactly once. After a reset, blocks that were in flight may be missing,
and every block offered after the last reset must be present.

The bit-exact tests are listed in ``dv/tb/bitexact/tests.list``. Each line
reruns a unit testbench with the same top, file list, arguments, plusargs and
stimulus command as the unit test of the same case, with the model checker as
its post command. They run with

    python3 dv/scripts/run_tests.py -k bitexact

The zm_dlw testbench has no checker here yet. ``gen_dlw.py`` writes its
stimulus and the expected outputs of the bit-true model for one case (random
jobs, identical users, layer powers, a zero channel or Neumann mode) with
``--build``, ``--case``, ``--slots``, ``--jobs``, ``--seed``, ``--pivot-min``
and ``--out``. The files are listed below. Every number is lower-case
hexadecimal without prefix and with a fixed number of digits, and every
record is one line.

=======================  ===================================================================
File                     Line
=======================  ===================================================================
``jobs.hex``             One ``dlw_job_t`` (397 bits) as offered on ``job_in``
``rows.hex``             One 512-bit table row, PRB by PRB of each job in job order
``expect_weights.hex``   ``last`` and one ``weight_beat_t`` (572 bits), the job record first
                         and then its rows, fields unused by the beat's kind zero
``expect_done.hex``      One ``dlw_done_t`` (65 bits) per job in job order
``expect_inv.hex``       One ``inv_resp_t`` (600 bits) of the zm_inv model, rows
                         NUM_LAYER - 1 down to 0 of every PRB in request order
=======================  ===================================================================

A checker that reads the dump ``inv.txt`` instead passes the results of each
PRB through ``dlw.result_from_beats`` to ``dlw.job_beats``, which then skips
the zm_gram and zm_inv models, and compares beats with ``dlw.beats_match``.

3. Self-tests
=============

The self-tests in ``dv/model/tests`` compare the model with independent double
precision results and with the accuracy each specification states. They take
about four minutes of processor time, most of it in the multi-pass cases of
``test_top_feedback.py``, and run with

    python3 -m pytest -q dv/model/tests

The table below gives what each test file compares.

=========================  ============================================================================
File                       Comparison
=========================  ============================================================================
``test_common.py``         Every mantissa at two exponents within 1 LSB of the rounded 1/x and
                           1/sqrt(x), zero and saturation cases, exact complex products
``test_dft.py``            Every size and direction against numpy.fft with unitary scaling, within the
                           peak and RMS error bounds of the DFT specification, at four input levels
                           and for impulse, constant, tone and zero blocks
``test_demap.py``          LLR codes against a double-precision max-log search over every constellation
                           point, soft-symbol means and variances against exact probabilities, Delta_p
``test_gram.py``           Gram entries and store rows against double precision within the stated
                           bounds, both builds, uplink and downlink, silent, saturated and zero-variance
                           antennas
``test_inv.py``            X against scipy.linalg.inv over a condition-number sweep, residual, flags,
                           two users with identical channels, layer scales, inactive layers, small build
``test_mf.py``             mf against double precision within the bound of the zm_mf specification,
                           normalization, both builds, full-scale, silent and all-zero inputs, job
                           granule mapping
``test_dfe.py``            fmul, ufl, fix and the SINR table against double precision, row gains and
                           weights, gamma within 2^-10 of 1, kappa, sinr_log2, equalizer against
                           double precision, identical users
``test_dfe_feedback.py``   Feedback context of zm_dfe and the layer scale of zm_sched against double
                           precision. s_p within zm_rsqrt's 0.835 LSB plus the roundings of fmul and
                           fix, exactly 512 at Delta_p = 2^-12 and 16'h8000 at 1.0. cr, vr, cj and vj
                           within 2^-12, gamma within 2^-10 of 1 and sinr_log2 within 4 units for jobs
                           with one layer at Delta_p = 2^-12 and one at 1.0, also with identical
                           users. The feedback equalizer against S_bar + (s_p / g_p) (X S r) within a
                           bound summed from its roundings, the headroom bit of the residual, inactive
                           lanes, and unit scales with zero soft means against the first pass
``test_top_feedback.py``   Two-pass records and block sets, the one-pass result of the pass loop
                           against the first pass, the bit errors of three passes on two-bit inputs
                           within 20% plus 30 bits of the double-precision IB-DFE, the layer scales of
                           a pass from the Delta_p records of the one before, and the outcomes of spill,
                           reload, framing, abort and flush cases
``test_dlw.py``            Weights against double precision from the same H and the delivered X within
                           the 2^-10 of the zm_dlw specification (both builds, 1 to 16 layers, alpha,
                           powers, weak users, identical users, zero power, zero channel, Neumann
                           mode), the whole chain against the ideal precoder, the weight exponent,
                           beat order, record layouts and files, the apply against float64
``test_dltop.py``          Downlink descriptor and record layouts, symbol stream framing, slot
                           outcomes (normal, early ``tlast``, start inside a slot, missing and
                           stray slots, abort, flush), ignored lanes, weights and samples against
                           the double-precision RZF precoder, a gross weight error caught, the
                           fallback and pivot counts of the ``dl_neumann`` and
                           ``dl_identical_users`` cases
``test_top.py``            Descriptor and record layouts, every validation check, X of a generated job
                           against scipy.linalg.inv, the IDFT of sizes 12, 1,500 and 3,240 against
                           numpy.fft within the zm_dft bound, first-pass SINR against the
                           double-precision model, decisions of a 16QAM case, LLR codes of the two
                           low-SNR cases within one code of a double-precision chain on the same
                           integer inputs, slot binding and failure outcomes of the cases, the
                           end of a slot cut by a slot start and the decisions of the blocks
                           before the cut
=========================  ============================================================================

Where the specified arithmetic does not meet a bound that its specification
states, the self-test is kept and marked as an expected failure (strict, so it
fails once the bound is met). These cases are listed in the next table. The
zm_inv sweep uses matrices with random eigenvectors and geometrically spaced
eigenvalues, four draws per condition number, with pivot_min 16'h0004 and
resid_bound 2^-3.

========================================  =====================================================
Self-test                                 Finding
========================================  =====================================================
``test_entry_and_diagonal_error``         The relative error of X_pp reaches 1.5 times 2^-10
(condition 30 and 100)                    at condition 30 and 1.9 times at 100, and the
                                          entry error 1.1 times 2^-9 at 100
``test_ill_conditioned_flag``             At condition 10^4 the residual stays below 2^-3 on
(condition 10^4)                          three of the four draws, so the flag is not raised
``test_residual_against_recomputed``      Once pivots are clamped the residual saturates at
(condition 10^6)                          2^7 in Q8.24, far below the recomputed value
``test_log_table_stated_bound``           The SINR table of zm_dfe (section 4.4) is within
                                          3.37 units of 256 log2(w), above the 3 units that
                                          the specification states
========================================  =====================================================

4. Interpretation
=================

The model follows the text of each specification. Where the text leaves a
choice open, the model takes the reading below.

=======================  ======================================================================
Unit                     Reading
=======================  ======================================================================
zm_recip, zm_rsqrt       The dump lines are ``in_mant in_exp out_mant out_exp out_zero`` in
                         decimal, a format that the specification does not give
zm_gram                  ``ul_req.hex`` and ``dl_req.hex`` hold one packed request per line in
                         hexadecimal. ``ul_rows.hex`` and ``dl_rows.hex`` hold one row per line
                         as one hexadecimal digit of ``error`` followed by 128 digits of data
zm_demap                 A beat with ``cmd`` 1 ends the epoch of its own lane. A block cut by
                         the reset is dropped, and the Delta_p table starts empty in the next
                         epoch
zm_dlw                   The zm_gram and zm_inv requests of a job carry its layer count after
                         the limits of section 2.2 of the zm_dlw specification. Fields that a
                         weight beat's kind does not use are written as zero and not compared.
                         The exponent of N alone is clamped, its mantissa is kept. Without
                         other settings the files use ``PIVOT_MIN`` 16'h0010 and
                         ``RESID_BOUND`` 2^-8, the register reset values
zm_inv                   e_p and the exponent of X_pp wrap to 8 bits. The exponent in
                         ``settings.txt`` is read as an 8-bit two's-complement value. A
                         ``reset`` line in ``results.hex`` ends a result cut by the reset
=======================  ======================================================================

5. Results
==========

The last run of the bit-exact list gave the results in the next table. zm_cmul
has no bit-exact test, because its testbench compares every product with the
exact product itself and writes no dump.

==================  =====  ======  ==========================================================
Unit                Tests  Passed  Remark
==================  =====  ======  ==========================================================
zm_dft              8      8       All 53 sizes, both directions, reset, back-to-back runs
zm_demap            8      8       LLR codes, soft symbols and Delta_p records
zm_recip, zm_rsqrt  2      2       133,192 inputs each
zm_gram             15     15      Both builds, uplink and downlink, special antennas, reset
zm_inv              11     0       Listed as known issues: the forming of M' keeps the full
                                   product g_pq m_p, which the zm_inv specification (section
                                   4) rounds to 16 bits, and the reported residual differs in
                                   many results whose X agrees
==================  =====  ======  ==========================================================
