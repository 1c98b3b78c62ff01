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
(``spw_core.v``, ``spw_l1d_train.v``). A line is a candidate when at least
one operator applies to it. Declarations without an assignment, port
connections, loop headers, the reset test itself and one-line
``if (c) x <= y;`` statements are never drawn.

Every candidate is classed as control or data. Conditions of ``if`` and
assignments to single-bit signals are control. A wider target is data when
its name carries a payload word (data, addr, tag, set, way, row, mask, be,
strb, scope, id, epoch, word), control when it names a pointer, count,
grant, select, bank or lane vector or is cleared by reset, and data
otherwise. A continuation line takes the class of its statement.

The two classes are shuffled separately with ``shuf --random-source``, and
15 lines are taken from the head of each. The random source is the AES-CTR
key stream that ``openssl enc`` produces from the seed
``speedwell-l1d-mutants-1`` with ``-control`` or ``-data`` appended, so the
draw repeats exactly on the same RTL. The operator of a line is chosen
among those that apply by a generator seeded with the seed, the file and
the line text. A constant is chosen only where no other operator applies.

A later draw with a larger total keeps every row and only adds new ones.
A row leaves the table only if its mutant no longer builds or its line is
gone from the RTL.

The first draw read only the training file list, before the atomic unit
existed, so ``spw_amo``, ``spw_amo_alu``, ``spw_wt`` and ``spw_axi_port``
got no rows. ``draw.sh --add file:count ...`` draws more rows from named
files of either build, half control and half data per file, with the same
seed, shuffle and operators. Rows 31 to 42 came from ``--add spw_amo.v:4
spw_amo_alu.v:2 spw_wt.v:4 spw_axi_port.v:2``, and the table records the
command. A file that already has rows is refused.

Rows 13, 18 and 26 left the table when the atomic unit rewrote their lines
(``t_park_valid`` in ``spw_tag_pipe``, the store image byte in ``spw_fe``
and the epoch age in ``spw_wb``). Row 38 (``if (own)`` in ``spw_wt``) left
when the write-through buffer's old-epoch hold was rewritten, and row 19
(the skid select in ``spw_fe``) when that select was replicated per lane.
Row 5 moved with its line into ``spw_tag_store``, when the tag and dirty
RAMs left ``spw_tag_pipe``, and the table names the new file.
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
exercises them hardest. The front-end bench takes about five minutes to
compile, which is longer than a top-level build, so front-end rows run
``random_mixed_1``.

Running
-------

``dv/mutants/run.sh`` (``make mutants``) copies ``rtl/`` and ``dv/`` to
``$BUILD/mut/src`` once, then builds the unmodified copy and runs every
test that the table names. A test that fails there stops the run, because
it cannot judge a mutant. Each row then gets a fresh copy in
``$BUILD/mut/m<id>``, and ``JOBS`` rows run at once, each building with
``BUILD_JOBS`` Verilator jobs (2 by default). The line is found by its
number, or else as the one line in the file that equals the old text. Runs
of blanks are ignored in the comparison, so that reformatting keeps a row.
The line is replaced, only the row's binary is built, and the row's test is
run with random initial state, as in ``make test``.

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
     - Verilator rejects the mutant. This is not a kill, and the row must
       leave the table.
   * - gone
     - the old text is no longer found exactly once
   * - time-out
     - the build runs past ``BUILD_TIMEOUT`` seconds (3,600 by default) or
       the test past ``TIMEOUT`` seconds (300 by default). This is not a
       kill.

Top-level rows start first, because their builds take longest, and the
verdicts are printed in row order. The script
prints one line per mutant and ends with ``N killed, M survived``. It exits
non-zero when a row survives without a waiver, or when any row ends as no
build, gone or time-out. At most two rows may be waived, and only after
the mutant is shown equivalent to the design.

