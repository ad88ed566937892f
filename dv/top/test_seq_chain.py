# =============================================================================
# test_seq_chain.py : acquisition from reset against the sequenced chain model
# =============================================================================
from dataclasses import replace

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from top.rx_env import Marker, TrafficTest, always_ready, default_controls
from top.top_settings import n0_at, pn_var_at
from pkdmodel import channel, regs
from pkdmodel.beat import InputBeat, Settings
from pkdmodel.chain import SequencedChain
from pkdmodel.sequencer import CMA, FINE, LOCKED, RDE, SETTLE, STATE_NAMES

# The training rule is left off because frame sync's same-training pulse is
# not part of the chain model.
SING_CORRELATION_ONLY = 1 | (8 << 4) | (128 << 8)
# DD_SHIFT 31 rounds every DD update to zero. The chain model does not time
# the DD terms, so LOCKED must leave the taps as RDE left them.
EQ_STEP_NO_DD = 4 | (5 << 8) | (31 << 16)
# TRACK_SHIFT 0 holds the tap velocities at zero and SETTLE 0 keeps DD_SHIFT
# from the first DD block, with REF_SCALE at its reset.
EQ_DD_NO_TRACK = 12
# Reads of SEQ_STATUS show the register a few cycles after the cycle that
# the poller takes as the read's own.
ENTRY_SLACK_CYCLES = 4
# A state shorter than this can fall between two reads of SEQ_STATUS.
UNSEEN_CYCLES = 8
# Every row that can leave the store without a new record reaches the
# output before the restart, so its cycle does not decide the cut.
RESTART_DRAIN_CYCLES = 1000
TIMEOUT_REGISTERS = {SETTLE: "SEQ_TIMEOUT_SETTLE", CMA: "SEQ_TIMEOUT_CMA", RDE: "SEQ_TIMEOUT_RDE",
                     FINE: "SEQ_TIMEOUT_FINE"}


def run_sequenced(scoreboard):
    """Scoreboard model run with the sequencer driving the units."""
    if scoreboard.chain is not None:
        return scoreboard.chain
    test = scoreboard.test
    assert test.reset_release is not None, "aresetn was never seen released, so the store's phase is unknown"
    chain = SequencedChain(test.lanes, test.initial_settings, replace(test.initial_controls),
                           lof_delay_beats=test.lof_delay_beats, keep_trace=False, timeouts=test.timeouts,
                           alias_limit=test.alias_limit, reset_cycle=test.reset_release)
    markers = sorted(scoreboard.markers, key=lambda item: item.beats_before)
    index = 0
    for position, (cycle, in_beat) in enumerate(scoreboard.input.accepted):
        while index < len(markers) and markers[index].beats_before <= position:
            scoreboard.apply(chain, markers[index])
            index += 1
        chain.step(in_beat, cycle)
    while index < len(markers):
        scoreboard.apply(chain, markers[index])
        index += 1
    chain.finish()
    scoreboard.chain = chain
    return chain


