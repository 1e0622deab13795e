#!/usr/bin/env python3
"""Model processor time on the top-level cases"""

import argparse
import json
import os
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, 'dv', 'top'))

import run_top  # noqa: E402
import gen_cases  # noqa: E402

# One top-level case per feature: Baseline with two references, Main, High with the inter
# and Intra 8x8 transforms, Intra 4x4, constant bit rate, intra refresh, the I_PCM escape
# and slices with a forced IDR picture
DEFAULT_CASES = ('sprites_2ref_qp20', 'cabac_sprites_2ref_qp20', 'high_inter8_pan_2ref',
                 'high_i8_stripes_qp40', 'i4_tiles_qp30', 'cbr_moving_176',
                 'cabac_cbr_moving_strip', 'refresh_pan_176', 'cabac_escape_mid_slice',
                 'testsrc2_force_idr_slices')


def model_only(case):
    """Cases whose model run is one encode of the generator input, as run_top --model-only"""
    return not ('resize' in case or 'fault' in case or 'change' in case or 'changes' in case
                or case.get('abandon') or case.get('enable'))


def timed_encode(case, model, build):
    """Generate the input of a top-level case, encode it and return the child's CPU seconds"""
    name = run_top.case_name(case)
    work = os.path.join(build, name)
    os.makedirs(work, exist_ok=True)
    _, size, _, source, extra, force_idr = run_top.GENERATOR[case['name']]
    width, height = size
    count = case['frames']
    made = gen_cases.make_case(work, 'input', size, count, source, extra, force_idr)
    with open(os.path.join(work, made['regs'])) as handle:
        regs = json.load(handle)
    regs.update(case.get('regs', {}))
    values, _, _ = run_top.field_regs(regs, width, height, case.get('ring_size', 0x4000))
    regs_path = os.path.join(work, 'model_regs.json')
    with open(regs_path, 'w') as handle:
        json.dump(values, handle)
    force = sorted(k for k in force_idr if k < count)

    # Ask for every output the runner keeps, so the model does the same work
    command = [sys.executable, model, 'encode', '--regs', regs_path,
               '--input', os.path.join(work, made['input']), '--width', str(width),
               '--height', str(height), '--frames', str(count),
               '--out', os.path.join(work, 'model.264'),
               '--recon', os.path.join(work, 'model_recon.yuv'),
               '--recon-unfiltered', os.path.join(work, 'model_unfiltered.yuv'),
               '--trace', os.path.join(work, 'model_trace.jsonl')] + run_top.MODEL_TRACE_OPTIONS
    if force:
        command += ['--force-idr', ','.join(str(k) for k in force)]
    with open(os.path.join(work, 'model.log'), 'w') as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT)
        _, status, usage = os.wait4(process.pid, 0)
    macroblocks = values['MB_COLS'] * values['MB_ROWS'] * count
    return name, os.waitstatus_to_exitcode(status), usage.ru_utime + usage.ru_stime, macroblocks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--build', default=os.path.join(ROOT, 'build', 'model-speed'))
    parser.add_argument('--model', default=os.path.join(HERE, 'pv_model.py'),
                        help='pv_model.py of the model to time')
    parser.add_argument('--jobs', type=int, default=2, help='encodes run side by side')
    parser.add_argument('--all', action='store_true',
                        help='every top-level case with a single model encode')
    parser.add_argument('cases', nargs='*', help='top-level case names')
    args = parser.parse_args()

    # Pick the cases
    known = {run_top.case_name(case): case for case in run_top.CASES if model_only(case)}
    names = list(known) if args.all else args.cases or list(DEFAULT_CASES)
    unknown = [name for name in names if name not in known]
    if unknown:
        print('speed: not a top-level case with a single model encode: %s' % ', '.join(unknown))
        return 1

    # Encode side by side and report each case as it finishes
    started = time.time()
    total_seconds = total_macroblocks = failed = 0
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        jobs = [pool.submit(timed_encode, known[name], args.model, args.build) for name in names]
        for job in jobs:
            name, code, seconds, macroblocks = job.result()
            if code:
                failed += 1
                print('speed: %-28s FAIL model exit status %d' % (name, code), flush=True)
                continue
            total_seconds += seconds
            total_macroblocks += macroblocks
            print('speed: %-28s %6d macroblocks %8.1f s %6.1f ms per macroblock'
                  % (name, macroblocks, seconds, 1000 * seconds / macroblocks), flush=True)
    print('speed: total %d macroblocks, %.1f s of processor time, %.1f ms per macroblock, '
          '%.0f s elapsed' % (total_macroblocks, total_seconds,
                              1000 * total_seconds / max(1, total_macroblocks),
                              time.time() - started))
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
