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
the triggers of a harness-restricted proof are reached within its depth. ``make formal`` runs every ``.sby`` file through
``dv/formal/run.sh``, ``JOBS`` at a time. The run fails when a tool is
missing, when a proof fails or ends without a verdict, when a cover
statement is not reached, and when a proof runs past ``TIMEOUT`` seconds
(1,800 by default). The 14 proofs are unbounded, and the 3 cover runs have
a depth of 16 (``mshr_free_reach``, ``mshr_new_reach``) or 4
(``tag_try_reach``).

Sizes
-----

``spw_mshr`` is proved with 4 MSHRs, 8 park entries and 2 store payload
slots through its parameters. ``mshr_line_free``, ``mshr_free_reach``
and ``mshr_new_reach`` use 2 MSHRs and 4 park entries (``TWO_MSHRS``). At
that size the cover run reaches the free and the second allocation of the
symbolic line within 16 cycles, which BMC with 4 MSHRs did not reach in 15
minutes.
``spw_wb``, ``spw_fence`` and ``spw_tag_pipe`` are proved at the shipped
sizes. The dirty FIFO depth of ``spw_wb`` comes from the shared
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
     - k-induction, depth 1 (``smtbmc``, bitwuzla), with the lemmas below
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
     - The ``mshr_line`` property with 2 MSHRs, the size at which
       ``mshr_free_reach`` covers allocation, READ, fill, replay, free and
       a new allocation of the same line.
     - k-induction, depth 3 (``smtbmc``, bitwuzla), with the lemmas below
   * - ``mshr_free_reach``
     - ``spw_mshr``
     - Cover of the ``mshr_line_free`` path: the symbolic line's MSHR frees
       at step 8, the line is allocated again at step 9 and freed again at
       step 15.
     - cover, depth 16 (``smtbmc``, yices)
   * - ``mshr_park``
     - ``spw_mshr``
     - One group parked on an MSHR is followed from its park. Its MSHR
       stays valid and its pool entry stays allocated and names that MSHR
       until the group leaves its list, no later park takes that entry, and
       it leaves only from its own MSHR.
     - k-induction, depth 1 (``smtbmc``, bitwuzla), with the lemmas below
   * - ``mshr_credit``
     - ``spw_mshr``
     - MSHR, park and payload reservations equal credits taken minus those
       consumed and returned, and the used counts equal the valid MSHRs,
       pool entries and payload slots. Credits taken for a set-park replay
       and their return at T are left out, as the interface specifies.
     - k-induction, depth 1 (``smtbmc``, bitwuzla), with the lemmas below
   * - ``mshr_set_park``
     - ``spw_mshr``
     - One set-parked group is followed from its park until its replay
       passes T without parking on the set again. Until then its pool
       entry stays valid and on the set, no other park and no MSHR list
       takes the entry, and a store keeps its payload slot, which no other
       store park takes. With the credit lemmas, the group holds its park
       and payload credits until its replay passes T.
     - k-induction, depth 1 (``smtbmc``, bitwuzla), with the lemmas below
   * - ``mshr_claim``
     - ``spw_mshr``
     - For every way of ``t_set``, while ``mshr_way_sent`` or
       ``mshr_way_filled`` is high the way has an MSHR, that MSHR has had
       its READ accepted since it was allocated or last re-requested, and
       no load group parked on it is unsent. While ``mshr_way_sent`` is high
       its fill has not passed T and ``mshr_way_filled`` is low. Claims of
       a pending frame are therefore refused before the READ is accepted
       and while a parked load group is unsent. The written-back flag of
       every MSHR equals a harness flag that a claim keeping the mask sets
       and that allocation or the fill passing T clears. It is set only
       between the acceptance of the READ and the fill passing T, and the
       fill at T reads it.
     - k-induction, depth 1 (``smtbmc``, bitwuzla), with the lemmas below
   * - ``mshr_order``
     - ``spw_mshr``
     - Ordering rule 3 for READs (microarchitecture specification,
       Ordering rules). While a READ is presented, and so when L2 accepts
       it, no load group or far atomic older than it is unanswered. That
       covers MSHRs that have not received their line, load groups parked
       on an MSHR or on a set, and the bits of ``amo_unans_ep`` and
       ``amo_old_unans``. Old marks due at the next edge count as set.
     - k-induction, depth 1 (``smtbmc``, bitwuzla), with the lemmas below
   * - ``mshr_new_reach``
     - ``spw_mshr``
     - Cover of the triggers of the three proofs above: a claim that keeps
       the mask, a fill that finds the written-back flag set, a READ
       accepted while a far atomic is unanswered, a READ of an old MSHR
       accepted, an MSHR whose READ is held only by far atomics, a
       set-park replay granted, one that parks on an MSHR list and one that
       leaves the pool at T.
     - cover, depth 16 (``smtbmc``, yices)
   * - ``tag_try``
     - ``spw_tag_pipe``
     - In the cycle a load try is returned (``t_try_return``), the tag RAM
       write, every dirty-mask write and the PLRU touch are off, and no
       MSHR allocation, park, done message, FIFO push, capture, claim
       answer, bank write or cache-half bank read leaves T. The MSHR, park
       and buffer credits it reserved are given back. In the next cycle no
       write is registered in ``spw_tag_store``, no forwarding from T is
       armed, and none of the returned lanes is answered. One cycle later,
       after the edge that would have written the RAMs, the tag word (PLRU
       bits included) and the six dirty masks of a symbolic set equal their
       values of the cycle before. A try that is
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
       (``wb_empty``), the pipeline holds no op but fills, load replays,
       sweeps and walks (``pipe_rel_idle``), no parked store or unsent load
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
proved unbounded by ``mshr_line`` as well.

