Design review
=============

The plan was reviewed three times by reviewers who had no part in it and
got only the requirements and the plan. The first review covered the
original architecture (R1 to R11) and a second one the same plan again (S1
to S5). The third covered the changes made while the specification was
written (D1 to D10). The ordering model (ordering_model.rst) found the cases
M1 to M5. Every finding below was checked against the plan, and the plan now
carries its fix or the reason for none.

Tests are named as ``test set: test`` from ``dv/tests.mk``. "Waits for" names
a unit that is not built yet; its test is listed in the README's known
issues.

Architecture
------------

.. list-table::
   :header-rows: 1
   :widths: 5 9 36 28 22

   * - id
     - severity
     - failing case
     - fix
     - covered by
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
   * - R2
     - serious
     - An empty bank at the pool's edge leaves a managed table while the pool
       bound still names it, or joins outside the stored bounds.
     - BANK_MOVE recomputes pool and class bounds through the new map.
     - Waits for the placement engines. Today BANK_MOVE takes only empty
       banks and no table can be managed.
   * - R3
     - serious
     - A move chain stops halfway on an uncorrectable shadow source and
       leaves an entry duplicated.
     - Every move source is checked before the first write (CHECK), and a
       corrected source is written back (M5).
     - ``writer: injected_shadow_errors``, ``make model`` (M5); the chain
       itself waits for the engines
   * - R4
     - serious
     - A reset with live ACL rules leaves the rule map valid, so a later
       insert rewrites an unowned slot.
     - The initialization clears every bank row and shadow word (1,024
       cycles at full size), and the rule map with them.
     - ``top_reset: reset_in_traffic``, ``writer: init_sweep_and_no_early_service``;
       the rule map waits for the ACL engine
   * - R5
     - serious
     - SLOT_WRITE into an empty bank and BANK_MOVE of that bank, both checked
       at intake, hand a managed table a foreign row.
     - Intake checks the format only. Mode, ownership, valid counts and
       presence are checked at dispatch.
     - ``top_errors: malformed`` (both orders)
   * - R6
     - serious
     - A burst of commands measured from its own acceptance misses the
       commit target.
     - The last beat is accepted only when the previous command is done, so
       acceptance starts execution.
     - ``cmd: test_busy_holds_last_beat``; the latency targets wait for the
       engines
   * - R7
     - moderate
     - The old copy of a moved entry keeps winning, so a hit bit copied at
       the move misses those hits.
     - The retiring write carries the copy's slot and merges the retired
       bit into it.
     - ``csr`` unit test, ``make model`` (M3)
   * - R8
     - serious
     - Deleting P8 then P16 leaves P28 over the distance bound.
     - The engine restores the bound after the ripple.
     - Waits for the route engine (see S2)
   * - R9
     - moderate
     - An update of a present route in a full table fails TABLE_FULL.
     - Presence is decided before free space.
     - Waits for the engines
   * - R10
     - moderate
     - Sixteen profiles as a RAM would need a second read port.
     - The profile table is configuration flops read once per lookup.
     - ``keybld: test_profile_change_at_read``, ``top_tables: keys``
   * - R11
     - moderate
     - A load mux on every stored bit adds about 655,000 cells.
     - Rows are written through per-row clock gates.
     - ``tcam_bank`` tests, ``make synth``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 9 36 28 22

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - S1
     - serious
     - The scrub reads a shadow word with a flipped bit, a move writes
       another entry there, and the scrub's write-back restores the stale
       entry over it.
     - A shadow correction is one writer operation (SHADOW_FIX). The scrub
       passes only the address.
     - ``writer: shadow_fix_racing_move``, ``make model`` (M4)
   * - S2
     - serious
     - Deleting a /8 and then a /12 above 256 separate chains leaves every
       /28 over the distance bound, so restoring it needs at least 256 moves
       against a chain-length bound of about five.
     - None yet. The requirements ask for both bounds, and they conflict.
     - Known issue, waits for the route engine and a decision on the
       requirements
   * - S3
     - moderate
     - Software cannot tell which route or rule a hit bit belongs to, and a
       scan races with moves.
     - HIT_QUERY reads and optionally clears one entry's bit in order with
       commands.
     - ``top_errors: hit_bits`` (raw form); the key and rule-id forms wait
       for the engines
   * - S4
     - moderate
     - An uncorrectable associated-data word is never repaired although the
       shadow copy is good.
     - Every error seen by a lookup queues a refresh.
     - ``top_errors: ad_errors``
   * - S5
     - serious
     - Dropping a result while TREADY is low breaks the AXI4-Stream rule
       that TVALID holds until taken.
     - The result stream has no TREADY, and the receiver takes every result.
     - ``top_latency: fixed_latency``

