"""Cycles in which a unit handles a relock, fast command, link loss, training or commit, from the reference model."""

import re
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(REPO / "dv" / "model"))

from mtmodel import constants as k  # noqa: E402
from mtmodel.aligner import align  # noqa: E402
from mtmodel.control import Control  # noqa: E402
from mtmodel.packer import training_frames  # noqa: E402
from mtmodel.stimulus import parse  # noqa: E402

SLOT = k.SLOT_CYCLES

# Flops of the unit that handles each kind of event, as patterns on the
# instance path of the flop list
FLOP_GROUPS = {
    "time_base": r"^u_time_base\.",
    "aligner": r"^u_link_aligner\.",
    "training": r"^(u_packer\.u_train_left|u_time_base\.u_train)$",
    "buffer": r"^u_payload_buffer\.",
    "commit": r"^(u_cfg_rad\.u_commit\.|u_time_base\.u_commit$)",
}

# Per test, the events injected into and the flops injected while they run
EVENT_TESTS = {
    "relock": [("relock", "time_base")],
    "crossing_reset_off_wrap": [("crossing_reset", "time_base"), ("commit", "commit")],
    "out_link_reset": [("training", "training"), ("commit", "commit")],
    "threshold_out_link_reset": [("training", "training"), ("training", "buffer")],
    "link_loss": [("lock_change", "aligner")],
    "threshold_shrink_p": [("commit", "buffer"), ("commit", "commit")],
}

RELOCK_NOTE = re.compile(r"^relock at cycle (\d+)")
COMMIT_NOTE = re.compile(r"^commit \d+ on crossing \d+ at cycle (\d+)")


def _training_spans(tokens):
    """From the token of an output link reset to one slot past the frame of its last training crossing."""
    spans = []
    training = training_frames(tokens)
    start = None
    for n, token in enumerate(tokens):
        if token.command == k.FCMD_OUT_LINK_RESET and start is None:
            start = token.cycle
        if start is not None and not training[n]:
            spans.append((start, token.frame_cycle + SLOT))
            start = None
    if start is not None:
        spans.append((start, tokens[-1].frame_cycle + SLOT))
    return spans


def _count_spans(tokens):
    """The cycles in which the packer's training count holds a count of frames still owed.

    The count is loaded at the pack position of the reset's crossing and steps
    down at that position of every training crossing, reaching zero at the
    last one.
    """
    spans = []
    training = training_frames(tokens)
    load = k.GROUP_CYCLES["pack"] + 1
    first = None
    for n, token in enumerate(tokens):
        if training[n] and first is None:
            first = token.cycle + load
        if first is not None and (n + 1 == len(tokens) or not training[n + 1]):
            if token.cycle + load > first:
                spans.append((first, token.cycle + load))
            first = None
    return spans


def _lock_spans(tokens):
    """The crossings in which a link locks or is lost, with the run of crossings that led to it.

    A lock or a drop can rest on runs that began up to seven crossings earlier.
    """
    spans = []
    locked = align(tokens).locked
    for n in range(1, len(tokens)):
        if locked[n] != locked[n - 1]:
            first = max(0, n - k.RUN_MAX)
            spans.append((tokens[first].cycle, tokens[n].cycle + 2 * SLOT))
    return spans


def event_spans(stim_path):
    """Per kind of event, a list of (first cycle, cycle after the last) in which it runs."""
    with open(stim_path) as handle:
        control = Control(parse(handle)).run()
    spans = {"relock": [], "crossing_reset": [], "training": [], "train_count": [], "lock_change": [], "commit": []}
    for note in control.notes:
        match = RELOCK_NOTE.match(note)
        if match:
            cycle = int(match.group(1))
            # three slots of stray strobes come before the relock itself
            spans["relock"].append((cycle - 3 * SLOT, cycle + 2 * SLOT))
        match = COMMIT_NOTE.match(note)
        if match:
            cycle = int(match.group(1))
            spans["commit"].append((cycle - SLOT, cycle + k.GROUP_CYCLES["pack"] + SLOT))
    for segment in control.segments:
        tokens = segment.tokens
        if not tokens:
            continue
        for n, token in enumerate(tokens):
            if token.command == k.FCMD_CROSSING_RESET and n > 0:
                spans["crossing_reset"].append((token.cycle - SLOT, token.cycle + 2 * SLOT))
        spans["training"].extend(_training_spans(tokens))
        spans["train_count"].extend(_count_spans(tokens))
        spans["lock_change"].extend(_lock_spans(tokens))
    return spans


def first_frame(expected_path):
    with open(expected_path) as handle:
        for line in handle:
            words = line.split()
            if words and words[0] == "frame":
                return int(words[1])
    return None


def usable_spans(spans, first, last):
    """Spans cut to the checked stretch [first, last); spans outside it are dropped."""
    kept = {}
    for kind, items in spans.items():
        kept[kind] = [(max(a, first), min(b, last)) for a, b in items if min(b, last) > max(a, first)]
    return kept


def data_frames(stim_path):
    """Per stretch between resets: its first cycle, its end (None for the last) and its data frames' strobe cycles.

    Training frames are left out, and so are frames that a reset stops.
    """
    with open(stim_path) as handle:
        control = Control(parse(handle)).run()
    stretches = []
    for segment in control.segments:
        training = training_frames(segment.tokens)
        strobes = [token.frame_cycle for token, train in zip(segment.tokens, training)
                   if not train and (segment.end is None or token.frame_cycle < segment.end)]
        stretches.append((segment.start, segment.end, strobes))
    return stretches
