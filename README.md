# Solstice-TCAM

Solstice-TCAM is a route and ACL lookup block for the packet processor of a
2x100GbE router. It holds 4,096 ternary rows of 80 bits in 16 banks and
answers one lookup per cycle, a route result and an ACL result, exactly 16
cycles after each request. Updates arrive as commands and become visible at
an exact lookup sequence number, so traffic never sees a stall or a state
between two commands.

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

- One lookup per cycle with no stall, result 16 cycles after the request.
- Profile-driven key builder: 16 profiles, 32 L4 port range comparators
  that feed range bits into the ACL key, byte crossbar for a 160-bit route key
  and a 320-bit ACL key.
- Four tables (IPv4 and IPv6 routes, IPv4 and IPv6 ACLs) with 1, 2 or 4 rows
  per entry, banks assigned to tables at run time by BANK_MOVE, also to and
  from managed tables that hold entries: the bank is spliced next to the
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
- Background scrub of every bank row's parity and of every shadow word.
- Identification registers that tell the block, the build and the release
  apart: ID (block code), CONFIG (banks and rows of the build) and VERSION
  (1.0).

The ports, registers and command formats are in doc/interface.rst. The units
and the pipe are in doc/architecture.rst. The register header is
sw/sol_tcam_regs.h.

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
waits for its model. The log ends with the lint, proof, coverage and mutant
results, the ten slowest jobs and the test count. Every set runs its tests
in `make ci`. The coverage run of a set is left out only where the coverage
data showed that it reaches no line, branch or cover point bin that the
other sets miss (doc/testplan.rst, CI and regress runs).

| run | cores | commit | wall time | target |
|---|---|---|---|---|
| `.ci/run` on a clean clone with an empty HOME | 8 | 48f7567 | 44 minutes; it failed one set, fv_shadow, whose random driver read in the cycle after a write, fixed in the next commit and run again alone | 30 minutes |
| the same under `taskset -c 0,1` (make -j2) | 2 | 32c1d35, before the last coverage drops and the list schedule | stopped after 166 minutes, with the release route engine set under coverage still running | 90 minutes |
| expected by the list schedule from the job times of the two-core run (`dv/ci_jobs.py order`, not a run) | 2 | this release | about 145 minutes | 90 minutes |

`make regress`, which is run before each release, holds the long runs that
CI keeps in a shorter form:

| set or task | in `make regress` | in `make ci` |
|---|---|---|
| `cao` | all 24 route engine cases at the release size | the 4 cases that need sixteen banks; all 24 run in `cao_layout` |
| `top_bankmove` | A4, R4 and R6 grown by BANK_MOVE and filled to every entry | the same moves on tables 95% full of one bank |
| `top_router_sizes` | update latency of R4 over 8 banks, R6 over 4, A4 and A6 over 2 each, 95% full | `top_route_latency` and `top_acl` on tables of one or two banks |
| proof tasks ending in `_long` | the route engine along the move and fill scripts, the command stream and the free-pace script, and the move count proved unbounded | the route tasks bounded at 22 to 30 cycles, and the operation form proved unbounded |

`make regress` has not been run as a whole on this release. Its parts were
run one at a time during the round: `top_router_sizes` passed all three
cases with `SOL_REGRESS=1` (the figures below), and the `_long` proof tasks
gave the results in the proof rows below, except the two distance tasks,
which did not end (Known issues). The long forms of `cao` and
`top_bankmove` were not run on this release.

Other targets: `make synth`, `make pnr` (layout, proofs and netlist runs of
the layout build, see syn/README.rst), `make model` (the Murphi ordering
models) and `make test-NAME` for one test set. The tool commands and
versions are in tools/README.rst.

| build | file list | size |
|---|---|---|
| release | rtl/sol_tcam.f | 16 banks x 256 rows x 80 bits |
| layout | rtl/sol_tcam_layout.f | 2 banks x 64 rows x 80 bits |

## Measured results

