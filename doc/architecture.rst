Solstice-TCAM architecture
==========================

The block searches 16 banks of 256 ternary rows once per cycle and returns
a route and an ACL result 16 cycles after each request. Lookups flow through
a fixed pipe that never stalls. Every change to the array goes through one
slot writer, which executes slot operations in order and stamps each with
the sequence number of the first lookup that sees it. The port-level rules
are in the Solstice-TCAM interface specification.

Sizes come from the package ``sol_pkg``. A build define picks the size:

- the release build is 16 x 256 x 80;
- ``SOL_CFG_LAYOUT`` gives 2 x 64 x 80 for the layout;
- ``SOL_CFG_COMPACT`` gives 16 x 32 x 80, a simulation build that keeps
  the sixteen banks for the tests of ``make ci``;
- ``SOL_CFG_PROOF`` gives 1 x 8 x 4 for the proofs.

Block diagram
-------------

::

   s_axis_req --> sol_keybld --> sol_tcam_bank x16 --> sol_prio --> sol_adram --> sol_result --> m_axis_res
                    ^   ^              ^                  ^            ^   |
                    |   |              |                  |            |   | refresh requests
                 sol_csr sol_bankmap ---+------------------+            |   v
                    ^        ^                                          |
   s_axil ----------+        |           bank writes, AD writes, hit ops|
                             |                                          |
   s_axis_cmd --> sol_cmd ---+--> sol_slot_writer (shadow store) -------+
                     |   ^                 ^
   m_axis_cpl <------+   |                 | refresh and shadow-fix requests
               sol_plo  sol_cao        sol_scrub <-- bank read ports
                          |
                       sol_trie (node store)

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - unit
     - job
   * - ``sol_keybld``
     - intake, sequence numbers, profile read, 32 range comparators, key
       crossbar, per-bank key registers
   * - ``sol_tcam_bank``
     - 256 rows in X/Y encoding with valid and parity, rows written through
       per-row clock gates, one search and one aligned write per cycle, a
       whole-row read port
   * - ``sol_prio``
     - pair and quad combining, per-bank priority encoders, merge by rank for
       the route and the ACL table together
   * - ``sol_adram``
     - per-bank 1R1W associated-data RAMs with SECDED, one ordered refresh
       queue of four places for the lookups' errors
   * - ``sol_result``
     - result assembly, miss defaults, result stream, counter events
   * - ``sol_cmd``
     - command reassembly, format and state checks, dispatch, completions
   * - ``sol_slot_writer``
     - the single writer of banks, associated data, shadow store and hit
       bits; initialization clear; sequence stamps
   * - ``sol_bankmap``
     - bank map, BANK_MOVE at a sequence boundary, per-stage map copies
   * - ``sol_plo``
     - ACL placement over 64 priority classes, rule map
   * - ``sol_cao``
     - route placement by CAO_OPT for both route tables: case and side
       choice, move list, ripple, restore hop, pool registers
   * - ``sol_trie``
     - the path-compressed tries of both route tables in one node store:
       descent, path stack, bookkeeping walks, node allocation
   * - ``sol_scrub``
     - bank row parity sweep and shadow-store sweep, repair requests
   * - ``sol_csr``
     - AXI4-Lite registers, profiles, comparators, hit bits, counters,
       interrupt
   * - ``sol_bank_wdec``
     - the writer's bank write port fanned out to the banks, enable by bank
   * - ``sol_tcam_top``
     - structural top and reset synchronizer

