Speedwell-L1D test plan
=======================

The top-level testbench ``tb_spw_l1d`` drives ``spw_l1d_train`` through its
access port, APB registers and L2 port, and checks every response against a
transaction-level reference model written in C and called over DPI-C. The
testbench and the model are written from the interface specification alone.
Every test starts from random flop state (``+verilator+rand+reset+2``),
runs on a fixed seed and ends with ``TEST PASSED <name>`` or a ``$fatal``
naming the stimulus, the expected value and the value seen. A missed
release bound is the one exception. It is counted and the test runs on, so
every check still runs and the coverage is written, and the test then ends
with ``FAIL release bound missed in N of M rounds`` and ``TEST FAILED
<name>``. A cycle watchdog (``+max_cycles``, 400,000 by default) ends a
hung test and lists the requests still open.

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
                   per-line READ and ATOMIC latency, per-block ATOMIC
                   latency, request backpressure
                   (all requests or WRITEs only), READs held per line,
                   WRITE_ACKs delayed past the write, answered ahead of
                   other responses or kept to their latency exactly,
                   response gaps, error injection (random, per line or the
                   n-th WRITE), FENCE ordering, virtual tiles, request log
APB driver         two-phase transfers with PSLVERR and wait states
reference model    C, per byte: scratchpad contents, L2 write order, the
                   tile's stores, acquires and the values each load may return
================== =============================================================

The L2 model performs requests to one 64-byte block in acceptance order
(a READ counts against both blocks of its line), performs nothing past an
unperformed FENCE, and answers requests to different blocks in random order,
except that WRITE_ACKs return in the order their WRITEs were accepted.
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

A load accepted before an acquire counts for that acquire whenever it is
answered, so an answer that moves the acquire's moment ``t`` later makes
the model check again every load after the acquire that was already
answered. A store that reached L2 in several WRITEs matches any of their
positions in L2 order, and the model takes the oldest for the floors.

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

Each test is one line of ``dv/tests/list.txt``. Status is that of the last
``.ci/run``, on commit 707fb85 (Run time). Ordering rules and decisions in
the covers column are those of the microarchitecture specification,
Ordering rules.

============================== ================================================ =================== ======
test                           checks                                           covers              status
============================== ================================================ =================== ======
spad_basic                     32 lanes, random strobes, empty strobe, higher   one-bank bound      pass
                               lane wins, 32 lanes on one bank (36 cycles),
                               random scratchpad traffic with gaps
carve_apb                      ID, CARVE range and busy PSLVERR, unmapped       registers,          pass
                               offsets, CARVE_DONE and its interrupt, current   carve-out corner
                               value, rows returned to scratchpad
cache_miss_hit                 one lane: one READ, fill, hit with no READ       first build step    pass
store_load_wv                  write-validate: no READ for a fully written      tag pipeline        pass
                               word or line, partial word merged with L2
hit_latency                    hit response in cycle 4, cache and scratchpad    hit latency         pass
secondary_miss                 seven requests on one line send one READ         MSHR merging        pass
hit_under_miss                 hit answered while an older miss waits           MSHR file           pass
fill_under_dirty               fill merged under dirty bytes after another      MSHR fill merge     pass
                               tile rewrote the line
store_fill_in_flight           store to a line with its fill in flight, loads   corner case         pass
                               on either side
set_all_pending                CARVE 1, loads and a store parked on a set whose set parking         pass
                               only way is pending
lane_errors                    misaligned, beyond scratchpad, no ways,          errors              pass
                               ERR_STATUS, ERR_ADDR, W1C, irq
one_bank_bound                 32 lanes to one bank, cache hits and stores      one-bank bound      pass
random_mixed                   mixed traffic on seeds 1 to 3, CARVE 2 to 4,     memory model        pass
                               backpressure, response gaps, other tiles
random_l2_err                  as random_mixed with READ errors                 errors              pass
release_dirty                  device, cluster, system and tile releases write  memory model        pass
                               back exactly the stored bytes, FENCE count
random_fences                  random traffic with acquires and releases of     memory model        pass
                               every scope
litmus_mp                      message passing, this tile consumes, stale       memory model        pass
                               copies cached, in tensor traffic
litmus_mp_producer             message passing, this tile produces, another     memory model        pass
                               tile watches L2
litmus_sb                      store buffering with an acquire-release          memory model        pass
litmus_rar                     read after release by another tile, then         memory model        pass
                               acquire and read of its write
release_bound                  release at 8 to 64 dirty lines, and with 1, 8    release bound, DR-2 pass
                               and 32 misses in flight, also behind a load
                               request still issuing its groups
acquire_bound                  Load after an acquire with 0, 16 and 32 misses   acquire bound,      pass
                               held in L2. A dirty-word hit passes T by cycle   DR-5, DR-12, DR-13,
                               3, and a miss takes the first MSHR that frees    DR-15
                               and sends its READ after every older miss is
                               answered. Also run with the fill of one of 32
                               held misses at 11 offsets around the acquire,
                               with the park pool full and with a 20-group
                               replay train at 9 offsets. The test also checks
                               the acquire response, and the eighth acquire of
                               a burst on the floor with 0 and 32 misses.
dr9_mp_park                    message passing with the flag load parked on a   DR-9                pass
                               full set and L2 reordering blocks
rst_tile_mid                   ``rst_n`` alone in traffic, L2 not reset, no     DR-4, reset         pass
                               new L2 request, access in the first cycle
rst_l2_mid                     ``l2_rst_n`` alone in traffic, open lanes end    DR-4, reset         pass
                               with errors, miss in the first cycle after
reset_first_cycle              access in the first cycle after each reset       reset               pass
dr1_pending_oldest             FIFO at 63 or 32 with a pending oldest line H, a DR-1                pass
                               store to H, a store to clean lines, a release
                               ahead of or behind them, with H's READ sent
                               and with it held by rule 3 behind a load of
                               an older epoch
dr6_one_bank_store_full_fifo   32-lane one-bank store offered with the FIFO     DR-6, one-bank      pass
                               full, lines absent or clean                      bound
dr11_one_bank_fills            one-bank hits while six fills of earlier misses  DR-11, one-bank     pass
                               arrive, twelve timings                           bound
dr8_evict_reload               reload of an evicted dirty line with the request DR-8                pass
                               channel held or at 20% ready
dr10_claim_meets_miss          claim of the oldest line against a miss on its   DR-10               pass
                               stale bytes, raised by a full FIFO, a waiting
                               store or a release, 29 timings
model_c1_evict_reload          C-1, READ D after WRITE D, reload returns the    rule 2 (DR-8)       pass
                               store
model_c2_acquire_read_order    C-2, flag load parked on a set, acquire, data    rule 3 (DR-9)       pass
                               load, three timings of the other tile
model_c3_evict_reload_acquire  C-3, WRITE D held, reload, acquire, store        decision (c)        pass
                               parked, release
model_c4_set_park_order        C-4, store after an acquire behind a set-parked  set parking         pass
                               load, four timings
model_c5_parked_store_replay   C-5, parked store replays without a READ, later- decision (a)        pass
                               epoch load sends one
model_c6_floor_sweep           C-6, eighth acquire waits for the sweep, wrapped floor rule (DR-5)   pass
                               epoch misses
model_c7_release_waits_ack     C-7, release answered after the WRITE_ACK at 60, release             pass
                               61 and 150 cycles
model_c8_parked_store_credit   C-8, parked store keeps its FIFO credit while a  DR-1                pass
                               clean-line store waits
model_c9_claim_pending         C-9, claim raised by a full FIFO and by a        DR-10               pass
                               waiting store meets the miss
model_c10_fill_merge           C-10, fill of zeros merged under one dirty byte  fill merge          pass
model_c11_park_on_pending      C-11, second miss parks, one READ                parking             pass
model_c12_claim_retry_read     C-12, release retries a pending line, re-request claim retry         pass
                               still sent
model_c13_set_park_mshr_credit C-13, set-parked load keeps its MSHR while later decision (b)        pass
                               loads wait
epoch_wrap_sweep_load          8 to 10 acquires with misses in flight and       DR-5, corner case   pass
                               parked groups, issue bound and data
streaming_misses               2,048 one-line load misses at L2 latency 60,     streaming           pass
                               READ_DATA bytes per cycle
regs_map                       reset values, unmapped offsets read 0 with       registers           pass
                               PSLVERR and change nothing, address bits [1:0]
                               ignored, field widths, read-only writes, CARVE
                               above 6, current value, CARVE_DONE W1C and irq
                               bit 8
