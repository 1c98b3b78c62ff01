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

The ports, registers, memory model and L2 protocol are specified in the
interface specification, and the units are described in the
microarchitecture specification (both in `doc/`). The C register header is
`sw/spw_l1d_regs.h`.

## Features

These work and are tested at the top level of the build named.

- Scratchpad of 256 KiB minus the cache, with a movable 256 KiB window
  (both builds).
- 32-lane requests coalesced into one cache group per line and scratchpad
  groups per bank row, bank conflicts resolved in lane order, a request
  issued in 1 to 32 bundles (both builds).
- Run-time carve-out of 0 to 6 cache ways through CARVE, with the
  drain-and-invalidate handshake in both directions (both builds).
- Write-back cache with per-byte dirty masks, write-validate stores, per-byte
  hit with 3-bit acquire epochs, bit-PLRU victims, 32 MSHRs with
  secondary-miss merging, hit under miss, set parking and fills merged
  under the dirty mask (training build).
- Credit-less load try: a load group that lacks its MSHR, park or
  write-back credit issues once and is returned untouched if it misses, so
  a load that hits issues with every MSHR busy (both builds).
- 64-entry dirty-line FIFO with early write-back, byte-masked WRITEs only,
  dirty lines written back while their fills are in flight, and scoped
  acquire, release and acquire-release fences with the epoch sweep and
  FENCE messages at system scope (training build). A fence waits at the
  port until the request ahead has left issue, so its bounds count from
  its acceptance (both builds).
- Read-only cache with byte-strobed write-through stores and an AXI4 512-bit
  manager port on a single ARID and AWID (inference build).
