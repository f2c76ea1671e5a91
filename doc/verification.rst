=============================
Zlarin-MIMO Verification Plan
=============================

1. Design
=========

The engine is verified against two reference models written from the specifications. The
double-precision model (``dv/model/zm_ideal``) gives the ideal IB-DFE receiver, the ideal
regularized ZF precoder, the channel and the Bussgang quantizer model. The bit-true model
(``dv/model/zm_model``) predicts every LLR and completion field of the RTL. Expected values come
from these models or from numpy and scipy, never from the design.

The top-level testbench (``dv/tb/top``) instantiates ``zm_top`` with bus-functional models on
every port. It is module-based SystemVerilog with tasks. Every test runs from random initial
state with assertions on, and a cycle watchdog fails a hung test. The hardest units have
testbenches of their own, which are described in their unit specifications.

Tests are run with the test runner.

.. code-block:: sh

   python3 dv/scripts/run_tests.py -k top
   python3 -m pytest -q -p no:cacheprovider dv/model/tests_ideal

A line of a test list may name a group. The runner runs the tests without a group unless it is
given ``--group full``, ``--group long`` or ``--all``, and the make targets select the groups as
listed below.

.. table:: Test groups and make targets

   ==================  ==================================================================
   Target              Tests
   ==================  ==================================================================
   ``make test``       Model self-tests and every test without a group. These are the
                       unit tests and one small-build top-level test per feature.
                       ``make ci`` runs this target
   ``make test-full``  Model self-tests and every test of every group
   ``make test-long``  The ``long`` group alone, the full-size zm_ingest tests and the
                       full-load and throughput runs of section 7.1
   ``make coverage``   The tests of ``make test`` without the model self-tests, built
                       again with coverage, and the coverage check of section 8.2
   ==================  ==================================================================

The ``full`` group holds every large-build top-level test of section 6.4, because the large
top-level model takes about 22 processor-minutes to build. It also holds the small-build top-level cases that
``make ci`` cannot run within its time. ``make test`` keeps at least one small-build test for each
feature, which the README lists, and where the full case is long it runs a shorter twin
(``back_to_back_short``, ``dl_share_short``, ``dl_grant_share_short``) and keeps the full case in
the ``full`` group. The runner option ``--build-only`` verilates and compiles the models of the chosen
tests and runs nothing, which ``make mutants`` uses to build each unchanged testbench once in
``build/test`` before its faults. The option ``--plus`` adds plusargs to every simulation, and
``make mutants`` gives ``+stop_on_fail`` with it, with which a unit testbench ends at its first
failing check. A model whose sources and arguments are unchanged since its last verilation in the
same build folder is neither verilated nor compiled again.

2. Double-precision model
=========================

2.1 Quantities
--------------

The model works in float64 and complex128 on one job of K subcarriers. The channel H has
antennas as rows and layers as columns. The quantities it computes are listed below.

.. table:: Model quantities

   ========================  =================================================================
   Quantity                  Definition in the model
   ========================  =================================================================
   Channel                   64 taps of equal mean power on consecutive samples of the
                             4,096-point grid, uncorrelated per antenna and layer, unit mean
                             gain per link, held over each weight granule at the value of its
                             first subcarrier
   Quantizer                 Mid-rise, 2^b cells over [-A, A] per real dimension, with A set
                             per antenna relative to the input deviation
   Bussgang gain             alpha = E[w fQ(w)] for w ~ N(0, 1), integrated with scipy
   Distortion                sigma_d^2 = E[fQ(w)^2] - alpha^2, per real dimension
   Noise matrix              D = diag(alpha_r^2 sigma_n^2 + sigma_d,r^2) for the channel
                             diag(alpha) H
   Paper form                F = (H Delta H^H + D)^-1 H, kappa_p = 1 / mean(F^H H)_pp,
                             S~ = kappa F^H y - (kappa F^H H - I) S_bar
   Layer-size form           F = D^-1 H (Delta H^H D^-1 H + I)^-1
   Engine form               X = (S G S + I)^-1, S~_p = S_bar_p + (s_p / g_p) (X S r)_p
                             with r = mf - G S_bar
   Error variance, RE        nu = Delta_p X_pp / (1 - X_pp)
   Error variance, block     Mean of the per-RE value over the block (DFT-spread)
   Soft symbols              Bits independent with E[1 - 2b] = tanh(L/2), from max-log LLRs
   Delta_p                   Mean soft-symbol variance over the job, at least 2^-12
   Precoder                  W = H^H (H H^H + alpha I)^-1, F = W P^1/2 / norm(W P^1/2, Frobenius)
   Neumann inverse           (prod_{n<P} (I + E^(2^n))) D, D = diag(1/a_ii), E = I - D A
   ========================  =================================================================

2.2 Conventions
---------------

The figures of the model depend on the conventions below. They are stated here because the
specifications leave them open.

* The SNR of the accuracy target is the SNR of one layer at one antenna, 1 / sigma_n^2,
  because every link has unit mean gain and every symbol unit power.
* Eb/N0 of the iteration-gain target counts the energy of a bit received over all antennas, as
  the matched filter bound of the uplink paper does. The SNR per antenna is then
  Eb/N0 x Qm / NUM_ANT.
* The default quantizer level is the one that maximizes alpha^2 / sigma_d^2. For b = 2 it is
  1.99 times the input deviation per dimension.
* The transposes of the uplink paper are taken as Hermitian transposes.
* In passes after the first, the per-RE error variance is Delta_p X_pp / (1 - X_pp), which is
  the first-pass rule applied to the residual s - S_bar. The specifications give the first pass
  only.
* The per-layer SINR of a job is 1 / mean(nu) over its REs. The mean of the per-RE SINR in dB is
  also printed.

2.3 Limits of the model
-----------------------

The noise table holds one variance per antenna, so the model keeps D flat over frequency. For a
full-band allocation the in-band distortion of a 2-bit quantizer matches the flat value within
5% per antenna. For a job alone on 100 PRBs at 30 dB it is 27% to 40% above it, because the
distortion of a narrowband signal is concentrated in its own band
(``test_narrowband_distortion_exceeds_flat_model`` prints the figures).

For a DFT-spread block normalized by g_p = mean(1 - X_pp), the error after the IDFT is
Delta_p (1 - g_p) / g_p. The block mean of the per-RE value, which the Algorithm Specification
uses, is never below it. The difference is below 0.01 dB for the 64 x 16 channels of the accuracy
setup but grows when X_pp varies strongly across the block. ``error_variance_block_exact`` gives
the smaller value.

2.4 Ideal first-pass SINR
-------------------------

The ideal per-layer SINR of the accuracy setup is listed below. It is the mean over 100 drawn
channels (seed 1, granule 4, all 273 PRBs) and is the same for every layer within 0.03 dB. It is
measured by ``python3 dv/model/zm_ideal/measure_sinr.py`` with ``--build`` and ``--waveform`` as
given, and ``--prb-count 270`` for the DFT-spread row. No RTL figure exists yet.

.. table:: Ideal first-pass SINR per layer

   ============  =========  ========  ========
   Build         Waveform   20 dB     30 dB
   ============  =========  ========  ========
   Large         OFDM       36.81 dB  46.81 dB
   Large         DFT-s 270  36.81 dB  46.81 dB
   Small         OFDM       33.80 dB  43.80 dB
   ============  =========  ========  ========

2.5 Ideal BER per pass
----------------------

The ideal uncoded BER of the iteration-gain setup (small build, 2-bit inputs, QPSK, one
DFT-spread job on 270 PRBs, 4 drawn channels per point, seed 1) crosses the target BERs at the
Eb/N0 listed below. It is measured by ``python3 dv/model/zm_ideal/measure_ber.py --slots 4`` in
about 2 minutes. No RTL figure exists yet.

.. table:: Ideal Eb/N0 at the target BERs

   ==========  ===========  ===========
   Pass        BER 1e-2     BER 1e-3
   ==========  ===========  ===========
   1           6.77 dB      10.15 dB
   2           5.89 dB      8.74 dB
   3           5.80 dB      8.65 dB
   4           5.77 dB      8.65 dB
   ==========  ===========  ===========

3. Model self-tests
===================

The self-tests of the double-precision model run in about 6 s. They are listed below, with the
requirement or review finding each one covers. All of them exist and pass.

.. table:: Model self-tests (``dv/model/tests_ideal``)

   ======================================================  ================================================  ====================
   Test                                                    Check                                             Covers
   ======================================================  ================================================  ====================
   ``test_antenna_and_layer_size_forms_agree``             R x R and P x P feedforward agree within 1e-9 on  Layer-size identity
                                                           20 random cases
   ``test_engine_form_matches_paper_form``                 Engine form equals the paper's normalized R x R   R13
                                                           form within 1e-9, job mean and per-RE
                                                           normalization, random S_bar and Delta
   ``test_gamma_is_one``                                   gamma_p = 1 within 1e-12                          gamma_p = 1
   ``test_diagonal_identity``                              (S X S G)_pp = 1 - X_pp                           R4
   ``test_ofdm_sinr_per_re_monte_carlo``                   Measured error variance matches X_pp / (1 -       R4, R19
                                                           X_pp) within 5%
   ``test_dft_spread_error_variance_monte_carlo``          Measured block error matches (1 - g) / g within   Section 2.3
                                                           5%
   ``test_levels_of_two_bits``                             Output levels of the 2-bit quantizer              Quantizer
   ``test_gain_and_distortion_match_monte_carlo``          alpha and sigma_d^2 against 2,000,000 samples     Bussgang model
                                                           for 1 to 4 bits
   ``test_one_bit_gain_is_closed_form``                    alpha = sqrt(2/pi) / 2 for one bit                Bussgang model
   ``test_optimal_two_bit_step``                           Best 2-bit step 0.9957                            Quantizer
   ``test_frequency_domain_bussgang_per_antenna``          Quantized 4,096-point symbols give alpha H and D  Per-antenna D
                                                           within 5% per antenna
   ``test_narrowband_distortion_exceeds_flat_model``       A 100-PRB job sees more than 10% excess           Section 2.3
                                                           distortion
   ``test_per_antenna_levels_and_silent_antenna``          Per-antenna levels give their own alpha, a        Per-antenna D
                                                           silent antenna stays finite
   ``test_unit_power_and_distinct_points``                 Unit mean power, distinct points                  Mapping
   ``test_ts38211_points``                                 Constellation points of TS 38.211 section 5.1     Mapping
   ``test_gray_neighbours``                                Neighbours differ in one bit                      Mapping
   ``test_qpsk_llr_closed_form``                           QPSK LLR = 2 sqrt(2) y / nu                       LLR sign and scale
   ``test_noiseless_decisions``                            Hard decisions of clean symbols return the bits   LLR sign
   ``test_qpsk_soft_symbols_are_exact``                    Bitwise soft symbols equal the posterior          Soft symbols
   ``test_soft_symbol_limits``                             Mean 0 and variance 1 at zero LLRs, the point at  Soft symbols
                                                           large LLRs
   ``test_product_form_equals_truncated_series``           Product form equals the series to E^(2^P - 1)     Neumann product
                                                           within 1e-12 with 2(P - 1) products, P = 1 to 4
   ``test_neumann_converges_for_many_antennas_per_layer``  Error falls with every factor, 8 layers on 256    Neumann mode
                                                           antennas
   ``test_regularized_reaches_zf``                         W equals the pseudo-inverse and the sum rate the  Precoder
                                                           ZF sum rate at alpha = 1e-12
   ``test_frobenius_normalization``                        Frobenius norm of F is 1                          Power normalization
   ``test_neumann_fraction_grows_with_factors``            Sum-rate fraction rises with P                    Neumann fraction
   ``test_unit_mean_link_gain``                            Mean link gain 1 over 3,276 subcarriers           Channel
   ``test_granule_hold``                                   Channel held over a granule                       Channel
   ``test_high_snr_is_error_free``                         256QAM OFDM at 40 dB has no bit error             Receiver
   ``test_second_pass_gains_with_two_bit_adc``             Pass 2 has fewer errors than pass 1, small        Iteration gain
                                                           build, 2-bit ADC, QPSK
   ======================================================  ================================================  ====================

4. Bit-true top-level model
===========================

4.1 Design
----------

The top-level model (``dv/model/zm_model/top.py``) predicts the LLR blocks and the completion
records of the uplink passes at the ports of ``zm_top``. It reads the descriptors and the
channel and noise tables from a memory image and the antenna samples from the beats of
``s_axis_ul``, exactly as the engine sees them. It validates every descriptor (Interface
Specification, sections 9.2 and 9.3), binds slots by number (section 4.2), finds framing errors
(section 4.4) and then runs the bit-true unit models of zm_gram, zm_inv (exact mode), zm_mf,
zm_dfe, zm_dft and zm_demap on every job. Erasure blocks and status codes follow sections 5.3
and 12. The modules it adds to the package are listed below.

.. table:: Top-level model modules

   ==============  ====================================  =====================================
   Module          Specification                         Content
   ==============  ====================================  =====================================
   ``records.py``  Interface, sections 9.2, 9.3, 9.5     Descriptor and completion layouts,
                                                         validation order, status codes
   ``memory.py``   Interface, sections 4.1, 4.4, 9.1     Beat memory, antenna stream framing
   ``mf.py``       zm_mf, section 4                      Matched filter and mf word
   ``dfe.py``      zm_dfe, sections 3, 4, 8.4 and 8.5,   Row gains and weights, job figures,
                   and zm_sched, section 8.2             equalizer, feedback gains and
                                                         equalizer, layer scales
   ``top.py``      Interface, sections 4, 5, 9, 12,      Job flow, slot binding, passes, Gram
                   and zm_sched, section 8               spill addresses, LLR blocks,
                                                         completion records
   ==============  ====================================  =====================================

The model runs every pass of a job (Algorithm Specification, section 5). Each pass after the first
re-inverts every granule from the job's first-pass Gram in the job's inversion mode, with the layer
scales s_p that the zm_sched specification (section 8.2) derives from the Delta_p records of the
previous pass, and equalizes every RE with the feedback equalizer of the zm_dfe specification
(section 8.5). The LLR codes of a non-final pass feed the soft-symbol and Delta_p arithmetic of
the zm_demap specification (sections 4 and 6), and the soft means of a DFT-spread layer pass
through the forward DFT of the zm_dft model before the next pass reads them. The Delta_p tables of
both demapper lanes are kept for the whole run, so a tag used again in a later slot meets its old
entries as the zm_demap specification states. Only the final pass produces LLR blocks, and the
completion record of a multi-pass job follows the zm_sched specification, section 8.7.

4.2 Case files
--------------

``gen_top_case.py`` writes the files of one named case into one directory.

.. code-block:: sh

   python3 dv/model/gen_top_case.py --case NAME --build {small,large} --seed N --out DIR

The case definitions are in ``dv/tests/cases/top`` (one JSON file per case). The seed draws the
channels, symbols, noise and antenna gains. The keys of a definition are given below.

.. table:: Case definition keys

   ======================  ========================================================================
   Key                     Meaning
   ======================  ========================================================================
   ``description``         One sentence on the case
   ``descriptors``         Descriptor fields by name as in the Interface Specification, section
                           9.2 (``waveform`` as ``ofdm`` or ``dfts``, ``num_layers`` as a number
                           or ``all``, ``modulation`` repeated over the layers). ``repeat`` makes
                           n copies with consecutive tags and PRB ranges. ``mid`` posts the
                           descriptor once ``desc_after_beats`` antenna beats have been sent, and
                           ``late`` posts it after the last slot or after the flush. Descriptors
                           are listed in that posting order
   ``slots``               Slot numbers in stream order, ``framing_error_beat`` inverts ``tlast``
                           on that beat of the slot, and ``cut_before`` (``symbol``, ``group``
                           and ``subcarrier``) ends the slot's beats just before that beat, so
                           that the next slot start cuts the slot
   ``snr_db``              SNR per layer and antenna, 30 by default
   ``adc_bits``            Quantize every antenna with a mid-rise converter of this many bits
   ``gain_spread_db``      Range of the random antenna gains, 6 by default
   ``silent_antennas``     Antennas with zero samples, channel rows and variance
   ``saturated_antennas``  Antennas whose samples are all at full scale with exponent 0
   ``identical_layers``    Pairs of layers that share one channel
   ``error_table``         Index of the descriptor whose second channel granule reads SLVERR
   ``error_noise``         Index of the descriptor whose noise table reads SLVERR
   ``error_descriptor``    Index of the descriptor whose ring entry reads SLVERR until the
                           testbench resumes the ring
   ``cpl_error_entry``     Completion ring entry whose record write returns SLVERR
   ``flush_slot``          Index in stream order of the slot during which ``CTRL.FLUSH`` is
                           written
   ``abort_slot``          Index in stream order of the slot ahead of whose start the abort of
                           ``abort_tag`` reaches a queued job
   ``abort_all_slot``      Index in stream order of the slot whose jobs ``CTRL.ABORT_ALL``
                           reaches. Queued jobs of later slots end as after a flush
   ``next_slot_bound``     1 when the flush or abort of all comes after the start of the next
                           slot was accepted, so that slot's jobs fail in their first pass
   ``layer_gain_db``       Channel gain of a layer in dB against the others, by layer index
   ``power_spread_db``     User powers falling evenly in dB from 0 on layer 0 to minus this
                           value on the last layer of each job
   ``spill_write_error``   ``descriptor`` and ``granule`` of the Gram spill record whose write
                           returns SLVERR
   ``reload_error``        ``descriptor`` and ``granule`` of the Gram spill record whose reload
                           read returns SLVERR
   ``config``              Extra settings copied into ``config.txt``
   ``steps``               Timed steps of ``+test=steps`` (section 6.2), in place of the posting
                           keys. A descriptor's ``batch`` (0 by default) names the ``post`` step
                           that posts it
   ``watchdog_margin``     Cycles added to twice the stream beats for the watchdog, 2,000,000 by
                           default, smaller where a stall is the expected failure
   ``abort_slot_nums``     Slot numbers whose jobs of ``abort_tag`` the ``abort`` steps reach
                           while they run, when later jobs use the same tag
   ======================  ========================================================================

The files are listed below. All hexadecimal is lower case without a prefix.

.. table:: Case files

   ===================  ====================  ==================================================
   File                 One line per          Content
   ===================  ====================  ==================================================
   ``config.txt``       Setting               ``key value`` in decimal, and
                                              ``error_range LO HI`` in hexadecimal
   ``memory.txt``       64-byte beat          ``ADDR DATA``, 16 and 128 digits, byte 0 in the
                                              two rightmost digits. Unlisted beats are zero
   ``ul_stream.txt``    Antenna beat          ``USER LAST DATA``, 20 digits, 0 or 1, 128 digits
   ``expect_llr.txt``   LLR block             ``tag symbol layer pass erasure error nbytes HEX``,
                                              byte 0 leftmost, nbytes = N x Qm
   ``expect_cpl.txt``   Completion record     48 words of 8 digits, word 0 first
   ``memory_late.txt``  64-byte beat          Ring entries that wrap onto entries of the first
                                              batch, written when the ``mid`` batch is posted
   ===================  ====================  ==================================================

The keys of ``config.txt`` are given below. The ring sizes are powers of two that hold every
descriptor and record of the case, so the rings never wrap, except in ``ul_ring_wrap`` and
``cpl_ring_wrap``, whose rings wrap on purpose, and the completion ring of ``record_order``,
which is kept full on purpose.

.. table:: Case settings

   ======================  ========================================================================
   Key                     Meaning
   ======================  ========================================================================
   ``num_ant``             Antennas of the build
   ``num_layer``           Layers of the build
   ``ul_ring_base``        Uplink ring base (``UL_RING_BASE``), and likewise ``dl_ring_base``,
                           ``cpl_ring_base`` and ``spill_base``
   ``ul_ring_size``        ``UL_RING_SIZE``, and likewise ``dl_ring_size`` and ``cpl_ring_size``
   ``resid_bound``         ``RESID_BOUND`` (the reset value)
   ``pivot_min``           ``PIVOT_MIN`` (the reset value)
   ``dl_share``            ``DL_SHARE`` (the reset value)
   ``ul_desc_count``       Descriptors in the ring, the value written to ``UL_RING_TAIL``
   ``slots``               Slots in ``ul_stream.txt``
   ``watchdog_cycles``     Cycle limit of the test, twice the stream beats plus ``watchdog_margin``
   ``expect_drop_slots``   ``CNT_DROP_SLOTS`` at the end of the test
   ``error_range``         ``LO HI``, byte addresses of the first and last byte that read SLVERR
   ``abort_after_blocks``  ``CTRL.ABORT_TAG`` is written once this many LLR blocks (of any tag)
                           have left
   ``abort_tag``           Tag written with ``ABORT_TAG``
   ``llr_ready_percent``   Percentage of cycles with ``m_axis_llr_tready`` high
   ``ul_desc_late``        The last this many descriptors are posted only after the last slot has
                           been sent and every other completion record has been written, or right
                           after the flush when ``desc_after_flush`` is 1
   ``desc_after_beats``    Antenna beats sent before the ``mid`` descriptors are posted
   ``ul_desc_first``       Descriptors posted before the stream when ``desc_after_beats`` is given
   ``write_error_low``     First byte of the completion ring entry whose writes return SLVERR,
                           with ``write_error_high`` the last
   ``flush_after_blocks``  ``CTRL.FLUSH`` is written once this many LLR blocks have left
   ``desc_after_flush``    1 when the late descriptors are posted as soon as the flush is done
   ``cpl_hold``            ``CPL_RING_TAIL`` stays at zero until this many records have arrived,
                           the late descriptors have been taken and 2,000 more cycles have passed
   ``cpl_first_tag``       Tag of the record that must be read first after the ring is freed
   ``ul_ring_error``       1 when one descriptor read returns SLVERR and halts the uplink ring
   ``expect_err_detail``   Bits 8:0 of ``ERR_DETAIL`` at the end of the test
   ``expect_err_addr``     ``ERR_ADDR_LO`` at the end of the test
   ``write_error_spill``   1 when the write error range is a Gram spill record, which halts no
                           ring
   ``check_failed_words``  1 when words 1 to 47 of the records of failed jobs are compared,
                           written for multi-pass cases without an abort or a flush
   ``stall_cycles``        1,500,000 in multi-pass cases, whose first LLR block leaves only in
                           the final pass
   ``stream_beats``        Beats of ``ul_stream.txt``, written when a slot of the case is cut
   ======================  ========================================================================

A slot start with no queued job is dropped, so the descriptors of a slot must be in the engine's
queue before its slot start. The testbench writes ``UL_RING_TAIL`` for the descriptors posted
first, waits until ``UL_RING_HEAD`` has reached it and only then starts ``s_axis_ul``. The model
fetches each later batch just before the first slot start that follows its posting point, and the
generator refuses a ``desc_after_beats`` closer than 1,000 beats to that slot start. The model
takes posted descriptors in ring order while the queue has room. A descriptor that would be
queued waits in the ring, with every descriptor behind it, while the queue holds 96 jobs or
while its slot would be a fifth queued slot, and it is validated when it is taken.

