# =============================================================================
# test_restart.py : acquisition again from LOCKED by restart and enable
# =============================================================================
import math
from dataclasses import dataclass, field

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from top.rx_env import DRAIN_CYCLES, Marker, TrafficTest, always_ready, default_controls, whole_superframes
from top.test_seq_chain import EQ_DD_NO_TRACK, EQ_STEP_NO_DD, SING_CORRELATION_ONLY, SequencedAcquisition
from top.top_settings import n0_at, pn_var_at, rotation
from pkdmodel import accuracy, channel, frame, regs, twin_acq, twin_chain
from pkdmodel.beat import BITS_PER_DIM, Settings
from pkdmodel.chain import EQ_AT, EQ_OUT_AT
from pkdmodel.sequencer import CMA, FINE, FRAME, LOCKED, MANUAL, RDE, SETTLE, STATE_NAMES

# Product configuration registers
MON_CTRL_FEEDBACK = 8 | (1 << 8)
EQ_DD_PRODUCT = 12 | (8 << 8)

ACQUISITION_ORDER = [SETTLE, CMA, RDE, FRAME, FINE, LOCKED]
SYNC_HUNT = 0
SYNC_LOCK = 2
# Nets between the units, sampled once a cycle
PROBED_NETS = ("seq_state", "seq_restart", "seq_eq_restart", "seq_out_enable", "sync_enable", "sync_state",
               "sync_xy_offset", "sync_lof", "tim_lock", "agc_settled", "eq_converged")
# Acquisition must reach LOCKED within this many symbols (specification,
# chapter Acquisition sequencer, section Timers), here from each SEQ_CTRL write.
LOCK_LIMIT_SYMBOLS = 100_000
FEED_BEATS = 512
WATCH_CYCLES = 64
ENABLE_LOW_CYCLES = 100

# The reference of the data is the acquiring twin from reset on the same
# input. Its first superframes after LOCKED carry several percent of wrong
# bits while DD settles, so each superframe of the block is held to
# TWIN_FACTOR times the twin's rate at the same number of symbols after
# LOCKED, through the Poisson quantile of that mean so that a single error
# at a low rate does not fail it.
TWIN_SYMBOLS = 60_000
TWIN_FACTOR = 2.0
POISSON_QUANTILE = 0.999


# =============================================================================
# Independent error figures
# =============================================================================
def gray_qam_ber(fmt, snr_db):
    """Bit error rate of square Gray QAM on AWGN at Es/N0, hard decisions at the midpoints."""
    bits = BITS_PER_DIM[fmt]
    size = 1 << bits
    levels = np.arange(size) * 2.0 - (size - 1)
    symbol_energy = 2.0 * np.mean(levels**2)
    sigma = math.sqrt(symbol_energy / 10.0 ** (snr_db / 10.0) / 2.0)
    labels = [index ^ (index >> 1) for index in range(size)]
    edges = [-math.inf] + list((levels[:-1] + levels[1:]) / 2.0) + [math.inf]

    def below(value):
        return 0.5 * math.erfc(-value / (math.sqrt(2.0) * sigma)) if math.isfinite(value) else float(value > 0)

    wrong = 0.0
    for sent in range(size):
        for region in range(size):
            chance = below(edges[region + 1] - levels[sent]) - below(edges[region] - levels[sent])
            wrong += chance * bin(labels[sent] ^ labels[region]).count("1")
    return wrong / (size * bits)


def poisson_quantile(mean, probability):
    """Smallest count k with P(X <= k) >= probability for a Poisson mean."""
    # Terms are formed in logarithms, because exp(-mean) underflows for the
    # means of a whole lock.
    total = 0.0
    count = 0
    while True:
        total += math.exp(count * math.log(mean) - mean - math.lgamma(count + 1)) if mean > 0 else float(count == 0)
        if total >= probability:
            return count
        count += 1


# =============================================================================
# Cycle probe
# =============================================================================
class CycleProbe:
    """Samples the sequencer and frame sync nets in every cycle, in ReadOnly."""

    def __init__(self, test):
        self.test = test
        self.dut = test.dut
        self.handles = {}
        self.missing = []
        for name in PROBED_NETS:
            try:
                self.handles[name] = getattr(self.dut, name)
            except AttributeError:
                self.missing.append(name)
        self.first_cycle = None
        self.rows = []
        self.locked_entries = []
        self.running = False

    def start(self):
        self.running = True
        cocotb.start_soon(self.run())

    async def run(self):
        names = list(self.handles)
        handles = [self.handles[name] for name in names]
        self.names = names
        state = names.index("seq_state") if "seq_state" in names else None
        previous = None
        while self.running:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if self.first_cycle is None:
                self.first_cycle = self.test.env.counter.count
            row = [int(handle.value) for handle in handles]
            self.rows.append(row)
            if state is not None:
                if row[state] == LOCKED and previous != LOCKED:
                    self.locked_entries.append(self.first_cycle + len(self.rows) - 1)
                previous = row[state]

    def arrays(self):
        table = np.array(self.rows, dtype=np.int64).reshape(len(self.rows), len(self.names))
        return {name: table[:, column] for column, name in enumerate(self.names)}

    def last(self, name):
        return self.rows[-1][self.names.index(name)] if self.rows else None

    def last_cycle(self):
        return self.first_cycle + len(self.rows) - 1 if self.rows else None


