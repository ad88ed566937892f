# =============================================================================
# test_eq_model.py : equalizer adaptation against the model, cycle by cycle
# =============================================================================
import sys
from pathlib import Path

import numpy as np
import pyuvm
from pyuvm import ConfigDB

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from eq_agents import (OUTPUT_DELAY, SEQ_MANUAL, CycleItem, EqBenchTest, EqScoreboardBase,  # noqa: E402
                       has_store_ports, tap_address, tap_word)
from pkdmodel import beat, channel  # noqa: E402
from pkdmodel import eq_adapt  # noqa: E402
from pkdmodel.chain import front_half_beats  # noqa: E402
from pkdmodel.eq_adapt import CMA, DD, FROZEN, RDE, EqAdapt, window_mask  # noqa: E402

QUIET_TAIL = 40


# =============================================================================
# Stimulus
# =============================================================================
def sing_word(enable=1, training=1, log_terms=8, threshold=128):
    return enable | (training << 1) | (log_terms << 4) | (threshold << 8)


def step_word(cma=4, rde=5, dd=7, pilot_gain=0):
    return cma | (rde << 8) | (dd << 16) | (pilot_gain << 24)


# =============================================================================
# Scoreboard
# =============================================================================
class AdaptScoreboard(EqScoreboardBase):
    def build_phase(self):
        super().build_phase()
        self.counts = {"cycles": 0, "beats": 0, "updates": 0, "pulses": 0, "regressors": 0, "status": 0}

    def build_model(self, test):
        model = EqAdapt(self.lanes, test.taps_count, test.format)
        for name, value in test.initial_controls().items():
            getattr(model, f"set_{name}")(0, value)
        for item in test.plan:
            cycle = item.cycle
            if item.tap_write is not None:
                model.tap_write(cycle, *item.tap_write)
            if item.tap_read is not None:
                model.tap_read(cycle, item.tap_read)
            if item.row_shift is not None:
                model.row_shift(cycle, item.row_shift)
            if item.row_reload:
                model.row_reload(cycle)
            if item.bank_reset:
                model.bank_reset(cycle)
            # seq_eq_restart acts on the bank as seq_restart does
            if item.seq_restart or item.eq_restart:
                model.seq_restart(cycle)
            if item.same_training:
                model.same_training(cycle)
            if item.taps_count is not None:
                model.set_taps_count(cycle, item.taps_count)
            for name, value in item.controls.items():
                getattr(model, f"set_{name}")(cycle, value)
            if item.dd_term is not None:
                model.dd_term(cycle, *item.dd_term)
        return model

    def evaluate(self, test):
        model = self.build_model(test)
        expected = {}
        stores = {}
        for item in test.plan:
            if item.half_beat is not None:
                expected[item.cycle + OUTPUT_DELAY] = model.beat(item.cycle, item.half_beat)
            if item.store_tag is not None:
                model.advance(item.cycle)
                stores[item.cycle] = model.store_regressor(item.cycle, item.store_tag)

        last_cycle = max(self.samples)
        model.advance(last_cycle + 1)
        for cycle in range(1, last_cycle + 1):
            sample = self.samples.get(cycle)
            if sample is None:
                self.error(f"cycle {cycle} was not sampled")
                continue
            self.compare_taps(cycle, sample, model)
            if sample["sing_restart"] != model.sing_restart(cycle):
                self.error(f"cycle {cycle}: sing_restart {sample['sing_restart']}, model {model.sing_restart(cycle)}")
            self.counts["pulses"] += sample["sing_restart"]
            self.counts["cycles"] += 1
        self.counts["updates"] = model.update_count
        self.model = model
        self.model_stores = stores

        self.compare_status(model, last_cycle)
        self.counts["beats"] += self.compare_beats(expected, last_cycle)
        self.compare_store(stores)

    def compare_status(self, model, last_cycle):
        for cycle in range(1, last_cycle + 1):
            sample = self.samples[cycle]
            want = model.status(cycle)
            if sample["eq_status"] != want:
                self.error(f"cycle {cycle}: EQ_STATUS {sample['eq_status']:#010x}, model {want:#010x}")
            want = model.conv_status(cycle)
            if sample["eq_conv_status"] != want:
                self.error(f"cycle {cycle}: EQ_CONV_STATUS {sample['eq_conv_status']:#010x}, model {want:#010x}")
            want = int(model.eq_converged(cycle))
            if sample["eq_converged"] != want:
                self.error(f"cycle {cycle}: eq_converged {sample['eq_converged']}, model {want}")
            self.counts["status"] += 1

    def compare_store(self, stores):
        # st_reg_valid and st_regressor follow st_valid and st_tag combinationally,
        # so they are sampled with the inputs of their own cycle. A cycle without
        # a valid regressor must show zero on st_regressor.
        if any("st_reg_valid" not in sample for sample in self.samples.values()):
            self.error("st_reg_valid and st_regressor were not sampled")
            return
        for cycle in sorted(set(stores) - set(self.samples)):
            self.error(f"cycle {cycle} was not sampled")
        for cycle in sorted(self.samples):
            sample = self.samples[cycle]
            valid, word = stores.get(cycle, (0, 0))
            if sample["st_reg_valid"] != valid:
                self.error(f"cycle {cycle}: st_reg_valid {sample['st_reg_valid']}, model {valid}")
            elif not valid and sample["st_regressor"] != 0:
                self.error(f"cycle {cycle}: st_regressor {sample['st_regressor']:#x} without a valid regressor")
            elif valid and word is not None and sample["st_regressor"] != word:
                got_i, got_q = eq_adapt.unpack_regressor(sample["st_regressor"])
                want_i, want_q = eq_adapt.unpack_regressor(word)
                where = np.argwhere((got_i != want_i) | (got_q != want_q))
                self.error(f"cycle {cycle}: st_regressor differs at [input, tap] {where[:4].tolist()}")
            self.counts["regressors"] += valid

    def check_phase(self):
        test = ConfigDB().get(self, "", "TEST")
        self.evaluate(test)
        self.logger.info(f"compared {self.counts['cycles']} cycles, {self.counts['beats']} beats, "
                         f"{self.counts['status']} status samples, {self.counts['regressors']} store regressors, "
                         f"{self.counts['pulses']} sing_restart pulses; model made {test.model_summary(self)}; "
                         f"{len(self.errors)} mismatches")
        assert self.counts["cycles"] > 0 and self.counts["beats"] > 0, "nothing compared"
        assert not self.errors, f"{len(self.errors)} mismatches"
        test.check_model(self)


