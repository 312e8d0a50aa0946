Known issues
============

Each entry names a test that fails, a target that is missed, a check that is
weaker than asked, or a feature that is not built yet, with its reason. Work
may land with these open, but a release has all its features and no known
data corruption or hang.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Issue
     - Reason
   * - Frame error rate against sum-product
     - ``make fer`` puts the fixed-point model 0.284 dB (95 % interval 0.261
       to 0.304) behind a floating-point layered sum-product decoder at FER
       1e-2 on BG2 rate 1/5 with the recommended shift, offset and adjustment
       table, and 0.295 dB (0.286 to 0.304) when that code is run again with
       400 frame errors. The upper end of the interval lies 0.004 dB past the
       0.3 dB target, so ``make fer`` fails. The other three codes meet it,
       BG1 rate 1/3 at 0.222 dB (0.209 to 0.236). The min1 correction and the
       BG2 layer order with the core rows last brought this code from 0.318 dB
       (0.296 to 0.341). Raising the min2 message as well on equal minima was
       built first and measured 0.302 dB (0.294 to 0.311) with 400 errors, so
       the core keeps the study's rule. The figures and the study are in the
       microarchitecture, section "Frame error rate". This is the best figure
       after two attempts at the check node (a scale, then the correction
       with the layer order).
   * - Layer-skipping hold never acts
     - The issue stage's hold of a layer's first edge until the row's
       previous processing has updated its settled history cannot act with
       the present layer orders (microarchitecture, section "Layer
       skipping"), so the hold itself is never exercised. The checker
       ``nrv_dec_skip_sva`` asserts in every simulation that it stays idle
       (``a_skip_hold_idle``), in place of the cover point that no test
       could reach. The smallest margin seen was 41 cycles, on BG2 with
       every middle layer left out. The prefetch's test of the same counts
       before it leaves a layer out was never seen to find one set either,
       but that was measured on the core cases, not proved.
   * - Layer skipping in the formal proofs
     - Only ``scoreboard`` takes layer skipping as a free choice (a
       four-layer BG1 table whose third layer can be left out, and any half
       may skip any layer it reads). ``scoreboard_stream`` and
       ``scoreboard_cover`` run with ``skip_thr`` 0 and cut the skip
       decision, the hold and the left-out test, which are assumed off as
       ``skip_thr`` 0 makes them, and ``scoreboard_issue`` has no code block
       past iteration 3, so none of the three sees a skipped layer. With the
       skipping logic in the model, the stream proof took more than 900
       processor seconds to step 38 against 359 before skipping, and the
       cover with the free choice 1,051 s (it reached a skip beside the
       partner at step 13 and a left-out layer at step 14), too much for the
       CI time budget.
   * - Layer-skipping cycle budget
     - The architecture budgets at least 20 % fewer core cycles per code
       block with skipping on, for BG1 rate 1/3 at Zc 384, early termination
       off and 8 iterations, 1 dB above the model's FER 1e-2 point. The core
       case ``skip_budget_bg1`` (``test_dec_core_skip_budget_lanes384``,
       expected to fail and marked so) measured 1,344.0 cycles per code block
       back to back with skipping off and 1,342.5 at ``skip_thr`` 4, 0.11 %
       fewer, while the model skipped 12.36 % of the edges of the same
       frames. Counting the last code block, which runs alone, the saving is
       5.08 %. A layer is left out only when both halves skip it, and nearly
       all skipping at this point falls in a code block's iteration 8
       (96.8 % of it skipped, against 0.7 % of iteration 6). The second half's
       first code block finishes its load 396 cycles after the first, later
       than one 336-cycle stream iteration, so the halves run two iterations
       apart, and a code block's iteration 8 always runs beside its
       partner's iteration 6. The join rule keeps only the parity of the
       iterations in step. BG2 rate 1/5 saved 0 % (``skip_cycles_bg2``,
       model 11.50 %). This is the best figure after two attempts: the
       threshold screen of the frame-error-rate study, whose lowest value
       skips 12.50 % of the edges in the model, and the cores with the join
       rule. Keeping the halves in the same iteration would need a new
       stream to wait for the partner's load (design review, row 56), which
       is not built.
   * - Decoder core timing, full size
     - ``make synth`` gives the 384-lane lane half ``nrv_dec_half``
       +693.5 ps and the core glue of two halves +547.7 ps of setup slack at
       the slow corner before placement, with no slew or capacitance
       violation, and every other run of both tops positive slack. The
       full-size core is never placed, so these figures hold no wire delay. The original
       registers that share a next state with their per-group copies (for
       example the write-back and Q-buffer read controls) are merged by
       synthesis into one kept copy, which then carries their logic loads as
       well as its macros.
   * - Layout runs not made
     - ``make pnr`` fails, because 11 of its 27 unit runs were not made for
       this version: ``nrv_harq_combine``,
       ``nrv_ldpc_encoder``, ``nrv_rate_match``, ``nrv_dma_rd_chan``,
       ``nrv_dma_wr_chan``, ``nrv_job_queue``, ``nrv_regfile``,
       ``nrv_regfile_inline``, ``nrv_rate_recover_update``,
       ``nrv_rate_recover_drain``, ``nrv_rate_recover_gather``. The gather
       cannot be laid out as it is (next entry), and the others were not made
       for lack of time on the machine. Each of the 16 runs that were made
       routed every net with no DRC violation and meets setup and hold at both
       corners, and the core assembled from its four routed units passes the
       summary. Every run was made on the present RTL of its unit. The runs
       made before every run was allowed more hold buffers than the flow's 20 %
       of the instances had stayed under that limit, so the allowance does not
       change them.
   * - Rate-recovery gather too large to lay out
     - ``nrv_rate_recover_gather`` (input realignment and the eight
       de-interleaving row registers with their pending registers) has
       72,359 cells after synthesis, past what the detailed router takes in
       24 GB (about 0.4 GB per thousand cells). It must be split again, by
       rows, before ``make pnr`` can lay it out. Its run was not made.
   * - Abort at the rate-recovery take
     - No test aims an abort of a ring at exactly the cycle in which rate
       recovery takes the next code block from its setup stage, an event that
       since the split into four modules acts on all four in one cycle, or
       takes a command from the dispatcher. The split added and removed no
       register, and the rx_front unit tests and the 64-lane top tests pass
       on it, but that cycle is not shown. The abort sweeps of
       ``top_wide_abort_tests`` step 100 cycles at a time, and the checker
       ``a_cmd_drop_taken`` checks a take from the dispatcher only in the runs
       where an abort happens to meet one. Found by the design reviews of
       the split and of the abort flag (rows 62 and 64).
   * - Levels above the units not laid out
     - ``make pnr`` lays out the units only. The encode path's own job
       hand-off and client control in ``nrv_enc_path`` (about 5,400 cells
       at 16 lanes), the glue of ``nrv_rx_front`` (about 500) and of
       ``nrv_dec_path`` (about 600), the shells and the tops are timed in
       ``make synth`` with their units' timing models and never placed. Of
       them only the decoder core's glue is timed with routed units.
   * - Unit port budgets
     - Each unit is timed with 30 % of the period for its input and its
       output delay, so a path that leaves one unit and enters another may
       use up to 70 % of the period on each side. The core assembled from
       the routed units has +352.6 ps of setup slack at the slow corner and
       +665.0 ps at the fast one, so no such path is long. ``make synth``
       times every unit boundary end to end in the level above it.
   * - Hold buffers in the layouts
     - After clock-tree synthesis the 16-lane datapath needs 2,880 hold
       buffers with its 20 ps margin, the scheduler 2,422 with 20 ps, the
       input unit 1,635 with 40 ps and the output unit 507 with 30 ps. The
       soft-bit adapter needs 3,290 for its 512 bits of read data that pass
       straight through it, and the command FIFO 2,896 for inputs that reach
       its macro data pins directly, so every run may add as many hold
       buffers as it has instances. Each
       port is timed from the clock of the register or macro behind it with
       no clock-to-output delay of the driving register, which asks for
       more delay than the routed units give in the assembled core. In an
       earlier datapath run the macro clock pins sat about 94 ps earlier on
       the clock tree than the flip-flops. No clock-tree setting was tried.
   * - Inline abort behind a long TB
     - While the soft-bit adapter drops the beats of a TB past its
       command's count, including the rest of a TB whose command was
       aborted, the commands that a later CMD_CTRL write cancels wait for
       that TB's TLAST before they end. The specification allows this, because
       the TLAST beat of the long TB's own command waits for that TLAST as
       well, but the soft-bit stream then decides when those aborts finish.
       Found by reading the RTL, not by a test.
   * - Netlist checks
     - ``make gate`` builds the core and both lane halves from their own RTL
       glue with every unit replaced by its routed netlist, and passes on the
       four routed netlists of this version with every macro word and
       flip-flop starting at X. On netlists the bench does not follow the
       scheduler's write-back, so it skips the parity check of converged
       blocks, the write count of every iteration and its own join and
       stream-change records. Blocks are checked against the model through
       their hard decisions and status, and the joins and stream changes are
       shown by port timing. At 16 lanes the hard-decision buffer is built
       from flip-flops, so no netlist check reads its full-size macro from X.
       The netlists are simulated with zero delay.
   * - Scoreboard proof depth
     - ``formal/scoreboard_issue.sby`` proves the read side of the two-half
       scheduler unbounded by k-induction, with the write pipeline cut away
       and its answer assumed. That assumption and the write-side properties,
       including the 24-cycle bound on a mark, are proved only to depth 46 by
       ``formal/scoreboard.sby``, and the stream, join and mask properties
       only to depth 40 by ``formal/scoreboard_stream.sby`` (abc bmc3 after an equivalence sweep, 759 s and 638 s of
       processor time in the last CI run). Both depths reach a stream change with a
       code block waiting and a join in stream iteration 2. A k-induction
       proof of the whole scheduler did not finish on release 1.0's
       scheduler and was not tried again.
   * - Reassembly proof depth
     - ``formal/reassembly.sby`` proves marker count, record order and
       progress bounded at depth 20, with the real receive segmentation.
       ``formal/reassembly_retire.sby`` proves the retire order unbounded,
       and ``formal/reassembly_order.sby`` proves by k-induction that every
       code block comes from the half its record names, on the assumption of
       what ``reassembly_retire`` proves. The half check was moved out of the
       bounded proof because it took that proof from under a minute to over
       seven.
   * - Ring index wrap run time
     - ``top_queue_wrap_tests.IndexWrap`` wraps HEAD, TAIL and CPL_HEAD
       through 0xFFFF with two flushes of 32,760 descriptors, about 0.9
       million cycles, and took an hour on a loaded machine. It runs in
       ``make test-long`` only, not in ``make test``.
   * - Abort of one TB on both cores
     - The 64-lane top-level builds cannot decode a TB of two or more code
       blocks (Zc of 192 or more), so ``top_queue_abort_tests.AbortPhases``
       aborts two single-block jobs of one ring, one on each core, and
       ``top_halves_tests.AbortBesidePartner`` aborts single-block jobs with
       a job of another ring in the other half of each core. A multi-block
       TB aborted while on both halves of both cores is covered by the
       384-lane ``top`` cases AbortOnBothCores and AbortMultiBlockBesideRing, and for the inline top
       only by ``abort_multi_block`` in ``make test-long``.
   * - CI time
     - The hour set for CI on a two-core machine is not shown. The present
       tree passed ``.ci/run`` in a clean clone with an empty ``HOME``
       pinned to two cores in 114.0 minutes (13,630 s of processor time)
       while other runs used the other six cores, and its test step took
       7,790 s of processor time against 3,281 s on the idle machine of the
       last idle figure (64.0 minutes, on an earlier tree), so that run
       says little about an idle two-core machine but is past the 90
       minutes allowed. Elaborating at 128 lanes cut elab from about 430 to
       164 processor seconds, and mutants now compile at ``-O1`` and stop
       at their first failing test. This is the third attempt at the hour
       (after release 1.2's test split and release 1.3's proof engines).
       Sharing the lane half's code between both halves of a model and a
       clause limit in the stream proof were measured but are not in this
       tree, because they had no full CI run.
   * - Coverage
     - Five per-client DMA cover points (a client at 16 bursts in flight)
       are waived in ``dv/coverage_exclusions.tsv``, because the design caps
       those clients below 16. ``cover_completion_ring_full`` is hit only by
       posting a descriptor whose completion slot still holds an unread
       record, which the specification does not allow software to do.
   * - Inline multi-block case
     - ``test_inline_multi_block`` needs its own 384-lane build of the inline
       top (about 7 processor minutes for seconds of simulation), so it runs
       in ``make test-long`` and not in ``make test``. The 64-lane inline
       build decodes single-block TBs only.
   * - Dropped 384-lane unit builds
     - The 384-lane unit builds of ``nrv_dec_input`` and ``nrv_dec_output``
       are left out of ``make test``, because the 384-lane core build runs
       both stages at Zc 384 and Zc 2. The 9-bit cyclic shift runs at 64
       lanes, and the 1-bit one keeps 384 lanes.
   * - Surviving mutants
     - M30 is proved equivalent by eqy (``dv/mutants/M30.eqy``). M03 and M05
       are waived with their reasons in ``dv/mutants/survivors.tsv``, because
       M03 is equivalent only from reset, which eqy's partition proofs cannot
       assume, and the observation wrapper tried for M05 did not close by
       induction. M01 and M15 left the table because the core rework rewrote
       their lines, and M31 and M32 were drawn in their place. The two-half
       rework moved M04 (its line was formatted again) and M18 (now in
       ``nrv_sched_half.v``), whose old case no longer reached a third block
       in one half, so M18 now names ``sweep``. M35 to M40 were drawn on the
       lines that the two-half rework changed, and M41 to M50 on the lines
       that the HARQ formats changed. M43 and M46 survived and are proved
       equivalent by eqy (``dv/mutants/M43.eqy`` and ``M46.eqy``), because
       one widens a zero fill that the assignment truncates again and the
       other changes a default that the following field assignments
       overwrite in every bit.
   * - Multi-block TBs with compressed HARQ buffers
     - The 64-lane builds decode single-block TBs only, so compressed
       buffers of TBs with two or more code blocks are tested in the
       384-lane lookaside case ``top_wide_harq_fmt_tests``, in the
       ``rx_front`` bench and, for the inline top, only in ``make
       test-long`` (``test_inline_harq_fmt_multi_block``). No full-size
       buffer (Ncb = N) puts the last 5-bit entry across a beat boundary, so
       the tests that need one use a limited Ncb.
   * - DDR throughput figures
     - The 8-bit ThroughputDdr case (seed 6) measures 4.66 bits a cycle on
       this tree against 4.89 in release 1.1. Its figure moves with the
       random latencies of the DDR-like memory by about 0.1 bits a cycle:
       on seeds 7, 8 and 9 this tree gives 4.78, 4.78 and 4.66 and the
       release 1.1 tree 4.72, 4.66 and 4.66. This RTL gives the same 4.66 on
       seed 6 with release 1.1's testbench, so the difference comes from the
       RTL's timing, not from the bench. The four seeds average 4.72 and
       4.73, so no loss is attributed to the HARQ formats. Every figure is
       above the 4.0 target.
   * - Hard-decision output rate
     - For Zc below 64 the output stage of a core sends Zc bits a cycle, and
       it idles about nine cycles between code blocks. Neither limits the
       decode throughput, which is set by the core.
   * - py3gpp 0.6.0 defects
     - ``nrLDPCEncode`` picks the wrong BG2 set index for Zc up to 64, so
       those sizes are checked against the parity-check matrix and py3gpp's
       inner encoder with the right set. ``nrRateMatchLDPC`` has no limited
       buffer and no layers, so those cases are checked against the model's
       own second formulation of TS 38.212 clause 5.4.2. ``nrLDPCDecode``
       drops the messages of edges whose shift equals Zc + 1 (BG1 row 15,
       column 10 at Zc 64), and the FER run's vectorized copy of it keeps
       that behaviour to match.
