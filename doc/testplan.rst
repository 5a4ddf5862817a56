Solstice-TCAM top-level test plan
=================================

The top-level tests drive ``sol_tcam_top`` through its five ports and
compare everything it returns with one transaction-level model. The model
and the tests are written from the interface specification alone. Where the
two disagree, the specification decides.

Testbench
---------

The testbench runs on cocotb. The stream and register drivers come from
cocotbext-axi, and the monitors are our own.

.. list-table::
   :header-rows: 1
   :widths: 24 26 50

   * - part
     - location
     - job
   * - reference model
     - ``dv/model/solmodel``
     - holds the raw tables, the rule sets of the managed ACL tables, bank
       map, hit bits, counters, registers and the faults planted for the
       scrub, and answers a lookup or predicts a completion from the state at
       a sequence number
   * - stimulus generator
     - ``dv/gen/solgen``
     - standard profiles and comparators, raw-table command streams, ACL rule
       sets with overlapping prefixes and port ranges, header vectors aimed
       at a given entry or rule
   * - environment
     - ``dv/top/tcam_env.py``
     - drivers, monitors, scoreboard, reset, register access
   * - refresh queue monitor
     - ``dv/top/refresh_monitor.py``
     - the refresh queue of the Result section, fed by the model's answers
       and checked at every take on the handshake between the
       associated-data unit and the writer
   * - cover points
     - ``dv/top/tcam_coverage.py``
     - cocotb-coverage points, written to ``coverage.xml`` in the run folder
   * - tests
     - ``dv/top/test_top_*.py``
     - one module per group below

``s_axis_req`` and ``s_axis_cmd`` are driven by stream sources, ``m_axis_cpl``
is taken by a stream sink with a pause generator, and ``s_axil`` by a lite
master. ``m_axis_res`` has no TREADY, so a plain monitor records every cycle
in which its TVALID is high. Every monitor samples at the falling edge of the
400 MHz clock, so a transfer belongs to the cycle whose closing edge takes it.

The scoreboard numbers each accepted request from the start value after
reset, which is 0 in every build but that of ``top_seq_wrap``, and the
numbers wrap at 2\ :sup:`32` as the block's do. Two numbers are compared by
the sign of their difference modulo 2\ :sup:`32`. The lists of the
testbench are indexed by the count of requests since reset instead. The
scoreboard evaluates lookups and commands strictly in sequence order. A command is applied to the
model at the ``commit_seq`` its completion reports, after every lookup below
that number. A lookup is evaluated once no outstanding command can commit at
or below its number, which holds when the oldest outstanding command was
accepted after the lookup's result left. Completions can therefore be held
back for long stretches without losing the alignment.

A managed ACL table is held as a set of rules with no placement. A lookup
may return the action of any matching rule of the best matching class, so the
generator gives every rule an action of its own and the result names the rule
that won, whose hit bit the model then sets. Where the specification leaves a
completion field open (whether a BANK_MOVE of a bank of a managed table with
rules fails with reason 12, or whether an ACL delete closes its own class's
hole with a move), the model takes the value seen if it is allowed.

The model counts the moves of an ACL update from class occupancy. An insert
into class ``c`` makes one move for every non-empty class between ``c`` and
the pool (classes ``c + 1`` to 31 above it, 32 to ``c - 1`` below it). A
delete makes the same count, plus one when its class still holds another
rule and the deleted one was not the rule next to the pool. The model keeps
no order inside a class, so it allows both counts in that case. The moves of
a route update and of a command that froze its table depend on the
placement. The model does not predict them, and the bank-write monitor
counts them instead.

The scrub runs on its own, so the model keeps every fault planted with
``ERR_INJECT`` as an open event until a read shows it found. A read may show
any set of open events as found, and must show every event whose sweep has run
for the bound since the fault was written. A read that only one set of events
explains settles those events.

The refresh queue is not visible at the ports. In ``top_refresh`` and
``top_lost`` the testbench watches the handshake between the
associated-data unit and the writer (``adram_writer_refresh_valid``,
``writer_adram_refresh_ready`` and ``adram_writer_refresh_slot``), as it
watches ``writer_bank_write``, and takes only the edge and slot of each take
from it. The model decides which lookups request a refresh, and the monitor
places each request at the acceptance edge plus 10, merges or drops it by the
queue rules and checks that every take names the head of the queue. Each
request carries whether its lookup saw the word uncorrectable, and a merged
request passes that on to the waiting one. The model applies a take when
the monitor reaches its edge, because only the queue tells whether the
refresh of a lost entry poisons its word.

A take writes a new word into the model's entry: the repaired one for a
good shadow copy, the poisoned one for a lost entry and an uncorrectable
request, none for a lost entry whose requests only corrected the word.
Lookups accepted at the take edge plus 32 or later get only the new word,
and earlier ones either word. Where the two words give different results,
the observed result tells which one a lookup read. Where they give the same
result (a poisoned and an uncorrectable word, or a corrected and a repaired
one), the lookup may or may not have requested a refresh and counted its
error. The monitor then follows every queue that such lookups allow and
keeps those that the takes agree with, and a queue that the writer leaves
untouched for 48 cycles with no command running is dropped. Drops on which
the queues disagree leave ``REFRESH_DROP_CNT`` open between their values,
and the error counters, ``AD_ERR_SLOT`` and causes 0 and 1 are left open
the same way, until a read settles them. A take while a command runs is
reported as not modelled for an entry with an uncorrectable shadow copy. A
refresh from a good shadow copy writes the entry as it is when the writer
executes it, so such a take may meet a command. For
``refresh_meets_rewrite`` the monitor counts a command's bank write to a
slot whose refresh waits in the queue, and it takes a bank write up to 4
cycles after a take of the same slot as the refresh's own write.

The model keeps a lost mark on every entry whose uncorrectable shadow word a
find has met, from a refresh, a sweep, a command's source check or a command
completion that names the slot. Only a find that meets an unmarked entry
counts in ``SHADOW_ERR_CNT``, captures ``SHADOW_ERR_SLOT`` and raises cause
2. A write of good data to the entry removes the mark and the poison. In a
managed table the model needs the slot of a planted fault, which the tests
take from the bank writes of a clean write of the same entry first.

The model keeps the per-entry counters of both kinds by counter index
(the id modulo the build's counter count). Every scored lookup adds one
packet and its request length to the counters of the ids that its result
TUSER names. A side counts only when its hit flag is set and its error flag
is clear, and the route id must be the winner's. When rules of the best
class tie with one action, the ACL id must be one of theirs, and the model
counts the one named. A counter command is followed from its CNT_CMD W
transfer. The testbench polls CNT_STATUS, reads the boundary and counts, and
checks them once the scoreboard has reached the boundary. Its boundary is
known only then, so the model keeps the lookups of the last stretch apart
per counter and folds older ones into a sum. The stretch reaches 64 lookups
below those whose results had left at the W transfer of the oldest command
still open. An uncorrectable counter word is declared by the test, because
the refresh walk is not timed at the ports.

Checks on every test
--------------------

- Every result is valid exactly 16 cycles after the cycle that took its
  request, in request order, and no result appears without a request.
- Every result equals the model's answer at its sequence number. A lookup
  accepted while a profile or comparator write is under way can match the
  answer for either value, never another.
- Every completion matches the model's opcode, status, tag, moves, hit bit and
  detail, and its reserved bits [95:81] are zero.
- Commit numbers never decrease, never exceed the requests accepted when the
  completion became valid, and never fall below a lookup whose result had
  left before the command was accepted, each compared modulo 2\ :sup:`32`.
- Each register write response matches the model. Reads made in a quiet state
  match the model exactly, or one of its outcomes for open scrub events.
- An ACL update makes the moves of the model's class count, a route update
  no more than ``L``, the longest chain before or after it, and a failed
  command or a replace makes none.
- A command of a frozen table is refused as frozen unless it fails a format
  check, also when it fails a state check.
- During reset and until E3 every ready and valid output is low, and from E3
  ``s_axis_req_tready`` stays high.
- A control output that is X or Z fails the test.
- Every result TUSER names the counted route and ACL ids, and 0 for a side
  that counted nothing.
- Every counter command is done within 40 cycles of its W transfer. Each
  CNT_STATUS poll shows busy, done, or done with error. The boundary is not
  below the commit of a completion that left before the W transfer, and not
  past the lookups accepted when done was read. The counts equal the model's
  exactly, and bits past the counts read 0.

Each test carries a time bound, and every wait in the environment has a cycle
bound. Either one ends the test with a failure.

Readings of the specification
-----------------------------

Where the interface specification leaves a choice open, the model takes these
readings.

- A request taken in cycle ``t`` has its result valid in cycle ``t + 16``,
  so 16 clock edges pass from the edge that takes the request to the edge
  that takes the result.
- A profile or RANGE write is held as one whole-register version. Lookups
  accepted before the cycle of its W transfer use the old version, those
  accepted after the cycle of its B transfer the new one, and those at or
  between the two either version, never a mix of their fields.
- Outside ``top_refresh`` the testbench does not follow the writer's
  refresh takes. There lookups accepted 1,024 cycles after the lookup that
  found an associated-data error must get the repaired word.
- ``ERR_INJECT[1:0]`` selects code bits, so one set bit gives a corrected
  error and both bits an uncorrectable one (``ad_error_code_bit1`` rests on
  this alone). Tests arm it only before a valid SLOT_WRITE, which uses every
  armed field.
- ``{bank, row}`` in ``AD_ERR_SLOT`` uses the index widths of the build
  (4 and 8 bits in the release build, 4 and 5 in the compact build, 1 and 6
  in the layout build) and names
  the entry's first row.
- Completion bit 80 is zero except for a successful HIT_QUERY.
- A command of more than seven beats completes once as MALFORMED, reason 2.
- LOOKUP_CNT counts every lookup whose profile enables the table, with or
  without banks. An ACL table that is not searched gives ``default_action``.
- RC counters are cleared by writes only, as the register text says.
- An unassigned bank reads 0 in ``BANK_MAP``. A write to a read-only register
  changes nothing and must return OKAY.
- A HIT clear removes the set of every lookup accepted eight or more cycles
  before its W transfer and keeps that of every lookup accepted after its B
  transfer. A set by a lookup in between leaves the bit open until a HIT read
  or a HIT_QUERY shows it. HIT registers are compared only when no lookup is
  in flight.
- An address that is not a multiple of 4 is outside the map, so a write to
  it changes nothing, as a partial strobe does. The specification gives only
  its SLVERR.
- Profile words 14 and 15 are inside the map, so they read 0 with OKAY and
  ignore writes. Words of ``BANK_MAP``, ``VALID_COUNT`` and ``HIT`` past the
  build's own size must read 0 and leave every word of the build unchanged,
  with OKAY or SLVERR on both reads and writes.
- The bank sweep bound scales with the row count, so it is 625 cycles in the
  layout build and 2,500 in the compact build. The shadow sweep's pass is
  stated for the release build only (16,384 cycles while the writer takes
  each check at once), and no cycle bound is stated while commands or other
  repairs wait. The scrub sets hold a shadow find to the bank sweep bound
  plus 128 cycles while no command runs, which is looser than one pass.
- "Wrong on two reads in a row" means two reads close together in one sweep.
  A fault must be counted within the bound plus 128 cycles of the write that
  planted it, counting only cycles in which its sweep is enabled.
- A SCRUB_CTRL write takes effect by its B transfer (Registers), but the
  scrub sets allow it up to 16 cycles after its W transfer, which is looser.
  SCRUB_PASSES must reach one pass per bound of enabled bank sweep and must
  not change while the bank sweep is stopped. No upper rate is stated.
- A parity error on a lost entry is found on every bank sweep, but no rate is
  stated, so ``PARITY_ERR_CNT`` has no ceiling. Its floor since the last
  read is one find less than the number of whole bounds (plus 128 cycles)
  of enabled bank sweep.
- A refresh reads the shadow words of its own entry only, so its find is
  about that entry, while a check of the shadow sweep reads an aligned quad
  and reports the first entry of the quad with an unmarked bad row.
- "A word with an uncorrectable code error is handled as above, poisoned or
  not" refers to the handling in the Result section, so a poisoned word that
  carries a planted double error is counted and requests a refresh, which
  poisons it again and counts nothing.
- Which shadow word of a wide entry takes ``ERR_INJECT[3:2]`` is not stated,
  so the scrub tests plant shadow faults on R4 entries only. ``top_refresh``
  and ``top_lost`` plant uncorrectable shadow words on A4 and A6 entries too,
  with the shadow sweep stopped until the entries are rewritten. We read a
  refresh as checking the whole shadow copy of its entry, so it reports any
  uncorrectable word, and ``SHADOW_ERR_SLOT`` and the detail of a
  SHADOW_ERROR may name any row of the entry.
- Faults are planted in a managed table only by ``scrub_repair_of_moving_rule``,
  as a parity error on an ACL insert that moves nothing, so that the armed
  field goes to the new rule's own first row.
- A bank that joins an empty managed table takes its rank as in a raw table.
- The ACL sections give only the bounds of an update's moves (31 for an
  insert, 32 for a delete). The count from class occupancy follows the
  placement note (ACL classes), and whether a delete closes its own class's
  hole with a move is left open, because rules of one class are unordered.