@dataclass
class Episode:
    """Acquisition started by a SEQ_CTRL write with its first access cycle."""

    kind: str
    write_cycle: int
    beats_at_write: int
    counts_before: dict = field(default_factory=dict)
    counts_after: dict = field(default_factory=dict)
    irq_after: int = None
    read_cycles: tuple = (None, None)
    locked_cycle: int = None


@dataclass
class Leg:
    """One channel of a run, fed from a datapath reset, with the episodes written on it."""

    fmt: int
    snr_db: float
    angle: float
    seed: int
    output: object = None
    first_beat: int = 0
    first_cycle: int = 0
    last_cycle: int = None
    episodes: list = field(default_factory=list)


@dataclass
class SuperframeResult:
    cycle: int
    state: int
    lock: int
    start: int
    wrong: int
    bits: int
    age: float = 0.0
    wrong_x: int = 0

    @property
    def rate(self):
        return self.wrong / self.bits


# =============================================================================
# Checks shared by the cases
# =============================================================================
class RestartChecks:
    """Sequencer trace, counters and data quality of every acquisition of a run."""

    fmt = 2
    snr_db = 24.0
    linewidth = 1e-5
    angle = 0.961
    retardance = 0.0
    offset_units = -273_670
    ppm = -12.8
    superframes_per_lock = 3
    superframes_after_restart = 4

    @property
    def offset_hz(self):
        return self.offset_units * channel.BAUD / 2**24

    def restart_channel(self, config):
        config.seed = self.seed
        config.frame_offset = int(np.random.default_rng(self.seed).integers(0, self.frame.length))
        config.fmt = self.fmt
        config.snr_db = self.snr_db
        config.linewidth_ts = self.linewidth
        config.freq_offset_hz = self.offset_hz
        config.ppm = self.ppm
        config.jones = rotation(self.angle, self.retardance)
        config.timing_offset = float(np.random.default_rng([self.seed, 5]).random())
        return config

    def symbols_of(self, beats):
        return beats * 2 * self.lanes / channel.ADC_SAMPLES_PER_SYMBOL

    # -------------------------------------------------------------------------
    # Run helpers
    # -------------------------------------------------------------------------
    def start_probe(self):
        self.probe = CycleProbe(self)
        self.probe.start()
        self.episodes = []
        self.legs = []
        self.run_errors = []

    def start_leg(self, leg):
        """Take up the leg's channel settings and its traffic from the next accepted beat."""
        self.use_leg(leg)
        leg.output = channel.generate(self.channel_config())
        leg.first_beat = len(self.env.input.accepted)
        leg.first_cycle = self.env.counter.count
        self.traffic_output = leg.output
        self.legs.append(leg)

    def use_leg(self, leg):
        self.leg = leg
        self.fmt, self.snr_db, self.angle, self.seed = leg.fmt, leg.snr_db, leg.angle, leg.seed
        if leg.output is not None:
            self.traffic_output = leg.output

    def fed_out(self):
        return self.fed == len(self.traffic_output.beats) and not self.env.input.source.count()

    async def feed(self):
        beats = self.traffic_output.beats
        source = self.env.input.source
        while self.feeding and self.fed < len(beats):
            if source.count() < FEED_BEATS:
                chunk = beats[self.fed:self.fed + FEED_BEATS]
                self.send(chunk)
                self.fed += len(chunk)
            await self.cycles(WATCH_CYCLES)

    async def counts(self):
        return {name: await self.read(name) for name in ("LOF_COUNT", "ACQ_RESTART_COUNT")}

    async def write_seq_ctrl(self, kind, value):
        """Write SEQ_CTRL with the counts read and IRQ_STATUS cleared before it."""
        before = await self.counts()
        read_before = self.env.counter.count
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)
        write_cycle = await self.timed_write("SEQ_CTRL", value)
        episode = Episode(kind, write_cycle, len(self.env.input.accepted), before)
        episode.read_cycles = (read_before, None)
        self.leg.episodes.append(len(self.episodes))
        self.episodes.append(episode)
        return episode

    async def finish_acquisition(self, episode):
        """Wait for LOCKED and read the counts; False when LOCKED never came."""
        if not await self.until_locked(episode):
            return False
        episode.irq_after = await self.read("IRQ_STATUS")
        episode.counts_after = await self.counts()
        episode.read_cycles = (episode.read_cycles[0], self.env.counter.count)
        return True

    async def acquisition(self, kind, value):
        return await self.finish_acquisition(await self.write_seq_ctrl(kind, value))

    async def until_locked(self, episode):
        """Wait for seq_state LOCKED from the write's third cycle on."""
        while True:
            await self.cycles(WATCH_CYCLES)
            entries = [cycle for cycle in self.probe.locked_entries if cycle >= episode.write_cycle + 2]
            if entries:
                episode.locked_cycle = entries[0]
                return True
            spent = self.symbols_of(len(self.env.input.accepted) - episode.beats_at_write)
            if spent > LOCK_LIMIT_SYMBOLS or self.fed_out():
                self.run_errors.append(f"{episode.kind} written in cycle {episode.write_cycle}: LOCKED not "
                                       f"reached in {spent:.0f} symbols, seq_state {self.probe.last('seq_state')}")
                return False

    async def superframes_in_lock(self, episode, count):
        """Wait until count whole superframes have begun after LOCKED was entered."""
        while True:
            delivered = [beats for beats in whole_superframes(self.env.output.received)
                         if beats[0].cycle > episode.locked_cycle]
            if len(delivered) >= count:
                return True
            if self.fed_out():
                self.run_errors.append(f"only {len(delivered)} whole superframes after LOCKED of the "
                                       f"{episode.kind} in cycle {episode.write_cycle}, {count} awaited")
                return False
            await self.cycles(WATCH_CYCLES)

    # -------------------------------------------------------------------------
    # Sequencer checks
    # -------------------------------------------------------------------------
    def check_episode(self, episode, end_cycle):
        """The acquisition of one SEQ_CTRL write against the sequencer chapter, as error texts."""
        trace = self.trace
        first = self.probe.first_cycle
        errors = []
        name = f"{episode.kind} written in cycle {episode.write_cycle}"

        def at(net, cycle):
            return int(trace[net][cycle - first])

        def span(net, low, high):
            return trace[net][low - first:high - first + 1]

        settle = episode.write_cycle + 2
        end = min(end_cycle, self.probe.last_cycle())
        if at("seq_state", settle) != SETTLE:
            return [f"{name}: seq_state {STATE_NAMES.get(at('seq_state', settle))} two cycles after the write, "
                    f"expected SETTLE"]
        restarts = span("seq_restart", settle, end)
        if episode.kind == "restart" and not restarts[0]:
            errors.append(f"{name}: seq_restart low in cycle {settle}, in which seq_state shows SETTLE")
        if episode.kind == "enable" and np.any(restarts):
            errors.append(f"{name}: seq_restart pulsed in cycle {settle + int(np.flatnonzero(restarts)[0])} "
                          f"after ENABLE was set from MANUAL")

        # States in order
        states = span("seq_state", settle, end)
        changes = np.flatnonzero(np.diff(states)) + 1
        entries = [(settle, int(states[0]))] + [(settle + int(index), int(states[index])) for index in changes]
        locked = [index for index, (_, state) in enumerate(entries) if state == LOCKED]
        upto = entries[:locked[0] + 1] if locked else entries
        order = [state for _, state in upto]
        shown = ", ".join(f"{STATE_NAMES.get(state, state)} at {cycle}" for cycle, state in upto)
        self.logger.info(f"{name}: {shown}")
        if order != ACQUISITION_ORDER:
            errors.append(f"{name}: states {[STATE_NAMES.get(state, state) for state in order]}, expected "
                          f"SETTLE, CMA, RDE, FRAME, FINE, LOCKED")
            if len(order) < 3 or order[:3] != [SETTLE, CMA, RDE]:
                return errors
        cma = upto[1][0]
        rde = upto[2][0]

        # SETTLE left on a settled front end, not in a restart cycle
        leave = cma - 1
        if episode.kind == "restart" and at("tim_lock", settle + 1):
            errors.append(f"{name}: tim_lock high in cycle {settle + 1}, after the seq_restart that clears it")
        if leave == settle and at("seq_restart", settle):
            errors.append(f"{name}: SETTLE left in cycle {leave}, the cycle of seq_restart")
        settled = (span("tim_lock", settle, leave).astype(bool) & span("agc_settled", settle, leave).astype(bool)
                   & ~span("seq_restart", settle, leave).astype(bool))
        if not settled[-1]:
            errors.append(f"{name}: SETTLE left in cycle {leave} with tim_lock {at('tim_lock', leave)}, "
                          f"agc_settled {at('agc_settled', leave)} and seq_restart {at('seq_restart', leave)}")
        elif settled.argmax() != len(settled) - 1:
            errors.append(f"{name}: the front end settled in cycle {settle + int(settled.argmax())}, "
                          f"SETTLE left in cycle {leave}")

        # CMA ends on the convergence measure alone
        leave = rde - 1
        pulses = (span("seq_restart", settle, leave) | span("seq_eq_restart", settle, leave)).astype(bool)
        shielded = pulses.copy()
        shielded[1:] |= pulses[:-1]
        converged = span("eq_converged", settle, leave).astype(bool) & ~shielded
        converged = converged[cma - settle:]
        if not converged[-1]:
            errors.append(f"{name}: CMA left in cycle {leave} with eq_converged {at('eq_converged', leave)}, "
                          f"seq_restart or seq_eq_restart in that cycle or the one before "
                          f"{int(shielded[-1])}")
        elif converged.argmax() != len(converged) - 1:
            errors.append(f"{name}: CMA converged in cycle {cma + int(converged.argmax())}, left in cycle {leave}")
        self.logger.info(f"{name}: SETTLE for {cma - settle} cycles, CMA for {rde - cma} cycles, "
                         f"{int(np.count_nonzero(span('seq_eq_restart', cma, leave)))} CMA restarts")

        # Frame sync held in hunt from the cycle after SETTLE to the first cycle of RDE
        held = span("sync_state", settle + 1, rde)
        offsets = span("sync_xy_offset", settle + 1, rde)
        if np.any(held != SYNC_HUNT):
            cycle = settle + 1 + int(np.flatnonzero(held != SYNC_HUNT)[0])
            errors.append(f"{name}: sync_state {at('sync_state', cycle)} in cycle {cycle}, between SETTLE at "
                          f"{settle} and RDE at {rde}")
        if np.any(offsets != 0):
            cycle = settle + 1 + int(np.flatnonzero(offsets != 0)[0])
            errors.append(f"{name}: sync_xy_offset {at('sync_xy_offset', cycle)} in cycle {cycle}, between "
                          f"SETTLE at {settle} and RDE at {rde}")
        enable = span("sync_enable", settle, rde)
        if np.any(enable[:-1]) or not enable[-1]:
            wrong = settle + int(np.flatnonzero(enable[:-1])[0]) if np.any(enable[:-1]) else rde
            errors.append(f"{name}: sync_enable {at('sync_enable', wrong)} in cycle {wrong}, expected low from "
                          f"SETTLE at {settle} and high from RDE at {rde}")

        # Loss of frame
        was_locked = at("sync_state", settle) == SYNC_LOCK
        losses = span("sync_lof", settle, rde)
        expected = 1 if was_locked else 0
        if int(np.count_nonzero(losses)) != expected or (was_locked and not at("sync_lof", settle + 1)):
            pulse_cycles = [settle + int(index) for index in np.flatnonzero(losses)]
            errors.append(f"{name}: sync_lof pulses in cycles {pulse_cycles} from SETTLE to RDE, frame sync "
                          f"{'locked' if was_locked else 'not locked'} at SETTLE, so {expected} expected "
                          f"in cycle {settle + 1}")
        errors += self.check_counts(episode, name, was_locked)
        return errors

    def check_counts(self, episode, name, was_locked):
        """LOF_COUNT, ACQ_RESTART_COUNT and IRQ_STATUS across the episode."""
        errors = []
        if not episode.counts_after:
            return [f"{name}: counts not read after LOCKED"]
        low, high = episode.read_cycles
        first = self.probe.first_cycle
        window = slice(max(low - first, 0), high - first + 1)
        lof_pulses = int(np.count_nonzero(self.trace["sync_lof"][window]))
        restart_pulses = int(np.count_nonzero(self.trace["seq_restart"][window])
                             + np.count_nonzero(self.trace["seq_eq_restart"][window]))
        lof = episode.counts_after["LOF_COUNT"] - episode.counts_before["LOF_COUNT"]
        restarts = episode.counts_after["ACQ_RESTART_COUNT"] - episode.counts_before["ACQ_RESTART_COUNT"]
        expected_lof = 1 if was_locked else 0
        if lof != expected_lof or lof_pulses != expected_lof:
            errors.append(f"{name}: LOF_COUNT rose by {lof} with {lof_pulses} sync_lof pulses, frame sync "
                          f"{'locked' if was_locked else 'not locked'} at SETTLE, {expected_lof} expected")
        if restarts != restart_pulses:
            errors.append(f"{name}: ACQ_RESTART_COUNT rose by {restarts} with {restart_pulses} seq_restart and "
                          f"seq_eq_restart pulses")
        if episode.kind == "restart" and restarts < 1:
            errors.append(f"{name}: ACQ_RESTART_COUNT rose by {restarts}, the restart not counted")
        irq = episode.irq_after
        if episode.kind == "restart" and not irq & regs.IRQ_LOCK_LOSS:
            errors.append(f"{name}: IRQ_STATUS {irq:#05x} without LOCK_LOSS after a restart in LOCKED")
        if was_locked and not irq & regs.IRQ_LOSS_OF_FRAME:
            errors.append(f"{name}: IRQ_STATUS {irq:#05x} without LOSS_OF_FRAME after frame sync left lock")
        return errors

    # -------------------------------------------------------------------------
    # Data quality
    # -------------------------------------------------------------------------
    def measure_superframes(self):
        """Bit errors of every whole superframe against the channel superframe it decodes to."""
        output = self.traffic_output
        length = self.frame.p * self.frame.m
        layout = frame.FrameLayout(self.frame.p, self.frame.m)
        data = layout.kinds()[accuracy.TRAIN_LEN:] == frame.KIND_DATA
        width = 2 * BITS_PER_DIM[self.fmt]
        starts = [int(start) for start in np.flatnonzero(output.positions == 0)
                  if start + length <= len(output.positions)]
        first = self.probe.first_cycle
        states = self.trace["seq_state"]
        episodes = [self.episodes[index] for index in self.leg.episodes]
        writes = [episode.write_cycle for episode in episodes]
        end = self.leg.last_cycle if self.leg.last_cycle is not None else math.inf
        results = []
        for beats in whole_superframes(self.env.output.received):
            cycle = beats[0].cycle
            if not self.leg.first_cycle <= cycle < end:
                continue
            payload = accuracy.payload_llrs([entry.llr_beat for entry in beats])
            if payload.shape[1] != length - accuracy.TRAIN_LEN:
                self.quality_errors.append(f"superframe from cycle {cycle} holds {payload.shape[1]} symbols")
                continue
            hard = [(payload[pol][data][:, :width] < 0).astype(int) for pol in range(2)]
            best = None
            for start in starts:
                span = slice(start + accuracy.TRAIN_LEN, start + length)
                by_pol = [int(np.count_nonzero(hard[pol] != output.labels[pol][span][data][:, :width]))
                          for pol in range(2)]
                if best is None or sum(by_pol) < best[1]:
                    best = (start, sum(by_pol), by_pol[0])
            index = cycle - first
            state = int(states[index]) if 0 <= index < len(states) else None
            lock = sum(1 for write in writes if write < cycle) - 1
            locked = episodes[lock].locked_cycle if lock >= 0 else None
            age = best[0] + length / 2 - self.locked_symbol(locked) if locked is not None else math.nan
            results.append(SuperframeResult(cycle, state, lock, best[0], best[1], 2 * hard[0].size, age, best[2]))
        return results

    def locked_symbol(self, cycle):
        """Channel symbol at the equalizer output in the cycle LOCKED was entered."""
        beats = sum(1 for accepted, _ in self.env.input.accepted if accepted <= cycle - EQ_OUT_AT) \
            - self.leg.first_beat
        return beats * 2 * self.lanes * (1.0 + self.ppm * 1e-6) / channel.ADC_SAMPLES_PER_SYMBOL

    def twin_curve(self):
        """Error rate of the acquiring twin's superframes from reset, by symbols after its LOCKED."""
        output = self.traffic_output
        length = self.frame.p * self.frame.m
        layout = frame.FrameLayout(self.frame.p, self.frame.m)
        data = layout.kinds()[accuracy.TRAIN_LEN:] == frame.KIND_DATA
        starts = np.flatnonzero(output.positions == 0)
        count = int(TWIN_SYMBOLS / (15.0 * self.lanes / 16.0))
        acquired = twin_acq.run(twin_chain.samples_from_beats(output.beats[:count]), self.twin_config())
        if acquired.lock_symbol is None:
            return None
        curve = []
        for item in twin_acq.AcquiringResult(acquired).superframes():
            hard = [(item["llr"][pol][data] < 0).astype(int) for pol in range(2)]
            start = accuracy.channel_start(hard, output.labels, starts, data, length)
            if start is None:
                continue
            width = hard[0].shape[1]
            span = slice(start + accuracy.TRAIN_LEN, start + length)
            wrong = sum(int(np.count_nonzero(hard[pol] != output.labels[pol][span][data][:, :width]))
                        for pol in range(2))
            curve.append((item["symbol"] + length / 2 - acquired.lock_symbol, max(wrong, 0.5) / (2 * hard[0].size)))
        self.logger.info(f"acquiring twin: LOCKED at symbol {acquired.lock_symbol}, states "
                         f"{[(entry['state'], entry['symbol']) for entry in acquired.state_log]}; superframes "
                         f"(symbols after LOCKED, error rate) " + ", ".join(f"({age:.0f}, {rate:.5f})"
                                                                           for age, rate in curve[:10]))
        return curve

    def leg_name(self):
        return f"{('QPSK', '16-QAM', '64-QAM', '256-QAM')[self.fmt]} {self.snr_db:g} dB, {self.angle:g} rad"

    def twin_config(self):
        point = accuracy.Point(self.fmt, self.snr_db, self.linewidth)
        return accuracy.acquiring_config(point, self.lanes, self.frame.p, self.frame.m, self.frame.k,
                                         eq_dd=EQ_DD_PRODUCT)

    def check_quality(self, results, locks):
        """Each lock in locks: every whole superframe sent in it against the twin at the same age."""
        curve = self.twin_curve()
        if not curve:
            return ["the acquiring twin sent no superframe after LOCKED, so the data cannot be judged"]
        ages = np.array([age for age, _ in curve])
        logs = np.log([rate for _, rate in curve])
        errors = []
        awgn = gray_qam_ber(self.fmt, self.snr_db)
        for lock, (label, needed) in locks.items():
            chosen = [item for item in results if item.state == LOCKED and item.lock == lock]
            references = [float(np.exp(np.interp(item.age, ages, logs))) for item in chosen]
            wrong = sum(item.wrong for item in chosen)
            bits = sum(item.bits for item in chosen)
            expected = sum(reference * item.bits for reference, item in zip(references, chosen))
            self.logger.info(f"{label}: {len(chosen)} whole superframes in LOCKED, {wrong} of {bits} bits wrong, "
                             f"twin at the same ages {expected:.0f}, Gray QAM on the AWGN alone {awgn * bits:.1f}; "
                             f"(symbols after LOCKED, rate, share in X, twin) " + ", ".join(
                                 f"({item.age:.0f}, {item.rate:.5f}, {item.wrong_x / max(item.wrong, 1):.2f}, "
                                 f"{reference:.5f})"
                                 for item, reference in zip(chosen, references)))
            if len(chosen) < needed:
                errors.append(f"{label}: {len(chosen)} whole superframes sent in LOCKED, {needed} needed")
            for item, reference in zip(chosen, references):
                allowed = poisson_quantile(TWIN_FACTOR * reference * item.bits, POISSON_QUANTILE)
                if item.wrong > allowed:
                    errors.append(f"{label}: superframe from cycle {item.cycle} (channel symbol {item.start}, "
                                  f"{item.age:.0f} symbols after LOCKED) has {item.rate:.2%} of its bits wrong, "
                                  f"the twin {reference:.2%}, at most {allowed} of {item.bits} allowed")
                    break
            allowed = poisson_quantile(TWIN_FACTOR * expected, POISSON_QUANTILE)
            if chosen and wrong > allowed:
                errors.append(f"{label}: {wrong} of {bits} bits wrong, more than {allowed} allowed at "
                              f"{TWIN_FACTOR:g} times the twin")
        others = [item for item in results if item.state != LOCKED]
        if others:
            self.logger.info(f"{len(others)} whole superframes began outside LOCKED: " + ", ".join(
                f"{STATE_NAMES.get(item.state, item.state)} at {item.cycle} {item.rate:.5f}" for item in others))
        return errors

    def check_output_enable(self):
        """seq_out_enable high in LOCKED, frame lock in MANUAL and low in every other state, cycle by cycle."""
        states = self.trace["seq_state"]
        expected = np.where(states == MANUAL, self.trace["sync_state"] == SYNC_LOCK, states == LOCKED)
        wrong = np.flatnonzero(self.trace["seq_out_enable"] != expected)
        if not len(wrong):
            return []
        cycle = self.probe.first_cycle + int(wrong[0])
        return [f"seq_out_enable {int(self.trace['seq_out_enable'][wrong[0]])} in cycle {cycle} with seq_state "
                f"{STATE_NAMES.get(int(states[wrong[0]]))} and sync_state {int(self.trace['sync_state'][wrong[0]])}, "
                f"{len(wrong)} such cycles"]

    def log_cuts(self):
        """Each discard beat on m_axis with the fall of seq_out_enable before it and the beats it ends."""
        enable = self.trace["seq_out_enable"]
        falls = [self.probe.first_cycle + int(index) + 1 for index in np.flatnonzero(np.diff(enable) < 0)]
        count = 0
        for item in self.env.output.received:
            if item is None:
                count = 0
                continue
            count += 1
            if item.llr_beat.tlast and item.llr_beat.tuser.discard:
                fall = max((cycle for cycle in falls if cycle <= item.cycle), default=None)
                self.logger.info(f"discard beat on m_axis in cycle {item.cycle} after {count - 1} beats, "
                                 f"seq_out_enable fell in cycle {fall}")
            if item.llr_beat.tlast:
                count = 0

    # -------------------------------------------------------------------------
    # Verdict
    # -------------------------------------------------------------------------
    def connect_phase(self):
        super().connect_phase()
        scoreboard = self.env.scoreboard
        compare = scoreboard.check_phase

        # The scoreboard checks first, bottom up, so every check of the case
        # runs from there and the failures are reported together.
        def check_all():
            failures = []
            for check in (self.restart_verdict, self.case_checks, compare):
                try:
                    check()
                except AssertionError as error:
                    failures.append(str(error))
            assert not failures, " | ".join(failures)

        scoreboard.check_phase = check_all

    def check_phase(self):
        pass

    def case_checks(self):
        pass

    def restart_verdict(self):
        errors = list(self.run_errors)
        if self.probe.missing:
            errors.append(f"nets {', '.join(self.probe.missing)} not found in this build, so the trace checks "
                          f"cannot run")
            for text in errors:
                self.logger.error(text)
            raise AssertionError(errors[0])
        self.trace = self.probe.arrays()
        for number, episode in enumerate(self.episodes):
            following = self.episodes[number + 1].write_cycle if number + 1 < len(self.episodes) else None
            end = following if following is not None else self.probe.last_cycle()
            errors += self.check_episode(episode, end)
        errors += self.check_output_enable()
        self.log_cuts()
        self.quality_errors = []
        for leg in self.legs:
            self.use_leg(leg)
            errors += self.check_quality(self.measure_superframes(), self.locks())
        errors += self.quality_errors
        for text in errors:
            self.logger.error(text)
        assert not errors, f"{errors[0]} ({len(errors)} errors)"

    def locks(self):
        """Index within the leg and the whole superframes that each lock must send in LOCKED, by label."""
        names = {"enable": "lock after ENABLE set", "restart": "lock after the restart"}
        found = {}
        for index, number in enumerate(self.leg.episodes):
            episode = self.episodes[number]
            label = "first lock from reset" if index == 0 else names[episode.kind]
            needed = self.superframes_after_restart if episode.kind == "restart" else self.superframes_per_lock
            found[index] = (f"{label} ({episode.write_cycle}, {self.leg_name()})", needed)
        return found


