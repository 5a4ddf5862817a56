import os

import test_cao

# SIXTEEN-BANK CASES
# The other cases reach the same commands, pool moves and trie shapes in the
# layout build (cao_layout), so CI runs only these, on sixteen banks of the
# compact build. A run with SOL_REGRESS=1 takes every case of test_cao.
RELEASE_CASES = [
    "test_renumber",         # spare banks join a table while the other one holds routes
    "test_drop",             # a dropped table's bank joins R6 at the same pulse
    "test_latency_full",     # commit latency bound at 95% of the entries of a release bank
    "test_deep_trie",        # R6 chain nested to every other length, deeper than a layout bank holds
]

if os.environ.get("SOL_REGRESS") == "1":
    RELEASE_CASES = [name for name in vars(test_cao) if name.startswith("test_")]

globals().update({name: getattr(test_cao, name) for name in RELEASE_CASES})
