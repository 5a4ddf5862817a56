Ordering model
==============

The slot writer is the only unit that writes the banks, the associated-data
RAMs, the shadow store and the hit bits. It takes slot operations from the
active engine and from the scrub, runs them in issue order, each reading the
shadow store only after every older write to the same words, and stamps each
bank write with the sequence number of the first lookup that searches after
it. The lookup pipe reads the same state at three points (the bank in the
search stage, the associated-data word and the hit bit three cycles later), so
the writer delays its associated-data write and its hit operation by
``AD_WRITE_DELAY`` (4) cycles behind the bank write.

We checked these rules with two Murphi models in ``dv/murphi/`` before the
writer RTL was written. Both run under rumur at the smallest size at which
requests collide, which is one bank of four rows with two or three entries.

Models
------

``writer_msgs.m`` covers the messages between the engine, the writer, the
scrub and the host:

- The host sends an insert or a delete when the engine is idle and takes
  completions in order.
- The engine turns each command into slot operations. An insert checks its
  move sources, moves one or two entries down the chain and writes the new
  entry. A delete checks its ripple sources, invalidates the entry and
  ripples the hole back to the pool.
- The writer has an operation queue and a response queue, two deep each, and
  a shadow store with an error state per word (clean, correctable,
  uncorrectable).
- The scrub sends a REFRESH or a SHADOW_FIX for any row at any time, one at a
  time, and the writer serves it between two engine operations.
- Three keys are used, as a scalarset.

Every receive checks that the receiver expects the message, and anything else
is an error. The model checks that no entry is lost or duplicated except the
one being copied, that every non-commit write lands on a free or
already-copied row, that the shadow store equals the bank wherever its word is
not uncorrectable, that a failed command made no write, that the engine's
placement equals the bank when it is idle, and that no state deadlocks. The
liveness property requires that from every state the engine can return to
idle with nothing outstanding.

Faults follow a single-upset model. One error of either kind can land in a
shadow word while no command runs, and one single-bit upset can land in any
word at any time.

``lookup_pipe.m`` steps the pipe one clock at a time. It holds the bank rows,
the shadow words, the associated-data words, the hit bits, the three lookup
stages between search and associated-data read, and the writer's four-deep
delay line. Rows 0 and 1 start with routes a and b, and rows 2 and 3 are the
pool. Route q lies inside a, and a lies inside b. Key 0 matches q, a and b,
key 1 matches a and b, and key 2 matches b only. The writer runs one script:

.. list-table::
   :header-rows: 1

   * - step
     - operation
     - hit operation
   * - 0
     - MOVE b, row 1 to row 2
     - CLEAR row 2
   * - 1
     - MOVE a, row 0 to row 1
     - MERGE row 1 into row 2
   * - 2
     - WRITE q to row 0 (commit of the insert)
     - MERGE row 0 into row 1
   * - 3
     - INVALIDATE row 0 (commit of the delete)
     - CLEAR row 0
   * - 4
     - MOVE a, row 1 to row 0
     - CLEAR row 0
   * - 5
     - MOVE b, row 2 to row 1
     - MERGE row 1 into row 0
   * - 6
     - INVALIDATE row 2
     - MERGE row 2 into row 1

In every cycle a lookup with any key or a bubble can enter the search stage,
and the writer can idle, run its next step or run a pending scrub operation.
One scrub refresh of any row and one shadow bit flip can happen at any time.
The scrub turns a flipped word into a SHADOW_FIX request.

The model checks every lookup twice. At the search the winning row must hold
the route that the reference table gives for the key, and at the
associated-data read the word must be that route's next hop. The reference
table holds only which routes are present and changes at the end of the commit
write's cycle, which is the same as choosing the state by the lookup's
sequence number against the command's stamp. With nothing in flight, a row
holds a hit bit exactly when its route has won a lookup, and a free row holds
none. The shadow store must equal the bank in every cycle.

Each model has constants named ``NAIVE_*`` that turn one rule back into the
obvious simpler design. Each one is off in the checked-in files.

Running the models
------------------

``make model`` builds each model with rumur, compiles the generated C with
``cc -O2 -mcx16`` and runs it. It then runs each naive variant (its constant
set to true in a copy under ``build/``) and requires a counterexample. The
target runs outside CI. The figures below are from ``make model`` on commit
ef366c8 with rumur 2025.02.02, pinned to two cores. The models have not
changed since. The run of release 1.0 on commit daa4bec gave the same
state and rule counts for both models, and a counterexample from every
naive variant after a different number of states.

.. list-table::
   :header-rows: 1

   * - model
     - result
     - as printed by rumur
   * - ``writer_msgs.m``
     - no error
     - 69940 states, 276209 rules fired in 3s
   * - ``lookup_pipe.m``
     - no error
     - 1852668 states, 18878568 rules fired in 88s
   * - ``writer_msgs.m`` with ``NAIVE_CHECK``
     - counterexample
     - 2150 states, 5092 rules fired in 0s
   * - ``lookup_pipe.m`` with ``NAIVE_AD_DELAY``
     - counterexample
     - 36498 states, 80646 rules fired in 0s
   * - ``lookup_pipe.m`` with ``NAIVE_HIT_ORDER``
     - counterexample
     - 52268 states, 123072 rules fired in 1s
   * - ``lookup_pipe.m`` with ``NAIVE_HIT_COPY``
     - counterexample
     - 59109 states, 164423 rules fired in 1s
   * - ``lookup_pipe.m`` with ``NAIVE_SCRUB_FIX``
     - counterexample
     - 15537 states, 27580 rules fired in 0s

