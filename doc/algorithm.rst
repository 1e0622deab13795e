Algorithm specification
=======================

This page fixes every decision of Paisley-VENC that changes the bitstream: the
search, every cost and tie-break, the mode choices, quantization and the syntax
the block writes. A bit-exact reference model can be written from it alone.
Where a step follows the H.264 standard (ITU-T Rec. H.264), the clause is
named and the standard's text applies unchanged. It covers the features of the
current release: Baseline with CAVLC, Main and High with CABAC,
Intra16x16, Intra 4x4, Intra 8x8 and chroma intra, P_Skip and every P
partition down to 4x4 with quarter-sample vectors on one or two references,
the 8x8 transform, I_PCM fallback, deblocking, constant QP, constant bit rate,
the QP map, rolling intra refresh and, with CABAC, the I_PCM escape on coder
backlog.

Notation
--------

``Clip3(a, b, x)`` limits ``x`` to ``[a, b]``. ``>>`` is an arithmetic shift
(floor for negative values). ``median(a, b, c)`` is ``a + b + c - min - max``.
``SAD`` sums absolute differences of samples. ``W`` and ``H`` are the coded
luma size in samples (16 times the macroblock counts), so cropping never
changes prediction. ``R(x, y)`` is a reference picture sample with both
coordinates clamped into ``[0, W-1]`` and ``[0, H-1]``. ``S(x, y)`` is a source
sample of the current macroblock, ``0 <= x, y < 16``. Source samples beyond the
visible (cropped) picture repeat the last visible column, then the last
visible line.

``B(v)`` is the length in bits of the signed Exp-Golomb code of ``v``:
``k = 2|v| - (v > 0)``, ``B(v) = 2 * floor(log2(k + 1)) + 1``.

The motion cost factor is ``L = LAMBDA[QP]`` with this table for QP 0 to 51
(from ``round(sqrt(0.85 * 2^((QP - 12) / 3)))``)::

   0  0  0  0  0  0  0  1  1  1  1  1  1  1  1  1  1  2  2  2
   2  3  3  3  4  4  5  5  6  7  7  8  9 10 12 13 15 17 19 21
  23 26 30 33 37 42 47 53 59 66 74 83

In constant-QP mode every macroblock of a picture has QP_I (IDR pictures) or
QP_P (P pictures). With RC_CBR set, the QP of each macroblock comes from the
rate control below. In a picture with a QP map, the offset of each macroblock
moves its QP. S1 and S2 of macroblock ``n`` use ``L = LAMBDA[Qs(n)]`` and S3
uses ``L = LAMBDA[QP(n)]``, with both QPs given under "QP map" in the Rate
control section.

Pictures, slices and references
-------------------------------

A picture is coded IDR, with I slices only, when any of these holds: it is the
first picture after ENABLE is set; the count of pictures since the last IDR
equals a non-zero IDR_PERIOD and REFRESH_EN is clear; its descriptor has
FORCE_IDR set; a field carried in the SPS or PPS differs from the previous
picture (picture size, cropping, profile, level, 8x8 transform, chroma QP
offset, REFRESH_EN); or the previous picture ended with an error. Every other picture is a P picture with P slices.

``frame_num`` is 0 at an IDR and increases by one per picture modulo 16.
``idr_pic_id`` increases by one per IDR picture modulo 65,536, from 0 after
reset, and on across ENABLE. Two consecutive IDR pictures therefore differ in
it, as ITU-T Rec. H.264 clause 7.4.3 requires. Every picture is a reference
(nal_ref_idc 3). A P picture uses ``min(NUM_REFS, pictures coded since the
IDR)`` active references: reference 0 is the previous picture and reference 1
the one before.

A picture is divided into slices of SLICE_ROWS macroblock rows (0 means one
slice), the last slice taking the rows that remain. A macroblock's upper
neighbours are available only when they lie in the same slice, and its left
neighbour whenever it is not in column 0.

Decimated pictures
------------------

The decimated reference ``D(x, y)``, for ``0 <= x < W/2`` and ``0 <= y < H/2``,
is ``(P(2x, 2y) + P(2x+1, 2y) + P(2x, 2y+1) + P(2x+1, 2y+1) + 2) >> 2``
over the reference picture ``P``. It is read with both coordinates clamped into
its own range. The decimated source block ``Sd(x, y)``, ``0 <= x, y < 8``, is
formed from ``S`` in the same way.

Modified motion-vector predictor
--------------------------------

For each reference ``r`` the predictor ``mvp_r`` in quarter samples is the
component-wise median of three vectors taken from the final records of the
upper-left (D), upper (B) and upper-right (C) macroblocks: the bottom-right 4x4
block of D, and the bottom-left 4x4 block of B and of C. A neighbour gives its
vector when it is available, is an inter macroblock (P_Skip included) and that
block's reference index equals ``r``. Otherwise it gives (0, 0). The same
``mvp_r`` serves all 41 partitions.

Integer search
--------------

The search runs on each active reference. ``SX`` and ``SY`` are the
SEARCH_X and SEARCH_Y fields (4 to 93 and 4 to 45). For the macroblock at
column ``c`` and row ``m``:

Coarse search. Every decimated offset ``(dx, dy)`` with ``|dx| <= SX >> 1`` and
``|dy| <= SY >> 1`` is given the cost
``sum over x, y < 8 of |Sd(x, y) - D(8c + dx + x, 8m + dy + y)|``. Candidates
are ranked by the unsigned key ``{cost, dy + 22, dx + 46}`` and the two
smallest keys give the centers ``(2dx, 2dy)`` of the first and second coarse
point.

Fine search. The third center is ``((mvp_r.x + 2) >> 2, (mvp_r.y + 2) >> 2)``.
Each center is clamped to ``[-SX+3, SX-3]`` by ``[-SY+3, SY-3]``. For center
``k`` (0 first coarse, 1 second coarse, 2 predictor) and every ``(i, j)`` in
``[-3, 3]`` squared, the vector is ``v = (cx_k + i, cy_k + j)`` in whole
samples. For each partition ``p`` of the 41 (order in the microarchitecture
page) with top-left corner ``(px, py)`` and size ``w`` by ``h``:

``cost_p(v) = SAD_p(v) + L * (B(4 v.x - mvp_r.x) + B(4 v.y - mvp_r.y))``

where ``SAD_p(v)`` sums ``|S(px+x, py+y) - R(16c + px + x + v.x, 16m + py + y + v.y)|``
over the partition. The result of partition ``p`` is the vector with the
smallest unsigned key ``{cost, k, j + 3, i + 3}``.

Fractional refinement (S2)
--------------------------

S2 refines the integer result of every partition ``p`` of the 41 on every
active reference ``r``. ``v`` is the partition's integer vector from the search
above and ``mvp_r`` the modified predictor, both as S1 passed them.

``P_c(x, y)`` is the luma prediction sample at quarter-sample vector ``c`` for
the sample at ``(x, y)`` of the current macroblock. It is formed by the
standard's luma sample interpolation (clause 8.4.2.2.1) from the reference
picture with every integer sample read through ``R``, so coordinates are
clamped into the picture.

``SATD4`` of a 4x4 difference block ``X`` is ``(sum of |T(i, j)|) >> 1`` with
``T = H X H`` and ``H = [[1,1,1,1],[1,1,-1,-1],[1,-1,-1,1],[1,-1,1,-1]]``.
``SATD_p(c)`` sums ``SATD4`` of ``S - P_c`` over the 4x4 blocks of partition
``p``. The refinement cost of a candidate is

``J_p(c) = SATD_p(c) + L * (B(c.x - mvp_r.x) + B(c.y - mvp_r.y))``

Half-sample step. The nine candidates are ``c = 4 v + (2 i, 2 j)`` for ``i``
and ``j`` in ``[-1, 1]``, numbered ``k = 3 (j + 1) + (i + 1)``. The best ``h``
has the smallest unsigned key ``{J_p(c), k}``.

Quarter-sample step. The nine candidates are ``c = h + (i, j)`` for ``i`` and
``j`` in ``[-1, 1]``, numbered in the same way. The best one, with the smallest
key ``{J_p(c), k}``, is the partition's vector ``f_{p,r}`` and its cost is
``J_{p,r}``. Every candidate lies within 0.75 samples of an integer vector of
the search range, so the window always holds its support.

Inter mode choice (S2)
----------------------

``R2`` is 1 when two references are active and 0 otherwise. Every ref_idx_l0
that a mode codes adds ``L * R2``. mb_type and sub_mb_type add ``L`` times the
length of their ue(v) code: 1 bit for P_L0_16x16 and sub-type 8x8, 3 bits for
P_L0_L0_16x8, P_L0_L0_8x16, P_8x8 and the sub-types 8x4, 4x8 and 4x4. Wherever
a reference is chosen below, the smaller cost wins and reference 0 wins a tie.

