# =============================================================================
# test_eq.py : equalizer filter and tap bank against the model
# =============================================================================
import sys
from pathlib import Path

import numpy as np
import pyuvm
from pyuvm import ConfigDB

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from eq_agents import OUTPUT_DELAY, CycleItem, EqBenchTest, EqScoreboardBase, tap_address, tap_word  # noqa: E402
from pkdmodel import beat  # noqa: E402
from pkdmodel.eq_adapt import TapBank, window_mask  # noqa: E402
from pkdmodel.mimo import MimoEq  # noqa: E402


# =============================================================================
# Stimulus
# =============================================================================
def random_half_beat(rng, lanes, head_lane, amplitude=511):
    counts = (14, 15, 16) if lanes == 16 else (3, 4)
    count = int(rng.choice(counts))
    lane_valid = beat.lane_run(head_lane, count, lanes)
    shape = (beat.POLS, lanes, 2)
    real = rng.integers(-amplitude - 1, amplitude + 1, shape)
    imag = rng.integers(-amplitude - 1, amplitude + 1, shape)
    keep = np.array([(lane_valid >> lane) & 1 for lane in range(lanes)], dtype=bool)
    real[:, ~keep, :] = 0
    imag[:, ~keep, :] = 0
    return beat.HalfBeat(real, imag, lane_valid, head_lane), (head_lane + count) % lanes


def random_tap_word(rng, scale):
    real = int(np.clip(rng.normal(0, scale), -32768, 32767))
    imag = int(np.clip(rng.normal(0, scale), -32768, 32767))
    return tap_word(real, imag)


# =============================================================================
# Scoreboard
# =============================================================================
class EqScoreboard(EqScoreboardBase):
    def build_phase(self):
        super().build_phase()
        self.compared_beats = 0
        self.compared_cycles = 0

    def evaluate(self, plan, taps_count):
        bank = TapBank(taps_count)
        for item in plan:
            if item.tap_write is not None:
                bank.tap_write(item.cycle, *item.tap_write)
            if item.tap_read is not None:
                bank.tap_read(item.cycle, item.tap_read)
            if item.row_shift is not None:
                bank.row_shift(item.cycle, item.row_shift)
            if item.row_reload:
                bank.row_reload(item.cycle)
            if item.bank_reset:
                bank.bank_reset(item.cycle)
            if item.taps_count is not None:
                bank.set_taps_count(item.cycle, item.taps_count)

        last_cycle = max(self.samples)
        for cycle in range(1, last_cycle + 1):
            sample = self.samples.get(cycle)
            if sample is None:
                self.error(f"cycle {cycle} was not sampled")
                continue
            self.compare_taps(cycle, sample, bank)
            self.compared_cycles += 1

        # each beat uses the bus of the latest load at or before its own cycle
        model = MimoEq(self.lanes)
        loaded_at = 0
        expected = {}
        for item in plan:
            if item.half_beat is None:
                continue
            for cycle in range(loaded_at + 1, item.cycle + 1):
                if bank.taps_load(cycle):
                    model.load(*bank.bus(cycle))
            loaded_at = item.cycle
            expected[item.cycle + OUTPUT_DELAY] = model.step(item.half_beat)
        self.compared_beats += self.compare_beats(expected, last_cycle)

    def check_phase(self):
        test = ConfigDB().get(self, "", "TEST")
        self.evaluate(test.plan, test.taps_count)
        self.logger.info(f"compared {self.compared_cycles} cycles and {self.compared_beats} beats, "
                         f"{len(self.errors)} mismatches")
        assert self.compared_cycles > 0 and not self.errors, f"{len(self.errors)} mismatches"


# =============================================================================
# Base test
# =============================================================================
class EqBaseTest(EqBenchTest):
    scoreboard_class = EqScoreboard

    def build_phase(self):
        super().build_phase()
        self.head_lane = 0

    def beats(self, count, gap_probability=0.0, **extra):
        for _ in range(count):
            if gap_probability and self.rng.random() < gap_probability:
                self.plan.append(CycleItem())
            half_beat, self.head_lane = random_half_beat(self.rng, self.lanes, self.head_lane)
            self.plan.append(CycleItem(half_beat=half_beat, **extra))

    def write_random_taps(self, scale=3000, spacing=1):
        keep = window_mask(self.taps_count)
        for output in range(2):
            for source in range(2):
                for tap in range(15):
                    if not keep[tap]:
                        continue
                    word = random_tap_word(self.rng, scale)
                    self.plan.append(CycleItem(tap_write=(tap_address(output, source, tap), word)))
                    self.idle(spacing - 1)


