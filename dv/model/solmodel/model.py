from dataclasses import dataclass, field as dc_field
from itertools import combinations, permutations, product

from .banks import Splice, pool_after_leave, splice
from .counters import CounterResult, CounterStore
from .commands import Command, Completion, data_beats
from .routes import ADDRESS_BITS, ChainForest, make_key, route_mask, route_value
from .keys import PROFILE_WORD_MASKS, PortRange, Profile, acl_key, route_key, table_key
from .scrub import (
    BANK_SWEEP,
    PARITY,
    REPAIR_MARGIN,
    SHADOW_BAD,
    SHADOW_FIXED,
    SHADOW_SWEEP,
    ScrubEvent,
    ScrubRegisters,
    SweepClock,
)
from .spec import (
    ACL_DELETE_MOVES,
    ACL_INSERT_MOVES,
    ACL_TABLES,
    COUNTER_ID_BITS,
    ID_VALUE,
    LEGACY_IRQ_CAUSES,
    LEGACY_VERSION_VALUE,
    MAX_CMD_BEATS,
    NUM_CLASSES,
    NUM_IRQ_CAUSES,
    NUM_PROFILES,
    NUM_RANGES,
    PROFILE_WORDS,
    RELEASE,
    ROUTE_TABLES,
    ROWS_PER_ENTRY,
    ROW_BITS,
    SEQ_MODULUS,
    PACKET_LENGTH_BITS,
    PACKET_LENGTH_SHIFT,
    VERSION_VALUE,
    seq_add,
    seq_before,
    seq_diff,
    DEST_NONE,
    Cause,
    CounterAction,
    CounterKind,
    Opcode,
    Reason,
    Reg,
    Status,
    Table,
    ones,
)

OKAY = 0
SLVERR = 2

# A HIT clear removes the sets of lookups accepted this many cycles or more
# before its W transfer.
HIT_CLEAR_LEAD = 8

# Without the writer's takes, lookups accepted this many cycles after the
# detecting one must see a faulty associated-data word repaired.
REFRESH_BOUND = 1024

# Lookups accepted this many cycles after a refresh is taken see its word
REFRESH_SEEN = 32

PROFILE_DATA_WORDS = 14
READ_ONLY = {
    Reg.ID,
    Reg.CONFIG,
    Reg.VERSION,
    Reg.STATUS,
    Reg.SEQ,
    Reg.TABLE_MODES,
    Reg.BANK_MAP,
    Reg.VALID_COUNT,
    Reg.AD_ERR_SLOT,
    Reg.SHADOW_ERR_SLOT,
    Reg.PARITY_ERR_SLOT,
    Reg.CNT_STATUS,
    Reg.CNT_BOUNDARY,
    Reg.CNT_PKT_LO,
    Reg.CNT_PKT_HI,
    Reg.CNT_BYTE_LO,
    Reg.CNT_BYTE_HI,
    Reg.CNT_ERR_SLOT,
}
COUNTER_REGISTERS = {
    Reg.CNT_SEL,
    Reg.CNT_CMD,
    Reg.CNT_STATUS,
    Reg.CNT_BOUNDARY,
    Reg.CNT_PKT_LO,
    Reg.CNT_PKT_HI,
    Reg.CNT_BYTE_LO,
    Reg.CNT_BYTE_HI,
    Reg.CNT_ERR_CNT,
    Reg.CNT_ERR_SLOT,
}
ERR_INJECT_MASK = 0x1F
COUNTER_INJECT_MASK = 0x1E0  # ERR_INJECT[8:5], kept apart from the slot-operation fields
COUNTER_INJECT_FLIPS = 0x60
CNT_SEL_MASK = 0x10FFF
CNT_STATUS_BUSY = 0x1
CNT_STATUS_DONE = 0x2
CNT_STATUS_ERROR = 0x4
SCRUB_CTRL_MASK = 0x3
ALL_BITS = ones(32)
INJECT_AD = 0x3
INJECT_SHADOW_SHIFT = 2
INJECT_PARITY = 0x10
MAX_OPEN_EVENTS = 4
FROZEN_FAILED = 1 << 16  # detail of the command that froze its table
FROZEN_REFUSED = 1 << 17  # detail of a later command of a frozen table


class ModelError(Exception):
    """The model was driven out of sequence order."""


@dataclass
class Entry:
    value: int
    mask: int
    data: int
    rows: int
    fault: int = 0
    detected_cycle: int = None
    shadow_bad: bool = False
    refresh_edge: int = None  # first take of a refresh that writes the entry
    poisoned: bool = False  # poison bit of the stored associated-data word
    lost: bool = False  # the rows of its uncorrectable shadow word are marked
    older: list = dc_field(default_factory=list)  # (take, fault, poisoned) of words a refresh replaced
    counter_id: int = 0

    def matches(self, key):
        return ((key ^ self.value) & self.mask) == 0


@dataclass
class Rule(Entry):
    """A rule of a managed ACL table. Its hit bit is None while a tie leaves it open."""

    rule_id: int = 0
    rule_class: int = 0
    table: int = 0
    hit: object = 0
    slot: object = None  # (bank, row) of a planted fault


@dataclass
class Route(Entry):
    """A route of a managed route table. Its hit bit is None after a HIT register clear of a managed row."""

    key: object = None
    table: int = 0
    hit: object = 0
    shadow_bad: bool = False
    slot: object = None  # (bank, row) of a planted fault
    fault_window: object = None  # (first, last) accept cycles in which a move may retire the faulty copy


@dataclass
class BankMoveCase:
    """The tables a BANK_MOVE left and joined, for coverage."""

    source: object
    destination: object
    source_held: bool
    destination_held: bool
    managed: tuple
    splice: object = None


@dataclass
class BankState:
    assigned: bool = False
    table: int = 0
    rank: int = 0


@dataclass
class Winner:
    table: int
    bank: int
    row: int
    rank: int
    entry: Entry
    repaired: bool = False
    fresh_fault: bool = False
    maybe_corrected: bool = False
    ties: int = 0
    word: tuple = None  # (code faults, poisoned) of the word read, for a followed entry
    alt_words: tuple = ()  # other words that give the same result

    @property
    def words(self):
        return (self.word,) + tuple(self.alt_words)

    @property
    def managed(self):
        return isinstance(self.entry, (Rule, Route))

    @property
    def slot(self):
        return (self.bank, self.row)


@dataclass
class Answer:
    result: int
    route_table: int = None
    acl_table: int = None
    route: Winner = None
    acl: Winner = None
    config_version: int = 0
    route_options: list = dc_field(default_factory=list)  # winners that give this result
    acl_options: list = dc_field(default_factory=list)

    @property
    def winners(self):
        return [w for w in (self.route, self.acl) if w is not None]


@dataclass
class ConfigVersion:
    w_cycle: int
    b_cycle: int
    profiles: list
    ranges: list
    parsed: dict = dc_field(default_factory=dict)

    def profile(self, number):
        if number not in self.parsed:
            self.parsed[number] = Profile.from_words(self.profiles[number])
        return self.parsed[number]

    def port_ranges(self):
        if "ranges" not in self.parsed:
            self.parsed["ranges"] = [PortRange.from_word(word) for word in self.ranges]
        return self.parsed["ranges"]


@dataclass
class HitClear:
    word: int
    bits: int
    w_cycle: int
    b_cycle: int

    def covers(self, flat_row):
        return flat_row // 32 == self.word and self.bits >> (flat_row % 32) & 1


@dataclass
class RegExpect:
    """Allowed read values: value to value + slack, any of the alternatives, on the care bits."""

    value: int
    resp: int = OKAY
    slack: int = 0
    alternatives: tuple = ()
    care: int = ALL_BITS

    def accepts(self, value, resp):
        # No response given means OKAY or SLVERR
        if resp != self.resp and not (self.resp is None and resp in (OKAY, SLVERR)):
            return False
        if self.care != ALL_BITS:
            return ((value ^ self.value) & self.care) == 0
        ranges = ((self.value, self.slack),) + tuple(self.alternatives)
        return any(low <= value <= low + slack for low, slack in ranges)

    def describe(self):
        if self.care != ALL_BITS:
            return f"0x{self.value:08x} on bits 0x{self.care:08x}"
        ranges = ((self.value, self.slack),) + tuple(self.alternatives)
        text = [f"0x{low:08x}" + (f" to 0x{low + slack:08x}" if slack else "") for low, slack in ranges]
        return " or ".join(text)


def word_requests(word):
    """A lookup that reads the word asks for a refresh (Lost entries: a poisoned word does not)."""
    fault, poisoned = word
    return fault >= 2 or (fault == 1 and not poisoned)


def word_count(word):
    """The error counter a lookup that reads the word goes up in, or None."""
    fault, poisoned = word
    if fault >= 2:
        return "uncorr"
    if fault == 1 and not poisoned:
        return "corr"
    return None


def word_error(word):
    fault, poisoned = word
    return fault >= 2 or poisoned


def field_of_next_hop(command):
    return (command.head >> 64) & ones(20)


def result_word(tag, next_hop, action, route_hit, acl_hit, route_error, acl_error):
    return (
        (tag & 0xFFFF)
        | (next_hop & ones(20)) << 16
        | (action & ones(24)) << 36
        | int(route_hit) << 60
        | int(acl_hit) << 61
        | int(route_error) << 62
        | int(acl_error) << 63
    )


@dataclass
class Counters:
    lookup: list = dc_field(default_factory=lambda: [0] * 4)
    hit: list = dc_field(default_factory=lambda: [0] * 4)
    update: list = dc_field(default_factory=lambda: [0] * 4)
    ad_corr: int = 0
    ad_corr_maybe: int = 0
    ad_uncorr: int = 0
    ad_uncorr_maybe: int = 0
    cmd_err: int = 0
    shadow_err: int = 0
    refresh_drop: int = 0