- The restore hop of a delete is one move on top of ``floor(L/2) + 1``, and
  it is the only move that takes a route across the pool. "When the bound
  allows it" is read as within ``L``.
- When a managed table with rules owns several banks, a BANK_MOVE of one of
  them fails with reason 12 when the bank holds rules and goes ahead when it
  is empty, which depends on where the rules sit. Unless the bank-write
  monitor reports the bank's valid rows, either outcome is accepted. For the
  same reason ``VALID_COUNT`` of such a bank is checked only as a sum over
  the table's banks, and HIT words are compared only on rows of raw tables.
- A HIT_QUERY on a managed ACL table always takes the rule-id form, so reason
  10 cannot arise for it. A HIT register clear of a managed row leaves the hit
  bit of every rule of that table open until a HIT_QUERY reads it.
- The update latency of an ACL rule is the acceptance cycle of lookup
  ``commit_seq`` less the acceptance cycle of the last beat, with a request in
  every cycle. The few cycles from acceptance to the search are not added.
- The aimed latency measure of an update runs from the edge that takes its
  last beat to the edge at which the first lookup that sees the change is
  searched, five edges after that lookup is taken. It is one cycle longer
  than a count to the commit write, so it errs on the safe side of the
  targets.
- A counter command starts at the cycle in which both its AW and W
  transfers have been seen. The cocotb master offers them together, so this
  is the W transfer.
- A lookup updates its counters before its result leaves. A boundary more
  than 64 lookups below those whose results had left at the W transfer is
  therefore reported as an error, although the specification bounds the
  boundary from below only by completions.
- An error response of a counter read is accepted only where the test
  planted a fault that can reach the read copy. A good read there is still
  checked exactly.
- Counts wrap at 2\ :sup:`40` packets and 2\ :sup:`56` bytes in the model,
  but no top-level run comes near either, because the counters cannot be
  preset.

Tests
-----

Each set runs the module ``dv/top/test_<set>.py``. The sets
``top_route_latency_layout`` and ``top_wide_last_quad_release`` run the
module of the set they are named after on another build, as do the release
forms of ``make regress`` (CI and regress runs).

