# =============================================================================
# func_coverage.py : top-level functional coverage bins
# =============================================================================
import json
from dataclasses import dataclass, field
from pathlib import Path

RESULTS_FILE = "functional_coverage.json"
TRAINING_SYMBOLS = 64


# =============================================================================
# Bins seen at the ports
# =============================================================================
# Each bin is named once here, with the build it applies to. Bins of internal
# events are cover properties of the bound checkers and are counted by the
# line and branch coverage run instead.
PORT_BINS = {
    "ready_low_inside_superframe": (4, 16),
    "superframe_discarded": (4, 16),
    "pilot_of_old_spacing_after_spacing_commit": (4, 16),
    "pilot_of_old_format_after_format_commit": (4, 16),
}

# A superframe leaves whole with this format while this candidate set size
# and EM iteration count are the committed ones. The cross is reported, and
# only the bins above must be hit.
FORMATS = ("qpsk", "qam16", "qam64", "qam256")
CANDIDATES = (1, 4, 9)
CROSS_BINS = {}
for format_index, format_name in enumerate(FORMATS):
    for cand_index, cand_count in enumerate(CANDIDATES):
        for iterations in range(4):
            CROSS_BINS[f"em_mode_{format_name}_cand{cand_count}_iter{iterations}"] = (4, 16)


def em_mode_bin(settings):
    return f"em_mode_{FORMATS[settings.format]}_cand{CANDIDATES[settings.em_cand]}_iter{settings.em_iter}"


def signature(settings):
    """The fields of a set that the output stream shows: format, pilot spacing and payload length."""
    if settings is None:
        return None
    return settings.format, settings.p, settings.m * settings.p - TRAINING_SYMBOLS


# =============================================================================
# Superframes as they leave
# =============================================================================
@dataclass
class Departure:
    """One superframe on m_axis, from its sf_start beat to its tlast."""

    format: int
    symbols: int = 0
    pilots: list = field(default_factory=list)
    pilots_after_format_commit: int = 0
    pilots_after_spacing_commit: int = 0
    discarded: bool = False
    whole: bool = False

    @property
    def spacing(self):
        """Pilot spacing from the payload indices of its first two pilots."""
        if len(self.pilots) < 2:
            return None
        return self.pilots[1] - self.pilots[0]

    def signature(self):
        return self.format, self.spacing, self.symbols


@dataclass
class Change:
    """A commit of a new format or pilot spacing, waiting to be seen on m_axis."""

    old: int
    new: int
    previous: Departure = None


class FunctionalCoverage:
    """Counts the port bins of one simulation and writes them to its test folder.

    A committed set takes effect at an epoch flip, which the ports do not
    show, so the set that a superframe was sent under is followed by what the
    stream shows. A commit applies at once when no input beat has been taken
    since aresetn, because frame sync cannot be in lock. Otherwise the new set
    is taken as active from the first whole superframe whose format, pilot
    spacing and length are its own and not those of the set before. A set
    that differs from the one before only in fields the stream does not show
    leaves the active set unknown, and no cross bin is counted until the
    stream or a reset tells it again.
    """

    def __init__(self):
        self.counts = {}
        self.lanes = None
        self.clear(None)

    def clear(self, settings):
        self.settings = settings
        self.last_accepted = settings
        self.queued = []
        self.current = None
        self.previous = None
        self.spacing_change = None
        self.format_change = None

    def start(self, lanes, settings):
        self.lanes = lanes
        self.clear(settings)
        for name, builds in list(PORT_BINS.items()) + list(CROSS_BINS.items()):
            if lanes in builds:
                self.counts.setdefault(name, 0)

    def hit(self, name, count=1):
        if name in self.counts:
            self.counts[name] += count

    # -------------------------------------------------------------------------
    # Samples
    # -------------------------------------------------------------------------
    def sample_stall(self):
        if self.current is not None:
            self.hit("ready_low_inside_superframe")

    def sample_beat(self, tuser, tlast):
        if tuser.sf_start:
            if self.current is not None:
                self.previous = None
            self.current = Departure(tuser.format)
            self.format_seen()
        departure = self.current
        if tuser.discard:
            self.hit("superframe_discarded")
        if departure is not None:
            departure.discarded |= bool(tuser.discard)
            known = len(departure.pilots)
            first_lane = tuser.sf_lane if tuser.sf_start else 0
            for lane in range(first_lane, self.lanes):
                if not (tuser.lane_valid >> lane) & 1:
                    continue
                if (tuser.pilot >> lane) & 1:
                    departure.pilots.append(departure.symbols)
                    departure.pilots_after_format_commit += self.format_change is not None
                    departure.pilots_after_spacing_commit += self.spacing_change is not None
                departure.symbols += 1
            if known < 2 <= len(departure.pilots):
                self.spacing_seen()
        if tlast:
            if departure is not None:
                departure.whole = not departure.discarded
                if departure.whole:
                    self.count_mode(departure)
            self.previous = departure
            self.current = None

    def format_seen(self):
        """A new superframe starts: pilots of the old format count once the new format leaves."""
        change = self.format_change
        departure = self.current
        if change is None or departure.format != change.new:
            return
        previous = self.previous
        if previous is not None and previous.format == change.old:
            self.hit("pilot_of_old_format_after_format_commit", previous.pilots_after_format_commit)
        self.format_change = None

    def spacing_seen(self):
        change = self.spacing_change
        departure = self.current
        if change is None or departure.spacing != change.new:
            return
        previous = self.previous
        if previous is not None and previous.spacing == change.old:
            self.hit("pilot_of_old_spacing_after_spacing_commit", previous.pilots_after_spacing_commit)
        self.spacing_change = None

    def count_mode(self, departure):
        seen = departure.signature()
        if self.queued and seen == signature(self.queued[0]) and seen != signature(self.settings):
            self.settings = self.queued.pop(0)
        if self.settings is None or seen != signature(self.settings):
            return
        if any(signature(item) == seen for item in self.queued):
            return
        self.hit(em_mode_bin(self.settings))

    def sample_commit(self, old_settings, new_settings, at_once=False):
        """An accepted commit of new_settings over old_settings, the last accepted set."""
        self.last_accepted = new_settings
        if at_once:
            self.settings = new_settings
            self.queued = []
            return
        if new_settings.p != old_settings.p:
            self.spacing_change = Change(old_settings.p, new_settings.p)
        if new_settings.format != old_settings.format:
            self.format_change = Change(old_settings.format, new_settings.format)
        if signature(new_settings) == signature(old_settings):
            self.settings = None
            self.queued = []
        else:
            self.queued.append(new_settings)

    def sample_reset(self):
        """aresetn: both banks load from the last accepted set."""
        self.clear(self.last_accepted)

    def sample_register_reset(self, reset_settings):
        """presetn: the last accepted set returns to its reset value, the banks are unknown."""
        self.last_accepted = reset_settings
        self.settings = None
        self.queued = []

    # -------------------------------------------------------------------------
    # Results
    # -------------------------------------------------------------------------
    def save(self, folder=None):
        path = Path(folder or Path.cwd()) / RESULTS_FILE
        path.write_text(json.dumps({"lanes": self.lanes, "bins": self.counts}, indent=1, sort_keys=True))


COVERAGE = FunctionalCoverage()
