# =============================================================================
# twin_eq.py : double-precision DD and pilot LMS of the equalizer
# =============================================================================
from dataclasses import dataclass

import numpy as np

from . import frame, twin
from .beat import MAX_TAPS, POLS

OUTPUT_SHIFT = 12
REGRESSOR_STEP = 16.0
VELOCITY_UNIT = 256.0
SEARCH_LAGS = 24
SEARCH_SEGMENT = 32


@dataclass
class DdSettings:
    """EQ_STEP, EQ_BLOCK and EQ_DD of the DD run as real step sizes."""

    dd_shift: int = 9
    pilot_gain: int = 2
    track_shift: int = 8
    ref_scale: int = 12
    settle: int = 10
    block: int = 16
    lanes: int = 4


def t2_stream(half_beats):
    """T/2 samples of both inputs in stream order, [input, sample]."""
    parts = []
    for half_beat in half_beats:
        order = half_beat.symbol_order()
        real = half_beat.i[:, order, :].reshape(POLS, -1)
        imag = half_beat.q[:, order, :].reshape(POLS, -1)
        parts.append(real + 1j * imag)
    return np.concatenate(parts, axis=1).astype(complex)


def regressors(stream, first, count):
    """u_i[2s + 1 - k] of symbols first to first + count - 1, [input, symbol, tap]."""
    symbols = np.arange(first, first + count)
    index = 2 * symbols[:, None] + 1 - np.arange(MAX_TAPS)[None, :]
    inside = (index >= 0) & (index < stream.shape[1])
    return np.where(inside[None], stream[:, np.clip(index, 0, stream.shape[1] - 1)], 0)


def equalize(taps, window):
    """Outputs [output, symbol] of taps [output, input, tap] in S1.14 units, as pkd_mimo_eq scales them."""
    return np.einsum("oik,isk->os", taps, window) / 2.0**OUTPUT_SHIFT