.. list-table::
   :header-rows: 1

   * - Mode
     - Cost
   * - P_L0_16x16
     - ``min_r J_{0,r} + L * (1 + R2)``
   * - P_L0_L0_16x8
     - ``min_r J_{1,r} + min_r J_{2,r} + L * (3 + 2 R2)``, each half with its
       own reference
   * - P_L0_L0_8x16
     - ``min_r J_{3,r} + min_r J_{4,r} + L * (3 + 2 R2)``
   * - P_8x8
     - ``sum over the quadrants q of Q_q + L * (3 + 4 R2)``

For quadrant ``q`` (0 to 3 in raster order) and reference ``r`` the sub-type
costs are ``J_{5+q,r} + L`` (8x8), ``J_{9+2q,r} + J_{10+2q,r} + 3 L`` (8x4),
``J_{17+2q,r} + J_{18+2q,r} + 3 L`` (4x8) and the sum of ``J_{p,r}`` over the
four 4x4 partitions of the quadrant ``+ 3 L`` (4x4). For each reference the
sub-type with the smallest cost is taken, the earlier in the order 8x8, 8x4,
4x8, 4x4 on a tie. Then the reference is chosen, and ``Q_q`` is the cost of
the pair. All partitions of one quadrant share its reference.

The best mode has the smallest cost, the earlier in the table on a tie. Every
4x4 block of a partition carries the partition's vector ``f_{p,r}``.

Motion vector limit. When LEVEL_IDC is 30 the limit ``M`` is 32 motion vectors
per two consecutive macroblocks, when it is 31 or more ``M`` is 16, and below
30 there is no limit (Annex A, MaxMvsPer2Mb). A mode's vector count is 1 for
P_L0_16x16 and P_Skip, 2 for the two-partition modes, and for P_8x8 the sum
over its quadrants of 1 (8x8), 2 (8x4 and 4x8) or 4 (4x4). S2 keeps the count
of the previous macroblock of the picture in decoding order as S2 chose it (0
for intra, which S2 never chooses, and at the first macroblock of a picture).
A macroblock for which S2 reports no inter candidate counts 0, and the P_Skip
test of the next macroblock takes it as an intra neighbour.
The budget of a macroblock is ``M`` minus that count. When the best P_8x8
exceeds the budget, every quadrant of P_8x8 takes sub-type 8x8 with its best
reference for that sub-type, and its cost is recomputed. Modes whose count
still exceeds the budget are left out of the choice. When the budget is 0 no
inter mode is left, S2 reports no inter candidate and S3 codes the macroblock
intra. S3 only ever lowers a macroblock's count, so the limit holds for the
coded stream.

P_Skip. The skip vector ``mv_skip`` follows the standard (clause 8.4.1.1 with
the 16x16 luma prediction of clause 8.4.1.3) on reference 0. S2 takes the left
neighbour as S2 itself chose it and the upper neighbours from final records.
``SATD_skip`` is the 16x16 SATD of the source against ``P_{mv_skip}`` of
reference 0. S2 chooses P_Skip when the budget allows one vector,
``SATD_skip <= J_best`` and ``SATD_skip <= 256 + 64 * L``, where ``J_best``
is the cost of the best mode (the skip test compares against 262,143 when no
mode is left).

The inter cost passed to S3 is ``SATD_skip`` for P_Skip and ``J_best``
otherwise, limited to 262,143. With no inter candidate it is 262,143.

Luma prediction of every 4x4 block is ``P_c`` of its partition's vector on its
partition's reference. Chroma prediction of each 2x2 chroma block follows the
standard's eighth-sample interpolation (clause 8.4.2.2.2) with the vector and
reference of the 4x4 luma block at the same position.

Intra choice (S3)
-----------------

Intra16x16 prediction follows the standard (clause 8.3.3) on unfiltered
reconstructed neighbours, with constrained_intra_pred_flag 0 when REFRESH_EN
is clear (see "Constrained intra prediction" otherwise). Each available
mode (0 vertical needs the upper neighbour, 1 horizontal the left, 2 DC always,
3 plane the upper, left and upper-left) is given the 16x16 SAD against the
source. The smallest wins, the lower mode number on a tie. ``SAD_I16`` is the
SAD of the winning mode and ``J_I16 = SAD_I16 + 8 * L``.

Chroma intra prediction follows clause 8.3.4. Each available mode (0 DC, 1
horizontal, 2 vertical, 3 plane, with the same availability rules) is given the
sum of the Cb and Cr SADs. The smallest wins, the lower mode number on a tie.
The chroma mode is chosen for every intra macroblock, whichever luma
prediction it takes.

Intra 4x4 prediction
~~~~~~~~~~~~~~~~~~~~

The 16 luma 4x4 blocks are visited in the standard's decoding order
(luma4x4BlkIdx 0 to 15, raster order of the 8x8 blocks and raster order of the
4x4 blocks inside each). Each block is predicted by clause 8.3.1.2 from
unfiltered reconstructed samples. Inside the macroblock these are the
reconstruction of the blocks already visited, coded as described under
"Intra 4x4 residual" below, so the choice of every block depends on the
blocks before it. Outside the macroblock they are the final reconstruction of
the neighbour macroblocks, whatever their kind.

A neighbour sample is available when its macroblock is available by the
slice rules above and, inside the current macroblock, when its block comes
earlier in decoding order. The upper-left macroblock is available when the
upper and left ones are. The upper-right macroblock is available when the
upper one is and the current macroblock is not in the last column. The
samples to the upper right (``p[4..7, -1]``) are therefore unavailable for
luma4x4BlkIdx 3, 7, 11, 13 and 15, because they lie in a block not yet coded
or in the macroblock to the right, and for luma4x4BlkIdx 5 when the
upper-right macroblock is unavailable. As the standard requires, unavailable
upper-right samples are replaced by ``p[3, -1]`` when the upper samples are
available.

A mode is tried only when the samples it needs are available:

.. list-table::
   :header-rows: 1

   * - Mode
     - Needs
   * - 0 vertical, 3 diagonal down left, 7 vertical left
     - upper samples
   * - 1 horizontal, 8 horizontal up
     - left samples
   * - 2 DC
     - nothing (128 with neither side)
   * - 4 diagonal down right, 5 vertical right, 6 horizontal down
     - upper, left and upper-left samples

``predIntra4x4PredMode`` of a block follows clause 8.3.1.1 with
constrained_intra_pred_flag 0 when REFRESH_EN is clear. Its left and upper neighbour blocks A and B
inside the macroblock give the mode already chosen for them. A neighbour block
in another macroblock gives the mode that macroblock coded when it is I_NxN
(for an Intra 8x8 macroblock, the mode of the 8x8 block that holds it), and 2
when it is I_16x16, I_PCM, P_Skip or any other inter macroblock. When A
or B is unavailable the predicted mode is 2, otherwise it is the smaller of
the two.

Each tried mode ``m`` of a block is given the cost

``J_b(m) = SAD_b(m) + L * (m == predIntra4x4PredMode ? 1 : 4)``

where ``SAD_b(m)`` is the 4x4 SAD of the source against the prediction. The
smallest cost wins, the lower mode number on a tie. The macroblock cost is

``J_I4 = sum over the 16 blocks of J_b(best mode) + 24 * L``

Intra 4x4 residual
~~~~~~~~~~~~~~~~~~

The residual of each block against its chosen prediction is transformed and
quantized as under "Transform and quantization" below, all 16 coefficients
with the ordinary ``MF``, ``f`` from DEADZONE.INTRA and the luma QP, and
clipped in the same way. The reconstruction of the block (clauses 8.5.6 and
8.5.12, the DC coefficient scaled with the other coefficients) is the
neighbour of the blocks that follow. A luma bit of coded_block_pattern is set
when one of the four blocks of its 8x8 block holds a non-zero level. The
levels of a block inside an 8x8 block whose bit is clear are all zero, so
this matches the reconstruction the 4x4 loop used.

Intra 8x8 prediction
~~~~~~~~~~~~~~~~~~~~

Intra 8x8 is tried only when PROFILE is 2 and TRANSFORM_8X8 is set, and then
for every intra candidate, next to Intra16x16 and Intra 4x4. The four luma 8x8
blocks are visited in raster order (luma8x8BlkIdx 0 to 3). Each block is
predicted by clause 8.3.2.2 from reconstructed samples. Inside the macroblock
these are the reconstruction of the 8x8 blocks already visited, coded as
described under "Intra 8x8 residual" below. Outside the macroblock they are
the final reconstruction of the neighbour macroblocks, before deblocking,
whatever their kind. The Intra 4x4 loop and the Intra 8x8 loop keep their own
reconstruction, so neither sees the blocks of the other.

Neighbour samples are available by the macroblock rules of Intra 4x4. Inside
the macroblock a sample is available when its 8x8 block comes earlier in
decoding order. For each block this gives:

.. list-table::
   :header-rows: 1

   * - luma8x8BlkIdx
     - ``p[-1, -1]``
     - ``p[0..7, -1]``
     - ``p[8..15, -1]``
     - ``p[-1, 0..7]``
   * - 0
     - upper-left macroblock
     - upper macroblock
     - upper macroblock
     - left macroblock
   * - 1
     - upper macroblock
     - upper macroblock
     - upper-right macroblock
     - block 0
   * - 2
     - left macroblock
     - block 0
     - block 1
     - left macroblock
   * - 3
     - block 0
     - block 1
     - never available
     - block 2