The verifier is multithreaded, so the counts of a failing run and the
printed trace can differ from run to run. The passing counts do not change.

Decisions
---------

We had to settle these points to write the models, and the specification
takes them over:

- A hit operation of the writer lands before a lookup's hit set on the same
  row in the same cycle, as the associated-data bypass does for data.
- The hit MERGE of a retired row is carried by the write that retires it (the
  MOVE, WRITE or INVALIDATE that overwrites the old row), and a write into a
  free row clears that row's bit. The clear is harmless because no lookup
  before the write's stamp can have matched a free row.
- A CHECK that corrects a single-bit error writes the corrected word back, so a
  checked source can take one more upset before its move.
- The engine issues a command's first write only after every CHECK response
  has come back clean.
- A delete checks its ripple sources before the invalidation, so a failed
  delete leaves the entry in place and reports the shadow error.
- A REFRESH or SHADOW_FIX of an uncorrectable word writes nothing and reports
  the row.
- A REFRESH rewrites the associated-data word with the same delay as every
  other associated-data write and carries no hit operation.
- A lookup's answer is the next hop and the route that won, not the physical
  row, because an entry that a chain moves keeps its answer while its row
  changes.

Counterexamples
---------------

Each case below uses the table and script of ``lookup_pipe.m``. As routes,
a is a /16, b the /8 that holds it and q a /24 inside a. Key 0 is an address
inside q, key 1 one inside a but outside q, and key 2 one inside b only.
Cycle T1 is the bank-write cycle of step 1 and T2 that of step 2. Each case
passes with the rules above and fails with the naive rule. The last column
names the test that runs the case on the RTL, as ``set: test``.

.. list-table::
   :header-rows: 1

   * - naive rule
     - writes
     - lookup
     - expected
     - seen with the naive rule
     - test
   * - AD and hit writes delayed by 3
     - step 0 in T1-2, step 1 in T1
     - key 2 searches in T1
     - b's next hop
     - a's next hop, because a's word lands at T1+3 and the bypass returns it
     - ``top_latency: commit_alignment``,
       ``writer: stamp_against_search_collisions``
   * - lookup hit set before the writer's hit operation
     - steps 0, 1, 2 in consecutive cycles
     - key 0 searches in T2+1
     - q's hit bit set after T2+4
     - q's row has no hit bit, because the MERGE at T2+4 moved the fresh bit
       to a's row
     - ``csr: hit_ordering``
   * - hit bit copied at the MOVE
     - step 0 in T1-1, step 1 in T1
     - key 2 searches in T1
     - b's hit bit set on row 2
     - row 2 clear, because the hit set on row 1 at T1+3 comes after b's bit
       was copied to row 2 in that cycle, and a's bit overwrites row 1 at T1+4
     - ``csr: hit_ordering``
   * - scrub writes back a corrected shadow word itself
     - steps 0, 1, then a single-bit error in the shadow word of row 0, then
       step 2 in T2, then a refresh of row 0 in T2+1
     - key 0 searches in T2+2
     - q's next hop
     - a's next hop, because the scrub read row 0 before T2 and wrote corrected
       a back after q, and the refresh copied it into the bank
     - ``writer: shadow_fix_racing_move``

The model with ``NAIVE_SCRUB_FIX`` stops earlier than the last case, at the
write-back, on the shadow check. With that check removed it reaches the
wrong next hop above.

``writer_msgs.m`` with ``NAIVE_CHECK`` gives this sequence:

#. Key k1 is inserted into the empty table at row 0.
#. A single-bit error lands in the shadow word of row 0 while no command
   runs.
#. Key k2 is inserted above k1. The CHECK of row 0 corrects the read and
   passes, and the word keeps its error.
#. A second upset in the same word makes it uncorrectable.
#. MOVE row 0 to row 1 finds the source uncorrectable after its check. When
   this source belongs to the second move of a chain, the first move has
   already been written, which leaves one entry duplicated and untracked.

The writer testbench runs this sequence with the rule in place
(``writer: check_writes_back_corrected_source``). A source with one flipped
bit is checked, a second single-bit upset lands before its MOVE, and the
MOVE succeeds because the CHECK wrote the corrected word back. Two upsets of
one word between its CHECK and its MOVE are outside the single-upset model.
The design freezes the table in that case (Solstice-TCAM interface
specification, Frozen tables), and the ``top_bankmove_errors`` tests cover
it.

What the models leave out
-------------------------

``writer_msgs.m`` leaves out:

- placement beyond one chain above the pool, so there is no insert below the
  pool, no rebalancing and no full table
- AD_WRITE, hit operations, lookups and sequence numbers
- bank parity errors, for which a refresh of any row at any time stands in
- two upsets in one word within one command
- fairness of the arbiter, because the liveness property only asks that a
  quiet state stays reachable

``lookup_pipe.m`` leaves out:

- any command other than the fixed script, which runs once
- more than one refresh and one shadow bit flip per run
- the stages before the search and after the associated-data read
- SECDED on associated data and the refresh that a corrected lookup read
  requests
- HIT_QUERY and the HIT register clear
- bank parity errors, wide entries, more than one bank and the bank-map
  switch

We cut ``lookup_pipe.m`` down to a single pass of the script and one refresh
because the first version, which repeated the script and allowed a refresh in
any cycle, had reached 23 million states after ten minutes without finishing.
