Design review
=============

The plan was reviewed three times by reviewers who had no part in it and
got only the requirements and the plan. The first review covered the
original architecture (R1 to R11) and a second one the same plan again (S1
to S5). The third covered the changes made while the specification was
written (D1 to D10). The ordering model found the cases M1 to M5. Every
finding below was checked against the plan, and the plan now carries its fix
or the reason for none.

The release runs of 1.0, all on commit daa4bec, include every test, proof
task and model named below: ``make ci`` (timed on two and on eight cores),
``make regress``, ``make formal``, ``make model`` and ``make synth``.

Each of these runs passed as a whole, so every test, proof task and model
run that a row names passed in release 1.0 (README, Measured results).

Tests are named as ``set: test``, with the set as declared in
``dv/tests.mk``, and the last column gives the make targets that run them.
Notes on the naming:

- The sixteen-bank top-level sets and the ``cao`` and ``plo`` unit sets run
  on the compact build (16 banks of 32 rows) in ``make ci``. Each has a
  release form ``set_release``, named in the last column, that runs the
  same tests at the release size in ``make regress``. Every other set runs
  in ``make ci`` only.
- ``cao`` runs only its four release cases in ``make ci``. The other route
  engine cases are named by ``cao_layout``, which runs all 24 of them in
  ``make ci``, and ``cao_release`` runs all 24 in ``make regress``.
- The placement model checks are pytest cases of the ``pymodel`` set, which
  runs in ``make ci``.
- A ``make formal`` entry names the proof task of ``dv/formal/proofs.sby``
  and, in parentheses, the property. The tasks named here also run in
  ``make ci``.
- A checker module named with its assertions in parentheses is bound in
  every simulation that holds its unit, in ``make ci`` and ``make regress``
  alike. Mutant rows run in ``make ci``.
- ``make model`` and ``make synth`` run outside CI.

Rows that name only a unit set, the ordering model, the placement model or
a proof (R7, S1, D3, D4, D6, D8, D10, M2 to M5, E1, E7, P3, P4, U1, U3, U4,
B1, B9, F1, F2 and W1 to W4) have no top-level test built for their
case. Random and fill traffic at the top level can reach some of these
cases, where the scoreboard checks every answer, but the rows do not count
that as cover.

Architecture
------------

.. list-table::
   :header-rows: 1
   :widths: 5 8 31 25 19 12

   * - id
     - severity
     - failing case
     - fix
     - covered by
     - runs in
   * - R1
     - serious
     - A lookup searches the old row in the cycle of a bank write, then reads
       the associated data in the cycle the delayed write lands and gets the
       new next hop through the bypass, an answer from neither state.
     - One collision rule. The bank gives old rows, the RAM wrapper new
       words, and the associated-data and hit-bit writes trail the bank write
       by ``AD_WRITE_DELAY`` (4).
     - ``top_latency: commit_alignment``, ``writer: stamp_against_search_collisions``,
       ``make model`` (M1)
     - make ci, make model
   * - R2
     - serious
     - An empty bank at the pool's edge leaves a managed table while the pool
       bound still names it, or joins outside the stored bounds.
     - BANK_MOVE recomputes pool and class bounds through the new map.
     - ``top_acl: acl_commands`` (empty managed tables take and lose banks,
       then fill), ``top_bankmove: bankmove_across`` (tables that hold
       entries take and lose banks)
     - make ci, make regress (``top_acl_release``, ``top_bankmove_release``)
   * - R3
     - serious
     - A move chain stops halfway on an uncorrectable shadow source and
       leaves an entry duplicated.
     - Every move source is checked before the first write (CHECK), and a
       corrected source is written back (M5).
     - ``writer: injected_shadow_errors``, ``make model`` (M5),
       ``cao_layout: test_shadow_errors``, ``top_route: route_shadow_error``
     - make ci, make regress (``cao_release``, ``top_route_release``),
       make model
   * - R4
     - serious
     - A reset with live ACL rules leaves the rule map valid, so a later
       insert rewrites an unowned slot.
     - The initialization clears every bank row and shadow word (1,024
       cycles at full size), and the rule map with them.
     - ``top_reset: reset_in_traffic``, ``writer: init_sweep_and_no_early_service``,
       ``top_route: route_reset_mid_command``
     - make ci, make regress (``top_reset_release``, ``top_route_release``)
   * - R5
     - serious
     - SLOT_WRITE into an empty bank and BANK_MOVE of that bank, both checked
       at intake, hand a managed table a foreign row.
     - Intake checks the format only. Mode, ownership, valid counts and
       presence are checked at dispatch.
     - ``top_errors: malformed`` (both orders)
     - make ci, make regress (``top_errors_release``)
   * - R6
     - serious
     - A burst of commands measured from its own acceptance misses the
       commit target.
     - The last beat is accepted only when the previous command is done, so
       acceptance starts execution.
     - ``cmd: test_busy_holds_last_beat``, ``top_route_latency: route_latency``,
       ``top_acl_fill: acl_fill_a4``
     - make ci, make regress (``top_route_latency_release``)
   * - R7
     - moderate
     - The old copy of a moved entry keeps winning, so a hit bit copied at
       the move misses those hits.
     - The retiring write carries the copy's slot and merges the retired
       bit into it.
     - ``csr: hit_ordering``, ``make model`` (M3)
     - make ci, make model
   * - R8
     - serious
     - Deleting P8 then P16 leaves P28 over the distance bound.
     - The engine restores the bound after the ripple with one hop across
       the pool (Placement, Restore).
     - ``top_route: route_r8``, ``cao_layout: test_r8_hop``
     - make ci, make regress (``top_route_release``, ``cao_release``)
   * - R9
     - moderate
     - An update of a present route in a full table fails TABLE_FULL.
     - Presence is decided before free space.
     - ``top_route: route_full_table``, ``cao_layout: test_full_table``,
       ``top_acl_fill: acl_fill_a4``
     - make ci, make regress (``top_route_release``, ``cao_release``)
   * - R10
     - moderate
     - Sixteen profiles as a RAM would need a second read port.
     - The profile table is configuration flops read once per lookup.
     - ``keybld: test_profile_change_at_read``, ``top_tables: keys``
     - make ci
   * - R11
     - moderate
     - A load mux on every stored bit adds about 655,000 cells.
     - Rows are written through per-row clock gates.
     - every ``tcam_bank`` test, ``make synth``
     - make ci, make synth

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 8 31 25 19 12

   * - id
     - severity
     - failing case
     - fix
     - covered by
     - runs in
   * - S1
     - serious
     - The scrub reads a shadow word with a flipped bit, a move writes
       another entry there, and the scrub's write-back restores the stale
       entry over it.
     - A shadow correction is one writer operation (SHADOW_FIX). The scrub
       passes only the address.
     - ``writer: shadow_fix_racing_move``, ``make model`` (M4)
     - make ci, make model
   * - S2
     - serious
     - Deleting a /8 and then a /12 above 256 separate chains leaves every
       /28 over the distance bound, so restoring it needs at least 256 moves
       against a chain-length bound of about five.
     - The move cap is the chain length ``L``, and the distance invariant is
       restored by at most one hop per delete. The invariant lapses in this
       case, which never changes an answer, and the README lists it.
     - ``top_route: route_s2`` (lapse reported),
       ``pymodel: test_s2_delete_within_bound`` (expected failure),
       ``pymodel: test_hardware_s2_counts_one_hop``
     - make ci, make regress (``top_route_release``)
   * - S3
     - moderate
     - Software cannot tell which route or rule a hit bit belongs to, and a
       scan races with moves.
     - HIT_QUERY reads and optionally clears one entry's bit in order with
       commands.
     - ``top_errors: hit_bits`` (raw form), ``top_acl: acl_commands``
       (rule-id form), ``top_route: route_hit_query_after_move`` (route form)
     - make ci, make regress (``top_errors_release``, ``top_acl_release``,
       ``top_route_release``)
   * - S4
     - moderate
     - An uncorrectable associated-data word is never repaired although the
       shadow copy is good.
     - Every error seen by a lookup queues a refresh.
     - ``top_errors: ad_errors``
     - make ci, make regress (``top_errors_release``)
   * - S5
     - serious
     - Dropping a result while TREADY is low breaks the AXI4-Stream rule
       that TVALID holds until taken.
     - The result stream has no TREADY, and the receiver takes every result.
     - ``top_latency: fixed_latency``
     - make ci

