===================================
Hull-TDEC Interface Specification
===================================

1 Overview
==========

Hull-TDEC decodes LTE turbo code blocks (3GPP TS 36.212, section 5.1.3.2) of K = 40 to 6144 bits with scaled max-log-MAP in up to sixteen radix-4 SISOs. Firmware posts job descriptors over APB4. Channel LLRs arrive on an AXI4-Stream input, and each block leaves as 32-bit hard-decision words followed by one status word on an AXI4-Stream output. Jobs complete in the order they were posted.

The block runs on one clock (``i_clk``, 80 MHz target) with one synchronous active-low reset (``i_rst_n``). This document specifies everything seen at the ports and registers, and the decoding arithmetic exactly enough to build a bit-exact model of it.

1.1 Build parameters
--------------------

The parameters below are fixed at elaboration. The default build has both options enabled.

=================  =======  =====================================================
Parameter          Default  Meaning
=================  =======  =====================================================
``P_MAX``          16       SISOs and memory banks
``L_MAX``          384      Largest segment length, ``K_MAX`` = ``P_MAX`` x ``L_MAX``
``COMPRESS_EN``    1        State-metric compression present
``EARLY_STOP_EN``  1        CRC-24 check and early stop present
=================  =======  =====================================================

``COMPRESS_EN`` and ``EARLY_STOP_EN`` are parameters of ``htd_top``. ``P_MAX`` and ``L_MAX`` are set by the macros ``HTD_P_MAX`` and ``HTD_L_MAX`` and are reduced only for layout and formal runs.

2 Ports
=======

All ports are synchronous to the rising edge of ``i_clk``. The table lists them.

=====================  ===  =====  ====================================================
Port                   Dir  Width  Description
=====================  ===  =====  ====================================================
``i_clk``              in   1      Clock
``i_rst_n``            in   1      Synchronous reset, active low
``i_psel``             in   1      APB4 select
``i_penable``          in   1      APB4 enable
``i_pwrite``           in   1      APB4 write
``i_paddr``            in   12     APB4 byte address
``i_pwdata``           in   32     APB4 write data
``i_pstrb``            in   4      APB4 write strobes
``i_pprot``            in   3      APB4 protection (ignored)
``o_prdata``           out  32     APB4 read data
``o_pready``           out  1      APB4 ready
``o_pslverr``          out  1      APB4 error
``i_llr_tvalid``       in   1      LLR stream valid
``o_llr_tready``       out  1      LLR stream ready
``i_llr_tdata``        in   96     Sixteen 6-bit LLRs
``i_llr_tlast``        in   1      Last beat of a block (tail beat)
``i_llr_tuser``        in   1      First beat of a block
``o_hd_tvalid``        out  1      Output stream valid
``i_hd_tready``        in   1      Output stream ready
``o_hd_tdata``         out  32     Hard-decision or status word
``o_hd_tlast``         out  1      Last word of a block (the status word)
``o_hd_tuser``         out  1      Status word marker
``o_irq``              out  1      Interrupt, active high, level
=====================  ===  =====  ====================================================

Both streams follow AXI4-Stream rules. A transfer takes place in a cycle where valid and ready are both high. ``o_hd_tvalid`` never falls and ``o_hd_tdata``, ``o_hd_tlast`` and ``o_hd_tuser`` never change while a word waits for ``i_hd_tready``.

3 Input Stream
==============

3.1 Beat format
---------------

Each beat carries sixteen LLRs, lane n in ``i_llr_tdata[6n+5:6n]``. An LLR is ln(P(bit = 0) / P(bit = 1)) in 6-bit two's complement, so a positive value favours 0. The value -32 is clipped to -31 on entry.

A block of length K arrives as four sections, each starting on a new beat.

===========  ======================  ============================================
Section      Beats                   Content
===========  ======================  ============================================
Systematic   ceil(K/16)              LLRs of x(k), k = 0 to K-1, in order
Parity 1     ceil(K/16)              LLRs of z(k) of the first encoder
Parity 2     ceil(K/16)              LLRs of z'(k) of the second encoder
Tail         1                       Twelve trellis-termination LLRs
===========  ======================  ============================================

