from dataclasses import dataclass
from typing import NamedTuple, Optional

from .ops import (
    AD_WRITE,
    INVALIDATE,
    KEY_MISSING,
    MOVE,
    OK,
    REWRITE,
    TABLE_FULL,
    WRITE,
    Outcome,
    SlotArray,
    SlotOp,
)

RESTORE_LIMIT = 4096


class Prefix(NamedTuple):
    value: int  # the length leading bits, right aligned
    length: int

    def __str__(self):
        bits = format(self.value, f"0{self.length}b") if self.length else ""
        return f"{bits}/{self.length}"

    def covers(self, other):
        """True when self is other or an ancestor of it."""
        if self.length > other.length:
            return False
        return other.value >> (other.length - self.length) == self.value

    def matches(self, key, width):
        return key >> (width - self.length) == self.value

    def bit(self, depth):
        return (self.value >> (self.length - depth - 1)) & 1

    def parent_node(self):
        return Prefix(self.value >> 1, self.length - 1)

    def child_node(self, bit):
        return Prefix((self.value << 1) | bit, self.length + 1)


class Route(NamedTuple):
    prefix: Prefix
    data: int

    def with_data(self, data):
        return Route(self.prefix, data)

    def __str__(self):
        return f"{self.prefix}:{self.data}"


def parse_prefix(text):
    bits, length = text.split("/")
    return Prefix(int(bits, 2) if bits else 0, int(length))


class Summary(NamedTuple):
    wt: int
    wt_ptr: Prefix
    hcld_slot: int
    hcld_ptr: Prefix


@dataclass
class Node:
    key: Prefix
    is_prefix: bool = False
    slot: Optional[int] = None
    wt: int = 0
    wt_ptr: Optional[Prefix] = None  # heaviest prefix-child
    hcld_ptr: Optional[Prefix] = None  # prefix-child in the highest slot
    hcld_slot: Optional[int] = None
    left: Optional[Summary] = None
    right: Optional[Summary] = None

    def summary(self):
        if self.is_prefix:
            return Summary(self.wt, self.key, self.slot, self.key)
        return Summary(self.wt, self.wt_ptr, self.hcld_slot, self.hcld_ptr)

    def recompute(self):
        children = [side for side in (self.left, self.right) if side is not None]
        heaviest = max(children, key=lambda side: side.wt, default=None)
        highest = max(children, key=lambda side: side.hcld_slot, default=None)
        self.wt = int(self.is_prefix) + (heaviest.wt if heaviest else 0)
        self.wt_ptr = heaviest.wt_ptr if heaviest else None
        self.hcld_ptr = highest.hcld_ptr if highest else None
        self.hcld_slot = highest.hcld_slot if highest else None


class Trie:
    """Uncompressed binary trie with the node fields the hardware keeps."""

    def __init__(self):
        self.root = Prefix(0, 0)
        self.nodes = {self.root: Node(self.root)}

    def node(self, key):
        return self.nodes.get(key)

    def is_prefix(self, key):
        node = self.nodes.get(key)
        return node is not None and node.is_prefix

    def slot(self, key):
        return self.nodes[key].slot

    def path(self, key):
        """Nodes from the root down to key, as far as they exist."""
        nodes = []
        for length in range(key.length + 1):
            node = self.nodes.get(Prefix(key.value >> (key.length - length), length))
            if node is None:
                break
            nodes.append(node)
        return nodes

    def ancestors(self, key):
        return [node.key for node in self.path(key) if node.is_prefix and node.key != key]

    def refresh(self, key):
        # Walk up from key, folding each node into its parent's child summary.
        node = self.nodes.get(key)
        while True:
            node.recompute()
            if node.key == self.root:
                return
            parent = self.nodes[node.key.parent_node()]
            empty = not node.is_prefix and node.left is None and node.right is None
            if empty:
                del self.nodes[node.key]
            summary = None if empty else node.summary()
            if node.key.value & 1:
                parent.right = summary
            else:
                parent.left = summary
            node = parent

    def add(self, key, slot):
        for length in range(key.length + 1):
            step = Prefix(key.value >> (key.length - length), length)
            self.nodes.setdefault(step, Node(step))
        node = self.nodes[key]
        node.is_prefix = True
        node.slot = slot
        self.refresh(key)

    def remove(self, key):
        node = self.nodes[key]
        node.is_prefix = False
        node.slot = None
        self.refresh(key)

    def place(self, key, slot):
        self.nodes[key].slot = slot
        self.refresh(key)

    def hcld(self, key):
        return self.nodes[key].hcld_ptr

    def wt_chain(self, key):
        chain = []
        step = self.nodes[key].wt_ptr
        while step is not None:
            chain.append(step)
            step = self.nodes[step].wt_ptr
        return chain

    def lc(self, key):
        return self.ancestors(key) + [key] + self.wt_chain(key)

    def lc_length(self, key):
        return len(self.ancestors(key)) + self.nodes[key].wt

    def longest_chain(self):
        return self.nodes[self.root].wt


