Speedwell-L1D microarchitecture
===============================

The block is one in-order pipeline of four stages (D, T, B, R) that every
op touching tags or banks passes through, surrounded by the units that
feed it ops and consume its results. ``spw_core`` holds every unit but the
L2 adapter and has a ``TRAINING`` parameter. ``spw_l1d_shell`` holds the
core, both reset synchronizers and the gating of the access and APB ports,
and is shared by the two tops. The training top ``spw_l1d_train`` joins the
shell to ``spw_l2_port`` and the inference top ``spw_l1d_infer`` joins it to
``spw_axi_port``, through the reset isolation described under Resets. Sizes and encodings are localparams in
``rtl/include/spw_params.vh`` and ``rtl/include/spw_ops.vh``.

Units
-----

========================== ===================================================
module                     job
========================== ===================================================
spw_fe                     accepts requests, decodes regions, forms groups,
                           presents one issue bundle per cycle in D
spw_tag_pipe               tag compare and decisions (T), bank commands, fill
                           merge (B)
spw_tag_arb                tag-slot arbiter and credits (D), D-to-T register
spw_tag_store              tag-state and dirty-mask RAMs, T-to-D forwarding
spw_plru                   victim choice and PLRU update
spw_bank_array, spw_bank   16 banks, 4-entry write queue each, forwarding
spw_xbar                   lane return alignment, registered response (R)
spw_mshr                   32 MSHRs, park pool, payload slots, fill staging,
                           replays, READ requests, epoch bookkeeping
spw_wb                     dirty-line FIFO, claims, write-back buffer, WRITEs,
                           write-acknowledgment count
spw_write_hold             rule 3 hold of buffered WRITEs, used by spw_wb and
                           spw_wt
spw_fence                  fences, epoch E, floor F, sweep, carve-out sequence
spw_regs                   APB registers, error capture, interrupt
spw_l2_mux                 L2 request arbitration and response routing
spw_l2_port                proprietary L2 adapter (L2 reset domain)
spw_rst_sync               reset synchronizer and channel isolation
spw_l1d_shell              core, reset synchronizers and port gating, shared
                           by both tops
spw_sram_1rw_be            single-port RAM with byte enables (bank data)
spw_sram_1r1w              one-read one-write RAM (tag state, dirty masks,
                           park pool lane info)
========================== ===================================================

Pipeline
--------

A request accepted in cycle 0 is in D in cycle 1. An op granted the tag
slot in D in cycle c is in T in c+1, in B in c+2 and drives the response
port in c+3, so a load hit of a request accepted in cycle 0 answers in
cycle 4.

======= ===================================================================
stage   work
======= ===================================================================
D       tag-slot arbitration and credit reservation, tag-state and
        dirty-mask RAM read address
T       tag compare, per-byte hit, victim, MSHR and park decisions, tag and
        dirty writes, bank row and bank command, credit returns
B       bank read data with write-queue forwarding (data before this op's
        own push), fill merge, eviction and claim data to the write-back
        buffer, response lane select
R       response beat registered on the access port
======= ===================================================================

The tag-state RAM is read at D and written at T. T forwards its write to
the op in D when both name the same set, so an op always sees the effect
of the op one cycle ahead. Bank commands are computed in T and sampled by
the banks at the T/B edge. A bank read in B returns the row contents with
every earlier push applied and without the push of the same op.

Tag-slot order
~~~~~~~~~~~~~~

The arbiter grants one op per cycle in this order:

1. the sweep op while an acquire waits on it (``swp_urgent``);
2. an ACQUIRE bundle, and the first bundle of the first request after an
   acquire (see Load try);
3. ops that were ready before the request now in D was accepted (early ops);
4. the front-end bundle of the request in D;
5. ops that became ready after it was accepted (late ops);
6. background sweep and carve-out walk ops.

Early and late are tracked per source. When ``spw_fe`` accepts a request
into D (``fe_d_new``), each source whose op is valid in that cycle is
marked early until its op is granted. Within one class the order is fence
response ops, fill and replay ops, claims, then atomic ops. While
``fence_drain`` is high, claims go ahead of fill and replay ops. A fence
response op is offered only once its release has nothing left to wait for,
and it goes first so that a stream of fills and replays cannot hold it. A
claim is offered at most every other cycle, so a fill then waits one cycle
at most, whereas a claim that lost its slot to a fill would delay the rest
of the drain by a cycle.

Because an op ready before the request in D was accepted goes ahead of it,
and an op that became ready later goes behind it, every op waits only for
work that was already waiting when it arrived. A request accepted with no
other op waiting issues its last bundle within 32 cycles, and its lanes are
answered within 36 cycles of acceptance unless they miss. A parked group
waits for its own fill and for the groups parked ahead of it on the same
MSHR or set, each of which takes one slot in the early class.

Credits
~~~~~~~

Every resource an op may consume is reserved by the arbiter at D and
returned at T when unused. An op without its credits is not granted, with
one exception, the load try described below. Each owner keeps
``free - used - reserved`` and exports an ``avail`` flag (at least one
unreserved). Take pulses come from D, give pulses from T, and the consuming
action (allocation, park, enqueue, capture, push) turns a reservation into
a use.

============== ========= ============================== =============================
credit         owner     taken by                        consumed by
============== ========= ============================== =============================
MSHR           spw_mshr  cache load groups               allocation at T
park entry     spw_mshr  cache load and store groups     park at T
payload slot   spw_mshr  cache store groups              store park at T
FIFO slot      spw_wb    cache store groups              enqueue at T
write-back buf spw_wb    cache load and store groups     eviction capture at T
write queue    bank      each bank an op may push to     push at the T/B edge
============== ========= ============================== =============================

A parked store keeps its FIFO credit, and a set-parked group keeps its
MSHR and write-back buffer credits, until its replay passes T. The replay
op carries the held credits (``*_hold``), takes no new ones of those
kinds, and at T consumes or returns them. Claims reserve their
write-back buffer entry inside ``spw_wb`` before they are presented.

In the inference build no op takes a FIFO slot, and the write-back buffer
credit is the entry credit of ``spw_wt``. Every cacheable store group takes
it at D, as does a store replay that holds none, and loads take none. The
capture consumes it, a store that parks keeps it (``SPW_HOLD_WBB``) until
its replay passes T, and any other store returns it.

A bank whose write queue is full raises ``bk_hold``. While the op in T may
read that bank, the arbiter grants no op that may read it, so the queue
drains at the next edge. When the op in T does not read the bank, the
queue drains at the end of the current cycle, before a read granted now
reaches the macro, so such a read is granted. A cache op is taken to read
all 8 banks of its set parity, in addition to any scratchpad read banks.
For the op in T both come from the D-to-T register (``t_cache``,
``t_line[0]``, ``t_s_rd``). Without the second case, a fill that takes the
empty D cycle before an ACQUIRE bundle and fills a queue would hold the
load behind the acquire in D for a cycle and put it in T in cycle 4.

Load try
~~~~~~~~

A front-end load bundle that lacks its MSHR, park entry or write-back
buffer credit may still be granted once as a try (``fe_try``). It takes
those of the three credits that are offered and needs every other
condition of a load bundle (banks, write queues, atomic holds). While
``mshr_freeing`` is high, that is while an MSHR has its fill staged or in T
and nothing parked beyond the primary, the bundle waits for the credit that
MSHR frees instead of trying, so saturated streaming misses keep two tag
slots per line. A bundle whose cache lanes were returned once
(``fe_tried``) is never tried again.

The bundle waits for a freeing MSHR only while its request keeps its slack
(``fe_slack``), which is while the request has spent fewer cycles in D than
it has lanes shown so far. The arbiter counts the cycles since
``fe_d_new`` and keeps the union of the lanes of every bundle presented
since then, error lanes included. Every later bundle but a returned group
carries at least one lane not shown yet, so a request that waits in cycle
i of its stay in D (counted from 0) with more than i lanes shown still
issues all its other lanes by cycle 32 and keeps the one-bank bound of 36
cycles. Once the slack is spent the bundle tries, and a hit goes ahead. A
streaming request of one line shows its 32 lanes at once and may wait up to
31 cycles. The flag is registered to keep the lane count off the grant
path, so in the first cycle of each later bundle only one of its lanes is
counted. That errs toward trying and never toward waiting.

After an acquire of any scope (an ACQUIRE bundle or an acquire-release
response op) the next request to enter D is marked. A tile-scope acquire
marks it too, because without the mark a staged fill and an early claim can
each take the slot ahead of the next load and put it in T in cycle 5. Its
load bundles try without regard to ``mshr_freeing``, and its first bundle
takes the tag slot ahead of every op but an urgent sweep. The mark is set
once per acquire and the priority ends with that first grant. The ACQUIRE
bundle itself has the same priority, so it leaves D in its first cycle
there (unless it waits on ``fence_acq_ok``) and the next request's first
bundle reaches T three cycles after the acquire was accepted.

The ACQUIRE bundle and the first bundle after it can each pass an op that
was ready before them. The front end keeps the next fence out of D until D
has been empty for a cycle behind either of them (see Front end), and an
early op takes that cycle, because with D empty only an urgent sweep
outranks it. A stream of acquire and load pairs therefore leaves one
slot in three to older fills and replays, and every acquire that is
followed directly by a load keeps the bound of 3 cycles. The fence waits at
the port, before its own bound starts. Without this rule the stream would
hold a staged fill, and with it the L2 response channel, for as long as it
lasts.

At T a try proceeds as an ordinary load when it hits, or when it parks on
a pending frame's MSHR and holds a park entry credit. A try that would
allocate an MSHR, park without a park entry, capture a dirty victim
without a write-back buffer entry, or park on the set without all three
credits changes no state. It writes no tag word (so nothing is forwarded
to D), no dirty mask and no PLRU bit, allocates and parks nothing,
captures and enqueues nothing, reads no cache bank and answers none of its
cache lanes. It returns every credit it took and raises ``t_try_return``.
The scratchpad lanes of its bundle are performed as usual.

``spw_fe`` adds the returned lanes back to the request's pending lanes at
that edge and marks them as tried, so they are regrouped and issued again
with all their credits. Tried lanes are left out of grouping while any
other lane of the request is pending, because a returned group waits for an
MSHR and would hold every later group of its request behind it. A request
leaves D only when every lane has issued and no try it issued can still be
returned. If its last bundle was a try, D waits one cycle without a bundle,
and leaves in the cycle the try passes T unless it is returned. No younger
request, acquire or release can therefore pass a returned group, and the
group keeps its epoch. A returned group costs one tag slot, at most once.

Ordering rules
--------------

L2 orders only the requests of one 64-byte block, so the block itself keeps
the order the memory model needs between its other requests. Other
documents cite these rules as ordering rules 1 to 4.

1. L2 performs the requests of this port to one 64-byte block in the order
   it accepts them, and performs no request ahead of an earlier FENCE of
   this port (interface specification, L2 port protocol).
2. A READ or ATOMIC to a block is not sent while a WRITE to that block is
   anywhere between T and its acceptance by L2 in the training build, or
   awaits its write response in the inference build.
3. A READ for a load of epoch e is not sent while a load group of an older
   epoch is unanswered, so a load after an acquire never passes a load
   before it. A WRITE is not sent while a load group of an epoch older
   than E has not sent its READ.
4. A release completes only after every older load group has sent its READ
   and every older store has been performed.

``spw_mshr`` and ``spw_amo`` keep rule 2 and the READ half of rule 3,
``spw_write_hold`` keeps the WRITE half of rule 3, and ``spw_fence`` keeps
rule 4. In the inference build, where AXI4 orders no read against a write,
rule 4 and the WRITE half of rule 3 wait for the read data of the older
loads instead of their READs (R2-4).

The decisions below refine the rules, and they are cited by letter.

(a) A store parked on an MSHR replays in its turn without a new READ,
    whatever its epoch. Only a parked load whose epoch differs from its
    MSHR's makes the MSHR send a new READ (R2-3, C-5).
(b) A set-parked group keeps its MSHR and write-back buffer credits until
    its replay passes T, so younger loads cannot take the MSHR it waits for
    (R2-2, C-13).
(c) A write-back or write-through entry records the epoch of the op that
    made it, and its WRITE waits under rule 3 only for load groups of an
    epoch older than that one (R2-1, C-3).
(d) Rule 3 applies to ATOMICs and to the READs of atomic fetches as to
    load READs, so each waits while a load group of an older epoch is
    unanswered (R2-5). An unanswered far atomic counts as a load group of
    its epoch (DR-34).

