# Solstice-TCAM

Solstice-TCAM is a route and ACL lookup block for the packet processor of a
2x100GbE router. It holds 4,096 ternary rows of 80 bits in 16 banks and
answers one lookup per cycle, a route result and an ACL result, exactly 16
cycles after each request. Updates arrive as commands and become visible at
an exact lookup sequence number, so traffic never sees a stall or a state
between two commands. This is release 1.1: release 1.0 with the fixes of
its known issues, the handling of lost entries and per-entry packet and
byte counters (Changes since release 1.0), with the fixes that follow it
(Changes since release 1.1).

```
 s_axis_req ──► sol_keybld ──► sol_tcam_bank x16 ──► sol_prio ──► sol_adram ──► sol_result ──► m_axis_res
   (headers)      profiles,      X/Y rows, valid,  ▲    pair/quad,    SECDED,        defaults,
                  ranges, keys   parity            │    bank merge    1R1W RAMs      16-cycle delay
                     ▲      ▲          ▲           │                     ▲   │ refresh
                     │      │ bank map │ writes    sol_scrub (parity and   │   ▼   requests
  s_axil ──► sol_csr │  sol_bankmap    │           shadow sweeps) ──────►  sol_slot_writer
  irq   ◄──  (registers, hit bits,     └────────────────────────────────── (shadow store, stamps,
            counters, profiles)                                             init clear)
                                                                                 ▲ slot operations
  s_axis_cmd ──► sol_cmd ──────────────────────────────────────────────────────┤
  m_axis_cpl ◄──  (checks, dispatch, completions) ◄──► sol_plo (ACL placement) ─┤
                                                  ◄──► sol_cao (route placement)┘
                                                            ▲
                                                        sol_trie (node store)
```

## Features

Release 1.1 has these features:

- One lookup per cycle with no stall, result 16 cycles after the request.
- Profile-driven key builder: 16 profiles, 32 L4 port range comparators
  that feed range bits into the ACL key, byte crossbar for a 160-bit route key
  and a 320-bit ACL key.
- Four tables (IPv4 and IPv6 routes, IPv4 and IPv6 ACLs) with 1, 2 or 4 rows
  per entry. BANK_MOVE assigns banks to tables at run time, also to and from
  managed tables that hold entries. There the bank is spliced next to the
  free pool, at most half a bank of entries slides across it, and the
  engine renumbers its stored positions.
- Ordered commands with a commit sequence number in every completion:
  ROUTE_INSERT, ROUTE_DELETE, ACL_INSERT, ACL_DELETE, SLOT_WRITE,
  BANK_MOVE, TABLE_MODE and HIT_QUERY.
- Hitless route placement by CAO_OPT in both route tables: a
  path-compressed trie per table in one SRAM node store, Case I and Case II
  inserts with the free pool in the middle, the delete ripple and one
  restore hop, at most L moves per update (L the longest chain), a
  present key's next hop rewritten even in a full table.
- Hitless ACL placement over 64 priority classes with the free pool between
  the upper and lower classes (PLO_OPT generalized to classes), rules named
  by 12-bit rule ids.
- Single slot writer with a SECDED shadow store of every row, associated
  data under SECDED with refresh on error, per-row hit bits, error
  injection, counters and one interrupt. A move source that turns
  uncorrectable after its check stops the command and freezes its table
  (lookups still answered, updates refused) until TABLE_MODE raw or reset.
  An entry whose shadow word is lost is reported once, and its associated
  data is written back poisoned, so lookups flag it without asking for
  refreshes that cannot succeed.
- Background scrub of every bank row's parity and of every shadow word.
- Per-entry packet and byte counters for the route and the ACL winner of
  every lookup (release 1.1). The request carries a 14-bit packet length,
  every entry a 12-bit counter id in its associated data, and the result
  stream the two counted ids in TUSER. Counts are 40 and 56 bits under
  SECDED in two RAM copies, updated at one lookup per cycle per kind
  beside the lookup pipe, and read or cleared exactly at a reported
  sequence boundary through indirect registers, in a fixed time under any
  traffic.
- Identification registers that tell the block, the build and the release
  apart. ID reads 0x534F4C54 in every build, CONFIG gives the banks, rows per
  bank and row width of the build, and VERSION reads 0x00000101 (major 1 in
  [15:8], minor 1 in [7:0], from `VERSION_MAJOR` and `VERSION_MINOR` in
  rtl/sol_pkg.sv).

The ports, registers and command formats are in the Solstice-TCAM interface
specification (doc/interface.rst). The units and the pipe are in the
Solstice-TCAM architecture note (doc/architecture.rst). The register header
is sw/sol_tcam_regs.h.

## Changes since release 1.1

- Reads of BANK_MAP, VALID_COUNT and TABLE_MODES return the state after the
  last completed command, as the interface specification asks (Meeting
  points). They used to read the live state, so a BANK_MOVE with slides or
  a delete ripple showed valid counts of no command boundary, and BANK_MAP
  showed a join before its completion. The register unit now keeps settled
  copies of the three sources, loaded only while STATUS[1] is clear
  (rtl/sol_csr.sv), and its checker asserts that the live state changes
  only inside a command. The top-level set `top_state_reads` reads the
  three registers back to back during BANK_MOVE slides, route inserts and
  deletes in a managed table of two banks, and table mode changes and
  freezes.
- The synchronized reset is timed in every unit layout. Each unit's
  `rst_n` is the synchronizer's output and keeps the port budgets of
  syn/sol_tcam.sdc, so recovery and removal are checked at every set and
  clear pin. The false path stays only on the raw reset, in the top and in
  the synchronizer.
- `make pnr` reports and judges setup, hold, recovery and removal at both
  corners, WC and BC, with the worst paths of each, and fails on a missing
  check (syn/README.rst, Layout).
- The interface specification states nine rules that a reader had to
  guess: the register map's extent, when a register write takes effect,
  when a write is waiting, STATUS[1] and the route engine's bookkeeping
  behind `s_axis_cmd_tready`, the unnamed completion bits, the edges at
  which a lookup counts and the latest counter boundary, the shadow sweep's
  pass, the hit bit of a written entry, and the slide order of a
  BANK_MOVE.

## Changes since release 1.0

