# =============================================================================
# test_monitors.py : signal monitors, N0 feedback and soft-output range
# =============================================================================
from dataclasses import replace

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from top.rx_env import default_controls, whole_superframes
from top.test_carrier import TAPE, CarrierTest
from top.top_settings import n0_at, pn_var_at
from pkdmodel import em, kalman
from pkdmodel.beat import BSEQ_W, Settings

SNR_TOLERANCE_DB = 0.5
READ_PERIOD = 1500
READINGS = ("MON_SNR", "MON_EVM_PILOT", "MON_EVM_DATA", "N0_ESTIMATE")
N0_VALID = 1 << 31
N0_FEEDBACK = 1 << 8
LLR_SCALE_MAX = (1 << 28) - 1
V2_MAX = (1 << 30) - 1
RATIO_INPUT_MAX = (1 << 20) - 1
TWIN_N0_PASSES = 5
TWIN_N0_SETTLED = 0.01
MIN_COMPARED_SUPERFRAMES = 20


def reading_db(value, full_scale):
    return 10.0 * np.log10(max(value, 1) / full_scale)


# =============================================================================
# Base test
# =============================================================================
class MonitorTest(CarrierTest):
    """Carrier traffic with the monitors read during and after it.

    Every set of readings taken between two equal reads of MON_STATUS is
    compared with the model's window of that count, and the last set with the
    model's last window. pilot_slip and sf_sent are counted at the pkd_rx
    wires of the same names.
    """

    avg_log2 = 8
    n0_feedback = False
    measure = False
    check_latency = False
    snr_steps = ()
    min_windows = 2

    def controls(self):
        return default_controls(n0_default=n0_at(self.snr_db), n0_feedback=self.n0_feedback,
                                mon_avg_log2=self.avg_log2)

    def mon_ctrl_word(self, controls):
        return (controls.mon_avg_log2 & 0xF) | (N0_FEEDBACK if controls.n0_feedback else 0)

    async def apply_controls(self, controls):
        await super().apply_controls(controls)
        await self.write("MON_CTRL", self.mon_ctrl_word(controls))

    def channel_config(self):
        config = super().channel_config()
        config.snr_steps = self.snr_steps
        return config

    # -------------------------------------------------------------------------
    # Observation
    # -------------------------------------------------------------------------
    async def count_pulses(self):
        dut = self.dut
        self.slip_pulses = [0, 0]
        self.sent_pulses = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not int(dut.aresetn.value):
                continue
            slip = int(dut.pilot_slip.value)
            self.slip_pulses[0] += slip & 1
            self.slip_pulses[1] += (slip >> 1) & 1
            self.sent_pulses += int(dut.sf_sent.value)

    async def read_set(self):
        """One consistent set of readings, or None when a window completed meanwhile."""
        before = await self.read("MON_STATUS")
        values = {name: await self.read(name) for name in READINGS}
        after = await self.read("MON_STATUS")
        if before != after:
            return None
        values["MON_STATUS"] = after
        return values

    async def sample_readings(self):
        while True:
            await self.cycles(READ_PERIOD)
            values = await self.read_set()
            if values is not None:
                self.samples.append(values)

    async def traffic(self):
        self.samples = []
        cocotb.start_soon(self.count_pulses())
        sampler = cocotb.start_soon(self.sample_readings())
        await self.stream(self.traffic_output.beats)
        sampler.cancel()
        self.final = None
        for _ in range(4):
            self.final = await self.read_set()
            if self.final is not None:
                break

    async def after_traffic(self):
        await super().after_traffic()
        self.mon_ctrl = await self.read("MON_CTRL")

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def check_phase(self):
        super().check_phase()
        chain = self.env.scoreboard.chain
        readings = chain.monitor.readings
        self.logger.info(f"model: {len(readings)} monitor windows, slips {chain.monitor.slips}; "
                         f"{len(self.samples)} sets read during traffic")
        assert self.mon_ctrl == self.mon_ctrl_word(self.live_controls), f"MON_CTRL {self.mon_ctrl:#x}"
        assert len(readings) >= self.min_windows, f"{len(readings)} windows in the model"
        assert self.final is not None, "no consistent set of readings after the traffic"
        for values in self.samples + [self.final]:
            self.check_set(values, readings)
        last = readings[-1]
        assert self.final["MON_STATUS"] == last.count, \
            f"MON_STATUS {self.final['MON_STATUS']} after the traffic, model {last.count}"
        self.check_pulses(chain)

    def check_set(self, values, readings):
        count = values["MON_STATUS"]
        if count == 0:
            for name in READINGS:
                assert values[name] == 0, f"{name} {values[name]:#x} before the first window"
            return
        assert count <= len(readings), f"MON_STATUS {count}, model {len(readings)} windows"
        want = readings[count - 1]
        for name in READINGS:
            assert values[name] == want.register(name), \
                f"window {count}: {name} {values[name]:#010x}, model {want.register(name):#010x}"

    def check_pulses(self, chain):
        slips = chain.monitor.slips
        assert self.slip_pulses == slips, f"pilot_slip pulses {self.slip_pulses}, model {slips}"
        sent = len(whole_superframes(self.env.output.received))
        assert self.sent_pulses == sent, f"sf_sent pulses {self.sent_pulses}, {sent} whole superframes received"
        if not self.backpressure:
            model_sent = sum(1 for segment in chain.segments() for item in segment
                             if item.complete and not item.discarded)
            assert sent == model_sent, f"{sent} whole superframes, model {model_sent}"


