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
| `make synth` | every unit of the lookaside top at 384 lanes, synthesized and timed at the slow corner | `synth/<unit>_384_synth.rpt` |
| `make pnr` | the decoder core (`nrv_dec_core`) at 16 lanes through the full flow, timed at both corners | `pnr/nrv_dec_core_16_final.rpt` |
| `make pnr LANES_PNR=32` | the same core at 32 lanes | `pnr/nrv_dec_core_32_final.rpt` |
| `make -C syn pnr-report STAGE=synth` | the timing report of the layout netlist before placement | `pnr/nrv_dec_core_16_synth.rpt` |
| `make gate` | the core tests on the layout netlist in Icarus, and the same tests on the 16-lane RTL | `gate/`, `sim/dec_core_tb_16` |

Each report begins with the cell count, the area and one line per corner and
check, which gives the worst slack, the total negative slack and the start,
end and logic depth of the worst path. The 40 worst endpoints and the five
worst paths in full follow. Flow logs and layouts are in `synth/logs`,
`pnr/logs` and `pnr/results`.

A layout run takes more than an hour on a shared machine, so you should start
it on its own copy of the tree. Pass the copy with `NRV_ROOT`, for example
`make -C syn pnr NRV_ROOT=$PWD/build/syn/snapshot`. The Makefile limits the flow
to four threads (`NUM_CORES`).

## Netlist checks