Front end (spw_fe)
------------------

``spw_fe`` holds one request in D and one more in a skid register.
``req_ready`` is high while the skid is empty, no release is waiting in the
front end, neither ``carve_hold`` nor ``fence_busy`` is asserted, and, for
a fence, D is empty. It is low while ``rst_n`` is low and high in the first
cycle after it. It is built from flops, ``req_op`` and those inputs only, so
it never depends on the arbiter. A request accepted in cycle 0 with D free is in D in cycle 1
and presents its first bundle in that cycle. Otherwise it waits in the skid
and enters D in the cycle after its predecessor leaves, which is when its
last bundle is granted or, after a try, when that try passes T. ``fe_d_new``
is high in the first cycle of every request in D.

A fence is accepted only while D is empty, and it is in D in the next
cycle, so it never waits in the skid. The fence is held at the port while
D holds any request, which covers a request that still has a group to issue
(a store group waiting for a payload slot or a buffer entry included), a try
in T, lanes that a try returned, and an atomic. Whether the last bundle is
granted, and whether T returns a try, is known only to the arbiter and to T,
too late for ``req_ready``. The fence is therefore accepted in the cycle
after its predecessor leaves D, at the cost of one idle cycle in D, and its
bounds count from acceptance.

The same rule holds a fence behind an acquire and behind the request that
entered D right after one. Both take the tag slot ahead of older ops, and
the idle cycle in D goes to an op they passed. Back-to-back fences cost one
extra cycle at every scope.

A fence held at the port reserves no credit and is seen by no other unit.
The request in D gets its credits back from fills, replays, write-backs,
write responses and the atomic unit, none of which waits on the port, so
holding the fence cannot deadlock in either build.

Region decode follows the address map in the interface specification.
``cfg_ways`` and ``cfg_spad_base`` are sampled as the request enters D.

========================= ============================================
region                    fields used for grouping
========================= ============================================
scratchpad                row ``a[17:8]``, bank ``a[7:4]``, word ``a[3:2]``
cacheable                 line ``a[39:7]``, bank ``a[7:4]``, word in line ``a[6:2]``
========================= ============================================

Each cycle D presents one bundle, which the arbiter grants as a whole
(``fe_grant``). A bundle contains:

* the cache group, which is every pending cacheable lane whose line equals
  that of the lowest pending cacheable lane;
* one scratchpad group per bank, which is every pending scratchpad lane of
  that bank whose row equals that of the bank's lowest pending lane. Banks
  of the cache group's parity (``8*line[0]`` to ``8*line[0]+7``) are left
  out, and all 16 banks take part when there is no cache group;
* in the first bundle only, every lane in error (``fe_e_lanes``).

Scratchpad groups only issue in the tag slot of their own request, so every
response beat carries one id. ``fe_kind`` is LOAD or STORE when the bundle
has a cache group and SPAD otherwise. ``fe_sel`` gives ``{a[7:4], a[3:2]}``
for every lane of the bundle and 0 for the others. A request stays in D for
1 to 32 bundles, plus one for each group returned by a try. A 32-lane
request on one bank therefore takes as many bundles as it has distinct rows
(scratchpad) or lines (cacheable).

Store data is presented as one 16-bank image. The cache group's half goes
to ``fe_c_wdata`` and ``fe_c_wbe`` in line byte order, and the other banks
go to ``fe_s_wdata`` and ``fe_s_wbe``. Byte enables come from the strobes,
and when two lanes write one byte the higher lane wins. ``fe_c_wr_banks``
and ``fe_s_wr_banks`` name the banks with at least one enabled byte, and
``fe_s_rd_banks`` the banks of scratchpad load groups. A store lane with an
empty strobe is issued and answered but writes no bank.

Each lane has at most one error cause, taken in this order: MISALIGNED,
SPAD_RANGE or NO_WAYS, then BAD_ATOMIC. ``fe_err_valid`` is high in the
cycle the first bundle of a request with lanes in error is granted.
``fe_err_bits`` is then the union of the causes and ``fe_err_addr`` the
address of the lowest lane in error.

Special cases:

* A load or store with an empty lane mask issues one empty bundle of kind
  SPAD and is answered by one empty beat.
* A request whose lanes are all in error issues one bundle with only
  ``fe_e_lanes`` set.
* An atomic request is not a bundle. It waits in D on ``fe_amo_valid``
  until ``spw_amo`` raises ``amo_done`` (see Atomic unit). Its lanes in
  error, including every lane of a code above 10, are in ``fe_e_lanes``.
* An acquire issues one bundle of kind ACQUIRE with no lanes and its scope
  on ``fe_acq_scope``.
* A release or acquire-release is not a bundle. It waits in D on
  ``fe_rel_valid`` and leaves D when ``fence_rel_accept`` is high. The port
  stays closed from its acceptance until ``fence_busy`` falls.

A store is accepted at the port only while ``wb_admit_ok`` is high, so
``req_ready`` depends on ``req_op`` in that case. A store already in the
skid enters D only while ``wb_admit_ok`` is high. ``fe_store_wait`` is high
while a store waits in the skid or at the port. ``fe_idle`` is high when D
and the skid are empty.

The bundle is registered. One grouping block computes, from flops only,
either the next bundle of the request in D or the first bundle of the
request that would enter D, and ``fe_grant`` only selects what is loaded.
The longest path of the unit is expected to run from ``req_addr`` through
the window compare, the per-bank lowest-lane search, the row compare and
the remaining-lane test into the bundle flops, at about 35 gate levels. The
access port inputs should therefore be given an input delay of no more than
about 1 ns. In D the front end adds only the store image (about 15 levels
into T) and the fanout of ``fe_grant`` to the D register enables, so the
D-cycle critical path is the arbiter itself.

The lane count is the parameter ``LANES``, which defaults to ``SPW_LANES``
(32). Every lane-indexed port, register and search of the unit follows it,
while the bank image, rows and line address keep their full size. It is
reduced only to lay out the unit alone, and the widths below are those of
the shipped 32 lanes.

====================== === ====== ===============================================
port                   dir width  meaning
====================== === ====== ===============================================
req_*, (access port)   in         request channel of the top
req_ready              out 1      skid empty and port open (fences see above)
cfg_ways               in  3      current cache ways W
cfg_spad_base          in  22     SPAD_BASE[21:0]
carve_hold             in  1      carve-out in progress, accept nothing
fence_busy             in  1      a release is in progress, accept nothing
wb_admit_ok            in  1      store admission met
fe_store_wait          out 1      a store request waits for admission
fe_d_new               out 1      a request entered D this cycle
fe_valid               out 1      an issue bundle is presented
fe_kind                out 4      SPW_PK_LOAD, STORE, SPAD (no cache group),
                                  ACQUIRE
fe_id                  out 6      request id
fe_line                out 33     cache group line address {tag, set}
fe_c_lanes             out 32     lanes of the cache group
fe_s_lanes             out 32     lanes of the scratchpad groups
fe_e_lanes             out 32     lanes in error (first bundle only)
fe_sel                 out 192    per-lane {bank, word} return select
fe_c_wdata             out 1024   store line image of the cache group
fe_c_wbe               out 128    its byte enables (higher lane wins)
fe_c_wr_banks          out 16     banks the cache store group pushes to
fe_s_rd_banks          out 16     banks read by scratchpad load groups
fe_s_wr_banks          out 16     banks written by scratchpad store groups
fe_s_rows              out 160    row per bank for scratchpad groups
fe_s_wdata             out 2048   scratchpad write data per bank
fe_s_wbe               out 256    scratchpad byte enables per bank
fe_last                out 1      no lanes pending beside this bundle
fe_tried               out 1      a lane of the cache group was returned once
fe_grant               in  1      bundle granted this cycle
fe_try                 in  1      the granted bundle is a try
t_try_return           in  1      the try now in T is returned
fe_rel_valid           out 1      a release or acquire-release is in D
fe_rel_kind            out 2      its kind
fe_rel_scope           out 2      its scope
fe_rel_id              out 6      its id
fence_rel_accept       in  1      spw_fence took it
fe_acq_scope           out 2      scope of an ACQUIRE bundle
fe_err_valid           out 1      a request with lanes in error issued its first
                                  bundle
fe_err_bits            out 4      MISALIGNED, SPAD_RANGE, NO_WAYS, BAD_ATOMIC
fe_err_addr            out 40     address of the lowest lane in error
fe_idle                out 1      no request in D or in the skid
====================== === ====== ===============================================

Tag pipeline (spw_tag_pipe, spw_tag_arb, spw_tag_store, spw_plru)
-----------------------------------------------------------------

``spw_tag_pipe`` holds the T and B stages and two submodules. Its D stage,
the tag-slot arbiter with the credit reservation and the D-to-T register,
is ``spw_tag_arb``. The tag-state and dirty-mask RAMs are
``spw_tag_store``. The words that T writes settle late in the cycle, so the
store registers them with their set and enables and writes the RAMs at the
next edge. A read at D of a set that T writes in the same cycle, or whose
registered write reaches the RAM at that edge, returns the old word, so the
store forwards the written word in the next cycle, and the write in T wins
over the registered one. To D and T the write therefore still takes effect
at the end of T. ``spw_plru`` chooses the victim and updates the PLRU
bits. The set of the op in T reaches the MSHR file (``t_set``) from a
register of its own, loaded from ``d_set`` at the same edge as ``t_line``,
so the MSHR and park-entry lookups do not load ``t_line``.

A frame (set, way) holds valid, tag, a 3-bit epoch, clean-valid, pending
and a 128-bit dirty mask. The tag-state RAM is 256 words of six frames and
6 PLRU bits, and each way has its own 256 x 128 dirty-mask RAM. Frame w
occupies bits 31w to 31w+30 of the word and the PLRU bits are 186 to 191.

=========== ============
field       frame bits
=========== ============
tag         24:0
epoch       27:25
valid       28
clean-valid 29
pending     30
=========== ============

Both RAMs are read at D by cache ops, sweeps and walks, and written at T
by the same op with the whole word, each RAM with its own write enable.
The tag-state RAM is not read while W
is 0, and the dirty-mask RAM of way w is read only while w is below W.
State of a way that is not carved out reads as zero and is written back as
zero, so it holds nothing until the walk that brings it in. A read and a
write of one set at one edge return the old word. The word written at T
therefore replaces the RAM data of the next op when both name the same
set, and the registered word, which reaches the RAM one edge later,
replaces that of the op after it unless the next op wrote the same RAM.
The forwarding is kept per RAM, so a tag-only write in T does not hide a
registered dirty-mask write of the op before it.

For an op of epoch x, byte b of a matching frame is valid when dirty[b] is
set, or when clean-valid is set, the frame epoch is x and the op is not
marked old. A lane hits when its four bytes are valid. A replay from an
MSHR counts every clean-valid byte as valid, because the MSHR replays only
groups whose epoch and old mark equal its own.

The victim is the lowest invalid carved-out way, else the lowest carved-out
way that is neither pending nor marked in the PLRU bits, else the lowest
carved-out way that is not pending. A load hit, a store that is performed
and an MSHR allocation mark their way. When that would leave every
carved-out way marked, only the touched way stays marked.

======== ===================================================================
op       T
======== ===================================================================
load     all lanes hit: answer at R. Pending frame: park on its MSHR. Present
         frame, not pending: clear clean-valid, set pending, allocate an
         MSHR with the op epoch, park as primary. No frame: choose a victim,
         capture it if dirty, write the new tag, then as before. Set with
         every carved-out way pending: park on the set. A try that lacks a
         credit its case needs does none of this and is returned to D.
store    pending frame: park on its MSHR. Otherwise hit, or allocate without
         fetch (victim as for a load), set dirty bits, push bank writes,
         enqueue the frame when its mask goes from zero to non-zero. Set
         with every carved-out way pending: park on the set. A store group
         with no byte enabled is answered and changes nothing.
fill     push the fill bytes that are not dirty, read the words that hold
         dirty bytes, set clean-valid and the frame epoch to the MSHR
         epoch, answer the primary from the merged line. If the MSHR
         carries the written-back flag, clear the dirty mask.
replay   a parked load is answered from the banks. A parked store is
         performed on its frame.
claim    frame no longer holds the line: nack, drop. Set with set-parked
         groups: nack, retry. Otherwise capture the dirty mask and read the
         line at B, and clear the mask. A pending frame is handled by the
         state of its MSHR, as given below.
sweep    clear clean-valid of every carved-out frame of the set that is not
         pending and whose epoch differs from the sweep op epoch
