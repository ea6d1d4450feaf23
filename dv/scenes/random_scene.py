#!/usr/bin/env python3
# ============================================================================
# random_scene.py : seeded random scenes, poses and bus settings
# ============================================================================

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mesh_grid  # noqa: E402
import raycast  # noqa: E402
import strip_motion  # noqa: E402

ROTATION_LIMIT = 10.0
TRANSLATION_LIMIT = 40.0
SHRINK = 0.9
EDGE_RUN = 5


# ============================================================================
# Surfaces
# ============================================================================
def panel(centre, size, yaw, pitch, material):
    rot = raycast.rotation(yaw=yaw, pitch=pitch)
    a = rot @ np.array([size[0], 0.0, 0.0])
    b = rot @ np.array([0.0, size[1], 0.0])
    p0 = np.asarray(centre, dtype=float) - a / 2 - b / 2
    return raycast.Quad(p0, a, b, material)


def random_surfaces(rng):
    materials = iter(rng.permutation(40) + 1)
    surfaces = []

    # back wall and floor
    wall_z = rng.uniform(2500.0, 5000.0)
    surfaces.append(panel([0.0, 0.0, wall_z], [14000.0, 14000.0],
                          rng.uniform(-25.0, 25.0), rng.uniform(-15.0, 15.0), next(materials)))
    floor_y = rng.uniform(350.0, 800.0)
    rise = rng.uniform(-300.0, 100.0)
    surfaces.append(raycast.Quad([-4000.0, floor_y, 400.0], [8000.0, 0.0, 0.0],
                                 [0.0, rise, wall_z - 400.0], next(materials)))

    # boxes
    for _ in range(rng.integers(1, 4)):
        centre = [rng.uniform(-700.0, 700.0), rng.uniform(-450.0, 250.0), rng.uniform(900.0, 2400.0)]
        size = rng.uniform(150.0, 550.0, 3)
        surfaces += raycast.box(centre, size, rng.uniform(-45.0, 45.0), next(materials))

    # slanted panels
    for _ in range(rng.integers(0, 3)):
        centre = [rng.uniform(-800.0, 800.0), rng.uniform(-500.0, 400.0), rng.uniform(800.0, 2600.0)]
        size = rng.uniform(300.0, 1100.0, 2)
        surfaces.append(panel(centre, size, rng.uniform(-60.0, 60.0), rng.uniform(-45.0, 45.0),
                              next(materials)))
    return surfaces


# ============================================================================
# Poses
# ============================================================================
def draw_unit_poses(rng):
    """Per camera yaw, pitch, roll and translation, each in [-1, 1] of its limit."""
    return [rng.uniform(-1.0, 1.0, 6) for _ in range(4)]


def make_cameras(unit_poses, scale, width, height, focal, centre_offset):
    cams = []
    for pose in unit_poses:
        angles = pose[:3] * ROTATION_LIMIT * scale
        trans = pose[3:] * TRANSLATION_LIMIT * scale
        cx = (width - 1) / 2.0 + centre_offset[0]
        cy = (height - 1) / 2.0 + centre_offset[1]
        cams.append(raycast.Camera(focal, focal, cx, cy, raycast.rotation(*angles), trans))
    return cams


def forward_rows(src, dst, xs, ys, inv_depth):
    """Target row of source pixels (xs, ys) at inverse depths, NaN where behind the eye."""
    ray = np.stack([(xs - src.cx) / src.fx, (ys - src.cy) / src.fy, np.ones_like(xs)], -1)
    world = (ray / inv_depth[..., None]) @ src.rot.T + src.trans
    local = (world - dst.trans) @ dst.rot
    with np.errstate(divide="ignore", invalid="ignore"):
        rows = dst.fy * local[..., 1] / local[..., 2] + dst.cy
    return np.where(local[..., 2] > 0, rows, np.nan)


def displacement_bound(cams, width, height, near, far):
    """Largest vertical displacement over a grid of the frame at the nearest and farthest depth."""
    xs, ys = np.meshgrid(np.linspace(0, width - 1, 9), np.linspace(0, height - 1, 9))
    worst = 0.0
    for r in range(2):
        for e in range(2):
            for w in (1.0 / near, 1.0 / far):
                rows = forward_rows(cams[r], cams[2 + e], xs, ys, np.full(xs.shape, w))
                if np.isnan(rows).any():
                    return math.inf
                worst = max(worst, float(np.max(np.abs(rows - ys))))
    return worst