# Options of the route engine as built: side choice over LC(q) and at most
# one restore hop from next to the pool.
HARDWARE = {"side_rule": "new_key", "restore": "one_hop"}


class RouteTable:
    def __init__(self, width, slots, tie_side="current", side_rule="mover", restore="repeat"):
        self.width = width
        self.size = slots
        self.array = SlotArray(slots)
        self.trie = Trie()
        self.pool_first = 0  # first free slot (m1)
        self.pool_end = slots  # one past the last free slot (m2 + 1)
        self.tie_side = tie_side
        self.side_rule = side_rule  # "mover": LC(x), "new_key": LC(q)
        self.restore = restore  # "repeat": until no violator, "one_hop": one hop next to the pool
        self.lapse = None  # why the last delete made no hop over a violator

    @classmethod
    def from_state(cls, width, slots, pool_first, pool_end, **options):
        table = cls(width, len(slots), **options)
        table.pool_first = pool_first
        table.pool_end = pool_end
        for slot, entry in enumerate(slots):
            if entry is not None:
                table.array.slots[slot] = entry
                table.trie.add(entry.prefix, slot)
        return table

    def state(self):
        return (tuple(self.array.slots), self.pool_first, self.pool_end)

    def free(self):
        return self.pool_end - self.pool_first

    def above(self, slot):
        return slot < self.pool_first

    def below(self, slot):
        return slot >= self.pool_end

    def entries(self):
        return {entry.prefix: slot for slot, entry in enumerate(self.array.slots) if entry is not None}

    # SLOT OPERATIONS

    def _move(self, source, destination):
        self.array.issue(SlotOp(MOVE, destination, src=source))

    def _take_pool(self, side):
        if side == "above":
            self.pool_first += 1
            return self.pool_first - 1
        self.pool_end -= 1
        return self.pool_end

    def _shift_chain(self, chain, first_destination):
        """Move chain[0] to the pool, each later member into the slot its predecessor left."""
        destination = first_destination
        for key in chain:
            source = self.trie.slot(key)
            self._move(source, destination)
            self.trie.place(key, destination)
            destination = source
        return destination

    # SIDE CHOICE

    def _choose_side(self, mover, new_key, new_side, current_side):
        if self.side_rule == "new_key":
            members = self.trie.lc(new_key)
        else:
            members = self.trie.lc(mover)
        above = below = 0
        for key in members:
            if key == mover:
                continue
            if key == new_key:
                side = new_side
            else:
                side = "above" if self.above(self.trie.slot(key)) else "below"
            if side == "above":
                above += 1
            else:
                below += 1
        if above < below:
            return "above"
        if above > below:
            return "below"
        return current_side if self.tie_side == "current" else self.tie_side

    # COMMANDS

    def insert(self, prefix, data):
        node = self.trie.node(prefix)
        if node is not None and node.is_prefix:
            self.array.issue(SlotOp(AD_WRITE, node.slot, entry=data, commit=True))
            return Outcome(REWRITE, self.array.take_ops())
        if self.free() == 0:
            return Outcome(TABLE_FULL, [])

        above_ancestors = [key for key in self.trie.ancestors(prefix) if self.above(self.trie.slot(key))]
        below_children = []
        step = node.hcld_ptr if node is not None else None
        while step is not None and self.below(self.trie.slot(step)):
            below_children.append(step)
            step = self.trie.hcld(step)

        if above_ancestors:
            # Case I: the above-pool ancestors shift one chain position towards the pool.
            chain = above_ancestors
            target = self.trie.slot(above_ancestors[-1])
            self.trie.add(prefix, target)
            side = self._choose_side(chain[0], prefix, "above", "above")
            slot = self._shift_chain(chain, self._take_pool(side))
        elif below_children:
            # Case II: the HCN descendants below the pool shift up one chain position.
            chain = list(reversed(below_children))
            target = self.trie.slot(below_children[0])
            self.trie.add(prefix, target)
            side = self._choose_side(chain[0], prefix, "below", "below")
            slot = self._shift_chain(chain, self._take_pool(side))
        else:
            self.trie.add(prefix, self.pool_first)
            side = self._choose_side(prefix, prefix, None, "above")
            slot = self._take_pool(side)
        self.array.issue(SlotOp(WRITE, slot, entry=Route(prefix, data), commit=True))
        self.trie.place(prefix, slot)
        return Outcome(OK, self.array.take_ops())

    def delete(self, prefix, restore=True, hop_fails=False):
        """hop_fails: the CHECK of the hop's mover answers uncorrectable (one_hop only)."""
        if not self.trie.is_prefix(prefix):
            return Outcome(KEY_MISSING, [])
        longest = self.trie.longest_chain()
        hole = self.trie.slot(prefix)
        self.array.issue(SlotOp(INVALIDATE, hole, commit=True))
        self.trie.remove(prefix)
        self._ripple(hole)
        self.lapse = None
        if not restore:
            hops = 0
        elif self.restore == "one_hop":
            moves = sum(1 for op in self.array.ops if op.kind == MOVE)
            hops = self._hop(prefix, moves, longest, hop_fails)
        else:
            hops = self._restore()
        return Outcome(OK, self.array.take_ops(), hops)

    # RIPPLE

    def _owner(self, slot):
        entry = self.array.slots[slot]
        return entry.prefix

    def _ripple(self, hole):
        """Return a hole (invalid, or holding a stale copy) to the pool."""
        if self.above(hole):
            edge = self.pool_first - 1
            if hole != edge:
                # HCN of the pool-adjacent prefix, down to the last member past the hole.
                chain = [self._owner(edge)]
                step = self.trie.hcld(chain[0])
                while step is not None and self.trie.slot(step) > hole:
                    chain.append(step)
                    step = self.trie.hcld(step)
                self._shift_chain(list(reversed(chain)), hole)
            if self.array.slots[edge] is not None:
                self.array.issue(SlotOp(INVALIDATE, edge))
            self.pool_first -= 1
        else:
            edge = self.pool_end
            if hole != edge:
                # Root path of the pool-adjacent prefix, up to the last ancestor short of the hole.
                owner = self._owner(edge)
                chain = [owner]
                for key in reversed(self.trie.ancestors(owner)):
                    if self.trie.slot(key) > hole:
                        break
                    chain.append(key)
                self._shift_chain(list(reversed(chain)), hole)
            if self.array.slots[edge] is not None:
                self.array.issue(SlotOp(INVALIDATE, edge))
            self.pool_end += 1

    # RESTORE HOP

    def hop_chain(self, key):
        """Prefix ancestors of key's place, then the wt_ptr chain below it."""
        chain = self.trie.ancestors(key)
        if self.trie.node(key) is not None:
            chain += self.trie.wt_chain(key)
        return chain

    def hop_violator(self, chain):
        for index, key in enumerate(chain):
            reach = index + self.trie.node(key).wt
            if self.above(self.trie.slot(key)):
                between = sum(1 for other in chain[:index] if self.above(self.trie.slot(other)))
            else:
                between = sum(1 for other in chain[index + 1:] if self.below(self.trie.slot(other)))
            if 2 * between > reach:
                return key
        return None

    def _hop(self, key, moves, longest, fails):
        chain = self.hop_chain(key)
        violator = self.hop_violator(chain)
        if violator is None:
            return 0
        if self.above(self.trie.slot(violator)):
            mover = next(other for other in chain if self.above(self.trie.slot(other)))
            adjacent = self.trie.slot(mover) == self.pool_first - 1
        else:
            mover = [other for other in chain if self.below(self.trie.slot(other))][-1]
            adjacent = self.trie.slot(mover) == self.pool_end
        if not adjacent:
            self.lapse = "not next to the pool"
        elif self.free() == 0:
            self.lapse = "pool empty"
        elif moves + 1 > longest:
            self.lapse = "move cap"
        elif fails:
            self.lapse = "check failed"
        if self.lapse is not None:
            return 0

        # The mover crosses the pool and its old slot is freed at once.
        source = self.trie.slot(mover)
        above = self.above(source)
        destination = self._take_pool("below" if above else "above")
        self._move(source, destination)
        self.trie.place(mover, destination)
        self.array.issue(SlotOp(INVALIDATE, source))
        if above:
            self.pool_first -= 1
        else:
            self.pool_end += 1
        return 1

    # RESTORE

    def _restore(self):
        hops = 0
        while True:
            violator = first_violation(self)
            if violator is None:
                return hops
            if hops >= RESTORE_LIMIT:
                raise RuntimeError("restore does not converge")
            hops += 1
            slot = self.trie.slot(violator)
            if self.above(slot):
                # The root-most above-pool ancestor hops to the bottom end of the pool.
                upper = [key for key in self.trie.ancestors(violator) if self.above(self.trie.slot(key))]
                mover = upper[0] if upper else violator
                destination = self._take_pool("below")
            else:
                # The deepest below-pool descendant hops to the top end of the pool.
                mover = deepest_below(self, violator)
                destination = self._take_pool("above")
            source = self.trie.slot(mover)
            self._move(source, destination)
            self.trie.place(mover, destination)
            self._ripple(source)


