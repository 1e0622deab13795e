#!/usr/bin/env python3
"""Top-level test runner: model, simulation, ffmpeg decode and timing checks."""

import argparse
import json
import os
import subprocess
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "tests", "cases"))

import gen_cases  # noqa: E402

SRC_BASE = 0x0010_0000
REC_BASES = (0x0080_0000, 0x0090_0000, 0x00A0_0000)
RING_BASE = 0x00F0_0000

# Register offsets and fields of the interface document
REG = {
    "CTRL": 0x004, "PIC_SIZE": 0x020, "CROP": 0x024, "CODING": 0x028, "SEARCH": 0x02C,
    "GOP": 0x030, "SLICE": 0x034, "QP": 0x038, "QP_LIMITS": 0x03C, "RC_TARGET": 0x040,
    "RC_CPB": 0x044, "SLOT": 0x048, "ESCAPE": 0x04C, "DEBLOCK": 0x050, "DEADZONE": 0x054,
    "SRC_STRIDE": 0x058, "REC_BASE0": 0x060, "REC_BASE1": 0x064, "REC_BASE2": 0x068,
    "RING_BASE": 0x070, "RING_SIZE": 0x074,
}
RESET = {
    "MB_COLS": 11, "MB_ROWS": 9, "CROP_RIGHT": 0, "CROP_BOTTOM": 0, "PROFILE": 0,
    "LEVEL_IDC": 40, "TRANSFORM_8X8": 0, "CHROMA_QP_OFFSET": 0, "NUM_REFS_MINUS1": 0,
    "SEARCH_X": 93, "SEARCH_Y": 45, "IDR_PERIOD": 30, "REFRESH_EN": 0, "REFRESH_COLS": 0,
    "SLICE_ROWS": 0, "QP_I": 28, "QP_P": 28, "RC_CBR": 0, "QP_MIN": 0, "QP_MAX": 51,
    "SLOT_CYCLES": 800, "DEBLOCK_IDC": 0, "ALPHA_OFFSET_DIV2": 0, "BETA_OFFSET_DIV2": 0,
    "DEADZONE_INTRA": 341, "DEADZONE_INTER": 171,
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
]
GENERATOR = {entry[0]: entry for entry in gen_cases.CASES}

PRIME_SLOTS = 5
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


def check_timing(path, slot_cycles, slices, reasons):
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
                if t_b - t_a != slot_cycles:
                    bad += 1
    # Macroblock 0 enters S1 a fixed number of slots after its frame starts
    for start, first in zip(frame_starts, entries["S1"].get(0, [])):
        if first - start != PRIME_SLOTS * slot_cycles:
            reasons.append(f"timing: macroblock 0 entered S1 {first - start} cycles after frame start")
            break
    gaps = set()
    for a, b in zip(slots, slots[1:]):
        if not any(a < start <= b for start in frame_starts):
            gaps.add(b - a)
    if gaps - {slot_cycles}:
        reasons.append(f"timing: slot lengths {sorted(gaps)[:5]} differ from {slot_cycles}")
    if bad:
        reasons.append(f"timing: {bad} stage transitions not exactly one slot")
    # Row latency, from the last macroblock of a slice entering S1 to its commit
    worst = None
    s1_last = []
    for frame_index in range(len(frame_starts)):
        for last_mb in slices:
            times = entries["S1"].get(last_mb, [])
            if frame_index < len(times):
                s1_last.append(times[frame_index])
    s1_last.sort()
    if len(row_done) < len(s1_last):
        reasons.append(f"latency: {len(row_done)} slices committed, {len(s1_last)} expected")
    for start, done in zip(s1_last, row_done):
        latency = done - start
        worst = latency if worst is None else max(worst, latency)
    if worst is not None and worst > LATENCY_LIMIT_SLOTS * slot_cycles + LATENCY_LIMIT_CYCLES:
        reasons.append(f"latency: worst row latency {worst} cycles over the limit")
    return worst


