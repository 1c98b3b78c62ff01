Speedwell-L1D test plan
=======================

The top-level testbench ``tb_spw_l1d`` drives ``spw_l1d_train`` through its
access port, APB registers and L2 port, and checks every response against a
transaction-level reference model written in C and called over DPI-C. The
testbench and the model are written from the interface specification alone.
Every test starts from random flop state (``+verilator+rand+reset+2``),
runs on a fixed seed and ends with ``TEST PASSED <name>`` or a ``$fatal``
naming the stimulus, the expected value and the value seen. A cycle watchdog
(``+max_cycles``, 400,000 by default) ends a hung test and lists the
requests still open.

Testbench
---------

Inputs are driven on the falling clock edge and outputs are sampled one time
step later, so each sample holds exactly what the next rising edge sees.

================== =============================================================
component          job
================== =============================================================
access driver      offers queued requests, optional idle gaps, ids from the
                   scoreboard so that no id is reused while open
response monitor   passes every beat to the scoreboard, refuses beats while
                   ``rst_n`` is low (after a 3-cycle synchronizer allowance)
scoreboard         region decode, lane accounting, expected errors and error
                   registers, release and carve-out checks, latency stamps
L2 model           configurable read and write-acknowledgment latency,
                   per-line latency, request backpressure, response gaps,
                   error injection, FENCE ordering, virtual tiles
APB driver         two-phase transfers with PSLVERR and wait states
reference model    C, per byte: scratchpad contents, L2 write order, the
                   tile's stores, acquires and the values each load may return
================== =============================================================

The L2 model performs requests to one 64-byte block in acceptance order
(a READ counts against both blocks of its line), performs nothing past an
unperformed FENCE, and answers requests to different blocks in random order.
READ_DATA is two beats with no other response between them. Other tiles
write the L2 memory directly, each write performed at once and in program
order, and read it the same way.

Reference model
---------------

The model follows the memory model of the interface specification. A
scratchpad load must return, for every defined byte, the last store accepted
before it. A cacheable load byte must match one L2 write allowed by the rules
Own stores, Acquire and Coherence, where the tile's own store counts as
performed once a WRITE carrying it has been performed. Because a value can
match several writes, the model takes the oldest matching write for the
floors it raises, so it never reports an outcome the rules allow.

Acquires are taken one step further than the rule text: a load accepted
after a cluster, device or system acquire must also observe every write
performed before any write returned to a load accepted ahead of that
acquire. This is the ordering that keeps the message-passing outcome
flag-new, data-old forbidden when the flag load is still open at the acquire,
and it is checked again whenever such an earlier load is answered late.

Every WRITE is checked as L2 accepts it: each byte must be one the tile
stored, holding one of its stores not yet carried by an earlier WRITE, or
its latest store. When a cluster, device or system release completes
without error, and when a carve-out completes, every byte stored before it
must have been performed with its last value. A failed L2 write, a failed
READ and an ``l2_rst_n`` pulse relax the own-store rule for the bytes
stored up to that point and allow lane and fence errors on requests open at
that moment.

Tests
-----

Each test is one line of ``dv/tests/list.txt``. Status is as last run on the
integrated RTL.

=================== ================================================ =================== ==========
test                checks                                           covers              status
=================== ================================================ =================== ==========
spad_basic          32 lanes, random strobes, empty strobe, higher   use case 4,         pass
                    lane wins, 32 lanes on one bank (36 cycles),     one-bank bound
                    random scratchpad traffic with gaps
carve_apb           ID, CARVE range and busy PSLVERR, unmapped       registers,          pass
                    offsets, CARVE_DONE and its interrupt, current   carve-out corner
                    value, rows returned to scratchpad
cache_miss_hit      one lane: one READ, fill, hit with no READ       first build step    pass
store_load_wv       write-validate: no READ for a fully written      tag pipeline        pass
                    word or line, partial word merged with L2
hit_latency         hit response in cycle 4, cache and scratchpad    use case 4          pass
secondary_miss      seven requests on one line send one READ         MSHR merging        pass
hit_under_miss      hit answered while an older miss waits           MSHR file           pass
fill_under_dirty    fill merged under dirty bytes after another      MSHR fill merge     pass
                    tile rewrote the line
store_fill_in_flight store to a line with its fill in flight, loads  corner case         pass
                    on either side
