"""Macroblock counts and the reference model's QP, forced skip and filler for tb_slot_rc"""

import os
import random
import sys
import types

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))
import pv_cabac  # noqa: E402
import pv_cabac_syntax  # noqa: E402
import pv_rate  # noqa: E402

COLS, ROWS = 11, 9
MACROBLOCKS = COLS * ROWS
TARGET = 20000
RING_BYTES = 65536
CLIP32 = (1 << 32) - 1
DELAYS = (50, 2000, 30000, 120000)

# Bins of a macroblock without residual: P_Skip, and I_PCM in an I and in a P slice
SKIP_BINS = 2
PCM_BINS_I = 3
PCM_BINS_P = 5
BINS_MAX = 65535
PCM_STREAM_BYTES = 388

# Registers of the run, a buffer of 6 pictures started half full
REGS = {'RC_CPB': 6 * TARGET, 'RC_TARGET': TARGET, 'RC_INIT': 3 * TARGET,
        'MB_TARGET': 16 * TARGET // MACROBLOCKS, 'GAIN_SHIFT': 12,
        'QP_I': 30, 'QP_P': 27, 'QP_MIN': 12, 'QP_MAX': 44, 'REFRESH_EN': 0}

# Registers that a picture line carries, in its order
PICTURE_REGS = ('REFRESH_EN', 'RC_CPB', 'RC_TARGET', 'MB_TARGET', 'GAIN_SHIFT', 'QP_I', 'QP_P',
                'QP_MIN', 'QP_MAX')

# Pictures of the run: IDR or not, and the bits per macroblock relative to the target. The
# large pictures push the level past the high mark, so the guard forces skips and an IDR picture
# takes QP_MAX, and the empty ones let it fall under the fill mark, so filler is written. The
# empty run at the end lowers the base QP far enough that the last IDR picture is held at one
# below the QP of the IDR picture before it.
PLAN = [(True, 3.0), (False, 1.0), (False, 0.8), (False, 2.5), (False, 2.0), (True, 2.5),
        (False, 0.0), (False, 0.0), (False, 0.1), (False, 0.0), (False, 0.0), (False, 0.0),
        (False, 0.0), (False, 0.0), (False, 1.2), (True, 2.0), (False, 0.5), (False, 1.0),
        (False, 0.0), (False, 0.0), (False, 0.0), (False, 0.0), (False, 0.0), (False, 0.0),
        (True, 1.0), (False, 0.9)]

# Short CAVLC run with bin counts on the unused port
SHORT_PLAN = [(True, 3.0), (False, 2.5), (False, 2.5), (False, 0.0), (True, 1.0), (False, 0.5),
              (False, 0.0)]

# Directed CABAC run on a small picture. GAIN_SHIFT 0 maps every level within 11 bits of Mid
# to its own QP, so the QP of each macroblock shows its level and that of macroblock 0 shows
# the start level exactly.
FINE_COLS, FINE_ROWS = 6, 4
FINE_TARGET = 4800
FINE_REGS = {'RC_CPB': 10 * FINE_TARGET, 'RC_TARGET': FINE_TARGET,
             'RC_INIT': 5 * FINE_TARGET + 5,
             'MB_TARGET': 16 * FINE_TARGET // (FINE_COLS * FINE_ROWS), 'GAIN_SHIFT': 0,
             'QP_I': 33, 'QP_P': 30, 'QP_MIN': 10, 'QP_MAX': 48, 'REFRESH_EN': 0}
FINE_IDR = [True, False, False, False, False, True, False, False, False, False, False]
FINE_PCM = {2: 3, 4: 5, 5: 0, 8: 1}

# Directed CABAC runs with the largest bin counts, one in the middle of a large buffer and one
# that starts at the top of a buffer of 2^32 - 1 bits, where the level within a picture exceeds
# 32 bits
WIDE_TARGET = 4000000
WIDE_REGS = {'RC_CPB': 16 * WIDE_TARGET, 'RC_TARGET': WIDE_TARGET, 'RC_INIT': 8 * WIDE_TARGET,
             'MB_TARGET': 16 * WIDE_TARGET // MACROBLOCKS, 'GAIN_SHIFT': 17,
             'QP_I': 30, 'QP_P': 28, 'QP_MIN': 6, 'QP_MAX': 51, 'REFRESH_EN': 0}
WIDE_PLAN = [(True, 1.2), (False, 1.0), (False, 1.3), (False, 0.6), (True, 1.0), (False, 1.1)]
TOP_REGS = dict(WIDE_REGS, RC_CPB=CLIP32, RC_INIT=CLIP32, GAIN_SHIFT=20)
TOP_PLAN = [(True, 1.0), (False, 1.0), (False, 1.0), (True, 1.2), (False, 1.0)]
WIDE_RING_BYTES = 1 << 20

