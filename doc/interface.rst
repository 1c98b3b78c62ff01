Speedwell-L1D interface
=======================

Speedwell-L1D is the local memory of one compute tile. It holds 256 KiB in
16 banks and splits them at run time between a scratchpad and a write-back
data cache of 0 to 6 ways. This page specifies what is seen at the ports
and registers of both shipped tops. Everything a testbench or a reference
model needs is here. The internal design is described in the
microarchitecture specification.

Two tops ship. ``spw_l1d_train`` has the write-back cache, far atomics and
the proprietary L2 port. ``spw_l1d_infer`` has a read-only cache with
write-through stores and an AXI4 manager port. Both run on one clock
``clk`` at 400 MHz.

Ports
-----

Clock and reset
~~~~~~~~~~~~~~~

========== === ===== ===========================================================
port       dir width description
========== === ===== ===========================================================
clk        in  1     single clock for every port
rst_n      in  1     tile-side reset, active low
l2_rst_n   in  1     reset of the L2 port adapter (L2 reset domain), active low
========== === ===== ===========================================================

Both resets may be asserted at any time. They must be deasserted
synchronously to ``clk`` and held low for at least 4 cycles.

Access port
~~~~~~~~~~~

Lane ``i`` of a lane-wide field occupies bits ``[W*i+W-1:W*i]``.

================ === ===== =====================================================
port             dir width description
================ === ===== =====================================================
req_valid        in  1     request valid
req_ready        out 1     request accepted when both are high on a clock edge
req_id           in  6     request id
req_op           in  2     0 load, 1 store, 2 atomic, 3 fence
req_amo_op       in  4     atomic operation (see below)
req_scope        in  2     0 tile, 1 cluster, 2 device, 3 system (atomics, fences)
req_fence_kind   in  2     0 acquire, 1 release, 2 acquire-release
req_lane_mask    in  32    active lanes (ignored for fences)
req_addr         in  1280  40-bit byte address per lane
req_wdata        in  1024  32-bit store data or atomic operand per lane
req_wstrb        in  128   4-bit byte strobe per lane (stores only)
req_cmp          in  1024  32-bit compare value per lane (CAS only)
rsp_valid        out 1     response beat valid, must be taken (no ready)
rsp_id           out 6     id of the request the beat answers
rsp_lane_mask    out 32    lanes answered by this beat
rsp_lane_err     out 32    answered lanes that failed (subset of rsp_lane_mask)
rsp_data         out 1024  32-bit data per lane
rsp_fence        out 1     the beat completes a fence (rsp_lane_mask is 0)
rsp_fence_err    out 1     the fence completed with an error
================ === ===== =====================================================

APB registers
~~~~~~~~~~~~~

============ === ===== ========================================================
port         dir width description
============ === ===== ========================================================
apb_psel     in  1     APB select
apb_penable  in  1     APB enable
apb_pwrite   in  1     write
apb_paddr    in  12    byte address, bits [1:0] ignored
apb_pwdata   in  32    write data
apb_prdata   out 32    read data
apb_pready   out 1     transfer done, asserted in the access phase
apb_pslverr  out 1     transfer error
irq          out 1     high while an enabled ERR_STATUS or CARVE_DONE bit is set
============ === ===== ========================================================

The APB slave runs on ``clk`` and is reset by ``rst_n``.

L2 port (training build)
~~~~~~~~~~~~~~~~~~~~~~~~