Position 16b + n of a section is lane n of the section's beat b. Lanes past K in the last beat of a section are ignored. A block is therefore 3 ceil(K/16) + 1 beats long. The first beat carries ``i_llr_tuser`` = 1 and the tail beat carries ``i_llr_tlast`` = 1.

The tail beat holds the rate-matching streams d(0), d(1) and d(2) at positions K to K+3 of TS 36.212 section 5.1.3.2.2 in lanes 0 to 11. The table gives the lane of each termination bit (x, z for the first encoder, x', z' for the second). Lanes 12 to 15 are ignored.

====  ===========  ====  ===========  ====  ===========
Lane  Bit          Lane  Bit          Lane  Bit
====  ===========  ====  ===========  ====  ===========
0     x(K)         4     z(K)         8     x(K+1)
1     z(K+1)       5     x(K+2)       9     z(K+2)
2     x'(K)        6     z'(K)        10    x'(K+1)
3     z'(K+1)      7     x'(K+2)      11    z'(K+2)
====  ===========  ====  ===========  ====  ===========

3.2 Flow control
----------------

``o_llr_tready`` is high only while ingest holds the descriptor of the next block to load and the LLR buffer has room for that block. Blocks are loaded in job order, each with the K of its own descriptor. The one exception is a first beat that ends the block before it under rule 3 of section 3.3. It is accepted while that block is still open and is held inside ingest until its own block has room.

3.3 Framing
-----------

The descriptor's K sets the number of beats a block takes. ``i_llr_tuser`` and ``i_llr_tlast`` are checked against that count, and the rules below keep one framing fault from reaching more than the block it occurs in.

1. Before its first beat, a job discards beats until one carries ``i_llr_tuser`` = 1. Each discarded beat sets ``ERROR.DISCARD``.
2. A beat with ``i_llr_tlast`` = 1 before the block's last counted beat ends the block there. Its LLRs are taken, and all LLRs not received are zero.
3. A beat with ``i_llr_tuser`` = 1 after the block's first beat ends the block before that beat. All LLRs not received are zero, and the beat is kept as the first beat of the next job.
4. A last counted beat without ``i_llr_tlast`` ends the block at its counted length.

Each of rules 2 to 4 sets the framing bit in the block's status and ``ERROR.FRAMING``. The block is still decoded and returns K bits. A beat with both ``i_llr_tuser`` and ``i_llr_tlast`` set is a first beat and ends the block under rule 2.

4 Output Stream
===============

For every job the output carries ceil(K/32) data words, then one status word. Position 32w + b of the decoded block is bit b of data word w, and bits past K in the last data word are zero. Data words have ``o_hd_tlast`` = 0 and ``o_hd_tuser`` = 0. The status word has both set. A hard decision is 1 when the a-posteriori LLR of section 7.7 is negative.

The status word has the fields below. The same word is readable in ``LAST_STATUS``.

======  ===============  =====================================================
Bits    Field            Meaning
======  ===============  =====================================================
7:0     TAG              Job tag assigned at post
12:8    HALVES           Half-iterations completed, 1 to 16
14:13   CAUSE            End cause: 0 limit, 1 early stop, 2 abort
15      CRC_CHECKED      The CRC check was enabled for this block
16      CRC_PASS         The delivered K bits pass the CRC (0 when not checked)
17      FRAMING          A framing rule of section 3.3 applied to the block
30:18   K                Block length
31      Reserved         Zero
======  ===============  =====================================================

CRC_PASS describes exactly the delivered bits, whichever half-iteration produced them. The test is the one of section 8.

5 Registers
===========

5.1 Access rules
----------------

