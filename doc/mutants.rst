Mutation testing
================

The mutant flow plants deliberate one-line faults in copies of the RTL and
checks that a named test notices each of them. Thirty lines are drawn once
across the units of the training build. Half of them are control logic and
half datapath, and each gets one fault from a fixed list of operators. The
faults are kept in ``dv/mutants/mutants.tsv`` as old text, new text and the
test that must catch them. They are test bugs for measuring the testbench
and never belong in the design.

Drawing the table
-----------------

``dv/mutants/draw.sh`` is run once from the repository root. It reads the
files of ``rtl/spw_l1d_train.f`` except the RAM behavioural models
(``spw_sram_1r1w.v``, ``spw_sram_1rw_be.v``) and the wiring files
(``spw_core.v``, ``spw_l1d_train.v``). A candidate is an ``if`` condition
or an assignment that fits on one line and to which at least one operator
applies. Declarations without an assignment, port connections, loop
headers, the reset test itself, statements that span lines and one-line
``if (c) x <= y;`` statements are never drawn.

Every candidate is classed as control or data. Conditions of ``if`` and
assignments to single-bit signals are control. A wider target is data when
its name carries a payload word (data, addr, tag, set, way, row, mask, be,
strb, scope, id, epoch, word), control when it names a pointer, count,
grant, select, bank or lane vector or is cleared by reset, and data
otherwise.

The two classes are shuffled separately with ``shuf --random-source``, and
15 lines are taken from the head of each. The random source is the AES-CTR
key stream that ``openssl enc`` produces from the seed
``speedwell-l1d-mutants-1`` with ``-control`` or ``-data`` appended, so the
draw repeats exactly on the same RTL. The operator of a line is chosen
among those that apply by a generator seeded with the seed, the file and
the line text. A constant is chosen only where no other operator applies.
Rows 1 to 44 were drawn by an earlier version of the script, which also
took lines that continue a statement.

A later draw with a larger total keeps every row and only adds new ones.
A row leaves the table only if its mutant no longer builds or its line is
gone from the RTL.

The first draw read only the training file list, before the atomic unit
existed, so ``spw_amo``, ``spw_amo_alu``, ``spw_wt`` and ``spw_axi_port``
got no rows. ``draw.sh --add file:count ...`` draws more rows from named
files of either build, half control and half data per file, with the same
seed, shuffle and operators. Rows 31 to 42 came from ``--add spw_amo.v:4
spw_amo_alu.v:2 spw_wt.v:4 spw_axi_port.v:2``, and the table records the
command. Rows 43 and 44 came from ``--add spw_write_hold.v:2`` after the
rule 3 write hold of ``spw_wb`` and ``spw_wt`` moved into that module. A
file that already has rows is refused.

Rows 13, 18 and 26 left the table when the atomic unit rewrote their lines
(``t_park_valid`` in ``spw_tag_pipe``, the store image byte in ``spw_fe``
and the epoch age in ``spw_wb``). Row 38 (``if (own)`` in ``spw_wt``) left
when the write-through buffer's old-epoch hold was rewritten, and row 19
(the skid select in ``spw_fe``) when that select was replicated per lane.
Row 5 moved with its line into ``spw_tag_store``, when the tag and dirty
RAMs left ``spw_tag_pipe``, and the table names the new file. Its line,
the forwarding match of the write in T, moved again when the RAM writes
were registered, and the row names its new number.
``dv/mutants/run.sh --check`` lists the rows whose line is gone or has
moved, without building anything.

Operators
---------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - operator
     - fault
   * - ``cond_invert``
     - the condition of an ``if`` is inverted
   * - ``eq_ne``
     - ``==`` and ``!=`` are swapped
   * - ``land_lor``
     - ``&&`` and ``||`` are swapped
   * - ``and_or``
     - ``&`` and ``|`` are swapped, binary or reduction
   * - ``or_drop``
     - one operand of an OR is removed
   * - ``inc_dec``
     - ``+ 1`` becomes ``- 1`` and the reverse
   * - ``mux_swap``
     - the two arms of ``?:`` are swapped
   * - ``lt_le``
     - ``<`` and ``<=``, or ``>`` and ``>=``, are swapped in a comparison
   * - ``reset_drop``
     - an assignment in a reset branch is removed
   * - ``not_drop``
     - a ``!`` or ``~`` is removed
   * - ``const_val``
     - the right-hand side becomes ``1'b0`` or ``1'b1``