def scene_drops(cams, surfaces, width, height, near, far, band):
    """Fraction of valid source pixels whose rounded target row lies beyond the band."""
    ys, xs = np.mgrid[0:height, 0:width].astype(float)
    beyond = valid = 0
    for r in range(2):
        dirs = cams[r].rays(width, height)
        best = np.full((height, width), np.inf)
        for quad in surfaces:
            lam, _, _ = quad.intersect(cams[r].trans, dirs)
            best = np.minimum(best, lam)
        ok = np.isfinite(best) & (best >= near) & (best <= far)
        for e in range(2):
            rows = forward_rows(cams[r], cams[2 + e], xs[ok], ys[ok], 1.0 / best[ok])
            inside = np.isfinite(rows) & (rows >= -0.5) & (rows < height - 0.5)
            beyond += int(np.sum(inside & (np.abs(np.floor(rows + 0.5) - ys[ok]) > band)))
            valid += int(np.sum(inside))
    return beyond / max(valid, 1)


# ============================================================================
# Edge scenes
# ============================================================================
def eye_point(cam, col, row, depth):
    """Rig point seen by a camera at pixel (col, row) and camera depth."""
    ray = np.array([(col - cam.cx) / cam.fx, (row - cam.cy) / cam.fy, 1.0])
    return cam.trans + cam.rot @ (ray * depth)


def eye_quad(cam, cols, rows, depth, material):
    """Fronto-parallel panel covering the given pixel span of a camera."""
    p0 = eye_point(cam, cols[0], rows[0], depth)
    a = eye_point(cam, cols[1], rows[0], depth) - p0
    b = eye_point(cam, cols[0], rows[1], depth) - p0
    return raycast.Quad(p0, a, b, material)


def edge_surfaces(rng, cams, width, height, near):
    """Back wall, and per eye a post beside its side edge and a bar beside its top or bottom edge.

    Each panel stands off its edge by less than its own parallax, so the wall
    that the eye sees between the panel and the edge is hidden from both references.
    """
    materials = iter(rng.permutation(40) + 1)
    wall_z = rng.uniform(2500.0, 5000.0)
    surfaces = [panel([0.0, 0.0, wall_z], [14000.0, 14000.0], rng.uniform(-10.0, 10.0),
                      rng.uniform(-10.0, 10.0), next(materials))]
    refs = (cams[0].trans + cams[1].trans) / 2.0
    for eye, cam in ((0, cams[2]), (1, cams[3])):
        depth = near * rng.uniform(1.02, 1.3)
        shift = np.abs(cam.trans - refs) * (1.0 / depth - 1.0 / wall_z)
        gap_x = cam.fx * shift[0] * rng.uniform(0.5, 0.95)
        gap_y = cam.fy * shift[1] * rng.uniform(0.5, 0.95)
        post = width * rng.uniform(0.1, 0.25)
        bar = height * rng.uniform(0.1, 0.2)
        lo, hi = sorted(rng.uniform(0.1, 0.9, 2))
        span_cols = [width * lo, width * max(hi, lo + 0.3)]
        lo, hi = sorted(rng.uniform(0.2, 0.8, 2))
        span_rows = [height * lo, height * max(hi, lo + 0.3)]
        if eye == 0:
            cols, rows = [gap_x, gap_x + post], [gap_y, gap_y + bar]
        else:
            cols = [width - 1 - gap_x - post, width - 1 - gap_x]
            rows = [height - 1 - gap_y - bar, height - 1 - gap_y]
        surfaces.append(eye_quad(cam, cols, span_rows, depth, next(materials)))
        surfaces.append(eye_quad(cam, span_cols, rows, depth, next(materials)))
    return surfaces


def first_hits(cam, surfaces, width, height):
    """Ray parameter (camera depth) of the nearest surface at every pixel."""
    dirs = cam.rays(width, height)
    best = np.full((height, width), np.inf)
    for quad in surfaces:
        lam, _, _ = quad.intersect(cam.trans, dirs)
        best = np.minimum(best, lam)
    return dirs, best


