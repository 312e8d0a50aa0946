Design review
=============

The plan was reviewed before design work by reviewers who had no part in it
and who saw only the requirements and the plan. They worked concrete cases
through it and reported faults they could show. A second reading of the plan
added the inline and restart cases (rows 10 to 12). A third reading covered
the later changes to the plan: the response code of DMA errors, the inline
command-queue abort and flush, the flush end, the registered ring pick and the
lane-group control registers of the decoder core (rows 13 to 19). A fourth
reading covered the offset per layer (rows 20 to 22), a fifth the
check-node magnitude (rows 23 to 26), and a sixth the min1 correction as
built and the BG2 layer order (rows 27 to 33). That reading saw only the
requirements and the changed sections. Its points on the idle rule, the table
registers and the posterior saturation are settled by other sections of the
specification and needed no change. A seventh reading covered the layout
constraints of the decoder core units and the timing report of the core
assembled from them (rows 34 to 38), from the requirements, the constraint
file and the routed units. An eighth reading covered two circulants per cycle
in each decoder core (rows 39 to 42, in their own section below), and a ninth
HARQ buffer compression (rows 43 to 46), a tenth layer skipping (rows 47
to 58), and an eleventh the split of the DMA engine and of rate recovery into
modules for layout (rows 59 to 63, in the last section). Each row
gives the failing case, its severity, the fix made in the plan and the test or
run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Under repetition (BG2, A = 24, Zc = 7, Ncb = 350, F = 30, Qm = 2,
       E = 640, and A = 152, Zc = 28, E = 2 (Ncb - F)) two interleaver rows
       update the same soft-buffer word within the read-modify-write latency,
       and one copy of every soft bit is lost.
     - high
     - The soft-buffer pipeline forwards its adder output to a following
       update of the same word.
     - ``rx_front`` case repetition_same_positions (both configurations, against the model and py3gpp)
   * - 2
     - A gather run that crosses the filler gap or the Ncb wrap (rv3,
       k0 = 301, Ncb = 350) needs two words of one soft-buffer bank at once.
     - high
     - Gather registers flush early at the filler gap and at the wrap.
     - ``rx_front`` case fillers_and_wrap, ``top`` case HarqRetransmission (rv3 start wrapping a limited Ncb)
   * - 3
     - With early termination off, a BG2 Zc 52 code block that starts while a
       BG1 Zc 384 block drains on the same core stalls on the old block's
       pending column and takes its posterior. Layer-written flags and the
       convergence state leak the same way.
     - high
     - Scoreboard marks, forwarded values, layer-written flags and
       convergence state carry the hard-decision slot of their code block.
     - ``dec_core`` case back_to_back, ``dec_core_perf`` case stress_mixed, ``make formal`` (scoreboard_issue.sby, unbounded on the read issue, scoreboard.sby, bounded at depth 46, and scoreboard_cover.sby)
   * - 4
     - A job with a parameter error, or with a DMA error before its first code
       block, completes long before the job ahead of it on its ring. An
       aborted TB has no end marker, so reassembly can wait forever.
     - medium
     - The dispatcher puts a job marker with the dispatched count into the
       dispatch order, and reassembly alone raises decode completions.
     - ``dispatch`` cases dispatch_param_error_behind_long_job and dispatch_abort, ``top`` case ParameterErrorBehindLongJob
   * - 5
     - A completion write fails while the next job of the ring decodes.
       Writing its record breaks the order, dropping it loses a job, and
       running it again combines its soft bits into the HARQ buffer twice.
     - medium
     - Superseded by row 11.
     - as row 11
   * - 6
     - Inline: a TB arrives without TLAST, so every later TB is decoded with
       the wrong command and reported as good.
     - high
     - Every soft-bit beat carries the command tag, and a mismatch completes
       the command with a sequence error and realigns the stream.
     - ``inline`` case errors.missing_tlast
   * - 7
     - A filler LLR of +127 shifted by 3 gives 15 and by 7 gives 0, so the
       known filler bits become weak or erased.
     - medium
     - The core loads filler positions as +31 whatever the shift.
     - ``dec_io`` test_dec_input (shifts 0, 3, 7 with fillers), ``dec_core`` case fillers_at_shifts
   * - 8
     - A BG1 budget of 372 cycles per iteration is 84.95 % utilization,
       below the 85 % target.
     - medium
     - The budget is 371 cycles.
     - ``dec_core_perf`` case perf_bg1: 336 cycles per iteration, 94.0 % (``make test``)
   * - 9
     - A 32-entry Q buffer cannot hold two overlapping degree-19 BG1 rows, and
       two check-node states leave BG2 almost no slack.
     - medium
     - The Q buffer has 64 entries, freed as their writes are formed, and the
       core keeps three check-node states in flight.
     - ``dec_core_perf`` cases perf_bg1 (rows 0 to 3 take 76 cycles for 76 edges) and perf_bg2 (229 cycles, 86.0 %, with the core rows last)
   * - 10
     - Inline: soft bits that arrive a few cycles before their command are
       dropped as unmatched, and the command then fails on the next TB. With
       a parameter-error command ahead, the two tag rules disagree.
     - high
     - Tags are consecutive. The stream stalls while no command is queued, a
       TB older than the oldest command is dropped, and the oldest command
       fails with a sequence error only when the TB is newer.
     - ``inline`` cases decode.soft_bits_before_command, errors.tag_mismatch and errors.parameter_error
   * - 11
     - After a completion-write error, restarting at the failed descriptor
       runs a finished retransmission again and adds its soft bits to the
       HARQ buffer a second time.
     - high
     - Jobs already taken run to completion with their records held. On
       re-enable the failed and held records are written and fetching resumes
       at the first descriptor never taken.
     - ``job_queue`` case jq_completion_error, ``top`` case CompletionWriteError
   * - 12
     - Inline: a command that fails without payload has no beat to carry its
       status, so a receiver that counts one status per command loses step.
     - medium
     - Every command ends with exactly one TLAST beat carrying its tag and
       status, with TKEEP all zero when there is no payload.
     - ``inline`` cases errors.parameter_error, errors.tag_mismatch and order.random_mix (one TLAST beat per command)
   * - 13
     - A ring running with a flush pending (flush written with enable 0) is
       enabled again before the flush ends. The ring takes descriptors past
       the latched flush end, and a later stop would flush around the 16-bit
       wrap.
     - high
     - A CTRL write that sets enable or abort cancels the rest of a running
       flush, and the descriptors it had not reached stay posted.
     - ``top`` case FlushCancel
   * - 14
     - A ring in the error state holds eight records and is flushed. Flushed
       records could fill the shared record FIFO behind records that cannot
       be written before re-enable, and block every ring.
     - high
     - Flushed records count against the eight-record limit of their ring, as
       jobs do, so such a flush makes no progress, and enabling cancels it.
     - ``top`` case ErrorRingFlush
   * - 15
     - Inline: a CMD_CTRL flush in the cycle a command is popped, or an abort
       written after a flush over the same commands, can end a later command
       or give flushed instead of aborted.
     - medium
     - The cancel counts of the command FIFO are loaded with the commands
       held after the pop of that cycle, and an open abort count wins over a
       flush. An abort also completes the soft-bit read of the job in flight
       with zeros, so it never waits for the rest of the stream.
     - ``inline`` cases command_flush, command_abort, flush_around_pop,
       abort_around_pop and abort_after_flush
   * - 16
     - Inline: an abort arrives while a finished command's TLAST beat is
       presented and stalled. Changing its status would change a presented
       beat.
     - medium
     - A command whose TLAST beat is presented before the CMD_CTRL write keeps
       its status.
     - ``inline`` case abort_with_tlast_stalled
   * - 17
     - A job with a soft-bit read error on a late burst and a HARQ fetch error
       on code block 0 reports whichever reached the dispatcher first, which
       depends on memory latency and C.
     - medium
     - The specification fixes a precedence (soft-bit read, then HARQ
       transfers in code-block order, then the output write), and the
       dispatcher lets a read error replace an earlier HARQ error.
     - ``top`` case RandomDmaErrors (the scoreboard applies the precedence)
   * - 18
     - The DMA tables of the architecture stored one error bit per beat and
       per write response, so DECERR could not be told from SLVERR.
     - medium
     - The landing buffer and the write response FIFO carry the two-bit
       response code.
     - ``dma`` case dma_errors, ``top`` error cases per client with SLVERR
       and DECERR
   * - 19
     - A HEAD write accepted one cycle before a pick is not yet seen by the
       registered eligibility, so the pick order differs from a model that
       sees it.
     - medium
     - The pick sees a HEAD write two cycles after it is accepted, and the
       order among rings written in those two cycles is free.
     - ``top`` cases PickOrder (descriptors posted before the rings are
       enabled) and HeadWriteRace
   * - 20
     - Software writes a BG1 table entry while core 0 is in iteration 3 and
       core 1 in iteration 6 of back-to-back blocks. A live table mixes old
       and new offsets within one block, and holding the write until both
       cores are between blocks may never happen, which stalls the in-order
       AXI4-Lite write channel.
     - high
     - A table write is accepted only while the decode path holds no job.
       Otherwise it gets SLVERR and the table is unchanged.
     - ``top`` case TableWriteWhileDecoding, ``inline`` case
       table_write_while_decoding, register-file unit tests
   * - 21
     - Blocks r and r + 1 of one TB wait on both cores, core 1 starts r + 1
       first, and a table write lands between the two starts. The blocks use
       different tables, the model cannot know which, and the iteration
       pool's credits then depend on timing. A table of several words can
       also be half written when a block starts.
     - high
     - Same rule as row 20. DEC_STATUS bit 0 shows that the decode path is
       idle, and a HEAD write, CTRL enable or CMD_PUSH accepted before a
       table write makes it get SLVERR.
     - ``top`` cases TableRaceWithHead and DecStatusThroughJobLife,
       ``inline`` cases table_race_with_push and
       dec_status_through_command_life
   * - 22
     - A study picks a 6-bit message magnitude, but the 15-bit minimum-memory
       word and the unchanged check node fix the magnitude at 5 bits.
     - low
     - The magnitude stays at 5 bits. The study chooses only the entry
       width, its range and the recommended tables.
     - ``make fer`` with the recommended tables on the evaluation seeds
   * - 23
     - min1 = 20, min2 = 24, offset 4, scale 3/4. Scaling only where the
       minima are sent gives R_new = 11, but R_old = 16 in the next
       iteration, so every other edge of the layer loses 5 steps per
       iteration. A model written from the same sentence agrees with the RTL,
       and only the frame error rate shows it.
     - high
     - A scale is applied once, when a layer is finalized, and the stored
       minima are the scaled ones, so the old message subtracts only the
       offset. The study found no gain from any scale (0.332 dB against
       0.333 dB on BG2 rate 1/5), so the core has none, and the model keeps
       the scale for the study only.
     - ``make fer`` study with ``--tune-scale`` and ``--scale``, and
       ``test_fer_short``, which checks the FER decoder against the model
       with scales and tables
   * - 24
     - LLRs +3, +1, -1 at shifts 1 and 2: one part of the plan gave an
       arithmetic shift (1, 0, -1), another rounding half away from zero
       (2, 1, 0).
     - medium
     - One quantizer throughout, rounding half away from zero before the
       saturation, in the specification, the model, the core and the FER
       run.
     - ``dec_io`` case every_value_at_every_shift (every 8-bit value at
       every shift), ``dec_core`` case rounding_at_shifts
   * - 25
     - Scale 15/16, offset 2, m = 15: floor(a m) gives 12 after the offset,
       m - (m >> 4) gives 13, so under the second form 15/16 does nothing
       below 16.
     - medium
     - a(m) = m - (m >> k), which rounds up, used exactly by the study.
     - ``make fer`` study figures of each scale (``--tune-scales``,
       ``--tune-scale``)
   * - 26
     - Late in decoding the two weakest edges have abs(Q) of 40 and 90. Both
       limit to 31, min2 - min1 = 0, and the largest correction is applied
       to a check whose true gap is 50.
     - low
     - No correction when min2 is 31. The correction is built with this
       rule, together with the BG2 layer order with the core rows last
       (rows 27 to 33).
     - ``dec_core`` case min1_correction (min2 at 31 with a gap that would
       otherwise correct), ``make fer``
   * - 27
     - Every abs(Q) of a layer is 31 or more, offset 2. One sentence gave the
       min1 messages 29 (min2 is 31, no correction) and another 28 (min2
       equals min1, raise), and the edge that holds min1 had no exception at
       31, so it could get 28 while the others got 29.
     - high
     - The specification gives the rule as a table whose first matching row
       is taken, with a min2 of 31 first, so equal minima of 31 keep the
       offset on every message.
     - ``dec_core`` cases min1_correction (64 lanes) and min1_correction_full_size (384 lanes)
   * - 28
     - Two equal minima below 31 under the study's rule: the edge that the
       core calls min1 (the first in its read order) keeps the offset and the
       other is raised, so the result depends on which edge holds min1.
     - high
     - The specification names the edge read first as min1 and lists the
       read order of every layer with the layer order. Raising both
       messages instead was built and measured, and cost about 0.02 dB on
       BG2 rate 1/5, so the study's rule stays.
     - ``dec_core`` cases min1_correction (64 lanes) and min1_correction_full_size (384 lanes), ``test_model`` cases of ``corrected_offsets`` and the
       edge-by-edge reference in read order
   * - 29
     - The gap of 0.293 dB with both changes was measured on the tuning
       seeds with the study's rule, so it is biased low and does not describe
       the built rule.
     - high
     - ``make fer`` runs the built rule on the evaluation seeds for all four
       codes, and the known issues list any gap whose figure misses.
     - ``make fer``
   * - 30
     - The plan said that the floating-point peer runs in the core's layer
       order, while the requirements name py3gpp's decoder as the peer, which
       runs in natural order.
     - medium
     - The target is against a layered sum-product model, which
       ``make fer`` runs in the core's layer order. The gap to py3gpp's
       decoder is reported beside it, so the effect of the order on that
       gap is visible.
     - ``make fer`` (both gaps per code)
   * - 31
     - After reset with no table written, a BG1 layer with min1 = min2 = 5
       and offset 2 gives 2, not 3, so the sentence that an unwritten table
       decodes exactly as a single offset no longer holds.
     - medium
     - The specification says that DEC_CTRL at zero with both tables at zero
       is plain offset min-sum, and that the correction is on after reset.
     - ``top`` DecCtrlFields and inline dec_ctrl_fields (decode under every DEC_CTRL value), ``test_model`` test_correction_off_is_offset_only
   * - 32
     - A mutant that swaps the two DEC_CTRL bits, or drops the limit of the
       raised or lowered offset, passes with the reset value and offsets in
       the middle of their range.
     - low
     - Tests run each graph with the correction on and off and mixed, with
       job offsets 0 and 15, and tables that push a layer to the limits.
     - ``top`` CorrectionSettings and inline correction_settings (every DEC_CTRL value, jobs that depend on it in each graph), ``dec_core`` cases min1_correction (64 lanes) and min1_correction_full_size (384 lanes), mutant M33
   * - 33
     - The BG2 order was given in prose as "... 5, 31, 19, 20, 21, ..., 41,
       0, 1, 2, 3", which repeats rows 30 and 31 and leaves out 17 and 18.
     - low
     - The generated table in the specification's layer order is the only
       definition, and the model reads its own generated copy, which it
       checks to be a permutation of the rows.
     - ``dec_core`` perf_bg2 (at most 231 cycles per iteration), every core
       bench case (bit-exact with the model)
   * - 34
     - The core report read each unit's parasitics under its instance path,
       which drops the wire between a unit's clock port and its first
       buffer. The scheduler's clock then arrived 19.5 ps early and the
       datapath's 22.8 ps to 27.9 ps early, so a Q-buffer hold path showed
       -16.5 ps instead of -19.8 ps.
     - high
     - The core report joins the four units' clock nets below the core's
       clock port (``syn/clock_spef.py``) and reads that net last.
     - ``make -C syn pnr-report`` (core report, root buffer delays equal to
       the unit runs)
   * - 35
     - Inputs that reach registers only keep the fixed 555.5 ps minimum
       delay, so scheduler-to-datapath register paths with about 40 ps of
       clock skew get no buffer in the unit run and sit near zero hold
       slack in the core (+8.5 ps before the clock join).
     - high
     - Not changed. The assembled core meets hold there by +0.5 ps with the
       20 ps hold uncertainty, and the thin margin is a known issue.
     - ``make -C syn pnr-report`` (core BC hold)
   * - 36
     - The reference pin was the first clock pin of a macro in the tool's
       own pin order, which is the write clock in OpenROAD and the read
       clock in OpenSTA reading the routed netlist.
     - medium
     - The constraint file picks the write clock by name, which is the pin
       the layout runs used.
     - unit reports of ``make pnr`` (read from each run's written
       constraints)
   * - 37
     - The rule assumes a launch at the macro's clock with no clock-to-output
       delay and also holds registers that share an input with a macro, so
       it adds 33 ps to 65 ps more hold delay than the core needs.
     - low
     - Accepted, because the extra delay is far inside the setup slack of
       those paths. Listed with the hold buffer counts in the known issues.
     - ``make pnr`` unit runs (WC setup +662.6 ps in the datapath)
   * - 38
     - The maximum delay of a macro input is also taken from the macro's
       clock, which the constraint text did not explain.
     - low
     - The constraint file and the synthesis notes say that OpenSTA keeps
       one reference pin per port.
     - ``make synth`` (ideal clock, unchanged budget before placement)