# Refresh runs, each begun by an IDR picture with REFRESH_EN set. The first IDR picture is three
# times the target, so the guard at Top caps it and the run aims at Top. A smaller buffer then
# moves Mid and Top under the same working level and the old buffer moves them back, a smaller
# target lowers Top, and the empty pictures after it need filler up to the aim. Refresh is
# switched off and on again with a first picture that leaves the level below Mid, so the next
# run aims at Mid, and forced IDR pictures begin runs in the middle of one, the first aiming
# halfway between Mid and Top. The first IDR picture, capped at Top, lifts the QP of the P
# picture after it to the floor from its mean QP, and in every profile a later IDR picture leaves
# its floor below the stepped QP. A plan entry may carry the register changes that apply from
# its picture on.
REFRESH_PLAN = [
    (True, 3.0, {'REFRESH_EN': 1}), (False, 1.0), (False, 1.0), (False, 1.1), (False, 0.9),
    (False, 1.0, {'RC_CPB': 5 * TARGET}), (False, 1.0), (False, 1.0, {'RC_CPB': 6 * TARGET}),
    (False, 1.0, {'RC_TARGET': 16000, 'GAIN_SHIFT': 11}), (False, 0.4), (False, 0.0),
    (False, 0.0), (False, 0.0), (False, 0.0),
    (True, 1.0, {'REFRESH_EN': 0, 'RC_TARGET': TARGET, 'GAIN_SHIFT': 12}), (False, 0.6),
    (False, 0.6), (True, ('aim', -0.5), {'REFRESH_EN': 1}), (False, 1.0), (False, 1.0),
    (False, 1.0), (True, ('aim', 0.5)), (False, 1.0), (False, 1.2), (False, 0.8), (True, 2.5),
    (False, 1.0), (False, 1.0)]

# A run that starts at a P picture with REFRESH_EN set right after a run that ended aiming above
# Mid. No refresh run has begun, so it aims at Mid until its IDR picture.
RESTART_PLAN = [(False, 1.0, {'REFRESH_EN': 1}), (False, 1.2), (False, 0.9), (True, 2.0),
                (False, 1.0), (False, 1.0)]
