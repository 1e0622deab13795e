"""Coder backlog and cabac_zero_word cases"""

import json
import os
import re

import numpy as np

import gen_cases

QCIF = gen_cases.QCIF

# 60 Mb/s at 1080p60 is 122.5 bits per macroblock
RATE_60_BITS_PER_MB = 122.5

# ESCAPE watermark after reset
WATERMARK_RESET = 5400


def offset_noise(size, frames, seed, step):
    """Luma noise that brightens by step every picture, so a P macroblock codes only DC levels

    The IDR picture codes as I_PCM, so the reference equals the source and the inter residual
    is exactly the step. Chroma stays the same.
    """
    width, height = size
    rng = np.random.default_rng(seed)
    luma = rng.integers(16, 240 - step * frames, size=(height, width))
    cb = rng.integers(16, 240, size=(height // 2, width // 2)).astype(np.uint8)
    cr = rng.integers(16, 240, size=(height // 2, width // 2)).astype(np.uint8)
    return [((luma + step * index).astype(np.uint8), cb, cr) for index in range(frames)]


def ramp_noise(size, frames, seed, step, ramp):
    """offset_noise with a step that rises by ramp across each 4x4 column, for AC levels too"""
    width, height = size
    rng = np.random.default_rng(seed)
    luma = rng.integers(16, 150, size=(height, width))
    cb = rng.integers(16, 240, size=(height // 2, width // 2)).astype(np.uint8)
    cr = rng.integers(16, 240, size=(height // 2, width // 2)).astype(np.uint8)
    change = step + ramp * (np.arange(width)[np.newaxis, :] % 4)
    return [(np.clip(luma + index * change, 0, 255).astype(np.uint8), cb, cr)
            for index in range(frames)]


gen_cases.SOURCES['offset_noise'] = offset_noise
gen_cases.SOURCES['ramp_noise'] = ramp_noise

# Generator cases of their own, in the form of gen_cases.CASES
CASES = [
    ('cabac_zero_words_noise', QCIF, 3, ('offset_noise', 16, 12),
     {'PROFILE': 1, 'QP_I': 10, 'QP_P': 12}, []),
    ('cabac_escape_default_ramp', QCIF, 3, ('ramp_noise', 16, 12, 6),
     {'PROFILE': 1, 'QP_I': 10, 'QP_P': 4}, []),
]

# Top-level runs, in the form of the top-level runner's case list
TOP_CASES = [
    {"name": "shapes_2ref_qp24", "test": "cabac_escape_mid_slice", "frames": 3,
     "regs": {"PROFILE": 1, "ESCAPE": 900}, "ring_size": 0x10000},
    {"name": "strip_1920x32_pan", "test": "cabac_rate60_strip_1920x32", "frames": 3,
     "regs": {"PROFILE": 1, "QP_I": 38, "QP_P": 38}},
    {"name": "strip_1920x32_pan", "test": "cabac_rate60_strip_1920x32_qp39", "frames": 3,
     "regs": {"PROFILE": 1, "QP_I": 39, "QP_P": 39}},
    {"name": "shapes_2ref_qp24", "test": "cabac_err_src_slverr_row_wait", "frames": 3,
     "regs": {"PROFILE": 1}, "row_gap": 10000,
     "fault": {"kind": "source", "frame": 1, "row": 7, "resp": 2},
     "causes": ["BUS_ERROR"], "info": {"client": 2, "kind": 1}},
    # Row 7 of frame 1 comes 16,000 cycles after row 6, so macroblock 76 leaves S4 before its read
    {"name": "shapes_2ref_qp24", "test": "cabac_err_src_slverr_long_wait", "frames": 3,
     "regs": {"PROFILE": 1}, "row_gap": 10000, "slow_row": {"frame": 1, "row": 7, "gap": 16000},
     "fault": {"kind": "source", "frame": 1, "row": 7, "resp": 2},
     "causes": ["BUS_ERROR"], "info": {"client": 2, "kind": 1}},
    {"name": "shapes_2ref_qp24", "test": "err_src_slverr_long_wait", "frames": 3,
     "regs": {"PROFILE": 0}, "row_gap": 10000, "slow_row": {"frame": 1, "row": 7, "gap": 16000},
     "fault": {"kind": "source", "frame": 1, "row": 7, "resp": 2},
     "causes": ["BUS_ERROR"], "info": {"client": 2, "kind": 1}},
    {"name": "cabac_zero_words_noise", "frames": 3, "ring_size": 0x10000},
    {"name": "cabac_escape_default_ramp", "frames": 3, "ring_size": 0x10000},
]

# Model self-check cases: name, generator case and register overrides
MODEL_CASES = (
    ('main_escape_shapes_w900', 'shapes_2ref_qp24', {'PROFILE': 1, 'ESCAPE': 900}),
    ('main_zero_words_noise', 'cabac_zero_words_noise', {}),
)

# What each case must reach in the model's own run
TARGETS = {
    'cabac_escape_mid_slice': ('escape_mid_slice', 'escape_p_picture'),
    'main_escape_shapes_w900': ('escape_mid_slice', 'escape_p_picture'),
    'cabac_rate60_strip_1920x32': ('rate_60',),
    'cabac_rate60_strip_1920x32_qp39': ('rate_60',),
    'cabac_err_src_slverr_row_wait': ('row_wait_before_error',),
    'cabac_err_src_slverr_long_wait': ('row_wait_before_error', 'drained_before_error'),
    'err_src_slverr_long_wait': ('row_wait_before_error', 'drained_before_error'),
    'cabac_zero_words_noise': ('zero_words',),
    'cabac_escape_default_ramp': ('escape_mid_slice', 'escape_p_picture'),
    'main_zero_words_noise': ('zero_words',),
}

# Targets that only the simulation's timing log can show
TIMING_TARGETS = ('row_wait_before_error', 'drained_before_error')


def trailing_zero_words(nal):
    count = 0
    while nal[len(nal) - 3 * (count + 1):len(nal) - 3 * count] == b'\x00\x00\x03':
        count += 1
    return count


def reached(trace, stream, mb_count):
    """Features of the model run: the trace entries, its stream and the macroblocks per picture"""
    features = set()

    # Find escapes inside a slice
    ends = {}
    for entry in trace:
        key = (entry['frame'], entry['slice'])
        ends.setdefault(key, [entry['mb'], entry['mb']])[1] = entry['mb']
    for entry in trace:
        if not entry.get('escape'):
            continue
        first, last = ends[(entry['frame'], entry['slice'])]
        if first < entry['mb'] < last:
            features.add('escape_mid_slice')
        if not entry['idr']:
            features.add('escape_p_picture')

    # Measure the rate over the run
    frames = len({entry['frame'] for entry in trace})
    if frames and 0.8 * RATE_60_BITS_PER_MB <= 8 * len(stream) / (frames * mb_count) \
            <= RATE_60_BITS_PER_MB:
        features.add('rate_60')

    # Look for words after the last slice of a P picture
    for nal in gen_split_nals(stream):
        if len(nal) > 4 and nal[4] & 0x1F == 1 and trailing_zero_words(nal):
            features.add('zero_words')
    return features


def gen_split_nals(data):
    starts = []
    index = data.find(b'\x00\x00\x00\x01')
    while index >= 0:
        starts.append(index)
        index = data.find(b'\x00\x00\x00\x01', index + 4)
    return [data[a:b] for a, b in zip(starts, starts[1:] + [len(data)])]


def missing_targets(name, trace, stream, mb_count):
    """Targets of a case that its model run does not reach; timing targets are checked elsewhere"""
    wanted = [target for target in TARGETS.get(name, ()) if target not in TIMING_TARGETS]
    if not wanted:
        return []
    features = reached(trace, stream, mb_count)
    return [target for target in wanted if target not in features]


TIMING_KINDS = ('FRAMESTART', 'SLOT', 'ROWDONE', 'S1', 'S4', 'MAPREAD', 'MAPLAST')


def timing_events(timing_path):
    """Frame starts, slot starts, slice commits and last map beats of a timing log by cycle, the
    S1 and S4 entries as (cycle, macroblock) and the map bursts as (cycle, address, beats), all
    from the last reset on"""
    events = {kind: [] for kind in TIMING_KINDS}
    for line in open(timing_path).read().splitlines():
        parts = line.split()
        if parts[0] == 'RESET':
            events = {kind: [] for kind in TIMING_KINDS}
        elif parts[0] in ('FRAMESTART', 'SLOT', 'ROWDONE', 'MAPLAST'):
            events[parts[0]].append(int(parts[1]))
        elif parts[0] in ('S1', 'S4'):
            events[parts[0]].append((int(parts[2]), int(parts[1])))
        elif parts[0] == 'MAPREAD':
            events['MAPREAD'].append((int(parts[1]), int(parts[2], 16), int(parts[3])))
    return events


def missing_row_wait(name, timing_path, frame, stop_mb):
    """Whether the faulted frame took no whole-slot wait before its first discarded macroblock"""
    if 'row_wait_before_error' not in TARGETS.get(name, ()):
        return []
    events = timing_events(timing_path)
    starts, slots, entries = events['FRAMESTART'], events['SLOT'], events['S1']
    if frame >= len(starts):
        return ['row_wait_before_error (frame %d never started)' % frame]
    begin = starts[frame]
    end = starts[frame + 1] if frame + 1 < len(starts) else float('inf')
    entered = {cycle for cycle, _ in entries}
    last_good = [cycle for cycle, mb in entries if begin <= cycle < end and mb == stop_mb - 1]
    if not last_good:
        return ['row_wait_before_error (macroblock %d never entered S1)' % (stop_mb - 1)]

    # Count the slots after macroblock 0 in which no macroblock entered S1
    first = min(cycle for cycle, mb in entries if begin <= cycle < end and mb == 0)
    bubbles = [cycle for cycle in slots if first < cycle <= last_good[0] and cycle not in entered]
    return [] if bubbles else ['row_wait_before_error']


def missing_drain(name, timing_path, log_text, frame, stop_mb, slot_cycles):
    """Whether the last good macroblock of the faulted frame was still in the pipeline when the
    failed read was issued; returns the missing target and a line with the cycles
    """
    if 'drained_before_error' not in TARGETS.get(name, ()):
        return [], None
    events = timing_events(timing_path)
    starts, s4, slots, commits = (events['FRAMESTART'], events['S4'], events['SLOT'],
                                  events['ROWDONE'])
    injected = re.search(r'mem: cycle (\d+) read error \d+ injected at', log_text)
    if injected is None:
        return ['drained_before_error (no read error injected)'], None
    if frame >= len(starts):
        return ['drained_before_error (frame %d never started)' % frame], None
    begin = starts[frame]
    end = starts[frame + 1] if frame + 1 < len(starts) else float('inf')
    last_good = [cycle for cycle, mb in s4 if begin <= cycle < end and mb == stop_mb - 1]
    if not last_good:
        return ['drained_before_error (macroblock %d never entered S4)' % (stop_mb - 1)], None

    # Require the last good macroblock to leave S4 by the cycle the failed read is issued
    error = int(injected.group(1))
    left = last_good[0] + slot_cycles
    empty = [cycle for cycle in slots if left <= cycle < error]
    commit = min((cycle for cycle in commits if cycle >= error), default=None)
    summary = ('macroblock %d in S4 from %d to %d, read error injected at %d, '
               '%d slots between, slice committed at %s'
               % (stop_mb - 1, last_good[0], left, error, len(empty), commit))
    return ([] if left <= error else ['drained_before_error']), summary


def backlog_errors(trace, regs):
    """Recompute the coder cost, backlog and escape of every macroblock of a Main-profile trace

    Returns one line per disagreement with the trace.
    """
    if regs.get('PROFILE', 0) not in (1, 2):
        return []
    slot = regs.get('SLOT_CYCLES', 800)
    watermark = regs.get('ESCAPE', WATERMARK_RESET)
    errors = []
    frame = slice_index = None
    for entry in trace:
        if entry['frame'] != frame:
            frame, slice_index = entry['frame'], None
            before, last, last_cost = 0, 0, 0
        first = entry['slice'] != slice_index
        slice_index = entry['slice']
        pcm = entry['kind'] == 'PCM'
        cost = entry['bins'] + 64 * first + 32 * (entry['idr'] and entry['mb'] == 0) + 400 * pcm
        backlog = max(0, last + cost - slot)
        where = 'frame %d macroblock %d' % (frame, entry['mb'])
        if cost != entry['coder_cycles'] or backlog != entry['backlog']:
            errors.append('%s: cost %d backlog %d, trace %d and %d'
                          % (where, cost, backlog, entry['coder_cycles'], entry['backlog']))
        if entry['escape']:
            if not pcm or entry['escape_check'] <= watermark:
                errors.append('%s: escaped as %s at %d' % (where, entry['kind'],
                                                           entry['escape_check']))
            if entry['escape_check'] - before - last_cost < 1:
                errors.append('%s: escape check %d leaves no cost' % (where, entry['escape_check']))
        elif not pcm and (before + last_cost + cost > watermark
                          or before + last_cost + cost != entry['escape_check']):
            errors.append('%s: not escaped at %d, trace %d'
                          % (where, before + last_cost + cost, entry['escape_check']))
        before, last, last_cost = last, backlog, cost
    return errors


def model_cases(cases, casedir):
    """Write the inputs and registers of the self-check cases and return their index entries"""
    generator = {entry[0]: entry for entry in gen_cases.CASES + CASES}
    by_name = {case['name']: case for case in cases}
    derived = []
    for name, base, overrides in MODEL_CASES:
        if base in by_name:
            case = dict(by_name[base])
        else:
            _, size, frames, source, regs, force_idr = generator[base]
            case = gen_cases.make_case(casedir, base, size, frames, source, regs, force_idr)
        with open(os.path.join(casedir, case['regs'])) as handle:
            regs = json.load(handle)
        regs.update(overrides)
        case.update(name=name, regs=name + '.regs.json')
        with open(os.path.join(casedir, case['regs']), 'w') as handle:
            json.dump(regs, handle, indent=1, sort_keys=True)
        derived.append(case)
    return derived