.. list-table::
   :header-rows: 1
   :widths: 22 18 60

   * - test
     - set
     - content
   * - ``smoke``
     - ``top_smoke``
     - reset, ID and CONFIG, one profile, a bank moved into R4 and A4,
       SLOT_WRITE, hits, misses and defaults, counters
   * - ``fixed_latency``
     - ``top_latency``
     - 4,000 lookups in consecutive cycles while random SLOT_WRITE,
       BANK_MOVE and HIT_QUERY commands run and completions are held back
       70% of the time
   * - ``commit_alignment``
     - ``top_latency``
     - a lookup every cycle on one key while its winning entry is written,
       rewritten and invalidated, for every entry width, with the entry in
       the last aligned group of its bank, then an empty bank moved ahead of
       the others and written
   * - ``table_order``
     - ``top_tables``
     - copies of one entry in banks of permuted rank in all four tables,
       removed one by one, an empty bank spliced in at rank 0, lookups that
       search two tables
   * - ``keys``
     - ``top_tables``
     - every ACL byte selector 0 to 63, mutations of each byte source, route
       keys with fields at the end of the header, /0, /32 and /128,
       comparator edges including ``lo > hi``, a profile switched 16 times
       under a lookup every cycle where a mix of old and new fields would
       give a third answer
   * - ``malformed``
     - ``top_errors``
     - every reachable reason code, the lowest of several, early and late
       TLAST, over-long commands, the two-command sequences of SLOT_WRITE and
       BANK_MOVE in both orders, state unchanged afterwards, TABLE_MODE raw on
       a table without banks
   * - ``hit_bits``
     - ``top_errors``
     - 160 HIT_QUERY commands against sparse hits, HIT register read and
       clear, a clear that meets hits, the clear by SLOT_WRITE
   * - ``ad_errors``
     - ``top_errors``
     - corrected and uncorrectable associated-data errors on route and ACL
       entries, counters, ``AD_ERR_SLOT``, interrupt, repair by the refresh
   * - ``ad_error_code_bit1``
     - ``top_errors``
     - ``ERR_INJECT[1:0] = 2`` gives a corrected error
   * - ``registers``
     - ``top_regs``
     - reset values, read-back of every RW register, partial strobes,
       unmapped addresses, read-only writes, counters read twice and cleared,
       a write and a read offered together, LOOKUP_CNT and SEQ read under
       traffic within the bounds of the AR and R cycles
   * - ``interrupts``
     - ``top_regs``
     - IRQ_TEST, IRQ_ENABLE, IRQ_STATUS clear and the ``irq`` level, cause 3
       from a refused command
   * - ``hit_clear_edges``
     - ``top_reg_edges``
     - one aimed hit per R4 entry, accepted 9, 8, 7 and 1 cycles before the
       W transfer of a HIT clear, at W, at B and 1 and 2 cycles after B,
       with a miss in every other cycle, then the HIT word read back and a
       HIT_QUERY of each entry
   * - ``profile_write_edges``
     - ``top_reg_edges``
     - a lookup every cycle while profile word 0 moves ``vrf_offset`` and
       ``addr_offset`` together, and back, so that the old word, the new word
       and a mix of the two give three different next hops
   * - ``range_write_edges``
     - ``top_reg_edges``
     - a lookup every cycle, on ports that the old and the new comparator
       judge differently, while the RANGE word that an A4 rule keys on is
       rewritten, and back
   * - ``register_map_edges``
     - ``top_reg_edges``
     - first, last and one-past words of RANGE, PROFILE, BANK_MAP,
       VALID_COUNT and HIT, the build's last word and those past it (no
       aliasing onto set hit bits), profile words 14 and 15, gaps and
       addresses outside the map, unaligned addresses with full and partial
       strobes, every partial strobe pattern including 0 on RW, W1C, WO and
       WC registers, a read of IRQ_TEST, writes to read-only registers
   * - ``reset_in_traffic``
     - ``top_reset``
     - three resets with lookups, a command burst and held completions in
       flight, then a request at E3, a register read from E3 and a command
       after ``init_done``, everything cleared, banks reassigned and found
       empty
   * - ``random_seed1``, ``random_seed2``
     - ``top_random``
     - 3,000 lookups each under random raw-table command streams, 5% request
       gaps and 50% completion backpressure
   * - ``random_from_random_state``
     - ``top_random_init``
     - 2,000 random lookups on a design whose flops start from random values
   * - ``layout_smoke``, ``layout_random``
     - ``top_layout``
     - the smoke and random tests on the 2 x 64 build
   * - ``scrub_parity``
     - ``top_scrub``
     - a parity error planted on an R4 and on an A4 entry while a lookup
       every cycle hits them, found within the bound, ``PARITY_ERR_CNT``,
       ``PARITY_ERR_SLOT``, cause 4, hit bits kept, count and cause cleared
   * - ``scrub_control``
     - ``top_scrub``
     - the bank sweep stopped for 3,000 cycles with a parity error planted
       (``SCRUB_PASSES`` and ``PARITY_ERR_CNT`` unchanged), then resumed, the
       error found and ``SCRUB_PASSES`` counting again
   * - ``scrub_repair_in_traffic``
     - ``top_scrub``
     - parity repairs of an A4 and an R4 entry while SLOT_WRITEs to other
       entries of the same banks and a lookup every cycle run, with 30%
       completion backpressure
   * - ``scrub_shadow``
     - ``top_scrub_shadow``
     - a correctable shadow word (cause 5) and an uncorrectable one (cause 2,
       ``SHADOW_ERR_CNT``, ``SHADOW_ERR_SLOT``) on every row of a shadow
       quad in the compact build, each found within one shadow pass, the
       uncorrectable one not counted again on the next pass. The
       release form (``top_scrub_shadow_release``) takes the first row
       only, because a pass there is about 16,400 cycles
   * - ``refresh_queue_order``
     - ``top_refresh``
     - six R4 and six A4 lost entries, whose associated data has a
       correctable error and whose shadow words are uncorrectable, so no
       refresh poisons them and every lookup keeps requesting. A lookup
       every cycle on them in bursts with pauses, route-only, ACL-only and
       both in one lookup, so that merges (also with a request that is not
       the last one queued), single and double drops and the route-first
       order all happen. Every take is checked against the head of the
       queue, then ``REFRESH_DROP_CNT``, ``SHADOW_ERR_CNT`` (one find per
       entry), ``SHADOW_ERR_SLOT``, the error counters and the interrupt,
       again after the entries are rewritten, and outside the release build
       after a shadow pass
   * - ``refresh_bad_shadow_uncorrectable``, ``refresh_bad_shadow_corrected``,
       ``refresh_bad_shadow_acl``
     - ``top_refresh``
     - one R4 entry (associated data uncorrectable or correctable) or one A4
       entry, shadow word uncorrectable: lookups one at a time, the first
       refresh counted once, an uncorrectable word poisoned and then
       answered with no request and no count, a correctable one left as it
       is and requesting on every lookup, result flags, ``SHADOW_ERR_CNT``,
       ``SHADOW_ERR_SLOT``, causes 0 to 2 and ``irq``, the entry still lost
       2,048 cycles later, then a rewrite that ends the loss, and outside
       the release build no further count over a shadow pass
   * - ``refresh_repair_queue``
     - ``top_refresh``
     - six R4 and six A4 entries with uncorrectable associated data and good
       shadow words, planted six times, with the burst traffic of
       ``refresh_queue_order``. Refreshes repair the entries, lookups inside
       the window that see the old word request again, and the queue
       merges, fills and drops. Every take, ``REFRESH_DROP_CNT``,
       ``AD_UNCORR_CNT``, ``AD_ERR_SLOT`` and the interrupt are checked
       exactly, and every entry alone and in pairs once its window has
       closed
   * - ``refresh_meets_rewrite``
     - ``top_refresh``
     - the same entries and traffic, with a SLOT_WRITE of new associated
       data to one faulty entry sent 0 to 76 cycles after the traffic
       starts, in steps of 4, so that its bank write meets a waiting
       refresh of the same slot. Lookups after the commit must see the new
       data, also after that refresh, then the same registers as above
   * - ``lost_beside_repairable``
     - ``top_lost``
     - two R4 and two A4 lost entries (``ERR_INJECT`` 0xA on their writes)
       and one R4 entry with an uncorrectable associated-data word and a
       good shadow word, won by a lookup every cycle in turn in three fixed
       orders and in shuffled blocks of four. The good entry's refresh is
       taken within 256 cycles of the first lookup that sees its error,
       every lost entry counts once in ``SHADOW_ERR_CNT``, the capture and
       cause 2 follow the takes, ``REFRESH_DROP_CNT`` follows the queues,
       and a second stream after the windows takes no refresh and counts
       nothing. Every pass writes the five entries again
   * - ``lost_every_finder``
     - ``top_lost``
     - one R4 lost entry with a parity error planted by the same write,
       found first by its refresh, then by three passes of the shadow sweep
       and by four bounds of the bank sweep under a lookup every cycle.
       ``SHADOW_ERR_CNT`` stays at one and cause 2 is not raised again,
       ``PARITY_ERR_CNT`` counts a find on every bank sweep, and a rewrite
       ends the finds
   * - ``lost_rewrites``
     - ``top_lost``
     - a lost route of a managed R4 table, a lost rule of a managed A4 table
       and a lost raw A6 entry, then a ROUTE_INSERT of the present key, an
       ACL_INSERT of the same id and class and a SLOT_WRITE under a lookup
       every cycle. Route and rule answers carry the error flag below the
       commit and the new data from it on, the SLOT_WRITE's planted
       associated-data error is repaired from its new shadow word, and an
       insert of a child route and of a class 2 rule then moves the
       rewritten entries with no SHADOW_ERROR
   * - ``lost_chain_moves``
     - ``top_lost``
     - the same three lost entries, then an insert of a child route and of a
       class 2 rule whose moves must take the lost entries: SHADOW_ERROR
       naming their slots, no moves, no new count and the words still
       poisoned, then deletes of the lost entries and new inserts at their
       places
   * - ``lost_armed_refresh``
     - ``top_lost``
     - ``ERR_INJECT`` 0x1A armed before the poisoning refresh of an R4 lost
       entry, which takes only the double error (read back 0x18). The
       poisoned word with that error is counted and requests once more, the
       next write takes the shadow and parity fields, and the bank sweep
       then finds that entry lost. A repairable entry's refresh with 0x2
       armed plants the error again, and the next refresh repairs it
   * - ``scrub_repair_of_moving_rule``
     - ``top_acl_repair``
     - a parity error on an A4 rule of class 5 in a managed table, then an
       insert into class 2 that moves it one position down and writes the
       new rule over its old rows, 16 times with the insert 0 to 180 cycles
       after the fault. The scrub finds it before, during or never, under a
       lookup every cycle checked at every sequence number, positions
       checked on the bank-write bus against the class rules
   * - ``layout_scrub_*``
     - ``top_scrub_layout``
     - the four scrub tests on the 2 x 64 build, with shadow faults on every
       row of a shadow quad, no count of a marked word on the next pass, a
       fresh write that ends its loss, and the shadow sweep stopped and
       resumed as well
   * - ``acl_commands``
     - ``top_acl``
     - TABLE_MODE on all four tables, bank moves of empty managed tables and
       of tables that hold rules, TABLE_FULL with no bank, reasons 2, 6, 7,
       10, 12, 13 and 14,
       KEY_MISSING for dead ids and ids of the other table, HIT_QUERY by rule
       id with and without clear, replace clearing the hit bit, tables
       emptied and their banks given back, under a lookup every cycle
   * - ``acl_fill_a6``, ``acl_fill_a4``
     - ``top_acl``, ``top_acl_fill``
     - inserts of overlapping rules to 95% of one bank (60 A6 or 121 A4
       rules) with a lookup in about one cycle of five, then with a lookup
       every cycle random inserts, deletes, replaces and queries at that
       level, the table filled, an insert that finds it full, replaces in the
       full table, inserts into classes 0 and 63, and the update latency of
       every one of these commits against 384 cycles. Between the random
       updates and the fill to full, 30 updates run one at a time under
       aimed lookups, and their latency to the first changed search is
       checked against 384 cycles too. A6 rules take 12
       classes, so that lookups often meet several rules of one class, and A4
       rules take all 64, so that inserts cross many classes
   * - ``layout_acl_fill_a4``, ``layout_acl_fill_a6``
     - ``top_acl_layout``
     - the fill test on the 2 x 64 build, A4 over both banks

   * - ``route_full_table``, ``route_corner_lengths``
     - ``top_route``
     - a table filled to its last entry, an insert that finds it full with
       no moves, a rewrite in the full table; /0, /32, /128 and a /0 per
       VRF as the default route
   * - ``route_delete_next_to_pool``, ``route_r8``, ``route_s2``, ``route_t2``
     - ``top_route``
     - the delete of the prefix next to the pool on the longest chain, the
       R8 sequence with its restore hop, the S2 sequence with its distance
       lapse recognised as a shared ancestor (four prefixes), and the T2
       sequence with no stale copy answering
   * - ``route_same_key_back_to_back``, ``route_hit_query_after_move``
     - ``top_route``
     - insert and delete of one key in consecutive commands, HIT_QUERY of a
       route that moved between its hits
   * - ``route_shadow_error``, ``route_reset_mid_command``
     - ``top_route``
     - SHADOW_ERROR on a move source with nothing changed, a reset while a
       route command runs and an access on every port in the first cycle
       after it
   * - ``route_random_trace``
     - ``top_route``
     - a generated BGP-like trace on IPv4 and IPv6 tables of several VRFs
   * - ``route_fill_orders``, ``route_fill_short_prefix_last``, ``route_flap``
     - ``top_route_fill``
     - R4 and R6 filled to every entry shortest first, longest first and at
       random, a last insert of a short prefix over several chains, and
       insert and delete of sibling /32s 2,000 times at 95% full
   * - ``route_latency``
     - ``top_route_latency``, ``top_route_latency_layout``
     - generated tables 95% full with chains up to six, IPv4 and IPv6, ACL
       updates interleaved, completions held back, a lookup every cycle;
       commit latency against 256 and 640 cycles, moves and distance lapses
       reported. Then 40 route updates per table one at a time under aimed
       lookups, timed to the first changed search against the same targets
   * - ``scrub_repair_of_moving_route``, ``refresh_of_rippling_route``
     - ``top_route_repair``
     - a parity repair of a route that an insert is moving, an
       associated-data refresh of a route that a delete's ripple moves
   * - ``shadow_error_on_restore_hop``
     - ``top_route_repair``
     - an uncorrectable shadow word on the restore hop's source: the delete
       completes OK, the hop is skipped and the error reported
   * - ``deep_trie_delete_latency_r4``, ``deep_trie_delete_latency_r6``
     - ``top_route_repair``
     - deletes in tries 45 and 52 levels deep, with the depth and latency
       reported against the targets
   * - ``bankmove_grow_r4``, ``bankmove_grow_r6``, ``bankmove_grow_a4``,
       ``bankmove_grow_a6``
     - ``top_bankmove``
     - a managed table 95% full of one bank grows by a bank with the pool at
       the splice boundary, then with an up slide and a down slide, and is
       filled to every entry; BANK_MOVE commit latency and completion time
       reported
   * - ``bankmove_across``
     - ``top_bankmove``
     - emptied banks moved route to ACL, R6 to R4, ACL to route and A4 to A6
       while both tables hold entries, a rank change within a managed table
       that holds entries, route and ACL updates between the moves
   * - ``upset_acl_insert``, ``upset_acl_delete``, ``upset_route_insert``,
       ``upset_route_delete``, ``upset_bank_move_slide``,
       ``upset_bank_move_down_slide``
     - ``top_bankmove_errors``
     - a move source made uncorrectable between its check and its move
       (two flips planted in its check write-back): SHADOW_ERROR with
       detail[16], counter, capture and interrupt, the frozen bit, every
       later command of the table refused, the other table of the engine
       still working, and the copies of each entry counted
   * - ``bank_move_bad_source``
     - ``top_bankmove_errors``
     - an uncorrectable slide source fails the BANK_MOVE with no switch and
       no moves
   * - ``repairs_meet_slides``
     - ``top_bankmove_errors``
     - parity repairs and associated-data refreshes on rows that slides are
       copying, under lookups
   * - ``reset_inside_bank_move``
     - ``top_bankmove_errors``
     - reset during the checks, the slides and the renumber, then an access
       on every port at the first edge the interface allows
   * - ``frozen_before_state_checks``
     - ``top_frozen_order``
     - commands of an A4 frozen by an insert that also fail a state check
       (reason 14 for a live rule id of another class or table, reason 12
       for a BANK_MOVE of a bank that holds rules): each is refused as
       frozen
   * - ``frozen_rank_change``
     - ``top_frozen_order``
     - BANK_MOVEs of the banks of an A4 frozen by an insert to A4 itself,
       each a rank change inside the table (the empty bank to rank 0, the
       bank holding the rules to rank 1) or to its own rank, under a lookup
       every cycle: each completes with SHADOW_ERROR, detail[17] and no
       moves, and BANK_MAP, TABLE_MODES, VALID_COUNT, the bank writes and
       every answer stay as they were
   * - ``first_move_acl_insert``, ``first_move_route_insert``
     - ``top_limits``
     - the first move source of an A4 insert and of an R4 insert made
       uncorrectable between its check and its move: SHADOW_ERROR with
       detail[16] and the slot, moves 0, no bank write of the table, every
       entry held once, lookups answering as before the insert, the table
       frozen and the other table of the engine still working
   * - ``upset_slide_of_leaving_bank``
     - ``top_limits``
     - an empty bank from the middle of managed R4 joins A6 and its second
       slide fails after its check: A6 frozen, R4 not, the R4 entries behind
       the bank renumbered, and R4 inserts and deletes placed by the
       placement model on the two banks left
   * - ``half_bank_of_slides``
     - ``top_limits``
     - a full R4 bank with half its entries on each side of the empty pool
       takes a joining bank, which slides E/2 entries (16 compact, 128
       release). A lookup is accepted in every cycle from the last beat to
       the completion, each aimed at the entries beside the slide last
       written
   * - ``restore_hop_over_cap``
     - ``top_limits``
     - a delete whose ripple moves a whole chain of four, the longest of
       the table, so the restore hop the placement model would make is
       refused by the cap of ``L`` moves. The moves of every command and
       the final slots are compared with the placement model, under aimed
       lookups
   * - ``bank_move_slide_reads``
     - ``top_state_reads``
     - A4 holds ``E - 2`` rules of classes 10 and 50, so its two free
       entries lie in the middle of its only bank, and a second bank joins
       at rank 0 with ``E/2 - 1`` slides. VALID_COUNT of both banks and
       BANK_MAP are read back to back from before the last beat to after
       the completion, under a lookup every cycle. Each read must give the
       state before or after the BANK_MOVE and never return to the state
       before once it has given the state after
   * - ``route_update_reads``
     - ``top_state_reads``
     - a managed R4 of two banks is filled to 90% with nested /8, /16, /20,
       /24, /28 and /32 prefixes in four VRFs, followed by 200 random inserts
       and deletes under a lookup every cycle. VALID_COUNT of both banks is
       read back to back during every command and checked against the
       counts read while idle before and after it by the same rule. A
       delete can leave its hole open for one cycle only, so each command
       starts at a random point of the read rotation. The counts after
       each command must add up to the routes the model holds
   * - ``table_mode_reads``
     - ``top_state_reads``
     - TABLE_MODES read back to back during TABLE_MODE managed of A4 and
       A6, during an A4 insert whose second move source is made
       uncorrectable after its check (the frozen bit must appear at the
       completion only), and during TABLE_MODE raw of the frozen A4, which
       clears both of its bits at one completion
   * - ``back_to_back_reads``
     - ``top_state_reads``
     - a SLOT_WRITE on a raw R6 bank, a ROUTE_DELETE on a managed R4 of two
       banks and an ACL_INSERT on a managed A4, each offered with a second
       command queued behind it, so that the second command is held valid
       while tready is low. The second command is a TABLE_MODE on A6, a
       BANK_MOVE of an empty bank or a raw HIT_QUERY. VALID_COUNT of the
       banks involved, BANK_MAP and TABLE_MODES are read back to back from
       before the first last beat to after the second completion, under a
       lookup every cycle. Each read must give the state after some prefix of
       the two commands, and no read may take a shorter prefix than an
       earlier one. The test fails unless a SLOT_WRITE, a ROUTE_DELETE with
       moves and an ACL_INSERT with moves are each followed by a one-beat
       command whose last beat is accepted in the first cycle of tready high,
       and unless some count read has its AR within eight cycles of a first
       completion
   * - ``acl_insert_frozen_recovery``, ``route_delete_frozen_recovery``,
       ``slide_frozen_recovery``
     - ``top_frozen_recovery``, ``top_frozen_recovery_nodes``
     - TABLE_MODE raw of an A4 frozen by an insert, an R4 frozen by a delete
       ripple and an R6 frozen by a slide, the invalidation, bank moves and
       re-insertion that follow, and the other table of the engine filled to
       every entry with the freed rule ids and trie nodes (R4 over fifteen
       banks after the R6 case)
   * - ``wide_last_quad``, ``wide_last_quad_lower``
     - ``top_wide_last_quad``, ``top_wide_last_quad_release``
     - A6 rules moved into the last aligned quad of a bank, rows 60 to 63
       in the 2 x 64 build (set ``top_wide_last_quad``) and rows 252 to 255
       in the release build (set ``top_wide_last_quad_release``): the first
       entry of a down slide, a one-rule class shifted in by head-class
       inserts and on into the first quad of the next bank, a delete ripple
       that brings it back, and a lower-class insert that hands a rule from
       the last quad of rank 1 to the last quad of rank 0. Every bank write
       of these commands is compared with the placement model
       (``dv/placement``). While a command that the placement model says
       moves the rule runs, from five cycles before its last beat to its
       completion, a lookup is accepted in every cycle and each one is aimed
       at the moving rule, which must answer every one of them
   * - ``wrap_under_traffic``
     - ``top_seq_wrap``
     - a build whose counters start 4,096 lookups below 2\ :sup:`32`, with
       managed R4 and A4 and a raw R6 bank. A lookup every cycle across the
       wrap, route and ACL updates, an R4 BANK_MOVE and a scrub repair of a
       planted parity error on each side of it. An uncorrectable
       associated-data word is found 24 lookups before the wrap, and the
       window of its refresh must hold both 2\ :sup:`32` - 1 and 0, with
       every lookup after it answering the new word. SEQ is read against
       the testbench's count before and after the wrap, commands with the
       request port idle must commit at the next request's number, and
       every route commit the bank-write monitor saw must be the write its
       commit number names
   * - ``wrap_commit_numbers``
     - ``top_seq_wrap``
     - the same build, with route and ACL updates under lookups aimed at
       what each one changes on both sides of the wrap, so that each commit
       number is found from the answers. With the request port idle a
       route insert, an ACL insert and a BANK_MOVE commit at
       2\ :sup:`32` - 1 and lookup 2\ :sup:`32` - 1 sees them, then a route
       delete and a BANK_MOVE commit at 0 and lookup 0 no longer finds the
       route
   * - ``wrap_counter_reads``, ``wrap_counter_clear``,
       ``wrap_counter_commit``
     - ``top_seq_wrap``
     - the same build, with a counter id from a small pool on every
       managed route (one pair of ids aliases in the compact build), a hot
       R4 route and a raw A6 entry won by 30% of lookups, and A4 rules
       counted under their rule ids. A lookup every cycle with drawn
       lengths, route and ACL updates one at a time up to 2,000 lookups
       before the wrap, reads and reads with clear at random times up to
       600 before it, and a clear of each kind. Each pool route, the hot
       route, some A4 rule and the A6 entry must count on both sides. At
       the wrap, the first test aims a read at boundary 1 and a read with
       clear at 96, and the second a clear of the route kind at boundary 0
       while lookups of both sides are in flight. The third holds the
       completion of a rewrite of the hot route's id, sent 272 lookups
       before the wrap so that it commits before it, and writes a read
       with clear of the old id in the cycle after the completion, aimed
       at boundary 2. An aimed boundary that misses by more than 4 lookups
       fails the test. Random reads and updates continue for 600 lookups
       after the wrap, and the counters are read at the end with the
       request port idle
   * - ``counters_random``
     - ``top_counters``
     - managed R4 and A4, raw R6 and A6, ids drawn from a small pool with two
       ids that alias in the compact build, 3,000 lookups at one per cycle
       with drawn lengths (0, common frame sizes, any, 16,383), route and
       ACL updates and SLOT_WRITEs with new ids under 30% completion
       backpressure, reads, reads with clear and clears of a kind at random
       times, then every id read
   * - ``counters_hot_flow``
     - ``top_counters``
     - one flow that wins a raw R4 and a raw A4 entry in every cycle for
       1,500 lookups, then two such flows in turn, with reads and reads with
       clear at random gaps of 0 to 60 cycles, then 750 lookups with 60%
       request gaps, which leave the refresh walk free cycles, and clears of
       a kind among the commands
   * - ``counters_clear_sweep``
     - ``top_counters``
     - bursts of 48 lookups of one flow after the pipe has drained, with a
       read with clear or a clear of the kind whose W transfer falls 6 to
       21 cycles after the burst's first lookup (all 16 offsets for each
       kind and action), each followed by a read
   * - ``counters_after_completion``
     - ``top_counters``
     - a route or rule won every cycle while a present-key ROUTE_INSERT
       changes its id, or a ROUTE_DELETE or ACL_DELETE removes it. The
       completion is held until a read with clear of the old id can have
       its W transfer in the next cycle, then both ids are read. Then
       HIT_QUERY commands and commands of an unknown opcode, whose
       completions leave a few cycles after their commit, each followed in
       the next cycle by a read of the route won every cycle
   * - ``counters_moves``
     - ``top_counters``
     - managed R4 and A4 at 60% under lookups aimed at every entry, inserts
       that shift entries (the bank-write monitor tells which moved), a
       BANK_MOVE into each table with slides, rewrites that change the id
       of a managed route and a raw R6 entry won every cycle, and a parity
       error and an uncorrectable associated-data word on raw entries won
       every cycle until the scrub and the refresh repair them
   * - ``counters_acl_tie``
     - ``top_counters``
     - four overlapping A4 rules of one class with one action, won every
       cycle, while 20 inserts into better classes shift the class and
       deletes free other rules, with reads and reads with clear of the four
       ids. The counted rule is the one the result TUSER names
   * - ``counters_reset``
     - ``top_counters``
     - counting on route id 0, a reset asserted at a random point with a
       command in flight and a read with clear still busy, a read of the
       selected counter whose write waits for the first cycle the register
       port accepts after reset, zero counts everywhere, then counting from
       zero again
   * - ``counters_alias``
     - ``top_counters``
     - route, raw ACL and managed A6 entries in pairs of ids 512 apart,
       which share a counter in the compact build and not in its release
       form, with random reads and reads with clear through either id
   * - ``counters_hot_flow_layout``, ``counters_clear_sweep_layout``,
       ``counters_reset_layout``, ``counters_alias_layout``
     - ``top_counters_layout``
     - the hot flows, the swept clear, the reset and the aliasing of
       ``top_counters`` on the 2 x 64 build, whose 128 counters make ids
       128 apart share one. There are no managed rules in the aliasing test
       there, because the build has two banks only
   * - ``counters_random_long``, ``counters_random_long_second``,
       ``counters_hot_flow_long``, ``counters_moves_long``,
       ``counters_acl_tie_long``, ``counters_byte_carry_long``
     - ``top_counters_long``
     - the random test with 30,000 lookups on two seeds, the hot flows with
       20,000, 96 shifting updates, 120 tie updates, and 270,000 lookups of
       16,383 bytes on one flow, so that both byte counts pass
       2\ :sup:`32`, in ``make regress`` only
   * - ``router_sizes_r4``, ``router_sizes_r6``, ``router_sizes_acl``
     - ``top_router_sizes``
     - tables of router size in the release build at 95%: R4 over eight
       banks and R6 over four with chains up to six, A4 and A6 over two
       banks each. A lookup every cycle, completions held back, both sweeps
       on and the other kind's updates interleaved. The model must hold the
       planned 95% before the updates start, every update is timed to its
       commit write, and at least one bank sweep must complete per sweep
       bound of the update phase. Commit latency, moves, trie depth and
       distance lapses are reported against 256, 640 and 384 cycles. The
       R4 case alone can run for most of an hour, so the set
       (``top_router_sizes``) runs in ``make regress`` and not in CI