# =============================================================================
# Base test
# =============================================================================
class AdaptBaseTest(EqBenchTest):
    """Channel T/2 beats through the filter with adaptation forced by EQ_CTRL."""

    format = 2
    tail_cycles = QUIET_TAIL
    scoreboard_class = AdaptScoreboard
    mode = CMA
    eq_step = step_word()
    eq_block = 15
    eq_sing = sing_word()
    eq_conv = eq_adapt.EQ_CONV_RESET
    track_shift = eq_adapt.TRACK_SHIFT_RESET
    settle = eq_adapt.SETTLE_RESET
    snr_db = 18.0
    symbols = 6000
    dgd = 0.0
    jones = None
    min_updates = 1

    def build_phase(self):
        super().build_phase()
        self.channel_output = None
        self.half_beats = []

    def initial_controls(self):
        return {"eq_ctrl": 0, "eq_step": self.eq_step, "eq_block": self.eq_block, "eq_sing": self.eq_sing,
                "eq_conv": self.eq_conv, "eq_dd_track": self.track_shift, "eq_dd_settle": self.settle,
                "seq_state": SEQ_MANUAL}

    # -------------------------------------------------------------------------
    # Plan helpers
    # -------------------------------------------------------------------------
    def channel_beats(self):
        jones = self.jones
        if jones is None:
            jones = channel.random_jones(np.random.default_rng([self.seed, 99]))
        self.channel_jones = jones
        config = channel.ChannelConfig(fmt=self.format, symbols=self.symbols, seed=self.seed, snr_db=self.snr_db,
                                       timing_offset=15.0 / 16.0, jones=jones, dgd=self.dgd, lanes=self.lanes)
        self.channel_output = channel.generate(config)
        self.half_beats = front_half_beats(self.channel_output.beats, self.lanes)
        self.next_beat = 0

    def beats(self, count, gap_probability=0.0, **extra):
        for _ in range(count):
            if gap_probability and self.rng.random() < gap_probability:
                self.plan.append(CycleItem())
            if self.next_beat >= len(self.half_beats):
                raise ValueError(f"the channel of {self.symbols} symbols holds only {len(self.half_beats)} beats")
            half_beat = self.half_beats[self.next_beat]
            self.next_beat += 1
            self.plan.append(CycleItem(half_beat=half_beat, **extra))

    def control(self, **controls):
        self.plan.append(CycleItem(controls=controls))

    def write_taps(self, tap_i, tap_q):
        for output in range(2):
            for source in range(2):
                for tap in range(15):
                    word = tap_word(tap_i[output, source, tap], tap_q[output, source, tap])
                    self.plan.append(CycleItem(tap_write=(tap_address(output, source, tap), word)))

    def build_plan(self):
        self.channel_beats()
        self.idle(4)
        self.control(eq_ctrl=self.mode)
        self.beats(len(self.half_beats) - 1, gap_probability=0.05)

    def model_summary(self, scoreboard):
        return f"{scoreboard.counts['updates']} updates"

    def check_model(self, scoreboard):
        """The run must have exercised what it is about."""
        assert scoreboard.counts["updates"] >= self.min_updates, \
            f"only {scoreboard.counts['updates']} updates in the model, {self.min_updates} needed"


# =============================================================================
# Block updates in CMA and RDE, random rotations, every format
# =============================================================================
class BlindUpdates(AdaptBaseTest):
    symbols = 5000
    eq_step = step_word(cma=6, rde=6)
    eq_block = 3
    dgd = 0.25
    min_updates = 60
    min_conv_blocks = 0

    def check_model(self, scoreboard):
        super().check_model(scoreboard)
        blocks = len(scoreboard.model.conv_status_log)
        assert blocks >= self.min_conv_blocks, f"only {blocks} convergence measure results in the model"


def blind_test(name, mode, seed, fmt, **extra):
    attributes = {"mode": mode, "seed": seed, "format": fmt, "__doc__": f"{name}: seed {seed}, format {fmt}",
                  "min_conv_blocks": int(mode == CMA)}
    attributes.update(extra)
    return pyuvm.test()(type(name, (BlindUpdates,), attributes))