def hidden_from_references(cams, surfaces, width, height, near, far):
    """Per eye, the pixels whose surface point neither reference sees."""
    ref_depth = [first_hits(cams[r], surfaces, width, height)[1] for r in range(2)]
    hidden = []
    for eye in (2, 3):
        dirs, lam = first_hits(cams[eye], surfaces, width, height)
        valid = np.isfinite(lam) & (lam >= near) & (lam <= far)
        point = cams[eye].trans + dirs * np.where(valid, lam, near)[..., None]
        seen = np.zeros_like(valid)
        for r in range(2):
            local = (point - cams[r].trans) @ cams[r].rot
            with np.errstate(divide="ignore", invalid="ignore"):
                col = np.rint(cams[r].fx * local[..., 0] / local[..., 2] + cams[r].cx)
                row = np.rint(cams[r].fy * local[..., 1] / local[..., 2] + cams[r].cy)
            inside = (local[..., 2] > 0) & (col >= 0) & (col < width) & (row >= 0) & (row < height)
            rows = np.where(inside, row, 0).astype(int)
            cols = np.where(inside, col, 0).astype(int)
            depth = ref_depth[r][rows, cols]
            seen |= inside & (np.abs(depth - local[..., 2]) < 0.02 * local[..., 2])
        hidden.append(valid & ~seen)
    return hidden


def reaches_edges(hidden, run):
    """Hidden runs at the left edge and in row 0 of eye 0, the right edge and last row of eye 1."""
    def has_run(line):
        count = np.convolve(line.astype(int), np.ones(run, dtype=int), mode="valid")
        return bool((count == run).any())

    left = hidden[0][:, :run].all(axis=1).any()
    right = hidden[1][:, -run:].all(axis=1).any()
    return left and right and has_run(hidden[0][0]) and has_run(hidden[1][-1])


def edge_poses(rng):
    """References near the rig centre, eyes outside them on opposite diagonals."""
    unit = draw_unit_poses(rng)
    for pose in unit:
        pose[:3] *= 0.15
    for ref in (0, 1):
        unit[ref][3:] *= 0.25
    unit[2][3:5] = [-rng.uniform(0.6, 1.0), -rng.uniform(0.15, 0.5)]
    unit[3][3:5] = [rng.uniform(0.6, 1.0), rng.uniform(0.15, 0.5)]
    return unit


