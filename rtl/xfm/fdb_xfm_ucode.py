#!/usr/bin/env python3
# ============================================================================
# fdb_xfm_ucode.py : transform generator microcode table generator
# ============================================================================
"""Writes fdb_xfm_rom_pkg.sv, the constant microcode and seed tables of
fdb_xfm. Run from any folder: python3 fdb_xfm_ucode.py [OUTPUT]."""

import os
import sys

ISSUE_LAT = 12
NUM_REGS = 256
PC_BITS = 13
SRC_CONST = 256
SRC_JOB = 384

CONST = {"ZERO": 0, "ONE": 1, "HALF": 2, "1P5": 3, "MQ16": 4, "MROT": 5,
         "MTRANS": 6, "MINT": 7, "DMAX": 8, "LEVEL": 9, "BIG": 10}
JOB_NEAR, JOB_FAR, JOB_WIDTH, JOB_HEIGHT = 64, 65, 66, 67
JOB_POSE = 96

TGT = {"FWD_H0": 0, "FWD_H1": 1, "REV_H0": 2, "REV_H1": 3, "QC": 4,
       "G": 5, "WEIGHT": 6, "MISC": 7}
MISC_DIR, MISC_BOUND = 0, 1

# Issue priority within a part: published tables in order, then the rest.
# Reverse map k takes phase REVERSE_PHASE + k.
FORWARD_PHASE = 0
REVERSE_PHASE = 1
BLEND_PHASE = 5
LAST_PHASE = 6
PARTS = ("frame", "strip", "first")

# PUBLISH entry bits: the strip's maps, which mark slots, and the bank's
# tables. The program of a frame and its first strip sets both in one word.
STRIP_PUBLISH = 1
BANK_PUBLISH = 2


# ============================================================================
# Program representation
# ============================================================================
class Value:
    def __init__(self, op):
        self.op = op
        self.readers = []
        self.reg = None


class Source:
    def __init__(self, code):
        self.code = code


class Op:
    def __init__(self, kind, srcs, cond="POS", fmt="RHA28", target=None):
        self.kind = kind
        self.srcs = srcs
        self.cond = cond
        self.fmt = fmt
        self.target = target
        self.dst = None
        self.preds = []
        self.succs = []
        self.issue = None
        self.phase = LAST_PHASE
        self.part = None


class Program:
    def __init__(self):
        self.ops = []
        self.jobs = {}
        self.part = PARTS[0]

    def emit(self, kind, srcs, writes=True, **kw):
        op = Op(kind, srcs, **kw)
        op.part = self.part
        self.ops.append(op)
        op.index = len(self.ops) - 1
        for s in srcs:
            if isinstance(s, Value):
                s.readers.append(op)
        if writes:
            op.dst = Value(op)
            return op.dst
        return None

    # arithmetic
    def mul(self, a, b):
        return self.emit("FMUL", [a, b])

    def add(self, a, b):
        return self.emit("FADD", [a, b])

    def sub(self, a, b):
        return self.emit("FSUB", [a, b])

    def const(self, name):
        return Source(SRC_CONST + CONST[name])

    def job(self, index, magic):
        if index not in self.jobs:
            self.jobs[index] = self.sub(Source(SRC_JOB + index), self.const(magic))
        return self.jobs[index]

    def rcp(self, a):
        y = self.emit("RCPS", [a])
        for _ in range(3):
            p = self.mul(a, y)
            e = self.sub(self.const("ONE"), p)
            c = self.mul(y, e)
            y = self.add(y, c)
        return y

    def rsq(self, a):
        y = self.emit("RSQS", [a])
        half = self.mul(self.const("HALF"), a)
        for _ in range(3):
            p = self.mul(y, y)
            q = self.mul(half, p)
            e = self.sub(self.const("1P5"), q)
            y = self.mul(y, e)
        return y

    # selection and maximum
    def sel(self, a, cond, b):
        return self.emit("SEL", [a, b], cond=cond)

    def fmax(self, a, b):
        return self.emit("FMAX", [a, b])

    def max_tree(self, values):
        while len(values) > 1:
            values = [self.fmax(values[k], values[k + 1]) if k + 1 < len(values) else values[k]
                      for k in range(0, len(values), 2)]
        return values[0]

    def store(self, value, tclass, index, entry, fmt):
        self.emit("STORE", [value], writes=False, fmt=fmt,
                  target=(TGT[tclass], index, entry))

    def publish(self, stores, phase, target):
        """Moves the stores, and all that feeds them, into the given phase
        unless they already sit in an earlier one, and adds a PUBLISH that
        issues after them and names the published tables by target. Values
        of the other part are inputs and keep their phase."""
        stack = list(stores)
        while stack:
            op = stack.pop()
            if op.part != self.part or op.phase <= phase:
                continue
            op.phase = phase
            stack.extend(s.op for s in op.srcs if isinstance(s, Value))
        self.emit("PUBLISH", [self.const("ZERO")], writes=False, target=target)
        marker = self.ops[-1]
        marker.phase = phase
        marker.after = stores

    def stores_of(self, classes, index=None):
        return [op for op in self.ops
                if op.kind == "STORE" and op.target[0] in [TGT[c] for c in classes]
                and index in (None, op.target[1]) and op.part == self.part]


