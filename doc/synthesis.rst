Synthesis
=========

The training top ``spw_l1d_train`` is synthesized from ``rtl/spw_l1d_train.f``
in the stock OpenROAD flow on ASAP7 and timed after synthesis at a 2.5 ns clock
at the slow corner (WC: SS libraries, 0.63 V, 100 C). ``make synth`` runs the
flow in ``$(BUILD)/syn`` up to the synthesized netlist, times that netlist in
OpenROAD with ``syn/timing.tcl`` and prints the cell count, area, worst setup
slack and the worst paths through ``syn/report.sh``. The flow settings are in
``syn/config.mk`` and the constraints in ``syn/constraints.sdc``. The same
config and SDC synthesize a single unit with ``make synth SYN_TOP=<module>``.

Flow settings
-------------

=========================== ========================= ==========================================
setting                     value                     reason
=========================== ========================= ==========================================
``SYNTH_HDL_FRONTEND``      ``slang``                 reads the Verilog-2005 sources as lint does
``SYNTH_ARGS``              ``-noabc``                keeps the parallel-prefix adders (below)
``ADDER_MAP_FILE``          empty                     the platform map builds full-adder chains
``SYNTH_HIERARCHICAL``      1                         units above 1,000 gate equivalents are
                                                      kept and mapped one at a time
``ABC_AREA``                1                         one ``dch`` and ``map`` pass instead of the
                                                      five restructuring rounds of the speed
                                                      script, which bounds the mapping time
``VERILOG_DEFINES``         ``-DSPW_SRAM_MACROS``     maps the RAM wrappers onto macros
``CORNER``                  ``WC``                    cells are mapped with the slow libraries
``CORNERS``                 ``WC BC``                 both corners are loaded for timing
``MACRO_PLACE_HALO``        ``2 2``
``GDS_ALLOW_EMPTY``         ``fake.*``                the macros have no layout
``NUM_CORES``               2
=========================== ========================= ==========================================

The adder choice was checked on a probe of one 32-bit and one 64-bit
registered adder at the same clock and corner.

===================================== ============ ===========
settings                              worst adder  probe area
===================================== ============ ===========
``-noabc``, empty ``ADDER_MAP_FILE``  584 ps       204 um2
default, empty ``ADDER_MAP_FILE``     869 ps       180 um2
``-noabc``, platform adder map        686 ps       185 um2
===================================== ============ ===========

``-noabc`` with no adder map is the fastest, at about 13% more probe area
than the default, so it is used.

RAM mapping
-----------

Every array above 4,096 bits is a macro. Write queues, staging, payloads,
the write-back buffer and the FIFO stay in flops.

======================= ================== ================== ====== ======
RAM                     size (bits)        macro              each   total
======================= ================== ================== ====== ======
data bank (x16)         1024 x 128, bytes  fakeregfile_128x64 16     256
tag state               256 x 192          fakeregfile_128x64 6      6
dirty mask (x6)         256 x 128          fakeregfile_128x64 4      24
park pool lane info     64 x 223           fakeregfile_64x64  4      4
======================= ================== ================== ====== ======

``fakeregfile_128x64`` is the only platform macro with a write mask, so the
data banks use it as a single port, with both clocks on ``clk``, the read and
write addresses tied together and each byte enable driving eight mask bits.
A bank takes 16 tiles (8 row blocks of 2 columns) and 4,403 um2 of macro,
where byte-wide ``fakeram_512x8`` columns took 32 macros and 5,504 um2. The
read data passes an 8-to-1 block mux, selected by a flop loaded with the
read address. The Liberty view gives no function for ``wmask_in``, and the
mapping takes it as one bit per data bit, active high. The platform's own
Verilog model of the register file has the single-port pin names, so a
simulation of the macro build needs models of its own.

Constraints
-----------

============================ ========= ========= =================================
constraint                   max       min       ports
============================ ========= ========= =================================
clock ``clk``                2500 ps             ``clk``
input delay                  750 ps    0 ps      every input but ``clk``
output delay                 750 ps    0 ps      every output
============================ ========= ========= =================================

The port budget is 30% of the period on each side, which leaves the core
and the L2 their own flop and a short path to it. The resets get the same
budget because both are deasserted synchronously to ``clk`` and the raw
pins also gate the port handshakes. Port delays are measured from the
clock at the clock pin of one of the design's own flops (``-reference_pin``)
rather than from the ideal edge, because the logic on the far side of a port
is clocked from the same tree. Before the clock tree is built the two are the
same. After it, a minimum delay of zero from the ideal edge would have to be
padded with hold buffers for the whole insertion delay on every input. The
SDC has no false or multicycle paths. The reset trees are not buffered before placement (the core reset
alone has 6,481 loads), so the timing step after synthesis turns off
recovery and removal checks and leaves out the paths that start at a reset
pin (``rst_n``, ``l2_rst_n``) or at the last stage of a reset synchronizer.
These are timed in ``make pnr``.

