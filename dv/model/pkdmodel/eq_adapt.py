# =============================================================================
# eq_adapt.py : cycle model of the equalizer tap bank
# =============================================================================
from collections import defaultdict

import numpy as np

from .beat import MAX_TAPS, POLS, to_signed
from .mimo import CENTRE_TAP, centre_spike

# =============================================================================
# Request timing
# =============================================================================
WRITE_DELAY = 2
RESET_DELAY = 2
SHIFT_DELAY = 2
RELOAD_DELAY = 10
RELOAD_ENERGY_AT = 1
RELOAD_MIRROR_AT = 8
TAP_MIN = -32768
TAP_MAX = 32767


def negate(value):
    return TAP_MAX if value == TAP_MIN else -value


def window_mask(taps_count):
    half = (taps_count - 1) // 2
    keep = np.zeros(MAX_TAPS, dtype=bool)
    keep[CENTRE_TAP - half:CENTRE_TAP + half + 1] = True
    return keep


def decode_address(address):
    """Output, input and tap of a window address, or None when it is ignored."""
    tap = address & 0xF
    if tap == 15 or (address >> 6) & 0x3:
        return None
    return (address >> 5) & 1, (address >> 4) & 1, tap


def centroid(tap_i, tap_q):
    energy = []
    for tap in range(MAX_TAPS):
        total = 0
        for source in range(POLS):
            total += int(tap_i[0, source, tap]) ** 2 + int(tap_q[0, source, tap]) ** 2
        energy.append(total >> 10)
    total_energy = sum(energy)
    if total_energy == 0:
        return CENTRE_TAP
    weighted = sum(tap * value for tap, value in enumerate(energy))
    return sum(1 for index in range(14) if 2 * weighted >= (2 * index + 1) * total_energy)


def reload_row(tap_i, tap_q, centre):
    """Second row as the conjugate-reversed complement of the first, about centre."""
    new_i = np.zeros((POLS, MAX_TAPS), dtype=np.int64)
    new_q = np.zeros((POLS, MAX_TAPS), dtype=np.int64)
    for tap in range(MAX_TAPS):
        mirror = 2 * centre - tap
        if not 0 <= mirror < MAX_TAPS:
            continue
        # hyy = conj(hxx)
        new_i[1, tap] = tap_i[0, 0, mirror]
        new_q[1, tap] = negate(int(tap_q[0, 0, mirror]))
        # hyx = -conj(hxy)
        new_i[0, tap] = negate(int(tap_i[0, 1, mirror]))
        new_q[0, tap] = tap_q[0, 1, mirror]
    return new_i, new_q


def shift_row(row, symbols):
    shifted = np.zeros_like(row)
    for tap in range(MAX_TAPS):
        source = tap + 2 * symbols
        if 0 <= source < MAX_TAPS:
            shifted[..., tap] = row[..., source]
    return shifted


# =============================================================================
# Model
# =============================================================================
class TapBank:
    """Tap bus, taps_load and tap_rdata cycle by cycle for stamped requests."""

    def __init__(self, taps_count=15):
        self.tap_i, self.tap_q = centre_spike()
        self.cycle = 0
        self.events = defaultdict(list)
        self.history = {}
        self.loads = {}
        self.reads = {}
        self.read_request = {}
        self.count_at = {}
        self.taps_count = taps_count
        self.last_count = taps_count
        self.reload_energy = {}
        self.reload_mirror = {}
        self._pending = {}
        self.history[0] = (self.tap_i.copy(), self.tap_q.copy())
        self.loads[0] = 0

    # requests sampled in a cycle
    def tap_write(self, cycle, address, data):
        decoded = decode_address(address)
        if decoded is not None:
            real = to_signed(data, 16)
            imag = to_signed(data >> 16, 16)
            self.events[cycle + WRITE_DELAY].append(("write", decoded, real, imag))

    def tap_read(self, cycle, address):
        self.read_request[cycle] = address

    def bank_reset(self, cycle):
        self.events[cycle + RESET_DELAY].append(("reset",))

    def row_shift(self, cycle, symbols):
        self.events[cycle + SHIFT_DELAY].append(("shift", to_signed(symbols, 4)))

    def row_reload(self, cycle):
        self.events[cycle + RELOAD_DELAY].append(("reload", cycle))
        self.reload_energy[cycle + RELOAD_ENERGY_AT] = cycle
        self.reload_mirror[cycle + RELOAD_MIRROR_AT] = cycle

    def set_taps_count(self, cycle, taps_count):
        self.count_at[cycle] = taps_count

    def _count(self, cycle):
        chosen = self.taps_count
        for when in sorted(self.count_at):
            if when <= cycle:
                chosen = self.count_at[when]
        return chosen

    def advance(self, cycle):
        """Compute every cycle up to and including cycle."""
        while self.cycle < cycle:
            self.cycle += 1
            self._step(self.cycle)

    def _step(self, cycle):
        events = self.events.pop(cycle, [])
        kinds = [event[0] for event in events]
        tap_i = self.tap_i.copy()
        tap_q = self.tap_q.copy()
        changed = bool(events)

        if "reset" in kinds:
            tap_i, tap_q = centre_spike()
            for event in events:
                if event[0] == "reload":
                    self._pending.pop(event[1], None)
        else:
            reloads = [event for event in events if event[0] == "reload"]
            shifts = [event for event in events if event[0] == "shift"]
            if reloads:
                centre, row_i, row_q = self._pending.pop(reloads[-1][1])
                new_i, new_q = reload_row(row_i, row_q, centre)
                tap_i[1] = new_i
                tap_q[1] = new_q
            elif shifts:
                symbols = shifts[-1][1]
                tap_i[1] = shift_row(tap_i[1], symbols)
                tap_q[1] = shift_row(tap_q[1], symbols)
            for event in events:
                if event[0] == "write":
                    (output, source, tap), real, imag = event[1], event[2], event[3]
                    tap_i[output, source, tap] = real
                    tap_q[output, source, tap] = imag

        count = self._count(cycle - 1)
        previous_count = self._count(cycle - 2)
        keep = window_mask(count)
        tap_i[..., ~keep] = 0
        tap_q[..., ~keep] = 0
        if count != previous_count:
            changed = True

        self.tap_i, self.tap_q = tap_i, tap_q
        self.history[cycle] = (tap_i.copy(), tap_q.copy())
        self.loads[cycle] = int(changed)

        # reload snapshots read the bus as it stands in this cycle
        if cycle in self.reload_energy:
            request = self.reload_energy.pop(cycle)
            self._pending[request] = (centroid(tap_i, tap_q), None, None)
        if cycle in self.reload_mirror:
            request = self.reload_mirror.pop(cycle)
            centre = self._pending[request][0]
            self._pending[request] = (centre, tap_i.copy(), tap_q.copy())

        address = self.read_request.pop(cycle - 1, None)
        if address is not None:
            previous = self.history.get(cycle - 1)
            decoded = decode_address(address)
            if decoded is None or previous is None:
                self.reads[cycle] = 0 if decoded is None else None
            else:
                output, source, tap = decoded
                real = int(previous[0][output, source, tap]) & 0xFFFF
                imag = int(previous[1][output, source, tap]) & 0xFFFF
                self.reads[cycle] = real | (imag << 16)

    def bus(self, cycle):
        self.advance(cycle)
        return self.history[cycle]

    def taps_load(self, cycle):
        self.advance(cycle)
        return self.loads[cycle]

    def read_data(self, cycle):
        self.advance(cycle)
        return self.reads.get(cycle)
