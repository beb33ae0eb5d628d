=====================
Hull-TDEC Test Plan
=====================

1 Verification Environment
==========================

The top-level testbench drives ``htd_top`` through an APB4 driver, an LLR stream driver and an output monitor, all with random gaps and backpressure. A scoreboard checks every block against the bit-exact reference model, which it calls through DPI-C. It compares every hard-decision bit and every status field, checks that each accepted job returns exactly one status word and K bits, and tracks which ``ERROR`` flags may and must be set. Port assertions in the testbench check the APB4 and AXI4-Stream rules in every test, and the RTL assertions stay enabled.

Each test runs on a named seed and starts from a random initial register state. ``make test`` runs every test but ``top_long`` on the default build, ``top_k40`` from eight more initial states, and ``top_smoke`` on each reduced build. The table lists the top-level tests.

===============  ===========================  ==================================================================================
Test             Seed                         Content
===============  ===========================  ==================================================================================
``top_k40``      ``one_siso_forty``           K = 40 on one SISO with every channel kind, ITER 1 to 8, SCALE 1 to 16
``top_siso``     ``segment_counts``           1, 2, 4, 8 and 16 SISOs, one-window segments and short last windows
``top_b2b``      ``back_to_back_mix``         Back-to-back blocks of different K and ITER, then with early stop and backpressure
``top_erasure``  ``all_zero_erasure``         All-zero LLR blocks
``top_awgn``     ``awgn_several_iterations``  Noisy AWGN blocks that stop early only after several iterations
``top_wrap``     ``random_llr_wrap``          Random and extreme LLRs, so that state metrics wrap inside windows
``top_crc``      ``crc_polynomials``          CRC-24A, CRC-24B and a random polynomial, stops after half-iteration 1 and later
``top_nonperm``  ``non_permutation``          Coefficients that pass the post rules but form no permutation
``top_framing``  ``framing_faults``           Each framing fault in mid-traffic, with clean blocks after each
``top_regs``     ``register_map``             Reset values, access types, post rules, queue full, W1C, interrupt, counters
``top_abort``    ``abort_by_tag``             Aborts across half-iterations, at the end of decode and of unknown tags
``top_reset``    ``reset_mid_traffic``        Reset with blocks in every stage, access and beat in the first cycle after it
``top_perf``     ``throughput_6144``          Throughput at K = 6144, switch cycles of the design review sequences, output rate
``top_random``   ``random_mix``               Constrained-random mix with faults, aborts, invalid posts and a reset
``top_stress``   ``short_block_stress``       Short blocks with many faults, aborts, invalid posts and three resets
``top_smoke``    ``smoke_build``              Short run for the reduced builds
``top_ber``      ``ber_frames``               Error-rate sweep frames at K = 6144 on the compressed and uncompressed builds
``top_long``     ``long_sweep``               Longer random sweep with a tag wrap, outside CI
===============  ===========================  ==================================================================================

2 Features and Tests
====================

The table maps the features of the interface specification to the tests that check them. Every decoding test compares hard decisions, HALVES, CAUSE and the CRC fields with the model, so the arithmetic of section 7 is checked by all of them.