The larger units are split into modules, each instantiated by the unit
named first:

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - unit
     - module
     - content
   * - ``sol_keybld``
     - ``sol_keybld_range``
     - the L4 port range comparators
   * -
     - ``sol_keybld_xbar``
     - the byte-select crossbar of the route and ACL keys
   * - ``sol_prio``
     - ``sol_prio_bank``
     - first matching entry of one bank, pair and quad combining
   * - ``sol_cmd``
     - ``sol_cmd_intake``
     - command beats, decode and the format checks
   * -
     - ``sol_cmd_move``
     - the BANK_MOVE sequence (see Bank moves in managed tables)
   * - ``sol_slot_writer``
     - ``sol_slot_writer_issue``
     - arbiter, operation capture and shadow read stage
   * -
     - ``sol_slot_writer_commit``
     - initialization, commit, squash, delayed writes, stamps and answers
   * - ``sol_slot_writer_commit``
     - ``sol_shadow``
     - the shadow store RAMs with their SECDED decoders
   * -
     - ``sol_writer_lost``
     - the lost marks of every row (Lost entries)
   * - ``sol_shadow``
     - ``sol_writer_stage``
     - the shadow write stage and the SECDED encoder in front of it
   * - ``sol_plo``
     - ``sol_plo_bounds``, ``sol_plo_map``, ``sol_plo_scan``,
       ``sol_plo_walk``, ``sol_plo_ops``
     - see ACL engine
   * - ``sol_cao``
     - ``sol_cao_ctrl``, ``sol_cao_pool``, ``sol_cao_seq``,
       ``sol_cao_list``, ``sol_cao_ops``
     - see Route engine
   * - ``sol_cao_seq``
     - ``sol_trie``, ``sol_cao_restore``
     - see Route engine
   * - ``sol_trie``
     - ``sol_trie_walk``
     - the split point and the bottom-up rewrite of the path

Shared pieces are the RAM wrappers (``sol_ram_1p``, ``sol_ram_1r1w``), the
clock-gate wrapper (``sol_clock_gate``), the reset synchronizer
(``sol_reset_sync``), the SECDED encoder and decoder (``sol_secded_enc``,
``sol_secded_dec``) and a FIFO (``sol_fifo``). Types and encodings shared by
several modules are in the packages ``sol_pkg``, ``sol_cmd_pkg``,
``sol_trie_pkg`` and ``sol_cao_pkg``. Each RAM wrapper has a behavioral
model for simulation and maps to the PDK's macros for synthesis under
``SOL_MACROS``. Assertions sit in bound checker modules named after their
module with a ``_chk`` suffix.


Lookup pipe
-----------

Stage ``k`` is the register that holds a lookup in the ``k``-th cycle after
its acceptance.

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - stage
     - unit
     - work
   * - 1
     - keybld
     - capture header, profile number, tag, packet length and sequence number
   * - 2
     - keybld
     - profile read (16:1), L4 port extraction
   * - 3
     - keybld
     - 32 range comparators
   * - 4
     - keybld
     - byte crossbar: route key (160 bits) and ACL key (320 bits)
   * - 5
     - keybld
     - per-bank key select by table and width, one register set per bank
   * - 6
     - bank
     - search, 256 match bits per bank
   * - 7
     - prio
     - pair and quad combining, per-bank first match
   * - 8
     - prio
     - merge by rank; winners drive the RAM reads and the hit bits
   * - 9
     - adram
     - RAM read data
   * - 10
     - adram
     - SECDED check and correction
   * - 11
     - result
     - result assembly with the counted ids (TUSER), counter events and the
       per-entry counter update to ``sol_stats``
   * - 12 to 16
     - result
     - delay to the fixed latency; stage 16 drives the result stream

A search happens in the cycle in which the key sits in stage 5. The winners
present their RAM reads three cycles later, from stage 8.

Write ordering
--------------

The slot writer writes a bank group at the end of a cycle ``T``. A search in
cycle ``T`` sees the old rows and a search in ``T+1`` sees the new ones. The
stamp of the write is the number of lookups that have searched up to and
including cycle ``T``, which is the sequence number of the first lookup to see
the write. The shadow words of the same operation are written at the end of
the same cycle ``T``.

The associated-data write and the hit-bit operation of the same slot
operation are presented four cycles after the bank write (``AD_WRITE_DELAY``,
the search-to-read distance plus one). The RAM wrapper returns the new word
to a read in the same cycle as a write to that word, and the lookup that
searched in ``T+1`` reads in ``T+4``. So every lookup reads the word that
belongs to the rows it matched. Hit-bit operations take the bits as they were
before the same cycle's lookup sets, because those sets come from lookups
that already see the new state.

The bank map changes only by BANK_MOVE of an empty bank. The map unit keeps
the committed map for stage 5 and delayed copies for stages 6 and 7, so each
lookup uses one map in all of its stages.