The router-size set gave the figures below (``make test-run-top_router_sizes``
with ``SOL_REGRESS=1``, as ``make regress`` runs it), in the ``make
regress`` run of release 1.0 on commit daa4bec. Latency is counted from
the edge that takes a command's last beat to its commit write, over the OK
inserts and deletes of the update phase, rewrites and replacements included.
Entries are those held after the fill, out of the table's capacity. Trie
depth is that of the deepest route an update touched, and a lapse is a
route command after which a prefix sat beyond the CAO_OPT distance bound.
The trie and the distance bound belong to the route engine only.

.. list-table::
   :header-rows: 1

   * - table
     - banks
     - entries
     - updates
     - latency worst / mean (cycles)
     - moves worst / mean
     - trie depth
     - lapses
     - target (cycles)
   * - R4
     - 8 (0 to 7)
     - 1,945 of 2,048
     - 199
     - 86 / 49.3
     - 2 / 0.37
     - 18
     - 0
     - 256, met
   * - R6
     - 4 (4 to 7)
     - 486 of 512
     - 232
     - 80 / 44.8
     - 3 / 0.46
     - 15
     - 0
     - 640, met
   * - A4
     - 2 (8, 9)
     - 243 of 256
     - 222
     - 121 / 42.5
     - 32 / 10.15
     - none
     - none
     - 384, met
   * - A6
     - 2 (10, 11)
     - 121 of 128
     - 235
     - 117 / 43.1
     - 29 / 10.48
     - none
     - none
     - 384, met