``mshr_park`` and ``mshr_credit`` add the pool lemmas (``POOL_LEMMAS``) to
the MSHR lemmas. The harness gives every parked group a rank, which is
its place in its MSHR list. A park takes the length of the list as its
rank, after the group that leaves in the same cycle, and a group that
leaves lowers the rank of each group left on its list by one. The list
length is the number of valid entries that name the MSHR. A valid entry
has a rank below that length, two entries of one list never share a rank,
the entry of rank 0 is the head and the entry of the last rank is the
tail, and every entry but the tail links to a valid entry of the same
list with the next rank. A list is non-empty exactly while it holds an
entry, and the head fields kept per MSHR (store, epoch, old, late) equal
those of the head entry. The ranks rule out entries that cannot be
reached from the head of their list, which defeated earlier list lemmas
without them.

The other pool lemmas state that the park and payload reservations equal
the credits held, that used and reserved entries and slots never exceed
the pool, that a valid store entry owns a valid payload slot and no two
store entries own the same slot, and that the valid slots are as many as
the valid store entries. The set list has ranks of its own, kept the same
way, except that a set-park replay that parks on the set again takes rank
0 and moves every other set-parked group down by one. The set-park replay
in flight is in neither kind of list. Its entry is valid and on the set,
it is the op the harness recorded at the grant (kind, epoch and old
mark), and the pool's record of credits taken at that grant matches the
harness. A set-park op presented to D names the head of a non-empty set
list with no replay in flight. An MSHR whose primary group is parked
holds a non-empty list and has not passed its fill to T, a fill op takes a group off the list exactly when its MSHR has
its primary parked, and the head of a list with a replay op presented is
served by the MSHR's data, so the MSHR cannot switch to a new READ under
that op.

``mshr_claim`` adds that every valid MSHR holds a carved-out way, that no
two valid MSHRs hold one frame, that the harness flags for an accepted READ
and a fill past T equal the MSHR states from ``ST_RD_SENT`` on and
``ST_REPLAY``, and that an MSHR with an unsent load group on its list has
its registered pool flag (``lst_unsent``) set. ``mshr_order`` adds that
every unanswered load group already marked old holds an epoch that the
fence vector of the previous cycle (``old_held``) names, so E never comes
round to it.

The ``wb_once`` lemmas follow the FIFO entry of the symbolic frame. The
harness keeps the entry's place, set where the frame is appended
(``fifo_count``, less one when an entry is removed in the same cycle) and
lowered by one when the entries behind a removed one move up. An entry
of the frame's set and way is valid exactly at that place and only while
the frame is dirty, and it carries the frame's tag. The valid entries
form a prefix of the FIFO as long as ``fifo_count``, the FIFO reservation
equals the credits held, entries and reservations never exceed 64, and
the claim registers hold the op the harness recorded at the grant.

A cover run with each check replaced by its trigger found a claim
capture of the symbolic frame at step 5 (``wb_once``), a WRITE of the
followed entry at step 3 (``wb_write``) and the followed group leaving its
list at step 7 (``mshr_park``), so those three are not vacuous.
``mshr_new_reach`` does the same for the three newer MSHR proofs.

Faults applied to copies of the RTL were caught as follows. ``tag_try``
fails when the tag write ignores ``t_try_return``, when a returned try
still acts as a load, and when a try without a park credit may park on a
pending line. ``wb_write`` fails when a write takes the mask of the wrong
half and when an entry with two dirty halves frees after its first write.

The MSHR and FIFO proofs fail on these faults. With the free condition of
``spw_mshr`` changed to free only on a fill, ``mshr_line_free`` fails at
step 11. With every park counted as a payload use in ``spw_park_pool``,
``mshr_credit`` fails at step 3 on the payload reservation. With the tail
taken instead of the head when a group leaves a list, ``mshr_park`` fails
at step 10 when the followed entry leaves from another MSHR. With the tag
compare of a claim removed from the FIFO match of ``spw_wb``, ``wb_once``
fails at step 6 on the count of the frame's entries. Each step is the
first at which BMC (``abc bmc3``) finds the property violated on the
faulty copy, and each of the four inductions fails there as well.

