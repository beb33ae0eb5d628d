==========================
Hull-TDEC Design Review
==========================

1 Scope
=======

The architecture was reviewed before any RTL was written, and a second review of the plan followed. Reviewers worked concrete cases through the plan and reported only faults they could show. Each row gives the failing case, its severity, the fix now in the design or the reason for none, and the test or run that covers it. Every test named as a cover runs in ``make test`` and every proof in ``make formal``, unless the row says otherwise. ``make synth``, ``make synth-harq`` and ``make pnr`` run outside CI.

2 Findings of the first review
==============================

The table lists the findings of the first review.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Cover
   * - DR-1
     - Alpha 1020 and a true 1030 stored as 6 give an LLR of +1014 instead of -10 when modulo values are summed in a wider modulus.
     - High
     - The LLR unit subtracts state 0 from every alpha and beta modulo 1024 and sums in plain signed arithmetic (specification section 7.7).
     - ``top_wrap`` (metrics wrapping inside windows, bit-exact), LLR-unit range assertion in ``htd_llr_r4``
   * - DR-2
     - A start vector of (0, -384, ...) with V = 127 and parity 31 gives candidate differences of 542 to 669, so the path from the start state loses.
     - High
     - V and the a-priori word are 7 bits (-63 to 63), bounding the spread at 282 and candidates at 470. The start vector is (0, -128, ...), within 504.
     - ``test-metric-bound``, ``top_wrap``, candidate-difference assertion in ``htd_acs_r4``
   * - DR-3
     - A block whose last beat lacks TLAST, with resynchronisation on TLAST, discards the next block, and the last job never completes.
     - High
     - The descriptor's K sets the block length and TLAST is only checked. The second review extended this with a first-beat marker (FR-1).
     - ``top_framing`` (missing, early and late TLAST in mid-traffic)
   * - DR-4
     - Job 7 ends at T and job 8 starts at T. An abort meant for job 7 lands at T+1 and kills job 8.
     - High
     - An abort names a job tag and acts only while that job is in decode. Otherwise it sets ``ERROR.MISSED``.
     - ``top_abort`` (abort at a job's end, stale and unknown tags, abort while a different-K job is queued)
   * - DR-5
     - With two fixed LLR halves, the sequence 6144, 1024, 6144 idles the SISOs about 400 cycles while the third block loads.
     - High
     - The LLR buffer is one 256-row memory per bank with block slots allocated as a ring, so three K = 6144 blocks fit. Switch and starved cycles are counted apart.
     - ``top_perf`` (6144, 1024, 6144 measured at 25 switch cycles)
   * - DR-6
     - The sequence 6144, 40 (CRC stop after one half-iteration), 48 waits about 130 cycles for hard-decision space, and 1-bit sub-banks would drain at 16 cycles per word.
     - High
     - The hard-decision buffer is a flip-flop ring read 32 bits per cycle, sized for three K = 6144 blocks (FR-3).
     - ``top_perf`` (6144, 40 with CRC stop, 48 at 25 switch cycles; one word per cycle)
   * - DR-7
     - At K = 6144 with f1 = 263, f2 = 480, a hard-decision write of the last period lands after the context switch, so the packer could read a stale bit.
     - High
     - A job passes to the drain stage only when its last hard-decision write has landed.
     - ``top_perf`` and ``top_b2b`` (back-to-back K = 6144, bit-exact)
   * - DR-8
     - SISO t+1 rewrites its window-0 beta in period 0, before SISO t reads it in period n-1, so SISO t read the current iteration for n >= 2 and the previous one for n = 1.
     - Medium
     - That entry is double-buffered by iteration parity, and every boundary read returns the previous iteration of the same decoder (specification section 7.4).
     - ``top_siso`` and ``test-siso`` (segments of one and of several windows)
   * - DR-9
     - Rows of 48 or 32 bits make a K = 6144 load take up to 3690 cycles, beyond the 3276-cycle budget.
     - Medium
     - Rows are 96 bits (16 positions) from two 256x48 macros per bank, with decode reads first.
     - ``test-ingest`` (K = 6144 loads in 1541 cycles with decode reads), ``top_perf``
   * - DR-10
     - With f1 odd, f2 even and P a power of two the bank terms always form a permutation, so a collision status could never fire.
     - Low
     - No status bit. The no-collision property is a concurrent assertion, and a non-permutation descriptor completes normally.
     - Bank assertion in ``htd_bank_net`` in every test, ``top_nonperm``, ``test-dec``
   * - DR-11
     - The radix-4 ACS step is estimated at 9 to 10 ns with fast adders and 14 ns with ripple adders against a 12.5 ns period.
     - Low (risk)
     - Synthesis maps carry chains to Kogge-Stone adders, and the first synthesis run checks the loop.
     - ``make synth`` (slow-corner setup slack, see the README)

3 Findings of the second review
===============================

The second review read the plan and the requirements without running anything. The table lists the cases that held for the plan.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Cover
   * - FR-1
     - Four K = 40 jobs. The first block arrives with 11 beats. Under length-only framing every later job decodes the previous block's data with a clean status, and a reset in mid-block does the same.
     - High
     - Every block's first beat carries ``i_llr_tuser``. A job discards beats until a first beat, and a first beat inside a block ends that block early (specification section 3.3).
     - ``top_framing`` (a long block followed by clean blocks), ``top_reset``
   * - FR-2
     - ITER = 1 with early stop. Half-iteration 1 fails the CRC and half-iteration 2 corrects the block, but the status can only report the natural-pass CRC, so a correct block is marked failed (and the reverse with early stop disabled).
     - Medium
     - The output packer computes CRC_PASS over the delivered words. The natural-pass CRC only decides early stop (specification sections 4 and 8).
     - ``top_crc`` and ``top_awgn`` (CRC_PASS compared with the model on blocks that end after an interleaved pass)
   * - FR-3
     - The sequence 6144, 40 (stop after one half-iteration), 6144 needs 192 hard-decision rows while the first block still drains, so the third waits about 130 cycles.
     - Medium
     - The hard-decision ring holds three K = 6144 blocks (36 lines of 32 bits per bank).
     - ``top_perf`` (6144, 40 with CRC stop, 6144 at 25 switch cycles)
   * - FR-4
     - An abort of a job that has been handed its context but not its hard-decision space would deliver rows it never wrote.
     - High
     - A job enters decode only with its hard-decision lines allocated, and half-iteration 1 always completes, so an abort takes effect at its end at the earliest (specification section 5.4).
     - ``top_abort`` (abort in the first cycle of decode and in half-iteration 1)

4 Findings of the HARQ review
=============================

The HARQ soft-buffer manager was reviewed before its RTL was written, by a reviewer who had no part in its plan and read the requirements, its architecture and the decoder's input format. The table lists the cases that held for the plan, each with the fix now in the design.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Cover
   * - H-1
     - HARQ jobs 5 and 6 and decoder jobs 5 and 6 are posted. Job 5 is aborted in accumulate and sends nothing, so the decoder loads job 6's block under tag 5 and credits every later block to the wrong job until reset.
     - High
     - Every job except one posted as DISCARD sends exactly one full block. A job aborted before its output started sends every lane as zero and writes nothing to the store (HARQ specification section 7.4).
     - ``test-harq-chain`` (an abort in every stage, every later block decoded under its own tag), ``test-harq-abort``, the beat-count proof ``harq_out``
   * - H-2
     - At K = 6144 (R = 193) the last write-back group holds sub-block 2 rows 185 to 192 of column 31, and with the +1 offset row 192 maps to y = 0, so rows 192 and 0 meet on bank 0. At K = 40 columns 2m and 2m+1 share banks row for row, so e0 and e2 of the first rv-0 beat meet on bank 9.
     - High
     - Sub-block 2 is stored one index lower, so every walk, prefill and write-back runs down one matrix column, and an access never crosses a column end. Crossings cost a cycle each.
     - ``test-harq-passes`` (K = 40 and R mod 16 from 1 to 7 through every pass), ``test-harq-walk``, the bank proofs ``harq_ingest-runs64`` and ``harq_ingest-runs128``, bank assertions in ``htd_harq_wbuf``, ``test-harq-perf``
   * - H-3
     - With C = 11 code blocks and N_IR = 114,192, N_cb = 10,381 takes 649 groups, so sixteen transport-block buffers need 1,827,584 values, 512 over a capacity of 1,827,072, and the last region is refused.
     - Medium
     - ``STORE_CAP`` defaults to 1,830,192 values, 15 values of group rounding for each of 13 code blocks in 16 buffers.
     - ``test-harq-capacity`` (sixteen C = 11 transport blocks back to back, every code block posted and accepted)
   * - H-4
     - K = 40, F = 32, N_cb = 5, K0_COL = 2 leaves no non-NULL position below N_cb, so the walk never takes a soft value and hangs. With F = 0 only two positions are non-NULL and eight updates of one beat land on two addresses.
     - High
     - A post is refused when N_cb is not above K_Pi or F exceeds K - 40, which leaves at least 44 non-NULL positions per pass. The accumulate pipeline forwards an update that meets an earlier one in flight.
     - ``test-harq-refusal`` (both sides of every bound, repetition at the smallest accepted N_cb), ``test-harq-wbuf`` (forwarding), the job-completion proof ``harq_job``
   * - H-5
     - IHP SG13G2 single-port macros are 8 to 64 bits wide, so a 67-bit group needs a 72-bit word (56 % of the uncompressed store, over the 55 % target), and packing groups across words breaks one group per cycle.
     - Medium
     - The 64 mantissa bits fill one 64-bit word and the 3-bit shift goes to a byte-wide memory at two groups per byte with the bit mask, 68 macro bits per group.
     - ``test-harq-store-bits`` (store macro bits of both builds), the macro list of ``make synth-harq``
   * - H-6
     - Found later by the job-controller proof, not by the review. A NEW job with STORE = 0 is held in output by backpressure while 255 DISCARD jobs are posted and end ahead of it. The next post takes the held job's tag again, so an abort of that tag reaches two jobs and two status words carry it.
     - High
     - A post is refused as full while the job holding ``NEXT_TAG`` has not ended (HARQ specification section 7.3).
     - ``test-harq-refusal`` (the held tag refused three times, then accepted once its job ends), the assertion ``a_tag_fresh`` in ``htd_harq_job`` in every test
   * - H-7
     - Found later, when the specification was completed for verification, not by the review. An abort arrives in the cycle after the tail beat of a job with STORE = 1. The specification said only that the write-back start is not visible, so a test could not predict ABORT 2 or 3, nor check that the region is written whole or not at all.
     - Medium
     - No RTL change. The controller decides a write-back start one cycle before the start pulse, and an abort in that cycle cancels it. The specification now gives the start cycle from the ports, and the ABORT case, store contents and status entry for each abort cycle (HARQ specification section 7.4).
     - The assertion ``a_writeback_abort_case`` in ``htd_harq_job`` in every test. A directed test of the table is still to be written.
   * - H-8
     - Found in the same way. A job with STORE = 0 and a DISCARD job behind it end in one cycle. The specification gave no order for their status words.
     - Low
     - No RTL change. One word enters per cycle, the older job's first, and the other job holds its stage (HARQ specification section 7.5).
     - ``test-harq-boundaries`` (two jobs ending together, no word lost). A check of the order is still to be written.
   * - H-9
     - Found later by a reachability check of the cover points. The walk accumulates a sub-block 0 element again only after a whole pass of at least 44 values, five requests or more later, so no input at the ports reaches the forwarding of sub-block 0 words, and ``c_forward_hist2``, which watched it, was never hit at the top level.
     - Low
     - Sub-block 0 words are not forwarded, and the assertion ``a_single_no_repeat`` checks that they never need it. The shared words of sub-blocks 1 and 2 keep all three sources, and ``c_forward_hist2`` now watches them.
     - ``test-harq-wbuf`` (all three sources), the assertion in every HARQ test, the job of test plan section 7.2 for ``c_forward_hist2``

The reviewer found sound: k0 on a column start in both regions, k0 below N_cb for every rv when N_cb exceeds K_Pi, the one-compare NULL test, the output format against the decoder's input, the stage times, the ordering rule for a retransmission right behind its first transmission, and the framing rules.

5 Findings of the layout runs
=============================

The layout runs of ``make pnr`` found the cases below. They were not found by a review, and each changed the design or is still open.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Cover
   * - L-1
     - A flat layout of two SISOs does not route, and the ``INDEX`` parameter of ``htd_siso`` made each SISO instance a different module, so the SISO could not be hardened once and placed as a macro.
     - High
     - The SISO takes its position on the port ``i_position``, tied at the top, so every instance is one module.
     - ``test-siso`` (several positions), every ``test-top-*`` test, ``make pnr`` (one block placed twice)
   * - L-2
     - The flat run missed slow-corner setup by 0.001 ns on the path from ``i_rst_n`` through the APB access qualifier and address decode to ``o_pslverr``.
     - Medium
     - Reset is out of the access qualifier and the decode. It reaches ``o_pslverr`` only through the gates that hold post and abort commands out of the job controller in reset.
     - ``test-top-reset``, ``test-top-resetregs``, ``test-regs``, the slack report of ``make pnr``
   * - L-3
     - The routed block's timing model asks for ``i_rst_n`` at a SISO's reset pin 7.03 ns before the clock at the slow corner, behind the 3.75 ns input delay of the port, and the top misses setup there by 0.115 ns.
     - Medium
     - ``htd_top`` registers the reset for each SISO, so no path runs from ``i_rst_n`` to a SISO pin without a register and the SISOs enter and leave reset one cycle after the rest of the decoder. The valid flags of a SISO's outputs and neighbour links are masked while its registered reset is low, so the step it still takes in the first reset cycle reaches neither the core nor a neighbour. The ports behave as before.
     - ``test-top-reset``, ``test-top-resetregs``, ``test-top-stress``, ``test-top-init``, the assertions ``a_siso_idle_in_reset`` and ``a_siso_out_held`` of ``htd_top``, the slack report of ``make pnr``
   * - L-4
     - The top's hold repair after global routing leaves +0.201 ns at the fast corner on its estimates, but with extracted parasitics the path from an ingest row register to a data input of an LLR-buffer macro misses hold by 0.057 to 0.061 ns.
     - Medium
     - After global routing, ``syn/hold.tcl`` repairs the nets into SRAM macro inputs to a hold margin of 0.5 ns (``SRAM_HOLD_SLACK_MARGIN``), more than the 0.26 ns by which the estimates overstated the slack, with every other net held. A margin of 0.5 ns, and of 0.3 ns, on every path stopped the repair after the clock tree at its buffer limit, so the design-wide margin stays at 0.2 ns. The flow offers no hold repair after detailed routing.
     - ``make pnr`` (``syn/pnr_report.py`` fails on negative slack); no top-level run with this repair has finished
   * - L-5
     - The block's run left one net with an antenna violation after five rounds of repair and detailed routing.
     - Medium
     - A repair with a ratio margin of 30 % after global routing found nothing, because the net already carried a diode, and the detailed router joined that diode and four more through Metal5, which left the 240 um Metal3 wire at the gate unprotected. Both runs now repair antennas after global routing with jumpers first and diodes only for what is left (``syn/antenna.tcl``, in place of the flow's diode-only round), so the long wire itself is broken in the route that the detailed router follows. The flow's repair rounds after detailed routing are unchanged. ``syn/pnr_report.py`` reads the antenna count after detailed routing and fails on any violation. The block's run with the jumper repair ended with no antenna violation (119 jumpers and 16 diodes after global routing, then one round of 36 diodes after detailed routing). The top's run has not finished, so the finding stays open for the top.
     - ``make pnr`` (antenna count of both runs)