Specification changes
---------------------

.. list-table::
   :header-rows: 1
   :widths: 5 8 31 25 19 12

   * - id
     - severity
     - failing case
     - fix
     - covered by
     - runs in
   * - D1
     - serious
     - A command of eight beats fills the seven-beat buffer and hangs the
       command port.
     - Beats past the seventh are accepted and dropped until TLAST, and the
       command fails with reason 2.
     - ``cmd: test_beat_counts``, ``top_errors: malformed``
     - make ci, make regress (``top_errors_release``)
   * - D2
     - moderate
     - HIT_QUERY without a bank write had no defined boundary and could miss
       an earlier lookup's set.
     - Every operation has a stamp cycle, and its hit-bit and
       associated-data work trails it by ``AD_WRITE_DELAY``.
     - ``top_errors: hit_bits``, ``writer: every_operation``
     - make ci, make regress (``top_errors_release``)
   * - D3
     - moderate
     - One bad word seen by a burst of lookups queues a refresh per lookup.
     - Repeated requests for a waiting slot are merged.
     - ``adram: test_repeated_failures_merge``
     - make ci
   * - D4
     - moderate
     - A refresh from an uncorrectable shadow word had no outcome.
     - It writes nothing and reports the word.
     - ``writer: injected_shadow_errors``
     - make ci
   * - D5
     - moderate
     - The profile and comparator read points were not stated at the ports.
     - Stated by acceptance edge against the W and B transfers.
     - ``keybld: test_profile_change_at_read``, ``top_tables: keys``
     - make ci
   * - D6
     - moderate
     - The HIT register clear was defined in internal cycles.
     - Stated by acceptance edge against the W and B transfers.
     - ``csr: hit_ordering``
     - make ci
   * - D7
     - minor
     - The result timing read as 17 edges.
     - The result is transferred 16 edges after its request.
     - ``top_latency: fixed_latency``
     - make ci
   * - D8
     - minor
     - Command TREADY depended on TLAST through logic, a port-to-port path.
     - TREADY is a register, high only while idle.
     - every ``cmd`` test (the testbench checks TREADY in every cycle)
     - make ci
   * - D9
     - minor
     - "RC" read as clear on read.
     - Access type WC: any write clears, reads never do.
     - ``top_regs: registers``
     - make ci, make regress (``top_regs_release``)
   * - D10
     - minor
     - The refresh wait bound left out the shadow-fix turn.
     - A refresh waits at most eight command operations while a command
       runs.
     - ``writer: arbiter_bound_under_stream``
     - make ci

Ordering model
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 8 31 25 19 12

   * - id
     - severity
     - failing case
     - fix
     - covered by
     - runs in
   * - M1
     - serious
     - With an associated-data delay of 3, a lookup that searched the moved
       entry's old row reads the next entry's word.
     - ``AD_WRITE_DELAY`` is the search-to-read distance plus one.
     - ``make model``, ``top_latency: commit_alignment``
     - make ci, make model
   * - M2
     - serious
     - A lookup set applied before the writer's merge in the same cycle
       moves the new entry's hit onto the old one.
     - The writer's hit operation applies first.
     - ``make model``, ``csr: hit_ordering``
     - make ci, make model
   * - M3
     - moderate
     - A hit bit copied at the move loses hits of the old copy.
     - Merge at retirement (R7).
     - ``make model``, ``csr: hit_ordering``
     - make ci, make model
   * - M4
     - serious
     - The scrub's own write-back (S1).
     - SHADOW_FIX.
     - ``make model``, ``writer: shadow_fix_racing_move``
     - make ci, make model
   * - M5
     - serious
     - A CHECK passes a word with one flipped bit, a second upset follows
       before the move, and the chain stops halfway.
     - A CHECK writes a corrected word back.
     - ``make model``, ``writer: check_writes_back_corrected_source``
     - make ci, make model

ACL engine
----------

