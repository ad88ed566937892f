# =============================================================================
# test_low_snr_lock.py : acquisition at the low end of the 64-QAM window
# =============================================================================
from dataclasses import replace

import numpy as np
import pyuvm

from top.rx_env import TrafficTest
from top.test_lock import LockTest
from top.test_restart import gray_qam_ber
from top.top_settings import rotation
from pkdmodel import accuracy, channel, frame
from pkdmodel.beat import BITS_PER_DIM

# The BER after LOCKED must not exceed that of Gray QAM on AWGN alone at an
# SNR 3 dB below the channel's. The perfectly equalized twin loses about
# 0.5 dB at 10.1 dB and 3.8e-5, and the other polarization at a tenth of the
# output power alone costs 3.5 dB there.
MARGIN_DB = 3.0
# Share of the other polarization's power in an output below which the run
# rule of the convergence measure passes 64-QAM
SHARE_LIMIT = 0.1
DRAW_SNR_DB = (10.0, 12.0)
DRAW_LINEWIDTH = (1e-5, 1e-4)
DRAW_OFFSET_MHZ = 250.0
DRAW_PPM = 100.0


def turned(angle, draws):
    """Jones matrix of a rotation by angle between two phase plates drawn at random."""
    phases = draws.uniform(0.0, 2.0 * np.pi, 3)
    plate = np.diag([np.exp(1j * phases[0]), np.exp(1j * phases[1])])
    return plate @ rotation(angle, phases[2])


# =============================================================================
# Base test
# =============================================================================
class LowSnrLockTest(LockTest):
    """64-QAM from reset in the product configuration near the low end of its SNR window.

    The run stops at LOCKED plus the superframes compared, or at 100,000
    symbols after aresetn without LOCKED. The first superframes after LOCKED
    must decode, polarization by polarization, to the data that the channel
    sent on the same polarization, with a BER within MARGIN_DB of Gray QAM on
    the AWGN alone and at most SHARE_LIMIT of the power from the other
    polarization.
    """

    fmt = 2
    measure_twin = False
    superframes_after_lock = 16
    compared_superframes = 12
    angle = None

    @property
    def writes_eq_dd(self):
        return True

    def channel_config(self):
        if getattr(self, "drawn_config", None) is not None:
            return replace(self.drawn_config)
        if self.angle is None:
            return super().channel_config()
        config = TrafficTest.channel_config(self)
        config.symbols = self.channel_symbols
        config.linewidth_ts = self.linewidth
        config.freq_offset_hz = self.freq_offset_mhz * 1e6
        config.ppm = self.ppm
        draws = np.random.default_rng([self.seed, 3])
        config.jones = turned(self.angle, draws)
        config.timing_offset = float(draws.random())
        self.swapped = False
        self.drawn_config = replace(config)
        return config

    def check_after_lock(self):
        errors = super().check_after_lock()
        return errors + self.check_separation()

    def check_separation(self):
        """BER, order of the polarizations and leakage of the first compared superframes after LOCKED."""
        chosen = self.delivered[:self.compared_superframes]
        if len(chosen) < self.compared_superframes:
            return [f"{len(chosen)} superframes delivered after LOCKED, {self.compared_superframes} needed "
                    f"for the data check"]
        output = self.traffic_output
        layout = frame.FrameLayout(self.frame.p, self.frame.m)
        data = layout.kinds()[accuracy.TRAIN_LEN:] == frame.KIND_DATA
        width = 2 * BITS_PER_DIM[self.fmt]
        bound = gray_qam_ber(self.fmt, self.snr_db - MARGIN_DB)
        errors = []
        for pol in range(2):
            other = 1 - pol
            wrong = [0, 0]
            bits = 0
            decided, sent, crossed = [], [], []
            for item in chosen:
                span = slice(item["start"] + accuracy.TRAIN_LEN, item["start"] + self.length)
                hard = (item["payload"][pol][data][:, :width] < 0).astype(int)
                for index, source in enumerate((pol, other)):
                    wrong[index] += int(np.count_nonzero(hard != output.labels[source][span][data][:, :width]))
                bits += hard.size
                decided.append(frame.map_exact(hard, self.fmt))
                sent.append(output.tx_exact[pol][span][data])
                crossed.append(output.tx_exact[other][span][data])
            decided, sent, crossed = (np.concatenate(values) for values in (decided, sent, crossed))

            # gains of the decisions on the sent symbols of each polarization
            gain = np.vdot(sent, decided) / np.vdot(sent, sent)
            leak = np.vdot(crossed, decided) / np.vdot(crossed, crossed)
            share = abs(leak) ** 2 / (abs(gain) ** 2 + abs(leak) ** 2)
            rate, rate_other = wrong[0] / bits, wrong[1] / bits
            name = "XY"[pol]
            self.logger.info(f"output {name} over {len(chosen)} superframes from channel symbol {chosen[0]['start']}: "
                             f"BER {rate:.4f} against the sent {name} data, {rate_other:.4f} against "
                             f"{'XY'[other]}; bound {bound:.4f}; gain {abs(gain):.3f}, share of {'XY'[other]} "
                             f"{share:.4f}")
            if rate_other <= rate:
                errors.append(f"output {name} matches the sent {'XY'[other]} data (BER {rate_other:.4f}) better "
                              f"than its own ({rate:.4f})")
            if rate > bound:
                errors.append(f"output {name}: BER {rate:.4f} over {bound:.4f} of Gray 64-QAM at "
                              f"{self.snr_db - MARGIN_DB:g} dB")
            if share > SHARE_LIMIT:
                errors.append(f"output {name} carries {share:.3f} of its power from {'XY'[other]}, "
                              f"limit {SHARE_LIMIT}")
        return errors