inval    clear the named frames of the set and their dirty masks
======== ===================================================================

A claim of a pending frame depends on the state of the frame's MSHR, which
the MSHR file reports for every way of ``t_set`` on ``mshr_way_sent`` and
``mshr_way_filled``.

======================================= ======================================
MSHR state                              claim at T
======================================= ======================================
READ not yet accepted, or an unsent     nack, retry
load group parked on the MSHR
READ accepted, fill not yet passed T    capture the mask and the line, keep
                                        the mask, flag the MSHR
                                        (``t_claim_keep``)
fill passed T, parked groups replaying  as on a frame that is not pending
======================================= ======================================

A captured WRITE must not wait under rule 3 for a group whose READ would in
turn wait for that WRITE under rule 2. The MSHR READ itself is one such
group, and a load parked on the MSHR with another epoch, another old mark
or a late mark is another, because it is served by a later READ of the same
line. The claim is therefore refused while the MSHR or any load group on
its list has not sent its READ. A release waits for those READs under rule
4 in any case. A re-request of the MSHR for a newer epoch puts it back in
the first row.

While the READ is outstanding the fill still has to merge under the mask,
because L2 accepted the READ before the WRITE and returns the old bytes.
The claim therefore leaves the mask set, the FIFO entry is removed with the
capture, and the MSHR is flagged. No op dirties the frame in between,
because every store to a pending frame parks. The fill reads the flag of
its MSHR at T (``mshr_wb_flag``), merges as usual and clears the mask, and
the MSHR clears the flag at the same edge. This also holds for a fill with
a read error, which pushes nothing and leaves the frame without clean data,
because the written-back bytes are in L2. Stores parked on the frame
replay after the fill onto a zero mask and enqueue the frame again. A claim
in T one cycle ahead of the fill sets the flag at the edge before the fill
reads it, and a claim one cycle behind the fill sees the cleared mask
through the T-to-D forwarding.

A front-end load or store whose set has set-parked groups
(``mshr_set_parked``) parks on the set, hit or miss. A replay from a set
list acts as a new op but ignores that flag, because it is the head of the
list. An eviction reads the victim's 8 words at B in the allocating op and
removes its FIFO entry with a capture of kind EVICT. A fill into a frame
with dirty bytes reads those words so that the merged line can answer the
primary. In the inference build (``TRAINING`` = 0) there are no dirty-mask
RAMs, and a store updates a present frame that is not pending without
dirtying it, parks on a pending one, and never allocates, so a store to an
absent line only writes through.

In the inference build every store group that is performed at T is handed
to ``spw_wt`` as a capture of kind ``SPW_CAP_WT``. That is a hit on a frame
that is not pending, a store that finds no frame, and the MSHR or set-list
replay of a parked store. The capture names the line (``t_wb_cap_set``,
``t_wb_cap_tag``), carries the store byte enables in line order as the mask
and the epoch and old mark of the op, and the store line image (the payload
of a replay) follows on ``b_wb_cap_data`` in B instead of bank data. A store
that parks or has no byte enabled is not captured. Nothing is enqueued,
claimed or refused in this build.

A frame leaves pending at T of its last fill or replay (``mshr_more`` low
for its MSHR). It then keeps clean-valid only if its epoch equals E and
its MSHR is not marked old. A store replay carries the old mark of its own
group rather than that of the MSHR, so a frame that leaves pending at a
store replay always drops clean-valid. A fill with an error answers its
lanes with errors, pushes nothing and leaves clean-valid clear.

The arbiter grants in the order given under Tag-slot order and skips an op
whose credits or banks are not available. It raises ``d_acquire_wait``
while an ACQUIRE bundle of cluster scope or wider, or an acquire-release
response op, waits on ``fence_acq_ok``. The table lists what each op takes
at D. A held credit (``mshr_op_hold``) is not taken again. A replay from a
set list keeps its own park entry and payload slot until T and takes
neither.

===================== ============================================ ==================
op                    credits taken at D                           banks not held
===================== ============================================ ==================
front-end load        MSHR, park entry, write-back buffer (a try   set half, scratchpad reads
                      takes those offered)
front-end store       park entry, payload slot, FIFO slot,         set half
                      write-back buffer, write queue of each
                      pushed bank
scratchpad bundle     write queue of each pushed bank              scratchpad reads
fill                  write queue of the 8 banks                   set half
MSHR replay, load     none                                         set half
MSHR replay, store    FIFO slot, write queue of each pushed bank   none
set-list replay       MSHR (load), FIFO slot (store), write-back   set half
                      buffer, write queue of each pushed bank
claim                 none                                         set half
===================== ============================================ ==================

The set half is the 8 banks of the set parity. The cache bank row of way k
is ``{7 - k, set[7:1]}``, which is row 1024 - 128(k+1) + set[7:1]. In the
response beat, ``b_xb_word`` is zero for every bank that the beat does not
read, so store lanes return 0. An empty SPAD bundle from the front end
raises ``b_xb_valid`` with no lanes, which answers a load or store with an
empty lane mask in cycle 4.

``pipe_idle`` counts every op in D, T and B but sweeps and walks, and the
carve-out waits for it. ``pipe_rel_idle`` also leaves out fills and MSHR
load replays, and releases wait for it. A fill or load replay can neither
park, miss, dirty a line, enqueue a frame nor start a write, because a fill
only merges under the dirty mask and a replay never misses. Store and set-list
replays, claims, flushes, atomic ops and return ops all count.

Ports towards the op sources are listed with their owners. The ports to
the bank array and crossbar:

=================== === ====== ===============================================
port                dir width  meaning
=================== === ====== ===============================================
t_bk_rd             out 16     read these banks in B
t_bk_row            out 160    row per bank
t_bk_wr             out 16     push into these banks' write queues
t_bk_wdata          out 2048   push data per bank
t_bk_wbe            out 256    push byte enables per bank
b_bk_rdata          in  2048   bank read data in B, forwarded
bk_wq_avail         in  16     write-queue credit available per bank
d_wq_take           out 16     reserve one entry per bank
t_wq_give           out 16     return unused reservations
bk_hold             in  16     queue full, withhold reads behind a read in T
b_xb_valid          out 1      response beat in R next cycle
b_xb_id             out 6
b_xb_lanes          out 32     lanes answered
b_xb_err            out 32     lanes in error
b_xb_sel            out 192    per-lane {bank, word}
b_xb_word           out 2048   per-bank words to answer from (fill merged)
b_xb_fence          out 1      fence completion beat
b_xb_fence_err      out 1
pipe_idle           out 1      no op in D, T or B but sweeps and walks
pipe_rel_idle       out 1      as ``pipe_idle``, fills and load replays also
                               left out
cfg_ways            in  3      current cache ways W
d_acquire_wait      out 1      an acquire waits on fence_acq_ok
fence_drain         in  1      claims go ahead of fills and replays
fe_last             in  1      part of the front-end bundle, not used
=================== === ====== ===============================================

Bank array and crossbar
-----------------------

Each of the 16 banks is one ``spw_sram_1rw_be`` of 1024 x 128 bits with
byte enables and a write queue of ``WQ_DEPTH`` entries (default
``SPW_WQ_DEPTH``, 4) held in flops. Bank commands are computed in T. The
macro samples the address at the T/B edge and its read data is valid in B.

A push enters the tail of its bank's queue at the T/B edge. The queue
writes its oldest entry into the macro at every edge where the bank is not
read, so a queue drains one entry per cycle without reads. The oldest entry
is also kept in a register of its own (row, data and byte enables), loaded
from the queue after a drain or from the first push into an empty queue, and
this register drives the macro write inputs. Two pushes to
one row take two entries and are not coalesced.

A read in B returns the row with every earlier push applied and without
the push of the same op. The macro word is merged byte by byte with the
queue entries of that row, and for each byte the newest entry whose byte
enable is set wins. The entry pushed at the same edge is masked, which lets
a store that evicts a dirty victim read the victim's data in the op that
overwrites it. An entry still forwards in the cycle it is written into the
macro because it leaves the queue only at the end of that cycle. Row
compares and byte priorities are taken from flops, leaving one byte mux
after the macro's clock-to-q.

Each bank counts its queued entries and its reservations, and
``bk_wq_avail`` is high while their sum is below ``WQ_DEPTH``. A
reservation is taken by ``d_wq_take`` at D and then either returned by
``t_wq_give`` or consumed by a push. The tag pipeline must keep these
rules, which the bound checker asserts:

- A take is made only while ``bk_wq_avail`` is high, at most one per bank
  per cycle.
- A push or a give needs an outstanding reservation, and one bank does not
  get both in one cycle.
- A bank whose ``bk_hold`` was high in the cycle before, when the op was
  granted at D, is read in T only if it was not read in T in that cycle.
  Its queue has then written an entry into the macro and holds no
  reservation, so no push can meet the read.

``bk_hold`` is high while a queue is full. Because of the last rule the
queue writes an entry into the macro by the end of the cycle after
``bk_hold`` rises. ``bk_wq_empty`` is high when every queue is empty and
does not count reservations.

``spw_xbar`` takes each lane's 32-bit word from ``b_xb_word`` at the index
given by its select {bank, word}. Lanes in error and lanes not answered
return 0. The beat is registered onto the access-port response and is
valid in R. ``rsp_valid``, the lane masks and the fence flags are reset,
and are all zero in a cycle without a beat.

=================== === ====== ===============================================
spw_bank_array      dir width  meaning
=================== === ====== ===============================================
t_bk_rd             in  16     read these banks, data in B
t_bk_row            in  160    row per bank, for the read and the push
t_bk_wr             in  16     push into these banks' queues
t_bk_wdata          in  2048   push data per bank
t_bk_wbe            in  256    push byte enables per bank
b_bk_rdata          out 2048   row per bank in B, earlier pushes applied
bk_wq_avail         out 16     an entry is free and unreserved
d_wq_take           in  16     reserve one entry (D)
t_wq_give           in  16     return an unused reservation (T)
bk_hold             out 16     queue full, no T read of it twice in a row
bk_wq_empty         out 1      every queue is empty
=================== === ====== ===============================================

=================== === ====== ===============================================
spw_xbar            dir width  meaning
=================== === ====== ===============================================
b_xb_valid          in  1      response beat in B
b_xb_id             in  6      request id
b_xb_lanes          in  32     lanes answered
b_xb_err            in  32     lanes in error, a subset of b_xb_lanes
b_xb_sel            in  192    per lane {bank[3:0], word[1:0]}
b_xb_word           in  2048   per-bank words to answer from
b_xb_fence          in  1      fence completion beat, no lanes
b_xb_fence_err      in  1      the fence failed
rsp_valid           out 1      access-port response (R)
rsp_id              out 6
rsp_lane_mask       out 32
rsp_lane_err        out 32
rsp_data            out 1024   32-bit word per lane
rsp_fence           out 1
rsp_fence_err       out 1
=================== === ====== ===============================================

Both modules also take ``clk`` and ``rst_n``.

RAM wrappers
~~~~~~~~~~~~

The wrappers read synchronously. Read data is valid only in the cycle after
a read, and none of the RAMs has defined contents after reset. A read and a
write of one address at one edge of ``spw_sram_1r1w`` return the old word.
``spw_sram_1rw_be`` takes its read and write addresses on separate inputs
but performs one access per edge, and a read wins when both strobes are
high. The behavioural models are the default, and defining ``SPW_SRAM_MACROS``
maps the wrappers onto ASAP7 macros.

=============== ================== ==========================================
wrapper         macro              arrangement
=============== ================== ==========================================
spw_sram_1rw_be fakeregfile_128x64 used as a single port. A 1024 x 128
                                   bank is 8 row blocks of 2 tiles (16
                                   macros). The read address drives the read
                                   pins and the write address the write pins.
                                   Each byte enable, gated by the row block
                                   select, drives eight bits of the write
                                   mask, and the read data passes a block mux
                                   selected by the registered address.
spw_sram_1r1w   fakeregfile_128x64 128-row tiles where the depth allows,
                or _64x64          64-row tiles otherwise, width padded to
                                   whole 64-bit tiles. 32 rows or fewer
                or _32x46          take 32x46 tiles, and a depth below the
                                   tile ties the upper row bits low
=============== ================== ==========================================

The ``spw_sram_1r1w`` mapping assumes that the macro returns the old word
when one edge reads and writes the same row.

MSHR file (spw_mshr)
--------------------

