# =============================================================================
# test_lock.py : acquisition from reset and cycle slips
# =============================================================================
import json
from dataclasses import replace

import numpy as np
import pyuvm

from top.rx_env import TrafficTest, always_ready
from top.top_settings import pn_var_at, results_dir
from pkdmodel import accuracy, channel, demap, frame, regs, slips, twin, twin_chain
from pkdmodel.beat import Settings
from pkdmodel.timing import STEP_NOMINAL

LOCK_LIMIT_SYMBOLS = 100_000
POLL_CYCLES = 128
QUEUE_BEATS = 512
MATCH_LIMIT = 0.45
RESULTS_NAME = "lock_results.jsonl"
# MON_CTRL with AVG_LOG2 at its reset and N0_FEEDBACK set
MON_CTRL_FEEDBACK = 8 | (1 << 8)
# EQ_DD of the product configuration: REF_SCALE 12, TRACK_SHIFT 8, SETTLE 0
EQ_DD_PRODUCT = 12 | (8 << 8)
SWAP = np.array([[0, 1], [1, 0]], dtype=complex)
# A quarter turn of the pilots moves every one of them out of its quadrant,
# while noise at the lowest SNR of the grid (QPSK at 8 dB) moves 1 to 2 %.
PILOT_WRONG_LIMIT = 0.25
# Pilots that PILOT_SLIP_COUNT may count beyond the rate of the delivered
# pilots: the rows between the LOCKED read and the first delivered
# superframe, and a binomial margin of four deviations.
SLIP_COUNT_SIGMAS = 4.0
SLIP_COUNT_EXTRA = 8

STATE_NAMES = {0: "SETTLE", 1: "CMA", 2: "RDE", 3: "FRAME", 4: "FINE", 5: "LOCKED", 7: "MANUAL"}


def pilot_turns(beats, fmt, layout, errors):
    """Quarter turns of the output pilots from their known points, [pol] arrays, from the LLR signs.

    The pilots are the lanes that tuser marks, and each must sit on the
    pilot grid. A pilot with a zero LLR in a sign slot gets turn 4, which
    counts as wrong and as no rotation.
    """
    per_dim = demap.BITS_PER_DIM[fmt]
    codes = [layout.known_codes(pol) for pol in range(2)]
    turns = [[], []]
    position = accuracy.TRAIN_LEN
    for entry in beats:
        item = entry.llr_beat
        for lane in range(item.llr.shape[1]):
            marked = bool((item.tuser.pilot >> lane) & 1)
            if not (item.tuser.lane_valid >> lane) & 1:
                if marked:
                    errors.append(f"cycle {entry.cycle}: pilot marker on lane {lane} without lane_valid")
                continue
            if position >= layout.length:
                errors.append(f"cycle {entry.cycle}: superframe longer than {layout.length} symbols")
                return [np.array(values, dtype=int) for values in turns]
            if marked != (position % layout.p == 0):
                errors.append(f"cycle {entry.cycle}: pilot marker {int(marked)} at superframe position {position}")
            if marked:
                for pol in range(2):
                    turns[pol].append(quadrant_turn(item.llr[pol, lane, 0], item.llr[pol, lane, per_dim],
                                                    int(codes[pol][position])))
            position += 1
    return [np.array(values, dtype=int) for values in turns]


QUADRANT_OF_SIGNS = {(1, 1): 0, (0, 1): 1, (0, 0): 2, (1, 0): 3}


def quadrant_turn(llr_i, llr_q, code):
    """Quarter turns from the pilot's known point to the quadrant that the LLR signs give."""
    if llr_i == 0 or llr_q == 0:
        return 4
    # a negative LLR decides bit 1, which is the positive level
    received = QUADRANT_OF_SIGNS[(int(llr_i < 0), int(llr_q < 0))]
    known = QUADRANT_OF_SIGNS[(code & 1, (code >> 1) & 1)]
    return (received - known) % 4


