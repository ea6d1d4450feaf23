======================================
Farandole-DIBR arithmetic and accuracy
======================================

1 Error budget
==============

The block maps every source pixel into each eye with a homography per depth
code, and every eye pixel back into each reference the same way. Because the
depth code is linear in inverse depth, the homogeneous point is exactly affine
in the code in both directions, so base plus code times increment adds no
approximation error. The remaining errors are the rounding of the table
entries, the truncation of the homogeneous coordinates before the division,
the reciprocal, and the final rounding of the position. Each is bounded below,
and their sum stays under 1/32 pixel with a margin of more than two. An output
mesh adds no error of its own, because its bilinear interpolation is exact in
fixed point, and the reverse evaluator takes the fractional position exactly
before it truncates its sums to the formats used without the mesh. Per-strip
poses add no error either, because every strip's maps are formed and applied
exactly as the frame's maps are (section 9). The history map of temporal
filling is a forward map whose depth variable is the eye inverse depth q
instead of a code, and its positions are bounded the same way (section 10.7).

The arithmetic is bit exact: the reference model reproduces every step below
and the eye planes are compared exactly.

Notation: ``rhu(v, s) = (v + 2^(s-1)) >>> s`` rounds half up, ``>>>`` is an
arithmetic (floor) shift, and a format Qm.f has f fraction bits.

2 Operating range
=================

The accuracy figures hold over the range below. A job outside it is processed
the same way, with no guarantee on the error.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Range
   * - Focal lengths fx, fy
     - 64 to 8192 pixels
   * - Principal point
     - 0 to W, 0 to H
   * - Pose of each camera relative to the rig, and every strip pose of a pose table
     - Rotation within ±10° about each axis, translation within ±40 mm per axis
   * - Near and far planes
     - 64 mm ≤ near < far ≤ 65535 mm
   * - Depth code
     - Every code from 1 to 2^DEPTH_BITS − 1
   * - Pixel coordinates
     - x up to MAX_WIDTH − 1, y up to 2047. With the mesh, the position p of every pixel that is not outside, −1/2 ≤ x < W − 1/2 and −1/2 ≤ y < H − 1/2
   * - Knot coordinates
     - −4096 to 4096 − 1/256 pixels, to which every knot is saturated on load
   * - Mapped position
     - \|u\|, \|v\| below 2^15 pixels, and W ≥ 2^-6 (the point is at least 1/64 of its reference depth in front of the other camera)
   * - Pose of the current eye relative to the previous eye (rig motion composed with both eye poses)
     - Rotation within ±10° about each axis, translation within ±40 mm per axis
   * - Depth q of a pixel mapped by a history map
     - Below 2^14 code units, which the history evaluator enforces (section 10.2)

3 Table formats
===============

3.1 Map tables
--------------

Each of the eight maps of a frame holds a base matrix H0 and an increment
matrix H1, nine signed 48-bit entries each. The formats are listed below.

.. list-table::
   :header-rows: 1

   * - Entries
     - Format
     - Resolution
     - Rounding error
   * - H0 rows 0 and 1
     - Q20.28
     - 2^-28
     - 2^-29
   * - H1 rows 0 and 1
     - Q8.40
     - 2^-40
     - 2^-41
   * - H0 and H1 row 2
     - Q4.44
     - 2^-44
     - 2^-45

A forward map (reference to eye) has a non-zero increment only in its third
column. A reverse map (eye to reference) has a full increment whose third row
is exactly zero. Rows 0 and 1 of the increment need 40 fraction bits because
the reverse evaluator multiplies them by the code and the column together, a
factor of up to 2^23.

3.2 History maps
----------------

The history map of each eye has the formats of a forward map in the table
above. Its increment H1 is non-zero only in its third column and is given per
code unit of q, so the evaluator multiplies it by q in Q14.4 and shifts the
product to the base's fraction bits (section 10.2). Because q · Δw is the
eye's inverse depth in 1/mm, as w(d) is the reference's, an entry of H1 is
bounded by the same translation and intrinsics as a forward increment, and
the history map's entries fit these formats with the margins of the forward
maps over the operating range of section 2.

3.3 Other frame constants
-------------------------

The frame constants besides the maps are listed below.

.. list-table::
   :header-rows: 1

   * - Constant
     - Format
     - Use
   * - c0 = 1 − t′z · w_far, per reverse map
     - Q4.44 signed
     - Denominator of the eye inverse depth
   * - c1 = −t′z · Δw, per reverse map
     - Q4.44 signed
     - Code term of that denominator
   * - g = w_far / Δw
     - Q20.8 unsigned
     - Offset of the code in the eye inverse depth
   * - Blend weight of reference 0, per eye
     - 11 bits, 1024 is one
     - Blender
   * - Displacement bound, per forward map
     - 16-bit rows, rounded up, saturated at 65535
     - Pose flag
   * - Displacement bound, per history map
     - 16-bit rows, rounded up, saturated at 65535
     - History band flag

4 Transform generator
=====================

The generator computes every table entry from the job registers in IEEE 754
binary64 arithmetic, with round to nearest even, no fused multiply-add, and
subnormal results flushed to zero (none occur in range). A register value
converts to binary64 exactly. An entry is ``round_half_away(value · 2^F)``
saturated to 48 bits, where F is the entry's fraction width. The operation
order is fixed by the list of section 7, so the reference model computes the
same entries with plain ``double`` arithmetic, compiled without contraction.

Over the operating range the table entries are the correctly rounded exact
values, except where the exact value lies within a few units in the last place
of binary64 of a rounding half-way point, where an entry can differ by one
unit. The measured position errors of section 7.9 include this case.

A zero translation gives exactly zero increments, so pure rotation gives a map
that does not depend on the code. An identity pose (an eye with the pose and
intrinsics of a reference) gives exactly the identity map when the shared
rotation is exactly orthogonal in Q2.30, as R = I is. A general rotation
matrix in Q2.30 is not exactly orthogonal, so the relative rotation differs
from the identity by about 2^-30, and the base entries can then differ from
the identity by a few hundred units (well under 1/1000 pixel).

5 Per-pixel evaluation
======================

5.1 Projective evaluator
------------------------

For pixel (x, y) with code d and a map (H0, H1) the evaluator computes:

1. A = H0 · (x, y, 1) and B = H1 · (x, y, 1) exactly. Along a row it adds the
   first column once per pixel and reloads the sums every 64 pixels with exact
   products, so the result equals the exact product. In the reverse
   evaluators the position is that of section 5.6, x = px · 2^-18 and
   y = py · 2^-18, and step 1 is formed as described below.
