"""Region-of-interest QP map cases"""

import numpy as np

import escape_cases
import gen_cases
import rc_cases

QCIF = gen_cases.QCIF
STRIP = gen_cases.STRIP

# Map memory: each frame owns a 0x2000-byte area, and the map starts at one of four offsets in
# it. Offset 0xE00 puts rows 3 and 4 of a 176x144 map on both sides of a 4 KB boundary, and
# 0xF80 puts rows 0 and 1 there.
MAP_BASE = 0x00C0_0000
MAP_AREA = 0x2000
MAP_OFFSETS = (0x000, 0xE00, 0x580, 0xF80)
ROW_BYTES = 128
OFFSET_MAX = 51

# Byte offset of the address given to a rejected descriptor, a multiple of 16 but not of 128, and
# of the address left in DESC_MAP for a frame without a map
UNALIGNED = 0x40
UNUSED = 0x44

# Generator cases: name, picture size, frames, source, registers, forced IDR pictures
CASES = [
    ('map_refresh_moving_176', QCIF, 12, ('moving', 71, (2, 1)),
     rc_cases.cbr_regs(QCIF, 10000, 11, {'QP_MIN': 10, 'REFRESH_EN': 1, 'REFRESH_COLS': 4}),
     []),
]


def region(cols, rows, frame, inside, outside, box):
    """Offset inside outside a box of (first col, first row, last col, last row) moving one
    column right per picture"""
    first_col, first_row, last_col, last_row = box
    shift = frame % max(1, cols - last_col)
    out = np.full((rows, cols), outside, dtype=np.int64)
    out[first_row:last_row + 1, first_col + shift:last_col + shift + 1] = inside
    return out


def random_bytes(cols, rows, frame, seed):
    rng = np.random.default_rng(seed + 1000 * frame)
    return rng.integers(-128, 128, size=(rows, cols))


def column_ramp(cols, rows, frame, seed):
    """Every offset from -60 to +60 across the columns, with random bytes at both ends and a
    picture-dependent shift"""
    rng = np.random.default_rng(seed + frame)
    ramp = np.linspace(-60, 60, cols).round().astype(np.int64)
    out = np.tile(np.roll(ramp, 7 * frame), (rows, 1))
    out[:, :4] = rng.integers(-128, 128, size=(rows, 4))
    out[:, -4:] = rng.integers(-128, 128, size=(rows, 4))
    return out


def row_bands(cols, rows, frame, value, band_rows, rest):
    out = np.full((rows, cols), rest, dtype=np.int64)
    out[band_rows[0]:band_rows[1] + 1, :] = value
    return out


# Region of each picture of the region cases: inside and outside offsets. The third picture
# takes offsets beyond the clamp at both ends.
REGION_STEPS = ((-10, 5), (-20, 12), (-60, 60), (-6, 3), (-90, 100))
REGION_BOX = (3, 2, 6, 6)


def region_steps(cols, rows, frame):
    inside, outside = REGION_STEPS[frame % len(REGION_STEPS)]
    return region(cols, rows, frame, inside, outside, REGION_BOX)


def region_cbr(cols, rows, frame):
    return region(cols, rows, frame, -8, 6, REGION_BOX)


MAPS = {
    'region': region_steps,
    'region_cbr': region_cbr,
    'random': lambda cols, rows, frame: random_bytes(cols, rows, frame, 17),
    'ramp': lambda cols, rows, frame: column_ramp(cols, rows, frame, 23),
    'escape': lambda cols, rows, frame: region(cols, rows, frame, -14, 0, (0, 1, 10, 5)),
    'negative_rows': lambda cols, rows, frame: row_bands(cols, rows, frame, -51, (1, 7), 4),
}

ERROR_MAP = {"kind": "region"}

