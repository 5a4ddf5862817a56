Placement
=========

The route tables are placed by CAO_OPT and the ACL tables by PLO_OPT
generalized to priority classes (Shah and Gupta, Fast incremental updates on
Ternary-CAMs for routing lookups and packet classification, sections III-A and
III-B). This note gives both algorithms as the engines will run them, as
sequences of slot operations. The Python model in ``dv/placement`` runs the
same steps on small tables and checks every intermediate array state.

Table and pool
--------------

A table is a run of ``M`` slots in table order. Slot 0 is searched first, so a
lower slot has the higher priority. The free slots form one contiguous pool,
kept as two registers:

================  ==================================================
register          meaning
================  ==================================================
``pool_first``    first free slot (``m1``)
``pool_end``      one past the last free slot (``m2`` is ``pool_end - 1``)
================  ==================================================

Entries in slots below ``pool_first`` are above the pool, and entries in
slots from ``pool_end`` on are below it. An empty table is all pool
(``pool_first`` 0, ``pool_end`` M). Every slot outside the pool is valid after
every command, so inserts succeed until every slot is occupied.

The engines issue four slot operations:

==========================  ===================================================
operation                   effect
==========================  ===================================================
``MOVE(src, dst)``          copies ``src`` to ``dst``. ``src`` stays valid until
                            a later operation overwrites or invalidates it.
``WRITE(dst, entry)``       writes a new key and its associated data
``AD_WRITE(dst, data)``     rewrites the associated data of a valid slot
``INVALIDATE(dst)``         clears the slot's valid bit
==========================  ===================================================

Exactly one operation of each command changes an answer. It is the commit.

=====================================  =====================================
command                                commit operation
=====================================  =====================================
route insert of a new key              the ``WRITE`` after all moves
route insert of a present key          the one ``AD_WRITE``
route delete                           the first operation, ``INVALIDATE``
ACL insert of a new rule id            the ``WRITE`` after all moves
ACL insert to a live id, same class    the one ``WRITE`` over the old rule
ACL delete                             the first operation, ``INVALIDATE``
=====================================  =====================================

Route trie
----------

``sol_trie`` is a binary trie over the route key. A node is a prefix node when
a stored route has its value and length, and any other node is a branch node.
Two prefixes lie on one chain when one covers the other. A prefix-child of
``p`` is a stored prefix below ``p`` with no stored prefix between them.

Each node holds:

=================  ============================================================
field              content
=================  ============================================================
``is_prefix``      the node is a stored route
``slot``           physical slot of the route (prefix nodes)
``wt``             prefixes on the heaviest chain from this node down, counting
                   the node itself when it is a prefix
``wt_ptr``         the prefix-child on that chain
``hcld_ptr``       the prefix-child in the highest slot (the largest slot
                   number, nearest the end of table order)
``hcld_slot``      slot of ``hcld_ptr``
``left``,          summary of each child subtree: ``wt``, ``wt_ptr``,
``right``          ``hcld_ptr``, ``hcld_slot``
=================  ============================================================

A child's summary is what the child exports. A prefix node exports
``(wt, itself, slot, itself)``, and a branch node exports its own ``wt``,
``wt_ptr``, ``hcld_ptr`` and ``hcld_slot``. A node then recomputes from its own
record alone:

- ``wt`` is ``is_prefix`` plus the larger child ``wt`` (0 for a missing child).
- ``wt_ptr`` is the ``wt_ptr`` of the heavier child summary. On a tie we take
  the left child.
- ``hcld_ptr`` and ``hcld_slot`` come from the child summary with the larger
  ``hcld_slot``.

The document's recurrence gives a leaf the weight 1. We count the node itself
whenever it is a prefix, so ``wt`` is the number of prefixes on the heaviest
chain below and including the node.

Every change of a node's ``is_prefix`` or ``slot`` is followed by a walk up the
path stack. At each level the parent takes the changed child's new summary
into ``left`` or ``right`` and recomputes its fields. A branch node left with
no prefix and no children is freed and its parent's summary is cleared. An
insert or delete therefore rewrites one node per level. A move rewrites the
moved node's path, and the moves of one chain share most of it.

The engines use two chains:

- ``LC(p)`` is the prefix nodes on the root path, then ``p``, then ``wt_ptr``
  followed down from ``p``. Its length ``D(p)`` is the number of prefix nodes
  on the root path plus ``wt(p)``.
- ``HCN(p)`` below ``p`` is ``hcld_ptr`` followed down from ``p``.

The prefix count of the root path comes from the descent. The ``wt_ptr`` walk
reads one node per step and is needed only for the side choice.

Route insert
------------

The descent to ``q`` comes first. If ``q`` is a prefix node, the engine issues
``AD_WRITE(slot, data)`` and stops, even in a full table. Otherwise, if the
pool is empty, the insert fails with TABLE_FULL and no operation.

In the path-compressed trie of the engine no node may stand at ``q``. When
``q`` lies on the edge above a node ``n``, the node at ``q`` below means
``n``, taken as its own highest and heaviest prefix-child when it is a
prefix node. The case is then fixed by the descent:

- Case I, forced above. Some prefix ancestor of ``q`` lies above the pool.
  ``q`` must go above its nearest ancestor.
- Case II, forced below. ``hcld_ptr`` of the node at ``q`` (a branch node
  before the insert) names a prefix below the pool. ``q`` must go below its
  lowest descendant.
- Otherwise ``q`` is written straight into ``m1`` or ``m2`` with no move.

