#!/usr/bin/env python3
# ============================================================================
# strip_case.py : per-strip pose jobs derived from a rendered case
# ============================================================================
import argparse
import math
import os
import shutil
import struct

POSE_TABLES = 0x0C00_0000
TABLE_SPAN = 0x1_0000
JOB_SPAN = 1 << 28
POSE_ENTRY_WORDS = 16


def read_job(path):
    pairs = []
    with open(path) as text:
        for line in text:
            words = line.split()
            if words and not words[0].startswith("#"):
                pairs.append((words[0], words[1]))
    return pairs


def signed(word, frac):
    word &= 0xFFFF_FFFF
    return (word - (1 << 32) if word >> 31 else word) / float(1 << frac)


def fixed(value, frac):
    scaled = int(round(value * (1 << frac)))
    return max(-(1 << 31), min((1 << 31) - 1, scaled)) & 0xFFFF_FFFF


def matmul(a, b):
    return [[sum(a[i][k] * b[k][j] for k in range(3)) for j in range(3)] for i in range(3)]


def rot_x(degrees):
    c, s = math.cos(math.radians(degrees)), math.sin(math.radians(degrees))
    return [[1, 0, 0], [0, c, -s], [0, s, c]]


def rot_y(degrees):
    c, s = math.cos(math.radians(degrees)), math.sin(math.radians(degrees))
    return [[c, 0, s], [0, 1, 0], [-s, 0, c]]


# ----------------------------------------------------------------------------
# Poses of one strip
# ----------------------------------------------------------------------------
def job_pose(values, ref):
    rot = [int(values["CAM%d_R%d%d" % (ref, k // 3, k % 3)], 0) for k in range(9)]
    trans = [int(values["CAM%d_T%s" % (ref, axis)], 0) for axis in "XYZ"]
    return rot, trans


def turned_pose(values, ref, yaw, pitch, shift):
    """The job's camera turned in its own frame and moved in the rig, in register words."""
    rot, trans = job_pose(values, ref)
    matrix = [[signed(rot[3 * i + j], 30) for j in range(3)] for i in range(3)]
    matrix = matmul(matmul(matrix, rot_y(yaw)), rot_x(pitch))
    words = [fixed(matrix[k // 3][k % 3], 30) for k in range(9)]
    moved = [fixed(signed(trans[k], 20) + shift[k], 20) for k in range(3)]
    return words, moved


def strip_pose(values, ref, strip, kind):
    if kind == "job":
        return job_pose(values, ref)

    # Small turns that differ from strip to strip and between the references
    if kind == "step":
        sign = 1 if (strip + ref) % 2 else -1
        yaw = sign * 0.25 * (1 + 0.5 * ref)
        pitch = 0.02 * ((strip % 3) - 1)
        shift = (0.5 * (strip % 2), -0.4 * ref, 0.3 * strip)
        return turned_pose(values, ref, yaw, pitch, shift)

    # pitchR.K.DEG turns strip K of reference R by DEG degrees about its x axis
    if kind.startswith("pitch"):
        target_ref, target_strip, degrees = kind[5:].split(".", 2)
        if (ref, strip) == (int(target_ref), int(target_strip)):
            return turned_pose(values, ref, 0.0, float(degrees), (0.0, 0.0, 0.0))
        return job_pose(values, ref)
    raise SystemExit("strip_case: unknown pose kind %s" % kind)


def write_table(path, values, ref, strips, kind):
    with open(path, "wb") as out:
        for strip in range(strips):
            rot, trans = strip_pose(values, ref, strip, kind)
            out.write(struct.pack("<%dI" % POSE_ENTRY_WORDS, *(rot + trans + [0, 0, 0, 0])))


# ----------------------------------------------------------------------------
# Derived jobs
# ----------------------------------------------------------------------------
def copy_planes(source, src, out, index):
    """Reference planes, true views and knots of source job SRC as those of job INDEX."""
    prefix = ("r%d_" % src, "t%d_" % src, "k%d_" % src)
    for name in sorted(os.listdir(source)):
        if name.endswith(".raw") and name.startswith(prefix):
            shutil.copyfile(os.path.join(source, name), os.path.join(out, name[0] + str(index) + name[name.index("_"):]))


def derive(source, out, index, spec):
    fields = spec.split(":")
    if len(fields) not in (3, 4):
        raise SystemExit("strip_case: job %s is not SRC:ROWS:POSES[:FAILS]" % spec)
    src, rows, kind = int(fields[0]), fields[1], fields[2]
    fails = [tuple(int(n) for n in item.split(".")) for item in fields[3].split("+")] if len(fields) == 4 else []

    pairs = read_job(os.path.join(source, "job%d.txt" % src))
    values = dict(pairs)
    height = int(values["HEIGHT"], 0)
    lines = []
    for name, value in pairs:
        if name.startswith(("STRIP_", "POSE")):
            continue
        if name.startswith("ISP_FRAME"):
            value = str(index)
        elif name.startswith("PLANE") and name.endswith("_ADDR"):
            value = "0x%x" % (int(value, 0) + index * JOB_SPAN)
        lines.append("%s %s" % (name, value))

    # "off" writes strip fields that an enabled push would refuse, "none" writes no strip key
    tables = [POSE_TABLES + index * TABLE_SPAN + r * TABLE_SPAN // 2 for r in range(2)]
    if rows == "off":
        lines += ["STRIP_EN 0", "STRIP_ROWS 3"] + ["POSE%d_ADDR 0x%x" % (r, tables[r] + 0x40) for r in range(2)]
    elif rows != "none":
        strip_rows = int(rows)
        strips = max(1, height // strip_rows)
        lines += ["STRIP_EN 1", "STRIP_ROWS %d" % strip_rows]
        lines += ["POSE%d_ADDR 0x%x" % (r, tables[r]) for r in range(2)]
        for r in range(2):
            write_table(os.path.join(out, "s%d_%d.raw" % (index, r)), values, r, strips, kind)
        if fails:
            with open(os.path.join(out, "s%d_fail.txt" % index), "w") as text:
                text.write("".join("%d %d\n" % fail for fail in fails))
    with open(os.path.join(out, "job%d.txt" % index), "w") as text:
        text.write("\n".join(lines) + "\n")
    copy_planes(source, src, out, index)


def main():
    parser = argparse.ArgumentParser(description="Write strip jobs from the jobs of a rendered case.")
    parser.add_argument("--src", required=True, help="rendered case folder")
    parser.add_argument("--out", required=True, help="folder that receives the derived case")
    parser.add_argument("jobs", nargs="+",
                        help="SRC:ROWS:POSES[:FAILS] per job, ROWS a STRIP_ROWS, off or none, POSES job, "
                             "step or pitchR.K.DEG, FAILS REF.BURST joined by +")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    for index, spec in enumerate(args.jobs):
        derive(args.src, args.out, index, spec)


if __name__ == "__main__":
    main()