Front-end store image
---------------------

The store image of ``spw_fe`` selects, for each of the 256 byte slots of the
16 banks, the byte of the highest bundle lane that writes it. It is built in
three steps from the D registers:

* each lane decodes its bank and word (``a[7:2]``) into one of 64 word
  enables, gated by store and bundle membership;
* each lane compares its word with every higher lane and keeps only the
  strobe bits that no higher lane of the same word also sets, so at most one
  lane wins each byte slot;
* each slot ANDs the word enables with the winning strobes into a one-hot
  lane select, and every data bit is an AND-OR over the 32 lanes. The byte
  enable is the OR of the select.

The first version ran a first-hit chain over the 32 lanes in every byte slot.
Generic gate counts (Yosys ``synth -flatten -noabc``, ``spw_fe`` alone):

=================================================== ===============
version                                             generic gates
=================================================== ===============
per-slot first-hit chain                            212,414
per-lane winning strobes, one-hot AND-OR            203,754
the same, image outputs tied off                    39,482
new image, prefix searches                          203,972
=================================================== ===============

The image falls from about 172,900 to 164,300 gates. Most of what remains is
the data selection itself, a 2,048-bit output with 32 candidates per bit,
which takes 32 AND and 31 OR gates per bit (129,000 gates) in any AND-OR
form. A 5-bit winner index with a 32-to-1 mux tree has fewer generic gates but
mapped 39% larger on a one-slot probe (48.6 against 35.1 um2), because ASAP7
has no multiplexer cell. The gain is in structure rather than size. Every
slot is a balanced select of depth 5 with no priority chain.

Results
-------

The full design now completes synthesis with ``SYNTH_HIERARCHICAL = 1`` and
``ABC_AREA = 1``, in 52 to 54 minutes on a shared machine, of which ABC on
``spw_fe`` takes 21 to 28 minutes. The reworked store image did not shorten
mapping (1,962 s of CPU against 1,604 s), so the flow settings are what made
the run finish. The first row is the first front end with the new flow
settings, the second is the reworked store image with the grouping of the
first version, and the third is the reworked ``spw_fe`` run alone
(``make synth SYN_TOP=spw_fe``) before the atomic routing was added.

============================== ======== ====== ========== ======== ======== =========
run                            cells    macros area (um2) WNS (ps) TNS (ns) synthesis
============================== ======== ====== ========== ======== ======== =========
``spw_l1d_train``, first FE    626,598  290    153,028    -5,390   -6,195   52 min
``spw_l1d_train``, new image   605,723  290    151,574    -5,505   -8,249   54 min
``spw_fe`` alone, reworked     160,021  0      17,627     +372     0        23 min
============================== ======== ====== ========== ======== ======== =========

Areas include the macros (79,617 um2 for 286 ``fakeregfile_128x64`` and 4
``fakeregfile_64x64``). The new image brings the local logic of ``spw_fe``
in the full design from 166,444 cells (17,716 um2) to 146,335 cells
(16,304 um2). The reworked ``spw_fe`` meets 2.5 ns alone, with every port at
the 750 ps budget. Its worst paths run from ``cfg_spad_base`` through the
window compare and the grouping into the bundle flops (+372 ps), its worst
register-to-register path from ``skid_valid`` into the bank masks has
+1,006 ps, and the store image reaches its output ports with +714 ps. The logic of the
first full run is divided as follows.

==================== ======== ==========
unit (local logic)   cells    area (um2)
==================== ======== ==========
``spw_fe``           166,444  17,716
``spw_xbar``         142,758  14,916
``spw_park_pool``    51,267   6,694
``spw_wb``           38,647   5,679
``spw_mshr``         42,244   5,033
``spw_tag_pipe``     32,509   3,261
``spw_tag_arb``      20,147   2,711
``spw_l2_port``      8,396    1,371
``spw_fill_stage``   7,213    1,229
``spw_bank``, each   4,700    645
==================== ======== ==========

Worst paths
~~~~~~~~~~~

``syn/report.sh`` lists the worst path of each endpoint bus, once over all
paths and once over register-to-register paths only. The table gives both
lists of the full run with the new image (``make synth``). Port paths apply
the 750 ps input or output delay.

