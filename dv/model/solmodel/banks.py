from dataclasses import dataclass, field

UP = "up"
DOWN = "down"


@dataclass(frozen=True)
class Splice:
    """Where a bank joins a managed table and which entries slide across it."""

    rank: int
    direction: str = None  # UP, DOWN or None when nothing slides
    first: int = 0  # first slid entry index of the neighbour bank, in slide order
    count: int = 0

    def indices(self, per_bank):
        """Entry indices of the neighbour bank in the order they slide."""
        if self.direction == UP:
            return list(range(self.count))
        if self.direction == DOWN:
            return list(range(per_bank - 1, per_bank - 1 - self.count, -1))
        return []


def splice(per_bank, pool_first, pool_end, rank):
    """Rank and slides of a bank joining a managed table whose pool is [pool_first, pool_end).

    The pool is taken after the bank has left when it stays in its own table.
    """
    low = -(-pool_first // per_bank)
    high = pool_end // per_bank
    if low <= high:
        return Splice(rank=min(max(rank, low), high))
    neighbour = pool_first // per_bank
    up = pool_first - neighbour * per_bank
    down = (neighbour + 1) * per_bank - pool_end
    if up <= down:
        return Splice(rank=neighbour, direction=UP, first=0, count=up)
    return Splice(rank=neighbour + 1, direction=DOWN, first=per_bank - 1, count=down)


@dataclass
class Placement:
    """What the bank-write monitor knows of the managed tables when a command starts.

    pools holds, per managed table, every pool (pool_first, pool_end) the
    writes seen so far allow: one when the table has a free entry, the two
    ends of the last pool seen when it is full. valid holds the valid rows
    of each bank of a managed table.
    """

    pools: dict = field(default_factory=dict)
    valid: dict = field(default_factory=dict)


def pool_after_leave(pool, per_bank):
    first, end = pool
    return first, end - per_bank
