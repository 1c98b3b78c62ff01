Known issues
============

Every missed target, failing test, unbuilt feature and known weakness of
the block is listed here with its reason. A test listed in
``dv/tests/known_fail.txt`` still runs in ``make test`` and is reported as
a known failure without failing the suite, but only when it fails with the
exact line listed there and in no other way. The figures name the make
target that measured them.

Missed targets and failing tests
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - item
     - reason
   * - mutant waiver
     - Row 6 (the reset of ``wbb_sent`` in ``spw_wb``) survives its test
       and is waived because it is proved equivalent to the design.
       ``dv/mutants/eqy/wb_sent.sh`` proves by k-induction that a miter of
       ``spw_wb`` and its mutated copy shows no output difference in any
       cycle, with every input free and the payload of a write compared
       while ``wr_valid`` is asserted. ``make mutants`` runs the proof
       after the rows.
   * - formal sizes
     - The 14 proofs of ``make formal`` are unbounded, and the 3 cover runs
       state their depth. The MSHR file is proved with 4 MSHRs and 8 park
       entries, not the shipped 32 and 64, and its harness stands in for
       the units that drive its claim, set-park and far-atomic inputs
       (Formal proofs, Not covered).
   * - release bound counted from acceptance
     - The release bound (interface specification, Fences) is judged from
       the release's acceptance in every release test, with a 60-cycle
       WRITE_ACK. The nine tests below miss it and are listed in
       ``dv/tests/known_fail.txt``, each with its count of missed rounds.
       In most of them the drain waits on L2 read or atomic latency that
       comes before the write-back, because ordering rules 3 and 4
       (microarchitecture specification, Ordering rules) make the release
       wait for older loads to send their READs and rule 3 holds its
       WRITEs behind a load of an older epoch whose READ is unsent. Each
       test but ``release_parked_store`` also prints the time from that
       later moment, which decides no verdict. The RTL has not been
       changed for these cases.
   * - release behind two acquires and a held READ
     - Load A misses, an acquire, load B misses and its READ waits about 60
       cycles for A's fill under rule 3, a second acquire, and a device
       release with 63 lines in the FIFO. The claims of epoch 2 wait for
       B's READ. ``dr26_release_after_acquires`` measured 249 cycles
       against 198 (185 from B's READ), and each further acquire and miss
       adds about 60 (``make test``).
   * - release with evictions held under rule 3
     - Three evicted lines and an early claim wait in the write-back buffer
       for an epoch-1 READ held behind a fill, with 63 lines in the FIFO.
       ``release_held_evictions`` measured 299 cycles against 198 (123 from
       the moment, 193 from the epoch-1 READ, ``make test``).
   * - release while an epoch-1 load waits to re-request a dirty line
     - The dirty line must be read again for the epoch-1 load before its
       WRITE, and its first fill is held 20 cycles past the release's
       acceptance. ``model_c16_claim_rerequest`` measured 96 cycles against
       74 at an occupancy of 1 in both rounds of that variant (67 from the
       moment, ``make test``).
   * - release behind a store parked on a fill
     - A store to a line whose fill is in flight parks on the MSHR and is
       performed only when it replays after the fill, so the release waits
       for the READ before its WRITE can go. ``release_parked_store``
       missed all 17 of its device rounds, 126 to 140 cycles against 72 to
       80 with fills at a 60-cycle READ latency, and 176 and 276 cycles
       against 72 with the fill held 100 and 200 cycles past acceptance
       (``make test``). The release completes about 73 cycles after the
       fill, so the READ latency adds to its time.
   * - release after a far atomic
     - L2 performs the ATOMIC 300 cycles after accepting it, and the
       release must not complete before the ATOMIC is answered, or a
       consumer could see the later flag without the atomic's result.
       ``release_after_far_atomic`` measured 305 cycles against 72 with an
       empty FIFO in all 12 rounds, 6 cycles after the answer (``make
       test``). The bound's condition in the interface specification does
       not bound the ATOMIC latency, so no design that keeps this order
       meets the bound here.
   * - releases behind loads in random traffic
     - With ``+bound=2`` a release is offered after 40 idle cycles while
       older loads may still wait on L2. ``stress_release_set_park`` (loads
       parked on one set) missed 2 of 3 judged releases, 147 and 116 cycles
       against 76. ``stress_release_older_loads`` missed 4 of 5, 270, 140
       and 217 cycles against 78 and 118 against 76 (``make test``).
   * - release with lines held in the write-back buffer
     - While a load of an older epoch has not sent its READ, rule 3 holds
       evicted lines and claims in the write-back buffer. The buffered lines
       are not counted in the occupancy, and their WRITEs go ahead of the
       drain once that READ is sent. ``release_held_halves_sweep`` holds
       the epoch-1 READs behind a fill let go 100 cycles after the release
       is accepted and misses every one of its 64 rounds. It measured 111
       to 126 cycles against 72 with an empty FIFO, 188 to 218 against 80
       with four evicted lines dirty in both halves at an occupancy of 4,
       268 to 298 against 160 at 44, and 301 to 331 against 198 at 63 with
       three evictions and an early claim, also with an L2 that answers
       WRITE_ACKs first (``make test``). From 1 to 16 epoch-1 loads the
       figure grows by about 30 cycles, or 14 with WRITE_ACKs first. The
       134 WRITEs worked out for the case at 63 lines cannot be sent,
       because a store is accepted only with 32 FIFO slots free, and the
       test sends 102.
   * - release behind misses returning during the drain
     - A drain of lines dirty in both halves sends one WRITE per cycle, so
       its WRITE_ACKs take every cycle of the L2 response channel, and
       READ_DATA of misses sent just before the release delays them. L2 may
       answer in any order, and the stream of WRITEs stops at 64
       unacknowledged. ``release_misses_halves_sweep`` missed 8 of its 32
       rounds. With 32 such misses and 63 lines, 32 of them dirty in both
       halves, it measured 216 cycles against 198 and the specification's
       200, and 199 with 16 misses. At 12 and 32 lines the bound is missed
       with 8 or more misses (123 and 163 cycles with 32 misses, against 96
       and 136). With an L2 that answers WRITE_ACKs first every round meets
       the bound (194 cycles at 63 lines, ``make test``).
       ``release_bound`` keeps one half of each line dirty, so its
       acknowledgments leave room for the read data.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - feature
     - state
   * - layout of every unit
     - ``make pnr`` fails. With the budgets of ``syn/budgets`` (from the
       tops of commit 29b75a3), eleven units are laid out clean (every net
       routed, no DRC violation, positive setup and hold slack at WC and
       BC): ``spw_rst_sync``, ``spw_regs``, ``spw_fence``,
       ``spw_write_hold``, ``spw_amo_alu``, ``spw_fill_stage``,
       ``spw_mshr`` and ``spw_xbar`` on RVT cells, and ``spw_plru``,
       ``spw_l2_port`` and ``spw_amo`` with the LVT swap of timing repair.
       Eight miss setup at WC on port paths. Their best figures are
       ``spw_fe`` -0.5 ps (on RVT cells; a run with the LVT swap was
       +12.9 ps after global routing but did not finish), ``spw_bank``
       -7.1 ps (LVT swap, 50% die), ``spw_axi_port`` -19.7 ps (LVT swap),
       ``spw_wb`` -37.6 ps and ``spw_wt`` -76.6 ps (both on RVT cells; a
       run of ``spw_wt`` with the LVT swap was +0.2 ps after global routing
       but did not finish), ``spw_tag_store`` -74.6 ps (registered RAM
       writes, LVT swap), ``spw_park_pool`` -117.2 ps with hold at BC
       -43.1 ps (RVT cells, ``make pnr`` on commit 8dd2976) and
       ``spw_l2_mux`` -197.8 ps.
       Four of them cannot meet their budgets in any layout.
       ``spw_tag_store`` gets ``d_set`` at 2,112.1 ps, which leaves 337.9 ps
       to the read-address pins of its 30 macros after their 50 ps setup.
       ``spw_park_pool`` gets ``info_rd_en`` at 2,417.9 ps, 32.1 ps before
       the setup of its lane-info macros. The budgets of ``spw_l2_mux`` from
       ``wr_block`` to ``creq_addr`` and of ``spw_axi_port`` from
       ``l2_open`` to ``crsp_valid`` add up to more than the period, or
       leave a gate less than its delay (room of a closed pair, below). The
       fix is in the RTL and the budget script: registers where these
       routes cross a unit boundary, budgets that respect the paths through
       a unit, then synthesis, budgets and every layout again.
       ``spw_tag_arb`` now has a die sized for its pins (165 um, 75% of the
       slots) and was placed at full size (-62.0 ps setup on RVT cells
       after detailed placement), but has no routed layout.
       ``spw_tag_pipe`` keeps about 31,000 cells of logic that no lane
       count reduces, so it has no size under 40,000 cells, and its budget
       from ``b_bk_rdata`` to ``b_wb_cap_data`` adds up to 2,559.7 ps. A
       release waits on these.
   * - hold of both tops
     - Hold at the fast corner is timed only by ``make pnr``, unit by
       unit, and the tops are not laid out.
   * - gate-level checks
     - ``make gates`` passes the reset from X and ``random_fences`` on the
       709,613-cell training netlist of commit 36ab2c9, and was not run
       after the tag store change, with
       ``spw_rst_sync``, ``spw_regs`` and ``spw_plru`` kept as modules.
       The inference top has no gate-level check, and the top-level check,
       being two-state, sees no X.

Weaknesses found by reasoning or probes
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - item
     - description
   * - acquire behind a returned load
     - A fence is held at the port while the load request ahead of it
       holds lanes that a try returned. With every MSHR busy such a load
       waits for an MSHR, and the acquire behind it was held 205 cycles in
       ``dr21_acquire_after_try`` before it was accepted (``make test``).
       The bound of 3 cycles is met from acceptance. The acquire cannot go
       first, because an acquire never passes an older load group.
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
   * - acquire behind an entry held through fifteen advances
     - An acquire waits while a load or far atomic issued before the last
       fifteen wide acquires is unanswered, a store issued before them is
       still parked, or the WRITE of a store or eviction issued before them
       is unsent (interface specification, Fences), because one old mark
       cannot rank an entry two passes behind E. Such an entry needs an L2
       stall of hundreds of cycles, and the load after that acquire then
       misses the acquire bound (3 cycles, or 260 with a sweep
       pending).
       ``dr22_old_mark_wrap`` holds the L2 request channel while sixteen
       acquires are sent, until the sixteenth advance or 2,000 cycles (test
       plan, Tests), so its sixteenth acquire has such an entry ahead of
       it. The test checks data and order only, and it passes.
   * - a load whose READ was sent before a release
     - In the training build a release waits for an older load only until
       its READ has been sent (interface specification, Memory model,
       Release). L2 orders only requests to one 64-byte block (interface
       specification, L2 port protocol), so that load can be performed in
       L2 after a WRITE to another block that the tile sends after the
       release, unless L2 performs a READ ahead of every later request of
       the port. The L2 protocol as written does not require that. Another
       tile that sees the later WRITE can then write a value that the
       earlier load returns. This was found by reading the documents, and
       no test arranges it.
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
   * - marked load on a full write queue
     - A load marked by an acquire waits while a replay in T reads the
       bank whose queue a fill has filled, so the queue writes an entry
       into the macro by the end of the cycle after ``bk_hold`` rises. The
       bank array checker asserts that a full queue drains in the next
       cycle, but no test arranges the marked load in that place, and the
       case rests on that assertion and on reasoning.
   * - tile release behind fill pushes
     - ``bk_wq_empty`` counts every entry of the bank write queues, fill
       pushes included, so a tile release also waits for the pushes of
       fills to drain. Fills alternating with reads of the same banks can
       keep a queue from draining until it fills. Leaving fill entries out
       would need a mark of store pushes on every queue entry. With 16 and
       32 fills streaming, ``tile_release_fill_stream`` measured 6 cycles
       (``make test``). A case where fills keep a queue from draining has
       not been produced.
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
       cases have directed tests instead: ``model_c13_set_park_mshr_credit``
       for the kept credit, and ``far_atomic_parked_load`` and
       ``far_atomic_acquire_order`` for the order of atomics.
   * - counterexamples C-1 and C-3
     - The block always offers the WRITE of an evicted line to L2 before the
       READ that follows it, so the exact order of the counterexamples
       cannot be forced from the ports. The tests check the order and the
       data instead.
   * - local atomics to one bank
     - D withholds the whole bank of a local atomic for 3 cycles until its
       result is pushed, because the row of a cache word is known only at T.
       Local atomic lanes to one bank therefore issue one every 4 cycles.
   * - wires between units
     - No run times the wires at the top between laid-out units. The unit
       budgets split the slack of the synthesized top, which has no wires,
       so a path between units meets the period only if its top-level wire
       fits in the slack that the top leaves it.
   * - reset tree at the top
     - The release from ``spw_rst_sync`` to the reset pins of the units is
       given a 600 ps allowance, estimated from repeated ``BUFx12f`` on
       640 um of wire at WC. No layout of the top measures it.
   * - budgets of units in both tops
     - A unit in both tops takes the budget points of the training top,
       and only ``spw_axi_port`` and ``spw_wt`` take those of the
       inference top. The 31 pairs that missed the period (``make
       budgets`` lists them) were closed on both sides, so the units on
       them get less than either top's own split.
   * - slack with the unit budgets
     - The training top as ``syn/budgets.tcl`` models it, with 60 ps of
       port buffers on every crossing and the reset allowances, has a worst
       slack of -126.9 ps and a total of -99,955 ps over 1,990 endpoints,
       against +103.2 ps without the charges (``make budgets``). The
       inference top has -87.7 ps. The negative routes cross three or four unit boundaries
       in one cycle: from ``cfg_ways`` of ``spw_regs`` through
       ``spw_tag_store``, ``spw_plru`` and the tag pipeline into
       ``spw_park_pool`` (1,605 endpoints, -126.9 ps), and from ``req_op``
       through ``spw_fe``, ``spw_wb``, the tag arbiter and ``spw_mshr``
       into ``spw_park_pool`` (384 endpoints, -76.8 ps). The budgets split
       the shortfall between the units of such a route, so the ports of
       ``spw_regs``, ``spw_tag_store``, ``spw_plru``, ``spw_fe``,
       ``spw_fence``, ``spw_wb``, ``spw_mshr``, ``spw_fill_stage`` and
       ``spw_park_pool`` on it leave the unit less than its delay in the
       top, by up to 209 ps (``plru_carved``). The fix belongs in the RTL:
       the routes start at a register or a chip pin and end in the park
       pool's entries in the same cycle, and a register on each route
       would split them. A reading of the RTL found one cut for each that
       changes no port: the carved-way mask of ``spw_tag_store`` as a flop
       (``cfg_ways`` changes only at the edge that ends a carve, and no tag
       is read in the cycle after it), and ``fe_store_wait`` registered in
       ``spw_wb`` (the early claims of a store that waits for admission
       start one cycle later). Neither has been built or simulated. The
       release of ``rst_n`` to ``req_ready`` (-87.7 ps) fills the period
       with the chip budgets and the reset allowances alone, and the 100 ps
       of the synchronizer gate does not cover the inverter ahead of it
       (31.7 ps). Four chip-pin ports of ``spw_fe`` on these routes
       (``req_op``, ``req_valid``, ``pin_rst_n``, ``req_ready``) take 715.0
       to 727.6 ps outside the unit, less than the chip's 750 ps.
   * - a pair that no split can close
     - ``t_wb_cap_tag`` from ``spw_tag_pipe`` to ``spw_wt`` in the
       inference top was 1,810.2 ps short, because the tag pipeline's point
       comes from the training top, where the port arrives at 1,782.3 ps.
       Closing it on both sides leaves ``spw_wt`` 84.2 ps and
       ``spw_tag_pipe`` 44.0 ps less than their delays (``make budgets``).
       One budget file per unit cannot serve both tops on this port.
   * - room of a closed pair
     - The split of a short pair measures the room of each side from its
       synthesized arrival or required time. A path through the unit from
       an input whose budget point lies later than its synthesized arrival
       is not seen, so an output on such a path can be raised past what
       the path leaves it. ``wr_block`` to ``creq_addr`` of ``spw_l2_mux``
       gets 2,177.5 ps of input delay and 376.4 ps of output delay, more
       than the period, and its layout misses by 197.8 ps. ``l2_open`` to
       ``crsp_valid`` of ``spw_axi_port`` keeps 53.7 ps for a path of about
       95 ps, so its layout misses. The generator does not check that the
       input and output delays of a path through a unit leave it time,
       because the tables hold no delays between the ports of a unit.
   * - charges of the budget model
     - A net from the logic of a parent into a unit it contains (the tag
       pipeline into ``plru_bits``, ``spw_mshr`` into ``pop_valid`` of
       ``spw_park_pool``) and a net between a chip pin and a unit are not
       charged with port buffers in the modelled top, while the points
       of their ports count 35 and 25 ps. The model's slack along such
       paths is optimistic by up to 60 ps. A port takes its latest
       arrival and earliest required time across rising and falling
       edges, which is pessimistic by up to the difference between them.
   * - ``make synth`` and the reset nets
     - The timing step of ``make synth`` leaves out every path through a
       reset net of more than 32 loads, because those nets are unbuffered
       before placement. These paths are timed only by ``make pnr``.