=========== ============================== ================================ =========================================
slack (ps)  start                          end                              logic
=========== ============================== ================================ =========================================
-5,505      ``req_op`` (port)              ``u_fe.fe_s_rd_banks``           region decode, then the lane-by-lane
                                                                            searches for the cache line and for the
                                                                            row of each bank, the member compares and
                                                                            the per-bank OR of the members, each
                                                                            written as a 32-step chain
-5,491      ``req_op`` (port)              ``u_fe.fe_s_wr_banks``           same chain
-5,458      ``req_op`` (port)              ``u_fe.fe_c_wr_banks``           same chain
-5,002      ``u_fe.skid_valid``            ``u_fe.fe_s_rd_banks``           same chain from the skid select
            (register)
-4,986      ``u_fe.skid_valid``            ``u_fe.fe_s_wr_banks``           same
-4,978      ``u_fe.skid_valid``            ``u_fe.fe_c_wr_banks``           same
-1,582      ``u_fe.skid_valid``            ``u_tag_pipe.fwd_dirty_mask``    ``skid_valid`` selects about 2,500 source
                                                                            bits. ABC buffers it as a serial chain of
                                                                            about 35 buffers (1.3 ns), and
                                                                            ``fe_store_wait`` hangs off its end into
                                                                            ``spw_wb`` and the tag arbiter, where one
                                                                            INVx1 drives 31 loads (151 fF, 975 ps)
-1,581      ``u_fe.skid_valid``            ``u_tag_pipe.fwd_tag_word``      same
-1,563      ``u_fe.skid_valid``            ``u_tag_pipe.fwd_tag_q``         same
-1,494      ``u_fe.skid_valid``            ``u_tag_pipe.fwd_dirty_q``       same
-973        ``u_fe.skid_valid``            tag and dirty RAM macro inputs   same chain, then the tag arbiter grant
-968        ``u_bank.head``                bank macro ``wen_in``            write-queue head select. One AO221 drives
                                                                            the enable of 65 macro pins (321 fF) for
                                                                            2.1 ns
-909        ``u_fe.skid_valid``            ``u_fe.fe_c_lanes``,             the serial buffer chain into the grouping
                                           ``fe_s_lanes``, ``d_rest``
=========== ============================== ================================ =========================================

The 1,000 endpoints that each report reads all lie in the front end, the
tag pipeline and the bank write path, so the other units have no path in
the lists. The first full run has the same paths, with slacks up to 260 ps
better.

Open items
----------

================================================ =====================================================
item                                             proposed action
================================================ =====================================================
``spw_fe`` grouping, from the ports and          Fixed in the current ``spw_fe``. The lowest pending
``skid_valid`` to the bundle flops (-5.5 ns)     lane of the cache group, of each bank and of the
                                                 lanes in error is taken as ``mask & -mask``, which
                                                 the flow maps onto its prefix adder, every field of
                                                 the chosen lane is an AND-OR over the lanes, and the
                                                 bank masks are one OR per bank. The timing of the
                                                 unit is in the table above.
``fe_err_addr`` (-797 ps)                        In the full run with the new image, 3.0 ns of this
                                                 path is the serial buffer chain on ``skid_valid``
                                                 (56 buffers), and four gates follow it, so the fix
                                                 is the one below.
``skid_valid`` fanout in ``spw_fe`` (up to       Drive the source select from a copy of the skid flag
-1.6 ns through the serial buffer chain)         per group of lanes (for example eight copies of about
                                                 300 loads each) and keep ``skid_valid`` for
                                                 ``fe_store_wait``, ``fe_idle`` and the port. The
                                                 copies must be kept apart in synthesis, or Yosys
                                                 merges the equal flops. Placement rebuilds the chain
                                                 as a tree, so the figure is pessimistic.
Bank write-queue head to the macro enables       In ``spw_bank``, register the macro enable and
(-968 ps)                                        address one cycle ahead, or drive each row block
                                                 from its own copy, so that no gate drives 65 macro
                                                 pins. Not changed here.
Tag arbiter grant into ``t_line`` and the RAM    Seen in the first ``spw_tag_pipe`` run (-248 ps) and
inputs                                           not changed. One gate drives 31 loads unbuffered
                                                 after synthesis. Precompute the per-source credit
                                                 and bank checks one cycle ahead.
``spw_xbar`` is the second largest unit          Not examined. It maps to 142,758 cells, about as many
(14,916 um2)                                     as the front end.
The design is far past 40,000 cells.             ``make pnr`` must run unit by unit or at reduced
                                                 sizes.