The longest chain was six routes at the start and at the end of both
route cases, and 31 to 41 bank sweeps completed during each update phase.

Every route test turns on the bank-write monitor. After every bank write
it checks chain-ancestor order in each managed route table and that no
route is lost or valid twice except the one being copied. It counts a move
for every valid entry written while the same entry is valid elsewhere, and
after every command it checks:

- The moves field of every route and ACL update equals the moves counted.
- A route update makes at most ``L`` moves. When no prefix was over the
  distance bound before it, an insert makes at most ``floor(L/2) + 1``, and
  a delete that many plus one when one route crossed the pool (its restore
  hop). A delete moves at most one route across the pool.
- A prefix that is over the distance bound after a route update, and was
  not before it, fails the test unless the update matches one of the known
  lapses below. The summary of every set gives the count of each kind per
  table, and the count of prefixes carried over the bound from an earlier
  command.

The known lapses are recognised by their condition, as follows.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - lapse
     - condition
   * - shared ancestor (S2)
     - a delete of a route that lies on two or more maximal chains, and the
       prefix was below it
   * - short prefix over several chains
     - an insert of a route that lies on two or more maximal chains after
       it, and the prefix is on a chain through it
   * - hop source not next to the pool
     - a delete of a route on a chain through the prefix, and no member of
       a chain through the prefix sits next to the pool on the prefix's side
       (above the pool, its first above-pool member on the root path)
   * - hop refused by the move cap
     - a delete of a route on a chain through the prefix that made ``L``
       moves
   * - side choice counting ``LC(q)`` (U3)
     - an insert that moved routes, the prefix on a chain through the first
       route moved (``x``), and a count of ``LC(x)`` that would have put
       ``x`` on the other side of the pool

With a full table the pool is one of two places. The bound then counts as
held before a command only when it held for both, and a prefix counts as
over the bound after one only when it is over for both. A command that
froze its table, and every later one of that table, is left out of the
move limits and the lapse check.

The ACL monitor (``dv/top/acl_monitor.py``) listens to the same bank-write
monitor and runs in every set that turns it on, which includes every set of
``test_top_acl``, ``test_top_acl_fill``, ``test_top_acl_layout``, the route
sets and ``top_bankmove``. An entry of a managed ACL table is named by its
value and mask against the rules of the ACL_INSERT and ACL_DELETE commands
that completed OK, and in a quiet state at the end of a test that rule set
must be the model's. After every bank write that changes a table it checks
that:

- every entry holds a known rule, and a rule of class ``c`` never follows a
  rule of class ``c + 1`` in table order,
- the free entries form one run, except that the entry an ACL_DELETE has
  just invalidated may stand apart until a move fills it,
- at most one rule is held twice, only as the entry the write has just
  copied during an ACL update or a bank move, and the next write to the
  table ends the second copy (the retire of its source).

After every command the table must hold exactly its rules, once each. The
bank-write bus carries no associated data, so the monitor cannot tell two
rules of equal value and mask apart, and takes such an entry as either of
them. A refresh that rewrites such an entry would then count as a copy, so
``top_acl_repair``, which plants faults under ACL updates, never draws a
rule with the value and mask of a live rule of its table. The checks are
skipped during a BANK_MOVE for the free run only, because the slides leave
the joining bank's free rows apart from the pool.

