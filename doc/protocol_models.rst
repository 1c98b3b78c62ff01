Protocol models
===============

The ordering and replay rules of the tag pipeline, MSHR file, write-back
engine and fence unit are checked by two Murphi models in ``model/``.
Ordering rules 1 to 4 and decisions (a) to (d) are those of the
microarchitecture specification, Ordering rules. The
message model (``spw_msg.m``) covers two tiles and the shared L2 at the level
of requests and responses. The pipeline model (``spw_pipe.m``) covers the D
and T stages of one tile cycle by cycle. Both are checked exhaustively with
rumur, and ``make model`` builds and runs them. A run passes when its
verifier exits with status 0, which means that every invariant and assertion
holds, no deadlock was found and the liveness property holds from every
reachable state.

Both models choose a short program per tile in their start state. When every
program has finished and the block is idle, the model starts again from
reset, so a state with nothing left to do is never reported as a deadlock and
the liveness property reads "the programs can always complete".

Message model
-------------

Each tile has its own tag state, MSHRs with park lists, dirty FIFO,
write-back buffer, epoch counter with floor and sweep, and a request queue
to L2. L2 performs a tile's requests to one line in the order it accepted
them and may perform requests to different lines in any order. Responses
may arrive in any order. A READ, WRITE, DATA or ACK that the receiving state
does not expect is an error.

A whole group goes through T in one step. A load or store takes its credits
at D (park entry, write-back buffer entry, and an MSHR for a load or a FIFO
slot for a store) and issues only when they are free. A set-parked group
keeps its MSHR or FIFO credit and its write-back buffer credit, and a store
parked on an MSHR keeps its FIFO credit.

The write-back engine claims the oldest line during a release, while the
FIFO is full and while a store waits for room. With a one-entry FIFO the
engine may therefore claim at any time a line is enqueued. A claim, a fill
and each replay or MSHR release are separate steps, so a claim can land
between any two of them.

.. list-table:: Message model size
   :header-rows: 1

   * - item
     - size
   * - tiles
     - 2
   * - lines
     - 3 (D, F and X), one byte each
   * - sets and ways
     - 2 sets of 2 ways, 1 or 2 ways carved out per program
   * - MSHRs, park entries
     - 3, 3 per tile
   * - dirty FIFO, write-back buffer
     - 1, 2 per tile
   * - request queue to L2
     - 4 per tile
   * - epoch counter
     - 2 bits (wraps at 4)

Tile 0 is the producer and tile 1 the consumer in every program. Each
program checks one outcome.

.. list-table:: Message model programs
   :header-rows: 1

   * - program
     - producer
     - consumer
     - ways, sets
   * - 0
     - st D=1, release, st F=1, release
     - ld D, ld F, acquire, ld D
     - 1 way, D and F in one set
   * - 1
     - st D=1, ld F, ld D, release, st F=1, release
     - ld F, acquire, ld D
     - 1 way, D and F in one set
   * - 2
     - st D=1, ld F, ld D, acquire, st D=2, release, st F=1, release
     - ld F, acquire, ld D
     - 1 way, D and F in one set
   * - 3
     - st D=1, release, st F=1, release
     - ld X, ld F, acquire, ld D
     - 1 way, F and X in set 0, D in set 1
   * - 4
     - st D=1, release, st F=1, release
     - ld D, ld F, acquire (4 times), ld D
     - 2 ways, D and F in one set
   * - 5
     - ld X, ld D, acquire, st D=1, ld D, acquire, release
     - none
     - 1 way, F and X in set 0, D in set 1
   * - 6
     - ld D, st D=1, ld D, release, st F=1, release
     - ld F, acquire, ld D
     - 1 way, D and F in one set

