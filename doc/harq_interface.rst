==================================================
Hull-TDEC HARQ Soft-Buffer Interface Specification
==================================================

1 Overview
==========

The HARQ soft-buffer manager (``htd_harq_top``) undoes the rate matching of LTE turbo code blocks (3GPP TS 36.212, section 5.1.4.1), adds the soft values of earlier transmissions of the same code block, keeps the combined values in an on-chip store for later retransmissions and sends each block in the input format of the Hull-TDEC decoder (Hull-TDEC Interface Specification, section 3). Firmware posts one job descriptor per code block over APB4. Soft values arrive on an AXI4-Stream input, eight per beat, in the order of the transmitted bits. The block can be used alone or with its output stream connected to the decoder's input stream.

The block runs on one clock (``i_clk``, 80 MHz target) with one synchronous active-low reset (``i_rst_n``). This document specifies everything seen at the ports and registers, and the arithmetic exactly enough to build a bit-exact model of it.

1.1 Build parameters
--------------------

The parameters below are fixed at elaboration. The default build is given in the second column.

=======================  =========  =================================================================
Parameter                Default    Meaning
=======================  =========  =================================================================
``K_MAX``                6144       Largest code block
``STORE_CAP``            1830192    Store capacity in soft values, a multiple of 16
``STORE_COMPRESS_EN``    1          Compressed store (section 6.2), with 0 every value is stored exactly
``MANT_W``               4          Bits of a compressed value, sign and magnitude, 2 to 8
``WBUF_N``               2          Working buffers, 2 or 3
=======================  =========  =================================================================

``STORE_COMPRESS_EN``, ``MANT_W`` and ``WBUF_N`` are parameters of ``htd_harq_top``. ``K_MAX`` and ``STORE_CAP`` are set by the macros ``HTD_HARQ_K_MAX`` and ``HTD_HARQ_STORE_CAP`` and are reduced only for layout and formal runs. ``WBUF_N`` changes timing only, never a value at the ports.

1.2 Jobs
--------

A job passes through five stages in order: queue, prefill, accumulate, output and write-back. Each stage holds its own copy of the job's descriptor, so a descriptor with a different K, E or N_cb takes effect exactly at a code-block boundary. A job of mode NEW or COMBINE sends exactly one block on the output stream. A job of mode DISCARD consumes its input and sends nothing. Input is consumed and output is sent in the order the jobs were accepted.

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
``i_soft_tvalid``      in   1      Input stream valid
``o_soft_tready``      out  1      Input stream ready
``i_soft_tdata``       in   48     Eight 6-bit soft values
``i_soft_tlast``       in   1      Last beat of a job
``i_soft_tuser``       in   1      First beat of a job
``o_llr_tvalid``       out  1      Output stream valid
``i_llr_tready``       in   1      Output stream ready
``o_llr_tdata``        out  96     Sixteen 6-bit LLRs
``o_llr_tlast``        out  1      Last beat of a block (tail beat)
``o_llr_tuser``        out  1      First beat of a block
``o_irq``              out  1      Interrupt, active high, level
=====================  ===  =====  ====================================================

Both streams follow AXI4-Stream rules. A transfer takes place in a cycle where valid and ready are both high. ``o_llr_tvalid`` never falls and ``o_llr_tdata``, ``o_llr_tlast`` and ``o_llr_tuser`` never change while a beat waits for ``i_llr_tready``. The output ports connect directly to the decoder's ``i_llr_tvalid``, ``o_llr_tready``, ``i_llr_tdata``, ``i_llr_tlast`` and ``i_llr_tuser``.

3 Input Stream
==============

3.1 Beat format
---------------

Each beat carries eight soft values, lane n in ``i_soft_tdata[6n+5:6n]``. A soft value is ln(P(bit = 0) / P(bit = 1)) in 6-bit two's complement. The value -32 is clipped to -31 on entry. The soft values e(0) to e(E-1) of a job arrive in the order of the rate-matching output, e(8b + n) in lane n of the job's beat b, so a job takes ceil(E/8) beats. Lanes past E - 1 in the last beat are ignored. The first beat of a job carries ``i_soft_tuser`` = 1 and its last beat ``i_soft_tlast`` = 1.