carve_steps                    CARVE 0 to 6 and back in steps, 0 to 6 and 6 to  carve-out corner    pass
                               0 in one jump, one way, full sets re-read after
                               a shrink and all six lines after 6, 0, 6,
                               scratchpad probes in kept rows, port closed
                               until CARVE_DONE
carve_handshake                CARVE written with 400-cycle misses and dirty    carve-out           pass
                               lines open, PSLVERR while busy, loads answered
                               before CARVE_DONE, next request taken after it,
                               current value
carve_dirty                    CARVE 4 to 2 and 2 to 5 with 50 dirty lines and  carve-out corner    pass
                               slow WRITE_ACK, no WRITE open and every stored
                               byte in L2 at CARVE_DONE, current value with
                               dirty lines completes at once
err_local                      misaligned, beyond scratchpad, no ways, atomic   errors              pass
                               codes 11 to 15 in both regions and every scope,
                               ERR_ADDR of the first error, irq per enable bit,
                               W1C
err_l2                         failed READ with a secondary miss, failed WRITE  errors              pass
                               under a device and a system release
                               (rsp_fence_err), failed FENCE of a system
                               release and acquire, failed carve-out WRITE,
                               random READ and WRITE errors
spad_base_move                 scratchpad rows follow SPAD_BASE, old window     address map         pass
                               decodes as no ways then cacheable, window edges,
                               window at the top of the address space,
                               ERR_ADDR_HI
apb_rst_setup                  ``rst_n`` low for 5 cycles from the setup phase  reset, registers    pass
                               of a STATUS read and of an IRQ_ENABLE write,
                               apb_pready low meanwhile, each transfer done in
                               the first cycle after the rise on the reset
                               registers (W 0, the written value read back),
                               scratchpad traffic behind it
apb_rst_access                 as apb_rst_setup with ``rst_n`` falling in the   reset, registers    pass
                               access phase
spad_base_in_d                 a 32-lane load over two windows in one bank with address map         pass
                               W 2 and SPAD_BASE = 1 written 0 to 35 cycles
                               after its acceptance, every lane read from the
                               old window and the next load from the new one
plru_victim                    four ways filled in order, the last touched      mutant row 25       pass
                               line kept, exactly one READ per line
rst_tile_then_l2               ``rst_n`` alone with WRITEs open, then           DR-4, mutant row 9  pass
                               ``l2_rst_n`` alone when idle, next release
                               without error
amo_ops_spad                   every atomic op on 22 edge values, scratchpad    atomics             pass
amo_ops_cache                  the same, tile-scope cacheable atomics           atomics             pass
amo_ops_far                    the same, far atomics at wider scope             atomics             pass
amo_same_word                  lanes to one word in lane order, 40 fp32 adds    atomics, DR-7       pass
                               back to back on one word
amo_far_dirty                  far atomic to a partly dirty line, L2 ends with  corner case         pass
                               the dirty bytes and the result
amo_far_many                   16 far atomics outstanding under backpressure    atomics             pass
amo_mixed                      atomics mixed with loads and stores of the same  atomics             pass
                               lines
amo_errors                     unsupported codes and L2 atomic errors           errors              pass
dr16_claim_acquire             X claimed by the early write-back of a full FIFO DR-16               pass
                               with WRITE X held at the port behind 0, 2 or 4
                               READs, a miss on X, an acquire, the load
                               answered with X's bytes and WRITE X before READ
                               X
dr16_evict_acquire             the same with X captured by the eviction of a    DR-16               pass
                               store to its set
write_hold_same_epoch          the claim and eviction cases with no acquire,    DR-16, mutant row   pass
                               so that the miss on X and WRITE X share epoch    44
                               0; WRITE X is not held behind the load
old_epoch_wrap_wb              WRITE X and a miss on X held while eight         epoch wraparound    pass
                               acquires wrap E onto their epoch, a new READ for
                               a later load of X, rule 2 for X and rule 3 for a
                               later miss
far_atomic_parked_load         flag load parked on a full set, acquire, device  R2-5                pass
                               add of 0 to data, ATOMIC accepted only after the
                               flag READ is answered, no flag new with data
                               old, L2 performing a short ATOMIC ahead of a
                               long READ
far_atomic_acquire_order       device far add of 0 to X, which L2 performs 300  memory model        pass
                               cycles later, a cluster or device acquire, then
                               a far OR or a load of Y in another set, the
                               same set or the other block of X's line, with
                               another tile writing Y and then X meanwhile,
                               the request for Y accepted only after X is
                               answered, no X new with Y old
release_after_far_atomic       device far ADD or FADD to X (word 0, 13 or 31)   memory model,       fail
                               which L2 performs 300 cycles later, a device     release bound
                               release, F = 1 in another set or in the other
                               block of X's line, a second release, another
                               tile polling F and then X in L2 every cycle;
                               the first release answered and WRITE F accepted
                               only after the ATOMIC of X is answered, release
                               within 2 x occupancy + 72 cycles of acceptance
far_atomic_system_fence        fifteen system acquires with FENCE_ACK held      DR-37, fences       pass
                               2500 cycles, a sixteenth whose FENCE cannot be
                               sent, then a device far ADD 0 to 3 cycles later;
                               the ATOMIC accepted at L2 only after that FENCE
epoch_adv_replay_old           one cache way, a load set-parked behind a miss   DR-35, epoch wrap   pass
                               held about 500 cycles, eight device acquires
                               (nine, with the later load parked on the same
                               miss) and a load of D after the first, the READ
                               latency swept from 40 cycles before to 12 after
                               the last acquire; no hang, no forbidden outcome
                               with D and then F written once READ D is
                               answered
store_to_draining_line         store re-dirtying a claimed line whose WRITE is  corner case         pass
                               unacknowledged, parked across a device release
                               and behind a FIFO-full early write-back, WRITE
                               order per word and L2 after the release
err_addr_write                 3, 5 and 8 WRITEs outstanding with WRITE_ACKs in errors              pass
                               order, the middle one failing, ERR_ADDR in its
                               block
dr14_try_then_release          every MSHR busy, a request of one cacheable lane DR-14               pass
                               (a miss returned at T, or a dirty-word hit) and
                               one scratchpad lane in the cache group's banks,
                               then at once a release of each scope, an
                               acquire-release or an acquire; each lane
                               answered once with checked data, the scratchpad
                               lane answered while the miss waits, a release
                               completing only after the miss sent its READ
one_bank_bound_tries           32 lanes to one bank with every MSHR busy, half  one-bank bound      pass
                               of them dirty words and half lines never loaded
                               (returned at T), in two orders, with and
                               without an acquire just before; the dirty-word
                               lanes within 36 cycles
dr17_acquire_stream            a fill staged while cluster-scope acquire and    DR-17               pass
                               dirty-word hit pairs are offered back to back
                               for 1,000 cycles, let go 0, 1, 100 and
                               401 cycles into the stream; the older load
                               answered within 296 cycles of its last fill
                               beat (36 for the lane wait and 260 for one sweep
                               wait)
dr18_tile_acquire_train        tile-scope acquire with 0 and 32 misses held     DR-18, acquire      pass
                               and behind a 20-group replay train at offsets    bound
                               0 to 8; the dirty-word hit passes T by cycle 3
dr20_one_bank_fills_busy       32 dirty-word hits on one bank with every MSHR   DR-20, one-bank     pass
                               busy, one held fill let go every two cycles      bound
                               from cycles 2 to 6 after acceptance; every lane
                               within 36 cycles
acquire_after_passed           a fill staged during four cluster-scope          DR-17, acquire      pass
                               acquires sent as acquire, acquire, load, or      bound
                               acquire, scratchpad access, acquire, load, let
                               go 0 to 10 cycles into the burst; every acquire
                               followed directly by a load passes T by cycle
                               3, and the older load is answered within 296
                               cycles of its fill
dr21_acquire_after_try         seven device-scope acquire and load pairs back   DR-21, acquire      pass
                               to back, loads alternating between a dirty-word  bound
                               hit and a miss, with MSHRs free and with every
                               MSHR busy; each hit passes T by cycle 3 of its
                               own acquire
dr22_old_mark_wrap             sixteen acquires with the L2 request channel     DR-22, memory model pass
                               held until the sixteenth advance or 2,000
                               cycles: a load behind a WRITE of its
                               line from the epoch before, then a release, all
                               answered; and message passing with flag loaded
                               before the acquires and data after, never flag
                               new with data old, READ flag answered first
dr23_set_park_wb_full          one way, a load parked on a set whose line is    DR-23               pass
                               pending and dirty, four evictions of the next
                               epoch filling the write-back buffer, then the
                               fill and a device release; every request
                               answered and L2 holds every stored word