# Refresh runs on a picture of one macroblock that starts above Top, so that its IDR picture
# takes QP_MAX. The mean QP of such a picture is always an exact quotient. The floor raises the
# first P picture of the first run well above its stepped QP and lies below that of the second.
SINGLE_REGS = dict(REGS, MB_TARGET=16 * TARGET, RC_INIT=9 * TARGET // 2)
SINGLE_PLAN = [(True, 3.0, {'REFRESH_EN': 1}), (False, 1.0), (False, 1.0), (True, 2.0),
               (False, 1.0), (False, 1.0)]
REFRESH_NEEDS = ['top_guard', 'aim_top', 'aim_mid', 'aim_inside', 'aim_moved', 'aim_reset',
                 'aim_qp', 'aim_step', 'aim_filler', 'floor_raised', 'floor_below']
RESTART_NEEDS = ['restart_mid', 'top_guard', 'aim_top', 'floor_raised']

# QP map runs. Every macroblock takes an offset drawn over -51 to 51, in stretches of one value
# as a region gives them, with both ends and 0 among them. The CBR runs follow the plans of cavlc
# and main_refresh, so the guard at High, QP_MAX in IDR pictures and the guard at Top meet
# offsets of both signs. The constant-QP run sets QP_MIN and QP_MAX inside 0 to 51, which
# must not limit its QP, and moves QP_I and QP_P to both ends of the range.
MAP_CBR_NEEDS = ['map_clip_low', 'map_clip_high', 'map_s1_clip_low', 'map_s1_clip_high',
                 'map_guard', 'map_forced_max', 'map_range']
MAP_REFRESH_NEEDS = MAP_CBR_NEEDS + ['map_forced_top', 'floor_raised']
CONST_REGS = dict(REGS, QP_MIN=20, QP_MAX=40)
CONST_PLAN = [(True, 1.0), (False, 1.0), (False, 1.0, {'QP_P': 0}), (False, 1.0, {'QP_P': 51}),
              (True, 1.0, {'QP_I': 51}), (False, 1.0, {'QP_P': 5}), (True, 1.0, {'QP_I': 0}),
              (False, 1.0, {'QP_P': 46}), (False, 1.0, {'QP_P': 27})]
CONST_NEEDS = ['map_clip_low', 'map_clip_high', 'map_outside_limits', 'map_range']

# Ring runs, each begun by setting ENABLE again, which clears the ring write pointer. The first
# moves from the 1 MB ring of the runs before it to a ring of 8 KB that its pictures wrap, the
# second keeps that ring and the third moves to a ring of 64 KB. Each restart must find the
# pointer after a wrap and far from 0, where a size taken across the restart is far off, and the
# empty last picture of the CAVLC runs needs filler.
SMALL_RING_BYTES = 8192
RING_PLAN = [(True, 1.5), (False, 1.0), (False, 1.0), (False, 0.5), (False, 0.0)]
RING_NEEDS = ['ring_wrapped', 'ring_far']


def map_offsets(seed, macroblocks):
    """Offsets of the macroblocks of one picture: stretches of one value, from the ends and 0
    as often as from anywhere in between"""
    rng = random.Random(seed)
    offsets = []
    while len(offsets) < macroblocks:
        value = rng.choice((-51, 51, 0, rng.randint(-51, 51), rng.randint(-51, 51)))
        offsets += [value] * rng.randint(1, 6)
    return offsets[:macroblocks]


def expected_map_qps(regs, idr, refresh, base, search_base, level, offset):
    """QP of S3 and of S1 at constant bit rate from the base QPs of the model, the level and the
    offset, written from the rules of the QP map apart from pv_rate"""
    low, high = regs['QP_MIN'], regs['QP_MAX']
    buffer = regs['RC_CPB']
    mid = buffer >> 1
    high_mark = buffer - (buffer >> 3)
    top = min(mid + regs['RC_TARGET'], (mid + high_mark) >> 1)
    search = min(high, max(low, search_base + offset))
    if idr and (level >= high_mark or (refresh and level >= top)):
        return high, search
    if offset < 0 and level >= high_mark:
        offset = 0
    return min(high, max(low, base + offset)), search


def cabac_count(bins, pcm):
    """M(m) of a Main or High profile macroblock from the model"""
    tokens = [pv_cabac.Token(pv_cabac.TOK_PCM_ALIGN)] if pcm else []
    return pv_cabac_syntax.macroblock_count(None, tokens, bins)


def qp_step(start, aim, target):
    """Step of the picture QP from the start level and the level aimed at"""
    for limit, step in ((aim + 2 * target, 2), (aim + (target >> 2), 1)):
        if start > limit:
            return step
    for limit, step in ((aim - 2 * target, -2), (aim - (target >> 2), -1)):
        if start < limit:
            return step
    return 0


def picture_mean(vectors, scale):
    """Mean count of a macroblock: a share of the target, or for a plan entry ('aim', f) what
    brings the start level of the next picture to Mid plus f times the distance to Top"""
    rate = vectors.rate
    macroblocks = vectors.cols * vectors.rows
    if not isinstance(scale, tuple):
        return scale * vectors.regs['RC_TARGET'] / macroblocks
    exact = rate.exact
    if rate.count >= 1:
        exact = pv_rate.clip32(exact + rate.sizes[rate.count - 1] - rate.target)
    goal = rate.mid + scale[1] * (rate.top - rate.mid)
    return max(0, goal - exact + rate.target) / macroblocks


def bins_for(rng, count):
    """One of the bin counts whose seven eighths round down to count"""
    low = -(-8 * count // 7)
    high = (8 * count + 7) // 7
    return rng.randint(max(1, low), max(1, high))


class Vectors:
    """Runs of pictures through the model and the lines of rc_vectors.txt"""

    def __init__(self):
        self.lines = []
        self.pictures = 0
        self.failures = []
        self.previous = None
        self.ring = RING_BYTES
        self.pointer = 0
        self.wraps = 0

    def start_run(self, name, profile, cols, rows, regs, ring, map_seed=None, cbr=True,
                  ring_restart=False):
        """Start a run; with map_seed every macroblock takes an offset, cbr clear codes the
        run at constant QP, and ring_restart sets ENABLE again, which moves the ring write pointer
        to 0"""
        self.name = name
        self.profile = profile
        self.cols = cols
        self.rows = rows
        self.regs = dict(regs)
        self.rate = pv_rate.RateControl() if cbr else None
        self.map_seed = map_seed
        self.lines.append('R %s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d' % (
            name, profile, cols, rows, regs['RC_CPB'], regs['RC_TARGET'], regs['RC_INIT'],
            regs['MB_TARGET'], regs['GAIN_SHIFT'], regs['QP_I'], regs['QP_P'], regs['QP_MIN'],
            regs['QP_MAX'], ring, int(cbr), int(ring_restart)))
        self.stats = {'forced': 0, 'qp_max': 0, 'filler': 0, 'pcm': 0, 'clipped': 0,
                      'shown': 0, 'idr_qps': [], 'aims': [], 'top_guard': 0, 'aim_top': 0,
                      'aim_mid': 0, 'aim_inside': 0, 'aim_moved': 0, 'aim_reset': 0,
                      'aim_qp': 0, 'aim_step': 0, 'aim_filler': 0, 'restart_mid': 0,
                      'floor_raised': 0, 'floor_below': 0, 'floor_rounded': 0, 'floors': [],
                      'map_clip_low': 0, 'map_clip_high': 0, 'map_s1_clip_low': 0,
                      'map_s1_clip_high': 0, 'map_guard': 0, 'map_forced_max': 0,
                      'map_forced_top': 0, 'map_outside_limits': 0, 'map_offsets': set(),
                      'ring_wrapped': 0, 'ring_far': 0}

        # Clear the ring write pointer at a restart, noting where the run before left it
        if ring_restart:
            far = 1024 <= self.pointer <= self.ring - 1024
            print('rc_vectors: run %s sets ENABLE again with the pointer at %d of a ring of %d '
                  'bytes after %d wraps, in a ring of %d bytes'
                  % (name, self.pointer, self.ring, self.wraps, ring))
            self.stats['ring_wrapped'] = int(self.wraps > 0)
            self.stats['ring_far'] = int(far)
            self.pointer = 0
            self.wraps = 0
        elif ring < self.ring:
            self.failures.append('%s shrinks the ring without a restart' % name)
        self.ring = ring
        self.carried = self.previous is not None and self.previous[1] != self.previous[2]
        self.last_qps = []

    def change(self, changes):
        """Registers that apply from the next picture on, MB_TARGET following RC_TARGET"""
        self.regs.update(changes)
        if 'RC_TARGET' in changes and 'MB_TARGET' not in changes:
            self.regs['MB_TARGET'] = 16 * changes['RC_TARGET'] // (self.cols * self.rows)

    def note_aim(self, picture):
        """Which clamp of the working level and which effects of the aim a picture reaches"""
        rate = self.rate
        stats = self.stats
        if rate.working is not None:
            stats['aim_top'] += rate.aim == rate.top < rate.working
            stats['aim_mid'] += rate.aim == rate.mid > rate.working
            stats['aim_inside'] += rate.mid < rate.aim < rate.top
            if self.previous is not None:
                working, aim, _ = self.previous
                stats['aim_moved'] += working == rate.working and aim != rate.aim
            if rate.count > 0 and rate.aim != rate.mid:
                stats['aim_step'] += (qp_step(rate.start, rate.aim, rate.target)
                                      != qp_step(rate.start, rate.mid, rate.target))
        elif self.previous is not None and self.previous[1] != self.previous[2]:
            stats['aim_reset'] += 1
        if rate.count == 0 and not picture.idr and rate.refresh and self.carried:
            stats['restart_mid'] += rate.aim == rate.mid
        stats['aims'].append(rate.aim - rate.mid)
        self.previous = (rate.working, rate.aim, rate.mid)

    def note_floor(self, picture):
        """Whether the floor from the mean QP of the IDR picture raises the stepped QP of the
        first P picture of a refresh run, and that the model took the larger of the two"""
        rate = self.rate
        regs = self.regs
        if picture.idr or rate.working is None or rate.count != rate.refresh_idr + 1:
            return
        low, high = regs['QP_MIN'], regs['QP_MAX']
        before = rate.pictures[-2]['base_qp']
        stepped = pv_rate.clip3(low, high, before + qp_step(rate.start, rate.aim, rate.target))
        count = len(self.last_qps)
        mean = (sum(self.last_qps) + (count >> 1)) // count
        floor = pv_rate.clip3(low, high, mean - regs['QP_I'] + regs['QP_P'])
        self.stats['floor_raised'] += floor > stepped
        self.stats['floor_below'] += floor < stepped
        self.stats['floor_rounded'] += mean * count > sum(self.last_qps)
        self.stats['floors'].append('%d/%d' % (floor, stepped))
        if rate.base_qp != max(floor, stepped):
            self.failures.append('%s picture %d: QP %d, not the larger of floor %d and step %d'
                                 % (self.name, rate.count, rate.base_qp, floor, stepped))

    def picture(self, idr, choose):
        """Code one picture, choose(picture, n) gives the bits, bins and pcm of macroblock n"""
        rate = self.rate
        picture = types.SimpleNamespace(regs=dict(self.regs), idr=idr, rows=self.rows,
                                        cols=self.cols)
        total = self.rows * self.cols
        offsets = [0] * total
        if self.map_seed is not None:
            offsets = map_offsets(self.map_seed * 1000 + self.pictures, total)
        if rate is None:
            return picture, self.constant_picture(picture, offsets, choose)
        rate.start_picture(picture)
        self.note_aim(picture)
        self.note_floor(picture)
        shift = self.regs['GAIN_SHIFT']
        self.stats['shown'] += -12 < (rate.start - rate.mid) >> shift < 12
        macroblocks = []
        for n in range(total):
            qp, search_qp = rate.macroblock_qp(picture, n, offsets[n])
            level = rate.level(n)
            if offsets[n]:
                self.note_map(picture, n, offsets[n], qp, search_qp, level)
            skip = rate.forced_skip(picture, n)
            bits, bins, pcm, count = choose(picture, n, skip)
            rate.macroblock_coded(picture, n, count)
            macroblocks.append((n, bits, bins, pcm, qp, search_qp, int(skip), level, offsets[n]))
            self.stats['forced'] += skip
            self.stats['qp_max'] += idr and qp == self.regs['QP_MAX']
            self.stats['pcm'] += pcm
            offset = (level - rate.mid) >> shift
            self.stats['clipped'] += offset > 12 or offset < -12

            # Note the guard at Top, and a QP that the aim moved away from the one at Mid
            self.stats['top_guard'] += (idr and rate.refresh and qp == self.regs['QP_MAX']
                                        and rate.top <= level < rate.high)
            at_mid = pv_rate.clip3(self.regs['QP_MIN'], self.regs['QP_MAX'],
                                   rate.picture_qp + pv_rate.clip3(-12, 12, offset))
            self.stats['aim_qp'] += not idr and qp != at_mid
        self.last_qps = list(rate.qps)
        return picture, macroblocks

    def note_map(self, picture, n, offset, qp, search_qp, level):
        """Check the QPs of a macroblock with an offset against expected_map_qps and note the
        rule that set them"""
        rate = self.rate
        regs = self.regs
        stats = self.stats
        base = rate.qps[n]
        search_base = rate.qps[n - 2] if n >= 2 else rate.picture_qp
        expected = expected_map_qps(regs, picture.idr, rate.refresh, base, search_base, level,
                                    offset)
        if (qp, search_qp) != expected:
            self.failures.append('%s picture %d macroblock %d: QPs %d and %d, the map rules give '
                                 '%d and %d' % (self.name, rate.count, n, qp, search_qp,
                                                *expected))
        low, high = regs['QP_MIN'], regs['QP_MAX']
        stats['map_offsets'].add(offset)
        stats['map_s1_clip_low'] += search_base + offset < low
        stats['map_s1_clip_high'] += search_base + offset > high
        if picture.idr and qp == high and min(high, max(low, base + offset)) != high:
            if level >= rate.high:
                stats['map_forced_max'] += 1
            else:
                stats['map_forced_top'] += 1
        elif offset < 0 and level >= rate.high and not picture.idr:
            stats['map_guard'] += min(high, max(low, base + offset)) != qp
        else:
            stats['map_clip_low'] += base + offset < low
            stats['map_clip_high'] += base + offset > high

    def constant_picture(self, picture, offsets, choose):
        """Macroblocks of a picture at constant QP, whose QP limits are 0 and 51"""
        regs = self.regs
        stats = self.stats
        picture.qp = regs['QP_I'] if picture.idr else regs['QP_P']
        macroblocks = []
        for n, offset in enumerate(offsets):
            qp = pv_rate.constant_qp(picture.qp, offset)
            if qp != min(51, max(0, picture.qp + offset)):
                self.failures.append('%s picture %d macroblock %d: QP %d at constant QP %d and '
                                     'offset %d' % (self.name, self.pictures, n, qp, picture.qp,
                                                    offset))
            stats['map_offsets'].add(offset)
            stats['map_clip_low'] += picture.qp + offset < 0
            stats['map_clip_high'] += picture.qp + offset > 51
            stats['map_outside_limits'] += not regs['QP_MIN'] <= qp <= regs['QP_MAX']
            bits, bins, pcm, _ = choose(picture, n, False)
            macroblocks.append((n, bits, bins, pcm, qp, qp, 0, 0, offset))
        return macroblocks

    def end_picture(self, picture, macroblocks, stream_bytes, delay):
        rate = self.rate
        filler = units = 0
        if rate is not None:
            units = len(rate.end_picture(picture, b'\x00' * stream_bytes))
            filler = rate.filler
            self.stats['aim_filler'] += rate.filler > 0 and rate.aim != rate.mid
        self.stats['filler'] += filler > 0
        if picture.idr:
            self.stats['idr_qps'].append(picture.qp)
        self.lines.append('P %d %d %d %d %d %d %d %s' % (
            self.pictures, int(picture.idr), picture.qp, stream_bytes, filler, units,
            delay, ' '.join(str(picture.regs[name]) for name in PICTURE_REGS)))
        self.lines += ['M %d %d %d %d %d %d %d %d %d' % m for m in macroblocks]
        self.pictures += 1

        # Move the ring write pointer past the picture
        if stream_bytes + units >= self.ring:
            self.failures.append('%s picture %d: %d bytes do not fit a ring of %d bytes'
                                 % (self.name, self.pictures - 1, stream_bytes + units, self.ring))
        self.pointer += stream_bytes + units
        if self.pointer >= self.ring:
            self.pointer -= self.ring
            self.wraps += 1

    def end_run(self, needs):
        stats = self.stats
        idr_qps = stats['idr_qps']
        floors = sum(1 for before, after in zip(idr_qps, idr_qps[1:]) if after == before - 1)
        reached = {'forced': stats['forced'] > 0, 'qp_max': stats['qp_max'] > 0,
                   'filler': stats['filler'] > 0, 'floor': floors > 0, 'pcm': stats['pcm'] > 0,
                   'shown': stats['shown'] >= 8}
        reached.update({need: stats[need] > 0
                        for need in REFRESH_NEEDS + RESTART_NEEDS + RING_NEEDS})
        reached.update({need: stats[need] > 0 for need in MAP_REFRESH_NEEDS + CONST_NEEDS
                        if need.startswith('map_') and need != 'map_range'})
        reached['map_range'] = {-51, 51} <= stats['map_offsets'] and len(stats['map_offsets']) > 60
        print('rc_vectors: run %s, PROFILE %d, %d forced skips, %d IDR macroblocks at QP_MAX, '
              '%d pictures with filler, %d I_PCM, %d levels past the QP clip, %d start levels '
              'within it, IDR picture QPs %s'
              % (self.name, self.profile, stats['forced'], stats['qp_max'], stats['filler'],
                 stats['pcm'], stats['clipped'], stats['shown'],
                 ' '.join(str(qp) for qp in idr_qps)))
        if any(stats['aims']):
            print('rc_vectors: run %s, aim above Mid by %s; %d macroblocks at QP_MAX by the guard '
                  'at Top, %d pictures at Top, %d at Mid, %d between, %d moved by a change, '
                  '%d back at Mid, %d restarted at Mid, %d QPs and %d picture steps set by the '
                  'aim, %d fillers up to it'
                  % (self.name, ' '.join(str(aim) for aim in stats['aims']), stats['top_guard'],
                     stats['aim_top'], stats['aim_mid'], stats['aim_inside'], stats['aim_moved'],
                     stats['aim_reset'], stats['restart_mid'], stats['aim_qp'],
                     stats['aim_step'], stats['aim_filler']))
        if self.map_seed is not None:
            print('rc_vectors: run %s, %d offsets from %d to %d; QP clipped at %d low and %d high '
                  'ends, S1 QP at %d and %d, %d offsets held at 0 by the guard, %d IDR '
                  'macroblocks at QP_MAX over their offset by High and %d by Top, %d QPs outside '
                  'QP_MIN and QP_MAX'
                  % (self.name, len(stats['map_offsets']), min(stats['map_offsets']),
                     max(stats['map_offsets']), stats['map_clip_low'], stats['map_clip_high'],
                     stats['map_s1_clip_low'], stats['map_s1_clip_high'], stats['map_guard'],
                     stats['map_forced_max'], stats['map_forced_top'],
                     stats['map_outside_limits']))
        if stats['floors']:
            print('rc_vectors: run %s, floor/stepped QP of the first P picture of each refresh '
                  'run %s; %d raised by the floor, %d with the floor below, %d IDR means rounded up'
                  % (self.name, ' '.join(stats['floors']), stats['floor_raised'],
                     stats['floor_below'], stats['floor_rounded']))
        missing = [need for need in needs if not reached[need]]
        if missing:
            self.failures.append('%s misses %s' % (self.name, ', '.join(missing)))


def cavlc_run(vectors, name, seed, plan, bins_port, regs=REGS, ring=RING_BYTES, needs=None,
              map_seed=None, cbr=True, ring_restart=False):
    """PROFILE 0 counts, with random bin counts on the bins port when bins_port is set"""
    rng = random.Random(seed)
    other = random.Random(seed + 1000)
    vectors.start_run(name, 0, COLS, ROWS, regs, ring, map_seed, cbr, ring_restart)
    for idr, scale, *changes in plan:
        if changes:
            vectors.change(changes[0])
        means = []

        def choose(picture, n, skip):
            if not means:
                means.append(picture_mean(vectors, scale))
            count = 0 if skip else min(3200, int(rng.uniform(0.2, 1.8) * means[0]))
            if bins_port:
                return count, other.randint(1, 4000), int(other.random() < 0.1), count
            return count, -1, 0, count

        picture, macroblocks = vectors.picture(idr, choose)

        # Size of the picture in the ring, a little above its counts for headers and start codes
        stream_bytes = (sum(m[1] for m in macroblocks) + 7) // 8 + 40 + 25 * idr
        vectors.end_picture(picture, macroblocks, stream_bytes, rng.choice(DELAYS))
    if needs is None:
        needs = ['forced', 'qp_max', 'filler', 'floor'] if not bins_port else ['forced']
    vectors.end_run(needs)


def stream_size(rng, macroblocks, idr):
    """Bytes of a CABAC picture at 0.65 to 0.88 bits per bin, with its headers and PCM samples"""
    bins = sum(m[2] for m in macroblocks if not m[3])
    pcm = sum(m[3] for m in macroblocks)
    return int(bins * rng.uniform(0.65, 0.88)) // 8 + PCM_STREAM_BYTES * pcm + 40 + 25 * idr


def cabac_run(vectors, name, profile, seed, cols, rows, regs, plan, ring, bins_range, needs,
              map_seed=None, ring_restart=False):
    """Random bin counts around the plan, some I_PCM, and CAVLC counts on the unused port"""
    rng = random.Random(seed)
    vectors.start_run(name, profile, cols, rows, regs, ring, map_seed, ring_restart=ring_restart)
    for idr, scale, *changes in plan:
        if changes:
            vectors.change(changes[0])
        means = []

        def choose(picture, n, skip):
            if not means:
                means.append(picture_mean(vectors, scale) * 8 / 7)
            mean_bins = means[0]
            bits = rng.randint(0, 3200)
            if skip:
                bins, pcm = SKIP_BINS, 0
            elif not isinstance(scale, tuple) and scale > 0 and rng.random() < 0.03:
                bins, pcm = PCM_BINS_I if idr else PCM_BINS_P, 1
            elif bins_range and rng.random() < 0.05:
                bins, pcm = rng.choice(bins_range), 0
            else:
                bins, pcm = min(BINS_MAX, max(1, int(rng.uniform(0.2, 1.8) * mean_bins))), 0
            return bits, bins, pcm, cabac_count(bins, pcm)

        picture, macroblocks = vectors.picture(idr, choose)
        vectors.end_picture(picture, macroblocks, stream_size(rng, macroblocks, idr),
                            rng.choice(DELAYS))
    vectors.end_run(needs)


def fine_run(vectors, name, profile, seed):
    """Counts steered to keep every level within 14 bits of Mid, so that the QP shows it

    Macroblock n sets the level of macroblock n+2, and the last two set the start level of the
    next picture, which takes the exact size of the picture before the previous one. An I_PCM
    macroblock throws the level far up, and the macroblocks after it count 0 from one bin each.
    """
    rng = random.Random(seed)
    regs = FINE_REGS
    total = FINE_COLS * FINE_ROWS
    vectors.start_run(name, profile, FINE_COLS, FINE_ROWS, regs, RING_BYTES)
    rate = vectors.rate
    for k, idr in enumerate(FINE_IDR):
        next_start = (regs['RC_CPB'] >> 1) + rng.randint(-11, 11)

        def choose(picture, n, skip):
            bits = rng.randint(0, 3200)
            if FINE_PCM.get(k) == n:
                bins, pcm = PCM_BINS_I if idr else PCM_BINS_P, 1
                return bits, bins, pcm, cabac_count(bins, pcm)
            spent = rate.sums[n]
            if n <= total - 3:
                plan = (rate.mb_target * (n + 1)) >> 4
                count = rate.mid + rng.randint(-14, 14) - (rate.start + spent - plan)
            else:
                # Split what the picture still needs between the last two macroblocks
                exact = rate.exact
                if k >= 1:
                    exact = pv_rate.clip32(exact + rate.sizes[k - 1] - rate.target)
                count = next_start - exact + rate.target - spent
                if n == total - 2:
                    count = rng.randint(0, max(0, count))
            bins = bins_for(rng, max(0, count))
            return bits, bins, 0, cabac_count(bins, 0)

        picture, macroblocks = vectors.picture(idr, choose)
        vectors.end_picture(picture, macroblocks, stream_size(rng, macroblocks, idr),
                            rng.choice(DELAYS))
    vectors.end_run(['pcm', 'shown'])


def main():
    out = sys.argv[1]
    vectors = Vectors()
    cavlc_run(vectors, 'cavlc', 7, PLAN, False)
    cavlc_run(vectors, 'cavlc_bins', 5, SHORT_PLAN, True)
    cabac_run(vectors, 'main', 1, 11, COLS, ROWS, REGS, PLAN, RING_BYTES, (),
              ['forced', 'qp_max', 'filler', 'floor', 'pcm'])
    high_regs = dict(REGS, MB_TARGET=16 * TARGET // 120, GAIN_SHIFT=11, QP_I=31, QP_P=26)
    cabac_run(vectors, 'high', 2, 13, 12, 10, high_regs, PLAN, RING_BYTES, (),
              ['forced', 'qp_max', 'filler', 'floor', 'pcm'])
    fine_run(vectors, 'main_fine', 1, 17)
    fine_run(vectors, 'high_fine', 2, 19)
    wide_bins = (BINS_MAX, BINS_MAX - 1, 40000, 57000)
    cabac_run(vectors, 'high_wide', 2, 23, COLS, ROWS, WIDE_REGS, WIDE_PLAN, WIDE_RING_BYTES,
              wide_bins, ['pcm'])
    cabac_run(vectors, 'main_top', 1, 29, COLS, ROWS, TOP_REGS, TOP_PLAN, WIDE_RING_BYTES,
              wide_bins, ['forced', 'qp_max'])

    # Refresh runs in every profile, each followed by a run that starts at a P picture
    cavlc_run(vectors, 'cavlc_refresh', 31, REFRESH_PLAN, False, REGS, WIDE_RING_BYTES,
              REFRESH_NEEDS)
    cavlc_run(vectors, 'cavlc_restart', 37, RESTART_PLAN, False, REGS, WIDE_RING_BYTES,
              RESTART_NEEDS)
    cabac_run(vectors, 'main_refresh', 1, 41, COLS, ROWS, REGS, REFRESH_PLAN, WIDE_RING_BYTES, (),
              REFRESH_NEEDS)
    cabac_run(vectors, 'main_restart', 1, 43, COLS, ROWS, REGS, RESTART_PLAN, WIDE_RING_BYTES,
              (), RESTART_NEEDS)
    cabac_run(vectors, 'high_refresh', 2, 47, 12, 10, high_regs, REFRESH_PLAN, WIDE_RING_BYTES,
              (), REFRESH_NEEDS)
    cabac_run(vectors, 'high_restart', 2, 53, 12, 10, high_regs, RESTART_PLAN, WIDE_RING_BYTES,
              (), RESTART_NEEDS)
    cabac_run(vectors, 'main_single', 1, 59, 1, 1, SINGLE_REGS, SINGLE_PLAN, WIDE_RING_BYTES,
              (), ['top_guard', 'floor_raised', 'floor_below'])

    # QP map runs, at constant bit rate around a constant-QP run
    cavlc_run(vectors, 'cavlc_map', 61, PLAN, False, REGS, WIDE_RING_BYTES,
              ['forced', 'qp_max', 'filler'] + MAP_CBR_NEEDS, map_seed=62)
    cavlc_run(vectors, 'const_map', 63, CONST_PLAN, True, CONST_REGS, WIDE_RING_BYTES,
              CONST_NEEDS, map_seed=64, cbr=False)
    cabac_run(vectors, 'main_refresh_map', 1, 65, COLS, ROWS, REGS, REFRESH_PLAN,
              WIDE_RING_BYTES, (), MAP_REFRESH_NEEDS, map_seed=66)

    # Ring runs, each after ENABLE is set again
    cavlc_run(vectors, 'cavlc_ring', 67, RING_PLAN, False, REGS, SMALL_RING_BYTES,
              RING_NEEDS + ['filler'], ring_restart=True)
    cabac_run(vectors, 'main_ring', 1, 71, COLS, ROWS, REGS, RING_PLAN, SMALL_RING_BYTES, (),
              RING_NEEDS, ring_restart=True)
    cavlc_run(vectors, 'cavlc_ring_wide', 73, RING_PLAN, False, REGS, RING_BYTES,
              RING_NEEDS + ['filler'], ring_restart=True)
    with open(os.path.join(out, 'rc_vectors.txt'), 'w') as f:
        f.write('\n'.join(vectors.lines) + '\n')
    print('rc_vectors: %d pictures in %d runs' % (
        vectors.pictures, sum(1 for line in vectors.lines if line.startswith('R'))))
    if vectors.failures:
        print('rc_vectors: the runs no longer reach every guard: %s' % '; '.join(vectors.failures))
        sys.exit(1)


if __name__ == '__main__':
    main()
