=====================
Hull-TDEC Test Plan
=====================

1 Verification Environment
==========================

The top-level testbench drives ``htd_top`` through an APB4 driver, an LLR stream driver and an output monitor, all with random gaps and backpressure. A scoreboard checks every block against the bit-exact reference model, which it calls through DPI-C. It compares every hard-decision bit and every status field, checks that each accepted job returns exactly one status word and K bits, and tracks which ``ERROR`` flags may and must be set. Port assertions in the testbench check the APB4 and AXI4-Stream rules in every test, and the RTL assertions stay enabled. A reset of N cycles holds ``i_rst_n`` low for exactly N sampled rising edges, N = 1 included. The system interface counts the edges that sample ``i_rst_n`` low in each reset and the cycle of the first, and the reset driver fails the test when either differs from the request. The stream and APB drivers give up a held beat or transfer when any reset starts while it is held, however short.

Each test runs on a named seed and starts from a random initial register state. ``make test`` runs every test but ``top_long``, ``top_smoke`` and ``top_gate`` on the default build, ``top_ber`` also on the uncompressed build, ``top_k40`` from eight more initial states, and ``top_smoke`` on each of the other three builds. ``test-top-p2`` builds the testbench and the model at the array size of the layout (``HTD_P_MAX`` = 2, ``HTD_L_MAX`` = 64) and runs ``top_gate`` and ``top_smoke`` there. Each build is compiled once, before any test starts, and shared by every test target that runs on it, which selects its test with ``+TEST``. The default build carries the coverage points of section 4, so ``make coverage`` can reuse its runs. The table lists the top-level tests.

=================  ===========================  ==========================================================================================
Test               Seed                         Content
=================  ===========================  ==========================================================================================
``top_k40``        ``one_siso_forty``           K = 40 on one SISO with every channel kind, ITER 1 to 8, SCALE 1 to 16
``top_siso``       ``segment_counts``           1, 2, 4, 8 and 16 SISOs, one-window segments and short last windows
``top_b2b``        ``back_to_back_mix``         Back-to-back blocks of different K and ITER, then with early stop and backpressure
``top_erasure``    ``all_zero_erasure``         All-zero LLR blocks
``top_awgn``       ``awgn_several_iterations``  Noisy AWGN blocks that stop early only after several iterations
``top_wrap``       ``random_llr_wrap``          Random and extreme LLRs, so that state metrics wrap inside windows
``top_crc``        ``crc_polynomials``          CRC-24A, CRC-24B and a random polynomial, stops after half-iteration 1 and later
``top_nonperm``    ``non_permutation``          Coefficients that pass the post rules but form no permutation
``top_framing``    ``framing_faults``           Each framing fault in mid-traffic, with clean blocks after each
``top_regs``       ``register_map``             Reset values, access types, post rules, queue full, W1C, interrupt, counters
``top_abort``      ``abort_by_tag``             Aborts across half-iterations, at the end of decode and of unknown tags
``top_reset``      ``reset_mid_traffic``        Resets of 1 to 7 cycles in each stage, first-cycle access and beat, posts in cycles 1 to 4
``top_perf``       ``throughput_6144``          Throughput at K = 6144, switch cycles of the design review sequences, output cycles per block and between blocks
``top_random``     ``random_mix``               Constrained-random mix with faults, aborts, invalid posts and a reset
``top_stress``     ``short_block_stress``       Short blocks with many faults, aborts, invalid posts and three resets
``top_queuerace``  ``queue_pop_race``           A post in the cycle a queue entry leaves, against a read of ``QUEUE`` in that cycle
``top_abortnext``  ``abort_beside_next_job``    Aborts one cycle apart around decode start and job end, early stop against abort, tag wrap
``top_samecycle``  ``same_cycle_updates``       Counters, ``LAST_STATUS`` and W1C flags read and cleared in the cycle of their event
``top_resetregs``  ``reset_register_map``       Five resets under traffic with every register non-zero, a different access after each
``top_shadow``     ``shadow_scribbles``         Shadow writes with random strobes during every stage, K, P and ITER changing per block
``top_firstlast``  ``first_beat_with_last``     A first beat carrying TLAST, also held before its post, and a first beat as tail beat
``top_idlecount``  ``idle_cycle_counters``      ``STARVED_IDLE`` and ``DECODE_CYCLES`` over gaps of up to 70,000 cycles
``top_qppedge``    ``qpp_coefficient_edges``    QPP coefficients at the edges of their ranges, K = 40 to 6144 on 1 to 16 SISOs
``top_smoke``      ``smoke_build``              Short run for the reduced builds, with sizes that fit the array of the build
``top_gate``       ``gate_level_pair``          K = 128 on two SISOs and K = 40 on one at the layout size, also on the layout netlists
``top_ber``        ``ber_frames``               Error-rate sweep frames at K = 6144 on the compressed and uncompressed builds
``top_table``      ``lte_interleaver_table``    The 188 LTE interleaver sizes at ITER 1 and 2, posts of every K from 40 to 6144
``top_long``       ``long_sweep``               Longer random sweep with a tag wrap, in ``make coverage`` only
=================  ===========================  ==========================================================================================

The decoder's hardest units also have testbenches of their own, which ``make test`` runs beside the top-level tests. Their runs take seconds, so their C++ is compiled without optimisation. The table lists them.

======================  =================================================================================
Target                  Content
======================  =================================================================================
``test-siso``           SISO against its C++ reference, one build for each ``COMPRESS_EN`` value
``test-dec``            Decode core, the full array with the CRC unit and four SISOs without it
``test-ingest``         Ingest and LLR buffer, one build for each ``EARLY_STOP_EN`` value, load time
``test-regs``           Register file and job controller, register header compiled as C99 and compared
``test-pack``           Output packer, one build for each ``EARLY_STOP_EN`` value
``test-sm-comp``        State-metric compressor and restorer
``test-metric-bound``   Metric bound program over extreme inputs
``test-model``          Model self-test and the DPI-C signatures
``test-sm-bits``        State-metric memory bits of the compressed and uncompressed builds
``test-formal-sva``     Proof properties as concurrent assertions in Verilator
======================  =================================================================================

2 Features and Tests
====================

The table maps the features of the interface specification to the tests that check them. Every decoding test compares hard decisions, HALVES, CAUSE and the CRC fields with the model, so the arithmetic of section 7 is checked by all of them.

