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
  m_axis_cpl ◄──  (checks, dispatch, completions) ◄──► sol_plo (ACL placement) ─┘
```

## Features

- One lookup per cycle with no stall, result 16 cycles after the request.
- Profile-driven key builder: 16 profiles, 32 L4 port range comparators
  that feed range bits into the ACL key, byte crossbar for a 160-bit route key
  and a 320-bit ACL key.
- Four tables (IPv4 and IPv6 routes, IPv4 and IPv6 ACLs) with 1, 2 or 4 rows
  per entry, banks assigned to tables at run time by BANK_MOVE.
- Ordered commands with a commit sequence number in every completion:
  SLOT_WRITE, BANK_MOVE, TABLE_MODE, HIT_QUERY, ACL_INSERT and ACL_DELETE.
- Hitless ACL placement over 64 priority classes with the free pool between
  the upper and lower classes (PLO_OPT generalized to classes), rules named
  by 12-bit rule ids.
- Single slot writer with a SECDED shadow store of every row, associated
  data under SECDED with refresh on error, per-row hit bits, error
  injection, counters and one interrupt.
- Background scrub of every bank row's parity and of every shadow word.

The ports, registers and command formats are in doc/interface.rst. The units
and the pipe are in doc/architecture.rst. The register header is
sw/sol_tcam_regs.h.

## Use

The test command, which CI runs through `.ci/run`, is:

```
make ci
```

It runs `make lint` (Verilator -Wall and slang on both shipped builds),
`make elab` (the synthesis tool's elaboration checks), `make mutants`,
`make formal` (SymbiYosys proofs at 1 bank of 8 rows of 4 bits),
`make coverage` (every test set again on Verilator for line, branch and
cover-point coverage) and `make test`. Other targets: `make model` (the Murphi ordering models, outside
CI), `make test-NAME` for one test set. The tool commands and versions are in
tools/README.rst.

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
| bank parity sweep | about 1,016 cycles per pass at the release size (limit 20,000) | `make test` (top_scrub) |
| synthesis, release | about 1.57 million cells, +20 ps estimated slack at 400 MHz | `make synth` |
| synthesis, layout build | 176,955 cells, 37,870 um2, +1 ps estimated slack at 400 MHz | `make synth` |
| line and branch coverage of rtl/ | 100.0% lines, 99.5% branches, every cover point hit | `make coverage` |
| mutants | 28 killed, 2 waived of 30 drawn | `make mutants` |
| formal proofs | bank and merge, result latency and writer progress proved unbounded; writer ordering, lookup path and shadow store bounded at 10 to 32 cycles | `make formal` |
| ordering models | no error; every naive variant gives its counterexample | `make model` |

## Known issues

- The route trie and the CAO_OPT engine are not built. ROUTE_INSERT and
  ROUTE_DELETE complete MALFORMED (reason 10), TABLE_MODE to managed on a
  route table is refused (reason 15), and the route update latency targets
  and the route placement invariants are not measured. The HIT_QUERY form
  that names a route is not built either.
- Restoring the CAO_OPT distance bound after a delete can need far more moves
  than the chain-length bound allows, and an insert of a new root over
  several chains breaks the bound too (doc/design_review.rst, S2 and P1 to
  P3). The two requirements conflict and need a decision before the route
  engine. The placement model keeps these cases as expected failures.
- A bank cannot join or leave a managed table that holds entries (reason 16),
  because the splice and slide are not built.
- A second shadow upset between a source's CHECK and its MOVE has no defined
  outcome (doc/design_review.rst, E5).
- The layout (make pnr), the equivalence check and the netlist simulation are
  not run.
- The shadow-store write path has little timing margin: the last synthesis
  estimate met 400 MHz by 20 ps.