================================================ =====================================================

What was run
------------

``make synth`` runs the flow to ``1_synth.odb``, then ``syn/timing.tcl`` in
OpenROAD, which loads both corners and writes the worst setup slack, the
total negative slack and the worst path to each of the 1,000 worst endpoints
at WC into ``synth_timing.rpt``, and the same for register-to-register paths
into ``synth_timing_reg.rpt``. ``syn/report.sh`` then prints the figures and
fails if a report or a figure is missing.

The following were run, at most 2 cores for the flow:

* the full design with the first front end and with the new store image,
  each through synthesis and then the timing step in its final form
* ``spw_fe`` alone through ``make synth SYN_TOP=spw_fe``, before the atomic
  routing was added and in a version that gathered the row bits inside the
  bank loop (the same logic, which exceeded slang's default unroll limit and
  was run with ``--unroll-limit=65536``)
* ``make elab`` and Verilator and slang lint of ``spw_fe`` on the current
  sources
* Yosys generic gate counts of ``spw_fe`` in each version and the one-slot
  mapping probes of the store image
* the ``spw_fe`` unit testbench on the reworked front end before the atomic
  routing was added (6,008 requests, 28,629 bundles, pass) and the
  top-level test list on the same sources. Every test that the testbench
  implements passes except ``acquire_bound``, which measures 52 cycles
  against a limit of 3 and fails the same way with the first front end.

Not run: the full design with the current front end, the units ``spw_mshr``,
``spw_wb`` and ``spw_bank_array`` alone, hold at BC, and anything after
synthesis (``make pnr``).

Layout
------

The full design is far past the 40,000 cells that the flow routes on the
project machines, so ``make pnr`` lays it out unit by unit. Each unit in
``PNR_UNITS`` is run as a top of its own through the stock flow to
``finish`` in ``$(BUILD)/pnr`` (or ``PNR_BUILD``), one at a time, with
``PNR_CORES`` threads (3 by default). Every unit takes ``syn/config.mk`` and
``syn/constraints.sdc`` through ``syn/pnr.mk``, which adds the floorplan
settings and the few per-unit settings below. The ports of a unit carry the
SDC's 750 ps budgets in place of the neighbouring units.

