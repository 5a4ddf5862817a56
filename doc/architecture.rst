Solstice-TCAM architecture
==========================

The block searches 16 banks of 256 ternary rows once per cycle and returns
a route and an ACL result 16 cycles after each request. Lookups flow through
a fixed pipe that never stalls. Every change to the array goes through one
slot writer, which executes slot operations in order and stamps each with
the sequence number of the first lookup that sees it. The port-level rules
are in the interface specification (interface.rst). This note covers the
units, the pipe and the interfaces between units.

Sizes come from the package ``sol_pkg``. A build define picks the size: the
release build is 16 x 256 x 80, ``SOL_CFG_LAYOUT`` gives 2 x 64 x 80 for the
layout, and ``SOL_CFG_PROOF`` gives 1 x 8 x 4 for the proofs.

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
                     |
   m_axis_cpl <------+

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
     - per-bank 1R1W associated-data RAMs with SECDED, refresh requests on
       errors
   * - ``sol_result``
     - result assembly, miss defaults, result stream, counter events
   * - ``sol_cmd``
     - command reassembly, format and state checks, dispatch, completions
   * - ``sol_slot_writer``
     - the single writer of banks, associated data, shadow store and hit
       bits; initialization clear; sequence stamps
   * - ``sol_bankmap``
     - bank map, BANK_MOVE at a sequence boundary, per-stage map copies
   * - ``sol_csr``
     - AXI4-Lite registers, profiles, comparators, hit bits, counters,
       interrupt
   * - ``sol_tcam_top``
     - structural top and reset synchronizer

Shared pieces are the RAM wrappers (``sol_ram_1p``, ``sol_ram_1r1w``), the
clock-gate wrapper, the reset synchronizer, the SECDED encoder and decoder and
a FIFO. Each RAM wrapper has a behavioral model for simulation and maps to
the PDK's macros for synthesis under ``SOL_MACROS``. Assertions sit in bound
checker modules named after their unit with a ``_chk`` suffix.

The trie, the route and ACL placement engines, and the scrub are not built
yet. Their place is fixed: the engines issue slot operations through the same
writer port as ``sol_cmd``, and the scrub drives the bank read ports and the
writer's refresh and shadow-fix ports, which are tied off for now.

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
     - capture header, profile number, tag and sequence number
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
     - result assembly and counter events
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
the write.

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
     - associated data and its shadow copy only
   * - REFRESH
     - group rewritten from the shadow store when it executes
   * - CHECK
     - shadow source read and checked, nothing written
   * - HIT_QUERY
     - hit bit read and optionally cleared at the operation's boundary
   * - SHADOW_FIX
     - one shadow word read, corrected and written back without a gap

An operation that retires the old copy of a moved entry carries the copy's
slot, and its hit-bit operation ORs the retired bit into the copy.

The shadow store is four row-interleaved one-port RAMs, so an aligned quad
is one access. Flat row ``f = bank * BANK_ROWS + row`` lives in RAM ``f mod
4`` at address ``f / 4``. Each word holds x, y, valid, associated data and
owner, under SECDED.

The writer serves the initialization first. After it, the engine port and
the refresh and shadow-fix ports take turns, so a refresh waits at most one
engine operation.

Commands
--------

``sol_cmd`` reassembles beats into a buffer, checks the format, then checks
the state against the committed map, the valid counts and the table modes.
It executes one command at a time through the writer or the map unit and
queues one completion per command. The last beat of a command is held until
the previous command is finished and the completion queue has room, so the
command latency is measured from that beat.
