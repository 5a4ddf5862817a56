Solstice-TCAM interface specification
=====================================

Solstice-TCAM is a single-clock block that searches a ternary array of
16 banks of 256 rows of 80 bits once per cycle. Each lookup returns a route
result and an ACL result exactly 16 cycles after its request. The array is
changed only by commands, which execute one at a time in arrival order and
become visible to lookups at an exact lookup sequence number. This document
is what is seen at the ports and registers. It is complete enough to write a
reference model from, and where two requests can meet on one resource it
gives the outcome or says that the order is free.

Sizes are given for the release build. The layout build has 2 banks of 64
rows, and the compact build, which is simulated only, has 16 banks of 32
rows. Everything below scales with the bank count (``NUM_BANKS``), the rows
per bank (``BANK_ROWS``) and the row width (80 bits in every build).

Ports
-----

All ports are synchronous to ``clk``. Stream ports follow AXI4-Stream and the
register port follows AXI4-Lite.

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - port
     - dir
     - width
     - use
   * - ``clk``
     - in
     - 1
     - 400 MHz clock
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low, released synchronously inside
   * - ``s_axis_req_tvalid``, ``s_axis_req_tready``
     - in, out
     - 1
     - lookup request handshake
   * - ``s_axis_req_tdata``
     - in
     - 256
     - header-field vector
   * - ``s_axis_req_tuser``
     - in
     - 34
     - [3:0] profile, [19:4] tag, [33:20] packet length in bytes
       (Per-entry counters)
   * - ``m_axis_res_tvalid``
     - out
     - 1
     - result valid (no TREADY, see below)
   * - ``m_axis_res_tdata``
     - out
     - 64
     - result
   * - ``m_axis_res_tuser``
     - out
     - 24
     - [11:0] counter id of the route winner, [23:12] counter id of the ACL
       winner, each 0 when that side has no hit or has its error flag set
   * - ``s_axis_cmd_tvalid``, ``s_axis_cmd_tready``, ``s_axis_cmd_tlast``
     - in, out, in
     - 1
     - command beats, TLAST on the last beat of a command
   * - ``s_axis_cmd_tdata``
     - in
     - 128
     - command beat
   * - ``m_axis_cpl_tvalid``, ``m_axis_cpl_tready``
     - out, in
     - 1
     - completion handshake, one beat per command
   * - ``m_axis_cpl_tdata``
     - out
     - 128
     - completion
   * - ``s_axil_awvalid``, ``s_axil_awready``
     - in, out
     - 1
     - register write address handshake
   * - ``s_axil_awaddr``
     - in
     - 16
     - register write address
   * - ``s_axil_awprot``
     - in
     - 3
     - ignored
   * - ``s_axil_wvalid``, ``s_axil_wready``
     - in, out
     - 1
     - register write data handshake
   * - ``s_axil_wdata``
     - in
     - 32
     - register write data
   * - ``s_axil_wstrb``
     - in
     - 4
     - byte strobes, only 0xF writes (see Registers)
   * - ``s_axil_bvalid``, ``s_axil_bready``
     - out, in
     - 1
     - register write response handshake
   * - ``s_axil_bresp``
     - out
     - 2
     - OKAY (0) or SLVERR (2)
   * - ``s_axil_arvalid``, ``s_axil_arready``
     - in, out
     - 1
     - register read address handshake
   * - ``s_axil_araddr``
     - in
     - 16
     - register read address
   * - ``s_axil_arprot``
     - in
     - 3
     - ignored
   * - ``s_axil_rvalid``, ``s_axil_rready``
     - out, in
     - 1
     - register read data handshake
   * - ``s_axil_rdata``
     - out
     - 32
     - register read data
   * - ``s_axil_rresp``
     - out
     - 2
     - OKAY (0) or SLVERR (2)
   * - ``irq``
     - out
     - 1
     - level interrupt

Reset
-----

``rst_n`` is asserted asynchronously and released through a two-stage
synchronizer. Call E1 the first rising edge of ``clk`` at which ``rst_n`` is
high. During reset and until E3 every ready and valid output is low.

- ``s_axis_req_tready`` rises at E3 and stays high until the next reset. The
  first request can be accepted at the edge after E3.
- ``s_axil_awready``, ``s_axil_wready`` and ``s_axil_arready`` can first be
  high at E3.
- ``s_axis_cmd_tready`` stays low until the initialization has cleared every
  bank row and shadow word, which takes at most 4,096 cycles from E2 (release
  build). ``STATUS.init_done`` rises when it has finished, and
  ``s_axis_cmd_tready`` follows one cycle later.

Reset empties every table: every bank is unassigned, every table is raw,
every row is invalid, every configuration register but SCRUB_CTRL (0x3),
every counter (the per-entry counters included) and every hit bit is zero,
the sequence counter restarts at 0,
and every lookup and command in flight is dropped without a result or
completion.

Lookups
-------

Request
~~~~~~~

A request is one beat. ``s_axis_req_tready`` is high whenever the block is
out of reset, because the lookup pipe never stalls. Every accepted request
takes the next sequence number, starting from 0 after reset and wrapping at
2\ :sup:`32`. Byte ``b`` of the header vector is ``tdata[8b+7:8b]``. A field of
several bytes at offset ``o`` is read in network order, byte ``o`` being the
most significant. Bytes past 31 read as zero.

The 4-bit profile selects one of 16 profiles (see the register map). A
profile enables at most one route table and at most one ACL table and says
how the keys are built.

Keys
~~~~

The route key is 160 bits:

- ``key[159:148]`` is the low 12 bits of the 16-bit field at ``vrf_offset``
  (the VRF);
- the address follows from ``key[147]`` downwards: 4 bytes at ``addr_offset``
  when ``route_v6`` is 0 (``key[147:116]``), 16 bytes when it is 1
  (``key[147:20]``);
- every other bit is zero.

The ACL key is 320 bits. Byte ``k`` (0 to 39) is ``key[319-8k -: 8]`` and its
source is ``acl_byte_sel[k]``:

.. list-table::
   :header-rows: 1

   * - selector
     - byte
   * - 0 to 31
     - header byte
   * - 32, 33
     - source-port range bits [15:8], [7:0]
   * - 34, 35
     - destination-port range bits [15:8], [7:0]
   * - 36
     - the profile number, zero extended
   * - 37 to 63
     - zero

Source-port range bit ``i`` is set when ``RANGE[i].lo <= port <= RANGE[i].hi``
for the 16-bit field at ``src_port_offset``, and destination-port bit ``i``
likewise with ``RANGE[16+i]`` and ``dst_port_offset``. The comparison is
unsigned, and a comparator with ``lo > hi`` never matches.

Tables and matching
~~~~~~~~~~~~~~~~~~~