for _number in range(8):
    _fmt = _number % 4
    globals()[f"CmaUpdatesSeed{_number + 1}"] = blind_test(f"CmaUpdatesSeed{_number + 1}", CMA, 101 + _number, _fmt,
                                                           dgd=0.25 * (_number % 3) / 2)
    globals()[f"RdeUpdatesSeed{_number + 1}"] = blind_test(f"RdeUpdatesSeed{_number + 1}", RDE, 201 + _number, _fmt,
                                                           dgd=0.25 * ((_number + 1) % 3) / 2)


@pyuvm.test()
class SaturatingUpdates(BlindUpdates):
    """A zero shift and one-term blocks drive taps into saturation."""

    seed = 301
    mode = CMA
    eq_step = step_word(cma=0, rde=0)
    eq_block = 0
    symbols = 2000

    def check_model(self, scoreboard):
        super().check_model(scoreboard)
        history = scoreboard.model.history.values()
        assert any(np.abs(tap_i).max() >= 32767 or np.abs(tap_q).max() >= 32767 for tap_i, tap_q in history), \
            "no tap reached saturation"


@pyuvm.test()
class LongBlocks(BlindUpdates):
    """Blocks of 1,024 terms, the longest."""

    seed = 302
    mode = RDE
    eq_step = step_word(rde=9)
    eq_block = 1023
    symbols = 36000
    min_updates = 2


@pyuvm.test()
class NarrowWindowAdapting(BlindUpdates):
    """Five taps: updates keep the outer taps at zero, and a count change mid-run."""

    seed = 303
    taps_count = 5
    mode = CMA
    symbols = 8000

    def build_plan(self):
        self.channel_beats()
        self.idle(4)
        self.control(eq_ctrl=self.mode)
        self.beats(150)
        self.plan.append(CycleItem(taps_count=9))
        self.beats(100)
        self.plan.append(CycleItem(taps_count=3))
        self.beats(100)


@pyuvm.test()
class MeasureLengthClamps(BlindUpdates):
    """LOG_TERMS of EQ_CONV and EQ_SING below 4 and then above 10, with every measurement block passing."""

    seed = 304
    mode = CMA
    symbols = 27000
    eq_conv = 2 | (255 << 8)
    eq_sing = sing_word(training=0, log_terms=2, threshold=255)
    short_beats = 400
    long_beats = 1300
    min_conv_blocks = 17

    def build_plan(self):
        self.channel_beats()
        self.idle(4)
        self.control(eq_ctrl=self.mode)
        self.beats(self.short_beats)
        self.control(eq_conv=12 | (255 << 8), eq_sing=sing_word(training=0, log_terms=12, threshold=255))
        self.switch = self.plan[-1]
        self.beats(self.long_beats)

    def check_model(self, scoreboard):
        super().check_model(scoreboard)
        log = scoreboard.model.conv_status_log
        runs = [word >> 16 for _, word in log]
        assert 15 in runs, f"the run of passing blocks never reached 15: {runs[:20]}"
        assert log[-1][0] > self.switch.cycle, "no block of 1,024 terms completed after the change"


# =============================================================================
# Mode changes, clears and bank requests in traffic
# =============================================================================
@pyuvm.test()
class ModeChangesInTraffic(BlindUpdates):
    """EQ_CTRL and seq_state change at random cycles, each change a clear."""

    seed = 311
    symbols = 6000
    min_updates = 20

    def build_plan(self):
        self.channel_beats()
        self.idle(4)
        choices = [
            {"eq_ctrl": CMA}, {"eq_ctrl": RDE}, {"eq_ctrl": DD}, {"eq_ctrl": 0x10 | CMA},
            {"eq_ctrl": 0, "seq_state": 1}, {"eq_ctrl": 0, "seq_state": 2}, {"eq_ctrl": 0, "seq_state": 3},
            {"eq_ctrl": 0, "seq_state": 4}, {"eq_ctrl": 0, "seq_state": 0}, {"eq_ctrl": 0, "seq_state": 5},
            {"eq_ctrl": 0, "seq_state": 7},
        ]
        self.control(eq_ctrl=CMA)
        while self.next_beat < len(self.half_beats) - 40:
            self.beats(int(self.rng.integers(1, 40)))
            self.control(**choices[int(self.rng.integers(len(choices)))])
        self.control(eq_ctrl=RDE, seq_state=SEQ_MANUAL)
        self.beats(30)


@pyuvm.test()
class RequestsWhileAdapting(BlindUpdates):
    """Window writes and reads, shifts, reloads, bank resets and restarts in traffic."""

    seed = 312
    symbols = 6000
    min_updates = 30

    def build_plan(self):
        self.channel_beats()
        self.idle(4)
        self.control(eq_ctrl=CMA)
        keep = np.flatnonzero(window_mask(self.taps_count))
        while self.next_beat < len(self.half_beats) - 40:
            self.beats(int(self.rng.integers(1, 25)))
            choice = int(self.rng.integers(7))
            half_beat = self.half_beats[self.next_beat]
            self.next_beat += 1
            item = CycleItem(half_beat=half_beat)
            if choice == 0:
                address = tap_address(int(self.rng.integers(2)), int(self.rng.integers(2)), int(self.rng.choice(keep)))
                item.tap_write = (address, tap_word(*self.rng.integers(-6000, 6000, 2)))
            elif choice == 1:
                item.tap_read = tap_address(int(self.rng.integers(2)), int(self.rng.integers(2)),
                                            int(self.rng.integers(16)))
            elif choice == 2:
                item.row_shift = int(self.rng.integers(-2, 3))
            elif choice == 3:
                item.row_reload = True
            elif choice == 4:
                item.bank_reset = True
            elif choice == 5:
                item.seq_restart = True
            else:
                item.controls = {"eq_block": int(self.rng.integers(0, 8))}
            self.plan.append(item)
        self.beats(30)