Releases and acquires are at device scope. Program 5 reaches the claim of a
pending frame whose READ is unsent (DR-25). The first ld D sends its READ,
and st D=1 and the second ld D park on its MSHR. After the fill the second
ld D re-requests D at epoch 1, and rule 3 can hold that READ behind ld X.
The program needs a third MSHR, because the second ld D takes its credit at
D while ld X and ld D still hold theirs, and its consumer is idle to keep
the state count down. Program 6 reaches the claim of a frame that stays
pending only for its replays (DR-24).

Pipeline model
--------------

The pipeline model holds one tile with one set. Each step of the ``clock``
rule runs the op in T and then grants the tag slot at D, so the grant sees
T's tag write as the forward path gives it. The slot goes, in order, to the
sweep while an acquire waits on it, to ops that were ready when the request
in D was accepted, to the request in D, to ops that became ready later, and
to the background sweep. Within one class the order is fill, replay,
set-parked replay, claim. Credits are reserved at D and returned or used at
T. L2 is an in-order queue with a one-line fill staging buffer, and another
tile may write byte group 1 of lines H and C through L2 at any time. The
write-back engine may ask for an early claim of its oldest line at any time.

Byte group 0 of each line is written only by this tile and byte group 1 only
by the other tile, so the dirty mask has one bit per frame and a fill merges
under it.

A load in D that lacks any of its MSHR, park entry and write-back buffer
credits issues once as a try and takes only the credits that are free. D
waits instead while a fill is staged for an MSHR with nothing parked on it.
At T the try proceeds as an ordinary load when everything it needs is among
the credits it holds. Otherwise it changes no state, gives its credits back
and returns to D, where it waits for all its credits. The request stays in D
until its try has passed T. After an acquire, the first request's group
takes the tag slot ahead of every op but the urgent sweep, and a load then
tries whatever credits are free.

.. list-table:: Pipeline model size
   :header-rows: 1

   * - item
     - size
   * - sets and ways
     - 1 set, 2 ways
   * - lines
     - 3 (H, C and A), two byte groups each
   * - MSHRs, park entries
     - 2 (1 in program 4), 2
   * - dirty FIFO, write-back buffer
     - 2, 1
   * - request queue to L2, fill staging
     - 3, 1 line
   * - epoch counter
     - 2 bits

.. list-table:: Pipeline model programs
   :header-rows: 1

   * - program
     - requests
   * - 0
     - st H=1, ld H, st H=2, st C=1, ld H
   * - 1
     - st H=1, st C=1, ld H, st A=1, ld H
   * - 2
     - ld H, acquire, st H=1, ld H, release, ld C
   * - 3
     - ld H, ld C, ld A, acquire, st A=1, ld H
   * - 4
     - ld H, ld C, ld H, ld H, acquire, ld C
   * - 5
     - st H=1, ld H, ld H, st H=2, ld C, release
   * - 6
     - st H=1, ld C, acquire, ld H, acquire, release
   * - 7
     - st H=1, ld H, acquire, ld H, acquire, release

Programs 5 to 7 exercise the claim of a pending frame. In each the first
load of H misses on byte group 1 of a frame that is dirty in byte group 0.
Program 5 parks a load and then a store on H's MSHR and starts a drain, so
that a claim lands after the fill while the store still waits to replay
(DR-24). Program 6 holds the READ of H under rule 3 behind the READ of C and
advances E past H's epoch before the release (DR-25). Program 7 parks a
load of epoch 1 on an MSHR of epoch 0 and advances E to 2 before the
release.

Program 4 runs with one MSHR, so that a try can hit while every MSHR is
busy. In one set of two ways, two busy MSHRs leave no frame to hit. Cover
statements require that a try is returned, that a try hits and that a try
parks on a pending frame, each without an MSHR credit, and that the first
load after an acquire tries.

Claim of a pending frame
------------------------

Both models give an MSHR a written-back flag. A claim of a frame that is
not pending captures the dirty bytes, clears the mask and removes the FIFO
entry. A claim of a pending frame depends on its MSHR.

