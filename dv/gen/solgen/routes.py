import random

from solmodel import (
    ADDRESS_BITS,
    RouteKey,
    Table,
    make_key,
    route_delete,
    route_insert,
    route_mask,
    route_value,
)
from solmodel.commands import beat0
from solmodel.spec import Opcode, ones

from .headers import HeaderBuilder
from .profiles import STANDARD_PAIRS
from .seeds import stimulus_seed

# Maximal chain lengths of the generated tables. They fall off exponentially
# as in the routing-table figures of Shah and Gupta, Fast incremental updates
# on Ternary-CAMs for routing lookups and packet classification: 97% of the
# chains hold one or two prefixes and none holds more than six.
CHAIN_WEIGHTS = {1: 0.80, 2: 0.17, 3: 0.02, 4: 0.006, 5: 0.003, 6: 0.001}
MAX_CHAIN = 6

# Prefix length weights. IPv4 sits between /8 and /24 with /24 the largest
# share and under 0.1% longer; IPv6 between /32 and /48, some to /64 and a
# few /128 host routes.
IPV4_LENGTHS = {8: 0.4, 9: 0.1, 10: 0.2, 11: 0.4, 12: 0.8, 13: 1.5, 14: 2.5, 15: 3.0, 16: 8.0, 17: 3.0,
                18: 4.5, 19: 6.0, 20: 6.5, 21: 7.0, 22: 10.0, 23: 9.0, 24: 37.0}
IPV4_LONG = {28: 0.005, 32: 0.01}
IPV6_LENGTHS = {16: 0.3, 19: 0.3, 24: 0.6, 28: 1.0, 29: 3.0, 30: 0.5, 31: 0.3, 32: 14.0, 33: 1.5, 34: 1.5,
                35: 1.0, 36: 4.0, 37: 1.0, 38: 1.0, 39: 0.8, 40: 5.0, 41: 0.8, 42: 1.0, 43: 0.8, 44: 6.0,
                45: 1.5, 46: 2.5, 47: 3.5, 48: 38.0, 52: 1.0, 56: 3.0, 60: 0.5, 64: 3.0, 128: 0.6}

# BGP-like update mix: announcements (new keys, or present keys again with a
# new next hop) outnumber withdrawals about three to one.
DELETE_SHARE = 0.25
FLAP_SHARE = 0.3
EXTEND_SHARE = 0.4
SIBLING_SHARE = 0.3
NEXT_HOP_BITS = 20
MISS_VRF = 0xEEE
AIM_TRIES = 8
PLACE_TRIES = 200


def route_query(tag, table, key, clear=False):
    """HIT_QUERY in the route form: VRF, prefix length and address."""
    extra = (key.length & 0xFF) << 40 | (key.vrf & 0xFFF) << 48 | int(clear) << 63
    return [beat0(Opcode.HIT_QUERY, tag, table, extra), key.address]


def pick(rng, weights):
    total = sum(weights.values())
    point = rng.random() * total
    for value, weight in weights.items():
        point -= weight
        if point <= 0:
            return value
    return value


