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
    lost_to_lock: int = 0
    unsent: int = 0
    llr_mismatches: int = 0
    errors: list = field(default_factory=list)


def same_superframe_start(got, want):
    """First beats that carry the same markers and nearly the same LLRs."""
    if want is None:
        return False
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
    """tlast and discard set, and every other field and tdata zero except format."""
    tuser = llr_beat.tuser
    return (tuser.discard == 1 and llr_beat.tlast == 1 and tuser.lane_valid == 0 and tuser.pilot == 0
            and tuser.sf_start == 0 and tuser.sf_lane == 0 and not np.any(llr_beat.llr))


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


def lock_loss_end(model_superframes, start, gen):
    """Index of the superframe that the model cut at a loss of lock, from start on within gen, or None."""
    for index in range(start, len(model_superframes)):
        superframe = model_superframes[index]
        if superframe.gen != gen:
            return None
        if superframe.lock_lost:
            return index
    return None


def compare_streams(got_beats, model_superframes, backpressure):
    """Every model superframe in turn is delivered whole or, under backpressure, flagged by a discard beat.

    A flagged superframe is a leading part of the model superframe followed by
    one discard beat, or the discard beat alone when none of it was written.
    A superframe that is neither delivered nor flagged is missing, and so is
    every superframe between two delivered ones that the stream passes over.

    The model takes out_enable and lock_gen with the input beat that releases
    a row from its store, which comes before the row reaches the output stage
    in the block. At a loss of lock the stream can therefore cut an earlier
    superframe of the same generation than the model, or leave out the last
    superframes of that generation. Such a cut needs no backpressure, and the
    superframes after it up to the one that the model cut at the loss of lock
    are lost to the lock and must not appear.
    """
    result = Comparison()
    groups, tail = split_superframes(got_beats)
    pointer = 0
    for number, group in enumerate(groups):
        if pointer >= len(model_superframes):
            result.errors.append(f"superframe {number}: {len(group)} beats past the model's "
                                 f"{len(model_superframes)} superframes")
            break
        head = group[0]
        cut = is_discard_beat(group[-1])
        body = group[:-1] if cut else group

        # a superframe the stream passed over
        found = pointer
        if body and not same_superframe_start(head, first_beat(model_superframes[pointer])):
            found = None
            for index in range(pointer + 1, len(model_superframes)):
                if same_superframe_start(head, first_beat(model_superframes[index])):
                    found = index
                    break
            if found is None:
                result.errors.append(f"superframe {number}: first beat ({describe(head)}) matches no expected "
                                     f"superframe from {pointer} on")
                break
            if lock_loss_end(model_superframes, pointer, model_superframes[pointer].gen) == found - 1:
                result.lost_to_lock += found - pointer
            else:
                result.skipped += found - pointer
                result.errors.append(f"superframe {number}: expected superframes {pointer} to {found - 1} "
                                     f"missing, neither delivered nor flagged")

        model = model_superframes[found]
        want_body = [item for item in model.beats if not is_discard_beat(item)]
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
        if cut:
            result.discards += 1
            if body and group[-1].tuser.format != model.format:
                result.errors.append(f"superframe {number}: discard beat of format {group[-1].tuser.format}, "
                                     f"the superframe's format is {model.format}")
            lock_end = None if model.discarded else lock_loss_end(model_superframes, found + 1, model.gen)
            if lock_end is not None:
                result.lost_to_lock += lock_end - found
                found = lock_end
            elif not (model.discarded or backpressure):
                result.errors.append(f"superframe {number}: cut after {len(body)} beats without backpressure")
            if model.discarded and len(body) > len(want_body):
                result.errors.append(f"superframe {number}: cut after {len(body)} beats, the model after "
                                     f"{len(want_body)}")
        elif model.discarded or len(body) != len(want_body):
            result.errors.append(f"superframe {number}: delivered whole with {len(body)} beats, "
                                 f"expected {len(want_body)}{' and a cut' if model.discarded else ''}")
        result.beats += limit
        result.superframes += 1
        pointer = found + 1
        if len(result.errors) > MAX_REPORTED:
            break
    result.unsent = len(model_superframes) - pointer
    if tail and not result.errors and pointer < len(model_superframes):
        want_body = [item for item in model_superframes[pointer].beats if not is_discard_beat(item)]
        for index, item in enumerate(tail[: len(want_body)]):
            if not beats_equal(item, want_body[index]):
                result.errors.append(f"unfinished superframe beat {index}: got {describe(item)}, "
                                     f"expected {describe(want_body[index])}")
                break
            result.beats += 1
    return result


def first_beat(superframe):
    return superframe.beats[0] if superframe.beats else None
