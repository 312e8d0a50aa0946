Interface specification
=======================

This document specifies what you see at the ports and registers of both
Narva-LDPC tops. It is enough to verify the block from, and where two requests
can meet on one address or resource it states the outcome or that the order is
free.

Conventions
-----------

All memory structures are little-endian. Word ``w`` of a descriptor or record
is at byte offset ``4*w``, and bit ``b`` of word ``w`` is bit ``32*w+b`` of the
512-bit structure (the positions given by the ``NRV_D_*`` and ``NRV_R_*``
macros of ``rtl/common/nrv_defs.vh`` and by ``include/nrv_ldpc_regs.h``).

Bit streams (transport blocks, decoded blocks and rate-matched output) are
packed most significant bit first: bit ``i`` of a stream is bit ``7 - i%8`` of
byte ``i/8``. A stream whose length is not a multiple of eight ends with zero
bits up to the byte boundary.

A soft bit is one byte of 8-bit two's complement. It is positive for a zero
bit, as in TS 38.212, and -128 is read as -127. Soft bit ``i`` of a transport
block is the LLR of coded bit ``i`` of the rate-matched and concatenated
output of TS 38.212 clauses 5.4.2 and 5.5 for that TB.

Descriptors
-----------

A descriptor is 64 bytes. Decode and encode descriptors share one layout, and
an encode job ignores the fields marked decode only.

=====  ======  ================  =================================================
Word   Bits    Field             Meaning
=====  ======  ================  =================================================
0      15:0    tag               returned in the completion record
0      19:16   opcode            1 decode, 2 encode
0      20      bg2               0 base graph 1, 1 base graph 2
0      21      new_data          decode only: new transmission, no HARQ fetch
0      22      harq_en           decode only: fetch and write back HARQ buffers
0      23      et_en             decode only: early termination
0      24      pool_en           decode only: iteration pool
0      25      lbrm_en           limited-buffer rate matching
0      27:26   rv                redundancy version 0 to 3
1      19:0    A                 TB size in bits, without TB CRC
2      31:0    G                 total coded bits of the TB
3      3:0     Qm                modulation order 1, 2, 4, 6 or 8
3      6:4     NL                transmission layers 1 to 4
3      10:8    shift             decode only: LLR right shift 0 to 7
3      15:12   offset            decode only: min-sum offset 0 to 15
3      20:16   max_iter          decode only: maximum iterations 1 to 31
3      28:24   iter_cap          decode only: iteration cap with the pool
4      31:0    tbs_lbrm          TBS_LBRM when lbrm_en is set
6-7    63:0    in_addr           soft bits (decode) or TB bytes (encode)
8-9    63:0    out_addr          decoded TB (decode) or coded bits (encode)
10-11  63:0    harq_addr         decode only: HARQ buffer of code block 0
12-13  63:0    cookie            returned in the completion record
=====  ======  ================  =================================================

Reserved bits are ignored.

Derived parameters
------------------

The block derives the code-block parameters from the descriptor exactly as TS
38.212 clauses 5.2.2 and 5.4.2.1 give them. The TB CRC is CRC24A when A is
above 3824 and CRC16 otherwise (L = 24 or 16), and ``B = A + L``. The
code-block size limit Kcb, the number of code blocks C, K', Kb, Zc, K and the
filler count ``F = K - K'`` follow clause 5.2.2 with ``C' = C``. N is ``66 Zc``
(BG1) or ``50 Zc`` (BG2).

Without lbrm_en, ``Ncb = N``. With it, ``Ncb = min(N, floor(3 tbs_lbrm / (2 C)))``,
that is ``R_LBRM = 2/3``. The start of each redundancy version is
``k0 = floor(x Ncb / N) Zc`` with x equal to 0, 17, 33 and 56 (BG1) or 0, 13,
25 and 43 (BG2) for rv 0 to 3. With ``Q = G / (NL Qm)``, code block r gets
``E_r = NL Qm floor(Q / C)`` when ``r < C - (Q mod C)`` and
``E_r = NL Qm ceil(Q / C)`` otherwise.

The HARQ buffer of code block r holds Ncb bytes, one combined LLR per
circular-buffer position, at ``harq_addr + r * ceil(Ncb/64) * 64``.

Limits and parameter errors
---------------------------

A job completes with status parameter error, moves no data and leaves every
HARQ buffer untouched when any of these holds:

* the opcode is neither 1 nor 2, or it does not match the type of its ring;
* Qm is not 1, 2, 4, 6 or 8, or NL is not 1 to 4;
* A is below 24 or not a multiple of 8;
* C is above 64, or C is above 1 and B is not a multiple of ``8 C``;
* Zc is above the lane count of the build (``NRV_LANES``, 384 by default);
* G is zero, G is not a multiple of ``NL Qm``, or ``G / (NL Qm)`` is below C;
* Ncb is below ``K - 2 Zc``, which a small tbs_lbrm can cause;
* any E_r is above ``16 (Ncb - F)``, more than sixteen transmissions of a
  position;
* decode only: max_iter is zero, pool_en is set with iter_cap below max_iter,
  or harq_en is set and harq_addr is not a multiple of 64.

Completion records
------------------

A completion record is 64 bytes.

=====  ======  ================  ======================================================
Word   Bits    Field             Meaning
=====  ======  ================  ======================================================
0      15:0    tag               the descriptor's tag
0      19:16   opcode            the descriptor's opcode
0      22:20   ring              ring number
0      31:24   status            see the status codes
1      0       tb_crc_ok         decode: the TB CRC passed
1      7:4     phase             DMA error phase, zero otherwise
1      14:8    C                 number of code blocks (zero after a parameter error)
1      22:16   fail_count        decode: code blocks that are not good
2-3    63:0    fail_map          decode: bit r set when code block r is not good
4      15:0    iter_sum          decode: iterations summed over the code blocks
4      23:16   iter_min          decode: fewest iterations of a code block
4      31:24   iter_max          decode: most iterations of a code block
5      15:0    desc_index        descriptor index in its ring
6-7    63:0    cookie            the descriptor's cookie
=====  ======  ================  ======================================================

A code block is good when it converged and its CRC passed. Its CRC is CRC24B
when C is above 1 and the TB CRC when C is 1. Fields that do not apply are
zero, including the iteration fields of a job that decoded no code block.

=======  ==================  =====================================================
Status   Name                Meaning
=======  ==================  =====================================================
0        ok                  the job ran, a CRC failure is reported in the fields
1        parameter error     a limit above was broken, no data moved
2        DMA read error      a read returned SLVERR or DECERR, see phase
3        DMA write error     a write returned SLVERR or DECERR, see phase
4        aborted             the ring was aborted while the job was fetched
5        flushed             the ring was flushed, the job never ran
6        length error        inline: the TB's stream was too short or too long
7        sequence error      inline: the stream's tags skipped this command
=======  ==================  =====================================================

==========  ===================
Phase       Transfer
==========  ===================
2           soft-bit read
3           HARQ fetch
4           HARQ write-back
5           TB read
6           output write
==========  ===================