========  ====================================================  ===============================================================================
Section   Feature                                               Tests
========  ====================================================  ===============================================================================
1.1       Build parameters and ``BUILD``                        ``top_regs``, ``top_smoke`` on each reduced build
2         Output stream holds a waiting word                    Port assertions in every test, ``top_b2b``, ``top_random``
3.1       Beat format, lane order, clipping of -32, tail lanes  Every decoding test, ``top_wrap``, ``top_random``
3.2       Input flow control and LLR buffer room                ``top_b2b``, ``top_perf``, ``top_random``
3.3       Framing rules 1 to 4                                  ``top_framing``, ``top_firstlast``, ``top_random``, ``top_stress``
4         Data words and status word                            Every test
5.1       Access rules, byte strobes, commands, PSLVERR         ``top_regs``, ``top_shadow``
5.2       Register map and reset values                         ``top_regs``, ``top_reset``
5.3       Post rules, queue full, tags                          ``top_regs``, ``top_queuerace``, ``top_random``, ``top_stress``, ``top_long``
5.3       Coefficients that form no permutation                 ``top_nonperm``
5.4       Abort by tag                                          ``top_abort``, ``top_abortnext``, ``top_random``, ``top_stress``, ``top_smoke``
5.5       Same-cycle events                                     ``top_regs``, ``top_abort``, ``top_samecycle``, ``top_random``
6         SISO count, segments and windows                      ``top_siso``, ``top_k40``, ``top_b2b``
7.3, 7.4  Half-iterations, boundary metrics across iterations   ``top_awgn``, ``top_crc``, ``top_siso``
7.6       State-metric compression                              Every test of the compressed builds, ``test-sm-comp``
7.8       Metric bound                                          ``top_wrap``, ``test-metric-bound``
7.9       Stop rules and their precedence                       ``top_crc``, ``top_awgn``, ``top_abort``
8         CRC-24 with any polynomial                            ``top_crc``, ``top_erasure``
9         Reset in mid-traffic, first cycle after reset         ``top_reset``, ``top_resetregs``, ``top_stress``, ``test-top-init``
10        Throughput, switch cycles, output rate                ``top_perf``
========  ====================================================  ===============================================================================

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
L-3      ``top_reset``, ``htd_top`` assertions         ``c_reset_decoding``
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

The default build of the top-level testbench is built with ``--coverage-line --coverage-user`` and the bind file, and ``make test`` runs its tests on that binary. ``make coverage`` measures every test of section 1 on it except ``top_smoke``, ``top_gate``, ``top_ber`` and ``top_table``. Where the test target of a test passed and its data is newer than the binary, the run of ``make test`` is taken as it is, because the same binary, test and seed would repeat it exactly. Every other test, ``top_long`` among them, is run by ``make coverage`` itself. The reduced builds elaborate no line or branch point that the default build lacks, so they are not measured. CI runs the target after ``make test``, and ``make -j2 coverage`` runs two tests at a time.

The figures come from the standard tools. ``verilator_coverage`` merges the runs and writes the line and branch points in lcov's trace format (``--write-info``), and ``lcov --branch-coverage --summary`` totals the files of ``rtl/``. Verilator 5.052 writes one ``DA`` record for each source line that carries a point, with the highest count among its points, so a line is covered when any point on it was hit. A line that carries more than one point also gets one ``BRDA`` record for each of them. These records are the branch figure. Most of them are arms of if statements and ``?:`` operators, and the rest are statement blocks that share a line with another point. An arm that is alone on its line, such as a case item, counts among the lines only. Verilator keeps separate points in each instance of a module that it specialises by parameter. The branches of ``htd_acs_r4`` therefore count once in the forward and once in the backward recursion.

The cover points are counted from ``verilator_coverage --annotate-points`` over the ``user`` points. It lists every point with the name of its cover statement and marks it with ``+`` once it was hit. The names are compared with the cover-point rows of section 3, which are the rows that start with a ``c_`` name.

``make coverage`` fails when a run failed or left no data, when lcov prints a line that is not expected or leaves out a figure, when lines or branches fall below 90 %, and when a cover point of section 3 was not hit or a cover statement is missing from section 3. It prints the figures on one line (for example ``coverage: lines 100.0 % (1575 of 1575), branches 96.5 % (871 of 903), cover points 98 of 98``), followed by one line for each cover point missed or missing from the plan. The lcov summary is kept in ``build/cov/summary.txt`` and the annotated sources in ``build/cov/annotate``. There a line starts with ``%`` when none of its points was hit and with ``~`` when only some were.

4.2 Exclusions
--------------

Code is left out with the Verilator pragmas ``/* verilator coverage_off */`` and ``/* verilator coverage_on */``, and each ``coverage_off`` carries its reason on the same line. Verilator creates no point between the two, so the code is absent from every figure. Only code that cannot be reached or that serves assertions alone is excluded. Because excluded code has no point, a coverage run cannot show that an unreachable arm was taken.

The exclusions are listed in the table below.

====================  ===============================================  ===========  ============================================================================
File                  Code                                             Kind         Reason
====================  ===============================================  ===========  ============================================================================
``htd_bank_net.sv``   Function ``banks_distinct``                      Assertions   Only the bank-collision assertions call it, and its arm runs only when two SISOs share a bank, which those assertions report as an error
``htd_llr_r4.sv``     Assertion section under ``ifndef SYNTHESIS``     Assertions   Its range checks take their failing arm only when a normalised metric leaves its range
``htd_iter_ctrl.sv``  Default arm of the unique case over ``state_r``  Unreachable  Each of the four values of the two-bit state has its own arm
``htd_out_crc.sv``    Default arm of the case over ``table_state_r``   Unreachable  Both values of the one-bit table state have their own arm
====================  ===============================================  ===========  ============================================================================

4.3 Tool limits
---------------

Verilator 5.052 does not count an if arm whose body is a ``return`` in a function. Such an arm reports zero hits although it ran, which the enclosing block count minus the else count shows. The two saturation arms of ``sat_v`` in ``htd_siso`` are of this kind. They are not excluded and stay in the figures as missed. ``get_coverage()`` returns 0 and ``binsof`` is ignored, so the cover points use ``cover property`` only.

lcov 2.3 applies its exclusion markers (``LCOV_EXCL_LINE``, ``LCOV_EXCL_START`` and the like) only to files that it takes for C, C++, Perl, Python or Java. It ignores them in SystemVerilog sources, so the exclusions use Verilator's pragmas instead.

4.4 Results
-----------

