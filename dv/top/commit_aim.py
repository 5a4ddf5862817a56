from dataclasses import dataclass

from tcam_env import SEARCH_STAGE
from solgen.acl import AclRule
from solmodel import Opcode, Status, Table, TcamModel, acl_delete, acl_insert
from solmodel.commands import Command
from solmodel.keys import acl_key, table_key
from solmodel.routes import RouteKey
from solmodel.spec import ones

AIM_TRIES = 24
RULE_TRIES = 12
LEAD = 8  # aimed lookups ahead of the command, beyond those already queued
TAIL = 8


def acl_answer(result):
    return result >> 61 & 1, result >> 36 & ones(24)


def route_answer(result):
    return result >> 60 & 1, result >> 16 & ones(20)


@dataclass
class Aim:
    """One update and the lookup aimed at it, with the answers it may get before and after the commit."""

    table: int
    beats: list
    header: int
    tuser: int
    before: set
    after: set
    answer: object
    record: object = None
    first_seq: int = None
    end_seq: int = None
    latency: int = None


class CommitAimer:
    """Updates run one at a time under a lookup every cycle aimed at the key each one changes.

    The first lookup whose answer shows the change is found from the results
    alone. Its sequence number, counted by the testbench from 0 after reset,
    must be the completion's commit number, and the latency runs from the edge
    that takes the last beat to the edge of that lookup's search.
    """

    def __init__(self, env, fallback):
        self.env = env
        self.fallback = fallback
        self.current = None
        self.aims = []
        self.unaimed = {}

    def request(self):
        if self.current is None:
            return self.fallback()
        return self.current.header, self.current.tuser

    def give_up(self, table, why):
        self.unaimed.setdefault(table, {})
        self.unaimed[table][why] = self.unaimed[table].get(why, 0) + 1

    async def run(self, aim):
        env = self.env
        aim.first_seq = env.req_count
        self.current = aim
        await env.cycles(LEAD)
        aim.record = env.send_command(aim.beats)
        await env.wait_command(aim.record)
        await env.cycles(TAIL)
        aim.end_seq = env.req_count
        self.aims.append(aim)

    # RESULTS

    def judge(self, aim):
        """The first lookup that sees the change; every aimed lookup must know its result by now."""
        env = self.env
        seen = aim.record.seen
        name = Table(aim.table).name
        what = f"{name} {Opcode(seen.opcode).name} tag 0x{seen.tag:04x}"
        if seen.status != Status.OK:
            env.error(f"{what}: aimed update completed {seen.describe()}")
            return
        aimed = [record for record in env.lookups[aim.first_seq:aim.end_seq]
                 if (record.header, record.tuser) == (aim.header, aim.tuser)]
        first = None
        for record in aimed:
            if record.result is None:
                env.error(f"{what}: aimed lookup {record.seq} has no result")
                return
            answer = aim.answer(record.result)
            if answer in aim.after:
                first = record if first is None else first
            elif answer in aim.before and first is not None:
                env.error(f"{what}: lookup {record.seq} answered as before the change, after lookup {first.seq} "
                          "had seen it")
                return
            elif answer not in aim.before:
                env.error(f"{what}: lookup {record.seq} answered {answer}, expected one of {sorted(aim.before)} "
                          f"before the change or {sorted(aim.after)} after it")
                return
        if first is None:
            env.error(f"{what}: none of the {len(aimed)} aimed lookups saw the change")
            return
        earlier = env.lookups[first.seq - 1] if first.seq else None
        if earlier is None or earlier not in aimed or earlier.cycle != first.cycle - 1:
            env.error(f"{what}: lookup {first.seq} saw the change, but the lookup before it was not aimed "
                      "in the cycle before, so the edge is not exact")
            return
        if first.seq != seen.commit_seq:
            env.error(f"{what}: lookup {first.seq} is the first to see the change, the completion reports "
                      f"commit {seen.commit_seq}")
        aim.latency = first.cycle + SEARCH_STAGE - aim.record.accept_cycle

    def report(self, table, target, what):
        """One summary line for the table; fails on the commit bound and on updates not measured."""
        env = self.env
        mine = [aim for aim in self.aims if aim.table == table]
        for aim in mine:
            self.judge(aim)
        cycles = [aim.latency for aim in mine if aim.latency is not None]
        skipped = self.unaimed.get(table, {})
        if skipped:
            env.log.info("%s: updates not aimed for want of a key that tells them apart: %s", what, skipped)
        if not cycles:
            env.error(f"{what}: no aimed update was measured")
            return None
        worst = max(cycles)
        moves = [aim.record.seen.moves for aim in mine if aim.latency is not None]
        line = (f"{what}: {len(cycles)} aimed updates, latency to the first changed search worst {worst} "
                f"mean {sum(cycles) / len(cycles):.1f} cycles (target {target}), moves worst {max(moves)} "
                f"mean {sum(moves) / len(moves):.2f}")
        env.log.info("%s", line)
        if worst > target:
            slowest = next(aim for aim in mine if aim.latency == worst)
            seen = slowest.record.seen
            env.error(f"{what}: {Opcode(seen.opcode).name} tag 0x{seen.tag:04x} was first seen by a search "
                      f"{worst} cycles after its last beat, over {target}")
        return line


# ACL AIMS