4.3 Cases
---------

The cases are listed below. Each is written for both builds. Jobs of ``all`` layers use
``NUM_LAYER``. Unless a case says otherwise, noise is white at the stated SNR, every antenna has a
random gain within 6 dB, the channel table holds the channel of the first subcarrier of each
granule, and the block exponent of each antenna, PRB and symbol is the smallest that keeps the
samples within int16.

.. table:: Top-level cases

   ========================  ==================================================================  ======
   Case                      Content                                                             SNR
   ========================  ==================================================================  ======
   ``ofdm_qpsk``             OFDM, QPSK, 1 PRB, granule 4                                        20 dB
   ``ofdm_16qam``            OFDM, 16QAM, 2 PRBs, granule 4                                      30 dB
   ``ofdm_64qam``            OFDM, 64QAM, 3 PRBs, granule 12                                     30 dB
   ``ofdm_256qam``           OFDM, 256QAM, PRBs 269 to 272, granule 4                            30 dB
   ``ofdm_mixed``            OFDM, 6 layers of QPSK to 256QAM                                    30 dB
   ``dfts_12``               DFT-spread, DFT size 12, QPSK                                       20 dB
   ``dfts_1500``             DFT-spread, 125 PRBs, 16QAM, granule 12, symbols 0, 4, 8 and 12     30 dB
   ``dfts_3240``             DFT-spread, 270 PRBs, QPSK, granule 12, symbols 0 and 13            20 dB
   ``multi_job``             Three jobs in one slot, both waveforms, granules 4 and 12           30 dB
   ``symbol_mask``           Masked symbols in an OFDM and a DFT-spread job                      30 dB
   ``back_to_back``          Three consecutive slots, one or two jobs each                       20 dB
   ``antenna_extremes``      Antenna 3 silent (zero samples, channel rows and variance),         30 dB
                             antenna 17 saturated (every part at full scale, exponent 0)
   ``identical_users``       Layers 0 and 1 with one channel                                     30 dB
   ``neumann_spread``        Four users whose powers fall evenly over 20 dB, Neumann mode with   30 dB
                             1 to 4 factors, ``RESID_BOUND`` 2^-5
   ``ofdm_low_snr``          OFDM, QPSK to 256QAM over the layers, 2 PRBs                        -3 dB
   ``dfts_low_snr``          DFT-spread, 16QAM, 4 PRBs, granule 12                               -3 dB
   ``quantized_qpsk``        Two-bit converters, D and the channel from the Bussgang model,      20 dB
                             DFT-spread QPSK on 12 PRBs
   ``slot_no_job``           A slot with no job is dropped, the next slot has a job              30 dB
   ``job_no_slot``           A job whose slot never arrives completes as ``SLOT_MISSING``        30 dB
   ``duplicate_slot``        One slot number sent twice, the second copy is dropped              30 dB
   ``duplicate_descriptor``  ``REJ_DUPLICATE``                                                   30 dB
   ``overlap``               ``REJ_OVERLAP``                                                     30 dB
   ``reject_mod``            ``REJ_MOD``, then a job of the same slot                            30 dB
   ``rejects``               Every other rejection that a posted ring can reach, 32 jobs in one  30 dB
                             slot and a 33rd (``REJ_JOB_COUNT``)
   ``slot_done``             Two descriptors posted after the last slot name older slots         30 dB
                             (``REJ_SLOT_DONE``)
   ``empty_slot``            An empty-slot descriptor, no drop                                   30 dB
   ``table_error``           SLVERR on the second granule of one job's channel table             30 dB
   ``framing_error``         ``tlast`` on beat 100 of the first group of a slot                  30 dB
   ``abort``                 Abort of a DFT-spread job after 20 blocks, LLR sink ready 30% of    30 dB
                             the time, a second slot behind it
   ``tables_late``           The descriptors and tables of the second slot, 22 PRBs of both      30 dB
                             waveforms, posted 3,728 beats before its slot start
   ``completion_error``      SLVERR on the write of completion ring entry 1. The ring halts and  30 dB
                             is resumed, and every record arrives
   ``flush``                 ``CTRL.FLUSH`` after 12 blocks of the first slot with the LLR sink  30 dB
                             ready 30% of the time. The job of the second slot is flushed from
                             the queue, that slot is dropped, and a job posted after the flush
                             runs in the third slot
   ``late_descriptor``       Two of four jobs of a slot posted 45,000 beats into it are          30 dB
                             rejected (``REJ_SLOT_DONE``), and a job of the next slot posted
                             with them runs
   ``buffers_taken``         Descriptors of slots 6 and 7 posted ahead of slot 5, stream 5, 6,   30 dB
                             7. Slot 5 is dropped and its job completes as ``SLOT_MISSING``
   ``corrupt_slot_number``   A slot start numbered 84 with no job between the queued slots 20    30 dB
                             and 21. Only slot 84 is dropped, and slot 21 runs
   ``stream_gap``            Slot 9 runs with slots 10 to 12 queued, and slot 13 and then 16     30 dB
                             and 17 are posted during slot 9, so slot 16 waits in the ring
                             behind four queued slots. The stream goes on 14, 15, 16, 17. Slot
                             14 is dropped and changes nothing. Slot 15 is dropped, becomes the
                             newest number and retires the jobs of slots 10 to 13 as
                             ``SLOT_MISSING`` with erasures, and slots 16 and 17 are taken and
                             run
   ``idle_slots``            Slot 40 runs, slots 41 and 42 have no job and advance the newest    30 dB
                             number. Descriptors of slots 41, 42 and 43 posted during slot 42
                             give ``REJ_SLOT_DONE`` twice, and slot 43 runs
   ``skipped_slots``         Slots 61 and 62 are queued ahead of slot 63 and hold both buffers.  30 dB
                             The stream sends slot 63 alone, which is accepted and retires them
                             as ``SLOT_MISSING``
   ``cpl_ring_wrap``         Four rejected descriptors and three jobs of one slot in a           30 dB
                             completion ring of four entries whose base lies 256 bytes below a
                             4 KB boundary. Records wrap past the ring end, and entry 1 crosses
                             the boundary
   ``ul_ring_wrap``          Six descriptors of three slots in an uplink ring of four entries.   30 dB
                             Three are taken before the stream, and the last two, posted in the
                             first slot, wrap onto taken entries
   ``descriptor_error``      SLVERR on the read of uplink descriptor 0. The ring halts, is       30 dB
                             resumed and reads the descriptor again, and the slot runs
   ``noise_error``           SLVERR on one job's noise table. That job fails as ``AXI_ERROR``    30 dB
                             and the other job of the slot runs
   ``abort_queued``          ``CTRL.ABORT_TAG`` of a job queued for the second slot, written     30 dB
                             after 10 blocks of the first slot. All its blocks are erasures
                             with ``error`` clear, it completes as ``ABORTED``, and the other
                             job of its slot runs
   ``abort_empties_slot``    ``CTRL.ABORT_TAG`` of the only job of the second slot, written      30 dB
                             after 10 blocks of the first slot. The job completes as
                             ``ABORTED`` with erasures before its slot, the slot start is
                             dropped, and the third slot runs
   ``record_order``          The completion ring of two entries is kept full while the second    30 dB
                             slot's job ends and a rejected descriptor is posted. The rejection
                             record must be written first once the ring is freed
   ``mixed``                 QPSK to 256QAM over the layers of an OFDM job and of two DFT-       30 dB
                             spread jobs in one slot, granules 4 and 12
   ``slot_start_inside``     The start of slot 71 cuts slot 70 at subcarrier 1,500 of group 1    20 dB
                             of symbol 3. The OFDM job of slot 70 on PRBs 200 and 201 ends as
                             ``INPUT_ERROR``, and the DFT-spread job of slot 71 runs. In
                             ``slot_start_inside_boundary`` the start of slot 76 cuts slot 75
                             where group 1 of symbol 9 would begin, the DFT-spread job of slot
                             75 ends as ``INPUT_ERROR``, and the OFDM job of slot 76 runs. Both
                             end with ``InputErr`` alone in ``INT_STATUS``
   ``reset_feedback_after``  A one-pass OFDM job on 3 PRBs with the tag and slot number of the   24 dB
                             ``two_pass_ofdm_64qam`` job, run after a reset that cuts that job
   ========================  ==================================================================  ======

At 20 dB and 30 dB nearly every LLR code saturates at 127 in magnitude, because the
post-equalization SINR is 34 dB or more, so those cases check little more than the signs. The two
cases at -3 dB put 95% of the codes inside the range and check the weights and the demapper.

The cases of the feedback passes are listed below. They are written for the small build, and the
first four and ``two_pass_shared_rho`` also for the large build.

.. table:: Top-level cases of the feedback passes

   ===============================  ==========================================================  ======
   Case                             Content                                                     SNR
   ===============================  ==========================================================  ======
   ``two_pass_dfts_full``           Two-pass DFT-spread 256QAM jobs on PRBs 0 to 269 (granule   30 dB
                                    12) and 270 to 272 (granule 4), symbols 0 and 13
   ``two_pass_ofdm_64qam``          Two-pass OFDM 64QAM job, 2 PRBs, layer 2 12 dB below the    24 dB
                                    others
   ``three_pass``                   Three-pass OFDM 16QAM job on 3 PRBs and DFT-spread QPSK     -3 dB
                                    job on 4 PRBs with granule 12
   ``four_pass``                    Four-pass OFDM job with QPSK to 256QAM over the layers and  0 dB
                                    four-pass DFT-spread 16QAM job of 6 layers on 5 PRBs
   ``pass_mix``                     One slot with a one-pass, a two-pass and a four-pass job    3 dB
   ``two_pass_back_to_back``        Three consecutive slots of two-pass jobs, a channel per     6 dB
                                    job
   ``two_pass_rho_near_one``        Layer 0 20 dB above the others, so its Delta_p is clamped   3 dB
                                    to 2^-12 and its s_p is 512
   ``two_pass_identical_users``     Layers 0 and 1 with one channel, two passes                 30 dB
   ``two_pass_shared_rho``          Layers 0 and 1 with one channel, layer 0 20 dB above, so    10 dB
                                    its Delta_p is clamped to 2^-12, two passes
   ``two_pass_antenna_extremes``    Antenna 3 silent and antenna 17 saturated, two-pass OFDM    30 dB
                                    and DFT-spread jobs
   ``abort_feedback_reinversion``   ``CTRL.ABORT_TAG`` of a two-pass job once the 112 blocks    6 dB
                                    of the one-pass job of its slot have left, as its
                                    feedback pass re-inverts
   ``abort_feedback_streaming``     As above after 132 blocks, 20 of them from the final pass   6 dB
                                    of the aborted job
   ``abort_feedback_pass0``         As above after 16 blocks, during the aborted job's first    6 dB
                                    pass
   ``abort_all_feedback``           ``CTRL.ABORT_ALL`` after 10 final-pass blocks of two        6 dB
                                    two-pass jobs of symbols 0 to 3, which leave after the
                                    next slot is accepted, so its two-pass job is aborted in
                                    its first pass
   ``flush_feedback``               ``CTRL.FLUSH`` at the same point, the next slot's job       6 dB
                                    flushed in its first pass and a job posted after the flush
   ``spill_write_error``            SLVERR on the spill write of granule 2 of one two-pass job  6 dB
                                    (``AXI_ERROR``), the other two-pass job runs
   ``reload_error``                 SLVERR on the reload read of granule 1 of one two-pass job  6 dB
                                    (``AXI_ERROR``), the other job runs three passes
   ``feedback_soft_order``          Design review R34. A three-pass DFT-spread job of 3 PRBs    3 dB
                                    on symbol 13 alone, then a slot with a two-pass
                                    DFT-spread job on 270 PRBs
   ``feedback_region_owner``        Design review R39. Three slots of four-pass jobs, the       6 dB
                                    first on 273 PRBs, and a framing error on beat 100 of
                                    symbol 2 of the third slot while the first is in its
                                    feedback passes
   ``abort_queued_feedback``        ``CTRL.ABORT_TAG`` of a two-pass job of slot 102 after 10   6 dB
                                    final-pass blocks of the two-pass job of slot 100, while
                                    slot 101 runs its first pass and slot 102 waits in the
                                    queue without a buffer. The aborted job sends erasures
                                    with ``error`` clear in pass 0 and completes as
                                    ``ABORTED``, and the other two-pass job of slot 102 runs
   ``reset_overlap``                A two-pass OFDM job on 120 PRBs in slot 34 and a two-pass   24 dB
                                    DFT-spread job on 2 PRBs in slot 35 right behind it on the
                                    stream, so that slot 35 runs its first pass for several
                                    symbols while slot 34 runs its feedback pass
   ``reset_overlap_after``          Slot 35 with a two-pass OFDM job carrying tag 26 and a      24 dB
                                    one-pass DFT-spread job carrying tag 27, the tags of the
                                    two jobs that the reset cut
   ===============================  ==========================================================  ======

The abort and flush cases place the register write by counting LLR blocks, so the pass that it
reaches depends on the engine's timing. The comparison of section 4.4 accepts any tail of erasures
for them, and the intended point is reached only if the engine's passes overlap as described. In
``top_abort_all_feedback_small`` and ``top_flush_feedback_small`` the two jobs of the aborted slot
had every final-pass command sent before the abort, so all their blocks left normally and only
the job of the next slot was cut. In ``top_abort_queued_feedback_small`` the abort was written at
cycle 92,800, about 900 cycles after the last beat of slot 100, while the beats of slot 101 were
arriving and slot 102 waited without a buffer.

4.4 Comparison
--------------

LLR blocks are compared per tag, in the order of ``expect_llr.txt``, and every block must be
present exactly once. The payload, ``tkeep`` and every ``m_axis_llr_tuser`` field are compared.
For the tag named by ``abort_tag``, and for every job of the flushed slot, the model lists the
blocks of a normal run. The received blocks of such a tag must be a leading part of this list
(possibly empty) followed, for every remaining block, by an erasure block of the same symbol,
layer and length with ``erasure`` set, ``error`` clear and all bytes zero. Jobs of later slots
that a flush removes from the queue, and a job that the abort reaches while it is queued, are
listed as erasures only. A job whose record the model gives as ``INPUT_ERROR`` is compared in the
same way, except that its erasures must have ``error`` set and the ``pass`` of the listed block.
The model lists normal blocks for such a job only on the symbols before its slot's framing error
(section 4.5), so a block of the error's symbol or later must be an erasure in any case.

Completion records are matched by tag and slot number, and their order is free. Word 0 is
compared in every record. The other words are compared as given below.

.. table:: Completion fields compared

   ===========================  ==========================================================
   Record                       Fields compared besides word 0
   ===========================  ==========================================================
   Job with status ``OK``       Words 1 to 47 bit for bit. ``gamma`` of every active layer
                                must also lie within 16 of 16,384 (2^-10 of 1.0)
   Failed job, case with        Words 1 to 47 bit for bit
   ``check_failed_words``
   Any other record             None
   ===========================  ==========================================================

4.5 Readings of the specification
---------------------------------

Where the specifications leave a point open, the model takes the reading below.

.. table:: Readings in the top-level model

   ==============================  ===================================================================
   Point                           Reading
   ==============================  ===================================================================
   ``delta`` after a single pass   0xffff (1.0 clamped to Q0.16) for each layer of the job, the Delta
                                   with which the first pass equalizes, and zero for other layers
   Fields of failed records        A failed job reports the figures of the last stats record it
                                   received and the Delta of the zm_sched specification, section
                                   8.7, which section 6.2 there fills once ``weight_stats`` has
                                   arrived. The model gives them for a job that fails by a framing
                                   error, a spill write error or a reload error after its tables
                                   were read without error, because its figures arrive before its
                                   last block leaves. It gives them also for a job aborted while
                                   queued, because its tables can be read into a free buffer
                                   before its slot arrives. It writes zero into words 1 to 47 of
                                   the other failed records and of empty-slot records, except
                                   ``passes_done``, which counts the passes before the failing one.
                                   No case that compares failed records holds such a record.
                                   Interface Specification section 9.5 leaves the first-pass
                                   figures to the progress of the table work, so the testbench
                                   also takes a failed record whose words 1 to 47 are zero apart
                                   from ``passes_done``
   Data of a failed reload read    The beats of a reload read answered with SLVERR carry zero data,
                                   as the testbench memory returns them, and are unpacked as any
                                   other record. The pass-1 stats record of the failed job thus
                                   comes from a zero Gram with exponent 0 in that granule
   Abort placed by final-pass      The first final-pass block of a slot whose jobs all have
   blocks                          feedback passes leaves only after the slot's last symbol, which
                                   the next slot's start follows on the stream. With
                                   ``next_slot_bound`` the model takes that start as accepted and
                                   its first pass as begun before the abort, so the slot is not
                                   dropped and its multi-pass jobs send every block as an erasure
                                   in pass 1 (zm_sched specification, section 8.5). The generator
                                   refuses the key where the premise does not hold
   Erasure blocks of a failed job  Every block of the job, ``error`` set, for ``SLOT_MISSING``,
                                   ``INPUT_ERROR`` and ``AXI_ERROR``, in the pass that becomes the
                                   job's final pass (zm_sched specification, section 8.5). A job
                                   that fails before its first pass (slot missing or table error)
                                   sends them in pass 0. A framing error of its slot or a spill
                                   write error fails a job in pass 0, so a multi-pass job sends
                                   them in pass 1. A reload error fails a job in pass 1, so it
                                   sends them in pass 2 when it has three or more passes and in
                                   pass 1 otherwise
   Spill write error               Pass 0 of an entry begins when the sequencer takes it, which is
                                   once its slot is bound and before it waits for the Grams
                                   (zm_sched specification, sections 5.2 and 8.1). The first slot
                                   of a case is bound as the stream starts, while its tables are
                                   still read, so the error response fails the job during pass 0.
                                   For a later slot the outcome depends on timing, and the model
                                   refuses a spill write error outside the first slot
   Spill sets                      Slots take sets 0, 1, 2 and again 0 in the order in which they
                                   are accepted, which is the case's stream order in every case
   ``delta`` of a multi-pass job   fix(Delta_p, 16) of the zm_sched specification, section 8.7, is
                                   rnd(m, -(e + 1)) of the Delta record (m, e) limited to 65,535.
                                   The limit of 32,767 of fix in the zm_dfe specification does not
                                   apply, since the field would then never reach 1.0
   Delta_p of a failed job         Erasure blocks that a failed job sends in a non-final pass are
                                   not added to the model's Delta_p tables. They matter only for a
                                   later job with the same tag in the same pass, which no case has
   Table read error                Every block of the job is an erasure, because no inverse of the
                                   job exists when the error returns. Whether the failed job still
                                   binds its slot is not specified, so the case puts a second job
                                   into the same slot
   Framing error and blocks in     Section 4.4 of the Interface Specification completes the blocks of
   flight                          symbols before the error that are in flight and sends the rest as
                                   erasures with ``error`` set. The model lists the normal blocks of
                                   a one-pass job on the symbols before the error and erasures from
                                   the error's symbol on, and the comparison takes any tail of the
                                   normal blocks as erasures. A multi-pass job has no final-pass
                                   block in flight during the slot's stream, so every block of it is
                                   an erasure, sent in pass 1
   Symbol of a framing error       The symbol of the first beat that the slot misses or that is
                                   wrong. A symbol whose beats are all in before the error counts as
                                   before it, and the symbol that the error cuts counts as failed even
                                   where the job's own subcarriers of it have arrived. The cases put
                                   the cut slot's job on subcarriers after the cut, so that they do
                                   not depend on the second point
   Slot start inside a slot        Ends the open slot with a framing error at the beat that carries
                                   the start, and that beat is the first beat of a new slot, which is
                                   bound as any other start and meets its own ``tlast`` check. A
                                   stream that ends inside a slot marks the slot corrupt in the same
                                   way, although the engine cannot tell, so the generator refuses a
                                   cut last slot
   Empty-slot descriptor           Only ``desc_type`` is checked statically. It counts as a job of its
                                   slot for ``REJ_DUPLICATE``, ``REJ_LAST`` and ``REJ_JOB_COUNT`` and
                                   never overlaps
   LLR block length                One byte per LLR, so a block has N x Qm bytes
   ``inv_mode`` of a single pass   Has no effect, because the first pass inverts in exact mode
                                   (zm_dfe specification, section 2.5)
   Newest slot number              An accepted slot start advances it. A slot start dropped for
                                   want of a queued job advances it as well when its number is the
                                   number of the slot start before it plus one (modulo 256) and is
                                   newer than the newest number, and then retires every queued job of
                                   an older slot as ``SLOT_MISSING`` with erasures. Any other dropped
                                   slot start changes nothing but the drop counter and ``SlotDrop``
   Newest number after reset       Until a slot start has been accepted or has advanced it, every
                                   number counts as newer. No case test depends on this, because in
                                   every case that drops a following slot start an accepted slot
                                   comes first. Section 4.2 of the Interface Specification says that
                                   a reset forgets the previous number, and section 2 that it loses
                                   every job, but neither names the newest number. The model reads
                                   it as forgotten too. ``top_reset_feedback`` and
                                   ``top_reset_overlap`` depend on that, because their jobs after
                                   the reset have the slot numbers and tags of jobs that the reset
                                   lost
   Full queue                      A descriptor that would be queued waits in the ring while the
                                   queue holds 96 jobs or four slots and its slot is not among them.
                                   A queued slot counts until its slot start is handled, which is
                                   earlier than the engine retires its slot entry, so cases leave a
                                   slot period for the entry to retire
   Descriptor of a started slot    A slot number equal to the newest accepted number, or older, is
                                   rejected with ``REJ_SLOT_DONE``
   Buffers held by newer slots     The two slot buffers go to the first two slot numbers of the queue
                                   in descriptor order and are freed when their slot has been
                                   processed. A slot start whose number holds no buffer while both
                                   are held by newer numbers is dropped, and its jobs complete as
                                   ``SLOT_MISSING`` with every block an erasure
   Remainder of a flushed slot     Beats of the flushed slot after the flush produce no output and
                                   no drop. The next slot start is handled normally
   Completion write error          The failing record is held and written again at the same
                                   ``CPL_RING_HEAD`` after ``CplRingErr`` is cleared, so the case
                                   expects every record. ``ERR_DETAIL`` reads 0x8000011e (SLVERR,
                                   source 7, write, valid) and ``ERR_ADDR_LO`` the entry address
   ==============================  ===================================================================

The zm_dlw model and the precoder measurement of section 7.3 take the readings below.