.. list-table::
   :header-rows: 1

   * - state of the MSHR
     - claim
   * - READ not yet accepted by L2, or a load group parked on the MSHR has
       another epoch or old mark than the MSHR
     - refused (a drain moves the entry to the tail, early write-back
       retries)
   * - READ accepted and fill not yet past T
     - captures the dirty bytes and removes the FIFO entry, keeps the mask
       and sets the flag
   * - fill past T, no parked load group of another epoch
     - as on a frame that is not pending

The fill merges under the mask and then clears mask and flag together. A
re-request for a newer epoch returns the MSHR to the first row. A claim is
also refused, without moving the entry, while the set has set-parked
groups. Pending frames are never victims, so an eviction never meets a
flagged frame.

The models need the second condition of the first row. Without it both
models deadlock (C-16). A claim that captures the line at epoch E
while a load group of an older epoch waits on the MSHR to re-request the
line gives a WRITE that rule 3 holds until that group sends its READ, and
rule 2 holds that READ behind the WRITE. The release waits for that READ
under rule 4 anyway, so the refusal adds no wait of its own. Counted from
acceptance, the release still misses its bound in this case
(``model_c16_claim_rerequest``, known issues).

Invariants
----------

.. list-table::
   :header-rows: 1

   * - check
     - message model
     - pipeline model
   * - no forbidden message-passing outcome (flag seen set, data stale)
     - invariant
     - n/a
   * - a load returns its own tile's latest earlier store
     - assertion at every answer
     - assertion at every answer
   * - a load returns no clean byte older than its epoch's acquire
     - covered by message passing
     - assertion at every answer
   * - every dirty frame without the written-back flag is in the FIFO
       exactly once
     - invariant
     - invariant
   * - the flag is set only while the MSHR's READ is outstanding, on a
       pending frame with its mask set
     - invariant
     - invariant
   * - no store reaches a flagged frame, and no MSHR is freed or
       re-requested with its flag set
     - assertion
     - assertion
   * - no two MSHRs hold one line, pending frames match MSHRs
     - invariant
     - invariant
   * - a completed release is reflected in L2
     - assertion at completion
     - assertion at completion
   * - no clean frame survives into a reused epoch value
     - assertion at each acquire
     - assertion at each acquire
   * - no dirty bit of a pending frame clears but in its own fill
     - n/a
     - assertion in the claim
   * - credits stay within their pools and none is held when idle
     - invariant
     - invariant
   * - a replay never misses, no parked store is dropped
     - assertion
     - assertion
   * - a returned try changed no state, and no group is returned twice
     - n/a
     - by construction, and assertion at the return
   * - every parked group replays, every release and program completes
     - liveness and deadlock
     - liveness and deadlock

Results
-------

Both models were run on 2 threads (``--threads 2``) and pass. One run of
``make model`` took 63 s of wall time, compiles included, with a load
average near 28 on the machine. The compile and check times were measured
once more by hand on the same load.

.. list-table::
   :header-rows: 1

   * - model
     - states
     - rules fired
     - check time
     - compile time
   * - ``spw_msg``
     - 189,004
     - 803,980
     - 23 s
     - 34 s
   * - ``spw_pipe``
     - 16,532
     - 42,644
     - under 1 s
     - 10 s

Cover statements make a run fail unless each of these is reached: a claim
takes the written-back path, a fill clears a flagged mask, a claim is
refused while rule 3 holds an older READ, a claim is refused while a parked
load of an older epoch waits to re-request, a claim lands while a store
still waits to replay (pipeline model), a claim lands on a frame pending
for its replays, and a release starts while rule 3 holds the READ of a
dirty pending line (message model).

Each model keeps a switch for some of the rules that the models decided
(see below). With the switch set to false the model runs the rule as first
written and fails with the counterexample listed under that rule. The one
exception is ``parked_store_keeps_fifo_credit``, with which the pipeline
model now passes, because early write-back takes a pending oldest line as
soon as its READ is accepted and no longer waits for the fill. The rule
stays in the specification and C-8 stays a directed test. The claim rules
have no switch. Each was reverted once in a copy of the models outside the
repository, with the flag checks reduced to the FIFO invariant, and the
results are in C-14 to C-16.