There are four tables. A bank belongs to at most one table at a time, and
the table fixes the number of rows per entry.

.. list-table::
   :header-rows: 1

   * - id
     - table
     - rows per entry
     - compared with
   * - 0
     - IPv4 route (R4)
     - 1
     - route key [159:80]
   * - 1
     - IPv6 route (R6)
     - 2, aligned
     - route key [159:0]
   * - 2
     - IPv4 ACL (A4)
     - 2, aligned
     - ACL key [319:160]
   * - 3
     - IPv6 ACL (A6)
     - 4, aligned
     - ACL key [319:0]

An entry of ``n`` rows holds a ternary value of ``80n`` bits. Its first row
(lowest row number) holds the most significant 80 bits. Each stored bit
matches key 0, key 1, or either (don't care). An entry matches a key when it
is valid and every bit matches.

The route table of a lookup is R6 when the profile's ``route_v6`` is set and
R4 otherwise, and it is searched only when ``route_en`` is set. The ACL table
is A6 or A4 by ``acl_v6`` and is searched when ``acl_en`` is set.

Table order is the bank's rank within its table (rank 0 first), then the row
number. The route result is the first matching entry of the route table in
table order, and the ACL result is the first matching entry of the ACL table.
In a raw table every entry position is chosen by the host, so the first
match is exactly defined. In an ACL table in managed mode, rules of one class
are unordered, and when several rules of the best matching class match, any
of them is a correct answer (the order is free).

Result
~~~~~~

``m_axis_res`` has no TREADY. The receiver must take a result in every cycle
in which ``m_axis_res_tvalid`` is high, which AXI4-Stream permits. A request
transferred at clock edge ``t`` has its result transferred at edge ``t+16``
(``m_axis_res_tvalid`` is high in the cycle that ends at that edge), whatever
else the block is doing (commands, bank moves, refreshes). Results leave in
request order with one cycle per result and no gaps other than the request
gaps.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - value
   * - [15:0]
     - tag
     - the request's tag
   * - [35:16]
     - next hop
     - associated data [19:0] of the route winner; the profile's
       ``default_next_hop`` on a route miss or when the route table is not
       searched; 0 when ``route_error`` is set
   * - [59:36]
     - action
     - associated data [23:0] of the ACL winner; the profile's
       ``default_action`` on a miss or when the ACL table is not searched; 0
       when ``acl_error`` is set
   * - [60]
     - route_hit
     - the route table was searched and an entry matched
   * - [61]
     - acl_hit
     - the ACL table was searched and an entry matched
   * - [62]
     - route_error
     - the route winner's associated data had an uncorrectable error or
       was poisoned (Lost entries)
   * - [63]
     - acl_error
     - the ACL winner's associated data had an uncorrectable error or was
       poisoned

An entry's associated data is 36 bits: [23:0] are the next hop ([19:0])
or the action, and [35:24] are its counter id (Per-entry counters).
Associated data is protected by SECDED, the counter id included. A single-bit error is corrected in
the result and counted. A syndrome that names no code position counts as
uncorrectable. Any error seen by a lookup, correctable or not,
raises its interrupt cause and requests a refresh of the entry from the
shadow store. A poisoned word (Lost entries) is the exception. When the
route and the ACL winner of one lookup both have code errors, both are
counted and both are requested, the route one first. When the shadow copy
is correctable, lookups that win the entry after the refresh has executed get
the correct value. When the shadow copy is uncorrectable too, the entry is
lost and the refresh poisons its associated data (Lost entries). A refresh
leaves the hit bit as it is.

Refresh requests wait in one queue of four places and are executed in queue
order. The queue follows these rules:

- A lookup accepted at edge ``t`` makes its requests at edge ``t+10``, the
  route request ahead of the ACL request.
- A request is compared with the requests in the queue in the cycle before
  that edge. One whose slot is already there is merged with it and changes
  nothing. Otherwise it takes the next place, or is dropped and counted in
  REFRESH_DROP_CNT when every place is taken. Two requests dropped at one
  edge count two.
- The two requests of one edge are not compared with each other, because
  the route and the ACL winner never sit in the same bank. A place that the
  route request takes at an edge is taken for the ACL request of that edge.
- The writer takes the request at the head of the queue. A request taken at
  edge ``e`` counts as in the queue for requests made at ``e``, and its place
  is free for requests made at ``e+1`` and later.
- A refresh taken at edge ``e`` that writes the entry is seen by every lookup
  accepted at edge ``e+32`` or later, until a later write of the entry
  commits. A lookup accepted before that edge can see the old or the
  refreshed word, and one that sees the old word makes a request again,
  which can take a place of its own.
- Reset drops every request in the queue.
- A refresh that uses an armed ERR_INJECT field plants that fault again in
  the entry it writes. A refresh that poisons an entry writes only its
  associated data, so it uses an armed ``ERR_INJECT[1:0]`` and leaves
  ``ERR_INJECT[4:2]`` armed.

Lost entries
~~~~~~~~~~~~

An entry is lost when a shadow word of its group is uncorrectable, because
its key and data can then no longer be restored. The writer keeps a lost
mark for every row, and the associated-data word carries a poison bit
under its code.

- Any slot operation that reads shadow words and finds one uncorrectable (a
  refresh, a check of the shadow sweep, a command's source check or move)
  looks for the first entry of its group, in row order, that has an
  uncorrectable row not yet marked. The entry width is that of the bank's
  table, one row for a bank in no table. If there is one, the find marks
  every uncorrectable row of that entry, counts one in SHADOW_ERR_CNT,
  captures the lowest of those rows in SHADOW_ERR_SLOT and raises cause 2.
  Other entries of the group are left as they are, so a later find reports
  them. The group of a shadow sweep check is an aligned quad, and that of
  every other operation is the one entry it reads. A find whose uncorrectable rows are all marked counts nothing,
  captures nothing and raises nothing. A command that makes a find fails
  as its own rules say, marked or not.
- A refresh that finds any shadow word of its group uncorrectable writes no
  bank row and no shadow word. It writes the entry's associated data
  poisoned (data 0 with the poison bit set) when its request came from the
  parity scrub or from a lookup that saw the word uncorrectable. A request
  that merges with a waiting one makes it poisoning when its own lookup saw
  the word uncorrectable. A refresh requested only by lookups that
  corrected the word writes nothing and leaves every ERR_INJECT field
  armed, so the word stays correctable and those lookups keep requesting.
- A lookup whose winner's word is poisoned, after the correction of any
  single-bit error, gets that side's error flag and 0 in its field, as for
  an uncorrectable word. It makes no refresh request, counts in neither
  AD_CORR_CNT nor AD_UNCORR_CNT, leaves AD_ERR_SLOT as it is and raises no
  cause. Its hit bit is set as for any winner. A word with an uncorrectable
  code error is counted, captured and requested as in Result, whether or
  not its poison bit was set.
- Lookups accepted before edge ``e+32`` of the poisoning refresh's take can
  still read the old word and request again. Such a request is taken as
  any other, finds the rows marked, writes the poisoned word again and
  counts nothing.
- A row's lost mark is removed by every write of good data to its shadow
  word: the WRITE of an insert, an ACL replace or a SLOT_WRITE, the rewrite
  of a present route key, a MOVE or slide into the row, an INVALIDATE, the
  write-back of a corrected word, the initialization and reset. The poison lasts until the next write of the
  entry's associated data, which every one of these but the INVALIDATE
  makes. An invalidated entry is never won, so its stale poison is never
  seen.
- A command whose move source is lost fails as for any uncorrectable
  source, with no moves (or frozen, Frozen tables), and the entry stays lost
  and poisoned. A delete of a lost entry never reads its shadow word and
  ends the loss. The command's detail names its first failing source in
  move order. Checks of later sources that were already issued still run,
  and their finds count by the rules above, so SHADOW_ERR_CNT and
  SHADOW_ERR_SLOT can also reflect them.
- A free row whose shadow word is uncorrectable is marked, counted and
  captured like any other row. Its word is replaced when the table next
  writes the row.
- With no command running, lookups every cycle whose winners are at most
  four lost entries and one entry whose associated data has a code error
  and whose shadow words are good, with that entry won at least once in
  every eight lookups, take the good entry's refresh within 256 cycles of
  the first lookup that sees its error.

Software learns of a lost entry from cause 2 and SHADOW_ERR_SLOT and
recovers it by writing it again: ROUTE_INSERT of the same key, ACL_INSERT
of the same rule id and class, or SLOT_WRITE of the same entry. A delete
also ends the loss. In a managed table nothing tells software which route
or rule holds a slot, so it rewrites every route of the table (a present
key costs one write and no moves) or replaces every live rule. The parity
sweep cannot repair a bank row of a lost entry, so such a row with a
parity error is found, counted in PARITY_ERR_CNT and refreshed again on
every bank sweep. Each of those refreshes poisons the word again and
counts nothing in SHADOW_ERR_CNT.

Sequence numbers and commit
---------------------------

Every command that changes what lookups see does so with one write, its
commit. The commit has a sequence number ``N``, reported in the completion:
lookups with sequence numbers below ``N`` see the state before the command,
and lookups ``N`` and later see the state after it. No lookup sees any other
state. Commits of later commands have equal or larger numbers, and several
commands commit at the same ``N`` when no request arrives between them.
Sequence numbers wrap, so two commits are ordered by the sign of their
difference modulo 2\ :sup:`32`, which holds while they are less than
2\ :sup:`31` lookups apart (5.3 s at one lookup per cycle).

For a command that changes no lookup-visible state (a failed command,
TABLE_MODE, HIT_QUERY), ``commit_seq`` is the sequence number of the first
lookup not yet searched when the command was decided. It is ordered with the
other commands' numbers in the same way. HIT_QUERY reports the boundary at
which its read took effect. Associated-data and hit-bit changes
follow the same boundary as the command's other effects, including for
HIT_QUERY, whose read and clear take effect exactly between lookups
``commit_seq - 1`` and ``commit_seq``.

Commands
--------

Stream and acceptance
~~~~~~~~~~~~~~~~~~~~~

A command is one to seven 128-bit beats, the last with TLAST.
``s_axis_cmd_tready`` is a register. It is high while no command executes
(STATUS[1] is 0), the route engine has finished its trie bookkeeping, the
initialization has finished and the completion queue has room, and it drops
in the cycle after a last beat is accepted. Accepting the last beat
starts execution, and the update latency targets are measured from that edge
to the commit. Queueing of commands happens upstream of the block. Beats past
the seventh are accepted and discarded until TLAST, and the command completes
MALFORMED with reason 2.

Commands execute one at a time in arrival order. Each produces exactly one
completion, and completions leave in command order. ``m_axis_cpl`` follows
TREADY normally. A full completion queue holds every beat of the next
command, and a completion is never dropped.

Beat 0
~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - [7:0]
     - opcode
   * - [31:16]
     - tag, returned in the completion
   * - [33:32]
     - table id
   * - [127:34]
     - opcode fields below; bits not named are reserved and ignored

.. list-table::
   :header-rows: 1
   :widths: 18 8 30 44

   * - opcode
     - code
     - beat 0 fields
     - beats
   * - ROUTE_INSERT
     - 0x01
     - [47:40] prefix length, [59:48] VRF, [83:64] next hop, [107:96]
       counter id
     - 2: beat 1 holds the address (R4 in [31:0], with [127:32] ignored; R6
       in [127:0])
   * - ROUTE_DELETE
     - 0x02
     - [47:40] prefix length, [59:48] VRF
     - 2, as ROUTE_INSERT
   * - ACL_INSERT
     - 0x03
     - [47:40] class, [59:48] rule id, [87:64] action
     - 1 + 2V: V value beats then V mask beats, V = 2 (A4) or 3 (A6); with a
       route table id, V of that table (1 for R4, 2 for R6)
   * - ACL_DELETE
     - 0x04
     - [59:48] rule id
     - 1
   * - SLOT_WRITE
     - 0x05
     - [43:40] bank, [55:48] row, [63] valid, [87:64] associated data
       [23:0], [107:96] counter id
     - 1 + 2V, V = 1 (R4), 2 (R6, A4), 3 (A6)
   * - BANK_MOVE
     - 0x06
     - [43:40] bank, [50:48] destination (0 to 3 a table, 4 none), [59:56]
       rank; the table id is ignored, and so is the rank for destination 4
     - 1
   * - TABLE_MODE
     - 0x07
     - [40] managed
     - 1
   * - HIT_QUERY
     - 0x08
     - [63] clear; raw table: [43:40] bank, [55:48] row; managed route table:
       [47:40] prefix length, [59:48] VRF; managed ACL table: [59:48] rule id
     - 2: beat 1 holds the route address, otherwise ignored

Ternary data of ``W`` bits (80 per row of the entry) is sent as a value ``V``
and a care mask ``M``. Value beat ``i`` holds ``V[128i+127:128i]`` and mask
beat ``i`` holds ``M[128i+127:128i]``; bits past ``W`` are ignored. A bit with
``M`` set matches ``V``; a bit with ``M`` clear is don't care and its ``V`` bit
must be 0.

A route prefix of length ``L`` in VRF ``v`` is the entry of value
``{v, address, zeros}`` whose mask covers the 12 VRF bits and the first ``L``
address bits, laid out as the route key.

Completion
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - [7:0]
     - opcode of the command, as received
   * - [15:8]
     - status
   * - [31:16]
     - tag
   * - [63:32]
     - commit sequence number
   * - [79:64]
     - number of moves the command made
   * - [80]
     - HIT_QUERY: the entry's hit bit before any clear
   * - [127:96]
     - detail: the failing slot for SHADOW_ERROR (bank in [15:8], row in
       [7:0]) with [16] set when the command froze its table and [17] set
       (slot 0) when it was refused because its table is frozen, the
       reason code for MALFORMED, the source slot of a skipped restore hop
       for a ROUTE_DELETE that completes OK, 0 otherwise

Bits not named are 0, and [80] is 0 except for a HIT_QUERY that completes
OK.

.. list-table::
   :header-rows: 1

   * - status
     - code
     - meaning
   * - OK
     - 0x00
     - done
   * - TABLE_FULL
     - 0x01
     - insert of a new key into a table with no free slot or no bank; no moves
   * - KEY_MISSING
     - 0x02
     - delete of an absent route or a dead rule id; no moves
   * - MALFORMED
     - 0x03
     - format or state check failed; no state change
   * - SHADOW_ERROR
     - 0x04
     - a move source in the shadow store is uncorrectable (no moves, or the
       moves made before a source failed after its check), or the table is
       frozen (no state change)

Checks
~~~~~~

Format checks use the command alone. State checks use the state that every
earlier command left. A command that fails a check changes nothing.

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - reason
     - MALFORMED case
     - applies to
   * - 1
     - unknown opcode
     - all
   * - 2
     - beat count other than the opcode's (TLAST early or late)
     - all
   * - 3
     - table id of the other kind (a route opcode on an ACL table or the
       reverse)
     - route and ACL opcodes
   * - 4
     - prefix length over 32 (R4) or 128 (R6)
     - ROUTE_*, HIT_QUERY on a managed route table
   * - 5
     - address bits set past the prefix length
     - ROUTE_*, HIT_QUERY on a managed route table
   * - 6
     - value bit set under a don't-care mask bit (only when valid for
       SLOT_WRITE)
     - ACL_INSERT, SLOT_WRITE
   * - 7
     - class over 63
     - ACL_INSERT
   * - 8
     - bank outside the array, row outside the bank, or row not aligned to
       the table's entry width
     - SLOT_WRITE, BANK_MOVE, HIT_QUERY (raw form)
   * - 9
     - destination over 4
     - BANK_MOVE
   * - 10
     - the table is managed (SLOT_WRITE, raw HIT_QUERY form) or raw
       (ROUTE_*, ACL_*)
     - state
   * - 11
     - the bank does not belong to the command's table
     - SLOT_WRITE, HIT_QUERY (state)
   * - 12
     - the bank holds valid rows
     - BANK_MOVE (state)
   * - 13
     - the table owns banks, unless it is frozen and set raw
     - TABLE_MODE (state)
   * - 14
     - ACL insert to a live rule id with another class
     - ACL_INSERT (state)
   * - 15, 16
     - not used (reserved)
     - none

When several checks fail, the lowest reason number is reported. The form of
HIT_QUERY follows the table's mode, so its reasons 4, 5 and 8 are state
checks.

SLOT_WRITE
~~~~~~~~~~

Writes the aligned entry at ``{bank, row}`` of a raw table with the given
ternary value and associated data, or invalidates it when ``valid`` is 0 (its
value and mask beats are then ignored but must be present). It commits in one
write, clears the entry's hit bit at the same sequence boundary, and makes no
moves.

BANK_MOVE
~~~~~~~~~

Moves an empty bank (no valid row) from its table, or from no table, to the
destination table or to no table. Leaving a table closes the gap. In a raw
table the bank takes rank ``min(rank, n)``, where ``n`` is the number of
banks the table owns without it, and the banks at that rank and behind it
move back by one. A move to the bank's own raw table changes its rank only.

In a managed table, with or without entries, the bank is placed next to the
free entries. Let ``E`` be the entries per bank (256 for R4, 128 for R6 and
A4, 64 for A6) and let the table's free entries be the positions ``pf`` to
``pe - 1`` in table order, taken after the bank has left when it moves
within its own table. The bank takes the command's rank clamped to the
range ``ceil(pf / E)`` to ``floor(pe / E)``, so an empty managed table
behaves as a raw one. When that range is empty the free entries lie inside
one bank ``P`` of rank ``k = floor(pf / E)``. The bank then takes rank ``k``
when ``pf - kE <= (k+1)E - pe`` and rank ``k + 1`` otherwise, and the entries
of ``P`` between the new bank and the free entries slide across it: each
moves to the same row of the new bank, at most ``E / 2`` of them.
The slides start at the entry of ``P`` next to the new bank and go toward
the free entries.

Every slide source is checked in the shadow store first, and an
uncorrectable one fails the command with SHADOW_ERROR, no switch and no
moves. The switch then commits at a sequence number like any other command,
and because the bank is empty no lookup answer changes. The slides follow
the switch. Each copies one entry and then retires its source, so lookups
keep answering from the state after the switch, and hit bits stay with
their entries. The completion carries the switch's sequence number and the
number of slides as moves. A BANK_MOVE that joins or leaves a frozen table
is refused (Frozen tables).

TABLE_MODE
~~~~~~~~~~

Sets a table that owns no banks to raw or managed. Every table can be
managed: the route tables by the route engine and the ACL tables by the ACL
engine. A frozen table can also be set raw while it owns banks (Frozen
tables).

HIT_QUERY
~~~~~~~~~

Returns the hit bit of one entry in the completion and, when ``clear`` is set,
clears it. A query of an invalid raw entry is OK and returns its bit. In a
managed ACL table the entry is named by its rule id, and a dead id or an id of
the other table fails with KEY_MISSING. In a managed route table it is named
by prefix length, VRF and address (beat 1), and an absent route fails with
KEY_MISSING. The bit reports whether any lookup with a sequence number below
``commit_seq`` won this entry since the bit was last cleared. A lookup at
``commit_seq`` or later sets it again after the clear.

ACL_INSERT and ACL_DELETE
~~~~~~~~~~~~~~~~~~~~~~~~~

These need a managed ACL table (reason 10 otherwise). A rule is named by
its 12-bit rule id, and the ids are shared by the two ACL tables: a live id
belongs to one table. The engine keeps every rule of class ``c`` ahead of
every rule of class ``c+1`` in table order, and rules of one class in any
order. So an ACL lookup returns a rule of the best (lowest numbered) class
that matches, and when several rules of that class match, any of them is a
correct answer (the order is free).

- ACL_INSERT of a dead id into a table with a free entry adds the rule and
  completes OK with the number of moves it made (at most 31).
- ACL_INSERT of a dead id into a table with no free entry or no bank fails
  with TABLE_FULL and no moves.
- ACL_INSERT of a live id of the same table and class replaces the rule's
  value, mask and action at one commit with no moves, even in a full table,
  and clears its hit bit. A live id of another class or table is MALFORMED
  (reason 14).
- ACL_DELETE of a live id of the table removes the rule (at most 32 moves
  after the commit). A dead id or an id of the other table fails with
  KEY_MISSING.
- A move source in the shadow store that is uncorrectable fails the command
  with SHADOW_ERROR before any write, with the first failing slot in the
  detail.

Moves. The free entries of a managed ACL table lie between classes 31 and
32. An insert into class ``c`` moves one rule of every non-empty class
between ``c`` and the free entries (classes ``c+1`` to 31 when ``c`` is
below 32, classes 32 to ``c-1`` otherwise). A delete moves one rule of each
of the same classes, and one more of its own class when other rules of that
class remain, unless the deleted rule sat at the end of its class next to
the free entries. Because the order inside a class is free, either count is
correct for such a delete.

Latency targets: an ACL insert or delete commits within 384 cycles of the
acceptance of its last beat.

ROUTE_INSERT, ROUTE_DELETE
~~~~~~~~~~~~~~~~~~~~~~~~~~

These need a managed route table (reason 10 otherwise). A route is named by
its VRF, prefix length and address, and the table keeps the routes of every
VRF. A lookup's route result is the longest matching prefix of the lookup's
VRF in the route table, because the engine keeps every route ahead of the
routes that cover it in table order (chain-ancestor order).

- ROUTE_INSERT of a key that is present rewrites its next hop and its
  counter id at one commit with no moves, even in a full table. The hit bit is kept. The rewrite
  writes the whole entry (key, next hop and shadow word) from the command
  and reads no shadow word, so it also restores a lost entry.
- ROUTE_INSERT of a new key into a table with a free entry adds the route
  and completes OK with the number of moves it made.
- ROUTE_INSERT of a new key into a table with no free entry or no bank fails
  with TABLE_FULL and no moves. A table accepts routes until every entry of
  its banks holds one.
- ROUTE_DELETE of a present key removes the route. Its commit is the
  invalidation of the route's entry, and the moves that return the freed
  entry to the pool follow it, so they are counted in the completion but
  never change an answer. An absent key fails with KEY_MISSING.
- A move source in the shadow store that is uncorrectable fails an insert,
  or a delete before its commit, with SHADOW_ERROR before any write, with
  the first failing slot in the detail. A delete never fails on the shadow
  word of the route it removes, and a delete that has committed completes
  OK unless a source turns uncorrectable after its check (Frozen tables).
  When the source of its restore hop (below) is uncorrectable, the hop is
  skipped, the slot is reported in the detail, and the find is counted as
  any other (Lost entries).

Moves. Let ``L`` be the number of routes on the longest chain of the
table before or after the command, where a chain is a sequence of routes of
one VRF each covering the next. A route command makes at most ``L`` moves.
When the distance bound below held before the command, an insert or a
delete's ripple needs at most ``floor(L/2) + 1``. A delete can add one
restore hop of one move when the bound allows it.

Distance bound. The placement follows CAO_OPT (Shah and Gupta, Fast
incremental updates on Ternary-CAMs for routing lookups and packet
classification, section III-B). Its invariant says that every prefix ``p``
is stored with at most ``D/2`` prefixes between ``p`` and a free entry, where
``D`` is the length of ``LC(p)``, the longest chain through ``p``. The engine
keeps this for the chains an insert shifts and restores it by one hop after
a delete when the hop is next to the pool. It lapses in these known cases,
which never affect an answer:

- a delete of an ancestor shared by several chains (each chain needs its
  own hop)
- an insert of a new short prefix above several chains
- a violator whose hop source is not next to the pool
- a delete whose restore hop is refused by the move cap, or skipped
  because its source is uncorrectable
- a Case II insert whose side of the pool is chosen by the length of
  ``LC(q)`` where ``LC(x)`` would choose the other side

The README's known issues give the sequences and the tests count the lapses.

Latency targets: an IPv4 route insert or delete commits within 256 cycles of
the acceptance of its last beat and an IPv6 one within 640. The commit of
a delete waits for the trie descent, the read of the route next to the
pool, the ripple chain and the checks of its sources, so its latency grows
with the depth of the trie (two cycles per level). The trie
bookkeeping of an insert runs after its completion is queued, while a
delete's completion follows its bookkeeping and restore hop. The next
command waits for the bookkeeping either way (``s_axis_cmd_tready`` stays
low).

Frozen tables
~~~~~~~~~~~~~

Every move source is checked before a command writes anything, but a
second upset can make a checked source uncorrectable before its move. That
move writes nothing, and the find is counted and captured as any other
(Lost entries). Every later slot operation of the command writes nothing, the command
completes with SHADOW_ERROR, detail[16] set and the source's slot, and its
moves field counts the moves made before the failure. The command's table
(for BANK_MOVE the table the slides ran in) is then frozen, as
TABLE_MODES[7:4] shows:

- Lookups keep answering from it. No entry is lost. At most one entry is
  present twice, in two places next to each other in table order, with the
  same value and associated data, so lookups answer as before a failed
  insert or after a failed delete, and the slides of a failed BANK_MOVE
  leave every entry exactly once.
- Every later ROUTE_*, ACL_* and HIT_QUERY command of the table, and every
  BANK_MOVE that joins or leaves it (a move of one of its banks within it
  included), completes with SHADOW_ERROR, detail[17]
  set, and changes nothing. The format checks (MALFORMED reasons 1 to 3, 6,
  7 and 9, and 4, 5 and 8 where they are format checks) come first, and the
  freeze comes before every state check, so such a command never reports a
  state reason.
- The other tables are not affected.

TABLE_MODE raw clears the freeze of one table, and a reset clears them all.
The raw mode is taken although the table owns banks, and the table keeps its
rows, so no lookup answer changes: a lookup searches a raw and a managed
table alike. Its engine forgets it first: the rule ids of a frozen ACL
table become dead, and the routes of a frozen route table leave the trie,
whose nodes return to the shared store. The command commits at the first
lookup not yet searched when it is decided, and TABLE_MODES changes with
its completion. Software can then invalidate the rows with SLOT_WRITE, move
the emptied banks away, make the table managed again once it owns no banks,
and insert its entries again. Invalidating every entry from the last entry
of the last bank back to the first keeps every answer right or a miss,
because an entry is removed only after every entry behind it in table order.

Hit bits
--------

Every row has a hit bit, and an entry's hit bit is the bit of its first row.
The bits of the other rows of a wide entry stay 0. A lookup sets the bit of
each winning entry, also when its associated data is uncorrectable. Every
write or invalidation of an entry by a command clears its bit at its commit,
except the rewrite of a present route key, which keeps it, and a move, whose
bit follows the entry at the retirement of its old slot. The bits are read
through the HIT registers and cleared by writing ones to them, or read and
cleared in order with commands by HIT_QUERY. In a managed table
entries move, so only HIT_QUERY names an entry reliably, and a HIT register
clear clears whichever entry holds that row at the time. A lookup accepted
eight or more edges before the W transfer of a HIT register clear has its set
cleared, a lookup accepted after the B transfer keeps it, and a lookup
accepted in between may do either.

Per-entry counters
------------------

Every lookup that wins an entry adds one packet and the request's packet
length (``s_axis_req_tuser[33:20]``, 0 to 16,383 bytes) to that entry's
counter, for the route winner and the ACL winner alike. The lookup pipe,
its 16-cycle latency and its answers do not change.

Counter ids. A counter belongs to an id, not to a slot. The id is
``[35:24]`` of the entry's associated data, so it is stored and checked with
the data and travels with it through every move, slide, AD_WRITE of a
present route key, refresh and scrub repair. Moves never touch a counter,
and both copies of a moving entry count into the same counter.

- There are two kinds, route and ACL, with one counter per id each. Ids are
  12 bits in every build. The release build keeps 4,096 counters per kind.
  A smaller build keeps one counter per row of its array (512 in the compact
  build, 128 in the layout build) and uses the low bits of the id, so ids
  that differ only above those bits share a counter there, in counting,
  reads, clears and error injection alike. The counter index
  is the id modulo the number of counters.
- A route inserted by ROUTE_INSERT takes the counter id of beat 0
  ``[107:96]``, a raw entry written by SLOT_WRITE takes ``[107:96]`` of its
  beat 0, and a managed ACL rule takes its rule id. ACL_INSERT of a live id
  keeps the id.
- Software owns the ids. Entries of one kind that carry the same id share a
  counter, and nothing checks against it. A delete leaves the counter's
  value, so software can read the final count of a deleted entry. The
  block zeroes a counter only when software clears it and at reset.
- ROUTE_INSERT of a present key rewrites the next hop and the counter id
  together at its commit sequence ``N``: lookups below ``N`` count into the
  old id and lookups from ``N`` on into the new one.

What is counted. A lookup counts into the route counter of its route
winner and into the ACL counter of its ACL winner, each at most once. A
miss, a table that is not searched, and a winner whose result has its
error flag set (an uncorrectable or poisoned associated-data word, whose id
cannot be trusted) count nothing. A corrected word counts into its
corrected id. ``m_axis_res_tuser`` carries the counted ids, 0 for a side
that counted nothing, so a receiver can tell which entry was counted. When
several rules of the best matching ACL class match, which of them wins is
free (Tables and matching), and so which of their counters counts is free
too; the result's TUSER names the one that counted.

Counts wrap: the packet count is 40 bits and the byte count 56 bits. Each
counter word is protected by SECDED over both counts and kept in two
copies, written together. An update reads the first copy, and the second
as well whenever no host read of its kind uses it in that cycle, and
corrects a single-bit error. An update of the same counter as the host read
of its cycle takes that read's word as its second copy. When every copy it
read is uncorrectable, the update counts one in CNT_ERR_CNT, captures the
kind and counter index in CNT_ERR_SLOT, raises cause 6, and restarts the
counter from its own increment. When both kinds find such a word in one
cycle, CNT_ERR_CNT goes up by two and CNT_ERR_SLOT keeps the route kind.
Both copies are written with the corrected sum.

A refresh walk visits every counter of a kind in turn in the cycles in
which that kind has neither an update nor a host read, reads it as an
update of increment zero would, and writes it back corrected, with the same
error rules. It never delays an update. A full walk takes NUM_COUNTERS such
free cycles. At the router's line rate (2x100GbE, at most 297.6 million
lookups per second) at least one cycle in four is free, but a stream that
wins an entry of the kind in every cycle stops the walk until it ends.

