Microarchitecture
=================

Narva-LDPC is built from the units below. Every unit runs on ``clk`` and is
reset synchronously by the active-low ``rst_n``. Widths, field positions and
codes shared by more than one unit are defined once in
``rtl/common/nrv_defs.vh``, and this document names them by their macro.

.. contents::
   :local:

Units
-----

========================  ==========================================  ===================================================
Unit                      Modules                                     Job
========================  ==========================================  ===================================================
Register file and queues  ``nrv_regfile``, ``nrv_job_queue``,         AXI4-Lite registers, eight rings, completion
                          ``nrv_job_queue_record``                    rings, abort, flush, interrupt, statistics
DMA engine                ``nrv_dma``, ``nrv_dma_arbiter``            512-bit AXI4 manager, byte streams for clients
Parameters and CRC        ``nrv_tb_params``, ``nrv_crc``,             code-block parameters, TB and code-block CRCs,
                          ``nrv_seg_tx``, ``nrv_seg_rx``              segmentation in both directions
Encoder                   ``nrv_ldpc_encoder``                        quasi-cyclic encoding, one circulant per cycle
Rate matcher              ``nrv_rate_match``                          bit selection and interleaving
Encode controller         ``nrv_enc_path``                            sequences encode jobs and writes their records
Rate recovery             ``nrv_rate_recover`` and its setup,         de-interleave and de-select into the soft buffer
                          gather, update and drain modules
HARQ combiner             ``nrv_harq_combine``                        HARQ fetch, add, write-back, stream into a core
Cyclic shift network      ``nrv_cyclic_shift``                        rotation modulo Zc inside ``NRV_LANES`` lanes
Decoder core              ``nrv_dec_core``, ``nrv_dec_half``,         layered offset min-sum decoding of two code
                          ``nrv_dec_input``, ``nrv_dec_output`` and   blocks side by side, one in each lane half
                          the engine modules
Layer scheduler           ``nrv_layer_sched``, ``nrv_iter_pool``      layer and column orders, scoreboard, pool
Dispatcher, reassembly    ``nrv_dispatch``, ``nrv_reassembly``        decode job control, code-block order, completion
========================  ==========================================  ===================================================

Conventions
-----------

All handshakes are AXI-style valid/ready. A transfer happens in a cycle in
which both are high, valid never waits for ready, and payload is held while
valid is high and ready is low.

Bit streams inside the block use the memory byte order. Bit ``i`` of a 64-bit
or 512-bit word sits at position ``8*(i/8) + 7 - (i%8)``, so that the words are
the bytes of memory in order and each byte is most significant bit first. LLR
streams carry LLR ``i`` of a beat in byte ``i`` (bits ``8*i+7`` to ``8*i``).

A lane vector of ``NRV_LANES`` values carries lane ``i`` at bits
``W*i+W-1`` to ``W*i``, where ``W`` is the lane width.

Code-block tags (``NRV_CBP_TAG``) are assigned by the dispatcher as
``{ring[2:0], job_seq[6:0], cb_index[5:0]}``.

Unit interfaces
---------------

Cyclic shift network
~~~~~~~~~~~~~~~~~~~~

``nrv_cyclic_shift #(LANES, LANE_W)`` has a fixed latency of three cycles and
advances only when ``en`` is high.

==========  =====  ======================  ==============================================
Port        Dir    Width                   Meaning
==========  =====  ======================  ==============================================
clk         in     1
en          in     1                       advance the pipeline
in_data     in     LANES*LANE_W            lane vector
zc          in     9                       lifting size, 2 to LANES
shift       in     9                       rotation, 0 to zc-1
out_data    out    LANES*LANE_W            lane ``i`` = input lane ``(i+shift) mod zc``
                                           for ``i < zc``, zero above
==========  =====  ======================  ==============================================

``zc`` and ``shift`` are sampled with ``in_data``. The direction matches the
circulant of TS 38.212 clause 5.3.2: row ``i`` of a block with shift ``V`` is
connected to column ``(i+V) mod Zc``, so a rotation by ``V`` brings the
variables of a column into the lanes of the check rows.

Decoder core
~~~~~~~~~~~~

``nrv_dec_core #(LANES)`` has two lane halves, A and B, which decode one code
block each, side by side. Each half holds up to two decoded code blocks for
reassembly. A port of two bits carries half ``h`` at bit ``h``, and the wider
pool and done ports carry it in field ``h`` (``done_tag[16 h + 15:16 h]``,
for example).

==================  =====  ==============  ====================================================
Port                Dir    Width           Meaning
==================  =====  ==============  ====================================================
s_load_valid        in     1               load beat
s_load_ready        out    1               the input buffer of the named half is free and
                                           accepting
s_load_half         in     1               half that takes the code block, 0 for A and 1 for
                                           B, held for the whole load
s_load_params       in     NRV_CBP_W       code-block parameters, stable for the whole load
s_load_llr          in     512             64 combined LLRs, 8-bit, -127 to 127
s_load_filler       in     64              bit ``i`` set when LLR ``i`` is a filler position
s_load_last         in     1               last beat of the code block
load_free           out    2               the input buffer of the half can take a new code
                                           block
hd_free             out    2               the hard-decision slot that the next code block of
                                           the half takes is free
core_idle           out    1               no code block is held and no stream runs
stream_bg2          out    1               base graph of the code block loaded last
stream_zc           out    9               Zc of the code block loaded last
offset_adj_bg1      in     NRV_ADJ_BG1_W   offset adjustment of BG1 row ``r`` in bits ``4r+3:4r``
offset_adj_bg2      in     NRV_ADJ_BG2_W   offset adjustment of BG2 row ``r`` in bits ``4r+3:4r``
min1_corr_en        in     2               min1 correction on, bit 0 for BG1 and bit 1 for BG2
abort_valid         in     1               abort every code block of ``abort_ring``
abort_ring          in     3
pool_req_valid      out    2               the code block of the half reached its maximum
                                           iterations unconverged with the pool enabled
pool_req_ready      in     2
pool_req_tag        out    2 x 16
pool_req_iters      out    2 x 5           iterations done so far
pool_grant_valid    in     2               answer to the request of the half
pool_grant          in     2               high for one more iteration, low to stop
done_valid          out    2               one-cycle pulse when the code block of the half
                                           ends decoding
done_tag            out    2 x 16
done_iters          out    2 x 5
done_converged      out    2
m_hd_valid          out    1               hard-decision beat
m_hd_ready          in     1
m_hd_data           out    64              64 hard decisions in bit-stream order
m_hd_last           out    1               last beat of the code block
m_hd_result         out    NRV_CBR_W       iterations, converged, aborted and tag
m_hd_half           out    1               half that the code block was loaded into
==================  =====  ==============  ====================================================

Load beats carry the codeword in position order, 64 positions a beat starting
with position 0, including the 2Zc punctured positions, up to position
``68*Zc-1`` (BG1) or ``52*Zc-1`` (BG2). Lanes beyond the last position in the
final beat are ignored. A load is taken only into a half whose ``load_free``
bit is set, and ``s_load_ready`` depends on ``s_load_half``, so the half must
be presented with the first beat and held to the last. ``stream_bg2`` and
``stream_zc`` tell the dispatcher which code blocks can join the running
stream without a stream change.

