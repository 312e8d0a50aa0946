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
0      29:28   harq_fmt          decode only: HARQ buffer format, 0 8 bits, 1 5 bits,
                                 2 4 bits (see HARQ buffers)
1      19:0    A                 TB size in bits, without TB CRC
2      31:0    G                 total coded bits of the TB
3      3:0     Qm                modulation order 1, 2, 4, 6 or 8
3      6:4     NL                transmission layers 1 to 4
3      10:8    shift             decode only: LLR right shift 0 to 7
3      15:12   offset            decode only: min-sum offset 0 to 15
3      20:16   max_iter          decode only: maximum iterations 1 to 31
3      28:24   iter_cap          decode only: iteration cap with the pool
4      31:0    tbs_lbrm          TBS_LBRM when lbrm_en is set
5      4:0     skip_thr          decode only: layer-skipping threshold 0 to 31, 0 off
                                 (see Layer skipping)
6-7    63:0    in_addr           soft bits (decode) or TB bytes (encode)
8-9    63:0    out_addr          decoded TB (decode) or coded bits (encode)
10-11  63:0    harq_addr         decode only: HARQ buffer of code block 0
12-13  63:0    cookie            returned in the completion record
=====  ======  ================  =================================================

Reserved bits are ignored.

LLR shift and offset
--------------------

A core turns each combined soft bit x into a 6-bit channel LLR. It shifts
the magnitude right by shift with rounding half away from zero, which gives
``(abs(x) + 2^(shift-1)) >> shift`` for a shift above 0 and ``abs(x)`` at
shift 0, then restores the sign and saturates the result to -31..31. At shift
1, for example, x = 3 gives 2 and x = -3 gives -2. A filler position loads as
+31 whatever the shift. Every check node gives each of its messages the
magnitude ``max(m - offset, 0)``, where m is the smallest of the other input
magnitudes, limited to 31. Shift and offset act on the quantized LLR, so the
best values depend on the scale that the demapper gives the soft bits as well
as on the code. You program them per job.

The settings below gave the lowest frame error rate near FER 1e-2 with QPSK
on AWGN, 8 iterations and Zc 64, when the soft bits carry the channel LLR
times 8, rounded and saturated to -127..127. They were chosen on one set of
frames and measured on another. Every code runs at shift 1, where the channel
LLR step is 1/4, with offset 2, which is 0.5 in LLR units. If your demapper
uses another scale, change the shift by one for every factor of two. Plain
min-sum (offset 0) loses more than 1 dB at these rates.

==========  ==========  =====  ======
Base graph  Code rate   shift  offset
==========  ==========  =====  ======
1           1/3         1      2
1           2/3         1      2
2           1/5         1      2
2           1/2         1      2
==========  ==========  =====  ======

The adjustment tables below (see the next section) go with these settings,
and one table serves both code rates of its graph. Every row not listed has
an adjustment of 0.

==========  ==============================  ==========
Base graph  Rows                            Adjustment
==========  ==============================  ==========
1           0 to 3, 5 to 12, 14 and 15      1
1           4                               -2
2           0 and 6                         1
2           22, 25, 27, 29, 31, 35 and 37   -1
==========  ==============================  ==========

As register values:

==================  ============  ==================  ============
Register            Value         Register            Value
==================  ============  ==================  ============
OFFSET_BG1_0        0x111E1111    OFFSET_BG2_0        0x01000001
OFFSET_BG1_1        0x11011111    OFFSET_BG2_1        0x00000000
OFFSET_BG1_2        0x00000000    OFFSET_BG2_2        0x0F000000
OFFSET_BG1_3        0x00000000    OFFSET_BG2_3        0xF0F0F0F0
OFFSET_BG1_4        0x00000000    OFFSET_BG2_4        0x00F0F000
OFFSET_BG1_5        0x00000000    OFFSET_BG2_5        0x00000000
==================  ============  ==================  ============

Offset per layer
----------------

Each check node can take its own offset. The offset of the layer of
base-graph row r is ``min(max(offset + adj[r], 0), 15)``, where offset is the
descriptor's and ``adj[r]`` is a signed 4-bit entry (-8 to 7) of the table of
the job's base graph. BG1 has 46 entries and BG2 42. Both tables reset to
zero, so a block whose tables are never written decodes with the
descriptor's offset in every layer. Row r is the row of the base-graph table
in TS 38.212, not the position of the layer in the processing order. The
message magnitude stays at 5 bits whatever the entry.

Entry r of a table lies in word ``r / 8``, bits ``4 (r mod 8) + 3`` to
``4 (r mod 8)``. BG1 uses OFFSET_BG1_0 to OFFSET_BG1_5 and BG2 uses
OFFSET_BG2_0 to OFFSET_BG2_5. Bits of entries past the last row (BG1 entries
46 and 47, BG2 entries 42 to 47) read as zero and ignore writes.

You can write a table only while the decode path holds no job, which
DEC_STATUS bit 0 shows. A table write at any other time gets SLVERR and
changes nothing. The decode path holds a job in these cases:

* lookaside: a ring of type decode is running (state 1), or a descriptor it
  took has no completion record written yet (STATUS bit 4);