# Top-level runs. "map" names the map of every picture; "map_frames" lists the pictures that
# have one when not all do, and "map_unaligned" the picture whose map address is not a multiple
# of 128. A picture without a map leaves an address in DESC_MAP that is not a multiple of 16.
TOP_CASES = [
    {"name": "shapes_2ref_qp24", "test": "map_region_176", "frames": 4, "ring_size": 0x10000,
     "map": {"kind": "region"}},
    {"name": "shapes_2ref_qp24", "test": "cabac_map_region_176", "frames": 4,
     "ring_size": 0x10000, "regs": {"PROFILE": 1}, "map": {"kind": "region"}},
    {"name": "shapes_2ref_qp24", "test": "high_map_region_176", "frames": 4,
     "ring_size": 0x10000, "regs": {"PROFILE": 2, "TRANSFORM_8X8": 1},
     "map": {"kind": "region"}},
    {"name": "shapes_2ref_qp24", "test": "map_random_176", "frames": 4, "ring_size": 0x10000,
     "regs": {"SLICE_ROWS": 2, "QP_I": 30, "QP_P": 30}, "map": {"kind": "random"}},
    {"name": "shapes_2ref_qp24", "test": "cabac_map_random_176", "frames": 4,
     "ring_size": 0x10000, "regs": {"PROFILE": 1, "SLICE_ROWS": 2, "QP_I": 30, "QP_P": 30},
     "map": {"kind": "random"}},
    {"name": "cbr_moving_176", "test": "cbr_map_176", "frames": 32, "rate": True,
     "ring_size": 0x10000, "map": {"kind": "region_cbr"}},
    {"name": "map_refresh_moving_176", "test": "cbr_refresh_map_neg_176", "frames": 12,
     "rate": True, "windows": False, "ring_size": 0x10000, "map": {"kind": "negative_rows"}},
    {"name": "pan_2ref_qp30", "test": "map_queue_rows", "frames": 6, "row_gap": 9000,
     "ring_size": 0x10000, "map": {"kind": "region", "frames": [0, 2, 3, 5]},
     "queue_full": True},
    {"name": "strip_1920x32_pan", "test": "map_strip_1920x32", "frames": 3,
     "ring_size": 0x10000, "map": {"kind": "ramp"}},
    {"name": "shapes_2ref_qp24", "test": "cabac_map_escape", "frames": 3, "ring_size": 0x10000,
     "regs": {"PROFILE": 1, "ESCAPE": 900}, "map": {"kind": "escape"}},
    {"name": "shapes_2ref_qp24", "test": "map_err_slverr", "frames": 3, "ring_size": 0x10000,
     "map": ERROR_MAP, "fault": {"kind": "map", "frame": 1, "row": 3, "resp": 2},
     "causes": ["BUS_ERROR"], "info": {"client": 3, "kind": 1}},
    {"name": "shapes_2ref_qp24", "test": "map_err_decerr", "frames": 3, "ring_size": 0x10000,
     "map": ERROR_MAP, "fault": {"kind": "map", "frame": 1, "row": 5, "resp": 3},
     "causes": ["BUS_ERROR"], "info": {"client": 3, "kind": 2}},
    {"name": "shapes_2ref_qp24", "test": "map_err_late", "frames": 3, "ring_size": 0x10000,
     "map": ERROR_MAP, "fault": {"kind": "map_late", "frame": 1, "row": 4, "cycles": 3200},
     "causes": ["DEADLINE_MISS"], "info": {"client": 3, "kind": 3}},
    {"name": "shapes_2ref_qp24", "test": "map_unaligned", "frames": 4, "ring_size": 0x10000,
     "map": {"kind": "region", "unaligned": 2}, "causes": ["CONFIG_ERROR"]},
]

# What the model run of each case must reach
TARGETS = {
    'map_region_176': ('offset_below', 'offset_above', 'clip_low', 'clip_high'),
    'cabac_map_region_176': ('offset_below', 'offset_above', 'clip_low', 'clip_high'),
    'high_map_region_176': ('offset_below', 'offset_above', 'clip_low', 'clip_high'),
    'map_random_176': ('clip_low', 'clip_high', 'clamped_low', 'clamped_high', 'skip_offset',
                       'cbp_zero_offset', 'slice_mid_picture'),
    'cabac_map_random_176': ('clip_low', 'clip_high', 'clamped_low', 'clamped_high',
                             'skip_offset', 'cbp_zero_offset', 'slice_mid_picture'),
    'cbr_map_176': ('offset_below', 'offset_above'),
    'cbr_refresh_map_neg_176': ('guard_held',),
    'map_queue_rows': ('offset_below', 'offset_above'),
    'map_strip_1920x32': ('clip_low', 'clip_high', 'clamped_low', 'clamped_high'),
    'cabac_map_escape': ('escape_offset',),
}


