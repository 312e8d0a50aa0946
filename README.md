# Narva-LDPC

Narva-LDPC is a 5G NR LDPC codec subsystem for the Layer 1 accelerator of a
base-station distributed unit. It decodes uplink shared-channel transport
blocks with two 384-lane layered offset min-sum decoder cores and encodes
downlink ones with a quasi-cyclic encoder. Rate matching, rate recovery, HARQ
soft combining, a DMA engine and descriptor rings complete it. The RTL is
Verilog-2005 on one 450 MHz clock, with ASAP7 as the reference flow.

```
            AXI4-Lite                          AXI4 512-bit manager
               |                                      ^
       +-------v--------+   descriptors    +----------+-----------------------+
       | register file  |<---------------->|            DMA engine            |
       | and job queues |   records        +--+-----+------------------+---+--+
       +---+--------+---+                    |     |                  |   ^
   encode  |        | decode          TB in  |     | soft       HARQ  v   |  8, 5 or 4
   jobs    v        v jobs                   |     | bits         +-------+--+  bits an
                                             |     |              | expand,  |  entry
                                             |     |              | compress |
                                             |     |              +--+---^---+
                                             v     v                 v   |  8 bits
 +-----------+   +-----------+         +---------+ +-----------+  +--+---+---+
 | encode    |   | dispatch  |-------->| seg_tx, | | rate      |->| HARQ     |
 | control   |   | and TB    |         | encoder,| | recovery  |  | combine  |
 +-----------+   | params    |         | rate    | +-----------+  +----+-----+
                 +-----+-----+         | matcher |                     |
                       | order         +---------+          +----------+--------+
                       v                                    v                   v
                 +------------+    hard decisions    +-------------+     +-------------+
                 | reassembly |<---------------------| core 0      |     | core 1      |
                 | and CRC    |<--------------+      | half | half |     | half | half |
                 +------------+               |      |  A   |  B   |     |  A   |  B   |
                                              |      +-------------+     +------+------+
                                              |                                 |
                                              +---------------------------------+
                      layered min-sum, one scheduler and two lane halves per core
```

## Features

The status of each unit is listed under Results, and every gap is in
[doc/known_issues.rst](doc/known_issues.rst).

- Lookaside top `nrv_ldpc_lookaside_top`: eight descriptor rings with
  completion rings, priorities, abort and flush, and an interrupt line.
- Inline top `nrv_ldpc_inline_top`: soft bits on a 512-bit AXI4-Stream,
  decoded TBs on a 256-bit AXI4-Stream with a status sideband, and a
  command FIFO with abort and flush written over AXI4-Lite.
- Every DMA error is reported per job with its phase and AXI response code.
- Both base graphs and all 51 lifting sizes, segmentation with CRC24A, CRC16
  and CRC24B, fillers, limited-buffer rate matching, every redundancy version
  and Qm of 1, 2, 4, 6 and 8.
- Two circulants per cycle in each decoder core: two code blocks decode side
  by side in two lane halves under one layer scheduler, one circulant of
  each per cycle.
- Decoder cores with 6-bit channel LLRs, 9-bit posteriors, a programmable
  shift and offset, an offset adjustment per base-graph row, a min1
  correction that can be switched off per base graph, early termination and
  an iteration pool per TB.
- HARQ combining with saturating 8-bit sums and buffers held in memory at
  8, 5 or 4 bits a position, chosen per job (`harq_fmt`). An expander and a
  compressor on the combiner's memory side keep the combine pass and the
  decoder load at 8 bits, and over three transmissions the 5- and 4-bit
  level tables lose at most 0.014 dB and 0.051 dB at FER 1e-2.
- Layer skipping per job (`skip_thr`, 4 recommended on both graphs): each
  half skips, in even iterations from 4 on, a layer whose two previous
  processings were settled, and a core leaves a layer out of its issue
  stream when every half skips it. Decoded results never depend on the
  partner half or on timing, and STAT_SKIPPED and STAT_LEFT_OUT count the
  skips. The cycle saving at the budget point is missed (see known issues).

## Release 1.3