@pyuvm.test()
class FreezeHoldsTaps(BlindUpdates):
    """FREEZE in the middle of CMA: no update while it is set."""

    seed = 313
    symbols = 4000
    min_updates = 20

    def build_plan(self):
        self.channel_beats()
        self.idle(4)
        self.control(eq_ctrl=CMA)
        self.beats(80)
        self.control(eq_ctrl=0x10 | CMA)
        self.beats(80)
        self.control(eq_ctrl=CMA)
        self.beats(80)


# =============================================================================
# Decision-directed and pilot terms fed at the DD port
# =============================================================================
class DdTerms(AdaptBaseTest):
    mode = DD
    eq_block = 3
    eq_step = step_word(dd=6, pilot_gain=2)
    symbols = 9000
    pilot_fraction = 0.3
    term_probability = 0.4
    min_updates = 40

    def random_term(self):
        scale = 3000 if self.rng.random() < 0.9 else 30000
        err_i = np.clip(self.rng.normal(0, scale, 2), -32768, 32767).astype(int)
        err_q = np.clip(self.rng.normal(0, scale, 2), -32768, 32767).astype(int)
        reg_i = self.rng.integers(-32, 32, (2, 15))
        reg_q = self.rng.integers(-32, 32, (2, 15))
        pilot = bool(self.rng.random() < self.pilot_fraction)
        return pilot, eq_adapt.pack_error(err_i, err_q), eq_adapt.pack_regressor(reg_i, reg_q)

    def build_plan(self):
        self.channel_beats()
        self.idle(4)
        self.control(eq_ctrl=self.mode)
        while self.next_beat < 500:
            extra = {}
            if self.rng.random() < self.term_probability:
                extra["dd_term"] = self.random_term()
            self.beats(1, **extra)
        # terms back to back, and terms while the mode is not DD
        for _ in range(40):
            self.idle(dd_term=self.random_term())
        self.control(eq_ctrl=CMA)
        for _ in range(20):
            self.beats(1, dd_term=self.random_term())
        self.control(eq_ctrl=DD)
        for _ in range(60):
            self.idle(dd_term=self.random_term())


class DdTracking(DdTerms):
    """Biased DD terms that drive the tap velocities, with U changed and clears in the run.

    Every update is compared on the tap bus, so each ν and V' of the run is
    checked through the taps that it moves.
    """

    seed = 411
    eq_block = 2
    eq_step = step_word(dd=9, pilot_gain=2)
    symbols = 22000
    term_probability = 0.6
    error_bias = 1500
    min_moving = 100

    def random_term(self):
        err_i = np.clip(self.rng.normal(self.error_bias, 2500, 2), -32768, 32767).astype(int)
        err_q = np.clip(self.rng.normal(-self.error_bias, 2500, 2), -32768, 32767).astype(int)
        # a fixed regressor sign pattern keeps the block sums drifting one way
        reg_i = np.clip(self.base_i + self.rng.integers(-6, 7, (2, 15)), -32, 31)
        reg_q = np.clip(self.base_q + self.rng.integers(-6, 7, (2, 15)), -32, 31)
        pilot = bool(self.rng.random() < self.pilot_fraction)
        return pilot, eq_adapt.pack_error(err_i, err_q), eq_adapt.pack_regressor(reg_i, reg_q)

    def terms(self, beats):
        for _ in range(beats):
            extra = {}
            if self.rng.random() < self.term_probability:
                extra["dd_term"] = self.random_term()
            self.beats(1, **extra)

    def build_plan(self):
        self.base_i = self.rng.choice([-20, 20], (2, 15))
        self.base_q = self.rng.choice([-20, 20], (2, 15))
        self.channel_beats()
        self.idle(4)
        self.control(eq_ctrl=DD)
        self.terms(300)

        # U raised and then zero, which also zeroes V
        self.control(eq_dd_track=4)
        self.terms(150)
        self.control(eq_dd_track=0)
        self.terms(60)
        self.control(eq_dd_track=self.track_shift)
        self.terms(200)

        # one-term blocks back to back, each reading the V' of the one before
        self.control(eq_block=0)
        for _ in range(40):
            self.idle(dd_term=self.random_term())
        self.control(eq_block=self.eq_block)

        # clears by a bank reset and by a mode change while the taps move, with a short settle after them
        self.terms(150)
        self.control(eq_dd_settle=1)
        self.plan.append(CycleItem(bank_reset=True))
        self.terms(150)
        self.control(eq_ctrl=RDE)
        self.terms(20)
        self.control(eq_ctrl=DD)
        self.terms(300)

    def model_summary(self, scoreboard):
        model = scoreboard.model
        return (f"{scoreboard.counts['updates']} updates, {model.moving_blocks} DD blocks with a velocity step, "
                f"{model.saturated_blocks} with a saturated velocity")

    def check_model(self, scoreboard):
        super().check_model(scoreboard)
        moving = scoreboard.model.moving_blocks
        assert moving >= self.min_moving, f"only {moving} DD blocks moved the taps by their velocity"


