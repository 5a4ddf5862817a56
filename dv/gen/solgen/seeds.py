import os
import random

# SIM_SEED reaches a run as the simulator's random seed variable
RUN_SEED_VARIABLE = "COCOTB_RANDOM_SEED"
DEFAULT_RUN_SEED = 1


def run_seed():
    """The run seed of make's SIM_SEED, 1 when the run was not given one."""
    return int(os.environ.get(RUN_SEED_VARIABLE, DEFAULT_RUN_SEED))


def stimulus_seed(base):
    """A test's stimulus seed: its own seed under the default run seed, and a seed mixed from both otherwise."""
    seed = run_seed()
    if seed == DEFAULT_RUN_SEED:
        return base
    return random.Random(f"{base}:{seed}").getrandbits(32)