parked_store_wrap              one way and the L2 request channel held, a       DR-22, memory model pass
                               store parked on a pending line or on the full
                               set of a dirty pending line, a load of that
                               line after one acquire, fifteen more acquires,
                               a release, a flag store and a release; all
                               answered, L2 holds the store at the first
                               release, another tile never sees the flag first
dr24_claim_parked_store        A miss on a clean line, two stores with one or   DR-24               pass
                               two loads parked between them, a device release
                               and then the fill, with 0 to 3 lines ahead in
                               the FIFO. Both stores must be in L2 at the
                               release, and a later store of the line at the
                               next release. The same runs with an acquire
                               before the loads, so that a second READ is sent.
dr25_claim_unsent_read         a pending dirty line whose READ waits under rule DR-25               pass
                               3 behind a held miss, two acquires, then a
                               device release, or a store waiting for FIFO room
                               with the line oldest of 63; no READ of the line
                               while the held miss is open, then its READ and
                               WRITE both sent and every request answered
dr26_release_after_acquires    FIFO at 63, a miss, an acquire, a miss whose     DR-26, release      fail
                               READ waits under rule 3, an acquire and a device bound
                               release; the release within 2 x occupancy + 72
                               cycles of acceptance
dr27_acquire_behind_wait       a cluster acquire and a dirty-word load behind a DR-27, acquire      pass
                               store waiting for a payload slot, a store        bound
                               waiting for a write-back buffer entry and a far
                               atomic waiting for the L2 channel, each wait
                               kept 100 cycles or more; the load passes T by
                               cycle 3 of the acquire
release_pending_read_sent      one dirty line, a miss on its clean bytes and a  release bound       pass
                               device release 0 to 7 cycles later, one round
                               accepted in the cycle after the READ; the
                               release within 74 cycles of acceptance
release_full_pending_fills     a store fills the FIFO to 64 with the eight      release bound       pass
                               oldest lines pending on fills in flight, then a
                               device release within 2 x occupancy + 72 cycles
model_c14_claim_after_fill     C-14. A dirty line is missed on its clean bytes, C-14, DR-24         pass
                               a load and a store park on its MSHR, and a load
                               of another line and a device release follow. The
                               FIFO holds 0 to 6 lines ahead of it and the fill
                               comes 0 or 3 cycles after the release, so the
                               claim lands before and after the fill. The
                               parked store must be in L2 at the release.
model_c15_claim_unsent_read    C-15: the DR-25 sequence with the release        C-15, DR-25         pass
model_c16_claim_rerequest      C-16. A dirty line is missed with its fill held, C-16, release bound fail
                               then come an acquire, a load of the line parked
                               in epoch 1, an acquire and a device release.
                               Variants add a clean line and a store parked
                               after the first acquire behind a held older
                               miss, the line oldest of 63 with a store waiting
                               for FIFO room, and a store parked behind the
                               epoch-1 load. The line's READ, its epoch-1 READ
                               and then its WRITE are sent, every request is
                               answered and L2 holds the stores. The release
                               must complete within 74 cycles of acceptance.
release_held_evictions         One way, an epoch-1 load unsent behind a held    release bound       fail
                               miss, three epoch-2 misses evicting dirty lines
                               whose WRITEs wait for it, a store that fills the
                               FIFO, an early claim into the last buffer entry
                               and then a device release. The release must
                               complete within 2 x occupancy + 72 cycles of
                               acceptance.
acquire_full_write_queue       one way, a store whose groups each evict a dirty acquire bound       pass
                               line and write bank 0 (three or four groups with
                               a fill of a line with one dirty byte in bank 0
                               let go around it, and four to eight without),
                               then a device acquire and a load of a dirty word
                               in bank 0; the load passes T by cycle 3
acquire_queue_fill_sweep       One way and a store whose 2 to 5 groups each     acquire bound,      pass
                               evict a dirty line and push to bank 0 or 5 of    DR-41
                               either half. A fill of a line with one dirty
                               byte in that bank is held past its READ latency
                               and let go from 8 cycles before to 8 cycles
                               after the store. The acquire comes right behind
                               the store or 1 to 2 cycles later, followed by a
                               dirty-word load of that bank, also with a second
                               load of the filled line parked. The load passes
                               T by cycle 3.
release_held_halves_sweep      One way, with 0, 3 or 4 victims and up to 44     release bound,      fail
                               other lines dirty in both halves. A load is held DR-32
                               in epoch 0, then come an acquire, a load of 1 to
                               16 lines whose READs wait for it, an acquire, a
                               store that evicts the victims into the
                               write-back buffer, a 32-lane store that fills
                               the FIFO (three victims only) and a device
                               release. READ and WRITE_ACK latency is 60, and
                               L2 answers in any order or WRITE_ACKs first. The
                               release must complete within 2 x occupancy + 72
                               cycles of acceptance.
release_misses_halves_sweep    One way, 12 or 32 lines dirty in both halves,    release bound       fail
                               with or without a 32-lane store that fills the
                               FIFO. A load of 4 to 32 fresh lines follows,
                               with a device release right behind it. READ and
                               WRITE_ACK latency is 60, and L2 answers in any
                               order or WRITE_ACKs first. The release must
                               complete within 2 x occupancy + 72 cycles of
                               acceptance.
release_replay_stream          1 or 63 dirty lines, 16 misses held with 1 or 4  release bound       pass
                               load groups a line, the fills let go 20 to 160
                               cycles after a device release is accepted, L2
                               answering WRITE_ACKs first; within 2 x
                               occupancy + 72 cycles of acceptance
tile_acquire_claim_staged      the FIFO at 32 and two held misses, a store that acquire bound,      pass
                               fills the FIFO so that a claim is presented, the DR-29
                               fills let go 0 to 10 cycles later, a tile
                               acquire and a dirty-word load; the load passes T
                               by cycle 3
cov_park_pool_full             four load groups on each of 16 lines whose       park pool full      pass
                               fills are held, a fifth request waits for park
                               entries
cov_bank_queues_full           back-to-back stores that evict dirty lines of    write queues full   pass
                               one even and one odd set
cov_atomic_behind_old_load     far atomic after an acquire waits until the      R2-5                pass
                               older primary and parked loads are answered,
                               returns the stored word
cov_store_during_write_back    store admitted after an early write-back         corner case         pass
                               re-dirties the line whose WRITE is held
cov_acquire_no_ways            acquires with no cache ways, then a carve-out,   fences and epochs   pass
                               a sweep and cache traffic
cov_write_back_across_wrap     three evicted lines held at the port while nine  epoch wrap          pass
                               acquires wrap the epoch
empty_lane_mask                a load and a store with an empty lane mask, at   front end           pass
                               W = 0 and W = 2, alone (one empty beat in cycle
                               4), six back to back, and among scratchpad and
                               cache requests with and without idle gaps; each
                               id answered once, later requests answered
release_fill_stream            W = 2, one dirty line, then 16 misses with       release bound       pass
                               70-cycle READs, or 32 with 60-cycle READs,
                               offered back to back with a device release
                               right behind them, so that the fills stream in
                               around the WRITE_ACK; within 74 cycles of the
                               release's acceptance
release_fill_stream_sweep      as ``release_fill_stream`` with 1 to 64 dirty    release bound       pass
                               lines (63 after the early write-back), READ
                               latency 40, 60, 70 or 100 and 16 or 32 misses;
                               within 2 x occupancy + 72 cycles of acceptance
tile_release_fill_stream       one dirty line, 16 or 32 misses, a store and a   fences              pass
                               tile release, then a load of the stored word;
                               the release's time from acceptance is printed,
                               because no bound is stated for it
release_parked_store           W = 2, one or four one-lane loads that miss, a   release bound       fail
                               store to each of their lines that parks on the
                               fill, then a device release. Fills at READ
                               latency 60 or held 0 to 200 cycles past
                               acceptance, lines also dirty before, 31 other
                               dirty lines, a set with both ways pending.
                               Within 2 x occupancy + 72 cycles of acceptance.
                               Cluster and tile rounds are printed only
release_after_acquires         one to eight device acquires back to back right  release bound       pass
                               ahead of a device release, with 0, 32 or 64
                               dirty lines, so that the last acquires wait for
                               the sweep. Within 2 x occupancy + 72 cycles of
                               acceptance
release_evicting_loads         one way, a load whose misses evict 1, 8 or 32    release bound       pass
                               dirty lines, offered right ahead of a device
                               release or 30 cycles before it, also with 31
                               other dirty lines. Within 2 x occupancy + 72
                               cycles of acceptance
