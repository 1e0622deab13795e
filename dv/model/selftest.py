#!/usr/bin/env python3
"""Model self-check against ffmpeg's H.264 decoder"""

import argparse
import json
import os
import shutil
import subprocess
import sys
import time
from concurrent.futures import ProcessPoolExecutor, as_completed

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
GEN_CASES = os.path.join(ROOT, 'dv', 'tests', 'cases', 'gen_cases.py')

sys.path.insert(0, HERE)
sys.path.insert(0, os.path.dirname(GEN_CASES))
sys.path.insert(0, os.path.join(ROOT, 'dv', 'top'))
import pv_slice_loss
from crosscheck import crosscheck, intra4_predictions_check, intra8_predictions_check
from escape_cases import backlog_errors, missing_targets, model_cases
from gen_cases import missing_features
from high_cases import missing as high_missing
from high_cases import model_cases as high_model_cases
from intra4_cases import missing as intra4_missing
from intra4_cases import model_cases as intra4_model_cases
from pv_cabac_cases import main_cases
from pv_rate_cases import map_cases, map_check, missing_qp_features, rate_cases, read_maps
from refresh_cases import missing as refresh_missing
from refresh_cases import model_cases as refresh_model_cases
from run_top import GENERATOR, model_encode
from gen_cases import make_case

# Cases that a top-level case also encodes, from the same input with the same registers, and
# the frames of that case. Each is cut to those frames, so that the top-level runner and the
# self-check share one encode through the model cache. The decode of such a case is left out,
# because the runner decodes the RTL stream, which must equal the model's, and compares it with
# the same reconstruction. The cross-check and the targets still run on every one of them.
TOP_LEVEL_FRAMES = {
    'gradient_qp28': 2,
    'shapes_2ref_qp24': 3,
    'edges_slices_idc2': 3,
    'pan_2ref_qp30': 4,
    'testsrc2_idc1_idr3': 4,
    'testsrc2_force_idr_slices': 4,
    'shapes_cropped_176x136': 3,
    'strip_1920x32_pan': 2,
    'zoom_quarter_qp24': 4,
    'sprites_2ref_qp20': 5,
    'zoom_out_edges_2ref': 4,
    'shuffle_level31_mv_limit': 3,
    'sprites_level30_2ref': 4,
    'cabac_gradient_qp28': 3,
    'cabac_shapes_2ref_slices': 4,
    'cabac_strip_1920x32_rows': 3,
    'cabac_noise_qp10_pcm': 2,
    'cabac_edges_slices_idc2': 3,
    'cabac_sprites_2ref_qp20': 4,
    'main_zero_words_noise': 3,
    'i4_tiles_qp30': 3,
    'i4_tiles_slices': 3,
    'cabac_i4_tiles_slices': 3,
    'high_i8_stripes_qp40': 3,
    'high_inter8_pan_2ref': 4,
    'high_slices_mid_stripes': 3,
    'refresh_pan_176': 8,
    'cabac_refresh_pan_176': 8,
    'high_refresh_pan_176': 8,
    'refresh_strip_1920x32': 10,
    'refresh_idr_period_176': 7,
    'main_escape_shapes_w900': 3,
}

# Shared cases whose top-level case changes the registers partway, so that the runner compares
# only the pictures before the change with this encode. They keep their decode.
CHANGED_AT_TOP_LEVEL = {'pan_2ref_qp30', 'refresh_idr_period_176'}

# Cases on the input of shapes_2ref_qp24 that need no more than its first three frames (an IDR
# picture and two P pictures, the second with both references) to reach their targets. They
# keep their decode, because no top-level case codes them.
SHORT_FRAMES = {
    'main_shapes_2ref_qp24': 3,
    'i4_forced_shapes_2ref': 3,
    'main_i4_forced_shapes_slices': 3,
    'high_i8_forced_shapes_slices': 3,
    'high_no_transform8_shapes': 3,
    'cip_forced_shapes_2ref': 3,
}


def wait_for_ffmpeg(seconds):
    deadline = time.time() + seconds
    while shutil.which('ffmpeg') is None:
        if time.time() >= deadline:
            return False
        print('selftest: waiting for ffmpeg to be installed', flush=True)
        time.sleep(10)
    return True