`make gate` runs `dv/gate/test_gate.py` on the netlist of the last `make pnr`
run (`GATE_NETLIST`, by default the synthesized netlist `1_2_yosys.v` in the
run's results folder) and fails when that netlist is missing. The netlist is
simulated in Icarus with the PDK's RVT cell models and `empty.v`, and with the
macro models in `dv/gate/`, because the platform's own models do not match
the macro views. Every flip-flop starts unknown.

| Test | Check |
| --- | --- |
| `reset_from_x` | every valid and ready output is low at the end of reset, and every control output (`s_load_ready`, `load_free`, `pool_req_valid`, `done_valid`, `m_hd_valid`) is 0 or 1 in each of the 40 cycles after reset, with the data inputs left unknown |
| `blocks` | six code blocks that change graph, Zc, shift and fillers, back to back and with the output held back, checked bit for bit against the reference model, with every control output known in every cycle |

The same test module also runs on the RTL at the lane count of the layout, so
the netlist and the RTL see the same stimulus and the same model check. The
macro models start with random contents rather than X. In its first iteration
the core reads the sign of a message that a layer has not yet written and
gives it a zero magnitude, so the sign does not change the result, but an
unknown sign would spread as X through the adders where silicon holds a
definite bit.

## Constraints

| Constraint | Value |
| --- | --- |
| Clock `clk` | 2222 ps (450 MHz) |
| Clock uncertainty | 50 ps |
| Input delay, maximum and minimum | 666.6 ps (30 % of the period) and 555.5 ps (25 %) |
| Output delay, maximum and minimum | 666.6 ps and 20 ps |
| Corners | WC (SS, 100 C) for setup, WC and BC (FF, 25 C) after layout |

The same input and output budgets apply to each unit when it is synthesized on
its own, so a path that crosses from one unit into the next has 30 % of the
cycle on either side. A combinational path from an input to an output of a
unit has 840 ps.

The minimum input delay stands for a driving register whose clock arrives
through a tree as deep as the one inside the block (485 ps to 540 ps at the
slow corner for the 16-lane core). With a smaller value, every input path
would need about 500 ps of hold buffers after CTS.

Before placement, paths from `rst_n` are not timed. The reset net has no
buffer tree until placement, and its fanout delay would hide the data
paths. After layout every path is timed.

## Full-size synthesis

A flat synthesis of the whole lookaside top (about two million cells) was
still in its first optimization passes after 20 minutes on a shared eight-core
machine and was stopped. `make synth` therefore synthesizes these units one at a time from the same configuration:
`nrv_dec_core`, `nrv_rx_front`, `nrv_dispatch`, `nrv_iter_pool`,
`nrv_reassembly`, `nrv_enc_path`, `nrv_dma`, `nrv_job_queue` and
`nrv_regfile`. Only the glue logic of `nrv_ldpc_lookaside_top` and
`nrv_dec_path` is left out.

The check-node lane (`nrv_dec_cnu`) is synthesized once and left as a black box
inside the decoder core. The timing run reads both netlists, so each of the 384
lanes is timed as a full copy of the lane, and paths through a lane are timed
end to end. The lane is not optimized across its boundary.

Yosys infers the two-column assembly register of `nrv_dec_input` as a memory
of 2 x 2304 bits at 384 lanes. It maps to flip-flops, and `config.mk` raises
the flow's memory limit to 4,608 bits to accept it.

## Reduced-size layout

The decoder core is laid out at 16 lanes from the same configuration, because
the 384-lane core (about 630,000 cells and 198 macros) cannot be routed on
these machines. The core holds the same pipeline at any lane count, so the logic depth of
every path is unchanged, and the fanout of the lane-wide control signals
grows with the lane count. At 16 lanes the core has about 67,000 cells and 12
macros on a 196 um square die.

## Results

The tables below give the figures of the last runs. Slack is in ps at the WC
corner, and the worst path is the one with the least setup slack.

| Unit at 384 lanes | Cells | Macros | Area (um2) | Worst setup slack | Worst path |
| --- | --- | --- | --- | --- | --- |
| `nrv_dec_core` | 628,172 | 198 | 162,388 | -9,830 (unbuffered) | `u_sched.rslot_reg` through `r5_offset` to `min2_off_reg` of a lane, 12 levels |
| `nrv_dec_cnu` (one lane) | 822 | 0 | 112 | 733 | `min_fin_sel` to `min_word`, 4 levels |
| `nrv_rx_front` | 163,477 | 48 | 34,418 | 363 | `s_cmd_tbp` to `u_rate_recover.u_setup.setup_index_reg`, 24 levels |
| `nrv_dispatch` | 26,786 | 0 | 3,591 | 309 | `abort_ring` to `pool_job_valid`, 13 levels |
| `nrv_iter_pool` | 3,221 | 0 | 397 | 185 | `pool0_req_tag` to `pool0_req_ready`, 16 levels |
| `nrv_reassembly` | 11,065 | 0 | 1,471 | 274 | `s_order_data` to `s_order_ready`, 14 levels |
| `nrv_enc_path` | 131,552 | 17 | 19,505 | 611 | `out_tbp_reg` to `m_out_wr_req_len`, 18 levels |
| `nrv_dma` | 239,125 | 72 | 45,922 | 587 | `rd_req_len` to a read command FIFO entry, 16 levels |
| `nrv_job_queue` | 40,824 | 8 | 7,192 | -196 | `ring_cpl_tail` to `pre_cnt_reg`, 34 levels |
| `nrv_regfile` | 12,593 | 0 | 1,564 | 986 | `stat_job_valid` to `stat_jobs_reg`, 9 levels |

Two decoder cores and the other units add up to about 1.9 million cells and
0.44 mm2 of cell and macro area.

Before placement the decoder core shows a worst slack near -9.8 ns. The
offset `r5_offset`, which is selected from `u_sched.ctx_offset_reg` by
`u_sched.rslot_reg` in logic, drives 1,536 lane inputs without a buffer tree,
so the figure measures a missing buffer tree more than logic depth. The
next failing paths are of the same kind, the old-state load enable (an AND of
`u_sched.rv_reg`, 2,688 loads) and `u_sched.min_fin_sel` (2,689 loads). The
first stage of the 384-lane shifter passes with 1,429 ps, and the input and
output stages pass with more than 900 ps. Inside one lane the deepest path
has 16 levels and 1,359 ps of slack.

`nrv_job_queue` fails the unit budget by 196 ps. The path starts at
`ring_cpl_tail`, which is a register output of `nrv_regfile`, so at the top
level the path starts about 570 ps earlier than the unit budget assumes and
passes. It is listed as a case to fix all the same, because 34 levels leave
no margin for wires.

| Layout of `nrv_dec_core` at 16 lanes | Value |
| --- | --- |
| Cells after synthesis | 67,112 (12 macros), 12,998 um2 |
| Die | 195.4 um x 195.4 um, 35 % utilization |
| Worst setup slack after detailed placement (WC) | 426 ps |
| Cells after CTS | 74,081 (12 macros), 13,721 um2, with 4,340 hold buffers |
| Worst setup slack after CTS (WC and BC) | 4.7 ps and 676 ps |
| Worst hold slack after CTS (WC and BC) | 37 ps and -5.4 ps |
| Routing | global routing not finished when this was written, about 95 minutes into the run |

The figures come from the last `make pnr` run, started on a copy of the tree on
a machine shared with other jobs (load average near 40). The synthesis,
placement and cell counts are the flow's own metrics. The slacks after CTS
were measured with OpenSTA on the CTS database with placement parasitics,
because the flow reports hold at the WC corner only at that stage. Hold
repair in CTS left the BC corner 5.4 ps short, and the repair after global
routing had not run yet.