release_spad_traffic           1, 32 or 63 dirty lines, a 32-lane scratchpad    release bound,      pass
                               store and load ahead of a device release and 16  fences
                               scratchpad requests behind it. Within 2 x
                               occupancy + 72 cycles of acceptance, and no
                               request behind it accepted more than 2 cycles
                               before its beat
release_atomics                a device far add on a line with a dirty word     release bound       pass
                               (ATOMIC latency 10 or 60), or a tile add on a
                               line whose fill is in flight, right ahead of a
                               device release, with 0 or 32 other dirty lines.
                               Within 2 x occupancy + 72 cycles of acceptance
release_bank_replays           1 or 16 lines dirty in every word, so the drain  release bound       pass
                               reads every bank, and 16 held fills with two
                               32-lane loads parked on each, let go 20 to 100
                               cycles after a device release is accepted.
                               Within 2 x occupancy + 72 cycles of acceptance
============================== ================================================ =================== ======

The inference top runs the tests of ``dv/tests/list_infer.txt`` on its AXI4
model. Most of them are tests of the training top and run as described
above. ``carve_dirty`` and ``err_l2`` need dirty lines or the training L2
port and do not run there, and ``carve_infer`` takes the place of
``carve_apb``. The tests below are its own, or differ from those of the
training top.

============================== ================================================ =================== ======
test                           checks                                           covers              status
============================== ================================================ =================== ======
carve_infer                    ID, CARVE 0 at reset and a refused CARVE 7, an   registers,          pass
                               unmapped offset read with PSLVERR, a scratchpad  carve-out
                               word past 192 KiB in error at CARVE 2, CARVE 4
                               and 1 under random traffic with write-through
                               stores in flight, a device release without
                               error, then the word usable again at CARVE 0
store_present                  store to a present line written through with its write-through       pass
                               strobes and no AR, the line keeping the merged
                               bytes and staying clean (a release writes
                               nothing), stale after an acquire, and a 32-lane
                               store with random strobes where the higher lane
                               wins
store_absent                   store to an absent line written through with its write-through       pass
                               strobes, an empty strobe included, no AR and no
                               allocation, a later load missing and reading the
                               stored bytes from L2
store_pending                  store between two loads of a line whose fill     write-through       pass
                               takes 150 cycles, written through only after the
                               fill ends, the earlier load reading the old
                               bytes and the later load and L2 the stored ones,
                               one AR
read_waits_write               AR of a block sent only after the B of a write   rule 2              pass
                               to it (B 200 cycles late), and not while that
                               write's AW is held, the loads returning the
                               stored data, then random traffic on four lines
release_waits_b                device release after eight stores with B latency R2-4, fences        pass
                               150 completing after the last B, cluster and
                               system releases with loads and writes in flight,
                               an acquire-release, then random stores and
                               releases with every channel back-pressured
axi_read_err                   six failed line reads, every lane in error,      errors              pass
                               ERR_STATUS bit 4, no clean data kept (the next
                               load sends a second AR), then random read errors
                               under load
axi_write_err                  a failed write under a device release            errors              pass
                               (rsp_fence_err, ERR_STATUS bit 5, the next
                               release clean), a failed write answered before a
                               system release, then a good write to the block
                               landing with ERR_STATUS clear
random_axi_err                 random traffic with 3 % read and write errors    errors              pass
                               and back-pressure, ERR_STATUS bits 4 and 5 set
                               where such errors occurred, a release after the
                               errors stop completing without rsp_fence_err
atomic_cache_err               atomics of every scope on the cacheable region,  errors              pass
                               each lane in error with ERR_STATUS bit 3, no AW
                               and at most one AR
random_loads                   loads and fences only on seeds 1 and 2, with 1 + memory model        pass
                               seed mod 6 cache ways, 20 % scratchpad lanes,
                               writes of other tiles, AXI back-pressure
rst_tile_mid_loads             ``rst_n`` alone in load traffic, no new AR while reset               pass
                               reads from before the reset are open, access in
                               the first cycle after it, then traffic and a
                               release
rst_l2_mid_loads               ``l2_rst_n`` alone in load traffic, open reads   reset               pass
                               answered with errors, a load offered at the rise
                               reaching AXI, a later release without error
regs_map                       as in the training top, ID bit 0 clear           registers           pass
carve_steps                    as in the training top, stores written through   carve-out corner    pass
carve_handshake                as in the training top, misses only              carve-out           pass
err_local                      as in the training top, and every atomic code    errors              pass
                               on the cacheable region
err_axi                        RRESP and BRESP with SLVERR and DECERR, lanes in errors              pass
                               error, ERR_ADDR in the failed line, irq, a
                               device or system release waiting on a failed
                               write completes with rsp_fence_err
spad_base_move                 as in the training top                           address map         pass
apb_rst_setup                  as in the training top                           reset, registers    pass
apb_rst_access                 as in the training top                           reset, registers    pass
spad_base_in_d                 as in the training top, the lines of the next    address map         pass
                               window missing on the first load
old_epoch_wrap_wt              as old_epoch_wrap_wb with the store held in the  epoch wraparound    pass
                               write-through buffer behind a full AXI write
                               queue
release_delayed_read           AR accepted and its data held across a device,   R2-4                pass
                               system and acquire-release release and a later
                               flag store, release after the read data, the
                               load without the later write
err_addr_write                 3, 5 and 8 writes outstanding with B in order on errors              pass
                               one AWID, the middle B failing, ERR_ADDR in its
                               block
acquire_bound                  as in the training top, with a scratchpad word   acquire bound,      pass
                               as the load that hits, because no cacheable      DR-12, DR-13, DR-15
                               byte stays valid across an acquire
dr14_try_then_release          as in the training top, the hit on a word        DR-14               pass
                               loaded and then stored
one_bank_bound_tries           as in the training top, hits on lines loaded     one-bank bound      pass
                               and then stored, no acquire variant
dr19_axi_write_cap             96 and 160 write-through stores to distinct      DR-19, errors       pass
                               blocks with B 200 cycles after W, the first,
                               middle or a later write failing; ERR_ADDR in the
                               failed block, release after the last B
parked_store_wrap              as in the training top with AR held, the store   DR-22, memory model pass
                               parked on the pending line only, because a
                               store in this build parks on a set only behind
                               a parked load
dr27_acquire_behind_wait       as in the training top with a scratchpad word as DR-27, acquire      pass
                               the load, behind a store waiting for a payload   bound
                               slot and one waiting for a write-through entry
                               with AW held; this build has no far atomic
wt_merge_held                  AW and W held, 28 one-lane stores to both        mutant row 40       pass
                               blocks of one line merged into unsent writes;
                               exactly the stored bytes with the newest values
                               after a device release, fewer writes than stores
empty_lane_mask                as in the training top                           front end           pass
============================== ================================================ =================== ======

Issue of the load after an acquire is its first pass into T, with the
acquire accepted in cycle 0. It is read at the ports from a load that hits,
whose response leaves 2 cycles after its pass through T, so the load passes
T in its response cycle minus 2. The training top uses a dirty word and the
inference top a scratchpad word. Misses are kept in flight by holding their
READ data in the L2 or AXI model, and a miss after the acquire cannot send
its READ before every older miss is answered (ordering rule 3).

Stress sweep
------------

The test ``stress`` runs on both tops and takes its whole configuration from
plusargs, so that one binary covers many mixes. It offers loads, stores,
atomics and fences over a few sets and tags and a scratchpad window, writes
into L2 from other tiles, and can change the carve-out or pulse a reset while
traffic runs. The L2 or AXI model meanwhile stalls one channel, or both
response channels, for random stretches. Each run ends with two device
releases. The second one must complete without error and L2 must then equal
the model for every byte the tile stored. When no L2 fault was injected,
ERR_STATUS must also equal the scoreboard's error bits. A request left open
for more than ``+age`` cycles, or offered and not accepted for that long,
ends the run as a hang and names the request.

================= ======= =====================================================
knob              default meaning
================= ======= =====================================================
``ops``           600     requests per phase
``phases``        1       phases, each followed by a live carve-out when
                          ``recarve`` is set