Case I. Let ``r, ..., a1`` be the above-pool prefix ancestors of ``q`` in root
path order, so ``r`` lies nearest the pool and ``a1`` in the lowest slot. The
engine issues::

    MOVE(slot(r), m1 or m2)
    MOVE(slot(next ancestor), old slot of r)
    ...
    MOVE(slot(a1), old slot of the ancestor before it)
    WRITE(old slot of a1, q)            commit

Case II. Let ``c1 = hcld(q)``, ``c2 = hcld(c1)`` and so on while the node lies
below the pool, ending at ``ck``. The engine issues::

    MOVE(slot(ck), m2 or m1)
    MOVE(slot(c(k-1)), old slot of ck)
    ...
    MOVE(slot(c1), old slot of c2)
    WRITE(old slot of c1, q)            commit

Each ``MOVE`` lands on a pool slot or on the slot whose entry was copied by the
move before it, so no answer changes before the commit. ``q`` in ``a1``'s old
slot lies after all of its descendants, because they also precede ``a1``. In
Case II each member lies after all of its descendants because the highest
child held the slot it takes. The moves are the above-pool ancestors of ``q``
in Case I and the below-pool ``HCN(q)`` members in Case II.

Side choice. The first moved node (``r`` or ``ck``), or ``q`` itself when no
move is needed, is the node ``x`` that can cross the pool. The engine counts
the members of ``LC(q)`` as it will be after the insert, leaving out ``x``:
the prefix ancestors of ``q`` from the descent path, ``q`` itself on the side
its case puts it (above in Case I, below in Case II), and the ``wt_ptr``
chain below the place of ``q`` in the trie before the insert (below the
branch node that becomes ``q``, or below the node that ``q`` is inserted
above, and nothing for a new leaf). ``x`` goes to the side with fewer
members: ``m1`` (and ``pool_first`` is incremented) for above, ``m2`` (and
``pool_end`` is decremented) for below. On a tie ``x`` stays on its own side,
and an unforced ``q`` goes to ``m1``.

We count ``LC(q)`` rather than ``LC(x)`` because every member of it is on the
descent path or on one ``wt_ptr`` walk of the trie as it stands before the
insert. ``LC(x)`` with ``q`` added would need the walk of a trie that does
not exist yet. The placement model keeps the ``LC(x)`` rule as its default
and runs the engine's rule as its hardware mode.

Trie updates follow the operations. ``q`` is marked a prefix at its final slot,
and each moved node gets its new slot. Every such change walks its path as
described above.

Route delete and ripple
-----------------------

A delete of a key that is not a prefix node fails with KEY_MISSING and no
operation. Otherwise the engine issues ``INVALIDATE(s)`` on the route's slot
``s`` (the commit), clears ``is_prefix`` and walks the path. The hole at ``s``
then returns to the pool along the chain of the prefix ``p`` next to the pool.

