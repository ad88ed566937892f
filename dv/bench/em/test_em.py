# =============================================================================
# test_em.py : prior and EM bench against the model
# =============================================================================
import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge
from pyuvm import uvm_sequence_item

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from bench_common import (PairScoreboard, PlanEnv, PlanTest, TopDriver, TopMonitor, cycle_now,  # noqa: E402
                          n0_at, pn_var_at)
from pkdmodel import beat, channel, em, frame, kalman  # noqa: E402
from pkdmodel.beat import Record, Settings, SymBeat, Tag  # noqa: E402

RESET_CYCLES = 5
LANES = 16
DRAIN_CYCLES = em.LATENCY + 8


# =============================================================================
# Stimulus
# =============================================================================
@dataclass(eq=False)
class RowItem(uvm_sequence_item):
    row: SymBeat = None
    rec_head: Record = None
    rec_next: Record = None
    banks: tuple = None
    idle: int = 0
    cycle: int = 0

    def __post_init__(self):
        uvm_sequence_item.__init__(self, "row")


def row_tag(positions, block, offset, layout, epoch, gen):
    """Row tag of LANES consecutive symbols, as the store rebuilds it."""
    lanes = LANES
    tag = Tag(lane_valid=(1 << lanes) - 1, head_lane=0, sync=1, epoch=epoch, gen=gen)
    tag.block_seq = int(block[0]) % 1024
    tag.block_ofs = int(offset[0])
    train_lanes = [lane for lane in range(lanes) if positions[lane] < beat.TRAIN_LEN]
    for lane in train_lanes:
        tag.train_mask |= 1 << lane
    if train_lanes:
        tag.train_index = int(positions[min(train_lanes)])
    for lane in range(lanes):
        if positions[lane] == 0:
            tag.sf_start = 1
            tag.sf_lane = lane
        if positions[lane] % layout.p == 0:
            tag.grid = 1
            tag.grid_lane = lane
            tag.grid_sym_x = int(layout.known_codes(0)[positions[lane]])
            tag.grid_sym_y = int(layout.known_codes(1)[positions[lane]])
    return tag


def quantize(values):
    real = np.clip(np.round(values.real), -2048, 2047).astype(np.int64)
    imag = np.clip(np.round(values.imag), -2048, 2047).astype(np.int64)
    return real, imag


def stream_rows(settings, snr_db, linewidth, symbols, seed, epoch=0, gen=0, rng=None):
    """Rows of a channel stream with the Kalman model's records."""
    layout = frame.FrameLayout(settings.p, settings.m)
    rows = symbols // LANES
    count = rows * LANES
    samples = channel.symbol_channel(settings.format, settings.p, settings.m, count, snr_db, linewidth,
                                     seed=seed, frame_offset=int(rng.integers(0, settings.length)))
    y_i, y_q = quantize(samples["rx"])
    positions = samples["positions"]
    grid = np.flatnonzero(positions % settings.p == 0)
    smoother = kalman.KalmanModel(bank0=settings, n0_default=n0_at(snr_db))
    smoother.set_lock_gen(gen)
    records = {}
    for block, index in enumerate(grid):
        phases = []
        for pol in range(2):
            code = int(layout.known_codes(pol)[positions[index]])
            sign_i, sign_q = 2 * (code & 1) - 1, 2 * ((code >> 1) & 1) - 1
            angle = np.angle((sign_i * y_i[pol, index] + sign_q * y_q[pol, index])
                             + 1j * (sign_i * y_q[pol, index] - sign_q * y_i[pol, index]))
            phases.append(int(kalman.phase_units(angle)))
        for record in smoother.pilot(phases[0], phases[1], block % 1024, int(positions[index] == 0), 0, gen):
            records[block - settings.k] = record.replace(epoch=epoch)

    # absolute block and offset of every symbol, with symbols before the first pilot dropped
    block = np.searchsorted(grid, np.arange(count), side="right") - 1
    offset = np.arange(count) - grid[np.maximum(block, 0)]
    items = []
    for row in range(rows):
        lanes = slice(row * LANES, (row + 1) * LANES)
        first = block[lanes][0]
        last = block[lanes][-1]
        if first < 0 or first not in records or last not in records:
            continue
        tag = row_tag(positions[lanes], block[lanes], offset[lanes], layout, epoch, gen)
        sym = SymBeat(y_i[:, lanes].copy(), y_q[:, lanes].copy(), tag.lane_valid, 0, tag)
        items.append(RowItem(row=sym, rec_head=records[first], rec_next=records[last]))
    return items


def random_record(rng, block, epoch, gen):
    return Record(
        block_seq=block % 1024, gen=gen, epoch=epoch,
        mean_x=int(rng.integers(-32768, 32768)), delta_x=int(rng.integers(-32768, 32768)),
        mean_y=int(rng.integers(-32768, 32768)), delta_y=int(rng.integers(-32768, 32768)),
        j0=int(rng.integers(0, 1 << 24)), j1=int(rng.integers(0, 1 << 20)),
        v0=int(rng.integers(0, 1 << 24)), v1=int(rng.integers(0, 1 << 20)),
        v2=int(rng.integers(0, 1 << 30)), llr_scale=int(rng.integers(0, 1 << 28)),
    )