Two circulants per cycle
------------------------

One reviewer who had no part in the change read the requirements and the plan
with its section on two circulants per cycle, in which each decoder core
decodes two code blocks side by side in two lane halves under one layer
scheduler. The plan was fixed for each finding.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 39
     - Code blocks of one TB back to back at BG1 Zc 384. Code block 1 joins
       half B at stream iteration 3 while code block 0 is in its third
       iteration. The first read of a column by code block 1 comes from its
       input buffer and needs the edge's own shift, while that of code block
       0 comes from posterior memory and needs the difference to the
       previous edge. One shift for both halves rotates one of them wrongly
       at every staggered join.
     - high
     - The edge carries both shifts and a first-read flag, and each half
       selects by its own iteration.
     - ``dec_core`` cases joins_running_stream (Zc 64 and 2, joins beside
       code blocks in their second, third and fifth iteration) and
       joins_full_size (Zc 384 and 2 in 384 lanes), ``top`` case
       MultiBlockBothCores
   * - 40
     - Code block x of half A ends at stream iteration s, code block y joins
       half A at s + 1 in the other slot of A, and code block b of half B
       goes on. The mark on column c set in iteration s carries one slot
       tag, so either b or y reads c before s writes it.
     - high
     - Within a stream a read stalls on every pending mark of its column.
       Marks carry a stream tag only, which lets the first reads of a new
       stream pass the marks of the old stream.
     - ``dec_core`` cases joins_running_stream, stream_change_waits,
       joins_full_size and halves_full_size with the scoreboard checker
       bound, ``make formal`` (scoreboard.sby, scoreboard_stream.sby and
       scoreboard_cover.sby)
   * - 41
     - Core 1 holds only code block 2, with the pool on. Layer 0 of stream
       iteration s + 1 is read before the decision of iteration s, which
       then masks code block 2 for a grant. Restarting at layer 0 hits the
       block's own uncleared marks and hangs, and resuming where the stream
       stopped skips a number of layers that depends on the other core.
     - high
     - A mask acts from the first write of its iteration, which waits for the
       previous decision. Issued layers drain with writes off, which clears
       their marks and Q-buffer slots, the masked half drops the read-side
       convergence terms of that iteration, and a paused stream restarts at
       layer 0.
     - ``dec_core`` cases pool_waits (grants delayed by hundreds of cycles
       for one half and for both) and halves_full_size, ``make formal``
       (scoreboard_stream.sby, and the restart at layer 0 in
       scoreboard_cover.sby), ``top`` case
       MultiBlockBothCores and ``inline`` case multi_block_both_cores (the
       pool on one TB, iteration counts of the records)
   * - 42
     - The ring of a job with C = 2 is aborted while code block 0 loads into
       half A. The load never completes, code block 0 never joins or
       finishes, and reassembly waits for it forever. A code block aborted
       in its own first iteration never releases its input buffer.
     - high
     - A code block whose load is cut short finishes at once as an empty
       aborted code block, and every finish releases the input buffer.
     - ``dec_core`` cases abort_halves (abort during the load, in the first
       and in a later iteration, and of both halves) and abort_full_size
       (during the load, in a later iteration and of both halves at Zc 384),
       ``top`` cases
       AbortBesidePartner and AbortMultiBlockBesideRing, ``inline`` cases
       abort_all_halves and abort_multi_block