# ============================================================================
# Seeds
# ============================================================================
def draw_case(seed, max_width, band, beyond, edge, strip_plan=None):
    rng = np.random.default_rng(seed)
    # The widest frame is drawn more often than the others, as it meets the build's limits.
    width = max_width if rng.uniform() < 1.0 / 3.0 else 64 * int(rng.integers(1, max_width // 64))
    height = 2 * int(rng.integers(16, 65))
    jobs = int(rng.integers(1, 5))
    if edge:
        width = 64 * int(rng.integers(1, 3))
        height = 2 * int(rng.integers(20, 41))
        jobs = int(rng.integers(1, 3))
    if strip_plan is not None:
        height = strip_plan.frame_height(width)
    focal = max(64.0, width * rng.uniform(0.6, 1.0))
    centre_offset = rng.uniform(-0.05, 0.05, 2) * np.array([width, height])
    near = rng.uniform(350.0, 650.0)
    far = rng.uniform(6000.0, 9000.0)
    limit = band - 1.5

    # Strip seeds keep a third of the band for the head motion
    if strip_plan is not None:
        limit *= 2.0 / 3.0

    frames, scales = [], []
    for _ in range(jobs):
        surfaces = None if edge else random_surfaces(rng)
        for _ in range(200):
            unit = edge_poses(rng) if edge else draw_unit_poses(rng)
            if beyond:
                cams = make_cameras(unit, 1.0, width, height, focal, centre_offset)
                fraction = scene_drops(cams, surfaces, width, height, near, far, band)
                if 0.005 < fraction < 0.5:
                    scale = 1.0
                    break
                continue
            scale = 1.0
            cams = make_cameras(unit, scale, width, height, focal, centre_offset)
            while displacement_bound(cams, width, height, near, far) > limit and scale > 0.02:
                scale *= SHRINK
                cams = make_cameras(unit, scale, width, height, focal, centre_offset)
            if scale <= 0.02:
                continue
            if not edge:
                break
            surfaces = edge_surfaces(rng, cams, width, height, near)
            hidden = hidden_from_references(cams, surfaces, width, height, near, far)
            if reaches_edges(hidden, EDGE_RUN):
                break
        else:
            raise RuntimeError("seed %d: no pose fits after 200 draws" % seed)
        frame = raycast.Frame(cams, surfaces, width, height, near, far,
                              expand=int(rng.integers(0, 4)), narrow=int(rng.integers(1, 5)))
        frames.append(frame)
        scales.append(scale)

    bus = {
        "latency_min": int(rng.integers(200, 401)),
        "write_stall": int(rng.integers(0, 31)),
        "isp": str(rng.choice(["paced", "burst"])),
    }
    bus["latency_max"] = int(rng.integers(bus["latency_min"], 601))
    return frames, scales, bus


# ============================================================================
# Meshes
# ============================================================================
MESH_KINDS = ("off", "identity", "radial", "pincushion", "minify", "partial", "rolled", "zrows",
              "back", "offset40", "guard", "drawn")


def drawn_mesh(rng, width, height):
    """Output size drawn at random, an affine map with a small roll and a radial term."""
    out_width = 64 * int(rng.integers(1, width // 64 + 1))
    out_height = 2 * int(rng.integers(1, height // 2 + 1))
    scale = rng.uniform(0.8, 1.1) * np.array([width / out_width, height / out_height])
    roll = math.radians(rng.uniform(-2.0, 2.0))
    k = rng.uniform(-0.05, 0.05)
    shift = rng.uniform(-0.05, 0.05, 2) * np.array([width, height])
    cx, cy = out_width / 2.0, out_height / 2.0

    def func(x, y):
        u, v = (x - cx) * scale[0], (y - cy) * scale[1]
        gain = 1.0 + k * (u * u + v * v) / (height / 2.0) ** 2
        return (width / 2.0 + shift[0] + gain * (math.cos(roll) * u - math.sin(roll) * v),
                height / 2.0 + shift[1] + gain * (math.sin(roll) * u + math.cos(roll) * v))
    knots = mesh_grid.quantize(func, out_width, out_height)
    return mesh_grid.Mesh("drawn", out_width, out_height, [knots, knots.copy()],
                          "scale %.2f, roll %.2f deg, k %.3f" % (scale[1], math.degrees(roll), k))


def draw_meshes(seed, frames, mesh_rows):
    """Mesh kind and output size per job, from a stream of their own so that the scene stays that of
    the seed without a mesh."""
    rng = np.random.default_rng([seed, 1])
    for frame in frames:
        kind = str(rng.choice(MESH_KINDS))
        if kind == "drawn":
            frame.mesh = drawn_mesh(rng, frame.width, frame.height)
        else:
            frame.mesh = mesh_grid.make_mesh("identity" if kind == "off" else kind, frame.width,
                                             frame.height, mesh_rows)
        frame.mesh_en = kind != "off"


# ============================================================================
# Strips
# ============================================================================
STRIP_MOTIONS = ("yaw", "pitch", "shift", "combined")


class StripPlan:
    """STRIP_ROWS, frame height and head motion, from a stream of their own so that the
    draws of the seeds without strips stay as they are."""

    def __init__(self, seed, band, mesh_rows):
        self.rng = np.random.default_rng([seed, 2])
        self.strip_min = strip_motion.strip_min(band, mesh_rows)
        self.strip_rows = None

    def frame_height(self, width):
        """STRIP_MIN or twice it, at least STRIP_PIX_MIN pixels, and two or three strips with a
        last strip of up to half a strip more."""
        rows = self.strip_min
        while rows * width < strip_motion.STRIP_PIX_MIN:
            rows *= 2
        self.strip_rows = rows * int(self.rng.integers(1, 3))
        strips = int(self.rng.integers(2, 4))
        extra = 2 * int(self.rng.integers(0, self.strip_rows // 4 + 1))
        return strips * self.strip_rows + extra

    def apply(self, frame, band):
        """Strip poses of both references: the head motion at each strip's middle row applied to
        the job's reference pose, shrunk until every strip stays inside the band and the range."""
        kind = str(self.rng.choice(STRIP_MOTIONS))
        scale = self.rng.uniform(0.3, 1.0)
        amplitude = self.rng.uniform(0.2, 2.0)
        times = strip_motion.strip_times(frame.height, self.strip_rows)
        count = len(times)
        eyes = frame.cams[2:]
        limit = band - 1.5
        while True:
            strip_cams = []
            for ref in frame.cams[:2]:
                cams = []
                for t in times:
                    yaw, pitch, shift = strip_motion.head_motion(kind, t, count, scale, amplitude)
                    head = raycast.rotation(yaw, pitch)
                    cams.append(raycast.Camera(ref.fx, ref.fy, ref.cx, ref.cy, head @ ref.rot,
                                               head @ ref.trans + shift))
                strip_cams.append(cams)
            bound = max(displacement_bound([strip_cams[0][k], strip_cams[1][k]] + eyes, frame.width,
                                           frame.height, frame.near, frame.far) for k in range(count))
            angle, offset = strip_motion.range_excess(
                [(cam.rot, cam.trans) for cams in strip_cams for cam in cams], [eye.rot for eye in eyes])
            if bound <= limit and angle <= ROTATION_LIMIT and offset <= TRANSLATION_LIMIT:
                break
            if scale < 0.01:
                raise RuntimeError("no strip motion fits the band")
            scale *= SHRINK
        frame.strip_rows = self.strip_rows
        frame.strip_cams = strip_cams
        frame.strip_note = "%d strips of %d rows, %s motion at scale %.2f, bound %.1f rows" % (
            count, self.strip_rows, kind, scale, bound)


def harness_options(bus):
    return "--read-latency %d:%d --write-stall %d --isp %s" % (
        bus["latency_min"], bus["latency_max"], bus["write_stall"], bus["isp"])


def main():
    parser = argparse.ArgumentParser(description="Render one seeded random case folder.")
    parser.add_argument("--out", required=True, help="case folder to write")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--max-width", type=int, default=256)
    parser.add_argument("--band", type=int, default=32)
    parser.add_argument("--depth-bits", type=int, default=12)
    parser.add_argument("--beyond-band", action="store_true", help="draw poses that leave the band")
    parser.add_argument("--edge", action="store_true",
                        help="small frames with near panels whose holes reach the frame edges")
    parser.add_argument("--mesh", action="store_true", help="draw a mesh and output size per job")
    parser.add_argument("--mesh-rows", type=int, default=32, help="MESH_ROWS of the build")
    parser.add_argument("--strips", action="store_true",
                        help="draw STRIP_ROWS, the frame height and a head motion per job")
    args = parser.parse_args()
    if args.edge and args.beyond_band:
        parser.error("--edge keeps the poses inside the band")
    if args.strips and (args.edge or args.beyond_band):
        parser.error("--strips keeps the poses inside the band and the frames ordinary")

    strip_plan = StripPlan(args.seed, args.band, args.mesh_rows) if args.strips else None
    frames, scales, bus = draw_case(args.seed, args.max_width, args.band, args.beyond_band,
                                    args.edge, strip_plan)
    if args.mesh:
        draw_meshes(args.seed, frames, args.mesh_rows)
    if strip_plan is not None:
        for frame in frames:
            strip_plan.apply(frame, args.band)
    raycast.write_case(args.out, frames, args.depth_bits)
    with open(os.path.join(args.out, "options.txt"), "w") as out:
        out.write(harness_options(bus) + "\n")

    first = frames[0]
    bound = max(displacement_bound(f.cams, f.width, f.height, f.near, f.far) for f in frames)
    print("random_scene: seed %d, %d job(s) of %dx%d, focal %.1f, pose scale %s, bound %.1f rows, "
          "read latency %d to %d, write stall %d%%, isp %s"
          % (args.seed, len(frames), first.width, first.height, first.cams[0].fx,
             "/".join("%.2f" % s for s in scales), bound, bus["latency_min"], bus["latency_max"],
             bus["write_stall"], bus["isp"]))
    for j, frame in enumerate(frames):
        if frame.strip_rows:
            print("random_scene: job %d %s" % (j, frame.strip_note))
        if frame.mesh is not None:
            print("random_scene: job %d %s mesh, output %dx%d%s" % (
                j, frame.mesh.kind if frame.mesh_en else "disabled",
                frame.mesh.out_width if frame.mesh_en else frame.width,
                frame.mesh.out_height if frame.mesh_en else frame.height,
                ", " + frame.mesh.note if frame.mesh_en and frame.mesh.note else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