.. table:: Readings in the zm_dlw model and the precoder measurement

   ==============================  ===================================================================
   Point                           Reading
   ==============================  ===================================================================
   Exact mode within 1% of ZF      The exact-mode sum rate is at least 0.99 times the sum rate of the
                                   pseudo-inverse precoder with the same equal layer powers (equation
                                   (6) of the precoding reference paper) on the same channels. A
                                   regularization that gains over ZF is not a miss
   Channel, SNR and alpha          Not stated by the requirements. The measurement takes i.i.d.
                                   Rayleigh PRBs with unit mean gain per link, unit noise per layer,
                                   20 and 30 dB, and alpha = 0 and alpha = K / SNR, the regularization
                                   of the precoding reference paper. alpha is in the units of H H^H
                                   with H = h 2^chan_exp, which the Interface Specification, section
                                   9.4, does not state
   Neumann fraction                The Neumann-mode sum rate over the exact-mode sum rate on the same
                                   channels. In the bit-true model a Neumann result above
                                   ``RESID_BOUND`` is replaced by the exact one, and the fraction
                                   counts the delivered result
   Inverter settings               The zm_dlw specification does not give ``PIVOT_MIN`` and
                                   ``RESID_BOUND`` for its testbench. The model and the measurement
                                   use the register reset values, 16'h0010 and 2^-8
   Layer count of the requests     Section 2.4 of the zm_dlw specification sends "num_layers of the
                                   job" to zm_gram and zm_inv. The model sends the count after the
                                   limits of its section 2.2, as the job record on ``weight_out``
                                   carries it
   Unused beat fields              A job record leaves ``prb``, ``antenna``, ``exponent`` and ``row``
                                   undefined, and a weight row the job fields. The model writes them
                                   as zero and does not compare them
   Exponent of N                   Section 4.5 clamps the exponent of N to [-128, 127]. The model
                                   clamps the exponent alone and keeps the mantissa
   Largest part of a column        Section 4.3 states that the largest part of a non-zero column
                                   lies in [16384, 32767], which holds only when b_l >= 16, because
                                   k_l is never negative. The model follows the formula. For a PRB
                                   whose table entries lie far below the job's ``chan_exp`` the
                                   error against double precision rises from 6.5 10^-5 to
                                   3.6 10^-4 at 48 dB below full scale and 9.4 10^-4 at 60 dB, against
                                   the 2^-10 (9.8 10^-4) of its section 4.9
   ==============================  ===================================================================

4.6 First-pass SINR of the bit-true model
-----------------------------------------

``measure_sinr_top.py`` compares the per-layer first-pass SINR of the bit-true model with the
double-precision model on the same channels, noise and symbols. Every draw takes a 64-path
Rayleigh channel of the large build (64 antennas, 16 layers), a band of 4 PRBs at a random
position with granule 4, 14 symbols of QPSK and white noise on every antenna. Two figures are
compared per layer. The reported SINR is ``sinr_log2`` of the completion against 1 / mean(nu) of
the exact inverse. The measured SINR is the error power of the equalized symbols (after the IDFT
for DFT-spread) against the sent symbols, for the bit-true model and for the double-precision
engine form. The figures below are means over 100 draws (seed 1). A difference is bit-true minus
double precision, the worst layer is the layer whose mean differs most, and the worst draw is the
largest difference of any layer in any single draw.

.. code-block:: sh

   python3 dv/model/measure_sinr_top.py --build large --draws 100 --waveform ofdm
   python3 dv/model/measure_sinr_top.py --build large --draws 100 --waveform dfts

.. table:: Bit-true against double-precision first-pass SINR

   =========  ========  =========  ==========  ==========  ==========  ===========
   Waveform   SNR       Figure     Bit-true    Mean diff.  Worst       Worst draw
                                                           layer
   =========  ========  =========  ==========  ==========  ==========  ===========
   OFDM       20 dB     Reported   36.836 dB   +0.000 dB   +0.004 dB   +0.038 dB
   OFDM       20 dB     Measured   36.837 dB   -0.005 dB   -0.006 dB   -0.028 dB
   OFDM       30 dB     Reported   46.836 dB   +0.000 dB   +0.002 dB   +0.035 dB
   OFDM       30 dB     Measured   46.786 dB   -0.055 dB   -0.072 dB   -0.152 dB
   DFT-s      20 dB     Measured   36.833 dB   -0.009 dB   -0.011 dB   -0.049 dB
   DFT-s      30 dB     Measured   46.727 dB   -0.114 dB   -0.130 dB   -0.280 dB
   =========  ========  =========  ==========  ==========  ==========  ===========

The reported figures of the DFT-spread run are those of the OFDM run, because both come from the
same inverses. The bit-true model therefore meets the accuracy target, the mean of every layer
within 0.3 dB and every layer of every draw within 1 dB, with a margin, and an RTL that matches it
bit for bit has the same figures. The 4-PRB band keeps a run of 100 draws at both SNRs near 8 minutes on two processes,
and the full 273-PRB band of section 2.4 was not run with the bit-true model.

4.7 Feedback passes of the bit-true model
-----------------------------------------

``measure_iteration.py`` (``make measure-iteration``) compares the uncoded BER of every pass of
the bit-true model with the double-precision IB-DFE of ``zm_ideal/link.py`` on the same slots.
Each point draws a 64-path Rayleigh channel of the small build (32 antennas, 8 layers) with one
DFT-spread QPSK job on 270 PRBs, granule 12 and all 14 symbols, white noise at the point's Eb/N0
(section 2.2) and two-bit converters on every antenna, and the case generator turns it into
integer samples and tables. The bit-true errors are counted from the LLR codes of every pass of
the model, including the non-final passes whose codes only feed the soft symbols. The
double-precision receiver runs on the same integer samples with the exact Bussgang channel and
noise. The script fails when the Eb/N0 of a pass at BER 1e-2 or 1e-3 differs from the
double-precision one by more than 0.5 dB, when a crossing is not found, when pass 2 does not
cross below pass 1, or when the pass-2 BER is not below the pass-1 BER at a point where pass 1
has errors. Its figures are those of the bit-true model and not of the RTL.

The run of one slot per point (725,760 bits) at Eb/N0 from 3 dB to 12 dB in steps of 1 dB, seed 1,
gave the crossings below and passed. It took 18 minutes of wall time with two processes on a
shared machine.

.. table:: Eb/N0 at the target BERs, bit-true model and double precision (``make measure-iteration``)

   ====  ==========  ==========  ==========  ==========
   Pass  1e-2 model  1e-2 ideal  1e-3 model  1e-3 ideal
   ====  ==========  ==========  ==========  ==========
   1     6.76 dB     6.76 dB     10.20 dB    10.21 dB
   2     5.94 dB     5.94 dB     8.75 dB     8.75 dB
   3     5.85 dB     5.85 dB     8.69 dB     8.69 dB
   4     5.81 dB     5.81 dB     8.68 dB     8.68 dB
   ====  ==========  ==========  ==========  ==========

Every pass lies within 0.01 dB of the double-precision receiver, and pass 2 is below pass 1 at
every point, so the bit-true model meets the iteration-gain target. The double-precision figures
agree with those of section 2.5 within 0.07 dB, although that run used granule 4 and four channels
per point. ``make measure-iteration`` was repeated on the model with the feedback gap and the
``kappa`` field below and gave the same crossings to 0.01 dB, in 19 minutes of wall time with two
processes on a shared machine.

The self-tests of the feedback functions (``test_dfe_feedback.py``) and of the multi-pass jobs
(``test_top_feedback.py``) are described in the model documentation. A feedback pass forms its
gain and weight from the gap (S X S G)_pp of the delivered X and the granule's G, with its own
exponent, and reports ``kappa`` as a 16-bit floating field (zm_dfe specification, sections 4.4
and 8.4). ``test_dfe_feedback.py`` checks every gap formed from its sum against (S X S G)_pp
evaluated exactly on the delivered X and G, within the bound of the Algorithm Specification,
section 9, on 40 draws of random and of shared channels, and checks the job figures against the
same reference. In the third draw of seed 26, whose X_pp rounds to 1.0, the gap keeps a finite
gain and a non-zero weight.

``test_dfe_rho.py`` sweeps Delta_p from 1 to 2^-12 in factors of 2 against the double-precision
receiver of the same Gram and the same s_p, that is against 1 - X_pp of the exact inverse. It runs
both inversion modes on four channel sets of six granules a point. These are 8 layers over 32
antennas of random channels, two layers that share one channel of 8 antennas (G_pp near 1,600 at
20 dB) with layer 0 swept, the same two layers both swept, and two layers on one channel with
layer 1 20 dB below layer 0 and layer 0 swept. Every other layer stays at Delta_p = 1. The test
checks the per-RE and job gains, the demapper weights and ``kappa`` against the 1 dB allowed to the
worst layer, and at every point also the gap against its bound of section 9. Its results are
listed below as the largest relative error over granules and layers (``make test-model``).

.. table:: Feedback figures over Delta_p (``make test-model``, ``test_dfe_rho.py``)

   ======================  =======  =================================  ============================
   Channel                 Mode     Largest error, 1 to 2^-12          Points past 1 dB
   ======================  =======  =================================  ============================
   Random, 8 layers        Exact    0.03% (kappa)                      None
   Random, 8 layers        Neumann  0.35% (gain)                       None
   Shared, layer 0         Exact    33% (gain), 6.2% (``kappa``)       2^-10
   Shared, layer 0         Neumann  220% (gain), 10% (``kappa``)       2^-1, 2^-6, 2^-12
   Shared, both layers     Both     6.6% (gain), 9.6% (weight)         None
   Shared, 20 dB apart     Exact    Saturated gain at Delta_p = 1      1, 2^-1
   Shared, 20 dB apart     Neumann  Saturated gain at Delta_p = 1      1 to 2^-3
   ======================  =======  =================================  ============================

The gap stays within its bound of section 9 at every point of the sweep where it is formed from
its sum. The points past 1 dB come from the inverse and not from zm_dfe. On a shared channel the
cancellation ratio c_p of section 9 is near 2 G_pp + 1, so the entry error of the delivered X
moves (S X S G)_pp away from 1 - X_pp of the exact inverse, by factors from 0.33 to 2.07 for a
delivered Neumann series at 2^-12 and from 0.84 to 1.06 for the exact inverse at 2^-10. With
layer 1 20 dB below layer 0, the rounded Gram is not positive definite in some granules, and at
Delta_p = 1 the sum of the weak layer is negative, so that row falls back to 1 - X_pp, which
rounds to zero. ``kappa`` no longer saturates and is within 1 dB at every point except the
Neumann point at 2^-1 of the last set. The points past 1 dB, and the gain of the seed-26 draw
against the exact inverse (44%, in both modes), are expected failures of the test.

Two top-level cases run these conditions through the engine over its feedback passes. In
``two_pass_rho_beside_normal`` a QPSK layer 0 at 0 dB per antenna reaches the Delta clamp in pass
1 beside 64QAM layers, in an OFDM job in exact mode and a DFT-spread job in Neumann mode. In
``three_pass_rho_identical_users`` layers 0 and 1 share one channel with layer 0 20 dB above, so
layer 0 reaches rho near 1 in pass 1 and layer 1, freed of layer 0, in pass 2. That case needs
three passes, because two users of equal power on one channel leave the first pass near 0 dB.
For these cases the case generator compares the gains, weights and ``kappa`` of every feedback
pass of the bit-true model with the double-precision receiver on the same requests, and it stops
when a listed layer does not reach s_p of 16'h1000 or below. The simulation must match the model
bit for bit and pass the gamma and residual invariants, and then ``check_feedback_bound.py``
fails the test when a figure is past 1 dB. With the
model of this version the first case is within 0.05% in both builds. The second misses 1 dB in
pass 1 in both builds (79% for the gain and 557% for the weight of layer 0 in the small build).
There zm_inv clamps a pivot of layer 1 to ``PIVOT_MIN`` in six of six granules (four of six in
the large build) at a condition number near 100, by the mechanism of the known issue on the
first-pass pivot of two users on identical channels. Those granules also fail the residual
invariant, with residuals from 0.31 to 0.33 at condition numbers near 105, so both builds of that
case are known issues.

In the last run of the small builds on the engine of this version,
``python3 dv/scripts/run_tests.py -k '^top_(two_pass_rho_beside_normal|three_pass_rho_identical_users|two_pass_shared_rho)_small$' -j 2``,
``top_two_pass_rho_beside_normal_small`` and ``top_two_pass_shared_rho_small`` passed, and
``top_three_pass_rho_identical_users_small`` matched the model bit for bit and failed its post
check as stated above. The large builds ran with ``--group full`` and the same pattern for
``_large``. ``top_two_pass_rho_beside_normal_large`` passed, and
``top_three_pass_rho_identical_users_large`` matched the model bit for bit and failed its post
check in the same way.

4.8 Downlink
------------

The downlink model (``dv/model/zm_model/dltop.py``) predicts every beat of ``m_axis_dliq`` and
the downlink completion records of a case. It reads the downlink descriptors (Interface
Specification, section 9.4) and their channel tables from the memory image and runs every PRB
through the bit-true models of zm_gram, zm_inv and zm_dlw, which give the weight rows, the
weight exponent and the singular, residual and fallback counts of the job. It then reads the
beats of ``s_axis_dl`` as zm_prec does (zm_prec specification, section 5) and forms every
antenna sample with the zm_prec model. A slot start first ends every held job of an older slot
as ``SLOT_MISSING``. A start with no held job is discarded with its beats up to the next slot
start. An accepted slot takes its REs in ascending subcarrier order, and a slot start or a wrong
``tlast`` at an allocated subcarrier fails the slot from that subcarrier on. Every accepted slot
gives 14 symbols of 3,276 subcarriers in ``NUM_ANT``/16 beats each.

The model also checks the bit-true chain against the double-precision precoder of
``zm_ideal/precoder.py`` on the same table values. For every PRB without a clamped pivot it
forms F = W P^(1/2) / ||W P^(1/2)||_F with the exact inverse, or with the Neumann product of the
job's factor count where zm_inv kept the Neumann result, and compares it with the delivered
F = f 2^-(15 + e). The samples of each slot are compared with F s in double precision. The case
generator fails when the relative Frobenius error of F exceeds 2^-6 or the relative error of the
samples exceeds 2^-5. These loose bounds catch a gross model error only, and the 2^-10 bound of
the zm_dlw specification is checked by its own self-tests. The generation of ``dl_exact`` (small
build, seed 301) printed a largest F error of 2.7e-4 and a largest sample error of 6.0e-4.

A case definition with a ``downlink`` section adds a downlink part, drawn from its own random
generator, so that the uplink stimulus of the case stays the same. The keys of the section are
given below.

.. table:: Downlink case keys

   =======================  ======================================================================
   Key                      Meaning
   =======================  ======================================================================
   ``jobs``                 Descriptor fields by name as in the Interface Specification, section
                            9.4. ``alpha`` is a real number in the units of the squared channel
                            value, ``layer_power`` real numbers repeated over the layers and
                            ``modulation`` the bits per symbol of every layer of the job.
                            ``last_in_slot`` is set on the last listed job of each slot
   ``gain``                 Channel gain of a job, 1 by default. Channels are Rayleigh, one draw
                            per PRB, with random values in the lanes above the job's layers
   ``identical_layers``     Pairs of layers of a job that share one channel
   ``near_identical``       ``[prb, layer, scale]``, the layer is layer 0 of that PRB plus
                            noise of the given relative size
   ``power_spread_db``      User powers of a job falling evenly in dB from 0 on layer 0 to minus
                            this value on its last layer
   ``slots``                Slot numbers in stream order. ``symbols`` sends only the first n
                            symbols, ``early_last`` ``[symbol, k]`` sets ``tlast`` on the k-th
                            allocated RE of a symbol, and ``stray_beats`` sends a slot start of n
                            beats with no job
   ``flush_slot``           Slot number during which ``CTRL.FLUSH`` is written
   ``abort_all_jobs``       Descriptors in ring order that ``CTRL.ABORT_ALL`` ends as ``ABORTED``
                            before any slot start. The others are posted after it
   ``abort_queued_tags``    Tags of the jobs that ``CTRL.ABORT_TAG`` ends before their slot start,
                            while they are queued or once their weights are written. Every beat
                            of such a job's slot is zero with ``error``
   ``config``               Extra settings copied into ``config.txt``
   =======================  ======================================================================

The files and settings that the downlink adds are listed below. Lanes of ``s_axis_dl`` at or
above a job's layer count carry random values.

.. table:: Downlink case files

   =====================  ====================  ===============================================
   File                   One line per          Content
   =====================  ====================  ===============================================
   ``dl_stream.txt``      Symbol beat           ``USER LAST DATA``, 4 digits, 0 or 1, 128 digits
   ``expect_dliq.txt``    Antenna beat          ``USER LAST DATA`` in the same form
   ``expect_cpl.txt``     Completion record     The downlink records follow the uplink ones
   =====================  ====================  ===============================================

.. table:: Downlink case settings

   ========================  ======================================================================
   Key                       Meaning
   ========================  ======================================================================
   ``dl_desc_count``         Downlink descriptors, the value written to ``DL_RING_TAIL``
   ``dl_in_beats``           Beats of ``dl_stream.txt``
   ``dl_first_jobs``         Descriptors in ring order up to the last job of the first slot sent
   ``dliq_beats``            Beats of ``expect_dliq.txt``
   ``expect_dl_err``         ``INT_STATUS.DlErr`` at the end, 0 or 1. Not given in abort and flush
                             cases
   ``dl_tail_slot``          Downlink slot that may end in zeros with ``error`` from any beat on,
                             because an abort or a flush fails it at a time of the engine's choosing
   ``dl_abort_tag``          Tag of the downlink job that is aborted
   ``dl_abort_after_beats``  ``CTRL.ABORT_TAG`` is written once this many antenna beats have left
   ``dl_flush_after_beats``  ``CTRL.FLUSH`` is written once this many antenna beats have left
   ``dl_gap_percent``        Idle cycles inserted before a symbol beat, in percent
   ``dliq_ready_percent``    Cycles with ``m_axis_dliq_tready`` high, in percent
   ``dl_abort_all_jobs``     Descriptors posted before ``CTRL.ABORT_ALL``, from ``abort_all_jobs``
   ``dl_queued_jobs``        Descriptors posted before the ``CTRL.ABORT_TAG`` write of
                             ``dl_abort_last_open``
   ``dl_queued_tag``         Tag of that abort
   ``dl_queued_delay``       Cycles from the first downlink channel table read to that abort
   ``dl_mid_jobs``           Descriptors posted before the ``CTRL.ABORT_TAG`` write of
                             ``dl_abort_mid``
   ``dl_mid_tag``            Tag of that abort
   ``dl_mid_index``          Ring index of the aborted job, whose channel table reads are watched
   ``dl_mid_after_reads``    Cycles from the end of every downlink channel table read to that
                             abort. Without it the abort is written once ``DL_RING_HEAD`` has
                             passed the posted jobs, and a read of the job before it fails the case
   ``dl_mid_idle_cycles``    Cycles after the last beat of the aborted slot within which ``STATUS``
                             must read ``IDLE`` set, before the later jobs are posted. This is a
                             limit of the testbench, since the specification gives no bound
   ========================  ======================================================================

The downlink cases are listed below. All of them use the small build, and ``dl_exact``,
``dl_with_ul``, ``dl_neumann_spread``, ``dl_abort_last_open``, ``dl_flush_open_next``,
``dl_flush_open_next_three`` and ``dl_abort_mid`` have large-build twins. The last five are the
share cases of section 4.9.

.. table:: Downlink cases

   ============================  ====================================================================
   Case                          Content
   ============================  ====================================================================
   ``dl_exact``                  One slot, one job of every layer over 273 PRBs, exact mode, alpha
                                 0.5, four layer powers, 16QAM
   ``dl_with_ul``                ``dl_exact`` beside the three single-pass jobs of ``multi_job``, both
                                 outputs checked
   ``dl_neumann``                Neumann mode with 1 to 4 factors in four jobs, one PRB with two
                                 nearly identical users whose Neumann result falls back
   ``dl_neumann_spread``         Neumann mode with 1 to 4 factors in four jobs of four users whose
                                 powers fall evenly over 20 dB, ``RESID_BOUND`` 2^-5
   ``dl_multi_job``              Two slots of six jobs with 1 to ``NUM_LAYER`` layers, different
                                 powers (one zero), gains and modulations, alpha 0
   ``dl_identical_users``        Two users with identical channels and alpha 0, exact mode and
                                 Neumann mode with 2 factors, the clamped pivots counted
   ``dl_ahead``                  Three downlink slots posted at once while two uplink slots run, so
                                 the third waits for a weight buffer (R9)
   ``dl_missing_slot``           Jobs of slots 5 to 7, slot 5 never sent and a stray start of slot 4
                                 before slot 6 (R17)
   ``dl_framing_error``          ``tlast`` on the sixth RE of symbol 1, then a normal slot (R7)
   ``dl_slot_mismatch``          A slot cut after 7 symbols by the start of the next slot (R7)
   ``dl_abort``                  Abort of one of two jobs after 30,000 antenna beats with the sink
                                 ready 70% of the time, then the next slot
   ``dl_flush``                  Flush after 30,000 antenna beats of a slot of two jobs
   ``dl_share``                  Three loaded uplink slots, each beside a downlink slot of every
                                 layer over 273 PRBs posted one slot ahead (section 4.9)
   ``dl_grant_share``            A Neumann-mode uplink job on 273 PRBs beside a Neumann-mode
                                 downlink slot over 273 PRBs, ``DL_SHARE`` at 3 (section 4.9)
   ``dl_burst_feedback``         A two-pass job run twice, with a downlink burst during the second
                                 run's feedback re-inversion (section 4.9)
   ``dliq_stall_paced``          Three two-pass uplink slots at the air-interface pace beside three
                                 downlink slots, ``m_axis_dliq_tready`` low for 200,000 cycles
                                 (section 4.9)
   ``llr_stall_paced``           The same load with the downlink at its pace and
                                 ``m_axis_llr_tready`` low for 150,000 of every 200,000 cycles
                                 (section 4.9)
   ``dliq_stall_paced_short``    The first two slots of both directions of ``dliq_stall_paced``,
                                 ``m_axis_dliq_tready`` low for 200,000 cycles (section 4.9)
   ``llr_stall_paced_short``     The first two slots of both directions of ``llr_stall_paced``,
                                 ``m_axis_llr_tready`` low twice (section 4.9)
   ``dl_abort_all_queue``        32 one-PRB jobs of slot 100 and 32 of slot 101 fill the queue and
                                 are aborted by ``CTRL.ABORT_ALL`` once their weights are computed,
                                 then four jobs of slot 102 of 2 to 8 bits per symbol are posted and
                                 slot 102 is sent
   ``dl_abort_last_open``        Six jobs of slot 30, the first of 8 PRBs, are taken, and the last
                                 one, with ``last_in_slot``, is aborted by tag before its weights
                                 begin. Two jobs each of slots 31 and 32 are then posted, and the
                                 three slots are sent
   ``dl_abort_last_open_two``    The same with two jobs in slot 30
   ``dl_abort_mid``              Four jobs of slot 60, the first of 48 PRBs, are taken, and the
                                 second is aborted by tag before any of its channel table reads.
                                 Two jobs of slot 61 are then posted, and both slots are sent
   ``dl_abort_mid_third``        The same with the third job aborted
   ``dl_abort_mid_weights``      The second job is aborted 10,000 cycles after the last channel
                                 table read of slot 60, once its weights are written, before the
                                 slot start
   ``dl_abort_mid_last``         As ``dl_abort_mid`` with the fourth job, which carries
                                 ``last_in_slot``, aborted. The jobs of slot 61 are posted only
                                 once ``STATUS.IDLE`` has been read as set after slot 60, and the
                                 stream holds the slot start of slot 61 until then
   ``dl_flush_open_next``        Two jobs of slot 40 without ``last_in_slot`` are taken, and a flush
                                 cuts the slot while the first computes its weights. Two jobs of
                                 slot 41 are posted after the flush, and slot 41 is sent
   ``dl_flush_open_next_three``  The same flush, then one to two jobs each of slots 41 to 43 posted
                                 and sent, so that slot 43 waits for a free weight buffer
   ============================  ====================================================================