The RTL now keeps to the interface specification in the three places where
1.0 departed from it, and the top-level testbench checks what it took from
the block before:

- `ERR_INJECT[4]` plants the parity error in the first row of a pair or
  quad entry only (rtl/sol_tcam_bank.sv).
- The associated-data refresh requests wait in one ordered queue of four
  places, with the merge, drop and order rules of the interface
  specification (Result), and two drops at one edge count two
  (rtl/sol_adram.sv).
- A command of a frozen table is refused as frozen ahead of every state
  check (rtl/sol_cmd.sv), and the commit-order assertion compares sequence
  numbers modulo 2^32 (rtl/sol_cmd_chk.sv).
- The top-level testbench checks the distance bound and the move limits
  after every route command, with each known lapse recognised by its
  condition, and the moves field of every completion against its own count
  from the bank-write interface or the model. An ACL placement monitor
  checks class order, the pool and single copies after every write, and
  the commit of aimed ACL and route updates is found from the lookups'
  answers.
- New top-level sets: `top_reg_edges` (HIT clear, profile and range writes
  at the edges of their timing rules, register map edges), `top_refresh`
  (the refresh queue against its model, refresh visibility, shadow words
  that stay uncorrectable), `top_acl_repair` (a scrub repair of a rule that
  the ACL engine moves), `top_frozen_order` and `top_limits` (first-move
  and slide failures, a full half bank of slides, a restore hop refused by
  the move cap).
- `SIM_SEED` shifts every stimulus seed of the top-level sets, and `make
  regress` runs the compact sets under four other run seeds.
- The register decode of rtl/sol_csr.sv uses named addresses, the unused
  package constants and the scrub's shadow pass pulse are gone, the mutant
  runner ends every process of a row, and the coverage drop list was judged
  again on the current RTL.

### Lost entries and the sequence wrap

- The writer keeps a lost mark per row (rtl/sol_writer_lost.sv). A find of
  an uncorrectable shadow word counts in SHADOW_ERR_CNT, captures
  SHADOW_ERR_SLOT and raises cause 2 once per entry until the entry is
  written again, whichever of the refresh, the shadow sweep or a command
  finds it (interface specification, Lost entries).
- The associated-data word carries a poison bit under its code. A refresh
  of a lost entry that a lookup saw uncorrectable, or that the parity
  scrub asked for, writes the word poisoned, and lookups that win it get
  the error flag with no refresh request and no count. The refresh queue
  keeps with each request whether its lookups saw the word uncorrectable
  (rtl/sol_adram.sv).
- The rewrite of a present route key writes the whole entry from the
  command and reads no shadow word, so it restores a lost route. A shadow
  fix writes back the corrected words of a quad around an uncorrectable
  one.
- A test define (`SOL_SEQ_START`) starts the sequence counters 4,096
  lookups below 2^32, and `top_seq_wrap` runs updates, bank moves and repairs
  across the wrap. The bank map checker orders its stamps modulo 2^32.
- New tests: the set `top_lost` (lost entries beside a repairable one,
  every finder, rewrites, chain moves that meet a lost entry, armed
  injection at a refresh), `top_seq_wrap`, and `frozen_rank_change` in
  `top_frozen_order`. Unit tests of the writer's lost marks and of the
  queue's poison flag.
- The two seed forms that failed on testbench faults pass: ACL fill tests
  take the rules with mask 0 out before their aimed phase, and
  `top_acl_repair` draws rules with distinct values and masks.
- Mutant rows M004 and M028 left the table with their lines, and M053 to
  M055 top up the keybld, adram and writer shares (dv/mutants/draw.py).
  The design review of the lost-entry rules is rows P1 to P12 of
  doc/design_review.rst.

### Per-entry counters (release 1.1)

- A new unit, rtl/sol_stats.sv with one rtl/sol_stats_kind.sv per kind,
  counts one packet and the request's packet length into the counter of
  each lookup's route and ACL winner (interface specification, Per-entry
  counters; architecture note, Counter unit). Each kind has a
  read-modify-write pipe of four stages that takes one update per cycle,
  bypasses every write still in flight and takes its own sum back in the
  next cycle, two RAM copies written together, one zero flag per counter
  for clears, and a refresh walk in the cycles that have neither an update
  nor a host read of the kind.
- The counter id is [35:24] of the associated data, so the associated-data
  word is 37 bits under a 7-bit code and the shadow word grows by 12 bits.
  ROUTE_INSERT and SLOT_WRITE take it from beat 0 [107:96], and an ACL rule
  uses its rule id. Moves, slides, refreshes and repairs carry it with the
  data, and the rewrite of a present route key changes it at its commit.
- `s_axis_req_tuser` is 34 bits with the packet length in [33:20], and the
  result stream has `m_axis_res_tuser` with the counted route and ACL ids.
  Requests of 20 bits as before count one packet and no bytes.
- Registers CNT_SEL, CNT_CMD, CNT_STATUS, CNT_BOUNDARY, CNT_PKT_LO/HI,
  CNT_BYTE_LO/HI, CNT_ERR_CNT and CNT_ERR_SLOT (0x0160 to 0x0184),
  `ERR_INJECT[8:5]`, interrupt cause 6 and VERSION 0x00000101, also in
  sw/sol_tcam_regs.h. A read waits until its boundary has passed the commit
  of every completion that has left, and then completes four cycles after
  it enters the pipe.
- The counter plan was reviewed twice before its RTL (doc/design_review.rst,
  Per-entry counter review, K1 to K5 and L1 to L6).
- Tests: the unit sets `stats` (8 counters, short counts), `stats_layout`,
  `stats_release` and `stats_wrap` (sequence numbers across 2^32) with a
  Python model of the unit (`stats_release` in `make regress`); the
  top-level sets `top_counters` (both kinds
  at one lookup per cycle, a hot flow and alternating ids, reads with
  clear and clears of a kind swept over 16 offsets against a hot flow,
  reads after a delete's and a rewrite's completion, counting through
  moves, slides, scrub repairs and an id rewrite, overlapping ACL rules of
  one class during class shifts, reset in mid-traffic, aliasing ids),
  `top_counters_layout`, `top_counter_errors` (one and two flips in each
  copy and both, found by updates, the walk and host reads),
  `top_counter_regs` (every new register at its edges) and counter reads
  across the sequence wrap in `top_seq_wrap`; `top_counters_long` in
  `make regress` passes 2^32 bytes. The reference model counts every
  lookup by the ids that the result names after checking them against the
  winner, or against the tied ACL rules.
