#!/usr/bin/env python3
# ============================================================================
# mesh_grid.py : output grid meshes, knot files and row ranges
# ============================================================================

import math

import numpy as np

CELL = 32
CELL_LOG2 = 5
KNOT_BYTES = 8
KNOT_FRAC = 8
KNOT_BITS = 21
MESH_FRAC = KNOT_FRAC + 2 * CELL_LOG2

KINDS = ("identity", "radial", "pincushion", "minify", "minify16", "offset40", "offset512",
         "zrows", "zrows1", "rolled", "back", "partial", "apart", "guard", "unlit", "offset1", "crop",
         "upper")


# ============================================================================
# Knot grid
# ============================================================================
def knot_count(out_width, out_height):
    """Knots per row and knot rows of an output frame."""
    return out_width // CELL + 1, -(-out_height // CELL) + 1


def quantize(func, out_width, out_height):
    """Knots of p = func(X, Y) at every 32nd output pixel, rounded to KNOT_FRAC bits."""
    columns, rows = knot_count(out_width, out_height)
    grid_y, grid_x = np.mgrid[0:rows, 0:columns].astype(float) * CELL
    px, py = func(grid_x, grid_y)
    knots = np.stack([px, py], -1) * (1 << KNOT_FRAC)
    return np.floor(knots + 0.5).astype(np.int64)


def saturate(knots):
    limit = 1 << (KNOT_BITS - 1)
    return np.clip(knots, -limit, limit - 1)


def write_knots(path, knots):
    if (np.abs(knots) >= 1 << 31).any():
        raise ValueError("a knot does not fit 32 bits")
    knots.astype("<i4").tofile(path)


# ============================================================================
# Exact interpolation
# ============================================================================
def column_values(knots, out_height):
    """Knot column values P_i(Y) of every output row, CELL_LOG2 extra fraction bits."""
    k = saturate(knots)
    ys = np.arange(out_height)
    j = ys >> CELL_LOG2
    fy = (ys & (CELL - 1))[:, None, None]
    return CELL * k[j] + fy * (k[j + 1] - k[j])


def positions(knots, out_width, out_height):
    """p(X, Y) of every output pixel in pixels; exact, as the values stay below 2^53."""
    column = column_values(knots, out_height)
    xs = np.arange(out_width)
    i = xs >> CELL_LOG2
    fx = (xs & (CELL - 1))[None, :, None]
    p = CELL * column[:, i] + fx * (column[:, i + 1] - column[:, i])
    scale = 1.0 / (1 << MESH_FRAC)
    return p[..., 0] * scale, p[..., 1] * scale


def round_half_up(value):
    return np.floor(value + 0.5)


def row_ranges(knots, out_height, height):
    """Per output row: lit, clamped y_lo and y_hi, and the unclamped lo and hi."""
    column_y = column_values(knots, out_height)[..., 1]
    half = 1 << (KNOT_FRAC + CELL_LOG2 - 1)
    rounded = (column_y + half) >> (KNOT_FRAC + CELL_LOG2)
    lo = rounded.min(axis=1)
    hi = rounded.max(axis=1)
    lit = (hi >= 0) & (lo <= height - 1)
    return lit, np.clip(lo, 0, height - 1), np.clip(hi, 0, height - 1), lo, hi


def outside(px, py, width, height):
    rx, ry = round_half_up(px), round_half_up(py)
    return (rx < 0) | (rx > width - 1) | (ry < 0) | (ry > height - 1)


def widest_range(knots, out_height, height):
    lit, y_lo, y_hi, _, _ = row_ranges(knots, out_height, height)
    return int((y_hi - y_lo)[lit].max()) if lit.any() else -1


# ============================================================================
# Mesh kinds
# ============================================================================
def radial(width, height, k):
    cx, cy, half = width / 2.0, height / 2.0, height / 2.0

    def func(x, y):
        gain = 1.0 + k * ((x - cx) ** 2 + (y - cy) ** 2) / (half * half)
        return cx + (x - cx) * gain, cy + (y - cy) * gain
    return func


def strength(width, height, target, sign, limit):
    """Largest |k| whose widest clamped row range stays within target rows."""
    low, high = 0.0, limit
    for _ in range(40):
        middle = 0.5 * (low + high)
        knots = quantize(radial(width, height, sign * middle), width, height)
        if widest_range(knots, height, height) <= target:
            low = middle
        else:
            high = middle
    return sign * low


def foveal(size_in, size_out):
    """Separable map with unit slope at the centre that spans size_in over size_out pixels."""
    half_out = size_out / 2.0
    cubic = (size_in - size_out) / 2.0 / half_out ** 3
    centre_in = (size_in - 1) / 2.0

    def func(t):
        u = t - (size_out - 1) / 2.0
        return centre_in + u + cubic * u ** 3
    return func


def rotated(width, height, angle, shift=(0.0, 0.0)):
    cos, sin = math.cos(angle), math.sin(angle)
    cx, cy = width / 2.0, height / 2.0

    def func(x, y):
        return (cx + shift[0] + cos * (x - cx) - sin * (y - cy),
                cy + shift[1] + sin * (x - cx) + cos * (y - cy))
    return func


class Mesh:
    """Output size and the knots of both eyes."""

    def __init__(self, kind, out_width, out_height, knots, note=""):
        self.kind = kind
        self.out_width = out_width
        self.out_height = out_height
        self.knots = knots
        self.note = note