@pyuvm.test()
class DdTrackingReset(DdTracking):
    """DD tracking at the reset shifts."""


@pyuvm.test()
class DdTrackingSaturation(DdTracking):
    """U = 1 with large errors saturates the 24-bit velocities and the taps."""

    seed = 412
    track_shift = 1
    error_bias = 12000
    min_saturated = 20

    def check_model(self, scoreboard):
        super().check_model(scoreboard)
        saturated = scoreboard.model.saturated_blocks
        assert saturated >= self.min_saturated, f"only {saturated} DD blocks saturated a velocity"


@pyuvm.test()
class DdStepClamps(DdTerms):
    """Full-scale DD terms with a zero shift and U = 1, so steps and velocity increments pass their clamps."""

    seed = 413
    eq_block = 127
    eq_step = step_word(dd=0, pilot_gain=0)
    track_shift = 1
    min_updates = 4
    min_saturated = 2

    def full_scale_term(self, value):
        error = np.full(2, value)
        regressor = np.full((2, 15), 31)
        return False, eq_adapt.pack_error(error, error), eq_adapt.pack_regressor(regressor, regressor)

    def build_plan(self):
        self.channel_beats()
        self.idle(4)
        self.control(eq_ctrl=self.mode)
        # blocks of 128 terms of one sign, so each block sum passes 2^27
        for value in (32767, -32768, 32767, -32768):
            for _ in range(self.eq_block + 1):
                self.beats(1, dd_term=self.full_scale_term(value))
        self.beats(20)

    def model_summary(self, scoreboard):
        return f"{scoreboard.counts['updates']} updates, {scoreboard.model.saturated_blocks} with a saturated velocity"

    def check_model(self, scoreboard):
        super().check_model(scoreboard)
        saturated = scoreboard.model.saturated_blocks
        assert saturated >= self.min_saturated, f"only {saturated} DD blocks saturated a velocity"


def dd_test(name, seed, fmt, gain):
    attributes = {"seed": seed, "format": fmt, "eq_step": step_word(dd=6, pilot_gain=gain)}
    return pyuvm.test()(type(name, (DdTerms,), attributes))


for _number in range(4):
    globals()[f"DdPilotTermsGain{_number}"] = dd_test(f"DdPilotTermsGain{_number}", 401 + _number, _number, _number)


# =============================================================================
# DD rows around mode changes and clears
# =============================================================================
AUTO_CMA = {"eq_ctrl": 0, "seq_state": 1}
AUTO_FINE = {"eq_ctrl": 0, "seq_state": 4}
AUTO_LOCKED = {"eq_ctrl": 0, "seq_state": 5}
AUTO_MANUAL = {"eq_ctrl": 0, "seq_state": SEQ_MANUAL}
FORCED_CMA = {"eq_ctrl": CMA, "seq_state": SEQ_MANUAL}
FORCED_RDE = {"eq_ctrl": RDE, "seq_state": SEQ_MANUAL}
FORCED_DD = {"eq_ctrl": DD, "seq_state": SEQ_MANUAL}
FROZEN_DD = {"eq_ctrl": 0x10 | DD, "seq_state": SEQ_MANUAL}
ROW_OFFSETS = range(-3, 6)


class ModeEdgeBase(AdaptBaseTest):
    """Beats and DD rows in any cycle, mode changes and clears placed on them, one term a block.

    With one term a block every term that is added shows as its own update,
    so the tap bus and the update count of EQ_STATUS tell, cycle by cycle,
    whether the blind term or the DD term of a cycle was taken.
    """

    eq_block = 0
    eq_step = step_word(cma=7, rde=7, dd=7, pilot_gain=1)
    beat_probability = 0.9
    row_probability = 0.4
    lead_cycles = 28
    tail_cycles = 26
    min_updates = 300
    min_dd_blocks = 50

    def random_row(self):
        scale = 400 if self.rng.random() < 0.9 else 4000
        err_i = np.clip(np.round(self.rng.normal(0, scale, 2)), -32768, 32767).astype(int)
        err_q = np.clip(np.round(self.rng.normal(0, scale, 2)), -32768, 32767).astype(int)
        reg_i = self.rng.integers(-32, 32, (2, 15))
        reg_q = self.rng.integers(-32, 32, (2, 15))
        pilot = bool(self.rng.random() < 0.3)
        return pilot, eq_adapt.pack_error(err_i, err_q), eq_adapt.pack_regressor(reg_i, reg_q)

    def channel_for(self, cycles):
        self.symbols = (cycles + 200) * (16 if self.lanes == 16 else 4)
        self.channel_beats()

    def cycle(self, controls=None, row=None, **extra):
        """One plan cycle, with a beat and a DD row drawn at their rates, or a row forced on or off."""
        item = CycleItem(**extra)
        if self.rng.random() < self.beat_probability:
            item.half_beat = self.half_beats[self.next_beat]
            self.next_beat += 1
        if row is None:
            row = self.rng.random() < self.row_probability
        if row:
            item.dd_term = self.random_row()
        if controls:
            item.controls = dict(controls)
        self.plan.append(item)

    def trial(self, lead, change, offset, back=None, stint=0, dense=False):
        """The bank restarted in the lead mode, then change, with a DD row offset cycles after it.

        back, when given, is the controls of the mode that follows stint
        cycles after the change. dense puts a row in every cycle from the
        change to the end of the stint.
        """
        length = self.lead_cycles + stint + self.tail_cycles
        entries = [{} for _ in range(length)]
        entries[0] = {"controls": lead, "seq_restart": True}
        at = self.lead_cycles
        entries[at].update(change)
        if back is not None:
            entries[at + stint]["controls"] = dict(entries[at + stint].get("controls", {}), **back)
        if dense:
            for index in range(at, at + stint + 1):
                entries[index]["row"] = True
        entries[at + offset]["row"] = True
        for entry in entries:
            self.cycle(**entry)

    def trial_cycles(self, count, stint=0):
        return count * (self.lead_cycles + stint + self.tail_cycles)

    def model_summary(self, scoreboard):
        moving = scoreboard.model.moving_blocks
        return f"{scoreboard.counts['updates']} updates, {moving} DD blocks with a velocity step"

    def check_model(self, scoreboard):
        super().check_model(scoreboard)
        moving = scoreboard.model.moving_blocks
        assert moving >= self.min_dd_blocks, \
            f"only {moving} DD blocks with a velocity step, {self.min_dd_blocks} needed"