# =============================================================================
# Product configuration
# =============================================================================
class RestartFromLocked(RestartChecks, TrafficTest):
    """The product configuration from reset to LOCKED, ENABLE cleared and set, then RESTART written in LOCKED.

    The taps start at the centre spike and the input never pauses. The
    sequencer trace of each acquisition, the counters and the bit errors of
    every superframe sent in LOCKED are checked. The sequenced chain model
    does not time the DD terms, so the LLRs are not compared here.
    """

    compare_output = False
    ready_fraction = 1.0
    backpressure = False
    min_superframes = 0
    toggle_enable = True
    channel_symbols = 160_000

    @property
    def frame(self):
        return Settings(format=self.fmt, p=32, m=32, k=2, pn_var=pn_var_at(self.linewidth))

    @property
    def max_cycles(self):
        return int(self.channel_symbols / (15.0 * self.lanes / 16.0)) + 40_000

    def ready_pattern(self):
        return always_ready()

    def channel_config(self):
        config = super().channel_config()
        config.symbols = self.channel_symbols
        return self.restart_channel(config)

    def plan(self):
        """Channels of the run as (format, SNR, rotation, seed), each fed from a datapath reset."""
        return [(self.fmt, self.snr_db, self.angle, self.seed)]

    async def run_phase(self):
        self.raise_objection()
        legs = [Leg(*entry) for entry in self.plan()]
        self.use_leg(legs[0])
        await self.begin()
        self.env.registers.apb.log.setLevel("WARNING")
        await self.write("MON_CTRL", MON_CTRL_FEEDBACK)
        await self.write("EQ_DD", EQ_DD_PRODUCT)
        self.start_probe()
        for number, leg in enumerate(legs):
            if number:
                await self.next_leg(leg)
            else:
                self.start_leg(leg)
            self.fed = 0
            self.feeding = True
            feeder = cocotb.start_soon(self.feed())
            done = await self.sequence()
            self.feeding = False
            await feeder
            if not done:
                break
        self.probe.running = False
        await self.cycles(2)
        self.drop_objection()

    async def next_leg(self, leg):
        """MANUAL, a datapath reset and, for another format, a commit, all with the input idle."""
        self.env.input.source.clear()
        await self.env.input.wait_sent()
        await self.write("SEQ_CTRL", 0)
        self.legs[-1].last_cycle = self.env.counter.count
        await self.reset_datapath()
        await self.cycles(DRAIN_CYCLES)
        if leg.fmt != self.fmt:
            self.use_leg(leg)
            await self.commit(self.frame, wait_cycles=300)
        self.start_leg(leg)

    async def sequence(self):
        """The acquisitions of one leg; False when one of them did not end."""
        if not await self.acquisition("enable", regs.SEQ_CTRL_ENABLE):
            return False
        if not await self.superframes_in_lock(self.episodes[-1], self.superframes_per_lock):
            return False
        if self.toggle_enable:
            await self.write("SEQ_CTRL", 0)
            await self.cycles(ENABLE_LOW_CYCLES)
            if not await self.acquisition("enable", regs.SEQ_CTRL_ENABLE):
                return False
            if not await self.superframes_in_lock(self.episodes[-1], self.superframes_per_lock):
                return False
        if not await self.acquisition("restart", regs.SEQ_CTRL_ENABLE | regs.SEQ_CTRL_RESTART):
            return False
        return await self.superframes_in_lock(self.episodes[-1], self.superframes_after_restart)


