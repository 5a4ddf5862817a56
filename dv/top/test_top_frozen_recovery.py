from collections import Counter, deque
from dataclasses import dataclass

import cocotb

from tcam_env import TestbenchError
from placement.ops import MOVE
from test_top_bankmove_errors import (
    INJECT_SHADOW_CORRECTABLE,
    NO_RANGES,
    SEARCH_LEAD,
    VRF,
    Bench,
    Contents,
    Placer,
    acl_tables,
    expect_frozen,
    is_route,
    move_count,
    ripple_routes,
    upset,
)
from solmodel import (
    ROWS_PER_ENTRY,
    Profile,
    Reg,
    Status,
    Table,
    acl_delete,
    bank_move,
    hit_query,
    hit_query_rule,
    result_word,
    route_delete,
    route_insert,
    slot_write,
    table_mode,
)
from solmodel.keys import acl_key, route_key, table_key
from solmodel.spec import DEST_NONE

MALFORMED_TABLE_MODE = 10
MALFORMED_OWNS_BANKS = 13
MALFORMED_RULE_CLASS = 14
PIPELINE_DEPTH = 6


def modes(*tables):
    return sum(1 << table for table in tables)


# CONTENTS WITH CHANGE TRACKING
# The large tables of these tests hold thousands of entries, so each state
# change keeps only the entries it touched, and the lookups are replayed
# against one indexed view that moves forward through the changes.

class Tracked(dict):
    def __init__(self, touched, table):
        super().__init__()
        self.touched = touched
        self.table = table

    def __setitem__(self, key, value):
        self.touched[(self.table, key)] = None
        super().__setitem__(key, value)

    def __delitem__(self, key):
        self.touched[(self.table, key)] = None
        super().__delitem__(key)

    def pop(self, key, *default):
        self.touched[(self.table, key)] = None
        return super().pop(key, *default)


class Ledger(Contents):
    def __init__(self):
        self.touched = {}
        self.items = {table: Tracked(self.touched, table) for table in Table}

    def take(self):
        delta = [(table, ident, self.items[table].get(ident)) for table, ident in self.touched]
        self.touched.clear()
        return delta


class View(Contents):
    """Entries of every table indexed by care mask, for fast best-match answers."""

    def __init__(self):
        self.items = {table: {} for table in Table}
        self.buckets = {table: {} for table in Table}

    def put(self, table, ident, item):
        old = self.items[table].pop(ident, None)
        buckets = self.buckets[table]
        if old is not None:
            bucket = buckets[old.mask]
            key = old.value & old.mask
            del bucket[key][ident]
            if not bucket[key]:
                del bucket[key]
            if not bucket:
                del buckets[old.mask]
        if item is not None:
            self.items[table][ident] = item
            buckets.setdefault(item.mask, {}).setdefault(item.value & item.mask, {})[ident] = item
        return old

    def apply(self, delta):
        return [(table, ident, self.put(table, ident, item)) for table, ident, item in delta]

    def undo(self, reverse):
        for table, ident, item in reversed(reverse):
            self.put(table, ident, item)

    def best(self, table, key):
        matching = []
        for mask, bucket in self.buckets[table].items():
            found = bucket.get(key & mask)
            if found:
                matching.extend(found.values())
        if not matching:
            return {None}
        if is_route(table):
            top = max(item.rank for item in matching)
        else:
            top = min(item.rank for item in matching)
        return {item.data for item in matching if item.rank == top}

    def answers(self, header, tuser, profiles):
        number = tuser & 0xF
        tag = (tuser >> 4) & 0xFFFF
        profile = profiles.get(number, Profile())
        route_value = route_key(header, profile) if profile.route_table is not None else 0
        acl_value = acl_key(header, number, profile, NO_RANGES) if profile.acl_table is not None else 0
        hops, actions = {None}, {None}
        if profile.route_table is not None:
            table = profile.route_table
            hops = self.best(table, table_key(table, route_value, acl_value))
        if profile.acl_table is not None:
            table = profile.acl_table
            actions = self.best(table, table_key(table, route_value, acl_value))
        return {
            result_word(
                tag,
                profile.default_next_hop if hop is None else hop,
                profile.default_action if action is None else action,
                hop is not None,
                action is not None,
                False,
                False,
            )
            for hop in hops
            for action in actions
        }