def random_rows(settings, rows, rng, epoch=0, gen=0):
    """Full-scale random symbols with random records, for arithmetic corners."""
    layout = frame.FrameLayout(settings.p, settings.m)
    start = int(rng.integers(0, settings.length // LANES)) * LANES
    items = []
    for row in range(rows):
        symbol = start + row * LANES + np.arange(LANES)
        block = symbol // settings.p
        offset = symbol % settings.p
        tag = row_tag(symbol % settings.length, block, offset, layout, epoch, gen)
        amplitude = int(rng.choice([600, 2047]))
        real = rng.integers(-amplitude - 1, amplitude + 1, (2, LANES))
        imag = rng.integers(-amplitude - 1, amplitude + 1, (2, LANES))
        sym = SymBeat(real, imag, tag.lane_valid, 0, tag)
        head = random_record(rng, int(block[0]), epoch, gen)
        following = random_record(rng, int(block[-1]), epoch, gen)
        items.append(RowItem(row=sym, rec_head=head, rec_next=following if block[-1] != block[0] else head,
                             idle=int(rng.integers(0, 2))))
    return items


# =============================================================================
# Driver, monitor and scoreboard
# =============================================================================
class RowDriver(TopDriver):
    async def run_phase(self):
        dut = self.dut
        while True:
            item = await self.seq_item_port.get_next_item()
            await RisingEdge(dut.clk)
            dut.s_valid.value = 0
            if item.banks is not None:
                # new banks only once every row in flight has left
                for _ in range(DRAIN_CYCLES):
                    await RisingEdge(dut.clk)
                dut.cfg_bank0.value = item.banks[0].pack()
                dut.cfg_bank1.value = item.banks[1].pack()
                await RisingEdge(dut.clk)
            if item.row is not None:
                dut.s_valid.value = 1
                dut.s_data.value = item.row.pack()
                dut.s_tag.value = item.row.tag.pack()
                dut.s_rec_head.value = item.rec_head.pack()
                dut.s_rec_next.value = item.rec_next.pack()
                item.cycle = cycle_now()
            if item.row is not None or item.banks is not None:
                self.ap.write(item)
            for _ in range(item.idle):
                await RisingEdge(dut.clk)
                dut.s_valid.value = 0
            self.seq_item_port.item_done()


class RowMonitor(TopMonitor):
    async def run_phase(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if int(dut.m_valid.value):
                self.ap.write({
                    "cycle": cycle_now(),
                    "data": dut.m_data.value.to_unsigned(),
                    "tag": dut.m_tag.value.to_unsigned(),
                    "phase": beat.unpack_phases(dut.m_phase.value.to_unsigned(), LANES) & 0xFFFF,
                    "llr_scale": dut.m_llr_scale.value.to_unsigned(),
                })


class EmScoreboard(PairScoreboard):
    def build_phase(self):
        super().build_phase()
        self.model = em.EmModel(LANES)
        self.banks = (Settings().with_recip(), Settings().with_recip())
        self.compared = 0
        self.combinations = set()

    def check_phase(self):
        expected = []
        for item in self.drain(self.driven):
            if item.banks is not None:
                self.banks = item.banks
            if item.row is not None:
                out = self.model.row(item.row, item.rec_head, item.rec_next, self.banks)
                settings = self.banks[item.row.tag.epoch]
                self.combinations.add((settings.format, settings.em_cand, settings.em_iter))
                expected.append((item.cycle + em.LATENCY, item, out))
        seen = self.drain(self.seen)
        if len(seen) != len(expected):
            self.fail(f"{len(seen)} rows left, {len(expected)} entered")
        for (cycle, item, out), got in zip(expected, seen):
            if got["cycle"] != cycle:
                self.fail(f"row of cycle {item.cycle} left in cycle {got['cycle']}, expected {cycle}")
            if got["data"] != item.row.pack() or got["tag"] != item.row.tag.pack():
                self.fail(f"row of cycle {item.cycle}: data or tag changed")
            # the unit passes the head record's scale on in sixteenths
            if got["llr_scale"] != item.rec_head.llr_scale >> 4:
                self.fail(f"row of cycle {item.cycle}: m_llr_scale {got['llr_scale']}")
            wrong = np.argwhere(got["phase"] != out.phase)
            if len(wrong):
                pol, lane = wrong[0]
                settings = self.banks[item.row.tag.epoch]
                self.fail(
                    f"row of cycle {item.cycle} ({settings.format}, cand {settings.em_cand}, "
                    f"iter {settings.em_iter}): {len(wrong)} phases differ, first pol {pol} lane {lane} "
                    f"seen {got['phase'][pol, lane]} expected {out.phase[pol, lane]}"
                )
            self.compared += 1
        self.logger.info(f"{self.compared} rows compared, {len(self.combinations)} setting combinations")


class EmEnv(PlanEnv):
    driver_class = RowDriver
    monitor_class = RowMonitor
    scoreboard_class = EmScoreboard


class EmTest(PlanTest):
    minimum_rows = 1
    required_combinations = 1

    def build_phase(self):
        global LANES
        self.dut = cocotb.top
        LANES = len(self.dut.s_data) // 48
        self.env = EmEnv("env", self)

    async def reset(self):
        dut = self.dut
        dut.aresetn.value = 0
        dut.s_valid.value = 0
        dut.s_data.value = 0
        dut.s_tag.value = 0
        dut.s_rec_head.value = 0
        dut.s_rec_next.value = 0
        dut.cfg_bank0.value = Settings().with_recip().pack()
        dut.cfg_bank1.value = Settings().with_recip().pack()
        for _ in range(RESET_CYCLES):
            await RisingEdge(dut.clk)
        dut.aresetn.value = 1

    def make_plan(self, rng):
        raise NotImplementedError

    def full_plan(self, rng):
        return self.make_plan(rng) + [RowItem(idle=DRAIN_CYCLES)]

    def check_phase(self):
        scoreboard = self.env.scoreboard
        scoreboard.raise_failures()
        if scoreboard.compared < self.minimum_rows:
            raise AssertionError(f"only {scoreboard.compared} rows compared")
        if len(scoreboard.combinations) < self.required_combinations:
            raise AssertionError(f"only {len(scoreboard.combinations)} setting combinations ran")


def bank(fmt, p, m, cand, iterations, k=2, linewidth=1e-4):
    return Settings(format=fmt, p=p, m=m, k=k, em_iter=iterations, em_cand=cand,
                    pn_var=pn_var_at(linewidth)).with_recip()


OPERATING_SNR = {0: 8.0, 1: 14.0, 2: 14.0, 3: 24.0}


# =============================================================================
# Tests
# =============================================================================
@pyuvm.test()
class EveryCombination(EmTest):
    """Every format, candidate set and iteration count on channel streams."""

    minimum_rows = 1200
    required_combinations = 64

    def make_plan(self, rng):
        plan = []
        gen = 0
        for fmt in range(4):
            for cand in range(4):
                for iterations in range(4):
                    p = int(rng.choice([16, 20, 32, 37, 100]))
                    m = max(-(-1024 // p), 64 // p + 2)
                    settings = bank(fmt, p, m, cand, iterations)
                    epoch = int(rng.integers(0, 2))
                    other = bank(int(rng.integers(0, 4)), p, m, int(rng.integers(0, 4)), int(rng.integers(0, 4)))
                    banks = (settings, other) if epoch == 0 else (other, settings)
                    rows = stream_rows(settings, OPERATING_SNR[fmt], 1e-4, 640, seed=int(rng.integers(1 << 30)),
                                       epoch=epoch, gen=gen, rng=rng)
                    rows[0].banks = banks
                    plan += rows
                    gen = (gen + 1) % 8
        return plan


@pyuvm.test()
class KnownAndSpanning(EmTest):
    """Training, pilots and rows that span two blocks at odd pilot spacings."""

    minimum_rows = 300

    def make_plan(self, rng):
        plan = []
        for p, fmt in ((17, 2), (23, 1), (41, 3), (64, 0), (255, 2)):
            m = -(-1024 // p)
            settings = bank(fmt, p, m, 2, 3)
            rows = stream_rows(settings, OPERATING_SNR[fmt], 1e-4, 2560, seed=int(rng.integers(1 << 30)),
                               epoch=1, rng=rng)
            rows[0].banks = (bank(3, p, m, 0, 1), settings)
            plan += rows
        return plan


@pyuvm.test()
class ArithmeticCorners(EmTest):
    """Full-scale symbols and random record fields across the settings."""

    minimum_rows = 600
    required_combinations = 32

    def make_plan(self, rng):
        plan = []
        for group in range(32):
            p = int(rng.integers(16, 257))
            m = -(-max(1024, 64 + p) // p)
            first = bank(int(rng.integers(0, 4)), p, m, int(rng.integers(0, 4)), int(rng.integers(0, 4)))
            second = bank(int(rng.integers(0, 4)), p, m, int(rng.integers(0, 4)), int(rng.integers(0, 4)))
            rows = []
            for epoch in (0, 1):
                rows += random_rows(first if epoch == 0 else second, 12, rng, epoch=epoch)
            order = rng.permutation(len(rows))
            rows = [rows[index] for index in order]
            rows[0].banks = (first, second)
            plan += rows
        return plan


@pyuvm.test()
class LlrScaleLimit(EmTest):
    """Records whose REC_LLR_SCALE lies at the top of its range, where LS is limited and hK is largest."""

    minimum_rows = 120
    required_combinations = 8

    def make_plan(self, rng):
        plan = []
        top = 1 << 28
        for group in range(8):
            p = int(rng.integers(16, 257))
            m = -(-max(1024, 64 + p) // p)
            settings = bank(group % 4, p, m, 1 + group // 4, 3)
            rows = random_rows(settings, 16, rng)
            for item in rows:
                item.rec_head = item.rec_head.replace(llr_scale=int(rng.integers(top - 256, top)))
                item.rec_next = item.rec_next.replace(llr_scale=int(rng.integers(top - 256, top)))
            rows[0].banks = (settings, settings)
            plan += rows
        return plan
