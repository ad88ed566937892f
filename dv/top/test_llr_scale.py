# =============================================================================
# test_llr_scale.py : LLR scale and monitor windows after LOCKED
# =============================================================================
import math
from dataclasses import replace

import numpy as np
import pyuvm

from top import llr_scale
from top.test_lock import POLL_CYCLES, STATE_NAMES, LockTest
from top.top_settings import n0_at, rotation
from pkdmodel import accuracy, channel, frame, regs
from pkdmodel.beat import BITS_PER_DIM

N0_VALID = 1 << 31
AVG_LOG2 = 8
MIN_SUPERFRAMES = 24
# Readings change 57 cycles after the completing row's s_valid, and that row
# leaves on m_axis 13 cycles after it with m_axis_tready high.
MONITOR_LATENCY = 57
OUTPUT_LATENCY = 13
# Allowance for the APB read that shows SEQ_STATUS one access behind the state
READ_SLACK = 16
# The scales of N0 values less than 0.1 dB apart share their product step.
SCALE_MARGIN_DB = 0.15
# The signal at the demapper is never cleaner than the channel, and an
# estimate over 512 pilot values scatters by about 0.3 dB.
ESTIMATE_BELOW_DB = 1.0
CALIBRATION_SYMBOLS = 2000
# Cycles without an output beat that end the run
QUIET_CYCLES = 512


