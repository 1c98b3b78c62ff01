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
   * - acquire after a passed early op
     - The fairness rule that bounds the wait of older ops under an acquire
       stream (``dr17_acquire_stream``, 257 cycles against 36 + 260) takes
       the ACQUIRE's priority away once an early op has been
       passed by the previous acquire and its first load. The load after
       such an acquire issues 4 cycles after it, against 3. A single
       acquire, or one with every MSHR busy, meets 3 cycles
       (``acquire_bound``, ``make test``).
   * - ``dr20_one_bank_fills_busy``
     - With every MSHR busy and fills staged every two cycles, D waits for
       an MSHR that is about to free instead of letting a group that hits
       try, so 32 hits on one bank take 37 cycles against 36. D should wait
       only while the request keeps its slack. ``make test``.
   * - acquire behind a returned load
     - A fence is held at the port while the load request ahead of it
       holds lanes that a try returned. With every MSHR busy such a load
       waits for an MSHR, and the acquire behind it was held 205 cycles in
       ``dr21_acquire_after_try`` before it was accepted. The bound of 3
       cycles is met from acceptance. The acquire cannot go first, because
       an acquire never passes an older load group.
   * - clock of the full design
     - ``make synth`` at 2.5 ns (slow corner) leaves a worst setup slack of
       -455 ps in the training top (701,171 cells, 163,538 um2) and -32 ps in
       the inference top (729,602 cells). These are the best of two full
       attempts in this release. The training top fails from ``t_line``
       through the set-parked lookup and the dirty FIFO removal in
       ``spw_wb`` (restructured in RTL since, not yet re-timed in a full
       run) and from ``req_op`` through ``fe_store_wait`` into the atomic
       unit's op registers (-174 ps). The inference top fails from the MSHR's
       presented park entry into the atomic unit. Neither run includes the
       load try or the later fixes. See ``doc/synthesis.rst``.
   * - mutants on the merged RTL
     - Rows 31 to 42 (atomic unit, ALU, write-through buffer, AXI port) are
       killed on the merged RTL, row 33 by ``amo_errors``. Rows 1 to 30 were
       last run before the atomic unit, and ``make mutants`` over the whole
       table has not run on the current RTL. A top-level mutant build took
       22 to 31 minutes on the loaded machine, so the target is not part of
       CI.
   * - formal depth
     - ``make formal`` proves ``fence_epoch``, ``fence_release`` and
       ``wb_count`` unbounded. ``wb_once`` (depth 8), ``wb_write`` (7),
       ``mshr_line`` (6), ``mshr_park`` (12) and ``mshr_credit`` (12) are
       bounded, because the unbounded engines gave no verdict. ``mshr_line``
       at depth 6 does not reach an MSHR being freed.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - feature
     - state
   * - layout of the remaining units
     - ``make pnr`` laid out ``spw_bank``, ``spw_fill_stage``,
       ``spw_l2_port``, ``spw_regs``, ``spw_amo_alu`` and ``spw_fence`` with
       every net routed, no DRC violation and positive setup and hold slack
       at WC and BC. ``spw_l2_mux``, ``spw_amo``, ``spw_tag_arb``,
       ``spw_tag_pipe``, ``spw_wb``, ``spw_park_pool`` and ``spw_xbar`` were
       not run to the end, so ``make pnr`` fails on them. ``spw_fe``,
       ``spw_mshr``, ``spw_wt`` and ``spw_axi_port`` are not in its list.
   * - gate-level top-level test
     - ``make gates`` checks the reset from X on the full training netlist
       (pass, on the netlist before the load try). The top-level test on the
       netlist has not run, because Verilator needs about 16 GB for it.
   * - formal proof of the load try
     - No SymbiYosys harness proves that a returned try changes no state.
       The property runs as concurrent SVA in the tag pipeline checker in
       every simulation.

Weaknesses found by reasoning or probes
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - item
     - description
   * - old parked stores
     - An acquire waits while an old-marked load group or write-back entry
       holds E+1, so no such entry is ranked one pass wrong. Parked stores
       are not in that wait, because the park pool reports only load
       groups, so a store parked through fifteen acquires could still be
       ranked one pass wrong. Not reached by any test.
   * - release behind an issuing request
     - A release accepted while a load request with 32 misses still issues
       its groups waits for those groups and took 223 cycles in
       ``release_bound`` (``make test``). The bound is measured, and met,
       once the misses have left D.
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