The APB4 port has 32-bit registers at word-aligned byte addresses. Every access completes with ``o_pready`` high in its access phase, so there are no wait states. A write to a read-only register or an unmapped address, or any access with ``i_paddr[1:0]`` not zero, changes nothing, sets ``ERROR.ADDRESS`` and ends with ``o_pslverr`` high. Reads of unmapped addresses return zero and end with ``o_pslverr`` low. ``i_pstrb`` selects the bytes written in read-write and W1C registers. Command registers (``POST``, ``ABORT``) act on any write with ``i_pstrb[0]`` set, taking all their fields from the whole write data, and ignore writes without it. ``i_pprot`` is ignored. Bits outside the fields of a register read as zero and are not stored.

Writes change only the shadow descriptor. A posted descriptor is copied whole into the queue, and the block decoded for it never sees a later register write.

5.2 Register map
----------------

The table lists the registers. Access RW is read-write, RO read-only, WO write-only (reads return zero) and W1C write 1 to clear.

=======  ==================  ======  ==========  =======================================================================
Offset   Name                Access  Reset       Description
=======  ==================  ======  ==========  =======================================================================
0x000    ``ID``              RO      0x48540100  Block identifier and version
0x004    ``BUILD``           RO      build       Build parameters
0x010    ``DESC_K``          RW      0           K in bits 12:0
0x014    ``DESC_F1``         RW      0           QPP coefficient f1 in bits 12:0
0x018    ``DESC_F2``         RW      0           QPP coefficient f2 in bits 12:0
0x01C    ``DESC_CTRL``       RW      0           Iteration limit, scale, early stop
0x020    ``DESC_POLY``       RW      0           CRC polynomial in bits 23:0
0x024    ``POST``            WO      0           Post the shadow descriptor
0x028    ``NEXT_TAG``        RO      0           Tag of the next accepted post, bits 7:0
0x02C    ``ABORT``           WO      0           Abort a job by tag
0x030    ``QUEUE``           RO      0           Descriptor queue level, bits 2:0
0x034    ``ERROR``           W1C     0           Sticky error flags
0x038    ``IRQ_ENABLE``      RW      0           Interrupt enables
0x03C    ``IRQ_STATUS``      W1C     0           Interrupt causes
0x040    ``LAST_STATUS``     RO      0           Last status word sent
0x044    ``BLOCK_COUNT``     RO      0           Status words sent, wraps at 2^32
0x048    ``CYCLE_COUNT``     RO      0           Clock cycles since reset, 0 in the first cycle after it, wraps at 2^32
0x04C    ``SWITCH_IDLE``     RO      0           Switch cycles before the latest block start
0x050    ``STARVED_IDLE``    RO      0           Starved cycles before the latest block start
0x054    ``DECODE_CYCLES``   RO      0           Cycles in decode (section 5.4) of the latest finished block
=======  ==================  ======  ==========  =======================================================================

The fields of the registers with more than one field are given below.

======================  =======  ===========================================================
Register and bits       Field    Meaning
======================  =======  ===========================================================
``ID`` 31:16            BLOCK    Block identifier, 0x4854
``ID`` 15:8             MAJOR    Major version, 1
``ID`` 7:0              MINOR    Minor version, 0
``BUILD`` 7:0           PMAX     ``P_MAX``
``BUILD`` 19:8          LMAX     ``L_MAX``
``BUILD`` 27:24         TBW      Target width of a compressed difference (8 in every build)
``BUILD`` 28            CMP      ``COMPRESS_EN``
``BUILD`` 29            ES       ``EARLY_STOP_EN``
``DESC_CTRL`` 3:0       ITER     Iteration limit N, 1 to 8
``DESC_CTRL`` 12:8      SCALE    Extrinsic scale s, 1 to 16 (factor s/16)
``DESC_CTRL`` 16        ESEN     CRC check and early stop enable (reads 0 when ES = 0)
``ABORT`` 7:0           TAG      Tag of the job to abort
``ABORT`` 8             GO       Request the abort
``POST`` 0              GO       Post the shadow descriptor
``ERROR`` 0             INVALID  Post refused, invalid descriptor
``ERROR`` 1             FULL     Post refused, queue full
``ERROR`` 2             MISSED   Abort named a tag that was not decoding
``ERROR`` 3             FRAMING  A block had a framing fault
``ERROR`` 4             DISCARD  An input beat was discarded
``ERROR`` 5             ADDRESS  Bad APB address or write to a read-only register
``IRQ_ENABLE`` 0        DONE     Enable the block-done interrupt
``IRQ_ENABLE`` 1        ERROR    Enable the error interrupt
``IRQ_STATUS`` 0        DONE     A status word was sent
``IRQ_STATUS`` 1        ERROR    An error event occurred (also when its bit was already set)
======================  =======  ===========================================================

