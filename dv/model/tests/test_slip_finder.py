# =============================================================================
# test_slip_finder.py : slip finder on planted and clean streams
# =============================================================================
import numpy as np

from pkdmodel import frame, slips, twin

FORMAT = 2
SYMBOLS = 60_000
WINDOW = 64


def decisions_at(snr_db, seed, count=SYMBOLS):
    """64-QAM symbols and their nearest-point decisions after AWGN at Es/N0 snr_db."""
    rng = np.random.default_rng(seed)
    points, _ = frame.constellation_exact(FORMAT)
    sent = points[rng.integers(0, len(points), count)]
    sigma = 512.0 / np.sqrt(10 ** (snr_db / 10.0))
    received = sent + sigma / np.sqrt(2.0) * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    decided = points[np.argmin(np.abs(received[:, None] - points[None, :]), axis=1)]
    return sent, decided


def spacing():
    return 2.0 * twin.level_spacing(FORMAT)


# =============================================================================
# Clean stream
# =============================================================================
def test_clean_stream_has_no_slip():
    sent, decided = decisions_at(10.0, 1)
    report = slips.find_slips(decided, sent, spacing(), WINDOW)
    assert report.windows == SYMBOLS // WINDOW
    assert report.slips == []
    assert report.rotated_windows == 0
    assert np.all(report.rotations == 0)
    # at 10 dB two decisions in three are wrong, and the right turn still wins every window
    assert 0.25 < report.matches.mean() < 0.45
    turned, turned_matches = slips.window_rotations(decided * 1j, sent, WINDOW, spacing())
    assert np.all(turned == 3)
    assert np.allclose(turned_matches, report.matches)


# =============================================================================
# Planted slips
# =============================================================================
def test_planted_quarter_turn_is_found():
    sent, decided = decisions_at(10.0, 2)
    slip_at = 25_000
    decided = decided.copy()
    decided[slip_at:] = decided[slip_at:] * -1j
    report = slips.find_slips(decided, sent, spacing(), WINDOW)
    assert len(report.slips) == 1, report.summary()
    found = report.slips[0]
    assert found.before == 0 and found.after == 1
    # the window that holds the slip is split, so the change shows in it or the next one
    assert slip_at - WINDOW < found.symbol <= slip_at + WINDOW


def test_planted_slip_and_return():
    sent, decided = decisions_at(10.0, 3)
    decided = decided.copy()
    decided[10_000:30_000] = decided[10_000:30_000] * -1.0
    report = slips.find_slips(decided, sent, spacing(), WINDOW)
    assert [(slip.before, slip.after) for slip in report.slips] == [(0, 2), (2, 0)], report.summary()


def test_short_excursion_is_not_a_slip():
    sent, decided = decisions_at(10.0, 4)
    decided = decided.copy()
    first = 40 * WINDOW
    decided[first:first + 2 * WINDOW] = decided[first:first + 2 * WINDOW] * 1j
    report = slips.find_slips(decided, sent, spacing(), WINDOW, hold=3)
    assert report.slips == []
    assert report.rotated_windows == 2
    assert list(np.flatnonzero(report.rotations)) == [40, 41]


def test_rotated_start_is_reported():
    sent, decided = decisions_at(10.0, 5, count=WINDOW * 50)
    report = slips.find_slips(decided * 1j, sent, spacing(), WINDOW)
    assert report.slips == []
    assert np.all(report.rotations == 3)