- A checker (rtl/sol_stats_chk.sv) keeps reference counts in every
  simulation of the unit and checks each read exactly at its boundary.
  The proofs of `make formal` run the unit at two counters per kind with
  4-bit counts: the response, clear-of-the-kind and error rules are proved
  unbounded (`stats_clean`, `stats_inject_form`), the exact counts are
  bounded at 13 cycles (`stats_exact`, `stats_inject`) and the boundary
  rules at 30 (`stats_boundary`), with longer forms and the wrap form
  (`stats_wrap_long`) in `make regress`.
- Mutant rows M056 to M058 are the counter unit's share, drawn by
  dv/mutants/draw.py, and the stats set kills all three.

## Use

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

`make ci` runs every check below as the jobs of one make: `make lint`
(Verilator -Wall and slang on both shipped builds), `make elab` (the
synthesis tool's elaboration checks), every set of `make test`, the
coverage runs of `make coverage`, every task of `make formal` (SymbiYosys
proofs at 1 bank of 8 rows of 4 bits) and every row of `make mutants`.
dv/ci_jobs.py orders the jobs by a list schedule over the cores make is
given, from the expected seconds in dv/ci_seconds.txt, and a coverage run
waits for its model. The log ends with the lint and elaboration, proof,
coverage and mutant results, the ten slowest jobs and the test count.

Most sixteen-bank top-level sets, and the `cao` and `plo` unit sets, run in
`make ci` on the compact build, a simulation build of the testbench with
sixteen banks of 32 rows from the same RTL. The release build runs
`top_smoke`, `top_latency`, `top_tables`, `top_acl_fill` and
`top_wide_last_quad_release` in `make ci`. The layout size runs the sets
whose names end in `_layout`, `top_route_fill`, `top_route_repair` and
`top_wide_last_quad`. A set's coverage run is left out only where the
coverage data showed that it reaches no line, branch or cover point bin that
the other sets miss (top-level test plan, CI and regress runs, and Coverage
runs, in doc/testplan.rst).

| build | file list | size | use |
|---|---|---|---|
| release | rtl/sol_tcam.f | 16 banks x 256 rows x 80 bits | shipped; lint, elaboration, `make synth`, five sets of `make ci`, every set of `make regress` |
| layout | rtl/sol_tcam_layout.f | 2 banks x 64 rows x 80 bits | shipped; lint, elaboration, `make synth`, `make pnr`, the layout-size sets of `make ci` |
| compact | dv/top/tb_compact.f | 16 banks x 32 rows x 80 bits | testbench only; the other sixteen-bank sets of `make ci` |

`.ci/run` must end within 90 minutes on two cores and aims at 30 minutes on
eight. The times of the release runs are under Measured results, and `make
ci-expect` prints the time that the list schedule expects from
dv/ci_seconds.txt (about 91 minutes on two cores and 22 on eight for
release 1.1; for the version before it the schedule expected 78 minutes
on two cores and the run took 66.6). After the two-core run of release 1.1
took 90.7 minutes, the release-size unit set `stats_release` and the wrap
form of the counter proofs (`stats_wrap_long`) moved to `make regress`,
which brought the expected two-core time to 88 minutes. The set
`top_state_reads` and its coverage run add about 2 minutes, so `make
ci-expect` now gives 90 minutes on two cores and 23 on eight.

`make regress`, which is run before each release, holds the release-size
forms of the compact sets (`NAME_release`, the same test module on the
release build), `top_router_sizes`, the coverage runs of these and of the
five release-build sets of `make ci` on the release model, the proof
tasks whose names end in `_long`, and every compact top-level set again
under the run seeds 2 to 5 (`NAME_seedN`). `SIM_SEED` is the run seed of
the stimulus: its default of 1 keeps the seeds written in the tests, so
`make ci` repeats its stimulus, and `make test-NAME SIM_SEED=N` shifts
every stimulus seed of the set. `make coverage-release` then reports the
coverage of `make ci` and `make regress` together, which is the release
coverage figure.

Other targets: `make synth`, `make pnr` (layout, proofs and netlist runs of
the layout build, see syn/README.rst), `make model` (the Murphi ordering
models), `make ci-expect` (the time the list schedule expects for `make ci`
on two and eight cores), `make test-list` (the sets of `make test`) and
`make test-NAME` for one test set, a release form included. The tool
commands and versions are in tools/README.rst.

## Measured results

### After release 1.1

The runs below were made on clean copies of the commits named, on one
eight-core machine. Commits after 7e6e9f0 change documents only.

| run | cores | wall time | result |
|---|---|---|---|
| `.ci/run` on a clean clone of 8ee0bcf (the code of 7e6e9f0) with an empty HOME, under `taskset -c 0,1` (make -j2), with the rest of the machine idle | 2 | 73.3 minutes (4,400 s; target 90) | passed, with the same results as the eight-core run below |
| `.ci/run` on a clean clone of 7e6e9f0 with an empty HOME, on every core (make -j8), beside `make synth` for its first 12 minutes | 8 | 23.6 minutes (1,413 s; aim 30) | passed: lint and elaboration of both builds, 667 tests passed and 3 placement model cases skipped, `top_state_reads` among them, 49 proof tasks, coverage 99.9% of lines (3,584 of 3,586) and 98.9% of branches (1,394 of 1,410) with every cover point bin hit, 51 mutants killed and 2 waived of 53 |
| `make pnr` on 5c21e57 (the RTL of 7e6e9f0) | 8 | 22 minutes | passed: 15 units routed with no router DRC violation and proved equal to their RTL with no x left free, no negative setup, hold, recovery or removal slack at WC or BC. Worst setup +390.2 ps at WC (`sol_stats`), worst hold +9.2 ps at BC (`sol_slot_writer`), worst recovery +930.7 ps at WC (`sol_csr`), worst removal +44.2 ps at WC (`sol_cmd`); `layout_smoke` on the netlist and reset from X passed (syn/README.rst, Layout results) |
| `make synth SYNTH_THREADS=8` on 5c21e57, beside `.ci/run` | 8 | 12.5 and 1.9 minutes | passed: release build +59 ps estimated slack at 400 MHz against the 50 ps margin, 1,710,322 cells, 581,332 um2; layout build +188 ps, 237,097 cells, 51,977 um2. By the ideal clock before repair the release build's worst path is -25.0 ps, from the input `m_axis_cpl_tready` through the completion queue to the counter unit's completion target (`target_before_q`), which the run does not judge; release 1.1 (d330a47) gave +72.1 ps on its worst path (Known issues) |

### Release 1.1

The runs below were made on clean clones of commit e7a4ec7, which holds the
RTL and tests of release 1.1, on one eight-core machine, the two `.ci/run`
runs at the same time on separate cores. Later commits move two jobs from
`make ci` to `make regress` and change documents only.

| run | cores | wall time | result |
|---|---|---|---|
| `.ci/run` on a clean clone with an empty HOME, under `taskset -c 0,1` (make -j2), beside the six-core run and then `make regress` on the other cores | 2 | 90.7 minutes (5,442 s; target 90) | passed, with the same results as the six-core run below. The jobs took 1.04 times their expected seconds. This missed the 90-minute target by 42 s |
| `.ci/run` on a clean clone with an empty HOME, under `taskset -c 2-7` (make -j6), beside the two-core run | 6 | 34.3 minutes (2,055 s; aim 30 on eight) | passed: lint and elaboration of both builds, 668 tests passed and 3 placement model cases skipped, 50 proof tasks, coverage 99.9% of lines (3,573 of 3,575) and 98.9% of branches (1,392 of 1,408) with every cover point bin hit (sol_stats.sv and sol_stats_kind.sv at 100% of both), 51 mutants killed and 2 waived of 53 |
| `make regress` on e7a4ec7, under `taskset -c 2-7` (make -j6), beside the two-core run, stopped after 91 minutes so that the release could land | 6 | 91 minutes, 47 of 180 jobs finished | every finished job passed: 17 long proof tasks (`stats_exact_long` bounded at 15 cycles in 1,751 s, `stats_boundary_long` at 60 cycles in 2,270 s, every route task), 15 test sets (`top_counters_long` with 2^32 bytes, and the release forms of 14 compact sets), 11 coverage runs of the release model (`top_counters_release`, `top_counter_regs_release`, `top_counter_errors_release` and `top_seq_wrap_release` among them). The other 133 jobs, most of them seed forms and release forms, did not run, and neither did `make coverage-release` |
| `make synth` on d330a47 (the RTL of e7a4ec7) | 3 threads | 11.9 and 1.6 minutes | passed: release build +60 ps estimated slack at 400 MHz (+72.1 ps by the ideal clock), 1,710,768 cells, 581,328 um2, 288 register-file macros (256 of them counters); layout build +9 ps at its full-period aim (-123.4 ps by the ideal clock), 238,736 cells, 52,060 um2 (syn/README.rst) |
| `make pnr` on d330a47 | 4 | 29 minutes | passed: 15 units routed with no router DRC violation, `sol_stats` among them (11,512 cells, 8 register files, +389.7 ps setup at WC, +20.2 ps hold at BC), no negative setup slack at WC and no negative hold slack at BC, the only checks that this run judged (worst hold +9.7 ps at BC in `sol_slot_writer`), every routed unit proved equal to its RTL with no x left free, `layout_smoke` on the netlist and reset from X passed |

| result | value | measured by |
|---|---|---|
| counter read, from `csr_stats_req_valid` to the response | 5 cycles when the read waits for no completion; the unit adds at most 24 cycles of wait for the boundary, and the top-level sets see CNT_STATUS.done within 40 cycles of the W transfer in every read | `make ci` (stats, top_counters) |
| counting at one lookup per cycle, both kinds | every read and read with clear exact at its boundary, for a hot flow, alternating ids, clears at 16 offsets, through moves, slides, repairs and an id rewrite | `make ci` (top_counters, top_counters_layout) |
| counter proofs at two counters per kind, 4-bit counts | response, clear-of-the-kind and error rules proved unbounded; exact counts with and without clear bounded at 13 cycles, boundary rules at 30 | `make formal` (in `make ci`) |

### Runs after release 1.0

The runs below were made on clean clones on one eight-core machine.
`make regress` ran on commit 10a6845, which holds the RTL of 285bcc0 with
the two seed-form fixes and comes before the lost-entry RTL. The other runs
are of commit 54b953c, the RTL of this version (later commits change only
documents and one bench), or of cff27cb.

| run | cores | wall time | result |
|---|---|---|---|
| `.ci/run` on a clean clone of 54b953c with an empty HOME, under `taskset -c 0,1` (make -j2) | 2 | 66.6 minutes (3,997 s; target 90) | every job ran to its end, and the jobs took their expected seconds (1.00 times dv/ci_seconds.txt over the whole run), while `make regress`, `make synth` and later some test runs used other cores for parts of it. It failed: the command unit's bench still packed slot operations without their new poison field, so `cmd`, `cmd_layout` and the coverage run of `cmd` failed (70 tests), and with them the coverage check and the judgement of the six mutant rows that `cmd_layout` runs. Every other job passed: lint and elaboration of both builds, 528 tests passed and 3 placement model cases skipped, 43 proof tasks. Commit cff27cb adds the field to the bench, after which `cmd` and `cmd_layout` pass and the six rows are killed |
| `.ci/run` on a clean clone of cff27cb with an empty HOME, on every core (make -j8), alone on the machine | 8 | 17.0 minutes (1,021 s; aim 30) | passed: lint and elaboration of both builds, 598 tests passed and 3 placement model cases skipped (the known conflicts of doc/placement.rst), 43 proof tasks, coverage 99.9% of lines (3,360 of 3,362) and 98.8% of branches (1,326 of 1,342) with every cover point bin hit, 48 mutants killed and 2 waived of 50 |
| `make regress` on 10a6845, under `taskset -c 2-7` (make -j6), while other test runs used the machine | 6 | 101.0 minutes (6,060 s) | passed: 144 jobs, 98 test sets with 353 tests (the release forms, `top_router_sizes` and every seed form, `top_acl_seed2` and `top_acl_repair_seed5` included), 27 coverage runs of the release model, 16 long proof tasks (route_part_shape_long in 4,665 s, route_count_long in 1,083 s). `make coverage-release` was not run |
| the `make regress` forms that the lost-entry work added or changed, on the RTL of 54b953c: `top_lost_release`, `top_seq_wrap_release`, the seed forms 2 to 5 of both, and the release forms of `top_refresh`, `top_scrub`, `top_scrub_shadow` and `top_frozen_order` | 4 | about 10 and 2 minutes | passed. `make regress` as a whole was not run on this RTL |
| `make synth` on 8616df2 (RTL of 54b953c), under `taskset -c 2-7` beside the two-core `.ci/run` | 6 | 9.5 minutes (569 s) | passed: release build +90 ps estimated slack at 400 MHz (+433.8 ps by the ideal clock), 1,634,021 cells, 499,994 um2; layout build +134 ps (+127.3 ps), 218,253 cells, 46,753 um2 |
| `make coverage COV_DROPPED=` (every set under coverage) and `make coverage-redundant`, on commit b588cd1, whose RTL is that of 285bcc0 | 7 | 31.7 minutes | passed: 54 sets, the same line, branch and bin figures with and without the 36 dropped sets (doc/testplan.rst, Coverage runs). The drop list was not judged again for the lost-entry RTL, and the new sets `top_lost` and `top_seq_wrap` keep their coverage runs |

`make model` was not run after release 1.0, so its figures below are those
of daa4bec. The figures of `make pnr` under Release 1.0 are superseded by
the run of release 1.1 above.

| result | value | measured by |
|---|---|---|
| ACL and route commit latency, found from the answers of lookups aimed every cycle at the rule or route being inserted or just deleted, from the acceptance of the last beat to the search of the first lookup that sees the change | A6 over 8 banks: worst 59, mean 44.8 cycles (28 updates); A4 of one bank at the release size, 95% full: worst 116, mean 70.5 (24 updates, up to 28 moves); layout build A4: worst 91, mean 55.1; A6: worst 56, mean 31.3 (target 384). R4 over 8 banks, 95% full: worst 65, mean 39.1 (target 256); R6 over 6 banks: worst 64, mean 38.0 (target 640) | `make ci` (top_acl, top_acl_fill, top_acl_layout, top_route_latency) |

### Release 1.0

Release 1.0 is commit daa4bec. Its release runs were all made on that
commit, on a clean clone, on one eight-core machine:

| run | cores | wall time | result |
|---|---|---|---|
| `.ci/run` on a clean clone with an empty HOME, under `taskset -c 0,1` (make -j2), with `make regress` on the other six cores | 2 | 85.3 minutes (5,117 s; target 90) | passed: lint and elaboration of both builds, 520 tests passed and 3 placement model cases skipped (the known conflicts of doc/placement.rst), 43 proof tasks, coverage, 48 mutants killed and 2 waived of 50 |
| the same on every core (make -j8), alone on the machine | 8 | 21.5 minutes (1,289 s; aim 30) | passed, with the same results |
| `make regress`, under `taskset -c 2-7` (make -j6), sharing the machine with the two-core `.ci/run` and later with `make synth` and `make pnr` | 6 | 102.7 minutes (6,162 s) | passed: 88 tests in 17 sets, 22 coverage runs of the release model, 16 long proof tasks |
| `make coverage-release` over the coverage files of the two-core `.ci/run`, copied into the tree of `make regress` with their source paths rewritten to it | 2 | under a minute | passed |
| `make synth` | 6 | 9.6 minutes (573 s) | passed |
| `make pnr`, under `taskset -c 2-7` (two units at a time, three cores each) | 6 | 22.9 minutes (1,371 s) | passed: 14 units routed and proved equal to the RTL, netlist test, reset from X |
| `make model` (make -j2) | 6 | 73 s | passed |

`make formal` runs the same 43 proof tasks as `make ci`, and its figures
are those of the two-core run. Every figure below comes from these runs unless the row
names another commit.

| result | value | measured by |
|---|---|---|
| result latency | 16 cycles at one lookup per cycle, under commands | `make ci` (top_latency) |
| initialization clear | 1,024 cycles at the release size | `make ci` (writer) |
| worst ACL insert, 31 moves, repairs waiting | commits 124 cycles after the engine takes it (target 384 from the last beat) | `make ci` (plo_writer) |
| route update latency, generated tables 95% full with chains up to six, lookups every cycle, ACL updates interleaved, completions held back | compact build, R4 242 routes over 8 banks: worst 74, mean 42.2 cycles (target 256); R6 90 routes over 6 banks: worst 69, mean 37.9 (target 640); worst 3 moves. Release build, R4 243 routes in one bank: worst 74, mean 42.1; R6 243 routes in two: worst 73, mean 40.9 | `make ci` (top_route_latency); `make regress` (top_route_latency_release) |
| route and ACL update latency at router table sizes, 95% full, lookups every cycle, completions held back, scrub on, the other kind's updates interleaved | R4 over 8 banks (1,945 routes): worst 86, mean 49.3 cycles (target 256); R6 over 4 banks (486 routes): worst 80, mean 44.8 (target 640); A4 over 2 banks (243 rules): worst 121, mean 42.5 (target 384); A6 over 2 banks (121 rules): worst 117, mean 43.1 (target 384); route moves worst 3, trie depth 18 (R4) and 15 (R6), no prefix over the distance bound | `make regress` (top_router_sizes) |
| route delete latency in deep tries | R4 at trie depth 45, the deepest an IPv4 trie can be: worst 206 cycles (target 256); R6 at depth 52: worst 238 cycles (target 640) | `make ci` (top_route_repair) |
| route tables filled through the engine | every entry of an R4 and an R6 table filled in three orders, then TABLE_FULL with no moves | `make ci` (top_route_fill) |
| distance bound over the generated traces | no prefix over the bound in the latency and router-size runs; S2 leaves 4 prefixes over it by one | `make ci` (top_route_latency, top_route); `make regress` (top_router_sizes) |
| BANK_MOVE into and out of managed tables that hold entries, lookups every cycle during the moves (no latency target) | compact build, tables of one bank grown and filled to every entry: worst commit 21 cycles after the last beat (R4, 8 slides), A4 19, R6 17, A6 16; worst completion 4,155 cycles (A4, the rule-id scan). Release build, tables 95% full of one bank: worst commit 75 cycles (A4, 58 slides), R4 68 (51 slides), R6 45, A6 40; worst completion 4,379 cycles (A4) | `make ci` (top_bankmove); `make regress` (top_bankmove_release) |
| a 320-bit entry moving into the last aligned quad of a bank, lookups every cycle aimed at it | an A6 rule moved by the ACL engine's class shift into rows 252 to 255 and across into the next bank, and one slid there by BANK_MOVE, answer at every sequence number | `make ci` (top_wide_last_quad_release, top_wide_last_quad) |
| renumber scans | ACL engine, release size: 6,017 cycles with 1,920 A4 rules (one cycle per rule id, one more per live id), about 4,160 to 4,220 cycles with up to 124 rules. Route engine: two cycles per trie node ever handed out, so at most 16,384 at the release size; 11,168 cycles after 5,583 nodes were handed out | `make regress` (plo_release, cao_release) |
| TABLE_MODE raw of a frozen table, last beat to completion | release size: A4 4,111 cycles (the rule-id scan), R6 holding 318 routes 1,172, R4 holding a few routes 28; the compact forms run the same cases with 41 R6 routes | `make regress` (top_frozen_recovery_release, top_frozen_recovery_nodes_release); `make ci` (top_frozen_recovery, top_frozen_recovery_nodes) |
| parity and shadow sweeps, release size | a planted parity error found and counted within 828 cycles at worst, a shadow word within 15,866 (the sets allow 20,000 plus 128 cycles for each, the parity find beside lookups, the shadow find with no command running; one shadow pass is 16,384 cycles while the writer takes each check at once) | `make regress` (top_scrub_release, top_scrub_shadow_release); `make ci` runs the compact forms against the limit scaled to 512 rows |
| synthesis, release | 1,619,018 cells, 500,947 um2, +72 ps estimated slack at 400 MHz, over the 50 ps margin (+252.4 ps by the ideal clock) | `make synth` |
| synthesis, layout build | 213,987 cells, 46,321 um2, +48 ps estimated slack at 400 MHz (+329.7 ps by the ideal clock) | `make synth` |
| layout, layout build by unit (syn/README.rst, Layout results) | 249,126 cells, 46,667 um2 in 14 units, the top's own logic laid out as two units; with the bank counted twice, as the build holds it, 276,249 cells and 51,869 um2. Worst setup slack +516.9 ps at WC (sol_csr), worst hold slack +8.5 ps at BC (sol_slot_writer); every net routed, no router DRC violation | `make pnr` |
| routed netlists against the RTL | every unit proved equal, with no x of the RTL left free | `make pnr` |
| synthesized netlist of the layout build | `layout_smoke` passes; every control output known from reset on, started from X | `make pnr` |
| line and branch coverage of rtl/ | 99.9% lines (3,330 of 3,332), 98.8% branches (1,300 of 1,316), every cover point bin hit, over the coverage runs of `make ci` (compact, layout and unit builds). The release coverage, which adds the 22 coverage runs of `make regress` on the release model, gives the same figures | `make coverage` (in `make ci`); `make coverage-release` |
| mutants | 48 killed, 2 waived of 50 rows: drawn rows and directed rows at the trie scan and drop, the writer squash, the shadow write stage, the move list and the writer's select copies | `make mutants` (in `make ci`) |
| formal proofs, every unit but the route engine | bank and merge, result latency and writer progress proved unbounded; writer ordering, bank contents, associated data and the squash after an uncorrectable move source bounded at 14 to 30 cycles with the shadow write stage in; lookup path and shadow store bounded at 10 to 32 cycles | `make formal` (in `make ci`) |
| formal proofs, route engine | operation form proved unbounded (route_form); every phase of a route command in the engine and the trie bounded by its own limit and left only forward, proved unbounded by PDR from any start and command stream (19 `route_part` tasks, 19 to 257 s each), the limits summing to 300 cycles on the longest path against the 303 budget; every other route property bounded at 22 to 30 cycles | `make formal` (in `make ci`) |
| formal proofs, route engine, long tasks | move count proved unbounded (route_count_long, 416 s); move issue and writer wait at the writer's own figures proved unbounded (four `route_part_writer_*_long` tasks, 104 to 297 s); shape counts bounded at 80 cycles (route_part_shape_long, 4,472 s); every route property bounded at 56 cycles on a nine-prefix command stream and 64 on a free-pace script; along the move and fill scripts from the zero start every property, the distance invariant included (564 s and 303 s in bmc3), holds to 520 and 410 cycles; covers reached: Case I with two moves at 147 cycles, rewrite 199, ripple 358, restore hop 419, Case II 476, table full 401 | `make regress` |
| ordering models | no error (69,940 and 1,852,668 states); every naive variant gives its counterexample | `make model` |

## Known issues

No known issue corrupts a lookup answer or hangs a port. Each entry gives its
effect on traffic and the reason it stays. Every target figure of the
requirements that was measured is met (Measured results). The requirements
are missed in two places, each listed below: the CAO_OPT distance
invariant lapses in a few cases, and the route engine's completion bound is
not proved in full. No known place of the RTL departs from the interface
specification. Figures without a commit are from the release runs of
daa4bec (Measured results).

### Behaviour seen by traffic

- The CAO_OPT distance bound (every prefix within D/2 chain members of the
  pool) is kept for the chains an insert shifts and restored by at most one
  hop after a delete. It lapses in three cases (doc/placement.rst, Known
  conflicts): a delete of an ancestor shared by several chains (S2: in a
  5-bit space with 16 slots, insert /0, 0/1, 000/3, 001/3, 010/3, 011/3,
  0000/4, 0010/4, 0100/4, 0110/4, 00000/5, 00100/5, 01000/5, 01100/5, then
  delete /0 and 0/1), an insert of a new short prefix above several chains
  (the same prefixes inserted longest first), and a violator whose hop
  source is not next to the pool. Lookups never see it, and the move cap of
  L moves per update always holds, so update latency keeps its bound. The
  latency runs of `make ci` leave no prefix over the bound, and the S2 test
  of `top_route` leaves 4 prefixes over it by one. It
  stays because a full restore needs more than the one hop per delete of
  the plan.
- The side choice of a Case II insert counts LC(q) rather than LC(x)
  (doc/design_review.rst, U3), so an insert can leave a prefix over the
  distance bound where counting LC(x) keeps it (a six-slot sequence ends
  with /0 over the bound). Answers are not affected, and later updates of
  the chain stay within the cap of L moves. Counting LC(x) needs a walk of
  a trie that does not exist yet.
- A table freezes even when the move that failed after its check was the
  command's first write, so nothing had changed (doc/design_review.rst,
  B5). Lookups keep their answers, and updates, queries and bank moves of
  that table are refused until TABLE_MODE raw or reset. The way back to a
  managed table invalidates every entry and inserts it again (C2, C3), so
  a lookup of that table misses from the invalidation of its entry until
  the entry is inserted again. A freeze needs two upsets of one shadow
  word within one command. It stays because the engines have already
  issued the rest of the chain when the failed move is answered, so they
  cannot take the command back.