The reviewer also found that the case against two circulants of one layer
rests on the schedule model alone for BG1, whose column bound of 180 cycles
lies under the 185 allowed, and that 85 % check-node use on BG2 allows 115
cycles per iteration, not 116. The specification now says so.

HARQ buffer compression
-----------------------

One reviewer who had no part in the change read the requirements and the plan
with its section on HARQ buffer compression, in which a decode job keeps its
HARQ buffers at 5 or 4 bits per position. The plan was fixed for each finding.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 43
     - BG1 Zc 384 at 5 bits, beat 10 of a 248-beat fetch returns SLVERR. An
       expander that gives a group only when data arrives gives fewer than
       the 396 groups the combine pass needs, so the pass stalls with S
       held, the core's load never completes and every later job hangs.
     - high
     - The expander's group count comes from Ncb. It takes every beat
       delivered for the fetch up to the transfer's last beat and gives
       exactly ``ceil(Ncb/64)`` groups with the response, and the combiner
       applies the fetch-error rule to them.
     - ``harq_expand_tests.read_errors`` (first, middle and last beat at Ncb
       25,344, 9,421 and 100), ``test_rx_front.harq_fetch_errors_compressed``,
       ``top`` cases FetchErrorBeats and the fetch-error case of
       ``top_wide_harq_fmt_tests``, ``inline_harq_fmt.fetch_errors``
   * - 44
     - Ring 0's code block is in its combine pass with beats of its fetch
       still owed when ring 0 is aborted. Clearing the gearbox at the abort
       lets the owed beats land in ring 1's next code block, whose buffer is
       then combined with another process's entries, with no error.
     - high
     - A started combine pass runs to its end under abort, so its fetch is
       taken whole by its own code block. The gearboxes are emptied at the
       first beat of each transfer and by reset, never by an abort.
     - ``top`` case AbortDuringTransfer, ``inline_harq_fmt.abort_in_transfer``,
       ``test_rx_front.abort_compressed_transfers``, cover points
       ``cover_abort_expand_partial`` and ``cover_abort_compress_partial``,
       the gearbox-empty assertions of both units' checkers
   * - 45
     - BG1 rate 2/3 and BG2 rate 1/2 at Zc 64: redundancy versions 0 and 2
       cover disjoint positions, so no stored entry is expanded, added and
       compressed again, and the frame-error-rate budget measures one
       quantization only.
     - medium
     - The frame-error-rate case runs three transmissions with redundancy
       versions 0, 2 and 3, and the loss is measured after the second and
       the third. Version 3 wraps over version 0's positions.
     - ``make fer`` (HARQ case, on the evaluation seeds, which the tables
       were not chosen on)
   * - 46
     - A sum of 50 stored at 5 bits reads back as a level, so a check that
       each HARQ buffer equals the saturated sum fails at the first value
       that is not a level. A 4-bit process fetched at 8 bits uses the
       8-bit stride and writes past its allocation.
     - medium
     - The rule is bit equality with ``compress(sat8(expand(H) + S))`` in
       the packed layout. The specification states the allocation by format
       and what a mismatch does.
     - every HARQ buffer check of the ``rx_front``, ``top`` and ``inline``
       benches (packed bytes, zero bits after the last entry, untouched
       bytes up to the stride), and ``test_harq_model``