Hole above the pool. ``p`` is the owner of ``pool_first - 1`` (from the shadow
store's owner id). If ``s`` is that slot, ``pool_first`` is decremented and
the delete is done. Otherwise the engine follows ``hcld_ptr`` from ``p`` while
the next node lies in a slot after ``s``, giving ``p, c1, ..., ck``. It
issues::

    MOVE(slot(ck), s)
    MOVE(slot(c(k-1)), old slot of ck)
    ...
    MOVE(slot(p), old slot of c1)
    INVALIDATE(pool_first - 1)

and decrements ``pool_first``.

Hole below the pool. ``p`` is the owner of ``pool_end``. If ``s`` is that slot,
``pool_end`` is incremented. Otherwise the engine takes ``p`` and its prefix
ancestors, nearest first, while they lie in slots before ``s``, giving
``p, a1, ..., aj``. It issues ``MOVE(slot(aj), s)``, then each nearer ancestor
into the slot the previous one left, then ``MOVE(slot(p), old slot of a1)``,
then ``INVALIDATE(pool_end)``, and increments ``pool_end``.

The ripple moves ``k + 1`` or ``j + 1`` entries. Each of them moves towards
its own descendants (above the pool) or ancestors (below the pool) only past
free or already-copied slots.

Restore
-------

A delete can shorten a chain, and the distance invariant below then fails
for entries that did not move. In the R8 case, ``P28``, ``P24`` and ``P20``
end above the pool with nothing of their chain below it, and ``P28`` has two
chain members between it and the pool on a chain of three.

The engine makes at most one restore hop per delete, after the ripple and
the trie bookkeeping, so it decides from fresh trie fields. It looks at one
chain ``C``: the prefix ancestors of the deleted route's place, root first,
followed by the node that now stands there when it is a prefix (the child
that took the deleted route's place when its node was spliced out) and the
``wt_ptr`` chain below that node (below the deleted route's branch node when
it was kept, nothing when it was freed). Member ``p`` at index
``i`` of ``C`` has ``D(p) = i + wt(p)``. Above the pool ``B(p)`` is the number
of members before ``p`` in ``C`` that lie above the pool, and below the pool
it is the number of members after ``p`` that lie below it. The first member
with ``2 * B(p) > D(p)`` is the violator.

- A violator above the pool. The mover ``r`` is the first above-pool member
  of ``C``. When ``r`` is in ``pool_first - 1``, the pool is not empty and the
  command stays within the move cap, the engine checks ``r``'s shadow word,
  issues ``MOVE(slot(r), m2)`` and decrements ``pool_end``, then
  ``INVALIDATE(pool_first - 1)`` and decrements ``pool_first``.
- A violator below the pool. The mover ``d`` is the last below-pool member of
  ``C``. When ``d`` is in ``pool_end``, the pool is not empty and the command
  stays within the cap, it issues ``MOVE(slot(d), m1)``, increments
  ``pool_first``, then ``INVALIDATE(pool_end)`` and increments ``pool_end``.
- Otherwise there is no hop, and the invariant lapses until a later command
  repairs it.

The hop keeps chain-ancestor order. Above the pool every descendant of ``r``
lies in a lower slot, and every ancestor of ``r`` lies below the pool because
``r`` is the first above-pool member of its own root path. So ``r`` in
``m2`` still follows its descendants and precedes its ancestors. The case
below the pool is the mirror image. A hop whose shadow check fails is
skipped, because the delete has already committed.

The placement model's default restore repeats hops until no prefix in the
table violates the invariant, and its hardware mode runs the rule above.

Invariants and bounds
---------------------

The model checks these after every slot operation:

- Every key of the key space answers as the state before the command until
  the commit operation, and as the state after it from the commit on. A
  route answer is the first valid matching slot in table order, compared
  with the longest matching prefix of the rule set.
- No valid slot holds a prefix above (in a lower slot than) one of its
  descendants.
- Every route live in both states is valid in at least one slot. A deleted
  route disappears at the commit, and a new one appears at the commit. At
  most one entry is valid twice, and only the entry that the last ``MOVE``
  copied.

After every command the model also checks:

- The free slots are exactly ``pool_first`` to ``pool_end - 1``.
- Every trie field equals its value recomputed from the array.
- The distance invariant. For every stored prefix ``p``, let ``B(p)`` be the
  number of prefixes on one chain with ``p`` that lie between ``p`` and the
  pool, the largest over all chains through ``p``. Above the pool that is the
  number of prefix ancestors of ``p`` above the pool. Below it, it is the
  largest number of below-pool descendants of ``p`` that lie on one chain.
  The invariant is ``2 * B(p) <= D(p)``. Because every chain through ``p`` is
  counted, this implies the reading with the members of ``LC(p)`` alone.
- The move cap. A command issues at most ``L`` ``MOVE`` operations, where
  ``L`` is the longest chain of the trie before or after the command. When
  the distance invariant held before it, an insert or a ripple issues at most
  ``floor(L / 2) + 1``.

The document says that an update takes fewer than ``D/2`` movements. That
cannot hold for ``D = 2``, because a prefix with one ancestor above the pool
needs one move. In Case I the deepest moved ancestor already had at most
``floor(L / 2)`` chain members before the pool, so the shift moves at most
``floor(L / 2) + 1`` entries, the last one into the pool. Case II and both
ripples are bounded the same way. At the tested chain length of six the bound
is 4 moves.

Proof size
~~~~~~~~~~

The route proofs run the engine on one bank of eight R4 slots, with a trie
key of one VRF bit and four address bits. The harness keeps every command in
VRF 0. A root path then holds at most six nodes (``d = 6``) and a chain at
most five prefixes (/0 to /4), so ``h + w <= 10`` and ``k <= 5``. The writer
model takes an operation after at most one cycle of waiting and answers it
within three cycles of taking it, which gives ``R = 4`` (Writer pace below).

The completion budget follows the commit latency formulas of the
architecture note (Route engine) at these values, with every descent counted
at three cycles a level, both delete forms summed into one and the
bookkeeping that a delete waits for added. The note's formulas are
approximate, and the budget's constants (10 and 20) are one or two cycles
below the note's, so the budget is a chosen figure rather than a derived
bound. The phase limits below show that the longest command fits in it.

=====================================================  ======
term                                                   cycles
=====================================================  ======
insert commit, ``3d + 5(h + w) + 2k + R + 10``         92
delete commit, both forms, ``6d + 6k + 2R + 20``       94
two trie walks of 8 cycles a level                     96
restore chain read, ``3d + 5k``                        43
restore hop, ``3R``, one walk and 10                   70
=====================================================  ======

An insert completes when its commit is answered, and a delete after its
walks and its hop, which gives 94 + 96 + 43 + 70 = 303 cycles. Every accepted
route command is held to that figure (``route_done_bound``). The insert term
of 92 cycles is not checked on its own, and the phase limits below allow an
insert up to 141 cycles. The bounded tasks check ``route_done_bound`` only to
28 cycles from any start (``route_done``), to 56 and 64 cycles on a narrowed
stream (``route_stream_long``, ``route_script_long``) and along the two
scripts from the zero start, so we prove the bound in parts.

Completion by parts
^^^^^^^^^^^^^^^^^^^

Every cycle of a route command belongs to one phase. While the trie works on
a request of the engine, the cycle belongs to the trie's phase, and otherwise
to the engine's phase, which follows from the controller state and, after a
restore hop has begun, from ``hop_q``. The route checkers (``sol_cao_chk``
and ``sol_trie_chk``) count the cycles of each phase and the steps taken in
it, and assert that the count stays within the phase's limit. A second
assertion per phase shows that a command leaves it only for a later phase
of the tables below, or for idle at its end. The phases of one command
therefore form a path, and only the loops inside a phase repeat, each one
counted.

In the engine's limits ``n`` is the trie requests of the phase, ``m`` its
slot operations, ``e`` the operations in flight when it begins and ``T``
and ``R`` are the writer's figures below. A trie request costs the engine the
cycle that issues it and the cycle that takes the answer.

.. list-table::
   :header-rows: 1
   :widths: 22 38 14 16 10

   * - engine phase
     - controller states
     - limit
     - steps
     - cycles
   * - descent
     - start, descent and its wait, decision
     - ``2 + 2n``
     - ``n = 1``
     - 4
   * - edge check
     - edge CHECK and its wait
     - ``2 + R``
     -
     - 6
   * - ripple
     - ripple, its descent and wait
     - ``1 + 2n``
     - ``n <= 1``
     - 3
   * - chain search
     - ``hcld_ptr`` reads
     - ``2n``
     - ``n <= 5``
     - 10
   * - side choice
     - ``wt_ptr`` reads, side
     - ``2 + 2n``
     - ``n <= 5``
     - 12
   * - move checks
     - load, CHECKs
     - ``3 + Rm``
     - ``m <= 5``
     - 23
   * - move issue
     - commit, moves, final, single
     - ``(T + 1)m``
     - ``m <= 7``
     - 14
   * - wait for the writer
     - drain
     - ``1 + Re``
     - ``e <= 7``
     - 29
   * - pool, finish, hop decision
     - one state each
     - 1
     -
     - 1
   * - walk up
     - route walk, moves walk
     - ``2n``
     - ``n <= 2``
     - 4
   * - restore chain read
     - restore descent, member reads
     - ``1 + 2n``
     - ``n <= 6``
     - 13
   * - restore hop
     - load and CHECK, move and final, drain, pool, finish under ``hop_q``
     - as above
     - ``m = 1``, ``m = 2``, ``e <= 2``
     - 7, 4, 9, 1, 1
   * - hop walk
     - moves walk under ``hop_q``
     - ``2n``
     - ``n = 1``
     - 2

The trie's phases are counted per request, with ``L`` the levels of its
descent:

======================  ======================  ===========  ======
trie phase              limit                   steps        cycles
======================  ======================  ===========  ======
descent                 ``5 + 2L``              ``L <= 6``   17
split                   3                                    3
node allocation         6 (two nodes)                        6
walk up                 ``7 + 5L``              ``L <= 6``   37
node read               3                                    3
renumber and drop scan  ``1 + 4p``, node pairs  ``p <= 8``   33
======================  ======================  ===========  ======

The scans run only while the engine is idle, so no route command waits for
one. The longest command is a delete whose ripple follows ``hcld_ptr`` above
the pool and which makes a restore hop:

=====================================================  ======
part                                                   cycles
=====================================================  ======
descent, 4 in the engine and 17 in the trie            21
edge check                                             6
ripple 1, chain search 10, five node reads 15          26
move checks                                            23
move issue                                             14
wait for the writer                                    29
pool                                                   1
walks, 4 in the engine and two of 17 + 37 in the trie  112
restore chain read, 13 + 17 + five node reads of 3     45
hop decision                                           1
restore hop, 7 + 4 + 9 + 1 + 1                         22
total                                                  300
=====================================================  ======

A ripple below the pool takes 3 + 17 = 20 cycles instead of 26. An insert
completes at its finish, ahead of its walks, within 21 + 25 + 27 + 23 + 14 +
29 + 1 + 1 = 141 cycles (its chain search and side choice include five node
reads each). The hop's walk also comes after the done pulse. So the done
pulse follows the cycle after acceptance by at most 300 cycles, within the
303 of ``route_done_bound``.

Every limit and every forward exit is proved unbounded by PDR (``abc pdr``,
sby mode prove) from any state of the harness's start and any command
stream. Each task of ``make formal`` below proves the bound and the forward
exit of its phases. ``route_part_steps`` also proves that a command returns
to idle only after its done pulse (``route_idle_after_done``), so the finish
lies on the path of every command. The times are those of
``make formal-task-<task>`` on commit c5503b2, two or three tasks at a time
on shared cores. In the two-core ``make ci`` of release 1.0 (commit
daa4bec) each task passed in 19 to 257 s.

===========================  =========================================  =======
task                         phases                                     seconds
===========================  =========================================  =======
``route_part_descent``       descent                                    22
``route_part_edge``          edge check                                 26
``route_part_ripple``        ripple                                     31
``route_part_chain``         chain search                               59
``route_part_side``          side choice                                73
``route_part_check``         move checks                                70
``route_part_issue``         move issue                                 158
``route_part_drain``         wait for the writer                        28
``route_part_steps``         pool, finish, hop decision, hop pool,      22
                             hop finish, delete finish
``route_part_walk``          walk up, hop walk                          37
``route_part_restore``       restore chain read                         64
``route_part_hop_check``     hop checks                                 124
``route_part_hop_issue``     hop issue                                  137
``route_part_hop_drain``     hop wait for the writer                    30
``route_part_trie_descent``  trie descent                               25
``route_part_trie_split``    split, node allocation                     18
``route_part_trie_up``       trie walk up                               44
``route_part_trie_read``     node read                                  19
``route_part_trie_scan``     renumber and drop scan                     25
===========================  =========================================  =======

The induction needs three invariants besides the limits, which the checkers
and the harness also assert in every simulation:

- the engine asks only an idle trie, takes each answer in a wait state, and
  the cycles of a reading phase equal its limit at every answer
  (``route_trie_handshake``, ``route_loop_count``),
- a trie descent enters at its target read, its root read or its response,
  and each level decided leaves one cycle for the compare after it
  (``trie_descent_count``), and a walk up has as many levels left as its
  descent had, less those rewritten (``trie_up_level_count``),
- every operation the engine counts in flight is on its port or queued in
  the writer model, and the model's waits stay within its pace
  (``route_writer_model``).

The counters stop at their top value, so a limit cannot wrap. A k-induction
run (``smtbmc``, depth 32) of the move checks did not close with these
invariants, and PDR closed every part, so the tasks keep PDR.

Writer pace
^^^^^^^^^^^

The engine's proofs assume the writer's pace. The writer takes an operation
after at most ``T`` cycles of waiting and answers it within ``A`` cycles of
taking it, and ``R = T + A``. The harness model has ``T = 1`` and ``A = 3``.
The writer's own proofs give the figures for the RTL writer:

=====================  =======================  ===================  ==================
figure                 writer property          task                 proof
=====================  =======================  ===================  ==================
``T = 30``             ``writer_engine_wait``   ``writer_progress``  unbounded, PDR
``A = 12``             ``writer_answer_bound``  ``writer_progress``  unbounded, PDR
capture to effect, 13  ``writer_effect_bound``  ``writer_order``     bounded, 18 cycles
=====================  =======================  ===================  ==================

The effect bound of 13 cycles includes a read held for up to four cycles
behind the shadow write stage. ``T = 30`` and ``A = 12`` are the route
checker's figures in every simulation. The ``route_part_writer_*`` tasks of
``make regress`` run the phases that wait for the writer with the model at
these figures, so that the two proofs join there. The times are those of
``make formal-task-<task>`` on commit c620bf3, and in the ``make regress``
run of release 1.0 (commit daa4bec) the four passed in 104 to 297 s:

====================================  ===================  =============
task                                  phase                result
====================================  ===================  =============
``route_part_writer_issue_long``      move issue           proved, 369 s
``route_part_writer_drain_long``      wait for the writer  proved, 89 s
``route_part_writer_hop_issue_long``  hop issue            proved, 290 s
``route_part_writer_hop_drain_long``  hop wait             proved, 118 s
====================================  ===================  =============

The edge check, the move checks and the hop's CHECK did not close at these
figures. PDR was still open after 2,400 s (edge check and move checks) and
1,200 s (hop checks), so these three are proved only at the model's pace and
their tasks are not kept. With ``T = 30`` and ``R = 42`` the path above grows
to 1,169 cycles at the proof size.

Shape counts
^^^^^^^^^^^^

The limits rest on counts that follow from the shape of the stored trie: at
most six levels in a descent, five members in a chain, five CHECKs, seven
operations and seven in flight. The checkers assert them
(``route_chain_steps``, ``route_op_steps``, ``trie_descent_levels``), and
every simulation of the engine runs them. They are not proved unbounded,
because they hold only for the trie contents that the engine writes. PDR ran
out of 900 s on them, and so did k-induction at depth 40 in its induction
step after its base case had passed. ``route_part_shape_long`` of ``make
regress`` checks them by bmc from any command stream, with the fast writer,
to 80 cycles, which is a few commands. A run of the same check to that depth
took 3,819 s on commit c5503b2, and 4,472 s in the ``make regress`` run of
release 1.0 (commit daa4bec), under the 7,200 s that ``make regress`` gives
a task. This is the gap in the completion bound. The bound is proved
unbounded for every command whose chain, descent and operation counts stay
within the shape, and those counts are proved only to that depth.

Deep proofs
^^^^^^^^^^^

The deep proofs narrow the command stream, and every bounded task states its
depth in the proof report. The constraints are:

- Commands go to R4 in VRF 0, back to back, with one reset at the start.
- The stream task issues inserts and deletes of the nine prefixes /0, 0/1,
  1/1, 00/2, 01/2, 000/3, 001/3, 0000/4 and 0001/4, with no HIT_QUERY.
- The move script inserts /0, 0/1, 00/2, 000/3, 000/3 again (a rewrite) and
  0000/4, deletes /0 and 0/1, and inserts /0. It contains Case I inserts with
  two moves, a ripple, a restore hop and a Case II insert.
- The fill script inserts the eight /3 routes and then /0, which finds the
  table full.
- Every script task except ``route_script_long`` uses the fast writer, which
  takes each operation at once and answers it in the next cycle.

The cover tasks and the fast script proofs start every register without a
reset value, and every RAM word, at zero. That is one of the power-up states,
so each trace the cover tasks find can also be reached from reset. For the
proofs it narrows the start. A fault that needs another power-up value in an
unreset register is left to the CI tasks and to simulation with random start
values. We start at zero because from a free start the solver gets only a few
dozen cycles into a script. With the fast writer and the zero start a script
is a single trace, so these proofs check the properties along that trace,
with the values that the RTL leaves undefined still free.

The covers of the move and fill scripts are reached at these trace lengths
(``route_cover_moves_long`` and ``route_cover_fill_long`` of
``make regress``):

==========================  ==========  ============
cover                       script      trace length
==========================  ==========  ============
``cover_insert_done``       both        20
``cover_case_one_moves``    move        147
``cover_rewrite``           move        199
``cover_delete_ripple``     move        358
``cover_restore_hop``       move        419
``cover_case_two_move``     move        476
``cover_script_end``        move        518
``cover_table_full``        fill        401
``cover_script_end``        fill        402
==========================  ==========  ============

The script proofs run to 520 cycles (move script) and 410 cycles (fill
script), past the last cover of their script. Each script has three tasks,
so that each solver sees only its own checker: operations and completion
(``route_op_form``, ``route_commit_once``, ``route_status``,
``route_move_cap``, ``route_move_count``, ``route_done_bound``), table
contents (``route_chain_order``, ``route_no_loss``, ``route_no_ghost``,
``route_one_copy``, ``route_pool_run``) and the distance invariant
(``route_distance``). The stream task runs to 56 cycles and the free-pace
script task to 64, both from a free start, which is one or two commands.

The operation, completion and table-contents tasks of both scripts, the
stream task and the free-pace script task pass at their full depth. The
distance tasks run in bmc3 and pass at their full depth as well, in 792 s
(``route_moves_distance_long``) and 404 s (``route_fill_distance_long``).
Each was run as ``make formal-task-NAME`` with the timeout of
``make regress`` on commit 58e7b11, while other jobs shared the cores. In
the ``make regress`` run of release 1.0 (commit daa4bec) they passed in
564 s and 303 s. In
btormc, which the other script tasks use, the move script's distance task
took 2,900 s on commit 10cc9f1. btormc spends that time building its frames,
each slower than the last, and almost none in the solver.

``route_distance`` applies only in a cycle in which the engine is idle, no
operation or answer is in flight and the table has a pool. Along a script
the next command is taken in the cycle the engine goes idle, so such a cycle
comes only at the end of the script and after a command that walks the trie
after its completion (an insert that adds a route, or a delete with a
restore hop). The distance tasks therefore check these states:

======  ===================================  ================================
script  checked after                        not checked after
======  ===================================  ================================
move    each insert but the rewrite, and     the rewrite of 000/3 (the array
        the delete of 0/1                    is the one before it) and the
                                             delete of /0
fill    the first seven inserts              the eighth insert and the refused
                                             /0, which leave no pool
======  ===================================  ================================

By the placement rules above, the array after the delete of /0 holds
0000/4, 000/3 and 00/2 above the pool and 0/1 below it, every prefix within
the bound. The fill script checks only chains of one prefix, which cannot
break the bound.

Two properties are proved unbounded by PDR from any command stream and any
start: ``route_op_form`` (``route_form``, in ``make formal``) and
``route_move_count`` (``route_count_long``). Run alone on a loaded machine,
as recorded with commit 599d78b, ``route_count_long`` took 7,194 s of wall
clock and 4,690 s of CPU, so ``make regress`` gives it 14,400 s. In the
``make regress`` run of release 1.0 (commit daa4bec) it passed in 416 s.
A PDR run
on ``route_commit_once`` did not converge in ten minutes and is not kept.

Route proof tasks
^^^^^^^^^^^^^^^^^

Every route task of ``dv/formal/proofs.sby`` is listed below. Tasks whose
names end in ``_long`` run in ``make regress``, and the others in ``make
formal`` and ``make ci``. Any stream means any sequence of inserts, deletes,
HIT_QUERYs and resets after a reset at the start, with the registers that
have no reset free at power-up. The fast writer takes each operation at once
and answers it in the next cycle. The harness model's own pace is ``T = 1``,
``A = 3`` and the writer's figures are ``T = 30``, ``A = 12`` (Writer pace).

.. list-table::
   :header-rows: 1
   :widths: 26 17 27 30

   * - task
     - engine, depth
     - commands, writer, start
     - assertions or covers
   * - ``route_order``
     - ``abc bmc3``, 30
     - any stream, fast writer
     - ``route_chain_order``
   * - ``route_keep``
     - ``abc bmc3``, 24
     - any stream, fast writer
     - ``route_no_loss``, ``route_no_ghost``, ``route_one_copy``
   * - ``route_commit``
     - ``abc bmc3``, 30
     - any stream, fast writer
     - ``route_op_form``, ``route_commit_once``, ``route_status``,
       ``route_move_count``
   * - ``route_move_cap``
     - ``abc bmc3``, 28
     - any stream, fast writer
     - ``route_move_cap``
   * - ``route_done``
     - ``abc bmc3``, 28
     - any stream, fast writer
     - ``route_done_bound``
   * - ``route_idle``
     - ``abc bmc3``, 26
     - any stream, fast writer
     - ``route_pool_run``, ``route_distance``
   * - ``route_fail``
     - ``abc bmc3``, 22
     - any stream, model pace, any CHECK may fail
     - every assertion but ``route_done_bound`` and ``route_distance``
   * - ``route_cover``
     - ``smtbmc yices`` cover, 20
     - any stream, fast writer
     - ``cover_insert_done``, ``cover_missing_done``
   * - ``route_form``
     - ``abc pdr``, unbounded
     - any stream, fast writer
     - ``route_op_form``
   * - ``route_part_*`` (the 19 tasks without ``_long``)
     - ``abc pdr``, unbounded
     - any stream, model pace
     - the limit and forward exit of each phase (Completion by parts)
   * - ``route_count_long``
     - ``abc pdr``, unbounded
     - any stream, fast writer
     - ``route_move_count``
   * - ``route_part_writer_*_long`` (4 tasks)
     - ``abc pdr``, unbounded
     - any stream, writer's figures
     - move issue, wait for the writer, hop issue, hop wait
   * - ``route_part_shape_long``
     - ``abc bmc3``, 80
     - any stream, fast writer
     - ``route_chain_steps``, ``route_op_steps``, ``trie_descent_levels``
   * - ``route_stream_long``
     - ``abc bmc3``, 56
     - nine-prefix stream, fast writer
     - every route assertion
   * - ``route_script_long``
     - ``abc bmc3``, 64
     - move script, model pace
     - every route assertion
   * - ``route_moves_long``, ``route_fill_long``
     - ``btor btormc``, 520 and 410
     - move and fill script, fast writer, zero start
     - ``route_op_form``, ``route_commit_once``, ``route_status``,
       ``route_move_cap``, ``route_move_count``, ``route_done_bound``
   * - ``route_moves_table_long``, ``route_fill_table_long``
     - ``btor btormc``, 520 and 410
     - move and fill script, fast writer, zero start
     - ``route_chain_order``, ``route_no_loss``, ``route_no_ghost``,
       ``route_one_copy``, ``route_pool_run``
   * - ``route_moves_distance_long``, ``route_fill_distance_long``
     - ``abc bmc3``, 520 and 410
     - move and fill script, fast writer, zero start
     - ``route_distance``
   * - ``route_cover_moves_long``, ``route_cover_fill_long``
     - ``btor btormc`` cover, 530 and 420
     - move and fill script, fast writer, zero start
     - the covers of each script (trace lengths above)

What is not proved
^^^^^^^^^^^^^^^^^^

These gaps remain in the route proofs. The phase limits and shape counts
are also concurrent assertions of the route checkers, which every simulation
of the engine runs, and the harness properties run as assertions in the
harness's own simulation (set ``fv_route``).

- The shape counts (six descent levels, five chain members, five CHECKs,
  seven operations, seven in flight) are checked by bmc to 80 cycles only
  (``route_part_shape_long``). The completion bound of 303 cycles is proved
  unbounded only for commands that stay within these counts.
- The edge check, the move checks and the hop's CHECK are proved at the
  harness model's pace only. At the writer's own figures PDR did not close
  them, and they have no task. The other four phases that wait for the
  writer are proved at both paces.
- The insert term of the budget (92 cycles) is not checked. Inserts are held
  to the 303 cycles of ``route_done_bound``.
- ``route_distance`` is checked only in quiet cycles. Along the scripts
  these come after a few of the commands only, so the states after the
  rewrite of 000/3, the delete of /0 and the last two fill commands are not
  checked. From any start it is checked to 26 cycles (``route_idle``), and
  on the narrowed stream and the free-pace script to 56 and 64 cycles.
- Chain order, loss, ghosts, single copies, commit, status, move cap,
  completion and the pool run are bounded: 22 to 30 cycles from any start,
  56 and 64 cycles on the narrowed stream and script, and along the two
  scripts from the zero start. Only ``route_op_form`` and
  ``route_move_count`` are proved unbounded.
- Neither script reaches the known conflicts below, where the distance
  invariant lapses by design.

ACL classes
-----------

Each ACL table has ``C`` priority classes, class 0 the highest. Classes 0 to
``C/2 - 1`` lie above the pool, packed from slot 0 down. Classes ``C/2`` to
``C - 1`` lie below it, packed up to slot ``M - 1``. Each class is a run
``[start, end)`` held in registers, and an empty class has ``start`` equal to
``end`` at the position where it would begin. ``pool_first`` is the ``end`` of
class ``C/2 - 1``, and ``pool_end`` is the ``start`` of class ``C/2``. A rule id
map gives each live rule's slot.

Insert of a new rule into class ``c`` above the pool. For each class ``j`` from
``C/2 - 1`` down to ``c + 1``, a non-empty class issues
``MOVE(start[j], end[j])``. Then ``start[j]`` and ``end[j]`` are incremented,
also for empty classes. The engine then issues ``WRITE(end[c], rule)`` (the
commit) and increments ``end[c]``. The first move lands on the pool's first
slot, and each later one lands on the slot that the class below it just
copied away.

Insert into class ``c`` below the pool is the mirror image. For ``j`` from
``C/2`` up to ``c - 1``, a non-empty class issues
``MOVE(end[j] - 1, start[j] - 1)``, and both bounds are decremented. Then
``start[c]`` is decremented and the engine issues ``WRITE(start[c], rule)``.

Delete of a rule in slot ``s`` of class ``c`` above the pool issues
``INVALIDATE(s)`` (the commit). The hole becomes the class's last slot
``end[c] - 1``, with ``MOVE(end[c] - 1, s)`` unless ``s`` is already that slot,
and ``end[c]`` is decremented. For each ``j`` from ``c + 1`` to ``C/2 - 1``, a
non-empty class issues ``MOVE(end[j] - 1, hole)``, and its old last slot
becomes the hole. Both bounds of every such class are decremented. Finally the
hole is invalidated if it still holds a stale copy. A delete below the pool is
the mirror image, working from ``start[c]`` towards ``C/2``.

Other ACL commands:

- An insert to a live id with the same class issues one ``WRITE`` over the old
  rule, even in a full table.
- An insert to a live id with another class is MALFORMED with no operation.
- An insert of a new id into a full table is TABLE_FULL with no operation.
- A delete of a dead id is KEY_MISSING with no operation.

Rules of one class are unordered, so any matching rule of the best matching
class is a correct answer. The model checks after every operation that the
first match belongs to that class and to the rule set in force, that no slot
holds a class above a better one, and that nothing is lost or duplicated.

An insert moves at most ``C/2 - 1`` entries (31 at 64 classes). A delete moves
at most ``C/2`` entries (32 at 64 classes), one more than an insert, because
the class of the deleted rule first closes its own hole. The move-source check
before a delete's first write must therefore cover 32 shadow words.

Model runs
----------

``python -m pytest dv/placement -q`` from the repository root runs every check
below, and ``make test-run-pymodel`` (part of ``make test`` and ``make ci``)
runs the same files with the model and generator tests. The tests assert
the outcomes but not the counts. The counts of the first table were taken
on commit 13dd09a and those of the hardware mode on commit c39b70a, and
``dv/placement`` has not changed since c39b70a.

=====================================================  ============================
run                                                    result
=====================================================  ============================
routes, every insert, rewrite and delete to depth 6,   39,669 commands, 6,361
4-bit keys, 8 slots, prefixes /0, 0/1, 1/1, 00/2,      states, at most 2 moves,
01/2, 000/3, 001/3, 0000/4, 0001/4                     no finding
routes, every command to depth 3, all 15 prefixes of   no finding
3-bit keys, 8 slots
routes, random, 6-bit keys, 24 slots, 1,000 commands,  checks per operation pass,
seeds 0 and 1                                          findings below
routes, directed (R8 chain, chain shifts, full table   pass
filled in six orders, rewrite, missing key, S2)
ACL, every command to depth 5, 4 slots, 4 classes,     over 30,000 states, at most
5 rule ids, 3-bit ternary keys                         2 moves, pass
ACL, random, 32 slots, 8 classes, 3,000 commands,      pass, at most 4 moves
seeds 0 to 2
=====================================================  ============================

The hardware mode (``RouteTable(..., side_rule="new_key", restore="one_hop")``,
``HARDWARE`` in ``dv/placement/cao.py``) runs the engine's side choice and
restore hop. It raises an error on any command over the move cap ``L``, and
counts, without failing, the commands that end with a prefix over the
distance bound anywhere in the table, the violators that got no hop, and the
commands over ``floor(L / 2) + 1`` moves.

=====================================  ========  ==================================
hardware-mode run                      commands  lapses counted
=====================================  ========  ==================================
sample set to depth 6, 4-bit keys      39,669    none
all 3-bit prefixes to depth 3          3,247     none
random, seed 0                         1,000     distance 14
random, seed 1                         1,000     distance 34, no hop 1, over
                                                 ``floor(L / 2) + 1`` moves 1
random, seed 2                         1,000     distance 18, no hop 2
random, seed 3                         1,000     distance 19, no hop 2
=====================================  ========  ==================================

A command that leaves a violation counts again on every later command while
the violation stays, so the distance counts are counts of commands, not of
prefixes. The move cap held in every run, with at most 3 moves. Every missed
hop was a hop source that was not next to the pool.

The R8 sequence in a 5-bit space (insert 0/1, 00/2, 000/3, 0000/4, 00000/5,
then delete 0/1 and 00/2) ends with one restore hop and one move, within the
bound. The exhaustive route runs are too small to reach the conflicts below.

Known conflicts
---------------

These cases break the distance invariant, or the tighter move bound of
``floor(L / 2) + 1``, in the model's default mode. Each one is a strict
expected failure of that mode in the tests. The engine keeps the move cap of
``L`` instead and leaves the invariant to lapse in these cases, which never
changes an answer. The hardware-mode runs count the lapses and report them.

Restore across several chains (S2). In a 5-bit space with 16 slots, insert
/0, 0/1, 000/3, 001/3, 010/3, 011/3, 0000/4, 0010/4, 0100/4, 0110/4, 00000/5,
00100/5, 01000/5, 01100/5. This leaves /0 and 0/1 below the pool and four
chains of three above it, every prefix within the invariant. Delete /0 (one
move), then delete 0/1. Each /5 now has two chain members before the pool on
a chain of three. No hop repairs two chains, so the restore makes four hops
and six moves against a bound of 3. With 256 chains it needs at least 256
moves where the bound is 3 (``test_s2_delete_within_bound``).

A new short prefix over several chains. Insert the same 14 prefixes leaves
first: the four /5, the four /4, the four /3, then 0/1 and /0. The last insert
is Case II. It shifts one ``HCN`` chain, but /0 ends with three below-pool
chain members on a chain of five (``test_root_over_many_chains_keeps_distance``).
An insert has no restore step, and the same repair as S2 would be needed.
The random run with seed 1 hits this at command 874 (insert 1/1).

One hop that is not next to the pool. A restore hop from a slot that is not
next to the pool needs a ripple of its own, so even one hop can take a delete
past the bound. The random run with seed 0 hits this at command 774 (delete
/0): four moves with one hop, longest chain five, bound 3. Seed 3 (not in the
suite) shows five moves with two hops on a chain of four.

The random runs use ``random_routes(6, 24, 1000, seed)`` in
``dv/placement/explore.py``, and ``test_random_invariants`` fails strictly on
the findings of seeds 0 and 1.

Neither command script of the proofs reaches these cases:

- The move script keeps a single chain in the trie at every step (/0 to
  0000/4, and later its tail from 00/2). No delete removes an ancestor shared
  by two chains. The delete of /0 leaves every prefix within the bound, and
  the delete of 0/1 leaves one violator, 0000/4, whose ``D`` is 3 with two
  chain members between it and the pool.
- The last insert of the move script puts /0 above the one chain 00/2,
  000/3, 0000/4, a Case II insert with one move. The fill script tries /0
  above eight chains of one prefix each, but the table is full, so the
  insert ends with TABLE_FULL and no operation.
- The one restore hop of the move script, after the delete of 0/1, moves
  00/2 out of ``pool_first - 1``, so its source is next to the pool.

``route_distance`` makes no exception for these cases, so a script that
reached one in a checked state would fail its distance task.