# =============================================================================
# Readings against the channel
# =============================================================================
class AccuracyTest(MonitorTest):
    """Readings within 0.5 dB of the channel's Es/N0 over windows of 1,024 pilots."""

    frame = Settings(format=2, p=16, m=64, k=2, pn_var=pn_var_at(1e-4))
    avg_log2 = 10
    symbols = 60_000
    max_cycles = 400_000

    def check_phase(self):
        super().check_phase()
        measured = [item for item in self.samples + [self.final] if item["MON_STATUS"] > 0]
        seen = {}
        for values in measured:
            seen[values["MON_STATUS"]] = values
        errors = []
        for count, values in sorted(seen.items()):
            snr = values["MON_SNR"]
            estimates = {
                "X": reading_db(snr & 0xFFFF, 64),
                "Y": reading_db(snr >> 16, 64),
                "N0": -reading_db(values["N0_ESTIMATE"] & 0xFFFFFF, 512**2),
            }
            # The pilot EVM keeps the whole error after derotation, so it is logged and not held to the channel
            evm = [-reading_db((values["MON_EVM_PILOT"] >> shift) & 0xFFFF, 65536) for shift in (0, 16)]
            text = ", ".join(f"{name} {value:.2f}" for name, value in estimates.items())
            self.logger.info(f"window {count}: SNR {text} dB against {self.snr_db:.1f} dB, "
                             f"pilot EVM {evm[0]:.2f} and {evm[1]:.2f} dB")
            for name, value in estimates.items():
                if abs(value - self.snr_db) > SNR_TOLERANCE_DB:
                    errors.append(f"window {count}: {name} {value:.2f} dB, channel {self.snr_db:.1f} dB")
        assert seen, "no window read"
        assert not errors, "; ".join(errors[:6])


@pyuvm.test()
class MonitorSnr10Db(AccuracyTest):
    seed = 301
    snr_db = 10.0


@pyuvm.test()
class MonitorSnr15Db(AccuracyTest):
    seed = 302
    snr_db = 15.0


@pyuvm.test()
class MonitorSnr20Db(AccuracyTest):
    seed = 303
    snr_db = 20.0


# =============================================================================
# N0 feedback across an SNR step
# =============================================================================
@pyuvm.test()
class N0FeedbackSnrStep(MonitorTest):
    """N0 from the estimate, 64-pilot windows, and the SNR falling from 17 to 11 dB.

    Every LLR is compared with the model across the switches, and the smoother
    must switch N0 several times in the run.
    """

    seed = 311
    snr_db = 17.0
    avg_log2 = 6
    n0_feedback = True
    symbols = 60_000
    max_cycles = 400_000
    min_superframes = 20
    low_snr_db = 11.0
    snr_steps = ((30_000, low_snr_db),)

    def check_phase(self):
        super().check_phase()
        chain = self.env.scoreboard.chain
        switches = chain.kalman.switches
        self.logger.info(f"N0 switches of the smoother (block, gen, bank, N0): {switches}")
        assert len(switches) >= 3, f"{len(switches)} N0 switches in the model"
        # The estimate must follow the step. Its absolute error is the subject of the accuracy tests.
        first = switches[0][3]
        last = switches[-1][3]
        drop = 10 * np.log10(last / first)
        step = self.snr_db - self.low_snr_db
        assert abs(drop - step) < 1.0, f"N0 rose by {drop:.2f} dB from {first} to {last}, the step is {step} dB"
        assert self.final["N0_ESTIMATE"] & N0_VALID, "N0_ESTIMATE.VALID clear"
        # the LLR scale of the last superframes follows the estimate, not N0_DEFAULT
        assert chain.kalman.bound[chain.active_epoch].n0 != self.live_controls.n0_default