@dataclass
class Job:
    beats: list
    status: int = Status.OK
    detail: int = 0
    moves: int = None
    what: str = "command"
    finish: object = None


class RecoveryBench(Bench):
    def __init__(self, dut, seed):
        super().__init__(dut, seed)
        self.contents = Ledger()
        self.timeline = [([], 0, 0)]

    def change(self, earliest, latest):
        self.timeline.append((self.contents.take(), earliest, latest))

    def check_lookups(self, records, timeline, profiles):
        """Every answer comes from the states in order, each state inside its window."""
        view = View()
        reached = 0
        forced = 0
        for record in records:
            if record.result is None:
                continue
            position = record.index
            while forced + 1 < len(timeline) and timeline[forced + 1][2] <= position:
                forced += 1
            while reached < forced:
                reached += 1
                view.apply(timeline[reached][0])
            trial = []
            state = reached
            fit = None
            while True:
                if record.result in view.answers(record.header, record.tuser, profiles):
                    fit = state
                    break
                if state + 1 >= len(timeline) or timeline[state + 1][1] > position:
                    break
                state += 1
                trial.append(view.apply(timeline[state][0]))
            if fit is not None:
                reached = fit
                continue
            for reverse in reversed(trial):
                view.undo(reverse)
            allowed = view.answers(record.header, record.tuser, profiles)
            shown = ", ".join(f"0x{value:016x}" for value in sorted(allowed))
            self.error(f"lookup {record.seq} (cycle {record.cycle}, tuser 0x{record.tuser:05x}, header "
                       f"0x{record.header:064x}): result 0x{record.result:016x}, expected {shown}")
        self.log.info("%d lookups checked against %d states", len(records), len(timeline))

    # COMMAND STREAMS

    async def run(self, jobs, depth=PIPELINE_DEPTH):
        """Send the jobs with a few in flight, judging and recording each in completion order."""
        pending = deque()

        async def retire():
            record, job = pending.popleft()
            await self.wait_command(record)
            self.judge(record, job.status, job.detail, job.moves, what=job.what)
            if job.finish is not None:
                job.finish(record)

        for count, job in enumerate(jobs):
            if count and not count % 1024:
                self.log.info("%d of %d commands sent, cycle %d", count, len(jobs), self.cycle)
            pending.append((self.send_command(job.beats), job))
            if len(pending) >= depth:
                await retire()
        while pending:
            await retire()

    def forget_item(self, table, ident):
        item = self.contents.items[table].pop(ident)
        if (table, item) in self.aims:
            self.aims.remove((table, item))
        self.focus = [aim for aim in self.focus if aim != (table, item)]
        return item

    def keep_item(self, table, ident, item):
        old = self.contents.items[table].get(ident)
        if old is not None and (table, old) in self.aims:
            self.aims.remove((table, old))
        self.contents.items[table][ident] = item
        self.aims.append((table, item))

    def route_job(self, table, address, length, hop, moves=None, status=Status.OK):
        def finish(record):
            if status == Status.OK:
                self.keep_item(table, (address, length), self.route_item(table, address, length, hop))
                self.commit(record)

        beats = route_insert(self.next_tag(), table, length, VRF, address, hop)
        return Job(beats, status, 0, moves, f"ROUTE_INSERT of {address:x}/{length} into {table.name}", finish)

    def acl_job(self, table, rule_id, rule_class, action, moves=None, status=Status.OK):
        item = self.acl_item(table, rule_id, rule_class, action)

        def finish(record):
            if status == Status.OK:
                self.keep_item(table, rule_id, item)
                self.commit(record)

        return Job(self.acl_command(table, rule_id, item), status, 0, moves,
                   f"ACL_INSERT of rule 0x{rule_id:03x} into {table.name}", finish)

    # BANK MAP

    async def join(self, table, bank, rank):
        await self.expect(bank_move(self.next_tag(), bank, table, rank), moves=0,
                          what=f"BANK_MOVE of bank {bank} to {table.name}")
        for other, (owner, other_rank) in list(self.map.items()):
            if owner == table and other_rank >= rank:
                self.map[other] = (owner, other_rank + 1)
        self.map[bank] = (table, rank)

    async def leave(self, bank):
        table, rank = self.map[bank]
        await self.expect(bank_move(self.next_tag(), bank, DEST_NONE), moves=0,
                          what=f"BANK_MOVE of bank {bank} out of {table.name}")
        del self.map[bank]
        for other, (owner, other_rank) in list(self.map.items()):
            if owner == table and other_rank > rank:
                self.map[other] = (owner, other_rank - 1)

    def banks_of(self, table):
        return [bank for _, bank in sorted((rank, bank) for bank, (owner, rank) in self.map.items() if owner == table)]

    # RAW ROWS

    def held(self, table, banks):
        """Valid entries of the banks, by slot, as (value, mask)."""
        rows = ROWS_PER_ENTRY[table]
        found = {}
        for bank in banks:
            for row in range(0, self.config.bank_rows, rows):
                valid, value, mask = self.mirror.group(bank, row, rows)
                if valid:
                    found[(bank, row)] = (value, mask)
        return found

    def owners(self, table, banks):
        """The table's items by slot. Every valid entry of the banks must be one of them."""
        known = {(item.value & item.mask, item.mask): ident for ident, item in self.contents.items[table].items()}
        owners = {}
        for slot, key in self.held(table, banks).items():
            ident = known.get(key)
            if ident is None:
                self.error(f"{table.name} bank {slot[0]} row {slot[1]} holds an entry of no rule or route")
                continue
            owners[slot] = ident
        lost = set(self.contents.items[table]) - set(owners.values())
        if lost:
            self.error(f"{table.name}: {len(lost)} entries missing from the rows, first {sorted(lost, key=str)[0]}")
        return owners

    async def clear_rows(self, table, banks):
        """Invalidate every entry of the banks by SLOT_WRITE while lookups run."""
        owners = self.owners(table, banks)
        copies = Counter(owners.values())
        jobs = []
        for bank in banks:
            for row in range(0, self.config.bank_rows, ROWS_PER_ENTRY[table]):
                def finish(record, slot=(bank, row)):
                    ident = owners.pop(slot, None)
                    if ident is not None:
                        copies[ident] -= 1
                        if not copies[ident]:
                            self.forget_item(table, ident)
                    self.commit(record)

                beats = slot_write(self.next_tag(), table, bank, row, 0, 0, 0, valid=False)
                jobs.append(Job(beats, Status.OK, 0, 0, f"SLOT_WRITE invalidating bank {bank} row {row}", finish))
        await self.run(jobs)
        if self.contents.items[table]:
            self.error(f"{table.name} still holds {len(self.contents.items[table])} entries after the invalidations")
        for bank in banks:
            await self.expect_register(Reg.VALID_COUNT + 4 * bank, 0, f"bank {bank} after the invalidations ")

    async def rewrite(self, table, bank, row, ident, item, what):
        """One SLOT_WRITE of a raw table's entry, seen by lookups from its commit on."""
        record = await self.expect(slot_write(self.next_tag(), table, bank, row, item.value, item.mask, item.data),
                                   moves=0, what=what)
        self.keep_item(table, ident, item)
        self.commit(record)