@pyuvm.test()
class DdRowsEnteringDd(ModeEdgeBase):
    """Into DD from CMA, RDE, FINE under AUTO and FREEZE, with a DD row at each offset from the change."""

    seed = 421
    sources = [FORCED_CMA, FORCED_RDE, AUTO_FINE, FROZEN_DD]

    def build_plan(self):
        self.channel_for(self.trial_cycles(len(self.sources) * len(ROW_OFFSETS)))
        self.idle(4)
        for lead in self.sources:
            target = AUTO_LOCKED if lead is AUTO_FINE else FORCED_DD
            for offset in ROW_OFFSETS:
                self.trial(lead, {"controls": target}, offset)


@pyuvm.test()
class DdRowsLeavingDd(ModeEdgeBase):
    """Out of DD to CMA, RDE, FREEZE and MANUAL, and LOCKED back to CMA with seq_eq_restart."""

    seed = 422
    targets = [
        (FORCED_DD, {"controls": FORCED_CMA}),
        (FORCED_DD, {"controls": FORCED_RDE}),
        (FORCED_DD, {"controls": FROZEN_DD}),
        (AUTO_LOCKED, {"controls": AUTO_MANUAL}),
        (AUTO_LOCKED, {"controls": AUTO_CMA, "eq_restart": True}),
    ]

    def build_plan(self):
        self.channel_for(self.trial_cycles(len(self.targets) * len(ROW_OFFSETS)))
        self.idle(4)
        for lead, change in self.targets:
            for offset in ROW_OFFSETS:
                self.trial(lead, change, offset)


@pyuvm.test()
class DdRowsAroundClears(ModeEdgeBase):
    """Restarts and bank resets in DD, DD kept across a change of control, and CMA to RDE, a DD row at each offset."""

    seed = 423
    changes = [
        (FORCED_DD, {"seq_restart": True}),
        (AUTO_LOCKED, {"eq_restart": True}),
        (FORCED_DD, {"bank_reset": True}),
        # DD by EQ_CTRL and then by seq_state under AUTO is no mode change and no clear
        (FORCED_DD, {"controls": AUTO_LOCKED}),
        (FORCED_CMA, {"controls": FORCED_RDE}),
    ]

    def build_plan(self):
        self.channel_for(self.trial_cycles(len(self.changes) * len(ROW_OFFSETS)))
        self.idle(4)
        for lead, change in self.changes:
            for offset in ROW_OFFSETS:
                self.trial(lead, change, offset)


class ShortStints(ModeEdgeBase):
    """A mode held for a few cycles and then left for the mode before it, with a DD row in every cycle of the stint."""

    stints = []

    def build_plan(self):
        self.channel_for(sum(self.trial_cycles(1, length) for _, _, length in self.stints))
        self.idle(4)
        for lead, stint_mode, length in self.stints:
            self.trial(lead, {"controls": stint_mode}, 0, back=lead, stint=length, dense=True)


@pyuvm.test()
class ShortDdStints(ShortStints):
    """DD for 1 to 16 cycles between CMA, and LOCKED between FINE under AUTO, with blind terms in flight."""

    seed = 424
    stints = [(FORCED_CMA, FORCED_DD, length) for length in range(1, 17)]
    stints += [(AUTO_FINE, AUTO_LOCKED, length) for length in range(1, 17)]


@pyuvm.test()
class ShortBlindStints(ShortStints):
    """CMA and RDE for 1 to 12 cycles within DD, with DD terms in flight."""

    seed = 425
    stints = [(FORCED_DD, FORCED_CMA, length) for length in range(1, 13)]
    stints += [(FORCED_DD, FORCED_RDE, length) for length in range(1, 13)]
    min_updates = 200