Slot operations
---------------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - operation
     - effect
   * - WRITE
     - bank group, shadow words, associated data and a hit-bit clear
   * - MOVE
     - source read from the shadow store and checked, then written as WRITE
   * - INVALIDATE
     - bank group and shadow words invalid, hit-bit clear
   * - AD_WRITE
     - bank group, shadow words and associated data from the operation, as
       WRITE, with the hit bit kept (the rewrite of a present route key)
   * - REFRESH
     - group rewritten from the shadow store when it executes. When a shadow
       word is uncorrectable, only the associated data is written, poisoned,
       and only for a request of the parity scrub or of a lookup that saw
       the word uncorrectable
   * - CHECK
     - shadow source read and checked, a corrected word written back and
       nothing else written
   * - HIT_QUERY
     - hit bit read and optionally cleared at the operation's boundary
   * - SHADOW_FIX
     - the shadow words of an aligned quad read and checked, the corrected
       words written back, an uncorrectable word left as it is

An operation that retires the old copy of a moved entry carries the copy's
slot, and its hit-bit operation ORs the retired bit into the copy.

The shadow store is four row-interleaved one-port RAMs, so an aligned quad
is one access. Flat row ``f = bank * BANK_ROWS + row`` lives in RAM ``f mod
4`` at address ``f / 4``. Each word holds x, y, valid, associated data and
owner, under SECDED.

The writer serves the initialization first. After it, the engine port and
the three repair ports take turns. The repair ports are the lookups'
refresh queue, the scrub's refresh and the shadow sweep's fix, served in a
fixed round among themselves. While the engine streams
operations (one taken within the last eight cycles), a repair waits until
eight engine operations have passed since the last one and then goes first,
so a command meets at most one repair in eight operations.

The writer is a pipe of five stages: shadow read, RAM word, decode, commit
and shadow write. An operation answers in the cycle of its bank write, which
is the cycle after its commit. ``sol_slot_writer`` holds only the wiring of
two parts. ``sol_slot_writer_issue`` contains the arbiter, the capture of
operations and the shadow read stage. ``sol_slot_writer_commit`` contains
the initialization, the RAM word, decode and commit stages, the shadow store
and valid mirror, the squash, the delayed writes, the stamps and the answers.

Shadow write stage
~~~~~~~~~~~~~~~~~~

The commit encodes the shadow words of its group and the shadow store holds
the codes for one cycle in a write stage (``sol_writer_stage``) in front of
its RAMs. The RAMs are written at the end of the cycle after the commit, the
cycle of the bank write, so the SECDED encoder and the fan-out of the write
data to the shadow macros (16 at the release size) are in different cycles.
The bank write, the associated-data write, the hit-bit operation, the stamp
and the answer do not wait for the stage, and neither do the squash, the
repair pacing and the initialization sweep.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - register
     - width
     - content
   * - ``write_valid_q``
     - 1
     - a write is held, reset to 0
   * - ``write_quad_q``
     - quad address
     - RAM address of the aligned quad
   * - ``write_lanes_q``
     - 4
     - lane enables of the group, reset to 0
   * - ``write_code_q``
     - 4 x code
     - the encoded words in RAM lane order, injected flips applied

We close the read-after-write window by waiting, with no bypass. A shadow
read (a MOVE source, a CHECK, a REFRESH or a SHADOW_FIX) stays
in the read stage while either of these holds:

* an operation other than HIT_QUERY in the RAM word, decode or commit stage
  has a destination group in the same quad with a lane in common with the
  read. The test looks at the address only, so it also holds for an
  operation that will not write (a CHECK without a correction, a failed
  MOVE or a skipped one).
* the write stage is writing this cycle. The RAMs have one port, so this
  holds for every read, whatever its address.

A read of the words that the previous operation wrote is therefore issued
in the cycle after the write stage has written them, and it sees the new
words. The commit part keeps a one-bit register (``shadow_write_busy_q``)
that is loaded from the same request as ``write_valid_q``, initialization
writes included and after the squash gating, and is reset with it. A bound
assertion checks that no shadow read is enabled while it is set, and another
that it follows the request of the cycle before.

A read that depends on the previous operation issues one cycle after that
operation's bank write. Any read can wait up to 4 cycles in the read stage,
because the writes of the operations ahead of it take the port in the
cycle after their commits. A stream of MOVEs on separate words keeps its
pace of one every two cycles, because each MOVE takes the port twice, once
to read and once to write. Groups never cross a quad, because the capture
aligns every group to its width, so one quad address and four lane enables
describe any staged write.