As the standard requires, unavailable samples ``p[8..15, -1]`` are replaced
by ``p[7, -1]`` when the upper samples are available. The samples are then
filtered by the reference sample filtering process of clause 8.3.2.2.1, which
uses ``p[-1, -1]`` only when it is available, and every mode predicts from the
filtered samples ``p'``.

A mode is tried only when the samples it needs are available, by the same
table as Intra 4x4 (0, 3 and 7 need the upper samples, 1 and 8 the left
samples, 4, 5 and 6 the upper, left and upper-left samples, and 2 DC is always
tried, 128 with neither side).

``predIntra8x8PredMode`` of a block follows clause 8.3.2.1 with
constrained_intra_pred_flag 0 when REFRESH_EN is clear. Its neighbour blocks A (left) and B (upper)
inside the macroblock give the mode already chosen for them. A neighbour in
another macroblock gives:

- for an Intra 8x8 macroblock, the mode of its 8x8 block next to the current
  block,
- for an Intra 4x4 macroblock, the mode of a 4x4 block of the neighbouring
  8x8 block, luma4x4BlkIdx ``4 * luma8x8BlkIdxA + 1`` for A and
  ``4 * luma8x8BlkIdxB + 2`` for B (the upper-right 4x4 block of the left
  neighbour and the lower-left 4x4 block of the upper neighbour),
- 2 for I_16x16, I_PCM, P_Skip and every other inter macroblock.

In both cases this is the mode of the 4x4 block to the left of, or above, the
upper-left 4x4 block of the current 8x8 block, reading an Intra 8x8
macroblock as four 4x4 blocks per 8x8 block with the mode of their 8x8 block.
When A or B is unavailable the predicted mode is 2, otherwise it is the
smaller of the two.

Each tried mode ``m`` of block ``b`` is given the cost

``J8_b(m) = SAD8_b(m) + L * (m == predIntra8x8PredMode ? 1 : 4)``

where ``SAD8_b(m)`` is the 8x8 SAD of the source against the prediction and
``L`` is the same ``LAMBDA[QP(n)]`` as for Intra 4x4. The factor counts the
bits of prev_intra8x8_pred_mode_flag and rem_intra8x8_pred_mode. The
smallest cost wins, the lower mode number on a tie. The macroblock cost is

``J_I8 = sum over the 4 blocks of J8_b(best mode) + 6 * L``

With REFRESH_EN set, Intra 8x8 follows clause 8.3.2 with
constrained_intra_pred_flag 1 and the macroblock availability of
"Constrained intra prediction". The upper-left sample of luma8x8BlkIdx 0
comes from the upper-left macroblock D, so its modes 4, 5 and 6 need D, and
its reference filter uses ``p[-1, -1]`` only when D is available. The
upper-right samples of luma8x8BlkIdx 1 come from the upper-right macroblock C
and are replaced by ``p[7, -1]`` when C is unavailable. When the macroblock
holding neighbour block A or B is inter, the predicted mode is 2.

In the column-edge macroblocks of that section, when C is available, the
reference filter carries a sample of C into ``p'[7, -1]``, which modes 0, 2,
3, 4, 5 and 7 of luma8x8BlkIdx 1 read. That block then tries only modes 1,
6 and 8, and DC is not tried. When C is unavailable the substitution applies
and every mode is tried as usual. No other block reads C.

Intra 8x8 residual
~~~~~~~~~~~~~~~~~~

The residual of each 8x8 block against its chosen prediction is transformed,
quantized with DEADZONE.INTRA and the luma QP, clipped and reconstructed as
described under "8x8 transform". The reconstruction of the block is the
neighbour of the blocks that follow, and it equals the reconstruction of the
final coding of the macroblock. An Intra 8x8 macroblock is coded I_NxN with
transform_size_8x8_flag 1.

Choice between intra and inter
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The luma prediction of an intra macroblock is Intra 4x4 (mb_type I_NxN)
when ``J_I4 < J_I16`` and Intra16x16 otherwise, so Intra16x16 wins a tie. The
intra cost is ``J_intra = min(J_I4, J_I16)``.

When Intra 8x8 is tried, the family with the smallest of ``J_I16``, ``J_I4``
and ``J_I8`` is taken, and a tie goes to the first in the order Intra16x16,
Intra 4x4, Intra 8x8. That is, Intra16x16 is taken when
``J_I16 <= min(J_I4, J_I8)``, otherwise Intra 4x4 when ``J_I4 <= J_I8``, and
Intra 8x8 otherwise. The intra cost is then ``J_intra = min(J_I16, J_I4,
J_I8)``. All three families are evaluated for every macroblock, so the choice
never depends on timing.

I pictures code every macroblock intra with this choice. In a P picture the
macroblock is coded intra when ``J_intra`` is below the S2 inter cost, and
inter otherwise.

All costs are non-negative integers. ``J_I4`` and ``J_I8`` are below 2^17 and every
comparison is exact. The I_PCM fallback below is applied after this choice,
to the levels of the prediction chosen.

Skip repair and skip promotion (S3)
-----------------------------------

S3 derives the exact ``mv_skip`` again from the final record of the left
neighbour. When S2 chose P_Skip and the macroblock stays inter:

- if the exact vector equals the one S2 used, the macroblock is P_Skip;
- otherwise it is coded P_L0_16x16 on reference 0 with the vector S2 used
  and coded_block_pattern 0. No residual is coded.

When S2 chose P_L0_16x16 on reference 0 with the exact ``mv_skip`` and every
level of the macroblock quantizes to 0, it is coded P_Skip. Both rules leave the
reconstruction unchanged.

Transform and quantization
--------------------------

The residual is source minus prediction. Each 4x4 block is transformed with the
standard's forward core transform ``W = Cf X Cf^T``,
``Cf = [[1,1,1,1],[2,1,-1,-2],[1,-1,-1,1],[1,-2,2,-1]]``.

With ``qbits = 15 + QP / 6`` (integer division) and the multiplier ``MF`` of
the table below, a coefficient is quantized as
``level = sign(W) * ((|W| * MF + f) >> qbits)``,
``f = (DZ << qbits) >> 10``. ``DZ`` is DEADZONE.INTRA for intra macroblocks
and DEADZONE.INTER for inter macroblocks.

.. list-table:: MF by QP mod 6 and position
   :header-rows: 1

   * - QP mod 6
     - both indices even
     - both odd
     - other
   * - 0
     - 13107
     - 5243
     - 8066
   * - 1
     - 11916
     - 4660
     - 7490
   * - 2
     - 10082
     - 4194
     - 6554
   * - 3
     - 9362
     - 3647
     - 5825
   * - 4
     - 8192
     - 3355
     - 5243
   * - 5
     - 7282
     - 2893
     - 4559

Intra16x16 luma: the 16 DC coefficients form a 4x4 array ``WD``, which is
transformed as ``YD = (H WD H) >> 1`` with
``H = [[1,1,1,1],[1,1,-1,-1],[1,-1,-1,1],[1,-1,1,-1]]``, and quantized as
``sign(YD) * ((|YD| * MF0 + 2f) >> (qbits + 1))`` where ``MF0`` is the
even-even multiplier. The AC coefficients are quantized as above.

Chroma: ``QPc`` follows the standard's table from
``Clip3(0, 51, QP + CHROMA_QP_OFFSET)``, and ``qbits`` and ``f`` are computed
with ``QPc``. The four DC coefficients of each component form a 2x2 array
``c``, transformed as ``[[1,1],[1,-1]] c [[1,1],[1,-1]]`` and quantized with
``MF0``, ``2f`` and ``qbits + 1``. AC coefficients are quantized as above.

Every level is clipped to ``[-2063, 2063]``, which CAVLC can always code.
coded_block_pattern follows the levels: a luma bit is set when its 8x8 block
holds a non-zero level (for Intra16x16, 15 when any AC level is non-zero, else
0), and chroma is 2 when any chroma AC level is non-zero, else 1 when any
chroma DC level is non-zero, else 0.

Reconstruction scales and inverse-transforms the levels exactly as the
standard's decoding process does (clauses 8.5.6 to 8.5.14), so it equals a
decoder's output.

8x8 transform
~~~~~~~~~~~~~

With PROFILE 2 and TRANSFORM_8X8 set, the luma residual of an Intra 8x8
macroblock and of an inter macroblock that takes the 8x8 transform (below) is
coded in four 8x8 blocks, in raster order of the 8x8 blocks. Chroma is coded
as above.

