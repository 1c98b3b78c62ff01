Synthesis
=========

Both tops are synthesized in the stock OpenROAD flow on ASAP7 and timed after
synthesis at a 2.5 ns clock at the slow corner (WC: SS libraries, 0.63 V,
100 C). ``make synth`` runs the flow in ``$(BUILD)/syn`` up to the
synthesized netlist, times that netlist in OpenROAD with ``syn/timing.tcl``
and prints the cell count, area, worst setup slack and the worst paths
through ``syn/report.sh``. The flow settings are in ``syn/config.mk`` and the
constraints in ``syn/constraints.sdc``. ``SYN_TOP`` selects the design
(``spw_l1d_train`` by default). A top is read from its own file list
(``rtl/spw_l1d_train.f`` or ``rtl/spw_l1d_infer.f``), and a single unit is
read from both lists, so ``make synth SYN_TOP=spw_wt`` works as well as
``make synth SYN_TOP=spw_bank``.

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

A ``spw_sram_1r1w`` of 32 rows or fewer is tiled from ``fakeregfile_32x46``
instead (82 um2 in the Liberty view against 229 um2 for ``fakeregfile_64x64``),
and a RAM shallower than its tile ties the upper row bits low. No shipped RAM
is that small. The lane-info RAM of the reduced ``spw_mshr`` layout
(16 x 223) takes five such tiles.

``fakeregfile_128x64`` is the only platform macro with a write mask, so the
data banks use it as a single port with both clocks on ``clk`` and each byte
enable driving eight mask bits. The read pins take the row from T, and the
write pins take the oldest write-queue entry from its own register in
``spw_bank``, so the write side of the macro is driven from flops and only
the write enable waits for ``t_rd``. A bank takes 16 tiles (8 row blocks of 2
columns) and 4,403 um2 of macro, where byte-wide ``fakeram_512x8`` columns
took 32 macros and 5,504 um2. The read data passes an 8-to-1 block mux,
selected by a flop loaded with the read address. The Liberty view gives no
function for ``wmask_in``, and the mapping takes it as one bit per data bit,
active high. The platform's own
Verilog model of the register file has the single-port pin names, so a
simulation of the macro build needs models of its own.

Hierarchical mapping
--------------------

With ``SYNTH_HIERARCHICAL`` ABC maps each kept module alone and buffers only
the loads it can see. A net that leaves a module counts as one light load,
and a macro pin counts as one output, so a gate that drives another module
or a row of macro pins stays unbuffered until placement. In the runs below
such nets were the longest stages of the failing paths: one gate of
``spw_bank`` drove 65 macro pins (2.1 ns), the tag arbiter's read set drove
30 tag and dirty RAM pins (151 fF, 980 ps). Inside a module a very large
fanout is buffered as a serial chain, and the skid flag of ``spw_fe``, which
selected about 3,500 bits, passed 18 buffers (810 ps). The RTL therefore
gives such nets their own drivers:

* the bank write port is driven from the head register, and the RAM wrappers
  AND the read address and the write mask of each row block with that
  block's select, so an address bit from outside drives one gate per row
  block instead of every macro pin;
* ``spw_fe`` keeps one copy of the skid flag for the request header and one
  per lane, each updated from its own output so that synthesis cannot merge
  them, and ``skid_valid`` itself feeds only the port and idle logic;
* ``spw_bank`` registers ``wq_avail`` and ``wq_hold`` from the next counts,
  so the tag arbiter reads them at clock-to-q.

The bound checkers assert that the head register equals the queue head and
that every skid copy equals ``skid_valid``.

Dirty FIFO removal
------------------

The dirty FIFO of ``spw_wb`` keeps its entries packed from index 0. When T
removes an entry (a capture, a dropped claim or a claim moved to the tail),
every entry behind it takes the contents of its successor in the same cycle.
The removal key arrives late, because the way of an eviction is the victim
that T chooses after the park-pool lookup. The search is therefore arranged
so that the late signals enter last:

* while a claim is in T (``claim_inflight``) the key is the claim's own
  registers, otherwise the set and way of the capture. A capture matches on
  (set, way) alone, because a frame with dirty bytes has exactly one entry
  and that entry holds the frame's tag. A claim also compares the tag, since
  its frame may have been refilled after the grant;
* for each of the eight values of the way field, the entries whose set (and
  tag, for a claim) match and whose way holds that value form a prefix OR in
  six doubling steps, so each entry knows whether a match lies at or before
  it;
* the key way selects one of the eight prefix vectors, and the removal
  request of T gates the result into the shift enables. The append position
  is decoded from the count for both outcomes and selected by the removal.

The earlier form compared the full key in each of the 64 entries and ran a
64-step OR chain behind the compare. With ``make synth SYN_TOP=spw_wb`` the
new form takes 660 ps from ``t_wb_cap_way``, 552 ps from ``t_wb_cap_valid``
and 936 ps from the early ``t_wb_cap_set`` to the FIFO registers, where the
full run of the training top had 1,368 ps from the capture way at the unit
boundary to ``fifo_valid``. Alone, the unit mapped to 57,664 cells
(8,121 um2) before the write hold moved out. The ``wb_once`` and
``wb_count`` proofs of ``make formal`` pass on the new form.

Atomic op selection
-------------------

``spw_amo`` presents one op to the tag arbiter and loads the next one in the
cycle the arbiter grants it. The candidates for the next op leave out the op
on display (``amo_op_valid``) rather than the granted op. The next op is
loaded only when the displayed op is granted or none is displayed, so the
two sets are the same whenever the picks are used. The grant, which comes
from the arbiter after the claim request of ``spw_wb`` and the presented MSHR
op, then reaches the op registers only through their load enable. With
``make synth SYN_TOP=spw_amo`` the path from ``amo_op_grant`` to the op
registers takes 355 ps, where the full run of the training top had 1,141 ps
from the grant at the unit boundary to ``amo_op_lanes``. ``fe_store_wait`` is
unchanged, so the early claims for an admitted store start in the same cycle
as before.

WRITE select of the write-back unit
-----------------------------------

The next WRITE of ``spw_wb`` comes from buffer entry ``wr_idx``, which is the
stuck entry or the oldest entry that may send. Every entry forms its own
WRITE fields from registered state: the half still to send, its mask,
block and scope, and its data from the buffer or from ``b_wb_cap_data``.
A one-hot form of ``wr_idx`` then selects one entry through a single
AND-OR. The earlier form encoded the pick into ``wr_idx``, looked up the
entry's sent flags to choose the half, and only then selected the 576
data and mask bits, so the rule 3 hold and the pick passed an index
decode and a half select on their way to the port. The two forms are
proved to give the same outputs in every cycle from any input (Formal
proofs, Write select equivalence).

The figures below come from ``make synth SYN_TOP=spw_wb``, at the shipped
size and at the layout size (``VERILOG_TOP_PARAMS="FIFO 32 WBB 2"``, as the
layout config passes it). Slacks are in ps at WC.

=========================== ====== ========== ======== ======== ==============================
run                         cells  area (um2) WNS      TNS (ns) worst path
=========================== ====== ========== ======== ======== ==============================
full size, indexed select   57,004 8,079      -120.7   -62.6    ``fence_e`` to ``wr_mask``
full size, one-hot select   55,603 7,842      +104.4   0        ``fence_e`` to ``wr_data``
layout size, indexed select 37,340 5,149      +104.1   0        ``fence_e`` to ``wr_data``
layout size, one-hot select 32,672 4,719      +198.9   0        ``fence_e`` to ``wr_block``
=========================== ====== ========== ======== ======== ==============================

At full size the path of the earlier form passed 342 ps in ``u_hold``
(``fence_e`` less the entry epoch and the compare with each load epoch),
about 430 ps of pick, index and half select, and a serial chain of five
buffers on the select (290 ps). The one-hot select shortens the middle
part. Registered copies of E and E+1 feeding two copies of the hold, with
``epoch_adv`` choosing one, were also tried at full size. They took
``fence_e`` off the path but left ``mshr_old_unsent`` to ``wr_mask`` at
-23.9 ps, because the choice added a gate to the load-group inputs, and
they rely on ``fence_e`` moving only with ``epoch_adv``. They were not
kept.

Constraints
-----------

Every run has one clock, ``clk``, at 2,500 ps. Port delays are measured
from the clock at the clock pin of one of the design's own flops
(``-reference_pin``) rather than from the ideal edge, because the logic on
the far side of a port is clocked from the same tree. Before the clock tree
is built the two are the same. After it, a minimum delay of zero from the
ideal edge would have to be padded with hold buffers for the whole insertion
delay on every input. A unit without a clock port (``spw_write_hold`` and
``spw_plru``) is timed from port to port against a virtual clock of the same
period.

=============================== ====================== ==========================================
constraint                      value                  ports
=============================== ====================== ==========================================
clock ``clk``                   2,500 ps               ``clk``
driving cell                    ``BUFx2_ASAP7_75t_R``  every input but ``clk``
load                            5 fF                   every output
minimum input and output delay  0 ps                   every port but ``clk``
maximum input and output delay  750 ps                 the tops, and a unit without a budget file
maximum input and output delay  budget file            every unit of ``PNR_UNITS`` and
                                                       ``PNR_UNFIT``
=============================== ====================== ==========================================

The driving cell stands for the output buffer of the neighbouring unit. The
load stands for the input buffer of the receiving unit (0.51 fF) and about
25 um of wire at the flow's 0.173 fF/um. At the chip boundary of the tops
each side keeps 30% of the period. A minimum delay of zero composes across a
unit boundary, because the driving flop's clock-to-output is never negative
and the receiving unit pads its own hold from zero.

Port budgets
~~~~~~~~~~~~

A unit that is laid out alone sees its neighbours only through its port
delays. For a path between two units to be bounded by the period, the
output delay of the driving port plus the input delay of the receiving port
must be at least 2,500 ps on every boundary. ``syn/budgets.tcl`` derives such
budgets in OpenSTA from both synthesized tops, which keep every unit of
``PNR_UNITS`` and ``PNR_UNFIT`` as a module of its own (``spw_rst_sync``,
``spw_regs`` and ``spw_plru`` are below the platform's keep size and are
named in ``SYNTH_KEEP_MODULES``). It reads the WC libraries of the flow with
the register file macros, the hierarchical netlist and its SDC. For every
boundary pin of every instance of a unit it takes the worst arrival *a* and
the worst required time *r* at WC and places the budget point at
*b* = *a* · *T* / (*a* + *T* − *r*), clipped to [0, *T*], where *T* is
2,500 ps. The top has no port buffers, while every unit layout puts an
input and an output buffer on each port, so each net between two units is
charged 60 ps in the top, and *a* is taken past the driver's output buffer
(35 ps) and *r* ahead of the receiver's input buffer (25 ps). A port on a
chip pin is placed the same way, with the chip pin's 750 ps and no buffer
on the chip side. The point splits the slack of the top in proportion to
the delay on either side of the pin.