3.2 Flow control
----------------

``o_soft_tready`` is high only while the accumulate stage holds a job, and only in cycles in which the position walk of section 4.3 can take the beat's soft values. A beat whose soft values fall into more than one column of the circular buffer (section 4.1) is taken over several cycles, and ``o_soft_tready`` stays low until the last of them. Without such crossings the stream runs at one beat per cycle. A DISCARD job places no soft value, so it takes every beat in one cycle whatever columns the beat spans.

3.3 Framing
-----------

The descriptor's E sets the number of beats a job takes. ``i_soft_tuser`` and ``i_soft_tlast`` are checked against that count, and the rules below keep one framing fault from reaching more than the job it occurs in.

1. Before its first beat, a job discards beats until one carries ``i_soft_tuser`` = 1. Each discarded beat sets ``ERROR.DISCARD``.
2. A beat with ``i_soft_tlast`` = 1 before the job's last counted beat ends the job there. Its soft values are taken.
3. A beat with ``i_soft_tuser`` = 1 after the job's first beat ends the job before that beat. The beat is transferred and held inside the block as the first beat of the next job.
4. A last counted beat without ``i_soft_tlast`` ends the job at its counted length.

Each of rules 2 to 4 sets FRAMING in the job's status and ``ERROR.FRAMING``. A beat with both ``i_soft_tuser`` and ``i_soft_tlast`` set is a first beat and, unless the job takes exactly one beat, ends the job under rule 2. The soft values a job receives are therefore always e(0) to e(n-1) for some n up to E, and the status reports n as RECEIVED. Values not received add nothing. Aborted and DISCARD jobs consume their input under the same rules.

4 Rate Dematching
=================

4.1 Circular buffer
-------------------

For a job with code block size K, the engine derives R = ceil((K + 4) / 32), K_Pi = 32 R, N_D = K_Pi - (K + 4) and K_w = 3 K_Pi. The circular buffer of the standard has positions p = 0 to K_w - 1. Position p belongs to sub-block i, permuted column j and row r as follows.

* For p < K_Pi: i = 0, j = floor(p / R), r = p mod R.
* For p >= K_Pi: with q = p - K_Pi and u = floor(q / 2), i = 1 + (q mod 2), j = floor(u / R), r = u mod R.

A column of the circular buffer is the run of positions with one region and one j, where region 0 is p < K_Pi and region 1 the rest. A column holds R positions in region 0 and 2R positions in region 1, so the buffer has 64 columns. Position R x K0_COL is the first position of a column for every K0_COL below 32 and for every even K0_COL from 32 to 94.

The position holds index y = 32 r + P(j) of the interleaver matrix for i = 0 and 1, and y = (P(j) + 32 r + 1) mod K_Pi for i = 2, where P is the inter-column permutation of the standard's sub-block interleaver:

.. code-block:: text

   P = 0 16 8 24 4 20 12 28 2 18 10 26 6 22 14 30 1 17 9 25 5 21 13 29 3 19 11 27 7 23 15 31

Stream d(i) position k (0 <= k < K + 4) is held at y = N_D + k. A position is NULL when y < N_D, or when i is 0 or 1 and y < N_D + F. The NULL positions with y >= N_D are the filler bits d(0) and d(1) at k < F.

4.2 Combined values
-------------------

Each NEW or COMBINE job owns one working buffer W of K_w combined values, W(p) an 8-bit signed value from -127 to 127. Before its first soft value the job's buffer holds:

* mode NEW: W(p) = 0 for every p.
* mode COMBINE: W(p) = S(p) for p < N_cb, the value restored from the job's store region (section 6), and W(p) = 0 for p >= N_cb.

The combination of a soft value x with W(p) is W(p) = sat(W(p) + x), where sat clips to -127 and 127. A job sets SAT in its status if any combination of the job was clipped.

4.3 Position walk
-----------------