=========  ====================================================  ==========================================================
Section    Feature                                               Tests
=========  ====================================================  ==========================================================
1.1        Build parameters and ``BUILD``                        ``top_regs``, ``top_smoke`` on each reduced build
2          Output stream holds a waiting word                    Port assertions in every test, ``top_b2b``, ``top_random``
3.1        Beat format, lane order, clipping of -32, tail lanes  Every decoding test, ``top_wrap``, ``top_random``
3.2        Input flow control and LLR buffer room                ``top_b2b``, ``top_perf``, ``top_random``
3.3        Framing rules 1 to 4                                  ``top_framing``, ``top_random``, ``top_stress``
4          Data words and status word                            Every test
5.1        Access rules, byte strobes, commands, PSLVERR         ``top_regs``
5.2        Register map and reset values                         ``top_regs``, ``top_reset``
5.3        Post rules, queue full, tags                          ``top_regs``, ``top_random``, ``top_stress``, ``top_long``
5.3        Coefficients that form no permutation                 ``top_nonperm``
5.4        Abort by tag                                          ``top_abort``, ``top_random``, ``top_stress``, ``top_smoke``
5.5        Same-cycle events                                     ``top_regs``, ``top_abort``, ``top_random``
6          SISO count, segments and windows                      ``top_siso``, ``top_k40``, ``top_b2b``
7.3, 7.4   Half-iterations, boundary metrics across iterations   ``top_awgn``, ``top_crc``, ``top_siso``
7.6        State-metric compression                              Every test of the compressed builds, ``test-sm-comp``
7.8        Metric bound                                          ``top_wrap``, ``test-metric-bound``
7.9        Stop rules and their precedence                       ``top_crc``, ``top_awgn``, ``top_abort``
8          CRC-24 with any polynomial                            ``top_crc``, ``top_erasure``
9          Reset in mid-traffic, first cycle after reset         ``top_reset``, ``top_stress``, ``test-top-init``
10         Throughput, switch cycles, output rate                ``top_perf``
=========  ====================================================  ==========================================================

The findings of the design review are covered as the table shows.

=======  ============================================  ===========================================================================
Finding  Tests                                         Cover points
=======  ============================================  ===========================================================================
DR-1     ``top_wrap``                                  ``c_metric_wrap_forward``, ``c_metric_wrap_backward``
DR-2     ``top_wrap``, ``test-metric-bound``           ``c_metric_wrap_forward``, ``c_metric_wrap_backward``
DR-3     ``top_framing``                               ``c_frame_missing_last``, ``c_frame_early_last``
DR-4     ``top_abort``                                 ``c_abort_finished``, ``c_abort_at_last_end``, ``c_abort_other_k_pending``
DR-5     ``top_perf``                                  ``c_switch_loaded_waiting``, ``c_start_starved``, ``c_llr_buffer_full``
DR-6     ``top_perf``                                  ``c_early_half1``, ``c_hd_full_rate``
DR-7     ``top_perf``, ``top_b2b``                     ``c_k_max``, ``c_switch_loaded_waiting``
DR-8     ``top_siso``                                  ``c_one_window``, ``c_short_last_window``
DR-9     ``top_perf``                                  ``c_k_max``
DR-10    ``top_nonperm``                               ``c_read_dropped``
DR-11    Synthesis timing, no simulation               None
FR-1     ``top_framing``, ``top_reset``                ``c_frame_discard``, ``c_frame_early_first``, ``c_frame_first_carried``
FR-2     ``top_crc``, ``top_awgn``                     ``c_crc_pass_interleaved``, ``c_crc_fail``
FR-3     ``top_perf``                                  ``c_start_waits_for_output``
FR-4     ``top_abort``                                 ``c_abort_first_cycle``, ``c_abort_in_half1``
=======  ============================================  ===========================================================================

3 Cover Points
==============

The cover points are the events that verification must see at the top level. They are ``cover property`` statements in ``dv/cov/htd_cover.sv``, which is bound into ``htd_top`` in the coverage build only. Block outcomes and stream events are decoded from the ports as this specification defines them. Events that the ports cannot show are read from the design's own signals, which the bind file never drives. A cover point counts the cycles in which its event held, summed over the sixteen SISOs where it is placed in each.

3.1 Block outcomes
------------------

These events are taken from status words as they are transferred.