The aimed tests (``dv/top/commit_aim.py``) measure commit latency from the
lookups alone. Updates run one at a time with a lookup in every cycle aimed
at the key the update changes: a key that only the inserted, replaced or
deleted rule matches in its class with no better class matching, or an
address whose longest match is the inserted, rewritten or deleted route.
The answers before and after the change are taken from the test's host
view and must differ. The first aimed lookup with the new answer must
follow one with the old answer in the cycle before, its sequence number
(counted by the testbench from 0 after reset) must equal the completion's
``commit_seq``, and every later aimed lookup must keep the new answer.
An update for which no such key is found in a few tries runs unaimed and
is counted in the log. An ACL rule with mask 0 matches every key, so it
ties with every update of its class and hides every update of a later
class. The ACL fill tests therefore delete such rules before the aimed
updates, and an aimed insert or replace never draws one.

The route engine has a unit testbench of its own (``dv/cao``), which drives
``sol_cao`` with a model of the slot writer and compares every operation
with the placement model's hardware mode (``dv/placement``).

The slot writer has a unit testbench too (``dv/writer``, sets ``writer``
and ``writer_layout``). It replays every accepted request through a model
of the writer and compares each bank write, data write, hit operation,
answer and stamp. The tests of the shadow write stage are:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - test
     - case
   * - ``stage_first_read_after_init``
     - a shadow fix, a CHECK and a MOVE of the last initialization quad,
       taken as the sweep ends
   * - ``stage_move_from_previous_destination``
     - MOVE chains in which each source is the previous destination, at
       every width, and a MOVE behind an AD_WRITE of its source
   * - ``stage_check_of_written_word``
     - a CHECK right behind the WRITE, MOVE, INVALIDATE or corrected CHECK
       of its word
   * - ``stage_repairs_of_written_word``
     - a shadow fix and two refreshes of a quad taken right behind an
       engine WRITE to it
   * - ``stage_inject_on_staged_word``
     - ERR_INJECT flips on a staged word, read by the CHECK or MOVE right
       behind it
   * - ``stage_inject_waits_for_write``
     - an armed injection outlives a clean CHECK, a failed MOVE and skipped
       operations
   * - ``stage_pairs_back_to_back``
     - pairs at the edges of a quad, each read right behind its write
   * - ``stage_read_wait_bound``
     - a CHECK behind four WRITEs waits at most 4 more cycles
   * - ``stage_reset_with_write_held``
     - a reset lands while the stage holds a write
   * - ``stage_squash_with_write_held``
     - a MOVE fails while the stage holds the WRITE ahead of it
   * - ``stage_back_to_back_one_word``
     - every kind of operation and three repairs on one word with no gap,
       at each width

The writer proofs (``writer_*`` tasks of ``make formal``) read the shadow
store as an uncoded model with the same write stage, which the ``shadow``
task checks against the RTL. The ``writer_squash`` tasks let any shadow
word turn uncorrectable, so they reach the squash after a failed MOVE and
check its rules.

The route proofs (``route_*`` tasks) run ``sol_cao`` on one bank of eight
R4 slots against a writer model and a record of the live routes. Each
property is one assertion of the harness ``dv/formal/sol_fv_route.sv``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - assertion
     - checked
   * - ``route_chain_order``
     - no valid slot covers a different route held in a later slot
   * - ``route_no_loss``, ``route_no_ghost``, ``route_one_copy``
     - every live route is stored, nothing else is, and only the source of
       the last MOVE is held twice
   * - ``route_op_form``
     - every operation names R4 slots of the one bank
   * - ``route_commit_once``, ``route_status``
     - a successful command commits once, at its ``commit_seq``, a failed
       one changes no entry, and the status follows from the routes live at
       acceptance
   * - ``route_move_cap``, ``route_move_count``
     - moves within the longest chain before or after the command, and the
       reported count equal to the MOVEs issued
   * - ``route_done_bound``
     - every accepted command completes within the bound of the placement
       note (Proof size)
   * - ``route_pool_run``, ``route_distance``
     - when quiet, the free slots form one run and every route meets the
       distance invariant

The route tasks of ``make formal`` take any command stream from any power-up
state. ``route_form`` proves the operation form unbounded, and the other
assertions of the table are bounded at 22 to 30 cycles, about one command.
The ``route_part_*`` tasks prove by PDR, also from any state and command
stream, that every phase of a route command in the engine and the trie ends
within its own limit and is left only forward. Their sum along the longest
path, 300 cycles, lies within the completion bound of 303 cycles (placement
note, Proof size), and their concurrent forms in the route checkers run in
every simulation of the engine. Of the ``_long`` tasks of ``make regress``,
``route_count_long`` proves the move count unbounded, four
``route_part_writer_*`` tasks prove the phases that wait for the writer at
the writer's own figures, and ``route_part_shape_long`` checks the counts
that the phase limits rest on to 80 cycles. The others narrow the commands
to a stream of nine prefixes or to two scripts, and their cover tasks give
the trace length of each move, ripple, hop, rewrite and full-table point.
The placement note (Proof size) lists every route task with its engine and
depth, the constraints and what is left unproved.

The counter proofs (``stats_*`` tasks) run ``sol_stats`` with two ids per
kind, counts of four bits and packet lengths of 0 to 7 bytes, from reset and
under any mix of lookups, completions, host requests and resets. The harness
``dv/formal/sol_fv_stats.sv`` numbers the lookups in order at stage 11. A
completion may name a commit sequence ahead of stage 11 by at most one
pipe of lookups, which then reach stage 11 within ten cycles. The harness
guesses the boundary of each request when it enters and copies the counts
at the guessed lookup, so every boundary that the unit reports is checked
against some guess. Each property is one assertion of the harness:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - assertion
     - checked
   * - ``stats_read_exact``, ``stats_read_clear_exact``
     - a read returns the counts of the lookups below its boundary since its
       counter was last zeroed. A read with clear zeroes the counter at
       that boundary, and a read with error zeroes nothing.
   * - ``stats_clear_kind_no_counts``, ``stats_error_no_counts``
     - a clear of the kind and a read with its error flag return zero
       counts
   * - ``stats_no_error``, ``stats_no_uncorrectable``
     - without injection no read reports an error and no word is found
       uncorrectable
   * - ``stats_response_requested``, ``stats_response_bound``
     - one response per request, within 40 cycles
   * - ``stats_boundary_after_entry``, ``stats_boundary_seen``
     - the boundary lies between the next lookup at stage 11 when the
       request enters and the next one when the response leaves
   * - ``stats_boundary_after_commit``, ``stats_boundary_order``
     - the boundary is not below the commit sequence of the last completion
       before the request, and boundaries never decrease

PDR proves the response, clear-of-the-kind and error assertions unbounded,
with and without injection. The other assertions are bounded checks. The
count assertions compare running sums with the unit's coded copies, and
each further cycle costs about twice the one before. PDR did not close any
boundary assertion in eight to ten minutes. Note that ``stats_response_bound``
can only fail 41 cycles after a request, so of the proof tasks only
``stats_boundary_long`` checks it.

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - task
     - depth
     - runs
   * - ``stats_clean``
     - unbounded
     - ``stats_response_requested``, ``stats_clear_kind_no_counts``,
       ``stats_error_no_counts``, ``stats_no_error`` and
       ``stats_no_uncorrectable``, no injection
   * - ``stats_inject_form``
     - unbounded
     - ``stats_response_requested``, ``stats_clear_kind_no_counts`` and
       ``stats_error_no_counts`` with ``csr_stats_inject`` free
   * - ``stats_exact``
     - 13
     - ``stats_read_exact`` and ``stats_read_clear_exact``, no injection
   * - ``stats_inject``
     - 13
     - every assertion but the two that need a clean run, with
       ``csr_stats_inject`` free. A counter reported uncorrectable is left
       out of the count checks until it is zeroed.
   * - ``stats_wrap_long``
     - 13
     - every assertion, sequence numbers from six lookups below 2\ :sup:`32`
       (``make regress``; ``make ci`` covers the wrap in simulation with
       the unit set ``stats_wrap`` and ``top_seq_wrap``)
   * - ``stats_boundary``
     - 30
     - the response bound and the boundary assertions
   * - ``stats_cover``
     - 20
     - reads with counts, a second read with clear, a clear of the kind,
       a boundary held for a completion, an error and an uncorrectable
       word, with their trace lengths
   * - ``stats_exact_long``, ``stats_boundary_long``
     - 15, 60
     - the deeper forms of ``make regress``

The cover task reaches a read with counts at step 8 and a second read with
clear that returns counts at step 13. Within 13 cycles the count tasks
therefore check one read after any history of lookups and resets, and only
the long form reaches a read behind a zeroing. The checker
``rtl/sol_stats_chk.sv`` holds the same rules as concurrent assertions at
any size. It is in the checker list of the top-level builds and in the
file list of the unit bench, and the unit sets ``stats``, ``stats_layout``,
``stats_wrap`` and ``stats_release`` (the release size, in ``make
regress``) pass with it.

The model and generator have their own unit tests (``dv/model/test_*.py``
and ``dv/gen/test_gen.py``). They run with pytest, together with the
placement model's tests, as the ``pymodel`` job of ``make test`` and
``make ci``.

Counter registers and counter errors
------------------------------------

The sets ``top_counter_regs`` and ``top_counter_errors`` check the counter
registers and the handling of code errors in the counter words. They share
one bench of eight entries. Entry ``i`` is an R4 /32 in bank 0 and an exact
A4 rule in bank 1, both hit by one header under profile 1, and each has a
route and an ACL counter id of its own. Two route ids and six ACL ids lie
above 511, and the compact build folds them onto lower counter indices. The
tests keep their own count of every lookup they send and compare each host
read with the lookups numbered below its ``CNT_BOUNDARY`` since the counter
was last zeroed.

Errors are planted with ``ERR_INJECT[8:5]``, one or two code bits in the
first copy, the second copy or both, and are found in three ways:

- by updates. While a lookup every cycle hits entry 0, both kinds have an
  update in every cycle, so neither refresh walk runs and the next write of
  another counter is the update of a lookup aimed at it. Aimed lookups are
  20 cycles apart, and a cycle without a lookup before the first of them
  fails the test, because the walk could then take the armed field.