Release 1.3 adds the third item of the requirements' later work, layer
skipping, to release 1.2. A decode job sets `skip_thr` in its descriptor or
inline command, and each lane half of a core then skips, in even iterations
from 4 on, a layer whose two previous processings were settled. A core leaves
a layer out of its issue stream when every half skips it, and STAT_SKIPPED
and STAT_LEFT_OUT count the skips. The rules are in the specification
(section "Layer skipping"), and decoded results never depend on the partner
half or on timing. VERSION reads 0x00010300. The release checks and their
results, measured on the release 1.3 tree:

| Check | Result | Run by |
| --- | --- | --- |
| Lint, tests, coverage, elaboration, proofs and mutants | passed in 34.1 minutes on eight cores, beside layout runs: lint, test (162 passed, the budget case as its known miss), coverage (98.6 % lines, 99.3 % branches, 89 of 94 cover points, 5 waived), elab, mutants (52 rows: 43 killed, M03 and M05 waived, 7 proved by eqy) and the proofs | `make ci`, run as `bash .ci/run` in a clean clone with an empty `HOME` |
| Long tests | 7 passed on two workers in 1,868 s beside other runs | `make test-long` |
| Synthesis of both tops at 384 lanes, slow corner | every run with positive slack and total negative slack 0 (figures under Results) | `make synth` |
| Layout of every unit of both tops at 16 lanes and the assembled decoder core | failed: 16 of the 27 unit runs made, each routed with 0 DRC violations and every net routed, with no negative slack at either corner, and the assembled core +11.3 ps of hold at the fast corner and +16.3 ps between units; the other runs were not made and the rate-recovery gather does not fit the machine (see known issues) | `make pnr` |
| Core tests on the routed netlists from X | passed on the four routed netlists and on the 16-lane RTL | `make gate` |
| Frame-error-rate loss of layer skipping at `skip_thr` 4 | 0.000 dB on all four codes, every gap to sum-product unchanged | `make fer`, skipping case |
| Fixed-point FER gap to sum-product and the HARQ format case | not run again, because the model's decoder with skipping off is unchanged since release 1.0 and its HARQ formats since release 1.2 | `make fer` |

The cycle saving that the microarchitecture budgets for skipping at the
core's budget point is missed (0.11 % against at least 20 %), and the
reason is in [doc/known_issues.rst](doc/known_issues.rst).

Release 1.2 added HARQ buffer compression to 5 and 4 bits and read VERSION
0x00010200, release 1.1 two circulants per cycle in each decoder core
(0x00010100), and release 1.0 one circulant per cycle in each core
(0x00010000).

## Documents

| Document | Contents |
| --- | --- |
| [doc/interface.rst](doc/interface.rst) | ports, registers, descriptors, records, limits, ordering, reset |
| [doc/architecture.rst](doc/architecture.rst) | units, internal interfaces and the decoding algorithm |
| [doc/design_review.rst](doc/design_review.rst) | review findings and the tests that cover them |
| [doc/known_issues.rst](doc/known_issues.rst) | failing tests, missed targets, missing features |
| [include/nrv_ldpc_regs.h](include/nrv_ldpc_regs.h) | C register header |

## Running

The test command is:

```
make ci
```

It runs lint, test, coverage, elab, formal and mutants. The steps run one
after another (lint, elab, test, coverage, mutants), and each uses every core.
The proofs start first and run beside them at the lowest priority, in a
process session of their own, so they take only the cores that a step leaves
idle and finish on every core at the end. Each step, each elaboration and
each proof reports its wall and processor time, and the run closes with the
total. It needs Verilator, slang, Yosys, SymbiYosys and eqy on the path and
the Python packages of `dv/requirements.txt`, which `.ci/run` installs (with
make and ccache) before it runs the command. Test builds that share a top and
a lane count are built once, and their C++ is compiled at `-O1` through
ccache, without dead-store elimination (`-fno-tree-dse`), which took about
two thirds of the compile time of the large models and gained their
simulation nothing. The models of the tops, the core, `rx_front` and
`enc_path` are compiled in several files with a precompiled header. Every
other unit model is compiled as one file, because its two precompiled headers
cost more than the model.

