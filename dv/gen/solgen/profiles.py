from solmodel import PortRange, Profile

# Header layout used by the testbench parser model
VRF_OFFSET = 0
ADDR_OFFSET = 2
SRC_PORT_OFFSET = 18
DST_PORT_OFFSET = 20

ZERO = 37
PROFILE_NUMBER = 36
RANGE_SELECTORS = (32, 33, 34, 35)

A4_SELECTORS = [36, 26, 2, 3, 4, 5, 22, 23, 24, 25, 32, 33, 34, 35, 18, 19, 20, 21, 27, 28]
A6_SELECTORS = (
    [36, 26]
    + list(range(2, 18))
    + [22, 23, 24, 25, 32, 33, 34, 35, 18, 19, 20, 21, 27, 28, 29, 30, 31, 0, 1, ZERO, ZERO, ZERO]
)

# Table pairs by profile number: (route table or None, ACL table or None)
STANDARD_PAIRS = {
    0: ("R4", "A4"),
    1: ("R6", "A6"),
    2: ("R4", None),
    3: (None, "A4"),
    4: ("R6", "A4"),
    5: ("R4", "A6"),
    6: (None, None),
    7: (None, "A6"),
}


def standard_profile(number):
    route, acl = STANDARD_PAIRS[number]
    acl_v6 = acl == "A6"
    selectors = A6_SELECTORS if acl_v6 else A4_SELECTORS + [ZERO] * 20
    return Profile(
        route_en=route is not None,
        route_v6=route == "R6",
        acl_en=acl is not None,
        acl_v6=acl_v6,
        vrf_offset=VRF_OFFSET,
        addr_offset=ADDR_OFFSET,
        src_port_offset=SRC_PORT_OFFSET,
        dst_port_offset=DST_PORT_OFFSET,
        default_next_hop=0xD0000 | number,
        default_action=0xDA0000 | number,
        acl_byte_sel=list(selectors),
    )


def standard_profiles():
    return {number: standard_profile(number) for number in STANDARD_PAIRS}


STANDARD_RANGES = [
    (0, 1023),
    (1024, 65535),
    (80, 80),
    (443, 443),
    (0, 0),
    (65535, 65535),
    (5, 4),
    (1000, 2000),
    (53, 53),
    (8000, 8099),
    (49152, 65535),
    (22, 23),
    (0, 65535),
    (30000, 29999),
    (161, 162),
    (6000, 6063),
]


def standard_ranges():
    """Source comparators 0 to 15, then destination comparators in reverse order."""
    source = [PortRange(lo, hi) for lo, hi in STANDARD_RANGES]
    destination = [PortRange(lo, hi) for lo, hi in reversed(STANDARD_RANGES)]
    return source + destination