| result | value | measured by |
|---|---|---|
| result latency | 16 cycles at one lookup per cycle, under commands | `make test` (top_latency) |
| initialization clear | 1,024 cycles at the release size | `make test` (writer) |
| worst ACL insert, 31 moves, repairs waiting | commits 124 cycles after the engine takes it (target 384 from the last beat) | `make test` (plo_writer) |
| route update latency, generated tables 95% full with chains up to six (R4 243 routes in one bank, R6 242 in two), lookups every cycle, ACL updates interleaved, completions held back | R4 worst 78, mean 42 cycles (target 256); R6 worst 70, mean 42 cycles (target 640); worst 3 moves, mean 0.3 | `make test` (top_route_latency) |
| route and ACL update latency at router table sizes, 95% full, lookups every cycle, completions held back, scrub on, the other kind's updates interleaved | R4 over 8 banks (1,945 routes): worst 86, mean 49.3 cycles (target 256); R6 over 4 banks (486 routes): worst 80, mean 44.8 (target 640); A4 over 2 banks (243 rules): worst 121, mean 42.5 (target 384); A6 over 2 banks (121 rules): worst 117, mean 43.1 (target 384); route moves worst 3, trie depth 18 (R4) and 15 (R6), no prefix over the distance bound | `make regress` (top_router_sizes) |
| route delete latency in deep tries | R4 at trie depth 45, the deepest an IPv4 trie can be: worst 206 cycles (target 256); R6 at depth 52: worst 238 cycles (target 640) | `make test` (top_route_repair) |
| route tables filled through the engine | every entry of an R4 and an R6 table filled in three orders, then TABLE_FULL with no moves | `make test` (top_route_fill) |
| distance bound over the generated traces | no prefix over the bound in the latency runs; S2 leaves 4 prefixes over it by one | `make test` (top_route_latency, top_route) |
| BANK_MOVE into and out of managed tables that hold entries, tables 95% full of one bank, lookups every cycle during the moves (no latency target) | worst commit 75 cycles after the last beat (A4, 58 slides), R4 68, R6 45, A6 43; worst completion 4,379 cycles (A4), 2,119 when only route tables change size | `make test` (top_bankmove) |
| a 320-bit entry moving into the last aligned quad of a bank, lookups every cycle aimed at it | an A6 rule moved by the ACL engine's class shift into rows 252 to 255 and across into the next bank, and one slid there by BANK_MOVE, answer at every sequence number | `make test` (top_wide_last_quad_release, top_wide_last_quad) |
| renumber scans at the release size | ACL engine 6,017 cycles with 1,920 A4 rules (one cycle per rule id, one more per live id); route engine two cycles per trie node ever handed out, so at most 16,384 (1,188 the longest seen) | `make test` (plo, cao) |
| TABLE_MODE raw of a frozen table, last beat to completion | A4 about 4,110 cycles (the rule-id scan), R6 holding 318 routes about 1,170, R4 holding a few routes 28 | `make test` (top_frozen_recovery, top_frozen_recovery_nodes) |
| bank parity sweep | about 1,016 cycles per pass at the release size (limit 20,000) | `make test` (top_scrub) |
| synthesis, release, commit d944563 | 1,612,885 cells, 499,839 um2, +0.5 ps estimated slack at 400 MHz (+45.8 ps by the ideal clock), under the 50 ps margin | `make synth` |
| synthesis, layout build, commit d944563 | 214,470 cells, 46,374 um2, +18 ps estimated slack at 400 MHz | `make synth` |
| layout, layout build by unit (the bank, route engine and registers on commit d944563, the command unit, ACL engine and slot writer on 32c1d35 with the same logic, the rest on 470646b with the same RTL; syn/README.rst, Layout results) | 273,679 cells, 51,645 um2 in 14 units, the bank counted twice, the top's own logic laid out as two units; worst setup slack +516.9 ps at WC (sol_csr), worst hold slack +9.7 ps at BC (sol_slot_writer); every net routed, no router DRC violation | `make pnr` |
| routed netlists against the RTL | every unit proved equal; in sol_cmd and sol_cao one x of the RTL, a multiplexer default that is never selected, is taken as any value | `make pnr` |
| synthesized netlist of the layout build, commit bcd2524 | `layout_smoke` passes; every control output known from reset on, started from X | `make pnr` |
| line and branch coverage of rtl/, commit 48f7567 | 99.9% lines (3,315 of 3,317), 98.8% branches (1,294 of 1,310), every cover point hit | `make coverage` (in `make ci`) |
| mutants, commit 48f7567 | 46 killed, 2 waived of 48 rows: drawn rows and directed rows at the trie scan and drop, the writer squash, the shadow write stage and the move list | `make mutants` (in `make ci`) |
| formal proofs, every unit but the route engine | bank and merge, result latency and writer progress proved unbounded; writer ordering, bank contents, associated data and the squash after an uncorrectable move source bounded at 14 to 30 cycles with the shadow write stage in; lookup path and shadow store bounded at 10 to 32 cycles | `make formal` |
| formal proofs, route engine | operation form proved unbounded (route_form); every route property bounded at 22 to 30 cycles from any start and command stream | `make formal` |
| formal proofs, route engine, long tasks | move count proved unbounded (route_count_long); every route property bounded at 56 cycles on a nine-prefix command stream and 64 on a free-pace script; along the move and fill scripts from the zero start, the operation, commit, status, move cap, move count, completion, chain order, no loss, one copy and pool checks hold to 520 and 410 cycles; covers reached: Case I with two moves at 147 cycles, rewrite 199, ripple 358, restore hop 419, Case II 476, table full 401 | `make regress` |
| ordering models | no error; every naive variant gives its counterexample | `make model` |