def visible_planes(data, width, height, coded_width, coded_height, frames):
    """Split coded-size I420 frames and crop each plane to the visible size"""
    frame_size = coded_width * coded_height * 3 // 2
    if data.size != frame_size * frames:
        raise ValueError('reconstruction holds %d bytes, expected %d'
                         % (data.size, frame_size * frames))
    out = []
    for index in range(frames):
        frame = data[index * frame_size:(index + 1) * frame_size]
        luma = frame[:coded_width * coded_height].reshape(coded_height, coded_width)
        chroma = frame[coded_width * coded_height:].reshape(2, coded_height // 2, coded_width // 2)
        out.append(luma[:height, :width].tobytes() + chroma[0, :height // 2, :width // 2].tobytes()
                   + chroma[1, :height // 2, :width // 2].tobytes())
    return out


def first_difference(decoded, expected, width, height):
    plane_sizes = [('Y', width, width * height), ('Cb', width // 2, width * height // 4),
                   ('Cr', width // 2, width * height // 4)]
    offset = 0
    for name, stride, size in plane_sizes:
        a = np.frombuffer(decoded[offset:offset + size], dtype=np.uint8)
        b = np.frombuffer(expected[offset:offset + size], dtype=np.uint8)
        diff = np.nonzero(a != b)[0]
        if diff.size:
            y, x = divmod(int(diff[0]), stride)
            return '%s (%d, %d) decoder %d model %d, %d samples differ' % (
                name, x, y, a[diff[0]], b[diff[0]], diff.size)
        offset += size
    return None


def decode_check(stream, recon, decoded, width, height, coded_width, coded_height, frames):
    """Why ffmpeg's decode of the stream differs from the model's reconstruction, or None"""
    result = subprocess.run(['ffmpeg', '-nostdin', '-v', 'error', '-y', '-i', stream,
                             '-fps_mode', 'passthrough', '-f', 'rawvideo', '-pix_fmt', 'yuv420p',
                             decoded], capture_output=True, text=True)
    if result.returncode or result.stderr.strip():
        lines = result.stderr.strip().splitlines() or ['exit status %d' % result.returncode]
        return 'ffmpeg: ' + lines[0]
    expected = visible_planes(np.fromfile(recon, dtype=np.uint8), width, height, coded_width,
                              coded_height, frames)
    got = open(decoded, 'rb').read()
    frame_size = width * height * 3 // 2
    if len(got) != frame_size * frames:
        return 'ffmpeg gave %d frames, expected %d' % (len(got) // frame_size, frames)
    for index in range(frames):
        difference = first_difference(got[index * frame_size:(index + 1) * frame_size],
                                      expected[index], width, height)
        if difference:
            return 'frame %d: %s' % (index, difference)
    return None


def cut_case(case, casedir, frames, folder):
    """Cut a case to its first frames, with an input of that length made as the runner makes it"""
    generator = os.path.splitext(os.path.basename(case['input']))[0]
    _, size, _, source, regs, force_idr = GENERATOR[generator]
    os.makedirs(os.path.join(casedir, folder), exist_ok=True)
    made = make_case(os.path.join(casedir, folder), case['name'], size, frames, source, regs,
                     force_idr)
    case.update(frames=frames, input=os.path.join(folder, made['input']),
                force_idr=[index for index in case['force_idr'] if index < frames])


def run_case(case, casedir, workdir, stride, cache):
    name = case['name']
    width, height, frames = case['width'], case['height'], case['frames']
    with open(os.path.join(casedir, case['regs'])) as handle:
        regs = json.load(handle)
    coded_width, coded_height = 16 * regs['MB_COLS'], 16 * regs['MB_ROWS']
    stream = os.path.join(workdir, name + '.264')
    recon = os.path.join(workdir, name + '.rec.yuv')
    decoded = os.path.join(workdir, name + '.dec.yuv')
    trace = os.path.join(workdir, name + '.trace.jsonl')
    unfiltered = os.path.join(workdir, name + '.unfiltered.yuv')

    # Encode with the model, or take the same encode of a top-level case from the cache
    extra = []
    if case.get('qp_pattern'):
        extra += ['--qp-pattern', case['qp_pattern']]
    if case.get('force_intra4'):
        extra += ['--force-intra4', json.dumps(case['force_intra4'])]
    if case.get('force_high'):
        extra += ['--force-high', json.dumps(case['force_high'])]
    if case.get('constrained_intra'):
        extra += ['--constrained-intra']
    if case.get('qp_maps'):
        extra += ['--qp-maps', os.path.join(casedir, case['qp_maps'])]
    outputs = {'stream.264': stream, 'recon.yuv': recon, 'unfiltered.yuv': unfiltered,
               'trace.jsonl': trace}
    error, reused = model_encode(os.path.join(casedir, case['regs']),
                                 os.path.join(casedir, case['input']), width, height, frames,
                                 set(case['force_idr']), outputs, cache, extra)
    if error:
        return error, None

    # Decode with ffmpeg, treat any message as a failure, and compare frame by frame
    if not case.get('top_level'):
        error = decode_check(stream, recon, decoded, width, height, coded_width, coded_height,
                             frames)
        if error:
            return error, None

    # Repeat the searches and inter decisions with the scalar cross-check
    counts, errors = crosscheck(os.path.join(casedir, case['regs']),
                                os.path.join(casedir, case['input']), recon, trace, width, height,
                                frames, stride, unfiltered, case.get('constrained_intra'))
    if errors:
        first = errors[0] if len(errors[0]) <= 240 else errors[0][:240] + ' ...'
        return 'cross-check: %s (%d mismatches)' % (first, len(errors)), None

    # Fail a case that misses a feature it targets
    notes = ''
    with open(trace) as handle:
        entries = [json.loads(line) for line in handle]
    missing = missing_features(case.get('targets_of', name), entries, width, height)
    if case.get('qp_pattern'):
        missing += missing_qp_features(entries)
    if case.get('qp_maps'):
        errors, reached = map_check(entries, regs, read_maps(os.path.join(casedir,
                                                                         case['qp_maps'])))
        if errors:
            return 'QP map: %s (%d mismatches)' % (errors[0], len(errors)), None
        missing += [target for target in case['map_targets'] if target not in reached]
        notes = ', QP map of %d macroblocks checked, reached %s' % (
            len(entries), ' '.join(sorted(reached)))
    errors = backlog_errors(entries, regs)
    if errors:
        return 'backlog: %s (%d mismatches)' % (errors[0], len(errors)), None
    missing += missing_targets(name, entries, open(stream, 'rb').read(),
                               regs['MB_COLS'] * regs['MB_ROWS'])
    missing += intra4_missing(name, entries, regs.get('SLICE_ROWS', 0),
                              case.get('intra4_targets', ()))
    missing += high_missing(name, entries, regs, open(stream, 'rb').read(),
                            case.get('high_targets', ()))
    missing += refresh_missing(case, entries, regs)
    if missing:
        return 'targets not reached: %s' % ', '.join(missing), None

    # Remove a slice and expect the refresh to repair every picture after the next sweep
    if case.get('slice_loss'):
        loss = case['slice_loss']
        columns = pv_slice_loss.columns_from_trace(entries, frames)
        problems, summary = pv_slice_loss.check(stream, os.path.join(workdir, name), width,
                                                height, coded_width // 16, columns,
                                                loss['picture'], loss['slice'])
        if problems:
            return 'slice loss: %s' % '; '.join(problems), None
        notes = ', ' + summary
    return None, ('%(source)s, %(decode)s, cross-checked %(searches)d searches, %(refinements)d refinements, '
                  '%(choices)d inter choices, %(residuals)d residuals (%(residuals8)d with the 8x8 '
                  'transform), %(intra)d intra choices, %(intra4)d Intra 4x4 and %(intra8)d Intra '
                  '8x8 predictions, %(intra8_not_recomputed)d Intra 8x8 candidates that fell '
                  'back to I_PCM not recomputed'
                  % dict(counts, source='cached encode' if reused else 'encoded',
                         decode='decoded by the top-level runner' if case.get('top_level')
                         else 'bit-exact')
                  + notes)


def largest_first(case):
    # Start the largest cases first so that no long case is left to run alone at the end
    return -case['width'] * case['height'] * case['frames']


def timed_case(case, casedir, workdir, stride, cache):
    started = time.time()

    # Count an exception as a failed case so the rest still run
    try:
        error, detail = run_case(case, casedir, workdir, stride, cache)
    except Exception as exc:
        error, detail = '%s: %s' % (type(exc).__name__, exc), None
    return error, detail, time.time() - started


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--build', default=os.path.join(ROOT, 'build', 'model'))
    parser.add_argument('--wait', type=int, default=300, help='seconds to wait for ffmpeg')
    parser.add_argument('--search-stride', type=int, default=23,
                        help='cross-check the search of every Nth macroblock')
    parser.add_argument('--jobs', type=int, default=4, help='cases run side by side')
    parser.add_argument('--model-cache',
                        help='folder of model encodes shared with the top-level runner, '
                        'model-cache beside the build folder by default')
    parser.add_argument('cases', nargs='*', help='case names, all by default')
    args = parser.parse_args()
    cache = args.model_cache or os.path.join(os.path.dirname(os.path.abspath(args.build)),
                                             'model-cache')

    if not wait_for_ffmpeg(args.wait):
        print('selftest: ffmpeg is not installed')
        print('0 passed, 1 failed')
        return 1

    # Generate the cases
    casedir = os.path.join(args.build, 'cases')
    workdir = os.path.join(args.build, 'out')
    os.makedirs(workdir, exist_ok=True)
    subprocess.run([sys.executable, GEN_CASES, casedir], check=True)
    with open(os.path.join(casedir, 'cases.json')) as handle:
        cases = json.load(handle)
    cases += main_cases(cases, casedir) + rate_cases(cases, casedir)
    cases += map_cases(cases, casedir)
    cases += model_cases(cases, casedir)
    cases += intra4_model_cases(cases, casedir)
    cases += high_model_cases(cases, casedir)
    cases += refresh_model_cases(cases, casedir)
    unknown = ((set(TOP_LEVEL_FRAMES) | set(SHORT_FRAMES) | CHANGED_AT_TOP_LEVEL)
               - {case['name'] for case in cases})
    if unknown:
        print('selftest: unknown cases in the frame tables: %s' % ', '.join(sorted(unknown)))
        return 1
    if args.cases:
        unknown = set(args.cases) - {case['name'] for case in cases}
        if unknown:
            print('selftest: unknown cases %s' % ', '.join(sorted(unknown)))
            return 1
        cases = [case for case in cases if case['name'] in args.cases]
    for case in cases:
        if case['name'] in TOP_LEVEL_FRAMES:
            cut_case(case, casedir, TOP_LEVEL_FRAMES[case['name']], 'top_level')
            case['top_level'] = case['name'] not in CHANGED_AT_TOP_LEVEL
        elif case['name'] in SHORT_FRAMES:
            cut_case(case, casedir, SHORT_FRAMES[case['name']], 'short')

    # Check the CABAC coder against its own bin decoder
    passed = failed = 0
    started = time.time()
    result = subprocess.run([sys.executable, os.path.join(HERE, 'pv_cabac_check.py')],
                            capture_output=True, text=True)
    summary = (result.stdout.strip().splitlines() or ['no output'])[-1]
    cabac_ok = result.returncode == 0 and summary.endswith(' 0 failed')
    print('selftest: %-28s %5.1f s  %s' % ('cabac_coder', time.time() - started,
                                           'pass (%s)' % summary if cabac_ok else
                                           'FAIL ' + summary), flush=True)
    if cabac_ok:
        passed += 1
    else:
        failed += 1
        for line in result.stdout.splitlines() + result.stderr.splitlines()[-5:]:
            if 'FAIL' in line or 'Error' in line:
                print('selftest:   ' + line)

    # Compare the Intra 4x4 predictions with the second implementation
    started = time.time()
    count, errors = intra4_predictions_check()
    print('selftest: %-28s %5.1f s  %s' % (
        'intra4_predictions', time.time() - started,
        'pass (%d edge sets, 16 availability patterns each)' % count if not errors else
        'FAIL %d mismatches, first %s' % (len(errors), errors[0])), flush=True)
    if errors:
        failed += 1
    else:
        passed += 1

    # Compare the Intra 8x8 predictions with the second implementation
    started = time.time()
    count, errors = intra8_predictions_check()
    print('selftest: %-28s %5.1f s  %s' % (
        'intra8_predictions', time.time() - started,
        'pass (%d edge sets, 16 availability patterns each)' % count if not errors else
        'FAIL %d mismatches, first %s' % (len(errors), errors[0])), flush=True)
    if errors:
        failed += 1
    else:
        passed += 1

    # Run the cases side by side
    with ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        jobs = {pool.submit(timed_case, case, casedir, workdir, args.search_stride,
                            cache): case
                for case in sorted(cases, key=largest_first)}
        for job in as_completed(jobs):
            case = jobs[job]
            error, detail, seconds = job.result()
            status = 'FAIL ' + error if error else 'pass (%s)' % detail
            print('selftest: %-28s %dx%d x%d  %5.1f s  %s' % (
                case['name'], case['width'], case['height'], case['frames'], seconds,
                status), flush=True)
            if error:
                failed += 1
            else:
                passed += 1
    print('%d passed, %d failed' % (passed, failed))
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