Host reads. Software selects a counter in CNT_SEL and writes CNT_CMD:

- A read (``[0]``) returns in CNT_PKT and CNT_BYTE exactly the counts of the
  lookups numbered below CNT_BOUNDARY that counted into the counter since
  it was last zeroed (or since reset), and sets CNT_STATUS.done.
- A read with clear (``[1]``) does the same and zeroes the counter at the
  same boundary: the lookups from CNT_BOUNDARY on count from zero. No
  lookup is counted twice or lost between two reads with clear.
- A clear of the kind (``[2]``) zeroes every counter of the selected kind at
  one boundary, reported in CNT_BOUNDARY. It returns no counts (CNT_PKT and
  CNT_BYTE read 0).
- A read is taken in order with the lookups: its boundary ``B`` is the
  sequence number of the first lookup whose counting follows it. ``B`` is
  never below the commit sequence of a completion that left
  ``m_axis_cpl`` before the edge of the CNT_CMD write's W transfer, so a
  read issued after a delete's or a rewrite's completion holds every count
  of the old entry or id. ``B`` is at most the sequence number of the first
  request accepted 16 or more edges after the W transfer.
- CNT_STATUS.busy is set from the W transfer of the command until done is
  set, which takes at most 40 cycles under any traffic: the read waits at
  most 24 cycles for its boundary and then completes in a fixed number of
  cycles.
