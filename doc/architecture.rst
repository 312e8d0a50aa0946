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
Register file and queues  ``nrv_regfile``, ``nrv_job_queue``           AXI4-Lite registers, eight rings, completion
                                                                      rings, abort, flush, interrupt, statistics
DMA engine                ``nrv_dma``                                 512-bit AXI4 manager, byte streams for clients
Parameters and CRC        ``nrv_tb_params``, ``nrv_crc``,              code-block parameters, TB and code-block CRCs,
                          ``nrv_seg_tx``, ``nrv_seg_rx``               segmentation in both directions
Encoder                   ``nrv_ldpc_encoder``                        quasi-cyclic encoding, one circulant per cycle
Rate matcher              ``nrv_rate_match``                          bit selection and interleaving
Encode controller         ``nrv_enc_path``                            sequences encode jobs and writes their records
Rate recovery             ``nrv_rate_recover``                        de-interleave and de-select into the soft buffer
HARQ combiner             ``nrv_harq_combine``                        HARQ fetch, add, write-back, stream into a core
Cyclic shift network      ``nrv_cyclic_shift``                        rotation modulo Zc inside ``NRV_LANES`` lanes
Decoder core              ``nrv_dec_core``, ``nrv_dec_input``,         layered offset min-sum decoding
                          ``nrv_dec_output`` and the engine modules
Layer scheduler           ``nrv_layer_sched``, ``nrv_iter_pool``       layer and column orders, scoreboard, pool
Dispatcher, reassembly    ``nrv_dispatch``, ``nrv_reassembly``         decode job control, code-block order, completion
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

``nrv_dec_core #(LANES)`` decodes one code block at a time and holds up to two
decoded blocks for reassembly.

==================  =====  ==============  ====================================================
Port                Dir    Width           Meaning
==================  =====  ==============  ====================================================
s_load_valid        in     1               load beat
s_load_ready        out    1               input buffer free and accepting
s_load_params       in     NRV_CBP_W       code-block parameters, stable for the whole load
s_load_llr          in     512             64 combined LLRs, 8-bit, -127 to 127
s_load_filler       in     64              bit ``i`` set when LLR ``i`` is a filler position
s_load_last         in     1               last beat of the code block
load_free           out    1               the input buffer can take a new code block
abort_valid         in     1               abort every code block of ``abort_ring``
abort_ring          in     3
pool_req_valid      out    1               a code block reached its maximum iterations
pool_req_ready      in     1               unconverged with the pool enabled
pool_req_tag        out    16
pool_req_iters      out    5               iterations done so far
pool_grant_valid    in     1               answer to the request
pool_grant          in     1               one: run one more iteration; zero: stop
done_valid          out    1               one-cycle pulse when a code block ends decoding
done_tag            out    16
done_iters          out    5
done_converged      out    1
m_hd_valid          out    1               hard-decision beat
m_hd_ready          in     1
m_hd_data           out    64              64 hard decisions in bit-stream order
m_hd_last           out    1               last beat of the code block
m_hd_result         out    NRV_CBR_W       iterations, converged, aborted and tag
==================  =====  ==============  ====================================================

Load beats carry the codeword in position order, 64 positions a beat starting
with position 0, including the 2Zc punctured positions, up to position
``68*Zc-1`` (BG1) or ``52*Zc-1`` (BG2). Lanes beyond the last position in the
final beat are ignored. The hard-decision stream carries the first K' bits of
the decoded code block (``NRV_CBP_KPRIME``), ``ceil(K'/64)`` beats. A code
block that was aborted returns one beat with ``m_hd_last`` and the aborted flag
set. ``m_hd_result`` is valid on every beat. A request on the pool port is
answered by exactly one grant, and while no pool is connected the grant is
zero.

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
rd_err            out    1             set on the last beat if any burst returned an error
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
wr_resp_err       out    1             a burst returned SLVERR or DECERR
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
================  =========  ===================================================

The command travels with the code block from rate recovery into the combiner.
The combiner returns one status per command, in command order, after the
write-back of that code block has its response (``m_status_valid``,
``m_status_ready``, ``m_status_tag``, ``m_status_err``, ``m_status_phase``),
and streams the code block towards the dispatcher in the decoder-core load
format, with ``m_load_params`` carrying ``s_cmd_cbp``. A dropped command
returns its status and no load beats.

Reassembly and receive segmentation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The dispatcher writes one order entry per dispatched code block (its core) and
one job marker per job, in dispatch order, into a FIFO that
``nrv_reassembly`` reads. ``nrv_reassembly`` drives ``nrv_seg_rx``, the
decoded-TB write client of the DMA engine and the decode completion port.

Decoding algorithm
------------------

The decoder is layered offset min-sum in the fixed-point formats below. The
result of a code block depends only on its LLRs, its parameters and the layer
order of its base graph, never on timing, because the column scoreboard makes
the overlapped pipeline equal to processing the layers one after the other.

1. Each combined LLR ``x`` (-127 to 127) becomes a channel LLR
   ``L = sat31(x >>> shift)``, an arithmetic right shift followed by saturation
   to -31..31. Filler positions load as +31 whatever the shift. Punctured
   positions and positions at or above Ncb arrive as zero.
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
   ``R_old`` for the next iteration.
6. The hard decision of a posterior is one when it is negative.
7. During an iteration every layer forms, per lane below Zc, the XOR of the
   hard decisions of the posteriors it reads, and every write compares the sign
   of the new posterior with the sign read. The code block has converged after
   the iteration when every layer's XOR is zero and no sign changed.
8. With early termination on, decoding stops after the first converged
   iteration. With it off, the code block runs exactly its maximum number of
   iterations and reports the flag of the last one.
9. The output is the hard decision of the first K' positions.

Ties between equal magnitudes need no rule, because equal min1 and min2 give
every edge the same magnitude.