class ModeChangesWithDdRows(ModeEdgeBase):
    """Controls, restarts and block lengths changed at random cycles, beats and DD rows in any cycle."""

    cycles = 3000
    row_probability = 0.5
    choices = [FORCED_CMA, FORCED_RDE, FORCED_DD, FROZEN_DD, AUTO_CMA, AUTO_FINE, AUTO_LOCKED, AUTO_MANUAL,
               {"eq_ctrl": 0, "seq_state": 2}, {"eq_ctrl": 0, "seq_state": 0}]

    def build_plan(self):
        self.channel_for(self.cycles)
        self.idle(4)
        self.cycle(controls=FORCED_CMA)
        while len(self.plan) < self.cycles:
            # a third of the modes last at most four cycles
            if self.rng.random() < 0.33:
                hold = int(self.rng.integers(1, 5))
            else:
                hold = int(self.rng.integers(5, 60))
            for _ in range(hold - 1):
                self.cycle()
            change = {"controls": dict(self.choices[int(self.rng.integers(len(self.choices)))])}
            draw = self.rng.random()
            if draw < 0.08:
                change["seq_restart"] = True
            elif draw < 0.16:
                change["eq_restart"] = True
            elif draw < 0.24:
                change["bank_reset"] = True
            if self.rng.random() < 0.2:
                change["controls"]["eq_block"] = int(self.rng.integers(0, 4))
            self.cycle(**change)
        self.cycle(controls=FORCED_DD)
        for _ in range(30):
            self.cycle()


for _number in range(2):
    _name = f"ModeChangesWithDdRowsSeed{_number + 1}"
    globals()[_name] = pyuvm.test()(type(_name, (ModeChangesWithDdRows,), {"seed": 431 + _number}))


# =============================================================================
# Singularity, both outputs on one polarization
# =============================================================================
class SingularityBase(AdaptBaseTest):
    mode = CMA
    eq_step = step_word(cma=12, rde=12)
    eq_sing = sing_word(training=0, log_terms=6)
    lag_symbols = 0
    symbols = 6000
    min_updates = 10
    expected_lag = 0

    def build_plan(self):
        self.jones = channel.jones_to_stokes(channel.uniform_stokes(np.random.default_rng(self.seed)), phase=0.3)
        self.channel_beats()
        self.idle(4)
        self.write_taps(*eq_adapt.singular_rows(self.jones, self.lag_symbols))
        self.idle(4)
        self.control(eq_ctrl=self.mode)
        self.beats(len(self.half_beats) - 1)

    def check_model(self, scoreboard):
        super().check_model(scoreboard)
        log = scoreboard.model.status_log
        assert log, "the model made no detection from the singular start"
        assert log[0][1] == self.expected_lag and log[0][2] == 0, f"first detection {log[0]}"
        assert scoreboard.counts["pulses"] >= 1, "no sing_restart pulse from the singular start"


@pyuvm.test()
class SingularSameDelay(SingularityBase):
    """Both rows on X at the same delay: a detection at lag 0 and one reload."""

    seed = 501


@pyuvm.test()
class SingularOneSymbolApart(SingularityBase):
    """The second row one symbol later on X: a detection at lag -1."""

    seed = 502
    lag_symbols = 1
    expected_lag = -1


@pyuvm.test()
class SingularOneSymbolAhead(SingularityBase):
    """The second row one symbol earlier on X, in RDE: a detection at lag 1."""

    seed = 503
    lag_symbols = -1
    expected_lag = 1
    mode = RDE


@pyuvm.test()
class SingularityTrainingRule(SingularityBase):
    """sync_same_training pulses, with the correlation rule unable to fire."""

    seed = 504
    eq_sing = sing_word(training=1, log_terms=10, threshold=255)
    symbols = 10000

    def check_model(self, scoreboard):
        AdaptBaseTest.check_model(self, scoreboard)
        rules = [entry[2] for entry in scoreboard.model.status_log]
        assert rules == [1] * 8, f"training detections {rules}, eight expected"
        assert scoreboard.counts["pulses"] == 8, f"{scoreboard.counts['pulses']} sing_restart pulses"

    def build_plan(self):
        self.channel_beats()
        self.idle(4)
        self.control(eq_ctrl=RDE)
        for _ in range(8):
            self.beats(int(self.rng.integers(20, 60)))
            self.beats(1, same_training=True)
        # a pulse while frozen and a pulse with TRAINING clear do nothing
        self.control(eq_ctrl=0x10 | RDE)
        self.beats(20)
        self.beats(1, same_training=True)
        self.beats(20)
        self.control(eq_ctrl=RDE, eq_sing=sing_word(training=0, log_terms=10, threshold=255))
        self.beats(20)
        self.beats(1, same_training=True)
        self.beats(30)


@pyuvm.test()
class SingularityTrainingGates(SingularityBase):
    """The training rule with ENABLE clear, next to mode changes, and in DD."""

    seed = 505
    eq_sing = sing_word(enable=0, training=1)
    symbols = 10000

    def build_plan(self):
        self.channel_beats()
        self.idle(4)
        self.control(eq_ctrl=RDE)
        for _ in range(4):
            self.beats(int(self.rng.integers(20, 40)))
            self.beats(1, same_training=True)
        # a pulse in the cycle that changes the mode, whose detection meets the clear
        self.beats(30)
        self.beats(1, same_training=True, controls={"eq_ctrl": CMA})
        self.beats(30)
        self.beats(1, same_training=True, controls={"eq_ctrl": DD})
        self.beats(30)
        # a pulse in DD, and one in the cycle after leaving DD
        self.beats(1, same_training=True)
        self.beats(30)
        self.beats(1, controls={"eq_ctrl": CMA})
        self.beats(1, same_training=True)
        self.beats(40)

    def check_model(self, scoreboard):
        AdaptBaseTest.check_model(self, scoreboard)
        rules = [entry[2] for entry in scoreboard.model.status_log]
        assert rules == [1] * 6, f"training detections {rules}, six expected"


