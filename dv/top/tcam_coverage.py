from cocotb_coverage.coverage import CoverCross, CoverPoint, coverage_db

OPCODES = ["ROUTE_INSERT", "ROUTE_DELETE", "ACL_INSERT", "ACL_DELETE", "SLOT_WRITE", "BANK_MOVE",
           "TABLE_MODE", "HIT_QUERY", "UNKNOWN"]
# SHADOW_ERROR needs an uncorrectable move source in a managed table, which no test plants.
STATUSES = ["OK", "MALFORMED", "TABLE_FULL", "KEY_MISSING"]
TABLES = ["R4", "R6", "A4", "A6"]

UNREACHABLE_STATUS = [("UNKNOWN", "OK")]
UNREACHABLE_STATUS += [(op, "TABLE_FULL") for op in OPCODES if op not in ("ACL_INSERT", "ROUTE_INSERT")]
UNREACHABLE_STATUS += [(op, "KEY_MISSING") for op in OPCODES
                       if op not in ("ACL_DELETE", "HIT_QUERY", "ROUTE_DELETE")]

# Reason 15 went away when the route tables became manageable, and 16 when
# banks could move in managed tables that hold entries.
REASONS = list(range(1, 15))

MANAGED_OPCODES = ["ACL_INSERT", "ACL_DELETE", "HIT_QUERY"]
MANAGED_STATUSES = ["OK", "TABLE_FULL", "KEY_MISSING", "MALFORMED"]
MANAGED_UNREACHABLE = [("ACL_DELETE", "TABLE_FULL"), ("HIT_QUERY", "TABLE_FULL"), ("ACL_INSERT", "KEY_MISSING")]
MOVE_BINS = ["none", "one", "several", "many"]
SCRUB_EVENTS = ["parity", "shadow_fixed", "shadow_bad"]

REGISTERS = ["ID", "CONFIG", "STATUS", "SEQ", "IRQ_STATUS", "IRQ_ENABLE", "IRQ_TEST", "ERR_INJECT",
             "TABLE_MODES", "SCRUB_CTRL", "SCRUB_PASSES", "PARITY_ERR_CNT", "PARITY_ERR_SLOT", "BANK_MAP", "VALID_COUNT", "LOOKUP_CNT", "HIT_CNT", "UPDATE_CNT",
             "AD_CORR_CNT", "AD_UNCORR_CNT", "CMD_ERR_CNT", "SHADOW_ERR_CNT", "AD_ERR_SLOT",
             "SHADOW_ERR_SLOT", "REFRESH_DROP_CNT", "CNT_SEL", "CNT_CMD", "CNT_STATUS", "CNT_BOUNDARY", "CNT_PKT_LO",
             "CNT_PKT_HI", "CNT_BYTE_LO", "CNT_BYTE_HI", "CNT_ERR_CNT", "CNT_ERR_SLOT", "RANGE", "PROFILE", "HIT",
             "UNMAPPED"]
ACCESSES = ["read", "write", "partial"]
READ_ONLY = ["ID", "CONFIG", "STATUS", "SEQ", "TABLE_MODES", "BANK_MAP", "VALID_COUNT", "AD_ERR_SLOT",
             "SHADOW_ERR_SLOT", "PARITY_ERR_SLOT", "CNT_STATUS", "CNT_BOUNDARY", "CNT_PKT_LO", "CNT_PKT_HI",
             "CNT_BYTE_LO", "CNT_BYTE_HI", "CNT_ERR_SLOT"]
# Only the writes that tests make are bins; read-only registers ignore writes.
UNTESTED_ACCESS = [(name, "write") for name in READ_ONLY] + [("IRQ_TEST", "read")]
UNTESTED_ACCESS += [
    (name, "partial") for name in REGISTERS if name not in ("IRQ_ENABLE", "RANGE", "PROFILE", "SCRUB_CTRL")
]


@CoverPoint("top.cmd.opcode", xf=lambda opcode, status: opcode, bins=OPCODES)
@CoverPoint("top.cmd.status", xf=lambda opcode, status: status, bins=STATUSES)
@CoverCross("top.cmd.opcode_x_status", items=["top.cmd.opcode", "top.cmd.status"], ign_bins=UNREACHABLE_STATUS)
def completion(opcode, status):
    pass


@CoverPoint("top.cmd.reason", vname="reason", bins=REASONS)
def reason(reason):
    pass


@CoverPoint("top.table.entry_width", vname="table", bins=TABLES)
def entry_width(table):
    pass


@CoverPoint("top.lookup.table", xf=lambda table, later: table, bins=TABLES)
@CoverPoint("top.lookup.rank", xf=lambda table, later: later, bins=[False, True], bins_labels=["rank0", "later"])
@CoverCross("top.lookup.table_x_rank", items=["top.lookup.table", "top.lookup.rank"])
def winner(table, later):
    pass