# =============================================================================
# Base test
# =============================================================================
class LlrScaleTest(LockTest):
    """Acquisition from reset in the product configuration, with the LLR scale of every superframe sent in LOCKED.

    The N0 that a superframe's LLRs were scaled for is fitted from the LLR
    groups of its data symbols alone. Each axis of a symbol gives one group of
    m LLRs, and at a given scale only the groups that the demapper's max-log
    definition yields for some 12-bit part can occur. The fit takes the N0
    whose groups lie nearest the seen ones, so it needs neither the received
    points nor the noise of the signal.

    Superframes that lie wholly before the earliest superframe start at which
    the first estimate can take effect must carry the scale of N0_DEFAULT.
    Every later one must stand for a noise at most the bound above the
    channel's. The bound is the N0 offset at which the GMI of the demapper's
    LLRs for Gaussian noise at the channel's SNR falls to half of its value at
    the channel's N0, so a superframe beyond it has lost most of its soft
    information to the scale alone.

    MON_STATUS and N0_ESTIMATE are read with every status poll. Both must
    read 0 until a window of 2^A pilots, all arriving in LOCKED, can have
    completed, and the first estimate must lie within the same bound of the
    channel's N0.
    """

    measure_twin = False
    superframes_after_lock = 26
    # the polls drain the output themselves
    drain_cycles = 200
    rotation_angle = None
    linewidth = 1e-5

    # -------------------------------------------------------------------------
    # Channel
    # -------------------------------------------------------------------------
    def channel_config(self):
        fresh = getattr(self, "drawn_config", None) is None
        config = super().channel_config()
        if fresh and self.rotation_angle is not None:
            config.jones = rotation(self.rotation_angle, 0.0)
            config.conjugate = False
            self.swapped = False
            self.drawn_config = replace(config)
        return config

    # -------------------------------------------------------------------------
    # Polls
    # -------------------------------------------------------------------------
    async def feed(self):
        await super().feed()

        # The store holds several superframes when the input stops, and each
        # estimate that scales them is read before it is taken as seen.
        quiet = 0
        while self.env.input.source.count() or quiet < QUIET_CYCLES:
            received = len(self.env.output.received)
            await self.poll()
            await self.cycles(POLL_CYCLES)
            quiet = quiet + POLL_CYCLES if len(self.env.output.received) == received else 0

    async def poll(self):
        if not hasattr(self, "monitor_reads"):
            self.monitor_reads = []
            self.poll_starts = []
        start = self.env.counter.count
        status = await self.read("MON_STATUS")
        estimate = await self.read("N0_ESTIMATE")
        self.poll_starts.append(start)
        await super().poll()
        self.monitor_reads.append({"start": start, "end": self.env.counter.count, "count": status & 0xFFFF,
                                   "estimate": estimate, "state": self.reads[-1].state})

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def check_phase(self):
        if self.lock_read is None:
            raise AssertionError(f"LOCKED not reached in {self.symbols_in(len(self.env.input.accepted)):.0f} "
                                 f"symbols; states seen {sorted({STATE_NAMES.get(r.state) for r in self.reads})}")
        self.channel_n0 = n0_at(self.snr_db)
        self.bound_db = llr_scale.half_information_offset(BITS_PER_DIM[self.fmt], self.snr_db)
        self.logger.info(f"channel N0 {self.channel_n0} ({self.snr_db:.1f} dB), bound {self.bound_db:.2f} dB "
                         f"above it")
        self.curve = llr_scale.AxisCurve(BITS_PER_DIM[self.fmt])
        errors = self.check_calibration()
        errors += self.check_scales()
        errors += self.check_monitor_registers()
        errors += self.check_held_lock()
        for text in errors:
            self.logger.error(text)
        assert not errors, f"{len(errors)} errors; {errors[0]}"

    def check_calibration(self):
        """The fit finds the scale of LLRs formed here from Gaussian noise at the channel's SNR."""
        errors = []
        bits = BITS_PER_DIM[self.fmt]
        rng = np.random.default_rng(11)
        positive = np.array(frame.FIXED_LEVELS[self.fmt])
        levels = np.concatenate([-positive[::-1], positive])
        points = levels[rng.integers(0, len(levels), (CALIBRATION_SYMBOLS, 4))]
        noise = rng.normal(0.0, math.sqrt(self.channel_n0 / 2), points.shape)
        parts = np.clip(np.round(points + noise), -llr_scale.SYMBOL_LIMIT, llr_scale.SYMBOL_LIMIT - 1).astype(np.int64)
        for offset_db in (0.0, self.bound_db + 1.0):
            n0 = self.channel_n0 * 10 ** (offset_db / 10.0)
            llrs = llr_scale.quantized(llr_scale.axis_differences(parts, bits), llr_scale.scale_of(n0))
            fit = llr_scale.fit_scale(self.curve, llrs.reshape(CALIBRATION_SYMBOLS, 2, 2 * bits))
            if fit is None or not fit.holds(n0, SCALE_MARGIN_DB):
                errors.append(f"the scale fit misses the N0 {n0:.0f} of LLRs formed at {self.snr_db:.1f} dB")
        return errors

    def sent_superframes(self):
        """Superframes sent whole in LOCKED, each as its beats, first cycle and payload position of each beat."""
        found = []
        for beats in self.output_superframes():
            if any(entry.llr_beat.tuser.discard for entry in beats):
                continue
            positions = []
            position = accuracy.TRAIN_LEN
            for entry in beats:
                positions.append(position)
                position += bin(entry.llr_beat.tuser.lane_valid).count("1")
            found.append({"beats": beats, "cycle": beats[0].cycle, "positions": positions})
        return found

    def default_superframes(self, sent):
        """Superframes that lie wholly before the earliest start at which the first estimate can take effect.

        The first estimate's window completed after the last MON_STATUS read
        of 0, so its last pilot left m_axis no earlier than that read's
        first cycle less the monitor latency plus the output latency. The
        estimate switches at the first superframe start 8,192 symbols after
        that pilot. When the pilot may lie ahead of the first superframe sent,
        no superframe is known to precede the switch.
        """
        first = next((index for index, item in enumerate(self.monitor_reads)
                      if item["count"] or item["estimate"] & N0_VALID), None)
        if first is None or first == 0:
            return 0
        earliest = self.monitor_reads[first - 1]["start"] - MONITOR_LATENCY + OUTPUT_LATENCY + 1
        if not sent or sent[0]["cycle"] > earliest:
            return 0
        for index, item in enumerate(sent):
            for entry, position in zip(item["beats"], item["positions"]):
                if entry.cycle >= earliest:
                    distance = 2**AVG_LOG2 * self.frame.p
                    return index + math.ceil((position + distance) / self.length)
        return len(sent)

    def check_scales(self):
        errors = []
        sent = self.sent_superframes()
        if len(sent) < MIN_SUPERFRAMES:
            errors.append(f"{len(sent)} superframes sent whole in LOCKED, {MIN_SUPERFRAMES} needed")
        defaults = self.default_superframes(sent)
        n0_default = regs.REGISTERS["N0_DEFAULT"].reset
        estimates = sorted({item["estimate"] & 0xFFFFFF for item in self.monitor_reads
                            if item["estimate"] & N0_VALID})
        layout = frame.FrameLayout(self.frame.p, self.frame.m)
        data = layout.kinds()[accuracy.TRAIN_LEN:] == frame.KIND_DATA
        width = 2 * BITS_PER_DIM[self.fmt]
        self.logger.info(f"{len(sent)} superframes sent whole in LOCKED, the first {defaults} before the earliest "
                         f"switch to the first estimate; N0_ESTIMATE values read {estimates}")
        fit = None
        for index, item in enumerate(sent):
            payload = accuracy.payload_llrs([entry.llr_beat for entry in item["beats"]])
            where = f"superframe {index} after LOCKED, from cycle {item['cycle']}"
            if payload.shape[1] != len(data):
                errors.append(f"{where}: {payload.shape[1]} payload symbols, expected {len(data)}")
                continue
            llrs = payload[:, data, :width]
            zeros = float(np.mean(llrs == 0))
            fit = llr_scale.fit_scale(self.curve, llrs)
            if fit is None:
                errors.append(f"{where}: every data LLR is 0")
                continue
            over = fit.below_db(self.channel_n0)
            self.logger.info(f"{where}: N0 {10 ** (fit.low_db / 10):.0f} to {10 ** (fit.high_db / 10):.0f}, "
                             f"{over:+.2f} dB over the channel's, {100 * zeros:.1f} % of LLRs 0")
            if index < defaults:
                if not fit.holds(n0_default, SCALE_MARGIN_DB):
                    errors.append(f"{where}: scale of N0 {10 ** (fit.low_db / 10):.0f} to "
                                  f"{10 ** (fit.high_db / 10):.0f} before the first estimate, "
                                  f"N0_DEFAULT {n0_default}")
            elif over > self.bound_db:
                errors.append(f"{where}: scale of N0 {10 ** (fit.low_db / 10):.0f} or more, {over:.1f} dB over "
                              f"the channel's {self.channel_n0}, bound {self.bound_db:.2f} dB, "
                              f"{100 * zeros:.0f} % of LLRs 0")

        # the run reaches the estimate
        if fit is not None and not any(fit.holds(value, SCALE_MARGIN_DB) for value in estimates):
            errors.append(f"last superframe sent: scale of N0 {10 ** (fit.low_db / 10):.0f} to "
                          f"{10 ** (fit.high_db / 10):.0f}, no N0_ESTIMATE read ({estimates})")
        return errors

    def check_monitor_registers(self):
        errors = []
        index = self.reads.index(self.lock_read)
        if index == 0:
            return ["LOCKED read at the first poll, so its entry is not bounded"]
        rows = (2**AVG_LOG2 - 1) * self.frame.p // self.lanes + 1
        earliest = self.poll_starts[index - 1] + 1 + rows + MONITOR_LATENCY - READ_SLACK
        early = [item for item in self.monitor_reads
                 if (item["count"] or item["estimate"] & N0_VALID) and item["end"] < earliest]
        if early:
            item = early[0]
            errors.append(f"MON_STATUS {item['count']} and N0_ESTIMATE {item['estimate']:#010x} read by cycle "
                          f"{item['end']} in {STATE_NAMES.get(item['state'], item['state'])}, before a window "
                          f"of {2**AVG_LOG2} pilots in LOCKED can complete (cycle {earliest}, LOCKED first read "
                          f"in cycle {self.lock_read.cycle})")
        valid = [item for item in self.monitor_reads if item["estimate"] & N0_VALID]
        if not valid:
            errors.append("N0_ESTIMATE never read with VALID set")
            return errors
        first = valid[0]
        value = first["estimate"] & 0xFFFFFF
        offset = 10.0 * math.log10(max(value, 1) / self.channel_n0)
        self.logger.info(f"first N0_ESTIMATE {value} read by cycle {first['end']} with MON_STATUS "
                         f"{first['count']}, {offset:+.2f} dB against the channel's N0")
        if not -ESTIMATE_BELOW_DB <= offset <= self.bound_db:
            errors.append(f"first N0_ESTIMATE {value}, {offset:+.1f} dB against the channel's "
                          f"{self.channel_n0}, allowed {-ESTIMATE_BELOW_DB:.1f} to {self.bound_db:.2f} dB")
        return errors


# =============================================================================
# Cases
# =============================================================================
@pyuvm.test()
class LlrScaleQam64Snr15p7Plus64MHz(LlrScaleTest):
    """64-QAM at 15.7 dB and 1e-5, a real rotation of 0.093 rad, +64 MHz and +39.3 ppm."""

    seed = 1
    snr_db = 15.7
    rotation_angle = 0.093
    freq_offset_mhz = 0.0128 * channel.BAUD / 1e6
    ppm = 39.3


@pyuvm.test()
class LlrScaleQam64Snr15p8Plus88MHz(LlrScaleTest):
    """64-QAM at 15.8 dB and 1e-5, a drawn rotation, +88 MHz and +44.6 ppm."""

    seed = 5004
    snr_db = 15.8
    freq_offset_mhz = 88.0
    ppm = 44.6