# =============================================================================
# Tests
# =============================================================================
class RandomTapsBase(EqBaseTest):
    def build_plan(self):
        self.idle(4)
        self.write_random_taps()
        self.idle(4)
        self.read_all_taps()
        self.beats(60, gap_probability=0.2)
        self.beats(60)


@pyuvm.test()
class RandomTaps3(RandomTapsBase):
    seed = 3
    taps_count = 3


@pyuvm.test()
class RandomTaps9(RandomTapsBase):
    seed = 9
    taps_count = 9


@pyuvm.test()
class RandomTaps15(RandomTapsBase):
    seed = 15
    taps_count = 15


@pyuvm.test()
class ResetTapsPassThrough(EqBaseTest):
    """Centre spike out of reset: the earlier half, three symbols late, times 4."""

    seed = 21

    def build_plan(self):
        self.idle(2)
        self.read_all_taps()
        self.beats(40, gap_probability=0.3)


@pyuvm.test()
class TapWriteBetweenBeats(EqBaseTest):
    """Tap writes in a continuous stream, each landing between two beats."""

    seed = 31

    def build_plan(self):
        self.idle(4)
        self.write_random_taps(scale=2000)
        self.beats(20)
        keep = np.flatnonzero(window_mask(self.taps_count))
        for _ in range(40):
            tap = int(self.rng.choice(keep))
            address = tap_address(int(self.rng.integers(2)), int(self.rng.integers(2)), tap)
            word = random_tap_word(self.rng, 4000)
            self.beats(int(self.rng.integers(0, 3)))
            half_beat, self.head_lane = random_half_beat(self.rng, self.lanes, self.head_lane)
            self.plan.append(CycleItem(half_beat=half_beat, tap_write=(address, word)))
        self.beats(20)


@pyuvm.test()
class SecondRowShift(EqBaseTest):
    """Shifts of the second row by every legal symbol count, read back and filtered."""

    seed = 41

    def build_plan(self):
        self.idle(4)
        for symbols in (1, -1, 3, -3, 7, -8, 0, 2):
            self.write_random_taps(scale=2500)
            self.idle(3)
            self.plan.append(CycleItem(row_shift=symbols))
            self.idle(3)
            self.read_all_taps()
            self.beats(12)


@pyuvm.test()
class SecondRowReload(EqBaseTest):
    """Reload about the centroid, including a centroid off the centre and a zero row."""

    seed = 51

    def off_centre_row(self, centre):
        for source in range(2):
            for tap in range(15):
                word = 0
                if abs(tap - centre) <= 1:
                    word = random_tap_word(self.rng, 9000)
                self.plan.append(CycleItem(tap_write=(tap_address(0, source, tap), word)))

    def build_plan(self):
        self.idle(4)
        for round_index in range(4):
            self.write_random_taps(scale=3000)
            self.idle(3)
            self.plan.append(CycleItem(row_reload=True))
            self.idle(12)
            self.read_all_taps()
            self.beats(10)
        for centre in (3, 11, 5):
            self.off_centre_row(centre)
            self.idle(3)
            self.plan.append(CycleItem(row_reload=True))
            self.idle(12)
            self.read_all_taps()
        # first row all zero, so the centroid defaults to the centre tap
        for source in range(2):
            for tap in range(15):
                self.plan.append(CycleItem(tap_write=(tap_address(0, source, tap), 0)))
        self.idle(3)
        self.plan.append(CycleItem(row_reload=True))
        self.idle(12)
        self.read_all_taps()
        # reloads requested in consecutive cycles
        self.write_random_taps(scale=3000)
        self.idle(3)
        for _ in range(3):
            self.plan.append(CycleItem(row_reload=True))
        self.idle(12)
        self.beats(10)