* inline: CMD_STATUS counts a command, or a command that the decode path took
  has not sent its TLAST beat;
* either build: a job fetched or taken for the decode path has not completed
  there, so a code block of it can still be in rate recovery, in a core or in
  reassembly. This also covers the decode jobs of a ring whose type was
  changed while it held them.

A write to any of the twelve table words counts as a table write, whatever
its strobes. DEC_STATUS bit 0 reads one exactly when a table or DEC_CTRL
write taking effect in the cycle of the read would be accepted.

DEC_CTRL switches the min1 correction of the check node (see Min1
correction) for each base graph. A DEC_CTRL write follows the rule of a table
write. It is accepted only while the decode path holds no job, and at any
other time it gets SLVERR and changes nothing, whatever its strobes. An
accepted write changes the bits whose byte strobe is set, so a write with
strobe bit 0 clear leaves DEC_CTRL as it was. Reads always return the value
in place.

Every code block of a job therefore decodes with the tables and the DEC_CTRL
value of the last writes accepted before the CTRL write that enabled its ring
(lookaside) or before its CMD_PUSH (inline). The recommended entries are
listed above, next to the shift and offset of each code.

Min1 correction
---------------

The check node of a layer finds the two smallest magnitudes min1 and min2 of
``min(|Q|, 31)`` over the layer's edges, with the gap min2 - min1. Every
message of the layer takes the layer's offset o, except that with the
correction on the messages that carry min1 take the offset below. The message
of the edge that holds min1 carries min2 and always takes o.

===================  ======================================
min1 and min2        Offset of the messages that carry min1
===================  ======================================
min2 is 31           o
min2 equals min1     ``min(o + 1, 15)``
gap of 4 to 11       ``max(o - 1, 0)``
any other gap        o
===================  ======================================

The first row that applies is taken, so two equal minima of 31 keep o. Among
equal magnitudes, the edge that the core reads first in the layer holds min1.
The document "Layer order" lists the read order of every layer, and a model
must break ties in the same order to match the core. Every magnitude is
``max(min - offset, 0)``, and the next iteration removes exactly the message
that was sent.

DEC_CTRL bit 0 switches the correction for BG1 and bit 1 for BG2, and both
are on after reset (0x3). With a bit cleared, that graph decodes with the
layer offsets alone, and with DEC_CTRL and both tables at zero the core is
plain offset min-sum with the descriptor's offset.

Layer skipping
--------------

Once a code block has nearly converged, most of its layers change nothing,
and a core can leave them out to save cycles. A code block decides which
layers to skip from its own messages alone, so its decoded bits, iteration
count and converged flag never depend on the code block in the other half,
on the core that decodes it or on timing. You enable skipping per job with
``skip_thr``. At 0 every layer is processed in every iteration and the block
decodes exactly as the other sections describe.

A processing of the layer of base-graph row r is settled when both of these
hold in every lane below Zc:

* the smallest check-node input magnitude ``min(|Q|, 31)`` over the edges of
  row r, leaving out the edge on the row's degree-one column, is at least
  ``skip_thr``;
* the XOR of the hard decisions of the posteriors that the layer reads is
  zero.

Rows 0 to 3 have no degree-one column, so their magnitude test takes min1.
Every row r from 4 on has exactly one, its extension parity column, which is
column r + 22 in BG1 (columns 26 to 67) and column r + 10 in BG2 (columns 14
to 51). The Q of that edge is its own channel LLR in every iteration, and 0
where the column was not transmitted, so it is left out of the magnitude test
but kept in the parity. For these rows the test takes min2 when the index of min1
names the degree-one edge and min1 otherwise. The parity term is exactly the
one that early termination evaluates for the layer (microarchitecture,
section "Decoding algorithm"), so the core reuses that reduction.

The layer of row r is skipped in iteration t of a code block when all of
these hold:

* ``skip_thr`` is not 0;
* t is even and at least 4;
* the two most recent processings of the layer in this code block were both
  settled.

Every layer is processed in every odd iteration, so no layer is skipped twice
in a row and iterations 1 to 3 process every layer. An iteration in which the
layer was skipped is not a processing. A layer that settles in iterations 2
and 3 is skipped in iteration 4, and if it settles again in iteration 5 it is
skipped in iteration 6 as well. The settled state of every layer is cleared
when a code block starts.

A skipped layer reads and writes nothing. Its words in the minimum and sign
memories keep the messages of its last processing, and the posteriors of its
columns keep their values. The layers keep their order, and a skipped layer
counts toward its iteration. Iterations used, max_iter, iter_cap and the
iteration pool count iterations exactly as without skipping, and the
completion record is unchanged.

The settled state of a layer is updated only by a processing whose writes
are enabled, at the point where the layer's minimum-memory word is written.
In a core, a layer issued while its half is masked, a layer drained with its
writes off after a stream pause and a layer of an aborted code block leave it
unchanged, so a stream iteration that restarts takes the same decisions.

