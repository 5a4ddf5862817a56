from collections import Counter
from dataclasses import dataclass, field

from solmodel import Opcode, Status, TcamModel
from solmodel.routes import ChainForest
from solmodel.spec import ACL_TABLES, ROUTE_TABLES, ROWS_PER_ENTRY, ROW_BITS, ones

# Known lapses of the distance bound, by the condition that defines each
SHARED_ANCESTOR = "delete of an ancestor shared by several chains"
SHORT_PREFIX = "insert of a short prefix above several chains"
HOP_SOURCE = "violator whose hop source is not next to the pool"
HOP_CAP = "restore hop refused by the move cap"
HOP_SKIPPED = "restore hop skipped on an uncorrectable source"
SIDE_CHOICE = "side choice counting LC(q)"
LAPSE_KINDS = (SHARED_ANCESTOR, SHORT_PREFIX, HOP_SOURCE, HOP_CAP, HOP_SKIPPED, SIDE_CHOICE)

# Every test of a set runs in one process, so the set's totals build up here
SET_LAPSES = {table: Counter() for table in ROUTE_TABLES}


def over_bound(forest, position, first, end):
    """Routes with 2 * B(p) > D(p) for the pool first to end - 1."""
    wt = forest.weights()
    depth = forest.depths()

    def above(key):
        return position[key] < first

    above_count = {}
    stack = [(root, 0) for root in forest.roots]
    while stack:
        node, count = stack.pop()
        above_count[node] = count
        stack.extend((child, count + int(above(node))) for child in forest.children[node])

    below_chain = {}
    for node in forest._post_order():
        below_chain[node] = max((below_chain[child] + int(not above(child)) for child in forest.children[node]),
                                default=0)

    found = set()
    for key in forest.keys:
        between = above_count[key] if above(key) else below_chain[key]
        if 2 * between > depth[key] + wt[key]:
            found.add(key)
    return found


def entry_rows(table, value, mask):
    """An entry as the bank-write monitor holds it: valid, X and Y bits of each row, first row first."""
    count = ROWS_PER_ENTRY[table]
    rows = []
    for index in range(count):
        shift = ROW_BITS * (count - 1 - index)
        x = (value >> shift) & ones(ROW_BITS)
        y = ((mask & ~value) >> shift) & ones(ROW_BITS)
        rows.append((1, x, y))
    return tuple(rows)


def descendants(forest, key):
    found = set()
    stack = list(forest.children.get(key, []))
    while stack:
        node = stack.pop()
        found.add(node)
        stack.extend(forest.children[node])
    return found


def leaves_below(forest, key):
    """Maximal chains through a route: the routes of its subtree with no prefix-child."""
    subtree = descendants(forest, key) | {key}
    return sum(1 for node in subtree if not forest.children[node])


def on_chain(forest, key, other):
    return other == key or other in forest.ancestors(key) or key in forest.ancestors(other)


@dataclass
class RouteWindow:
    """One route command's table before it and the copies seen on the bank writes."""

    table: object
    positions: dict
    pools: list
    forest: ChainForest
    over: set
    copies: list = field(default_factory=list)