``o_irq`` is high while any bit of ``IRQ_STATUS`` is set together with its enable.

``ERROR.FRAMING`` and ``ERROR.DISCARD`` are set by the second clock edge after the transfer of the beat that shows the fault. In a block that begins with a first beat held under rule 3 of section 3.3, they are set no later than the transfer of its status word.

At K = 6144 and six iterations back to back, ``DECODE_CYCLES`` equals the block period and overlaps the ``SWITCH_IDLE`` cycles of the next block.

5.3 Posting a job
-----------------

A write to ``POST`` with GO set validates the shadow descriptor and, if it is valid and the queue holds fewer than four entries, appends it to the queue with the tag ``NEXT_TAG`` and increments ``NEXT_TAG`` (modulo 256). The write ends with ``o_pslverr`` low. Otherwise nothing is queued, the write ends with ``o_pslverr`` high and ``ERROR.INVALID`` or ``ERROR.FULL`` is set (INVALID when both apply). A descriptor is invalid when any of the following holds.

* K is below 40 or above ``K_MAX``, or K is not a multiple of 8.
* No SISO count P of section 6 exists, or its segment length exceeds ``L_MAX``.
* f1 is even, f2 is odd, f1 is not below K or f2 is not below K.
* ITER is 0 or above 8, or SCALE is 0 or above 16.
* ESEN is set in a build with ``EARLY_STOP_EN`` = 1 and bit 0 of the polynomial is 0.

The engine does not check that f1 and f2 form a permutation polynomial. A descriptor whose coefficients do not decodes on time to unspecified hard decisions and returns one status word. Its TAG, K and FRAMING fields are defined, while HALVES, CAUSE and the CRC fields then depend on the unspecified decisions.

The queue level counts the entries not yet taken by ingest, and a post is refused as full when the level is four in the access cycle, even if an entry leaves in that cycle. Ingest takes up to two jobs ahead of their input (the block loading and the one after it), so up to six jobs can be accepted before the first input beat arrives. The cycle in which ingest takes a job is free, from the cycle after the input of the job two ahead of it is complete to the transfer of the job's own first beat (a first beat held under rule 3 of section 3.3 can be transferred earlier).

5.4 Aborting a job
------------------

A write to ``ABORT`` with GO set names a job by its tag. A job is in decode from the cycle after it leaves the loaded state (its LLRs are in the buffer and its hard-decision space is allocated) until the cycle its last half-iteration ends. A job whose LLRs are in the buffer behind another job in decode is in decode from the cycle after that job ends its last half-iteration, and not before ceil(L/32) of the 3 ceil(``L_MAX``/32) hard-decision lines are free and fewer than four earlier jobs are in decode or waiting to send their status word (a block holds its lines and its place from the cycle it leaves the loaded state until its status word is transferred). It starts one cycle later when that half-iteration became the last because an abort was accepted in the cycle it ended. If the named job is in decode in the access cycle, the abort is accepted. Otherwise nothing changes and ``ERROR.MISSED`` is set. Aborts of queued, loading, loaded (waiting to enter decode), finished and unknown tags are all missed. A job counts as loading from the cycle ingest takes it from the queue, which can be before its first beat arrives.

