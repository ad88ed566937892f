# =============================================================================
# slips.py : cycle slips from decisions against transmitted symbols
# =============================================================================
from dataclasses import dataclass, field

import numpy as np

QUARTER_TURNS = np.array([1.0, 1j, -1.0, -1j])


@dataclass
class Slip:
    symbol: int
    before: int
    after: int


@dataclass
class SlipReport:
    window: int
    hold: int
    rotations: np.ndarray
    matches: np.ndarray
    slips: list = field(default_factory=list)

    @property
    def windows(self):
        return len(self.rotations)

    @property
    def rotated_windows(self):
        """Windows whose best rotation differs from the one in force there."""
        return int(np.count_nonzero(self.rotations != self.settled))

    @property
    def settled(self):
        states = np.zeros(self.windows, dtype=int)
        current = self.rotations[0] if self.windows else 0
        slip_at = {slip.symbol // self.window: slip.after for slip in self.slips}
        for index in range(self.windows):
            current = slip_at.get(index, current)
            states[index] = current
        return states

    def summary(self):
        worst = self.matches.min() if self.windows else 0.0
        return (f"{self.windows} windows of {self.window} symbols, {len(self.slips)} slips, "
                f"{self.rotated_windows} windows off the settled rotation, "
                f"fewest matches in a window {worst:.2f}")


# =============================================================================
# Rotation per window
# =============================================================================
def window_rotations(decided, sent, window, spacing):
    """Best quarter turn k of each window and the fraction of symbols it matches.

    decided and sent are constellation points in the same order, and a symbol
    matches when decided·j^k lies within half a level spacing of the sent one.
    """
    count = min(len(decided), len(sent)) // window * window
    decided = np.asarray(decided[:count]).reshape(-1, window)
    sent = np.asarray(sent[:count]).reshape(-1, window)
    hits = np.empty((decided.shape[0], 4))
    for turn, factor in enumerate(QUARTER_TURNS):
        hits[:, turn] = np.count_nonzero(np.abs(decided * factor - sent) < spacing / 2.0, axis=1)
    rotations = np.argmax(hits, axis=1)
    return rotations, hits[np.arange(len(rotations)), rotations] / window


def find_slips(decided, sent, spacing, window=64, hold=3):
    """Slips where the best rotation changes and keeps the new value for hold windows.

    A change that is undone sooner is a rotated excursion and is counted in
    rotated_windows, not as a slip.
    """
    rotations, matches = window_rotations(decided, sent, window, spacing)
    report = SlipReport(window, hold, rotations, matches)
    if not len(rotations):
        return report
    current = rotations[0]
    for index in range(1, len(rotations)):
        candidate = rotations[index]
        if candidate == current:
            continue
        run = rotations[index:index + hold]
        if len(run) == hold and np.all(run == candidate):
            report.slips.append(Slip(index * window, int(current), int(candidate)))
            current = candidate
    return report