================== === ===== ==================================================
port               dir width description
================== === ===== ==================================================
l2_req_valid       out 1     request valid
l2_req_ready       in  1     request accepted when both are high
l2_req_type        out 2     0 READ, 1 WRITE, 2 ATOMIC, 3 FENCE
l2_req_id          out 7     request id, echoed by the response
l2_req_addr        out 40    byte address (see request types)
l2_req_scope       out 2     scope, encoded as on the access port
l2_req_mask        out 64    WRITE byte mask
l2_req_data        out 512   WRITE data, ATOMIC operand and compare value
l2_req_amo_op      out 4     ATOMIC operation
l2_req_fence_kind  out 2     FENCE kind, 0 acquire or 1 release
l2_rsp_valid       in  1     response valid
l2_rsp_ready       out 1     response accepted when both are high
l2_rsp_type        in  2     0 READ_DATA, 1 WRITE_ACK, 2 ATOMIC_DATA, 3 FENCE_ACK
l2_rsp_id          in  7     id of the request answered
l2_rsp_err         in  1     the request failed
l2_rsp_data        in  512   READ_DATA half line, ATOMIC_DATA word in [31:0]
================== === ===== ==================================================

AXI4 port (inference build)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The inference top replaces the L2 port with an AXI4 manager on ``clk``,
in the reset domain of ``l2_rst_n``. Only the signals below exist. Every
request uses ID 0.

=============== === ===== =====================================================
port            dir width description
=============== === ===== =====================================================
m_axi_awid      out 4     always 0
m_axi_awaddr    out 40    64-byte aligned block address
m_axi_awlen     out 8     always 0 (one beat)
m_axi_awsize    out 3     always 6 (64 bytes)
m_axi_awburst   out 2     always 1 (INCR)
m_axi_awvalid   out 1
m_axi_awready   in  1
m_axi_wdata     out 512
m_axi_wstrb     out 64    bytes written, exactly the bytes the tile stored
m_axi_wlast     out 1     always 1
m_axi_wvalid    out 1
m_axi_wready    in  1
m_axi_bid       in  4     ignored
m_axi_bresp     in  2     SLVERR or DECERR fails the write
m_axi_bvalid    in  1
m_axi_bready    out 1
m_axi_arid      out 4     always 0
m_axi_araddr    out 40    128-byte aligned line address
m_axi_arlen     out 8     always 1 (two beats)
m_axi_arsize    out 3     always 6 (64 bytes)
m_axi_arburst   out 2     always 1 (INCR), bytes 0-63 then 64-127
m_axi_arvalid   out 1
m_axi_arready   in  1
m_axi_rid       in  4     ignored
m_axi_rdata     in  512
m_axi_rresp     in  2     SLVERR or DECERR on either beat fails the read
m_axi_rlast     in  1     ends the burst
m_axi_rvalid    in  1
m_axi_rready    out 1
=============== === ===== =====================================================

A line read is one INCR burst of two 64-byte beats, and a write is one
beat whose WSTRB names the bytes written. A W beat is presented only after
its AW has been accepted, so write data never leads its address, and at
most 4 accepted AWs wait for their W. At most 32 reads and 40 writes are
outstanding, where a write is outstanding from the acceptance of its AW to
the acceptance of its B.
Because a single ID is used, the subordinate must return read bursts whole
and in AR order and write responses in AW order, and it must perform writes
to one address in AW order, as AXI4 requires for one ID. Reads and writes
are not ordered against each other. The block keeps a read of a block from
being issued while a write to that block awaits its response, and a release
completes only after every write response has arrived.

Address map
-----------

The cache owns W ways (CARVE, 0 to 6), 32 KiB each. The scratchpad window
starts at ``SPAD_BASE`` (256 KiB aligned) and spans 256 KiB. A lane
address ``a`` is decoded as follows, with ``off = a - SPAD_BASE``:

================================================= ==============================
condition                                         region
================================================= ==============================
a[1:0] != 0                                       error, misaligned
a in the window, off < 256 KiB - 32 KiB * W       scratchpad, offset off
a in the window, off >= 256 KiB - 32 KiB * W      error, beyond the scratchpad
a outside the window, W = 0                       error, no cache ways
a outside the window, W > 0                       cacheable
================================================= ==============================

The cacheable region is cached in 128-byte lines in 256 sets. Set is
``a[14:7]`` and tag is ``a[39:15]``. The cache is W-way set associative.

Requests
--------

