Formal proofs
=============

The write-back engine, the MSHR file with its park pool, the fence unit and
the tag pipeline each have a formal harness under ``dv/formal``. A harness
instantiates one unit, drives every input of the unit from free variables,
and constrains them with assumptions that follow the unit's interface:
credits are taken only while offered and spent only while held, every
T-stage message answers an op granted one cycle earlier, and L2 answers only
requests it was sent.
Reset is asserted in the first cycle of every trace and never again. The
properties are immediate assertions, so Yosys reads them through
``read_slang``. Internal state is reached by hierarchical names.

Each property group has its own ``.sby`` file, and the harness selects the
group with a ``CHECK_`` define. A cover run (``COVER_`` define) shows that
the triggers of a bounded or harness-restricted proof are reached within its
depth. ``make formal`` runs every ``.sby`` file through
``dv/formal/run.sh``, ``JOBS`` at a time. The run fails when a tool is
missing, when a proof fails or ends without a verdict, when a cover
statement is not reached, and when a proof runs past ``TIMEOUT`` seconds
(1,800 by default). A proof in BMC mode is reported with its depth.

Sizes
-----

``spw_mshr`` is proved with 4 MSHRs, 8 park entries and 2 store payload
slots through its parameters. ``mshr_line_free`` and ``mshr_free_reach``
use 2 MSHRs and 4 park entries (``TWO_MSHRS``), because BMC with 4 MSHRs
did not get past step 6 in 15 minutes, and the earliest free of an MSHR is
at step 8. ``spw_wb``, ``spw_fence`` and ``spw_tag_pipe`` are proved at the
shipped sizes. The dirty FIFO depth of ``spw_wb`` comes from the shared
include rather than a parameter, so the 64-entry FIFO is in every ``spw_wb``
proof.

The tag pipeline harness keeps the tag-state and dirty-mask RAMs as Yosys
memories, which ``smtbmc`` solves as arrays. Read with
``--no-implicit-memories`` they become about 246,000 flops, and ``prep``
did not finish in 10 minutes. The RAM contents are left free at the start
of a trace, so the proof holds from every tag, dirty and PLRU state,
reachable or not.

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
     - k-induction, depth 8 (``smtbmc``, yices), with the lemmas below
   * - ``mshr_line``
     - ``spw_mshr``
     - For a symbolic line, the number of valid MSHRs that hold it is one
       while the tag pipeline's frame for it is pending and zero otherwise.
       The frame is marked pending at allocation and leaves pending when a
       fill or replay passes T with nothing left parked. Allocation never
       takes a valid MSHR.
     - k-induction, depth 3 (``smtbmc``, bitwuzla), with the lemmas below
   * - ``mshr_line_free``
     - ``spw_mshr``
     - The ``mshr_line`` property with 2 MSHRs, checked through allocation,
       READ, fill, replay, free and a new allocation of the same line.
     - BMC, depth 20 (``abc bmc3``), with the lemmas below
   * - ``mshr_free_reach``
     - ``spw_mshr``
     - Cover of the ``mshr_line_free`` path: the symbolic line's MSHR frees
       at step 8, the line is allocated again at step 9 and freed again at
       step 15.
     - cover, depth 16 (``smtbmc``, yices)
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
   * - ``tag_try``
     - ``spw_tag_pipe``
     - In the cycle a load try is returned (``t_try_return``), the tag RAM
       write, every dirty-mask write and the PLRU touch are off, and no
       MSHR allocation, park, done message, FIFO push, capture, claim
       answer, bank write or cache-half bank read leaves T. The MSHR, park
       and buffer credits it reserved are given back. In the next cycle the
       tag word (PLRU bits included) and the six dirty masks of a symbolic
       set equal their values in the return cycle, no T-to-D forwarding is
       armed, and none of the returned lanes is answered. A try that is
       not returned allocates, parks, holds a credit or captures a victim
       only with the credit it reserved at D.
     - k-induction, depth 3 (``smtbmc``, yices)
   * - ``tag_try_infer``
     - ``spw_tag_pipe``
     - ``tag_try`` with ``TRAINING`` = 0, which has no dirty-mask RAMs.
     - k-induction, depth 3 (``smtbmc``, yices)
   * - ``tag_try_reach``
     - ``spw_tag_pipe``
     - Cover of a returned try for each reason (park on a pending line
       without a park credit, miss and allocation without an MSHR, dirty
       victim without a buffer entry, park on the set), of returned lanes,
       and of tries that park or allocate with their credits.
     - cover, depth 4 (``smtbmc``, yices)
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

The ``wb_write`` lemmas are assertions of their own, so the induction
proves them too. They state that the buffer reservations equal the credits
held, that used entries, reservations and the claim's entry never exceed
the 4 entries, that a claim in flight holds its reservation, that the
capture in B names a valid entry still without data, and that a write held
by L2 (``wr_stuck``) names a valid entry with data and a half still to
send. The capture order ``wbb_before`` is irreflexive, total on valid
entries and transitive. Every valid entry has sent only dirty halves, and
the followed entry holds the line, mask, dirty halves, sent halves and
symbolic byte that the harness recorded.

