=====================================
Farandole-DIBR arithmetic and accuracy
=====================================

1 Error budget
==============

The block maps every source pixel into each eye with a homography per depth
code, and every eye pixel back into each reference the same way. Because the
depth code is linear in inverse depth, the homogeneous point is exactly affine
in the code in both directions, so base plus code times increment adds no
approximation error. The remaining errors are the rounding of the table
entries, the truncation of the homogeneous coordinates before the division,
the reciprocal, and the final rounding of the position. Each is bounded below,
and their sum stays under 1/32 pixel with a margin of more than two.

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
   * - Pose of each camera relative to the rig
     - Rotation within ±10° about each axis, translation within ±40 mm per axis
   * - Near and far planes
     - 64 mm ≤ near < far ≤ 65535 mm
   * - Depth code
     - Every code from 1 to 2^DEPTH_BITS − 1
   * - Pixel coordinates
     - x up to MAX_WIDTH − 1, y up to 2047
   * - Mapped position
     - |u|, |v| below 2^15 pixels, and W ≥ 2^-6 (the point is at least 1/64 of its reference depth in front of the other camera)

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

3.2 Other frame constants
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
     - 16-bit rows, rounded up
     - Pose flag

4 Transform generator
=====================

The generator computes every table entry from the job registers in IEEE 754
binary64 arithmetic, with round to nearest even, no fused multiply-add, and
subnormal results flushed to zero (none occur in range). A register value
converts to binary64 exactly. An entry is ``round_half_away(value · 2^F)``
saturated to 48 bits, where F is the entry's fraction width. The operation
order is fixed, so the reference model computes the same entries with plain
``double`` arithmetic, compiled without contraction.

Binary64 carries 53 bits. The longest chain forms an entry from about forty
operations, so its relative error stays below 2^-45, which is below half a unit
of every entry format over the operating range. The entries are therefore the
correctly rounded values, except in the rare case where the exact value lies
within 2^-45 relative of a rounding boundary, where they may differ by one unit.
Both cases are within the per-entry error used in section 6.

An identity pose produces exactly 1 and 0 in every product and sum, so its
maps are exactly the identity, and a zero translation produces exactly zero
increments. Pure rotation therefore gives a map that does not depend on the
code.

5 Per-pixel evaluation
======================

5.1 Projective evaluator
------------------------

For pixel (x, y) with code d and a map (H0, H1) the evaluator computes:

1. A = H0 · (x, y, 1) and B = H1 · (x, y, 1) exactly. Along a row it adds the
   first column once per pixel and reloads the sums every 64 pixels with exact
   products, so the result equals the exact product.
2. X = A0 + ((d · B0) >>> 12), Y = A1 + ((d · B1) >>> 12), W = A2 + d · B2.
   X and Y have 28 fraction bits and W has 44.
3. If W ≤ 0 the point is behind the camera and the pixel is not mapped.
4. Xt = X >>> 12 and Yt = Y >>> 12, with 16 fraction bits.
5. The reciprocal unit (section 5.2) returns the position p of the leading one
   of W and a 31-bit mantissa r with 30 fraction bits, so that
   1/W ≈ r · 2^(44 − p − 30).
6. If p < 30 (W below 2^-14) the pixel is not mapped. Otherwise, with
   sh = p − 6, u = rhu(Xt · r, sh) and v = rhu(Yt · r, sh), positions with 8
   fraction bits. A position outside the signed 24-bit range is not mapped.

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

The target pixel is tx = (u + 128) >>> 8 and ty = (v + 128) >>> 8, the
position rounded half up to the nearest pixel.

5.4 Reverse warp and sampling
-----------------------------

The reverse evaluator returns (u, v) in the reference. The bilinear sampler
uses six fraction bits, p = (u + 2) >>> 2, so the integer sample is p >>> 6 and
the weight fx = p & 63. The luma result is

    Y = ((64 − fx)(64 − fy) L00 + fx (64 − fy) L01 + (64 − fx) fy L10 + fx fy L11 + 2048) >> 12

in 10 bits. On chroma sites the chroma position is (u + 4) >>> 3 with six
fraction bits at chroma resolution, and Cb and Cr use the same formula.

5.5 Eye inverse depth
---------------------

The eye-frame inverse depth of a reverse-warped pixel, in code units, is
q = (g + d) · W / (c0 + d · c1), computed as follows:

1. den = c0 + d · c1 with 44 fraction bits. If den ≤ 0 the pixel is a hole.
2. (rd, pd) = reciprocal(den), as in section 5.2.
3. nw = (g + (d << 8)) · (W >>> 24), with 28 fraction bits.
4. q = rhu(nw · rd, 10 + pd), in Q20.4, saturated to 2^24 − 1.

The relative error of q is below 2^-20. It serves only the comparisons of the
blender and the hole filler against their thresholds, which are whole code
units or more.

6 Position error bound
======================

The bound on the error of a mapped position against the double-precision
mapping, over the operating range, is built term by term below. W ≥ 2^-6 and
|u| < 2^15 are the worst case of the range. For positions inside the frame
(|u| < 2^11) the same terms give a bound below 2^-8.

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
   * - Truncation to Xt
     - 2^-16
     - 2^-10
   * - Row 2 entries (W)
     - 2^-45 · 8190 < 2^-32
     - |u| · 2^-32 / W ≤ 2^-11
   * - Reciprocal
     - relative 2^-21.9
     - |u| · 2^-21.9 ≤ 2^-6.9
   * - Rounding to 8 fraction bits
     -
     - 2^-9

The sum is below 0.0136 pixel, which is under 1/32 (0.03125) with a margin of
2.3. Inside the frame the reciprocal term falls to 2^-10.9 and the sum to below
0.006 pixel.