Specification changes
---------------------

.. list-table::
   :header-rows: 1
   :widths: 5 9 36 28 22

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - D1
     - serious
     - A command of eight beats fills the seven-beat buffer and hangs the
       command port.
     - Beats past the seventh are accepted and dropped until TLAST, and the
       command fails with reason 2.
     - ``cmd: test_beat_counts``, ``top_errors: malformed``
   * - D2
     - moderate
     - HIT_QUERY without a bank write had no defined boundary and could miss
       an earlier lookup's set.
     - Every operation has a stamp cycle, and its hit-bit and
       associated-data work trails it by ``AD_WRITE_DELAY``.
     - ``top_errors: hit_bits``, ``writer: every_operation``
   * - D3
     - moderate
     - One bad word seen by a burst of lookups queues a refresh per lookup.
     - Repeated requests for a waiting slot are merged.
     - ``adram: test_repeated_failures_merge``
   * - D4
     - moderate
     - A refresh from an uncorrectable shadow word had no outcome.
     - It writes nothing and reports the word.
     - ``writer: injected_shadow_errors``
   * - D5
     - moderate
     - The profile and comparator read points were not stated at the ports.
     - Stated by acceptance edge against the W and B transfers.
     - ``keybld: test_profile_change_at_read``, ``top_tables: keys``
   * - D6
     - moderate
     - The HIT register clear was defined in internal cycles.
     - Stated by acceptance edge against the W and B transfers.
     - ``csr`` unit test
   * - D7
     - minor
     - The result timing read as 17 edges.
     - The result is transferred 16 edges after its request.
     - ``top_latency: fixed_latency``
   * - D8
     - minor
     - Command TREADY depended on TLAST through logic, a port-to-port path.
     - TREADY is a register, high only while idle.
     - ``cmd`` acceptance check in every cycle
   * - D9
     - minor
     - "RC" read as clear on read.
     - Access type WC: any write clears, reads never do.
     - ``top_regs: registers``
   * - D10
     - minor
     - The refresh wait bound left out the shadow-fix turn.
     - A refresh waits at most eight command operations while a command
       runs.
     - ``writer: arbiter_bound_under_stream``

Ordering model
--------------

.. list-table::
   :header-rows: 1
   :widths: 5 9 36 28 22

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - M1
     - serious
     - With an associated-data delay of 3, a lookup that searched the moved
       entry's old row reads the next entry's word.
     - ``AD_WRITE_DELAY`` is the search-to-read distance plus one.
     - ``make model``, ``top_latency: commit_alignment``
   * - M2
     - serious
     - A lookup set applied before the writer's merge in the same cycle
       moves the new entry's hit onto the old one.
     - The writer's hit operation applies first.
     - ``make model``, ``csr`` unit test
   * - M3
     - moderate
     - A hit bit copied at the move loses hits of the old copy.
     - Merge at retirement (R7).
     - ``make model``, ``csr`` unit test
   * - M4
     - serious
     - The scrub's own write-back (S1).
     - SHADOW_FIX.
     - ``make model``, ``writer: shadow_fix_racing_move``
   * - M5
     - serious
     - A CHECK passes a word with one flipped bit, a second upset follows
       before the move, and the chain stops halfway.
     - A CHECK writes a corrected word back.
     - ``make model``, ``writer`` CHECK tests