2. X = A0 + ((d · B0) >>> 12), Y = A1 + ((d · B1) >>> 12), W = A2 + d · B2.
   X and Y have 28 fraction bits and W has 44. X, Y and W are reduced to signed
   52 bits (two's complement wrap), which tables from the operating range never
   reach.
3. If W ≤ 0 the point is behind the camera and the pixel is not mapped. If
   W ≥ 2^47 it does not fit the 48-bit reciprocal input and the pixel is not
   mapped either.
4. Xt = X >>> 12 and Yt = Y >>> 12, with 16 fraction bits.
5. The reciprocal unit (section 5.2) returns the position p of the leading one
   of W and a 31-bit mantissa r with 30 fraction bits, so that
   1/W ≈ r · 2^(44 − p − 30).
6. If p < 30 (W below 2^-14) the pixel is not mapped. Otherwise, with
   sh = p − 6, u = rhu(Xt · r, sh) and v = rhu(Yt · r, sh), positions with 8
   fraction bits. A position outside the signed 24-bit range is not mapped.
7. The forward target pixel is tx = rhu(Xt · r, sh + 8) and
   ty = rhu(Yt · r, sh + 8), for the pixels that step 6 maps.

A reverse evaluator forms the sums A′ = H0 · (px, py, 2^18) and
B′ = H1 · (px, py, 2^18) exactly. It reloads them at the first pixel of every
cell from the cell's seed and adds H0 · (dx, dy, 0) and H1 · (dx, dy, 0) once
per pixel, so the running sums equal the direct products. Its accumulators are
therefore MESH_FRAC = 18 bits wider than in forward use. Rows 0 and 1 of A′
have 46 fraction bits, row 2 has 62, and rows 0 and 1 of B′ have 58. They are
truncated back to the formats of step 2, A = A′ >>> 18 and B = B′ >>> 18, and
steps 2 to 6 follow unchanged. When px and py are multiples of 2^18, as with
the mesh disabled, the shift drops only zeros, so A and B equal the products
at integer pixels and every output equals release 1.0's bit for bit.

5.2 Reciprocal
--------------

The reciprocal of a positive 48-bit value x is formed in four steps:

1. p is the index of the leading one of x, and m is the 31-bit mantissa
   ``(x << (47 − p))[47:17]``, with its leading one at bit 30.
2. The seed is r0 = SEED[m[29:20]], from a table of 1024 entries of 16 bits,
   SEED[i] = ⌊2^27 / (2049 + 2i) + 1/2⌋, the rounded reciprocal of the
   interval's midpoint (SEED[0] = 65504, SEED[1023] = 32776).
3. One Newton-Raphson step: t = (m · r0) >> 16, e = 2^31 − t.
4. r = (r0 · e) >> 16.

The seed's relative error is below 2^-11 (half an interval of 2^-10, divided by
a value of at least one) plus 2^-17 for its rounding. The Newton-Raphson step
squares it, and the two truncations add 2^-29, so the relative error of r is
below 2^-21.9.

5.3 Forward warp
----------------

The target pixel (tx, ty) of section 5.1, step 7, is the product Xt · r
rounded half up to the nearest pixel in one step. It is not taken from u and
v, because a second rounding would move a position that lies less than 1/512
pixel below a half-pixel boundary one pixel over. For example, a product just
below 10.5 pixels gives u = 2688 (10.5 pixels) and tx = 10, while a product
exactly on 10.5 pixels or above it gives the same u and tx = 11. With b the
bit sh − 1 of Xt · r, the first bit that the rounding of u discards, the same
pixel is tx = (u + 128 − b) >>> 8, and likewise for ty.

A source pixel is checked in the following order:

1. Code 0, or a pixel not mapped by the evaluator, is skipped and not counted.
2. A target outside 0 ≤ tx < W and 0 ≤ ty < H is skipped and not counted.
3. A target with \|ty − s\| > BAND, for source row s, is dropped and counted once.
4. Otherwise the band entry at (tx, ty) becomes the larger of its key and the
   key {d, inverted tag} of the source pixel (section 9.2). Entries start at
   code 0 and tag 0. With strips disabled every tag is 0, and the entry keeps
   the larger code.

5.4 Reverse warp and sampling
-----------------------------

The reverse evaluator returns (u, v) in the reference. The bilinear sampler
uses six fraction bits, p = (u + 2) >>> 2, so the integer sample is p >>> 6 and
the weight fx = p & 63. The luma result is

    Y = ((64 − fx)(64 − fy) L00 + fx (64 − fy) L01 + (64 − fx) fy L10 + fx fy L11 + 2048) >> 12

in 10 bits. On chroma sites the chroma position is (u + 4) >>> 3 with six
fraction bits at chroma resolution, and Cb and Cr use the same formula. Off
chroma sites the Cb and Cr outputs are 0.

The footprint's integer position is x0 = p >>> 6 and y0 = q >>> 6, with
q = (v + 2) >>> 2. Its columns are x0 and x0 + 1 and its rows r0 = y0 and
r1 = y0 + 1, each clamped to the frame. With a = lo_eff − BAND − 1 and
b = y_top + BAND + 1 for the output row (interface document, section 6.2.2),
the pixel becomes a hole and one window drop is counted when r0 < a or r1 > b.
With the mesh disabled lo_eff = y_top = t for eye row t. On chroma sites the
rows cr0 and cr1 are formed the same way from (v + 4) >>> 3, clamped to 0 to
H/2 − 1, and the CbCr window runs from ⌊a/2⌋ to ⌊b/2⌋ + 1.

The CbCr window check cannot fail when the luma check passes, so only the luma
check is built. The chroma row cy0 = ⌊(v + 4)/512⌋ and the luma row
y0 = ⌊(v + 2)/256⌋ differ only by their rounding offsets, which are less than
one luma row apart, so ⌊y0/2⌋ ≤ cy0 ≤ ⌊(y0 + 1)/2⌋. A luma pass, a ≤ r0 and
r1 ≤ b, then gives ⌊a/2⌋ ≤ cr0 and cr1 ≤ ⌊b/2⌋ + 1 with clamping included.
Every window drop therefore has a luma cause, and a pixel never counts two.

A reverse-warped pixel is decided in the following order:

1. A pixel whose rounded position (rx, ry) of section 5.6 lies outside the eye
   view is outside. It is not a hole, reads nothing and is not counted.
2. A pixel with ry outside lo_eff to y_top makes a hole and counts one mesh
   drop.
3. Otherwise the code d is the filtered code at column rx of row ry.
4. Code 0 makes a hole, and a pixel not mapped by the evaluator makes a hole.
5. A window failure makes a hole and is counted.
6. A denominator of section 5.5 out of range makes a hole that is not counted.

With the mesh disabled steps 1 and 2 never apply and (rx, ry) is the pixel
itself.

5.5 Eye inverse depth
---------------------

The eye-frame inverse depth of a reverse-warped pixel, in code units, is
q = (g + d) · W / (c0 + d · c1), computed as follows:

1. den = c0 + d · c1 with 44 fraction bits. If den ≤ 0 or den ≥ 2^48 the
   pixel is a hole.
2. (rd, pd) = reciprocal(den), as in section 5.2.
3. nw = (g + (d << 8)) · (W >>> 24), with 28 fraction bits.
4. q = rhu(nw · rd, 10 + pd), in Q20.4, saturated to 2^24 − 1.

The relative error of q is below 2^-20. It serves only the comparisons of the
blender and the hole filler against their thresholds, which are whole code
units or more.