A code block has converged after iteration t when no posterior changed sign
and the parity (the XOR above) of every processed layer was zero during t,
and, if any layer was skipped in t, the same held during iteration t - 1.
With no layer skipped in t this is the rule without skipping, in which every
layer is processed.
Every layer skipped in t was processed in t - 1, so the hard decisions of a
converged code block have not changed since iteration t - 1 began and satisfy
every parity check. The flag of a code block that runs to its last
iteration, with early termination off or without converging, follows the
same rule. With early termination on, a code block therefore never stops
after an even iteration in which it skipped a layer, because it would have
stopped after the iteration before.

A core leaves a layer out of its issue stream for a stream iteration when no
half may write it, that is, when each half skips it, is empty or is known to
be masked for that iteration. The first and the last layer of the layer
order are never left out, because they carry the start and the decision of
the stream iteration. A half that skips a layer its partner processes, or
the first or last layer, runs the layer with its writes off. A code block
that reads a stream iteration ahead of its decision and then turns out to
have converged may have layers left out of that iteration, which STAT_LEFT_OUT
counts and STAT_SKIPPED does not. The saving in cycles therefore
depends on which code blocks share a core, while the decoded result does
not.

The recommended ``skip_thr`` is 4 for both base graphs. The frame-error-rate
study in the microarchitecture (section "Frame error rate") chose it and
found no loss at FER 1e-2 on any of its four codes. With early termination on
near that point, skipping saves about 1 % of the edges and can add up to 3 %,
because a code block that skips a layer in an even iteration stops after the
next odd one at the earliest.

STAT_SKIPPED and STAT_LEFT_OUT show how often layers were skipped (section
"Registers").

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

HARQ buffers
------------

A decode job with harq_en set keeps one HARQ buffer per code block, with one
entry per circular-buffer position (Ncb entries). The combiner adds the
fetched buffer and the soft bits of this transmission at 8 bits, and the
decoder core loads that 8-bit sum, so the format changes only what is stored.
harq_fmt selects b, the bits per entry:

========  ====  ======================================================
harq_fmt  b     Entry
========  ====  ======================================================
0         8     the combined LLR, 8-bit two's complement
1         5     sign in bit 4, level index 0 to 15 in bits 3:0
2         4     sign in bit 3, level index 0 to 7 in bits 2:0
3         none  parameter error when harq_en is set
========  ====  ======================================================

Without harq_en the field is ignored. The buffer of code block r lies at
``harq_addr + r * ceil(Ncb b / 512) * 64``, so every buffer starts on a
64-byte boundary, and harq_fmt 0 gives a stride of ``ceil(Ncb/64) * 64``
bytes. Entry j occupies bits ``j b`` to ``j b + b - 1`` of the buffer taken as
one little-endian bit string, where bit k is bit ``k mod 8`` of byte
``floor(k/8)`` and entry bit 0 is the lowest. A 5-bit entry can therefore
straddle two bytes and two 64-byte beats. A write-back covers exactly
``ceil(Ncb b / 8)`` bytes. The bits after the last entry in its byte are
written as zero, and the bytes after that byte are never written.

A compressed entry holds a level index i and a sign. It reads as
``+L[i]``, or ``-L[i]`` with the sign set, from the table of its format, and
an entry with the sign set and index 0 reads as 0.

=====  =======================================================================
b      Levels L[0] to L[2^(b-1) - 1]
=====  =======================================================================
5      0, 1, 3, 5, 7, 9, 11, 13, 15, 17, 19, 21, 27, 30, 37, 127
4      0, 3, 8, 11, 16, 19, 27, 127
=====  =======================================================================

Both base graphs use the same tables. A combined value x in -127..127 is
stored with the index of the level nearest to ``abs(x)``, and when
``abs(x)`` lies exactly halfway between two levels the lower one is taken.
The sign is set only when x is negative and the index is not 0. Zero (a
punctured or never received position) and +127 (a filler position) are
therefore stored exactly, and the stored value of -x is the negative of that
of x. An 8-bit entry is written as the combined value, from -127 to 127. A
fetched 8-bit entry of -128, which software or a previous owner of the
memory may leave there, reads as -127, as a soft bit does.

After every transmission each HARQ buffer holds, bit for bit in the layout
above, ``compress(sat8(expand(H) + S))``. H is the buffer fetched, or zero
for a new-data job, S is the exact sum of this transmission's soft bits at
each position, and filler positions are +127. For harq_fmt 0 this is the
saturated sum itself.

You allocate each buffer by the stride of its format, and keep one format for
all transmissions of a HARQ process. A buffer fetched in another format than
it was written in gives wrong LLRs, with no error and no hang. A format with
more bits than the allocation was made for also writes past the allocation,
because its stride and its write-back are longer.

Each code block with HARQ on moves the following over the AXI4 manager, where
a beat is 64 bytes.

===========================  ===========================  ============================
Transfer                     Beats                        BG1, Zc 384 (Ncb = 25,344)
===========================  ===========================  ============================
HARQ fetch (not new data)    ``ceil(Ncb b / 512)``        396, 248 and 198 for b = 8, 5, 4
HARQ write-back              ``ceil(Ncb b / 512)``, with  the same, of 25,344, 15,840
                             ``ceil(Ncb b / 8)`` bytes    and 12,672 bytes