def acl_answers(rules, live, table, header, number):
    """Every answer a lookup may get from a rule set, and the ids of the rules tied for it."""
    profile = rules.profiles[number]
    key = table_key(table, 0, acl_key(header, number, profile, rules.ranges))
    matching = [(rule_id, rule) for rule_id, rule in live.items()
                if rule.table == table and (key ^ rule.value) & rule.mask == 0]
    if not matching:
        return {(0, profile.default_action)}, []
    best = min(rule.rule_class for _, rule in matching)
    tied = [rule_id for rule_id, rule in matching if rule.rule_class == best]
    return {(1, live[rule_id].action) for rule_id in tied}, tied


def acl_header_for(rules, table, rule):
    """A header and profile aimed at the rule, as the generator aims its lookups."""
    number = rules.rng.choice(rules.searching[table])
    profile_byte = rules.layout[table]["profile"]
    if profile_byte:
        shift = rules.width(table) - 8 - 8 * profile_byte[0]
        if (rule.mask >> shift) & 0xFF:
            number = (rule.value >> shift) & 0xFF
    return rules.headers.acl_header(rules.profiles[number], rules.ranges, table, rule.value, rule.mask), number


def acl_key_for(rules, live, table, rule_id):
    """A header that only this rule matches in its class, with no better class matching."""
    for _ in range(AIM_TRIES):
        header, number = acl_header_for(rules, table, live[rule_id])
        answers, tied = acl_answers(rules, live, table, header, number)
        if tied == [rule_id]:
            return header, number
    return None


def acl_aim(aimer, rules, table, fill):
    """An insert, delete or replace of a rule of the table, with its aimed lookup, or None."""
    rng = rules.rng
    live = dict(rules.live)
    held = rules.rules_of(table)
    level = len(held) / max(1, rules.capacity(table))
    choice = rng.random()
    tuser_tag = rng.getrandbits(16) << 4
    if held and (choice < 0.1 or rules.is_full(table) or (level >= fill and choice < 0.7)):
        replace = choice < 0.1
        for _ in range(RULE_TRIES):
            rule_id = rng.choice(held)
            old = live[rule_id]
            if replace:
                value, mask = rules.random_rule(table)
                if not mask:
                    # A rule that matches every key would hide the updates after it
                    continue
                new = AclRule(table, old.rule_class, value, mask, rules.next_action(rule_id))
                after_live = {**live, rule_id: new}
                found = acl_key_for(rules, after_live, table, rule_id)
                if found is None:
                    continue
                header, number = found
                before, _ = acl_answers(rules, live, table, header, number)
                rules.live[rule_id] = new
                beats = acl_insert(rules.next_tag(), table, new.rule_class, rule_id, new.action, value, mask)
                return Aim(table, beats, header, number | tuser_tag, before, {(1, new.action)}, acl_answer)
            found = acl_key_for(rules, live, table, rule_id)
            if found is None:
                continue
            header, number = found
            after_live = {key: rule for key, rule in live.items() if key != rule_id}
            after, _ = acl_answers(rules, after_live, table, header, number)
            return Aim(table, rules.delete(table, rule_id), header, number | tuser_tag, {(1, old.action)}, after,
                       acl_answer)
        aimer.give_up(table, "replace" if replace else "delete")
        return None
    for _ in range(RULE_TRIES):
        rule_id = rules.free_id()
        value, mask = rules.random_rule(table)
        if not mask:
            continue
        new = AclRule(table, rng.choice(rules.classes), value, mask, rules.next_action(rule_id))
        after_live = {**live, rule_id: new}
        found = acl_key_for(rules, after_live, table, rule_id)
        if found is None:
            continue
        header, number = found
        before, _ = acl_answers(rules, live, table, header, number)
        rules.live[rule_id] = new
        beats = acl_insert(rules.next_tag(), table, new.rule_class, rule_id, new.action, value, mask)
        return Aim(table, beats, header, number | tuser_tag, before, {(1, new.action)}, acl_answer)
    aimer.give_up(table, "insert")
    return None


# ROUTE AIMS

def longest_match(live, vrf, address, bits):
    exact = RouteKey(vrf, bits, address)
    best = None
    for key in live:
        if key.covers(exact, bits) and (best is None or key.length > best.length):
            best = key
    return best


def route_aim(aimer, view, fill):
    """One update of the route table from the view's own mix, with its aimed lookup, or None."""
    rng = view.rng
    before_live = dict(view.live)
    beats = view.update(fill)
    command = Command(beats)
    key = TcamModel.route_key_of(command)
    address = view.aimed_address(key)
    live = before_live if command.opcode == Opcode.ROUTE_DELETE else view.live
    if longest_match(live, key.vrf, address, view.bits) != key:
        aimer.give_up(view.table, "no address whose longest match is the route")
        return beats, None
    number = rng.choice(view.searching)
    profile = view.profiles[number]

    def answer_of(routes):
        best = longest_match(routes, key.vrf, address, view.bits)
        return (1, routes[best]) if best is not None else (0, profile.default_next_hop)

    before, after = answer_of(before_live), answer_of(view.live)
    if before == after:
        aimer.give_up(view.table, "no change in the answer")
        return beats, None
    header = view.header(profile, key.vrf, address)
    return beats, Aim(view.table, beats, header, number | rng.getrandbits(16) << 4, {before}, {after},
                      route_answer)