def symbol_offset(outputs, tx_exact):
    """Channel symbol index minus output index, from the known transmitted symbols."""
    count = outputs.shape[1] - 2 * SEARCH_LAGS
    best = None
    for lag in range(-SEARCH_LAGS, SEARCH_LAGS + 1):
        score = 0.0
        for pol in range(POLS):
            start = SEARCH_LAGS
            y = outputs[pol, start:start + count]
            x = tx_exact[pol, start + lag:start + lag + count]
            if start + lag < 0 or len(x) < count:
                score = -1.0
                break
            products = (y * np.conj(x))[: count // SEARCH_SEGMENT * SEARCH_SEGMENT]
            score += np.abs(products.reshape(-1, SEARCH_SEGMENT).sum(axis=1)).sum()
        if best is None or score > best[1]:
            best = (lag, score)
    return best[0]


def hard_decision(value, fmt):
    levels = twin.dimension_levels(fmt)
    real = levels[np.argmin(np.abs(value.real[:, None] - levels[None, :]), axis=1)]
    imag = levels[np.argmin(np.abs(value.imag[:, None] - levels[None, :]), axis=1)]
    return real + 1j * imag


class AdaptiveTwin:
    """DD and pilot LMS with tap velocities, in double precision, from given taps.

    Each term has its error at once, with the regressor of its own symbol, so
    the loop delay of the store and carrier recovery is left out. Taps change
    between chunks of two pilot blocks, and every term of a chunk is formed
    with the taps that filtered it.
    """

    def __init__(self, stream, taps, carrier, dd, channel_output, offset):
        self.stream = stream
        self.taps = np.asarray(taps, dtype=complex).copy()
        self.carrier = carrier
        self.dd = dd
        self.channel = channel_output
        self.offset = offset
        self.layout = frame.FrameLayout(carrier.p, channel_output.config.m)
        self.velocity = np.zeros_like(self.taps)
        self.accumulator = np.zeros_like(self.taps)
        self.terms = 0
        self.updates = 0

    # channel symbol c is output symbol c - offset
    def known_at(self, outputs_first, count):
        channel_index = np.arange(outputs_first, outputs_first + count) + self.offset
        positions = self.channel.positions[channel_index]
        kinds = self.layout.kinds()[positions]
        known = kinds != frame.KIND_DATA
        symbols = []
        for pol in range(POLS):
            codes = self.layout.known_codes(pol)[positions]
            symbols.append(np.array([frame.known_point_exact(int(code)) if code >= 0 else 0j for code in codes]))
        grid = positions % self.carrier.p == 0
        return known, symbols, grid

    def run(self, first, last, history=None):
        """Adapt over output symbols first to last - 1 and return every output."""
        chunk = 2 * self.carrier.p
        lookback = (2 * self.carrier.k + 2) * self.carrier.p
        outputs = np.zeros((POLS, last), dtype=complex)
        windows = {}
        pending = first
        for start in range(first, last, chunk):
            count = min(chunk, last - start)
            window = regressors(self.stream, start, count)
            outputs[:, start:start + count] = equalize(self.taps, window)
            windows[start] = window

            # phases of the symbols that now have K pilots ahead
            span_first = max(first, start + count - lookback)
            span = outputs[:, span_first:start + count]
            known, symbols, grid = self.known_at(span_first, span.shape[1])
            if np.count_nonzero(grid) < 2 * self.carrier.k + 1:
                continue
            first_grid = int(np.flatnonzero(grid)[0])
            results = [twin.recover(span[pol], known, symbols[pol], first_grid, self.carrier) for pol in range(POLS)]
            valid = results[0]["valid"] & results[1]["valid"]
            ready = [index for index in np.flatnonzero(valid) if span_first + index >= pending]
            if not ready:
                continue
            for index in ready:
                symbol = span_first + index
                self.term(symbol, span_first, index, results, known, symbols, grid, windows)
            pending = span_first + ready[-1] + 1
            for old in [key for key in windows if key + chunk < pending - lookback]:
                del windows[old]
        return outputs

    def term(self, symbol, span_first, index, results, known, symbols, grid, windows):
        # one term a row: the row's pilot when it has one, its last symbol otherwise
        lanes = self.dd.lanes
        row = np.arange(symbol - symbol % lanes, symbol - symbol % lanes + lanes)
        on_grid = self.channel.positions[row + self.offset] % self.carrier.p == 0
        chosen = row[on_grid][0] if on_grid.any() else row[-1]
        if symbol != chosen:
            return
        pilot = bool(on_grid.any())
        scale = 1.0 + self.dd.ref_scale / 512.0
        errors = []
        for pol in range(POLS):
            phase = results[pol]["phase"][index]
            y = results[pol]["derotated"][index] * np.exp(1j * phase)
            z = results[pol]["derotated"][index]
            reference = symbols[pol][index] if pilot else hard_decision(np.array([z]), self.carrier.fmt)[0]
            error = y - scale * reference * np.exp(1j * phase)
            errors.append(error * (2.0**self.dd.pilot_gain if pilot else 1.0))
        start = max(key for key in windows if key <= symbol)
        regressor = windows[start][:, symbol - start, :] / REGRESSOR_STEP
        gradient = np.array(errors)[:, None, None] * np.conj(regressor)[None, :, :]
        self.accumulator += gradient
        self.terms += 1
        if self.terms % self.dd.block == 0:
            shift = self.dd.dd_shift
            if self.updates < 16 * self.dd.settle:
                shift = max(shift - 2, 0)
            step = self.accumulator / 2.0**shift
            if self.dd.track_shift:
                nu = self.velocity.copy()
                self.velocity = self.velocity + self.accumulator / 2.0 ** (self.dd.track_shift + 8)
            else:
                nu = np.zeros_like(self.velocity)
            self.taps = self.taps - step - nu
            self.accumulator[:] = 0
            self.updates += 1


def carrier_settings(settings, n0):
    return twin.CarrierSettings(fmt=settings.format, p=settings.p, k=settings.k, em_iter=settings.em_iter,
                                em_cand=settings.em_cand, ma_len=settings.ma_len, pn_var=settings.pn_var / 2**32,
                                n0=float(n0))