The special cases follow from this rule:

* A CHECK that corrects its source writes it back through the stage, and a
  MOVE of that source issued next waits for the write. An uncorrectable
  source is not written, and the MOVE reads the same failed word.
* The initialization writes its quads through the stage as well. The last
  quad is written in the first cycle in which an operation can be taken,
  and that operation reads one cycle later at the earliest.
* A reset clears ``write_valid_q``, so a held write is dropped. The
  initialization that follows rewrites every word.
* The squash gates the write request of the commit. A word already held in
  the stage belongs to an older operation that was not squashed, so the
  stage always completes its write.
* Error injection (ERR_INJECT) flips the code before it enters the stage.
  The injection is consumed and reported used only by an operation's write
  request that loads the stage, in its commit cycle. A skipped operation, a
  CHECK that corrects nothing and the initialization sweep leave it armed.
  A read of the word after the stage has written it sees the flips.

Commands
--------

``sol_cmd`` reassembles beats into a buffer, checks the format, then checks
the state against the committed map, the valid counts and the table modes.
It executes one command at a time through the writer or the map unit and
queues one completion per command. No beat is taken until the previous
command is finished and the completion queue has room, so the command
latency is measured from the last beat.

ACL engine
----------

``sol_plo`` places the rules of the two ACL tables when they are in managed
mode. It follows PLO_OPT (Shah and Gupta, Fast incremental updates on
Ternary-CAMs for routing lookups and packet classification, section III-A)
with the prefix lengths replaced by 64 priority classes.

Positions. The engine works in entry positions of its table: position ``e``
is entry ``e`` in table order, held by the bank of rank ``e / E`` at row
``(e mod E) * w``, where ``w`` is the entry width and ``E = BANK_ROWS / w``
the entries per bank. A position is turned into a slot through the committed
bank map when an operation is issued. A bank move that changes the size of
a managed table renumbers the stored positions (see Bank moves in managed
tables).

State per ACL table, in registers:

- ``top[c]`` for classes 0 to 32. Class ``c`` of the upper half (0 to 31)
  holds positions ``top[c]`` up to ``top[c+1] - 1``, so an empty class has
  ``top[c] = top[c+1]``. ``top[0]`` is always 0 and ``top[32]`` is the first
  pool position.
- ``bottom[c]`` for classes 31 to 63 likewise from the other end. Class
  ``c`` of the lower half (32 to 63) holds positions ``bottom[c-1]`` up to
  ``bottom[c] - 1``, ``bottom[63]`` is always the table's entry count, and
  ``bottom[31]`` is one past the last pool position.
- The pool is positions ``top[32]`` to ``bottom[31] - 1``.

When a bank joins or leaves the table, every ``bottom`` moves by one bank of
entries and ``top`` stays, so an empty table keeps the pool ``[0, N)``.

Rule ids are shared by the two ACL tables. The rule map keeps, per 12-bit
id, a live bit in flops (cleared by reset) and the table, class and position
in a one-port RAM, which is read only for live ids and so needs no clear.

Insert of rule ``r`` into class ``c`` of the upper half:

#. Read the map. A live ``r`` in the same table and class is replaced in
   place: one WRITE of the new value, mask and action (the commit), even in
   a full table. The WRITE clears the entry's hit bit. A live ``r`` of
   another class or table is MALFORMED (reason 14). An empty pool fails with
   TABLE_FULL and no moves.
#. Walk the classes from 31 down to ``c+1``, one per cycle, and list the
   first entry ``top[k]`` of every non-empty class ``k``. Each moves to its
   class's old end plus one, ``top[k+1]``, which the move before it freed.
   The first move goes into the pool's first position.
#. CHECK every listed source. The check answers with the source's owner,
   which is its rule id. An uncorrectable source fails the command with
   SHADOW_ERROR and no write, reporting the first failing slot.
#. Issue the moves in list order. Each move overwrites the source of the
   move before it, so it retires that copy and carries the copy's slot for
   the hit-bit merge.
#. WRITE the new rule at position ``top[c+1]`` as it was before the command
   (the commit). With no moves this is the pool's first position. When there
   were moves it retires the last moved source.