The specification leaves the points below open, and the model takes the reading given.

.. table:: Readings of the downlink specification

   ==================================  ==============================================================
   Point                               Reading
   ==================================  ==============================================================
   Downlink completion record          Words 1 and 2 carry the singular, residual and fallback counts
                                       of the job's PRBs, ``passes_done`` is 0 and words 3 to 47 are
                                       zero. Only the header of a failed job's record is compared
   Error beats of ``m_axis_dliq``      Zeros with ``error`` from the subcarrier at which the error is
                                       found (zm_prec specification, section 5.3), not from the start
                                       of its symbol. Every beat keeps the slot number, the first
                                       beat of the slot keeps ``slot_start`` and every symbol keeps
                                       its ``tlast``
   ``DlErr``                           Set by a discarded slot start and by a framing error, never by
                                       an abort (zm_prec specification, section 5.3). The
                                       ``dl_abort_mid`` cases check it, and whether a flush sets it is
                                       not checked
   Abort and flush                     An aborted job ends as ``ABORTED`` and the other jobs of its
                                       slot as ``INPUT_ERROR`` (zm_prec specification, section 5.3). A flush ends every downlink job as
                                       ``ABORTED``. A flush with further downlink slots held is not
                                       tested. A job aborted while queued, before its weights begin,
                                       ends at once with zero counts, and every beat of its slot is
                                       zero with ``error``. A job aborted once its weights are written
                                       keeps the counts of its zm_dlw done record (zm_sched_dl
                                       specification, section 8.2)
   Older slots at a slot start         A slot start ends every held job of an older slot as
                                       ``SLOT_MISSING`` before it is accepted or discarded
   Alpha                               In the units of the squared channel value h 2^chan_exp, as
                                       zm_dlw passes it to zm_inv as the diagonal load
   Downlink validation                 Only the checks up to ``REJ_FACTORS`` are modelled. The cases
                                       hold no descriptor that a queue check would reject
   Record order                        Downlink and uplink records are matched by type, tag and slot
                                       in any order
   ``CNT_DL_JOBS``                     Not checked, because the specification does not say whether
                                       failed jobs count
   Descriptors beyond a full queue     Not relied on. The specification does not say whether a
                                       descriptor is taken into validation while the queue holds 64
                                       jobs, and ``CTRL.ABORT_ALL`` would end such a job as well, so
                                       ``dl_abort_all_queue`` posts its third slot after the abort
   ==================================  ==============================================================

The testbench starts ``s_axis_dl`` only once ``DL_RING_HEAD`` has reached the downlink descriptor
count, because a downlink slot start with no queued job is discarded. The model therefore takes
every job to have its weights before its slot start is decided.

4.9 Downlink share
------------------

Five cases check how the downlink shares zm_gram and zm_inv with the uplink (Interface
Specification, sections 11.3 and 14). Every LLR block, antenna beat and completion record is
compared with the bit-true model as in the case test, and each case adds the timing check given
below. The cases are listed in the following table.

.. table:: Downlink share cases

   ==========================  ===========================  ================================================
   Case                        Test                         Content
   ==========================  ===========================  ================================================
   ``dl_share``                ``+test=dl_share``           Three uplink slots with the content of
                                                            ``full_load``, two DFT-spread 256QAM jobs of
                                                            every layer on 270 and 3 PRBs in granules of
                                                            4, and three downlink slots of one job of every
                                                            layer over 273 PRBs in exact mode
   ``dl_grant_share``          ``+test=case``               One OFDM job of every layer on 273 PRBs in
                                                            granules of 4, Neumann mode with 4 factors,
                                                            only symbol 0 active, beside one downlink job
                                                            of every layer over 273 PRBs in Neumann mode
                                                            with 4 factors, all posted together,
                                                            ``DL_SHARE`` 3
   ``dl_burst_feedback``       ``+test=dl_burst_feedback``  One two-pass OFDM job of every layer on 273
                                                            PRBs in granules of 4 with symbols 0 and 13
                                                            active, sent twice, and five downlink jobs in
                                                            exact mode over two slots of 273 PRBs each
   ``dliq_stall_paced``        ``+test=paced_case``         Three slots of two two-pass DFT-spread 256QAM
                                                            jobs of every layer on 270 and 3 PRBs in
                                                            granules of 4, at the air-interface pace,
                                                            beside three downlink slots of one job of every
                                                            layer over 273 PRBs, ``m_axis_dliq_tready`` low
                                                            from cycle 250,000 of the pace for 200,000
                                                            cycles
   ``llr_stall_paced``         ``+test=paced_case``         The same uplink and downlink load, with the
                                                            downlink symbols at their pace and
                                                            ``m_axis_llr_tready`` low for 150,000 cycles
                                                            from cycles 200,000, 400,000, 600,000 and
                                                            800,000 of the pace
   ``dliq_stall_paced_short``  ``+test=paced_case``         Two slots of the ``dliq_stall_paced`` load,
                                                            ``m_axis_dliq_tready`` low from cycle 4,240 of
                                                            the pace for 200,000 cycles
   ``llr_stall_paced_short``   ``+test=paced_case``         Two slots of the ``llr_stall_paced`` load,
                                                            ``m_axis_llr_tready`` low for 150,000 cycles
                                                            from cycles 200,000 and 400,000 of the pace
   ==========================  ===========================  ================================================

``gen_top_case.py`` writes every case but ``dl_burst_feedback``, which ``gen_dl_burst.py`` writes.

``+test=dl_share`` posts every uplink descriptor before the antenna stream and sends the three
uplink slots back to back. The descriptors of downlink slot k are posted once the first beat of
uplink slot k has been sent, and the beats of downlink slot k are queued on ``s_axis_dl`` when
uplink slot k + 1 starts, those of the last slot when the antenna stream ends. Each downlink slot
therefore computes its weights during one uplink slot, while the first pass of that slot and the
Grams and inverses of the next keep zm_gram and zm_inv busy. A slot start whose weights are READY
is taken after the decision cycle, the two cycles that load the first PRB entry and the
``NUM_ANT``/16 positions of subcarrier 0 (zm_prec specification, sections 5.1 and 7.3), so the
test fails when a downlink slot start is taken more than 3 + ``NUM_ANT``/16 cycles after it is
first offered. Every downlink job must complete as ``OK``.

``gen_dl_burst.py`` writes ``dl_burst_feedback`` with its single uplink slot repeated under a
second tag and slot number, with the same tables and samples. ``+test=dl_burst_feedback`` sends
the first run and waits for its blocks and record, then posts the second descriptor and sends the
second slot. The first read of the second run in the Gram spill region marks the start of its
feedback re-inversion, and the test then posts the downlink descriptors and, once they are taken,
sends both downlink slots. The AXI memory answers every request after 8 cycles, so both runs see
the same memory timing. For each run the test takes the span from the first spill read to the last
LLR beat, and the second span may exceed the first by at most 2 ``NUM_LAYER`` cycles for every
downlink request that zm_inv accepted while ``feedback_burst`` was high. This bound comes from
section 14 of the Interface Specification, which serves the feedback context first and suspends
the downlink guarantee during a feedback re-inversion, and section 11.3, which states that the
downlink never stalls the uplink. The one delay left is that of a downlink request that was
granted while no uplink request waited, because zm_inv takes a granted request whole and then
waits ``NUM_LAYER`` idle cycles in exact mode (zm_inv specification, section 2.2). The test
also prints, for each run, the cycles in which a feedback request waited at zm_inv and in which
a downlink result was held, both counted while ``feedback_burst`` was high. With
``+burst_control`` (``top_dl_burst_control_small``) the test leaves the downlink out and fails
unless both spans are equal, which checks that the two runs are alike.

``+test=paced_case`` runs the air-interface pace of section 7.1 on a bit-exact case, with slot
periods of 245,760 cycles and symbol periods of 17,792 cycles for symbol 0 and 17,536 for the
others. Every uplink descriptor and the jobs of downlink slot 0 are posted first. The pace starts
in the cycle that takes the first downlink beat, which waits for the weights of slot 0. The beats
of each uplink symbol are queued at the start of its symbol period, and downlink symbol beat j at
j ``NUM_ANT``/16 cycles after the start of its symbol period. The jobs of downlink slot s + 1 are
posted at the start of slot period s. Every LLR block, antenna beat and completion record is
compared as in the case test. The settings below drive ``TREADY`` of an output low for a time,
and a plusarg of the same name overrides the setting of the case.

.. table:: Pace settings of the paced case test

   ==============================  =====================================================================
   Key                             Meaning
   ==============================  =====================================================================
   ``pace_slot_cycles``            Slot period in cycles, which the test requires
   ``pace_symbol_cycles``          Period of symbols 1 to 13
   ``pace_first_symbol_cycles``    Period of symbol 0
   ``dliq_hold_start``             Cycle of the pace at which ``m_axis_dliq_tready`` is first held low
   ``dliq_hold_cycles``            Length of each hold
   ``dliq_hold_period``            Cycles from the start of one hold to the start of the next
   ``dliq_hold_repeats``           Number of holds, 1 by default
   ``llr_hold_*``                  The same four settings for ``m_axis_llr_tready``
   ``check_ul_pace``               1 fails the test on any cycle with ``s_axis_ul_tvalid`` high and
                                   ``s_axis_ul_tready`` low after the pace starts, and on a last LLR
                                   block of a slot more than 491,520 cycles after the slot's last
                                   antenna beat
   ``check_dl_pace``               1 fails the test unless every downlink slot sends all its antenna
                                   beats and the last of them leaves before the next slot period starts
   ==============================  =====================================================================

``dliq_stall_paced`` holds the downlink output from cycle 250,000 of the pace, just after slot
period 1 starts, for 200,000 cycles. The hold stops the output of downlink slot 1 while the
weights of downlink slot 2 are computed into the buffer that slot 0 has released, and covers the
feedback re-inversion of uplink slot 0 and the first pass of uplink slot 1. It sets ``check_ul_pace``, because
the Interface Specification, section 14, requires that a downlink output stall never stops the
uplink. ``llr_stall_paced`` holds the LLR output during the final passes of every slot and sets
``check_dl_pace``, because an uplink output stall must never stop the downlink. The uplink input
may stall in that case. The short twins hold the first two slots of both directions.
``dliq_stall_paced_short`` holds the downlink output from cycle 4,240 of the pace, the same point
of slot period 0, so the hold stops downlink slot 0 while the weights of downlink slot 1 are
computed, and it covers the first pass of uplink slot 0 but no feedback re-inversion.
``llr_stall_paced_short`` holds the LLR output twice, in slot periods 0 and 1. Both tests print,
for each uplink slot, the cycles of its last antenna beat and last LLR block, and for each downlink
slot the cycle of its last antenna beat and its margin to the next slot period.

In ``dl_grant_share`` both directions request Neumann inversions. A Neumann request can start only
while the Neumann unit of zm_inv holds no other matrix (Interface Specification, section 14.3), so
both requests wait for it while their output queues have room, and the downlink results are taken
at once by zm_dlw. The uplink then takes grants while the downlink request is valid, which is the
condition under which the share is counted. With the downlink in exact mode, its requests can
start while the uplink waits for the Neumann unit, so the downlink never waits behind N' - 1
uplink grants and ``check_share.py`` fails on zm_inv, as ``dl_grant_share_short`` did on the RTL
of commit aaba3f1 (96 downlink grants, none by the share).

The bound checkers of ``dv/tb/top/tb_zm_share_checker.sv`` are bound to zm_inv and zm_gram in
every top-level test. They follow the grant rules of the Interface Specification, sections 14.2
and 14.3, in which only requests that can start are offered to the arbiter. The zm_inv checker
takes a grant as the acceptance of beat 0 of a request and reads the offered requests of the
three clients from the unit. It fails a first-pass grant while a feedback request is offered, a
downlink grant ahead of an offered uplink request during a feedback re-inversion or before
N' - 1 uplink grants have passed, and an uplink grant while the downlink is offered after N' - 1
uplink grants, with N' = ``DL_SHARE`` or 1 for zero. Its count of uplink grants runs while the
downlink request is valid outside a feedback re-inversion, whether or not it is offered. The
zm_gram checker reads the grants and the offered requests of the unit's arbiter, counts the
uplink grants while the downlink is offered and restarts the count whenever it is not. It fails
more than N' - 1 uplink grants in such a run and a downlink grant ahead of an offered uplink
request after fewer. Both print their counts when the simulation ends, and
``dv/scripts/check_share.py``, the post check of ``top_dl_grant_share_small`` and its short twin,
fails unless each unit granted the downlink by its share at least once and never passed more than
N' - 1 uplink grants.

The runs below were made with ``run_tests.py``, the share cases of ``make test`` and
``make test-full``, on the RTL of commit 2552ae1, and that of ``top_dl_burst_feedback_small`` on
the RTL of commit 44531ff. Their figures are given in the following table.

.. table:: Downlink share results

   ===============================  =========================================================  ======
   Test                             Figures                                                    Result
   ===============================  =========================================================  ======
   ``top_dl_share_small``           Every downlink slot start taken 4 cycles after it was      Pass
                                    offered (bound 5). In zm_gram 272 gaps checked, 265 with
                                    3 uplink granules, none with more. In zm_inv no uplink
                                    grant came while the downlink waited, so its share was
                                    not reached
   ``top_dl_grant_share_small``     In zm_inv 204 of 273 downlink inversions granted by the    Pass
                                    share, at most 2 uplink grants while the downlink waited.
                                    In zm_gram 105 gaps checked, 102 with 2 uplink granules
   ``top_dl_burst_feedback_small``  259 downlink inversions accepted during the re-inversion,  Pass
                                    bound 4,144 cycles. Last LLR 34,995 and 38,860 cycles
                                    after the first reload read, 3,865 cycles later. Feedback
                                    requests waited 3,005 cycles at zm_inv in the second run
                                    and none in the first
   ``top_dl_burst_control_small``   Both spans 34,995 cycles without the downlink              Pass
   ===============================  =========================================================  ======

The runs below were made on the RTL of commit aaba3f1 with the reorder-slot bounds of commit
51fcf45, which gives zm_gram and zm_inv an output queue per direction. The paced cases also ran on
the RTL of commit db4101c, before that change, and passed with the same uplink figures, so no run
showed an output stall of one direction stopping the other. ``top_dl_grant_share_small`` was run
as its simulation and post check outside ``run_tests.py``, and the large twins of the paced cases
were not run. The figures are given in the following table.

.. table:: Downlink share results with an output queue per direction

   ====================================  ===========================================================  ======
   Test                                  Figures                                                      Result
   ====================================  ===========================================================  ======
   ``top_dliq_stall_paced_small``        No input stall cycle. Last-LLR latencies 170,001,            Pass
                                         164,104 and 143,304 cycles (limit 491,520). Downlink
                                         slot 1 ended 45,982 cycles into the next slot period
                                         because of the hold, slots 0 and 2 10,973 cycles before it
   ``top_llr_stall_paced_small``         Every downlink slot ended 10,973 cycles before the next      Pass
                                         slot period. No input stall cycle, last-LLR latencies
                                         355,365, 509,605 and 365,210 cycles with the LLR holds
   ``top_dl_grant_share_short_small``    In zm_inv 94 of 96 downlink inversions granted by the        Pass
                                         share, at most 2 uplink grants while the downlink waited.
                                         In zm_gram 1 gap checked, with 2 uplink granules
   ``top_dl_grant_share_small``          In zm_inv 271 of 273 downlink inversions granted by the      Pass
                                         share, at most 2 uplink grants while the downlink waited.
                                         In zm_gram 1 gap checked, with 2 uplink granules
   ``top_dl_share_short_small``          In zm_gram 271 gaps checked, all with 3 uplink granules.     Pass
                                         In zm_inv no uplink grant while the downlink waited
   ====================================  ===========================================================  ======

``top_dliq_stall_paced_small`` and ``top_llr_stall_paced_small`` run in the ``full`` group with
their large twins, and their short twins ``top_dliq_stall_paced_short_small`` and
``top_llr_stall_paced_short_small`` run in ``make test``. The four small-build cases ran again on
the RTL of commit 80bb3f2, side by side on a loaded machine, with the figures below.

.. table:: Paced cases and their short twins

   ====================================  ===========================================================  ======
   Test                                  Figures                                                      Result
   ====================================  ===========================================================  ======
   ``top_dliq_stall_paced_short_small``  No input stall cycle. Last-LLR latencies 164,117 and         Pass
                                         143,321 cycles. Downlink slot 0 ended 45,979 cycles into
                                         the next slot period because of the hold, slot 1 10,973
                                         cycles before it. 545 processor-seconds of simulation
   ``top_dliq_stall_paced_small``        No input stall cycle. Last-LLR latencies 169,851, 164,144    Pass
                                         and 143,331 cycles. Downlink slot 1 ended 45,982 cycles
                                         into the next slot period, slots 0 and 2 10,973 cycles
                                         before it. 744 processor-seconds of simulation
   ``top_llr_stall_paced_short_small``   Every downlink slot ended 10,973 cycles before the next      Pass
                                         slot period. No input stall cycle, last-LLR latencies
                                         355,367 and 210,999 cycles with the LLR holds. 493
                                         processor-seconds of simulation
   ``top_llr_stall_paced_small``         Every downlink slot ended 10,973 cycles before the next      Pass
                                         slot period. No input stall cycle, last-LLR latencies
                                         355,367, 509,607 and 365,236 cycles with the LLR holds.
                                         707 processor-seconds of simulation
   ====================================  ===========================================================  ======

``top_dl_share_small`` and ``top_dl_grant_share_small`` run in ``make test``, because each
simulation took less than 4 processor-minutes (201 and 119 seconds). ``top_dl_burst_feedback_small``
took 243 seconds and is in the ``full`` group, as is its control run
``top_dl_burst_control_small`` (140 seconds). The RTL of commit 44531ff runs the Neumann products of
zm_inv on the two engines of the exact path. Before that change, zm_inv accepted 183 downlink inversions during the
re-inversion, which allowed 2,928 cycles, and the last LLR came 3,164 cycles later, so the test
failed. Its delay still includes cycles that arise before the zm_inv input, which the reload reads
and the downlink channel reads sharing the AXI read port and its reorder slots (zm_dma_regs
specification, section 3.1) are the likely source of, and the contention rules of the Interface
Specification do not bound that share.

5. Bus-functional models
========================

The models in ``dv/bfm`` have parameterized widths. Each one contains the assertion checker of
its protocol, so every bus it is connected to is checked. Their settings are listed below.

.. table:: Bus-functional models

   ====================  ====================================================  ==============================
   Model                 Behaviour                                             Settings
   ====================  ====================================================  ==============================
   ``zm_axis_source``    Sends beats from a queue, filled one beat at a time   Gap in percent (``+ul_gap``,
                         by tasks or from a vector file (one line of last,     ``+dl_gap``)
                         user and data in hex per beat). Queued beats go back
                         to back, and random idle cycles can be inserted
                         before a beat. A beat can be offered while ``rst_n``
                         is low
   ``zm_axis_sink``      Collects beats with random cycles of ``tready`` low,  Stall in percent
                         and can write every beat to a dump file               (``+llr_stall``,
                                                                               ``+dliq_stall``)
   ``zm_axi_mem``        Sparse byte memory filled by tasks or from a hex      ``+axi_rd_lat_min``,
                         file. Random read and write latency, responses out    ``+axi_rd_lat_max``,
                         of order across IDs and in order within one, one      ``+axi_wr_lat_min``,
                         read burst at a time on R. SLVERR on an address       ``+axi_wr_lat_max`` (cycles),
                         range for reads and for writes, where a failed write  ``+axi_stall`` (percent)
                         leaves memory unchanged. Log of write bursts
   ``zm_apb_manager``    Reads, writes with byte strobes, PSLVERR and data     ``+apb_timeout`` (cycles, 256
                         checks and a PREADY limit. A transfer in flight is    by default)
                         dropped when ``rst_n`` falls. After a PREADY
                         time-out the bus is left in its access phase and
                         later transfers fail at once until a reset
   ====================  ====================================================  ==============================

The checkers assert that a valid is held until its ready and that the payload is stable while
stalled, on every AXI4-Stream, on all five AXI4 channels and on APB. The AXI checker also rejects
a reserved burst type, a size above the bus width and an INCR burst that crosses 4 KB. The APB
checker requires a setup phase before every access phase, a request that is stable until PREADY
and known read data and PSLVERR.

Note that Verilator may commit two nonblocking assignments to one signal in the same time step in
source order rather than in execution order when they come from a task with timing controls. The
stream source therefore drives its outputs from one clocked process, and the APB manager leaves an
idle cycle before a transfer that follows another in the same step.

6. Top-level tests
==================

6.1 Testbench
-------------

``tb_zm_top`` has the parameters ``NUM_ANT`` and ``NUM_LAYER`` and passes them to ``zm_top``. The
large build is the default, and the small build is made with
``args="-GNUM_ANT=32 -GNUM_LAYER=8"``. Both builds compile the code that runs in every cycle
with ``-O1``, given as ``-MAKEFLAGS OPT_FAST=-O1`` in their arguments, which simulates the engine
about ten times faster than ``-O0``. The code that Verilator runs only at start-up is compiled with
``-O0``, the default of the Verilator makefile. The large build is also verilated with
``--output-split-cfuncs 2000``, so that gcc compiles its evaluation code as many small functions. The test is selected by
``+test=<name>``, the watchdog limit by ``+max_cycles=<n>`` (200,000 by default) and a progress
line every n cycles by ``+progress=<n>``. The clock period is 2,034 ps.