- A BANK_MOVE whose slide source is uncorrectable fails with SHADOW_ERROR,
  even when the other side of the pool could have slid (B10). The command
  changes nothing and lookups are not affected. We left it because software
  can retry after a scrub or move another bank.
- A BANK_MOVE that joins or leaves a managed ACL table, even an empty one,
  and TABLE_MODE raw of a frozen ACL table complete only after the ACL
  engine has scanned its rule map. The scan takes one cycle per rule id
  and one more per live id, so 4,096 to about 6,150 cycles at the release
  size. We measured 4,111 cycles for TABLE_MODE raw of A4 (`make
  regress`, top_frozen_recovery_release), 4,379 cycles for an A4
  BANK_MOVE at the release size (`make regress`, top_bankmove_release)
  and a scan of 6,017 cycles with 1,920 A4 rules (`make regress`,
  plo_release). The route tables scan two cycles per trie node
  ever handed out, at most 16,384 cycles at the release size. The switch
  commits first, within 75 cycles of the last beat in every measured move,
  and lookups are not affected. The command port holds the next command
  until the completion, so updates wait behind the scan for up
  to about 15 us (ACL) or 41 us (route) at 400 MHz. It stays because every
  stored position must be renumbered before the next command reads one.

- An entry whose shadow word is lost and whose associated data has a
  correctable error is not poisoned, because its lookups still get the
  right answer (doc/design_review.rst, P1). Every lookup that wins it
  corrects the word and asks for a refresh that cannot repair it, so a few
  such entries won at line rate can hold the refresh queue and the
  requests of repairable entries are dropped and counted in
  REFRESH_DROP_CNT. The entry itself is counted once in SHADOW_ERR_CNT,
  and each dropped request is made again by the next lookup that wins its
  entry. It stays because a repair needs the corrected word carried with
  the request and a guard against a newer write of the entry, which the
  queue does not have. A rewrite of the entry ends it.