The table
---------

``mutants.tsv`` is tab-separated. Lines starting with ``#`` are comments
and hold the seed.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - column
     - meaning
   * - ``id``
     - row number, never reused
   * - ``unit``
     - unit of the microarchitecture that owns the file
   * - ``file``, ``line``
     - RTL file and line number at the draw
   * - ``old``, ``new``
     - the whole line before and after the fault (empty for ``reset_drop``)
   * - ``operator``
     - operator from the list above
   * - ``class``
     - ``control`` or ``data``
   * - ``test``
     - ``unit:<name>`` for the bench in ``dv/unit/<name>``,
       ``infer:<name>`` for a test of ``dv/tests/list_infer.txt``, or a
       test name from ``dv/tests/list.txt``
   * - ``waiver``
     - ``-``, or the reason a proved-equivalent survivor is accepted

Each unit uses its own bench where it has one. The front end, the tag
pipeline and the registers and L2 port use the top-level test that
exercises them hardest. The front-end bench took 620 s to build in the
timed test run (test plan, Where the time goes), longer than a top-level
mutant build from the cache, so front-end rows run ``random_mixed_1``. A
survivor's row names the test that was added to kill it.

Running
-------

``make mutants`` (``dv/mutants/run.sh``) needs the run of every test that
``make test`` makes (``dv/run_tests.sh suite``), and starts it when there is
none. Every test that the table names must have passed there, because a
failing test cannot judge a mutant, and its length in cycles is taken from
that run. The script copies ``rtl/`` and ``dv/`` to ``$BUILD/mut/src``
once, and each row then gets a fresh copy in ``$BUILD/mut/m<id>``. The
line is found by its number, or else as the one line in the file that
equals the old text. Runs of blanks are ignored in the comparison, so that
reformatting keeps a row. The line is replaced, only the row's bench is
built, and only the row's test is run, with random initial state as in
``make test``.

The test runs with ``+max_cycles`` set to its unmutated length plus 10 %
and 100 cycles, so that a mutant that hangs or slows the test is stopped
by the testbench's cycle watchdog within about the test's own run time.
Every bench reads the plusarg. A wall-clock limit of ``TIMEOUT`` seconds
(1,800 by default) is kept as a backstop only, and a row that reaches it
is not counted as killed.

The bench is built by ``dv/run_tests.sh build``, with the same flags as in
``make test``, coverage included, and every compile goes through ccache.
Verilator's C++ output is not grouped (``--output-groups 0``), so that each
generated file is compiled and cached on its own, and a mutant recompiles
only the files that its change reaches. The files of the unmodified benches
come from the cache that ``make test`` has filled (``$BUILD/ccache``, or
``CCACHE_DIR`` when it is set). A mutant that removes a variable or a
temporary of the model changes its header, which every file includes
through the precompiled header, and that build compiles in full.

Rows run ``JOBS`` at a time, but never more than the memory available at
the start allows at 3 GB a row (``ROW_MEMORY_KB``). Top-level rows start
first, because their builds take longest, and the verdicts are printed in
row order, each killed row with the first failure line of its test.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - outcome
     - condition
   * - killed
     - the test reports a failure, an assertion fires, or the testbench's
       cycle watchdog stops it
   * - survived
     - the test passes
   * - waived
     - the test passes and the row holds a waiver
   * - no build
     - Verilator or the compiler rejects the mutant. This is not a kill,
       and the row must leave the table.
   * - gone
     - the old text is no longer found exactly once
   * - time-out
     - the test runs past ``TIMEOUT`` seconds. This is not a kill.

The script ends with ``N killed, M survived`` and the number of compiles
that ccache reused. It exits non-zero when a row survives without a
waiver, when more than two rows are waived, or when any row ends as no
build, gone or time-out. A row may be waived only after the mutant is
shown equivalent to the design.