- A read whose value comes from its copy of the counter word and finds it
  uncorrectable sets CNT_STATUS.error, returns zero counts and zeroes
  nothing, also for a read with clear. It counts nothing in CNT_ERR_CNT.
  The next update or refresh of the counter in a cycle without a host read
  of its kind reads both copies and rewrites them.
- A host read takes its word from the second copy, unless an update of
  the same counter is still in flight, whose sum it takes instead.
- A read of a counter in the first cycle after reset returns zero counts.
  Reset clears every counter register (CNT_SEL, CNT_STATUS, CNT_BOUNDARY,
  the count words, CNT_ERR_CNT and CNT_ERR_SLOT read 0).

``ERR_INJECT[6:5]`` plants one or two code-bit errors in the next write of
the counter that CNT_SEL selects in the cycle of that write, in the copies
that ``ERR_INJECT[8:7]`` select, so that software can test every case
above. The write uses the field also when ``ERR_INJECT[8:7]`` selects no
copy. An update that follows an update of the same counter by one or two
cycles takes the sum in flight, so it neither sees nor counts an error
planted by that write, and its own write replaces the word. An arming write
in the cycle of a use wins. The refresh walk also
writes every counter in turn, so with free cycles an armed field is used
within one walk of the kind's counters; while every cycle has an update of
the kind, it waits for the next update of its counter.