- A bank row of a lost entry that also has a parity error is found on
  every bank sweep, counted in PARITY_ERR_CNT and raises cause 4 each
  time, because its key cannot be restored (interface specification, Lost
  entries). Its refresh poisons the entry again and counts nothing else.
  Software ends it by writing the entry.
- Under steady lookups of an entry with a repairable error, the lookups
  between a take and the refresh's write request it again, so one error
  can take two places and two repair turns (doc/design_review.rst, Q2). No
  error is lost, because a dropped request is made again by the next
  lookup that wins the entry. It stays because removing it needs a list
  of the slots taken recently in the queue.

- The refresh walk of a counter kind runs only in cycles with neither an
  update nor a host read of that kind (interface specification, Per-entry
  counters; doc/design_review.rst, L3). A stream that wins an entry of the
  kind in every cycle stops it, so cold counters are not scrubbed and an
  armed `ERR_INJECT[6:5]` waits for the next update of its counter. At the
  router's line rate at least one cycle in four is free. It stays because
  both RAM ports of each copy are taken in such cycles.
- The shadow sweep's pass of 16,384 cycles (release build) holds only
  while the writer takes each check at once (interface specification,
  Scrub). Each check waits for a repair turn like a refresh, and while
  commands stream the writer takes one repair after every eight command
  operations, in turn over the three repair ports, so with lookups'
  refresh requests waiting too the pass grows and the lost time is not
  made up. Lookups are not affected; a shadow error is found later. It
  stays because a cycle bound under every load would slow commands.
