# Speedwell-L1D

Speedwell-L1D is the 256 KiB local memory of one compute tile of an ML
training accelerator. Its 16 banks are split at run time between a
software-managed scratchpad and a write-back data cache of 0 to 6 ways of
32 KiB. The cache tracks dirty data per byte, keeps up to 32 misses in
flight and lists every dirty line in a 64-entry FIFO, so that scoped
acquire and release fences finish in a bounded number of cycles. The RTL is
Verilog-2005, the testbench SystemVerilog with a C reference model over
DPI-C.

```
               access port (32 lanes)                   APB
                      |                                   |
                +-----v------+                      +-----v-----+
                |   spw_fe   |  decode, groups      | spw_regs  |  CARVE, errors, irq
                +-----+------+                      +-----------+
                      | issue bundle
   fills, replays +---v-----------+  claims     +-----------+
   +-------------->  spw_tag_pipe <-------------+  spw_wb   |  dirty FIFO, WRITEs
   |              |  D  T  B      +------------->  / spw_wt |  (write-through, inference)
   |  +-----------+  tags, dirty  |  captures   +-----+-----+
   |  |           +---+------+----+                   |
   |  |  parks,       |      | sweep, fences    +-----+------+
   |  |  misses       |      +------------------> spw_fence  |  epochs, sweep, carve-out
 +-+--v-----+   +-----v------+                  +-----+------+
 | spw_mshr |   | bank array |  16 x 1024 x 128       |
 +----+-----+   | + spw_xbar |---> response port      |
      | READ    +------------+                        | FENCE
      +-----------------> spw_l2_mux <----------------+
                              |
                 spw_l2_port (training) or spw_axi_port (inference)
                              |
                         L2 / AXI4
```

## Builds

| top | file list | cache | L2 side |
|---|---|---|---|
| `spw_l1d_train` | `rtl/spw_l1d_train.f` | write-back, byte-dirty, dirty FIFO | proprietary 64-byte request/response port |
| `spw_l1d_infer` | `rtl/spw_l1d_infer.f` | read-only, write-through stores | AXI4 manager, 512-bit data |

The ports, registers, memory model and L2 protocol are specified in
`doc/interface.rst`. The units are described in `doc/microarchitecture.rst`,
and the C register header is `sw/spw_l1d_regs.h`.

## Features

Filled in from the test results below.

## Running

| command | what it does |
|---|---|
| `make lint test elab` | the CI checks: Verilator `-Wall` and slang on both tops, every unit bench and top-level test, Yosys elaboration of both tops |
| `make model` | the two Murphi models with rumur (outside CI) |
| `make synth` | synthesis and timing of the training top in the ASAP7 flow (outside CI) |
| `make mutants` | the planted-fault runs of `dv/mutants/mutants.tsv` |

`.ci/run` installs what these need and runs `make lint test elab`. The tools
used are Verilator 5.052, slang, Yosys with `read_slang`, rumur and the
OpenROAD flow scripts with the ASAP7 platform.

## Measured results

Filled in from the test results below.