A request is accepted on a clock edge where ``req_valid`` and ``req_ready``
are both high. ``req_valid`` must not fall before the request is accepted,
and every field must be stable while ``req_valid`` is high and
``req_ready`` is low. An id must not be reused until every lane of the
request that used it has been answered, and a fence id until the fence has
completed. A load or store with an empty lane mask is answered by one beat
with an empty lane mask, and its id must not be reused before that beat. An
atomic must have at least one active lane.

In the training build a store is accepted only while at least 32 entries of
the dirty-line FIFO are free, so ``req_ready`` can be low for a store and
high for a load in the same cycle. While a store waits for that, the block
writes back its oldest dirty lines.

``req_ready`` is also low for a fence, and can be high for a load or store
in the same cycle, while a request is in issue or waits to enter it. A
fence is therefore accepted at the earliest in the cycle after the request
ahead of it leaves issue, and it enters issue in the next cycle, so two
back-to-back fences are accepted at least two cycles apart. The fence bounds
count from that acceptance.

Loads
~~~~~

Each active lane reads the aligned 32-bit word at its address. Two lanes
may name the same word. Every active lane is answered exactly once, either
with data or with its bit set in ``rsp_lane_err``.

Stores
~~~~~~

Each active lane writes the bytes of its word selected by its strobe. A
lane with an empty strobe writes nothing but is answered like any other.
When two lanes of one store write the same byte, the higher lane wins. A
store lane is answered once its bytes are ordered behind every earlier
access of this tile, so a later load of the tile observes them. Its data
field is 0.

Atomics
~~~~~~~

``req_amo_op`` selects the operation on the aligned 32-bit word:

===== ======== ===============================================================
code  name     new value (old value is returned)
===== ======== ===============================================================
0     ADD      old + operand, modulo 2^32
1     AND      old & operand
2     OR       old | operand
3     XOR      old ^ operand
4     MIN      signed minimum
5     MAX      signed maximum
6     MINU     unsigned minimum
7     MAXU     unsigned maximum
8     SWAP     operand
9     CAS      operand if old equals the compare value, else old
10    FADD     fp32 add, round to nearest even, subnormal inputs and
               results flushed to zero, every NaN result is 0x7FC00000
===== ======== ===============================================================

Strobes are ignored. Lanes of one request that name one word take effect in
lane order, each returning the value before its own update. Codes 11 to 15
answer every active lane with an error and set ERR_STATUS bit 3, except
that a lane with an address error records that error instead.

Every scratchpad atomic and every tile-scope atomic on the cacheable region
is performed in the tile. An atomic of cluster, device or system scope on
the cacheable region is performed in L2. Before its lanes are sent, the
dirty bytes of every line it names are written to L2 and the line is
dropped from the cache, so the atomic operates on the tile's last stores.
Each lane goes to L2 as one ATOMIC with the scope of the request. The
tile's later requests are accepted into the pipeline only after every
tile-performed lane of the atomic has been performed and every other lane
has been sent to L2, so they observe its result. A lane whose ATOMIC is
answered with an error is answered with its error bit set and sets
ERR_STATUS bit 6 (L2_ATOMIC).

In the inference build every atomic lane on the cacheable region is
answered with an error (BAD_ATOMIC unless an address error applies), and
scratchpad atomics are performed in the tile.

Fences
~~~~~~

A fence names a kind and a scope and is answered by one beat with
``rsp_fence`` set and ``rsp_lane_mask`` empty. Fences never touch
scratchpad data. The tile's requests after a fence are not accepted until
the fence has been accepted into the pipeline. After a release, the next
request is accepted at the earliest two cycles before the release's
response beat.

============= ============================ ==============================================
fence         tile scope                   cluster, device and system scope
============= ============================ ==============================================
acquire       completes at once            later loads observe every write performed in
                                           L2 before the acquire was accepted
release       earlier stores are ordered   every byte written by earlier stores is
              for the tile's own loads     performed in L2 before the fence completes,
                                           and earlier loads are ordered as under
                                           Memory model, Release
acq-release   release, then acquire        release, then acquire
============= ============================ ==============================================

