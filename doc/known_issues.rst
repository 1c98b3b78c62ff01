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
   * - clock of the inference top
     - ``make synth`` at 2.5 ns (slow corner) meets timing in the training
       top on the release sources (+152.8 ps, 709,183 cells). The inference
       top meets it (+335.8 ps, 738,595 cells) on the sources before the
       shared write-hold module, the acquire wait on old parked stores and
       the slack rule of the tag arbiter, and has not been rerun since.
       Hold at the fast corner is timed only by ``make pnr``.
   * - mutant waiver
     - Row 6 (the reset of ``wbb_sent`` in ``spw_wb``) survives its test
       and is waived because it is proved equivalent to the design.
       ``dv/mutants/eqy/wb_sent.sh`` proves by k-induction that a miter of
       ``spw_wb`` and its mutated copy shows no output difference in any
       cycle, with every input free and the payload of a write compared
       while ``wr_valid`` is asserted. ``make mutants`` does not run the
       proof.
   * - formal depth
     - Every proof of ``make formal`` is unbounded. They hold at reduced
       sizes (4 MSHRs and 8 park entries, 2 MSHRs for ``mshr_line_free``),
       and the MSHR harness never parks on a set and ties the claim inputs
       of ``spw_mshr`` low, so set parking and the written-back flag of an
       MSHR are covered only in simulation.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - feature
     - state
   * - layout of the remaining units
     - ``make pnr`` has laid out 8 of the 13 units of its list with every
       net routed, no DRC violation and positive setup and hold slack at WC
       and BC: ``spw_bank``, ``spw_fill_stage``, ``spw_l2_port``,
       ``spw_regs``, ``spw_amo_alu``, ``spw_fence``, ``spw_l2_mux`` and
       ``spw_xbar`` (8 lanes). ``spw_amo`` met setup after global routing
       (+5.2 ps), but detailed routing of its pin-sized die used 14.6 GB by
       20% of the first iteration and was stopped. ``spw_park_pool`` (8
       MSHRs) was globally routed at 30% utilization (+0.3 ps) and stopped
       in detailed routing with 8,418 violations left. ``spw_tag_arb`` and
       ``spw_tag_pipe`` (pin-bound like ``spw_amo``) and ``spw_wb`` (49,110
       cells, no size parameter) were not run, so ``make pnr`` fails on
       them. ``spw_fe``, ``spw_mshr``, ``spw_wt`` and ``spw_axi_port`` are
       not in its list. These are the best results of two attempts, and
       release 1.0 waits on them.
   * - gate-level netlist age
     - ``make gates`` passes the reset from X and ``random_fences`` on the
       710,459-cell training netlist, which predates the shared write-hold
       module, the acquire wait on old parked stores and the slack rule of
       the tag arbiter. The top-level check builds the netlist unit by
       unit in about 53 minutes, of which ``spw_xbar`` alone takes 38, and
       being two-state it sees no X.

Weaknesses found by reasoning or probes
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - item
     - description
   * - fence behind an acquire
     - A fence is accepted only after D has been empty for a cycle behind
       an acquire or the request that entered D after one, so that an older
       op passed by both issues first. Back-to-back fences cost one extra
       cycle. The acquire bound counts from acceptance and is met
       (``acquire_after_passed``, ``make test``).
   * - fences behind an issuing request
     - A fence waits at the port until the request ahead of it has left
       D, and the release and acquire bounds count from its acceptance.
       The wait at the port is bounded only by that request and is not
       counted. A release that arrived while a load request with 32 misses
       still issued its groups completed 192 cycles after acceptance in
       ``release_bound``, against a bound of 198 (``make test``).
   * - acquire behind full write queues
     - By reasoning, store groups that evict dirty lines can fill a bank
       write queue so that the first load after a wide acquire waits in D
       for that bank and reaches T in cycle 4 against 3.
       ``acquire_full_write_queue`` (three to eight evicting groups, with
       and without a fill staged around the acquire) measured cycle 3 in
       every round (``make test``), so that alignment has not been
       produced from the ports.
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
   * - READ choice in the cycle E comes round
     - By reasoning, when E advances onto an epoch that an unanswered load
       group still holds from eight wide acquires earlier, the MSHR file
       marks the group old only at the next edge. In the ``epoch_adv``
       cycle the READ choice and the far lane hold still rank the group as
       the newest epoch, so a READ of another epoch or a far ATOMIC lane
       can be chosen ahead of it for that one cycle, against rule 3 of the
       ordering rules. This needs a load unanswered through a whole sweep
       and eight wide acquires, which takes an L2 stall of hundreds of
       cycles, and no test has produced it. An unanswered far ATOMIC in the same position is
       reported old in that cycle already and holds both.