The forward transform of an 8x8 residual block ``X`` applies the
one-dimensional transform ``T8`` to each row of ``X`` and then to each column
of the result. Every value is an exact integer and ``>>`` is the arithmetic
shift of the Notation section. For an input ``x0`` to ``x7``, ``T8`` gives
``y0`` to ``y7``::

   s0 = x0 + x7    s1 = x1 + x6    s2 = x2 + x5    s3 = x3 + x4
   d0 = x0 - x7    d1 = x1 - x6    d2 = x2 - x5    d3 = x3 - x4

   e0 = s0 + s3    e1 = s1 + s2    e2 = s0 - s3    e3 = s1 - s2
   e4 = d1 + d2 + (d0 >> 1) + d0
   e5 = d0 - d3 - (d2 >> 1) - d2
   e6 = d0 + d3 - (d1 >> 1) - d1
   e7 = d1 - d2 + (d3 >> 1) + d3

   y0 = e0 + e1           y4 = e0 - e1
   y1 = e4 + (e7 >> 2)    y5 = e6 - (e5 >> 2)
   y2 = e2 + (e3 >> 1)    y6 = (e2 >> 1) - e3
   y3 = e5 + (e6 >> 2)    y7 = (e4 >> 2) - e7

The coefficient ``W(i, j)`` has the vertical frequency ``i`` (column pass) and
the horizontal frequency ``j`` (row pass). Its gain is 8 per dimension, so the
DC coefficient of a flat residual ``r`` is ``64 r``.

A coefficient is quantized as
``level = sign(W) * ((|W| * MF8 + f8) >> qbits8)``, with
``qbits8 = 16 + QP / 6`` and ``f8 = (DZ << qbits8) >> 10``. ``DZ`` is
DEADZONE.INTRA for Intra 8x8 and DEADZONE.INTER for inter macroblocks. ``MF8``
depends on ``QP mod 6`` and the class of the position:

- class 0: ``i mod 4 = 0`` and ``j mod 4 = 0``,
- class 1: ``i`` and ``j`` both odd,
- class 2: ``i mod 4 = 2`` and ``j mod 4 = 2``,
- class 3: one index is a multiple of 4 and the other is odd,
- class 4: one index is a multiple of 4 and the other is ``2 mod 4``,
- class 5: one index is odd and the other is ``2 mod 4``.

.. list-table:: MF8 by QP mod 6 and class
   :header-rows: 1

   * - QP mod 6
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
   * - 0
     - 13107
     - 11428
     - 20972
     - 12222
     - 16777
     - 15481
   * - 1
     - 11916
     - 10826
     - 19174
     - 11058
     - 14980
     - 14290
   * - 2
     - 10082
     - 8943
     - 15978
     - 9675
     - 12710
     - 11985
   * - 3
     - 9362
     - 8228
     - 14913
     - 8931
     - 11984
     - 11259
   * - 4
     - 8192
     - 7346
     - 13159
     - 7740
     - 10486
     - 9777
   * - 5
     - 7282
     - 6428
     - 11570
     - 6830
     - 9118
     - 8640

Every level is clipped to ``[-2063, 2063]``, as for 4x4 blocks. The 64 levels
of a block are listed in the 8x8 frame zig-zag scan (clause 8.5.7), which is
the order of the 8x8 residual block in the syntax. The luma bit of
coded_block_pattern is set when the 8x8 block holds a non-zero level.

Reconstruction follows clause 8.5.13 with flat scaling lists
(``Weight_scale8x8`` 16 everywhere, so ``LevelScale8x8`` is 16 times
normAdjust8x8 of clause 8.5.9), the luma QP and the transform of clause
8.5.13.2. The result is added to the prediction and clipped to 0 to 255
(clause 8.5.14).

Inter macroblocks. With PROFILE 2 and TRANSFORM_8X8 set, an inter macroblock
that is not P_Skip takes the 8x8 transform whenever the standard allows it:
for mb_type P_L0_16x16, P_L0_L0_16x8 and P_L0_L0_8x16, and for P_8x8 when the
sub_mb_type of every quadrant is 8x8. Any other inter macroblock takes the 4x4
transform. No cost is compared, so the choice follows from the mode alone.

transform_size_8x8_flag is coded as 1 for such a macroblock when its luma
coded_block_pattern is not 0. When the luma coded_block_pattern is 0 the flag
is not coded and the decoder infers 0. This changes neither the
reconstruction, because all luma levels are 0, nor the deblocking, because
every internal 4-sample luma edge then lies inside one partition of at least
8x8 samples and has bS 0 with either value. The final record carries the
value the decoder derives, which is 1 for an inter macroblock only when the
8x8 transform was taken and the luma coded_block_pattern is not 0, and 1 for
every Intra 8x8 macroblock.

Skip promotion tests the levels of the transform the macroblock takes, so a
P_L0_16x16 macroblock with the 8x8 transform is promoted to P_Skip when every
8x8 luma level and every chroma level is 0. A macroblock from the skip repair
codes coded_block_pattern 0, so it codes no transform_size_8x8_flag. The I_PCM
fallback bound counts the 8x8 levels like any others.

I_PCM fallback
--------------

S3 bounds the coded size of each non-skipped macroblock as
``1127 + sum over non-zero levels of (min(28, 2|level| + 7) + 3)`` bits.
When the bound exceeds 3,200 bits (Annex A) the macroblock is coded I_PCM, its
reconstruction is the source, and its QP for deblocking is 0.

Deblocking
----------

Deblocking follows the standard (clause 8.7) for frame macroblocks, with
disable_deblocking_filter_idc, FilterOffsetA and FilterOffsetB from the
DEBLOCK register. Boundary strength uses the standard's rules with
``luma_nz`` standing for the non-zero coefficients of a 4x4 block.

A macroblock whose transform_size_8x8_flag is 1 (as the decoder derives it,
see "8x8 transform") has no internal luma edges at 4 and 12 samples. Its
internal luma edge at 8 samples and its chroma edges are filtered as usual.
For bS 2 (clause 8.7.2.1), a sample of such a macroblock lies in a block with
non-zero coefficients when its 8x8 luma block holds a non-zero level. The
rule is applied to each side of an edge on its own, so an edge between an
8x8-transformed macroblock and a 4x4-transformed one uses the 8x8 block on
one side and the 4x4 block on the other.

Rate control
------------

With RC_CBR set, pv_slot chooses a QP for every macroblock as it enters S3.
The choice follows a leaky bucket that stands for the coded picture buffer, and
it is made from bit counts by macroblock index, never by time, so bubbles and
bus timing never change the stream. All values are integers, ``>>`` is the
arithmetic shift of the Notation section, and every sum is exact (no value
wraps).

Parameters. ``C`` is RC_CPB, ``T`` is RC_TARGET, ``I`` is RC_INIT, ``t`` is
RC_MB.MB_TARGET (bits per macroblock in sixteenths) and ``s`` is
RC_MB.GAIN_SHIFT, all from the shadowed configuration of the picture being
coded. Every value computed at the start of picture ``k`` uses the parameters
of picture ``k``, the step from ``X(k-2)`` to ``X(k-1)`` included.
``X(0)`` takes RC_INIT of the first picture of the run. The marks are
``Mid = C >> 1``, ``High = C - (C >> 3)``, ``Low = C >> 3``,
``Top = min(Mid + T, (Mid + High) >> 1)`` and ``Fill = max(Low, Aim(k) - (T >>
1))``, where ``Aim(k)`` is the level that picture ``k`` aims at (below), and
the distances from it are ``Near = T >> 2`` and ``Far = 2 * T``.
``Clip32(x)`` is ``Clip3(0, 2^32 - 1, x)``.

Bucket level. The level counts coded bits that have not yet left on the
channel. Each picture adds its bits and the channel removes ``T`` per picture,
so the level of a decoder's buffer is ``C`` minus this level. A run of
pictures starts at a picture with RC_CBR set that is the first coded picture
after ENABLE is set, or whose previous coded picture had RC_CBR clear. Its
pictures are numbered ``k = 0, 1, ...`` in coding order. A picture that is not
coded because its configuration is invalid is not part of any run.

Bit counts. ``A(k)`` is eight times the number of bytes of picture ``k`` that
the block committed to the ring: every NAL unit of the picture (parameter
sets, slices and filler) with its start code and emulation prevention bytes.
A dropped NAL unit adds nothing. ``M(m)`` is the count of macroblock ``m``:

- PROFILE 0: the bits that pv_syn writes for the macroblock, which are the
  mb_skip_run coded before it in a P slice and its whole macroblock_layer()
  with pcm_alignment_zero_bit and PCM samples. A P_Skip macroblock counts 0.
  Slice headers, the mb_skip_run at the end of a slice, trailing bits and
  start codes are not counted.
- PROFILE 1: ``(7 * B(m)) >> 3``, plus 3,072 when the macroblock is coded
  I_PCM, where ``B(m)`` is the bin count of the macroblock as coded, as the
  I_PCM escape defines it. The factor lies near the top of the bits per bin
  that coded pictures take, so the estimate errs high and the forced skip
  acts early rather than late.

``E(k)`` is the sum of ``M(m)`` over the coded macroblocks of picture ``k``
plus ``8 * FB(k)``, where ``FB(k)`` is its filler byte count (below).

