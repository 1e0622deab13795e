"""Per-macroblock QP and rate control"""

import numpy as np

from pv_bits import nal_unit

NAL_FILLER = 12


class QpPattern:
    """Model-only test hook: a seeded QP for every macroblock, used by S1 to S3 alike

    It has no register and the block cannot produce it. It exists to check mb_qp_delta, the
    QP prediction and deblocking across different QPs against a decoder.
    """

    def __init__(self, seed, low, high):
        self.rng = np.random.default_rng(seed)
        self.low = low
        self.high = high
        self.qps = None

    @classmethod
    def parse(cls, text):
        seed, low, high = (int(field) for field in text.split(':'))
        if not 0 <= low <= high <= 51:
            raise ValueError('QP pattern %s is outside 0 to 51' % text)
        return cls(seed, low, high)

    def start_picture(self, picture):
        count = picture.rows * picture.cols
        qps = self.rng.integers(self.low, self.high + 1, size=count)

        # Force the extremes next to each other so the wrap of mb_qp_delta is reached
        if count >= 4:
            qps[1:4] = (self.low, self.high, self.low)
        self.qps = [int(qp) for qp in qps]

    def macroblock_qp(self, picture, mb, offset=0):
        if offset:
            raise ValueError('a QP pattern run takes no QP map')
        return self.qps[mb], self.qps[mb]

    def forced_skip(self, picture, mb):
        return False

    def macroblock_coded(self, picture, mb, count):
        pass

    def end_picture(self, picture, stream):
        return b''


FILLER_MAX_BYTES = 4096
QP_STEP_NEAR = 1
QP_STEP_FAR = 2
FILLER_UNIT_BYTES = 1024
PCM_SAMPLE_BITS = 3072
CLIP32 = (1 << 32) - 1


def clip3(low, high, value):
    return max(low, min(high, value))


def clip32(value):
    return clip3(0, CLIP32, value)


MAP_OFFSET_MAX = 51
MAP_BYTE_RANGE = (-128, 127)


def map_offsets(qp_map, rows, cols):
    """Clamped QP offsets of a picture in raster order, from the signed bytes of its map"""
    if qp_map is None:
        return None
    values = np.asarray(qp_map)
    if values.shape != (rows, cols):
        raise ValueError('QP map of shape %s, the picture has %dx%d macroblocks'
                         % (values.shape, rows, cols))
    if values.size and (values.min() < MAP_BYTE_RANGE[0] or values.max() > MAP_BYTE_RANGE[1]):
        raise ValueError('QP map byte outside -128 to 127')
    return [clip3(-MAP_OFFSET_MAX, MAP_OFFSET_MAX, int(value)) for value in values.ravel()]


def constant_qp(picture_qp, offset):
    """QP of S1 to S3 in constant-QP mode with a map offset"""
    return clip3(0, 51, picture_qp + offset)


def filler_units(count):
    """Filler data NAL units of count 0xFF bytes, 1,024 to a unit"""
    stream = b''
    while count > 0:
        size = min(count, FILLER_UNIT_BYTES)
        stream += nal_unit(0, NAL_FILLER, b'\xff' * size + b'\x80')
        count -= size
    return stream