Build time
----------

A top-level build was first timed in its two steps on the training top at
two build jobs. This was measured by hand outside make, with the flags of
``dv/sim.f``. Verilator took 22 seconds to write 42 MB of C++ in 86 files
on a quiet machine. The C++ compile took 271 seconds at ``-O1`` and 242
seconds at ``-O0`` while other builds raised the load average to about 20.
The compile is nearly all of a build, and a lower optimization level saves
little of it. A mutant of ``spw_tag_pipe`` then changed 2 of the 86 files,
and with ccache its build took 30 seconds at a load average of about 11, of
which 18 were Verilator. Before ccache, a top-level mutant build took 22 to
31 minutes on the loaded machine.

In the 2,092-second run under Results, at a load average of 14 to 17 on 8
cores, a unit-bench mutant built in 2 to 65 seconds and most top-level
mutants in 53 to 151 seconds. Rows 10, 21, 23, 34 and 37 took 311 to 687
seconds, as long as a full build, and row 34 was seen to change the model
header. Each test ran for under 2 seconds, except the watchdog kill of row
4, which took 89 seconds. The unmodified builds and their tests took 607
seconds.

Results
-------

At commit c967b48, whose RTL is that of commit ffa42de, ``make mutants``
ran inside ``.ci/run``, killed 38 rows and proved row 6 equivalent, so the
target passed (test plan, Run time). The runs below came before it.

``make mutants`` with ``JOBS=3`` was first run over all 37 rows before the
RTL change that added the acquire hold for old parked stores in
``spw_fence``, ``spw_mshr`` and ``spw_park_pool``. It took 4,020 seconds
at a load average of 20 to 27 on 8 cores. 35 rows were killed, row 6
survived with its waiver, and row 40 survived ``infer:random_fences``. Row
40 then got a new test (see Survivors), and ``dv/mutants/run.sh 40`` killed
it in 580 seconds.

The run of ``make mutants`` with ``JOBS=3`` on the RTL before the last
merge, with the new test, took 2,092 seconds (35 minutes) at a load
average of 14 to 17. ccache reused 2,274 compiles and ran 756. 36 rows were
killed, row 6 survived with its waiver, and the target passed. On an idle
8-core machine at ``JOBS=8``, seven rows run at once within 23 GB.
That run has not been measured.

The merge that moved the rule 3 write hold into ``spw_write_hold`` also
changed ``spw_fe``, ``spw_tag_arb``, ``spw_wb`` and ``spw_wt``, and rows 43
and 44 were drawn for the new module. ``make mutants`` with ``JOBS=3`` was
then started on that RTL at a load average of about 11. Every row was located, and the unmodified builds and the 13
named tests passed in 279 seconds. The run took 983 seconds. 37 rows were
killed, row 6 survived with its waiver, and row 44 survived, so the
target failed. Row 44 then got a new test (see Survivors), and row 33,
whose line had moved to a place where its old text is found twice, was
relocated to line 335.

On the RTL after that merge, with the new test of row 44, ``make mutants``
ran inside ``.ci/run`` at ``JOBS=8``, seven rows at a time, next to a
layout run on three cores. The unmodified builds and the 14 named tests passed in 189 seconds, and
the run took 619 seconds. 38 rows were killed and row 6 survived with its
waiver, so the target passed. ccache reused 2,022 compiles and ran 931.

The shared test run and the cycle budget were then measured inside
``.ci/run`` on commit 209e061, pinned to two cores of the shared machine
at ``JOBS=2``, so two rows ran at a time. The rows took 1,827 s after the
test run. A unit-bench row built in 6 to 57 seconds, most top-level rows
in 25 to 109 seconds, and rows 10, 21, 22, 23, 27, 34, 37 and 44 in 265 to
406 seconds, as long as a full build. ccache reused 2,288 compiles and ran
1,069. Every test ran for 1 second or less. 38 rows were killed and row 6
survived with its waiver, so the target passed. Row 4 was stopped by the
cycle watchdog at its budget of 8,543 cycles, and row 44 at its budget of
1,839 cycles, before the test's own 3,000-cycle check on load P.