In the training build a system release, and the release part of a system
acquire-release, sends a FENCE release and completes only after its
FENCE_ACK. A system acquire, and the acquire part of an acquire-release
after that FENCE_ACK, is served by a FENCE acquire, which enters the L2
request stream ahead of every later READ and ATOMIC. One FENCE acquire
serves every system acquire issued before it is sent. In the inference
build no FENCE is sent and a system fence completes as a device fence.

A cluster, device or system release completes with ``rsp_fence_err`` set
when a WRITE (an AXI write in the inference build) failed since the
previous such release completed, or a far atomic issued since then failed.
A system release also sets it when a FENCE failed since the previous system
release completed. The far atomic's own lane carries its error as well.

The response beat of an acquire comes 4 cycles after it is accepted when no
sweep is pending, and the next load request is accepted in the cycle after
the acquire is accepted. A sweep is pending for an acquire when E + 1
equals F (STATUS, modulo 8) as the acquire issues.

The fence bounds are measured from the fence's acceptance. A load after an
acquire of any scope issues within 3 cycles (260 with a sweep pending),
whatever the cache holds and however many misses and parked groups are in
flight. An acquire also waits while a load or far atomic issued before the
last fifteen wide acquires is unanswered, a store issued before them is
still parked, or the WRITE of a store or eviction issued before them is
unsent. That takes an
L2 stall of hundreds of cycles. Issue is the load's first pass through the
tag pipeline. A load that hits is answered two cycles later, and a load to
a line with a fill in flight is parked on that fill there. A load that misses while every MSHR is
busy is turned back at issue and waits for an MSHR like any other miss. It
is issued again when an MSHR frees, and its READ then waits, like every
READ, until no load or far atomic issued before the acquire is unanswered.

With L2 acknowledging every WRITE 60 cycles after accepting it, a device
release completes within 2 x FIFO occupancy + 72 cycles, which is at most
200 cycles with the FIFO full, with any number of misses in flight and
dirty lines whose fills are in flight included. The count runs from the clock edge at which
the release is accepted at the access port to its response beat, and the
occupancy is that of the dirty-line FIFO (STATUS) at acceptance. The known
issues list the cases in which the block misses this bound.

The 60 cycles run from a WRITE's acceptance to its WRITE_ACK at the port.
An L2 that returns READ_DATA while WRITE_ACKs are due delays those
acknowledgments, and the release, by the read beats it puts first.

Memory model
------------

Scratchpad
~~~~~~~~~~

The scratchpad is plain memory owned by the tile. A load returns, for each
byte, the value of the last store to that byte accepted before the load.
Bytes never written since reset, or whose rows have changed owner through a
CARVE change, are undefined.

Cacheable region
~~~~~~~~~~~~~~~~

L2 performs writes to each byte in one order, the L2 order. A load lane of
this tile returns, for each byte ``b``, the value of one write ``w`` to
``b`` that satisfies every rule below.

1. Own stores. If the tile has stored to ``b`` before the load, ``w`` is
   the tile's last such store, or a write by another tile that L2 performed
   after that store was performed in L2.
2. Acquire. Let ``A`` be the tile's last cluster, device or system acquire
   accepted before the load, and ``t`` the later of the moment ``A`` was
   accepted and the moment L2 performed the newest write (to any byte)
   returned to a load or a far atomic of the tile accepted before ``A``.
   ``w`` is not older
   in L2 order than the newest write to ``b`` that L2 performed before
   ``t``. A load accepted before an acquire and answered after it still
   counts, so a flag seen by an earlier load orders the data read after the
   acquire.
3. Coherence. ``w`` is not older in L2 order than the write returned for
   ``b`` by an earlier load of the tile.
4. Bytes never written anywhere read as the L2's initial contents.

A far atomic lane reads its word by the same rules, as a load accepted with
its request, and L2 orders its write with the other writes to that word.