===========================  ===========================  ============================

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
  or harq_en is set and harq_addr is not a multiple of 64 or harq_fmt is 3.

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
1      3:2     resp              AXI response of the first DMA error (2 SLVERR, 3 DECERR), zero otherwise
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

A decode job that ends before all its code blocks were decoded (an error or
an abort) reports tb_crc_ok as zero, and every code block that was not
decoded counts as not good in fail_count and fail_map. A job with a parameter
error or a sequence error, and a job aborted or flushed before it reached its
path, reports C, fail_count and fail_map as zero. When a job meets more than one event, a decode job
reports aborted ahead of any DMA error, and an encode job reports a DMA read
error, then a DMA write error, ahead of aborted.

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

Top-level ports
---------------

Both tops run on one clock and one synchronous active-low reset. The lookaside
top (``nrv_ldpc_lookaside_top``) and the inline top (``nrv_ldpc_inline_top``)
take the parameter ``NRV_LANES`` (``LANES``), which sets the largest lifting
size the build decodes.

=====================  =====  =====  ====================================================
Port                   Dir    Width  Meaning
=====================  =====  =====  ====================================================
clk                    in     1      450 MHz clock
rst_n                  in     1      synchronous reset, active low
s_axil_awvalid         in     1      AXI4-Lite register port, write address
s_axil_awready         out    1
s_axil_awaddr          in     12     byte address, bits 1:0 ignored
s_axil_awprot          in     3      ignored
s_axil_wvalid          in     1      write data
s_axil_wready          out    1
s_axil_wdata           in     32
s_axil_wstrb           in     4      a byte lane without its strobe keeps its value
s_axil_bvalid          out    1      write response, OKAY except a refused offset-table write (SLVERR)
s_axil_bready          in     1
s_axil_bresp           out    2
s_axil_arvalid         in     1      read address
s_axil_arready         out    1
s_axil_araddr          in     12
s_axil_arprot          in     3      ignored
s_axil_rvalid          out    1      read data, always OKAY, unmapped addresses read 0
s_axil_rready          in     1
s_axil_rdata           out    32
s_axil_rresp           out    2
m_axi_aw*              out           AXI4 write address: awid (4), awaddr (64), awlen (8),
                                     awsize (3, always 6), awburst (2, always INCR),
                                     awcache (4, 0011), awprot (3, 000), awvalid, awready in
m_axi_w*               out           wdata (512), wstrb (64), wlast, wvalid, wready in
m_axi_b*               in            bid (4), bresp (2), bvalid, bready out
m_axi_ar*              out           arid (4), araddr (64), arlen (8), arsize (3),
                                     arburst (2), arcache (4), arprot (3), arvalid,
                                     arready in
m_axi_r*               in            rid (4), rdata (512), rresp (2), rlast, rvalid,
                                     rready out
irq                    out    1      level interrupt, OR of the enabled status bits
=====================  =====  =====  ====================================================

The inline top has the same register and AXI4 ports, and these streams in
addition:

=====================  =====  =====  ====================================================
Port                   Dir    Width  Meaning
=====================  =====  =====  ====================================================
s_axis_soft_tvalid     in     1      soft bits, 64 a beat
s_axis_soft_tready     out    1
s_axis_soft_tdata      in     512    soft bit ``i`` of the beat in byte ``i``
s_axis_soft_tkeep      in     64     leading bytes valid on the TLAST beat, ignored on others
s_axis_soft_tlast      in     1      last beat of a TB
s_axis_soft_tuser      in     16     the command tag of the TB, on every beat
m_axis_dec_tvalid      out    1      decoded TB bytes, 32 a beat
m_axis_dec_tready      in     1
m_axis_dec_tdata       out    256    byte ``i`` of the beat in bits ``8i+7`` to ``8i``
m_axis_dec_tkeep       out    32     leading bytes valid, zero on a beat without payload
m_axis_dec_tlast       out    1      last beat of a command
m_axis_dec_tuser       out    64     status sideband, valid on the TLAST beat
=====================  =====  =====  ====================================================

The status sideband carries the tag (bits 15:0), the status (23:16),
tb_crc_ok (24), resp (27:26), the phase (31:28), C (38:32), fail_count (46:40), iter_min
(55:48) and iter_max (63:56), with the meanings of the completion record.

Registers
---------

The register port is 32 bits wide. Read-only fields ignore writes, and writes
to unmapped addresses are ignored. Every access gets OKAY except a refused
offset-table or DEC_CTRL write, which gets SLVERR.

======  =================  ======  ===================================================
Offset  Register           Access  Contents
======  =================  ======  ===================================================
0x000   ID                 RO      0x4E52564C
0x004   VERSION            RO      0x00010300
0x008   CAPS               RO      [8:0] lane count, [16] encoder present,
                                   [17] inline variant, [27:24] number of rings
0x010   IRQ_STATUS         W1C     [7:0] ring n wrote a completion record,
                                   [15:8] ring n entered the error state,
                                   [16] inline command dropped on a full FIFO
                                   (stays zero in the lookaside build)
0x014   IRQ_ENABLE         RW      same layout as IRQ_STATUS, bit 16 holds what is
                                   written in either build
