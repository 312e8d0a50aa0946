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
     - ``make fer`` puts the fixed-point model 0.352 dB (95 % interval 0.321
       to 0.376) behind a floating-point layered sum-product decoder at FER
       1e-2 on BG2 rate 1/5 with the recommended shift and offset, over the
       0.3 dB target. BG1 rate 1/3 is at 0.294 dB (0.281 to 0.306), so its
       interval also reaches past the target. Offset min-sum without any
       quantization is itself about 0.30 dB behind on BG2 rate 1/5, and the
       format changes tried (6-bit magnitudes, half-step offsets, a min1
       correction table) gain at most 0.05 dB (``dv/fer.py --variants``). A
       second offset for rows of degree 4 or less would bring BG2 rate 1/5 to
       about 0.30 dB but needs a descriptor field and a core change. This is
       the best figure after two attempts.
   * - Frame error rate run time
     - ``make fer`` took about 75 minutes on two workers on a heavily loaded
       machine, over the 30-minute aim. It has not been timed on an idle
       machine.
   * - Decoder core timing, full size
     - ``make synth`` gives the 384-lane core +460.4 ps of setup slack at the
       slow corner before placement, but the full-size core is never placed,
       so that figure holds no wire delay. Registers that drive many macros
       with no logic between (the Q-buffer slot to 60 macros, the posterior
       address and enable to 54) exceed the slew and capacitance limits
       before placement and rely on buffering in layout. Synthesis merged the
       column field of the issue stage into its posterior-address copy, so
       that one register drives both the issue logic and the 54 macros; a
       keep attribute on the issue stage would separate them. The 64-lane
       core (+569 ps) was last synthesized before the latest core change.
   * - Layout
     - ``make pnr`` on the 16-lane core has not finished routing. The last
       run, on the present RTL with the flow limited to two threads
       (``NUM_CORES=2``), passed global routing with no overflow, 650,762 um
       of wire, +49.6 ps setup and no hold violation in the flow's report
       after timing repair. Detailed routing reached 20 % with no violation,
       and the kernel then stopped the router for lack of memory at a peak of
       18.3 GB of the machine's 23 GB. The router's memory grew from 7.6 GB at
       10 % to 15.9 GB at 20 %, so fewer threads did not help. No router DRC
       count, routed wire length or routed slack at both corners exists yet.
       The fast corner was last timed after clock-tree synthesis of an
       earlier run, with -5.4 ps hold.
   * - Netlist checks
     - ``make gate`` runs the core tests on the synthesized netlist of the
       layout run (``1_2_yosys.v``), because no final netlist exists yet. The
       macro models start with random contents instead of X, because the core
       reads never-written sign words in iteration 1 with a zero magnitude,
       which X propagation turns into unknown outputs.
   * - Scoreboard proof depth
     - ``formal/scoreboard_issue.sby`` proves the read-issue scoreboard
       unbounded by k-induction, with the write pipeline cut away and its
       answer assumed. That assumption and the write-side properties,
       including the 32-cycle bound on a mark, are proved only to depth 46 by
       ``formal/scoreboard.sby`` (abc bmc3, 8 to 11 processor minutes, over
       the five-minute aim). A k-induction proof of the whole scheduler with
       invariants over the layer records, Q-buffer slots and write pipeline
       did not finish: its base case passed, and yices gave no answer for the
       induction step at depth 4 in over ten minutes.
   * - Reassembly proof depth
     - ``formal/reassembly.sby`` proves record order, marker count and
       progress bounded at depth 20, with the real receive segmentation.
       ``formal/reassembly_retire.sby`` proves the retire order unbounded.
   * - Inline flush of a presented TB
     - A CMD_CTRL flush ends a command that the decode path has not taken,
       even when its TB is already presented, for example right behind the
       previous TB or while the dispatcher is busy. The command FIFO's bound
       checker asserts the flush marks cycle by cycle, but the top-level test
       ``inline_queue_tests.flush_around_pop`` presents the racing TB with the
       decode path idle, so these two windows are not exercised at the top.
   * - Ring index wrap run time
     - ``top_queue_wrap_tests.IndexWrap`` wraps HEAD, TAIL and CPL_HEAD
       through 0xFFFF with two flushes of 32,760 descriptors, about 0.9
       million cycles, and took an hour on a loaded machine. It runs in
       ``make test-long`` only, not in ``make test``.
   * - Abort of one TB on both cores
     - The 64-lane top-level builds cannot decode a TB of two or more code
       blocks (Zc of 192 or more), so ``top_queue_abort_tests.AbortPhases``
       aborts two single-block jobs of one ring, one on each core. A
       multi-block TB aborted while on both cores is covered only by the
       384-lane ``top`` case AbortWhileDecoding.
   * - Inline HARQ buffer checks
     - The inline tests compare a HARQ buffer only after the last command
       that uses it, because the specification gives no order between a
       command's TLAST beat and its HARQ write response. Earlier states are
       checked through the later combines.
   * - CI time
     - ``.ci/run`` pinned to two cores runs ``make ci`` in 51 minutes, within
       the 60-minute limit for a two-core machine but over the half-hour aim,
       which it meets on six cores (25 minutes). The two-core run was made on
       the tree before the last decoder-core change, and the six-core run on
       the tree with it. The ring index wrap test and the inline multi-block
       case run only in ``make test-long``.
   * - Coverage
     - ``make coverage`` passes with 99.7 % of lines and 99.1 % of branches
       and 41 of 49 cover points hit, but eight per-client DMA points (a
       client at 16 bursts in flight) are waived in
       ``dv/coverage_exclusions.tsv``. For five clients the design caps the
       client below 16. The HARQ write-back, decoded-TB and coded-bit clients
       can reach 16 only at lifting sizes above 64 with write responses held,
       and no test does that, so those three are a weaker check. The engine
       totals of 16 reads and 16 writes in flight are hit in the 64-lane
       lookaside build. ``nrv_inline_in.v`` alone is at 88.5 % of lines,
       below 90 %, though the total meets the target.
       ``cover_completion_ring_full`` is hit only by posting a descriptor
       whose completion slot still holds an unread record, which the
       specification does not allow software to do.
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
       their lines, and M31 and M32 were drawn in their place.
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