The newer MSHR proofs were checked the same way with BMC (``smtbmc``,
yices) at 2 MSHRs and 4 park entries, with their lemmas as assertions.
With ``lst_unsent`` left out of ``mshr_way_sent``, ``mshr_claim`` fails at
step 5 on an unsent group parked on a claimable MSHR. With the fill
clearing only a flag that is already clear, ``mshr_claim`` fails at step 9
on the flag. With ``amo_unans_ep`` left out of the READ hold,
``mshr_order`` fails at step 5 on an older far atomic. With the payload
slot of a set-parked store freed at the grant of its replay instead of at
T, ``mshr_set_park`` fails at step 11 on the payload lemma.

Results
-------

In the last ``.ci/run``, on commit 707fb85, ``make formal`` passed all 17
runs, and the job ended 851 s after the checks started, beside two unit
layouts (test plan, Run time). That commit registers the RAM writes of
``spw_tag_store`` and moves the RAM check of ``tag_try`` one cycle later.
In the run on dcf24bd, with the RTL and harnesses of commit ffa42de, the
job ended after 274 s on an otherwise idle machine.

On commit 56a8980 the target failed. The machine was shared with five
unit layouts and two top syntheses, and ``mshr_claim``, ``mshr_credit``,
``mshr_order``, ``mshr_park`` and ``mshr_set_park`` reached the 1,800 s
time-out. ``make formal JOBS=3`` in the same clone then passed all 17
runs in 851 s beside three layouts, the slowest ``mshr_claim`` in 406 s.

The per-run times below are those of commit 4c06f46, whose RTL under proof
has changed since. There ``make formal`` with ``JOBS=2`` passed all 17
runs in 454 seconds at a load average of 11 to 15 on 8 cores, most of it
taken by other builds. The table gives the wall time of each run and the
processor time of its tools, which is close to what the run takes on an
idle core. The runs took 771 s of processor time in all. The three newer
MSHR proofs and their cover run took 377 s of it, and every MSHR run that
holds the pool lemmas took about two minutes.

.. list-table::
   :header-rows: 1
   :widths: 28 30 21 21

   * - proof
     - result
     - wall time (s)
     - processor time (s)
   * - ``fence_epoch``
     - proved
     - 1
     - 0
   * - ``fence_release``
     - proved
     - 1
     - 0
   * - ``wb_count``
     - proved
     - 2
     - 1
   * - ``wb_once``
     - proved
     - 31
     - 30
   * - ``wb_write``
     - proved
     - 22
     - 26
   * - ``mshr_line``
     - proved
     - 6
     - 5
   * - ``mshr_line_free``
     - proved
     - 3
     - 2
   * - ``mshr_free_reach``
     - 3 of 3 covers reached
     - 66
     - 51
   * - ``mshr_park``
     - proved
     - 151
     - 125
   * - ``mshr_credit``
     - proved
     - 160
     - 139
   * - ``mshr_set_park``
     - proved
     - 116
     - 104
   * - ``mshr_claim``
     - proved
     - 175
     - 146
   * - ``mshr_order``
     - proved
     - 147
     - 123
   * - ``mshr_new_reach``
     - 8 of 8 covers reached
     - 6
     - 4
   * - ``tag_try``
     - proved
     - 7
     - 6
   * - ``tag_try_infer``
     - proved
     - 3
     - 2
   * - ``tag_try_reach``
     - 7 of 7 covers reached
     - 10
     - 7

Harness restrictions
--------------------