The reviewer also found that the plan left the HARQ address alignment and the
8-bit -128 rule unstated. Both were already in the specification, and the
plan now repeats them.

Layer skipping
--------------

One reviewer who had no part in the change read the requirements and the plan
with its section on layer skipping, in which each lane half leaves out the
layers of its code block that have settled. The plan was fixed for each
finding. The decoder cores do not implement skipping yet (see the known
issues), so the rows that need a core or top-level test name the model test
or the run that covers the rule today, and the core tests are still to be
written.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 47
     - BG1 rate 1/3 at Zc 384, 1 dB above the FER 1e-2 point. Every row from
       4 on has a degree-one parity column whose Q is its own channel LLR in
       every iteration, and 0 where it was not transmitted. Some of its 384
       lanes are always small, so no extension row settles, only the four
       core rows can be skipped, and at most about 9 % of the BG1 edges (7 %
       of BG2) are saved, under the 20 % budget.
     - high
     - The settled test leaves the degree-one edge out of the magnitude test
       (a flag in the schedule table, min2 when the index of min1 names that
       edge) and keeps it in the parity.
     - ``test_skip_model.test_untransmitted_degree_one``, the model's
       skipped-edge fraction at the budget point in ``make fer`` (skipping
       case), and the core's skip cases at Zc 2 to 384
       (``test_dec_core_skip_lanes64``, ``test_dec_core_skip_lanes384``),
       bit-exact with the model.
   * - 48
     - Half A skips layer L and half B does not, so L is issued with the
       writes of A off. The read of column c by layer M issues in the cycle in
       which the write of c by L is formed. A takes its posterior from memory,
       correctly, but a frame bypass that ignores the write enable rotates it
       by the difference of the shifts of M and L instead of the shift of M
       minus the own frame of A, so the result of A depends on B and on stall
       timing.
     - high
     - The frame bypass follows the condition of the forwarded posterior
       exactly: same half, write enable on, same hard-decision slot.
       Otherwise the frame table is read.
     - ``skip_beside_partner`` (``test_dec_core_skip_lanes64``), in which
       skipped rows have a later read stalled on their write, and the frame
       assertion of ``nrv_dec_skip_sva`` with ``skip_thr`` 0 in every core
       test.
   * - 49
     - Both code blocks settle layer L in iterations 2 and 3. With skipping
       allowed in any iteration after two settled ones, each skips L in its
       own iterations 4, 6 and 8. With the halves one iteration apart, L is
       never left out of the stream, so the saving depends on load timing and
       is capped at 25 % at any offset other than zero.
     - high
     - Skipping only in even iterations from 4 on, and a join that waits one
       stream iteration, only on an unmasked decoding partner, to keep both
       halves at the same iteration parity.
     - ``test_skip_model.test_skip_iterations`` for the even-iteration rule,
       ``skip_join_parity`` and ``skip_left_out`` in the core bench, and the
       budget case (``test_dec_core_skip_budget_lanes384``), which shows the
       halves two iterations apart (row 56).
   * - 50
     - BG1 rate 1/3 lies 0.222 dB (to 0.236) behind sum-product and BG2 rate
       1/5 0.284 dB (to 0.304). A skipping loss of up to 0.1 dB at the
       recommended threshold takes BG1 rate 1/3 past the 0.3 dB of the
       requirements.
     - medium
     - The loss is at most 0.05 dB on every code, and every code that meets
       the 0.3 dB gap with skipping off still meets it at the recommended
       value, which is set per base graph and may be 0.
     - ``make fer`` (skipping case, on the evaluation seeds, which the
       thresholds were not chosen on)
   * - 51
     - A half waits for a pool grant and is outside the halves latched at the
       first read of stream iteration s, while the other half leaves its
       settled layers out. The grant arrives before the first write of s,
       whose mask is taken at that write, so the half would run s with only
       the first and last layers and could be declared converged on them.
     - high
     - None needed. The write mask of a layer is the set of halves that read
       it, reduced by the halves whose code block has finished, so a half
       outside the latched halves never writes in that stream iteration and
       a grant takes effect at the next first read.
     - The assertion that a half's write enable implies it was latched at the
       first read (``nrv_dec_skip_sva``), and ``skip_masked_halves`` (pool
       wait beside a skipping partner).
   * - 52
     - A half at an even iteration from 4 on has its writes masked after its
       reads of stream iteration s (full hard-decision slots, a pause or an
       abort). Its layers drain with writes off and never update the settled
       state, so a pending mark that only the settled-state update clears
       holds the first edge of the same layer in s + 1 for ever.
     - high
     - A pending mark is also cleared at the layer's write start when that
       half's layer write enable is off, and the marks of a half are cleared
       when a code block joins it.
     - ``skip_masked_halves`` and ``skip_abort_and_pause`` in the core bench,
       and the hold-mark assertions of ``nrv_dec_skip_sva``.
   * - 53
     - ET off, 8 iterations. The last layer that holds systematic column 0
       is skipped in iteration 8 while an earlier layer with that column is
       processed, so the hard-decision slot holds the column in the earlier
       layer's frame. An output stage that rotates back by a frame fixed per
       graph fails the CRC of a code block that the model decodes correctly.
     - high
     - None needed. Every hard-decision write stores the own shift of its
       edge beside the signs, and the output stage rotates each column back
       by the stored shift.
     - ``skip_budget_bg1`` and ``skip_cycles_bg2`` at 384 lanes, which
       compare the hard decisions of every code block with the model.
   * - 54
     - The skip count of iteration t is reset at the first read of t + 1 or
       added at the decision of t. The reads of t + 1 start before the
       decision of t, so either the skips of t are lost or those of t + 1
       are counted with t, and twice when t + 1 is masked and repeated.
     - medium
     - Two counts per slot, one per iteration parity, as the convergence
       terms are. A count is cleared at the first read of an iteration of its
       parity and added to the code block's total at that iteration's
       decision with the half enabled.
     - ``done_skipped`` against the model's skip counts in every skip case
       of the core bench, and STAT_SKIPPED in ``test_top_skip_lanes64`` and
       ``test_inline_skip``.
   * - 55
     - BG2 with every middle layer left out, so a stream iteration issues
       rows 6 and 3 only. The decision of s - 1 rides the last write of row 3
       and could come after the first read of s + 1, which would then latch
       a half at an iteration it repeats.
     - medium
     - None needed. A stream iteration starts only after the decision of the
       stream iteration two before it, so at most two are open, and the
       first read of s + 1 takes its halves and iterations from a state that
       includes the decision of s - 1. ``scoreboard_stream`` proves the
       stream rules with stream iterations of 5 edges.
     - ``scoreboard_stream`` (at ``skip_thr`` 0) and
       ``skip_every_middle_layer``, whose stream iterations issue only the
       first and last layer.
   * - 56
     - At the budget point the second half's first code block finishes its
       load 396 cycles after the first, later than one 336-cycle stream
       iteration, so the halves run two iterations apart. Layers are then
       left out only when both code blocks skip them in the same stream
       iteration, which at this point, where nearly all skipping falls in
       iteration 8, almost never happens.
     - high (performance)
     - Not fixed in this version. Keeping the halves in the same iteration
       needs a new stream to wait for the partner's load, which costs a load
       time per stream. The miss is listed in the known issues with the
       measured figure.
     - ``test_dec_core_skip_budget_lanes384``, expected to miss: 0.11 %
       fewer cycles per code block against the model's 12.36 % of edges.
   * - 57
     - A stream iteration whose middle layers are all left out pays one
       bubble per left-out layer, 44 cycles on BG1 and 40 on BG2, 13 % and
       17 % of the stream iteration that skipping saves.
     - low (performance)
     - Not changed. One cycle per left-out layer is the architecture's
       limit, and a run of left-out layers found in one cycle needs a lookup
       of every position of the order at once.
     - ``skip_every_middle_layer`` in the core bench.
   * - 58
     - ET on, pool off. A code block changes a sign in its last allowed
       iteration but one, skips a layer in its last one and is clean there.
       The t - 1 window rejects convergence and no iteration follows, so the
       code block fails where it would have converged without skipping.
     - low
     - Not changed. The rule is that of the specification and the reference
       model, and the frame-error-rate study measures its cost with early
       termination on.
     - ``make fer`` (skipping case): no loss at the recommended threshold on
       any code.

