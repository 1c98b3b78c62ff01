Known issues
============

Every missed target, failing test, unbuilt feature and known weakness of
the block is listed here with its reason. A test listed in
``dv/tests/known_fail.txt`` still runs in ``make test`` and is reported as
a known failure without failing the suite. The figures name the make target
that measured them.

Missed targets and failing tests
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - item
     - reason
   * - acquire behind a returned load
     - A fence is held at the port while the load request ahead of it
       holds lanes that a try returned. With every MSHR busy such a load
       waits for an MSHR, and the acquire behind it was held 205 cycles in
       ``dr21_acquire_after_try`` before it was accepted. The bound of 3
       cycles is met from acceptance. The acquire cannot go first, because
       an acquire never passes an older load group.
   * - hold of both tops
     - ``make synth`` at 2.5 ns (slow corner) meets setup in the training
       top (+167.7 ps, 710,591 cells) and in the inference top (+205.2 ps,
       739,170 cells) on the release RTL. Hold at the fast corner is timed
       only by ``make pnr``, unit by unit, and the tops are not laid out.
   * - mutant waiver
     - Row 6 (the reset of ``wbb_sent`` in ``spw_wb``) survives its test
       and is waived because it is proved equivalent to the design.
       ``dv/mutants/eqy/wb_sent.sh`` proves by k-induction that a miter of
       ``spw_wb`` and its mutated copy shows no output difference in any
       cycle, with every input free and the payload of a write compared
       while ``wr_valid`` is asserted. ``make mutants`` runs the proof
       after the rows.
   * - formal depth
     - Every proof of ``make formal`` is unbounded. They hold at reduced
       sizes (4 MSHRs and 8 park entries, 2 MSHRs for ``mshr_line_free``).
       The MSHR harness drives the claim, set-park and far-atomic inputs
       of ``spw_mshr`` under assumptions that stand for the tag pipeline,
       ``spw_amo`` and ``spw_fence``. The far-atomic assumptions are
       checked as assertions of ``spw_amo`` in simulation only, and no
       proof joins ``spw_mshr`` with the units that drive these inputs.
   * - release with lines held in the write-back buffer
     - While a load of an older epoch has not sent its READ, rule 3 holds
       evicted lines and claims in the write-back buffer. The buffered lines
       are not counted in the occupancy, and their WRITEs go ahead of the
       drain once that READ is sent. With four evicted lines dirty in both
       halves, the release meets 2 x occupancy + 72 with no cycle to spare,
       and the two READ_DATA beats of the load that marks the stated moment
       delay the first WRITE_ACK by one. ``release_held_halves_sweep``
       measured 81 cycles from that moment at an occupancy of 4 (limit 80),
       and 105, 137 and 161 at 16, 32 and 44, also with an L2 that answers
       WRITE_ACKs first. With the L2 answering in any order, each further
       epoch-1 load whose READ_DATA falls among the WRITE_ACKs adds about a
       cycle, up to 16 over with 16 loads. With three evictions, an early
       claim into the last buffer entry and 63 lines it measured 194 cycles
       (WRITE_ACKs first, or one epoch-1 load) and 201 with eight loads,
       against 198 (``make test``). The 134 WRITEs worked out for that case
       cannot be sent, because a store is accepted only with 32 FIFO slots
       free, which limits the dirty halves, and the case sends 102.
   * - release behind misses returning during the drain
     - A drain of lines dirty in both halves sends one WRITE per cycle, so
       its WRITE_ACKs take every cycle of the L2 response channel, and
       READ_DATA of misses sent just before the release delays them. L2 may
       answer in any order, and the stream of WRITEs stops at 64
       unacknowledged. With 32 such
       misses and 63 lines, 32 of them dirty in both halves,
       ``release_misses_halves_sweep`` measured 216 cycles from acceptance
       and 213 from the stated moment, against 198 and the requirement's
       200. At 12 and 32 lines the bound is missed with 16 or more misses
       (104 and 144 against 96 and 136). With an L2 that answers WRITE_ACKs
       first every round meets the bound (194 cycles from acceptance at 63
       lines, ``make test``).
       ``release_bound`` keeps one half of each line dirty, so its
       acknowledgments leave room for the read data.
   * - release behind a fill and replay stream
     - The response op of a release ranks below every MSHR op in the tag
       arbiter, so while fills and load replays take the slot in every
       cycle, the release waits after its last WRITE_ACK. Sixteen misses
       held with four load groups a line make 64 such ops. Let go 20 to 60
       cycles after a device release at an occupancy of 1 was accepted,
       they delayed it to 92 to 132 cycles against 74, and let go 130 and
       160 cycles after a release at 63 lines, to 202 and 233 cycles against
       198 and the requirement's 200 (``release_replay_stream``, L2
       answering WRITE_ACKs first). With one load group a line the same
       rounds take 68 to 70 cycles.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - feature
     - state
   * - layout of every unit
     - ``make pnr`` fails. 17 of its 21 units are laid out clean on the
       release RTL (every net routed, no DRC violation, positive setup and
       hold slack at WC and BC). ``spw_bank`` is clean on RTL from before
       its credit and hold flags were registered and its RAM read address
       gated, and was not run again. ``spw_park_pool`` alone at its 64
       entries was not run, because units are laid out one at a time and
       each takes up to an hour and a half. ``spw_tag_arb`` and
       ``spw_tag_pipe`` fit no size of the die rule: the arbiter's 7,232
       bits of bank and line data leave more port bits than the die edge
       holds at any lane count, and the pipeline keeps about 31,000 cells
       of logic that no lane count reduces. Both would need a hierarchical
       flow that places laid-out units as blocks in their parent. Their
       best figures are those of ``make synth`` alone on the release RTL
       (``spw_tag_arb`` +124.7 ps with 24,442 cells, ``spw_tag_pipe``
       +1.3 ps with 62,238 cells and 30 macros). Release 1.0
       waits on these.
   * - gate-level checks
     - ``make gates`` passes the reset from X and ``random_fences`` on the
       710,591-cell training netlist of the release RTL. The inference top
       has no gate-level check, and the top-level check, being two-state,
       sees no X.