- An update of one counter in the cycle of a host read of another counter
  of its kind reads copy 1 only, so a double error in copy 1 restarts that
  counter even when copy 2 holds the count (L2). An update in any other
  cycle reads both copies. It stays because the second copy's read port
  belongs to the host in that cycle.

### Verification gaps

- The route engine's completion bound (303 cycles, `route_done_bound`) is
  proved in parts (doc/placement.rst, Completion by parts). Every phase
  limit and forward exit is proved unbounded by PDR from any start and
  command stream (19 `route_part` tasks of `make formal`),
  but the limits rest on shape counts (at most six descent levels, five
  chain members, five CHECKs and seven operations) that
  `route_part_shape_long` checks only to 80 cycles (`make regress`, 4,472
  s). The parts also assume a writer that takes an operation
  within one cycle and answers within three. At the writer's own figures
  (30 and 12 cycles) the same path is 1,169 cycles at the proof size. The
  move issue and the writer waits are proved at those figures (four
  `route_part_writer_*_long` tasks of `make regress`), but the edge check, the move
  checks and the hop's CHECK are not, because PDR was still open after
  2,400 s and 1,200 s. The other route properties are bounded at 22 to 30
  cycles from any start in `make formal`, and at 56 and 64 cycles in `make
  regress`. Every simulation of the engine runs the same properties as
  assertions. This touches no traffic, and the commit latency targets are
  measured with the RTL writer (Measured results).