Because the reset is synchronous, the ports are checked from the second rising edge of a reset
on. While ``rst_n`` is low, ``s_axis_ul_tready``, ``s_axis_dl_tready``, ``apb_pready``,
``m_axis_llr_tvalid``, ``m_axis_dliq_tvalid``, ``m_axi_arvalid``, ``m_axi_awvalid``,
``m_axi_wvalid``, ``m_axi_rready``, ``m_axi_bready`` and ``irq`` must be low in every test.
Because ``rst_n`` may also fall between two rising edges, the five valid outputs of Interface
Specification section 2 and ``irq`` are checked 1 ps after every fall of ``rst_n`` and at every
falling clock edge while it is low. These checks begin once ``rst_n`` has been high, because the
registers hold random values before the first reset edge.

Three further checks run in every test. Every AR and AW request must be an INCR burst of 64-byte
beats, at most 16 beats long, with ``AxCACHE`` 4'b0011 and ``AxPROT`` 0. Every APB transfer must
complete with zero wait states, or one when its setup phase fell in reset, and ``apb_pslverr``
must stay low.

6.2 Case test
-------------

``+test=case`` runs one case folder (``+case=<folder>``, ``case`` in the run folder by default)
from start to end. The folder holds the files written by the case generator of the bit-true model.
The test runs the steps below in order.

#. Read ``config.txt``, ``memory.txt``, ``expect_llr.txt`` and ``expect_cpl.txt``. A missing file,
   a line that cannot be parsed, a missing required key, an unknown key or a build that differs
   from the case fails the test.
#. Load the memory image into the AXI memory model and set its latency, stall and error range.
   Set the gap of the antenna source and the ready ratio of the LLR sink.
#. Reset the engine, then write the ring bases and sizes, ``SPILL_BASE``, ``RESID_BOUND``,
   ``PIVOT_MIN``, ``DL_SHARE``, ``INT_ENABLE`` and ``CTRL.ENABLE``.
#. Write ``UL_RING_TAIL`` and wait until ``UL_RING_HEAD`` reaches it (at most 96, the queue
   depth), because a slot start with no queued job is dropped. The test fails if this takes more
   than 20,000 cycles. Descriptors that the case posts in the stream, after a flush or at the end
   are left out of this write.
#. Send ``ul_stream.txt`` on ``s_axis_ul``. Meanwhile the LLR scoreboard takes every block, and
   the completion collector reads ``CPL_RING_HEAD`` every 200 cycles, checks and clears
   ``INT_STATUS.Completion``, compares every new record and advances ``CPL_RING_TAIL``. An abort
   or a flush is written once the configured number of LLR blocks has left. When
   ``INT_STATUS.CplRingErr`` is set, the collector checks ``STATUS.CPL_HALTED``, ``ERR_DETAIL``,
   ``ERR_ADDR_LO`` and ``CPL_RING_HEAD``, lifts the write error and clears the bit to resume the
   ring. When ``INT_STATUS.UlRingErr`` is set, it checks ``irq``, ``STATUS.UL_HALTED``,
   ``ERR_DETAIL`` (0x80000002), ``ERR_ADDR_LO`` and ``UL_RING_HEAD`` in the same way, lifts the
   read error and clears the bit. Ring entries of ``memory_late.txt`` are written into memory
   just before the ``mid`` batch is posted.
#. Wait until every expected block and record has arrived, then 4,000 cycles more for any extra
   output. The test fails when no LLR beat and no record has arrived for 200,000 cycles.
#. Check that no block or record is missing, that ``UL_RING_HEAD`` equals the descriptor count,
   that ``CPL_RING_HEAD`` equals the records read, ``CNT_DROP_SLOTS`` and ``INT_STATUS`` where
   the case gives them, and that ``irq`` equals the OR of the enabled status bits. A case with a
   write error must have halted the completion ring exactly once, a case with a descriptor read
   error the uplink ring exactly once, and a case with a flush must end with ``FlushDone`` set.
   ``ERR_DETAIL`` and ``ERR_ADDR_LO`` are compared where the case gives them, with the ``VALID``
   bit left out, because the collector's writes to ``INT_STATUS`` release the capture.

A hand-made case can give ``ul_slots.txt`` (one decimal slot number a line) instead of
``ul_stream.txt``. The testbench then sends one well-framed slot of random samples and exponents
for each number. This keeps control cases such as a dropped slot small enough to commit.

The settings that the testbench reads are listed below. ``num_ant``, ``num_layer``, the ring
bases and sizes, ``spill_base``, ``resid_bound``, ``pivot_min``, ``dl_share``, ``ul_desc_count``,
``slots`` and ``watchdog_cycles`` are required. The others are optional and have the default
given.

.. table:: Optional case settings of the testbench

   ==========================  ===========  ============================================================
   Key                         Default      Use
   ==========================  ===========  ============================================================
   ``dl_desc_count``           0            Value written to ``DL_RING_TAIL``
   ``int_enable``              255          Value written to ``INT_ENABLE``
   ``llr_ready_percent``       100          Cycles with ``m_axis_llr_tready`` high, in percent
   ``ul_gap_percent``          0            Idle cycles inserted before an antenna beat, in percent
   ``axi_latency_min``         1            Least read and write response latency, cycles
   ``axi_latency_max``         16           Largest read and write response latency, cycles
   ``axi_stall_percent``       0            Cycles with AXI ready signals low, in percent
   ``error_range``             none         ``LO HI`` in hexadecimal, byte range whose reads give SLVERR
   ``write_error_low``         none         First byte whose writes give SLVERR (with
                                            ``write_error_high``)
   ``desc_after_beats``        none         ``UL_RING_TAIL`` is written after this many antenna beats,
                                            without waiting for the descriptors
   ``ul_desc_first``           none         With ``desc_after_beats``, this many descriptors are posted
                                            and taken before the stream starts
   ``desc_after_flush``        0            1 posts the late descriptors as soon as the flush is done
   ``cpl_hold``                0            Records read before ``CPL_RING_TAIL`` is first written
   ``cpl_first_tag``           none         Tag of the first record read after that write
   ``ul_desc_late``            0            The last this many descriptors are posted after the stream
                                            has been sent and every other record has arrived
   ``ul_ring_error``           0            1 expects one halt of the uplink ring, which is resumed
   ``expect_err_detail``       none         Expected bits 8:0 of ``ERR_DETAIL`` at the end, decimal
   ``expect_err_addr``         none         Expected ``ERR_ADDR_LO`` at the end, decimal
   ``abort_after_blocks``      none         Abort written once this many LLR blocks have left
   ``abort_tag``               256          Tag of ``CTRL.ABORT_TAG``, or 256 for ``CTRL.ABORT_ALL``
   ``flush_after_blocks``      none         ``CTRL.FLUSH`` written once this many LLR blocks have left
   ``settle_cycles``           4,000        Cycles of extra output checked after the last expected one
   ``stall_cycles``            200,000      Cycles without output after which the test fails
   ``expect_drop_slots``       none         Expected ``CNT_DROP_SLOTS`` at the end
   ``expect_int_status``       none         Expected ``INT_STATUS`` at the end, decimal
   ``write_error_spill``       0            1 when the write error is on a Gram spill record, so no
                                            completion ring halt is expected
   ``check_failed_words``      0            1 compares words 1 to 47 of the records of failed jobs
   ``stream_beats``            none         Antenna beats expected in the stream, in place of the
                                            beats of ``slots`` whole slots
   ``llr_hold_after_blocks``   none         ``m_axis_llr_tready`` held low once this many LLR blocks
                                            have left
   ``llr_hold_slot_start``     none         Index of the slot start taken on ``s_axis_ul`` after which
                                            the hold ends
   ``llr_hold_release``        0            Cycles from that slot start to the end of the hold
   ``abort_at_slot_start``     none         Index of the slot start after which the abort is written
   ``abort_delay``             0            Cycles from that slot start to the abort write
   ``flush_at_slot_start``     none         Index of the slot start after which ``CTRL.FLUSH`` is
                                            written
   ``flush_delay``             0            Cycles from that slot start to the flush write
   ``reset_at_slot_start``     none         Index of the slot start after which ``reset_backpressure``
                                            applies the reset
   ``reset_delay``             0            Cycles from that slot start to the reset
   ``dl_desc_late``            0            The last this many downlink descriptors are posted in the
                                            first cycle after the flush
   ``dl_start_after_error``    none         ``dl_stream.txt`` is offered this many cycles after the
                                            first read with SLVERR
   ``dl_hold_from_slot``       none         Index of the downlink slot start from which the stream
                                            waits for the late downlink descriptors
   ``dl_flush_after_read``     none         ``CTRL.FLUSH`` written this many cycles after the first
                                            read of a downlink channel table
   ``dl_flush_after_output``   none         ``CTRL.FLUSH`` written once this many ``m_axis_dliq``
                                            beats have left
   ``abort_in_steps``          0            1 lets the job of ``abort_tag`` end in erasures after an
                                            ``abort`` step
   ==========================  ===========  ============================================================

Slot starts are counted from 0 as ``s_axis_ul`` takes them. An abort, flush or reset placed by a
slot start while the LLR sink is held must find an LLR beat waiting with ``m_axis_llr_tready``
low, or the test fails, so the case shows that the command met the backpressure. An abort or
flush placed in this way lets the aborted jobs end in erasures as one placed by block count does.
The model lists the erasures of a multi-pass job of the slot that started before the abort in
pass 1, as for ``next_slot_bound`` (section 4.5). An abort that lands before that job's pass 0
begins lets the job take pass 0 as its final pass (zm_sched specification, section 8.5), and the
start of pass 0 is not seen at the ports, so ``abort_backpressure_early`` gives the slot one-pass
jobs only.

A flush placed by ``dl_flush_after_read`` or ``dl_flush_after_output`` is written with only
``FlushDone`` enabled in ``INT_ENABLE``, so the rising edge of ``irq`` marks its end. The test
then reads ``STATUS`` in the first cycle after that edge and requires ``IDLE`` set and
``FLUSH_BUSY`` clear, restores ``INT_ENABLE`` and posts the late downlink descriptors. For a
flush during precoding it also requires that the flushed slot ends with at most 32 idle cycles
on ``m_axis_dliq`` (there is no output backpressure in these cases), that at most 16 of its
beats taken after the flush write are without ``error``, and that every beat after the first
with ``error`` carries ``error`` and zero data (Interface Specification, section 13.2).

Every uplink record read by the collector is printed as a ``figures:`` line with its tag, slot,
status, ``passes_done``, ``residual_count`` and the 16 ``gamma`` fields. The case generator
writes ``invariants.txt`` next to the case, with the bit-true gamma_p of every layer in every
pass of every multi-pass job before its rounding to Q2.14, and, for every inversion of those
passes, the condition number of M = S G S + beta I in double precision, the reported residual
and the ``ill_conditioned`` and fallback flags. ``dv/scripts/check_invariants.py``, the post
command of the ``_invariants`` tests and of ``top_two_pass_neumann_small``, requires:

* gamma_p within 2^-10 of 1 in every pass;
* a residual below 2^-3 for every inversion with a condition number up to 10^3, and the flag set
  with a residual above 2^-3 from 3 x 10^4 on, in both inversion modes (zm_inv specification,
  section 11);
* a delivered Neumann result with a residual at most ``resid_bound``, and every flag equal to
  the comparison of the residual with ``resid_bound``;
* for every job that ends ``OK``, a ``figures:`` line whose gamma of each layer equals the
  model's final-pass field and lies within 16 of 16,384, and whose ``residual_count`` equals the
  number of flagged inversions of all its passes.

A missing file, a line that cannot be parsed or a case without a multi-pass job fails the check.
The gamma_p of a non-final pass is not reported by the engine, so for those passes the bit-true
model, which the final-pass records and LLRs match bit for bit, stands in for it.

The settings of the downlink part are given in section 4.8. When ``dl_desc_count`` is not zero,
the test waits at most 400,000 cycles until ``DL_RING_HEAD`` has reached it, or has reached
``dl_first_jobs`` and not moved for 20,000 cycles, for a downlink queue that holds fewer jobs than
the case posts. It then sends ``dl_stream.txt`` on ``s_axis_dl`` beside the antenna stream. Every ``m_axis_dliq`` beat is
compared with the next line of ``expect_dliq.txt`` on ``tuser``, ``tlast`` and all 16 lanes, and
the first mismatches are printed with the symbol, subcarrier, antenna group and lane, the
expected value and the value seen. A case without ``expect_dliq.txt`` expects no downlink output.
The test waits for every expected antenna beat as it does for blocks and records, and the stall
limit counts antenna beats as output. At the end it checks the number of antenna beats, the
symbol beats taken, ``DL_RING_HEAD`` and ``INT_STATUS.DlErr``. A downlink record is compared word
by word like an uplink record.

``+test=steps`` runs a case whose descriptors, slots and commands follow ``steps.txt``, one step
a line, in order. It loads the case as the case test does, holds the antenna stream by slot and
compares blocks and records in the same way. The steps are listed below. The generator turns a
batch into the ring count up to the end of that batch and draws a value written ``LO:HI`` from
the seed. The model takes a batch, and applies an abort, before the first slot that follows its
step.

.. table:: Steps of a steps case

   ===================  ==========================================================================
   Step                 Action
   ===================  ==========================================================================
   ``post B``           ``UL_RING_TAIL`` written with the descriptors up to batch B
   ``taken B``          Wait until ``UL_RING_HEAD`` has reached them, read every 4 cycles, at most
                        100,000 cycles
   ``slot K``           The beats of stream slot K handed to the antenna source
   ``drain``            Wait until the source has sent every beat handed to it
   ``beats K N``        Wait until N beats of slot K have been sent
   ``start K D``        Wait until D cycles after ``s_axis_ul`` took the start of slot K
   ``delay N``          Wait N cycles
   ``abort T``          ``CTRL.ABORT_TAG`` with tag T
   ``record T N``       Wait until the Nth record of tag T is in the completion ring, at most
                        400,000 cycles
   ``before T U``       At the end, the first record of tag T must have been written before the
                        first LLR block of tag U left
   ``hold K N``         The first N beats of slot K handed to the source, then wait until they
                        are sent, so that ``s_axis_ul_tvalid`` stays low from there on
   ``paused T C``       Every expected LLR block of tag T and its first record must be seen
                        within C cycles of the ``abort`` step, while the held slot waits. The
                        check fails without ending the steps
   ``resume K P``       The rest of held slot K handed to the source P cycles after its pause
                        began
   ===================  ==========================================================================

A record counts as written in the cycle its first word appears in the ring entry, which the
test reads every cycle. A tag used again after an abort starts a new run of blocks once the
aborted job's record is written.

6.3 Checkers
------------

The checks of the case test are listed below. The port assertions and the routing assertions of
the shared results are in ``tb_zm_top_checker``, which is bound to ``zm_top`` and so runs in
every top-level test.

.. table:: Top-level checkers

   ===========================  ===================================================================
   Checker                      Rule
   ===========================  ===================================================================
   No transfer in reset         From the second edge of a reset, no input ready and no output
                                valid, ``irq`` low (concurrent assertions). From the fall of
                                ``rst_n`` on, no output valid and ``irq`` low (immediate
                                assertions 1 ps after the fall and at every falling clock edge)
   LLR block framing            ``tkeep`` all ones on every beat without ``tlast``, a run of ones
                                from byte 0 on a ``tlast`` beat, ``tuser`` constant within a
                                block, symbol below 14, layer below ``NUM_LAYER``, reserved bits
                                zero, all bytes zero in an erasure block and no byte of -128
                                (concurrent assertions)
   Shared results by client     A beat of zm_gram's ``gram_out`` or of zm_inv's ``result`` is
                                offered to zm_dlw alone when its ``tag.client`` is
                                ``CLIENT_DOWNLINK`` and to zm_dfe alone otherwise, and is taken
                                on the ready of that unit only (concurrent assertions)
   LLR scoreboard               Blocks in the order of ``expect_llr.txt`` per tag, every field of
                                ``tuser`` and every byte equal. A count per tag, symbol and layer
                                must end equal to the expected count, so every RE of a job has
                                exactly one LLR set
   Aborted tag                  After the abort, the blocks of ``abort_tag`` that were not yet
                                sent must be erasures of the expected symbol, layer and length
                                with ``error`` clear, in the expected order. After a flush or
                                ``CTRL.ABORT_ALL`` the same holds for every tag. The ``pass`` of
                                these erasures is not compared, because it is the pass that the
                                abort reaches
   Framing-error tag            For a tag whose expected record is ``INPUT_ERROR``, the blocks
                                after the first erasure must be erasures of the expected symbol,
                                layer, pass and length with ``error`` set, in the expected order
   Completion ring halt         Only a case with a write error may halt the ring, once. While it
                                is halted, ``CPL_HALTED`` is set, ``ERR_DETAIL`` is 0x8000011e,
                                ``ERR_ADDR_LO`` is the failing entry and ``CPL_RING_HEAD`` stays
                                on it
   Uplink ring halt             Only a case with a descriptor read error may halt the ring, once.
                                While it is halted, ``irq`` is high, ``UL_HALTED`` is set,
                                ``ERR_DETAIL`` is 0x80000002, ``ERR_ADDR_LO`` is the failing
                                descriptor and ``UL_RING_HEAD`` stays on it
   Completion records           Matched by type, tag and slot number in any order. Word 0 is
                                compared in every record. For a job that ends ``OK``, words 1 to
                                47 are compared bit for bit, and for a failed job as well when
                                the case sets ``check_failed_words``
   Downlink share               In zm_inv, feedback requests ahead of first-pass requests, and
                                a downlink grant after N' - 1 uplink grants while it waits, never
                                earlier, and never ahead of an uplink request during a feedback
                                re-inversion. In zm_gram, at most N' - 1 uplink granules between
                                two downlink granules while the downlink waits (bound checkers,
                                section 4.9)
   gamma                        For every job that ends ``OK``, the ``gamma`` of each of its
                                layers lies within 16 of 16,384 (2^-10 of 1.0 in Q2.14)
   Watchdog                     ``watchdog_cycles`` of the case, or ``+max_cycles``
   ===========================  ===================================================================

6.4 Tests
---------

The tests below are in ``dv/tb/top/tests.list`` and run with seed 1 from random initial state.
A test name that ends in ``_small`` uses the small build, and any other name the large build.
The large-build tests belong to the ``full`` group (section 1).
On a machine loaded by other jobs, the small build took 14 minutes to compile with two processes
and the large build 29 minutes with one. The small build simulates about 2,600 cycles per CPU
second, against about 270 with ``-O0``, and the large build about 840. One slot therefore takes
about 35 CPU seconds in the small build and 220 in the large build. ``top_registers_small`` runs
in 2.3 s and ``top_registers`` in 3.2 s.

.. table:: Control tests

   ============================  ==========================================================  =====================
   Test                          Check                                                       Covers
   ============================  ==========================================================  =====================
   ``top_reset``                 Both input streams and an APB access held valid through a   Reset requirement,
                                 power-on reset and through a second reset dropped into      Interface section 2
                                 offered traffic. No port accepts a transfer, no output
                                 stream is valid after reset with no job, and ``irq`` stays
                                 low
   ``top_registers``             ID read in the first cycle after reset. Reset value of      Interface section 10,
                                 every register of the map. ID, VERSION (0x10400001 large,   reset requirement
                                 0x08200001 small) and the ignored address bits 1:0.
                                 Read-back of four patterns in every RW field, every byte
                                 strobe alone, read-only bits and registers unchanged by
                                 writes. Unmapped offsets read zero, ignore writes and
                                 never set PSLVERR. Enabled job rings of size zero halt at
                                 once with ``UlRingErr`` and ``DlRingErr``, halt again
                                 while the cause stays, and resume after the bits are
                                 cleared, with no AXI read. A flush of the idle engine
                                 completes, keeps register values and sets ``FlushDone``.
                                 W1C clearing honours the strobe and clears only the
                                 written bit, and ``irq`` follows the enabled status
   ``top_apb_reset``             Random register traffic with a reset dropped into a setup   Reset requirement
                                 phase (rounds 0 and 2) and an access phase (rounds 1 and
                                 3), an access in the first cycle after each reset, every
                                 register back at its reset value, then read-back of every
                                 RW register
   ``top_reset_stream``          Reset at a random beat of a slot with no job, with the      Reset requirement,
                                 next slot start offered through the reset. The beat and an  Interface sections 2
                                 APB read of ``ID`` in the first cycle after reset are both  and 4.2
                                 taken, registers are back at their reset values, and the
                                 slot after the reset is dropped and counted alone with
                                 ``SlotDrop`` and ``irq`` set
   ``top_reset_feedback``        The case ``two_pass_ofdm_64qam`` (seed 231) runs until 56   Reset requirement,
                                 of its 112 final-pass blocks have left, which places the    Interface sections 2
                                 reset inside the second pass, and ``rst_n`` is held low     and 13.3
                                 for 16 cycles. The blocks before the reset are compared
                                 with the model, and no record may have arrived. Every
                                 register is then at its reset value, and for 2,000 cycles
                                 no LLR beat, AXI request or ``irq`` appears. The engine is
                                 programmed again and runs ``reset_feedback_after`` (seed
                                 232), whose job reuses the lost job's tag and slot number,
                                 as a full case test with a fresh memory image
   ``top_reset_overlap``         As ``top_reset_feedback``, with the case ``reset_overlap``  Reset requirement,
                                 (seed 241) and the reset after 56 of the 112 final-pass     Interface sections 2
                                 blocks of slot 34, while the beats of slot 35 stream in     and 13.3
                                 and its job runs its first pass. In the run of the test
                                 the reset came after 33,112 beats of slot 35, five of its
                                 symbols. The engine then runs ``reset_overlap_after``
                                 (seed 242), whose jobs reuse both lost tags and the slot
                                 number of the second slot
   ``top_reset_backpressure``    The case ``reset_backpressure`` (seed 415) with the LLR     Requirements corner
                                 sink held from block 24 of slot 80 until after the start    case, Interface
                                 of slot 81, and ``rst_n`` low for 16 cycles from 200        sections 2 and 5.3
                                 cycles after that start, which must meet a waiting LLR
                                 beat. The blocks before the reset are compared with the
                                 model, no record may have arrived, and the engine is then
                                 checked and run again as in ``top_reset_feedback`` with
                                 ``reset_feedback_after`` (seed 416). The large twin
                                 uses seeds 432 and 433
   ``top_slot_drop``             Case test of the hand-made case ``slot_drop`` (two slots    R5, Interface section
                                 numbered 7 with no descriptor, 5% input gaps). Both are     4.2
                                 dropped, ``CNT_DROP_SLOTS`` is 2, ``INT_STATUS`` is
                                 ``SlotDrop`` alone, no LLR block and no record
   ``top_bfm_selftest``          The models against each other (one build only). 500 pushed  Section 5
                                 beats back to back, 2,000 beats with 30% gaps and 40%
                                 backpressure, 300 beats from a vector file into a dump
                                 file, strobed writes checked byte by byte, 200 reads on
                                 four IDs with latency 1 to 40 and reordering required,
                                 read and write error ranges, hex loading, APB wait states,
                                 strobes and PSLVERR
   ``top_dl_flush_open``         Three rounds, each after a reset. A downlink job of 1 to 4  Interface sections
                                 PRBs without ``last_in_slot`` is taken and no downlink      11.3, 13.1 and 13.2
                                 slot start follows. ``CTRL.FLUSH`` is written 100 to 400
                                 cycles later, alone, beside two queued uplink jobs, or
                                 after ``CTRL.ABORT_TAG`` of the job. ``FlushDone`` must
                                 come within the bound of section 13.2, ``STATUS`` read
                                 in the first cycle after it must have ``IDLE`` set and
                                 ``FLUSH_BUSY`` clear, and the ring must hold exactly the
                                 ``ABORTED`` records of the jobs. The bound takes T_AXI as
                                 measured, T_UL as zero, P and S_DL as zero and 4,000
                                 cycles for T_G and T_I together
   ``top_dl_abort_all_queue``    Case test of ``dl_abort_all_queue`` (seeds 461 and 462).    Interface sections
                                 The 64 jobs of two slots are taken, and ``CTRL.ABORT_ALL``  6, 9.3 and 13.1
                                 is written once no channel table read has come for 5,000
                                 cycles. The four later jobs are posted at once and must be
                                 taken within 20,000 cycles of the last ``ABORTED`` record.
                                 Slot 102 is then compared bit for bit with the model
   ``top_dl_abort_last_open``    Case test of ``dl_abort_last_open`` (seeds 471 and 481),    Interface sections
                                 again with the abort 600 cycles after the first channel     6, 11.3 and 13.1
                                 read (seed 472), and of ``dl_abort_last_open_two`` with
                                 the abort at that read (seed 473). The jobs of slot 30
                                 are posted alone, and the job with ``last_in_slot`` is
                                 aborted 100 cycles after the first channel table read,
                                 once ``DL_RING_HEAD`` has passed it. Its ``ABORTED``
                                 record must come within 20,000 cycles, and the later jobs
                                 are then posted. Slot 30 must be zeros with ``error``, the
                                 other jobs of slot 30 end as ``INPUT_ERROR``, slots 31
                                 and 32 are compared bit for bit with the model, and
                                 ``DlErr``, cleared when the first beat of slot 31 has
                                 left, must stay clear
   ``top_dl_abort_mid``          Case test of ``dl_abort_mid`` (seeds 491 and 494),          Interface sections
                                 ``dl_abort_mid_third`` (seed 492),                          6, 12 and 13.1,
                                 ``dl_abort_mid_weights`` (seed 493) and                     registers section
                                 ``dl_abort_mid_last`` (seed 495). The four jobs of slot 60  10.4
                                 are posted alone and one of them is aborted by tag before
                                 the slot start. Its ``ABORTED`` record must come within
                                 20,000 cycles, every beat of slot 60 must be zero with
                                 ``error``, the other jobs of slot 60 end as
                                 ``INPUT_ERROR``, slot 61 is compared bit for bit with the
                                 model, and ``DlErr`` must be clear after slot 60 and at
                                 the end. In ``dl_abort_mid_last`` ``STATUS.IDLE`` must be
                                 clear after the ``ABORTED`` record and set within 2,000
                                 cycles of the last beat of slot 60
   ``top_ul_flush_reads``        Three rounds, each after a reset. An uplink job of 100 to   Interface section
                                 273 PRBs, granule 4, is taken, and ``CTRL.FLUSH`` is        13.2, registers
                                 written 136 to 399 cycles after its first channel table     section 10.6
                                 read. ``STATUS`` read after ``FlushDone`` must have
                                 ``IDLE`` set. The table then answers SLVERR, and for 3,000
                                 cycles no read of it may be issued and ``ERR_DETAIL`` must
                                 not change
   ``top_reset_between_edges``   ``rst_n`` falls a quarter period after a rising edge while  Interface section 2
                                 a rejected descriptor's record waits with
                                 ``m_axi_awready`` low, a descriptor read waits with
                                 ``m_axi_arready`` low, ``irq`` is high from ``SlotDrop``
                                 and an LLR block waits with ``m_axis_llr_tready`` low. The
                                 valid outputs and ``irq`` must be low 1 ps after the fall.
                                 The registers are then checked at their reset values and
                                 the engine must stay quiet for 2,000 cycles
   ============================  ==========================================================  =====================