The figures below were measured with ``make coverage`` in a full ``.ci/run`` on the default build, after the exclusions of section 4.2. Since the SISO takes its position on a port, Verilator no longer specialises it per instance, so its points count once rather than once in each of the sixteen SISOs, and the branch total fell from 4217 to 903.

========================  ==============================  ========
Measure                   Result                          Target
========================  ==============================  ========
Lines of ``rtl/``         1575 of 1575 (100.0 %)          90 %
Branches of ``rtl/``      871 of 903 (96.5 %)             90 %
Cover points hit          98 of 98                        98
========================  ==============================  ========

The 32 branch records still missed are listed below. A point whose lines span two source lines gives a record on each.

* ``htd_acs_r4.sv`` lines 57 to 91, 28 records. These are the arms of ``if (FORWARD)`` in ``edge_state`` and ``edge_branch`` and the branches inside them. ``FORWARD`` is a parameter, so the forward instance never takes the else arm and the backward instance never takes the if arm. No stimulus reaches them.
* ``htd_siso.sv`` lines 74 and 75, 2 records. These are the saturation arms of ``sat_v``, which run but are not counted (section 4.3).
* ``htd_iter_ctrl.sv`` line 440, 1 record. This is the saturation of the 32-bit idle and decode counters, which needs 2^32 cycles without a block start.
* ``htd_ram_2p.sv`` line 226, 1 record. This is the bit mask of the behavioural model's write, which the decoder never clears. The HARQ working buffers clear it, but their runs are measured with ``make coverage-harq``, which counts only ``rtl/htd_harq_*``.

5 Formal Proofs
===============

SymbiYosys proves at reduced sizes the properties that simulation misses most easily: order, exclusive ownership, nothing lost or duplicated, and progress within a bound. The harnesses in ``dv/formal`` instantiate the RTL units or bind to them and never change them. Every property is an immediate assertion or a clocked ``assert property`` of one expression over registered state. The harnesses read ``HTD_P_MAX`` and ``HTD_L_MAX`` from the command line of their task, so the unit under proof is the shipped RTL at that size.

``make formal`` runs every task of every ``htd_fv_*.sby`` file, except the two HARQ bmc tasks of section 7.4 that run in ``make formal-long`` (the bmc runs that the unbounded proofs without fairness subsume), in its own directory under ``build/formal`` and passes only when every task reports PASS. A failed, undecided or crashed task fails the target, and so does a task that runs past ``FORMAL_TIMEOUT`` (5400 s). Under ``make -j`` the tasks listed in ``FORMAL_FIRST`` of ``dv/formal.mk``, the slowest ones, start first. A prove task is unbounded: it closes either by property-directed reachability (``abc pdr``) or by k-induction (``smtbmc`` with Yices), whose depth is the length of the induction step. A cover task searches from reset up to its depth and passes when every cover statement of the harness was reached, which shows that the assumptions leave the proved behaviour possible.

5.1 Proof tasks
---------------

The table lists every task with its sizes, its engine and its run time. The times were measured with ``make -j2 formal`` on an 8-core machine that other jobs were also loading, and the decoder tasks took 13 minutes (21 CPU-minutes).

========================  ========================  ======================  ======  ======================================================================
Task                      Sizes                     Engine and depth        Time    Content
========================  ========================  ======================  ======  ======================================================================
``dec-p2``                P_MAX 2, L_MAX 64         abc pdr                 195 s   Every started job is decided within its bound, one job decodes at a time, drain records, aborts, writes before the hand-over
``dec-p4``                P_MAX 4, L_MAX 64         abc pdr                 334 s   As ``dec-p2``
``fifo-depth3``           DEPTH 3                   abc pdr                 2 s     Order and occupancy of ``htd_fifo``
``fifo-depth4``           DEPTH 4                   abc pdr                 3 s     As ``fifo-depth3``
``flow_take-p2``          P_MAX 2, L_MAX 64         k-induction, depth 3    2 s     Post to the take by ingest (section 5.2), ``HOLD_MAX`` = 343
``flow_take-p4``          P_MAX 4, L_MAX 64         k-induction, depth 3    2 s     As ``flow_take-p2``, ``HOLD_MAX`` = 647
``flow_take-cover4``      P_MAX 4, L_MAX 64         cover, depth 24         2 s     A post behind a full queue is taken
``flow_load-p2``          P_MAX 2, L_MAX 64         k-induction, depth 8    39 s    Take to the loaded context (section 5.2)
``flow_load-p4``          P_MAX 4, L_MAX 64         k-induction, depth 8    153 s   As ``flow_load-p2``
``flow_load-cover2``      P_MAX 2, L_MAX 64         cover, depth 28         5 s     A taken job is loaded
``flow_start-p2``         P_MAX 2, L_MAX 64         k-induction, depth 3    6 s     Loaded head with room to its start (section 5.2)
``flow_start-p4``         P_MAX 4, L_MAX 64         k-induction, depth 3    9 s     As ``flow_start-p2``
``flow_start-cover2``     P_MAX 2, L_MAX 64         cover, depth 64         99 s    A head starts after it waited with room
``flow_out-p2``           P_MAX 2, L_MAX 64         k-induction, depth 3    5 s     Decision to the status word (section 5.2)
``flow_out-p4``           P_MAX 4, L_MAX 64         k-induction, depth 3    5 s     As ``flow_out-p2``
``flow_out-cover2``       P_MAX 2, L_MAX 64         cover, depth 28         11 s    A status word follows another block
``net-p4``                P_MAX 4, L_MAX 64         abc pdr                 4 s     No two SISOs access one sub-bank in one cycle, for any schedule
``net-p8``                P_MAX 8, L_MAX 64         abc pdr                 9 s     As ``net-p4``
``net-p16``               P_MAX 16, L_MAX 64        abc pdr                 44 s    As ``net-p4``
``net-cover4``            P_MAX 4, L_MAX 64         cover, depth 24         3 s     Interleaved reads and writes reach the memories
``queue-p16``             P_MAX 16, L_MAX 384       abc pdr                 337 s   Order, occupancy and contents of the descriptor queue
``regs-es1``              Full size, early stop     abc pdr                 2 s     Shadow descriptor, posts and aborts of the register file
``regs-es0``              Full size, no early stop  abc pdr                 2 s     As ``regs-es1``
========================  ========================  ======================  ======  ======================================================================

5.2 Job completion
------------------

A job passes five stages from its accepted post to its status word, and each stage has its own progress proof. Each proof follows one job, which a free input picks, counts the cycles since the job entered the stage and asserts that the count never exceeds the stage's bound. The conditions under which a bound holds are assumptions of the harness and are listed with it. Every proof also holds helper invariants, which tie a ranking measure or the stage's queues to the state of the design, and the prover checks them like any other assertion.

