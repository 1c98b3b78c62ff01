Speedwell-L1D microarchitecture
===============================

The block is one in-order pipeline of four stages (D, T, B, R) that every
op touching tags or banks passes through, surrounded by the units that
feed it ops and consume its results. ``spw_core`` holds every unit but the
L2 adapter and has a ``TRAINING`` parameter. The training top
``spw_l1d_train`` joins the core to ``spw_l2_port`` through the reset
isolation described under Resets. Sizes and encodings are localparams in
``rtl/include/spw_params.vh`` and ``rtl/include/spw_ops.vh``.

Units
-----

========================== ===================================================
module                     job
========================== ===================================================
spw_fe                     accepts requests, decodes regions, forms groups,
                           presents one issue bundle per cycle in D
spw_tag_pipe, spw_plru     tag-slot arbiter and credits (D), tag compare and
                           decisions (T), bank commands, fill merge (B)
spw_bank_array, spw_bank   16 banks, 4-entry write queue each, forwarding
spw_xbar                   lane return alignment, registered response (R)
spw_mshr                   32 MSHRs, park pool, payload slots, fill staging,
                           replays, READ requests, epoch bookkeeping
spw_wb                     dirty-line FIFO, claims, write-back buffer, WRITEs,
                           write-acknowledgment count
spw_fence                  fences, epoch E, floor F, sweep, carve-out sequence
spw_regs                   APB registers, error capture, interrupt
spw_l2_mux                 L2 request arbitration and response routing
spw_l2_port                proprietary L2 adapter (L2 reset domain)
spw_rst_sync               reset synchronizer and channel isolation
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
2. ops that were ready before the request now in D was accepted (early ops);
3. the front-end bundle of the request in D;
4. ops that became ready after it was accepted (late ops);
5. background sweep and carve-out walk ops.

Early and late are tracked per source. When ``spw_fe`` accepts a request
into D (``fe_d_new``), each source whose op is valid in that cycle is
marked early until its op is granted. Within one class the order is fill
and replay ops, claims, fence response ops, then atomic ops.

Credits
~~~~~~~

Every resource an op may consume is reserved by the arbiter at D and
returned at T when unused. An op without its credits is not granted.
Each owner keeps ``free - used - reserved`` and exports an ``avail`` flag
(at least one unreserved). Take pulses come from D, give pulses from T, and
the consuming action (allocation, park, enqueue, capture, push) turns a
reservation into a use.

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

A bank whose write queue is full raises ``bk_hold``. The arbiter grants no
op that may read that bank, so the queue drains. A cache op is taken to
read all 8 banks of its set parity.

Front end (spw_fe)
------------------