#. Add one to ``top[c+1]`` to ``top[32]``, and update the map of every moved
   rule and of ``r``. The map is written before the completion is queued.

Insert into class ``c`` of the lower half mirrors this. The last entry
``bottom[k] - 1`` of every non-empty class ``k`` from 32 up to ``c-1`` moves
to its class's old start minus one, ``bottom[k-1] - 1``, starting at the
pool's last position. The new rule goes to ``bottom[c-1] - 1`` as it was
before the command, and ``bottom[31]`` to ``bottom[c-1]`` drop by one.

Delete of rule ``r`` at position ``p`` in class ``c`` of the upper half:

#. Read the map. A dead id, or one of the other table, fails with
   KEY_MISSING.
#. List the ripple. The last entry of class ``c``, ``top[c+1] - 1``, moves
   into ``p`` (no move when ``p`` is that entry). Then the last entry of
   every non-empty class ``k`` from ``c+1`` to 31 moves into the hole, which
   is always the old last position of the previous class in the list. CHECK
   every source.
#. INVALIDATE ``p`` (the commit).
#. Issue the moves in list order, each retiring the copy before it. When
   there were moves, INVALIDATE the last source, which returns the hole to
   the pool and retires the last copy.
#. Subtract one from ``top[c+1]`` to ``top[32]`` and update the map.

Deletes in the lower half mirror this with the first entries of classes
``c-1`` down to 32.

An insert makes at most 31 moves and a delete at most 32. Every move copies
into a free or already copied position, and rules of one class are
unordered, so every answer is unchanged until the commit.

Budget. The worst insert walks 31 classes, checks and moves 31 sources and
writes once. The writer takes a CHECK every cycle and a move about every two
cycles, and while an engine command runs it grants at most one repair per
eight engine operations. With a repair request on every port in every cycle
the worst insert commits 124 cycles after the engine takes it and the worst
delete 58, and the command unit adds 4 cycles, against the 384-cycle
target.

Engine interface. ``sol_cmd`` hands a format-checked command to the engine
of its table and waits for its result: status, detail, commit sequence, move
count and, for HIT_QUERY, the hit bit. While an engine works, ``sol_cmd``
passes that engine's slot operations to the writer and the responses back,
so the writer still sees one issuer at a time.

Modules. ``sol_plo`` takes the command, reads the rule map, decides the
command and runs its state machine. The bounds of both tables are kept in
``sol_plo_bounds``, the rule map in ``sol_plo_map`` and the renumber and drop
scan in ``sol_plo_scan``. ``sol_plo_walk`` walks the classes toward the pool
and lists the sources of the ripple. ``sol_plo_ops`` keeps the move list,
turns positions into slots, issues the slot operations and tracks their
answers.

Route engine
------------

``sol_cao`` places the routes of R4 and R6 when they are managed. It runs
CAO_OPT as the Placement note gives it, as a sequence of slot operations
through ``sol_cmd`` to the writer, with the same engine interface as
``sol_plo``. Like the ACL engine it works in entry positions of its table
and turns a position into a slot through the committed bank map when it
issues an operation. Each route table keeps ``pool_first`` and ``pool_end``
in registers. A bank that joins or leaves the table moves ``pool_end`` by
one bank of entries and leaves ``pool_first`` (see Bank moves in managed
tables), and a drop sets both to zero.

The trie. ``sol_trie`` holds one path-compressed binary trie per route table
in one node store, a one-port RAM of ``2 * NUM_ROWS`` nodes (8,192 at the
release size, 1,024 in the compact build and 256 in the layout build) behind
``sol_ram_1p``. The trie key of a route is its VRF followed by its address,
left aligned in 140 bits, with a length of 12 plus the prefix length. A node
record holds:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - field
     - content
   * - ``key``, ``len``
     - the node's key bits (zero past ``len``) and length
   * - ``is_prefix``, ``pos``
     - a stored route and its table position
   * - ``child[0]``, ``child[1]``
     - per child a summary: the child node, its ``wt``, ``wt_ptr``,
       ``hcld_ptr`` and ``hcld_pos``, as the child exports them
       (Placement, Route trie)