# DISTANCE INVARIANT


def chain_length(table, key, entries=None):
    """Prefixes on the longest chain through key, from the stored entries alone."""
    entries = entries if entries is not None else table.entries()
    ancestors = sum(1 for other in entries if other != key and other.covers(key))
    return ancestors + descent_height(key, entries, lambda slot: True)


def descent_height(key, entries, keep):
    best = 1
    for other in entries:
        if other != key and key.covers(other) and keep(entries[other]):
            depth = 1 + sum(
                1 for middle in entries
                if middle not in (key, other) and key.covers(middle) and middle.covers(other)
                and keep(entries[middle])
            )
            best = max(best, depth + 1)
    return best


def pool_distance(table, key, entries=None):
    """Prefixes sharing a chain with key that lie between key and the pool."""
    entries = entries if entries is not None else table.entries()
    slot = entries[key]
    if table.above(slot):
        return sum(1 for other in entries if other != key and other.covers(key) and table.above(entries[other]))
    return descent_height(key, entries, table.below) - 1


def first_violation(table):
    entries = table.entries()
    for key in sorted(entries, key=lambda key: entries[key]):
        if 2 * pool_distance(table, key, entries) > chain_length(table, key, entries):
            return key
    return None


def deepest_below(table, key):
    entries = table.entries()
    best, depth = key, 0
    for other in entries:
        if other != key and key.covers(other) and table.below(entries[other]):
            level = sum(1 for middle in entries if middle != other and middle.covers(other) and key.covers(middle)
                        and table.below(entries[middle]))
            if level > depth or (level == depth and best != key and entries[other] < entries[best]):
                best, depth = other, level
    return best