``spw_fe`` holds one request in D and a one-entry skid. ``req_ready`` is
the skid being empty. Region decode, per-lane errors and the scratchpad
row and bank of each lane are computed as the request enters D. Each cycle
the request presents one issue bundle: the next cache group (the pending
cacheable lanes that share the lowest pending lane's line), the scratchpad
groups on banks the cache group does not use (per bank, the pending lanes
that share the row of that bank's lowest pending lane), and, in its first
issue only, every lane in error. The bundle issues as a whole when the
arbiter grants it (``fe_grant``). The next request enters D in the cycle
after its predecessor's last bundle is granted.

A store request is accepted only while ``wb_admit_ok`` is high (at least
32 FIFO slots free and unreserved), and ``fe_store_wait`` is high while a
store waits on it. A release is handed to ``spw_fence`` and holds younger
requests until ``fence_busy`` falls. An acquire issues as one bundle of
kind ACQUIRE with no lanes, which the arbiter grants only when
``fence_acq_ok`` is high, and its grant advances E. Atomic requests are
answered with every lane in error (BAD_ATOMIC) until the atomic unit is
built.

====================== === ====== ===============================================
port                   dir width  meaning
====================== === ====== ===============================================
req_*, (access port)   in         request channel of the top
req_ready              out 1      skid empty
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
fe_last                out 1      this bundle is the request's last
fe_grant               in  1      bundle granted this cycle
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

Tag pipeline (spw_tag_pipe, spw_plru)
-------------------------------------

A frame (set, way) holds valid, tag, a 3-bit epoch, clean-valid, pending
and a 128-bit dirty mask. The tag-state RAM is 256 words of six frames and
6 PLRU bits, and each way has its own 256 x 128 dirty-mask RAM. For an op
of epoch x, byte b of a matching frame is valid when dirty[b] is set, or
when clean-valid is set and the frame epoch is x. A lane hits when its
four bytes are valid. The victim is an invalid carved-out way if any, else
the bit-PLRU choice among carved-out ways that are not pending.

======== ===================================================================
op       T
======== ===================================================================
load     all lanes hit: answer at R. Pending frame: park on its MSHR. Present
         frame, not pending: clear clean-valid, set pending, allocate an
         MSHR with the op epoch, park as primary. No frame: choose a victim,
         capture it if dirty, write the new tag, then as before. Set with
         every carved-out way pending, or with set-parked groups: park on
         the set.
store    pending frame: park on its MSHR. Otherwise hit, or allocate without
         fetch (victim as for a load), set dirty bits, push bank writes,
         enqueue the frame when its mask goes from zero to non-zero. Set
         full of pending ways: park on the set.
fill     merge under the dirty mask, set clean-valid and the frame epoch to
         the MSHR epoch, answer the primary from the merged line
replay   as the original op with its original epoch
claim    pending frame: nack, retry. Frame no longer holds the line: nack,
         drop. Otherwise capture the dirty mask, clear it, read the line at B
flush    as claim, and invalidate the frame
sweep    clear clean-valid of every carved-out frame of the set that is not
         pending and whose epoch differs from the sweep op epoch
inval    clear valid and the dirty mask of the named ways of the set
======== ===================================================================

A frame leaves pending at T of its last fill or replay (``mshr_more`` low
for its MSHR). It then keeps clean-valid only if its epoch equals E and
its MSHR is not marked old. A fill with an error answers its lanes with
errors and leaves clean-valid clear.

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
bk_hold             in  16     write queue full, withhold reads
b_xb_valid          out 1      response beat in R next cycle
b_xb_id             out 6
b_xb_lanes          out 32     lanes answered
b_xb_err            out 32     lanes in error
b_xb_sel            out 192    per-lane {bank, word}
b_xb_word           out 2048   per-bank words to answer from (fill merged)
b_xb_fence          out 1      fence completion beat
b_xb_fence_err      out 1
pipe_idle           out 1      no op in D, T or B
=================== === ====== ===============================================

Bank array and crossbar
-----------------------

Each bank is one ``spw_sram_1rw_be`` of 1024 x 128 with byte enables and a
4-entry write queue. A push enters the queue at the T/B edge. A read in B
merges, newest last, every queue entry of its row that was pushed before
this op. The queue drains its oldest entry into the macro in any cycle the
bank is not read. ``bk_wq_empty`` is high when every queue is empty.
``spw_xbar`` selects each lane's word from ``b_xb_word`` and registers the
beat onto ``rsp_*``.

MSHR file (spw_mshr)
--------------------

An MSHR holds a line address, its frame (set, way), the epoch of its
request, an old mark and a park list. Park lists link entries of the
64-entry park pool. A load group keeps its lane info (``SPW_INFO_W``
bits) in the pool. A store group also takes one of 4 payload slots for its
128-byte line image and mask. Groups parked on a set wait on a per-set
list that replays, in park order, after a frame of that set leaves
pending.

Replays go in park order. When the next parked group is a load whose epoch
differs from the MSHR epoch, the MSHR sends a new READ with that epoch
and the group becomes primary. A parked store always replays in its turn.
A fill arrives as two READ_DATA beats into a 2-line staging buffer, and
the fill op copies the line out when it is granted. ``l2r_ready`` is low
while staging is full.

When E advances to a value that an MSHR or parked group holds
(``epoch_adv``), that MSHR or group is marked old. Old never matches any
epoch.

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
mshr_set_parked     out 1      t_set has set-parked groups
mshr_alloc_idx      out 5      index the next allocation takes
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
t_done_valid        in  1      a fill or replay of t_done_mshr passed T
t_done_mshr         in  5
t_done_fill         in  1      it was the fill
mshr_more           out 32     MSHR has a parked group beyond its head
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
wb_pend_valid       in  8      blocks with a WRITE between T and acceptance
wb_pend_block       in  272    their 34-bit block addresses
fence_e             in  3      current epoch E
epoch_adv           in  1      E advanced to fence_e this cycle
fence_read_hold     in  1      a FENCE acquire is waiting to be sent
mshr_unsent_ep      out 8      per epoch, a load group has not sent its READ
mshr_unsent_old     out 1      an old load group has not sent its READ
mshr_unans_ep       out 8      per epoch, a load group is unanswered
mshr_unans_old      out 1
mshr_parked_store   out 1      a store is parked
mshr_idle           out 1      no MSHR, parked group or staged fill
err_read            out 1      a READ failed this cycle
err_read_addr       out 40
=================== === ====== ===============================================

Ordering rules 2 and 3 for READs are applied here: a READ is not sent
while one of its two blocks is in ``wb_pend_block``, nor while a load
group of an older epoch is unanswered, nor while ``fence_read_hold`` is
high. An epoch v is older than c when ``(E - v) mod 8 > (E - c) mod 8``,
and an old group is older than every other.

Write-back engine (spw_wb)
--------------------------

The FIFO holds (set, way, tag) of every frame with a non-zero dirty mask,
exactly once. A store that makes a mask non-zero enqueues the frame. A
claim removes its entry when it succeeds at T. An eviction or flush removes
the entry that matches its (set, way). The engine claims the oldest entry
when the FIFO is full or ``fe_store_wait`` is high, and retries it while
its frame is pending. During a drain (``fence_drain``) it claims every
entry, at most one line per two cycles, and moves an entry whose frame is
pending to the tail. The write-back buffer holds 4 lines. Each 64-byte half
with a non-zero mask becomes one WRITE of exactly its dirty bytes. Each
buffer entry records E at its capture, and its WRITEs are held while a
load group of an older epoch has not sent its READ. A counter tracks WRITEs
not yet acknowledged.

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
wb_op_slot          out 6      FIFO entry, echoed at T
wb_op_grant         in  1
t_wb_enq_valid      in  1      enqueue a frame
t_wb_enq_set        in  8
t_wb_enq_way        in  3
t_wb_enq_tag        in  25
t_wb_cap_valid      in  1      a line is captured, data follows in B
t_wb_cap_kind       in  2      SPW_CAP_CLAIM, EVICT, FLUSH
t_wb_cap_slot       in  6      claim's FIFO entry
t_wb_cap_set        in  8
t_wb_cap_way        in  3
t_wb_cap_tag        in  25
t_wb_cap_mask       in  128
t_wb_nack_valid     in  1      claim did nothing at T
t_wb_nack_pending   in  1      1 frame pending (retry), 0 line gone (drop)
t_wb_nack_slot      in  6
b_wb_cap_data       in  1024   captured line, in B
fence_e             in  3
mshr_unsent_ep      in  8
mshr_unsent_old     in  1
fence_drain         in  1      claim every entry
fence_scope         in  2      scope carried by drained WRITEs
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
wb_empty            out 1      FIFO and buffer empty, no WRITE unacknowledged
wb_count            out 7      FIFO occupancy
err_write           out 1      a WRITE failed this cycle
err_write_addr      out 40
=================== === ====== ===============================================

Fence unit (spw_fence)
----------------------

The fence unit keeps the epoch E, the floor F and the sweep. E advances by
one when an ACQUIRE bundle of cluster scope or wider is granted, or when
the response op of an acquire-release is granted. ``fence_acq_ok`` is high
when E + 1 differs from F + 8 (mod 8). Whenever E differs from F and no
sweep runs, a sweep starts with S = E and offers one sweep op per set,
each carrying E at its issue. When the last set has issued, F becomes S.
While an ACQUIRE waits on ``fence_acq_ok`` the sweep is urgent.

A release (or the release half of an acquire-release) at tile scope waits
until ``pipe_idle``, no parked store and ``bk_wq_empty``. At wider scope it
raises ``fence_drain`` at once and waits until ``pipe_idle``, no parked
store, no unsent load group and ``wb_empty``. At system scope it then
sends a FENCE release and waits for its FENCE_ACK. It completes by
presenting a response op. A system acquire sends a FENCE acquire and holds
READs (``fence_read_hold``) until it is sent.

The carve-out runs the same drain with ``carve_hold`` raised and
``mshr_idle`` and ``fe_idle`` required, then offers one walk op per set
naming the ways that change owner, then reports ``carve_done``.

=================== === ====== ===============================================
port                dir width  meaning
=================== === ====== ===============================================
fence_e             out 3      epoch E
fence_f             out 3      floor F
epoch_adv           out 1      E advanced this cycle
fence_acq_ok        out 1      an acquire can advance E now
d_acquire           in  1      ACQUIRE bundle granted
d_acquire_scope     in  2
fe_rel_*            in         release handoff from spw_fe
fence_rel_accept    out 1
fence_busy          out 1      release in progress, hold younger requests
fence_drain         out 1
fence_scope         out 2
fence_read_hold     out 1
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
carve_req           in  1      CARVE written with a new value
carve_ways          in  3
carve_hold          out 1
carve_done          out 1      pulse, map switches to carve_ways
pipe_idle           in  1
bk_wq_empty         in  1
mshr_parked_store   in  1
mshr_unsent_ep      in  8
mshr_unsent_old     in  1
mshr_idle           in  1
fe_idle             in  1
wb_empty            in  1
wb_write_err        in  1      a WRITE failed since the last release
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

``spw_l2_mux`` offers one request per cycle to the adapter in the order
FENCE, WRITE, READ, ATOMIC, and routes each response by type: READ_DATA to
``spw_mshr``, WRITE_ACK to ``spw_wb``, FENCE_ACK to ``spw_fence`` and
ATOMIC_DATA to the atomic unit. Only the READ_DATA path can hold the
response channel. ``spw_l2_port`` registers both directions and carries
the isolation and reset behaviour below.

Resets
------

``spw_rst_sync`` turns each reset input into a domain reset and a channel
enable. A falling reset input closes the core-to-adapter channels of its
side at a clock edge, after two synchronizing flops, and the domain's flops
are cleared one edge later, so the other domain never samples a partly
cleared transfer. The domain reset rises together with the reset input,
which the integrator deasserts synchronously to ``clk``. The channels open
again once the synchronizer has seen the reset high.