# ============================================================================
# Transform program
# ============================================================================
def camera(p, base, with_pose=True):
    cam = {
        "fx": p.job(base + 0, "MQ16"),
        "fy": p.job(base + 1, "MQ16"),
        "cx": p.job(base + 2, "MQ16"),
        "cy": p.job(base + 3, "MQ16"),
    }
    if with_pose:
        cam["R"] = [[p.job(base + 4 + 3 * i + j, "MROT") for j in range(3)] for i in range(3)]
        cam["t"] = [p.job(base + 13 + i, "MTRANS") for i in range(3)]
    return cam


def dot3(p, col_a, col_b):
    return p.add(p.add(p.mul(col_a[0], col_b[0]), p.mul(col_a[1], col_b[1])),
                 p.mul(col_a[2], col_b[2]))


def build(first=False):
    """Frame part, then the strip part. The strip part reads the pose words
    of reference r from source SRC_JOB + JOB_POSE + 16r, and every other
    input from values that the frame part leaves in registers. With first
    set, both parts form one program for a frame and its first strip, in
    which the forward maps go first, as in a program without strips."""
    p = Program()
    frame_part = "first" if first else "frame"
    strip_part = "first" if first else "strip"
    depth_phase = REVERSE_PHASE if first else FORWARD_PHASE
    blend_phase = BLEND_PHASE if first else FORWARD_PHASE + 1

    # frame part: intrinsics and depth
    p.part = frame_part
    cams = [camera(p, 16 * c, with_pose=(c >= 2)) for c in range(4)]
    for r in range(2):
        cams[r]["t"] = [p.job(16 * r + 13 + i, "MTRANS") for i in range(3)]
    near = p.job(JOB_NEAR, "MQ16")
    far = p.job(JOB_FAR, "MQ16")
    width = p.job(JOB_WIDTH, "MINT")
    height = p.job(JOB_HEIGHT, "MINT")
    xw = p.sub(width, p.const("ONE"))
    sh = p.sub(height, p.const("ONE"))
    for cam in cams:
        cam["ifx"] = p.rcp(cam["fx"])
        cam["ify"] = p.rcp(cam["fy"])
        cam["ax"] = p.mul(cam["cx"], cam["ifx"])
        cam["ay"] = p.mul(cam["cy"], cam["ify"])
    wn = p.rcp(near)
    wf = p.rcp(far)
    dw = p.mul(p.sub(wn, wf), p.const("LEVEL"))
    g = p.mul(wf, p.rcp(dw))
    p.store(g, "G", 0, 0, "RHA8")

    # frame part: expansion directions and blend weights from the job's poses
    deltas = {}
    for r in range(2):
        for e in range(2):
            eye = cams[2 + e]
            dl = [p.sub(cams[r]["t"][i], eye["t"][i]) for i in range(3)]
            deltas[(r, e)] = dl
            tf0 = dot3(p, [eye["R"][k][0] for k in range(3)], dl)
            p.store(tf0, "MISC", 2 * e + r, MISC_DIR, "SIGN")
    for e in range(2):
        sq = []
        dist = []
        for r in range(2):
            dl = deltas[(r, e)]
            s = p.add(p.add(p.mul(dl[0], dl[0]), p.mul(dl[1], dl[1])), p.mul(dl[2], dl[2]))
            sq.append(s)
            dist.append(p.mul(s, p.rsq(s)))
        w = p.mul(dist[1], p.rcp(p.add(dist[0], dist[1])))
        both = p.add(sq[0], sq[1])
        w = p.sel(sq[1], "NZ", w)
        w = p.fmax(p.sel(sq[0], "NZ", w), p.sel(sq[0], "ZERO", p.const("ONE")))
        w = p.fmax(p.sel(both, "NZ", w), p.sel(both, "ZERO", p.const("HALF")))
        p.store(w, "WEIGHT", e, 0, "RHA10")

    for e in range(2):
        stores = p.stores_of(["WEIGHT"], e) + [
            op for op in p.stores_of(["MISC"])
            if op.target[1] in (2 * e, 2 * e + 1) and op.target[2] == MISC_DIR]
        p.publish(stores, blend_phase, (TGT["WEIGHT"], e, 0))

    # strip part: entry words, relative poses and maps of each reference
    p.part = strip_part
    for r in range(2):
        ref = dict(cams[r])
        ref["R"] = [[p.job(JOB_POSE + 16 * r + 4 + 3 * i + j, "MROT") for j in range(3)]
                    for i in range(3)]
        ref["t"] = [p.job(JOB_POSE + 16 * r + 13 + i, "MTRANS") for i in range(3)]
        for e in range(2):
            eye = cams[2 + e]
            dl = [p.sub(ref["t"][i], eye["t"][i]) for i in range(3)]
            rel = [[dot3(p, [eye["R"][k][i] for k in range(3)], [ref["R"][k][j] for k in range(3)])
                    for j in range(3)] for i in range(3)]
            tf = [dot3(p, [eye["R"][k][i] for k in range(3)], dl) for i in range(3)]
            u = [dot3(p, [ref["R"][k][i] for k in range(3)], dl) for i in range(3)]
            h0, h1 = forward_map(p, 2 * r + e, ref, eye, rel, tf, wf, dw)
            reverse_map(p, 2 * e + r, ref, eye, rel, u, wf, dw)
            bound(p, 2 * r + e, h0, h1, xw, sh)

    # strip part: publish each map as soon as it is final
    strip_entry = STRIP_PUBLISH | (BANK_PUBLISH if first else 0)
    p.publish(p.stores_of(["FWD_H0", "FWD_H1"]), FORWARD_PHASE, (TGT["FWD_H0"], 0, strip_entry))
    for k in range(4):
        stores = p.stores_of(["REV_H0", "REV_H1", "QC"], k)
        if first:
            stores += p.stores_of(["G"])
        p.publish(stores, REVERSE_PHASE + k, (TGT["REV_H0"], k, strip_entry))

    # The reverse warpers read g from the bank. These words go last so that
    # both builds give every other operation the same index.
    if not first:
        p.part = frame_part
        p.publish(p.stores_of(["G"]), depth_phase, (TGT["FWD_H0"], 0, 0))
        for k in range(4):
            p.publish(p.stores_of(["G"]), depth_phase, (TGT["REV_H0"], k, 0))
    return p