The job's first soft value goes to position k0 = R x K0_COL, where K0_COL is the descriptor's start column (firmware computes k0 = R (2 ceil(N_cb / (8R)) rv + 2) from the standard). The walk then visits positions in increasing order and continues at 0 after position N_cb - 1, so positions at or above N_cb are never visited. NULL positions are skipped. Every non-NULL position the walk visits takes the next received soft value. When E exceeds the number of non-NULL positions below N_cb, the walk passes the buffer more than once and a position is combined once per pass (repetition).

In pseudo-code, with x(m) the soft values received:

.. code-block:: text

   p = R * K0_COL
   for m in 0 .. n-1:
       while NULL(p): p = (p + 1 == N_cb) ? 0 : p + 1
       W(p) = sat(W(p) + x(m))
       p = (p + 1 == N_cb) ? 0 : p + 1

The descriptor checks of section 7.3 guarantee at least 44 non-NULL positions below N_cb, so the walk always ends.

5 Output Stream
===============

5.1 Block format
----------------

Every NEW or COMBINE job sends one block in the decoder's input format: three sections of ceil(K/16) beats, for d(0), d(1) and d(2) in that order, then one tail beat. Beat b of section i carries d(i) at k = 16b + n in lane n (``o_llr_tdata[6n+5:6n]``) for k < K, and zero in lanes with k >= K. The tail beat carries d(i) at k = K + t in lane 4i + t for t = 0 to 3, and zero in lanes 12 to 15. The first beat of the block has ``o_llr_tuser`` = 1 and the tail beat ``o_llr_tlast`` = 1. A block is therefore 3 ceil(K/16) + 1 beats long.

5.2 Output values
-----------------

The lane value of d(i) at k, held at position p, is

* +31 when i is 0 or 1 and k < F (a filler bit, known to be zero),
* otherwise o = sign(v) x min(31, (abs(v) + h) >> OUT_SHIFT) with v = W(p) after the job's last combination, h = 2^(OUT_SHIFT - 1) when OUT_SHIFT > 0 and h = 0 when OUT_SHIFT = 0.

The rounding is to the nearest value with ties away from zero, and the result saturates at 31 in magnitude. A position the job neither prefilled from the store nor combined therefore sends 0. A job aborted before its output started (section 7.4) sends the same number of beats with every lane zero, fillers included, and the same TUSER and TLAST.

6 Store
=======

6.1 Regions and groups
----------------------

The store holds ``STORE_CAP`` / 16 groups of 16 values. A job's region starts at group BASE of its descriptor and takes G = ceil(N_cb / 16) groups. Group BASE + g holds positions 16g to 16g + 15 of the job's circular buffer, and the positions from N_cb to 16G - 1 of the last group hold 0. Firmware allocates regions. The engine only checks that a region fits the store.

A job of mode NEW or COMBINE with STORE = 1 writes its whole region after its output, unless it is aborted first (section 7.4). The written values are W(p) for p < N_cb and 0 for the rest of the last group, each passed through the group compressor of section 6.2. A COMBINE job reads its whole region before its first soft value, passing each group through the restorer, which gives S(p).

6.2 Group compression
---------------------

With ``STORE_COMPRESS_EN`` = 0 every value is stored and restored exactly. With ``STORE_COMPRESS_EN`` = 1 a group of 16 values v(0) to v(15) is stored as follows, with M = ``MANT_W``.

1. a = the largest abs(v(l)) of the group, and BW = the number of bits of a (0 for a = 0, floor(log2 a) + 1 otherwise).
2. s = max(0, BW - (M - 1)), the group's shift.
3. q(l) = abs(v(l)) >> s, an (M - 1)-bit magnitude, and sign(l) = 1 when v(l) < 0 and q(l) > 0, else 0.

The group is restored as S(l) = 0 when q(l) = 0, and otherwise S(l) = +/- ((q(l) << s) + h) with h = 2^(s-1) for s > 0 and h = 0 for s = 0, negative when sign(l) = 1. A restored value is exact when a < 2^(M-1) and otherwise differs from v(l) by less than 2^s. A group takes 16 M + 3 bits, held in macro words of 16 M bits and a shift nibble, two nibbles to a byte.

6.3 Ordering
------------