Nearly all of the run time is spent in Verilator builds. At two build jobs
a unit-bench build takes about 25 seconds and a top-level build 60 to 110
seconds on an idle machine, while each test runs for a few seconds. With
the load of other builds and synthesis on the same 8 cores, a top-level
build took 23 to 25 minutes.

Results
-------

The table was run once against the RTL it was drawn from. 27 mutants were
killed and 3 survived, with no build failures and no time-outs. The run
took 2,453 seconds at two build jobs on a shared machine (10 unit-bench and
20 top-level rows, plus the unmodified builds).

Rows 6, 9 and 25 were then run again after the follow-up described under
Survivors. Rows 9 and 25 were killed by their new tests, and row 6 survived
as before, so it now carries a waiver. The table below holds the test and
result of every row after that run, with 29 mutants killed and one waived.
That run took 1,925 seconds at two build jobs, and row 6 was run once more
with its waiver in place.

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
     - ``park_pool.v:304``
     - ``const_val``
     - control
     - ``unit:tag_mshr``
     - killed
     - ``a_park_used_count`` assertion
   * - 2
     - write_back
     - ``wb.v:365``
     - ``and_or``
     - control
     - ``unit:wb_fence``
     - killed
     - WRITE with the wrong block and mask
   * - 3
     - tag_pipeline
     - ``tag_pipe.v:843``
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
     - ``tag_pipe.v:541``
     - ``land_lor``
     - control
     - ``random_fences``
     - killed
     - load returned a value never written
   * - 6
     - write_back
     - ``wb.v:388``
     - ``reset_drop``
     - control
     - ``unit:wb_fence``
     - waived
     - equivalent, see below
   * - 7
     - tag_pipeline
     - ``tag_pipe.v:880``
     - ``const_val``
     - control
     - ``random_fences``
     - killed
     - load returned a value never written
   * - 8
     - front_end
     - ``fe.v:213``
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
     - release after an idle L2 reset ended with an error
   * - 10
     - tag_pipeline
     - ``tag_pipe.v:769``
     - ``const_val``
     - control
     - ``random_fences``
     - killed
     - cycle watchdog
   * - 11
     - tag_pipeline
     - ``tag_arb.v:430``
     - ``mux_swap``
     - control
     - ``random_fences``
     - killed
     - load returned a value never written
   * - 12
     - write_back
     - ``wb.v:453``
     - ``eq_ne``
     - control
     - ``unit:wb_fence``
     - killed
     - release did not complete
   * - 13
     - tag_pipeline
     - ``tag_pipe.v:753``
     - ``land_lor``
     - control
     - ``random_fences``
     - killed
     - load returned a value never written
   * - 14
     - front_end
     - ``fe.v:163``
     - ``eq_ne``
     - control
     - ``random_mixed_1``
     - killed
     - load returned a value never written
   * - 15
     - write_back
     - ``wb.v:261``
     - ``lt_le``
     - control
     - ``unit:wb_fence``
     - killed
     - FIFO credit given with the FIFO full
   * - 16
     - tag_pipeline
     - ``tag_arb.v:432``
     - ``mux_swap``
     - data
     - ``random_fences``
     - killed
     - load returned a value never written
   * - 17
     - tag_pipeline
     - ``tag_pipe.v:894``
     - ``const_val``
     - data
     - ``random_fences``
     - killed
     - load returned a value never written
   * - 18
     - front_end
     - ``fe.v:456``
     - ``const_val``
     - data
     - ``random_mixed_1``
     - killed
     - WRITE carried a byte never stored
   * - 19
     - front_end
     - ``fe.v:159``
     - ``mux_swap``
     - data
     - ``random_mixed_1``
     - killed, then left the table
     - unexpected lane error (line since rewritten)
   * - 20
     - mshr_file
     - ``mshr.v:355``
     - ``const_val``
     - data
     - ``unit:tag_mshr``
     - killed
     - ``a_rd_live`` assertion
   * - 21
     - tag_pipeline
     - ``tag_arb.v:456``
     - ``const_val``
     - data
     - ``random_fences``
     - killed
     - scratchpad load mismatch
   * - 22
     - tag_pipeline
     - ``tag_arb.v:553``
     - ``const_val``
     - data
     - ``random_fences``
     - killed
     - cycle watchdog
   * - 23
     - front_end
     - ``fe.v:292``
     - ``const_val``
     - data
     - ``random_mixed_1``
     - killed
     - cycle watchdog
   * - 24
     - mshr_file
     - ``fill_stage.v:85``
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
     - second READ of D
   * - 26
     - write_back
     - ``wb.v:355``
     - ``const_val``
     - data
     - ``unit:wb_fence``
     - killed
     - WRITE sent ahead of an older unsent load
   * - 27
     - tag_pipeline
     - ``tag_pipe.v:777``
     - ``const_val``
     - data
     - ``random_fences``
     - killed
     - dirty byte lost at a release
   * - 28
     - mshr_file
     - ``fill_stage.v:84``
     - ``const_val``
     - data
     - ``unit:tag_mshr``
     - killed
     - ``a_op_live`` assertion
   * - 29
     - mshr_file
     - ``mshr.v:484``
     - ``const_val``
     - data
     - ``unit:tag_mshr``
     - killed
     - ``a_op_live`` assertion
   * - 30
     - tag_pipeline
     - ``tag_arb.v:395``
     - ``const_val``
     - data
     - ``random_fences``
     - killed
     - WRITE carried a byte never stored