@CoverPoint("top.lookup.two_tables", vname="both", bins=[True])
def two_tables(both):
    pass


@CoverPoint("top.commit.boundary", vname="table", bins=TABLES)
def commit_boundary(table):
    pass


@CoverPoint("top.commit.bank_move", vname="straddled", bins=[True])
def bank_move_boundary(straddled):
    pass


def move_bin(moves):
    if moves == 0:
        return "none"
    if moves == 1:
        return "one"
    return "several" if moves < 8 else "many"


@CoverPoint("top.acl.opcode", xf=lambda opcode, status, moves: opcode, bins=MANAGED_OPCODES)
@CoverPoint("top.acl.status", xf=lambda opcode, status, moves: status, bins=MANAGED_STATUSES)
@CoverCross("top.acl.opcode_x_status", items=["top.acl.opcode", "top.acl.status"], ign_bins=MANAGED_UNREACHABLE)
@CoverPoint("top.acl.insert_moves", xf=lambda opcode, status, moves: move_bin(moves) if opcode == "ACL_INSERT"
            and status == "OK" else None, bins=MOVE_BINS)
@CoverPoint("top.acl.delete_moves", xf=lambda opcode, status, moves: move_bin(moves) if opcode == "ACL_DELETE"
            and status == "OK" else None, bins=MOVE_BINS)
def managed_update(opcode, status, moves):
    pass


ROUTE_OPCODES = ["ROUTE_INSERT", "ROUTE_DELETE", "HIT_QUERY"]
ROUTE_STATUSES = ["OK", "TABLE_FULL", "KEY_MISSING", "MALFORMED", "SHADOW_ERROR"]
ROUTE_UNREACHABLE = [("ROUTE_DELETE", "TABLE_FULL"), ("HIT_QUERY", "TABLE_FULL"), ("ROUTE_INSERT", "KEY_MISSING"),
                     ("ROUTE_DELETE", "SHADOW_ERROR"), ("HIT_QUERY", "SHADOW_ERROR")]
# How an OK route update met the pool: insert Case I, Case II or unforced, a rewrite of a
# present key, a delete of a route above or below the pool.
ROUTE_CASES = ["case_one", "case_two", "unforced", "rewrite", "delete_above", "delete_below"]


@CoverPoint("top.route.opcode", xf=lambda opcode, status, case, moves: opcode, bins=ROUTE_OPCODES)
@CoverPoint("top.route.status", xf=lambda opcode, status, case, moves: status, bins=ROUTE_STATUSES)
@CoverCross("top.route.opcode_x_status", items=["top.route.opcode", "top.route.status"],
            ign_bins=ROUTE_UNREACHABLE)
@CoverPoint("top.route.case", xf=lambda opcode, status, case, moves: case, bins=ROUTE_CASES)
@CoverPoint("top.route.insert_moves", xf=lambda opcode, status, case, moves: move_bin(moves)
            if opcode == "ROUTE_INSERT" and status == "OK" and case != "rewrite" else None, bins=MOVE_BINS[:3])
@CoverPoint("top.route.delete_moves", xf=lambda opcode, status, case, moves: move_bin(moves)
            if opcode == "ROUTE_DELETE" and status == "OK" else None, bins=MOVE_BINS[:3])
def route_update(opcode, status, case, moves):
    pass


@CoverPoint("top.route.hit_query", vname="hit", bins=[0, 1])
def route_hit_query(hit):
    pass


@CoverPoint("top.route.winner", vname="table", bins=["R4", "R6"])
def route_winner(table):
    pass


@CoverPoint("top.acl.tie", vname="rules", bins=[True])
def acl_tie(rules):
    pass


# How a BANK_MOVE met managed tables that hold entries: a join at a bank
# boundary of the pool or with an up or down slide, a leave, a rank change
# within one table, a bank taken from one engine's table to the other's
BANK_MOVE_KINDS = ["join", "join_up", "join_down", "leave", "rank", "cross_engine"]


@CoverPoint("top.bankmove.kind", vname="kind", bins=BANK_MOVE_KINDS)
def bank_move(kind):
    pass


# How an A6 rule reached or left the last aligned quad of a bank: moved in by
# an upper-class shift, moved on into the first quad of the next bank, moved
# back in by a delete's ripple, moved in from the last quad of the next bank
# by a lower-class shift, or slid in by a BANK_MOVE
WIDE_LAST_QUAD = ["shift_in", "shift_across", "ripple_in", "lower_shift_in", "slide_in"]