def forward_map(p, fk, ref, eye, rel, tf, wf, dw):
    gm = [[p.add(p.mul(eye["fx"], rel[0][j]), p.mul(eye["cx"], rel[2][j])) for j in range(3)],
          [p.add(p.mul(eye["fy"], rel[1][j]), p.mul(eye["cy"], rel[2][j])) for j in range(3)],
          [rel[2][j] for j in range(3)]]
    kt = [p.add(p.mul(eye["fx"], tf[0]), p.mul(eye["cx"], tf[2])),
          p.add(p.mul(eye["fy"], tf[1]), p.mul(eye["cy"], tf[2])),
          tf[2]]
    h0 = [[None] * 3 for _ in range(3)]
    h1 = [None] * 3
    for i in range(3):
        fmt = "RHA44" if i == 2 else "RHA28"
        h0[i][0] = p.mul(gm[i][0], ref["ifx"])
        h0[i][1] = p.mul(gm[i][1], ref["ify"])
        b = p.sub(p.sub(gm[i][2], p.mul(gm[i][0], ref["ax"])), p.mul(gm[i][1], ref["ay"]))
        h0[i][2] = p.add(b, p.mul(wf, kt[i]))
        h1[i] = p.mul(dw, kt[i])
        for j in range(3):
            p.store(h0[i][j], "FWD_H0", fk, 3 * i + j, fmt)
        p.store(h1[i], "FWD_H1", fk, 3 * i + 2, "RHA44" if i == 2 else "RHA40")
    return h0, h1