The table gives the stages in order, with their bounds at ``HTD_L_MAX`` = 64 for ``HTD_P_MAX`` = 2 and 4.

===================================  =====================  ============  =====================================================================
Stage                                Harness                Bound         Conditions
===================================  =====================  ============  =====================================================================
Post to the take by ingest           ``htd_fv_flow_take``   1376, 2592    Ingest opens the block of a taken job within ``HOLD_MAX`` cycles, the load bound of the same size
Take to the loaded context           ``htd_fv_flow_load``   343, 647      TVALID is high at least once in every two cycles. Every block is framed as its descriptor says, with TUSER on its first beat only and TLAST on its last counted beat only. Decode reads the LLR buffer for at most two cycles in a row and at least six cycles apart. Cycles in which only room in the LLR ring or the loaded queue holds back the open are not counted
Loaded head with room to its start   ``htd_fv_flow_start``  1168, 1168    The loaded queue holds its head until decode pops it. Room means hard-decision lines and a drain slot for the head
Start to the stop decision           ``htd_fv_dec``         1168, 1168    None
Decision to the last data word       ``htd_fv_flow_out``    108, 172      TREADY is high at least once in every two cycles
Decision to the status word          ``htd_fv_flow_out``    109, 173      As above
===================================  =====================  ============  =====================================================================

The bounds chain from one stage to the next. The take proof assumes the hold that the load proof shows, because both take the load bound from ``htd_fv_flow_bounds``. The start proof counts from the cycle in which the drain has room for the head, and the output proof bounds the time until the packer sends the status word and frees the record's lines and drain slot. The proofs show more than the bounds:

* A free ingest takes the queue head in the same cycle, and a posted job waits out at most three free cycles, one for each job ahead of it.
* Once the loaded head has room it keeps it until it starts, and an idle decoder starts it at once.
* Every data word of a block has left when its status word reaches the head of the output queue.

The bounds come from the ranking measures of the proofs and are safe rather than tight. The load measure charges every body beat its worst gap of five cycles, although most beats follow one cycle apart, and the output measure charges two cycles for each slot of the packer and two for each word.

5.3 Abstractions and limits
---------------------------

Two harnesses cut a signal to a free input, which the prover may drive with any value in any cycle, so each proof covers more behaviour than the design has.

* ``htd_fv_flow_take`` cuts ``open_now`` of ``htd_ingest``, the open of the held job's block. Its fairness assumption bounds the hold, and the load proof bounds the open itself.
* ``htd_fv_flow_start`` cuts the CRC result of ``htd_dec_core``, so an early stop may follow any natural half-iteration. The SISO results and the LLR rows are free inputs, as in the decode proof.

Some assumptions name the design's own state: the framing rule reads the beat count of ingest, and the take fairness reads the slot that holds the taken job. The load proof covers well-framed streams only. The framing rules of the interface specification, section 3.3, are covered by ``top_framing``, ``top_random`` and ``top_stress``. The load, start and output proofs run the build with early stop (``EARLY_STOP_EN`` = 1), which holds the CRC seed unit and the CRC table. The load bound leaves out cycles without room in the LLR ring or the loaded queue. Decode frees that room as it starts and ends jobs, which the start and decode proofs bound.

5.4 Concurrent assertions in simulation
---------------------------------------

Every proved property is also written as a concurrent assertion for Verilator, and ``test-formal-sva`` in ``make test`` runs both forms, the helper invariants in their immediate form only. ``tb_formal_sva`` drives every harness with random legal stimulus at the full sizes (``HTD_P_MAX`` = 16, ``HTD_L_MAX`` = 384) for 60,000 cycles, with a reset in mid-traffic, on the seed that ``FORMAL_SVA_SEED`` sets. The assumptions of the harnesses are checked as assertions there, so a stimulus that breaks a fairness condition fails the test. The stage harnesses run with ``HOLD_MAX`` = 400 and with TVALID and TREADY low for at most one cycle in a row, and the two ingest harnesses take blocks of K up to 512.

A concurrent property passes when its cover fired at least once, so that it was evaluated non-vacuously, and it never failed. An immediate one passes when it was checked and never failed. The count line reads ``166 passed, 0 failed``. The concurrent form of the load bound is clocked by ``@(posedge i_clk iff !excused)``, so it leaves out the same uncounted cycles as the proof.

6 Gate-Level Checks
===================

``make pnr`` lays out ``htd_top`` at ``HTD_P_MAX`` = 2 and ``HTD_L_MAX`` = 64, with ``htd_siso`` hardened as a block and placed twice, and then checks the routed top netlist (``6_final.v``) with the routed block netlist under it in two ways. Both also take any other netlists of that size through ``GL_NETLIST`` and ``GL_BLOCK_NETLIST``, and the preparation checks the cells of both.

``gl-sim`` runs ``top_gate`` of the class testbench on the netlist, bit-exact against the reference model. Verilator cannot compile the cell library's Verilog models, so Yosys reads the standard-cell Liberty file with the cell functions, flattens the netlist into generic gates and drops the fill, decap, tap and antenna cells. The SRAM macros are simulated by models of their own in ``syn/gl``. Before the run, the flip-flops of the generic netlist are compared in Icarus with the cell models of the PDK over random clock, data and reset sequences, and the SRAM models with the PDK's behavioural macro models.

``gl-xreset`` simulates the netlist in Icarus with the PDK's cell models and ``-gno-specify``, started from unknown values with no initial statement. Reset is held low for several cycles with the clock running, an APB read, an input beat and output ready held active. During reset, ``o_llr_tready``, ``o_hd_tvalid``, ``o_pready`` and ``o_irq`` must be 0. After reset, ``o_llr_tready``, ``o_hd_tvalid``, ``o_hd_tlast``, ``o_hd_tuser``, ``o_pready``, ``o_pslverr`` and ``o_irq`` must each be 0 or 1 in every cycle checked, and a read of ``ID`` must return its value. The check lists every output with its value and fails on any X or Z.

On the netlists of the second hierarchical run of ``make pnr``, ``gl-sim`` passed with 39 checks and no failure, after the flip-flop comparison (60,001 comparisons, no mismatch) and the SRAM model comparison (100,000 comparisons, no mismatch). ``gl-xreset`` passed with 26 checks, every control output 0 or 1 in every cycle checked. Those netlists miss the timing criterion of ``make pnr`` at the top level, so the checks stand for function only.