class TcamModel:
    """Transaction-level model of the lookup block, driven in sequence order."""

    def __init__(self, config=RELEASE, seq_start=0, counters=True):
        self.config = config
        self.seq_start = seq_start % SEQ_MODULUS  # number of the first lookup after reset
        self.follow_refresh = False  # the writer's refresh takes are reported by refresh_taken
        self.counter_block = counters  # release 1.1 registers; False models release 1.0
        self.reset()

    @property
    def irq_mask(self):
        return ones(NUM_IRQ_CAUSES if self.counter_block else LEGACY_IRQ_CAUSES)

    # RESET

    def reset(self):
        cfg = self.config
        self.banks = [BankState() for _ in range(cfg.num_banks)]
        self.entries = [dict() for _ in range(cfg.num_banks)]
        self.managed = [False] * 4
        self.rules = {}
        self.routes = {table: {} for table in ROUTE_TABLES}
        self.hit_bits = bytearray(cfg.total_rows)
        self.hit_open = set()
        self.hit_clears = []
        self.irq_status = 0
        self.irq_enable = 0
        self.err_inject = 0
        self.counter_inject = 0
        self.counter_inject_open = False
        self.inject_writes = 0
        self.stats = CounterStore(self.config.num_counters)
        self.cnt_sel = 0
        self.cnt_status = 0
        self.cnt_last = CounterResult()
        self.cnt_err_cnt = 0
        self.cnt_err_slot = 0
        self.counter_read_errors = set()
        self.counters = Counters()
        self.ad_err_slot = 0
        self.ad_err_slot_options = ()
        self.irq_maybe = 0
        self.lost_slots = set()  # marked rows the model cannot name an entry for
        self.refresh_drop_extra = (0,)  # drops the refresh queue monitor has not yet told apart
        self.drop_clears = 0
        self.drop_observed = None
        self.shadow_err_slot = 0
        self.shadow_slot_alternatives = ()
        self.parity_err_cnt = 0
        self.parity_err_slot = 0
        self.scrub_ctrl = SCRUB_CTRL_MASK
        self.sweeps = SweepClock()
        self.scrub_events = []
        self.planted_slot = None
        self.passes_seen = (0, 0, 0)
        self.passes_cleared = 0
        self.next_seq = self.seq_start
        self.last_commit = self.seq_start
        self.moves_bound = 0
        self.history = []
        self.config_log = [
            ConfigVersion(
                w_cycle=-(1 << 62),
                b_cycle=-(1 << 62),
                profiles=[[0] * PROFILE_WORDS for _ in range(NUM_PROFILES)],
                ranges=[0] * NUM_RANGES,
            )
        ]
        self._order = {}
        self.frozen = [False] * 4
        self.last_bank_move = None
        self.placement = None
        self.exact_moves = None
        self.moves_choices = ()

    # TABLE STATE

    def table_banks(self, table):
        owned = [b for b, state in enumerate(self.banks) if state.assigned and state.table == table]
        return sorted(owned, key=lambda b: self.banks[b].rank)

    def table_order(self, table):
        """Valid entries of a table in table order."""
        if table not in self._order:
            order = []
            for bank in self.table_banks(table):
                for row in sorted(self.entries[bank]):
                    order.append((bank, row, self.entries[bank][row]))
            self._order[table] = order
        return self._order[table]

    def valid_rows(self, bank):
        """Valid rows of a bank, or None when its managed table leaves the placement open."""
        state = self.banks[bank]
        if state.assigned and self.managed[state.table]:
            placement = self.placement
            if placement is not None and bank in placement.valid:
                return placement.valid[bank]
            # A frozen table can hold one entry twice
            if self.frozen[state.table]:
                return None
            rules = self.held(state.table)
            if not rules:
                return 0
            if len(self.table_banks(state.table)) == 1:
                return sum(rule.rows for rule in rules)
            return None
        return sum(entry.rows for entry in self.entries[bank].values())

    def rules_of(self, table):
        return [rule for rule in self.rules.values() if rule.table == table]

    def routes_of(self, table):
        return list(self.routes[table].values()) if table in self.routes else []

    def held(self, table):
        """Entries of a managed table: its rules or its routes."""
        return self.routes_of(table) if table in ROUTE_TABLES else self.rules_of(table)

    def longest_chain(self, table):
        return ChainForest(table, self.routes[table]).longest_chain()

    def capacity(self, table):
        return len(self.table_banks(table)) * self.config.entries_per_bank(table)

    def is_managed_bank(self, bank):
        state = self.banks[bank]
        return state.assigned and self.managed[state.table]

    def flat_row(self, bank, row):
        return bank * self.config.bank_rows + row

    def entry_at(self, bank, row):
        return self.entries[bank].get(row)

    def _touch(self):
        self._order = {}

    # LOOKUPS

    def config_candidates(self, cycle):
        """Profile and range versions a lookup accepted in this cycle may use."""
        # Writes are served one at a time, so both cycles grow with the index
        low = high = None
        for index in range(len(self.config_log) - 1, -1, -1):
            version = self.config_log[index]
            if high is None and version.w_cycle <= cycle:
                high = index
            if version.b_cycle < cycle:
                low = index
                break
        low = low or 0
        return list(range(low, max(low, high or 0) + 1))

    def _search(self, table, key):
        for bank, row, entry in self.table_order(table):
            if entry.matches(key):
                return Winner(table=table, bank=bank, row=row, rank=self.banks[bank].rank, entry=entry)
        return None

    def _candidates(self, table, route_value, acl_value):
        """Every correct winner: the first match of a raw table, any best-class rule of a managed one."""
        if table is None:
            return [None]
        key = table_key(table, route_value, acl_value)
        if not self.managed[table]:
            return [self._search(table, key)]
        if table in ROUTE_TABLES:
            matching = [route for route in self.routes[table].values() if route.matches(key)]
            if not matching:
                return [None]
            best = max(matching, key=lambda route: route.key.length)
            return [Winner(table=table, bank=None, row=None, rank=0, entry=best)]
        matching = [rule for rule in self.rules_of(table) if rule.matches(key)]
        if not matching:
            return [None]
        best = min(rule.rule_class for rule in matching)
        return [
            Winner(table=table, bank=None, row=None, rank=0, entry=rule)
            for rule in sorted(matching, key=lambda r: r.rule_id)
            if rule.rule_class == best
        ]

    def _followed(self, entry):
        """The refresh queue monitor follows the entry: a raw one, or a managed one whose slot is known."""
        return self.follow_refresh and (type(entry) is Entry or getattr(entry, "slot", None) is not None)

    def _winner_variants(self, winner, cycle):
        if winner is None:
            return [winner]
        entry = winner.entry
        if self._followed(entry):
            return self._followed_variants(winner, cycle)
        if entry.fault == 0 and not entry.poisoned:
            return [winner]
        if type(entry) is Entry and entry.shadow_bad:
            # Without the takes the poisoning refresh may have run or not
            words = [(entry.fault, entry.poisoned), (0, True)]
            return [Winner(**{**winner.__dict__, "word": word}) for word in dict.fromkeys(words)]
        window = getattr(entry, "fault_window", None)
        if window is not None and window[1] is not None and cycle > window[1]:
            return [Winner(**{**winner.__dict__, "repaired": True})]
        moving = window is not None and window[0] <= cycle
        if entry.detected_cycle is None:
            fresh = [Winner(**{**winner.__dict__, "fresh_fault": True})]
            return fresh + ([Winner(**{**winner.__dict__, "repaired": True})] if moving else [])
        if cycle >= entry.detected_cycle + REFRESH_BOUND:
            return [Winner(**{**winner.__dict__, "repaired": True})]
        if entry.fault == 1:
            # A corrected word gives the same result before and after its refresh.
            return [Winner(**{**winner.__dict__, "maybe_corrected": True})]
        return [
            Winner(**{**winner.__dict__}),
            Winner(**{**winner.__dict__, "repaired": True}),
        ]

    @staticmethod
    def _followed_variants(winner, cycle):
        """The stored word, and every word a refresh taken less than REFRESH_SEEN cycles ago replaced."""
        entry = winner.entry
        words = [(entry.fault, entry.poisoned)]
        words += [(fault, poisoned) for take, fault, poisoned in entry.older if cycle < take + REFRESH_SEEN]
        return [Winner(**{**winner.__dict__, "word": word}) for word in dict.fromkeys(words)]

    def entry_for_slot(self, bank, row):
        """The entry whose first row is the slot: a raw one, or a managed one whose slot the testbench placed."""
        if bank < len(self.entries) and row in self.entries[bank]:
            return self.entries[bank][row]
        for entry in self.managed_entries():
            if entry.slot == (bank, row):
                return entry
        return None

    def managed_entries(self):
        return list(self.rules.values()) + [route for table in ROUTE_TABLES for route in self.routes[table].values()]

    def refresh_taken(self, bank, row, cycle, poison=True, armed=None, inject_writes=None):
        """The writer took a refresh of a slot, which repairs the entry or finds it lost.

        A lost entry's word is poisoned only when the request came from a
        lookup that saw it uncorrectable (poison), and otherwise nothing is
        written. armed and inject_writes are ERR_INJECT and its write count
        when the take was seen, since the testbench applies the take later.
        Returns what the refresh did, "repaired", "poisoned", "kept" or None
        when the slot holds no entry, and whether its find counted.
        """
        entry = self.entry_for_slot(bank, row)
        if entry is None:
            return None, False
        if armed is None:
            armed, inject_writes = self.err_inject, self.inject_writes
        if entry.shadow_bad:
            counted = self._shadow_find(entry, (bank, row))
            if not poison:
                return "kept", counted
            entry.older.append((cycle, entry.fault, entry.poisoned))
            entry.fault = min(armed & INJECT_AD, 2)
            entry.poisoned = True
            self._use_inject(armed & INJECT_AD, inject_writes)
            return "poisoned", counted
        entry.older.append((cycle, entry.fault, entry.poisoned))
        entry.fault = min(armed & INJECT_AD, 2)
        entry.poisoned = False
        if entry.refresh_edge is None:
            entry.refresh_edge = cycle
        if armed & ~INJECT_AD:
            entry.shadow_bad = (armed >> INJECT_SHADOW_SHIFT) & 0x3 >= 2
            saved, self.err_inject = self.err_inject, armed
            self._plant_at(bank, row, entry.rows, (cycle, cycle))
            self.err_inject = saved
        self._use_inject(armed, inject_writes)
        return "repaired", False

    def _use_inject(self, fields, inject_writes):
        """A refresh used armed fields; a write of ERR_INJECT after its take keeps what it armed."""
        if inject_writes == self.inject_writes:
            self.err_inject &= ~fields

    @staticmethod
    def _winner_output(winner, bits):
        """Data, hit and error flag that one winner gives the result."""
        if winner is None:
            return None, False, False
        entry = winner.entry
        if winner.word is not None:
            if word_error(winner.word):
                return 0, True, True
            return entry.data & ones(bits), True, False
        faulty = entry.fault != 0 and not winner.repaired
        if faulty and entry.fault >= 2:
            return 0, True, True
        return entry.data & ones(bits), True, False

    def answers(self, cycle, header, tuser):
        """Every answer the specification allows for a lookup accepted in this cycle."""
        profile_number = tuser & 0xF
        tag = (tuser >> 4) & 0xFFFF
        found = []
        seen = set()
        for version_index in self.config_candidates(cycle):
            version = self.config_log[version_index]
            profile = version.profile(profile_number)
            ranges = version.port_ranges()
            route_value = route_key(header, profile)
            acl_value = acl_key(header, profile_number, profile, ranges)
            route_table = profile.route_table
            acl_table = profile.acl_table
            routes = self._candidates(route_table, route_value, acl_value)
            acls = self._candidates(acl_table, route_value, acl_value)
            variants = product(
                [v for w in routes for v in self._winner_variants(w, cycle)],
                [v for w in acls for v in self._winner_variants(w, cycle)],
            )
            for route_variant, acl_variant in variants:
                next_hop, route_hit, route_error = self._winner_output(route_variant, 20)
                action, acl_hit, acl_error = self._winner_output(acl_variant, 24)
                if next_hop is None:
                    next_hop = profile.default_next_hop
                if action is None:
                    action = profile.default_action
                result = result_word(tag, next_hop, action, route_hit, acl_hit, route_error, acl_error)
                if result in seen:
                    # Two rules with one action: the hit bit of either may be set
                    for other in found:
                        if other.result == result and other.acl is not None:
                            other.acl.ties += 1
                        if other.result == result:
                            self._same_result(other, route_variant, acl_variant)
                            other.route_options.append(route_variant)
                            other.acl_options.append(acl_variant)
                    continue
                seen.add(result)
                found.append(
                    Answer(
                        result=result,
                        route_table=route_table,
                        acl_table=acl_table,
                        route=route_variant,
                        acl=acl_variant,
                        config_version=version_index,
                        route_options=[route_variant],
                        acl_options=[acl_variant],
                    )
                )
        return found

    # PER-ENTRY COUNTERS

    @staticmethod
    def counted_ids(answer):
        """Counter ids the result may name on each side, an empty set for a side that counts nothing."""
        route_counts = answer.result >> 60 & 1 and not answer.result >> 62 & 1
        acl_counts = answer.result >> 61 & 1 and not answer.result >> 63 & 1
        route_ids = {w.entry.counter_id for w in answer.route_options if w is not None} if route_counts else set()
        acl_ids = {w.entry.counter_id for w in answer.acl_options if w is not None} if acl_counts else set()
        return route_ids, acl_ids

    @staticmethod
    def expected_tuser(answer):
        """The result TUSER of the first allowed winner on each side."""
        route_ids, acl_ids = TcamModel.counted_ids(answer)
        route_id = min(route_ids) if route_ids else 0
        acl_id = min(acl_ids) if acl_ids else 0
        return route_id | acl_id << COUNTER_ID_BITS

    def tuser_allowed(self, answer, tuser):
        route_ids, acl_ids = self.counted_ids(answer)
        route_id = tuser & ones(COUNTER_ID_BITS)
        acl_id = tuser >> COUNTER_ID_BITS & ones(COUNTER_ID_BITS)
        route_good = route_id in route_ids if route_ids else route_id == 0
        acl_good = acl_id in acl_ids if acl_ids else acl_id == 0
        return route_good and acl_good

    def lookup_index(self, seq):
        return seq_diff(seq, self.seq_start)

    def _count_lookup(self, seq, answer, request_tuser, tuser):
        """Add the lookup to the counters of the ids the result names, or of the first allowed ones."""
        route_ids, acl_ids = self.counted_ids(answer)
        if tuser is None or not self.tuser_allowed(answer, tuser):
            tuser = self.expected_tuser(answer)
        length = request_tuser >> PACKET_LENGTH_SHIFT & ones(PACKET_LENGTH_BITS)
        index = self.lookup_index(seq)
        if route_ids:
            self.stats.add(CounterKind.ROUTE, tuser & ones(COUNTER_ID_BITS), index, length)
        if acl_ids:
            self.stats.add(CounterKind.ACL, tuser >> COUNTER_ID_BITS & ones(COUNTER_ID_BITS), index, length)

    def counter_command(self, kind, counter_id, action, boundary, error=False):
        """Expected response of a counter command taken at this boundary; applies its clear.

        error is what the block reported. An error response is allowed only
        while a planted counter fault may have made the read copy
        uncorrectable, and it zeroes nothing.
        """
        index = self.lookup_index(boundary)
        if not self.stats.covers(index):
            raise ModelError(f"counter boundary {boundary} falls below the lookups the model keeps apart")
        if error and action != CounterAction.CLEAR_KIND and self.counter_fault_possible(kind, counter_id):
            expected = CounterResult(error=True, boundary=boundary)
        else:
            packets, total = self.stats.apply(kind, counter_id, action, index)
            expected = CounterResult(boundary=boundary, packets=packets, bytes=total)
        self.cnt_last = expected
        self.cnt_status = CNT_STATUS_DONE | (CNT_STATUS_ERROR if expected.error else 0)
        return expected

    def counter_fault_possible(self, kind, counter_id):
        """An error response is allowed: the test said so, or a double flip was armed for the second copy
        of this counter, whose use the model does not time."""
        index = self.config.counter_index(counter_id)
        if (kind, index) in self.counter_read_errors:
            return True
        sel_kind = self.cnt_sel >> 16 & 1
        sel_index = self.config.counter_index(self.cnt_sel & ones(COUNTER_ID_BITS))
        armed = self.counter_inject_open and self.counter_inject >> 8 & 1
        return bool(armed) and sel_kind == kind and sel_index == index

    def expect_counter_read_error(self, kind, counter_id, allowed=True):
        """Allow (or stop allowing) an error response of host reads of this counter."""
        key = (CounterKind(kind), self.config.counter_index(counter_id))
        if allowed:
            self.counter_read_errors.add(key)
        else:
            self.counter_read_errors.discard(key)

    def counter_error(self, kind, counter_id, boundary):
        """An update or the walk found the counter uncorrectable in every copy it read.

        The counter restarts at the boundary: it holds the lookups numbered
        from there on (the finding update's own increment included), as if
        cleared there. CNT_ERR_CNT, CNT_ERR_SLOT and cause 6 follow.
        """
        index = self.lookup_index(boundary)
        if not self.stats.covers(index):
            raise ModelError(f"counter restart at {boundary} falls below the lookups the model keeps apart")
        self.stats.apply(kind, counter_id, CounterAction.READ_CLEAR, index)
        self.cnt_err_cnt = (self.cnt_err_cnt + 1) & ones(32)
        self.cnt_err_slot = 1 << 31 | int(kind) << 16 | self.config.counter_index(counter_id)
        self.irq_status |= 1 << Cause.COUNTER_UNCORRECTABLE

    @staticmethod
    def _same_result(kept, route_variant, acl_variant):
        """Two words of one entry that give one result: the lookup may have read either."""
        for mine, theirs in ((route_variant, kept.route), (acl_variant, kept.acl)):
            if mine is None or theirs is None or mine.entry is not theirs.entry or mine.word is None:
                continue
            if mine.word not in theirs.words:
                theirs.alt_words = theirs.alt_words + (mine.word,)

    def accept_lookup(self, seq, cycle, answer, request_tuser=0, tuser=None):
        """Apply the side effects of the answer the block gave for lookup seq.

        request_tuser carries the packet length and tuser is the result TUSER
        seen, which picks the counted ACL rule of a tie.
        """
        if seq != self.next_seq:
            raise ModelError(f"lookup {seq} evaluated out of order (expected {self.next_seq})")
        self.next_seq = seq_add(self.next_seq, 1)
        self._count_lookup(seq, answer, request_tuser, tuser)
        for table in (answer.route_table, answer.acl_table):
            if table is not None:
                self.counters.lookup[table] = (self.counters.lookup[table] + 1) & ones(32)
        for winner in answer.winners:
            table = winner.table
            self.counters.hit[table] = (self.counters.hit[table] + 1) & ones(32)
            if winner.managed:
                self._set_rule_hit(winner)
                # A planted fault is reported at the slot the testbench placed it in
                if winner.entry.slot is not None:
                    self._ad_fault(winner, cycle, winner.entry.slot)
                continue
            self._set_hit(self.flat_row(winner.bank, winner.row), cycle)
            self._ad_fault(winner, cycle, winner.slot)
        raw_faults = [w for w in answer.winners if not w.managed and w.entry.fault and not w.repaired
                      and w.word is None]
        counted = [w for w in answer.winners if w.word is not None and self._certain_count(w)]
        if len(raw_faults) == 2 or len(counted) == 2:
            self.ad_err_slot = (1 << 31) | self.config.slot_id(*self._fault_slot(answer.route))
            self.ad_err_slot_options = ()
        for winner in answer.winners:
            if winner.word is not None:
                winner.entry.older = [old for old in winner.entry.older if cycle < old[0] + REFRESH_SEEN]

    def _set_hit(self, flat_row, cycle):
        """Set a hit bit, or leave it open or cleared by a HIT clear near the lookup."""
        self.hit_clears = [clear for clear in self.hit_clears if clear.b_cycle >= cycle]
        covering = [clear for clear in self.hit_clears if clear.covers(flat_row)]
        if any(cycle <= clear.w_cycle - HIT_CLEAR_LEAD for clear in covering):
            return
        self.hit_bits[flat_row] = 1
        if covering:
            self.hit_open.add(flat_row)
        else:
            self.hit_open.discard(flat_row)

    @staticmethod
    def _fault_slot(winner):
        return winner.slot if not winner.managed else winner.entry.slot

    @staticmethod
    def _certain_count(winner):
        kinds = {word_count(word) for word in winner.words}
        return len(kinds) == 1 and None not in kinds

    def _word_fault(self, winner, slot):
        """Counts of a followed word; when the lookup may have read a word that counts or one that does not,
        the counter, the slot and the cause are left open."""
        kinds = {word_count(word) for word in winner.words}
        captured = (1 << 31) | self.config.slot_id(*slot)
        causes = {"corr": Cause.AD_CORRECTED, "uncorr": Cause.AD_UNCORRECTABLE}
        if len(kinds) == 1:
            kind = kinds.pop()
            if kind is None:
                return
            self.ad_err_slot = captured
            self.ad_err_slot_options = ()
            if kind == "corr":
                self.counters.ad_corr += 1
            else:
                self.counters.ad_uncorr += 1
            self.irq_status |= 1 << causes[kind]
            return
        options = (self.ad_err_slot,) + self.ad_err_slot_options + (captured,)
        self.ad_err_slot_options = tuple(option for option in dict.fromkeys(options) if option != self.ad_err_slot)
        for kind in kinds - {None}:
            if kind == "corr":
                self.counters.ad_corr_maybe += 1
            else:
                self.counters.ad_uncorr_maybe += 1
            if not self.irq_status >> causes[kind] & 1:
                self.irq_maybe |= 1 << causes[kind]

    def _ad_fault(self, winner, cycle, slot):
        entry = winner.entry
        if winner.word is not None:
            self._word_fault(winner, slot)
            return
        if winner.repaired:
            # A followed word stays open for lookups accepted before the take plus REFRESH_SEEN
            edge = entry.refresh_edge
            if edge is None or cycle >= edge + REFRESH_SEEN:
                entry.fault = 0
                entry.detected_cycle = None
        elif winner.fresh_fault:
            entry.detected_cycle = cycle
            self.ad_err_slot = (1 << 31) | self.config.slot_id(*slot)
            if entry.fault == 1:
                self.counters.ad_corr += 1
                self.irq_status |= 1 << Cause.AD_CORRECTED
            else:
                self.counters.ad_uncorr += 1
                self.irq_status |= 1 << Cause.AD_UNCORRECTABLE
        elif winner.maybe_corrected:
            self.counters.ad_corr_maybe += 1
        elif entry.fault >= 2:
            self.counters.ad_uncorr += 1
            self.ad_err_slot = (1 << 31) | self.config.slot_id(*slot)

    def _set_rule_hit(self, winner):
        if not winner.ties:
            winner.entry.hit = 1
            return
        action = winner.entry.data
        for rule in self.rules_of(winner.table):
            if rule.data == action and rule.hit != 1:
                rule.hit = None

    # COMMANDS

    def expected_beats(self, command):
        opcode = command.opcode
        if opcode in (Opcode.ROUTE_INSERT, Opcode.ROUTE_DELETE, Opcode.HIT_QUERY):
            return 2
        if opcode in (Opcode.ACL_DELETE, Opcode.BANK_MOVE, Opcode.TABLE_MODE):
            return 1
        if opcode in (Opcode.SLOT_WRITE, Opcode.ACL_INSERT):
            return 1 + 2 * data_beats(command.table)
        return None

    def _slot_reasons(self, command):
        cfg = self.config
        rows = ROWS_PER_ENTRY[command.table]
        if command.bank >= cfg.num_banks or command.row >= cfg.bank_rows or command.row % rows:
            return [Reason.SLOT_RANGE]
        return []

    def format_reasons(self, command):
        """Checks on the command alone."""
        opcode = command.opcode
        if opcode not in set(Opcode):
            return [Reason.UNKNOWN_OPCODE]
        reasons = []
        expected = self.expected_beats(command)
        if len(command.beats) > MAX_CMD_BEATS or (
            expected is not None and len(command.beats) != expected
        ):
            reasons.append(Reason.BEAT_COUNT)
        table = command.table
        if opcode in (Opcode.ROUTE_INSERT, Opcode.ROUTE_DELETE):
            if table not in ROUTE_TABLES:
                reasons.append(Reason.TABLE_KIND)
            else:
                reasons += self._prefix_reasons(command)
        if opcode in (Opcode.ACL_INSERT, Opcode.ACL_DELETE) and table not in ACL_TABLES:
            reasons.append(Reason.TABLE_KIND)
        if opcode == Opcode.ACL_INSERT and table in ACL_TABLES:
            value, mask = command.ternary()
            if value & ~mask:
                reasons.append(Reason.VALUE_UNDER_DONT_CARE)
            if command.rule_class > 63:
                reasons.append(Reason.CLASS_RANGE)
        if opcode == Opcode.SLOT_WRITE:
            value, mask = command.ternary()
            if command.valid and value & ~mask:
                reasons.append(Reason.VALUE_UNDER_DONT_CARE)
            reasons += self._slot_reasons(command)
        if opcode == Opcode.HIT_QUERY and not self.managed[table]:
            reasons += self._slot_reasons(command)
        if opcode == Opcode.BANK_MOVE:
            if command.bank >= self.config.num_banks:
                reasons.append(Reason.SLOT_RANGE)
            if command.destination > DEST_NONE:
                reasons.append(Reason.DESTINATION_RANGE)
        return reasons

    @staticmethod
    def _prefix_reasons(command):
        address_bits = ADDRESS_BITS[command.table]
        length = command.prefix_length
        address = (command.beats[1] if len(command.beats) > 1 else 0) & ones(address_bits)
        if length > address_bits:
            return [Reason.PREFIX_LENGTH]
        if address & ones(address_bits - length):
            return [Reason.ADDRESS_PAST_PREFIX]
        return []

    @staticmethod
    def route_key_of(command):
        table = command.table
        address = (command.beats[1] if len(command.beats) > 1 else 0) & ones(ADDRESS_BITS[table])
        return make_key(table, command.vrf, address, command.prefix_length)

    def state_reasons(self, command):
        """Checks against the state left by every earlier command."""
        opcode = command.opcode
        table = command.table
        reasons = []
        raw_form = opcode == Opcode.SLOT_WRITE or (opcode == Opcode.HIT_QUERY and not self.managed[table])
        if opcode == Opcode.SLOT_WRITE and self.managed[table]:
            reasons.append(Reason.TABLE_MODE)
        if raw_form and command.bank < self.config.num_banks:
            state = self.banks[command.bank]
            if not state.assigned or state.table != table:
                reasons.append(Reason.BANK_OWNER)
        if opcode in (
            Opcode.ROUTE_INSERT,
            Opcode.ROUTE_DELETE,
            Opcode.ACL_INSERT,
            Opcode.ACL_DELETE,
        ) and not self.managed[table]:
            reasons.append(Reason.TABLE_MODE)
        if opcode == Opcode.HIT_QUERY and self.managed[table] and table in ROUTE_TABLES:
            reasons += self._prefix_reasons(command)
        if opcode == Opcode.ACL_INSERT and table in ACL_TABLES:
            rule = self.rules.get(command.rule_id)
            if rule is not None and (rule.table != table or rule.rule_class != command.rule_class):
                reasons.append(Reason.RULE_CLASS)
        if opcode == Opcode.TABLE_MODE and self.table_banks(table):
            reasons.append(Reason.TABLE_OWNS_BANKS)
        return reasons

    def _bank_move_variants(self, command):
        """State reasons of a BANK_MOVE, one list per placement the model cannot tell apart."""
        bank = command.bank
        if bank >= self.config.num_banks or command.destination > DEST_NONE:
            return [[]]
        rows = self.valid_rows(bank)
        if rows is None:
            return [[Reason.BANK_NOT_EMPTY], []]
        return [[Reason.BANK_NOT_EMPTY]] if rows else [[]]

    def check_options(self, beats):
        """Every lowest failing reason (0 when none) that some placement allows."""
        command = Command(list(beats))
        reasons = self.format_reasons(command) + self.state_reasons(command)
        variants = [[]]
        if command.opcode == Opcode.BANK_MOVE:
            variants = self._bank_move_variants(command)
        return sorted({min(reasons + extra, default=0) for extra in variants})

    def check_command(self, beats):
        """Lowest failing reason of a command, or 0, against the present state."""
        return self.check_options(beats)[0]

    def command(self, beats, commit_seq, seen=None, cycles=(0, 0), placement=None):
        """Execute one command at its commit number and predict its completion.

        Where the specification leaves a field open (a hit bit after a tie,
        reason 12 in a managed table, a second shadow upset, whether an ACL
        delete closes its own class's hole with a move), the completion seen,
        when given, picks among the allowed values. The moves of a route
        update and of a command that froze its table depend on the
        placement, so the completion gives None for them and the bank-write
        monitor counts them. placement is what the bank-write monitor knows of the
        managed tables, which fixes where a bank joins one that holds entries.
        """
        if seq_before(commit_seq, self.last_commit):
            raise ModelError(f"commit {commit_seq} below the previous {self.last_commit}")
        if self.next_seq != commit_seq:
            raise ModelError(
                f"command committed at {commit_seq} but lookups are evaluated up to {self.next_seq}"
            )
        self.last_commit = commit_seq
        self.moves_bound = 0
        self.exact_moves = None
        self.moves_choices = ()
        self._acl_failure = 0
        self.placement = placement
        command = Command(list(beats))
        opcode = command.opcode if command.beats else 0
        options = self.check_options(beats)
        reason = options[0]
        if seen is not None and seen.status == Status.MALFORMED and seen.detail in options:
            reason = seen.detail
        hit = 0
        status = Status.MALFORMED if reason else Status.OK
        detail = reason
        # Format checks come before the freeze, and the freeze before every state check
        refused = self._touches_frozen(command) and not self.format_reasons(command)
        if refused:
            reason = -1
            status = Status.SHADOW_ERROR
            detail = FROZEN_REFUSED
        snapshot = self._route_snapshot(command) if not reason else None
        frozen_outcome = None if reason else self._freeze(command, seen)
        if frozen_outcome is not None:
            status, detail = frozen_outcome
        elif not reason:
            if opcode == Opcode.SLOT_WRITE:
                self._slot_write(command, cycles)
            elif opcode == Opcode.BANK_MOVE:
                status, detail = self._bank_move_command(command, seen)
            elif opcode == Opcode.TABLE_MODE:
                self.managed[command.table] = command.managed
            elif opcode == Opcode.HIT_QUERY and self.managed[command.table] and command.table in ROUTE_TABLES:
                status, hit = self._route_query(command, seen)
            elif opcode == Opcode.HIT_QUERY and self.managed[command.table]:
                status, hit = self._rule_query(command, seen)
            elif opcode == Opcode.HIT_QUERY:
                hit = self._hit_query(command, seen)
            elif opcode == Opcode.ACL_INSERT:
                status = self._acl_insert(command, seen, cycles)
            elif opcode == Opcode.ACL_DELETE:
                status = self._acl_delete(command, seen)
            elif opcode == Opcode.ROUTE_INSERT:
                status = self._route_insert(command, seen, cycles)
            elif opcode == Opcode.ROUTE_DELETE:
                status = self._route_delete(command)
            status, detail = self._shadow_outcome(command, status, detail, seen, snapshot)
        if status != Status.OK:
            self.counters.cmd_err = (self.counters.cmd_err + 1) & ones(32)
            self.irq_status |= 1 << Cause.COMMAND_ERROR
        elif opcode in (Opcode.SLOT_WRITE, Opcode.ACL_INSERT, Opcode.ACL_DELETE, Opcode.ROUTE_INSERT,
                        Opcode.ROUTE_DELETE):
            table = command.table
            self.counters.update[table] = (self.counters.update[table] + 1) & ones(32)
        moves = 0
        if self.exact_moves is not None:
            moves = self.exact_moves
        elif self.moves_choices:
            picked = seen is not None and status == Status.OK and seen.moves in self.moves_choices
            moves = seen.moves if picked else self.moves_choices[0]
        elif status in (Status.OK, Status.SHADOW_ERROR) and self.moves_bound:
            moves = None
        completion = Completion(
            opcode=opcode,
            status=status,
            tag=command.tag,
            commit_seq=commit_seq,
            moves=moves,
            hit=hit,
            detail=detail,
        )
        self.history.append((commit_seq, list(beats), completion))
        self.placement = None
        return completion

    # BANK MOVES

    def _touches_frozen(self, command):
        opcode = command.opcode
        if opcode in (Opcode.ROUTE_INSERT, Opcode.ROUTE_DELETE, Opcode.ACL_INSERT, Opcode.ACL_DELETE,
                      Opcode.HIT_QUERY):
            return self.frozen[command.table]
        if opcode != Opcode.BANK_MOVE or command.bank >= self.config.num_banks:
            return False
        state = self.banks[command.bank]
        tables = [state.table] if state.assigned else []
        if command.destination < DEST_NONE:
            tables.append(command.destination)
        return any(self.frozen[table] for table in tables)

    def splice_choices(self, command):
        """Every rank and slide a BANK_MOVE may take, one per pool the placement allows."""
        bank = command.bank
        state = self.banks[bank]
        destination = command.destination
        if destination == DEST_NONE:
            return [Splice(rank=0)]
        owned = [other for other in self.table_banks(destination) if other != bank]
        if not self.managed[destination]:
            return [Splice(rank=min(command.rank, len(owned)))]
        per_bank = self.config.entries_per_bank(destination)
        total = len(owned) * per_bank
        held = len(self.held(destination))
        pools = self.placement.pools.get(destination) if self.placement is not None else None
        if not held:
            pools = [(0, total)]
        elif pools:
            if state.assigned and state.table == destination:
                pools = [pool_after_leave(pool, per_bank) for pool in pools]
        else:
            # Without a placement every pool the entry count allows is possible
            pools = [(first, first + total - held) for first in range(held + 1)]
        choices = []
        for first, end in pools:
            choice = splice(per_bank, first, end, command.rank)
            if choice not in choices:
                choices.append(choice)
        return choices

    def _bank_move_command(self, command, seen):
        choices = self.splice_choices(command)
        choice = choices[0]
        state = self.banks[command.bank]
        self.last_bank_move = BankMoveCase(
            source=state.table if state.assigned else None,
            destination=command.destination if command.destination < DEST_NONE else None,
            source_held=state.assigned and self.managed[state.table] and bool(self.held(state.table)),
            destination_held=command.destination < DEST_NONE and self.managed[command.destination]
            and bool(self.held(command.destination)),
            managed=tuple(self.managed),
        )
        if seen is not None:
            # Two pools that the placement cannot tell apart can give one slide count and
            # two ranks; the first is taken and only a BANK_MAP read would tell.
            matching = [other for other in choices if other.count == seen.moves]
            choice = (matching or choices)[0]
            sliding = [other for other in choices if other.count]
            if seen.status == Status.SHADOW_ERROR and sliding and self._upset_possible():
                # A slide source failed its check: no switch and no move
                self._shadow_found(seen.detail & ones(16), command.destination)
                self.exact_moves = 0
                return Status.SHADOW_ERROR, seen.detail & ones(16)
        self._bank_move(command, choice.rank)
        self.exact_moves = choice.count
        self.last_bank_move.splice = choice
        return Status.OK, 0

    def _upset_possible(self):
        """True when a shadow word can turn uncorrectable under a command."""
        if (self.err_inject >> INJECT_SHADOW_SHIFT) & 0x3:
            return True
        if any(event.live and event.kind in (SHADOW_BAD, SHADOW_FIXED) for event in self.scrub_events):
            return True
        return any(entry.shadow_bad for entry in self.managed_entries())

    def _freeze(self, command, seen):
        """A move source that failed after its check: the command's table is frozen.

        An insert never reaches its commit, a delete has committed before its
        moves, and a BANK_MOVE has switched before its slides. The model keeps
        no positions, so it takes the failing slot and the moves made from the
        completion, within the command's move bound.
        """
        if seen is None or seen.status != Status.SHADOW_ERROR or not seen.detail >> 16 & 1:
            return None
        if not self._upset_possible():
            return None
        opcode = command.opcode
        table = command.table
        if opcode == Opcode.ROUTE_INSERT:
            routes = self.routes[table]
            key = self.route_key_of(command)
            if key in routes or len(routes) >= self.capacity(table):
                return None
            chains = ChainForest(table, {**routes, key: None})
            bound = max(self.longest_chain(table), chains.longest_chain())
        elif opcode == Opcode.ACL_INSERT:
            if command.rule_id in self.rules or len(self.rules_of(table)) >= self.capacity(table):
                return None
            bound = ACL_INSERT_MOVES
        elif opcode == Opcode.ROUTE_DELETE:
            key = self.route_key_of(command)
            if key not in self.routes[table]:
                return None
            before = self.longest_chain(table)
            del self.routes[table][key]
            bound = max(before, self.longest_chain(table))
        elif opcode == Opcode.ACL_DELETE:
            rule = self.rules.get(command.rule_id)
            if rule is None or rule.table != table:
                return None
            del self.rules[command.rule_id]
            bound = ACL_DELETE_MOVES
        elif opcode == Opcode.BANK_MOVE:
            sliding = [choice for choice in self.splice_choices(command) if choice.count > seen.moves]
            if not sliding:
                return None
            self._bank_move(command, sliding[0].rank)
            table = command.destination
            bound = sliding[0].count - 1
        else:
            return None
        self.frozen[table] = True
        self._shadow_found(seen.detail & ones(16), table)
        # The check that corrected the source wrote it back and took the armed flip
        self.err_inject = 0
        self.moves_bound = bound
        self._touch()
        return Status.SHADOW_ERROR, FROZEN_FAILED | seen.detail & ones(16)

    # MANAGED ROUTE TABLES

    def _route_insert(self, command, seen, cycles=(0, 0)):
        table = command.table
        routes = self.routes[table]
        key = self.route_key_of(command)
        next_hop = field_of_next_hop(command)
        route = routes.get(key)
        if route is not None:
            # The rewrite writes the whole entry from the command and keeps the hit bit
            self._rewrite_entry(route)
            route.data = next_hop
            route.counter_id = command.counter_id
            if self.err_inject:
                self._take_rewrite_injection(route, cycles)
            return Status.OK
        if len(routes) >= self.capacity(table):
            return Status.TABLE_FULL
        before = self.longest_chain(table)
        route = Route(
            value=route_value(table, key),
            mask=route_mask(table, key.length),
            data=next_hop,
            rows=ROWS_PER_ENTRY[table],
            key=key,
            table=table,
            counter_id=command.counter_id,
        )
        self._take_injection(route, seen, cycles)
        routes[key] = route
        self.moves_bound = max(before, self.longest_chain(table))
        return Status.OK

    def _take_injection(self, route, seen, cycles=(0, 0)):
        """An armed fault goes to the new route's slot when the insert made no move.

        The model does not place routes, so a parity or associated-data fault
        needs the slot that the testbench predicts in planted_slot.
        """
        if not self.err_inject:
            return
        shadow = (self.err_inject >> INJECT_SHADOW_SHIFT) & 0x3
        located = self.err_inject & (INJECT_AD | INJECT_PARITY)
        if shadow and route.rows > 1:
            raise ModelError("which shadow word of a wide route takes the injected error is not stated")
        if located and self.planted_slot is None:
            raise ModelError("a parity or associated-data fault on a route needs its slot")
        if seen is None or seen.moves:
            raise ModelError("an armed fault taken by a route move is not modelled")
        route.shadow_bad = shadow >= 2
        route.fault = min(self.err_inject & INJECT_AD, 2)
        if located:
            route.slot = self.planted_slot
        if self.err_inject & INJECT_PARITY:
            bank, row = self.planted_slot
            early, late = cycles
            self.scrub_events.append(ScrubEvent(kind=PARITY, bank=bank, row=row, early=early, late=late))
        self.planted_slot = None
        self.err_inject = 0

    def _take_rewrite_injection(self, route, cycles):
        """A rewrite writes the bank rows, the shadow word and the associated data where the route sits."""
        shadow = (self.err_inject >> INJECT_SHADOW_SHIFT) & 0x3
        if shadow and route.rows > 1:
            raise ModelError("which shadow word of a wide route takes the injected error is not stated")
        if self.err_inject & (INJECT_AD | INJECT_PARITY):
            if self.planted_slot is None and route.slot is None:
                raise ModelError("a parity or associated-data fault on a route rewrite needs its slot")
            route.slot = self.planted_slot or route.slot
            route.fault = min(self.err_inject & INJECT_AD, 2)
        if self.err_inject & INJECT_PARITY:
            bank, row = route.slot
            self.scrub_events.append(ScrubEvent(kind=PARITY, bank=bank, row=row, early=cycles[0], late=cycles[1]))
        route.shadow_bad = shadow >= 2
        self.planted_slot = None
        self.err_inject = 0

    def retire_slot_faults(self, bank, row, cycle):
        """A managed table rewrote a slot with a planted fault, which the sweeps can no longer find."""
        for event in self.scrub_events:
            if (event.bank, event.row) == (bank, row) and event.live:
                event.live = False
                event.rewritten = cycle

    def _route_delete(self, command):
        table = command.table
        key = self.route_key_of(command)
        if key not in self.routes[table]:
            return Status.KEY_MISSING
        if self.err_inject:
            raise ModelError("error injection into a route delete is not modelled")
        before = self.longest_chain(table)
        # A delete never reads the shadow word of the route it removes, and ends its loss
        self._rewrite_entry(self.routes[table][key])
        del self.routes[table][key]
        self.moves_bound = max(before, self.longest_chain(table))
        return Status.OK

    def _route_query(self, command, seen):
        route = self.routes[command.table].get(self.route_key_of(command))
        if route is None:
            return Status.KEY_MISSING, 0
        bit = route.hit
        if bit is None:
            bit = seen.hit if seen is not None else 0
        route.hit = 0 if command.clear else bit
        return Status.OK, bit

    def _route_snapshot(self, command):
        """Routes before an update of a table that holds an uncorrectable shadow word, for a rollback."""
        if command.opcode not in (Opcode.ROUTE_INSERT, Opcode.ROUTE_DELETE) or command.table not in ROUTE_TABLES:
            return None
        routes = self.routes[command.table]
        if not any(route.shadow_bad for route in routes.values()):
            return None
        rewrite = command.opcode == Opcode.ROUTE_INSERT and self.route_key_of(command) in routes
        return None if rewrite else dict(routes)

    def _shadow_outcome(self, command, status, detail, seen, snapshot):
        """Outcomes a route table with an uncorrectable shadow word allows.

        The model does not place routes, so it cannot tell whether the bad word
        is a move source. A failed CHECK before the commit gives SHADOW_ERROR
        with nothing changed, one in a delete's restore hop gives OK with the
        slot in the detail. The testbench checks the slot against the array.
        """
        if status == Status.SHADOW_ERROR and command.opcode in (Opcode.ACL_INSERT, Opcode.ACL_DELETE):
            return status, self._acl_failure
        if snapshot is None or status != Status.OK or seen is None:
            return status, detail
        if seen.status == Status.SHADOW_ERROR:
            self.routes[command.table] = snapshot
            self.moves_bound = 0
            self._shadow_found(seen.detail, command.table)
            return Status.SHADOW_ERROR, seen.detail
        if command.opcode == Opcode.ROUTE_DELETE and seen.status == Status.OK:
            if seen.detail:
                self._shadow_found(seen.detail, command.table)
            return status, seen.detail
        return status, detail

    def _shadow_find(self, entry=None, slot=None):
        """A slot operation found an uncorrectable shadow word and marks its rows lost.

        Only a find that meets an unmarked row counts, captures and raises
        cause 2. Which shadow word of a wide entry takes an injected error is
        not stated, so the capture of a find at the entry's first row may name
        any of its rows.
        """
        if entry is not None:
            marked = entry.lost
            entry.lost = True
        else:
            marked = slot in self.lost_slots
            self.lost_slots.add(slot)
        if marked:
            return False
        rows = entry.rows if entry is not None and slot == self._slot_of(entry) else 1
        self.counters.shadow_err = (self.counters.shadow_err + 1) & ones(32)
        self.shadow_err_slot = (1 << 31) | self.config.slot_id(*slot)
        self.shadow_slot_alternatives = tuple((1 << 31) | self.config.slot_id(slot[0], slot[1] + k)
                                              for k in range(1, rows))
        self.irq_status |= 1 << Cause.SHADOW_UNCORRECTABLE
        return True

    def _slot_of(self, entry):
        if type(entry) is Entry:
            for bank, rows in enumerate(self.entries):
                for row, other in rows.items():
                    if other is entry:
                        return bank, row
            return None
        return entry.slot

    def _shadow_found(self, slot_id, table=None):
        """A command reported an uncorrectable shadow word at a slot: the find of the entry there."""
        slot = (slot_id >> 8 & 0xFF, slot_id & 0xFF)
        found = [entry for entry in self._shadow_bad_entries(table)
                 if entry.slot is not None and entry.slot[0] == slot[0]
                 and entry.slot[1] <= slot[1] < entry.slot[1] + entry.rows]
        unplaced = [entry for entry in self._shadow_bad_entries(table) if entry.slot is None]
        if not found and len(unplaced) == 1 and table is not None:
            # The only bad word the model cannot place, so it sits where the command found it
            entry = unplaced[0]
            entry.slot = (slot[0], slot[1] - slot[1] % entry.rows)
            found = [entry]
        entry = found[0] if found else None
        counted = self._shadow_find(entry, slot)
        if counted:
            self.shadow_slot_alternatives = ()
        return counted

    def _shadow_bad_entries(self, table):
        if table is None:
            return []
        entries = self.routes_of(table) if table in ROUTE_TABLES else self.rules_of(table)
        return [entry for entry in entries if entry.shadow_bad]

    def _rewrite_entry(self, entry):
        """A write of good data into the entry's rows and its associated data ends its loss and its poison."""
        entry.lost = False
        entry.poisoned = False
        entry.fault = 0
        entry.shadow_bad = False
        entry.older = []
        entry.refresh_edge = None
        entry.detected_cycle = None
        slot = getattr(entry, "slot", None)
        if slot is not None:
            self._unmark(slot[0], slot[1], entry.rows)

    def _unmark(self, bank, row, rows):
        for offset in range(rows):
            self.lost_slots.discard((bank, row + offset))

    # MANAGED ACL TABLES

    def _acl_insert(self, command, seen=None, cycles=(0, 0)):
        table = command.table
        rule = self.rules.get(command.rule_id)
        value, mask = command.ternary()
        if rule is None and len(self.rules_of(table)) >= self.capacity(table):
            return Status.TABLE_FULL
        if rule is not None:
            # A replace writes the whole entry, so it ends a loss as any write of good data
            self._rewrite_entry(rule)
            rule.value, rule.mask, rule.data, rule.hit = value, mask, command.data, 0
            if self.err_inject:
                self._take_rule_injection(rule, seen, cycles)
            return Status.OK
        if self._acl_source_failed(self.acl_movers(table, command.rule_class), seen):
            return Status.SHADOW_ERROR
        self.exact_moves = self.class_moves(table, command.rule_class)
        rule = Rule(
            value=value,
            mask=mask,
            data=command.data,
            rows=ROWS_PER_ENTRY[table],
            rule_id=command.rule_id,
            rule_class=command.rule_class,
            table=table,
            counter_id=command.rule_id,
        )
        if self.err_inject:
            self._take_rule_injection(rule, seen, cycles)
        self.rules[command.rule_id] = rule
        return Status.OK

    def _take_rule_injection(self, rule, seen, cycles):
        """A fault planted by an insert or replace that moves nothing lands on the rule's own slot, in planted_slot."""
        inject = self.err_inject
        shadow = (inject >> INJECT_SHADOW_SHIFT) & 0x3
        if shadow == 1 or self.planted_slot is None:
            raise ModelError("this error injection into a managed ACL table is not modelled")
        if seen is None or seen.moves:
            raise ModelError("an armed fault taken by an ACL move is not modelled")
        rule.slot = self.planted_slot
        rule.fault = min(inject & INJECT_AD, 2)
        rule.shadow_bad = shadow >= 2
        if inject & INJECT_PARITY:
            bank, row = self.planted_slot
            early, late = cycles
            self.scrub_events.append(ScrubEvent(kind=PARITY, bank=bank, row=row, early=early, late=late))
        self.planted_slot = None
        self.err_inject = 0

    def acl_movers(self, table, rule_class, deleted=None):
        """The rules of every class an insert or delete shifts; one rule of each class moves, any of them."""
        half = NUM_CLASSES // 2
        between = range(rule_class + 1, half) if rule_class < half else range(half, rule_class)
        classes = [[rule for rule in self.rules_of(table) if rule.rule_class == other] for other in between]
        if deleted is not None:
            classes.append([rule for rule in self.rules_of(table)
                            if rule.rule_class == rule_class and rule is not deleted])
        return [rules for rules in classes if rules]

    def _acl_source_failed(self, movers, seen):
        """A mover with an uncorrectable shadow word fails the command before any write.

        When every rule of a shifted class is bad the failure is certain, and
        when only some are it depends on the rule the engine picks, which the
        completion tells. The find counts as any other (Lost entries).
        """
        certain = [rules for rules in movers if all(rule.shadow_bad for rule in rules)]
        possible = [rule for rules in movers for rule in rules if rule.shadow_bad]
        if not possible:
            return False
        table = possible[0].table
        if seen is not None and seen.status == Status.SHADOW_ERROR and not seen.detail >> 16:
            self._acl_failure = seen.detail
        elif certain:
            slot = certain[0][0].slot or (0, 0)
            self._acl_failure = self.config.slot_id(*slot)
        else:
            return False
        self._shadow_found(self._acl_failure, table)
        self.exact_moves = 0
        return True

    def _acl_delete(self, command, seen=None):
        rule = self.rules.get(command.rule_id)
        if rule is None or rule.table != command.table:
            return Status.KEY_MISSING
        if self.err_inject:
            raise ModelError("error injection into a managed table is not modelled")
        if self._acl_source_failed(self.acl_movers(command.table, rule.rule_class, rule), seen):
            return Status.SHADOW_ERROR
        # A delete never reads the shadow word of the rule it removes
        self._rewrite_entry(rule)
        del self.rules[command.rule_id]
        between = self.class_moves(command.table, rule.rule_class)
        if any(other.rule_class == rule.rule_class for other in self.rules_of(command.table)):
            # The hole takes a move unless it was the slot of its class next to the pool
            self.moves_choices = (between + 1, between)
        else:
            self.exact_moves = between
        return Status.OK

    def class_moves(self, table, rule_class):
        """Non-empty classes between a class and the pool, one move each."""
        half = NUM_CLASSES // 2
        if rule_class < half:
            between = range(rule_class + 1, half)
        else:
            between = range(half, rule_class)
        held = {rule.rule_class for rule in self.rules_of(table)}
        return sum(1 for other in between if other in held)

    def _rule_query(self, command, seen):
        rule = self.rules.get(command.rule_id)
        if rule is None or rule.table != command.table:
            return Status.KEY_MISSING, 0
        bit = rule.hit
        if bit is None:
            bit = seen.hit if seen is not None else 0
        rule.hit = 0 if command.clear else bit
        return Status.OK, bit

    def _slot_write(self, command, cycles):
        bank = command.bank
        row = command.row
        rows = ROWS_PER_ENTRY[command.table]
        if command.valid:
            value, mask = command.ternary()
            code_errors = min(self.err_inject & INJECT_AD, 2)
            shadow_bad = (self.err_inject >> INJECT_SHADOW_SHIFT) & 0x3 >= 2
            self.entries[bank][row] = Entry(
                value=value, mask=mask, data=command.data, rows=rows, fault=code_errors, shadow_bad=shadow_bad,
                counter_id=command.counter_id,
            )
        else:
            self.entries[bank].pop(row, None)
        self._unmark(bank, row, rows)
        self._plant_scrub_faults(command, cycles)
        # The write uses up every armed injection field.
        self.err_inject = 0
        self.hit_bits[self.flat_row(bank, row)] = 0
        self._touch()

    # SCRUB

    def _plant_scrub_faults(self, command, cycles):
        """Record the faults an armed ERR_INJECT leaves for the sweeps, and retire rewritten ones."""
        bank, row = command.bank, command.row
        for event in self.scrub_events:
            if (event.bank, event.row) == (bank, row) and event.live:
                event.live = False
                event.rewritten = cycles[1]
        self._plant_at(bank, row, ROWS_PER_ENTRY[command.table], cycles)

    def _plant_at(self, bank, row, rows, cycles):
        early, late = cycles
        shadow = (self.err_inject >> INJECT_SHADOW_SHIFT) & 0x3
        if shadow and rows > 1:
            # Only a refresh may meet the word, and it reports a slot of any of the entry's rows
            if shadow < 2 or self.scrub_ctrl & 1 << SHADOW_SWEEP:
                raise ModelError("which shadow word of a wide entry takes the injected error is not stated")
            shadow = 0
        planted = []
        if self.err_inject & INJECT_PARITY:
            planted.append(PARITY)
        if shadow:
            planted.append(SHADOW_FIXED if shadow == 1 else SHADOW_BAD)
        for kind in planted:
            self.scrub_events.append(ScrubEvent(kind=kind, bank=bank, row=row, early=early, late=late))

    def scrub_start(self, cycle):
        """The initialization was seen finished in this cycle, so the sweeps have started."""
        self.sweeps.set_start(cycle)

    def _scrub_registers(self):
        return ScrubRegisters(
            parity_count=self.parity_err_cnt,
            parity_slot=self.parity_err_slot,
            shadow_count=self.counters.shadow_err,
            shadow_slot=self.shadow_err_slot,
            irq_status=self.irq_status,
            marked=self._marked_slots(),
        )

    def _marked_slots(self):
        marked = set(self.lost_slots)
        for bank, rows in enumerate(self.entries):
            marked.update((bank, row) for row, entry in rows.items() if entry.lost)
        marked.update(entry.slot for entry in self.managed_entries() if entry.lost and entry.slot is not None)
        return marked

    def _event_shadow(self, event):
        """The slot of the entry whose uncorrectable shadow word a sweep's find meets, or None."""
        if event.kind == SHADOW_BAD:
            return event.bank, event.row
        entry = self.entry_for_slot(event.bank, event.row)
        if event.kind == PARITY and entry is not None and entry.shadow_bad:
            return event.bank, event.row
        return None

    def _apply_scrub(self, event, cycles=(0, 0)):
        registers = self._scrub_registers()
        registers.apply(event, self.config.slot_id(event.bank, event.row), self._event_shadow(event))
        self.parity_err_cnt = registers.parity_count
        self.parity_err_slot = registers.parity_slot
        self.counters.shadow_err = registers.shadow_count
        self.shadow_err_slot = registers.shadow_slot
        self.irq_status = registers.irq_status
        entry = self.entry_for_slot(event.bank, event.row)
        if event.kind == SHADOW_BAD:
            self.shadow_slot_alternatives = ()
            # The shadow sweep marks the rows and writes nothing
            if entry is not None:
                entry.lost = True
            else:
                self.lost_slots.add((event.bank, event.row))
        elif event.kind == PARITY and entry is not None and entry.shadow_bad:
            # The parity refresh of a lost entry poisons its word and leaves the bank row as it was
            entry.lost = True
            entry.poisoned = True
            entry.fault = 0
            event.lost = True
        event.seen_cycle = cycles[1]
        event.done = True

    def _can_happen(self, event, last):
        end = min(last, event.rewritten)
        return self.sweeps.enabled(event.sweep, event.early, end, generous=True) > 0

    def _forced(self, event, first):
        if not event.live:
            return False
        bound = self.config.scrub_bound + REPAIR_MARGIN
        return self.sweeps.enabled(event.sweep, event.late, first, generous=False) >= bound

    def scrub_pending(self, cycles):
        """Open events that must have happened by the read cycles, and those that may have."""
        first, last = cycles
        pending = [e for e in self.scrub_events if not e.done and self._can_happen(e, last)]
        forced = [e for e in pending if self._forced(e, first)]
        optional = [e for e in pending if e not in forced]
        if len(optional) > MAX_OPEN_EVENTS:
            raise ModelError(f"{len(optional)} open scrub events are more than the model follows")
        return forced, optional

    def settle_scrub(self, cycles):
        """Apply every event that must have happened by now."""
        forced, _ = self.scrub_pending(cycles)
        for event in forced:
            self._apply_scrub(event, cycles)

    def scrub_settled(self):
        """True when every planted fault has been found or rewritten."""
        return all(event.done or not event.live for event in self.scrub_events)

    def _scrub_options(self, name, cycles):
        """Value of a scrub-affected register for each set and order of open events that happened."""
        forced, optional = self.scrub_pending(cycles)
        options = []
        for size in range(len(optional) + 1):
            for subset in combinations(optional, size):
                happened = forced + list(subset)
                for order in permutations(happened):
                    registers = self._scrub_registers()
                    for event in order:
                        registers.apply(event, self.config.slot_id(event.bank, event.row), self._event_shadow(event))
                    options.append((self._scrub_value(name, registers), happened))
        return options

    @staticmethod
    def _scrub_value(name, registers):
        return {
            Reg.PARITY_ERR_CNT: registers.parity_count,
            Reg.PARITY_ERR_SLOT: registers.parity_slot,
            Reg.SHADOW_ERR_CNT: registers.shadow_count,
            Reg.SHADOW_ERR_SLOT: registers.shadow_slot,
            Reg.IRQ_STATUS: registers.irq_status,
        }[name]

    def _repeat_floor(self, cycles):
        """Finds of the repeating parity errors that every bank sweep since their last read must add."""
        bound = self.config.scrub_bound + REPAIR_MARGIN
        floor = 0
        for event in self.scrub_events:
            if event.repeats:
                sure = self.sweeps.enabled(BANK_SWEEP, event.seen_cycle, cycles[0], generous=False)
                floor += max(0, sure // bound - 1)
        return floor

    def _repeating(self, event):
        """A parity error on an entry whose shadow word is uncorrectable, found again on every bank sweep."""
        if event.kind != PARITY or not event.live:
            return False
        entry = self.entry_for_slot(event.bank, event.row)
        return event.repeats or (entry is not None and entry.shadow_bad)

    def _option_ranges(self, name, value, cycles=(0, 0), happened=()):
        """Reads one outcome allows, as (low, slack), counting the sweeps that find a parity error again."""
        ranges = [(value, 0)]
        happened_ids = {id(event) for event in happened}
        if any(event.repeats or id(event) in happened_ids and self._repeating(event) for event in self.scrub_events):
            if name == Reg.PARITY_ERR_CNT:
                low = (value + self._repeat_floor(cycles)) & ALL_BITS
                ranges = [(low, ALL_BITS - low)]
            if name == Reg.IRQ_STATUS:
                ranges.append((value | 1 << Cause.SCRUB_PARITY, 0))
        if name == Reg.IRQ_STATUS and self.irq_maybe:
            bits = [1 << bit for bit in range(NUM_IRQ_CAUSES) if self.irq_maybe >> bit & 1]
            base = list(ranges)
            for size in range(1, len(bits) + 1):
                for chosen in combinations(bits, size):
                    ranges += [(low | sum(chosen), slack) for low, slack in base]
        return list(dict.fromkeys(ranges))

    def _scrub_expect(self, name, cycles):
        ranges = []
        for value, happened in self._scrub_options(name, cycles):
            ranges += self._option_ranges(name, value, cycles, happened)
            if name == Reg.SHADOW_ERR_SLOT and not happened:
                ranges += [(alternative, 0) for alternative in self.shadow_slot_alternatives]
        ranges = list(dict.fromkeys(ranges))
        (low, slack), rest = ranges[0], ranges[1:]
        return RegExpect(low, OKAY, slack, tuple(rest))

    def _passes_expect(self, cycles):
        first, last = cycles
        floor = self.sweeps.enabled(BANK_SWEEP, self.passes_cleared, first, generous=False)
        low = floor // self.config.scrub_bound
        seen_value, seen_first, _ = self.passes_seen
        low = max(low, seen_value)
        if self.sweeps.enabled(BANK_SWEEP, seen_first, last, generous=True) == 0:
            return RegExpect(seen_value)
        return RegExpect(low, OKAY, ALL_BITS - low)

    def observe(self, addr, value, cycles):
        """Take a read in a quiet state as evidence of which open events have happened."""
        name, index = self.register_at(addr)
        if name == Reg.SCRUB_PASSES:
            self.passes_seen = (value, cycles[0], cycles[1])
            return
        if name == Reg.HIT:
            # A read settles the bits that a HIT clear left open
            for j in range(32):
                if 32 * index + j in self.hit_open:
                    self.hit_open.discard(32 * index + j)
                    self.hit_bits[32 * index + j] = value >> j & 1
            return
        self._observe_lookup_counts(name, value)
        if name not in (Reg.PARITY_ERR_CNT, Reg.PARITY_ERR_SLOT, Reg.SHADOW_ERR_CNT, Reg.SHADOW_ERR_SLOT,
                        Reg.IRQ_STATUS):
            return
        consistent = [
            set(map(id, happened))
            for option, happened in self._scrub_options(name, cycles)
            if any(low <= value <= low + slack for low, slack in self._option_ranges(name, option, cycles, happened))
        ]
        if consistent:
            # Only the events that every consistent outcome contains are known to have happened
            known = set.intersection(*consistent)
            for event in self.scrub_events:
                if id(event) in known:
                    self._apply_scrub(event, cycles)
            # An event no outcome contains, on a slot rewritten long enough ago, never happened
            possible = set.union(*consistent)
            for event in self.scrub_events:
                gone = not event.live and event.rewritten + REPAIR_MARGIN < cycles[0]
                if not event.done and gone and id(event) not in possible:
                    event.done = True
        for event in self.scrub_events:
            if event.repeats and name == Reg.PARITY_ERR_CNT:
                self.parity_err_cnt = value
                event.seen_cycle = cycles[1]
            if event.repeats and name == Reg.IRQ_STATUS:
                self.irq_status |= value & 1 << Cause.SCRUB_PARITY
        if name == Reg.IRQ_STATUS and self.irq_maybe:
            self.irq_status |= value & self.irq_maybe
            self.irq_maybe = 0

    def _observe_lookup_counts(self, name, value):
        """A read settles what lookups that may have read either of two words counted."""
        counters = self.counters
        if name == Reg.AD_UNCORR_CNT and counters.ad_uncorr <= value <= counters.ad_uncorr + counters.ad_uncorr_maybe:
            counters.ad_uncorr = value
            counters.ad_uncorr_maybe = 0
        if name == Reg.AD_ERR_SLOT and value in self.ad_err_slot_options:
            self.ad_err_slot = value
            self.ad_err_slot_options = ()
        if name == Reg.REFRESH_DROP_CNT:
            self.drop_observed = value

    def _check_scrub_clear(self, bits, cycle, kinds):
        for event in self.scrub_events:
            open_event = not event.done and self._can_happen(event, cycle + 1)
            if (open_event or event.repeats) and event.kind in kinds and bits:
                raise ModelError(f"a clear that meets an open {event.kind} event is not modelled")

    def _bank_move(self, command, rank=None):
        bank = command.bank
        state = self.banks[bank]
        if state.assigned:
            old_table = state.table
            for other in self.table_banks(old_table):
                if self.banks[other].rank > state.rank:
                    self.banks[other].rank -= 1
            state.assigned = False
            state.table = 0
            state.rank = 0
        destination = command.destination
        if destination != DEST_NONE:
            owned = self.table_banks(destination)
            rank = min(command.rank if rank is None else rank, len(owned))
            for other in owned:
                if self.banks[other].rank >= rank:
                    self.banks[other].rank += 1
            state.assigned = True
            state.table = destination
            state.rank = rank
        self._touch()

    def _hit_query(self, command, seen=None):
        index = self.flat_row(command.bank, command.row)
        bit = self.hit_bits[index]
        if index in self.hit_open and seen is not None and seen.hit in (0, 1):
            bit = seen.hit
        self.hit_bits[index] = bit
        self.hit_open.discard(index)
        if command.clear:
            self.hit_bits[index] = 0
        return bit

    # REGISTERS

    def register_at(self, addr):
        """Name and index of a mapped register, None outside the map, '?' past the build's arrays."""
        cfg = self.config
        fixed = {
            Reg.ID,
            Reg.CONFIG,
            Reg.STATUS,
            Reg.SEQ,
            Reg.IRQ_STATUS,
            Reg.IRQ_ENABLE,
            Reg.IRQ_TEST,
            Reg.ERR_INJECT,
            Reg.TABLE_MODES,
            Reg.VERSION,
            Reg.SCRUB_CTRL,
            Reg.SCRUB_PASSES,
            Reg.PARITY_ERR_CNT,
            Reg.PARITY_ERR_SLOT,
            Reg.AD_CORR_CNT,
            Reg.AD_UNCORR_CNT,
            Reg.CMD_ERR_CNT,
            Reg.SHADOW_ERR_CNT,
            Reg.AD_ERR_SLOT,
            Reg.SHADOW_ERR_SLOT,
            Reg.REFRESH_DROP_CNT,
        }
        if self.counter_block:
            fixed |= COUNTER_REGISTERS
        if addr % 4:
            return None, 0
        if addr in fixed:
            return Reg(addr), 0
        if 0x0040 <= addr < 0x0040 + 4 * RELEASE.bank_map_words:
            index = (addr - 0x0040) // 4
            return (Reg.BANK_MAP, index) if index < cfg.bank_map_words else ("?", 0)
        if 0x0080 <= addr < 0x0080 + 4 * RELEASE.num_banks:
            index = (addr - 0x0080) // 4
            return (Reg.VALID_COUNT, index) if index < cfg.num_banks else ("?", 0)
        if 0x0100 <= addr < 0x0140:
            table, offset = divmod(addr - 0x0100, 16)
            kinds = {0: Reg.LOOKUP_CNT, 4: Reg.HIT_CNT, 8: Reg.UPDATE_CNT}
            return (kinds[offset], table) if offset in kinds else (None, 0)
        if 0x0200 <= addr < 0x0280:
            return Reg.RANGE, (addr - 0x0200) // 4
        if 0x0400 <= addr < 0x0800:
            return Reg.PROFILE, (addr - 0x0400) // 4
        if 0x1000 <= addr < 0x1000 + 4 * cfg.hit_words:
            return Reg.HIT, (addr - 0x1000) // 4
        if 0x1000 <= addr < 0x1000 + 4 * RELEASE.hit_words:
            return "?", 0
        return None, 0

    def is_mapped(self, addr):
        """True, False, or None past the build's arrays, where the response is free."""
        name, _ = self.register_at(addr)
        if name == "?":
            return None
        return name is not None

    @property
    def profiles(self):
        return self.config_log[-1].profiles

    @property
    def ranges(self):
        return self.config_log[-1].ranges

    @property
    def irq(self):
        return bool(self.irq_status & self.irq_enable)

    def irq_levels(self):
        """Levels of irq the model allows, both when a cause left open by a lookup decides it."""
        return {self.irq, bool((self.irq_status | self.irq_maybe) & self.irq_enable)}

    def bank_map_word(self, index):
        word = 0
        for i in range(4):
            bank = 4 * index + i
            if bank >= self.config.num_banks:
                continue
            state = self.banks[bank]
            if state.assigned:
                byte = 0x80 | (state.table & 3) << 5 | (state.rank & 0xF)
                word |= byte << (8 * i)
        return word

    def hit_word(self, index):
        word = 0
        for j in range(32):
            word |= self.hit_bits[32 * index + j] << j
        return word

    def hit_word_care(self, index):
        """Bits of a HIT word that the model knows: rows of managed banks move with their rules."""
        care = 0
        for j in range(32):
            bank = (32 * index + j) // self.config.bank_rows
            if not self.is_managed_bank(bank) and 32 * index + j not in self.hit_open:
                care |= 1 << j
        return care

    def read_register(self, addr, seq=None, cycles=(0, 0)):
        """Expected read of a register in a quiet cycle (no lookup or command in flight).

        cycles are the AR and R cycles of the read, which bound what the sweeps
        may have done.
        """
        name, index = self.register_at(addr)
        if name == "?":
            return RegExpect(0, None)
        if name is None:
            return RegExpect(0, SLVERR)
        counters = self.counters
        values = {
            Reg.ID: lambda: ID_VALUE,
            Reg.CONFIG: lambda: self.config.config_word,
            Reg.VERSION: lambda: VERSION_VALUE if self.counter_block else LEGACY_VERSION_VALUE,
            Reg.STATUS: lambda: 1,
            Reg.SEQ: lambda: (self.next_seq if seq is None else seq) % SEQ_MODULUS,
            Reg.IRQ_STATUS: lambda: self.irq_status,
            Reg.IRQ_ENABLE: lambda: self.irq_enable,
            Reg.ERR_INJECT: lambda: self.err_inject | self.counter_inject,
            Reg.TABLE_MODES: lambda: sum(int(m) << t | int(f) << (4 + t)
                                         for t, (m, f) in enumerate(zip(self.managed, self.frozen))),
            Reg.BANK_MAP: lambda: self.bank_map_word(index),
            Reg.VALID_COUNT: lambda: self.valid_rows(index),
            Reg.LOOKUP_CNT: lambda: counters.lookup[index],
            Reg.HIT_CNT: lambda: counters.hit[index],
            Reg.UPDATE_CNT: lambda: counters.update[index],
            Reg.AD_CORR_CNT: lambda: counters.ad_corr,
            Reg.AD_UNCORR_CNT: lambda: counters.ad_uncorr,
            Reg.CMD_ERR_CNT: lambda: counters.cmd_err,
            Reg.SHADOW_ERR_CNT: lambda: counters.shadow_err,
            Reg.AD_ERR_SLOT: lambda: self.ad_err_slot,
            Reg.SHADOW_ERR_SLOT: lambda: self.shadow_err_slot,
            Reg.REFRESH_DROP_CNT: lambda: counters.refresh_drop,
            Reg.RANGE: lambda: self.ranges[index],
            Reg.PROFILE: lambda: self.profiles[index // PROFILE_WORDS][index % PROFILE_WORDS],
            Reg.HIT: lambda: self.hit_word(index),
            Reg.CNT_SEL: lambda: self.cnt_sel,
            Reg.CNT_CMD: lambda: 0,
            Reg.CNT_STATUS: lambda: self.cnt_status,
            Reg.CNT_BOUNDARY: lambda: self.cnt_last.boundary,
            Reg.CNT_PKT_LO: lambda: self.cnt_last.packets & ALL_BITS,
            Reg.CNT_PKT_HI: lambda: self.cnt_last.packets >> 32,
            Reg.CNT_BYTE_LO: lambda: self.cnt_last.bytes & ALL_BITS,
            Reg.CNT_BYTE_HI: lambda: self.cnt_last.bytes >> 32,
            Reg.CNT_ERR_CNT: lambda: self.cnt_err_cnt,
            Reg.CNT_ERR_SLOT: lambda: self.cnt_err_slot,
        }
        if name == Reg.IRQ_TEST:
            return RegExpect(0)
        if name == Reg.ERR_INJECT and self.counter_inject & COUNTER_INJECT_FLIPS:
            # The armed flips clear themselves at the selected counter's next write, which the model does not time
            return RegExpect(values[name](), OKAY, care=ALL_BITS & ~COUNTER_INJECT_FLIPS)
        if name in (Reg.PARITY_ERR_CNT, Reg.PARITY_ERR_SLOT, Reg.SHADOW_ERR_CNT, Reg.SHADOW_ERR_SLOT,
                    Reg.IRQ_STATUS):
            self.settle_scrub(cycles)
            return self._scrub_expect(name, cycles)
        if name == Reg.SCRUB_PASSES:
            return self._passes_expect(cycles)
        if name == Reg.SCRUB_CTRL:
            return RegExpect(self.scrub_ctrl)
        if name == Reg.HIT:
            return RegExpect(self.hit_word(index), OKAY, care=self.hit_word_care(index))
        if name == Reg.VALID_COUNT and self.valid_rows(index) is None:
            return RegExpect(0, OKAY, self.config.bank_rows)
        if name == Reg.AD_ERR_SLOT and self.ad_err_slot_options:
            return RegExpect(self.ad_err_slot, OKAY, 0, tuple((option, 0) for option in self.ad_err_slot_options))
        if name == Reg.REFRESH_DROP_CNT and len(self.refresh_drop_extra) > 1:
            options = [(counters.refresh_drop + extra) & ALL_BITS for extra in self.refresh_drop_extra]
            return RegExpect(options[0], OKAY, 0, tuple((option, 0) for option in options[1:]))
        slack = {Reg.AD_CORR_CNT: counters.ad_corr_maybe, Reg.AD_UNCORR_CNT: counters.ad_uncorr_maybe}.get(name, 0)
        return RegExpect(values[name](), OKAY, slack)

    def write_register(self, addr, data, strb=0xF, w_cycle=0, b_cycle=0):
        """Apply a register write and return the expected response."""
        name, index = self.register_at(addr)
        if name == "?":
            # Ignored, with either response
            return None
        if name is None or strb != 0xF:
            return SLVERR
        counters = self.counters
        if name in READ_ONLY:
            return OKAY
        if name == Reg.IRQ_STATUS:
            self._check_scrub_clear(data >> Cause.SCRUB_PARITY & 1, w_cycle, (PARITY,))
            self._check_scrub_clear(data >> Cause.SHADOW_UNCORRECTABLE & 1, w_cycle, (SHADOW_BAD,))
            self._check_scrub_clear(data >> Cause.SCRUB_SHADOW_CORRECTED & 1, w_cycle, (SHADOW_FIXED,))
            self.irq_status &= ~data & self.irq_mask
            self.irq_maybe &= ~data & self.irq_mask
        elif name == Reg.IRQ_ENABLE:
            self.irq_enable = data & self.irq_mask
        elif name == Reg.IRQ_TEST:
            self.irq_status |= data & self.irq_mask
        elif name == Reg.ERR_INJECT:
            self.err_inject = data & ERR_INJECT_MASK
            self.inject_writes += 1
            if self.counter_block:
                self.counter_inject = data & COUNTER_INJECT_MASK
                if data >> 5 & 3 >= 2 and data >> 8 & 1:
                    self.counter_inject_open = True
        elif name == Reg.CNT_SEL:
            self.cnt_sel = data & CNT_SEL_MASK
        elif name == Reg.CNT_CMD:
            # The testbench follows the command and resolves it with counter_command
            if data & 0x7 and not self.cnt_status & CNT_STATUS_BUSY:
                self.cnt_status = CNT_STATUS_BUSY
        elif name == Reg.CNT_ERR_CNT:
            self.cnt_err_cnt = 0
        elif name == Reg.SCRUB_CTRL:
            self.scrub_ctrl = data & SCRUB_CTRL_MASK
            wide_bad = any(entry.shadow_bad and entry.rows > 1 for bank in self.entries for entry in bank.values())
            if wide_bad and self.scrub_ctrl & 1 << SHADOW_SWEEP:
                raise ModelError("a shadow sweep over a wide entry with an uncorrectable word is not modelled")
            self.sweeps.write(w_cycle, self.scrub_ctrl)
        elif name == Reg.SCRUB_PASSES:
            self.passes_cleared = w_cycle
            self.passes_seen = (0, w_cycle, w_cycle)
        elif name == Reg.PARITY_ERR_CNT:
            self._check_scrub_clear(1, w_cycle, (PARITY,))
            self.parity_err_cnt = 0
        elif name == Reg.LOOKUP_CNT:
            counters.lookup[index] = 0
        elif name == Reg.HIT_CNT:
            counters.hit[index] = 0
        elif name == Reg.UPDATE_CNT:
            counters.update[index] = 0
        elif name == Reg.AD_CORR_CNT:
            counters.ad_corr = 0
            counters.ad_corr_maybe = 0
        elif name == Reg.AD_UNCORR_CNT:
            counters.ad_uncorr = 0
            counters.ad_uncorr_maybe = 0
        elif name == Reg.CMD_ERR_CNT:
            counters.cmd_err = 0
        elif name == Reg.SHADOW_ERR_CNT:
            self._check_scrub_clear(1, w_cycle, (SHADOW_BAD,))
            counters.shadow_err = 0
        elif name == Reg.REFRESH_DROP_CNT:
            counters.refresh_drop = 0
            self.refresh_drop_extra = (0,)
            self.drop_clears += 1
        elif name in (Reg.RANGE, Reg.PROFILE):
            last = self.config_log[-1]
            profiles = [list(words) for words in last.profiles]
            ranges = list(last.ranges)
            if name == Reg.RANGE:
                ranges[index] = data & ones(32)
            else:
                profile, word = divmod(index, PROFILE_WORDS)
                profiles[profile][word] = data & PROFILE_WORD_MASKS[word]
            self.config_log.append(ConfigVersion(w_cycle, b_cycle, profiles, ranges))
        elif name == Reg.HIT:
            for j in range(32):
                if data >> j & 1:
                    self.hit_bits[32 * index + j] = 0
                    self.hit_open.discard(32 * index + j)
                    self._clear_managed_row(32 * index + j)
            if data:
                self.hit_clears.append(HitClear(index, data & ones(32), w_cycle, b_cycle))
        return OKAY

    def _clear_managed_row(self, flat_row):
        """A HIT clear of a managed row clears whichever rule sits there, which the model cannot name."""
        state = self.banks[flat_row // self.config.bank_rows]
        if not (state.assigned and self.managed[state.table]):
            return
        for rule in self.held(state.table):
            if rule.hit == 1:
                rule.hit = None

    # CONVENIENCE

    def set_profile(self, number, profile, cycle=0):
        for word, value in enumerate(profile.to_words()[:PROFILE_DATA_WORDS]):
            self.write_register(0x0400 + 64 * number + 4 * word, value, 0xF, cycle, cycle)

    def set_range(self, index, port_range, cycle=0):
        self.write_register(0x0200 + 4 * index, port_range.to_word(), 0xF, cycle, cycle)

    def entry_rows(self, table, value):
        """Split an entry value into its rows, first row first."""
        rows = ROWS_PER_ENTRY[Table(table)]
        return [(value >> (ROW_BITS * (rows - 1 - i))) & ones(ROW_BITS) for i in range(rows)]