An MSHR holds a line address, its frame (set, way), the epoch of its
request, an old mark, an error flag, a written-back flag and a park list. ``spw_mshr`` keeps
the MSHRs, the READ requests and the op it presents. ``spw_park_pool``
keeps the 64-entry park pool, the lists and the 4 store payload slots, and
``spw_fill_stage`` keeps the 2-line fill staging.

A pool entry holds its kind, epoch, old mark, late mark, held credits,
payload slot and list link in flops. Its lane info (``SPW_INFO_W`` bits)
and the tag of its line are written into a 64 x 223 ``spw_sram_1r1w`` at
park. The op register reads the entry one cycle before the op is presented
and keeps reading it while the op waits, so ``mshr_op_info`` is stable
until ``mshr_op_grant``. The primary group of an MSHR is the head of its
list. Groups parked on a set wait on one set list that holds every
set-parked group in park order. ``mshr_set_parked`` is a lookup of
``t_set`` over the set-parked entries. The MSHR in ``mshr_alloc_idx`` is
the lowest free one.

A READ is presented from a register that holds it until ``rd_ready``.
Among the MSHRs waiting to send, the one that has waited longest goes
first. A READ is not chosen while a block of its line is in
``wb_pend_block``, nor while ``fence_read_hold`` is high, nor while a load
group or a far atomic of an older epoch is unanswered. An epoch v is older
than c when ``(E - v) mod 8 > (E - c) mod 8``. An old group is older than
every group that is not old, and old groups are ordered among themselves by
the same rule. A load group is unanswered while it is parked or its MSHR has
not received the whole line, and unsent while its READ has not been
accepted. Far atomics come from ``spw_amo`` as two vectors of held epochs
(``amo_unans_ep`` and ``amo_old_unans``), which are ORed into the file's
own unanswered vectors ahead of the age test. The READ choice gains one OR
and no search.

Both READ_DATA beats of a line go into one staging slot, and the MSHR
offers its fill op with the primary's info, the line and the MSHR epoch
from the cycle after the second beat, or later while an older staged line
waits. The slot is freed at grant, so a slot whose fill is granted at once
can take a new first beat three cycles after the previous one, and two
slots keep ``l2r_ready`` high at one line every two cycles even when a fill
waits a cycle for the tag slot. Fill ops go first, and replays of MSHR
lists and of the set list take turns after them. Replays of one MSHR go in
park order, at most one every two cycles, starting after its fill is
granted. When the head of a list is a load whose epoch or old mark differs
from the MSHR, the MSHR takes that epoch, sends a new READ, and the group
becomes primary. A parked store always replays in its turn. ``mshr_more``
is high while the list holds a group beyond the op now in T. The MSHR is
freed when its fill or a replay passes T with the list empty, and its
credit is offered to D in that cycle, so the op granted on it allocates one
edge after the free.

The written-back flag is set by a claim that captured the frame while the
READ was outstanding (``t_claim_keep`` with ``t_claim_mshr``) and cleared
when the fill passes T, so it is never set while the MSHR waits to send a
READ, and a re-request for a newer epoch finds it clear. For every way of
``t_set``, ``mshr_way_sent`` is high when its MSHR has had its READ
accepted and its fill has not passed T, and ``mshr_way_filled`` when the
fill has passed T. Both are low while a load group parked on the MSHR has
not sent its READ. They come from the MSHR state and from a registered flag
per MSHR that ``spw_park_pool`` forms over its entries, so they add an AND
to the way lookup and no search of their own. The pool flag includes a
park at the same edge and may stay set one cycle after the READ that
serves the group is accepted, which only delays a claim.

A failed READ sets the error flag, and ``err_read`` pulses when its second
beat arrives. A failed READ answers with an error every group parked on its
MSHR when the fill op passes T; a group that parks after that is served by
a new READ. The fill and the replay of every load parked before the fill
passed T carry ``mshr_op_err``, whatever the epoch of the load. A load that
parks on the list later is marked late and counts as unsent. When a late
load reaches the head, the MSHR clears its error flag and handles the load
as an epoch mismatch. The new READ clears every late mark on its list, so a
group parked before the next fill passes T is answered by that fill.

Each set-parked entry becomes ready when an MSHR of its set is freed, or
when a set-park replay of that set passes T without parking again. The
head of the set list is replayed when ready, with one such replay in
flight. It keeps its pool entry and payload slot until it passes T. If it
parks again at T, in any list, it reuses them, and a park on the set list
puts it back at the head, so set-parked groups keep their order. A credit
the arbiter takes for that op is not counted, and its give is ignored.
A set-park replay is assumed to reach T exactly one cycle after its grant.

When ``epoch_adv`` is high, every MSHR and pool entry whose epoch equals
``fence_e`` is marked old, as is a group allocated or parked in that cycle
with that epoch, and an MSHR that takes a head group's epoch for a new READ
in that cycle. Old never matches any epoch. The mark takes effect at the
edge after ``epoch_adv``, but the summaries already report those groups as
old in the ``epoch_adv`` cycle, so that no READ, far lane or WRITE ranks
them as the new epoch for that one cycle. Nothing of the new E holds an
MSHR or a pool entry yet in that cycle. An op of the file (fill, replay or
set-park replay) granted in that cycle with ``mshr_op_epoch`` equal to
``fence_e`` carries ``mshr_op_old`` high into T for the same reason,
because its entry reads the mark before the edge that sets it. Old groups
are reported per epoch in ``mshr_old_unsent`` and ``mshr_old_unans``, and
``mshr_unsent_old`` and ``mshr_unans_old`` are the OR of those vectors.
Parked stores marked old are reported per epoch in ``mshr_old_store``. A
store that replays from an MSHR list leaves the pool at its grant, and in
the inference build the write-through buffer captures it at the end of T,
so the file also reports an old store replay in the cycle after its grant.
Every old store is then counted somewhere in each cycle until its WRITE is
sent.

=================== === ====== ===============================================
port                dir width  meaning
=================== === ====== ===============================================
mshr_cr_avail       out 1      MSHR credit
park_cr_avail       out 1      park entry credit
pay_cr_avail        out 1      payload slot credit
d_mshr_take         in  1
d_park_take         in  1
d_pay_take          in  1
t_mshr_give         in  1
t_park_give         in  1
t_pay_give          in  1
t_set               in  8      set of the op in T
mshr_way_pend       out 6      ways of t_set with an MSHR
mshr_way_idx        out 30     their MSHR index per way
mshr_way_sent       out 6      their MSHR READ is accepted, its fill not yet
                               past T, and no unsent group is parked on it
mshr_way_filled     out 6      their MSHR fill has passed T, and no unsent
                               group is parked on it
mshr_set_parked     out 1      t_set has set-parked groups
mshr_alloc_idx      out 5      index the next allocation takes
mshr_freeing        out 1      an MSHR frees when its staged fill passes T
t_alloc_valid       in  1      allocate an MSHR at this edge
t_alloc_line        in  33
t_alloc_way         in  3
t_alloc_epoch       in  3
t_alloc_old         in  1
t_park_valid        in  1      park a group at this edge
t_park_on_set       in  1      on the set list of t_set instead of an MSHR
t_park_mshr         in  5      target MSHR
t_park_primary      in  1      the group is the primary of a new MSHR
t_park_store        in  1      store group
t_park_line         in  33
t_park_epoch        in  3
t_park_old          in  1
t_park_info         in  198
t_park_wdata        in  1024
t_park_wbe          in  128
t_park_hold         in  3      credits kept, SPW_HOLD_*
t_claim_keep        in  1      a claim kept the mask of a pending frame
t_claim_mshr        in  5      the MSHR of that frame, to be flagged
t_done_valid        in  1      a fill or replay of t_done_mshr passed T
t_done_mshr         in  5
t_done_fill         in  1      it was the fill
mshr_more           out 32     MSHR has a parked group beyond its head
mshr_wb_flag        out 32     written-back flag per MSHR
mshr_op_valid       out 1      fill or replay op presented
mshr_op_kind        out 4      FILL, LOAD or STORE
mshr_op_replay      out 1      LOAD or STORE is a replay
mshr_op_setpark     out 1      replay from a set list (acts as a new op)
mshr_op_mshr        out 5
mshr_op_line        out 33
mshr_op_way         out 3
mshr_op_epoch       out 3
mshr_op_old         out 1
mshr_op_err         out 1      the fill failed, answer with errors
mshr_op_info        out 198
mshr_op_wdata       out 1024   store payload or fill line
mshr_op_wbe         out 128    store byte enables
mshr_op_hold        out 3
mshr_op_grant       in  1
rd_valid            out 1      READ request
rd_ready            in  1
rd_line             out 33
rd_mshr             out 5
l2r_valid           in  1      READ_DATA beat
l2r_ready           out 1
l2r_mshr            in  5
l2r_data            in  512
l2r_err             in  1
wb_pend_valid       in  WBP    blocks with a WRITE between T and acceptance
                               (inference: and its response)
wb_pend_block       in  34xWBP their 34-bit block addresses
fence_e             in  3      current epoch E
epoch_adv           in  1      E advanced to fence_e this cycle
fence_read_hold     in  1      a FENCE acquire is waiting to be sent
amo_unans_ep        in  8      per epoch, a far atomic is unanswered
amo_old_unans       in  8      per epoch, an old far atomic is unanswered
mshr_unsent_ep      out 8      per epoch, a load group has not sent its READ
mshr_unsent_old     out 1      an old load group has not sent its READ
mshr_unans_ep       out 8      per epoch, a load group is unanswered
mshr_unans_old      out 1
mshr_old_unsent     out 8      per epoch, an old load group has not sent its
                               READ
mshr_old_unans      out 8      per epoch, an old load group is unanswered
mshr_old_store      out 8      per epoch, an old store is parked or its
                               replay is in T
mshr_parked_store   out 1      a store is parked
mshr_idle           out 1      no MSHR, parked group or staged fill
err_read            out 1      a READ failed this cycle
err_read_addr       out 40
=================== === ====== ===============================================

The parameters ``MSHRS``, ``PARK``, ``PAYLOADS`` and ``WB_PEND`` (WBP in
the table) default to 32, 64, 4 and 8. ``MSHRS`` must be a power of two.
``spw_core`` sets ``WB_PEND`` to 40 in the inference build, the size of the
``spw_wt`` list. Every MSHR waiting to send compares its line with every
list entry, so this comparison sits on the READ choice path.

Write-back engine (spw_wb)
--------------------------

The FIFO holds (set, way, tag) of every frame with a non-zero dirty mask
whose MSHR does not carry the written-back flag, exactly once, in age order
with the oldest entry at index 0. It is a
collapsing queue of 64 flop entries: a removal at any index moves every
younger entry up by one, and an append goes behind the youngest. Removals
match (set, way, tag) against all 64 entries at once. One op in T produces
at most one removal and one append, for example an eviction together with
the enqueue of the allocating store, or a claim moved to the tail.

=============================== ==============================================
event at T                      FIFO action
=============================== ==============================================
``t_wb_enq_valid``              append the frame
capture of kind CLAIM           remove the claimed entry, also when the
                                mask stays set and the MSHR is flagged
capture of kind EVICT or FLUSH  remove the entry of the captured line
claim nack, refused, in a drain move the entry to the tail
claim nack, refused, otherwise  keep the entry, retry after 6 cycles
claim nack, line gone           remove the entry if it still holds the
                                claimed (set, way, tag)
=============================== ==============================================

The engine presents a claim for the oldest entry while the FIFO credit is
exhausted, while ``fe_store_wait`` is high or while ``fence_drain`` is high.
A claim is presented only with a write-back buffer entry reserved for it,
and never in the cycle after its grant, when its result arrives at T. A
line is therefore claimed at most once every two cycles, and the head seen
by the next claim already reflects the previous result. ``wb_op_slot`` is a
claim sequence number. T echoes it, and a nack with any other number is
ignored. While the FIFO is not empty the engine keeps one buffer entry
reserved for the next claim. Without a claim need it does so only while
another entry stays free for evictions.

================= ===========================================================
flag              high when
================= ===========================================================
fifo_cr_avail     FIFO occupancy plus reservations is below 64
wb_admit_ok       FIFO occupancy plus reservations is at most 32
wbb_cr_avail      occupied buffer entries, tag-pipeline reservations and the
                  claim reservation add up to less than 4
================= ===========================================================