``make pnr-harq`` lays out ``htd_harq_top`` flat at ``STORE_CAP`` = 65,536 (4,096 groups) with ``K_MAX`` at its full 6144, and checks the routed netlist in the same two ways with ``gl-sim-harq`` and ``gl-xreset-harq``. Both take any other netlist of that size through ``GL_HARQ_NETLIST``. ``gl-sim-harq`` runs ``harq_smoke`` of the HARQ testbench, built at the laid-out ``STORE_CAP`` and ``K_MAX``, bit-exact against the HARQ model. Its NEW jobs write their regions back, and its COMBINE jobs restore the same regions from the store and write them back again. In ``gl-xreset-harq``, ``o_soft_tready``, ``o_llr_tvalid``, ``o_pready`` and ``o_irq`` must be 0 during reset, and ``o_soft_tready``, ``o_llr_tvalid``, ``o_llr_tlast``, ``o_llr_tuser``, ``o_pready``, ``o_pslverr`` and ``o_irq`` must each be 0 or 1 after it. The SRAM models of both blocks share one single-port and one two-port core, which the SRAM comparison checks through the decoder's macros.

The table lists the gate-level checks of each block with the netlist they last ran on.

==================  ================  ===========================================================  ==============================
Target              Block             Netlist                                                      Result
==================  ================  ===========================================================  ==============================
``gl-sim``          ``htd_top``       Routed, second hierarchical run of ``make pnr``              Passed, 39 checks
``gl-xreset``       ``htd_top``       Routed, second hierarchical run of ``make pnr``              Passed, 26 checks
``gl-sim-harq``     ``htd_harq_top``  Synthesized in the ``make pnr-harq`` flow (``1_2_yosys.v``)  Passed, 40 checks, 8,048 lanes
``gl-xreset-harq``  ``htd_harq_top``  Synthesized in the ``make pnr-harq`` flow (``1_2_yosys.v``)  Passed, 26 checks
``gl-sim-harq``     ``htd_harq_top``  Routed (``6_final.v``)                                       Not run, layout in progress
``gl-xreset-harq``  ``htd_harq_top``  Routed (``6_final.v``)                                       Not run, layout in progress
==================  ================  ===========================================================  ==============================

7 HARQ Soft-Buffer Manager
==========================

7.1 Environment and tests
-------------------------

The HARQ testbench in ``dv/harq_tb`` drives ``htd_harq_top`` through an APB4 driver, an input-stream driver with random gaps and framing faults on demand, and an output monitor with random backpressure. An input monitor passes every transferred beat to the bit-exact HARQ model (``dv/model/htd_harq_model.*``, through DPI-C), and a status reader pops ``STATUS``. The reset driver and its length check are those of the decoder testbench. The scoreboard compares every output lane and every status field with the model, calls the model in acceptance order with the ABORT case the status reports, and checks that case against the cycle of the abort and the cycle the block was first presented. Store contents are checked through later COMBINE jobs of the same regions. Stimulus comes from random soft values and from a forward rate matcher written apart from the model (``dv/model/htd_harq_rm.*``, TS 36.212 section 5.1.4.1). Every test runs on a named seed from a random initial register state. The table lists the top-level tests, each a target of ``make test``.

=========================  =========================================================================================================================
Target                     Content
=========================  =========================================================================================================================
``test-harq-smoke``        Short mix of modes on the default build
``test-harq-random``       Constrained-random jobs, modes, regions, OUT_SHIFT, aborts, faults and backpressure
``test-harq-roundtrip``    Noise-free rate matching and dematching for every rv, with fillers, N_cb below K_w and repetition
``test-harq-corners``      K = 40, F > 0, wrap inside a column, E below one column, saturation at both ends
``test-harq-hazard``       A retransmission of a region right behind its first transmission
``test-harq-abort``        An abort in every stage, the queue included, and of tags not in flight
``test-harq-framing``      Framing rules 1 to 4 in mid-traffic, with clean jobs after each
``test-harq-reset``        Resets of 1 to 5 cycles in every stage, an access and a beat in the first cycle after each, posts in cycles 1 to 4
``test-harq-refusal``      Both sides of every descriptor bound, repetition at the smallest accepted N_cb, a post refused while its tag is in flight
``test-harq-passes``       K = 40 and K with R mod 16 from 1 to 7 through prefill, walk, output and write-back
``test-harq-capacity``     Sixteen transport blocks of C = 11 code blocks allocated back to back at the default ``STORE_CAP``
``test-harq-regs``         Register map, access rules, W1C, ``STATUS`` pop, interrupt
``test-harq-perf``         Input rate, output rate, sustained cycles per code block, latency
``test-harq-retransmit``   One region over several rv with refusals between, aborts while a prefill waits and inside a block
``test-harq-reuse``        Buffers and regions left at full scale, then reused with a small N_cb, another K, regions end to end
``test-harq-edges``        Every refusal rule on both sides in each mode, BASE near the field limit, N_cb rounding at the store end
``test-harq-held``         Status FIFO full: reads that must not pop, aborts of ended jobs waiting for room, DISCARD passing a held block
``test-harq-decode``       Posts, aborts and writes at misaligned and aliased addresses, abort of a tag not yet posted, error causes
``test-harq-restart``      Reset with a held first beat, in mid-input, in write-back and prefill, with the FIFO and queue full
``test-harq-boundaries``   Aborts swept cycle by cycle across output start and status push, W1C against events, two jobs ending together
``test-harq-turmoil``      180 random jobs with 16 resets, aborts, framing faults, overlapping regions and backpressure
``test-harq-repeat``       Up to 200 passes over 44 live positions at N_cb = K_Pi + 1, both rails, COMBINE chains back to back, four traffic mixes
``test-harq-writeback``    Aborts placed from T - 1 to past the status entry of a write-back, lone and behind a longer write-back, region read back
``test-harq-order``        Two jobs ending in one cycle, FIFO empty or one short of full, and three held by a full FIFO: entry cycles, pop order
``test-harq-forward``      Two beats on one working-buffer word 0 to 3 idle cycles apart at K = 40, K0_COL 27 to 31, N_cb 65 to 192, store read back
``test-harq-init``         The smoke test from eight random initial states
``test-harq-smoke-cmp0``   Smoke test with the uncompressed store
``test-harq-random-cmp0``  Random test with the uncompressed store
``test-harq-smoke-wbuf3``  Smoke test with three working buffers
``test-harq-smoke-mant8``  Smoke test with ``MANT_W`` = 8
``test-harq-chain``        ``htd_harq_top`` feeding ``htd_top`` over retransmissions, both models bit for bit
``test-harq-walk``         Unit test of the position walk against the walk of the specification
``test-harq-wbuf``         Unit test of the working buffers and the output former
``test-harq-comp``         Unit test of the group compressor and restorer
``test-harq-model``        Self-test of the model against cases worked from the specification
``test-harq-rm``           Self-test of the forward rate matcher
``test-harq-store-bits``   Store macro bits of both store builds
``test-harq-header``       Register header compiled as C99 and C++, every symbol against the package and the specification
=========================  =========================================================================================================================