# RECOVERY STEPS

async def set_raw(bench, table, managed, what):
    """TABLE_MODE raw of the frozen table under traffic aimed at its entries: no write, no answer changed."""
    banks = bench.banks_of(table)
    bench.focus = [(table, item) for item in bench.contents.items[table].values()]
    bench.focus_share = 0.7
    writes = len(bench.mirror.writes)
    bench.traffic()
    await bench.cycles(40)
    record = await bench.expect(table_mode(bench.next_tag(), table, False), Status.OK, 0, 0,
                                what=f"TABLE_MODE raw of frozen {table.name}")
    await bench.cycles(60)
    bench.stop_traffic()
    await bench.quiet()
    touched = [w for w in bench.mirror.writes[writes:] if w.bank in banks]
    if touched:
        bench.error(f"TABLE_MODE raw of {table.name} wrote {len(touched)} bank groups, first bank {touched[0].bank} "
                    f"row {touched[0].row} in cycle {touched[0].cycle}")
    await bench.expect_register(Reg.TABLE_MODES, modes(*managed), f"after {what} ")
    await bench.expect_bank_map(f"after {what} ")
    await bench.expect_valid_counts(f"after {what} ")
    bench.log.info("TABLE_MODE raw of %s: last beat in cycle %d, completion in cycle %d, commit %d", table.name,
                   record.accept_cycle, record.cpl_cycle, record.seen.commit_seq)
    bench.focus = []
    return record