# =============================================================================
# Store regressor
# =============================================================================
@pyuvm.test()
class StoreRegressor(AdaptBaseTest):
    """st_valid 20 cycles after each T/2 beat, with grid points in random lanes."""

    seed = 601
    mode = FROZEN
    min_updates = 0
    symbols = 8000

    def build_plan(self):
        assert has_store_ports(self.dut), "the bench has no st_valid, st_tag, st_reg_valid or st_regressor port"
        self.channel_beats()
        self.idle(4)
        beats_at = {}
        length = 400
        cycle = 0
        plan = []
        for _ in range(length):
            if self.rng.random() < 0.1:
                plan.append({})
                cycle += 1
            half_beat = self.half_beats[self.next_beat]
            self.next_beat += 1
            plan.append({"half_beat": half_beat})
            beats_at[cycle] = half_beat
            cycle += 1
        plan += [{} for _ in range(eq_adapt.REG_DELAY + 2)]
        for when, half_beat in beats_at.items():
            order = half_beat.symbol_order()
            grid = self.rng.random() < 0.4
            tag = beat.Tag(lane_valid=half_beat.lane_valid, head_lane=half_beat.head_lane,
                           sync=int(self.rng.random() < 0.9), grid=int(grid),
                           grid_lane=int(self.rng.choice(order)) if grid else int(self.rng.integers(16)) % self.lanes)
            plan[when + eq_adapt.REG_DELAY]["store_tag"] = tag
        # a tag without a T/2 beat 20 cycles before gives no regressor
        plan.append({"store_tag": beat.Tag(lane_valid=0xFFFF >> (16 - self.lanes), sync=1)})
        for entry in plan:
            self.plan.append(CycleItem(**entry))

    def model_summary(self, scoreboard):
        return f"{scoreboard.counts['regressors']} valid regressors"

    def check_model(self, scoreboard):
        assert scoreboard.counts["regressors"] > 200, "too few valid store regressors compared"


@pyuvm.test()
class StoreRegressorAfterReset(AdaptBaseTest):
    """Samples on the idle T/2 bus through aresetn, then regressors that reach back before the first beat."""

    seed = 602
    mode = FROZEN
    min_updates = 0
    symbols = 4000
    reaching_beats = 8

    def drive_reset_bus(self):
        rng = np.random.default_rng([self.seed, 7])
        shape = (beat.POLS, self.lanes, 2)
        idle = beat.HalfBeat(rng.integers(-400, 400, shape), rng.integers(-400, 400, shape),
                             (1 << self.lanes) - 1, self.lanes - 1)
        self.dut.s_lane_valid.value = idle.lane_valid
        self.dut.s_head_lane.value = idle.head_lane
        self.dut.s_data.value = idle.pack()

    def build_plan(self):
        self.channel_beats()
        beats_at = {}
        plan = []
        for _ in range(200):
            half_beat = self.half_beats[self.next_beat]
            self.next_beat += 1
            beats_at[len(plan)] = half_beat
            plan.append({"half_beat": half_beat})
            if self.rng.random() < 0.1:
                plan.append({})
        plan += [{} for _ in range(eq_adapt.REG_DELAY + 2)]

        # The first beats carry the regressor of their earliest symbol. Its
        # window reaches seven symbols back, before the first beat for the
        # first of them, where every sample is zero.
        for number, (when, half_beat) in enumerate(beats_at.items()):
            order = half_beat.symbol_order()
            if number < self.reaching_beats:
                tag = beat.Tag(lane_valid=half_beat.lane_valid, head_lane=half_beat.head_lane, sync=1, grid=1,
                               grid_lane=order[0])
            else:
                grid = self.rng.random() < 0.4
                tag = beat.Tag(lane_valid=half_beat.lane_valid, head_lane=half_beat.head_lane,
                               sync=int(self.rng.random() < 0.8), grid=int(grid),
                               grid_lane=int(self.rng.choice(order)) if grid else 0)
            plan[when + eq_adapt.REG_DELAY]["store_tag"] = tag
        for entry in plan:
            self.plan.append(CycleItem(**entry))

    def model_summary(self, scoreboard):
        return f"{scoreboard.counts['regressors']} valid regressors"

    def check_model(self, scoreboard):
        assert scoreboard.counts["regressors"] > 100, "too few valid store regressors compared"
        first = [entry for _, entry in sorted(scoreboard.model_stores.items())[:self.reaching_beats]]
        assert all(valid for valid, _ in first), f"the first regressors are not all valid: {first}"


@pyuvm.test()
class NoDetectionAfterReset(AdaptBaseTest):
    """Threshold 0 makes every block singular, yet no detection occurs before the first block."""

    seed = 603
    mode = CMA
    eq_step = step_word(cma=12, rde=12)
    eq_sing = sing_word(enable=1, training=0, log_terms=4, threshold=0)
    min_updates = 1
    symbols = 6500
    frozen_beats = 60

    def build_plan(self):
        self.channel_beats()
        self.beats(self.frozen_beats)
        self.control(eq_ctrl=self.mode)
        self.beats(300)

    def check_model(self, scoreboard):
        super().check_model(scoreboard)
        log = scoreboard.model.status_log
        assert log, "the model made no detection at threshold 0"
        leave_frozen = self.plan[self.frozen_beats].cycle
        assert log[0][0] > leave_frozen, f"first detection in cycle {log[0][0]}, before CMA in {leave_frozen}"