Level at picture start. ``X(0) = I`` and ``X(k) = Clip32(X(k-1) + A(k-1) -
T)`` is the exact level before picture ``k``. Picture ``k`` starts from

- ``P(0) = I``,
- ``P(k) = Clip32(X(k-1) + E(k-1) - T)`` for ``k >= 1``.

``P(k)`` takes exact counts up to picture ``k-2`` and the macroblock counts
of picture ``k-1``. When the previous picture had RC_CBR set, the next picture
does not start until every picture before the previous one has been committed
to the ring, so ``A(k-2)`` is always known in time. The wait only delays the
start, so it never changes the stream.

Working level. A picture aims at ``Aim(k) = Mid``, except in a refresh run.
A refresh run begins at an IDR picture ``j`` of the run coded with REFRESH_EN
set and holds the P pictures after it, up to the next IDR picture or the
first picture with REFRESH_EN clear. No later IDR picture spreads the excess
of picture ``j`` over a period, so the level that picture ``j`` leaves stays
in the buffer as the working level instead of being paid back in the next
pictures. For a P picture ``k`` of a refresh run that begins at ``j``,

- ``Aim(k) = Clip3(Mid, Top, P(j+1))``,

where ``P(j+1)`` is the start level of the first P picture after ``j`` and
``Mid`` and ``Top`` take the parameters of picture ``k``. The upper bound
keeps the bits of the first 30 pictures within one picture's target of 30
times ``T`` (a picture target is about 3.3% of a window), and the lower
bound keeps a small first picture from leaving a level so low that the P
pictures after it empty the decoder's buffer. ``Top`` also stays halfway
below High, so that a small buffer does not aim into the guard band.

Picture QP. ``Qb`` moves by at most two per picture:

- ``Qb(0) = Clip3(QP_MIN, QP_MAX, QP_P)``,
- ``Qb(k) = Clip3(QP_MIN, QP_MAX, Qb(k-1) + d)`` for ``k >= 1``, where ``d``
  is the first that applies of +2 when ``P(k) > Aim(k) + Far``, +1 when
  ``P(k) > Aim(k) + Near``, -2 when ``P(k) < Aim(k) - Far``, -1 when ``P(k) <
  Aim(k) - Near``, and 0 otherwise.

In the first P picture ``k = j + 1`` of a refresh run that begins at ``j``,
``Qb(k)`` is raised to at least ``Clip3(QP_MIN, QP_MAX, Qm(j) - QP_I +
QP_P)``, where ``Qm(j) = (Q + (N >> 1)) / N`` with integer division, ``Q`` is
the sum of ``Qr(n)`` over the ``N`` macroblocks of picture ``j``, and the later
pictures step from the raised value. The guard at ``Top`` leaves much of
picture ``j`` coded near QP_MAX, and at the QP of the level alone the first P
picture would restore that detail in one go and take about three times ``T``,
an excess that the working level does not hold.

The bits of any 30 pictures are 30 times ``T`` plus the change of the level
over them, so these marks are set in units of ``T`` rather than of ``C``.

The picture QP is ``Qp = Qb(k)`` in a P picture. In the first IDR picture of
a run it is ``Qp = Clip3(QP_MIN, QP_MAX, Qb(k) + QP_I - QP_P)``. In a later IDR
picture of the run it is ``Qp = Clip3(QP_MIN, QP_MAX, max(Qb(k) + QP_I - QP_P,
Qi - 1))``, where ``Qi`` is the picture QP of the previous IDR picture of the
run. The P pictures of a still scene cost little at any QP and can pull
``Qb`` down to QP_MIN, and the floor keeps the next IDR picture from then
taking several times the bits of the last one.

Macroblock QP. Macroblocks are numbered ``n`` in raster order within the
picture. For macroblock ``n``:

- ``S(n)`` is the sum of ``M(m)`` for ``m = 0`` to ``n-2`` (0 for ``n < 2``),
- ``plan(n) = (t * max(0, n - 1)) >> 4``,
- ``v(n) = P(k) + S(n) - plan(n)``, a signed value,
- ``off(n) = Clip3(-12, 12, (v(n) - Aim(k)) >> s)``,
- ``Qr(n) = Clip3(QP_MIN, QP_MAX, Qp + off(n))``, the base QP.

In an IDR picture, ``Qr(n)`` is QP_MAX instead when ``v(n) >= High``, or,
when the picture is coded with REFRESH_EN set, when ``v(n) >= Top``. That
guard keeps the level that the picture leaves, and so the working level of
the refresh run it begins, close to ``Top``.

Forced skip. In a P picture, macroblock ``n`` is forced to P_Skip as it
enters S2 when ``g(n) >= High``, with ``g(0) = P(k)`` and ``g(n) = v(n-1)``.
S2 then reports P_Skip with its own ``mv_skip`` and an inter cost of 0, so S3
keeps the macroblock inter and applies the skip repair as usual. When the
MaxMvsPer2Mb budget of the macroblock is 0, the macroblock is not forced and
S2 decides as it would otherwise.

Filler. At the end of picture ``k`` the level estimate is ``Lend = P(k) + E0
- T``, where ``E0`` is the sum of ``M(m)`` over its coded macroblocks. When
``Lend < Fill``, ``FB(k) = min(4096, (Fill - Lend + 7) >> 3)``, else
``FB(k) = 0``. Filler holds the level a little below Aim(k), so the bits of any
30 pictures stay close to 30 times ``T`` when the QP can go no lower. Fill
lies below the mark at which ``Qb`` steps down, so a scene that gets easier
first lowers the QP. The ``FB(k)`` filler bytes (0xFF) are written after the
last slice NAL unit of the picture, in ``ceil(FB(k) / 1024)`` filler data NAL units
(nal_ref_idc 0, nal_unit_type 12). Each carries 1,024 bytes except the last,
which carries the rest, and ends with rbsp_trailing_bits (one byte 0x80). The
last of them ends the picture. With RC_CBR clear no filler is written.

QP map. In both modes, a picture whose descriptor has MAP_EN set moves the
QP of each macroblock by its entry in the map (interface specification, Memory
formats). ``map(n)`` is that entry of macroblock ``n`` as a signed byte,
limited to ``[-51, 51]``, and it is 0 for every macroblock of a picture
without a map. ``Qc`` is QP_I in an IDR picture and QP_P in a P picture.
S1 and S2 of macroblock ``n`` use

- ``Qs(n) = Clip3(0, 51, Qc + map(n))`` in constant-QP mode,
- ``Qs(n) = Clip3(QP_MIN, QP_MAX, Qr(n-2) + map(n))`` with RC_CBR set, with
  ``Qp`` in place of ``Qr(n-2)`` for ``n < 2``.

S2 takes the value that its macroblock had in S1. S3 and S4 of macroblock
``n``, its syntax and the deblocking filter use the final QP, which is the
first that applies of

- ``QP(n) = Clip3(0, 51, Qc + map(n))`` in constant-QP mode,
- ``QP(n) = QP_MAX`` when the guard of an IDR picture above sets ``Qr(n)``
  to QP_MAX,
- ``QP(n) = Qr(n)`` when ``map(n) < 0`` and ``v(n) >= High``,
- ``QP(n) = Clip3(QP_MIN, QP_MAX, Qr(n) + map(n))``.

The third rule keeps a negative offset from lowering the QP while the buffer
is near overflow, where the column macroblocks of a refresh run, which are
never forced to P_Skip, would otherwise take it in full. A macroblock forced
to P_Skip stays P_Skip whatever its offset. The rate control itself takes no
offset. ``Qs(n)`` and the mean ``Qm(j)`` take ``Qr``, which is QP_MAX for a
macroblock forced by the guard, and the counts ``M(m)`` are those of the
macroblocks as coded.

QP of the decoder. mb_qp_delta is coded, when present, as ``QP(n)`` minus
``QP_Y,PRED`` brought into ``[-26, 25]`` by adding or subtracting 52.
``QP_Y,PRED`` is the QP_Y of the previous macroblock of the slice in decoding
order, or SliceQPY for the first macroblock of a slice. SliceQPY is the QP of
the slice's first macroblock. A macroblock that codes no mb_qp_delta (P_Skip,
coded_block_pattern 0 without Intra16x16, I_PCM) has ``QP_Y = QP_Y,PRED``,
which the next macroblock predicts from and the deblocking filter uses, except
that I_PCM deblocks with ``qPp = 0``. Its levels are all 0, so the QP used by
S3 for it does not change the reconstruction. The final record carries the
QP_Y, or 0 for I_PCM.

Syntax
------

The stream is an Annex B byte stream. Every NAL unit begins with the start
code 00 00 00 01 and has nal_ref_idc 3, except the filler data NAL units of
the rate control, which have nal_ref_idc 0. An IDR picture is preceded by an SPS
and a PPS. QP_MIN and QP_MAX do not limit QP_I and QP_P in constant-QP mode.

