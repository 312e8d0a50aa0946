# Synthesis and layout

The design is synthesized and laid out with OpenROAD-flow-scripts on the ASAP7
PDK. One flow configuration (`config.mk`) and one constraint file
(`constraint.sdc`) serve every run, and each run selects its top module and
lane count (`NRV_LANES`) from the make command line. The RAM wrappers are built
with `NRV_ASAP7_MACROS`, so every array over 4,096 bits is placed as a
fakeram or fakeregfile macro. Timing is checked with OpenSTA by
`sta_report.tcl`.

## Running

You start both runs from the top-level Makefile. Set `FLOW_HOME` if the flow is
not installed in `/opt/orfs/flow`.

| Command | Run | Output in `build/syn/` |
| --- | --- | --- |
| `make synth` | every unit and every level above the units of both tops at 384 lanes, synthesized and timed at the slow corner | `synth/summary.rpt`, `synth/<run>_384_synth.rpt` |
| `make synth UNITS="nrv_job_queue" GLUE=` | one unit again | `synth/nrv_job_queue_384_synth.rpt` |
| `make pnr` | every unit of both tops at 16 lanes through the full flow, each timed at both corners, and the decoder core assembled from its routed units | `pnr/summary_16.rpt`, `pnr/<unit>_16_final.rpt`, `pnr/nrv_dec_core_16_core.rpt` |
| `make pnr LANES_PNR=32` | the same units at 32 lanes | `pnr/summary_32.rpt` |
| `make -C syn pnr/<unit>_16_final.rpt` with the path under `build/syn/`, for example `make -C syn $PWD/build/syn/pnr/nrv_iter_pool_16_final.rpt` | one unit | `pnr/nrv_iter_pool_16_final.rpt` |
| `make -C syn pnr-core` | the assembled core again, from the finished runs of its units | `pnr/nrv_dec_core_16_core.rpt` |
| `make -C syn pnr-report` | the unit reports, the assembled core and the summary again, from the finished runs | `pnr/summary_16.rpt` |
| `make -C syn pnr-report STAGE=synth` | the timing reports of the unit netlists before placement | `pnr/<unit>_16_synth.rpt` |
| `make gate` | the core tests on the core with its routed units in Icarus, and the same tests on the 16-lane RTL | `gate/dec_core_16`, `sim/dec_core_tb_16` |

Each report begins with the cell count, the area, the number of untimed
endpoints, the timing models it read, and one line per corner and check,
which gives the worst slack, the total negative slack and the start, end and
logic depth of the worst path. The 40 worst endpoints, the five worst paths in
full, the slew and capacitance violators, the driver of each violating net
(register, logic or unit, with its loads and macro pins) and the nets with
more than 256 loads follow. `make synth` ends with `summary.rpt`, one line
per run, followed by the number of violating drivers in each run. It fails when a report is missing, when a
header line does not parse, and when any endpoint of any run is untimed. Flow
logs and layouts are in `synth/logs`, `pnr/logs` and `pnr/results`.

A layout report adds the median clock latency at the register and macro
pins at both corners, the routed wire length and the router's DRC count, the
number of unrouted signal nets (counted by OpenROAD in `6_final.odb`), and the
run time and peak memory taken from the flow's stage logs. The core is also
timed as a whole in `nrv_dec_core_16_core.rpt`, from its own glue netlist and
the six routed unit instances, each with its own clock tree and parasitics,
against the ports of the core. That report adds the clock latency of every
unit instance and the worst hold path from each unit into each other at
both corners. `summary_16.rpt` holds one line per unit and one for the core.
It fails when a report is missing, when a line does not parse, and on any
DRC violation, unrouted net, untimed endpoint, negative setup or hold slack
at either corner, or hold slack under 10 ps in the assembled core or between
two of its units (see "The assembled core"). `make -C syn pnr-report` reads
the finished runs again without running the flow.

