import random

from solgen import (
    MAX_CHAIN,
    AclRules,
    RawTables,
    RouteTable,
    key_layout,
    prefix_mask,
    prefix_value,
    standard_profiles,
    standard_ranges,
)
from solmodel import RELEASE, ChainForest, Opcode, Status, Table, TcamModel, bank_move, table_mode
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


def managed(seed, banks=1, distinct=False):
    rng = random.Random(seed)
    profiles = standard_profiles()
    ranges = standard_ranges()
    rules = AclRules(RELEASE, rng, profiles, ranges, distinct=distinct)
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


def test_distinct_rules_never_share_rows():
    rules, model = managed(6, distinct=True)
    for table in (Table.A4, Table.A6):
        while not rules.is_full(table):
            assert model.command(rules.insert(table), model.next_seq).status == Status.OK
        for _ in range(300):
            assert model.command(rules.random_command(table), model.next_seq).status == Status.OK
        patterns = [(rule.value, rule.mask) for rule in rules.live.values() if rule.table == table]
        assert len(set(patterns)) == len(patterns)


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


def route_model(config, tables, banks):
    model = TcamModel(config)
    for number, profile in standard_profiles().items():
        model.set_profile(number, profile)
    for table, first in tables:
        model.command(table_mode(0, table, True), 0)
        for bank in range(first, first + banks):
            model.command(bank_move(0, bank, table, 9), 0)
    return model


def test_route_chains_fall_off():
    for table, seed in ((Table.R4, 11), (Table.R6, 12)):
        routes = RouteTable(table, random.Random(seed), capacity=4096)
        keys = routes.build(4000)
        assert len(set(keys)) == len(keys) == 4000
        chains = ChainForest(table, keys).chain_lengths()
        assert max(chains) <= MAX_CHAIN
        assert sum(1 for n in chains if n <= 2) > 0.95 * len(chains)
        assert any(n >= 4 for n in chains)
        assert {key.vrf for key in keys} == set(routes.vrfs)


def test_route_lengths_follow_the_tables():
    keys = RouteTable(Table.R4, random.Random(13), capacity=4096).build(4000)
    lengths = [key.length for key in keys]
    assert sum(1 for n in lengths if 8 <= n <= 24) > 0.99 * len(lengths)
    assert sum(1 for n in lengths if n > 24) <= 4
    assert lengths.count(24) > 0.3 * len(lengths)
    keys = RouteTable(Table.R6, random.Random(14), capacity=4096).build(4000)
    lengths = [key.length for key in keys]
    assert sum(1 for n in lengths if 32 <= n <= 48) > 0.8 * len(lengths)
    assert any(48 < n <= 64 for n in lengths)
    assert 0 < lengths.count(128) < 0.02 * len(lengths)


def test_route_defaults_keep_the_chain_bound():
    routes = RouteTable(Table.R4, random.Random(15), defaults=True, capacity=2000)
    keys = routes.build(2000)
    assert all(routes.key(vrf, 0, 0) in keys for vrf in routes.vrfs)
    assert max(ChainForest(Table.R4, keys).chain_lengths()) <= MAX_CHAIN


def test_route_trace_is_bgp_like_and_deterministic():
    def run(seed):
        routes = RouteTable(Table.R4, random.Random(seed), capacity=256)
        for key in routes.build(240):
            routes.insert(key)
        return routes, routes.trace(2000)

    routes, trace = run(16)
    assert trace == run(16)[1]
    assert trace != run(17)[1]
    named = [RouteTable.seeded(Table.R6, "bgp", capacity=64) for _ in range(2)]
    assert named[0].build(60) == named[1].build(60)
    opcodes = [Command(beats).opcode for beats in trace]
    deletes = opcodes.count(Opcode.ROUTE_DELETE)
    assert 2.5 < opcodes.count(Opcode.ROUTE_INSERT) / deletes < 3.5
    assert 0.9 * 256 <= len(routes.live) <= 256
    assert max(ChainForest(Table.R4, routes.live).chain_lengths()) <= MAX_CHAIN


def test_route_view_follows_model_and_headers_hit():
    model = route_model(RELEASE, ((Table.R4, 0), (Table.R6, 4)), 1)
    profiles = standard_profiles()
    views = {}
    for table in (Table.R4, Table.R6):
        routes = RouteTable(table, random.Random(18 + table), capacity=RELEASE.entries_per_bank(table),
                            profiles=profiles, defaults=table == Table.R6)
        views[table] = routes
        for key in routes.build(int(0.95 * routes.capacity)):
            assert model.command(routes.insert(key), model.next_seq).status == Status.OK
        full = [routes.insert(routes.new_key()) for _ in range(routes.capacity - len(routes.live))]
        assert {model.command(beats, model.next_seq).status for beats in full} == {Status.OK}
        assert model.command(routes.insert(routes.new_key()), model.next_seq).status == Status.TABLE_FULL
        for beats in routes.trace(200):
            assert model.command(beats, model.next_seq).status == Status.OK
        stored = {key: route.data for key, route in model.routes[table].items()}
        assert stored == routes.live
        present = routes.keys()[0]
        assert model.command(routes.query(present), model.next_seq).status == Status.OK
    for table, routes in views.items():
        hits = misses = 0
        for index in range(300):
            key = routes.rng.choice(routes.keys())
            header, number = routes.aimed_header(key)
            answer = model.answers(10, header, number)[0]
            model.accept_lookup(model.next_seq, 10, answer)
            hits += answer.route is not None and answer.route.entry.key == key
            header, number = routes.miss_header()
            answer = model.answers(10, header, number)[0]
            model.accept_lookup(model.next_seq, 10, answer)
            misses += answer.route is None
        assert hits > 0.9 * 300
        assert misses > 0.4 * 300