Registers
---------

Registers are 32 bits wide. Only full-word writes are accepted: a write with
``WSTRB`` other than ``0xF`` changes nothing and returns SLVERR. An address
that the register table does not list is outside the map. An address
outside the map or not a multiple of 4 returns SLVERR, and a read of it
returns 0. Inside the map every access returns OKAY: bits not named read 0
and ignore writes, a write to a read-only register is ignored, and a read of
a write-only register returns 0. A write takes effect at an edge after its
W transfer and no later than its B transfer. The slave serves one access at
a time, a write before a read when both are waiting. A write is waiting
once both its AW and its W are offered. Access types: RO read only, RW read
and write, W1C write one to clear, WO write only, WC read only with any
write clearing it (reads never clear).

.. list-table::
   :header-rows: 1
   :widths: 18 22 10 50

   * - address
     - name
     - access
     - content
   * - 0x0000
     - ID
     - RO
     - 0x534F4C54
   * - 0x0004
     - CONFIG
     - RO
     - [7:0] banks, [23:8] rows per bank, [31:24] row width
   * - 0x0008
     - STATUS
     - RO
     - [0] init_done, [1] set from the acceptance of a command's last beat
       until its completion is queued
   * - 0x000C
     - SEQ
     - RO
     - sequence number of the next request
   * - 0x0010
     - IRQ_STATUS
     - W1C
     - sticky causes, bits below
   * - 0x0014
     - IRQ_ENABLE
     - RW
     - one enable per cause
   * - 0x0018
     - IRQ_TEST
     - WO
     - a one sets that cause
   * - 0x001C
     - ERR_INJECT
     - RW
     - [1:0] number of code bits (0 to 2, 3 acting as 2) to invert in the
       next associated-data write, [3:2] likewise in the next shadow word
       write (the first row that it stores), [4] invert the parity of the first row of
       the next bank write; each field clears itself when used by a slot
       operation (refreshes included, the initialization excluded), and an
       arming write in the cycle of a use wins. [6:5] number of code bits
       (0 to 2, 3 acting as 2) to invert in the next write of the counter
       that CNT_SEL selects, in the first copy when [7] is set and in the
       second copy when [8] is set; [6:5] clears itself when used by any
       write of that counter (refresh walk included), and [8:7] stay
   * - 0x0020
     - TABLE_MODES
     - RO
     - bit ``t`` set when table ``t`` is managed, bit ``4 + t`` when it is
       frozen
   * - 0x0024
     - VERSION
     - RO
     - [15:8] major release, [7:0] minor release, 0x00000101 for release 1.1
   * - 0x0030
     - SCRUB_CTRL
     - RW
     - [0] bank sweep enable, [1] shadow sweep enable; reset value 0x3
   * - 0x0034
     - SCRUB_PASSES
     - WC
     - completed bank sweeps
   * - 0x0038
     - PARITY_ERR_CNT
     - WC
     - bank rows found with a parity error and refreshed
   * - 0x003C
     - PARITY_ERR_SLOT
     - RO
     - [31] valid, [15:0] bank and row of the last parity error
   * - 0x0040 + 4k
     - BANK_MAP[k]
     - RO
     - byte ``i`` of word ``k`` (0 to 3) describes bank ``4k+i``: [7]
       assigned, [6:5] table, [3:0] rank
   * - 0x0080 + 4b
     - VALID_COUNT[b]
     - RO
     - [8:0] valid rows in bank ``b`` (0 to 15)
   * - 0x0100 + 16t
     - LOOKUP_CNT[t]
     - WC
     - lookups that searched table ``t``
   * - 0x0104 + 16t
     - HIT_CNT[t]
     - WC
     - lookups that hit in table ``t``
   * - 0x0108 + 16t
     - UPDATE_CNT[t]
     - WC
     - SLOT_WRITE, insert and delete commands on table ``t`` completed OK
   * - 0x0140
     - AD_CORR_CNT
     - WC
     - corrected associated-data errors seen by lookups
   * - 0x0144
     - AD_UNCORR_CNT
     - WC
     - uncorrectable associated-data errors seen by lookups
   * - 0x0148
     - CMD_ERR_CNT
     - WC
     - completions with a status other than OK
   * - 0x014C
     - SHADOW_ERR_CNT
     - WC
     - finds of uncorrectable shadow words not marked lost before (Lost
       entries)
   * - 0x0150
     - AD_ERR_SLOT
     - RO
     - [31] valid, [15:0] ``{bank, row}`` of the last associated-data error
   * - 0x0154
     - SHADOW_ERR_SLOT
     - RO
     - [31] valid, [15:0] ``{bank, row}`` of the last counted uncorrectable
       shadow word
   * - 0x0158
     - REFRESH_DROP_CNT
     - WC
     - refresh requests dropped because the refresh queue was full
   * - 0x0160
     - CNT_SEL
     - RW
     - [11:0] counter id, [16] kind (0 route, 1 ACL); selects the counter
       of CNT_CMD and of ``ERR_INJECT[8:5]``
   * - 0x0164
     - CNT_CMD
     - WO
     - [0] read the selected counter, [1] read it and zero it, [2] zero
       every counter of the selected kind; the highest set bit acts, and a
       write while CNT_STATUS.busy is set or with none of them set is
       ignored
   * - 0x0168
     - CNT_STATUS
     - RO
     - [0] busy, [1] done, [2] error: the read found its copy uncorrectable
       and cleared nothing; [1] and [2] are cleared when a command starts
   * - 0x016C
     - CNT_BOUNDARY
     - RO
     - sequence boundary of the last command: it counted the lookups
       below it
   * - 0x0170
     - CNT_PKT_LO
     - RO
     - packet count [31:0] of the last read
   * - 0x0174
     - CNT_PKT_HI
     - RO
     - [7:0] packet count [39:32]
   * - 0x0178
     - CNT_BYTE_LO
     - RO
     - byte count [31:0] of the last read
   * - 0x017C
     - CNT_BYTE_HI
     - RO
     - [23:0] byte count [55:32]
   * - 0x0180
     - CNT_ERR_CNT
     - WC
     - counter words that an update or the refresh walk found
       uncorrectable in every copy it read
   * - 0x0184
     - CNT_ERR_SLOT
     - RO
     - [31] valid, [16] kind, [11:0] counter index of the last word counted
       in CNT_ERR_CNT
   * - 0x0200 + 4i
     - RANGE[i]
     - RW
     - [15:0] lo, [31:16] hi; ``i`` 0 to 15 source port, 16 to 31 destination
   * - 0x0400 + 64p + 4w
     - PROFILE[p] word w
     - RW
     - profile fields below
   * - 0x1000 + 4k
     - HIT[k]
     - W1C
     - bit ``j`` of word ``k`` (0 to 127) is the hit bit of flat row
       ``32k + j``, where flat row is ``bank * BANK_ROWS + row``