def run_case(case, args):
    name = case.get("test", case["name"])
    work = os.path.join(args.build, name)
    os.makedirs(work, exist_ok=True)
    _, size, _, source, extra, force_idr = GENERATOR[case["name"]]
    width, height = size
    count = case["frames"]
    ring_size = case.get("ring_size", 0x4000)
    reasons = []
    print(f"[{name}] generating {count} frames of {case['name']} at {width}x{height}", flush=True)
    made = gen_cases.make_case(work, "input", size, count, source, extra, force_idr)
    yuv_path = os.path.join(work, made["input"])
    regs = json.load(open(os.path.join(work, made["regs"])))
    values, stride, writes = field_regs(regs, width, height, ring_size)
    force_mask = sum(1 << k for k in force_idr if k < count)
    with open(os.path.join(work, "regs.json"), "w") as f:
        json.dump(values, f)
    with open(os.path.join(work, "regs.txt"), "w") as f:
        for address, data in writes:
            f.write(f"{address:03x} {data & 0xFFFFFFFF:08x}\n")
    frames = read_i420(yuv_path, width, height, count)
    source, frame_bytes, luma_bytes = to_nv12(frames, width, height, stride)
    with open(os.path.join(work, "source.bin"), "wb") as f:
        f.write(source)

    print(f"[{name}] running the reference model", flush=True)
    model_stream = os.path.join(work, "model.264")
    model_recon = os.path.join(work, "model_recon.yuv")
    cmd = [sys.executable, os.path.join(ROOT, "dv", "model", "pv_model.py"), "encode",
           "--regs", os.path.join(work, "regs.json"), "--input", yuv_path, "--width", str(width),
           "--height", str(height), "--frames", str(count), "--out", model_stream,
           "--recon", model_recon]
    if force_idr:
        cmd += ["--force-idr", ",".join(str(k) for k in force_idr if k < count)]
    result = subprocess.run(cmd, capture_output=True, text=True)
    if result.returncode != 0:
        reasons.append("model failed: " + result.stderr.strip().splitlines()[-1:][0]
                       if result.stderr.strip() else "model failed")
        return reasons, None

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
    sim += args.sim_args
    with open(os.path.join(work, "sim_cmd.txt"), "w") as f:
        f.write(" ".join(sim) + "\n")
    with open(os.path.join(work, "sim.log"), "w") as log:
        result = subprocess.run(sim, stdout=log, stderr=subprocess.STDOUT)
    with open(os.path.join(work, "sim.log")) as log:
        text = log.read()
    if "SIM DONE" not in text:
        tail = [line for line in text.splitlines() if "FAIL" in line or "ERROR" in line]
        reasons.append("simulation did not complete: " + (tail[-1] if tail else "no result line"))
        return reasons, None

    # Stream against the model
    rtl_stream = open(os.path.join(work, "stream.264"), "rb").read()
    model_bytes = open(model_stream, "rb").read()
    if rtl_stream != model_bytes:
        first = next((i for i, (a, b) in enumerate(zip(rtl_stream, model_bytes)) if a != b),
                     min(len(rtl_stream), len(model_bytes)))
        reasons.append(f"stream differs from the model at byte {first} "
                       f"(RTL {len(rtl_stream)} bytes, model {len(model_bytes)} bytes)")

    # Reconstruction in memory against the model and against ffmpeg
    coded_w, coded_h = mb_cols * 16, mb_rows * 16
    model_frames = read_i420_bytes(open(model_recon, "rb").read(), coded_w, coded_h, count)
    decoded = subprocess.run(["ffmpeg", "-v", "error", "-i", os.path.join(work, "stream.264"),
                              "-f", "rawvideo", "-pix_fmt", "yuv420p", "-"],
                             capture_output=True)
    if decoded.returncode != 0:
        reasons.append("ffmpeg could not decode the RTL stream")
        decoded_frames = []
    else:
        decoded_frames = read_i420_bytes(decoded.stdout, width, height,
                                         len(decoded.stdout) // (width * height * 3 // 2))
        if len(decoded_frames) != count:
            reasons.append(f"ffmpeg decoded {len(decoded_frames)} frames, {count} expected")
    for k in range(count):
        path = os.path.join(work, f"rec_{k}.bin")
        if not os.path.exists(path):
            reasons.append(f"frame {k}: no reconstruction dump")
            continue
        rtl = untile(open(path, "rb").read(), mb_cols, mb_rows)
        for plane, (a, b) in enumerate(zip(rtl, model_frames[k])):
            if not np.array_equal(a, b):
                reasons.append(f"frame {k} plane {plane}: RTL reconstruction differs from the model")
        if k < len(decoded_frames):
            crops = ((height, width), ((height + 1) // 2, (width + 1) // 2),
                     ((height + 1) // 2, (width + 1) // 2))
            for plane, (a, b, shape) in enumerate(zip(rtl, decoded_frames[k], crops)):
                if not np.array_equal(a[:shape[0], :shape[1]], b):
                    reasons.append(f"frame {k} plane {plane}: ffmpeg decode differs from the RTL "
                                   "reconstruction")

    # Exact slots and row latency
    slice_rows = values["SLICE_ROWS"] or mb_rows
    slices = [min((r + slice_rows) * mb_cols, mb_cols * mb_rows) - 1
              for r in range(0, mb_rows, slice_rows)]
    worst = check_timing(os.path.join(work, "timing.txt"), values["SLOT_CYCLES"], slices, reasons)
    return reasons, worst


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "top"))
    parser.add_argument("--simdir", default=os.path.join(ROOT, "build", "top", "obj"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--sim-args", nargs="*", default=[], help="extra plusargs for the simulation")
    args = parser.parse_args()
    known = {}
    known_path = os.path.join(ROOT, "dv", "known_failures.txt")
    if os.path.exists(known_path):
        for line in open(known_path):
            line = line.strip()
            if line and not line.startswith("#"):
                test, _, reason = line.partition(" ")
                known[test] = reason.strip()
    passed = failed = known_failed = 0
    for case in CASES:
        if args.only and case.get("test", case["name"]) not in args.only:
            continue
        test = "top/" + case.get("test", case["name"])
        reasons, worst = run_case(case, args)
        latency = f", worst row latency {worst} cycles" if worst is not None else ""
        if not reasons:
            passed += 1
            print(f"PASS {test}{latency}", flush=True)
        elif test in known:
            known_failed += 1
            print(f"KNOWN FAIL {test}: {reasons[0]} ({len(reasons)} problems; listed: {known[test]})")
        else:
            failed += 1
            print(f"FAIL {test}: " + "; ".join(reasons[:4]), flush=True)
    print(f"known failing, listed in the known-issues list: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