0x018   DEC_STATUS         RO      [0] decode path idle, so the offset tables and
                                   DEC_CTRL can be written
0x01C   DEC_CTRL           RW      [0] BG1 min1 correction on, [1] BG2 min1
                                   correction on, reset value 0x3
0x020   STAT_JOBS          RO      completed jobs
0x024   STAT_CBS           RO      decoded code blocks
0x028   STAT_CB_FAIL       RO      decoded code blocks that did not converge
0x02C   STAT_ITERS         RO      iterations of all decoded code blocks
0x030   STAT_ERRORS        RO      jobs completed with a status other than ok
0x034   STAT_SKIPPED       RO      layer processings that a half skipped (see Layer
                                   skipping)
0x038   STAT_LEFT_OUT      RO      layers left out of a core's issue stream
0x300   OFFSET_BG1_0..5    RW      BG1 offset adjustments, eight 4-bit entries a word,
                                   at 0x300 + 4 w for word w (0 to 5)
0x320   OFFSET_BG2_0..5    RW      BG2 offset adjustments, at 0x320 + 4 w
======  =================  ======  ===================================================

Statistics counters are 32 bits, wrap, and clear on reset. Every job counts
in STAT_JOBS whatever its status, flushed and aborted jobs included, and
STAT_ERRORS counts the jobs whose status is not ok. A lookaside job is counted
by the time CPL_HEAD covers its record, and an inline one by the time its
TLAST beat is sent. STAT_CBS, STAT_CB_FAIL, STAT_ITERS and STAT_SKIPPED count
the code blocks that a core decoded to the end, including those of a job that
failed later. A code block cut short by an abort is not counted.

STAT_SKIPPED adds the layer processings that a code block skipped when the
code block finishes, so it equals their sum over those code blocks under the
rule of section "Layer skipping". STAT_LEFT_OUT counts the layers left out of
the issue stream of either core at the time each is left out, and a stream
iteration that restarts after a pause counts them again. It depends on how
code blocks pair up in the halves and on timing. While each core holds at
most one code block at a time, no stream pauses, no job is aborted and every
job has early termination off, it is at most STAT_SKIPPED, because a
skipped processing of the first or last layer of the order, or of a layer
that the prefetch reaches before the stream iteration's first read has
issued, is not left out. Both stay at zero while
every job has ``skip_thr`` 0.

Ring ``n`` (0 to 7) has its registers at ``0x100 + 0x40 n``. The inline
build has no rings. CAPS[27:24] reads 0 there, and the ring registers start
nothing.

======  =================  ======  ===================================================
Offset  Register           Access  Contents
======  =================  ======  ===================================================
0x00    DESC_LO            RW      descriptor ring base, bits 31:6 (bits 5:0 read 0)
0x04    DESC_HI            RW      descriptor ring base, bits 63:32
0x08    SIZE               RW      [3:0] log2 of the entry count (0 gives one entry)
0x0C    HEAD               RW      [15:0] descriptors posted by software
0x10    TAIL               RO      [15:0] descriptors taken by the block
0x14    CPL_LO             RW      completion ring base, bits 31:6
0x18    CPL_HI             RW      completion ring base, bits 63:32
0x1C    CPL_HEAD           RO      [15:0] completion records written
0x20    CPL_TAIL           RW      [15:0] completion records consumed by software
0x24    CTRL               RW      [0] enable, [1] type (0 decode, 1 encode),
                                   [6:4] priority (7 highest), [8] abort and [9] flush
                                   (write 1, read 0)
0x28    STATUS             RO      [1:0] state (0 idle, 1 running, 2 stopped,
                                   3 error), [4] jobs in flight, [11:8] error cause
                                   (1 descriptor fetch, 2 completion write)
0x2C    ERR_SLOT           RO      [15:0] descriptor index of the failed transfer
0x30    ERR_INFO           RO      [1:0] AXI response of the failed transfer (2 SLVERR,
                                   3 DECERR)
======  =================  ======  ===================================================

SIZE, DESC and CPL must only be written while the ring is idle or stopped.
Inline command registers:

======  =================  ======  ===================================================
Offset  Register           Access  Contents
======  =================  ======  ===================================================
0x400   CMD_WORD0..15      RW      the 16 words of a decode command
0x440   CMD_PUSH           WO      any write pushes the 16 words as one command
0x444   CMD_STATUS         RO      [4:0] commands queued (0 to 16), [8] full
0x448   CMD_CTRL           WO      [0] abort, [1] flush (write 1)
======  =================  ======  ===================================================

The command FIFO holds 16 commands, and CMD_STATUS counts the commands pushed
that the decode path has not yet taken. The decode path takes a command once
the first beat of its TB is presented and the soft-bit adapter and the
dispatcher are ready for a new job. A push acts in the cycle after its write takes effect, and it is dropped
when the FIFO then holds 16 commands, even if the decode path takes one in
that cycle. A dropped push sets IRQ_STATUS bit 16.

