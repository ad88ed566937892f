# =============================================================================
# test_kalman.py : Kalman smoother bench against the model
# =============================================================================
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge
from pyuvm import ConfigDB, uvm_sequence_item

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from bench_common import (PairScoreboard, PlanEnv, PlanTest, TopDriver, TopMonitor, cycle_now,  # noqa: E402
                          n0_at, pn_var_at)
from pkdmodel import kalman, twin  # noqa: E402
from pkdmodel.beat import Record, Settings  # noqa: E402

RESET_CYCLES = 5
ENGINE_LIMIT = 250
SETTLE_CYCLES = 260
DRAIN_CYCLES = 80
TWIN_LIMIT_RAD = 0.01
N0_14DB = 10436


# =============================================================================
# Stimulus
# =============================================================================
@dataclass(eq=False)
class KalmanItem(uvm_sequence_item):
    kind: str = "idle"
    cycles: int = 1
    phase_x: int = 0
    phase_y: int = 0
    block_seq: int = 0
    sf: int = 0
    epoch: int = 0
    gen: int = 0
    bank: int = 0
    settings: Settings = None
    value: int = 0
    cycle: int = 0

    def __post_init__(self):
        uvm_sequence_item.__init__(self, self.kind)


def idle(cycles):
    return KalmanItem(kind="idle", cycles=cycles)


def commit(bank, settings):
    return KalmanItem(kind="commit", bank=bank, settings=settings)


def set_n0(value):
    return KalmanItem(kind="n0", value=value)


def set_lock_gen(gen):
    return KalmanItem(kind="lock_gen", gen=gen)


def reset_pulse():
    return KalmanItem(kind="reset")


def set_feedback(value):
    return KalmanItem(kind="feedback", value=value)


def estimate(value, block, gen=0):
    """One n0_update of the monitors for the pilot of a block."""
    return KalmanItem(kind="estimate", value=value, block_seq=block % 1024, gen=gen)