# =============================================================================
# Reported input at LANES = 4
# =============================================================================
def add_reported_case(seed):
    """Registers the reported input with the rotation's phases, sampling phase and noise of a seed."""
    name = f"LockQam64Snr10ReportedSeed{seed}"
    case = type(name, (LowSnrLockTest,), {
        "__doc__": f"64-QAM at 10.1 dB and 3.8e-5, 1.60 rad, +19.5 MHz and -84.7 ppm, as reported at LANES = 4, "
                   f"seed {seed}.",
        "__module__": __name__,
        "seed": seed, "snr_db": 10.1, "linewidth": 3.8e-5, "angle": 1.60,
        "freq_offset_mhz": 0.0039 * channel.BAUD / 1e6, "ppm": -84.7,
    })
    globals()[name] = pyuvm.test()(case)
    return name


REPORTED_CASES = [add_reported_case(seed) for seed in range(1401, 1417)]


# =============================================================================
# Drawn points
# =============================================================================
def drawn_point(seed):
    """SNR, linewidth, carrier offset (MHz) and symbol-rate offset (ppm) of a drawn point."""
    draws = np.random.default_rng([seed, 11])
    snr_db = round(float(draws.uniform(*DRAW_SNR_DB)), 2)
    linewidth = float(f"{10 ** draws.uniform(*np.log10(DRAW_LINEWIDTH)):.2g}")
    offset_mhz = round(float(draws.uniform(-DRAW_OFFSET_MHZ, DRAW_OFFSET_MHZ)), 1)
    ppm = round(float(draws.uniform(-DRAW_PPM, DRAW_PPM)), 1)
    return snr_db, linewidth, offset_mhz, ppm


def add_drawn_case(seed):
    """Registers the case of a drawn point, with a random rotation, swap and inversion, and returns its name."""
    snr_db, linewidth, offset_mhz, ppm = drawn_point(seed)
    name = f"LockQam64Drawn{seed}"
    case = type(name, (LowSnrLockTest,), {
        "__doc__": f"64-QAM at {snr_db:g} dB and {linewidth:g}, {offset_mhz:+g} MHz and {ppm:+g} ppm, "
                   f"drawn from seed {seed}.",
        "__module__": __name__,
        "seed": seed, "snr_db": snr_db, "linewidth": linewidth, "freq_offset_mhz": offset_mhz, "ppm": ppm,
    })
    globals()[name] = pyuvm.test()(case)
    return name


DRAWN_CASES = [add_drawn_case(seed) for seed in range(1502, 1511)]