- by the refresh walk, with no traffic. The walk writes the armed error
  (``ERR_INJECT[6:5]`` reads 0 again) and finds it on its next visit.
- by host reads, under the same stream as for updates, after one aimed
  update has written the bad word and before the next one rewrites it.

Only a double error in both copies restarts a counter. It counts one in
``CNT_ERR_CNT``, captures the kind and counter index in ``CNT_ERR_SLOT`` and
raises cause 6, and the counter then holds the lookups from the restarting
update on (none for the walk). Every other case must leave the counts exact
and count nothing.

The model does not time the use of ``ERR_INJECT[8:5]``. Once the registers
show a restart, the test rebuilds the model's word of that counter from the
lookups counted since the restart and sets ``CNT_ERR_CNT``,
``CNT_ERR_SLOT`` and cause 6 in the model, so the environment's check of
every later counter command stays exact.

We read the specification as follows where it leaves a choice.

- A host read takes the second copy, since an update reads the second copy
  only when no host read of its kind uses it.
- A walk over a kind with no traffic is allowed its ``NUM_COUNTERS`` free
  cycles plus 64 for the pipeline (576 cycles in the compact build).
- Whether an update in the cycle after another update of the same counter
  reads the written word, with its planted error, or the sum in flight is
  not stated. Only ``counter_errors_back_to_back`` aims lookups at one
  counter in consecutive cycles, and it accepts both readings: a restart at
  any later aimed lookup, or a planted error overwritten unseen with exact
  counts. The other tests keep aimed lookups 20 cycles apart.
- The result registers (``CNT_STATUS``, ``CNT_BOUNDARY``, the count words
  and ``CNT_ERR_SLOT``) have no stated reset value, and we expect 0.
- A CNT_CMD write while busy can only be placed by timing. The test first
  measures how long a lone read stays busy with status reads back to back,
  and it fails as not reached when the second of two back-to-back writes
  falls outside that window.

.. list-table::
   :header-rows: 1
   :widths: 24 18 58

   * - test
     - set
     - content
   * - ``counter_reset_values``
     - ``top_counter_regs``
     - every counter register, ``ERR_INJECT`` and ``IRQ_STATUS`` read at
       E3, three counter reads before the initialization ends (zero counts,
       boundary 0), ``VERSION`` 0x00000101 and a write to it
   * - ``counter_select_and_map``
     - ``top_counter_regs``
     - ``CNT_SEL`` read-back with unnamed bits, ``CNT_CMD`` reading 0,
       ``CNT_CMD`` writes with no command bit (status, boundary and counts
       kept), writes to the read-only counter registers, every partial
       strobe on the counter registers, ``ERR_INJECT`` and ``VERSION``,
       unaligned addresses (``CNT_SEL`` and ``CNT_STATUS`` read after each)
       and the gap from 0x0188
   * - ``counter_command_bits``
     - ``top_counter_regs``
     - read, read with clear (alone and with ``[0]``), clear of a kind
       with every combination whose highest bit is ``[2]``, the other kind
       left as it is, reads of ids that differ above the build's counter
       index
   * - ``counter_command_while_busy``
     - ``top_counter_regs``
     - a read followed at once by a clear of the kind or a read with clear,
       and a read with clear followed by a clear of the kind; the second
       write is ignored
   * - ``counter_error_registers``
     - ``top_counter_regs``
     - ``ERR_INJECT`` read-back with unnamed bits, ``[6:5]`` used by the
       walk while ``[8:7]`` and the slot-operation fields stay, one walk
       restart on an ACL and on a route counter with ``irq`` raised by cause
       6 and dropped by its clear, ``CNT_ERR_CNT`` read twice,
       refused partial clears and the full clear, ``CNT_ERR_SLOT`` kept and
       read-only, counting from zero after the restart
   * - ``counter_interrupt``
     - ``top_counter_regs``
     - cause 6 through ``IRQ_TEST``, ``IRQ_ENABLE`` read-back of seven
       causes, the ``irq`` level with cause 6 enabled and not, clears of
       other causes and of cause 6, partial strobes refused
   * - ``counter_errors_under_traffic``
     - ``top_counter_errors``
     - the six error cases, found by updates, alternately on route and ACL
       counters, each followed by five aimed lookups and a read of every
       counter
   * - ``counter_errors_of_idle_counters``
     - ``top_counter_errors``
     - the six error cases, found by the walk: a restart for a double error
       in both copies, otherwise counts kept and a read of the second copy
       exact one walk later
   * - ``counter_errors_seen_by_host_reads``
     - ``top_counter_errors``
     - the six error cases, found by host reads. A read, a read with
       clear and a read again report ``CNT_STATUS.error`` with zero counts
       exactly when the second copy is uncorrectable, the next command
       clears the bit, and after the next aimed update the read is exact,
       with one restart for both copies bad. The background counter is read
       and cleared under the stream
   * - ``counter_errors_back_to_back``
     - ``top_counter_errors``
     - four aimed lookups in consecutive cycles and two more 20 cycles
       apart, after a double error in both copies (route and ACL), a single
       error in the first copy and a double error in the second copy. A
       double error in both copies may restart the counter at any aimed
       lookup after the first or go unseen, and every other case stays exact

The cover points ``top.counter.error.*`` take the finder (update, walk,
host read), the copies and the number of code bits of every case, and
``top.counter.command`` takes each command kind of ``counter_command_bits``
and the CNT_CMD writes with no command bit, while busy and with a partial
strobe.

Not covered yet:

- Counts above 32 bits (``CNT_PKT_HI``, ``CNT_BYTE_HI``) and the wrap of
  the counts and of ``CNT_ERR_CNT``. The byte count needs about 262,000
  lookups of the longest packet to pass 2\ :sup:`32`.
- An update and a host read of the same counter in one cycle with a
  planted error.

CI and regress runs
-------------------

The top-level sets run on three simulation builds of ``sol_tcam_top``, all
from the same RTL:

.. list-table::
   :header-rows: 1
   :widths: 14 22 34 30

   * - build
     - array
     - file list
     - runs
   * - release
     - 16 banks of 256 rows
     - ``dv/top/tb.f``
     - five sets in ``make ci``, the release forms and
       ``top_router_sizes`` in ``make regress``
   * - compact
     - 16 banks of 32 rows
     - ``dv/top/tb_compact.f`` (define ``SOL_CFG_COMPACT``)
     - the sixteen-bank sets of ``make ci``
   * - layout
     - 2 banks of 64 rows
     - ``dv/top/tb_layout.f``
     - the layout sets of ``make ci``

The compact build is a test build only. The release and layout builds are
the shipped ones, and ``make ci`` keeps their lint and elaboration.
``top_seq_wrap`` and its release form add the define
``SOL_SEQ_START=-4096``, which starts the sequence counters 4,096 lookups
below the wrap. The
``cao`` and ``plo`` unit sets take the compact size by the same define.

``make ci`` runs lint and elaboration of the two shipped builds, every test
set, the coverage runs that the drop list below keeps, every proof task of
``make formal`` and every mutant row as the jobs of one make. The
expected seconds of each job are kept in ``dv/ci_seconds.txt``, which
``dv/ci_jobs.py table build/ci`` writes again from the times of a run.
``dv/ci_jobs.py order`` turns them into a start order by a list schedule over
the cores that make is given: every ready job starts longest first, and a
coverage run is placed where its model is expected to be built. The order
has to carry this, because make puts off a job whose prerequisite is still
running to the end of its list. A coverage run that is reached early waits
for the time file of its build. ``make ci-expect`` prints the time that the
schedule expects on two and on eight cores, about 75 and 19 minutes on commit
daa4bec. The release runs of that commit timed ``.ci/run`` on a clean clone
(README, Measured results).

A job never stops make. Its output and wall time are kept in ``build/ci``,
and the checks at the end decide the result. The log closes with the lint
and elaboration results, the proof report, the coverage report, the mutant
outcomes, the ten slowest jobs and, as its last line, the test count.

A mutant's test run stops at its first failed case, which is already a kill.
Kills count only when the same set passes on the unchanged RTL, and in
``make ci`` that clean run is the test job of the set itself, with the same
seed.

``make regress`` runs the release forms below and ``top_router_sizes``, the
coverage runs of the release-size models (Coverage runs) and the proof
tasks whose names end in ``_long``, which ``make ci`` and ``make formal``
leave out. Every job gets ``SOL_REGRESS=1``, and the run fails on any
failed case, proof or coverage run. A release form (``NAME_release`` in
``dv/tests.mk``) runs the test module of its compact set on the release
build.

Every top-level set draws its stimulus from seeds written in its tests, and
``SIM_SEED`` (``make test-NAME SIM_SEED=N``) is the run seed that shifts
them all (``dv/gen/solgen/seeds.py``). Under its default of 1 each test keeps
its written seeds, so ``make ci`` repeats its stimulus. Under any other
value each seed is mixed with the run seed, the generated route tables
included. ``make regress`` runs every compact top-level set again under the
run seeds 2 to 5 (``NAME_seedN`` in ``dv/tests.mk``), without coverage.

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - set
     - ``make ci``
     - ``make regress``
   * - ``top_errors``, ``top_regs``, ``top_reg_edges``, ``top_reset``, ``top_random``,
       ``top_random_init``, ``top_scrub``, ``top_scrub_shadow``,
       ``top_refresh``, ``top_lost``, ``top_acl``, ``top_acl_repair``, ``top_route``,
       ``top_route_latency``, ``top_bankmove``, ``top_bankmove_errors``,
       ``top_frozen_order``, ``top_limits``, ``top_frozen_recovery``,
       ``top_frozen_recovery_nodes``, ``top_seq_wrap``, ``top_counter_regs``,
       ``top_counter_errors``, ``top_state_reads``
     - compact build
     - the same tests on the release build
   * - ``cao``
     - the four cases that need sixteen banks (``test_renumber``,
       ``test_drop``, ``test_latency_full``, ``test_deep_trie``), compact
       size
     - all 24 cases at the release size
   * - ``plo``
     - compact size
     - release size
   * - ``top_smoke``, ``top_latency``, ``top_tables``, ``top_acl_fill``,
       ``top_wide_last_quad_release``
     - release build
     - coverage run only
   * - ``top_router_sizes``
     - one form only, not run (``top_route_latency`` and ``top_acl`` measure
       the update latency on tables of one or two banks)
     - release build
   * - ``cao_layout``
     - all 24 cases at the layout size, one form only
     - not run
   * - ``top_layout``, ``top_scrub_layout``, ``top_acl_layout``,
       ``top_route_fill``, ``top_route_latency_layout``,
       ``top_route_repair``, ``top_wide_last_quad``
     - layout build, one form only
     - not run
   * - unit sets and proof harness simulations (``fv_*``)
     - one form only
     - not run