@pyuvm.test()
class RestartReported64Qam(RestartFromLocked):
    """64-QAM at 24 dB with a rotation of 0.961 rad, as reported at LANES = 4."""

    seed = 1301


@pyuvm.test()
class RestartRotation062(RestartFromLocked):
    """64-QAM at 24 dB with a rotation of 0.62 rad, as reported at LANES = 16."""

    seed = 1302
    angle = 0.62


# =============================================================================
# Against the sequenced chain model
# =============================================================================
class RestartModelCompare(RestartChecks, SequencedAcquisition):
    """SEQ_CTRL.RESTART written in LOCKED while the input flows, with every LLR against the sequenced chain model.

    The equalizer settings are those of test_seq_chain, so the model holds the
    taps and the LLRs through LOCKED. The restart write reaches the model by
    its first access cycle, before the model runs that cycle.
    """

    channel_symbols = 120_000

    @property
    def frame(self):
        return Settings(format=self.fmt, p=32, m=32, k=2, pn_var=pn_var_at(self.linewidth))

    @property
    def symbols(self):
        return self.channel_symbols

    def channel_config(self):
        return self.restart_channel(super().channel_config())

    def controls(self):
        return default_controls(n0_default=n0_at(self.snr_db))

    def twin_config(self):
        """The twin with the equalizer settings of the case and N0_DEFAULT in place of the estimate."""
        point = accuracy.Point(self.fmt, self.snr_db, self.linewidth)
        config = accuracy.acquiring_config(point, self.lanes, self.frame.p, self.frame.m, self.frame.k,
                                           n0_feedback=False, eq_dd=EQ_DD_NO_TRACK)
        settings = config.settings
        settings.dd_shift = (EQ_STEP_NO_DD >> 16) & 0x1F
        settings.pilot_gain = (EQ_STEP_NO_DD >> 24) & 0x3
        settings.sing_training = bool(SING_CORRELATION_ONLY & 0x2)
        settings.n0_default = float(n0_at(self.snr_db))
        return config

    async def run_phase(self):
        self.raise_objection()
        cocotb.start_soon(self.watch_reset())
        await self.begin(self.controls())
        self.env.registers.apb.log.setLevel("WARNING")
        await self.write_model_eq_settings()
        self.start_probe()
        self.start_leg(Leg(self.fmt, self.snr_db, self.angle, self.seed))
        first = await self.write_seq_ctrl("enable", regs.SEQ_CTRL_ENABLE)
        await self.cycles(4)
        self.start_status = await self.read("SEQ_STATUS")

        self.status_reads = []
        self.freq_reads = []
        self.polling = True
        poller = cocotb.start_soon(self.poll())
        self.fed = 0
        self.feeding = True
        feeder = cocotb.start_soon(self.feed())
        await self.restart_sequence(first)
        self.feeding = False
        await feeder
        await self.env.input.wait_sent()
        await self.cycles(self.drain_cycles)
        self.polling = False
        await poller
        self.probe.running = False

        await self.read_final_state()
        self.compare_states()
        self.drop_objection()

    async def restart_sequence(self, first):
        if not await self.finish_acquisition(first):
            return
        if not await self.superframes_in_lock(first, self.superframes_per_lock):
            return
        episode = await self.write_seq_ctrl("restart", regs.SEQ_CTRL_ENABLE | regs.SEQ_CTRL_RESTART)
        self.mark_restart(episode.write_cycle)
        if await self.finish_acquisition(episode):
            await self.superframes_in_lock(episode, self.superframes_after_restart)

    def mark_restart(self, write_cycle):
        """The model takes the write before the first beat that runs it past the write's next cycle."""
        position = sum(1 for cycle, _ in self.env.input.accepted if cycle + EQ_AT < write_cycle + 1)
        self.env.scoreboard.markers.append(
            Marker("model", position, lambda chain: chain.seq_restart_write(write_cycle)))

    def case_checks(self):
        SequencedAcquisition.check_phase(self)


@pyuvm.test()
class RestartAgainstModel(RestartModelCompare):
    """64-QAM at 24 dB with a rotation of 0.961 rad, -81.6 MHz and -12.8 ppm."""

    seed = 1311


# =============================================================================
# Rotations and formats
# =============================================================================
@pyuvm.test()
class RestartRotationSweep(RestartFromLocked):
    """Three channels in the range where the fault was seen, each from a datapath reset to LOCKED and a restart."""

    seed = 1321
    toggle_enable = False

    def plan(self):
        return [(2, 24.0, 0.58, 1321), (2, 24.0, 0.78, 1322), (1, 20.0, 0.90, 1323)]