Rules settled by the models
---------------------------

The rules below must be kept by the specification. The first four confirm
how ordering rules 2 to 4 are kept, rule 11 adds the C-16 condition, and the
rest settle what the ordering rules leave open.

1. A parked store replays in its turn without a new READ, whatever its epoch.
   Only a parked load whose epoch differs from its MSHR's makes the MSHR
   send a new READ (switch ``replay_parked_stores``).
2. Each write-back buffer entry records the epoch current when its line was
   captured at T. A WRITE is held only while a load group of an epoch older
   than that capture epoch has not sent its READ
   (switch ``write_waits_on_capture_epoch``).
3. A parked store keeps its FIFO credit until its replay passes T
   (switch ``parked_store_keeps_fifo_credit``).
4. A claim tests pending, and the state of the frame's MSHR, at T through
   the T-to-D forward path (switch ``claim_tests_pending_at_t``). The
   engine cannot filter its own claims on pending, because it sees the
   frame one cycle late.
5. A refused claim produces no WRITE, so it does not hold the READ of its
   line under rule 2. Otherwise a drain that keeps retrying the
   only, pending, FIFO entry holds the re-request of that line for ever.
6. While a set has set-parked groups, every new op to it parks behind them.
   Without this a store issued after an acquire takes a freed way ahead of
   an older set-parked load of the same line, and the load returns the
   younger value.
7. For rule 3, a parked load group has sent its READ only when its MSHR's
   READ is sent and the group's epoch and old mark equal the MSHR's. A
   set-parked group has not sent its READ.
8. Epochs are ordered by their distance behind E modulo the counter, and a
   value marked old is older than every value not marked. Old and new
   never match, and a fill of an MSHR marked old leaves no clean data once
   the frame leaves pending.
9. A release completes only after every WRITE_ACK it waits for has
   arrived. Accepting the WRITE at the L2 port is not enough.
10. Within one priority class the tag slot goes to a fill, then a replay,
    then a set-parked replay, then a claim. The models were checked with
    this order only.
11. A claim of a pending frame is refused while a load group parked on its
    MSHR has another epoch or old mark than the MSHR, as well as while the
    MSHR's READ has not been accepted by L2 (see C-16). The RTL refuses it
    while any load group parked on the MSHR has not sent its READ, which
    includes these groups.
12. A claim refused because its set has set-parked groups leaves the FIFO
    order as it is, in a drain too. Only a pending frame with a READ still
    to send moves to the tail. The RTL moves every refused entry whose
    frame still holds the line to the tail in a drain, the set-park case
    included, because the refusal does not carry its cause. Both orders
    keep the release bound counted from the moment rule 4 holds, since no
    set-parked group is left then. Counted from acceptance, a release
    behind set-parked loads misses it (``stress_release_set_park``, known
    issues), and only the models' order was checked here.

Decision (b), that a set-parked group keeps its MSHR and write-back
buffer credits until its replay passes T, is modelled, but neither model
reaches its deadlock at these sizes. The message model passes with and
without it, because no second load after the acquire can take the MSHR
that an older set-parked load is waiting for. It needs a directed test
(see C-13). Decision (d), which holds ATOMICs and atomic-fetch READs
behind older-epoch load groups, is not modelled because neither model has
atomics.

Counterexamples
---------------

Every counterexample found on the way is listed below as a directed
top-level test. L2 latencies are free unless a step says otherwise, and
"held" means the L2 request channel is back-pressured or the response is
delayed until the step that releases it. Lines D and F share one set
unless stated, and the cache has one carved-out way.

