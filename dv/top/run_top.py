#!/usr/bin/env python3
"""Top-level test runner: model, simulation, ffmpeg decode and timing checks."""

import argparse
import bisect
import concurrent.futures
import fcntl
import glob
import hashlib
import json
import os
import re
import shutil
import subprocess
import sys
import time

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "tests", "cases"))
sys.path.insert(1, os.path.join(ROOT, "dv", "model"))

import escape_cases  # noqa: E402
import gen_cases  # noqa: E402
import high_cases  # noqa: E402
import intra4_cases  # noqa: E402
import irq_cases  # noqa: E402
import map_cases  # noqa: E402
import mode_cases  # noqa: E402
import pv_bucket  # noqa: E402
import pv_slice_loss  # noqa: E402
import pv_encoder  # noqa: E402
import rc_cases  # noqa: E402
import refresh_cases  # noqa: E402
import repair_cases  # noqa: E402

SRC_BASE = 0x0010_0000
REC_BASES = (0x0080_0000, 0x0090_0000, 0x00A0_0000)
RING_BASE = 0x00F0_0000

# Register offsets and fields of the interface document
REG = {
    "CTRL": 0x004, "PIC_SIZE": 0x020, "CROP": 0x024, "CODING": 0x028, "SEARCH": 0x02C,
    "GOP": 0x030, "SLICE": 0x034, "QP": 0x038, "QP_LIMITS": 0x03C, "RC_TARGET": 0x040,
    "RC_CPB": 0x044, "SLOT": 0x048, "ESCAPE": 0x04C, "DEBLOCK": 0x050, "DEADZONE": 0x054,
    "SRC_STRIDE": 0x058, "REC_BASE0": 0x060, "REC_BASE1": 0x064, "REC_BASE2": 0x068,
    "RING_BASE": 0x070, "RING_SIZE": 0x074, "RC_INIT": 0x0A8, "RC_MB": 0x0AC,
}
RESET = {
    "MB_COLS": 11, "MB_ROWS": 9, "CROP_RIGHT": 0, "CROP_BOTTOM": 0, "PROFILE": 0,
    "LEVEL_IDC": 40, "TRANSFORM_8X8": 0, "CHROMA_QP_OFFSET": 0, "NUM_REFS_MINUS1": 0,
    "SEARCH_X": 93, "SEARCH_Y": 45, "IDR_PERIOD": 30, "REFRESH_EN": 0, "REFRESH_COLS": 0,
    "SLICE_ROWS": 0, "QP_I": 28, "QP_P": 28, "RC_CBR": 0, "QP_MIN": 0, "QP_MAX": 51,
    "SLOT_CYCLES": 800, "DEBLOCK_IDC": 0, "ALPHA_OFFSET_DIV2": 0, "BETA_OFFSET_DIV2": 0,
    "DEADZONE_INTRA": 341, "DEADZONE_INTER": 171, "RC_TARGET": 0, "RC_CPB": 0, "RC_INIT": 0,
    "MB_TARGET": 0, "GAIN_SHIFT": 12,
}

# Top-level runs: a generator case, the frames to code, and the testbench conditions
CASES = [
    {"name": "gradient_qp28", "frames": 2},
    {"name": "shapes_2ref_qp24", "frames": 3},
    {"name": "edges_slices_idc2", "frames": 3, "row_gap": 3000},
    {"name": "testsrc2_force_idr_slices", "frames": 4},
    {"name": "shapes_cropped_176x136", "frames": 3, "row_gap": 4000},
    {"name": "strip_1920x32_pan", "frames": 2},
    {"name": "gradient_qp28", "test": "mid_reset", "frames": 2, "reset_at": 60000,
     "toggle_high": 1},
    {"name": "testsrc2_idc1_idr3", "frames": 4},
    {"name": "edges_slices_idc2", "test": "ring_wrap_4k", "frames": 3, "ring_size": 0x1000,
     "regs": {"SLICE_ROWS": 1}, "row_gap": 2000},
    {"name": "noise_qp45_2ref", "test": "ring_abandon", "frames": 3, "ring_size": 0x1000,
     "regs": {"QP_I": 51, "QP_P": 14, "NUM_REFS_MINUS1": 0}, "abandon": True,
     "causes": ["FRAME_ABANDONED"]},
    {"name": "pan_2ref_qp30", "test": "mode_change_cqp", "frames": 4, "row_gap": 9000,
     "change": {"at": 2, "regs": {"CHROMA_QP_OFFSET": 5}}},
    # Faults hit frame 1, so frame 0 is checked against the model and frame 2 must be IDR.
    # Frames from 2 on are checked against the model run with an IDR forced at frame 2.
    {"name": "shapes_2ref_qp24", "test": "err_src_slverr", "frames": 4,
     "fault": {"kind": "source", "frame": 1, "row": 4, "resp": 2},
     "causes": ["BUS_ERROR"], "info": {"client": 2, "kind": 1}},
    {"name": "shapes_2ref_qp24", "test": "err_window_decerr", "frames": 3,
     "fault": {"kind": "window", "frame": 1, "row": 6, "col": 5, "resp": 3},
     "causes": ["BUS_ERROR"], "info": {"client": 0, "kind": 2}},
    {"name": "shapes_2ref_qp24", "test": "err_src_late", "frames": 3,
     "fault": {"kind": "late", "frame": 1, "row": 4, "cycles": 3200},
     "causes": ["DEADLINE_MISS"], "info": {"client": 2, "kind": 3}},
    {"name": "shapes_2ref_qp24", "test": "err_rec_write", "frames": 3,
     "fault": {"kind": "recon", "frame": 1, "row": 4, "col": 3, "resp": 2},
     "causes": ["BUS_ERROR"]},
    {"name": "shapes_2ref_qp24", "test": "err_bs_write", "frames": 3,
     "fault": {"kind": "bitstream", "frame": 1, "resp": 3},
     "causes": ["BUS_ERROR", "FRAME_ABANDONED"]},
    {"name": "shapes_2ref_qp24", "test": "err_src_decerr", "frames": 3,
     "fault": {"kind": "source", "frame": 1, "row": 5, "group": 1, "resp": 3},
     "causes": ["BUS_ERROR"], "info": {"client": 2, "kind": 2}},
    {"name": "shapes_2ref_qp24", "test": "err_luma_window_slverr", "frames": 3,
     "fault": {"kind": "window", "frame": 1, "row": 5, "col": 9, "resp": 2},
     "causes": ["BUS_ERROR"], "info": {"client": 0, "kind": 1}},
    {"name": "pan_2ref_qp30", "test": "err_chroma_window_decerr", "frames": 3,
     "fault": {"kind": "chroma_window", "frame": 1, "row": 4, "col": 8, "resp": 3},
     "causes": ["BUS_ERROR"], "info": {"client": 1, "kind": 2}},
    # PIC_SIZE and the other shadowed registers are written while the rows of frame 1 still arrive
    {"name": "shapes_2ref_qp24", "test": "resize_176x144_to_1920x32", "frames": 4, "row_gap": 9000,
     "resize": {"at": 2, "case": "strip_1920x32_pan"}},
    {"name": "strip_1920x32_testsrc2", "test": "resize_1920x32_to_160x96", "frames": 4,
     "row_gap": 9000, "resize": {"at": 2, "case": "pan_160x96"}},
    # Causes are walked masked, unmasked and cleared in frames 0 and 1, then ROW_DONE is cleared
    # in every other cycle while frames 2 and 3 are coded
    {"name": "shapes_2ref_qp24", "test": "irq_causes", "frames": 4, "regs": {"SLICE_ROWS": 1},
     "fault": {"kind": "source", "frame": 1, "row": 6, "resp": 2},
     "causes": ["BUS_ERROR"], "info": {"client": 2, "kind": 1},
     "plusargs": ["+irq_check=1", "+ring_near_full=512"]},
]
GENERATOR = {entry[0]: entry for entry in gen_cases.CASES + rc_cases.RC_CASES}

IRQ_CAUSES = ("ROW_DONE", "FRAME_DONE", "RING_NEAR_FULL", "BUS_ERROR", "DEADLINE_MISS",
              "CONFIG_ERROR", "FRAME_ABANDONED", "SLOT_OVERRUN")
ERROR_CAUSES = {"BUS_ERROR", "DEADLINE_MISS", "CONFIG_ERROR", "FRAME_ABANDONED", "SLOT_OVERRUN"}
NAL_SLICE, NAL_IDR, NAL_SPS, NAL_PPS, NAL_FILLER = 1, 5, 7, 8, 12
SEARCH_ROWS = 3

# Plusarg that names the coverage data file of a simulation
COVERAGE_FILE = "+verilator+coverage+file+"

# Read faults whose frame is cut before the first macroblock that uses the failed burst
MAP_FAULTS = ("map", "map_late")
READ_FAULTS = ("source", "late", "window", "chroma_window") + MAP_FAULTS
RD_MAP = 3
WINDOW_COLS = 6
SOURCE_GROUP_MBS = 8

# Macroblocks that can still finish after a failed reconstruction write (four stages and one
# slot of write lag)
RECON_WRITE_LAG = 5

PRIME_SLOTS = 5
SYNC_CYCLES = 3
LATENCY_LIMIT_CYCLES = 4000
LATENCY_LIMIT_SLOTS = 6


def field_regs(values, width, height, ring_size):
    v = dict(RESET)
    v.update(values)
    v["MB_COLS"] = (width + 15) // 16
    v["MB_ROWS"] = (height + 15) // 16
    v["CROP_RIGHT"] = (v["MB_COLS"] * 16 - width) // 2
    v["CROP_BOTTOM"] = (v["MB_ROWS"] * 16 - height) // 2
    stride = (width + 127) // 128 * 128

    def s(value, bits):
        return value & ((1 << bits) - 1)

    writes = [
        (REG["PIC_SIZE"], v["MB_COLS"] | v["MB_ROWS"] << 16),
        (REG["CROP"], v["CROP_RIGHT"] | v["CROP_BOTTOM"] << 8),
        (REG["CODING"], v["PROFILE"] | v["LEVEL_IDC"] << 8 | v["TRANSFORM_8X8"] << 16
         | s(v["CHROMA_QP_OFFSET"], 5) << 24),
        (REG["SEARCH"], v["NUM_REFS_MINUS1"] | v["SEARCH_X"] << 8 | v["SEARCH_Y"] << 16),
        (REG["GOP"], v["IDR_PERIOD"] | v["REFRESH_EN"] << 16 | v["REFRESH_COLS"] << 20),
        (REG["SLICE"], v["SLICE_ROWS"]),
        (REG["QP"], v["QP_I"] | v["QP_P"] << 8 | v["RC_CBR"] << 16),
        (REG["QP_LIMITS"], v["QP_MIN"] | v["QP_MAX"] << 8),
        (REG["SLOT"], v["SLOT_CYCLES"]),
        (REG["DEBLOCK"], v["DEBLOCK_IDC"] | s(v["ALPHA_OFFSET_DIV2"], 4) << 8
         | s(v["BETA_OFFSET_DIV2"], 4) << 16),
        (REG["DEADZONE"], v["DEADZONE_INTRA"] | v["DEADZONE_INTER"] << 16),
        (REG["SRC_STRIDE"], stride),
        (REG["REC_BASE0"], REC_BASES[0]),
        (REG["REC_BASE1"], REC_BASES[1]),
        (REG["REC_BASE2"], REC_BASES[2]),
        (REG["RING_BASE"], RING_BASE),
        (REG["RING_SIZE"], ring_size),
    ]
    if v["RC_CBR"]:
        writes += [(REG["RC_TARGET"], v["RC_TARGET"]), (REG["RC_CPB"], v["RC_CPB"]),
                   (REG["RC_INIT"], v["RC_INIT"]),
                   (REG["RC_MB"], v["MB_TARGET"] | v["GAIN_SHIFT"] << 24)]
    if "ESCAPE" in v:
        writes.append((REG["ESCAPE"], v["ESCAPE"]))
    return v, stride, writes


