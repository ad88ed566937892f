# =============================================================================
# test_sync.py : frame sync confirmation and lock checks at the top level
# =============================================================================
from collections import Counter
from math import gcd

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import RisingEdge

from top.rx_env import TrafficTest, default_controls
from top.top_settings import sync_status
from pkdmodel import beat, channel, frame
from pkdmodel.sync import LOCK, SyncControls

POL_Y = 1
SYMBOL_COUNT_WRAP = 1 << 20
HUNT_STATE = 0
CONFIRM_STATE = 1


def rotate_known(fixed_i, fixed_q, exact, index, quarter_turns):
    """Turn one known point by a multiple of 90 degrees, which keeps it a QPSK point."""
    i_value, q_value = int(fixed_i[index]), int(fixed_q[index])
    for _ in range(quarter_turns % 4):
        i_value, q_value = -q_value, i_value
    fixed_i[index], fixed_q[index] = i_value, q_value
    exact[index] *= 1j ** (quarter_turns % 4)


# =============================================================================
# Channel with faulty known symbols on Y
# =============================================================================
class FaultyKnownSymbols:
    """Wraps the transmitter so that chosen superframes carry wrong Y symbols.

    Pilot j of a chosen superframe, counted from the first pilot after the
    training, is turned by j·(j − 1)/2 quarter turns. Consecutive pilots then
    differ from the pilot LFSR by one more quarter turn at each step, so the
    terms of the confirmation sum rotate through all four quadrants and cancel.
    X keeps its own symbols, and every training stays correct unless it is
    named for replacement.
    """

    def __init__(self, pilot_superframes=(), training_superframes=(), seed=1):
        self.pilot_superframes = pilot_superframes
        self.training_superframes = training_superframes
        self.rng = np.random.default_rng(seed)
        self.original = channel.frame_symbols

    def __enter__(self):
        channel.frame_symbols = self.frame_symbols
        return self

    def __exit__(self, *exc):
        channel.frame_symbols = self.original

    def frame_symbols(self, config, rng):
        positions, kinds, labels, exact, fixed_i, fixed_q, *rest = self.original(config, rng)
        starts = np.flatnonzero(positions == 0)
        length = config.p * config.m
        first_pilot = -(-frame.TRAIN_LEN // config.p) * config.p
        for ordinal in self.pilot_superframes:
            if ordinal >= len(starts):
                continue
            for position in range(first_pilot, length, config.p):
                index = starts[ordinal] + position
                if index >= config.symbols:
                    break
                number = (position - first_pilot) // config.p
                rotate_known(fixed_i[POL_Y], fixed_q[POL_Y], exact[POL_Y], index, number * (number - 1) // 2)
        for ordinal in self.training_superframes:
            if ordinal >= len(starts):
                continue
            for index in range(starts[ordinal], min(starts[ordinal] + frame.TRAIN_LEN, config.symbols)):
                code = int(self.rng.integers(0, 4))
                fixed_i[POL_Y, index], fixed_q[POL_Y, index] = frame.known_point(code)
                exact[POL_Y, index] = frame.known_point_exact(code)
        return (positions, kinds, labels, exact, fixed_i, fixed_q, *rest)


# =============================================================================
# Base test
# =============================================================================
class SyncTest(TrafficTest):
    """Frame sync with one missed peak taken as loss of frame, and SYNC_STATUS sampled."""

    frame_offset = 0
    ready_fraction = 1.0
    backpressure = False
    pilot_superframes = ()
    training_superframes = ()

    def controls(self):
        return default_controls(sync=SyncControls(miss_limit=1))

    def channel_config(self):
        config = super().channel_config()
        config.frame_offset = self.frame_offset
        return config

    async def sample_status(self):
        """SYNC_STATUS over APB for as long as the input streams."""
        while self.sampling:
            word = await self.read("SYNC_STATUS")
            status = sync_status(word)
            if not self.states or self.states[-1] != status["state"]:
                self.states.append(status["state"])
                self.state_cycles.append(self.env.counter.count)

    async def stream_sampled(self, beats, drain=True):
        """Stream beats with the states recorded afresh from SYNC_STATUS."""
        self.states = []
        self.state_cycles = []
        self.sampling = True
        sampler = cocotb.start_soon(self.sample_status())
        await self.stream(beats, drain=drain)
        self.sampling = False
        await sampler

    async def run_phase(self):
        self.raise_objection()
        await self.begin(self.controls())
        with FaultyKnownSymbols(self.pilot_superframes, self.training_superframes, self.seed + 7):
            output = channel.generate(self.channel_config())
        await self.stream_sampled(output.beats)
        for _ in range(4):
            await RisingEdge(self.dut.clk)
        self.final_status = sync_status(await self.read("SYNC_STATUS"))
        self.lof_count = await self.read("LOF_COUNT")
        self.drop_objection()

    def model_events(self):
        return self.env.scoreboard.chain.sync.events

    def sampled_confirmations(self):
        """Confirmations seen on SYNC_STATUS, each as the state that ended it."""
        return [after for before, after in zip(self.states, self.states[1:]) if before == CONFIRM_STATE]


# =============================================================================
# Confirmation that fails on Y
# =============================================================================
@pyuvm.test()
class ConfirmFailsOnYPilots(SyncTest):
    """Correct trainings on both outputs and wrong Y pilots in superframes 8 to 10.

    Every match in those superframes must fail confirmation and return to hunt,
    and lock must come from the first superframe with correct Y pilots.
    """

    seed = 53
    symbols = 18_000
    min_superframes = 3
    pilot_superframes = (8, 9, 10)

    def check_phase(self):
        super().check_phase()
        kinds = [event.kind for event in self.model_events()]
        first_lock = kinds.index("lock") if "lock" in kinds else None
        assert first_lock is not None, f"no lock in the model: {Counter(kinds)}"
        failed = kinds[:first_lock].count("confirm_failed")
        assert failed >= 2, f"stimulus gives {failed} failed confirmations before lock, at least 2 intended"
        endings = self.sampled_confirmations()
        self.logger.info(f"SYNC_STATUS states {self.states}, model events {Counter(kinds)}")
        assert endings[:failed] == [HUNT_STATE] * failed, (
            f"confirmations ended in states {endings}, model has {failed} failures before lock")
        assert len(endings) > failed and endings[failed] == LOCK, (
            f"confirmation {failed + 1} ended in {endings[failed:failed + 1]}, expected lock")
        assert self.final_status["state"] == LOCK, f"SYNC_STATUS {self.final_status}, expected lock"
        assert self.lof_count == kinds.count("lof"), f"LOF_COUNT {self.lof_count}, model {kinds.count('lof')}"


# =============================================================================
# Lock check that misses on Y
# =============================================================================
@pyuvm.test()
class LockMissOnYTraining(SyncTest):
    """Y training replaced in superframe 12, well inside lock, with X training intact.

    The peak check needs both outputs, so with a miss limit of 1 the missing Y
    peak alone declares loss of frame. Relock follows on the next superframe,
    and the later checks of that lock must all find their peaks.
    """

    seed = 59
    symbols = 19_000
    min_superframes = 3
    training_superframes = (12,)

    def check_phase(self):
        super().check_phase()
        kinds = [event.kind for event in self.model_events()]
        self.logger.info(f"SYNC_STATUS states {self.states}, model events {Counter(kinds)}")
        assert kinds.count("lof") == 1 and kinds.count("lock") == 2, f"stimulus: {Counter(kinds)}"
        last_lock = len(kinds) - 1 - kinds[::-1].index("lock")
        assert kinds[last_lock:].count("peak") >= 2, f"too few peak checks after relock: {Counter(kinds)}"
        assert self.lof_count == 1, f"LOF_COUNT {self.lof_count}, expected 1"
        assert self.final_status["state"] == LOCK and self.final_status["lock_gen"] == 1, (
            f"SYNC_STATUS {self.final_status}, expected lock in generation 1")


# =============================================================================
# Expected peak left over from an earlier lock
# =============================================================================
@pyuvm.test()
class StaleExpectationAfterOutage(SyncTest):
    """A long outage, then relock just before the symbol count wraps.

    The lock check of the first superframe of the outage misses, which is the
    one loss of frame. The signal comes back half a superframe before the
    20-bit symbol count returns to that check's expected peak, so relock is
    declared before the count gets there and the first check of the new lock
    comes after it. The expectation of the check that failed must be gone by
    then, so the wrapped position passes unchecked. The outage beats bypass
    the monitors and the model, so the test reads status only.
    """

    seed = 71
    frame = beat.Settings(p=128, m=256, k=1)
    snr_db = 24.0
    ready_fraction = 1.0
    backpressure = False
    compare_output = False
    max_cycles = 400_000
    lead_symbols = 10_000
    first_span = 2
    resume_ahead = 1
    second_span = 2
    outage_wrap = SYMBOL_COUNT_WRAP
    resume_lead_symbols = 4000

    def segment(self, lead, symbols, seed):
        config = super().channel_config()
        config.frame_offset = self.frame.length - lead
        config.symbols = symbols
        config.seed = seed
        return channel.generate(config)

    async def run_phase(self):
        self.raise_objection()
        length = self.frame.length
        symbols_per_beat = 2 * self.lanes * 15 / 32
        await self.begin(self.controls())

        # lock on the first superframe, then the outage starts before the second
        first = self.segment(self.lead_symbols, self.lead_symbols + self.first_span * length - 300, self.seed)
        await self.stream_sampled(first.beats, drain=False)
        self.logger.info(f"states in the first segment {self.states}")
        locked = sync_status(await self.read("SYNC_STATUS"))

        missed_peak = self.lead_symbols + self.first_span * length + frame.TRAIN_LEN
        resume_start = missed_peak + self.outage_wrap - self.resume_ahead * length // 2
        outage_beats = round((resume_start - self.resume_lead_symbols) / symbols_per_beat - len(first.beats))
        # Shorten the outage so that the input before the second segment is a
        # whole number of 15-symbol NCO periods. The NCO runs at the programmed
        # step without a loop, and the channel assumes the sampling instant of
        # reset.
        period_beats = 16 // gcd(16, self.lanes)
        outage_beats -= (len(first.beats) + outage_beats) % period_beats
        self.dut.s_axis_tdata.value = 0
        self.dut.s_axis_tvalid.value = 1
        await self.env.counter.run_unsampled(outage_beats)
        self.dut.s_axis_tvalid.value = 0
        outage = sync_status(await self.read("SYNC_STATUS"))
        lof_in_outage = await self.read("LOF_COUNT")

        second = self.segment(self.resume_lead_symbols, self.resume_lead_symbols + self.second_span * length + 3000, self.seed + 1)
        await self.stream_sampled(second.beats)
        self.logger.info(f"states after the outage {self.states} at cycles {self.state_cycles}")
        self.final_status = sync_status(await self.read("SYNC_STATUS"))
        self.lof_count = await self.read("LOF_COUNT")
        self.logger.info(f"{outage_beats} outage beats; status locked {locked}, outage {outage}, "
                         f"final {self.final_status}; LOF_COUNT {lof_in_outage} then {self.lof_count}")
        self.check_segments(locked, outage, lof_in_outage)
        self.drop_objection()

    def check_segments(self, locked, outage, lof_in_outage):
        assert locked["state"] == LOCK and locked["lock_gen"] == 0, f"no lock before the outage: {locked}"
        assert outage["state"] != LOCK and lof_in_outage == 1, (
            f"after the outage SYNC_STATUS {outage}, LOF_COUNT {lof_in_outage}; expected one loss of frame")
        assert self.lof_count == 1, f"LOF_COUNT {self.lof_count} after relock, expected 1"
        assert self.final_status["state"] == LOCK and self.final_status["lock_gen"] == 1, (
            f"SYNC_STATUS {self.final_status}, expected lock in generation 1")


@pyuvm.test()
class LockAfterOutageWithoutEarlierLock(StaleExpectationAfterOutage):
    """The first superframe start comes inside the settings hold-off, so the
    block has never locked when the outage starts. The signal returns about
    2^20 symbols later, and the block must lock and keep lock.
    """

    lead_symbols = 2000
    first_span = 1
    resume_ahead = 1
    second_span = 1

    def check_segments(self, locked, outage, lof_in_outage):
        assert locked["state"] != LOCK and locked["lock_gen"] == 0, f"lock before the outage: {locked}"
        assert lof_in_outage == 0, f"LOF_COUNT {lof_in_outage} before any lock"
        assert self.lof_count == 0, f"LOF_COUNT {self.lof_count} after the lock, expected 0"
        assert self.final_status["state"] == LOCK and self.final_status["lock_gen"] == 0, (
            f"SYNC_STATUS {self.final_status}, expected lock in generation 0")