def reverse_map(p, vk, ref, eye, rel, u, wf, dw):
    mm = [[p.add(p.mul(ref["fx"], rel[j][0]), p.mul(ref["cx"], rel[j][2])) for j in range(3)],
          [p.add(p.mul(ref["fy"], rel[j][1]), p.mul(ref["cy"], rel[j][2])) for j in range(3)]]
    nv = [rel[j][2] for j in range(3)]
    ku = [p.add(p.mul(ref["fx"], u[0]), p.mul(ref["cx"], u[2])),
          p.add(p.mul(ref["fy"], u[1]), p.mul(ref["cy"], u[2]))]
    am = [[None] * 3 for _ in range(3)]
    bm = [[None] * 3 for _ in range(2)]
    for i in range(2):
        for j in range(3):
            nn = p.sub(p.mul(u[2], mm[i][j]), p.mul(ku[i], nv[j]))
            am[i][j] = p.add(mm[i][j], p.mul(wf, nn))
            bm[i][j] = p.mul(dw, nn)
    am[2] = nv
    for i in range(3):
        fmt = "RHA44" if i == 2 else "RHA28"
        x0 = p.mul(am[i][0], eye["ifx"])
        x1 = p.mul(am[i][1], eye["ify"])
        x2 = p.sub(p.sub(am[i][2], p.mul(am[i][0], eye["ax"])), p.mul(am[i][1], eye["ay"]))
        for j, v in enumerate((x0, x1, x2)):
            p.store(v, "REV_H0", vk, 3 * i + j, fmt)
    for i in range(2):
        y0 = p.mul(bm[i][0], eye["ifx"])
        y1 = p.mul(bm[i][1], eye["ify"])
        y2 = p.sub(p.sub(bm[i][2], p.mul(bm[i][0], eye["ax"])), p.mul(bm[i][1], eye["ay"]))
        for j, v in enumerate((y0, y1, y2)):
            p.store(v, "REV_H1", vk, 3 * i + j, "RHA40")
    p.store(p.add(p.const("ONE"), p.mul(u[2], wf)), "QC", vk, 0, "RHA44")
    p.store(p.mul(u[2], dw), "QC", vk, 1, "RHA44")


def bound(p, fk, h0, h1, xw, sh):
    """Largest |v' - v| at the corners and the stationary points down the
    side columns. Invalid candidates are replaced by zero. A corner behind
    the destination camera gives 2^20, which saturates the bound."""
    q = h0[1][1]
    t = h0[2][1]
    it = p.rcp(t)
    cands = []
    for x_edge in (False, True):
        for far_code in (False, True):
            if far_code:
                y2 = p.add(h0[1][2], p.mul(p.const("DMAX"), h1[1]))
                w2 = p.add(h0[2][2], p.mul(p.const("DMAX"), h1[2]))
            else:
                y2 = p.add(h0[1][2], h1[1])
                w2 = p.add(h0[2][2], h1[2])
            if x_edge:
                py = p.add(p.mul(h0[1][0], xw), y2)
                rw = p.add(p.mul(h0[2][0], xw), w2)
            else:
                py = y2
                rw = w2
            top = p.mul(py, p.rcp(rw))
            cands.append(p.sel(rw, "POS", top))
            cands.append(p.sel(rw, "NPOS", p.const("BIG")))
            yb = p.add(py, p.mul(q, sh))
            wb = p.add(rw, p.mul(t, sh))
            bottom = p.sub(p.mul(yb, p.rcp(wb)), sh)
            cands.append(p.sel(wb, "POS", bottom))
            cands.append(p.sel(wb, "NPOS", p.const("BIG")))
            dd = p.sub(p.mul(q, rw), p.mul(t, py))
            ss = p.mul(dd, p.rsq(dd))
            sr = p.mul(p.sub(ss, rw), it)
            hs = p.sub(sh, sr)
            fs = p.mul(p.sub(p.add(q, rw), p.add(ss, ss)), it)
            fs = p.sel(dd, "POS", p.sel(t, "NZ", p.sel(sr, "POS", p.sel(hs, "POS", fs))))
            cands.append(fs)
    p.store(p.max_tree(cands), "MISC", fk, MISC_BOUND, "CEIL")