- The distance invariant of the route script proofs (`route_distance`) is
  checked only in a quiet cycle, with the engine idle, nothing in flight
  and a pool in the table. Along a script such a cycle comes only after a
  command that walks the trie after its completion, and at the end. The
  states after the rewrite of 000/3 and after the delete of /0 in the move
  script, and the last two states of the fill script, are therefore not
  checked (doc/placement.rst, Proof size). Of these only the delete of /0
  leaves a new array with a pool, and the placement rules put every prefix
  of it within the bound. This touches no traffic, because the bound never
  changes an answer.
- The reference model does not place ACL rules, so it cannot tell whether
  an uncorrectable shadow word is a move source of an ACL insert or delete.
  The SHADOW_ERROR that such a command gives at its move checks is tested
  only in the ACL engine's unit testbench (`plo`, test_shadow_error).
  Traffic is not affected.
- Where a BANK_MOVE takes a bank out of a managed table that holds entries
  and owns more than one bank, the reference model cannot tell from its
  rule set whether that bank is empty. On its own it accepts either OK or
  reason 12. The top-level testbench gives it the valid rows that the
  bank-write monitor has seen, which makes the check exact but takes the
  answer from rows the design wrote. Reason 16 is reserved
  (doc/interface.rst, Checks), and neither the model nor the design gives
  it. Traffic is not affected.