The store behaves as if the jobs were processed one after another in the order they were accepted. A COMBINE job therefore restores the values written by the latest earlier job whose region covers the same groups, provided that job wrote its region. The engine holds a prefill whose region overlaps the region of an earlier job until that job's write-back has ended or is known not to happen. Groups that no job has written since reset hold unspecified values, and firmware treats every region as empty after a reset.

7 Registers
===========

7.1 Access rules
----------------

The APB4 port has 32-bit registers at word-aligned byte addresses. Every access completes with ``o_pready`` high in its access phase, so there are no wait states. A write to a read-only register or an unmapped address, or any access with ``i_paddr[1:0]`` not zero, changes nothing, sets ``ERROR.ADDRESS`` and ends with ``o_pslverr`` high. Reads of unmapped addresses return zero and end with ``o_pslverr`` low. ``i_pstrb`` selects the bytes written in read-write and W1C registers. Command registers (``POST``, ``ABORT``) act on any write with ``i_pstrb[0]`` set, taking all their fields from the whole write data, and ignore writes without it. ``i_pprot`` is ignored. Bits outside the fields of a register read as zero and are not stored.

Writes change only the shadow descriptor. A posted descriptor is copied whole into the queue, and the job never sees a later register write.

7.2 Register map
----------------

The table lists the registers. Access RW is read-write, RO read-only, WO write-only (reads return zero), W1C write 1 to clear and RC read-only with a pop on read.

=======  ==================  ======  ==========  =======================================================================
Offset   Name                Access  Reset       Description
=======  ==================  ======  ==========  =======================================================================
0x000    ``ID``              RO      0x48510100  Block identifier and version
0x004    ``BUILD``           RO      build       Build parameters
0x008    ``STORE_GROUPS``    RO      build       ``STORE_CAP`` / 16 in bits 16:0
0x010    ``DESC_K``          RW      0           K and F
0x014    ``DESC_E``          RW      0           E in bits 16:0
0x018    ``DESC_NCB``        RW      0           N_cb in bits 14:0
0x01C    ``DESC_CTRL``       RW      0           Start column, mode, store and output shift
0x020    ``DESC_BASE``       RW      0           First group of the store region in bits 16:0
0x024    ``POST``            WO      0           Post the shadow descriptor
0x028    ``NEXT_TAG``        RO      0           Tag of the next accepted post, bits 7:0
0x02C    ``ABORT``           WO      0           Abort a job by tag
0x030    ``QUEUE``           RO      0           Descriptor queue level, bits 2:0
0x034    ``ERROR``           W1C     0           Sticky error flags
0x038    ``IRQ_ENABLE``      RW      0           Interrupt enables
0x03C    ``IRQ_STATUS``      W1C     0           Interrupt causes
0x040    ``STATUS``          RC      0           Oldest status word, popped by the read
0x044    ``STATUS_LEVEL``    RO      0           Status words waiting, bits 3:0
0x048    ``JOB_COUNT``       RO      0           Status words entered into the status FIFO, wraps at 2^32
0x04C    ``CYCLE_COUNT``     RO      0           Clock cycles since reset, 0 in the first cycle after it, wraps at 2^32
=======  ==================  ======  ==========  =======================================================================

The fields of the registers with more than one field are given below.