.. list-table::
   :header-rows: 1
   :widths: 5 8 31 25 19 12

   * - id
     - severity
     - failing case
     - fix
     - covered by
     - runs in
   * - E1
     - serious
     - An insert into class 31 with nothing between it and the pool wrote at
       the old first position of class 32 and overwrote a live rule.
     - The new rule goes to the old end of its class plus one (upper half)
       or the old start minus one (lower half), kept as class boundaries.
     - ``plo: test_edge_classes``
     - make ci, make regress (``plo_release``)
   * - E2
     - serious
     - With a refresh after every writer operation the worst insert commits
       near 535 cycles against 384.
     - While an engine command runs the writer grants at most one repair per
       eight engine operations.
     - ``plo_writer: test_latency_with_writer``,
       ``writer: arbiter_bound_under_stream``, ``top_acl_fill: acl_fill_a4``
     - make ci
   * - E3
     - serious
     - A full managed ACL table cannot gain a bank without deleting its
       rules.
     - The bank is spliced next to the pool, with a slide of at most
       ``E / 2`` entries when the pool lies inside one bank (Bank move
       review).
     - ``top_bankmove: bankmove_grow_a4``, ``top_bankmove: bankmove_grow_a6``
     - make ci, make regress (``top_bankmove_release``)
   * - E4
     - serious
     - BANK_MOVE of an empty bank within a managed table re-ranks the table
       under its stored positions.
     - A rank change within a managed table takes the command's rank
       clamped to the boundaries that touch the pool, so no stored position
       changes. Reason 16 is retired.
     - ``cmd: test_move_rank_clamp``, ``top_bankmove: bankmove_across``
     - make ci, make regress (``top_bankmove_release``)
   * - E5
     - moderate
     - A second upset between a source's CHECK and its MOVE leaves the
       command with no defined outcome, and a word that stays uncorrectable
       blocks every insert below it.
     - The writer squashes the rest of the command, the command fails with
       SHADOW_ERROR and its table is frozen until TABLE_MODE raw or a reset
       (Bank move review, B2 to B5).
     - ``writer: move_source_upset_squash``,
       ``top_bankmove_errors: upset_acl_insert`` and the other upset tests
     - make ci, make regress (``top_bankmove_errors_release``)
   * - E6
     - moderate
     - The replace of a live rule differed from the interface's present-key
       rule.
     - The interface states that a replace rewrites value, mask and action
       at one commit and clears the hit bit.
     - ``plo: test_full_table``, ``plo: test_hit_query``,
       ``top_acl: acl_fill_a6`` (replaces in a full table)
     - make ci, make regress (``plo_release``, ``top_acl_release``)
   * - E7
     - minor
     - A delete with no moves issued a second INVALIDATE.
     - The final INVALIDATE is issued only when there were moves.
     - ``plo: test_delete_positions`` (the testbench counts the operations
       of every command)
     - make ci, make regress (``plo_release``)

Placement model
---------------

The placement model (Placement, Model runs) found these cases in the plan
for the route engine. P1 to P3 are strict expected failures of its default
mode.

.. list-table::
   :header-rows: 1
   :widths: 5 8 31 25 19 12

   * - id
     - severity
     - failing case
     - fix
     - covered by
     - runs in
   * - P1
     - serious
     - S2 at small scale: after 14 inserts over a 5-bit space, deleting /0
       and then 0/1 needs 4 restore hops and 6 moves against a bound of 3.
     - None. The requirements' two bounds conflict.
     - ``pymodel: test_s2_restore_cost``,
       ``pymodel: test_s2_delete_within_bound`` (expected failure),
       ``top_route: route_s2`` (the same deletes at the route key, lapse
       reported)
     - make ci, make regress (``top_route_release``)
   * - P2
     - serious
     - A new root inserted over several chains leaves it 3 members from the
       pool on a chain of 5, and an insert has no restore step.
     - None yet.
     - ``pymodel: test_root_over_many_chains_measured``,
       ``pymodel: test_root_over_many_chains_keeps_distance`` (expected
       failure), ``top_route_fill: route_fill_short_prefix_last`` (the same
       inserts at the route key, the root last, lapse reported)
     - make ci
   * - P3
     - moderate
     - A restore hop that starts away from the pool needs its own ripple, 4
       moves against a bound of 3.
     - None yet.
     - ``pymodel: test_random_invariants`` (expected failure, seed 0)
     - make ci
   * - P4
     - minor
     - An ACL delete can move 32 entries, one more than an insert.
     - The CHECK set of a delete covers 32 sources, and the bound is stated
       per command type.
     - ``plo: test_worst_case_latency``
     - make ci, make regress (``plo_release``)

Route engine review
-------------------

The change of plan for the route engine (the move cap with the distance
invariant kept where it can be, the shared trie node store, bank moves of
managed tables) was reviewed by a reviewer who got the requirements, the
plan and the placement note (T1 to T5). The engine's own rules (positions
in the trie, the side choice over ``LC(q)``, one restore hop from the pool
edge) were then reviewed the same way (U1 to U6).

.. list-table::
   :header-rows: 1
   :widths: 5 8 31 25 19 12

   * - id
     - severity
     - failing case
     - fix
     - covered by
     - runs in
   * - T1
     - serious
     - A delete frees only a branch node with no prefix and no children. A
       flap of 10.0.0.1/32 next to 10.0.0.0/32 leaves a /31 branch with one
       child each time, so about 410 flaps at 95% full exhaust the 8,192-node
       store while slots are free.
     - A delete also splices out a branch node left with one child, so the
       store holds at most 2n - 1 nodes. The checker asserts the bound.
     - ``cao_layout: test_route_flap``, ``cao_layout: test_node_store_fill``,
       ``top_route_fill: route_flap``, ``sol_cao_chk`` (a_node_bound)
     - make ci, make regress (``cao_release``)
   * - T2
     - serious
     - 5-bit keys, 8 slots. Insert 00000/5 to 0/1, delete the /5 and then
       the /4. A restore hop copies 000/3 into the last pool slot, and the
       ripple of its old slot only moves the pool bound, leaving a valid
       copy inside the pool that answers after 000/3 is deleted.
     - A ripple whose hole still holds a copy ends with an INVALIDATE of it,
       on both sides of the pool.
     - ``cao_layout: test_t2_no_stale_copy``, ``top_route: route_t2``,
       ``pymodel: test_hardware_t2_hop_leaves_no_stale_copy``
     - make ci, make regress (``cao_release``, ``top_route_release``)
   * - T3
     - serious
     - An insert fills the last free slot and leaves a prefix over the
       distance bound. A restore hop into an empty pool overwrites a live
       entry or copies an entry onto itself.
     - No restore hop while the pool is empty, and no insert restores.
     - ``top_route_fill: route_fill_short_prefix_last``,
       ``cao_layout: test_fill_orders``
     - make ci, make regress (``cao_release``)
   * - T4
     - serious
     - Checking every move source of a delete before its commit puts the
       descent, the ripple walk and every hop's walk ahead of the commit:
       842 cycles against 640 for IPv6.
     - Only the descent, the edge owner and the ripple's sources are read
       before the commit. The restore hop follows, checked just before it
       runs and skipped on a shadow error.
     - ``cao_layout: test_shadow_errors``,
       ``top_route_repair: shadow_error_on_restore_hop``,
       ``top_route_repair: deep_trie_delete_latency_r4``
     - make ci, make regress (``cao_release``)
   * - T5
     - serious
     - A rank change of an empty bank in a managed table can put the free
       bank behind the entries, outside the pool, so inserts fail with 256
       rows free.
     - In a managed table a rank change is a leave followed by a splice at
       the pool.
     - ``top_bankmove: bankmove_across`` (a rank change within A6, then a
       fill to every entry), ``cmd: test_move_rank_clamp``
     - make ci, make regress (``top_bankmove_release``)
   * - U1
     - serious
     - In a path-compressed trie no node may stand at ``q``. Insert 01/2
       (slot 0), 0/1 (slot 3), then /0 into 4 slots. Read literally, Case II
       finds no node, writes /0 into slot 1, and keys 000 and 001 answer /0.
     - When ``q`` lies on the edge above node ``n``, Case II and the side
       choice start from ``n`` (``n`` itself when it is a prefix). The result
       is MOVE(3, 2), then WRITE(3, /0).
     - ``cao_layout: test_insert_cases`` (Case II over 0/1)
     - make ci, make regress (``cao_release``)
   * - U2
     - moderate
     - A delete whose hole is below the pool descends to ``q`` and then to
       the edge owner ``p`` before its commit. Both 45 levels deep at 3
       cycles a level give 288 cycles against 256.
     - The descent was cut to two cycles a level, which keeps the deepest
       IPv4 delete inside 256 cycles. The tests report the trie depth with
       the latency.
     - ``top_route_repair: deep_trie_delete_latency_r4``
     - make ci
   * - U3
     - moderate
     - Counting ``LC(q)`` misses ``x`` in Case II. A six-slot sequence ends
       with /0 over the distance bound where counting ``LC(x)`` keeps it.
     - None. ``LC(x)`` with ``q`` added needs a walk of a trie that does not
       exist yet. The lapse never changes an answer, and the tests count it.
     - ``pymodel: test_hardware_side_choice_counts_lc_of_new_key``, lapse
       counts of the ``pymodel`` hardware-mode runs
     - make ci
   * - U4
     - moderate
     - With the shadow word of the pool-edge route uncorrectable, every
       delete above the pool fails its edge check, including the delete of
       that route itself.
     - When the deleted route is the edge, the engine skips the edge check,
       and a delete never fails on its own entry's word.
     - ``cao_layout: test_shadow_errors`` (own word at the pool edge)
     - make ci, make regress (``cao_release``)
   * - U5
     - moderate
     - A managed route table that holds one route cannot give away a bank
       that lies wholly in its pool (reason 16), and a full table can never
       gain a bank.
     - Bank moves of managed tables that hold entries are built (Bank move
       review).
     - ``top_bankmove: bankmove_grow_r4``, ``top_bankmove: bankmove_grow_r6``,
       ``top_bankmove: bankmove_across``
     - make ci, make regress (``top_bankmove_release``)
   * - U6
     - minor
     - After a delete ripples 01/2 into the slot of 00/2, HIT_QUERY of 01/2
       could return the deleted route's bit.
     - Not a fault of the design. The writer clears the destination's bit at
       every WRITE, first MOVE and INVALIDATE, and ORs in a retired source's
       bit.
     - ``top_route: route_hit_query_after_move``
     - make ci, make regress (``top_route_release``)