An accepted abort lets the half-iteration in progress complete and starts no further one. Half-iteration 1 always runs to completion, so an aborted job delivers at least one half-iteration. The job ends with CAUSE = 2 unless early stop applies after the same half-iteration, which takes precedence. Its output is the hard decisions of its last completed half-iteration, and its K bits and status word are delivered as usual. An abort never affects another job, and the job after it starts with no state left by the aborted one.

5.5 Same-cycle events
---------------------

``BLOCK_COUNT``, ``LAST_STATUS`` and ``IRQ_STATUS.DONE`` change at the clock edge that ends the cycle in which a status word is transferred. An APB access sets its ``ERROR`` and ``IRQ_STATUS.ERROR`` bits at the clock edge that ends its access cycle.

Where a register access meets an internal update in the same cycle, the outcome is as follows.

* A W1C write to ``ERROR`` or ``IRQ_STATUS`` in the cycle an event sets the same bit leaves the bit set.
* A read of a counter or of ``LAST_STATUS`` in the cycle it updates returns the value before the update.
* A read of ``QUEUE`` or ``NEXT_TAG`` returns the value before any post or pop of that cycle.
* An abort in the cycle the named job's last half-iteration ends is missed.

6 Segmentation and Windows
==========================

The SISO count P of a block is the largest of 16, 8, 4, 2 and 1 not above ``P_MAX`` for which L = K/P is an even integer of at least 32. Segment t (0 <= t < P) covers positions tL to tL + L - 1 of the order of the half-iteration (natural order or interleaved index). K = 40 runs on one SISO, K = 6144 on sixteen with L = 384.

A segment splits into n = ceil(L/32) windows. Window w covers segment offsets 32w to min(32w + 32, L) - 1, so every window but the last holds 32 positions and the last holds an even number from 2 to 32. A radix-4 step, called a pair, covers two positions (offsets 2j and 2j + 1 of a window).

7 Decoding Algorithm
====================

This section is normative for the arithmetic. Any schedule that produces the same values is allowed, and the RTL hard decisions, HALVES, CAUSE and CRC fields must equal those of a model that follows it.

7.1 Notation
------------

sat_n(x) limits x to the symmetric range -(2^(n-1) - 1) to 2^(n-1) - 1. ``x >> 4`` is an arithmetic shift, rounding toward minus infinity. State metrics are 10-bit values modulo 1024. For metric values a and b, a is not below b when (a - b) mod 1024 is below 512, and maxm is the maximum under this order. signed10(v) reads a 10-bit value as two's complement.

7.2 Trellis
-----------

Both constituent encoders are the LTE recursive systematic encoder with feedback 1 + D^2 + D^3 and feedforward 1 + D + D^3. The state is s = 4 s1 + 2 s2 + s3, where s1, s2 and s3 are the register contents a(k-1), a(k-2) and a(k-3). An input bit u gives a = u XOR s2 XOR s3, the parity bit z = a XOR s1 XOR s3, and the next state 4a + 2 s1 + s2. Encoders start in state 0 and are terminated as in TS 36.212.

The branch metric of one trellis step with branch input V and parity LLR P is gamma(u, z) = (V if u = 0, else 0) + (P if z = 0, else 0). The branch metric of a pair is the sum of the branch metrics of its two steps.

7.3 Half-iterations
-------------------

A job runs half-iterations h = 1, 2, 3 and so on. Odd h are natural (decoder 1) and even h are interleaved (decoder 2). Iteration i = ceil(h/2). Both exchange values through one a-priori array A of K 7-bit words, kept in natural order. With Pi(x) = (f1 x + f2 x^2) mod K, the inputs and outputs of position index k of a pass are as follows.

===========  =================================================  ===============  =================================================
Pass         Branch input V(k)                                  Parity           Written after the pass
===========  =================================================  ===============  =================================================
Natural      sat7(Ls(k) + A[k]), with A[k] read as 0 at h = 1   Lp1(k)           A[k] = sat7(Ls(k) + E(k)), HD[k] = Lambda(k) < 0
Interleaved  A[Pi(k)]                                           Lp2(k)           A[Pi(k)] = E(k), HD[Pi(k)] = Lambda(k) < 0
===========  =================================================  ===============  =================================================