.. list-table:: Sequence parameter set
   :header-rows: 1

   * - Field
     - Value
   * - profile_idc
     - 66
   * - constraint_set0_flag, constraint_set1_flag
     - 1, 1; the other constraint flags and reserved bits 0
   * - level_idc
     - CODING.LEVEL_IDC
   * - seq_parameter_set_id
     - 0
   * - log2_max_frame_num_minus4
     - 0
   * - pic_order_cnt_type
     - 2
   * - max_num_ref_frames
     - 2
   * - gaps_in_frame_num_value_allowed_flag
     - 0
   * - pic_width_in_mbs_minus1, pic_height_in_map_units_minus1
     - from PIC_SIZE
   * - frame_mbs_only_flag, direct_8x8_inference_flag
     - 1, 1
   * - frame_cropping_flag
     - 1 when CROP is non-zero, with left and top offsets 0 and the right and
       bottom offsets from CROP
   * - vui_parameters_present_flag
     - 0

.. list-table:: Picture parameter set
   :header-rows: 1

   * - Field
     - Value
   * - pic_parameter_set_id, seq_parameter_set_id
     - 0, 0
   * - entropy_coding_mode_flag
     - 0
   * - bottom_field_pic_order_in_frame_present_flag, num_slice_groups_minus1
     - 0, 0
   * - num_ref_idx_l0_default_active_minus1, num_ref_idx_l1_default_active_minus1
     - 0, 0
   * - weighted_pred_flag, weighted_bipred_idc
     - 0, 0
   * - pic_init_qp_minus26, pic_init_qs_minus26
     - 0, 0
   * - chroma_qp_index_offset
     - CODING.CHROMA_QP_OFFSET
   * - deblocking_filter_control_present_flag
     - 1
   * - constrained_intra_pred_flag, redundant_pic_cnt_present_flag
     - GOP.REFRESH_EN, 0

Slice header: first_mb_in_slice; slice_type 7 in IDR pictures and 5 in P
pictures; pic_parameter_set_id 0; frame_num; idr_pic_id in IDR pictures; in P
slices num_ref_idx_active_override_flag, 1 with
num_ref_idx_l0_active_minus1 when two references are active, else 0;
ref_pic_list_modification_flag_l0 0; dec_ref_pic_marking with
no_output_of_prior_pics_flag 0 and long_term_reference_flag 0 in IDR pictures,
adaptive_ref_pic_marking_mode_flag 0 otherwise; slice_qp_delta equal to
SliceQPY minus 26, where SliceQPY is the QP of the slice's first macroblock;
disable_deblocking_filter_idc, then unless it is 1 slice_alpha_c0_offset_div2
and slice_beta_offset_div2. The NAL unit type is 5 for IDR slices and 1
otherwise.

Macroblock layer: P slices code runs of P_Skip macroblocks with mb_skip_run,
including a final run before the end of the slice. mb_type (P_8x8ref0 is never
used), then mb_pred or sub_mb_pred in the standard's order (clause 7.3.5.1 and
7.3.5.2): sub_mb_type of the four quadrants, ref_idx_l0 of every partition
(te(v), present only when two references are active), then mvd_l0 of every
partition and sub-partition against its predictor by clause 8.4.1.3, with the
directional prediction of 16x8 and 8x16, neighbours inside the macroblock taken
from partitions already coded, and C replaced by D where C is unavailable or
not yet coded. Then coded_block_pattern (me(v)), mb_qp_delta when present,
and the residual in CAVLC (clause 9.2) with nC from the neighbours of the same
slice. I_PCM is coded with pcm_alignment_zero_bit and raw samples.

An Intra 4x4 macroblock codes mb_type I_NxN (ue(v) 0 in I slices and 5 in P
slices). mb_pred then holds, for luma4x4BlkIdx 0 to 15 in turn,
prev_intra4x4_pred_mode_flag (1 when the chosen mode equals
``predIntra4x4PredMode``) and, when the flag is 0, rem_intra4x4_pred_mode in 3
bits (the chosen mode when it is below the predicted mode, the chosen mode
minus 1 otherwise), followed by intra_chroma_pred_mode. The predicted mode is
derived as under "Intra 4x4 prediction" from the modes of the same
macroblock and of the coded left and upper neighbours in the same slice.
coded_block_pattern is coded with the Intra_4x4 column of the me(v) mapping
(clause 9.1.2, Table 9-4), then mb_qp_delta when coded_block_pattern is not 0.
The luma residual is 16 blocks of ctxBlockCat LUMA_4X4 with 16 coefficients
each, in luma4x4BlkIdx order, present for the 8x8 blocks whose
coded_block_pattern bit is set. The nC of a block counts every coefficient of
an Intra 4x4 neighbour block and the AC coefficients of an Intra16x16 one, as
the standard defines TotalCoeff. Chroma follows as for Intra16x16.

CABAC
~~~~~

With PROFILE 1 the stream is Main profile and entropy coded with CABAC
(clause 9.3), by the rules below. Every decision above applies
unchanged, so the Main stream of an input differs from its Baseline stream
only in the syntax below, and the two reconstructions are equal. The fields
not listed keep the values of the tables above.

.. list-table::
   :header-rows: 1

   * - Field
     - Value with PROFILE 1
   * - profile_idc
     - 77
   * - constraint_set1_flag, constraint_set4_flag, constraint_set5_flag
     - 1, 1, 1 (the stream obeys Main, frame_mbs_only_flag is 1 and no B
       slice is coded); constraint_set0, 2 and 3 flags and the reserved bits
       are 0, so LEVEL_IDC 11 means level 1.1 and never 1b
   * - level_idc
     - CODING.LEVEL_IDC, as for Baseline
   * - entropy_coding_mode_flag
     - 1
   * - cabac_init_idc
     - 0 in every P slice, after dec_ref_pic_marking

Slice data begins with cabac_alignment_one_bit up to the byte boundary. The
contexts are initialized from SliceQPY and cabac_init_idc
(clause 9.3.1.1). In P slices every macroblock begins with mb_skip_flag, and a
P_Skip macroblock codes nothing else. Every macroblock, skipped or not, ends
with end_of_slice_flag, which is 1 after the last macroblock of the slice only.

The macroblock layer codes the same elements in the same order as the CAVLC
layer, with the binarizations of clause 9.3.2: mb_type (the Intra16x16 types
carry coded_block_pattern), sub_mb_type, ref_idx_l0 when two references are
active, mvd_l0, intra_chroma_pred_mode, coded_block_pattern for inter
macroblocks, mb_qp_delta (its context increment follows clause 9.3.3.1.1.5,
1 when the previous macroblock of the slice in decoding order coded a
non-zero mb_qp_delta) and
the residual blocks with coded_block_flag. The context increments follow
clause 9.3.3.1.1 with the left (A) and upper (B) neighbours. A neighbour in
another slice or outside the picture is unavailable.

An Intra 4x4 macroblock codes mb_type 0 (I_NxN) in I slices, whose first
bin takes the ctxIdxInc of clause 9.3.3.1.1.3 (a neighbour counts when it is
available and is not I_NxN), and mb_type 5 in P slices (prefix bin 1, then the
I-slice bin 0 with the P-slice context). Each prev_intra4x4_pred_mode_flag uses
ctxIdx 68 and each bin of rem_intra4x4_pred_mode ctxIdx 69, both with
ctxIdxInc 0, and the three rem bits are coded as a fixed-length value, least
significant bit first. coded_block_pattern is coded for Intra 4x4 macroblocks
with the increments of clause 9.3.3.1.1.4. The coded_block_flag of a LUMA_4X4
block takes its increment from the 4x4 blocks to the left and above (clause
9.3.3.1.1.9): a block of an available neighbour that is I_PCM counts 1, a
block of a P_Skip neighbour or one inside an 8x8 block whose
coded_block_pattern bit is clear counts 0, an unavailable neighbour counts 1
in an intra macroblock, and any other block counts 1 when it holds a non-zero
level (a non-zero AC level for a block of an Intra16x16 neighbour).

An I_PCM macroblock codes mb_type 25 in I slices and 30 in P slices. Its
terminate bin of 1 flushes the arithmetic coder (clause 9.3.4.5), and
pcm_alignment_zero_bit, the 384 samples and a new initialization of the
arithmetic coder alone (clause 9.3.1.2) follow. The contexts keep their
states.

The last slice NAL unit of every picture ends with ``k`` cabac_zero_words
(clause 7.3.2.10), where ``k`` is the smallest integer of 0 or more for which
``32 * (N + 3k) >= 3 * B - 288 * M``. This is the bound of clause 7.4.2.10
with RawMbBits 3072, and it gives the ``k`` of clause 9.3.4.6. The counts
cover the slice NAL units of the picture (nal_unit_type 1 or 5) as follows:

* ``B`` is the number of bins coded by the arithmetic coder, that is decision,
  bypass and terminate bins, the end_of_slice_flag and I_PCM terminate bins
  included.
* ``N`` is the number of bytes of these NAL units before any cabac_zero_word,
  from the NAL header byte to the last byte, with emulation prevention bytes
  and without start codes.