``ways``          seed    carve-out at the start (1 + seed mod 6 when not given)
``tile_rst``      0       one ``rst_n`` pulse per phase, then a new carve-out
``l2_rst``        0       ``l2_rst_n`` pulses per phase
``spad_pct``      20      lanes in the scratchpad
``store_pct``     40      stores among loads and stores
``fence_pct``     5       fences, of random kind and scope
``amo_pct``       0       atomics, half tile scope, 1 in 40 with a bad code
``vt_pct``        3       other-tile writes per request
``err_pct``       0       lanes misaligned or beyond the scratchpad
``lanes``         32      most lanes per request
``one_bank_pct``  10      requests with every lane on one word position
``strobe_pct``    10      lanes with a random strobe
``sets``          6       sets of the cacheable footprint, from ``first_set`` (40)
``tags``          6       tags of the cacheable footprint
``rd_min/max``    5, 80   READ or AR latency
``wr_min/max``    10, 80  WRITE acknowledgment or B latency
``ready_pct``     70      request (or AW, W, AR) ready probability
``gap_pct``       10      response gap probability
``req_gap_pct``   30      idle cycles of the access driver
``rd_err_pct``    0       failed reads (and ``wr_``, ``amo_``, ``fence_``)
``stall_pct``     0       chance per 100 cycles of a stall of up to
                          ``stall_max`` (1000) cycles
``bound``         0       judge fence latencies (below)
``age``           40000   hang limit in cycles
================= ======= =====================================================

A live carve-out holds the driver while CARVE is written, so every request
accepted afterwards belongs to the new map. Requests offered while it runs
must wait at the port, and when the way count changed, every byte stored
before the write must be in L2 at CARVE_DONE. A tile reset holds the driver
until the L2 side has no request from before the reset, then carves again.
The tile and L2 reset pulses of a phase are timed independently and may
overlap, and each holds its own reset low for 4 to 8 cycles.

With ``+bound=1`` every fence is offered alone, after every older request has
been answered and the port has been idle for 40 cycles. An acquire of cluster
scope or wider must then answer within 264 cycles, which is the 260 cycles of
a pending sweep and the 4-cycle response. A cluster or device
release of the training top must complete within 2 x occupancy + 72 cycles
of its acceptance.
The occupancy is the larger of STATUS[22:16] read just before the release
is offered and the same field read just after its acceptance plus 2, because
the engine may claim two lines in the cycles that read takes. The bound mode
caps the READ latency at 60 cycles and sets a 60-cycle write acknowledgment,
full readiness and no stall, fault or reset. ``+bound=2`` waits only for the
40 idle cycles, so older loads and stores may still wait on L2 while the
release is judged. A release over its bound is printed with its figure and
counted as a missed round.

``dv/stress.sh`` draws the knobs of each run from the sweep seed and the run
number, builds both tops in ``build/stress`` when they are missing, runs
``JOBS`` simulations at a time (2 by default) and writes
``runs.<seed>.txt``, ``results.<seed>.txt`` and one log per run. The runs of
a sweep alternate between the tops, and each run has a watchdog of 4,000,000
cycles and a wall-clock limit of ``TIMEOUT`` seconds (900 by default), both
reported as a time-out. ``TIMEOUT=240 sh dv/stress.sh 120 5`` repeats sweep 5,
and any single run is repeated by starting the top's simulation with the
plusargs of its line in ``runs.<seed>.txt``.

The lines below keep a varied share of the sweep in ``make test``. Each
passes and ran in at most 9 s with coverage on.

============================ ====================================================================================
line                         mix
============================ ====================================================================================
*training*                  
``stress_carve_atomics``     fence bounds judged over three phases with live carve-outs, 20 % atomics
``stress_bound_wide``        fence bounds judged, 32 lanes, 16 tags on six sets, fast L2
``stress_resets_fences``     tile and L2 resets, one request in five a fence
``stress_bound_one_set``     fence bounds judged, one way, one set, 90 % stores, 20 % atomics
``stress_slow_errors``       READ 100 to 400 cycles, read and write errors, 32 lanes
``stress_l2_reset_stalls``   an L2 reset, stalls of up to 3000 cycles, single-lane requests
``stress_evictions``         six ways, two sets, sixteen tags, atomics and L2 errors
``stress_one_set_stores``    one set, 90 % stores, 20 % atomics, one-bank requests, an L2 reset
*inference*                 
``stress_carve_slow_writes`` live carve-out, slow READs, failed writes
``stress_l2_resets``         two L2 resets with stalls, slow READs
``stress_bound_one_lane``    fence bounds judged, one way, single-lane one-bank requests
``stress_tile_reset_errors`` a tile reset and a carve-out with read and write errors
``stress_one_set_slow``      one set, eight tags, slow READs, 32 lanes
``stress_carve_atomics``     live carve-outs, 20 % atomics (errors on the cache), two L2 resets
``stress_bound_carve``       fence bounds judged over three phases with carve-outs
``stress_tile_reset_stores`` a tile reset in each of three phases, 90 % stores
============================ ====================================================================================

Results
~~~~~~~

The sweeps below are the 1,020 runs of ``dv/stress.sh`` that are kept as
the stress result. They ran on the RTL of commit 5104d37, which has the claim
of a pending frame, the fence acceptance rule and the far-atomic ordering of
this tree but not the release wait of commit 29dbf6e or the fence response
order of commit ffa42de (sweeps 7 and 8 below), with ``JOBS=2`` and the
default time-out (240 s for sweep 5).
Sweeps 2 and 3 are the first 171 and 29 runs of their seeds. Every sweep ran
twice on that RTL, first with the testbench of the same commit and then with
the testbench of commit 5105f7e, which fixes the two testbench faults the
first pass found. The knobs of each run are the same in both passes, except
that the second pass judged the releases of the lines with ``+bound=2``
from the moment their older loads had sent their READs, through a knob
since removed. For those lines the second pass is no result for the
release bound, which is judged from acceptance.

===== ===== ======== ========= =========== =========== ===========
sweep runs  training inference first pass  second pass longest run
                                passed      passed
===== ===== ======== ========= =========== =========== ===========
1     300   150      150       300         300         29 s
2     171   86       85        170         171         47 s
3     29    15       14        29          29          17 s
4     400   200      200       397         400         64 s
5     120   60       60        119         120         24 s
all   1,020 511      509       1,015       1,020
===== ===== ======== ========= =========== =========== ===========

Run times are wall-clock times of the second pass, taken while a layout
ran on the other cores.

Two later sweeps passed every run. Sweep 7 (60 runs, 30 on each top,
``sh dv/stress.sh 60 7``) ran on the RTL of commit 29dbf6e, which has the
empty beat and the release wait that lets fills and load replays pass, with
the testbench of that time. That testbench still judged ``+bound=2`` lines
from the later moment, so those lines are no result for the release bound.
Sweep 8 (40 runs, 20 on each top, ``sh dv/stress.sh 40 8``) ran on commit
ffa42de, which also puts the fence response op first in its class, with
every release judged from acceptance.

No run of the second pass failed, hung or timed out, and none lost or
duplicated a response or returned data that the reference model refuses.
Of the five failures of the first pass, three were missed release bounds
and two were testbench faults:

- Runs 56 of sweep 5 and 144 and 274 of sweep 4 (training, ``+bound=2``)
  missed the release bound from acceptance while older loads still had
  READs to send. They are missed targets. From the moment those loads had
  sent their READs they took 67 cycles against 84 (run 56 of sweep 5) and
  68 against 78 (run 144 of sweep 4).
- In run 233 of sweep 4 (inference), a load lane was answered with an error
  after it parked on a failed read whose R beats had been held back for
  about 1,500 cycles. The AXI model opened the failed-fill window when it
  performed the read rather than at its response. Both L2 models now open
  it at the last response beat of a failed read.
- Run 3 of sweep 2 (inference) hung after an ``l2_rst_n`` pulse of one
  cycle, which the interface does not allow. The end of an overlapping tile
  reset pulse had raised both resets. Each pulse now raises only the reset
  it lowered, and the run passes with both pulses at full length.

Each failure is kept as a directed line. ``stress_release_older_loads``
(training list) holds run 144 of sweep 4 and is a known failure.
``stress_failed_fill_stall`` (inference list) holds run 233 of sweep 4 and
``stress_overlap_resets`` (inference list) run 3 of sweep 2, and both pass.

Earlier runs of the same seeds on the RTL before the changes of commit
5104d37 to the claim, fence and atomic rules are listed below. Sweeps 1 and
2 ran while the testbench was still being corrected, and the failures they
found in the testbench and the reference model were fixed before sweep 3. Sweep 1
was then drawn without the reset knobs, which its rerun has, and judged
releases against 200 cycles only. Sweep 2 ran with a watchdog of 400,000
cycles. Sweeps 1 to 3 ran on the RTL before the parked-store acquire wait,
sweep 4 on the RTL with it, and sweep 5 on the RTL with the fence hold after
an acquire.