CMD_CTRL acts on the command queue as CTRL does on a ring. Flush ends every
command pushed before the write that the decode path has not taken, in
order, with status flushed and one beat with TKEEP zero. Commands already
taken run normally. Abort ends every command pushed before the
write that has not yet ended, in order, with status aborted. A command ends
when its TLAST beat is presented, so an abort also turns a flushed command
whose beat is not yet presented into aborted. An aborted
command whose output has not started sends one beat with TKEEP zero, and one
whose output has started sends its A/8 bytes, whose content is undefined. The
rest of a TB that was being received is dropped up to its TLAST, and a TB that
arrives later with the tag of a flushed or aborted command is dropped as an
older tag. A write with both bits set aborts.

A command that CMD_CTRL ends still counts in CMD_STATUS until the soft-bit
adapter reaches it, which is after the soft bits of every command taken
before it have been read. While the output stream is stalled this takes
longer, because the decode path holds a limited number of completions. So a
flush with the decode path busy can leave CMD_STATUS above zero for some time.

Rings
-----

HEAD, TAIL, CPL_HEAD and CPL_TAIL are free-running 16-bit counts, and entry
``i`` of a ring is at slot ``i mod 2^SIZE``. Descriptor ``i`` is at
``DESC + 64 slot`` and its completion record is written at ``CPL + 64 slot``,
so every record goes to the slot of its own descriptor. Software posts
descriptors by writing them to memory and then advancing HEAD, never by more
than the ring size past CPL_TAIL.

A ring holds at most eight jobs that have been taken and whose records have
not yet been written, and the queue holds at most two fetched jobs per path
that the path has not yet taken. While a ring is running, the block takes descriptor ``TAIL`` when
``HEAD - TAIL`` is nonzero and ``TAIL - CPL_TAIL`` is below the ring size,
which reserves the completion slot. Among the rings with a descriptor to take,
the decode path serves the highest priority of the decode rings first and
rotates among rings of equal priority in increasing ring number, starting
after the ring it served last, and the encode path does the same for encode
rings. TAIL passes a descriptor when its fetch returns while the ring runs. A
fetch that returns after the ring has stopped, been aborted or entered the
error state is dropped, and TAIL does not pass it. That descriptor is fetched
again when the ring runs, or read by a flush. Records of one ring are written
in descriptor order. CPL_HEAD advances, and the ring's IRQ_STATUS bit is set,
only after the record's write has its B response, and both follow that
response within four cycles. A bit of IRQ_STATUS[15:8] is set in the cycle
after STATUS first shows the error state.

A CTRL write with abort or flush set also stores the enable, type and
priority fields written with it, so software writes enable as zero together
with abort. Writing CTRL with enable 0 stops the ring: it takes no further descriptor, and
the jobs it holds complete normally. A CTRL write with enable and abort clear
leaves a ring that is not running in its state. Abort ends every job of the ring that has
been taken: each completes in its turn with status aborted, and the ring stops.
The HARQ buffers and output buffers of an aborted job are undefined. Flush
applies to a ring that is not running (idle, stopped or in the error state),
and a CTRL write that sets enable or abort ignores it. Every descriptor
between TAIL and the HEAD of the moment of the write is read (for its tag and
cookie) and completes with status flushed, without moving data. A flush
written with enable 0 to a running ring stops the ring, the jobs it has taken
complete normally, and the descriptors it has not taken complete as flushed
after them.

A descriptor fetch that returns an error puts the ring in the error state with
the descriptor's index in ERR_SLOT, and TAIL is not advanced past it. A
completion write that returns an error also puts the ring in the error state,
with the index of that record in ERR_SLOT. ERR_SLOT and ERR_INFO keep their
values until the next error. In the error state the ring takes no further
descriptor, and jobs already taken run to completion. After a descriptor
fetch error their records are written as usual. After a completion write
error they are held, and when software enables the ring again, the failed
record and the held records are written in order. Fetching continues at TAIL,
which is the first descriptor never taken. No job ever runs twice.

Memory ordering
---------------

* A completion record is written only after every write of its job has its B
  response, and CPL_HEAD and IRQ_STATUS change only after the record's own B
  response. This holds whatever the status, so no write of a failed or aborted
  job lands after its record.
* A HARQ fetch is issued only after every earlier HARQ write-back of the same
  decode path has its B response. Two jobs that use one HARQ buffer therefore
  combine in the order in which the decode path took them, which for one ring
  is descriptor order.
* The bursts of one transfer are issued in ascending address order. The HARQ
  fetch and the HARQ write-back of a code block are one transfer each, over
  that code block's buffer. The decode path combines one code block at a time,
  in code-block order within a job and in the order in which it took the jobs.
  Its fetches and its write-backs each follow that order, and the bursts of two
  code blocks never interleave. A write-back burst is issued only after the
  fetch of its code block has returned the bytes it writes. The order among
  bursts of different transfers in flight together, for example a write-back,
  a soft-bit read and a record write, is free.
* A read or write that returns SLVERR or DECERR marks its job failed, and the
  job completes with the DMA error status, the phase and the response (resp)
  of one failed transfer. A decode job reports a failed soft-bit read ahead of
  any other, then the first failed HARQ transfer (code blocks in order, the
  fetch of a code block ahead of its write-back), then the output write. An
  encode job reports a failed TB read ahead of the output write. The next job
  on the ring runs normally. What a failed job still writes is given below.
