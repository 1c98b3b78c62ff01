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
   * - acquire bound with every MSHR busy
     - ``acquire_bound`` (``make test``) measures 52 to 54 cycles from an
       acquire to the issue of the next load when 32 misses are in flight,
       against 3. Every cache load group reserves an MSHR credit at D,
       because D cannot know whether it will miss, so a load that would hit
       waits at D until an MSHR frees. Meeting the bound needs loads to
       issue without an MSHR credit and wait for an MSHR after T in age
       order. One attempt (a load without a credit parks on its set list and
       the next free MSHR is reserved for the oldest such load) was built
       outside the repository but not landed, because it changes the
       architecture's rule that an op without its credits waits at D and the
       checker that enforces it. With up to 31 misses in flight the bound
       holds (2 cycles).

   * - clock of the full design
     - ``make synth`` at 2.5 ns (slow corner) gave a worst setup slack of
       -5,390 ps on the first full run and -5,505 ps on the second, both in
       the front end's bank-mask searches from ``req_op`` and ``skid_valid``
       (605,723 cells, 151,574 um2 on the second run). The front end alone,
       with those searches rebuilt as log-depth lowest-lane picks, meets
       2.5 ns (+372 ps, ``make synth SYN_TOP=spw_fe``), but the full design
       has not been synthesized again with it. Next on the list are the
       ``skid_valid`` fanout (about -1.6 ns before placement) and one gate
       driving 65 bank macro write pins (-968 ps). See
       ``doc/synthesis.rst``.
   * - mutants after the atomic unit
     - ``make mutants`` killed 29 of 30 rows and waived one on the RTL before
       the atomic unit was merged. It has not been run on the merged RTL, and
       it is not part of CI yet because it takes about 40 minutes.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - feature
     - state
   * - layout
     - ``make pnr`` does not exist yet. No placement, routing or gate-level
       run from X has been done.
   * - coverage and formal targets
     - ``make coverage`` and ``make formal`` do not exist yet. The bound
       checkers run in every simulation, but no property has been proved
       with SymbiYosys and no coverage has been collected.

Weaknesses found by reasoning or probes
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - item
     - description
   * - second wrap of an old mark
     - A load group or write-back entry carries one old bit. If it stays
       unsent (in the inference build, unanswered) while E advances sixteen
       times, which takes at least two complete sweeps, it is ranked as the
       youngest old group, so rule 3 can misorder it and an old write-back
       entry can wait for a younger load of its own line. Not reached by any
       test.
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