7.2 Cover points
----------------

The cover points below are ``cover property`` statements in ``dv/cov/htd_harq_cover.sv``, bound into ``htd_harq_top`` in the coverage build. Status words and posts are decoded from the ports. The store hazard, the status FIFO and the store arbiter are read from the design.

=============================  ==============================================================
Cover point                    Event
=============================  ==============================================================
``hc_mode_new``                Status word of a NEW job
``hc_mode_combine``            Status word of a COMBINE job
``hc_mode_discard``            Status word of a DISCARD job
``hc_abort_before_output``     ABORT = 1
``hc_abort_in_output``         ABORT = 2
``hc_abort_in_writeback``      ABORT = 3
``hc_status_framing``          FRAMING set
``hc_status_sat``              SAT set
``hc_status_read_empty``       Read of ``STATUS`` with the FIFO empty
``hc_post_accepted_k_min``     Post accepted with K = 40
``hc_post_accepted_k_max``     Post accepted with K = ``K_MAX``
``hc_post_fillers``            Post accepted with F > 0
``hc_post_repetition``         Post accepted with E above N_cb
``hc_post_ncb_below_kw``       Post accepted with N_cb below K_w
``hc_post_refused``            Post refused
``hc_queue_four``              Queue level 4
``hc_soft_waits``              An input beat waits for ``o_soft_tready``
``hc_soft_clip``               An input beat with a lane of -32 is taken
``hc_llr_waits``               An output beat waits for ``i_llr_tready``
``hc_llr_tail_waits``          A tail beat waits for ``i_llr_tready``
``hc_llr_full_rate``           64 output beats in 64 consecutive cycles
``hc_store_hazard_hold``       A prefill is held by an overlapping pending write-back
``hc_status_fifo_full``        The status FIFO is full and a finished job waits
``hc_store_both_requests``     Prefill and write-back ask for the store in one cycle
=============================  ==============================================================

Two cover statements inside ``htd_harq_wbuf_acc`` are not among these points. ``c_forward_write`` and ``c_forward_hist2`` mark the youngest and the oldest forwarding source of the accumulate pipeline, and ``test-harq-wbuf`` counts all three sources with its own checks. ``make coverage-harq`` reads only the ``hc_`` points.

The pipeline forwards only the shared words of sub-blocks 1 and 2 (HARQ microarchitecture, section 3). From the ports a source is reached when one input beat ends with the sub-block 1 value of an element and the next beat starts with the sub-block 2 value of the same element. The idle cycles between the two beats select the source: none for the write stage, one for the first history word and two for the second (``c_forward_hist2``). The job below does this with values 7 and 8 on row 1 of column 16 (bank 1).

=============  ==========================================
Field          Value
=============  ==========================================
K, F           40, 0
E              16 (two beats)
N_cb           192
K0_COL         29
MODE, STORE    NEW, 0
Input timing   ``i_soft_tvalid`` low for two cycles between the beats
=============  ==========================================

A simulation of ``htd_harq_top`` with this job counted one forward from each source for gaps of 0, 1 and 2 cycles and none for a gap of 3. ``test-harq-forward`` runs jobs of this kind from the ports and reached ``c_forward_hist2`` 168 times in a coverage run of that test alone. In the merged coverage of a full ``.ci/run``, the HARQ top-level tests reached ``c_forward_write`` 2,164 times and ``c_forward_hist2`` 762 times.

No input reaches a forward of a sub-block 0 word, so that channel has none. The walk accumulates a sub-block 0 position again only after a whole pass of the circular buffer. The descriptor checks leave at least 44 non-NULL positions in a pass (HARQ specification, section 7.3), and a request carries at most the eight values of one beat, so the two requests are at least five apart, past the three that forwarding spans. The assertion ``a_single_no_repeat`` checks the rule in every HARQ test, and ``test-harq-wbuf`` keeps sub-block 0 elements out of the three requests after each access.

The findings of the HARQ design review are covered as the table shows.

=======  ==============================================================  ============================================
Finding  Tests                                                           Cover points
=======  ==============================================================  ============================================
H-1      ``test-harq-chain``, ``test-harq-abort``                        ``hc_abort_before_output``
H-2      ``test-harq-passes``, ``test-harq-walk``, ``test-harq-perf``    None
H-3      ``test-harq-capacity``                                          None
H-4      ``test-harq-refusal``, ``test-harq-wbuf``                       ``hc_post_refused``, ``hc_post_repetition``
H-5      ``test-harq-store-bits``                                        None
=======  ==============================================================  ============================================

7.3 Code coverage
-----------------

``make coverage-harq`` (part of ``make coverage``) measures every test of the default HARQ build, which is built with line, branch and user coverage, and reports the figures of ``rtl/htd_harq_*`` from ``verilator_coverage`` and lcov. It fails below 90 % of lines or branches and when a cover point of section 7.2 was missed or is missing from that section. The generic wrappers are measured with the decoder. As in section 4.1, a run that a passed test target of ``make test`` made on the same binary is taken as it is.

7.4 Formal proofs
-----------------

SymbiYosys proves the HARQ properties at reduced sizes (``HTD_HARQ_K_MAX`` = 64 or 128, ``HTD_HARQ_STORE_CAP`` = 1024, ``WBUF_N`` = 2). The harnesses in ``dv/formal`` bind only to the ports of the units they hold, and every port on the other side is a free input that follows the stage protocol of the microarchitecture document. A prove task closes by property-directed reachability (``abc pdr``) or by k-induction (``smtbmc`` with Yices or Bitwuzla) and is unbounded. The k-induction tasks carry invariants of the harness over the state of the unit (the ``a_state_*``, ``a_window_*``, ``a_follow_*``, ``a_bound_*`` and ``a_inv_*`` assertions), which make their property inductive, and they run as concurrent assertions in ``test-harq-formal-sva`` like every other property. The hazard and status groups are proved twice, with the fairness assumptions of the job harness (a unit ends within 12 cycles of its start and the status FIFO stays full for at most 4 cycles) and without them. Only the upper limits on how long a job can be overtaken in output or write-back need fairness, because a post is refused while its tag is still held. A bmc task checks its group from reset up to the depth given in the table, without those invariants. Without them ``abc pdr`` reached no verdict on the hazard and status groups in 30 minutes each (frames 9 and 14, about 11 CPU-minutes each on a busy machine), so their bmc tasks stay in ``make formal-long``. A cover task reaches every cover statement of its harness.

