Formal proofs
=============

The write-back engine, the MSHR file with its park pool and the fence unit
each have a formal harness under ``dv/formal``. A harness instantiates one
unit, drives every input of the unit from free variables, and constrains
them with assumptions that follow the unit's interface: credits are taken
only while offered and spent only while held, every T-stage message answers
an op granted one cycle earlier, and L2 answers only requests it was sent.
Reset is asserted in the first cycle of every trace and never again. The
properties are immediate assertions, so Yosys reads them through
``read_slang``. Internal state is reached by hierarchical names.

Each property group has its own ``.sby`` file, and the harness selects the
group with a ``CHECK_`` define. ``make formal`` runs every ``.sby`` file
through ``dv/formal/run.sh``, ``JOBS`` at a time. The run fails when a
tool is missing, when a proof fails or ends without a verdict, and when a
proof runs past ``TIMEOUT`` seconds (1,800 by default). A proof in BMC mode
is reported with its depth.

Sizes
-----

``spw_mshr`` is proved with 4 MSHRs, 8 park entries and 2 store payload
slots through its parameters. ``spw_wb`` and ``spw_fence`` are proved at the
shipped sizes. The dirty FIFO depth of ``spw_wb`` comes from the shared
include rather than a parameter, so the 64-entry FIFO is in every ``spw_wb``
proof.

Properties
----------

The symbolic values below are constants chosen freely at the start of a
trace, so a proof over them holds for every value.

.. list-table::
   :header-rows: 1
   :widths: 16 12 48 24

   * - proof
     - unit
     - property
     - method
   * - ``wb_once``
     - ``spw_wb``
     - For a symbolic frame (set, way) whose dirty state the harness keeps
       as the tag pipeline would, the FIFO holds one entry for the frame
       while it is dirty and none while it is clean, and that entry carries
       the frame's tag.
     - BMC, depth 8 (``abc bmc3``)
   * - ``wb_count``
     - ``spw_wb``
     - ``wr_out`` equals the number of WRITEs accepted and not yet
       acknowledged, so it never underflows or wraps.
     - k-induction, depth 2 (``smtbmc``, yices)
   * - ``wb_write``
     - ``spw_wb``
     - One capture is followed until its buffer entry frees. Every WRITE
       from that entry names its line and a dirty half not sent before, its
       mask equals the captured half mask, and a symbolic byte under the
       mask equals the captured byte. The entry frees only after each dirty
       half has been written.
     - BMC, depth 7 (``abc bmc3``)
   * - ``mshr_line``
     - ``spw_mshr``
     - For a symbolic line, the number of valid MSHRs that hold it is one
       while the tag pipeline's frame for it is pending and zero otherwise.
       The frame is marked pending at allocation and leaves pending when a
       fill or replay passes T with nothing left parked. Allocation never
       takes a valid MSHR.
     - BMC, depth 6 (``abc bmc3``)
   * - ``mshr_park``
     - ``spw_mshr``
     - One parked group is followed from its park. Its MSHR stays valid and
       its pool entry stays allocated until the group leaves its list, no
       later park takes that entry, and it leaves only from its own MSHR.
     - BMC, depth 12 (``abc bmc3``)
   * - ``mshr_credit``
     - ``spw_mshr``
     - MSHR, park and payload reservations equal credits taken minus those
       consumed and returned, and the used counts equal the valid MSHRs,
       pool entries and payload slots.
     - BMC, depth 12 (``abc bmc3``)
   * - ``fence_epoch``
     - ``spw_fence``
     - E never advances onto F + 8, the start epoch of a running sweep lies
       between F and E, and the count of unacknowledged L2 fences matches
       the FENCEs sent.
     - PDR (``abc pdr``)
   * - ``fence_release``
     - ``spw_fence``
     - A release of cluster or device scope offers its response op by the
       third consecutive cycle in which its writes are acknowledged
       (``wb_empty``), the pipeline is idle, no parked store or unsent load
       group remains and E may advance if the release carries an acquire. At
       system scope the bound is the seventh such cycle, with L2 taking the
       FENCE at once and acknowledging it in the next cycle.
     - PDR (``abc pdr``)

Depth counts cycles from the reset cycle. The BMC depths are those that
finish within a few minutes on this machine. A miss needs about eight
cycles from allocation until its fill passes T, so ``mshr_line`` at depth 6
checks allocation against the pending frame but never reaches the free
side. A cover run with each check replaced by its trigger found a claim
capture of the symbolic frame at step 5 (``wb_once``), a WRITE of the
followed entry at step 3 (``wb_write``) and the followed group leaving its
list at step 7 (``mshr_park``), so those three are not vacuous.

Results
-------

``make formal`` with ``JOBS=3`` passed all eight proofs in 421 seconds on
a machine shared with other builds (load average near 20 on 8 cores). An
earlier run on a more heavily loaded machine took 1,684 seconds at
``JOBS=2``, 1,173 of them in ``wb_once``.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - proof
     - result
     - time (s)
   * - ``fence_epoch``
     - proved
     - 5
   * - ``fence_release``
     - proved
     - 117
   * - ``wb_count``
     - proved
     - 11
   * - ``wb_once``
     - no failure to depth 8
     - 353
   * - ``wb_write``
     - no failure to depth 7
     - 34
   * - ``mshr_line``
     - no failure to depth 6
     - 34
   * - ``mshr_park``
     - no failure to depth 12
     - 62
   * - ``mshr_credit``
     - no failure to depth 12
     - 56

Harness restrictions
--------------------

The MSHR harness never parks a group on a set, so set-park replays and
their credit exceptions are not covered. In the write-back harness, a claim
of any frame other than the symbolic one is refused only as "no longer
held", never retried, because a retry moves an entry that the harness does
not track. The fence harness keeps every request out of D while a release
is in progress, as the front end does.

Assertions in simulation
------------------------

Every proved property is also written as concurrent SVA at the end of the
unit's bound checker, where it runs in every Verilator test.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - assertion
     - form in simulation
   * - ``a_formal_enq_new``
     - a frame is enqueued only while it has no FIFO entry, unless the same
       op captures it
   * - ``a_formal_wr_out``
     - ``wr_out`` equals accepted WRITEs minus acknowledgments
   * - ``a_formal_write_bytes``
     - every accepted WRITE matches the oldest live capture of its line in
       half, mask and bytes
   * - ``a_formal_mshr_credit``
     - the MSHR reservation equals takes minus returns and allocations
   * - ``a_formal_pop_once``
     - a group leaves only a list that holds one
   * - ``a_formal_free_empty``
     - an MSHR frees only with no group parked on it
   * - ``a_formal_epoch_floor``
     - E differs from F after every advance
   * - ``a_formal_release_bound``
     - the cluster and device bound of ``fence_release`` (training build)

Not covered
-----------

The credit-less load try reached this branch only after the proofs above
were written, so the property that a returned try (``t_try_return`` of
``spw_tag_pipe``) changes no state has neither a harness nor an assertion
yet. The tag pipeline reads the full tag and dirty-mask RAMs, whose sizes
are not parameters, so that harness needs either a reduced set count or a
black-boxed RAM wrapper. The proofs marked BMC
are bounded. ``abc pdr`` gave no verdict on ``mshr_park`` and
``mshr_credit`` in 30 minutes, on ``mshr_line`` in 15 minutes and on
``wb_once`` in 5 minutes, and ``wb_write`` has not been tried with an
unbounded engine. k-induction of ``wb_once`` with lemmas on the FIFO shape,
the credit count and the claim in flight did not finish in 8 minutes.