def to_nv12(frames, width, height, stride):
    luma_bytes = stride * height
    chroma_lines = (height + 1) // 2
    frame_bytes = (luma_bytes + stride * chroma_lines + 4095) // 4096 * 4096
    out = bytearray()
    for y, u, v in frames:
        image = np.zeros(frame_bytes, dtype=np.uint8)
        luma = image[:luma_bytes].reshape(height, stride)
        luma[:, :width] = y
        chroma = image[luma_bytes:luma_bytes + stride * chroma_lines].reshape(chroma_lines, stride)
        chroma[:, 0:width:2] = u
        chroma[:, 1:width:2] = v
        out += image.tobytes()
    return bytes(out), frame_bytes, luma_bytes


def read_i420(path, width, height, count):
    return read_i420_bytes(open(path, "rb").read(), width, height, count)


def untile(buffer, mb_cols, mb_rows):
    data = np.frombuffer(buffer, dtype=np.uint8)
    count = mb_cols * mb_rows
    luma = data[:count * 256].reshape(mb_rows, mb_cols, 16, 16).transpose(0, 2, 1, 3)
    luma = luma.reshape(mb_rows * 16, mb_cols * 16)
    chroma = data[count * 256:count * 384].reshape(mb_rows, mb_cols, 8, 8, 2)
    chroma = chroma.transpose(0, 2, 1, 3, 4).reshape(mb_rows * 8, mb_cols * 8, 2)
    return luma, chroma[:, :, 0], chroma[:, :, 1]


def read_i420_bytes(data, width, height, count):
    arr = np.frombuffer(data, dtype=np.uint8)
    cw, ch = (width + 1) // 2, (height + 1) // 2
    size = width * height + 2 * cw * ch
    out = []
    for k in range(count):
        f = arr[k * size:(k + 1) * size]
        out.append((f[:width * height].reshape(height, width),
                    f[width * height:width * height + cw * ch].reshape(ch, cw),
                    f[width * height + cw * ch:].reshape(ch, cw)))
    return out


# Inter partition cases, whose model traces must reach the features they target. Their IDR
# pictures are mostly I_PCM, so the ring must hold a 38 KB NAL unit.
INTER_TOP_CASES = [
    {"name": "zoom_quarter_qp24", "frames": 4, "ring_size": 0x10000},
    {"name": "sprites_2ref_qp20", "frames": 5, "ring_size": 0x10000},
    {"name": "zoom_out_edges_2ref", "frames": 4, "ring_size": 0x10000},
    {"name": "shuffle_level31_mv_limit", "frames": 3, "ring_size": 0x10000},
    {"name": "sprites_level30_2ref", "frames": 4, "ring_size": 0x10000},
]
CASES += INTER_TOP_CASES
CASES += gen_cases.MAIN_TOP_CASES
CASES += escape_cases.TOP_CASES
GENERATOR.update((entry[0], entry) for entry in escape_cases.CASES)

# Constant bit rate runs. Each one is checked against the independent bucket, and the 32-frame
# ones also over every 30-frame window. The strip and the swing case are kept short because a
# 176x144 frame takes about half a minute to simulate. The first IDR picture of the detailed
# scenes needs a 64 KB ring.
RC_TOP_CASES = [
    {"name": "cbr_still_176", "frames": 32},
    {"name": "cbr_moving_176", "frames": 32},
    {"name": "cbr_cut_176", "frames": 32},
    {"name": "cbr_moving_strip", "frames": 8, "windows": False},
    {"name": "cbr_swing_cut_176", "frames": 10, "windows": False},
    {"name": "cbr_guard_cut_176", "frames": 10, "windows": False},
]
RC_TOP_CASES += [dict(entry, name="cabac_" + entry["name"]) for entry in RC_TOP_CASES]
RC_TOP_CASES += [{"name": "high_cbr_moving_176", "frames": 32},
                 {"name": "cbr_refresh_moving_176", "frames": 32}]

# Refresh runs at constant bit rate. The grain and strip runs are short, because their
# finding shows in the buffer within a few pictures. The last one switches refresh off and on
# again while rows arrive, so the expected stream comes from the sequence model.
RC_TOP_CASES += [
    {"name": "cabac_cbr_refresh_moving_176", "frames": 32},
    {"name": "high_cbr_refresh_moving_176", "frames": 32},
    {"name": "cbr_refresh_detailed_176", "frames": 32},
    {"name": "cbr_refresh_grain_176", "frames": 10, "windows": False},
    {"name": "cbr_refresh_cut_176", "frames": 32},
    {"name": "cbr_refresh_strip", "frames": 10, "windows": False},
    {"name": "cbr_refresh_moving_176", "test": "cbr_refresh_mode_off_on", "frames": 12,
     "windows": False, "row_gap": 9000,
     "changes": [{"at": 4, "regs": {"REFRESH_EN": 0}}, {"at": 8, "regs": {"REFRESH_EN": 1}}]},
]
for entry in RC_TOP_CASES:
    entry.update(rate=True, ring_size=0x10000)
CASES += RC_TOP_CASES
RATE_FIGURES = {}

# Intra 4x4 cases, whose model traces must hold Intra 4x4 macroblocks in I and P pictures
INTRA4_TOP_CASES = [
    {"name": "i4_tiles_qp30", "frames": 3},
    {"name": "i4_tiles_slices", "frames": 3},
    {"name": "cabac_i4_tiles_slices", "frames": 3},
]
CASES += INTRA4_TOP_CASES
GENERATOR.update({entry[0]: entry for entry in intra4_cases.CASES})

# High profile cases, whose model traces must reach the feature each one is for
CASES += high_cases.TOP_CASES
GENERATOR.update({entry[0]: entry for entry in high_cases.CASES})

# Rolling intra refresh. The 176x144 cases also lose a slice after the sweep has started, and
# every picture from the end of the next whole sweep on must decode exactly. The mode changes
# switch REFRESH_EN while the rows of the frame before still arrive, so the expected stream
# comes from the sequence model with the registers of each frame.
REFRESH_TOP_CASES = [
    {"name": "refresh_pan_176", "frames": 8,
     "slice_loss": refresh_cases.SLICE_LOSS["refresh_pan_176"]},
    {"name": "cabac_refresh_pan_176", "frames": 8,
     "slice_loss": refresh_cases.SLICE_LOSS["cabac_refresh_pan_176"]},
    {"name": "high_refresh_pan_176", "frames": 8,
     "slice_loss": refresh_cases.SLICE_LOSS["high_refresh_pan_176"]},
    {"name": "refresh_strip_1920x32", "frames": 10},
    {"name": "refresh_idr_period_176", "test": "refresh_mode_change_on", "frames": 7,
     "row_gap": 9000, "sequence": True,
     "change": {"at": 3, "regs": {"REFRESH_EN": 1, "REFRESH_COLS": 4}}},
    {"name": "refresh_pan_176", "test": "refresh_mode_change_off", "frames": 7, "row_gap": 9000,
     "sequence": True, "change": {"at": 4, "regs": {"REFRESH_EN": 0, "IDR_PERIOD": 2}}},
]
CASES += REFRESH_TOP_CASES
GENERATOR.update({entry[0]: entry for entry in refresh_cases.CASES})

# Skip repair after a left neighbour that S2 partitioned and S3 coded intra
CASES += repair_cases.TOP_CASES
GENERATOR.update({entry[0]: entry for entry in repair_cases.CASES})

# Run-time mode changes. Each case writes several shadowed registers between pictures while rows
# arrive, and the expected stream comes from the sequence model with the registers of each frame.
CASES += mode_cases.TOP_CASES
GENERATOR.update({entry[0]: entry for entry in mode_cases.CASES})

# Interrupt clears in the cycle of an event, for every cause the top level can raise
CASES += irq_cases.TOP_CASES
GENERATOR.update({entry[0]: entry for entry in irq_cases.CASES})

# Region-of-interest QP maps. The expected stream comes from the sequence model with each
# picture's map, and a picture whose map address is rejected is left out of its plan.
CASES += map_cases.TOP_CASES
GENERATOR.update({entry[0]: entry for entry in map_cases.CASES})

# Cycle of a timed write against the start pulse the testbench logs. The shadowed registers are
# copied when the frame starts, three cycles before the pulse (interface document, "Frames").
START_OFFSETS = {"start": -3, "before": -4}

# Short case for the synthesized netlist (make gate-top), one IDR and one P picture. It runs
# only with --gate, because the netlist simulates far slower than the RTL.
GATE_CASES = [{"name": "gradient_64x32_qp28", "frames": 2}]
GENERATOR["gradient_64x32_qp28"] = ("gradient_64x32_qp28", (64, 32), 2, ("gradients",),
                                    {"QP_I": 28, "QP_P": 28}, [])