# =============================================================================
# Base test
# =============================================================================
class SequencedAcquisition(TrafficTest):
    """From reset with SEQ_CTRL.ENABLE set, centre-spike taps, TIM_STEP nominal and FREQ_STEP 0.

    Every LLR and tuser field, the SEQ_STATUS states with the cycle at which
    each is entered, the NCO step along the run, the restart and alias fix
    counts, the unit status registers and the 60 taps at the end must equal
    the sequenced chain model.
    """

    frame = Settings(format=2, p=32, m=32, k=2, pn_var=pn_var_at(1e-4))
    snr_db = 14.0
    linewidth = 1e-4
    offset_hz = 150e6
    ppm = 40.0
    start_offset = 0.3
    idle_symbols = 0
    ready_fraction = 1.0
    backpressure = False
    min_superframes = 8
    drain_cycles = 2000
    timeouts = None
    alias_limit = regs.SEQ_ALIAS_LIMIT_RESET
    reset_release = None

    @property
    def symbols(self):
        return 36_000 if self.lanes == 4 else 60_000

    @property
    def max_cycles(self):
        per_beat = 15.0 * self.lanes / 16.0
        return int((self.symbols + self.idle_symbols) / per_beat) + 40_000

    def controls(self):
        return default_controls(n0_default=n0_at(self.snr_db))

    def channel_config(self):
        config = super().channel_config()
        config.linewidth_ts = self.linewidth
        config.freq_offset_hz = self.offset_hz
        config.ppm = self.ppm
        config.timing_offset = 15.0 / 16.0 + self.start_offset
        config.jones = channel.random_jones(np.random.default_rng([self.seed, 3]))
        return config

    def ready_pattern(self):
        return always_ready()

    def connect_phase(self):
        self.env.scoreboard.run_model = lambda: run_sequenced(self.env.scoreboard)

    async def model_write(self, name, value, *ports):
        """Write a live control and give each model port its field, or the whole word."""
        await self.write(name, value)
        fields = [port if isinstance(port, tuple) else (port, value) for port in ports]
        for port, field in fields:
            self.env.scoreboard.markers.append(
                Marker("model", len(self.env.input.accepted),
                       lambda chain, what=port, word=field: chain.eq_control(0, what, word)))

    async def read_taps(self):
        """The 60 taps as (output, source, tap, real, imag)."""
        taps = []
        for output in range(2):
            for source in range(2):
                for tap in range(15):
                    await self.write("TAP_INDEX", (output << 5) | (source << 4) | tap)
                    word = await self.read("TAP_DATA")
                    real, imag = word & 0xFFFF, word >> 16
                    taps.append((output, source, tap, real - (real >> 15 << 16), imag - (imag >> 15 << 16)))
        return taps

    async def poll(self):
        while self.polling:
            value = await self.read("SEQ_STATUS")
            self.status_reads.append((self.env.counter.count, value))
            value = await self.read("FREQ_STATUS")
            self.freq_reads.append((self.env.counter.count, value))

    def idle_beats(self):
        count = int(self.idle_symbols / (15.0 * self.lanes / 16.0))
        zero = np.zeros((2, 2 * self.lanes), dtype=np.int64)
        return [InputBeat(zero.copy(), zero.copy()) for _ in range(count)]

    async def watch_reset(self):
        """The first cycle with aresetn high, in which the store's phase bit is 0."""
        previous = None
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            value = self.dut.aresetn.value
            if not value.is_resolvable:
                continue
            if int(value) and previous == 0:
                self.reset_release = self.env.counter.count
                return
            previous = int(value)

    async def run_phase(self):
        self.raise_objection()
        cocotb.start_soon(self.watch_reset())
        await self.begin(self.controls())
        self.env.registers.apb.log.setLevel("WARNING")
        await self.write_model_eq_settings()
        for state, value in (self.timeouts or {}).items():
            await self.write(TIMEOUT_REGISTERS[state], value)
        await self.write("SEQ_CTRL", regs.SEQ_CTRL_ENABLE)
        await self.cycles(4)
        self.start_status = await self.read("SEQ_STATUS")
        self.traffic_output = channel.generate(self.channel_config())

        self.status_reads = []
        self.freq_reads = []
        self.polling = True
        poller = cocotb.start_soon(self.poll())
        await self.stream_traffic(self.idle_beats() + list(self.traffic_output.beats))
        await self.cycles(self.drain_cycles)
        self.polling = False
        await poller
        await self.read_final_state()
        self.compare_states()
        self.drop_objection()

    async def write_model_eq_settings(self):
        """Equalizer settings under which the DD terms round to zero, so the model stays bit-true."""
        await self.model_write("EQ_SING", SING_CORRELATION_ONLY, "eq_sing")
        await self.model_write("EQ_STEP", EQ_STEP_NO_DD, "eq_step")
        await self.model_write("EQ_DD", EQ_DD_NO_TRACK, ("eq_dd_track", 0), ("eq_dd_settle", 0))

    async def read_final_state(self):
        self.final_status = await self.read("SEQ_STATUS")
        self.restart_count = await self.read("ACQ_RESTART_COUNT")
        self.fix_count = await self.read("ALIAS_FIX_COUNT")
        self.unit_status = {name: await self.read(name)
                            for name in ("FREQ_STATUS", "ALIAS_STATUS", "TIM_STATUS", "EQ_STATUS")}
        self.taps = await self.read_taps()

    async def stream_traffic(self, beats):
        self.send(beats)
        await self.env.input.wait_sent()

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def model(self):
        scoreboard = self.env.scoreboard
        return scoreboard.chain if scoreboard.chain is not None else scoreboard.run_model()

    def read_entries(self):
        """(last cycle seen in the old state, first cycle seen in the new, state) from the reads."""
        entries = []
        previous_cycle, previous_state = None, None
        for cycle, value in self.status_reads:
            state = value & 0x7
            if state != previous_state:
                entries.append((previous_cycle, cycle, state))
            previous_cycle, previous_state = cycle, state
        return entries

    def compare_states(self):
        """Log the states of the reads and of the model, so they show even when the LLRs differ."""
        chain = self.model()
        names = STATE_NAMES
        model_entries = [(None, SETTLE)]
        for cycle, state in chain.entries():
            if model_entries[-1][1] != state:
                model_entries.append((cycle, state))
        seen = self.read_entries()
        self.logger.info("model states: " + ", ".join(f"{names[state]} at {cycle}" for cycle, state in model_entries))
        self.logger.info("read states: " + ", ".join(f"{names[state]} between {low} and {high}"
                                                    for low, high, state in seen))
        self.logger.info(f"aresetn released in cycle {self.reset_release}")
        self.logger.info(f"SEQ_STATUS {self.final_status:#010x} at the end, model {chain.sequencer.status():#010x}; "
                         f"ACQ_RESTART_COUNT {self.restart_count}, model {chain.sequencer.restarts}; "
                         f"ALIAS_FIX_COUNT {self.fix_count}; {len(self.status_reads)} reads")
        self.model_entries = model_entries
        self.seen_entries = seen

        chain.freq.flush()
        model_status = {"FREQ_STATUS": chain.freq.status(), "ALIAS_STATUS": chain.alias.status(),
                        "TIM_STATUS": chain.tim_loop.status(), "EQ_STATUS": chain.eq_status()}
        self.status_differences = []
        for name, value in self.unit_status.items():
            self.logger.info(f"{name} {value:#010x}, model {model_status[name]:#010x}")
            # UPDATES counts the zero DD updates, which the model does not form
            mask = 0xFFFF if name == "EQ_STATUS" else 0xFFFFFFFF
            if (value ^ model_status[name]) & mask:
                self.status_differences.append(name)
        differ = [(output, source, tap, real, imag, int(chain.adapt.tap_i[output, source, tap]),
                   int(chain.adapt.tap_q[output, source, tap]))
                  for output, source, tap, real, imag in self.taps
                  if (real, imag) != (chain.adapt.tap_i[output, source, tap], chain.adapt.tap_q[output, source, tap])]
        self.tap_differences = differ

        # NCO step reads against the model's writes, which show from the cycle after
        writes = [(-(1 << 40), 0)] + [(cycle + 1, status & 0xFFFFFF) for cycle, status in chain.freq.status_log]
        starts = [cycle for cycle, _ in writes]
        self.step_mismatches = []
        for cycle, value in self.freq_reads:
            low = np.searchsorted(starts, cycle - 6, side="right") - 1
            high = np.searchsorted(starts, cycle, side="right")
            allowed = {step for _, step in writes[max(low, 0):high]}
            if value & 0xFFFFFF not in allowed:
                self.step_mismatches.append(f"cycle {cycle}: step {value & 0xFFFFFF:#08x}, model "
                                            f"{sorted(hex(step) for step in allowed)}")
        self.logger.info(f"{len(self.freq_reads)} FREQ_STATUS reads, {len(self.step_mismatches)} with a step "
                         f"the model does not hold: {self.step_mismatches[:3]}")
        self.logger.info(f"{len(differ)} of 60 taps differ from the model at the end: {differ[:6]}")
        self.log_flushes(chain)

    def log_flushes(self, chain):
        """The model's last rows and records of a lock generation, with the cycle lock_gen changes."""
        for change, gen in chain.gen_level.changes():
            rows = [entry for entry in chain.row_log if change - 40 <= entry[0] <= change + 10]
            records = [entry for entry in chain.record_log if change - 60 <= entry[0] <= change + 10]
            self.logger.info(f"lock_gen {gen} from cycle {change}: model rows (cycle, gen, block, left) {rows}, "
                             f"records (cycle, gen, block) {records}")

    def check_phase(self):
        chain = self.model()
        names = STATE_NAMES
        model_entries = self.model_entries
        seen = self.seen_entries

        assert self.start_status & 0x7 == SETTLE, f"SEQ_STATUS {self.start_status:#x} after ENABLE"
        # A restart from SETTLE shows in the reads only through the counts, and
        # a state of a few cycles only as the model's. A return to the state
        # read last through such short states shows in the reads only as the
        # timer starting again.
        late = []
        returns = []
        index = 1
        for (_, _, previous), (low, high, state) in zip(seen, seen[1:]):
            left = None
            while index < len(model_entries) and model_entries[index][1] != state:
                following = model_entries[index + 1][0] if index + 1 < len(model_entries) else None
                short = following is not None and following - model_entries[index][0] < UNSEEN_CYCLES
                hidden = left is not None and model_entries[index][1] == previous
                assert short or hidden, \
                    f"{names[model_entries[index][1]]} at {model_entries[index][0]} in the model was not read"
                if hidden:
                    returns.append((left, model_entries[index][0], previous))
                    left = None
                elif left is None:
                    left = model_entries[index][0]
                index += 1
            assert index < len(model_entries), f"{names[state]} read between {low} and {high}, not in the model"
            cycle = model_entries[index][0]
            if not low - ENTRY_SLACK_CYCLES <= cycle <= high + ENTRY_SLACK_CYCLES:
                late.append(f"{names[state]} read between {low} and {high}, model {cycle}")
            index += 1
        assert index == len(model_entries), f"the reads end before {names[model_entries[index][1]]} of the model"
        assert not late, late[:4]
        for left, back, state in returns:
            before = [value >> 16 for cycle, value in self.status_reads if cycle < left - ENTRY_SLACK_CYCLES]
            after = [value >> 16 for cycle, value in self.status_reads if cycle > back + ENTRY_SLACK_CYCLES]
            self.logger.info(f"{names[state]} entered again at {back} through states of a few cycles from {left}, "
                             f"TIMER read {before[-1:]} before and {after[:1]} after")
            assert before and after and after[0] < before[-1], \
                f"{names[state]} entered again at {back} in the model, TIMER read {before[-1:]} then {after[:1]}"
        assert model_entries and model_entries[-1][1] == LOCKED, "the model did not end in LOCKED"
        fixes = sum("ALIAS_FIX" in events for _, _, _, events in chain.seq_events)
        assert self.restart_count == chain.sequencer.restarts, "ACQ_RESTART_COUNT differs from the model"
        assert self.fix_count == fixes, f"ALIAS_FIX_COUNT {self.fix_count}, model {fixes}"
        assert self.final_status == chain.sequencer.status(), "SEQ_STATUS at the end differs from the model"
        assert not self.status_differences, f"{self.status_differences} at the end differ from the model"
        assert not self.tap_differences, f"{len(self.tap_differences)} taps differ from the model at the end"
        assert not self.step_mismatches, self.step_mismatches[:3]