Ls, Lp1 and Lp2 are the clipped systematic, parity-1 and parity-2 LLRs. E(k) = sat7(((Lambda(k) - V(k)) x s + 8) >> 4), with s the descriptor's SCALE. Every pass reads A as left by the pass before it, so writes of a pass are never seen by its own reads.

7.4 Initial and boundary metrics
--------------------------------

Each decoder d (1 natural, 2 interleaved) keeps, per segment, the stored metrics below. Each is written during a pass of decoder d in iteration i and read only during the pass of decoder d in iteration i + 1. In iteration 1 every one of them reads as the zero vector. C and R are the compression and restoration of section 7.6.

======================  ========================================================  =========================================
Stored metric           Written in iteration i                                    Read in iteration i + 1
======================  ========================================================  =========================================
B(d, t, w), w >= 1      C(beta at offset 32w of segment t)                        R(.) starts the backward pass of window w-1 of segment t
N(d, t), t < P-1        C(beta at offset 0 of segment t+1)                         R(.) starts the backward pass of the last window of segment t
Al(d, t), t >= 1        C(alpha at offset L of segment t-1)                        R(.) starts the forward pass of segment t
======================  ========================================================  =========================================

The backward pass of the last window of segment P-1 starts from the tail vector T(d) of section 7.5 in every iteration, without compression. The forward pass of segment 0 starts from the vector S with S(0) = 0 and S(s) = -128 mod 1024 = 896 for s = 1 to 7, in every iteration. No stored metric outlives its job, so a job never depends on the one before it.

7.5 Tail vectors
----------------

T(1) is the backward metric at position K of the first trellis, and T(2) that of the second. Let (xl0, zl0), (xl1, zl1), (xl2, zl2) be the LLRs of (x(K), z(K)), (x(K+1), z(K+1)) and (x(K+2), z(K+2)) for d = 1, and of the primed bits for d = 2. From state s at position K the termination input is u = s2 XOR s3, which sets a = 0. T(d)(s) is the sum, modulo 1024, of gamma(u, z) with V = xl_j and P = zl_j over the three termination steps j = 0, 1, 2 of the path from s.

7.6 State-metric compression
----------------------------

With ``COMPRESS_EN`` = 0, C and R are the identity. With ``COMPRESS_EN`` = 1 a metric vector m(0..7) is compressed as follows.

1. d(i) = signed10((m(i) - m(0)) mod 1024) for i = 1 to 7.
2. BW is the smallest width w from 1 to 10 for which every d(i) lies in -2^(w-1) to 2^(w-1) - 1.
3. shift = max(0, BW - 8), and q(i) = d(i) >> shift, an 8-bit signed value.
4. The stored word is (shift, q(1) to q(7)), 58 bits.

R returns m(0) = 0 and m(i) = (q(i) x 2^shift) mod 1024. Restored differences are exact when BW is at most 8 and otherwise lie from d(i) - 2^shift + 1 to d(i).

7.7 Recursions and LLRs
-----------------------

Within a segment, all offsets below are relative to the segment start, and positions k and k+1 with k even form a pair with branch metric g(u1, u2) over the path from state s at k to state s'' at k+2.

The forward metric alpha(0) is the start vector of section 7.4, and alpha(k+2)(s'') = maxm over the four (s, u1, u2) reaching s'' of (alpha(k)(s) + g) mod 1024. It runs through all windows of the segment without restarting.

The backward pass of window w starts at offset e = min(32w + 32, L) from the vector of section 7.4, beta(e). Then beta(k)(s) = maxm over the four (u1, u2) of (beta(k+2)(s'') + g) mod 1024, down to offset 32w.