An input takes *b* as its maximum delay and an output *T* − *b*. One file
serves every instance of a unit and every size at which it is laid out, so
a port takes one point from the latest *a* and the earliest *r* over its
bits and over the instances in one top. Where the latest *a* is no later
than the earliest *r*, every bit keeps its synthesized delay on both sides
of the port. A point per bit, with the latest input point over the bits,
gave ``spw_l2_mux`` the point of one ``crsp_id`` bit that has almost
nothing after it in the top (1,418.9 ps) while another bit must reach
``l2a_slot``, and its layout missed by 350.9 ps. A port takes its point from
the first top given that times it (the training top), because an input
taken from one top and an output from the other can leave a path between
them less than no time. ``spw_fence`` had 1,601.7 ps at ``fe_rel_scope``
from the inference top, where that port loads almost nothing, and had to
drive ``fence_drain`` by 442.5 ps for the training top.

A pair that then misses *T* is closed on both sides. The shortfall is split
in proportion to the room each side keeps over its worst path in either
top: the driver's budget less its latest *a*, and the receiver's budget less
*T* − *r*, the longest path from the pin over the loads of its net. Every output is first raised by the most
that any of its pairs asks, and each input then takes what its pair still
lacks, so the result does not depend on the order of the pairs. Raising
only one side would take the whole shortfall from one unit. ``make budgets``
prints every pair it closes.

Two boundary pins on one path, with a delay *d* between them, get points at
least *d* apart when that path is the worst through both. Where the worst
paths through the two pins differ, the unit between them can get less than
*d*. ``spw_write_hold`` keeps 260.5 ps from ``load_old_ep`` to
``entry_hold``, and its layout met that by 0.9 ps. A port that no timed path crosses in either top takes half the
period on each side, and a port that a budget file does not name keeps
750 ps on each side, so that no port is left untimed.

The script writes one file per unit into ``syn/budgets``, whose first line
names the tops and the commit they were synthesized from, and
``syn/constraints.sdc`` sources the file of the unit being run. It checks
every pair of ports of two units joined by a net with a timed driver,
including the reset pairs below, and fails if a sum falls below *T*. The
connections through the gates of the tops outside their units (Timing
exceptions) are not in the check, and sum to 2,677.9 ps or more. It also
fails on a missing
netlist, library or SDC, on any OpenSTA error, and on a unit that no given
top keeps as a module, so it never writes a default in place of a derived
budget. The reset ports keep the reset budgets below in every case.

``make budgets`` runs the script on the netlists in ``BUDGET_NETLISTS`` (by
default the ``1_2_yosys.v`` of both tops under ``$(BUILD)/syn``), with
``BUDGET_COMMIT`` naming the commit they were synthesized from. It runs
outside CI and must be run again after a change of the RTL moves a path
across a unit boundary or adds a port. ``make pnr`` stops before its first
unit if a unit of ``PNR_UNITS`` has no budget file.

Reset tree
~~~~~~~~~~

The release of the core and L2 resets follows the chip pins ``rst_n`` and
``l2_rst_n``, which are deasserted synchronously to ``clk``, through the OR
gate at the output of ``spw_rst_sync``. From there a tree at the top reaches
the ``rst_n`` and ``l2_rst_n`` pins of the units, and each unit's own tree
reaches its flops. The top is not laid out, so the release is timed in the
unit layouts against fixed reset budgets, which take the place of derived
ones on these pins.

================================= ========= =============================================
point on the release path         budget    delay in the SDC
================================= ========= =============================================
chip pin at ``rst_in_n``          750 ps    input delay 750 ps, the chip boundary budget
synchronizer gate                 100 ps    output delay of ``rst_out_n`` 1,650 ps
tree at the top                   600 ps    input delay of ``rst_n`` and ``l2_rst_n``
                                            in every unit 1,450 ps
================================= ========= =============================================

The tree allowance is an estimate. The training top takes about
164,600 um2, a die of 641 um on a side at 40% utilization, so the farthest unit pin lies about
640 um from the synchronizer. With ``BUFx12f_ASAP7_75t_R`` repeated every
100 um on wire at the flow's signal RC (32.3 ohm/um, 0.173 fF/um), a
segment takes about 83 ps at WC (53 ps of buffer into 19.5 fF and 30 ps of
wire), so 640 um take about 530 ps. A last branch into the unit pin adds
about 50 ps. A unit's tree from its reset pin to its flops is built and
timed in its own layout, where recovery and removal are checked from
clock-tree synthesis on (``syn/pnr_removal.tcl``) and in
``syn/pnr_check.tcl``, at WC and BC with extracted wires.

In the top that ``syn/budgets.tcl`` reads, each synchronizer output drives
its thousands of loads unbuffered. The script therefore gives the gate that
drives the reset net (a NAND2 behind an inverter of ``rst_in_n`` in both
tops) a delay of 100 ps and every reset load 900 ps (the top tree and 300 ps
for the tree inside a unit) at a 50 ps slew. The inverter keeps its own
delay. The one data read of the core reset, ``req_ready`` of ``spw_fe``
(gated by ``rst_n``), is derived with that delay, and the chip budgets on
either side of it leave the path -87.7 ps in the model (known issues).

Timing exceptions
~~~~~~~~~~~~~~~~~

The SDC has no false or multicycle paths. ``syn/timing.tcl``, the timing
step of ``make synth``, has one exception. Before placement a reset net is
unbuffered (the core reset of the training top has 7,141 loads), so it
leaves out the paths through every reset net of more than 32 loads:
recovery, removal and the data reads of the reset. These paths are timed in
``make pnr`` inside each unit and through the reset budgets between units.
Smaller reset nets, such as those of ``spw_rst_sync`` synthesized alone, are
timed with recovery and removal checks on.

The following stay untimed:

* the wires between units at the top, which no unit run contains. The
  budgets split the slack of a top that has no wires, and the reset tree at
  the top is the 600 ps estimate above;
* the logic of the tops, ``spw_l1d_shell``, ``spw_core`` and
  ``spw_bank_array`` outside their units (the three AND gates of
  ``rsp_valid``, ``apb_pready`` and ``apb_psel``, the OR gate of ``carve_hold`` and the
  AND of the 16 write-queue empty flags), which only ``make synth`` times
  without wires;
* the inside of ``spw_tag_arb`` and ``spw_tag_pipe``, which have budget
  files but are not laid out;
* hold across a unit boundary, which rests on the rule for minimum delays
  above.

Besides the worst paths of all kinds and of register-to-register paths, the
timing step reports the paths that start at an input port and those that
end at an output port, each against its port budget.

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

The training top was synthesized again with ``make synth`` from commit
7013608, which registers the RAM writes of ``spw_tag_store``, beside two
unit layouts. Its worst paths are those of commit 29b75a3. The inference
top was not synthesized again after that change, and the budgets were not
derived again.

Both tops were synthesized with ``make synth SYN_TOP=spw_l1d_train`` and
``make synth SYN_TOP=spw_l1d_infer`` from commit 29b75a3, which has the RTL
of commit ffa42de and keeps ``spw_rst_sync``, ``spw_regs`` and ``spw_plru``
as modules. The budgets of ``syn/budgets`` come from these two netlists.
Commit ffa42de has the empty-beat and release-wait changes of
``spw_tag_pipe`` and ``spw_fence``, the fence response first in its class
in ``spw_tag_arb``, and the port drivers and loads of the constraints.
Before that they were synthesized from commit 830dc99, and earlier from commit 5104d37, before the one-hot WRITE select of
``spw_wb``, the data-width parameter of ``spw_l2_mux``, the shallow RAM
mapping of ``spw_sram_1r1w`` and the bank hold rule of ``spw_tag_arb``.
Each flow ran with 2 threads on cores shared with other jobs. The wall time
is split into synthesis up to ``1_synth.odb`` and the timing step, and the
peak memory is that of the largest process, from ``/usr/bin/time``.

=================== ======= ======== ====== ========== ======== ========== ======== ========= ====== ======
top                 commit  cells    macros area (um2) WNS (ps) register   TNS (ns) synthesis timing memory
                                                                WNS (ps)
=================== ======= ======== ====== ========== ======== ========== ======== ========= ====== ======
``spw_l1d_train``   7013608 709,898  290    164,735    +103.2   +113.1     0        32 min    n/r    2.3 GB
``spw_l1d_train``   29b75a3 709,613  290    164,638    +103.2   +113.1     0        40 min    34 min 2.3 GB
``spw_l1d_infer``   29b75a3 740,294  266    161,801    +159.1   +159.1     0        50 min    36 min 2.3 GB
``spw_l1d_train``   ffa42de 713,781  290    165,055    +113.0   +217.4     0        36 min    25 min n/r
``spw_l1d_infer``   ffa42de 740,918  266    161,878    +213.5   +213.5     0        42 min    34 min n/r
``spw_l1d_train``   830dc99 710,591  290    164,587    +167.7   +202.3     0        19 min    4 min  3.6 GB
``spw_l1d_infer``   830dc99 739,170  266    161,834    +205.2   +205.2     0        28 min    5 min  3.7 GB
``spw_l1d_train``   5104d37 712,086  290    164,819    +189.6   +218.9     0        34 min    7 min  3.6 GB
``spw_l1d_infer``   5104d37 739,023  266    161,858    +297.0   +297.0     0        21 min    5 min  3.7 GB
=================== ======= ======== ====== ========== ======== ========== ======== ========= ====== ======

The 29b75a3 runs ran beside each other, the budget extraction and, for the
timing step, five unit layouts. With ``spw_regs`` and ``spw_plru`` kept as
modules, the worst register path of both tops now starts at ``cfg_ways`` of
``spw_regs`` and runs through ``spw_tag_store``, ``spw_plru`` and the tag
pipeline into ``u_pool`` (+113.1 ps in the training top, +159.1 ps in the
inference top), and the training top keeps its worst path from ``req_op``
(+103.2 ps). Synthesis no longer merges the logic of the three units with
that of their parents. The ffa42de runs ran
beside layouts, test builds and each other, on eight loaded cores, and
their peak memory was not recorded (n/r). The training
top keeps its worst path from ``req_op`` to ``u_pool.ent_next``, now at
+113.0 ps against +167.7 ps. Its inputs now have a driving cell and its
outputs a load, and the two runs were not compared path by path. Its worst
register path is +217.4 ps.
The inference top keeps its worst path, the register path from
``u_mshr.op_entry_q`` to ``u_pool.ent_next`` (+213.5 ps).

The 830dc99 runs keep the worst paths of the earlier ones, from ``req_op``
(training, +167.7 ps) and from ``u_mshr.op_entry_q`` (inference, +205.2 ps)
to ``u_pool.ent_next``, through the tag arbiter's grant. The grant now also
waits on the bank hold masked by the reads of the op in T, which the unit
alone puts at about 9 ps (``make synth SYN_TOP=spw_tag_arb``, +124.7 ps
against +134.0 ps). The paths below are those of the 5104d37 runs.

