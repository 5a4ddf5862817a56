BANK_ROWS = 256
BANK_W = 4
ROW_W = 8
AD_W = 36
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
    edge included, and the place it frees is offered from the next edge on.
    Each place keeps whether a lookup saw its word uncorrectable."""

    def __init__(self):
        self.places = []
        self.poison = []
        self.merged = 0
        self.poison_merges = 0
        self.head_merges = 0
        self.dropped = 0

    @property
    def head(self):
        return self.places[0] if self.places else None

    @property
    def head_poison(self):
        return self.poison[0] if self.poison else None

    def edge(self, requests, ready):
        """requests: (slot, uncorrectable) in request order (route first),
        None for no request. Returns the slot taken by the writer or None,
        and the number of requests dropped at this edge."""
        waiting = list(self.places)
        poison = list(self.poison)
        taking = bool(ready and waiting)
        added = []
        drops = 0
        for request in requests:
            if request is None:
                continue
            slot, uncorrectable = request
            if slot in waiting:
                self.merged += 1
                place = waiting.index(slot)

                # The head taken at this edge leaves with the flag it was offered with
                if place == 0 and taking:
                    self.head_merges += 1
                elif uncorrectable and not poison[place]:
                    poison[place] = True
                    self.poison_merges += 1
            elif len(waiting) + len(added) < REFRESH_PLACES:
                added.append((slot, uncorrectable))
            else:
                drops += 1
        taken = None
        if taking:
            taken = waiting.pop(0)
            poison.pop(0)
        self.places = waiting + [slot for slot, _ in added]
        self.poison = poison + [uncorrectable for _, uncorrectable in added]
        self.dropped += drops
        return taken, drops