Rows 31 to 42 were run on the RTL of their draw, before the old-epoch write
hold was merged. Rows 35 and 36 ran first with ``dv/mutants/run.sh 35 36``
(``JOBS=2``, 245 seconds). The other ten ran with ``dv/mutants/run.sh 31 32
33 34 37 38 39 40 41 42`` at ``JOBS=3``, which took 5,262 seconds on a
machine loaded by other builds and synthesis. The unmodified builds took
1,485 seconds of that, a top-level mutant build 1,340 to 1,880 seconds and
a unit-bench mutant build under 70 seconds. Nine rows were killed and row
33 survived ``amo_mixed``. Row 33 forces the id of the error response to a
request whose atomic lanes are in error, which ``amo_mixed`` never sends.
``amo_errors`` sends such requests and checks every response id against the
requests outstanding, and it killed row 33 in a separate run of that row
(1,821 seconds), so the row now names ``amo_errors``. No new test was
needed. Row 38 has since left the table as described above.

The 27 rows of the first draw were not run again on this RTL. ``make
mutants`` over the whole table has not been run since the atomic unit was
merged.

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
   * - 31
     - fence
     - ``amo.v:503``
     - ``cond_invert``
     - control
     - ``amo_mixed``
     - killed
     - ``a_at_unique`` assertion in ``spw_l2_mux``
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
     - fp32 add result differs from the model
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
     - ``wt.v:338``
     - ``const_val``
     - control
     - ``infer:random_fences``
     - killed
     - ``a_list_used`` assertion
   * - 38
     - write_back
     - ``wt.v:443``
     - ``cond_invert``
     - control
     - ``infer:random_fences``
     - killed
     - ``a_todo_listed`` assertion
   * - 39
     - write_back
     - ``wt.v:274``
     - ``and_or``
     - data
     - ``infer:random_fences``
     - killed
     - load returned a value never written
   * - 40
     - write_back
     - ``wt.v:438``
     - ``and_or``
     - data
     - ``infer:random_fences``
     - killed
     - ``a_wr_mask`` assertion
   * - 41
     - regs_l2_port
     - ``axi_port.v:288``
     - ``and_or``
     - control
     - ``unit:axi_port``
     - killed
     - ``a_crsp_hold`` assertion
   * - 42
     - regs_l2_port
     - ``axi_port.v:269``
     - ``const_val``
     - data
     - ``unit:axi_port``
     - killed
     - READ_DATA beat differs

