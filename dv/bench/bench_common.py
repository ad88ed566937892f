# =============================================================================
# bench_common.py : sequence, agents and test base of the unit benches
# =============================================================================
import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.utils import get_sim_time
from pkdmodel.accuracy import n0_register as n0_at  # noqa: F401
from pkdmodel.accuracy import pn_var_register as pn_var_at  # noqa: F401
from pyuvm import (uvm_analysis_port, uvm_component, uvm_driver, uvm_env, uvm_sequence, uvm_sequencer,
                   uvm_test, uvm_tlm_analysis_fifo)

CLOCK_NS = 3.0
MAX_REPORTED = 10


# =============================================================================
# Units
# =============================================================================
def cycle_now():
    return int(round(get_sim_time("ns") / CLOCK_NS))


# =============================================================================
# Stimulus
# =============================================================================
class PlanSequence(uvm_sequence):
    """Plays a prepared list of items."""

    def __init__(self, name, plan):
        super().__init__(name)
        self.plan = plan

    async def body(self):
        for item in self.plan:
            await self.start_item(item)
            await self.finish_item(item)


# =============================================================================
# Agents and scoreboard
# =============================================================================
class TopDriver(uvm_driver):
    """Drives cocotb.top and writes each applied item to its analysis port."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)

    def start_of_simulation_phase(self):
        self.dut = cocotb.top


class TopMonitor(uvm_component):
    """Samples cocotb.top and writes what it sees to its analysis port."""

    def build_phase(self):
        self.ap = uvm_analysis_port("ap", self)

    def start_of_simulation_phase(self):
        self.dut = cocotb.top


class PairScoreboard(uvm_component):
    """Collects the driven items and the seen outputs for the check phase."""

    def build_phase(self):
        self.driven = uvm_tlm_analysis_fifo("driven", self)
        self.seen = uvm_tlm_analysis_fifo("seen", self)
        self.driven_export = self.driven.analysis_export
        self.seen_export = self.seen.analysis_export
        self.failures = []

    @staticmethod
    def drain(fifo):
        entries = []
        while True:
            ok, entry = fifo.try_get()
            if not ok:
                return entries
            entries.append(entry)

    def fail(self, message):
        self.failures.append(message)
        if len(self.failures) <= MAX_REPORTED:
            self.logger.error(message)

    def raise_failures(self):
        if self.failures:
            raise AssertionError(f"{len(self.failures)} mismatches, first: {self.failures[0]}")


class PlanEnv(uvm_env):
    """Sequencer, driver, monitor and scoreboard of the classes named below."""

    driver_class = TopDriver
    monitor_class = TopMonitor
    scoreboard_class = PairScoreboard

    def build_phase(self):
        self.sequencer = uvm_sequencer("sequencer", self)
        self.driver = self.driver_class("driver", self)
        self.monitor = self.monitor_class("monitor", self)
        self.scoreboard = self.scoreboard_class("scoreboard", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.sequencer.seq_item_export)
        self.driver.ap.connect(self.scoreboard.driven_export)
        self.monitor.ap.connect(self.scoreboard.seen_export)


# =============================================================================
# Test base
# =============================================================================
class PlanTest(uvm_test):
    """Starts the clock, resets the unit and plays the plan of full_plan."""

    async def reset(self):
        raise NotImplementedError

    def full_plan(self, rng):
        raise NotImplementedError

    async def run_phase(self):
        self.raise_objection()
        cocotb.start_soon(Clock(self.dut.clk, CLOCK_NS, unit="ns").start())
        await self.reset()
        rng = np.random.default_rng(int(cocotb.RANDOM_SEED))
        await PlanSequence("plan", self.full_plan(rng)).start(self.env.sequencer)
        self.drop_objection()