5.6 Mesh output position
------------------------

The position p of output pixel (X, Y) is formed in integers as follows. K(i, j)
is knot (i, j) of the eye's mesh, each coordinate the signed 32-bit word of the
mesh saturated to −2^20 to 2^20 − 1, in units of 2^-8 pixel. With the mesh
disabled K(i, j) = (8192 i, 8192 j), which is (32i, 32j) pixels. Operations
apply to x and y alike.

1. j = Y >> 5 and fy = Y & 31.
2. For every knot column i from 0 to NK − 1, D_i = K(i, j + 1) − K(i, j),
   signed 22 bits.
3. P_i = 32 · K(i, j) + fy · D_i, signed 26 bits with 13 fraction bits. The
   hardware adds D_i to P_i from one row to the next within a cell row, which
   gives the same value.
4. The range of row Y is lo = min rhu(P_i.y, 13) and hi = max rhu(P_i.y, 13)
   over all i.
5. Pixel X lies in cell c = X >> 5 at fx = X & 31. The cell's seed is
   (32 · P_c.x, 32 · P_c.y) and its step is
   (P_(c+1).x − P_c.x, P_(c+1).y − P_c.y), both with MESH_FRAC = 18 fraction
   bits.
6. (px, py) = seed + fx · step, signed 31 bits with 18 fraction bits, carried
   in 32-bit fields.
7. rx = rhu(px, 18) and ry = rhu(py, 18). The pixel is outside when rx < 0,
   rx > W − 1, ry < 0 or ry > H − 1.

Steps 3 and 6 are the bilinear interpolation of the four knots of the cell,
scaled by 2^10, so no step rounds. Between the knots of a cell p is linear
along the row, which is why every rx and ry of the row lies between the rounded
values of the knot columns. With the mesh disabled px = X · 2^18 and
py = Y · 2^18, so rx = X and ry = Y.

The double-precision path of the model interpolates the same saturated knots
bilinearly in binary64. Whether it applies the weights as fractions of 32 or
as integers, every intermediate value is a multiple of 2^-18 pixel below 2^23
pixels in magnitude, which binary64 holds exactly, so both paths start from
the same p.

6 Position error bound
======================

The bound on the error of a mapped position against the double-precision
mapping, over the operating range, is built term by term below. W ≥ 2^-6 and
\|u\| < 2^15 are the worst case of the range. For positions inside the frame
(\|u\| < 2^11) the same terms give a bound below 2^-8.

.. list-table::
   :header-rows: 1

   * - Term
     - Error in X or W
     - Error in u
   * - H0 entries, rows 0 and 1, times (x, y, 1)
     - 2^-29 · 4095 < 2^-17
     - 2^-11
   * - H1 entries, rows 0 and 1, times d · (x, y, 1)
     - 2^-41 · 4095 · 4095 < 2^-17
     - 2^-11
   * - Shift of d · B to 28 fraction bits
     - 2^-28
     - 2^-22
   * - With the mesh, truncation of A′ rows 0 and 1 to 28 fraction bits
     - 2^-28
     - 2^-22
   * - With the mesh, truncation of B′ rows 0 and 1 to 40 fraction bits, times d
     - 2^-40 · 4095 < 2^-28
     - 2^-22
   * - Truncation to Xt
     - 2^-16
     - 2^-10
   * - Row 2 entries (W)
     - 2^-45 · 8190 < 2^-32
     - \|u\| · 2^-32 / W ≤ 2^-11
   * - With the mesh, truncation of A′ row 2 to 44 fraction bits
     - 2^-44
     - \|u\| · 2^-44 / W ≤ 2^-23
   * - Reciprocal
     - relative 2^-21.9
     - \|u\| · 2^-21.9 ≤ 2^-6.9
   * - Rounding to 8 fraction bits
     -
     - 2^-9

The sum is below 0.0136 pixel, which is under 1/32 (0.03125) with a margin of
2.3. Inside the frame the reciprocal term falls to 2^-10.9 and the sum to below
0.006 pixel. The three truncations of the mesh add less than 2^-20.6 pixel,
which these sums already leave room for.

With the mesh the bound holds against the double-precision path that
interpolates the same saturated knots (section 5.6), for every output pixel
that is not outside and whose row is held. The position of such a pixel has
\|x\|, \|y\| < 2047.5, so \|x\| + \|y\| + 1 < 4096 and the rows for the table
entries hold as they stand. The interpolation itself is exact, and for integer
positions the truncations drop only zeros, so the mesh disabled gives release
1.0's positions bit for bit.

7 Transform generator operations
================================

7.1 Arithmetic
--------------

Every operation below is one IEEE 754 binary64 operation (``a*b``, ``a+b`` or
``a-b``), rounded to nearest even. There is no fused multiply-add. Products and
sums are commutative, so only the grouping matters, and the parentheses give
every grouping. Subnormal results are flushed to zero with their sign kept,
and subnormal operands read as zero, but no operation produces one in the
operating range. An operation whose result is discarded (a skipped bound
candidate, or a weight replaced because a distance is zero) may produce any
value, including one that C++ would give as an infinity or a NaN. The hardware
may interleave independent steps, which changes no result.

7.2 Reciprocal
--------------

The reciprocal rcp(a) of a normal operand a uses the sign bit s, the 11-bit
exponent field ef with E = ef − 1023, and the top seven fraction bits
i = a[51:45] (0 to 127). It is formed as follows:

1. The seed table holds SR[i] = ⌊(⌊2^18 / (257 + 2i)⌋ + 1) / 2⌋ in integer
   arithmetic, which equals round(2^17 / (257 + 2i)) and lies in 257 to 510.
2. The seed is y0 = (−1)^s · SR[i] · 2^(−9 − E), which is exact. Its exponent
   field is 2045 − ef and its fraction field is (SR[i] − 256) << 44.
3. Three iterations follow, each ``p = a*y``, ``e = 1.0 - p``, ``c = y*e``,
   ``y = y + c``.
4. rcp(a) is y after the third iteration.

7.3 Reciprocal square root
--------------------------

The reciprocal square root rsq(a) of a positive normal operand uses
E = ef − 1023, its parity par = E mod 2 (0 or 1, also for a negative E),
h = (E − par) / 2, and the top six fraction bits k = a[51:46] (0 to 63). It is
formed as follows:

1. With Q = (129 + 2k) · 2^par, the seed table holds SQ[par][k], the largest
   integer n with (2n − 1)^2 · Q ≤ 2^27. This equals round(512 / sqrt(Q / 128))
   and lies in 256 to 510.
2. The seed is y0 = SQ[par][k] · 2^(−9 − h), which is positive and exact.
3. ``ah = 0.5*a``, which is exact.
4. Three iterations follow, each ``p = y*y``, ``q = ah*p``, ``e = 1.5 - q``,
   ``y = y*e``.
5. rsq(a) is y after the third iteration. A square root is taken as
   ``a*rsq(a)``.

Both seeds have a relative error below 2^-7.4, so three iterations reach the
limit set by rounding.

7.4 Conversions and inputs
--------------------------

