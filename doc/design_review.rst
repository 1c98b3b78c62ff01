Design review
=============

The plan was reviewed independently before design work, by working
concrete cases through it (DR-1 to DR-11), and a second reading added R2-1
to R2-6. Later changes to the plan got the same review. The credit-less
load try gave DR-12 to DR-16. The ACQUIRE request ahead of early ops,
WRITE_ACKs in acceptance order and the try as built gave DR-17 to DR-23.
The claim of a pending line and the release bound's condition gave DR-24
to DR-27, and a second review of the claim and the fence acceptance rule
as built, from the documents, gave DR-28 to DR-33. DR-34 was found by a
stress test and DR-35 by reasoning, and both change ordering rule 3
(microarchitecture specification, Ordering rules). The two rule 3 changes
were reviewed from the documents in turn (DR-36 to DR-40). DR-41 was
produced from the ports by a probe test, and the change to the bank hold
rule that fixes it was reviewed from the documents (DR-42 to DR-44). The
release wait that lets fills and load replays pass was reviewed from the
RTL, which found DR-45.

Each row gives the failing case, its severity, the fix taken and the test
or run that covers it. A test named here is in ``dv/tests/list.txt`` or
``dv/tests/list_infer.txt``, or is a unit bench under ``dv/unit``. Where
no test covers a case, or its test fails, the row says so. A case whose
test fails or that has no fix is in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 6 30 10 30 24

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - FIFO at 63 with the oldest line H dirty. A load misses on H's stale
       clean bytes and H turns pending. A store to H parks and gives back
       its FIFO credit, a store to a clean line fills the FIFO, the engine
       waits on pending H, and the parked store never gets a credit back.
     - hang
     - A parked store keeps its FIFO credit until its replay passes T. A
       drain moves a pending entry to the tail. Early write-back waits for
       the oldest line's fill.
     - ``dr1_pending_oldest``, ``model_c8_parked_store_credit``
   * - DR-2
     - FIFO full of 64 dirty lines and a load miss one cycle before a
       device release. Draining the MSHRs first starts the claims near cycle
       64 and the last acknowledgment lands near cycle 255.
     - missed target
     - Claims start when the release is accepted. Pending entries are
       claimed after their fills. The release waits only for older READs to
       be sent, older stores performed, the FIFO and buffer empty and every
       write acknowledged.
     - ``release_bound`` (0, 1, 8 and 32 misses in flight)
   * - DR-3
     - Inference build. Three reads on ARIDs 0, 1 and 2, the subordinate
       returns beat 0 of each, the 2-line staging fills and RREADY drops.
     - hang
     - Every line read uses one ARID, so bursts return whole and in order.
     - ``tb_axi_port`` unit bench and the AXI model of the inference testbench, with its ARID assertion
   * - DR-4
     - AW(X) accepted and W(X) not sent when ``rst_n`` falls. After reset
       W(Y) pairs with AW(X). A late WRITE_ACK decrements the fresh write
       counter and a release completes early.
     - data corruption
     - The adapter is reset by ``l2_rst_n`` alone. On ``rst_n`` alone it
       finishes begun transfers, absorbs stale responses and holds new
       requests until idle. On ``l2_rst_n`` alone it answers every
       outstanding request with an error.
     - ``rst_tile_mid``, ``rst_l2_mid``, ``reset_first_cycle`` on both builds, ``rst_tile_then_l2``
   * - DR-5
     - Seven acquires back to back with 32 misses in flight. The eighth
       waits while fills and replays outrank the sweep, about 285 to 350
       cycles.
     - missed target
     - The sweep takes the top slot while an acquire waits on it, sweep
       completion does not wait for MSHRs, and groups that still hold a
       reused epoch value are marked old.
     - ``acquire_bound``, ``epoch_wrap_sweep_load``, ``model_c6_floor_sweep``
   * - DR-6
     - FIFO full and a 32-lane store to 32 clean lines of one bank. Each
       group waits for a claim and the last lane lands near cycle 67.
     - missed target
     - A store request is accepted only while 32 FIFO slots are free, and
       the engine writes back oldest lines while one waits.
     - ``dr6_one_bank_store_full_fifo``
   * - DR-7
     - fp32 add sharing the B cycle with the SRAM read needs about 3.9 ns.
     - missed target
     - Two ALU stages after B, the push from the second with an entry
       reserved at D.
     - ``tb_amo_alu`` unit bench (two stages, fp32 edge cases), ``amo_same_word`` (back-to-back fp32 adds to one word),
       ``make synth`` of both tops at 2.5 ns (Synthesis, Results), and the
       ``spw_amo_alu`` layout at +260.6 ps setup slack at WC (``make pnr``,
       Synthesis, Layout and gate-level results)
   * - DR-8
     - Line X evicted dirty at T. The next group misses on X and its READ
       leaves before X's WRITE, so old data becomes clean-valid.
     - data corruption
     - Ordering rule 2: a READ or ATOMIC waits while a WRITE to its block
       is between T and acceptance by L2.
     - ``dr8_evict_reload``, ``model_c1_evict_reload``
   * - DR-9
     - The consumer's flag load parks on a full set, an acquire follows, a
       data load misses and returns 0, the producer then writes data and
       flag, and the parked flag READ returns 1.
     - ordering violation
     - Ordering rule 3 for READs and WRITEs, rule 4 for releases.
     - ``dr9_mp_park``, ``model_c2_acquire_read_order``, ``litmus_mp``
   * - DR-10
     - A claim issues at D in the cycle a miss makes its frame pending at
       T. The claim clears the mask and the fill's old data becomes
       clean-valid over the tile's own bytes.
     - data corruption
     - Claims and flushes test pending at T with forwarding and do nothing
       on a pending frame.
     - ``dr10_claim_meets_miss``, ``model_c9_claim_pending``, the tag pipeline checker assertion that no dirty bit of a pending frame clears
   * - DR-11
     - A 32-lane one-bank request loses slots to fills arriving mid-request
       and its last lane lands at cycle 37.
     - missed target
     - The tag slot goes first to ops ready before the request in D was
       accepted, then to the request, then to later ops.
     - ``dr11_one_bank_fills``
   * - R2-1
     - Line A dirty, a store evicts it, a load of A misses and waits under
       rule 2 for A's WRITE, and a device acquire then holds every WRITE
       under rule 3 because that load has not sent its READ.
     - hang
     - Each write-back buffer entry records E at capture. Its WRITEs are
       held only while a load group older than that epoch has not sent its
       READ.
     - ``model_c3_evict_reload_acquire``
   * - R2-2
     - W = 1. A set-parked load returns its MSHR credit, an acquire
       follows, 31 younger loads take the other MSHRs and wait under rule 3
       for the parked load, and the parked load then finds no MSHR.
     - hang
     - A set-parked group keeps its MSHR and write-back buffer credits until
       its replay passes T.
     - ``model_c13_set_park_mshr_credit``
   * - R2-3
     - A store parks across an acquire on a line whose fill is in flight.
       Its epoch differs from the MSHR's, so it becomes the primary of a
       new READ and is never written.
     - data loss
     - The epoch comparison applies to parked loads only. A parked store
       replays in its turn.
     - ``model_c5_parked_store_replay``
   * - R2-4
     - Inference build. A load's AR is accepted but delayed, a release
       completes, and the delayed read returns a value written after the
       release.
     - ordering violation
     - In the inference build rule 4 and the WRITE half of rule 3 wait for
       the older loads' read data.
     - inference ``release_waits_b`` (write side) and ``release_delayed_read`` (read data held across the release)
   * - R2-5
     - The flag load parks on a full set, then an acquire and a device
       atomic add of 0 to data. The ATOMIC is sent at once and returns 0,
       the flag READ later returns 1.
     - ordering violation
     - Rule 3 covers ATOMICs and atomic fetch READs: each waits until every
       load group of an older epoch has been answered.
     - ``far_atomic_parked_load``
   * - R2-6
     - ``rst_n`` alone falls just before an edge while a WRITE is presented
       to the adapter, and the adapter samples a partly cleared request.
     - data corruption
     - A falling reset first closes the core-adapter channels at a clock
       edge through a synchronizer, and the domain is cleared one edge
       later.
     - ``rst_tile_mid`` and ``rst_l2_mid``. Zero-delay simulation clears every flop together, so the partial clear itself is argued from ``spw_rst_sync`` and not shown by a test
   * - DR-12
     - Every MSHR busy and the fill of one staged in the cycle after an
       acquire. The next load waits at D for that MSHR's credit, the fill
       takes the slot, and the load enters T in cycle 4 or 5.
     - missed target
     - The load groups of the first request after an acquire of any scope
       (DR-29) always try at once, and its first group takes the tag
       slot ahead of every op but a sweep that an acquire waits on, once per
       acquire. The ACQUIRE bundle itself also goes ahead of ops that were
       ready before it was accepted, because a fill staged one cycle before
       the acquire otherwise took its D cycle and the load passed T in
       cycle 4.
     - ``acquire_bound``, with the fill of one of 32 held misses staged at
       each offset from 6 cycles before to 4 cycles after the acquire
   * - DR-13
     - The park pool holds 64 entries (32 primaries and 32 secondaries)
       when an acquire arrives, and the next load that would hit dirty bytes
       waits about 50 cycles for a park credit. Or a fill with 20 parked
       groups passes T just before the load, and 19 replays go first.
     - missed target
     - A try may also lack its park entry credit and is returned at T only
       if it must park. The slot priority of DR-12 puts the load ahead of
       the replays.
     - ``acquire_bound``, with the pool full and with a 20-group replay
       train freed at nine offsets around the acquire
   * - DR-14
     - Lane 0 cacheable issues as a try in banks 0 to 7, lane 1 in
       scratchpad bank 3 issues next as the request's last group, and the
       request leaves D. A release enters D, and the try is returned to a D
       that holds another request.
     - hang or ordering violation
     - A request leaves D only after every try it issued has passed T.
     - ``dr14_try_then_release`` on both builds
   * - DR-15
     - After an acquire most loads miss on stale clean bytes. With every
       MSHR busy such a miss is returned and sends its READ only when an
       MSHR frees, so the try helps only a load that hits.
     - none after the fix (definition)
     - The acquire target counts issue as the first pass into T, where hits
       are answered and parks happen. A returned miss waits for an MSHR like
       any miss.
     - ``acquire_bound`` measures the hit (in T by cycle 3, answered 4
       cycles after its acceptance) and checks that the returned miss takes
       the first MSHR that frees
   * - DR-16
     - Line X, written by write-validate, is claimed and its WRITE waits for
       L2. Load P misses on X in epoch e and rule 2 holds its READ behind
       the WRITE. An acquire sets E to e+1, and rule 3 then holds every
       WRITE until P sends its READ.
     - hang
     - A write-back entry carries the epoch of the op that captured it,
       claims included, and its WRITE waits only for unsent load groups of
       older epochs.
     - ``dr16_claim_acquire`` (training build)
   * - DR-17
     - A fill is staged, then acquire and hit pairs are offered back to back.
       With the ACQUIRE and the first group after it both ahead of early ops,
       the fill never gets the tag slot while the stream lasts.
     - hang
     - A fence is not accepted while D holds an acquire or the request that
       entered D right behind one. D is then empty for a cycle, and an early
       op that they passed takes it. Both keep their priority, so every
       acquire followed directly by a load keeps 3 cycles. A first fix took
       the priority from an ACQUIRE that met a passed op, and the load after
       an acquire, acquire, load sequence issued in 4 cycles.
     - ``dr17_acquire_stream`` (older load answered 257 cycles after its
       fill, against 36 + 260), ``acquire_after_passed`` on both builds
       (acquire, acquire, load and acquire, store or scratchpad load,
       acquire, load with a staged fill, 3 cycles for every acquire followed
       by a load)
   * - DR-18
     - A tile-scope acquire behind a 20-group replay train, with neither
       priority applying at tile scope.
     - missed target
     - None needed. A tile-scope acquire completes at D, and the next load
       issued within 3 cycles in every case measured.
     - ``dr18_tile_acquire_train`` (3 cycles with 0 and 32 misses and
       behind the train)
   * - DR-19
     - Inference build. B responses 200 cycles late and 96 writes offered,
       so an in-order record of the write blocks for ERR_ADDR could wrap.
     - wrong error address
     - The AXI port stops AW at the size of the write-through list (40), with
       assertions that the list and the count never overflow.
     - ``dr19_axi_write_cap``, ``tb_axi_port`` (96 writes, B delayed 200
       cycles)
   * - DR-20
     - Every MSHR busy, a 32-lane one-bank load that hits, and a fill staged
       in cycle 5. D waits for the MSHR about to free instead of trying, and
       the last lane answers in cycle 37.
     - missed target
     - D waits for a freeing MSHR only while the request has spent fewer
       cycles in D than it has shown lanes. Past that the group tries, and a
       hit goes ahead. A one-line streaming request shows its 32 lanes at
       once and may still wait 31 cycles.
     - ``dr20_one_bank_fills_busy`` on both builds (36 against 36),
       ``streaming_misses`` (94 %, both builds)
   * - DR-21
     - A load whose last group is a try lets an acquire into the skid. The
       try is returned with every MSHR busy, and the acquire waits until an
       MSHR frees, so the load after it issues 202 cycles after the acquire.
     - missed target
     - A fence is accepted only where it can enter D in the next cycle:
       ``req_ready`` is low for a fence while the request in D presents its
       last group with cacheable lanes, has a try in T or holds returned
       lanes. The wait moves to the port.
     - ``dr21_acquire_after_try`` (3 cycles with MSHRs free and busy)
   * - DR-22
     - The L2 request channel is held while E advances sixteen times. A
       WRITE and a READ of one line wait on each other through the one-bit
       old mark, or READ data overtakes READ flag across an acquire. A store
       parked through the same advances does the same once it replays: its
       eviction (training) or write-through entry (inference) is ranked one
       pass too young and waits for a later load of its line, whose READ
       waits for that WRITE.
     - hang, ordering violation
     - An acquire waits while an unanswered old-marked load group, an
       old-marked parked store or an old write-back entry holds E+1, as it
       waits at the floor. An MSHR store replay stays counted in the cycle
       between its grant and its capture.
     - ``dr22_old_mark_wrap`` (both cases), ``parked_store_wrap`` (both
       builds)
   * - DR-23
     - One carved-out way. A load parks on the set in epoch e, an acquire
       follows, and four evictions of epoch e+1 fill the write-back buffer
       and wait for that load's READ.
     - hang
     - None needed. A set-parked load keeps its write-back buffer credit
       until its replay passes T, so the buffer cannot fill under it.
     - ``dr23_set_park_wb_full``
   * - DR-24
     - Load A misses on clean line L, and store S1 (bytes 0 to 3), load B
       and store S2 (bytes 4 to 7) park on its MSHR. A device release starts
       the drain, the fill passes T, S1 replays and enqueues L, and the
       claim of L lands before S2 replays. The claim keeps the mask as if
       the READ were still out, S2 replays onto a non-zero mask and does
       not enqueue, and the MSHR frees with nothing left to clear the mask.
       L2 never gets S2.
     - data corruption
     - A claim keeps the mask and flags the MSHR only while the READ is
       outstanding and its fill has not passed T. The fill clears mask and
       flag together, and a claim after the fill acts as on a frame that
       is not pending.
     - ``dr24_claim_parked_store`` (one or two loads between the stores, 0
       to 3 lines ahead in the FIFO, and each with an acquire before the
       loads so that the MSHR sends a second READ), the tag pipeline
       checker assertion that no op sets dirty bits on a frame whose MSHR
       is flagged, ``model_c14_claim_after_fill``
   * - DR-25
     - Line L is dirty and in the FIFO. Load A misses on X, an acquire
       follows, load B misses on other bytes of L, so L turns pending and
       rule 3 holds B's READ behind A, and a second acquire follows. A
       device release claims L at epoch 2, the write hold keeps that WRITE
       behind the unsent load of epoch 1, and once A is answered rule 2
       holds B's READ behind the WRITE. An early write-back with the FIFO
       full does the same.
     - hang
     - A claim of a pending line is refused until the MSHR's READ has been
       accepted by L2, and in a drain the entry moves to the tail. The
       release waits for that READ under rule 4 anyway. The protocol models
       found the same hang with a load of an older epoch parked on the
       MSHR to re-request the line (C-16), so a claim is also refused while
       such a group is parked.
     - ``dr25_claim_unsent_read`` (with the release, and with L the oldest
       of 63 lines and a store waiting for FIFO room, A's fill held 150
       cycles), ``model_c15_claim_unsent_read``,
       ``model_c16_claim_rerequest`` (known failure, release bound 96
       against 74)
   * - DR-26
     - Load A misses in epoch 0, an acquire, load B misses in epoch 1 and
       rule 3 holds its READ about 60 cycles, a second acquire, and a
       device release with the FIFO full. The first claims fill the
       write-back buffer at epoch 2 and wait for B's READ, so the release
       takes about 250 cycles against 200, and each further acquire and
       miss adds about 60.
     - missed target
     - None taken in the RTL. The bound is judged from the release's
       acceptance, as the specification states it, and the case stands in
       the known issues.
     - ``dr26_release_after_acquires`` (known failure, 249 cycles from
       acceptance against 198), ``release_held_evictions`` (known failure,
       299 against 198), ``stress_release_set_park`` (known failure,
       release bound)
   * - DR-27
     - Four stores parked on lines with fills in flight hold every payload
       slot, a fifth store waits in D for one, and a cluster acquire is
       accepted into the skid behind it. The load after the acquire
       reaches T once the first fill returns, near cycle 65 against 3. A
       store waiting for a write-back buffer entry, or a far atomic in D,
       does the same.
     - missed target
     - A fence is accepted only where it can enter D in the next cycle, so
       not while the request in D has any group left to issue, a try in T
       or returned lanes, nor while D holds an atomic.
     - ``dr27_acquire_behind_wait`` (payload slot and buffer entry on both
       builds, far atomic in the training build, the load in T in cycle 3
       in every case)
   * - DR-28
     - A store request issues three groups that each evict a dirty victim
       in one set half and write bank k, so bank k's queue reaches 3
       entries, and a fill staged meanwhile takes the empty D cycle before
       a device acquire and fills the queue. The first load bundle after
       the acquire waits in D for the held bank and reaches T in cycle 4.
     - missed target
     - None taken at first. Letting the first bundle after an acquire
       ignore the bank hold would also need an exact exception in the bank
       array checker, which cannot see that bundle. The case was later
       produced from the ports and fixed by a change to the hold (DR-41).
     - ``acquire_queue_fill_sweep`` reproduces it from the ports with the
       fill let go cycle by cycle, and with a load replay in the empty D
       cycle (DR-41). ``acquire_full_write_queue`` gives cycle 3, because
       its fill comes back only after its READ latency
   * - DR-29
     - Only an acquire of cluster scope or wider marks the next request.
       After a tile-scope acquire, a staged fill and an early claim both
       take the slot ahead of the next load, which reaches T in cycle 5.
     - missed target
     - The request after an acquire of any scope is marked, so its first
       group takes the slot ahead of the early ops.
     - ``tile_acquire_claim_staged`` (cycle 3), ``dr18_tile_acquire_train``
   * - DR-30
     - The interface still gave the old fence acceptance rule, so a model
       written from it expects a fence behind a 4-group store one cycle
       before the block takes it.
     - documentation
     - The interface gives the rule as built: a fence is accepted only once
       the request ahead has left issue, and back-to-back fences are two
       cycles apart.
     - ``dr27_acquire_behind_wait``, the front-end checker (a fence never
       sits in the skid and is in D the cycle after acceptance)
   * - DR-31
     - The protocol models keep the FIFO order when a claim is refused for
       set-parked groups, while the RTL moves every refused entry to the
       tail in a drain.
     - documentation
     - The protocol model document states both orders. Both keep the
       release bound counted from the moment rule 4 is met. Counted from
       acceptance, a release behind set-parked loads misses it, and only
       the models' order was model-checked.
     - ``make model``, ``stress_release_set_park`` (known failure,
       release bound)
   * - DR-32
     - With E = 2 and a load of epoch 1 unsent, three evictions of epoch 2
       wait in the write-back buffer, a 32-group store fills the FIFO and an
       early claim takes the last buffer entry. A release with 63 lines in
       the FIFO then needs 134 WRITEs and was worked to 199 cycles against
       2 x 63 + 72 = 198 from the moment the epoch-1 READ is sent, and the
       release waits for that READ after its acceptance.
     - missed target (the formula below a full FIFO)
     - None taken. Lines already in the write-back buffer are not counted
       in the occupancy. The case is in the known issues.
     - ``release_held_halves_sweep`` (known failure) measured 188 cycles
       from acceptance against 80 at an occupancy of 4 and 315 against 198
       at 63 with eight epoch-1 loads. At 63 it sends 102 WRITEs, because
       store admission limits the dirty halves. ``release_held_evictions``
       (known failure) measured 299, with its lines dirty in one half and
       its evictions made by loads
   * - DR-33
     - The known issues said that a dirty line with a fill in flight is
       claimed only after its fill, which contradicted the claim of a
       pending frame.
     - documentation
     - The entry left the known issues once the claim of a pending frame
       was built.
     - ``stress_release_pending_dirty``, ``release_pending_read_sent``,
       ``release_full_pending_fills``
   * - DR-34
     - A device far ADD is sent, a cluster acquire advances E, and a device
       far OR to another block is sent while the ADD is unanswered. L2
       orders only one block, performs the OR first, and the OR reads a
       value older than the ADD had seen.
     - data corruption (forbidden outcome)
     - Ordering rule 3 counts an unanswered far ATOMIC as a load group of
       its epoch, so a READ or a far lane of a newer epoch waits for it.
       Far-atomic slots keep their epoch and an old mark, and no acquire
       steps E onto an epoch an old slot still holds.
     - ``far_atomic_acquire_order``, ``stress_one_set_stores``, the atomic
       unit and MSHR checkers
   * - DR-35
     - When E advances onto an epoch that an unanswered load group has held
       since eight wide acquires earlier, the group was marked old only at
       the next edge, so for that one cycle a READ, a far lane or a WRITE
       could rank it as the newest epoch and go ahead of it.
     - data corruption (forbidden outcome), by reasoning
     - The MSHR file reports such a group as old already in the
       ``epoch_adv`` cycle. Nothing of the new E holds an MSHR or a pool
       entry in that cycle.
     - ``epoch_adv_replay_old`` arranges the case (a load unanswered
       through eight device acquires, with a later READ waiting behind
       it). It was not run against the old rule, so it is not known to
       catch the fault.
   * - DR-36
     - A device far ADD to X is sent and L2 answers it after 300 cycles. A
       device release completes at once, the tile stores F = 1 and releases
       again, and WRITE F, on another block, is performed first. A consumer
       reads F = 1, acquires and reads the old X.
     - data corruption (forbidden outcome)
     - A release of cluster scope or wider also waits until no far atomic
       is unanswered, and a far atomic's error is reported by the next such
       release as a write error is. Counted from the release's
       acceptance, the release bound is then missed by the ATOMIC's L2
       latency, which stands in the known issues.
     - ``release_after_far_atomic`` (ADD and FADD, 12 rounds, 305 cycles
       from acceptance, 6 from the ATOMIC answer, known failure), the fence
       unit checker
   * - DR-37
     - With 15 FENCEs outstanding, a system acquire's FENCE cannot be sent,
       and a device far ATOMIC issued after it goes to L2 ahead of that
       FENCE, where a READ would wait.
     - ordering at system scope
     - Far lanes are not loaded while ``fence_read_hold`` is high.
     - ``far_atomic_system_fence``, the atomic unit checker
   * - DR-38
     - The interface did not cover far atomics in the acquire rule of the
       memory model, in the acquire waits or in the release.
     - documentation
     - The interface names far atomics in each place.
     - ``far_atomic_acquire_order``, ``release_after_far_atomic``
   * - DR-39
     - A set-parked load of epoch v is granted in the cycle E shows v after
       the eighth acquire. It reads its old mark before the edge that sets
       it, allocates an MSHR as the newest epoch, and a younger load's READ
       passes it, so a flag read after an acquire can be new while the data
       is old.
     - data corruption (forbidden outcome)
     - An op of the MSHR file granted while ``epoch_adv`` is high, whose
       epoch equals the new E, carries the old mark into T.
     - ``epoch_adv_replay_old`` (set-park half, READ latency swept around
       the eighth acquire), the MSHR checker
   * - DR-40
     - An MSHR that takes its head group's epoch for a new READ in the
       ``epoch_adv`` cycle could miss the old mark and wait forever behind
       that group.
     - hang
     - None needed. The MSHR file already sets the mark in that case, and
       the park pool marks a head popped in that cycle. A checker
       assertion now states it.
     - ``epoch_adv_replay_old`` (re-request half), the MSHR checker
   * - DR-41
     - One way. A store request of three or five groups writes word 0 of
       bank 0, each group evicting a dirty line, and the fill of a line
       with one dirty byte in bank 0 is let go within a cycle of the store
       being queued. The fill takes the empty D cycle before a device
       acquire and fills bank 0's queue. The dirty-word load of bank 0
       behind the acquire finds ``bk_hold`` high, waits a cycle in D and
       passes T in cycle 4. A load replay in the empty D cycle does the
       same when an earlier fill has pushed the fourth entry, because its
       read keeps the queue from draining (51 of 436 rounds).
     - missed target
     - D withholds a read from a full bank only while the op in T may read
       that bank (its set half as a cache op, or its scratchpad read
       banks). Otherwise the queue writes an entry into the macro at the
       end of the cycle, before the new read reaches it, and no push can
       meet that read because a full queue holds no reservation.
     - ``acquire_queue_fill_sweep`` (the load in T by cycle 3 in all 436
       rounds), ``acquire_full_write_queue``, the bank array and tag
       pipeline checkers, cover point ``dr41_read_behind_full_queue``
   * - DR-42
     - As first proposed, the fix let the first bundle after an acquire
       read a full bank. The bank array checker sees only ``t_bk_rd`` and
       ``bk_hold`` and asserts that a bank held in the cycle before is not
       read, so it fired in every round that the change fixed.
     - checker failure
     - The rule of DR-41 needs no mark of the request after an acquire,
       and the bank array checker asserts it from its own ports.
     - ``acquire_queue_fill_sweep`` with assertions on, ``tb_bank_array``
       unit bench (reads granted during a hold)
   * - DR-43
     - As first proposed, the mark could reach a request long after its
       acquire. A fill fills bank 0, an MSHR load replay that reads bank 0
       is in T, and the late marked load is granted on the full queue. Its
       read blocks a second drain, the queue stays full for three cycles,
       and a request of 32 loads to bank 0 accepted in that cycle answers
       its last lane in cycle 37 against 36.
     - missed target
     - Under the rule of DR-41 the load waits while the replay in T reads
       bank 0, so a full queue still writes an entry into the macro by the
       end of the cycle after ``bk_hold`` rises.
     - the bank array checker (a full queue drains in the next cycle), by
       reasoning. No test arranges the late marked load
   * - DR-44
     - A store request ends with group g1 (bank 0, dirty victim in an even
       set) in D in cycle c-1 and group g2 (bank 1, dirty victim in an
       even set) in cycle c. Bank 0 holds 3 entries in cycle c, so g2 is
       granted. g1's push fills bank 0 at the end of c and g2's victim read
       blocks its drain at the end of c+1. A request of 32 stores to bank
       0, accepted in cycle c with no op waiting, has no bank 0 credit in
       c+1 and c+2 and answers its last lane in cycle c+37 against 36.
     - missed target, by reasoning
     - None taken. A fix would have to keep a read off the edge right
       after a push fills a queue. The rule of DR-41 grants a request of
       32 loads in the same place in c+2, which answers in c+36. The case
       is in the known issues.
     - not run. ``one_bank_bound`` and ``one_bank_bound_tries`` do not
       arrange it
   * - DR-45
     - One dirty line, 16 lines missing with four load groups parked on
       each, L2 answering WRITE_ACKs first. The fills are let go 20 to 60
       cycles after a device release is accepted. The release's wait ends
       at its WRITE_ACK, but its response op ranks below every late MSHR
       op, and a fill or load replay takes the slot in every cycle. The
       release completes 92 to 132 cycles after acceptance against 74, and
       at 63 lines 202 and 233 against 198.
     - missed target
     - A fence response op goes first in its class of the tag-slot order.
       It is offered only once the release waits for nothing, and it costs
       a fill one cycle at most, once per fence.
     - ``release_replay_stream`` (68 to 69 cycles at one line, 192 to 193
       at 63)