After ``finish``, ``syn/pnr_check.tcl`` loads the final database and its
extracted parasitics in OpenROAD with recovery and removal checks turned on
and writes ``pnr_check.rpt``: the cell count without fill and tap cells, the
macro count, the cell area, whether every net is routed, and the worst setup
and hold slack at each corner. Recovery counts as setup and removal as hold,
so the reset trees are timed here. ``syn/pnr_report.sh`` then prints one row
per unit and fails on a missing or unparsed report, an unrouted net, a
router DRC violation (the router's own count or its last DRC report) or a
negative setup or hold slack at either corner.

============================ ============ ==============================================
setting                      value        reason
============================ ============ ==============================================
``CORE_UTILIZATION``         40           leaves room for the hold and repair buffers
``PLACE_DENSITY_LB_ADDON``   0.20         spreads the cells above the lowest density
                                          that fits, which leaves room for routing
``IO_PLACER_H``              ``M4 M6``    the units pass whole lines between them, so
``IO_PLACER_V``              ``M5 M7``    pins go on two layer pairs to fit the edge
``CORE_UTILIZATION``         30, 15, 20   ``spw_amo``, ``spw_tag_arb`` and ``spw_tag_pipe``
(per unit)                                have 6,419, 8,862 and 15,388 port bits, more
                                          than the edge of a 40% die holds, so the die
                                          is sized by the pins
============================ ============ ==============================================

Units past 40,000 cells run at a reduced size through their own parameters,
whose defaults stay at the shipped values.

=================== ============================== ======================================
unit                laid out at                    reason
=================== ============================== ======================================
``spw_bank``        full size, with its 16         one of the 16 identical banks of
                    ``fakeregfile_128x64``         ``spw_bank_array``, which adds only
                                                   wiring
``spw_park_pool``   8 MSHRs, 2 payload slots       51,267 cells at full size and 48,620
                    (36,909 cells)                 with 8 MSHRs alone. The 64 entries
                                                   stay because the lane-info RAM is tiled
                                                   from 64-row macros
``spw_xbar``        8 lanes (``LANES``, 35,852     142,758 cells at 32 lanes
                    cells)
other units         full size                      under 40,000 cells
``spw_fe``          not laid out                   166,444 cells and no size parameter.
                                                   The unit was being reworked while these
                                                   runs were made
``spw_mshr``        not laid out                   holds the park pool and the fill stage,
                                                   which alone come to more than 40,000
                                                   cells at the sizes its parameters allow.
                                                   Both are laid out as units
=================== ============================== ======================================

The tops (``spw_l1d_train``, ``spw_core``) and the inference units
(``spw_wt``, ``spw_axi_port``) are not in the list. ``spw_plru`` is laid out
inside ``spw_tag_pipe``.

Gate-level simulation
---------------------

``make gates`` runs two checks on a synthesized netlist of the training top,
named by ``GATE_NETLIST`` (by default the ``1_2_yosys.v`` of ``make synth``).
The netlist is read with the ASAP7 cell models of the flow
(``$FLOW_HOME/platforms/asap7/verilog/stdcell``, the RVT files and
``empty.v``) and the register file models of the bank testbench
(``dv/unit/bank_array``). ``GATE_CHECKS`` selects the checks (``reset top``
by default).

========================= =========== ===================================================
check                     simulator   pass condition
========================= =========== ===================================================
``gates_reset_from_x``    Icarus      ``dv/gates/tb_gates_reset.sv`` starts every net and
                                      flop at X, holds ``rst_n`` and ``l2_rst_n`` low for
                                      8 cycles with idle inputs, and then checks at every
                                      falling edge for 300 cycles that ``req_ready``,
                                      ``rsp_valid``, ``rsp_lane_mask``, ``rsp_lane_err``,
                                      ``rsp_fence``, ``rsp_fence_err``, ``apb_pready``,
                                      ``apb_pslverr``, ``irq``, ``l2_req_valid`` and
                                      ``l2_rsp_ready`` hold no X or Z
``gates_<GATE_TEST>``     Verilator   the top-level testbench, built from the netlist in
                                      place of ``rtl/spw_l1d_train.f`` and without the
                                      bound checkers, passes ``GATE_TEST`` (by default
                                      ``random_fences``, which mixes cache misses,
                                      stores, scratchpad accesses and fences and ends
                                      with a device release) with the plusargs of its
                                      line in ``dv/tests/list.txt``
========================= =========== ===================================================

The size of the full netlist sets the memory. Measured on the
``spw_park_pool`` part of the netlist (55,240 cells), Icarus took 640 MB to
compile and 241 MB to run, and Verilator took 1.3 GB to check the sources
alone. Scaled to the 669,548 cells of the training top, that is about 8 GB
for Icarus and about 16 GB for Verilator before the C++ compile.

Layout and gate-level results
-----------------------------

``make pnr`` results so far, at 2.5 ns. Slacks are in ps, setup includes
recovery and hold includes removal, and the wall time and peak memory (of
the largest process) are for the whole flow of the unit with 3 threads on a
shared machine.

==================== ====== ====== ========= ======== ======= ======== ======= === ====== ====== ======
unit                 cells  macros area um2  setup WC hold BC setup BC hold WC DRC routed wall   memory
==================== ====== ====== ========= ======== ======= ======== ======= === ====== ====== ======
``spw_bank``         7,613  16     5,490     +702.8   +6.6    +909.0   +25.6   0   yes    79 min 4.8 GB
``spw_fill_stage``   10,194 0      1,491     +833.3   +1.5    +922.2   +13.5   0   yes    37 min 3.3 GB
==================== ====== ====== ========= ======== ======= ======== ======= === ====== ====== ======

In ``spw_bank`` the path from the write-queue head to the macro enables,
which failed by 968 ps after synthesis of the full design, meets timing after
layout. The worst setup path of the unit runs from the queue head to
``b_rdata``, and the worst removal check is on the ``rst_n`` tree (+9.9 ps
at BC). The router reached zero violations in its seventh iteration.

Not run yet: the other units of ``PNR_UNITS``, which are queued behind these
two and take about as long each on a shared machine.

The gate-level checks were run on the ``1_2_yosys.v`` netlist of the last
full ``make synth`` run of the training top (669,548 cells, 290 macros).

========================= ======== ====================================================
check                     result   notes
========================= ======== ====================================================
``gates_reset_from_x``    pass     no X or Z on any checked output in 300 cycles.
                                   236 s in all, 7.4 GB peak (Icarus compile)
``gates_random_fences``   not run  needs about 16 GB for Verilator alone, more than
                                   the share of a shared machine
========================= ======== ====================================================

The ``make gates`` scripts were also run on the RTL of the training top with
``SPW_SRAM_MACROS`` defined, preprocessed into one file, so that every RAM
wrapper is built from the register file models. Both checks pass there
(``random_fences``: 601 requests, 37 fences, 850 L2 writes).