rha(v, F) is the integer nearest to v · 2^F (an exact scaling), with halves
rounded away from zero, saturated to −2^47 to 2^47 − 1. ceil(v) is the smallest
integer not below v.

The job's registers convert exactly to the binary64 inputs listed below.
Camera c is 0 for reference 0, 1 for reference 1, 2 for eye 0 and 3 for eye 1.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Input
     - Value
   * - ``fx_c``, ``fy_c``, ``cx_c``, ``cy_c``
     - Unsigned register / 2^16
   * - ``Rc[i][j]``
     - Signed register CAMc_R[3i + j] / 2^30
   * - ``tc[i]``
     - Signed register CAMc_T[i] / 2^20
   * - ``near``, ``far``
     - Unsigned register / 2^16
   * - ``Wd``, ``Hd``
     - Width and height
   * - ``xW``, ``sH``
     - ``Wd - 1.0`` and ``Hd - 1.0``
   * - ``Dmax``
     - 2^DEPTH_BITS − 1
   * - ``LV``
     - The constant 1.0 / Dmax, correctly rounded

7.5 Intrinsics, depth and relative poses
----------------------------------------

Step numbers give a dependency order. The steps for the intrinsics and the
depth scale, for every camera c, are listed below.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Step
     - Operations
   * - 1
     - ``ifx_c = rcp(fx_c)``, ``ify_c = rcp(fy_c)``
   * - 2
     - ``ax_c = cx_c*ifx_c``, ``ay_c = cy_c*ify_c``
   * - 3
     - ``wn = rcp(near)``, ``wf = rcp(far)``
   * - 4
     - ``dw = (wn - wf)*LV``
   * - 5
     - ``g = wf*rcp(dw)``

The relative pose of every reference r and eye e is formed as listed below,
with E = 2 + e the eye's camera index and i, j from 0 to 2.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Step
     - Operations
   * - 6
     - ``dl[i] = tr[i] - tE[i]``
   * - 7
     - ``R[i][j] = ((RE[0][i]*Rr[0][j]) + (RE[1][i]*Rr[1][j])) + (RE[2][i]*Rr[2][j])``
   * - 8
     - ``t[i] = ((RE[0][i]*dl[0]) + (RE[1][i]*dl[1])) + (RE[2][i]*dl[2])``
   * - 9
     - ``u[i] = ((Rr[0][i]*dl[0]) + (Rr[1][i]*dl[1])) + (Rr[2][i]*dl[2])``

R and t are the forward pose (eye point = R · reference point + t). The
reverse pose uses R′ = Rᵀ, which is exact because each sum of step 7 runs over
the same products in the same order, and t′ = −u.

7.6 Forward and reverse maps
----------------------------

The forward map F[2r + e], from reference r to eye camera E, is formed as
listed below.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Step
     - Operations
   * - 10
     - ``G[0][j] = (fx_E*R[0][j]) + (cx_E*R[2][j])``, ``G[1][j] = (fy_E*R[1][j]) + (cy_E*R[2][j])``, ``G[2][j] = R[2][j]``
   * - 11
     - ``kt[0] = (fx_E*t[0]) + (cx_E*t[2])``, ``kt[1] = (fy_E*t[1]) + (cy_E*t[2])``, ``kt[2] = t[2]``
   * - 12
     - For i = 0 to 2: ``H0[i][0] = G[i][0]*ifx_r``, ``H0[i][1] = G[i][1]*ify_r``, ``b[i] = (G[i][2] - (G[i][0]*ax_r)) - (G[i][1]*ay_r)``, ``H0[i][2] = b[i] + (wf*kt[i])``, ``H1[i][2] = dw*kt[i]``, and ``H1[i][0] = H1[i][1] = 0``

The reverse map V[2e + r], from eye camera E to reference r, is formed as
listed below.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Step
     - Operations
   * - 13
     - ``M[0][j] = (fx_r*R[j][0]) + (cx_r*R[j][2])``, ``M[1][j] = (fy_r*R[j][1]) + (cy_r*R[j][2])``, ``n[j] = R[j][2]``
   * - 14
     - ``ku[0] = (fx_r*u[0]) + (cx_r*u[2])``, ``ku[1] = (fy_r*u[1]) + (cy_r*u[2])``
   * - 15
     - For i = 0, 1: ``N[i][j] = (u[2]*M[i][j]) - (ku[i]*n[j])``, ``A[i][j] = M[i][j] + (wf*N[i][j])``, ``B[i][j] = dw*N[i][j]``. Then ``A[2][j] = n[j]``
   * - 16
     - For i = 0 to 2: ``H0[i][0] = A[i][0]*ifx_E``, ``H0[i][1] = A[i][1]*ify_E``, ``H0[i][2] = (A[i][2] - (A[i][0]*ax_E)) - (A[i][1]*ay_E)``
   * - 17
     - For i = 0, 1: ``H1[i][0] = B[i][0]*ifx_E``, ``H1[i][1] = B[i][1]*ify_E``, ``H1[i][2] = (B[i][2] - (B[i][0]*ax_E)) - (B[i][1]*ay_E)``. Then ``H1[2][j] = 0``
   * - 18
     - ``c0 = 1.0 + (u[2]*wf)``, ``c1 = u[2]*dw``

The constants of step 18 equal 1 − t′z · w_far and −t′z · Δw.

7.7 Weights, directions and displacement bound
----------------------------------------------

The blend weight of reference 0 for eye e and the expansion directions are
formed as listed below, with dl and t of the pair (r, e).

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Step
     - Operations
   * - 19
     - For r = 0, 1: ``s_r = ((dl[0]*dl[0]) + (dl[1]*dl[1])) + (dl[2]*dl[2])``
   * - 20
     - If s_0 and s_1 are both 0 the weight is 512, else if s_0 is 0 it is 1024, else if s_1 is 0 it is 0. Otherwise ``d_r = s_r*rsq(s_r)``, ``qw = d_1*rcp(d_0 + d_1)``, and the weight is min(1024, rha(qw, 10))
   * - 21
     - dir_left[2e + r] is set when ``t[0] < 0``. A value of −0.0 is not below 0

The displacement bound of forward map F[k] uses the binary64 H0 and H1 of step
12, not the table entries. Once per map, ``q = H0[1][1]``, ``t = H0[2][1]`` (a
map entry here, not the translation) and ``it = rcp(t)`` are formed, and m
starts at 0. Steps 22 to 26 then run for each of the four candidates
(x, dc) = (0.0, 1.0), (0.0, Dmax), (xW, 1.0) and (xW, Dmax).

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Step
     - Operations
   * - 22
     - ``y2 = H0[1][2] + (dc*H1[1][2])``, ``w2 = H0[2][2] + (dc*H1[2][2])``
   * - 23
     - ``p = (H0[1][0]*x) + y2``, ``r = (H0[2][0]*x) + w2``, also for x = 0.0
   * - 24
     - Row 0: if r > 0, m = max(m, ``abs(p*rcp(r))``), else m = max(m, 2^20)
   * - 25
     - Row H − 1: ``Y = p + (q*sH)``, ``Wh = r + (t*sH)``. If Wh > 0, m = max(m, ``abs((Y*rcp(Wh)) - sH)``), else m = max(m, 2^20)
   * - 26
     - Stationary point: ``D = (q*r) - (t*p)``. If D > 0 and t ≠ 0: ``S = D*rsq(D)``, ``ss = (S - r)*it``, and if also ss > 0 and ``(sH - ss)`` > 0, m = max(m, ``abs(((q + r) - (S + S))*it)``)
   * - 27
     - bound[k] = min(65535, ceil(m))
   * - 28
     - The pose flag is set when any bound[k] exceeds BAND