The MSHR harness drives every input of ``spw_mshr``, including the claim,
set-park and far-atomic inputs, under the assumptions below. Each follows
from what the neighbouring unit guarantees at its port.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - input
     - assumption
     - reason
   * - ``t_claim_keep``, ``t_claim_mshr``
     - only for a way of ``t_set`` that has an MSHR, reads sent and not
       filled, in a set without set-parked groups, and only for that
       way's MSHR
     - the tag pipeline keeps the mask of a pending frame only then
   * - ``t_claim_keep``, ``t_alloc_valid``, ``t_park_valid``,
       ``t_done_valid``
     - a claim comes with no allocation, park or done message, and with
       no set-park replay in T
     - T holds one op
   * - ``t_alloc_way``
     - a carved-out way whose frame no valid MSHR holds
     - a pending frame is never chosen as a victim
   * - ``t_alloc_epoch``, ``t_alloc_old``, ``t_park_epoch``,
       ``t_park_old``
     - the E of the previous cycle and no old mark, or for a set-park
       replay the epoch and old mark of its op at the grant
     - a front-end op takes E at D one cycle before T, and a replay
       carries its group's fields
   * - ``t_park_store``, ``t_alloc_valid`` during a set-park replay
     - the kind of the replayed group, and an allocation only for a load
       that parks as primary
     - stores never allocate an MSHR
   * - ``t_park_on_set``
     - never primary and never with an allocation
     - a group parked on a set holds no MSHR
   * - credits of a set-park replay
     - taken at its grant without being counted, and their return at T
       ignored
     - the exception stated for ``spw_mshr``
   * - ``amo_unans_ep``
     - a bit rises only for the E of the previous cycle, and the bit of E
       is low while ``epoch_adv`` is high
     - ``spw_amo`` loads a slot with E and reports it old from the cycle in
       which E comes round to it
   * - ``amo_old_unans``
     - a bit rises only for E while ``epoch_adv`` is high, and only where
       ``amo_unans_ep`` held that epoch in the cycle before
     - a slot becomes old only as E comes round to it
   * - E (``advance``)
     - E advances only when the previous cycle's ``mshr_old_unans``,
       ``mshr_old_store`` and ``amo_old_unans`` do not name E + 1
     - the acquire test of ``spw_fence`` (``fence_acq_ok``)

Claims are checked against ``mshr_way_sent`` and ``mshr_way_filled`` for
any ``t_set``, so the claim proof does not depend on the claims the
harness makes. A load group counts as unsent while its pool entry has not
recorded its READ (``ent_sent``), which is the record that the unsent
vectors of rule 3 and rule 4 are built from. In the write-back harness, a claim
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
   * - ``a_formal_claim_refused``, ``a_formal_claim_sent``
     - per way of ``t_set``, the ``mshr_claim`` property on
       ``mshr_way_sent`` and ``mshr_way_filled``, with the READ, fill and
       re-request tracked by the checker
   * - ``a_formal_flag_kept``, ``a_formal_flag_outstanding``
     - the written-back flags equal the checker's record of kept claims
       and are set only between READ acceptance and the fill at T
   * - ``a_formal_rd_rule3``
     - no load group or far atomic older than the presented READ is
       unanswered (``mshr_order``)
   * - ``a_formal_set_park_fly``, ``a_formal_set_park_entry``,
       ``a_formal_set_park_keep``, ``a_formal_set_park_slot``
     - a set-parked entry leaves only at T of its own replay, keeps its
       payload slot until then, and is taken again only by that replay
       (``mshr_set_park``)
   * - ``a_formal_unans_rise``, ``a_formal_unans_adv``,
       ``a_formal_old_rise``
     - in the ``spw_amo`` checker, the assumptions of the MSHR harness on
       ``amo_unans_ep`` and ``amo_old_unans``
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

Mutant equivalence
------------------

``dv/mutants/eqy/wb_sent.sh`` proves mutant row 6 (the reset of
``wbb_sent`` removed) equivalent to ``spw_wb`` with the same tools, by
k-induction over a miter of the unit and its mutated copy. It runs in
``make mutants`` after the rows, and the document on mutation testing describes it under
Survivors.

Write select equivalence
------------------------

``dv/formal/equiv/wb_select.sh`` proves that ``spw_wb`` with its one-hot
write select behaves exactly as its earlier form with the indexed select
(revision ``5104d37``, or the revision given as the argument). The script
reads that form from git and renames its modules, and a miter drives both
forms from the same free inputs and asserts that every output agrees in
every cycle, including the WRITE fields while ``wr_valid`` is low. Reset is
asserted in the first cycle and is free afterwards. The proof is
k-induction of depth 1 (``smtbmc``, bitwuzla), with the equality of every
flop of the two forms as its lemma.

================================ ======== ========
size                             result   time
================================ ======== ========
64 FIFO entries, 4 buffer lines  pass     133 s
32 FIFO entries, 2 buffer lines  pass     67 s
================================ ======== ========

When the half select of the revised form is inverted in a copy, BMC finds a
difference in ``wr_block`` in the second cycle of a trace. The script is not
part of ``make formal``, because it compares the unit with one fixed earlier
form and would fail on every later intended change of its behaviour.

Not covered
-----------

Every proof holds only at the sizes given above. The MSHR file is proved
with 4 MSHRs and 8 park entries, not the shipped 32 and 64. The far-atomic
hold is proved at the ``spw_mshr`` port only, under the assumptions above
on ``amo_unans_ep`` and ``amo_old_unans``, and ``spw_amo`` has no harness
of its own. The write-back harness never retries a claim of a frame other
than the symbolic one.

The lemmas are assertions of the harnesses and are proved with the
properties, but they are not in the bound checkers. The rank of a parked
group and the place of the frame's FIFO entry are harness state with no
counterpart in the design.
