from typing import NamedTuple

from .spec import ROWS_PER_ENTRY, ROW_BITS, Table, ones

VRF_BITS = 12
ADDRESS_BITS = {Table.R4: 32, Table.R6: 128}


class RouteKey(NamedTuple):
    """A route prefix: VRF, prefix length and the address with every bit past the length zero."""

    vrf: int
    length: int
    address: int

    def covers(self, other, address_bits):
        """True when self is other or one of its prefix ancestors."""
        if self.vrf != other.vrf or self.length > other.length:
            return False
        shift = address_bits - self.length
        return (self.address >> shift) == (other.address >> shift)

    def truncated(self, length, address_bits):
        drop = address_bits - length
        return RouteKey(self.vrf, length, (self.address >> drop) << drop)

    def describe(self, table):
        bits = ADDRESS_BITS[Table(table)]
        return f"vrf {self.vrf} {self.address:0{bits // 4}x}/{self.length}"


def make_key(table, vrf, address, length):
    bits = ADDRESS_BITS[Table(table)]
    drop = bits - length
    return RouteKey(vrf & ones(VRF_BITS), length, ((address & ones(bits)) >> drop) << drop)


def route_mask(table, length):
    """Care mask of a route prefix laid out as the table's key slice."""
    width = ROWS_PER_ENTRY[Table(table)] * ROW_BITS
    bits = ADDRESS_BITS[Table(table)]
    vrf = ones(VRF_BITS) << (width - VRF_BITS)
    address = (ones(length) << (bits - length)) << (width - VRF_BITS - bits)
    return vrf | address


def route_value(table, key):
    width = ROWS_PER_ENTRY[Table(table)] * ROW_BITS
    bits = ADDRESS_BITS[Table(table)]
    value = key.vrf << (width - VRF_BITS)
    value |= key.address << (width - VRF_BITS - bits)
    return value & route_mask(table, key.length)


def decode_route(table, value, mask):
    """The route an entry of the table holds, or None when the entry has no route shape."""
    width = ROWS_PER_ENTRY[Table(table)] * ROW_BITS
    bits = ADDRESS_BITS[Table(table)]
    if mask >> (width - VRF_BITS) != ones(VRF_BITS):
        return None
    address_mask = (mask >> (width - VRF_BITS - bits)) & ones(bits)
    length = bits - (address_mask ^ ones(bits)).bit_length()
    if address_mask != (ones(length) << (bits - length)) & ones(bits):
        return None
    if mask & ones(width - VRF_BITS - bits):
        return None
    vrf = value >> (width - VRF_BITS)
    address = (value >> (width - VRF_BITS - bits)) & ones(bits)
    return RouteKey(vrf, length, address & (ones(length) << (bits - length)))


class ChainForest:
    """Prefix-ancestor structure of a set of routes of one table."""

    def __init__(self, table, keys):
        self.table = Table(table)
        self.bits = ADDRESS_BITS[self.table]
        self.keys = set(keys)
        lengths = {}
        for key in self.keys:
            lengths.setdefault(key.vrf, set()).add(key.length)
        self.parent = {}
        self.children = {key: [] for key in self.keys}
        for key in self.keys:
            found = None
            for length in sorted((n for n in lengths[key.vrf] if n < key.length), reverse=True):
                candidate = key.truncated(length, self.bits)
                if candidate in self.keys:
                    found = candidate
                    break
            self.parent[key] = found
            if found is not None:
                self.children[found].append(key)
        self.roots = [key for key in self.keys if self.parent[key] is None]

    def ancestors(self, key):
        found = []
        node = self.parent.get(key)
        while node is not None:
            found.append(node)
            node = self.parent[node]
        return found

    def _post_order(self):
        order = []
        stack = [(root, False) for root in self.roots]
        while stack:
            node, done = stack.pop()
            if done:
                order.append(node)
                continue
            stack.append((node, True))
            stack.extend((child, False) for child in self.children[node])
        return order

    def weights(self):
        """wt of every route: routes on the heaviest chain from it down, itself included."""
        wt = {}
        for node in self._post_order():
            wt[node] = 1 + max((wt[child] for child in self.children[node]), default=0)
        return wt

    def depths(self):
        """Prefix ancestors of every route."""
        depth = {}
        stack = [(root, 0) for root in self.roots]
        while stack:
            node, level = stack.pop()
            depth[node] = level
            stack.extend((child, level + 1) for child in self.children[node])
        return depth

    def longest_chain(self):
        return max(self.weights().values(), default=0)

    def chain_lengths(self):
        """Length of every maximal chain, one per route with no prefix-child."""
        depth = self.depths()
        return [depth[key] + 1 for key in self.keys if not self.children[key]]

    def distance_lapses(self, position, boundary_first, boundary_end):
        """Routes with 2 * B(p) > D(p) for a pool from boundary_first to boundary_end - 1.

        Returns the number of such routes and the largest 2 * B(p) - D(p).
        """
        wt = self.weights()
        depth = self.depths()

        def above(key):
            return position[key] < boundary_first

        # Above-pool ancestors, root first
        above_count = {}
        stack = [(root, 0) for root in self.roots]
        while stack:
            node, count = stack.pop()
            above_count[node] = count
            inner = count + int(above(node))
            stack.extend((child, inner) for child in self.children[node])

        # Below-pool descendants on one chain, the route itself left out
        below_chain = {}
        for node in self._post_order():
            below_chain[node] = max(
                (below_chain[child] + int(not above(child)) for child in self.children[node]), default=0
            )

        count = 0
        worst = None
        for key in self.keys:
            distance = depth[key] + wt[key]
            between = above_count[key] if above(key) else below_chain[key]
            excess = 2 * between - distance
            if excess > 0:
                count += 1
            worst = excess if worst is None else max(worst, excess)
        return count, max(worst or 0, 0)