===== ==== ==== ==== ==========================================================
sweep runs pass fail failures by cause
===== ==== ==== ==== ==========================================================
1     300  266  34   20 ``a_acquire_fair``, 3 releases past the bound behind
                     parked groups, 3 FENCE acquire errors reported by a later
                     system release (since specified and checked), 1 acquire
                     behind a store waiting in issue (outside the bound's
                     condition), 7 testbench or model faults since fixed
2     171  160  11   6 ``a_acquire_fair``, 2 releases behind set-parked loads,
                     2 testbench faults after a tile reset since fixed, 1 run
                     past the 400,000-cycle watchdog (slow L2, no hang)
3     29   28   1    1 release behind set-parked loads (``+bound=2``), stopped
                     to move to the merged tree
4     400  382  18   14 ``a_acquire_fair``, 2 releases behind a dirty line whose
                     fill is in flight and 1 behind set-parked loads (all
                     ``+bound=2``), 1 FENCE error after an ``l2_rst_n`` pulse
                     that the scoreboard refused, since allowed
5     120  119  1    1 release past the bound with ``+bound=2``, not traced
===== ==== ==== ==== ==========================================================

No run of those sweeps hung, lost or duplicated a response, or returned
data that the reference model refuses. ``stress_acquire_fair`` (both lists)
holds the back-to-back acquires that broke ``a_acquire_fair`` in sweeps 1
to 4 and passes since the arbiter holds a fence at the port after an
acquire. ``stress_fence_err_acquire`` holds the late FENCE error and
passes. ``stress_release_pending_dirty`` (training list) holds a release
behind a dirty line whose fill is in flight and passes from acceptance
since such a line is claimed while its READ is outstanding.
``stress_release_set_park`` (training list) holds releases behind loads
parked on a set and is a known failure.

Release bound
-------------

Every test of the training top that times a release judges the release
bound (interface specification, Fences) from the release's acceptance, in
cycle 0, to its response beat, against 2 x occupancy + 72 cycles. The
occupancy is STATUS[22:16] read before the release is offered (the stress
test also reads it after acceptance, as above). Each judged release prints a ``MEASURE`` line with its
figure and limit, and a miss is counted while the test goes on. Some tests
also print the time from a later moment as a ``MEASURE`` line with no
limit, for information only: from the moment every older load group has
sent its READ and every older store has been performed (names ending in
``_from_moment``), from the READ of an epoch-1 load, or from the answer of
an older far atomic. The testbench takes that moment at the ports once the
older lanes are answered. A store lane counts at its answer, and the lanes
of a load on one line count at the newest READ of that line accepted
between the load's acceptance and their answer. The inference build has no
FIFO and no release bound, so its release tests check order, errors and
data only.

Known failures
--------------

``dv/tests/known_fail.txt`` holds one line per known failure, the run name
followed by the exact failure line that its log must show. A listed run is
reported as a known failure (XFAIL) only when its log shows ``TEST
FAILED``, which is printed only once the test has run to its end, the
listed line is its only ``FAIL`` line, and the log has no
``%Error``, ``%Fatal``, ``Assertion failed``, ``MISSED``, watchdog or
time-out. Any other end of a listed run fails the suite, and so do a listed
run that passes and a listed name that is not a run. A release test can
therefore be a known failure only through its release bound, and a data,
scoreboard, L2 or liveness failure in it fails ``make test``.

The tests that hold a WRITE in the write-back buffer (``model_c1``,
``model_c3``, ``dr8_evict_reload``) find the WRITE offered to L2 ahead of
the READ that evicted it, so READ F cannot return while WRITE D waits at
the port. They check the order and the data in that case.

Measured figures
----------------

Cycles are counted as in the interface specification, with the request
accepted in cycle 0. Release times count from the release's acceptance.
The figures are those printed by ``make test`` on the training top.

=================================== ======== =======
figure                              measured limit
=================================== ======== =======
load hit response                   4        4
scratchpad hit response             4        4
32 lanes on one bank (load, store)  35       36
one bank, fills arriving            35       36
one bank store, FIFO full at offer  35       36
one bank, tries returned (hits)     35       36
release, 8 dirty lines              82       88
release, 16 dirty lines             98       104
release, 32 dirty lines             130      136
release, 48 dirty lines             162      168
release, FIFO full (63 after the    192      198
early write-back)
release, full, 1 miss in flight     192      198
release, full, 8 misses in flight   192      198
release, full, 32 misses in flight  192      198
release, full, behind a load        192      198
request still issuing (1, 8 and 32
misses)
release, one dirty line, READ sent  73       74
just before it
release, full, 8 oldest lines       192      198
pending on fills in flight
release after acquire, miss,        249      198
acquire, full (missed)
release with held evictions, full   299      198
(missed)
release while an epoch-1 load waits 96       74
to re-request a dirty line (missed)
release after a far atomic answered 305      72
300 cycles after it is accepted,
FIFO empty (missed)
release with four held evicted      188      80
lines, both halves dirty, 4 lines
(missed)
same, 44 lines (missed)             268      160
same, 44 lines, 16 epoch-1 loads    298      160
(missed)
release with held lines, 63 (early  315      198
write-back), 8 epoch-1 loads
(missed)
release, 63 lines, 32 of them both  216      198
halves, 32 misses sent just before
it (missed)
same, L2 answering WRITE_ACKs first 194      198
load after an acquire in T          3        3
same, 16 misses in flight           3        3
same, 32 misses in flight           3        3
same, fill staged around it         3        3
same, park pool full                3        3
same, replay train ready            3        3
same, behind a store waiting for a  3        3
payload slot or buffer entry, or a
far atomic
same, fill or load replay in the    3        3
idle D cycle behind three evicting
groups
tile acquire, claim and two fills   3        3
waiting
its hit response after acceptance   4        4
acquire response                    4        4
load in T, sweep pending            253      260
same, 32 misses in flight           253      260
load at D, wraparound under load    258      260
streaming misses, % of L2 port      94       90 (min)
first access after ``rst_n``        cycle 0  cycle 0
=================================== ======== =======

A release offered behind a load request still issuing its groups waits at
the port until that request has left D, and its count starts at its
acceptance like any other.

Coverage
--------

``make coverage`` (``dv/coverage.sh``) reads the coverage databases of the
run that ``make test`` makes. Every bench of that run is built with
Verilator line coverage (``--coverage-line``) and user coverage
(``--coverage-user``) as well as assertions, and every run writes its own
database, which ``make coverage`` merges with ``verilator_coverage``.
Only files under ``rtl/`` are counted. A line is covered when any run
executes it. A branch is an arm of an ``if``, a ``case`` or a conditional
operator as Verilator records it, and it is counted once in every
hierarchy that elaborates its module (unit bench, training top, inference
top), so an arm that one build cannot reach, such as the system FENCE
states in the inference build, is a miss in that build.

The target fails below 90 % of lines or of branches, when any run, known
failures included, left no database, when a line of the merged report
cannot be parsed, when a waiver is not a ``default`` arm or cannot be
parsed, and when a cover point has no hit. A known failure runs to its end
and writes its database like a passing run. A failing test fails ``make
test``, not this target. The
per-file table, the cover point counts and the merged database are left in
``build/cov``.

Cover points
~~~~~~~~~~~~

Each cover point is a ``cover property`` or a covergroup bin in a checker
``dv/sva/spw_cover_<unit>.sv`` bound into its unit. A checker counts only
after its unit has seen a reset edge, because flops start from random
state. Counts are summed over both tops and every run. The test named is
one that hits the point in the last run of ``make coverage``.