The window memory keeps WB(k+2) = C(beta(k+2)) for every pair of the window, including beta(e) for the last pair, and the LLRs of the pair use its restoration. With a(s) = signed10((alpha(k)(s) - alpha(k)(0)) mod 1024), b(s'') = signed10((R(WB(k+2))(s'') - R(WB(k+2))(0)) mod 1024) and M(u1, u2) = max over s of a(s) + g + b(s'') in plain integer arithmetic, the a-posteriori LLRs are

* Lambda(k) = max(M(0,0), M(0,1)) - max(M(1,0), M(1,1)),
* Lambda(k+1) = max(M(0,0), M(1,0)) - max(M(0,1), M(1,1)).

Lambda fits 12 bits signed under the bound of section 7.8.

7.8 Metric bound
----------------

V lies in -63 to 63 and a parity LLR in -31 to 31, so branches of one step differ by at most 94 and pair branches entering one state by at most 188. After three steps the metric spread is at most 282 whatever the start, so radix-4 candidates differ by at most 470, inside half the modulus. The start vector keeps the first two pairs of segment 0 within 504. Tail vectors have a spread of at most 186. Restoration adds at most 3, so candidates after a restored start stay within 473. The program ``dv/tools/metric_bound.cpp`` checks these figures over extreme inputs in ``make test``.

7.9 Stop rules
--------------

After each half-iteration h, the job ends when the first of these holds, and CAUSE records which.

1. Early stop (CAUSE = 1). ``EARLY_STOP_EN`` = 1, ESEN is set, h is odd and the hard decisions of pass h pass the CRC test of section 8. This can end a job after h = 1.
2. Abort (CAUSE = 2). An abort of the job was accepted before the end of half-iteration h.
3. Limit (CAUSE = 0). h = 2N, with N the descriptor's ITER.

HALVES is h. The output is HD after pass h.

8 CRC-24
========

The polynomial is g(x) = x^24 + sum over j of POLY[j] x^j for j = 0 to 23 (CRC-24A is 0x864CFB, CRC-24B 0x800063). The decoded bits b(0) to b(K-1) pass when sum over k of b(k) x^(K-1-k) is divisible by g(x). CRC_CHECKED is 1 when ``EARLY_STOP_EN`` = 1 and ESEN is set, and CRC_PASS then applies this test to the delivered bits. The engine holds no table of polynomials or interleaver coefficients.

9 Reset
=======

Reset empties the descriptor queue and every block in flight, whose status is never sent, and clears every register of section 5 except the shadow descriptor, which also returns to zero. ``NEXT_TAG`` returns to 0. While ``i_rst_n`` is low, ``o_llr_tready``, ``o_hd_tvalid``, ``o_pready`` and ``o_irq`` are low, so no port accepts or offers a transfer. An APB access or input beat in the first cycle after ``i_rst_n`` rises is served normally, and so is an APB access whose setup phase falls in the last reset cycle. After reset the first job discards input beats until a first beat (section 3.3), so the remainder of a block cut by reset is never decoded.

10 Performance
==============

The targets below are measured at the top level by ``make test``.

* At K = 6144 and six iterations without early stop, back to back, at least 150 Mb/s at 80 MHz, so at most 3276 cycles per block.
* At most 40 switch cycles at a block start. A SISO idle cycle is one in which no SISO performs a forward or backward step. The idle cycles between the last step of one job and the first step of the next count as switch cycles while the next job is loaded and as starved cycles while it is still loading or not yet posted. ``SWITCH_IDLE`` and ``STARVED_IDLE`` report the counts for the latest block start. For the first block after reset, which has no job before it, the idle cycles are counted from reset.
* With ``i_hd_tready`` held high, the data words and the status word of a block take N + 1 cycles when L is a multiple of 32, which is one word per cycle, and at most N + 2 cycles otherwise, with N = P ceil(L/32) the number of windows of the block (section 6). At least two idle cycles separate the status word of one block from the first data word of the next, and exactly two when the next block ended its last half-iteration while the output was held by ``i_hd_tready``, or five when that block is checked (ESEN set) and is the first block checked since reset or uses a polynomial other than that of the last block checked before it.