Both tops meet 2.5 ns without wires. The budget model leaves two routes
negative (known issues, slack with the unit budgets).

================= =========== ======================== ================================ ==========================================
top               slack (ps)  start                    end                              logic
================= =========== ======================== ================================ ==========================================
``spw_l1d_train`` +189.6      ``req_op`` (port)        ``u_pool.ent_next``              ``fe_store_wait`` into ``spw_wb``, the
                                                                                        claim request, the tag arbiter's grant
                                                                                        (a chain of six buffers, 305 ps) and the
                                                                                        park pool's list update
``spw_l1d_train`` +218.9      ``u_mshr.op_entry_q``    ``u_pool.ent_next``              the presented park entry through the tag
                  (register)                                                            arbiter's grant into the park pool
``spw_l1d_train`` +706.0      ``apb_paddr`` (port)     ``apb_prdata`` (port)            register read decode
``spw_l1d_infer`` +297.0      ``u_mshr.op_entry_q``    ``u_pool.ent_next``              the presented park entry through the tag
                  (register)                                                            arbiter's grant into the park pool
``spw_l1d_infer`` +357.1      ``req_op`` (port)        ``fe_c_wr_banks``                port decode into the bank sets of
                                                                                        ``spw_fe``
``spw_l1d_infer`` +708.6      ``apb_paddr`` (port)     ``apb_prdata`` (port)            register read decode
================= =========== ======================== ================================ ==========================================

The training top keeps the worst path and the worst register path of the
run before the claim, with 36.8 and 11.9 ps more slack. Its worst input
path into the front end ends at ``fe_c_wr_banks`` (+339.6 ps). The inference top
has no claim request from ``spw_wb``, so its worst path is the register path
through the grant, with 38.8 ps less slack than in the 738,595-cell
inference run.

The earlier runs below took 27 to 67 minutes of synthesis on a shared
machine, of which ABC on ``spw_fe`` took 21 to 28 minutes, and the timing
step added 10 to 20 minutes. The row marked before the claim has the sources
before the claim of a pending frame, the fence acceptance rule and the
far-atomic hold. The rows marked prefix OR (the 710,459-cell and
738,595-cell runs) and the ``spw_wb`` row have the sources before the last
three merges of that state (the shared write-hold module, the acquire wait
on old parked stores and the slack rule of the tag arbiter), with the
changes described under Dirty FIFO removal and Atomic op selection, and
their worst paths are given below. The training run before the claim has the
same worst path, from ``req_op`` to ``u_pool.ent_next`` (+152.8 ps), and the
same worst register path, from ``u_mshr.op_entry_q`` (+207.0 ps). The other
rows are earlier states: two earlier front ends, then the training top
before and after the changes described under Hierarchical mapping (both
before the credit-less load try), and the inference top with those changes
except the read-address gating of the RAM wrappers.

============================================ ======== ====== ========== ======== ======== =========
run                                          cells    macros area (um2) WNS (ps) TNS (ns) synthesis
============================================ ======== ====== ========== ======== ======== =========
``spw_l1d_train``, before the claim          709,183  290    164,692    +152.8   0        27 min
``spw_l1d_train``, prefix OR                 710,459  290    164,680    +112.9   0        46 min
``spw_l1d_infer``, prefix OR                 738,595  266    161,697    +335.8   0        41 min
``spw_l1d_train``, first FE                  626,598  290    153,028    -5,390   -6,195   52 min
``spw_l1d_train``, new image                 605,723  290    151,574    -5,505   -8,249   54 min
``spw_l1d_train``, before                    669,548  290    159,367    -963     -3,766   27 min
``spw_l1d_train``, after                     701,171  290    163,538    -455     -815     50 min
``spw_l1d_infer``, earlier                   729,602  266    160,443    -32      -3.4     67 min
``spw_fe`` alone, reworked                   160,021  0      17,627     +372     0        23 min
``spw_bank`` alone, before                   6,591    16     5,290      -933     -91      1 min
``spw_bank`` alone, after                    7,907    16     5,442      +918     0        1 min
``spw_wb`` alone, before the write-hold move 57,664   0      8,121      +42.3    0        4 min
``spw_amo`` alone, prefix OR                 32,073   0      3,737      +843.7   0        3 min
============================================ ======== ====== ========== ======== ======== =========

The prefix OR runs of both tops also met 2.5 ns. Areas include the macros
(79,617 um2 for 286 ``fakeregfile_128x64`` and 4 ``fakeregfile_64x64`` in the
training top). The head registers add 2,445 um2 over the 16 banks. The
reworked ``spw_fe`` meets 2.5 ns alone, with every port at the 750 ps
budget. The worst path of ``spw_wb`` alone runs from the ``fence_e`` input
to the ``wr_data`` output against both 750 ps port budgets. In the full
design ``fence_e`` leaves a register. The local logic of the 710,459-cell
training run is divided as follows.

==================== ======== ==========
unit (local logic)   cells    area (um2)
==================== ======== ==========
``spw_fe``           164,114  18,546
``spw_xbar``         142,933  14,913
``spw_bank``, all 16 91,318   13,059
``spw_wb``           58,339   8,228
``spw_park_pool``    55,754   7,146
``spw_mshr``         42,830   5,088
``spw_tag_pipe``     31,942   3,169
``spw_amo``          29,870   3,532
``spw_tag_arb``      24,790   3,093
``spw_l2_port``      8,396    1,371
``spw_fill_stage``   7,271    1,225
==================== ======== ==========

Worst paths
~~~~~~~~~~~

``syn/report.sh`` lists the worst path of each endpoint bus over all paths,
over register-to-register paths, from the input ports and to the output
ports. In the 710,459-cell training run the worst paths are these.

=========== =================== ================================ =============================================
slack (ps)  start               end                              logic
=========== =================== ================================ =============================================
+112.9      ``req_op`` (port)   ``u_pool.ent_next``              ``fe_store_wait`` into ``spw_wb``, the claim
                                                                 request, the tag arbiter's grant (buffered as
                                                                 a chain of six buffers, 314 ps) and the park
                                                                 pool's list update
+226.0      ``req_op`` (port)   ``u_pool.lst_head``,             the same
                                ``hd_late``, ``hd_old``,
                                ``hd_store``, ``hd_epoch``
+247.8      ``u_mshr``          ``u_pool.ent_next``              the presented park entry through the tag
            ``.op_entry_q``                                      arbiter's grant into the park pool
+294.3      ``req_op`` (port)   ``u_fe.skid_addr``,              port decode into the skid and D registers
                                ``fe_amo_s_lanes``,
                                ``fe_amo_wdata``
=========== =================== ================================ =============================================

Every output port meets its budget, the worst being ``apb_paddr`` to
``apb_prdata`` (+706.0 ps). The two groups that failed in the earlier runs
were timed again on the 710,459-cell netlist with ``report_checks`` to their
registers: the FIFO registers of ``spw_wb`` have +687.6 ps and the op
registers of ``spw_amo`` +470.0 ps.

The earlier groups below were collected over every failing endpoint of the
two earlier training runs (23,144 before the changes of Hierarchical mapping
and 2,575 after), with the bus names shortened. The slack is the worst of
either run.

=========== =================== ================================ ============================================= ========
slack (ps)  start               end                              logic                                         current
=========== =================== ================================ ============================================= ========
-963        ``u_bank.head``     bank macro ``wen_in``,           write-queue head select. One AO221 drives     met
                                ``wmask_in``                     65 macro pins (321 fF) for 2.1 ns
-849        ``u_fe.skid_valid`` ``u_tag_pipe.fwd_tag_word``,     skid buffer chain (810 ps), then              met
                                ``fwd_dirty_mask``,              ``fe_store_wait`` into ``spw_wb`` and the
                                ``fwd_tag_q``, ``fwd_dirty_q``   tag arbiter, whose read set drives 30 RAM
                                                                 pins from one INVx1 (980 ps)
-690        ``req_op`` (port)   the same                         the same without the buffer chain             met
-455        ``u_arb.t_line``    ``u_wb.fifo_valid``,             ``t_line`` drives 37 loads (350 ps), then     met
                                ``fifo_set``, ``fifo_tag``,      the park-pool line compare, the T decision
                                ``fifo_way``, ``wb_count``       and the FIFO removal in ``spw_wb``: a
                                                                 64-entry compare and a 64-step OR chain
                                                                 over the entries behind the removed one
-306        ``u_arb.t_line``    bank macro ``raddr_in``,         the bank row from T, then one AO21 of         met
                                ``waddr_in``                     ``spw_bank`` driving 32 macro address pins
                                                                 (1.06 ns)
-304        ``u_fe.skid_valid`` ``u_amo`` op registers           skid buffer chain, then the tag arbiter       met
-200        ``u_fe.skid_valid`` tag and dirty RAM ``raddr_in``   skid buffer chain and the read-set fanout     met
-174        ``req_op`` (port)   ``u_amo`` op registers           ``fe_store_wait`` into ``spw_wb``, the claim  met
                                                                 request, the tag arbiter's grant and the op
                                                                 selection of ``spw_amo`` behind it
=========== =================== ================================ ============================================= ========

The earlier inference run failed on one more group by up to 32 ps. It ran
from ``u_mshr.op_entry_q``, which selects the fields of the presented park
entry and takes 390 ps through its buffer tree, through the tag arbiter's
grant into the ``u_amo`` op registers. With the
op selection no longer behind that grant, the 738,595-cell inference run
has no ``u_amo`` endpoint among its 1,000 worst. Its worst path runs from
``u_mshr.op_entry_q`` through the grant into ``u_pool.ent_next``
(+335.8 ps), and its worst input path from ``req_amo_op`` into the bank sets
of ``spw_fe`` (+338.4 ps). Every output port meets its budget, the worst
being ``apb_paddr`` to ``apb_prdata`` (+708.6 ps).

Units after the pending-frame claim
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The claim of a pending dirty frame adds three groups of paths. The per-way
``mshr_way_sent`` and ``mshr_way_filled`` flags of ``spw_mshr`` come from the
same lookup of ``t_set`` as ``mshr_way_pend`` and enter the claim decision in
T (``claim_ok`` and ``claim_keep``). From there they reach the write enables
of the dirty RAMs, ``t_wb_cap_valid`` with the FIFO removal of ``spw_wb``, and
the written-back flags of ``spw_mshr``. The park pool registers
``lst_unsent`` from its entries and from the park request of T, and the flag
gates both per-way flags in ``spw_mshr``.

The tops were not synthesized on these sources at the time, because a layout
was running on the same machine (the runs from commit 5104d37 on, under
Results, include them). Each unit on these paths was synthesized alone at
its shipped size with ``make synth SYN_TOP=<unit>``, from these sources
(after) and from the sources before the claim, the front-end fence rule and
the size parameters (before). The front end was included for its fence
acceptance rule. Slacks are in ps at WC.