======================  =========  ===========================================================
Register and bits       Field      Meaning
======================  =========  ===========================================================
``ID`` 31:16            BLOCK      Block identifier, 0x4851
``ID`` 15:8             MAJOR      Major version, 1
``ID`` 7:0              MINOR      Minor version, 0
``BUILD`` 0             CMP        ``STORE_COMPRESS_EN``
``BUILD`` 7:4           MANT       ``MANT_W``
``BUILD`` 11:8          WBUF       ``WBUF_N``
``BUILD`` 28:16         KMAX       ``K_MAX``
``DESC_K`` 12:0         K          Code block size
``DESC_K`` 21:16        F          Filler bits
``DESC_CTRL`` 6:0       K0_COL     Start column, k0 = R x K0_COL
``DESC_CTRL`` 9:8       MODE       0 NEW, 1 COMBINE, 2 DISCARD (3 is invalid)
``DESC_CTRL`` 12        STORE      Write the combined values back to the store
``DESC_CTRL`` 17:16     OUT_SHIFT  Output scaling shift, 0 to 3
``ABORT`` 7:0           TAG        Tag of the job to abort
``ABORT`` 8             GO         Request the abort
``POST`` 0              GO         Post the shadow descriptor
``ERROR`` 0             INVALID    Post refused, invalid descriptor
``ERROR`` 1             FULL       Post refused, queue full or the next tag still in flight
``ERROR`` 2             MISSED     Abort named a tag that was not in flight
``ERROR`` 3             FRAMING    A job had a framing fault
``ERROR`` 4             DISCARD    An input beat was discarded
``ERROR`` 5             ADDRESS    Bad APB address or write to a read-only register
``IRQ_ENABLE`` 0        DONE       Enable the job-done interrupt
``IRQ_ENABLE`` 1        ERROR      Enable the error interrupt
``IRQ_STATUS`` 0        DONE       A status word entered the status FIFO
``IRQ_STATUS`` 1        ERROR      An error event occurred (also when its bit was already set)
======================  =========  ===========================================================

``o_irq`` is high while any bit of ``IRQ_STATUS`` is set together with its enable.

``ERROR.FRAMING`` and ``ERROR.DISCARD`` are set by the second clock edge after the transfer of the beat that shows the fault. For a job that begins with a first beat held under rule 3 of section 3.3, they are set no later than the cycle its status word enters the status FIFO.

7.3 Posting a job
-----------------

A write to ``POST`` with GO set validates the shadow descriptor and, if it is valid and the queue holds fewer than four entries, appends it to the queue with the tag ``NEXT_TAG`` and increments ``NEXT_TAG`` (modulo 256). The write ends with ``o_pslverr`` low. Otherwise nothing is queued, the write ends with ``o_pslverr`` high and ``ERROR.INVALID`` or ``ERROR.FULL`` is set (INVALID when both apply). With R, K_Pi and K_w of section 4.1, a descriptor is invalid when any of the following holds, whatever its mode.

* K is below 40 or above ``K_MAX``, or K is not a multiple of 8.
* F is above K - 40. (The field limits F to 63.)
* E is zero.
* N_cb is not above K_Pi, or N_cb is above K_w.
* R x K0_COL is not below N_cb, or K0_COL is 32 or more and odd.
* MODE is 3.
* BASE + ceil(N_cb / 16) is above ``STORE_CAP`` / 16.

These bounds leave at least 44 non-NULL positions below N_cb. The standard's K0_COL = 2 ceil(N_cb / (8R)) rv + 2 is always even, so every k0 of the standard is accepted, and it is below N_cb for every rv when N_cb is above K_Pi.

The queue level counts the entries not yet taken by the prefill stage, and a post is refused as full when the level is four in the access cycle, even if an entry leaves in that cycle. A post is also refused as full while the job that holds the tag ``NEXT_TAG`` has not ended. This can happen only after the tags wrap, when a job held in output or write-back has been passed by 255 later jobs that ended before it (section 7.5). The post is accepted with that tag once the job has ended. The prefill and accumulate stages each hold one job ahead of its input, in every mode and build, so up to six jobs can be accepted before the first input beat arrives. The cycle in which the prefill stage takes a job is free, from the cycle after the input of the job two ahead of it is complete to the transfer of the job's own first beat (a first beat held under rule 3 of section 3.3 can be transferred earlier).

7.4 Aborting a job
------------------

A write to ``ABORT`` with GO set names a job by its tag. A job is in flight from the cycle after its post is accepted until the cycle its status word enters the status FIFO. If the named job is in flight in the access cycle, the abort is accepted. Otherwise nothing changes and ``ERROR.MISSED`` is set. An abort of a job that is already aborted is accepted and changes nothing.

An aborted job still consumes its input under section 3.3, runs its prefill and accumulate stages as usual and returns one status word, with FRAMING, SAT and RECEIVED as if it had not been aborted. Its effect on the output and the store depends on how far the job has gone, and the status field ABORT records it.