=============================  ==========================================================
Cover point                    Event
=============================  ==========================================================
``c_end_limit``                CAUSE = 0
``c_end_early``                CAUSE = 1
``c_end_abort``                CAUSE = 2
``c_early_half1``              Early stop after half-iteration 1
``c_early_later``              Early stop after half-iteration 3 or later
``c_abort_half1``              Abort that ends the job after half-iteration 1
``c_limit_iter1``              Limit reached with ITER = 1 (HALVES = 2)
``c_limit_iter8``              Limit reached with ITER = 8 (HALVES = 16)
``c_crc_pass``                 CRC_CHECKED and CRC_PASS
``c_crc_fail``                 CRC_CHECKED without CRC_PASS
``c_crc_pass_interleaved``     CRC_PASS on the decisions of an interleaved half-iteration
``c_crc_unchecked``            CRC_CHECKED = 0
``c_status_framing``           FRAMING set
``c_siso_1``                   Block on 1 SISO
``c_siso_2``                   Block on 2 SISOs
``c_siso_4``                   Block on 4 SISOs
``c_siso_8``                   Block on 8 SISOs
``c_siso_16``                  Block on 16 SISOs
``c_k_min``                    K = 40
``c_k_max``                    K = ``K_MAX``
``c_one_window``               Segments of exactly one window (L = 32)
``c_short_last_window``        Segments of several windows, the last one short
``c_partial_last_word``        K not a multiple of 32, so the last data word is padded
=============================  ==========================================================

3.2 Input stream and framing
----------------------------

These events cover the input stream and each framing rule of section 3.3.

=============================  ==========================================================
Cover point                    Event
=============================  ==========================================================
``c_llr_waits``                A beat waits for ``o_llr_tready``
``c_llr_clip``                 A beat with an LLR of -32 is taken
``c_block_all_zero``           A whole block of zero LLRs, first beat to tail beat
``c_llr_buffer_full``          The next job waits for room in the LLR buffer
``c_frame_discard``            Rule 1, a beat before the first beat is discarded
``c_frame_early_last``         Rule 2, ``i_llr_tlast`` before the last counted beat
``c_frame_first_and_last``     Rule 2 on a first beat that also carries ``i_llr_tlast``
``c_frame_early_first``        Rule 3, a first beat inside a block
``c_frame_first_carried``      Rule 3, the kept beat opens the next job's block
``c_frame_missing_last``       Rule 4, a last counted beat without ``i_llr_tlast``
``c_frame_clean_end``          A last counted beat with ``i_llr_tlast``
=============================  ==========================================================

3.3 Output stream
-----------------

These events cover backpressure and rate on the output stream.

=============================  ==========================================================
Cover point                    Event
=============================  ==========================================================
``c_hd_status_waits``          A status word waits for ``i_hd_tready``
``c_hd_data_waits``            A data word waits for ``i_hd_tready``
``c_hd_full_rate``             64 words in 64 consecutive cycles
=============================  ==========================================================

3.4 Registers and posting
-------------------------

These events cover the access rules, every PSLVERR cause, each post rule on its own, and the same-cycle events of section 5.5.