The table below holds the run before that merge, with rows 43 and 44 from
the later runs. Its line numbers are those of that run, and
``dv/mutants/run.sh --check`` prints where each row is now.

.. list-table::
   :header-rows: 1
   :widths: 5 14 20 12 8 17 9 15

   * - id
     - unit
     - line
     - operator
     - class
     - test
     - result
     - first failure
   * - 1
     - mshr_file
     - ``park_pool.v:319``
     - ``const_val``
     - control
     - ``unit:tag_mshr``
     - killed
     - MSHR op differs from the bench's model
   * - 2
     - write_back
     - ``wb.v:440``
     - ``and_or``
     - control
     - ``unit:wb_fence``
     - killed
     - ``a_formal_write_bytes`` assertion
   * - 3
     - tag_pipeline
     - ``tag_pipe.v:911``
     - ``mux_swap``
     - control
     - ``random_fences``
     - killed
     - load returned a value never written
   * - 4
     - regs_l2_port
     - ``l2_port.v:196``
     - ``and_or``
     - control
     - ``rst_l2_mid``
     - killed
     - cycle watchdog
   * - 5
     - tag_pipeline
     - ``tag_store.v:128``
     - ``land_lor``
     - control
     - ``random_fences``
     - killed
     - ``a_pend_agrees`` assertion
   * - 6
     - write_back
     - ``wb.v:475``
     - ``reset_drop``
     - control
     - ``unit:wb_fence``
     - waived
     - none (equivalent, see below)
   * - 7
     - tag_pipeline
     - ``tag_pipe.v:953``
     - ``const_val``
     - control
     - ``random_fences``
     - killed
     - load returned a value never written
   * - 8
     - front_end
     - ``fe.v:306``
     - ``not_drop``
     - control
     - ``random_mixed_1``
     - killed
     - unexpected lane error
   * - 9
     - regs_l2_port
     - ``l2_mux.v:211``
     - ``reset_drop``
     - control
     - ``rst_tile_then_l2``
     - killed
     - ``a_ack_underflow`` assertion
   * - 10
     - tag_pipeline
     - ``tag_pipe.v:827``
     - ``const_val``
     - control
     - ``random_fences``
     - killed
     - ``a_pend_agrees`` assertion
   * - 11
     - tag_pipeline
     - ``tag_arb.v:581``
     - ``mux_swap``
     - control
     - ``random_fences``
     - killed
     - load returned a value never written
   * - 12
     - write_back
     - ``wb.v:538``
     - ``eq_ne``
     - control
     - ``unit:wb_fence``
     - killed
     - ``a_formal_wr_out`` assertion
   * - 14
     - front_end
     - ``fe.v:240``
     - ``eq_ne``
     - control
     - ``random_mixed_1``
     - killed
     - ``a_kind_store`` assertion
   * - 15
     - write_back
     - ``wb.v:271``
     - ``lt_le``
     - control
     - ``unit:wb_fence``
     - killed
     - FIFO credit given with the FIFO full
   * - 16
     - tag_pipeline
     - ``tag_arb.v:583``
     - ``mux_swap``
     - data
     - ``random_fences``
     - killed
     - load returned a value never written
   * - 17
     - tag_pipeline
     - ``tag_pipe.v:969``
     - ``const_val``
     - data
     - ``random_fences``
     - killed
     - load returned a value never written
   * - 20
     - mshr_file
     - ``mshr.v:402``
     - ``const_val``
     - data
     - ``unit:tag_mshr``
     - killed
     - ``a_rd_live`` assertion
   * - 21
     - tag_pipeline
     - ``tag_arb.v:607``
     - ``const_val``
     - data
     - ``random_fences``
     - killed
     - scratchpad load mismatch
   * - 22
     - tag_pipeline
     - ``tag_arb.v:720``
     - ``const_val``
     - data
     - ``random_fences``
     - killed
     - ``a_set_copy`` assertion
   * - 23
     - front_end
     - ``fe.v:403``
     - ``const_val``
     - data
     - ``random_mixed_1``
     - killed
     - ``a_progress`` assertion
   * - 24
     - mshr_file
     - ``fill_stage.v:87``
     - ``const_val``
     - data
     - ``unit:tag_mshr``
     - killed
     - fill data mismatches
   * - 25
     - tag_pipeline
     - ``plru.v:35``
     - ``not_drop``
     - data
     - ``plru_victim``
     - killed
     - second READ of a kept line
   * - 27
     - tag_pipeline
     - ``tag_pipe.v:835``
     - ``const_val``
     - data
     - ``random_fences``
     - killed
     - ``a_cap_found`` assertion
   * - 28
     - mshr_file
     - ``fill_stage.v:86``
     - ``const_val``
     - data
     - ``unit:tag_mshr``
     - killed
     - ``mshr_freeing`` not asserted
   * - 29
     - mshr_file
     - ``mshr.v:538``
     - ``const_val``
     - data
     - ``unit:tag_mshr``
     - killed
     - ``a_formal_pop_once`` assertion
   * - 30
     - tag_pipeline
     - ``tag_arb.v:544``
     - ``const_val``
     - data
     - ``random_fences``
     - killed
     - ``a_victim_free`` assertion
   * - 31
     - fence
     - ``amo.v:503``
     - ``cond_invert``
     - control
     - ``amo_mixed``
     - killed
     - ``a_at_unique`` assertion
   * - 32
     - fence
     - ``amo.v:230``
     - ``cond_invert``
     - control
     - ``amo_mixed``
     - killed
     - lane answered that was not open
   * - 33
     - fence
     - ``amo.v:327``
     - ``const_val``
     - data
     - ``amo_errors``
     - killed
     - response beat for an id with no request
   * - 34
     - fence
     - ``amo.v:513``
     - ``const_val``
     - data
     - ``amo_mixed``
     - killed
     - response beat for an id with no request
   * - 35
     - fence
     - ``amo_alu.v:165``
     - ``land_lor``
     - control
     - ``unit:amo_alu``
     - killed
     - fp32 result differs from the model
   * - 36
     - fence
     - ``amo_alu.v:306``
     - ``const_val``
     - data
     - ``unit:amo_alu``
     - killed
     - ``a_integer`` assertion
   * - 37
     - write_back
     - ``wt.v:361``
     - ``const_val``
     - control
     - ``infer:random_fences``
     - killed
     - ``a_list_used`` assertion
   * - 39
     - write_back
     - ``wt.v:296``
     - ``and_or``
     - data
     - ``infer:random_fences``
     - killed
     - load returned a value never written
   * - 40
     - write_back
     - ``wt.v:461``
     - ``and_or``
     - data
     - ``infer:wt_merge_held``
     - killed
     - ``a_wr_mask`` assertion
   * - 41
     - regs_l2_port
     - ``axi_port.v:294``
     - ``and_or``
     - control
     - ``unit:axi_port``
     - killed
     - ``a_crsp_hold`` assertion
   * - 42
     - regs_l2_port
     - ``axi_port.v:275``
     - ``const_val``
     - data
     - ``unit:axi_port``
     - killed
     - READ_DATA beat differs
   * - 43
     - write_back
     - ``write_hold.v:37``
     - ``and_or``
     - control
     - ``unit:wb_fence``
     - killed
     - test failure
   * - 44
     - write_back
     - ``write_hold.v:35``
     - ``const_val``
     - data
     - ``write_hold_same_epoch``
     - killed
     - P still open after 3,000 cycles (``run.sh 44``), cycle watchdog at
       1,839 cycles (``make mutants``)

