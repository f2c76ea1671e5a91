=================================
Zlarin-MIMO Design Review Results
=================================

1. Method
=========

The architecture was reviewed before design work by reviewers who had no part in it. They worked
concrete cases through the plan (operations that meet on the same state, full queues, errors and
resets in mid-operation) and recomputed its budgets. A second reading of the plan and the
requirements added the cases R14 to R19. Every finding below was fixed in the architecture and in
the Zlarin-MIMO Interface Specification or the Zlarin-MIMO Algorithm Specification. The last
column names the test or run that covers the finding. Where that test does not exist yet, the
column says so, and the finding stays open for verification.

2. Findings
===========

The findings are listed below. Cycle figures are for the large build at full load.

.. table:: Review findings

   =====  ==============================================  ========  ==============================================  ==============================================
   ID     Failing case                                    Severity  Fix                                             Covering test or run
   =====  ==============================================  ========  ==============================================  ==============================================
   R1     Two-pass target load: the feedback pass of      High      Per-symbol slot-store credits. Soft symbols of  Throughput run over 8 back-to-back target
          slot n ends 250,000 to 265,000 cycles after               non-final passes go through DFT #1 and are      slots with a concurrent downlink slot. Not
          its last beat, but slot n+2 needs the buffer              stored in the frequency domain, so the          built yet
          after 245,760. The input is backpressured                 feedback pass has no DFT on its path. Both
          every slot                                                contexts walk a slot symbol by symbol. Budget
                                                                    about 217,800 cycles, 11% margin
   R2     Slot n's feedback re-inversion, slot n+1's      High      Three X banks in zm_dfe (two first-pass banks   Top-level test of back-to-back two-pass slots
          first pass and slot n+2's inverses keep three             alternating by slot buffer, one feedback bank)  with a different channel per slot, LLRs bit
          sets of X live, but two were stored                       plus the feedback G                             exact. Not built yet
   R3     Tables posted at slot start: 819 Grams and      High      Slot n+1's C, Grams, first-pass inverses and    Throughput run as in R1.
          their inversions finish 55,000 to 93,000                  downlink weights are computed during slot n.    ``top_tables_late_small`` (descriptor posted
          cycles after the last input, and the downlink             For the target, tables are in memory one slot   after the slot's first beats) is listed and
          weights stall ``s_axis_dl``                               ahead. Later tables are processed correctly,    fails until zm_ingest, the scheduler and the
                                                                    only later                                      equalizer are placed and the model writes the
                                                                                                                    case
   R4     SINR from (X S G)_pp at 30 dB: X_pp is about    High      kappa from g_p = mean(1 - X_pp) using (S X S    ``inv_snr30`` (X_pp precision of zm_inv at 30
          2e-5 and the rounding error of the 16-term                G)_pp = 1 - X_pp. SINR from X_pp with its own   dB). The SINR accuracy run is not built yet
          product is as large, so SINR is off by several            exponent. No X S G product
          dB and 1 - beta can be negative
   R5     A slot with no descriptor is never released     High      Jobs bind to slots by number. An unbound or     Descriptor field checks in ``dma_desc_check``,
          and the input stalls for good. A descriptor               repeated slot start is dropped and flagged.     slot start handling of zm_ingest in
          whose slot never arrives blocks the queue. A              Older unbound jobs complete as slot missing.    ``ingest_drop``. ``top_slot_drop`` (two slots
          repeated number corrupts later slots                      Overlap, a second last-in-slot, over 32 jobs    with no job dropped and counted) and the cases
                                                                    and duplicates are rejected                     ``slot_no_job``, ``job_no_slot``,
                                                                                                                    ``duplicate_slot``, ``duplicate_descriptor``
                                                                                                                    and ``overlap`` are listed and fail until
                                                                                                                    zm_ingest, the scheduler and the equalizer are
                                                                                                                    placed
   R6     Abort of a two-pass job in pass 1 at symbol 6   High      Per-job output-block pointer. In-flight final-  ``top_abort_small`` and ``top_abort_large``
          leaves symbols 0 to 6 without LLRs. Abort-all             pass blocks finish, non-final work is dropped,  (abort after 20 blocks with the LLR sink ready
          under LLR backpressure frees a buffer that                every unsent block becomes an erasure in        30% of the time, erasure order checked per
          blocks still read                                         order. Rows released after the last reader      tag) are listed and fail until zm_ingest, the
                                                                    drains                                          scheduler and the equalizer are placed. Abort
                                                                                                                    in pass 1 of a two-pass job not built yet
   R7     Reset or flush at downlink symbol 6 shifts      High      Slot start and number on ``s_axis_dl``, TLAST   zm_prec alone in ``prec_frame_large``,
          every later downlink slot by 7 symbols                    checked against the allocation, discard to the  ``prec_startin_small`` and
                                                                    next slot start with zeros and error status     ``prec_reset_large``. Top-level tests of
                                                                                                                    downlink reset, flush and framing error not
                                                                                                                    built yet
   R8     Flush after 4 of 16 W beats never ends.         High      Flush stops new AR and AW only, completes       ``dma_flush_mid_burst`` and
          Aborted jobs' completions cannot be written. A            accepted bursts, drains R and B, then writes    ``dma_axi_errors``.
          spill write error goes unnoticed                          completions. A spill write error fails the      ``top_completion_error_small`` and
                                                                    job. A completion write error halts the ring    ``top_flush_small`` are listed and fail until
                                                                                                                    zm_ingest, the scheduler and the equalizer are
                                                                                                                    placed and the model writes the cases. Spill
                                                                                                                    write errors at the top not built yet
   R9     Downlink slots posted three ahead with both     Medium    A downlink job requests zm_gram and zm_inv      Top-level test with the downlink three slots
          weight buffers full stall the shared pipeline             only with a free weight buffer. Separate rings  ahead while the uplink runs. Not built yet
          and the uplink                                            and queues per direction
   R10    Two demapper lanes holding the port for whole   Medium    LLR block buffers per lane, store and forward   ``demap_small`` and ``demap_throughput`` (both
          blocks need 363,000 port cycles per slot                  at one beat per cycle                           lanes, whole blocks at one beat per cycle).
                                                                                                                    Throughput run not built yet
   R11    Slot n+1's Gram spill overwrites slot n's       Medium    Spill region indexed per slot set. A reload     Top-level test with a short two-pass job whose
          before its reload, and a reload can overtake              waits for every write response of its spill     descriptor comes after its data and a memory
          its own spill write                                                                                       with long write latency. Not built yet
   R12    The downlink's 1-in-4 share lets every          Medium    The share is suspended during a feedback re-    ``common_arb`` (share and suspension) and
          downlink inversion into the feedback re-                  inversion, bounded by one slot's granules       ``inv_mix``. Throughput run not built yet
          inversion burst
   R13    The plan's text gave a wrong equalizer and      Low       Section 3 of the algorithm specification        ``test_engine_form_matches_paper_form`` in the
          kappa identity (off by a per-layer factor)                restated from the paper's normalized form       double-precision model's self-tests
   R14    Two-pass load: slots n and n+2 share a spill    High      Three spill slot sets, taken in turn by         Top-level test with different channels per
          set, and slot n+2's Grams overwrite slot n's              accepted slots, and a credit: a slot's first    slot and long feedback passes. Not built yet
          before its feedback pass reloads them, with no            spill write waits until the previous owner of
          error flagged                                             the set has no feedback pass left
   R15    Two users with identical channels: a shared     High      Per-layer exponents e_p on X, with x_pp in      ``inv_twins`` (zm_inv with two identical users
          exponent on X leaves the other 14 layers with             [0.25, 1). Every entry fits because ``|X_pq|^2  at 20 dB). ``top_identical_users_small`` is
          a few LSBs and about 10 dB instead of 37 dB,              <= X_pp X_qq``                                  listed and fails until zm_ingest, the
          while their reported SINR stays high                                                                      scheduler and the equalizer are placed
   R16    A gap in the antenna stream fills the queue     High      A dropped slot start with no queued job that    ``sched_stream_gap`` (queue freed at the
          with stale jobs. No newer slot can be opened,             follows the previous start by one and is newer  second start, later slots run ``OK``),
          so every later slot is dropped                            than the newest number becomes the newest       ``sched_idle_stream`` (late and early
                                                                    number, and the older queued slots complete as  descriptors after job-less slots)
                                                                    ``SLOT_MISSING`` with erasures. A stream that
                                                                    skips every queued slot frees the queue at its
                                                                    second consecutive start (section 4.2)
   R17    One missing downlink slot shifts or stops the   High      A downlink slot start numbered s completes      zm_prec alone in ``prec_missing_large``. Top-
          downlink for good                                         older downlink jobs as slot missing and         level test not built yet
                                                                    releases their buffers, then uses the weights
                                                                    of s
   R18    32 jobs per slot and two passes keep three      Medium    Uplink queue and per-job state sized for three  Throughput run with 32 jobs per slot. Not
          slots live, but the queue held two slots, so              slots (96 descriptors)                          built yet
          slot n+2's Grams start late and the input is
          backpressured
   R19    An OFDM layer normalized by the job mean gets   Medium    OFDM layers are normalized per RE with g_p =    Top-level OFDM 256QAM test with a layer whose
          a gain error per RE. At 256QAM outer levels               1 - X_pp of the RE's granule. DFT-spread        X_pp varies across the allocation. Not built
          are decided wrong with confident LLRs                     layers keep the job mean                        yet
   =====  ==============================================  ========  ==============================================  ==============================================

3. Review of the scheduler and the granule index
================================================

The scheduler's document and the slot granule index shared by zm_gram, zm_mf and zm_dfe were
reviewed in the same way before the first pass ran at the top level. The findings are listed below.
Rows marked open are not fixed in this version and stand in the known issues of the README.

.. table:: Scheduler and granule index findings

   =====  ==============================================  ========  ==============================================  ==============================================
   ID     Failing case                                    Severity  Fix                                             Covering test or run
   =====  ==============================================  ========  ==============================================  ==============================================
   R20    Two jobs of one slot with granules 4 and 12:    High      One granule index per slot in units of four     ``gram_slot_large``, ``gram_slot_small``,
          job A on PRBs 0 to 9 stores channel granules 0            subcarriers. Granule g of a job sits at 3       ``mf_from_gram_slot_large``,
          to 29, job B on PRBs 10 to 19 stores 10 to 19,            prb_start + g (granule 4) or 3 (prb_start + g)  ``mf_from_gram_slot_small``,
          and B overwrites A's C and X                              (granule 12) in zm_gram, zm_mf and zm_dfe, and  ``top_multi_job_small``
                                                                    the Gram request carries the granule size
   R21    Descriptors for slots 7, 5, 6 in that order,    High      Each slot entry retires and frees its buffer    ``sched_ooo_hang``
          stream 5, 6, 7: the entry of slot 5 cannot                as soon as its own records and table work are
          retire before the entry of slot 7, slot 6                 done
          finds no buffer and the input hangs
   R22    Tag 7 in slot 10 and again in slot 11: slot     High      A tag is held from acceptance until the job's   ``sched_tag_reuse``
          10's last blocks are counted to slot 11's job,            completion record is handed on, and
          slot 10's job never completes and its buffer              ``REJ_DUPLICATE`` covers every held tag
          is held for good
   R23    Two passes at target load: a slot entry owns    High      An entry hands its buffer's tables (channel     ``sched_handover_overlap`` in the unit
          its buffer until its final pass ends, so slot             store half, first-pass X and scalar halves) to  testbench. Throughput run over two-pass slots
          n+2's Grams and first-pass inverses start                 the next entry once its first pass has ended,   not made
          after slot n's feedback pass, about 34,000                and the slot-store regions are guarded by the
          cycles late                                               region credits and their owners (zm_sched
                                                                    section 8.6). Built
   R24    Descriptors for slots 6 and 7, then 5, stream   Medium    A slot start whose entry has no buffer while    ``sched_out_of_order`` (the record of slot 5's
          5, 6, 7: both buffers belong to the entries of            both buffers belong to entries of newer slots   job is written before slot 6 starts)
          6 and 7, so slot 5 is dropped although it has             is dropped, and its jobs complete at once as
          a queued job                                              ``SLOT_MISSING`` with erasures. Section 4.2
                                                                    states the drop and asks the host to post
                                                                    descriptors in slot-number order
   R25    Slot 20 binds after two of its four             Medium    A job is taken only for a slot that has not     ``sched_late_descriptor``,
          descriptors: the other two are rejected with              started. A descriptor of the newest accepted    ``sched_late_while_binding``
          ``REJ_SLOT_DONE``, while section 9.3 accepts              slot or an older one is rejected with
          them                                                      ``REJ_SLOT_DONE`` (section 9.3), and one that
                                                                    arrives while a start of its slot is decided
                                                                    waits for the decision
   R26    Queue full, two descriptors in the intake       Medium    Both intake stages take the abort. At most 98   ``sched_abort_intake``
          registers, then ``ABORT_ALL``: the two enter              descriptors are taken, and they count as jobs
          later and run                                             for aborts (section 9.3)
   R27    A job whose last block has left and whose       Medium    An abort or flush skips a job whose blocks      ``sched_abort_done``
          record waits for a full completion ring is                have all left
          aborted and reported ``ABORTED``
   R28    A descriptor with two passes completes ``OK``   Medium    Specified in zm_sched section 8, open and       ``sched_two_pass``, ``sched_multi_pass`` and
          with pass-0 LLRs and ``passes_done`` = 1                  listed as a known issue                         ``sched_mixed_passes`` in the unit testbench.
                                                                                                                    Top level not built yet
   R29    A bit error turns a slot number into one 64     Medium    Only an accepted slot start, or a job-less      ``sched_corrupt_number``, ``sched_missing``
          ahead: the queued slots become                            start that follows its predecessor by one,
          ``SLOT_MISSING`` and the next 63 slots are                sets the newest slot number and fails the
          dropped                                                   older queued slots as ``SLOT_MISSING``. A
                                                                    corrupted number does not follow its
                                                                    predecessor, so its dropped start changes
                                                                    nothing else (section 4.2)
   R30    A rejection record overtakes the record of a    Low       Section 9.5 and section 14 now state the order  ``sched_record_order``,
          job that ended one cycle earlier                          of records pending at the same time             ``top_record_order_small``
   R31    ``ABORT_ALL`` in the cycle that binds a slot,   Low       The entry of a slot start cannot become lost    ``sched_abort_binding``, ``sched_abort``
          and a slot whose jobs all failed before it                from the decision until the answer is taken,
          arrived                                                   so an abort in those cycles leaves the slot
                                                                    accepted and its jobs ``ABORTED`` with
                                                                    erasures. A slot whose jobs have all ended
                                                                    before its start is dropped, and the jobs
                                                                    complete without it. Sections 4.2 and 14 state
                                                                    both
   R32    Framing error at symbol 5: section 4.4 makes    Low       Section 4.4 now follows section 5.3. Blocks in  ``sched_corrupt`` checks that no data block
          every block an erasure, while section 5.3 lets            flight finish and every later block is an       follows an erasure and that every erasure of
          blocks in flight finish                                   erasure with ``error`` set, which is what the   the job carries ``error``.
                                                                    scheduler already did                           ``top_framing_error_small`` places the error
                                                                                                                    where both readings agree
   R41    A job record waiting for a full completion      Low       The scheduler offers a record only while the    ``sched_record_order``,
          ring is written ahead of a rejection that ends            completion ring has room and then takes a       ``top_record_order_small``
          meanwhile, against section 9.5                            waiting rejection first, so the choice is made
                                                                    when the record enters the ring
   =====  ==============================================  ========  ==============================================  ==============================================

4. Review of the feedback-pass specification
============================================

The specification of the feedback passes (the Zlarin-MIMO Algorithm Specification, section 5, and
the feedback sections of zm_dfe, zm_sched, zm_dft, zm_demap and zm_ingest) was reviewed in the
same way before any of it is built. The cases worked through were two back-to-back two-pass slots
at full load, four passes, an abort in pass 0, a spill write error, a flush in mid-spill, a
single-pass slot n+1 beside a two-pass slot n, a layer with rho near 1 and a reset in a feedback
pass. The specification was fixed for every finding. The zm_sched, zm_dfe and soft-return parts
are now built and covered by their unit tests, and the top-level cases named in the table exist in
the test lists. Those cases cannot finish yet, because no multi-pass job completes at the top level
(README, known issues), so "Not built yet" in the last column means that the top-level run of the
row is still missing.

The two-pass budget was recomputed with the specified rules. The feedback pass of slot n starts when
the last Delta record of its first pass is in, at about L + 22,700. Re-inversion is limited by the
feedback feed at NG + L = 33 cycles per granule, 27,027 cycles for 819 granules rather than the
plan's 26,208. The first symbol then takes about 6,600 cycles, the 14 symbols stream through zm_dft
#2 in 183,456 cycles and the drain takes about 1,500, so the pass ends at about L + 241,300. Its
last feedback read is at about L + 233,000, so the feedback X and G banks are free long before slot
n+1 needs them at about L + 268,500. The margin is about 27,000 cycles (11%). The array carries 0.75
operations per cycle (one per first-pass RE and two per feedback RE), the feedback context's own mf
port at most 0.5 reads per cycle, zm_dft #1 75% of its rate, and the soft rows are written and read
45,864 times per slot each. With the hand-over of R23, slot n+2's Grams start at about L + 23,000
and end about 135,000 cycles before its first beat.

The other cases found no fault beyond the rows below. A layer with rho near 1 (Delta = 2^-12, s_p =
512) keeps every operand within its range, and only the reported ``kappa`` saturates at 32,767, as
its field states, while the equalizer uses the floating-point gain. A spill write error fails only
its job, which is never reloaded. In a flush the jobs are already ``ABORTED`` when the spill answers
carry the error, and the Grams zm_gram still computes afterwards are not written. Beside a
single-pass slot n+1, whose spill set is free again when its first pass ends, the two lanes fill 75%
of the output port. A reset in a feedback pass leaves nothing that a later slot reads before writing
it.

.. table:: Feedback-pass findings

   =====  ==============================================  ========  ==============================================  ==============================================
   ID     Failing case                                    Severity  Fix                                             Covering test or run
   =====  ==============================================  ========  ==============================================  ==============================================
   R33    Two-pass DFT-spread job of 16 layers on 270     High      zm_dfe collects each command's soft blocks in   zm_dfe unit test of the soft return with the
          PRBs: zm_dft #1 returns the soft means of a               a soft turn ring per lane (16 layer banks of    soft blocks of both lanes interleaved, rows
          symbol one layer block at a time, four samples            128-bit words, 6.7 Mbit in all) and writes      compared with the model, and the top-level
          of one layer per beat. A soft row of the slot             whole rows (zm_dfe section 8.6)                 two-pass test bit exact. Not built yet
          store holds all 16 layers of one subcarrier
          and its macros have no write mask, so writing
          layer 0 destroys layers 1 to 15 of the row,
          and a read-modify-write needs eight accesses
          per beat on a single-port bank
   R34    Slot n has a three-pass DFT-spread job of 3     High      zm_dfe sends a soft_done record when a          ``sched_soft_order`` in the unit testbench.
          PRBs with only symbol 13 set, while slot n+1              command's soft rows are written. zm_sched       Top-level test of that case in the small
          runs a two-pass 270-PRB first pass. The job's             sends a command of pass j only after the        build, LLRs bit exact. Not built yet
          last pass-1 block gives its Delta record as it            soft_done of the same job and symbol in the
          leaves the demapper, then waits in zm_dft #1              previous pass (zm_sched section 8.3)
          behind up to nine blocks of 3,240 samples
          (more than 7,400 cycles). Its 9 granules are
          re-inverted in about 300 cycles, and pass 2
          reads soft rows that still hold pass-0 means
   R35    Target timing: slot n+1's Grams are computed    High      Every slot entry takes a set when it takes a    ``sched_spill_wrap`` and
          and spilled during slot n, before its slot                table buffer, sets 0, 1, 2 in turn, and a       ``sched_spill_set_wait`` in the unit
          start is accepted, but the Interface                      multi-pass job's Grams wait for the set         testbench, ``top_two_pass_back_to_back_small``
          Specification gave slot sets to accepted slots            (Interface Specification, section 9.7,          (a channel per job) with the hand-over. A
          in turn, so the first spill write of every                zm_sched section 8.4). The 9-beat record        top-level case with tables posted one slot
          slot has no address                                       layout is now stated there                      ahead has not been run
   R36    Four-pass slots at full load with a downlink    Medium    A multi-pass job's Gram request is sent only    ``sched_spill_set_wait`` in the unit
          slot: slot n+3 takes the spill set of slot n              once its set is free, so zm_gram never waits    testbench. Top-level test of four-pass uplink
          once slot n+1's first pass ends, but slot n's             for spill_out (zm_sched section 8.4)            slots beside a downlink slot not built yet
          three feedback passes last about 650,000
          cycles more. Its first spill beat waits that
          long, zm_gram's queue fills because a beat
          leaves only when both outputs have taken it,
          and the downlink Grams behind it stall
   R37    ABORT_ALL while zm_dfe has taken 300 of the     High      A feedback job record that has been sent is     Top-level test with an abort during a feedback
          810 reloaded Grams of a three-pass job in pass            completed with all its reloads, inverses and    re-inversion and the one-LLR-set-per-RE
          1. The plan drops all non-final work, so the              stats record, and only its commands change      checker. Not built yet
          other 510 reloads are never sent, zm_dfe waits            (zm_sched section 8.3)
          for them for good, and every later slot's
          feedback pass, region release and input stall
          with it
   R38    Two-pass job aborted in pass 0 at symbol 6:     Medium    A job that fails in a non-final pass sends      ``sched_abort_first_pass`` in the unit
          queuing its erasures on lane 0 behind its last            nothing more in that pass and sends all its     testbench. Top-level test: abort in pass 0 of
          in-flight block sends 224 blocks of 810 input             blocks as erasures in the next pass of its      a two-pass job beside a job that goes on,
          beats through the first-pass context, which               entry, on lane 1 (zm_sched section 8.5)         erasure order checked per tag, no input stall.
          holds the first pass of the slot's other jobs                                                             Not built yet
          for about 181,000 cycles and backpressures the
          input
   R39    Four-pass slot n in buffer 0 is in its          High      Each region records its owner entry, the older  ``sched_handover_wait`` in the unit testbench,
          feedback passes when slot n+2's start is                  one until its release. symbol_done, readers     ``top_feedback_region_owner_small``, which
          answered into buffer 0 (hand-over of R23),                and release count for the owner, a first-pass   passes with the hand-over
          while regions (0, 5) to (0, 13) still hold                symbol waits for a symbol_done received while
          slot n's samples with their symbol_done                   its entry owns the region, and SLOT_CORRUPT is
          recorded. Slot n+2's first pass takes that                matched by buffer and slot number (zm_sched
          symbol_done as its own and equalizes slot n's             section 8.6)
          samples of symbol 5, and a SLOT_CORRUPT of
          slot n+2, which names only buffer 0 for the
          rule of section 5.1, may fail slot n's jobs
          instead
   R40    Two-pass job: its final pass produces no soft   Low       The field holds the Delta_p with which the      ``sched_two_pass`` and ``sched_multi_pass``
          symbols and no Delta record (zm_demap section             final pass was equalized, 65,535 (Delta_p = 1)  check the field in the unit testbench. Top-level
          7), so the completion field Delta after the               for a single-pass job (zm_sched section 8.7)    two-pass test not built yet
          last pass has no value
   =====  ==============================================  ========  ==============================================  ==============================================