The 384-lane builds of the two tops count no line coverage and are compiled
at `-O0`, which brings each from about 17 to about 7 processor minutes. Their
RTL lines are counted by the 64-lane top builds and by the 384-lane core build.
The 384-lane lookaside build still counts cover points, because the DMA write
clients reach 16 bursts in flight only at lifting sizes above 64. The core
build keeps its line coverage because the decoder input takes a column wider
than one 64-LLR beat only above 64 lanes. Mutants are built without
coverage at `-O1`, one make job each, and run side by side, each against the
test named in its row of `dv/mutants/mutants.tsv`. ccache leaves only the
files that a mutated line changes to compile, and the simulation of a mutant
stops at the first cocotb test that fails, because that failure already
kills it.

`make elab` reads both builds at 128 lanes (`LANES_ELAB`). Every generate
branch that the 384-lane build selects is also built there, and a decoder
column spans more than one input beat, as at 384 lanes. Each build takes about
65 processor seconds at 128 lanes, against 320 to 460 at 384 lanes on the same
loaded machine. Four broken copies of the RTL each failed the 128-lane run: a
latch in the lane-count-dependent shift branch of `nrv_cyclic_shift`, a loop
from the shell's reset input through `port_enable` back into the lookaside
top, an undriven net in the per-lane loop of the datapath and a second driver
in the decode path.