``top_slot_drop_large`` sends two slots of the large build and runs with ``make test-long`` and
``make test-full``.

The case tests run the case generator of the bit-true model in ``pre`` and then the case test.
They are listed below with the case that each one runs. The tests that fail are marked as known
in ``dv/tb/top/tests.list`` with their reason, and the README lists them.

.. table:: Case tests

   ==============================================  ==========  ====================================
   Cases                                           Builds      Covers
   ==============================================  ==========  ====================================
   ``ofdm_qpsk``, ``ofdm_16qam``, ``ofdm_64qam``,  Small       Every modulation, OFDM
   ``ofdm_mixed``, ``ofdm_low_snr``
   ``ofdm_256qam``                                 Both        Every modulation
   ``dfts_12``, ``dfts_1500``, ``dfts_low_snr``    Small       DFT sizes 12 and 1,500
   ``dfts_3240``                                   Both        DFT size 3,240
   ``multi_job``                                   Both        Several jobs per slot, granules 4
                                                               and 12
   ``symbol_mask``, ``back_to_back``               Small       Symbol masks, consecutive slots
   ``antenna_extremes``                            Small       Silent and saturated antenna
   ``identical_users``                             Small       R15
   ``neumann_spread``                              Both        Neumann entry-error bound, 20 dB
                                                               power spread
   ``quantized_qpsk``                              Small       Two-bit inputs
   ``slot_no_job``, ``job_no_slot``,               Small       R5
   ``duplicate_slot``, ``duplicate_descriptor``,
   ``overlap``
   ``reject_mod``, ``rejects``, ``empty_slot``,    Small       Descriptor validation
   ``slot_done``
   ``table_error``                                 Small       AXI read error on a table
   ``framing_error``                               Small       Antenna framing error
   ``slot_start_inside``,                          Small       Slot start inside a slot, in a group
   ``slot_start_inside_boundary``                              and on a group boundary
   ``abort``                                       Both        R6, abort under LLR backpressure
   ``tables_late``                                 Small       R3, tables later than one slot
                                                               period
   ``completion_error``                            Small       AXI write error on a record
   ``flush``                                       Small       R8, flush in traffic
   ``late_descriptor``, ``buffers_taken``,         Small       R25, R24, R29
   ``corrupt_slot_number``
   ``stream_gap``, ``idle_slots``                  Small       R16, the stream gap rule
   ``skipped_slots``                               Small       Buffers held by older skipped slots
   ``cpl_ring_wrap``, ``ul_ring_wrap``             Small       Ring wrap, a record across 4 KB
   ``descriptor_error``, ``noise_error``           Small       AXI read errors on a descriptor and
                                                               on a noise table
   ``abort_queued``, ``abort_empties_slot``        Small       Abort by tag of a queued job
   ``mixed``                                       Both        Every modulation on both waveforms
   ``record_order``                                Small       R30, order of pending records
   ``two_pass_dfts_full``,                         Both        Feedback passes, two to four passes,
   ``two_pass_ofdm_64qam``, ``three_pass``,                    every modulation
   ``four_pass``
   ``pass_mix``                                    Small       Jobs of one, two and four passes in
                                                               one slot
   ``two_pass_back_to_back``                       Small       R2, R14, a channel per slot
   ``two_pass_rho_near_one``,                      Small       Delta_p at 2^-12, R15 and special
   ``two_pass_identical_users``,                               antennas in a feedback pass
   ``two_pass_antenna_extremes``
   ``two_pass_shared_rho``                         Both        Delta_p at 2^-12 on a layer that
                                                               shares its channel
   ``abort_feedback_reinversion``,                 Small       R6, abort in every phase of a
   ``abort_feedback_streaming``,                               two-pass job
   ``abort_feedback_pass0``
   ``abort_all_feedback``, ``flush_feedback``      Small       R8, abort of all and flush in a
                                                               feedback pass
   ``spill_write_error``, ``reload_error``         Small       AXI errors on the Gram spill
   ``feedback_soft_order``                         Small       R34, soft rows of the previous pass
   ``feedback_region_owner``                       Small       R39, region owner and framing error
                                                               during a feedback pass
   ``abort_queued_feedback``                       Small       R6, abort by tag of a queued job
                                                               while another slot is in a feedback
                                                               pass
   ``slot_start_inside_tlast``                     Small       Slot start inside a slot on a beat
                                                               with a ``tlast`` error, which the
                                                               new slot takes (section 4.4)
   ``slot_start_repeat``                           Small       Early slot start repeating the
                                                               accepted number, cut slot and drop
   ``abort_backpressure``                          Both        ABORT_ALL 200 cycles after a slot
                                                               start while held LLRs cross it, at
                                                               16 and 3,000 cycles as well (small)
   ``abort_backpressure_early``                    Small       As ``abort_backpressure`` at 16
                                                               cycles, with one-pass jobs in slot 81
   ``abort_tag_backpressure``                      Small       Abort by tag of the held job at the
                                                               same point
   ``flush_symbol_edge``                           Small       Flush 6,542 to 6,558 cycles after a
                                                               slot start, around the end of symbol
                                                               0, the slot's stream going on after
                                                               the flush
   ``two_pass_neumann``                            Small       Two-pass jobs in both inversion
                                                               modes, with the invariant check
   ``dl_fail_window``                              Small       Downlink channel read error, slot
                                                               start offered 0, 1,000, 3,000 and
                                                               20,000 cycles after it
   ``dl_flush_weights``,                           Small       Flush during weight computation and
   ``dl_flush_precoding``                                      during precoding, access in the first
                                                               cycle after it
   ``dl_flush_open_next``,                         Both        Flush 0, 200 and 4,000 cycles after
   ``dl_flush_open_next_three``                                the first channel read of an open
                                                               downlink slot, then newer slots
                                                               (sections 11.3 and 13.2)
   ``sched_abort_repost``                          Both        Descriptor of a slot whose lone job
                                                               was aborted, taken 45 cycles before
                                                               the slot start (sections 4.2 and
                                                               13.1)
   ``sched_entries_full``                          Both        Slots cut every 640 cycles, the job
                                                               of each next slot taken well before
                                                               its start (sections 4.2 and 13.1)
   ``sched_lone_ahead_cut``,                       Both        Lone jobs without ``last_in_slot``
   ``sched_lone_ahead_whole``                                  posted for slots 80, 71 and 72, cut
                                                               and whole (section 4.2)
   ``sched_mask_zero_two``,                        Both        Jobs of two and four passes with
   ``sched_mask_zero_four``                                    ``symbol_mask`` 0 (section 9.5)
   ``sched_missing_at_start``                      Both        ``SLOT_MISSING`` of an older job at
                                                               the start of a newer slot, before
                                                               any block of that slot (section 4.2)
   ``sched_abort_tag_reuse``                       Both        Abort of a four-pass job after its
                                                               slot, its tag posted again at its
                                                               record, at five abort points within
                                                               3,000 cycles of the next slot start
   ``abort_queued_paused``,                        Both        Abort of the lone one-pass or
   ``abort_queued_paused_late``,                               two-pass job of slot 61 at 500 to
   ``abort_queued_paused_two_pass``,                           1,000 or 2,500 to 3,000 cycles into a
   ``abort_queued_paused_two_pass_late``                       40,000-cycle pause of slot 60
                                                               (sections 4.2, 5.3 and 13.1)
   ==============================================  ==========  ====================================

The small-build feedback cases ``two_pass_ofdm_64qam``, ``three_pass`` and ``pass_mix`` are in
the default group, and the other feedback cases that pass are in the group ``full``. A case that
does not pass, or has not been run on the present RTL, is listed with ``known`` set to the cause
found and is in the group ``full``, as are the large-build twins. The README gives the state of
each case.

The ``abort_queued_paused`` cases send slot 60 at one beat per cycle and hold its stream after
7,000 to 61,000 of its 91,728 beats (14,000 to 122,000 of 183,456 in the large cases
``abort_queued_paused_large`` and ``abort_queued_paused_two_pass_large``), and the job of slot 61
is aborted during the hold. The Interface Specification gives no time limit for the record of an
aborted queued job, so the ``paused`` step allows 10,000 cycles from the abort, which is far above
the erasure and record terms of the flush bound (section 13.2) for these jobs and well inside the
pause of 40,000 cycles. The rest of slot 60 then follows and is compared with the model as usual.

6.5 Tests not yet built
-----------------------

The tests below need features that neither the case test nor the bit-true model has yet.

.. table:: Top-level tests not yet built

   ==============================  ==============================================================  ==================
   Test                            Stimulus and check                                              Covers
   ==============================  ==============================================================  ==================
   Reset in uplink traffic         Reset in the middle of a slot with jobs, a beat in the first    Reset requirement
                                   cycle after it, rings set up again
   Downlink reset                  Reset in the middle of a downlink slot, a slot start in the     R7
                                   first cycle after it
   Spill flush                     Flush in the middle of a spill write                            R8
   Spill order                     Short two-pass job whose descriptor follows its data, memory    R11
                                   with long write latency
   Slot gap at full job count      A gap of three slots of 32 jobs each, 96 queued jobs            R16
   ==============================  ==============================================================  ==================

6.6 Coverage of the control rules
---------------------------------

The rules of sections 4, 9, 12, 13 and 14 of the Interface Specification are listed below with
the top-level test that checks each one. A test name without ``_small`` stands for that test on
the small build. A rule is covered only where the test's expected values or checks would fail if
the engine broke it, and "not covered" means that no top-level test does so, even where a unit
test of zm_sched does.

.. table:: Control rules and their top-level tests

   =======  ==========================================================  ========================================
   Section  Rule                                                        Top-level test
   =======  ==========================================================  ========================================
   4.1      Symbol, group and subcarrier order, lane layout             Every case test, e.g. ``top_ofdm_qpsk``
   4.1      Exponent taken from the first beat of each PRB, the other   Not covered, the generator repeats the
            11 ignored, reserved ``tuser`` bits ignored                 exponent and leaves the bits zero
   4.2      A slot start binds the queued jobs of its number            Every case test
   4.2      An accepted slot retires queued jobs of older slots as      ``top_job_no_slot``
            ``SLOT_MISSING`` with erasures
   4.2      A slot is accepted while older skipped slots hold both      ``top_skipped_slots`` (known failure)
            buffers, and retires them
   4.2      No job is taken for a slot that has started                 ``top_late_descriptor``,
                                                                        ``top_slot_done``
   4.2      Drop of a slot start with no queued job, counted, with      ``top_slot_no_job``,
            ``SlotDrop``                                                ``top_slot_drop``
   4.2      Drop of a repeated slot number                              ``top_duplicate_slot``
   4.2      Drop for want of a buffer, its jobs ``SLOT_MISSING``        ``top_buffers_taken``
   4.2      A dropped slot start that does not follow its predecessor   ``top_corrupt_slot_number``,
            changes nothing else                                        ``top_stream_gap``
   4.2      A dropped slot start that follows its predecessor by one    ``top_stream_gap``, ``top_idle_slots``
            and is newer advances the newest number and retires older   (known failures)
            queued jobs
   4.2      The first slot start after reset has no predecessor         Not covered
   4.2      Queue full at four queued slots, a descriptor of a later    ``top_stream_gap`` (known failure)
            slot waits in the ring and is taken once the queue frees
   4.2      Queue full at 96 jobs                                       Not covered
   4.2      Buffers handed to queued slots in descriptor order          ``top_buffers_taken``
   4.2      A slot whose queued jobs have all been aborted completes    ``top_abort_empties_slot``,
            them without waiting, and its slot start is dropped         ``top_abort_queued_paused``
   4.2      A descriptor of such a slot posted before its slot start    Not covered
            is accepted
   4.3      ``s_axis_ul_tready`` low while the next region is held      Not covered as a check,
                                                                        ``top_full_load`` counts the stalls
   4.4      ``tlast`` on a wrong beat marks the slot corrupt, jobs      ``top_framing_error``
            ``INPUT_ERROR`` with erasures, the next slot runs
   4.4      A slot start inside a slot ends the slot as a framing       ``top_slot_start_inside``,
            error, blocks of earlier symbols may finish, the rest are   ``top_slot_start_inside_boundary``
            erasures with ``error``, and the start begins a new slot
            that runs
   4.4      Missing ``tlast``, a ``tlast`` error on the beat of a slot  Not covered
            start, beats before any slot start, ``InputErr``
   9.1      Ring entry layout, 64-byte descriptors, 192-byte records    Every case test
   9.2      Every uplink descriptor field of a single-pass job          The OFDM, DFT-spread, ``symbol_mask``
                                                                        and ``mixed`` case tests
   9.2      ``passes`` above 1, ``inv_mode``, ``neumann_factors``       Not covered by a control test
   9.2      Empty-slot descriptor: slot accepted without drop, ``OK``   ``top_empty_slot``
   9.3      Each check from ``REJ_TYPE`` to ``REJ_JOB_COUNT``, one      ``top_rejects``, ``top_reject_mod``,
            record and no LLR per rejected descriptor                   ``top_duplicate_descriptor``,
                                                                        ``top_overlap``, ``top_cpl_ring_wrap``
   9.3      ``REJ_SLOT_DONE`` for an equal or older number              ``top_slot_done``,
                                                                        ``top_late_descriptor``,
                                                                        ``top_idle_slots``
   9.3      The order of the checks when a descriptor fails several     Not covered
   9.3      A descriptor that meets the decision on its slot start      Not covered
            waits for it
   9.3      A tag is free again once its record is written              Not covered
   9.3      At most 98 descriptors taken, all of them abortable         Not covered
   9.4      Downlink job descriptor                                     Not covered
   9.5      One record for every taken descriptor                       Every case test
   9.5      A pending rejection record is written ahead of pending      ``top_record_order`` (known failure)
            job records
   9.5      Status codes ``OK``, ``ABORTED``, ``SLOT_MISSING``,         ``top_ofdm_qpsk``, ``top_abort``,
            ``INPUT_ERROR``, ``AXI_ERROR``                              ``top_job_no_slot``,
                                                                        ``top_framing_error``,
                                                                        ``top_table_error``
   9.5      Counts, ``passes_done``, ``kappa``, ``gamma``,              Every case test with an ``OK`` job
            ``sinr_log2`` of an ``OK`` record
   9.5      ``delta`` and ``fallback_count``                            Not covered
   9.6      Channel and noise table layout, ``chan_exp``, noise         Every case test
            mantissa and exponent
   9.7      Gram spill region                                           Not covered
   10.7     Job ring wrap past the ring end                             ``top_ul_ring_wrap``
   10.7     Completion ring wrap, a record across a 4 KB boundary,      ``top_cpl_ring_wrap``,
            writes held while the ring is full                          ``top_record_order``
   12       Descriptor read error halts the ring with ``UlRingErr``,    ``top_descriptor_error``
            ``ERR_DETAIL`` and ``irq``, and the descriptor is read
            again after the resume
   12       Downlink descriptor read error                              Not covered
   12       Completion write error halts the ring and loses no record   ``top_completion_error``
   12       Channel table read error, job ``AXI_ERROR`` with erasures   ``top_table_error``
   12       Noise table read error, job ``AXI_ERROR``, ``ERR_DETAIL``   ``top_noise_error``
            source 3
   12       Spill transfer error                                        Not covered
   12       Singular pivots and residuals above the bound counted in    ``top_identical_users`` (3 and 3,
            the record                                                  compared with the model)
   13.1     Abort by tag of a running job, blocks in flight finish,     ``top_abort``
            the rest are erasures, ``ABORTED``
   13.1     Abort by tag of a queued job                                ``top_abort_queued``,
                                                                        ``top_abort_empties_slot``,
                                                                        ``top_abort_queued_feedback``
   13.1     ``ABORT_ALL``, abort of descriptors in validation, of an    Not covered
            ended job, of a tag with no job
   13.2     Flush in traffic, queued jobs flushed, records written,     ``top_flush``
            ``FlushDone``, stream input dropped
   13.2     Flush of the idle engine keeps the registers                ``top_registers``
   13.3     Reset                                                       ``top_reset``, ``top_apb_reset``,
                                                                        ``top_reset_stream``
   13.3     Reset during a feedback pass loses the job, then a job of   ``top_reset_feedback``,
            the same tag and slot number runs                           ``top_reset_overlap``
   14       Inverter and Gram priorities, downlink share                Not covered
   14       Order within a job across the two demapper lanes            ``top_multi_job``, ``top_mixed``
   14       Uplink and downlink records in end order                    Not covered
   14       ``CTRL`` writes during a flush                              Not covered
   14       ``TAIL`` written while the ring is fetched                  Not covered as a timed case
   14       W1C write and event on one bit in one cycle                 Not covered
   14       Two aborts of one job, abort in the cycle of completion,    Not covered
            abort between a slot start and its binding
   14       Every job of a slot aborted before its slot start           ``top_abort_empties_slot``
   14       Framing error while blocks of the slot are in flight        ``top_slot_start_inside``,
                                                                        ``top_slot_start_inside_boundary``
                                                                        accept either outcome for the
                                                                        blocks before the error
   =======  ==========================================================  ========================================

7. Measurements
===============

The targets are measured by runs outside the per-landing CI. Their state is listed below, and
sections 7.1 to 7.3 give the figures of the runs that exist.

.. table:: Target measurements

   ======================  ============================================================  ==========================
   Target                  Method                                                        State
   ======================  ============================================================  ==========================
   Throughput and latency  8 back-to-back target slots with a concurrent downlink slot   Paced runs of both builds
                           on the large build, cycles per slot and last-LLR latency,     on earlier RTL missed the
                           and a capacity run at the full input rate                     input stall. On the
                                                                                         current RTL both large
                                                                                         runs were stopped before
                                                                                         their end (section 7.1)
   SINR accuracy           100 channels at 20 dB and 30 dB, per-layer SINR of the RTL    Model side built
                           against ``measure_sinr.py``, mean within 0.3 dB, worst        (section 2.4), bit-true
                           layer within 1 dB                                             model measured (sections
                                                                                         4.6 and 7.2), RTL side
                                                                                         not built (R4)
   Iteration gain          Small build, 2-bit inputs, QPSK, BER per pass against the     Model side built
                           model at BER 1e-2 and 1e-3, within 0.5 dB Eb/N0, pass 2       (section 2.5), bit-true
                           below pass 1                                                  model measured (section
                                                                                         4.7), RTL side not built
   Precoder sum rate       Exact mode within 1% of ideal ZF, Neumann fraction against    Double precision and
                           antennas per layer                                            bit-true model measured
                                                                                         (section 7.3), RTL side
                                                                                         not built
   ======================  ============================================================  ==========================

7.1 Throughput and latency
--------------------------