The write-back buffer holds 4 lines. A capture at T records the mask, the
line, the scope and the capture epoch (``t_wb_cap_epoch`` and
``t_wb_cap_old``), and the line data arrives in B. The capture epoch is
the epoch of the op in T. For claims and front-end ops that is E, and an
eviction made by a set-park replay records the replay's own epoch and old
mark. An entry may send its first WRITE in B, with the data taken straight
from ``b_wb_cap_data``, and from the buffer in later cycles. Each 64-byte
half with a non-zero mask is one WRITE of exactly its dirty bytes, lower
half first, and an entry is freed when its last WRITE is accepted. A WRITE carries
``fence_scope`` when it comes from a claim presented during a drain, and
tile scope otherwise.

An entry that is not old does not send while any old load group is
unsent (``mshr_old_unsent``), or while ``mshr_unsent_ep`` names an epoch
older than its capture epoch (older as defined for the MSHR file). An
entry whose capture epoch comes round again at ``epoch_adv``, or that is
captured by an op marked old, is old. It waits only while
``mshr_old_unsent`` names an epoch older than its capture epoch, because
every group that is not old is younger than it. In the ``epoch_adv``
cycle, the unsent groups of the epoch just reached are counted as old,
one edge ahead of the MSHR file's mark. The hold and ``wb_old_ep`` are
computed by ``spw_write_hold``, described below. The oldest entry that is
not held and has no older entry of the same line sends next, so two
captures of one line reach L2 in capture order while an entry of another
line may pass a held one. Once ``wr_valid`` is asserted it stays asserted, with stable fields,
until ``wr_ready``.

These exceptions exist to avoid a deadlock between ordering rules 2 and 3.
A set-parked load of epoch e that replays after an acquire can evict a
dirty line, and the next set-parked load of epoch e can then miss on that
line. Its READ waits for the WRITE under rule 2. If that WRITE were tagged
with E, or sat behind an entry of a newer epoch, it would in turn wait for
the READ. The evicted line carries only stores older than the replay,
because every new op to the set parks behind it. For the same reason the
tag pipeline refuses claims in a set with set-parked groups, and claims of
a pending frame while a READ of its line is still to come. An old entry
meets the same deadlock if it waits for every old group: a load of its own
line that parks after the capture, in an epoch the entry is older than,
has its READ held by rule 2 and becomes old when E comes round to its
epoch.

``wb_pend_valid`` bit 2i+h covers half h of buffer entry i from the edge
after its capture until its WRITE is accepted. At most 64 WRITEs are
outstanding, and none is sent while 64 are unacknowledged. Because
WRITE_ACKs return in acceptance order and carry no address, the unit keeps
the block of every accepted WRITE in a 64-entry record in that order, and
each acknowledgment takes the oldest. At the specified 60-cycle
acknowledgment a drain has about 62 WRITEs outstanding, so the limit costs
nothing unless read data delays the WRITE_ACKs (known issues, release behind
misses returning during the drain). ``wb_empty`` counts the last
acknowledgment in its own cycle, so a release can end there. A WRITE_ACK
with an error pulses ``err_write`` with the address of its block, and
``wb_write_err`` is high from that cycle until ``fence_err_clear``. A clear
in the cycle of an error wins, because it can only come from a release that
ends with that acknowledgment and has already taken the error.

A line drained without stalls is claimed in cycle c, captured at T in
c+1, read in B in c+2 and sent as two WRITEs in c+2 and c+3, so a drain of
n full lines sends its last WRITE 2n + 1 cycles after the first claim.

=================== === ====== ===============================================
port                dir width  meaning
=================== === ====== ===============================================
fifo_cr_avail       out 1      FIFO credit
wbb_cr_avail        out 1      write-back buffer credit
d_fifo_take         in  1
d_wbb_take          in  1
t_fifo_give         in  1
t_wbb_give          in  1
wb_admit_ok         out 1      at least 32 FIFO slots free and unreserved
fe_store_wait       in  1
wb_op_valid         out 1      claim presented
wb_op_set           out 8
wb_op_way           out 3
wb_op_tag           out 25
wb_op_slot          out 6      claim sequence number, echoed at T
wb_op_grant         in  1
t_wb_enq_valid      in  1      enqueue a frame
t_wb_enq_set        in  8
t_wb_enq_way        in  3
t_wb_enq_tag        in  25
t_wb_cap_valid      in  1      a line is captured, data follows in B
t_wb_cap_kind       in  2      SPW_CAP_CLAIM, EVICT, FLUSH
t_wb_cap_slot       in  6      claim's sequence number
t_wb_cap_set        in  8
t_wb_cap_way        in  3
t_wb_cap_tag        in  25
t_wb_cap_mask       in  128
t_wb_cap_epoch      in  3      epoch of the op in T
t_wb_cap_old        in  1      the op in T is marked old
t_wb_nack_valid     in  1      claim did nothing at T
t_wb_nack_pending   in  1      1 refused (retry), 0 line gone (drop)
t_wb_nack_slot      in  6
b_wb_cap_data       in  1024   captured line, in B
fence_e             in  3
epoch_adv           in  1      E advanced this cycle
mshr_unsent_ep      in  8
mshr_old_unsent     in  8
fence_drain         in  1      claim every entry
fence_scope         in  2      scope carried by drained WRITEs
fence_err_clear     in  1      a wide release took the write error flag
wr_valid            out 1      WRITE request
wr_ready            in  1
wr_block            out 34
wr_mask             out 64
wr_data             out 512
wr_scope            out 2
l2w_ack             in  1      WRITE_ACK
l2w_err             in  1
wb_pend_valid       out 8      to spw_mshr for ordering rule 2
wb_pend_block       out 272
wb_old_ep           out 8      per epoch, an old entry has an unsent half
wb_empty            out 1      FIFO and buffer empty, every WRITE acknowledged
                                  (the last one possibly in this cycle)
wb_count            out 7      FIFO occupancy
wb_write_err        out 1      a WRITE failed since the last wide release
err_write           out 1      a WRITE failed this cycle
err_write_addr      out 40     address of its block
=================== === ====== ===============================================

Write hold (spw_write_hold)
---------------------------

``spw_write_hold`` decides for every entry of a write buffer whether rule 3
holds its WRITEs, by the rule given for ``spw_wb`` above, and reports the
epochs of old entries that still have a WRITE to send. It is combinational.
``spw_wb`` feeds it the unsent load groups (``mshr_unsent_ep`` and
``mshr_old_unsent``), because L2 performs the requests to one block in the
order it accepted them. ``spw_wt`` feeds it the unanswered ones
(``mshr_unans_ep`` and ``mshr_old_unans``), because AXI orders no read
against a write. This input is the only difference between the two uses.
``ENTRIES`` is the number of buffer entries (4 in both units).

=============== === ========= ==============================================
port            dir width     meaning
=============== === ========= ==============================================
fence_e         in  3
epoch_adv       in  1
load_ep         in  8         per epoch, a load group that WRITEs wait for
load_old_ep     in  8         the same for old load groups
entry_epoch     in  3xENTRIES epoch of each entry
entry_old       in  ENTRIES   the entry is old
entry_open      in  ENTRIES   the entry is valid with a WRITE still to send
entry_hold      out ENTRIES   rule 3 holds the entry
old_open_ep     out 8         per epoch, an old open entry (``wb_old_ep``)
=============== === ========= ==============================================

Write-through buffer (spw_wt)
-----------------------------

In the inference build (``TRAINING`` = 0) ``spw_wt`` takes the place of
``spw_wb`` on the same core wiring. It sends every captured store byte to
L2 as a WRITE of tile scope. It has 4 data entries, which hold store bytes
until their WRITEs are accepted, and a pending-response list of ``PEND``
blocks (40 in ``spw_l1d_infer``), which holds the block of every WRITE from
its capture to its WRITE_ACK. There is no FIFO and no claim.

A capture of kind ``SPW_CAP_WT`` at T records the line, the byte mask and
the epoch and old mark of the store, and the store line image follows in
B. Each 64-byte half with a non-zero mask becomes one WRITE of exactly its
masked bytes. A half whose block already has an unsent WRITE in a data
entry is merged into that entry (mask and bytes), and every other half
takes a list slot and a data entry, shared by both halves of the group. A
data entry is freed in the cycle the last of its WRITEs is accepted by
``spw_l2_mux``, and the list slot at the WRITE_ACK.

The tag pipeline must drive the capture port as follows.

* Every cacheable store group that is performed at T captures: a hit on a
  frame that is not pending, a store that finds no frame, and the MSHR or
  set-list replay of a parked store. A store that parks does not capture,
  and neither does a store group with no byte enabled.
* ``t_wb_cap_kind`` is ``SPW_CAP_WT``, ``t_wb_cap_set`` and
  ``t_wb_cap_tag`` name the line, and ``t_wb_cap_mask`` is the store's byte
  enables in line order. ``b_wb_cap_data`` carries the store line image
  (the payload of a replay) in the cycle after, not the bank read data.
* ``t_park_epoch`` and ``t_park_old`` carry the epoch and old mark of the
  op in T for every op, because ``spw_core`` wires them to
  ``t_wb_cap_epoch`` and ``t_wb_cap_old``.
* The write-through credit (``wbb_cr_avail``) is taken at D by every
  cacheable store group and by a set-list replay of a store that holds none.
  It is consumed by the capture and returned with ``t_wbb_give`` otherwise.
  A store that parks keeps it (``SPW_HOLD_WBB``) until its replay passes T.
  Loads take none.
* ``t_wb_enq_valid`` and ``t_wb_nack_valid`` stay low.

A parked store must keep its credit because the entries can all be held by
rule 3 behind a load group parked after that store, and a replay that
needed a new credit would then never issue.

=============== ==============================================================
flag            value
=============== ==============================================================
wbb_cr_avail    occupied entries plus reservations are below 4, and the
                list has two free slots for every reservation and two more
fifo_cr_avail   1
wb_admit_ok     1
wb_op_valid     0
wb_count        0
wb_empty        no data entry is occupied and the list is empty, so every
                WRITE has been acknowledged
=============== ==============================================================

An entry may send a half once its data has arrived and its rule 3 hold is
clear. An entry that is not old is held while any old load group is
unanswered (``mshr_old_unans``), or while ``mshr_unans_ep`` names an epoch
older than its own (older as defined for the MSHR file). An entry whose
epoch comes round again at ``epoch_adv`` is marked old and then waits only
while ``mshr_old_unans`` names an epoch older than its own. In the
``epoch_adv`` cycle the unanswered groups of the epoch just reached count
as old. This is the rule of ``spw_wb`` with the unanswered vectors in
place of the unsent ones, computed by the same ``spw_write_hold``. The
epoch is that of the store op, not E at capture. A store replayed after
E has advanced would otherwise wait for a younger load parked on the same
line, whose READ waits for that WRITE under rule 2. For the same reason
an old entry must not wait for a younger load of its line that has also
become old.

Because of the merge, a block has at most one unsent WRITE, so WRITEs to
one block reach L2 in capture order, and each carries the newest bytes
captured before it was chosen. A half chosen in the cycle of the capture
is not merged into, because its data is about to be presented. The
merged entry takes whichever of the two epochs waits longer under rule 3:
a live epoch over an old mark, and otherwise the younger epoch with its
mark. Entries of
different blocks do not wait for each other, so a held entry never blocks
another block. Among the halves that may send, the oldest entry goes first
and its lower half before its upper half. The choice is registered, so the
first WRITE of a capture in T of cycle c is presented in c+2, the cycle
after B. One WRITE is presented per cycle, and it stays valid with stable
fields until ``wr_ready``.

``wb_pend_valid`` and ``wb_pend_block`` are the list flops. A slot is set
at the edge after its capture and cleared at its WRITE_ACK, which is the
inference form of rule 2. ``spw_mshr`` chooses a READ from the list of the previous cycle, so a READ
chosen in the cycle of a capture at T would not see it. That cannot happen,
because a READ for a line follows a store of that line only after the
store replay has passed T. Each credit reserves two list slots because
the halves of a group are unknown at D. With 40 slots, the 32 WRITEs of a
store request to 32 lines never wait for a slot when the list is empty at
its start, so the one-bank store bound does not depend on the write
response latency. A longer store stream sustains 32 WRITEs per
acknowledgment round trip.

WRITE_ACKs carry no id but return in the order the WRITEs were accepted,
because ``spw_axi_port`` uses one AXI ID. The unit keeps the list slots of
accepted WRITEs in that order and frees each slot at its acknowledgment. A
WRITE_ACK with an error pulses ``err_write`` with the address of the block
it answers and sets ``wb_write_err``, which stays set until
``fence_err_clear``.