def map_frames(case, count):
    spec = case["map"]
    frames = spec.get("frames", range(count))
    return [k for k in frames if k < count]


def frame_maps(case, cols, rows, count):
    """Raw map bytes (-128 to 127) of every picture that has a map, by picture"""
    build = MAPS[case["map"]["kind"]]
    return {k: np.asarray(build(cols, rows, k), dtype=np.int64) for k in map_frames(case, count)}


def unaligned_frame(case):
    return case["map"].get("unaligned")


def map_address(frame):
    return MAP_BASE + frame * MAP_AREA + MAP_OFFSETS[frame % len(MAP_OFFSETS)]


def descriptors(case, count):
    """DESC_MAP value and MAP_EN of every descriptor"""
    with_map = set(map_frames(case, count))
    out = []
    for k in range(count):
        if k == unaligned_frame(case):
            out.append((MAP_BASE + k * MAP_AREA + UNALIGNED, 1))
        elif k in with_map:
            out.append((map_address(k), 1))
        else:
            out.append((MAP_BASE + k * MAP_AREA + UNUSED, 0))
    return out


def memory_image(case, maps, count):
    """Bytes to load at MAP_BASE: random filler, with each map row in its first MB_COLS bytes"""
    rng = np.random.default_rng(99)
    image = rng.integers(0, 256, size=count * MAP_AREA).astype(np.uint8)
    for frame, values in maps.items():
        start = map_address(frame) - MAP_BASE
        for row, line in enumerate(values):
            at = start + row * ROW_BYTES
            image[at:at + len(line)] = (line & 0xFF).astype(np.uint8)
    return image.tobytes()


def clamp(values):
    return np.clip(values, -OFFSET_MAX, OFFSET_MAX)


def fault_range(fault):
    """Address range of the failed map row"""
    low = map_address(fault["frame"]) + ROW_BYTES * fault["row"]
    return low, low + ROW_BYTES


def check_model_qp(name, trace, maps, regs, frame_index):
    """Under constant QP the final QP of every macroblock is clip(QP_I or QP_P + offset), and
    S1 uses the same value; this recomputes it from the map bytes alone"""
    if regs.get("RC_CBR"):
        return []
    wrong = []
    for entry in trace:
        frame = frame_index[entry["frame"]]
        offset = int(clamp(maps[frame][entry["row"], entry["col"]])) if frame in maps else 0
        base = regs["QP_I"] if entry["idr"] else regs["QP_P"]
        want = min(51, max(0, base + offset))
        if entry["qp"] != want or entry.get("search_qp", entry["qp"]) != want:
            wrong.append((frame, entry["mb"], entry["qp"], entry.get("search_qp"), want))
    if wrong:
        frame, mb, qp, search, want = wrong[0]
        return [f"model QP of frame {frame} macroblock {mb} is {qp} (S1 {search}), the map gives "
                f"{want} ({len(wrong)} macroblocks)"]
    return []


def reached(trace, maps, regs, frame_index):
    """Map features of a model run; frame_index gives the picture of each trace frame number"""
    features = set()
    cbr = regs.get("RC_CBR")
    low, high = (regs["QP_MIN"], regs["QP_MAX"]) if cbr else (0, 51)
    for entry in trace:
        frame = frame_index[entry["frame"]]
        if frame not in maps:
            continue
        raw = int(maps[frame][entry["row"], entry["col"]])
        offset = int(clamp(raw))
        if raw < -OFFSET_MAX:
            features.add("clamped_low")
        if raw > OFFSET_MAX:
            features.add("clamped_high")
        base = entry.get("base_qp")
        if base is None and not cbr:
            base = regs["QP_I"] if entry["idr"] else regs["QP_P"]
        if base is not None:
            if entry["qp"] < base:
                features.add("offset_below")
            if entry["qp"] > base:
                features.add("offset_above")
            if base + offset < low and entry["qp"] == low:
                features.add("clip_low")
            if base + offset > high and entry["qp"] == high:
                features.add("clip_high")
            if cbr and offset < 0 and base > low and entry["qp"] == base and not entry["idr"]:
                features.add("guard_held")
        if offset and entry["kind"] == "P_SKIP":
            features.add("skip_offset")
        if offset and entry["kind"] not in ("P_SKIP", "PCM", "I16") and entry["cbp"] == 0:
            features.add("cbp_zero_offset")
        if offset and entry.get("escape") and not entry["idr"]:
            features.add("escape_offset")
    if 0 < regs["SLICE_ROWS"] < regs["MB_ROWS"]:
        features.add("slice_mid_picture")
    return features


