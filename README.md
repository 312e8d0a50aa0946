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
       +-------v--------+   descriptors    +----------+---------+
       | register file  |<---------------->|     DMA engine     |
       | and job queues |   records        +--+-----+-----+--+--+
       +---+--------+---+                    |     |     |  |
   encode  |        | decode          TB in  |     |soft |  | HARQ
   jobs    v        v jobs                   v     v bits|  v
 +-----------+   +-----------+         +---------+ +-----------+  +---------+
 | encode    |   | dispatch  |-------->| seg_tx, | | rate      |->| HARQ    |
 | control   |   | and TB    |         | encoder,| | recovery  |  | combine |
 +-----------+   | params    |         | rate    | +-----------+  +----+----+
                 +-----+-----+         | matcher |                     |
                       | order         +---------+          +----------+--------+
                       v                                    v                   v
                 +------------+    hard decisions    +------------+     +------------+
                 | reassembly |<---------------------| core 0     |     | core 1     |
                 | and CRC    |<---------------------+------------+-----+------------+
                 +------------+                        layered min-sum, iteration pool
```

## Features

The status of each unit is listed under Results, and every gap is in
[doc/known_issues.rst](doc/known_issues.rst).

- Lookaside top `nrv_ldpc_lookaside_top`: eight descriptor rings with
  completion rings, priorities, abort and flush, and an interrupt line.
- Both base graphs and all 51 lifting sizes, segmentation with CRC24A, CRC16
  and CRC24B, fillers, limited-buffer rate matching, every redundancy version
  and Qm of 1, 2, 4, 6 and 8.
- Decoder cores with 6-bit channel LLRs, 9-bit posteriors, a programmable
  offset and shift, early termination and an iteration pool per TB.
- HARQ combining with saturating 8-bit buffers held in memory.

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

It runs lint, test, elab, formal and mutants. It needs Verilator, slang,
Yosys and SymbiYosys on the path and the Python packages of
`dv/requirements.txt`, which `.ci/run` installs before it runs the command.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make ci` | lint, test, elab, formal and mutants |
| `make test` | every unit and top-level cocotb test and the model checks, on fixed seeds |
| `make elab` | Yosys reads each build and fails on latches, loops, undriven or multiply driven nets |
| `make fer` | frame error rate of the fixed-point model against py3gpp's decoder |
| `make formal` | SymbiYosys proofs |
| `make coverage` | line and branch coverage of the RTL over the tests |
| `make mutants` | one-line RTL mutants against the tests that should catch them |
| `make synth` | synthesis of the full-size design |
| `make pnr` | the OpenROAD flow on the decoder core at a reduced lane count (`LANES_PNR`, 16 by default) |

## Results

Each figure was measured by the test named next to it, which `make test`
runs. Targets are those of the requirements.

| Figure | Measured | Target | Measured by |
| --- | --- | --- | --- |
| Core, BG1 Zc 384, cycles per iteration | 336 (94.0 % check-node use) | at most 371 (85 %) | `dec_core_perf` perf_bg1 |
| Core, BG2 Zc 384, cycles per iteration | 226 (87.2 %) | at most 231 (85 %) | `dec_core_perf` perf_bg2 |
| Core, BG1 Zc 384, 8 iterations, back to back | 2,696 cycles per 8,448-bit block, 1.41 Gb/s at 450 MHz | at most 3,800 cycles, 1.0 Gb/s | `dec_core_perf` perf_bg1 |
| Lookaside decode, both cores, HARQ fetch and write-back, BG1 Zc 384, 8 iterations | 5.20 bits per cycle over the run, 5.59 in steady state (2.52 Gb/s) | at least 4.0 (1.8 Gb/s) | `top` Throughput |
| Rate recovery and combine, BG1 Zc 384, E = Ncb, HARQ on | 818 cycles per code block | about (E + N)/64 plus two latencies (832) | `rx_front` throughput_bg1_zc384 |
| Encoder, BG1 Zc 384 | 322 cycles per code block | one circulant a cycle | `encoder` |
| Rate matcher, E = 25,344, Qm 2 | 411 cycles per code block | | `rate_match` |
| DMA engine | 16 reads and 16 writes in flight, 0.97 read and 0.96 write beats a cycle | 16 and 16 | `dma` |
| Fixed-point FER gap at 1e-2 to layered sum-product, Zc 64, QPSK | BG1 R 1/3: 0.26 dB, BG1 R 2/3: 0.14 dB, BG2 R 1/5: 0.35 dB, BG2 R 1/2: 0.10 dB | at most 0.3 dB | `make fer` |

`make pnr` runs the OpenROAD flow on the decoder core at a reduced lane
count (16 lanes by default) from the same configuration as the full design,
because the full 384-lane core is far beyond what the flow routes in an hour.
`make synth` synthesizes the full-size design unit by unit, because a flat
run of the whole top does not finish in reasonable time. At the slow corner
before placement, every unit except the decoder core and the job queue meets
the 2,222 ps clock, and the two exceptions are listed in
[doc/known_issues.rst](doc/known_issues.rst) with the figures. The 16-lane
core layout reached clock-tree synthesis with positive setup and hold slack
but has not been routed yet. See [syn/README.md](syn/README.md).