A write ``w`` by this tile reaches L2 only as a WRITE carrying exactly bytes
the tile stored. The value of each byte in a WRITE is the value of one of
the tile's stores to that byte that no earlier WRITE has carried. No WRITE
ever carries a byte that the tile did not store, so a stale clean byte never
overwrites another tile's write.

Release. When a cluster, device or system release completes, every byte
stored by the tile before the release is performed in L2 with the value of
the tile's last store to it. In the training build every load before the
release has been answered or waits for a READ already sent, which reaches L2
ahead of every later request of the tile. In the inference build every load
before the release has been answered, because AXI4 orders no read against a
write. Every far atomic before the release has had its ATOMIC_DATA, and its
lane can be answered after the release's beat. A store accepted after the
release is never performed in L2 before the release completes.

Where requests meet
~~~~~~~~~~~~~~~~~~~

==================================================== ===================================
case                                                 outcome
==================================================== ===================================
two lanes of one store write one byte                higher lane wins
a load after a store of the tile, same byte          load returns the store (Own stores)
two lanes of one load read one word                  both return the same value
loads of different requests                          answered in any order
lanes of one request                                 answered in any order and beats
store and load of the tile racing on one byte in L2  either value, by Own stores,
  with another tile's write, no fence between        Acquire and Coherence
atomics of one request to one word                   lane order
two requests wait for the access port                the port takes one per cycle, in
                                                     the order they are offered
an APB access and traffic                            independent, except CARVE (below)
==================================================== ===================================

L2 port protocol (training build)
---------------------------------

Both channels use valid and ready. A request or response is transferred
on a clock edge where valid and ready are both high, and valid must not
drop, nor its fields change, before then.

============= =============================== ====================================
request       address and payload             response
============= =============================== ====================================
READ          128-byte aligned line           two READ_DATA beats, bytes 0-63 then
                                              64-127, with no other response
                                              between them
WRITE         64-byte aligned block, mask and two: exactly one WRITE_ACK once the bytes
              data; only masked bytes change  are performed at the scope carried
ATOMIC        4-byte aligned word, operand in one ATOMIC_DATA with the old value
              data[31:0], compare value in
              data[63:32], op in amo_op
FENCE         kind and scope, address 0       one FENCE_ACK
============= =============================== ====================================

The id's top two bits name its class: 0 READ (low five bits are the miss
slot), 1 WRITE, 2 ATOMIC (low four bits are the atomic slot) and 3 FENCE.
No two READs, and no two ATOMICs, with one id are outstanding. WRITE and
FENCE ids may repeat while outstanding. A WRITE from a release carries the
release's scope, and every other WRITE carries tile scope. A READ carries
device scope and an ATOMIC the scope of its request.

L2 must perform requests to one 64-byte block in the order it accepts
them, and must never perform a request ahead of an earlier FENCE of this
port. It must return WRITE_ACKs in the order it accepted the WRITEs,
because an acknowledgment carries no address and the block matches it to
its WRITE by that order. It may answer requests in any order otherwise.
At most 64 WRITEs are outstanding. The block may hold
``l2_rsp_ready`` low while its fill staging is full. ``l2_rsp_err`` on a
READ_DATA beat fails the read, and both beats of a failed read carry it.

Registers
---------

Registers are 32 bits wide. Unmapped addresses return 0 with PSLVERR.

====== =========== ==== =======================================================
offset name        type description
====== =========== ==== =======================================================
0x00   ID          RO   [31:16] 0x5357, [15:8] version 1, [0] 1 training build
0x04   CARVE       RW   [2:0] cache ways W, reset 0
0x08   STATUS      RO   [0] carve-out busy, [1] CARVE_DONE (write 1 to clear),
                        [6:4] current W, [10:8] epoch E, [14:12] floor F,
                        [15] sweep running, [22:16] dirty FIFO occupancy
0x0C   SPAD_BASE   RW   [21:0] window base address bits [39:18], reset 0
0x10   ERR_STATUS  W1C  [7:0] sticky error bits, see below, reset 0
0x14   ERR_ADDR_LO RO   bits [31:0] of the address of the first error, reset 0
0x18   ERR_ADDR_HI RO   [7:0] bits [39:32] of that address, reset 0
0x1C   IRQ_ENABLE  RW   [7:0] per ERR_STATUS bit, [8] CARVE_DONE, reset 0
====== =========== ==== =======================================================

