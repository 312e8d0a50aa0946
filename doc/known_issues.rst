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
     - ``make fer`` puts the fixed-point model 0.35 dB behind a floating-point
       layered sum-product decoder at FER 1e-2 on BG2 rate 1/5 (target 0.3
       dB), and 0.26 dB behind on BG1 rate 1/3. Two runs differed by about 0.1
       dB. Against py3gpp's decoder, the peer that the acceptance text names,
       the model is 0.6 to 1.3 dB better on all four codes, because that
       decoder is plain min-sum without correction.
   * - CI time
     - ``make ci`` aims at ten minutes for lint, test and elab and thirty with
       formal and mutants. It takes longer, because each 384-lane Verilator
       build (core, top and inline) compiles for 10 to 25 minutes.
   * - Unit test wall time
     - Most unit tests take two to five minutes, over the two-minute aim,
       almost all of it Verilator build time.
   * - Scoreboard proof depth
     - ``formal/scoreboard.sby`` is a bounded proof at depth 46 on a reduced
       schedule, which covers one BG1 iteration and the start of the next
       code block. An unbounded attempt with PDR did not close in five
       minutes. The full schedules are checked only by the same properties as
       SVA in simulation. The proof takes about 13 minutes on a loaded
       machine, over the five-minute aim.
   * - Reassembly proof scope
     - ``formal/reassembly.sby`` proves record order, marker count and
       progress bounded at 20 cycles, and ``nrv_seg_rx`` is replaced by a
       stand-in, so payload correctness rests on simulation.
   * - ERR_INFO
     - ERR_INFO reads 2 for both SLVERR and DECERR, because each DMA client
       port carries a single error bit.
   * - Hard-decision output rate
     - For Zc below 64 the output stage of a core sends Zc bits a cycle, and
       it idles about nine cycles between code blocks. Neither limits the
       decode throughput, which is set by the core.
   * - py3gpp 0.6.0 defects
     - ``nrLDPCEncode`` picks the wrong BG2 set index for Zc up to 64, so
       those sizes are checked against the parity-check matrix and py3gpp's
       inner encoder with the right set. ``nrRateMatchLDPC`` has no limited
       buffer and no layers, so those cases are checked against the model's
       own second formulation of TS 38.212 clause 5.4.2.
   * - Top-level test gaps
     - The top-level tests do not exercise flush, ring priorities,
       IRQ_ENABLE masking, the 16-bit index wrap or all statistics counters.
       The job-queue unit test covers flush, priorities and the counters it
       drives.
   * - Decoder core timing at 450 MHz
     - ``make synth`` (unit by unit, WC corner, before placement) gives the
       384-lane core a worst setup slack of -9,830 ps. The failing nets are
       lane-wide controls of the layer scheduler (the offset selected by the
       read slot, the old-state load enable and the finalize select), each
       with 1,500 to 2,700 loads behind logic. They need a registered copy per
       group of lanes. No timing fix has been attempted yet, so the target
       stays open. The shifter, input and output stages pass with more than
       900 ps to spare.
   * - Job queue timing
     - ``make synth`` gives ``nrv_job_queue`` -196 ps on the path from the
       completion tail through the per-ring checks and the priority pick (34
       logic levels). Registering the per-ring checks one stage ahead is the
       planned fix, not yet made.
   * - Layout
     - ``make pnr`` on the 16-lane core reached clock-tree synthesis with +9.3
       ps setup at WC and no hold violation after repair, and was stopped in
       global routing. No routed result, router DRC count or BC timing exists
       yet.
   * - Full-size synthesis
     - A flat synthesis of the whole lookaside top did not finish in 20
       minutes, so ``make synth`` runs unit by unit and leaves out the glue
       logic of the two tops and ``nrv_dec_path``.
   * - Coverage
     - ``make coverage`` has not completed a full run. On the 21 test builds
       that finished it measured 99.9 % of lines and 98.9 % of branches of the
       files they reach, but ``nrv_rate_recover``, ``nrv_harq_combine``, the
       inline adapters, the command FIFO, ``nrv_dec_path`` and both tops were
       not measured, the 384-lane builds are left out for their build time,
       and Verilator counts procedural code only. The checkers hold no cover
       points yet, so the test plan's cover points are not measured. Coverage
       is therefore not part of ``make ci``.
   * - Surviving mutants
     - Three of the 30 mutants survive their tests (``make mutants``). M03
       and M05 are waived as equivalent by reasoning, each with its reason in
       ``dv/mutants/survivors.tsv``. M30 (``nrv_dec_input``) also looks
       equivalent, but with two waivers used it stays open until an eqy proof
       or a test settles it. No survivor has an eqy or mcy proof yet.
   * - HARQ buffer after a fetch error (data corruption)
     - The inline test ``harq.harq_fetch_error`` fails: after a command whose
       HARQ fetch returns SLVERR, the next command's combined HARQ buffer
       differs from the model's saturated sum by one at one position
       (position 408, 155 against 156). The cause is not found yet. The test
       is kept and marked as expected to fail, so it does not fail CI. A
       release needs this fixed.