The hard-decision stream returns the code blocks of a core in load order,
whichever half finishes first, and carries the first K' bits of each decoded
code block (``NRV_CBP_KPRIME``), ``ceil(K'/64)`` beats. A code block that was
aborted returns one beat with ``m_hd_last`` and the aborted flag set.
``m_hd_result`` and ``m_hd_half`` are valid on every beat. The done pulses of
both halves can come in one cycle. A request on the pool port of a half is
answered by exactly one grant on the same half, and while no pool is connected
the grant is zero.

The adjustment entries are signed 4-bit values. The core registers both tables
and does not synchronize them otherwise, so they must stay constant while the
core holds a code block. With both tables at zero every layer uses the offset of
its code block. ``min1_corr_en`` is registered and held in the same way.

Encoder and rate matcher
~~~~~~~~~~~~~~~~~~~~~~~~

``nrv_ldpc_encoder`` takes the K bits of one code block (fillers as zeros) as
64-bit words with ``s_bits_last`` on the last word, and the code-block
parameters (base graph, Zc, set index) with the first word. It holds the
codeword in a double buffer that ``nrv_rate_match`` reads. The rate matcher
takes E, k0, Ncb, Qm and the filler range per code block and produces the
packed output bit stream as 512-bit beats for the DMA write client.

Rate recovery and HARQ combiner
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``nrv_rate_recover`` takes a per-code-block command from the dispatcher and
the soft-bit stream of the TB (64 LLRs a beat, G LLRs in all), consumes exactly
E_r LLRs for code block r and discards the remainder of the final beat after
the last code block. ``nrv_harq_combine`` streams the soft buffer out in
code-block load format (see the decoder core) towards the dispatcher, which
routes it to a core.

DMA client ports
~~~~~~~~~~~~~~~~

``nrv_dma`` serves four read clients and four write clients. Each client keeps
its requests in order. Read client numbers are 0 descriptor fetch, 1 soft
bits, 2 HARQ fetch and 3 TB read. Write client numbers are 0 HARQ write-back,
1 decoded TB, 2 rate-matched output and 3 completion record. Ports are
flattened vectors indexed by client number.

================  =====  ============  =========================================================
Port              Dir    Width         Meaning
================  =====  ============  =========================================================
rd_req_valid      in     1             read request
rd_req_ready      out    1
rd_req_addr       in     64            byte address, any alignment
rd_req_len        in     32            length in bytes, 1 or more
rd_valid          out    1             read data beat
rd_ready          in     1
rd_data           out    512           packed stream, first byte of the request in byte 0
rd_last           out    1             last of ``ceil(len/64)`` beats
rd_resp           out    2             on the last beat, the response of the first failing beat
                                       (2 SLVERR, 3 DECERR), zero on other beats and without error
wr_req_valid      in     1             write request
wr_req_ready      out    1
wr_req_addr       in     64            byte address, any alignment
wr_req_len        in     32            length in bytes, 1 or more
wr_valid          in     1             write data beat
wr_ready          out    1
wr_data           in     512           packed stream, first byte in byte 0
wr_last           in     1             last of ``ceil(len/64)`` beats
wr_resp_valid     out    1             every burst of the request has its B response
wr_resp_ready     in     1
wr_resp_code      out    2             response of the first burst that returned SLVERR or DECERR,
                                       zero when none did
================  =====  ============  =========================================================

A read error never shortens the stream. Bytes of an errored burst are
undefined. A write response is given once per request, in request order per
client.

Jobs and completions
~~~~~~~~~~~~~~~~~~~~

The job queue hands each path a descriptor with ``m_job_valid``,
``m_job_ready``, ``m_job_desc`` (``NRV_DESC_W``), ``m_job_ring`` (3 bits) and
``m_job_index`` (16 bits, the descriptor index in its ring). Each path returns
one completion record per job, in the order it took the jobs, with
``s_cpl_valid``, ``s_cpl_ready`` and ``s_cpl_record`` (``NRV_CPL_W``, ring in
``NRV_R_RING``, descriptor index in ``NRV_R_DESC_INDEX``). A path raises its
record only after every memory write of that job has its response.
``abort_valid`` with ``abort_ring`` is a one-cycle pulse from the job queue to
both paths.

Parameter derivation
~~~~~~~~~~~~~~~~~~~~

``nrv_tb_params`` takes a descriptor (``s_valid``, ``s_ready``, ``s_desc``)
and returns the derived parameters (``m_valid``, ``m_ready``, ``m_tbp`` of
``NRV_TBP_W`` bits) some cycles later. ``NRV_TBP_ERR`` is set when the
descriptor breaks a limit of the specification, and the other fields are then
undefined. The output is registered, so the next descriptor is worked on while
the current one is in use.

CRC
~~~

``nrv_crc`` updates a CRC register by one 64-bit word a cycle.

==========  =====  =====  ==========================================================
Port        Dir    Width  Meaning
==========  =====  =====  ==========================================================
clk         in     1
rst_n       in     1
init        in     1      clear the register to zero (takes priority over ``valid``)
valid       in     1      fold ``data`` into the register
data        in     64     bit-stream order
nbytes      in     4      1 to 8, the leading bytes of ``data`` that count
poly        in     2      0 CRC24A, 1 CRC24B, 2 CRC16
crc         out    24     register, parity bit p0 in the most significant used bit
==========  =====  =====  ==========================================================

Segmentation, transmit
~~~~~~~~~~~~~~~~~~~~~~

``nrv_seg_tx`` takes one job at a time (``s_job_valid``, ``s_job_ready``,
``s_job_tbp``) and the ``A/8`` TB bytes as a packed 512-bit stream
(``s_tb_valid``, ``s_tb_ready``, ``s_tb_data``, ``s_tb_last``). It emits the K
bits of every code block in turn, CRCs and filler zeros included, as 64-bit
words (``m_bits_valid``, ``m_bits_ready``, ``m_bits_data``) with
``m_bits_last`` on the last word of each code block and ``m_bits_tb_last`` on
the last word of the TB.

Decode command into rate recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The dispatcher sends one command per code block to ``nrv_rate_recover``:

================  =========  ===================================================
Field             Width      Meaning
================  =========  ===================================================
s_cmd_tbp         NRV_TBP_W  derived TB parameters
s_cmd_cbp         NRV_CBP_W  core parameters and code-block tag
s_cmd_e           20         E_r of this code block
s_cmd_last_cb     1          last code block of the TB
s_cmd_harq_addr   64         HARQ buffer address of this code block
s_cmd_new_data    1          new transmission, no fetch
s_cmd_harq_en     1          fetch and write back
s_cmd_drop        1          consume the soft bits and produce nothing
s_cmd_aborted     1          the ring was aborted while the command waited
================  =========  ===================================================

Every field but ``s_cmd_aborted`` stays stable while the command waits.
``s_cmd_aborted`` rises in the cycle after an abort of the command's ring
that arrives in or after the cycle in which the dispatcher loads the command,
and never falls before the command is taken. Rate recovery drops a command
that it takes with ``s_cmd_drop`` or ``s_cmd_aborted`` set, or in the cycle
of an abort of the ring in its tag.

The command travels with the code block from rate recovery into the combiner.
The combiner returns one status per command, in command order, after the
write-back of that code block has its response (``m_status_valid``,
``m_status_ready``, ``m_status_tag``, ``m_status_resp``, ``m_status_phase``),
and streams the code block towards the dispatcher in the decoder-core load
format, with ``m_load_params`` carrying ``s_cmd_cbp``. A dropped command
returns its status and no load beats.

Decode units at the cores
~~~~~~~~~~~~~~~~~~~~~~~~~

The dispatcher has one load port per core, the iteration pool one requester
per half of each core, and reassembly one hard-decision input per core. In
the names below ``N`` is the core number, 0 or 1.

==================  =====  ==========  ====================================================
Dispatcher port     Dir    Width       Meaning
==================  =====  ==========  ====================================================
m_loadN_valid       out    1           load beat for core ``N``
m_loadN_ready       in     1
m_loadN_half        out    1           half that takes the code block, held for the whole
                                       load
m_loadN_params      out    NRV_CBP_W   as ``s_load_params`` of the core, and likewise
                                       ``m_loadN_llr``, ``m_loadN_filler`` and
                                       ``m_loadN_last``
loadN_free          in     2           ``load_free`` of core ``N``
hdN_free            in     2           ``hd_free`` of core ``N``
coreN_idle          in     1           ``core_idle`` of core ``N``
streamN_bg2         in     1           ``stream_bg2`` of core ``N``
streamN_zc          in     9           ``stream_zc`` of core ``N``
==================  =====  ==========  ====================================================

The ports of the pool carry requester ``2 c + h`` (half ``h`` of core ``c``)
at bit ``2 c + h`` and in field ``2 c + h``. Each requester is wired to the
pool and done ports of its half.

==================  =====  ==========  ====================================================
Pool port           Dir    Width       Meaning
==================  =====  ==========  ====================================================
pool_req_valid      in     4           request for one more iteration
pool_req_ready      out    4
pool_req_tag        in     4 x 16      code-block tag of the request
pool_req_iters      in     4 x 5       iterations done so far
pool_grant_valid    out    4           answer, one cycle after the request is taken
pool_grant          out    4           high for one more iteration, low to stop
done_valid          in     4           a code block ended decoding
done_tag            in     4 x 16
done_iters          in     4 x 5       iterations it used
==================  =====  ==========  ====================================================

==================  =====  ==========  ====================================================
Reassembly port     Dir    Width       Meaning
==================  =====  ==========  ====================================================
s_hdN_valid         in     1           hard-decision beat of core ``N``
s_hdN_ready         out    1
s_hdN_data          in     64          as ``m_hd_data`` of the core
s_hdN_last          in     1           last beat of the code block
s_hdN_result        in     NRV_CBR_W   iterations, converged, aborted and tag
s_hdN_half          in     1           ``m_hd_half`` of core ``N``
==================  =====  ==========  ====================================================

Reassembly and receive segmentation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The dispatcher writes one order entry per dispatched code block (its core
and half) and one job marker per job, in dispatch order, into a FIFO that
``nrv_reassembly`` reads. ``nrv_reassembly`` drives ``nrv_seg_rx``, the
decoded-TB write client of the DMA engine and the decode completion port.

Unit design
-----------

The sizes below are for the default build of 384 lanes and are given as words
by bits. A RAM of more than 4,096 bits is mapped onto the ASAP7 macros by its
wrapper, and smaller ones stay in flip-flops. Only control state is reset.
Data registers and RAM contents start undefined, and no result depends on
them. Each top holds its external ports closed until the first clock edge
after reset through one register.

Cyclic shift network
~~~~~~~~~~~~~~~~~~~~

``nrv_cyclic_shift`` builds the rotation from two logarithmic shifters whose
outputs are ORed. The down shifter moves input lanes ``shift`` to ``zc-1``
into lanes 0 and up, and the up shifter moves lanes 0 to ``shift-1`` into
lanes ``zc-shift`` and up. Each shifter input is first masked to its lane
range, so the two results cannot overlap and the lanes at and above ``zc``
come out zero without an output mask. The nine levels of each shifter are
split three to a stage, and the third stage registers the merged result. The
unit has no reset and no handshake.

=====================  ======  ==============================================
Instance               LANE_W  Use
=====================  ======  ==============================================
``nrv_dec_datapath``   9       posteriors into the frame of the check rows,
                               one per lane half
``nrv_dec_output``     1       hard decisions back into natural order, one
                               per core
``nrv_ldpc_encoder``   1       circulant products
=====================  ======  ==============================================

Decoder input stage
~~~~~~~~~~~~~~~~~~~

Each lane half has its own input stage, and the core passes its load port
to the stage of the half that ``s_load_half`` names.
``nrv_dec_input`` quantizes a load beat in the cycle it is accepted and
registers it as 64 channel LLRs of 6 bits. The arithmetic right shift of
each LLR is incremented when the bits shifted out exceed half a step, or
equal it for a positive LLR, which rounds half away from zero. An assembler
then cuts the registered beat into columns of Zc lanes. Two column registers
alternate, so one beat can close a column and start the next in the same
cycle. The assembler registers its decision (the lane range, the spill into
the next column and the rotated chunks) once per group of 16 lanes, and the
lanes load their chunk in the following cycle. A closed column is therefore written
into the input buffer two cycles after it closes, at column address 0 to 67
(BG1) or 0 to 51 (BG2). With Zc of 64 or more a beat is taken each cycle.
With a smaller Zc a beat covers several columns and costs one cycle for each
column it closes.

=========  ==================================================================
State      Meaning
=========  ==================================================================
IDLE       buffer empty, ``load_free`` high, the first beat latches the
           code-block parameters
LOAD       beats are taken
DRAIN      the last column is written, one or two cycles
HELD       the code block is offered to the scheduler (``ib_valid``)
=========  ==================================================================

The buffer holds one code block. The scheduler pulses ``ib_release`` after
the last read of the code block's own first iteration, or when the code block
finishes sooner for any reason, and the next code block of that half can then
load while the current one runs its remaining iterations. The load port stays
closed in the first cycle after reset. An abort does not act on this stage. A
code block of an aborted ring loads normally, and the scheduler finishes it
as soon as its load is complete and the next hard-decision slot of its half
is free (section "Finishing and abort").

==================  ===========  ============================================
Memory              Size         Contents
==================  ===========  ============================================
Input buffer        68 x 2304    channel LLRs, one column a word (1R1W), one
                                 per half
Column registers    2 x 2304     columns under assembly, per half
==================  ===========  ============================================

Decoder output stage
~~~~~~~~~~~~~~~~~~~~

``nrv_dec_output`` serves both halves of a core. Each half has two slots in
a slot RAM of its own, so the stage keeps the hard decisions of up to four
code blocks. Each systematic write of the write phase stores a 384-bit column
together with the 9-bit frame shift of the layer that wrote it. Both halves
write the same column with the same frame shift in one cycle, each into the
slot of its own code block, and a half whose write is off leaves its slot
unchanged.

The scheduler commits each finished code block to the stage. A half commits
its code blocks in the order in which they started, and both halves can
commit in the same cycle. The stage returns the code blocks of the core in
load order. An 8-entry FIFO takes the half of every code block when its last
load beat is taken, and its head names the half whose oldest committed code
block leaves next. The stage waits at the head until that half has
committed, so a younger code block that finished first in the other half
stays in its slot. ``m_hd_half`` names the half of the code block on the
stream.

For the code block that leaves next, a read pipeline reads the columns in
turn from the slot RAM of its half, rotates each one by Zc minus its frame
shift in a 1-bit shift network and pushes it into an 8-entry column queue.
The rotator input, its amount and Zc are registered once per group of 16
lanes. A gearbox packs the Zc-bit columns into 64-bit words, clears the bits
past K' and puts each byte most significant bit first.
The loop from a column read to its pop is seven cycles, which the queue
covers, so a word leaves each cycle when Zc is 64 or more. With a smaller
Zc the stream carries Zc bits a cycle.

An aborted code block leaves as one beat of zeros with ``m_hd_last`` and the
aborted flag set. A slot is claimed by the first hard-decision write of its
code block or by its commit, whichever comes first, and is free again once
its last beat has been accepted. ``slot_free`` shows slot ``s`` of half ``h``
at bit ``2 h + s``.

==================  ===========  ============================================
Memory              Size         Contents
==================  ===========  ============================================
Slot RAM            2 x 64 x     one per half, 2 slots of 32 columns,
                    393          decisions and shift
Column queue        8 x 384      rotated columns
Load-order FIFO     8 x 1        half of each loaded code block
==================  ===========  ============================================

Parameter derivation
~~~~~~~~~~~~~~~~~~~~

``nrv_tb_params`` steps through a fixed sequence around one ``nrv_seq_div``,
a restoring divider that produces one quotient bit a cycle. Zc is chosen in
one step by comparing K' with Kb times all 51 lifting sizes at once and
taking the smallest that fits, which also gives the set index. Products by a
constant (``22 Zc``, ``66 Zc`` and the like) and the small products
``NL Qm`` and ``x Ncb`` take one step each. The limit checks are collected
into ``NRV_TBP_ERR`` as the steps run, and the decode-only checks, harq_fmt 3
with harq_en among them, are made when the descriptor is taken. The HARQ
buffer size ``Ncb b`` is formed by shifts and an add in the step that scales
k0, and ``NRV_TBP_HARQ_BYTES`` and ``NRV_TBP_HARQ_BEATS`` are rounded from it
in the next step. With all six divisions a derivation takes about
180 cycles. The output register holds one result while the next descriptor is
derived. The dispatcher and the encode controller have an instance each.

==========================================  =============  ==================
Division                                    Dividend bits  Skipped when
==========================================  =============  ==================
C from B and Kcb                            21             B is at most Kcb
K' from B and C, remainder checked          21             C is 1
Ncb limit ``3 tbs_lbrm / (2 C)``            34             lbrm_en is clear
k0 from ``x Ncb / N``                       21             Ncb equals N
Q from ``G / (NL Qm)``, remainder checked   32             never
E_r from ``Q / C`` and its remainder        32             C is 1
==========================================  =============  ==================

CRC engine and transmit segmentation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``nrv_crc`` folds up to eight bytes a cycle into its register. Each parity bit
is one XOR tree over the data bits and the old register. The valid bytes are
first moved to the end of the word. Leading zero bytes leave a zero register
at zero, so the data term is the same for all byte counts and only the
register term depends on the count. The CRC24A, CRC24B and CRC16 trees are
all built, and ``poly`` selects one.

``nrv_seg_tx`` passes the TB through a 32-byte ring, one 64-bit word a cycle
on each side. The source side takes the A/8 TB bytes word by word from the
512-bit stream, folds them into the TB CRC and then puts the two or three CRC
bytes into the ring. The output side takes ``K'/8 - 3`` payload bytes per code
block from the ring (``K'/8`` when C is 1), folds each payload word into the
CRC24B engine one cycle after loading it, appends the CRC24B bytes and fills
with zero words up to ``ceil(K/64)`` words. With C above 1 the last payload
word waits one cycle for its fold, and CRC bytes that do not fit behind
it go into a spill word. One idle cycle after each code block clears the
CRC24B register. A new job is taken only after the last word of the current
TB has left.

Rate recovery
~~~~~~~~~~~~~

``nrv_rate_recover`` takes one command per code block and writes the code
block's soft bits into the soft buffer S in four stages.

========  ===================================================================
Stage     Work
========  ===================================================================
Setup     ``nrv_rate_recover_setup`` forms the row length E/Qm (a shift, or a
          restoring division for Qm 6), reduces it modulo the ``Ncb - F``
          selectable positions by five conditional subtractions and then
          places the start of each of the Qm rows, counting from k0 and
          stepping over the filler range. It takes ``5 + Qm`` cycles, 20 more
          for Qm 6, and holds one command ready for the gather stage.
Gather    A two-beat input FIFO and a two-beat window give one group of 64
          soft bits (60 for Qm 6) a cycle. The group is spread over eight
          gather registers, one per interleaver row. After Qm groups, or at
          the end of a row, the registers are copied to pending registers.
Walk      One segment of a row run a cycle. A run is split at the start of
          the filler range and at Ncb, so a segment touches at most one word
          in each bank.
Update    Issue, RAM read and add, then write. The sum is kept one more cycle
          and forwarded to a following update of the same word, because the
          RAM read of that update was issued before the write landed.
========  ===================================================================

``nrv_rate_recover`` only connects the four modules below, and nothing at its
ports depends on the split.

===========================  ================================================
Module                       Contents
===========================  ================================================
``nrv_rate_recover_setup``   the setup stage
``nrv_rate_recover_gather``  input FIFO, window, gather and pending registers
``nrv_rate_recover_update``  walker, update pipeline, both banks of S and
                             their written flags
``nrv_rate_recover_drain``   code-block state, header, drain FIFO and the
                             soft-buffer stream
===========================  ================================================

S is cleared lazily. A written flag per word is cleared when a code block is
taken, and a word whose flag is clear reads as zero. An input of -128 is read
as -127 before the add. After the last update the code block leaves on the
soft-buffer stream as a header beat followed by ``ceil(Ncb/64)`` words of S in
circular-buffer order, read one a cycle under the credit of a four-entry
drain FIFO. Both passes use the one copy of S, so the gather of the next code
block starts only after the last word has been read. At the end of the last
code block of a TB the rest of the final soft-bit beat is dropped.

A dropped command, or one whose ring is aborted before its header is taken, still consumes its E_r soft bits but updates nothing, and
only a header with the drop flag is sent. An abort can still set the flag
while the header waits, so the combiner samples it only when it takes the
header.

==================  ===========  ============================================
Memory              Size         Contents
==================  ===========  ============================================
S, two banks        2 x 198 x    12-bit sums of 64 positions a word, even
                    768          words in bank 0 and odd words in bank 1
Gather registers    8 x 512      soft bits of the open run of each row
Pending registers   8 x 512      runs waiting for the walker
Written flags       2 x 198      one per S word
Drain FIFO          4 x 769      S words and last flag
==================  ===========  ============================================

The soft-buffer stream runs from ``m_sbuf_*`` of ``nrv_rate_recover`` to
``s_sbuf_*`` of ``nrv_harq_combine``. ``nrv_rx_front`` connects the two
units and places the HARQ expander and compressor between the combiner and
its HARQ ports.

===================  ===========  ===========================================
Signal               Width        Meaning
===================  ===========  ===========================================
valid, ready         1            handshake
header               1            header beat, carries no data
drop                 1            on the header, no data beats follow
data                 64 x 12      S entries ``64 w`` to ``64 w + 63`` of word
                                  ``w``, entry ``i`` in bits ``12 i + 11`` to
                                  ``12 i``
last                 1            last data beat, also high on the header
tbp                  NRV_TBP_W    TB parameters
cbp                  NRV_CBP_W    core parameters and code-block tag
harq_addr            64           HARQ buffer of the code block
new_data, harq_en    1 each       as in the command
===================  ===========  ===========================================

The sideband fields hold their values for all beats of a code block.

HARQ combiner
~~~~~~~~~~~~~

``nrv_harq_combine`` takes a header and then combines each data beat of S
with the matching group of the fetched HARQ buffer, one beat a cycle. A group
holds 64 entries at 8 bits, as the expander gives them whatever the format.
Each entry becomes ``sat(H + S)`` in -127..127, filler positions become +127
and positions at or above Ncb become zero. H is taken as zero when the code
block has new data or HARQ off. The combined beat is pushed into a four-entry
write-back FIFO when HARQ is on, and it also feeds the load stream. The load
stream delays the combined beats by the 2Zc punctured positions with a
two-beat shifter and adds zero beats up to ``ceil(68 Zc/64)`` (BG1) or
``ceil(52 Zc/64)`` (BG2) load beats. The filler flags travel with the LLRs as
``m_load_filler``.

The fetch of ``ceil(Ncb b / 8)`` bytes at the code block's HARQ address is
requested only when no write-back of this unit is waiting for its response. That is
stricter than waiting for overlapping buffers alone, and it needs no address
compare. The write-back request follows the fetch request and has the same
length. Both requests carry the format and Ncb to the expander and the
compressor.

Each code block puts one entry into a four-entry status FIFO, and the entry of
a code block with HARQ on leaves only together with its write response. A
fetch error is reported with phase HARQ read and a write-back error with phase
HARQ write, each with its response code, and the fetch error is reported when
a code block has both. A fetch error does not stop the code block. Its data still goes
to the core and to the write-back. A header taken with the drop flag, or in
the cycle of an abort of its ring, produces a status and no load beats. Once
the header has been taken, the code block runs to its end even if its ring is
aborted.

==================  ===========  ============================================
Memory              Size         Contents
==================  ===========  ============================================
Write-back FIFO     4 x 513      combined beats and last flag
Status FIFO         4 x 19       tag, fetch response, HARQ enable
==================  ===========  ============================================

HARQ expander and compressor
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``nrv_harq_expand`` and ``nrv_harq_compress`` sit inside ``nrv_rx_front``
between the combiner and the DMA engine's HARQ clients, so the combiner
always sees groups of 64 entries at 8 bits, one group per 64 circular-buffer
positions. The combiner sends each HARQ request through its unit with the
format and Ncb of the code block. The unit records both in a two-entry
transfer FIFO when the DMA engine accepts the request, and it then knows how
many memory beats and groups the transfer has without looking at the data.
The request length is ``ceil(Ncb b / 8)`` bytes for both directions, taken
from ``NRV_TBP_HARQ_BYTES``, which ``nrv_tb_params`` derives with
``NRV_TBP_HARQ_BEATS`` (``ceil(Ncb b / 512)``, the buffer stride in beats).

==============  =====  ======  ================================================
Port            Dir    Width   Meaning
==============  =====  ======  ================================================
s_req_valid     in     1       request from the combiner
s_req_ready     out    1
s_req_addr      in     64      buffer address, a multiple of 64
s_req_len       in     32      ``ceil(Ncb b / 8)`` bytes
s_req_fmt       in     2       harq_fmt, 0 to 2
s_req_ncb       in     15      Ncb, the number of entries
m_req_valid     out    1       the same request to the DMA client
m_req_ready     in     1
m_req_addr      out    64
m_req_len       out    32
==============  =====  ======  ================================================

The expander adds the read side.

==============  =====  ======  ================================================
Port            Dir    Width   Meaning
==============  =====  ======  ================================================
s_rd_valid      in     1       fetched beat from the DMA client
s_rd_ready      out    1
s_rd_data       in     512     ``ceil(Ncb b / 512)`` beats per transfer
s_rd_last       in     1
s_rd_resp       in     2       response, on the last beat
m_grp_valid     out    1       expanded group to the combiner
m_grp_ready     in     1
m_grp_data      out    512     entry i of the group in byte i, -127..127
m_grp_last      out    1       group ``ceil(Ncb/64)`` of the transfer
m_grp_resp      out    2       the transfer's response, on the last group
==============  =====  ======  ================================================

The compressor adds the write side.

==============  =====  ======  ================================================
Port            Dir    Width   Meaning
==============  =====  ======  ================================================
s_grp_valid     in     1       combined group from the combiner
s_grp_ready     out    1
s_grp_data      in     512     entry i of the group in byte i, -127..127
s_grp_last      in     1       group ``ceil(Ncb/64)`` of the transfer
m_wr_valid      out    1       packed beat to the DMA client
m_wr_ready      in     1
m_wr_data       out    512     ``ceil(Ncb b / 512)`` beats per transfer
m_wr_last       out    1
==============  =====  ======  ================================================

The groups of a transfer follow the order of its requests. Each unit takes
and gives one beat or group a cycle while both sides are ready. The gearbox
of each unit is empty at the first beat or group of every transfer, is
emptied by reset and is never touched by an abort. The write response goes
from the DMA client to the combiner directly.

Each unit records, with the format, the index of the transfer's last group
when the request is accepted, and the compressor also the words and entries
of that group, so the counts are ready before the data arrives. Group starts
fall on 64-bit words (320 bits a group at 5 bits, 256 at 4 and 512 at 8), so
every gearbox step is a select of whole 64-bit words.

The expander holds up to three memory beats. A group is selected from the
lower two at a word offset, each entry is looked up in the table of its
format, and the group is registered. The third slot takes the beat that
arrives while a 5-bit group spans two beats, so ``s_rd_ready`` stays high at
full rate and a 5-bit fetch gives one group a cycle. When the last beat has
come and groups are still owed, they are formed with zeros where no data was
held. Beats that arrive after the last group are taken and dropped, and a
last group formed before the last beat waits for that beat's response, so
no count that the data could give changes the number of groups.

The compressor compares the magnitude of each entry with the midpoints of
the level table (a tie takes the lower level) and packs the group into
``64 b`` bits in one stage. Entries at or above Ncb are zeroed there. The
second stage appends the packed words to the words held from the previous
group and sends a beat whenever eight words are full, and at the end of the
transfer. A last group that fills one beat and starts another takes one more
cycle for the final beat.

======================  ===========  ==========================================
Storage                 Size         Contents
======================  ===========  ==========================================
Transfer records        2 x 12       format and last group (expander)
Transfer records        2 x 22       format, last group, its words and entries
                                     (compressor)
Expander beat slots     3 x 512      memory beats
Expander group          1 x 512      expanded group and its response
Compressor stages       3 x 512      packed group, held words, output beat
======================  ===========  ==========================================

DMA engine
~~~~~~~~~~

``nrv_dma`` has one read channel and one write channel per client, and its
arbiter (``nrv_dma_arbiter``) holds a round-robin address stage for each
direction, the write order FIFO and the W register, so that the engine can be
laid out unit by unit. Nothing at the ports of ``nrv_dma`` depends on that
split. Channel grants, the W-ready pop and the R and B routing by ID pass
through the arbiter without a register, as paths from its inputs to its
outputs. The AXI ID of a burst is its client number.
``nrv_dma_burst`` splits a request into bursts of up to 16 beats that end on
16-beat (1 KB) boundaries, which keeps them inside 4 KB pages. Two counters
limit the bursts in flight to 16 reads and 16 writes.

A read burst is offered to the AR stage only when its beats fit into the free
part of its client's 64-beat landing buffer, and that space is reserved when
the burst is granted. Read data therefore always has room, RREADY stays high
and a slow client cannot block another. A realigner shifts the landed beats
so that the first requested byte is byte 0 of the first output beat. The
response code of the first failing beat of a request is reported on its last
output beat.

A write channel shifts the client stream up by the start offset and adds the
byte strobes of the first and last beat. A burst is offered to the AW stage
only when all of its beats are in the 64-beat buffer, so W never waits for a
client, and W beats follow AW order through the order FIFO. Each client has
at most 8 requests open, and the B responses of a request's bursts are
collected into one ``wr_resp`` that carries the code of the first failing burst. BREADY stays
high, because the open-request limit leaves room for the responses.

======================  ============  =======================================
Memory                  Size          Contents
======================  ============  =======================================
Read landing buffer     64 x 514      per read client, beats and response code
Write buffer            64 x 576      per write client, beats and strobes
Request FIFO            4 entries     per client, realigner commands
Write order FIFO        16 x 7        client and length of each AW burst
Write response FIFO     8 x 2         per write client, response code
======================  ============  =======================================

Register file
~~~~~~~~~~~~~

``nrv_regfile`` takes the AXI4-Lite write address and write data
independently into one holding register each and performs the write once both
are held and the B channel is free. A read address is taken while no read data
is waiting, and the read data is sampled in the cycle the address is taken.
A write to CTRL stores enable, type and priority and sends one-cycle pulses
to the job queue (``ring_ctrl_write``, ``ring_abort``, ``ring_flush``). An
interrupt event that meets a W1C of its bit in the same cycle wins, and
the bit stays set. The command words and CMD_PUSH exist only in the inline
build, where a CMD_PUSH write raises ``cmd_push`` for one cycle after the
write.

The offset tables are held as two flat registers, ``offset_adj_bg1`` (184
bits) and ``offset_adj_bg2`` (168 bits), with entry r in bits ``4 r + 3`` to
``4 r``. They leave the register file as they are and reach both cores
through the shell and ``nrv_dec_path``. A table write stores only the entries
of its word that exist and that its strobes cover, so the bits past the last
row have no flip-flops and read as zero.

The decision to take or refuse a table write is made in the cycle the write
is performed, from the signal ``dec_hold``, which is the inverse of
DEC_STATUS bit 0. It is the OR of these terms:

======================  =========  =========================================================
Term                    Build      Source
======================  =========  =========================================================
decode ring running     lookaside  ring state 1 from the job queue, type from CTRL
decode ring busy        lookaside  ``ring_busy`` (STATUS bit 4) of a decode ring
decode ring enabled     lookaside  the ``ring_ctrl_write`` pulse with enable set and abort
                                   clear, until the ring state follows it
decode jobs queued      lookaside  ``dec_queued`` from the job queue, fetches for the
                                   decode path in flight or waiting in its job FIFO
command queued          inline     CMD_STATUS count, and the ``cmd_push`` pulse until the
                                   count follows it
command open            inline     commands taken from the FIFO (``cmd_take``) less
                                   TLAST beats sent (``stat_job_valid``)
decode path busy        both       ``idle`` of ``nrv_dec_path`` low
======================  =========  =========================================================

Every term is a register or follows from registers, and each one changes in
the cycle after the register write or the event that sets it, so the
decision in the cycle of a table write includes every write performed before
it. Writes are performed at most every second cycle, because the address and
data holding registers are released only by the write itself. The bound
checker ``nrv_regfile_sva`` computes the same terms from the specification,
keeps a shadow copy of both tables, and checks the response of every write,
that the tables change only through an accepted write and the read-back of
DEC_STATUS and of the table words.

Job queue
~~~~~~~~~

``nrv_job_queue`` fetches descriptors through DMA read client 0 and writes
records through write client 3. A fetch passes four steps.

1. A ring is eligible while it runs, has a descriptor posted and a completion
   slot free, has fewer than eight jobs without a written record and no fetch
   in flight, and its path holds fewer than two jobs that it has not taken. A
   ring with a flush pending is eligible for a flush fetch once it has left
   the running state and all jobs it took have their records buffered. The
   flush stops at the HEAD value latched when its CTRL write arrived, so
   descriptors posted after that write stay posted.
2. The pick takes, for each path, the highest priority among its eligible
   rings and rotates within a priority level from that path's last pick.
   When both paths have a ring to fetch, the fetch alternates between them.
3. The request reads 64 bytes at ``DESC + 64 slot``, and an 8-entry FIFO
   keeps the ring and kind of each fetch in flight.
4. A returned job descriptor enters the two-entry job FIFO of its path, and a
   flush descriptor becomes a flushed record at once. A descriptor that
   returns after its ring has stopped is dropped without advancing TAIL.

The per-ring checks of step 1 are registered. They are computed from the
next state of each ring, so a pick sees the ring's own state of that cycle.
HEAD, CPL_TAIL and SIZE are sampled one cycle earlier, which is safe because
HEAD and CPL_TAIL only move forward and SIZE is written only while the ring
is not running. The fetch-in-flight flag and the path's job count are applied
in the pick cycle itself.

The record path is the module ``nrv_job_queue_record``. It hands back to the
ring state which ring had a record accepted or a record write fail in each
cycle, and the completion head of every ring.

Records are accepted in descriptor order per ring, which means that a record's
``NRV_R_DESC_INDEX`` must equal the next index of its ring. That comparison is
registered as well, so a record is accepted at the earliest in the cycle after
it is offered. They come from the
decode path, the encode path and a four-entry FIFO of records made by the queue
itself, for flushed descriptors, for jobs of an aborted ring still waiting in a
path FIFO and for jobs whose opcode does not match the ring type (parameter
error). Accepted records wait in the record buffer until their write is
acknowledged. Writes are issued round robin over the rings, and a 16-entry FIFO
keeps the ring of each write in flight for its response.

An abort write sets the ring's aborting flag and stops the ring. The
``abort_valid`` pulse to the paths is held back while a job of that ring is
being offered to a path, so that the path takes the job before it sees the
abort. The flag clears when no fetch of the ring is in flight and all jobs it
took have their records buffered. A descriptor fetch error puts the ring into
the error state without advancing TAIL. A record write error also puts it into
the error state and holds its records. The responses of records issued after
the failed one are ignored, and the issue pointer returns to the failed record,
which is written again with the later ones once software enables the ring.

======================  ============  =======================================
Memory                  Size          Contents
======================  ============  =======================================
Record buffer           64 x 512      eight records per ring (1R1W)
Path job FIFOs          2 x 2 x 531   descriptor, ring and index
Fetch FIFO              8 x 5         ring, kind and path per fetch
Queue record FIFO       4 x 111       fields of records made here
Write response FIFO     16 x 3        ring of each record write
======================  ============  =======================================

Decode path and tops
~~~~~~~~~~~~~~~~~~~~

``nrv_dec_path`` holds the decode units shared by both tops:
``nrv_dispatch``, ``nrv_rx_front``, two ``nrv_dec_core`` instances,
``nrv_iter_pool`` and ``nrv_reassembly``. It connects the two halves of
each core to their own requesters of the pool. It feeds the statistics registers
when the last hard-decision beat of a code block leaves a core. Aborted code
blocks are not counted, and a code block that did not converge counts as
failed.

``nrv_dec_path`` counts the jobs taken on its job port less the completions
taken from reassembly, and its output ``idle`` is registered from the next
value of that count, so it is exact in every cycle. A job completes only after
every code block it dispatched has been answered by rate recovery and retired
by reassembly, and a core holds a code block only until reassembly has taken
its hard decisions, so no open job means no code block anywhere in the path.
The offset table buses pass through to both cores unchanged. The bound
checker ``nrv_dec_path_sva`` checks that an idle path presents nothing on its
internal streams and holds no code block in either core, and that the tables
change only while the path is idle.

Both tops are built around ``nrv_sys_shell``, which holds the register file,
the DMA engine, the decode path and the register that keeps the external
ports closed until the first clock edge after reset. The shell connects the
HARQ clients of the decode path to DMA clients 2 (read) and 0 (write) and
passes the other DMA clients, the ring and command registers and the decode
path's job, soft-bit and decoded-TB ports to its top. Its parameters
``ENCODER`` and ``INLINE`` go to the register file.

The lookaside top adds the job queue and ``nrv_enc_path``, and connects the
soft-bit and decoded-TB ports of the decode path to DMA clients 1 (read) and
1 (write), so every client keeps the number given in the DMA client ports
section. The inline top has no job queue and no encoder. Its register file is
built with the command words, and ``nrv_cmd_fifo``, ``nrv_inline_in`` and
``nrv_inline_out`` take the place of the job port, the soft-bit read client
and the decoded-TB write client of the decode path. Only the HARQ clients of
its DMA engine are used.

``nrv_cmd_fifo`` keeps up to 16 commands in a RAM FIFO of 16 x 512 and counts
them itself, the output buffer included. A push on a full FIFO is dropped and
raises ``drop`` for the interrupt status.

A CMD_CTRL write marks the commands held at that moment as cancelled. The FIFO
keeps two counts, one for an abort and one for a flush, each loaded with the
number of commands held after the pop of that cycle and lowered at every pop.
Both ranges start at the head, so an abort written after a flush covers every
command of the flush, and an open abort count makes the head aborted. The head
leaves with ``m_cancel`` and ``m_cancel_abort``, and ``nrv_inline_in`` ends it
at once, without waiting for the stream, also while it drops the rest of an
aborted TB. An abort also goes to the decode path as an abort of ring 0, which
ends the jobs already taken as it does on a lookaside ring, to
``nrv_inline_in``, which completes the soft-bit read of the job in flight with
zero LLRs and then drops the rest of its TB up to TLAST, and to
``nrv_inline_out``, which ends every command still in its sequence stream with
status aborted. A command whose TLAST beat is already on the output stream
and stalled is left out of the abort and keeps its status, because a
presented beat does not change.

Note that a command popped in the cycle of a CMD_CTRL write leaves without a
mark, because it is no longer held. A flush therefore lets it run, and an
abort reaches it through ring 0 of the decode path and ``nrv_inline_in``. The
bound checker ``nrv_cmd_fifo_sva`` keeps a shadow queue of the commands and
their marks and compares the count, CMD_STATUS, ``drop``, the order and the
marks of every command that leaves.

Inline stream adapters
~~~~~~~~~~~~~~~~~~~~~~

``nrv_inline_in`` matches soft-bit TBs to commands and serves the decode
path's soft-bit read from the stream. Lengths are counted in whole beats
(``ceil(G/64)``), and TKEEP is not used.

============  ===============================================================
State         Action
============  ===============================================================
HEAD          ends a cancelled head command as flushed or aborted. Otherwise
              compares TUSER of the waiting beat with the tag of the oldest
              command. A match hands the command to the decode path, an older
              tag drops the beat, and a newer tag completes the command with a
              sequence error.
WAIT_REQ      waits for the soft-bit read of the decode path, or for
              ``soft_skip`` when the command reads no soft bits
SERVE         passes the requested beats. After an abort it pads with zero
              beats, but only once a stream beat already on offer has been
              taken, so the data never changes under valid
PAD           TLAST came early, zero beats up to the requested count
DROP_EXTRA    the count was reached without TLAST, beats are dropped up to it
DROP_OLD      drops the rest of a TB with an older tag
============  ===============================================================

Every command that reads soft bits owes one length verdict from the cycle
its soft-bit read is accepted. The verdict is given, in command order, when
the TLAST that ends its TB is taken (right length only on beat
``ceil(G/64)`` with TKEEP covering soft bit ``G-1``), or at once when the
command is aborted. The adapter never waits to hand it over, because the
queue behind it is as deep as the sequence stream.

``nrv_inline_out`` stands in for the decoded-TB write client. It takes the
entries of the sequence stream in order. A sequence error or a cancelled
command becomes one empty TLAST beat with its status. For any other entry it
waits for either the decode path's write request, which brings payload, or a
completion record without a request, which becomes one empty TLAST beat. The
record is checked first. A job that dispatched no code block (one aborted
before its first block was loaded) hands its record to the completion stage at
its marker, and reassembly can raise the next job's write request in the cycle
in which that record is raised. Taking the request first would pair the next
job's payload with the aborted command and leave the record waiting forever.
Each 512-bit payload beat takes one load cycle and two output cycles, so the
stream carries at most two beats in three cycles. The final half beat, with
TLAST, TKEEP and TUSER, is held until the write response has been given, the
completion record has arrived and, for a command that read soft bits, its
length verdict is at the head of the verdict queue. A length error there
turns an ok status into a length error. A TB with extra beats therefore
holds its TLAST beat until the sender's late TLAST, which the adapter takes
at once because it drops extra beats without waiting on the decode path. After an abort, a count of the entries
then in the sequence stream turns the status of each of them into aborted as
it leaves.

The record of a job follows its marker, and the marker follows every combiner
status of the job, each of which leaves only with its HARQ write response. The
TLAST beat therefore comes after every HARQ write response of its command,
aborted and failed commands included, and no further count is kept for it.
When the last write response comes after decoding has ended, the TLAST beat
is presented 10 to 12 cycles after it (``inline_harq_wait.responses_held``),
through the status FIFO, the dispatcher table, the order FIFO and the
completion stage. The write-back of a code block moves with its load into a
core, so it can wait on reassembly and on the output stream. The beats ahead
of a TLAST beat belong to its own command and to earlier ones, and none of
them waits on that TLAST beat, so the wait cannot close on itself. The bound
checker ``nrv_inline_out_sva`` is bound at the inline top. It counts the open
HARQ write-backs of every job from the combiner's tag and the DMA write
responses, and checks that a TLAST beat with a record is presented only when
its job has none open. It also checks that no record is offered while a
payload moves, that an offered record is taken within 64 cycles of
TREADY not spent waiting for a length verdict, and that a verdict never
waits for room. ``nrv_reassembly_sva`` checks the other side, that the record of a job
without output is raised no later than the next job's write request.

=========  =============  ==================  ===============================
Stream     Direction      Depth               Contents
=========  =============  ==================  ===============================
seq        in to out      16                  command tag, payload flag, sequence
                                              error, flushed or aborted
len        in to out      16                  length verdict of a command that
                                              read soft bits
=========  =============  ==================  ===============================

Decoder core
~~~~~~~~~~~~

``nrv_dec_core`` joins two lane halves, one layer scheduler and the output
stage. A half (``nrv_dec_half``, instance ``g_half[0]`` for A and
``g_half[1]`` for B) holds one input stage and one lane datapath
(``nrv_dec_datapath`` with its own cyclic shift network and one
``nrv_dec_cnu`` per lane), so synthesis and layout can treat it as a unit.
Each half decodes one code block at a time, one circulant a cycle, so a core
takes two circulants a cycle from two code blocks. The scheduler issues the
edges of an iteration in the read order of the schedule table, one edge a
cycle, and both halves receive the same edge in the same cycle.
``nrv_layer_sched`` holds the schedule table (``nrv_sched_rom``) and the
modules below.

======================  =====================================================
Module                  Work
======================  =====================================================
``nrv_sched_block``     stream control, joins in load order and the offer of
                        the next stream iteration, with one
                        ``nrv_sched_half`` per half
``nrv_sched_half``      code-block control of one lane half: input-buffer
                        hand-over, slot contexts, iterations, convergence
                        terms, pool request, finish, abort and commits
``nrv_sched_issue``     prefetch with ``nrv_bg_rom`` and
                        ``nrv_dec_shift_calc``, issue checks, scoreboard,
                        layer-written flags, layers in flight per slot,
                        Q-buffer slots and the read pipeline
``nrv_sched_write``     layer records, write sequencer, minimum-memory write,
                        hard-decision writes and the decision of an iteration
======================  =====================================================

Every control that reaches all lanes (the shifter input select, the shift
amount and Zc, the old-state load and zero, the row position, the r5 valid,
first, last, position, offset and finalize select, the write-phase position
and finalize select and the Q-buffer bypass) leaves the scheduler one stage
early. Each datapath registers it once per group of ``GROUP_LANES`` lanes (16
by default), and each copy drives only its own group with no logic after it.
The shifter keeps one copy of its staged amounts per group in the same way.
The parity and changed-sign reductions are split at the groups: each group
registers the OR of its own lanes, and the scheduler takes the OR of the
group registers, so the tree has one register level in the same stage as
before. The copies carry the ``keep`` attribute so that synthesis does not
merge them.

Most of these controls are the same for both halves. Those that differ (the
shifter input select and the shift amount, the forwarding selects, the
old-state zero, the layer offsets and every write enable) are selected per
half in the scheduler before the register that leaves it, so no logic
follows a copy in either half. The parity and changed-sign results come back
per half.

The offset of a layer travels with its edges. At r1 the scheduler looks up
the entry of the edge's base-graph row (the row field of the schedule table,
not the position in the layer order) in the registered table of the graph of
the edge's own stream, so the first edges of a new stream use their own table
while the old stream of the other graph still drains. At r2 it adds the
offset of the code block in each half, saturates each sum to 0..15 and
delivers it at r4 as ``r4_offset``.
The lookup adds no stage to the issue loop. From the saturated offset and the
correction bit of the block's graph, r3 also forms the raised and lowered
offsets of the min1 correction (``r4_offset_up`` and ``r4_offset_down``, equal to
``r4_offset`` where the correction is off or the offset is at its limit).

The check node lane finalizes a layer in the cycle of its last edge. Beside
the compares that update min1 and min2, it forms the three possible gaps and
the new min1 with each of the three offsets, so the correction adds only the
gap classification and a three-way select before the finalize register. The
stored minimum-memory word holds the corrected magnitudes, and the next
iteration subtracts the message that was sent.

The memory macros are driven from registers as well. The issue stage keeps
its own copy of the column for the side information, loaded from the next
issue state. The RAM wrappers take one enable and address per group of macro
columns (``COPIES``). Every memory of more than 16 macros gets one registered
copy of each port control per group of at most 16 macros, all loaded from the
same next state as the register they replace. At 384 lanes the posterior
memory (54 macros) and the Q buffer (60) have four copies of each port, the
input buffer (36) three, and the minimum memory (23) and the sign memory (18,
in three banks) two. The scheduler drives a full set of these copies for
each half, the set of half B above that of half A in each port vector, so
every copy still drives the macros of one group in one half. The issue stage
itself carries a ``keep`` attribute, so that synthesis does not merge its
column field into a port copy. No stage is added to the read path, so the
read-to-forward loop stays at six cycles and the cycles per iteration are
those of a core with one half (section "Core performance").

==========  =================================================================
Stage       Work
==========  =================================================================
Prefetch    seven stages ahead of issue. The schedule and base-graph tables
            give the edge, and ``nrv_dec_shift_calc`` forms ``V mod Zc`` and
            the difference to the column's previous edge, three reduction
            steps a stage. Both travel with the edge, together with a flag
            on the first read of each column in an iteration. The prefetch
            pipeline never stalls. An edge that
            arrives while the issue stage holds waits in an eight-entry
            queue, and at most eight edges are fetched ahead, so the issue
            decision loads only the issue stage and the queue pointers.
r0          issue checks, then posterior and sign reads. The posterior,
            sign and input-buffer memories are read whenever the issue
            stage holds an edge, and a read that does not issue is
            repeated.
r1          shifter input of each half from its input buffer (first read of
            a column in the code block's own first iteration), from its
            write pipeline (a posterior formed or written in the issue
            cycle) or from its posterior memory, and the minimum memory
            read for the first edge of a layer
r2 to r4    cyclic shift. At r2 each lane selects the old message
            magnitude, for the first edge of a layer straight from the
            minimum memory output
r5          ``Q = sat(P - R_old)``, check-node update, Q written to its slot
r6          parity of the signs the layer has read
==========  =================================================================

Layers wait in a four-entry layer record FIFO. The write sequencer can start
a layer in the cycle in which its last edge is at r4. The check node forms the
final state at r5, and the first write stage that uses it comes two cycles
after the start. The sequencer takes the edges of a layer in the write order
of the schedule table: the Q read, ``P_new = sat(Q + R_new)``, the posterior and
sign writes that also clear the scoreboard mark, and then the convergence
terms and the hard decisions. Both halves form the write of an edge in the
same cycle, each under its own write enable.

A read is held at r0 for any of five reasons:

* Its column is pending in the scoreboard of its stream, whichever half's
  code block set the mark, and the column's write is not formed in this
  cycle. A first read from the input buffer waits in the same way.
* The next of the 64 Q-buffer slots, which are used in turn, still holds an
  edge that has not been written.
* It is the last edge of a layer while more than five writes of older layers
  remain, or while the layer two places before it is the first layer of a
  stream iteration whose writes wait for a decision. Its final state would
  replace a check-node set that those writes still use, because each lane
  keeps only the running state and two final ones.
* It is the first edge of a stream iteration that no half is offered for, or
  two earlier stream iterations still wait for their decisions.
* It is the first edge of a layer while the stream stops (section "Masks").

The minimum memory has one port. It is read in the cycle after the first
edge of a layer issues. The final state of a layer is written in the first
cycle without a layer read, counted from the second cycle after the layer's
first write. A layer can start writing while its final state is still being
formed, and the second cycle is the first that sees it. The write is made
under the layer's write mask, so a masked half writes nothing into its
minimum memory. Layer reads are at least three cycles apart, so the write
waits one cycle at most. The port controls are computed from the issue
decision and registered, so they reach the macros with no logic in between.
A layer that the half's code block has not yet written reads as zero.

==================  ===========  =========  =================================
Memory              Size         Instances  Contents
==================  ===========  =========  =================================
Posterior memory    68 x 3456    per half   9-bit posteriors (1R1W)
Sign memory         316 x 384    per half   signs of R per edge (1R1W)
Minimum memory      46 x 5760    per half   min1, min2 and index per layer
                                            (1RW)
Q buffer            64 x 3840    per half   Q and the sign of the posterior
                                            read (1R1W)
Scoreboard          2 x 68       per core   pending columns per stream tag
==================  ===========  =========  =================================

Streams and joins
~~~~~~~~~~~~~~~~~

A core runs one issue stream at a time. A stream has one base graph and one
Zc and keeps no iteration count. Each half holds at most one code block,
which counts its own iterations at the first read of every stream iteration
it takes part in, starting at 1 in the stream iteration at which it joined.
The two code blocks of a stream are therefore usually in different
iterations. The decoded result of a code block never depends on the code
block in the other half, so the reference model, the layer order and the
frame-error-rate figures are those of a core with one half.

A code block whose load is complete joins its half at the first stream
iteration that starts after the load when all of these hold:

* the half has no code block that still takes part in stream iterations;
* the stream has the code block's graph and Zc;
* the hard-decision slot that the code block takes, the other slot of the
  half, is free;
* no layer of that slot's previous code block is still in flight. A counter
  per half and slot counts the layers issued for the slot's code block that
  have not yet been written back.

Code blocks join a core in load order, and a later code block never joins
ahead of one that waits. A code block of another graph or Zc waits until
both halves have finished and then starts a new stream with its own graph
and Zc, so the running stream drains first. When both halves are empty the
stream stops, and the next code block starts a new stream. A half whose code
block has finished is free from the first stream iteration that starts after
its decision is known. When the last iteration of a code block is known in
advance, which is the case with early termination and the pool both off,
the half is free from the stream iteration after that last one, and the next
code block joins while the last iteration of the previous one still writes.
A code block never waits for a partner, so a single code block, a TB with an
odd number of code blocks and a stream change cost throughput only.

The new stream starts in the cycle after the old one has been declared
finished. When the last iteration of every code block of the old stream is
known in advance, the reads of the new stream start once the last edge of
the old stream has issued, so they overlap the drain of its last layers. A
new stream takes the stream tag that the stream before the old one used, and
it starts only when no mark of that tag is left, so a third stream never
starts before the first has drained.

One scoreboard, one sequence of Q-buffer slots, one set of layer records and
one schedule table serve both halves, because stalls depend only on the
column sequence and the pipeline and never on data. Within a stream a read
stalls on every pending mark of its column, whichever half's code block set
it, because both halves read the column in the same cycle. A first read from
the input buffer waits for the marks too, so no read of a stream passes a
mark of the same stream. A mark carries the tag of its stream and no
code-block tag. Only a new stream passes marks, those that the old stream
leaves while it drains, by their tag. The code block that joins a half in the
other slot therefore still waits for the writes of the code block that left
it.

The shift of a first read differs between the halves. Each edge carries its
own shift (``V mod Zc``), the difference to the shift of the column's
previous edge and a flag on the first read of each column in an iteration.
On a first read, a half whose code block is in its own first iteration reads
its input buffer and rotates by the edge's own shift, and a half whose code
block is in a later iteration reads its posterior memory and rotates by the
difference. Every other read takes the difference in both halves.

Forwarded posteriors, layer-written flags and convergence terms stay per half
and per code block. A read takes a forwarded posterior only from a write of
its own half that had its write enable on and that belongs to the same code
block (the same hard-decision slot), and otherwise it reads the posterior
memory. The layer-written flags are kept per half and per hard-decision slot,
and a flag is set by the minimum-memory write of its layer under the half's
mask. The flags of a joining code block are cleared as its first edge issues,
and that edge reads zero. The code block therefore reads the minimum memory of
a layer as zero until it has written that layer itself, exactly as a code
block that starts alone. The convergence terms are kept per half, per
hard-decision slot and per iteration parity.

Each half keeps the controls of its own code block. They are the
hard-decision slot, the tag, the job offset, the maximum iterations, the
iteration cap, the early-termination and pool enables, the convergence terms,
the iterations used, the abort flag, and K' and Zc for the output stage. The
tag, offset, K', Zc, convergence terms and result are kept per slot, so a
finished code block keeps them until its commit while the next one runs. The
per-row adjustment and the min1 correction come from the tables of the
stream's graph. The input stage applies the LLR shift of each code block as
it loads. While a half has a live code block, its control is in one of the
states below.

=============  ==============================================================
State          Meaning
=============  ==============================================================
RUN            the code block takes part in the next stream iteration
WAIT           the allowed iterations are issued and the last decision is due
POOL_REQ       asks the iteration pool for one more iteration
POOL_WAIT      waits for the grant
=============  ==============================================================

Masks
~~~~~

A half is masked for a whole stream iteration when any of these holds:

* the half is empty, which includes a loaded code block that cannot join yet
  because its hard-decision slot is not free or still has layers in flight;
* its code block has finished or has been aborted;
* its code block has issued its allowed iterations and waits for the last
  decision or for a grant of the iteration pool.

A masked half writes none of its memories, its hard-decision slot or its
convergence terms, forwards no posterior and does not count the iteration.
Its code block resumes in a later stream iteration from exactly the state it
left.

The decision of a stream iteration follows its last write, and stream
iteration s + 2 starts only after the decision of iteration s. The reads of
stream iteration s + 1 start while iteration s drains, before the decision of
iteration s is known, so a mask can become known only after its iteration has
started. A mask therefore acts on the write side. Every layer takes its write
mask at its first write, and a half writes the layer only while the code block
that read it has neither finished nor been aborted. The write sequencer holds
the first write of stream iteration s + 1 until the decisions of iteration s
are known. It holds only when the mask of a half for s + 1 was not already
known when the reads of s + 1 started, which needs early termination on in
that half, so with early termination off the hold costs no cycle. The layers that a masked half has already read drain with
its write enables off. They still clear their scoreboard marks and free their
Q-buffer slots, and the half drops the read-side convergence terms of that
iteration.

When both halves are masked the stream pauses. The layers already issued
drain with writes off, and the stream restarts at layer 0 of the same stream
iteration when a grant, a free slot or a load arrives. A restart where the
stream stopped would skip a number of layers that depends on the timing of
the other core, and the restart at layer 0 keeps the result of a code block
independent of when its grant came. The read pipeline is never cleared when
one half finishes, because the other half goes on.

Finishing and abort
~~~~~~~~~~~~~~~~~~~

A code block finishes when it has converged with early termination on, when
it has run its maximum iterations and the pool gives it no more, or when its
ring is aborted. The half commits it to the output stage once the last hard
decision of the code block has been written, and the commits of a half keep
the order in which its code blocks started. The done pulse to the iteration
pool comes in the cycle of the commit. Every finish releases the input
buffer of the half if the code block still holds it, so a code block that
ends in its own first iteration frees the buffer too. A maximum of zero
iterations runs one iteration.

An abort acts on each code block of the aborted ring. A half whose code block
belongs to that ring is masked from the next layer that starts writing, and
the code block finishes with the aborted flag at the next layer boundary of
the write side, while the other half goes on. A code block that waits for a
grant of the iteration pool finishes with the aborted flag when its grant
arrives, because a request is always answered. A code block that has finished
but has not yet sent its done pulse returns the aborted result, and this
includes an abort in the cycle of that pulse. A code block whose ring is
aborted while it is being loaded into its half, or while it waits there to
join, loads to its last beat and then finishes at once as an empty code block
with the aborted flag, whatever the stream is doing. Its order entry is
therefore answered, and its half and input buffer are freed. It takes the next
hard-decision slot of its half, so it waits until that slot is free. A failed
HARQ fetch does not end a load early, because a started code block runs to its
end. A reset clears both halves and the stream.

Layer skipping
~~~~~~~~~~~~~~

Each half decides which layers its code block skips (specification, section
"Layer skipping"), and the stream leaves a layer out when no half of the
stream iteration writes it. The decision never depends on the partner half or
on timing, so the result of a code block is that of the reference model.

The settled test runs in the lanes. Each check-node lane keeps one bit that is
set when an edge of the layer other than the degree-one edge has a magnitude
``min(|Q|, 31)`` below the code block's ``skip_thr``. This is the
specification's test on min1, or on min2 when min1 belongs to the degree-one
edge, formed from the registered r5 magnitude beside the min1 and min2
compares. The schedule flags the degree-one edge (row 4 or later, column
r + 22 on BG1 and r + 10 on BG2), and the flag and the threshold of each half
reach the lanes at r4 with the other lane-wide controls. Each group ORs the
bits of its lanes below Zc into a register beside the parity, and the
scheduler takes ``r6_low_any`` from the groups in the cycle of the parity. A
processing is settled when both reductions are zero.

The scheduler keeps the settled result of each half per base-graph row until
the layer's minimum-memory word is written, and then shifts it into a two-bit
history per half, hard-decision slot and row. The history is updated only by
a write with the half's layer write enable on, and it is cleared when a code
block joins the slot, as the layer-written flags are.

At the first edge of every layer, the issue stage decides for each half of
the stream iteration whether it skips the layer: its ``skip_thr`` is not zero,
its own iteration is even and at least 4, and both history bits of the row are
set. A half that skips runs the layer with its layer write enable off, as a
masked half does. It writes no posterior, sign, minimum-memory word, hard
decision or frame entry, forwards no posterior and adds no parity or
sign-change term, while the scoreboard marks and Q-buffer slots are released
as usual. The iteration mask and the layer write enable are separate, so a
half that skips the last layer of an iteration still takes the decision of
that iteration. The issue stage holds the first edge of a layer while the
previous processing of its row in a half that may skip is still on its way to
the history. With the present layer orders this hold never acts. The first
layer of the order is never left out and lies between two processings of any
other row, and its last reads wait for the writes of the last layer, so the
history update always comes first (by at least 41 cycles on BG2 with every
middle layer left out). Before the first layer itself lies the whole odd
iteration before it, in which the deciding half skipped nothing. The checker asserts that the hold stays idle, so a
new order or write order that lets it act is found at once.

The prefetch leaves out a layer that every half of the stream iteration skips.
It walks the layer order one layer ahead of the edges it fetches, with a
table of the first edge, degree and row of each position of the order, and
evaluates the next layer from the halves, slots and iterations that the issue
stage latched at the first read of the stream iteration. A layer is left out
only when that first read has issued, every half of the stream iteration
skips it by the rule above and no half still has the row's previous
processing in flight. Otherwise the layer is fetched and the issue stage
decides, so the prefetch never changes a result. A left-out layer costs the
prefetch at most one cycle. The first and the last layer of the order are
never left out: the first read of a stream iteration counts the iterations of
its code blocks, and the last write carries the decision. A stream iteration
whose other layers are all left out therefore issues two layers and ends.

A posterior column stays in the frame of the layer that last wrote it in the
half, which with skipping depends on the code block. Each half keeps a frame
table with the own shift (``V mod Zc``) of the last edge that wrote each
column with the layer write enable on, written at the w stage and cleared when
a code block joins the half. A read rotates by its own shift minus the
column's frame, modulo Zc, beside the issue checks. A read in the cycle in
which its column's write is formed takes that write's shift through a bypass
under the condition that lets it take the forwarded posterior, and otherwise
the table. With ``skip_thr`` 0 the rotation equals the difference of the
schedule table, which an assertion checks, and every edge, stall and cycle is
that of a core without skipping.

A code block has converged after iteration t when t was clean (no parity term
and no sign change) and, if it skipped a layer in t, t - 1 was clean too. Each
half keeps, per slot, the clean flag of the last decided iteration and a flag
and a count of the layers skipped in each iteration parity. The count of an
iteration is added to the code block's total when its decision is taken with
the half enabled, and is cleared at the code block's next iteration start, so
a stream iteration that a mask repeats counts once. The total leaves the core
with the done pulse (``done_skipped``), and every left-out layer gives one
``left_out`` pulse. The register file adds them into STAT_SKIPPED and
STAT_LEFT_OUT.

While either code block of a core has skipping on, a code block that would
join a half whose partner is decoding, unmasked, in an even iteration of its
own waits one stream iteration, once, so that the two code blocks skip in the
same stream iterations.

Core performance
~~~~~~~~~~~~~~~~

The budgets below hold at Zc 384 with 8 iterations and early termination off
unless a row says otherwise. Check-node use is the number of edges of an
iteration (316 for BG1, 197 for BG2) over the cycles of a stream iteration,
and it holds for each half.

===============================================  ===============================================
Item                                             Budget
===============================================  ===============================================
BG1 stream iteration                             at most 371 cycles (85 % check-node use)
BG2 stream iteration                             at most 231 cycles (85 %)
BG1 code blocks back to back through one core,   at most 1,900 cycles per 8,448-bit code block
both halves fed, steady state                    (2.0 Gb/s at 450 MHz)
Read-to-forward loop                             at most 6 cycles including the three shifter
                                                 stages
Lookaside build, both cores, BG1 jobs with       at least 8.0 decoded information bits per cycle
HARQ fetch and write-back, memory latency of     (3.6 Gb/s at 450 MHz)
20 cycles
The same with DDR-like memory latency            at least 4.0 decoded information bits per
                                                 cycle (1.8 Gb/s), reported with the unit that
                                                 limits it
Clock                                            450 MHz at the slow corner
Area                                             about twice that of a core with one half
===============================================  ===============================================

Decode throughput counts decoded information bits (the A bits of each TB,
without CRC). The core figures count the 8,448 bits of a BG1 code block, as
the core target of the requirements does.

Each half decodes a BG1 code block in 8 stream iterations of 336 cycles, so
a core with both halves fed completes one every 1,344 cycles. Rate recovery
takes ``(E + N)/64`` cycles per code block and the soft-bit read the same
number of beats, about 594 for the jobs of the lookaside row (E of 12,672),
so the front end allows about 14 bits per cycle.

The core performance cases ``core_perf_tests.perf_bg1`` and
``core_perf_tests.perf_bg2`` (``dv/tests/dec_core_perf``, run by
``dv/tests/dec_core/test_dec_core.py::test_dec_core_lanes384``) measured the
figures below at 384 lanes. Each case times one code block alone and then
code blocks back to back in both halves, and a code block beside another one
takes as many cycles per iteration as one alone. The back-to-back figure is
taken between the second and the last code block to finish.

=======  ====================  ==================  ==============================
Graph    Cycles per stream     Check-node use per  Cycles per code block, back to
         iteration             half                back through one core
=======  ====================  ==================  ==============================
BG1      336                   94.0 %              1,344 (6.29 bits per cycle)
BG2      229                   86.0 %              916 (4.19 bits per cycle)
=======  ====================  ==================  ==============================

The throughput cases of ``top_wide_tests`` (run by
``dv/tests/top/test_top.py::test_top_lanes384``) measured the lookaside build
at 384 lanes. Each rate is taken over the jobs after the first two, and each
case reports the unit that limits it from the busy fraction of every unit.

=========================  ===========  ============  ===================================
Case                       Decoded      Target        Limited by
                           bits per
                           cycle
=========================  ===========  ============  ===================================
``Throughput``             12.21        at least 8.0  the cores
``Throughput5Bit``         12.21        at least 8.0  the cores
``Throughput4Bit``         12.21        at least 8.0  the cores
``ThroughputDdr``          4.66         at least 4.0  the soft-bit read and rate recovery
``ThroughputDdr5Bit``      6.28         at least 4.0  the soft-bit read and rate recovery
``ThroughputDdr4Bit``      6.80         at least 4.0  the soft-bit read and rate recovery
``SingleBlockStream``      13.93        none          the read channel
=========================  ===========  ============  ===================================

The cases without a suffix use 8-bit HARQ buffers, and the others the same
jobs with 5- and 4-bit buffers. A compressed buffer leaves the read channel
more room for soft bits on the DDR-like memory. The DDR figures move with the
random latencies of that memory by about 0.1 bits a cycle. ``ThroughputDdr``
(seed 6) gives 4.66 with this RTL and 4.89 with release 1.1's, and the same
case on seeds 7, 8 and 9 gives 4.78, 4.78 and 4.66 with this RTL and 4.72,
4.66 and 4.66 with release 1.1's, so the HARQ formats leave the 8-bit rate
as it was within that spread.

Two circulants of one layer per cycle were considered first and rejected,
because they cannot reach 85 % check-node use. Every layer that reads a
column waits for the write of that column by the previous layer that read
it, which takes at least the six-cycle read-to-forward loop. Column 1 of BG2
lies in 23 of its 42 rows, so a BG2 iteration takes at least 138 cycles
whatever the read rate, while two circulants a cycle at 85 % allow 115.
Column 0 of BG1 lies in 30 of its 46 rows, which bounds an iteration at 180
cycles, under the 185 that BG1 allows. For BG1 the case therefore rests on
the schedule generator's pipeline model. Changed to issue two edges of one
layer a cycle, that model gave 255 cycles per iteration on BG1 (62 %) and 205
on BG2 (48 %).
The shift network cannot leave the read-to-forward loop, so the second
circulant comes from a second code block instead.

Iteration pool
~~~~~~~~~~~~~~

``nrv_iter_pool`` keeps a table of eight TBs, indexed by the low three bits
of the job sequence number in the code-block tag. An entry holds the maximum
iterations, the cap, the pool enable, an aborted flag, the next code block to
absorb and the balance, and the dispatcher fills it when it starts a job.
The pool has four requesters, one for each half of each core, in the order
core 0 half A, core 0 half B, core 1 half A and core 1 half B. Each has its
own request, grant and done ports, and all four can report a finished code
block in the same cycle. Each finished code block enters a 12-entry pending
list, each one in a free entry of its own, and in each cycle one
entry whose code block is the next of its TB is absorbed, adding the maximum
minus the iterations used to the balance. A request is answered with a zero
grant when the pool is off, the TB is aborted or the cap is reached.
Otherwise it waits until all lower code blocks have been absorbed, and it is
granted when the balance exceeds the iterations already run beyond the
maximum. The grant follows the accepted request by one cycle.

A code block waits only on lower-numbered code blocks of its own TB. Those
were dispatched earlier and never wait on it, so no wait forms a cycle,
across halves or across cores. A half that waits for a grant is masked, and
the other half of its core goes on.

Dispatcher
~~~~~~~~~~

``nrv_dispatch`` derives the parameters of each decode job in a separate
``nrv_tb_params``, keeps the descriptor fields it needs in a two-entry FIFO
and enters the job into a four-entry job table with the oldest job at the
head. A job without error gets its soft-bit read (G bytes at ``in_addr``) and
then one command per code block, each with its E_r, its tag and its HARQ
address (a stride of ``NRV_TBP_HARQ_BEATS`` beats of 64 bytes). A job with a parameter
error, or of an aborted ring, gets a table entry and neither a read nor
commands, and ``soft_skip`` pulses when it starts so that the inline stream
adapter moves on to the next command. Per-ring counts of the jobs in parameter
derivation let an abort reach them too.

Load beats from the combiner belong to the job at the head of the table. At
the first beat of a code block the dispatcher routes it to a half of a core
whose ``load_free`` bit is set, holds that choice to the last beat of the
code block and writes an order entry naming the core and the half. When no
half is free, the code block waits. The choice follows this rule:

1. A half of a core whose stream matches the code block is preferred. A
   stream matches when the core is idle (``core_idle``) or when its
   ``stream_bg2`` and ``stream_zc`` equal the graph and Zc of the code block.
2. Among halves that are equal so far, one whose ``hd_free`` bit is set is
   preferred.
3. Among halves that are still equal, core 0 comes before core 1 and half A
   before half B.

The rule decides only throughput, because a code block decodes to the same
result in any half. A code block of another stream waits in its half until
both halves of that core have finished, and the later code blocks of that
core wait behind it. A code block loaded into a half whose two hard-decision
slots are full waits there in the same way. The code blocks of an aborted job
go to a sink that drops them. Once
the head job has issued its commands, received all combiner statuses and
finished its read, a job marker is written and the head moves on. The marker
status is aborted when the ring was aborted, and otherwise the error of the
job (parameter error, soft-bit read error or a combiner error). A soft-bit read
error replaces a combiner error reported earlier for the same job, so the
record follows the order of the specification whatever the memory latency. Commands issued
after the job has been aborted or has failed carry the drop flag, and a waiting command
follows later aborts with ``s_cmd_aborted``.

The order FIFO (16 entries) and the job-information FIFO (8 entries) carry
the dispatch order to reassembly. A job-information entry is written when the
job starts, including jobs with a parameter error.

=======  ====================================================================
Bits     Order entry
=======  ====================================================================
0        marker
1        core of a code-block entry
2        half of a code-block entry
9:2      marker status
13:10    marker phase
20:14    marker count of code blocks sent to the cores
22:21    marker AXI response of the first DMA error
=======  ====================================================================

=========  ==================================================================
Bits       Job-information entry
=========  ==================================================================
15:0       tag
19:16      opcode
22:20      ring
29:23      job sequence number
45:30      descriptor index
109:46     cookie
129:110    A
136:130    C, zero after a parameter error
137        TB CRC is CRC24A
151:138    K'
215:152    output address
=========  ==================================================================

Reassembly
~~~~~~~~~~

``nrv_reassembly`` reads the order FIFO and, at each job boundary, the
job-information FIFO. A job whose first order entry is its marker dispatched no
code block and completes with the marker status and no output write. For any
other job the unit requests the output write of A/8 bytes at once and starts
``nrv_seg_rx``. Each code-block entry then takes the hard-decision stream of
the core it names. A core returns its code blocks in its own load order,
which is the dispatch order of its code blocks, so the half of an entry
selects no data. Reassembly compares it with ``s_hdN_half`` of the core it
reads (``hd_half_ok``), and the bound checker ``nrv_reassembly_sva`` checks
that every beat taken came from the half that its entry names. Code blocks that finish out of
order across halves or cores wait in their hard-decision slots until their
entry comes up. ``nrv_seg_rx`` folds each code block into the CRC24B engine
and its payload bytes into the TB CRC engine, places the payload bytes into a
72-byte buffer and emits 512-bit beats. One idle cycle after each code block
gives the CRC result. An aborted code block marks the job incomplete. At the
marker ``nrv_seg_rx`` pads the output with zeros up to A/8 bytes, so the write
request always completes.

A one-record completion stage takes the finished job, waits for the write
response and raises the record. Per ring the unit counts the jobs taken but
not yet raised, and an abort copies that count. A record raised while its
ring's copy is nonzero becomes aborted, which covers a job in the cycle of
its hand-over too. A write error turns an ok status into a DMA write error
with phase output write. ``tb_crc_ok`` is set only when all C code blocks
were decoded and the TB CRC passed. The fail map starts with all C bits set,
and each good code block clears its bit.

Encoder
~~~~~~~

``nrv_ldpc_encoder`` assembles the K bits of a code block into Zc-bit columns
and stores the systematic columns in a column RAM of two halves, so the next
code block can be taken in while the current one is encoded. The encoder
issues one circulant a cycle into a seven-stage pipeline. The first four
stages reduce V modulo Zc, read the column and select the operand, the 1-bit
cyclic shift takes the other three, and the product is then XORed into an
accumulator. Rows 0 to 3 accumulate their systematic products. Because rows 0
and 3 carry equal shifts on the first parity column, the first core parity
column is the sum of rows 0 to 3 rotated back by the one unpaired shift. The
other three follow from the double diagonal, and the four go into an
8-entry parity FIFO. The extension rows 4 and up then take one circulant a
cycle, skip the identity edge on their parity column and push one parity
column each. A row takes a FIFO slot from its first edge on.

Two packers turn systematic and parity columns into 64-bit words of the
codeword buffer, which starts at column 2 so that word ``w`` holds
circular-buffer positions ``64 w`` to ``64 w + 63``. Each half of the buffer
has an even and an odd bank, so the rate matcher can read two neighbouring
words in one cycle. A half is released by the rate matcher when it has read
the code block.

==================  ===========  ============================================
Memory              Size         Contents
==================  ===========  ============================================
Column RAM          64 x 384     2 halves of 32 systematic columns
Codeword buffer     2 x 2 x      2 halves, even and odd words
                    256 x 64
Parity FIFO         8 x 384      core and extension parity columns
==================  ===========  ============================================

Rate matcher
~~~~~~~~~~~~

``nrv_rate_match`` sets up each code block in a few cycles: the row length
E/Qm (a shift, or a multiply by a constant for Qm 6), its remainder modulo
the selectable positions in five steps, then the start of each of the Qm rows.
It then walks groups of up to 64 columns by Qm rows. Each cycle it reads one
segment of one row, two neighbouring codeword words, and the segment ends at
the filler range or at Ncb, where the row pointer jumps or wraps. Three
gather buffers of Qm x 64 bits cover the read latency. A full group is
interleaved into transmitted order and packed 64 bits a cycle into 512-bit
beats, and the output bits of the code blocks of a job run on without a gap.
The last code block, or a flush command with E of zero, writes out the
partial beat.

Encode controller
~~~~~~~~~~~~~~~~~

``nrv_enc_path`` runs an input side and an output side, so two encode jobs
can be in flight. The input side requests the A/8 TB bytes, feeds
``nrv_seg_tx`` and passes code blocks to the encoder, and for each code block
it writes an entry into a four-entry FIFO, followed by a job marker. The
output side requests one write of ``ceil(G/8)`` bytes, sends one rate-matching
command per code block, pads with zero beats when the job was cut short, waits
for the write response and raises the record.

An abort drops the code blocks that have not started, and the job still
writes its whole output, padded with zeros, before it completes as aborted. A
TB read error is known only on the last read beat, so such a job is encoded
and written in full and completes with a DMA read error (phase TB read). A job
with a parameter error moves no data and its record carries C as zero.

Decoding algorithm
------------------

The decoder is layered offset min-sum in the fixed-point formats below. The
result of a code block depends only on its LLRs, its parameters and the layer
order of its base graph, never on timing or on the code block in the other
half, because the column scoreboard makes the overlapped pipeline equal to
processing the layers one after the other.

1. Each combined LLR ``x`` (-127 to 127) becomes a channel LLR ``L``. Its
   magnitude is ``(|x| + 2^(shift-1)) >> shift``, which rounds half away from
   zero (shift 0 leaves it as it is), the sign of ``x`` is restored, and ``L``
   is saturated to -31..31. Filler positions load as +31 whatever the shift.
   Punctured positions and positions at or above Ncb arrive as zero.
2. Every posterior starts as its channel LLR, and every check-to-variable
   message R starts as zero.
3. Layers are the base-graph rows, taken in the layer order of the graph. For
   an edge of layer ``l`` on column ``c`` with shift ``s = V mod Zc``, check
   lane ``i`` meets variable ``(i + s) mod Zc`` of column ``c``.
4. In a layer, every edge forms ``Q = sat255(P - R_old)``, with magnitude
   ``m = min(|Q|, 31)`` and sign bit ``Q < 0``. The layer keeps min1, min2, the
   index of min1 and the XOR of the sign bits over its edges.
5. Every edge then receives ``R_new = (-1)^(S xor s) * max(m' - offset, 0)``,
   where ``S`` is the XOR of all sign bits, ``s`` is the edge's own sign bit and
   ``m'`` is min2 for the edge that holds min1 and min1 for the others. The
   posterior becomes ``P = sat255(Q + R_new)``, and ``R_new`` replaces
   ``R_old`` for the next iteration. The offset of the layer of base-graph row
   ``r`` is ``o = min(max(offset + adj[r], 0), 15)``, where offset is the code
   block's (``NRV_CBP_OFFSET``) and ``adj[r]`` is entry ``r`` of the table of
   the block's base graph. With the min1 correction of the block's graph on
   and min2 below 31, the edges with ``m' = min1`` use ``min(o + 1, 15)`` when
   min2 equals min1 and ``max(o - 1, 0)`` when min2 - min1 is 4 to 11, while the
   edge that holds min1 keeps ``o``. A min2 of 31, two equal minima of 31
   included, and every other gap leave ``o``.
6. The hard decision of a posterior is one when it is negative.
7. During an iteration every layer forms, per lane below Zc, the XOR of the
   hard decisions of the posteriors it reads, and every write compares the sign
   of the new posterior with the sign read. The code block has converged after
   the iteration when every layer's XOR is zero and no sign changed.
8. With early termination on, decoding stops after the first converged
   iteration. With it off, the code block runs exactly its maximum number of
   iterations and reports the flag of the last one.
9. The output is the hard decision of the first K' positions.

Among equal magnitudes the edge read first in the layer holds min1, because
the serial check node replaces min1 only on a smaller magnitude. Without the
correction the choice does not matter, because equal min1 and min2 give every
edge the same magnitude. With it, the edge that holds min1 keeps the layer
offset and the others take the raised one, so the model breaks ties in the
read order that the schedule generator writes beside the layer order. Raising
the min2 message too would make ties independent of the read order, but it
cost about 0.02 dB on BG2 rate 1/5 (section "Frame error rate").

Frame error rate
----------------

``make fer`` runs ``dv/fer.py``, which compares the fixed-point decoder of the
reference model with floating-point decoding. It encodes random code blocks
of the four codes below at Zc 64, sends every coded bit on one QPSK component
over AWGN and decodes the same frames three ways, each with 8 iterations and
early termination on:

- the model's decoder on 8-bit soft bits, which carry the channel LLR times 8
  (the demapper scale), rounded and saturated to -127..127, and are then
  quantized by the core's rule, with the min1 correction on and the layer
  order of the core, as the core decodes after reset;
- layered sum-product in floating point, in the model's layer order and with
  the model's convergence rule, which is the peer that the target names;
- py3gpp's decoder (layered min-sum with no offset), through a vectorized copy
  that the short FER test checks against ``nrLDPCDecode``.

=========  ==========  =====  =====
Code       Base graph  A      E
=========  ==========  =====  =====
BG1 R=1/3  1           1,392  4,224
BG1 R=2/3  1           1,392  2,112
BG2 R=1/5  2           552    2,840
BG2 R=1/2  2           552    1,136
=========  ==========  =====  =====

For every decoder the run finds two Es/N0 points 0.1 dB apart on either side
of FER 1e-2, with at least 100 frame errors at each, and interpolates log FER
between them. Every decoder and every point sees the same frames, so a Poisson
bootstrap over frames (2,000 replicates) gives a paired 95 % interval for each
gap. The run fails unless every gap to sum-product and the upper end of its
interval are at most 0.3 dB. Settings are chosen on the tuning seeds, and
``make fer`` measures them on the evaluation seeds, which the tuning never
used. The fixed-point decoder of the run is a vectorized copy of the model's,
and the short FER test (``dv/tests/model/test_fer_short.py``) checks that the
two are bit-exact with the min1 correction on and off, with and without an
adjustment table and a check-node scale. ``--no-correction`` switches the
correction off and ``--order`` replaces the layer order, for comparison only.
``--workers`` sets the number of decoding processes (``make fer`` uses two),
and ``--peer-cache`` names a folder that keeps the frame errors of both peers
between runs. The peers never depend on the fixed-point settings, so a run
with the cache of an earlier one decodes only the model.

The recommended settings are shift 1 and job offset 2 for every code, with the
adjustment tables of the specification (section "LLR shift and offset"), at a
demapper scale of 8 and with the min1 correction on. The correction and the
BG2 layer order did not move the optimum. A screen of shifts 1 and 2 and job
offsets 1 to 3 on 20,000 tuning frames near the model's crossing of each code
(``--tune --codes`` with the code, ``--tune-frames 20000 --tune-shifts 1 2
--tune-offsets 1 2 3`` and ``--tune-offset-db`` 0.25, 0.15, 0.27 and 0.24 from
the first code to the last) gave the frame errors below, so the adjustment
tables were not tuned again. Shift 2 with offsets 2 and 3 gave 11,688 errors
or more on every code. This screen was run with the rejected tie rule of the
correction (section "Check-node magnitude study"). With the built rule, only
BG2 rate 1/5 was screened again, at shift 1 (``--tune-shifts 1 --tune-offsets
1 2 3 --tune-offset-db 0.27``), and offset 2 stays best. The tie rule has no
effect with the correction off, so the last column holds for both rules.

=====================  ==========  ==========  ==========  ==========  ==========  ==========================
Code                   Es/N0 (dB)  Shift 1,    Shift 1,    Shift 1,    Shift 2,    Shift 1, offset 2,
                                   offset 1    offset 2    offset 3    offset 1    ``--no-correction``
=====================  ==========  ==========  ==========  ==========  ==========  ==========================
BG1 R=1/3              -0.41       1,113       173         2,618       2,463       211
BG1 R=2/3              3.91        172         139         713         1,217       154
BG2 R=1/5              -2.80       1,903       253         2,976       1,309       275
BG2 R=1/5, built rule  -2.80       2,082       233         2,501       not run     275
BG2 R=1/2              2.15        279         84          286         149         90
=====================  ==========  ==========  ==========  ==========  ==========  ==========================

The last run of ``python3 dv/fer.py --workers 4 --peer-cache`` with a folder
(the command of ``make fer`` with four workers, and with the peers' errors
taken from an earlier run) took 218 s and gave the figures below.

=========  =====================  ====================  =====================  =========================
Code       Model Es/N0 (dB)       Sum-product (dB)      Gap (95 % interval)    Gap to py3gpp
=========  =====================  ====================  =====================  =========================
BG1 R=1/3  -0.422                 -0.644                0.222 (0.209, 0.236)   -1.387 (-1.407, -1.367)
BG1 R=2/3  3.874                  3.757                 0.117 (0.101, 0.135)   -0.738 (-0.759, -0.712)
BG2 R=1/5  -2.784                 -3.069                0.284 (0.261, 0.304)   -1.403 (-1.432, -1.376)
BG2 R=1/2  2.041                  1.908                 0.132 (0.112, 0.158)   -0.781 (-0.813, -0.739)
=========  =====================  ====================  =====================  =========================

A negative gap to py3gpp means that the model is better. BG2 at rate 1/5 lies
within 0.3 dB, but its interval does not, so ``make fer`` fails. The same code
run again with ``--codes "BG2 R=1/5" --errors 400 --max-frames 100000`` gave
0.295 dB (0.286, 0.304), with the model at -2.781 dB and sum-product at
-3.076 dB, so the upper end of the interval still lies 0.004 dB past the
limit. Before the correction and the order were built, the gaps were 0.239,
0.136, 0.318 and 0.147 dB, and the model crossed at 2.174 dB on BG2 rate 1/2.
Every gap is now smaller, and that crossing is 0.133 dB earlier. A BG2 table
tuned again with the correction on moved one entry (row 6 to +2) and was
worse on the evaluation seeds (study table below), so the tables stay.

HARQ buffer formats
~~~~~~~~~~~~~~~~~~~

After the gaps to the peers, ``make fer`` runs the HARQ case. Each frame is
sent three times, at redundancy versions 0, 2 and 3, with the A and E of the
codes BG1 R=2/3 and BG2 R=1/2 in every transmission and new noise at the same
Es/N0. After every transmission the buffer holds
``compress(sat8(expand(H) + S))`` in the format under test, and the model
decodes the 8-bit sum after the second and the third transmission with the
recommended settings. Redundancy version 3 wraps onto positions of version 0,
so the third transmission adds onto entries that were stored twice. Every
format sees the same frames and noise, so the loss against 8-bit buffers is
paired frame by frame, and the bootstrap gives its 95 % interval. A frame
counts as an error after transmission t when the decode after t
transmissions is wrong, whatever the earlier decodes gave. The run fails when
a loss or the upper end of its interval exceeds 0.1 dB at 5 bits or 0.3 dB at
4 bits. ``--harq-only`` runs this case alone, ``--no-harq`` leaves it out,
``--tune-levels`` ranks candidate tables on the tuning seeds, and
``--levels-5`` and ``--levels-4`` try other tables.

The candidate tables came from five families: power laws
``round(127 (i/(n-1))^p)`` for p from 1.25 to 2.5, piecewise-linear tables
with a fine step up to a knee, odd levels 1, 3, 5 and so on up to a knee with
a constant ratio above it, and least-squares and equal-mass fits to the
magnitude histogram of the combined values after two transmissions. Each
candidate was ranked by its frame errors in 4,000 tuning frames at four
points (both codes, after the second and the third transmission, 0.05 dB
below the 8-bit crossing), where 8-bit buffers gave 275 errors in all. The
best table of each format was then refined one level at a time, and for 5
bits only the levels above the odd run were moved.

======  ========================================  ============================================================  ======
Format  Candidate                                 Levels                                                        Errors
======  ========================================  ============================================================  ======
5 bits  odd levels to 21, refined (chosen)        0, 1, 3, ..., 21, 27, 30, 37, 127                             271
5 bits  odd levels to 21, top inner level 41      0, 1, 3, ..., 21, 27, 33, 41, 127                             277
5 bits  equal-mass fit                            0, 1, 3, 5, 7, 9, 11, 13, 16, 18, 20, 23, 26, 29, 34, 127     284
5 bits  least-squares fit                         0, 1, 2, 5, 9, 14, 21, 28, 36, 42, 48, 54, 61, 69, 111, 127   352
5 bits  power law, p = 2                          0, 1, 2, 5, 9, 14, 20, 28, 36, 46, 56, 68, 81, 95, 111, 127   382
4 bits  equal-mass fit, refined (chosen)          0, 3, 8, 11, 16, 19, 27, 127                                  359
4 bits  equal-mass fit                            0, 3, 7, 11, 16, 21, 27, 127                                  364
4 bits  least-squares fit                         0, 7, 14, 22, 30, 38, 48, 127                                 484
4 bits  power law, p = 2                          0, 3, 10, 23, 41, 65, 93, 127                                 1,080
======  ========================================  ============================================================  ======

Two effects shape the tables. At shift 1 the core maps the magnitudes 2c - 1
and 2c to the channel value c, so odd levels 2 apart keep every channel value
up to the last of them, and the 5-bit table loses nothing below 22. Large
magnitudes are rare near the crossings and the core saturates from 61 on, so
the top inner levels are small (37 and 27). A magnitude above 82 (5 bits) or
77 (4 bits) is stored as 127. The refinement steps lie within the noise of
4,000 frames (271 against 277 errors, and 359 against 364), so only the
evaluation seeds support the figures below.

``python3 dv/fer.py --harq-only --workers 3`` (the HARQ case of ``make fer``)
on the evaluation seeds took 2,330 processor seconds and gave these losses at
FER 1e-2, with at least 100 frame errors at each bracket point.

=========  ============  ==========  ===========================  ===========================
Code       Transmission  8 bits      5-bit loss (95 % interval)   4-bit loss (95 % interval)
                         (dB)        (dB)                         (dB)
=========  ============  ==========  ===========================  ===========================
BG1 R=2/3  2             -0.418      -0.002 (-0.012, 0.008)       0.036 (0.021, 0.047)
BG1 R=2/3  3             -2.112      0.014 (0.001, 0.024)         0.051 (0.039, 0.063)
BG2 R=1/2  2             -1.748      -0.007 (-0.019, 0.003)       0.008 (-0.005, 0.020)
BG2 R=1/2  3             -3.529      -0.003 (-0.013, 0.008)       0.031 (0.013, 0.045)
=========  ============  ==========  ===========================  ===========================

Check-node magnitude study
~~~~~~~~~~~~~~~~~~~~~~~~~~

The check-node changes below were compared on BG2 rate 1/5, the code that
misses, on the tuning seeds only. A screen counts frame errors at one point,
-2.65 dB (0.3 dB above the sum-product crossing in the previous layer order),
on 20,000 tuning frames, the same frames for every candidate, with the options
``--tune --codes "BG2 R=1/5" --tune-frames 20000 --tune-offset-db 0.42`` and
those in the table. The gap runs use ``--seeds tune --codes "BG2 R=1/5"
--no-py3gpp --errors 200`` and the options in the table. At this point FER
falls about 2.5 times per 0.1 dB, so a gap of 0.3 dB with its whole interval
needs roughly 130 errors in the screen. Every candidate keeps shift 1, job
offset 2 and the BG2 adjustment table unless the table says otherwise. Scale
codes are given per row class (core rows, extension rows of degree 4 or less,
the other rows), so (0,2,2) is a scale of 1 on the core rows and 7/8 on the
extension rows.

The rows above the last four were run before the correction and the order
were built. Unless a row says otherwise, they used the previous BG2 order 0, 1,
2, 3, 4, 10, 19, 7, 8, 9, 5, 11, 12, 25, 14, 15, 24, 17, 13, 6, 20, 21, 22, 23,
16, 18, 26, 27, ..., 41 and no correction. To repeat them, add
``--no-correction`` and ``--order`` with that order, which gives the
baseline's 234 screen errors again. The study's correction tables are no
longer in the script, and the rule that raised the min2 message too was
replaced, so the rows of these two rules cannot be repeated.

===================================================  ====================================  ===================  ===================================================
Variant                                              Options                               Screen errors        Gap (95 % interval), tuning seeds unless marked
===================================================  ====================================  ===================  ===================================================
Channel quantizer flooring with ``x >>> shift``      ``--floor``                                                0.362 (0.345, 0.381)
Channel quantizer rounding half away from zero       none                                  234                  0.333 (0.319, 0.349)
Other shifts and offsets                             ``--tune-shifts 0 1 2``               565 or more
                                                     ``--tune-offsets 0 1 2 3 4``
Scale per graph, 15/16, 7/8 or 3/4                   ``--tune-scales 3,3,3 2,2,2 1,1,1``   240 or more
                                                     with the shifts and offsets above
Scale per row class, all 64 codes, offset 2          ``--tune-scale --tune-offsets 2``     216 at best (0,2,2)  0.332 (0.318, 0.348) with ``--scale 0 2 2``
Scale per row class, all 64 codes, offset 1          ``--tune-scale --tune-offsets 1``     376 at best (1,1,1)
Min1 correction, best of 28 tables, study rule       table 1 0 0 0 -1 -1 -1 -1 -1 -1 -1    156                  0.301 (0.288, 0.315)
                                                     -1
Demapper scale 5, 6, 9, 10 or 12                     ``--tune-demappers``, shifts 0 and 1  264 or more
BG2 table tuned again for the rounding quantizer     ``--tune-table --graphs 2``           223
                                                     ``--tune-from-table``
Core rows last, study rule for the correction        the study's table and the new order                        0.293 (0.277, 0.308)
Min1 and min2 raised at equal minima, previous       ``--order`` with the previous order   217                  0.311 (0.298, 0.326)
order                                                in the previous script
Core rows last as built, no correction               ``--no-correction``                   67                   0.330 (0.315, 0.345)
Core rows last, min1 and min2 raised at equal        none, in the previous script          62                   0.317 (0.303, 0.333), evaluation seeds 0.298
minima                                                                                                          (0.277, 0.317) and 0.302 (0.294, 0.311) with
                                                                                                                ``--errors 400``
Core rows last with the min1 correction, as built    none                                                       evaluation seeds 0.284 (0.261, 0.304) and 0.295
                                                                                                                (0.286, 0.304) with ``--errors 400``
BG2 table tuned again with the correction, row 6     ``--tune-table --graphs 2``           138 of 12,000        evaluation seeds 0.305 (0.296, 0.315) with
at +2, not kept                                      ``--tune-from-table --tune-classes``  (144 before)         ``--errors 400``, and BG2 rate 1/2 0.144
                                                     ``rows --tune-frames 12000``                               (0.124, 0.171)
===================================================  ====================================  ===================  ===================================================

The rounding quantizer, which is in the core, gains 0.029 dB on this code and
0.013 dB on BG1 rate 1/3 (0.271 with ``--floor``, 0.258 without) on the tuning
seeds. On the evaluation seeds its gain on this code is only 0.006 dB (0.324 dB
with the flooring quantizer in an earlier ``make fer``). A scale, per graph or
per row class, gains nothing that the gap runs can see. At shift 1, 7/8 and
15/16 leave every magnitude below 8 (2 in LLR units) unchanged, and 3/4 needs a
smaller offset that costs more than the scale gains. The scale was therefore
left out of the core, and the model keeps it (``scale=``) only for this study.

The min1 correction was chosen from 28 tables indexed by min2 - min1 and added
to the offset of every message that carries min1, never when min2 is 31. The
best table raises the offset by one when min2 equals min1 and lowers it by one
when min2 - min1 is 4 to 11. Tables that follow ln(1 + exp(-(min2 - min1)))
over a job offset of 0 give 5,916 errors or more, and raised tables over a job
offset of 1 give 702 or more, because the message of the edge that holds min1,
which is min2 less the job offset, needs the full offset. The core is built
with the best table and the study's rule, with two differences. The corrected
offset is limited to 0..15, which never acts at the recommended settings, and
among equal magnitudes the edge that the core reads first in the layer holds
min1, where the study took the first in column order. The message that
carries min2 keeps the layer offset, also when min2 equals min1, so the result
depends on that choice and the model follows the read order of every layer,
which the schedule generator writes with the layer order.

A rule that raised the min2 message too at equal minima, so that the result
did not depend on which edge holds min1, was built first and rejected. It cost
most of the gain on this code. The screen gave 217 errors against the study
rule's 156, and the gap with the new order was 0.317 dB against 0.293 dB. At
-2.80 dB on the tuning seeds the built rule gives 233 screen errors, the
rejected rule 253 and no correction 275.

The core is also built with a BG2 layer order that places the core rows after
the extension rows, 6, 13, 4, 7, 8, 9, 10, 30, 12, 11, 14, 15, 16, 5, 31, 19,
20, ..., 29, 17, 18, 32, ..., 41, 0, 1, 2, 3. It fits in 229 cycles per
iteration by the schedule generator's pipeline model (the budget is 231) and
converges much faster in 8 iterations. Without the correction it moves the
model's crossing from -2.629 to -2.762 dB on the tuning seeds. Sum-product in
the same order gains as much (-2.962 to -3.091 dB), so the gap stays at 0.330
dB. The order 4 to 41 followed by 0 to 3 (236 cycles) gave 0.324 dB (0.309,
0.341) against sum-product in the same order and 0.204 dB (0.189, 0.220)
against sum-product in the previous order, with the earlier script's
``--peer-model-order``.

Layer skipping
~~~~~~~~~~~~~~

The gap run of ``make fer`` also runs a skipping case. For every code, the
model decodes the same frames and noise again at the recommended ``skip_thr``
of the code's base graph, with early termination on and the pool off, and its
crossing of FER 1e-2 is bracketed as the other curves are. The loss is the
crossing with skipping minus the crossing without it, and the bootstrap over
the shared frames gives its paired 95 % interval. The run fails when a loss or
the upper end of its interval exceeds 0.05 dB. It also fails when a code whose
gap to sum-product meets 0.3 dB with skipping off, upper end included, misses
it with skipping on. A graph whose recommended value is 0 decodes exactly as
with skipping off, and the run lists its codes as skipping off.
``--skip-only`` runs this case alone (sum-product, the model and the model
with skipping), ``--no-skip`` leaves it out, and ``--skip-thr`` tries another
value on both graphs. The vectorized decoder of the run takes ``skip_thr`` as
the model does, and the short FER test checks the two bit-exact, with the skip
counts, at ``skip_thr`` 1, 16 and 31 with early termination on and off.

The recommended ``skip_thr`` is 4 on both base graphs. The specification
gives the rule (section "Layer skipping").

Tuning
^^^^^^

``--tune-skip`` decodes every code on the tuning seeds, with skipping off and
at every candidate value on the same frames. It takes 10,000 frames
(``--tune-frames``) at each of two points 0.05 dB below and above the model's
crossing on the evaluation seeds, and the loss and its interval come from the
interpolation and bootstrap of the gap run. It then decodes a fifth as many
frames 1 dB above that crossing with early termination off and counts the
skipped edges of each code block as a share of the edges of its 8 iterations,
the measure of the core's budget point. The value of a graph is the one with
the most skipped edges, averaged over its two codes, whose loss and upper end
stay within 0.025 dB (``--skip-margin``) on both codes. A graph without such
a value gets 0. BG2 R=1/5 misses the 0.3 dB gap already with skipping off
(see the known issues), so only the loss applies to it.

``python3 dv/fer.py --tune-skip --tune-frames 10000 --workers 3`` screened 4,
6, 8, 10, 12, 14, 16, 20, 24 and 31 in 1,246 s of wall time on three workers.
At every value and on every code the frame errors were those of skipping off
on the same frames, except for one frame of BG2 R=1/2 at value 4 that
skipping decoded correctly, so every loss is 0.000 dB with an interval of at
most 0.002 dB. The table gives the errors of skipping off, which every value
repeated, and the skipped edges 1 dB above the crossing.

======================  =========  =========  =========  =========
Figure                  BG1 R=1/3  BG1 R=2/3  BG2 R=1/5  BG2 R=1/2
======================  =========  =========  =========  =========
Lower point (dB)        -0.47      3.82       -2.83      1.99
Errors at it            168        185        161        144
Upper point (dB)        -0.37      3.92       -2.73      2.09
Errors at it            37         46         75         62
Skipped edges, value 4  16.7 %     22.1 %     17.4 %     21.5 %
value 6                 16.5 %     21.9 %     17.1 %     21.3 %
value 8                 16.3 %     21.6 %     16.9 %     21.1 %
value 10                16.2 %     21.4 %     16.7 %     20.8 %
value 12                16.0 %     21.1 %     16.4 %     20.5 %
value 14                15.8 %     20.8 %     16.2 %     20.1 %
value 16                15.5 %     20.5 %     15.8 %     19.5 %
value 20                14.9 %     19.7 %     15.0 %     18.3 %
value 24                14.1 %     18.8 %     13.9 %     17.0 %
value 31                12.5 %     17.4 %     11.9 %     15.5 %
======================  =========  =========  =========  =========

Every value lost nothing, so the lowest one skips the most, on both graphs.
Values below 4 were not screened. Near the crossing, with early termination
on, skipping saves almost nothing. At value 4, 0.7 % to 1.5 % of the edges of
the iterations run were skipped at the two tuning points, and the edges
processed changed by -0.8 % (BG1 R=1/3), +1.9 % (BG1 R=2/3), +0.2 % (BG2
R=1/5) and +2.8 % (BG2 R=1/2) against skipping off. They can rise, because a
code block that skips a layer in an even iteration can stop only after the
next odd one.

Evaluation
^^^^^^^^^^

``python3 dv/fer.py --skip-only --workers 3 --peer-cache`` with a folder took
599 s of processor time on the evaluation seeds and passed. Skipping changed
no frame at the bracket points of any code, so both crossings and their
gaps to sum-product are equal.

=========  ========  ==============  ====================  =====================  =====================
Code       skip_thr  Crossing (dB)   Loss (95 % interval)  Gap, skipping off      Gap, skipping on
=========  ========  ==============  ====================  =====================  =====================
BG1 R=1/3  4         -0.422          0.000 (0.000, 0.000)  0.222 (0.209, 0.236)   0.222 (0.209, 0.236)
BG1 R=2/3  4         3.874           0.000 (0.000, 0.000)  0.117 (0.101, 0.135)   0.117 (0.101, 0.135)
BG2 R=1/5  4         -2.784          0.000 (0.000, 0.000)  0.284 (0.261, 0.304)   0.284 (0.261, 0.304)
BG2 R=1/2  4         2.041           0.000 (0.000, 0.000)  0.132 (0.112, 0.158)   0.132 (0.112, 0.158)
=========  ========  ==============  ====================  =====================  =====================

Every bracket point of the skipping curves had at least 101 frame errors.

Core budget point
^^^^^^^^^^^^^^^^^

``--skip-budget`` measures the model's skipped edges at the core's budget
point. The rate-1/3 code at Zc 384 is BG1 with A = 8,424 (CRC24A, so
K' = K = 8,448 and no filler) and E = Ncb = N = 25,344 on QPSK. The rate-1/5
code is BG2 with A = 3,824 (CRC16, so K' = K = 3,840) and E = Ncb = N =
19,200. Each uses the shift, job offset and adjustment table of the Zc 64
code of the same graph and rate. The run first brackets the model's crossing
of FER 1e-2 without skipping, with early termination off, at least 50 frame
errors per point and 0.05 dB steps on the evaluation seeds. It then decodes
600 other frames 1 dB above the crossing (the same 1 dB in Eb/N0 as in Es/N0)
with skipping off and at value 4, with early termination off and on, on the
same frames. Cycles are not modelled, so the table gives edges and
iterations. Shares are of the edges of the iterations that a code block
runs, and ET stands for early termination.

``python3 dv/fer.py --skip-budget --workers 3 --step 0.05`` gave these
figures in 310 s of wall time on three workers. No frame was in error at
either point.

=====================================================  ==================  ==================
Figure                                                 BG1 R=1/3 Zc 384    BG2 R=1/5 Zc 384
=====================================================  ==================  ==================
Crossing of FER 1e-2, skipping off (dB)                -0.578              -3.094
Budget point (dB)                                      0.42                -2.09
ET off, skipped edges per code block, mean             12.19 %             12.18 %
ET off, skipped edges per code block, least            9.45 %              4.12 %
ET off, skipped edges per code block, most             13.77 %             14.53 %
ET off, share of iteration 4 skipped                   0.0 %               0.0 %
ET off, share of iteration 6 skipped                   0.7 %               1.1 %
ET off, share of iteration 8 skipped                   96.8 %              96.3 %
ET on, mean iterations, skipping off                   6.172               6.208
ET on, mean iterations, skipping on                    6.562               6.407
ET on, edges processed per code block, skipping off    1,950.2             1,223.0
ET on, edges processed per code block, skipping on     2,049.4 (+5.09 %)   1,259.5 (+2.98 %)
ET on, skipped edges per code block, mean              0.96 %              0.19 %
=====================================================  ==================  ==================

With early termination off the model skips 12.2 % of the edges of both
codes, well short of the 20 % fewer cycles that the core's budget asks for
and of the 37.5 % that iterations 4, 6 and 8 allow. The lowest value does not
change that: ``--skip-budget --skip-thr 1`` gave 12.50 % (BG1) and 12.63 %
(BG2) on the same frames. A layer is skipped only
after two settled processings, and at this point the layers of most code
blocks first settle in iteration 5 or later, so iteration 8 is skipped
almost whole while iterations 4 and 6 are processed. With early termination
on, the same code blocks stop after 6.2 iterations on average, and skipping
costs edges, because a code block that skips a layer in iteration 6 stops
after iteration 7 at the earliest.

Formal proofs
-------------

SymbiYosys proves the column scoreboard and the reassembly order at small
sizes. ``make formal`` runs every proof in ``formal/`` side by side, one core
each, and fails unless every one passes. Each proof reads the RTL unchanged
into a harness module that drives the free inputs, watches one stream tag and
column (or one order entry) chosen freely after reset, and keeps its own count
of the reads still waiting for their write. Each property also runs as SVA in
simulation, in the bound checkers ``nrv_dec_scoreboard_sva``,
``nrv_dec_core_sva``, ``nrv_dec_stream_props_sva`` and
``nrv_reassembly_sva``.

The scoreboard proofs take the whole scheduler with both halves and replace
the generated schedule with the two-layer tables of
``formal/nrv_sched_rom_small.v``: 13 edges per iteration for BG1 (layers of 3
and 10 edges) and 5 for BG2 (2 and 3 edges). The datapath is cut away, and its
parity and sign-change results, the block parameters, the abort and slot-free
inputs and the pool answers are free inputs. A small model of each half's
input buffer stands in for the load side, so a code block is offered to a
half only after its load, and a pool grant only follows a request.

``scoreboard`` also takes layer skipping as a free choice. It adds two
layers of 2 edges to the BG1 table (17 edges), cuts each half's skip
decision and its part of the prefetch's left-out test from their rule, and
assumes only that a half skips a layer it reads, so the
third layer of BG1 can be left out of any stream iteration whose first read
has issued. ``scoreboard_stream`` and ``scoreboard_cover`` run with
``skip_thr`` 0 and cut the skip decision, the hold and the left-out test,
assumed off, so the skipping logic leaves their model (see the known
issues).

======================  ==================  ==============================================  ===========
Proof                   Method              Properties                                      Time
======================  ==================  ==============================================  ===========
``scoreboard_issue``    k-induction, depth  the read side: a mark is set exactly while a    under 1 min
                        20                  read waits for its write, no column is read
                                            twice before its write, the halves of a
                                            stream iteration stay fixed, and joins happen
                                            only at its first read
``scoreboard``          bounded, 46 cycles  no read passes a pending mark of its own        13 min
                                            stream unless it takes the write formed in
                                            that cycle, every write answers a read, a mark
                                            is cleared by its own write within 24 cycles,
                                            a new stream starts on a tag with no marks,
                                            each half forwards only its own code block's
                                            enabled write, and an iteration is decided
                                            only after its last read
``scoreboard_stream``   bounded, 40 cycles  every read of a half belongs to the code block  5 min
                                            that last joined its slot, in the stream's
                                            tag, graph and Zc, joins come in load order
                                            from a held input buffer, a new stream starts
                                            only when the old one's code blocks are done
                                            with their reads, a mask lasts the whole
                                            iteration except after an abort, and a masked
                                            half enables no posterior, sign, minimum or
                                            hard-decision write
``scoreboard_cover``    cover, 46 cycles    reachability of a stall, both forwarding        7 min
                                            paths, a stall on the other half's mark, a
                                            layer drained with writes off, a restart at
                                            layer 0, a stream change after a waiting code
                                            block, a join in stream iteration 2, a first
                                            write held for a decision, and a new stream's
                                            read passing an old mark
``reassembly``          bounded, 20 cycles  record order, marker count and progress         1 min
``reassembly_retire``   PDR, unbounded      every order entry retires exactly one code      under 1 min
                                            block from the core it names, and no record
                                            overtakes its job's marker
``reassembly_order``    k-induction, depth  every code block comes from the half its        under 1 min
                        4                   record names, and code blocks retire strictly
                                            in record order, each exactly once, assuming
                                            what ``reassembly_retire`` proves
======================  ==================  ==============================================  ===========

Times are processor time on one core. The read-issue proof cuts the write
pipeline away and assumes that a write is formed only for a read that still
waits for it. The bounded ``scoreboard`` proof checks that assumption on the
real write pipeline. Its 46 cycles hold a stream change with a code block
waiting and a join in stream iteration 2, as the cover proof shows, which is
where the stream tags and the per-half selects matter. The write side is
therefore proved only to that depth, and the stream properties to 40 cycles.
A k-induction run of the whole scheduler, with invariants over the layer
records, the Q-buffer slots and the write pipeline, was tried on the
one-stream scheduler of release 1.0 and did not finish within the time that
CI allows.

Test plan
---------

The queue, register and statistics behaviour of both tops is tested through
their ports at 64 lanes, because none of it depends on the lane count.
Expected records, outputs and counters come from the reference model, whose
``queues.py`` gives the pick order and the counters. Each row is one cocotb
test.

====================================================  ==============================================================
Test                                                  What it checks
====================================================  ==============================================================
``top_queue_tests.PickOrder``                         eight rings at four priorities under memory stalls, descriptor
                                                      fetch order equal to the model's pick order, records in order
                                                      per ring
``top_queue_tests.HeadWriteRace``                     HEAD writes of a second ring, and of the same ring, aimed at
                                                      each cycle from five before to two after a pick: every
                                                      descriptor taken once and in order, and a higher-priority ring
                                                      written three or more cycles before a pick wins it
``top_queue_tests.FlushRing``                         flush of a stopped ring, flush with the write that stops a
                                                      running ring, flush ignored with enable
``top_queue_tests.FlushCancel``                       an enable and an abort written while a flush waits at the
                                                      record limit, descriptors not reached run after enable, an
                                                      enable that cancels a flush pending behind running jobs, and a
                                                      later stop that flushes nothing
``top_queue_tests.ErrorRingFlush``                    flush of a ring in the error state holding eight records after
                                                      a completion-write error: no progress, a second ring keeps
                                                      running, and enable cancels the flush and writes the held
                                                      records
``top_queue_tests.FlushPostRace``                     descriptors posted right behind a flush stay posted and run
                                                      after enable
``top_queue_tests.InterruptMasking``                  IRQ_ENABLE masking of completion and error bits
``top_queue_tests.InterruptClearRace``                a W1C of an unconsumed record's bit, and a W1C swept over 12
                                                      cycles around the set of a record's bit: kept when accepted in
                                                      the cycle of the set or before, cleared when later, irq raised
                                                      by every record
``top_queue_tests.CompletionRingFull``                a completion ring left full holds its ring, which resumes when
                                                      the records are consumed, at most eight jobs taken per ring
``top_queue_abort_tests.AbortPhases``                 abort with a job in descriptor fetch, soft-bit read, rate
                                                      recovery, on one and both cores, waiting, in output write and
                                                      in record write, while a second ring keeps decoding
``top_queue_abort_tests.AbortHarqResponsesHeld``      abort with a job's HARQ write responses held 5,000 cycles: it
                                                      and the job behind it complete aborted, its record addressed
                                                      after the last held B response, and a new-data job and a
                                                      retransmission on the same buffer equal to the model
``top_wide_abort_tests.AbortFourBlockSweep``         at 384 lanes, an abort swept over the soft-bit read and rate
                                                      recovery of a four-code-block HARQ job: the job runs a prefix
                                                      of its code blocks, whole, and no later block is fetched or
                                                      written back (``AbortTwoBlockPairSweep`` with two jobs of two
                                                      code blocks, ``inline_abort_held`` at the inline top)
``top_queue_abort_tests.StatisticsCounters``          every statistics counter after good, weak, parameter-error,
                                                      DMA-error, aborted, flushed and encode jobs
``top_queue_wrap_tests.IndexWrap``                    HEAD, TAIL and CPL_HEAD wrap through 0xFFFF after two flushes
                                                      of 32,760 descriptors, then decode jobs run across the wrap
``inline_queue_tests.command_fifo_full_and_empty``    CMD_STATUS full and empty, a push dropped on a full FIFO with
                                                      its interrupt
``inline_queue_tests.statistics_after_errors``        every statistics counter after parameter, length, sequence and
                                                      HARQ errors and blocks that do not converge
``inline_queue_tests.command_flush``                  CMD_CTRL flush of the commands whose TB has not started
``inline_queue_tests.command_abort``                  CMD_CTRL abort with a TB half received
``inline_queue_tests.abort_with_tlast_stalled``       CMD_CTRL abort while a finished command's TLAST beat is
                                                      presented with TREADY low: that command keeps status ok and the
                                                      two behind it are aborted
``inline_queue_tests.abort_with_first_beat_stalled``  CMD_CTRL abort while a command's first output beat, without
                                                      TLAST, is presented with TREADY low: all A/8 bytes sent with
                                                      status aborted
``inline_queue_tests.flush_around_pop``               CMD_CTRL flush swept across the end of one TB and the start of
                                                      the next: the next command is flushed when written three or
                                                      more cycles before its first beat is presented and runs when
                                                      written three or more after that beat is taken, and a command
                                                      pushed after the flush always runs
``inline_queue_tests.abort_around_pop``               CMD_CTRL abort swept across the same cycles: the three
                                                      commands pushed before it are aborted and the one pushed after
                                                      it runs
``inline_queue_tests.abort_after_flush``              CMD_CTRL abort written after a flush while the flushed
                                                      commands wait behind a long decode: every one ends aborted,
                                                      and the next command runs
``top_cover_tests.CompletionSlotHeld``                a descriptor posted while both slots of a two-entry completion
                                                      ring hold unread records is not fetched until CPL_TAIL moves,
                                                      and the unread record stays intact
``top_cover_tests.AbortTiming``                       abort at every cycle from the descriptor fetch to the soft-bit
                                                      read, then every 32 cycles to the record, and every 28 or 40
                                                      cycles behind one or three long rate recoveries on another
                                                      ring, every job completing aborted or equal to the model
``top_cover_tests.ClientLatency``                     the responses of one DMA client at a time held for 2,500
                                                      cycles (records of 24 flushed descriptors, HARQ write-backs,
                                                      decoded TBs, coded bits, soft-bit reads, HARQ fetches, TB
                                                      reads, fetches on all eight rings), then those of all clients
                                                      until 16 reads and 16 writes are in flight, with CPL_HEAD held
                                                      until the B response and never more than 16 bursts each way
``top_wide_tests.Throughput``                         18 back-to-back BG1 Zc 384 jobs with HARQ fetch and write-back
                                                      on both cores at 384 lanes, at least 8.0 decoded bits a cycle
                                                      over the last 16, with the busy fraction of each unit and the
                                                      unit that limits the rate
``top_wide_tests.ThroughputDdr``                      the same with reads taking 100 to 200 cycles and ready 80 %,
                                                      at least 4.0 decoded bits a cycle
``top_wide_tests.SingleBlockStream``                  12 such jobs with early termination on, so that code blocks
                                                      leave the halves after different iterations, rate reported
                                                      without a target
``top_halves_tests.PairedSingleBlocks``               16 single-block jobs at Zc 64 on two rings with random
                                                      iteration limits, shift, offset, K' and HARQ use, so that
                                                      code blocks of different jobs decode side by side
``top_halves_tests.MixedStreams``                     single-block jobs of both graphs and eight lifting sizes in
                                                      runs of one to three, so that the cores change stream
``top_halves_tests.HarqFetchErrorPaired``             a SLVERR and a DECERR on HARQ fetches among jobs that keep
                                                      every half busy, the job behind each on its ring completing ok
``top_halves_tests.AbortBesidePartner``               abort of a ring while each core decodes one of its code
                                                      blocks beside one of another ring, which completes as without
                                                      the abort, then a job on the aborted ring after enable
``top_wide_halves_tests.MultiBlockBothCores``         TBs of four and five code blocks on two rings at 384 lanes,
                                                      side by side in both halves of both cores, across a change of
                                                      graph and with the pool on one TB
``top_wide_halves_tests.AbortMultiBlockBesideRing``   abort of a ring while its TB of four code blocks decodes on
                                                      both halves of both cores, a job of the other ring beside it
                                                      completing equal to the model, then a TB on the aborted ring
``inline_halves.*``                                   the single-block, mixed-stream, HARQ-error and abort cases in
                                                      the inline build
``inline_halves_wide.*``                              the multi-block and abort cases in the inline build at 384
                                                      lanes (``make test-long``)
``top_wide_tests.ClientWrites``                       the write responses of the HARQ write-back, decoded-TB and
                                                      coded-bit clients held in turn at 384 lanes, 16 bursts in
                                                      flight for each
``top_wide_tests.FailedMultiBlockHarq``               a six-block TB with a DECERR on the HARQ fetch of block 1 and
                                                      a two-block TB with a SLVERR on its decoded-TB write: bursts
                                                      in ascending order, code blocks fetched and written back in
                                                      order, the blocks that ran a prefix of the TB, their buffers
                                                      equal to the model or unchanged, no byte written past a
                                                      buffer, and the record after the last B response
``top_offset_tests.TablesWhileIdle``                  tables written while idle, read back with unused bits zero,
                                                      then jobs of both graphs equal to the model with them
``top_offset_tests.TableWriteWhileDecoding``          a table write while blocks decode on both cores gets SLVERR and
                                                      changes neither the table nor any result
``top_offset_tests.TableRaceWithHead``                table writes right after a HEAD write and a CTRL enable, and
                                                      before them, against the rule of the specification
``top_offset_tests.DecStatusThroughJobLife``          DEC_STATUS sampled through a job's life
``top_offset_tests.TableAfterAbort``                  table writes refused until an aborted job has left the path
``top_offset_tests.TableRingTypeChange``              a ring retyped while it holds decode jobs keeps the path held
``inline_offset.*``                                   the same rules in the inline build, with the race against a
                                                      CMD_PUSH
``top_offset_tests.DecCtrlFields``                    DEC_CTRL reset value, fields, strobes, and jobs equal to the
                                                      model under each value
``top_offset_tests.DecCtrlWhileDecoding``             a DEC_CTRL write while blocks decode gets SLVERR and changes
                                                      neither the register nor any result
``top_offset_tests.DecCtrlRaceWithHead``              DEC_CTRL writes right after and before a HEAD write and a CTRL
                                                      enable, against the rule of the specification
``top_corr_tests.CorrectionSettings``                 jobs of both graphs with HARQ under DEC_CTRL 0x3, 0x0, 0x1 and
                                                      0x2, each setting with jobs whose result depends on it in each
                                                      graph, and a write to a stopped ring's queue before enable
``top_corr_tests.CorrectionWriteRefused``             DEC_CTRL writes refused with a ring running, a job queued,
                                                      both cores busy and a stopped ring with jobs in flight
``inline_corr.*`` and ``inline_offset.dec_ctrl_*``    the same in the inline build, with the race against a
                                                      CMD_PUSH and DEC_CTRL back at 0x3 after a reset
``inline_queue_tests.flush_behind_tb``                CMD_CTRL flush swept across the take of a TB presented right
                                                      behind a whole TB and behind one that ended early
``inline_queue_tests.flush_busy_dispatcher``          CMD_CTRL flush while both cores decode and a TB waits presented
``inline_queue_tests.flush_output_stalled``           CMD_CTRL flush with the output stalled and ten commands taken
``inline_harq_wait.responses_held``                   six back-to-back HARQ commands with every memory response held
                                                      2,500 to 4,000 cycles and one write-back failing: each TLAST
                                                      beat after the last B response of its command, its buffers
                                                      equal to the model when it is presented, and at 384 lanes
                                                      (``make test-long``) the same with TBs of two and three code
                                                      blocks
``inline_*`` with HARQ                                every HARQ buffer of a command equal to the model's stored
                                                      buffer when its TLAST beat is first presented, and every write
                                                      burst of the command answered by then
``inline_harq_order.write_responses_held``            the B responses of one write-back held 5,000 cycles: TLAST
                                                      after the last of them with the buffer right, and a
                                                      retransmission pushed behind it fetching the new buffer
``inline_harq_order.write_error_responses_held``      SLVERR, then DECERR, on one write-back burst with every
                                                      response held 3,000 cycles: TLAST after the last B with a DMA
                                                      write error in phase 4 and that response, and the next HARQ
                                                      and plain commands equal to the model
``inline_harq_order.abort_with_responses_held``       CMD_CTRL abort with a command's write responses held: it and
                                                      the command behind it end aborted, the first after its last B
                                                      response, and a command pushed after the abort runs
``harq_expand_tests.*``, ``harq_compress_tests.*``    each unit alone against the model in every format: the last
                                                      5-bit entry at all 512 bit positions of its beat, Ncb of 100,
                                                      132, 9,421 and 25,344, one group a cycle at full rate, random
                                                      backpressure, back-to-back transfers of mixed formats, every
                                                      value from -127 to 127, read errors on the first, a middle and
                                                      the last beat (expander), and a reset with a partly filled
                                                      gearbox followed by a transfer in the first cycle after it
``test_rx_front`` compressed cases                    rate recovery, combining, expander and compressor together:
                                                      four transmissions, mixed formats, Zc 2 and limited Ncb,
                                                      fetch errors by beat, aborts and resets during compressed
                                                      transfers, planted entries, and 820 cycles per BG1 Zc 384 code
                                                      block in every format
``top_harq_fmt_tests.FourTransmissions``              one HARQ process per format over rv 0, 2, 3 and 1 on three
                                                      rings, a limited Ncb whose last entry ends inside a byte, every
                                                      buffer bit-exact after every job with zero padding bits and
                                                      its tail up to the stride untouched
``top_harq_fmt_tests.MixedFormats``                   formats mixed across three rings that run at once, new-data
                                                      jobs and jobs without HARQ with every harq_fmt value
``top_harq_fmt_tests.ReservedFormat``                 harq_fmt 3 with harq_en a parameter error with memory
                                                      unchanged, and ignored without harq_en
``top_harq_fmt_tests.FetchErrorBeats``                a fetch error on the first, a middle and the last beat at 5 and
                                                      4 bits, the next job on the ring and a restart of the process
                                                      equal to the model
``top_harq_fmt_tests.AbortDuringTransfer``            abort during a compressed fetch and during a compressed
                                                      write-back, then another ring's job on another process
``top_harq_fmt_tests.PlantedEntries``                 sign-set index 0 entries and 8-bit -128 entries in fetched
                                                      buffers
``top_harq_fmt_tests.ResetMidTransfer``               reset during a compressed fetch and write-back, and accesses in
                                                      the first cycle after it
``top_wide_harq_fmt_tests.*``                         the same process over four transmissions with multi-block TBs
                                                      and fetch errors by beat at Zc 384
``top_wide_tests.Throughput*`` per format             the throughput cases with 8-, 5- and 4-bit buffers, each
                                                      asserting its target and reporting the limiting unit
``inline_harq_fmt.*``                                 four transmissions, mixed formats, format 3, fetch errors by
                                                      beat, aborts in transfer, planted entries and reset in
                                                      transfer in the inline build, and the first two with two- and
                                                      three-block TBs at 384 lanes (``make test-long``)
====================================================  ==============================================================