Survivors
---------

Row 40 makes the byte mask of a write-through entry the AND of its old
mask and the captured store's mask, where a merge into an entry with an
unsent WRITE must OR them. It was killed by ``infer:random_fences`` on the
RTL of its draw, and it survived that test on the current RTL.
``wt_merge_held`` (inference build) holds AW and W, so the port's write
queue fills and the buffer keeps its entries. It sends 28 one-lane stores
to the two 64-byte blocks of one line, 24 to different words with four
strobe patterns and four more that store to earlier words again, and
then releases AW and W and runs a device release. Fewer than 28 writes
must reach AXI, so some stores were merged, and the writes must carry
exactly the stored bytes with the newest value of each. A load of the
line after an acquire is checked by the scoreboard. The training build has
no write-through buffer, so the test runs only on the inference top.
The unmodified design passes it with 7 writes for the 28 stores, and the
mutant fails the ``a_wr_mask`` assertion of the write-through checker.

Row 44 sets ``epoch_reached`` in ``spw_write_hold`` to 1, so that epoch 0
is always taken as just reached and the epoch that E reaches at
``epoch_adv`` never is. It survived ``unit:wb_fence``, which never holds a
load of epoch 0 unsent behind a write of the same epoch.
``write_hold_same_epoch`` (training build) runs the DR-16 claim and
eviction cases with no acquire, so that load P and WRITE X both carry the
epoch 0 that reset leaves in E, while rule 2 holds the READ of P behind
WRITE X. The mutant then holds WRITE X behind P as well, and the test
fails when P is still open 3,000 cycles after it was sent (``dv/mutants/run.sh
44``, 199 seconds). The unmodified design passes it.