The CI figures under Results come from `bash .ci/run` in a clean clone with an
empty `HOME` and compiler cache on an eight-core machine that ran nothing else,
once pinned with `taskset` to cores 0 and 1 and once on all eight cores. The
packages were already installed on that machine, so a fresh one adds the
time of `apt-get` and `pip`. The eight-core run was made before the eqy
proofs of M47, M49 and M50 were cut down to the logic their rows change,
which took those three proofs from about 1,450 to 72 processor seconds.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make ci` | lint, test, coverage, elab, formal and mutants |
| `make test` | every unit and top-level cocotb test and the model checks, on fixed seeds, writing coverage data |
| `make test-long` | the 16-bit ring index wrap (about a million cycles), the inline top's multi-block cases, which need their own 384-lane build, and the lookaside 384-lane HARQ format module and throughput cases with 5- and 4-bit buffers, left out of `make test` to shorten CI on two cores |
| `make elab` | Yosys reads each build at 128 lanes and fails on latches, loops, undriven or multiply driven nets |
| `make formal` | SymbiYosys proofs, side by side |
| `make mutants` | one-line RTL mutants (deliberate test bugs on copies) against the tests that should catch them |
| `make coverage` | line, branch and cover-point coverage from the data that `make test` wrote |
| `make fer` | frame error rate of the fixed-point model against layered sum-product and py3gpp's decoder, the HARQ format case and the layer-skipping case |
| `make synth` | synthesis of every unit and of the glue of both tops at 384 lanes, timed at the slow corner, failing on negative slack |
| `make pnr` | the OpenROAD flow on every unit of both tops at a reduced lane count (`LANES_PNR`, 16 by default), the decoder core, the DMA engine and rate recovery unit by unit, and a timing report of the core assembled from its units |
| `make gate` | the core tests in Icarus on the core glue with every unit replaced by its routed netlist, including a reset from X |

## Results

Each figure was measured by the test or target named next to it. Targets are
those of the requirements. Decode throughput counts decoded information bits
(the A bits of each TB, without CRC), and the core figures count the 8,448
bits of a BG1 code block.

| Figure | Measured | Target | Measured by |
| --- | --- | --- | --- |
| Core, BG1 Zc 384, cycles per stream iteration, both halves decoding | 336 (94.0 % check-node use in each half) | at most 371 (85 %) | `dec_core` test_dec_core_lanes384, perf_bg1 |
| Core, BG2 Zc 384, cycles per stream iteration, both halves decoding | 229 (86.0 % in each half), core rows last | at most 231 (85 %) | `dec_core` test_dec_core_lanes384, perf_bg2 |
| Core, BG1 Zc 384, 8 iterations, early termination off, blocks back to back in both halves | 1,344 cycles per 8,448-bit block in steady state, 2.83 Gb/s at 450 MHz | at most 1,900 cycles (2.0 Gb/s) | `dec_core` test_dec_core_lanes384, perf_bg1 |
| Core, BG2 Zc 384, the same | 916 cycles per block | | `dec_core` test_dec_core_lanes384, perf_bg2 |
| Lookaside decode, both cores, HARQ fetch and write-back, BG1 Zc 384, 8 iterations, 20-cycle memory | 12.21 bits per cycle in steady state (5.49 Gb/s at 450 MHz) with 8-, 5- and 4-bit buffers alike, limited by the cores | at least 8.0 (3.6 Gb/s) with every format | `top` test_top_lanes384, Throughput, Throughput5Bit, Throughput4Bit |
| The same with DDR-like memory (reads 100 to 200 cycles, ready 80 %) | 4.66 bits per cycle in steady state (2.10 Gb/s) with 8-bit buffers, 6.28 with 5-bit and 6.80 with 4-bit, limited by the soft-bit read and rate recovery | at least 4.0 (1.8 Gb/s) with every format | `top` test_top_lanes384, ThroughputDdr, ThroughputDdr5Bit, ThroughputDdr4Bit |
| HARQ traffic per BG1 Zc 384 code block (Ncb = 25,344) | 396, 248 and 198 beats each way with 8-, 5- and 4-bit buffers | 396, 248, 198 | `top` test_top_lanes384, throughput cases |
| Lookaside decode of single-block jobs back to back, BG1 Zc 384, HARQ on with zeroed buffers, early termination on, 20-cycle memory | 13.90 bits per cycle, limited by the read channel | | `top` test_top_lanes384, SingleBlockStream |
| Rate recovery and combine, BG1 Zc 384, E = Ncb, HARQ on | 820 cycles per code block with 8-, 5- and 4-bit buffers | about (E + N)/64 plus two latencies (832), and no cycles added by a format | `rx_front` throughput_bg1_zc384 |
| HARQ expander and compressor, Ncb = 25,344 | one 64-entry group a cycle in every format (396 groups in 396 cycles) | one group a cycle | `harq_gearbox` full_rate |
| Encoder, BG1 Zc 384 | 322 cycles per code block | one circulant a cycle | `encoder` |
| Rate matcher, E = 25,344, Qm 2 | 411 cycles per code block | | `rate_match` |
| DMA engine | 16 reads and 16 writes in flight, 0.97 read and 0.96 write beats a cycle | 16 and 16 | `dma` |
| DMA at the lookaside top, 64 lanes | 16 reads and 16 writes in flight over all clients | 16 and 16 | `top` top_cover_tests, ClientLatency |
| DMA write clients at the lookaside top, 384 lanes, write responses held | 16 bursts in flight for the HARQ write-back, decoded-TB and coded-bit clients | 16 | `top` test_top_lanes384, ClientWrites |
| Coverage of `make test` | 98.6 % of lines, 99.2 % of branches, 89 of 94 cover points hit and 5 per-client DMA points waived as capped by the design | 90 %, 90 %, every point | `make coverage` |
| Fixed-point FER gap at 1e-2 to layered sum-product, Zc 64, QPSK, recommended shift, offset and adjustment tables, min1 correction on (95 % interval) | BG1 R 1/3: 0.222 dB (0.209 to 0.236), BG1 R 2/3: 0.117 dB (0.101 to 0.135), BG2 R 1/5: 0.284 dB (0.261 to 0.304) and 0.295 dB (0.286 to 0.304) with 400 frame errors, BG2 R 1/2: 0.132 dB (0.112 to 0.158) | at most 0.3 dB, missed by the upper end of the BG2 R 1/5 interval | `make fer` run as `python3 dv/fer.py --workers 4` (17 minutes on four workers on a loaded machine), BG2 R 1/5 again with `--codes "BG2 R=1/5" --errors 400 --max-frames 100000` |
| Fixed-point FER gap to py3gpp's decoder (plain min-sum) | the model is 0.74 to 1.40 dB better on all four codes | | `make fer` |
| FER loss at 1e-2 of 5- and 4-bit HARQ buffers against 8-bit ones, three transmissions (rv 0, 2, 3), BG1 R 2/3 and BG2 R 1/2 per transmission, Zc 64, QPSK (95 % interval) | 5 bits: at most 0.014 dB (upper ends at most 0.024 dB); 4 bits: at most 0.051 dB (upper ends at most 0.063 dB), after the second and the third transmission | at most 0.1 dB (5 bits) and 0.3 dB (4 bits) | `make fer` HARQ case, run as `python3 dv/fer.py --harq-only --workers 3` (2,330 processor seconds) |
| FER loss at 1e-2 of layer skipping in the reference model, `skip_thr` 4 on both graphs, early termination on, Zc 64, QPSK (95 % interval) | 0.000 dB (0.000 to 0.000) on all four codes, every gap to sum-product unchanged | at most 0.05 dB, and no code newly past 0.3 dB | `make fer` skipping case, run as `python3 dv/fer.py --skip-only --workers 2` (1,301 processor seconds beside layout runs) |
| Edges skipped by the reference model at the core's skipping budget point (BG1 R 1/3, Zc 384, 8 iterations, early termination off, 1 dB above the FER 1e-2 point) | 12.19 % at `skip_thr` 4, 12.50 % at 1 (BG2 R 1/5: 12.18 %); with early termination on, skipping adds 5.09 % to the edges processed | at least 20 % fewer core cycles (missed, see known issues) | `python3 dv/fer.py --skip-budget`, with and without `--skip-thr 1` |
| Core cycles per code block at the skipping budget point (BG1 R 1/3, Zc 384, 8 iterations, early termination off, back to back in both halves), `skip_thr` 4 against 0 | 1,342.5 against 1,344.0, 0.11 % fewer (5.08 % counting the last block, which runs alone), model 12.36 % of the edges skipped on the same frames; BG2 R 1/5: 916.0 against 916.0 (model 11.50 %) | at least 20 % fewer (missed, see known issues) | `dec_core` test_dec_core_skip_budget_lanes384, skip_budget_bg1 and skip_cycles_bg2 |
| Decoder core of two halves at 384 lanes before placement, slow corner | lane half `nrv_dec_half` +686.1 ps (257,944 cells, 191 macros, check-node lanes as timing models), core glue with the scheduler and output stage +534.6 ps (98,527 cells, 14 macros, both halves as timing models), total negative slack 0; check-node lane `nrv_dec_cnu` +180.1 ps against the unit port budget (1,047 cells); 188 half inputs that drive 9 to 15 macro pins exceed the slew limit from the driving cell of the constraints | 2,222 ps | `make synth` |
| Decode-path units and the decode-path glue at 384 lanes, before placement, slow corner | `nrv_iter_pool` +154.1 ps, `nrv_reassembly` +349.0 ps, `nrv_dispatch` +538.5 ps (28,182 cells), `nrv_rx_front` with the HARQ expander and compressor +367.3 ps (203,102 cells), `nrv_dec_path` +447.3 ps (not run again after the abort flag was added), total negative slack 0 | 2,222 ps | `make synth` (`nrv_dispatch` and `nrv_rx_front` as `make synth UNITS="nrv_dispatch nrv_rx_front" GLUE=`) |
| Every other unit at 384 lanes, and both shells and both tops with every unit's own timing model, before placement, slow corner | positive slack, +189.8 ps (`nrv_job_queue`) to +1,012.1 ps (`nrv_regfile` of the inline build), total negative slack 0; `nrv_regfile` +979.0 ps (14,700 cells), inline build 19,631 cells, `nrv_inline_in` +318.2 ps, `nrv_inline_out` +504.8 ps, both shells +444.0 ps, lookaside top +676.6 ps, inline top +331.0 ps | 2,222 ps | `make synth` (34 minutes with three runs at a time beside layout runs) |
| Decoder core at 64 lanes before placement, slow corner | +503.9 ps slack, 131,748 cells and 34 macros, on an earlier version's RTL (before the min1 correction) | 2,222 ps | `make synth` flow with `LANES=64` |
| Units at 16 lanes after layout, ports timed from the clock of the register or macro behind them | 16 of 27 unit runs made (`nrv_dec_input`, `nrv_layer_sched`, `nrv_dec_datapath`, `nrv_dec_output`, `nrv_iter_pool`, `nrv_dispatch`, `nrv_reassembly`, `nrv_harq_expand`, `nrv_harq_compress`, `nrv_tb_params`, `nrv_seg_tx`, `nrv_dma_arbiter`, `nrv_cmd_fifo`, `nrv_inline_in`, `nrv_inline_out`, `nrv_rate_recover_setup`), each routed with 0 DRC violations and every net routed; worst slack over them WC setup +148.3 ps (`nrv_iter_pool`), WC hold +30.5 ps (`nrv_harq_expand`), BC setup +527.7 ps (`nrv_iter_pool`), BC hold +0.6 ps (`nrv_inline_in`); the other runs not made (see known issues) | 2,222 ps, hold met, every unit laid out | `make pnr` unit runs, reported by `make -C syn pnr-report` |
| Two-half decoder core at 16 lanes assembled from its routed units (one scheduler, one output unit, an input unit and a datapath per half), balance chains sized from the measured latencies, unit medians within 4.0 ps at the fast corner | WC setup +352.6 ps, WC hold +51.8 ps, BC setup +665.2 ps, BC hold +11.3 ps; hold between every pair of units at least +16.3 ps after the launching unit's clock lead | 2,222 ps, at least 10 ps of hold | `make -C syn pnr-core` over the four unit runs, checked by the `make pnr` summary |
| Core tests on the four routed netlists of the two-half core from X | passed, netlist core from X and 16-lane RTL, in 591 s for both runs | pass | `make gate` |
| Long tests (16-bit ring index wrap, inline 384-lane multi-block cases, lookaside 384-lane HARQ formats and throughput with 5- and 4-bit buffers) | 7 passed in 1,868 s of wall time on two workers beside other runs, on the release 1.3 tree | pass | `make test-long`, run as `pytest -m long -n 2` |
| CI on two cores | not shown on an idle machine. The previous version's tree (before the layout changes and the split of the DMA engine and rate recovery) passed `bash .ci/run` in a clean clone with an empty `HOME`, pinned to two cores, in 6,839 s (114.0 minutes, 13,630 s of processor time) while other runs used the other cores: lint 212 s, elab 88 s (164 s of processor time, at 128 lanes), test 4,112 s (7,790 s of processor time, against 3,281 s on the idle machine of the last idle figure), coverage 10 s, mutants 1,185 s, proofs 2,988 s of processor time beside them. The last idle figure, on an earlier tree, is 64.0 minutes | at most an hour on two cores (missed, see known issues) | `make ci` run as `taskset -c 2,3 bash .ci/run` |
| CI on eight cores | 34.1 minutes for `make ci` (2,049 s of wall time, 10,438 s of processor time) beside layout runs: lint 100 s, elab 76 s, test 1,524 s, coverage 8 s, mutants 339 s, proofs 1,631 s beside them | | `make ci` run as `bash .ci/run` |

`make pnr` lays out every unit of both tops at 16 lanes from the same
configuration and constraints as the full design. Blocks past 40,000 cells
are laid out unit by unit: the decoder core as its input unit, scheduler,
datapath and output unit (the whole 16-lane core ran out of memory in
detailed routing), the DMA engine as its arbiter and its read and write
channels, and rate recovery as its setup, gather, update and drain modules.
The two-half core is then timed as a whole from its glue and six unit
instances, an input unit and a datapath in each half, with every unit's
clock brought to one latency by balance cells ahead of its clock pin.
`make gate` runs the core tests on that core in Icarus with every unit
replaced by its routed netlist. `make synth` synthesizes each unit at 384
lanes and then the glue levels with the units as timing models, because a
flat run of a whole top does not finish in reasonable time. The
frame-error-rate gap on BG2 rate 1/5 and the other open points are listed in
[doc/known_issues.rst](doc/known_issues.rst).
See [syn/README.md](syn/README.md) for the synthesis and layout figures.