Survivors
---------

Rows 9 and 25 survived the first run and each got a new top-level test,
which replaced the one first named in the test column. Row 6 has no test
that can catch it and carries a waiver. The three rows were then run again
with ``dv/mutants/run.sh 6 9 25`` on the RTL of that time, and both new
tests passed on the unmodified design first.

Row 9 removes the reset of ``wr_out`` in ``spw_l2_mux``, the count of
WRITEs that the adapter owes an acknowledgment. After a tile reset with
WRITEs outstanding, the stale count survives, and the next ``l2_rst_n``
answers WRITEs that were never sent with error acknowledgments. The first
run named ``random_l2_err``, which pulses neither reset alone.
``rst_tile_then_l2`` dirties 24 lines and starts a device release with the
write acknowledgment delayed by 100 cycles. ``rst_n`` alone is pulsed once
8 WRITEs are unacknowledged, and after the stale acknowledgments are
absorbed ``l2_rst_n`` alone is pulsed with nothing outstanding. One line is
then stored and released. The release must complete without
``rsp_fence_err`` and ERR_STATUS must read zero. The mutant fails the
release.

Row 25 inverts the bit-PLRU choice in ``spw_plru``, so that a marked way is
chosen as the victim. Data stay correct, so only the READ count shows it.
``random_mixed_1`` was named first. ``plru_victim`` carves 4 ways and loads
lines A, B, C and D of set 77 in that order, one at a time. They take the
four invalid ways, and the mark of D would leave every way marked, so only
D stays marked. D is loaded again (a hit), then E, which must replace A,
the lowest unmarked way, and then D, which must still hit. Each of the five
lines must have been read exactly once, and a further load of A must send
its second READ. The mutant evicts D for E and fails on the second READ
of D.

Row 6 removes the reset of ``wbb_sent`` in ``spw_wb``. ``wbb_valid`` is
reset, and an entry becomes valid only at a capture, which writes its
``wbb_sent`` to ``2'b00`` in the same cycle. Every read of ``wbb_sent`` is
qualified by the entry's valid bit (``wr_ready_vec``, ``wb_pend_valid``,
``wbb_free``), except through ``wr_half`` into ``wr_block``, ``wr_mask``
and ``wr_data``, which are payload and are only used while ``wr_valid`` is
asserted. No test can kill it.

The mutant was compared with the original ``spw_wb`` by eqy. A wrapper
holds the reset low in the first cycle and zeroes each payload output while
its valid is low (``wr_*`` with ``wr_valid``, ``wb_op_*`` with
``wb_op_valid``, each ``wb_pend_block`` entry with its ``wb_pend_valid``
bit, ``err_write_addr`` with ``err_write`` after the first accepted
WRITE). Only the ports are matched, and all 20 outputs form one partition
that is checked by the ``sby`` strategy in BMC mode with every input free.
Every flop other than ``wbb_sent`` starts at zero in both copies, while
``wbb_sent`` of the mutant starts at any value.

The wrapper and the eqy configuration are ``dv/mutants/eqy/wb_eq.v`` and
``dv/mutants/eqy/wb_sent_abc.eqy``. They expect ``gold.v`` (``rtl/spw_wb.v``)
and ``gate.v`` (the same file with row 6 applied) and ``include`` (a copy of
``rtl/include``) beside them, which are not committed.

The BMC with the ``abc bmc3`` engine found no difference in any output over
the first 7 cycles (frames 0 to 6, the first of them in reset), which took
1,295 seconds. The run was stopped at 25 minutes during frame 7.
The ``smtbmc`` engine with yices reached only 5 cycles in 20 minutes. No
inductive proof was run, because the miter holds no invariant that relates
the two copies, so the result is bounded. The row is waived because any difference lies in
the sent bits of an entry not captured since reset, which the outputs read
only through that entry's valid bit.