A release of cluster scope or wider waits for ``wb_empty``. In the
inference build the fence unit must also wait for every older load group to
be answered (``mshr_unans_ep`` and ``mshr_unans_old`` clear) rather than
sent, and must neither send FENCE requests nor raise ``fence_read_hold``,
because AXI orders neither a read against a write nor anything against a
fence.

The ports are those of ``spw_wb`` with four inputs added and the two list
ports widened to ``PEND`` (P in the table). Ports marked unused are kept
for the shared wiring and ignored.

=================== === ====== ===============================================
port                dir width  meaning
=================== === ====== ===============================================
fifo_cr_avail       out 1      tied high
wbb_cr_avail        out 1      write-through entry credit
d_wbb_take          in  1
t_wbb_give          in  1
wb_admit_ok         out 1      tied high
wb_op_valid         out 1      tied low, with ``wb_op_*`` zero
t_wb_cap_valid      in  1      a store group is captured, data follows in B
t_wb_cap_kind       in  2      SPW_CAP_WT
t_wb_cap_set        in  8
t_wb_cap_tag        in  25
t_wb_cap_mask       in  128    store byte enables
t_wb_cap_epoch      in  3      epoch of the store op (``t_park_epoch``)
t_wb_cap_old        in  1      old mark of the store op (``t_park_old``)
b_wb_cap_data       in  1024   store line image, in B
fence_e             in  3
epoch_adv           in  1
mshr_unans_ep       in  8      per epoch, a load group is unanswered
mshr_old_unans      in  8      per epoch, an old load group is unanswered
fence_err_clear     in  1      a wide release took the write error flag
wr_valid            out 1      WRITE request
wr_ready            in  1
wr_block            out 34
wr_mask             out 64
wr_data             out 512
wr_scope            out 2      tile scope
l2w_ack             in  1      WRITE_ACK
l2w_err             in  1
wb_pend_valid       out P      blocks with a WRITE not yet acknowledged
wb_pend_block       out 34xP
wb_old_ep           out 8      per epoch, an old entry has an unsent half
wb_empty            out 1      no entry occupied
wb_count            out 7      zero
wb_write_err        out 1      a WRITE failed since the last wide release
err_write           out 1      a WRITE failed this cycle
err_write_addr      out 40     address of its block
d_fifo_take         in         unused
t_fifo_give         in         unused
fe_store_wait       in         unused
wb_op_grant         in         unused
t_wb_enq_*          in         unused
t_wb_cap_slot       in         unused
t_wb_cap_way        in         unused
t_wb_nack_*         in         unused
mshr_unsent_ep      in         unused
mshr_old_unsent     in         unused
fence_drain         in         unused
fence_scope         in         unused
=================== === ====== ===============================================

Fence unit (spw_fence)
----------------------