Bank move review
----------------

The plan for bank moves in managed tables that hold entries (splice next to
the pool, slides, renumbering of the stored positions) and for the outcome
of a source that turns uncorrectable after its check was reviewed by a
reviewer who got the requirements and the changed plan (B1 to B10). The
way out of the frozen state by TABLE_MODE raw was reviewed the same way
(C rows).

.. list-table::
   :header-rows: 1
   :widths: 5 8 31 25 19 12

   * - id
     - severity
     - failing case
     - fix
     - covered by
     - runs in
   * - B1
     - moderate
     - The bounds move at the renumber pulse. A scan that compares stored
       positions with the live ``pool_end`` misses every entry between the
       old and the new end when a bank joins, and a later delete then
       invalidates a free row while the rule keeps answering.
     - The scan compares with the pool end latched before the pulse.
     - ``plo: test_renumber``, ``cao: test_renumber`` (store check)
     - make ci, make regress (``plo_release``, ``cao_release``)
   * - B2
     - moderate
     - A frozen insert still marks its rule id live in the shared rule map,
       so the other ACL table refuses that id (reason 14).
     - An insert whose commit WRITE was answered SKIPPED leaves the rule
       map unchanged.
     - ``top_bankmove_errors: upset_acl_insert`` (the id goes into A6)
     - make ci, make regress (``top_bankmove_errors_release``)
   * - B3
     - moderate
     - A delete that commits and then freezes had no defined commit
       sequence number, and the specification still said a committed delete
       always completes OK.
     - A freezing command reports the stamp of its commit operation (the
       engine's or the switch's), written or skipped. Detail[16] marks the
       freeze, and the interface states that a delete or BANK_MOVE with it
       has committed.
     - ``top_bankmove_errors: upset_route_delete``,
       ``top_bankmove_errors: upset_acl_delete``
     - make ci, make regress (``top_bankmove_errors_release``)
   * - B4
     - moderate
     - Only a reset, which empties all four tables, leaves the frozen state.
     - TABLE_MODE raw of a frozen table ends the freeze. The engine forgets
       the table and its rows stay as a raw table.
     - ``top_frozen_recovery: acl_insert_frozen_recovery``,
       ``top_frozen_recovery: route_delete_frozen_recovery``
     - make ci, make regress (``top_frozen_recovery_release``)
   * - B5
     - minor
     - A table freezes even when the failed MOVE was the first write of an
       insert, so nothing was written.
     - None. The engines have already issued the rest of the chain and its
       bookkeeping when the answer arrives.
     - ``cmd: test_engine_squash`` (an A6 delete whose first MOVE fails
       completes with no moves and freezes A6),
       ``top_limits: first_move_acl_insert``,
       ``top_limits: first_move_route_insert``, listed in the README known
       issues
     - make ci, make regress (``top_limits_release``)
   * - B6
     - minor
     - The order of the frozen refusal against the MALFORMED reasons was not
       defined.
     - Every MALFORMED reason wins. TABLE_MODES shows a freeze from the
       cycle its completion is queued.
     - ``top_bankmove_errors: upset_acl_insert`` (class 64 on frozen A4)
     - make ci, make regress (``top_bankmove_errors_release``)
   * - B7
     - minor
     - The duplicate left by a freeze is not always next to its source in
       table order; entries of the same class, or unrelated prefixes, can
       lie between the two copies.
     - The interface says only that the two copies carry the same value and
       data, which keeps every answer right.
     - ``top_bankmove_errors: upset_acl_insert`` and the other upset tests
       (copies counted)
     - make ci, make regress (``top_bankmove_errors_release``)
   * - B8
     - minor
     - A failed slide must not stop the renumber of the table the bank
       left.
     - The renumber pulse follows the switch, before the slides, whatever
       they do.
     - ``cmd: test_slide_failure_freezes`` (the renumber pulse follows a
       failed slide), ``top_limits: upset_slide_of_leaving_bank`` (the bank
       leaves R4 for A6, and R4 updates are placed by the renumbered
       positions after the failure)
     - make ci, make regress (``top_limits_release``)
   * - B9
     - minor
     - A scan of the whole node store reads nodes never written and free
       nodes with stale fields.
     - The scan stops at the never-used mark, rewrites ``pos`` only of
       prefix nodes and ``hcld_pos`` only of present children, and never
       touches a free node.
     - ``cao: test_renumber`` (store check)
     - make ci, make regress (``cao_release``)
   * - B10
     - minor
     - An uncorrectable source on the chosen slide side fails the BANK_MOVE
       even when the other side could slide.
     - None. The command fails with SHADOW_ERROR and changes nothing, and
       software can retry after a scrub or move another bank.
     - ``top_bankmove_errors: bank_move_bad_source``, listed in the README
       known issues
     - make ci, make regress (``top_bankmove_errors_release``)
   * - C1
     - serious
     - If a freed trie node kept its prefix flag or its second child, the
       forget would take it for a live node and push it on the free list a
       second time, and two routes of the other table would share a node.
     - A free writes the node with no prefix and no children except its
       list link, so the forget tells live and free nodes apart exactly. The
       trie checker asserts it.
     - ``cao: test_drop``, ``top_frozen_recovery: route_delete_frozen_recovery``,
       ``top_frozen_recovery_nodes: slide_frozen_recovery``
     - make ci, make regress (``cao_release``, ``top_frozen_recovery_release``,
       ``top_frozen_recovery_nodes_release``)
   * - C2
     - moderate
     - After TABLE_MODE raw the host does not know where the engine placed
       each entry, so a SLOT_WRITE removes an entry it cannot name.
     - None in the design. The interface gives an invalidation order (from
       the last entry back to the first) that keeps every answer right or a
       miss while the table is emptied.
     - ``top_frozen_recovery: acl_insert_frozen_recovery``,
       ``top_frozen_recovery: route_delete_frozen_recovery``
     - make ci, make regress (``top_frozen_recovery_release``)
   * - C3
     - moderate
     - The way back to a managed table passes through an empty table, so
       its lookups miss until the entries are inserted again.
     - None. A freeze needs two upsets of one word within one command, and
       the outage is limited to the frozen table. Listed in the README.
     - ``top_frozen_recovery`` (both tests return through an empty table),
       listed in the README known issues
     - make ci, make regress (``top_frozen_recovery_release``)
   * - C4
     - minor
     - The engines' renumber port allowed a pulse only after a map switch.
     - A drop pulse may follow a TABLE_MODE raw while the engine is idle.
       Drop and renumber of one table never come together.
     - ``cmd: test_frozen_table_raw``, ``plo: test_drop_table``,
       ``cao: test_drop``,
       ``top_frozen_recovery: acl_insert_frozen_recovery`` and
       ``top_frozen_recovery: route_delete_frozen_recovery`` (a drop of
       each engine's table at the top level)
     - make ci, make regress (``plo_release``, ``cao_release``,
       ``top_frozen_recovery_release``)
   * - C5
     - minor
     - The texts on the freeze, TABLE_MODE and reason 13 contradicted the
       change, and the timing of the mode switch was not stated.
     - The interface states the exception to reason 13, the commit point and
       when TABLE_MODES changes. A lookup searches raw and managed tables
       alike, so the mode never changes an answer.
     - ``cmd: test_frozen_table_raw``,
       ``top_frozen_recovery: acl_insert_frozen_recovery``,
       ``top_frozen_recovery: route_delete_frozen_recovery`` (reason 13 and
       its exception, no answer changed by the switch). The commit sequence
       number is checked only to lie between the command's acceptance and
       its completion. The ``cmd`` testbench checks in every cycle that
       TABLE_MODES changes within the same span, and the top-level tests
       read it only after the command. No answer shows the exact points,
       because the mode changes none.
     - make ci, make regress (``top_frozen_recovery_release``)

Proofs
------

The proofs (``make formal``) found two faults in the writer's repair
arbiter, both fixed in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 8 31 25 19 12

   * - id
     - severity
     - failing case
     - fix
     - covered by
     - runs in
   * - F1
     - moderate
     - With the engine streaming and every repair port asking again after
       each grant, the shadow fix waited more than 24 engine operations.
     - The repair ports go round robin among themselves.
     - ``make formal``, task ``writer_progress`` (writer_repair_wait_ops)
     - make ci, make formal
   * - F2
     - serious
     - With the engine idle, a scrub refresh that asks again after every
       grant starved the shadow fix forever.
     - Round robin among the repair ports, and a repair and an engine
       operation take turns outside a command.
     - ``make formal``, task ``writer_progress``
       (writer_repair_wait_quiet), ``fv_writer``
     - make ci, make formal

Writer stage review
-------------------

The shadow write stage of the slot writer was reviewed from its plan
(Solstice-TCAM architecture, Shadow write stage) before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 5 8 31 25 19 12

   * - id
     - severity
     - failing case
     - fix
     - covered by
     - runs in
   * - W1
     - moderate
     - The last initialization quad is in the stage when the first operation
       is taken. If the writer's copy of the stage's valid bit followed only
       engine commits, that operation's read and the quad's write would meet
       on the one-port RAMs.
     - The copy is loaded from the same request as ``write_valid_q``,
       initialization writes included, and reset with it. A bound assertion
       forbids a shadow read while it is set, and a second one checks the
       copy against the request of the cycle before.
     - ``writer: stage_first_read_after_init``,
       ``sol_slot_writer_commit_chk`` (shadow_one_port,
       shadow_busy_of_request), mutant M050 (``writer_layout``)
     - make ci
   * - W2
     - minor
     - ERR_INJECT is armed and the next commit writes no shadow word (a
       skipped operation, a CHECK that corrects nothing). A report of the
       injection as used would leave no flipped word.
     - No change to the RTL. The injection is consumed only by a gated write
       request, as before, and the plan now states it. The interface
       specification already ties the report to a write.
     - ``writer: stage_inject_waits_for_write``
     - make ci
   * - W3
     - minor
     - A pair at rows 3 and 4 would span two quads, so one staged quad
       address and one quad compare would miss row 4.
     - None needed. The capture aligns every group to its width and the
       checker asserts aligned engine operations, so no group crosses a
       quad. The plan now states it.
     - ``writer: stage_pairs_back_to_back``, ``sol_slot_writer_chk``
       (op_aligned)
     - make ci
   * - W4
     - minor
     - Four WRITEs ahead of a CHECK of another word hold it in the read
       stage for 4 cycles, while the plan claimed that only dependent reads
       lose a cycle, and gave the wrong reason for the MOVE pace.
     - The plan states the read-stage wait of up to 4 cycles and gives two
       port cycles per MOVE as the reason for the pace. The proof bound from
       capture to the data write grows from 12 to 13 cycles with it.
     - ``writer: stage_read_wait_bound``, ``writer: move_chain_throughput``,
       ``fv_writer``, ``make formal``, task ``writer_order``
       (writer_effect_bound)
     - make ci, make formal

The failing case of W1 cannot occur in the RTL as built. The first
operation is taken in the cycle after the last quad's request, while the
stage writes that quad, but its read issues from the read stage one cycle
later, when the port is free. A busy copy that skips the sweep (mutant
M050) therefore passed the writer_layout set and the one-port assertion. We
kept the fix as a margin against a shorter capture path, and
shadow_busy_of_request is the check that kills M050.

Refresh queue and freeze order review
-------------------------------------

Three places where release 1.0 departed from the interface specification
were fixed by changing the specification's rules and then the RTL: one
ordered refresh queue for the lookups' associated-data errors, the freeze
ahead of every state check, and the commit order at the sequence wrap. A
reviewer who got the requirements and the changed sections of the
interface specification worked cases through them (Q1 to Q8). The review
came after the RTL of the three fixes, and no finding changed that RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 8 31 25 19 12

   * - id
     - severity
     - failing case
     - fix
     - covered by
     - runs in
   * - Q1
     - serious
     - A refresh repairs an entry whose associated data is uncorrectable.
       The rules gave no edge after the writer's take from which lookups
       see the repaired word, so a checker had to accept either answer
       for a window of any length.
     - A refresh taken at edge ``e`` that writes the entry is seen by every
       lookup accepted at ``e+32`` or later, and either word before that
       (Result).
     - ``top_refresh: refresh_repair_queue`` (every take, and the answers
       of the lookups from ``e+32`` on), model self-test
       ``test_refresh_take_bounds_window``
     - make ci, make regress (``top_refresh_release``)
   * - Q2
     - moderate
     - Under steady lookups of a failing entry, the lookups accepted
       between a take and the write of its refresh read the old word and
       request again after the taken request has left the queue, so each
       error takes two places and two repair turns, and a request of
       another slot can be dropped meanwhile.
     - None in the RTL. A second refresh writes the same word, and a
       dropped request is made again by the next lookup that wins the
       entry, so no error is lost. The rules now state the repeated
       request, and the README lists the cost.
     - ``top_refresh: refresh_repair_queue`` (the repeated requests of the
       lookups in the window, exactly)
     - make ci, make regress (``top_refresh_release``)
   * - Q3
     - moderate
     - An entry whose associated data and shadow word are both
       uncorrectable is requested again after every take. Each take counts
       in SHADOW_ERR_CNT and raises cause 2 again, and four such entries
       can hold every place, so refreshes of repairable entries are
       dropped until software rewrites them.
     - Fixed later by the lost marks and the poisoned word (Lost entry
       review below). A lost entry is counted once, and a poisoned word
       makes no request.
     - ``top_lost: lost_beside_repairable``,
       ``top_refresh: refresh_bad_shadow_uncorrectable``
     - make ci, make regress (``top_lost_release``,
       ``top_refresh_release``)
   * - Q4
     - moderate
     - Commits more than 2\ :sup:`31` lookups apart have no defined order
       modulo 2\ :sup:`32`, and no top-level test can reach the wrap in a
       CI run, because the sequence counter restarts at 0.
     - The order is stated for commits less than 2\ :sup:`31` lookups
       apart (5.3 s at one lookup per cycle), which the checker assumes. A
       test build starts the sequence counters 4,096 lookups below the
       wrap (define ``SOL_SEQ_START``), and updates, bank moves and repairs
       commit on both sides of it.
     - ``cmd: test_commit_order_wrap``, ``sol_cmd_chk`` (a_commit_order),
       ``top_seq_wrap: wrap_under_traffic``, ``top_seq_wrap:
       wrap_commit_numbers``, ``sol_bankmap_chk`` (a_stamp_order)
     - make ci, make regress (``top_seq_wrap_release``)
   * - Q5
     - minor
     - No edge was named for the clear of a WC counter, so two drops near a
       clearing write of REFRESH_DROP_CNT could be read as 0 or 2.
     - The clear takes effect at an edge after the W transfer and no later
       than the B transfer, and events between the two can fall on either
       side (Registers). The block's own edge is checked only in the unit.
     - ``csr: counters`` (clearing writes and events in one cycle)
     - make ci
   * - Q6
     - minor
     - A refresh that uses an armed ERR_INJECT field plants a fault in the
       entry it repairs, against the rule that lookups after the refresh
       get the correct value, and a refresh that writes nothing had no
       stated effect on the field.
     - The rules state both: a refresh that uses an armed field plants it
       again, and one that writes nothing leaves the fields armed.
     - ``top_lost: lost_armed_refresh`` (a poisoning refresh and a
       repairing one with armed fields, lookups before and after)
     - make ci, make regress (``top_lost_release``)
   * - Q7
     - minor
     - Reset dropped lookups and commands in flight, but the rules said
       nothing of refresh requests in the queue.
     - Reset drops every request in the queue (Result).
     - ``adram: test_reset_mid_traffic``
     - make ci
   * - Q8
     - minor
     - A BANK_MOVE of a bank within a frozen table neither joins nor
       leaves it by the wording, so its refusal was not stated.
     - The rules now refuse such a move as frozen too (Frozen tables),
       as the command unit already did.
     - ``top_frozen_order: frozen_rank_change``
     - make ci, make regress (``top_frozen_order_release``)

Lost entry review
-----------------

An entry whose shadow word is uncorrectable used to ask for a refresh after
every lookup that won it with an associated-data error, and each take
counted again, so four such entries could hold every place of the refresh
queue (Q3). The changed rules (interface specification, Lost entries) add a
lost mark per row and a poison bit in the associated-data word. A reviewer
who got the requirements, the changed sections of the interface
specification and the architecture note worked cases through them before
the writer's RTL was written (P1 to P12). Q3 and Q6 above are closed by
this change, and Q4 and Q8 by new tests named in their rows.

.. list-table::
   :header-rows: 1
   :widths: 5 8 31 25 19 12

   * - id
     - severity
     - failing case
     - fix
     - covered by
     - runs in
   * - P1
     - serious
     - The shadow sweep finds the shadow word of an R4 route lost, and a
       single bit of its associated data flips later. Lookups still
       correct the word and answer right, but the refresh they ask for
       meets the lost shadow word and writes the word poisoned, so every
       later lookup gets an error flag.
     - A refresh poisons only for a request of the parity scrub or of a
       lookup that saw the word uncorrectable. The queue keeps that flag
       with each place, and a merged request can set it. A refresh asked
       for only by correcting lookups writes nothing, and those lookups
       keep asking (README, Known issues).
     - ``top_lost: lost_every_finder``, ``top_refresh:
       refresh_queue_order`` (correctable lost entries keep requesting),
       ``adram: test_refresh_poison_merge``,
       ``adram: test_refresh_poison_head_taken``
     - make ci, make regress (``top_lost_release``)
   * - P2
     - serious
     - A quad of four R4 routes has two lost rows. One sweep find marks
       both, counts one and captures only the first, so the second route
       is never reported.
     - A find marks the rows of the first entry of its group that has an
       unmarked bad row, at the width of the bank's table, and leaves the
       other entries for later finds.
     - ``writer: lost_quad_two_bad_rows``, ``top_lost: lost_every_finder``
     - make ci
   * - P3
     - moderate
     - The 256-cycle bound for a repairable entry beside lost ones held for
       any lookup order, which includes orders that never win the entry
       again, and the documents named two repair ports in one place and
       three in another.
     - The bound needs the entry won at least once in every eight
       lookups. The architecture note names the three repair ports and
       their round.
     - ``top_lost: lost_beside_repairable``
     - make ci, make regress (``top_lost_release``)
   * - P4
     - moderate
     - A delete whose restore hop is skipped on a lost source reports the
       slot in the detail, while the completion table allowed a detail
       only for SHADOW_ERROR and MALFORMED.
     - The detail row names the skipped hop's slot for an OK ROUTE_DELETE.
     - ``top_route_repair: shadow_error_on_restore_hop``
     - make ci
   * - P5
     - moderate
     - A quad with one lost row and one correctable row is written back by
       no shadow fix, so the correctable row waits for a second upset.
     - A shadow fix writes back the corrected words and leaves only the
       uncorrectable ones.
     - ``writer: shadow_fix_whole_quad``
     - make ci
   * - P6
     - moderate
     - The recovery by a rewrite of the same key assumed that software
       knows which route or rule holds a slot of a managed table.
     - Software that cannot tell rewrites every route of the table or
       replaces every live rule (Lost entries).
     - wording only
     - none
   * - P7
     - minor
     - A poisoned route winner beside a failing ACL winner left open
       whether the error counters rise by one or two and which slot is
       captured.
     - Only code errors count and capture, and the route slot is kept only
       for a route code error. The error flags name poisoned words.
     - ``adram: test_poisoned_both_sides``
     - make ci
   * - P8
     - minor
     - The shadow write stage still listed AD_WRITE among the shadow
       reads.
     - AD_WRITE carries the whole entry and reads no shadow word.
     - ``writer: lost_rewrite_restores_group``, ``top_lost: lost_rewrites``
     - make ci
   * - P9
     - minor
     - After a poisoning refresh a rewrite commits within the take + 32
       window, and the window rule read literally let later lookups see
       the poisoned word.
     - The window ends early when a later write of the entry commits.
     - ``top_lost: lost_rewrites``
     - make ci
   * - P10
     - minor
     - A field of ERR_INJECT armed while a poisoning refresh and a command
       write both wait can be used by either, and no rule said which.
     - Either may use it, whichever the writer executes first (Meeting
       points).
     - ``top_lost: lost_armed_refresh``
     - make ci
   * - P11
     - minor
     - An ACL insert with two lost move sources could count one or two
       finds.
     - The detail names the first failing source, and checks already
       issued still run and count.
     - ``top_lost: lost_chain_moves``
     - make ci
   * - P12
     - minor
     - A free row whose shadow word is lost is counted and captured as if
       it held an entry.
     - Stated as such. The row is written with good data when the table
       uses it again.
     - wording only
     - none

Per-entry counter review
------------------------

Release 1.1 counts packets and bytes per entry (interface specification,
Per-entry counters; architecture note, Counter unit). The plan was reviewed
twice before the counter RTL was written. The first reviewer got the
requirements, the plan of the architecture note and the released
specification and found K1 to K5, which the plan already carried when the
specification was written. A second, fresh reviewer got the requirements,
the counter sections of the specification and the unit plan and found L1 to
L6. The fixes of L1 to L6 went into the specification and the unit plan
before the unit's first commit, and into its RTL in the commit after it.

.. list-table::
   :header-rows: 1
   :widths: 5 8 31 25 19 12

   * - id
     - severity
     - failing case
     - fix
     - covered by
     - runs in
   * - K1
     - serious
     - Counter 7 takes an update every cycle. A clear of the whole kind sets
       every zero flag while the updates of the five lookups before it are
       still in flight. One of them writes back its old sum and clears the
       flag, and the next lookup bypasses another older sum, so the clear
       is lost. A read with clear that zeroes the sums in flight only at
       its own add stage counts an older write-back twice.
     - A clear acts in the cycle it enters the pipe. Every older update of
       its counter (of every counter, for a clear of the kind) still in
       flight writes zero and stops being a bypass source, and only the
       clearing read's own bypass sees their sums.
     - ``top_counters: counters_clear_sweep`` (a read with clear and a
       clear of the kind at 16 consecutive offsets against a hot flow),
       ``stats: test_clear_meets_updates``, the counter proofs
       ``stats_exact`` and ``stats_boundary`` (bounded at 13 and 30
       cycles) and the checker of every simulation of the unit
     - make ci
   * - K2
     - moderate
     - A SLOT_WRITE invalidates a raw entry with counter 9 at commit N and
       its completion leaves about two cycles later. A read with clear
       issued then lands before the update of lookup N-1 reaches the
       counter, so that packet lands after the clear and a reused id 9
       starts at 1. A route rewrite that changes the id fails alike.
     - A host read waits until its boundary is at or past the commit
       sequence of every completion that has left (interface
       specification, Per-entry counters, Host reads).
     - ``top_counters: counters_after_completion``, ``top_seq_wrap``
       (counter reads across the wrap)
     - make ci
   * - K3
     - moderate
     - The compact build scales the counters to 512 per kind while rule ids
       stay 12 bits, so ACL_INSERT of rule 1000 must either fail or
       truncate silently. Sizing the layout build's ACL counters at 4,096
       would more than double its area.
     - Ids are 12 bits in every build. A smaller build keeps one counter
       per row and uses the low bits of the id, and ids that differ above
       them share a counter.
     - ``top_counters: counters_alias``, ``top_counters_layout``,
       ``top_counter_regs: counter_command_bits``
     - make ci
   * - K4
     - moderate
     - Rules 5 and 6 of one ACL class both match flow F. An unrelated
       insert shifts the class and F's winner changes from 5 to 6 with the
       same action. A model that does not place rules cannot predict
       either counter.
     - Which tied rule counts is free, as for the result. The result's
       TUSER carries both winners' counter ids, so the checker checks that
       the choice is allowed and counts along with it.
     - ``top_counters: counters_acl_tie``
     - make ci
   * - K5
     - moderate
     - A double upset in copy 1 of counter 9 with copy 2 intact. The next
       update restarts the counter from its increment and overwrites the
       good copy. A read with clear that finds copy 2 uncorrectable
       discards the good count in copy 1.
     - An update also reads copy 2 whenever no host read uses it and
       restarts only when every copy it read fails. A host read that finds
       its copy uncorrectable reports the error and clears nothing.
     - ``top_counter_errors`` (one and two flips in each copy and both,
       found by updates, the walk and host reads), ``stats:
       test_injected_errors``
     - make ci
   * - L1
     - serious
     - The hold compared a read's boundary with the commit sequence of the
       last completion by the sign of their difference, and nothing
       retired that number. After 2^31 lookups with no command the old
       number looks ahead and every read waits about 5 s more, or for ever
       when traffic stops. A build with a shifted sequence start hung its
       first read after reset alike.
     - The unit keeps a completion as pending only while it is ahead of
       the boundary, then forgets it, and a read waits only for the
       target it captured on arrival.
     - ``stats_wrap`` (sequence start 40 below the wrap), ``top_seq_wrap``
     - make ci
   * - L2
     - moderate
     - In a cycle with a host read the update or the walk read copy 1
       only. The walk meeting a read with clear of the same counter, whose
       copy 1 held a double error, restarted the counter at zero and
       discarded the good word that the read had just taken from copy 2.
     - The walk yields to host reads of its kind, and an update of the
       counter that the host reads in the same cycle takes the host's word
       as its second copy. An update of another counter in a host cycle
       still reads copy 1 only (specification).
     - ``top_counter_errors: counter_errors_seen_by_host_reads``,
       ``stats: test_injected_errors``
     - make ci
   * - L3
     - moderate
     - With a lookup in every cycle and a catch-all entry of the kind the
       refresh walk never runs, so cold counters are not scrubbed and an
       armed ``ERR_INJECT[6:5]`` for a cold counter stays armed.
     - Stated in the specification. At the router's line rate one cycle
       in four is free, and a stream that wins in every cycle stops the
       walk until it ends. No hardware change.
     - ``top_counter_errors: counter_errors_under_traffic`` (exact counts
       with the walk stopped by a hot stream)
     - make ci
   * - L4
     - minor
     - A clear setting a zero flag and a write-back clearing it in one
       cycle left the winner to the coding, and the usual order lost the
       clear, so a second read with clear counted the same lookups again.
     - A flag set by a clear wins over a write-back's flag clear, an
       update in its write cycle counts as written, and one definition of
       an update in flight serves both the kill and the read's source.
     - ``stats: test_clear_meets_updates`` (a clear beside an update at
       every stage, the write stage included), ``stats_exact``
     - make ci
   * - L5
     - minor
     - Both kinds can find an uncorrectable word in one cycle, and the
       specification gave CNT_ERR_CNT and CNT_ERR_SLOT no rule for it.
     - CNT_ERR_CNT counts two and CNT_ERR_SLOT keeps the route kind, as
       for the associated-data errors.
     - ``csr: counters`` (both pulses in one cycle, with and without a
       clearing write)
     - make ci
   * - L6
     - minor
     - An ERR_INJECT or CNT_SEL write in the cycle that a counter write
       uses the armed field had no stated outcome.
     - The arming write wins, and the used field targets the counter
       selected before the write (Meeting points).
     - ``csr: err_inject`` (an arming write at every offset around a
       counter unit use)
     - make ci

Register read review
--------------------

A read of VALID_COUNT during a command returned the slot writer's live
count, which moves at every bank write, so a BANK_MOVE with slides or a
delete ripple showed counts that belong to no command boundary (interface
specification, Meeting points). The plan of the fix keeps settled copies of
the bank map, the valid counts and the table modes in the register unit,
loaded only while STATUS[1] is clear, with checker assertions on when the
live state may change. A fresh reviewer got the requirements and that plan
and found H1 to H6 before the RTL was merged.

.. list-table::
   :header-rows: 1
   :widths: 5 8 31 25 19 12

   * - id
     - severity
     - failing case
     - fix
     - covered by
     - runs in
   * - H1
     - none in the block
     - The plan did not say that a second command cannot be accepted
       while one executes. With a command queue, STATUS[1] would fall at
       the first completion while the second command runs, and its slides
       would show.
     - Not a fault of the block: ``s_axis_cmd_tready`` is low from the
       cycle after a last beat until the completion is queued, so the next
       last beat is accepted one edge after it at the earliest
       (Commands, Stream and acceptance).
     - ``top_state_reads: route_update_reads`` (commands back to back)
     - make ci
   * - H2
     - moderate
     - The checker tested that the live state holds only where STATUS[1]
       was clear in two samples in a row. A command effect that landed at
       the rise of the next command's STATUS[1], or a cycle after it, would
       leave the settled copy stale for the whole next command, and no
       assertion would fire.
     - The checker now asserts when the live state may change: the map
       and the modes only at an edge after a cycle with STATUS[1] set
       (``a_map_change``, ``a_modes_change``), and a valid count only after
       eight such cycles in a row (``a_count_change``), one fewer than the
       earliest count change of a command, a SLOT_WRITE. A late effect in
       the first cycles of the next command now fires.
     - ``a_map_change``, ``a_modes_change`` and ``a_count_change`` in
       every top-level set, ``top_state_reads: back_to_back_reads``
       (SLOT_WRITE, ROUTE_DELETE with moves and ACL_INSERT with moves,
       each followed by a one-beat command taken at the first edge that
       tready allows)
     - make ci
   * - H3
     - minor
     - An assertion that the copy holds while STATUS[1] is set fires at
       the first edge of a command that follows a completion by one
       cycle, because the copy loads there correctly.
     - The hold and load assertions are written on the STATUS[1] of the
       cycle before (``a_settled_hold``, ``a_settled_load``).
     - ``csr: settled_state`` (streams of reads across both edges of
       STATUS[1])
     - make ci
   * - H4
     - minor
     - A reset in mid-command leaves valid rows in the array while the
       counts reset to 0. If the initialization clear moved the counts by
       the rows it removes, they would wrap.
     - The initialization writes do not move the counts (they count only
       command, repair and refresh writes), and a checker assertion holds
       the counts at 0 until the initialization has finished.
     - ``csr: settled_state`` (first read after a reset across a
       command), ``a_count_init``
     - make ci
   * - H5
     - none in the block
     - A scrub that found an uncorrectable shadow word between commands
       would move the state outside a command if it froze the table or
       invalidated the entry.
     - The sweep writes nothing for such a word and freezes nothing
       (Scrub, Lost entries), so the live state holds.
     - the change-timing assertions in every top-level set with the scrub
       on
     - make ci
   * - H6
     - minor
     - Two reads in a row during a command, one before and one after its
       completion, give counts of two different prefixes, which the rule
       allowed without saying so.
     - Meeting points: each read takes its own prefix, and a later read
       never takes a shorter one.
     - ``top_state_reads`` (no read returns to the state before once the
       state after was read)
     - make ci
