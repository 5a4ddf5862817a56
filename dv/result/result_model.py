from dataclasses import dataclass

TBL_R4, TBL_R6, TBL_A4, TBL_A6 = range(4)
NUM_TABLES = 4
NEXT_HOP_W = 20
ACTION_W = 24
AD_DATA_W = 24
CNT_ID_W = 12
AD_W = CNT_ID_W + AD_DATA_W
TAG_W = 16
SEQ_W = 32
PKT_LEN_W = 14
WIN_SLOT_W = 12  # bank and row at the release size

# Cycles after the lookup's fields are valid at stage 5
WINNER_DELAY = 3
AD_DELAY = 5
EVENT_DELAY = 6
RESULT_DELAY = 11

META_FIELDS = [
    ("valid", 1),
    ("seq", SEQ_W),
    ("tag", TAG_W),
    ("route_en", 1),
    ("route_table", 2),
    ("acl_en", 1),
    ("acl_table", 2),
    ("default_next_hop", NEXT_HOP_W),
    ("default_action", ACTION_W),
    ("pkt_len", PKT_LEN_W),
]
META_W = sum(width for _, width in META_FIELDS)


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (values[name] & ((1 << width) - 1))
    return word


@dataclass
class Lookup:
    seq: int
    tag: int
    route_en: int
    route_table: int
    acl_en: int
    acl_table: int
    default_next_hop: int
    default_action: int
    pkt_len: int = 0
    route_win: int = 0
    acl_win: int = 0
    route_ad: int = 0
    acl_ad: int = 0
    route_err: int = 0
    acl_err: int = 0

    def meta_word(self):
        values = dict(self.__dict__, valid=1)
        return pack(META_FIELDS, values)

    def result(self):
        route_hit = self.route_en and self.route_win
        acl_hit = self.acl_en and self.acl_win
        route_error = route_hit and self.route_err
        acl_error = acl_hit and self.acl_err
        if route_error:
            next_hop = 0
        elif route_hit:
            next_hop = self.route_ad & ((1 << NEXT_HOP_W) - 1)
        else:
            next_hop = self.default_next_hop
        if acl_error:
            action = 0
        elif acl_hit:
            action = self.acl_ad & ((1 << ACTION_W) - 1)
        else:
            action = self.default_action
        return (
            (int(bool(acl_error)) << 63)
            | (int(bool(route_error)) << 62)
            | (int(bool(acl_hit)) << 61)
            | (int(bool(route_hit)) << 60)
            | (action << 36)
            | (next_hop << 16)
            | self.tag
        )

    def counted_ids(self):
        """Counter ids of the route and ACL winners, None for a side that
        counts nothing."""
        ids = []
        for enabled, win, err, ad in (
            (self.route_en, self.route_win, self.route_err, self.route_ad),
            (self.acl_en, self.acl_win, self.acl_err, self.acl_ad),
        ):
            counted = enabled and win and not err
            ids.append((ad >> AD_DATA_W) & ((1 << CNT_ID_W) - 1) if counted else None)
        return ids

    def user(self):
        route_id, acl_id = self.counted_ids()
        return ((acl_id or 0) << CNT_ID_W) | (route_id or 0)

    def stats_update(self):
        """Fields of stats_upd_t: valid, seq, win, id, len."""
        route_id, acl_id = self.counted_ids()
        win = int(route_id is not None) | (int(acl_id is not None) << 1)
        return dict(
            valid=1,
            seq=self.seq,
            win=win,
            id=((acl_id or 0) << CNT_ID_W) | (route_id or 0),
            len=self.pkt_len,
        )

    def events(self):
        lookups = 0
        hits = 0
        if self.route_en:
            lookups |= 1 << self.route_table
            if self.route_win:
                hits |= 1 << self.route_table
        if self.acl_en:
            lookups |= 1 << self.acl_table
            if self.acl_win:
                hits |= 1 << self.acl_table
        return lookups, hits


STATS_FIELDS = [
    ("valid", 1),
    ("seq", SEQ_W),
    ("win", 2),
    ("id", 2 * CNT_ID_W),
    ("len", PKT_LEN_W),
]


def unpack(fields, word):
    values = {}
    for name, width in reversed(fields):
        values[name] = word & ((1 << width) - 1)
        word >>= width
    return values
