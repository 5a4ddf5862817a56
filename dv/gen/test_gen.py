import random

from solgen import RawTables, prefix_mask, prefix_value, standard_profiles, standard_ranges
from solmodel import RELEASE, Status, Table, TcamModel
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