* In the inline build, the TLAST beat of a command on ``m_axis_dec``, with its
  status, is presented only after every HARQ write-back of that command has
  its B response. This holds for every command, including an aborted or
  failed one, so software may reuse a HARQ buffer as soon as the status of its
  command arrives. The write-back of a code block ends with its combine pass,
  long before its decoding ends, so the rule normally adds no delay. A
  write-back that returns SLVERR or DECERR gives the command the DMA error
  status with phase 4 and its response, in the precedence given above.
* Bursts are at most 16 beats long, and no burst crosses a 4 KB boundary.
  At most 16 read bursts and 16 write bursts are outstanding. Reads are issued only when their data can
  be accepted, so RREADY is held high by every client.

A decode job starts its code blocks in code-block order, and some time after
a failure or an abort of its ring it starts no more. Every code block it has started runs to its end:
its HARQ fetch and its whole write-back where the job has them, also after a
failed fetch, and its decoding unless an abort of its ring ends it first. For some m from 0 to C, code blocks 0 to m - 1
therefore run, and code blocks m to C - 1 are neither fetched, written back
nor decoded. The soft-bit read covers the whole TB whatever m is. The value of
m is free within these bounds:

* after a failed HARQ fetch or write-back of code block r, m is above r;
* when the job reports a failed output write (phase 6), m is C, because that
  write follows the last code block;
* after a failed soft-bit read, m can take any value from 0 to C.

Memory then holds the following when the record is written or, in the inline
build, when the TLAST beat is presented.

=============================================  =====================================
Bytes                                          Content after the failed decode job
=============================================  =====================================
HARQ buffer of a code block below m, when      the stored buffer, as after a job
neither its own HARQ transfers nor the job's   that completes ok
soft-bit read returned an error
HARQ buffer of any other code block below m    undefined within its
                                               ``ceil(Ncb b / 8)`` bytes
HARQ buffers of code blocks m to C - 1         unchanged
Decoded TB (lookaside, A/8 bytes at out_addr)  undefined
Every other byte, apart from the record        unchanged
=============================================  =====================================

The record does not give m, so you must treat every HARQ buffer of a failed
decode job as undefined and start those HARQ processes again with new_data
set. The exception is a failed output write (phase 6), after which every HARQ
buffer holds the stored buffer of a job that completes ok. After a failed
encode job its ``ceil(G/8)`` output bytes are undefined, and it writes no
other byte apart from its record.

These rules hold for every HARQ format. A code block whose fetch fails still
takes every beat of that fetch and still writes back its whole buffer. An
abort ends a code block only before its fetch and write-back start, never
during them. The bytes of one code block's fetch therefore never reach
another code block, and a later job on any ring, with any format and any HARQ
process, decodes and stores exactly as it would have without the failure or
the abort.

Code blocks in the decoder cores
--------------------------------

The decode path has two decoder cores, and each core decodes two code blocks
side by side, one in each of its two lane halves. Every code block of a decode
job is placed in one half of one core. The code blocks of one TB can decode
side by side in one core or spread over both, and a code block can decode
beside one of another job or another ring. The following orders are free and
depend on the timing of the memory, of rate recovery and of the output:

* which core and which half a code block is placed in;
* when a code block starts decoding, and which code block decodes beside it;
* the order in which code blocks finish decoding, within a core and across
  the cores.

