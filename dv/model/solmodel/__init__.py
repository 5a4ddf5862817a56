from .banks import DOWN, UP, Placement, Splice, splice
from .commands import (
    Command,
    Completion,
    acl_delete,
    acl_insert,
    bank_move,
    data_beats,
    entry_bits,
    from_bytes,
    hit_query,
    hit_query_rule,
    route_delete,
    route_insert,
    slot_write,
    table_mode,
    to_bytes,
)
from .keys import Profile, PortRange, acl_key, header_field, range_bits, route_key, table_key
from .model import (
    OKAY,
    SLVERR,
    REFRESH_BOUND,
    Answer,
    ModelError,
    RegExpect,
    Route,
    TcamModel,
    result_word,
)
from .routes import (
    ADDRESS_BITS,
    ChainForest,
    RouteKey,
    decode_route,
    make_key,
    route_mask,
    route_value,
)
from .spec import (
    BUILDS,
    COMPACT,
    LAYOUT,
    LOOKUP_LATENCY,
    RELEASE,
    ROWS_PER_ENTRY,
    Cause,
    Config,
    Opcode,
    Reason,
    Reg,
    Status,
    Table,
)