# =============================================================================
# Loss of frame
# =============================================================================
@pyuvm.test()
class MonitorsAcrossLossOfFrame(MonitorTest):
    """Loss of frame at P = 16 and K = 4 empties the window and keeps the readings.

    Windows complete before and after the relock, and the count goes on
    across it.
    """

    seed = 341
    frame = Settings(format=2, p=16, m=64, k=4, pn_var=pn_var_at(1e-4))
    symbols = 40_000
    max_cycles = 300_000
    min_superframes = 4
    backpressure = True

    def channel_config(self):
        config = super().channel_config()
        config.frame_offset = 0
        config.scrambled_trainings = (13, 14, 15)
        return config

    async def after_traffic(self):
        await super().after_traffic()
        assert await self.read("LOF_COUNT") == 1, "one loss of frame expected"

    def check_phase(self):
        super().check_phase()
        chain = self.env.scoreboard.chain
        kinds = [event.kind for event in chain.sync.events]
        assert kinds.count("lof") == 1 and kinds.count("lock") == 2, kinds
        generations = sorted({reading.gen for reading in chain.monitor.readings})
        assert len(generations) == 2, f"windows of generations {generations}, both locks expected"


# =============================================================================
# Each format at the ends of the range
# =============================================================================
class RangeTest(MonitorTest):
    """Every LLR against the model and BER and GMI against the twin.

    No record field or EM scale may saturate for any N0 that the smoother
    used in the run.
    """

    # The twin is compared after the monitor and saturation checks, so that a
    # BER or GMI miss cannot hide a failure of those.
    measure = False
    measure_last = True
    symbols = 22_000
    min_windows = 1

    def check_phase(self):
        super().check_phase()
        chain = self.env.scoreboard.chain
        used = [self.live_controls.n0_default] + [item[3] for item in chain.kalman.switches]
        for n0 in sorted(set(used)):
            gains = kalman.compute_gains(self.frame.with_recip(), n0)
            ratio_input = (gains.llr_scale + 128) >> 8
            self.logger.info(f"N0 {n0}: REC_LLR_SCALE {gains.llr_scale}, REC_V2 {gains.v2}, "
                             f"ratio scale input {ratio_input}")
            assert gains.llr_scale < LLR_SCALE_MAX, f"REC_LLR_SCALE saturates at N0 {n0}"
            assert gains.v2 < V2_MAX, f"REC_V2 saturates at N0 {n0}"
            assert ratio_input < RATIO_INPUT_MAX, f"EM ratio scale saturates at N0 {n0}"
            assert em.ratio_scale(gains.llr_scale, self.frame.format)[0] < 1 << 16, f"EM ratio mantissa at N0 {n0}"
        if self.measure_last:
            self.measure_against_twin()


def pilot_n0(derotated, known):
    """N0 of the monitors in double precision, from the pilots of both polarizations.

    u is the amplitude along the known point times sqrt(2). Its pooled
    variance over the mean power of u, times 2·Es, refers the noise to the
    nominal scale.
    """
    means, variances = [], []
    for pol in range(2):
        u = np.sign(known[pol].real) * derotated[pol].real + np.sign(known[pol].imag) * derotated[pol].imag
        means.append(np.mean(u))
        variances.append(np.var(u))
    return 2.0 * 512**2 * sum(variances) / sum(mean**2 for mean in means)