## Known issues

No known issue corrupts a lookup answer or hangs a port. Each line gives its
effect on traffic and the reason it stays.

- The CAO_OPT distance bound (every prefix within D/2 chain members of the
  pool) is kept for the chains an insert shifts and restored by at most one
  hop after a delete. It lapses in three cases (doc/placement.rst, Known
  conflicts): a delete of an ancestor shared by several chains (S2: in a
  5-bit space insert /0, 0/1, 000/3, 001/3, 010/3, 011/3, 0000/4, 0010/4,
  0100/4, 0110/4, 00000/5, 00100/5, 01000/5, 01100/5, then delete /0 and
  0/1), an insert of a new short prefix above several chains (the same
  prefixes inserted longest first), and a violator whose hop source is not
  next to the pool. Lookups never see it, and the move cap of L moves per
  update always holds, so update latency keeps its bound. It stays because
  a full restore needs more than the one hop per delete of the plan.
- The side choice counts LC(q) rather than LC(x), which loses the balance in
  some Case II inserts (doc/design_review.rst, U3). Later updates of the
  chain may need more moves, still within the cap. Counting LC(x) needs a
  walk of a trie that does not exist yet.
- A table freezes even when the move that failed after its check was the
  command's first write, so nothing had changed (doc/design_review.rst,
  B5). Lookups keep their answers, and updates of that table are refused
  until TABLE_MODE raw or reset. The way back to a managed table goes
  through invalidating every entry and inserting it again (C2, C3). The
  engines have already issued the rest of the chain when the answer
  arrives, so they cannot take the command back.
- A BANK_MOVE whose slide source is uncorrectable fails with SHADOW_ERROR,
  even when the other side of the pool could have slid (B10). The command
  changes nothing, and software can retry after a scrub or move another
  bank.
- The route engine's proofs reach moves, ripples and the restore hop only
  along two fixed command scripts (doc/placement.rst, Proof size). These
  start with every register without a reset and every RAM word at zero, and
  with a writer that answers in the next cycle, so each script is one trace.
  From any start and command stream, only the operation form and the move
  count are proved unbounded, and the other route properties are bounded at
  22 to 64 cycles, one or two commands. The completion bound of 303 cycles
  is not proved: every bounded run from a free start is shorter, and the
  scripts check it only for their own 18 commands. The distance tasks of the
  scripts (route_moves_distance_long, route_fill_distance_long) did not end
  within the time given to them, so `make regress` fails on them. The same
  properties run as assertions in every simulation of the engine (fv_route
  over random cycles, and every route test set). This touches no traffic.
- The trie's register path stack and the move list are sized for the
  longest IPv6 path and chain, about 5,300 flops at the release size. This
  costs area only.
- The reference model predicts SHADOW_ERROR of a managed ACL table only
  where no move reads a faulty word, so that case is tested in the ACL
  engine's unit testbench alone.
- The layout build is laid out unit by unit (`make pnr`), because it is far
  above 40,000 cells. A path between two units is timed as two halves under
  the port budgets of syn/sol_tcam.sdc, and only `make synth` times the
  slot writer to bank write decode to bank path whole. In sol_cmd and
  sol_cao the equivalence proof of the routed netlist lets one x of the RTL,
  a multiplexer default that is never selected, take any value.
- The release build misses its 50 ps margin on the synthesis estimate
  (`make synth-sol_tcam` fails, syn/README.rst). Every path under it ends in
  the slot writer's shadow write stage: the stage holds the encoded word,
  so the row select and the SECDED encoder share the cycle before it (+0.5
  ps on commit d944563, best +41.6 ps on e726935 with the same writer RTL).
  Holding the rows instead and encoding behind the stage reached +55 ps, but
  put the encoder and the fan-out to the shadow macros back in one cycle, so
  it was not kept. The fix is a second stage, which adds a cycle of
  read-after-write wait. The clock is met, so traffic is unaffected at 400
  MHz in this estimate; the margin for layout is missing.
- `make ci` misses both run-time aims (table under Use). The longest jobs
  are the release-size top-level sets and their coverage runs
  (top_frozen_recovery_nodes 882 s and 1,342 s under coverage, top_route
  683 s and 1,153 s, top_bankmove 624 s and 1,045 s), the release route
  engine set under coverage (over 893 s) and the Verilator build of the
  block top (921 s), timed on two cores. A CI machine with two cores would
  pass the 120-minute limit of a CI run. Traffic is not affected.
- The coverage runs left out of `make ci` were judged on the coverage data
  of commit 32c1d35. The slot writer's stage, the route engine's move list
  and the bank's write parity changed after it, and the data was not taken
  again. The slot writer units now get their coverage from the top-level
  sets alone.