async def empty_and_manage(bench, table, managed_after):
    """Invalidate the raw table's rows, move its banks out and make it managed again."""
    banks = bench.banks_of(table)
    bench.traffic()
    await bench.clear_rows(table, banks)
    for bank in banks:
        await bench.leave(bank)
    await bench.expect(table_mode(bench.next_tag(), table, True), what=f"TABLE_MODE managed of empty {table.name}")
    bench.stop_traffic()
    await bench.quiet()
    await bench.expect_register(Reg.TABLE_MODES, modes(*managed_after), f"after {table.name} is managed again ")
    await bench.expect_bank_map(f"after {table.name} gave up its banks ")
    await bench.expect_valid_counts(f"after {table.name} gave up its banks ")
    return banks


async def refused_mode_changes(bench, frozen, other, managed, what):
    """TABLE_MODE managed of the frozen table and raw of the other one fail on the banks they own."""
    modes_before = modes(*managed) | 1 << (4 + frozen)
    await bench.expect(table_mode(bench.next_tag(), frozen, True), Status.MALFORMED, MALFORMED_OWNS_BANKS, 0,
                       what=f"TABLE_MODE managed of frozen {frozen.name}")
    await bench.expect(table_mode(bench.next_tag(), other, False), Status.MALFORMED, MALFORMED_OWNS_BANKS, 0,
                       what=f"TABLE_MODE raw of managed {other.name}, which owns banks")
    await bench.expect_register(Reg.TABLE_MODES, modes_before, f"after the refused mode changes {what}")


# A4 FROZEN BY A FAILED INSERT