A node's own ``wt``, ``wt_ptr``, ``hcld_ptr`` and ``hcld_pos`` are computed
from its record when it is read, so a change below a node rewrites only the
child summary that changed. The table roots are registers. Free nodes are
linked through their first child field, and allocation takes the head of that
list or, while it is empty, the next never-used node, so the store needs no
clear. A delete frees the route's node when it has no children and splices it
out when it has one, and a branch node left with one child is spliced out
too, so the store holds at most ``2n - 1`` nodes for ``n`` routes.
``sol_cao_chk`` asserts that bound for each table between commands.

The trie answers three requests from the engine. A descent reads one node per
step into a register path stack, reporting every prefix ancestor with its
position and weight, and ends with the place of the key: a node that holds
it, an edge above a node that the key covers, or a new leaf. A read returns
one node's fields, which the engine uses to follow ``hcld_ptr`` and
``wt_ptr`` chains. A walk descends to the deepest node a command touched and
then rewrites the path upwards, one node per level, with new positions,
prefix flags and child summaries. A descent step takes two cycles. The first
registers the compare of the key under the node's length mask and the branch
bit from the RAM output, and the second makes the decision and reads the
chosen child in the same cycle.

Insert. The engine descends to ``q``. A present key gets one AD_WRITE. With an
empty pool the insert fails with TABLE_FULL. Otherwise the descent has listed
the above-pool ancestors (Case I). Without them the engine follows
``hcld_ptr`` from the place of ``q`` while the members lie below the pool
(Case II), then follows ``wt_ptr`` below the place of ``q`` for the side
choice. It CHECKs every move source, issues the moves back to back and
writes ``q`` (the commit). The trie bookkeeping follows: one walk for ``q``
and one for the moved chain.

Delete. The engine descends to ``q``, CHECKs the owner of the pool edge on
the hole's side, and reads the ripple chain: ``hcld_ptr`` from the edge owner
above the pool, or a second descent to the edge owner for its ancestors below
it. It CHECKs the ripple's sources, invalidates ``q`` (the commit), issues the
ripple and the closing INVALIDATE of a stale copy, and walks the trie. The
restore chain is then read and at most one restore hop is made (Placement,
Restore). A delete whose route sits at the pool edge skips the edge check,
so it never fails on its own shadow word.

Commit latency, in cycles from the engine taking the command, with ``d`` the
trie levels read, ``d_p`` the depth of the pool-edge owner, ``k`` the moves,
``h`` and ``w`` the ``hcld_ptr`` and ``wt_ptr`` members read, and ``R`` the
writer's answer delay (about 6):

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - command
     - latency
   * - insert
     - about ``2d + 5(h + w) + 2k + R + 11``
   * - delete, hole above the pool
     - about ``2d + 6k + 2R + 16``
   * - delete, hole below the pool
     - about ``2d + 2d_p + k + 2R + 22``

``sol_cmd`` adds about four cycles. The generated tables are 15 to 25 levels
deep, well inside both targets. A delete below the pool in an IPv4 trie 45
levels deep, with the route and the pool-edge owner both 43 levels down,
commits about 206 cycles after its last beat, inside the 256-cycle target.

Bookkeeping. An insert's completion is queued when its commit is answered,
and its trie walks follow. A delete's completion waits for its walks and its
restore hop, because the hop is decided from the rewritten trie and its move
is counted in the completion. Either way the engine's idle output stays low
until the last walk has finished, and ``sol_cmd`` takes no beat of the next
command until then.

Modules. ``sol_cao`` takes the command, decides the case, the side and the
hop, and returns the result. ``sol_cao_ctrl`` holds the controller state,
and ``sol_cao_pool`` the pool bounds and route counts of both tables.
``sol_cao_seq`` issues the trie commands and returns their visits and reads.
It contains ``sol_trie`` and ``sol_cao_restore``, which searches one chain for
the violator of the restore hop. ``sol_cao_list`` keeps the move list, its
issue order and its trie edits. ``sol_cao_ops`` turns positions into slots,
issues the slot operations and tracks their answers. ``sol_trie_walk`` finds
the split point and rewrites the path bottom up after a walk.

Bank moves in managed tables
----------------------------

A BANK_MOVE takes an empty bank, so in a managed table the bank lies wholly
in the pool. ``sol_cmd_move`` runs the move in five steps:

#. Rank. In a raw destination the bank takes ``min(rank, n)``. In a managed
   destination with pool ``[pf, pe)`` it is spliced at a bank boundary that
   touches the pool, the ranks ``lo = ceil(pf / E)`` to ``hi = floor(pe /
   E)``, and takes the command's rank clamped to that range. A rank change
   within one table first takes the bank out (``pe - E``), and the freed
   boundary always touches the pool. When ``lo > hi`` the pool lies inside
   the bank ``P`` of rank ``k = floor(pf / E)``, with ``up = pf - kE``
   entries before it and ``down = (k+1)E - pe`` after it. The bank is then
   spliced before ``P`` when ``up <= down`` and after it otherwise, and the
   entries on that side slide across it.
#. Checks. Every slide source is CHECKed. An uncorrectable source fails the
   move with SHADOW_ERROR before anything is written.
#. Commit. ``sol_bankmap`` switches the map at a lookup boundary. The bank is
   empty, so no lookup answer changes.
#. Slides. Entry ``i`` of ``P`` moves to row ``i * w`` of the new bank: up
   slides in ascending order, down slides in descending order, so every two
   distinct entries stay in table order. Each MOVE is answered before the
   INVALIDATE that retires its source, so an entry is held twice only during
   its own copy. At most ``E / 2`` entries slide.
#. Renumber. The engine of every managed table that changed size adds or
   subtracts ``E`` to ``pool_end`` (and ``bottom[31..63]``) and to every
   stored position at or past the old ``pool_end``. A slid entry needs no
   special case, because a down slide puts it exactly ``E`` further on and an
   up slide back at its old position. ``sol_plo`` scans the live ids of its
   rule map, and ``sol_trie`` scans its node store up to the never-used mark
   (each node records its table). A table without entries only moves its
   bounds, and a rank change within one table changes no position.

The completion carries the switch stamp as ``commit_seq`` and the slides as
moves. The next command waits for the renumber.

Move-source upset
-----------------

A source checked clean can still turn uncorrectable before its MOVE. The
MOVE then writes nothing and reports the shadow error. Engine chains stream
their moves, so the following MOVE would overwrite the source that failed.
The writer therefore squashes every later command-port operation, which
writes nothing and answers SKIPPED, until ``sol_cmd`` ends the command. The
command completes with SHADOW_ERROR and its table is frozen: lookups keep
answering from it, and every later update, query or bank move of the table
is refused. TABLE_MODE raw ends the freeze without a reset. ``sol_cmd``
then sends the engine a drop request on its renumber port: ``sol_plo``
clears the live bits of the table's rule ids, and ``sol_trie`` pushes every
live node of the table onto the free list (a live node holds a prefix or
has two children, a free one neither), and both leave the table with no
entries and no banks. The rows stay in the banks as a raw table. No entry
is lost. At most one entry is present twice, next to itself in table order
with the same value and data, so lookups answer as before an insert or
after a delete. We freeze rather than
roll back because a delete has already committed before its ripple runs,
and undoing the ripple would leave a free slot outside the pool.

Lost entries
------------

An entry whose shadow word is uncorrectable cannot be restored, and before
this rule every lookup that won it with an associated-data error asked for
a refresh that failed again. Four such entries could hold every place of
the refresh queue. The writer now keeps a lost mark per row. A find of an
uncorrectable shadow word marks the rows of the first entry of its group
that has an unmarked bad row, and only such a find is counted, captured and
raises cause 2, so every lost entry is reported once. A refresh that meets
an uncorrectable shadow word writes the entry's associated data with the
poison bit set, which lookups report as an error without asking for a
refresh. It does so only when a lookup saw the word uncorrectable or the
parity scrub asked for it, because a word that lookups can still correct
gives right answers and must not be turned into an error. The refresh
queue therefore keeps, with each request, whether its lookups saw the word
uncorrectable. Every write of good data to a row removes its mark, and
every write of associated data removes the poison.
The rewrite of a present route key is an AD_WRITE that carries the whole
entry, so it reads no shadow word and restores a lost entry too.