ACL engine
----------

.. list-table::
   :header-rows: 1
   :widths: 5 9 36 28 22

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - E1
     - serious
     - An insert into class 31 with nothing between it and the pool wrote at
       the old first position of class 32 and overwrote a live rule.
     - The new rule goes to the old end of its class plus one (upper half)
       or the old start minus one (lower half), kept as class boundaries.
     - ``plo`` unit tests (classes 31 and 32)
   * - E2
     - serious
     - With a refresh after every writer operation the worst insert commits
       near 535 cycles against 384.
     - While an engine command runs the writer grants at most one repair per
       eight engine operations.
     - ``plo_writer: test_latency_with_writer``,
       ``writer: arbiter_bound_under_stream``, ``top_acl_fill``
   * - E3
     - serious
     - A full managed ACL table cannot gain a bank without deleting its
       rules.
     - None yet: the splice and slide are not built.
     - Known issue
   * - E4
     - serious
     - BANK_MOVE of an empty bank within a managed table re-ranks the table
       under its stored positions.
     - Reason 16 refuses any bank move into, out of or within a managed table
       that holds entries.
     - ``cmd: test_reason_16`` cases
   * - E5
     - moderate
     - A second upset between a source's CHECK and its MOVE leaves the
       command with no defined outcome, and a word that stays uncorrectable
       blocks every insert below it.
     - None yet. A single upset is covered by the CHECK write-back (M5).
     - Known issue
   * - E6
     - moderate
     - The replace of a live rule differed from the interface's present-key
       rule.
     - The interface states that a replace rewrites value, mask and action
       at one commit and clears the hit bit.
     - ``plo`` unit tests, managed ACL top-level test
   * - E7
     - minor
     - A delete with no moves issued a second INVALIDATE.
     - The final INVALIDATE is issued only when there were moves.
     - ``plo`` unit tests

Placement model
---------------

The placement model (placement.rst) found these cases in the plan for the
route engine. Each is an expected failure in ``dv/placement``.

.. list-table::
   :header-rows: 1
   :widths: 5 9 36 28 22

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - P1
     - serious
     - S2 at small scale: after 14 inserts over a 5-bit space, deleting /0
       and then 0/1 needs 4 restore hops and 6 moves against a bound of 3.
     - None. The requirements' two bounds conflict.
     - ``dv/placement`` expected failure
   * - P2
     - serious
     - A new root inserted over several chains leaves it 3 members from the
       pool on a chain of 5, and an insert has no restore step.
     - None yet.
     - ``dv/placement`` expected failure
   * - P3
     - moderate
     - A restore hop that starts away from the pool needs its own ripple, 4
       moves against a bound of 3.
     - None yet.
     - ``dv/placement`` expected failure
   * - P4
     - minor
     - An ACL delete can move 32 entries, one more than an insert.
     - The CHECK set of a delete covers 32 sources, and the bound is stated
       per command type.
     - ``plo`` unit tests

Proofs
------

The proofs (``make formal``) found two faults in the writer's repair
arbiter, both fixed in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 9 36 28 22

   * - id
     - severity
     - failing case
     - fix
     - covered by
   * - F1
     - moderate
     - With the engine streaming and every repair port asking again after
       each grant, the shadow fix waited more than 24 engine operations.
     - The repair ports go round robin among themselves.
     - ``make formal`` (writer_repair_wait_ops)
   * - F2
     - serious
     - With the engine idle, a scrub refresh that asks again after every
       grant starved the shadow fix forever.
     - Round robin among the repair ports, and a repair and an engine
       operation take turns outside a command.
     - ``make formal`` (writer_repair_wait_quiet), ``fv_writer``
