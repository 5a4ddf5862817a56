LANES = 4
SWEEP_BOUND = 20_000  # cycles per bank sweep, the specification's limit
FIX_INTERVAL = 16     # cycles between shadow fix requests


def row_parity(row_valid, x, y):
    return (bin(x).count("1") + bin(y).count("1") + row_valid) & 1


class BankSweepModel:
    # A row is checked once per sweep. A bad read is repeated once, and a
    # row that is bad both times gets exactly one refresh before the sweep
    # goes on.

    CLEAN = "clean"
    SUSPECT = "suspect"
    RECHECKED = "rechecked"
    CONFIRMED = "confirmed"
    REFRESHED = "refreshed"

    def __init__(self, num_banks, bank_rows):
        self.num_banks = num_banks
        self.bank_rows = bank_rows
        self.state = {}
        self.refreshed = []
        self.sweeps = []
        self.rechecks = []

    def waiting(self):
        return [key for key, state in self.state.items() if state == self.CONFIRMED]

    def suspects(self):
        return [key for key, state in self.state.items() if state == self.SUSPECT]

    def read(self, row, results):
        """One read of `row`; results maps each bank read to True when bad."""
        assert 0 <= row < self.bank_rows, f"row {row} out of range"
        assert not self.waiting(), f"read of row {row} while {self.waiting()} await refresh"
        pending = self.suspects()
        if pending:
            assert all(r == row for _, r in pending), (
                f"row {row} read before the suspect rows {pending} were read again")
            assert set(results) <= {b for b, _ in pending}, (
                f"second read of row {row} covers banks {sorted(results)}, "
                f"suspects {sorted(b for b, _ in pending)}")
            for bank, bad in results.items():
                self.state[(bank, row)] = self.CONFIRMED if bad else self.RECHECKED
            return
        assert sorted(results) == list(range(self.num_banks)), (
            f"first read of row {row} covers banks {sorted(results)}")
        for bank, bad in results.items():
            assert (bank, row) not in self.state, f"bank {bank} row {row} read twice in a sweep"
            self.state[(bank, row)] = self.SUSPECT if bad else self.CLEAN

    def refresh(self, bank, row):
        state = self.state.get((bank, row))
        assert state == self.CONFIRMED, f"refresh of bank {bank} row {row} in state {state}"
        self.state[(bank, row)] = self.REFRESHED
        self.refreshed.append((bank, row))

    def bank_pass(self):
        """Close a sweep and return the rows it refreshed."""
        missing = [(b, r) for b in range(self.num_banks) for r in range(self.bank_rows)
                   if (b, r) not in self.state]
        assert not missing, f"sweep ended with {len(missing)} rows unread, first {missing[:4]}"
        assert not self.suspects(), f"sweep ended with suspects {self.suspects()}"
        assert not self.waiting(), f"sweep ended with rows awaiting refresh {self.waiting()}"
        done = [key for key, state in self.state.items() if state == self.REFRESHED]
        self.sweeps.append(sorted(done))
        self.rechecks.append(sorted(key for key, state in self.state.items()
                                    if state == self.RECHECKED))
        self.state = {}
        return sorted(done)


class ShadowSweepModel:
    # Every aligned quad of the flat row space is asked for once per pass.

    def __init__(self, num_banks, bank_rows):
        self.bank_rows = bank_rows
        self.num_quads = num_banks * bank_rows // LANES
        self.seen = set()
        self.passes = 0

    def fix(self, bank, row):
        flat = bank * self.bank_rows + row
        assert flat % LANES == 0, f"fix slot bank {bank} row {row} is not a quad base"
        quad = flat // LANES
        assert quad < self.num_quads, f"fix quad {quad} out of range"
        assert quad not in self.seen, f"quad {quad} asked for twice in a pass"
        self.seen.add(quad)

        # The pass ends with the last quad asked for
        if len(self.seen) < self.num_quads:
            return False
        self.seen = set()
        self.passes += 1
        return True