The table lists every task. All run in ``make formal`` except the two that the table places in ``make formal-long``. The times of the job harness were measured with two tasks at a time on an 8-core machine whose load average stayed near 20 from a layout run, and the tasks of the other harnesses were not timed in that run. The two bound tasks and the cover task of the job harness were timed later on the same machine, which other runs at a higher priority kept busy, so their times are CPU times.

==========================  =====  ===============================  ===========  ========================================================================================================================
Task                        K_MAX  Engine and depth                 Time         Content
==========================  =====  ===============================  ===========  ========================================================================================================================
``harq_job-hazard``         64     k-induction, depth 3             360 s        No COMBINE prefill starts over the region of an earlier job whose write-back is pending, with fairness
``harq_job-hazard_free``    64     k-induction, depth 3             77 s         As ``harq_job-hazard``, without fairness
``harq_job-hazard_bmc``     64     abc bmc3, depth 18               452 s        As ``harq_job-hazard``, without fairness, in ``make formal-long``
``harq_job-buffers``        64     abc pdr                          25 s         No two stage units hold one working buffer, buffers in range, starts only to idle units
``harq_job-status``         64     k-induction, depth 3             424 s        Only valid descriptors accepted, no tag reused in flight, one status word per accepted job, status fields, with fairness
``harq_job-status_free``    64     k-induction, depth 3             122 s        As ``harq_job-status``, without fairness
``harq_job-status_bmc``     64     abc bmc3, depth 20               843 s        As ``harq_job-status``, without fairness, in ``make formal-long``
``harq_job-bound``          64     k-induction, depth 3             166 s        The status word of a job follows its post within 79 cycles, units within 2 cycles, FIFO full for at most 2 (section 7.4.1)
``harq_job-bound_paced``    64     k-induction, depth 3             158 s        As ``harq_job-bound`` within 325 cycles, units within 12 cycles, FIFO full for at most 4
``harq_job-cover``          64     cover, depth 40                  23 s         A COMBINE prefill after an overlapping write-back, one beside a pending write-back, an aborted job's status, every stage limit of section 7.4.1, units within 2 cycles
``harq_ingest-runs64``      64     abc pdr                                       Accumulate runs: banks apart, rows below R, one word for sub-blocks 1 and 2 in a bank, at most eight lanes
``harq_ingest-runs128``     128    abc pdr                                       As ``harq_ingest-runs64``
``harq_ingest-placed64``    64     k-induction (Bitwuzla), depth 4               Every enabled lane is a non-NULL position below N_cb
``harq_ingest-placed_bmc``  64     abc bmc3, depth 18                            As ``harq_ingest-placed64``
``harq_ingest-values64``    64     k-induction, depth 3                          The enabled lanes of a job add up to its received count
``harq_ingest-values_bmc``  64     abc bmc3, depth 18                            As ``harq_ingest-values64``
``harq_ingest-cover``       64     cover, depth 30                               Region-1 runs, a split beat, a whole job, a walk past N_cb
``harq_out-stream``         64     abc pdr                                       Beats only inside a job, one block per job, done after the tail, held beats, zeroed aborted blocks
``harq_out-flags``          64     k-induction, depth 3                          3 ceil(K/16) + 1 beats with TUSER on the first and TLAST on the last, first-beat report, zero padding
``harq_out-flags_bmc``      64     abc bmc3, depth 32                            As ``harq_out-flags``
``harq_out-bound``          64     k-induction, depth 12                         Done within 46 cycles of the start
``harq_out-cover``          64     cover, depth 40                               Blocks of K = 40 and 64, a zeroed block, a stalled tail beat
``harq_regs-shadow``        64     k-induction, depth 4                          Shadow descriptor from APB writes only, post and abort decode, post answers
``harq_regs-whole``         64     k-induction, depth 3                          A posted descriptor reaches accumulate whole, with the fields derived from it
``harq_regs-whole_bmc``     64     abc bmc3, depth 26                            As ``harq_regs-whole``
``harq_regs-cover``         64     cover, depth 40                               A post reaches accumulate after the shadow was rewritten, a full queue
==========================  =====  ===============================  ===========  ========================================================================================================================

The bounds hold under assumptions of their harnesses. For ``harq_job-bound`` and ``harq_job-cover`` every stage unit gives its done pulse within two cycles of its start and the status FIFO is never full for more than two cycles in a row, and for ``harq_job-bound_paced`` within twelve and four. For ``harq_out-bound`` TREADY is high at least once in every two cycles.

7.4.1 Status bound
~~~~~~~~~~~~~~~~~~

The status bound of the job controller is the sum of limits on how long a job stays in each stage. The limits follow from the stage protocol (microarchitecture document, section 2), the working buffers (microarchitecture document, section 3), the store hazard and the write-back hold (interface specification, sections 6.3 and 7.4, and microarchitecture document, section 4), the four-entry queue (interface specification, section 7.3) and the status FIFO (interface specification, section 7.5). Every stage unit gives its done pulse within D cycles of its start, and the status FIFO is never full for more than F cycles in a row. A unit starts in the cycle after its job enters the stage, except a prefill, which starts in the cycle its job enters or once the store hazard has cleared. With ``WBUF_N`` = 2 at most two jobs hold a working buffer from the take out of the queue to the end of their write-back (or to their status word, for a job without one). A job in accumulate or output that holds a buffer therefore has at most one other holder beside it, which rules out most of the waits that the limits could otherwise add up. The proof covers ``WBUF_N`` = 2 only.

A limit counts the cycles from the first cycle of a job in a stage to the cycle in which it leaves, so the job spends at most the limit plus one cycle there. For the queue head the count starts after the last take, or after the queue was last empty. The table gives the limits for F ≤ D.