======  =================================================================================================
ABORT   Case and effect
======  =================================================================================================
0       Not aborted.
1       Accepted before the job's output started, or the job is a DISCARD job. The block is sent with every lane zero (section 5.2), and nothing is written to the store. A DISCARD job is otherwise unchanged.
2       Accepted in or after the cycle the job's output started, and before its write-back started or in a job that has no write-back. The block is sent unchanged, and nothing is written to the store.
3       Accepted in or after the cycle the job's write-back started. The block is sent unchanged and the write-back completes.
======  =================================================================================================

The access cycle of an abort is the cycle of its write in which ``i_psel`` and ``i_penable`` are both high. The output of a job starts in the cycle its first beat is first presented with ``o_llr_tvalid`` high.

The start of a write-back is not shown at the ports, but its cycle follows from them. Let T be the cycle in which the job's tail beat is transferred. The write-back of a job with STORE = 1 that has not been aborted starts in cycle S = Y + 1, where Y is the first cycle from T + 1 on in which both of the following hold:

* every earlier job has ended, its status word entering the FIFO in cycle Y or before,
* with ``WBUF_N`` = 2, no later COMBINE job reads the store for its prefill or has its prefill about to start.

The second condition always holds with ``WBUF_N`` = 3, and with ``WBUF_N`` = 2 whenever no COMBINE job was accepted after the job in cycle Y - 1 or before. A write-back therefore starts in cycle T + 2 when every earlier job has ended by cycle T + 1 and no COMBINE job was accepted after it by cycle T. A lone job (nothing else posted until it has ended) is the simplest such case. A test can place T by holding ``i_llr_tready`` low while the tail beat is presented and raising it in a chosen cycle.

The table gives the outcome of an abort of such a job by its access cycle A. E is the cycle in which the job's status word enters the FIFO after its write-back. With ``IRQ_ENABLE.DONE`` set, ``o_irq`` rises in cycle E + 1. The entry cycles assume room in the status FIFO and no other word entering first (section 7.5).

=======================  =========  ===========================  ==================================
Access cycle A           ABORT      Store region afterwards      Status word enters the FIFO
=======================  =========  ===========================  ==================================
Output start to T        2          Unchanged                    T + 1
T + 1 to S - 1           2          Unchanged                    A + 1
S to E - 1               3          The job's values             E
E or later               0          The job's values             E
=======================  =========  ===========================  ==================================

In the last row the abort is missed and sets ``ERROR.MISSED``. For a job whose write-back starts in T + 2, an abort in cycle T + 1 still cancels the write-back, and one in T + 2 finds it started. An abort that cancels a write-back waiting to start (S later than T + 2) gets ABORT 2 in the same way. The job's values are the compressed values that section 6.1 gives for its write-back, and a later COMBINE job of the same region restores them. An unchanged region holds what the latest earlier job that wrote it left there (section 6.3). The block is sent unchanged in every row.

The region thus holds either all of the job's values or none of them, and ABORT says which: 0 or 3 for all, 2 for none. The job returns exactly one status word. A later COMBINE job whose region overlaps waits until the write-back has ended or has been cancelled, so it restores the values the table gives.

7.5 Status words
----------------

Every accepted job returns exactly one status word, placed in an eight-entry status FIFO when the job ends. A DISCARD job ends in the cycle after it takes its last beat (under rule 3 of section 3.3, the beat that cuts it short). A job with STORE = 0, or one aborted before its write-back started, ends in the cycle after its tail beat is transferred, or later under section 7.4. Any other job ends when its write-back has ended. Status words therefore enter the FIFO in the order the jobs end. This is the order of acceptance, except that a job can end before an earlier job whose output or write-back is still running (a DISCARD job, or a job without write-back). While the FIFO is full, a job that ends waits, and its stage holds, until a status word is read.

At most one status word enters the FIFO in a cycle. When jobs end in the same cycle, or wait together for room in a full FIFO, their words enter one per cycle in the order the jobs were accepted. Each job holds its stage until its word has entered. At most three jobs can meet this way: a job ending its write-back, a later job ending after its output and a still later DISCARD job ending its input. Such a job is still in flight, so an abort of it is accepted. Its word then carries ABORT 3, 2 or 1 respectively (unless the job was aborted before), and nothing else changes.