# =============================================================================
# Status record
# =============================================================================
class StatusRead:
    def __init__(self, cycle, beats, seq_status, irq_status):
        self.cycle = cycle
        self.beats = beats
        self.seq_status = seq_status
        self.irq_status = irq_status

    @property
    def state(self):
        return self.seq_status & 0x7


# =============================================================================
# Base test
# =============================================================================
class LockTest(TrafficTest):
    """Acquisition from reset with the sequencer driving every loop.

    Software writes the frame settings, commits them, and writes MON_CTRL,
    SEQ_CTRL and, at LANES = 16, EQ_DD as the product configuration of the
    specification gives them, and nothing else. The taps stay at reset, TIM_STEP and
    FREQ_STEP keep their reset values, and the channel carries a random
    polarization rotation, with a swap of the polarizations and a spectral
    inversion each drawn with even odds, a random sampling phase, a carrier
    offset and a symbol-rate offset.

    After lock the derotated pilots must sit in the quadrants of their known
    symbols, by the LLR signs at the lanes that tuser marks as pilots and by
    PILOT_SLIP_COUNT.
    """

    fmt = 2
    snr_db = 14.0
    linewidth = 1e-4
    freq_offset_mhz = 0.0
    ppm = 0.0
    seed = 1
    # The interval of the BER ratio narrows with the square root of the count,
    # and 29 superframes left it near ±0.15 at QPSK, so about 80 are compared.
    superframes_after_lock = 80
    min_compared = accuracy.MIN_SUPERFRAMES
    measure_twin = True
    compare_output = False
    ready_fraction = 1.0
    backpressure = False
    min_superframes = 0
    drain_cycles = 1500
    n0_feedback = True

    @property
    def frame(self):
        return Settings(format=self.fmt, p=32, m=32, k=2, pn_var=pn_var_at(self.linewidth))

    @property
    def length(self):
        return self.frame.p * self.frame.m

    @property
    def after_lock_symbols(self):
        return (self.superframes_after_lock + 2) * self.length

    @property
    def channel_symbols(self):
        return LOCK_LIMIT_SYMBOLS + self.after_lock_symbols + 4 * self.length

    @property
    def max_cycles(self):
        per_beat = 15.0 * self.lanes / 16.0
        return int(self.channel_symbols / per_beat) + 40_000

    @property
    def writes_eq_dd(self):
        return self.n0_feedback and self.lanes == 16

    def ready_pattern(self):
        return always_ready()

    # -------------------------------------------------------------------------
    # Channel
    # -------------------------------------------------------------------------
    def channel_config(self):
        if getattr(self, "drawn_config", None) is not None:
            return replace(self.drawn_config)
        config = super().channel_config()
        config.symbols = self.channel_symbols
        config.linewidth_ts = self.linewidth
        config.freq_offset_hz = self.freq_offset_mhz * 1e6
        config.ppm = self.ppm
        # own generators, so that the twin's channel keeps the data, phase noise and noise
        draws = np.random.default_rng([self.seed, 3])
        config.jones = channel.random_jones(draws)
        config.timing_offset = float(draws.random())
        self.swapped = bool(draws.random() < 0.5)
        config.conjugate = bool(draws.random() < 0.5)
        if self.swapped:
            config.jones = SWAP @ config.jones
        self.drawn_config = replace(config)
        return config

    def symbols_in(self, beats):
        """Channel symbols spanned by the first beats of the input."""
        samples = beats * 2 * self.lanes
        return samples * (1.0 + self.ppm * 1e-6) / channel.ADC_SAMPLES_PER_SYMBOL

    # -------------------------------------------------------------------------
    # Run
    # -------------------------------------------------------------------------
    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        # the status polls would otherwise log every access
        self.env.registers.apb.log.setLevel("WARNING")
        if self.n0_feedback:
            await self.write("MON_CTRL", MON_CTRL_FEEDBACK)
        if self.writes_eq_dd:
            await self.write("EQ_DD", EQ_DD_PRODUCT)
        await self.write("SEQ_CTRL", 1)
        self.traffic_output = channel.generate(self.channel_config())
        self.reads = []
        self.lock_read = None
        self.lock_slips = None
        await self.feed()
        await self.env.input.wait_sent()
        await self.cycles(self.drain_cycles)
        self.final = {name: await self.read(name) for name in (
            "SEQ_STATUS", "IRQ_STATUS", "SYNC_STATUS", "ACQ_RESTART_COUNT", "ALIAS_FIX_COUNT", "LOF_COUNT",
            "DISCARD_COUNT", "SF_SENT_COUNT", "STORE_LOSS_COUNT", "PILOT_SLIP_COUNT", "N0_ESTIMATE", "MON_CTRL")}
        self.final_beats = len(self.env.input.accepted)
        self.drop_objection()

    async def feed(self):
        """Stream the channel while polling the sequencer, and stop a fixed span after lock."""
        beats = self.traffic_output.beats
        source = self.env.input.source
        sent = 0
        stop_symbols = LOCK_LIMIT_SYMBOLS + self.length
        while sent < len(beats):
            if source.count() < QUEUE_BEATS:
                chunk = beats[sent:sent + QUEUE_BEATS]
                self.send(chunk)
                sent += len(chunk)
            await self.poll()
            accepted = self.symbols_in(len(self.env.input.accepted))
            if self.lock_read is not None:
                stop_symbols = self.symbols_in(self.lock_read.beats) + self.after_lock_symbols
            if accepted >= stop_symbols:
                break
            await self.cycles(POLL_CYCLES)

    async def poll(self):
        seq_status = await self.read("SEQ_STATUS")
        irq_status = await self.read("IRQ_STATUS")
        read = StatusRead(self.env.counter.count, len(self.env.input.accepted), seq_status, irq_status)
        if not self.reads or self.reads[-1].state != read.state:
            self.logger.info(f"cycle {read.cycle}, symbol {self.symbols_in(read.beats):.0f}: "
                             f"SEQ_STATUS {seq_status:#010x} ({STATE_NAMES.get(read.state, read.state)}), "
                             f"IRQ_STATUS {irq_status:#05x}")
        self.reads.append(read)
        if self.lock_read is None and read.state == regs.SEQ_LOCKED:
            self.lock_read = read
            self.lock_slips = (len(self.env.input.accepted), await self.read("PILOT_SLIP_COUNT"))

    # -------------------------------------------------------------------------
    # Checks
    # -------------------------------------------------------------------------
    def check_phase(self):
        super().check_phase()
        record = self.lock_record()
        if self.lock_read is None:
            self.write_record(record)
            raise AssertionError(f"LOCKED not reached in {record['symbols_run']:.0f} symbols; states seen "
                                 f"{record['states']}, {self.final['ACQ_RESTART_COUNT']} restarts")
        errors = []
        misses = []
        try:
            errors += self.check_locked(record)
            if self.measure_twin and self.delivered:
                misses += self.against_twin()
        finally:
            record["errors"] = (errors + misses)[:6]
            if getattr(self, "accuracy", None) is not None:
                record["ber_ratio"] = round(self.accuracy.fixed_ber / self.accuracy.twin_ber, 4)
                record["gmi_difference"] = round(self.accuracy.fixed_gmi - self.accuracy.twin_gmi, 4)
            self.write_record(record)
        for text in errors + misses:
            self.logger.error(text)

        # Lock, order and pilots are asserted ahead of the twin, so that a BER
        # or GMI miss never stands for a failure of acquisition.
        assert not errors, f"{len(errors)} errors after lock: {errors[0]}"
        assert not misses, f"against the twin: {'; '.join(misses)}"

    def check_locked(self, record):
        errors = []
        lock_symbols = record["lock_symbols"]
        self.logger.info(f"lock time {lock_symbols:.0f} symbols (previous read {record['lock_after']:.0f}), "
                         f"limit {LOCK_LIMIT_SYMBOLS}")
        if lock_symbols > LOCK_LIMIT_SYMBOLS:
            errors.append(f"LOCKED first read at symbol {lock_symbols:.0f}, limit {LOCK_LIMIT_SYMBOLS}")
        if not self.lock_read.irq_status & regs.IRQ_SEQ_LOCKED:
            errors.append(f"IRQ_STATUS {self.lock_read.irq_status:#05x} without SEQ_LOCKED in LOCKED")
        if self.n0_feedback and (self.final["MON_CTRL"] != MON_CTRL_FEEDBACK or not self.final["N0_ESTIMATE"] >> 31):
            errors.append(f"MON_CTRL {self.final['MON_CTRL']:#x} and N0_ESTIMATE {self.final['N0_ESTIMATE']:#010x} "
                          f"at the end, so the gains do not follow the estimate")
        index = self.reads.index(self.lock_read)
        record["held"] = all(read.state == regs.SEQ_LOCKED for read in self.reads[index:]) \
            and self.final["SEQ_STATUS"] & 0x7 == regs.SEQ_LOCKED
        errors += self.check_held_lock()
        self.delivered = self.delivered_in_order(errors)
        pilots = self.check_pilots(record)
        record["pilots_ok"] = not pilots
        errors += pilots
        errors += self.check_after_lock()
        return errors

    # -------------------------------------------------------------------------
    # Pilot quadrants
    # -------------------------------------------------------------------------
    def check_pilots(self, record):
        """No quadrant ambiguity of the derotated pilots after lock.

        In every delivered superframe the quarter turn that puts most pilots of
        a polarization on their known quadrant must be zero, and over the run
        fewer than PILOT_WRONG_LIMIT of the pilots may lie elsewhere.
        PILOT_SLIP_COUNT from the LOCKED read to the end must agree with the
        rate of wrong pilots in the output.
        """
        errors = []
        layout = frame.FrameLayout(self.frame.p, self.frame.m)
        counts = np.zeros((2, 5), dtype=int)
        for item in self.delivered:
            beats = self.delivered_beats[item["index"]]
            turns = pilot_turns(beats, self.fmt, layout, errors)
            for pol in range(2):
                histogram = np.bincount(turns[pol], minlength=5)
                counts[pol] += histogram
                if len(turns[pol]) and int(np.argmax(histogram[:4])) != 0:
                    errors.append(f"superframe from channel symbol {item['start']}: pilots of polarization "
                                  f"{'XY'[pol]} turned by {int(np.argmax(histogram[:4]))} quarters, "
                                  f"turns {histogram.tolist()}")
        pilots = int(counts.sum())
        wrong = int(counts[:, 1:].sum())
        record["pilots"] = pilots
        record["pilots_wrong"] = wrong
        if not pilots:
            return errors + ["no pilot in the delivered superframes"]
        self.logger.info(f"pilots after lock: {pilots} in {len(self.delivered)} superframes, turns X "
                         f"{counts[0].tolist()}, Y {counts[1].tolist()} (0 to 3 quarters, 4 undecided)")
        if wrong > PILOT_WRONG_LIMIT * pilots:
            errors.append(f"{wrong} of {pilots} pilots out of their quadrant")

        # PILOT_SLIP_COUNT over the rows from the LOCKED read to the end
        lock_beats, lock_count = self.lock_slips
        slips = (self.final["PILOT_SLIP_COUNT"] - lock_count) & 0xFFFFFFFF
        span = self.symbols_in(self.final_beats) - self.symbols_in(lock_beats)
        counted = 2.0 * span / self.frame.p
        expected = wrong / pilots * counted
        limit = expected + SLIP_COUNT_SIGMAS * np.sqrt(expected + 1.0) + SLIP_COUNT_EXTRA
        record["pilot_slips_after_lock"] = slips
        record["pilot_slips_expected"] = round(expected, 1)
        self.logger.info(f"PILOT_SLIP_COUNT {slips} from the LOCKED read to the end, over about {counted:.0f} "
                         f"pilots; {expected:.1f} at the output's rate, limit {limit:.1f}")
        if slips > limit:
            errors.append(f"PILOT_SLIP_COUNT rose by {slips} after lock, {expected:.1f} expected from the "
                          f"output pilots, limit {limit:.1f}")
        return errors

    def lock_record(self):
        states = []
        for read in self.reads:
            name = STATE_NAMES.get(read.state, str(read.state))
            if not states or states[-1][0] != name:
                states.append((name, round(self.symbols_in(read.beats))))
        record = {
            "test": type(self).__name__, "lanes": self.lanes, "format": self.fmt, "snr_db": self.snr_db,
            "freq_offset_mhz": self.freq_offset_mhz, "ppm": self.ppm, "seed": self.seed,
            "limit": LOCK_LIMIT_SYMBOLS, "symbols_run": self.symbols_in(len(self.env.input.accepted)),
            "lock_symbols": None, "lock_after": None, "states": states,
            "restarts": self.final["ACQ_RESTART_COUNT"], "alias_fixes": self.final["ALIAS_FIX_COUNT"],
            "loss_of_frame": self.final["LOF_COUNT"], "discards": self.final["DISCARD_COUNT"],
            "store_losses": self.final["STORE_LOSS_COUNT"], "superframes_sent": self.final["SF_SENT_COUNT"],
            "pilot_slips": self.final["PILOT_SLIP_COUNT"], "sync_status": self.final["SYNC_STATUS"],
            "swap": self.swapped, "conjugate": bool(self.drawn_config.conjugate),
            "n0_feedback": self.n0_feedback, "n0_estimate": self.final["N0_ESTIMATE"],
            "final_state": STATE_NAMES.get(self.final["SEQ_STATUS"] & 0x7),
            "held": False,
        }
        if self.lock_read is not None:
            index = self.reads.index(self.lock_read)
            record["lock_symbols"] = self.symbols_in(self.lock_read.beats)
            record["lock_after"] = self.symbols_in(self.reads[index - 1].beats) if index else 0.0
        return record

    def write_record(self, record):
        with open(results_dir() / RESULTS_NAME, "a") as handle:
            handle.write(json.dumps(record) + "\n")

    def check_held_lock(self):
        errors = []
        index = self.reads.index(self.lock_read)
        left = [read for read in self.reads[index:] if read.state != regs.SEQ_LOCKED]
        if left:
            errors.append(f"left LOCKED after lock: SEQ_STATUS {left[0].seq_status:#010x} at cycle {left[0].cycle}")
        final_status = self.final["SEQ_STATUS"]
        if final_status & 0x7 != regs.SEQ_LOCKED:
            errors.append(f"SEQ_STATUS {final_status:#010x} at the end, expected LOCKED")
        irq = self.final["IRQ_STATUS"]
        if irq & (regs.IRQ_LOCK_LOSS | regs.IRQ_SF_DISCARD | regs.IRQ_STORE_LOSS):
            errors.append(f"IRQ_STATUS {irq:#05x} at the end shows LOCK_LOSS, SF_DISCARD or STORE_LOSS")
        return errors

    # -------------------------------------------------------------------------
    # Delivered superframes
    # -------------------------------------------------------------------------
    def output_superframes(self):
        """Every superframe seen on m_axis, whole or cut, as its output beats."""
        found, current = [], []
        for item in self.env.output.received:
            if item is None:
                current = []
                continue
            current.append(item)
            if item.llr_beat.tlast:
                found.append(current)
                current = []
        return found

    def locate(self, hard, candidates):
        """Channel superframe that hard decisions [pol][symbol, bit] of the payload decode to."""
        output = self.traffic_output
        layout = frame.FrameLayout(self.frame.p, self.frame.m)
        data = layout.kinds()[accuracy.TRAIN_LEN:] == frame.KIND_DATA
        width = hard[0].shape[1]
        best = None
        for start in candidates:
            if start + self.length > len(output.positions):
                continue
            wrong = 0
            for pol in range(2):
                truth = output.labels[pol][start + accuracy.TRAIN_LEN:start + self.length][data][:, :width]
                wrong += np.count_nonzero(hard[pol][data] != truth)
            rate = wrong / (2 * np.count_nonzero(data) * width)
            if best is None or rate < best[1]:
                best = (int(start), rate)
        return best

    def delivered_in_order(self, errors):
        """Payload LLRs of the delivered superframes with the channel start of each.

        Every superframe must be whole, decode to a channel superframe, and
        follow the one before it by exactly one superframe.
        """
        width = 2 * demap.BITS_PER_DIM[self.fmt]
        starts = [int(start) for start in np.flatnonzero(self.traffic_output.positions == 0)]
        delivered = []
        self.delivered_beats = []
        previous = None
        for beats in self.output_superframes():
            if any(entry.llr_beat.tuser.discard for entry in beats):
                errors.append(f"superframe from cycle {beats[0].cycle} cut by the output stage")
                continue
            payload = accuracy.payload_llrs([entry.llr_beat for entry in beats])
            if payload.shape[1] != self.length - accuracy.TRAIN_LEN:
                errors.append(f"superframe from cycle {beats[0].cycle} holds {payload.shape[1]} symbols")
                continue
            hard = [(payload[pol][:, :width] < 0).astype(int) for pol in range(2)]
            found = None
            if previous is not None:
                found = self.locate(hard, [previous + self.length])
            if found is None or found[1] > MATCH_LIMIT:
                found = self.locate(hard, starts)
            start, rate = found
            if rate > MATCH_LIMIT:
                errors.append(f"superframe from cycle {beats[0].cycle} decodes to no channel superframe "
                              f"(best {start} at {rate:.3f} of bits wrong)")
                continue
            if previous is not None and start != previous + self.length:
                errors.append(f"superframe from cycle {beats[0].cycle} is channel superframe {start}, "
                              f"expected {previous + self.length}")
            delivered.append({"start": start, "payload": payload, "cycle": beats[0].cycle, "rate": rate,
                              "index": len(self.delivered_beats)})
            self.delivered_beats.append(beats)
            previous = start
        return delivered

    def check_after_lock(self):
        errors = []
        delivered = self.delivered
        lock_symbol = self.symbols_in(self.lock_read.beats)
        sent_symbols = self.symbols_in(len(self.env.input.accepted))
        if not delivered:
            return ["no superframe delivered after lock"]

        # the first delivered superframe is the first that starts after LOCKED was entered
        first = delivered[0]["start"]
        index = self.reads.index(self.lock_read)
        earliest = (self.symbols_in(self.reads[index - 1].beats) if index else 0.0) - 2 * self.length
        if not earliest <= first <= lock_symbol + self.length:
            errors.append(f"first delivered superframe starts at symbol {first}, LOCKED read at {lock_symbol:.0f}")

        # every channel superframe that was in the input in whole by the end is delivered
        starts = [int(start) for start in np.flatnonzero(self.traffic_output.positions == 0)]
        expected = [start for start in starts if first <= start and start + self.length + 400 <= sent_symbols]
        got = [item["start"] for item in delivered]
        missing = sorted(set(expected) - set(got))
        if missing:
            errors.append(f"{len(missing)} channel superframes not delivered, first at symbol {missing[0]}")
        if len(set(got)) != len(got):
            errors.append("a channel superframe delivered twice")
        self.logger.info(f"{len(got)} superframes delivered in order from channel symbol {first}, "
                         f"{len(expected)} expected, bit error rate of the first {delivered[0]['rate']:.4f}")
        return errors

    # -------------------------------------------------------------------------
    # Twin
    # -------------------------------------------------------------------------
    def twin_config(self):
        settings = self.frame.with_recip()
        return twin_chain.TwinConfig(
            lanes=self.lanes, fmt=settings.format, p=settings.p, m=settings.m, k=settings.k,
            em_iter=settings.em_iter, em_cand=settings.em_cand, ma_len=settings.ma_len, eq_taps=settings.eq_taps,
            pn_var=settings.pn_var / 2**32, n0=float(self.twin_n0()), tim_step=STEP_NOMINAL, freq_step=0)

    def twin_n0(self):
        """N0 of the block's Kalman gains at the end: the estimate with N0_FEEDBACK, else N0_DEFAULT."""
        estimate = self.final["N0_ESTIMATE"]
        if self.n0_feedback and estimate >> 31:
            return estimate & 0xFFFFFF
        return regs.REGISTERS["N0_DEFAULT"].reset

    def genie_channel(self):
        """The same data, phase noise and noise without rotation, offsets or symbol-rate error."""
        config = self.channel_config()
        config.jones = np.eye(2)
        config.freq_offset_hz = 0.0
        config.ppm = 0.0
        config.timing_offset = 15.0 / 16.0
        config.conjugate = False
        return channel.generate(config)

    def against_twin(self):
        """BER and GMI of the delivered superframes against the twin on the genie channel.

        Software writes no N0 in this test. The block follows its N0 estimate,
        and the twin is given the last estimate read at the end.
        """
        config = self.twin_config()
        genie = self.genie_channel()
        result = twin_chain.run(twin_chain.samples_from_beats(genie.beats), config)
        if not result.locks:
            return ["the twin never locked"]
        payloads = [item["payload"] for item in self.delivered]
        pairs, covered, unpaired = accuracy.pair_superframes(payloads, result, self.traffic_output, config,
                                                             demap.LLR_STEP_NATS)
        self.logger.info(f"{len(payloads)} superframes delivered, {len(result.superframes())} from the twin, "
                         f"{len(covered)} paired, unpaired (index, channel start) {unpaired}")
        if not pairs:
            return ["no delivered superframe is covered by the twin"]
        measured = accuracy.paired(pairs)
        per_superframe = measured.fixed_errors / measured.bits
        twin_per_superframe = measured.twin_errors / measured.bits
        self.logger.info(f"accuracy after lock: {measured.summary()}")
        self.logger.info("BER by superframe, block against twin: " + ", ".join(
            f"{ours:.3f}/{theirs:.3f}" for ours, theirs in zip(per_superframe, twin_per_superframe)))
        self.accuracy = measured
        return measured.failures(None, self.min_compared)