``make measure-throughput`` runs the long tests ``top_throughput_large`` and
``top_capacity_large`` on the large build and prints their figures. ``top_throughput_small`` and
``top_capacity_small`` run the same protocols on the small build. The case
comes from ``gen_full_load.py`` and the definition ``dv/tests/cases/top/throughput.json``, whose
``slot_jobs`` are repeated in 8 slots with the slot number set to the slot index and the tags
stepped by the number of jobs. A slot holds two DFT-spread jobs of 270 and 3 PRBs, so all 3,276
subcarriers, with every layer at 256QAM, granule 4, exact inversion and two passes. Every slot
also has one downlink job of every layer over 273 PRBs in exact mode with alpha 0.5, tags 128 and
up.

The testbench (``+test=measure`` with ``pace_slot_cycles`` in the case) sends the slots at the
air-interface pace of 245,760 cycles per slot. The symbol periods are listed below.

.. table:: Symbol pace of the throughput run

   ===========================  ===============  ===============
   Quantity                     Large build      Small build
   ===========================  ===============  ===============
   Period of symbol 0           17,792 cycles    17,792 cycles
   Period of symbols 1 to 13    17,536 cycles    17,536 cycles
   Antenna beats per symbol     13,104           6,552
   Downlink beats per symbol    3,276            3,276
   Cycles per downlink beat     4                2
   ===========================  ===============  ===============

The antenna beats of a symbol are offered one per cycle from the start of its period, with
samples and exponents drawn at random. The downlink symbol beats, also random, are offered one
every ``NUM_ANT``/16 cycles from the start of the same period, which is the rate at which their
antenna beats leave. ``m_axis_llr_tready`` and ``m_axis_dliq_tready`` stay high. The descriptors
of slot 0, uplink and downlink, are posted before the run, and those of slot n+1 at the start of
slot n. The pace starts in the cycle in which the first downlink beat of slot 0 is taken, since
that beat waits for the weights of slot 0. The uplink channel and noise tables and the downlink
channel table are in memory from the start and are shared by every slot.

The test checks the framing of every LLR block and every completion record as the full-rate runs
below do, and the framing of every ``m_axis_dliq`` beat (slot number, slot start and ``tlast``
at the end of each symbol). It passes when the four terms below hold over the 8 slots.

.. table:: Terms of the throughput run

   ==================  ======================================================================
   Term                Condition
   ==================  ======================================================================
   Input stall         No cycle has ``s_axis_ul_tvalid`` high and ``s_axis_ul_tready`` low
   Last-LLR latency    The last LLR of every slot leaves within 491,520 cycles of the slot's
                       last input beat
   Mean output period  The last LLR of slot 7 less that of slot 0, divided by 7, is at most
                       245,760 cycles
   Downlink margin     The antenna beats of every downlink slot are all out before the next
                       slot period starts
   ==================  ======================================================================

At this pace the output period of a slot is the input period of 245,760 cycles plus the change
in latency from the slot before, so a single period above 245,760 cycles says nothing about
capacity. The per-slot periods and latencies are reported and not checked one by one, and the
processing time per slot is measured by the capacity run below. The testbench checks the input
stall, the latency and the downlink, and ``check_throughput.py --terms paced`` reads the slot and
downlink tables of the log and checks all four terms. A missing figure or a table line it cannot
parse fails the run. The model self-test ``test_check_throughput.py`` runs the checker on written
logs, one meeting every term and one breaking each term in turn. The figures are defined below.

.. table:: Figures of the throughput run

   ==================  ======================================================================
   Figure              Definition
   ==================  ======================================================================
   Input stall         Cycles with ``s_axis_ul_tvalid`` high and ``tready`` low, counted
                       against the slot of the beat on offer
   Output period       Cycles between the last LLR beats of two consecutive slots
   Last-LLR latency    Cycles from the slot's last accepted input beat to the ``tlast`` beat of
                       its last LLR block
   Downlink stall      Cycles with ``s_axis_dl_tvalid`` high and ``tready`` low
   Downlink lag        Cycles by which the slot's last downlink beat was taken after its place
                       in the pace
   ``dliq`` gaps       Cycles inside an antenna symbol on ``m_axis_dliq`` without a valid beat
   Downlink margin     Cycles from the slot's last ``m_axis_dliq`` beat to the start of the
                       next slot period
   ==================  ======================================================================

The Interface Specification does not require ``m_axis_dliq`` to be continuous within a symbol,
so its gaps and the downlink stall are reported and not checked.

The runs of both builds described next were judged on per-slot output periods, before the mean
output period replaced them.

The small build (``top_throughput_small``, seed 151) gave the uplink figures below. It was run
with ``python3 dv/scripts/run_tests.py --group long -j 2 -k '^top_throughput_small$'`` and took
2,564 seconds of wall time for 2,143,024 cycles. The pace started at cycle 40,501.

.. table:: Throughput figures, small build, 8 slots at the air-interface pace

   ====  =========  ======  =========  =========  =======  ========  ============
   Slot  Start      Input   Last beat  Last LLR   Output   Latency   Blocks
                    stall                         period
   ====  =========  ======  =========  =========  =======  ========  ============
   0     40,502     4       275,277    447,629    \-       172,352   224 of 224
   1     286,262    4       521,037    693,263    245,634  172,226   224 of 224
   2     532,022    4       766,797    938,251    244,988  171,454   224 of 224
   3     777,782    4       1,012,557  1,183,092  244,841  170,535   224 of 224
   4     1,023,542  4       1,258,317  1,429,184  246,092  170,867   224 of 224
   5     1,269,302  4       1,504,077  1,675,211  246,027  171,134   224 of 224
   6     1,515,062  4       1,749,837  1,913,954  238,743  164,117   224 of 224
   7     1,760,822  4       1,995,597  2,138,894  224,940  143,297   224 of 224
   ====  =========  ======  =========  =========  =======  ========  ============

Every job completed with status ``OK``, no slot was dropped and ``CNT_IN_STALL`` read 32, equal to
the port count. The test failed on two targets. The input stalled for 4 cycles at every slot
start, which was the slot binding of zm_ingest, whose framer refuses beats in its QUERY, ANSWER and
FIRST states (zm_ingest specification, section 4.3). The stall followed the slot-start beat and delays
the rest of symbol 0 by 4 cycles, which the end of the symbol period absorbed. The output periods of slots 4
and 5 are 246,092 and 246,027 cycles, 332 and 267 cycles above the slot period. At this pace the
output period averages the input period, so it varies with the latency by a few hundred cycles.
The latency does not grow from slot to slot and stays below 172,400 cycles, and the last LLRs of
slots 0 and 6 are 1,466,325 cycles apart, 244,388 cycles per slot. The second pass of slot 6 runs
in the last slot period, in which zm_dlw computes no weights of a following slot on the shared
zm_gram and zm_inv, and slot 7 in addition has no later first pass beside it, which fits their
shorter latencies.

The run was repeated on the RTL of commit d14113f, which places an input FIFO of 8 beats ahead
of the zm_ingest framer (zm_ingest specification, section 4.1), so the port no longer waits for
the slot binding. ``CNT_IN_STALL`` then read 0 and the port showed no stall cycle in the 8 slots.
The output periods of slots 1 to 6 were 246,075, 244,696, 245,844, 245,676, 245,760 and 240,029
cycles, those of slots 1 and 3 above the slot period, and the latency stayed between 143,298 and
170,913 cycles. The test still fails, on the output period alone. The large build has not been
run with the FIFO.

The downlink of the first run gave the figures below.

.. table:: Downlink figures, small build

   ======  ===============  ===  =====  ======  ================
   Slot    Downlink stall   Lag  Gaps   Margin  ``dliq`` beats
   ======  ===============  ===  =====  ======  ================
   0       45,863           2    3      10,974  91,728 of 91,728
   1 to 7  45,867 each      2    0      10,974  91,728 of 91,728
   ======  ===============  ===  =====  ======  ================

Each downlink beat waited one cycle before it was taken, 45,867 stall cycles for 45,864 beats,
which fits a zm_prec that takes a symbol beat in every second cycle out of phase with the paced
offers. The lag stays at 2 cycles, so the downlink keeps the pace, and every slot's antenna beats
were out 10,974 cycles before the next slot period. ``m_axis_dliq`` had 3 gap cycles in slot 0 and none after, and was never held.

The large build (``top_throughput_large``, seed 150) gave the uplink figures below. It was run
with ``python3 dv/scripts/run_tests.py --group long -j 1 -k '^top_throughput_large$'``, the test
that ``make measure-throughput`` runs, and took 2,892 seconds of wall time for 2,376,543 cycles.
The pace started at cycle 150,259, since the weights of the first downlink slot took longer in
this build.

.. table:: Throughput figures, large build, 8 slots at the air-interface pace

   ====  =========  ======  =========  =========  =======  ========  ============
   Slot  Start      Input   Last beat  Last LLR   Output   Latency   Blocks
                    stall                         period
   ====  =========  ======  =========  =========  =======  ========  ============
   0     150,260    4       391,587    662,987    \-       271,400   448 of 448
   1     396,020    4       637,347    908,497    245,510  271,150   448 of 448
   2     641,780    4       883,107    1,154,238  245,741  271,131   448 of 448
   3     887,540    4       1,128,867  1,400,103  245,865  271,236   448 of 448
   4     1,133,300  4       1,374,627  1,645,983  245,880  271,356   448 of 448
   5     1,379,060  4       1,620,387  1,891,532  245,549  271,145   448 of 448
   6     1,624,820  4       1,866,147  2,128,549  237,017  262,402   448 of 448
   7     1,870,580  4       2,111,907  2,372,312  243,763  260,405   448 of 448
   ====  =========  ======  =========  =========  =======  ========  ============

Every job completed with status ``OK``, no slot was dropped and ``CNT_IN_STALL`` read 32, equal to
the port count. The large build misses the same two targets. The input stalls for 4 cycles at
every slot start, and the output periods of slots 3 and 4 are 245,865 and 245,880 cycles, 105 and
120 cycles above the slot period. The latency stays between 260,405 and 271,400 cycles, below the
limit of 491,520, and does not grow. The last LLRs of slots 0 and 6 are 1,465,562 cycles apart,
244,260 cycles per slot.

The downlink of the large run gave the figures below.

.. table:: Downlink figures, large build

   ======  ===============  ===  =====  ======  ==================
   Slot    Downlink stall   Lag  Gaps   Margin  ``dliq`` beats
   ======  ===============  ===  =====  ======  ==================
   0       137,589          4    5      4,421   183,456 of 183,456
   1 to 7  137,595 each     4    0      4,421   183,456 of 183,456
   ======  ===============  ===  =====  ======  ==================

Each downlink beat waited 3 cycles before it was taken, and the lag stays at 4 cycles, so the
downlink keeps the pace here too. The margin of 4,421 cycles is the gap of 4,432 cycles after the
last symbol of a slot less 11 cycles from the last symbol beat to the last antenna beat.
``m_axis_dliq`` had 5 gap cycles in slot 0 and none after, and was never held.

``top_throughput_large`` ran to its end under the four terms on the RTL of commit 0479560, which
has the input FIFO of zm_ingest and the output queues per direction of zm_gram and zm_inv, with
``python3 dv/scripts/run_tests.py --group long -j 2 -k '^top_(throughput|capacity)_large$'``
(``make measure-throughput``), and passed. That commit differs from the RTL of this version only in
a generate guard of zm_dma_rd_mgr that selects the same logic at full size. Its slot table is given below.

.. table:: Paced run, large build, RTL of commit 0479560

   ====  ============  ===========  =============  =======
   Slot  Input stall   Last LLR     Output period  Latency
   ====  ============  ===========  =============  =======
   0     0             663,691      \-             272,105
   1     0             909,684      245,993        272,338
   2     0             1,155,234    245,550        272,128
   3     0             1,401,414    246,180        272,548
   4     0             1,647,238    245,824        272,612
   5     0             1,893,142    245,904        272,756
   6     0             2,129,021    235,879        262,875
   7     0             2,372,348    243,327        260,442
   ====  ============  ===========  =============  =======

No cycle had ``s_axis_ul_tvalid`` high and ``s_axis_ul_tready`` low, the longest last-LLR latency
was 272,756 cycles against the limit of 491,520, and the last LLRs of slots 0 and 7 are 1,708,657
cycles apart, 244,093.9 cycles per slot against the target of 245,760. Every downlink slot's last
antenna beat left 4,420 cycles before the next slot period, with each symbol beat taken 4 cycles
after its place in the pace. The latency is flat over slots 0 to 5 and shorter for the last two
slots, whose feedback passes have no first pass of a next slot beside them. The small-build twins ran on the
RTL of commit ccca2e2 (``run_tests.py --group long -j 2 -k '^top_(throughput|capacity)_small$'``)
and passed as well: ``top_throughput_small`` with no input stall cycle, latencies of 143,325 to
173,636 cycles, a mean output period of 241,891.4 cycles and a downlink margin of 10,973 cycles
in every slot, and ``top_capacity_small`` with a steady output period of 144,192.6 cycles.

The capacity run ``top_capacity_large``, which ``make measure-throughput`` runs as well, measures
the processing time per slot. It uses the definition ``dv/tests/cases/top/capacity.json``, the
slot jobs and the downlink job of the throughput run in 6 slots (seed 160). The testbench sends
the antenna beats of all slots back to back at one beat per cycle, and the engine may hold
``s_axis_ul_tready`` low while both slot buffers are taken. Every descriptor is posted before the
first beat, and the first beat waits until the engine has taken the descriptors of the first four
slots, which fill its four slot entries (zm_sched specification, section 3.2). Those of later
slots are taken as entries retire. The downlink symbol beats of slot n are queued once uplink slot n has started and the
engine has taken the downlink descriptor of slot n, and are offered in every cycle, so the
downlink load stays one slot per uplink slot and never runs ahead. The steady output period is
the last LLR of slot 5 less that of slot 0, divided by 5, which is the mean output period over
the slots after the first and the engine's processing time per two-pass slot. The run passes
when it is at most 245,760 cycles (``check_throughput.py --terms capacity``), every LLR block and
completion record arrives with its framing, and every downlink slot sends all its antenna
beats. Input periods, input stall and latencies are reported and not checked, because the input
waits for a free slot buffer by design in this run. ``top_capacity_small`` runs the same case on
the small build (seed 161).

The capacity run ran to its end in the same ``make measure-throughput`` on the RTL of commit
0479560 and passed. Its slot table is given below.

.. table:: Capacity run, large build, RTL of commit 0479560

   ====  ============  ===========  ===========  =============  =======
   Slot  Input period  Input stall  Last LLR     Output period  Latency
   ====  ============  ===========  ===========  =============  =======
   0     183,456       0            593,550      \-             409,923
   1     183,458       2            809,117      215,567        442,032
   2     219,505       36,049       1,018,565    209,448        431,975
   3     215,567       32,111       1,228,262    209,697        426,105
   4     209,424       25,968       1,426,857    198,595        415,276
   5     \-            26,240       1,624,396    197,539        403,119
   ====  ============  ===========  ===========  =============  =======

The steady output period, the last LLR of slot 5 less that of slot 0 over 5, is 206,169.2 cycles
against the target of 245,760. The last slot has no first pass of a next slot beside its feedback
pass, and without it the mean from slot 0 to slot 4 is 208,326.8 cycles. The input waited 120,370
cycles in all for a free slot buffer, as the run allows, and every downlink slot sent its 183,456
antenna beats.

The full-rate runs ``top_full_load_large`` and ``top_full_load_small`` (group ``long``) remain.
They use the definition ``dv/tests/cases/top/full_load.json``, the same slot with one pass and no
downlink. ``top_full_load_ofdm_small`` (group ``long``) runs three slots of the definition
``full_load_ofdm.json``, one single-pass OFDM job of every layer on 273 PRBs with 256QAM in
granules of 12. The channel and noise tables are in memory from the start and are shared by
every slot, and every descriptor is in the queue before the first beat, so the tables and
descriptors of each slot are ready more than one slot period ahead. The testbench draws
the antenna samples and exponents at random (``ul_slots.txt``), sends the slots back to back
without gaps and holds ``m_axis_llr_tready`` high.

The test (``+test=measure``) checks the framing of every LLR block against ``expect_frame.txt``,
which has one line per block with slot, tag, symbol, layer, pass, erasure, error and length. Every
block must arrive exactly once, in the order of section 5.2 of the Interface Specification, N x Qm
bytes long, with ``tkeep`` all ones before ``tlast``. Every job must complete with status ``OK``,
``CNT_UL_JOBS`` must count them, no slot may be dropped, and ``CNT_IN_STALL`` must equal the stall
cycles seen at the port. The LLR values are not compared, because the bit-true model of full slots
is too slow for this run. The figures are defined below.

.. table:: Throughput figures

   ================  ========================================================================
   Figure            Definition
   ================  ========================================================================
   Input period      Cycles from one accepted slot start on ``s_axis_ul`` to the next
   Input stall       Cycles with ``s_axis_ul_tvalid`` high and ``tready`` low, counted against
                     the slot of the beat on offer
   Output period     Cycles between the last LLR beats of two consecutive slots
   Last-LLR latency  Cycles from the slot's last accepted input beat to the ``tlast`` beat of
                     its last LLR block
   ================  ========================================================================

The test fails when an input or output period is above 245,760 cycles or a last-LLR latency is
above 491,520 cycles (``check_throughput.py`` reads the periods and latencies from the log). The
output period is checked because the two slot buffers absorb a processing rate below the input
rate for about two slots, so a short run shows it there first and as input stall only later.

The full-rate run of the large build used 3 back-to-back slots (seed 140) and took 36 minutes of
wall time. Its figures are those of one pass of the uplink alone, and are given below.

.. table:: Full-load figures, large build, 3 slots

   ====  =========  =======  ======  =======  =========  =========  ========  ============
   Slot  Start      Input    Input   Output   Last beat  Last LLR   Latency   Blocks
                    period   stall   period
   ====  =========  =======  ======  =======  =========  =========  ========  ============
   0     169        183,460  4       \-       183,628    365,293    181,665   448 of 448
   1     183,629    183,460  4       229,320  367,088    594,613    227,525   448 of 448
   2     367,089    \-       4       229,320  550,548    823,933    273,385   448 of 448
   ====  =========  =======  ======  =======  =========  =========  ========  ============

Every period and latency is within its limit, so the test passes. The input took every slot at
one beat per cycle with 4 stall cycles, and ``CNT_IN_STALL`` read 12, equal to the port count.
The LLRs of consecutive slots left 229,320 cycles apart, which is 5 cycles per RE, while the input
brings a slot every 183,460 cycles. The last-LLR latency therefore grows by 45,860 cycles per slot,
and over 8 slots sent at this rate it would pass the 491,520-cycle limit. At the 245,760-cycle
slot period the first pass keeps up. These large-build figures were measured before the
change to zm_mf described below, and the large build has not been measured since.

Before that change, the same test on the small build (``top_full_load_small``, 2 slots, seed
141, run by ``make test-long``) gave the figures below.

.. table:: Full-load figures, small build, 2 slots, before the change to zm_mf

   ====  =========  =======  ======  =======  =========  =========  ========  ============
   Slot  Start      Input    Input   Output   Last beat  Last LLR   Latency   Blocks
                    period   stall   period
   ====  =========  =======  ======  =======  =========  =========  ========  ============
   0     169        91,732   4       \-       91,900     162,040    70,140    224 of 224
   1     91,901     \-       4       114,660  183,632    276,700    93,068    224 of 224
   ====  =========  =======  ======  =======  =========  =========  ========  ============

Both builds were measured after the weight queue between the corner turn and DFT #0 was deepened
from 8 to 32 blocks (zm_dfe specification). With 8 blocks the large build left a slot every
294,182 cycles and the small build every 183,484.

The fifth cycle per RE was in zm_mf. A channel store word waits in its data queue until the
sample beats of its group have come back from the slot store, whose read latency at the top level
is 4 cycles, so each credit of the channel queue returned 10 cycles after its read was issued.
With 8 credits the array took 8 channel words in every 10 cycles, which is 5 cycles per RE in
the large build and 2.5 in the small one. The zm_mf unit tests modelled a store latency of 2
cycles, at which 8 credits are just enough, so ``mf_perf_large`` showed 3.98 cycles per RE. The
rate tests ``mf_rate_g4_small`` and ``mf_rate_g12_small`` run zm_mf with the store latencies of
the top level on one slot's PRBs, and measured 2.50 cycles per RE with 8 credits. The channel
queue now has 16 credits (zm_mf specification, section 5), and the rate tests of both builds and
both granules measure the input rate of the build (zm_mf specification, section 7.3). The
slot-store write-back of mf does not share a port with the antenna-beat reads, as every field of a
slot-store row is a bank of its own (zm_ingest specification, section 3.1).

After the change, the same small-build test (``top_full_load_small``, 2 slots, seed 141) gave the
figures below. It was run with ``python3 dv/scripts/run_tests.py --long -k
'^top_full_load_small$'`` and passed.

.. table:: Full-load figures, small build, 2 slots, after the change to zm_mf

   ====  =========  =======  ======  =======  =========  =========  ========  ============
   Slot  Start      Input    Input   Output   Last beat  Last LLR   Latency   Blocks
                    period   stall   period
   ====  =========  =======  ======  =======  =========  =========  ========  ============
   0     169        91,732   4       \-       91,900     144,398    52,498    224 of 224
   1     91,901     \-       4       97,440   183,632    241,838    58,206    224 of 224
   ====  =========  =======  ======  =======  =========  =========  ========  ============

The output period fell from 114,660 to 97,440 cycles and the last-LLR latency of slot 0 from
70,140 to 52,498 cycles, and ``CNT_IN_STALL`` read 8, equal to the port count. The remaining
5,708 cycles per slot were demap lane 0 refusing the output of DFT #0 in 11,424 cycles, 408 in
each of the 28 job symbols of the two slots. A lane then admitted a final-pass block only while
405 words of its 810-word block store were free, so the second layer block of the 3-PRB job
waited for the last layer block of the 270-PRB job to leave on ``m_axis_llr``. A lane now admits a
block when its own words fit, frees each word as it is read and holds 32 block descriptors
(zm_demap specification, section 5). With that change ``top_full_load_small`` gave an output
period of 91,756 cycles and last-LLR latencies of 47,180 and 47,204 cycles, and lane 0 refused
DFT #0 in no cycle.

DFT #0 carries 91,728 beats in each slot of 91,732 cycles, so it has 4 spare cycles per slot, and
a loss of 28 cycles per slot anywhere on its path gives the remaining growth of 24 cycles. A
suspected cause was the wait of a zm_dft slot stage before a block whose radix is smaller than
that of the block before it, because blocks of 3,240 and 36 points alternate 28 times per slot.
The unit test ``dft_alternate`` streams such blocks at one beat per cycle. With the wait it
measured an output rate of 3.991 samples per cycle against 4.000 at the input. The wait is now
removed (zm_dft specification, section 5), and the test measures 4.000 at both ends. The same
small-build test then gave the figures below. It was run with ``python3 dv/scripts/run_tests.py
--all -j 2 -k '^top_full_load_small$'``, the test that ``make test-long`` runs, and
passed.

