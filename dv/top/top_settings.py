# =============================================================================
# top_settings.py : channel and register values of the top-level tests
# =============================================================================
import os
from pathlib import Path

import numpy as np

from pkdmodel import channel, freq
from pkdmodel.accuracy import n0_register as n0_at  # noqa: F401
from pkdmodel.accuracy import pn_var_register as pn_var_at  # noqa: F401

CENTRE_TAP = 7
TAP_ONE = 16384

# FREQ_CTRL fields
ACQUIRE = freq.CTRL_ACQUIRE
LOOP = freq.CTRL_LOOP
ALIAS = freq.CTRL_ALIAS
STEP_ALIAS = freq.CTRL_STEP_ALIAS
STEP_DOWN = freq.CTRL_STEP_DOWN
ALIAS_LENGTH_SHIFT = 8
ALIAS_THRESHOLD_SHIFT = 12
# An alias average of 4,096 symbols at every LANES
ALIAS_SYMBOLS_LOG2 = 12
ALIAS_THRESHOLD = 2

# A step of 2^24 is one turn per symbol.
TURN = 2**24


# =============================================================================
# Channel
# =============================================================================
def rotation(angle, retardance):
    """Jones matrix of a fixed polarization rotation."""
    return np.array([
        [np.cos(angle), -np.sin(angle) * np.exp(-1j * retardance)],
        [np.sin(angle) * np.exp(1j * retardance), np.cos(angle)],
    ])


async def load_inverse(test, jones):
    """Centre taps that undo a rotation, written through the test's tap window."""
    inverse = jones.conj().T
    for output in range(2):
        for source in range(2):
            value = inverse[output, source] * TAP_ONE
            await test.write_tap(output, source, CENTRE_TAP, int(round(value.real)), int(round(value.imag)))


# =============================================================================
# Register fields
# =============================================================================
def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sync_status(word):
    return {"state": word & 0x3, "hypothesis": (word >> 4) & 0x3, "lock_gen": (word >> 16) & 0x7}


def freq_ctrl_word(enables, lanes):
    """FREQ_CTRL with the given enable and step bits, the alias average and its threshold."""
    length = ALIAS_SYMBOLS_LOG2 - (lanes.bit_length() - 1)
    return enables | (length << ALIAS_LENGTH_SHIFT) | (ALIAS_THRESHOLD << ALIAS_THRESHOLD_SHIFT)


def step_of(offset_hz):
    """NCO step of a carrier offset."""
    return offset_hz / channel.BAUD * TURN


def wrapped_error(step, target):
    """Step less the target, wrapped to half a turn."""
    return (step - target + TURN / 2) % TURN - TURN / 2


# =============================================================================
# Results
# =============================================================================
def results_dir():
    """The run's own test folder, where results.xml is written."""
    results = os.environ.get("COCOTB_RESULTS_FILE")
    return Path(results).resolve().parent if results else Path.cwd()
