# =============================================================================
# test_small_n0.py : small N0 on a noiseless channel
# =============================================================================
import pyuvm

from top.rx_env import default_controls
from top.test_carrier import CarrierTest
from top.test_settings import delivered, match_transmitter
from pkdmodel import regs
from pkdmodel.beat import Settings

N0_VALID = 1 << 31
N0_FEEDBACK = 1 << 8
MON_AVG_LOG2 = 8


class SmallN0Test(CarrierTest):
    """64-QAM at P = 16 and M = 128 without noise or phase noise, in MANUAL, with a small N0.

    CFG_PN_VAR keeps its reset value, so V1 of the gain sets is 2 or more for
    every N0 up to 159. N0_DEFAULT is written before the traffic. Every
    checker must stay quiet, the output must equal the model, and every data
    bit of every delivered superframe must be right.
    """

    frame = Settings(format=2, p=16, m=128, k=2, pn_var=regs.PN_VAR_RESET)
    snr_db = None
    linewidth = 0.0
    symbols = 24_000
    min_superframes = 4
    measure = False
    check_latency = False
    n0_default = 10436
    n0_feedback = False

    def controls(self):
        return default_controls(n0_default=self.n0_default, n0_feedback=self.n0_feedback,
                                mon_avg_log2=MON_AVG_LOG2)

    async def apply_controls(self, controls):
        await super().apply_controls(controls)
        await self.write("MON_CTRL", MON_AVG_LOG2 | (N0_FEEDBACK if controls.n0_feedback else 0))

    async def after_traffic(self):
        await super().after_traffic()
        self.n0_estimate = await self.read("N0_ESTIMATE")

    def check_phase(self):
        super().check_phase()
        found = [match_transmitter(item, self.traffic_output, self.lanes)
                 for item in delivered(self.env.output.received)]
        assert len(found) >= self.min_superframes, f"{len(found)} whole superframes delivered"
        wrong = [(number, item.bit_errors, item.bits) for number, item in enumerate(found)
                 if item.start is None or item.bit_errors]
        bits = sum(item.bits for item in found)
        self.logger.info(f"N0_DEFAULT {self.n0_default}, N0_ESTIMATE {self.n0_estimate:#x}: "
                         f"{len(found)} superframes, {bits} bits, wrong {wrong}")
        assert not wrong, f"superframes with wrong bits (number, errors, bits): {wrong}"
        if self.n0_feedback:
            assert self.n0_estimate & N0_VALID, f"N0_ESTIMATE {self.n0_estimate:#x} never valid"


@pyuvm.test()
class SmallN0Default1(SmallN0Test):
    n0_default = 1


@pyuvm.test()
class SmallN0Default64(SmallN0Test):
    n0_default = 64


@pyuvm.test()
class SmallN0Default100(SmallN0Test):
    n0_default = 100


@pyuvm.test()
class SmallN0Default120(SmallN0Test):
    n0_default = 120


@pyuvm.test()
class SmallN0Default159(SmallN0Test):
    n0_default = 159


@pyuvm.test()
class SmallN0Feedback(SmallN0Test):
    """The N0 estimate of the noiseless channel, which rests on the receiver's own floor."""

    n0_feedback = True
    symbols = 32_000