Row 6 removes the reset of ``wbb_sent`` in ``spw_wb``. ``wbb_valid`` is
reset, and an entry becomes valid only at a capture, which writes its
``wbb_sent`` to ``2'b00`` in the same cycle. Every read of ``wbb_sent`` is
qualified by the entry's valid bit (``wr_ready_vec``, ``wb_pend_valid``,
``wbb_free``, and ``wb_old_ep`` through ``wbb_open``), except through ``wr_half`` into ``wr_block``, ``wr_mask``
and ``wr_data``, which are payload and are only used while ``wr_valid`` is
asserted. No test can kill it.

``dv/mutants/eqy/wb_sent.sh`` proves the mutant equivalent to the design
without a bound. It copies ``rtl/spw_wb.v`` to ``$BUILD/mut/wb_sent``,
applies the row to a second copy whose module is renamed
``spw_wb_mutant``, and runs ``wb_sent.sby`` on a miter of the two
(``spw_wb_sent_miter.sv``). Both copies get the same inputs, and every
input is free. Reset is asserted in the first cycle and may be asserted
again in any later cycle. Every flop starts at the same value in both
copies except ``wbb_sent``, which the mutant keeps at its power-up value.
From the second cycle on every output must be equal, and ``wr_block``,
``wr_mask`` and ``wr_data`` must be equal while ``wr_valid`` is asserted.
The proof is k-induction of depth 1 (``smtbmc`` with bitwuzla). Its lemmas
state that every flop other than ``wbb_sent`` is equal in both copies, that
the ``wbb_sent`` bits are equal in every entry captured since the last
reset, that a valid entry has been captured, that entry 0 has been captured
once any entry has, and that a write held by L2 (``wr_stuck``) names a
captured entry. It passed in 86 seconds. With the clear of ``wbb_sent`` at a
capture removed instead, BMC of the same miter finds ``wb_pend_valid``
differing at step 4. The script fails when the row's old text is not found
exactly once, when the copies differ in more than that line and the module
name, or when the proof fails or runs past ``TIMEOUT`` seconds (900 by
default). ``make mutants`` runs it after the rows.

Rows 9, 25 and 33 survived earlier runs and are killed by the tests their
rows now name. ``rst_tile_then_l2`` pulses ``rst_n`` alone with WRITEs
unacknowledged and then ``l2_rst_n`` alone, and the next release must
complete without an error (row 9, the reset of ``wr_out`` in
``spw_l2_mux``). ``plru_victim`` fills four ways of one set in order and
checks that the last touched line is kept and that each line is read
exactly once (row 25, the bit-PLRU victim choice). ``amo_errors`` sends
atomic requests with lanes in error and checks every response id against
the requests outstanding (row 33, the id of an error response in
``spw_amo``).