* ``M`` is the number of end_of_slice_flag bins, which is PicSizeInMbs unless
  an error ends the picture early.

The words follow the rbsp_trailing_bits of that NAL unit, and each is written
as the bytes 00 00 03, of which 03 is the emulation prevention byte, so the
NAL unit grows by ``3k`` bytes. A picture that is abandoned gets no words. With
PROFILE 0 ``B`` is 0, so ``k`` is 0.

High profile
~~~~~~~~~~~~

With PROFILE 2 the stream is High profile and entropy coded with CABAC. It
follows every rule that this page gives for PROFILE 1 (CABAC, cabac_zero_words,
the I_PCM escape and the macroblock count of the rate control), with the
changes below. The fields not listed keep the values of the tables above.

.. list-table::
   :header-rows: 1

   * - Field
     - Value with PROFILE 2
   * - profile_idc
     - 100
   * - constraint_set4_flag, constraint_set5_flag
     - 1, 1 (frame_mbs_only_flag is 1 and no B slice is coded);
       constraint_set0 to 3 flags and the reserved bits are 0
   * - level_idc
     - CODING.LEVEL_IDC, as for Baseline
   * - chroma_format_idc
     - 1
   * - bit_depth_luma_minus8, bit_depth_chroma_minus8
     - 0, 0
   * - qpprime_y_zero_transform_bypass_flag, seq_scaling_matrix_present_flag
     - 0, 0
   * - entropy_coding_mode_flag
     - 1
   * - transform_8x8_mode_flag
     - CODING.TRANSFORM_8X8
   * - pic_scaling_matrix_present_flag
     - 0
   * - second_chroma_qp_index_offset
     - CODING.CHROMA_QP_OFFSET, equal to chroma_qp_index_offset

The five SPS fields from chroma_format_idc to seq_scaling_matrix_present_flag
follow seq_parameter_set_id in the order of the table (clause 7.3.2.1.1). The
last three PPS fields follow redundant_pic_cnt_present_flag and are written in
every PPS with PROFILE 2, TRANSFORM_8X8 set or not (clause 7.3.2.2).

Transform size flag. A macroblock is 8x8-transformed when its
transform_size_8x8_flag is 1. transform_size_8x8_flag is coded only when
TRANSFORM_8X8 is set, in two places (clause 7.3.5):

- in an I_NxN macroblock, right after mb_type, as 1 for Intra 8x8 and 0 for
  Intra 4x4;
- in an inter macroblock, right after coded_block_pattern, when the luma part
  of coded_block_pattern is not 0 and the macroblock is P_L0_16x16,
  P_L0_L0_16x8, P_L0_L0_8x16, or P_8x8 with sub_mb_type 8x8 in all four
  quadrants.

Its value in an inter macroblock is the transform choice of the macroblock.
Where the flag is not coded the decoder infers 0, so the macroblock is
4x4-transformed for every later rule, deblocking included. Intra16x16, I_PCM
and P_Skip macroblocks are never 8x8-transformed. The flag takes ctxIdx 399
plus the increment of clause 9.3.3.1.1.10, which counts each of the left and
upper neighbours that is available and 8x8-transformed.

Intra 8x8 syntax. An Intra 8x8 macroblock codes mb_type I_NxN exactly as an
Intra 4x4 macroblock does (the I-slice increment of mb_type treats both as
I_NxN), then transform_size_8x8_flag 1, then for luma8x8BlkIdx 0 to 3 in turn
prev_intra8x8_pred_mode_flag and, when the flag is 0, rem_intra8x8_pred_mode.
The two elements are formed from ``predIntra8x8PredMode`` as the Intra 4x4
elements are formed from ``predIntra4x4PredMode``, and they take the same
contexts and binarization (ctxIdx 68 and 69, three rem bits least
significant first). intra_chroma_pred_mode, coded_block_pattern and
mb_qp_delta follow as for Intra 4x4.

``predIntra8x8PredMode`` follows clause 8.3.2.1 with constrained_intra_pred_flag
0 when REFRESH_EN is clear, and as "Constrained intra prediction" gives when
it is set. The neighbour 8x8 blocks A (left) and B (upper) give:

- inside the current macroblock, the mode already chosen for that 8x8 block;
- in an Intra 8x8 macroblock, the mode of that 8x8 block;
- in an Intra 4x4 macroblock, the mode of one 4x4 block: for A the 4x4 block
  luma8x8BlkIdxA * 4 + 1, which is the upper of the two 4x4 blocks of A that
  touch the current 8x8 block, and for B the 4x4 block luma8x8BlkIdxB * 4 + 2,
  which is the left of the two 4x4 blocks of B that touch it;
- 2 in an Intra16x16, I_PCM, P_Skip or other inter macroblock.

When A or B is unavailable the predicted mode is 2, otherwise it is the
smaller of the two. In the other direction, when the neighbour 4x4 block of
``predIntra4x4PredMode`` lies in an Intra 8x8 macroblock, it gives the mode of
the 8x8 block that contains it (clause 8.3.1.1).

8x8 residual. In an 8x8-transformed macroblock, each 8x8 block whose
coded_block_pattern bit is set codes one residual block of ctxBlockCat 5 with
64 levels, in luma8x8BlkIdx order, in place of its four LUMA_4X4 blocks. The
levels are taken in the 8x8 frame zig-zag scan (clause 8.5.7). Chroma follows
as before. With 4:2:0 chroma a block of ctxBlockCat 5 codes no
coded_block_flag (clause 7.3.5.3.3), so its significance map starts at once.
significant_coeff_flag and last_significant_coeff_flag of scanning position
``i`` (0 to 62) take ctxIdx 402 and 417 plus the increments of the frame-coded
column of Table 9-43 (clause 9.3.3.1.3). coeff_abs_level_minus1 takes ctxIdx
426 with the increments of clause 9.3.3.1.3, computed as for the other
categories, and coeff_sign_flag is a bypass bin.

Coded block flag of a neighbour. The coded_block_flag of a LUMA_4X4 block,
and of a LUMA_AC block of an Intra16x16 macroblock, takes its increment from
the 4x4 blocks to the left and above as under "CABAC" above. When such a
neighbour block lies in an 8x8-transformed macroblock, it counts 1 when the
coded_block_pattern bit of its 8x8 block is set and 0 otherwise, because the
coded_block_flag of a block of ctxBlockCat 5 is inferred to be 1 (clause
9.3.3.1.1.9). The rules for unavailable, I_PCM and P_Skip neighbours do not
change.

I_PCM escape on coder backlog
-----------------------------

With PROFILE 1 or 2 the coder codes about one bin per cycle while every stage
takes one slot per macroblock, so a run of dense macroblocks builds up a
backlog in front of the coder. S3 bounds it by coding a macroblock I_PCM
whenever a virtual backlog, counted from the macroblocks' bins, would pass the
ESCAPE watermark. With PROFILE 0 there is no escape.

Macroblocks are numbered ``n = 0, 1, ...`` in coding order within the picture.
``B(n)`` is the number of bins coded for macroblock ``n``. Every regular,
bypass and terminate bin counts:

- mb_skip_flag in P slices;
- every bin of mb_type, transform_size_8x8_flag, sub_mb_type, ref_idx_l0,
  mvd_l0, prev_intra4x4_pred_mode_flag, rem_intra4x4_pred_mode,
  prev_intra8x8_pred_mode_flag, rem_intra8x8_pred_mode,
  intra_chroma_pred_mode, coded_block_pattern and mb_qp_delta;
- coded_block_flag, significant_coeff_flag, last_significant_coeff_flag,
  coeff_abs_level_minus1 and coeff_sign_flag of every residual block, where a
  block of ctxBlockCat 5 has no coded_block_flag;
- the macroblock's own end_of_slice_flag.

An I_PCM macroblock counts its mb_skip_flag in P slices, the bins of its
mb_type (the last one is the terminate bin) and its end_of_slice_flag. The
samples are not bins. Bins are counted from the binarizations of clause
9.3.2, so ``B(n)`` does not depend on the context states.

The fixed coder cost ``F(n)`` covers the cycles of the coder that carry no
bin. It is the sum of:

- 64 cycles when ``n`` is the first macroblock of a slice (context load and
  slice header);
- 32 cycles when ``n`` is the first macroblock of an IDR picture (parameter
  sets);
- 400 cycles when ``n`` is coded I_PCM (384 sample bytes through the packer
  at one byte a cycle).

The coder cost of a macroblock is ``C(n) = B(n) + F(n)``. The virtual backlog
is defined by index, never by time. At every picture start
``V(-2) = V(-1) = 0`` and ``C(-1) = 0``, and

``V(n) = max(0, V(n-1) + C(n) - SLOT_CYCLES)``.

A bubble slot changes neither ``V`` nor any decision.

When S3 has finished macroblock ``n``, after the I_PCM fallback, ``C(n)`` is
the cost of the macroblock as it would be coded. The macroblock is escaped
when

``V(n-2) + C(n-1) + C(n) > WATERMARK``

