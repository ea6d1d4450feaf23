#!/usr/bin/env python3
# ============================================================================
# raycast.py : ray-cast test scenes and write case folders
# ============================================================================

import argparse
import math
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import mesh_grid  # noqa: E402
import strip_motion  # noqa: E402

NUM_PLANES = 10
MESH_PLANES = 12
POSE_TABLES = 0x0800_0000
PIX_MAX = 1023
FOCAL_MIN = 64.0
ROT_MAX = 10.0
TRANS_MAX = 40.0


# ============================================================================
# Register formats
# ============================================================================
def q_unsigned(value, frac):
    reg = int(round(value * (1 << frac)))
    if reg < 0 or reg >= 1 << 32:
        raise ValueError("value %g does not fit an unsigned register" % value)
    return reg


def q_signed(value, frac):
    reg = int(round(value * (1 << frac)))
    if reg < -(1 << 31) or reg >= 1 << 31:
        raise ValueError("value %g does not fit a signed register" % value)
    return reg & 0xFFFFFFFF


def from_signed(reg, frac):
    if reg >= 1 << 31:
        reg -= 1 << 32
    return reg / float(1 << frac)


def rotation(yaw=0.0, pitch=0.0, roll=0.0):
    """Camera-to-rig rotation from angles in degrees (y down, z forward)."""
    a, b, c = (math.radians(v) for v in (yaw, pitch, roll))
    ry = np.array([[math.cos(a), 0, math.sin(a)], [0, 1, 0], [-math.sin(a), 0, math.cos(a)]])
    rx = np.array([[1, 0, 0], [0, math.cos(b), -math.sin(b)], [0, math.sin(b), math.cos(b)]])
    rz = np.array([[math.cos(c), -math.sin(c), 0], [math.sin(c), math.cos(c), 0], [0, 0, 1]])
    return ry @ rx @ rz


# ============================================================================
# Cameras
# ============================================================================
class Camera:
    """Pinhole camera held as register contents, rendered from their values."""

    def __init__(self, fx, fy, cx, cy, rot, trans):
        self.reg_fx = q_unsigned(fx, 16)
        self.reg_fy = q_unsigned(fy, 16)
        self.reg_cx = q_unsigned(cx, 16)
        self.reg_cy = q_unsigned(cy, 16)
        self.reg_rot = [q_signed(v, 30) for v in np.asarray(rot, dtype=float).reshape(9)]
        self.reg_trans = [q_signed(v, 20) for v in trans]

    @property
    def fx(self):
        return self.reg_fx / 65536.0

    @property
    def fy(self):
        return self.reg_fy / 65536.0

    @property
    def cx(self):
        return self.reg_cx / 65536.0

    @property
    def cy(self):
        return self.reg_cy / 65536.0

    @property
    def rot(self):
        return np.array([from_signed(r, 30) for r in self.reg_rot]).reshape(3, 3)

    @property
    def trans(self):
        return np.array([from_signed(r, 20) for r in self.reg_trans])

    def rays(self, width, height):
        """Rig-frame ray directions scaled so that camera z grows by one per unit."""
        ys, xs = np.mgrid[0:height, 0:width].astype(float)
        return self.rays_at(xs, ys)

    def rays_at(self, xs, ys):
        cam = np.stack([(xs - self.cx) / self.fx, (ys - self.cy) / self.fy, np.ones_like(xs)], -1)
        return cam @ self.rot.T


# ============================================================================
# Surfaces
# ============================================================================
class Quad:
    """Parallelogram p0 + u*a + v*b, u and v in [0, 1], with its own texture."""

    def __init__(self, p0, a, b, material):
        self.p0 = np.asarray(p0, dtype=float)
        self.a = np.asarray(a, dtype=float)
        self.b = np.asarray(b, dtype=float)
        self.normal = np.cross(self.a, self.b)
        self.material = material

    def intersect(self, origin, dirs):
        denom = dirs @ self.normal
        with np.errstate(divide="ignore", invalid="ignore"):
            lam = ((self.p0 - origin) @ self.normal) / denom
        point = origin + dirs * lam[..., None]
        rel = point - self.p0
        area = self.normal @ self.normal
        u = np.cross(rel, self.b) @ self.normal / area
        v = np.cross(self.a, rel) @ self.normal / area
        hit = (np.abs(denom) > 1e-12) & (lam > 0) & (u >= 0) & (u <= 1) & (v >= 0) & (v <= 1)
        s = u * np.linalg.norm(self.a)
        t = v * np.linalg.norm(self.b)
        return np.where(hit, lam, np.inf), s, t


def box(centre, size, yaw, material):
    """Six faces of a box turned about the vertical axis."""
    rot = rotation(yaw=yaw)
    half = np.asarray(size, dtype=float) / 2.0
    axes = [rot[:, k] * half[k] for k in range(3)]
    centre = np.asarray(centre, dtype=float)
    faces = []
    for k in range(3):
        i, j = [m for m in range(3) if m != k]
        for sign in (-1.0, 1.0):
            p0 = centre + sign * axes[k] - axes[i] - axes[j]
            faces.append(Quad(p0, 2 * axes[i], 2 * axes[j], material + k))
    return faces