- Of row C5 of doc/design_review.rst the reason 13 exception is tested at
  the top level, but the commit point of TABLE_MODE and the change of
  TABLE_MODES are only checked to fall between the command's acceptance and
  its completion. Traffic is not affected.
- Only R4 slides a full half bank in one BANK_MOVE in a test (`top_limits`,
  16 slides compact and 128 release). For the other tables the release form
  of `top_bankmove` slides up to 58 of the 64 entries that an A4 bank
  allows. The slide logic is the same for every count, and traffic is not
  affected.
- Some cases of the test plan are reached by no test (doc/testplan.rst,
  Not covered yet). Among them are the refresh queue with correctable
  associated-data words inside a refresh window, and a move source that
  turns uncorrectable on the first move of a delete ripple or the first
  slide of a BANK_MOVE. Traffic is not affected.
- The route and ACL placement monitors run on the bank-write interface
  only in the sets that turn them on. In `top_random`, `top_errors`,
  `top_bankmove_errors` and the frozen recovery sets, a route command's
  moves are checked against `L` only, with no exact count, no tighter limit
  and no distance bound, and ACL class order is not checked there. The ACL
  latency figures of the pipelined phase of the ACL fill tests come from
  the completion's commit sequence number, while the aimed phase finds the
  commit from the answers (doc/testplan.rst, Not covered yet). Traffic is
  not affected.
- `make regress` was not run in full on release 1.1. It was stopped after
  47 of its 180 jobs so that the release could land, and every finished
  job passed (Measured results). The seed forms 2 to 5 of every compact
  set, most release forms and `make coverage-release` did not run on this
  RTL.
- The exact counts of the counter unit are proved only to 13 cycles at two
  counters per kind, and to 15 in `make regress` (`stats_exact_long`),
  because no unbounded engine closed them. At that depth a proof covers
  one read after any history of lookups, resets and clears. The checker
  checks every read of every simulation exactly, at every size. The
  40-cycle response bound is proved only by `stats_boundary_long` (60
  cycles, `make regress`) and checked in every simulation.
- The top-level sets cannot reach the 40-bit packet and 56-bit byte wraps,
  because counters cannot be preset. The unit sets wrap 5-bit and 9-bit
  counts (`stats`), and `top_counters_long` passes 2^32 bytes.
- A counter that restarts after an uncorrectable word is told to the
  reference model by the error tests, and the unit checker leaves it out of
  its count checks until it is next zeroed.

### Implementation and process

- `make ci-expect` gives 90 minutes on two cores, at the limit, because
  dv/ci_seconds.txt holds wall times measured beside other runs. The
  two-core `.ci/run` of 8ee0bcf, alone on the machine, took 73.3 minutes
  (Measured results), while that of release 1.1 took 90.7 beside `make
  regress`.

- The layout build is laid out unit by unit (`make pnr`), because it is far
  above 40,000 cells. A path between two units is timed as two halves under
  the port budgets of syn/sol_tcam.sdc, and only `make synth` times the
  path from the slot writer through the bank write decode into a bank
  whole. Its worst estimated slack for the layout build is +9 ps at 400 MHz
  (`make synth` of d330a47, on the counter add loop). Traffic is not
  affected at the timed figures.
- The slot writer has the smallest hold slack of the layout, 9.2 ps at BC
  from the shadow write stage to the write data of a shadow macro (`make
  pnr` of 5c21e57). No setup, hold, recovery or removal slack is negative
  at either corner, so traffic is not affected at the signed-off corners.
  This is the first path to check when the flow or the writer changes.
- The associated-data macros of the release build are never laid out. The
  layout build's associated-data RAMs are under the size at which a macro
  is used, so `make pnr` lays out the shadow store and node store macros
  but builds these RAMs from flops, and the release build's 32
  associated-data macros are timed only by `make synth`, at the macros' one
  library corner. The same holds for the 256 counter macros of the release
  build, while the layout build's eight counter macros are laid out.
  syn/README.rst lists the latest paths of `make synth` of d330a47.
- The trie's register path stack and the move list are sized for the
  longest IPv6 path and chain, about 5,300 flops at the release size. This
  costs area only.
- The counter unit's add loop (base select and 56-bit add, one cycle) is
  the latest path of both builds in `make synth` of d330a47: +60 ps
  estimated slack at 400 MHz in the release build, against the 50 ps
  margin, and +9 ps in the layout build, which aims at the full period and
  is judged at zero (+54 ps when aimed like the release build). A change
  that moves the far and RAM bases into a decode-stage register is held in
  reserve (syn/README.rst). Release 1.1 adds 80,381 um2 (16%) to the
  release build, most of it in the counters' 256 register-file macros.
- The zero flags are 4,096 flops per kind at the release size, with a
  4,096-way read per update. This costs area only.
- By the ideal clock and before any repair, `make synth` of 5c21e57 gives
  the release build -25.0 ps on the path from the input
  `m_axis_cpl_tready` through the completion queue to the counter unit's
  completion target (`target_before_q`), where release 1.1 gave +72.1 ps
  on its worst path. The run is judged by the layout estimate, +59 ps
  against the 50 ps margin. In `make pnr` the path crosses from
  `sol_cmd` into `sol_stats`, each half under the port budgets, and the
  worst setup slack of `sol_stats` is +390.2 ps at WC (5c21e57).
  Traffic is not affected at the timed figures. The path was not
  redesigned.