set_all_pending     CARVE 1, loads and a store parked on a set whose set parking         pass
                    only way is pending
lane_errors         misaligned, beyond scratchpad, no ways,          errors              pass
                    ERR_STATUS, ERR_ADDR, W1C, irq
one_bank_bound      32 lanes to one bank, cache hits and stores      use case 4          pass
random_mixed        mixed traffic on seeds 1 to 3, CARVE 2 to 4,     use case 1          pass
                    backpressure, response gaps, other tiles
random_l2_err       as random_mixed with READ errors                 errors              pass
release_dirty       device, cluster, system and tile releases write  use case 1          pass
                    back exactly the stored bytes, FENCE count
random_fences       random traffic with acquires and releases of     use case 1          pass
                    every scope
litmus_mp           message passing, this tile consumes, stale       use case 1          fail
                    copies cached, in tensor traffic
litmus_mp_producer  message passing, this tile produces, another     use case 1          pass
                    tile watches L2
litmus_sb           store buffering with an acquire-release          use case 1          pass
litmus_rar          read after release by another tile, then         use case 1          pass
                    acquire and read of its write
release_bound       release at 8 to 64 dirty lines, and with 1, 8    use case 2, DR-2    fail
                    and 32 misses issued or still queued
acquire_bound       next load issue after an acquire, acquire        use case 3, DR-5    pass
                    response, acquire with the epoch at the floor
dr9_mp_park         message passing with the flag load parked on a   DR-9                pass
                    full set and L2 reordering blocks
rst_tile_mid        ``rst_n`` alone in traffic, L2 not reset, no     DR-4, reset         pass
                    new L2 request, access in the first cycle
rst_l2_mid          ``l2_rst_n`` alone in traffic, open lanes end    DR-4, reset         pass
                    with errors, miss in the first cycle after
reset_first_cycle   access in the first cycle after each reset       reset               pass
=================== ================================================ =================== ==========

Known failures
--------------

``litmus_mp`` (seed 1) hangs: a load accepted after a device acquire is
never answered while a lane of a load accepted before the acquire stays
open, and no L2 request is outstanding. ``release_bound`` misses
2 x occupancy + 72 with 32 misses in flight (201 cycles against 198) and
when an 8- or 32-lane miss request is still issuing its groups as the
release arrives (204 and 232 cycles).

Measured figures
----------------

Cycles are counted as in the interface specification, with the request
accepted in cycle 0.

=================================== ======== =======
figure                              measured limit
=================================== ======== =======
load hit response                   4        4
scratchpad hit response             4        4
32 lanes on one bank (load, store)  35       36
release, 8 dirty lines              85       88
release, 16 dirty lines             101      104
release, 32 dirty lines             133      136
release, 48 dirty lines             165      168
release, FIFO full (63 after the    195      198
early write-back)
release, full, 1 miss in flight     196      198
release, full, 8 misses in flight   195      198
release, full, 32 misses in flight  201      198
next load issue after an acquire    2        3
acquire response                    4        4
next load issue, sweep pending      258      260
first access after ``rst_n``        cycle 0  cycle 0
=================================== ======== =======

Cover points
------------

The following must each be reached by at least one test. They are observed
at the ports and in ``STATUS``, and are not yet collected by a covergroup.

- a response beat carrying lanes of a request already partly answered;
- a READ answered after a later READ to another block;
- ``l2_req_ready`` low with a WRITE waiting, and a READ_DATA gap between beats;
- a store accepted while a fill to its line is in flight;
- a load parked on a set with every carved-out way pending;
- FIFO occupancy 64 reached and the early write-back to 63;
- a release with misses in flight, and with a request still in D;
- an acquire while the epoch sits at the floor (sweep pending);
- an acquire while fills are in flight;
- a lane answered with an error after a failed READ;
- ``rst_n`` and ``l2_rst_n`` each alone with L2 requests outstanding;
- a request offered in the first cycle after each reset.

Not covered yet
---------------

Atomics (answered with errors in this build), the inference build, epoch
wraparound during a sweep under load, DR-1 (full FIFO with a pending oldest
line), DR-6 (one-bank stores with a full FIFO), DR-8 (reload behind an unsent
write-back), DR-10 (claim and miss in one cycle) and DR-11 (fills arriving
during a one-bank request) have no directed test yet. Streaming miss
throughput is not measured.