@pyuvm.test()
class SaturatedNegation(EqBaseTest):
    """A reload of -32768 taps, which negate to 32767."""

    seed = 61

    def build_plan(self):
        self.idle(4)
        corner = (0x8000) | (0x8000 << 16)
        for source in range(2):
            for tap in range(15):
                word = corner if tap == 7 else 0
                self.plan.append(CycleItem(tap_write=(tap_address(0, source, tap), word)))
        self.idle(3)
        self.plan.append(CycleItem(row_reload=True))
        self.idle(12)
        self.read_all_taps()
        self.beats(12)


@pyuvm.test()
class BankResetAndIgnoredAddresses(EqBaseTest):
    seed = 71
    taps_count = 9

    def build_plan(self):
        self.idle(4)
        self.write_random_taps(scale=3000)
        self.idle(3)
        # tap 15 and a nonzero upper field are ignored and read as zero
        for address in (0x0F, 0x1F, 0x2F, 0x47, 0x87, 0xC0):
            self.plan.append(CycleItem(tap_write=(address, 0x12345678)))
            self.plan.append(CycleItem(tap_read=address))
            self.idle(2)
        # writes outside the 9-tap window are stored and masked to zero
        for tap in (0, 1, 2, 12, 13, 14):
            self.plan.append(CycleItem(tap_write=(tap_address(1, 0, tap), 0x00400040)))
        self.idle(3)
        self.read_all_taps()
        self.beats(10)
        self.plan.append(CycleItem(bank_reset=True))
        self.idle(3)
        self.read_all_taps()
        self.beats(10)


@pyuvm.test()
class CollidingRequests(EqBaseTest):
    """Requests whose results meet in one cycle, resolved by the stated priority."""

    seed = 81

    def build_plan(self):
        self.idle(4)
        self.write_random_taps(scale=3000)
        self.idle(3)
        # a shift and a tap write of the second row in one cycle: the write is kept
        self.plan.append(CycleItem(row_shift=1, tap_write=(tap_address(1, 1, 6), 0x01230456)))
        self.idle(3)
        self.read_all_taps()
        # a reload result and a shift in one cycle: the reload wins
        self.plan.append(CycleItem(row_reload=True))
        self.idle(7)
        self.plan.append(CycleItem(row_shift=2))
        self.idle(4)
        self.read_all_taps()
        # a bank reset and a tap write in one cycle: the write is lost
        self.plan.append(CycleItem(bank_reset=True, tap_write=(tap_address(0, 0, 7), 0x00001000)))
        self.idle(3)
        self.read_all_taps()
        # a reload result in the cycle of a bank reset result is dropped
        self.write_random_taps(scale=3000)
        self.idle(3)
        self.plan.append(CycleItem(row_reload=True))
        self.idle(7)
        self.plan.append(CycleItem(bank_reset=True))
        self.idle(4)
        self.read_all_taps()
        self.beats(10)


@pyuvm.test()
class TapCountChange(EqBaseTest):
    """A smaller tap count clears the outer taps one cycle later, with a load."""

    seed = 91

    def build_plan(self):
        self.idle(4)
        self.write_random_taps(scale=3000)
        self.idle(3)
        self.beats(8)
        for taps_count in (11, 5, 3, 15):
            self.plan.append(CycleItem(taps_count=taps_count))
            self.beats(4)
            self.read_all_taps()
            self.write_random_taps(scale=3000)
            self.beats(6)


@pyuvm.test()
class ReloadSmallEnergies(EqBaseTest):
    """Reloads whose first-row energies total one, and total zero from taps that are not zero."""

    seed = 101

    def small_row(self, strong_tap):
        # 32 + 0j has the energy 1024 / 2^10 = 1, and every other tap rounds to 0
        for tap in range(15):
            word = 32 if tap == strong_tap else (17 + tap) | (3 << 16)
            self.plan.append(CycleItem(tap_write=(tap_address(0, 0, tap), word)))
            self.plan.append(CycleItem(tap_write=(tap_address(0, 1, tap), 0)))

    def build_plan(self):
        self.idle(4)
        for strong_tap in (3, 12, None):
            self.small_row(strong_tap)
            self.idle(3)
            self.plan.append(CycleItem(row_reload=True))
            self.idle(12)
            self.read_all_taps()
            self.beats(6)