where WATERMARK is the field of the ESCAPE register (``W`` of the notation
above is the picture width and plays no part here). An escaped macroblock is coded I_PCM exactly
like a fallback macroblock: its reconstruction is the source and its QP for
deblocking is 0. Its ``C(n)``, used for ``V(n)`` and in the check of
macroblock ``n+1``, is then the I_PCM cost. A macroblock that the fallback has
already made I_PCM is checked with its I_PCM cost, and escaping it changes
nothing, so it is not counted as escaped. The skip repair of macroblock
``n+1`` treats an escaped left neighbour like any other changed left
neighbour, and every later prediction, context increment and deblocking
decision sees an I_PCM macroblock.

Rolling intra refresh
---------------------

With REFRESH_EN set, a column of intra macroblocks moves across the picture
from left to right, one step per P picture, in place of periodic IDR
pictures. A decoder that starts at the first picture of a sweep, or that has
lost data before it, has every macroblock exact once the sweep has reached
the right edge, because no refreshed macroblock predicts from anything that
was not refreshed in the same sweep.

Column position
~~~~~~~~~~~~~~~

``C`` is MB_COLS and ``w`` is REFRESH_COLS of the picture being coded. Every
P picture ``p`` has a refresh column made of the macroblock columns
``[s(p), e(p))``:

- ``s(p) = 0`` when the previous coded picture is an IDR picture,
- otherwise ``s(p) = e(p-1)`` when ``e(p-1) < C``, and ``s(p) = 0`` when
  ``e(p-1) = C``, where ``p-1`` is the previous coded picture,
- ``e(p) = min(s(p) + w, C)``.

A picture that is not coded because its configuration is invalid does not
count as a coded picture. A sweep begins at every P picture with ``s(p) = 0``.
With a constant ``w``, picture ``k = 0, 1, ...`` of a sweep refreshes the
columns ``[k w, min((k + 1) w, C))`` and a sweep takes ``ceil(C / w)``
pictures. IDR pictures have no refresh column, and any IDR picture ends the
sweep in progress.

In a P picture ``p`` the macroblock at column ``c`` is

- a column macroblock when ``s(p) <= c < e(p)``,
- a refreshed macroblock when ``c < s(p)``,
- an ordinary macroblock otherwise.

Refreshed area of the references
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In a picture with ``s(p) > 0`` the refreshed area of reference 0 is the
columns ``[0, E_0)`` and that of reference 1 the columns ``[0, E_1)``, with

- ``E_0 = s(p)``,
- ``E_1 = s(p-1)``, the column start of the previous coded picture.

These are the columns that were refreshed in the current sweep when the
reference was coded, its own refresh column included. ``E_1`` is 0 when the
previous picture began the sweep, because reference 1 was then coded before
the sweep. ``E_1 < E_0`` always holds.

The first P picture of a sweep that follows a completed sweep (``s(p) = 0``
and ``e(p-1) = C``) is a restart picture. Its reference 1 was coded before the
previous sweep reached the right edge, so no macroblock of a restart picture
uses reference 1 (see "Mode choice" below). Reference 0 of a restart picture
is the last picture of the completed sweep.

Column macroblocks
~~~~~~~~~~~~~~~~~~

S2 gives a column macroblock no inter candidate, as if its vector budget were
0. It reports an inter cost of 262,143, counts 0 vectors, and the P_Skip test
of the next macroblock takes it as an intra neighbour. The forced skip of the
rate control never applies to it. S3 therefore codes it intra with the intra
choice above, since ``J_intra`` is always below 262,143, and the I_PCM
fallback and escape apply as usual.

Vector limit of refreshed macroblocks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A refreshed macroblock predicts from reference ``r`` only inside its
refreshed area less a margin. The margin covers the 3 luma samples (1 chroma
sample) left of column ``E_r`` that the deblocking of that boundary may
change, and the interpolation support right of a sample (3 luma samples for
the 6-tap filter, 1 chroma sample). The left side is the picture edge, so
only the horizontal component is limited, and only from above.

For the refreshed macroblock at column ``c`` let ``d_r = E_r - c``. Reference
``r`` is usable when it is active and ``d_r >= 2``, or ``d_r = 1`` and
``SX >= 13``. A usable reference has two limits:

- ``VMAX_r = 16 d_r - 23`` whole samples for the integer search,
- ``XMAX_r = 64 d_r - 88`` quarter samples for every vector the macroblock
  codes on reference ``r``.

A vector whose horizontal component is at most ``XMAX_r`` reads no luma
sample right of ``x = 16 E_r - 4`` and no chroma sample right of
``x = 8 E_r - 2``. Reference 0 is usable whenever reference 1 is, because
``d_1 < d_0``.

Integer search (S1). For a refreshed macroblock and a usable reference ``r``,
the fine search clamps the horizontal component of each of its three centers
to ``[-SX+3, min(SX-3, VMAX_r - 3)]`` instead of ``[-SX+3, SX-3]``. The
vertical clamp, the coarse search, the other references and all other
macroblocks are unchanged. Every fine candidate then has ``v.x <= VMAX_r``.

Fractional refinement (S2). Every candidate of the refinement lies at most 3
quarter samples right of ``4 v.x``, so its horizontal component is at most
``4 VMAX_r + 3 = XMAX_r - 1`` and no candidate is left out.

Mode choice (S2). For a refreshed macroblock:

- with no usable reference, S2 gives no inter candidate, as for a column
  macroblock;
- when reference 1 is active but not usable, every choice of a reference in
  "Inter mode choice" takes reference 0 and the costs of reference 1 are not
  compared. ``R2`` keeps its value, since ref_idx_l0 is still coded;
- P_Skip is chosen only when, besides the conditions of "Inter mode choice",
  reference 0 is usable and ``mv_skip.x <= XMAX_0``. The forced skip of the
  rate control applies only when P_Skip meets this limit, and otherwise S2
  decides as it would without the forced skip.

In a restart picture every macroblock, whatever its column, chooses as if
reference 1 were not usable: every choice of a reference takes reference 0,
``R2`` keeps its value, and nothing else changes. Without this rule an
ordinary macroblock of the restart picture could predict from the part of
reference 1 that the completed sweep had not yet refreshed, and a decoder that
started at the beginning of the completed sweep would lose its exact pictures
again.

Skip repair and skip promotion (S3) never change a vector. The repair codes
the vector S2 used, and the promotion applies only when the exact ``mv_skip``
equals the coded vector, so neither can create a P_Skip or any other vector
beyond ``XMAX_0``.

Constrained intra prediction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With REFRESH_EN set, the PPS has constrained_intra_pred_flag 1. Every intra
macroblock of a P picture, not only those of the column, then follows
clauses 8.3.1.2, 8.3.3 and 8.3.4 with that flag: a neighbour macroblock coded
inter (P_Skip included) is not available for intra prediction. I_NxN,
I_16x16 and I_PCM neighbours are. The neighbour availability of "Intra
choice" and "Intra 4x4 prediction" becomes:

- the left (A) and upper (B) macroblocks are available when the slice rules
  allow them and they are intra;
- the upper-left macroblock (D) is available when A and B are available by
  the slice rules and D is intra, which no longer follows from A and B;
- the upper-right macroblock (C) is available when B is available by the
  slice rules, the current macroblock is not in the last column, and C is
  intra.

Intra16x16 mode 3 and chroma mode 3 need A, B and D. In Intra 4x4 the
upper-left sample of luma4x4BlkIdx 0 comes from D, so modes 4, 5 and 6 of
that block need A, B and D. The other blocks take their outside samples from
A or B only, except the upper-right samples of luma4x4BlkIdx 5, which come
from C and are replaced by ``p[3, -1]`` when C is unavailable.

``predIntra4x4PredMode`` follows clause 8.3.1.1 with the flag set: when the
macroblock holding neighbour block A or B is inter, dcPredModePredictedFlag
is 1 and the predicted mode is 2, whatever the other neighbour gives. The
syntax of rem_intra4x4_pred_mode and prev_intra4x4_pred_mode_flag uses the
same predicted mode. ``predIntra8x8PredMode`` follows clause 8.3.2.1 in the
same way, for the choice and for rem_intra8x8_pred_mode and
prev_intra8x8_pred_mode_flag.

In IDR pictures every macroblock is intra, so the flag changes nothing there.
The CAVLC nC and the CABAC context increments do not change, because their
rules for constrained_intra_pred_flag apply only with data partitioning.

Upper-right samples at the column edge. When ``e(p) < C``, the upper-right
macroblock of a macroblock in column ``e(p) - 1`` lies outside the refreshed
area. In those macroblocks luma4x4BlkIdx 5 does not try modes 3 (diagonal
down left) and 7 (vertical left) when C is available. When C is unavailable
the substitution by ``p[3, -1]`` applies and both modes are tried as usual.
No other mode of Intra16x16, chroma or Intra 4x4 reads the upper-right
macroblock, so no intra prediction of the column uses a sample of an
unrefreshed macroblock.