================================================= ====================== ================= =============================================
point                                             where written          covers            hit by
================================================= ====================== ================= =============================================
``acquire_fill_in_flight``                        ``spw_cover_mshr``     corner case       ``litmus_mp`` (training)
``epoch_wrap_during_sweep``                       ``spw_cover_fence``    corner case       ``epoch_wrap_sweep_load`` (training)
``store_to_draining_line``                        ``spw_cover_wb``       corner case       ``cov_store_during_write_back`` (training)
``far_atomic_partly_dirty``                       ``spw_cover_wb``       corner case       ``amo_far_dirty`` (training)
``carve_with_dirty_lines``                        ``spw_cover_core``     corner case       ``carve_dirty`` (training)
``reset_under_traffic``                           ``spw_cover_core``     corner case       ``rst_tile_mid`` (training)
``dr1_full_fifo_oldest_pending``                  ``spw_cover_core``     DR-1              ``dr1_pending_oldest`` (training)
``dr2_release_full_fifo_misses``                  ``spw_cover_core``     DR-2              ``release_bound`` (training)
``dr3_read_staging_full``                         ``spw_cover_axi_port`` DR-3              ``axi_read_err`` (inference)
``dr4_tile_reset_write_begun``                    ``spw_cover_axi_port`` DR-4              ``rst_tile_mid`` (inference)
``dr5_sweep_first_with_misses``                   ``spw_cover_fence``    DR-5              ``epoch_wrap_sweep_load`` (training)
``dr6_store_waits_admission``                     ``spw_cover_core``     DR-6              ``dr6_one_bank_store_full_fifo`` (training)
``dr8_read_held_by_write``                        ``spw_cover_mshr``     DR-8              ``amo_mixed`` (training)
``dr9_acquire_over_set_park``                     ``spw_cover_mshr``     DR-9              ``dr9_mp_park`` (training)
``dr10_claim_meets_pending``                      ``spw_cover_wb``       DR-10             ``dr10_claim_meets_miss`` (training)
``dr11_fill_during_request``                      ``spw_cover_core``     DR-11             ``acquire_bound`` (training)
``dr41_read_behind_full_queue``                   ``spw_cover_core``     DR-41             ``acquire_queue_fill_sweep`` (training)
``r2_1_write_held_for_older_load``                ``spw_cover_wb``       R2-1              ``litmus_mp`` (training)
``r2_2_set_park_all_mshrs_taken``                 ``spw_cover_mshr``     R2-2              ``model_c13_set_park_mshr_credit`` (training)
``r2_3_store_parks_across_acquire``               ``spw_cover_mshr``     R2-3              ``model_c5_parked_store_replay`` (training)
``r2_4_release_waits_read``                       ``spw_cover_fence``    R2-4              ``random_fences`` (inference)
``r2_5_atomic_held_for_older_load``               ``spw_cover_amo``      R2-5              ``cov_atomic_behind_old_load`` (training)
``r2_6_reset_with_write_offered``                 ``spw_cover_core``     R2-6              ``rst_tile_mid`` (inference)
``fifo_full``                                     ``spw_cover_core``     full queue        ``release_bound`` (training)
``fifo_early_writeback``                          ``spw_cover_core``     full queue        ``release_bound`` (training)
``all_mshrs_busy``                                ``spw_cover_mshr``     full queue        ``streaming_misses`` (training)
``park_pool_full``                                ``spw_cover_mshr``     full queue        ``cov_park_pool_full`` (training)
``payload_slots_full``                            ``spw_cover_mshr``     full queue        ``amo_mixed`` (training)
``write_queue_full_cg`` (16 bins)                 ``spw_cover_core``     full queue        ``cov_bank_queues_full`` (training)
``write_back_buffer_full``                        ``spw_cover_wb``       full queue        ``release_dirty`` (training)
``write_through_buffer_full``                     ``spw_cover_wt``       full queue        ``random_mixed_1`` (inference)
``axi_write_queue_full``                          ``spw_cover_axi_port`` full queue        ``random_mixed_1`` (inference)
``far_atomics_all_outstanding``                   ``spw_cover_amo``      full queue        ``amo_far_many`` (training)
``sweep_while_acquire_waits``                     ``spw_cover_fence``    fences            ``model_c6_floor_sweep`` (training)
``acquire_at_floor``                              ``spw_cover_fence``    fences            ``model_c6_floor_sweep`` (training)
``epoch_wrap``                                    ``spw_cover_fence``    fences            ``epoch_wrap_sweep_load`` (training)
``release_misses_in_flight``                      ``spw_cover_fence``    fences            ``release_bound`` (training)
``release_behind_request_in_d``                   ``spw_cover_fe``       fences            ``release_bound`` (training)
``response_after_partial``                        ``spw_cover_port``     ports and parking ``random_mixed_1`` (training)
``read_answered_out_of_order``                    ``spw_cover_l2_port``  ports and parking ``random_mixed_1`` (training)
``read_data_gap``                                 ``spw_cover_l2_port``  ports and parking ``random_mixed_1`` (training)
``l2_ready_low_write_waiting``                    ``spw_cover_l2_port``  ports and parking ``random_mixed_1`` (training)
``store_parked_on_fill``                          ``spw_cover_mshr``     ports and parking ``store_fill_in_flight`` (training)
``load_parked_on_set``                            ``spw_cover_mshr``     ports and parking ``set_all_pending`` (training)
``load_try_returned``                             ``spw_cover_core``     load try          ``dr14_try_then_release`` (training)
``lane_error_after_failed_read``                  ``spw_cover_core``     ports and parking ``err_l2`` (training)
``tile_reset_alone_l2_busy``                      ``spw_cover_l2_port``  reset             ``rst_tile_mid`` (training)
``l2_reset_alone_l2_busy``                        ``spw_cover_l2_port``  reset             ``rst_l2_mid`` (training)
``tile_reset_alone_axi_busy``                     ``spw_cover_axi_port`` reset             ``rst_tile_mid`` (inference)
``l2_reset_alone_axi_busy``                       ``spw_cover_axi_port`` reset             ``rst_l2_mid`` (inference)
``access_first_cycle_after_tile_reset``           ``spw_cover_port``     reset             ``reset_first_cycle`` (training)
``access_first_cycle_after_l2_reset``             ``spw_cover_port``     reset             ``reset_first_cycle`` (training)
================================================= ====================== ================= =============================================

DR-7 (the fp32 add stage) is a timing case with no state of its own, so it
has no cover point; ``amo_same_word`` runs fp32 adds back to back on one
word. R2-6 is covered as a reset while the core offers a WRITE, but
zero-delay simulation clears every flop together, so a partly cleared
request is not shown.

Exclusions
~~~~~~~~~~

No RTL file carries a coverage pragma. Exclusions are ``coverage_off``
lines in ``dv/coverage_waivers.vlt``, which the target passes to Verilator.
The target fails when a waived line is not a ``default`` arm, so a waiver
left behind by an edit of its file is caught.

=================== ===== ==========================================================
file                line  reason
=================== ===== ==========================================================
``rtl/spw_fence.v`` 303   ``default`` arm of the release state case, reached only by
                          an unused encoding of a reset register
``rtl/spw_fence.v`` 465   ``default`` arm of the carve-out state case, reached only
                          by an unused encoding of a reset register
=================== ===== ==========================================================

Measured coverage
~~~~~~~~~~~~~~~~~

The figures below are those printed by ``make coverage`` in the two-core
run of commit 209e061 (Run time), with 161 runs passing and two known
failures run. The run of commit c967b48 gave 100.0 % of lines and 98.1 % of
branches.

========================== ====== ======= ======== ========
file                        lines  line % branches branch %
========================== ====== ======= ======== ========
``rtl/spw_amo.v``             190   100.0      476     92.2
``rtl/spw_amo_alu.v``          81   100.0      351     96.3
``rtl/spw_axi_port.v``        111   100.0      278     97.5
``rtl/spw_bank.v``             79   100.0      315    100.0
``rtl/spw_fe.v``              238   100.0      894    100.0
``rtl/spw_fence.v``           127   100.0      492     92.7
``rtl/spw_fill_stage.v``       23   100.0       87    100.0
``rtl/spw_l2_mux.v``           69   100.0      180     99.4
``rtl/spw_l2_port.v``          52   100.0       24    100.0
``rtl/spw_mshr.v``            214   100.0      837     99.9
``rtl/spw_park_pool.v``       178   100.0      681     99.7
``rtl/spw_plru.v``              2   100.0       12    100.0
``rtl/spw_regs.v``             61   100.0      150     99.3
``rtl/spw_rst_sync.v``          9   100.0       30    100.0
``rtl/spw_sram_1r1w.v``         5   100.0       56    100.0
``rtl/spw_sram_1rw_be.v``       8   100.0       39    100.0
``rtl/spw_tag_arb.v``         219   100.0      598     97.8
``rtl/spw_tag_pipe.v``        156   100.0      414     95.7
``rtl/spw_tag_store.v``        19   100.0       56    100.0
``rtl/spw_wb.v``              182   100.0      480     99.6
``rtl/spw_write_hold.v``       16   100.0       69    100.0
``rtl/spw_wt.v``              150   100.0      111    100.0
``rtl/spw_xbar.v``             21   100.0       81    100.0
total                        2210   100.0     6711     98.0
========================== ====== ======= ======== ========

Every line of ``rtl/`` is reached, apart from the two waived default arms.
Most of the missed branches are arms
that one build or one bench cannot reach, such as the far atomic paths in
the inference build and the system FENCE states in the inference build and
the write-back unit bench. Several fp32 arms of ``spw_amo_alu`` (operand
order, overflow, underflow) are reached in its unit bench but not through
either top.

The target builds and runs nothing of its own, so its time is that of the
merge (see Continuous integration).

Continuous integration
----------------------