class RouteTable:
    """Host view of one managed route table: live routes with a next hop of their own.

    The view assumes every command it proposes succeeds as planned (the
    caller keeps it below capacity or asks for failures on purpose). The
    model decides what the block must answer.
    """

    def __init__(self, table, rng, vrfs=(1, 2, 3, 0xFFF), defaults=False, capacity=0, max_chain=MAX_CHAIN,
                 profiles=None):
        self.table = Table(table)
        self.rng = rng
        self.bits = ADDRESS_BITS[self.table]
        self.vrfs = list(vrfs)
        self.defaults = defaults
        self.capacity = capacity
        self.max_chain = max_chain
        self.headers = HeaderBuilder(rng)
        self.profiles = profiles or {}
        self.live = {}
        self.by_vrf = {vrf: set() for vrf in self.vrfs}
        self.withdrawn = []
        self.serial = 0
        self.tag = 0
        lengths = IPV4_LENGTHS if self.table == Table.R4 else IPV6_LENGTHS
        self.lengths = dict(lengths)
        if self.table == Table.R4:
            self.lengths.update(IPV4_LONG)
        self.searching = [
            number for number, pair in STANDARD_PAIRS.items() if pair[0] == self.table.name and number in self.profiles
        ]

    @classmethod
    def seeded(cls, table, name, **options):
        """A view with a generator of its own, seeded by name, so a run can be repeated exactly."""
        return cls(table, random.Random(stimulus_seed(f"routes:{name}")), **options)

    # VIEW

    def next_tag(self):
        self.tag = (self.tag + 1) & 0xFFFF
        return self.tag

    def next_hop(self):
        self.serial += 1
        return self.serial & ones(NEXT_HOP_BITS)

    def key(self, vrf, address, length):
        return make_key(self.table, vrf, address, length)

    def is_full(self):
        return len(self.live) >= self.capacity

    def keys(self):
        return list(self.live)

    def ancestors(self, key):
        """Live prefix ancestors of a key, nearest last."""
        found = []
        for length in range(key.length):
            candidate = key.truncated(length, self.bits)
            if candidate in self.live:
                found.append(candidate)
        return found

    def descendants(self, key):
        return [other for other in self.by_vrf.get(key.vrf, ()) if other != key and key.covers(other, self.bits)]

    def chain_through(self, key):
        """Longest chain through a key that is not live yet, counting the key."""
        below = self.descendants(key)
        depth = {}
        for other in sorted(below, key=lambda k: k.length):
            depth[other] = 1 + max((depth[a] for a in depth if a.covers(other, self.bits)), default=0)
        return len(self.ancestors(key)) + 1 + max(depth.values(), default=0)

    def _add(self, key, next_hop):
        self.live[key] = next_hop
        self.by_vrf.setdefault(key.vrf, set()).add(key)

    def _remove(self, key):
        del self.live[key]
        self.by_vrf[key.vrf].discard(key)

    # TABLE SHAPES

    def _lengths(self, count, low=0):
        weights = {n: w for n, w in self.lengths.items() if n > low}
        chosen = set()
        while len(chosen) < min(count, len(weights)):
            chosen.add(pick(self.rng, weights))
        return sorted(chosen)

    def _free_root(self, vrf, length):
        """A prefix of the VRF that neither covers nor is covered by a live route."""
        for _ in range(PLACE_TRIES):
            key = self.key(vrf, self.rng.getrandbits(self.bits), length)
            # A default route covers every root, so it does not count
            if any(a.length for a in self.ancestors(key)) or self.descendants(key) or key in self.live:
                continue
            return key
        return None

    def family(self, vrf=None, chain=None):
        """Keys of a new family: a chain of nested prefixes, sometimes with a sibling leaf."""
        rng = self.rng
        vrf = rng.choice(self.vrfs) if vrf is None else vrf
        limit = self.max_chain - int(self.defaults)
        chain = min(pick(rng, CHAIN_WEIGHTS) if chain is None else chain, limit)
        lengths = self._lengths(chain, low=0)
        root = self._free_root(vrf, lengths[0])
        if root is None:
            return []
        keys = [root]
        for length in lengths[1:]:
            keys.append(self.key(vrf, keys[-1].address | rng.getrandbits(self.bits) & ones(self.bits - keys[-1].length),
                                 length))
        if len(keys) > 1 and rng.random() < SIBLING_SHARE:
            index = rng.randrange(len(keys) - 1)
            parent = keys[index]
            for _ in range(AIM_TRIES):
                length = self._lengths(1, low=parent.length)
                if not length:
                    break
                free_bits = ones(self.bits - parent.length)
                sibling = self.key(vrf, parent.address | rng.getrandbits(self.bits) & free_bits, length[0])
                clash = any(k.covers(sibling, self.bits) or sibling.covers(k, self.bits) for k in keys[index + 1:])
                if not clash:
                    keys.append(sibling)
                    break
        return keys

    def defaults_keys(self):
        return [self.key(vrf, 0, 0) for vrf in self.vrfs]

    def build(self, count):
        """Keys of a table of about count routes, in family order (shortest prefix of a family first)."""
        keys = []
        planned = set()
        saved = dict(self.live)
        if self.defaults:
            for key in self.defaults_keys():
                if key not in self.live:
                    keys.append(key)
                    self._add(key, 0)
        while len(keys) < count:
            family = [key for key in self.family() if key not in self.live and key not in planned]
            for key in family[: count - len(keys)]:
                keys.append(key)
                planned.add(key)
                self._add(key, 0)
        for key in keys:
            if key not in saved:
                self._remove(key)
        return keys

    def extension(self):
        """A new key on an existing family, within the chain bound, or None."""
        rng = self.rng
        if not self.live:
            return None
        base = rng.choice(list(self.live))
        if rng.random() < 0.7:
            lengths = self._lengths(1, low=base.length)
            if not lengths:
                return None
            key = self.key(base.vrf, base.address | rng.getrandbits(self.bits) & ones(self.bits - base.length),
                           lengths[0])
        else:
            shorter = [n for n in self.lengths if n < base.length]
            if not shorter:
                return None
            key = base.truncated(rng.choice(shorter), self.bits)
        if key in self.live or self.chain_through(key) > self.max_chain:
            return None
        return key

    def new_key(self):
        """A key that is not live: a flap of a withdrawn one, an extension of a family, or a new family root."""
        rng = self.rng
        if self.withdrawn and rng.random() < FLAP_SHARE:
            key = self.withdrawn.pop(rng.randrange(len(self.withdrawn)))
            if key not in self.live and self.chain_through(key) <= self.max_chain:
                return key
        if rng.random() < EXTEND_SHARE:
            key = self.extension()
            if key is not None:
                return key
        for _ in range(AIM_TRIES):
            family = self.family(chain=1)
            if family and family[0] not in self.live:
                return family[0]
        return None

    # COMMANDS

    def insert(self, key, next_hop=None):
        """Insert a new key or rewrite a present one. The view follows when the insert can succeed."""
        next_hop = self.next_hop() if next_hop is None else next_hop
        if key in self.live or len(self.live) < self.capacity:
            self._add(key, next_hop)
        return route_insert(self.next_tag(), self.table, key.length, key.vrf, key.address, next_hop)

    def delete(self, key):
        if key in self.live:
            self._remove(key)
            self.withdrawn.append(key)
        return route_delete(self.next_tag(), self.table, key.length, key.vrf, key.address)

    def query(self, key, clear=False):
        return route_query(self.next_tag(), self.table, key, clear)

    def update(self, fill=0.95):
        """One BGP-like update around the fill level: withdrawals, announcements and re-announcements."""
        rng = self.rng
        target = int(fill * self.capacity)
        if self.live and rng.random() < DELETE_SHARE:
            return self.delete(rng.choice(list(self.live)))
        if len(self.live) < target:
            key = self.new_key()
            if key is not None:
                return self.insert(key)
        if self.live:
            return self.insert(rng.choice(list(self.live)))
        return self.insert(self.new_key())

    def trace(self, count, fill=0.95):
        return [self.update(fill) for _ in range(count)]

    # LOOKUPS

    def winner(self, vrf, address):
        """The live route that is the longest match of an address, or None."""
        best = None
        for key in self.by_vrf.get(vrf, ()):
            if key.covers(RouteKey(vrf, self.bits, address), self.bits) and (best is None or key.length > best.length):
                best = key
        return best

    def aimed_address(self, key):
        """An address whose longest live match is the key, when one is found quickly."""
        address = key.address
        for _ in range(AIM_TRIES):
            address = key.address | self.rng.getrandbits(self.bits) & ones(self.bits - key.length)
            longer = [other for other in self.descendants(key) if other.covers(RouteKey(key.vrf, self.bits, address),
                                                                               self.bits)]
            if not longer:
                return address
        return address

    def header(self, profile, vrf, address):
        exact = RouteKey(vrf, self.bits, address)
        return self.headers.route_header(profile, self.table, route_value(self.table, exact),
                                         route_mask(self.table, self.bits))

    def aimed_header(self, key, number=None):
        number = self.rng.choice(self.searching) if number is None else number
        return self.header(self.profiles[number], key.vrf, self.aimed_address(key)), number

    def miss_header(self, number=None):
        """A header whose route lookup misses: a VRF without routes, or an address no route covers."""
        rng = self.rng
        number = rng.choice(self.searching) if number is None else number
        vrf = MISS_VRF
        address = rng.getrandbits(self.bits)
        candidates = [v for v in self.vrfs if self.key(v, 0, 0) not in self.live]
        if candidates and rng.random() < 0.5:
            vrf = rng.choice(candidates)
            for _ in range(AIM_TRIES):
                if self.winner(vrf, address) is None:
                    break
                address = rng.getrandbits(self.bits)
        return self.header(self.profiles[number], vrf, address), number

    def lookup(self, hit_ratio=0.9):
        """Header and TUSER of a request on a profile that searches this table, mostly aimed at a route."""
        rng = self.rng
        if self.live and rng.random() < hit_ratio:
            header, number = self.aimed_header(rng.choice(list(self.live)))
        else:
            header, number = self.miss_header()
        return header, number | rng.getrandbits(16) << 4