def texture(material, s, t):
    """Smooth 10-bit YCbCr pattern in surface millimetres."""
    phase = 0.7 * material
    period = 170.0 + 50.0 * (material % 4)
    y = (480.0 + 60.0 * (material % 5)
         + 170.0 * np.sin(2 * np.pi * s / period + phase) * np.cos(2 * np.pi * t / (1.3 * period))
         + 90.0 * np.sin(2 * np.pi * (s + 0.6 * t) / (2.7 * period)))
    cb = 512.0 + 120.0 * np.sin(2 * np.pi * s / (2.1 * period) + 2 * phase) + 10.0 * material
    cr = 512.0 + 120.0 * np.cos(2 * np.pi * t / (2.4 * period) + phase) - 8.0 * material
    return y, cb, cr


# ============================================================================
# Rendering
# ============================================================================
def render(camera, surfaces, width, height, near, far, depth_bits, points=None):
    """Planes of a camera, or with points (x and y arrays) its view at those positions."""
    if points is None:
        dirs = camera.rays(width, height)
    else:
        dirs = camera.rays_at(*points)
        height, width = points[0].shape
    origin = camera.trans
    best = np.full((height, width), np.inf)
    luma = np.full((height, width), 64.0)
    cb = np.full((height, width), 512.0)
    cr = np.full((height, width), 512.0)
    for quad in surfaces:
        lam, s, t = quad.intersect(origin, dirs)
        nearer = lam < best
        if not nearer.any():
            continue
        y_q, cb_q, cr_q = texture(quad.material, s, t)
        best = np.where(nearer, lam, best)
        luma = np.where(nearer, y_q, luma)
        cb = np.where(nearer, cb_q, cb)
        cr = np.where(nearer, cr_q, cr)

    # Camera z equals the ray parameter because the ray has unit camera z
    code_max = (1 << depth_bits) - 1
    w_far = 1.0 / far
    dw = (1.0 / near - 1.0 / far) / code_max
    with np.errstate(divide="ignore"):
        w = 1.0 / best
    code = np.clip(np.rint((w - w_far) / dw), 1, code_max)
    valid = np.isfinite(best) & (best >= near) & (best <= far)
    depth = np.where(valid, code, 0).astype(np.uint16)

    def pix(plane):
        return np.clip(np.rint(plane), 0, PIX_MAX).astype(np.uint16)

    chroma = np.stack([pix(cb)[0::2, 0::2], pix(cr)[0::2, 0::2]], -1).reshape(height // 2, width)
    return pix(luma), chroma, depth


# ============================================================================
# Jobs and case folders
# ============================================================================
class Frame:
    def __init__(self, cams, surfaces, width, height, near, far, blend_thr=None, bg_thr=None,
                 expand=1, narrow=4):
        self.cams = cams
        self.surfaces = surfaces
        self.width = width
        self.height = height
        self.near = near
        self.far = far
        self.blend_thr = blend_thr
        self.bg_thr = bg_thr
        self.expand = expand
        self.narrow = narrow
        self.invalid_rows = {}
        self.mesh = None
        self.mesh_en = False
        self.strip_rows = None
        self.strip_cams = None
        self.strip_note = ""
        self.motion = None
        self.hist_thr = None
        self.age_limit = 3


def job_lines(frame, index, depth_bits):
    reg_near = q_unsigned(frame.near, 16)
    reg_far = q_unsigned(frame.far, 16)
    code_max = (1 << depth_bits) - 1
    blend_thr = frame.blend_thr if frame.blend_thr is not None else max(1.0, code_max / 128.0)
    bg_thr = frame.bg_thr if frame.bg_thr is not None else max(1.0, code_max / 64.0)
    lines = []
    for c, cam in enumerate(frame.cams):
        lines += ["CAM%d_FX %d" % (c, cam.reg_fx), "CAM%d_FY %d" % (c, cam.reg_fy),
                  "CAM%d_CX %d" % (c, cam.reg_cx), "CAM%d_CY %d" % (c, cam.reg_cy)]
        for k in range(9):
            lines.append("CAM%d_R%d%d 0x%08x" % (c, k // 3, k % 3, cam.reg_rot[k]))
        for k, axis in enumerate("XYZ"):
            lines.append("CAM%d_T%s 0x%08x" % (c, axis, cam.reg_trans[k]))
    lines += ["NEAR %d" % reg_near, "FAR %d" % reg_far, "WIDTH %d" % frame.width,
              "HEIGHT %d" % frame.height, "BLEND_THR %d" % int(round(blend_thr * 16)),
              "BG_THR %d" % int(round(bg_thr * 16)), "EXPAND %d" % frame.expand,
              "NARROW %d" % frame.narrow, "ISP_FRAME0 %d" % index, "ISP_FRAME1 %d" % index]

    # Every plane gets its own 256-byte aligned region, distinct per job
    stride = (2 * frame.width + 255) // 256 * 256
    region = (stride * frame.height + 0xFFFF) // 0x10000 * 0x10000
    planes = NUM_PLANES if frame.mesh is None and frame.motion is None else MESH_PLANES
    base = 0x10_0000_0000 // 16 + index * planes * region
    for p in range(NUM_PLANES):
        lines.append("PLANE%d_ADDR 0x%x" % (p, base + p * region))
        lines.append("PLANE%d_STRIDE %d" % (p, stride))
    if frame.motion is not None:
        rot, trans = frame.motion
        hist_thr = frame.hist_thr if frame.hist_thr is not None else max(1.0, code_max / 128.0)
        lines += ["TEMPORAL_EN 1", "HIST_THR %d" % int(round(hist_thr * 16)),
                  "AGE_LIMIT %d" % frame.age_limit]
        for k, value in enumerate(np.asarray(rot, dtype=float).reshape(9)):
            lines.append("MOTION_R%d%d 0x%08x" % (k // 3, k % 3, q_signed(value, 30)))
        for axis, value in zip("XYZ", trans):
            lines.append("MOTION_T%s 0x%08x" % (axis, q_signed(value, 20)))
        # History planes take the two regions that mesh planes take otherwise
        for e in range(2):
            lines.append("HIST%d_ADDR 0x%x" % (e, base + (10 + e) * region))
            lines.append("HIST%d_STRIDE %d" % (e, stride))
    if frame.strip_rows:
        lines += ["STRIP_EN 1", "STRIP_ROWS %d" % frame.strip_rows]
        for r in range(2):
            lines.append("POSE%d_ADDR 0x%x" % (r, POSE_TABLES + index * 0x10000 + r * 0x8000))
    if frame.mesh is None:
        return lines

    # Mesh planes: eye 1's stride has a spare 256 bytes so that both layouts are exercised
    mesh = frame.mesh
    out_width = mesh.out_width if frame.mesh_en else frame.width
    out_height = mesh.out_height if frame.mesh_en else frame.height
    columns, _ = mesh_grid.knot_count(out_width, out_height)
    knot_stride = (columns * mesh_grid.KNOT_BYTES + 255) // 256 * 256
    lines += ["MESH_EN %d" % int(frame.mesh_en), "OUT_WIDTH %d" % out_width,
              "OUT_HEIGHT %d" % out_height]
    for e in range(2):
        lines.append("PLANE%d_ADDR 0x%x" % (10 + e, base + (10 + e) * region))
        lines.append("PLANE%d_STRIDE %d" % (10 + e, knot_stride + 256 * e))
    return lines


def write_case(folder, frames, depth_bits):
    os.makedirs(folder, exist_ok=True)
    for j, frame in enumerate(frames):
        with open(os.path.join(folder, "job%d.txt" % j), "w") as out:
            out.write("\n".join(job_lines(frame, j, depth_bits)) + "\n")
        for c, cam in enumerate(frame.cams):
            if c < 2 and frame.strip_rows:
                luma, chroma, depth = render_strips(frame, c, depth_bits)
                write_pose_table(os.path.join(folder, "s%d_%d.raw" % (j, c)), frame.strip_cams[c])
            else:
                luma, chroma, depth = render(cam, frame.surfaces, frame.width, frame.height,
                                             q_unsigned(frame.near, 16) / 65536.0,
                                             q_unsigned(frame.far, 16) / 65536.0, depth_bits)
            if c < 2:
                for row in frame.invalid_rows.get(c, []):
                    depth[row, :] = 0
                stem = os.path.join(folder, "r%d_%d" % (j, c))
                depth.astype("<u2").tofile(stem + "_d.raw")
            else:
                stem = os.path.join(folder, "t%d_%d" % (j, c - 2))
                if frame.mesh_en:
                    luma, chroma = mesh_truth(frame, cam, c - 2, depth_bits)
                    mesh_grid.write_knots(os.path.join(folder, "k%d_%d.raw" % (j, c - 2)),
                                          frame.mesh.knots[c - 2])
            luma.astype("<u2").tofile(stem + "_y.raw")
            chroma.astype("<u2").tofile(stem + "_c.raw")


def render_strips(frame, ref, depth_bits):
    """Reference planes whose rows are each rendered from their strip's camera."""
    parts = []
    bounds = strip_motion.strip_bounds(frame.height, frame.strip_rows)
    for (first, last), cam in zip(bounds, frame.strip_cams[ref]):
        ys, xs = np.mgrid[first:last, 0:frame.width].astype(float)
        parts.append(render(cam, frame.surfaces, frame.width, frame.height,
                            q_unsigned(frame.near, 16) / 65536.0,
                            q_unsigned(frame.far, 16) / 65536.0, depth_bits, points=(xs, ys)))
    return tuple(np.concatenate(plane) for plane in zip(*parts))


def write_pose_table(path, cams):
    """One 64-byte entry per strip: rotation and translation words, then four unused words."""
    words = [cam.reg_rot + cam.reg_trans + [0] * 4 for cam in cams]
    np.array(words, dtype="<u4").tofile(path)


def mesh_truth(frame, cam, eye, depth_bits):
    """True eye view at p(X, Y) of every output pixel, black where p rounds outside the view."""
    mesh = frame.mesh
    px, py = mesh_grid.positions(mesh.knots[eye], mesh.out_width, mesh.out_height)
    luma, chroma, _ = render(cam, frame.surfaces, frame.width, frame.height,
                             q_unsigned(frame.near, 16) / 65536.0, q_unsigned(frame.far, 16) / 65536.0,
                             depth_bits, points=(px, py))
    dark = mesh_grid.outside(px, py, frame.width, frame.height)
    luma[dark] = 0
    sites = dark[0::2, 0::2]
    chroma = chroma.reshape(mesh.out_height // 2, mesh.out_width // 2, 2)
    chroma[sites] = 512
    return luma, chroma.reshape(mesh.out_height // 2, mesh.out_width)


# ============================================================================
# Room and default rig
# ============================================================================
def room(depth_offset=0.0, box_shift=(0.0, 0.0), box_yaw=30.0):
    """Back wall, a slanted plane and a box, in rig millimetres."""
    surfaces = [Quad([-4000, -4000, 2600 + depth_offset], [8000, 0, 0], [0, 8000, 0], 1)]
    surfaces.append(Quad([-900, 250, 900], [1100, 0, 0], [300, -150, 1400], 5))
    surfaces += box([box_shift[0] + 150, box_shift[1] - 60, 1000 + depth_offset],
                    [320, 320, 320], box_yaw, 10)
    return surfaces


def default_rig(size, eye_yaw=0.0, eye_pitch=0.0, eye_roll=0.0, head=(0.0, 0.0, 0.0)):
    focal = 0.8 * size
    centre = (size - 1) / 2.0
    refs = [Camera(focal, focal, centre, centre, rotation(), [x, 22.0, 12.0]) for x in (-34.0, 34.0)]
    head_rot = rotation(eye_yaw, eye_pitch, eye_roll)
    eyes = []
    for x in (-32.0, 32.0):
        pos = head_rot @ np.array([x, 0.0, 0.0]) + np.asarray(head)
        eyes.append(Camera(focal, focal, centre, centre, head_rot, pos))
    return refs + eyes


# ============================================================================
# Rigs sized to a build
# ============================================================================
def row_shift_max(src, dst, width, height, near, far):
    """Largest row displacement from src to dst over a grid of the frame at near and far."""
    xs = np.linspace(0.0, width - 1.0, 33)
    ys = np.linspace(0.0, height - 1.0, 33)
    gx, gy = np.meshgrid(xs, ys)
    ray = np.stack([(gx - src.cx) / src.fx, (gy - src.cy) / src.fy, np.ones_like(gx)], -1) @ src.rot.T
    worst = 0.0
    for z in (near, far):
        cam = (src.trans + z * ray - dst.trans) @ dst.rot
        if (cam[..., 2] <= 0).any():
            return math.inf
        row = dst.fy * cam[..., 1] / cam[..., 2] + dst.cy
        worst = max(worst, float(np.abs(row - gy).max()))
    return worst


def sized_rig(width, height, band, pose, near, far):
    """Rig of the nominal pose, shrunk until every forward map stays within 0.7 of the band.

    Vertical shifts grow with focal length and frame height, so a pose that suits a
    256-pixel frame would exceed the band at full width and only exercise the drop path.
    """
    yaw, pitch, roll, head = pose
    focal = max(FOCAL_MIN, 0.5 * width)
    centre_x, centre_y = (width - 1) / 2.0, (height - 1) / 2.0
    scale = 1.0
    while True:
        refs = [Camera(focal, focal, centre_x, centre_y, rotation(),
                       [x, 22.0 * scale, 12.0 * scale]) for x in (-34.0, 34.0)]
        head_rot = rotation(yaw * scale, pitch * scale, roll * scale)
        eyes = []
        for x in (-32.0, 32.0):
            pos = head_rot @ np.array([x, 0.0, 0.0]) + scale * np.asarray(head)
            eyes.append(Camera(focal, focal, centre_x, centre_y, head_rot, pos))
        shift = max(row_shift_max(r, e, width, height, near, far) for r in refs for e in eyes)
        if shift <= 0.7 * band:
            return refs + eyes
        scale *= 0.9


# ============================================================================
# Named scenes
# ============================================================================
def scene_general(args):
    if args.width:
        pose = (7.0, -2.5, 1.5, (12.0, -6.0, -18.0))
        cams = sized_rig(args.width, args.height, args.band, pose, 700.0, 6000.0)
        return [Frame(cams, room(), args.width, args.height, 700.0, 6000.0)]
    cams = default_rig(256, eye_yaw=7.0, eye_pitch=-2.5, eye_roll=1.5, head=(12.0, -6.0, -18.0))
    return [Frame(cams, room(), 256, 256, 700.0, 6000.0)]


def scene_multiframe(args):
    poses = [(5.0, 2.0, -1.0, (-10.0, 4.0, 8.0)), (-6.0, -2.0, 2.0, (15.0, -5.0, -10.0)),
             (9.0, 1.0, 0.5, (30.0, 2.0, 20.0))]
    frames = []
    if args.width:
        for k in range(args.frames):
            cams = sized_rig(args.width, args.height, args.band, poses[k % 3], 700.0, 6000.0)
            frames.append(Frame(cams, room(depth_offset=60.0 * k, box_shift=(40.0 * k, 0.0),
                                           box_yaw=30.0 + 10 * k), args.width, args.height,
                                700.0, 6000.0))
        return frames
    for k, (yaw, pitch, roll, head) in enumerate(poses):
        cams = default_rig(128, yaw, pitch, roll, head)
        frames.append(Frame(cams, room(depth_offset=60.0 * k, box_shift=(40.0 * k, 0.0),
                                       box_yaw=30.0 + 10 * k), 128, 128, 700.0, 6000.0))
    return frames


def scene_identity(args):
    size = 128
    focal, centre = 0.8 * size, (size - 1) / 2.0
    ref0 = Camera(focal, focal, centre, centre, rotation(), [0.0, 0.0, 0.0])
    ref1 = Camera(focal, focal, centre, centre, rotation(), [40.0, 0.0, 0.0])
    eye0 = Camera(focal, focal, centre, centre, rotation(), [0.0, 0.0, 0.0])
    eye1 = Camera(focal, focal, centre, centre, rotation(), [20.0, 5.0, 0.0])
    return [Frame([ref0, ref1, eye0, eye1], room(), size, size, 700.0, 6000.0)]


def scene_rotation(args):
    size = 128
    focal, centre = 0.8 * size, (size - 1) / 2.0
    ref0 = Camera(focal, focal, centre, centre, rotation(), [-34.0, 22.0, 12.0])
    ref1 = Camera(focal, focal, centre, centre, rotation(), [34.0, 22.0, 12.0])
    eye0 = Camera(focal, focal, centre, centre, rotation(8.0, -3.0, 2.0), [-34.0, 22.0, 12.0])
    eye1 = Camera(focal, focal, centre, centre, rotation(8.0, -3.0, 2.0), [30.0, 0.0, 0.0])
    return [Frame([ref0, ref1, eye0, eye1], room(), size, size, 700.0, 6000.0)]


def scene_band_edge(args):
    """Fronto-parallel walls displaced by exactly BAND and BAND + 1 rows."""
    width, height = args.width or 128, args.height or 128
    focal, centre_x, centre_y = 200.0, (width - 1) / 2.0, (height - 1) / 2.0
    shift = 40.0
    z_band = focal * shift / args.band
    z_over = focal * shift / (args.band + 1)
    ref0 = Camera(focal, focal, centre_x, centre_y, rotation(), [0.0, 0.0, 0.0])
    ref1 = Camera(focal, focal, centre_x, centre_y, rotation(), [40.0, 0.0, 0.0])
    eye0 = Camera(focal, focal, centre_x, centre_y, rotation(), [0.0, shift, 0.0])
    eye1 = Camera(focal, focal, centre_x, centre_y, rotation(), [40.0, -shift, 0.0])
    surfaces = [Quad([-5000, -5000, 3 * z_band], [10000, 0, 0], [0, 10000, 0], 1),
                Quad([-2000, -2000, z_band], [2000, 0, 0], [0, 4000, 0], 3),
                Quad([0, -2000, z_over], [2000, 0, 0], [0, 4000, 0], 7)]
    return [Frame([ref0, ref1, eye0, eye1], surfaces, width, height, 0.5 * z_over,
                  8 * z_band)]


def scene_full_pose(args):
    """Every camera at the limits of the pose range, one axis at a time and combined."""
    width, height = args.width or 256, args.height or 64
    focal = max(FOCAL_MIN, 0.5 * width)
    centre_x, centre_y = (width - 1) / 2.0, (height - 1) / 2.0
    near, far = 700.0, 6000.0

    def cam(angles, position):
        return Camera(focal, focal, centre_x, centre_y, rotation(*angles), position)

    rig = [cam((0.0, 0.0, 0.0), [x, 22.0, 12.0]) for x in (-34.0, 34.0)]

    # Eye poses: (yaw, pitch, roll) in degrees and position in mm
    single = [
        [((ROT_MAX, 0.0, 0.0), [-32.0, 0.0, 0.0]), ((0.0, -ROT_MAX, 0.0), [32.0, 0.0, 0.0])],
        [((0.0, 0.0, ROT_MAX), [-32.0, 0.0, 0.0]), ((0.0, 0.0, 0.0), [TRANS_MAX, 0.0, 0.0])],
        [((0.0, 0.0, 0.0), [-32.0, -TRANS_MAX, 0.0]), ((0.0, 0.0, 0.0), [32.0, 0.0, -TRANS_MAX])],
    ]
    rigs = [rig + [cam(*eye) for eye in eyes] for eyes in single]

    # Combined: references and eyes turned and moved to opposite corners of the range, then
    # the whole rig turned to one corner so that only the translations differ.
    corner = (ROT_MAX, -ROT_MAX, ROT_MAX)
    opposite = tuple(-a for a in corner)
    rigs.append([cam(opposite, [x, TRANS_MAX, TRANS_MAX]) for x in (-TRANS_MAX, TRANS_MAX)] +
                [cam(corner, [x, -TRANS_MAX, -TRANS_MAX]) for x in (-TRANS_MAX, TRANS_MAX)])
    rigs.append([cam(corner, [x, -TRANS_MAX, TRANS_MAX]) for x in (-TRANS_MAX, TRANS_MAX)] +
                [cam(corner, [x, TRANS_MAX, -TRANS_MAX]) for x in (-TRANS_MAX, TRANS_MAX)])

    # A wall running from just beyond the near plane to just inside the far plane across the
    # view gives nearly every depth code.
    surfaces = room() + [Quad([-0.95 * near, -3000.0, 1.01 * near],
                              [0.95 * far + 0.95 * near, 0.0, 0.99 * far - 1.01 * near],
                              [0.0, 3000.0, 0.0], 20)]
    return [Frame(cams, surfaces, width, height, near, far) for cams in rigs]


def scene_invalid_row(args):
    cams = default_rig(128, eye_yaw=-5.0, eye_pitch=2.0, eye_roll=-1.0, head=(-8.0, 5.0, 10.0))
    frame = Frame(cams, room(), 128, 128, 700.0, 6000.0)
    frame.invalid_rows = {0: [50], 1: [0, 77]}
    return [frame]


# ============================================================================
# Mesh scenes
# ============================================================================
MESH_POSES = [(7.0, -2.5, 1.5, (12.0, -6.0, -18.0)), (-6.0, -2.0, 2.0, (15.0, -5.0, -10.0)),
              (9.0, 1.0, 0.5, (30.0, 2.0, 20.0))]


def scene_mesh(args):
    """One job per kind of --mesh; the kind "off" is a job with the mesh disabled.

    With --strips every job is also a rolling-shutter frame of that motion at
    STRIP_MIN.
    """
    width, height = args.width or 256, args.height or 128
    kinds = (args.mesh or "identity").split(",")
    frames = []
    for k, kind in enumerate(kinds):
        if args.strips:
            frame = strip_frame(args, args.strips, width, height, variant=k)[0]
        else:
            cams = sized_rig(width, height, args.band, MESH_POSES[k % 3], 700.0, 6000.0)
            frame = Frame(cams, room(depth_offset=60.0 * k, box_shift=(40.0 * k, 0.0),
                                     box_yaw=30.0 + 10 * k), width, height, 700.0, 6000.0)
        frame.mesh_en = kind != "off"
        frame.mesh = mesh_grid.make_mesh("identity" if kind == "off" else kind, width, height,
                                         args.mesh_rows)
        frames.append(frame)
    return frames


# ============================================================================
# Rolling-shutter scenes
# ============================================================================
def strip_frame(args, kind, width=None, height=None, strips=None, variant=0, level=False):
    """Static room seen by references that move across their readout.

    Each reference row is rendered from the pose of its strip, the head pose
    at the strip's middle row applied to the camera's mount. The job's
    reference poses and the eyes are those at mid-readout. The pitch starts
    at the band's limit, and the motion is shrunk until every strip map stays
    within 0.8 of the band.
    """
    strip_rows = strip_motion.strip_min(args.band, args.mesh_rows)
    width = width or args.width or (256 if args.band >= 16 else 128)

    # Four strips, or two where four would make the frame over twice as tall as wide
    if strips is None:
        strips = 4 if 4 * strip_rows <= 2 * width else 2
    height = height or args.height or (strips * strip_rows + (strip_rows // 2 if kind == "combined" else 0))
    near, far = 700.0, 6000.0
    focal = max(FOCAL_MIN, 0.8 * width)
    centre_x, centre_y = (width - 1) / 2.0, (height - 1) / 2.0
    mounts = [(rotation(), np.array([x, 0.0, 0.0] if level else [x, 22.0, 12.0])) for x in (-34.0, 34.0)]
    eyes = [Camera(focal, focal, centre_x, centre_y, rotation(), [x, 0.0, 0.0])
            for x in (-32.0, 32.0)]
    bounds = strip_motion.strip_bounds(height, strip_rows)
    times = strip_motion.strip_times(height, strip_rows)
    amplitude = min(strip_motion.ROT_MAX - 1.0, math.degrees(math.atan(0.6 * args.band / focal)))

    def camera_at(t, mount, scale):
        yaw, pitch, shift = strip_motion.head_motion(kind, t, len(bounds), scale, amplitude)
        head = rotation(yaw, pitch)
        return Camera(focal, focal, centre_x, centre_y, head @ mount[0], head @ mount[1] + shift)

    # The pitch gives way first, so that the combination keeps its turn
    scale = 1.0
    while True:
        strip_cams = [[camera_at(t, mount, scale) for t in times] for mount in mounts]
        shift = max(row_shift_max(cam, eye, width, height, near, far)
                    for cams in strip_cams for cam in cams for eye in eyes)
        if shift <= 0.8 * args.band:
            break
        if kind in ("pitch", "combined") and amplitude > 0.2:
            amplitude *= 0.9
        elif scale > 0.05:
            scale *= 0.9
        else:
            raise ValueError("the mounts alone exceed 0.8 of the band at %dx%d" % (width, height))
    strip_motion.check_range([(cam.rot, cam.trans) for cams in strip_cams for cam in cams],
                             [eye.rot for eye in eyes])

    refs = [camera_at(0.5, mount, scale) for mount in mounts]
    surfaces = room(depth_offset=60.0 * variant, box_shift=(40.0 * variant, 0.0),
                    box_yaw=30.0 + 10 * variant)
    frame = Frame(refs + eyes, surfaces, width, height, near, far)
    frame.strip_rows = strip_rows
    frame.strip_cams = strip_cams
    yaw, pitch, _ = strip_motion.head_motion(kind, 1.0, len(bounds), scale, amplitude)
    frame.strip_note = ("%d strips of %d rows, motion scale %.3f, yaw %.2f deg and pitch amplitude "
                        "%.2f deg across the readout, largest shift %.1f rows"
                        % (len(bounds), strip_rows, scale, 2 * yaw,
                           scale * amplitude if kind in ("pitch", "combined") else 0.0, shift))
    return [frame]


def scene_strips_yaw(args):
    return strip_frame(args, "yaw")


def scene_strips_pitch(args):
    return strip_frame(args, "pitch")


def scene_strips_shift(args):
    return strip_frame(args, "shift")


def scene_strips_combined(args):
    return strip_frame(args, "combined")


def scene_strips_frames(args):
    """Frames of equal size back to back, the motion turning from yaw to pitch to shift."""
    kinds = ("yaw", "pitch", "shift")
    return [strip_frame(args, kinds[k % 3], variant=k, level=True)[0] for k in range(args.frames)]


def tie_pixels(frame, depth_bits, band):
    """Target pixels whose largest code comes from sources of both strip parities.

    Positions are projected in double from each source's code, and a source
    within 1/32 pixel of a rounding boundary is left out, because the fixed
    path may round it the other way.
    """
    code_max = (1 << depth_bits) - 1
    w_far = 1.0 / (q_unsigned(frame.far, 16) / 65536.0)
    dw = (1.0 / (q_unsigned(frame.near, 16) / 65536.0) - w_far) / code_max
    bounds = strip_motion.strip_bounds(frame.height, frame.strip_rows)
    total = 0
    for ref in range(2):
        depth = render_strips(frame, ref, depth_bits)[2].astype(np.int64)
        for eye in frame.cams[2:]:
            keys, codes, parity = [], [], []
            for k, ((first, last), cam) in enumerate(zip(bounds, frame.strip_cams[ref])):
                ys, xs = np.mgrid[first:last, 0:frame.width].astype(float)
                code = depth[first:last]
                z = 1.0 / (w_far + code * dw)
                point = cam.trans + (cam.rays_at(xs, ys) * z[..., None])
                local = (point - eye.trans) @ eye.rot
                with np.errstate(divide="ignore", invalid="ignore"):
                    u = eye.fx * local[..., 0] / local[..., 2] + eye.cx
                    v = eye.fy * local[..., 1] / local[..., 2] + eye.cy
                tu, tv = np.floor(u + 0.5), np.floor(v + 0.5)
                clear = (np.abs(u - tu) < 0.5 - 1.0 / 32) & (np.abs(v - tv) < 0.5 - 1.0 / 32)
                keep = ((code > 0) & (local[..., 2] > 0) & clear & (tu >= 0) & (tu < frame.width)
                        & (tv >= 0) & (tv < frame.height) & (np.abs(tv - ys) <= band))
                keys.append((tv[keep] * frame.width + tu[keep]).astype(np.int64))
                codes.append(code[keep])
                parity.append(np.full(int(keep.sum()), k % 2))
            keys, codes, parity = (np.concatenate(a) for a in (keys, codes, parity))
            best = np.zeros(frame.width * frame.height, dtype=np.int64)
            np.maximum.at(best, keys, codes)
            seen = np.zeros(frame.width * frame.height, dtype=np.int64)
            top = codes == best[keys]
            np.bitwise_or.at(seen, keys[top], 1 << parity[top])
            total += int((seen == 3).sum())
    return total


def scene_strips_tie(args):
    """The pitch scene as job B, run first, after 16 strips and after 15 strips.

    The pitch moves neighbouring strips up and down against each other, so
    rows of two strips land on the same target rows, and the back wall gives
    them equal codes there.
    """
    strip_rows = strip_motion.strip_min(args.band, args.mesh_rows)
    narrowest = -(-strip_motion.STRIP_PIX_MIN // strip_rows)
    width = args.width or max(64, (narrowest + 63) // 64 * 64)
    tie = strip_frame(args, "pitch", width, 4 * strip_rows)[0]
    ties = tie_pixels(tie, args.depth_bits, args.band)
    tie.strip_note += ", %d tie pixels" % ties
    if ties == 0:
        raise ValueError("the pitch scene gives no target pixel with equal codes from two strips")
    # Cameras level with the eyes keep frames 16 strips tall inside a narrow band
    even = strip_frame(args, "yaw", width, 16 * strip_rows, variant=1, level=True)[0]
    odd = strip_frame(args, "yaw", width, 15 * strip_rows, variant=2, level=True)[0]
    return [tie, even, tie, odd, tie]


# ============================================================================
# Temporal scenes
# ============================================================================
def in_rig(surfaces, head_rot, head_pos):
    """World surfaces in the rig of a head at head_rot, head_pos."""
    back = head_rot.T
    pos = np.asarray(head_pos, dtype=float)
    return [Quad(back @ (quad.p0 - pos), back @ quad.a, back @ quad.b, quad.material)
            for quad in surfaces]


def head_sequence(size, surfaces, heads, mounts, near, far, hist_thr=None, age_limit=3):
    """Frames of a head moving through a static world, cameras fixed on the head.

    The rig motion of frame k takes rig coordinates of frame k - 1 to those of
    frame k. The first frame's motion is the identity.
    """
    width, height = size
    frames = []
    for k, (angles, pos) in enumerate(heads):
        head_rot = rotation(*angles)
        if k == 0:
            motion = (np.eye(3), np.zeros(3))
        else:
            prev_rot, prev_pos = rotation(*heads[k - 1][0]), np.asarray(heads[k - 1][1], dtype=float)
            motion = (head_rot.T @ prev_rot, head_rot.T @ (prev_pos - np.asarray(pos, dtype=float)))
        frame = Frame(mounts, in_rig(surfaces, head_rot, pos), width, height, near, far)
        frame.motion = motion
        frame.hist_thr = hist_thr
        frame.age_limit = age_limit
        frames.append(frame)
    return frames


def head_mounts(width, height, ref_offset):
    focal = max(FOCAL_MIN, 0.8 * width)
    centre_x, centre_y = (width - 1) / 2.0, (height - 1) / 2.0
    refs = [Camera(focal, focal, centre_x, centre_y, rotation(), [x, ref_offset[0], ref_offset[1]])
            for x in (-34.0, 34.0)]
    eyes = [Camera(focal, focal, centre_x, centre_y, rotation(), [x, 0.0, 0.0]) for x in (-32.0, 32.0)]
    return refs + eyes


def pillars():
    """Room with two near pillars and two beams, whose edges disocclude background as the
    head moves."""
    return room() + [Quad([-260.0, -600.0, 800.0], [90.0, 0.0, 0.0], [0.0, 1200.0, 0.0], 30),
                     Quad([330.0, -600.0, 950.0], [70.0, 0.0, 10.0], [0.0, 1200.0, 0.0], 31),
                     Quad([-700.0, -120.0, 800.0], [1400.0, 0.0, 0.0], [0.0, 45.0, 0.0], 32),
                     Quad([-700.0, 140.0, 950.0], [1400.0, 0.0, 60.0], [0.0, 40.0, 0.0], 33)]


def scene_temporal_walk(args):
    """Head stepping left past near pillars and beams while it turns, eight frames.

    The references sit 30 mm ahead of the eyes, so each frame's holes lie beside
    the near edges, where the references saw background one or more frames before.
    """
    width, height = args.width or 128, args.height or 64
    mounts = head_mounts(width, height, (0.0, 30.0))
    heads = [((-0.5 * k, 0.2 * k, 0.0), (-18.0 * k, 2.0 * k, 0.0)) for k in range(8)]
    return head_sequence((width, height), pillars(), heads, mounts, 700.0, 6000.0)


def scene_temporal_static(args):
    """Static head and room, the second frame without depth on four rows of both references.

    The threshold is wide, so every hole of the second frame passes the depth
    check and takes the first frame's value.
    """
    width, height = args.width or 128, args.height or 64
    mounts = head_mounts(width, height, (22.0, 12.0))
    frames = head_sequence((width, height), room(), [((0.0, 0.0, 0.0), (0.0, 0.0, 0.0))] * 3,
                           mounts, 700.0, 6000.0, hist_thr=(1 << args.depth_bits) - 1.0)
    rows = list(range(height // 2 - 2, height // 2 + 2))
    frames[1].invalid_rows = {0: rows, 1: rows}
    return frames


SCENES = {
    "general": scene_general,
    "multiframe": scene_multiframe,
    "identity": scene_identity,
    "rotation": scene_rotation,
    "band_edge": scene_band_edge,
    "full_pose": scene_full_pose,
    "invalid_row": scene_invalid_row,
    "mesh": scene_mesh,
    "strips_yaw": scene_strips_yaw,
    "strips_pitch": scene_strips_pitch,
    "strips_shift": scene_strips_shift,
    "strips_combined": scene_strips_combined,
    "strips_frames": scene_strips_frames,
    "strips_tie": scene_strips_tie,
    "temporal_walk": scene_temporal_walk,
    "temporal_static": scene_temporal_static,
}

# Rendered only when named, as the model's own scene set leaves them out
ON_REQUEST = ("strips_frames", "strips_tie")


def main():
    parser = argparse.ArgumentParser(description="Render named scenes into case folders.")
    parser.add_argument("--out", required=True, help="folder that receives one folder per scene")
    parser.add_argument("--scene", action="append", choices=sorted(SCENES), help="default: all")
    parser.add_argument("--depth-bits", type=int, default=12)
    parser.add_argument("--band", type=int, default=32)
    parser.add_argument("--width", type=int, help="frame width of the sized general, multiframe, "
                        "band_edge, full_pose and temporal scenes")
    parser.add_argument("--height", type=int, help="frame height, with --width")
    parser.add_argument("--frames", type=int, default=3, help="multiframe jobs, with --width")
    parser.add_argument("--mesh-rows", type=int, default=32, help="MESH_ROWS of the build")
    parser.add_argument("--mesh", help="mesh kinds of the mesh scene's jobs, comma separated, of "
                        + ", ".join(("off",) + mesh_grid.KINDS))
    parser.add_argument("--strips", choices=strip_motion.KINDS,
                        help="head motion of every job of the mesh scene, strips at STRIP_MIN")
    args = parser.parse_args()
    if args.width and not args.height:
        parser.error("--width needs --height")
    for kind in (args.mesh or "").split(","):
        if kind and kind != "off" and kind not in mesh_grid.KINDS:
            parser.error("unknown mesh kind %s" % kind)
    for name in args.scene or sorted(set(SCENES) - set(ON_REQUEST)):
        frames = SCENES[name](args)
        write_case(os.path.join(args.out, name), frames, args.depth_bits)
        print("raycast: %s, %d frame(s) of %dx%d" % (name, len(frames), frames[0].width,
                                                    frames[0].height))
        for j, frame in enumerate(frames):
            if frame.strip_rows:
                print("raycast: job %d %s" % (j, frame.strip_note))
            if frame.mesh_en:
                print("raycast: job %d %s mesh, output %dx%d%s, %s"
                      % (j, frame.mesh.kind, frame.mesh.out_width, frame.mesh.out_height,
                         ", " + frame.mesh.note if frame.mesh.note else "",
                         mesh_grid.summary(frame.mesh, frame.width, frame.height, args.mesh_rows, args.band)))
    return 0


if __name__ == "__main__":
    sys.exit(main())