.. list-table::
   :header-rows: 1
   :widths: 6 14 50 30

   * - id
     - rule
     - stimulus
     - expected outcome
   * - C-1
     - ordering rule 2 (DR-8)
     - st D=1. ld F evicts dirty D, and WRITE D is held in the write-back
       buffer. READ F returns. ld D misses.
     - READ D is sent only after L2 accepts WRITE D. ld D returns 1.
   * - C-2
     - ordering rule 3, READ half (DR-9)
     - D in another set than F and X. Consumer: ld X, then ld F (READ F
       held), acquire, ld D. Producer: st D=1, release, st F=1, release.
       L2 performs READ D before the producer's WRITE D and READ F after
       WRITE F.
     - READ D is not sent until ld F is answered. Never ld F=1 with
       ld D=0.
   * - C-3
     - rule 2 above, decision (c)
     - st D=1. ld F evicts dirty D (WRITE D in the buffer). READ F
       returns. ld D misses and waits for WRITE D. acquire. st D=2 parks on
       D. release.
     - WRITE D is sent, then READ D. ld D returns 1, the release completes
       and L2 holds D=2. As first written, WRITE D waits for READ D and
       READ D for WRITE D, and the release never completes.
   * - C-4
     - rule 6 above
     - st D=1. ld F evicts dirty D. ld D parks on the set (the only way is
       pending). acquire. READ F returns. st D=2.
     - st D=2 parks behind ld D. ld D returns 1, and a later ld D returns 2.
   * - C-5
     - rule 1 above, decision (a)
     - ld H misses (fill held). acquire. st H=1 parks on H's MSHR. ld H.
       Fill returns. release.
     - The store replays without a new READ. The second ld H sends a new
       READ and returns 1. After the release L2 holds H=1.
   * - C-6
     - floor rule (DR-5)
     - Two ways. ld D and ld F miss and fill at epoch 0. Four acquires
       before the sweep has run. ld D.
     - The fourth acquire waits for the sweep, which takes the top slot,
       and completes within the acquire bound. ld D misses and returns the
       L2 value.
   * - C-7
     - rule 9 above
     - st D=1, release, with WRITE_ACK for D delayed by 60 cycles after the
       WRITE is accepted.
     - The release completes only after the WRITE_ACK. L2 holds D=1 when
       it does.
   * - C-8
     - rule 3 above (DR-1)
     - FIFO one short of full. st H=1. ld H misses on H's clean bytes
       (fill held). st H=2 parks. st C=1 to a clean line. Fill returns.
       ld H.
     - st C=1 waits at D until st H=2 has replayed. Every request
       completes and the last ld H returns 2.
   * - C-9
     - rule 4 above (DR-10)
     - FIFO full (st H=1, st C=1). ld H misses and turns H pending at T in
       the cycle in which an early claim of H is at D. Fill returns the old
       L2 bytes. ld H.
     - The claim does nothing and is retried after the fill. Both loads of
       H return 1, and no dirty bit of H clears while H is pending.
   * - C-10
     - fill merge under the dirty mask
     - st H=1 (write-validate). ld H misses on H's clean bytes. Fill
       returns 0 in every byte.
     - The fill leaves H's own byte at 1 and ld H returns 1.
   * - C-11
     - parking on a pending frame
     - ld H misses (fill held). ld H again.
     - The second load parks on the first MSHR and no second READ H is
       sent.
   * - C-12
     - rule 5 above
     - ld H misses (fill held). acquire. st H=1 and ld H park on H.
       release. Fill returns.
     - The release claims H repeatedly while H is pending, and the new
       READ H for the second load is still sent. The release completes
       with L2 holding H=1.
   * - C-13
     - decision (b), not reached by the models
     - One way carved. Every MSHR but one busy. ld X, ld F (parks on the
       set), acquire, then loads to lines in other sets, one per cycle,
       while X's fill returns.
     - The later loads wait at D for an MSHR. ld F takes the MSHR it kept,
       and every load completes.
   * - C-14
     - claim after the fill (DR-24)
     - st H=1 (bytes 0-3). ld H (bytes 4-7) misses and sends READ H.
       ld H (bytes 4-7) and st H=2 (bytes 0-3) park on H's MSHR. ld C,
       then a device release. The claim of H passes T after the fill and
       before either replay.
     - The claim clears H's mask and removes its entry. st H=2 replays
       onto an empty mask and enqueues H again. The release completes with
       L2 holding H=2. With the written-back path also taken after the
       fill, the MSHR frees with its flag set and H stays dirty outside the
       FIFO (pipeline program 5, message program 6).
   * - C-15
     - claim with the READ unsent (DR-25)
     - st H=1 (bytes 0-3). ld C misses (READ C sent, READ_DATA held).
       acquire. ld H (bytes 4-7) misses and rule 3 holds READ H. acquire.
       Device release. Then READ_DATA C.
     - The claim of H is refused until L2 accepts READ H. The release
       completes and L2 holds H=1. With the claim allowed, WRITE H is
       captured at epoch 2, rule 3 holds it behind READ H and rule 2 holds
       READ H behind it (pipeline program 6, message program 5).
   * - C-16
     - rule 11 above
     - st H=1 (bytes 0-3). ld H (bytes 4-7) misses (READ H sent,
       READ_DATA held). acquire. ld H (bytes 4-7) parks on H's MSHR at
       epoch 1. acquire. Device release. Then READ_DATA H.
     - The claim of H is refused until L2 accepts the epoch-1 re-request
       of H. The release completes and L2 holds H=1. As the claim rule was
       written, the claim sets the flag at epoch 2, the fill clears mask
       and flag, the epoch-1 load re-requests H, and rule 2 holds that READ
       behind WRITE H while rule 3 holds WRITE H behind it (pipeline
       program 7). The same follows when the claim lands after the fill,
       between the replay of a parked store and the epoch-1 load (message
       program 5).