Modules for layout
------------------

One reviewer who had no part in the change read the requirements and the
changed plan, in which the DMA engine's own logic moved into
``nrv_dma_arbiter`` and rate recovery was split into setup, gather, update and
drain modules, so that both can be laid out unit by unit. The reviewer's
budget argument assumed that a path from an input of a unit to one of its
outputs has no time left. The unit budgets leave it 40 % of the period
(840 ps) after the 30 % on either side, so rows 59 to 61 needed no change.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 59
     - Two read clients offer a burst in the same cycle with the AR stage
       free. Each channel's grant depends on the other's offer, so the grant
       runs from one channel through the arbiter into another in one cycle.
       The AW grant has the same shape.
     - high
     - Not changed. The grant is a path from the arbiter's inputs to its
       outputs, timed against 840 ps.
     - ``make pnr`` run of ``nrv_dma_arbiter`` (+361.1 ps at the slow
       corner on ``wr_burst_valid`` to ``wr_burst_grant``, 9 levels) and
       ``make synth`` of ``nrv_dma`` whole (+595.2 ps); the DMA unit tests
       and the 64-lane top tests passed on the split.
   * - 60
     - The order FIFO names client 3, the W register is full and WREADY
       rises. The W register reloads in that cycle, so WREADY reaches the
       client's buffer pop through the arbiter.
     - high
     - Not changed, as row 59.
     - As row 59.
   * - 61
     - A beat arrives with RID 2 and must reach channel 2 in the same cycle,
       through the arbiter's routing by ID. BID routing has the same shape.
     - high
     - Not changed, as row 59.
     - As row 59.
   * - 62
     - Code block B waits in setup while the last soft-buffer word of A is
       read. Taking B acts on all four rate-recovery modules in one cycle,
       and an abort of B's ring in exactly that cycle meets the take.
     - medium
     - Not changed. The split added and removed no register, so the take
       stays one cycle in every module, as a path between modules.
     - ``make synth`` of ``nrv_rx_front`` whole (+326.7 ps), and the
       rx_front unit tests and 64-lane top tests, which passed on the split.
       No test aims an abort at exactly the take cycle (known issues).
   * - 63
     - ``nrv_rate_recover_gather`` still has about 72,000 cells at 16 lanes,
       past 40,000, and its size does not shrink with the lane count.
     - medium
     - Not changed yet. It must be split again by rows before it can be laid
       out.
     - Known issues, "Rate-recovery gather too large to lay out".


