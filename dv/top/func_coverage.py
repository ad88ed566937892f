# =============================================================================
# func_coverage.py : top-level functional coverage bins
# =============================================================================
import json
from pathlib import Path

RESULTS_FILE = "functional_coverage.json"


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


class FunctionalCoverage:
    """Counts the port bins of one simulation and writes them to its test folder."""

    def __init__(self):
        self.lanes = None
        self.counts = {}
        self.inside_superframe = False
        self.old_format = None
        self.old_spacing_pending = False
        self.settings = None
        self.superframe_clean = False

    def start(self, lanes, settings):
        self.lanes = lanes
        self.settings = settings
        for name, builds in list(PORT_BINS.items()) + list(CROSS_BINS.items()):
            if lanes in builds:
                self.counts.setdefault(name, 0)

    def hit(self, name):
        if name in self.counts:
            self.counts[name] += 1

    # -------------------------------------------------------------------------
    # Samples
    # -------------------------------------------------------------------------
    def sample_stall(self):
        if self.inside_superframe:
            self.hit("ready_low_inside_superframe")

    def sample_beat(self, tuser, tlast):
        if tuser.sf_start:
            self.inside_superframe = True
            self.old_spacing_pending = False
            self.superframe_clean = True
        if tuser.discard or tuser.format != self.settings.format:
            self.superframe_clean = False
        if tuser.discard:
            self.hit("superframe_discarded")
        if tuser.pilot:
            if self.old_spacing_pending:
                self.hit("pilot_of_old_spacing_after_spacing_commit")
            if self.old_format is not None and tuser.format == self.old_format:
                self.hit("pilot_of_old_format_after_format_commit")
        if tuser.format != self.old_format:
            self.old_format = None
        if tlast:
            if self.inside_superframe and self.superframe_clean:
                self.hit(em_mode_bin(self.settings))
            self.inside_superframe = False
            self.superframe_clean = False

    def sample_commit(self, old_settings, new_settings):
        """A commit written: pilots that still leave under the old setting count."""
        if new_settings.p != old_settings.p:
            self.old_spacing_pending = True
        if new_settings.format != old_settings.format:
            self.old_format = old_settings.format
        self.settings = new_settings
        self.superframe_clean = False

    def sample_reset(self):
        self.inside_superframe = False
        self.superframe_clean = False
        self.old_spacing_pending = False
        self.old_format = None

    # -------------------------------------------------------------------------
    # Results
    # -------------------------------------------------------------------------
    def save(self, folder=None):
        path = Path(folder or Path.cwd()) / RESULTS_FILE
        path.write_text(json.dumps({"lanes": self.lanes, "bins": self.counts}, indent=1, sort_keys=True))


COVERAGE = FunctionalCoverage()
