# =============================================================================
# test_reset_access.py : register accesses in and right after each reset
# =============================================================================
from dataclasses import dataclass

import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from top.rx_env import RESET_CYCLES, RxBaseTest
from pkdmodel import regs
from pkdmodel.beat import Settings

ENGINE_CYCLES = 300
TRANSFER_LIMIT = 64
ONE_WAIT_STATE = 1
# access cycles a write is held in presetn before the master gives it up
HELD_ACCESS_CYCLES = 6
STEP_FIELD = (1 << 24) - 1
TAP_WORD = 0xFA991234
TAP_SPIKE = 16384
TAP_BUSY_CYCLES = 16
ACTIVE_NAMES = ("ACTIVE_FRAME", "ACTIVE_MODE", "ACTIVE_PN_VAR", "ACTIVE_RECIP_P")


def tap_index(number):
    """TAP_INDEX of tap number (o·2 + i)·15 + k."""
    output, rest = divmod(number, 30)
    source, tap = divmod(rest, 15)
    return (output << 5) | (source << 4) | tap


def recip_p(p):
    """round(2^21 / P), computed apart from the model."""
    return (2 * (1 << 21) + p) // (2 * p)


def active_words(settings):
    return {
        "ACTIVE_FRAME": regs.frame_word(settings),
        "ACTIVE_MODE": regs.mode_word(settings),
        "ACTIVE_PN_VAR": settings.pn_var,
        "ACTIVE_RECIP_P": settings.with_recip().recip_p,
    }


# =============================================================================
# APB driver
# =============================================================================
@dataclass
class Transfer:
    setup: int
    wait_states: int = 0
    ready: bool = False
    error: bool = False
    data: int = 0

    def describe(self):
        if not self.ready:
            return f"no pready in {self.wait_states} access cycles"
        return f"pready after {self.wait_states} wait states, PSLVERR {int(self.error)}, prdata {self.data:#010x}"


class ApbPort:
    """Drives the APB pins directly, so a transfer can start in a chosen cycle and be given up.

    The bench's own master stays idle while this driver is in use. A transfer
    starts in the cycle that begins at the last rising edge, and the next one
    can follow with no idle cycle.
    """

    def __init__(self, test):
        self.test = test
        self.dut = test.dut

    async def transfer(self, name, write=False, value=0, limit=TRANSFER_LIMIT, at_access=None):
        dut = self.dut
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = self.test.env.registers.offset(name)
        dut.pwdata.value = value if write else 0
        dut.pstrb.value = 0xF if write else 0
        result = Transfer(setup=self.test.env.counter.count)
        await RisingEdge(dut.clk)

        dut.penable.value = 1
        if at_access is not None:
            at_access()
        while True:
            await ReadOnly()
            ready = int(dut.pready.value)
            if ready:
                result.ready = True
                result.error = bool(int(dut.pslverr.value))
                result.data = int(dut.prdata.value)
            await RisingEdge(dut.clk)
            if ready:
                break
            result.wait_states += 1
            if result.wait_states >= limit:
                break

        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        return result

    async def write(self, name, value, limit=TRANSFER_LIMIT, at_access=None):
        return await self.transfer(name, True, value, limit, at_access)

    async def read(self, name, at_access=None):
        return await self.transfer(name, at_access=at_access)

    async def program(self, settings):
        for name, value in (("CFG_FRAME", regs.frame_word(settings)), ("CFG_MODE", regs.mode_word(settings)),
                            ("CFG_PN_VAR", settings.pn_var)):
            await self.write(name, value)


