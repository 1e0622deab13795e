"""Rolling intra refresh"""

INTER_KINDS = ('P_SKIP', 'P_16X16', 'P_16X8', 'P_8X16', 'P_8X8')
COLUMN, REFRESHED, ORDINARY = 'column', 'refreshed', 'ordinary'

# Search range below which a reference one column away is not usable
NEAR_SEARCH_X = 13
I4_UPPER_RIGHT_BLOCK = 3
I4_UPPER_RIGHT_MODES = (3, 7)


def intra_neighbour(rec, constrained):
    """A neighbour record as intra prediction sees it

    With constrained_intra_pred_flag 1 an inter macroblock gives no samples and counts as not
    available for predIntra4x4PredMode (clauses 8.3.1.1, 8.3.1.2, 8.3.3 and 8.3.4).
    """
    if rec is None or (constrained and rec['kind'] in INTER_KINDS):
        return None
    return rec


def column_of(previous, width, cols):
    """Refresh column [s, e) of a P picture from the column of the previous coded picture

    previous is None when the previous coded picture is an IDR picture.
    """
    start = 0 if previous is None or previous[1] >= cols else previous[1]
    return start, min(start + width, cols)


def search_limit(area_end, col):
    """VMAX of a reference for the refreshed macroblock at col, in whole samples"""
    return 16 * (area_end - col) - 23


def vector_limit(area_end, col):
    """XMAX of a reference for the refreshed macroblock at col, in quarter samples"""
    return 64 * (area_end - col) - 88


def usable(area_end, col, search_x):
    distance = area_end - col
    return distance >= 2 or (distance == 1 and search_x >= NEAR_SEARCH_X)


class PictureRefresh:
    """Refresh column and reference areas of one picture, None fields without refresh"""

    def __init__(self, encoder, idr, active_refs):
        regs = encoder.regs
        self.enabled = bool(regs['REFRESH_EN'])
        self.cols = regs['MB_COLS']
        self.search_x = regs['SEARCH_X']
        self.active_refs = active_refs
        self.column = None
        self.areas = []
        self.restart = False
        if not self.enabled or idr:
            return
        previous = encoder.refresh_previous
        self.column = column_of(previous, regs['REFRESH_COLS'], self.cols)
        if self.column[0] > 0:
            self.areas = [self.column[0], previous[0]][:active_refs]

        # Keep reference 1 out of the first picture after a completed sweep
        self.restart = previous is not None and previous[1] >= self.cols

    def role(self, col):
        if self.column is None:
            return ORDINARY
        start, end = self.column
        if start <= col < end:
            return COLUMN
        return REFRESHED if col < start else ORDINARY

    def macroblock(self, col):
        """What S1 and S2 may use for the macroblock at col

        blocked means no inter candidate. usable counts the references from 0 that the
        choice may take, search_limits and skip_limit are None where nothing is limited.
        """
        role = self.role(col)
        out = {'role': role, 'blocked': role == COLUMN, 'usable': self.active_refs,
               'search_limits': [None] * self.active_refs, 'vector_limits': [None] * self.active_refs,
               'skip_limit': None}
        if self.restart:
            out['usable'] = min(1, self.active_refs)
        if role != REFRESHED:
            return out
        good = [usable(end, col, self.search_x) for end in self.areas]
        out['usable'] = good.index(False) if False in good else len(good)
        out['blocked'] = out['usable'] == 0
        for ref, end in enumerate(self.areas[:out['usable']]):
            out['search_limits'][ref] = search_limit(end, col)
            out['vector_limits'][ref] = vector_limit(end, col)
        out['skip_limit'] = out['vector_limits'][0]
        return out

    def skip_allowed(self, limits, skip_mv):
        if limits['blocked']:
            return False
        return limits['skip_limit'] is None or skip_mv[0] <= limits['skip_limit']

    def column_edge(self, col):
        """True for a macroblock of the column's last column when the column ends before the
        right edge, whose upper-right macroblock lies outside the refreshed area"""
        return self.column is not None and self.column[1] < self.cols and col == self.column[1] - 1

    def trace(self, col):
        if self.column is None:
            return None
        limits = self.macroblock(col)
        return {'start': self.column[0], 'end': self.column[1], 'role': limits['role'],
                'restart': self.restart, 'areas': list(self.areas), 'usable': limits['usable'],
                'search_limits': limits['search_limits'], 'vector_limits': limits['vector_limits']}


def end_picture(encoder, picture):
    """Keep the column of a coded picture for the next one"""
    encoder.refresh_previous = picture.refresh.column