class RouteChecks:
    """Move counts, move limits and distance-bound lapses of the managed tables, from the bank writes."""

    def __init__(self, monitor):
        self.monitor = monitor
        self.env = monitor.env
        self.lapses = {table: Counter() for table in ROUTE_TABLES}
        self.carried = Counter()
        self.tight = Counter()
        self.reset()

    def reset(self):
        self.windows = {}
        self.last = {}

    # BANK WRITES

    def wrote(self, table, position, key, copied):
        """A valid entry written: a copy when the same entry was valid elsewhere before the write.

        Entries are named by their rows, so a refresh that rewrites an entry whose rows another live rule
        shares also counts as a copy. Benches that plant faults under ACL updates keep the rows of their rules apart.
        """
        monitor = self.monitor
        record = monitor.commands[monitor.window] if 0 <= monitor.window < len(monitor.commands) else None
        if record is None or not copied:
            return
        if getattr(record, "own_rows", None) == key and table == record.own_table:
            # Another rule with the same value and mask is valid, so this is the commit write
            record.own_rows = None
            return
        record.bank_moves = getattr(record, "bank_moves", 0) + 1
        record.copied_to = getattr(record, "copied_to", []) + [(table.name, position)]
        window = self.windows.get(record.index) if hasattr(record, "index") else None
        if window is not None and window.table == table:
            source = [spot for spot, other in self.monitor.positions[table].items()
                      if other == key and spot != position]
            window.copies.append((key, source[0] if source else None, position))

    # COMMAND WINDOWS

    def open(self, index, record, command):
        record.index = index
        record.bank_moves = 0
        record.copied_to = []
        table = command.table
        if command.opcode == Opcode.ACL_INSERT and table in ACL_TABLES and len(command.beats) > 1:
            record.own_table = table
            record.own_rows = entry_rows(table, *command.ternary())
        if command.opcode not in (Opcode.ROUTE_INSERT, Opcode.ROUTE_DELETE) or table not in ROUTE_TABLES:
            return
        if not self.monitor.managed[table]:
            return
        pools = self.monitor.pool_candidates(table)
        last = self.last.get(table)
        if last is not None and last[0] == self.monitor.positions[table] and last[3] == pools and last[4] is not None:
            _, positions, forest, _, over = last
        else:
            positions = {key: spot for spot, key in self.monitor.positions[table].items()}
            forest = ChainForest(table, positions)
            over = set()
            for first, end in pools:
                over |= over_bound(forest, positions, first, end)
        self.windows[index] = RouteWindow(table=table, positions=positions, pools=pools, forest=forest,
                                          over=over)

    def close_acl(self, record, seen, command):
        """The moves of an ACL update are the copies written, as the model's class count says."""
        if command.opcode not in (Opcode.ACL_INSERT, Opcode.ACL_DELETE) or command.table not in ACL_TABLES:
            return
        if not self.monitor.managed[command.table]:
            return
        copies = getattr(record, "bank_moves", 0)
        if seen.moves != copies:
            self.env.error(f"{seen.describe()}: {copies} moves written on the bank writes, to "
                           f"{getattr(record, 'copied_to', [])}")

    def close(self, table, record, seen, command, froze):
        window = self.windows.pop(getattr(record, "index", None), None)
        if window is None or window.table != table:
            return
        copies = getattr(record, "bank_moves", 0)
        what = f"{table.name} {Opcode(command.opcode).name} tag 0x{seen.tag:04x}"
        if seen.moves != copies:
            self.env.error(f"{what}: completion reports {seen.moves} moves, {copies} written on the bank writes, "
                           f"to {getattr(record, 'copied_to', [])}")
        if seen.status != Status.OK or froze or table in self.monitor.frozen:
            return
        positions = {key: spot for spot, key in self.monitor.positions[table].items()}
        forest = ChainForest(table, positions)
        longest = max(window.forest.longest_chain(), forest.longest_chain())
        delete = seen.opcode == Opcode.ROUTE_DELETE
        hops = self._hops(window, positions, forest) if delete else 0
        if copies > longest:
            self.env.error(f"{what}: {copies} moves, over the longest chain of {longest}")
        tight = longest // 2 + 1 + min(hops, 1)
        if not window.over and copies > tight:
            self.env.error(f"{what}: {copies} moves with {hops} restore hops after a state within the distance "
                           f"bound, over floor({longest}/2) + 1{' + 1' if hops else ''} = {tight}")
        if not window.over:
            self.tight[table] += 1
        if hops > 1:
            self.env.error(f"{what}: {hops} routes crossed the pool, a delete makes at most one restore hop")
        self._lapses(table, window, positions, forest, seen, command, copies, longest, what)

    # LAPSES

    def _pool_after(self, table):
        return self.monitor.pool_candidates(table)

    def _hops(self, window, positions, forest):
        """Routes on the other side of the pool than before, the least over the pools the writes allow."""
        after = self._pool_after(window.table)
        best = None
        for first, end in window.pools:
            for after_first, _ in after:
                moved = sum(1 for key, spot in positions.items()
                            if key in window.positions
                            and (window.positions[key] < first) != (spot < after_first))
                best = moved if best is None else min(best, moved)
        return best or 0

    def _lapses(self, table, window, positions, forest, seen, command, copies, longest, what):
        key = TcamModel.route_key_of(command)
        over = None
        for first, end in self._pool_after(table):
            found = over_bound(forest, positions, first, end)
            over = found if over is None else over & found
        over = over or set()
        pools = self._pool_after(table)
        union = over if len(pools) == 1 else None
        self.last[table] = (dict(self.monitor.positions[table]), positions, forest, pools, union)
        for prefix in sorted(over):
            if prefix in window.over:
                self.carried[table] += 1
                continue
            kind = self._kind(table, window, positions, forest, seen, key, prefix, copies, longest)
            if kind is None:
                self.env.error(f"{what}: {prefix.describe(table)} is over the distance bound, and the command "
                               "matches no known lapse")
            else:
                self.lapses[table][kind] += 1
                self.env.log.info("%s: %s over the distance bound, %s", what, prefix.describe(table), kind)

    def _kind(self, table, window, positions, forest, seen, key, prefix, copies, longest):
        before = window.forest
        if seen.opcode == Opcode.ROUTE_DELETE:
            if key not in before.keys or not on_chain(before, key, prefix):
                return None
            if leaves_below(before, key) > 1 and prefix in descendants(before, key):
                return SHARED_ANCESTOR
            if not self._mover_next_to_pool(table, positions, forest, prefix):
                return HOP_SOURCE
            if copies >= longest:
                return HOP_CAP
            # The slot of the skipped hop is checked against the planted one with the other error slots
            if seen.status == Status.OK and seen.detail:
                return HOP_SKIPPED
            return None
        if key not in forest.keys:
            return None
        if leaves_below(forest, key) > 1 and on_chain(forest, key, prefix):
            return SHORT_PREFIX
        if window.copies and self._side_choice(table, window, positions, forest, key, prefix):
            return SIDE_CHOICE
        return None

    def _mover_next_to_pool(self, table, positions, forest, prefix):
        """Whether a member of a chain through the violator sits next to the pool on its side."""
        for first, end in self._pool_after(table):
            if positions[prefix] < first:
                path = [node for node in [*reversed(forest.ancestors(prefix)), prefix] if positions[node] < first]
                if path and positions[path[0]] == first - 1:
                    return True
            else:
                nodes = descendants(forest, prefix) | {prefix}
                if any(positions[node] == end for node in nodes):
                    return True
        return False

    def _side_choice(self, table, window, positions, forest, key, prefix):
        """The first moved route went to the side that LC(x) would not have chosen."""
        mover = window.copies[0][0]
        if mover not in window.positions or not on_chain(forest, mover, prefix):
            return False
        wt = forest.weights()
        for first, end in self._pool_after(table):

            def above(node):
                return positions[node] < first

            heavy = {}
            for node in forest._post_order():
                side = (int(above(node)), int(not above(node)))
                heaviest = [child for child in forest.children[node]
                            if wt[child] == max(wt[other] for other in forest.children[node])]
                below = {pair for child in heaviest for pair in heavy[child]} or {(0, 0)}
                heavy[node] = {(side[0] + a, side[1] + b) for a, b in below}
            ancestors = forest.ancestors(mover)
            up = sum(1 for node in ancestors if above(node))
            down = len(ancestors) - up
            went_above = above(mover)
            stayed_above = window.positions[mover] < window.pools[0][0]
            for a, b in heavy[mover]:
                a += up - int(went_above)
                b += down - int(not went_above)
                choice = a < b if a != b else stayed_above
                if choice != went_above:
                    return True
        return False

    # REPORT

    def summary(self, log):
        for table in ROUTE_TABLES:
            SET_LAPSES[table].update(self.lapses[table])
            for name, counts in (("test", self.lapses[table]), ("set so far", SET_LAPSES[table])):
                shown = ", ".join(f"{kind} {counts[kind]}" for kind in LAPSE_KINDS)
                log.info("%s distance-bound lapses of the %s: %s", table.name, name, shown)
            log.info("%s: %d prefixes carried over the bound, %d updates started within it", table.name,
                     self.carried[table], self.tight[table])