@dataclass
class PilotPlan:
    """A run of pilots of one epoch and generation, with its true phases."""

    settings: Settings
    n0: int
    linewidth: float
    count: int
    first_block: int = 0
    epoch: int = 0
    gen: int = 0
    start_phase: float = 0.0
    drift: float = 0.0
    sf_every: int = None
    sf_offset: int = 0
    max_gap: int = None
    seed: int = 1

    def build(self):
        rng = np.random.default_rng(self.seed)
        variance = 2.0 * np.pi * self.linewidth * self.settings.p
        noise = self.n0 / (2.0 * 512**2)
        steps = rng.normal(0.0, np.sqrt(variance), self.count) + self.drift
        steps[0] = 0.0
        truth = self.start_phase + np.cumsum(steps)
        phases = []
        for pol in range(2):
            measured = twin.wrap(truth + rng.normal(0.0, np.sqrt(noise), self.count))
            phases.append(kalman.phase_units(measured))
        sf_every = self.sf_every or self.settings.m
        limit = self.max_gap or max(1, self.settings.p // 15)
        items = []
        for index in range(self.count):
            block = self.first_block + index
            items.append(
                KalmanItem(
                    kind="pilot",
                    phase_x=int(phases[0][index]),
                    phase_y=int(phases[1][index]),
                    block_seq=block % 1024,
                    sf=int((index + self.sf_offset) % sf_every == 0),
                    epoch=self.epoch,
                    gen=self.gen,
                )
            )
            items.append(idle(int(rng.integers(0, limit + 1))))
        return items, phases


# =============================================================================
# Driver and monitor
# =============================================================================
class KalmanDriver(TopDriver):
    """Applies one item per call, each for its own number of cycles."""

    async def run_phase(self):
        dut = self.dut
        while True:
            item = await self.seq_item_port.get_next_item()
            await RisingEdge(dut.clk)
            dut.pilot_valid.value = 0
            dut.commit_start.value = 0
            dut.n0_update.value = 0
            if item.kind == "commit":
                getattr(dut, f"cfg_bank{item.bank}").value = item.settings.pack()
                await RisingEdge(dut.clk)
                dut.commit_start.value = 1
                dut.commit_bank.value = item.bank
            elif item.kind == "pilot":
                dut.pilot_valid.value = 1
                dut.pilot_phase_x.value = item.phase_x & 0xFFFF
                dut.pilot_phase_y.value = item.phase_y & 0xFFFF
                dut.pilot_block_seq.value = item.block_seq
                dut.pilot_sf.value = item.sf
                dut.pilot_epoch.value = item.epoch
                dut.pilot_gen.value = item.gen
            elif item.kind == "n0":
                dut.n0_default.value = item.value
            elif item.kind == "feedback":
                dut.n0_feedback.value = item.value
            elif item.kind == "estimate":
                dut.n0_update.value = 1
                dut.n0_update_value.value = item.value
                dut.n0_update_block.value = item.block_seq
                dut.n0_update_gen.value = item.gen
            elif item.kind == "lock_gen":
                dut.lock_gen.value = item.gen
            elif item.kind == "reset":
                dut.aresetn.value = 0
                for _ in range(RESET_CYCLES):
                    await RisingEdge(dut.clk)
                dut.aresetn.value = 1
            item.cycle = cycle_now()
            if item.kind != "idle":
                self.ap.write(item)
            for _ in range(item.cycles - 1):
                await RisingEdge(dut.clk)
                dut.pilot_valid.value = 0
                dut.commit_start.value = 0
                dut.n0_update.value = 0
            self.seq_item_port.item_done()


class RecordMonitor(TopMonitor):
    def build_phase(self):
        super().build_phase()
        self.longest_busy = 0

    async def run_phase(self):
        dut = self.dut
        busy_since = None
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = cycle_now()
            if int(dut.gains_busy.value):
                busy_since = cycle if busy_since is None else busy_since
                self.longest_busy = max(self.longest_busy, cycle - busy_since + 1)
            else:
                busy_since = None
            if int(dut.rec_valid.value):
                word = dut.rec_data.value.to_unsigned()
                self.ap.write((cycle, Record.unpack(word)))


# =============================================================================
# Scoreboard
# =============================================================================
class KalmanScoreboard(PairScoreboard):
    """Predicts records and their cycles from the driven items."""

    def build_phase(self):
        super().build_phase()
        self.n0_value = N0_14DB
        self.feedback = 0
        self.model = kalman.KalmanModel(n0_default=self.n0_value)
        self.expected = []
        self.last_launch = -1
        self.gen_changes = []
        self.twin_truth = ConfigDB().get(self, "", "TWIN") if ConfigDB().exists(self, "", "TWIN") else {}

    def predict(self, item):
        if item.kind == "commit":
            self.model.commit(item.bank, item.settings, self.n0_value, item.cycle)
        elif item.kind == "n0":
            self.n0_value = item.value
        elif item.kind == "feedback":
            self.feedback = item.value
        elif item.kind == "estimate":
            self.model.n0_update(item.value, item.block_seq, item.gen, bool(self.feedback), item.cycle)
        elif item.kind == "lock_gen":
            self.model.set_lock_gen(item.gen)
            self.gen_changes.append((item.cycle, item.gen))
        elif item.kind == "reset":
            self.model.reset(self.n0_value, item.cycle)
        elif item.kind == "pilot":
            records = self.model.pilot(
                item.phase_x, item.phase_y, item.block_seq, item.sf, item.epoch, item.gen,
                self.n0_value, item.cycle, n0_feedback=bool(self.feedback),
            )
            for record in records:
                launch = max(item.cycle, self.last_launch + 1)
                self.last_launch = launch
                self.expected.append((launch + kalman.LATENCY, record))

    def check_phase(self):
        for item in self.drain(self.driven):
            self.predict(item)
        seen = self.drain(self.seen)

        # records that a later change of lock_gen may void
        expected = []
        for cycle, record in self.expected:
            voiding = [change for change in self.gen_changes if change[0] <= cycle + 1]
            gen_then = voiding[-1][1] if voiding else 0
            optional = any(abs(change[0] - cycle) <= 1 for change in self.gen_changes)
            if gen_then == record.gen or optional:
                expected.append((cycle, record, optional))

        position = 0
        for cycle, record in seen:
            while position < len(expected) and expected[position][2] and expected[position][1] != record:
                position += 1
            if position >= len(expected):
                self.fail(f"unexpected record at cycle {cycle}: {record}")
                continue
            want_cycle, want, _ = expected[position]
            position += 1
            if record != want:
                self.fail(f"record at cycle {cycle}\n  seen     {record}\n  expected {want}")
            elif cycle != want_cycle:
                self.fail(f"record of block {record.block_seq} at cycle {cycle}, expected {want_cycle}")
            self.check_twin(record)
        missing = [entry for entry in expected[position:] if not entry[2]]
        if missing:
            self.fail(f"{len(missing)} records missing, first {missing[0][1]}")
        self.logger.info(f"{len(seen)} records compared, {len(self.expected)} predicted")
        self.seen_count = len(seen)

    def check_twin(self, record):
        key = (record.gen, record.block_seq)
        if key not in self.twin_truth:
            return
        for pol, (mean, delta) in enumerate(
            ((record.mean_x, record.delta_x), (record.mean_y, record.delta_y))
        ):
            forward, smooth = self.twin_truth[key][pol]
            error_forward = abs(twin.wrap(kalman.radians(mean) - forward))
            error_smooth = abs(twin.wrap(kalman.radians(mean + delta) - smooth))
            self.worst_twin = max(getattr(self, "worst_twin", 0.0), error_forward, error_smooth)
            if max(error_forward, error_smooth) > TWIN_LIMIT_RAD:
                self.fail(
                    f"block {record.block_seq} pol {pol}: twin error {error_forward:.4f} and "
                    f"{error_smooth:.4f} rad"
                )


# =============================================================================
# Environment
# =============================================================================
class KalmanEnv(PlanEnv):
    driver_class = KalmanDriver
    monitor_class = RecordMonitor
    scoreboard_class = KalmanScoreboard


class KalmanTest(PlanTest):
    """Resets the unit, plays the plan of make_plan and checks the records."""

    minimum_records = 1

    def build_phase(self):
        self.dut = cocotb.top
        self.twin_truth = {}
        ConfigDB().set(None, "*", "TWIN", self.twin_truth)
        self.env = KalmanEnv("env", self)

    async def reset(self):
        dut = self.dut
        dut.aresetn.value = 0
        dut.pilot_valid.value = 0
        dut.pilot_phase_x.value = 0
        dut.pilot_phase_y.value = 0
        dut.pilot_block_seq.value = 0
        dut.pilot_sf.value = 0
        dut.pilot_epoch.value = 0
        dut.pilot_gen.value = 0
        dut.cfg_bank0.value = Settings().with_recip().pack()
        dut.cfg_bank1.value = Settings().with_recip().pack()
        dut.commit_start.value = 0
        dut.commit_bank.value = 0
        dut.n0_default.value = N0_14DB
        dut.n0_feedback.value = 0
        dut.n0_update.value = 0
        dut.n0_update_value.value = 0
        dut.n0_update_block.value = 0
        dut.n0_update_gen.value = 0
        dut.lock_gen.value = 0
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk)
        dut.aresetn.value = 1

    def add_twin(self, plan, phases):
        """Double-precision smoothed phases of a plan run under one gain set."""
        settings = twin.CarrierSettings(
            p=plan.settings.p, k=plan.settings.k, pn_var=plan.settings.pn_var / 2**32, n0=plan.n0
        )
        results = []
        for pol in range(2):
            forward, delta = twin.kalman_windows(kalman.radians(phases[pol]), settings)
            results.append((forward, twin.wrap(forward + delta)))
        for window in range(len(results[0][0])):
            block = (plan.first_block + window + plan.settings.k - 1) % 1024
            self.twin_truth[(plan.gen, block)] = [
                (results[pol][0][window], results[pol][1][window]) for pol in range(2)
            ]

    def make_plan(self, rng):
        raise NotImplementedError

    def full_plan(self, rng):
        return [idle(SETTLE_CYCLES)] + self.make_plan(rng) + [idle(DRAIN_CYCLES)]

    def check_records(self):
        scoreboard = self.env.scoreboard
        scoreboard.raise_failures()
        if scoreboard.seen_count < self.minimum_records:
            raise AssertionError(f"only {scoreboard.seen_count} records seen")

    def check_phase(self):
        self.check_records()
        scoreboard = self.env.scoreboard
        if self.env.monitor.longest_busy > ENGINE_LIMIT:
            raise AssertionError(f"gains_busy high for {self.env.monitor.longest_busy} cycles")
        worst = getattr(scoreboard, "worst_twin", None)
        if worst is not None:
            self.logger.info(f"worst smoothed phase error against the twin {worst:.5f} rad")