In a smaller build, the words of BANK_MAP, VALID_COUNT and HIT past the
build's own banks and rows, up to the release extent above, read 0 and
ignore writes. Their response is free (OKAY or SLVERR).

ID, CONFIG and VERSION identify the block. ID is the same in every build,
CONFIG tells the builds apart by their size, and VERSION gives the release.

WC counters wrap at 2\ :sup:`32`. An event in the cycle in which a
clearing write takes effect is counted after the clear, and an event
between the W and the B transfer can fall on either side of it. A lookup
accepted at edge ``t`` counts in AD_CORR_CNT and AD_UNCORR_CNT at edge
``t+10``, and in LOOKUP_CNT, HIT_CNT and the per-entry counters of its
winners at edge ``t+11``. LOOKUP_CNT counts every lookup whose profile
selects the table, whether or not the table owns banks. When the
route and the ACL winner of one lookup both have associated-data code
errors, the error counters go up by two and AD_ERR_SLOT keeps the route
slot. A poisoned winner is not counted (Lost entries). Slots in
AD_ERR_SLOT and SHADOW_ERR_SLOT have the bank in [15:8] and the row in
[7:0]. UPDATE_CNT, CMD_ERR_CNT and interrupt cause 3 change when the
completion is queued.

Profile words:

.. list-table::
   :header-rows: 1

   * - word
     - fields
   * - 0
     - [0] route_en, [1] route_v6, [2] acl_en, [3] acl_v6, [12:8] vrf_offset,
       [20:16] addr_offset, [28:24] src_port_offset
   * - 1
     - [4:0] dst_port_offset
   * - 2
     - [19:0] default_next_hop
   * - 3
     - [23:0] default_action
   * - 4 to 13
     - ``acl_byte_sel[k]`` in bits [8(k mod 4)+5 : 8(k mod 4)] of word
       ``4 + k/4``
   * - 14, 15
     - reserved