The port sequences below make jobs meet.

* Two jobs end in the same cycle when the tail beat of a job with STORE = 0 is transferred in the same cycle T as the last input beat of a DISCARD job accepted after it. Both end in the next cycle, T + 1. With room in the FIFO and no write-back ending in those cycles, the older job's word enters in T + 1 and the DISCARD job's word in T + 2. To line the transfers up, a test holds ``i_llr_tready`` low while the tail beat is presented and holds back the DISCARD job's last beat, then presents that beat and raises ``i_llr_tready`` in one cycle in which ``o_soft_tready`` is high. A DISCARD job takes a beat in every cycle in which its input is open.
* With the FIFO full (``STATUS_LEVEL`` = 8), a job with STORE = 1, a later job with STORE = 0 and a later DISCARD job can all end and wait. Each read of ``STATUS`` then lets exactly one word enter, in the cycle after the read's access cycle, and the three words enter in that order.

A read of ``STATUS`` returns the oldest status word and removes it from the FIFO. A read of an empty FIFO returns zero and changes nothing. The fields are given below.

======  ===========  =====================================================================
Bits    Field        Meaning
======  ===========  =====================================================================
7:0     TAG          Job tag assigned at post
9:8     MODE         The descriptor's MODE
11:10   ABORT        Abort case of section 7.4
12      FRAMING      A framing rule of section 3.3 (rules 2 to 4) applied to the job
13      SAT          A combination of the job was clipped (section 4.2), always 0 for DISCARD
30:14   RECEIVED     Soft values received, n of section 3.3
31      VALID        1 in every status word
======  ===========  =====================================================================

7.6 Same-cycle events
---------------------

An APB access sets its ``ERROR`` and ``IRQ_STATUS.ERROR`` bits at the clock edge that ends its access cycle.

Where a register access meets an internal update in the same cycle, the outcome is as follows.

* A W1C write to ``ERROR`` or ``IRQ_STATUS`` in the cycle an event sets the same bit leaves the bit set.
* A read of a counter, ``STATUS_LEVEL``, ``QUEUE`` or ``NEXT_TAG`` returns the value before any update of that cycle.
* A read of ``STATUS`` in the cycle a status word enters an empty FIFO returns zero, and the word stays in the FIFO.
* An abort in the cycle the named job's status word enters the FIFO is missed.

8 Reset
=======

Reset empties the descriptor queue, every stage and the status FIFO, and clears every register of section 7 except the shadow descriptor, which also returns to zero. ``NEXT_TAG`` returns to 0. Jobs in flight are lost without a status word. The working buffers and the store are not reset. While ``i_rst_n`` is low, ``o_soft_tready``, ``o_llr_tvalid``, ``o_pready`` and ``o_irq`` are low, so no port accepts or offers a transfer. An APB access or input beat in the first cycle after ``i_rst_n`` rises is served normally, and so is an APB access whose setup phase falls in the last reset cycle. After reset the first job discards input beats until a first beat (section 3.3).

9 Performance
=============

The figures below are targets of the implementation, measured at the top level by ``make test``. None of them changes a value at the ports.

* While a job is in the accumulate stage, the input stream takes one beat per cycle within a column, plus one cycle for each column end that a beat crosses. A wrap at N_cb counts as a column end.
* The output stream sends one beat per cycle within a block while ``i_llr_tready`` stays high.
* At K = 6144, E = 6912, N_cb = 18528, mode COMBINE with STORE = 1, back to back without backpressure, the sustained block period, tail beat to tail beat, is at most 2796 cycles once the pipeline is full.
* With ``WBUF_N`` = 2, when every earlier block has been sent, ``i_llr_tready`` is high and the status FIFO has at least four free entries, the first beat of a block is presented at most 40 cycles after the job's last input beat is transferred. The figure does not apply when that beat is a first beat held under rule 3 of section 3.3, because such a beat can be transferred before the job is posted or prefilled.
