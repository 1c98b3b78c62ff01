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
   * - ``stress_release_set_park``
     - A device release waits until every older load group has sent its
       READ (ordering rule 4). With one cache way, loads parked on a set
       whose only way is pending send their READs one fill at a time, so a
       release with an empty FIFO took 147 cycles against 72 (training top,
       ``make test``). The release bound holds only once the older loads
       have sent their READs; either the bound's condition must name this
       case or rule 4 must change.
   * - ``stress_release_pending_dirty``
     - A dirty line whose fill is in flight is claimed only after the fill
       has merged, so the release waits for the READ and then for the
       WRITE_ACK. With six lines in the FIFO it took 86 cycles against 84
       (training top, ``make test``). The bound's condition must name the
       case or count one READ latency.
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
     - Row 6 (the reset of ``wbb_sent`` in ``spw_wb``) is waived on a
       bounded eqy check that finds no output difference in the first 7
       cycles from reset. No unbounded proof was run (``make mutants``).
   * - formal depth
     - ``make formal`` proves ``fence_epoch``, ``fence_release``,
       ``wb_count``, ``wb_write``, ``mshr_line``, ``tag_try`` and
       ``tag_try_infer`` unbounded. ``wb_once`` (depth 8), ``mshr_park``
       (12), ``mshr_credit`` (12) and ``mshr_line_free`` (20, with 2 MSHRs)
       are bounded, because the unbounded engines gave no verdict. Their
       k-induction needs park-list lemmas that have not been found, or a
       FIFO smaller than the shared include allows.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - feature
     - state
   * - layout of every unit
     - ``make pnr`` fails. With every net routed, no DRC violation and
       positive setup and hold slack at WC and BC, ``spw_write_hold``,
       ``spw_plru``, ``spw_rst_sync``, ``spw_fence`` and ``spw_amo`` (8
       lanes) were laid out from the current sources, and ``spw_bank``,
       ``spw_fill_stage``, ``spw_l2_port``, ``spw_regs``, ``spw_amo_alu``
       and ``spw_xbar`` (8 lanes) in earlier runs. ``spw_axi_port`` was
       routed with no DRC violation but missed removal at ``l2_rst_n`` by
       2.6 ps at BC, before hold repair covered the removal checks, and was
       not run again. ``spw_fe`` (4 lanes) ended global routing with no
       overflow and +213.2 ps of setup slack, and was stopped at the start
       of detailed routing. ``spw_wt``, ``spw_wb``, ``spw_park_pool`` and
       ``spw_tag_store`` were not run. Both are for lack of time.
       ``spw_l2_mux``, ``spw_tag_arb``, ``spw_tag_pipe`` and ``spw_mshr``
       fit no size of the die rule and are not laid out. Release 1.0 waits
       on these.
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