def missing(name, trace, maps, regs, frame_index):
    wanted = TARGETS.get(name, ())
    found = reached(trace, maps, regs, frame_index)
    return [target for target in wanted if target not in found]


def check_reads(path, case, count, cols, rows, coded, cut=None):
    """Map bursts of the timing log against the descriptors and the prefetch schedule

    coded lists the pictures coded in full, and cut gives (picture, row) of a failed map row.
    Returns the problems and the smallest number of cycles by which a map row landed before
    the cycle four before the slot in which its first macroblock enters S1.
    """
    log = escape_cases.timing_events(path)
    problems = []
    beats = (cols + 15) // 16
    owners = {}
    for frame, (address, enabled) in enumerate(descriptors(case, count)):
        for row in range(rows):
            owners[address + ROW_BYTES * row] = (frame, row, enabled and address % ROW_BYTES == 0)

    # Attribute every burst to its picture and row
    seen = {}
    for index, (cycle, address, length) in enumerate(log["MAPREAD"]):
        owner = owners.get(address)
        if owner is None or not owner[2]:
            problems.append(f"map read at {address:x} (cycle {cycle}) outside every enabled map")
            continue
        if length != beats:
            problems.append(f"map read at {address:x} of {length} beats, {beats} expected")
        last = log["MAPLAST"][index] if index < len(log["MAPLAST"]) else None
        seen.setdefault(owner[0], []).append((owner[1], cycle, last))
    with_map = set(map_frames(case, count)) - {unaligned_frame(case)}
    for frame in range(count):
        got = [row for row, _, _ in seen.get(frame, [])]
        if cut and frame == cut[0]:
            if got[:cut[1] + 1] != list(range(cut[1] + 1)):
                problems.append(f"frame {frame}: map rows read {got} up to the failed row "
                                f"{cut[1]}")
        elif frame in coded and frame in with_map:
            if got != list(range(rows)):
                problems.append(f"frame {frame}: map rows read {got}, expected 0 to {rows - 1}")
        elif got:
            problems.append(f"frame {frame}: map rows {got} read without a map")

    # Each row is asked for once its first macroblock is in the prefetch stage, so its burst
    # comes no earlier than the S1 entry of the macroblock two before it, or the frame start
    accepted = [k for k in range(count) if k != unaligned_frame(case)]
    windows = list(zip(log["FRAMESTART"], log["FRAMESTART"][1:] + [float("inf")]))
    margin = None
    for number, (begin, end) in enumerate(windows[:len(accepted)]):
        frame = accepted[number]
        entries = {mb: cycle for cycle, mb in log["S1"] if begin <= cycle < end}
        for row, cycle, last in seen.get(frame, []):
            earliest = begin - 3 if row == 0 else entries.get(row * cols - 2)
            if earliest is not None and cycle < earliest:
                problems.append(f"frame {frame}: map row {row} read at cycle {cycle}, before "
                                f"cycle {earliest} when its first macroblock reaches prefetch")
            due = entries.get(row * cols)
            if due is not None and last is not None:
                spare = due - 4 - last
                margin = spare if margin is None else min(margin, spare)
    return problems, margin


def check_record_qp(timing_path, trace, frame_index):
    """QP of every macroblock record of the run against the QP a decoder gives it in the model
    run, in coding order, for runs without a cut picture"""
    seen = []
    for line in open(timing_path).read().splitlines():
        parts = line.split()
        if parts[0] == "RESET":
            seen = []
        elif parts[0] == "REC":
            seen.append(int(parts[parts.index("qp") + 1]))
    if len(seen) != len(trace):
        return [f"{len(seen)} macroblock records, the model codes {len(trace)}"]
    wrong = [(frame_index[entry["frame"]], entry["mb"], entry["deblock_qp"], qp)
             for entry, qp in zip(trace, seen) if qp != entry["deblock_qp"]]
    if wrong:
        frame, mb, want, got = wrong[0]
        return [f"frame {frame} macroblock {mb} recorded with QP {got}, model {want} "
                f"({len(wrong)} macroblocks differ)"]
    return []
