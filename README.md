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
make lint test elab
```

It needs Verilator, slang and Yosys on the path and the Python packages of
`dv/requirements.txt`. `.ci/run` installs the packages and runs it.

| Target | What it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each shipped build |
| `make test` | every unit and top-level cocotb test and the model checks, on fixed seeds |
| `make elab` | Yosys reads each build and fails on latches, loops, undriven or multiply driven nets |
| `make fer` | frame error rate of the fixed-point model against py3gpp's decoder |
| `make formal` | SymbiYosys proofs |
| `make mutants` | one-line RTL mutants against the tests that should catch them |
| `make synth` | synthesis of the full-size design |
| `make pnr` | the OpenROAD flow on the decoder core at a reduced lane count (`LANES_PNR`, 16 by default) |

## Results

Measured figures, each with the target that produced it, are listed here.