The route engine cases left to ``cao_layout`` reach the same commands, pool
moves and trie shapes in two banks of 64 rows. ``test_node_store_fill`` in
particular fills every bank of the layout build, so the shared node store
comes nearer to full there than in the four of sixteen banks it uses at the
release size.

Coverage runs
-------------

Each make builds the Verilator models its own coverage runs need, once per
toplevel, file list and defines:

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - make
     - models
     - coverage runs
   * - ``make ci``
     - compact and layout block tops, the unit testbenches
     - every set of ``make ci`` on these models, less the proof harness
       simulations and the sets in ``COV_DROPPED``
   * - ``make regress``
     - release block top, ``sol_cao`` and ``sol_plo`` at the release size
     - every release form, ``top_router_sizes``, and the five release-size
       sets of ``make ci``
   * - ``make coverage-release``
     - none
     - reports the runs of the two above together

``make ci`` never builds the release block top under Verilator, because
that model alone took 882 s to build. Its five release-size sets therefore
have no coverage run in CI, and they run under coverage in ``make regress``
instead. The fills of ``top_acl_fill`` and the last-quad tests of
``top_wide_last_quad_release`` also run, on smaller builds, in the kept
coverage runs of ``top_acl_layout`` and ``top_wide_last_quad``.
``top_smoke``, ``top_latency`` and ``top_tables`` have no such sibling, so
their coverage comes from ``make regress`` alone. The CI figures below do
not count any of the five.

The release coverage figure is that of ``make coverage-release``. It merges
the coverage files of ``make ci`` (``build/coverage``) and of ``make
regress`` (``build/regress/coverage``) in the same tree, so both must have
run there first, and it checks the same thresholds and exclusions.

Every set keeps its test run in ``make ci``, but 36 sets have no coverage
run there. They are listed in ``COV_DROPPED`` in ``dv/coverage/coverage.mk``.
``make coverage-redundant`` was run on the RTL of commit 9abd725 over the
coverage files of all 54 sets of the CI coverage stage, from one ``make
coverage COV_DROPPED=`` run in which every set passed. It found that each
dropped set reaches no line, branch or cover point bin under ``rtl/`` that
the 18 kept sets do not also reach. We dropped them one at a time, the most
expensive first by the expected seconds in ``dv/ci_seconds.txt``, and
counted again after each drop. No unit has changed since (``COV_UNJUDGED``
is empty).

Over those files, ``make coverage-report`` gives the same figures with and
without the dropped sets:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - measure
     - RTL of commit 9abd725, 18 kept sets
   * - lines
     - 3,324 of 3,326 (99.9%)
   * - branches
     - 1,304 of 1,320 (98.8%)
   * - cover points
     - 32 points, 231 of 231 bins

These are the figures of the coverage runs of ``make ci`` only. On the
release commit daa4bec the same runs gave 3,330 of 3,332 lines and 1,300 of
1,316 branches, with every bin hit. The release coverage figure (``make
coverage-release``) needs the coverage files of a whole ``make regress`` run
in the same tree. For release 1.0 the coverage files of the two-core
``.ci/run`` were copied into the tree of the ``make regress`` run, with their
source paths rewritten to that tree, and the merge gave the same figures as
``make ci`` alone: the release-size runs reach no line or branch that the
compact, layout and unit runs miss.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - point
     - bins
   * - ``top.cmd.opcode_x_status``
     - every opcode and unknown opcodes against OK, MALFORMED, TABLE_FULL and
       KEY_MISSING, where the opcode can reach the status
   * - ``top.cmd.reason``
     - reasons 1 to 14
   * - ``top.route.opcode_x_status``
     - ROUTE_INSERT, ROUTE_DELETE and HIT_QUERY on a managed route table
       against every status they can reach
   * - ``top.route.case``
     - a present-key rewrite, Case I, Case II and an unforced insert, and
       deletes with the hole above and below the pool
   * - ``top.route.insert_moves``, ``top.route.delete_moves``
     - successful updates with no move, one, and two or more
   * - ``top.route.hit_query``
     - a route HIT_QUERY returning 0 and 1
   * - ``top.route.winner``
     - a route winner in R4 and in R6
   * - ``top.acl.opcode_x_status``
     - ACL_INSERT, ACL_DELETE and HIT_QUERY on a managed table against every
       status they can reach
   * - ``top.acl.insert_moves``, ``top.acl.delete_moves``
     - successful updates with no move, one, two to seven, and eight or more
   * - ``top.acl.tie``
     - a lookup whose best matching class holds several matching rules
   * - ``top.scrub.event``
     - a parity error, a corrected shadow word and an uncorrectable one,
       each seen found
   * - ``top.table.entry_width``
     - a successful SLOT_WRITE in R4, R6, A4 and A6
   * - ``top.lookup.table_x_rank``
     - a winner in each table at rank 0 and at a later rank
   * - ``top.lookup.two_tables``
     - one lookup with both a route and an ACL winner
   * - ``top.commit.boundary``
     - a SLOT_WRITE commit with lookups ``N - 1`` and ``N`` taken in
       consecutive cycles, per table
   * - ``top.commit.bank_move``
     - the same for a BANK_MOVE commit
   * - ``top.bankmove.kind``
     - a join with no slide, with an up slide and with a down slide, a
       leave, a rank change and a move between the two engines, each in a
       managed table that holds entries
   * - ``top.bankmove.frozen_refusal``
     - a command refused because its table is frozen
   * - ``top.acl.wide_last_quad``
     - an A6 rule moved into the last quad of a bank by an upper-class
       shift, by a delete ripple, by a lower-class shift from the next bank
       and by a BANK_MOVE slide, and one shifted on into the next bank
   * - ``top.csr.register_x_access``
     - reads of every register, writes of every writable one, partial
       strobes on RW registers, unmapped addresses

Not covered yet
---------------

- SHADOW_ERROR from an uncorrectable move source of a managed ACL table,
  and the frozen state, by the reference model. The model does not know
  which slots a move reads. ``test_top_bankmove_errors``,
  ``test_top_limits`` and ``test_top_frozen_recovery`` check these cases
  against expectations written in the tests, from the slots the bank-write
  monitor reports.
- The refresh queue with correctable associated-data words. Inside a
  refresh window the result does not tell whether a lookup met the old
  word, so ``top_refresh`` plants uncorrectable words only. A command that
  plants a new fault in an entry whose refresh waits is not checked,
  because the model does not place the refresh against the command's write.
- A scrub repair of an ACL rule below the pool, and of a rule moved by a
  delete. ``scrub_repair_of_moving_rule`` covers an insert above the pool.
- A move source made uncorrectable after its check on the first move of
  a delete ripple or the first slide of a BANK_MOVE, and on a slide of a
  bank that changes rank within its own managed table. The top-level
  upset tests fail the first move of an insert and later moves or slides
  only.

A read of the top-level testbench against the interface specification
found these checks missing. The block's behaviour in each case is not
known to be wrong, but a fault there would pass the sets above.

- The moves of route updates in sets without the bank-write monitor
  (``top_random``, ``top_errors``, ``top_bankmove_errors``,
  ``top_frozen_recovery`` and the other sets built on their benches) are
  checked against ``L`` only. The move count, the tighter limit and the
  distance bound run only where the monitor runs. The ACL moves of those
  sets are checked against the model's class count, with either count
  allowed for a delete whose class holds other rules.
- The freeze ahead of reasons 4 and 5 of a HIT_QUERY on a frozen route
  table, at the top level. ``frozen_before_state_checks`` covers reasons 12
  and 14 on a frozen ACL table only. The command unit's testbench covers
  the route case (``test_frozen_route_query``).
- ACL placement in the error sets. ``top_bankmove_errors`` and the frozen
  recovery sets do not turn on the bank-write monitor, so the ACL monitor
  does not run there, and it stops checking a table that a command froze.
  The side of the pool on which each class lies (ACL classes section of the
  placement note) is not checked, because the interface specification
  states class order only.
- ACL commit timing outside the aimed phase. The latency figures of the
  pipelined phase of ``acl_fill_a6``, ``acl_fill_a4`` and the layout fill
  tests still come from the completion's commit sequence number. Only the
  aimed phase finds the commit from the answers.
- A HIT clear whose B transfer is held back by BREADY. ``hit_clear_edges``
  runs with BREADY high, where B follows W by two cycles.
- A hit bit carried across a move. No test queries hits of an entry that
  was hit while it moved.
- A mix of the ``lo`` and ``hi`` fields of one RANGE word. One lookup
  sees one range bit, which a mixed comparator leaves at the old or the new
  value for any port, so only the lookups outside the write's window can
  show it.
- Array registers past the layout build's size. ``top_reg_edges`` runs on
  the compact build (HIT words 16 to 127) and in its release form, where
  no array word lies past the build.
- Leaving the frozen state in the model. The model never clears a freeze
  and does not apply the exception to reason 13, so the frozen sets check
  against expectations written in the tests.