A unit layout takes 27 to 105 minutes with one to four threads (see "Running
the layouts" for the order and the memory). The flow continues a run from its
last finished stage, and it does not notice a change of `config.mk`, so you
must delete a run's folders under `pnr/` before you lay it out again with
other settings. You should start `make pnr` on its own copy of the tree and
pass the copy with `NRV_ROOT`, for example
`make -C syn pnr NRV_ROOT=$PWD/build/syn/snapshot`.

## Netlist checks

`make gate` builds the decoder core in Icarus from its own RTL glue
(`nrv_dec_core.v` and the lane half `nrv_dec_half.v`) with each of the four
units replaced by its routed netlist (`6_final.v`), and runs
`dv/gate/test_gate.py` on it. Both halves instantiate the same input and
datapath netlist. It fails when a netlist
is missing. The netlists are simulated with the PDK's RVT cell models and
`empty.v`, and with the macro and flip-flop models in `dv/gate/`. The
platform's macro models do not match the macro views. Its flip-flop models
update their output as soon as the clock edge reaches them, so in a
zero-delay simulation a flip-flop late on the clock tree could already see
the new value of an earlier one. The models in `dv/gate/` update with a
nonblocking assignment instead. Every flip-flop, every macro word and every
macro read output starts unknown (X). A macro access with an unknown enable
makes the addressed word or the read output unknown, and a write that may
happen at an unknown address makes every word unknown. The test copies each
netlist into `build/gate/dec_core_16` and declares the parameters that the
core or the half passes to the unit (`LANES` and the port copy counts), which
the netlist no longer has.

| Test | Check |
| --- | --- |
| `reset_from_x` | every valid and ready output is low at the end of reset, and every control output (`s_load_ready`, `load_free`, `hd_free`, `core_idle`, `stream_bg2`, `stream_zc`, `pool_req_valid`, `done_valid`, `m_hd_valid`) is 0 or 1 at the end of reset and in each of the 40 cycles after it, with the data inputs left unknown |
| `blocks` | six code blocks that change graph, Zc, shift and fillers, back to back and with the output held back, checked bit for bit against the reference model, with every control output known in every cycle |
| `joins` | a BG2 Zc 16 code block joins a running stream in stream iteration 3 and a BG1 Zc 5 one in stream iteration 2, in the other half, each shown at the ports by its load during the other block's decode and by done pulses that fall in one stream iteration |
| `stream_changes` | a BG2 code block loaded beside a running BG1 stream, then a Zc 10 one beside the BG2 stream, each waiting for the running stream to end, shown by its done pulse at least all its iterations but the first after the old block's |

No unit has a gate-level test of its own. Each is driven through the core
by the same stimulus and checked through the core's ports. The RTL bench also
follows the scheduler's write-back, so it checks the posterior writes of each
converged block against the parity checks, counts the writes of every
iteration and records each join and stream change. Those nets are inside the
scheduler and datapath netlists, so on the netlist every block is checked by
its hard decisions, tag, iteration count, convergence and result word against
the model, and the joins and stream changes are shown by port timing alone.
The iteration counts of those tests are fixed (early termination off), so
two done pulses in one stream iteration place the join exactly.

The same test module also runs on the RTL at the lane count of the layout, so
the netlist and the RTL see the same stimulus and the same model check. The
RTL run is built with Verilator, whose memories never hold X, so only the
netlist run shows whether a word that was never written reaches an output.

In its first iteration the core reads memory words that were never written,
and each is discarded before it can change a result:

| Memory | Read of a word never written | Discarded by |
| --- | --- | --- |
| Sign memory | old message sign of a layer not yet written in the block | the layer-written flag, which clears the sign |
| Minimum memory | old minima of a layer not yet written in the block | the layer-written flag, which zeroes the word |
| Posterior memory | the read port reads in every cycle that the issue stage holds an edge, also for a first read from the input buffer | the shifter input select |
| Q buffer | a read in the cycle that its slot is written returns the old word | the Q-buffer bypass select |

Without that clear, the unknown sign reaches the convergence flag
(`done_converged` is X when the first block completes) on the netlist, and the
`blocks` test fails.

## Constraints

| Constraint | Value |
| --- | --- |
| Clock `clk` | 2222 ps (450 MHz) |
| Clock uncertainty | 50 ps for setup, 20 ps for hold |
| Input delay, maximum and minimum | 666.6 ps (30 % of the period) and 0 ps, from the clock pin of the first macro or register that the input reaches |
| Output delay, maximum and minimum | 666.6 ps and -10 ps, from the clock pin of the first register that launches the output |
| Input drive | a `BUFx2_ASAP7_75t_R` on every input but `clk` |
| Output load | 2 fF on every output |
| Corners | WC (SS, 100 C) for setup, WC and BC (FF, 25 C) after layout |

The same input and output budgets apply to each unit when it is synthesized on
its own, so a path that crosses from one unit into the next has 30 % of the
cycle on either side. A combinational path from an input to an output of a
unit has 840 ps.

A port of a unit faces the registers and macros of a neighbouring unit, and
the level above the units balances their clocks to one latency (see "The
assembled core"). Each port is therefore timed from the arrival of the clock
at the register or macro behind it (`-reference_pin`), which follows the
clock tree at every corner. With a minimum input delay of 0 from that pin,
the driving register is given no clock-to-output delay at all, and the skew
that balancing leaves between units is covered by the 20 ps of hold
uncertainty and checked in the assembled core. An output must stay stable
for the hold time of the capturing flip-flop (about 9 ps at the fast
corner), so its minimum output delay is -10 ps from the clock of the
register that launches it. OpenSTA keeps one reference pin per port, so the
maximum delays use the same pin.

An input is referenced to the first macro it reaches in name order, and only
when it reaches no macro to the first register, because the macros of a
unit can sit later on its clock tree than its registers. A two-port macro is
referenced to its write clock, which shares one net with its read clock. An
output that no register launches takes the reference of the first input that
reaches it, and a port that reaches no register or macro is timed from the
clock edge. At 16 lanes the datapath has 58 inputs referenced to a macro and
173 to a register.

Before placement, paths from `rst_n` are not timed. The reset net has no
buffer tree until placement, and its fanout delay would hide the data
paths. After layout every path is timed.

## Full-size synthesis

A flat synthesis of the whole lookaside top (about two million cells) was
still in its first optimization passes after 20 minutes on a shared eight-core
machine and was stopped. `make synth` therefore builds each top from the
bottom up, from the same configuration.

1. Each unit is synthesized on its own at 384 lanes and timed with the port
   budgets of `constraint.sdc`. The units are `nrv_dec_cnu` (one check-node
   lane), `nrv_dec_half` (one lane half of a core), `nrv_dec_core` (the
   scheduler, the output stage and the glue of two halves), `nrv_rx_front`, `nrv_dispatch`, `nrv_iter_pool`,
   `nrv_reassembly`, `nrv_enc_path`, `nrv_dma`, `nrv_job_queue`,
   `nrv_regfile` in both builds (`nrv_regfile_inline` has `ENCODER` 0 and
   `INLINE` 1), `nrv_cmd_fifo`, `nrv_inline_in` and `nrv_inline_out`.
2. OpenSTA writes a Liberty timing model of every run (`write_timing_model`,
   in `synth/models`). It holds the setup arcs from each input, the delays
   from the clock to each output and the combinational arcs from inputs to
   outputs, with output delays as a function of load.
3. The levels above the units, `nrv_dec_path`, `nrv_sys_shell` in both
   builds, `nrv_ldpc_lookaside_top` and `nrv_ldpc_inline_top`, are synthesized with their units as black boxes
   and timed with the units' models in their place. A path that leaves one
   unit, passes the glue and enters another is therefore timed end to end
   with the delays of both units. A lane half reads the model of its
   check-node lane in the same way, once per lane, and the core reads the
   model of the half twice.

Every register of both builds is timed in exactly one run, and every unit
boundary is timed in the run of the level above it. A unit is not optimized
across its boundary.

`UNITS` and `GLUE` select the runs that are synthesized again. A run that
you leave out keeps the report and model of its last run, so you can
synthesize one unit and the levels above it without the units beside and
below it, for example:

```
make synth UNITS="nrv_dma" GLUE="nrv_sys_shell nrv_sys_shell_inline nrv_ldpc_lookaside_top nrv_ldpc_inline_top"
```

A level above a unit reads whatever model that unit's last run wrote, so you
must run every unit that a change touches before the levels above it.
`summary.rpt` always lists every run of both tops, and the run stops when a
model or report that it needs has never been written.

Yosys infers the two-column assembly register of `nrv_dec_input` as a memory
of 2 x 2304 bits at 384 lanes. It maps to flip-flops, and `config.mk` raises
the flow's memory limit to 4,608 bits to accept it.

## Layout

`make pnr` takes every unit of both tops through the OpenROAD flow at 16
lanes (`LANES_PNR`), from the same configuration and constraint file as
`make synth`. The units that have a lane parameter (those of the decoder
core, the encoder, the parameter derivation, the register file and two of
rate recovery) are built at 16 lanes. Every other unit has nothing that
depends on the lanes and is laid out at its full size. A block past 40,000 cells is
laid out unit by unit:

| Block | Cells at 16 lanes | Laid out as |
| --- | --- | --- |
| Decoder core | about 111,000 in two halves | `nrv_dec_input` and `nrv_dec_datapath` (once for both halves), `nrv_layer_sched`, `nrv_dec_output`, then timed as a whole (see "The assembled core") |
| DMA engine | about 239,600 | `nrv_dma_arbiter`, `nrv_dma_rd_chan` and `nrv_dma_wr_chan` (once for their four instances each) |
| Rate recovery | about 123,000 | `nrv_rate_recover_setup`, `nrv_rate_recover_gather`, `nrv_rate_recover_update` and `nrv_rate_recover_drain` |

The job queue (42,212 cells) and the HARQ combiner (43,057) are a little
past 40,000 and are laid out whole, as is every other unit. The 384-lane core
of two halves (about 1.4 million cells and 396 macros) cannot be routed on
these machines. The whole one-stream core of release 1.0 at 16 lanes (about
67,000 cells and 12 macros) did not route either: its detailed router grew to
18.3 GB at 20 % of its first pass with two threads and was stopped by the
kernel.

The levels above the units hold little logic of their own and are not laid
out. They are the job hand-off and client control of the encode path
(`nrv_enc_path`, about 5,400 cells besides its units), the glue of
`nrv_rx_front` (about 500), the job counter and statistics of `nrv_dec_path`
(about 600), the shells and the tops. `make synth` times each of them with
the timing models of its units, and the core's glue is timed with its routed
units. Each unit boundary is timed against the port delays of
`constraint.sdc`, the same budget that every unit has in `make synth`, and
no unit is optimized across its boundary.

| Unit | Contents | Lanes | Cells after synthesis | Macros |
| --- | --- | --- | --- | --- |
| `nrv_dec_input` | input buffer RAM and column assembly of one core half | 16 | 16,520 | 2 |
| `nrv_layer_sched` | layer scheduler with its ROMs, scoreboard and one code-block control per half | 16 | 49,750 | 0 |
| `nrv_dec_datapath` | posterior, minimum, sign and Q memories, check nodes and shift network of one half | 16 | 21,147 | 10 |
| `nrv_dec_output` | hard-decision slots of both halves, load-order FIFO and 1-bit rotator | 16 | 22,452 | 0 |
| `nrv_dispatch` | decode-job dispatcher with its parameter derivation | none | 28,617 | 0 |
| `nrv_iter_pool` | iteration pool | none | 6,659 | 0 |
| `nrv_reassembly` | code-block retirement, receive CRC and decode completion | none | 11,291 | 0 |
| `nrv_rate_recover_setup` | rate-recovery command setup | none | 3,773 | 0 |
| `nrv_rate_recover_gather` | input realignment and de-interleaving row gather | none | 72,359 | 0 |
| `nrv_rate_recover_update` | run walker and soft-buffer read-modify-write | 16 | 26,102 | 0 |
| `nrv_rate_recover_drain` | code-block control and drain in circular-buffer order | 16 | 20,591 | 0 |
| `nrv_harq_combine` | HARQ fetch, combine, write-back and core load stream | none | 43,057 | 0 |
| `nrv_harq_expand` | HARQ buffer expander | none | 19,559 | 0 |
| `nrv_harq_compress` | HARQ buffer compressor | none | 18,522 | 0 |
| `nrv_tb_params` | transport-block parameter derivation | 16 | 8,025 | 0 |
| `nrv_seg_tx` | transmit segmentation and CRC attachment | none | 11,308 | 0 |
| `nrv_ldpc_encoder` | LDPC encoder with its shift network | 16 | 20,223 | 8 |
| `nrv_rate_match` | rate matcher | none | 22,941 | 0 |
| `nrv_dma_arbiter` | DMA address arbitration, write-data order and AXI4 channels | none | 7,524 | 0 |
| `nrv_dma_rd_chan` | one DMA read channel with its landing buffer | none | 29,697 | 9 |
| `nrv_dma_wr_chan` | one DMA write channel with its beat buffer | none | 28,325 | 9 |
| `nrv_job_queue` | descriptor rings and completion records | none | 42,212 | 8 |
| `nrv_regfile` | register file of the lookaside build | 16 | 14,996 | 0 |
| `nrv_regfile_inline` | register file of the inline build (`ENCODER` 0, `INLINE` 1) | 16 | 19,370 | 0 |
| `nrv_cmd_fifo` | inline command FIFO | none | 10,917 | 12 |
| `nrv_inline_in` | inline soft-bit stream adapter | none | 2,040 | 0 |
| `nrv_inline_out` | inline decoded-block stream adapter | none | 5,133 | 0 |

The core holds the same pipeline at any lane count, so the logic depth of
every path is unchanged, and the fanout of the lane-wide control signals grows
with the lane count. A 16-lane build accepts every lifting size up to 16.

### Running the layouts

The detailed router takes most of the memory, roughly 0.35 GB to 0.45 GB per
thousand cells. `make pnr` therefore lays out the runs of about 28,000 cells
and more (`PNR_ALONE`: the scheduler, the dispatcher, both DMA channels, the
job queue, the HARQ combiner and the rate-recovery gather) one at a time with
every core, then the others two at a time (`PNR_JOBS`) with four threads each
(`PNR_CORES`). Each run, and the timing of the assembled core, removes its
old report before it starts, so a run that fails leaves its report missing,
and the summary then fails and names it. Each run's flow goes serially, because under a
parallel make the flow finds no rule for a floorplan file that one of its
steps writes. The flow continues a run from its last finished stage.

Three settings of `config.mk` depend on the unit. The soft-bit adapter
(2,218 ports) and the DMA arbiter (3,663 ports) get the die that their pins
need on its edge (`CORE_UTILIZATION` 7 and 11). The layer scheduler is placed
at a density of 0.38 instead of 0.50 to spread its ROM and scoreboard logic.
Hold is repaired with a margin of 10 ps, and of 20 ps to 40 ps in the core
units (see "The assembled core"). In every run the hold repair may add as
many buffers as the unit had instances (`hold_repair.tcl`), instead of the
flow's 20 %. The soft-bit adapter passes 512 bits of read data from its
inputs straight to its outputs, and the command FIFO's inputs reach the data
pins of its RAM macros directly. Each such bit needs 40 ps to 55 ps of delay
against the port delays, which took 3,290 and 2,896 hold buffers.

## Results

The tables below give the figures of the last runs. Slack is in ps at the WC
corner before placement, and the worst path is the one with the least setup
slack.

The runs below come from one `make synth` of a clean copy of the present
tree and constraints with nothing kept from earlier runs (three runs at a
time on an eight-core machine, beside layout runs; the lane half's timing
report was run again after a fix to the report script). `nrv_dma` was
synthesized again on its own after the DMA engine was split into modules,
and `nrv_rx_front` and `nrv_dispatch` after the abort flag of a waiting
command was added (`make synth UNITS="nrv_dispatch nrv_rx_front" GLUE=` in
a clean copy, whose summary then stops at the first report that the copy
lacks). The levels above them were not run again after that, and they
differ only by the wire of that flag. Each row is one run, and its report is
`build/syn/synth/<run>_384_synth.rpt`. The total negative slack of every run
is 0, and no endpoint of any run is untimed.

| Run at 384 lanes | Cells | Macros | Area (um2) | Worst setup slack | Worst path |
| --- | --- | --- | --- | --- | --- |
| `nrv_dec_cnu` (one lane) | 1,047 | 0 | 135 | 180 | `w_fin_sel` to `w_changed`, 15 levels, against the 840 ps unit budget |
| `nrv_dec_half` (lanes as 384 instances of the lane run) | 257,944 | 191 | 111,187 | 686 | `u_input.lane_pos_reg` to `s_load_ready`, 14 levels |
| `nrv_dec_core` (scheduler and output stage, both halves as instances of the half run) | 98,527 | 14 | 16,406 | 535 | `abort_ring` to `done_converged`, 9 levels |
| `nrv_rx_front` (with the HARQ expander and compressor) | 203,102 | 48 | 39,105 | 367 | `s_cmd_tbp` to `u_rate_recover.u_setup.setup_index_reg`, 22 levels |
| `nrv_dispatch` | 28,182 | 0 | 3,801 | 539 | `abort_ring` to `pool_job_valid`, 10 levels |
| `nrv_iter_pool` | 6,659 | 0 | 758 | 154 | `pool_req_tag` to `pool_req_ready`, 15 levels |
| `nrv_reassembly` | 11,291 | 0 | 1,494 | 349 | `s_order_data` to `s_order_ready`, 12 levels |
| `nrv_enc_path` | 142,901 | 14 | 21,362 | 350 | `abort_ring` to `u_encoder.in_buf_reg`, 27 levels |
| `nrv_dma` | 239,901 | 72 | 46,307 | 595 | `wr_valid` to `g_wr[2].u_chan.aligned_cnt_reg`, 14 levels |
| `nrv_job_queue` | 42,212 | 8 | 7,405 | 190 | `s_enc_cpl_valid` to `u_record.rec_err_reg`, 19 levels |
| `nrv_regfile` | 14,700 | 0 | 1,883 | 979 | `stat_job_valid` to `stat_errors_reg`, 9 levels |
| `nrv_regfile_inline` | 19,631 | 0 | 2,426 | 1,012 | `stat_job_valid` to `stat_errors_reg`, 9 levels |
| `nrv_cmd_fifo` | 10,917 | 12 | 2,491 | 784 | `push` to `drop`, 2 levels |
| `nrv_inline_in` | 2,040 | 0 | 199 | 318 | `s_axis_tuser` to `s_cmd_ready`, 12 levels |
| `nrv_inline_out` | 5,133 | 0 | 702 | 505 | `s_cpl_record` to `m_axis_tuser`, 7 levels |

The levels above the units were timed with the synthesized model of every
unit below them, and no port budget model. A path that crosses a level is
therefore timed from the launching register inside one unit to the
capturing register inside another. In the table, a level count of 0 means
that the path passes no cell of the level itself.

| Level at 384 lanes | Cells | Unit instances | Worst setup slack | Worst path |
| --- | --- | --- | --- | --- |
| `nrv_dec_path` | 620 | 6 | 447 | `u_dispatch` into the statistics outputs (`stat_cb_iters`), 8 levels |
| `nrv_sys_shell` (both builds) | 24 | 3 | 444 | `abort_valid` through `u_dec_path` to `soft_skip`, 2 levels |
| `nrv_ldpc_lookaside_top` | 1 | 3 | 677 | `u_enc_path` into `u_job_queue` (`s_enc_cpl_valid`), 0 levels |
| `nrv_ldpc_inline_top` | 7 | 4 | 331 | input `s_axis_soft_tuser` through `u_inline_in` to output `s_axis_soft_tready`, 3 levels |

The worst path of both shells runs from the abort input through the
dispatcher to its `soft_skip` output, and that of `nrv_dec_path` from the
dispatcher into the statistics outputs, which now include the per-half queues
of skip counts. The shell holds the port gating register and its gates, and
`nrv_dec_path` holds the job counter behind its `idle` output.

Two decoder cores (each of two halves of 257,944 cells and 384 lanes of
1,047, and 98,527 cells of scheduler, output stage and glue) and the other
units add up to about 3.53 million cells and 0.81 mm2 of cell and macro area
in the lookaside build. Layer skipping added about 20,400 cells to each
core's scheduler and 7 cells to each lane.

Every lane-wide control of the decoder core leaves a register copy per group
of 16 lanes, and the parity and changed-sign reductions are registered per
group. The enable, write enable and address of the posterior, Q-buffer,
minimum-memory, input-buffer and sign macros come from registered copies,
each driving its own group of macros. The check-node lane on its own shows
180 ps, because its changed-sign output is a combinational path that meets
the 840 ps budget between unit ports. Inside the lane half that path is timed
end to end, and the half's worst path (+686.1 ps) ends at its `s_load_ready`
output.

No cell inside the core exceeds a slew or capacitance limit before
placement. The lane half's inputs that drive 9 to 15 macro pins directly
(188 of them, such as `qbuf_rd_en`) exceed the slew limit from the `BUFx2`
that drives every input in the constraints. In the core each of them is a
register copy, and layout buffers it. Without copies, the read and write addresses of the sign memory each drove
18 macro pins and exceeded the 320 ps slew limit by up to 7.8 ps. In
`nrv_rx_front` the write-port address and enable of each soft-buffer bank
drove 24 macro pins from one register and exceeded the slew limit by up to
131 ps, so they now come from one registered copy per half of the bank. Every
other slew or
capacitance violation of the units is on a logic cell that drives 4 to 24
macro pins. Buffering in layout is expected to fix these, and the glue
levels have none.

The HARQ expander and compressor add about 39,500 cells to `nrv_rx_front`
(162,362 in release 1.1), mostly their 512-bit beat and group registers and
the 64 entry lookups and level searches. The unit's worst path stays in the
rate-recovery setup (+327 ps), none of its slew or capacitance violators is
in the two units, and none of their nets has more than 256 loads.

The transmit path has no data net with more than 256 loads at 384 lanes. In
`nrv_enc_path` the only such nets are the clock and two constant nets that
tie the write masks of its RAM macros (896 and 411 loads), so the encoder,
rate matcher, packer and parameter unit need no replicated control registers.

The job queue registers its per-ring eligibility from the next ring state and
its record order check from the next ring index, which took its worst path
from 34 logic levels and -196 ps to 18 levels and +199 ps.

### Layout of the units

Most hold buffers come from the clock uncertainty. With 50 ps for hold as
well as for setup, about 2,100 of the 2,300 endpoints of the output unit
missed hold after CTS by up to 21 ps in an earlier run. Cycle jitter does not
apply to a hold check, which launches and captures on one edge, so
`constraint.sdc` keeps 20 ps of uncertainty for hold and 50 ps for setup.
Timing every port from the clock of the register behind it, with no
clock-to-output delay of the driving register, adds more.

The runs below are the unit runs of `make pnr` on the present RTL and
constraints, on an eight-core machine with 24 GB. They were started one by
one as memory allowed, with one to four threads each, beside simulations, so
their run times are longer than on an idle machine. `nrv_dispatch` (five
threads) and `nrv_rate_recover_setup` (two threads) were laid out after the
abort flag of a waiting command was added, beside each other and beside the
synthesis of `nrv_rx_front`. The other units' RTL has not changed since their
runs. Memory is the peak of the
flow's largest step, and run time is the sum of its steps. Hold buffers are
those that the repairs after CTS and after global routing added. Slack is in
ps.

| Unit at 16 lanes | Cells after layout | Hold buffers | WC setup | WC hold | BC setup | BC hold | DRC violations, routed nets | Peak memory | Run time |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `nrv_dec_input` | 17,964 (2 macros) | 1,693 | +361.6 | +92.7 | +941.2 | +33.5 | 0, 18,663 of 18,663 nets | 5.8 GB | 70 min |
| `nrv_layer_sched` | 46,285 | 2,444 | +254.6 | +52.0 | +672.4 | +15.1 | 0, 46,393 of 46,393 nets | 16.7 GB | 104 min |
| `nrv_dec_datapath` | 24,518 (10 macros) | 3,052 | +695.5 | +34.9 | +1,239.6 | +12.4 | 0, 25,188 of 25,188 nets | 10.4 GB | 85 min |
| `nrv_dec_output` | 21,997 | 515 | +644.3 | +75.5 | +1,074.1 | +23.0 | 0, 21,937 of 21,937 nets | 7.2 GB | 80 min |
| `nrv_iter_pool` | 6,288 | 17 | +148.3 | +48.9 | +527.7 | +10.8 | 0, 6,404 of 6,404 nets | 2.4 GB | 49 min |
| `nrv_dispatch` | 29,396 | 2,184 | +222.4 | +37.1 | +547.7 | +2.6 | 0, 30,284 of 30,284 nets | 10.4 GB | 43 min |
| `nrv_reassembly` | 12,115 | 380 | +333.9 | +42.8 | +599.9 | +8.2 | 0, 12,447 of 12,447 nets | 4.1 GB | 70 min |
| `nrv_harq_combine` | not run | | | | | | | | |
| `nrv_harq_expand` | 20,507 | 1,196 | +386.2 | +30.5 | +784.7 | +3.2 | 0, 21,028 of 21,028 nets | 7.5 GB | 67 min |
| `nrv_harq_compress` | 18,325 | 446 | +557.7 | +43.8 | +709.6 | +9.7 | 0, 18,868 of 18,868 nets | 6.8 GB | 53 min |
| `nrv_tb_params` | 8,049 | 109 | +822.4 | +46.2 | +1,248.9 | +10.3 | 0, 8,122 of 8,122 nets | 5.6 GB | 53 min |
| `nrv_seg_tx` | 11,831 | 637 | +813.0 | +40.8 | +1,178.4 | +7.3 | 0, 12,350 of 12,350 nets | 3.9 GB | 74 min |
| `nrv_ldpc_encoder` | not run | | | | | | | | |
| `nrv_rate_match` | not run | | | | | | | | |
| `nrv_dma_arbiter` | 10,745 | 114 | +361.1 | +59.9 | +595.9 | +10.1 | 0, 13,575 of 13,575 nets | 5.4 GB | 87 min |
| `nrv_dma_rd_chan` | not run | | | | | | | | |
| `nrv_dma_wr_chan` | not run | | | | | | | | |
| `nrv_job_queue` | not run | | | | | | | | |
| `nrv_regfile` | not run | | | | | | | | |
| `nrv_regfile_inline` | not run | | | | | | | | |
| `nrv_cmd_fifo` | 15,069 (12 macros) | 2,896 | +667.0 | +43.9 | +776.5 | +10.9 | 0, 15,975 of 15,975 nets | 5.1 GB | 86 min |
| `nrv_inline_in` | 6,006 | 3,296 | +226.2 | +33.0 | +563.7 | +0.6 | 0, 7,149 of 7,149 nets | 2.8 GB | 27 min |
| `nrv_inline_out` | 6,717 | 905 | +294.9 | +35.2 | +586.7 | +5.7 | 0, 7,304 of 7,304 nets | 2.2 GB | 40 min |
| `nrv_rate_recover_setup` | 4,984 | 399 | +267.1 | +35.8 | +944.4 | +6.4 | 0, 5,364 of 5,364 nets | 2.1 GB | 14 min |
| `nrv_rate_recover_update` | not run | | | | | | | | |
| `nrv_rate_recover_drain` | not run | | | | | | | | |
| `nrv_rate_recover_gather` | not run | | | | | | | | |

Every run that was made routed every net with no DRC violation and meets
setup and hold at both corners. The runs marked "not run" were not made for
this version, for lack of time on the machine, and `make pnr` fails until
they have been made. The rate-recovery gather (72,359 cells after synthesis)
is past what the detailed router can take in 24 GB and cannot be laid out as
it is. Both are listed in the known issues.

The scheduler holds most of its cells in the frame tables of layer skipping
(68 shifts of 9 bits per half), the settled history and pending counts of
every row per half and slot, and the layer-position table of the prefetch.
Its detailed router peaked at 16.7 GB with four threads, so it must route
alone on a 24 GB machine. It is placed at density 0.38 and has one register
copy of every memory port control per half. The issue stage holds its
column's frame-table entry in a register that follows the table, so the
`r0_shift` output path starts at a register.

The core units repair hold with a wider margin than the 10 ps of the other
units. The input unit repairs with 40 ps, because its macro write-data pins
lose about 19 ps between the estimate after CTS and the routed result. The
scheduler and the datapath repair with 20 ps, because registers of both came
out of routing short of the 10 ps that the assembled core keeps when they
repaired with 10 ps. The output unit repairs with 30 ps, because it captures
core input ports (`s_load_half`, `rst_n`) that the assembled core times from
a register in another unit (see "The assembled core").

#### The assembled core

`make -C syn pnr-report` over the four runs (the checks that `make pnr` runs
after its unit runs) times the core assembled from its glue and the routed
units against the ports of the core. The glue (`nrv_dec_core` with both
`nrv_dec_half` levels flattened into it) is mapped to cells by the flow's
synthesis with the four units as black boxes, so the core holds six unit
instances: one scheduler, one output unit, and an input unit and a datapath
in each half (`half0_u_input`, `half1_u_datapath` and so on).

Each unit's clock tree is built in its own run, so the units reach their
registers at different latencies (at the fast corner, medians of 101.3 ps in
the input unit to 152.9 ps in the scheduler). The core therefore gives the
units one latency target, which stands for the balancing that the core's own
clock tree must do when the units are placed together. `core_clock.py` puts
a chain of `BUFx2` balance cells ahead of each unit's clock pin. The first
timing run sizes the chains at a nominal 11 ps per cell, and each later run
sizes them again from the latency and the delay per cell that the assembled
core measured behind each chain, until the lengths no longer change or three
runs have been made. The balance cells are not placed, so their wires are
ideal. The core report gives the latency of every unit after its cells and
the worst hold path from each unit into each other at both corners, with
both units' clock medians.

`summary_16.rpt` fails when any hold slack of the core is negative or under
10 ps, and when the hold slack of a pair of units, less the amount by which
the launching unit's clock median trails the capturing unit's, is under
10 ps at either corner. Only that lead can be a credit, because a tree that
brings every unit to one latency would take it away.

| Unit instance | Balance cells | BC median latency (spread) | WC median latency (spread) |
| --- | --- | --- | --- |
| `half0_u_input`, `half1_u_input` | 3 | 151.8 ps (145.6 to 163.7) | 274.2 ps (270.0 to 279.8) |
| `u_sched` | 0 | 152.9 ps (142.3 to 167.2) | 236.0 ps (223.6 to 248.4) |
| `half0_u_datapath`, `half1_u_datapath` | 0 | 150.6 ps (100.5 to 183.7) | 230.5 ps (134.4 to 244.0) |
| `u_output` | 2 | 154.6 ps (146.3 to 164.2) | 275.5 ps (266.9 to 282.0) |

The unit medians agree within 4.0 ps at the fast corner after three timing
runs (5 and 3 cells, then 4 and 2, then 3 and 2 for the input and output
units, at 14.7 ps to 16.3 ps per cell). The balance cells slow down more
than the unit trees at the slow corner, so there the medians spread from
230.5 ps to 275.5 ps.

| Core at 16 lanes | WC setup | WC hold | BC setup | BC hold | Least hold between units, less clock lead |
| --- | --- | --- | --- | --- | --- |
| `nrv_dec_core`, 153,308 cells and 24 macros | +352.6 ps | +51.8 ps | +665.2 ps | +11.3 ps | +16.3 ps (BC, scheduler to datapath), +152.2 ps (WC, datapath to output unit) |

Every path between two units keeps at least 16.3 ps of hold after the lead
is taken off (scheduler Q-buffer slot register to the datapath's Q-buffer
macro address, +18.6 ps less a 2.3 ps lead). A core port keeps one
reference pin, the clock of the first macro or register it reaches in name
order, which can lie in another unit than the capturing register, so a port
path also sees the skew between units. The core's least hold slack is
+11.3 ps at the fast corner, from `s_load_half` through the output unit to
`s_load_ready` (4 logic levels), and +51.8 ps at the slow corner, from
`rst_n` into the output unit's busy register. The worst setup path runs from
the `s_load_params` port into the input unit's beat register (18 logic
levels).

Each unit's parasitics are read under its instance path. A net that reaches
a unit port then loses the wire between the port and the unit's first cell,
so the clock would reach each unit 20 ps to 28 ps early, by a different
amount per unit. `core_clock.py` therefore joins each unit's clock port net
to the core net that reaches its clock pin (the last balance cell, or the
core's clock port), and the report reads those nets last. The 20 ps of hold
uncertainty stays as the allowance for the skew that the core's own tree
leaves between the units. The data nets between units still lose their port
wires, which makes their data arrive early. That is pessimistic for hold, and
for setup the lost wire is small against the slack.

`make gate` on the four routed netlists of these runs (`6_final.v`) passes
both runs, the netlist core from X and the 16-lane RTL, with the four tests
above, in 591 s.