The fence unit keeps the epoch E, the floor F and the sweep. E advances by
one when an ACQUIRE bundle of cluster scope or wider is granted, or when
the response op of an acquire-release of that scope is granted, and
``epoch_adv`` is high in the cycle E shows its new value.
``fence_acq_ok`` is high when E + 1 differs from F (mod 8) and no entry
marked old still holds E + 1. Such entries are the unanswered load groups
in ``mshr_old_unans``, the parked stores in ``mshr_old_store``, the
write-back or write-through entries with an unsent half in ``wb_old_ep``
and the unanswered far atomics in ``amo_old_unans``. A second advance onto
their epoch would put them two passes behind E, which one old bit cannot
rank, so the acquire waits until each load group and far atomic is
answered, each store has replayed and each entry has sent its WRITE.
A store ranked one pass too young would hold its WRITE behind a younger
old load that waits for that WRITE under rule 2. The four vectors are
registered before the test for timing. This is safe because an
old entry only appears through an op that one of them already counted,
and the entries marked by an advance hold E, never E + 1. The wait needs
an entry held through fifteen advances, which takes an L2 stall of
hundreds of cycles. Whenever E
differs from F and no sweep runs, a sweep starts with S = E and offers one
sweep op per set in set order, each carrying the E of its issue. When the
last set has been granted, F becomes S. While W is 0 there is no clean data
to sweep, and F takes E at once. ``swp_urgent`` is high while the sweep
runs, the floor test fails and an acquire waits on it (``d_acquire_wait``,
or the unit's own acquire-release response op). An acquire held only by an
old entry does not raise it.

A release or acquire-release is accepted whenever no other release is in
progress, and ``fence_busy`` is high from the next cycle until its
response op is granted.

======== =====================================================================
state    action
======== =====================================================================
WAIT     tile scope: wait for ``pipe_rel_idle``, no parked store and
         ``bk_wq_empty``. Wider scope: ``fence_drain`` is high from the
         acceptance cycle, and the unit waits until ``pipe_rel_idle``, no
         parked store, no unsent load group and no unanswered far atomic
         (``amo_unans_ep`` and ``amo_old_unans`` clear) held in the cycle
         before and ``wb_empty`` holds now. It then samples the write and
         atomic errors and pulses ``fence_err_clear``. Unless a FENCE or
         ``fence_acq_ok`` is
         needed, the response op is presented in that same cycle
FENCE    system scope only: send a FENCE release
ACK      system scope only: wait until every FENCE sent has been
         acknowledged, and take any FENCE error seen since the last system
         release
RESP     present the response op with the error flag until it is granted.
         An acquire-release of cluster scope or wider waits for
         ``fence_acq_ok``, and its grant advances E
======== =====================================================================

A wide release reads the pipeline, park, load and far atomic flags one cycle late so
that the response op does not depend on the arbiter that grants it. With
nothing but fills, load replays, sweeps and walks in D, T and B in the
cycle before, no op can park, miss, dirty a line, enqueue a frame or start
a write before the response op reaches D. If another op takes the slot in
that cycle it can only be one of those, and the release then goes on to
RESP. A stream of fills or load replays therefore does not delay the
release past its last WRITE_ACK.

A wide release waits for far atomics because L2 orders only requests to
one 64-byte block. A WRITE issued after the release could otherwise be
performed ahead of an earlier ATOMIC to another block. An ATOMIC error
(``err_atomic``) is held like a write error and sets the error flag of the
next wide release to sample it, even though the lane has already been
answered with its own error bit. ``fence_err_clear`` clears both. In the
inference build no far atomic exists and both vectors stay clear.

A system acquire (an ACQUIRE bundle, or the grant of a system
acquire-release response op) sets ``fence_read_hold`` at the next edge.
The hold drops when a FENCE acquire is accepted, and one FENCE covers every
system acquire granted before it is accepted. The FENCE channel sends one
request at a time, acquire before release, and at most 15 FENCEs are
outstanding.

With the parameter ``TRAINING`` = 0 the unit serves the inference build.
A wide release then waits for every older load group to be answered
(``mshr_unans_ep`` and ``mshr_unans_old`` clear) rather than sent, because
AXI orders no read against a write, and for ``wb_empty`` from ``spw_wt``.
No FENCE is ever sent, a system release ends like a device release, and
``fence_read_hold`` stays low.

A carve-out request (``carve_req``) with ``carve_ways`` equal to
``cfg_ways`` pulses ``carve_done`` without a walk. Otherwise ``carve_hold``
is raised and the unit waits for no release in progress, ``fe_idle``,
``pipe_idle`` and ``mshr_idle``, drains with ``fence_drain`` until
``wb_empty``, and offers one walk op per set. ``walk_ways`` names the ways
from the smaller to the larger of ``cfg_ways`` and ``carve_ways``, so the
ways brought in are invalidated as well as the ways given up.
``carve_done`` is high for one cycle after the last walk op is granted,
with ``carve_hold`` still high, and ``carve_hold`` drops in the next cycle.

A device release of n dirty lines with a 60-cycle write acknowledgment
runs as follows, counted from its acceptance at the access port in cycle 0.
The unit accepts it in cycle 1 and the first claim is granted in that
cycle. Claims follow every other cycle, so the last line is claimed in
cycle 2n - 1 and sends its WRITE from B in cycle 2n + 1. The adapter slices
and L2 bring its WRITE_ACK back 62 cycles later, the response op is granted
in that cycle, and the beat is on the access port 3 cycles after that, in
cycle 2n + 66. A line with both halves dirty sends its second WRITE one
cycle later, giving 2n + 67. Fills of misses in flight take the slots
between claims and do not delay them, so the release bound test measures
192 cycles at an occupancy of 63 with 0, 1, 8 or 32 misses in flight.

=================== === ====== ===============================================
port                dir width  meaning
=================== === ====== ===============================================
fence_e             out 3      epoch E
fence_f             out 3      floor F
epoch_adv           out 1      E advanced this cycle
fence_acq_ok        out 1      an acquire can advance E now
d_acquire           in  1      ACQUIRE bundle granted
d_acquire_scope     in  2
d_acquire_wait      in  1      an acquire waits on fence_acq_ok
fe_rel_*            in         release handoff from spw_fe
fence_rel_accept    out 1
fence_busy          out 1      release in progress, hold younger requests
fence_drain         out 1
fence_scope         out 2
fence_read_hold     out 1
fence_err_clear     out 1      write error flag taken by a wide release
fence_op_valid      out 1      fence response op presented
fence_op_id         out 6
fence_op_err        out 1
fence_op_acq        out 1      grant of this op advances E (acquire-release)
fence_op_grant      in  1
swp_valid           out 1      sweep op presented
swp_urgent          out 1
swp_set             out 8
swp_epoch           out 3
swp_grant           in  1
swp_running         out 1
walk_valid          out 1      carve-out invalidate op presented
walk_set            out 8
walk_ways           out 6
walk_grant          in  1
carve_req           in  1      CARVE written
carve_ways          in  3
cfg_ways            in  3      current cache ways W
carve_hold          out 1
carve_done          out 1      pulse, map switches to carve_ways
pipe_idle           in  1      carve-out only
pipe_rel_idle       in  1
bk_wq_empty         in  1
mshr_parked_store   in  1
mshr_unsent_ep      in  8      used with ``TRAINING`` = 1
mshr_unsent_old     in  1
mshr_unans_ep       in  8      used with ``TRAINING`` = 0
mshr_unans_old      in  1
mshr_old_unans      in  8      per epoch, an old load group is unanswered
mshr_old_store      in  8      per epoch, an old store is parked or its
                               replay is in T
wb_old_ep           in  8      per epoch, an old entry has an unsent half
amo_unans_ep        in  8      per epoch, a far atomic is unanswered
amo_old_unans       in  8      per epoch, an old far atomic is unanswered
err_atomic          in  1      an ATOMIC was answered with an error
mshr_idle           in  1
fe_idle             in  1
wb_empty            in  1
wb_write_err        in  1      a WRITE failed since the last wide release
fl_valid            out 1      FENCE request
fl_ready            in  1
fl_kind             out 2
fl_scope            out 2
l2f_ack             in  1      FENCE_ACK
l2f_err             in  1
err_fence           out 1
=================== === ====== ===============================================

L2 request arbitration and adapter
----------------------------------

``spw_l2_mux`` sits in the core and offers at most one request per cycle
on the core channel (``creq_*``). FENCE goes first, then WRITE, READ and
ATOMIC. A source sees its ready only in the cycle its request is taken.
The mux builds the L2 fields from each source as follows.

======== ===================== ====================== ================= ==========
request  id                    address                data              scope
======== ===================== ====================== ================= ==========
READ     class 0, MSHR index   ``{rd_line, 7'd0}``    0                 device
WRITE    class 1, low bits 0   ``{wr_block, 6'd0}``   ``wr_data``       ``wr_scope``
ATOMIC   class 2, slot         ``at_addr``            compare, operand  ``at_scope``
FENCE    class 3, low bits 0   0                      0                 ``fl_scope``
======== ===================== ====================== ================= ==========

The mask is ``wr_mask`` for a WRITE and 0 otherwise, and ``amo_op`` and
``fence_kind`` are ``at_op`` and ``fl_kind``.

Responses on ``crsp_*`` are routed by type. READ_DATA goes to ``spw_mshr``
with the MSHR index from the id and is the only path that can hold the
channel (``l2r_ready``). WRITE_ACK, FENCE_ACK and ATOMIC_DATA are single
pulses that must be taken.

The mux also records every request it has sent and not yet seen answered:
one bit per MSHR, one bit per atomic slot, a count of WRITEs and a count of
FENCEs, and which MSHR has had the first of its two READ_DATA beats. This
record is in the core reset domain, so it survives ``l2_rst_n`` and is
used to answer the core when the adapter is reset (see Resets). Each count
is ``OUTSTANDING_W`` bits wide (8 by default), and a WRITE or FENCE is held
while its count is at its maximum of 255.

The data width is the parameter ``DATA_W``, which defaults to
``SPW_L2_DATA_W`` (512), and ``wr_mask`` and ``creq_mask`` follow it at one
bit per byte. Addresses and ids keep their full size. The parameter is
reduced only to lay out the unit alone, and must stay at least 64 bits for
the compare and operand words of an ATOMIC. The table below gives the
widths at 512 bits.

``spw_l2_port`` is in the L2 reset domain. It passes requests from
``creq_*`` to ``l2_req_*`` and responses from ``l2_rsp_*`` to ``crsp_*``
through two-entry register slices, so both directions carry one transfer
per cycle with registered outputs and a two-cycle latency. It also counts
the requests accepted by L2 and not yet answered, per class, in its own
domain.

============== === ===== ===================================================
spw_l2_mux     dir width meaning
============== === ===== ===================================================
l2_open        in  1     adapter channel open, from the ``l2_rst_n``
                         synchronizer
fl_valid       in  1     FENCE request from ``spw_fence``
fl_ready       out 1
fl_kind        in  2     0 acquire, 1 release
fl_scope       in  2
wr_valid       in  1     WRITE request from ``spw_wb``
wr_ready       out 1
wr_block       in  34
wr_mask        in  64
wr_data        in  512
wr_scope       in  2
rd_valid       in  1     READ request from ``spw_mshr``
rd_ready       out 1
rd_line        in  33
rd_mshr        in  5
at_valid       in  1     ATOMIC request from ``spw_amo``
at_ready       out 1
at_slot        in  4
at_addr        in  40
at_op          in  4
at_operand     in  32
at_cmp         in  32
at_scope       in  2
creq_*         out       core request channel, fields as ``l2_req_*``
creq_ready     in  1
crsp_*         in        core response channel, fields as ``l2_rsp_*``
crsp_ready     out 1
l2r_valid      out 1     READ_DATA beat to ``spw_mshr``
l2r_ready      in  1
l2r_mshr       out 5
l2r_data       out 512
l2r_err        out 1
l2w_ack        out 1     WRITE_ACK to ``spw_wb``
l2w_err        out 1
l2f_ack        out 1     FENCE_ACK to ``spw_fence``
l2f_err        out 1
l2a_valid      out 1     ATOMIC_DATA to the atomic unit
l2a_slot       out 4
l2a_data       out 32
l2a_err        out 1
============== === ===== ===================================================

============== === ===== ===================================================
spw_l2_port    dir width meaning
============== === ===== ===================================================
l2_rst_n       in  1     domain reset from the ``l2_rst_n`` synchronizer
l2_rst_in_n    in  1     the ``l2_rst_n`` input itself
core_open      in  1     core channel open, from the ``rst_n`` synchronizer
l2_open        in  1     adapter channel open
creq_*         in        core request channel
creq_ready     out 1
crsp_*         out       core response channel
crsp_ready     in  1
l2_req_*       out       L2 request channel of the top
l2_rsp_*       in        L2 response channel of the top
============== === ===== ===================================================

AXI4 port (spw_axi_port)
------------------------

``spw_axi_port`` is the L2 adapter of ``spw_l1d_infer``. It has the core
channel and reset inputs of ``spw_l2_port`` and an AXI4 manager with
512-bit data, 40-bit addresses and 4-bit IDs. Every request uses ID 0.

======== ================================================= ===================
request  AXI transfer                                      answer
======== ================================================= ===================
READ     AR of the line, ARLEN 1, ARSIZE 6, INCR           two READ_DATA beats
WRITE    AW of the block, AWLEN 0, AWSIZE 6, INCR, then    one WRITE_ACK
         one W beat with WSTRB = mask and WLAST
ATOMIC   none                                              ATOMIC_DATA, error
FENCE    none                                              FENCE_ACK, error
======== ================================================= ===================

A READ goes through a two-entry address slice like that of
``spw_l2_port``. When its AR is accepted, its MSHR index (the low five bits
of the id) enters a 32-entry queue. Because one ID is used, R bursts come
back whole and in AR order, so each R beat is answered as READ_DATA with
the index at the head of the queue, and RLAST removes it. A WRITE enters a
4-entry write queue. The oldest entry without an accepted AW is presented
on AW. The W beat of an entry is presented only after its AW has been
accepted, so a W never precedes its AW and AW runs at most 4 beats ahead of
W. A count of writes whose AW is accepted and whose B is not stops AW at
``SPW_WT_LIST`` (40), the size of the ``spw_wt`` list, because the core
matches each B to its block by that list. The core holds a list slot for
every WRITE from capture to WRITE_ACK, so the count reaches 40 only when
the list is full, and the stop guards against a core that sends more. ATOMIC and FENCE are never sent by the inference core. One that arrives
is held in a register and answered with the error bit set and the
request's id.

``creq_ready`` is high while ``l2_open`` is high, no drain is running, the
address slice has a free entry, the write queue is not full and no refused
request waits. It does not depend on the request type. A request accepted
in cycle 0 is presented on AR or AW in cycle 1, and its W in cycle 2 at the
earliest. The port takes one request per cycle.

Responses pass through a two-entry slice like that of ``spw_l2_port``,
with registered ``crsp_*``. The slice takes one source per cycle, chosen
the cycle before, so ``m_axi_rready`` and ``m_axi_bready`` come from flops
and the ``l2_rst_n`` input only. Once the first beat of a burst is in, only
R is taken until RLAST, so the two READ_DATA beats of a line reach the core
with nothing between them. Between bursts a refused request goes first,
then R and B take turns while both wait. Bit 1 of RRESP and BRESP is the
error bit, so SLVERR and DECERR fail the request, and each R beat carries
its own. RID and BID are not checked.

A core reset (``core_open`` low) starts a drain, as in ``spw_l2_port``.
An AR or AW already presented stays valid until it is accepted, every W
owed to an accepted or presented AW is sent, and requests not yet
presented are dropped. Every R and B is accepted and discarded, the index
queue still advances, and the response slice and a refused request are
emptied. ``creq_ready`` stays low until one cycle after nothing is
presented or owed and every read and write has been answered. An
``l2_rst_n`` reset clears the adapter, and ``spw_l2_mux`` answers the core.
The AXI valids and readies are gated by the ``l2_rst_n`` input, so they are
low from the cycle the input falls.

The write counter is ``OUTSTANDING_W`` bits wide (8 by default), which
``spw_l2_mux`` keeps from overflowing.

=============== === ===== ==================================================
port            dir width meaning
=============== === ===== ==================================================
l2_rst_n        in  1     domain reset from the ``l2_rst_n`` synchronizer
l2_rst_in_n     in  1     the ``l2_rst_n`` input itself
core_open       in  1     core channel open, from the ``rst_n`` synchronizer
l2_open         in  1     adapter channel open
creq_*          in        core request channel
creq_ready      out 1
crsp_*          out       core response channel
crsp_ready      in  1
m_axi_*                   AXI4 manager of the top
=============== === ===== ==================================================

Resets
------

Each reset input passes through its own ``spw_rst_sync``, which gives a
domain reset (``rst_out_n``) and a channel enable (``chan_open``). When the
input falls, the enable falls at the second clock edge after it, through
two synchronizing flops, and the domain reset falls at the third edge. The
channels are therefore closed at a clock edge before any flop of the
domain is cleared, and neither side samples a partly cleared transfer. The
domain reset rises together with the input, which must be deasserted
synchronously to ``clk``, and the enable rises two edges later. Once the
domain reset has fallen, it holds the first two synchronizer stages clear,
so it cannot rise again while the input is low, even from a random
power-up state. The minimum reset pulse of 4 cycles covers the three-edge
delay.

A transfer on ``creq_*`` or ``crsp_*`` takes place only while both enables
are high. ``spw_l2_port`` gates ``creq_ready`` and ``crsp_valid`` with them,
and ``spw_l2_mux`` drops ``creq_valid`` while ``l2_open`` is low. Because
the adapter domain reset lags the input by three edges, ``l2_req_valid``
and ``l2_rsp_ready`` are also gated directly by the ``l2_rst_n`` input.
The adapter counts and flags ignore that gate, which is harmless because
the whole adapter is cleared two edges later.

``rst_n`` alone
~~~~~~~~~~~~~~~

While ``core_open`` is low, and afterwards until no request is
outstanding on the L2 side, the adapter drains. A request already presented
on ``l2_req_*`` stays valid with the same fields until L2 accepts it, and a
request still in the second slice entry is dropped, because L2 has not seen
it. Every response from L2 is accepted and discarded, and both response
slice entries are emptied. ``creq_ready`` stays low, so the new core's
first requests wait. The drain ends one cycle after the presented request
has been accepted and every class count has returned to zero. A READ counts
as answered at its second READ_DATA beat.

``l2_rst_n`` alone
~~~~~~~~~~~~~~~~~~

The adapter loses its slices and counts. In the cycle after ``l2_open``
falls, the mux enters its flush state and answers from its own record every
request the core has handed to the adapter and not yet seen answered, with
the error bit set and zero data:

========== =============================================================
request    answer
========== =============================================================
READ       two ``l2r`` beats per MSHR, back to back. A READ whose first
           beat has already been delivered gets only its second beat, and
           that one goes first, so ``spw_mshr`` must treat an error on
           either beat as a failed read.
WRITE      one ``l2w_ack`` per outstanding WRITE, one per cycle
FENCE      one ``l2f_ack`` per outstanding FENCE, one per cycle
ATOMIC     one ``l2a_valid`` per outstanding slot, one per cycle
========== =============================================================

The four kinds are answered in parallel, and only READ beats can be held
back by ``l2r_ready``. While flushing, the mux sends no request and takes no
response. It leaves the flush state in the cycle after ``l2_open`` has
risen and its record is empty. A request offered in the first cycle after
``l2_rst_n`` rises is then taken at the fourth clock edge after the rise.

When both resets are asserted, both domains are cleared and nothing is
answered.

APB registers (spw_regs)
------------------------

``spw_regs`` is an APB3 slave with no wait states (``apb_pready`` is tied
high) on ``rst_n``. ``spw_l1d_shell`` gates ``apb_psel`` and ``apb_pready``
with the ``rst_n`` input, so a transfer waits out a tile reset and
completes on the reset registers. Read data is driven in the access phase
only and is 0 otherwise. Register fields are listed in the interface
specification. The unit adds the following rules.

* PSLVERR is returned for an address with any of bits [11:5] set, and for
  a CARVE write while a carve-out is busy or with a write value above 6.
  The whole 32-bit write value is compared, so bits [31:3] must be zero.
  Such a write changes nothing.
* A CARVE write of a new value stores it in CARVE, pulses ``carve_req``
  in the next cycle with ``carve_ways`` holding the value, and sets the
  busy flag. ``carve_done`` clears busy, copies CARVE into ``cfg_ways``
  and sets CARVE_DONE. A CARVE write equal to ``cfg_ways`` sets CARVE_DONE
  at once and sends no ``carve_req``.
* A write of 1 to STATUS bit 1 clears CARVE_DONE. A ``carve_done`` in the
  same cycle wins.
* ERR_STATUS bit i is set by its error input and cleared by writing 1 to
  it. An error in the same cycle as the clear of its bit leaves the bit
  set.
* ERR_ADDR is loaded when an error arrives while ERR_STATUS is zero. When
  several arrive in that cycle, the address is taken in the order
  ``fe_err_addr``, ``err_read_addr``, ``err_write_addr``,
  ``err_atomic_addr``. A FENCE error alone records address 0.
* ``irq`` is a combinational OR of the enabled ERR_STATUS bits and the
  enabled CARVE_DONE bit.

=============== === ===== ==================================================
port            dir width meaning
=============== === ===== ==================================================
apb_*, irq                APB slave and interrupt of the top
cfg_ways        out 3     current cache ways W
cfg_spad_base   out 22    SPAD_BASE[21:0]
carve_req       out 1     pulse, carve-out to ``carve_ways`` requested
carve_ways      out 3     value last written to CARVE
carve_done      in  1     pulse, carve-out finished
fe_err_valid    in  1     front-end lane errors, ERR_STATUS bits 3:0
fe_err_bits     in  4
fe_err_addr     in  40
err_read        in  1     ERR_STATUS bit 4
err_read_addr   in  40
err_write       in  1     ERR_STATUS bit 5
err_write_addr  in  40
err_atomic      in  1     ERR_STATUS bit 6
err_atomic_addr in  40
err_fence       in  1     ERR_STATUS bit 7
fence_e         in  3     STATUS fields
fence_f         in  3
swp_running     in  1
wb_count        in  7
=============== === ===== ==================================================

The parameter ``TRAINING`` sets ID bit 0.

Atomic unit (spw_amo)
---------------------

``spw_amo`` executes the atomic request that ``spw_fe`` holds in D. The
front end keeps the request, its addresses, operands and compare values in
D until ``amo_done``, so the unit keeps no copy of them and younger requests
wait in the skid. The unit presents one op at a time to the tag slot from a
register (``amo_op_*``). The ops are answered in this order of preference:
return ops for far results, the error beat of the request, local
read-modify-write ops, then flush ops. Within each kind, lanes go in lane
order. Atomic ops take the tag slot after fence response ops, in the early
or late class like every other source.

Local atomics
~~~~~~~~~~~~~

Scratchpad lanes, and cacheable lanes of a tile-scope request, are
executed locally, one lane per AMO op. An op granted at D in cycle c runs
as follows.

======= ======= ===============================================================
stage   cycle   work
======= ======= ===============================================================
D       c       reserve the write-queue entry of the word's bank, and for a
                cache word an MSHR, a FIFO slot and a write-back buffer entry
T       c+1     tag check of a cache word, dirty bits of the word set, frame
                enqueued in the FIFO when its mask was zero, bank read issued
B       c+2     old word read with forwarding, lane answered with it at R
A1      c+3     ALU stage 1 from flops (``a1_*``)
A2      c+4     ALU stage 2
push    c+5     ``a2_new`` pushed into the write queue (``a_bk_*``)
======= ======= ===============================================================

The push consumes the entry reserved at D and enters the queue ahead of a
push from T at the same edge, so the op then in T forwards it. The arbiter
withholds the word's bank from every op that reads or pushes it in cycles
c+1 to c+3, so the next read of that bank is in B in c+6 at the earliest.
This holds whole banks, not words, because the row of a cache word is
known only at T. Lanes to one word therefore follow each other every 4
cycles, and lanes to different banks every cycle.

A cache word is performed only when its frame is present, not pending, the
word is valid for the epoch E and the set has no set-parked group.
Otherwise the op does what a load miss would, but allocates its MSHR with
no parked group, so the fill answers nobody, and T reports a nack
(``t_amo_ok`` low). On a nack the unit puts the lane back, drops the op it
presents and waits 12 cycles before it offers another AMO or flush op. An
op already granted behind the nacked one is for another bank, so lane
order on every word is kept. The MSHR's READ obeys ordering rule 3 as
every READ does. Scratchpad ops are never refused.

Far atomics
~~~~~~~~~~~

Cacheable lanes of a request of cluster scope or wider are far lanes. For
each line they name, the unit first sends a FLUSH op, and all lanes of that
line leave the flush set when it is granted. At T a flush on a pending
frame, or on a set with set-parked groups, is refused and retried. A frame
that holds the line is invalidated, and if it has dirty bytes, they are
captured with kind ``SPW_CAP_FLUSH``, which removes the FIFO entry. No
flush is presented while a store is parked, because a set-parked store
could otherwise dirty the line again behind the flush.

When every flush has passed T, the lanes are sent in lane order, one per
cycle at most, each to a free slot of 16. ``at_slot`` is the low four bits
of the ATOMIC id, the operand is in ``data[31:0]``, the compare value in
``data[63:32]`` and the scope is that of the request. A lane is not loaded
into the request register while its block is in ``wb_pend_block`` (rule 2),
or while a load group or far atomic of an epoch other than E, or an old
one, is unanswered (rule 3), or while ``fence_read_hold`` is high, so that a
system acquire's FENCE goes to L2 ahead of any later ATOMIC as it does
ahead of a READ. The request leaves D when its last lane is
accepted by ``spw_l2_mux``, even with results outstanding. Each
ATOMIC_DATA fills its slot, and a return op (``SPW_PK_AMO_RET``) answers
the lane with the word, or with its error bit when ``l2a_err`` is set,
which also raises ``err_atomic`` with the lane address. The slot is freed
when the return op is granted.

Rule 3 counts a far atomic as a load group of the epoch E in which its lane
was loaded, from that load until its ATOMIC_DATA arrives. L2 orders only
requests to one 64-byte block, so without this a READ or ATOMIC issued
after an acquire could be performed ahead of an older ATOMIC to another
block and return a value older than the one that ATOMIC saw. Each slot
keeps its epoch and an old mark in flops. When ``epoch_adv`` is high, every
slot whose epoch equals ``fence_e`` is marked old at the next edge, as in
the MSHR file. The slot is already reported old in that cycle, to avoid a
lane or READ of the new E passing it before the mark is set. The unit reports
the unanswered slots per epoch in ``amo_unans_ep`` and, once old, in
``amo_old_unans``. ``spw_mshr`` holds READs on both vectors, and the fence
unit does not step E onto an epoch in ``amo_old_unans``. The old mark is
needed because an ATOMIC can stay unanswered through any number of
acquires while L2 stalls. WRITEs need no such hold, because rule 3 orders a WRITE only
behind the sending of older loads, and every ATOMIC issued before an
acquire has been accepted by ``spw_l2_mux`` before the acquire enters D.

Completion
~~~~~~~~~~

``amo_done`` is high when the error beat has been granted, every local lane
has been pushed, every flush has succeeded, and every far lane has been
accepted. The error beat is a return op with the lanes in error and no
data, granted before any lane op of the request.

Tag pipeline ops
~~~~~~~~~~~~~~~~

======== ======================================= ======================== ===============
op       T                                       credits taken at D       banks held at D
======== ======================================= ======================== ===============
AMO      cache: as above. Scratchpad: read the   write queue of the       set half (cache)
         word's row                              word's bank, and for a   or word bank
                                                 cache word MSHR, FIFO
                                                 slot, write-back buffer
FLUSH    as above                                write-back buffer        set half
AMO_RET  answer ``amo_op_lanes`` with            none                     none
         ``amo_op_data`` and ``amo_op_err``
         with errors
======== ======================================= ======================== ===============

The write-queue entry of an AMO op is returned at T on a nack and
otherwise consumed by the push. The inference build refuses cacheable
atomics in the front end, so only scratchpad AMO ops and return ops occur
there.

Ports
~~~~~

The unit also takes ``clk``, ``rst_n`` and the ``TRAINING`` parameter.
``fe_amo_*`` and ``amo_done`` are added to ``spw_fe``, ``amo_op_*`` and
``t_amo_*`` to ``spw_tag_pipe``, and ``a_bk_*`` to ``spw_bank_array``.

=================== === ====== ===============================================
port                dir width  meaning
=================== === ====== ===============================================
fe_d_new            in  1      a request entered D this cycle
fe_amo_valid        in  1      an atomic request is in D
fe_id               in  6
fe_amo_op           in  4      ``SPW_AMO_*`` code
fe_amo_scope        in  2
fe_amo_c_lanes      in  32     cacheable lanes
fe_amo_s_lanes      in  32     scratchpad lanes
fe_e_lanes          in  32     lanes in error
fe_amo_addr         in  1216   38-bit word address per lane
fe_amo_wdata        in  1024   operand per lane
fe_amo_cmp          in  1024   compare value per lane
amo_done            out 1      the request may leave D
amo_op_valid        out 1      op presented
amo_op_kind         out 4      AMO, FLUSH or AMO_RET
amo_op_cache        out 1      AMO on a cache word, or FLUSH
amo_op_id           out 6
amo_op_line         out 33     line of a cache AMO or FLUSH
amo_op_sel          out 6      {bank, word} of an AMO
amo_op_row          out 10     scratchpad row of an AMO
amo_op_lanes        out 32     lane of an AMO, or lanes answered with data
amo_op_err          out 32     lanes answered with errors (AMO_RET)
amo_op_data         out 32     data of an AMO_RET
amo_op_grant        in  1
t_amo_valid         in  1      an AMO or FLUSH op is in T
t_amo_ok            in  1      it was performed
t_amo_row           in  10     cache row of the word
b_bk_rdata          in  2048   bank read data in B
a1_*, a2_*                     ``spw_amo_alu`` ports
a_bk_wr             out 16     push the result into this bank's queue
a_bk_row            out 10
a_bk_wdata          out 128    result in every word
a_bk_wbe            out 16     byte enables of the word
fence_e             in  3
epoch_adv           in  1      old marks of the far slots
mshr_unans_ep       in  8      rule 3
mshr_unans_old      in  1
amo_unans_ep        out 8      per epoch, a far atomic is unanswered
amo_old_unans       out 8      per epoch, an old far atomic is unanswered
fence_read_hold     in  1      no lane is loaded while high
mshr_parked_store   in  1      no flush while a store is parked
wb_pend_valid       in  8      rule 2
wb_pend_block       in  272
at_*                           ATOMIC request to ``spw_l2_mux``
l2a_*                          ATOMIC_DATA from ``spw_l2_mux``
err_atomic          out 1      an ATOMIC failed (ERR_STATUS bit 6)
err_atomic_addr     out 40
=================== === ====== ===============================================

Atomic ALU (spw_amo_alu)
------------------------

``spw_amo_alu`` computes the value written back by every local atomic. It
is a two-stage pipeline with no stall and no state between ops, and takes
one op per cycle. An op presented on the ``a1_`` inputs in cycle c leaves
on the ``a2_`` outputs, from flops, in cycle c+2. ``a2_old`` is ``a1_old``
delayed and is the value returned to the lane. The unit does not forward
between ops, so the atomic unit must not present an op whose old value
depends on a result still in the pipeline. Stage 1 holds an exponent
subtract, an alignment shift and a 28-bit add in series, and ``a1_*`` must
therefore be driven straight from flops.

============ === ===== ======================================================
port         dir width meaning
============ === ===== ======================================================
clk          in  1
rst_n        in  1     clears the two valid flops only
a1_valid     in  1     op presented
a1_op        in  4     ``SPW_AMO_*`` code
a1_old       in  32    word read at B, after forwarding
a1_operand   in  32    lane operand
a1_cmp       in  32    compare value, used by CAS only
a2_valid     out 1     result valid, ``a1_valid`` two cycles later
a2_new       out 32    value to write back
a2_old       out 32    ``a1_old`` two cycles later
============ === ===== ======================================================

The results of the integer ops follow the Atomics table of the interface
specification. Codes 11 to 15 are rejected by the atomic unit before the
ALU and give ``a2_new`` equal to ``a2_old``.

======= ======= ===============================================================
stage   cycle   work
======= ======= ===============================================================
1       c       every integer op and the CAS compare, fp32 unpack and input
                flush, exponent compare and swap, alignment shift with guard,
                round and sticky bits, 28-bit significand add or subtract
2       c+1     leading-zero count, normalising shift, round to nearest even,
                result flush, infinities and NaN, result select
======= ======= ===============================================================

Operands are swapped by exponent alone to keep a full magnitude compare off
the path to the shifter. When the exponents are equal, a
subtraction can go negative, and the reverse difference is formed in
parallel and selected by a significand compare. The sticky bit comes from
a mask decoded from the shift amount rather than from the shifter output.
After synthesis with the ASAP7 slow-corner libraries and before placement,
the longest path of either stage is about 1.1 ns, and the unit has about
2,900 cells.

FADD follows IEEE 754 single precision with round to nearest even, with
these rules:

* An input whose exponent field is zero is taken as a zero of its own sign.
  This flushes subnormal inputs.
* An exact zero sum is +0 when the operands have opposite signs and
  otherwise takes their common sign (-0 + -0 is -0).
* A non-zero result below 2^-126 is flushed to a zero of the sign of the
  exact sum. Because both inputs are multiples of 2^-149, such a sum is
  exact, and it does not matter whether tininess is detected before or
  after rounding.
* A result that rounds beyond the largest finite value becomes an infinity
  of its sign. An infinity plus a finite value or an infinity of the same
  sign gives that infinity.
* A NaN input, and the sum of two infinities of opposite sign, give
  0x7FC00000. No NaN sign or payload is propagated.

The unit testbench (``dv/unit/amo_alu``) checks every result against plain
SystemVerilog expressions for the integer ops and against the host C
library, called through DPI-C, for FADD. It runs the directed edge cases and
250,000 random ops with exponents biased to be near each other, far apart
and at the extremes, back to back and with random gaps, and then a reset in
mid-traffic followed by an op in the first cycle after it.