``.ci/run`` installs the tools and then starts the checks as parallel jobs,
each with its own log in ``build/ci``: ``make lint``, ``make elab``, ``make
formal``, and ``make test`` followed by ``make coverage`` and ``make
mutants`` side by side. When every job has ended, it prints the logs in
turn with the test log last, so that its closing line ``N passed, N
failed`` is the last line of the run, and it fails when any check failed.
``JOBS`` is the number of cores for the proofs, the test run and the
mutants, so the jobs share the machine.

``make test``, ``make coverage`` and ``make mutants`` read one run of every
test (``dv/run_tests.sh suite``). It builds each bench once, with
assertions and coverage, runs every unit bench and every line of both
lists once, and writes ``build/test/results.txt`` with each run's verdict,
wall time and length in cycles. The Makefile repeats the run only when a
file under ``rtl/``, ``dv/tb``, ``dv/sva``, ``dv/unit``, ``dv/model`` or
``dv/tests``, ``dv/sim.f``, the coverage waivers or the script itself has
changed since. Builds and runs form one make graph, so a bench's tests
start as soon as the bench is built. The runs start longest first by the
times of the previous run in the same build folder, or in list order on a
first run, which starts the unit benches first and with them the long
front-end build. Every compile goes through ccache (``build/ccache``), and
the mutant builds then reuse the compiled files of the unmodified benches.
``make test`` prints the five longest runs.

The bank array bench is built twice. ``unit_bank_array`` uses the
behavioural RAM models, and ``unit_bank_array_macros`` is built from
``dv/unit/bank_array/files_macros.f``, which defines ``SPW_SRAM_MACROS`` and
adds models of the ASAP7 macros, so the same checks also run on the macro
mapping of the wrappers. Both builds check ``spw_sram_1r1w`` at these
shapes against a reference array, with at least 1,000 checked reads each:

=========== ================================================ ================================
rows x bits stands for                                       macro mapping
=========== ================================================ ================================
256 x 192   the tag state                                    128-row tiles, two row blocks
64 x 198    the park pool depth at ``SPW_INFO_W`` bits,      64-row tiles
            narrower than the 223 of the shipped RAM
16 x 223    the park RAM of the reduced ``spw_mshr`` layout  32x46 tiles, upper row bit tied
                                                             low
32 x 46     the narrow tile alone                            one 32x46 tile
=========== ================================================ ================================

The second build came after the timing below and is not part of it.

Where the time goes
~~~~~~~~~~~~~~~~~~~

These figures were measured by hand outside make. The builds and runs of
the test run were timed on the RTL and tests of commit 797bb89, with the
flags of the shared run, on two cores with the other six loaded by other
work.

=============================================== ============= ===========
step                                            wall time     peak memory
=============================================== ============= ===========
front-end unit bench build (``unit_fe``)        620 s         4.1 GB
inference top build                             258 s         1.6 GB
training top build                              202 s         1.7 GB
other five unit bench builds                    9 to 38 s     0.5 GB
163 runs, in sum                                322 s
longest run (``infer_litmus_mp``)               29 s
=============================================== ============= ===========

123 of the 163 runs end within 2 s, and only 9 take longer than 8 s. The
time of ``make test`` and of the former second pass of ``make coverage``
went to the builds, which is why one run now serves both targets. The
front-end bench takes longest because its testbench process compiles as
one coroutine of about 97,000 lines of C++, which Verilator cannot split
(``--output-split-cfuncs`` leaves it whole). At ``-O0`` that file still
took 371 s on a loaded core, so the bench keeps the common flags. No test
was shortened, because none is long enough to matter.

Run time
~~~~~~~~

``.ci/run`` was timed on a fresh clone of the branch, with an empty
``HOME`` and no other environment. The two-core run was pinned with
``taskset -c 0,1``, and the other six cores of the machine ran other
builds and a layout run at the same time.

========== ========== ========== =============== =====================================
cores      commit     date       time            note
========== ========== ========== =============== =====================================
2          209e061    2026-12-20 50 min 42 s     every check passed, machine shared
8          0194fb3    2026-12-21 19 min 10 s     every check passed, machine idle
8          49d8a48    2026-12-21 25 min 38 s     every check passed, machine shared
8          c967b48    2026-12-21 39 min 39 s     every check passed, machine shared
8          56a8980    2026-12-21 101 min 44 s    ``make formal`` failed on time-outs,
                                                 machine shared with five layouts
8          e530995    2026-12-22 23 min 30 s     every check passed, beside one
                                                 layout at the lowest priority
8          dcf24bd    2026-12-22 19 min 58 s     every check passed, machine idle
8          6a0a1f5    2026-12-22 46 min 10 s     every check passed, beside two
                                                 layouts, at nice 5
8          707fb85    2027-01-04 57 min 44 s     every check passed, beside two
                                                 layouts, at nice 5
========== ========== ========== =============== =====================================

The RTL and testbench of dcf24bd are those of commit e530995.

The table below gives, for each run, the time at which each job ended,
counted from the start of the checks, and its verdict. A cell without a
verdict had none recorded, and the job end times of the run on e530995
were not recorded.

.. list-table::
   :header-rows: 1
   :widths: 10 10 10 17 19 17 17

   * - commit
     - lint
     - elab
     - formal
     - test (the shared run)
     - coverage
     - mutants
   * - 209e061
     - 71 s, clean
     - 113 s, clean
     - 422 s, 13 of 13 proofs
     - 1,214 s, 161 passed, 2 known failures
     - 1,220 s, 100.0 % lines, 98.0 % branches
     - 3,042 s, 38 killed, 1 waived
   * - 0194fb3
     - 43 s, passed
     - 66 s, passed
     - 195 s, passed
     - 525 s, 180 tests, passed
     - 531 s, 100.0 % lines, 98.1 % branches
     - 1,150 s, 39 rows, 38 killed, row 6 proved equivalent
   * - 49d8a48
     - 103 s, passed
     - 151 s, passed
     - 486 s, 17 proofs, passed
     - 813 s, 185 tests, 2 known failures
     - 819 s, 100.0 % lines, 98.1 % branches
     - 1,538 s, 39 rows, 38 killed, row 6 proved equivalent
   * - c967b48
     - 120 s, passed
     - 197 s, passed
     - 639 s, 17 proofs, passed
     - 1,055 s, 191 tests, 8 known failures
     - 1,066 s, 100.0 % lines, 98.1 % branches
     - 2,379 s, 39 rows, 38 killed, row 6 proved equivalent
   * - 56a8980
     - 517 s
     - 743 s
     - 1,878 s, failed on time-outs
     - 3,130 s, 191 passed, 8 known failures
     - 3,151 s
     - 6,104 s, 38 killed, row 6 proved equivalent
   * - e530995
     - passed
     - passed
     - passed
     - passed
     - passed
     - passed
   * - dcf24bd
     - 65 s, passed
     - 86 s, passed
     - 274 s, 17 of 17 runs
     - 593 s, 191 passed, the 8 known failures
     - 602 s, passed
     - 1,197 s, passed
   * - 6a0a1f5
     - 222 s, passed
     - 297 s, passed
     - 1,107 s, 17 of 17 runs
     - 1,569 s, 196 passed, the 9 known failures
     - 1,582 s, 100.0 % lines, 98.1 % branches
     - 2,770 s, 38 killed, row 6 proved equivalent
   * - 707fb85
     - 174 s, passed
     - 252 s, passed
     - 851 s, 17 of 17 runs
     - 1,489 s, 196 passed, the 9 known failures
     - 1,513 s, 100.0 % lines, 98.1 % branches
     - 3,464 s, 38 killed, row 6 proved equivalent

The run on dcf24bd had an otherwise idle machine to itself. The run on
6a0a1f5 shared it with two unit layouts on two threads each, and the run
on 707fb85 with two on three threads each. The runs on
49d8a48 and c967b48 shared the machine with a layout run on five and on
four cores. The run on 56a8980, with the RTL and testbench of fb9c005,
shared it with five unit layouts on two threads each and two top
syntheses. Five MSHR proofs (``mshr_claim``, ``mshr_credit``,
``mshr_order``, ``mshr_park`` and ``mshr_set_park``) reached the 1,800 s
time-out there, so the run failed. ``make formal JOBS=3`` in the same clone
afterwards, beside three layouts, passed all 17 runs in 851 s, the slowest
``mshr_claim`` in 406 s.

In the two-core run the mutants took 1,827 s, two rows at a time, and
eight of them rebuilt a whole top (see the mutation testing document). CI
aims at half an hour for a run.

The two-core run had 13 proofs, against the 17 runs of ``make formal`` now
(Formal proofs, Results).