========================== ======== ====== ======== ======== ======== ======== ======== ================================
run                        cells    macros area     all      register inputs   outputs  worst path
                                            (um2)            to
                                                             register
========================== ======== ====== ======== ======== ======== ======== ======== ================================
``spw_tag_pipe``, after    60,004   30     15,192   +1.3     +913.4   +1.3     +1.3     ``cfg_ways`` to ``t_bk_wr``
``spw_tag_pipe``, before   63,723   30     15,355   +39.6    +931.6   +39.6    +39.6    ``cfg_ways`` to ``t_bk_rd``
``spw_mshr``, after        108,045  4      14,605   +422.7   +751.7   +422.7   +422.7   ``t_set`` to ``mshr_way_pend``
``spw_mshr``, before       106,316  4      14,397   +435.6   +780.6   +435.6   +461.1   ``fence_e`` to ``m_state``
``spw_park_pool``, after   57,386   4      8,283    +324.3   +1,285.7 +324.3   +324.3   ``fld_entry`` to ``fld_wdata``
``spw_park_pool``, before  56,289   4      8,118    +322.1   +1,262.8 +322.1   +322.1   ``fld_entry`` to ``fld_wdata``
``spw_wb``, after          57,004   0      8,079    -120.7   +1,271.9 -120.7   -120.7   ``fence_e`` to ``wr_mask``
``spw_wb``, before         57,004   0      8,079    -120.7   +1,271.9 -120.7   -120.7   ``fence_e`` to ``wr_mask``
``spw_fe``, after          163,659  0      18,391   +314.1   +945.4   +314.1   +712.2   ``cfg_spad_base`` to
                                                                                        ``fe_s_rd_banks``
``spw_fe``, before         161,381  0      18,235   +326.2   +949.4   +326.2   +740.0   ``cfg_spad_base`` to
                                                                                        ``fe_c_wr_banks``
========================== ======== ====== ======== ======== ======== ======== ======== ================================

``spw_tag_pipe`` includes the tag arbiter, and ``spw_mshr`` includes the park
pool and the fill stage. Every worst path above starts at a port that leaves a
register in the full design (``cfg_ways`` and ``cfg_spad_base`` in
``spw_regs``, ``t_set`` in the tag arbiter, ``fld_entry`` at ``op_entry_q`` of
``spw_mshr``, ``fence_e`` in ``spw_fence``), so it pays the 750 ps input
budget here and not in the full design. Except for the front end, the paths
also end at an output port and pay the output budget as well. ``t_bk_wr``
ends in the registered write-queue counts of ``spw_bank``, ``wr_mask`` passes
one gate of ``spw_l2_mux`` into the request registers of ``spw_l2_port``, and
``mshr_way_pend`` and ``fld_wdata`` end in the neighbouring unit, which is
timed below.

``spw_wb`` fails alone on 612 endpoints (``wr_data``, ``wr_mask``,
``wr_block`` and ``wr_scope``, TNS -62.6 ns), all from ``fence_e``, and
``epoch_adv`` reaches the same outputs with -65.7 ps. The unit differs from
the sources before only in its size parameters, whose defaults give the same
logic, and both runs report the same figures. The +42.3 ps of the earlier row
was measured before the write hold moved into ``spw_write_hold``. The path
runs through the hold of each buffer entry in ``u_hold``, the pick of the next
write and the select of the 576 data and mask bits of the L2 write, which is
buffered as a serial chain of five buffers (about 290 ps). From a register,
the same outputs have +526.4 ps. The unit is laid out at 32 FIFO entries and
2 buffer entries, where it meets timing alone. The one-hot WRITE select,
described above, has since removed the failure at full size.

In T the claim decision adds about 50 ps to the paths into
``t_wb_cap_valid`` (578.1 ps from ``mshr_set_parked`` after, 528.1 ps
before). In ``spw_mshr`` the lookup of ``t_set`` also drives the new flags,
and ``mshr_way_pend`` leaves 38 ps later (577.3 ps after, 538.9 ps before).
The tag arbiter's grant is faster after, at 753.3 ps from the presented MSHR
op against 824.9 ps before. In ``spw_fe`` the fence acceptance rule shortens
the path from the registers to ``req_ready`` from 370.1 to 241.2 ps, and
``req_op`` still reaches ``fe_store_wait`` in 101.0 ps.

The new paths were timed with ``report_checks`` on the netlists of these
runs. A segment is the delay inside one unit with the port delays removed.
The full-design arrival is the sum of the worst segment of each unit on the
path, starting from the 100.3 ps at which ``t_set`` leaves ``spw_tag_pipe``.
The sum leaves out the wires and loads between units. On the after sources
the same sum gives +244.8 ps for the path from ``req_op`` through
``fe_store_wait`` and the tag arbiter's grant into ``u_pool.ent_next``, and
+290.7 ps for the path from ``u_mshr.op_entry_q``. The 5104d37 run of the
training top measured +189.6 and +218.9 ps on these paths, so the sums read
55 to 72 ps high.

==================================================== ================ ======== ========
path                                                 segments (ps)    arrival  slack
==================================================== ================ ======== ========
``t_set`` to ``mshr_way_sent`` and                   556.9, 295.5,    1,477.0  +1,002.3
``mshr_way_filled``, then ``t_wb_cap_valid``         524.3
and the FIFO registers of ``spw_wb``
``t_set`` to the per-way flags, then the             556.9, 440.7     1,097.9  +1,352.1
``wen_in`` pins of the dirty RAMs
``t_set`` to the per-way flags, then                 556.9, 175.7,    968.7    +1,497.2
``t_claim_keep`` and the written-back flags of       135.8
``spw_mshr``
``lst_unsent`` to ``mshr_way_sent`` (from the        369.9, 295.5,    1,189.7  +1,289.6
clock), then ``t_wb_cap_valid`` and the FIFO         524.3
registers
``t_park_mshr`` (1,008.5 ps from the registers of    875.8            1,884.3  +601.3
T) to ``lst_unsent``
==================================================== ================ ======== ========

The longest new segment is the last one, where ``t_park_mshr`` selects the
state of its MSHR for ``park_sent`` ahead of the decode into ``lst_unsent``.
The park pool alone takes 504.4 ps from ``park_mshr`` to the flags. Less
92 ps, every new path keeps more than 500 ps, so none of them
limits the clock, and no RTL change is proposed for them.

The runs of both tops from commit 5104d37 on (Results) contain these changes
and the later hold of READs and far lanes behind older far atomics and the
release wait on far atomics. In the training run none of the new endpoints
(``lst_unsent``, the per-way flags, ``t_wb_cap_valid`` and the FIFO
registers) is among the 1,000 worst, the last of which has +385.2 ps. The
inference units were not synthesized alone, and hold at BC is timed only
after layout.

Open items
----------

================================================ =====================================================
item                                             proposed action
================================================ =====================================================
The tag arbiter's grant is on the worst path     The grant is buffered as a serial chain inside
of the training top (+103.2 ps at commit         ``spw_tag_arb``. Driving its loads from copies of the
29b75a3)                                         grant, as was done for the skid flag of ``spw_fe``,
                                                 or registering ``fe_store_wait``, would widen the
                                                 margin. Registering the flag delays the early claims
                                                 by one cycle, which the one-bank bound must then be
                                                 shown to absorb.
Tag arbiter eligibility                          ``bk_wq_avail`` and ``bk_hold`` now leave
                                                 ``spw_bank`` at clock-to-q. Precomputing the other
                                                 per-source credit checks one cycle ahead is still
                                                 open in ``spw_tag_arb``. ``bk_hold`` is masked by
                                                 the read banks of the op in T, decoded from the
                                                 arbiter's own D-to-T flops. That adds one gate
                                                 (about 9 ps in the unit alone).
``spw_xbar`` is the second largest unit          Not failing. Its local logic in the 710,459-cell
(14,913 um2)                                     training run is 142,933 cells, about as many as the
                                                 front end.
Late unit ports leave eight layouts short of      A register at a boundary of each negative route
their budgets (Layout and gate-level results)    of the modelled top (the carved-way mask in
                                                 ``spw_tag_store``, ``fe_store_wait`` in ``spw_wb``),
                                                 then ``make synth``, ``make budgets`` and
                                                 ``make pnr`` again. ``tag_next`` into the tag RAMs
                                                 is registered in ``spw_tag_store``.
                                                 ``t_wb_cap_tag`` into ``spw_wt`` and
                                                 ``t_wb_cap_way`` into ``spw_wb`` leave the tag
                                                 pipeline late in T, and no register for them has
                                                 been worked out.
The design is far past 40,000 cells.             ``make pnr`` runs unit by unit, at reduced sizes
                                                 where needed (Layout).
``spw_tag_pipe`` has no size under 40,000        A hierarchical flow that places laid-out units
cells (``PNR_UNFIT``)                            as blocks in their parent would let it run with
                                                 ``spw_tag_store`` and ``spw_plru`` inside.
================================================ =====================================================

What was run
------------

``make synth`` runs the flow to ``1_synth.odb``, then ``syn/timing.tcl`` in
OpenROAD, which loads both corners and writes the worst setup slack, the
total negative slack and the worst path to each of the 1,000 worst endpoints
at WC into ``synth_timing.rpt``, and the same for register-to-register paths
into ``synth_timing_reg.rpt``, for paths from the input ports into
``synth_timing_in.rpt`` and for paths to the output ports into
``synth_timing_out.rpt``. ``syn/report.sh`` then prints the figures and
fails if a report or a figure is missing.

The following were run, at most 2 cores for each flow:

* the training top ten times and the inference top six times, as in the
  tables above, the last run of each from commit 29b75a3. A first run of
  the inference top on commit 5104d37 was stopped after six minutes, because
  it ran beside the timing step of the training top while the available
  memory fell below 5 GB. The failing endpoint groups of the earlier runs were
  collected with ``report_checks`` on the saved netlists of the two earlier
  training runs, and the FIFO and atomic op registers were timed the same
  way on the 710,459-cell training netlist.
* ``spw_fe`` alone before the atomic routing was added, ``spw_bank`` alone
  before the head register, with it, and with the registered credit flags
  (the table shows the first and the last, both before the read-address
  gating of the wrapper), and ``spw_wb`` and ``spw_amo`` alone on the
  sources of the prefix OR runs
* ``spw_xbar`` alone at 8, 16 and 32 lanes on commit 5104d37, up to the
  synthesized netlist, for the Verilator measurements under Gate-level
  simulation
* ``make lint`` and ``make elab`` on both tops, and the ``wb_once`` and
  ``wb_count`` proofs of ``make formal``, on the sources of the prefix OR
  runs