# =============================================================================
# Cases
# =============================================================================
@pyuvm.test()
class SeqLock64Qam(SequencedAcquisition):
    """64-QAM, 14 dB, 1e-4, P = 32, K = 2 with a random rotation, +150 MHz and +40 ppm."""

    seed = 901


@pyuvm.test()
class SeqLockQpsk(SequencedAcquisition):
    """QPSK at 10 dB, −200 MHz and −60 ppm."""

    seed = 902
    frame = Settings(format=0, p=32, m=32, k=2, pn_var=pn_var_at(1e-4))
    snr_db = 10.0
    offset_hz = -200e6
    ppm = -60.0


@pyuvm.test()
class SeqXyShift(SequencedAcquisition):
    """The Y polarization two symbols late, so FRAME shifts the second row, here once per acquisition."""

    seed = 906
    xy_delay = 2

    def channel_config(self):
        config = super().channel_config()
        config.xy_delay = self.xy_delay
        return config

    def check_phase(self):
        super().check_phase()
        chain = self.model()
        assert chain.row_shifts, "the model sent no row shift"


@pyuvm.test()
class SeqSettleTimeout(SequencedAcquisition):
    """No input signal for the first 1,500 symbols with a SETTLE timeout of 512 symbols, so acquisition restarts twice."""

    seed = 903
    idle_symbols = 1_500
    timeouts = {SETTLE: 2}


@pyuvm.test()
class SeqRestartInLocked(SequencedAcquisition):
    """SEQ_CTRL.RESTART written in LOCKED with the input idle, then acquisition again from the centre spike."""

    seed = 905
    restart_symbol = 24_000

    @property
    def symbols(self):
        return 60_000

    async def stream_traffic(self, beats):
        split = int(self.restart_symbol / (15.0 * self.lanes / 16.0))
        self.send(beats[:split])
        await self.env.input.wait_sent()
        await self.cycles(RESTART_DRAIN_CYCLES)
        first_access = self.env.counter.count + 1
        await self.write("SEQ_CTRL", regs.SEQ_CTRL_ENABLE | regs.SEQ_CTRL_RESTART)
        self.env.scoreboard.markers.append(
            Marker("model", len(self.env.input.accepted), lambda chain: chain.seq_restart_write(first_access)))
        await self.cycles(4)
        self.send(beats[split:])
        await self.env.input.wait_sent()

    def check_phase(self):
        super().check_phase()
        names = [STATE_NAMES[state] for _, state in self.model_entries]
        assert names.count("LOCKED") >= 2, f"LOCKED entered once only: {names}"