@cocotb.test(timeout_time=4000, timeout_unit="us")
async def acl_insert_frozen_recovery(dut):
    """A4 frozen by an insert leaves the frozen state by TABLE_MODE raw, is emptied, managed again and refilled."""
    bench = await RecoveryBench.start(dut, seed=91)
    await acl_tables(bench)
    first = await bench.acl_add(Table.A4, 0x101, 5, 0x111111, moves=0, inject=INJECT_SHADOW_CORRECTABLE)
    second = await bench.acl_add(Table.A4, 0x102, 10, 0x222222, moves=0)
    await bench.acl_add(Table.A4, 0x150, 50, 0x150150)
    await bench.acl_add(Table.A4, 0x140, 40, 0x140140)
    bench.expect_at(Table.A4, 3, 0, first, "rule 0x101")
    bench.expect_at(Table.A4, 3, 2, second, "rule 0x102")

    # Rule 0x102 moves first, then 0x101, whose shadow word fails
    new = bench.acl_item(Table.A4, 0x103, 3, 0x333333)
    bench.focus = [(Table.A4, new)]
    await upset(bench, bench.acl_command(Table.A4, 0x103, new), (3, 0), 1, "ACL insert")
    bench.expect_places(Table.A4, [3, 4], second, 2, "rule 0x102")
    refusals = [
        (bench.acl_command(Table.A4, 0x1FF, bench.acl_item(Table.A4, 0x1FF, 20, 0x666666)), "new rule"),
        (acl_delete(bench.next_tag(), Table.A4, 0x102), "ACL_DELETE"),
        (hit_query_rule(bench.next_tag(), Table.A4, 0x101), "HIT_QUERY"),
    ]
    await expect_frozen(bench, Table.A4, refusals, (Table.A4, Table.A6), "the ACL insert")
    await refused_mode_changes(bench, Table.A4, Table.A6, (Table.A4, Table.A6), "of frozen A4 ")
    await bench.expect(bench.acl_command(Table.A6, 0x101, bench.acl_item(Table.A6, 0x101, 5, 0x616161)),
                       Status.MALFORMED, MALFORMED_RULE_CLASS, 0, what="ACL_INSERT into A6 of rule 0x101, live in A4")

    # Leave the frozen state
    await set_raw(bench, Table.A4, (Table.A6,), "TABLE_MODE raw of A4")
    bench.traffic()
    await bench.expect(bench.acl_command(Table.A4, 0x1FF, bench.acl_item(Table.A4, 0x1FF, 20, 0x666666)),
                       Status.MALFORMED, MALFORMED_TABLE_MODE, 0, what="ACL_INSERT into raw A4")
    await bench.expect(hit_query(bench.next_tag(), Table.A4, 3, 2), hit=None, what="raw HIT_QUERY of A4")
    await bench.expect(hit_query_rule(bench.next_tag(), Table.A6, 0x202), hit=None,
                       what="HIT_QUERY of A6 rule 0x202 after A4 was forgotten")

    # The forgotten rule ids are dead, so A6 takes them
    reused = {0x101: 6, 0x102: 12, 0x103: 2, 0x140: 45, 0x150: 60}
    for rule_id, rule_class in reused.items():
        await bench.acl_add(Table.A6, rule_id, rule_class, 0x600000 | rule_id)
    await bench.acl_remove(Table.A6, 0x201)

    # The raw rows are the host's now
    places = bench.mirror.places([3, 4], Table.A4, first)
    if len(places) != 1:
        raise TestbenchError(f"rule 0x101 held at {places} before its rewrite")
    await bench.rewrite(Table.A4, *places[0], 0x101, bench.acl_item(Table.A4, 0x101, 5, 0x717171),
                        "SLOT_WRITE of a new action for rule 0x101")
    rows = bench.config.bank_rows
    free_row = next(row for row in range(rows // 2, rows, ROWS_PER_ENTRY[Table.A4])
                    if not bench.mirror.group(4, row, ROWS_PER_ENTRY[Table.A4])[0])
    await bench.rewrite(Table.A4, 4, free_row, "host", bench.acl_item(Table.A4, 0x1AB, 30, 0xABABAB),
                        "SLOT_WRITE of a new entry into raw A4")
    await bench.cycles(40)
    bench.stop_traffic()
    await bench.quiet()
    await empty_and_manage(bench, Table.A4, (Table.A4, Table.A6))

    # Managed again: no bank yet, then its two banks and every entry filled
    bench.traffic()
    await bench.expect(bench.acl_command(Table.A4, 0x1FE, bench.acl_item(Table.A4, 0x1FE, 5, 0x818181)),
                       Status.TABLE_FULL, 0, 0, what="ACL_INSERT into A4 with no bank")
    for rule_id in reused:
        await bench.acl_remove(Table.A6, rule_id)
    await bench.join(Table.A4, 3, 0)
    await bench.join(Table.A4, 4, 1)
    jobs = [bench.acl_job(Table.A4, rule_id, rule_class, 0x410000 | rule_id)
            for rule_id, rule_class in ((0x101, 5), (0x102, 10), (0x103, 3), (0x140, 40), (0x150, 50))]
    entries = 2 * bench.config.entries_per_bank(Table.A4)
    for index in range(entries - len(jobs)):
        rule_id = 0x500 + index
        jobs.append(bench.acl_job(Table.A4, rule_id, bench.rng.randrange(64), 0x420000 | rule_id))
    await bench.run(jobs)
    await bench.expect(bench.acl_command(Table.A4, 0x7FF, bench.acl_item(Table.A4, 0x7FF, 31, 0x7F7F7F)),
                       Status.TABLE_FULL, 0, 0, what="ACL_INSERT into full A4")
    await bench.acl_add(Table.A6, 0x202 + 1, 33, 0x203203)
    await bench.cycles(40)
    bench.stop_traffic()
    await bench.quiet()
    await bench.expect_register(Reg.TABLE_MODES, modes(Table.A4, Table.A6), "after the refill ")
    await bench.expect_valid_counts("after the refill ")
    await bench.close()


# R4 FROZEN BY A FAILED DELETE RIPPLE

@cocotb.test(timeout_time=6000, timeout_unit="us")
async def route_delete_frozen_recovery(dut):
    """R4 frozen by a delete ripple is forgotten, emptied and refilled while R6 keeps working."""
    bench = await RecoveryBench.start(dut, seed=93)
    banks = [3, 4, 8]
    await bench.manage(Table.R4, banks)
    await bench.manage(Table.R6, [6])
    placer = Placer(Table.R4, banks, bench.config)
    items = {}
    for address, length, hop in ripple_routes():
        items[length, address] = await bench.route_add(Table.R4, address, length, hop,
                                                        moves=move_count(placer.insert(address, length)))
    await bench.route_add(Table.R6, 0x20010DB8 << 96, 32, 0x61, moves=0)
    await bench.route_add(Table.R6, 0x20010DB8ABCD << 80, 48, 0x62)

    # The ripple moves 128/6, 128/5 and 128/4 up by one entry, and 128/5 fails
    source = placer.slot(0x80000000, 5)
    items[5, 0x80000000] = await bench.route_add(Table.R4, 0x80000000, 5, 0x25, moves=0,
                                                 inject=INJECT_SHADOW_CORRECTABLE)
    outcome = placer.delete(0x60000000, 3)
    ripple = [op for op in outcome.ops if op.kind == MOVE]
    if len(ripple) < 3 or ripple[1].src != source[1]:
        raise TestbenchError(f"placement rules give {[str(op) for op in outcome.ops]} for the delete")
    bench.forget_item(Table.R4, (0x60000000, 3))
    bench.focus = [(Table.R4, items[3, 0x60000000])]
    record = await upset(bench, route_delete(bench.next_tag(), Table.R4, 3, VRF, 0x60000000), source, 1,
                         "route delete")
    bench.change(bench.index_at(record.accept_cycle - SEARCH_LEAD), bench.index_of(record.seen.commit_seq))
    bench.expect_places(Table.R4, banks, items[6, 0x80000000], 2, "128.0.0.0/6")
    refusals = [
        (route_insert(bench.next_tag(), Table.R4, 8, VRF, 0x2A000000, 0x5A), "new route"),
        (route_delete(bench.next_tag(), Table.R4, 1, VRF, 0x80000000), "ROUTE_DELETE"),
        (bench.route_query(Table.R4, 0x80000000, 1), "HIT_QUERY"),
        (bank_move(bench.next_tag(), 7, Table.R4, 1), "BANK_MOVE joining"),
    ]
    await expect_frozen(bench, Table.R4, refusals, (Table.R4, Table.R6), "the route delete")
    await refused_mode_changes(bench, Table.R4, Table.R6, (Table.R4, Table.R6), "of frozen R4 ")

    # R6 keeps working beside the frozen table
    bench.traffic()
    await bench.route_add(Table.R6, 0x20010DB8ABCD0001 << 64, 64, 0x63)
    await bench.route_remove(Table.R6, 0x20010DB8ABCD << 80, 48)
    bench.stop_traffic()
    await bench.quiet()

    await set_raw(bench, Table.R4, (Table.R6,), "TABLE_MODE raw of R4")
    bench.traffic()
    await bench.expect(route_insert(bench.next_tag(), Table.R4, 8, VRF, 0x2A000000, 0x5A), Status.MALFORMED,
                       MALFORMED_TABLE_MODE, 0, what="ROUTE_INSERT into raw R4")
    await bench.expect(table_mode(bench.next_tag(), Table.R6, False), Status.MALFORMED, MALFORMED_OWNS_BANKS, 0,
                       what="TABLE_MODE raw of R6 after the recovery of R4")
    await bench.expect(bench.route_query(Table.R6, 0x20010DB8 << 96, 32), hit=None,
                       what="HIT_QUERY of an R6 route after R4 was forgotten")
    await bench.route_add(Table.R6, 0x20010DB8 << 96 | 0x77 << 80, 48, 0x64)
    places = bench.mirror.places(banks, Table.R4, items[1, 0x80000000])
    if len(places) != 1:
        raise TestbenchError(f"128.0.0.0/1 held at {places} before its rewrite")
    await bench.rewrite(Table.R4, *places[0], (0x80000000, 1), bench.route_item(Table.R4, 0x80000000, 1, 0x41),
                        "SLOT_WRITE of a new next hop for 128.0.0.0/1")
    free_row = next(row for row in range(bench.config.bank_rows - 1, -1, -1) if not bench.mirror.group(8, row, 1)[0])
    await bench.rewrite(Table.R4, 8, free_row, (0x2A000000, 8), bench.route_item(Table.R4, 0x2A000000, 8, 0x42),
                        "SLOT_WRITE of a new route into raw R4")
    bench.stop_traffic()
    await bench.quiet()
    await empty_and_manage(bench, Table.R4, (Table.R4, Table.R6))

    # Managed again with one bank: the same routes, then every entry
    bench.traffic()
    await bench.expect(route_insert(bench.next_tag(), Table.R4, 8, VRF, 0x2A000000, 0x5A), Status.TABLE_FULL, 0, 0,
                       what="ROUTE_INSERT into R4 with no bank")
    await bench.join(Table.R4, 3, 0)
    placer = Placer(Table.R4, [3], bench.config)
    jobs = [bench.route_job(Table.R4, address, length, hop | 0x100,
                            moves=move_count(placer.insert(address, length)))
            for address, length, hop in ripple_routes()]
    for index in range(bench.config.entries_per_bank(Table.R4) - len(jobs)):
        address = 0x2B000000 | index << 8
        jobs.append(bench.route_job(Table.R4, address, 24, 0x20000 | index,
                                    moves=move_count(placer.insert(address, 24))))
    await bench.run(jobs)
    await bench.expect(route_insert(bench.next_tag(), Table.R4, 24, VRF, 0x2C000000, 0x5A), Status.TABLE_FULL, 0, 0,
                       what="ROUTE_INSERT into full R4")

    # R6 filled to every entry of its bank
    present = len(bench.contents.items[Table.R6])
    jobs = [bench.route_job(Table.R6, 0x20010DB9 << 96 | index << 80, 48, 0x30000 | index)
            for index in range(bench.config.entries_per_bank(Table.R6) - present)]
    await bench.run(jobs)
    await bench.expect(route_insert(bench.next_tag(), Table.R6, 48, VRF, 0x20010DBA << 96, 0x5B), Status.TABLE_FULL,
                       0, 0, what="ROUTE_INSERT into full R6")
    await bench.route_remove(Table.R6, 0x20010DB8ABCD0001 << 64, 64)
    await bench.cycles(40)
    bench.stop_traffic()
    await bench.quiet()
    await bench.expect_register(Reg.TABLE_MODES, modes(Table.R4, Table.R6), "after the refill ")
    await bench.expect_bank_map("after the refill ")
    await bench.expect_valid_counts("after the refill ")
    await bench.close()