* on those sources, every test of both top-level lists and the
  ``wb_fence``, ``fe`` and ``amo_alu`` unit testbenches. All passed except
  ``dr20_one_bank_fills_busy`` (37 cycles against 36, since fixed). Every
  ``MEASURE`` line of both lists equalled that of the run before the
  changes: a bank hit in 4 cycles, every lane of the one-bank tests within
  35 cycles, 94% of the L2 port on streaming misses, an acquire issuing
  within 3 cycles and a release of 63 lines in 192 cycles against a bound
  of 198.

The prefix OR runs were synthesized from the sources before two later merges
of the main branch. The first added the old-store epochs of ``spw_mshr`` and
``spw_park_pool`` (``mshr_old_store``) and their use in ``spw_fence``. After
it, both top-level lists and the ``wb_fence`` unit testbench were run again,
with the results above. The second moved the write hold of ``spw_wb`` and
``spw_wt`` into ``spw_write_hold`` and changed ``spw_tag_arb`` and
``spw_fe``. After it, lint, elaboration, the two proofs, the ``wb_fence``
unit testbench and ``hit_latency``, ``one_bank_bound``, ``random_mixed_1``,
``random_fences`` and ``streaming_misses`` on both tops, and
``dr11_one_bank_fills``, ``release_bound``, ``store_to_draining_line`` and
the eight ``amo_*`` tests on the training top were run. All passed with the
figures above.

Not run: hold at BC, synthesis of the merged sources, the rest of both lists
on the last merge, the ``bank_array``, ``tag_mshr`` and ``axi_port`` unit
testbenches on those sources (none of them contains ``spw_wb`` or
``spw_amo``), and anything after synthesis, which ``make pnr`` does unit by
unit (below).

Layout
------

The full design is far past the 40,000 cells that the flow routes on the
project machines, so ``make pnr`` lays it out unit by unit. Each unit in
``PNR_UNITS`` is run as a top of its own through the stock flow to
``finish`` in ``$(BUILD)/pnr`` (or ``PNR_BUILD``), one at a time, with
``PNR_CORES`` threads (3 by default). Every unit takes ``syn/config.mk`` and
``syn/constraints.sdc`` through ``syn/pnr.mk``, which adds the floorplan,
the timing repair settings and the per-unit sizes below. The ports of a
unit carry the maximum delays of its budget file and the minimum delay of
zero in place of the neighbouring units (Constraints). A unit without a clock port (``spw_write_hold`` and
``spw_plru``) is timed from port to port against a virtual clock of the same
period.

