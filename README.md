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

These work and are tested at the top level of the build named.

- Scratchpad of 256 KiB minus the cache, with a movable 256 KiB window
  (both builds).
- 32-lane requests coalesced into one cache group per line and scratchpad
  groups per bank row, bank conflicts resolved in lane order, a request in
  D for 1 to 32 cycles (both builds).
- Run-time carve-out of 0 to 6 cache ways through CARVE, with the
  drain-and-invalidate handshake in both directions (both builds).
- Write-back cache with per-byte dirty masks, write-validate stores, per-byte
  hit with 3-bit acquire epochs, bit-PLRU victims, 32 MSHRs with
  secondary-miss merging, hit under miss, set parking and fills merged
  under the dirty mask (training build).
- 64-entry dirty-line FIFO with early write-back, byte-masked WRITEs only,
  and scoped acquire, release and acquire-release fences with the epoch
  sweep and FENCE messages at system scope (training build).
- Read-only cache with byte-strobed write-through stores and an AXI4 512-bit
  manager port on a single ARID and AWID (inference build).
- APB registers, sticky error status with the first error address and an
  interrupt, every lane and L2 error case (both builds).
- Separate tile and L2 resets, each usable alone in mid-traffic, with
  channel isolation between the two domains (both builds).

- Atomics (add, and, or, xor, signed and unsigned min and max, swap, CAS,
  fp32 add) executed locally at tile scope and in the scratchpad, and sent
  to L2 as far atomics at wider scope after a flush of the line's dirty
  bytes, with up to 16 outstanding (training build; the inference build
  runs scratchpad atomics and answers cacheable ones with BAD_ATOMIC).

Open items are in `doc/known_issues.rst`.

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

Measured by `make test` on the training build with the L2 model, at the
test's stated latencies. The target is the requirements' figure.

| figure | measured | target |
|---|---|---|
| load hit, cache and scratchpad | cycle 4 | cycle 4 |
| 32 lanes to one bank (scratchpad and cache loads and stores, stores with the FIFO full, fills arriving) | 35 cycles | 36 |
| streaming load misses, 60-cycle L2 read latency, 2,048 lines | 94 % of 64 B per cycle | 90 % |
| device release, 60-cycle WRITE_ACK, occupancy 8 / 16 / 32 / 48 / 63 | 82 / 98 / 130 / 162 / 192 cycles | 2 x occupancy + 72 |
| device release, FIFO at 63, 1 / 8 / 32 misses in flight | 192 / 192 / 192 cycles | 198 |
| next load after an acquire, up to 16 misses in flight | 2 cycles | 3 |
| next load after an acquire, 32 misses in flight | 52 cycles (known issue) | 3 |
| next load after an acquire, sweep pending, including wraparound under load | 258 to 260 cycles | 260 |
| first access after `rst_n`, after `l2_rst_n` | cycle 0 | cycle 0 |

The inference build measures a load hit in cycle 4, 35 cycles for 32
lanes to one bank and 94 % of the AXI read channel for streaming misses
(`make test`). `make model` checks both Murphi models in
under a minute (`doc/protocol_models.rst`). `make mutants` kills 29 of the
30 planted faults of `dv/mutants/mutants.tsv`, and the thirtieth is waived
with its reason (`doc/mutants.rst`), on the RTL before the atomic unit was
merged. `make synth` takes the full training top through synthesis in the
ASAP7 flow (605,723 cells, 151,574 um2 with 290 macros) but misses the
2.5 ns clock by 5.4 ns in the front end before placement; the details and
the fixes under way are in `doc/synthesis.rst` and `doc/known_issues.rst`.