A candidate point behind the eye contributes 2^20, so it saturates the bound
at 65535 and sets the pose flag. Maximum and absolute value are exact, so the
order of the candidates is free.

7.8 Table entries
-----------------

The bank entries are converted as listed below. The zero entries of steps 12
and 17 are stored as exact zeros.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Step
     - Operations
   * - 29
     - Map entries of rows 0 and 1: rha(H, 28) for H0 and rha(H, 40) for H1. Row 2 of both: rha(H, 44)
   * - 30
     - qc[2e + r].c0 = rha(c0, 44), qc[2e + r].c1 = rha(c1, 44)
   * - 31
     - g = min(2^28 − 1, max(0, rha(g, 8)))

7.9 Measured results
--------------------

The generator's unit test (``make test-xfm``) gave the results below. Table
positions are evaluated exactly from the integer entries and compared with a
direct projection through the camera parameters.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Result
   * - Cycles from take to final forward maps
     - 667
   * - Cycles from take to final reverse maps 0, 1, 2 and 3
     - 877, 966, 1163 and 1242
   * - Cycles from take to final blend items of eyes 0 and 1
     - 1691 and 1695
   * - Cycles from take to valid bank
     - 2669
   * - Table position error, 687,276 samples at DEPTH_BITS 12 and BAND 32
     - 0.000008 pixel worst
   * - Table position error, 599,005 samples at DEPTH_BITS 8 and BAND 8
     - 0.000007 pixel worst
   * - Bound minus brute-force maximum displacement
     - 0 to 0.996 rows
   * - Reciprocal error in range
     - 1.22 units in the last place
   * - Reciprocal square root error in range
     - 1.87 units in the last place

7.10 History maps
-----------------

For a job whose history is usable (interface document, section 6.7.2) the
generator forms in the frame part one history map per eye, with the
forward-map program of section 7.6. The source camera is the current eye
E = 2 + e and the destination is the same eye of the previous job, moved into
the current rig by the rig motion. The far-plane term is zero and the depth
variable is q in code units, so H0 = K_D R K_S⁻¹ and H1 = Δw K_D t e3ᵀ, with
Δw the current job's ``dw``. The inputs beside those of section 7.4 are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Input
     - Value
   * - ``Rm[i][j]``
     - Signed register MOTION_R[3i + j] / 2^30
   * - ``tm[i]``
     - Signed register MOTION_T[i] / 2^20
   * - ``fx_P``, ``fy_P``, ``cx_P``, ``cy_P``, ``RP0[i][j]``, ``tP0[i]``
     - The registers of camera 2 + e of the previous job, kept in the frame record, converted as those of camera c

The steps for eye e are listed below. Steps 1 to 5 and 13 to 18 are those of
the current job.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Step
     - Operations
   * - 32
     - Previous eye in the current rig: ``RP[i][j] = ((Rm[i][0]*RP0[0][j]) + (Rm[i][1]*RP0[1][j])) + (Rm[i][2]*RP0[2][j])``, ``tP[i] = (((Rm[i][0]*tP0[0]) + (Rm[i][1]*tP0[1])) + (Rm[i][2]*tP0[2])) + tm[i]``
   * - 33
     - Steps 6 to 8 with the current eye as the source and the previous eye as the destination: ``dl[i] = tE[i] - tP[i]``, ``R[i][j] = ((RP[0][i]*RE[0][j]) + (RP[1][i]*RE[1][j])) + (RP[2][i]*RE[2][j])``, ``t[i] = ((RP[0][i]*dl[0]) + (RP[1][i]*dl[1])) + (RP[2][i]*dl[2])``
   * - 34
     - Steps 10 and 11 with ``fx_P``, ``fy_P``, ``cx_P`` and ``cy_P`` as the destination's intrinsics
   * - 35
     - Step 12 with ``ifx_E``, ``ify_E``, ``ax_E`` and ``ay_E`` as the source's, except ``H0[i][2] = b[i]``. ``H1[i][2] = dw*kt[i]`` as in step 12
   * - 36
     - Range of q: ``qhi`` starts at 0. For each reference r, with H0 row 2, c0 and c1 of the reverse map V[2e + r] from steps 13 to 18 formed with the job's own pose of reference r (CAMr_R and CAMr_T, also with strips enabled), for each corner (x, y) of (0.0, 0.0), (xW, 0.0), (0.0, sH) and (xW, sH) and each dc of 1.0 and Dmax: ``wv = ((H0[2][0]*x) + (H0[2][1]*y)) + H0[2][2]``, ``den = c0 + (dc*c1)``. If den ≤ 0, qhi = 16384.0. Otherwise, if wv > 0, qhi = max(qhi, ``((g + dc)*wv)*rcp(den)``), with g from step 5. Finally qhi = min(qhi, 16384.0)
   * - 37
     - Steps 22 to 27 on this map's H0 and H1, with the candidates (x, dc) = (0.0, 0.0), (0.0, qhi), (xW, 0.0) and (xW, qhi)
   * - 38
     - The history band flag is set when the bound of either eye exceeds BAND
   * - 39
     - Table entries by step 29

For a fixed pixel the eye inverse depth (g + d) · W / (c0 + d · c1) of
section 5.5 is monotonic in d while the denominator is positive, and it is
proportional to W, which is affine in the pixel, so its largest value over
the frame is reached at a corner at the nearest or the farthest code. Every
filled depth is one of the blended depths or a blend of two, or zero in a row
filled from the black of section 8.3, so the candidates of step 37 cover
every q that the temporal filler can map, and the bound is taken over the
eye's q and not over the reference codes. With strips enabled the strips'
reverse maps can produce depths slightly outside this range, because step 36
uses the job's reference poses.

8 Post-filter, blending and hole filling
========================================

8.1 Post-filter
---------------

The filtered key at (x, t) is the median of the nine keys at (x + i, t + j)
for i and j from −1 to 1, with coordinates clamped to the frame so that edge
rows and columns repeat. Holes enter as code 0 with tag 0. The code of the
result is the median of the nine codes, and its tag is that of the key it
copies (section 9.2).

8.2 Blender
-----------

The blender of eye e takes from each reference r a pixel P_r with a valid
bit and the fields Y, Cb, Cr and q. The weights are w0 = weight[e] and
w1 = 1024 − w0, X is the expansion width and T the depth threshold
(BLEND_THR). Each pixel is formed in the following steps:

1. The hole h_r(x) is the inverse of valid_r(x). With dir_left[2e + r] clear,
   the expanded hole is the OR of h_r(x − k) for k = 0 to X, and with it set,
   the OR of h_r(x + k). Positions outside 0 to OUT_W − 1, and outside
   pixels, count as valid. v_r is the inverse of the expanded hole.
2. If w0 = 1024 and valid_0 is set, P_0 is taken whole. Else if w1 = 1024 and
   valid_1 is set, P_1 is taken whole.
3. Otherwise the candidates are the references with v_r set, or, if there are
   none, those with valid_r set.
4. With two candidates, if \|q_0 − q_1\| > T the one with the larger q is taken
   whole. Otherwise every field F of Y, Cb, Cr and q is
   (w0 · F_0 + w1 · F_1 + 512) >> 10, and the pixel is valid.
5. With one candidate it is taken. With none the pixel is a hole.

A hole has every field zero. An outside pixel, which both references mark
alike, leaves the blender outside with every other field zero, and steps 2 to
5 do not apply to it.

8.3 Hole filler
---------------

The hole filler works on the blender output with the narrow-hole limit N
(1 to 4) and the background threshold G (BG_THR). A run is a maximal
horizontal sequence of holes [a, b] in a row, of length L = b − a + 1. A valid
pixel passes unchanged. Every hole pixel (x, t) of a run is filled as follows.

An outside pixel leaves the filler black, Y 0 and, on chroma sites, Cb 512
and Cr 512. It is neither a hole nor valid, and the filler treats it as the
frame edge. A run has a left border when a > 0 and (a − 1, t) is not outside,
and a right border when b < OUT_W − 1 and (b + 1, t) is not outside. Where a
rule below copies the filled pixel (x, t − 1) and that pixel is outside, it
copies black with q 0. With the mesh disabled no pixel is outside, and the
borders are those of the frame edges.

A run that has both borders and L ≤ N is narrow. Its candidates
are listed below, each with its value Y_k, depth q_k and distance dist_k.

.. list-table::
   :header-rows: 1

   * - Candidate
     - Pixel
     - Distance
   * - Left
     - (a − 1, t)
     - x − a + 1
   * - Right
     - (b + 1, t)
     - b + 1 − x
   * - Up, when t > 0 and (x, t − 1) is not outside
     - The filled output pixel (x, t − 1)
     - 1
   * - Down
     - The first valid blender pixel among (x, t + 1) and (x, t + 2) inside the frame
     - 1 or 2

With qmin the smallest q_k, every candidate with q_k > qmin + G is discarded.
The others get the weights wk = RW[dist_k] with RW[1..4] = 256, 128, 85, 64.
With S the sum of the weights and Num the sum of wk · Y_k, the filled value is
Y = (Num · RS[S] + 2^19) >> 20, where RS[S] = ⌊2^20 / S + 1/2⌋ is a constant
table. The filled depth is qmin.

Any other run is wide. A run with neither border copies Y, Cb, Cr and q of
the filled pixel (x, t − 1), or black (Y 0, Cb 512, Cr 512, q 0) in row 0. A
run with only a right border takes it, (b + 1, t), and one with only a left
border takes that one, (a − 1, t). Otherwise the left border is taken when
q(a − 1) < q(b + 1) and the right border when not, so the background (smaller
q) wins and a tie goes right. The taken pixel gives Y and the filled depth.
This is the horizontal background extrapolation of "A Real-Time High-Quality
Complete System for Depth Image-Based Rendering on FPGA" (section III-B), with
the eye inverse depth q in place of disparity. A run at a frame edge or next to
an outside pixel has at most one border and takes it without a depth compare.
An outside pixel is never the down candidate, because it is not valid.

Chroma pixel (j, i) is valid when the blender pixel at its site (2j, 2i) is
valid, and outside when that pixel is outside. Chroma runs are found along
chroma row i with width OUT_W/2 and the narrow limit ⌈N/2⌉, and are filled by
the same rules with these differences:

* The left and right candidates are the chroma borders, up is the filled
  chroma pixel (j, i − 1), and down is chroma row i + 1 only, when valid.
* The depth of a candidate is the blender q at its site, except that the up
  candidate uses the filled luma depth at (2j, 2i − 2).
* Cb and Cr are filled together with the same weights.
* A wide run copies Cb and Cr from the chosen border, and a chroma run with
  neither border copies the filled chroma pixel above (Cb and Cr 512 in row 0,
  or when that pixel is outside).

The output carries Y at every pixel, and Cb and Cr at even x of even rows
(0 elsewhere).

8.4 Wide runs against the double-precision path
-----------------------------------------------

The border of a wide run is chosen by an exact compare of two blended depth
codes, so the fixed-point path takes the same border as the double-precision
path unless the two depths lie within their rounding errors of each other.
Where both paths blend the same codes by the same branch of section 8.2, a
blended q of the fixed-point path lies within

    E = 1/16 + T/2048 + 2^-20 · q

code units of the double-precision value. The terms are the rounding of q to
Q20.4 in section 5.5 (1/32), the rounding of the blend (1/32), the 11-bit
weight applied to a depth difference of at most T, and the relative error of
section 5.5. A run with the same extent in both paths therefore takes the same
border wherever the double-precision depths of its two borders differ by more
than 2E. The model self-test ``wide_border_choice`` checks this on the scenes
of ``make test-model``.

The extent of a run has no such bound. A source whose exact position lies
within the position error of section 6 of a half-pixel boundary can round to
the neighbouring target pixel of section 5.3 in one path only. On the scenes of
``make test-model`` this happens to 14 of 541,545 mapped sources, all within
0.00002 pixel of the boundary (the self-test ``target_pixels``). Rounding the
target pixel from u instead would move 1,945 sources. The median of
section 8.1 can then end a hole one pixel earlier or later, and more readily in
an edge row or column, which its clamped window counts twice. Because a wide run
copies its border pixel, a shift of one pixel on a textured background changes
every filled pixel of the run, and in a frame of a few thousand pixels one such
run can move the Y-PSNR by 0.1 dB. No rule on the border compare removes this,
because the two paths then take their borders at different pixels. On the cases
that the top-level tests render, apart from the full-size frames, the model's
fixed-point Y-PSNR is at most 0.073 dB below the double-precision path, and at
most 0.024 dB outside the window-drop scene.

9 Per-strip poses
=================

9.1 Strip maps
--------------

With strips enabled the generator forms a frame part once per job and the
maps of every strip k of each reference r, all by the operations of section 7.
The inputs of a strip are the words E[0] to E[11] of its pose table entry
(interface document, section 3.3), converted exactly like the registers of
the same format, as listed below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Input
     - Value
   * - ``Rr[i][j]`` of strip k
     - Signed entry word E[3i + j] / 2^30
   * - ``tr[i]`` of strip k
     - Signed entry word E[9 + i] / 2^20