class RateControl:
    """Constant bit rate control of the Algorithm specification, one run of pictures

    Picture k starts from the level P(k), which takes the exact sizes of the pictures up to
    k-2 and the macroblock counts of picture k-1. It aims at Mid, or in a refresh run at the
    start level of the run's first P picture, held between Mid and Top.
    """

    def __init__(self):
        self.count = 0
        self.exact = None
        self.sizes = []
        self.estimates = []
        self.base_qp = None
        self.idr_qp = None
        self.pictures = []
        self.refresh_idr = None
        self.working = None
        self.idr_mean = None

    def start_picture(self, picture):
        regs = picture.regs
        self.regs = regs
        self.buffer = regs['RC_CPB']
        self.target = regs['RC_TARGET']
        self.mb_target = regs['MB_TARGET']
        self.shift = regs['GAIN_SHIFT']
        self.mid = self.buffer >> 1
        self.high = self.buffer - (self.buffer >> 3)
        self.low = self.buffer >> 3
        self.top = min(self.mid + self.target, (self.mid + self.high) >> 1)
        near = self.target >> 2
        far = 2 * self.target
        low_qp, high_qp = regs['QP_MIN'], regs['QP_MAX']

        # Level at picture start
        k = self.count
        if k == 0:
            self.exact = regs['RC_INIT']
            self.start = regs['RC_INIT']
        else:
            if k >= 2:
                self.exact = clip32(self.exact + self.sizes[k - 2] - self.target)
            self.start = clip32(self.exact + self.estimates[k - 1] - self.target)

        # Follow the refresh run, which begins at an IDR picture coded with REFRESH_EN set
        self.refresh = bool(regs['REFRESH_EN'])
        first_p = False
        if picture.idr:
            self.refresh_idr = k if self.refresh else None
            self.working = None
        elif not self.refresh:
            self.refresh_idr = None
            self.working = None
        elif self.refresh_idr is not None and k == self.refresh_idr + 1:
            first_p = True
            self.working = self.start

        # Aim at the working level of the run with the present Mid and Top, else at Mid
        if self.working is None:
            self.aim = self.mid
        else:
            self.aim = clip3(self.mid, self.top, self.working)
        self.fill = max(self.low, self.aim - (self.target >> 1))

        # Picture QP, one or two steps by the distance of the level from the aim
        if k == 0:
            self.base_qp = clip3(low_qp, high_qp, regs['QP_P'])
        else:
            if self.start > self.aim + far:
                step = QP_STEP_FAR
            elif self.start > self.aim + near:
                step = QP_STEP_NEAR
            elif self.start < self.aim - far:
                step = -QP_STEP_FAR
            elif self.start < self.aim - near:
                step = -QP_STEP_NEAR
            else:
                step = 0
            self.base_qp = clip3(low_qp, high_qp, self.base_qp + step)

            # Start the first P picture of a refresh run near the QP of its IDR picture
            if first_p:
                floor = self.idr_mean - regs['QP_I'] + regs['QP_P']
                self.base_qp = clip3(low_qp, high_qp, max(self.base_qp, floor))

        # Hold a later IDR picture of the run at most one below the previous one
        if picture.idr:
            qp = self.base_qp + regs['QP_I'] - regs['QP_P']
            if self.idr_qp is not None:
                qp = max(qp, self.idr_qp - 1)
            self.picture_qp = clip3(low_qp, high_qp, qp)
            self.idr_qp = self.picture_qp
        else:
            self.picture_qp = self.base_qp
        picture.qp = self.picture_qp
        self.idr = picture.idr
        self.counts = []
        self.sums = [0]
        self.qps = []
        self.forced_max = []
        self.filler = 0
        self.pictures.append({'k': k, 'start': self.start, 'exact': self.exact,
                              'aim': self.aim, 'base_qp': self.base_qp, 'qp': self.picture_qp})

    def level(self, n):
        """v(n), from the counts of macroblocks 0 to n-2"""
        spent = self.sums[n - 1] if n >= 2 else 0
        return self.start + spent - ((self.mb_target * max(0, n - 1)) >> 4)

    def qp_of(self, n):
        """Base QP of macroblock n and whether the guard of an IDR picture forced QP_MAX"""
        regs = self.regs
        level = self.level(n)

        # Guard an IDR picture at High, or at Top when it begins a refresh run
        if self.idr and (level >= self.high or (self.refresh and level >= self.top)):
            return regs['QP_MAX'], True
        offset = clip3(-12, 12, (level - self.aim) >> self.shift)
        return clip3(regs['QP_MIN'], regs['QP_MAX'], self.picture_qp + offset), False

    def macroblock_qp(self, picture, n, offset=0):
        """Final QP of macroblock n and the QP that S1 and S2 used, with its map offset

        The base QP stays the rate controller's own, so the S1 history and the IDR mean never
        see the map.
        """
        while len(self.qps) <= n:
            qp, forced = self.qp_of(len(self.qps))
            self.qps.append(qp)
            self.forced_max.append(forced)
        low, high = self.regs['QP_MIN'], self.regs['QP_MAX']
        search_base = self.qps[n - 2] if n >= 2 else self.picture_qp
        if not offset:
            return self.qps[n], search_base
        search = clip3(low, high, search_base + offset)
        if self.forced_max[n]:
            return self.qps[n], search

        # Hold a negative offset at 0 at or above High, where the bucket is near overflow
        if offset < 0 and self.level(n) >= self.high:
            offset = 0
        return clip3(low, high, self.qps[n] + offset), search

    def forced_skip(self, picture, n):
        if self.idr:
            return False
        guard = self.start if n == 0 else self.level(n - 1)
        return guard >= self.high

    def macroblock_coded(self, picture, n, count):
        if n != len(self.counts):
            raise ValueError('macroblock %d counted out of order' % n)
        self.counts.append(count)
        self.sums.append(self.sums[-1] + count)

    def end_picture(self, picture, stream):
        coded = self.sums[-1]
        end_level = self.start + coded - self.target
        if end_level < self.fill:
            self.filler = min(FILLER_MAX_BYTES, (self.fill - end_level + 7) >> 3)
        filler = filler_units(self.filler)
        self.estimates.append(coded + 8 * self.filler)
        self.sizes.append(8 * (len(stream) + len(filler)))
        self.pictures[-1].update(coded=coded, filler=self.filler, bits=self.sizes[-1],
                                 counts=list(self.counts))
        if self.idr and self.refresh:
            self.idr_mean = (sum(self.qps) + (len(self.qps) >> 1)) // len(self.qps)
        self.count += 1
        return filler
