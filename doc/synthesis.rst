Synthesis
=========

The training top ``spw_l1d_train`` is synthesized from ``rtl/spw_l1d_train.f``
in the stock OpenROAD flow on ASAP7 and timed after synthesis at a 2.5 ns clock
at the slow corner (WC: SS libraries, 0.63 V, 100 C). ``make synth`` runs the
flow in ``build/syn`` up to the synthesized netlist, times that netlist in
OpenROAD and prints the cell count, area, worst setup slack and the worst
paths through ``syn/report.sh``. The flow settings are in ``syn/config.mk``
and the constraints in ``syn/constraints.sdc``. The same config and SDC
synthesize a single unit when ``DESIGN_NAME`` is set on the flow's command
line.

Flow settings
-------------

=========================== ========================= ==========================================
setting                     value                     reason
=========================== ========================= ==========================================
``SYNTH_HDL_FRONTEND``      ``slang``                 reads the Verilog-2005 sources as lint does
``SYNTH_SLANG_ARGS``        ``--unroll-limit=65536``  the store image of ``spw_fe`` unrolls
                                                      256 x 32 loop iterations
``SYNTH_ARGS``              ``-noabc``                keeps the parallel-prefix adders (below)
``ADDER_MAP_FILE``          empty                     the platform map builds full-adder chains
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
pins also gate the port handshakes. There are no false or multicycle paths.
The timing step after synthesis turns off recovery and removal checks,
because the reset trees are not buffered before placement. They are timed
in ``make pnr``.

Results
-------

The full design reaches technology mapping, but ABC did not finish mapping
it in the time available, so no full-design figures exist yet. Every array
passed the flow's memory check, and the front end and coarse synthesis of
the whole design took about 6 minutes in 1.8 GB. The flattened design
reached ABC as 480,170 generic gates, of which ``spw_fe`` alone is 212,659.

========================= ========= ====== ========== ================= =================
run                       cells     macros area (um2) worst setup slack state
========================= ========= ====== ========== ================= =================
``spw_l1d_train``                   290                                 ABC not finished
                                                                        after 64 minutes
``spw_tag_pipe``          51,527    30     14,232     -248 ps           finished in
                                                                        3.4 minutes
``spw_fe``                                                              ABC not finished
                                                                        after 46 minutes
``spw_mshr``, ``spw_wb``,                                               not run
``spw_bank_array``
========================= ========= ====== ========== ================= =================

The macro count of the full design follows from the RAM mapping above.
Areas include the macros.

Unit paths
~~~~~~~~~~

A unit run applies the port budget to ports that are flops or short
paths in the full design, so its port paths are pessimistic by up to the
750 ps input delay. The worst ``spw_tag_pipe`` paths are listed by group.

=========== ========================== ============================= ===================================
slack (ps)  start                      end                           logic
=========== ========================== ============================= ===================================
-248        ``fe_kind`` (port)         ``u_arb.t_line``              D-stage credit check, slot priority,
                                                                     grant and the op-field select
-67         ``fe_kind`` (port)         tag and dirty RAM inputs      same grant, then the RAM read enable
                                                                     and set address
14 to 76    ``cfg_ways`` (port)        ``t_wb_enq_valid``,           carved-way mask into victim choice
                                       ``t_bk_wr``, ``t_bk_rd``,     and the T-stage bank commands
                                       ``t_bk_row``
665         ``u_arb.early_q``          ``u_arb.t_line``              worst register-to-register path
846         ``u_arb.early_q``          tag and dirty RAM inputs
998         tag RAM read data          ``fwd_dirty_mask``            T-to-D forwarding capture
=========== ========================== ============================= ===================================

In the full design ``fe_kind`` leaves a flop in ``spw_fe`` and ``cfg_ways``
a flop in ``spw_regs``, so these paths lose most of the 750 ps input delay.
On both ``t_line`` paths about 1 ns is one AO21 gate driving 31 loads,
which ABC left unbuffered and placement resizes.

Open items
----------

============================================ ========================================================
item                                         proposed action
============================================ ========================================================
Full-design mapping does not finish within   Reduce the ``spw_fe`` store image. ``spw_fe`` holds 44%
an hour on one core.                         of the generic gates, and its store image compares each
                                             of 256 byte slots against all 32 lanes with a first-hit
                                             chain per byte. A candidate is to register each lane's bank
                                             word and byte strobes at acceptance and resolve the
                                             winning lane per byte as a 5-bit index, which leaves one
                                             32-to-1 byte mux per slot. ``SYNTH_HIERARCHICAL = 1``,
                                             which maps each kept module once, was not tried.
``spw_tag_pipe`` D-stage grant to ``t_line``  No RTL change while the full design has not been timed.
and to the tag and dirty RAM inputs fails    If the full run confirms it, precompute the per-source
at unit level.                               credit and bank checks into flops one cycle ahead, so
                                             that D only resolves the priority and drives the
                                             one-hot grant into the field selects.
Remaining units and every failing path of    Rerun ``make synth`` when mapping completes and fill in
the full design.                             this page from ``syn/report.sh``.
============================================ ========================================================

What was run
------------

``make synth`` runs the flow to ``1_synth.odb``, then a timing step in
OpenROAD that loads both corners, reports the worst setup slack, the total
negative slack and the worst path to each of the 1,000 worst endpoints at
WC into ``synth_timing.rpt``, and then ``syn/report.sh``, which fails if a
report or a figure it needs is missing.

The following were run, at most 2 cores for the flow:

* the adder probe in three settings, through synthesis and timing
* a random comparison of both RAM wrappers with ``SPW_SRAM_MACROS`` against
  their behavioural branch (200,000 cycles in Icarus, with register-file
  models written for the test), with no mismatch
* Verilator and slang lint of both wrappers with the define set
* the full design, started and stopped in ABC as stated above
* ``spw_tag_pipe`` through synthesis and timing, ``spw_fe`` into ABC

Not run: the full-design timing step, the units ``spw_mshr``, ``spw_wb``
and ``spw_bank_array``, hold at BC, and anything after synthesis
(``make pnr``).