def check_targets(case, work, width, height, trace_name="model_trace.jsonl",
                  stream_name="model.264", frame_regs=None):
    """Reasons why the model run of a case misses the features the case targets

    frame_regs holds the registers of every frame when they change during the run.
    """
    with open(os.path.join(work, trace_name)) as f:
        trace = [json.loads(line) for line in f]
    missing = gen_cases.missing_features(case["name"], trace, width, height)
    stream = open(os.path.join(work, stream_name), "rb").read()
    missing += escape_cases.missing_targets(case.get("test", case["name"]), trace, stream,
                                            ((width + 15) // 16) * ((height + 15) // 16))
    slice_rows = GENERATOR[case["name"]][4].get("SLICE_ROWS", 0)
    missing += intra4_cases.missing(case["name"], trace, slice_rows)
    missing += refresh_cases.missing({"name": case.get("test", case["name"])}, trace, {})
    regs = json.load(open(os.path.join(work, "model_regs.json")))
    missing += high_cases.missing(case.get("test", case["name"]), trace, regs, stream)
    missing += repair_cases.missing(case.get("test", case["name"]), trace)
    if frame_regs:
        missing += mode_cases.missing(case.get("test", case["name"]), trace, frame_regs)
    reasons = [f"model trace does not reach {', '.join(missing)}"] if missing else []

    # Recompute the backlog of each frame with the SLOT_CYCLES and ESCAPE in force
    if frame_regs:
        errors = []
        for frame, frame_values in enumerate(frame_regs):
            errors += escape_cases.backlog_errors([e for e in trace if e["frame"] == frame],
                                                  frame_values)
    else:
        errors = escape_cases.backlog_errors(trace, regs)
    if errors:
        reasons.append(f"model backlog: {errors[0]} ({len(errors)} mismatches)")
    return reasons


def split_nals(data):
    starts = [m.start() for m in re.finditer(b"\x00\x00\x00\x01", data)]
    if data and (not starts or starts[0] != 0):
        starts.insert(0, 0)
    return [data[a:b] for a, b in zip(starts, starts[1:] + [len(data)])]


def nal_type(nal):
    return nal[4] & 0x1F if len(nal) > 4 else -1


def split_pictures(data):
    pictures = []
    for nal in split_nals(data):
        # A picture opens with an SPS or with a slice that follows a slice or the filler data
        # of a full picture
        kind = nal_type(nal)
        if not pictures or kind == NAL_SPS or (kind in (NAL_SLICE, NAL_IDR)
                                               and first_mb(nal) == 0
                                               and nal_type(pictures[-1][-1]) in (NAL_SLICE, NAL_IDR,
                                                                                  NAL_FILLER)):
            pictures.append([])
        pictures[-1].append(nal)
    return pictures


def first_mb(nal):
    # first_mb_in_slice is the leading ue(v) of the header, before any emulation byte
    bits = "".join(f"{byte:08b}" for byte in nal[5:12])
    zeros = len(bits) - len(bits.lstrip("0"))
    return int(bits[zeros:2 * zeros + 1], 2) - 1


def model_key(kind, arguments, inputs):
    """Cache key of one model run: the model source, the input files and the arguments"""
    digest = hashlib.sha256(kind.encode())
    for path in sorted(glob.glob(os.path.join(ROOT, "dv", "model", "*.py"))):
        digest.update(os.path.basename(path).encode())
        with open(path, "rb") as f:
            digest.update(hashlib.sha256(f.read()).digest())

    # Hash the inputs by content alone, so model-check finds the runs of the cases
    for path in inputs:
        with open(path, "rb") as f:
            digest.update(hashlib.sha256(f.read()).digest())
    digest.update(json.dumps(arguments, sort_keys=True).encode())
    return digest.hexdigest()[:32]


def cached_model(cache, key, outputs, produce):
    """Copy the outputs of an earlier identical model run, or run it and keep a copy

    outputs maps a file name in the cache to its path in the case folder. A lock per key
    makes a second case with the same model inputs wait for the first one instead of
    running the model again.
    """
    if not cache:
        return produce(), False
    entry = os.path.join(cache, key)
    os.makedirs(cache, exist_ok=True)
    with open(entry + ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if os.path.exists(os.path.join(entry, "complete")):
            for name, path in outputs.items():
                if os.path.exists(os.path.join(entry, name)):
                    shutil.copyfile(os.path.join(entry, name), path)
                elif os.path.exists(path):
                    os.remove(path)
            return None, True
        error = produce()
        if error is None:
            scratch = entry + ".new"
            shutil.rmtree(scratch, ignore_errors=True)
            os.makedirs(scratch)
            for name, path in outputs.items():
                if os.path.exists(path):
                    shutil.copyfile(path, os.path.join(scratch, name))
            open(os.path.join(scratch, "complete"), "w").close()
            shutil.rmtree(entry, ignore_errors=True)
            os.rename(scratch, entry)
        return error, False


# Outputs of every model encode. The unfiltered pictures and the coefficients are only read
# by model-check, but asking for them here lets it reuse the encodes of the top-level cases.
MODEL_OUTPUTS = ("stream.264", "recon.yuv", "unfiltered.yuv", "trace.jsonl")
MODEL_TRACE_OPTIONS = ["--trace-coefficients"]


def encode_key(regs, yuv_path, width, height, count, force, extra):
    """Cache key of a model encode, with the registers as the model resolves them"""
    # Key an invalid set by its own fields, for which the model fails and nothing is kept
    try:
        resolved = pv_encoder.resolve_registers(regs)
    except (KeyError, ValueError, NotImplementedError):
        resolved = dict(regs)
    return model_key("encode", [resolved, width, height, count, sorted(force),
                                MODEL_TRACE_OPTIONS, list(extra)], [yuv_path])


def model_encode(regs_path, yuv_path, width, height, count, force, outputs, cache=None,
                 extra=()):
    """Encode with the model, or copy an identical earlier encode from the cache

    outputs maps each name of MODEL_OUTPUTS to its path. extra holds further model options,
    which go into the key. Returns an error message or None, and whether the cache answered.
    """
    with open(regs_path) as f:
        regs = json.load(f)
    cmd = [sys.executable, os.path.join(ROOT, "dv", "model", "pv_model.py"), "encode",
           "--regs", regs_path, "--input", yuv_path, "--width", str(width),
           "--height", str(height), "--frames", str(count), "--out", outputs["stream.264"],
           "--recon", outputs["recon.yuv"], "--recon-unfiltered", outputs["unfiltered.yuv"],
           "--trace", outputs["trace.jsonl"]] + MODEL_TRACE_OPTIONS + list(extra)
    if force:
        cmd += ["--force-idr", ",".join(str(k) for k in sorted(force))]

    def produce():
        result = subprocess.run(cmd, capture_output=True, text=True)
        if result.returncode != 0:
            lines = result.stderr.strip().splitlines()
            return "model failed" + (": " + lines[-1] if lines else "")
        return None

    key = encode_key(regs, yuv_path, width, height, count, force, extra)
    return cached_model(cache, key, {name: outputs[name] for name in MODEL_OUTPUTS}, produce)


def run_model(work, tag, regs, yuv_path, width, height, count, force, cache=None):
    regs_path = os.path.join(work, f"{tag}_regs.json")
    with open(regs_path, "w") as f:
        json.dump(regs, f)
    stream = os.path.join(work, f"{tag}.264")
    recon = os.path.join(work, f"{tag}_recon.yuv")
    outputs = {"stream.264": stream, "recon.yuv": recon,
               "unfiltered.yuv": os.path.join(work, f"{tag}_unfiltered.yuv"),
               "trace.jsonl": os.path.join(work, f"{tag}_trace.jsonl")}
    error, _ = model_encode(regs_path, yuv_path, width, height, count, force, outputs, cache)
    if error:
        return None, error
    coded_w, coded_h = regs["MB_COLS"] * 16, regs["MB_ROWS"] * 16
    data = open(stream, "rb").read()
    return (split_pictures(data), read_i420_bytes(open(recon, "rb").read(), coded_w, coded_h,
                                                  count)), None


def read_events(path):
    events = []
    if not os.path.exists(path):
        return events
    for line in open(path).read().splitlines():
        parts = line.split()
        if parts[0] == "RESET":
            events = []
        elif parts[0] == "IRQ":
            causes = {name for bit, name in enumerate(IRQ_CAUSES) if int(parts[2], 16) >> bit & 1}
            events.append((int(parts[1]), causes, int(parts[3], 16)))
    return events


def frame_starts(path):
    starts = []
    for line in open(path).read().splitlines():
        if line.startswith("RESET"):
            starts = []
        elif line.startswith("FRAMESTART"):
            starts.append(int(line.split()[1]))
    return starts


def fault_plusargs(fault, values, stride, frame_bytes, expected):
    cols = values["MB_COLS"]
    frame = fault["frame"]
    args = [f"+err_resp={fault.get('resp', 2)}"]
    if fault["kind"] in MAP_FAULTS:
        low, high = map_cases.fault_range(fault)
        if fault["kind"] == "map_late":
            return [f"+late_rd_lo={low:x}", f"+late_rd_hi={high:x}",
                    f"+late_cycles={fault['cycles']}", "+late_count=1", f"+late_rd_id={RD_MAP}"]
        return args + [f"+err_rd_lo={low:x}", f"+err_rd_hi={high:x}", "+err_rd_count=1",
                       f"+err_rd_id={RD_MAP}"]
    if fault["kind"] in ("source", "late"):
        line = (SRC_BASE + frame * frame_bytes + (16 * fault["row"] + 5) * stride
                + 16 * SOURCE_GROUP_MBS * fault.get("group", 0))
        if fault["kind"] == "late":
            return [f"+late_rd_lo={line:x}", f"+late_rd_hi={line + stride:x}",
                    f"+late_cycles={fault['cycles']}", "+late_count=1"]
        width = 16 * SOURCE_GROUP_MBS if "group" in fault else stride
        return args + [f"+err_rd_lo={line:x}", f"+err_rd_hi={line + width:x}", "+err_rd_count=1"]
    tile = 256 * (fault["row"] * cols + fault["col"]) if "row" in fault else 0
    if fault["kind"] == "window":
        base = REC_BASES[(frame - 1) % 3] + tile
        return args + [f"+err_rd_lo={base:x}", f"+err_rd_hi={base + 256:x}", "+err_rd_count=1"]
    if fault["kind"] == "chroma_window":
        base = REC_BASES[(frame - 1) % 3] + 256 * cols * values["MB_ROWS"] + tile // 2
        return args + [f"+err_rd_lo={base:x}", f"+err_rd_hi={base + 128:x}", "+err_rd_count=1"]
    if fault["kind"] == "recon":
        base = REC_BASES[frame % 3] + tile
        return args + [f"+err_wr_lo={base:x}", f"+err_wr_hi={base + 256:x}", "+err_wr_count=1"]

    # Fail the first bitstream burst that starts well inside the frame's own bytes
    start = sum(len(nal) for picture in expected[:frame] for nal in picture)
    end = start + sum(len(nal) for nal in expected[frame])
    ring = fault["ring_size"]
    low = (start + 47) // 16 * 16
    high = min(end - 256, low - low % ring + ring)
    return args + [f"+err_wr_lo={RING_BASE + low % ring:x}",
                   f"+err_wr_hi={RING_BASE + low % ring + max(high - low, 16):x}", "+err_wr_count=1"]


def check_stream(rtl_data, expected, failed, fault_kind, reasons):
    """Match the RTL stream picture by picture; returns the frames that reached the stream"""
    nals = split_nals(rtl_data)
    index = 0
    present = []
    for frame, picture in enumerate(expected):
        if frame not in failed:
            got = nals[index:index + len(picture)]
            if got != picture:
                reasons.append(f"frame {frame}: stream differs from the model")
                return present
            index += len(picture)
            if picture:
                present.append(frame)
            continue

        # A dropped bitstream leaves a prefix of the model's NAL units. A read or reconstruction
        # error leaves slices that end early.
        start = index
        if fault_kind in ("bitstream", "abandon"):
            while index < len(nals) and index - start < len(picture) and nals[index] == picture[index - start]:
                index += 1
            if index - start == len(picture):
                reasons.append(f"frame {frame}: every NAL unit committed although the frame failed")
        else:
            while index < len(nals) and nal_type(nals[index]) in (NAL_SLICE, NAL_IDR):
                index += 1
            if index == start:
                reasons.append(f"frame {frame}: no slice committed before the error")
        if any(nal_type(nal) in (NAL_SLICE, NAL_IDR) for nal in nals[start:index]):
            present.append(frame)

        # The next frame restarts with parameter sets and an IDR slice
        if frame + 1 < len(expected):
            kinds = [nal_type(nal) for nal in nals[index:index + 3]]
            if kinds != [NAL_SPS, NAL_PPS, NAL_IDR]:
                reasons.append(f"frame {frame + 1}: not an IDR picture after the failed frame "
                               f"(NAL types {kinds})")
    if index != len(nals):
        reasons.append(f"stream has {len(nals) - index} NAL units beyond the expected pictures")
    return present


def check_events(case, events, starts, failed, reasons):
    expected = set(case.get("causes", []))
    seen = set().union(*(causes for _, causes, _ in events)) if events else set()
    if seen & ERROR_CAUSES != expected:
        reasons.append(f"interrupt causes {sorted(seen & ERROR_CAUSES)}, expected {sorted(expected)}")
    if "FRAME_DONE" not in seen:
        reasons.append("FRAME_DONE never set")
    errors = [(cycle, causes, info) for cycle, causes, info in events if causes & ERROR_CAUSES]
    if failed and errors:
        frame = min(failed)
        first = errors[0][0]
        if frame < len(starts) and (first < starts[frame]
                                    or (frame + 1 < len(starts) and first > starts[frame + 1])):
            reasons.append(f"first error cause at cycle {first}, outside frame {frame}")
    info_case = case.get("info")
    reads = [info for _, causes, info in errors if causes & {"BUS_ERROR", "DEADLINE_MISS"}]
    if info_case is None:
        if any(info for _, _, info in events):
            reasons.append("ERROR_INFO set without a read error")
        return None
    if not reads:
        reasons.append("no ERROR_INFO logged with the read error")
        return None
    info = reads[0]
    mb, client, kind = info & 0x1FFF, info >> 13 & 3, info >> 16 & 3
    if client != info_case["client"] or kind != info_case["kind"]:
        reasons.append(f"ERROR_INFO client {client} kind {kind}, expected client "
                       f"{info_case['client']} kind {info_case['kind']}")
    return mb


def check_bins(path, trace_path, reasons):
    """Compare the final bins and coder cycles of every macroblock with the model trace"""
    lines = open(path).read().splitlines()
    resets = [i for i, line in enumerate(lines) if line.startswith("RESET")]
    if resets:
        lines = lines[resets[-1] + 1:]
    seen = [tuple(int(v) for v in line.split()[1:4]) for line in lines if line.startswith("BINS")]
    with open(trace_path) as f:
        expected = [(e["mb"], e["bins"], e["coder_cycles"]) for e in map(json.loads, f)]
    if len(seen) != len(expected):
        reasons.append(f"bins: {len(seen)} macroblock counts, model has {len(expected)}")
    for index, (got, want) in enumerate(zip(seen, expected)):
        if got != want:
            reasons.append(f"bins: macroblock {index} of the run (mb {want[0]}) has mb, bins, cycles "
                           f"{got}, model {want}")
            break
    name = os.path.basename(os.path.dirname(path))
    print(f"[{name}] {len(seen)} macroblock bin counts compared with the model", flush=True)


def frame_at(cycle, starts):
    """Index of the frame whose window holds the cycle, 0 before the first start"""
    return max(0, bisect.bisect_right(starts, cycle) - 1)


def slot_in_force(slot_cycles, frame):
    """SLOT_CYCLES of a frame, from one value for the run or a list with one per frame"""
    if isinstance(slot_cycles, (list, tuple)):
        return slot_cycles[min(frame, len(slot_cycles) - 1)]
    return slot_cycles


def check_timing(path, slot_cycles, slices, reasons, partial=False):
    """Exact slots and row latency, with the SLOT_CYCLES of each frame when a list is given"""
    entries = {"S1": {}, "S2": {}, "S3": {}, "S4": {}}
    slots = []
    row_done = []
    frame_starts = []
    with open(path) as f:
        lines = f.read().splitlines()
    # Only the run after the last reset counts
    resets = [i for i, line in enumerate(lines) if line.startswith("RESET")]
    if resets:
        lines = lines[resets[-1] + 1:]
    for line in lines:
        parts = line.split()
        if parts[0] == "REC":
            continue
        if parts[0] in entries:
            entries[parts[0]].setdefault(int(parts[1]), []).append(int(parts[2]))
        elif parts[0] == "SLOT":
            slots.append(int(parts[1]))
        elif parts[0] == "ROWDONE":
            row_done.append(int(parts[1]))
        elif parts[0] == "FRAMESTART":
            frame_starts.append(int(parts[1]))
    if not entries["S1"]:
        reasons.append("timing: no macroblock entered S1")
        return None
    bad = 0
    for stage_a, stage_b in (("S1", "S2"), ("S2", "S3"), ("S3", "S4")):
        for mb, times in entries[stage_a].items():
            later = entries[stage_b].get(mb, [])
            if len(later) != len(times):
                bad += 1
                continue
            for t_a, t_b in zip(times, later):
                if t_b - t_a != slot_in_force(slot_cycles, frame_at(t_a, frame_starts)):
                    bad += 1
    # Macroblock 0 enters S1 a fixed number of slots after its frame starts
    for frame, (start, first) in enumerate(zip(frame_starts, entries["S1"].get(0, []))):
        if first - start != PRIME_SLOTS * slot_in_force(slot_cycles, frame):
            reasons.append(f"timing: macroblock 0 entered S1 {first - start} cycles after frame start")
            break
    # Skip the slots before the first frame, which belong to no frame and run on the reset slot
    odd = set()
    for a, b in zip(slots, slots[1:]):
        if frame_starts and a < frame_starts[0]:
            continue
        if not any(a < start <= b for start in frame_starts):
            slot = slot_in_force(slot_cycles, frame_at(a, frame_starts))
            if b - a != slot:
                odd.add((b - a, slot))
    if odd:
        reasons.append("timing: slot lengths differ from SLOT_CYCLES (length, slot) "
                       f"{sorted(odd)[:5]}")

    # Discarded macroblocks and dropped slices leave stage and commit counts short
    if partial:
        return None
    if bad:
        reasons.append(f"timing: {bad} stage transitions not exactly one slot")
    # Row latency, from the last macroblock of a slice entering S1 to its commit
    worst = None
    s1_last = []
    if slices and isinstance(slices[0], list):
        s1_last = frame_slice_ends(entries["S1"], frame_starts, slices)
    else:
        for frame_index in range(len(frame_starts)):
            for last_mb in slices:
                times = entries["S1"].get(last_mb, [])
                if frame_index < len(times):
                    s1_last.append(times[frame_index])
    s1_last.sort()
    if len(row_done) < len(s1_last):
        reasons.append(f"latency: {len(row_done)} slices committed, {len(s1_last)} expected")
    over = []
    for start, done in zip(s1_last, row_done):
        latency = done - start
        worst = latency if worst is None else max(worst, latency)
        limit = (LATENCY_LIMIT_SLOTS * slot_in_force(slot_cycles, frame_at(start, frame_starts))
                 + LATENCY_LIMIT_CYCLES)
        if latency > limit:
            over.append((latency, limit))
    if over:
        reasons.append(f"latency: {len(over)} row latencies over the limit, worst {max(over)[0]} "
                       f"cycles against {max(over)[1]}")
    return worst


def frame_windows(frame_starts):
    return list(zip(frame_starts, frame_starts[1:] + [float("inf")]))


def frame_slice_ends(s1_entries, frame_starts, slices):
    """S1 entry of every slice's last macroblock, with each frame's own slices"""
    ends = []
    for (start, end), frame_slices in zip(frame_windows(frame_starts), slices):
        for last_mb in frame_slices:
            ends += [t for t in s1_entries.get(last_mb, []) if start <= t < end]
    return ends


def check_row_credit(path, slot_cycles, mb_cols, reasons):
    """Every macroblock is prefetched only after the toggle of its row has been counted"""
    toggles = {}
    s1 = []
    starts = []
    for line in open(path).read().splitlines():
        parts = line.split()
        if parts[0] == "TOGGLE":
            toggles[(int(parts[1]), int(parts[2]))] = int(parts[3])
        elif parts[0] == "S1":
            s1.append((int(parts[2]), int(parts[1])))
        elif parts[0] == "FRAMESTART":
            starts.append(int(parts[1]))
    early = []
    for frame, (start, end) in enumerate(frame_windows(starts)):
        toggled = toggles.get((frame, 0))
        if toggled is None or start < toggled + SYNC_CYCLES:
            early.append((frame, "start", start, toggled))
        for cycle, mb in s1:
            if not start <= cycle < end or mb < 2:
                continue
            row = mb // mb_cols[frame]
            toggled = toggles.get((frame, row))
            prefetch = cycle - 2 * slot_in_force(slot_cycles, frame)
            if toggled is None or prefetch < toggled + SYNC_CYCLES:
                early.append((frame, mb, prefetch, toggled))
    if early:
        frame, mb, prefetch, toggled = early[0]
        reasons.append(f"row credit: frame {frame} macroblock {mb} prefetched or started at "
                       f"cycle {prefetch}, its row toggled at {toggled} ({len(early)} early)")


def check_cut_timing(path, slot_cycles, slices, count, cut_frame, stop_mb, reasons):
    """Exact slots and row latency of a run with one frame cut before stop_mb

    Every macroblock of the other frames and every one before stop_mb in the cut frame must
    pass the four stages exactly one slot apart. The cut frame's slices end at stop_mb - 1.
    """
    entries = {stage: [] for stage in ("S1", "S2", "S3", "S4")}
    row_done = []
    starts = []
    for line in open(path).read().splitlines():
        parts = line.split()
        if parts[0] in entries:
            entries[parts[0]].append((int(parts[2]), int(parts[1])))
        elif parts[0] == "ROWDONE":
            row_done.append(int(parts[1]))
        elif parts[0] == "FRAMESTART":
            starts.append(int(parts[1]))
    if len(starts) != count:
        reasons.append(f"timing: {len(starts)} frames started, {count} expected")
        return None

    # Group stage entries by frame and macroblock
    stages = [{} for _ in starts]
    for stage, items in entries.items():
        for cycle, mb in items:
            frame = max(k for k, start in enumerate(starts) if start <= cycle)
            stages[frame].setdefault(mb, {}).setdefault(stage, []).append(cycle)
    bad = []
    frame_slices = []
    for frame, table in enumerate(stages):
        last_mb = max(slices)
        needed = range(stop_mb if frame == cut_frame else last_mb + 1)
        for mb in needed:
            times = [table.get(mb, {}).get(stage, []) for stage in ("S1", "S2", "S3", "S4")]
            if any(len(t) != 1 for t in times) or any(
                    b[0] - a[0] != slot_cycles for a, b in zip(times, times[1:])):
                bad.append((frame, mb))
        if frame == cut_frame:
            ends = [end for end in slices if end < stop_mb - 1]
            frame_slices.append(ends + ([stop_mb - 1] if stop_mb > 0 and stop_mb - 1 not in ends
                                        else []))
        else:
            frame_slices.append(list(slices))
    if bad:
        reasons.append(f"timing: {len(bad)} macroblocks not exactly one slot per stage, "
                       f"first frame {bad[0][0]} macroblock {bad[0][1]}")

    # Row latency of every committed slice, the cut one included
    s1_last = sorted(frame_slice_ends({mb: [c for c, m in entries["S1"] if m == mb]
                                       for mb in set(m for _, m in entries["S1"])},
                                      starts, frame_slices))
    if len(row_done) != len(s1_last):
        reasons.append(f"latency: {len(row_done)} slices committed, {len(s1_last)} expected")
        return None
    worst = max((done - start for start, done in zip(s1_last, row_done)), default=None)
    if worst is not None and worst > LATENCY_LIMIT_SLOTS * slot_cycles + LATENCY_LIMIT_CYCLES:
        reasons.append(f"latency: worst row latency {worst} cycles over the limit")
    return worst


def first_failed_mb(fault, mb_cols):
    """First macroblock that uses the failed burst, from the window and source schedules"""
    if fault["kind"] in ("source", "late"):
        return fault["row"] * mb_cols + SOURCE_GROUP_MBS * fault.get("group", 0)
    if fault["kind"] in MAP_FAULTS:
        return fault["row"] * mb_cols

    # A reference tile first enters the window of the row SEARCH_ROWS above it, and the
    # macroblock WINDOW_COLS to its left is the first in that row to reach it
    return (max(0, fault["row"] - SEARCH_ROWS) * mb_cols
            + max(0, fault["col"] - WINDOW_COLS))


def run_sequence_model(work, tag, plan, cache=None, trace=False):
    plan_path = os.path.join(work, f"{tag}_plan.json")
    with open(plan_path, "w") as f:
        json.dump(plan, f)
    stream = os.path.join(work, f"{tag}.264")
    ranges = os.path.join(work, f"{tag}_pictures.json")
    recon = os.path.join(work, f"{tag}_recon")
    cmd = [sys.executable, os.path.join(ROOT, "dv", "model", "pv_sequence.py"), "--plan", plan_path,
           "--out", stream, "--pictures", ranges, "--recon-prefix", recon]
    if trace:
        cmd += ["--trace", os.path.join(work, f"{tag}_trace.jsonl")]

    def produce():
        result = subprocess.run(cmd, capture_output=True, text=True)
        if result.returncode != 0:
            lines = result.stderr.strip().splitlines()
            return "sequence model failed" + (": " + lines[-1] if lines else "")
        return None

    # Key the plan by the contents of its inputs, not by the case folder they sit in
    inputs = sorted({entry["input"] for entry in plan})
    keyed_plan = [dict(entry, input=inputs.index(entry["input"])) for entry in plan]
    outputs = {"stream.264": stream, "pictures.json": ranges}
    outputs.update({f"recon_{k}.yuv": f"{recon}_{k}.yuv" for k in range(len(plan))})
    if trace:
        outputs["trace.jsonl"] = os.path.join(work, f"{tag}_trace.jsonl")
    kind = "sequence_trace" if trace else "sequence"
    error, _ = cached_model(cache, model_key(kind, keyed_plan, inputs), outputs, produce)
    if error:
        return None, error
    data = open(stream, "rb").read()
    pictures = [data[a:b] for a, b in json.load(open(ranges))]
    recons = []
    for k, entry in enumerate(plan):
        path = f"{recon}_{k}.yuv"
        cols, rows = entry["regs"]["MB_COLS"], entry["regs"]["MB_ROWS"]
        recons.append(read_i420_bytes(open(path, "rb").read(), 16 * cols, 16 * rows, 1)[0]
                      if os.path.exists(path) else None)
    return (pictures, recons), None


def check_sequence_stream(rtl_data, pictures, reasons):
    """The whole RTL stream must equal the model's, picture for picture"""
    position = 0
    for frame, picture in enumerate(pictures):
        if rtl_data[position:position + len(picture)] != picture:
            got = [nal_type(nal) for nal in split_nals(rtl_data[position:position + len(picture)])]
            reasons.append(f"frame {frame}: stream differs from the model's sequence "
                           f"({len(picture)} bytes, NAL types "
                           f"{[nal_type(nal) for nal in split_nals(picture)]}, seen {got})")
            return
        position += len(picture)
    if position != len(rtl_data):
        reasons.append(f"stream has {len(rtl_data) - position} bytes beyond the model's sequence")


def frame_registers(regs, changes, count, width, height, ring_size):
    """Register values of every frame, each change applying from its frame on"""
    out = []
    current = dict(regs)
    for k in range(count):
        for entry in changes:
            if entry["at"] == k:
                current.update(entry["regs"])
        out.append(field_regs(current, width, height, ring_size)[0])
    return out


def write_changes(work, frame_values, changes, width, height, ring_size):
    """Register writes of each change, only those whose value differs, and their lists

    A change timed against a frame start must come down to one register write.
    """
    lines = []
    starts = []
    for number, entry in enumerate(changes):
        at = entry["at"]
        before = dict(field_regs(frame_values[at - 1], width, height, ring_size)[2])
        writes = [(address, data) for address, data
                  in field_regs(frame_values[at], width, height, ring_size)[2]
                  if before.get(address) != data]
        timed = entry.get("start")
        name = f"regs_{'start' if timed else 'change'}_{number}.txt"
        with open(os.path.join(work, name), "w") as f:
            for address, data in writes:
                f.write(f"{address:03x} {data & 0xFFFFFFFF:08x}\n")
        if timed:
            if len(writes) != 1:
                raise ValueError(f"the write at the start of frame {timed['frame']} covers "
                                 f"{len(writes)} registers")
            starts.append(f"{timed['frame']} {START_OFFSETS[timed['when']]} {name}\n")
        else:
            lines.append(f"{at} {name}\n")
    with open(os.path.join(work, "changes.txt"), "w") as f:
        f.writelines(lines)
    with open(os.path.join(work, "starts.txt"), "w") as f:
        f.writelines(starts)


def frame_slices(values):
    """Last macroblock of every slice of a frame"""
    cols, rows = values["MB_COLS"], values["MB_ROWS"]
    slice_rows = values["SLICE_ROWS"] or rows
    return [min((r + slice_rows) * cols, cols * rows) - 1 for r in range(0, rows, slice_rows)]


def run_case(case, args, folder=None, phase=0):
    name = case.get("test", case["name"])
    work = os.path.join(args.build, folder or name)
    os.makedirs(work, exist_ok=True)
    _, size, _, source, extra, force_idr = GENERATOR[case["name"]]
    width, height = size
    count = case["frames"]
    ring_size = case.get("ring_size", 0x4000)
    fault = dict(case["fault"], ring_size=ring_size) if "fault" in case else None
    reasons = []
    print(f"[{name}] generating {count} frames of {case['name']} at {width}x{height}", flush=True)
    made = gen_cases.make_case(work, "input", size, count, source, extra, force_idr)
    yuv_path = os.path.join(work, made["input"])
    regs = json.load(open(os.path.join(work, made["regs"])))
    regs.update(case.get("regs", {}))
    values, stride, writes = field_regs(regs, width, height, ring_size)
    force = {k for k in force_idr if k < count}
    force_mask = sum(1 << k for k in force)
    with open(os.path.join(work, "regs.json"), "w") as f:
        json.dump(values, f)
    with open(os.path.join(work, "regs.txt"), "w") as f:
        for address, data in writes:
            f.write(f"{address:03x} {data & 0xFFFFFFFF:08x}\n")
    frames = read_i420(yuv_path, width, height, count)
    source, frame_bytes, luma_bytes = to_nv12(frames, width, height, stride)
    with open(os.path.join(work, "source.bin"), "wb") as f:
        f.write(source)

    # Expected pictures and reconstructions, each frame from the model run that matches it
    print(f"[{name}] running the reference model", flush=True)
    failed = {fault["frame"]} if fault else set()
    change = case.get("change")
    expected_regs = dict(values)
    if change:
        expected_regs.update(change["regs"])

    # Registers of every frame of a case with several changes, which the sequence model codes. A
    # write in the cycle of a frame start applies from the next frame, one before it from that one.
    changes = list(case.get("changes", []))
    changes += [{"at": entry["frame"] + (1 if entry["when"] == "start" else 0),
                 "regs": entry["regs"], "start": entry} for entry in case.get("start_writes", [])]
    frame_values = [values] * count
    if changes:
        frame_values = frame_registers(regs, changes, count, width, height, ring_size)
        with open(os.path.join(work, "model_regs.json"), "w") as f:
            json.dump(values, f)
    maps = None
    if "map" in case:
        maps = map_cases.frame_maps(case, values["MB_COLS"], values["MB_ROWS"], count)
        write_map_files(work, case, maps, count)
        pictures, recons, found, error = map_model(case, work, values, yuv_path, count, force,
                                                   failed, args.model_cache)
        if error:
            return reasons + [error], None
        reasons += found
    while not changes and maps is None:
        model, error = run_model(work, "model", values, yuv_path, width, height, count,
                                 force | {k + 1 for k in failed if k + 1 < count},
                                 args.model_cache)
        if error:
            return reasons + [error], None
        pictures, recons = model
        if change and not case.get("sequence"):
            changed, error = run_model(work, "model_change", expected_regs, yuv_path, width, height,
                                       count, force | {change["at"]}, args.model_cache)
            if error:
                return reasons + [error], None
            pictures = pictures[:change["at"]] + changed[0][change["at"]:]
            recons = recons[:change["at"]] + changed[1][change["at"]:]
        if len(pictures) != count:
            return reasons + [f"model stream holds {len(pictures)} pictures, {count} expected"], None
        if not case.get("abandon"):
            break

        # A frame with a NAL unit that fills the ring is abandoned, and the next one is IDR
        too_big = [k for k, picture in enumerate(pictures)
                   if k not in failed and any(len(nal) >= ring_size - 1 for nal in picture)]
        if not too_big:
            break
        failed.add(too_big[0])
    if case.get("abandon") and not failed:
        reasons.append("no NAL unit of the case fills the ring")
    if maps is not None:
        pass
    elif case.get("sequence") or changes:
        plan = [{"regs": expected_regs if change and k >= change["at"] else frame_values[k],
                 "input": yuv_path, "width": width, "height": height, "index": k,
                 "force_idr": k in force} for k in range(count)]

        # Start a new run at every frame after the first that setting ENABLE starts
        for first, _, _ in enable_runs(case)[1:]:
            plan[first]["enable"] = True
        sequence, error = run_sequence_model(work, "model_sequence", plan, args.model_cache,
                                             trace=True)
        if error:
            return reasons + [error], None
        pictures = [split_nals(picture) for picture in sequence[0]]
        recons = sequence[1]
        if len(pictures) != count:
            return reasons + [f"model sequence holds {len(pictures)} pictures, {count} expected"], \
                None
        reasons += check_targets(case, work, width, height, "model_sequence_trace.jsonl",
                                 "model_sequence.264" if changes else "model.264",
                                 frame_values if changes else None)
    else:
        reasons += check_targets(case, work, width, height)
    if change:
        with open(os.path.join(work, "regs_change.txt"), "w") as f:
            for address, data in field_regs(expected_regs, width, height, ring_size)[2]:
                f.write(f"{address:03x} {data & 0xFFFFFFFF:08x}\n")
    if changes:
        write_changes(work, frame_values, changes, width, height, ring_size)

    # Model the frame cut before the first macroblock of the failed burst
    cut = None
    if fault and fault["kind"] in READ_FAULTS:
        stop = first_failed_mb(fault, values["MB_COLS"])
        plan = [{"regs": values, "input": yuv_path, "width": width, "height": height, "index": k,
                 "force_idr": k in force, "stop_mb": stop if k == fault["frame"] else None}
                for k in range(count)]
        if maps is not None:
            plan = map_plan(case, values, yuv_path, count, force, maps, stop=(fault["frame"], stop))
        cut, error = run_sequence_model(work, "model_cut", plan, args.model_cache)
        if error:
            return reasons + [error], None

    mb_cols, mb_rows = values["MB_COLS"], values["MB_ROWS"]
    print(f"[{name}] simulating", flush=True)
    sim = [os.path.join(args.simdir, "sim"), "+verilator+seed+" + str(args.seed),
           "+verilator+rand+reset+2", f"+case={work}", f"+out={work}", f"+frames={count}",
           f"+mb_rows={mb_rows}", f"+src_base={SRC_BASE:x}", f"+frame_bytes={frame_bytes}",
           f"+luma_bytes={luma_bytes}", f"+rec_base0={REC_BASES[0]:x}",
           f"+rec_base1={REC_BASES[1]:x}", f"+rec_base2={REC_BASES[2]:x}",
           f"+rec_bytes={mb_cols * mb_rows * 384}", f"+ring_base={RING_BASE:x}",
           f"+ring_size={ring_size:x}", f"+row_gap={case.get('row_gap', 0)}",
           f"+max_latency={case.get('max_latency', 300)}",
           f"+withhold_pct={case.get('withhold_pct', 40)}",
           f"+reset_at={case.get('reset_at', 0)}", f"+toggle_high={case.get('toggle_high', 0)}",
           f"+max_cycles={case.get('max_cycles', 20_000_000)}", f"+force_idr_mask={force_mask:x}"]
    if change:
        sim.append(f"+change_at={change['at']}")
    if changes:
        sim.append(f"+change_list={os.path.join(work, 'changes.txt')}")
    if case.get("start_writes"):
        sim += [f"+start_list={os.path.join(work, 'starts.txt')}",
                f"+hold_from={case['hold_from']}"]
    if case.get("meet"):
        with open(os.path.join(work, "meet.txt"), "w") as f:
            f.writelines(irq_cases.meet_lines(case, IRQ_CAUSES, phase))
        sim.append(f"+meet_list={os.path.join(work, 'meet.txt')}")
    if case.get("bad_desc"):
        sim.append("+bad_desc=1")
    if maps is not None:
        sim += [f"+map_list={os.path.join(work, 'maps.txt')}", f"+map_base={map_cases.MAP_BASE:x}"]
    if case.get("enable"):
        with open(os.path.join(work, "enable.txt"), "w") as f:
            for entry in case["enable"]:
                f.write(f"{entry['at']} {entry['ring_base']:x} {entry['ring_size']:x}\n")
        sim.append(f"+enable_list={os.path.join(work, 'enable.txt')}")
    if case.get("slow_row"):
        slow = case["slow_row"]
        sim += [f"+slow_frame={slow['frame']}", f"+slow_row={slow['row']}",
                f"+slow_gap={slow['gap']}"]
    if fault:
        sim += fault_plusargs(fault, values, stride, frame_bytes, pictures)
    sim += case.get("plusargs", [])
    sim += args.sim_args
    with open(os.path.join(work, "sim_cmd.txt"), "w") as f:
        f.write(" ".join(sim) + "\n")
    with open(os.path.join(work, "sim.log"), "w") as log:
        result = subprocess.run(sim, stdout=log, stderr=subprocess.STDOUT)
    with open(os.path.join(work, "sim.log")) as log:
        text = log.read()
    if "SIM DONE" not in text:
        tail = [line for line in text.splitlines() if "CHECK FAILED" in line][:1] or \
            [line for line in text.splitlines() if "FAIL" in line or "ERROR" in line]
        reasons.append("simulation did not complete: " + (tail[-1] if tail else "no result line"))
        return reasons, None
    if fault and "injected at" not in text and "held for" not in text:
        reasons.append("the memory model injected no fault")

    # Clear windows: every cause under test had events and as many pulses
    if case.get("meet"):
        problems, summary = irq_cases.meet_problems(case, text, IRQ_CAUSES)
        reasons += ["interrupt clear: " + problem for problem in problems]
        for bit, (events, pulses, met) in sorted(summary.items()):
            print(f"[{name}] {IRQ_CAUSES[bit]}, {irq_cases.PHASES[phase]} clears: {events} events, "
                  f"{pulses} o_irq pulses, {met} in the cycle of a clear", flush=True)

    # Writes timed against a frame start must be taken at their offset from the logged start
    if case.get("start_writes"):
        taken = {}
        for line in open(os.path.join(work, "timing.txt")).read().splitlines():
            parts = line.split()
            if parts[0] == "STARTWRITE":
                taken[int(parts[1])] = int(parts[2]) - int(parts[3])
        for entry in case["start_writes"]:
            offset = taken.get(entry["frame"])
            if offset != START_OFFSETS[entry["when"]]:
                reasons.append(f"frame {entry['frame']}: timed write taken at offset {offset} "
                               f"from the frame start, {START_OFFSETS[entry['when']]} expected")
            else:
                print(f"[{name}] frame {entry['frame']}: write taken {-offset} cycle(s) before "
                      f"the start pulse", flush=True)

    # Stream against the model, picture by picture
    rtl_stream = open(os.path.join(work, "stream.264"), "rb").read()
    fault_kind = fault["kind"] if fault else ("abandon" if case.get("abandon") else None)
    present = check_stream(rtl_stream, pictures, failed, fault_kind, reasons)
    if cut:
        check_sequence_stream(rtl_stream, cut[0], reasons)
    if ring_size < 0x4000 and not case.get("abandon") and len(rtl_stream) <= ring_size:
        reasons.append(f"stream of {len(rtl_stream)} bytes never wrapped the ring")
    if case.get("enable"):
        check_enable(case, name, work, reasons)
    if case.get("rate"):
        check_rate(case, name, work, values, pictures, rtl_stream, reasons)

    # Decode, with concealment allowed only in a frame cut short
    decoded = subprocess.run(["ffmpeg", "-loglevel", "level+info", "-threads", "1", "-i",
                              os.path.join(work, "stream.264"), "-f", "rawvideo", "-pix_fmt",
                              "yuv420p", "-"], capture_output=True)
    log_lines = decoded.stderr.decode(errors="replace").splitlines()
    messages = [line for line in log_lines if re.search(r"\[(error|fatal|panic)\]", line)]
    # The stream probe decodes the opening frames a second time, so a count can repeat
    concealed = sorted({int(m.group(1)) for line in log_lines
                        for m in [re.search(r"concealing (\d+) DC", line)] if m})
    if decoded.returncode != 0 or messages:
        reasons.append("ffmpeg reported errors: " + (messages[0] if messages else "exit status"))
    decoded_frames = read_i420_bytes(decoded.stdout, width, height,
                                     len(decoded.stdout) // (width * height * 3 // 2))
    if len(decoded_frames) != len(present):
        reasons.append(f"ffmpeg decoded {len(decoded_frames)} frames, {len(present)} expected")
    decoded_by_frame = dict(zip(present, decoded_frames))

    # Interrupt causes, ERROR_INFO and the macroblock where the frame was cut
    starts = frame_starts(os.path.join(work, "timing.txt"))
    events = read_events(os.path.join(work, "events.txt"))
    error_mb = check_events(case, events, starts, failed, reasons)
    if fault and fault["kind"] in READ_FAULTS and error_mb is not None:
        if error_mb != first_failed_mb(fault, mb_cols):
            reasons.append(f"ERROR_INFO macroblock {error_mb}, expected "
                           f"{first_failed_mb(fault, mb_cols)}")
    if error_mb is not None and concealed != [mb_cols * mb_rows - error_mb]:
        reasons.append(f"ffmpeg concealed {concealed} macroblocks, "
                       f"{mb_cols * mb_rows - error_mb} expected after ERROR_INFO")
    if fault and fault["kind"] == "recon":
        tile = fault["row"] * mb_cols + fault["col"]
        least, most = mb_cols * mb_rows - tile - 1 - RECON_WRITE_LAG, mb_cols * mb_rows - tile - 1
        if len(concealed) != 1 or not least <= concealed[0] <= most:
            reasons.append(f"ffmpeg concealed {concealed} macroblocks, {least} to {most} expected")
    if not failed and concealed:
        reasons.append(f"ffmpeg concealed {concealed} macroblocks in a case without errors")

    # Reconstruction in memory against the model and against ffmpeg
    crops = ((height, width), ((height + 1) // 2, (width + 1) // 2),
             ((height + 1) // 2, (width + 1) // 2))
    for k in range(count):
        if k in failed or recons[k] is None:
            continue
        path = os.path.join(work, f"rec_{k}.bin")
        if not os.path.exists(path):
            reasons.append(f"frame {k}: no reconstruction dump")
            continue
        rtl = untile(open(path, "rb").read(), mb_cols, mb_rows)
        for plane, (a, b) in enumerate(zip(rtl, recons[k])):
            if not np.array_equal(a, b):
                reasons.append(f"frame {k} plane {plane}: RTL reconstruction differs from the model")
        if k in decoded_by_frame:
            for plane, (a, b, shape) in enumerate(zip(rtl, decoded_by_frame[k], crops)):
                if not np.array_equal(a[:shape[0], :shape[1]], b):
                    reasons.append(f"frame {k} plane {plane}: ffmpeg decode differs from the RTL "
                                   "reconstruction")

    # Lose a slice of the RTL stream and expect the refresh to repair the pictures
    if case.get("slice_loss"):
        with open(os.path.join(work, "model_trace.jsonl")) as f:
            columns = pv_slice_loss.columns_from_trace(map(json.loads, f), count)
        loss = case["slice_loss"]
        problems, summary = pv_slice_loss.check(os.path.join(work, "stream.264"),
                                                os.path.join(work, "slice_loss"), width, height,
                                                mb_cols, columns, loss["picture"], loss["slice"])
        reasons += ["slice loss: " + problem for problem in problems]
        if summary:
            print(f"[{name}] {summary}", flush=True)

    # Final bins of every macroblock against the model's own coder
    if values["PROFILE"] in (1, 2) and not failed and not cut and not change:
        check_bins(os.path.join(work, "timing.txt"),
                   os.path.join(work, "model_sequence_trace.jsonl" if changes or maps is not None
                                else "model_trace.jsonl"), reasons)

    # Exact slots and row latency
    slice_rows = values["SLICE_ROWS"] or mb_rows
    slices = [min((r + slice_rows) * mb_cols, mb_cols * mb_rows) - 1
              for r in range(0, mb_rows, slice_rows)]
    slots = values["SLOT_CYCLES"]
    if changes:
        slots = [v["SLOT_CYCLES"] for v in frame_values]
        slices = [frame_slices(v) for v in frame_values]
    if changes or case.get("enable"):
        check_row_credit(os.path.join(work, "timing.txt"), slots, [mb_cols] * count, reasons)
    worst = check_timing(os.path.join(work, "timing.txt"), slots, slices, reasons,
                         partial=bool(failed))
    if cut:
        worst = check_cut_timing(os.path.join(work, "timing.txt"), values["SLOT_CYCLES"], slices,
                                 count, fault["frame"], first_failed_mb(fault, mb_cols), reasons)
        missing = escape_cases.missing_row_wait(name, os.path.join(work, "timing.txt"),
                                                fault["frame"], first_failed_mb(fault, mb_cols))
        drained, summary = escape_cases.missing_drain(name, os.path.join(work, "timing.txt"), text,
                                                      fault["frame"],
                                                      first_failed_mb(fault, mb_cols),
                                                      values["SLOT_CYCLES"])
        if summary:
            print(f"[{name}] {summary}", flush=True)
        missing += drained
        if missing:
            reasons.append(f"run does not reach {', '.join(missing)}")

    # Map bursts against the descriptors, and how early each map row landed
    if maps is not None:
        coded = [k for k in range(count) if k not in failed and recons[k] is not None]
        cut_row = ((fault["frame"], fault["row"]) if fault and fault["kind"] in MAP_FAULTS
                   else None)
        problems, margin = map_cases.check_reads(os.path.join(work, "timing.txt"), case, count,
                                                 mb_cols, mb_rows, coded, cut_row)
        reasons += ["map reads: " + problem for problem in problems]
        if margin is not None:
            print(f"[{name}] map rows landed at least {margin} cycles before they were due",
                  flush=True)
        if not failed:
            with open(os.path.join(work, "model_sequence_trace.jsonl")) as f:
                trace = [json.loads(line) for line in f]
            frame_index = [k for k in range(count) if k != map_cases.unaligned_frame(case)]
            reasons += ["record QP: " + problem for problem in
                        map_cases.check_record_qp(os.path.join(work, "timing.txt"), trace,
                                                  frame_index)]
    if case.get("queue_full"):
        status = open(os.path.join(work, "sim_status.txt")).read()
        level = re.search(r"desc_level_max (\d+)", status)
        if not level or int(level.group(1)) != 4:
            reasons.append("the descriptor queue never held four descriptors "
                           f"({level.group(1) if level else 'no level'} at most)")
    return reasons, worst


def enable_runs(case):
    """First frame, end and ring size of every run between two settings of ENABLE"""
    ring_sizes = {0: case.get("ring_size", 0x4000)}
    ring_sizes.update({entry["at"]: entry["ring_size"] for entry in case.get("enable", [])})
    firsts = sorted(ring_sizes)
    return [(first, end, ring_sizes[first])
            for first, end in zip(firsts, firsts[1:] + [case["frames"]])]


def check_enable(case, name, work, reasons):
    """LAST_FRAME_BITS and RING_WRPTR after every picture against the bytes read from its ring

    The testbench drains each picture before it queues the next, so the bytes drained in
    between are the picture's own. Each run writes its own ring from offset 0, so the pointer
    counts the bytes of the run.
    """
    logged = {}
    for line in open(os.path.join(work, "events.txt")).read().splitlines():
        parts = line.split()
        if parts[0] == "BITS":
            logged[int(parts[1])] = tuple(int(value) for value in parts[2:5])
    sizes = []
    drained = 0
    for k in range(case["frames"]):
        if k in logged:
            sizes.append(logged[k][2] - drained)
            drained = logged[k][2]
        else:
            sizes.append(None)
    runs = enable_runs(case)
    for first, end, ring_size in runs:
        used = 0
        for k in range(first, end):
            if sizes[k] is None:
                reasons.append(f"frame {k}: LAST_FRAME_BITS not read")
                break
            used += sizes[k]
            bits, wrptr, _ = logged[k]
            print(f"[{name}] frame {k}: {sizes[k]} bytes in the ring, LAST_FRAME_BITS {bits}, "
                  f"RING_WRPTR {wrptr}", flush=True)
            if bits != 8 * sizes[k]:
                reasons.append(f"frame {k}: LAST_FRAME_BITS {bits}, {8 * sizes[k]} expected from "
                               f"its {sizes[k]} bytes in the ring")
            if wrptr != used % ring_size:
                reasons.append(f"frame {k}: RING_WRPTR {wrptr}, {used % ring_size} expected after "
                               f"{used} bytes of the run")

    # The ring that a rate-control run leaves behind must have wrapped, so that the bucket of the
    # next run would see a wrap if the move of the write pointer to 0 were taken for one
    first_run = sum(size or 0 for size in sizes[:runs[1][0]]) if len(runs) > 1 else 0
    if case.get("rate") and len(runs) > 1 and first_run <= runs[0][2]:
        reasons.append(f"the first run wrote {first_run} bytes and never wrapped its ring of "
                       f"{runs[0][2]}")


def write_map_files(work, case, maps, count):
    """Map memory image and the DESC_MAP value and MAP_EN of every descriptor"""
    with open(os.path.join(work, "maps.bin"), "wb") as f:
        f.write(map_cases.memory_image(case, maps, count))
    with open(os.path.join(work, "maps.txt"), "w") as f:
        for address, enabled in map_cases.descriptors(case, count):
            f.write(f"{address:x} {enabled}\n")


def map_plan(case, values, yuv_path, count, force, maps, failed=(), stop=None):
    """Sequence plan of a map case, each picture with its own map and the rejected one left out

    A picture after a failed one is IDR. stop gives the picture and macroblock of a cut.
    """
    rejected = map_cases.unaligned_frame(case)
    width, height = GENERATOR[case["name"]][1]
    plan = []
    for k in range(count):
        if k == rejected:
            continue
        entry = {"regs": values, "input": yuv_path, "width": width, "height": height, "index": k,
                 "force_idr": k in force or k - 1 in failed}
        if stop is not None:
            entry["stop_mb"] = stop[1] if k == stop[0] else None
        if k in maps:
            entry["qp_map"] = maps[k].tolist()
        plan.append(entry)
    return plan


def map_model(case, work, values, yuv_path, count, force, failed, cache):
    """Expected pictures and reconstructions of a map case, and what its model run misses

    The rejected picture gets no NAL unit and no reconstruction.
    """
    name = case_name(case)
    width, height = GENERATOR[case["name"]][1]
    maps = map_cases.frame_maps(case, values["MB_COLS"], values["MB_ROWS"], count)
    plan = map_plan(case, values, yuv_path, count, force, maps, failed)
    sequence, error = run_sequence_model(work, "model_sequence", plan, cache, trace=True)
    if error:
        return None, None, [], error
    pictures = [split_nals(picture) for picture in sequence[0]]
    recons = list(sequence[1])
    rejected = map_cases.unaligned_frame(case)
    if rejected is not None and rejected < count:
        pictures.insert(rejected, [])
        recons.insert(rejected, None)
    if len(pictures) != count:
        return None, None, [], f"model sequence holds {len(pictures)} pictures, {count} expected"

    # Targets of the generator case, then the map's own
    with open(os.path.join(work, "model_regs.json"), "w") as f:
        json.dump(values, f)
    reasons = check_targets(case, work, width, height, "model_sequence_trace.jsonl",
                            "model_sequence.264")
    with open(os.path.join(work, "model_sequence_trace.jsonl")) as f:
        trace = [json.loads(line) for line in f]
    frame_index = [k for k in range(count) if k != rejected]
    reasons += map_cases.check_model_qp(name, trace, maps, values, frame_index)
    missing = map_cases.missing(name, trace, maps, values, frame_index)
    if missing:
        reasons.append(f"model trace does not reach {', '.join(missing)}")
    return pictures, recons, reasons, None


def run_meet_case(case, args):
    """A case with clear windows, run with its clears on even cycles and again on odd cycles

    Every check of a run applies to both runs. An event in the cycle of a clear is required in
    one of them, because a cause with a single event can meet a clear at one parity only.
    """
    name = case_name(case)
    reasons = []
    latencies = []
    logs = []
    coverage = [arg for arg in args.sim_args if arg.startswith(COVERAGE_FILE)]
    for phase, parity in enumerate(irq_cases.PHASES):
        print(f"[{name}] clearing on {parity} cycles", flush=True)

        # Write the coverage of the odd run beside that of the even run
        run_args = args
        if phase and coverage:
            run_args = argparse.Namespace(**vars(args))
            run_args.sim_args = [arg + ".odd" if arg in coverage else arg for arg in args.sim_args]
        found, worst = run_case(case, run_args, os.path.join(name, parity), phase)
        reasons += [f"{parity} clears: {reason}" for reason in found]
        if worst is not None:
            latencies.append(worst)
        path = os.path.join(args.build, name, parity, "sim.log")
        logs.append(open(path).read() if os.path.exists(path) else "")
    reasons += ["interrupt clear: " + problem
                for problem in irq_cases.pair_problems(case, logs, IRQ_CAUSES)]

    # Merge the coverage of the two runs into the file the coverage flow reads
    for arg in coverage:
        path = arg[len(COVERAGE_FILE):]
        if os.path.exists(path) and os.path.exists(path + ".odd"):
            merged = subprocess.run(["verilator_coverage", "--write", path + ".both", path,
                                     path + ".odd"], capture_output=True, text=True)
            if merged.returncode != 0:
                reasons.append("coverage of the two runs not merged: " + merged.stderr.strip())
                continue
            os.replace(path + ".both", path)
            os.remove(path + ".odd")
    return reasons, max(latencies) if latencies else None


def check_rate(case, name, work, values, pictures, rtl_stream, reasons):
    """Bucket and 30-frame windows of the RTL stream, and the features the model run reaches"""
    sequence = case.get("sequence") or case.get("changes") or case.get("map")
    with open(os.path.join(work, "model_sequence_trace.jsonl" if sequence
                           else "model_trace.jsonl")) as f:
        trace = [json.loads(line) for line in f]
    units = [nal for picture in pictures for nal in picture]
    missing = rc_cases.missing_rate_features(name, trace, units, values)
    if missing:
        reasons.append(f"model run does not reach {', '.join(missing)}")

    # Check the bucket with the picture sizes as the RTL committed them, each run from RC_INIT
    sizes = pv_bucket.picture_bits(rtl_stream)
    if len(sizes) != case["frames"]:
        reasons.append(f"bucket: {len(sizes)} pictures in the RTL stream, {case['frames']} expected")
    runs = enable_runs(case)
    for first, end, _ in runs:
        problems, figures = pv_bucket.check(sizes[first:end], values["RC_TARGET"], values["RC_CPB"],
                                            values["RC_CPB"] - values["RC_INIT"],
                                            windows=case.get("windows", True))
        run = f"frames {first} to {end - 1}: " if len(runs) > 1 else ""
        reasons += ["bucket: " + run + problem for problem in problems]
    steps = [abs(b["qp"] - a["qp"]) for a, b in zip(trace, trace[1:])
             if a["frame"] == b["frame"] and not b["idr"]]
    RATE_FIGURES[name] = (pv_bucket.summary(figures, values["RC_CPB"])
                          + f", QP {min(e['qp'] for e in trace)} to {max(e['qp'] for e in trace)}"
                          + f", largest neighbour step {max(steps, default=0)}"
                          + f", {sum(1 for e in trace if e.get('forced_skip'))} forced skips"
                          + f", {sum(1 for nal in units if nal_type(nal) == 12)} filler NAL units")
    print(f"[{name}] rate: {RATE_FIGURES[name]}", flush=True)


def run_model_only(case, args):
    """The model run of a case without simulation: its targets and, at constant bit rate, the
    bucket and windows of the model stream"""
    name = case_name(case)
    if ("resize" in case or "fault" in case or ("change" in case and not case.get("sequence"))
            or case.get("abandon") or case.get("enable")):
        return ["the model-only run covers cases without faults, resizes, spliced changes or "
                "restarts"], None
    work = os.path.join(args.build, name)
    os.makedirs(work, exist_ok=True)
    _, size, _, source, extra, force_idr = GENERATOR[case["name"]]
    width, height = size
    count = case["frames"]
    ring_size = case.get("ring_size", 0x4000)
    print(f"[{name}] generating {count} frames of {case['name']} at {width}x{height}", flush=True)
    made = gen_cases.make_case(work, "input", size, count, source, extra, force_idr)
    yuv_path = os.path.join(work, made["input"])
    regs = json.load(open(os.path.join(work, made["regs"])))
    regs.update(case.get("regs", {}))
    values, _, _ = field_regs(regs, width, height, ring_size)
    force = {k for k in force_idr if k < count}
    print(f"[{name}] running the reference model", flush=True)

    # Code a map case through the sequence model with its maps, as run_case does
    if "map" in case:
        pictures, _, reasons, error = map_model(case, work, values, yuv_path, count, force,
                                                set(), args.model_cache)
        if error:
            return [error], None
        if case.get("rate"):
            stream = open(os.path.join(work, "model_sequence.264"), "rb").read()
            check_rate(case, name, work, values, pictures, stream, reasons)
        return reasons, None

    # Code a case with register changes through the sequence model, as run_case does
    changes = list(case.get("changes", []))
    if case.get("change"):
        changes.append(case["change"])
    if changes:
        frame_values = frame_registers(regs, changes, count, width, height, ring_size)
        with open(os.path.join(work, "model_regs.json"), "w") as f:
            json.dump(values, f)
        plan = [{"regs": frame_values[k], "input": yuv_path, "width": width, "height": height,
                 "index": k, "force_idr": k in force} for k in range(count)]
        sequence, error = run_sequence_model(work, "model_sequence", plan, args.model_cache,
                                             trace=True)
        if error:
            return [error], None
        pictures = [split_nals(picture) for picture in sequence[0]]
        reasons = check_targets(case, work, width, height, "model_sequence_trace.jsonl",
                                "model_sequence.264",
                                frame_values if case.get("changes") else None)
        stream_name = "model_sequence.264"
    else:
        model, error = run_model(work, "model", values, yuv_path, width, height, count, force,
                                 args.model_cache)
        if error:
            return [error], None
        pictures = model[0]
        reasons = check_targets(case, work, width, height)
        stream_name = "model.264"
    if case.get("rate"):
        stream = open(os.path.join(work, stream_name), "rb").read()
        check_rate(case, name, work, values, pictures, stream, reasons)
    return reasons, None


def run_resize_case(case, args):
    """Two generator cases one after the other, with PIC_SIZE and the rest written in between"""
    name = case["test"]
    work = os.path.join(args.build, name)
    os.makedirs(work, exist_ok=True)
    count = case["frames"]
    at = case["resize"]["at"]
    ring_size = case.get("ring_size", 0x4000)
    reasons = []

    # Make both inputs, their register writes and one source image of every frame
    segments = []
    source = b""
    frame_list = []
    plan = []
    for tag, case_name, frames in (("first", case["name"], at),
                                   ("second", case["resize"]["case"], count - at)):
        _, size, _, kind, extra, _ = GENERATOR[case_name]
        width, height = size
        print(f"[{name}] generating {frames} frames of {case_name} at {width}x{height}", flush=True)
        made = gen_cases.make_case(work, tag, size, frames, kind, extra, [])
        yuv_path = os.path.join(work, made["input"])
        regs = json.load(open(os.path.join(work, made["regs"])))
        values, stride, writes = field_regs(regs, width, height, ring_size)
        regs_name = "regs.txt" if tag == "first" else "regs_change.txt"
        with open(os.path.join(work, regs_name), "w") as f:
            for address, data in writes:
                f.write(f"{address:03x} {data & 0xFFFFFFFF:08x}\n")
        image, frame_bytes, luma_bytes = to_nv12(read_i420(yuv_path, width, height, frames),
                                                 width, height, stride)
        for k in range(frames):
            luma = SRC_BASE + len(source) + k * frame_bytes
            frame_list.append((luma, luma + luma_bytes, values["MB_ROWS"],
                               values["MB_COLS"] * values["MB_ROWS"] * 384))
            plan.append({"regs": values, "input": yuv_path, "width": width, "height": height,
                         "index": k})
            segments.append((width, height, values))
        source += image
    with open(os.path.join(work, "source.bin"), "wb") as f:
        f.write(source)
    with open(os.path.join(work, "frames.txt"), "w") as f:
        for luma, chroma, rows, rec_bytes in frame_list:
            f.write(f"{luma:x} {chroma:x} {rows} {rec_bytes}\n")

    # Expected stream and reconstructions of the whole run
    print(f"[{name}] running the reference model", flush=True)
    model, error = run_sequence_model(work, "model", plan, args.model_cache)
    if error:
        return [error], None
    pictures, recons = model
    kinds = [nal_type(nal) for nal in split_nals(pictures[at])[:3]]
    if kinds != [NAL_SPS, NAL_PPS, NAL_IDR]:
        return [f"model: frame {at} is not IDR with new parameter sets (NAL types {kinds})"], None

    print(f"[{name}] simulating", flush=True)
    first_values = segments[0][2]
    sim = [os.path.join(args.simdir, "sim"), "+verilator+seed+" + str(args.seed),
           "+verilator+rand+reset+2", f"+case={work}", f"+out={work}", f"+frames={count}",
           f"+mb_rows={first_values['MB_ROWS']}", f"+frame_list={work}/frames.txt",
           f"+rec_base0={REC_BASES[0]:x}", f"+rec_base1={REC_BASES[1]:x}",
           f"+rec_base2={REC_BASES[2]:x}", f"+ring_base={RING_BASE:x}", f"+ring_size={ring_size:x}",
           f"+row_gap={case.get('row_gap', 0)}", f"+max_latency={case.get('max_latency', 300)}",
           f"+withhold_pct={case.get('withhold_pct', 40)}", f"+change_at={at}",
           f"+max_cycles={case.get('max_cycles', 20_000_000)}"] + args.sim_args
    with open(os.path.join(work, "sim_cmd.txt"), "w") as f:
        f.write(" ".join(sim) + "\n")
    with open(os.path.join(work, "sim.log"), "w") as log:
        subprocess.run(sim, stdout=log, stderr=subprocess.STDOUT)
    text = open(os.path.join(work, "sim.log")).read()
    if "SIM DONE" not in text:
        tail = [line for line in text.splitlines() if "CHECK FAILED" in line][:1] or \
            [line for line in text.splitlines() if "FAIL" in line or "ERROR" in line]
        return ["simulation did not complete: " + (tail[-1] if tail else "no result line")], None

    # Stream against the model
    rtl_stream = open(os.path.join(work, "stream.264"), "rb").read()
    check_sequence_stream(rtl_stream, pictures, reasons)

    # Decode at each picture's own size, then compare with the model and the RTL reconstruction
    decoded = subprocess.run(["ffmpeg", "-loglevel", "level+info", "-threads", "1", "-i",
                              os.path.join(work, "stream.264"), "-noautoscale", "-f", "rawvideo",
                              "-pix_fmt", "yuv420p", "-"], capture_output=True)
    messages = [line for line in decoded.stderr.decode(errors="replace").splitlines()
                if re.search(r"\[(error|fatal|panic)\]", line)]
    if decoded.returncode != 0 or messages:
        reasons.append("ffmpeg reported errors: " + (messages[0] if messages else "exit status"))
    position = 0
    for k, (width, height, values) in enumerate(segments):
        size = width * height * 3 // 2
        if position + size > len(decoded.stdout):
            reasons.append(f"ffmpeg decoded {k} frames, {count} expected")
            break
        picture = decoded.stdout[position:position + size]
        ffmpeg_frame = read_i420_bytes(picture, width, height, 1)[0]
        position += size
        path = os.path.join(work, f"rec_{k}.bin")
        if not os.path.exists(path):
            reasons.append(f"frame {k}: no reconstruction dump")
            continue
        rtl = untile(open(path, "rb").read(), values["MB_COLS"], values["MB_ROWS"])
        for plane, (a, b, c) in enumerate(zip(rtl, recons[k], ffmpeg_frame)):
            if not np.array_equal(a, b):
                reasons.append(f"frame {k} plane {plane}: RTL reconstruction differs from the "
                               "model")
            if not np.array_equal(b, c):
                reasons.append(f"frame {k} plane {plane}: ffmpeg decode differs from the model")
    if position != len(decoded.stdout):
        reasons.append(f"ffmpeg decoded {len(decoded.stdout) - position} bytes beyond "
                       f"{count} frames")

    # Interrupt causes, exact slots, row latency and row credit with each frame's own size
    timing = os.path.join(work, "timing.txt")
    check_events(case, read_events(os.path.join(work, "events.txt")), frame_starts(timing), set(),
                 reasons)
    slices = []
    for _, _, values in segments:
        cols, rows = values["MB_COLS"], values["MB_ROWS"]
        slice_rows = values["SLICE_ROWS"] or rows
        slices.append([min((r + slice_rows) * cols, cols * rows) - 1
                       for r in range(0, rows, slice_rows)])
    slots = [v["SLOT_CYCLES"] for _, _, v in segments]
    worst = check_timing(timing, slots, slices, reasons)
    check_row_credit(timing, slots, [v["MB_COLS"] for _, _, v in segments], reasons)
    return reasons, worst


def case_name(case):
    return case.get("test", case["name"])


def estimated_cost(case):
    """Macroblocks simulated by a case, standing in for its run time when none was recorded"""
    frames = [(case["name"], case["frames"])]
    if "resize" in case:
        frames = [(case["name"], case["resize"]["at"]),
                  (case["resize"]["case"], case["frames"] - case["resize"]["at"])]
    total = 0
    for name, count in frames:
        width, height = GENERATOR[name][1]
        total += count * ((width + 15) // 16) * ((height + 15) // 16)
    return total


def longest_first(cases, durations_path):
    """Cases ordered by the time each took when last run, the longest first

    A case without a recorded time is placed by its macroblock count, scaled by the seconds
    per macroblock of the recorded cases.
    """
    recorded = {}
    if durations_path and os.path.exists(durations_path):
        with open(durations_path) as f:
            recorded = json.load(f)
    known = [case for case in cases if case_name(case) in recorded]
    scale = (sum(recorded[case_name(case)] for case in known)
             / max(1, sum(estimated_cost(case) for case in known))) if known else 1.0
    return sorted(cases, key=lambda case: -recorded.get(case_name(case),
                                                        scale * estimated_cost(case)))


def record_durations(path, seconds):
    """Merge the run times of this run into the record kept beside the case folders"""
    with open(path + ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        recorded = {}
        if os.path.exists(path):
            with open(path) as f:
                recorded = json.load(f)
        recorded.update({name: round(value, 1) for name, value in seconds.items()})
        with open(path + ".new", "w") as f:
            json.dump(recorded, f, indent=1, sort_keys=True)
        os.replace(path + ".new", path)


def read_known_failures(path):
    """Listed cases, each with the patterns of the reasons it is expected to fail with"""
    known = {}
    if not os.path.exists(path):
        return known
    for number, line in enumerate(open(path), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ", 2)]
        if len(fields) != 3 or not all(fields):
            print(f"FAIL {path}:{number}: expected 'test | reason pattern | note'", flush=True)
            sys.exit(1)
        known.setdefault(fields[0], []).append(re.compile(fields[1]))
    return known


def report(test, reasons, worst, patterns):
    """Print the result of a case with every reason, and return PASS, FAIL or KNOWN FAIL

    A listed pattern covers a reason only when it matches the whole reason text. A listed case
    fails when any other reason appears, and also when a listed reason no longer appears, so
    that the listing is taken out once the case passes and a later return of the reason fails.
    """
    expected = [reason for reason in reasons
                if any(pattern.fullmatch(reason) for pattern in patterns)]
    unexpected = [reason for reason in reasons if reason not in expected]
    absent = [pattern.pattern for pattern in patterns
              if not any(pattern.fullmatch(reason) for reason in reasons)]
    if not reasons and not patterns:
        latency = f", worst row latency {worst} cycles" if worst is not None else ""
        print(f"PASS {test}{latency}", flush=True)
        return "PASS"
    if not unexpected and not absent:
        print(f"KNOWN FAIL {test}: {expected[0]}", flush=True)
        for reason in expected[1:]:
            print(f"  {reason}", flush=True)
        return "KNOWN FAIL"

    # List the other reasons first, then the listed reasons found and those no longer found
    lines = unexpected + [f"listed in dv/known_failures.txt: {reason}" for reason in expected]
    lines += [f"listed in dv/known_failures.txt, but no reason matches '{pattern}'"
              for pattern in absent]
    print(f"FAIL {test}: {lines[0]}", flush=True)
    for line in lines[1:]:
        print(f"  {line}", flush=True)
    return "FAIL"


def timed(function, case, args):
    start = time.time()
    outcome = function(case, args)
    return outcome, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "top"))
    parser.add_argument("--simdir", default=os.path.join(ROOT, "build", "top", "obj"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--sim-args", nargs="*", default=[], help="extra plusargs for the simulation")
    parser.add_argument("--jobs", type=int, default=4, help="cases run side by side")
    parser.add_argument("--model-cache", help="folder that keeps the model's outputs per input")
    parser.add_argument("--list", action="store_true",
                        help="print the case names, the longest first, and stop")
    parser.add_argument("--model-only", action="store_true",
                        help="run the model and its checks without simulation")
    parser.add_argument("--gate", action="store_true",
                        help="run the short cases of the synthesized netlist instead")
    args = parser.parse_args()
    cases = GATE_CASES if args.gate else CASES
    durations_path = os.path.join(args.build, "durations.json")
    if args.list:
        for case in longest_first(cases, durations_path):
            print(case_name(case))
        return
    known = read_known_failures(os.path.join(ROOT, "dv", "known_failures.txt"))
    selected = [case for case in cases if not args.only or case_name(case) in args.only]
    if args.only:
        missing = set(args.only) - {case_name(case) for case in selected}
        if missing:
            print(f"FAIL unknown cases: {', '.join(sorted(missing))}", flush=True)
            sys.exit(1)
    os.makedirs(args.build, exist_ok=True)

    # Run the cases side by side, the longest first; each one has its own folder
    seconds = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        runner = (lambda case: run_model_only if args.model_only
                  else run_resize_case if "resize" in case
                  else run_meet_case if "meet" in case else run_case)
        futures = {pool.submit(timed, runner(case), case, args): case
                   for case in longest_first(selected, durations_path)}
        outcomes = {}
        for future in concurrent.futures.as_completed(futures):
            case = futures[future]
            outcomes[case_name(case)], seconds[case_name(case)] = future.result()
            print(f"[{case_name(case)}] finished in {seconds[case_name(case)]:.0f} s", flush=True)
    if not args.model_only:
        record_durations(durations_path, seconds)

    passed = failed = known_failed = 0
    for case in selected:
        test = "top/" + case_name(case)
        reasons, worst = outcomes[case_name(case)]
        result = report(test, reasons, worst, known.get(test, []))
        passed += result == "PASS"
        failed += result == "FAIL"
        known_failed += result == "KNOWN FAIL"
    if RATE_FIGURES:
        with open(os.path.join(args.build, "rc_report.txt"), "w") as f:
            for test, figures in sorted(RATE_FIGURES.items()):
                print(f"rate top/{test}: {figures}")
                f.write(f"top/{test}: {figures}\n")
    print(f"known failing, listed in the known-issues list: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
