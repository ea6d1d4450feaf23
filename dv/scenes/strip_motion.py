#!/usr/bin/env python3
# ============================================================================
# strip_motion.py : head motion across a rolling-shutter readout
# ============================================================================

import math

import numpy as np

KINDS = ("yaw", "pitch", "shift", "combined")
ROT_MAX = 10.0
TRANS_MAX = 40.0
YAW_TURN = 8.0
SHIFT = (10.0, -16.0, 24.0)
STRIP_PIX_MIN = 4096


# ============================================================================
# Strips
# ============================================================================
def strip_min(band, mesh_rows):
    """Smallest power of two no less than ZROWS + 2 * BAND + 2."""
    window = mesh_rows + 4 + 2 * band + 2
    rows = 1
    while rows < window:
        rows *= 2
    return rows


def strip_bounds(height, strip_rows):
    """First and past-last row of every strip; the last strip takes the remaining rows."""
    count = max(1, height // strip_rows)
    return [(s * strip_rows, height if s == count - 1 else (s + 1) * strip_rows)
            for s in range(count)]


def strip_times(height, strip_rows):
    """Readout time of every strip's middle row, 0 at the first row and 1 at the last."""
    return [((first + last - 1) / 2.0) / max(height - 1, 1)
            for first, last in strip_bounds(height, strip_rows)]


# ============================================================================
# Head motion
# ============================================================================
def head_motion(kind, t, strips, scale=1.0, pitch_amplitude=0.0):
    """Head yaw and pitch in degrees and position in mm at readout time t, zero at mid-readout.

    The eyes are rendered at mid-readout. The pitch swings once per pair of
    strips, so that neighbouring strips move up and down against each other.
    """
    yaw = pitch = 0.0
    shift = np.zeros(3)
    if kind in ("yaw", "combined"):
        yaw = YAW_TURN * (t - 0.5)
    if kind in ("pitch", "combined"):
        pitch = pitch_amplitude * math.sin(math.pi * strips * (t - 0.5))
    if kind in ("shift", "combined"):
        shift = np.asarray(SHIFT) * (t - 0.5)
    return scale * yaw, scale * pitch, scale * shift


# ============================================================================
# Range
# ============================================================================
def rotation_angle(a, b):
    """Angle in degrees of the rotation between two camera-to-rig rotations."""
    cosine = (np.trace(np.asarray(a).T @ np.asarray(b)) - 1.0) / 2.0
    return math.degrees(math.acos(min(1.0, max(-1.0, cosine))))


def range_excess(poses, eyes):
    """Largest turn in degrees from an eye and largest offset in mm from the rig over the poses."""
    angle = offset = 0.0
    for rot, trans in poses:
        offset = max(offset, float(np.abs(np.asarray(trans)).max()))
        angle = max(angle, max(rotation_angle(rot, eye_rot) for eye_rot in eyes))
    return angle, offset


def check_range(poses, eyes):
    """Raise unless every pose turns at most ROT_MAX from every eye and sits within TRANS_MAX of the rig."""
    angle, offset = range_excess(poses, eyes)
    if angle > ROT_MAX or offset > TRANS_MAX:
        raise ValueError("strip pose turned %.2f deg from an eye, %.1f mm off the rig" % (angle, offset))
