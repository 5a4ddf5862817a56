from .headers import HeaderBuilder, set_byte, set_field
from .profiles import standard_profile, standard_profiles, standard_ranges, STANDARD_PAIRS
from .raw import RawTables, SlotEntry, prefix_mask, prefix_value
from .acl import AclRule, AclRules, key_layout
from .routes import CHAIN_WEIGHTS, MAX_CHAIN, RouteTable, route_query
from .seeds import run_seed, stimulus_seed