==============================  ====================  ============  ==============  =================================================================================================================
Stage                           Limit                 D = F = 2     D = 12, F = 4   Slowest case
==============================  ====================  ============  ==============  =================================================================================================================
Write-back                      2D + 1 + F            7             29              A COMBINE prefill taken as the job enters holds its start for D + 1 cycles, the unit takes D, the status word waits F
Output, moving on               D + F                 4             16              With both buffers held, no prefill can hold the write-back job ahead, whose status word enters within D + F
Output, ending there            D + 2F + 1            7             21              An abort stops the move in the cycle the write-back job leaves, after D + F, and F full cycles follow
Accumulate                      max(D, F) + F + 1     5             17              The output job ahead waits for a write-back job that has already ended, because it holds no buffer, and is then aborted
Accumulate, DISCARD job         D + 3F + 2            10            26              Its status word follows those of the output and write-back jobs, each after F full cycles
Prefill                         4D + 3                11            51              A COMBINE prefill waits for the write-back of the job that has just started accumulate (3D + 2), then starts and takes D
Queue head                      4D + 3                11            51              Prefill frees within its limit, and the other buffer holder gives its buffer back within 4D + 3 of the last take
==============================  ====================  ============  ==============  =================================================================================================================

For F above D some limits take another of their cases, and the parameters of the harness give every limit for any D and F. The followed job is posted behind at most three queue entries, so it is taken after at most four waits of the queue head, each with its take cycle, and enters prefill at most 1 + 4 (11 + 1) = 49 cycles after its post. Each later stage adds its limit and one cycle for the move. The path through write-back is the longest, and the bound is the following sum.

=======================================================================  ==============  ==========  ==============
Term                                                                     Cycles          D = F = 2   D = 12, F = 4
=======================================================================  ==============  ==========  ==============
Post to prefill, four waits of the queue head and four takes             16D + 17        49          209
Prefill and the move to accumulate                                       4D + 4          12          52
Accumulate and the move to output                                        D + F + 2       6           18
Output and the move to write-back                                        D + F + 1       5           17
Write-back to the status word                                            2D + 1 + F      7           29
Total                                                                    24D + 25 + 3F   79          325
=======================================================================  ==============  ==========  ==============

The paths that end in output or accumulate take at most 74 and 71 cycles at D = F = 2. The slowest case known is a chain of six COMBINE jobs of one region with STORE = 1, the followed job last, posted in the cycle the first one starts accumulate. Each later job starts its prefill one cycle after the write-back before it has ended (4D + 4 cycles per job), and a later COMBINE prefill holds the write-back of the followed job once, which gives 24D + 23 + F cycles (73 at D = F = 2). The sum is 2F + 2 cycles above it, mostly because the limits of accumulate and output each allow a wait for the status FIFO that the chain never has. Every stage limit is reached from reset at D = F = 2 (the ``c_limit_*`` cover statements of ``harq_job-cover``), but not all of them by one job, and no run has reached the bound itself.

The harness keeps the stays of the jobs in prefill and accumulate and the wait of the queue head, next to the stays of output and write-back that the age window already uses. For the job in each stage it computes an upper bound on the cycles left until the job leaves, from its unit count, the run of full FIFO cycles and the bounds of the jobs ahead of it, and for every buffer holder a bound on the cycles until it gives its buffer back. The assertions ``a_bound_wb``, ``a_bound_out``, ``a_bound_acc``, ``a_bound_pre`` and ``a_bound_take`` state that the stay plus the cycles left never exceed the limit of the stage. ``a_bound_yield`` states that a write-back waits to start only while a COMBINE prefill that is not done sits in prefill, and ``a_bound_follow`` that the wait of the followed job never exceeds the limits of the stages it has passed plus its stay in the present one (in the queue, one wait of the head for each entry still ahead). Each bound falls by at least one in every cycle, so these assertions are inductive together with the ``a_state_*``, ``a_window_*`` and ``a_follow_*`` invariants, and k-induction closes at depth 3. ``a_status_bound`` follows from ``a_bound_follow``. ``harq_job-bound_paced`` proves the same assertions at the limits of the simulation.

Each new assertion was checked against a copy of the harness with one change, at D = F = 2. In every case k-induction failed on the changed assertion. A bmc run from reset to a depth of 24 cycles failed on it as well wherever such a run can reach the changed limit, as the table shows.

==========================================================  ====================  =============  ==========================
Change                                                      Failing assertion     k-induction    bmc from reset
==========================================================  ====================  =============  ==========================
Status bound lowered from 79 to 78 cycles                   ``a_status_bound``    Fails          Not run, needs 80 cycles
Write-back limit lowered by one                             ``a_bound_wb``        Fails          Fails in cycle 12
Output limit lowered by one                                 ``a_bound_out``       Fails          Fails in cycle 12
Output limit of a job moving on lowered by one              ``a_bound_out``       Fails          Fails in cycle 12
Accumulate limit lowered by one                             ``a_bound_acc``       Fails          Fails in cycle 9
Accumulate limit of a DISCARD job lowered by one            ``a_bound_acc``       Fails          Fails in cycle 12
Prefill limit lowered by one                                ``a_bound_pre``       Fails          Fails in cycle 7
Queue head limit lowered by one                             ``a_bound_take``      Fails          Fails in cycle 7
Limit of the followed job in write-back lowered by one      ``a_bound_follow``    Fails          Not run, needs 72 cycles
Waiting write-back allowed only beside a busy prefill unit  ``a_bound_yield``     Fails          Fails in cycle 12
==========================================================  ====================  =============  ==========================

A bmc failure in an early cycle comes from a job whose bound of cycles left reaches the limit as it enters the stage. The cover statements show in addition that the stays themselves reach every stage limit.

``test-harq-formal-sva`` in ``make test`` runs every property of the four harnesses in both forms in Verilator at the full sizes for 60,000 cycles, with a reset in mid-traffic, on the seed that ``HARQ_FORMAL_SVA_SEED`` sets. The assumptions run as assertions there. Where a proof follows one job or one tag, the concurrent form follows every tag at once. The stage units answer after one to twelve cycles, and the status FIFO is full for at most four cycles in a row, so the status bound checked there is 325 cycles (D = 12, F = 4), the bound of ``harq_job-bound_paced``. The count line reads ``105 passed, 0 failed``.

7.5 Mutants
-----------

Rows M33 to M63 of ``dv/mutants/mutants.tsv`` are the HARQ block's deliberate test bugs, drawn by ``dv/mutants/draw.sh -b harq``. Each names the unit test of its file where one exists, and otherwise the shortest top-level HARQ test whose coverage run executes the line. Rows M42 and M63 survive and are waived in ``dv/mutants/waivers.tsv`` with their reasons.