def make_mesh(kind, width, height, mesh_rows):
    """Mesh of a kind for a W x H eye view at a build of mesh_rows."""
    zrows = mesh_rows + 4
    same = None
    out_width, out_height = width, height
    note = ""

    if kind == "identity":
        same = lambda x, y: (x, y)
    elif kind == "radial":
        k = strength(width, height, zrows - 1, 1.0, 0.5)
        same = radial(width, height, k)
        note = "k %.5f" % k
    elif kind == "pincushion":
        corner = ((width / 2.0) ** 2 + (height / 2.0) ** 2) / (height / 2.0) ** 2
        k = strength(width, height, zrows - 1, -1.0, 0.6 / corner)
        same = radial(width, height, k)
        note = "k %.5f" % k
    elif kind == "minify":
        out_width = max(64, width // 2 // 64 * 64)
        out_height = max(2, height // 2 // 2 * 2)
        fx, fy = foveal(width, out_width), foveal(height, out_height)
        same = lambda x, y: (fx(x), fy(y))
    elif kind == "minify16":
        out_height = max(2, height // 16 // 2 * 2)
        same = lambda x, y: (x + 0.25, 16.0 * y + 7.5)
    elif kind in ("offset40", "offset512"):
        offset = 40 if kind == "offset40" else 512
        if kind == "offset512":
            out_width = max(64, width // 2 // 64 * 64)
            out_height = max(2, min(height - offset, 64))
        shift_x = (width - out_width) / 2.0
        same = lambda x, y: (x + shift_x, y + offset)
    elif kind in ("zrows", "zrows1"):
        # The last knot column sits at X = OUT_W, so the slope spreads the range over OUT_W.
        span = zrows - 1 if kind == "zrows" else zrows
        same = lambda x, y: (x, y + 0.25 + span * x / out_width)
    elif kind == "rolled":
        angle = math.asin(min(0.5, (zrows + 8.0) / width))
        same = rotated(width, height, angle)
        note = "roll %.2f deg" % math.degrees(angle)
    elif kind == "back":
        # Knot rows from the middle on step back by 48 rows: the cell row above them
        # climbs 16 rows, and later rows repeat rows that earlier ones released.
        turn = max(1, height // CELL // 2) * CELL

        def same(x, y):
            return x, np.where(y < turn, y, y - 48.0)
    elif kind == "unlit":
        same = lambda x, y: (x, y + 2.0 * height)
    elif kind == "upper":
        # Output rows through the last knot row of the upper half show the view, and the knot
        # rows below it lie a frame below the view, so every later output row is unlit.
        last = max(CELL, height // 2 // CELL * CELL)
        same = lambda x, y: (x, np.where(y <= last, y, y + 32.0 * height))
        note = "rows 0 to %d lit" % last
    elif kind == "partial":
        same = lambda x, y: (x + 0.3 * width + 0.37, y - 0.2 * height + 0.21)
    elif kind == "apart":
        out_height = max(2, height // 2 // 2 * 2)
        eye0 = lambda x, y: (x + 0.125, y + 0.375)
        eye1 = lambda x, y: (x + 0.125, y + height / 2.0 + 0.375)
        knots = [quantize(f, out_width, out_height) for f in (eye0, eye1)]
        return Mesh(kind, out_width, out_height, knots, "%d rows apart" % (height // 2))
    elif kind == "offset1":
        # Eye 1 looks 5/8 of the frame up, so it finishes its frame early, holding a strip
        # that the forward path left behind long before.
        offset = height * 5 // 8
        knots = [quantize(lambda x, y: (x, y), width, height),
                 quantize(lambda x, y: (x, y - offset), width, height)]
        return Mesh(kind, width, height, knots, "eye 1 at Y - %d" % offset)
    elif kind == "crop":
        out_height = max(2, height * 3 // 8 // 2 * 2)
        same = lambda x, y: (x, y)
    elif kind == "guard":
        cx, cy = width / 2.0, height / 2.0
        eye0 = lambda x, y: (cx + 0.8 * (x - cx), cy + 0.8 * (y - cy))
        knots = [quantize(eye0, width, height), quantize(lambda x, y: (x, y), width, height)]
        return Mesh(kind, width, height, knots, "eye 0 magnified 1.25")
    else:
        raise ValueError("unknown mesh kind %s" % kind)

    knots = quantize(same, out_width, out_height)
    return Mesh(kind, out_width, out_height, [knots, knots.copy()], note)


# ============================================================================
# Model-side figures of a mesh
# ============================================================================
def pace_slack(band):
    """Rows a mesh may fall behind the forward path before it holds a shared ring."""
    return min(band - 1, max(band, 16) - 8)


def summary(mesh, width, height, mesh_rows, band):
    """Widest clamped range, rows that exceed the ring or go back, and outside pixels."""
    zrows = mesh_rows + 4
    text = []
    for e, knots in enumerate(mesh.knots):
        lit, y_lo, y_hi, _, _ = row_ranges(knots, mesh.out_height, height)
        wide = int(((y_hi - y_lo) >= zrows)[lit].sum())
        released = np.maximum.accumulate(np.where(lit, y_lo, 0))
        back = int((lit[1:] & (y_lo[1:] < released[:-1])).sum())
        px, py = positions(knots, mesh.out_width, mesh.out_height)
        dark = int(outside(px, py, width, height).sum())
        widest = int((y_hi - y_lo)[lit].max()) if lit.any() else -1
        lead = np.where(lit, y_lo * width - np.arange(mesh.out_height) * mesh.out_width, -(1 << 40))
        ahead = np.maximum.accumulate(lead)
        pace = bool((lit[1:] & (lead[1:] < ahead[:-1] - pace_slack(band) * width)).any())
        text.append("eye %d widest range %d, %d rows wider than the ring, %d going back, "
                    "%d unlit rows, %d outside pixels%s" % (e, widest, wide, back, int((~lit).sum()),
                                                            dark, ", pace" if pace else ""))
    return "; ".join(text)