def random_settings(rng, k, p=None):
    p = int(p or rng.integers(16, 257))
    shortest = -(-max(1024, 64 + p) // p)
    m = int(np.clip(64, shortest, 32768 // p))
    return Settings(format=int(rng.integers(0, 4)), p=p, m=m, k=k, pn_var=0).with_recip()


# =============================================================================
# Tests
# =============================================================================
@pyuvm.test()
class RandomWindows(KalmanTest):
    """Every K with P, R and Q drawn over the 64-QAM operating window."""

    minimum_records = 150

    def make_plan(self, rng):
        plan = []
        bank = 1
        first_block = 0
        gen = 0
        for k in (1, 2, 3, 4, 1, 2, 3, 4):
            settings = random_settings(rng, k)
            snr = float(rng.uniform(10.0, 17.0))
            linewidth = float(10 ** rng.uniform(-5.0, -4.0))
            settings = settings.replace(pn_var=pn_var_at(linewidth))
            n0 = n0_at(snr)
            gen = (gen + 1) % 8
            plan += [set_n0(n0), commit(bank, settings), set_lock_gen(gen), idle(SETTLE_CYCLES)]
            first_block = int(rng.integers(0, 1024))
            pilots = PilotPlan(settings, n0, linewidth, count=int(rng.integers(20, 40)),
                               first_block=first_block, epoch=bank, gen=gen,
                               start_phase=float(rng.uniform(-np.pi, np.pi)),
                               seed=int(rng.integers(1 << 30)))
            items, phases = pilots.build()
            self.add_twin(pilots, phases)
            plan += items + [idle(40)]
            bank ^= 1
        return plan


@pyuvm.test()
class RangeCorners(KalmanTest):
    """P, R and Q at the ends of their ranges, against the model only."""

    minimum_records = 100

    def make_plan(self, rng):
        plan = []
        bank = 1
        first_block = 500
        corners = [(16, 0.0, 6.0), (256, 1e-4, 6.0), (16, 1e-4, 25.0), (256, 1e-5, 25.0),
                   (256, 1e-4, 24.0), (100, 6e-4, 20.0), (16, 6e-4, 3.0), (64, 0.0, 30.0)]
        for index, (p, linewidth, snr) in enumerate(corners):
            k = 1 + index % 4
            settings = random_settings(rng, k, p).replace(pn_var=pn_var_at(linewidth))
            n0 = n0_at(snr)
            plan += [set_n0(n0), commit(bank, settings), set_lock_gen((index + 1) % 8),
                     idle(SETTLE_CYCLES)]
            pilots = PilotPlan(settings, n0, linewidth, count=24, first_block=first_block,
                               epoch=bank, gen=(index + 1) % 8, seed=int(rng.integers(1 << 30)))
            items, _ = pilots.build()
            plan += items + [idle(40)]
            first_block = (first_block + pilots.count + 11) % 1024
            bank ^= 1
        return plan


@pyuvm.test()
class TwinAcrossP(KalmanTest):
    """Smoothed phases within 0.01 rad of the twin for P up to 256 at 24 dB."""

    minimum_records = 60

    def make_plan(self, rng):
        plan = []
        bank = 1
        first_block = 0
        for gen, (p, k) in enumerate(((128, 2), (192, 3), (256, 4)), start=1):
            settings = random_settings(rng, k, p).replace(pn_var=pn_var_at(1e-4))
            n0 = n0_at(24.0)
            plan += [set_n0(n0), commit(bank, settings), set_lock_gen(gen), idle(SETTLE_CYCLES)]
            pilots = PilotPlan(settings, n0, 1e-4, count=30, first_block=first_block, epoch=bank,
                               gen=gen, seed=int(rng.integers(1 << 30)))
            items, phases = pilots.build()
            self.add_twin(pilots, phases)
            plan += items + [idle(40)]
            first_block += pilots.count + 5
            bank ^= 1
        return plan


@pyuvm.test()
class PhaseWrap(KalmanTest):
    """Phase crossing ±π between pK and pK+1 in both directions."""

    minimum_records = 40

    def make_plan(self, rng):
        plan = []
        bank = 1
        first_block = 0
        for gen, (k, drift) in enumerate(((2, 0.05), (2, -0.05), (4, 0.2), (1, -0.3)), start=1):
            settings = random_settings(rng, k, 32).replace(pn_var=pn_var_at(1e-4))
            n0 = n0_at(14.0)
            plan += [set_n0(n0), commit(bank, settings), set_lock_gen(gen), idle(SETTLE_CYCLES)]
            count = 20
            start = np.pi - drift * (count / 2) if drift > 0 else -np.pi - drift * (count / 2)
            pilots = PilotPlan(settings, n0, 1e-4, count=count, first_block=first_block, epoch=bank,
                               gen=gen, start_phase=float(start), drift=drift,
                               seed=int(rng.integers(1 << 30)))
            items, phases = pilots.build()
            self.add_twin(pilots, phases)
            plan += items + [idle(40)]
            first_block += count + 3
            bank ^= 1
        return plan


@pyuvm.test()
class KFallAndRise(KalmanTest):
    """K falls from 4 to 1 and rises from 1 to 4 at superframe starts."""

    minimum_records = 80

    def make_plan(self, rng):
        high = Settings(p=32, m=32, k=4, pn_var=pn_var_at(1e-4)).with_recip()
        low = Settings(p=32, m=32, k=1, pn_var=pn_var_at(1e-4)).with_recip()
        n0 = n0_at(14.0)
        plan = [set_n0(n0), commit(1, high), idle(SETTLE_CYCLES)]
        plan += [commit(0, low), idle(SETTLE_CYCLES)]

        # epochs alternate at superframe starts within one generation
        block = 0
        epoch = 1
        for run in range(4):
            pilots = PilotPlan(high if epoch else low, n0, 1e-4, count=32, first_block=block,
                               epoch=epoch, sf_every=32, max_gap=1,
                               seed=int(rng.integers(1 << 30)))
            items, _ = pilots.build()
            plan += items
            block += 32
            epoch ^= 1
        return plan


@pyuvm.test()
class OldGeneration(KalmanTest):
    """Pilots of another generation are not taken, and a new one restarts."""

    minimum_records = 30

    def make_plan(self, rng):
        settings = Settings(p=32, m=64, k=2, pn_var=pn_var_at(1e-4)).with_recip()
        n0 = n0_at(14.0)
        plan = [set_n0(n0), commit(1, settings), idle(SETTLE_CYCLES)]

        # generation 0, with stale pilots of generation 7 mixed in
        first = PilotPlan(settings, n0, 1e-4, count=20, epoch=1, gen=0, seed=3)
        items, _ = first.build()
        stale = PilotPlan(settings, n0, 1e-4, count=20, first_block=20, epoch=1, gen=7, seed=4)
        stale_items, _ = stale.build()
        for index in range(0, len(items), 2):
            plan += items[index:index + 2]
            if index % 6 == 0:
                plan += stale_items[index:index + 2]

        # change while windows are in flight, then old pilots after the change
        plan += [set_lock_gen(1), idle(3)]
        late = PilotPlan(settings, n0, 1e-4, count=10, first_block=20, epoch=1, gen=0, seed=5)
        late_items, _ = late.build()
        plan += late_items + [idle(40)]

        # generation 1 starts again at block 0
        fresh = PilotPlan(settings, n0, 1e-4, count=24, first_block=0, epoch=1, gen=1, seed=6)
        fresh_items, phases = fresh.build()
        self.add_twin(fresh, phases)
        plan += fresh_items
        return plan


@pyuvm.test()
class NoiseChange(KalmanTest):
    """A new N0 takes effect at the first superframe 12,288 symbols on."""

    minimum_records = 900

    def make_plan(self, rng):
        # 384 blocks of 32 symbols make 12,288, which is no multiple of M = 50,
        # so the superframe that takes the new N0 is the same for a job started
        # one pilot later
        settings = Settings(p=32, m=50, k=2, pn_var=pn_var_at(1e-4)).with_recip()
        plan = [set_n0(n0_at(14.0)), commit(1, settings), idle(SETTLE_CYCLES)]
        pilots = PilotPlan(settings, n0_at(14.0), 1e-4, count=1000, epoch=1, sf_every=50,
                           max_gap=2, seed=8)
        items, _ = pilots.build()

        # mid-superframe changes, the second while the first is pending
        plan += items[:2 * 70] + [set_n0(n0_at(12.0))] + items[2 * 70:2 * 160]
        plan += [set_n0(n0_at(16.0))] + items[2 * 160:]
        return plan


@pyuvm.test()
class NoiseEstimates(KalmanTest):
    """N0 estimates of the monitors switch at the first superframe 8,192 symbols after their pilot.

    P = 16 and a superframe every 64 blocks. The estimate of block 60 switches
    at block 576, the first start at or after 60 + 512. Estimates while it is
    pending, of a pilot before its switch pilot, or of another lock generation
    request nothing. The estimate of block 600 switches at block 1,152, and the
    one of block 1,160 is still pending at the end.
    """

    minimum_records = 1400

    def make_plan(self, rng):
        settings = Settings(p=16, m=64, k=2, pn_var=pn_var_at(1e-4)).with_recip()
        plan = [set_n0(n0_at(14.0)), commit(1, settings), idle(SETTLE_CYCLES), set_feedback(1)]
        pilots = PilotPlan(settings, n0_at(14.0), 1e-4, count=1500, epoch=1, sf_every=64,
                           max_gap=1, seed=41)
        items, _ = pilots.build()
        estimates = {
            100: estimate(n0_at(12.0), 60),
            200: estimate(n0_at(13.0), 150),
            600: estimate(n0_at(16.0), 575),
            620: estimate(n0_at(16.0), 580, gen=1),
            640: estimate(n0_at(16.0), 600),
            700: estimate(n0_at(12.0), 650),
            1200: estimate(n0_at(10.0), 1160),
        }
        for index in range(pilots.count):
            plan += items[2 * index:2 * index + 2]
            if index in estimates:
                plan.append(estimates[index])
        return plan

    def check_phase(self):
        super().check_phase()
        model = self.env.scoreboard.model
        switches = [(block, n0) for block, _, _, n0 in model.switches]
        expected = [(576, n0_at(12.0)), (1152 % 1024, n0_at(16.0))]
        if switches != expected:
            raise AssertionError(f"switches {switches}, expected {expected}")
        if model.pending is None or model.pending.gains.n0 != n0_at(10.0):
            raise AssertionError("the last estimate is not pending at the end")


@pyuvm.test()
class CommitsWhilePilotsWait(KalmanTest):
    """Waiting pilots keep their gain set through later commits of both banks."""

    minimum_records = 25

    def make_plan(self, rng):
        first = Settings(p=32, m=64, k=2, pn_var=pn_var_at(1e-4)).with_recip()
        n0 = n0_at(14.0)
        plan = [set_n0(n0), commit(0, first), idle(SETTLE_CYCLES)]

        # blocks 8 and 9 wait for pilots 10 and 11 while the commits run
        pilots = PilotPlan(first, n0, 1e-4, count=30, epoch=0, max_gap=1, seed=11)
        items, _ = pilots.build()
        plan += items[:2 * 10]
        for index, p in enumerate((64, 16, 128, 48, 96, 24)):
            changed = Settings(p=p, m=64, k=1 + index % 4, pn_var=pn_var_at(3e-4)).with_recip()
            plan += [commit(1 - index % 2, changed), idle(SETTLE_CYCLES)]
        plan += items[2 * 10:]
        return plan


def epoch_runs(items, runs):
    """Pilot items with their epochs set run by run, each run a count and an epoch."""
    pilots = [item for item in items if item.kind == "pilot"]
    start = 0
    for count, epoch in runs:
        for item in pilots[start:start + count]:
            item.epoch = epoch
        start += count
    return items


@pyuvm.test()
class ResetMidTraffic(KalmanTest):
    """aresetn during a gain job, and with the register full of pilots of four slots."""

    minimum_records = 40

    def make_plan(self, rng):
        n0 = n0_at(14.0)
        sets = [Settings(p=p, m=64, k=2, pn_var=pn_var_at(1e-4)).with_recip() for p in (32, 48, 64, 40, 56)]
        plan = [set_n0(n0), commit(1, sets[0]), idle(SETTLE_CYCLES)]

        # reset while a commit job runs and pilots wait
        pilots = PilotPlan(sets[0], n0, 1e-4, count=12, epoch=1, max_gap=1, seed=21)
        items, _ = pilots.build()
        plan += items + [commit(0, sets[1]), idle(60), reset_pulse(), idle(SETTLE_CYCLES)]

        # sixteen pilots that hold all four slots, then a reset
        plan += [commit(1, sets[2]), idle(SETTLE_CYCLES)]
        pilots = PilotPlan(sets[2], n0, 1e-4, count=16, first_block=100, max_gap=1, seed=22)
        items, _ = pilots.build()
        items = epoch_runs(items, ((4, 0), (4, 0), (4, 1), (4, 1)))
        plan += items[:2 * 4] + [commit(0, sets[3]), idle(SETTLE_CYCLES)] + items[2 * 4:2 * 12]
        plan += [commit(1, sets[4]), idle(SETTLE_CYCLES)] + items[2 * 12:] + [idle(40), reset_pulse(), idle(SETTLE_CYCLES)]

        # commits into every slot before the first pilot, then traffic of both banks
        for index in range(4):
            plan += [commit(1 - index % 2, sets[index]), idle(SETTLE_CYCLES)]
        pilots = PilotPlan(sets[3], n0, 1e-4, count=24, first_block=300, max_gap=1, seed=23)
        items, _ = pilots.build()
        plan += epoch_runs(items, ((12, 0), (12, 1)))
        return plan


@pyuvm.test()
class CommitStopsNoiseJob(KalmanTest):
    """A commit of the bank stops its N0 job early and late in the job."""

    minimum_records = 40

    def make_plan(self, rng):
        settings = Settings(p=32, m=64, k=2, pn_var=pn_var_at(1e-4)).with_recip()
        plan = [set_n0(n0_at(14.0)), commit(1, settings), idle(SETTLE_CYCLES)]
        pilots = PilotPlan(settings, n0_at(14.0), 1e-4, count=45, epoch=1, max_gap=1, seed=31)
        items, _ = pilots.build()

        # the pilot after each N0 change starts a job, which the commit stops
        plan += items[:2 * 10] + [set_n0(n0_at(16.0))] + items[2 * 10:2 * 10 + 1]
        plan += [commit(1, settings.replace(pn_var=pn_var_at(2e-4))), idle(SETTLE_CYCLES)]
        plan += items[2 * 11:2 * 25] + [set_n0(n0_at(12.0))] + items[2 * 25:2 * 25 + 1]
        plan += [idle(40), commit(1, settings.replace(pn_var=pn_var_at(5e-5))), idle(SETTLE_CYCLES)]
        plan += items[2 * 26:]
        return plan