ERR_ADDR holds the address of the first error recorded while ERR_STATUS
was all zero. For a lane error it is the address of the lowest lane in
error of the request. For L2_WRITE it is the address of the 64-byte block
of the failed WRITE, in both builds. A write of 1 to the STATUS CARVE_DONE
bit clears it. Writes to read-only registers are ignored without error.

A lane in error records one cause, the first that applies of MISALIGNED,
SPAD_RANGE, NO_WAYS and BAD_ATOMIC.

=== ===================== ===============================================
bit name                  cause
=== ===================== ===============================================
0   MISALIGNED            a lane address not 4-byte aligned
1   SPAD_RANGE            a window address beyond the scratchpad size
2   NO_WAYS               a cacheable lane while W is 0
3   BAD_ATOMIC            an unsupported atomic operation or region
4   L2_READ               a READ answered with an error
5   L2_WRITE              a WRITE answered with an error
6   L2_ATOMIC             an ATOMIC answered with an error
7   L2_FENCE              a FENCE answered with an error
=== ===================== ===============================================

Carve-out
~~~~~~~~~

A write of a new W to CARVE starts the carve-out. The access port stops
accepting, the block finishes every accepted request, writes every dirty
line back to L2 and waits for the acknowledgments, invalidates every way
that changes owner, switches to the new map and sets CARVE_DONE.
STATUS[0] is high from the write until CARVE_DONE is set. A write of CARVE
while busy, or of a value above 6, is answered with PSLVERR and changes
nothing. A write of the current value completes at once and sets
CARVE_DONE.

A SPAD_BASE write takes effect between requests. Each request decodes all
its lanes with one window. Every request accepted after the write uses the
new window, and of the requests accepted before it only the last may use
the new one. A request accepted at the clock edge that completes the APB
write counts as accepted before it.

Errors
------

A lane in error is answered in the first response beat of its request with
its ``rsp_lane_err`` bit set and data 0, and ERR_STATUS records the cause.
A failed L2 READ leaves the line without clean data. A failed READ answers
with an error every group parked on its MSHR when the fill op passes T. A
group that parks after that is served by a new READ. A failed WRITE or
FENCE is recorded in ERR_STATUS and sets ``rsp_fence_err`` of a later
release by the rules under Fences. A failed FENCE acquire is reported only
that way, because its acquire has already been answered.

Reset
-----

``rst_n`` clears the tile side: every request in flight is abandoned and
never answered, the cache is empty (W = 0), and the registers take their
reset values. The access port accepts a request in the first cycle after
``rst_n`` rises. The L2 adapter, left running, finishes any request it has
begun on the L2 side, absorbs the responses to requests sent before the
reset, and holds new requests until no old one is outstanding. An APB
transfer in progress when ``rst_n`` falls, or begun while it is low, is
held with ``apb_pready`` low and completes on the reset registers in the
first cycle after ``rst_n`` rises.

``l2_rst_n`` alone resets the L2 adapter. Every request outstanding on the
L2 side at that moment is answered to the tile side with an error, so the
tile completes the affected lanes and fences with errors. The adapter
accepts new requests after ``l2_rst_n`` rises. ``l2_rst_n`` resets both
ends of the L2 link, so L2 (the AXI subordinate in the inference build)
discards every request it accepted from the tile before ``l2_rst_n`` fell
and answers none of them. A late WRITE_ACK would otherwise stop every later
WRITE, and a late READ_DATA would fill the wrong miss.

No port accepts a transfer while the logic behind it is in reset:
``req_ready`` is low while ``rst_n`` is low, and ``l2_rsp_ready`` and
``l2_req_valid`` (every valid and ready output of the AXI4 port in the
inference build) are low while ``l2_rst_n`` is low.
