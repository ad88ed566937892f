# =============================================================================
# test_regs.py : register map, errors, interrupts and the commit check
# =============================================================================
import re
from dataclasses import dataclass, field
from pathlib import Path

import cocotb
import pyuvm
from cocotb.triggers import ReadOnly, RisingEdge

from top.rx_env import RxBaseTest
from pkdmodel import beat, regs

ENGINE_CYCLES = 300
UNMAPPED = (0x008, 0x00C, 0x028, 0x02C, 0x058, 0x05C, 0x064, 0x07C, 0x088, 0x08C, 0x138,
            0x140, 0x200, 0x400, 0xFFC)


def tap_index(number):
    """TAP_INDEX of tap number (o·2 + i)·15 + k: k in bits 3:0, i in 4, o in 5."""
    output, rest = divmod(number, 30)
    source, tap = divmod(rest, 15)
    return (output << 5) | (source << 4) | tap


class RegisterTest(RxBaseTest):
    compare_output = False
    max_cycles = 60_000

    async def settle(self):
        # the release of aresetn starts the gain engine on bank 0, which holds commits
        await self.cycles(ENGINE_CYCLES)

    async def expect_all(self, values):
        """Read every register of a name-to-value table and check it."""
        for name, value in values.items():
            await self.expect(name, value)

    async def wait_commit_done(self, limit=2000):
        for _ in range(limit // 3):
            if not (await self.read("COMMIT_STATUS")) & regs.STATUS_PENDING:
                return
        raise AssertionError("COMMIT_STATUS.PENDING stayed high")

    def active_words(self, settings):
        return {
            "ACTIVE_FRAME": regs.frame_word(settings),
            "ACTIVE_MODE": regs.mode_word(settings),
            "ACTIVE_PN_VAR": settings.pn_var,
            "ACTIVE_RECIP_P": settings.with_recip().recip_p,
        }

    async def program_and_commit(self, settings, cycles=None):
        """Program a set and write COMMIT, then wait the cycles given, or for the check to end."""
        await self.program(settings)
        await self.write("COMMIT", 1)
        if cycles is None:
            await self.wait_commit_done()
        else:
            await self.cycles(cycles)

    async def expect_centre_spike_bank(self):
        """TAP_DATA reads the centre-spike bank through TAP_INDEX."""
        for number in range(60):
            await self.write("TAP_INDEX", tap_index(number))
            await self.expect("TAP_DATA", 16384 if number in (7, 52) else 0)


# =============================================================================
# Reset values and access types
# =============================================================================
@pyuvm.test()
class RegisterResetValues(RegisterTest):
    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.settle()
        for register in regs.register_map(self.lanes).values():
            if register.reset is None:
                continue
            await self.expect(register.name, register.reset)
        await self.expect_centre_spike_bank()
        self.drop_objection()


@pyuvm.test()
class RegisterReadWrite(RegisterTest):
    seed = 11

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.settle()
        writable = [register for register in regs.register_map(self.lanes).values()
                    if register.access == regs.RW and register.name not in ("TAP_INDEX", "TAP_DATA")]
        for _ in range(4):
            for register in writable:
                value = int(self.rng.integers(0, 2**32))
                await self.write(register.name, value)
                await self.expect(register.name, value & register.mask)
        for index in (0, 1, 17, 33, 59):
            await self.write("TAP_INDEX", index)
            await self.expect("TAP_INDEX", index)
        # back to the reset values so the datapath controls are sane again
        for register in writable:
            await self.write(register.name, register.reset)
        self.drop_objection()


@pyuvm.test()
class RegisterErrors(RegisterTest):
    seed = 12

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.settle()
        table = regs.register_map(self.lanes)

        # writes to read-only registers fail and change nothing
        for register in table.values():
            if register.access != regs.RO:
                continue
            before = await self.read(register.name)
            await self.write(register.name, 0xFFFFFFFF ^ before, error=True)
            await self.expect(register.name, before)

        # unmapped and misaligned addresses fail both ways
        for offset in UNMAPPED:
            await self.read(offset, error=True)
            await self.write(offset, 0x5A5A5A5A, error=True)
        for offset in (0x011, 0x042, 0x083, 0x075):
            await self.read(offset, error=True)
            await self.write(offset, 0x1, error=True)

        # partial strobes fail and leave the register alone
        for strobe in (0x0, 0x1, 0x3, 0x7, 0xE, 0x8):
            await self.write("N0_DEFAULT", 0x123456)
            await self.write("N0_DEFAULT", 0x0ABCDE, strb=strobe, error=True)
            await self.expect("N0_DEFAULT", 0x123456)
        await self.write("N0_DEFAULT", table["N0_DEFAULT"].reset)

        # an index with tap field 15 fails and keeps the old index
        await self.write("TAP_INDEX", 21)
        for index in (15, 31, 47, 63):
            await self.write("TAP_INDEX", index, error=True)
            await self.expect("TAP_INDEX", 21)

        # write-only registers and write-only fields read as zero
        for name in ("COMMIT", "TAP_CTRL", "COUNTER_CLEAR"):
            await self.expect(name, 0)
        await self.write("COUNTER_SNAPSHOT", regs.SNAPSHOT_CLEAR)
        await self.expect("COUNTER_SNAPSHOT", 0)
        await self.write("SEQ_CTRL", regs.SEQ_CTRL_RESTART)
        await self.expect("SEQ_CTRL", 0)

        # IRQ bits 31:11 do not exist in either register
        await self.write("IRQ_ENABLE", 0xFFFFFFFF)
        await self.expect("IRQ_ENABLE", regs.IRQ_DEFINED)
        await self.write("IRQ_ENABLE", 0)
        await self.write("IRQ_STATUS", 0xFFFFFFFF)
        await self.expect("IRQ_STATUS", 0)
        self.drop_objection()


@pyuvm.test()
class RegisterApbTiming(RegisterTest):
    """One wait state on every transfer, watched on the pins."""

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.settle()
        dut = self.dut
        observed = []

        async def watch():
            while True:
                await RisingEdge(dut.clk)
                await ReadOnly()
                if int(dut.psel.value) and int(dut.penable.value):
                    observed.append(int(dut.pready.value))
                if not int(dut.pready.value) and int(dut.prdata.value):
                    observed.append("prdata")

        task = cocotb.start_soon(watch())
        for name in ("CFG_FRAME", "TIM_STEP", "BUILD", "IRQ_STATUS"):
            await self.read(name)
        await self.write("FREQ_STEP", 0x1234)
        await self.write("FREQ_STEP", 0)
        task.cancel()
        # each access phase shows pready low then high
        assert observed == [0, 1] * 6, f"access phases {observed}"
        self.drop_objection()


# =============================================================================
# Commit check, W1C status and counters
# =============================================================================
@pyuvm.test()
class CommitRefusedAndW1C(RegisterTest):
    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.settle()
        active = beat.Settings().with_recip()

        await self.write("IRQ_ENABLE", regs.IRQ_COMMIT_REFUSED)
        assert await self.irq_level() == 0
        bad = active.replace(p=8)
        await self.program_and_commit(bad)
        await self.expect("COMMIT_ERROR", regs.commit_errors(bad.with_recip(), active, self.lanes))
        await self.expect("IRQ_STATUS", regs.IRQ_COMMIT_REFUSED, regs.IRQ_DEFINED)
        await self.expect("COMMIT_REFUSE_COUNT", 1)
        await self.expect("COMMIT_ACCEPT_COUNT", 0)
        await self.expect_all(self.active_words(active))
        assert await self.irq_level() == 1, "irq low with COMMIT_REFUSED set and enabled"

        # disabling masks irq, and a write of 0 leaves the status bit
        await self.write("IRQ_ENABLE", 0)
        assert await self.irq_level() == 0
        await self.write("IRQ_STATUS", 0)
        await self.expect("IRQ_STATUS", regs.IRQ_COMMIT_REFUSED, regs.IRQ_DEFINED)
        await self.write("IRQ_ENABLE", regs.IRQ_COMMIT_REFUSED)
        assert await self.irq_level() == 1

        # W1C clears the bit and irq falls
        await self.write("IRQ_STATUS", regs.IRQ_COMMIT_REFUSED)
        await self.expect("IRQ_STATUS", 0, regs.IRQ_DEFINED)
        assert await self.irq_level() == 0

        # a second refusal counts again, then the counter clear
        await self.write("COMMIT", 1)
        await self.wait_commit_done()
        await self.expect("COMMIT_REFUSE_COUNT", 2)
        await self.write("COUNTER_CLEAR", regs.COUNTER_CLEAR_BITS["COMMIT_REFUSE_COUNT"])
        await self.expect("COMMIT_REFUSE_COUNT", 0)
        self.drop_objection()


@pyuvm.test()
class CounterClearBits(RegisterTest):
    """Each COUNTER_CLEAR bit clears its own counter and no other."""

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.settle()
        active = beat.Settings().with_recip()
        await self.program_and_commit(active.replace(p=8))
        await self.program_and_commit(active.replace(p=64, m=32))
        counts = {name: 0 for name in regs.COUNTER_CLEAR_BITS}
        counts["COMMIT_REFUSE_COUNT"] = 1
        counts["COMMIT_ACCEPT_COUNT"] = 1
        await self.expect_all(counts)

        # with no traffic no row is lost, so STORE_LOSS stays clear and irq low
        await self.write("IRQ_ENABLE", regs.IRQ_STORE_LOSS)
        assert await self.irq_level() == 0, "irq high with no store loss"
        await self.expect("IRQ_STATUS", 0, regs.IRQ_STORE_LOSS)

        for name, bit in regs.COUNTER_CLEAR_BITS.items():
            await self.write("COUNTER_CLEAR", bit)
            counts[name] = 0
            await self.expect_all(counts)
        await self.write("IRQ_ENABLE", 0)
        self.drop_objection()


def random_settings(rng, valid_bias=0.85):
    """A set with each field in range or, now and then, just outside it."""
    def pick(low, high, outside):
        if rng.random() < valid_bias:
            return int(rng.integers(low, high + 1))
        return int(rng.choice(outside))

    p = pick(16, 256, [0, 8, 15, 257, 300, 511])
    # M from a legal length most of the time, so that L is rarely the only fault
    length = int(rng.integers(1024, 32769))
    m = -(-length // max(p, 1)) if rng.random() < 0.85 else int(rng.integers(0, 4096))
    while m * max(p, 1) > 32768 and rng.random() < 0.85:
        m -= 1
    return beat.Settings(
        format=int(rng.integers(0, 4)),
        p=p,
        m=min(m, 4095),
        k=pick(1, 4, [0, 5, 7]),
        em_iter=int(rng.integers(0, 4)),
        em_cand=pick(0, 2, [3]),
        ma_len=pick(1, 31, [0]),
        eq_taps=(int(rng.choice([3, 5, 7, 9, 11, 13, 15])) if rng.random() < valid_bias
                 else int(rng.choice([0, 1, 2, 4, 8, 14]))),
        pn_var=int(rng.integers(0, 2**24)),
    )


@pyuvm.test()
class CommitCheckRandom(RegisterTest):
    """Random sets against the check, accepted ones flipping at once before lock."""

    seed = 13
    max_cycles = 150_000

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.settle()
        active = beat.Settings().with_recip()
        accepted = refused = 0
        await self.write("IRQ_ENABLE", 0)
        for trial in range(40):
            settings = random_settings(self.rng).with_recip()
            expected = regs.commit_errors(settings, active, self.lanes)
            epoch_before = (await self.read("COMMIT_STATUS") >> 4) & 1
            await self.program_and_commit(settings)
            status = await self.read("COMMIT_STATUS")
            if expected:
                refused += 1
                await self.expect("COMMIT_ERROR", expected)
                assert (status >> 4) & 1 == epoch_before, f"trial {trial}: epoch moved on a refused set"
            else:
                accepted += 1
                active = settings
                await self.expect("COMMIT_ERROR", 0)
                assert (status >> 4) & 1 != epoch_before, f"trial {trial}: epoch did not flip"
            await self.expect_all(self.active_words(active))
            await self.expect("COMMIT_ACCEPT_COUNT", accepted)
            await self.expect("COMMIT_REFUSE_COUNT", refused)
            await self.cycles(ENGINE_CYCLES)
        self.logger.info(f"{accepted} sets accepted and {refused} refused")
        assert accepted >= 5 and refused >= 5
        self.drop_objection()


@pyuvm.test()
class CommitCapacityEdges(RegisterTest):
    """The store capacity rule at its edge, with the transition bound from the active set."""

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.settle()
        largest = regs.largest_span(self.lanes)
        active = beat.Settings().with_recip()
        cases = [
            beat.Settings(p=256, m=32, k=4),
            beat.Settings(p=229, m=64, k=4),
            beat.Settings(p=largest // 4, m=64, k=4),
            beat.Settings(p=largest // 4 + 1, m=64, k=4),
            beat.Settings(p=256, m=128, k=4),
            beat.Settings(p=16, m=64, k=1),
            beat.Settings(p=256, m=4, k=1),
            beat.Settings(p=240, m=5, k=2),
            beat.Settings(p=64, m=15, k=1),
            beat.Settings(p=64, m=16, k=1),
            beat.Settings(p=488, m=40, k=1),
            beat.Settings(p=300, m=8, k=4),
        ]
        for settings in cases:
            settings = settings.with_recip()
            expected = regs.commit_errors(settings, active, self.lanes)
            await self.program_and_commit(settings)
            await self.expect("COMMIT_ERROR", expected)
            if not expected:
                active = settings
            await self.expect_all(self.active_words(active))
            await self.cycles(ENGINE_CYCLES)
        self.drop_objection()


class PinWatch:
    """Stamps the first access cycle of writes to one register and the rises of irq."""

    def __init__(self, test, name):
        self.test = test
        self.name = name
        self.writes = []
        self.irq_rises = []
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self.run())
        return self

    async def run(self):
        dut = self.test.dut
        previous_irq = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            count = self.test.env.counter.count
            if self.test.write_access(self.name, waiting=True):
                if not self.writes or self.writes[-1] != count - 1:
                    self.writes.append(count)
            level = int(dut.irq.value)
            if level and not previous_irq:
                self.irq_rises.append(count)
            previous_irq = level

    def irq_delay(self, count, expected, what):
        """Check the cycles from the last write to the last irq rise, once count of each are seen."""
        assert len(self.writes) == count and len(self.irq_rises) == count, (self.writes, self.irq_rises)
        delay = self.irq_rises[-1] - self.writes[-1]
        self.test.logger.info(f"{what}: irq {delay} cycles after the first access cycle")
        assert delay == expected, f"irq {delay} cycles after the commit write, expected {expected}"


# commit write in cycle a: bank and commit_pending in a + 29, epoch_flip in a + 30,
# IRQ_STATUS in a + 31 and irq in a + 32
FLIP_IRQ_DELAY = 32
# a refused set: COMMIT_ERROR in a + 29, IRQ_STATUS in a + 30 and irq in a + 31
REFUSE_IRQ_DELAY = 31


@pyuvm.test()
class CommitFlipBeforeLock(RegisterTest):
    """Before lock the flip follows the check at once, on a fixed cycle count."""

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.settle()
        watch = PinWatch(self, "COMMIT").start()

        # accepted set, seen through EPOCH_FLIP
        await self.write("IRQ_ENABLE", regs.IRQ_EPOCH_FLIP)
        settings = beat.Settings(p=64, m=32, k=3, format=1).with_recip()
        await self.program_and_commit(settings, 80)
        watch.irq_delay(1, FLIP_IRQ_DELAY, "accepted commit")
        status = await self.read("COMMIT_STATUS")
        assert status & 0x7 == 0, f"COMMIT_STATUS {status:#x} still pending after the flip"
        assert (status >> 4) & 1 == 1
        await self.expect("IRQ_STATUS", regs.IRQ_EPOCH_FLIP | regs.IRQ_COMMIT_ACCEPTED, regs.IRQ_DEFINED)
        await self.expect_all(self.active_words(settings))
        await self.write("IRQ_STATUS", regs.IRQ_DEFINED)

        # refused set, seen through COMMIT_REFUSED
        await self.cycles(ENGINE_CYCLES)
        await self.write("IRQ_ENABLE", regs.IRQ_COMMIT_REFUSED)
        await self.program_and_commit(settings.replace(ma_len=0), 80)
        watch.irq_delay(2, REFUSE_IRQ_DELAY, "refused commit")
        await self.expect("COMMIT_ERROR", regs.ERR_MA_LEN_RANGE)

        # programmed registers written after a request do not reach the active bank
        await self.program(beat.Settings(p=100, m=20))
        await self.cycles(ENGINE_CYCLES)
        await self.expect_all(self.active_words(settings))
        self.drop_objection()


@pyuvm.test()
class TapWindowAccess(RegisterTest):
    """Tap writes and bank requests through the window, read back by index."""

    seed = 14

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.settle()
        written = {}
        for number in self.rng.permutation(60)[:24]:
            index = tap_index(int(number))
            real, imag = (int(value) for value in self.rng.integers(-32768, 32768, 2))
            await self.write("TAP_INDEX", index)
            await self.write("TAP_DATA", (real & 0xFFFF) | ((imag & 0xFFFF) << 16))
            written[index] = (real & 0xFFFF) | ((imag & 0xFFFF) << 16)
        for index, word in written.items():
            await self.write("TAP_INDEX", index)
            await self.expect("TAP_DATA", word)
        await self.write("TAP_CTRL", regs.TAP_CTRL_BANK_RESET)
        await self.cycles(4)
        await self.expect_centre_spike_bank()
        self.drop_objection()


# =============================================================================
# Alias step by register
# =============================================================================
FREQ_STEP_BASE = 0x0123
STEP_ALIAS = 1 << 4
STEP_DOWN = 1 << 5
STEP_FIELD = (1 << 24) - 1


@pyuvm.test()
class FreqAliasStepByRegister(RegisterTest):
    """FREQ_CTRL.STEP_ALIAS moves FREQ_STATUS.STEP by one alias, 2^24/P rounded, each way.

    The sequencer stays in MANUAL and ACQUIRE and LOOP stay 0, so only the
    written FREQ_STEP and the requested steps move the NCO step.
    """

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.settle()
        alias = round(2**24 / beat.Settings().p)
        base = FREQ_STEP_BASE << 8
        await self.expect("FREQ_STATUS", 0, STEP_FIELD)
        await self.write("FREQ_STEP", FREQ_STEP_BASE)
        await self.expect("FREQ_STATUS", base, STEP_FIELD)

        aliases = 0
        for down in (False, False, True, True, True):
            await self.write("FREQ_CTRL", regs.FREQ_CTRL_RESET | STEP_ALIAS | (STEP_DOWN if down else 0))
            aliases += -1 if down else 1
            expected = (base + aliases * alias) & STEP_FIELD
            await self.expect("FREQ_STATUS", expected, STEP_FIELD)
            await self.expect("FREQ_CTRL", regs.FREQ_CTRL_RESET | (STEP_DOWN if down else 0))

        # a write without STEP_ALIAS leaves the step alone
        await self.write("FREQ_CTRL", regs.FREQ_CTRL_RESET)
        await self.cycles(8)
        await self.expect("FREQ_STATUS", (base - alias) & STEP_FIELD, STEP_FIELD)

        await self.write("FREQ_STEP", 0)
        await self.expect("FREQ_STATUS", 0, STEP_FIELD)
        self.drop_objection()


@pyuvm.test()
class AcceptedSetAfterDatapathReset(RegisterTest):
    """After aresetn the banks hold the last accepted set, never a refused or uncommitted one."""

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.settle()

        # accepted set
        accepted = beat.Settings(p=64, m=32, k=3, format=1).with_recip()
        await self.program_and_commit(accepted, 80)
        await self.expect_all(self.active_words(accepted))

        # refused set, then a set written but never committed
        await self.cycles(ENGINE_CYCLES)
        await self.program_and_commit(accepted.replace(p=8), 80)
        assert await self.read("COMMIT_ERROR") != 0, "P = 8 was not refused"
        await self.program(beat.Settings(p=128, m=16, k=1, format=3))

        # datapath reset alone
        await self.reset_datapath()
        await self.cycles(ENGINE_CYCLES)
        await self.expect_all(self.active_words(accepted))
        self.drop_objection()


# =============================================================================
# Datapath reset at the end of a check
# =============================================================================
# Offsets of the aresetn cycle after the first access cycle of the COMMIT
# write, from inside the check to past the cycle that writes the bank (a + 29)
RESET_OFFSETS = range(20, 35)
BOOT_HOLD_CYCLES = 8


@pyuvm.test()
class CommitDatapathResetInCheck(RegisterTest):
    """aresetn for one cycle at each offset around the end of a check, the set applied exactly once.

    A reset before the check ends abandons it, and the request is checked again
    after the release, so COMMIT_ACCEPTED is set only after the boot hold. A
    reset after the accepted check loads both banks from the accepted set.
    Either way the set becomes active, COMMIT_ACCEPTED rises once and nothing
    stays pending, and the sweep must show both cases.
    """

    max_cycles = 100_000

    async def restart(self):
        await self.hold_resets(registers=True)
        await self.cycles(2)
        await self.settle()

    async def reset_after_write(self, offset, stamps):
        await self.first_access_cycle("COMMIT", waiting=True)
        await self.cycles(offset)
        stamps["reset"] = self.env.counter.count
        await self.reset_datapath(cycles=1)

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.settle()
        settings = beat.Settings(p=64, m=32, k=3, format=1).with_recip()
        outcomes = []
        for offset in RESET_OFFSETS:
            if outcomes:
                await self.restart()
            await self.write("IRQ_ENABLE", regs.IRQ_COMMIT_ACCEPTED)
            await self.program(settings)
            watch = PinWatch(self, "COMMIT").start()
            stamps = {}
            resetter = cocotb.start_soon(self.reset_after_write(offset, stamps))
            await self.write("COMMIT", 1)
            await resetter
            await self.cycles(2 * ENGINE_CYCLES)
            watch.task.cancel()

            where = f"aresetn {stamps['reset'] - watch.writes[0]} cycles after the COMMIT write"
            assert len(watch.irq_rises) == 1, f"{where}: COMMIT_ACCEPTED rose {len(watch.irq_rises)} times"
            rechecked = watch.irq_rises[0] > stamps["reset"] + BOOT_HOLD_CYCLES
            outcomes.append(rechecked)
            await self.expect_all(self.active_words(settings))
            await self.expect("COMMIT_STATUS", 0, regs.STATUS_PENDING)
            await self.expect("COMMIT_ERROR", 0)
            self.logger.info(f"{where}: {'checked again after the release' if rechecked else 'accepted before it'}")

        # rechecked at the early offsets, accepted before the reset at the late ones
        switches = sum(1 for early, late in zip(outcomes, outcomes[1:]) if early != late)
        assert outcomes[0] and not outcomes[-1] and switches == 1, f"outcomes by offset {outcomes}"
        self.drop_objection()


# =============================================================================
# Commit accepted, sequencer registers and the counter snapshot
# =============================================================================
# an accepted set: COMMIT_ACCEPT_COUNT and IRQ_STATUS in a + 30, irq in a + 31
ACCEPT_IRQ_DELAY = 31


@pyuvm.test()
class CommitAcceptedIrq(RegisterTest):
    """COMMIT_ACCEPTED on irq at its fixed delay, masked, cleared and counted."""

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.settle()
        watch = PinWatch(self, "COMMIT").start()
        await self.write("IRQ_ENABLE", regs.IRQ_COMMIT_ACCEPTED)
        assert await self.irq_level() == 0
        await self.program_and_commit(beat.Settings(p=32, m=48, k=2).with_recip(), 80)
        watch.irq_delay(1, ACCEPT_IRQ_DELAY, "accepted commit")
        await self.expect("COMMIT_ACCEPT_COUNT", 1)
        await self.expect("IRQ_STATUS", regs.IRQ_COMMIT_ACCEPTED | regs.IRQ_EPOCH_FLIP, regs.IRQ_DEFINED)

        await self.write("IRQ_ENABLE", regs.IRQ_DEFINED & ~regs.IRQ_COMMIT_ACCEPTED & ~regs.IRQ_EPOCH_FLIP)
        assert await self.irq_level() == 0, "irq high with COMMIT_ACCEPTED masked"
        await self.write("IRQ_ENABLE", regs.IRQ_COMMIT_ACCEPTED)
        await self.write("IRQ_STATUS", regs.IRQ_EPOCH_FLIP)
        await self.expect("IRQ_STATUS", regs.IRQ_COMMIT_ACCEPTED, regs.IRQ_DEFINED)
        assert await self.irq_level() == 1
        await self.write("IRQ_STATUS", regs.IRQ_COMMIT_ACCEPTED)
        await self.expect("IRQ_STATUS", 0, regs.IRQ_DEFINED)
        assert await self.irq_level() == 0
        self.drop_objection()


@pyuvm.test()
class SequencerRegisters(RegisterTest):
    """ENABLE, RESTART and the state, and the FRAME timeout following the active L."""

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.settle()
        await self.expect("SEQ_STATUS", regs.SEQ_STATE_MANUAL)

        # with no input the sequencer waits in SETTLE and its timer stays at zero
        await self.write("SEQ_CTRL", regs.SEQ_CTRL_ENABLE)
        await self.expect("SEQ_CTRL", regs.SEQ_CTRL_ENABLE)
        await self.cycles(200)
        await self.expect("SEQ_STATUS", regs.SEQ_SETTLE)
        for count in (1, 2):
            await self.write("SEQ_CTRL", regs.SEQ_CTRL_ENABLE | regs.SEQ_CTRL_RESTART)
            await self.expect("ACQ_RESTART_COUNT", count)
            await self.expect("SEQ_STATUS", regs.SEQ_SETTLE)
        await self.expect("IRQ_STATUS", 0, regs.IRQ_SEQ_TIMEOUT | regs.IRQ_LOCK_LOSS)

        # RESTART without ENABLE clears ENABLE and does not restart
        await self.write("SEQ_CTRL", regs.SEQ_CTRL_RESTART)
        await self.expect("SEQ_CTRL", 0)
        await self.expect("SEQ_STATUS", regs.SEQ_STATE_MANUAL)
        await self.expect("ACQ_RESTART_COUNT", 2)
        await self.write("COUNTER_CLEAR", regs.COUNTER_CLEAR_BITS["ACQ_RESTART_COUNT"])
        await self.expect("ACQ_RESTART_COUNT", 0)

        # SEQ_TIMEOUT_FRAME is ceil(L / 128) of the active bank
        for p, m in ((48, 50), (128, 256), (16, 64)):
            settings = beat.Settings(p=p, m=m, k=1).with_recip()
            await self.program_and_commit(settings)
            await self.expect("ACTIVE_FRAME", regs.frame_word(settings))
            await self.expect("SEQ_TIMEOUT_FRAME", regs.frame_timeout(p * m))
            await self.cycles(ENGINE_CYCLES)
        self.drop_objection()


@pyuvm.test()
class CounterSnapshotRegisters(RegisterTest):
    """HOLD freezes every counter read, CLEAR clears with the capture."""

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.settle()
        active = beat.Settings().with_recip()

        async def refuse():
            await self.program_and_commit(active.replace(p=8))

        async def restart():
            await self.write("SEQ_CTRL", regs.SEQ_CTRL_ENABLE | regs.SEQ_CTRL_RESTART)

        await refuse()
        await restart()
        await restart()
        live = {name: 0 for name in regs.COUNTER_CLEAR_BITS}
        live.update({"COMMIT_REFUSE_COUNT": 1, "ACQ_RESTART_COUNT": 2})

        # held reads stay while the counters move on
        await self.write("COUNTER_SNAPSHOT", regs.SNAPSHOT_HOLD)
        await self.expect("COUNTER_SNAPSHOT", regs.SNAPSHOT_HOLD)
        held = dict(live)
        await refuse()
        await restart()
        live["COMMIT_REFUSE_COUNT"] += 1
        live["ACQ_RESTART_COUNT"] += 1
        await self.expect_all(held)
        await self.write("COUNTER_SNAPSHOT", 0)
        await self.expect_all(live)

        # a second HOLD write takes a new snapshot
        await self.write("COUNTER_SNAPSHOT", regs.SNAPSHOT_HOLD)
        await restart()
        await self.write("COUNTER_SNAPSHOT", regs.SNAPSHOT_HOLD)
        live["ACQ_RESTART_COUNT"] += 1
        await self.expect("ACQ_RESTART_COUNT", live["ACQ_RESTART_COUNT"])

        # capture and clear in one write
        await self.write("COUNTER_SNAPSHOT", regs.SNAPSHOT_HOLD | regs.SNAPSHOT_CLEAR)
        await self.expect_all(live)
        await self.write("COUNTER_SNAPSHOT", 0)
        for name in live:
            await self.expect(name, 0)
        await self.write("SEQ_CTRL", 0)
        self.drop_objection()


# =============================================================================
# Register table of the Interface Datasheet
# =============================================================================
def datasheet_path():
    """The Interface Datasheet of the nearest tree above the testbench.

    A mutant run copies only the RTL and the testbench, so its copy finds the
    datasheet of the tree it was made from.
    """
    for folder in Path(__file__).resolve().parents:
        candidate = folder / "doc" / "interface.rst"
        if candidate.exists():
            return candidate
    raise FileNotFoundError("no doc/interface.rst in any folder above the testbench")


BORDER = re.compile(r"=+( +=+)+ *")
REGISTER_NAME = re.compile(r"\b([A-Z][A-Z0-9]*(?:_[A-Z0-9]+)*)\b(?!\.[A-Za-z])")
# The ID register is tested on its own, by RegisterIdentity.
IDENTITY = "ID"
APB_SPACE = 0x1000


@dataclass
class DocField:
    name: str
    low: int
    width: int
    reset: object
    readable: bool

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.low


@dataclass
class DocRegister:
    name: str
    offset: int
    access: str
    fields: list = field(default_factory=list)

    @property
    def mask(self):
        """Bits that the datasheet defines."""
        total = 0
        for item in self.fields:
            total |= item.mask
        return total

    @property
    def read_mask(self):
        """Bits that read back what was written."""
        total = 0
        for item in self.fields:
            if item.readable:
                total |= item.mask
        return total

    @property
    def reset(self):
        """Reset value, or None when a field's reset is not a number."""
        value = 0
        for item in self.fields:
            if not isinstance(item.reset, int):
                return None
            value |= item.reset << item.low
        return value


def simple_tables(lines):
    """Simple tables as (paragraph before, header cells, rows of cells)."""
    tables = []
    index = 0
    while index < len(lines):
        if not BORDER.fullmatch(lines[index]):
            index += 1
            continue
        spans = [match.span() for match in re.finditer(r"=+", lines[index])]
        paragraph = []
        back = index - 1
        while back >= 0 and not lines[back].strip():
            back -= 1
        while back >= 0 and lines[back].strip() and not BORDER.fullmatch(lines[back]):
            paragraph.insert(0, lines[back].strip())
            back -= 1
        body = []
        borders = 1
        index += 1
        while index < len(lines) and borders < 3:
            if BORDER.fullmatch(lines[index]):
                borders += 1
            else:
                body.append(lines[index])
            index += 1

        def cells(line):
            parts = []
            for number, (start, _) in enumerate(spans):
                end = spans[number + 1][0] if number + 1 < len(spans) else len(line)
                parts.append(line[start:end].strip())
            return parts

        header = cells(body[0])
        rows = []
        for line in body[1:]:
            parts = cells(line)
            if rows and not parts[0]:
                rows[-1] = [(old + " " + new).strip() for old, new in zip(rows[-1], parts)]
            else:
                rows.append(parts)
        tables.append((" ".join(paragraph), header, rows))
    return tables


def bit_range(text):
    high, _, low = text.partition(":")
    low = low or high
    return int(low), int(high) - int(low) + 1


def field_reset(text, meaning, lanes):
    if text == "build":
        if meaning.startswith("lanes per beat"):
            return lanes
        found = dict((int(count), int(value)) for value, count in re.findall(r"(\d+) at (\d+) lanes", meaning))
        return found.get(lanes)
    try:
        return int(text.replace(",", ""), 0)
    except ValueError:
        return None


def datasheet_registers(lanes, text=None):
    """Every register of the datasheet's map with the fields of its tables."""
    lines = (text if text is not None else datasheet_path().read_text()).splitlines()
    tables = simple_tables(lines)
    found = {}
    for _, header, rows in tables:
        if header[:3] == ["Offset", "Name", "Type"]:
            for row in rows:
                found[row[1]] = DocRegister(row[1], int(row[0], 16), row[2])
    if not found:
        raise AssertionError("no register map in the datasheet")

    def add(name, bits, field_name, reset, meaning, field_type=None):
        register = found[name]
        low, width = bit_range(bits)
        readable = field_type != "WO" and "reads 0" not in meaning and register.access != "WO"
        register.fields.append(DocField(field_name, low, width, field_reset(reset, meaning, lanes), readable))

    for paragraph, header, rows in tables:
        column = {name: number for number, name in enumerate(header)}
        if "Register" in column and "Bits" in column:
            for row in rows:
                add(row[column["Register"]], row[column["Bits"]], row[column["Field"]],
                    row[column["Reset"]], row[column["Meaning"]])
        elif header[:2] == ["Counter", "Clear bit"]:
            for row in rows:
                add(row[0], "31:0", "COUNT", "0", row[2])
                add("COUNTER_CLEAR", row[1], row[0], "0", "")
        elif header[:2] in (["Bits", "Field"], ["Bit", "Name"]):
            names = [name for name in REGISTER_NAME.findall(paragraph) if name in found]
            if not names:
                continue
            if header[:3] == ["Bit", "Name", "Refused when"]:
                names = ["COMMIT_ERROR"]
            for name in dict.fromkeys(names):
                for row in rows:
                    reset = row[column["Reset"]] if "Reset" in column else None
                    add(name, row[0], row[1], reset or "", row[-1], row[column["Type"]] if "Type" in column else None)

    # registers whose fields the text gives instead of a table
    prose = " ".join(line.strip() for line in lines)
    for name, bit in re.findall(r"A write of 1 to ([A-Z_]+) bit (\d+)", prose):
        if not found[name].fields:
            add(name, bit, "REQUEST", "0", "")
    layouts = re.search(r"((?:[A-Z_]+, )*[A-Z_]+ and [A-Z_]+) show the bank selected by [A-Z_]+ in the layouts "
                        r"of the programmed registers", prose)
    if layouts:
        for name in re.findall(r"[A-Z_]+", layouts.group(1)):
            source = found[name.replace("ACTIVE_", "CFG_")]
            found[name].fields = [DocField(item.name, item.low, item.width, item.reset, True)
                                  for item in source.fields]
    recip = re.search(r"([A-Z_]+) holds its [A-Z_]+ in bits (\d+:\d+) \(([\d,]+) after reset", prose)
    if recip:
        add(recip.group(1), recip.group(2), "RECIP_P", recip.group(3), "")
    return found


# =============================================================================
# Map against the datasheet
# =============================================================================
@pyuvm.test()
class RegisterMapAgainstDatasheet(RegisterTest):
    """Reset values, write masks, access types and address decode of every register in the datasheet's table.

    The expectations come from the tables of the Interface Datasheet, section
    Registers, and not from the model. RO registers take a write of the
    inverted value with PSLVERR and keep their value, RW registers read back
    a written pattern through the mask of their fields, WO registers and WO
    fields read as zero, the W1C status clears only the bits written as 1, and
    every word offset of the 4 KB window outside the map gives PSLVERR on a
    read and on a write and changes no register.
    """

    max_cycles = 200_000

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.settle()
        self.env.registers.apb.log.setLevel("WARNING")
        table = datasheet_registers(self.lanes)
        errors = []
        checked = {name: register for name, register in table.items() if name != IDENTITY}
        self.logger.info(f"{len(table)} registers in the datasheet map, {len(checked)} checked here")

        async def check(name, expected, mask=0xFFFFFFFF, what=""):
            got = await self.read(table[name].offset)
            if got & mask != expected & mask:
                errors.append(f"{name}{what}: read {got:#010x}, expected {expected & mask:#010x} under {mask:#010x}")
            return got

        # reset values, and no bit outside the fields
        for register in checked.values():
            if register.name == "TAP_DATA":
                continue
            if register.reset is not None:
                await check(register.name, register.reset, what=" after reset")
            else:
                await check(register.name, 0, ~register.mask & 0xFFFFFFFF, what=" outside its fields after reset")

        # RO: a write fails and changes nothing
        for register in checked.values():
            if register.access != "RO":
                continue
            before = await self.read(register.offset)
            await self.write(register.offset, before ^ 0xFFFFFFFF, error=True)
            await check(register.name, before, what=" after a refused write")

        # unmapped offsets fail both ways and change no register
        mapped = {register.offset for register in table.values()}
        readable = [register for register in checked.values() if register.access in ("RO", "RW")
                    and register.name != "TAP_DATA"]
        snapshot = {register.name: await self.read(register.offset) for register in readable}
        unmapped = [offset for offset in range(0, APB_SPACE, 4) if offset not in mapped]
        for offset in unmapped:
            await self.read(offset, error=True)
            await self.write(offset, 0xFFFFFFFF, error=True)
        for register in readable:
            await check(register.name, snapshot[register.name], what=" after the unmapped writes")
        self.logger.info(f"{len(unmapped)} unmapped offsets refused both ways")

        # WO: reads return zero before and after a write of every field
        for register in checked.values():
            if register.access != "WO":
                continue
            await check(register.name, 0, what=" before a write")
            await self.write(register.offset, register.mask)
            await self.cycles(16)
            await check(register.name, 0, what=" after a write")

        # RW: patterns through the field mask, then the reset value again
        for register in checked.values():
            if register.access != "RW" or register.name == "TAP_DATA":
                continue
            for pattern in (0xFFFFFFFF, 0x00000000, 0xA5A5A5A5, 0x5A5A5A5A):
                value = pattern
                if register.name == "TAP_INDEX" and value & 0xF == 0xF:
                    # TAP = 15 is refused, which RegisterErrors checks
                    value &= ~1
                await self.write(register.offset, value)
                await check(register.name, value, register.read_mask, what=f" after writing {value:#010x}")
                await check(register.name, 0, ~register.read_mask & 0xFFFFFFFF, what=f" outside after {value:#010x}")
            if register.reset is not None:
                await self.write(register.offset, register.reset)
        await self.write(table["TAP_INDEX"].offset, 0)
        await self.write(table["TAP_DATA"].offset, 0x2AAA5555)
        await check("TAP_DATA", 0x2AAA5555, what=" through the tap window")
        await self.write(table["TAP_DATA"].offset, 0)

        # W1C: set bits by a refused and an accepted commit, then clear one at a time
        status = table["IRQ_STATUS"]
        both = regs.IRQ_COMMIT_REFUSED | regs.IRQ_COMMIT_ACCEPTED
        await self.write(status.offset, status.mask)
        await check("IRQ_STATUS", 0, both, what=" after clearing")
        active = beat.Settings().with_recip()
        await self.program_and_commit(active.replace(p=8))
        await self.program_and_commit(active, ENGINE_CYCLES)
        await check("IRQ_STATUS", both, both, what=" after a refused and an accepted commit")
        await self.write(status.offset, 0)
        await check("IRQ_STATUS", both, both, what=" after writing 0")
        await self.write(status.offset, regs.IRQ_COMMIT_ACCEPTED)
        await check("IRQ_STATUS", regs.IRQ_COMMIT_REFUSED, both, what=" after clearing COMMIT_ACCEPTED")
        await self.write(status.offset, regs.IRQ_COMMIT_REFUSED)
        await check("IRQ_STATUS", 0, both, what=" after clearing COMMIT_REFUSED")

        for text in errors[:24]:
            self.logger.error(text)
        assert not errors, f"{len(errors)} register checks fail: {errors[0]}"
        self.drop_objection()


@pyuvm.test()
class ConvergenceFieldsAtReset(RegisterTest):
    """EQ_CONV and EQ_CONV_STATUS field by field after reset, by the datasheet, and the settled rule's controls.

    SETTLE and CEILING must reset to 4 and 94 and read back a write without
    moving the other fields, and STALL and AVG must read 0 with no input.
    """

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.settle()
        table = datasheet_registers(self.lanes)
        control, status = table["EQ_CONV"], table["EQ_CONV_STATUS"]
        fields = {item.name: item for item in control.fields}
        readings = {item.name: item for item in status.fields}
        assert {"SETTLE", "CEILING"} <= set(fields), f"EQ_CONV fields of the datasheet: {sorted(fields)}"
        assert {"STALL", "AVG"} <= set(readings), f"EQ_CONV_STATUS fields of the datasheet: {sorted(readings)}"
        assert (fields["SETTLE"].reset, fields["CEILING"].reset) == (4, 94), (
            f"datasheet resets SETTLE {fields['SETTLE'].reset}, CEILING {fields['CEILING'].reset}")

        # every field at its reset value
        errors = []
        for register, items in ((control, fields), (status, readings)):
            word = await self.read(register.offset)
            for item in items.values():
                got = (word & item.mask) >> item.low
                if got != item.reset:
                    errors.append(f"{register.name}.{item.name} reads {got} after reset, expected {item.reset}")

        # SETTLE and CEILING take a write on their own
        for name in ("SETTLE", "CEILING"):
            item = fields[name]
            for value in ((1 << item.width) - 1, 0, 5 % (1 << item.width)):
                word = (control.reset & ~item.mask) | (value << item.low)
                await self.write(control.offset, word)
                got = await self.read(control.offset)
                if got != word:
                    errors.append(f"EQ_CONV reads {got:#010x} after writing {word:#010x} ({name} {value})")
        await self.write(control.offset, control.reset)
        got = await self.read(control.offset)
        if got != control.reset:
            errors.append(f"EQ_CONV reads {got:#010x} after writing its reset value {control.reset:#010x}")
        for text in errors:
            self.logger.error(text)
        assert not errors, f"{len(errors)} convergence field checks fail: {errors[0]}"
        self.drop_objection()


@pyuvm.test()
class RegisterIdentity(RegisterTest):
    """ID at 0x004 reads the block identifier and release of the datasheet and refuses a write."""

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        table = datasheet_registers(self.lanes)
        identity = table[IDENTITY]
        assert identity.offset == 0x004 and identity.access == "RO", f"datasheet ID entry {identity}"
        assert identity.reset == (0x504B << 16) | (0x01 << 8), f"datasheet ID reset {identity.reset}"
        # in the first cycles after the resets and after the gain engine has run
        for _ in range(2):
            got = await self.read(identity.offset)
            assert got == identity.reset, f"ID read {got:#010x}, expected {identity.reset:#010x}"
            await self.write(identity.offset, 0, error=True)
            got = await self.read(identity.offset)
            assert got == identity.reset, f"ID {got:#010x} after a refused write"
            await self.settle()
        self.drop_objection()