- APB registers, sticky error status with the first error address (the
  failed WRITE's own block for write errors) and an interrupt, every lane
  and L2 error case (both builds).
- Separate tile and L2 resets, each usable alone in mid-traffic, with
  channel isolation between the two domains (both builds).
- Atomics (add, and, or, xor, signed and unsigned min and max, swap, CAS,
  fp32 add) executed locally at tile scope and in the scratchpad, and sent
  to L2 as far atomics at wider scope after a flush of the line's dirty
  bytes, with up to 16 outstanding (training build). The inference build
  runs scratchpad atomics and answers cacheable ones with BAD_ATOMIC.

## Running

| command | what it does |
|---|---|
| `make lint elab formal coverage mutants test` | the CI checks, run by `.ci/run`: Verilator `-Wall` and slang on both tops, Yosys elaboration of both tops, the SymbiYosys proofs of `dv/formal`, every unit bench and top-level test of both builds, line, branch and cover-point coverage of that run, and the planted-fault runs of `dv/mutants/mutants.tsv` |
| `make model` | the two Murphi models with rumur (outside CI) |
| `make synth` | synthesis and timing of a top or unit in the ASAP7 flow (`SYN_TOP`, outside CI) |
| `make budgets` | port and reset budgets of the laid-out units, derived from synthesized tops into `syn/budgets` (`BUDGET_NETLISTS`, outside CI) |
| `make pnr` | unit-by-unit layout in the ASAP7 flow, with the per-unit checks of `syn/pnr_report.sh` (outside CI) |
| `make gates` | gate-level checks of a synthesized netlist: reset from X in Icarus and one top-level test in Verilator (outside CI) |
| `sh dv/stress.sh RUNS SEED` | a seeded sweep of the top-level stress test over its knobs (outside CI) |

`.ci/run` installs what these need and runs the checks side by side, each
into its own log under `build/ci`, then prints the logs with the test log
last. `make test`, `make coverage` and `make mutants` share one run of every
test (`dv/run_tests.sh suite`). Each bench is built once with assertions
and coverage, and the run is repeated only when a source, a test list or
the known-failure list has changed since. `make test` then reports the
verdicts, `make coverage` the coverage of the same run, and `make mutants`
takes each named test's length in cycles from it. Any one of the three can
be run alone. The tools used are Verilator 5.052, ccache, slang, Yosys
with `read_slang`, SymbiYosys with Yices and Bitwuzla, rumur, Icarus
Verilog and the OpenROAD flow scripts with the ASAP7 platform.

## Measured results

Measured on the training build with the L2 model, at the test's stated
latencies, by the make target named. The target is the specification's
figure. Release times count from the release's acceptance.

| figure | measured | target | make target |
|---|---|---|---|
| load hit, cache and scratchpad | cycle 4 | cycle 4 | `test` |
| 32 lanes to one bank (scratchpad and cache loads and stores, stores with the FIFO full, fills arriving, tries returned) | 35 cycles | 36 | `test` |
| 32 lanes to one bank, every MSHR busy and fills staged every two cycles | 36 cycles | 36 | `test` |
| streaming load misses, 60-cycle L2 read latency | 94 % of 64 B per cycle | 90 % | `test` |
| device release, 60-cycle WRITE_ACK, occupancy 8 / 16 / 32 / 48 / 63 | 82 / 98 / 130 / 162 / 192 cycles | 2 x occupancy + 72 | `test` |
| device release, FIFO at 63, 1 / 8 / 32 misses in flight, also behind a load request still issuing | 192 / 192 / 192 cycles | 198 | `test` |
| device release, one dirty line whose READ was sent just before it | 73 cycles | 74 | `test` |
| device release, FIFO at 63 with the eight oldest lines waiting for fills | 192 cycles | 198 | `test` |
| device release, one dirty line, 16 or 32 misses whose fills stream in around its WRITE_ACK | 68 cycles | 74 | `test` |
| device release, 16 misses with four load groups a line let go during it, occupancy 1 / 63 | 69 / 193 cycles | 74 / 198 | `test` |
| load or store with an empty lane mask, answered by one empty beat | cycle 4 | cycle 4 | `test` |
| device release behind two acquires and a held READ, FIFO at 63 | 249 cycles, missed | 198 | `test` |
| device release with evictions held under rule 3, FIFO at 63 | 299 cycles, missed | 198 | `test` |
| device release while an epoch-1 load waits to re-request a dirty line, occupancy 1 | 96 cycles, missed | 74 | `test` |
| device release behind one to four stores parked on fills in flight, occupancy 0 to 4, 60-cycle READ / fill held 100 or 200 cycles past acceptance | 126 to 140 / 176 and 276 cycles, missed | 72 to 80 / 72 | `test` |
| device release with acquires, evicting loads, scratchpad traffic, atomics or load replays around it, 48 rounds | every round within its bound, by 4 cycles or more | 2 x occupancy + 72 | `test` |
| device release after a far atomic that L2 answers 300 cycles after accepting it, FIFO empty | 305 cycles, missed | 72 | `test` |
| device release behind loads parked on a set (stress case), occupancy 2 | 147 and 116 cycles, missed | 76 | `test` |
| device release behind older loads in random traffic (stress case), occupancy 2 or 3 | 270, 140, 118 and 217 cycles, missed | 78 or 76 | `test` |
| device release behind evicted lines held under rule 3, both halves dirty, occupancy 4 / 44 / 63 (four evictions, or three and an early claim at 63) | 188 to 218 / 268 to 298 / 301 to 331 cycles, missed | 80 / 160 / 198 | `test` |
| device release, FIFO at 63 with 32 lines dirty in both halves, 32 misses sent just before it, L2 in any order / WRITE_ACKs first | 216 cycles, missed / 194 cycles | 198 | `test` |
| next load after an acquire of any scope, 0 / 16 / 32 misses in flight, fill staged, park pool full, replay train, back-to-back acquires, behind a store waiting for a payload slot or buffer entry, behind a far atomic, behind full write queues | in T in cycle 3 | 3 | `test` |
| next load after a device acquire, a fill or load replay in the idle D cycle behind three evicting store groups | in T in cycle 3 | 3 | `test` |
| next load after an acquire, sweep pending, also with 32 misses or under load at the epoch wrap | 253 / 253 / 258 cycles | 260 | `test` |
| first access after `rst_n`, after `l2_rst_n` | cycle 0 | cycle 0 | `test` |
| RTL line and branch coverage (rtl/ only, both builds), commit 707fb85 | 100.0 % / 98.1 %, every cover point hit | 90 % / 90 % | `coverage` |
| `.ci/run` on a clean clone, 8 cores idle / 2 cores shared | 19 min 58 s (commit dcf24bd) / 50 min 42 s (commit 209e061) | 30 min (aim) | `lint elab formal test coverage mutants` through `.ci/run` |
| proofs, commit 707fb85 | 17 of 17 (14 unbounded, 3 cover runs) | | `formal` |
| planted faults (39 rows), commit 707fb85 | 38 killed, 1 waived on an unbounded equivalence proof | every row killed, at most 2 waived | `mutants` |
| worst setup slack at 2.5 ns, slow corner, training top, commit 7013608 / inference top, commit 29b75a3 | +103.2 / +159.1 ps | 0 | `synth` |
| units laid out clean at 2.5 ns, WC and BC, with the unit budgets | 11 of 21 listed, 8 missed, 1 not routed, 1 fits no size (known issue, table below) | all | `pnr` |
| gate-level: reset from X, `random_fences` on the training netlist of commit 36ab2c9 (709,613 cells), not run since the tag store change | pass / pass | pass | `gates` |

The inference build measures a load hit in cycle 4, 35 cycles for 32
lanes to one bank, 94 % of the AXI read channel for streaming misses and
the acquire bound in cycle 3, also behind a store waiting for a write
buffer entry, and 253 with a sweep (`make test`). `make model`
checks both Murphi models, with the load try and the claim of a dirty line
whose fill is in flight, in about 60 s (Protocol models). The
training top synthesized to 709,898 cells and 164,735 um2 with 290 macros
(commit 7013608), and the inference top to 740,294 cells and 161,801 um2
with 266 macros (commit 29b75a3). Both keep every unit that is laid out
alone as a module (`make synth`). The layout runs unit by unit because the full design is far past what the
flow routes here. Each die is square and sized by the unit's cell and macro
area at 30 to 50 % utilization, with pins on all four edges, except the
tag arbiter's, which is sized for its pins. Every unit is mapped on RVT
cells, and in the units that missed setup on RVT cells alone timing
repair may swap a cell to LVT. A unit over
40,000 cells, or with more port bits than its die edge holds, runs at a
reduced size through parameters whose defaults stay at the shipped sizes.
Each unit's ports carry the budgets of `syn/budgets`, derived from the
synthesized tops (`make budgets`) so that the two sides of every unit
boundary add up to the period. `make pnr` gave these results at 2.5 ns, WC
and BC (Synthesis, Layout and gate-level results, where the cause of each
miss is given). Every miss is on a port path. Two routes of the synthesized
top that cross three or four units in one cycle are negative once port
buffers are charged at every crossing, so the budgets on them give each unit
less than its delay in the top (known issues).

| unit | laid out at | reason | result with the budgets |
|---|---|---|---|
| `spw_rst_sync`, `spw_regs`, `spw_fence`, `spw_write_hold`, `spw_amo_alu`, `spw_fill_stage` | full size, 40 % | (`spw_write_hold` has no clock port and is timed port to port) | clean |
| `spw_mshr` (with its park pool and fill stage) | 4 MSHRs, 16 park entries, 2 payload slots, 30 % | 40,350 cells at 8 MSHRs | clean |
| `spw_xbar` | 8 lanes, 40 % | 142,758 cells at 32 lanes | clean |
| `spw_plru` | full size, 40 %, LVT swap | no clock port, timed port to port | clean, +17.2 ps |
| `spw_l2_port` | full size, 40 %, LVT swap | | clean, +1.1 ps |
| `spw_amo` | 8 lanes, 35 %, LVT swap | 6,419 port bits at 32 lanes | clean, +36.6 ps |
| `spw_fe` | 4 lanes, 30 %, LVT swap | 42,912 cells at 8 lanes | setup missed, -0.5 ps on RVT cells (its run with the LVT swap was +12.9 ps after global routing and had not finished detailed routing when the session ended) |
| `spw_bank` | full size, 16 macros, 50 %, LVT swap | stands for the 16 identical banks | setup missed, -7.1 ps |
| `spw_axi_port` | full size, 40 %, LVT swap | | setup missed, -19.7 ps |
| `spw_wb` | 32-entry FIFO, 2 buffer entries, 40 %, LVT swap | 55,603 cells at full size | setup missed, -37.6 ps on RVT cells (not yet run with the LVT swap) |
| `spw_tag_store` | full size, 30 macros, 30 %, LVT swap | a hold buffer without a site at 40 % | setup missed, -74.6 ps |
| `spw_wt` | full size, 40 %, LVT swap | | setup missed, -76.6 ps on RVT cells (its run with the LVT swap was +0.2 ps after global routing and had not finished detailed routing when the session ended) |
| `spw_park_pool` alone | 8 MSHRs, 2 payload slots, 64 entries, 30 % | lays out its shipped 64-row macros | setup missed, -117.2 ps, hold at BC -43.1 ps |
| `spw_l2_mux` | 64 data bits, 40 % | 2,500 port bits at 512 data bits | setup missed, -197.8 ps (not run again, its budget leaves one path less than no time) |
| `spw_tag_arb` | full size, 165 um die, LVT swap | the die is sized for its 8,874 port bits | placed on RVT cells, not routed |
| `spw_tag_pipe` | no size fits | over 40,000 cells at every lane count | not laid out (its parts alone) |

Stress sweeps 1 to 5 ran 1,020 randomized runs (511 on the training top
and 509 on the inference top) with `sh dv/stress.sh`, which no make target
runs, on the RTL of commit 5104d37, which has the claim and atomic rules of
this tree. The release wait and the fence response order came later
(sweeps 7 and 8). No run hung, lost or repeated a response or returned
refused data. Two runs failed on
testbench faults, since fixed, and three missed the release bound from
acceptance behind older loads. Those three passed in the rerun only
because it judged them from a later moment (test plan, Stress sweep).
Sweep 8 (40 runs, commit ffa42de) passed every run, with every release
judged from acceptance. Sweep 7 (60 runs, RTL of commit 29dbf6e) passed with
its `+bound=2` releases judged from the later moment.

The block is not ready for a release, because `make pnr` does not pass on
every unit and the release bound (interface specification, Fences) is
missed. Counted from the release's acceptance, as the specification states
it, the bound is missed when the release waits on older loads, a store
parked on a fill or a far atomic, and when read data of misses delays the
drain of lines dirty in both halves (nine tests, listed as known
failures). Open items are listed under Known issues.