What the models leave out
-------------------------

The message model leaves out byte masks within a line (one byte per line),
64-byte halves, system-scope FENCE messages and the tile and cluster scopes,
atomics and far atomics, the carve-out walk, resets, L2 errors, the
two-beat read and its staging buffer, and all timing. It checks that every
release terminates but not the release bound of 2 x occupancy + 72 cycles
(DR-2) or the acquire bound (DR-5). With one byte per line a dirty frame
always hits, so a frame turns pending with dirty bytes only when a parked
store replays or its MSHR re-requests the line for a newer epoch.

The pipeline model leaves out the B and R stages (bank reads and writes
follow T in order, with write-queue forwarding), lanes and scratchpad groups
(one cache group per request), atomics, fences other than device scope, and
L2 reordering. Its park pool serves both loads and stores, in place of the
lane pool and the store payload slots. Its programs use at most two
acquires, so the epoch never wraps and the urgent sweep is not exercised,
and with one set every load after an acquire parks behind a set-parked
group. Wraparound is covered by the message model. Bounds on a lane's wait
are not checked, only that every parked group eventually replays.

In the pipeline model a claim can land between two replays of one MSHR
only when it was ready before the request in D was accepted, because
replays come first within a class. For that reason programs 5 to 7 make H
dirty before its miss. The DR-24 sequence with a clean line, whose first
parked store enqueues H only at its replay, is not reached there. The
message model reaches the clean-line form in program 6, with one parked
store ahead of one parked load, and no second store behind them.

For the credit-less load try, the pipeline model has one group per request,
so a try that is not its request's last group (DR-14) does not arise, and
``dr14_try_then_release`` covers it instead. A primary group holds no park
entry in the model, so a missing park credit matters only for a try that
parks on a pending frame or on the set. The model checks that a try and its
return keep every invariant and that every program completes, but not that
the load after an acquire passes T within 3 cycles, which ``acquire_bound``
measures. The message model issues groups only with all their credits.