Profile and range registers take effect at once and are not aligned to
sequence numbers. A lookup reads its profile once, in the cycle after its
acceptance, and the comparators once, in the cycle after that, so it never
sees a mix of old and new fields of one register. A lookup accepted before the
edge of a write's W transfer sees the old value, one accepted after the edge
of its B transfer sees the new value, and one accepted at or between those
edges can see either. Software changes a profile in use by writing a spare one
and switching the parser to it.

Interrupt causes (bit of IRQ_STATUS, IRQ_ENABLE and IRQ_TEST):

.. list-table::
   :header-rows: 1

   * - bit
     - cause
   * - 0
     - a lookup corrected an associated-data error
   * - 1
     - a lookup saw an uncorrectable associated-data error
   * - 2
     - an uncorrectable shadow word not marked lost was found
   * - 3
     - a completion carried a status other than OK
   * - 4
     - the scrub found a bank row parity error
   * - 5
     - a shadow word was corrected and written back (scrub, refresh or a
       command's source check)
   * - 6
     - a counter word was uncorrectable in every copy an update or the
       refresh walk read (Per-entry counters)

``irq`` is a register. It is high in the cycle after any cause is set and
enabled in IRQ_STATUS and IRQ_ENABLE, and low in the cycle after none is. A
cause set and cleared in the same cycle stays set.

Scrub
-----

The scrub reads every bank row in turn and checks its parity. A row whose
parity is wrong on two reads in a row is refreshed from the shadow store
(its whole entry), counted in PARITY_ERR_CNT, captured in PARITY_ERR_SLOT and
raises cause 4. A bank sweep covers every row within 20,000 cycles (release
build) while lookups and commands run, and each completed sweep counts in
SCRUB_PASSES. The scrub also asks the writer to check every shadow word in
turn. The shadow sweep asks the writer to check one aligned quad every 16
cycles, so it checks every shadow word within 16,384 cycles (release build)
while the writer takes each check at once. Each check waits like a repair
(Meeting points), so commands and the other repair ports can lengthen a
pass. A word with a single-bit error is corrected and written back (cause 5),
and an uncorrectable word is marked lost and, when it was not marked
before, counted in SHADOW_ERR_CNT, captured in SHADOW_ERR_SLOT and raises
cause 2 (Lost entries). The sweep writes nothing for such a word and does
not poison the entry, because its bank rows and associated data can still
be good. ``ERR_INJECT[4]`` and ``ERR_INJECT[3:2]``
let software plant a parity error or a shadow error and watch the repair.
Clearing a SCRUB_CTRL bit stops that sweep at once, and setting it resumes
the sweep where it stopped. Neither sweep starts before the initialization
has finished.

Meeting points
--------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests that meet
     - outcome
   * - a lookup and a command on one entry
     - by sequence number against ``commit_seq``
   * - a lookup and a profile or range write
     - either value for lookups accepted between W and B, never a mix
   * - a lookup's hit and a HIT register clear
     - see Hit bits: by acceptance edge against the W and B transfers
   * - a lookup's hit and HIT_QUERY
     - by sequence number against ``commit_seq``
   * - a counter event and a clearing write in one cycle
     - the event is counted after the clear
   * - a register read and counter events
     - the value of some cycle between the AR handshake and the R beat
   * - a register read of BANK_MAP, VALID_COUNT or TABLE_MODES and commands
     - the state after some prefix of the completed commands, never a state
       inside a command. Each read takes its own prefix, and a later read
       never takes a shorter one
   * - a refresh from the shadow store and a command's writes to the same
       entry
     - executed in order by the single writer, and the refresh writes the
       entry's contents at the time it executes
   * - a lookup's refresh request and a lost entry
     - no request while the word is poisoned, see Lost entries
   * - a refresh and a command write that both wait while ``ERR_INJECT``
       holds an armed field
     - either uses the field, whichever the writer executes first
   * - a refresh request and a long command
     - the writer takes one repair after every eight command operations, so
       the repair at the head of its queue waits at most eight command
       operations (24 when all three repair ports wait)
   * - two commands
     - strictly in arrival order
   * - a counter read or clear and lookups
     - by sequence number against CNT_BOUNDARY
   * - a counter read and a completion
     - a completion that left before the CNT_CMD write's W transfer is
       below the read's boundary
   * - a counter update and the refresh walk or a host read of the same
       counter in one cycle
     - the update and the read both see every earlier update; the walk
       yields to the update and to the host read
   * - counter errors of both kinds in one cycle
     - CNT_ERR_CNT counts two, CNT_ERR_SLOT keeps the route kind
   * - an ERR_INJECT or CNT_SEL write and a counter write that uses the
       armed field in one cycle
     - the arming write wins; the used field targets the counter selected
       before the write