# ============================================================================
# List scheduling
# ============================================================================
def schedule(p, part, budget, kept=None):
    """Schedules the operations of one part. Values of the frame part are
    final before a strip starts, so the strip part sees them as inputs. An
    operation is held back while its result would need more than budget
    registers, counting the frame values that the strip part reads."""
    ops = [op for op in p.ops if op.part == part]
    for op in ops:
        for s in op.srcs:
            if isinstance(s, Value) and s.op.part == part:
                op.preds.append((s.op, ISSUE_LAT))
        for s in getattr(op, "after", []):
            op.preds.append((s, 1))
    for op in ops:
        for pred, lat in op.preds:
            pred.succs.append((op, lat))

    # Within a phase the op with the longest path to the end goes first,
    # so that the long reciprocal and bound chains do not trail the program.
    for op in reversed(ops):
        op.height = max((lat + s.height for s, lat in op.succs), default=0)

    # registers in use
    if kept is None:
        kept = kept_values(p)
    readers = {}
    for op in ops:
        for s in set(v for v in op.srcs if isinstance(v, Value)):
            if s.op.part == part and id(s) not in kept:
                readers[id(s)] = readers.get(id(s), 0) + 1

    def growth(op):
        freed = sum(1 for s in set(v for v in op.srcs if isinstance(v, Value))
                    if readers.get(id(s)) == 1)
        made = op.dst is not None and not (part == "first" and id(op.dst) in kept)
        return made - freed

    live = len(kept) if part != "frame" else 0
    order = []
    pending = {id(op): len(op.preds) for op in ops}
    ready = [op for op in ops if not op.preds]
    earliest = {id(op): 0 for op in ops}
    cycle = 0
    while len(order) < len(ops):
        cands = [op for op in ready
                 if earliest[id(op)] <= cycle and live + growth(op) <= budget]
        if cands:
            best = min(cands, key=lambda o: (o.phase, -o.height, o.index))
            ready.remove(best)
            live += growth(best)
            for s in set(v for v in best.srcs if isinstance(v, Value)):
                if id(s) in readers:
                    readers[id(s)] -= 1
            best.issue = cycle
            order.append(best)
            for s, lat in best.succs:
                earliest[id(s)] = max(earliest[id(s)], cycle + lat)
                pending[id(s)] -= 1
                if pending[id(s)] == 0:
                    ready.append(s)
        elif not [op for op in ready if earliest[id(op)] > cycle]:
            raise SystemExit("%s part does not fit %d registers" % (part, budget))
        cycle += 1
    return order, cycle


def values(p):
    """Operations other than PUBLISH, with their indices."""
    return [(op.index, op.kind) for op in p.ops if op.kind != "PUBLISH"]


def kept_values(p):
    """Frame values that the strip part reads."""
    return set(id(s) for op in p.ops if op.part == "strip"
               for s in op.srcs if isinstance(s, Value) and s.op.part == "frame")


# ============================================================================
# Register allocation
# ============================================================================
def allocate_order(order, free, kept, fixed):
    """Gives each result the lowest free register, or its register in fixed,
    and frees a register after the last reader of its value. Values in kept
    are never freed. Returns the peak of registers in use and the registers
    of the kept values."""
    position = {id(op): n for n, op in enumerate(order)}
    taken = NUM_REGS - len(free)
    peak = taken
    held = []
    for op in order:
        for s in set(v for v in op.srcs if isinstance(v, Value)):
            if id(s) in kept:
                continue
            if max(position[id(r)] for r in s.readers) == position[id(op)]:
                free.append(s.reg)
        if op.dst is not None:
            if not op.dst.readers:
                raise SystemExit("value without readers in %s" % op.kind)
            if op.index in fixed:
                op.dst.reg = fixed[op.index]
            else:
                free.sort()
                op.dst.reg = free.pop(0)
            if id(op.dst) in kept:
                held.append(op.dst.reg)
        peak = max(peak, NUM_REGS - len(free))
    return peak, held


def allocate(program, frame, strip):
    """Values of the frame part that the strip part reads stay in their
    registers to the end of the frame part and through every strip."""
    kept = kept_values(program)
    peak, held = allocate_order(frame, list(range(NUM_REGS)), kept, {})
    free = [r for r in range(NUM_REGS) if r not in held]
    strip_peak, _ = allocate_order(strip, free, kept, {})
    return max(peak, strip_peak), len(held)


