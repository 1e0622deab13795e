#!/usr/bin/env python3
"""CABAC coder self-check"""

import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)

import pv_cabac as cabac
import pv_cabac_tables as tables


class BinDecoder:
    """Arithmetic decoding engine of clause 9.3.3.2 over one NAL unit's RBSP bits"""

    def __init__(self, bits):
        self.bits = bits
        self.position = 0
        self.contexts = None
        self.range = 0
        self.offset = 0

    def read(self, count):
        if self.position + count > len(self.bits):
            raise AssertionError('read past the end of the NAL unit')
        value = int(self.bits[self.position:self.position + count] or '0', 2)
        self.position += count
        return value

    def start(self):
        self.range = 510
        self.offset = self.read(9)

    def renorm(self):
        while self.range < 256:
            self.range <<= 1
            self.offset = self.offset << 1 | self.read(1)

    def decision(self, ctx_idx):
        context = self.contexts[ctx_idx]
        state, mps = context
        lps_range = tables.RANGE_LPS[state][(self.range >> 6) & 3]
        self.range -= lps_range
        if self.offset >= self.range:
            bin_value = 1 - mps
            self.offset -= self.range
            self.range = lps_range
            if state == 0:
                context[1] = 1 - mps
            context[0] = tables.TRANS_LPS[state]
        else:
            bin_value = mps
            context[0] = tables.TRANS_MPS[state]
        self.renorm()
        return bin_value

    def bypass(self):
        self.offset = self.offset << 1 | self.read(1)
        if self.offset >= self.range:
            self.offset -= self.range
            return 1
        return 0

    def terminate(self):
        self.range -= 2
        if self.offset >= self.range:
            return 1
        self.renorm()
        return 0


def replay(units, trace):
    """Decode every bin of the trace from the coded units and compare"""
    decoder = None
    unit_index = 0
    for step, (kind, argument, value) in enumerate(trace):
        where = 'trace entry %d (%s)' % (step, kind)
        if kind == 'nal_start':
            while units[unit_index].unit_type is None:
                unit_index += 1
            unit = units[unit_index]
            if (unit.ref_idc << 5 | unit.unit_type) != value:
                return '%s: NAL header differs' % where
            decoder = BinDecoder(unit.bits)
        elif kind == 'nal_end':
            if decoder.position != len(decoder.bits):
                return '%s: %d bits left over' % (where, len(decoder.bits) - decoder.position)
            unit_index += 1
        elif kind == 'raw':
            if decoder.read(argument) != value:
                return '%s: raw bits differ' % where
        elif kind == 'align':
            while decoder.position % 8:
                if decoder.read(1) != value:
                    return '%s: alignment bit is not %d' % (where, value)
        elif kind == 'contexts':
            decoder.contexts = cabac.initial_contexts(*value)
        elif kind == 'engine_start':
            decoder.start()
        elif kind == 'decision':
            if decoder.decision(argument) != value:
                return '%s: ctxIdx %d decodes to %d' % (where, argument, 1 - value)
        elif kind == 'bypass':
            if decoder.bypass() != value:
                return '%s: bypass bin decodes to %d' % (where, 1 - value)
        elif kind == 'terminate':
            if decoder.terminate() != value:
                return '%s: terminate bin decodes to %d' % (where, 1 - value)
        else:
            return '%s: unknown entry' % where
    return None


def coverage_gaps(stats):
    gaps = []
    for kind in range(12):
        if not stats['se_%d' % kind]:
            gaps.append('syntax element %d' % kind)
    for cat in range(6):
        if not stats['cat_%d' % cat]:
            gaps.append('ctxBlockCat %d' % cat)
    for name in ('terminate_0', 'terminate_1', 'i_pcm', 'engine_restart', 'pcm_align'):
        if not stats[name]:
            gaps.append(name)
    if stats['max_outstanding'] < 64:
        gaps.append('outstanding run of %d bits' % stats['max_outstanding'])
    if stats['max_bypass_run'] < 24:
        gaps.append('bypass run of %d bins' % stats['max_bypass_run'])
    return gaps


def malformed_streams():
    """Token lists the coder must refuse, with a name each"""
    start = [cabac.nal_start(3, 5), cabac.raw(5, 3), cabac.cabac_init(26, 0, True)]
    end = [cabac.terminate(True), cabac.nal_end(False, True, True)]
    yield 'element before TOK_CABAC_INIT', [cabac.nal_start(3, 5),
                                            cabac.syntax_element(cabac.SE_MB_TYPE_I, 1)]
    yield 'raw bits while coding', start + [cabac.raw(1, 1)] + end
    yield 'NAL end without end_of_slice_flag 1', start + [cabac.nal_end(False, True, True)]
    yield 'P element in an I slice', start + [cabac.syntax_element(cabac.SE_MVD_X, 3)] + end
    yield 'P_8x8ref0', [cabac.nal_start(3, 1), cabac.cabac_init(26, 0, False),
                        cabac.syntax_element(cabac.SE_MB_TYPE_P, 4)] + end
    yield 'coded_block_flag 1 without coefficients', start + [
        cabac.block(cabac.CAT_LUMA_4X4, 1, 0, 0)] + end
    yield 'falling positions', start + [
        cabac.block(cabac.CAT_LUMA_4X4, 1, 0, 2), cabac.coefficient(1, 5, False),
        cabac.coefficient(1, 3, True)] + end
    yield 'position beyond the block', start + [
        cabac.block(cabac.CAT_CHROMA_DC, 1, 0, 1), cabac.coefficient(1, 4, True)] + end
    yield 'missing last flag', start + [
        cabac.block(cabac.CAT_LUMA_4X4, 1, 0, 1), cabac.coefficient(1, 0, False)] + end
    yield 'chroma coded_block_pattern 3', start + [cabac.cbp_element(0x30, [0] * 4, [0, 0])] + end


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--seeds', type=int, default=8)
    parser.add_argument('--first-seed', type=int, default=1)
    args = parser.parse_args()

    passed = failed = 0
    for seed in range(args.first_seed, args.first_seed + args.seeds):
        # Code a random stream and decode every bin back
        tokens = cabac.random_tokens(seed)
        units, coder = cabac.code_tokens(tokens, trace=True)
        error = replay(units, coder.trace)
        gaps = coverage_gaps(coder.stats)
        if error is None and gaps:
            error = 'not covered: ' + ', '.join(gaps)

        # Check that packing keeps the payloads
        stream = cabac.pack_tokens(tokens)
        if error is None and stream.count(b'\x00\x00\x00\x01') != sum(
                1 for unit in units if unit.unit_type is not None):
            error = 'start codes in the packed stream do not match the unit count'
        stats = coder.stats
        print('pv_cabac_check: seed %-3d %6d tokens %7d bins, outstanding run %3d, bypass run '
              '%2d, %2d I_PCM  %s' % (seed, len(tokens), stats['decision_bins']
                                      + stats['bypass_bins'], stats['max_outstanding'],
                                      stats['max_bypass_run'], stats['i_pcm'],
                                      'FAIL ' + error if error else 'pass'), flush=True)
        if error:
            failed += 1
        else:
            passed += 1

    # Refuse malformed token lists
    for name, tokens in malformed_streams():
        try:
            cabac.code_tokens(tokens)
            outcome = 'FAIL accepted'
        except cabac.TokenError as refusal:
            outcome = 'pass (%s)' % str(refusal).split(': ', 1)[-1]
        print('pv_cabac_check: refuse %-40s %s' % (name, outcome), flush=True)
        if outcome.startswith('FAIL'):
            failed += 1
        else:
            passed += 1

    print('%d passed, %d failed' % (passed, failed))
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