# =============================================================================
# Base test
# =============================================================================
class ResetAccessTest(RxBaseTest):
    compare_output = False
    max_cycles = 120_000

    def build_phase(self):
        super().build_phase()
        self.table = None
        self.failures = []

    async def begin(self):
        await self.start()
        await self.cycles(ENGINE_CYCLES)
        self.port = ApbPort(self)
        self.table = regs.register_map(self.lanes)

    def writable(self):
        return [register for register in self.table.values() if register.access in (regs.RW, regs.WO, regs.W1C)]

    def fail(self, text):
        self.failures.append(text)
        self.logger.error(text)

    def expect_normal(self, what, transfer, wait_states=ONE_WAIT_STATE):
        """A transfer that completes without PSLVERR after the given wait states."""
        if not transfer.ready or transfer.error or transfer.wait_states != wait_states:
            self.fail(f"{what}: expected pready after {wait_states} wait states without PSLVERR, "
                      f"seen {transfer.describe()}")
            return False
        return True

    async def release_datapath_reset(self, access, name, write=False, value=0):
        """Release aresetn with a transfer in the first cycle after it, and return the transfer and its wait states.

        With access "setup" the setup phase is the first cycle after the
        release, and with "access" the first access cycle is, the setup phase
        being the last cycle of the reset.
        """
        if access == "setup":
            self.dut.aresetn.value = 1
            return await self.port.transfer(name, write, value), ONE_WAIT_STATE

        def release():
            self.dut.aresetn.value = 1

        transfer = await self.port.transfer(name, write, value, at_access=release)
        return transfer, regs.wait_states_after_datapath_reset(name)

    def expect_refused(self, what, transfer):
        """A refused transfer keeps the one wait state of every transfer and gives PSLVERR."""
        if not transfer.ready or not transfer.error or transfer.wait_states != ONE_WAIT_STATE:
            self.fail(f"{what}: expected PSLVERR after one wait state, seen {transfer.describe()}")
            return False
        return True

    async def expect_value(self, what, name, value, mask=0xFFFFFFFF):
        transfer = await self.port.read(name)
        if not transfer.ready or transfer.error or transfer.data & mask != value & mask:
            self.fail(f"{what}: {name} expected {value & mask:#010x}, seen {transfer.describe()}")

    async def wait_commit_done(self, limit=3000):
        for _ in range(limit // 3):
            status = await self.port.read("COMMIT_STATUS")
            if status.ready and not status.data & regs.STATUS_PENDING:
                return True
        self.fail("COMMIT_STATUS.PENDING stayed high")
        return False

    async def expect_active(self, what, settings):
        assert settings.with_recip().recip_p == recip_p(settings.p), "model RECIP_P is not round(2^21 / P)"
        for name, value in active_words(settings).items():
            await self.expect_value(what, name, value)

    def sweep_value(self, register, settings):
        """A write value for the register sweeps that starts nothing outside the register."""
        name = register.name
        fixed = {
            "CFG_FRAME": regs.frame_word(settings),
            "CFG_MODE": regs.mode_word(settings),
            "CFG_PN_VAR": settings.pn_var,
            "COMMIT": 1,
            "TAP_CTRL": regs.TAP_CTRL_BANK_RESET,
            "TAP_INDEX": tap_index(int(self.rng.integers(0, 60))),
        }
        if name in fixed:
            return fixed[name]
        if register.access in (regs.WO, regs.W1C):
            return register.mask
        return int(self.rng.integers(0, 1 << 32)) & register.mask

    def report(self):
        assert not self.failures, f"{len(self.failures)} disagreements, first: {self.failures[0]}"


# =============================================================================
# presetn during a commit check
# =============================================================================
CANCELLED = Settings(p=22, m=64)
BRING_UP_P = (46, 40, 50, 36, 58, 44, 54)
CHECK_OFFSETS = range(3, 26)
PRESETN_WIDTHS = (1, 2)


@pyuvm.test()
class CommitRegisterResetInCheck(ResetAccessTest):
    """presetn for one or two cycles inside a commit check, then a set committed at full APB rate.

    Every accepted set must show RECIP_P = round(2^21 / P) of its own P, both
    right after its commit and after a later aresetn, which loads the banks
    from the last accepted set. Every third trial commits the reset values in
    the first cycle after the release instead of programming a new set.
    """

    max_cycles = 200_000

    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        trial = 0
        last = None
        for width in PRESETN_WIDTHS:
            for offset in CHECK_OFFSETS:
                immediate = trial % 3 == 2
                await self.port.program(CANCELLED)
                commit = await self.port.write("COMMIT", 1)
                access = commit.setup + 1
                await self.cycles(offset - (self.env.counter.count - access))

                # presetn inside the check, and the next transfer in the first cycle after it
                self.dut.presetn.value = 0
                await self.cycles(width)
                self.dut.presetn.value = 1
                if immediate:
                    settings = Settings()
                else:
                    settings = Settings(p=BRING_UP_P[trial % len(BRING_UP_P)], m=64, format=1, k=1)
                    await self.port.program(settings)
                await self.port.write("COMMIT", 1)

                what = (f"presetn {width} cycles at a + {offset}, then "
                        f"{'COMMIT of the reset values' if immediate else f'set with P = {settings.p}'}")
                if await self.wait_commit_done():
                    await self.expect_value(what, "COMMIT_ERROR", 0)
                    await self.expect_active(what, settings)
                last = settings
                trial += 1
                await self.cycles(ENGINE_CYCLES)

        self.dut.aresetn.value = 0
        await self.cycles(RESET_CYCLES)
        self.dut.aresetn.value = 1
        await self.cycles(ENGINE_CYCLES)
        await self.expect_active(f"aresetn after the last trial, set with P = {last.p}", last)
        self.logger.info(f"{trial} trials, {len(self.failures)} disagreements")
        self.report()
        self.drop_objection()


# =============================================================================
# Tap window, alias step and sequencer start in datapath reset
# =============================================================================
SPIKE_INDEX = tap_index(7)
PLAIN_INDEX = tap_index(3)
FIRST_ACCESSES = ("TAP_DATA write", "TAP_DATA read", "TAP_CTRL write", "FREQ_CTRL write")
RELEASE_PHASES = ("setup", "access")
THRESHOLD_FIVE = 5 << 12
SEQ_CTRL_START = regs.SEQ_CTRL_ENABLE | regs.SEQ_CTRL_RESTART
SEQ_STATE_FIELD = 0x7
FIRST_VALUES = {
    "TAP_DATA": TAP_WORD,
    "TAP_CTRL": regs.TAP_CTRL_ROW_RELOAD,
    "FREQ_CTRL": regs.FREQ_CTRL_RESET | regs.FREQ_CTRL_STEP_ALIAS,
}


@pyuvm.test()
class DatapathResetRefusesTapAndAlias(ResetAccessTest):
    """TAP_DATA, TAP_CTRL, FREQ_CTRL.STEP_ALIAS and a sequencer start are refused while aresetn is low.

    Every aresetn pulse carries all the refused transfers, and the release
    of each starts one of the first four, with its setup phase or its first
    access cycle in the first cycle after the release. That transfer must
    complete normally and act. FREQ_STEP stays 0 and the sequencer in MANUAL,
    so only an alias step moves FREQ_STATUS.STEP.
    """

    async def refused_in_reset(self, what, index):
        port = self.port
        self.expect_normal(f"{what}, TAP_INDEX write", await port.write("TAP_INDEX", index))
        self.expect_refused(f"{what}, TAP_DATA write {TAP_WORD:#x}", await port.write("TAP_DATA", TAP_WORD))
        self.expect_refused(f"{what}, TAP_DATA read", await port.read("TAP_DATA"))
        self.expect_refused(f"{what}, TAP_CTRL write ROW_RELOAD",
                            await port.write("TAP_CTRL", regs.TAP_CTRL_ROW_RELOAD))
        alias_write = regs.FREQ_CTRL_RESET | regs.FREQ_CTRL_STEP_ALIAS | THRESHOLD_FIVE
        assert regs.refused_in_datapath_reset("FREQ_CTRL", True, alias_write)
        self.expect_refused(f"{what}, FREQ_CTRL write {alias_write:#x}", await port.write("FREQ_CTRL", alias_write))
        assert regs.refused_in_datapath_reset("SEQ_CTRL", True, SEQ_CTRL_START)
        self.expect_refused(f"{what}, SEQ_CTRL write ENABLE and RESTART",
                            await port.write("SEQ_CTRL", SEQ_CTRL_START))
        await self.expect_value(f"{what}, FREQ_CTRL after the refused write", "FREQ_CTRL", regs.FREQ_CTRL_RESET)
        await self.expect_value(f"{what}, SEQ_CTRL after the refused write", "SEQ_CTRL", 0)

    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        port = self.port
        alias = round(2**24 / Settings().p)
        for phase in RELEASE_PHASES:
            for first in FIRST_ACCESSES:
                name = first.split()[0]
                write = first.endswith("write")
                index = PLAIN_INDEX if write else SPIKE_INDEX
                await port.write("TAP_INDEX", index)
                self.dut.aresetn.value = 0
                await self.cycles(2)
                await self.refused_in_reset(f"aresetn low ({first} at the release, {phase} phase)", index)
                await self.cycles(3)

                # the transfer at the release
                what = f"{first} with its {phase} phase in the first cycle after aresetn"
                transfer, wait_states = await self.release_datapath_reset(phase, name, write,
                                                                          FIRST_VALUES.get(name, 0))
                completed = self.expect_normal(what, transfer, wait_states)
                if first == "TAP_DATA read" and completed and transfer.data != TAP_SPIKE:
                    self.fail(f"{what}: expected the centre tap {TAP_SPIKE:#x}, seen {transfer.data:#x}")
                if first == "TAP_CTRL write":
                    # a request that reached the tap bank stalls the next window access
                    transfer = await port.read("TAP_DATA")
                    if not transfer.ready or transfer.error or transfer.wait_states <= ONE_WAIT_STATE:
                        self.fail(f"{what}: expected the next TAP_DATA read to wait for the tap bank, "
                                  f"seen {transfer.describe()}")
                await self.cycles(8)

                # nothing of the refused transfers is left
                await port.write("TAP_INDEX", index)
                tap = TAP_WORD if first == "TAP_DATA write" else TAP_SPIKE if index == SPIKE_INDEX else 0
                await self.expect_value(f"{what}, TAP_DATA afterwards", "TAP_DATA", tap)
                step = alias if first == "FREQ_CTRL write" else 0
                await self.expect_value(f"{what}, FREQ_STATUS.STEP afterwards", "FREQ_STATUS", step, STEP_FIELD)
                await self.expect_value(f"{what}, FREQ_CTRL afterwards", "FREQ_CTRL", regs.FREQ_CTRL_RESET)
                await self.expect_value(f"{what}, SEQ_STATUS.STATE afterwards", "SEQ_STATUS",
                                        regs.SEQ_STATE_MANUAL, SEQ_STATE_FIELD)

                # undo what a wrongly accepted transfer left, so each pulse starts alike
                await port.write("FREQ_CTRL", regs.FREQ_CTRL_RESET)
                await port.write("SEQ_CTRL", 0)
        self.report()
        self.drop_objection()


# =============================================================================
# Every writable register in and after each reset
# =============================================================================
SWEEP_SET = Settings(p=48, m=32, k=2, format=1, pn_var=1234567)
AFTER_SET = Settings(p=24, m=64, k=3, format=3, pn_var=765432)


@pyuvm.test()
class RegisterWritesInDatapathReset(ResetAccessTest):
    """A write to every writable register while aresetn is low, read back before and after the release.

    The registers are in the presetn domain, so each write completes normally
    and holds, except those that the register model refuses in datapath reset.
    The COMMIT of the sweep is held and checked after the release.
    """

    seed = 31

    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        port = self.port
        self.dut.aresetn.value = 0
        await self.cycles(2)
        kept = {}
        for register in self.writable():
            name = register.name
            value = self.sweep_value(register, SWEEP_SET)
            refused = regs.refused_in_datapath_reset(name, True, value)
            before = None
            if register.access == regs.RW and not regs.refused_in_datapath_reset(name, False):
                before = (await port.read(name)).data
            what = f"{name} write {value:#010x} while aresetn is low"
            transfer = await port.write(name, value)
            if refused:
                self.expect_refused(what, transfer)
            else:
                self.expect_normal(what, transfer)
            if before is not None:
                expected = before if refused else value & register.mask
                kept[name] = expected
                await self.expect_value(what, name, expected)

        self.dut.aresetn.value = 1
        await self.cycles(4)
        for name, value in kept.items():
            await self.expect_value(f"{name} after the release of aresetn", name, value)

        # the COMMIT written in reset is checked after the release
        await self.cycles(2 * ENGINE_CYCLES)
        if await self.wait_commit_done():
            await self.expect_active("COMMIT written while aresetn is low", SWEEP_SET)
        self.report()
        self.drop_objection()


@pyuvm.test()
class RegisterWritesAfterDatapathReset(ResetAccessTest):
    """A write to every writable register in the first cycle after an aresetn pulse of its own.

    Each register takes two pulses, one with the setup phase of the write in
    the first cycle after the release and one with its first access cycle
    there.
    """

    seed = 32

    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        port = self.port
        for register in self.writable():
            name = register.name
            for phase in RELEASE_PHASES:
                value = self.sweep_value(register, AFTER_SET)
                self.dut.aresetn.value = 0
                await self.cycles(RESET_CYCLES - 1)
                what = f"{name} write {value:#010x} with its {phase} phase in the first cycle after aresetn"
                transfer, wait_states = await self.release_datapath_reset(phase, name, True, value)
                self.expect_normal(what, transfer, wait_states)
                if register.access == regs.RW:
                    await self.expect_value(what, name, value & register.mask)
                if name == "COMMIT":
                    # the boot hold and the bank 0 commit of the release come first
                    await self.cycles(2 * ENGINE_CYCLES)
                    if await self.wait_commit_done():
                        await self.expect_active(what, AFTER_SET)
                # the busy time of a tap request ends before the next pulse
                await self.cycles(TAP_BUSY_CYCLES)
        self.report()
        self.drop_objection()


@pyuvm.test()
class RegisterWritesInRegisterReset(ResetAccessTest):
    """A write to every writable register while presetn is low, and another in the first cycle after it.

    pready must stay low while presetn is low, so the write is given up after
    a few access cycles, and the register must then read its reset value
    (TAP_DATA, whose bank presetn does not reset, its earlier value). The
    write in the first cycle after the release must complete normally and
    hold. That COMMIT checks the reset values of the programmed registers.
    """

    seed = 33
    max_cycles = 150_000

    async def run_phase(self):
        self.raise_objection()
        await self.begin()
        port = self.port
        await port.program(SWEEP_SET)
        await port.write("COMMIT", 1)
        await self.wait_commit_done()
        await self.cycles(ENGINE_CYCLES)
        for register in self.writable():
            name = register.name
            value = self.sweep_value(register, AFTER_SET)
            earlier = None
            if name == "TAP_DATA":
                # presetn returns TAP_INDEX to 0, so the earlier value is read there
                await port.write("TAP_INDEX", 0)
                earlier = (await port.read(name)).data

            # the write held in presetn, given up before the release
            self.dut.presetn.value = 0
            await self.cycles(2)
            what = f"{name} write {value:#010x} while presetn is low"
            transfer = await port.write(name, value, limit=HELD_ACCESS_CYCLES)
            if transfer.ready:
                self.fail(f"{what}: expected pready low while presetn is low, seen {transfer.describe()}")
            self.dut.presetn.value = 1
            await self.cycles(2)
            if name == "TAP_DATA":
                await self.expect_value(what, name, earlier)
            elif register.access == regs.RW:
                await self.expect_value(what, name, register.reset)
            if name == "COMMIT":
                await self.cycles(2 * ENGINE_CYCLES)
                await self.expect_active(f"{what}, the active bank", SWEEP_SET)

            # the write in the first cycle after the release
            self.dut.presetn.value = 0
            await self.cycles(RESET_CYCLES)
            self.dut.presetn.value = 1
            what = f"{name} write {value:#010x} in the first cycle after presetn"
            self.expect_normal(what, await port.write(name, value))
            if register.access == regs.RW:
                await self.expect_value(what, name, value & register.mask)
            if name == "COMMIT":
                if await self.wait_commit_done():
                    await self.expect_active(what, Settings())
                await self.cycles(ENGINE_CYCLES)
        self.report()
        self.drop_objection()