=============================  ==============================================================
Cover point                    Event
=============================  ==============================================================
``c_err_misaligned_read``      Read with ``i_paddr[1:0]`` not zero
``c_err_misaligned_write``     Write with ``i_paddr[1:0]`` not zero
``c_err_read_only_write``      Write to a read-only register
``c_err_unmapped_write``       Write to an unmapped address
``c_err_post_invalid``         Post refused as invalid
``c_err_post_full``            Post refused as full
``c_read_unmapped``            Read of an unmapped address, no error
``c_partial_strobe``           Write to a read-write or W1C register with some strobes low
``c_command_ignored``          Write to ``POST`` or ``ABORT`` that requests nothing
``c_post_bad_k_range``         Refused, K below 40 or above ``K_MAX``, no other rule broken
``c_post_bad_k_step``          Refused, K not a multiple of 8, no other rule broken
``c_post_bad_segment``         Refused, no SISO count or L above ``L_MAX``, no other rule broken
``c_post_bad_f1_even``         Refused, f1 even, no other rule broken
``c_post_bad_f2_odd``          Refused, f2 odd, no other rule broken
``c_post_bad_f1_size``         Refused, f1 not below K, no other rule broken
``c_post_bad_f2_size``         Refused, f2 not below K, no other rule broken
``c_post_bad_iter``            Refused, ITER 0 or above 8, no other rule broken
``c_post_bad_scale``           Refused, SCALE 0 or above 16, no other rule broken
``c_post_bad_poly``            Refused, ESEN with polynomial bit 0 clear, no other rule broken
``c_post_invalid_and_full``    Invalid post while the queue is full
``c_queue_four``               Queue level 4
``c_full_while_popping``       Post refused as full in the cycle an entry leaves
``c_tag_wrap``                 Post accepted with ``NEXT_TAG`` = 255
``c_w1c_error_meets_set``      W1C of ``ERROR`` in the cycle an event sets the same bit
``c_w1c_irq_meets_set``        W1C of ``IRQ_STATUS`` in the cycle an event sets the same bit
``c_read_status_update``       Read of ``LAST_STATUS`` or ``BLOCK_COUNT`` as it updates
``c_read_queue_pop``           Read of ``QUEUE`` in the cycle ingest takes an entry
``c_irq_done``                 ``o_irq`` from ``IRQ_STATUS.DONE``
``c_irq_error``                ``o_irq`` from ``IRQ_STATUS.ERROR``
``c_irq_error_again``          An error event while ``IRQ_STATUS.ERROR`` is already set
=============================  ==============================================================

3.5 Abort
---------

A missed abort is sorted by the position of the named job in the access cycle, following the job from its post to the end of its decode.

=================================  ==============================================================
Cover point                        Event
=================================  ==============================================================
``c_abort_unknown``                Missed, the tag was never posted since reset
``c_abort_queued``                 Missed, the job is in the queue
``c_abort_loading``                Missed, ingest holds the job and loads its block
``c_abort_loaded``                 Missed, the job is loaded and not yet in decode
``c_abort_finished``               Missed, the job's decode has ended
``c_abort_at_last_end``            Missed, in the cycle the job's last half-iteration ends
``c_abort_taken``                  Accepted
``c_abort_first_cycle``            Accepted in the first cycle of decode
``c_abort_in_half1``               Accepted during half-iteration 1
``c_abort_other_k_pending``        Accepted while a job of another K is queued or loaded
``c_abort_loses_to_early_stop``    Early stop after the half-iteration in which an abort came
``c_abort_next_waiting``           An aborted job ends with the next job loaded
=================================  ==============================================================

3.6 Block switch
----------------

These events cover the hand-over from one job to the next.

=================================  ==============================================================
Cover point                        Event
=================================  ==============================================================
``c_switch_loaded_waiting``        A loaded job starts in the cycle the previous job ends
``c_switch_new_k``                 Such a switch to another K
``c_switch_new_siso_count``        Such a switch to another SISO count
``c_switch_new_iter_limit``        Such a switch to another ITER
``c_start_starved``                A job starts after starved cycles
``c_start_waits_for_output``       A loaded job waits for hard-decision space or a drain slot
=================================  ==============================================================

3.7 Decoding
------------

These events cover the datapath extremes.

=================================  ==============================================================
Cover point                        Event
=================================  ==============================================================
``c_scale_min``                    A job with SCALE = 1 starts
``c_scale_max``                    A job with SCALE = 16 starts
``c_metric_wrap_forward``          A forward metric crosses the modulus between two steps
``c_metric_wrap_backward``         A backward metric crosses the modulus between two steps
``c_shift_0``                      A compressed word with shift 0
``c_shift_1``                      A compressed word with shift 1
``c_read_dropped``                 The a-priori read guard for non-permutation coefficients acts
=================================  ==============================================================

