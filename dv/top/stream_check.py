# =============================================================================
# stream_check.py : output stream against the model's superframes
# =============================================================================
from dataclasses import dataclass, field

import numpy as np

MAX_REPORTED = 40


@dataclass
class Comparison:
    superframes: int = 0
    beats: int = 0
    discards: int = 0
    skipped: int = 0
    llr_mismatches: int = 0
    errors: list = field(default_factory=list)


def same_superframe_start(got, want):
    """First beats that carry the same markers and nearly the same LLRs."""
    if got.tuser != want.tuser or got.tlast != want.tlast:
        return False
    return np.count_nonzero(got.llr != want.llr) <= got.llr.size // 10


def beats_equal(got, want):
    return (np.array_equal(got.llr, want.llr) and got.tuser == want.tuser and got.tlast == want.tlast)


def describe(llr_beat):
    tuser = llr_beat.tuser
    return (f"lane_valid {tuser.lane_valid:#06x} pilot {tuser.pilot:#06x} sf {tuser.sf_start}/{tuser.sf_lane} "
            f"format {tuser.format} discard {tuser.discard} tlast {llr_beat.tlast}")


def split_superframes(beats):
    groups = []
    current = []
    for item in beats:
        current.append(item)
        if item.tlast:
            groups.append(current)
            current = []
    return groups, current


def is_discard_beat(llr_beat):
    return (llr_beat.tuser.discard == 1 and llr_beat.tlast == 1 and llr_beat.tuser.lane_valid == 0
            and not np.any(llr_beat.llr))


def lane_run_errors(llr_beats, lanes):
    """Lane rule over the beats of one superframe, from its first payload symbol on.

    Each beat must hold one run of consecutive lanes, and each run must start
    in the lane after the previous beat's last symbol, so that symbol s of the
    superframe sits in lane (sf_lane + s) mod LANES.
    """
    errors = []
    expected_head = None
    for index, llr_beat in enumerate(llr_beats):
        mask = llr_beat.tuser.lane_valid
        count = bin(mask).count("1")
        if mask >> lanes:
            errors.append(f"beat {index}: lane_valid {mask:#06x} has lanes past {lanes - 1}")
            continue
        if count == 0:
            errors.append(f"beat {index}: no valid lane")
            continue
        if count == lanes:
            # a full row has no start of its own, so it takes the expected one
            head = expected_head if expected_head is not None else llr_beat.tuser.sf_lane
        else:
            # the run starts at the valid lane whose lower neighbour is empty
            head = next(lane for lane in range(lanes)
                        if (mask >> lane) & 1 and not (mask >> ((lane - 1) % lanes)) & 1)
        run = sum(1 << ((head + offset) % lanes) for offset in range(count))
        if run != mask:
            errors.append(f"beat {index}: lane_valid {mask:#06x} is not one run of lanes")
        if index == 0 and llr_beat.tuser.sf_start and head != llr_beat.tuser.sf_lane:
            errors.append(f"beat 0: run starts in lane {head}, sf_lane {llr_beat.tuser.sf_lane}")
        if expected_head is not None and head != expected_head:
            errors.append(f"beat {index}: run starts in lane {head}, expected {expected_head}")
        expected_head = (head + count) % lanes
    return errors


def compare_streams(got_beats, model_superframes, backpressure):
    """Every delivered superframe is a model superframe, whole or cut short by a discard beat."""
    result = Comparison()
    groups, tail = split_superframes(got_beats)
    pointer = 0
    may_skip = False
    for number, group in enumerate(groups):
        head = group[0]
        if is_discard_beat(head) and len(group) == 1:
            # a cut with nothing written before it
            result.discards += 1
            may_skip = True
            continue
        found = None
        for index in range(pointer, len(model_superframes)):
            candidate = model_superframes[index]
            if candidate.beats and same_superframe_start(head, candidate.beats[0]):
                found = index
                break
            if not (may_skip or backpressure):
                break
        if found is None:
            result.errors.append(f"superframe {number}: first beat ({describe(head)}) matches no expected "
                                 f"superframe from {pointer} on")
            break
        if found > pointer:
            result.skipped += found - pointer
        want = model_superframes[found].beats
        cut = is_discard_beat(group[-1]) and group[-1] is not group[0]
        body = group[:-1] if cut else group
        want_body = [item for item in want if not is_discard_beat(item)]
        limit = min(len(body), len(want_body))
        for index in range(limit):
            got_beat = body[index]
            want_beat = want_body[index]
            if got_beat.tuser != want_beat.tuser or got_beat.tlast != want_beat.tlast:
                result.errors.append(f"superframe {number} beat {index}: got {describe(got_beat)}, "
                                     f"expected {describe(want_beat)}")
                break
            bad = np.argwhere(got_beat.llr != want_beat.llr)
            result.llr_mismatches += len(bad)
            if len(bad):
                values = [(position.tolist(), int(got_beat.llr[tuple(position)]),
                           int(want_beat.llr[tuple(position)])) for position in bad[:3]]
                result.errors.append(f"superframe {number} beat {index}: LLR [pol, lane, slot] got, "
                                     f"expected {values}")
        if len(body) > len(want_body):
            result.errors.append(f"superframe {number}: {len(body)} beats, expected {len(want_body)}")
        if not cut:
            if model_superframes[found].discarded or len(body) != len(want_body):
                result.errors.append(f"superframe {number}: delivered whole with {len(body)} beats, "
                                     f"expected {len(want_body)}"
                                     f"{' and a cut' if model_superframes[found].discarded else ''}")
        else:
            result.discards += 1
        result.beats += limit
        result.superframes += 1
        may_skip = cut
        pointer = found + 1
        if len(result.errors) > MAX_REPORTED:
            break
    if tail and not result.errors and pointer < len(model_superframes):
        want_body = [item for item in model_superframes[pointer].beats if not is_discard_beat(item)]
        for index, item in enumerate(tail[: len(want_body)]):
            if not beats_equal(item, want_body[index]):
                result.errors.append(f"unfinished superframe beat {index}: got {describe(item)}, "
                                     f"expected {describe(want_body[index])}")
                break
            result.beats += 1
    return result