After ``finish``, ``syn/pnr_check.tcl`` loads the final database and its
extracted parasitics in OpenROAD with recovery and removal checks turned on
and writes ``pnr_check.rpt``: the cell count without fill and tap cells, the
macro count, the cell area, whether every net is routed, and the worst setup
and hold slack at each corner. Recovery counts as setup and removal as hold,
so the reset trees are timed here. ``syn/pnr_report.sh`` then prints one row
per unit and fails on a missing or unparsed report, an unrouted net, a
router DRC violation (the router's own count or its last DRC report) or a
negative setup or hold slack at either corner. The unit of ``PNR_UNFIT``
(``spw_tag_pipe``) has no size under 40,000 cells. ``make pnr`` does not run
it, and the report fails on it for want of a result.

Every unit is mapped by Yosys on RVT cells alone (``PNR_MAP=rvt`` for the
step up to ``1_2_yosys.v``). The units of ``PNR_LVT_UNITS`` in
``syn/pnr.mk``, those whose port paths missed setup on RVT cells alone,
then load the LVT libraries from the floorplan on, so that timing repair
can swap a cell on a failing path to its LVT twin of the same footprint.
The other units keep RVT cells throughout, and their earlier layouts stand
because nothing in their flow changed.

Die rule
~~~~~~~~

Every die is square and sized by the cell and macro area after synthesis.
Pins are spread over all four edges, on M4 and M6 along the left and right
edges and on M5 and M7 along the top and bottom. The pin placer then has
about 18 slots per um of die edge (5,920 slots on the 82.9 um die of
``spw_axi_port``, and fewer per um on dies below about 15 um, whose corners
are kept clear). The utilization is 40%, lowered to 35% or 30% where the
port bits would take more than two thirds of the slots. A unit runs at a
reduced size, through its own parameters with the shipped values as
defaults, when it maps to more than 40,000 cells or when its port bits take
more than three quarters of the slots at 30%. The bank's die, which its
macros fill, is denser (50%), and the tag arbiter's die is sized for its
pins instead, because no lane count brings its port bits within the rule.
A run may need no more than 20 GB. On the project machines a run whose
largest process passes about 14 GB is stopped.

============================ ===================== ======================================
setting                      value                 reason
============================ ===================== ======================================
``CORE_UTILIZATION``         40                    leaves room for the hold and repair
                                                   buffers
``PLACE_DENSITY_LB_ADDON``   0.20                  spreads the cells above the lowest
                                                   density that fits, which leaves room
                                                   for routing
``IO_PLACER_H``              ``M4 M6``             the units pass whole lines between
``IO_PLACER_V``              ``M5 M7``             them, so pins go on two layer pairs
``PRE_CTS_TCL``,             ``pnr_removal.tcl``   the flow repairs hold with recovery
``PRE_GLOBAL_ROUTE_TCL``                           and removal checks off. The hook turns
                                                   them on before the repairs after
                                                   clock-tree synthesis and global
                                                   routing
``HOLD_SLACK_MARGIN``        10 (ps)               covers the shift from global-route to
                                                   extracted parasitics
``CORE_UTILIZATION``         35 (``spw_amo``),     ports (``spw_amo``, ``spw_fe``). At
(per unit)                   30 (``spw_fe``,       40% the global router left 8
                             ``spw_park_pool``,    overflows on M4 and M6 in
                             ``spw_mshr``,         ``spw_park_pool``, which ``spw_mshr``
                             ``spw_tag_store``)    contains. At 40% ``spw_tag_store`` left
                                                   a hold buffer without a site
``MACRO_PLACE_HALO``         ``10 10``             with a 2 um halo the macro placer put
(``spw_park_pool``,                                two of the four lane-info macros 3 um
``spw_mshr``)                                      from the left edge with their M4 pins
                                                   facing it, among the port pins on M4
                                                   and M6
``MACRO_PLACE_HALO``         ``4 4``               the channels between the 30 macros
(``spw_tag_store``)                                take the hold buffers of their
                                                   write-data pins, and 10 um leaves the
                                                   cells no room at 30%
``SETUP_SLACK_MARGIN``       30 (ps)               their port paths missed setup by 1 to
(``spw_plru``, ``spw_fe``,                         43 ps after routing with no margin
``spw_amo``)
``CORE_UTILIZATION``         50 (``spw_bank``)     at 40% the row address reached the far
                                                   macros through long wires and hold
                                                   buffers (-16.8 ps, -7.1 ps at 50%)
``DIE_AREA``, ``CORE_AREA``  165 um square         pins, not cells, size this die
(``spw_tag_arb``)                                  (Unit sizes)
``ASAP7_USE_VT``             ``RVT``, or ``RVT     LVT swap in timing repair for the
                             LVT`` in              units whose port paths missed on RVT
                             ``PNR_LVT_UNITS``     cells alone
============================ ===================== ======================================

The hold settings were added after ``spw_axi_port`` had been routed with
its removal checks at ``l2_rst_n`` 2.6 ps short at BC.

Unit sizes
~~~~~~~~~~

=================== ================================ ==============================================
unit                laid out at                      reason
=================== ================================ ==============================================
``spw_bank``        full size with its 16            one of the 16 identical banks of
                    ``fakeregfile_128x64``, 50%      ``spw_bank_array``
``spw_xbar``        8 lanes (``LANES``), 40%         142,758 cells at 32 lanes
``spw_fe``          4 lanes (``LANES``), 30%         about 160,000 cells at 32 lanes and 42,912
                                                     at 8. The store image keeps its 2,048 data
                                                     bits at any lane count, so the 4,720 port
                                                     bits at 4 lanes need the 30% die
``spw_amo``         8 lanes (``LANES``), 35%         6,419 port bits at 32 lanes, 78% of the slots
                                                     at 30%. 3,851 bits at 8 lanes, of which the
                                                     bank read data is 2,048
``spw_wb``          32 FIFO entries and 2 buffer     55,603 cells at full size. The FIFO must hold
                    entries (``FIFO``, ``WBB``),     at least the store admission threshold of 32
                    40%
``spw_park_pool``   8 MSHRs and 2 payload slots      57,386 cells at full size. The 64 entries
                    (``MSHRS``, ``PAYLOADS``),       stay, so that the lane-info RAM is laid out
                    30%, 10 um macro halo            on its shipped ``fakeregfile_64x64`` tiles
``spw_mshr``        4 MSHRs, 16 park entries and     40,350 cells at 8 MSHRs and 16 entries.
                    2 payload slots (``MSHRS``,      34,596 cells and 3,849 port bits, about 41%
                    ``PARK``, ``PAYLOADS``), 30%,    of the slots at 30%. The lane-info RAM takes
                    10 um macro halo                 five ``fakeregfile_32x46``
``spw_l2_mux``      64 data bits (``DATA_W``), 40%   2,500 port bits on 209 um2 at 512 data bits,
                                                     against about 1,900 slots at 30%. At 64 bits
                                                     ``make synth`` gives 1,028 cells on 116 um2,
                                                     and the 596 port bits take about half of the
                                                     1,200 slots at 40%. The operand and compare
                                                     words of an atomic need the 64 bits
``spw_wt``          full size, 40%                   37,395 cells, 3,414 port bits
``spw_axi_port``    full size, 40%                   15,891 cells, 2,390 port bits
``spw_tag_store``   full size with its 30            1,315 port bits. At 40% hold repair left one
                    ``fakeregfile_128x64``, 30%,     buffer on the macro write data without a site
                    4 um macro halo
``spw_write_hold``, full size, 40%                   no clock port
``spw_plru``
``spw_rst_sync``,   full size, 40%                   under 40,000 cells, with ports within the rule
``spw_fence``,
``spw_regs``,
``spw_amo_alu``,
``spw_fill_stage``,
``spw_l2_port``
``spw_tag_arb``     full size on a 165 um die        8,874 port bits take 75% of the 11,904 slots
                    (``DIE_AREA``)                   of the die, on which the 23,311 cells fill 12%.
                                                     At 8 lanes, 8,106 port bits against about
                                                     6,800 slots at 30%. 7,232 of its port bits
                                                     are bank and line data at any lane count
``spw_tag_pipe``    not laid out (``PNR_UNFIT``)     55,935 cells at 8 lanes, because about 31,000
                                                     cells of its own logic do not depend on the
                                                     lane count. ``spw_tag_store`` and ``spw_plru``
                                                     are laid out alone
=================== ================================ ==============================================

The tops, ``spw_l1d_shell``, ``spw_core`` and ``spw_bank_array`` are not laid
out. Besides their units they hold only three AND gates in the shell
(``rsp_valid``, ``apb_pready`` and ``apb_psel`` gated by ``rst_n``), the OR gate of
``carve_hold`` in the core and the AND of the 16 bank empty flags in the
bank array, which are timed by ``make synth``. The
RAM wrappers are laid out inside ``spw_bank``, ``spw_park_pool``,
``spw_mshr`` and ``spw_tag_store``.

Gate-level simulation
---------------------

``make gates`` runs two checks on a synthesized netlist of the training top,
named by ``GATE_NETLIST`` (by default the ``1_2_yosys.v`` of ``make synth``).
Both take the macros from the register file models of the bank testbench
(``dv/unit/bank_array``). ``GATE_CHECKS`` selects the checks (``reset top``
by default). The netlist is never committed.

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
                                      line in ``dv/tests/list.txt``, from a random value
                                      in every flop (``+verilator+rand+reset+2``)
========================= =========== ===================================================

The reset check reads the whole netlist with the ASAP7 cell models of the
flow (``$FLOW_HOME/platforms/asap7/verilog/stdcell``, the RVT files and
``empty.v``), whose UDP tables carry X through the flops.

Verilator cannot read the whole netlist on a shared machine. A flat build
was estimated at about 16 GB from the 1.3 GB that Verilator took to check the
``spw_park_pool`` part alone (55,240 cells). Hierarchical Verilation
(``--hierarchical`` with ``hier_block`` on the units) parses the whole design
before it splits it, and was stopped at 6.9 GB after one minute. The
top-level check is therefore built in parts:

* The cell models are the functions of the ASAP7 RVT Liberty files of the
  slow corner, read by Yosys (``read_liberty -ignore_miss_func``) and written
  as Verilog into the build folder. Verilator is two-state, so the X rows of
  the flow's UDP tables would add nothing. On the ``spw_l2_port`` part of
  the netlist Verilator took 196 MB to check the Liberty models against
  268 MB for the flow's models, and on ``spw_park_pool`` it wrote 45 MB of
  C++ against 90 MB.
* The escaped module names of the hierarchical netlist
  (``\spw_fe$spw_l1d_train.u_shell.u_core.u_fe``) are rewritten as plain
  identifiers (``spw_fe_u_shell_u_core_u_fe``) in a copy in the build
  folder.
* Every module of a unit named in ``GATE_BLOCKS`` is Verilated alone by
  ``dv/gates/unit.sh`` with ``--lib-create`` into a library and a wrapper
  module of the same name. Up to ``GATE_JOBS`` units (3 by default) are
  built at a time, largest first, each with one compile job, and Verilator
  has ended before its unit is compiled. A unit that holds other units
  (``spw_mshr`` holds the park pool and the fill stage, ``spw_tag_pipe`` the
  tag arbiter) starts as soon as they are built, from their wrappers. A unit
  starts only if the available memory, less its own estimate and what the
  running builds are still expected to take, stays above ``GATE_MEM_FLOOR``
  (5,120 MB). The estimate is 300 MB plus 1 MB for every 4,500 bytes of the
  unit's netlist, and it falls to 2,000 MB once the unit is being compiled.
  The check fails if for 30 minutes no unit runs and none can start. A unit
  whose netlist text, cell models and child wrappers are unchanged keeps its
  library from the previous run. The default list is ``spw_fe``,
  ``spw_xbar``, ``spw_park_pool``, ``spw_fill_stage``, ``spw_mshr``,
  ``spw_wb``, ``spw_tag_arb``, ``spw_tag_pipe``, ``spw_amo`` (with
  ``spw_amo_alu``), the 16 ``spw_bank`` modules and ``spw_l2_port``.
* The other modules (the top with the register block flattened into it,
  the L2 multiplexer, the fence unit, ``spw_tag_store`` and the RAM
  wrappers) are read through ``-y`` by whichever build instantiates them.
  The testbench is built last from the wrappers and libraries. The
  libraries share the testbench's Verilator context, so the random start
  values reach their flops as well.

Note that the top-level check sees no X. An X that reaches an output is
caught only by the reset check.

Layout and gate-level results
-----------------------------

The units that missed on RVT cells alone were laid out again with the LVT
swap (Layout), from commits 43266e1 (``spw_plru``, ``spw_l2_port``,
``spw_amo``, ``spw_axi_port``), 7013608 (``spw_tag_store`` with its
registered RAM writes) and 7babb98 with the 50% die of commit 707fb85
(``spw_bank``), each with one ``make pnr PNR_UNITS=...``, up to four side
by side with 2 threads each. Commit 43266e1 allowed the swap in every unit,
and 45133bc narrowed it to ``PNR_LVT_UNITS``, which holds all of these, so
their flow is the committed one. LVT cells counts the cells of the final
netlist that the swap placed.

======================== ======== ======= ======== ======= ====== ===== ======= ======= =======
unit                     setup WC hold WC setup BC hold BC cells  LVT   wall    memory  result
                                                                  cells
======================== ======== ======= ======== ======= ====== ===== ======= ======= =======
``spw_plru``             +17.2    +90.4   +114.4   +43.0   176    68    5 min   1.2 GB  clean
``spw_l2_port``          +1.1     +35.4   +59.7    +10.5   10,562 352   34 min  3.9 GB  clean
``spw_amo`` (8 lanes)    +36.6    +25.7   +119.7   +9.4    21,428 237   113 min 6.8 GB  clean
``spw_bank`` (50%)       -7.1     +37.3   +112.9   +5.9    9,854  53    96 min  4.8 GB  missed
``spw_axi_port``         -19.7    +19.3   +14.9    +4.2    18,020 57    61 min  6.2 GB  missed
``spw_tag_store``        -74.6    +34.8   +47.8    +11.8   15,044 2,318 91 min  11.5 GB missed
======================== ======== ======= ======== ======= ====== ===== ======= ======= =======

* ``spw_tag_store`` now misses on the paths from ``d_set`` (2,112.1 ps) to
  the read-address pins of its macros, which leave the input buffer and
  the wires 337.9 ps after the macros' 50 ps setup, and from the registered
  dirty mask to ``dirty_word`` (-69.4 ps). Hold at BC is positive, because
  the macro write pins are now driven from flops.
* ``spw_axi_port`` still misses from ``l2_open`` to ``crsp_valid``, the
  one AND gate whose input and output budgets leave it 53.7 ps.
* ``spw_bank`` misses from ``t_row`` to the macro read addresses. At 40%
  with the swap it missed by 16.8 ps, with three hold buffers on the
  worst path, which the denser die shortens.
* ``spw_fe`` ran out of memory in detailed routing beside ``make synth``
  and three other layouts, after 2 h 15 min. Its second run with the swap
  (3 threads) and a run of ``spw_wt`` were +12.9 ps and +0.2 ps at WC after
  global routing, and were still in detailed routing when they were
  stopped for lack of time, so neither has a result. ``spw_wb`` was not
  laid out with the swap. The rows of these three below are on RVT
  cells.
* ``spw_tag_arb`` was run on its 165 um die through detailed placement
  only, on RVT cells (-62.0 ps setup at WC, from ``mshr_op_kind`` to
  ``swp_grant``), before it joined ``PNR_LVT_UNITS``.
* ``spw_l2_mux`` and ``spw_park_pool`` were not run again. ``make pnr``
  on commit 8dd2976 laid out ``spw_park_pool`` (45,995 cells, 4 macros)
  with -117.2 ps setup at WC, -31.6 ps at BC and -43.1 ps hold at BC, in
  97 min and 15.1 GB. Its synthesized netlist alone is already 34.1 ps
  short from ``info_rd_en`` (2,417.9 ps) to the lane-info macros and
  43.9 ps short from ``park_sent`` to ``lst_unsent``.

The current budgets, derived from the two tops of commit 29b75a3, were
laid out with one ``make pnr PNR_UNITS=...`` per unit from commits 56a8980
and 3008120, the second ``spw_plru`` run from commit 90f8cb0, and
``spw_wb`` and the second runs of ``spw_fe``, ``spw_l2_port`` and
``spw_amo`` from commit d5377ac, up to five side by side with 2 threads
each. The commits between them change documents, tests, the printout of
the budget script and the repair margin of ``syn/pnr.mk``, and the budget
values are those of the committed files. Slacks are in ps, setup includes recovery and hold
includes removal, and every unit in the table was routed with no DRC
violation. The wall time includes time spent waiting for memory (below).

======================== ======== ======= ======== ======= ====== ======= ======= ======
unit                     setup WC hold WC setup BC hold BC cells  wall    memory  result
======================== ======== ======= ======== ======= ====== ======= ======= ======
``spw_rst_sync``         +5.1     +35.0   +54.1    +14.6   21     6 min   0.9 GB  clean
``spw_regs``             +33.2    +20.9   +143.6   +9.0    1,302  11 min  1.2 GB  clean
``spw_fence``            +0.7     +19.0   +67.1    +2.7    717    7 min   1.1 GB  clean
``spw_write_hold``       +0.9     +126.7  +134.7   +58.2   482    6 min   1.0 GB  clean
``spw_amo_alu``          +260.6   +22.2   +344.9   +8.6    3,499  49 min  1.8 GB  clean
``spw_fill_stage``       +57.8    +23.4   +149.1   +8.4    10,241 23 min  3.6 GB  clean
``spw_mshr`` (4, 16, 2)  +9.7     +27.6   +111.2   +4.2    39,426 103 min 12.2 GB clean
``spw_xbar`` (8 lanes)   +167.0   +48.5   +264.3   +15.1   34,824 65 min  8.8 GB  clean
``spw_fe`` (4 lanes)     -0.5     +32.3   +84.8    +14.4   24,349 155 min 8.0 GB  missed
``spw_l2_port``          -7.8     +16.2   +58.9    +5.6    10,629 25 min  3.4 GB  missed
``spw_bank``             -20.5    +42.1   +103.4   +14.1   9,347  143 min 5.6 GB  missed
``spw_plru``             -35.6    +90.4   +100.7   +42.9   177    3 min   0.9 GB  missed
``spw_wb`` (32, 2)       -37.6    +27.9   +62.0    +8.3    34,790 154 min 10.2 GB missed
``spw_axi_port``         -41.3    +23.2   +8.4     +7.7    17,985 86 min  6.0 GB  missed
``spw_amo`` (8 lanes)    -42.2    +28.8   +115.8   +13.5   21,506 110 min 6.5 GB  missed
``spw_wt``               -76.6    +37.1   +156.4   +15.1   40,084 102 min 11.8 GB missed
``spw_l2_mux`` (64 bits) -197.8   +20.5   -120.5   +9.0    1,583  19 min  2.1 GB  missed
``spw_tag_store``        -358.7   +24.5   -186.4   -26.9   13,542 55 min  10.7 GB missed
======================== ======== ======= ======== ======= ====== ======= ======= ======

Every miss is on a port path.

* Before its RAM writes were registered, ``spw_tag_store`` got
  ``tag_next`` at 2,369.2 ps, which leaves
  130.8 ps to the write-data pins of its 30 macros. The laid-out path
  through the input buffer and the wires to the macros takes about
  410 ps. Hold repair left 139 of those pins negative at BC (-26.9 ps),
  because a hold buffer there adds to a path that already misses setup.
  The tag pipeline computes ``tag_next`` late in T and the RAM is written
  at the end of that cycle, so no layout of the unit meets this budget.
* ``spw_l2_mux`` misses on the paths from ``wr_block`` to ``creq_addr``,
  which pass two gates of the unit. The input takes its point from the
  training top (2,177.5 ps), where ``spw_wb`` drives it late, and the
  output was raised from 166.2 to 376.4 ps to close the pair to
  ``spw_axi_port`` of the inference top, so the two delays add up to more
  than the period. The closing rule measures the room of an output from its
  synthesized arrival (1,881.5 ps), which a path through the unit from a
  later input point does not respect. ``spw_axi_port`` misses in the same
  way on the path from ``l2_open`` to ``crsp_valid`` (one AND gate), whose
  output was raised to 2,165.9 ps to close the pair to ``spw_l2_mux``,
  which leaves the path 53.7 ps for about 95.
* ``spw_wt`` misses from ``t_wb_cap_tag`` (1,738.3 ps) to its
  ``pend_block`` flops, the pair that no split can close (known issues).
* ``spw_plru`` misses on its path from ``plru_bits`` to ``plru_victim``
  (264.0 ps against 226.2 in the first run). Its budgets come from the
  route from ``cfg_ways`` through the tag pipeline into the park pool,
  which the modelled top leaves at -126.9 ps. The row is its second run,
  with timing repair aimed at a 30 ps margin (``syn/pnr.mk``), which moved
  the slack from -37.9 to -35.6 ps.
* ``spw_amo`` misses from ``at_ready`` (1,832.8 ps) through 23 gates to
  the slot address flops. In the first run repair left the path negative
  from placement on (-99.5 ps after placement, -53.8 ps after clock-tree
  synthesis) and it ended at -43.2 ps. The row is the second run, with
  timing repair aimed at a 30 ps margin, which ended at -42.2 ps on the
  same path.
* ``spw_bank`` misses by 20.5 ps from ``t_wbe`` to the ``wr_be`` flops and
  from ``t_row`` to the macro addresses. Its budget gives these paths more
  than their delay in the top (211.7 ps from ``t_wbe`` against 162.9), but
  the layout with its 16 macros adds more than that in wires. A second run
  with a 30 ps repair margin was -38.0 ps after global routing and was
  stopped in detailed routing, so the margin is not kept for it.
* ``spw_l2_port`` misses by 7.8 ps from ``creq_data`` (2,335.3 ps)
  through four gates to its ``req_out`` flops, 12.7 ps of it clock skew.
  A second run with a 30 ps repair margin missed by 9.2 ps on the same
  path (-18.6 ps after global routing, 48 min, 3.6 GB), so the row is the
  first run and the margin is not kept for it.
* ``spw_fe`` misses by 0.5 ps from ``req_op`` to ``fe_store_wait``, a
  port-to-port path on the ``req_op`` route that the modelled top leaves
  negative (known issues). The row is the second run, with timing repair
  aimed at a 30 ps margin (-8.3 ps after global routing). The first run,
  with no margin, missed by 1.4 ps from the ``fe_acq_scope`` flop to its
  port, whose output delay of 2,334.6 ps leaves the flop, buffer and wire
  about 165 ps.
* ``spw_wb`` at 32 FIFO entries and 2 buffer entries misses by 37.6 ps
  from ``t_wb_cap_way`` (1,756.1 ps) through 25 gates of the FIFO write
  select to the ``fifo_tag`` flops. The capture ports come late in T from
  the tag pipeline, like ``t_wb_cap_tag`` to ``spw_wt``, and a register
  at the boundary, or an earlier capture way, is the fix.

The runs shared the 23 GB machine through a 24 GB swap file. In the
first runs ``spw_mshr`` was stopped for about 8 minutes in detailed
routing to let others finish, and its wall time includes that stop. The
runs from d5377ac shared it with each other and, for their last 30
minutes, with a CI run. ``spw_park_pool`` alone was started beside them,
paused in global routing so that the others would not swap, and stopped
there for lack of time, so it has no result with these budgets.

The runs of earlier budget schemes are below. The 99a9ef6 budgets charged
the port buffers but took the latest point over the bits of a port, gave
the flattened ``spw_plru``, ``spw_regs`` and ``spw_rst_sync`` 30% of the
period on each side and raised only the input of a short pair. The c7d4dc7
budgets charged no port buffers, and the fa482c5 budgets mixed the two tops
port by port. These runs had 4 threads, one unit at a time.

======================== ======= ======== ======== ======== ======== ===== ======= ==================
unit                     budgets setup WC hold WC  setup BC hold BC  cells wall    result
======================== ======= ======== ======== ======== ======== ===== ======= ==================
``spw_fence``            fa482c5 -1,307.3 +30.6    -1,226.8 +12.5    727   7 min   missed
``spw_fence``            c7d4dc7 -40.0    +29.5    +24.7    +11.8    720   6 min   missed
``spw_fence``            99a9ef6 +4.7     +19.1    +71.0    +5.9     718   5 min   clean
``spw_rst_sync``         c7d4dc7 +5.1     +35.0    +54.1    +14.6    21    4 min   clean
``spw_rst_sync``         99a9ef6 +5.1     +35.0    +54.1    +14.6    21    4 min   clean
``spw_write_hold``       c7d4dc7 -77.1    +124.3   +57.1    +56.9    478   5 min   missed
``spw_write_hold``       99a9ef6 -128.9   +125.0   +5.0     +57.7    482   5 min   missed
``spw_plru``             c7d4dc7 -285.7   +82.6    -135.9   +39.1    203   4 min   missed (half period)
``spw_plru``             99a9ef6 +666.3   +89.8    +843.2   +42.7    152   4 min   clean (30%)
``spw_regs``             c7d4dc7 -286.7   +22.0    -133.8   +8.4     1,351 7 min   missed (half period)
``spw_regs``             99a9ef6 +580.4   +21.9    +815.4   +8.4     1,294 22 min  clean (30%)
``spw_l2_mux`` (64 bits) 99a9ef6 -350.9   +20.0    -270.2   +6.3     1,598 21 min  missed
``spw_amo_alu``          99a9ef6 +266.7   +22.9    +347.6   +9.5     3,501 25 min  clean
======================== ======= ======== ======== ======== ======== ===== ======= ==================

The 99a9ef6 run of ``spw_l2_mux`` missed on its path from ``crsp_id`` to
``l2a_slot``, because one bit of ``crsp_id`` with almost nothing after it
gave the port a late point (1,418.9 ps). The 99a9ef6 inputs ``load_ep`` and
``load_old_ep`` of ``spw_write_hold`` were raised to close pairs of the
inference top, which left 130 ps from ``load_old_ep`` to ``entry_hold``.

The runs below had the earlier
constraints, 750 ps of maximum delay on every port including the resets, and
no driving cell or load.
Slacks are in ps, setup includes recovery and hold includes removal. The wall time and peak memory (of the largest
process, from ``/usr/bin/time``) are for the whole flow of the unit on a
shared machine, with 5 threads for the first group and 3 for the others.
The pins column gives the port bits against the pin slots of the die where
they were counted. The first group was laid out with these constraints
from the sources with the one-hot WRITE select of ``spw_wb``, the
second in the runs before it with the settings above. The third group was
laid out in earlier runs, with a hold margin of zero and without the
removal hook, and was not run again. The RTL of ``spw_fill_stage``,
``spw_l2_port``, ``spw_regs``, ``spw_amo_alu`` and ``spw_xbar`` has not
changed since. ``spw_bank`` has since registered its credit and hold flags
and its RAM wrapper gates the read address of each row block, so its row
is that of older RTL. The ``spw_l2_mux`` row of that group is the full unit
on a die sized by its pins (3%), which the die rule no longer allows.

=========================== =========== ====== ====== ======== ======== ======= ======== ======= === ====== ====== =======
unit                        pins/slots  cells  macros area um2 setup WC hold BC setup BC hold WC DRC routed wall   memory
=========================== =========== ====== ====== ======== ======== ======= ======== ======= === ====== ====== =======
``spw_fe`` (4 lanes)                    24,252 0      2,635    +245.4   +10.0   +889.1   +23.8   0   yes    93 min 9.8 GB
``spw_l2_mux`` (64 bits)                1,580  0      155      +455.5   +10.3   +761.9   +22.5   0   yes    3 min  1.8 GB
``spw_mshr`` (4, 16, 2)                 40,962 5      5,660    +335.3   +11.5   +700.2   +26.5   0   yes    48 min 14.0 GB
``spw_tag_store`` (30%)                 14,019 30     9,852    +728.4   +24.5   +919.8   +57.5   0   yes    24 min 12.1 GB
``spw_wb`` (32 FIFO, 2 WBB)             34,582 0      5,032    +50.6    +10.9   +518.7   +26.3   0   yes    40 min 11.5 GB
``spw_axi_port``            2,390/5,920 17,820 0      2,827    +757.3   +4.5    +888.1   +14.9   0   yes    20 min 6.7 GB
``spw_wt``                              39,456 0      5,891    +79.9    +10.3   +910.9   +22.3   0   yes    34 min 13.1 GB
``spw_write_hold``          52/780      466    0      45       +465.8   +48.0   +762.8   +103.9  0   yes    2 min  1.0 GB
``spw_plru``                43/404      152    0      14       +689.1   +32.4   +854.3   +66.6   0   yes    2 min  0.9 GB
``spw_rst_sync``            4/168       19     0      2        +882.7   +11.8   +945.1   +29.6   0   yes    2 min  0.9 GB
``spw_fence``               140/908     641    0      72       +609.3   +8.3    +822.4   +21.1   0   yes    3 min  1.2 GB
``spw_amo`` (8 lanes)       3,851/5,760 20,422 0      2,425    +494.0   +10.3   +869.2   +20.2   0   yes    50 min 6.6 GB
``spw_bank``                            7,613  16     5,490    +702.8   +6.6    +909.0   +25.6   0   yes    79 min 4.8 GB
``spw_fill_stage``                      10,194 0      1,491    +833.3   +1.5    +922.2   +13.5   0   yes    37 min 3.3 GB
``spw_l2_port``                         10,530 0      1,584    +835.9   +4.5    +925.5   +24.0   0   yes    28 min 3.9 GB
``spw_regs``                            1,288  0      131      +601.3   +2.2    +824.5   +7.7    0   yes    5 min  1.4 GB
``spw_amo_alu``                         3,495  0      392      +385.9   +4.2    +1154.0  +11.0   0   yes    10 min 2.7 GB
``spw_xbar`` (8 lanes)                  34,731 0      3,632    +688.3   +5.8    +1190.4  +5.3    0   yes    63 min 9.7 GB
``spw_l2_mux`` (3% die)                 4,442  0      381      +392.0   0.0     +705.8   0.0     0   yes    24 min 5.1 GB
=========================== =========== ====== ====== ======== ======== ======= ======== ======= === ====== ====== =======

``spw_mshr`` was laid out with 4 MSHRs, 16 park entries and 2 payload
slots, so its park pool and fill stage are laid out inside it at that size.
Its cell count after layout (40,962) includes the buffers of timing repair,
against 34,596 after synthesis. Detailed routing reached zero violations
in its seventh iteration (8,993, 1,439, 1,079, 48, 2, 2 and 0). The
14.0 GB peak is the largest of any unit and is below the 20 GB a run may
need.

``spw_fe`` at 4 lanes ended global routing with no overflow, and detailed
routing reached zero violations in its sixth iteration (13,782, 4,353,
3,919, 214, 22 and 0).

``spw_tag_store`` took three runs. At 40% with the 2 um halo, hold repair
after clock-tree synthesis put more than 1,500 buffers on the paths from
the ports into the write-data pins of the macros, and detailed placement
found no site for one of them. At 30% with a 10 um halo the macro placer
stopped at once, because the halos left no room for the cells. The third
run, at 30% with a 4 um halo, is the row above. Its router reached zero
violations in the fifth iteration (2,168, 343, 165, 5 and 0).

The run of ``spw_axi_port`` before the hold settings above was routed with
no DRC violation, but the removal checks of the flops reset by ``l2_rst_n``
missed by up to 2.6 ps at BC and 0.8 ps at WC. The flow had repaired hold
with removal checks off, and the reset reached those flops through one
input buffer 20.4 ps after their clock, against a removal time of 23 ps.
With the removal hook the later run keeps +4.5 ps of hold and removal
slack at BC, and its router reached zero violations in the fifth iteration
(3,328, 329, 171, 1 and 0).

``spw_amo`` at 8 lanes ended global routing with no overflow and a worst
setup slack of +466 ps, and detailed routing reached zero violations in
its fourth iteration (3,810, 416, 212 and 0). Its ports take 67% of the
pin slots of its 35% die. The earlier run of the full unit on a die sized
by its pins (7%) was stopped in detailed routing at 14.6 GB.

In ``spw_bank`` the path from the write-queue head to the macro enables,
which failed by 968 ps after synthesis of the full design, meets timing after
layout. The worst setup path of the unit runs from the queue head to
``b_rdata``, and the worst removal check is on the ``rst_n`` tree (+9.9 ps
at BC). The router reached zero violations in its seventh iteration. The
hold slack of 0.0 ps in ``spw_l2_mux`` (3% die) is that of ports wired
straight through the unit (``at_op`` to ``creq_amo_op``), whose minimum
input and output delays are both zero.

``spw_wb`` at 32 FIFO entries and 2 buffer entries keeps +50.6 ps of setup
slack at WC, the least of any unit, on a path from ``fence_e`` to the WRITE
ports between two port budgets, and its router reached zero violations in
the fifth iteration. ``spw_park_pool`` alone (8 MSHRs with its 64 entries
on the shipped ``fakeregfile_64x64`` tiles) was not run with these
constraints, and ``spw_bank`` on its current RTL was laid out only with
the current budgets (above). ``spw_park_pool`` was last run at 30% with a
2 um macro halo. It
was then globally routed without overflow and with a worst setup slack of
+0.3 ps, and detailed routing still had 8,418 violations 40% into its
second iteration, after 32 minutes and at 14.5 GB, when it was stopped.
``make pnr`` fails on every unit without a result and on the unit of
``PNR_UNFIT``.


The gate-level checks were run with ``make gates`` on seven netlists of the
training top, each the ``1_2_yosys.v`` of a full ``make synth`` run. The
709,613-cell netlist was synthesized from commit 36ab2c9, which has the RTL
and synthesis settings of commit 29b75a3, and matches the 29b75a3 run in
cells and area. The 713,781-cell netlist is that of commit ffa42de, the
710,591-cell netlist that of commit 830dc99, and the
712,086-cell netlist that of commit 5104d37. The
669,548-cell netlist is the "before" run of the synthesis results and the
701,171-cell netlist the "after" run, both of older RTL. The 710,459-cell
netlist was synthesized from the RTL with the per-way prefix OR of the dirty
FIFO removal, before the later change that holds an acquire on old parked
stores. Cell counts include the 290 macros. The wall times were taken on a
shared machine. The peak is that of the largest process, and for the
top-level check it is also given for all its processes together.

========================= ========= ======== ================================ ==============================
check                     netlist   result   wall time                        peak memory
========================= ========= ======== ================================ ==============================
``gates_reset_from_x``    669,548   pass     236 s                            7.4 GB (Icarus compile)
``gates_random_fences``   701,171   pass     86 min to build, one unit at a   3.8 GB (Verilator on
                                             time, and 12 s to run            ``spw_fe``), 5.3 GB in all
``gates_reset_from_x``    710,459   pass     189 s to compile, 169 s to run   7.5 GB (Icarus compile)
``gates_random_fences``   710,459   pass     53 min to build, two units at a  3.8 GB (Verilator on
                                             time, and 27 s to run            ``spw_fe``), 5.2 GB in all
``gates_random_fences``   712,086   pass     29 min to build (27.5 for the    3.9 GB (Verilator on
                                             units, up to three at a time),   ``spw_fe``), 4.3 GB in all
                                             and 16 s to run
``gates_random_fences``   712,086   pass     15.5 min to build from scratch   3.9 GB (Verilator on
                                             with ccache off (14.6 for the    ``spw_fe``), 6.6 GB in all
                                             units), and 14 s to run
``gates_reset_from_x``    712,086   pass     71 s to compile, 52 s to run     7.6 GB (Icarus compile)
``gates_reset_from_x``    710,591   pass     77 s to compile, 81 s to run     7.5 GB (Icarus compile)
``gates_random_fences``   710,591   pass     15 min to build the units, up    3.5 GB (Verilator on
                                             to three at a time, 18.5 min     ``spw_xbar``)
                                             for the whole check
``gates_reset_from_x``    713,781   pass     124 s to compile, 121 s to run   7.6 GB (Icarus compile)
``gates_random_fences``   713,781   pass     30 min to build the units, up    3.5 GB (Verilator on
                                             to three at a time on loaded     ``spw_xbar``)
                                             cores, and 46 s to run
``gates_reset_from_x``    709,613   pass     112 s to compile, 96 s to run    7.5 GB (Icarus compile)
``gates_random_fences``   709,613   pass     133 min to build the units,      3.8 GB (Verilator on
                                             mostly waiting for memory beside ``spw_fe``)
                                             four layouts, and 9 s to run
========================= ========= ======== ================================ ==============================

On the 712,086-cell netlist ``random_fences`` ran 601 requests with 38
fences, 901 L2 writes and 18 release checks. The build of the top-level
check went from 53 to 29 minutes, and to 15.5 minutes from scratch on a less
loaded machine, with the same test, testbench, netlist split and Verilator
options. Three changes in ``dv/gates/run.sh`` made the difference. Up to
three units are built at a time instead of two. A nested unit starts as soon
as its children are built rather than after every other unit. The memory
floor lets the small units fill in while a large one waits for memory.

In the 29-minute run the ``spw_xbar`` build took 17.4 minutes and that of
``spw_fe`` 14.8. ``spw_xbar`` started only ten minutes in, after ``spw_fe``
had left Verilator, because 8 to 12 GB were available beside a layout run of
about 9 GB. The reservation of ``spw_fe`` was lowered to the compile
estimate by hand once its Verilator step had ended, which the script now
does by itself. The testbench link failed, because the park pool library
came ahead of that of ``spw_mshr``, so the script now links the nested units
first. The second run kept all 27 libraries, built the testbench in 59 s and
passed. ccache was on in both runs, as in the earlier ones. The final script
was then run from scratch in a new build folder with ccache off, while the
layout run had just restarted and 23 GB were available. ``spw_fe``,
``spw_xbar`` and the park pool started together, ``spw_fe`` took 9.2 minutes
and ``spw_xbar`` 9.4, and the check passed.

Verilator spends most of its time on ``spw_xbar`` in its inline step. The
unit was synthesized alone at 8, 16 and 32 lanes (``make synth
SYN_TOP=spw_xbar`` with ``VERILOG_TOP_PARAMS``), and each netlist was
Verilated as ``dv/gates/unit.sh`` does, with ``--stats``. The inline step
took 16, 134 and 981 s of 67, 229 and 1,166 s in all, close to the cube of
the lane count, while ``spw_fe`` at 8 lanes (42,912 cells) took 6 s of 50 s.
With ``-fno-inline`` the cost moved to the scope and link steps (342 s in
all at 16 lanes). No option was found that shortens the step, so the
options are unchanged and ``spw_xbar`` starts as early as memory allows.

To show that the split build still has the netlist in the loop, the NAND2
that drives ``b_rdata[5]`` in bank 0 was again replaced by an AND2, in a
copy of the 712,086-cell netlist. Only that bank and the testbench were
rebuilt, and ``random_fences`` failed at the first L2 write of a line read
through that bit (a byte of ``0x18`` written where the tile had stored
``0x38``). It passed again on the unchanged netlist.

On the 710,459-cell netlist ``random_fences`` ran 601 requests with 48
fences, 809 L2 writes and 24 release checks, and on the 701,171-cell
netlist 601 requests with 32 fences, 834 L2 writes and 17 release checks.
Of the 53 minutes, ``spw_xbar`` took 38 and ``spw_fe`` 27, side by side.
Verilator alone spent 33 minutes on ``spw_xbar`` against 11 on ``spw_fe``,
which has more cells, and most of it is the inline step described above.
The simulation itself needs about 35 MB. A second run on the same netlist,
after the testbench had gained tests, kept all 27 unit libraries, rebuilt
the testbench in 59 s and passed again.

To show that the netlist is in the loop, a copy of the ``spw_bank`` module
of bank 0 of the 701,171-cell netlist in which the NAND2 that drives ``b_rdata[5]`` was replaced by an
AND2 was built into the same testbench. ``random_fences`` then failed at the
first L2 write of a line read through that bit (a byte of ``0x18`` written
where the tile had stored ``0x38``).

Before the top-level check was split into units, the ``make gates`` scripts
were also run on the RTL of the training top with
``SPW_SRAM_MACROS`` defined, preprocessed into one file, so that every RAM
wrapper is built from the register file models. Both checks pass there
(``random_fences``: 601 requests, 37 fences, 850 L2 writes).