# =============================================================================
# Lock grid
# =============================================================================
FORMATS = {"Qam64": (2, 14.0), "Qpsk": (0, 8.0)}
FREQ_OFFSETS_MHZ = (-500, -250, 0, 250, 500)
PPM_OFFSETS = (-100, 0, 100)


def signed_name(value, unit):
    if value == 0:
        return f"Zero{unit}"
    return f"{'Plus' if value > 0 else 'Minus'}{abs(value)}{unit}"


def lock_case_name(format_name, freq_mhz, ppm):
    return f"Lock{format_name}{signed_name(freq_mhz, 'MHz')}{signed_name(ppm, 'ppm')}"


# pyuvm registers a test in the module that applies its decorator, so this
# builder stays in the test module.
def add_lock_case(format_name, freq_mhz, ppm_value, seed, draw=None):
    """Registers a lock case of the grid, or of a corner with its own draw, and returns its name."""
    format_code, format_snr = FORMATS[format_name]
    name = lock_case_name(format_name, freq_mhz, ppm_value)
    doc = f"Lock from reset, {format_name} at {format_snr:g} dB, {freq_mhz:+d} MHz, {ppm_value:+d} ppm"
    if draw is not None:
        name += f"Seed{draw}"
        doc += f", corner seed {draw}"
    case = type(name, (LockTest,), {
        "__doc__": doc + ".",
        "__module__": __name__,
        "fmt": format_code, "snr_db": format_snr, "freq_offset_mhz": float(freq_mhz),
        "ppm": float(ppm_value), "seed": seed,
    })
    globals()[name] = pyuvm.test()(case)
    return name