@CoverPoint("top.acl.wide_last_quad", vname="kind", bins=WIDE_LAST_QUAD)
def wide_last_quad(kind):
    pass


@CoverPoint("top.bankmove.frozen_refusal", vname="opcode", bins=["update", "BANK_MOVE"])
def frozen_refusal(opcode):
    pass


@CoverPoint("top.scrub.event", vname="kind", bins=SCRUB_EVENTS)
def scrub_event(kind):
    pass


@CoverPoint("top.csr.register", xf=lambda name, access: name, bins=REGISTERS)
@CoverPoint("top.csr.access", xf=lambda name, access: access, bins=ACCESSES)
@CoverCross("top.csr.register_x_access", items=["top.csr.register", "top.csr.access"], ign_bins=UNTESTED_ACCESS)
def register(name, access):
    pass


# PER-ENTRY COUNTERS

COUNTER_KINDS = ["ROUTE", "ACL"]
COUNTER_ACTIONS = ["READ", "READ_CLEAR", "CLEAR_KIND"]
LENGTH_BINS = ["zero", "short", "long", "largest"]
# Where a counted entry was while lookups won it every cycle
MOVING_CASES = ["route_move", "acl_move", "bank_slide", "scrub_repair", "rewrite", "acl_shift_tie"]
AFTER_COMPLETION = ["ROUTE_DELETE", "ACL_DELETE", "ROUTE_INSERT", "HIT_QUERY", "UNKNOWN"]


def length_bin(length):
    if length == 0:
        return "zero"
    if length == 16383:
        return "largest"
    return "short" if length < 2048 else "long"


@CoverPoint("top.counter.kind", xf=lambda kind, length, aliased: kind, bins=COUNTER_KINDS)
@CoverPoint("top.counter.length", xf=lambda kind, length, aliased: length_bin(length), bins=LENGTH_BINS)
@CoverCross("top.counter.kind_x_length", items=["top.counter.kind", "top.counter.length"])
@CoverPoint("top.counter.alias", xf=lambda kind, length, aliased: kind if aliased else None, bins=COUNTER_KINDS)
def counted(kind, length, aliased):
    pass


@CoverPoint("top.counter.tie", vname="tie", bins=[True])
def counted_tie(tie):
    pass


@CoverPoint("top.counter.action", xf=lambda action, kind: action, bins=COUNTER_ACTIONS)
@CoverPoint("top.counter.command_kind", xf=lambda action, kind: kind, bins=COUNTER_KINDS)
@CoverCross("top.counter.action_x_kind", items=["top.counter.action", "top.counter.command_kind"])
def counter_op(action, kind):
    pass


@CoverPoint("top.counter.error_response", vname="action", bins=COUNTER_ACTIONS[:2])
def counter_error_response(action):
    pass


# Counter errors and register accesses that the error and register tests make
ERROR_FINDERS = ["update", "walk", "host_read"]
ERROR_COPIES = ["copy1", "copy2", "both"]
COMMAND_CASES = ["read", "read_clear", "clear_kind", "ignored_none", "ignored_busy", "refused_strobe"]


@CoverPoint("top.counter.error.finder", xf=lambda finder, copies, flips: finder, bins=ERROR_FINDERS)
@CoverPoint("top.counter.error.copies", xf=lambda finder, copies, flips: copies, bins=ERROR_COPIES)
@CoverPoint("top.counter.error.flips", xf=lambda finder, copies, flips: flips, bins=[1, 2])
def counter_error(finder, copies, flips):
    pass


@CoverPoint("top.counter.command", vname="kind", bins=COMMAND_CASES)
def counter_command(kind):
    pass


@CoverPoint("top.counter.boundary_hot", vname="action", bins=COUNTER_ACTIONS[:2])
def counter_boundary_hot(action):
    pass


@CoverPoint("top.counter.issue_offset", vname="offset", bins=list(range(16)))
def counter_offset(offset):
    pass


@CoverPoint("top.counter.after_completion", vname="opcode", bins=AFTER_COMPLETION)
def counter_after_completion(opcode):
    pass


@CoverPoint("top.counter.moving", vname="case", bins=MOVING_CASES)
def counter_moving(case):
    pass


@CoverPoint("top.counter.reset", vname="case", bins=["mid_traffic", "first_access"])
def counter_reset(case):
    pass


def export(log, path):
    for name in sorted(coverage_db):
        item = coverage_db[name]
        if name.count(".") < 2:
            continue
        missing = [str(b) for b, hits in item.detailed_coverage.items() if hits == 0]
        log.info("%-28s %3d of %3d  missing %s", name, item.coverage, item.size, " ".join(missing[:12]))
    coverage_db.export_to_xml(filename=str(path))
