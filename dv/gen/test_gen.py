import random

from solgen import AclRules, RawTables, key_layout, prefix_mask, prefix_value, standard_profiles, standard_ranges
from solmodel import RELEASE, Status, Table, TcamModel, bank_move, table_mode
from solmodel.commands import Command


def test_prefix_layout():
    assert prefix_mask(Table.R4, 8) == (0xFFF << 68) | (0xFF << 60)
    assert prefix_value(Table.R4, 5, 0x0A0B0C0D, 16) == (5 << 68) | (0x0A0B << 52)
    assert prefix_mask(Table.R6, 128) == ((1 << 140) - 1) << 20
    assert prefix_mask(Table.R6, 0) == 0xFFF << 148


def build(seed):
    rng = random.Random(seed)
    profiles = standard_profiles()
    ranges = standard_ranges()
    tables = RawTables(RELEASE, rng, profiles)
    model = TcamModel(RELEASE)
    for number, profile in profiles.items():
        model.set_profile(number, profile)
    for index, port_range in enumerate(ranges):
        model.set_range(index, port_range)
    return tables, model, ranges


def test_random_stream_is_mostly_legal():
    tables, model, _ = build(1)
    statuses = []
    for _ in range(400):
        beats = tables.random_command()
        statuses.append(model.command(beats, model.next_seq).status)
    assert statuses.count(Status.OK) > 0.8 * len(statuses)
    assert any(s == Status.MALFORMED for s in statuses)
    for table in Table:
        assert tables.entries_of(table)


def test_generated_lookups_hit():
    tables, model, ranges = build(2)
    for _ in range(300):
        model.command(tables.random_command(), model.next_seq)
    hits = 0
    searched = 0
    for _ in range(400):
        header, tuser = tables.lookup(ranges, hit_ratio=1.0)
        answers = model.answers(10, header, tuser)
        assert len(answers) == 1
        model.accept_lookup(model.next_seq, 10, answers[0])
        if answers[0].route_table is not None or answers[0].acl_table is not None:
            searched += 1
            hits += bool(answers[0].winners)
    assert hits > 0.8 * searched


def test_view_follows_model():
    tables, model, _ = build(3)
    for _ in range(300):
        beats = tables.random_command()
        model.command(beats, model.next_seq)
    for (bank, row), entry in tables.slots.items():
        stored = model.entry_at(bank, row)
        assert stored is not None
        assert (stored.value, stored.mask, stored.data) == (entry.value, entry.mask, entry.data)
    assert sum(len(model.entries[b]) for b in range(RELEASE.num_banks)) == len(tables.slots)
    assert Command(beats).opcode in (5, 6, 8)


def managed(seed, banks=1):
    rng = random.Random(seed)
    profiles = standard_profiles()
    ranges = standard_ranges()
    rules = AclRules(RELEASE, rng, profiles, ranges)
    model = TcamModel(RELEASE)
    for number, profile in profiles.items():
        model.set_profile(number, profile)
    for index, port_range in enumerate(ranges):
        model.set_range(index, port_range)
    for table, first in ((Table.A4, 0), (Table.A6, 8)):
        model.command(table_mode(0, table, True), 0)
        for bank in range(first, first + banks):
            model.command(bank_move(0, bank, table), 0)
        rules.banks[table] = banks
    return rules, model


def test_acl_layout_follows_the_standard_selectors():
    selectors = standard_profiles()[3].acl_byte_sel
    layout = key_layout(selectors, 20)
    assert layout["src_addr"] == [2, 3, 4, 5]
    assert layout["dst_addr"] == [6, 7, 8, 9]
    assert layout["src_range"] == [10, 11] and layout["dst_range"] == [12, 13]
    assert layout["src_port"] == [14, 15] and layout["profile"] == [0]
    wide = key_layout(standard_profiles()[7].acl_byte_sel, 40)
    assert wide["src_addr"] == list(range(2, 18))


def test_acl_view_follows_model_to_full():
    rules, model = managed(4)
    statuses = []
    for table in (Table.A4, Table.A6):
        while len(rules.rules_of(table)) < rules.capacity(table):
            statuses.append(model.command(rules.insert(table), model.next_seq).status)
        full = model.command(rules.insert(table), model.next_seq)
        assert full.status == Status.TABLE_FULL
        rule_id = rules.rules_of(table)[0]
        assert model.command(rules.replace(rule_id), model.next_seq).status == Status.OK
    assert set(statuses) == {Status.OK}
    for _ in range(300):
        table = rules.rng.choice([Table.A4, Table.A6])
        assert model.command(rules.random_command(table), model.next_seq).status == Status.OK
    for rule_id, rule in rules.live.items():
        stored = model.rules[rule_id]
        assert (stored.table, stored.rule_class, stored.value, stored.mask, stored.data) == (
            rule.table, rule.rule_class, rule.value, rule.mask, rule.action)
    assert len(model.rules) == len(rules.live)
    actions = [rule.action for rule in rules.live.values()]
    assert len(set(actions)) == len(actions)


def test_acl_lookups_hit_and_overlap():
    rules, model = managed(5)
    for table in (Table.A4, Table.A6):
        for _ in range(int(0.95 * rules.capacity(table))):
            model.command(rules.insert(table), model.next_seq)
    hits = ties = 0
    for index in range(400):
        table = (Table.A4, Table.A6)[index % 2]
        header, tuser = rules.lookup(table, hit_ratio=1.0)
        answers = model.answers(10, header, tuser)
        model.accept_lookup(model.next_seq, 10, answers[0])
        hits += answers[0].acl is not None
        ties += len(answers) > 1
    assert hits > 0.8 * 400
    assert ties > 10