``sol_writer_lost`` keeps the marks in four one-bit RAMs behind
``sol_ram_1r1w``, one for each row of a quad (4,096 bits at the release
size, 128 in the layout build). The decode stage reads the marks of its
source quad and the entry width of the source bank's table. The commit
sets the marks of a find and clears those of the rows whose shadow words
it writes, each RAM on its own, so neither needs the other rows of the
quad. A failed MOVE and a repair of its source can be one operation apart,
so the repair's read meets the MOVE's mark in the same cycle, and the
wrapper's same-address bypass hands it the new mark. A shadow fix writes
its correctable words around an uncorrectable one, and an injected shadow
flip then goes to the first word it writes.

Counter unit
------------

``sol_stats`` keeps the per-entry counters. It holds one ``sol_stats_kind``
per kind, and each of them has its own update pipe, two copies of its
counter RAM (``sol_ram_1r1w``, one SECDED word over ``{bytes, packets}``
per counter) and one zero flag per counter in flops. Both copies are written
with the same word in the same cycle. The pipe takes one entry per cycle and
never stalls. An entry is the update of a lookup that won an entry of the
kind, or else a refresh of the walk index with an increment of zero.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - stage
     - work
   * - read
     - RAM read addresses, id compares with the entries of the decode and
       add stages, kills of a clear entering beside the entry
   * - decode
     - SECDED decode of both copies, zero flag read, choice of the base
       source
   * - add
     - base select (an AND-OR of registered selects) and the add
   * - write
     - SECDED encode, injected flips, write of both copies, flag cleared

We read every entry's base from the newest older entry of the same counter
still in flight. The add stage takes back its own sum of the previous cycle
from the write stage, and the sum of the cycle before that from one more
register. Older writes are in the RAM, and a write in the entry's read cycle
reaches it through the wrapper's same-address bypass. The id compares are
made in the read stage and the SECDED decode sits in the decode stage, so
the one-cycle loop holds only the base select and the 56-bit add.

An entry without an older one in flight reads the zero flag. A flagged
counter counts from zero. Otherwise the entry takes copy 1 when it decodes,
or else copy 2 when it was read, and when neither decodes it counts from its
own increment and pulses ``stats_csr_uncorrectable``. Copy 2's read port
belongs to the host read when one enters, and the update reads it only when
no host read enters or when both have the same counter index. The walk
issues only in cycles with neither an update nor a host read of its kind.

Host requests
~~~~~~~~~~~~~

A request is registered, waits for its boundary, and then enters beside the
update of its cycle, ordered after it. Its response leaves exactly four
cycles after it entered, so a request that does not wait is answered five
cycles after ``csr_stats_req_valid``. The boundary is the ``seq`` of that
cycle's lookup plus one, or the number of the next lookup to reach stage 11
when there is none.

- A read takes its value like an update would, from the same-cycle update,
  an older entry in flight, the zero flag or copy 2. Only a value from copy
  2 can fail, and it then returns the error flag with zero counts.
- A read with clear also kills every older entry of its counter in the
  read, decode and add stages. A killed entry writes zero, and newer entries
  take zero from it instead of its sum. The read's own value still sees the
  sums. The clear sets the flag one cycle after it entered, so that the
  older entry of its own cycle reads the flag without it.
- A clear of the kind kills every entry in those three stages and sets every
  flag of the kind in one cycle.
- An entry in the write stage is not killed. Its write lands in the cycle
  the clear enters, and the flag set of the next cycle covers it.

When a read with clear takes its value from copy 2 and that word is
uncorrectable, no entry was killed, since none of its counter was in flight.
We then drop the flag set, which is decided in the decode stage from the
same decode, so the entries that follow read the flag as it was and count
on the value that copy 1 holds.

The hold compares modulo 2\ :sup:`32` by the sign of the difference. A
completion whose commit sequence is ahead of the next lookup to reach stage
11 sets a pending bit and loads its target, and the bit clears once the
lookups reach it. A request captures the bit and the target in its own
cycle, so later completions never extend its wait. A completion is never
more than 16 lookups ahead of stage 11, which keeps the wait within the 24
cycles of the interface specification.

Reset sets every zero flag, so the RAMs need no sweep, and drops every entry
and request in flight. An armed injection inverts code bit 0, or bits 0 and
1, of the next write of its counter (a walk write included) in the selected
copies, and ``stats_csr_inject_used`` pulses in that write cycle.