class FeedbackRangeTest(RangeTest):
    """Range case with the smoother and the LLR scale on the N0 estimate.

    At 30 dB the receiver's own noise exceeds the channel's, so the channel's
    N0 would make every LLR too confident. The twin runs on the store input of
    the model, which carries that noise, so it is given the N0 that the
    monitors' estimator finds in double precision in the twin's own derotated
    grid pilots over the compared superframes. The twin is rerun with that N0
    until it moves by less than 1 %. Only superframes that start after the first superframe that uses an
    estimate are compared, because the earlier ones use N0_DEFAULT.
    """

    n0_feedback = True
    symbols = 60_000
    first_switch = None

    def switch_beat(self):
        """Tape beat of the first switch of the smoother to an estimate."""
        switches = self.env.scoreboard.chain.kalman.switches
        assert switches, "the smoother never switched to an N0 estimate"
        block, gen = switches[0][:2]
        # a pilot in lane 0 starts the beat's own block, any other the next one
        blocks = {block, (block - 1) % (1 << BSEQ_W)}
        for index, sym_beat in enumerate(TAPE):
            tag = sym_beat.tag
            if tag.sync and tag.gen == gen and tag.block_seq in blocks:
                return index
        raise AssertionError(f"switch block {block} of generation {gen} not found in the store input")

    def compared_piece(self, piece):
        if self.first_switch is None:
            self.first_switch = self.switch_beat()
            self.pieces_after_switch = 0
        if piece["beats"][0] <= self.first_switch:
            return False
        self.pieces_after_switch += 1
        return self.pieces_after_switch > 1

    def run_twin(self, stream, known, reference, twin_settings, positions, compared):
        grid = compared & (positions % twin_settings.p == 0)
        n0 = twin_settings.n0
        history = [n0]
        for _ in range(TWIN_N0_PASSES):
            settings = replace(twin_settings, n0=n0)
            results = super().run_twin(stream, known, reference, settings, positions, compared)
            chosen = [grid & results[pol]["valid"] for pol in range(2)]
            estimate = float(pilot_n0([results[pol]["derotated"][chosen[pol]] for pol in range(2)],
                                      [reference[pol][chosen[pol]] for pol in range(2)]))
            history.append(estimate)
            if abs(estimate / n0 - 1.0) < TWIN_N0_SETTLED:
                break
            n0 = estimate
        self.twin_n0 = n0
        self.logger.info("twin N0 from its pilots, pass by pass: " + ", ".join(f"{item:.1f}" for item in history))
        assert abs(history[-1] / n0 - 1.0) < TWIN_N0_SETTLED, \
            f"twin N0 did not settle in {TWIN_N0_PASSES} passes: {history}"
        return results

    def measure_against_twin(self):
        # Check the count even when BER or GMI miss, because a short
        # comparison must not pass for an accuracy miss.
        self.compared_superframes = None
        try:
            super().measure_against_twin()
        except AssertionError:
            self.check_compared()
            raise
        self.check_compared()

    def check_compared(self):
        if self.compared_superframes is None:
            return
        switches = self.env.scoreboard.chain.kalman.switches
        used = [item[3] for item in switches]
        self.logger.info(f"N0 of the smoother after each switch: {used}, twin {self.twin_n0:.1f}, "
                         f"channel {n0_at(self.snr_db)}; {self.compared_superframes} superframes compared")
        assert self.compared_superframes >= MIN_COMPARED_SUPERFRAMES, \
            f"{self.compared_superframes} superframes on the estimate compared with the twin"


def range_frame(fmt, linewidth):
    return Settings(format=fmt, p=32, m=32, k=2, pn_var=pn_var_at(linewidth))


@pyuvm.test()
class RangeQpsk5Db(RangeTest):
    seed = 321
    frame = range_frame(0, 1e-4)
    snr_db = 5.0


@pyuvm.test()
class RangeQpsk30Db(FeedbackRangeTest):
    seed = 322
    frame = range_frame(0, 1e-4)
    snr_db = 30.0


@pyuvm.test()
class Range16Qam5Db(RangeTest):
    seed = 323
    frame = range_frame(1, 1e-4)
    snr_db = 5.0


@pyuvm.test()
class Range16Qam30Db(FeedbackRangeTest):
    seed = 324
    frame = range_frame(1, 1e-4)
    snr_db = 30.0


@pyuvm.test()
class Range64Qam5Db(RangeTest):
    seed = 325
    frame = range_frame(2, 1e-4)
    snr_db = 5.0


@pyuvm.test()
class Range64Qam30Db(FeedbackRangeTest):
    seed = 326
    frame = range_frame(2, 1e-4)
    snr_db = 30.0


@pyuvm.test()
class Range256Qam5Db(RangeTest):
    seed = 327
    frame = range_frame(3, 1e-5)
    linewidth = 1e-5
    snr_db = 5.0


@pyuvm.test()
class Range256Qam30Db(FeedbackRangeTest):
    seed = 328
    frame = range_frame(3, 1e-5)
    linewidth = 1e-5
    snr_db = 30.0


# =============================================================================
# Counters of the control unit
# =============================================================================
@pyuvm.test()
class CounterSlipsAndSent(RangeTest):
    """PILOT_SLIP_COUNT and SF_SENT_COUNT against the pulses and the model at 5 dB."""

    seed = 331
    frame = range_frame(0, 1e-4)
    snr_db = 5.0
    measure_last = False

    async def after_traffic(self):
        await super().after_traffic()
        self.slip_count = await self.read("PILOT_SLIP_COUNT")
        self.sent_count = await self.read("SF_SENT_COUNT")

    def check_phase(self):
        super().check_phase()
        slips = sum(self.env.scoreboard.chain.monitor.slips)
        self.logger.info(f"PILOT_SLIP_COUNT {self.slip_count}, SF_SENT_COUNT {self.sent_count}")
        assert slips > 0, "no pilot slip in the model, so the count is not tested"
        assert self.slip_count == sum(self.slip_pulses) == slips, \
            f"PILOT_SLIP_COUNT {self.slip_count}, pulses {self.slip_pulses}, model {slips}"
        assert self.sent_count == self.sent_pulses, f"SF_SENT_COUNT {self.sent_count}, pulses {self.sent_pulses}"
