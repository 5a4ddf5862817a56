BANK_ROWS = 256
BANK_W = 4
ROW_W = 8
AD_W = 24
SLOT_W = BANK_W + ROW_W


def pack_slot(bank, row):
    return (bank << ROW_W) | row


def pack_winner(hit, bank, row):
    return (int(hit) << SLOT_W) | pack_slot(bank, row)


def pack_write(en, bank, row, data, poison, flips):
    return ((int(en) << (SLOT_W + AD_W + 3)) | (pack_slot(bank, row) << (AD_W + 3)) | (data << 3)
            | (int(poison) << 2) | flips)


class Outcome:
    """What one lookup side shows at stage 10."""

    def __init__(self, hit, slot=None, data=None, flips=0, poison=False):
        self.hit = hit
        self.slot = slot
        self.data = data
        self.uncorrectable = hit and flips >= 2
        self.poisoned = hit and poison and not self.uncorrectable
        self.corrected = hit and flips == 1 and not self.poisoned

    @property
    def failed(self):
        """Counted, captured and requested for refresh"""
        return self.corrected or self.uncorrectable

    @property
    def error(self):
        """The result error flag, with the data field of no meaning"""
        return self.uncorrectable or self.poisoned


class AdramModel:
    """Stored words by slot. A lookup sees the write of its own cycle, and
    its outcome shows at the stage-10 outputs two cycles later."""

    def __init__(self):
        self.words = {}
        self.err_slot = 0

    def write(self, slot, data, flips, poison=False):
        self.words[slot] = (data, flips, poison)

    def cycle(self, write, lookups):
        """write: None or (slot, data, flips, poison); lookups: per side None
        or slot. Returns the per-side outcomes."""
        if write is not None:
            self.write(*write)
        outcomes = []
        for slot in lookups:
            if slot is None:
                outcomes.append(Outcome(False))
            else:
                data, flips, poison = self.words[slot]
                outcomes.append(Outcome(True, slot, data, flips, poison))
        return outcomes

    def capture(self, outcomes):
        """Error capture at stage 10: the last failing slot, route first."""
        for outcome in outcomes:
            if outcome.failed:
                self.err_slot = outcome.slot
                break


REFRESH_PLACES = 4


class RefreshQueue:
    """The refresh queue at one edge: the requests are decided against the
    places as they stood before the edge, the head the writer takes at that
    edge included, and the place it frees is offered from the next edge on."""

    def __init__(self):
        self.places = []
        self.merged = 0
        self.dropped = 0

    @property
    def head(self):
        return self.places[0] if self.places else None

    def edge(self, requests, ready):
        """requests: slots in request order (route first), None for no
        request. Returns the slot taken by the writer or None, and the
        number of requests dropped at this edge."""
        waiting = list(self.places)
        added = []
        drops = 0
        for slot in requests:
            if slot is None:
                continue
            if slot in waiting:
                self.merged += 1
            elif len(waiting) + len(added) < REFRESH_PLACES:
                added.append(slot)
            else:
                drops += 1
        taken = None
        if ready and waiting:
            taken = waiting.pop(0)
        self.places = waiting + added
        self.dropped += drops
        return taken, drops