Abort of a waiting command
--------------------------

One reviewer who had no part in the change read the requirements and the
changed plan, in which the dispatcher's command to rate recovery gained the
flag ``s_cmd_aborted``, the one field that may rise while a command waits.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 27 20

   * - Row
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 64
     - Code block 1 of a job on ring 1 waits in rate recovery, code block 2
       at the dispatcher's output. Rate recovery takes code block 2 in the
       cycle of an abort of ring 1, and the flag rises only in the next
       cycle, so the plan as written lets code block 2 run.
     - high
     - The plan now states once, at the command table, that rate recovery
       drops a command taken with the drop bit, with the flag or in the
       cycle of an abort of the ring in its tag. Rate recovery already did
       so in that cycle.
     - ``a_cmd_drop_taken`` in the rate-recovery checker, in every
       simulation, and ``top_wide_abort_tests.AbortFourBlockSweep`` and
       ``AbortTwoBlockPairSweep``. No test aims the abort at exactly the
       take cycle (known issues).
   * - 65
     - A job of two code blocks, both at iteration 3 of 8, is aborted. The
       interface specification said that every started code block runs its
       decoding to its end, while the cores end both at the next layer
       boundary.
     - medium
     - The specification now says that an abort of the ring can end the
       decoding of a started code block.
     - ``top_queue_abort_tests.AbortPhases`` and the 384-lane case
       AbortOnBothCores.
   * - 66
     - The section Rings calls the HARQ buffers of an aborted job undefined,
       while the code-block rule of section Memory ordering now also holds
       after an abort, so a model written from Rings alone checks nothing.
     - medium
     - Not changed. Both statements hold, and the code-block rule bounds
       which buffers an aborted job can write. The tests check that rule.
     - ``top_wide_abort_tests`` (lookaside, 384 lanes) and
       ``inline_abort_held`` (inline, ``make test-long``).
   * - 67
     - The handshake rule of the specification's conventions says that the
       payload is held while valid waits, which ``s_cmd_aborted`` breaks.
     - low
     - Not changed. The conventions govern the ports of the block, and
       ``s_cmd_aborted`` is inside it. The plan states its exception where
       the command is defined.
     - ``a_cmd_aborted_held`` and ``a_cmd_aborted_set`` in the dispatcher's
       checker, and the data-stable check of every other field.
   * - 68
     - The timing of the flag was written in three places of the plan with
       different words.
     - low
     - The timing is now given only at the command table.
     - None, a change to the documents alone.