LOCK_CASES = [
    add_lock_case(format_name, freq_mhz, ppm_value, 900 + 100 * format_index + 10 * freq_index + ppm_index)
    for format_index, format_name in enumerate(FORMATS)
    for freq_index, freq_mhz in enumerate(FREQ_OFFSETS_MHZ)
    for ppm_index, ppm_value in enumerate(PPM_OFFSETS)
]

# Three more seeds at each corner of the grid, each with its own rotation
CORNER_SEEDS = 3
CORNERS = [(freq, ppm) for freq in (FREQ_OFFSETS_MHZ[0], FREQ_OFFSETS_MHZ[-1])
           for ppm in (PPM_OFFSETS[0], PPM_OFFSETS[-1])]
CORNER_CASES = [
    add_lock_case(format_name, freq_mhz, ppm_value, 2000 + 100 * format_index + 10 * corner_index + draw, draw)
    for format_index, format_name in enumerate(FORMATS)
    for corner_index, (freq_mhz, ppm_value) in enumerate(CORNERS)
    for draw in range(1, CORNER_SEEDS + 1)
]


# =============================================================================
# Cycle slips
# =============================================================================
@pyuvm.test()
class SlipsQam64Snr10(LockTest):
    """No cycle slip in 300,000 data symbols per polarization after lock, 64-QAM at 10 dB, 1e-4, +500 MHz and +100 ppm.

    Slips are found from the transmitted data: the quarter turn that maps the
    delivered hard decisions best onto the sent symbols is taken over windows
    of 64 data symbols, and a slip is a change of it that holds for three
    windows.
    """

    seed = 1201
    snr_db = 10.0
    freq_offset_mhz = 500.0
    ppm = 100.0
    measure_twin = False
    slip_symbols = 300_000
    slip_window = 64
    slip_hold = 3

    @property
    def superframes_after_lock(self):
        data = frame.FrameLayout(self.frame.p, self.frame.m).data_count()
        return int(np.ceil(self.slip_symbols / data)) + 2

    def check_after_lock(self):
        errors = super().check_after_lock()
        layout = frame.FrameLayout(self.frame.p, self.frame.m)
        data = layout.kinds()[accuracy.TRAIN_LEN:] == frame.KIND_DATA
        width = 2 * demap.BITS_PER_DIM[self.fmt]
        spacing = 2.0 * twin.level_spacing(self.fmt)
        for pol in range(2):
            decided, sent = [], []
            for item in self.delivered:
                bits = (item["payload"][pol][data][:, :width] < 0).astype(int)
                decided.append(frame.map_exact(bits, self.fmt))
                span = slice(item["start"] + accuracy.TRAIN_LEN, item["start"] + self.length)
                sent.append(self.traffic_output.tx_exact[pol][span][data])
            decided = np.concatenate(decided) if decided else np.zeros(0, dtype=complex)
            sent = np.concatenate(sent) if sent else np.zeros(0, dtype=complex)
            report = slips.find_slips(decided, sent, spacing, self.slip_window, self.slip_hold)
            self.logger.info(f"polarization {'XY'[pol]}: {len(decided)} data symbols, {report.summary()}")
            for window in np.flatnonzero(report.rotations != report.settled)[:8]:
                self.logger.info(f"polarization {'XY'[pol]}: window {window} (data symbol {window * report.window}) "
                                 f"turned by {report.rotations[window]} quarters, "
                                 f"{report.matches[window]:.2f} of its symbols matched")
            if len(decided) < self.slip_symbols:
                errors.append(f"polarization {'XY'[pol]}: {len(decided)} data symbols after lock, "
                              f"{self.slip_symbols} needed")
            if report.windows and report.rotations[0] != 0:
                errors.append(f"polarization {'XY'[pol]}: first window turned by {report.rotations[0]} quarters")
            for slip in report.slips[:4]:
                errors.append(f"polarization {'XY'[pol]}: slip from {slip.before} to {slip.after} quarter turns "
                              f"at data symbol {slip.symbol}")
        return errors