.. table:: Full-load figures, small build, 2 slots, after the change to zm_dft

   ====  =========  =======  ======  =======  =========  =========  ========  ============
   Slot  Start      Input    Input   Output   Last beat  Last LLR   Latency   Blocks
                    period   stall   period
   ====  =========  =======  ======  =======  =========  =========  ========  ============
   0     169        91,732   4       \-       91,900     139,091    47,191    224 of 224
   1     91,901     \-       4       91,756   183,632    230,847    47,215    224 of 224
   ====  =========  =======  ======  =======  =========  =========  ========  ============

The output period is unchanged at 91,756 cycles and both latencies are 11 cycles longer, which is
the added latency of a 3,240-point block in zm_dft. Every stage counter of the run equals that of
the run before the change, except 11 more cycles without output at DFT #0. The radix wait
therefore cost no cycle at the top level. ``CNT_IN_STALL`` read 8, equal to the port count.

A second run of the same case, with counters of idle cycles added to a copy of the testbench that
was not committed, counted the cycles in which a full-rate hand-over moved nothing during the
second input slot (cycles 91,901 to 183,632). The counts are given below.

.. table:: Idle cycles in the second input slot, small build

   ========================  ===========
   Hand-over                 Idle cycles
   ========================  ===========
   ``s_axis_ul``             4
   zm_mf slot-store reads    28
   DFT #0 input              28
   DFT #0 output             28
   ========================  ===========

The 28 cycles first appear at the slot-store reads of zm_mf. The reads stop for one cycle at the
start of each of the 28 job symbols of a slot, 6,480 and 72 beats apart, where the 270-PRB job and
the 3-PRB job take turns. zm_mf reads at exactly the input rate, so these cycles are never made
up, and less the 4 spare cycles of the input they give the growth of 24 cycles per slot. zm_mf_fetch
takes the next request only while no request is active, so one cycle would pass between the last
read of a job symbol and the first read of the next. A trial copy that accepted the next request
in the cycle of the last read gave the same output period of 91,756 cycles and last-LLR latencies
of 47,191 and 47,215 cycles in ``top_full_load_small``, so the idle cycle arises before the request
port of zm_mf, in the command pace of the zm_sched sequencer or the credits of a job symbol's
first group. The trial was not kept, and the cause has not been traced in a waveform. The large
build was not run after the change to zm_mf.

7.2 SINR accuracy
-----------------

``make measure-sinr`` runs the two commands of section 4.6 (OFDM and DFT-spread, 100 draws on the
large build at 20 dB and 30 dB, seed 1) and prints the per-layer first-pass SINR of the bit-true
model against the double-precision model. It fails when, at either SNR and for the reported or
the measured SINR, the mean of any layer differs by more than 0.3 dB or any layer of a single draw
by more than 1 dB. The run reproduced every figure of the table in section
4.6, so the bit-true model meets the accuracy target, and a second run on the model with the
feedback gap and the floating ``kappa`` field reproduced them again. The RTL was not simulated in this
measurement, and no top-level test runs these channels, so the SINR of the RTL itself is not
measured.

7.3 Precoder sum rate
---------------------

``make measure-precoder`` runs ``dv/model/measure_precoder.py`` (seed 1), which prints each table
with the source of its figures and exits with status 1 when an exact-mode row of either source is
below 0.99 of ideal ZF. Every draw is one PRB of an i.i.d. Rayleigh channel with equal layer
powers, and the sum rate is the sum over layers of log2(1 + SINR) with unit noise at every layer,
as in the precoding reference paper. The bit-true rows run the zm_dlw model on jobs of four PRBs,
with the zm_gram and zm_inv models for the Gram and the inverse of each PRB, and then the zm_prec
apply on 168 QPSK symbol vectors per PRB. The apply error, measured at the receivers, is counted
as interference. The double-precision rows use the exact inverse and the Neumann product form of
``zm_ideal.precoder``. The run of 400 double-precision draws per row, 200 bit-true draws per exact
row and 100 per Neumann cell took 9 minutes 44 seconds on two processes of the shared machine.

The exact-mode figures of the bit-true model are given below. "Weights" is the sum rate with the
delivered F alone, "applied" includes the apply error, and the ratio is applied over ZF.

.. table:: Exact-mode sum rate of the bit-true model against ideal ZF (bit/s/Hz, sum over layers)

   ======  ======  =======  ========  ========  ========  ======
   Build   SNR     alpha    Weights   Applied   ZF        Ratio
   ======  ======  =======  ========  ========  ========  ======
   Large   20 dB   0        131.758   131.756   131.759   1.0000
   Large   20 dB   K/SNR    131.784   131.782   131.759   1.0002
   Large   30 dB   0        184.824   184.810   184.841   0.9998
   Large   30 dB   K/SNR    184.827   184.812   184.841   0.9998
   Small   20 dB   0        65.844    65.844    65.845    1.0000
   Small   20 dB   K/SNR    65.858    65.858    65.845    1.0002
   Small   30 dB   0        92.384    92.380    92.385    0.9999
   Small   30 dB   K/SNR    92.385    92.381    92.385    1.0000
   ======  ======  =======  ========  ========  ========  ======

Every row is within 1% of ideal ZF, so the bit-true model meets the precoder target. The largest
loss is 0.02% at 30 dB in the large build, of which the apply takes about half. The
double-precision exact mode gives a ratio of 1.0000 at alpha = 0 and 1.0002 or 1.0000 at
alpha = K/SNR.

The Neumann-mode fraction in double precision at 30 dB and alpha = 0 is given below against
antennas per layer. Two layers are left out, because the single factor (I + E) D is then a scalar
multiple of the exact inverse, which the power normalization removes.

.. table:: Neumann-mode fraction of the exact sum rate, double precision

   ========  ======  =========  ======  ======  ======  ======
   Antennas  Layers  Antennas   P = 1   P = 2   P = 3   P = 4
                     per layer
   ========  ======  =========  ======  ======  ======  ======
   32        16      2          0.1220  0.0666  0.0163  0.0092
   32        8       4          0.3566  0.4936  0.6788  0.8239
   64        16      4          0.3097  0.3881  0.4620  0.5389
   32        4       8          0.6077  0.8889  0.9956  0.9995
   64        8       8          0.5068  0.7695  0.9749  0.9994
   64        4       16         0.7030  0.9686  0.9998  1.0000
   ========  ======  =========  ======  ======  ======  ======

The series converges only for several antennas per layer, and at 4 antennas per layer even four
factors lose 18% to 46% of the sum rate. The bit-true model replaces every Neumann result whose
residual is above ``RESID_BOUND`` by the exact inverse, so its fraction is that of the delivered
results. The table below gives it with the share of PRBs that fell back, for the shapes that a
build holds.

.. table:: Neumann-mode fraction of the exact sum rate, bit-true model, with the fallback share

   ========  ======  =========  =============  =============  =============  =============
   Antennas  Layers  Antennas   P = 1          P = 2          P = 3          P = 4
                     per layer
   ========  ======  =========  =============  =============  =============  =============
   32        8       4          1.0000 (1.00)  1.0000 (1.00)  1.0000 (1.00)  0.9993 (0.67)
   64        16      4          1.0000 (1.00)  1.0000 (1.00)  1.0000 (1.00)  0.9999 (0.99)
   32        4       8          1.0000 (1.00)  0.9995 (0.93)  0.9988 (0.10)  0.9998 (0.00)
   64        8       8          1.0000 (1.00)  1.0000 (1.00)  0.9979 (0.41)  0.9991 (0.01)
   64        4       16         1.0000 (1.00)  0.9983 (0.64)  0.9995 (0.00)  0.9996 (0.00)
   ========  ======  =========  =============  =============  =============  =============

With the reset value of ``RESID_BOUND`` (2^-8) the delivered sum rate stays within 0.25% of the
exact mode for every shape and factor count, but at 4 antennas per layer nearly every PRB falls
back and pays for both inversions. The table was taken by ``make measure-precoder`` with the
row-scaled Neumann residual and its rounding floor (zm_inv specification, section 10.5). None of
these figures was measured on the RTL.

8. Coverage
===========

8.1 Cover points
----------------

The cover points of the plan are cover properties and covergroup bins in testbench code. Those
of the engine are in ``tb_zm_top_cover``, which is bound to ``zm_top``, and those of the buses are
in the AXI memory model and the stream source model. ``make coverage`` reads their counts from
the merged coverage data of the ``make test`` simulations and fails on a point that is neither
hit nor excluded with a reason. The points and the tests meant to reach them are listed below.

.. table:: Cover points

   ======================================  ===============================================  ==================================
   Cover point                             Counted by                                       Tests
   ======================================  ===============================================  ==================================
   Reset in an APB setup phase             ``reset_in_apb_setup``                           ``top_apb_reset``
   Reset in an APB access phase            ``reset_in_apb_access``                          ``top_apb_reset``
   Stream beats back to back               ``beats_back_to_back``                           ``top_bfm_selftest``, case tests
   Read returned out of order              ``read_out_of_order``                            ``top_bfm_selftest``
   Read and write in an error range        ``read_error_response``,                         ``top_bfm_selftest``,
                                           ``write_error_response``                         ``top_table_error``
   Job ring halted and resumed             ``job_ring_resumed``                             ``top_registers``
   Stall on every stream port              ``stall_ul_samples``, ``stall_llr``,             Uplink and downlink tests
                                           ``stall_dl_symbols``, ``stall_dl_samples``
   Every status code in a completion       ``completion_status_cg``, one bin per code       Uplink and downlink tests,
                                                                                            ``top_rejects``,
                                                                                            ``top_slot_rejects``
   Erasure block with and without error    ``erasure_with_error``,                          ``top_abort``,
                                           ``erasure_without_error``                        ``top_slot_start_inside``
   Every DFT size class and modulation     ``job_modulation_cg``, ``dft_size_cg``           ``top_mixed``, ``top_multi_job``,
                                                                                            ``top_dl_share_short``
   Neumann fallback to exact               ``neumann_fallback``                             ``top_neumann``
   ======================================  ===============================================  ==================================

A stall is a cycle with ``tvalid`` high and ``tready`` low after reset. A status bin counts the
records that leave zm_sched_dl_merge for the completion ring, uplink and downlink alike. The job
bins count, for each layer of a job descriptor that passes the descriptor checks of zm_dma_regs,
its waveform and modulation. A DFT size class is the set of odd factors of ``prb_count`` of a
DFT-spread job, none, 3 alone, 5 alone or both. A fallback is a result beat of zm_inv with its
``fallback`` flag. ``top_slot_rejects_small`` was added to ``make test`` for the status codes
``SLOT_MISSING``, ``REJ_OVERLAP``, ``REJ_DUPLICATE`` and ``REJ_SLOT_DONE``, which the other tests of
``make test`` do not reach. Its case holds a job of a slot that never starts, a repeated tag,
overlapping PRBs and a descriptor of the slot that has just completed as missing.

8.2 Line and branch coverage
----------------------------

``make coverage`` builds every model of ``make test`` again in ``build/cov`` with the Verilator
options ``--coverage-line`` and ``--coverage-user`` (``run_tests.py --coverage``), runs the
simulations of ``make test`` there, and then runs ``dv/scripts/coverage.py``. The script merges the
coverage file of every simulation with ``verilator_coverage`` into ``build/cov/merged.dat``, writes
an lcov file and annotated sources beside it, and counts the design files of ``rtl/zm_files.f``
without the checkers of ``rtl/zm_checkers.f``. A line is a source line of a Verilator block point
and is hit when a block or branch point on it ran. A branch point is one block, ``if`` or ``else``
arm or ``case`` item, with its counts summed over instances and parameter sets. The limit is 90%
of lines and 90% of branch points. Every exclusion is a line of ``dv/coverage/exclusions.txt`` with
its reason, and an exclusion that matches no point fails the check. A simulation of ``make test``
without coverage data fails it too. The lists of lines and points not hit are written to
``build/cov/missed_lines.txt`` and ``build/cov/missed_branches.txt``.

8.3 Results
-----------

``make coverage`` has not yet been run to its end on this version, and its check has not passed.
A run on commit f26c282 was stopped after 81 of the 282 simulations of ``make test`` had written
their coverage data, and ``top_bfm_selftest``, ``top_rejects_small``, ``top_mixed_small``,
``top_table_error_small``, ``top_neumann_small``, ``top_dl_neumann_small`` and ``top_abort_small``
were then run with ``run_tests.py --coverage`` on the same build, which makes 88. These are the 34
unit simulations of zm_inv, 8 of zm_dfe, 28 of zm_sched, ``top_bfm_selftest`` and 17 of the 24
small-build top-level simulations, ``top_slot_rejects_small`` among them, which was run once by hand
with the same command, seed and model. The large-build model of ``top_multi_job_large`` was not
built, and no unit test of the other units ran. The RTL of those units is counted from the
top-level simulations alone. The check failed on the 194 simulations without data and on two cover
bins not hit. No exclusion has been written, so ``dv/coverage/exclusions.txt`` holds none. The
figures are listed below.

.. table:: Line and branch coverage per RTL folder, partial run of ``make coverage`` (88 of 282 simulations)

   ==========  ===========  =====  =============  =====
   Unit        Lines hit    %      Branch points  %
   ==========  ===========  =====  =============  =====
   common      480/483      99.4   410/412        99.5
   demap       536/584      91.8   295/320        92.2
   dfe         1364/1390    98.1   794/841        94.4
   dft         508/511      99.4   221/237        93.2
   dlw         707/724      97.7   430/452        95.1
   dma_regs    505/527      95.8   335/357        93.8
   gram        503/513      98.1   283/296        95.6
   ingest      223/223      100.0  113/116        97.4
   inv         1072/1077    99.5   606/613        98.9
   mf          270/275      98.2   154/159        96.9
   prec        263/278      94.6   176/191        92.1
   sched       1364/1418    96.2   871/913        95.4
   top         5/5          100.0  7/7            100.0
   Total       7800/8008    97.4   4695/4914      95.5
   ==========  ===========  =====  =============  =====

The cover bins not hit are ``stall_dl_samples`` and the DFT size class of 3 with 5
(``dft_size_cg.size.both``). The second is meant for ``top_dl_share_short_small``, which did not
run. Only the case ``dl_abort`` of the ``full`` group lowers the ``tready`` of the sample sink, so
``make test`` probably does not reach ``stall_dl_samples``, and a case of ``make test`` with a
lowered sink ``tready`` is still to be added. Every other bin was hit, ``SLOT_MISSING``,
``REJ_OVERLAP``, ``REJ_DUPLICATE`` and ``REJ_SLOT_DONE`` among them, each once, by
``top_slot_rejects_small``.

8.4 Cost
--------

``make coverage`` is a second build in ``build/cov``. Building ``make test`` itself with coverage
would also give its models to ``make mutants``, which builds the unchanged testbenches in
``build/test`` and compiles its fault copies from the same cache, so every fault would then be
compiled and simulated with coverage as well. The partial run above used 74 processor-minutes on
the shared machine, measured over the process groups of its two starts , without the first start
of the unit models, which was not timed. That is more than the 63 processor-minutes that two cores
have left within the 100 minutes of a two-core CI run after the 68 minutes 30 seconds of
``.ci/run``, with 201 simulations and the large model still to come at that point. The target is therefore not
part of ``make ci``. A full timed run, which ``run_tests.py`` writes to ``build/cov/times.txt``,
has not been made.

9. Formal proofs
================

``make formal`` runs the SymbiYosys proofs of ``dv/formal`` and fails when any of them ends in a
result other than PASS, an undecided proof included. Each proof is a task of a ``.sby`` file with
its own harness module, which resets the unit in its first cycle, leaves every other input free
unless an assumption is listed below, and states the properties as immediate assertions. The FIFO
properties are also concurrent assertions of ``zm_fifo_checker``, with the watched entry picked at
random, and the reorder buffer properties are scoreboard checks of ``zm_dma_rd_checker``, where the
request tag and ``last`` checks were added for the proof. The arbiter's shape and share properties
were already in ``zm_wrr_arb_checker``. Its wait bound in cycles and the check that no ARID is
reused while its burst is outstanding rest on the harness alone. ``common_fifo``, ``common_arb``,
the twelve ``dma_*`` tests and the ``sched_dl_*`` tests pass with these checkers. The properties
of the zm_sched region owners are concurrent assertions of ``zm_sched_regions_checker`` and those of
its LLR stream stage of ``zm_sched_llr_checker``, where the assumptions of both harnesses are
assertions too. The ``sched_*`` tests and ``top_multi_job_small``, ``top_two_pass_ofdm_64qam_small``
and ``top_abort_small`` pass with them. The target is part of ``make ci``.

The proofs are listed in the following table. Every result is from one run of ``make formal``,
which took 1 minute 3 seconds of wall time and 39 seconds of processor time on the shared machine
at a load average of about 20 on its 8 cores. The two zm_sched proofs took 26 and 5 seconds of
wall time of that.

.. table:: Formal proofs

   =========================================  ================  ======================  ========  ==========  ======
   Property                                   Unit              Size                    Engine    Depth       Result
   =========================================  ================  ======================  ========  ==========  ======
   ``count`` equals pushes minus pops,        zm_fifo, flops    DEPTH 1, 3 and 4,       abc pdr   unbounded   PASS
   ``out_valid`` and ``in_ready`` follow it,                    WIDTH 4
   no push in reset, and pop n returns push
   n with its data (no loss, duplication or
   reordering)
   Grant one-hot, only to a requester, and    zm_wrr_arb        3 requesters,           abc pdr   unbounded   PASS
   given whenever there is a request. L is                      SHARE_WIDTH 4, share
   granted once N' - 1 grants to others have                    free
   been taken while it waits
   Fewer than N' grants to others while L     zm_wrr_arb        As above, share         abc pdr   unbounded   PASS
   waits, and L's grant taken within                            constant while L waits
   3 N' cycles of the start of its wait
   Every client beat was asked for and comes  zm_dma_rd_mgr     2 clients, 2 slots,     abc bmc3  18 cycles   PASS
   in request order with the data of its                        bursts of 2 beats,
   own address, the tag of its request,                         4-bit data
   ``last`` on the last beat of each request
   and no error. No ARID reused while its
   burst is outstanding, ARLEN below the
   burst limit, RREADY high
   No region released twice without a         zm_sched_regions  2 buffers of 2          abc pdr   unbounded   PASS
   ``symbol_done`` between. No region held                      symbols, 4 entries,
   by zm_ingest while it has a reader or an                     3-bit reader counts
   entry is inside it. A ready region was
   written by its entry's own slot and is
   not held by zm_ingest. An entry inside a
   region keeps its index
   Beat n out is beat n in with its data,     zm_sched_llr      4 jobs, 2-bit tags,     abc pdr   unbounded   PASS
   ``last`` and sideband. Error flag only                       1 LLR a beat
   on erasures and the same on every beat
   of a block. One block count per last
   beat, to the job its tag named on entry.
   At most two beats held, a beat taken
   whenever the stage is empty
   =========================================  ================  ======================  ========  ==========  ======

The arbiter harness assumes that only a granted request is taken and that a grant is taken within
3 cycles. The reorder buffer proof reads ``zm_pkg`` and ``zm_dma_pkg`` with the sizes of the table,
written into ``build/formal/packages`` by the target, and keeps ``block`` low. Its AXI subordinate
accepts an address within 3 cycles, returns the beats of different bursts in any order and
interleaved with OKAY responses and gives every outstanding burst a beat within 7 cycles, and its
clients take a waiting beat within 3 cycles. Request n of a client has the length entry n mod 4 of
a table picked at reset, of 1 to 8 beats, and starts at the beat address where request n - 1 ended,
so the data of a beat (its beat address mod 16) and its tag (n mod 16) tell every beat in flight
apart.

The region owners were moved out of the zm_sched sequencer into ``zm_sched_regions``, and the tag
map and the two LLR registers out of the record writer into ``zm_sched_llr``, without a change of
logic. ``zm_sched_regions`` takes ``NUM_SYMBOL`` and ``READER_WIDTH`` as parameters for the proof,
14 symbols and 6 bits in the design. Its harness models zm_ingest as a credit per region, held
from reset and from a release until the region's ``symbol_done``, and keeps its own reader count
per region and a flag per region and entry for an entry inside the region, set by its first-pass
reader and cleared when it finishes the symbol. It assumes that a ``symbol_done`` names a region
that zm_ingest holds, in a buffer that has been bound, that an entry binds only while it holds no
region, that a first-pass reader is added only to a ready region the entry has not finished and a
feedback reader only to a region its entry is inside, and that reader counts neither go below zero
nor overflow. The first-pass region stays one past the last region while the sequencer is idle
after an entry's last symbol, where ``current_ready`` reads beyond the region flags and is not
used, so the harness leaves it free there and the ready property covers the regions that exist.
``top_abort_small`` found this in the bound checker. The LLR harness watches one beat chosen by the
solver, keeps its own tag map and assumes that the tag and erasure flag are the same on every beat
of a block. Mutations of a copy were found by the proofs. Releasing with readers, a ready flag
that ignores the owner, an error flag decided on every beat, a stage that ignores
``llr_out.ready`` and a tag lookup one beat late each made a proof fail. A heir that takes any
``symbol_done`` of its region passed, because a region's heir is always the entry bound last to
its buffer, so that mutation changes nothing.

The following are not proven.

* zm_fifo with RAM storage. The smallest such FIFO holds 45 register-file macro models, and a
  bounded run at DEPTH 2 and WIDTH 2,049 did not get past step 5 in 6 minutes. Only
  ``common_fifo`` covers it.
* The reorder buffer beyond 18 cycles from reset and at its full size. The latency property of the
  ``progress`` task of ``dv/formal/dma_rd/dma_rd.sby`` (a client owed beats receives one within 40
  cycles) was left undecided by abc pdr after 10 minutes and is not in the target. Within 18
  cycles it cannot fail, so the bounded task leaves it out.
* The share guarantee while ``share`` changes. With ``share`` lowered while L waits, the checker's
  property of fewer than N' grants to others fails (share 5, three grants to others, then share 2),
  although the arbiter then grants L at once. The specification of the shared blocks, section 4.2,
  does not say whether ``share`` may change while L waits.
* The zm_sched region owners at 14 symbols and 6-bit reader counts, and whether the sequencer and
  feedback context keep the assumptions of the harness. The bound checker asserts them in the
  unit and top-level tests only. Nothing proves that every region is released in the end.
* The LLR block accounting of a job, exactly ``num_layers`` blocks for every symbol of its mask,
  in order, in its final pass alone, across passes and aborts. The job counts and the completion
  condition are in the job table of ``zm_sched``, which was not split, and only the stream stage
  ``zm_sched_llr`` is proven. The checks of ``zm_sched_checker`` (a block only to a job that still
  expects one, a record only after the last block) cover it in simulation.
