# =============================================================================
# eq_agents.py : stimulus, driver and monitor of the equalizer bench
# =============================================================================
from dataclasses import dataclass, field

from cocotb.triggers import ReadOnly, RisingEdge
from pyuvm import ConfigDB, uvm_analysis_port, uvm_component, uvm_driver, uvm_sequence, uvm_sequence_item

from pkdmodel import beat

IDLE_PORTS = ("s_valid", "tap_write", "row_shift", "row_reload", "bank_reset", "seq_restart",
              "sync_same_training", "dd_valid")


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
    same_training: bool = False
    dd_term: tuple = None
    store_tag: object = None
    cycle: int = 0

    def __post_init__(self):
        uvm_sequence_item.__init__(self, "cycle")


def tap_address(output, source, tap):
    return (output << 5) | (source << 4) | tap


class PlanSequence(uvm_sequence):
    """Plays a prepared list of cycle items."""

    def __init__(self, name, plan):
        super().__init__(name)
        self.plan = plan

    async def body(self):
        for item in self.plan:
            await self.start_item(item)
            await self.finish_item(item)


def has_store_ports(dut):
    return hasattr(dut, "st_valid") and hasattr(dut, "st_reg_valid")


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
