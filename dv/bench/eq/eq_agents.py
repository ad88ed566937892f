# =============================================================================
# eq_agents.py : agents, scoreboard and test base of the equalizer bench
# =============================================================================
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge
from pyuvm import (ConfigDB, uvm_analysis_port, uvm_component, uvm_driver, uvm_env, uvm_sequence_item,
                   uvm_sequencer, uvm_subscriber, uvm_test)

from bench_common import CLOCK_NS, MAX_REPORTED, PlanSequence
from pkdmodel import beat

RESET_CYCLES = 5
OUTPUT_DELAY = 7
SEQ_MANUAL = 7

IDLE_PORTS = ("s_valid", "tap_write", "row_shift", "row_reload", "bank_reset", "seq_restart",
              "seq_eq_restart", "sync_same_training", "dd_valid")
RESET_ZERO_PORTS = ("s_valid", "s_lane_valid", "s_head_lane", "s_data", "tap_addr", "tap_wdata", "tap_write",
                    "row_shift", "row_shift_symbols", "row_reload", "bank_reset", "seq_restart",
                    "seq_eq_restart", "sync_same_training", "dd_valid", "dd_pilot", "dd_error", "dd_regressor")

# Adaptation frozen in MANUAL
START_CONTROLS = {
    "seq_state": SEQ_MANUAL,
    "eq_ctrl": 0,
    "eq_step": 0x02090504,
    "eq_block": 15,
    "eq_sing": 0x8083,
    "eq_dd_track": 8,
    "eq_dd_settle": 10,
}


# =============================================================================
# Stimulus
# =============================================================================
@dataclass(eq=False)
class CycleItem(uvm_sequence_item):
    half_beat: object = None
    tap_write: tuple = None
    tap_read: int = None
    row_shift: int = None
    row_reload: bool = False
    bank_reset: bool = False
    taps_count: int = None
    controls: dict = field(default_factory=dict)
    seq_restart: bool = False
    eq_restart: bool = False
    same_training: bool = False
    dd_term: tuple = None
    store_tag: object = None
    cycle: int = 0

    def __post_init__(self):
        uvm_sequence_item.__init__(self, "cycle")


def tap_address(output, source, tap):
    return (output << 5) | (source << 4) | tap


def tap_word(real, imag):
    return (int(real) & 0xFFFF) | ((int(imag) & 0xFFFF) << 16)


def has_store_ports(dut):
    return hasattr(dut, "st_valid") and hasattr(dut, "st_reg_valid")


# =============================================================================
# Reset
# =============================================================================
def hold_reset(dut, settings, controls):
    """Starts the clock and holds aresetn low with the settings, the controls and every other input zero."""
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
    dut.aresetn.value = 0
    for name in RESET_ZERO_PORTS:
        getattr(dut, name).value = 0
    if has_store_ports(dut):
        dut.st_valid.value = 0
        dut.st_tag.value = 0
    dut.cfg_active.value = settings.pack()
    for name, value in controls.items():
        getattr(dut, name).value = value


async def release_reset(dut):
    for _ in range(RESET_CYCLES):
        await RisingEdge(dut.clk)
    dut.aresetn.value = 1