None of these changes a decoded TB, an iteration count, a converged flag, a
HARQ buffer or a completion record. This holds with layer skipping on as
well, because every code block takes its own skip decisions (section "Layer
skipping"). A code block decodes from its own LLRs and parameters alone, with the layer order of its base graph, and never takes a
value from the code block beside it. With pool_en set, a code block that has
run max_iter iterations without converging may run further iterations, up to
iter_cap, only from the credit that the lower-numbered code blocks of its own
TB left. That credit is the sum of max_iter less the iterations used over
those code blocks, and each extra iteration uses one. A code block that asks
for more iterations waits until those code blocks have finished, and it never
waits for a later one, so the iterations it runs do not depend on where or
when any code block decodes.

Code blocks that finish out of order wait in their core, and the decode path
retires them in the order in which they were dispatched. Records therefore
keep the order of their ring (section "Rings"), and inline commands end in
the order in which they were pushed. The placement
changes only throughput, and with it the time at which a record is written or
a TLAST beat is presented.

An abort ends the code blocks of its ring in whatever half holds them. A code
block of another ring that decodes in the other half of the same core goes on,
and its result is the same as without the abort.

Where requests meet
-------------------

* When a register read and a register write are accepted in the same cycle,
  the read returns the value from before the write.
* A register write takes effect in the cycle after its address and data have
  both been accepted, or later while the B response of the write before it
  waits for BREADY. Its B response is presented from the next cycle. A read
  accepted before that B response is first presented returns the value from
  before the write, and a read accepted from then on returns the new value.
* A write to an offset table or to DEC_CTRL is accepted or refused as a whole,
  from the state that every register write accepted before it has left. A CTRL
  write that enables a decode ring, or a CMD_PUSH, accepted before the table
  write makes it get SLVERR, also when the table write follows directly. A
  HEAD write starts a job only on a running decode ring, which refuses the
  table write anyway. After a HEAD write to a ring that is not running the
  table write is accepted, and those descriptors decode with the new table
  once the ring is enabled. A CTRL write or a CMD_PUSH accepted after the
  table write finds the new table in place, and its jobs decode with it. The
  same holds for a DEC_CTRL write in place of the table write.
* A job that completes in the cycle in which a table or DEC_CTRL write takes
  effect still holds the decode path, and the write gets SLVERR.
* An interrupt event in the same cycle as a write-1-to-clear of its
  IRQ_STATUS bit leaves the bit set.
* A HEAD write that races with a descriptor fetch is safe, because the block
  samples HEAD once per decision. The pick sees a HEAD write two cycles after
  the write is accepted, so the order among rings whose HEAD was written in
  those two cycles is free.
* An abort that meets a job whose record has already been raised leaves that
  job's status unchanged. Every later job of the ring completes as aborted,
  including a job that was being handed to its path in the cycle of the
  abort.
* An abort while a descriptor fetch of the ring is in flight leaves that
  descriptor untaken. TAIL does not pass it, no record is written for it, and
  it runs when the ring is enabled again.
* A job whose record write is in flight when its ring is aborted keeps the
  status of that record.
* A flush covers the descriptors posted before its CTRL write. A HEAD write
  that follows the flush write adds descriptors that stay posted until the
  ring is enabled or flushed again.
* A CTRL write that sets enable or abort while a flush is still running
  cancels the rest of the flush. The descriptors it had not reached stay
  posted, and run when the ring is enabled. Descriptors the flush had already
  read complete as flushed.
* Flushed records count against the limit of eight records per ring, as jobs
  do. A flush of a ring in the error state therefore makes no progress while
  the ring holds eight records, and enabling the ring cancels it.
* A record written after the failing completion write can reach memory before
  the ring enters the error state. It is written again, with the same content,
  when the ring is enabled, and CPL_HEAD counts it only then.
* A CMD_CTRL write ends only the commands pushed before it. An abort acts in
  the cycle after its write is accepted, also while the write waits for the B
  response of the write before it. A command whose TLAST beat was presented
  (TVALID high) in or before the cycle in which the abort is accepted keeps
  its status, because a presented beat does not change.
* A CMD_CTRL flush acts on the command FIFO two cycles after the write is
  accepted. A command that CMD_STATUS still counts then is flushed, even when
  the first beat of its TB is already presented (for example right behind the
  previous TB, or while the decode path is busy), and that TB is dropped as an
  older tag. With the decode path idle, a TB presented no later than two
  cycles after the write is taken in time and its command runs.
* Jobs of different rings complete in the order their paths finish them.
  There is no order between the decode and encode paths.

Inline variant
--------------

Commands have the layout of a decode descriptor, and their in_addr and
out_addr are ignored, so CMD_WORD5 carries ``skip_thr`` in bits 4:0. The tag
of each command must be one more (modulo 2^16) than the tag of the command
pushed before it, and the soft bits of a TB carry that tag in TUSER on every
beat. The block takes the TB's G soft bits from the stream, and TLAST marks
its last beat.

* While no command is queued the soft-bit stream is stalled.
* A TB whose tag equals the tag of the oldest queued command belongs to it.
* A TB whose tag is older (``head - tag`` between 1 and 32767 modulo 2^16) is
  dropped up to its TLAST.
* A TB whose tag is newer completes the oldest command with status sequence
  error and no data, and is then matched against the next command.
* A TB has the right length when its TLAST is on beat ``ceil(G/64)`` and the
  TKEEP of that beat covers soft bit ``G-1``. Bytes past TKEEP on a TLAST beat
  read as zero LLRs. A TB that ends earlier is padded with zero LLRs, and one
  with more beats has them dropped up to TLAST. Both decode and complete with status length
  error, unless the job reports another error.
* The TLAST beat on ``m_axis_dec`` of a command that reads soft bits is
  presented only after the TLAST that ends its TB has been taken from the
  input stream, or after the command is aborted. A TB with extra beats
  therefore holds its command's TLAST beat until the sender ends it.

Every command ends with exactly one TLAST beat on ``m_axis_dec``, which
carries its tag and status. A command with payload sends its A/8 bytes and
sets TLAST on the last of them. A command without payload (parameter error
or sequence error) sends one beat with TKEEP all zero. A command that fails
after it started, for example on a HARQ fetch, still sends its A/8 bytes,
whose content is undefined, and reports its status on the TLAST beat. Backpressure on the output stream stalls reassembly,
then the cores, then the soft-bit stream.

Reset
-----

A reset clears all control state, drops every job, leaves every ring idle and
empties the command FIFO. Registers return to their reset values (zero except
ID, VERSION, CAPS and DEC_CTRL). While ``rst_n`` is low, and until the first
rising edge of ``clk`` that samples it high, every VALID and READY output is low and no
port accepts a transfer. An access presented in the first cycle after that
edge is accepted normally. The AXI peers must be reset together with the
block, as AMBA requires, because a transfer cut by the reset is not
completed.