A strip whose entry came in a pose burst with an error response takes
``Rr`` and ``tr`` from the job's CAMr_R and CAMr_T instead. The steps of
section 7 are split between the frame and its strips as listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Steps
     - Formed
     - Pose of reference r
   * - 1 to 5 and 31 (intrinsics, depth scale, g)
     - Per frame
     - None
   * - 6, 8 and 19 to 21 (blend weights and expansion directions)
     - Per frame
     - The job's, CAMr_R and CAMr_T
   * - 6 to 18 (relative poses, forward and reverse maps, c0 and c1)
     - Per strip
     - The strip's
   * - 22 to 27 (displacement bound of each forward map)
     - Per strip
     - The strip's
   * - 28 (pose flag)
     - Per strip
     - Set when any of the four bounds of the strip exceeds BAND
   * - 29 and 30 (table entries)
     - Per strip
     - The strip's

Every grouping and every binary64 result within a step is that of section 7,
so a strip whose pose equals the job's gets exactly the maps, constants and
bounds of the frame in release 1.1. With strips disabled the frame has one
strip, whose pose is the job's. The bound of a strip uses the frame's
``sH = Hd - 1.0`` and so covers every row of the frame, as in release 1.1.

9.2 Depth key
-------------

The tag of a source pixel of row y is k mod 2, where k = min(⌊y / STRIP_ROWS⌋,
NS − 1) is its strip within the frame, and 0 with strips disabled. Its key is
the unsigned integer 2 · d + 1 − tag of DEPTH_BITS + 1 bits. An empty band
entry and a hole have key 1 (code 0, tag 0), and every valid code has a key of
2 or more.

The z-test of section 5.3 keeps the larger key. For keys a and b with codes
da and db, a > b whenever da > db, so the code it keeps is the largest code of
the source pixels, and of equal codes it keeps tag 0 when both tags occur. The
median of section 8.1 is the fifth largest of the nine keys. Its code ⌊key /
2⌋ is the fifth largest code, and its tag is 1 − (key mod 2).

9.3 Reverse evaluation
----------------------

An output row has one strip or two consecutive ones (interface document,
section 6.6.4). The reverse evaluator keeps the sums A′ and B′ of section 5.1
for the reverse map of each of them, reloaded from its own seed at the first
pixel of every cell and advanced by its own exact increments. For a pixel
whose code has tag τ it takes the sums of the strip of parity τ and follows
steps 2 to 6 of section 5.1 with them. The eye inverse depth of section 5.5
uses c0 and c1 of the same strip and the frame's g. The sums of the other
strip are exact as well, so the result equals, bit for bit, that of an
evaluator that holds the chosen strip's map alone. With one strip both sets
of sums are that strip's.

9.4 Error bound
---------------

The bound of section 6 holds for strip maps as it stands, because nothing in
it depends on where the pose comes from. Each strip's table entries have the
formats of section 3.1 and are rounded from binary64 values formed by the
operations of section 7 from a pose in the operating range. The running sums
of each strip are exact, and the per-pixel products, the reciprocal and the
final rounding apply to one strip's map per pixel. The generator figures of
section 7.9 were measured on release 1.1's program. The strip part uses the
same operations, and ``make test-xfm`` finds every map entry, c0, c1 and bound
of each strip equal to the model's, for strips whose entries differ from the
job's pose and for failed entries.

9.5 Double-precision path
-------------------------

The double-precision path of the model applies the pose of each strip. A
source pixel of row y is mapped with the pose of its strip, and an eye pixel
at its stored key with the pose of the strip that the key's tag selects among
the strips of its output row, which is the strip of the source pixel that the
key came from. A strip whose entry failed uses the job's pose in both paths.
Every mapped position is then held to 1/32 pixel of this path, at every pixel
and for every STRIP_ROWS. The Y-PSNR target is judged against a true eye view
that the ray caster renders from references whose rows are each rendered from
the pose of their strip.

10 Temporal hole filling
========================

10.1 History word
-----------------

With temporal filling enabled every eye pixel of a frame writes one history
word, whether the frame's history was used or skipped. The pixel's depth q is
the eye inverse depth in Q20.4 that the hole filler passes on, which is the
blender's q for a pixel that a reference saw and the filled depth of section
8.3 for any other. With qi = min(8191, rhu(q, 4)) the word is formed as listed
below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Pixel
     - Word {age[2:0], qi[12:0]}
   * - Seen by a reference (valid blender pixel)
     - {0, qi}
   * - Filled from the history
     - {1 + the largest age of its four luma words, qi}
   * - Filled spatially
     - 0

The luma words of a pixel that takes the history have ages below the age
limit L, which is at most 7, so the new age never exceeds 7. A seen pixel with
qi = 0 writes a zero word, which serves as no history.

10.2 History evaluator
----------------------

The temporal filler of eye e maps every filled pixel (x, t) of its eye row t
into the previous frame of the same eye with the eye's history map (H0, H1)
of section 7.10, which has the formats of a forward map (section 3.1), so
only the third column of H1 is non-zero. Its depth input is the pixel's q
instead of a code, and the steps below follow section 5.1.

1. If q ≥ 2^18 (16384 code units) the pixel is not mapped. Otherwise the
   evaluator takes qh = q as an 18-bit unsigned value in Q14.4.
2. A = H0 · (x, t, 1) exactly, as in forward use, and B = (H1[0][2],
   H1[1][2], H1[2][2]), the 48-bit table entries.
3. X = A0 + ((qh · B0) >>> 16), Y = A1 + ((qh · B1) >>> 16) and
   W = A2 + ((qh · B2) >>> 4). Each product of the 18-bit unsigned qh and a
   48-bit signed entry is exact in 66 bits signed, with 44 fraction bits in
   rows 0 and 1 and 48 in row 2. X and Y have 28 fraction bits and W has 44,
   and they are reduced to signed 52 bits as in section 5.1.
4. Steps 3 to 6 of section 5.1 follow unchanged. A pixel with W ≤ 0 or
   W ≥ 2^47, with p < 30, or with a position outside the signed 24-bit range
   is not mapped. Otherwise p′ = (u, v) is the position in the previous frame
   with 8 fraction bits, u = rhu(Xt · r, p − 6) and v = rhu(Yt · r, p − 6),
   where each product of a signed 40-bit Xt or Yt and the unsigned 31-bit r
   is exact in 71 bits signed.
5. The previous-eye inverse depth is q′ = min(2^24 − 1, rhu(qh · r, p − 14)),
   in Q20.4. The product qh · r is exact in 49 bits unsigned, and the shift
   p − 14 is at least 16.

The reciprocal is that of section 5.2 applied to W. Step 5 uses 1/W ≈
r · 2^(14 − p), with W in its 44-bit fraction scale, as steps 5 and 6 of
section 5.1 do.

10.3 Footprints
---------------

A mapped pixel first passes the frame check. With rx = (u + 128) >>> 8 and
ry = (v + 128) >>> 8, the pixel has no history when rx < 0, rx > W − 1,
ry < 0 or ry > H − 1.