``c_read_dropped`` is the design's own cover point in ``htd_apriori_mem``. A compressed word with shift 2 needs a metric difference beyond 255, and the metric bound program finds no input that spreads a metric vector beyond 251, so shift 2 cannot occur at the top level. The compressor's unit testbench (``test-sm-comp``) drives arbitrary vectors and covers it.

3.8 Reset
---------

These events cover a reset with work in every stage and the first cycle after it.

=================================  ==============================================================
Cover point                        Event
=================================  ==============================================================
``c_reset_queued``                 Reset with jobs in the queue
``c_reset_loading``                Reset while a block is loading
``c_reset_decoding``               Reset while a job decodes
``c_reset_draining``               Reset while a block drains
``c_apb_first_cycle``              APB setup in the first cycle after reset
``c_llr_first_cycle``              Input beat offered in the first cycle after reset
=================================  ==============================================================

4 Code Coverage
===============

4.1 Measurement
---------------

``make coverage`` builds the default build of the top-level testbench with ``--coverage-line --coverage-user`` and the bind file, runs every test of section 1 on it except ``top_smoke``, which serves the reduced builds, and merges the results with ``verilator_coverage``. It runs outside CI, and ``make -j4 coverage`` runs the tests in parallel. The report is kept in ``build/cov/report.txt`` and the annotated sources in ``build/cov/annotate``. The reduced builds elaborate no line or branch point that the default build lacks, so they are not run.

``dv/tools/coverage_report.py`` reports the files of ``rtl/`` only. A line counts when it carries a Verilator line or branch point, and it is covered when any point on it was hit. A branch is one arm of a decision (if, else-if, else, ``?:`` and case arms). Points at the same source position are added over instances, so a line of ``htd_siso`` is covered when any of the sixteen SISOs ran it. The target is 90 % of lines and 90 % of branches, and every cover point of section 3 hit at least once. The report prints the figures per file, the lines and arms still missed, and each cover point with its hit count, then ``N passed, N failed`` with one check per total and per cover point. It fails when a check fails, when a run failed or left no data, or when an input is missing.

4.2 Exclusions
--------------

``dv/coverage_exclusions.txt`` lists the code left out, one range per line with its file, its lines, its kind and a reason. Only code that cannot be reached (kind ``unreachable``) or that serves assertions alone (kind ``simulation-only``) is excluded. The report fails when an unreachable range was hit or when a range matches no coverage point, so the list cannot go stale silently. Assertion sections that hold no missed point stay in the figures.

4.3 Tool limits
---------------

Verilator 5.052 does not count an if arm whose body is a ``return`` in a function. Such an arm reports zero hits although it ran, which the enclosing block count minus the else count shows. The two saturation arms of ``sat_v`` in ``htd_siso`` are of this kind. They are not excluded and stay in the figures as missed. ``get_coverage()`` returns 0 and ``binsof`` is ignored, so the cover points use ``cover property`` only.

4.4 Results
-----------

The figures below were measured with ``make -j4 coverage`` on the default build, after the exclusions of section 4.2.

========================  ============================  ========
Measure                   Result                        Target
========================  ============================  ========
Lines of ``rtl/``         1564 of 1566 (99.9 %)         90 %
Branches of ``rtl/``      571 of 574 (99.5 %)           90 %
Cover points hit          97 of 98                      98
Run time                  4.6 minutes, build included   None
========================  ============================  ========

The items still missed are listed below with the stimulus that would reach them.

* ``c_w1c_irq_meets_set``: a W1C write of ``IRQ_STATUS`` in the cycle an event sets the same bit. ``top_regs`` clears ``ERROR.DISCARD`` against a stream of discarded beats, and the same sequence with writes of ``IRQ_STATUS.ERROR`` would reach it.
* ``htd_iter_ctrl.sv`` line 438: the saturation of the 32-bit idle and decode counters, which needs 2^32 cycles without a block start.
* ``htd_siso.sv`` lines 72 and 73: the saturation arms of ``sat_v``, which run but are not counted (section 4.3).