# =============================================================================
# Driver and monitor
# =============================================================================
class EqDriver(uvm_driver):
    """Drives one cycle item in each clock cycle, and idles the strobes otherwise."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.store_ports = has_store_ports(self.dut)
        self.clock_count = ConfigDB().get(self, "", "COUNTER")
        self.format = ConfigDB().get(self, "", "FORMAT")

    def idle(self):
        dut = self.dut
        for name in IDLE_PORTS:
            getattr(dut, name).value = 0
        if self.store_ports:
            dut.st_valid.value = 0

    async def run_phase(self):
        dut = self.dut
        while True:
            item = await self.seq_item_port.get_next_item()
            await RisingEdge(dut.clk)
            item.cycle = self.clock_count[0] + 1
            self.idle()
            if item.half_beat is not None:
                dut.s_valid.value = 1
                dut.s_lane_valid.value = item.half_beat.lane_valid
                dut.s_head_lane.value = item.half_beat.head_lane
                dut.s_data.value = item.half_beat.pack()
            if item.tap_write is not None:
                dut.tap_write.value = 1
                dut.tap_addr.value = item.tap_write[0]
                dut.tap_wdata.value = item.tap_write[1]
            elif item.tap_read is not None:
                dut.tap_addr.value = item.tap_read
            if item.row_shift is not None:
                dut.row_shift.value = 1
                dut.row_shift_symbols.value = item.row_shift & 0xF
            dut.row_reload.value = int(item.row_reload)
            dut.bank_reset.value = int(item.bank_reset)
            dut.seq_restart.value = int(item.seq_restart)
            dut.seq_eq_restart.value = int(item.eq_restart)
            dut.sync_same_training.value = int(item.same_training)
            if item.taps_count is not None:
                dut.cfg_active.value = beat.Settings(format=self.format, eq_taps=item.taps_count).with_recip().pack()
            for name, value in item.controls.items():
                getattr(dut, name).value = value
            if item.dd_term is not None:
                dut.dd_valid.value = 1
                dut.dd_pilot.value = int(item.dd_term[0])
                dut.dd_error.value = item.dd_term[1]
                dut.dd_regressor.value = item.dd_term[2]
            if item.store_tag is not None:
                dut.st_valid.value = 1
                dut.st_tag.value = item.store_tag.pack()
            self.seq_item_port.item_done()


class EqMonitor(uvm_component):
    """Samples the outputs in the read-only phase of every cycle."""

    def build_phase(self):
        self.dut = ConfigDB().get(self, "", "DUT")
        self.store_ports = has_store_ports(self.dut)
        self.clock_count = ConfigDB().get(self, "", "COUNTER")
        self.port = uvm_analysis_port("port", self)

    async def run_phase(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            self.clock_count[0] += 1
            sample = {
                "cycle": self.clock_count[0],
                "m_valid": int(dut.m_valid.value),
                "taps": int(dut.taps.value),
                "taps_load": int(dut.taps_load.value),
                "tap_rdata": int(dut.tap_rdata.value),
                "sing_restart": int(dut.sing_restart.value),
                "eq_status": int(dut.eq_status.value),
                "eq_conv_status": int(dut.eq_conv_status.value),
                "eq_converged": int(dut.eq_converged.value),
            }
            if self.store_ports:
                sample["st_reg_valid"] = int(dut.st_reg_valid.value)
                sample["st_regressor"] = int(dut.st_regressor.value)
            if sample["m_valid"]:
                sample["m_lane_valid"] = int(dut.m_lane_valid.value)
                sample["m_head_lane"] = int(dut.m_head_lane.value)
                sample["m_data"] = int(dut.m_data.value)
            self.port.write(sample)


# =============================================================================
# Scoreboard base
# =============================================================================
class EqScoreboardBase(uvm_subscriber):
    """Keeps the monitor's samples by cycle and compares them with a tap bank model."""

    def build_phase(self):
        super().build_phase()
        self.lanes = ConfigDB().get(self, "", "LANES")
        self.samples = {}
        self.errors = []

    def write(self, sample):
        self.samples[sample["cycle"]] = sample

    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= MAX_REPORTED:
            self.logger.error(text)

    def compare_taps(self, cycle, sample, bank):
        """Tap bus, taps_load and tap_rdata of one cycle against a model with the TapBank interface."""
        tap_i, tap_q = bank.bus(cycle)
        if sample["taps"] != beat.pack_taps(tap_i, tap_q):
            got_i, got_q = beat.unpack_taps(sample["taps"])
            where = np.argwhere((got_i != tap_i) | (got_q != tap_q))
            self.error(f"cycle {cycle}: tap bus differs at [output, input, tap] {where[:4].tolist()}, "
                       f"first {int(got_i[tuple(where[0])])}/{int(got_q[tuple(where[0])])} against "
                       f"{int(tap_i[tuple(where[0])])}/{int(tap_q[tuple(where[0])])}")
        if sample["taps_load"] != bank.taps_load(cycle):
            self.error(f"cycle {cycle}: taps_load {sample['taps_load']}, model {bank.taps_load(cycle)}")
        expected_read = bank.read_data(cycle)
        if expected_read is not None and sample["tap_rdata"] != expected_read:
            self.error(f"cycle {cycle}: tap_rdata {sample['tap_rdata']:#010x}, model {expected_read:#010x}")

    def compare_beats(self, expected, last_cycle):
        """Output beats against the expected beats by cycle, returning how many were compared."""
        compared = 0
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
            compared += 1
        pending = [cycle for cycle in expected if cycle > last_cycle]
        if pending:
            self.error(f"{len(pending)} beats still expected after the last sampled cycle")
        return compared


# =============================================================================
# Environment and test base
# =============================================================================
class EqEnv(uvm_env):
    """Driver and monitor, with the scoreboard class of the test."""

    def build_phase(self):
        test = ConfigDB().get(self, "", "TEST")
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = EqDriver("driver", self)
        self.monitor = EqMonitor("monitor", self)
        self.scoreboard = test.scoreboard_class("scoreboard", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)
        self.monitor.port.connect(self.scoreboard.analysis_export)


class EqBenchTest(uvm_test):
    """Resets the bench, then plays the plan of build_plan and tail_cycles idle cycles."""

    seed = 1
    format = beat.Settings().format
    taps_count = 15
    tail_cycles = OUTPUT_DELAY + 14
    scoreboard_class = None

    def build_phase(self):
        self.dut = cocotb.top
        self.lanes = len(self.dut.s_data) // 80
        self.rng = np.random.default_rng(self.seed)
        ConfigDB().set(None, "*", "DUT", self.dut)
        ConfigDB().set(None, "*", "LANES", self.lanes)
        ConfigDB().set(None, "*", "COUNTER", [0])
        ConfigDB().set(None, "*", "TEST", self)
        ConfigDB().set(None, "*", "FORMAT", self.format)
        self.env = EqEnv("env", self)
        self.plan = []

    def initial_controls(self):
        return dict(START_CONTROLS)

    def drive_reset_bus(self):
        """Values on the T/2 bus while aresetn is low, all zero by default."""

    async def reset(self):
        settings = beat.Settings(format=self.format, eq_taps=self.taps_count).with_recip()
        hold_reset(self.dut, settings, self.initial_controls())
        self.drive_reset_bus()
        await release_reset(self.dut)

    def idle(self, count=1, **extra):
        for _ in range(count):
            self.plan.append(CycleItem(**extra))

    def read_all_taps(self, taps=16):
        for output in range(2):
            for source in range(2):
                for tap in range(taps):
                    self.plan.append(CycleItem(tap_read=tap_address(output, source, tap)))

    def build_plan(self):
        raise NotImplementedError

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        self.build_plan()
        self.idle(self.tail_cycles)
        await PlanSequence("plan", self.plan).start(self.env.sequencer)
        self.drop_objection()