Weaknesses found by reasoning or probes
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - item
     - description
   * - fence behind an acquire
     - A fence is accepted only while no request is in D or the skid, so
       behind an acquire, or the request that entered D after one, D is
       empty for a cycle before the next fence enters, and an older op
       passed by both issues in that cycle. Back-to-back fences are two
       cycles apart. The acquire bound counts from acceptance and is met
       (``acquire_after_passed``, ``make test``).
   * - fences behind an issuing request
     - A fence waits at the port until the request ahead of it has left
       D, and the release and acquire bounds count from its acceptance.
       The wait at the port is bounded only by that request and is not
       counted. A release that arrived while a load request with 32 misses
       still issued its groups completed 192 cycles after acceptance in
       ``release_bound``, against a bound of 198 (``make test``).
   * - one bank behind a filled write queue
     - By reasoning, a store request whose last two groups each evict a
       dirty line of one set half can fill a bank's queue with the push of
       the first group and block its drain with the victim read of the
       second. A request of 32 stores to that bank, accepted in the cycle
       of the second group with no op waiting, finds no write-queue credit
       for two cycles and answers its last lane in cycle 37 against 36. A
       request of 32 loads in the same place answers in cycle 36. The case
       has not been produced from the ports, and ``one_bank_bound`` measured
       35 cycles (``make test``).
   * - tile release behind fill pushes
     - ``bk_wq_empty`` counts every entry of the bank write queues, fill
       pushes included, so a tile release also waits for the pushes of
       fills to drain. Fills alternating with reads of the same banks can
       keep a queue from draining until it fills. Leaving fill entries out
       would need a mark of store pushes on every queue entry. The delay
       has not been measured.
   * - set parking order
     - Groups parked on a set wait on one list in park order across all
       sets, so a set still waiting for a frame delays groups of other sets
       behind it until its fill returns. This costs time, not correctness.
   * - clean data after a store replay
     - A store replay that takes a frame out of pending clears clean-valid,
       so later loads of that line miss once more. This costs time, not
       correctness.
   * - message model scope
     - The Murphi models do not exercise the kept MSHR credit of a
       set-parked group at their sizes, and neither models atomics. Both
       cases have directed tests instead (``model_c13_set_park_mshr_credit``).
   * - counterexamples C-1 and C-3
     - The block always offers the WRITE of an evicted line to L2 before the
       READ that follows it, so the exact order of the counterexamples
       cannot be forced from the ports. The tests check the order and the
       data instead.
   * - local atomics to one bank
     - D withholds the whole bank of a local atomic for 3 cycles until its
       result is pushed, because the row of a cache word is known only at T.
       Local atomic lanes to one bank therefore issue one every 4 cycles.
