#!/usr/bin/env python3
# ============================================================================
# make_case.py : small copy-engine case for the harness self-test
# ============================================================================
import argparse
import os
import sys

import numpy as np


def job_lines(index, width, height, jobs):
    lines = []
    offsets = [(-30.0, 0.0, 0.0), (30.0, 0.0, 0.0), (-30.0, 0.0, 0.0), (30.0, 0.0, 0.0)]
    for c, (tx, ty, tz) in enumerate(offsets):
        focal = 0.8 * width
        lines += ["CAM%d_FX %d" % (c, int(focal * 65536)), "CAM%d_FY %d" % (c, int(focal * 65536)),
                  "CAM%d_CX %d" % (c, int(width / 2 * 65536)), "CAM%d_CY %d" % (c, int(height / 2 * 65536))]
        for k in range(9):
            lines.append("CAM%d_R%d%d 0x%08x" % (c, k // 3, k % 3, (1 << 30) if k % 4 == 0 else 0))
        for axis, value in zip("XYZ", (tx, ty, tz)):
            lines.append("CAM%d_T%s 0x%08x" % (c, axis, int(round(value * (1 << 20))) & 0xFFFFFFFF))
    lines += ["NEAR %d" % (500 << 16), "FAR %d" % (8000 << 16), "WIDTH %d" % width,
              "HEIGHT %d" % height, "BLEND_THR 512", "BG_THR 1024", "EXPAND 1", "NARROW 4",
              "ISP_FRAME0 %d" % index, "ISP_FRAME1 %d" % index]

    # jobs 0 and 1 share the eye planes, so ownership must follow frame order
    stride = (2 * width + 255) // 256 * 256 + 256
    region = stride * height
    base = 0x1_2000_0000 + index * 10 * region
    for p in range(10):
        addr = base + p * region
        if p >= 6 and index == 1:
            addr = 0x1_2000_0000 + p * region
        lines.append("PLANE%d_ADDR 0x%x" % (p, addr))
        lines.append("PLANE%d_STRIDE %d" % (p, stride))
    return lines


# Eye e sits on reference e, so the expected eye planes are the reference planes.
def write_expected(folder, jobs):
    for j in range(jobs):
        for e in range(2):
            for plane in ("y", "c"):
                data = open(os.path.join(folder, "r%d_%d_%s.raw" % (j, e, plane)), "rb").read()
                with open(os.path.join(folder, "m%d_%d_%s.raw" % (j, e, plane)), "wb") as out:
                    out.write(data)
                if plane == "y":
                    for prefix in ("t", "d"):
                        with open(os.path.join(folder, "%s%d_%d_y.raw" % (prefix, j, e)), "wb") as out:
                            out.write(data)
        with open(os.path.join(folder, "m%d_counters.txt" % j), "w") as out:
            out.write("BAND_DROPS 0\nWIN_DROPS 0\nPOSE 0\n")
            out.write("PSNR_DOUBLE_E0 inf\nPSNR_DOUBLE_E1 inf\nPSNR_FIXED_E0 inf\nPSNR_FIXED_E1 inf\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--width", type=int, default=64)
    parser.add_argument("--height", type=int, default=16)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--depth-bits", type=int, default=12)
    parser.add_argument("--expect-only", action="store_true")
    args = parser.parse_args()

    os.makedirs(args.out, exist_ok=True)
    if not args.expect_only:
        rng = np.random.default_rng(11)
        for j in range(args.jobs):
            with open(os.path.join(args.out, "job%d.txt" % j), "w") as out:
                out.write("\n".join(job_lines(j, args.width, args.height, args.jobs)) + "\n")
            for r in range(2):
                stem = os.path.join(args.out, "r%d_%d" % (j, r))
                luma = rng.integers(0, 1024, (args.height, args.width))
                chroma = rng.integers(0, 1024, (args.height // 2, args.width))
                depth = rng.integers(1, 1 << args.depth_bits, (args.height, args.width))
                depth[rng.random(depth.shape) < 0.1] = 0
                luma.astype("<u2").tofile(stem + "_y.raw")
                chroma.astype("<u2").tofile(stem + "_c.raw")
                depth.astype("<u2").tofile(stem + "_d.raw")
    write_expected(args.out, args.jobs)
    return 0


if __name__ == "__main__":
    sys.exit(main())
