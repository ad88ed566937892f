# =============================================================================
# test_eq.py : equalizer filter and tap bank against the model
# =============================================================================
import sys
from pathlib import Path

import cocotb
import numpy as np
import pyuvm
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from pyuvm import ConfigDB, uvm_env, uvm_sequencer, uvm_subscriber, uvm_test

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from eq_agents import CycleItem, EqDriver, EqMonitor, PlanSequence, tap_address  # noqa: E402
from pkdmodel import beat  # noqa: E402
from pkdmodel.eq_adapt import TapBank, window_mask  # noqa: E402
from pkdmodel.mimo import MimoEq  # noqa: E402

CLOCK_NS = 3.0
OUTPUT_DELAY = 7
RESET_CYCLES = 5
MAX_REPORTED = 10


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
    return (real & 0xFFFF) | ((imag & 0xFFFF) << 16)


# =============================================================================
# Scoreboard
# =============================================================================
class EqScoreboard(uvm_subscriber):
    def build_phase(self):
        super().build_phase()
        self.lanes = ConfigDB().get(self, "", "LANES")
        self.samples = {}
        self.errors = []
        self.compared_beats = 0
        self.compared_cycles = 0

    def write(self, sample):
        self.samples[sample["cycle"]] = sample

    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= MAX_REPORTED:
            self.logger.error(text)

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
            tap_i, tap_q = bank.bus(cycle)
            if sample["taps"] != beat.pack_taps(tap_i, tap_q):
                got_i, got_q = beat.unpack_taps(sample["taps"])
                where = np.argwhere((got_i != tap_i) | (got_q != tap_q))
                self.error(f"cycle {cycle}: tap bus differs at [output, input, tap] {where[:4].tolist()}")
            if sample["taps_load"] != bank.taps_load(cycle):
                self.error(f"cycle {cycle}: taps_load {sample['taps_load']}, model {bank.taps_load(cycle)}")
            expected_read = bank.read_data(cycle)
            if expected_read is not None and sample["tap_rdata"] != expected_read:
                self.error(f"cycle {cycle}: tap_rdata {sample['tap_rdata']:#010x}, model {expected_read:#010x}")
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

        for cycle in range(1, last_cycle + 1):
            sample = self.samples[cycle]
            want = expected.get(cycle)
            if want is None:
                if sample["m_valid"]:
                    self.error(f"cycle {cycle}: m_valid without a beat")
                continue
            if not sample["m_valid"]:
                self.error(f"cycle {cycle}: beat missing at m_valid")
                continue
            if sample["m_lane_valid"] != want.lane_valid or sample["m_head_lane"] != want.head_lane:
                self.error(f"cycle {cycle}: lanes {sample['m_lane_valid']:#06x}/{sample['m_head_lane']}, "
                           f"model {want.lane_valid:#06x}/{want.head_lane}")
            got = beat.SymBeat.unpack(sample["m_data"], lanes=self.lanes)
            if not (np.array_equal(got.i, want.i) and np.array_equal(got.q, want.q)):
                where = np.argwhere((got.i != want.i) | (got.q != want.q))
                self.error(f"cycle {cycle}: symbols differ at [pol, lane] {where[:4].tolist()}")
            self.compared_beats += 1
        pending = [cycle for cycle in expected if cycle > last_cycle]
        if pending:
            self.error(f"{len(pending)} beats still expected after the last sampled cycle")

    def check_phase(self):
        test = ConfigDB().get(self, "", "TEST")
        self.evaluate(test.plan, test.taps_count)
        self.logger.info(f"compared {self.compared_cycles} cycles and {self.compared_beats} beats, "
                         f"{len(self.errors)} mismatches")
        assert self.compared_cycles > 0 and not self.errors, f"{len(self.errors)} mismatches"


# =============================================================================
# Environment
# =============================================================================
class EqEnv(uvm_env):
    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = EqDriver("driver", self)
        self.monitor = EqMonitor("monitor", self)
        self.scoreboard = EqScoreboard("scoreboard", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)
        self.monitor.port.connect(self.scoreboard.analysis_export)


class EqBaseTest(uvm_test):
    seed = 1
    taps_count = 15

    def build_phase(self):
        self.dut = cocotb.top
        self.lanes = len(self.dut.s_data) // 80
        self.rng = np.random.default_rng(self.seed)
        ConfigDB().set(None, "*", "DUT", self.dut)
        ConfigDB().set(None, "*", "LANES", self.lanes)
        ConfigDB().set(None, "*", "COUNTER", [0])
        ConfigDB().set(None, "*", "TEST", self)
        ConfigDB().set(None, "*", "FORMAT", beat.Settings().format)
        self.env = EqEnv("env", self)
        self.head_lane = 0
        self.plan = []

    def settings(self):
        return beat.Settings(eq_taps=self.taps_count).with_recip()

    async def reset(self):
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        dut.aresetn.value = 0
        dut.s_valid.value = 0
        dut.s_lane_valid.value = 0
        dut.s_head_lane.value = 0
        dut.s_data.value = 0
        dut.cfg_active.value = self.settings().pack()
        dut.tap_addr.value = 0
        dut.tap_wdata.value = 0
        dut.tap_write.value = 0
        dut.row_shift.value = 0
        dut.row_shift_symbols.value = 0
        dut.row_reload.value = 0
        dut.bank_reset.value = 0
        # adaptation frozen in MANUAL, as after presetn
        dut.seq_state.value = 7
        dut.seq_restart.value = 0
        dut.eq_ctrl.value = 0
        dut.eq_step.value = 0x02090504
        dut.eq_block.value = 15
        dut.eq_sing.value = 0x8083
        dut.eq_dd_track.value = 8
        dut.eq_dd_settle.value = 10
        dut.sync_same_training.value = 0
        dut.dd_valid.value = 0
        dut.dd_pilot.value = 0
        dut.dd_error.value = 0
        dut.dd_regressor.value = 0
        dut.st_valid.value = 0
        dut.st_tag.value = 0
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk)
        dut.aresetn.value = 1

    def idle(self, count=1):
        for _ in range(count):
            self.plan.append(CycleItem())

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

    def read_all_taps(self):
        for output in range(2):
            for source in range(2):
                for tap in range(16):
                    self.plan.append(CycleItem(tap_read=tap_address(output, source, tap)))

    def build_plan(self):
        raise NotImplementedError

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        self.build_plan()
        self.idle(OUTPUT_DELAY + 14)
        await PlanSequence("plan", self.plan).start(self.env.sequencer)
        self.drop_objection()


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