def allocate_first(order, fixed, kept):
    """The program of a frame and its first strip leaves every value that
    later strips read in the register the frame part gives it."""
    free = [r for r in range(NUM_REGS) if r not in fixed.values()]
    peak, _ = allocate_order(order, free, kept, fixed)
    return peak


# ============================================================================
# Seed tables
# ============================================================================
def rcp_seed(i):
    return ((1 << 18) // (257 + 2 * i) + 1) >> 1


def rsq_seed(index):
    parity = index >> 6
    k = index & 63
    q = (129 + 2 * k) << parity
    n = 600
    while (2 * n - 1) ** 2 * q > (1 << 27):
        n -= 1
    return n


# ============================================================================
# Output
# ============================================================================
def encode(src):
    if isinstance(src, Value):
        return src.reg
    return src.code


def word(op):
    srcs = [encode(s) for s in op.srcs] + [0, 0]
    if op.target is not None:
        tclass, index, entry = op.target
        dst = (tclass << 6) | (index << 4) | entry
    elif op.dst is not None:
        dst = op.dst.reg
    else:
        dst = 0
    return ("'{op: XOP_%s, cond: COND_%s, fmt: FMT_%s, dst: 9'd%d, src_a: 9'd%d, src_b: 9'd%d}"
            % (op.kind, op.cond, op.fmt, dst, srcs[0], srcs[1]))


def publish_cycles(order):
    """Issue cycles of each PUBLISH of a part, by target, with the entry
    reduced to its strip bit."""
    cycles = {}
    for op in order:
        if op.kind == "PUBLISH":
            tclass, index, entry = op.target
            cycles[(tclass, index, entry & STRIP_PUBLISH)] = op.issue
    return cycles


def instructions(order):
    return sum(1 for op in order if op.kind != "PUBLISH")


def reverse_cycles(publish):
    return [publish[(TGT["REV_H0"], k, STRIP_PUBLISH)] for k in range(4)]


def comment_lines(frame, first, strip):
    """Issue counts and publish cycles of the three programs, as text."""
    frame_publish = publish_cycles(frame[0])
    strip_publish = publish_cycles(strip[0])
    first_publish = publish_cycles(first[0])
    text = ("The frame part issues %d instructions in %d cycles and publishes g at cycle %d "
            "and the blend items of eyes 0 and 1 at %d and %d. The strip part issues %d "
            "instructions in %d cycles and publishes the forward maps at cycle %d and "
            "reverse maps 0 to 3 at %s. Both parts together, for a frame and its first "
            "strip, issue in %d cycles and publish the forward maps at cycle %d, reverse "
            "maps 0 to 3 at %s and the blend items at %d and %d. The counts assume that no "
            "instruction waits longer than the schedule plans."
            % (instructions(frame[0]), frame[1], frame_publish[(TGT["FWD_H0"], 0, 0)],
               frame_publish[(TGT["WEIGHT"], 0, 0)], frame_publish[(TGT["WEIGHT"], 1, 0)],
               instructions(strip[0]), strip[1],
               strip_publish[(TGT["FWD_H0"], 0, STRIP_PUBLISH)],
               ", ".join(str(c) for c in reverse_cycles(strip_publish)), first[1],
               first_publish[(TGT["FWD_H0"], 0, STRIP_PUBLISH)],
               ", ".join(str(c) for c in reverse_cycles(first_publish)),
               first_publish[(TGT["WEIGHT"], 0, 0)], first_publish[(TGT["WEIGHT"], 1, 0)]))
    lines = []
    for word_text in text.split():
        if lines and len(lines[-1]) + len(word_text) < 72:
            lines[-1] += " " + word_text
        else:
            lines.append(word_text)
    return lines


def write(path, frame, first, strip, peak, held):
    end = Op("END", [])
    program = frame[0] + [end] + first[0] + [end] + strip[0] + [end]
    first_start = len(frame[0]) + 1
    strip_start = first_start + len(first[0]) + 1
    lines = []
    lines.append("// " + "=" * 76)
    lines.append("// fdb_xfm_rom_pkg.sv : transform generator microcode and seeds")
    lines.append("// " + "=" * 76)
    lines.append("")
    lines.append("// Generated by fdb_xfm_ucode.py. Edit the generator, not this file.")
    lines.append("")
    lines.append("package fdb_xfm_rom_pkg;")
    lines.append("")
    lines.append("  import fdb_xfm_pkg::*;")
    lines.append("")
    for text in comment_lines(frame, first, strip):
        lines.append("  // " + text)
    lines.append("  localparam int UCODE_LEN         = %d;" % len(program))
    lines.append("  localparam int UCODE_FIRST_START = %d;" % first_start)
    lines.append("  localparam int UCODE_STRIP_START = %d;" % strip_start)
    lines.append("  localparam int UCODE_ISSUE_LAT   = %d;" % ISSUE_LAT)
    lines.append("  localparam int UCODE_REGS        = %d;" % peak)
    lines.append("  localparam int RCP_INDEX_BITS    = 7;")
    lines.append("  localparam int RCP_SEED_BITS     = 8;")
    lines.append("  localparam int RSQ_INDEX_BITS    = 7;")
    lines.append("  localparam int RSQ_SEED_BITS     = 8;")
    lines.append("")
    lines.append("  // " + "=" * 74)
    lines.append("  // Reciprocal seed R[i] - 256, R[i] = round(2^17 / (257 + 2i))")
    lines.append("  // " + "=" * 74)
    lines.append("  function automatic logic [RCP_SEED_BITS-1:0] rcp_seed_value(")
    lines.append("      input logic [RCP_INDEX_BITS-1:0] index);")
    lines.append("    case (index)")
    for i in range(128):
        lines.append("      7'd%-3d: return 8'd%d;" % (i, rcp_seed(i) - 256))
    lines.append("      default: return '0;")
    lines.append("    endcase")
    lines.append("  endfunction")
    lines.append("")
    lines.append("  // " + "=" * 74)
    lines.append("  // Square root seed S - 256, S[par][k] = round(512 / sqrt((129 + 2k) * 2^par / 128))")
    lines.append("  // " + "=" * 74)
    lines.append("  function automatic logic [RSQ_SEED_BITS-1:0] rsq_seed_value(")
    lines.append("      input logic [RSQ_INDEX_BITS-1:0] index);")
    lines.append("    case (index)")
    for i in range(128):
        lines.append("      7'd%-3d: return 8'd%d;" % (i, rsq_seed(i) - 256))
    lines.append("      default: return '0;")
    lines.append("    endcase")
    lines.append("  endfunction")
    lines.append("")
    lines.append("  // " + "=" * 74)
    lines.append("  // Microcode")
    lines.append("  // " + "=" * 74)
    lines.append("  function automatic uinstr_t ucode_word(input logic [PC_BITS-1:0] pc);")
    lines.append("    case (pc)")
    for n, op in enumerate(program):
        lines.append("      %d'd%d: return %s;" % (PC_BITS, n, word(op)))
    lines.append("      default: return %s;" % word(end))
    lines.append("    endcase")
    lines.append("  endfunction")
    lines.append("")
    lines.append("endpackage")
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")


def main():
    out = sys.argv[1] if len(sys.argv) > 1 else os.path.join(
        os.path.dirname(os.path.abspath(__file__)), "fdb_xfm_rom_pkg.sv")
    program = build()
    frame = schedule(program, "frame", NUM_REGS)
    strip = schedule(program, "strip", NUM_REGS)
    peak, held = allocate(program, frame[0], strip[0])

    # The combined program is the same list of operations in one part.
    combined = build(first=True)
    if values(combined) != values(program):
        raise SystemExit("combined program differs from the two parts")
    kept = kept_values(program)
    fixed = {op.index: op.dst.reg for op in program.ops
             if op.dst is not None and id(op.dst) in kept}
    kept_first = set(id(op.dst) for op in combined.ops if op.index in fixed)
    first = schedule(combined, "first", NUM_REGS, kept_first)
    peak = max(peak, allocate_first(first[0], fixed, kept_first))

    if min(rcp_seed(i) for i in range(128)) <= 256 or min(rsq_seed(i) for i in range(128)) <= 256:
        raise SystemExit("seed outside 257..511")
    length = len(frame[0]) + len(first[0]) + len(strip[0]) + 3
    if peak > NUM_REGS or length > (1 << PC_BITS):
        raise SystemExit("program does not fit: %d registers, %d words" % (peak, length))
    write(out, frame, first, strip, peak, held)
    print(" ".join(comment_lines(frame, first, strip)))
    print("%d registers, %d kept" % (peak, held))


if __name__ == "__main__":
    main()
