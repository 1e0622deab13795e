"""I_PCM escape on coder backlog"""

import numpy as np

import pv_cabac as cabac
import pv_macroblock

# Fixed coder cycles of a macroblock
SLICE_START_CYCLES = 64
IDR_START_CYCLES = 32
PCM_CYCLES = 400

# Largest legal ESCAPE watermark, also its reset value
WATERMARK_MAX = 5400


def check_watermark(regs):
    if regs['PROFILE'] in (1, 2) and regs['ESCAPE'] > WATERMARK_MAX:
        raise ValueError('ESCAPE = %d is above %d with PROFILE %d' % (regs['ESCAPE'], WATERMARK_MAX,
                                                                   regs['PROFILE']))


def count_bins(tokens, i_slice):
    """Bins of one macroblock's tokens, counted by a coder of their own"""
    coder = cabac.BinCounter()
    coder.feed(cabac.nal_start(3, 5 if i_slice else 1))
    coder.feed(cabac.cabac_init(26, 0, i_slice))
    for token in tokens:
        coder.feed(token)
    stats = coder.stats
    return (stats['decision_bins'] + stats['bypass_bins'] + stats['terminate_0']
            + stats['terminate_1'])


def fixed_cycles(slice_start, idr_start, pcm):
    return (SLICE_START_CYCLES * bool(slice_start) + IDR_START_CYCLES * bool(idr_start)
            + PCM_CYCLES * bool(pcm))


class Backlog:
    """Virtual coder backlog of one picture, advanced once per macroblock"""

    def __init__(self, slot_cycles, watermark):
        self.slot_cycles = slot_cycles
        self.watermark = watermark
        self.backlog = [0, 0]
        self.previous_cost = 0

    def escapes(self, cost):
        return self.backlog[0] + self.previous_cost + cost > self.watermark

    def advance(self, cost):
        backlog = max(0, self.backlog[1] + cost - self.slot_cycles)
        self.backlog = [self.backlog[1], backlog]
        self.previous_cost = cost
        return backlog


def escape_decisions(costs, pcm_costs, fallback, slot_cycles, watermark):
    """(escape, C, V) of every macroblock of a picture

    costs holds each macroblock's cost as S3 left it, pcm_costs its cost as I_PCM, and
    fallback whether the size bound already made it I_PCM.
    """
    budget = Backlog(slot_cycles, watermark)
    out = []
    for cost, pcm_cost, pcm in zip(costs, pcm_costs, fallback):
        escape = not pcm and budget.escapes(cost)
        final = pcm_cost if escape else cost
        out.append((escape, final, budget.advance(final)))
    return out


def start_picture(picture):
    regs = picture.regs
    picture.backlog = Backlog(regs['SLOT_CYCLES'], regs['ESCAPE'])


def make_pcm(picture, col, row):
    """Turn the final record of a coded macroblock into I_PCM of its source samples"""
    rec = picture.records[row][col]
    source = (picture.source[0][16 * row:16 * row + 16, 16 * col:16 * col + 16],
              picture.source[1][8 * row:8 * row + 8, 8 * col:8 * col + 8],
              picture.source[2][8 * row:8 * row + 8, 8 * col:8 * col + 8])
    rec.update(pv_macroblock.pcm_fields(), kind='PCM', recon=source)

    # An escaped macroblock codes no mb_qp_delta, so the next one predicts from the QP before it
    picture.qp_pred = picture.qp_pred_before
    picture.recon[0][16 * row:16 * row + 16, 16 * col:16 * col + 16] = source[0]
    for component in range(2):
        chroma = picture.recon[1 + component]
        chroma[8 * row:8 * row + 8, 8 * col:8 * col + 8] = source[1 + component]

    # Follow the fallback in the trace
    entry = picture.trace[-1]
    entry.update(kind='PCM', sub_kinds=None, refs=list(rec['refs']),
                 mvs=[list(mv) for mv in rec['mvs']], cbp=0, deblock_qp=0,
                 luma_nz=rec['luma_nz'], chroma_nz=rec['chroma_nz'])
    if 'coefficients' in entry:
        entry['coefficients'] = np.asarray(
            np.concatenate([source[0], np.pad(np.concatenate(source[1:]), ((0, 0), (0, 8)))]),
            dtype=np.int64).tolist()


def code_macroblock(picture, writer, col, row, end_of_slice):
    """Code one macroblock of a Main-profile slice, escaping it to I_PCM on backlog"""
    budget = picture.backlog
    mark = len(writer.tokens)
    previous = writer.previous
    slice_start = previous is None
    idr_start = bool(picture.idr) and row == 0 and col == 0

    # Cost the macroblock as it would otherwise be coded
    writer.macroblock(col, row, end_of_slice)
    bins = count_bins(writer.tokens[mark:], writer.i_slice)
    pcm = picture.records[row][col]['kind'] == 'PCM'
    cost = bins + fixed_cycles(slice_start, idr_start, pcm)
    escape = not pcm and budget.escapes(cost)
    check = budget.backlog[0] + budget.previous_cost + cost

    # Code it again as I_PCM
    if escape:
        del writer.tokens[mark:]
        writer.previous = previous
        make_pcm(picture, col, row)
        writer.macroblock(col, row, end_of_slice)
        bins = count_bins(writer.tokens[mark:], writer.i_slice)
        cost = bins + fixed_cycles(slice_start, idr_start, True)

    backlog = budget.advance(cost)
    picture.trace[-1].update(slice=picture.slice_of_row[row], bins=bins, coder_cycles=cost,
                             backlog=backlog, escape=escape, escape_check=check)


def coder_budget(regs, frames, force_idr=()):
    """Per-macroblock bins, coder cycles, backlog and escape flag of a Main-profile run"""
    # Import late, because pv_encoder imports this module
    import pv_encoder
    _, _, trace = pv_encoder.encode(regs, frames, force_idr)
    return [{'frame': entry['frame'], 'mb': entry['mb'], 'bins': entry['bins'],
             'cycles': entry['coder_cycles'], 'backlog': entry['backlog'],
             'escape': entry['escape']} for entry in trace]