The MSHR lemmas (``MSHR_LEMMAS``) state that the MSHR reservation equals
the credits held, that the used count equals the valid MSHRs and that used
and reserved MSHRs never exceed the file. The op presented to D has a
defined kind, a fill or replay op names a valid MSHR, a replay op names one
with a parked group in state ``ST_FILL_GO`` or ``ST_REPLAY``, and a fill op
names a full staging slot of its MSHR in state ``ST_STAGED``. A parked
list belongs to a valid MSHR. The op at T names a valid MSHR whose line is
the one the harness recorded, in state ``ST_FILL_GO`` for a fill and
``ST_REPLAY`` for a replay, and ``ST_FILL_GO`` lasts only while its fill is
at T. A READ in the request register names a valid MSHR in
``ST_RD_ISSUE``, and an MSHR is in ``ST_RD_SENT`` exactly while the
harness counts its READ as unanswered. The read age order ``m_older`` is
irreflexive, total on valid MSHRs and transitive. In fill staging at most
one slot is half written, and only while a second beat is due, that slot
belongs to the beat's MSHR, a full slot belongs to a valid MSHR in
``ST_STAGED``, and two full slots belong to different MSHRs. Since the
first three lemmas are the MSHR half of ``mshr_credit``, that half is
proved unbounded by ``mshr_line``.

Depth counts cycles from the reset cycle. The BMC depths are those that
finish within a few minutes on this machine. A miss needs about eight
cycles from allocation until its fill passes T. ``mshr_line_free`` reaches
the free, and with the free condition of ``spw_mshr`` changed on a copy to
free only on a fill, it fails at step 11 and the ``mshr_line`` induction
fails.

A cover run with each check replaced by its trigger found a claim
capture of the symbolic frame at step 5 (``wb_once``), a WRITE of the
followed entry at step 3 (``wb_write``) and the followed group leaving its
list at step 7 (``mshr_park``), so those three are not vacuous.

Faults applied to copies of the RTL were caught as follows. ``tag_try``
fails when the tag write ignores ``t_try_return``, when a returned try
still acts as a load, and when a try without a park credit may park on a
pending line. ``wb_write`` fails when a write takes the mask of the wrong
half and when an entry with two dirty halves frees after its first write.

Results
-------

``make formal`` with ``JOBS=2`` passed all 13 runs in 305 seconds on a
machine shared with other builds.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - proof
     - result
     - time (s)
   * - ``fence_epoch``
     - proved
     - 2
   * - ``fence_release``
     - proved
     - 1
   * - ``wb_count``
     - proved
     - 4
   * - ``wb_once``
     - no failure to depth 8
     - 202
   * - ``wb_write``
     - proved
     - 107
   * - ``mshr_line``
     - proved
     - 13
   * - ``mshr_line_free``
     - no failure to depth 20
     - 15
   * - ``mshr_free_reach``
     - 3 of 3 covers reached
     - 77
   * - ``mshr_park``
     - no failure to depth 12
     - 32
   * - ``mshr_credit``
     - no failure to depth 12
     - 27
   * - ``tag_try``
     - proved
     - 20
   * - ``tag_try_infer``
     - proved
     - 7
   * - ``tag_try_reach``
     - 7 of 7 covers reached
     - 25

Harness restrictions
--------------------

The MSHR harness never parks a group on a set, so set-park replays and
their credit exceptions are not covered. In the write-back harness, a claim
of any frame other than the symbolic one is refused only as "no longer
held", never retried, because a retry moves an entry that the harness does
not track. The fence harness keeps every request out of D while a release
is in progress, as the front end does.

The tag pipeline harness drives every input of ``spw_tag_pipe`` freely,
including credits, MSHR and write-back messages, with two rules of the
front end only: a load group carries no scratchpad bank write, and a lane
is in at most one of the cache, scratchpad and error masks. The reach
covers use the training build.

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
   * - ``a_one_mshr_per_line``
     - an allocation never names a line that a valid MSHR holds
       (``mshr_line`` and ``mshr_line_free``)
   * - ``a_return_no_state``
     - a returned try writes no tag, dirty mask or PLRU bit and sends no
       allocation, park, done, FIFO, capture, claim or bank message
   * - ``a_return_gives``
     - a returned try gives back its MSHR, park and buffer credits
   * - ``a_return_unanswered``
     - none of the returned lanes is in the next response beat
   * - ``a_mshr_credit``, ``a_park_credit``
     - in the tag pipeline checker, each MSHR and park reservation is used,
       kept by a park or returned exactly once, so a try that goes ahead
       allocates and parks only with its own credits

The tag pipeline checker states the ``tag_try`` property on the write
enables, and the unchanged RAM words follow from them in simulation.

Not covered
-----------

The proofs marked BMC are bounded. ``abc pdr`` gave no verdict on
``mshr_park`` and ``mshr_credit`` in 30 minutes and on ``wb_once`` in 5
minutes. With 2 MSHRs it gave no verdict on ``mshr_credit`` and
``mshr_park`` in 7 minutes. With the MSHR lemmas, k-induction of
``mshr_credit`` fails on the payload slot count. Lemmas on the park lists
(head and tail valid, the successor of a valid entry valid and on the same
list, distinct payload slots) were not inductive either, because they allow
valid entries that cannot be reached from the head of their list.
``mshr_park`` would need the same list lemmas. k-induction of ``wb_once`` with
lemmas on the FIFO shape, the credit count and the claim in flight did not
finish in 10 minutes, because the 64-entry FIFO cannot be reduced.