The luma footprint follows section 5.4. With px = (u + 2) >>> 2 and
py = (v + 2) >>> 2, six fraction bits, the integer position is x0 = px >>> 6
and y0 = py >>> 6 and the weights are fx = px & 63 and fy = py & 63. Its
columns c0 and c1 are x0 and x0 + 1, and its rows r0 and r1 are y0 and
y0 + 1, each clamped to 0 to W − 1 or 0 to H − 1. The window of eye row t runs
from a = t − BAND − 1 to b = t + BAND + 1, and the footprint leaves it when
r0 < a or r1 > b.

On a chroma site (x and t even) the chroma footprint is formed the same way
at chroma resolution from (u + 4) >>> 3 and (v + 4) >>> 3, six fraction bits
in chroma pixels. Its columns cc0 and cc1 are clamped to 0 to W/2 − 1 and its
rows cr0 and cr1 to 0 to H/2 − 1. The history band holds CbCr rows ⌊a/2⌋ to
⌊b/2⌋ + 1, and by the argument of section 5.4 a chroma footprint cannot leave
them when its luma footprint lies inside the window, so no chroma window check
is made.

The four luma samples and words are those of the previous frame at (c0, r0),
(c1, r0), (c0, r1) and (c1, r1). The four CbCr pairs are those at (cc0, cr0),
(cc1, cr0), (cc0, cr1) and (cc1, cr1), and the site word of pair (j, i) is the
history word of its co-sited luma pixel (2j, 2i) in the previous frame.

10.4 Availability
-----------------

A history row of the previous frame is available only when every write of it
returned OKAY and every read of it returned OKAY. With E(r) the write error
bit of luma row r of the previous frame of the eye (interface document,
section 6.7.3), the checks are as listed below. A span is a 256-byte burst,
which covers luma columns 128s to 128s + 127 of a luma or history row and
CbCr pairs 64s to 64s + 63 of a CbCr row.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Fails when
   * - Luma rows
     - E(r0) or E(r1) is set
   * - Luma spans
     - A read of the luma or the history plane returned an error for span c0 >> 7 or c1 >> 7 of row r0 or r1
   * - CbCr rows
     - E(2i) or E(2i + 1) is set for i = cr0 or cr1
   * - CbCr spans
     - A read of the CbCr plane returned an error for span cc0 >> 6 or cc1 >> 6 of CbCr row cr0 or cr1, or a read of the history plane did for span cc0 >> 6 or cc1 >> 6 of luma row 2 · cr0 or 2 · cr1

The content that a failed read leaves in the band is never used.

10.5 Word checks
----------------

A history word h = {age, qi} passes when all of the conditions below hold,
with L the age limit (AGE_LIMIT, 1 to 7) and T the history depth threshold
(HIST_THR, Q20.4).

* h ≠ 0.
* age < L.
* \|(qi << 4) − q′\| ≤ T, computed exactly.

All four words of a footprint are checked, also those whose bilinear weight is
zero.

10.6 Selection
--------------

A pixel that a reference saw passes the temporal filler unchanged. A filled
pixel of a frame whose history is not usable (temporal filling disabled, or
the history skipped at the take) keeps its spatial fill. Every other filled
pixel is decided in the order below, and the first step that applies ends the
decision for its luma.

1. A pixel not mapped by the evaluator (section 10.2) keeps its spatial fill.
2. A pixel that fails the frame check keeps its spatial fill.
3. A luma footprint outside the window keeps the spatial fill and counts one
   history drop.
4. A luma footprint that fails the luma row or luma span check keeps the
   spatial fill and counts one history drop.
5. A pixel any of whose four luma words fails the word checks keeps its
   spatial fill.
6. Otherwise the pixel takes the history luma, the bilinear sample of the
   previous frame's luma at its footprint by the formula of section 5.4, and
   its history word gets the age of section 10.1.

A chroma site whose luma took the history then decides its chroma in the
order below. Its Cb and Cr are otherwise those of the hole filler, and off
chroma sites they stay 0.

7. A chroma footprint that fails the CbCr row or CbCr span check keeps the
   hole filler's chroma and counts one history drop.
8. A pixel any of whose four site words fails the word checks, against the
   same q′, keeps the hole filler's chroma.
9. Otherwise Cb and Cr are the bilinear samples of the previous frame's CbCr
   pairs at the chroma footprint, by the formula of section 5.4.

A pixel therefore counts at most one history drop, and a drop is counted only
where the history exists but cannot be read: a footprint outside the window,
a row whose write failed, or a burst whose read failed. A pixel that is not
mapped or falls outside the previous frame, or whose words fail their checks,
is not counted. The hole filler runs before the temporal filler, so its own
use of the filled row above sees only spatial fills.

10.7 Error bound
----------------

The bound of section 6 applies to a history map term by term, with q below
2^14 code units in place of the code. Its terms are listed below, for
W ≥ 2^-6 and \|u\| < 2^15.

.. list-table::
   :header-rows: 1

   * - Term
     - Error in X or W
     - Error in u
   * - H0 entries, rows 0 and 1, times (x, y, 1)
     - 2^-29 · 4095 < 2^-17
     - 2^-11
   * - H1 entries, rows 0 and 1, times q
     - 2^-41 · 2^14 = 2^-27
     - 2^-21
   * - Shift of q · B to 28 fraction bits
     - 2^-28
     - 2^-22
   * - Truncation to Xt
     - 2^-16
     - 2^-10
   * - Row 2 entries (W), H0 times (x, y, 1) and H1 times q
     - 2^-45 · (4095 + 2^14) < 2^-30.6
     - \|u\| · 2^-30.6 / W ≤ 2^-9.6
   * - Shift of q · B2 to 44 fraction bits
     - 2^-44
     - 2^-23
   * - Reciprocal
     - relative 2^-21.9
     - \|u\| · 2^-21.9 ≤ 2^-6.9
   * - Rounding to 8 fraction bits
     -
     - 2^-9

The sum is below 0.0131 pixel, under 1/32 with a margin of 2.4. Inside the
frame (\|u\| < 2^11) it is below 0.0041 pixel. The row 2 term is the one
that grows with q, and it is what limits q to 2^14 code units: at the full
24-bit range of q it would reach 1/16 pixel.

The history word saturates at 8191 code units, and the limit lies above that.
Since q · Δw is the inverse depth 1/z in the eye, a word saturates for a
surface nearer the eye than z = 1 / (8191 · Δw), which is
near · far / (2 · (far − near)) mm at DEPTH_BITS 12 and 32 times less at
DEPTH_BITS 8. A saturated word passes the depth check only against a
threshold of the size of the difference. Temporal filling therefore serves
the whole depth range at DEPTH_BITS 12 only when the far plane lies at least
twice as far as the near plane.

The error of q′ is that of the reciprocal and of W, a relative error below
2^-20, and the depth check compares it with a threshold in code units.

10.8 Double-precision path
--------------------------

The double-precision path of the model maps each filled pixel with the
history map formed in binary64 by steps 32 to 35, without the rounding of
step 39, at the same q as the fixed-point path, and its history is its own
double-precision output of the previous frame. Every position that the
fixed-point path maps with a history map lies within 1/32 pixel of this path.
